// Top-level testbench

// Tick arithmetic mixes 32-bit draws and settings with 64-bit ticks, as in vt_tb_pkg.
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
package vt_tb_rmap_pkg;
  import vt_tb_build_pkg::*;
  import vt_tb_pkg::*;
  `include "vt_tb_rmap.svh"
  `include "vt_tb_rmap_wrap.svh"
endpackage
// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC

module tb_top;
  import vt_tb_build_pkg::*;
  import vt_tb_pkg::*;
  import vt_tb_rmap_pkg::*;

  vt_tb_if bus ();
  vt_tb_peer_if peer ();

  vt_top dut (
    .clk_i        (bus.clk),
    .rst_ni       (bus.rst_n),
    .trk_i        (bus.trk),
    .acd_lo_i     (bus.acd_lo),
    .acd_hi_i     (bus.acd_hi),
    .ext_i        (bus.ext),
    .pps_i        (bus.pps),
    .fe_busy_i    (bus.fe_busy),
    .trig_accept_o(bus.trig_accept),
    .tower_read_o (bus.tower_read),
    .acc_tdata_o  (bus.acc_tdata),
    .acc_tvalid_o (bus.acc_tvalid),
    .acc_tready_i (bus.acc_tready),
    .acc_tlast_o  (bus.acc_tlast),
    .rec_tdata_o  (bus.rec_tdata),
    .rec_tvalid_o (bus.rec_tvalid),
    .rec_tready_i (bus.rec_tready),
    .rec_tlast_o  (bus.rec_tlast),
    .paddr_i      (bus.paddr),
    .psel_i       (bus.psel),
    .penable_i    (bus.penable),
    .pwrite_i     (bus.pwrite),
    .pwdata_i     (bus.pwdata),
    .pstrb_i      (bus.pstrb),
    .pprot_i      (bus.pprot),
    .pready_o     (bus.pready),
    .prdata_o     (bus.prdata),
    .pslverr_o    (bus.pslverr),
    .irq_o        (bus.irq),
    .cal_clk_i    (bus.cal_clk),
    .cal_rst_ni   (bus.cal_rst_n),
    .cal_sum_i    (bus.cal_sum),
    .cal_par_i    (bus.cal_par),
    .cal_valid_i  (bus.cal_valid),
    .spw_d_o      (bus.spw_d_o),
    .spw_s_o      (bus.spw_s_o),
    .spw_d_i      (bus.spw_d_i),
    .spw_s_i      (bus.spw_s_i)
  );

  vt_tb_spw_node node (
    .clk_i (bus.clk),
    .rst_ni(bus.rst_n),
    .d_i   (bus.spw_d_o),
    .s_i   (bus.spw_s_o),
    .d_o   (bus.spw_d_i),
    .s_o   (bus.spw_s_i)
  );

  // Peer settings and commands, each taken once when its count moves on. A simulator may wake
  // these blocks at time 0 without a change.
  int settings_taken = 0;
  int injections_taken = 0;
  int sends_taken = 0;

  always @(peer.settings) if (peer.settings != settings_taken) begin
    settings_taken = peer.settings;
    node.enable = peer.enable;
    node.start_period_ps = peer.start_period_ps;
    node.run_period_ps = peer.run_period_ps;
    node.skew_ps = peer.skew_ps;
    node.buffer_chars = peer.buffer_chars;
    node.withhold_credit = peer.withhold_credit;
    node.drain = peer.drain;
    node.expect_run_ticks = peer.expect_run_ticks;
  end

  always @(peer.injections) if (peer.injections != injections_taken) begin
    injections_taken = peer.injections;
    node.inject(vt_tb_spw_pkg::spw_inject_e'(peer.inject_kind), peer.inject_at);
  end

  always @(peer.sends) if (peer.sends != sends_taken) begin
    byte unsigned bytes[$];
    sends_taken = peer.sends;
    bytes = {};
    for (int i = 0; i < peer.send_length; i++) bytes.push_back(peer.send_bytes[i]);
    node.send_packet(bytes);
  end

  // Time codes: requests to the node, and the node's logs of the codes it sent and received. A sent code
  // is passed on once the flag after it is known, or once a later whole code shows that the link cut it.
  int tc_sent_copied = 0;
  int tc_received_copied = 0;

  always @(posedge bus.clk) begin
    spw_tc_request_t request;
    while (node_tc_requests.size() != 0) begin
      request = node_tc_requests.pop_front();
      node.send_time_code(request.code, request.at_tick, request.bad_parity, request.in_packet);
    end
    while (tc_sent_copied < node.tc_sent.size() &&
           (node.tc_sent[tc_sent_copied].flag_tick >= 0 ||
            (tc_sent_copied + 1 < node.tc_sent.size() && node.tc_sent[tc_sent_copied+1].last_tick >= 0))) begin
      node_tc_sent.push_back(node.tc_sent[tc_sent_copied]);
      tc_sent_copied++;
    end
    while (tc_received_copied < node.tc_received.size()) begin
      node_tc_received.push_back(node.tc_received[tc_received_copied]);
      tc_received_copied++;
    end
    node_tc_rule_errors = node.tc_rule_errors;
    node_tc_missed = node.tc_missed;
  end

  // RMAP: packets and settings to the node, and the node's logs of what it sent and received
  int rmap_chars_copied = 0;
  int rmap_replies_copied = 0;
  int rmap_strays_copied = 0;

  always @(posedge bus.clk) begin
    rmap_node_packet_t packet;
    while (rmap_node_sends.size() != 0) begin
      packet = rmap_node_sends.pop_front();
      if (packet.eep) node.send_packet_eep(packet.bytes);
      else node.send_packet(packet.bytes);
    end
    node.log_nchars = rmap_node_log;
    node.addr_enable = rmap_node_addr_enable;
    node.pid_enable = rmap_node_pid_enable;
    node.msg_pid = rmap_node_msg_pid;
    node.reply_prefixes = rmap_node_prefixes;
    while (rmap_chars_copied < node.nchars_sent.size()) begin
      rmap_node_chars.push_back(node.nchars_sent[rmap_chars_copied]);
      rmap_chars_copied++;
    end
    while (rmap_replies_copied < node.replies.size()) begin
      rmap_node_replies.push_back(node.replies[rmap_replies_copied]);
      rmap_replies_copied++;
    end
    while (rmap_strays_copied < node.strays.size()) begin
      rmap_node_strays.push_back(node.strays[rmap_strays_copied]);
      rmap_strays_copied++;
    end
    rmap_node_pid_messages = node.pid_messages;
    rmap_node_tx_credit = node.tx_credit;
    rmap_node_send_waiting = node.send_queue.size();
  end

  // peer observations
  assign peer.state = node.state;
  assign peer.nchars_received = node.nchars_received;
  assign peer.rate_errors = node.rate_errors;
  assign peer.errors_detected = node.errors_detected;

  // Copy each packet into the ring. The node keeps every packet, so count the ones copied.
  int packets_copied = 0;
  always @(node.packet_ev) begin
    while (packets_copied < node.received.size()) begin
      automatic int slot = peer.received % PeerSlots;
      automatic int length = node.received[packets_copied].bytes.size();
      for (int i = 0; i < length && i < PeerMaxBytes; i++)
        peer.rx_bytes[slot][i] = node.received[packets_copied].bytes[i];
      peer.rx_length[slot] = length;
      peer.rx_eep[slot] = node.received[packets_copied].eep;
      peer.rx_eop[slot] = node.received[packets_copied].eop_tick;
      peer.rx_start[slot] = node.received[packets_copied].start_tick;
      peer.received++;
      packets_copied++;
    end
  end

  // clock
  initial begin
    bus.clk = 0;
    forever #(Period / 2) bus.clk = ~bus.clk;
  end

  initial begin
    vt_env env;
    vt_test test;
    string name;
    int seed;
    int max_ticks;
    longint unsigned preset;

    if (!$value$plusargs("TEST=%s", name)) name = "latency";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    // start high and fall before the first clock edge, so asynchronous resets see an edge
    bus.rst_n = 1;
    bus.cal_rst_n = 1;
    #(Period / 4);
    bus.rst_n = 0;
    bus.cal_rst_n = 0;
    vt_model_init(int'(SmallBuild));
    env = new(bus, peer, longint'(seed));
    if ($value$plusargs("MAX_TICKS=%d", max_ticks)) env.max_ticks = longint'(max_ticks);
    env.check_header();
    if (name.substr(0, 3) == "cal_") test = make_cal_test(env, name);
    else if (name.substr(0, 3) == "spw_") test = make_spw_test(env, name);
    else if (name == "rmap_wrap") begin
      vt_rmap_wrap_test wrap;
      wrap = new(env, name);
      test = wrap;
    end else if (name.substr(0, 4) == "rmap_") test = make_rmap_test(env, name);
    else test = make_test(env, name);
    $display("test %s, %s build, seed %0d", name, SmallBuild ? "small" : "large", seed);

    fork
      env.run();
      env.cal.run_clock();
    join_none

    // reset at start: asserted before the first clock edge, released at the loop's reset point
    repeat (4) @(env.reset_point);
    bus.rst_n = 1;
    bus.cal_rst_n = 1;
    env.wait_out_of_reset();

    // Deposit a tick count in the time unit's registers, on tick 2 before any traffic, so that a
    // test can reach a carry of the low word. The force is released within the same cycle, and a
    // released variable keeps the forced value until the next edge counts on from it. The unit's
    // checks that the count steps by one are off for the edge that takes the deposit. A netlist
    // has no such registers by name, so its runs leave the deposit out and refuse the option.
`ifdef VT_NETLIST
    if ($value$plusargs("TIME_PRESET=%h", preset))
      $fatal(1, "a tick count cannot be deposited in a netlist");
`else
    if ($value$plusargs("TIME_PRESET=%h", preset)) begin
      env.wait_tick(2);
      $assertoff(0, dut.u_time);
      force dut.u_time.low_q = preset[31:0];
      force dut.u_time.high_q = preset[63:32];
      force dut.u_time.wrap_q = 1'b0;
      #(Period / 8);
      release dut.u_time.low_q;
      release dut.u_time.high_q;
      release dut.u_time.wrap_q;
      vt_model_time_preset(env.tick, preset);
      wrap_preset_tick = env.tick;
      wrap_preset_value = preset;
      env.note($sformatf("tick count 0x%h deposited on tick %0d", preset, env.tick));
      env.wait_tick(3);
      $asserton(0, dut.u_time);
    end
`endif

    // run the test in a process of its own, so its wait fork sees only its own threads
    fork
      test.run();
    join
    env.report(name);
    $finish;
  end
endmodule
