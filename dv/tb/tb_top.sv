// Top-level testbench

module tb_top;
  import vt_tb_build_pkg::*;
  import vt_tb_pkg::*;

  vt_tb_if bus ();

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
    .cal_valid_i  (bus.cal_valid)
  );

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

    if (!$value$plusargs("TEST=%s", name)) name = "latency";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    // start high and fall before the first clock edge, so asynchronous resets see an edge
    bus.rst_n = 1;
    bus.cal_rst_n = 1;
    #(Period / 4);
    bus.rst_n = 0;
    bus.cal_rst_n = 0;
    vt_model_init(int'(SmallBuild));
    env = new(bus, longint'(seed));
    if ($value$plusargs("MAX_TICKS=%d", max_ticks)) env.max_ticks = longint'(max_ticks);
    env.check_header();
    test = name.substr(0, 3) == "cal_" ? make_cal_test(env, name) : make_test(env, name);
    $display("test %s, %s build, seed %0d", name, SmallBuild ? "small" : "large", seed);

    fork
      env.run();
      env.cal.run_clock();
    join_none

    // reset at start: asserted from time 0, released away from the clock edge
    repeat (4) @(env.tick_ev);
    bus.rst_n = 1;
    bus.cal_rst_n = 1;
    env.wait_out_of_reset();

    // run the test in a process of its own, so its wait fork sees only its own threads
    fork
      test.run();
    join
    env.report(name);
    $finish;
  end
endmodule
