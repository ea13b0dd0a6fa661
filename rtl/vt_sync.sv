// Two-flop synchronizer

`include "vt_assert.svh"

module vt_sync #(
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] ResetValue = '0,
    parameter bit ResetCapture = 1'b1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  logic [Width-1:0] capture_q;
  logic [Width-1:0] stable_q;

  // Capture stage
  // A line synchronizer leaves its first flop out of reset, so the level at the edge that
  // ends the reset, which starts tick 0, is captured on tick 0 like the level of any other
  // edge. The reset still holds the second flop, so no level from before tick 0 passes.
  if (ResetCapture) begin : g_reset_capture
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        capture_q <= ResetValue;
      end else begin
        capture_q <= d_i;
      end
    end
  end else begin : g_free_capture
    always_ff @(posedge clk_i) begin
      capture_q <= d_i;
    end
  end

  // Stable stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stable_q <= ResetValue;
    end else begin
      stable_q <= capture_q;
    end
  end

  assign q_o = stable_q;

  // Check the synchronized level once out of reset
  `VT_ASSERT(SyncOutputKnown, !$isunknown(q_o))

endmodule
