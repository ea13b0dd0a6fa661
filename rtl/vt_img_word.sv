// Three-image word

`include "vt_assert.svh"

module vt_img_word
  import vt_pkg::*;
#(
    parameter int unsigned Width = DataWidth,
    parameter logic [Width-1:0] ResetValue = '0,
    localparam int unsigned NumImages = 3
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic [NumImages-1:0]            write_i,
    input  logic [    Width-1:0]            wdata_i,
    input  logic                            commit_i,
    input  logic                            restore_i,
    output logic [NumImages-1:0][Width-1:0] image_o
);

  logic [Width-1:0] staging_q;
  logic [Width-1:0] active_q;
  logic [Width-1:0] last_good_q;

  // Update the staging copy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staging_q <= ResetValue;
    end else if (write_i[ImgStaging]) begin
      staging_q <= wdata_i;
    end
  end

  // Update the active copy, the switch first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= ResetValue;
    end else if (commit_i) begin
      active_q <= staging_q;
    end else if (restore_i) begin
      active_q <= last_good_q;
    end else if (write_i[ImgActive]) begin
      active_q <= wdata_i;
    end
  end

  // Update the last-good copy, the switch first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_good_q <= ResetValue;
    end else if (commit_i) begin
      last_good_q <= active_q;
    end else if (write_i[ImgLastGood]) begin
      last_good_q <= wdata_i;
    end
  end

  assign image_o[ImgStaging]  = staging_q;
  assign image_o[ImgActive]   = active_q;
  assign image_o[ImgLastGood] = last_good_q;

  // Check one write per tick
  `VT_ASSERT(OneImageWritten, $onehot0(write_i))

endmodule
