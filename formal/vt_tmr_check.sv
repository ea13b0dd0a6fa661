// Three-copy cell and word checks

`include "vt_assert.svh"

module vt_tmr_cell_check
  import vt_pkg::*;
#(
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input copy_mask_t                            write_i,
    input logic       [    Width-1:0]            wdata_i,
    input logic                                  load_i,
    input logic       [NumCopies-1:0][Width-1:0] source_i,
    input logic       [NumCopies-1:0][Width-1:0] copies_o,
    input logic       [    Width-1:0]            value_o,
    input logic                                  disagree_o
);

  logic [Width-1:0] source_vote;
  logic [Width-1:0] expected_q;
  logic outvoting_write, partial_write, settled, copies_differ, copies_expected;

  // Classify the write
  // Two written copies outvote the third, so such a write sets the value as a full one does.
  assign source_vote = (source_i[0] & source_i[1]) | (source_i[1] & source_i[2]) |
                       (source_i[0] & source_i[2]);
  assign outvoting_write = $countones(write_i) >= 2;
  assign partial_write = write_i != '0 && write_i != AllCopies;
  assign settled = load_i || !partial_write;

  // Follow the value with one register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= ResetValue;
    end else if (load_i) begin
      expected_q <= source_vote;
    end else if (outvoting_write) begin
      expected_q <= wdata_i;
    end
  end

  assign copies_differ = copies_o[0] != copies_o[1] || copies_o[1] != copies_o[2];
  assign copies_expected = copies_o[0] == expected_q && copies_o[1] == expected_q &&
                           copies_o[2] == expected_q;

`ifdef FORMAL
  logic settled_q = 1'b0;

  // Remember a tick that left every copy written alike
  always_ff @(posedge clk_i) settled_q <= rst_ni && settled;

  // Check the vote, the flag and the repair
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      CellValueFollowsModel : assert (value_o == expected_q);
      CellFlagsDisagreement : assert (disagree_o == copies_differ);
      CellCopiesAgreeNextTick : assert (!settled_q || copies_expected);
    end
  end
`else
  // Check the vote, the flag and the repair
  `VT_ASSERT(CellValueFollowsModel, value_o == expected_q)
  `VT_ASSERT(CellFlagsDisagreement, disagree_o == copies_differ)
  `VT_ASSERT(CellCopiesAgreeNextTick, settled |=> copies_expected)
`endif

endmodule

module vt_img_word_check
  import vt_pkg::*;
#(
    parameter int unsigned Width = DataWidth,
    parameter logic [Width-1:0] ResetValue = '0,
    parameter logic [Width-1:0] DefinedBits = '1,
    parameter int unsigned Copies = NumCopies
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input img_flags_t                            write_i,
    input logic       [    Width-1:0]            wdata_i,
    input copy_mask_t                            copies_i,
    input logic                                  commit_i,
    input logic                                  restore_i,
    input logic       [NumImages-1:0][Width-1:0] image_o,
    input img_flags_t                            disagree_o
);

  logic [NumImages-1:0][Width-1:0] expected_q, expected_d;
  img_flags_t outvoting_write, partial_write, load, settled;

  // Classify the writes of each image
  // A word of one copy takes every write whole, and its flags stay low.
  always_comb begin
    load = '0;
    load[ImgActive] = commit_i || restore_i;
    load[ImgLastGood] = commit_i;
    for (int unsigned img = 0; img < NumImages; img++) begin
      outvoting_write[img] = write_i[img] && (Copies == 1 || $countones(copies_i) >= 2);
      partial_write[img] = write_i[img] && Copies != 1 && copies_i != AllCopies;
    end
    settled = load | ~partial_write;
  end

  // Follow each image with one register, the switch over the write
  always_comb begin
    expected_d = expected_q;
    for (int unsigned img = 0; img < NumImages; img++) begin
      if (outvoting_write[img]) expected_d[img] = wdata_i & DefinedBits;
    end
    if (commit_i) begin
      expected_d[ImgActive]   = expected_q[ImgStaging];
      expected_d[ImgLastGood] = expected_q[ImgActive];
    end else if (restore_i) begin
      expected_d[ImgActive] = expected_q[ImgLastGood];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= {NumImages{ResetValue & DefinedBits}};
    end else begin
      expected_q <= expected_d;
    end
  end

`ifdef FORMAL
  img_flags_t settled_q = '0;

  // Remember the images that every copy took alike
  always_ff @(posedge clk_i) settled_q <= rst_ni ? settled : '0;

  // Check the images, the repair and the flags of a single copy
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      WordImagesFollowModel : assert (image_o == expected_q);
      WordCopiesAgreeNextTick : assert ((disagree_o & settled_q) == '0);
      WordSingleNeverDisagrees : assert (Copies != 1 || disagree_o == '0);
    end
  end
`else
  // Check the images, the repair and the flags of a single copy
  `VT_ASSERT(WordImagesFollowModel, image_o == expected_q)
  `VT_ASSERT(WordSingleNeverDisagrees, Copies != 1 || disagree_o == '0)

  for (genvar img = 0; img < NumImages; img++) begin : gen_image
    `VT_ASSERT(WordCopiesAgreeNextTick, settled[img] |=> !disagree_o[img])
  end
`endif

endmodule
