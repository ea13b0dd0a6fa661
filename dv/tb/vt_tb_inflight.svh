// In-flight injection tests

// Injections into active plain words that meet requests in flight, one scenario per test name
class vt_inflight_test extends vt_base_test;
  localparam int Active = 1;

  // fields of the sweeps
  localparam int RequestMask = 0;
  localparam int EngineInhibit = 1;
  localparam int EngineMode = 2;
  localparam int ChannelMask = 3;
  localparam int TowerWord = 4;
  localparam int Delay = 5;
  localparam int TowerEnable = 6;
  localparam int WindowLength = 7;
  localparam int TowerStep = 8;
  localparam int BusyEnable = 9;
  localparam int PreWindow = 10;
  localparam int ClassLimit = 11;
  localparam int SampleValue = 12;
  localparam int SpareEnable = 13;
  localparam int StretchLonger = 14;
  localparam int FilterLength = 15;
  localparam int CnoThreshold = 16;
  localparam int SettleSpan = 17;
  localparam int FilterMask = 18;
  localparam int EngineScope = 19;
  localparam int ReadAll = 20;

  // settings of the sweep image
  localparam int SweepWindow = 100;
  localparam bit [3:0] SweepBusy = 4'hE;

  // towers: one whose enable the sweeps change, one read with a per-tower step
  int enable_tower;
  int step_tower;

  // runs that used the new value and the old one, and injections made
  int new_runs;
  int old_runs;
  int injections;

  // write ticks of the random injections, and the accept ticks seen
  longint writes[$];
  longint accept_ticks[$];

  // random injections that changed L or Lt, disabled a tower, or set a scope of 0 or 3
  int window_flips;
  int disables;
  int scope_flips;

  function new(vt_env env, string name);
    super.new(env, name);
  endfunction

  task run();
    enable_tower = Towers - 1;
    step_tower = 2;
    case (name)
      "inflight_menu": menu_sweeps();
      "inflight_readout": readout_sweeps();
      "inflight_filter": filter_sweeps();
      "inflight_random": random_injections();
      "inflight_late": late_sweeps();
      default: env.err({"no in-flight test named ", name});
    endcase
    env.drain();
    if (name == "inflight_random") env.note($sformatf("%0d injections", injections));
    else env.note($sformatf("%0d injections, %0d runs judged under the new value, %0d under the old", injections,
                            new_runs, old_runs));
  endtask

  // Image and injections

  // Plain engine 0 on every word but CAL_HI alone, which goes to engine 1 with every class a hit and M = 1,
  // and PERIODIC alone, which goes to engine 2. Engines 0 and 1 read the tower set and engine 2 every tower.
  // One tower is disabled unless every tower is asked for.
  function vt_image sweep_image(bit all_enabled);
    vt_image img = plain_image(SweepWindow, 8'h01 | 8'h04 | 8'h08 | 8'h20 | 8'h80);
    img.set_busy_enables(SweepBusy);
    img.set_scope(0, ScopeSet);
    img.set_scope(1, ScopeSet);
    img.set_filter_mask(1, 4'hF);
    img.make_plain(1 << CondCalHi, 1);
    img.make_plain(1 << CondPeriodic, 2);
    img.set_scope(2, ScopeEnabled);
    img.set_filter(1, 0);
    img.set_tower_enable(all_enabled ? AllTowers : AllTowers & ~(16'd1 << enable_tower));
    return img;
  endfunction

  function bit [31:0] pair_mask();
    return (32'd1 << Pairs) - 1;
  endfunction

  // Copy the model's word into the testbench's own active image, which holds it from w + 1
  function void follow(int a, longint w);
    env.active.word[a] = vt_model_image_word(Active, a);
    env.set_window_floor(env.lastgood.window() < env.active.window() ? env.lastgood.window() : env.active.window(),
                         w + 1);
  endfunction

  function bit [31:0] control(int a, int copies);
    return env.put("INJ_CTRL_ADDR", a) | env.put("INJ_CTRL_IMAGE", Active) | env.put("INJ_CTRL_COPIES", copies) |
        env.put("INJ_CTRL_START", 1);
  endfunction

  // Copy mask 0 mostly, otherwise two copies, which change the word the same way
  function int word_copies();
    int masks[4] = '{3, 5, 6, 0};
    if (env.rng.chance(0.5)) return 0;
    return masks[env.rng.below(4)];
  endfunction

  // Injection into active word a that writes on tick w, so its INJ_CTRL access is on w - 6
  task inject_at(int a, bit [31:0] flip, longint w, int copies);
    bit slverr;
    if (w - 6 < env.tick + 8) env.err($sformatf("injection into word 0x%03h planned on tick %0d, too late", a, w));
    env.reg_wr("INJ_DATA", flip);
    env.wr_at(w - 6, env.c("INJ_CTRL"), control(a, copies), slverr);
    if (slverr) env.err($sformatf("injection into active word 0x%03h got pslverr", a));
    injections++;
    env.wait_tick(w + 1);
    follow(a, w);
  endtask

  // Wait for the lines to settle and every window to close
  task quiet_lines();
    env.wait_ticks(48);
    while (vt_model_window_open() != 0) env.wait_ticks(8);
    env.wait_ticks(16);
  endtask

  // The rule: a field read on tick r sees a write on w when r >= w + 1
  function void judge(string what, longint w, longint read_tick, bit seen_new);
    bit want_new = read_tick >= w + 1;
    if (seen_new != want_new)
      env.err($sformatf("%s: write on %0d, read on %0d, the %s value was used", what, w, read_tick,
                        seen_new ? "new" : "old"));
    if (seen_new) new_runs++;
    else old_runs++;
  endfunction

  function string field_name(int field);
    case (field)
      RequestMask: return "request mask";
      EngineInhibit: return "engine inhibit";
      EngineMode: return "engine mode";
      ChannelMask: return "channel mask";
      TowerWord: return "tower word";
      Delay: return "alignment delay";
      TowerEnable: return "tower enable";
      WindowLength: return "window length";
      TowerStep: return "per-tower step";
      BusyEnable: return "busy enable";
      PreWindow: return "pre-window";
      ClassLimit: return "class limit";
      SpareEnable: return "spare enable";
      StretchLonger: return "longer stretch";
      FilterLength: return "filter length";
      CnoThreshold: return "CNO threshold";
      SettleSpan: return "settle span";
      FilterMask: return "filter mask";
      EngineScope: return "readout scope";
      ReadAll: return "tower enable under scope 0";
      default: return "sample value";
    endcase
  endfunction

  // Check that the last compared message or record belongs to the given accept tick
  function bit message_of(longint accept);
    if (env.last_accept != accept || longint'(env.last_msg[64+:64]) != accept) begin
      env.err($sformatf("no accept message for tick %0d", accept));
      return 0;
    end
    return 1;
  endfunction

  function bit record_of(longint accept);
    if (longint'(env.last_rec[0+:64]) != accept) begin
      env.err($sformatf("no record for the accept on tick %0d", accept));
      return 0;
    end
    return 1;
  endfunction

  // One run of a sweep: a probe whose read tick of the field is r, and an injection that writes on r + offset.
  // The injection is undone once the lines are quiet again.
  task one_run(int field, int offset);
    longint at = env.tick + 40;
    longint accept, read_tick, w, settle;
    int a;
    int tower = int'(env.rng.below(Towers - 1));
    bit [31:0] flip;
    bit [31:0] previous;
    bit seen_new;

    // plan the probe, the word and the read tick
    case (field)
      RequestMask: begin
        a = 'h003;
        flip = 32'd1 << CondCalLo;
        accept = env.probe_ext(0, at, 0);
        read_tick = accept - 40 + 11;
      end
      EngineInhibit, EngineMode: begin
        a = 'h030;
        flip = field == EngineInhibit ? env.c("ENGINE_INHIBIT") : 32'h0005_0000;
        accept = env.probe_ext(0, at, 0);
        read_tick = accept - 40 + 14;
      end
      ChannelMask: begin
        a = 'h040 + ChanExt / 32;
        flip = 32'd1 << (ChanExt % 32);
        accept = env.probe_ext(0, at, 0);
        read_tick = accept - 40 + 5;
      end
      TowerWord: begin
        a = 'h020 + tower;
        flip = 32'h5555 & pair_mask();
        accept = env.probe_tower(tower, at, 0);
        read_tick = accept - 40 + 6;
      end
      Delay: begin
        a = 'h080 + ChanExt / 8;
        flip = 32'd4 << (4 * (ChanExt % 8));
        accept = env.probe_ext(0, at, 0);
        read_tick = at + 2;
      end
      TowerEnable: begin
        a = 'h005;
        flip = 32'd1 << enable_tower;
        accept = env.probe_tower(enable_tower, at, 0);
        read_tick = accept - 40 + 32;
      end
      WindowLength: begin
        a = 'h000;
        flip = 32'h0000_0080;
        accept = env.probe_ext(0, at, 0);
        read_tick = accept - 40 + 34;
      end
      TowerStep: begin
        a = 'h000;
        flip = 32'h0030_0000;
        accept = env.probe_tower(step_tower, at, 0);
        read_tick = accept - 40 + 34;
      end
      BusyEnable: begin
        a = 'h000;
        flip = 32'h0001_0000;
        accept = env.probe_ext(0, at, 0);
        env.busy_at(0, accept - 3, 1);
        read_tick = accept;
      end
      PreWindow: begin
        // a request lost to busy line 1 five ticks before the accept is a pile-up request of it
        longint lost = env.probe_ext(0, at, 0);
        a = 'h001;
        flip = 32'h0000_0008;
        env.busy_at(1, lost - 3, 1);
        accept = env.probe_ext(1, at + 5, 0);
        read_tick = accept;
      end
      ClassLimit: begin
        // towers 0 and 1 sit side by side in distance class 0, with first pairs 0 and 1
        int length = env.active.filter(0) + int'(env.rng.below(3));
        a = 'h006;
        flip = 32'h0000_0002;
        for (int t = 0; t < 2; t++)
          for (int p = t; p < Pairs; p++)
            for (int q = 0; q < 2; q++) env.pulse_at(trk_chan(t, p, q), at, length);
        accept = at + 40;
        read_tick = accept - 40 + 29;
      end
      SpareEnable: begin
        a = 'h003;
        flip = 32'h0000_0100;
        accept = env.probe_ext(4, at, 0);
        read_tick = accept - 40 + 11;
      end
      StretchLonger: begin
        // The probe's own request is lost to busy line 1, so that a second rise of CAL_LO can be accepted.
        // Under S = 4 its line ends on aligned tick a + 4, which is read on a + 9.
        a = 'h013;
        flip = 32'h0000_0008;
        accept = env.probe_ext(0, at, 0);
        env.busy_at(1, accept - 3, 1);
        read_tick = accept - 40 + 9;
      end
      FilterLength: begin
        // F goes from 1 to 3 before a two-sample pulse, and the run's write sets it back to 1
        a = 'h013;
        flip = 32'h0000_0400;
        inject_at(a, flip, env.tick + 20, word_copies());
        at = env.tick + 40;
        env.pulse_at(ChanExt, at, 2);
        accept = at + env.active.delay(ChanExt) + 40;
        read_tick = accept - 40 + 5;
      end
      CnoThreshold: begin
        a = 'h002;
        flip = 32'h0000_0002;
        accept = env.probe_ext(0, at, 0);
        env.pulse_at(ChanHi + int'(env.rng.below(Tiles)), at, 3);
        read_tick = accept - 40 + 8;
      end
      SettleSpan: begin
        // tower 1 rises three ticks after tower 0, so a span of 4 takes it into the set
        a = 'h004;
        flip = 32'h0004_0000;
        accept = env.probe_tower(0, at, 0);
        if (env.probe_tower(1, at + 3, 0) != accept + 3) env.err("settle span: tower 1 does not rise on a + 3");
        read_tick = accept - 40 + 27;
      end
      FilterMask: begin
        a = 'h030;
        flip = 32'h01E0_0000;
        accept = env.probe_ext(0, at, 0);
        read_tick = accept - 40 + 14;
      end
      EngineScope: begin
        // scope 1 to 0 on even offsets and to 3 on odd ones
        a = 'h030;
        flip = offset % 2 == 0 ? 32'h0200_0000 : 32'h0400_0000;
        accept = env.probe_tower(tower, at, 0);
        read_tick = accept - 40 + 14;
      end
      ReadAll: begin
        a = 'h005;
        flip = 32'd1 << enable_tower;
        accept = env.probe_ext(2, at, 0);
        read_tick = accept - 40 + 32;
      end
      default: begin
        a = 'h004;
        flip = 32'h0000_0001;
        accept = env.probe_ext(1, at, 0);
        read_tick = accept - 40 + 32;
      end
    endcase
    if (accept < 0) begin
      env.err($sformatf("%s: the probe forms no request", field_name(field)));
      return;
    end

    // inject, then wait for what the run shows
    previous = env.active.word[a];
    w = read_tick + offset;
    inject_at(a, flip, w, word_copies());
    settle = accept > w ? accept : w;
    if (field == PreWindow) settle = accept + SweepWindow + 8;
    if (field == StretchLonger) settle = w + 36;
    env.wait_tick(settle + 16);

    // read the outcome
    case (field)
      RequestMask, EngineInhibit, ChannelMask, TowerWord, BusyEnable, SampleValue:
        seen_new = env.last_accept != accept;
      EngineMode: seen_new = message_of(accept) && env.last_msg[55:52] != 4'(previous[19:16]);
      Delay: seen_new = env.last_accept == accept + 4;
      TowerEnable, ReadAll: seen_new = message_of(accept) && env.last_read[enable_tower] != previous[enable_tower];
      WindowLength, TowerStep:
        seen_new = message_of(accept) && env.last_msg[MsgWindowBit+:16] != 16'(SweepWindow);
      PreWindow: seen_new = record_of(accept) && env.last_rec[2*64+26];
      SpareEnable, FilterLength: seen_new = env.last_accept == accept;
      StretchLonger: seen_new = env.last_accept != w + 36;
      CnoThreshold: seen_new = message_of(accept) && !env.last_msg[56+CondCno];
      SettleSpan: seen_new = message_of(accept) && env.last_read[1];
      FilterMask: seen_new = message_of(accept) && env.last_msg[MsgSampleBit];
      EngineScope: seen_new = message_of(accept) && env.last_read != 16'd1 << tower;
      default: seen_new = message_of(accept) && env.last_msg[MsgClassBit+:2] == 2'd3;
    endcase
    judge(field_name(field), w, read_tick, seen_new);

    // An enable that comes while the stretched spare line is still high raises EXTERNAL on the first aligned
    // tick read under it, w - 10, which forms a request of its own.
    if (field == SpareEnable && !seen_new) begin
      longint rise = w - 10;
      bit stretched = rise <= accept - 40 + env.active.stretch(3) - 1;
      if (stretched != (env.last_accept == rise + 40))
        env.err($sformatf("spare enable written on %0d: accept on %0d, a late rise on %0d %s", w, env.last_accept,
                          rise, stretched ? "expected" : "not expected"));
    end

    // A write on a + 5 judges y(a) under F = 3 and y(a + 1) under F = 1, which moves the edge to a + 1
    if (field == FilterLength && !seen_new && (env.last_accept == accept + 1) != (w == read_tick))
      env.err($sformatf("filter length written on %0d: accept on %0d, the edge on %0d %s", w, env.last_accept,
                        accept - 39, w == read_tick ? "expected" : "not expected"));

    // undo the change, which the filter length run has made already
    quiet_lines();
    if (field != FilterLength) begin
      inject_at(a, flip, env.tick + 20, word_copies());
      quiet_lines();
    end
  endtask

  function string tick_text(int offset);
    if (offset == 0) return "r";
    if (offset > 0) return $sformatf("r + %0d", offset);
    return $sformatf("r - %0d", -offset);
  endfunction

  // Step the write tick over both sides of the field's read tick
  task sweep(int field, int first, int last);
    int runs_new = new_runs;
    int runs_old = old_runs;
    for (int offset = first; offset <= last; offset++) one_run(field, offset);
    env.note($sformatf("%s: writes on %s to %s, %0d runs under the new value, %0d under the old", field_name(field),
                       tick_text(first), tick_text(last), new_runs - runs_new, old_runs - runs_old));
  endtask

  task start_sweeps(bit all_enabled = 0);
    env.configure(sweep_image(all_enabled));
    env.reg_wr("IRQ_ENABLE", env.c("IRQ_UPSET"));
  endtask

  // Request and channel fields, an engine word, a delay, a class word and the CNO threshold
  task menu_sweeps();
    start_sweeps();
    sweep(RequestMask, -3, 3);
    sweep(EngineInhibit, -3, 3);
    sweep(EngineMode, -2, 2);
    sweep(ChannelMask, -3, 3);
    sweep(TowerWord, -3, 3);
    sweep(Delay, -3, 3);
    sweep(SpareEnable, -3, 4);
    sweep(StretchLonger, -3, 3);
    sweep(FilterLength, -3, 3);
    sweep(CnoThreshold, -3, 3);
  endtask

  // Readout fields: tower enables under scopes 1 and 0, L and Lt, the scope, busy enables and the pre-window.
  // The enables, L and Lt are also written after their read tick, up to the tick after the accept.
  task readout_sweeps();
    start_sweeps();
    sweep(TowerEnable, -3, 9);
    sweep(ReadAll, -3, 9);
    sweep(WindowLength, -4, 7);
    sweep(TowerStep, -4, 7);
    sweep(EngineScope, -3, 3);
    sweep(BusyEnable, -3, 3);
    sweep(PreWindow, -3, 3);
    strobe_and_check();
  endtask

  // A tower disabled, and L and Lt changed, after they were read for a request in flight, up to A - 1. The
  // request still reads the tower and keeps the L(A) it read.
  task late_sweeps();
    start_sweeps(1);
    sweep(TowerEnable, -2, 7);
    sweep(ReadAll, -2, 7);
    sweep(WindowLength, -1, 5);
    sweep(TowerStep, -1, 5);
  endtask

  // Class limits, the settle span, an engine's filter mask and the sample value, then M lowered under a
  // running sample count
  task filter_sweeps();
    start_sweeps();
    sweep(ClassLimit, -3, 3);
    sweep(SettleSpan, -3, 3);
    sweep(FilterMask, -3, 3);
    sweep(SampleValue, -3, 3);
    sample_count_lowered();
    strobe_and_check();
  endtask

  // Hit of engine 1 on a CAL_HI probe; returns whether it was accepted
  task hit(output bit accepted);
    longint accept = env.probe_ext(1, env.tick + 30, 0);
    env.wait_tick(accept + 4);
    accepted = env.last_accept == accept;
    quiet_lines();
  endtask

  // M from 1 to 3, two hits, then M back to 1 while the third is in flight with the count at 2. No hit is
  // sampled until the count wraps, so M = 0 for one hit clears the count and M = 1 samples again.
  task sample_count_lowered();
    bit accepted;
    longint accept;
    env.note("sample count left above a lowered M");
    quiet_lines();
    inject_at('h004, 32'h2, env.tick + 20, word_copies());
    for (int i = 0; i < 2; i++) begin
      hit(accepted);
      if (accepted) env.err($sformatf("hit %0d under M = 3 sampled", i + 1));
    end
    accept = env.probe_ext(1, env.tick + 40, 0);
    inject_at('h004, 32'h2, accept - 40 + 12 + 19, word_copies());
    env.wait_tick(accept + 4);
    if (env.last_accept == accept) env.err("hit with the count at 2 sampled under M = 1");
    quiet_lines();
    repeat (3) begin
      hit(accepted);
      if (accepted) env.err("hit sampled with the count above M - 1");
    end
    inject_at('h004, 32'h1, env.tick + 20, word_copies());
    hit(accepted);
    if (accepted) env.err("hit under M = 0 sampled");
    inject_at('h004, 32'h1, env.tick + 20, word_copies());
    hit(accepted);
    if (!accepted) env.err("hit under M = 1 after the count was cleared not sampled");
  endtask

  // Random traffic with random injections

  // Random plain word of unit u
  function int pick_word(int u);
    case (u)
      0:
      case (env.rng.below(3))
        0: return 'h010 + int'(env.rng.below(4));
        1: return 'h040 + int'(env.rng.below(MaskWords));
        default: return 'h080 + int'(env.rng.below(DelayWords));
      endcase
      1: return 'h020 + int'(env.rng.below(Towers));
      2: return 'h002;
      3: return 'h001;
      4: return env.rng.chance(0.3) ? 'h004 : 'h006 + int'(env.rng.below(DistClasses));
      5: return env.rng.chance(0.3) ? 'h003 : 'h030 + int'(env.rng.below(16));
      default: return env.rng.chance(0.5) ? 'h000 : 'h005;
    endcase
  endfunction

  // Flip that keeps the image legal and its windows short. L stays below 128 and Lt below 16, because the
  // random image starts below both.
  function bit [31:0] legal_flip(int a);
    bit [31:0] field;
    bit [31:0] data;
    if (a == 'h000)
      case (env.rng.below(3))
        0: field = 32'h000F_0000;
        1: field = 32'h0000_007F;
        default: field = 32'h00F0_0000;
      endcase
    else if (a == 'h001) field = 32'h0000_03FF;
    else if (a == 'h002) field = 32'h0000_000F;
    else if (a == 'h003) field = 32'h0000_0FFF;
    else if (a == 'h004) field = 32'h000F_0007;
    else if (a == 'h005) field = 32'(AllTowers);
    else if (a < 'h010) field = 32'h0000_0F0F;
    else if (a < 'h020) field = 32'h001F_F63F;
    else if (a < 'h030) field = 32'h000F_0000 | pair_mask();
    else if (a < 'h040) field = env.rng.chance(0.2) ? 32'h01FF_0003 : 32'h01FF_0000;
    else if (a == 'h040 + MaskWords - 1 && NumLines % 32 != 0) field = (32'd1 << (NumLines % 32)) - 1;
    else field = 32'hFFFF_FFFF;
    data = 32'(env.rng.next()) & field;
    if (a == 'h003 || a >= 'h040) data &= 32'(env.rng.next()) & 32'(env.rng.next());
    if (a >= 'h030 && a < 'h040 && env.rng.chance(0.3)) data |= 32'(env.rng.range(1, 3)) << 25;
    if (data == 0 && field != 0) begin
      int k;
      do k = int'(env.rng.below(32)); while (!field[k]);
      data = 32'd1 << k;
    end
    return data;
  endfunction

  // Random image with every readout scope. Few engines filter, and M is small, so that most requests still
  // reach the accept stage.
  function vt_image random_image();
    vt_image img = probe_image(64, 120, 0.1);
    img.randomize_filter(env.rng);
    img.set_filter(env.rng.range(1, 3), env.rng.below(16));
    img.randomize_readout(env.rng, 8);
    for (int e = 0; e < 16; e++)
      if (env.rng.chance(0.7)) img.set_filter_mask(e, 4'h0);
    return img;
  endfunction

  // Count the readout changes that a flip makes
  function void count_flip(int a, bit [31:0] flip);
    bit [31:0] now = vt_model_image_word(Active, a);
    bit [1:0] scope = 2'(now[26:25] ^ flip[26:25]);
    if (a == 'h000 && (flip & 32'hFFF0_FFFF) != 0) window_flips++;
    if (a == 'h005 && (flip & now) != 0) disables++;
    if (a >= 'h030 && a < 'h040 && flip[26:25] != 0 && (scope == 2'(ScopeEnabled) || scope == 2'(ScopeNone)))
      scope_flips++;
  endfunction

  task random_injections();
    int rounds = arg("+INJECTIONS", SmallBuild ? 400 : 300);
    bit [31:0] v;
    env.configure(random_image());
    env.reg_wr("IRQ_ENABLE", env.c("IRQ_UPSET"));
    env.note($sformatf("%0d injections into active words under random traffic", rounds));
    env.acc.ready_prob = 0.9;
    env.rec.ready_prob = 0.8;
    fork
      env.traffic(60.0, 64'h7FFF_FFFF_FFFF);
      forever begin
        env.busy_at(env.rng.below(BusyLines), env.tick + 5, env.rng.range(1, 40));
        env.wait_ticks(env.rng.range(500, 2000));
      end
      forever begin
        @(env.tick_ev);
        if (env.last_accept == env.tick) accept_ticks.push_back(env.tick);
      end
    join_none

    for (int i = 0; i < rounds; i++) begin
      int a = pick_word(i % 7);
      bit [31:0] flip = legal_flip(a);
      int copies = env.rng.chance(0.1) ? 1 << env.rng.below(3) : word_copies();
      if (flip == 0) continue;
      if ($countones(copies) != 1) count_flip(a, flip);

      // mostly write while an event of its own is in flight, from its capture to its accept
      if (env.rng.chance(0.7)) begin
        longint at = env.tick + 12 + env.rng.below(8);
        env.random_event(at);
        env.events++;
        writes.push_back(at + 2 + env.rng.below(44));
      end else writes.push_back(env.tick + 14 + env.rng.below(40));
      inject_at(a, flip, writes[$], copies);
      case (env.rng.below(4))
        0: env.reg_rd("CFG_UPSET_FLAGS", v);
        1: env.reg_rd("CFG_UPSETS", v);
        2: irq_clear();
        default: ;
      endcase
      env.wait_ticks(env.rng.below(60));
      if (i % 40 == 39) env.note($sformatf("%0d injections, %0d accepts", i + 1, env.accepts));
    end
    disable fork;
    strobe_and_check();
    env.note($sformatf("%0d of %0d injections wrote while an accepted request was in flight, %0d accepts",
                       in_flight(), writes.size(), accept_ticks.size()));
    env.note($sformatf("%0d changes of L or Lt, %0d tower disables, %0d scopes set to 0 or 3", window_flips,
                       disables, scope_flips));
    if (window_flips == 0 || disables == 0 || scope_flips == 0) env.err("a kind of readout change never came");
  endtask

  // Writes on a tick from an accepted request's aligned tick to its accept tick
  function int in_flight();
    int count = 0;
    int k = 0;
    foreach (writes[i]) begin
      while (k < accept_ticks.size() && accept_ticks[k] < writes[i]) k++;
      if (k < accept_ticks.size() && accept_ticks[k] <= writes[i] + 40) count++;
    end
    return count;
  endfunction
endclass
