// Channel conditioning

`include "vt_assert.svh"

module vt_in
  import vt_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic       [NumLines-1:0] line_i,
    input  cfg_bus_t                  cfg_i,
    output code_t                     cfg_rdata_o,
    output logic       [NumLines-1:0] line_o,
    output logic       [NumLines-1:0] edge_o,
    output logic       [NumLines-1:0] stale_o,
    output logic       [NumLines-1:0] raw_edge_o,
    output img_flags_t                upset_o
);

  // Hold the settings images
  logic       [    NumLines-1:0]                 mask;
  logic       [    NumLines-1:0][DelayWidth-1:0] delay;
  in_class_t  [NumInClasses-1:0]                 class_setting;
  in_class_t  [NumInClasses-1:0]                 class_next;
  logic       [    NumLines-1:0]                 restart;
  img_flags_t                                    disagree;

  vt_in_cfg u_cfg (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg_i),
      .cfg_rdata_o(cfg_rdata_o),
      .mask_o(mask),
      .delay_o(delay),
      .class_o(class_setting),
      .class_next_o(class_next),
      .restart_o(restart),
      .disagree_o(disagree)
  );

  // Register the copy disagreement of every image
  img_flags_t upset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upset_q <= '0;
    end else begin
      upset_q <= disagree;
    end
  end

  assign upset_o = upset_q;

  // Register the per-class limits of the next active image
  // They are derived from the image as it will be after this edge, so the limits
  // switch on the same edge as the image while the decrements stay off the
  // wide fan-out to the channels.
  typedef struct packed {
    logic filter_two;
    logic filter_three;
    logic stretch_on;
    age_t stretch_last;
    logic stale_always;
    age_t stale_last;
  } class_limits_t;

  // Reserved bits of the class word play no part
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic class_limits_t limits_of(in_class_t setting, logic tracker);
    class_limits_t limits;
    age_t stretch;

    // Classes other than the tracker use stretch bits [6:0] only
    if (tracker) begin
      stretch = setting.stretch;
    end else begin
      stretch = age_t'(setting.stretch[AcdStretchWidth-1:0]);
    end

    limits.filter_two   = setting.filter_len >= 2;
    limits.filter_three = setting.filter_len == 3;
    limits.stretch_on   = stretch != '0;
    limits.stretch_last = stretch - 1'b1;
    limits.stale_always = setting.stale_threshold == '0;
    limits.stale_last   = setting.stale_threshold - 1'b1;
    return limits;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam in_class_t DefaultClass = in_class_t'(DefaultInClass);

  class_limits_t [NumInClasses-1:0] limits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < NumInClasses; k++) begin
        limits_q[k] <= limits_of(DefaultClass, chan_class_e'(k) == ClassTrk);
      end
    end else begin
      for (int unsigned k = 0; k < NumInClasses; k++) begin
        limits_q[k] <= limits_of(class_next[k], chan_class_e'(k) == ClassTrk);
      end
    end
  end

  // Condition every line
  for (genvar c = 0; c < NumLines; c++) begin : g_chan
    localparam chan_class_e Class = chan_class(c);

    vt_in_chan u_chan (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .line_i(line_i[c]),
        .mask_i(mask[c]),
        .delay_i(delay[c]),
        .restart_i(restart[c]),
        .filter_two_i(limits_q[Class].filter_two),
        .filter_three_i(limits_q[Class].filter_three),
        .stretch_on_i(limits_q[Class].stretch_on),
        .stretch_last_i(limits_q[Class].stretch_last),
        .stale_always_i(limits_q[Class].stale_always),
        .stale_last_i(limits_q[Class].stale_last),
        .line_o(line_o[c]),
        .edge_o(edge_o[c]),
        .stale_o(stale_o[c]),
        .raw_edge_o(raw_edge_o[c])
    );
  end

  // Limits track the active image
  for (genvar k = 0; k < NumInClasses; k++) begin : g_limits_check
    `VT_ASSERT(LimitsFollowImage, limits_q[k] == limits_of(
               class_setting[k], chan_class_e'(k) == ClassTrk))
  end

  // Output invariants, on all channels at once
  `VT_ASSERT(EdgeIsRaw, (edge_o & ~raw_edge_o) == '0)
  `VT_ASSERT(StaleOnLine, (stale_o & ~line_o) == '0)
  `VT_ASSERT(RestartHidesEdge, (raw_edge_o & $past(restart, 2)) == '0)
  `VT_ASSERT(MaskedQuiet, ((line_o | edge_o | stale_o) & $past(mask)) == '0)
  `VT_ASSERT(OutputsKnown, !$isunknown({line_o, edge_o, stale_o, raw_edge_o, cfg_rdata_o, upset_o}))

endmodule
