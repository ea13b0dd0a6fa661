// Three-image word

`include "vt_assert.svh"

module vt_img_word
  import vt_pkg::*;
#(
    parameter int unsigned Width = DataWidth,
    parameter logic [Width-1:0] ResetValue = '0,
    parameter logic [Width-1:0] DefinedBits = '1,
    parameter int unsigned Copies = NumCopies
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  img_flags_t                            write_i,
    input  logic       [    Width-1:0]            wdata_i,
    input  copy_mask_t                            copies_i,
    input  logic                                  commit_i,
    input  logic                                  restore_i,
    output logic       [NumImages-1:0][Width-1:0] image_o,
    output img_flags_t                            disagree_o
);

  // Reset value of the defined bits, packed to the low end
  function automatic logic [Width-1:0] packed_reset();
    logic [Width-1:0] word;
    int unsigned slot;
    word = '0;
    slot = 0;
    for (int unsigned bit_index = 0; bit_index < Width; bit_index++) begin
      if (DefinedBits[bit_index]) begin
        word[slot] = ResetValue[bit_index];
        slot++;
      end
    end
    return word;
  endfunction

  localparam logic [Width-1:0] PackedReset = packed_reset();

  if (Copies == 1) begin : gen_single
    logic [Width-1:0] staging_q;
    logic [Width-1:0] active_q;
    logic [Width-1:0] last_good_q;

    // Update the staging copy
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        staging_q <= ResetValue & DefinedBits;
      end else if (write_i[ImgStaging]) begin
        staging_q <= wdata_i & DefinedBits;
      end
    end

    // Update the active copy, the switch first
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q <= ResetValue & DefinedBits;
      end else if (commit_i) begin
        active_q <= staging_q;
      end else if (restore_i) begin
        active_q <= last_good_q;
      end else if (write_i[ImgActive]) begin
        active_q <= wdata_i & DefinedBits;
      end
    end

    // Update the last-good copy, the switch first
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_good_q <= ResetValue & DefinedBits;
      end else if (commit_i) begin
        last_good_q <= active_q;
      end else if (write_i[ImgLastGood]) begin
        last_good_q <= wdata_i & DefinedBits;
      end
    end

    assign image_o[ImgStaging]  = staging_q;
    assign image_o[ImgActive]   = active_q;
    assign image_o[ImgLastGood] = last_good_q;
    assign disagree_o           = '0;

    logic unused_copies;
    assign unused_copies = ^copies_i;

  end else begin : gen_copies
    localparam int unsigned Stored = $countones(DefinedBits);

    logic [NumImages-1:0][   Stored-1:0]             stored_value;
    logic [NumImages-1:0][NumCopies-1:0][Stored-1:0] stored_copies;
    logic [NumImages-1:0][NumCopies-1:0][Stored-1:0] source;
    logic [NumImages-1:0]                            load;
    logic [   Stored-1:0]                            stored_wdata;


    // Store the defined bits only
    for (genvar bit_index = 0; bit_index < Width; bit_index++) begin : gen_bit
      localparam int unsigned Slot = $countones(DefinedBits & ~({Width{1'b1}} << bit_index));

      if (DefinedBits[bit_index]) begin : gen_stored
        assign stored_wdata[Slot] = wdata_i[bit_index];
        for (genvar img = 0; img < NumImages; img++) begin : gen_image_bit
          assign image_o[img][bit_index] = stored_value[img][Slot];
        end
      end else begin : gen_undefined
        for (genvar img = 0; img < NumImages; img++) begin : gen_image_bit
          assign image_o[img][bit_index] = 1'b0;
        end
      end
    end

    // Copy staging into active and active into last-good on a commit, last-good into active on
    // a restore, each copy through its own voter
    assign load[ImgStaging]    = 1'b0;
    assign load[ImgActive]     = commit_i || restore_i;
    assign load[ImgLastGood]   = commit_i;
    assign source[ImgStaging]  = stored_copies[ImgStaging];
    assign source[ImgActive]   = commit_i ? stored_copies[ImgStaging] : stored_copies[ImgLastGood];
    assign source[ImgLastGood] = stored_copies[ImgActive];

    for (genvar img = 0; img < NumImages; img++) begin : gen_image
      vt_tmr_cell #(
          .Width     (Stored),
          .ResetValue(PackedReset[Stored-1:0])
      ) u_cell (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .write_i   (write_i[img] ? copies_i : '0),
          .wdata_i   (stored_wdata),
          .load_i    (load[img]),
          .source_i  (source[img]),
          .copies_o  (stored_copies[img]),
          .value_o   (stored_value[img]),
          .disagree_o(disagree_o[img])
      );
    end

    logic unused_wdata;
    assign unused_wdata = ^(wdata_i & ~DefinedBits);

    `VT_ASSERT_INIT(StoredBitsExist, Stored > 0)
    `VT_ASSERT(CopiesNamed, (write_i != '0) |-> (copies_i != '0))
  end

  // Check one write per tick
  `VT_ASSERT(OneImageWritten, $onehot0(write_i))

endmodule
