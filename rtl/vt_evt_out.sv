// AXI4-Stream output register of the event queues

`include "vt_assert.svh"

module vt_evt_out
  import vt_pkg::*;
#(
    parameter int unsigned Beats = 2,
    localparam int unsigned BeatIndexWidth = (Beats > 1) ? $clog2(Beats) : 1
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    output logic                       advance_o,
    input  logic                       load_i,
    input  beat_t                      beat_data_i,
    output logic  [BeatIndexWidth-1:0] beat_o,
    output logic                       last_beat_o,
    output beat_t                      tdata_o,
    output logic                       tvalid_o,
    input  logic                       tready_i,
    output logic                       tlast_o
);

  localparam logic [BeatIndexWidth-1:0] LastBeat = BeatIndexWidth'(Beats - 1);

  logic last_beat;
  logic [BeatIndexWidth-1:0] beat_d, beat_q;
  logic tvalid_d, tvalid_q;
  logic  tlast_q;
  beat_t tdata_q;

  // Step through the beats of an entry
  // tready only steers the load, never tvalid directly, and the register keeps tdata and tlast
  // while a beat waits.
  assign advance_o = !tvalid_q || tready_i;
  assign last_beat = beat_q == LastBeat;
  assign tvalid_d  = load_i || (tvalid_q && !tready_i);

  always_comb begin
    beat_d = beat_q;
    if (load_i) begin
      beat_d = last_beat ? '0 : beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q   <= '0;
      tvalid_q <= 1'b0;
      tlast_q  <= 1'b0;
    end else begin
      beat_q   <= beat_d;
      tvalid_q <= tvalid_d;
      if (load_i) begin
        tlast_q <= last_beat;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      tdata_q <= beat_data_i;
    end
  end

  assign beat_o      = beat_q;
  assign last_beat_o = last_beat;
  assign tdata_o     = tdata_q;
  assign tvalid_o    = tvalid_q;
  assign tlast_o     = tlast_q;

  `VT_ASSERT_INIT(BeatsPositive, Beats >= 1)

  // Check the stream handshake
  `VT_ASSERT(LoadOnlyWhenFree, load_i |-> advance_o)
  `VT_ASSERT(DataHeldWhileStalled, tvalid_o && !tready_i |=> tvalid_o && $stable(tdata_o)
                                   && $stable(tlast_o))
  `VT_ASSERT(DataKnownWhenValid, tvalid_o |-> !$isunknown({tdata_o, tlast_o}))
  `VT_COVER(StalledLastBeat, tvalid_o && tlast_o && !tready_i)

endmodule
