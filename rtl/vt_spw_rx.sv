// SpaceWire receiver

`include "vt_assert.svh"

module vt_spw_rx
  import vt_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       enable_i,
    input  logic       d_i,
    input  logic       s_i,
    output logic       null_seen_o,
    output logic       got_fct_o,
    output logic       got_nchar_o,
    output spw_nchar_t nchar_o,
    output logic       got_time_o,
    output spw_code_t  code_o,
    output logic       err_disconnect_o,
    output logic       err_parity_o,
    output logic       parity_ok_o,
    output logic       err_escape_o
);

  localparam int unsigned QuietWidth = $clog2(SpwDisconnectTicks + 1);
  localparam int unsigned PositionWidth = 4;

  typedef logic [QuietWidth-1:0] quiet_t;
  typedef logic [PositionWidth-1:0] position_t;
  typedef logic [6:0] hunt_t;

  localparam quiet_t QuietLimit = quiet_t'(SpwDisconnectTicks);
  localparam logic [7:0] NullPattern = 8'b0111_0100;

  // Positions of the flag and of the last bit of each character
  localparam position_t FlagPosition = position_t'(1);
  localparam position_t ControlLast = position_t'(3);
  localparam position_t DataLast = position_t'(9);

  // Control codes as {c1, c0}
  localparam logic [1:0] CodeFct = 2'b00;
  localparam logic [1:0] CodeEop = 2'b10;
  localparam logic [1:0] CodeEep = 2'b01;
  localparam logic [1:0] CodeEsc = 2'b11;

  logic d_sync, s_sync;
  logic d_prev_q, s_prev_q;
  logic bit_valid;
  logic bit_value;

  quiet_t quiet_d;
  logic disconnect;

  hunt_t hunt_d;
  logic found_null;

  position_t position_d;
  logic control_d;
  logic check_d;
  logic escape_d;
  logic [7:0] shift_d;

  logic char_end;
  logic [1:0] code;
  logic [7:0] byte_value;

  logic got_fct_d;
  logic got_nchar_d;
  spw_nchar_t nchar_d;
  logic got_time_d;
  spw_code_t code_d;
  logic flag_checked;
  logic err_parity_d;
  logic parity_ok_d;
  logic err_escape_d;

  // Everything below the synchronizer that a disable clears
  typedef struct packed {
    logic       armed;
    quiet_t     quiet;
    logic       null_seen;
    hunt_t      hunt;
    position_t  position;
    logic       control;
    logic       check;
    logic       escape;
    logic [7:0] shift;
    logic       got_fct;
    logic       got_nchar;
    spw_nchar_t nchar;
    logic       got_time;
    spw_code_t  code;
    logic       err_parity;
    logic       parity_ok;
    logic       err_escape;
    logic       err_disconnect;
  } rx_state_t;

  localparam rx_state_t RxClear = '0;

  rx_state_t rx_d, rx_q;

  // Synchronize both inputs
  vt_sync #(
      .Width(1),
      .ResetValue(1'b0)
  ) u_d_sync (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .d_i(d_i),
      .q_o(d_sync)
  );

  vt_sync #(
      .Width(1),
      .ResetValue(1'b0)
  ) u_s_sync (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .d_i(s_i),
      .q_o(s_sync)
  );

  // Take a bit on every change of the pair
  // The previous pair follows the inputs while disabled too, so enabling never sees a change
  // that happened before it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_prev_q <= 1'b0;
      s_prev_q <= 1'b0;
    end else begin
      d_prev_q <= d_sync;
      s_prev_q <= s_sync;
    end
  end

  assign bit_valid  = enable_i && (d_sync != d_prev_q || s_sync != s_prev_q);
  assign bit_value  = d_sync;

  // Count quiet ticks from the first bit
  // The count stops at the limit, so one quiet stretch gives one pulse.
  assign disconnect = rx_q.armed && !bit_valid && rx_q.quiet == QuietLimit - 1'b1;

  always_comb begin
    if (bit_valid) begin
      quiet_d = '0;
    end else if (rx_q.armed && rx_q.quiet != QuietLimit) begin
      quiet_d = rx_q.quiet + 1'b1;
    end else begin
      quiet_d = rx_q.quiet;
    end
  end

  // Hunt for the first NULL
  assign found_null = bit_valid && !rx_q.null_seen && {rx_q.hunt, bit_value} == NullPattern;
  assign hunt_d = (bit_valid && !rx_q.null_seen) ? {rx_q.hunt[5:0], bit_value} : rx_q.hunt;

  // Follow the bit position in the character
  assign char_end = bit_valid && rx_q.null_seen &&
      (rx_q.control ? rx_q.position == ControlLast : rx_q.position == DataLast);

  always_comb begin
    position_d = rx_q.position;
    control_d  = rx_q.control;
    check_d    = rx_q.check;
    shift_d    = rx_q.shift;
    if (found_null) begin
      position_d = '0;
      check_d    = 1'b0;
    end else if (bit_valid && rx_q.null_seen) begin
      shift_d = {bit_value, rx_q.shift[7:1]};
      if (char_end) begin
        position_d = '0;
        check_d    = rx_q.check ^ bit_value;
      end else if (rx_q.position == FlagPosition) begin
        position_d = rx_q.position + 1'b1;
        control_d  = bit_value;
        check_d    = 1'b0;
      end else begin
        position_d = rx_q.position + 1'b1;
        check_d    = rx_q.check ^ bit_value;
      end
    end
  end

  // Decode the character on its last bit
  assign code       = {bit_value, rx_q.shift[7]};
  assign byte_value = {bit_value, rx_q.shift[7:1]};

  always_comb begin
    got_fct_d    = 1'b0;
    got_nchar_d  = 1'b0;
    nchar_d      = rx_q.nchar;
    got_time_d   = 1'b0;
    code_d       = rx_q.code;
    err_escape_d = 1'b0;
    escape_d     = rx_q.escape;
    if (found_null) begin
      escape_d = 1'b0;
    end else if (char_end && rx_q.control) begin
      escape_d = code == CodeEsc && !rx_q.escape;
      case (code)
        CodeFct: begin
          got_fct_d = !rx_q.escape;
        end
        CodeEop: begin
          got_nchar_d = !rx_q.escape;
          nchar_d     = '{kind: SpwCharEop, data: '0};
        end
        CodeEep: begin
          got_nchar_d = !rx_q.escape;
          nchar_d     = '{kind: SpwCharEep, data: '0};
        end
        default: ;
      endcase
      err_escape_d = rx_q.escape && code != CodeFct;
    end else if (char_end) begin
      escape_d    = 1'b0;
      got_time_d  = rx_q.escape;
      got_nchar_d = !rx_q.escape;
      nchar_d     = '{kind: SpwCharData, data: byte_value};
      if (rx_q.escape) begin
        code_d = byte_value;
      end
    end
  end

  // Check parity on the flag
  // The check bit has gathered the previous character's data or control bits and this
  // character's parity bit, so with the flag it must make an odd count.
  assign flag_checked = bit_valid && rx_q.null_seen && rx_q.position == FlagPosition;
  assign err_parity_d = flag_checked && !(rx_q.check ^ bit_value);
  assign parity_ok_d = flag_checked && (rx_q.check ^ bit_value);

  // Gather the next state
  assign rx_d = '{
          armed: rx_q.armed || bit_valid,
          quiet: quiet_d,
          null_seen: rx_q.null_seen || found_null,
          hunt: hunt_d,
          position: position_d,
          control: control_d,
          check: check_d,
          escape: escape_d,
          shift: shift_d,
          got_fct: got_fct_d,
          got_nchar: got_nchar_d,
          nchar: nchar_d,
          got_time: got_time_d,
          code: code_d,
          err_parity: err_parity_d,
          parity_ok: parity_ok_d,
          err_escape: err_escape_d,
          err_disconnect: disconnect
      };

  // Hold everything in reset while disabled
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_q <= RxClear;
    end else if (!enable_i) begin
      rx_q <= RxClear;
    end else begin
      rx_q <= rx_d;
    end
  end

  assign null_seen_o      = rx_q.null_seen;
  assign got_fct_o        = rx_q.got_fct;
  assign got_nchar_o      = rx_q.got_nchar;
  assign nchar_o          = rx_q.nchar;
  assign got_time_o       = rx_q.got_time;
  assign code_o           = rx_q.code;
  assign err_disconnect_o = rx_q.err_disconnect;
  assign err_parity_o     = rx_q.err_parity;
  assign parity_ok_o      = rx_q.parity_ok;
  assign err_escape_o     = rx_q.err_escape;

`ifndef SYNTHESIS
  // Group the character reports
  logic [4:0] char_reports;

  assign char_reports = {got_fct_o, got_nchar_o, got_time_o, err_parity_o, err_escape_o};
`endif

  // Check that nothing is reported before its time
  `VT_ASSERT(ReportsAfterNull, char_reports != '0 |-> null_seen_o)
  `VT_ASSERT(DisconnectAfterBit, err_disconnect_o |-> rx_q.armed)
  `VT_ASSERT(OneReportAtATime, $onehot0(char_reports))
  `VT_ASSERT(QuietAfterDisconnect, err_disconnect_o |-> rx_q.quiet == QuietLimit)
  `VT_ASSERT(OutputsLowDisabled, !$past(enable_i)
                                 |-> !null_seen_o && !err_disconnect_o && char_reports == '0)
  `VT_ASSERT(FlagCheckedOnce, !(err_parity_o && parity_ok_o))
  `VT_ASSERT(CodeOnlyWithTime, code_o != $past(code_o) |-> got_time_o || !$past(enable_i))
  `VT_ASSERT(NullSeenHeld, $past(enable_i) && enable_i && $past(null_seen_o) |-> null_seen_o)
  `VT_ASSERT(KindKnown, got_nchar_o |-> nchar_o.kind inside {SpwCharData, SpwCharEop, SpwCharEep})

  // Cover every character and every error
  `VT_COVER(NullFound, found_null)
  `VT_COVER(GotFct, got_fct_o)
  `VT_COVER(GotData, got_nchar_o && nchar_o.kind == SpwCharData)
  `VT_COVER(GotEop, got_nchar_o && nchar_o.kind == SpwCharEop)
  `VT_COVER(GotEep, got_nchar_o && nchar_o.kind == SpwCharEep)
  `VT_COVER(GotTime, got_time_o)
  `VT_COVER(NullAfterNull, char_end && rx_q.control && rx_q.escape && code == CodeFct)
  `VT_COVER(ParityError, err_parity_o)
  `VT_COVER(EscapeThenEsc, char_end && rx_q.control && rx_q.escape && code == CodeEsc)
  `VT_COVER(EscapeThenEop, char_end && rx_q.control && rx_q.escape && code == CodeEop)
  `VT_COVER(EscapeThenEep, char_end && rx_q.control && rx_q.escape && code == CodeEep)
  `VT_COVER(DisconnectRaised, err_disconnect_o)

endmodule
