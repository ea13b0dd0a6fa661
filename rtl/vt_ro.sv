// Accept stage and readout window

`include "vt_assert.svh"

module vt_ro
  import vt_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  cfg_bus_t                       cfg_i,
    output code_t                          cfg_rdata_o,
    input  menu_slot_t                     slot_i,
    input  evt_ctx_t                       ctx_i,
    input  logic         [    NumBusy-1:0] fe_busy_i,
    input  logic                           fifo_full_i,
    input  logic                           strobe_i,
    input  time_t                          strobe_time_i,
    output readout_cfg_t                   readout_cfg_o,
    output logic                           trig_accept_o,
    output tower_set_t                     tower_read_o,
    output accept_info_t                   accept_info_o,
    output logic         [WindowWidth-1:0] window_len_o,
    output logic                           pile_req_o,
    output logic                           window_o,
    output snapshot_t                      snap_last_o,
    output snapshot_t                      snap_prev_o,
    output img_flags_t                     upset_o
);

  localparam int unsigned LostWindow = 0;
  localparam int unsigned LostBusy = 1;
  localparam int unsigned LostFifo = 2;

  typedef logic [WindowWidth-1:0] window_t;

  logic [NumBusy-1:0] next_busy_enable;
  readout_cfg_t readout_cfg;
  img_flags_t image_disagree;

  logic [NumBusy-1:0] busy_sync;
  logic [NumBusy-1:0] busy_q;

  window_t window_left_d, window_left_q;
  logic window_next;
  logic window_q;
  logic busy_next;
  tick_class_e class_d, class_q;
  logic passing;
  logic accept_d, accept_q;
  tower_set_t tower_read_d, tower_read_q;
  logic [NumLostCauses-1:0] lost_d, lost_q;
  logic filtered_d, filtered_q;
  accept_info_t info_q;
  window_t window_len_q;
  logic pile_req_q;

  // Hold the three images
  vt_ro_image u_image (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg_i),
      .cfg_rdata_o(cfg_rdata_o),
      .next_busy_enable_o(next_busy_enable),
      .readout_cfg_o(readout_cfg),
      .disagree_o(image_disagree)
  );

  // Register the copy disagreement of every image
  img_flags_t upset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upset_q <= '0;
    end else begin
      upset_q <= image_disagree;
    end
  end

  assign upset_o = upset_q;

  // Synchronize the busy lines
  // The extra register after the synchronizer makes a level captured on tick k the busy
  // level of tick k+3, decided on tick k+2.
  vt_sync #(
      .Width(NumBusy),
      .ResetValue('0),
      .ResetCapture(1'b0)
  ) u_busy_sync (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .d_i(fe_busy_i),
      .q_o(busy_sync)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_sync;
    end
  end

  // Classify the next tick
  // Every term is the value for the next tick: the window counter is loaded one tick early,
  // and the busy enables come from the image that will be in use then, so a switch applies
  // from the tick after the copy.
  assign window_next = window_left_q != '0;
  assign busy_next   = (busy_q & next_busy_enable) != '0;

  always_comb begin
    if (window_next) begin
      class_d = TickWindow;
    end else if (busy_next) begin
      class_d = TickBusy;
    end else if (fifo_full_i) begin
      class_d = TickFifo;
    end else if (slot_i.cfg_dead) begin
      class_d = TickConfig;
    end else begin
      class_d = TickLive;
    end
  end

  // Accept or lose the passing request
  assign passing      = slot_i.req & slot_i.pass;
  assign accept_d     = passing && (class_d == TickLive);
  assign tower_read_d = accept_d ? slot_i.tower_read : '0;

  always_comb begin
    lost_d             = '0;
    lost_d[LostWindow] = passing && (class_d == TickWindow);
    lost_d[LostBusy]   = passing && (class_d == TickBusy);
    lost_d[LostFifo]   = passing && (class_d == TickFifo);
  end

  // Count the request removed by the filter, whatever the class of its tick
  assign filtered_d = slot_i.req && slot_i.removed;

  // Count down the open window
  // window_left_q is the number of window ticks after the current one. An accept loads its
  // own length less one for the accept tick itself, so the window covers A+1 to A+L(A)-1.
  always_comb begin
    if (accept_d) begin
      window_left_d = slot_i.window_len - 1'b1;
    end else if (window_next) begin
      window_left_d = window_left_q - 1'b1;
    end else begin
      window_left_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_left_q <= '0;
      window_q      <= 1'b0;
      class_q       <= TickLive;
      accept_q      <= 1'b0;
      tower_read_q  <= '0;
      lost_q        <= '0;
      filtered_q    <= 1'b0;
      pile_req_q    <= 1'b0;
    end else begin
      window_left_q <= window_left_d;
      window_q      <= window_next;
      class_q       <= class_d;
      accept_q      <= accept_d;
      tower_read_q  <= tower_read_d;
      lost_q        <= lost_d;
      filtered_q    <= filtered_d;
      pile_req_q    <= slot_i.pile_req;
    end
  end

  // Register the accepted event
  always_ff @(posedge clk_i) begin
    if (passing) begin
      info_q.engine       <= slot_i.engine;
      info_q.mode         <= slot_i.mode;
      info_q.ecc_err      <= slot_i.ecc_err;
      info_q.sample       <= slot_i.sample;
      info_q.filter_class <= slot_i.filter_class;
      info_q.tower_read   <= slot_i.tower_read;
      info_q.window_len   <= slot_i.window_len;
      info_q.ctx          <= ctx_i;
      window_len_q        <= slot_i.window_len;
    end
  end

  // Count live and dead ticks
  vt_ro_count u_count (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .class_i(class_q),
      .lost_i(lost_q),
      .filtered_i(filtered_q),
      .strobe_i(strobe_i),
      .strobe_time_i(strobe_time_i),
      .snap_last_o(snap_last_o),
      .snap_prev_o(snap_prev_o)
  );

  assign readout_cfg_o = readout_cfg;
  assign trig_accept_o = accept_q;
  assign tower_read_o  = tower_read_q;
  assign accept_info_o = info_q;
  assign window_len_o  = window_len_q;
  assign pile_req_o    = pile_req_q;
  assign window_o      = window_q;

`ifndef SYNTHESIS
  // Age the readout words in use
  // An injection into the active image can change them after a request in flight has read its
  // towers and window, so the checks of the slot against the words in use wait until the words
  // have stood for longer than a request takes from those reads to its accept.
  localparam int unsigned SettledTicks = 16;

  readout_cfg_t readout_cfg_q;
  logic [4:0] cfg_age_q;
  logic cfg_settled;

  assign cfg_settled = cfg_age_q >= 5'(SettledTicks) && readout_cfg == readout_cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readout_cfg_q <= '0;
      cfg_age_q     <= '0;
    end else begin
      readout_cfg_q <= readout_cfg;
      if (readout_cfg != readout_cfg_q) begin
        cfg_age_q <= '0;
      end else if (cfg_age_q != '1) begin
        cfg_age_q <= cfg_age_q + 1'b1;
      end
    end
  end
`endif

  // Check the accept rules
  `VT_ASSERT(NoAcceptInWindow, trig_accept_o |-> !window_o)
  `VT_ASSERT(AcceptOnLiveTick, trig_accept_o |-> class_q == TickLive)
  `VT_ASSERT(WindowIsWindowClass, window_o == (class_q == TickWindow))
  `VT_ASSERT(AcceptOpensWindow, trig_accept_o |=> window_o)
  `VT_ASSERT(WindowLengthLegal, trig_accept_o |-> window_len_o >= window_t'(MinWindow))
  `VT_ASSERT(WindowLengthCarried, trig_accept_o |-> accept_info_o.window_len == window_len_o)
  `VT_ASSERT(TowerReadOnlyOnAccept, !trig_accept_o |-> tower_read_o == '0)
  `VT_ASSERT(TowerReadCarried, trig_accept_o |-> accept_info_o.tower_read == tower_read_o)
  `VT_ASSERT(TowerReadEnabled, cfg_settled |-> (tower_read_o & ~readout_cfg.tower_enable) == '0)

  // Check the readout fields of the slot against the image in use
  `VT_ASSERT(SlotReadoutIdle, !slot_i.req |-> slot_i.tower_read == '0 && slot_i.window_len == '0)
  `VT_ASSERT(SlotTowersEnabled,
             slot_i.req && cfg_settled |-> (slot_i.tower_read & ~readout_cfg.tower_enable) == '0)
  `VT_ASSERT(SlotWindowLength,
             slot_i.req && cfg_settled |-> int'(slot_i.window_len) == accept_window(
             int'(readout_cfg.window_len), int'(readout_cfg.tower_step), $countones(
                                                                             slot_i.tower_read)))
  `VT_ASSERT(NoRequestOnConfigTick, slot_i.req |-> !slot_i.cfg_dead)
  `VT_ASSERT(PassOnlyWithRequest, slot_i.pass |-> slot_i.req)
  `VT_ASSERT(RemovedNeverPasses, slot_i.removed |-> !slot_i.pass)
  `VT_ASSERT(RemovedNotLost, filtered_q |-> lost_q == '0 && !trig_accept_o)
  `VT_ASSERT(AcceptInfoKnown, trig_accept_o |-> !$isunknown(accept_info_o))
  `VT_COVER(AcceptAfterFullWindow, trig_accept_o && $past(window_o))
  `VT_COVER(LostToWindow, lost_q[LostWindow])
  `VT_COVER(LostToBusy, lost_q[LostBusy])
  `VT_COVER(LostToFifo, lost_q[LostFifo])
  `VT_COVER(ConfigTick, class_q == TickConfig)
  `VT_COVER(FilteredOnLiveTick, filtered_q && class_q == TickLive)
  `VT_COVER(FilteredOnDeadTick, filtered_q && class_q != TickLive)
  `VT_COVER(SampledAccept, trig_accept_o && accept_info_o.sample)
  `VT_COVER(AcceptReadsNoTower, trig_accept_o && tower_read_o == '0)
  `VT_COVER(AcceptReadsSomeTowers, trig_accept_o && tower_read_o != '0 && !(&tower_read_o))
  `VT_COVER(
      LongWindowAccept,
      trig_accept_o && window_len_o > readout_cfg.window_len && window_len_o > window_t'(MinWindow))
  `VT_COVER(WindowAtCeiling, trig_accept_o && window_len_o == window_t'(MaxWindow))

endmodule
