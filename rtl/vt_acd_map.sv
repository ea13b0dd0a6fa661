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

  code_t [NumMapWords-1:0] staging_d, staging_q;
  code_t [NumMapWords-1:0] active_d, active_q;
  code_t [NumMapWords-1:0] last_good_d, last_good_q;

  img_addr_t                    cfg_offset;
  logic      [WordIdxWidth-1:0] cfg_index;
  logic                         cfg_own;
  logic                         cfg_write;

  // Decode the bus address
  assign cfg_offset = cfg_i.addr - ImgMapBase;
  assign cfg_index = cfg_offset[WordIdxWidth-1:0];
  assign cfg_own = img_in_range(cfg_i.addr, ImgMapBase, NumMapWords);
  assign cfg_write = cfg_i.wr && cfg_own;

  // Write raw codes, copy data and check bits together
  always_comb begin
    staging_d   = staging_q;
    active_d    = active_q;
    last_good_d = last_good_q;

    if (cfg_write && cfg_i.img == ImgStaging) begin
      staging_d[cfg_index] = cfg_i.wdata;
    end

    if (cfg_i.commit) begin
      last_good_d = active_q;
      active_d    = staging_q;
    end else if (cfg_i.restore) begin
      active_d = last_good_q;
    end else begin
      if (cfg_write && cfg_i.img == ImgActive) begin
        active_d[cfg_index] = cfg_i.wdata;
      end
      if (cfg_write && cfg_i.img == ImgLastGood) begin
        last_good_d[cfg_index] = cfg_i.wdata;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staging_q   <= {NumMapWords{ResetCode}};
      active_q    <= {NumMapWords{ResetCode}};
      last_good_q <= {NumMapWords{ResetCode}};
    end else begin
      staging_q   <= staging_d;
      active_q    <= active_d;
      last_good_q <= last_good_d;
    end
  end

  // Select the raw word for a bus read
  always_comb begin
    read_word_o = '0;
    for (int unsigned word = 0; word < NumMapWords; word++) begin
      if (cfg_i.rd && cfg_own && cfg_index == WordIdxWidth'(word)) begin
        unique case (cfg_i.img)
          ImgStaging:  read_word_o = staging_q[word];
          ImgActive:   read_word_o = active_q[word];
          ImgLastGood: read_word_o = last_good_q[word];
          default:     read_word_o = '0;
        endcase
      end
    end
  end

  // Decode every active word
  for (genvar word = 0; word < NumMapWords; word++) begin : gen_decode
    logic single;

    vt_secded_dec u_dec (
        .code_i  (active_q[word]),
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
  `VT_ASSERT(ActiveKnown, !$isunknown(active_q))

endmodule
