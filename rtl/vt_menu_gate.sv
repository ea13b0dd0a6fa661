// Track-direction filter gate

`include "vt_assert.svh"

module vt_menu_gate
  import vt_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  menu_slot_t                          slot_i,
    input  logic          [FilterMaskWidth-1:0] filter_mask_i,
    input  filter_class_e                       filter_class_i,
    input  sample_t                             sample_value_i,
    input  logic                                restart_i,
    output menu_slot_t                          slot_o
);

  // Find a hit and whether it is the one to sample
  logic filter_hit;
  logic sample_enabled;
  logic sample_due;
  logic sampled;
  sample_t sample_count_q;
  sample_t sample_count_next;

  assign filter_hit = slot_i.pass && filter_mask_i[filter_class_i];
  assign sample_enabled = sample_value_i != '0;
  assign sample_count_next = sample_count_q + 1'b1;
  assign sample_due = sample_enabled && (sample_count_next == sample_value_i);
  assign sampled = filter_hit && sample_due;

  // Mark the slot with its class and the gate's verdict
  always_comb begin
    slot_o = slot_i;
    if (slot_i.req) begin
      slot_o.filter_class = filter_class_i;
    end
    if (filter_hit) begin
      slot_o.pass = sampled;
      slot_o.removed = !sampled;
      slot_o.sample = sampled;
    end
  end

  // Count the hits between samples
  // Restart takes priority, though no request is in flight when it comes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_count_q <= '0;
    end else if (restart_i) begin
      sample_count_q <= '0;
    end else if (filter_hit) begin
      sample_count_q <= (sample_due || !sample_enabled) ? '0 : sample_count_next;
    end
  end

`ifndef SYNTHESIS
  // Follow sample values written into the active image while a count runs
  // Such a write keeps the count, which may then stand at or above the new value until it
  // returns to 0, so the count checks hold only while the value is unchanged.
  sample_t sample_value_q;
  logic value_moved_q;
  logic value_moved;

  assign value_moved = value_moved_q || sample_value_i != sample_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_value_q <= '0;
      value_moved_q  <= 1'b0;
    end else begin
      sample_value_q <= sample_value_i;
      if (restart_i || (filter_hit && (sample_due || !sample_enabled))) begin
        value_moved_q <= 1'b0;
      end else if (value_moved) begin
        value_moved_q <= 1'b1;
      end
    end
  end
`endif

  // Check the verdict and the count
  `VT_ASSERT_INIT(MaskCoversClasses, FilterMaskWidth == 2 ** $bits(filter_class_e))
  `VT_ASSERT(RemovedNeverPasses, slot_o.removed |-> !slot_o.pass && slot_o.req)
  `VT_ASSERT(SampleStillPasses, slot_o.sample |-> slot_o.pass)
  `VT_ASSERT(RemovedOrSampled, !(slot_o.removed && slot_o.sample))
  `VT_ASSERT(ClassOnlyWithRequest, !slot_o.req |-> slot_o.filter_class == FilterNoTrack)
  `VT_ASSERT(CountBelowSample, sample_enabled && !value_moved |-> sample_count_q < sample_value_i)
  `VT_ASSERT(CountIdleWithoutSample, !sample_enabled && !value_moved |-> sample_count_q == '0)
  `VT_ASSERT(FilterClassKnown, slot_i.req |-> !$isunknown(filter_class_i))
  `VT_COVER(FilterRemoval, slot_o.removed)
  `VT_COVER(FilterSample, slot_o.sample)
  `VT_COVER(HitWithoutSample, filter_hit && !sample_enabled)
  `VT_COVER(CountRestartMidway, restart_i && sample_count_q != '0)
  `VT_COVER(SampleAfterCount, sampled && sample_count_q != '0)
  `VT_COVER(HitOnNoTrack, filter_hit && filter_class_i == FilterNoTrack)
  `VT_COVER(HitOnSingle, filter_hit && filter_class_i == FilterSingle)
  `VT_COVER(HitOnAligned, filter_hit && filter_class_i == FilterAligned)
  `VT_COVER(HitOnCrossed, filter_hit && filter_class_i == FilterCrossed)
  `VT_COVER(ValueMovedMidCount, value_moved && sample_count_q != '0)

endmodule
