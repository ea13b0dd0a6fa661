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

  localparam int unsigned NumImages = 3;
  localparam int unsigned WordIdxWidth = (NumMapWords > 1) ? $clog2(NumMapWords) : 1;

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

  img_addr_t                                   cfg_offset;
  logic      [WordIdxWidth-1:0]                cfg_index;
  logic                                        cfg_own;
  logic                                        cfg_write;
  logic      [   NumImages-1:0]                image_hit;
  logic      [ NumMapWords-1:0][NumImages-1:0] map_image_write;
  code_t     [ NumMapWords-1:0][NumImages-1:0] map_image;
  code_t     [ NumMapWords-1:0]                map_active;

  // Decode the bus address
  assign cfg_offset = cfg_i.addr - ImgMapBase;
  assign cfg_index = cfg_offset[WordIdxWidth-1:0];
  assign cfg_own = img_in_range(cfg_i.addr, ImgMapBase, NumMapWords);
  assign cfg_write = cfg_i.wr && cfg_own;

  always_comb begin
    for (int unsigned img = 0; img < NumImages; img++) begin
      image_hit[img] = cfg_i.img == img_sel_e'(img);
    end
  end

  // Write raw codes, copy data and check bits together
  for (genvar word = 0; word < NumMapWords; word++) begin : gen_word
    assign map_image_write[word] = (cfg_write && cfg_index == WordIdxWidth'(word)) ? image_hit : '0;

    vt_img_word #(
        .Width     (CodeWidth),
        .ResetValue(ResetCode)
    ) u_word (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .write_i  (map_image_write[word]),
        .wdata_i  (cfg_i.wdata),
        .commit_i (cfg_i.commit),
        .restore_i(cfg_i.restore),
        .image_o  (map_image[word])
    );

    assign map_active[word] = map_image[word][ImgActive];
  end

  // Select the raw word for a bus read
  always_comb begin
    read_word_o = '0;
    for (int unsigned word = 0; word < NumMapWords; word++) begin
      if (cfg_i.rd && cfg_own && cfg_index == WordIdxWidth'(word)) begin
        unique case (cfg_i.img)
          ImgStaging:  read_word_o = map_image[word][ImgStaging];
          ImgActive:   read_word_o = map_image[word][ImgActive];
          ImgLastGood: read_word_o = map_image[word][ImgLastGood];
          default:     read_word_o = '0;
        endcase
      end
    end
  end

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

  logic unused_offset;
  assign unused_offset = ^cfg_offset;

  // Check that no write meets a copy
  `VT_ASSERT(NoWriteOnSwitch, (cfg_i.commit || cfg_i.restore) |-> !cfg_write)

  // Check the active image is always known
  `VT_ASSERT(ActiveKnown, !$isunknown(map_active))

endmodule
