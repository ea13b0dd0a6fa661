// Reset synchronizer

`include "vt_assert.svh"

module vt_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  localparam int unsigned Stages = 2;

  logic [Stages-1:0] release_q;

  // Assert at once, release on the second edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= '0;
    end else begin
      release_q <= {release_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = release_q[Stages-1];

  // Once released, stay released until the next reset
  `VT_ASSERT(ReleaseHeld, $past(rst_no) |-> rst_no)

endmodule
