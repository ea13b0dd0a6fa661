// Shield geometry map images

`include "vt_assert.svh"

module vt_acd_map
  import vt_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  cfg_bus_t                                  cfg_i,
    output code_t                                     read_word_o,
    output logic     [NumMapWords-1:0][DataWidth-1:0] map_o,
    output logic     [NumMapWords-1:0]                double_o
);

  // Encode a constant word for the reset image
  function automatic code_t encode(logic [DataWidth-1:0] data);
    logic [CheckWidth-1:0] check;
    check = '0;
    for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
      if (data[bit_index]) begin
        check ^= HsiaoColumn[bit_index];
      end
    end
    return {check, data};
  endfunction

  localparam code_t ResetCode = encode(DefaultMapWord);

  code_t [NumMapWords-1:0] map_active;
  img_flags_t map_disagree;

  // Hold raw codes, data and check bits together, in one copy
  // The read word leaves unregistered, because the control bank of the unit merges and
  // registers it. The check bits and the scrubber guard these words, so they are not held
  // in three copies and never disagree.
  vt_img_bank #(
      .NumWords      (NumMapWords),
      .Width         (CodeWidth),
      .BaseAddr      (ImgMapBase),
      .ResetValue    (ResetCode),
      .ReadRegistered(1'b0),
      .Copies        (1)
  ) u_bank (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .other_rdata_i('0),
      .cfg_rdata_o  (read_word_o),
      .active_o     (map_active),
      .disagree_o   (map_disagree)
  );

  logic unused_disagree;
  assign unused_disagree = ^map_disagree;

  // Decode every active word
  for (genvar word = 0; word < NumMapWords; word++) begin : gen_decode
    logic single;

    vt_secded_dec u_dec (
        .code_i  (map_active[word]),
        .data_o  (map_o[word]),
        .single_o(single),
        .double_o(double_o[word])
    );

    logic unused_single;
    assign unused_single = single;
  end

  // Check the active image is always known
  `VT_ASSERT(ActiveKnown, !$isunknown(map_active))

endmodule
