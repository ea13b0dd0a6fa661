// Time codes of the SpaceWire port: drive, reference and checks

  localparam int unsigned TimeCodeMask = 63;
  localparam longint NeverTick = 64'sh7fff_ffff_ffff_ffff;

  // A code that the port's time master queued, as the specification has it wait
  typedef struct {
    spw_time_t value;
    longint    strobe;
    longint    closed;
    bit        replaced;
    bit        sent;
    longint    sent_tick;
    bit        cut;
  } tc_wait_t;

  // vt_time and vt_regs as seen by the port
  bit pps_at[longint];
  spw_time_t write_at[longint];
  longint unsigned period_at[longint];
  bit tc_master = 1'b0;
  longint unsigned fly_period_value = 64'd480000480;
  longint last_strobe = 0;
  longint unsigned noise_state = 64'd1;

  task automatic drive_time(longint t);
    bit pps;
    bit fly;
    longint period;
    if (period_at.exists(t)) begin
      fly_period_value = period_at[t];
      period_at.delete(t);
    end
    period = longint'(fly_period);
    if (period < 2) period = 2;
    pps = pps_at.exists(t);
    if (pps) pps_at.delete(t);
    fly = t - last_strobe >= period;
    if (pps || fly) last_strobe = t;
    time_count <= time_t'(t);
    strobe <= pps || fly;
    flywheel <= fly && !pps;
    fly_period <= DataWidth'(fly_period_value);
    tc_cfg.master <= tc_master;
    tc_cfg.tx_write <= write_at.exists(t);

    // Drive noise on the value of ticks without a write
    if (write_at.exists(t)) begin
      tc_cfg.tx_value <= write_at[t];
      write_at.delete(t);
    end else begin
      noise_state = noise_state * 64'd6364136223846793005 + 64'd1442695040888963407;
      tc_cfg.tx_value <= spw_time_t'(noise_state >> 58);
    end
  endtask

  task automatic time_reset();
    last_strobe = 0;
    pps_at.delete();
    write_at.delete();
    period_at.delete();
  endtask

  // Reference of the receive side
  int unsigned rx_next = 0;
  int unsigned rx_pending[$];
  spw_time_t ref_rx_time = '0;
  spw_code_t ref_last_code = '0;
  time_t ref_capture_time = '0;
  spw_code_t ref_capture_code = '0;
  longint last_not_run = -1;
  bit loose_capture = 1'b0;
  int unsigned tc_taken[3] = '{default: 0};
  int unsigned tc_dropped = 0;
  int unsigned tick_pulses = 0;
  longint tick_pulse_at = -1;

  // Reference of the transmit side
  spw_time_t ref_tx_time = '0;
  tc_wait_t waits[$];
  int open_wait = -1;
  longint prev_strobe = 0;
  bit prev_fly = 1'b0;
  longint period_before = 480000480;
  int unsigned late_strobes = 0;
  int unsigned steps = 0;
  int unsigned tx_next = 0;
  int unsigned unit_next = 0;
  int match_from = 0;
  int unsigned early_codes = 0;
  bit tx_differs = 1'b0;
  longint lost_due[$];
  longint lost_seen[$];
  longint sent_due[$];
  longint sent_seen[$];
  int unsigned cut_codes = 0;
  longint wait_worst[int unsigned];
  int unsigned codes_in_packets = 0;
  int unsigned codes_matched = 0;
  int unsigned tc_ambiguous = 0;

  function automatic string code_text(spw_code_t code);
    return $sformatf("%02h (flags %0d, value %0d)", code, code[7:6], code[5:0]);
  endfunction

  task automatic tc_reference_reset();
    rx_next = node.tc_sent.size();
    rx_pending = {};
    ref_rx_time = '0;
    ref_last_code = '0;
    ref_capture_time = '0;
    ref_capture_code = '0;
    ref_tx_time = '0;
    if (open_wait >= 0) waits.delete(open_wait);
    open_wait = -1;
    match_from = waits.size();
    prev_strobe = 0;
    prev_fly = 1'b0;
    tx_next = node.tc_received.size();
    unit_next = node.rx_units.size();
    time_reset();
  endtask

  // Take the codes that the node sent, on m = f + 3, when the link was in Run on every tick
  // from k + 2 to m
  task automatic receive_reference(longint t, int unsigned state, output logic [2:0] expect_events);
    int unsigned keep[$];
    expect_events = '0;
    while (rx_next < node.tc_sent.size()) rx_pending.push_back(rx_next++);
    foreach (rx_pending[i]) begin
      spw_tc_tx_t sent;
      longint taken;
      sent = node.tc_sent[rx_pending[i]];
      // A code is received when its data character ends on k. One whose end never came
      // was cut by the link.
      if (sent.last_tick < 0) begin
        if (sent.first_tick >= 0 && t > sent.first_tick + 14 * 240 + 16) tc_dropped++;
        else keep.push_back(rx_pending[i]);
        continue;
      end
      if (last_not_run >= sent.last_tick + 2) begin
        tc_dropped++;
        continue;
      end
      taken = (sent.flag_tick < 0) ? NeverTick : sent.flag_tick + 3;
      if (taken > t) begin
        keep.push_back(rx_pending[i]);
        continue;
      end
      if (taken < t) fail($sformatf("code %s passed its tick %0d unseen", code_text(sent.code), taken));
      if (sent.bad_parity) begin
        tc_dropped++;
        continue;
      end
      loose_capture = !sent.exact;
      if (sent.code[7:6] != 2'b00) begin
        expect_events[0] = 1'b1;
        tc_taken[2]++;
      end else if (sent.code[5:0] == spw_time_t'(ref_rx_time + 1)) begin
        expect_events[2] = 1'b1;
        ref_rx_time = sent.code[5:0];
        ref_capture_time = time_t'(sent.last_tick + 2);
        ref_capture_code = sent.code;
        tc_taken[0]++;
      end else begin
        expect_events[1] = 1'b1;
        ref_rx_time = sent.code[5:0];
        tc_taken[1]++;
      end
      ref_last_code = sent.code;
    end
    rx_pending = keep;
  endtask

  // Close the waiting code, as replaced by a strobe or dropped out of Run
  task automatic close_wait(longint t, bit replaced);
    waits[open_wait].closed = t;
    waits[open_wait].replaced = replaced;
    open_wait = -1;
  endtask

  // One tick of the time master, from the inputs and the state of tick t
  task automatic transmit_reference(longint t, int unsigned state);
    bit late;
    bit step;
    spw_time_t stepped;
    late = 1'b0;
    step = 1'b0;
    if (strobe) begin
      late = !flywheel && prev_fly && 2 * (t - prev_strobe) < period_before;
      prev_fly = flywheel;
      prev_strobe = t;
      step = tc_cfg.master && !late;
      if (late) late_strobes++;
    end
    stepped = ref_tx_time + 1;
    if (step) begin
      steps++;
      if (open_wait >= 0) close_wait(t, 1'b1);
      waits.push_back('{stepped, t, NeverTick, 1'b0, 1'b0, -1, 1'b0});
      open_wait = waits.size() - 1;
    end
    if (tc_cfg.tx_write) ref_tx_time = tc_cfg.tx_value;
    else if (step) ref_tx_time = stepped;
    if (state != StRun && open_wait >= 0 && waits[open_wait].strobe < t) begin
      // A code whose unit the link cut as it left Run can count as sent or as lost
      if (state_prev == StRun && (node.rx_esc || node.rx_bits.size() != 0))
        waits[open_wait].cut = 1'b1;
      close_wait(t, 1'b0);
    end
    period_before = longint'(fly_period);
  endtask

  // Find the waiting code that the port started on pin tick b. The code that waited on tick
  // b - 1 is taken first, then one that waited on b - 2.
  task automatic match_code(spw_tc_rx_t code);
    longint b;
    int found;
    b = longint'(code.first_tick);
    found = -1;
    for (int lag = 1; lag <= 2 && found < 0; lag++) begin
      for (int i = match_from; i < waits.size(); i++) begin
        if (waits[i].strobe + 1 > b - lag) break;
        if (!waits[i].sent && waits[i].closed >= b - lag) begin
          found = i;
          break;
        end
      end
    end
    if (found >= 0 && b - waits[found].strobe == 2) early_codes++;
    if (found < 0) begin
      fail($sformatf("port sent code %s on tick %0d, no code waited", code_text(code.code), b));
      return;
    end
    if (code.code != {2'b00, waits[found].value})
      fail($sformatf("port sent code %s on tick %0d for the code %0d of strobe %0d",
                     code_text(code.code), b, waits[found].value, waits[found].strobe));
    waits[found].sent = 1'b1;
    match_from = found + 1;
    waits[found].sent_tick = b;
    codes_matched++;
    if (node.rx_packet_open) codes_in_packets++;
    begin
      longint waited;
      longint bound;
      int unsigned period;
      period = clamp_rate(cfg.rate);
      waited = b - waits[found].strobe;
      bound = 3 + ((24 * period > 48 + 11 * period) ? 24 * period : 48 + 11 * period);
      if (!wait_worst.exists(period) || waited > wait_worst[period]) wait_worst[period] = waited;
      if (waited > bound)
        fail($sformatf("code %s of strobe %0d started on tick %0d, %0d ticks after it, bound %0d",
                       code_text(code.code), waits[found].strobe, b, waited, bound));
    end
  endtask

  // Units on the pins: none but a code may start while a code waits that the rules let go
  int unsigned state_at[longint];
  longint connecting_entry[$];
  longint last_fct_unit = -1;
  bit last_unit_code = 1'b0;
  int unsigned units_checked = 0;

  function automatic string unit_name(spw_unit_e kind);
    return kind.name();
  endfunction

  task automatic check_unit(spw_unit_rx_t unit);
    longint b;
    longint entry;
    bit eligible;
    int waiting;
    b = longint'(unit.tick);
    entry = -1;
    foreach (connecting_entry[i]) if (connecting_entry[i] <= b - 1) entry = connecting_entry[i];
    eligible = state_at.exists(b - 1) && state_at[b-1] == StRun && last_fct_unit > entry &&
        !last_unit_code;
    waiting = -1;
    for (int i = waits.size() - 1; i >= 0 && eligible; i--) begin
      if (waits[i].strobe + 1 > b - 1) continue;
      if (waits[i].closed >= b - 1 && (!waits[i].sent || waits[i].sent_tick >= b)) waiting = i;
      break;
    end
    if (eligible) units_checked++;
    if (waiting >= 0 && unit.kind != SpwUnitTimeCode)
      fail($sformatf("%s started on tick %0d while the code %0d of strobe %0d waited",
                     unit_name(unit.kind), b, waits[waiting].value, waits[waiting].strobe));
    last_unit_code = (unit.kind == SpwUnitTimeCode);
    if (unit.kind == SpwUnitFct) last_fct_unit = b;
  endtask

  // Check the time-code ports on tick t
  task automatic tc_observe(longint t, int unsigned state);
    logic [2:0] expect_events;
    logic [2:0] seen_events;
    if (state != StRun) last_not_run = t;
    state_at[t] = state;
    if (state_at.exists(t - 8192)) state_at.delete(t - 8192);
    if (state == StConnecting && state_prev != StConnecting) begin
      connecting_entry.push_back(t);
      if (connecting_entry.size() > 4) void'(connecting_entry.pop_front());
    end

    // Transmit counter as it shows from the last tick's updates
    if (tc_status.tx_time !== ref_tx_time) begin
      if (!tx_differs)
        fail($sformatf("SPW_TC_TX %0d, expected %0d", tc_status.tx_time, ref_tx_time));
      tx_differs = 1'b1;
    end else begin
      tx_differs = 1'b0;
    end
    transmit_reference(t, state);
    while (tx_next < node.tc_received.size()) match_code(node.tc_received[tx_next++]);
    while (unit_next < node.rx_units.size()) check_unit(node.rx_units[unit_next++]);
    if (tc_events.sent) sent_seen.push_back(t);
    if (tc_events.lost) lost_seen.push_back(t);

    // Receive side, exact to the tick
    if (tc_events.tick) begin
      tick_pulses++;
      tick_pulse_at = t;
    end
    receive_reference(t, state, expect_events);
    seen_events = {tc_events.tick, tc_events.out_of_step, tc_events.reserved};
    if (seen_events !== expect_events)
      fail($sformatf("time-code events tick/out of step/reserved %b, expected %b", seen_events,
                     expect_events));
    if (tc_status.rx_time !== ref_rx_time || tc_status.last_code !== ref_last_code ||
        tc_status.capture_code !== ref_capture_code)
      fail($sformatf("SPW_TC_RX counter %0d, last code %02h, capture code %02h; expected %0d, %02h, %02h",
                     tc_status.rx_time, tc_status.last_code, tc_status.capture_code,
                     ref_rx_time, ref_last_code, ref_capture_code));
    if (tc_status.capture_time !== ref_capture_time &&
        !(loose_capture && tc_status.capture_time == ref_capture_time - 1))
      fail($sformatf("capture tick %0d, expected %0d", tc_status.capture_time, ref_capture_time));
  endtask

  // Match each sent and lost event to its cause, within the lag of a count. Both lists are in
  // tick order.
  function automatic int unsigned match_events(longint due[$], longint early[$], longint seen[$],
                                               string what);
    int unsigned unmatched;
    int unsigned next;
    unmatched = 0;
    next = 0;
    foreach (seen[i]) begin
      while (next < due.size() && due[next] + CountLag < seen[i]) next++;
      if (next < due.size() && seen[i] >= due[next] - early[next]) next++;
      else unmatched++;
    end
    if (unmatched != 0)
      fail($sformatf("%0d %s events with no cause within %0d ticks", unmatched, what, CountLag));
    return unmatched;
  endfunction

  // Settle every waiting code and account for the sent and lost events
  task automatic tc_settle(string what);
    int unsigned sent_codes;
    int unsigned lost_codes;
    int unsigned cut;
    longint sent_early[$];
    longint lost_early[$];
    ticks(4 * 14 * 240 + 100);
    sent_due = {};
    lost_due = {};
    sent_codes = 0;
    lost_codes = 0;
    cut = 0;
    foreach (waits[i]) begin
      if (waits[i].sent) begin
        sent_due.push_back(waits[i].sent_tick);
        sent_early.push_back(1);
        sent_codes++;
      end else if (waits[i].closed == NeverTick) begin
        fail($sformatf("%s: code %0d of strobe %0d still waits", what, waits[i].value,
                       waits[i].strobe));
      end else if (waits[i].cut) begin
        cut++;
        sent_due.push_back(waits[i].closed);
        sent_early.push_back(14 * 240 + 1);
        lost_due.push_back(waits[i].closed);
        lost_early.push_back(0);
      end else begin
        lost_due.push_back(waits[i].closed);
        lost_early.push_back(0);
        lost_codes++;
      end
    end
    if (sent_seen.size() < sent_codes || lost_seen.size() < lost_codes ||
        sent_seen.size() + lost_seen.size() != sent_codes + lost_codes + cut)
      fail($sformatf("%s: %0d sent and %0d lost events, expected %0d sent and %0d lost (%0d cut either way)",
                     what, sent_seen.size(), lost_seen.size(), sent_codes, lost_codes, cut));
    void'(match_events(sent_due, sent_early, sent_seen, "sent"));
    void'(match_events(lost_due, lost_early, lost_seen, "lost"));
    if (node.tc_rule_errors != 0)
      fail($sformatf("%s: node found %0d time-code rule errors", what, node.tc_rule_errors));
    if (node.tc_missed != 0)
      fail($sformatf("%s: node missed the tick of %0d codes", what, node.tc_missed));
    note($sformatf("%s: %0d steps, %0d late strobes, %0d codes sent, %0d lost, %0d cut, %0d inside packets",
                   what, steps, late_strobes, sent_codes, lost_codes, cut, codes_in_packets));
    note($sformatf("%s: received %0d valid, %0d out of step, %0d reserved, %0d dropped", what,
                   tc_taken[0], tc_taken[1], tc_taken[2], tc_dropped));
    note($sformatf("%s: %0d codes started on the pins two ticks after their strobe", what,
                   early_codes));
    note($sformatf("%s: %0d units started where a waiting code could go", what, units_checked));
  endtask

  // Test steps. During a negedge, tick holds the tick before, so tick + 2 is the first tick
  // whose inputs can still be set.
  int unsigned run_rate = 5;

  function automatic longint code_bound(int unsigned period);
    return 3 + ((24 * period > 48 + 11 * period) ? 24 * period : 48 + 11 * period);
  endfunction

  function automatic void pps(longint t);
    if (t < tick + 2) fail($sformatf("strobe on tick %0d set too late", t));
    pps_at[t] = 1'b1;
  endfunction

  // Wait for the negedge inside tick t, so a change made now applies from tick t + 1
  task automatic during(longint t);
    while (tick + 1 < t) @(negedge clk);
  endtask

  task automatic node_code_sent(int unsigned index, string what);
    for (int unsigned i = 0; i < 50_000; i++) begin
      if (node.tc_sent.size() > index && node.tc_sent[index].flag_tick >= 0 &&
          longint'(node.tick) > node.tc_sent[index].flag_tick + 4)
        return;
      @(negedge clk);
    end
    fail($sformatf("%s: the node did not send its code", what));
  endtask

  // Send a code from the node on a chosen tick and wait until the port has judged it
  task automatic node_code(spw_code_t code, bit bad_parity, string what);
    int unsigned index;
    index = node.tc_sent.size();
    node.send_time_code(code, longint'(node.tick) + 200 + rnd(300), bad_parity);
    node_code_sent(index, what);
  endtask

  function automatic spw_time_t out_of_step();
    spw_time_t value;
    value = spw_time_t'(rnd(64));
    if (value == spw_time_t'(ref_rx_time + 1)) value = value + 2;
    return value;
  endfunction

  // Receiving: valid, out-of-step and reserved codes, codes inside packets and before a
  // parity error, and codes in every state but Run
  task automatic test_tc_receive();
    int unsigned prior;
    int unsigned errors_before;
    spw_time_t planned;
    quiesce();
    set_rate(run_rate);
    node.run_period_ps = real'((4 + rnd(7)) * TickPs);
    link_up("time codes received");
    note($sformatf("P_run %0d, node bits of %0d ticks", clamp_rate(run_rate),
                   longint'(node.run_period_ps) / TickPs));

    // Valid codes through a wrap of the counter
    for (int n = 0; n < 70; n++) node_code({2'b00, spw_time_t'(ref_rx_time + 1)}, 1'b0, "valid");
    note($sformatf("%0d valid codes, counter at %0d", tc_taken[0], ref_rx_time));

    // Out of step, then in step from the new value
    for (int n = 0; n < 12; n++) begin
      node_code({2'b00, out_of_step()}, 1'b0, "out of step");
      node_code({2'b00, spw_time_t'(ref_rx_time + 1)}, 1'b0, "back in step");
    end

    // Reserved flags, with the value in step and with any value
    for (int flags = 1; flags < 4; flags++) begin
      node_code({2'(flags), spw_time_t'(ref_rx_time + 1)}, 1'b0, "reserved");
      node_code({2'(flags), spw_time_t'(rnd(64))}, 1'b0, "reserved");
      node_code({2'b00, spw_time_t'(ref_rx_time + 1)}, 1'b0, "after reserved");
    end
    note($sformatf("taken: %0d valid, %0d out of step, %0d reserved", tc_taken[0], tc_taken[1],
                   tc_taken[2]));

    // Codes between two N-characters of received packets
    prior = ev_count[EvReceived];
    planned = ref_rx_time;
    for (int n = 0; n < 8; n++) begin
      byte unsigned bytes[$];
      repeat (2 + rnd(30)) bytes.push_back(8'(rnd(256)));
      node.send_packet(bytes);
      planned = planned + 1;
      node.send_time_code({2'b00, planned}, -1, 1'b0, 1'b1);
    end
    wait_node_sent(prior, 8, "packets with codes");
    ticks(1000);
    if (node.tc_requests.size() != 0) begin
      fail($sformatf("%0d codes found no packet to go into", node.tc_requests.size()));
      node.tc_requests = {};
    end
    if (ref_rx_time != planned) fail($sformatf("counter %0d after the codes in packets, expected %0d",
                                               ref_rx_time, planned));
    note($sformatf("8 packets with a code inside each: %0d packets counted",
                   ev_count[EvReceived] - prior));

    // A code followed by a parity error
    for (int n = 0; n < 3; n++) begin
      errors_allowed = 1'b1;
      prior = ev_count[EvParity];
      errors_before = error_events();
      node.send_time_code({2'(n), spw_time_t'(ref_rx_time + 1)}, longint'(node.tick) + 300, 1'b1);
      wait_state(StErrorReset, 5000, "code before a parity error");
      ticks(2 * CountLag);
      if (ev_count[EvParity] != prior + 1 || error_events() != errors_before + 1)
        fail($sformatf("code before a parity error: %0d parity and %0d error events",
                       ev_count[EvParity] - prior, error_events() - errors_before));
      else note("code before a parity error: one parity error, the code changed nothing");
      link_up("after the parity error");
      errors_allowed = 1'b0;
    end

    // A code right behind the node's first FCT, which takes the port to Run while the code's
    // ESC arrives
    for (int n = 0; n < 4; n++) begin
      int unsigned chars;
      int unsigned taken_before;
      quiesce();
      node.run_period_ps = real'((4 + n) * TickPs);
      node.start_period_ps = real'((4 + n) * TickPs);
      node.enable = 1'b1;
      cfg.enable = 1'b1;
      wait (node.state == StConnecting);
      chars = node.chars_sent;
      wait (node.chars_sent > chars);
      taken_before = tc_taken[0] + tc_taken[1];
      node.send_time_code({2'b00, spw_time_t'(rnd(64))});
      wait_run("code behind the first FCT");
      ticks(1000);
      if (tc_taken[0] + tc_taken[1] != taken_before + 1)
        fail($sformatf("code behind the first FCT at node bits of %0d ticks not taken", 4 + n));
      else note($sformatf("code behind the first FCT at node bits of %0d ticks taken: ESC on tick %0d, k %0d, port in Run from tick %0d",
                          4 + n, node.tc_sent[$].first_tick, node.tc_sent[$].last_tick,
                          state_since[StRun]));
    end
    node.start_period_ps = 100_000.0;
    node.run_period_ps = real'(6 * TickPs);
    link_up("after the codes behind the first FCT");

    // Codes in every state but Run
    error_case(StErrorWait, SpwInjTimeCode);
    error_case(StReady, SpwInjTimeCode);
    error_case(StStarted, SpwInjTimeCode);
    error_case(StConnecting, SpwInjTimeCode);
    ticks(1000);
    if (node.tc_missed != 0) fail($sformatf("node missed the tick of %0d codes", node.tc_missed));
    node.run_period_ps = 100_000.0;
    expect_no_errors("time codes received");
  endtask

  // Exit from Run around a received code: the enable cleared so that the link first shows a
  // state other than Run on every tick from k - 2 to m + 1, a parity error on the flag after
  // the code, and a node that falls silent after it. Each case is judged on the states seen
  // from k + 2 to m.
  typedef enum int unsigned {
    ExitEnable,
    ExitParity,
    ExitSilent
  } exit_cause_e;

  int unsigned exit_cases = 0;
  int unsigned exit_taken = 0;
  int unsigned exit_retries = 0;
  int unsigned exit_readings_differ = 0;

  function automatic string exit_name(exit_cause_e cause);
    case (cause)
      ExitEnable: return "enable cleared";
      ExitParity: return "parity error on the flag";
      default: return "node silent after the code";
    endcase
  endfunction

  function automatic string from_k(longint offset);
    return (offset < 0) ? $sformatf("k - %0d", -offset) : $sformatf("k + %0d", offset);
  endfunction

  function automatic string states_text(longint from, longint to);
    string text;
    text = "";
    for (longint t = from; t <= to; t++)
      text = {text, state_at.exists(t) ? $sformatf("%0d", state_at[t]) : "?"};
    return text;
  endfunction

  // Try one case, and clear placed when the exit or the code missed its tick
  task automatic exit_attempt(exit_cause_e cause, int offset, int unsigned period, output bit placed);
    int unsigned index;
    spw_code_t code;
    spw_time_t counter_before;
    time_t capture_before;
    spw_code_t capture_code_before;
    int unsigned pulses_before;
    int unsigned valid_before;
    int unsigned parity_before;
    int unsigned disconnect_before;
    longint left_before;
    longint at;
    longint k_plan;
    longint exit_tick;
    longint k;
    longint f;
    longint m;
    bit in_run;
    bit expect_taken;
    bit taken;
    spw_tc_tx_t sent;
    placed = 1'b0;
    ticks(20 + rnd(3 * period));
    index = node.tc_sent.size();
    code = {2'b00, spw_time_t'(ref_rx_time + 1)};
    counter_before = tc_status.rx_time;
    capture_before = tc_status.capture_time;
    capture_code_before = tc_status.capture_code;
    pulses_before = tick_pulses;
    valid_before = tc_taken[0];
    parity_before = ev_count[EvParity];
    disconnect_before = ev_count[EvDisconnect];
    left_before = left_run_tick;

    // Send the code and place the exit
    at = longint'(node.tick) + 200 + rnd(40);
    k_plan = at + 13 * longint'(period);
    node.send_time_code(code, at, cause == ExitParity);
    case (cause)
      ExitEnable: begin
        during(k_plan + offset - 1);
        cfg.enable = 1'b0;
      end
      ExitSilent: begin
        wait (node.tc_sent.size() > index);
        node.inject(SpwInjDisconnect, 0);
      end
      default: ;
    endcase

    // Wait for the exit and the tick after m
    for (int unsigned i = 0; i < 20 * period + 2000 && left_run_tick == left_before; i++)
      @(negedge clk);
    exit_tick = left_run_tick;
    ticks(2 * period + 20);
    if (exit_tick == left_before) begin
      fail($sformatf("%s: the link did not leave Run", exit_name(cause)));
      return;
    end
    if (node.tc_sent.size() <= index) begin
      fail($sformatf("%s: the node sent no code", exit_name(cause)));
      return;
    end
    sent = node.tc_sent[index];
    k = sent.last_tick;
    f = sent.flag_tick;
    m = (f < 0) ? -1 : f + 3;
    // The node stops sending when the fall of the port's pins cuts a character into an error,
    // so retry an exit whose code or flag never came
    if (sent.first_tick != at || k < 0 ||
        (cause == ExitEnable && (exit_tick != k + offset || f < 0))) begin
      note($sformatf("%s at %s: out of Run on tick %0d, code from tick %0d to %0d, flag on %0d, tried again",
                     exit_name(cause), from_k(offset), exit_tick, sent.first_tick, k, f));
      exit_retries++;
      return;
    end
    placed = 1'b1;

    // Judge by the rule: flag without parity error, Run on every tick from k + 2 to m
    in_run = 1'b1;
    if (m >= 0) begin
      for (longint t = k + 2; t <= m; t++)
        if (!state_at.exists(t) || state_at[t] != StRun) in_run = 1'b0;
    end
    expect_taken = m >= 0 && !sent.bad_parity && in_run;

    // Count the cases that Run from k itself would judge otherwise
    if (in_run && (state_at[k] != StRun || state_at[k+1] != StRun)) exit_readings_differ++;
    taken = tick_pulses != pulses_before;
    exit_cases++;
    if (taken) exit_taken++;
    note($sformatf("%s: out of Run from tick %0d (%s), k %0d, f %0d, m %0d, states k - 2 to k + 2 %s: code %s %s",
                   exit_name(cause), exit_tick, from_k(exit_tick - k), k, f, m,
                   states_text(k - 2, k + 2), code_text(code),
                   taken ? $sformatf("taken on tick %0d", tick_pulse_at) : "not taken"));
    if (tc_taken[0] != valid_before + int'(expect_taken))
      fail($sformatf("%s at %s: the bench's reference took %0d codes, the rule %0d",
                     exit_name(cause), from_k(exit_tick - k), tc_taken[0] - valid_before, expect_taken));
    if (expect_taken) begin
      if (tick_pulses != pulses_before + 1 || tick_pulse_at != m)
        fail($sformatf("%s at %s: %0d tick pulses, the last on tick %0d, expected one on %0d",
                       exit_name(cause), from_k(exit_tick - k), tick_pulses - pulses_before,
                       tick_pulse_at, m));
      if (tc_status.rx_time != code[5:0] || tc_status.last_code != code ||
          tc_status.capture_time != time_t'(k + 2) || tc_status.capture_code != code)
        fail($sformatf("%s at %s: counter %0d, last code %02h, capture %0d of %02h, expected %0d, %02h, %0d",
                       exit_name(cause), from_k(exit_tick - k), tc_status.rx_time, tc_status.last_code,
                       tc_status.capture_time, tc_status.capture_code, code[5:0], code, k + 2));
    end else begin
      if (taken)
        fail($sformatf("%s at %s: code taken on tick %0d, expected none", exit_name(cause),
                       from_k(exit_tick - k), tick_pulse_at));
      if (tc_status.rx_time != counter_before || tc_status.capture_time != capture_before ||
          tc_status.capture_code != capture_code_before)
        fail($sformatf("%s at %s: counter or capture changed by a code not taken",
                       exit_name(cause), from_k(exit_tick - k)));
    end

    // Check where each error placed the exit
    if (cause == ExitParity &&
        (exit_tick != m || ev_count[EvParity] != parity_before + 1))
      fail($sformatf("parity error on the flag: out of Run on tick %0d with %0d parity events, expected tick m = %0d and one",
                     exit_tick, ev_count[EvParity] - parity_before, m));
    if (cause == ExitSilent &&
        (f >= 0 || ev_count[EvDisconnect] != disconnect_before + 1 ||
         exit_tick - k < DisconnectTicks || exit_tick - k > DisconnectTicks + 4))
      fail($sformatf("node silent after the code: flag on %0d, %0d disconnect events, out of Run %0d ticks after k",
                     f, ev_count[EvDisconnect] - disconnect_before, exit_tick - k));
  endtask

  task automatic exit_case(exit_cause_e cause, int offset, int unsigned period);
    bit placed;
    placed = 1'b0;
    for (int attempt = 0; attempt < 12 && !placed; attempt++) begin
      link_up("exit around a code");
      exit_attempt(cause, offset, period, placed);
    end
    if (!placed)
      fail($sformatf("%s at %s: not placed in 12 attempts", exit_name(cause), from_k(offset)));
  endtask

  task automatic test_tc_exit();
    int unsigned period;
    int offset_last;
    quiesce();
    set_rate(run_rate);
    period = 4 + rnd(4);
    node.run_period_ps = real'(period * TickPs);
    errors_allowed = 1'b1;
    link_up("exit around a code");
    note($sformatf("P_run %0d, node bits of %0d ticks, so m = k + %0d", clamp_rate(run_rate),
                   period, 2 * period + 3));

    // Enable cleared, the link out of Run from every tick of k - 2 to m + 1
    offset_last = 2 * int'(period) + 4;
    for (int offset = -2; offset <= offset_last; offset++) exit_case(ExitEnable, offset, period);

    // Errors at the pins: the flag after the code, and silence after the code
    exit_case(ExitParity, 0, period);
    exit_case(ExitSilent, 0, period);

    link_up("after the exits");
    errors_allowed = 1'b0;
    node_code({2'b00, spw_time_t'(ref_rx_time + 1)}, 1'b0, "after the exits");
    note($sformatf("%0d cases, %0d codes taken, %0d attempts tried again", exit_cases,
                   exit_taken, exit_retries));
    note($sformatf("%0d cases in Run from k + 2 but not from k", exit_readings_differ));
    if (exit_cases != offset_last + 3 + 2)
      fail($sformatf("%0d cases judged, expected %0d", exit_cases, offset_last + 3 + 2));
    if (node.tc_missed != 0) fail($sformatf("node missed the tick of %0d codes", node.tc_missed));
    node.run_period_ps = 100_000.0;
  endtask

  // Keep packets going both ways
  task automatic keep_traffic(int unsigned messages, int unsigned packets);
    if (want_messages + entries.size() < messages) want_messages += messages;
    if (node.send_queue.size() < packets) node_packets(packets, 24);
  endtask

  task automatic wait_flywheel(string what);
    for (int unsigned i = 0; i < 200_000; i++) begin
      @(negedge clk);
      if (strobe && flywheel) return;
    end
    fail($sformatf("%s: no flywheel strobe", what));
  endtask

  // Sending: a code per strobe, replacements, drops, writes, the late PPS rule, dense strobes
  // and the wait bound
  task automatic test_tc_send();
    int unsigned period;
    longint bound;
    longint s;
    int unsigned step;
    int unsigned finished_before;
    int unsigned fcts_before;
    int unsigned received_before;
    period = clamp_rate(run_rate);
    bound = code_bound(period);
    quiesce();
    set_rate(run_rate);
    node.run_period_ps = real'(5 * TickPs);
    link_up("time master");
    tc_master = 1'b1;

    // One code per strobe on an idle link and with packets
    for (int n = 0; n < 24; n++) begin
      if (n >= 8) keep_traffic(4, 2);
      pps(tick + 2 + rnd(bound));
      ticks(bound + 10 + rnd(bound));
    end
    note($sformatf("%0d codes sent, worst wait %0d ticks, bound %0d", codes_matched,
                   wait_worst[period], bound));

    // Worst wait: a second strobe swept over the code of the first and the character after it
    step = (period > 4) ? period / 3 : 1;
    for (longint d = 1; d <= 24 * period + 10; d += step) begin
      keep_traffic(4, 2);
      s = tick + 2;
      pps(s);
      pps(s + d);
      ticks(d + bound + 10);
    end
    note($sformatf("swept a second strobe, worst wait %0d ticks, bound %0d", wait_worst[period],
                   bound));

    // A strobe while a code waits replaces it
    for (int gap = 1; gap <= 6; gap++) begin
      s = tick + 2;
      pps(s);
      pps(s + gap);
      if (gap % 2 == 0) pps(s + 2 * gap);
      ticks(3 * gap + bound + 10);
    end

    // SPW_TC_TX written while a code waits, and on the access tick of a strobe
    for (int n = 0; n < 4; n++) begin
      s = tick + 2;
      pps(s);
      write_at[s + 1 + n] = spw_time_t'(rnd(64));
      ticks(bound + 10);
      s = tick + 2;
      pps(s);
      write_at[s] = spw_time_t'(rnd(64));
      ticks(bound + 10);
      pps(tick + 2);
      ticks(bound + 10);
    end

    // Master cleared with a code waiting, and strobes while it is clear
    for (int n = 0; n < 3; n++) begin
      s = tick + 2;
      pps(s);
      during(s);
      tc_master = 1'b0;
      ticks(bound + 10);
      pps(tick + 2);
      ticks(bound + 10);
      tc_master = 1'b1;
    end

    // Dense strobes with packets going both ways. The node sends one short packet for every
    // four slots between codes, so the port's FCTs leave room for its own packets.
    finished_before = finishes;
    fcts_before = node.fcts_seen;
    received_before = ev_count[EvReceived];
    for (int unsigned n = 0; n < 3 * (MessageBytes + 2) * 24 * period + GuardTicks + 20_000;
         n += 3) begin
      if (n % (4 * 24 * period + 300) < 3) begin
        byte unsigned bytes[$];
        if (want_messages + entries.size() < 4) want_messages += 4;
        repeat (7) bytes.push_back(8'(rnd(256)));
        node.send_packet(bytes);
      end
      pps(tick + 2);
      ticks(3);
    end
    note($sformatf("dense strobes: %0d messages finished, %0d FCTs and %0d packets received meanwhile",
                   finishes - finished_before, node.fcts_seen - fcts_before,
                   ev_count[EvReceived] - received_before));
    if (finishes == finished_before || node.fcts_seen == fcts_before ||
        ev_count[EvReceived] == received_before)
      fail("dense strobes held up packets or FCTs");

    // Drops out of Run: strobes around the tick the link leaves Run, and while it is down
    errors_allowed = 1'b1;
    for (int offset = -3; offset <= 3; offset++) begin
      longint cleared;
      link_up("drop");
      ticks(rnd(100));
      cleared = tick + 30;
      pps(cleared + offset);
      during(cleared);
      cfg.enable = 1'b0;
      wait (int'(status.state) != StRun);
      note($sformatf("enable cleared in tick %0d, strobe on %0d, out of Run on tick %0d", cleared,
                     cleared + offset, tick + 1));
      ticks(50);
      pps(tick + 2);
      ticks(10);
    end
    link_up("after the drops");
    errors_allowed = 1'b0;
    pps(tick + 2);
    want_messages += 2;
    send_messages(0, 2 * message_ticks(period) + 20_000, "after the drops");
    tc_settle("time master");
    if (codes_in_packets == 0) fail("no code went between two characters of a packet");

    // Late PPS strobes against the flywheel, with W even and odd
    for (int parity = 0; parity < 2; parity++) begin
      longint unsigned width;
      longint offsets[6];
      width = 2 * bound + 200 + parity;
      fly_period_value = width;
      offsets = '{longint'(width / 2) - 1, longint'(width / 2), longint'(width / 2) + 1,
                  longint'((width + 1) / 2), 2, 3};
      foreach (offsets[i]) begin
        wait_flywheel("late PPS");
        s = last_strobe + offsets[i];
        pps(s);
        note($sformatf("W %0d: PPS %0d ticks after a flywheel strobe (2d %s W)", width, offsets[i],
                       (2 * offsets[i] < width) ? "<" : ">="));
      end

      // W as it reads on the tick before the strobe
      wait_flywheel("late PPS, W changed");
      s = last_strobe + width / 2 + 5;
      period_at[s - 1] = 2 * (width / 2 + 5) + 2;
      pps(s);
      wait_flywheel("late PPS, W changed");
      s = last_strobe + width / 2 + 5;
      period_at[s] = 2 * (width / 2 + 5) + 2;
      pps(s);
      wait_flywheel("late PPS, W restored");
      fly_period_value = width;
    end

    // A PPS strobe on the tick after a flywheel strobe, last because a step here moves the
    // counter for good
    for (int parity = 0; parity < 2; parity++) begin
      fly_period_value = 2 * bound + 200 + parity;
      wait_flywheel("PPS after a flywheel strobe");
      pps(last_strobe + 1);
      note($sformatf("W %0d: PPS 1 tick after a flywheel strobe", fly_period_value));
      ticks(bound + 10);
    end
    fly_period_value = 64'd480000480;
    ticks(bound + 10);
    note($sformatf("%0d late PPS strobes", late_strobes));

    tc_settle("late PPS");
    if (late_strobes < 4) fail($sformatf("only %0d late PPS strobes", late_strobes));
  endtask

  // The start race: the peer's FCT arrives while the port still sends a NULL, so the port
  // is in Run before its first FCT, with strobes around Run
  task automatic test_tc_start();
    int unsigned period;
    longint offsets[$];
    int unsigned raced;
    period = clamp_rate(run_rate);
    offsets = '{-1, 1, 2, 3, 4, 5, 7, 11, 17, 26, 40, 48, 60, 90, 140, 220, 340, 520, 800, 1200, 1800,
                2700};
    set_rate(run_rate);
    tc_master = 1'b1;
    raced = 0;
    foreach (offsets[i]) begin
      longint run_tick;
      longint fct_tick;
      int unsigned fcts;
      if (offsets[i] > 48 + 12 * longint'(period)) continue;
      quiesce();
      node.start_period_ps = real'(4 * TickPs);
      node.run_period_ps = real'(4 * TickPs);
      cfg.enable = 1'b1;
      wait_state(StStarted, 20_000, "start race");
      ticks(8 * StartTicks + 20 + rnd(100));
      fcts = node.fcts_seen;
      node.enable = 1'b1;
      if (offsets[i] < 0) begin
        wait_state(StConnecting, 5000, "start race");
        pps(tick + 2);
      end
      wait_state(StRun, 5000, "start race");
      run_tick = tick + 1;
      if (offsets[i] > 0) pps(run_tick + offsets[i]);
      fct_tick = -1;
      for (int unsigned n = 0; n < 20_000 && fct_tick < 0; n++) begin
        if (node.fcts_seen != fcts) fct_tick = longint'(node.rx_char_tick);
        @(negedge clk);
      end
      wait_run("start race");
      ticks(code_bound(period) + 100);
      note($sformatf("strobe %0d ticks after Run on tick %0d, port's first FCT on the pins on tick %0d",
                     offsets[i], run_tick, fct_tick));
      if (fct_tick > run_tick) raced++;
    end
    node.start_period_ps = 100_000.0;
    node.run_period_ps = 100_000.0;
    if (raced == 0) fail("the port never reached Run before its first FCT");
    note($sformatf("%0d starts with the port in Run before its first FCT", raced));
    tc_settle("start race");
  endtask

  // Change P_run while packets are sent: each bit that starts in Run lasts P_run as read
  // when it starts
  int unsigned rate_at[longint];
  bit bit_check = 1'b0;
  int unsigned bits_checked = 0;
  int unsigned bits_changed = 0;
  longint bit_start = -1;

  task automatic check_bit(longint t, int unsigned state);
    rate_at[t] = clamp_rate(cfg.rate);
    if (rate_at.exists(t - 8)) rate_at.delete(t - 8);
    if ((dut_d ^ dut_s) == pin_x) return;
    if (bit_check && bit_start >= 0 && state == StRun && state_since[StRun] >= 0 &&
        state_since[StRun] < bit_start - 2 && rate_at.exists(bit_start - 2)) begin
      longint length;
      bit fits;
      length = t - bit_start;
      fits = 1'b0;
      for (int back = 0; back <= 2; back++) if (length == rate_at[bit_start-back]) fits = 1'b1;
      bits_checked++;
      if (rate_at[bit_start] != rate_at[bit_start-2]) bits_changed++;
      if (!fits)
        fail($sformatf("bit from tick %0d lasted %0d ticks, P_run read then %0d, %0d, %0d",
                       bit_start, length, rate_at[bit_start-2], rate_at[bit_start-1],
                       rate_at[bit_start]));
    end
    bit_start = t;
  endtask

  task automatic test_rate_change();
    int unsigned rates[16] = '{0, 1, 2, 3, 4, 5, 7, 10, 16, 31, 48, 64, 100, 200, 240, 255};
    int unsigned changes;
    int unsigned mid_packet;
    quiesce();
    set_rate(4);
    link_up("rate change");
    node.expect_run_ticks = 0;
    bit_check = 1'b1;
    changes = 0;
    mid_packet = 0;
    want_messages += 16;
    while (want_messages != 0 || entries.size() != 0) begin
      int unsigned chars;
      int unsigned choice;
      chars = node.nchars_received + 1 + rnd(12);
      wait (node.nchars_received >= chars || (want_messages == 0 && entries.size() == 0));
      @(negedge clk);
      repeat (rnd(3 * clamp_rate(cfg.rate))) @(negedge clk);
      choice = rnd(16);
      if (choice >= 13 && rnd(4) != 0) choice = rnd(8);
      cfg.rate = 8'(rates[choice]);
      changes++;
      if (node.rx_packet_open) mid_packet++;
    end
    bit_check = 1'b0;
    set_rate(cfg.rate);
    note($sformatf("%0d changes of P_run, %0d inside a packet, %0d bits checked, %0d of them around a change",
                   changes, mid_packet, bits_checked, bits_changed));
    if (mid_packet == 0 || bits_changed == 0) fail("no bit checked across a change inside a packet");
    send_messages(2, 2 * message_ticks(240), "after the changes");
  endtask

  // Two errors on one character: ESC then EOP or EEP when the receive credit is 0 in Run
  // (escape and credit), and before Run (escape and character sequence). The first in the
  // order of the table, escape, is counted alone.
  int credit_left_run = -1;
  int rx_credit_prev = 0;

  task automatic test_error_meet();
    spw_inject_e kinds[2] = '{SpwInjEscape, SpwInjEscEep};
    int unsigned met;
    met = 0;
    foreach (kinds[k]) begin
      for (int round = 0; round < 3; round++) begin
        int unsigned mark;
        int credit_at;
        int unsigned found;
        errors_allowed = 1'b1;
        quiesce();
        set_rate(240);
        node.run_period_ps = real'(4 * TickPs);
        link_up("credit used up");

        // Keep the port sending time codes, which go ahead of its FCTs, so the node can use
        // up the receive credit
        tc_master = 1'b1;
        for (longint t = tick + 2; t < tick + 100_000; t += 5) pps_at[t] = 1'b1;
        begin
          byte unsigned bytes[$];
          repeat (400) bytes.push_back(8'(rnd(256)));
          node.send_packet(bytes);
        end
        for (int unsigned n = 0; n < 100_000; n++) begin
          if (node.tx_credit == 0 && status.rx_credit == 0) break;
          @(negedge clk);
        end
        if (status.rx_credit != 0) fail("the receive credit never reached 0");
        repeat (rnd(20)) @(negedge clk);
        mark = ev_log.size();
        credit_left_run = -1;
        node.inject(kinds[k], 0);
        wait_state(StErrorReset, 3000, "escape with no receive credit");
        ticks(2 * CountLag);
        credit_at = credit_left_run;
        found = 0;
        for (int unsigned n = mark; n < ev_log.size(); n++) begin
          if (ev_log[n].kind < NumErrorKinds) begin
            found++;
            if (ev_log[n].kind != EvEscape)
              fail($sformatf("%s with no receive credit: %s event", kinds[k].name(),
                             ev_name(ev_log[n].kind)));
          end
        end
        if (found != 1)
          fail($sformatf("%s with no receive credit: %0d error events", kinds[k].name(), found));
        if (credit_at == 0) met++;
        note($sformatf("%s in Run, receive credit %0d on the last tick in Run: %0d error event",
                       kinds[k].name(), credit_at, found));
        pps_at.delete();
        tc_master = 1'b0;
        node.send_queue = {};
        node.send_pos = 0;
        node.run_period_ps = 100_000.0;
        link_up("after the escape");
        errors_allowed = 1'b0;
      end
    end
    if (met == 0) fail("no ESC then EOP or EEP met a receive credit of 0");

    // A code in Connecting followed by a parity error: the code's character sequence error
    // and the parity error of the flag after it. Exactly one is counted.
    for (int round = 0; round < 3; round++) begin
      int unsigned mark;
      int unsigned found;
      string kinds;
      errors_allowed = 1'b1;
      quiesce();
      node.withhold_credit = 1'b1;
      node.enable = 1'b1;
      cfg.enable = 1'b1;
      wait_state(StConnecting, 20_000, "code before Run");
      wait (node.state == StRun);
      mark = ev_log.size();
      node.send_time_code(8'(rnd(64)), -1, 1'b1);
      wait_state(StErrorReset, 5000, "code before Run and a parity error");
      ticks(2 * CountLag);
      found = 0;
      kinds = "";
      for (int unsigned n = mark; n < ev_log.size(); n++) begin
        if (ev_log[n].kind < NumErrorKinds) begin
          found++;
          kinds = {kinds, " ", ev_name(ev_log[n].kind)};
        end
      end
      if (found != 1)
        fail($sformatf("code in Connecting before a parity error: %0d error events:%s", found,
                       kinds));
      else note($sformatf("code in Connecting before a parity error: one error,%s", kinds));
      link_up("after the code before Run");
      errors_allowed = 1'b0;
    end
    set_rate(8);
    error_case(StStarted, SpwInjEscape);
    error_case(StStarted, SpwInjEscEep);
    error_case(StConnecting, SpwInjEscape);
    error_case(StConnecting, SpwInjEscEep);
  endtask
