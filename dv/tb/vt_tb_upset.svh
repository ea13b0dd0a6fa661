// Configuration upset tests

// Upsets of the three-copy image words, one scenario per test name
class vt_upset_test extends vt_base_test;
  localparam int Units = 7;
  localparam int Staging = 0;
  localparam int Active = 1;
  localparam int LastGood = 2;

  // CFG_UPSETS as the injections so far can have left it, lowest and highest
  int unsigned upsets_low;
  int unsigned upsets_high;

  // injections started, and flag bits that a read caught high
  int injections;
  int flags_high;

  // switch rounds whose injection the copy overwrote, so nothing counted
  int copy_won;

  // injection stream of the commit phase
  bit stream_stop;
  bit stream_done;
  int stream_count;

  function new(vt_env env, string name);
    super.new(env, name);
  endfunction

  task run();
    case (name)
      "upset_one_copy": one_copy();
      "upset_masks": masks();
      "upset_switch": switch_meets();
      "upset_proposal": proposal();
      "upset_ecc": ecc_words();
      "upset_inject_arm": inject_arm();
      default: env.err({"no upset test named ", name});
    endcase
    env.drain();
    check_count("end of test");
    env.note($sformatf("%0d injections, CFG_UPSETS between %0d and %0d, %0d flag bits seen high", injections,
                       upsets_low, upsets_high, flags_high));
  endtask

  // Image layout
  function int unit_of(int a);
    if (a == 'h000 || a == 'h005) return 6;
    if (a == 'h001) return 3;
    if (a == 'h002) return 2;
    if (a == 'h003 || (a >= 'h030 && a < 'h040)) return 5;
    if (a == 'h004 || (a >= 'h006 && a < 'h006 + DistClasses)) return 4;
    if (a >= 'h020 && a < 'h020 + Towers) return 1;
    return 0;
  endfunction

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

  // Bits certainly stored. Layer-mask bits above the build's pairs are left out of both lists.
  function bit [31:0] stored_bits(int a);
    if (a == 'h001) return 32'h0000_03FF;
    if (a == 'h002) return 32'h0000_007F;
    if (a == 'h003) return 32'h0000_0FFF;
    if (a == 'h004) return 32'h000F_FFFF;
    if (a == 'h005) return 32'(AllTowers);
    if (a >= 'h006 && a < 'h010) return 32'h0000_0F0F;
    if (a >= 'h010 && a < 'h020) return 32'h001F_F7FF;
    if (a >= 'h020 && a < 'h030) return 32'h000F_0000 | ((32'd1 << Pairs) - 1);
    if (a >= 'h030 && a < 'h040) return 32'h07FF_FFFF;
    if (a == 'h040 + MaskWords - 1 && NumLines % 32 != 0) return (32'd1 << (NumLines % 32)) - 1;
    return 32'hFFFF_FFFF;
  endfunction

  // Bits certainly not stored
  function bit [31:0] unstored_bits(int a);
    if (a >= 'h020 && a < 'h030) return 32'hFFF0_0000;
    return ~stored_bits(a);
  endfunction

  function bit [31:0] one_bit(bit [31:0] bits);
    int k;
    do k = int'(env.rng.below(32)); while (!bits[k]);
    return 32'd1 << k;
  endfunction

  // Random flip that touches at least one stored bit
  function bit [31:0] any_flip(int a);
    bit [31:0] data = 32'(env.rng.next());
    if ((data & stored_bits(a)) == 0) data |= one_bit(stored_bits(a));
    return data;
  endfunction

  // Flip of a few settings. Windows, stretches and prescales stay short, so traffic still gets accepts.
  function bit [31:0] setting_flip(int a);
    bit [31:0] field = stored_bits(a);
    bit [31:0] data;
    if (a == 'h000) field = 32'h0033_03F0;
    else if (a >= 'h010 && a < 'h020) field = 32'h001F_F63F;
    else if (a >= 'h030 && a < 'h040) field = 32'h07FF_000F;
    data = 32'(env.rng.next()) & field;
    if (a >= 'h040) data &= 32'(env.rng.next()) & 32'(env.rng.next());
    if (data == 0) data = one_bit(field);
    return data;
  endfunction

  // Flip of bits the word does not store, or 0 when it stores every bit
  function bit [31:0] unstored_flip(int a);
    bit [31:0] field = unstored_bits(a);
    bit [31:0] data = 32'(env.rng.next()) & field;
    if (field == 0) return 0;
    if (data == 0) data = one_bit(field);
    return data;
  endfunction

  function string image_name(int image);
    case (image)
      Staging: return "staging";
      Active: return "active";
      default: return "last-good";
    endcase
  endfunction

  function int image_window(int image);
    case (image)
      Staging: return env.c("IMG_STAGING");
      Active: return env.c("IMG_ACTIVE");
      default: return env.c("IMG_LASTGOOD");
    endcase
  endfunction

  // An injection with this mask and flip adds one upset
  function bit counts(int a, bit [31:0] data, int copies);
    return copies != 0 && copies != 7 && (data & stored_bits(a)) != 0;
  endfunction

  // Copy the model's word into the testbench's own image
  function void follow(int image, int a);
    bit [31:0] v = vt_model_image_word(image, a);
    case (image)
      Staging: env.staged.word[a] = v;
      Active: env.active.word[a] = v;
      default: env.lastgood.word[a] = v;
    endcase
    env.window_floor = env.lastgood.window() < env.active.window() ? env.lastgood.window() : env.active.window();
  endfunction

  function string switch_kind(bit commit);
    if (commit) return "commit";
    return "rollback";
  endfunction

  function bit [31:0] control(int image, int a, int copies, bit go);
    return env.put("INJ_CTRL_ADDR", a) | env.put("INJ_CTRL_IMAGE", image) | env.put("INJ_CTRL_COPIES", copies) |
        env.put("INJ_CTRL_START", int'(go));
  endfunction

  // Read access on the given tick exactly; the driver must be idle two ticks before
  task rd_at(longint access_tick, int addr, output bit [31:0] data);
    vt_apb_txn t;
    env.wait_tick(access_tick - 2);
    if (env.tick != access_tick - 2 || env.apb_state != 0 || env.apb_q.size() != 0)
      env.err("APB driver not free for a timed read");
    t = env.post(0, addr, 0);
    while (!t.done) @(env.tick_ev);
    if (t.tick != access_tick) env.err($sformatf("timed read landed on tick %0d, not %0d", t.tick, access_tick));
    data = t.rdata;
  endtask

  // Flags and count
  function void seen_flags(bit [31:0] flags);
    if ((flags & ~env.c("UPSET_FLAGS_MASK")) != 0)
      env.err($sformatf("CFG_UPSET_FLAGS %h sets bits outside the units and images", flags));
    if ((flags & env.c("UPSET_CFG")) != 0) env.err("CFG_UPSET_FLAGS shows an upset of the configuration master");
    for (int b = 0; b < 28; b++)
      if (flags[b]) begin
        flags_high++;
        env.cover_flag(b);
      end
  endfunction

  task read_flags();
    bit [31:0] flags;
    env.reg_rd("CFG_UPSET_FLAGS", flags);
    seen_flags(flags);
  endtask

  task read_flags_at(longint access_tick);
    bit [31:0] flags;
    rd_at(access_tick, env.c("CFG_UPSET_FLAGS"), flags);
    seen_flags(flags);
  endtask

  task check_count(string what);
    bit [31:0] v;
    int unsigned count;
    env.reg_rd("CFG_UPSETS", v);
    count = v & env.c("UPSETS_COUNT_MASK");
    if (count < upsets_low || count > upsets_high) begin
      if (upsets_low == upsets_high) env.err($sformatf("%s: CFG_UPSETS %0d, %0d upsets injected", what, count, upsets_high));
      else env.err($sformatf("%s: CFG_UPSETS %0d, between %0d and %0d upsets injected", what, count, upsets_low, upsets_high));
    end
  endtask

  function void add_upset(bit certain);
    if (certain) upsets_low++;
    upsets_high++;
  endfunction

  // Injections
  task start(int image, int a, bit [31:0] data, int copies, output longint access, output bit slverr);
    env.reg_wr("INJ_DATA", data);
    env.reg_wr("INJ_CHECK", 0);
    env.wr(env.c("INJ_CTRL"), control(image, a, copies, 1), slverr);
    access = env.tick;
    sample(image, a, copies);
  endtask

  function void sample(int image, int a, int copies);
    injections++;
    env.cover_upset(copies, unit_of(a), image);
  endfunction

  // Poll INJ_CTRL until bit 31 reads 0
  task finish(longint access, longint limit = 40);
    bit [31:0] v;
    env.injecting = 1;
    do begin
      env.reg_rd("INJ_CTRL", v);
      if (env.tick > access + limit) begin
        env.err($sformatf("injection started on tick %0d still running", access));
        break;
      end
    end while ((v & env.c("INJ_CTRL_START")) != 0);
    env.injecting = 0;
  endtask

  // One injection polled to its end. The flags are read on a random tick near the upset and after the
  // poll, mostly at once, the count once it must show, and IRQ_STATUS[10] when the test cleared it before.
  task inject(int image, int a, bit [31:0] data, int copies, bit check_irq);
    longint access;
    bit slverr;
    bit [31:0] v;
    bit adds = counts(a, data, copies);
    if (check_irq) irq_clear();
    start(image, a, data, copies, access, slverr);
    if (slverr) begin
      env.err($sformatf("injection into %s word 0x%03h, copies %0d, got pslverr", image_name(image), a, copies));
      return;
    end
    if (env.rng.chance(0.5)) read_flags_at(access + env.rng.range(8, 12));
    finish(access);
    if (env.rng.chance(0.25)) env.wait_ticks(env.rng.range(1, 3));
    read_flags();
    if (adds) add_upset(1);
    env.wait_ticks(8);
    check_count($sformatf("%s word 0x%03h, copies %0d, flip %h", image_name(image), a, copies, data));
    if (check_irq) begin
      env.reg_rd("IRQ_STATUS", v);
      if (((v & env.c("IRQ_UPSET")) != 0) != adds)
        env.err($sformatf("IRQ_STATUS %h after an injection into %s word 0x%03h, copies %0d, flip %h", v,
                          image_name(image), a, copies, data));
    end
    follow(image, a);
  endtask

  // Poisson traffic for the given span. The first event is drawn at least 8 ticks ahead, because a
  // burst starts right after an injection and a shorter gap would schedule lines in the past.
  task burst(int span);
    longint stop = env.tick + span;
    longint t = env.tick + 8 + env.rng.gap(300.0);
    while (t < stop) begin
      env.wait_tick(t - 4);
      env.random_event(t);
      env.events++;
      t += env.rng.gap(300.0);
    end
    env.wait_tick(stop);
  endtask

  // Wait until no request or window is in flight, then 64 ticks more
  task wait_quiet();
    env.wait_ticks(200);
    while (vt_model_window_open() != 0) env.wait_ticks(8);
    env.wait_ticks(64);
  endtask

  // Random image with short windows whose CAL_LO, CAL_HI and TKR words reach plain engines
  function vt_image traffic_image();
    vt_image img = probe_image(64, 200, 0.1);
    img.randomize_readout(env.rng, 8);
    return img;
  endfunction

  // One-copy upsets of every unit and image under random traffic
  task one_copy();
    int rounds = arg("+INJECTIONS", SmallBuild ? 84 : 63);
    bit irq_on = env.rng.chance(0.5);

    env.configure(traffic_image());
    env.configure(traffic_image());
    if (irq_on) env.reg_wr("IRQ_ENABLE", env.c("IRQ_UPSET"));
    else env.reg_wr("IRQ_ENABLE", env.c("IRQ_ALL") & ~(env.c("IRQ_STROBE") | env.c("IRQ_FLYWHEEL")));
    irq_clear();
    if (irq_on) env.note($sformatf("%0d one-copy injections, interrupt of upsets only", rounds));
    else env.note($sformatf("%0d one-copy injections, interrupt of every source but the strobes", rounds));

    env.acc.ready_prob = 0.8;
    env.rec.ready_prob = 0.7;
    env.add_noise(4, 0.01);
    fork
      env.traffic(300.0, 64'h7FFF_FFFF_FFFF);
      forever begin
        env.busy_at(env.rng.below(BusyLines), env.tick + 5, env.rng.range(1, 80));
        env.wait_ticks(env.rng.range(500, 2000));
      end
    join_none

    // Cycle the units and images, one copy at random
    for (int i = 0; i < rounds; i++) begin
      int unit = i % Units;
      int image = (i / Units) % 3;
      int a = pick_word(unit);
      inject(image, a, any_flip(a), 1 << env.rng.below(3), irq_on && i % 2 == 0);
      if (env.rng.chance(0.3)) read_flags();
      env.wait_ticks(env.rng.range(20, 400));
      if (i % 14 == 13) env.note($sformatf("%0d injections, %0d accepts", i + 1, env.accepts));
    end
    disable fork;
  endtask

  // Every copy mask on every unit and image, each injection on quiet lines, then traffic again
  task masks();
    int rounds = arg("+INJECTIONS", 56);
    int span = arg("+SPAN", SmallBuild ? 1200 : 700);
    int changed = 0;
    int silent = 0;

    env.configure(traffic_image());
    env.reg_wr("IRQ_ENABLE", env.c("IRQ_ALL") & ~(env.c("IRQ_STROBE") | env.c("IRQ_FLYWHEEL")));
    irq_clear();
    env.acc.ready_prob = 0.9;
    env.rec.ready_prob = 0.8;
    env.note($sformatf("%0d injections with copy masks 0 to 7", rounds));

    // Seven units against eight masks, so every pair comes up in 56 rounds
    for (int i = 0; i < rounds; i++) begin
      int unit = i % Units;
      int copies = i % 8;
      int image = env.rng.chance(0.5) ? Active : (i / Units) % 3;
      int a = pick_word(unit);
      bit [31:0] data;
      bit [31:0] previous;
      if (env.rng.chance(0.1) && unstored_flip(a) != 0) begin
        data = unstored_flip(a);
        silent++;
      end else data = setting_flip(a);
      previous = vt_model_image_word(image, a);

      burst(span);
      wait_quiet();
      inject(image, a, data, copies, 1);
      if (vt_model_image_word(image, a) != previous) changed++;
      env.note($sformatf("round %0d: %s word 0x%03h, copies %0d, flip %h: model word %h to %h", i, image_name(image),
                         a, copies, data, previous, vt_model_image_word(image, a)));

      // Commit a fresh image now and then, so the active settings do not drift too far
      if (i % 14 == 13) begin
        burst(span);
        env.configure(traffic_image());
      end
    end
    burst(span);
    env.note($sformatf("%0d injections changed their word, %0d flipped only unstored bits", changed, silent));
    if (changed == 0) env.err("no injection changed its word");
    targeted_flips();
  endtask

  // Active setting that the probes of targeted_flips see, and the flip that changes it
  task target(int n, output int a, output bit [31:0] data);
    bit [15:0] engines = env.active.word['h100 + (1 << CondCalLo) / 2][15:0];
    int e = 0;
    while (e < 15 && !engines[e]) e++;
    case (n % 5)
      0: begin
        a = 'h003;
        data = 32'd1 << CondCalLo;
      end
      1: begin
        a = 'h030 + e;
        data = env.c("ENGINE_INHIBIT") | 32'h0000_0002;
      end
      2: begin
        a = 'h040 + ChanExt / 32;
        data = 32'd1 << (ChanExt % 32);
      end
      3: begin
        a = 'h020 + int'(env.rng.below(Towers));
        data = 32'h0001_0000 | (32'd1 << env.rng.below(Pairs));
      end
      default: begin
        a = 'h000;
        data = 32'h0000_0100;
      end
    endcase
  endtask

  // Two-copy and full flips of the CAL_LO request bit, its engine, its line's mask, a tower word and the
  // window, each on quiet lines and followed by probes that the changed setting decides
  task targeted_flips();
    int copy_masks[5] = '{3, 5, 6, 0, 7};
    int rounds = arg("+TARGETED", 15);
    env.note($sformatf("%0d flips of settings that the probes see", rounds));
    for (int n = 0; n < rounds; n++) begin
      bit [31:0] data;
      bit [31:0] previous;
      int a;
      int copies = copy_masks[(n + n / 5) % 5];
      target(n, a, data);
      previous = vt_model_image_word(Active, a);
      wait_quiet();
      inject(Active, a, data, copies, 1);
      env.note($sformatf("active word 0x%03h, copies %0d: model word %h to %h", a, copies, previous,
                         vt_model_image_word(Active, a)));
      if (vt_model_image_word(Active, a) == previous) env.err($sformatf("the model kept word 0x%03h", a));
      repeat (2) begin
        env.wait_ticks(20);
        void'(env.probe_ext(0, env.tick + 20, 0));
        env.wait_ticks(env.active.read_window(AllTowers) + 120);
        void'(env.probe_tower(env.rng.below(Towers), env.tick + 20, 0));
        env.wait_ticks(env.active.read_window(AllTowers) + 120);
      end
      burst(600);
    end
  endtask

  // Commit or rollback whose switch falls near a one-copy injection into active or last-good. An accept's
  // window holds the switch, so it lands on d = A + L, and the injection is made on access tick d - offset.
  task switch_round(bit commit, int image, int offset);
    vt_image next;
    longint a, d, w;
    bit slverr;
    int e0;
    int word = pick_word(env.rng.below(Units));
    int copies = 1 << env.rng.below(3);
    string kind = switch_kind(commit);
    bit [31:0] v, count0, count1;

    quiet(env.active.window() + 60);
    env.epoch(e0);
    if (commit) begin
      next = env.active.copy();
      next.set_engine(15, env.rng.range(1, 9), env.rng.below(16), 0);
      prepare(next);
    end
    env.reg_wr("INJ_DATA", any_flip(word));
    env.reg_wr("INJ_CHECK", 0);
    env.reg_rd("CFG_UPSETS", count0);
    if (commit) begin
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

    w = d - offset;
    env.wr_at(w, env.c("INJ_CTRL"), control(image, word, copies, 1), slverr);
    if (slverr) env.err("injection start got pslverr");
    sample(image, word, copies);
    if (env.rng.chance(0.5)) read_flags_at(w + env.rng.range(8, 12));
    finish(w);
    env.wait_switch(e0);
    read_flags();

    // Read the word in every image. Unless the injection came after the switch, the copy may have won,
    // so the count may stay.
    for (int k = 0; k < 3; k++) env.rd(image_window(k) + 4 * word, v);
    add_upset(offset < 0);
    env.wait_ticks(8);
    check_count($sformatf("%s, %s word 0x%03h", kind, image_name(image), word));
    env.reg_rd("CFG_UPSETS", count1);
    copy_won += count1 == count0;
    for (int k = 0; k < 3; k++) follow(k, word);
    env.note($sformatf("%s with an injection into %s word 0x%03h, copies %0d, access %0d ticks from the decision tick: %0d counted",
                       kind, image_name(image), word, copies, -offset, count1 - count0));
    irq_clear();
  endtask

  // One-copy upset of a staging word that the arm walk reads first, then the arm k ticks after the poll
  // saw the injection done
  task staging_before_arm();
    int armed = 0;
    for (int k = 2; k <= 12; k++) begin
      vt_image next = env.active.copy();
      int word = k % 3;
      int copies = 1 << env.rng.below(3);
      longint access;
      bit [31:0] status;
      bit slverr;
      next.set_engine(15, env.rng.range(1, 9), env.rng.below(16), 0);
      env.stage(next);
      env.reg_wr("CFG_CRC", next.crc());
      env.reg_wr("INJ_DATA", any_flip(word));
      env.reg_wr("INJ_CHECK", 0);
      env.wr(env.c("INJ_CTRL"), control(Staging, word, copies, 1), slverr);
      access = env.tick;
      if (slverr) env.err("staging injection got pslverr");
      sample(Staging, word, copies);
      finish(access);
      env.wr_at(env.tick + k, env.c("CFG_CMD"), env.c("CMD_ARM"), slverr);
      add_upset(1);

      // Wait for the walk, then read what the arm found
      env.wait_ticks(2);
      do begin
        env.wait_ticks(16);
        env.read_status(status);
      end while ((status & (env.c("CFG_STATUS_ARMING") | env.c("CFG_STATUS_VERIFYING"))) != 0);
      if ((status & env.c("CFG_STATUS_ARMED")) != 0) begin
        armed++;
        env.reg_wr("CFG_CMD", env.c("CMD_DISARM"));
      end else env.err($sformatf("arm %0d ticks after a one-copy staging injection: status %h", k, status));
      env.wait_ticks(8);
      check_count($sformatf("arm %0d ticks after a staging injection", k));
      irq_clear();
    end
    env.note($sformatf("%0d arms after a one-copy staging injection matched", armed));
  endtask

  // One-copy injections into active and last-good, back to back until told to stop
  task injection_stream();
    stream_done = 0;
    while (!stream_stop) begin
      int image = Active + int'(env.rng.below(2));
      int a = pick_word(env.rng.below(Units));
      longint access;
      bit slverr;
      start(image, a, any_flip(a), 1 << env.rng.below(3), access, slverr);
      if (slverr) env.err($sformatf("streamed injection into %s word 0x%03h got pslverr", image_name(image), a));
      finish(access);
      add_upset(0);
      stream_count++;
      env.wait_ticks(env.rng.below(24));
    end
    stream_done = 1;
  endtask

  // Arm, retried while an injection refuses it, then commit
  task arm_and_commit(vt_image img);
    bit [31:0] status;
    int refused = 0;
    do begin
      env.arm(status, img.crc());
      if ((status & env.c("CFG_STATUS_ARMED")) != 0) break;
      if (env.status_field(status, "CFG_STATUS_ERROR") != 6) begin
        env.err($sformatf("arm during injections: status %h", status));
        return;
      end
      refused++;
    end while (refused < 50);
    if (refused == 50) env.err("every arm refused while injections ran");
    env.reg_wr("CFG_KEY", env.c("COMMIT_KEY"));
  endtask

  // Commits under light traffic while one-copy injections run
  task commits_under_injection();
    int commits = arg("+COMMITS", 4);
    fork
      env.traffic(1500.0, 64'h7FFF_FFFF_FFFF);
    join_none
    for (int i = 0; i < commits; i++) begin
      vt_image next = env.active.copy();
      int e0;
      next.set_engine(15, env.rng.range(1, 9), env.rng.below(16), 0);
      next.set_window(env.rng.range(64, 160));
      env.stage(next);
      env.epoch(e0);
      stream_stop = 0;
      stream_count = 0;
      fork
        injection_stream();
      join_none
      arm_and_commit(next);
      env.wait_switch(e0);
      env.take(next);
      env.wait_ticks(env.rng.range(0, 40));
      stream_stop = 1;
      while (!stream_done) @(env.tick_ev);
      env.note($sformatf("commit %0d to epoch %0d with %0d injections around it", i, env.epoch_seen, stream_count));
      env.wait_ticks(8);
      check_count($sformatf("commit %0d under injections", i));
      irq_clear();
    end
    disable fork;
  endtask

  task switch_meets();
    vt_image img = plain_image(100, 8'h04);
    env.configure(img);
    env.reg_wr("IRQ_ENABLE", env.c("IRQ_ALL") & ~(env.c("IRQ_STROBE") | env.c("IRQ_FLYWHEEL")));
    irq_clear();

    env.note("commits against one-copy injections from d - 8 to d + 3");
    for (int offset = -3; offset <= 8; offset++)
      for (int image = Active; image <= LastGood; image++) switch_round(1, image, offset);
    env.note("rollbacks against one-copy injections from d - 5 to d + 2");
    for (int offset = -2; offset <= 5; offset++) switch_round(0, Active + int'(env.rng.below(2)), offset);
    env.note($sformatf("the copy overwrote the injection in %0d rounds", copy_won));

    env.note("one-copy staging injections before an arm");
    staging_before_arm();
    env.note("commits under light traffic with injections running");
    commits_under_injection();
  endtask

  // The detector proposes one channel. An injection into the same staging mask word, made k ticks after
  // the run's enabling write, may fall between the proposal's read and its write. The sweep of k runs to
  // the bound of the run's last write. The flip leaves out the
  // channel's own bit, so the word must end as the proposal's bit over the vote.
  task proposal_round(int chan, bit [31:0] old, int k, int copies);
    int word = 'h040 + chan / 32;
    bit [31:0] channel_bit = 32'd1 << (chan % 32);
    bit [31:0] data = any_flip(word) & ~channel_bit;
    bit [31:0] want, v, proposals0, proposals;
    longint w, end_by;
    bit slverr;

    if (data == 0) data = one_bit(stored_bits(word) & ~channel_bit);
    want = ((copies == 1 || copies == 2 || copies == 4) ? old : old ^ data) | channel_bit;
    env.reg_wr("MON_CTRL", 0);
    env.wr(env.c("IMG_STAGING") + 4 * word, old, slverr);
    if (slverr) env.err("staging write of the mask word got pslverr");
    env.staged.word[word] = old;
    env.reg_wr("INJ_DATA", data);
    env.reg_wr("INJ_CHECK", 0);
    env.reg_rd("MON_PROPOSALS", proposals0);

    // Enable the detector on w, so the run starts on w + 1, and inject on w + k
    w = env.tick + 4;
    env.wr_at(w, env.c("MON_CTRL"), env.c("MON_DETECT_ENABLE"), slverr);
    env.wr_at(w + k, env.c("INJ_CTRL"), control(Staging, word, copies, 1), slverr);
    if (slverr) env.err("staging injection got pslverr");
    sample(Staging, word, copies);
    add_upset(1);
    finish(w + k);

    // Poll only local registers until the run must be over; an image read would delay it
    end_by = w + 1 + 8 + 6 + NumLines / 8 + 30;
    while (env.tick < end_by) env.reg_rd("MON_PROPOSALS", proposals);
    if (proposals != proposals0 + 1)
      env.err($sformatf("MON_PROPOSALS moved by %0d for one noisy channel", proposals - proposals0));
    env.rd(env.c("IMG_STAGING") + 4 * word, v);
    if (v != want)
      env.err($sformatf("mask word 0x%03h reads %h after a %0d-copy flip %h on w + %0d, expected %h", word, v,
                        $countones(copies), data, k, want));
    check_count($sformatf("proposal with an injection on w + %0d", k));
    follow(Staging, word);
  endtask

  task proposal();
    vt_image img = plain_image(64, 8'h00);
    int chan = int'(env.rng.below(NumLines));
    int word = 'h040 + chan / 32;
    int reach = 1 + 8 + 6 + (NumLines - 1) / 8 + 2;
    bit [31:0] old;
    bit slverr;
    longint base;

    // Request on nothing, so the noisy channel only counts
    img.set_menu(8'h00, 4'h0);
    img.word[word] = 32'(env.rng.next()) & stored_bits(word) & ~(32'd1 << (chan % 32));
    env.configure(img);
    old = img.word[word];
    env.reg_wr("IRQ_ENABLE", env.c("IRQ_UPSET"));
    irq_clear();

    // Pulse the channel eight times, further apart than any stretch, and close the interval
    base = env.tick + 20;
    for (int p = 0; p < 8; p++) env.pulse_at(chan, base + 40 * p, 2);
    env.pps_at(base + 380, 3);
    env.wait_tick(base + 420);
    for (int cls = 0; cls < 4; cls++) env.wr(env.c("MON_THRESHOLD") + 4 * cls, 3, slverr);
    env.note($sformatf("channel %0d noisy, mask word 0x%03h, injections 2 to %0d ticks after the enabling write",
                       chan, word, reach));

    // Sweep the injection over the run with one copy, then with two
    for (int pass = 0; pass < 2; pass++) begin
      for (int k = 2; k <= reach; k++) begin
        int copies = pass == 0 ? 1 << env.rng.below(3) : 7 & ~(1 << env.rng.below(3));
        proposal_round(chan, old, k, copies);
      end
      env.note($sformatf("%s sweep done", pass == 0 ? "one-copy" : "two-copy"));
    end
    env.reg_wr("MON_CTRL", 0);
    irq_clear();
  endtask

  // Injection start into an ECC word or a hole
  task start_refused(int image, int a, int copies, bit want_error, string what);
    bit [31:0] previous, v;
    bit slverr;
    previous = vt_model_image_word(image, a);
    env.reg_wr("INJ_DATA", 32'(env.rng.next()) | 32'd1);
    env.reg_wr("INJ_CHECK", 32'(env.rng.below(128)));
    env.wr(env.c("INJ_CTRL"), control(image, a, copies, 1), slverr);
    sample(image, a, copies);
    if (slverr != want_error)
      env.err($sformatf("%s: start into %s word 0x%03h with copies %0d, pslverr %b", what, image_name(image), a,
                        copies, slverr));
    env.reg_rd("INJ_CTRL", v);
    if (want_error && (v & env.c("INJ_CTRL_START")) != 0) env.err($sformatf("%s: INJ_CTRL reads %h", what, v));
    finish(env.tick);
    env.wait_ticks(8);
    env.rd(image_window(image) + 4 * a, v);
    if (vt_model_image_word(image, a) != previous) env.err($sformatf("%s: the model changed the word", what));
    check_count(what);
  endtask

  // Copy masks on ECC words and holes, mask 0 on ECC words, and the new registers
  task ecc_words();
    int hole[$] = '{'h00F, 'h016, 'h01F, 'h040 + MaskWords, 'h07F, 'h080 + DelayWords, 'h0FF,
                    'h180 + Towers * TileWords, 'h1FF};
    bit [31:0] v;
    bit slverr;
    if (Towers < 16) hole.push_back('h020 + Towers);
    env.configure(plain_image(100, 8'h04));
    env.reg_wr("IRQ_ENABLE", env.c("IRQ_UPSET"));
    irq_clear();

    // Read back the copy mask without a start
    for (int copies = 0; copies < 8; copies++) begin
      env.reg_wr("INJ_CTRL", control(Active, 'h030 + copies, copies, 0));
      env.reg_rd("INJ_CTRL", v);
      if (v != control(Active, 'h030 + copies, copies, 0)) env.err($sformatf("INJ_CTRL reads %h", v));
    end

    // Refuse a copy mask on table and map words
    env.note("copy masks on table and map words");
    for (int image = Staging; image <= LastGood; image++)
      for (int copies = 1; copies < 8; copies++) begin
        int table_word = 'h100 + int'(env.rng.below(128));
        int map_word = 'h180 + int'(env.rng.below(Towers * TileWords));
        start_refused(image, table_word, copies, 1, "table word");
        start_refused(image, map_word, copies, 1, "map word");
      end

    // Take mask 0 on ECC words as before: staging words flipped and flipped back, last-good with the scrubber off
    env.note("mask 0 on table and map words");
    env.reg_wr("SCRUB_CTRL", 0);
    for (int image = Staging; image <= LastGood; image += 2)
      for (int n = 0; n < 4; n++) begin
        int a = n % 2 == 0 ? 'h100 + int'(env.rng.below(128)) : 'h180 + int'(env.rng.below(Towers * TileWords));
        bit [31:0] data = 32'd1 << env.rng.below(32);
        bit [31:0] previous = vt_model_image_word(image, a);
        longint access;
        repeat (2) begin
          start(image, a, data, 0, access, slverr);
          if (slverr) env.err($sformatf("mask-0 injection into %s word 0x%03h got pslverr", image_name(image), a));
          finish(access);
          env.wait_ticks(4);
          env.rd(image_window(image) + 4 * a, v);
        end
        if (vt_model_image_word(image, a) != previous) env.err($sformatf("word 0x%03h not restored in the model", a));
      end
    env.reg_wr("SCRUB_CTRL", 1);
    check_count("mask 0 on ECC words");

    // Take a copy mask on holes without an error and without effect
    env.note("copy masks on holes");
    foreach (hole[i]) start_refused(int'(env.rng.below(3)), hole[i], 1 + int'(env.rng.below(7)), 0, "hole");

    // Count a plain word's upsets after all that
    for (int copies = 1; copies < 7; copies++) begin
      int a = pick_word(env.rng.below(Units));
      inject(int'(env.rng.below(3)), a, any_flip(a), copies, 1);
    end

    // Refuse writes to the upset registers
    env.wr(env.c("CFG_UPSET_FLAGS"), 32'hFFFF_FFFF, slverr);
    if (!slverr) env.err("write to CFG_UPSET_FLAGS without pslverr");
    env.wr(env.c("CFG_UPSETS"), 0, slverr);
    if (!slverr) env.err("write to CFG_UPSETS without pslverr");
    check_count("after the refused writes");
  endtask

  // Injection into staging word 0x001 on access tick x and an arm on x + k. CFG_CRC holds the CRC of
  // staging with the injection's vote, so an arm that is taken must find the word written.
  task arm_round(int k, int copies, ref int refused, ref int armed);
    vt_image next = env.active.copy();
    int word = 'h001;
    bit [31:0] data = any_flip(word);
    bit [31:0] first, status, irq;
    bit [31:0] started;
    bit slverr;
    longint x;
    string outcome;

    // Stage a fresh image and expect the word as the vote leaves it
    next.set_engine(15, env.rng.range(1, 9), env.rng.below(16), 0);
    env.stage(next);
    if ($countones(copies) != 1) next.word[word] ^= data & stored_bits(word);
    env.reg_wr("CFG_CRC", next.crc());
    env.reg_wr("INJ_DATA", data);
    env.reg_wr("INJ_CHECK", 0);

    // Inject on x and arm on x + k
    x = env.tick + 4;
    env.wr_at(x, env.c("INJ_CTRL"), control(Staging, word, copies, 1), slverr);
    if (slverr) env.err("staging injection got pslverr");
    sample(Staging, word, copies);
    env.wr_at(x + k, env.c("CFG_CMD"), env.c("CMD_ARM"), slverr);
    if (counts(word, data, copies)) add_upset(1);

    // Read CFG_STATUS with its setup on the command tick for even k, which still shows the status from
    // before the arm, and on the tick after for odd k, then poll until the walk is over
    if (k % 2 == 1) env.wait_ticks(1);
    env.read_status(first);
    do begin
      env.wait_ticks(16);
      env.read_status(status);
    end while ((status & (env.c("CFG_STATUS_ARMING") | env.c("CFG_STATUS_VERIFYING"))) != 0);
    env.reg_rd("IRQ_STATUS", irq);
    if ((status & env.c("CFG_STATUS_ARMED")) != 0 && (irq & env.c("IRQ_ARM_DONE")) != 0) begin
      armed++;
      outcome = "armed";
      env.reg_wr("CFG_CMD", env.c("CMD_DISARM"));
    end else if (env.status_field(status, "CFG_STATUS_ERROR") == env.c("ERR_BUSY") &&
                 (irq & env.c("IRQ_CMD_ERR")) != 0) begin
      refused++;
      outcome = "refused as busy";
    end else begin
      outcome = "neither armed nor refused";
      env.err($sformatf("arm on x + %0d after a staging injection, copies %0d: status %h, IRQ_STATUS %h", k, copies,
                        status, irq));
    end
    env.note($sformatf("arm on x + %0d, copies %0d: %s", k, copies, outcome));

    // Check the first read against the outcome
    started = env.c("CFG_STATUS_ARMING") | env.c("CFG_STATUS_LOCKED");
    if (k % 2 == 0 && (first & started) != 0)
      env.err($sformatf("arm on x + %0d: CFG_STATUS %h on the command tick", k, first));
    if (k % 2 == 1 && outcome == "armed" && (first & started) != started)
      env.err($sformatf("arm on x + %0d: CFG_STATUS %h on the tick after the command tick", k, first));
    if (k % 2 == 1 && outcome == "refused as busy" && env.status_field(first, "CFG_STATUS_ERROR") != env.c("ERR_BUSY"))
      env.err($sformatf("arm on x + %0d: CFG_STATUS %h on the tick after the command tick", k, first));
    follow(Staging, word);
    env.wait_ticks(8);
    check_count($sformatf("arm on x + %0d after a staging injection", k));
    irq_clear();
  endtask

  // Arms from the first tick after the injection's access that the bus allows to past its write on x + 6,
  // once with the word's vote flipped and once with one copy
  task inject_arm();
    int refused = 0;
    int armed = 0;
    env.configure(plain_image(100, 8'h04));
    env.reg_wr("IRQ_ENABLE", env.c("IRQ_ALL") & ~(env.c("IRQ_STROBE") | env.c("IRQ_FLYWHEEL")));
    irq_clear();
    for (int pass = 0; pass < 2; pass++) begin
      int flips[5] = '{0, 3, 5, 6, 7};
      env.note($sformatf("%s injections into staging, arms 2 to 10 ticks after", pass == 0 ? "vote" : "one-copy"));
      for (int k = 2; k <= 10; k++) begin
        int copies = pass == 0 ? flips[env.rng.below(5)] : 1 << env.rng.below(3);
        arm_round(k, copies, refused, armed);
      end
    end
    env.note($sformatf("%0d arms refused as busy, %0d armed", refused, armed));
    if (refused == 0 || armed == 0) env.err("the arms did not straddle the end of the injection");
  endtask
endclass
