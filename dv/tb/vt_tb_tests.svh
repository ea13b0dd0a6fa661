// Tests

// Common steps of the tests
class vt_base_test extends vt_test;
  int epoch_before;

  function new(vt_env env, string name);
    super.new(env, name);
  endfunction

  function int arg(string name, int fallback);
    int v;
    // Plusarg patterns leave out the leading plus
    if (name.len() > 0 && name[0] == "+") name = name.substr(1, name.len() - 1);
    if ($value$plusargs({name, "=%d"}, v)) return v;
    return fallback;
  endfunction

  // Random legal image whose CAL_LO, CAL_HI and TKR words each reach a plain engine
  function vt_image probe_image(int lmin, int lmax, real delay_prob);
    vt_image img = new();
    img.randomize_legal(env.rng, lmin, lmax, delay_prob, 0.0);
    img.set_menu(img.word['h003][7:0] | 8'h0D, img.word['h003][11:8]);
    img.set_class(0, env.rng.range(16, 80), env.rng.below(4), env.rng.below(512));
    img.set_class(3, env.rng.range(4, 40), env.rng.below(4), env.rng.below(512));
    img.make_plain('h01, env.rng.below(16));
    img.make_plain('h04, env.rng.below(16));
    img.make_plain('h08, env.rng.below(16));
    return img;
  endfunction

  // Quiet image for the corner cases: short stretches, no delays, plain engine 0
  function vt_image plain_image(int window, bit [7:0] request_mask);
    vt_image img = new();
    img.set_window(window);
    img.set_menu(request_mask, 4'h0);
    img.set_class(0, 20, 1, 511);
    img.set_class(1, 8, 1, 511);
    img.set_class(2, 8, 1, 511);
    img.set_class(3, 4, 1, 511);
    for (int w = 0; w < 256; w++) img.set_entry(w, 16'h0001);
    for (int t = 0; t < Towers; t++) img.set_map(t, (3 * t + 1) % Tiles, 1'b1);
    return img;
  endfunction

  // Stage and arm; the commit follows with a timed access
  task prepare(vt_image img);
    bit [31:0] status;
    env.epoch(epoch_before);
    env.stage(img);
    env.arm(status, img.crc());
    if ((status & env.c("CFG_STATUS_ARMED")) == 0) env.err($sformatf("arm refused, status %h", status));
  endtask

  // Commit access on tick w, so a switch on a quiet tick lands on w + 1
  task commit_at(vt_image img, longint w);
    bit slverr;
    env.wr_at(w, env.c("CFG_KEY"), env.c("COMMIT_KEY"), slverr);
    env.take(img);
  endtask

  // Wait for the switch of the last prepared commit
  task settle();
    env.wait_switch(epoch_before);
  endtask

  task quiet(int ticks);
    env.wait_ticks(ticks);
  endtask

  // Read IRQ_STATUS and clear the bits it shows
  task irq_clear();
    bit [31:0] v;
    env.reg_rd("IRQ_STATUS", v);
    if (v != 0) env.reg_wr("IRQ_STATUS", v);
  endtask

  task strobe_and_check();
    env.pps_at(env.tick + 4);
    env.wait_ticks(12);
    env.check_snapshot();
  endtask
endclass

// Accept exactly 40 ticks after the aligned tick, for every filter length and delay
class vt_latency_test extends vt_base_test;
  function new(vt_env env);
    super.new(env, "latency");
  endfunction

  task run();
    int rounds = arg("+ROUNDS", SmallBuild ? 16 : 8);
    int probes = arg("+PROBES", 6);
    longint t;

    env.strict_accepts = 1;
    for (int r = 0; r < rounds; r++) begin
      vt_image img = probe_image(64, 160, 1.0);
      for (int cls = 0; cls < 4; cls++)
        img.set_class(cls, img.stretch(cls) < 16 && cls == 0 ? 16 : (img.stretch(cls) == 0 ? 4 : img.stretch(cls)),
                      r % 4, int'(img.word['h010 + cls][20:12]));
      img.set_delay(ChanExt + 0, r % 16);
      img.set_delay(ChanExt + 1, (r + 7) % 16);
      env.configure(img);
      env.note($sformatf("round %0d: filter %0d, CAL_LO delay %0d, window %0d", r, r % 4, r % 16, img.window()));
      t = env.tick + 20;
      for (int p = 0; p < probes; p++) begin
        longint a;
        env.wait_tick(t - 4);
        case (env.rng.below(3))
          0: a = env.probe_ext(0, t);
          1: a = env.probe_ext(1, t);
          default: a = env.probe_tower(env.rng.below(Towers), t);
        endcase
        t = (a > t ? a : t) + img.window() + env.rng.range(40, 90);
      end
      env.wait_tick(t);
    end

    // Across commits: probes at random offsets from the decision tick, checked by the model
    env.strict_accepts = 0;
    for (int r = 0; r < rounds / 2; r++) begin
      vt_image img = probe_image(64, 160, 0.3);
      longint w, d;
      prepare(img);
      quiet(env.active.window() + 60);
      w = env.tick + 40;
      d = w + 1;
      fork
        commit_at(img, w);
      join_none
      env.wait_tick(w - 30);
      repeat (3) begin
        longint at = d + env.rng.range(-20, 30);
        if (env.rng.chance(0.5)) void'(env.probe_ext(env.rng.below(2), at, 0));
        else void'(env.probe_tower(env.rng.below(Towers), at, 0));
      end
      env.wait_tick(d + 60);
      wait fork;
      settle();
    end

    // Several primitives at random relative offsets
    for (int r = 0; r < rounds * 2; r++) begin
      longint at;
      int tw = env.rng.below(Towers);
      quiet(env.active.window() + 60);
      at = env.tick + 10;
      env.proton(tw, at + env.rng.range(-8, 8) + 8);
      env.pulse_at(ChanExt + 0, at + env.rng.below(16), env.rng.range(1, 5));
      env.pulse_at(ChanExt + 1, at + env.rng.below(16), env.rng.range(1, 5));
      if (env.rng.chance(0.5)) env.pulse_at(ChanHi + env.rng.below(Tiles), at + env.rng.below(16), 3);
    end
    env.drain();
  endtask
endclass

// 250 kHz Poisson requests against a 2 us window and a record sink ready 75% of the time
class vt_throughput_test extends vt_base_test;
  function new(vt_env env);
    super.new(env, "throughput");
  endfunction

  task run();
    int requests = arg("+REQUESTS", 120);
    vt_image img = new();
    longint start, stop;
    img.randomize_legal(env.rng, 960, 960, 0.05, 0.0);
    img.set_busy_enables(0);
    for (int w = 0; w < 256; w++) img.set_entry(w, 16'h0001);
    img.set_engine(0, 0, 3, 0);
    img.set_menu(8'hFF, 4'hF);
    env.configure(img);

    env.rec.ready_prob = 0.75;
    env.acc.ready_prob = 0.9;
    start = env.tick;
    env.traffic(1920.0, env.tick + longint'(requests) * 1920);
    stop = env.tick;
    env.note($sformatf("record port: tvalid on %0.1f%% of ticks, beats on %0.1f%%, %0d records",
                       100.0 * real'(env.rec.valid_ticks) / real'(stop - start),
                       100.0 * real'(env.rec.hs_beats) / real'(stop - start), env.rec.items));
    env.note($sformatf("message port: tvalid on %0.2f%% of ticks, %0d accepts over %0d ticks",
                       100.0 * real'(env.acc.valid_ticks) / real'(stop - start), env.accepts, stop - start));
    env.note($sformatf("%0d Poisson requests drawn", env.events));
    env.drain();
  endtask
endclass

// Random commits under 100 kHz traffic, each costing at most 44 Config ticks
class vt_commits_test extends vt_base_test;
  function new(vt_env env);
    super.new(env, "commits");
  endfunction

  task run();
    int commits = arg("+COMMITS", SmallBuild ? 24 : 10);
    bit stop;
    bit [31:0] last[10];

    env.acc.ready_prob = 0.8;
    env.rec.ready_prob = 0.8;
    // the strobe sources are enabled in the accounting and flywheel tests
    env.reg_wr("IRQ_ENABLE", env.c("IRQ_ALL") & ~(env.c("IRQ_STROBE") | env.c("IRQ_FLYWHEEL")));
    fork
      env.traffic(4800.0, 64'h7FFF_FFFF_FFFF);
    join_none
    for (int i = 0; i < commits; i++) begin
      vt_image img = new();
      bit ok;
      int e0;
      img.randomize_legal(env.rng, 64, 400, 0.05, 0.01);
      strobe_and_check();
      env.epoch(e0);
      env.arm_commit(img, ok);
      if (ok) begin
        env.wait_switch(e0);
        env.take(img);
      end
      env.wait_ticks(60);
      strobe_and_check();
      for (int k = 0; k < 10; k++) env.rd(env.c("SNAP_LAST") + 4 * k, last[k]);
      if (last[env.c("SNAP_DEAD_CONFIG") / 4] > 44) env.err($sformatf("commit %0d cost %0d Config ticks", i, last[env.c("SNAP_DEAD_CONFIG") / 4]));
      irq_clear();
      if (i % 10 == 0) env.note($sformatf("commit %0d of %0d, epoch %0d", i, commits, e0 + 1));
    end
    disable fork;
    env.note($sformatf("%0d commits, %0d Poisson requests drawn, %0d accepts", commits, env.events,
                       env.accepts));
    env.drain();
  endtask
endclass

// Dead-time accounting at every strobe, PPS and flywheel
class vt_accounting_test extends vt_base_test;
  function new(vt_env env);
    super.new(env, "accounting");
  endfunction

  task run();
    int strobes = arg("+STROBES", 12);
    vt_image img = new();
    bit [31:0] v;
    img.randomize_legal(env.rng, 64, 300, 0.05, 0.0);
    img.set_busy_enables(4'hF);
    env.configure(img);
    env.reg_wr("FLY_PERIOD", 4000);
    env.reg_wr("IRQ_ENABLE", env.c("IRQ_ALL"));
    env.acc.ready_prob = 0.3;
    env.rec.ready_prob = 0.3;
    fork
      env.traffic(500.0, 64'h7FFF_FFFF_FFFF);
      forever begin
        env.busy_at(env.rng.below(BusyLines), env.tick + 5, env.rng.range(1, 60));
        env.wait_ticks(env.rng.range(100, 900));
      end
    join_none
    for (int i = 0; i < strobes; i++) begin
      int gap = env.rng.range(1000, 6000);
      if (env.rng.chance(0.6)) begin
        env.pps_at(env.tick + gap, env.rng.range(1, 20));
        env.wait_ticks(gap + 30);
      end else env.wait_ticks(gap);
      env.check_snapshot();
      env.reg_rd("TIME_STATUS", v);
      env.reg_rd("TIME_LO", v);
      env.reg_rd("TIME_HI", v);
      irq_clear();
    end
    disable fork;
    env.drain();
    env.check_snapshot();
  endtask
endclass

// Reset in mid-traffic and mid-commit
class vt_reset_test extends vt_base_test;
  function new(vt_env env);
    super.new(env, "reset");
  endfunction

  task first_access();
    vt_apb_txn t;
    env.acc.ready_prob = 1.0;
    env.rec.ready_prob = 1.0;
    t = env.post(0, env.c("ID"), 0);
    while (!t.done) @(env.tick_ev);
    // the setup phase fell in reset, so the access is answered on tick 1
    if (t.tick != 1) env.err($sformatf("first access landed on tick %0d", t.tick));

    // Read the release number
    t = env.post(0, env.c("VERSION"), 0);
    while (!t.done) @(env.tick_ev);

    // Read the interrupt status, which only this test's strobe may have set
    t = env.post(0, env.c("IRQ_STATUS"), 0);
    while (!t.done) @(env.tick_ev);
  endtask

  task run();
    vt_image img = new();
    bit ok;
    int length;
    img.randomize_legal(env.rng, 64, 300, 0.05, 0.0);
    env.configure(img);
    // irq_o is high from the arm and the switch until the reset
    env.reg_wr("IRQ_ENABLE", env.c("IRQ_ALL") & ~(env.c("IRQ_STROBE") | env.c("IRQ_FLYWHEEL")));

    // mid-traffic, with the reset's length drawn before the traffic thread starts drawing
    length = env.rng.range(1, 6);
    fork
      env.traffic(300.0, env.tick + 6000);
    join_none
    env.wait_ticks(env.rng.range(2000, 5000));
    env.note("reset in mid-traffic");
    // PPS already high when reset ends counts as a rising edge
    env.lines.pulse(vt_lines::PpsChan, env.cyc + 2, 30);
    env.reset(length);
    first_access();
    wait fork;
    env.lines.clear();
    env.wait_ticks(200);

    // mid-commit: pending behind a long window
    img = new();
    img.randomize_legal(env.rng, 4000, 4000, 0.0, 0.0);
    img.make_plain('h04, 0);
    img.set_menu(8'h04, 0);
    env.configure(img);
    void'(env.probe_ext(0, env.tick + 10, 0));
    env.wait_ticks(100);
    img = new();
    img.randomize_legal(env.rng, 64, 300, 0.05, 0.0);
    env.arm_commit(img, ok);
    env.wait_ticks(50);
    env.note("reset in mid-commit");
    env.reset(3);
    first_access();
    env.configure(img);
    fork
      env.traffic(400.0, env.tick + 8000);
    join
    env.drain();
  endtask
endclass

// Release of rst_ni at phases across a cycle, with a track, the PPS and a busy line high across it
class vt_reset_release_test extends vt_base_test;
  // Release phases after a clk_i rising edge, clear of the edge, the drive and the checks
  int phases[7] = '{1, Period / 8, Period * 3 / 8, Period * 5 / 8, ResetPhase, Period * 7 / 8, Period - 1};
  int rounds_on_time;
  int rounds;

  function new(vt_env env);
    super.new(env, "reset_release");
  endfunction

  // Reset of the given length released at the given phase, with every line of tower t high from
  // `start` ticks after tick 0 until two ticks after the condition's tick, the PPS from tick -2 to 2
  // and busy line `line` from tick -1 to 1. The call must come on a tick, before its reset point.
  task release_round(int phase, int start, int cycles, int t, int line, bit predict);
    longint zero = env.cyc + cycles + 2;
    longint condition = start < 0 ? 0 : start;
    bit [31:0] v;
    env.note($sformatf("rst_ni for %0d edges, released %0d units after an edge, tower %0d from tick %0d, busy line %0d",
                       cycles, phase, t, start, line));
    for (int p = 0; p < Pairs; p++)
      for (int q = 0; q < 2; q++) env.lines.pulse(trk_chan(t, p, q), zero + start, int'(condition) - start + 3);
    env.lines.pulse(vt_lines::PpsChan, zero - 2, 5);
    env.lines.pulse(vt_lines::BusyChan + line, zero - 1, 3);
    env.reset(cycles, phase);
    if (predict) env.exp_acc[condition + 40] = 1;
    env.wait_out_of_reset();
    if (env.tick0_edge != zero)
      env.err($sformatf("tick 0 follows edge %0d, the release gives edge %0d", env.tick0_edge, zero));

    // Tick count, then the strobe of the PPS captured on tick 0 and a later one
    env.reg_rd("TIME_LO", v);
    env.wait_tick(10);
    env.check_snapshot();
    env.pps_at(150);
    env.wait_tick(170);
    env.check_snapshot();
    if (env.strict_accepts) begin
      rounds++;
      if (env.last_accept == condition + 40) rounds_on_time++;
    end
    env.note($sformatf("condition on tick %0d, first accept on tick %0d, %0d strobes", condition, env.last_accept,
                       env.snap_count));
  endtask

  task run();
    int traffic_rounds = arg("+TRAFFIC_ROUNDS", 4);

    // Every pair of phase and start, each on its own reset, quiet otherwise
    env.strict_accepts = 1;
    for (int round = 0; round < 8 * $size(phases); round++) begin
      release_round(phases[round % $size(phases)], round % 8 - 4, 4 + round % 3, round % Towers, round % BusyLines, 1);
      env.drain();
    end

    // rst_ni alone in mid-traffic. The round's draws come before the traffic thread starts.
    env.strict_accepts = 0;
    for (int round = 0; round < traffic_rounds; round++) begin
      int phase = phases[env.rng.below($size(phases))];
      int start = env.rng.range(-4, 3);
      int cycles = env.rng.range(4, 6);
      int t = env.rng.below(Towers);
      int line = env.rng.below(BusyLines);
      int gap = env.rng.range(500, 1500);
      fork
        env.traffic(300.0, env.tick + 3000);
      join_none
      env.wait_ticks(gap);
      release_round(phase, start, cycles, t, line, start <= 0);
      wait fork;
      env.drain();
    end
    env.note($sformatf("%0d of %0d quiet releases gave the first accept 40 ticks after the condition", rounds_on_time,
                       rounds));
    if (rounds != 8 * $size(phases) || rounds_on_time != rounds)
      env.err("a quiet release gave its first accept off tick 40 after the condition");
  endtask
endclass

// Both streams stalled until the queues fill
class vt_backpressure_test extends vt_base_test;
  function new(vt_env env);
    super.new(env, "backpressure");
  endfunction

  task run();
    vt_image img = plain_image(64, 8'h0D);
    bit [31:0] last[10];
    longint accepts_before;
    env.configure(img);
    env.acc.hold_off = 1;
    env.rec.hold_off = 1;
    accepts_before = env.accepts;
    env.traffic(150.0, env.tick + 20000);
    env.pps_at(env.tick + 4);
    env.wait_ticks(12);
    env.check_snapshot();
    for (int k = 0; k < 10; k++) env.rd(env.c("SNAP_LAST") + 4 * k, last[k]);
    if (env.accepts - accepts_before > 4) env.err($sformatf("%0d accepts with the record stream stalled", env.accepts - accepts_before));
    if (last[env.c("SNAP_DEAD_FIFO") / 4] == 0 || last[env.c("SNAP_LOST_FIFO") / 4] == 0) env.err("no Fifo dead time or Fifo loss with both streams stalled");
    env.note($sformatf("stalled: %0d accepts, Fifo dead %0d, lost %0d", env.accepts - accepts_before, last[env.c("SNAP_DEAD_FIFO") / 4], last[env.c("SNAP_LOST_FIFO") / 4]));
    env.acc.hold_off = 0;
    env.rec.hold_off = 0;
    env.acc.ready_prob = 0.5;
    env.rec.ready_prob = 0.5;
    env.traffic(400.0, env.tick + 20000);
    env.drain();
  endtask
endclass

// Rate monitor counts after every strobe, and the noisy-channel detector's proposals
class vt_monitor_test extends vt_base_test;
  function new(vt_env env);
    super.new(env, "monitor");
  endfunction

  task read_interval();
    bit [31:0] count0, count1, v;
    do begin
      env.reg_rd("SNAP_COUNT", count0);
      for (int i = 0; i < NumLines + 32; i++) env.rd(env.c("MON_LAST") + 4 * i, v);
      for (int i = 0; i < NumLines + 32; i += 7) env.rd(env.c("MON_PREV") + 4 * i, v);
      env.reg_rd("SNAP_COUNT", count1);
    end while (count0 != count1);
  endtask

  // Read the mask words and the proposal count while a detector run may be writing them
  task watch_detector(int ticks);
    bit [31:0] v;
    longint stop = env.tick + ticks;
    while (env.tick < stop) begin
      for (int a = 'h040; a < 'h040 + MaskWords; a++) env.rd(env.c("IMG_STAGING") + 4 * a, v);
      env.reg_rd("MON_PROPOSALS", v);
    end
  endtask

  task run();
    int strobes = arg("+STROBES", 4);
    vt_image img = probe_image(64, 200, 0.2);
    bit [31:0] v;
    env.configure(img);
    env.reg_wr("IRQ_ENABLE", env.c("IRQ_ALL") & ~(env.c("IRQ_STROBE") | env.c("IRQ_FLYWHEEL")));
    env.add_noise(6, 0.02);
    fork
      env.traffic(700.0, 64'h7FFF_FFFF_FFFF);
    join_none
    for (int i = 0; i < strobes; i++) begin
      int gap = env.rng.range(3000, 6000);
      env.pps_at(env.tick + gap, 3);
      env.wait_ticks(gap + 20);
      read_interval();
      env.check_snapshot();
      env.note($sformatf("interval %0d read", i));
    end

    // detector on: noisy channels are masked in staging
    for (int cls = 0; cls < 4; cls++) begin
      bit slverr;
      env.wr(env.c("MON_THRESHOLD") + 4 * cls, 40, slverr);
    end
    // The detector runs at once on the last interval, and again after the next strobe
    env.reg_wr("MON_CTRL", env.c("MON_DETECT_ENABLE"));
    watch_detector(1100);
    env.reg_rd("MON_PROPOSALS", v);
    env.note($sformatf("%0d mask proposals on the last interval", v));
    irq_clear();
    env.pps_at(env.tick + 10, 3);
    env.wait_ticks(14);
    watch_detector(1100);
    read_interval();
    env.reg_rd("MON_PROPOSALS", v);
    env.note($sformatf("%0d mask proposals", v));
    env.reg_wr("MON_CTRL", 0);
    env.wait_ticks(20);
    for (int a = 'h040; a < 'h040 + MaskWords; a++) begin
      env.rd(env.c("IMG_STAGING") + 4 * a, v);
      env.staged.word[a] = v;
    end
    disable fork;
    env.lines.noisy.delete();
    env.drain();
  endtask
endclass

// Noisy-channel detector over a storm on most channels: a full run, then its mask armed and committed
class vt_detect_storm_test extends vt_base_test;
  function new(vt_env env);
    super.new(env, "detect_storm");
  endfunction

  task read_masks(string base, output bit [31:0] words[MaskWords]);
    for (int w = 0; w < MaskWords; w++) env.rd(env.c(base) + 4 * ('h040 + w), words[w]);
  endtask

  task run();
    vt_image img = plain_image(100, 8'h01);
    vt_image masked;
    bit [31:0] proposals0, proposals, v;
    bit [31:0] words[MaskWords];
    int pulses[NumLines];
    int noisy = 0;
    longint base, strobe, done_by, access, accepts0;
    bit slverr;

    // Request on TKR with the spares enabled, and preset a few mask bits
    img.set_menu(8'h01, 4'hF);
    repeat (3) img.set_mask(env.rng.below(NumLines), 1'b1);
    env.configure(img);
    env.reg_wr("IRQ_ENABLE", env.c("IRQ_ALL") & ~(env.c("IRQ_STROBE") | env.c("IRQ_FLYWHEEL")));
    irq_clear();
    for (int cls = 0; cls < 4; cls++) env.wr(env.c("MON_THRESHOLD") + 4 * cls, 1, slverr);

    // Turn the detector on over the empty interval and let that short run end
    env.reg_wr("MON_CTRL", env.c("MON_DETECT_ENABLE"));
    env.wait_ticks(8 + 9 + NumLines / 8 + 20);
    env.reg_rd("MON_PROPOSALS", proposals0);

    // Pulse every channel two or three times, a few only once, within one interval
    base = env.tick + 20;
    for (int c = 0; c < NumLines; c++) begin
      pulses[c] = env.rng.chance(0.05) ? 1 : env.rng.range(2, 3);
      if (pulses[c] > 1) noisy++;
      for (int k = 0; k < pulses[c]; k++) env.pulse_at(c, base + 10 * k + env.rng.below(3), 2);
    end
    strobe = base + 60 + 3;
    env.pps_at(base + 60, 3);
    done_by = strobe + 8 + 6 * noisy + (NumLines - noisy) / 8;
    env.note($sformatf("%0d of %0d channels noisy, strobe on %0d, last mask bit by %0d", noisy, NumLines,
                       strobe, done_by));

    // Poll only local registers until the run's bound has passed. Image and monitor window
    // accesses delay a run by an amount the specification leaves open, so none is made here.
    env.wait_tick(strobe);
    while (env.tick < done_by) env.reg_rd("MON_PROPOSALS", v);
    env.wait_ticks(2);
    env.reg_rd("MON_PROPOSALS", proposals);
    if (proposals - proposals0 != noisy)
      env.err($sformatf("MON_PROPOSALS moved by %0d, %0d channels were pulsed above the threshold",
                        proposals - proposals0, noisy));
    read_masks("IMG_STAGING", words);
    env.note($sformatf("run over, %0d proposals", proposals - proposals0));
    env.check_snapshot();
    for (int i = 0; i < NumLines + 32; i += 5) env.rd(env.c("MON_LAST") + 4 * i, v);

    // Arm and commit staging as the detector left it, so the mask takes effect
    env.reg_wr("MON_CTRL", 0);
    irq_clear();
    masked = env.staged.copy();
    for (int w = 0; w < MaskWords; w++) begin
      masked.word['h040 + w] = words[w];
      env.staged.word['h040 + w] = words[w];
    end
    for (int c = 0; c < NumLines; c++)
      if (masked.masked(c) != (pulses[c] > 1 || img.masked(c)))
        env.err($sformatf("channel %0d mask %0d after %0d pulses", c, masked.masked(c), pulses[c]));
    env.configure(masked);
    read_masks("IMG_ACTIVE", words);
    env.note($sformatf("mask committed in epoch %0d", env.epoch_seen));

    // Send the storm again under the mask, two pulses on every channel, and close its interval
    accepts0 = env.accepts;
    base = env.tick + 20;
    for (int c = 0; c < NumLines; c++)
      for (int k = 0; k < 2; k++) env.pulse_at(c, base + 10 * k + env.rng.below(3), 2);
    env.pps_at(base + 60, 3);
    env.wait_tick(base + 200);
    env.note($sformatf("%0d accepts from the masked storm", env.accepts - accepts0));

    // Turn the detector on over that interval, so the run starts on the tick after the access
    env.reg_rd("MON_PROPOSALS", proposals0);
    access = env.tick + 4;
    env.wr_at(access, env.c("MON_CTRL"), env.c("MON_DETECT_ENABLE"), slverr);
    done_by = access + 1 + 8 + 6 * NumLines;
    env.note($sformatf("detector on with every channel noisy, last mask bit by %0d", done_by));
    while (env.tick < done_by) env.reg_rd("MON_PROPOSALS", v);
    env.wait_ticks(2);
    env.reg_rd("MON_PROPOSALS", proposals);
    if (proposals - proposals0 != NumLines)
      env.err($sformatf("MON_PROPOSALS moved by %0d over %0d noisy channels", proposals - proposals0, NumLines));
    read_masks("IMG_STAGING", words);
    env.reg_wr("MON_CTRL", 0);
    env.drain();
  endtask
endclass

// Corner cases, one scenario per test name
class vt_corner_test extends vt_base_test;
  int refusals;

  function new(vt_env env, string name);
    super.new(env, name);
  endfunction

  task run();
    case (name)
      "corner_commit_accept": commit_on_accept();
      "corner_map_pipeline": map_in_pipeline();
      "corner_prescale": prescale_restart();
      "corner_window_edge": window_edge();
      "corner_stale_switch": stale_switch();
      "corner_delay_change": delay_change();
      "corner_consecutive": consecutive_requests();
      "corner_held_commit": held_commit();
      "corner_locked_staging": locked_staging();
      "corner_active_dbe": active_double_error();
      "corner_double_error": double_error();
      "corner_scrub": scrub_single();
      "corner_stretch_shrink": stretch_shrink();
      "corner_hold_pileup": hold_pileup();
      "corner_unmask_veto": unmask_veto();
      "corner_pps_flywheel": pps_after_flywheel();
      "corner_commands": refused_commands();
      "corner_table_single": table_single();
      "corner_table_double": table_double();
      "corner_inject_switch": inject_switch();
      "walk_refused_write": walk_refused_write();
      "inject_arm_tick": inject_arm_tick();
      default: env.err({"no corner named ", name});
    endcase
    env.drain();
  endtask

  // Commit command tick equal to an accept tick: the switch waits for the window
  task commit_on_accept();
    vt_image img = plain_image(300, 8'h0C);
    vt_image next;
    longint a;
    bit [31:0] status;
    bit slverr;
    int e0;
    env.configure(img);
    next = img.copy();
    next.set_engine(0, 0, 5, 0);
    env.stage(next);
    env.arm(status, next.crc());
    env.epoch(e0);
    a = env.probe_ext(0, env.tick + 20);
    env.wr_at(a - 1, env.c("CFG_KEY"), env.c("COMMIT_KEY"), slverr);
    env.take(next);
    // the switch lands on A+L; a request on D+9 is the first one formed
    env.strict_accepts = 1;
    void'(env.probe_ext(0, a + img.window() + 8 - 12, 0));
    void'(env.probe_ext(1, a + img.window() + 9 - 12));
    env.wait_ticks(20);
    read_status_expect("pending behind the window", "CFG_STATUS_PENDING", 1);
    env.wait_switch(e0);
    env.wait_ticks(img.window() + 20);
    if (env.last_rec[64+32+:16] != 16'(e0)) env.err("record of the accept on the commit tick does not carry the old epoch");
  endtask

  task read_status_expect(string what, string field, int value);
    bit [31:0] status;
    env.read_status(status);
    if (env.status_field(status, field) != value)
      env.err($sformatf("%s: %s is %0d, expected %0d", what, field, env.status_field(status, field), value));
  endtask

  // A tower's map entry changed while its coincidence is in the pipeline
  task map_in_pipeline();
    vt_image img = plain_image(100, 8'h03);
    int tw = Towers - 1;
    int tile = 5;
    img.set_entry('h03, 16'h0002);
    img.set_engine(1, 0, 9, 0);
    env.configure(img);
    for (int off = -14; off <= 14; off += 2) begin
      vt_image next = env.active.copy();
      longint w;
      next.set_map(tw, tile, !next.map_bit(tw, tile));
      prepare(next);
      quiet(next.window() + 80);
      w = env.tick + 30;
      fork
        commit_at(next, w);
      join_none
      env.wait_tick(w - 20);
      for (int p = 0; p < Pairs; p++)
        for (int q = 0; q < 2; q++) env.pulse_at(trk_chan(tw, p, q), w + 1 + off, 4);
      env.pulse_at(ChanLo + tile, w + 1 + off, 4);
      wait fork;
      settle();
    end
  endtask

  // Prescale count restarts at every switch
  task prescale_restart();
    vt_image img = plain_image(64, 8'h04);
    longint t;
    img.set_engine(0, 2, 1, 0);
    env.configure(img);
    env.strict_accepts = 1;
    t = env.tick + 20;
    for (int i = 1; i <= 5; i++) begin
      env.wait_tick(t - 4);
      void'(env.probe_ext(0, t, i == 3));
      t += 120;
    end
    // same prescale value, other fields changed: the third probe after the switch passes
    img = img.copy();
    img.set_engine(0, 2, 7, 0);
    env.wait_tick(t);
    env.configure(img);
    t = env.tick + 20;
    for (int i = 1; i <= 4; i++) begin
      env.wait_tick(t - 4);
      void'(env.probe_ext(0, t, i == 3));
      t += 120;
    end
    // prescale changed after one selection
    img = img.copy();
    img.set_engine(0, 1, 7, 0);
    env.wait_tick(t);
    env.configure(img);
    t = env.tick + 20;
    for (int i = 1; i <= 4; i++) begin
      env.wait_tick(t - 4);
      void'(env.probe_ext(0, t, i == 2 || i == 4));
      t += 120;
    end
    env.wait_tick(t);
  endtask

  // Accept tick on A+L-1 is lost, on A+L is accepted
  task window_edge();
    int l = 100;
    vt_image img = plain_image(l, 8'h0C);
    longint a;
    bit [31:0] lost0, lost1;
    env.configure(img);
    env.strict_accepts = 1;
    a = env.probe_ext(0, env.tick + 20);
    void'(env.probe_ext(1, a - 40 + l - 1, 0));
    env.wait_tick(a + 2 * l);
    a = env.probe_ext(0, env.tick + 20);
    void'(env.probe_ext(1, a - 40 + l));
    env.wait_tick(a + 3 * l);
    env.pps_at(env.tick + 4);
    env.wait_ticks(12);
    env.check_snapshot();
    env.rd(env.c("SNAP_LAST") + env.c("SNAP_LOST_WINDOW"), lost0);
    if (lost0 != 1) env.err($sformatf("%0d requests lost to the window, expected 1", lost0));
  endtask

  // A new image enables spare line 4 and drops tile 7 from tower 3 while all three are stretched
  task stale_switch();
    vt_image img = plain_image(100, 8'h88);
    vt_image next;
    int tw = Towers > 3 ? 3 : Towers - 1;
    longint w, d;
    img.set_class(0, 200, 1, 511);
    img.set_class(1, 100, 1, 511);
    img.set_class(3, 100, 1, 511);
    img.set_map(tw, 7, 1'b1);
    env.configure(img);
    next = img.copy();
    next.set_menu(8'h88, 4'h1);
    next.set_map(tw, 7, 1'b0);
    prepare(next);
    quiet(200);
    w = env.tick + 60;
    d = w + 1;
    fork
      commit_at(next, w);
    join_none
    env.wait_tick(d - 45);
    for (int p = 0; p < Pairs; p++)
      for (int q = 0; q < 2; q++) env.pulse_at(trk_chan(tw, p, q), d - 40, 3);
    env.pulse_at(ChanLo + 7, d - 38, 3);
    env.pulse_at(ChanExt + 4, d - 36, 3);
    env.strict_accepts = 1;
    wait fork;
    settle();
    env.wait_tick(d + 150);
    env.strict_accepts = 0;
    void'(env.probe_ext(1, env.tick + 10));
  endtask

  // Delay change: edges of the changed channel lost as predicted, an unchanged channel stays live
  task delay_change();
    vt_image img = plain_image(200, 8'h0C);
    vt_image next;
    longint w, d;
    img.word['h001] = 100;
    img.set_class(3, 2, 1, 511);
    img.set_delay(ChanExt + 0, 2);
    img.set_delay(ChanExt + 1, 3);
    img.set_engine(1, 1000, 0, 0);
    img.set_entry('h04, 16'h0002);
    env.configure(img);
    next = img.copy();
    next.set_delay(ChanExt + 0, 12);
    prepare(next);
    quiet(300);
    w = env.tick + 60;
    d = w + 1;
    fork
      commit_at(next, w);
    join_none
    env.wait_tick(d - 20);
    for (longint k = d - 14; k < d + 150; k += 5) env.pulse_at(ChanExt + 0, k, 2);
    void'(env.probe_ext(1, d + 5));
    wait fork;
    settle();
    env.wait_tick(d + 500);
  endtask

  // Requests on 28 consecutive ticks; the accepted record carries its own context
  task consecutive_requests();
    vt_image img = plain_image(100, 8'h0C);
    longint t;
    img.set_class(3, 1, 1, 511);
    env.configure(img);
    t = env.tick + 20;
    for (int i = 0; i < 28; i++) env.pulse_at(ChanExt + (i % 2), t + i, 1);
    env.exp_acc[t + 40] = 1;
    env.wait_tick(t + 300);
  endtask

  // Bound 0 and a channel chattering every 2 ticks: the held switch costs at most 44 Config ticks
  task held_commit();
    vt_image img = plain_image(64, 8'h04);
    vt_image next;
    bit ok;
    int e0;
    bit [31:0] dead;
    img.set_class(3, 1, 1, 511);
    env.configure(img);
    env.reg_wr("CFG_BOUND", 0);
    next = img.copy();
    next.set_engine(0, 0, 3, 0);
    for (longint k = env.tick + 10; k < env.tick + 4000; k += 2) env.pulse_at(ChanExt + 0, k, 1);
    env.wait_ticks(200);
    env.pps_at(env.tick + 4);
    env.wait_ticks(10);
    env.epoch(e0);
    env.arm_commit(next, ok);
    env.wait_switch(e0);
    env.take(next);
    env.wait_ticks(100);
    env.pps_at(env.tick + 4);
    env.wait_ticks(12);
    env.check_snapshot();
    env.rd(env.c("SNAP_LAST") + env.c("SNAP_DEAD_CONFIG"), dead);
    if (dead > 44) env.err($sformatf("held switch cost %0d Config ticks", dead));
    env.note($sformatf("held switch cost %0d Config ticks", dead));
    env.wait_ticks(4000);
  endtask

  // Staging writes behind a 65,535-tick window get pslverr; the applied image is the checked one
  task locked_staging();
    vt_image img = plain_image(65535, 8'h04);
    vt_image next;
    bit ok, slverr;
    int e0;
    bit [31:0] v;
    env.configure(img);
    void'(env.probe_ext(0, env.tick + 10));
    env.wait_ticks(200);
    next = plain_image(64, 8'h0C);
    next.set_engine(2, 3, 4, 0);
    env.epoch(e0);
    env.arm_commit(next, ok);
    env.wait_ticks(2000);
    read_status_expect("commit behind the window", "CFG_STATUS_PENDING", 1);
    for (int i = 0; i < 6; i++) begin
      int a = 'h030 + i;
      env.wr(env.c("IMG_STAGING") + 4 * a, 32'h0000_1234 + i, slverr);
      if (!slverr) env.err($sformatf("staging write to word 0x%03h accepted while locked", a));
    end
    env.wait_switch(e0, 80_000);
    env.take(next);
    for (int a = 0; a < 512; a++) begin
      if (!vt_image::listed(a)) continue;
      env.rd(env.c("IMG_ACTIVE") + 4 * a, v);
      if (v != next.word[a]) env.err($sformatf("active word 0x%03h %h, checked image %h", a, v, next.word[a]));
    end
  endtask

  task inject(int image, int addr, bit [31:0] data, bit [6:0] check);
    bit [31:0] v;
    env.reg_wr("INJ_DATA", data);
    env.reg_wr("INJ_CHECK", 32'(check));
    env.reg_wr("INJ_CTRL", env.put("INJ_CTRL_ADDR", addr) | env.put("INJ_CTRL_IMAGE", image) |
                            env.put("INJ_CTRL_START", 1));
    env.injecting = 1;
    do begin
      env.wait_ticks(1);
      env.reg_rd("INJ_CTRL", v);
    end while ((v & env.c("INJ_CTRL_START")) != 0);
    env.injecting = 0;
  endtask

  // Double-bit upset in the active map during a window: fallback to last-good
  task active_double_error();
    vt_image img = plain_image(400, 8'h0D);
    int e0;
    bit [31:0] v;
    env.configure(img);
    env.reg_wr("IRQ_ENABLE", 32'hFFFF_FFFF);
    irq_clear();
    env.epoch(e0);
    void'(env.probe_tower(0, env.tick + 10));
    env.wait_ticks(100);
    inject(env.c("IMAGE_ACTIVE"), 'h180, 32'h0000_0003, 7'h0);
    // clear the active-ECC bit, so the switch and fallback bits raise irq_o again
    env.wait_ticks(40);
    irq_clear();
    env.wait_switch(e0);
    env.take(env.lastgood);
    read_status_expect("after the fallback", "CFG_STATUS_ACTIVE_DBE", 0);
    env.reg_rd("IRQ_STATUS", v);
    env.reg_wr("IRQ_STATUS", v);
    env.wait_ticks(100);
    env.strict_accepts = 1;
    void'(env.probe_tower(1, env.tick + 10));
    env.wait_ticks(1000);
  endtask

  // Double error in last-good, then in active: rollback refused, records flagged, a commit recovers
  task double_error();
    vt_image img = plain_image(100, 8'h0D);
    vt_image next;
    bit [31:0] v;
    env.configure(img);
    env.reg_wr("IRQ_ENABLE", env.c("IRQ_ALL"));
    irq_clear();
    inject(env.c("IMAGE_LASTGOOD"), 'h100, 32'h0000_0300, 7'h0);
    env.wait_ticks(3000);
    read_status_expect("last-good upset", "CFG_STATUS_LG_VALID", 0);
    irq_clear();
    inject(env.c("IMAGE_ACTIVE"), 'h180, 32'h0000_0006, 7'h0);
    env.wait_ticks(200);
    read_status_expect("active upset", "CFG_STATUS_ACTIVE_DBE", 1);
    void'(env.probe_tower(0, env.tick + 10, 0));
    env.wait_ticks(300);
    if (env.last_rec[128+25] != 1'b1) env.err("record of a decision on the upset map word not flagged");
    env.reg_wr("CFG_CMD", env.c("CMD_ROLLBACK"));
    env.wait_ticks(4);
    read_status_expect("rollback without last-good", "CFG_STATUS_ERROR", env.c("ERR_NO_LASTGOOD"));
    next = plain_image(120, 8'h0D);
    next.set_engine(0, 0, 2, 0);
    env.configure(next);
    read_status_expect("commit over a flagged image", "CFG_STATUS_LG_VALID", 0);
    read_status_expect("commit over a flagged image", "CFG_STATUS_ACTIVE_DBE", 0);
    void'(env.probe_tower(0, env.tick + 10, 0));
    env.wait_ticks(300);
    if (env.last_rec[128+25] != 1'b0) env.err("record after the recovering commit still flagged");
    // the uncorrectable count depends on how often the scrubber passed the upset words
    env.reg_rd("SCRUB_STATUS", v);
    if ((v & env.c("SCRUB_FAILED")) == 0) env.err("no uncorrectable scrubber read counted");
  endtask

  // A single-bit error is scrubbed and counted
  task scrub_single();
    vt_image img = plain_image(100, 8'h0D);
    bit [31:0] v;
    env.configure(img);
    env.reg_wr("IRQ_ENABLE", env.c("IRQ_ALL"));
    irq_clear();
    inject(env.c("IMAGE_ACTIVE"), 'h101, 32'h0001_0000, 7'h0);
    env.wait_ticks(2000);
    env.reg_rd("SCRUB_STATUS", v);
    env.rd(env.c("IMG_ACTIVE") + 4 * 'h101, v);
    if (v != img.word['h101]) env.err($sformatf("scrubbed word reads %h, written %h", v, img.word['h101]));
    irq_clear();
    void'(env.probe_ext(0, env.tick + 10));
    env.wait_ticks(300);
  endtask

  // A stretch started under the old image ends at the new, shorter length
  task stretch_shrink();
    vt_image img = plain_image(100, 8'h08);
    vt_image next;
    longint w, d;
    img.set_class(3, 100, 1, 511);
    img.set_entry('h0C, 16'h0001);
    env.configure(img);
    next = img.copy();
    next.set_class(3, 10, 1, 511);
    prepare(next);
    quiet(200);
    w = env.tick + 60;
    d = w + 1;
    fork
      commit_at(next, w);
    join_none
    env.wait_tick(d - 40);
    env.pulse_at(ChanExt + 0, d - 30, 3);
    void'(env.probe_ext(1, d + 20));
    wait fork;
    settle();
    env.wait_tick(d + 80);
    if (env.acc.items == 0) env.err("no accept message from the probe after the switch");
    else if (env.last_msg[56+CondCalLo] != 1'b0) env.err("CAL_LO still stretched under the shorter stretch");
  endtask

  // A hold inside a long window still flags in-window pile-up
  task hold_pileup();
    vt_image img = plain_image(3000, 8'h0C);
    vt_image next;
    longint a;
    bit ok;
    int e0;
    env.configure(img);
    env.reg_wr("CFG_BOUND", 10);
    next = img.copy();
    next.set_engine(0, 0, 6, 0);
    a = env.probe_ext(0, env.tick + 10);
    env.wait_tick(a + 50);
    env.epoch(e0);
    env.arm_commit(next, ok);
    env.wait_ticks(50);
    read_status_expect("held behind the window", "CFG_STATUS_HOLD", 1);
    for (int i = 0; i < 5; i++) env.pulse_at(ChanExt + 1, env.tick + 20 + 40 * i, 2);
    env.wait_switch(e0);
    env.take(next);
    env.wait_ticks(200);
    if (env.last_rec[128+27] != 1'b1) env.err("held rises inside the window not flagged as pile-up");
  endtask

  // A tile unmasked by the new image vetoes a track right after the block
  task unmask_veto();
    vt_image img = plain_image(100, 8'h01);
    vt_image next;
    int tw = 1;
    int tile = 9;
    longint w, d;
    img.set_class(1, 100, 1, 511);
    img.set_map(tw, tile, 1'b1);
    img.set_entry('h03, 16'h0000);
    img.set_mask(ChanLo + tile, 1'b1);
    env.configure(img);
    next = img.copy();
    next.set_mask(ChanLo + tile, 1'b0);
    prepare(next);
    quiet(200);
    w = env.tick + 60;
    d = w + 1;
    fork
      commit_at(next, w);
    join_none
    env.wait_tick(d - 40);
    env.pulse_at(ChanLo + tile, d - 30, 3);
    for (int p = 0; p < Pairs; p++)
      for (int q = 0; q < 2; q++) env.pulse_at(trk_chan(tw, p, q), d - 3, 3);
    env.strict_accepts = 1;
    wait fork;
    settle();
    env.wait_tick(d + 200);
    void'(env.probe_tower(0, env.tick + 10));
    env.wait_ticks(100);
  endtask

  // Write a command that must be refused, then check its code and the command-error interrupt.
  // Every other command has CFG_STATUS read with its setup on the command tick, which still gives
  // the code from before, and the rest a tick later, which gives the new code.
  task refused(string what, string name, bit [31:0] value, int code);
    bit [31:0] prior, status;
    bit slverr;
    longint w;
    bit on_command_tick = refusals % 2 == 0;
    refusals++;
    env.read_status(prior);
    w = env.tick + 2;
    env.wr_at(w, env.c(name), value, slverr);
    if (slverr) env.err($sformatf("%s: command write got pslverr", what));
    if (!on_command_tick) env.wait_ticks(1);
    env.read_status(status);
    if (on_command_tick && env.status_field(status, "CFG_STATUS_ERROR") != env.status_field(prior, "CFG_STATUS_ERROR"))
      env.err($sformatf("%s: CFG_STATUS %h on the command tick, %h before it", what, status, prior));
    if (!on_command_tick && env.status_field(status, "CFG_STATUS_ERROR") != code)
      env.err($sformatf("%s: CFG_STATUS %h on the tick after the command tick", what, status));
    read_status_expect(what, "CFG_STATUS_ERROR", code);
    expect_irq(what, "IRQ_CMD_ERR", 1);
    irq_clear();
  endtask

  // Refused commands, each leaving its error code, then a rollback that goes through
  task refused_commands();
    vt_image img = plain_image(100, 8'h0D);
    vt_image next;
    bit [31:0] status;
    bit slverr;
    longint a, d, w;
    int e0;

    env.reg_wr("IRQ_ENABLE", env.c("IRQ_ALL"));
    refused("unknown command", "CFG_CMD", 7, 3);
    refused("commit without arm", "CFG_KEY", env.c("COMMIT_KEY"), 5);
    refused("disarm with nothing armed", "CFG_CMD", env.c("CMD_DISARM"), 5);

    // CRC mismatch, then a good arm, a second arm while armed, a rollback and a wrong key
    env.stage(img);
    env.arm(status, img.crc() ^ 32'h1);
    read_status_expect("arm with a wrong CRC", "CFG_STATUS_ERROR", 1);
    irq_clear();
    env.arm(status, img.crc());
    refused("arm while armed", "CFG_CMD", env.c("CMD_ARM"), 6);
    refused("rollback while armed", "CFG_CMD", env.c("CMD_ROLLBACK"), 6);
    refused("wrong key", "CFG_KEY", 32'h5654_434A, 4);
    env.reg_wr("CFG_CMD", env.c("CMD_DISARM"));
    env.wait_ticks(4);
    read_status_expect("disarm", "CFG_STATUS_ARMED", 0);

    // commit during the arm walk
    env.note("commit during an arm walk");
    env.reg_wr("CFG_CMD", env.c("CMD_ARM"));
    env.wait_ticks(20);
    refused("commit during an arm walk", "CFG_KEY", env.c("COMMIT_KEY"), 5);
    read_status_expect("commit during an arm walk", "CFG_STATUS_ARMING", 1);
    do begin
      env.wait_ticks(16);
      env.read_status(status);
    end while ((status & env.c("CFG_STATUS_ARMING")) != 0);
    read_status_expect("arm after the refused commit", "CFG_STATUS_ARMED", 1);
    env.reg_wr("CFG_CMD", env.c("CMD_DISARM"));
    env.wait_ticks(4);
    read_status_expect("disarm", "CFG_STATUS_ARMED", 0);

    // uncorrectable staging word
    inject(0, 'h140, 32'h0000_0081, 7'h0);
    env.arm(status, img.crc());
    read_status_expect("arm over an upset staging word", "CFG_STATUS_ERROR", 2);
    irq_clear();
    env.stage(img, 1);
    env.configure(img);

    // second commit while one is pending, then a disarm on the decision tick
    // The probe's window holds the commit, so the decision tick is the first tick after the window.
    env.note("commit held by a window, disarm on its decision tick");
    next = plain_image(300, 8'h0D);
    prepare(next);
    a = env.probe_ext(0, env.tick + 10);
    d = a + img.window();
    env.wait_tick(a + 4);
    env.reg_wr("CFG_KEY", env.c("COMMIT_KEY"));
    refused("commit while a commit is pending", "CFG_KEY", env.c("COMMIT_KEY"), 6);
    read_status_expect("commit while a commit is pending", "CFG_STATUS_PENDING", 1);
    env.wr_at(d - 1, env.c("CFG_CMD"), env.c("CMD_DISARM"), slverr);
    env.wait_ticks(4);
    read_status_expect("disarm on the decision tick", "CFG_STATUS_ERROR", 6);
    expect_irq("disarm on the decision tick", "IRQ_CMD_ERR", 1);
    irq_clear();
    settle();
    env.take(next);

    // commands during the rollback's last-good walk and while its restore is held by a window
    env.note("commands during a rollback");
    env.epoch(e0);
    w = env.tick + 4;
    env.wr_at(w, env.c("CFG_CMD"), env.c("CMD_ROLLBACK"), slverr);
    env.wait_ticks(20);
    refused("disarm during a last-good walk", "CFG_CMD", env.c("CMD_DISARM"), 6);
    refused("commit during a last-good walk", "CFG_KEY", env.c("COMMIT_KEY"), 6);
    refused("arm during a last-good walk", "CFG_CMD", env.c("CMD_ARM"), 6);
    read_status_expect("last-good walk", "CFG_STATUS_VERIFYING", 1);
    a = env.probe_ext(0, w + 100);
    env.wait_tick(a + 60);
    read_status_expect("restore held by the window", "CFG_STATUS_PENDING", 1);
    refused("disarm while a restore is pending", "CFG_CMD", env.c("CMD_DISARM"), 6);
    refused("commit while a restore is pending", "CFG_KEY", env.c("COMMIT_KEY"), 6);
    refused("rollback while a restore is pending", "CFG_CMD", env.c("CMD_ROLLBACK"), 6);
    env.wait_switch(e0);
    env.take(env.lastgood);
    env.strict_accepts = 1;
    void'(env.probe_tower(2, env.tick + 10));
    env.wait_ticks(1100);

    // rollback over an upset last-good word is refused and invalidates last-good
    next = plain_image(120, 8'h0D);
    env.configure(next);
    env.reg_wr("SCRUB_CTRL", 0);
    inject(env.c("IMAGE_LASTGOOD"), 'h181, 32'h0000_0300, 7'h0);
    irq_clear();
    env.reg_wr("CFG_CMD", env.c("CMD_ROLLBACK"));
    repeat (40) begin
      env.wait_ticks(8);
      env.read_status(status);
    end
    read_status_expect("rollback over an upset last-good word", "CFG_STATUS_ERROR", 8);
    read_status_expect("rollback over an upset last-good word", "CFG_STATUS_LG_VALID", 0);
    irq_clear();
    refused("rollback with no valid last-good", "CFG_CMD", env.c("CMD_ROLLBACK"), 7);
  endtask

  // Build a TKR-only image whose entry 1 holds engines 0 and 2, each engine with a mode of its own
  function vt_image table_image(int window, int mode_base);
    vt_image img = plain_image(window, 8'h01);
    img.set_entry(1 << CondTkr, 16'h0005);
    for (int e = 0; e < 3; e++) img.set_engine(e, 0, mode_base + 3 * e, 0);
    return img;
  endfunction

  // Check the engine, mode, epoch and ECC flag in the record of the last accept
  function void expect_record(string what, int engine, int mode, int epoch, bit ecc);
    bit [63:0] head = env.last_rec[64+:64];
    if (env.rec.items != env.accepts)
      env.err($sformatf("%s: %0d records for %0d accepts", what, env.rec.items, env.accepts));
    if (head[31:0] != 32'(env.accepts - 1) || head[51:48] != 4'(engine) || head[55:52] != 4'(mode) ||
        head[47:32] != 16'(epoch) || env.last_rec[128+25] != ecc)
      env.err($sformatf("%s: record %0d engine %0d mode %0d epoch %0d ECC %b, expected %0d %0d %0d %b", what,
                        head[31:0], head[51:48], head[55:52], head[47:32], env.last_rec[128+25], engine, mode, epoch,
                        ecc));
  endfunction

  task expect_irq(string what, string name, bit value);
    bit [31:0] v;
    env.reg_rd("IRQ_STATUS", v);
    if (((v & env.c(name)) != 0) != value) env.err($sformatf("%s: %s is %b, expected %b", what, name, !value, value));
  endtask

  // A single-bit error in the TKR table word is corrected in line, then scrubbed once
  task table_single();
    vt_image img = table_image(200, 1);
    int table_word = 'h100 + (1 << CondTkr) / 2;
    bit [31:0] upset = 32'h0001_0000;
    bit [31:0] v;
    longint a;
    int e0;
    env.configure(img);
    env.epoch(e0);

    // Turn the scrubber off, so the error stays until the request reads it
    env.reg_wr("SCRUB_CTRL", 0);
    env.reg_wr("IRQ_STATUS", env.c("IRQ_ALL"));
    env.note("single-bit error in the TKR entry, engine 0 cleared in the stored word");
    inject(env.c("IMAGE_ACTIVE"), table_word, upset, 7'h0);
    env.wait_ticks(20);
    env.rd(env.c("IMG_ACTIVE") + 4 * table_word, v);
    if (v != (img.word[table_word] ^ upset)) env.err($sformatf("upset table word reads %h", v));

    // Send a request, which takes engine 0 from the corrected entry and is not flagged
    env.strict_accepts = 1;
    a = env.probe_tower(0, env.tick + 10);
    env.wait_tick(a + img.window() + 20);
    expect_record("request on a single-bit error", 0, 1, e0, 0);
    read_status_expect("request on a single-bit error", "CFG_STATUS_ACTIVE_DBE", 0);
    expect_irq("request on a single-bit error", "IRQ_ACTIVE_ECC", 0);
    env.reg_rd("SCRUB_STATUS", v);
    env.rd(env.c("IMG_ACTIVE") + 4 * table_word, v);
    if (v != (img.word[table_word] ^ upset)) env.err("table word changed with the scrubber off");

    // Turn the scrubber on to write the word back corrected and count it. Its schedule is bounded, not
    // exact, so the count is read only after 2000 ticks, many passes over both images.
    env.note("scrubber on");
    env.reg_wr("SCRUB_CTRL", 1);
    env.wait_ticks(2000);
    env.reg_rd("SCRUB_STATUS", v);
    if ((v & env.c("SCRUB_FIXED")) != 1 || (v & env.c("SCRUB_FAILED")) != 0)
      env.err($sformatf("SCRUB_STATUS %h after one single-bit error", v));
    expect_irq("scrubbed table word", "IRQ_SCRUB_FIX", 1);
    env.rd(env.c("IMG_ACTIVE") + 4 * table_word, v);
    if (v != img.word[table_word])
      env.err($sformatf("scrubbed table word reads %h, written %h", v, img.word[table_word]));

    // Send a request on the repaired word
    a = env.probe_tower(Towers - 1, env.tick + 10);
    env.wait_tick(a + img.window() + 20);
    expect_record("request after the scrub", 0, 1, e0, 0);
  endtask

  // A double-bit error in the TKR table word decides as stored, flags the record and falls back
  task table_double();
    vt_image good = table_image(400, 2);
    vt_image img = table_image(400, 1);
    int table_word = 'h100 + (1 << CondTkr) / 2;
    bit [31:0] upset = 32'h0003_0000;
    bit [31:0] v;
    longint a;
    int e0;
    env.configure(good);
    env.configure(img);
    env.epoch(e0);
    read_status_expect("two commits", "CFG_STATUS_LG_VALID", 1);

    // Turn the scrubber off, so the request is the first to read the error
    env.reg_wr("SCRUB_CTRL", 0);
    env.reg_wr("IRQ_STATUS", env.c("IRQ_ALL"));
    env.note("double-bit error in the TKR entry, engines 0 and 2 become 1 and 2");
    inject(env.c("IMAGE_ACTIVE"), table_word, upset, 7'h0);
    env.wait_ticks(20);
    read_status_expect("double-bit error before a request", "CFG_STATUS_ACTIVE_DBE", 0);

    // Send a request, which takes engine 1 from the stored entry and is flagged
    env.strict_accepts = 1;
    a = env.probe_tower(0, env.tick + 10);

    // Check the fallback while it waits behind the window. It is pending long before the window
    // closes, so the switch lands exactly on A + L.
    env.wait_tick(a + 30);
    read_status_expect("request on a double-bit error", "CFG_STATUS_ACTIVE_DBE", 1);
    read_status_expect("request on a double-bit error", "CFG_STATUS_VERIFYING", 1);
    expect_irq("request on a double-bit error", "IRQ_ACTIVE_ECC", 1);
    env.wait_tick(a + img.window() - 150);
    read_status_expect("fallback behind the window", "CFG_STATUS_PENDING", 1);
    env.wait_switch(e0);
    env.take(env.lastgood);
    env.note($sformatf("fallback to epoch %0d", env.epoch_seen));
    if (env.epoch_seen != e0 + 1)
      env.err($sformatf("epoch %0d after the fallback, expected %0d", env.epoch_seen, e0 + 1));
    read_status_expect("after the fallback", "CFG_STATUS_ACTIVE_DBE", 0);
    read_status_expect("after the fallback", "CFG_STATUS_LG_VALID", 1);
    expect_irq("after the fallback", "IRQ_FALLBACK", 1);
    expect_irq("after the fallback", "IRQ_SWITCH", 1);
    env.reg_rd("SCRUB_STATUS", v);
    env.wait_tick(a + img.window() + 20);
    expect_record("request on a double-bit error", 1, 4, e0, 1);
    env.rd(env.c("IMG_ACTIVE") + 4 * table_word, v);
    if (v != good.word[table_word]) env.err($sformatf("table word after the fallback reads %h", v));

    // Send a request under the restored image
    env.wait_ticks(50);
    a = env.probe_tower(Towers - 1, env.tick + 10);
    env.wait_tick(a + good.window() + 20);
    expect_record("request after the fallback", 0, 2, e0 + 1, 0);
  endtask

  // Start an injection on access tick w and have the switch, held behind the window of an accept, come on
  // w + offset. The commit or rollback is made inside the window. Without polling, the words are read once
  // the injection's longest span is over.
  task inject_at_switch(vt_image next, string image, int word, int offset, bit poll = 1);
    bit [31:0] v;
    bit [31:0] seen[3];
    longint a, d, w, done;
    bit slverr, running;
    int e0;
    env.epoch(e0);
    if (next != null) prepare(next);
    env.reg_wr("INJ_DATA", 32'h0000_0300);
    env.reg_wr("INJ_CHECK", 0);
    if (next != null) begin
      a = env.probe_ext(0, env.tick + 20);
      d = a + env.active.window();
      commit_at(next, a + 10);
    end else begin
      // the rollback's check ends inside the window
      longint r = env.tick + 30;
      env.wr_at(r, env.c("CFG_CMD"), env.c("CMD_ROLLBACK"), slverr);
      a = env.probe_ext(0, r + EccWords - 50);
      d = a + env.active.window();
      env.active = env.lastgood.copy();
    end

    // inject and poll until done
    w = d - offset;
    env.wr_at(w, env.c("INJ_CTRL"), env.put("INJ_CTRL_ADDR", word) | env.put("INJ_CTRL_IMAGE", env.c(image)) |
              env.put("INJ_CTRL_START", 1), slverr);
    if (slverr) env.err("injection start got pslverr");
    env.injecting = 1;
    running = 0;
    if (poll) begin
      do begin
        env.reg_rd("INJ_CTRL", v);
        if (env.tick >= d + 1 && (v & env.c("INJ_CTRL_START")) != 0) running = 1;
      end while ((v & env.c("INJ_CTRL_START")) != 0 && env.tick < w + 40);
    end else begin
      env.wait_tick(w + 20);
      env.reg_rd("INJ_CTRL", v);
      if ((v & env.c("INJ_CTRL_START")) != 0) env.err("injection not done 20 ticks after its access");
    end
    done = env.tick;
    env.injecting = 0;
    env.wait_switch(e0);

    // read the word in every image
    env.rd(env.c("IMG_STAGING") + 4 * word, seen[0]);
    env.rd(env.c("IMG_ACTIVE") + 4 * word, seen[1]);
    env.rd(env.c("IMG_LASTGOOD") + 4 * word, seen[2]);
    env.note($sformatf("%s injection on %0d, switch on %0d, done by %0d: staging %h, active %h, last-good %h",
                       image, w, d, done, seen[0], seen[1], seen[2]));
    if (running) env.note("the injection was still running on the decision tick");
    irq_clear();
  endtask

  // Injections whose read and write a switch falls between: into active and into last-good at commits,
  // into last-good at a rollback, and into active again with the words read unpolled
  task inject_switch();
    vt_image img = plain_image(100, 8'h04);
    vt_image next;
    int word = 'h033;
    // engine 3 is never selected, so the injected word leaves requests alone
    img.set_engine(3, 2, 7, 0);
    env.configure(img);
    env.reg_wr("IRQ_ENABLE", env.c("IRQ_ALL"));
    irq_clear();
    next = img.copy();
    next.set_engine(3, 5, 9, 0);
    inject_at_switch(next, "IMAGE_ACTIVE", word, 1);
    next = next.copy();
    next.set_engine(3, 11, 4, 0);
    inject_at_switch(next, "IMAGE_LASTGOOD", word, 2);
    inject_at_switch(null, "IMAGE_LASTGOOD", word, 1);
    next = next.copy();
    next.set_engine(3, 13, 6, 0);
    inject_at_switch(next, "IMAGE_ACTIVE", word, 2, 0);
    env.wait_ticks(50);
    env.strict_accepts = 1;
    void'(env.probe_ext(0, env.tick + 10));
    env.wait_ticks(200);
  endtask

  // Transfer whose setup phase is on the given tick, posted on the tick before with the driver free
  task post_on(longint setup, bit write, int addr, bit [31:0] data, bit [3:0] strb, output vt_apb_txn t);
    env.wait_tick(setup - 1);
    if (env.tick != setup - 1 || env.apb_state != 0 || env.apb_q.size() != 0)
      env.err($sformatf("APB driver not free for a setup on tick %0d", setup));
    t = env.post(write, addr, data, strb);
  endtask

  task wait_done(vt_apb_txn t);
    while (!t.done) @(env.tick_ev);
  endtask

  // Arm of next with its access on tick w and, for kinds 1 to 6, one image access whose access phase
  // starts on walk tick k (tick w + 1 + k): 1 a staging write refused for the lock, 2 and 3 a write
  // to the active and the last-good window, 4 a write to a staging hole, 5 a staging write with a
  // partial strobe, 6 an image read. Gives the tick of the result's interrupt, counted from w.
  task walk_round(vt_image next, int kind, int k, output longint result);
    int holes[6] = '{'h00F, 'h016, 'h01F, 'h07F, 'h0FF, 'h1FF};
    string kinds[7] = '{"no access", "staging write refused for the lock", "write to the active window",
                        "write to the last-good window", "write to a staging hole",
                        "staging write with a partial strobe", "image read"};
    int window = env.c("IMG_STAGING");
    int a;
    bit [31:0] data = 32'(env.rng.next());
    bit [31:0] status, crc, irq, v;
    bit [3:0] strb = 4'hF;
    vt_apb_txn command, access;
    longint w;

    // Pick the word and window of the access
    do a = int'(env.rng.below(512)); while (!vt_image::listed(a));
    case (kind)
      2: window = env.c("IMG_ACTIVE");
      3: window = env.c("IMG_LASTGOOD");
      4: a = holes[env.rng.below(6)];
      5: strb = 4'(env.rng.range(1, 14));
      6: window = env.c("IMG_STAGING") + 'h800 * int'(env.rng.below(3));
      default: ;
    endcase

    // Stage, arm on w and make the access
    env.stage(next);
    env.reg_wr("CFG_CRC", next.crc());
    irq_clear();
    w = env.tick + 4;
    post_on(w - 1, 1, env.c("CFG_CMD"), env.c("CMD_ARM"), 4'hF, command);
    if (kind != 0) begin
      post_on(w + k, kind != 6, window + 4 * a, data, strb, access);
      wait_done(access);
      if (access.setup_tick != w + k)
        env.err($sformatf("%s set up on tick %0d, not %0d", kinds[kind], access.setup_tick, w + k));
      if (access.err != (kind != 6)) env.err($sformatf("%s on walk tick %0d: pslverr %b", kinds[kind], k, access.err));
    end
    wait_done(command);
    if (command.tick != w) env.err($sformatf("arm landed on tick %0d, not %0d", command.tick, w));

    // Wait for the result's interrupt
    while (!env.irq_prev && env.tick < w + ImageWords + 64) @(env.tick_ev);
    result = env.tick - w;

    // Check the arm and the word, then disarm
    env.read_status(status);
    env.reg_rd("CFG_LAST_CRC", crc);
    env.reg_rd("IRQ_STATUS", irq);
    if ((status & env.c("CFG_STATUS_ARMED")) == 0 || env.status_field(status, "CFG_STATUS_ERROR") != 0 ||
        crc != next.crc() || (irq & env.c("IRQ_ARM_DONE")) == 0 || (irq & env.c("IRQ_ARM_FAIL")) != 0)
      env.err($sformatf("%s on walk tick %0d: CFG_STATUS %h, CFG_LAST_CRC %h for CRC %h, IRQ_STATUS %h", kinds[kind], k,
                        status, crc, next.crc(), irq));
    if (kind != 0 && kind != 6) begin
      env.rd(window + 4 * a, v);
      if (kind == 4 && v != 0) env.err($sformatf("staging hole 0x%03h reads %h", a, v));
      if (kind != 4 && v != vt_model_image_word((window - env.c("IMG_STAGING")) / 'h800, a))
        env.err($sformatf("word 0x%03h reads %h after the refused write", a, v));
    end
    env.reg_wr("CFG_CMD", env.c("CMD_DISARM"));
    env.wait_ticks(4);
    env.note($sformatf("%s on walk tick %0d, word 0x%03h: CFG_STATUS %h, interrupt %0d ticks after the arm", kinds[kind],
                       k, a, status, result));
  endtask

  // Staging writes refused for the lock on walk ticks 1, 2, 40 and N - 5 of an arm each delay its result by
  // one tick and change nothing else. Refusals without a wait state delay nothing, and an image read delays
  // the result by one tick.
  task walk_refused_write();
    int walk_ticks[4] = '{1, 2, 40, ImageWords - 5};
    int delays[7] = '{0, 1, 0, 0, 0, 0, 1};
    vt_image next = env.active.copy();
    longint plain, result;

    env.reg_wr("IRQ_ENABLE", env.c("IRQ_ARM_DONE") | env.c("IRQ_ARM_FAIL"));
    next.word['h001] = 32'(env.rng.range(1, 1023));
    walk_round(next, 0, 0, plain);
    for (int kind = 1; kind < 7; kind++)
      for (int i = 0; i < (kind == 1 ? 4 : 2); i++) begin
        int k = kind == 1 ? walk_ticks[i] : (i == 0 ? 1 : env.rng.range(2, ImageWords - 5));
        next = next.copy();
        next.set_engine(15, env.rng.range(1, 9), env.rng.below(16), 0);
        walk_round(next, kind, k, result);
        if (result != plain + delays[kind])
          env.err($sformatf("interrupt %0d ticks after the arm with a %s on walk tick %0d, %0d expected",
                            result, kind == 1 ? "refused write" : "window access", k, plain + delays[kind]));
      end
  endtask

  // INJ_CTRL start into staging word a with its setup phase on tick c + offset, c being the command tick of
  // an arm whose access is on tick c - 1. An offset of -4 is the latest start ahead of the arm that the
  // register block allows. A start refused for the lock leaves the arm of the checked image to succeed, and
  // its commit installs that image.
  task inject_round(int offset, int a, bit [31:0] flip);
    vt_image next = env.active.copy();
    bit [31:0] status, crc, v;
    vt_apb_txn command, start;
    longint w;
    int e0;

    // Stage a fresh image and set up the injection
    next.set_engine(15, env.rng.range(1, 9), env.rng.below(16), 0);
    env.stage(next);
    env.reg_wr("CFG_CRC", next.crc());
    env.reg_wr("INJ_DATA", flip);
    env.reg_wr("INJ_CHECK", 0);
    irq_clear();
    env.epoch(e0);

    // Arm on w with the start around it
    w = env.tick + 8;
    if (offset < 0) begin
      post_on(w + 1 + offset, 1, env.c("INJ_CTRL"), env.put("INJ_CTRL_ADDR", a) | env.put("INJ_CTRL_START", 1), 4'hF,
              start);
      command = env.post(1, env.c("CFG_CMD"), env.c("CMD_ARM"));
    end else begin
      post_on(w - 1, 1, env.c("CFG_CMD"), env.c("CMD_ARM"), 4'hF, command);
      post_on(w + 1 + offset, 1, env.c("INJ_CTRL"), env.put("INJ_CTRL_ADDR", a) | env.put("INJ_CTRL_START", 1), 4'hF,
              start);
    end
    wait_done(command);
    wait_done(start);
    if (command.tick != w || start.setup_tick != w + 1 + offset)
      env.err($sformatf("arm on tick %0d and start set up on %0d, not %0d and %0d", command.tick, start.setup_tick, w,
                        w + 1 + offset));

    // A start ahead of the arm is taken and the arm refused as busy
    if (offset < 0) begin
      if (start.err) env.err($sformatf("start set up on c %0d got pslverr", offset));
      env.injecting = 1;
      do begin
        env.reg_rd("INJ_CTRL", v);
        if (env.tick > start.tick + 40) begin
          env.err("injection still running 40 ticks after its access");
          break;
        end
      end while ((v & env.c("INJ_CTRL_START")) != 0);
      env.injecting = 0;
      env.read_status(status);
      if (env.status_field(status, "CFG_STATUS_ERROR") != env.c("ERR_BUSY"))
        env.err($sformatf("arm after a start set up on c %0d: CFG_STATUS %h", offset, status));
      env.rd(env.c("IMG_STAGING") + 4 * a, v);
      env.staged.word[a] = vt_model_image_word(0, a);
      env.note($sformatf("start into word 0x%03h set up on c %0d: taken, arm refused as busy, staging word %h", a, offset,
                         v));
      irq_clear();
      return;
    end

    // Otherwise the start is refused and the checked image armed and committed
    if (!start.err) env.err($sformatf("start into word 0x%03h set up on c + %0d without pslverr", a, offset));
    do begin
      env.wait_ticks(16);
      env.read_status(status);
    end while ((status & env.c("CFG_STATUS_ARMING")) != 0);
    env.reg_rd("CFG_LAST_CRC", crc);
    if ((status & env.c("CFG_STATUS_ARMED")) == 0 || crc != next.crc()) begin
      env.err($sformatf("start into word 0x%03h set up on c + %0d: CFG_STATUS %h, CFG_LAST_CRC %h for CRC %h", a, offset,
                        status, crc, next.crc()));
      irq_clear();
      return;
    end
    env.reg_wr("CFG_KEY", env.c("COMMIT_KEY"));
    env.wait_switch(e0);
    env.take(next);
    env.rd(env.c("IMG_ACTIVE") + 4 * a, v);
    if (v != next.word[a]) env.err($sformatf("active word 0x%03h %h after the commit, checked image %h", a, v, next.word[a]));
    env.rd(env.c("IMG_STAGING") + 4 * a, v);
    env.note($sformatf("start into word 0x%03h set up on c + %0d: refused, checked image committed", a, offset));
    irq_clear();
  endtask

  // Starts into staging set up on the arm's command tick and on the tick after, into a word that the walk
  // has read by the injection's write and into later plain and map words, and the latest start ahead of the arm
  task inject_arm_tick();
    int late_plain = 'h080 + int'(env.rng.below(DelayWords));
    int map_word = 'h180 + int'(env.rng.below(Towers * TileWords));
    bit [31:0] two_bits = 32'h3 << env.rng.below(31);

    env.reg_wr("IRQ_ENABLE", env.c("IRQ_ARM_DONE") | env.c("IRQ_ARM_FAIL") | env.c("IRQ_CMD_ERR") | env.c("IRQ_SWITCH"));
    for (int offset = 0; offset < 2; offset++) begin
      inject_round(offset, 'h001, 32'(env.rng.range(1, 1023)));
      inject_round(offset, late_plain, 32'(env.rng.next()) | 32'd1);
      inject_round(offset, map_word, two_bits);
    end
    inject_round(-4, 'h001, 32'(env.rng.range(1, 1023)));
  endtask

  // A PPS right after a flywheel strobe keeps both intervals
  task pps_after_flywheel();
    bit [31:0] count, v;
    env.reg_wr("FLY_PERIOD", 3000);
    env.reg_wr("IRQ_ENABLE", env.c("IRQ_ALL"));
    env.wait_tick(2990);
    env.pps_at(3002, 5);
    // poll the status bits across both strobes
    while (env.tick < 3012) env.reg_rd("IRQ_STATUS", v);
    env.wait_tick(3100);
    env.check_snapshot();
    env.reg_rd("SNAP_COUNT", count);
    if (count != 2) env.err($sformatf("SNAP_COUNT %0d after a flywheel strobe and a PPS", count));
    env.reg_rd("TIME_STATUS", v);
    irq_clear();
    env.wait_tick(6200);
    env.check_snapshot();
    env.reg_rd("TIME_STATUS", v);
  endtask
endclass

// Track-direction filter, one scenario per test name
class vt_filter_test extends vt_base_test;
  int towers[$];
  int count;
  int strobe_offset;

  // planned outcome of a phase
  int want_removed;
  int want_lost[3];
  int want_records[4];
  int want_sampled[4];
  int records0[4];
  int sampled0[4];
  int unsigned first_interval;

  // every snapshot set read, by interval
  bit [31:0] interval_set[int][SnapWords];

  function new(vt_env env, string name);
    super.new(env, name);
    strobe_offset = -1;
  endfunction

  task run();
    case (name)
      "filter_random": random_traffic();
      "filter_classes": classes();
      "filter_sampling": sampling();
      "filter_settle": settle_span();
      "filter_commit": commit_mid_count();
      "filter_pileup": pileup();
      "filter_counter": counter();
      "filter_image": image_readback();
      default: env.err({"no filter test named ", name});
    endcase
    env.drain();
  endtask

  // Plain image with the filter on engine 0, every class limit aligning a first-pair difference of 1 or 2
  function vt_image filter_image(int window, bit [7:0] request_mask, int sample, int settle, bit [3:0] mask);
    vt_image img = plain_image(window, request_mask);
    img.set_filter(sample, settle);
    for (int k = 0; k < DistClasses; k++) img.set_limits(k, 1, 2);
    img.set_filter_mask(0, mask);
    return img;
  endfunction

  // Commit and restart the planned sample count with the switch
  task commit(vt_image img);
    env.configure(img);
    count = 0;
  endtask

  // Vertical track down tower t from pair `first`, every line captured on tick `at`
  function void track(int t, int first, longint at);
    for (int p = first; p < Pairs; p++)
      for (int q = 0; q < 2; q++) env.pulse_at(trk_chan(t, p, q), at, 3);
  endfunction

  function void pick_towers(int n);
    towers.delete();
    while (towers.size() < n) begin
      int t = env.rng.below(Towers);
      bit taken = 0;
      foreach (towers[i]) if (towers[i] == t) taken = 1;
      if (!taken) towers.push_back(t);
    end
  endfunction

  // Two towers side by side in one row, distance class 0
  function void pick_neighbours();
    int row = env.rng.below(GridRows);
    int col = env.rng.below(GridColumns - 1);
    towers.delete();
    towers.push_back(env.grid_tower(col, row));
    towers.push_back(env.grid_tower(col + 1, row));
  endfunction

  // Request of filter class cls on aligned tick `at`, under the limits of filter_image
  function longint class_request(int cls, longint at);
    int n = (cls >= 2 && env.rng.chance(0.5)) ? 3 : 2;
    case (cls)
      0: env.pulse_at(ChanExt + 0, at, 2);
      1: begin
        pick_towers(1);
        track(towers[0], 0, at);
      end
      2: begin
        pick_towers(n);
        foreach (towers[i]) track(towers[i], i * (n == 3 ? 1 : 2), at);
      end
      default: begin
        // with three towers only the outer pair is out of the limits
        pick_towers(n);
        foreach (towers[i]) track(towers[i], i * (n == 3 ? 2 : 4), at);
      end
    endcase
    return at + 40;
  endfunction

  // Planned fate of a filter hit, 1 when sampled
  function bit sample_hit(int m);
    if (m != 0 && count == m - 1) begin
      count = 0;
      return 1;
    end
    if (m != 0) count++;
    return 0;
  endfunction

  function void expect_accept(int cls, longint a, bit sampled = 0);
    env.exp_acc[a] = 1;
    want_records[cls]++;
    if (sampled) want_sampled[cls]++;
  endfunction

  // Hit on an accept tick of the given class (0 Live, 1 Window, 2 Busy, 3 Fifo)
  function void plan_hit(int m, int cls, longint a, int tick_class);
    if (!sample_hit(m)) want_removed++;
    else if (tick_class == 0) expect_accept(cls, a, 1);
    else want_lost[tick_class-1]++;
  endfunction

  // Snapshot read, kept by interval
  task snapshot();
    int n;
    env.check_snapshot();
    n = int'(env.snap_count);
    if (n == 0) return;
    for (int i = 0; i < SnapWords; i++) begin
      interval_set[n][i] = env.snap_last[i];
      if (n >= 2) interval_set[n-1][i] = env.snap_prev[i];
    end
  endtask

  task strobe();
    env.pps_at(env.tick + 4, 2);
    env.wait_ticks(12);
    snapshot();
  endtask

  // Close the interval and note the record counts
  task phase_start();
    strobe();
    first_interval = env.snap_count + 1;
    records0 = env.rec_class;
    sampled0 = env.rec_sampled;
    want_removed = 0;
    want_lost = '{0, 0, 0};
    want_records = '{0, 0, 0, 0};
    want_sampled = '{0, 0, 0, 0};
  endtask

  // Let every window and record of the phase finish, then compare its counts
  task phase_end(string what);
    int unsigned removed = 0;
    int unsigned lost[3] = '{0, 0, 0};
    int lost_word[3];
    lost_word[0] = env.c("SNAP_LOST_WINDOW") / 4;
    lost_word[1] = env.c("SNAP_LOST_BUSY") / 4;
    lost_word[2] = env.c("SNAP_LOST_FIFO") / 4;
    env.drain();
    strobe();
    for (int n = int'(first_interval); n <= int'(env.snap_count); n++) begin
      if (!interval_set.exists(n)) begin
        env.err($sformatf("%s: snapshot interval %0d never read", what, n));
        continue;
      end
      removed += interval_set[n][SnapFiltered];
      for (int i = 0; i < 3; i++) lost[i] += interval_set[n][lost_word[i]];
    end
    env.note($sformatf("%s: %0d removed, lost %0d window, %0d busy, %0d fifo", what, removed, lost[0], lost[1],
                       lost[2]));
    if (removed != want_removed) env.err($sformatf("%s: %0d requests removed, planned %0d", what, removed, want_removed));
    for (int i = 0; i < 3; i++)
      if (lost[i] != want_lost[i])
        env.err($sformatf("%s: %0d lost in dead class %0d, planned %0d", what, lost[i], i + 1, want_lost[i]));
    for (int c = 0; c < 4; c++) begin
      int records = env.rec_class[c] - records0[c];
      int sampled = env.rec_sampled[c] - sampled0[c];
      if (records != want_records[c] || sampled != want_sampled[c])
        env.err($sformatf("%s: %0d records of class %0d, %0d sampled, planned %0d and %0d", what, records, c, sampled,
                          want_records[c], want_sampled[c]));
    end
  endtask

  // Random filter settings and commits under traffic from the seeded generators
  task random_traffic();
    int images = arg("+IMAGES", SmallBuild ? 6 : 5);
    int span = arg("+SPAN", SmallBuild ? 12000 : 9000);
    int unsigned removed = 0;
    int records = 0;
    int sampled = 0;

    env.acc.ready_prob = 0.8;
    env.rec.ready_prob = 0.6;
    env.add_noise(4, 0.01);
    fork
      env.traffic(300.0, 64'h7FFF_FFFF_FFFF, 1);
      forever begin
        env.busy_at(env.rng.below(BusyLines), env.tick + 5, env.rng.range(1, 80));
        env.wait_ticks(env.rng.range(500, 2000));
      end
    join_none

    for (int i = 0; i < images; i++) begin
      vt_image img = new();
      img.randomize_legal(env.rng, 64, 200, 0.1, 0.0);
      img.randomize_filter(env.rng);
      img.set_menu(img.word['h003][7:0] | 8'h01, img.word['h003][11:8]);
      // Start with a sample value of 3 and then 0, so removed and sampled hits both come early
      if (i < 2) img.set_filter(i == 0 ? 3 : 0, img.settle());
      env.configure(img);
      env.note($sformatf("image %0d: M %0d, C %0d, engine 0 mask %b", i, img.sample_value(), img.settle(),
                         img.filter_mask(0)));
      env.wait_ticks(span);
      strobe();
    end
    disable fork;
    env.drain();
    strobe();

    // Check that every case came up
    for (int n = 1; n <= int'(env.snap_count); n++)
      if (interval_set.exists(n)) removed += interval_set[n][SnapFiltered];
      else env.err($sformatf("snapshot interval %0d never read", n));
    for (int c = 0; c < 4; c++) begin
      records += env.rec_class[c];
      sampled += env.rec_sampled[c];
      if (env.rec_class[c] == 0) env.err($sformatf("no record of filter class %0d", c));
    end
    env.note($sformatf("%0d events, %0d requests removed, %0d records (%0d sampled), classes %0d %0d %0d %0d",
                       env.events, removed, records, sampled, env.rec_class[0], env.rec_class[1], env.rec_class[2],
                       env.rec_class[3]));
    if (removed == 0) env.err("no request removed");
    if (sampled == 0) env.err("no request sampled");
  endtask

  // Each class removed, sampled and passed. With M = 2 the first hit is removed and the second
  // sampled, while a request of the next class is outside the mask and passes.
  task classes();
    vt_image img;
    longint t;
    env.strict_accepts = 1;
    for (int c = 0; c < 4; c++) begin
      int other = (c + 1) % 4;
      img = filter_image(64, 8'h05, 2, 0, 4'(1 << c));
      commit(img);
      phase_start();
      t = env.tick + 30;
      for (int i = 0; i < 4; i++) begin
        int cls = i == 2 ? other : c;
        longint a;
        env.wait_tick(t - 10);
        a = class_request(cls, t);
        if (cls == other) expect_accept(other, a);
        else plan_hit(2, c, a, 0);
        t += 140;
      end
      phase_end($sformatf("class %0d", c));
    end

    // Cross every pair with limits whose minimum is above the maximum
    img = filter_image(64, 8'h05, 1, 0, 4'b1000);
    for (int k = 0; k < DistClasses; k++) img.set_limits(k, 5, 2);
    commit(img);
    phase_start();
    t = env.tick + 30;
    for (int dl = 0; dl < 6; dl++) begin
      env.wait_tick(t - 10);
      pick_towers(2);
      track(towers[0], 0, t);
      track(towers[1], dl, t);
      plan_hit(1, 3, t + 40, 0);
      t += 140;
    end
    phase_end("limits with min above max");
  endtask

  // Three single-tower hits on each of Live, Window, Busy and Fifo ticks, `spread` ticks apart
  // inside a group. With strobes, a strobe lands one tick before, on or after every hit's accept
  // tick and both sets are read before the next hit.
  task hit_groups(int m, int spread, bit strobes);
    int window = env.active.window();
    longint t = env.tick + 40;
    longint a;

    // Hit on Live ticks
    for (int i = 0; i < 3; i++) begin
      env.wait_tick(t - 10);
      a = class_request(1, t);
      plan_hit(m, 1, a, 0);
      if (strobes) strobe_near(a);
      t += window + 60;
    end

    // Open a window with a CAL_LO accept and hit inside it
    env.wait_tick(t - 10);
    a = class_request(0, t);
    expect_accept(0, a);
    for (int i = 1; i <= 3; i++) begin
      env.wait_tick(t + i * spread - 10);
      plan_hit(m, 1, class_request(1, t + i * spread), 1);
      if (strobes) strobe_near(t + i * spread + 40);
    end
    t = a + window + 60;

    // Hold busy line 0 high across three accept ticks
    env.wait_tick(t - 10);
    env.busy_at(0, t + 40 - 3 - 10, 2 * spread + 30);
    for (int i = 0; i < 3; i++) begin
      env.wait_tick(t + i * spread - 8);
      plan_hit(m, 1, class_request(1, t + i * spread), 2);
      if (strobes) strobe_near(t + i * spread + 40);
    end
    t += 2 * spread + 100;

    // Hold four accepts in the record queue, then hit on Fifo ticks
    env.wait_tick(t - 10);
    env.rec.hold_off = 1;
    for (int i = 0; i < 4; i++) begin
      env.wait_tick(t - 10);
      a = class_request(0, t);
      expect_accept(0, a);
      t += window + 20;
    end
    t = a + window + 20 - 40;
    for (int i = 0; i < 3; i++) begin
      env.wait_tick(t + i * spread - 10);
      plan_hit(m, 1, class_request(1, t + i * spread), 3);
      if (strobes) strobe_near(t + i * spread + 40);
    end
    env.wait_tick(t + 2 * spread + 60);
    env.rec.hold_off = 0;
  endtask

  // Strobe one tick before, on or after accept tick a in turn, and read both sets
  task strobe_near(longint a);
    env.pps_at(a + strobe_offset - 3, 2);
    env.wait_tick(a + strobe_offset + 2);
    snapshot();
    strobe_offset = strobe_offset == 1 ? -1 : strobe_offset + 1;
  endtask

  // M of 0, 1 and 3 with hits on every class of accept tick
  task sampling();
    int values[3] = '{0, 1, 3};
    env.strict_accepts = 1;
    foreach (values[i]) begin
      commit(filter_image(200, 8'h05, values[i], 0, 4'b0010));
      phase_start();
      hit_groups(values[i], 40, 0);
      phase_end($sformatf("M %0d", values[i]));
    end
  endtask

  // The filtered counter across strobes on and next to the accept ticks of removed requests
  task counter();
    int values[3] = '{0, 1, 3};
    env.strict_accepts = 1;
    foreach (values[i]) begin
      commit(filter_image(500, 8'h05, values[i], 0, 4'b0010));
      phase_start();
      hit_groups(values[i], 150, 1);
      phase_end($sformatf("M %0d with strobes", values[i]));
    end
  endtask

  // Towers of one track rising 0 to C ticks apart, and one tick past the span
  task settle_span();
    int spans[3] = '{0, 3, 15};
    env.strict_accepts = 1;
    foreach (spans[i]) begin
      int c = spans[i];
      int deltas[3] = '{0, c == 0 ? 1 : c, c + 1};
      longint t;
      commit(filter_image(100, 8'h01, 0, c, 4'b0010));
      phase_start();
      t = env.tick + 30;
      foreach (deltas[j]) begin
        int delta = deltas[j];
        env.wait_tick(t - 10);
        pick_towers(2);
        track(towers[0], 0, t);
        track(towers[1], 2, t + delta);
        if (delta <= c) begin
          // Both towers fall in one set, and the late tower's own request is lost in the window
          expect_accept(2, t + 40);
          if (delta > 0) want_lost[0]++;
        end else begin
          // The first request sees a single tower and is removed, and the late tower's request holds both
          want_removed++;
          expect_accept(2, t + delta + 40);
        end
        t += delta + 260;
      end

      // The late tower reports pair 4 on its first tick and pair 1 a tick later, so the set takes
      // the first pair 4 and the request is crossed
      env.wait_tick(t - 10);
      pick_towers(2);
      track(towers[0], 0, t);
      for (int p = 4; p < Pairs; p++)
        for (int q = 0; q < 2; q++) env.pulse_at(trk_chan(towers[1], p, q), t + 1, 3);
      for (int p = 1; p < 4; p++)
        for (int q = 0; q < 2; q++) env.pulse_at(trk_chan(towers[1], p, q), t + 2, 3);
      if (c == 0) begin
        want_removed++;
        expect_accept(3, t + 41);
      end else begin
        expect_accept(3, t + 40);
        want_lost[0]++;
      end
      phase_end($sformatf("settle span %0d", c));
    end
  endtask

  // A commit that changes M, engine 0's mask and the limits of distance class 0 with two removed
  // requests counted and filtered requests in flight
  task commit_mid_count();
    vt_image first = filter_image(100, 8'h05, 3, 15, 4'b0010);
    vt_image second;
    vt_image third;
    longint t, w;
    longint a;

    // Shorten the tracker stretch, so tracks 25 ticks apart fall in separate sets
    first.set_class(0, 4, 1, 511);
    second = first.copy();
    second.set_filter(4, 15);
    second.set_filter_mask(0, 4'b1010);
    second.set_limits(0, 3, 5);
    commit(first);
    env.strict_accepts = 1;
    phase_start();
    prepare(second);

    // Remove two singles, then send a neighbour pair that is aligned under this image and crossed under the next
    t = env.tick + 40;
    env.wait_tick(t - 10);
    plan_hit(3, 1, class_request(1, t), 0);
    env.wait_tick(t + 90);
    plan_hit(3, 1, class_request(1, t + 100), 0);
    pick_neighbours();
    track(towers[0], 0, t + 125);
    track(towers[1], 2, t + 125);
    expect_accept(2, t + 165);

    // Commit on the tick after the pair's request tick, with the second single's accept still ahead
    env.note($sformatf("commit with the sample count at %0d", count));
    commit_at(second, t + 125 + 12 + 1);
    settle();
    count = 0;

    // Send four singles, the fourth sampled, then the pair again, now crossed and a hit
    t = env.tick + 40;
    for (int i = 0; i < 4; i++) begin
      env.wait_tick(t - 10);
      a = class_request(1, t);
      plan_hit(4, 1, a, 0);
      t += 160;
    end
    env.wait_tick(t - 10);
    pick_neighbours();
    track(towers[0], 0, t);
    track(towers[1], 2, t);
    plan_hit(4, 3, t + 40, 0);
    phase_end("commit mid-count");

    // Send requests at random offsets around a second commit, judged by the model alone
    env.strict_accepts = 0;
    third = second.copy();
    third.set_filter(2, 15);
    third.set_filter_mask(0, 4'b0110);
    third.set_limits(0, 0, 1);
    prepare(third);
    w = env.tick + 120;
    env.wait_tick(w - 70);
    for (int i = 0; i < 4; i++) void'(class_request(env.rng.below(4), w - 50 + 25 * i + env.rng.below(5)));
    commit_at(third, w);
    settle();
    t = env.tick + 20;
    for (int i = 0; i < 4; i++) begin
      env.wait_tick(t - 10);
      void'(class_request(env.rng.below(4), t));
      t += 60;
    end
  endtask

  // Removed requests in the pre-window and the window of an accept, and just outside both
  task pileup();
    vt_image img = filter_image(300, 8'h05, 0, 0, 4'b0010);
    int pre = 200;
    int in_offsets[3] = '{60, 150, 299};
    longint a;
    bit [63:0] beat;
    img.word['h001] = pre;
    commit(img);
    env.strict_accepts = 1;

    // Remove requests with accept times A - P, A - 100, A + 60, A + 150 and A + L - 1
    phase_start();
    a = env.tick + 300;
    env.wait_tick(a - pre - 50);
    void'(class_request(1, a - pre - 40));
    want_removed++;
    env.wait_tick(a - 150);
    void'(class_request(1, a - 140));
    want_removed++;
    void'(class_request(0, a - 40));
    expect_accept(0, a);
    foreach (in_offsets[i]) begin
      env.wait_tick(a + in_offsets[i] - 50);
      void'(class_request(1, a + in_offsets[i] - 40));
      want_removed++;
    end
    phase_end("removed requests inside the pre-window and window");
    beat = env.last_rec[128+:64];
    if (beat[26] != 1'b1 || beat[27] != 1'b1 || beat[63:48] != 16'd3)
      env.err($sformatf("pile-up pre %b, in %b, in count %0d, expected 1, 1 and 3", beat[26], beat[27], beat[63:48]));

    // Remove requests with accept times A - P - 1 and A + L, just outside
    phase_start();
    a = env.tick + 300;
    env.wait_tick(a - pre - 51);
    void'(class_request(1, a - pre - 41));
    want_removed++;
    void'(class_request(0, a - 40));
    expect_accept(0, a);
    env.wait_tick(a + img.window() - 50);
    void'(class_request(1, a + img.window() - 40));
    want_removed++;
    phase_end("removed requests just outside the pre-window and window");
    beat = env.last_rec[128+:64];
    if (beat[26] != 1'b0 || beat[27] != 1'b0 || beat[63:48] != 16'd0)
      env.err($sformatf("pile-up pre %b, in %b, in count %0d, expected none", beat[26], beat[27], beat[63:48]));
  endtask

  // Read every image word of one window, checked by the model and against the testbench's image
  task sweep(string window, vt_image img);
    bit [31:0] v;
    int changed = 0;
    for (int a = 0; a < 512; a++) begin
      env.rd(env.c(window) + 4 * a, v);
      if (v != (vt_image::listed(a) ? img.word[a] : 32'h0)) begin
        changed++;
        env.err($sformatf("%s word 0x%03h reads %h, written %h", window, a, v, img.word[a]));
      end
    end
    env.note($sformatf("%s read back, %0d words differ", window, changed));
  endtask

  // Distinct values in every class-limit word and its neighbours, each written with junk in the
  // bits that are not stored. The tower enable word among them keeps every tower enabled.
  task write_limits(vt_image img, int base);
    bit slverr;
    for (int a = 'h004; a <= 'h00F; a++) begin
      bit [31:0] towers = 32'((64'd1 << Towers) - 1);
      bit [31:0] value = (a == 'h004) ? {12'h0, 4'(base + 5), 16'(base * 257)} :
          (a == 'h005) ? towers : {20'h0, 4'((a + base) % 16), 4'h0, 4'((a * 7 + base) % 16)};
      bit [31:0] junk = (a == 'h004) ? 32'hFFF0_0000 : (a == 'h005) ? ~towers : 32'hFFFF_F0F0;
      env.wr(env.c("IMG_STAGING") + 4 * a, value | (junk & 32'(env.rng.next())), slverr);
      if (slverr == vt_image::listed(a))
        env.err($sformatf("staging write of word 0x%03h pslverr %b", a, slverr));
      if (!slverr) begin
        img.word[a] = value;
        env.staged.word[a] = value;
      end
    end
  endtask

  // Class limits written with distinct values, then every word of every image read back
  task image_readback();
    vt_image img = env.staged.copy();
    vt_image next;
    int e0;
    bit ok;

    write_limits(img, 3);
    sweep("IMG_STAGING", img);
    env.epoch(e0);
    env.arm_commit(img, ok);
    if (ok) begin
      env.wait_switch(e0);
      env.take(img);
    end
    sweep("IMG_STAGING", img);
    sweep("IMG_ACTIVE", env.active);
    sweep("IMG_LASTGOOD", env.lastgood);

    next = img.copy();
    write_limits(next, 11);
    sweep("IMG_STAGING", next);
    env.configure(next);
    sweep("IMG_ACTIVE", env.active);
    sweep("IMG_LASTGOOD", env.lastgood);
  endtask
endclass

`include "vt_tb_readout.svh"
`include "vt_tb_upset.svh"
`include "vt_tb_inflight.svh"

function automatic vt_test make_test(vt_env env, string name);
  vt_latency_test latency;
  vt_detect_storm_test detect_storm;
  vt_throughput_test throughput;
  vt_commits_test commits;
  vt_accounting_test accounting;
  vt_reset_test reset;
  vt_backpressure_test backpressure;
  vt_monitor_test monitor;
  vt_corner_test corner;
  vt_filter_test filter;
  vt_readout_test readout;
  vt_upset_test upset;
  if (name.len() > 7 && name.substr(0, 6) == "filter_") begin
    filter = new(env, name);
    return filter;
  end
  if (name.len() > 8 && name.substr(0, 7) == "readout_") begin
    readout = new(env, name);
    return readout;
  end
  if (name.len() > 6 && name.substr(0, 5) == "upset_") begin
    upset = new(env, name);
    return upset;
  end
  if (name.len() > 9 && name.substr(0, 8) == "inflight_") begin vt_inflight_test inflight = new(env, name); return inflight; end
  case (name)
    "latency": begin latency = new(env); return latency; end
    "detect_storm": begin detect_storm = new(env); return detect_storm; end
    "throughput": begin throughput = new(env); return throughput; end
    "commits": begin commits = new(env); return commits; end
    "accounting": begin accounting = new(env); return accounting; end
    "reset": begin reset = new(env); return reset; end
    "reset_release": begin vt_reset_release_test reset_release = new(env); return reset_release; end
    "backpressure": begin backpressure = new(env); return backpressure; end
    "monitor": begin monitor = new(env); return monitor; end
    default: begin corner = new(env, name); return corner; end
  endcase
endfunction
