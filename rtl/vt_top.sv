// Vulpecula-TRG top level

module vt_top
  import vt_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic     [NumTrkLines-1:0] trk_i,
    input  logic     [   NumTiles-1:0] acd_lo_i,
    input  logic     [   NumTiles-1:0] acd_hi_i,
    input  logic     [     NumExt-1:0] ext_i,
    input  logic                       pps_i,
    input  logic     [    NumBusy-1:0] fe_busy_i,
    output logic                       trig_accept_o,
    output logic     [  NumTowers-1:0] tower_read_o,
    output logic     [  BeatWidth-1:0] acc_tdata_o,
    output logic                       acc_tvalid_o,
    input  logic                       acc_tready_i,
    output logic                       acc_tlast_o,
    output logic     [  BeatWidth-1:0] rec_tdata_o,
    output logic                       rec_tvalid_o,
    input  logic                       rec_tready_i,
    output logic                       rec_tlast_o,
    input  logic     [           15:0] paddr_i,
    input  logic                       psel_i,
    input  logic                       penable_i,
    input  logic                       pwrite_i,
    input  logic     [           31:0] pwdata_i,
    input  logic     [            3:0] pstrb_i,
    input  logic     [            2:0] pprot_i,
    output logic                       pready_o,
    output logic     [           31:0] prdata_o,
    output logic                       pslverr_o,
    output logic                       irq_o,
    input  logic                       cal_clk_i,
    input  logic                       cal_rst_ni,
    input  cal_sum_t                   cal_sum_i,
    input  logic                       cal_par_i,
    input  logic                       cal_valid_i,
    output logic                       spw_d_o,
    output logic                       spw_s_o,
    input  logic                       spw_d_i,
    input  logic                       spw_s_i
);

  `include "vt_assert.svh"

  localparam int unsigned LevelWidth = 4;
  localparam int unsigned NumCfgIrq = IrqUpset + 1;
  localparam int unsigned BoundWidth = 16;
  localparam int unsigned MonAddrWidth = 12;
  localparam int unsigned ChannelWidth = $clog2(NumLines);

  // Stop elaboration when two units hold one image word
  if (!ImgLayoutDisjoint) begin : gen_image_overlap
    $error("vt_top: two units hold the same image word");
  end

  logic rst_n;

  // Configuration bus
  cfg_bus_t cfg_bus;
  code_t in_rdata;
  code_t trk_rdata;
  code_t acd_rdata;
  code_t menu_rdata;
  code_t ro_rdata;
  code_t pu_rdata;
  code_t l2_rdata;
  code_t cal_rdata;
  unit_upsets_t upsets;

  // Conditioned channels
  logic [NumLines-1:0] line_raw;
  logic [NumLines-1:0] line;
  logic [NumLines-1:0] line_edge;
  logic [NumLines-1:0] line_stale;
  logic [NumLines-1:0] raw_edge;

  // Primitives and decisions
  trk_prim_t trk_prim;
  acd_prim_t acd_prim;
  cal_prim_t cal_prim;
  logic map_derr;
  logic table_derr;
  logic request_block;
  logic request_hold;
  filter_class_e filter_class;
  tower_set_t tower_set;
  sample_t sample_value;
  readout_cfg_t readout_cfg;
  menu_slot_t slot;
  evt_ctx_t ctx;
  logic menu_busy;
  logic select;
  engine_t select_engine;

  // Accept stage
  logic accept;
  tower_set_t tower_read;
  accept_info_t accept_info;
  logic [WindowWidth-1:0] window_len;
  logic pile_req;
  logic window_open;
  snapshot_t snap_last;
  snapshot_t snap_prev;
  logic pile_done;
  pile_info_t pile_info;
  logic fifo_full;
  seq_t seq;
  logic [LevelWidth-1:0] msg_level;
  logic [LevelWidth-1:0] rec_level;
  epoch_t epoch;

  // Calorimeter sum
  logic [NumCalPrims-1:0] cal_mon_edge;
  cal_sum_t accept_sum;
  logic [CalSpanWidth-1:0] peak_span;
  logic cal_link_up;
  cal_sum_t cal_sum;
  logic [CalErrorWidth-1:0] cal_bad_count;
  logic [CalErrorWidth-1:0] cal_loss_count;
  logic cal_event;

  // SpaceWire port
  spw_cfg_t spw_cfg;
  spw_status_t spw_status;
  spw_events_t spw_events;
  logic spw_msg_valid;
  msg_beats_t spw_msg;
  logic spw_msg_again;
  logic spw_msg_start;
  logic spw_msg_sent;
  logic spw_msg_finish;
  logic spw_msg_rewind;
  logic spw_abandon;
  spw_tc_cfg_t spw_tc_cfg;
  spw_tc_status_t spw_tc_status;
  spw_tc_events_t spw_tc_events;

  // RMAP target
  logic rx_valid;
  spw_nchar_t rx_char;
  logic rx_pop;
  logic reply_valid;
  spw_nchar_t reply_char;
  logic reply_take;
  logic reply_sent;
  logic reply_drop;
  reg_access_t rmap_req;
  reg_answer_t rmap_ans;
  rmap_cfg_t rmap_cfg;
  rmap_result_t rmap_result;
  rmap_events_t rmap_events;

  // Time
  time_t tick_count;
  logic strobe;
  time_t strobe_time;
  logic flywheel;
  logic [31:0] snap_count;
  logic [31:0] fly_period;

  // Register side of the configuration
  img_access_t img_req;
  logic img_ack;
  logic img_err;
  logic [DataWidth-1:0] img_rdata;
  logic cmd_valid;
  logic [DataWidth-1:0] cmd;
  logic key_valid;
  logic [DataWidth-1:0] key;
  logic [DataWidth-1:0] crc_expected;
  logic [BoundWidth-1:0] bound;
  logic scrub_enable;
  logic inj_start;
  logic [DataWidth-1:0] inj_data;
  logic [CheckWidth-1:0] inj_check;
  img_addr_t inj_addr;
  img_sel_e inj_img;
  copy_mask_t inj_copies;
  logic inj_busy;
  logic [DataWidth-1:0] cfg_status;
  logic [DataWidth-1:0] cfg_last_crc;
  logic [DataWidth-1:0] scrub_status;
  logic [NumCfgIrq-1:0] cfg_irq;
  upset_flags_t upset_flags;
  logic [UpsetCountWidth-1:0] upset_count;
  logic staging_lock;

  // Rate monitor
  logic mon_detect_enable;
  logic [NumInClasses-1:0][CounterWidth-1:0] mon_threshold;
  logic [CounterWidth-1:0] mon_prop_count;
  logic mon_rd_req;
  logic [MonAddrWidth-1:0] mon_rd_addr;
  logic mon_rd_ready;
  logic [DataWidth-1:0] mon_rd_data;
  logic prop_valid;
  logic [ChannelWidth-1:0] prop_channel;
  logic prop_ready;

  // Release reset
  vt_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Gather channels in spec order
  assign line_raw = {ext_i, acd_hi_i, acd_lo_i, trk_i};

  vt_in u_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .line_i     (line_raw),
      .cfg_i      (cfg_bus),
      .cfg_rdata_o(in_rdata),
      .line_o     (line),
      .edge_o     (line_edge),
      .stale_o    (line_stale),
      .raw_edge_o (raw_edge),
      .upset_o    (upsets[UpsetIn])
  );

  vt_trk u_trk (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .cfg_i      (cfg_bus),
      .cfg_rdata_o(trk_rdata),
      .line_i     (line[TrkBase+:NumTrkLines]),
      .stale_i    (line_stale[TrkBase+:NumTrkLines]),
      .trk_prim_o (trk_prim),
      .upset_o    (upsets[UpsetTrk])
  );

  vt_acd u_acd (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .cfg_i      (cfg_bus),
      .cfg_rdata_o(acd_rdata),
      .tile_lo_i  (line[AcdLoBase+:NumTiles]),
      .tile_hi_i  (line[AcdHiBase+:NumTiles]),
      .acd_prim_o (acd_prim),
      .map_derr_o (map_derr),
      .upset_o    (upsets[UpsetAcd])
  );

  vt_cal u_cal (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .async_rst_ni(rst_ni),
      .cal_clk_i   (cal_clk_i),
      .cal_rst_ni  (cal_rst_ni),
      .cal_sum_i   (cal_sum_i),
      .cal_par_i   (cal_par_i),
      .cal_valid_i (cal_valid_i),
      .cfg_i       (cfg_bus),
      .cfg_rdata_o (cal_rdata),
      .upset_o     (upsets[UpsetCal]),
      .cal_prim_o  (cal_prim),
      .mon_edge_o  (cal_mon_edge),
      .accept_sum_o(accept_sum),
      .peak_span_o (peak_span),
      .link_up_o   (cal_link_up),
      .sum_o       (cal_sum),
      .bad_count_o (cal_bad_count),
      .loss_count_o(cal_loss_count),
      .event_o     (cal_event)
  );

  vt_l2 u_l2 (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .cfg_i         (cfg_bus),
      .cfg_rdata_o   (l2_rdata),
      .trk_prim_i    (trk_prim),
      .filter_class_o(filter_class),
      .tower_set_o   (tower_set),
      .sample_value_o(sample_value),
      .upset_o       (upsets[UpsetL2])
  );

  vt_menu u_menu (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cfg_i          (cfg_bus),
      .cfg_rdata_o    (menu_rdata),
      .trk_prim_i     (trk_prim),
      .acd_prim_i     (acd_prim),
      .cal_prim_i     (cal_prim),
      .ext_line_i     (line[ExtBase+:NumExt]),
      .block_i        (request_block),
      .hold_i         (request_hold),
      .filter_class_i (filter_class),
      .tower_set_i    (tower_set),
      .sample_value_i (sample_value),
      .readout_cfg_i  (readout_cfg),
      .slot_o         (slot),
      .ctx_o          (ctx),
      .busy_o         (menu_busy),
      .table_derr_o   (table_derr),
      .select_o       (select),
      .select_engine_o(select_engine),
      .upset_o        (upsets[UpsetMenu])
  );

  vt_ro u_ro (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .cfg_i        (cfg_bus),
      .cfg_rdata_o  (ro_rdata),
      .slot_i       (slot),
      .ctx_i        (ctx),
      .fe_busy_i    (fe_busy_i),
      .fifo_full_i  (fifo_full),
      .strobe_i     (strobe),
      .strobe_time_i(strobe_time),
      .readout_cfg_o(readout_cfg),
      .trig_accept_o(accept),
      .tower_read_o (tower_read),
      .accept_info_o(accept_info),
      .window_len_o (window_len),
      .pile_req_o   (pile_req),
      .window_o     (window_open),
      .snap_last_o  (snap_last),
      .snap_prev_o  (snap_prev),
      .upset_o      (upsets[UpsetRo])
  );

  assign trig_accept_o = accept;
  assign tower_read_o  = tower_read;

  vt_pu u_pu (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .cfg_i       (cfg_bus),
      .cfg_rdata_o (pu_rdata),
      .accept_i    (accept),
      .window_len_i(window_len),
      .pile_req_i  (pile_req),
      .tile_edge_i (line_edge[AcdLoBase+:NumTiles]),
      .accept_sum_i(accept_sum),
      .peak_span_i (peak_span),
      .pile_done_o (pile_done),
      .pile_info_o (pile_info),
      .upset_o     (upsets[UpsetPu])
  );

  vt_time u_time (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .pps_i        (pps_i),
      .fly_period_i (fly_period),
      .time_o       (tick_count),
      .strobe_o     (strobe),
      .strobe_time_o(strobe_time),
      .flywheel_o   (flywheel),
      .snap_count_o (snap_count)
  );

  vt_evt u_evt (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .accept_i       (accept),
      .accept_info_i  (accept_info),
      .epoch_i        (epoch),
      .time_i         (tick_count),
      .pile_done_i    (pile_done),
      .pile_info_i    (pile_info),
      .acc_tdata_o    (acc_tdata_o),
      .acc_tvalid_o   (acc_tvalid_o),
      .acc_tready_i   (acc_tready_i),
      .acc_tlast_o    (acc_tlast_o),
      .rec_tdata_o    (rec_tdata_o),
      .rec_tvalid_o   (rec_tvalid_o),
      .rec_tready_i   (rec_tready_i),
      .rec_tlast_o    (rec_tlast_o),
      .fifo_full_o    (fifo_full),
      .seq_o          (seq),
      .msg_level_o    (msg_level),
      .rec_level_o    (rec_level),
      .route_i        (spw_cfg.route),
      .spw_enable_i   (spw_cfg.enable),
      .spw_msg_valid_o(spw_msg_valid),
      .spw_msg_o      (spw_msg),
      .spw_msg_again_o(spw_msg_again),
      .spw_start_i    (spw_msg_start),
      .spw_sent_i     (spw_msg_sent),
      .spw_finish_i   (spw_msg_finish),
      .spw_rewind_i   (spw_msg_rewind),
      .spw_abandon_o  (spw_abandon)
  );

  vt_spw u_spw (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .cfg_i        (spw_cfg),
      .status_o     (spw_status),
      .events_o     (spw_events),
      .msg_valid_i  (spw_msg_valid),
      .msg_i        (spw_msg),
      .msg_again_i  (spw_msg_again),
      .msg_start_o  (spw_msg_start),
      .msg_sent_o   (spw_msg_sent),
      .msg_finish_o (spw_msg_finish),
      .msg_rewind_o (spw_msg_rewind),
      .rx_valid_o   (rx_valid),
      .rx_char_o    (rx_char),
      .rx_pop_i     (rx_pop),
      .reply_valid_i(reply_valid),
      .reply_char_i (reply_char),
      .reply_take_o (reply_take),
      .reply_sent_o (reply_sent),
      .reply_drop_o (reply_drop),
      .spw_d_i      (spw_d_i),
      .spw_s_i      (spw_s_i),
      .spw_d_o      (spw_d_o),
      .spw_s_o      (spw_s_o),
      .tc_cfg_i     (spw_tc_cfg),
      .time_i       (tick_count),
      .strobe_i     (strobe),
      .flywheel_i   (flywheel),
      .fly_period_i (fly_period),
      .tc_status_o  (spw_tc_status),
      .tc_events_o  (spw_tc_events)
  );

  vt_rmap u_rmap (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .cfg_i        (rmap_cfg),
      .rx_valid_i   (rx_valid),
      .rx_char_i    (rx_char),
      .rx_pop_o     (rx_pop),
      .reply_valid_o(reply_valid),
      .reply_char_o (reply_char),
      .reply_take_i (reply_take),
      .reply_sent_i (reply_sent),
      .reply_drop_i (reply_drop),
      .reg_req_o    (rmap_req),
      .reg_ans_i    (rmap_ans),
      .result_o     (rmap_result),
      .events_o     (rmap_events)
  );

  vt_cfg u_cfg (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .cfg_o         (cfg_bus),
      .in_rdata_i    (in_rdata),
      .trk_rdata_i   (trk_rdata),
      .acd_rdata_i   (acd_rdata),
      .menu_rdata_i  (menu_rdata),
      .ro_rdata_i    (ro_rdata),
      .pu_rdata_i    (pu_rdata),
      .l2_rdata_i    (l2_rdata),
      .cal_rdata_i   (cal_rdata),
      .menu_busy_i   (menu_busy),
      .ro_window_i   (window_open),
      .map_derr_i    (map_derr),
      .table_derr_i  (table_derr),
      .upsets_i      (upsets),
      .block_o       (request_block),
      .hold_o        (request_hold),
      .epoch_o       (epoch),
      .img_req_i     (img_req),
      .img_ack_o     (img_ack),
      .img_err_o     (img_err),
      .img_rdata_o   (img_rdata),
      .cmd_valid_i   (cmd_valid),
      .cmd_i         (cmd),
      .key_valid_i   (key_valid),
      .key_i         (key),
      .crc_expected_i(crc_expected),
      .bound_i       (bound),
      .scrub_enable_i(scrub_enable),
      .inj_start_i   (inj_start),
      .inj_data_i    (inj_data),
      .inj_check_i   (inj_check),
      .inj_addr_i    (inj_addr),
      .inj_img_i     (inj_img),
      .inj_copies_i  (inj_copies),
      .inj_busy_o    (inj_busy),
      .status_o      (cfg_status),
      .last_crc_o    (cfg_last_crc),
      .scrub_status_o(scrub_status),
      .upset_flags_o (upset_flags),
      .upset_count_o (upset_count),
      .irq_o         (cfg_irq),
      .prop_valid_i  (prop_valid),
      .prop_channel_i(prop_channel),
      .prop_ready_o  (prop_ready),
      .lock_o        (staging_lock)
  );

  vt_regs u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .paddr_i            (paddr_i),
      .psel_i             (psel_i),
      .penable_i          (penable_i),
      .pwrite_i           (pwrite_i),
      .pwdata_i           (pwdata_i),
      .pstrb_i            (pstrb_i),
      .pprot_i            (pprot_i),
      .pready_o           (pready_o),
      .prdata_o           (prdata_o),
      .pslverr_o          (pslverr_o),
      .irq_o              (irq_o),
      .time_i             (tick_count),
      .flywheel_i         (flywheel),
      .snap_count_i       (snap_count),
      .strobe_i           (strobe),
      .flywheel_strobe_i  (strobe & flywheel),
      .fly_period_o       (fly_period),
      .snap_last_i        (snap_last),
      .snap_prev_i        (snap_prev),
      .seq_i              (seq),
      .msg_level_i        (msg_level),
      .rec_level_i        (rec_level),
      .img_req_o          (img_req),
      .img_ack_i          (img_ack),
      .img_err_i          (img_err),
      .img_rdata_i        (img_rdata),
      .cmd_valid_o        (cmd_valid),
      .cmd_o              (cmd),
      .key_valid_o        (key_valid),
      .key_o              (key),
      .crc_expected_o     (crc_expected),
      .bound_o            (bound),
      .scrub_enable_o     (scrub_enable),
      .inj_start_o        (inj_start),
      .inj_data_o         (inj_data),
      .inj_check_o        (inj_check),
      .inj_addr_o         (inj_addr),
      .inj_img_o          (inj_img),
      .inj_copies_o       (inj_copies),
      .inj_busy_i         (inj_busy),
      .cfg_status_i       (cfg_status),
      .lock_i             (staging_lock),
      .cfg_last_crc_i     (cfg_last_crc),
      .scrub_status_i     (scrub_status),
      .cfg_irq_i          (cfg_irq),
      .upset_flags_i      (upset_flags),
      .upset_count_i      (upset_count),
      .cal_link_up_i      (cal_link_up),
      .cal_sum_i          (cal_sum),
      .cal_bad_count_i    (cal_bad_count),
      .cal_loss_count_i   (cal_loss_count),
      .cal_event_i        (cal_event),
      .mon_detect_enable_o(mon_detect_enable),
      .mon_threshold_o    (mon_threshold),
      .mon_prop_count_i   (mon_prop_count),
      .mon_rd_req_o       (mon_rd_req),
      .mon_rd_addr_o      (mon_rd_addr),
      .mon_rd_ready_i     (mon_rd_ready),
      .mon_rd_data_i      (mon_rd_data),
      .spw_cfg_o          (spw_cfg),
      .spw_status_i       (spw_status),
      .spw_events_i       (spw_events),
      .spw_abandon_i      (spw_abandon),
      .spw_tc_cfg_o       (spw_tc_cfg),
      .spw_tc_status_i    (spw_tc_status),
      .spw_tc_events_i    (spw_tc_events),
      .rmap_req_i         (rmap_req),
      .rmap_ans_o         (rmap_ans),
      .rmap_cfg_o         (rmap_cfg),
      .rmap_result_i      (rmap_result),
      .rmap_events_i      (rmap_events)
  );

  vt_mon u_mon (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .raw_edge_i     (raw_edge),
      .select_i       (select),
      .select_engine_i(select_engine),
      .accept_i       (accept),
      .accept_engine_i(accept_info.engine),
      .cal_edge_i     (cal_mon_edge),
      .strobe_i       (strobe),
      .rd_req_i       (mon_rd_req),
      .rd_addr_i      (mon_rd_addr),
      .rd_ready_o     (mon_rd_ready),
      .rd_data_o      (mon_rd_data),
      .detect_enable_i(mon_detect_enable),
      .threshold_i    (mon_threshold),
      .lock_i         (staging_lock),
      .prop_valid_o   (prop_valid),
      .prop_channel_o (prop_channel),
      .prop_ready_i   (prop_ready),
      .prop_count_o   (mon_prop_count)
  );

  // Leave the edge and stale outputs that no unit takes
  logic unused_line_state;
  assign unused_line_state = ^{line_edge[AcdLoBase-1:0], line_edge[NumLines-1:AcdHiBase],
                               line_stale[NumLines-1:AcdLoBase]};

endmodule
