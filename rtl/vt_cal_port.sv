// Calorimeter input register

`include "vt_assert.svh"

module vt_cal_port
  import vt_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  cal_sum_t                 sum_i,
    input  logic                     parity_i,
    input  logic                     valid_i,
    output logic                     valid_o,
    output logic     [CalSumWidth:0] data_o
);

  // Take the sample of this edge
  // The data flops load only with a sample, so an idle bus does not toggle them. They have no
  // reset, because the queue writes them into a slot on every edge, and a reset next to an edge
  // must not change a word that the same edge can still publish.
  logic valid_q;
  logic [CalSumWidth:0] data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      data_q <= {parity_i, sum_i};
    end
  end

  assign valid_o = valid_q;
  assign data_o  = data_q;

  `VT_ASSERT(ValidKnown, !$isunknown(valid_o))
  `VT_ASSERT(DataKnownWithValid, valid_o |-> !$isunknown(data_o))

  `VT_COVER(SampleTaken, valid_o)

endmodule
