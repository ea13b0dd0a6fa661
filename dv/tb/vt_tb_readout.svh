// Partial readout tests

// Partial readout, one scenario per test name
class vt_readout_test extends vt_filter_test;
  // image of every epoch
  vt_image by_epoch[int];

  // compared messages and records, in arrival order
  item_t messages[$];
  item_t records[$];

  // ticks on which the message stream stalled between two beats of one message
  int mid_stalls;

  // start of the open phase
  int unsigned phase_interval;
  int phase_messages;
  int phase_records;

  function new(vt_env env, string name);
    super.new(env, name);
  endfunction

  task run();
    by_epoch[0] = env.active.copy();
    fork
      watch();
    join_none

    // Run the scenario in a process of its own, so its disable fork leaves the watcher running
    fork
      case (name)
        "readout_scopes": scopes();
        "readout_settle": settle_scopes();
        "readout_step": step();
        "readout_edge": window_edges();
        "readout_commit": commits();
        "readout_backpressure": backpressure();
        "readout_random": random_traffic();
        default: env.err({"no readout test named ", name});
      endcase
    join
    env.drain();
  endtask

  // Message and record fields, a record taken in the layout of its message
  function item_t as_message(item_t r);
    item_t m = '0;
    m[0+:64] = r[64+:64];
    m[64+:64] = r[0+:64];
    m[128+:64] = r[RecTowersBit+:64];
    return m;
  endfunction

  function longint tick_of(item_t m);
    return longint'(m[64+:64]);
  endfunction

  function int epoch_of(item_t m);
    return int'(m[32+:16]);
  endfunction

  function int engine_of(item_t m);
    return int'(m[48+:4]);
  endfunction

  function bit [15:0] read_of(item_t m);
    return m[MsgTowersBit+:16];
  endfunction

  function int length_of(item_t m);
    return int'(m[MsgWindowBit+:16]);
  endfunction

  function int class_of(item_t m);
    return int'(m[MsgClassBit+:2]);
  endfunction

  function bit [15:0] vector_of(item_t r);
    return r[128+:16];
  endfunction

  function vt_image image_of(item_t m);
    if (!by_epoch.exists(epoch_of(m))) begin
      env.err($sformatf("accept on tick %0d carries epoch %0d, which the test never committed", tick_of(m),
                        epoch_of(m)));
      return env.active;
    end
    return by_epoch[epoch_of(m)];
  endfunction

  function int scope_of(item_t m);
    return image_of(m).scope(engine_of(m));
  endfunction

  // Set of the record's request holds a tower that did not trigger on its aligned tick
  function bit widened(item_t r);
    int towers_on = $countones(vector_of(r));
    int cls = class_of(as_message(r));
    return (cls == 1 && towers_on == 0) || (cls >= 2 && towers_on < 2);
  endfunction

  // Keep every message and record that the env has compared
  task watch();
    longint messages_seen = env.acc.items;
    longint records_seen = env.rec.items;
    forever begin
      @(env.tick_ev);
      if (env.acc.items != messages_seen) begin
        if (env.acc.items != messages_seen + 1) env.err("more than one accept message on one tick");
        messages.push_back(env.last_msg);
        messages_seen = env.acc.items;
      end
      if (env.rec.items != records_seen) begin
        if (env.rec.items != records_seen + 1) env.err("more than one record on one tick");
        records.push_back(env.last_rec);
        records_seen = env.rec.items;
      end
      if (env.acc.stalled && env.acc.beats.size() != 0) mid_stalls++;
    end
  endtask

  // Commit and keep the image of the new epoch
  task use_image(vt_image img);
    env.configure(img);
    by_epoch[env.epoch_seen] = env.active.copy();
  endtask

  task open_phase();
    strobe();
    phase_interval = env.snap_count + 1;
    phase_messages = messages.size();
    phase_records = records.size();
  endtask

  // Let the phase's windows and records finish, and read its last interval
  task close_phase();
    env.drain();
    strobe();
  endtask

  // Sum of one snapshot word over the intervals from `first` to the last one read
  function int unsigned interval_sum(int unsigned first, string word);
    int unsigned sum = 0;
    int index = env.c(word) / 4;
    for (int n = int'(first); n <= int'(env.snap_count); n++)
      if (interval_set.exists(n)) sum += interval_set[n][index];
      else env.err($sformatf("snapshot interval %0d never read", n));
    return sum;
  endfunction

  function int unsigned phase_sum(string word);
    return interval_sum(phase_interval, word);
  endfunction

  // Readout image of plain engine 0 on every table entry, spare lines enabled
  function vt_image readout_image(int window, bit [7:0] request_mask, int scope, int step, bit [15:0] enables,
                                  int settle);
    vt_image img = plain_image(window, request_mask);
    img.set_menu(request_mask, 4'hF);
    img.set_scope(0, scope);
    img.set_tower_step(step);
    img.set_tower_enable(enables);
    img.set_filter(0, settle);
    return img;
  endfunction

  // Engines 0 to 3 on the four scopes in a random order, and every table entry sent to one of them
  function void route_random(vt_image img);
    int turn = env.rng.below(4);
    for (int e = 0; e < 4; e++) img.set_scope(e, (e + turn) % 4);
    for (int w = 0; w < 256; w++) img.set_entry(w, 16'(1 << env.rng.below(4)));
  endfunction

  // Longest window the image can give
  function int longest_window(vt_image img);
    int l = img.window() + Towers * img.tower_step();
    return l > 65535 ? 65535 : l;
  endfunction

  function bit [15:0] random_enables(int disabled);
    bit [15:0] en = AllTowers;
    repeat (disabled) en[env.rng.below(Towers)] = 1'b0;
    return en;
  endfunction

  // Grid position: 0 middle, 1 edge, 2 corner
  function int grid_kind(int t);
    int col = tower_column(t);
    int row = tower_row(t);
    return int'(col == 0 || col == GridColumns - 1) + int'(row == 0 || row == GridRows - 1);
  endfunction

  function int tower_of_kind(int kind);
    int t;
    if (SmallBuild) kind = 2;
    do t = int'(env.rng.below(Towers)); while (grid_kind(t) != kind);
    return t;
  endfunction

  // Random first pair that still leaves a run of three pairs
  function int first_pair();
    return int'(env.rng.below(Pairs - 2));
  endfunction

  // Track across neighbouring towers from tower t. Each tower starts `step` pairs lower and rises
  // up to `spread` ticks after the one before.
  function void slanted_track(int t, int step, int spread, longint at);
    int col = tower_column(t);
    int row = tower_row(t);
    int dc, dr;
    int first = 0;
    longint rise = at;
    do begin
      dc = env.rng.range(-1, 1);
      dr = env.rng.range(-1, 1);
    end while ((dc == 0 && dr == 0) || env.grid_tower(col + dc, row + dr) < 0);
    while (env.grid_tower(col, row) >= 0 && first <= Pairs - 3) begin
      track(env.grid_tower(col, row), first, rise);
      col += dc;
      row += dr;
      first += step;
      rise += env.rng.range(spread > 0 ? 1 : 0, spread);
    end
  endfunction

  // One request of the given kind on aligned tick `at`: 0 towers on random ticks, 1 slanted track,
  // 2 no tower, 3 CAL_LO and a later tower, 4 lone tower by grid position, 5 disabled tower
  function void readout_event(int kind, longint at);
    int span = env.active.settle();
    bit [15:0] enables = env.active.tower_enable();
    int t;
    case (kind)
      0: begin
        pick_towers(env.rng.range(1, Towers < 4 ? Towers : 4));
        foreach (towers[i]) track(towers[i], first_pair(), at + (i == 0 ? 0 : env.rng.below(span + 3)));
      end
      1: slanted_track(env.rng.below(Towers), env.rng.range(1, 3), span / 2 + 1, at);
      2: env.pulse_at(ChanExt + (env.rng.chance(0.5) ? 0 : env.rng.range(4, 7)), at, env.rng.range(2, 4));
      3: begin
        env.pulse_at(ChanExt + 0, at, env.rng.range(2, 4));
        track(env.rng.below(Towers), first_pair(), at + (span == 0 ? 0 : env.rng.range(1, span)));
      end
      4: begin
        count++;
        track(tower_of_kind(2 - count % 3), first_pair(), at);
      end
      default: begin
        do t = int'(env.rng.below(Towers)); while (enables[t] && enables != AllTowers);
        track(t, first_pair(), at);
        if (env.rng.chance(0.5)) track(tower_next_to(t), first_pair(), at + env.rng.below(2));
      end
    endcase
  endfunction

  function int tower_next_to(int t);
    int col = tower_column(t);
    int row = tower_row(t);
    int n;
    do n = env.grid_tower(col + env.rng.range(-1, 1), row + env.rng.range(-1, 1)); while (n < 0 || n == t);
    return n;
  endfunction

  // Events of every kind in turn, each after the last window has closed
  task readout_events(int events);
    int gap = longest_window(env.active) + env.active.settle() + 60;
    longint t = env.tick + 40;
    for (int i = 0; i < events; i++) begin
      env.wait_tick(t - 10);
      readout_event(i % 6, t);
      t += gap + env.rng.below(40);
    end
    env.wait_tick(t);
  endtask

  // Every scope with random tower vectors and settle spans, then scope 0 with every tower disabled
  task scopes();
    int events = arg("+EVENTS", 15);
    int accepts[4] = '{0, 0, 0, 0};
    int empty[4] = '{0, 0, 0, 0};
    int wide[4] = '{0, 0, 0, 0};
    int disabled[4] = '{0, 0, 0, 0};
    int lone[3] = '{0, 0, 0};
    int none_enabled = 0;

    for (int scope = 0; scope < 4; scope++)
      for (int i = 0; i < 2; i++) begin
        int span = i == 0 ? env.rng.range(4, 15) : env.rng.below(16);
        vt_image img = readout_image(env.rng.range(64, 120), 8'h85, scope, env.rng.below(7),
                                     random_enables(env.rng.range(1, 2)), span);
        use_image(img);
        env.note($sformatf("scope %0d, image %0d: C %0d, Lt %0d, enables %h", scope, i, span, img.tower_step(),
                           img.tower_enable()));
        readout_events(events);
      end
    use_image(readout_image(env.rng.range(64, 120), 8'h85, 0, env.rng.range(1, 6), 16'h0, env.rng.below(16)));
    env.note("scope 0 with every tower disabled");
    readout_events(events / 2);
    env.drain();

    // Count the planned cases from the records
    foreach (records[i]) begin
      item_t m = as_message(records[i]);
      bit [15:0] vector = vector_of(records[i]);
      int scope = scope_of(m);
      bit [15:0] enables = image_of(m).tower_enable();
      accepts[scope]++;
      if (class_of(m) == 0) empty[scope]++;
      if (widened(records[i])) wide[scope]++;
      if ((vector & ~enables) != 0) disabled[scope]++;
      if (scope == 2 && class_of(m) == 1 && $countones(vector) == 1) lone[grid_kind($clog2(vector))]++;
      if (enables == 0) none_enabled++;
    end
    for (int s = 0; s < 4; s++)
      env.note($sformatf("scope %0d: %0d accepts, %0d with no tower in the set, %0d with a set wider than the aligned tick, %0d with a disabled tower triggering",
                         s, accepts[s], empty[s], wide[s], disabled[s]));
    env.note($sformatf("scope 2 lone towers: %0d in the middle, %0d on an edge, %0d in a corner", lone[0], lone[1],
                       lone[2]));
    env.note($sformatf("%0d accepts with every tower disabled", none_enabled));
    for (int s = 0; s < 4; s++) begin
      if (accepts[s] == 0) env.err($sformatf("no accept under scope %0d", s));
      if (empty[s] == 0) env.err($sformatf("no accept without a tower under scope %0d", s));
      if (s < 3 && disabled[s] == 0) env.err($sformatf("no accept with a disabled tower triggering under scope %0d", s));
    end
    for (int s = 1; s <= 2; s++)
      if (wide[s] == 0) env.err($sformatf("no set wider than its aligned tick under scope %0d", s));
    if (lone[2] == 0 || (!SmallBuild && (lone[0] == 0 || lone[1] == 0)))
      env.err("scope 2 missed a lone tower in the middle, on an edge or in a corner");
    if (none_enabled == 0) env.err("no accept with every tower disabled");
  endtask

  // Two towers of one track `delta` ticks apart, the later one `dl` pairs lower
  function void pair_track(int delta, int dl, bit side_by_side, longint at);
    if (side_by_side) pick_neighbours();
    else pick_towers(2);
    track(towers[0], 0, at);
    track(towers[1], dl, at + delta);
  endfunction

  // Towers of one track rising 0 to C ticks apart and just past the span, under scopes 1 and 2
  task settle_scopes();
    int spans[4] = '{0, 1, 3, 15};
    foreach (spans[i])
      for (int scope = 1; scope <= 2; scope++) begin
        int c = spans[i];
        bit remove_single = (i + scope) % 2 == 1;
        int deltas[$] = '{0, 1};
        int split = 0;
        int wide = 0;
        int classes[4] = '{0, 0, 0, 0};
        int unsigned lost, removed;
        vt_image img = readout_image(100, 8'h01, scope, env.rng.range(0, 8), AllTowers, c);
        longint t;
        for (int k = 0; k < DistClasses; k++) img.set_limits(k, 1, 2);
        img.set_filter_mask(0, remove_single ? 4'b0010 : 4'b0000);
        if (c > 1) deltas.push_back(c);
        deltas.push_back(c + 1);
        use_image(img);
        env.note($sformatf("C %0d, scope %0d, engine 0 filter mask %b, Lt %0d", c, scope, img.filter_mask(0),
                           img.tower_step()));
        open_phase();
        t = env.tick + 40;

        // Send two towers with aligned and crossed first pairs
        foreach (deltas[j])
          for (int dl = 2; dl <= 4; dl += 2) begin
            env.wait_tick(t - 10);
            pair_track(deltas[j], dl, dl == 2, t);
            if (deltas[j] > c) split++;
            t += longest_window(img) + deltas[j] + 80;
          end

        // Send three towers rising across the span
        env.wait_tick(t - 10);
        slanted_track(tower_of_kind(2), 1, c / 2, t);
        t += longest_window(img) + c + 80;

        // Send a late tower that reports pair 4 on its first tick and pair 1 a tick later
        env.wait_tick(t - 10);
        pick_towers(2);
        track(towers[0], 0, t);
        track(towers[1], 4, t + 1);
        for (int p = 1; p < 4; p++)
          for (int q = 0; q < 2; q++) env.pulse_at(trk_chan(towers[1], p, q), t + 2, 3);
        split += c == 0;
        close_phase();

        // Check that the split and widened sets came up
        for (int r = phase_records; r < records.size(); r++) begin
          classes[class_of(as_message(records[r]))]++;
          if (widened(records[r])) wide++;
        end
        lost = phase_sum("SNAP_LOST_WINDOW");
        removed = phase_sum("SNAP_FILTERED");
        env.note($sformatf("C %0d, scope %0d: %0d records (classes %0d %0d %0d %0d), %0d wider than the aligned tick, %0d lost in the window, %0d removed",
                           c, scope, records.size() - phase_records, classes[0], classes[1], classes[2], classes[3],
                           wide, lost, removed));
        if (c > 0 && wide == 0) env.err($sformatf("C %0d, scope %0d: no set wider than its aligned tick", c, scope));
        if (lost + removed < split)
          env.err($sformatf("C %0d, scope %0d: %0d towers rose past the span, but only %0d requests were lost or removed",
                            c, scope, split, lost + removed));
      end
  endtask

  // Random traffic over a span with every scope routed, then the phase's window lengths
  task step_phase(string what, vt_image img, real mean_gap, int span, output int longer, output int counts);
    bit seen[int];
    use_image(img);
    env.note($sformatf("%s: L %0d, Lt %0d, longest window %0d", what, img.window(), img.tower_step(),
                       longest_window(img)));
    open_phase();
    env.traffic(mean_gap, env.tick + span);
    close_phase();
    longer = 0;
    for (int i = phase_messages; i < messages.size(); i++) begin
      seen[$countones(read_of(messages[i]))] = 1;
      if (length_of(messages[i]) > img.window()) longer++;
    end
    counts = seen.num();
    env.note($sformatf("%s: %0d accepts, %0d tower counts, %0d windows longer than L, %0d lost in a window", what,
                       messages.size() - phase_messages, counts, longer, phase_sum("SNAP_LOST_WINDOW")));
    if (phase_sum("SNAP_LOST_WINDOW") == 0) env.err($sformatf("%s: no request arrived inside a window", what));
  endtask

  // Lt of 0, a typical Lt, an Lt with a large L that saturates the window length, and an L
  // below the minimum
  task step();
    vt_image img;
    int longer, counts;
    int saturated = 0;
    longint a, stop;

    // Run traffic with Lt 0
    img = readout_image(env.rng.range(100, 300), 8'hFF, 0, 0, random_enables(1), env.rng.below(16));
    route_random(img);
    step_phase("Lt 0", img, 60.0, arg("+SPAN", 6000), longer, counts);
    if (counts < 2) env.err("Lt 0: fewer than two tower counts read");

    // Run traffic with a typical Lt
    img = readout_image(env.rng.range(64, 200), 8'hFF, 0, env.rng.range(16, 64), random_enables(1),
                        env.rng.below(16));
    route_random(img);
    step_phase("typical Lt", img, 200.0, arg("+SPAN", 12000), longer, counts);
    if (longer == 0 || counts < 3) env.err("typical Lt: too few windows longer than L or tower counts");

    // Open a saturated window with CAL_LO on scope 0
    img = readout_image(env.rng.range(56000, 65000), 8'h85, 0, env.rng.range(3000, 4095), AllTowers,
                        env.rng.below(16));
    use_image(img);
    env.note($sformatf("saturating: L %0d, Lt %0d", img.window(), img.tower_step()));
    open_phase();
    a = env.probe_ext(0, env.tick + 20, 0);

    // Send requests throughout the window, none with an accept tick past it
    stop = a + 65535 - 100;
    forever begin
      longint at = env.tick + env.rng.range(1000, 4000);
      if (at + 60 > stop) break;
      env.wait_tick(at - 10);
      env.random_event(at);
      if (env.rng.chance(0.2)) strobe();
    end
    close_phase();
    foreach (messages[i])
      if (i >= phase_messages && length_of(messages[i]) == 65535) saturated++;
    env.note($sformatf("saturating: %0d windows of 65535 ticks, %0d requests lost in them", saturated,
                       phase_sum("SNAP_LOST_WINDOW")));
    if (saturated == 0) env.err("no window saturated at 65535 ticks");
    if (phase_sum("SNAP_LOST_WINDOW") < 5) env.err("too few requests arrived inside the saturated window");

    // Run traffic with L below the minimum of 64, which the towers' increments add to
    img = readout_image(env.rng.range(0, 63), 8'hFF, 0, env.rng.range(1, 16), random_enables(1),
                        env.rng.below(16));
    route_random(img);
    step_phase("L below 64", img, 100.0, arg("+SPAN", 6000), longer, counts);
    if (longer == 0) env.err("L below 64: no accept");
  endtask

  // Wait for the next accept message; returns its index, or -1
  task next_message(longint limit, output int index);
    int known = messages.size();
    while (messages.size() == known && env.tick < limit) @(env.tick_ev);
    index = messages.size() > known ? known : -1;
  endtask

  function bit accepted_on(longint a);
    foreach (messages[i]) if (tick_of(messages[i]) == a) return 1;
    return 0;
  endfunction

  function string fate(bit accepted);
    if (accepted) return "accepted";
    return "lost";
  endfunction

  // Requests whose accept ticks are the last tick of a window and the tick after it, for several n
  task window_edges();
    int edge_scopes[6] = '{3, 0, 0, 0, 1, 2};
    int enabled[6] = '{Towers, 1, Towers / 2, Towers, Towers, Towers};
    bit seen[int];
    int lost_cases = 0;
    int accepted_cases = 0;

    foreach (edge_scopes[k]) begin
      vt_image img;
      bit [15:0] enables = 0;
      pick_towers(enabled[k]);
      foreach (towers[i]) enables[towers[i]] = 1'b1;
      img = readout_image(env.rng.range(64, 120), 8'h0D, edge_scopes[k], env.rng.range(8, 40), enables, 0);
      use_image(img);
      open_phase();

      // Aim a request at A + L(A) - 1, then one at A + L(A)
      for (int offset = -1; offset <= 0; offset++) begin
        longint at = env.tick + 30;
        longint a, last;
        int index, length, n;
        env.wait_tick(at - 10);
        case (edge_scopes[k])
          1: begin
            pick_towers(3);
            foreach (towers[i]) track(towers[i], first_pair(), at);
          end
          2: track(tower_of_kind(2), first_pair(), at);
          default: void'(env.probe_ext(0, at, 0));
        endcase
        next_message(at + 100, index);
        if (index < 0) begin
          env.err($sformatf("scope %0d: no accept opened the window", edge_scopes[k]));
          continue;
        end
        a = tick_of(messages[index]);
        length = length_of(messages[index]);
        n = $countones(read_of(messages[index]));
        seen[n] = 1;
        last = env.probe_ext(1, a + length + offset - 40, 0);
        env.wait_tick(a + 2 * length + 60);
        env.note($sformatf("scope %0d, %0d towers read, L(A) %0d: request on A + %0d %s", edge_scopes[k], n, length,
                           length + offset, fate(accepted_on(last))));
        if (offset < 0 && !accepted_on(last)) lost_cases++;
        if (offset == 0 && accepted_on(last)) accepted_cases++;
      end
      close_phase();
      if (phase_sum("SNAP_LOST_WINDOW") != 1)
        env.err($sformatf("scope %0d: %0d requests lost in a window, planned 1", edge_scopes[k],
                          phase_sum("SNAP_LOST_WINDOW")));
    end
    env.note($sformatf("%0d lost on the last window tick, %0d accepted on the tick after, %0d tower counts",
                       lost_cases, accepted_cases, seen.num()));
    if (lost_cases != 6 || accepted_cases != 6 || seen.num() < 4)
      env.err("a planned window edge or tower count did not come up");
  endtask

  // Random change of every engine's scope, the enables and Lt
  function vt_image changed(vt_image img);
    vt_image next = img.copy();
    bit [15:0] enables = img.tower_enable();
    int new_step;
    for (int e = 0; e < 4; e++) next.set_scope(e, (img.scope(e) + env.rng.range(1, 3)) % 4);
    repeat (env.rng.range(1, 3)) enables[env.rng.below(Towers)] ^= 1'b1;
    next.set_tower_enable(enables);
    do new_step = env.rng.below(40); while (new_step == img.tower_step());
    next.set_tower_step(new_step);
    return next;
  endfunction

  // Commits that change the scopes, the enables and Lt with requests in flight and, in every other
  // round, a window open on the commit tick
  task commits();
    int rounds = arg("+ROUNDS", 6);
    vt_image img = readout_image(env.rng.range(80, 160), 8'h85, 0, env.rng.range(1, 30), random_enables(1),
                                 env.rng.range(2, 8));
    int open_rounds = 0;
    int flight_rounds = 0;
    route_random(img);
    use_image(img);

    for (int r = 0; r < rounds; r++) begin
      vt_image next = changed(env.active);
      int old_epoch, new_epoch;
      int open_at = 0;
      int in_flight = 0;
      int after = 0;
      longint w, t, stop;
      prepare(next);
      old_epoch = epoch_before;
      quiet(longest_window(env.active) + 80);
      w = env.tick + 100;
      fork
        commit_at(next, w);
      join_none

      // Open a window before the commit tick, or send requests just in flight at it
      t = (r % 2 == 0) ? w - 40 - env.rng.range(5, 40) : w - 38;
      stop = w + longest_window(env.active) + 100;
      while (t < stop) begin
        env.wait_tick(t - 10);
        if (r % 2 == 0 && t < w - 40) void'(env.probe_ext(0, t, 0));
        else readout_event(env.rng.below(6), t);
        t += env.rng.range(15, 60);
      end
      wait fork;
      settle();
      new_epoch = env.epoch_seen;
      by_epoch[new_epoch] = next.copy();

      // Send requests under the new image
      readout_events(4);
      env.drain();

      // Check the accepts on both sides of the switch
      foreach (messages[i]) begin
        longint a = tick_of(messages[i]);
        if (epoch_of(messages[i]) == old_epoch && a <= w && a + length_of(messages[i]) - 1 > w) open_at++;
        if (epoch_of(messages[i]) == old_epoch && a > w) in_flight++;
        if (epoch_of(messages[i]) == new_epoch) after++;
      end
      env.note($sformatf("commit %0d to epoch %0d: %0d windows open on the commit tick, %0d accepts of epoch %0d after it, %0d of epoch %0d",
                         r, new_epoch, open_at, in_flight, old_epoch, after, new_epoch));
      if (r % 2 == 0 && open_at == 0) env.err($sformatf("commit %0d: no window open on the commit tick", r));
      if (r % 2 == 1 && in_flight == 0) env.err($sformatf("commit %0d: no request in flight accepted under the old image", r));
      if (after == 0) env.err($sformatf("commit %0d: no accept under the new image", r));
      open_rounds += open_at != 0;
      flight_rounds += in_flight != 0;
    end
    env.note($sformatf("%0d commits, %0d with a window open, %0d with old-image accepts after the commit tick",
                       rounds, open_rounds, flight_rounds));
  endtask

  // Long spells of acc_tready low with snapshots inside them
  task backpressure();
    int spells = arg("+SPELLS", 5);
    vt_image img = readout_image(64, 8'hFF, 0, env.rng.range(0, 3), random_enables(1), env.rng.below(16));
    int full_spells = 0;
    route_random(img);
    use_image(img);
    env.rec.ready_prob = 0.9;
    fork
      env.traffic(100.0, 64'h7FFF_FFFF_FFFF);
    join_none

    for (int s = 0; s < spells; s++) begin
      longint stop = env.tick + env.rng.range(2000, 4000);
      int unsigned first;
      int unsigned dead, lost;
      real ready = 0.3 + 0.35 * real'(env.rng.below(3));

      // Stall the message stream, with strobes at its start and inside it
      env.acc.hold_off = 1;
      strobe();
      first = env.snap_count + 1;
      while (env.tick < stop) begin
        env.wait_ticks(env.rng.range(500, 1200));
        strobe();
      end
      env.acc.hold_off = 0;
      dead = interval_sum(first, "SNAP_DEAD_FIFO");
      lost = interval_sum(first, "SNAP_LOST_FIFO");
      full_spells += dead != 0;

      // Release at a random ready rate
      env.acc.ready_prob = ready;
      env.wait_ticks(env.rng.range(800, 1600));
      strobe();
      env.note($sformatf("spell %0d: %0d Fifo ticks and %0d requests lost to the Fifo while stalled, then ready on %0.0f%% of ticks",
                         s, dead, lost, 100.0 * ready));
    end
    disable fork;
    env.drain();
    strobe();
    env.note($sformatf("%0d of %0d spells filled the message queue, %0d ticks stalled inside a message, %0d Fifo ticks and %0d Fifo losses in all",
                       full_spells, spells, mid_stalls, interval_sum(1, "SNAP_DEAD_FIFO"),
                       interval_sum(1, "SNAP_LOST_FIFO")));
    if (full_spells != spells) env.err("a stalled spell never filled the message queue");
    if (mid_stalls == 0) env.err("the message stream never stalled inside a message");
    if (interval_sum(1, "SNAP_LOST_FIFO") == 0) env.err("no request lost to the Fifo class");
  endtask

  // Random readout settings under traffic of every generator, with a commit per image
  task random_traffic();
    int images = arg("+IMAGES", SmallBuild ? 6 : 5);
    int span = arg("+SPAN", SmallBuild ? 12000 : 9000);
    int accepts[4] = '{0, 0, 0, 0};
    int empty = 0;
    int longer = 0;
    bit seen[int];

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

    for (int i = 0; i < images; i++) begin
      vt_image img = new();
      img.randomize_legal(env.rng, 64, 200, 0.1, 0.0);
      img.randomize_filter(env.rng);
      img.randomize_readout(env.rng);
      img.set_menu(img.word['h003][7:0] | 8'h01, img.word['h003][11:8]);
      use_image(img);
      env.note($sformatf("image %0d: L %0d, Lt %0d, enables %h, C %0d, scopes of engines 0 to 3: %0d %0d %0d %0d", i,
                         img.window(), img.tower_step(), img.tower_enable(), img.settle(), img.scope(0), img.scope(1),
                         img.scope(2), img.scope(3)));
      env.wait_ticks(span);
      strobe();
    end
    disable fork;
    env.drain();
    strobe();

    // Count the cases from the messages
    foreach (messages[i]) begin
      bit [15:0] read = read_of(messages[i]);
      accepts[scope_of(messages[i])]++;
      if (read == 0) empty++;
      if (length_of(messages[i]) > image_of(messages[i]).window()) longer++;
      seen[$countones(read)] = 1;
    end
    env.note($sformatf("%0d events, accepts by scope %0d %0d %0d %0d, %0d reading no tower, %0d windows longer than L, %0d tower counts",
                       env.events, accepts[0], accepts[1], accepts[2], accepts[3], empty, longer, seen.num()));
    for (int s = 0; s < 4; s++)
      if (accepts[s] == 0) env.err($sformatf("no accept under scope %0d", s));
    if (empty == 0 || longer == 0 || seen.num() < 3)
      env.err("too few accepts reading no tower, windows longer than L or tower counts");
  endtask
endclass
