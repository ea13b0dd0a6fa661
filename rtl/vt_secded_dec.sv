// SEC-DED decoder

`include "vt_assert.svh"

module vt_secded_dec
  import vt_pkg::*;
(
    input  code_t                 code_i,
    output logic  [DataWidth-1:0] data_o,
    output logic                  single_o,
    output logic                  double_o
);

  logic [ DataWidth-1:0] data_in;
  logic [CheckWidth-1:0] check_in;
  logic [CheckWidth-1:0] syndrome;
  logic [ DataWidth-1:0] flip;
  logic                  check_bit_error;

  assign data_in  = code_i[DataWidth-1:0];
  assign check_in = code_i[CodeWidth-1:DataWidth];

  // Recompute the check bits and form the syndrome
  always_comb begin
    syndrome = check_in;
    for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
      if (data_in[bit_index]) begin
        syndrome ^= HsiaoColumn[bit_index];
      end
    end
  end

  // Locate a single data-bit error
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
      flip[bit_index] = syndrome == HsiaoColumn[bit_index];
    end
  end

  assign check_bit_error = $onehot(syndrome);
  assign data_o = data_in ^ flip;
  assign single_o = check_bit_error || (flip != '0);
  assign double_o = (syndrome != '0) && !single_o;

  // Check that no data column can pass for a check-bit error
  for (genvar column = 0; column < DataWidth; column++) begin : gen_matrix_check
    `VT_ASSERT_INIT(ColumnOddWeight, $countones(HsiaoColumn[column]) % 2 == 1)
    `VT_ASSERT_INIT(ColumnNotCheckBit, !$onehot(HsiaoColumn[column]))
  end

endmodule
