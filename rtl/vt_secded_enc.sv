// SEC-DED encoder

`include "vt_assert.svh"

module vt_secded_enc
  import vt_pkg::*;
(
    input  logic  [DataWidth-1:0] data_i,
    output code_t                 code_o
);

  logic [CheckWidth-1:0] check;

  // Fold every set data bit's column into the check bits
  always_comb begin
    check = '0;
    for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
      if (data_i[bit_index]) begin
        check ^= HsiaoColumn[bit_index];
      end
    end
  end

  assign code_o = {check, data_i};

  // Check the matrix, odd weight and every column distinct
  for (genvar column = 0; column < DataWidth; column++) begin : gen_matrix_check
    `VT_ASSERT_INIT(ColumnOddWeight, $countones(HsiaoColumn[column]) % 2 == 1)
    for (genvar other = column + 1; other < DataWidth; other++) begin : gen_pair
      `VT_ASSERT_INIT(ColumnDistinct, HsiaoColumn[column] != HsiaoColumn[other])
    end
  end

endmodule
