// Banked image words

`include "vt_assert.svh"

module vt_img_bank
  import vt_pkg::*;
#(
    parameter int unsigned NumWords = 1,
    parameter int unsigned Width = DataWidth,
    parameter img_addr_t BaseAddr = '0,
    parameter logic [Width-1:0] DefinedBits = '1,
    parameter logic [Width-1:0] ResetValue = '0,
    parameter bit ActiveNext = 1'b0,
    parameter bit ReadRegistered = 1'b1,
    parameter int unsigned Copies = NumCopies,
    localparam int unsigned IndexWidth = (NumWords > 1) ? $clog2(NumWords) : 1
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  cfg_bus_t                             cfg_i,
    input  code_t                                other_rdata_i,
    output code_t                                cfg_rdata_o,
    output logic       [NumWords-1:0][Width-1:0] active_o,
    output img_flags_t                           disagree_o
);

  img_addr_t                                             offset;
  logic       [IndexWidth-1:0]                           index;
  logic                                                  own;
  logic       [  NumWords-1:0]                           word_hit;
  logic       [ NumImages-1:0]                           image_hit;
  logic       [     Width-1:0]                           write_word;
  logic       [  NumWords-1:0][NumImages-1:0]            write;
  logic       [  NumWords-1:0][NumImages-1:0][Width-1:0] image;
  img_flags_t [  NumWords-1:0]                           word_disagree;
  code_t                                                 read_word_d;

  // Decode the bus address
  assign offset = cfg_i.addr - BaseAddr;
  assign index  = offset[IndexWidth-1:0];
  assign own    = img_in_range(cfg_i.addr, BaseAddr, NumWords);

  always_comb begin
    for (int unsigned img = 0; img < NumImages; img++) begin
      image_hit[img] = cfg_i.img == img_sel_e'(img);
    end
  end

  // Keep the defined fields only
  assign write_word = cfg_i.wdata[Width-1:0] & DefinedBits;

  // Hold the images of every word
  // A commit or restore overrides a write to the same image on its tick. The configuration
  // master drops scrubber writes at a switch, so the two never meet in normal operation.
  for (genvar word = 0; word < NumWords; word++) begin : gen_word
    logic [Width-1:0] active;

    assign word_hit[word] = own && (NumWords == 1 || index == IndexWidth'(word));
    assign write[word] = (cfg_i.wr && word_hit[word]) ? image_hit : '0;

    vt_img_word #(
        .Width      (Width),
        .ResetValue (ResetValue),
        .DefinedBits(DefinedBits),
        .Copies     (Copies)
    ) u_word (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .write_i   (write[word]),
        .wdata_i   (write_word),
        .copies_i  (cfg_i.copies),
        .commit_i  (cfg_i.commit),
        .restore_i (cfg_i.restore),
        .image_o   (image[word]),
        .disagree_o(word_disagree[word])
    );

    // Present the word in use on this tick, or on the next one
    if (ActiveNext) begin : gen_next
      logic write_wins_vote;

      // Take a write only where it decides the vote, which needs two of the three copies
      assign write_wins_vote = Copies == 1 || copies_decide_vote(cfg_i.copies);

      always_comb begin
        if (cfg_i.commit) begin
          active = image[word][ImgStaging];
        end else if (cfg_i.restore) begin
          active = image[word][ImgLastGood];
        end else if (write[word][ImgActive] && write_wins_vote) begin
          active = write_word;
        end else begin
          active = image[word][ImgActive];
        end
      end
    end else begin : gen_now
      assign active = image[word][ImgActive];
    end

    assign active_o[word] = active;

    // Check the vote across copy writes
    // The write decodes below exist for these checks only.
`ifndef SYNTHESIS
    if (Copies == NumCopies) begin : gen_copy_check
      logic one_copy_write;
      logic some_copies_write;

      assign one_copy_write = write[word] != '0 && $countones(cfg_i.copies) == 1;
      assign some_copies_write = cfg_i.copies != '0 && cfg_i.copies != AllCopies;

      `VT_ASSERT(OneCopyKeepsVote, one_copy_write |=> $stable(image[word]))
      `VT_ASSERT(OneCopyKeepsActive, one_copy_write |-> active == image[word][ImgActive])

      for (genvar img = 0; img < NumImages; img++) begin : gen_image_check
        `VT_ASSERT(CopyWriteFlagged,
                   write[word][img] && some_copies_write &&
                   write_word != image[word][img] |=> word_disagree[word][img])
      end
    end
`endif

    if (ActiveNext) begin : gen_next_check
      `VT_ASSERT(NextBecomesActive, 1'b1 |=> image[word][ImgActive] == $past(active_o[word]))
    end
  end

  // Flag the images whose copies differ in any word
  always_comb begin
    disagree_o = '0;
    for (int unsigned word = 0; word < NumWords; word++) begin
      disagree_o |= word_disagree[word];
    end
  end

  // Read the word held on the read tick, merged with the unit's other words
  always_comb begin
    read_word_d = other_rdata_i;
    if (cfg_i.rd && own) begin
      unique case (cfg_i.img)
        ImgStaging:  read_word_d[Width-1:0] = image[index][ImgStaging];
        ImgActive:   read_word_d[Width-1:0] = image[index][ImgActive];
        ImgLastGood: read_word_d[Width-1:0] = image[index][ImgLastGood];
        default:     read_word_d = '0;
      endcase
    end
  end

  // Answer two ticks after the read, or pass the word on to a unit that registers it
  if (ReadRegistered) begin : gen_read_flops
    code_t read_word_q;
    code_t cfg_rdata_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_word_q <= '0;
        cfg_rdata_q <= '0;
      end else begin
        read_word_q <= read_word_d;
        cfg_rdata_q <= read_word_q;
      end
    end

    assign cfg_rdata_o = cfg_rdata_q;

    `VT_ASSERT_INIT(ReadLatencyMatches, CfgReadLatency == 2)
    `VT_ASSERT(
        ReadAnswered,
        cfg_rdata_o != '0 |-> $past((cfg_i.rd && own) || other_rdata_i != '0, CfgReadLatency))
  end else begin : gen_read_now
    assign cfg_rdata_o = read_word_d;

    `VT_ASSERT(ReadAnswered, cfg_rdata_o != '0 |-> (cfg_i.rd && own) || other_rdata_i != '0)
  end

  // Unused bus bits
  logic unused_offset;
  assign unused_offset = ^offset;

  if (Width < CodeWidth) begin : gen_unused_wdata
    logic unused_wdata;
    assign unused_wdata = ^cfg_i.wdata[CodeWidth-1:Width];
  end

  `VT_ASSERT_INIT(CopiesKnown, Copies == 1 || Copies == NumCopies)
  `VT_ASSERT_INIT(WordsInImage, int'(BaseAddr) + NumWords <= ImgWords)
  `VT_ASSERT_INIT(ResetValueDefined, (ResetValue & ~DefinedBits) == '0)

  // Check bus operations
  `VT_ASSERT(CfgImageKnown, (cfg_i.wr || cfg_i.rd) |-> cfg_i.img != 2'd3)
  `VT_ASSERT(CfgOneOperation, !(cfg_i.wr && cfg_i.rd))
  `VT_ASSERT(CfgOneSwitch, !(cfg_i.commit && cfg_i.restore))
  `VT_ASSERT(CfgNoWriteOnSwitch, (cfg_i.commit || cfg_i.restore) |-> !(cfg_i.wr && own))

  // Check the strobes and the words
  `VT_ASSERT(OneImageWritten, $onehot0(write))
  `VT_ASSERT(UndefinedBitsZero, (image & {(NumWords * NumImages) {~DefinedBits}}) == '0)

  `VT_COVER(CommitSeen, cfg_i.commit)
  `VT_COVER(RestoreSeen, cfg_i.restore)

endmodule
