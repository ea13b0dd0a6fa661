// Three-copy cell

module vt_tmr_cell
  import vt_pkg::*;
#(
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  copy_mask_t                            write_i,
    input  logic       [    Width-1:0]            wdata_i,
    input  logic                                  load_i,
    input  logic       [NumCopies-1:0][Width-1:0] source_i,
    output logic       [NumCopies-1:0][Width-1:0] copies_o,
    output logic       [    Width-1:0]            value_o,
    output logic                                  disagree_o
);

  logic [NumCopies-1:0][Width-1:0] copies;

  // Hold each copy with its own voter
  for (genvar copy = 0; copy < NumCopies; copy++) begin : gen_copy
    vt_tmr_copy #(
        .Width     (Width),
        .ResetValue(ResetValue)
    ) u_copy (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .write_i (write_i[copy]),
        .wdata_i (wdata_i),
        .load_i  (load_i),
        .source_i(source_i),
        .copies_i(copies),
        .value_o (copies[copy])
    );
  end

  // Present the vote to every reader
  assign value_o = (copies[0] & copies[1]) | (copies[1] & copies[2]) | (copies[0] & copies[2]);
  assign copies_o = copies;

  // Flag a copy that differs from another
  assign disagree_o = |((copies[0] ^ copies[1]) | (copies[1] ^ copies[2]));

endmodule
