// One copy of a three-copy cell

// Synthesis keeps every instance whole, so that no two copies of a cell and no two of their
// voters are merged, although they have the same inputs and the same function.
(* keep_hierarchy *)
module vt_tmr_copy
  import vt_pkg::*;
#(
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            write_i,
    input  logic [    Width-1:0]            wdata_i,
    input  logic                            load_i,
    input  logic [NumCopies-1:0][Width-1:0] source_i,
    input  logic [NumCopies-1:0][Width-1:0] copies_i,
    output logic [    Width-1:0]            value_o
);

  logic [NumCopies-1:0][Width-1:0] ballot;
  logic [    Width-1:0]            vote;
  logic [    Width-1:0]            value_q;

  // Vote the source's copies at a switch, and the cell's own copies otherwise
  assign ballot = load_i ? source_i : copies_i;
  assign vote   = (ballot[0] & ballot[1]) | (ballot[1] & ballot[2]) | (ballot[0] & ballot[2]);

  // Load the switch, else the write, else refresh from the vote
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q <= ResetValue;
    end else if (write_i && !load_i) begin
      value_q <= wdata_i;
    end else begin
      value_q <= vote;
    end
  end

  assign value_o = value_q;

endmodule
