// Packetizer harness for the equivalence proof of mutant M129

module mutant_M129
  import vt_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             run_i,
    input  logic             enable_i,
    input  logic             addr_enable_i,
    input  logic       [7:0] addr_i,
    input  logic             pid_enable_i,
    input  logic       [7:0] pid_i,
    input  logic             msg_valid_i,
    input  msg_beats_t       msg_i,
    input  logic             msg_again_i,
    output logic             msg_start_o,
    output logic             msg_sent_o,
    output logic             msg_finish_o,
    output logic             rewind_o,
    input  logic             reply_valid_i,
    input  spw_nchar_t       reply_char_i,
    output logic             reply_take_o,
    output logic             reply_sent_o,
    output logic             reply_drop_o,
    output logic             nchar_valid_o,
    output spw_nchar_t       nchar_o,
    input  logic             nchar_take_i,
    input  logic             eop_out_i,
    input  logic             second_out_i,
    output logic             packet_waiting_o,
    output logic             ev_resent_o,
    output logic             ev_sent_o
);

  // Reset on the first tick, and whenever the input asks
  logic powered_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) powered_q <= 1'b1;

  assign rst_n = rst_ni && powered_q;

  // Offer replies as the RMAP target does
  // The target's reply valid is a register that the same reset clears, so it is low in reset
  // and on the first tick after it. Every other input is free on every tick.
  logic target_live_q;
  logic reply_valid;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      target_live_q <= 1'b0;
    end else begin
      target_live_q <= 1'b1;
    end
  end

  assign reply_valid = reply_valid_i && target_live_q;

  vt_spw_pkt u_pkt (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .run_i           (run_i),
      .enable_i        (enable_i),
      .addr_enable_i   (addr_enable_i),
      .addr_i          (addr_i),
      .pid_enable_i    (pid_enable_i),
      .pid_i           (pid_i),
      .msg_valid_i     (msg_valid_i),
      .msg_i           (msg_i),
      .msg_again_i     (msg_again_i),
      .msg_start_o     (msg_start_o),
      .msg_sent_o      (msg_sent_o),
      .msg_finish_o    (msg_finish_o),
      .rewind_o        (rewind_o),
      .reply_valid_i   (reply_valid),
      .reply_char_i    (reply_char_i),
      .reply_take_o    (reply_take_o),
      .reply_sent_o    (reply_sent_o),
      .reply_drop_o    (reply_drop_o),
      .nchar_valid_o   (nchar_valid_o),
      .nchar_o         (nchar_o),
      .nchar_take_i    (nchar_take_i),
      .eop_out_i       (eop_out_i),
      .second_out_i    (second_out_i),
      .packet_waiting_o(packet_waiting_o),
      .ev_resent_o     (ev_resent_o),
      .ev_sent_o       (ev_sent_o)
  );

endmodule
