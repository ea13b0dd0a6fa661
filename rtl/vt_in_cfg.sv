// Channel settings images

`include "vt_assert.svh"

module vt_in_cfg
  import vt_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  cfg_bus_t                                      cfg_i,
    output code_t                                         cfg_rdata_o,
    output logic       [    NumLines-1:0]                 mask_o,
    output logic       [    NumLines-1:0][DelayWidth-1:0] delay_o,
    output in_class_t  [NumInClasses-1:0]                 class_o,
    output in_class_t  [NumInClasses-1:0]                 class_next_o,
    output logic       [    NumLines-1:0]                 restart_o,
    output img_flags_t                                    disagree_o
);

  localparam in_class_t DefaultClass = in_class_t'(DefaultInClass);

  typedef logic [DelayWidth-1:0] delay_t;
  typedef logic [TrkStretchWidth-1:0] stretch_t;
  typedef logic [FilterWidth-1:0] filter_t;
  typedef logic [AgeWidth-1:0] threshold_t;
  typedef logic [DataWidth-1:0] word_t;

  localparam int unsigned ClassBits = AgeWidth + FilterWidth + TrkStretchWidth;
  localparam logic [ClassBits-1:0] DefaultClassBits = {
    DefaultClass.stale_threshold, DefaultClass.filter_len, DefaultClass.stretch
  };

  localparam int unsigned NumLineWords = NumMaskWords + NumDelayWords;

  typedef logic [ClassBits-1:0] class_bits_t;

  // Count the bits that a mask or delay word stores
  function automatic int unsigned line_word_bits(int unsigned word);
    if (word == NumMaskWords - 1) return NumLines - word * DataWidth;
    if (word == NumLineWords - 1) return NumLines * DelayWidth - (word - NumMaskWords) * DataWidth;
    return DataWidth;
  endfunction

  // Image words and fields
  word_t       [    NumImages-1:0][ NumLineWords-1:0] line_word;
  word_t       [    NumImages-1:0][ NumMaskWords-1:0] mask_word;
  word_t       [    NumImages-1:0][NumDelayWords-1:0] delay_word;
  word_t       [    NumImages-1:0][ NumInClasses-1:0] class_word;
  delay_t      [    NumImages-1:0][     NumLines-1:0] delay_image;
  class_bits_t [ NumInClasses-1:0][    NumImages-1:0] class_image;
  class_bits_t [ NumInClasses-1:0]                    class_next;
  img_flags_t  [ NumLineWords-1:0]                    line_disagree;
  img_flags_t  [ NumInClasses-1:0]                    class_disagree;

  // Decode the bus address
  logic        [    NumImages-1:0]                    image_hit;
  logic        [ NumLineWords-1:0][    NumImages-1:0] line_write;
  logic        [ NumInClasses-1:0][    NumImages-1:0] class_write;
  logic        [ NumMaskWords-1:0]                    mask_word_hit;
  logic        [NumDelayWords-1:0]                    delay_word_hit;
  logic        [ NumLineWords-1:0]                    line_word_hit;
  logic        [ NumInClasses-1:0]                    class_word_hit;
  word_t                                              wdata;
  class_bits_t                                        class_wdata;
  // Reserved bits of a class word are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  in_class_t                                          wclass;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned img = 0; img < NumImages; img++) begin
      image_hit[img] = cfg_i.img == img_sel_e'(img);
    end
    for (int unsigned w = 0; w < NumMaskWords; w++) begin
      mask_word_hit[w] = cfg_i.addr == ImgMaskBase + img_addr_t'(w);
    end
    for (int unsigned w = 0; w < NumDelayWords; w++) begin
      delay_word_hit[w] = cfg_i.addr == ImgDelayBase + img_addr_t'(w);
    end
    for (int unsigned k = 0; k < NumInClasses; k++) begin
      class_word_hit[k] = cfg_i.addr == ImgInClassBase + img_addr_t'(k);
    end
  end

  assign line_word_hit = {delay_word_hit, mask_word_hit};
  assign wdata = cfg_i.wdata[DataWidth-1:0];
  assign wclass = in_class_t'(wdata);
  assign class_wdata = {wclass.stale_threshold, wclass.filter_len, wclass.stretch};

  // Hold the mask words, then the delay words
  // The last word of each region stores only the lines it holds, and its padding reads back
  // as zeros.
  for (genvar w = 0; w < NumLineWords; w++) begin : gen_line
    localparam int unsigned Bits = line_word_bits(w);

    logic [NumImages-1:0][Bits-1:0] image;

    assign line_write[w] = (cfg_i.wr && line_word_hit[w]) ? image_hit : '0;

    vt_img_word #(
        .Width      (Bits),
        .ResetValue ('0),
        .DefinedBits('1),
        .Copies     (NumCopies)
    ) u_word (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .write_i   (line_write[w]),
        .wdata_i   (wdata[Bits-1:0]),
        .copies_i  (cfg_i.copies),
        .commit_i  (cfg_i.commit),
        .restore_i (cfg_i.restore),
        .image_o   (image),
        .disagree_o(line_disagree[w])
    );

    for (genvar img = 0; img < NumImages; img++) begin : gen_image
      assign line_word[img][w] = word_t'(image[img]);
    end
  end

  // Split the regions, and the delays by line
  for (genvar img = 0; img < NumImages; img++) begin : gen_region
    assign mask_word[img]   = line_word[img][NumMaskWords-1:0];
    assign delay_word[img]  = line_word[img][NumLineWords-1:NumMaskWords];
    assign delay_image[img] = (NumLines * DelayWidth)'(delay_word[img]);
  end

  // Hold the class words
  for (genvar k = 0; k < NumInClasses; k++) begin : gen_class
    assign class_write[k] = (cfg_i.wr && class_word_hit[k]) ? image_hit : '0;

    vt_img_word #(
        .Width      (ClassBits),
        .ResetValue (DefaultClassBits),
        .DefinedBits('1),
        .Copies     (NumCopies)
    ) u_word (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .write_i   (class_write[k]),
        .wdata_i   (class_wdata),
        .copies_i  (cfg_i.copies),
        .commit_i  (cfg_i.commit),
        .restore_i (cfg_i.restore),
        .image_o   (class_image[k]),
        .disagree_o(class_disagree[k])
    );

    for (genvar img = 0; img < NumImages; img++) begin : gen_image
      threshold_t threshold;
      filter_t    filter;
      stretch_t   stretch;

      assign {threshold, filter, stretch} = class_image[k][img];
      assign class_word[img][k] = {11'd0, threshold, 1'b0, filter, stretch};
    end
  end

  // Restart channels whose delay the switch changes
  always_comb begin
    for (int unsigned c = 0; c < NumLines; c++) begin
      restart_o[c] = (cfg_i.commit && delay_image[ImgStaging][c] != delay_image[ImgActive][c]) ||
                     (!cfg_i.commit && cfg_i.restore &&
                      delay_image[ImgLastGood][c] != delay_image[ImgActive][c]);
    end
  end

  // Form the active class words of the next tick
  // A write that names one copy leaves the vote, so the class word in use stays.
  logic write_wins_vote;

  assign write_wins_vote = copies_decide_vote(cfg_i.copies);

  always_comb begin
    for (int unsigned k = 0; k < NumInClasses; k++) begin
      if (cfg_i.commit) begin
        class_next[k] = class_image[k][ImgStaging];
      end else if (cfg_i.restore) begin
        class_next[k] = class_image[k][ImgLastGood];
      end else if (class_write[k][ImgActive] && write_wins_vote) begin
        class_next[k] = class_wdata;
      end else begin
        class_next[k] = class_image[k][ImgActive];
      end
    end
  end

  // Flag the images whose copies differ in any word
  always_comb begin
    disagree_o = '0;
    for (int unsigned w = 0; w < NumLineWords; w++) begin
      disagree_o |= line_disagree[w];
    end
    for (int unsigned k = 0; k < NumInClasses; k++) begin
      disagree_o |= class_disagree[k];
    end
  end

  // Drive the datapath from the active image, and its next state for the limits
  assign mask_o  = NumLines'(mask_word[ImgActive]);
  assign delay_o = delay_image[ImgActive];

  always_comb begin
    for (int unsigned k = 0; k < NumInClasses; k++) begin
      class_o[k] = '0;
      {class_o[k].stale_threshold, class_o[k].filter_len, class_o[k].stretch} =
          class_image[k][ImgActive];
      class_next_o[k] = '0;
      {class_next_o[k].stale_threshold, class_next_o[k].filter_len, class_next_o[k].stretch} =
          class_next[k];
    end
  end

  // Select the word in each region on the read tick
  word_t read_mask_d, read_mask_q;
  word_t read_delay_d, read_delay_q;
  word_t read_class_d, read_class_q;

  always_comb begin
    read_mask_d  = '0;
    read_delay_d = '0;
    read_class_d = '0;
    for (int unsigned img = 0; img < NumImages; img++) begin
      if (cfg_i.rd && image_hit[img]) begin
        for (int unsigned w = 0; w < NumMaskWords; w++) begin
          read_mask_d |= mask_word_hit[w] ? mask_word[img][w] : '0;
        end
        for (int unsigned w = 0; w < NumDelayWords; w++) begin
          read_delay_d |= delay_word_hit[w] ? delay_word[img][w] : '0;
        end
        for (int unsigned k = 0; k < NumInClasses; k++) begin
          read_class_d |= class_word_hit[k] ? class_word[img][k] : '0;
        end
      end
    end
  end

  // Merge the regions on the next tick
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_mask_q  <= '0;
      read_delay_q <= '0;
      read_class_q <= '0;
      cfg_rdata_o  <= '0;
    end else begin
      read_mask_q  <= read_mask_d;
      read_delay_q <= read_delay_d;
      read_class_q <= read_class_d;
      cfg_rdata_o  <= {{CheckWidth{1'b0}}, read_mask_q | read_delay_q | read_class_q};
    end
  end

  // Bus invariants
  `VT_ASSERT(OneSwitchKind, !(cfg_i.commit && cfg_i.restore))
  `VT_ASSERT(OneOperation, !(cfg_i.rd && cfg_i.wr))
  `VT_ASSERT(ReadWithoutCheckBits, cfg_rdata_o[CodeWidth-1:DataWidth] == '0)
  `VT_ASSERT(QuietWithoutRead, !$past(cfg_i.rd, CfgReadLatency) |-> cfg_rdata_o == '0)
  `VT_ASSERT(ImageStaysDefined, !$isunknown({line_word, class_image}))

  // Check the next class words against the vote they become
  `VT_ASSERT(ClassNextBecomesActive, 1'b1 |=> class_o == $past(class_next_o))
  `VT_ASSERT(FlagsKnown, !$isunknown(disagree_o))

endmodule
