// Formal harnesses of the three-copy cell and word

module vt_tmr_cell_formal
  import vt_pkg::*;
#(
    parameter int unsigned Width = 2,
    parameter logic [Width-1:0] ResetValue = Width'(1)
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input copy_mask_t                            write_i,
    input logic       [    Width-1:0]            wdata_i,
    input logic                                  load_i,
    input logic       [NumCopies-1:0][Width-1:0] source_i
);

  logic [NumCopies-1:0][Width-1:0] copies;
  logic [Width-1:0] value;
  logic disagree;

  // Reset on the first tick only
  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  always_comb assume (rst_ni == started);

  vt_tmr_cell #(
      .Width     (Width),
      .ResetValue(ResetValue)
  ) u_cell (
      .clk_i,
      .rst_ni,
      .write_i,
      .wdata_i,
      .load_i,
      .source_i,
      .copies_o  (copies),
      .value_o   (value),
      .disagree_o(disagree)
  );

  vt_tmr_cell_check #(
      .Width     (Width),
      .ResetValue(ResetValue)
  ) u_check (
      .clk_i,
      .rst_ni,
      .write_i,
      .wdata_i,
      .load_i,
      .source_i,
      .copies_o  (copies),
      .value_o   (value),
      .disagree_o(disagree)
  );

  // Reach a one-copy write that the next tick repairs, and one that a load overrides
  logic one_copy_q = 1'b0;

  always_ff @(posedge clk_i) one_copy_q <= rst_ni && $countones(write_i) == 1 && !load_i;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      OneCopyRepaired : cover (one_copy_q && disagree && write_i == '0 && !load_i);
      LoadOverWrite : cover ($countones(write_i) == 1 && load_i && source_i[0] != wdata_i);
    end
  end

endmodule

module vt_img_word_formal
  import vt_pkg::*;
#(
    parameter int unsigned Width = 4,
    parameter logic [Width-1:0] ResetValue = 4'b1001,
    parameter logic [Width-1:0] DefinedBits = 4'b1011
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input img_flags_t             write_i,
    input logic       [Width-1:0] wdata_i,
    input copy_mask_t             copies_i,
    input logic                   commit_i,
    input logic                   restore_i
);

  logic [NumImages-1:0][Width-1:0] image, single_image;
  img_flags_t disagree, single_disagree;

  // Reset on the first tick only
  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  always_comb assume (rst_ni == started);

  // Write one image a tick and name at least one copy, as the banks do
  always_comb begin
    assume ($countones(write_i) <= 1);
    assume (write_i == '0 || copies_i != '0);
  end

  // Hold the word in three copies and, beside it, in one
  vt_img_word #(
      .Width      (Width),
      .ResetValue (ResetValue),
      .DefinedBits(DefinedBits),
      .Copies     (NumCopies)
  ) u_word (
      .clk_i,
      .rst_ni,
      .write_i,
      .wdata_i,
      .copies_i,
      .commit_i,
      .restore_i,
      .image_o   (image),
      .disagree_o(disagree)
  );

  vt_img_word_check #(
      .Width      (Width),
      .ResetValue (ResetValue),
      .DefinedBits(DefinedBits),
      .Copies     (NumCopies)
  ) u_check (
      .clk_i,
      .rst_ni,
      .write_i,
      .wdata_i,
      .copies_i,
      .commit_i,
      .restore_i,
      .image_o   (image),
      .disagree_o(disagree)
  );

  vt_img_word #(
      .Width      (Width),
      .ResetValue (ResetValue & DefinedBits),
      .DefinedBits('1),
      .Copies     (1)
  ) u_single (
      .clk_i,
      .rst_ni,
      .write_i,
      .wdata_i,
      .copies_i,
      .commit_i,
      .restore_i,
      .image_o   (single_image),
      .disagree_o(single_disagree)
  );

  vt_img_word_check #(
      .Width      (Width),
      .ResetValue (ResetValue & DefinedBits),
      .DefinedBits('1),
      .Copies     (1)
  ) u_single_check (
      .clk_i,
      .rst_ni,
      .write_i,
      .wdata_i,
      .copies_i,
      .commit_i,
      .restore_i,
      .image_o   (single_image),
      .disagree_o(single_disagree)
  );

  // Flag exactly the images whose copies differ
  logic [NumImages-1:0][NumCopies-1:0][$countones(DefinedBits)-1:0] stored_copies;

  assign stored_copies = u_word.gen_copies.stored_copies;

  always_comb begin
    if (rst_ni) begin
      for (int unsigned img = 0; img < NumImages; img++) begin
        assert (disagree[img] == (stored_copies[img][0] != stored_copies[img][1] ||
                                  stored_copies[img][1] != stored_copies[img][2]));
      end
    end
  end

  // Reach a commit and a restore right behind a one-copy write to their source
  img_flags_t one_copy_q = '0;

  always_ff @(posedge clk_i) one_copy_q <= (rst_ni && $countones(copies_i) == 1) ? write_i : '0;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      CommitOverUpsetStaging : cover (one_copy_q[ImgStaging] && disagree[ImgStaging] && commit_i &&
                                      image[ImgStaging] != image[ImgActive]);
      RestoreOverUpsetLastGood : cover (one_copy_q[ImgLastGood] && disagree[ImgLastGood] &&
                                        restore_i && !commit_i &&
                                        image[ImgLastGood] != image[ImgActive]);
    end
  end

endmodule
