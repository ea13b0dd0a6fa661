// Image CRC-32 step

`include "vt_assert.svh"

module vt_cfg_crc
  import vt_pkg::*;
(
    input  logic [DataWidth-1:0] crc_i,
    input  logic [DataWidth-1:0] data_i,
    output logic [DataWidth-1:0] crc_o
);

  localparam logic [DataWidth-1:0] Polynomial = 32'hEDB8_8320;

  // Shift in one word, bit 0 first
  always_comb begin
    crc_o = crc_i;
    for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
      if (crc_o[0] ^ data_i[bit_index]) begin
        crc_o = (crc_o >> 1) ^ Polynomial;
      end else begin
        crc_o = crc_o >> 1;
      end
    end
  end

endmodule
