// SpaceWire port

`include "vt_assert.svh"

module vt_spw
  import vt_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  spw_cfg_t                       cfg_i,
    output spw_status_t                    status_o,
    output spw_events_t                    events_o,
    input  logic                           msg_valid_i,
    input  msg_beats_t                     msg_i,
    input  logic                           msg_again_i,
    output logic                           msg_start_o,
    output logic                           msg_sent_o,
    output logic                           msg_finish_o,
    output logic                           msg_rewind_o,
    output logic                           rx_valid_o,
    output spw_nchar_t                     rx_char_o,
    input  logic                           rx_pop_i,
    input  logic                           reply_valid_i,
    input  spw_nchar_t                     reply_char_i,
    output logic                           reply_take_o,
    output logic                           reply_sent_o,
    output logic                           reply_drop_o,
    input  logic                           spw_d_i,
    input  logic                           spw_s_i,
    output logic                           spw_d_o,
    output logic                           spw_s_o,
    input  spw_tc_cfg_t                    tc_cfg_i,
    input  time_t                          time_i,
    input  logic                           strobe_i,
    input  logic                           flywheel_i,
    input  logic           [DataWidth-1:0] fly_period_i,
    output spw_tc_status_t                 tc_status_o,
    output spw_tc_events_t                 tc_events_o
);

  logic       rx_enable;
  logic       null_seen;
  logic       got_fct;
  logic       got_nchar;
  spw_nchar_t rx_nchar;
  logic       got_time;
  spw_code_t  rx_code;
  logic       err_disconnect;
  logic       err_parity;
  logic       parity_ok;
  logic       err_escape;

  logic       tx_enable;
  logic       run;
  logic       fct_allowed;
  logic       fct_due;
  logic       credit_ok;
  logic       nchar_valid;
  spw_nchar_t tx_nchar;
  logic       nchar_take;
  logic       fct_sent;
  logic       null_sent;
  logic       eop_out;
  logic       second_out;
  logic       packet_waiting;
  logic       time_valid;
  spw_code_t  time_code;
  logic       time_take;

  localparam int unsigned QueueLevelWidth = $clog2(SpwRxQueueDepth + 1);

  logic                             queue_push;
  spw_nchar_t                       queue_char;
  logic                             queue_full;
  logic                             queue_empty;
  logic       [QueueLevelWidth-1:0] queue_level;

  vt_spw_rx u_rx (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (rx_enable),
      .d_i             (spw_d_i),
      .s_i             (spw_s_i),
      .null_seen_o     (null_seen),
      .got_fct_o       (got_fct),
      .got_nchar_o     (got_nchar),
      .nchar_o         (rx_nchar),
      .got_time_o      (got_time),
      .code_o          (rx_code),
      .err_disconnect_o(err_disconnect),
      .err_parity_o    (err_parity),
      .parity_ok_o     (parity_ok),
      .err_escape_o    (err_escape)
  );

  vt_spw_tx u_tx (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (tx_enable),
      .run_i        (run),
      .rate_i       (cfg_i.rate),
      .fct_allowed_i(fct_allowed),
      .fct_due_i    (fct_due),
      .nchar_valid_i(nchar_valid),
      .nchar_i      (tx_nchar),
      .credit_ok_i  (credit_ok),
      .time_valid_i (time_valid),
      .time_code_i  (time_code),
      .nchar_take_o (nchar_take),
      .time_take_o  (time_take),
      .fct_sent_o   (fct_sent),
      .null_sent_o  (null_sent),
      .eop_out_o    (eop_out),
      .second_out_o (second_out),
      .d_o          (spw_d_o),
      .s_o          (spw_s_o)
  );

  vt_spw_link u_link (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .enable_i           (cfg_i.enable),
      .credit_timeout_i   (cfg_i.credit_timeout),
      .rx_enable_o        (rx_enable),
      .null_seen_i        (null_seen),
      .got_fct_i          (got_fct),
      .got_nchar_i        (got_nchar),
      .got_time_i         (got_time),
      .nchar_i            (rx_nchar),
      .code_i             (rx_code),
      .time_i             (time_i),
      .err_disconnect_i   (err_disconnect),
      .err_parity_i       (err_parity),
      .parity_ok_i        (parity_ok),
      .err_escape_i       (err_escape),
      .tx_enable_o        (tx_enable),
      .run_o              (run),
      .fct_allowed_o      (fct_allowed),
      .fct_due_o          (fct_due),
      .credit_ok_o        (credit_ok),
      .nchar_take_i       (nchar_take),
      .fct_sent_i         (fct_sent),
      .null_sent_i        (null_sent),
      .packet_waiting_i   (packet_waiting),
      .queue_level_i      (queue_level),
      .queue_push_o       (queue_push),
      .queue_char_o       (queue_char),
      .status_o           (status_o),
      .rx_time_o          (tc_status_o.rx_time),
      .last_code_o        (tc_status_o.last_code),
      .capture_time_o     (tc_status_o.capture_time),
      .capture_code_o     (tc_status_o.capture_code),
      .ev_disconnect_o    (events_o.disconnect),
      .ev_parity_o        (events_o.parity),
      .ev_escape_o        (events_o.escape),
      .ev_credit_o        (events_o.credit),
      .ev_sequence_o      (events_o.char_sequence),
      .ev_start_timeout_o (events_o.start_timeout),
      .ev_credit_timeout_o(events_o.credit_timeout),
      .ev_left_run_o      (events_o.left_run),
      .ev_received_o      (events_o.received),
      .ev_tick_o          (tc_events_o.tick),
      .ev_out_of_step_o   (tc_events_o.out_of_step),
      .ev_reserved_o      (tc_events_o.reserved)
  );

  vt_spw_pkt u_pkt (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .run_i           (run),
      .enable_i        (cfg_i.enable),
      .addr_enable_i   (cfg_i.addr_enable),
      .addr_i          (cfg_i.addr),
      .pid_enable_i    (cfg_i.pid_enable),
      .pid_i           (cfg_i.pid),
      .msg_valid_i     (msg_valid_i),
      .msg_i           (msg_i),
      .msg_again_i     (msg_again_i),
      .msg_start_o     (msg_start_o),
      .msg_sent_o      (msg_sent_o),
      .msg_finish_o    (msg_finish_o),
      .rewind_o        (msg_rewind_o),
      .reply_valid_i   (reply_valid_i),
      .reply_char_i    (reply_char_i),
      .reply_take_o    (reply_take_o),
      .reply_sent_o    (reply_sent_o),
      .reply_drop_o    (reply_drop_o),
      .nchar_valid_o   (nchar_valid),
      .nchar_o         (tx_nchar),
      .nchar_take_i    (nchar_take),
      .eop_out_i       (eop_out),
      .second_out_i    (second_out),
      .packet_waiting_o(packet_waiting),
      .ev_resent_o     (events_o.resent),
      .ev_sent_o       (events_o.sent)
  );

  // Hold the received characters for the RMAP target
  vt_fifo #(
      .Width($bits(spw_nchar_t)),
      .Depth(SpwRxQueueDepth)
  ) u_rxq (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (queue_push),
      .wdata_i(queue_char),
      .pop_i  (rx_pop_i),
      .rdata_o(rx_char_o),
      .full_o (queue_full),
      .empty_o(queue_empty),
      .level_o(queue_level)
  );

  assign rx_valid_o = !queue_empty;

  vt_spw_time u_time (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (tc_cfg_i),
      .strobe_i    (strobe_i),
      .flywheel_i  (flywheel_i),
      .fly_period_i(fly_period_i),
      .run_i       (run),
      .take_i      (time_take),
      .valid_o     (time_valid),
      .code_o      (time_code),
      .tx_time_o   (tc_status_o.tx_time),
      .ev_sent_o   (tc_events_o.sent),
      .ev_lost_o   (tc_events_o.lost)
  );

  // The route is latched by the message queue, not here
  logic unused_route;
  assign unused_route = ^cfg_i.route;

  // Check the port's own outputs
  `VT_ASSERT(OutputsKnown, !$isunknown({status_o, events_o, msg_start_o, msg_sent_o, msg_finish_o,
                                        msg_rewind_o, spw_d_o, spw_s_o}))
  `VT_ASSERT(NoSendWithoutCredit, nchar_take |-> status_o.tx_credit != '0)

  // Check the receive queue
  `VT_ASSERT(QueueNoOverflow, queue_push |-> !queue_full)
  `VT_ASSERT(QueueNoUnderflow, rx_pop_i |-> rx_valid_o)
  `VT_ASSERT(QueueOutputsKnown, !$isunknown({rx_valid_o, reply_take_o, reply_sent_o, reply_drop_o}))
  `VT_ASSERT(QueueCharKnown, rx_valid_o |-> !$isunknown(rx_char_o))
  `VT_ASSERT(PeerCreditBounded, 32'(status_o.rx_credit) <= SpwMaxCredit)

  `VT_COVER(QueueFull, queue_full)
  `VT_COVER(QueueAtGrantLimit, 32'(queue_level) + 32'(status_o.rx_credit) == SpwRxQueueDepth - 1)
  `VT_COVER(QueueEepWritten,
            queue_push && queue_char.kind == SpwCharEep && status_o.state != SpwRun)

`ifndef SYNTHESIS
  // Follow what the transmitter has started
  // A NULL is marked on its last bit, which still comes before the next unit starts.
  logic fct_since_connect_q;
  logic other_since_time_q;
  logic in_packet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fct_since_connect_q <= 1'b0;
      other_since_time_q  <= 1'b1;
      in_packet_q         <= 1'b0;
    end else begin
      fct_since_connect_q <= status_o.state inside {SpwConnecting, SpwRun} &&
          (fct_since_connect_q || fct_sent);
      if (time_take) begin
        other_since_time_q <= 1'b0;
      end else if (fct_sent || nchar_take || null_sent) begin
        other_since_time_q <= 1'b1;
      end
      if (!run || (nchar_take && tx_nchar.kind == SpwCharEop)) begin
        in_packet_q <= 1'b0;
      end else if (nchar_take) begin
        in_packet_q <= 1'b1;
      end
    end
  end
`endif

  // Check the time codes sent
  `VT_ASSERT(TimeCodeInRun, time_take |-> run)
  `VT_ASSERT(TimeCodeAfterFct, time_take |-> fct_since_connect_q)
  `VT_ASSERT(TimeCodesApart, time_take |-> other_since_time_q)
  `VT_ASSERT(TimeEventsOneWide, tc_events_o.sent |=> !tc_events_o.sent)
  `VT_ASSERT(TimeOutputsKnown, !$isunknown({tc_status_o, tc_events_o}))

  `VT_COVER(TimeCodeInPacket, time_take && in_packet_q)

  `VT_COVER(PacketFinished, msg_finish_o)
  `VT_COVER(LinkRewound, msg_rewind_o)

endmodule
