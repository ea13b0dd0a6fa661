// SpaceWire time master

`include "vt_assert.svh"

module vt_spw_time
  import vt_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  spw_tc_cfg_t                 cfg_i,
    input  logic                        strobe_i,
    input  logic                        flywheel_i,
    input  logic        [DataWidth-1:0] fly_period_i,
    input  logic                        run_i,
    input  logic                        take_i,
    output logic                        valid_o,
    output spw_code_t                   code_o,
    output spw_time_t                   tx_time_o,
    output logic                        ev_sent_o,
    output logic                        ev_lost_o
);

  typedef logic [DataWidth-1:0] period_t;

  localparam logic [1:0] TimeFlags = 2'b00;

  // Measure the distance from the last strobe
  // On tick t the distance reads t + 1 - s', so the compare made on tick s - 1 sees s - s' with
  // the period of that tick. The distance stops once its top bit is set, where twice it passes
  // every period.
  period_t distance_d, distance_q;
  period_t distance_now;
  logic early_q;
  logic fly_last_q;

  // Compare 1 on a strobe tick itself, which the count has not reached yet
  assign distance_now = strobe_i ? period_t'(1) : distance_q;

  always_comb begin
    if (strobe_i) begin
      distance_d = period_t'(2);
    end else if (distance_q[DataWidth-1]) begin
      distance_d = distance_q;
    end else begin
      distance_d = distance_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      distance_q <= '0;
      early_q    <= 1'b0;
      fly_last_q <= 1'b0;
    end else begin
      distance_q <= distance_d;
      early_q    <= {distance_now, 1'b0} < {1'b0, fly_period_i};
      if (strobe_i) begin
        fly_last_q <= flywheel_i;
      end
    end
  end

  // Step on every strobe but a late PPS
  // A PPS strobe soon after a flywheel strobe is the second that the flywheel already marked.
  logic late;
  logic step;

  assign late = strobe_i && !flywheel_i && fly_last_q && early_q;
  assign step = strobe_i && cfg_i.master && !late;

  // Keep the transmit counter
  // A write on a strobe tick wins over the step.
  spw_time_t tx_time_d, tx_time_q;
  spw_time_t stepped;

  assign stepped = tx_time_q + 1'b1;

  always_comb begin
    if (cfg_i.tx_write) begin
      tx_time_d = cfg_i.tx_value;
    end else if (step) begin
      tx_time_d = stepped;
    end else begin
      tx_time_d = tx_time_q;
    end
  end

  // Queue the stepped code
  // A code that waits outside Run is dropped, and a step while a code still waits replaces
  // it. A code taken on the tick of a step has been sent, so the step queues the next one.
  logic waiting_d, waiting_q;
  spw_code_t code_q;
  logic drop;
  logic replace;

  assign drop      = waiting_q && !run_i;
  assign replace   = waiting_q && run_i && !take_i && step;
  assign waiting_d = step || (waiting_q && run_i && !take_i);

  // Register the counter, the code and the events
  logic sent_q;
  logic lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_time_q <= '0;
      waiting_q <= 1'b0;
      code_q    <= '0;
      sent_q    <= 1'b0;
      lost_q    <= 1'b0;
    end else begin
      tx_time_q <= tx_time_d;
      waiting_q <= waiting_d;
      if (step) begin
        code_q <= {TimeFlags, stepped};
      end
      sent_q <= take_i;
      lost_q <= drop || replace;
    end
  end

  assign valid_o   = waiting_q;
  assign code_o    = code_q;
  assign tx_time_o = tx_time_q;
  assign ev_sent_o = sent_q;
  assign ev_lost_o = lost_q;

  // Check the queue
  `VT_ASSERT(TakeOnlyWaiting, take_i |-> waiting_q && run_i)
  `VT_ASSERT(OneLoss, !(drop && replace))
  `VT_ASSERT(NoWaitOutsideRun, waiting_q && !run_i |=> !waiting_q || $past(step))
  `VT_ASSERT(CounterOnStepOrWrite, tx_time_q != $past(tx_time_q) |-> $past(step || cfg_i.tx_write))
  `VT_ASSERT(LateNeverSteps, late |-> !step)
  `VT_ASSERT(SentOneWide, sent_q |=> !sent_q)
  `VT_ASSERT(OutputsKnown, !$isunknown({valid_o, code_o, tx_time_o, ev_sent_o, ev_lost_o}))

  // Cover the queue and the late strobe
  `VT_COVER(CodeDropped, drop)
  `VT_COVER(CodeReplaced, replace)
  `VT_COVER(LatePpsIgnored, late && cfg_i.master)
  `VT_COVER(WriteOnStrobe, cfg_i.tx_write && step)
  `VT_COVER(SentAfterMasterCleared, take_i && !cfg_i.master)
  `VT_COVER(CounterWraps, step && tx_time_q == '1)

endmodule
