// Tick counter and snapshot strobe

`include "vt_assert.svh"

module vt_time
  import vt_pkg::*;
#(
    localparam int unsigned PeriodWidth = 32,
    localparam int unsigned SnapCountWidth = 32
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       pps_i,
    input  logic  [   PeriodWidth-1:0] fly_period_i,
    output time_t                      time_o,
    output logic                       strobe_o,
    output time_t                      strobe_time_o,
    output logic                       flywheel_o,
    output logic  [SnapCountWidth-1:0] snap_count_o
);

  localparam int unsigned HalfWidth = TimeWidth / 2;
  localparam logic [HalfWidth-1:0] LowBeforeWrap = {{(HalfWidth - 1) {1'b1}}, 1'b0};

  typedef logic [HalfWidth-1:0] half_t;
  typedef logic [PeriodWidth-1:0] period_t;

  half_t low_d, low_q;
  half_t high_d, high_q;
  logic wrap_d, wrap_q;
  time_t time_next;

  logic  pps_level;
  logic  pps_prev_q;
  logic pps_rise_d, pps_rise_q;

  period_t elapsed_d, elapsed_q;
  logic fly_due;
  logic strobe_d, strobe_q;
  time_t strobe_time_q;
  logic flywheel_d, flywheel_q;
  logic [SnapCountWidth-1:0] snap_count_d, snap_count_q;

  // Advance the split counter
  // The carry into the high half is registered one tick ahead, on the tick the low half reads
  // all ones, so the high half never waits on the low half's incrementer.
  assign low_d = low_q + 1'b1;
  assign wrap_d = low_q == LowBeforeWrap;
  assign high_d = high_q + half_t'(wrap_q);
  assign time_next = {high_d, low_d};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q  <= '0;
      high_q <= '0;
      wrap_q <= 1'b0;
    end else begin
      low_q  <= low_d;
      high_q <= high_d;
      wrap_q <= wrap_d;
    end
  end

  // Synchronize the PPS input
  vt_sync #(
      .Width(1),
      .ResetValue(1'b0),
      .ResetCapture(1'b0)
  ) u_pps_sync (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .d_i(pps_i),
      .q_o(pps_level)
  );

  // Detect the rising edge
  assign pps_rise_d = pps_level & ~pps_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pps_prev_q <= 1'b0;
      pps_rise_q <= 1'b0;
    end else begin
      pps_prev_q <= pps_level;
      pps_rise_q <= pps_rise_d;
    end
  end

  // Decide the strobe of the next tick
  // elapsed_q already holds the distance from the last strobe to the next tick, so the flywheel
  // compares it with the period without an adder in front. Requiring at least 2 makes periods
  // below 2 act as 2.
  assign fly_due = (elapsed_q >= fly_period_i) && (elapsed_q[PeriodWidth-1:1] != '0);
  assign strobe_d = pps_rise_q | fly_due;
  assign elapsed_d = strobe_d ? period_t'(1) : elapsed_q + 1'b1;

  // Mark the source of the last strobe
  // A PPS edge on the flywheel's tick counts as a PPS strobe.
  assign flywheel_d = strobe_d ? ~pps_rise_q : flywheel_q;

  // Count strobes
  // The count moves on the tick after the strobe, together with the snapshot sets in vt_ro.
  assign snap_count_d = snap_count_q + SnapCountWidth'(strobe_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elapsed_q     <= period_t'(1);
      strobe_q      <= 1'b0;
      strobe_time_q <= '0;
      flywheel_q    <= 1'b0;
      snap_count_q  <= '0;
    end else begin
      elapsed_q    <= elapsed_d;
      strobe_q     <= strobe_d;
      flywheel_q   <= flywheel_d;
      snap_count_q <= snap_count_d;
      if (strobe_d) begin
        strobe_time_q <= time_next;
      end
    end
  end

  assign time_o = {high_q, low_q};
  assign strobe_o = strobe_q;
  assign strobe_time_o = strobe_time_q;
  assign flywheel_o = flywheel_q;
  assign snap_count_o = snap_count_q;

  // Check the counter and the strobe
  `VT_ASSERT(TimeAdvancesByOne, time_o != '0 |-> time_o == $past(time_o) + 1'b1)
  `VT_ASSERT(StrobeTimeIsNow, strobe_o |-> strobe_time_o == time_o)
  `VT_ASSERT(ElapsedNeverZero, elapsed_q != '0)
  `VT_ASSERT(StrobeCounted, strobe_o |=> snap_count_o == $past(snap_count_o) + 1'b1)
  `VT_ASSERT(FlywheelOnlyWithStrobe, flywheel_o != $past(flywheel_o) |-> strobe_o)
  `VT_COVER(PpsStrobe, strobe_o && !flywheel_o)
  `VT_COVER(FlywheelStrobe, strobe_o && flywheel_o)
  `VT_COVER(HighHalfCarry, wrap_q)

endmodule
