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

`ifndef SYNTHESIS
  // Note a reset that comes and goes between two edges
  // A slow or stopped clock can miss a short reset pulse at its edges, which still clears the
  // stages, so the check below skips the edge that follows such a pulse.
  logic pulse_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_seen_q <= 1'b1;
    end else begin
      pulse_seen_q <= 1'b0;
    end
  end
`endif

  // Once released, stay released until the next reset
  `VT_ASSERT(ReleaseHeld, $past(rst_no) && !pulse_seen_q |-> rst_no)

endmodule
