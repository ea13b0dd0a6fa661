// Live and dead-time counters

`include "vt_assert.svh"

module vt_ro_count
  import vt_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  tick_class_e                     class_i,
    input  logic        [NumLostCauses-1:0] lost_i,
    input  logic                            filtered_i,
    input  logic                            strobe_i,
    input  time_t                           strobe_time_i,
    output snapshot_t                       snap_last_o,
    output snapshot_t                       snap_prev_o
);

  localparam int unsigned NumCounters = NumTickClasses + NumLostCauses + 1;
  localparam int unsigned LostBase = NumTickClasses;
  localparam int unsigned Filtered = LostBase + NumLostCauses;
  localparam int unsigned LostWindow = 0;
  localparam int unsigned LostBusy = 1;
  localparam int unsigned LostFifo = 2;

  typedef logic [CounterWidth-1:0] counter_t;

  logic [NumCounters-1:0] increment;
  counter_t count_d[NumCounters];
  counter_t count_q[NumCounters];
  counter_t total[NumCounters];
  snapshot_t capture;
  snapshot_t last_q;
  snapshot_t prev_q;

  // Select the counters of this tick
  always_comb begin
    for (int unsigned i = 0; i < NumTickClasses; i++) begin
      increment[i] = class_i == tick_class_e'(i);
    end
    for (int unsigned i = 0; i < NumLostCauses; i++) begin
      increment[LostBase+i] = lost_i[i];
    end
    increment[Filtered] = filtered_i;
  end

  // Count with saturation and restart after a strobe
  // The strobe tick itself belongs to the closing interval, so the capture takes the total
  // including this tick and the running counters restart from zero.
  always_comb begin
    for (int unsigned i = 0; i < NumCounters; i++) begin
      total[i]   = (increment[i] && (count_q[i] != '1)) ? count_q[i] + 1'b1 : count_q[i];
      count_d[i] = strobe_i ? '0 : total[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumCounters; i++) begin
        count_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < NumCounters; i++) begin
        count_q[i] <= count_d[i];
      end
    end
  end

  // Capture the closing interval
  always_comb begin
    capture.strobe_time = strobe_time_i;
    capture.live        = total[int'(TickLive)];
    capture.dead_window = total[int'(TickWindow)];
    capture.dead_busy   = total[int'(TickBusy)];
    capture.dead_fifo   = total[int'(TickFifo)];
    capture.dead_config = total[int'(TickConfig)];
    capture.lost_window = total[LostBase+LostWindow];
    capture.lost_busy   = total[LostBase+LostBusy];
    capture.lost_fifo   = total[LostBase+LostFifo];
    capture.filtered    = total[Filtered];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
      prev_q <= '0;
    end else if (strobe_i) begin
      last_q <= capture;
      prev_q <= last_q;
    end
  end

  assign snap_last_o = last_q;
  assign snap_prev_o = prev_q;

  // Check the interval sums
  // The live and dead counts of a closed interval add up to its length while no counter has
  // saturated; the boundary register exists for this check only.
`ifndef SYNTHESIS
  time_t interval_start_q;
  time_t interval_length;
  time_t class_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interval_start_q <= '0;
    end else if (strobe_i) begin
      interval_start_q <= strobe_time_i + 1'b1;
    end
  end

  always_comb begin
    interval_length = strobe_time_i - interval_start_q + 1'b1;
    class_sum = '0;
    for (int unsigned i = 0; i < NumTickClasses; i++) begin
      class_sum += time_t'(total[i]);
    end
  end

  `VT_ASSERT(
      IntervalSumsToLength,
      strobe_i && interval_length < time_t'({CounterWidth{1'b1}}) |-> class_sum == interval_length)
`endif

  `VT_ASSERT(OneLostCauseAtATime, $onehot0(lost_i))
  `VT_ASSERT(
      LostOnlyOnItsClass,
      (!lost_i[LostWindow] || class_i == TickWindow) && (!lost_i[LostBusy] || class_i == TickBusy) && (!lost_i[LostFifo] || class_i == TickFifo))
  `VT_ASSERT_INIT(OneWordPerCounter, NumCounters + 2 == NumSnapWords)
  `VT_COVER(StrobeOnLostRequest, strobe_i && lost_i != '0)
  `VT_COVER(StrobeOnFilteredRequest, strobe_i && filtered_i)

endmodule
