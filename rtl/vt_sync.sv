// Two-flop synchronizer

`include "vt_assert.svh"

module vt_sync #(
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  logic [Width-1:0] capture_q;
  logic [Width-1:0] stable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q <= ResetValue;
      stable_q  <= ResetValue;
    end else begin
      capture_q <= d_i;
      stable_q  <= capture_q;
    end
  end

  assign q_o = stable_q;

  // Check the synchronized level once out of reset
  `VT_ASSERT(SyncOutputKnown, !$isunknown(q_o))

endmodule
