// Channel settings images

`include "vt_assert.svh"

module vt_in_cfg
  import vt_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  cfg_bus_t                                     cfg_i,
    output code_t                                        cfg_rdata_o,
    output logic      [    NumLines-1:0]                 mask_o,
    output logic      [    NumLines-1:0][DelayWidth-1:0] delay_o,
    output in_class_t [NumInClasses-1:0]                 class_o,
    output in_class_t [NumInClasses-1:0]                 class_next_o,
    output logic      [    NumLines-1:0]                 restart_o
);

  localparam int unsigned NumImages = 3;
  localparam in_class_t DefaultClass = in_class_t'(DefaultInClass);

  typedef logic [DelayWidth-1:0] delay_t;
  typedef logic [TrkStretchWidth-1:0] stretch_t;
  typedef logic [FilterWidth-1:0] filter_t;
  typedef logic [AgeWidth-1:0] threshold_t;
  typedef logic [DataWidth-1:0] word_t;

  // Stored fields of the three images
  logic       [    NumImages-1:0][    NumLines-1:0] mask_q;
  logic       [    NumImages-1:0][    NumLines-1:0] mask_d;
  delay_t     [    NumImages-1:0][    NumLines-1:0] delay_q;
  delay_t     [    NumImages-1:0][    NumLines-1:0] delay_d;
  stretch_t   [    NumImages-1:0][NumInClasses-1:0] stretch_q;
  stretch_t   [    NumImages-1:0][NumInClasses-1:0] stretch_d;
  filter_t    [    NumImages-1:0][NumInClasses-1:0] filter_q;
  filter_t    [    NumImages-1:0][NumInClasses-1:0] filter_d;
  threshold_t [    NumImages-1:0][NumInClasses-1:0] threshold_q;
  threshold_t [    NumImages-1:0][NumInClasses-1:0] threshold_d;

  // Decode the bus address
  logic       [    NumImages-1:0]                   image_hit;
  logic       [ NumMaskWords-1:0]                   mask_word_hit;
  logic       [NumDelayWords-1:0]                   delay_word_hit;
  logic       [ NumInClasses-1:0]                   class_word_hit;
  word_t                                            wdata;
  // Reserved bits of a class word are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  in_class_t                                        wclass;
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

  assign wdata  = cfg_i.wdata[DataWidth-1:0];
  assign wclass = in_class_t'(wdata);

  // Apply writes, then the switch copy
  // A switch takes precedence over a write into the image it overwrites.
  localparam int unsigned MaskBits = NumMaskWords * DataWidth;
  localparam int unsigned DelayBits = NumDelayWords * DataWidth;

  always_comb begin
    // Padding above the last line is written and dropped
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ MaskBits-1:0] mask_flat;
    logic [DelayBits-1:0] delay_flat;
    /* verilator lint_on UNUSEDSIGNAL */

    mask_d = mask_q;
    delay_d = delay_q;
    stretch_d = stretch_q;
    filter_d = filter_q;
    threshold_d = threshold_q;

    for (int unsigned img = 0; img < NumImages; img++) begin
      mask_flat  = MaskBits'(mask_q[img]);
      delay_flat = DelayBits'(delay_q[img]);
      if (cfg_i.wr && image_hit[img]) begin
        for (int unsigned w = 0; w < NumMaskWords; w++) begin
          if (mask_word_hit[w]) mask_flat[w*DataWidth+:DataWidth] = wdata;
        end
        for (int unsigned w = 0; w < NumDelayWords; w++) begin
          if (delay_word_hit[w]) delay_flat[w*DataWidth+:DataWidth] = wdata;
        end
        mask_d[img]  = mask_flat[NumLines-1:0];
        delay_d[img] = delay_flat[NumLines*DelayWidth-1:0];
        for (int unsigned k = 0; k < NumInClasses; k++) begin
          if (class_word_hit[k]) begin
            stretch_d[img][k] = wclass.stretch;
            filter_d[img][k] = wclass.filter_len;
            threshold_d[img][k] = wclass.stale_threshold;
          end
        end
      end
    end

    if (cfg_i.commit) begin
      mask_d[ImgActive] = mask_q[ImgStaging];
      delay_d[ImgActive] = delay_q[ImgStaging];
      stretch_d[ImgActive] = stretch_q[ImgStaging];
      filter_d[ImgActive] = filter_q[ImgStaging];
      threshold_d[ImgActive] = threshold_q[ImgStaging];
      mask_d[ImgLastGood] = mask_q[ImgActive];
      delay_d[ImgLastGood] = delay_q[ImgActive];
      stretch_d[ImgLastGood] = stretch_q[ImgActive];
      filter_d[ImgLastGood] = filter_q[ImgActive];
      threshold_d[ImgLastGood] = threshold_q[ImgActive];
    end else if (cfg_i.restore) begin
      mask_d[ImgActive] = mask_q[ImgLastGood];
      delay_d[ImgActive] = delay_q[ImgLastGood];
      stretch_d[ImgActive] = stretch_q[ImgLastGood];
      filter_d[ImgActive] = filter_q[ImgLastGood];
      threshold_d[ImgActive] = threshold_q[ImgLastGood];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q  <= '0;
      delay_q <= '0;
      for (int unsigned img = 0; img < NumImages; img++) begin
        for (int unsigned k = 0; k < NumInClasses; k++) begin
          stretch_q[img][k] <= DefaultClass.stretch;
          filter_q[img][k] <= DefaultClass.filter_len;
          threshold_q[img][k] <= DefaultClass.stale_threshold;
        end
      end
    end else begin
      mask_q <= mask_d;
      delay_q <= delay_d;
      stretch_q <= stretch_d;
      filter_q <= filter_d;
      threshold_q <= threshold_d;
    end
  end

  // Restart channels whose delay the switch changes
  always_comb begin
    for (int unsigned c = 0; c < NumLines; c++) begin
      restart_o[c] = (cfg_i.commit && delay_q[ImgStaging][c] != delay_q[ImgActive][c]) ||
                     (!cfg_i.commit && cfg_i.restore &&
                      delay_q[ImgLastGood][c] != delay_q[ImgActive][c]);
    end
  end

  // Drive the datapath from the active image, and its next state for the limits
  assign mask_o  = mask_q[ImgActive];
  assign delay_o = delay_q[ImgActive];

  always_comb begin
    for (int unsigned k = 0; k < NumInClasses; k++) begin
      class_o[k] = '0;
      class_o[k].stretch = stretch_q[ImgActive][k];
      class_o[k].filter_len = filter_q[ImgActive][k];
      class_o[k].stale_threshold = threshold_q[ImgActive][k];
      class_next_o[k] = '0;
      class_next_o[k].stretch = stretch_d[ImgActive][k];
      class_next_o[k].filter_len = filter_d[ImgActive][k];
      class_next_o[k].stale_threshold = threshold_d[ImgActive][k];
    end
  end

  // Assemble every word as it reads back
  word_t [NumImages-1:0][ NumMaskWords-1:0] mask_word;
  word_t [NumImages-1:0][NumDelayWords-1:0] delay_word;
  word_t [NumImages-1:0][ NumInClasses-1:0] class_word;

  always_comb begin
    for (int unsigned img = 0; img < NumImages; img++) begin
      mask_word[img]  = MaskBits'(mask_q[img]);
      delay_word[img] = DelayBits'(delay_q[img]);
      for (int unsigned k = 0; k < NumInClasses; k++) begin
        class_word[img][k] = {
          11'd0, threshold_q[img][k], 1'b0, filter_q[img][k], stretch_q[img][k]
        };
      end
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
  `VT_ASSERT(ImageStaysDefined, !$isunknown({mask_q, delay_q, stretch_q, filter_q, threshold_q}))

endmodule
