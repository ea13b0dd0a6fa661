// Formal harness of the SpaceWire credits

module vt_spw_credit_formal
  import vt_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input spw_cfg_t                    cfg_i,
    input logic                        msg_valid_i,
    input msg_beats_t                  msg_i,
    input logic                        msg_again_i,
    input logic                        rx_pop_i,
    input logic                        reply_valid_i,
    input spw_nchar_t                  reply_char_i,
    input logic                        spw_d_i,
    input logic                        spw_s_i,
    input spw_tc_cfg_t                 tc_cfg_i,
    input time_t                       time_i,
    input logic                        strobe_i,
    input logic                        flywheel_i,
    input logic        [DataWidth-1:0] fly_period_i
);

  spw_status_t status;

  // Reset on the first tick, and leave the reset free after it
  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_ni);
  end

  vt_spw u_spw (
      .clk_i,
      .rst_ni,
      .cfg_i,
      .status_o    (status),
      .events_o    (),
      .msg_valid_i,
      .msg_i,
      .msg_again_i,
      .msg_start_o (),
      .msg_sent_o  (),
      .msg_finish_o(),
      .msg_rewind_o(),
      .rx_valid_o  (),
      .rx_char_o   (),
      .rx_pop_i,
      .reply_valid_i,
      .reply_char_i,
      .reply_take_o(),
      .reply_sent_o(),
      .reply_drop_o(),
      .spw_d_i,
      .spw_s_i,
      .spw_d_o     (),
      .spw_s_o     (),
      .tc_cfg_i,
      .time_i,
      .strobe_i,
      .flywheel_i,
      .fly_period_i,
      .tc_status_o (),
      .tc_events_o ()
  );

  vt_spw_credit_check u_check (
      .clk_i,
      .rst_ni,
      .nchar_take_i (u_spw.nchar_take),
      .status_i     (status),
      .queue_push_i (u_spw.queue_push),
      .queue_full_i (u_spw.queue_full),
      .queue_level_i(u_spw.queue_level)
  );

  // Strengthen the induction with the states that hold each credit
  // These facts are proved with the properties. The transmit credit is 0 outside Run and the
  // receive credit outside Connecting and Run, which rules out the unreachable states that
  // would add 8 to a full credit. The queue holds at most what was granted, and one place
  // more while a packet is open for the EEP of a cut.
  always_comb begin
    assert (status.state inside {SpwErrorReset, SpwErrorWait, SpwReady, SpwStarted,
                                 SpwConnecting, SpwRun});
    assert (status.state == SpwRun || status.tx_credit == '0);
    assert (status.state inside {SpwConnecting, SpwRun} || status.rx_credit == '0);
    assert (32'(u_spw.queue_level) + 32'(status.rx_credit) + 32'(u_spw.u_link.in_packet_q) <=
            SpwRxQueueDepth);
    assert (u_spw.queue_full == (32'(u_spw.queue_level) == SpwRxQueueDepth));
    assert (u_spw.queue_empty == (u_spw.queue_level == '0));
  end

endmodule
