// Menu settings images

`include "vt_assert.svh"

module vt_menu_image
  import vt_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  cfg_bus_t                         cfg_i,
    output code_t                            cfg_rdata_o,
    output menu_ctrl_t                       ctrl_o,
    output engine_ctrl_t [   NumEngines-1:0] engine_o,
    output code_t        [NumTableWords-1:0] table_o,
    output img_flags_t                       disagree_o
);

  localparam int unsigned CtrlBits = CondWidth + NumSpare + 2 * $bits(cal_src_e);
  localparam int unsigned ScopeBits = $bits(readout_scope_e);
  localparam int unsigned EngineBits = PrescaleWidth + ModeWidth + 1 + FilterMaskWidth + ScopeBits;
  localparam int unsigned EngineIndexWidth = $clog2(NumEngines);
  localparam int unsigned TableIndexWidth = $clog2(NumTableWords);

  typedef logic [CtrlBits-1:0] ctrl_bits_t;
  typedef logic [EngineBits-1:0] engine_bits_t;
  typedef logic [EngineIndexWidth-1:0] engine_index_t;
  typedef logic [TableIndexWidth-1:0] table_index_t;

  // Compute the check bits of a reset word
  function automatic code_t secded_encode(logic [DataWidth-1:0] data);
    logic [CheckWidth-1:0] check;
    check = '0;
    for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
      if (data[bit_index]) begin
        check ^= HsiaoColumn[bit_index];
      end
    end
    return {check, data};
  endfunction

  localparam ctrl_bits_t DefaultCtrlBits = DefaultMenuCtrl[CtrlBits-1:0];
  localparam engine_bits_t DefaultEngineBits = DefaultEngineCtrl[EngineBits-1:0];
  localparam code_t DefaultTableCode = secded_encode(DefaultTableWord);

  // Decode the bus operation
  logic [NumImages-1:0] image_hit;
  logic ctrl_hit;
  logic engine_hit;
  logic table_hit;
  engine_index_t engine_index;
  table_index_t table_index;
  logic switch_copy;

  always_comb begin
    for (int unsigned img = 0; img < NumImages; img++) begin
      image_hit[img] = cfg_i.img == img_sel_e'(img);
    end
  end

  assign ctrl_hit = cfg_i.addr == ImgMenuCtrl;
  assign engine_hit = img_in_range(cfg_i.addr, ImgEngineBase, NumEngines);
  assign table_hit = img_in_range(cfg_i.addr, ImgTableBase, NumTableWords);
  assign engine_index = engine_index_t'(cfg_i.addr - ImgEngineBase);
  assign table_index = table_index_t'(cfg_i.addr - ImgTableBase);
  assign switch_copy = cfg_i.commit || cfg_i.restore;

  // Hold the three images
  logic [NumImages-1:0] ctrl_write;
  logic [NumImages-1:0][CtrlBits-1:0] ctrl_image;
  logic [NumEngines-1:0][NumImages-1:0] engine_write;
  logic [NumEngines-1:0][NumImages-1:0][EngineBits-1:0] engine_image;
  logic [NumTableWords-1:0][NumImages-1:0] table_write;
  logic [NumTableWords-1:0][NumImages-1:0][CodeWidth-1:0] table_image;
  img_flags_t ctrl_disagree;
  img_flags_t [NumEngines-1:0] engine_disagree;
  img_flags_t [NumTableWords-1:0] table_disagree;

  assign ctrl_write = (cfg_i.wr && ctrl_hit) ? image_hit : '0;

  vt_img_word #(
      .Width      (CtrlBits),
      .ResetValue (DefaultCtrlBits),
      .DefinedBits('1),
      .Copies     (NumCopies)
  ) u_ctrl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .write_i   (ctrl_write),
      .wdata_i   (cfg_i.wdata[CtrlBits-1:0]),
      .copies_i  (cfg_i.copies),
      .commit_i  (cfg_i.commit),
      .restore_i (cfg_i.restore),
      .image_o   (ctrl_image),
      .disagree_o(ctrl_disagree)
  );

  for (genvar engine = 0; engine < NumEngines; engine++) begin : gen_engine
    assign engine_write[engine] =
        (cfg_i.wr && engine_hit && engine_index == engine_index_t'(engine)) ? image_hit : '0;

    vt_img_word #(
        .Width      (EngineBits),
        .ResetValue (DefaultEngineBits),
        .DefinedBits('1),
        .Copies     (NumCopies)
    ) u_engine (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .write_i   (engine_write[engine]),
        .wdata_i   (cfg_i.wdata[EngineBits-1:0]),
        .copies_i  (cfg_i.copies),
        .commit_i  (cfg_i.commit),
        .restore_i (cfg_i.restore),
        .image_o   (engine_image[engine]),
        .disagree_o(engine_disagree[engine])
    );

    assign engine_o[engine] = engine_ctrl_t'(DataWidth'(engine_image[engine][ImgActive]));
  end

  for (genvar word = 0; word < NumTableWords; word++) begin : gen_table
    assign table_write[word] =
        (cfg_i.wr && table_hit && table_index == table_index_t'(word)) ? image_hit : '0;

    // Keep the table words in one copy, guarded by their check bits
    vt_img_word #(
        .Width     (CodeWidth),
        .ResetValue(DefaultTableCode),
        .Copies    (1)
    ) u_table (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .write_i   (table_write[word]),
        .wdata_i   (cfg_i.wdata),
        .copies_i  (cfg_i.copies),
        .commit_i  (cfg_i.commit),
        .restore_i (cfg_i.restore),
        .image_o   (table_image[word]),
        .disagree_o(table_disagree[word])
    );

    assign table_o[word] = table_image[word][ImgActive];
  end

  assign ctrl_o = menu_ctrl_t'(DataWidth'(ctrl_image[ImgActive]));

  // Flag the images whose copies differ in any plain word
  always_comb begin
    disagree_o = ctrl_disagree;
    for (int unsigned engine = 0; engine < NumEngines; engine++) begin
      disagree_o |= engine_disagree[engine];
    end
  end

  logic unused_table_disagree;
  assign unused_table_disagree = ^table_disagree;

  // Select the addressed word of every image on the read tick
  logic read_image_valid;
  logic [NumImages-1:0][CodeWidth-1:0] read_word_d;
  logic [NumImages-1:0][CodeWidth-1:0] read_word_q;
  logic [NumImages-1:0] read_image_q;

  always_comb begin
    for (int unsigned img = 0; img < NumImages; img++) begin
      read_word_d[img] = '0;
      if (ctrl_hit) begin
        read_word_d[img] = CodeWidth'(ctrl_image[img]);
      end
      if (engine_hit) begin
        read_word_d[img] = CodeWidth'(engine_image[engine_index][img]);
      end
      if (table_hit) begin
        read_word_d[img] = table_image[table_index][img];
      end
    end
  end

  assign read_image_valid = cfg_i.rd && (ctrl_hit || engine_hit || table_hit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_image_q <= '0;
    end else begin
      read_image_q <= read_image_valid ? image_hit : '0;
    end
  end

  // Hold the words only while a read is in progress
  always_ff @(posedge clk_i) begin
    if (read_image_valid) begin
      read_word_q <= read_word_d;
    end
  end

  // Pick the image on the next tick
  code_t rdata_d;
  code_t rdata_q;

  always_comb begin
    rdata_d = '0;
    for (int unsigned img = 0; img < NumImages; img++) begin
      if (read_image_q[img]) begin
        rdata_d = read_word_q[img];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else begin
      rdata_q <= rdata_d;
    end
  end

  assign cfg_rdata_o = rdata_q;

  // Check the bus protocol
  `VT_ASSERT(ReadOrWrite, !(cfg_i.rd && cfg_i.wr))
  `VT_ASSERT(OneSwitchAtOnce, !(cfg_i.commit && cfg_i.restore))
  `VT_ASSERT(NoImageWriteOnSwitch, switch_copy |-> !(cfg_i.wr && cfg_i.img != ImgStaging))
  `VT_ASSERT(OneImageRead, $onehot0(read_image_q))
  `VT_ASSERT(QuietWithoutRead, !$past(cfg_i.rd, CfgReadLatency) |-> cfg_rdata_o == '0)
  `VT_ASSERT(FlagsKnown, !$isunknown(disagree_o))

endmodule
