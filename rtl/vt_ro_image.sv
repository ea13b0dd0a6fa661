// Readout image word

`include "vt_assert.svh"

module vt_ro_image
  import vt_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  cfg_bus_t                   cfg_i,
    output code_t                      cfg_rdata_o,
    output logic     [WindowWidth-1:0] next_window_len_o,
    output logic     [    NumBusy-1:0] next_busy_enable_o
);

  localparam int unsigned NumImages = 3;
  localparam ro_ctrl_t DefaultWord = ro_ctrl_t'(DefaultRoCtrl);

  logic     [NumImages-1:0] image_hit;
  logic     [NumImages-1:0] image_write;
  ro_ctrl_t [NumImages-1:0] image;
  // Reserved bits of the next word are not presented
  /* verilator lint_off UNUSEDSIGNAL */
  ro_ctrl_t                 active_next;
  /* verilator lint_on UNUSEDSIGNAL */
  ro_ctrl_t                 write_word;
  ro_ctrl_t                 read_word;
  logic                     write_hit;
  logic                     read_hit;
  ro_ctrl_t                 read_word_q;
  code_t                    rdata_q;

  // Keep the defined fields only
  always_comb begin
    write_word = ro_ctrl_t'(cfg_i.wdata[DataWidth-1:0]);
    write_word.reserved = '0;
  end

  assign write_hit = cfg_i.wr && (cfg_i.addr == ImgRoCtrl);
  assign read_hit  = cfg_i.rd && (cfg_i.addr == ImgRoCtrl);

  always_comb begin
    for (int unsigned img = 0; img < NumImages; img++) begin
      image_hit[img] = cfg_i.img == img_sel_e'(img);
    end
  end

  assign image_write = write_hit ? image_hit : '0;

  // Hold the three images
  // A copy overrides a write to the same image on the switch tick; the configuration master
  // drops scrubber writes at a switch, so the two never meet in normal operation.
  vt_img_word #(
      .Width     ($bits(ro_ctrl_t)),
      .ResetValue(DefaultWord)
  ) u_word (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .write_i  (image_write),
      .wdata_i  (write_word),
      .commit_i (cfg_i.commit),
      .restore_i(cfg_i.restore),
      .image_o  (image)
  );

  // Form the active word of the next tick
  always_comb begin
    if (cfg_i.commit) begin
      active_next = image[ImgStaging];
    end else if (cfg_i.restore) begin
      active_next = image[ImgLastGood];
    end else if (image_write[ImgActive]) begin
      active_next = write_word;
    end else begin
      active_next = image[ImgActive];
    end
  end

  // Select the word to read
  always_comb begin
    read_word = '0;
    if (read_hit) begin
      case (cfg_i.img)
        ImgStaging:  read_word = image[ImgStaging];
        ImgActive:   read_word = image[ImgActive];
        ImgLastGood: read_word = image[ImgLastGood];
        default:     read_word = '0;
      endcase
    end
  end

  // Answer two ticks after the read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_word_q <= '0;
      rdata_q     <= '0;
    end else begin
      read_word_q <= read_word;
      rdata_q     <= code_t'(read_word_q);
    end
  end

  assign cfg_rdata_o = rdata_q;
  // Present the word in use on the next tick
  assign next_window_len_o = active_next.window_len;
  assign next_busy_enable_o = active_next.busy_enable;

  // Check the bus
  `VT_ASSERT(OneCopyAtATime, !(cfg_i.commit && cfg_i.restore))
  `VT_ASSERT(OneOperationPerTick, !(cfg_i.wr && cfg_i.rd))
  `VT_ASSERT(ReservedBitsZero, image[ImgActive].reserved == '0 && image[ImgStaging].reserved == '0)
  `VT_ASSERT(ReadAnsweredAfterTwo, $past(read_hit, CfgReadLatency) || cfg_rdata_o == '0)
  `VT_COVER(CommitSeen, cfg_i.commit)
  `VT_COVER(RestoreSeen, cfg_i.restore)

endmodule
