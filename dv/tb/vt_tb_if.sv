// Testbench build constants and port bundle

package vt_tb_build_pkg;

`ifdef VT_BUILD_SMALL
  localparam bit SmallBuild = 1'b1;
  localparam int Towers = 4;
  localparam int Pairs = 8;
  localparam int Tiles = 32;
  localparam int GridColumns = 2;
`else
  localparam bit SmallBuild = 1'b0;
  localparam int Towers = 16;
  localparam int Pairs = 12;
  localparam int Tiles = 96;
  localparam int GridColumns = 4;
`endif
  localparam int ExtLines = 8;
  localparam int BusyLines = 4;
  localparam int TrkLines = Towers * Pairs * 2;
  localparam int NumLines = TrkLines + 2 * Tiles + ExtLines;
  localparam int TileWords = (Tiles + 31) / 32;
  localparam int MaskWords = (NumLines + 31) / 32;
  localparam int DelayWords = (NumLines + 7) / 8;
  localparam int GridRows = Towers / GridColumns;
  localparam int GridSpan = GridColumns > GridRows ? GridColumns : GridRows;
  localparam int DistClasses = GridSpan * (GridSpan + 1) / 2 - 1;
  localparam int ImageWords = SmallBuild ? 188 : 321;
  localparam int EccWords = SmallBuild ? 132 : 176;

  // first channel of each group
  localparam int ChanLo = TrkLines;
  localparam int ChanHi = TrkLines + Tiles;
  localparam int ChanExt = TrkLines + 2 * Tiles;

  // SpaceWire peer: slots of the packet ring, bytes a slot holds, and the kinds of error it counts
  localparam int PeerSlots = 8;
  localparam int PeerMaxBytes = 64;
  localparam int PeerErrorKinds = 6;

endpackage

interface vt_tb_if;
  import vt_tb_build_pkg::*;

  logic                clk;
  logic                rst_n;
  logic [TrkLines-1:0] trk;
  logic [   Tiles-1:0] acd_lo;
  logic [   Tiles-1:0] acd_hi;
  logic [ExtLines-1:0] ext;
  logic                pps;
  logic [BusyLines-1:0] fe_busy;
  logic                trig_accept;
  logic [  Towers-1:0] tower_read;
  logic [        63:0] acc_tdata;
  logic                acc_tvalid;
  logic                acc_tready;
  logic                acc_tlast;
  logic [        63:0] rec_tdata;
  logic                rec_tvalid;
  logic                rec_tready;
  logic                rec_tlast;
  logic [        15:0] paddr;
  logic                psel;
  logic                penable;
  logic                pwrite;
  logic [        31:0] pwdata;
  logic [         3:0] pstrb;
  logic [         2:0] pprot;
  logic                pready;
  logic [        31:0] prdata;
  logic                pslverr;
  logic                irq;
  logic                cal_clk;
  logic                cal_rst_n;
  logic [        15:0] cal_sum;
  logic                cal_par;
  logic                cal_valid;
  logic                spw_d_o;
  logic                spw_s_o;
  logic                spw_d_i;
  logic                spw_s_i;
endinterface

// SpaceWire peer: the node's settings and commands, and what it has seen. Packets arrive in a
// ring that the testbench empties on every tick.
interface vt_tb_peer_if;
  import vt_tb_build_pkg::*;

  // settings, handed to the node whenever `settings` changes
  bit enable;
  real start_period_ps;
  real run_period_ps;
  real skew_ps;
  int unsigned buffer_chars;
  bit withhold_credit;
  bit drain;
  int unsigned expect_run_ticks;
  int settings = 0;

  // commands, each taken when its count changes
  int inject_kind;
  int unsigned inject_at;
  int injections = 0;
  bit [7:0] send_bytes[PeerMaxBytes];
  int send_length;
  int sends = 0;

  // observations
  int unsigned state;
  int unsigned nchars_received;
  int unsigned rate_errors;
  int unsigned errors_detected[PeerErrorKinds];

  // packets received, each with its full length even when longer than the slot
  bit [7:0] rx_bytes[PeerSlots][PeerMaxBytes];
  int rx_length[PeerSlots];
  bit rx_eep[PeerSlots];
  longint unsigned rx_eop[PeerSlots];
  longint unsigned rx_start[PeerSlots];
  int received = 0;
endinterface
