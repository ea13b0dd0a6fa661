// Conditioning of one input line

`include "vt_assert.svh"

module vt_in_chan
  import vt_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  line_i,
    input  logic                  mask_i,
    input  logic [DelayWidth-1:0] delay_i,
    input  logic                  restart_i,
    input  logic                  filter_two_i,
    input  logic                  filter_three_i,
    input  logic                  stretch_on_i,
    input  age_t                  stretch_last_i,
    input  logic                  stale_always_i,
    input  age_t                  stale_last_i,
    output logic                  line_o,
    output logic                  edge_o,
    output logic                  stale_o,
    output logic                  raw_edge_o
);

  localparam int unsigned DelayDepth = MaxDelay + 1;
  localparam int unsigned FilterSamples = 3;

  // Synchronize
  logic line_sync;

  vt_sync #(
      .Width(1),
      .ResetValue(1'b0),
      .ResetCapture(1'b0)
  ) u_sync (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .d_i(line_i),
      .q_o(line_sync)
  );

  // Delay, then keep three filter samples
  // On tick a+5, sample_q[2:0] holds u(a), u(a+1), u(a+2). A restart fills both
  // with ones, so no edge shows until a sample taken after it passes low.
  logic [   DelayDepth-1:0] delay_line_q;
  logic [FilterSamples-1:0] sample_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_line_q <= '0;
      sample_q <= '0;
    end else if (restart_i) begin
      delay_line_q <= '1;
      sample_q <= '1;
    end else begin
      delay_line_q <= {delay_line_q[DelayDepth-2:0], line_sync};
      sample_q <= {sample_q[FilterSamples-2:0], delay_line_q[delay_i]};
    end
  end

  // Filter and find the leading edge
  logic filtered;
  logic filtered_q;
  logic leading;

  assign filtered = sample_q[2] & (sample_q[1] | ~filter_two_i) & (sample_q[0] | ~filter_three_i);
  assign leading  = filtered & ~filtered_q;

  // Count the age since the last edge
  age_t age_q;
  age_t age_d;

  always_comb begin
    if (leading) begin
      age_d = '0;
    end else if (age_q == age_t'(AgeMax)) begin
      age_d = age_q;
    end else begin
      age_d = age_q + 1'b1;
    end
  end

  // Compare the old age against the limits minus one
  // The new age is the old one plus one (or zero at an edge), so comparing the
  // registered age with precomputed S-1 and H-1 keeps the increment off this path.
  logic stretched;
  logic aged;

  assign stretched = stretch_on_i & (leading | (age_q < stretch_last_i));
  assign aged = stale_always_i | (~leading & (age_q >= stale_last_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filtered_q <= 1'b0;
      age_q <= age_t'(AgeMax);
      line_o <= 1'b0;
      edge_o <= 1'b0;
      stale_o <= 1'b0;
      raw_edge_o <= 1'b0;
    end else begin
      filtered_q <= filtered | restart_i;
      age_q <= age_d;
      line_o <= ~mask_i & stretched;
      edge_o <= ~mask_i & leading;
      stale_o <= ~mask_i & stretched & aged;
      raw_edge_o <= leading;
    end
  end

  // Age follows the edge
  `VT_ASSERT(EdgeRestartsAge, !raw_edge_o || age_q == '0)

endmodule
