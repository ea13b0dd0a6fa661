// SpaceWire link errors

// Port disconnect timeout
localparam int SpwDisconnect = 408;

// Packet and character lengths
localparam int SpwPacketChars = SpwMessageBytes + 1;
localparam int SpwDataBits = 10;
localparam int SpwEopBits = 4;

// Fewest start bits, a NULL and an FCT
localparam int SpwStartBits = 12;

// Start-up FCTs of the port
localparam int SpwStartFcts = 7;

// Error kinds
localparam int SpwKindParity = 0;
localparam int SpwKindEscape = 1;
localparam int SpwKindDisconnect = 2;
localparam int SpwKindCredit = 3;
localparam int SpwKinds = 4;

// Guard points of the sweep. The link scoreboard tells the model of an exit from Run only after 51
// ticks of silence on the pins, and a guard time that ends before then releases its message in the
// model, so the latest point inside the guard time is kept 100 ticks clear of its end.
localparam int SpwGuardPoints = 5;

// Run the node at the fastest bit period the port decodes in the sweep. Its characters then start
// closer together, so an error can be placed inside a 20-tick EOP.
localparam int SpwSweepNodeTicks = 4;

// Pairs let pass per aimed error
localparam int SpwAimPairs = 12;

// Bits of a time code, an ESC and a data character
localparam int SpwCodeBits = 14;

// What became of the port's time code at an error
localparam int SpwCodeWaiting = 0;
localparam int SpwCodeInFlight = 1;
localparam int SpwCodeWhole = 2;
localparam int SpwCodeLate = 3;
localparam int SpwCodeUnclear = 4;
localparam int SpwCodeOutcomes = 5;

class vt_spw_error_test extends vt_spw_test;
  // port bit period in Run
  int run_ticks;

  // error lag by kind
  real lag_sum[SpwKinds];
  int lag_count[SpwKinds];
  longint lag_min[SpwKinds];
  longint lag_max[SpwKinds];

  // link watch
  int unsigned stops_seen;
  int unsigned chars_last_tick;
  int unsigned chars_before_change;
  int unsigned chars_at_fall;
  longint fall_tick;
  longint sending_seq = -1;
  longint cut_seq = -1;
  int packets_seen;
  longint eop_of[int unsigned];
  longint recent_eops[$];

  // port bits not yet judged
  bit bit_x;
  longint last_bit = -1;
  longint bit_ticks[$];
  bit bit_early[$];
  bit bit_values[$];
  int first_lengths[$];
  longint first_bit;

  // bit periods
  int start_bits;
  int run_bits;
  bit in_run_bits;
  int segments;
  int run_segments;
  longint start_bits_total;
  longint run_bits_total;

  // port characters
  int char_bits;
  bit char_flag;
  bit [1:0] char_code;
  bit escaped;
  int fcts;
  bit packet_open;
  int packet_bytes;

  // cut packets corrected
  int marked;
  int trimmed;

  // node characters
  bit node_x;
  longint node_last_bit = -1;
  int node_char_bits;
  bit node_flag;
  bit [1:0] node_code;
  bit node_escaped;
  longint unit_start;
  longint next_pick = -1;
  longint node_fct = -1;

  // sweep progress
  bit reached[SpwKinds][SpwPacketChars+1];
  int trials;
  int passed_pairs;
  int resent_expected;

  // throughput under errors
  bit traffic_done;
  bit injector_busy;
  int injected[SpwKinds];

  // time codes at the error points
  bit time_codes;
  vt_spw_chars unit_chars;
  longint unit_starts[$];
  longint unit_stops;
  int units_cut;
  byte unsigned node_value;
  bit code_reached[SpwKinds][SpwPacketChars+1][2];
  int code_outcomes[SpwCodeOutcomes];
  int node_codes_sent;
  int restart_strobes;
  int restart_sent;
  int restart_lost;

  function new(vt_env env, string name);
    super.new(env, name);
    run_ticks = SpwStartPeriod;
    time_codes = $test$plusargs("TIME_CODES");
    unit_chars = new();
    node_value = 1;
    foreach (lag_sum[k]) begin
      lag_min[k] = -1;
      lag_max[k] = -1;
    end
  endfunction

  task run();
    fork
      watch();
      trim_cut_packets();
    join_none

    case (name)
      "spw_sweep": sweep();
      "spw_restart_rate": restart_rate();
      "spw_rate_limits": rate_limits();
      "spw_throughput_errors": throughput_errors();
      default: env.err($sformatf("no SpaceWire error test %s", name));
    endcase

    // Close the last transmitter run
    if (last_bit >= 0 && !env.spw.sending) env.wait_ticks(SpwMaxPeriod + 20);
    report_errors();
  endtask

  // Map a kind to the node's injection and the port's count
  function vt_tb_spw_pkg::spw_inject_e node_kind(int kind);
    case (kind)
      SpwKindParity: return vt_tb_spw_pkg::SpwInjParity;
      SpwKindEscape: return vt_tb_spw_pkg::SpwInjEscape;
      SpwKindDisconnect: return vt_tb_spw_pkg::SpwInjDisconnect;
      default: return vt_tb_spw_pkg::SpwInjCreditFct;
    endcase
  endfunction

  function string count_name(int kind);
    case (kind)
      SpwKindParity: return "SPW_PARITY";
      SpwKindEscape: return "SPW_ESCAPE";
      SpwKindDisconnect: return "SPW_DISCONNECT";
      default: return "SPW_CREDIT";
    endcase
  endfunction

  function string kind_name(int kind);
    case (kind)
      SpwKindParity: return "parity";
      SpwKindEscape: return "escape";
      SpwKindDisconnect: return "disconnect";
      default: return "credit";
    endcase
  endfunction

  // Ticks from the first bit of the node's erroneous character to the fall of the port's pins, the
  // mean of those seen. Before any is seen, a parity error shows on the second bit, an escape error
  // on the eighth and a disconnection 408 ticks after the last bit before it.
  function longint lag(int kind);
    real bit_ticks = env.spw.run_period_ps / real'(Period);
    if (lag_count[kind] != 0) return longint'(lag_sum[kind] / real'(lag_count[kind]));
    case (kind)
      SpwKindParity: return longint'(bit_ticks) + 6;
      SpwKindEscape: return longint'(7.0 * bit_ticks) + 6;
      SpwKindDisconnect: return SpwDisconnect - longint'(bit_ticks) + 6;
      default: return 120;
    endcase
  endfunction

  // Bound the lag of an error injected at any time
  function longint lag_low(int kind);
    return kind == SpwKindDisconnect ? 380 : 0;
  endfunction

  function longint lag_high(int kind);
    case (kind)
      SpwKindParity: return 90;
      SpwKindEscape: return 130;
      SpwKindDisconnect: return 500;
      default: return 400;
    endcase
  endfunction

  // Watch

  // Follow the pins, the node and the packets on every tick
  task watch();
    forever begin
      @(env.tick_ev);
      if (env.in_reset) continue;
      watch_bits();
      watch_node();
      watch_chars();
      watch_packets();
      if (time_codes) watch_units();
    end
  endtask

  // Latch the fall of the pins and the message the link was sending
  function void watch_chars();
    if (env.spw.last_change == env.tick) chars_before_change = chars_last_tick;
    chars_last_tick = env.spw.nchars;
    if (env.spw.stops != stops_seen) begin
      stops_seen = env.spw.stops;
      fall_tick = env.spw.last_change;
      chars_at_fall = chars_before_change;
      cut_seq = sending_seq;
    end else if (env.spw.in_run) begin
      sending_seq = vt_model_spw_next();
    end
  endfunction

  // Note the first whole packet of each message and the EOPs whose guard time may run
  function void watch_packets();
    int head = (env.spw.ctrl & env.c("SPW_ADDR_ENABLE")) != 0 ? 1 : 0;
    while (packets_seen != env.spw.taken) begin
      int slot = packets_seen % PeerSlots;
      int unsigned seq;
      packets_seen++;
      if (env.peer.rx_eep[slot] || env.peer.rx_length[slot] < head + 4) continue;
      seq = {env.peer.rx_bytes[slot][head+3], env.peer.rx_bytes[slot][head+2], env.peer.rx_bytes[slot][head+1],
             env.peer.rx_bytes[slot][head]};
      if (!eop_of.exists(seq)) eop_of[seq] = longint'(env.peer.rx_eop[slot]);
      recent_eops.push_back(longint'(env.peer.rx_eop[slot]));
    end
    while (recent_eops.size() != 0 && recent_eops[0] + SpwGuard + 1000 < env.tick) void'(recent_eops.pop_front());
  endfunction

  // When the port's transmitter is reset both pins fall, and with data and strobe apart the node
  // takes the fall as one more bit. A data character that this bit completes was never sent, so
  // drop it from the cut packet before the link scoreboard compares the bytes.
  task trim_cut_packets();
    int copied = 0;
    forever begin
      @(env.peer.received);
      while (copied != env.peer.received) begin
        int slot = copied % PeerSlots;
        copied++;
        if (env.peer.rx_eep[slot] && env.peer.rx_length[slot] > 0 && !env.spw.sending &&
            env.spw.nchar_tick == env.spw.last_change) begin
          env.peer.rx_length[slot]--;
          trimmed++;
          env.note($sformatf("byte completed by the pins' fall dropped from a cut packet, %0d left",
                             env.peer.rx_length[slot]));
        end
      end
    end
  endtask

  // Node bits

  // Decode the node's characters to predict when it next picks what to send
  function void watch_node();
    bit [1:0] pins = {env.vif.spw_d_i, env.vif.spw_s_i};
    real bit_ticks;
    int bits;
    if ($isunknown(pins) || (pins[1] ^ pins[0]) == node_x) return;
    node_x = pins[1] ^ pins[0];

    // Restart on a new NULL
    if (node_last_bit < 0 || env.tick - node_last_bit > 2 * SpwStartPeriod + 4) begin
      node_char_bits = 0;
      node_escaped = 0;
      node_fct = -1;
    end
    node_last_bit = env.tick;
    if (node_char_bits == 0 && !node_escaped) begin
      unit_start = env.tick;
      next_pick = -1;
    end

    if (node_char_bits == 1) node_flag = pins[1];
    if (node_char_bits == 2) node_code[1] = pins[1];
    if (node_char_bits == 3) node_code[0] = pins[1];
    node_char_bits++;

    // Predict the next pick
    bits = 0;
    if (node_char_bits == 2 && !node_flag) bits = SpwDataBits;
    if (node_char_bits == 4 && node_flag && !node_escaped) bits = node_code == 2'b11 ? 2 * SpwEopBits : SpwEopBits;
    bit_ticks = env.peer.state == vt_tb_spw_pkg::SpwNodeRun ? env.spw.run_period_ps / real'(Period) :
        env.spw.start_period_ps / real'(Period);
    if (bits != 0) next_pick = unit_start + longint'(real'(bits) * bit_ticks);

    // Note the node's first FCT
    if (node_char_bits == (node_flag ? SpwEopBits : SpwDataBits)) begin
      if (node_flag && node_code == 2'b00 && !node_escaped && node_fct < 0) node_fct = env.tick;
      node_escaped = node_flag && node_code == 2'b11 && !node_escaped;
      node_char_bits = 0;
    end
  endfunction

  // Port bits

  // Queue the port's bits. A bit is decoded once another follows it and timed once two do, because
  // the fall of the pins at a transmitter reset can look like one more bit.
  function void watch_bits();
    bit [1:0] pins = {env.vif.spw_d_o, env.vif.spw_s_o};
    if (last_bit >= 0 && env.tick - last_bit > SpwMaxPeriod + 10) begin
      end_segment();
      last_bit = -1;
    end
    if ($isunknown(pins) || (pins[1] ^ pins[0]) == bit_x) return;
    bit_x = pins[1] ^ pins[0];
    if (last_bit < 0) first_bit = env.tick;
    last_bit = env.tick;
    bit_ticks.push_back(env.tick);
    bit_early.push_back(node_fct < 0);
    bit_values.push_back(pins[1]);
    if (bit_values.size() == 2) take_bit();
    if (bit_ticks.size() == 3) begin
      judge_bit(int'(bit_ticks[1] - bit_ticks[0]));
      void'(bit_ticks.pop_front());
      void'(bit_early.pop_front());
    end
  endfunction

  // Check a bit period: 48 ticks before Run and the set period in Run. The port enters Run on a
  // received FCT, so a Run bit that starts before the node's first FCT has left is early.
  function void judge_bit(int length);
    if (first_lengths.size() < 8) first_lengths.push_back(length);
    if (!in_run_bits && length == SpwStartPeriod) begin
      start_bits++;
    end else if (length == run_ticks) begin
      if (bit_early[0])
        env.err($sformatf("port bit of %0d ticks, the Run period, from tick %0d, before the node's first FCT", length,
                          bit_ticks[0]));
      in_run_bits = 1;
      run_bits++;
    end else begin
      env.err($sformatf("port bit of %0d ticks from tick %0d, after %0d bits of 48 ticks and %0d of %0d", length,
                        bit_ticks[0], start_bits, run_bits, run_ticks));
    end
  endfunction

  // Decode the port's characters. A data character after an ESC is a time code, not part of a packet.
  function void take_bit();
    bit value = bit_values.pop_front();
    if (char_bits == 1) begin
      char_flag = value;
      if (!value && !packet_open && !escaped) begin
        packet_open = 1;
        packet_bytes = 0;
      end
    end
    if (char_bits == 2) char_code[1] = value;
    if (char_bits == 3) char_code[0] = value;
    char_bits++;
    if (char_bits == (char_flag ? SpwEopBits : SpwDataBits)) begin
      if (!char_flag && !escaped) packet_bytes++;
      else if (char_code == 2'b01 || char_code == 2'b10) packet_open = 0;
      else if (char_code == 2'b00 && !escaped) fcts++;
      escaped = char_flag && char_code == 2'b11;
      char_bits = 0;
    end
  endfunction

  // Close a transmitter run. Its last change is a bit only if it came a whole period after the one
  // before, and otherwise the fall of the pins.
  //
  // A packet counts as started once the first bit of its first character is on the pins, and with a
  // message waiting and the start-up FCTs sent, a character that shows only its parity bit begins
  // one. The link scoreboard names a packet by its sequence number and misses a packet cut before
  // it, so mark the message as started here, or its next packet would not count as sent again.
  function void end_segment();
    if (bit_values.size() == 1 && bit_ticks.size() == 2 &&
        bit_ticks[1] - bit_ticks[0] == (in_run_bits ? run_ticks : SpwStartPeriod))
      take_bit();
    if (cut_seq >= 0 && ((packet_open && packet_bytes < 4) ||
                         (!packet_open && char_bits == 1 && !escaped && fcts >= SpwStartFcts))) begin
      env.spw.started[32'(cut_seq)] = 1;
      marked++;
      env.note($sformatf("packet of message %0d cut after %0d bytes on the pins", cut_seq,
                         packet_open ? packet_bytes : 0));
    end
    if (run_bits != 0 && start_bits < SpwStartBits) begin
      string lengths = "";
      foreach (first_lengths[i]) lengths = {lengths, $sformatf(" %0d", first_lengths[i])};
      env.err($sformatf("port reached Run after %0d bits of 48 ticks, its bits from tick %0d lasting%s ticks", start_bits,
                        first_bit, lengths));
    end
    if (start_bits + run_bits != 0) segments++;
    if (run_bits != 0) run_segments++;
    start_bits_total += start_bits;
    run_bits_total += run_bits;
    start_bits = 0;
    run_bits = 0;
    in_run_bits = 0;
    char_bits = 0;
    escaped = 0;
    fcts = 0;
    packet_open = 0;
    bit_ticks.delete();
    bit_values.delete();
    bit_early.delete();
    first_lengths.delete();
  endfunction

  // Report the pins and the lags
  function void report_errors();
    string lags = "";
    for (int k = 0; k < SpwKinds; k++)
      if (lag_count[k] != 0)
        lags = {lags, $sformatf(" %s %0d to %0d", kind_name(k), lag_min[k], lag_max[k])};
    env.note($sformatf("port bits: %0d transmitter runs, %0d of them in Run, %0d bits at 48 ticks and %0d at the Run period",
                       segments, run_segments, start_bits_total + start_bits, run_bits_total + run_bits));
    if (lags != "") env.note({"ticks from the node's erroneous character to the pins' fall:", lags});
    if (marked + trimmed != 0)
      env.note($sformatf("%0d packets cut inside their sequence number, %0d bytes dropped from cut packets", marked,
                         trimmed));
  endfunction

  // Errors

  // Inject now and wait for the pins to fall, returning the tick of the fall or -1. The node fires on
  // its next pick, given when the test knows it.
  task error_now(int kind, output longint fall, input longint pick = -1);
    longint stops = env.spw.stops;
    env.spw.inject(node_kind(kind), 0);
    await_error(kind, stops, fall, pick);
  endtask

  // Wait for the pins to fall after an error of the node, then tell the model of it and record the lag
  task await_error(int kind, longint stops, output longint fall, input longint pick);
    longint at = env.tick;
    longint took;
    wait_for("stops", stops + 1, lag_high(kind) + 2000);
    if (env.spw.stops == stops) begin
      env.err($sformatf("no exit from Run after a %s error injected on tick %0d", kind_name(kind), at));
      fall = -1;
      return;
    end
    while (stops_seen != env.spw.stops) env.wait_ticks(1);
    fall = fall_tick;
    injected[kind]++;
    vt_model_spw_event(env.c(count_name(kind)), env.spw.stop_lo - SpwPinLag, env.spw.stop_hi);

    // Record the lag
    if (pick < 0) return;
    took = fall - pick;
    if (lag_min[kind] < 0 || took < lag_min[kind]) lag_min[kind] = took;
    if (took > lag_max[kind]) lag_max[kind] = took;
    lag_sum[kind] += real'(took);
    lag_count[kind]++;
  endtask

  // Wait for every link message to be sent whole and finished
  task settle_link(longint limit = 60_000);
    longint start = env.tick;
    while (env.spw.waiting() || vt_model_spw_next() >= 0 || !env.spw.in_run) begin
      env.wait_ticks(8);
      if (env.tick - start > limit) begin
        env.err("link messages still waiting");
        return;
      end
    end
    env.wait_tick(env.spw.last_eop + SpwGuard + 20);
  endtask

  // Sweep

  // Find the first tick of character c of two packets sent back to back from a_start: 0 to 24 the
  // first, 25 to 49 the second and 50 the character after its EOP
  function longint char_start(longint a_start, int c);
    longint packet_ticks = longint'(SpwMessageBytes * SpwDataBits + SpwEopBits) * run_ticks;
    int k = c % SpwPacketChars;
    return a_start + longint'(c / SpwPacketChars) * packet_ticks + longint'(k * SpwDataBits) * run_ticks;
  endfunction

  // Put one error on a pair of messages, aimed at a position of the second packet (25 is the
  // character after its EOP) or at guard ticks after its EOP. Returns the position reached, or -1.
  task trial(int kind, int position, int guard, output int reached_position);
    int unsigned chars0;
    int unsigned first_seq;
    longint a_start;
    longint low;
    longint high;
    longint pick;
    longint fall;
    longint eop[2];
    longint deadline;
    int n;

    reached_position = -1;
    for (int pair = 0; pair < SpwAimPairs; pair++) begin
      chars0 = env.spw.nchars;
      deadline = env.tick + 4000;
      void'(requests(2, 80, 120));
      while (env.spw.nchars == chars0 && env.tick < deadline) env.wait_ticks(1);
      if (env.spw.nchars == chars0) begin
        env.err("pair of packets never started");
        return;
      end
      first_seq = 32'(vt_model_spw_next());
      a_start = env.tick - (SpwDataBits - 1) * run_ticks;

      // Set the window of the fall, in which the node has taken every character before the aimed one
      if (position >= 0) begin
        low = char_start(a_start, SpwPacketChars + position) - run_ticks + 3;
        high = position < SpwPacketChars ? char_start(a_start, SpwPacketChars + position + 1) - run_ticks - 2 :
            low + 2 * SpwEopBits * run_ticks - 5;
      end else begin
        low = char_start(a_start, 2 * SpwPacketChars - 1) + (SpwEopBits - 1) * run_ticks + guard - 15;
        high = low + 30;
      end

      // Arm on the node character that lands in it, or let the pair pass. The node picks at any
      // time within a tick, so a pick due on the next tick may already have passed.
      pick = -1;
      while (env.tick < high) begin
        env.wait_ticks(1);
        if (next_pick <= env.tick + 1 || next_pick == pick) continue;
        if (next_pick + lag(kind) > high) break;
        if (next_pick + lag(kind) >= low) begin
          pick = next_pick;
          break;
        end
        pick = next_pick;
      end
      if (pick < 0 || pick + lag(kind) < low || pick + lag(kind) > high) begin
        passed_pairs++;
        settle_link();
        continue;
      end

      trials++;
      error_now(kind, fall, pick);
      if (fall < 0) return;

      // Find the position reached
      n = int'(chars_at_fall - chars0);
      reached_position = n < SpwPacketChars ? -1 :
          (n > 2 * SpwPacketChars ? SpwPacketChars : n - SpwPacketChars);
      for (int i = 0; i < 2; i++) eop[i] = eop_of.exists(first_seq + i) ? eop_of[first_seq+i] : -1;
      env.note($sformatf("%s error aimed at %s (ticks %0d to %0d from node character %0d), pins fell on tick %0d after %0d characters of the pair%s",
                         kind_name(kind), position >= 0 ? $sformatf("position %0d", position) :
                         $sformatf("%0d ticks after the EOP", guard), low, high, pick, fall, n,
                         eop[1] >= 0 ? $sformatf(", %0d ticks after the second EOP", fall - eop[1]) : ""));
      wait_run();
      settle_link();

      check_repeats(first_seq, eop);
      read_counts();
      return;
    end
    env.note($sformatf("no node character could put a %s error at %s in %0d pairs", kind_name(kind),
                       position >= 0 ? $sformatf("position %0d", position) : $sformatf("%0d ticks after the EOP", guard),
                       SpwAimPairs));
  endtask

  // Check how often each message of a pair arrived against the exit's span
  function void check_repeats(int unsigned first_seq, longint eop[2]);
    for (int i = 0; i < 2; i++) begin
      int unsigned seq = first_seq + i;
      int copies = env.spw.copies.exists(seq) ? env.spw.copies[seq] : 0;
      int expected;
      if (eop[i] >= 0 && eop[i] + SpwGuard >= env.spw.stop_lo && eop[i] + SpwGuard <= env.spw.stop_hi) continue;
      expected = (eop[i] >= 0 && eop[i] + SpwGuard > env.spw.stop_hi) ? 2 : 1;
      resent_expected += expected - 1;
      if (copies != expected)
        env.err($sformatf("message %0d (EOP on %0d, exit on %0d to %0d) arrived whole %0d times, expected %0d", seq,
                          eop[i], env.spw.stop_lo, env.spw.stop_hi, copies, expected));
    end
  endfunction

  // Time codes at the error points

  // Note the first bit of every unit the port sends, a character that does not follow a lone ESC
  function void watch_units();
    if ($isunknown({env.vif.spw_d_o, env.vif.spw_s_o})) return;
    void'(unit_chars.take(env.tick, env.vif.spw_d_o, env.vif.spw_s_o));
    if (env.spw.stops != unit_stops) begin
      unit_stops = env.spw.stops;
      tell_unit_cut();
    end
    if (unit_chars.last_bit != env.tick || unit_chars.bits != 1 || unit_chars.escaped) return;
    unit_starts.push_back(env.tick);
    if (unit_starts.size() > 16) void'(unit_starts.pop_front());
  endfunction

  // When the fall of the pins ends the first character of a unit as its fourth bit, the link scoreboard
  // sees a whole control character and tells the model of no code. That unit can be a code cut in its
  // ESC, so tell the model so before it settles the waiting code.
  function void tell_unit_cut();
    if (unit_chars.last != env.spw.last_change || unit_chars.after_esc || unit_chars.kind inside {SpwCharData, SpwCharEsc})
      return;
    vt_model_spw_tc_cut(unit_chars.first);
    units_cut++;
    env.note($sformatf("unit from tick %0d cut in its first character by the fall of the pins on %0d", unit_chars.first,
                       env.spw.last_change));
  endfunction

  // Tell what became of the code of the strobe on s when the pins fell. The port sends a waiting code
  // ahead of every other unit, so the first unit it starts after the strobe is the code. A unit that
  // starts within 4 ticks of the strobe may have been chosen before the code waited.
  function int code_outcome(longint s, longint fall, longint exit_from, longint whole0);
    if (env.spw.tc_port_codes != whole0) return SpwCodeWhole;
    foreach (unit_starts[i])
      if (unit_starts[i] >= s + 2 && unit_starts[i] < fall)
        return unit_starts[i] <= s + 5 ? SpwCodeUnclear : SpwCodeInFlight;
    return s + 1 < exit_from ? SpwCodeWaiting : SpwCodeLate;
  endfunction

  // Ticks from the first bit of the node's erroneous character at the port's first flop to the first tick
  // on which the specification lets the port find the error: the flag after a wrong parity bit, the last
  // bit of ESC EOP, or 408 ticks after the code's last bit
  function longint detect_ticks(int kind);
    case (kind)
      SpwKindParity: return SpwSweepNodeTicks;
      SpwKindEscape: return (2 * SpwEopBits - 1) * SpwSweepNodeTicks;
      default: return SpwDisconnect - SpwSweepNodeTicks;
    endcase
  endfunction

  function string outcome_name(int outcome);
    case (outcome)
      SpwCodeWaiting: return "waiting";
      SpwCodeInFlight: return "in flight";
      SpwCodeWhole: return "sent whole";
      SpwCodeLate: return "queued after the exit";
      default: return "unclear";
    endcase
  endfunction

  // Codes of the transmit side by outcome in the model: sent, lost, either
  function void model_codes(output longint codes[3]);
    for (int i = 0; i < 3; i++) codes[i] = vt_model_spw_tc_codes(i);
  endfunction

  // Read the time-code registers, each checked by the model
  task read_time_codes(output bit [31:0] rx);
    string names[$] = '{"SPW_TC_TX", "SPW_TC_RX", "SPW_TC_COUNT0", "SPW_TC_COUNT1", "SPW_TC_COUNT2"};
    bit [31:0] v[5];
    foreach (names[i]) env.reg_rd(names[i], v[i]);
    env.note($sformatf("time codes: tx %h, rx %h, counts %h %h %h", v[0], v[1], v[2], v[3], v[4]));
    rx = v[1];
  endtask

  // Put one error on a pair of messages as trial does, with the port's code waiting or in flight when the
  // pins fall and the node's code on tick at, just ahead of its erroneous character. A parity error is
  // requested with the code, so that the node logs the code's next flag as bad, and the other kinds are
  // armed on the character after the code.
  task trial_codes(int kind, int position, int guard, int wanted, output int reached_position, output int outcome);
    int unsigned chars0;
    int unsigned first_seq;
    longint a_start;
    longint deadline;
    longint boundary;
    longint length;
    longint point;
    longint nulls;
    longint low;
    longint high;
    longint aim;
    longint strobe;
    longint exit_from;
    longint pick;
    longint at;
    longint stops;
    longint fall;
    longint whole0;
    longint eop[2];
    longint codes0[3];
    longint codes1[3];
    bit [31:0] rx;
    int n;

    reached_position = -1;
    outcome = -1;
    for (int pair = 0; pair < SpwAimPairs; pair++) begin
      chars0 = env.spw.nchars;
      deadline = env.tick + 4000;
      void'(requests(2, 80, 120));
      while (env.spw.nchars == chars0 && env.tick < deadline) env.wait_ticks(1);
      if (env.spw.nchars == chars0) begin
        env.err("pair of packets never started");
        return;
      end
      first_seq = 32'(vt_model_spw_next());
      a_start = env.tick - (SpwDataBits - 1) * run_ticks;

      // Find the unit of the port that the error falls in. NULLs follow the second EOP back to back.
      if (position >= 0) begin
        boundary = char_start(a_start, SpwPacketChars + position);
        length = position < SpwMessageBytes ? SpwDataBits : (position == SpwMessageBytes ? SpwEopBits : 2 * SpwEopBits);
        length *= run_ticks;
        point = -1;
      end else begin
        nulls = char_start(a_start, 2 * SpwPacketChars);
        point = nulls - run_ticks + guard;
        length = 2 * SpwEopBits * run_ticks;
        boundary = point - (wanted == SpwCodeWaiting ? 48 : 45);
        boundary = nulls + (boundary - nulls + length - 1) / length * length;
      end

      // Place the fall inside that unit with the code waiting since its start and its strobe before the
      // earliest exit, or inside a code that starts the unit, whose strobe comes 10 ticks before it
      if (wanted == SpwCodeWaiting) begin
        low = boundary + 5 + lag(kind) - detect_ticks(kind);
        if (low < boundary + 10) low = boundary + 10;
        high = boundary + length - run_ticks - 2;
      end else begin
        low = boundary + 8;
        high = boundary + SpwCodeBits * run_ticks - 10;
      end
      if (point >= 0) begin
        if (low < point - 15) low = point - 15;
        if (high > point + 15) high = point + 15;
      end
      if (high < low) high = low;
      aim = low + longint'(env.rng.range(0, int'(high - low)));
      pick = aim - lag(kind);
      at = pick - SpwCodeBits * SpwSweepNodeTicks;
      exit_from = pick + detect_ticks(kind);
      strobe = boundary - 11;
      if (wanted == SpwCodeWaiting) begin
        high = aim - 7 < exit_from - 3 ? aim - 7 : exit_from - 3;
        strobe = boundary + 2 + (high > boundary + 2 ? longint'(env.rng.range(0, int'(high - boundary - 2))) : 0);
      end
      if (at < env.tick + 100 || strobe < env.tick + 8) begin
        passed_pairs++;
        settle_link();
        continue;
      end

      // Send the strobe and the node's code, and arm the error
      trials++;
      stops = env.spw.stops;
      whole0 = env.spw.tc_port_codes;
      model_codes(codes0);
      env.pps_at(strobe - 3);
      node_tc_requests.push_back('{node_value, at, kind == SpwKindParity, 1'b0});
      node_codes_sent++;
      env.wait_tick(at - 6);
      if (kind != SpwKindParity) env.spw.inject(node_kind(kind), 1);
      await_error(kind, stops, fall, at + SpwCodeBits * SpwSweepNodeTicks);
      if (fall < 0) return;
      outcome = code_outcome(strobe, fall, exit_from, whole0);
      code_outcomes[outcome]++;

      // Find the position reached
      n = int'(chars_at_fall - chars0);
      reached_position = n < SpwPacketChars ? -1 :
          (n > 2 * SpwPacketChars ? SpwPacketChars : n - SpwPacketChars);
      for (int i = 0; i < 2; i++) eop[i] = eop_of.exists(first_seq + i) ? eop_of[first_seq+i] : -1;
      env.note($sformatf("%s error aimed at %s, pins fell on tick %0d (aimed at %0d) after %0d characters of the pair; port's code of the strobe on %0d %s, node's code %h from tick %0d",
                         kind_name(kind), position >= 0 ? $sformatf("position %0d", position) :
                         $sformatf("%0d ticks after the EOP", guard), fall, aim, n, strobe, outcome_name(outcome),
                         node_value, at));

      // Check the model's outcome of the port's code once the link is in ErrorReset
      while (env.peer.state != vt_tb_spw_pkg::SpwNodeConnecting && !env.spw.in_run && env.tick < fall + 40_000)
        env.wait_ticks(4);
      model_codes(codes1);
      if (outcome != SpwCodeUnclear &&
          (codes1[0] + codes1[1] + codes1[2] != codes0[0] + codes0[1] + codes0[2] + 1 ||
           (outcome inside {SpwCodeWaiting, SpwCodeLate} && codes1[1] == codes0[1]) ||
           (outcome == SpwCodeWhole && codes1[0] == codes0[0]) || (outcome == SpwCodeInFlight && codes1[1] != codes0[1])))
        env.err($sformatf("port's code %s at the fall, the model has %0d more sent, %0d lost and %0d either",
                          outcome_name(outcome), codes1[0] - codes0[0], codes1[1] - codes0[1], codes1[2] - codes0[2]));

      // Strobe again while the link starts, before or after its Run, and let its code go before the next pair
      restart_strobes++;
      strobe = env.tick + longint'(env.rng.range(4, 700));
      env.pps_at(strobe - 3);
      env.wait_tick(strobe + 300);
      wait_run();
      settle_link();
      while (vt_model_spw_tc_codes(3) != 0 && env.tick < strobe + 40_000) env.wait_ticks(16);
      model_codes(codes0);
      restart_sent += int'(codes0[0] - codes1[0]);
      restart_lost += int'(codes0[1] - codes1[1]);

      check_repeats(first_seq, eop);
      read_counts();
      read_time_codes(rx);
      node_value = 8'((rx[5:0] + 1) & 6'h3F);
      return;
    end
    env.note($sformatf("no pair could take a %s error at %s in %0d pairs", kind_name(kind),
                       position >= 0 ? $sformatf("position %0d", position) : $sformatf("%0d ticks after the EOP", guard),
                       SpwAimPairs));
  endtask

  // Sweep errors of each kind over the positions of a packet and across the guard time
  task sweep();
    int positions = arg("+POSITIONS", SpwPacketChars + 1);
    int guard_points = arg("+GUARDS", SpwGuardPoints);
    int offsets[SpwGuardPoints] = '{100, 1000, 2500, 3350, SpwGuard + 50};
    int kinds[3] = '{SpwKindParity, SpwKindEscape, SpwKindDisconnect};
    int got;
    int outcome;
    int missing = 0;
    int guards_missed = 0;
    bit [31:0] rx;
    vt_image img = link_image(64);

    // Start at 5 ticks a bit, the node at 4
    run_ticks = 5;
    env.configure(img);
    env.spw.run_period_ps = real'(SpwSweepNodeTicks * Period);
    start_link(run_ticks, 2);

    // Make the port the time master. FLY_PERIOD keeps its reset value, so only the test's PPS strobes step it.
    if (time_codes) begin
      env.reg_wr("SPW_TC_CTRL", env.c("SPW_TC_MASTER"));
      env.note("time codes at every error point: the port's code waiting or in flight, the node's code ahead of the error");
    end

    // Sweep each kind
    foreach (kinds[i]) begin
      int kind = kinds[i];
      int order[$];
      int chosen[$];

      // Draw the positions
      for (int p = 0; p <= SpwPacketChars; p++) order.push_back(p);
      if (positions <= SpwPacketChars)
        for (int p = 0; p < order.size(); p++) begin
          int j = env.rng.range(p, order.size() - 1);
          int t = order[p];
          order[p] = order[j];
          order[j] = t;
        end
      for (int p = 0; p < positions && p < order.size(); p++) chosen.push_back(order[p]);

      // Aim at each position, twice more when missed
      for (int pass = 0; pass < 3; pass++)
        foreach (chosen[p])
          if (!time_codes && !reached[kind][chosen[p]]) begin
            trial(kind, chosen[p], 0, got);
            if (got >= 0) reached[kind][got] = 1;
            if (got >= 0 && got != chosen[p])
              env.note($sformatf("%s error aimed at position %0d reached %0d", kind_name(kind), chosen[p], got));
          end else if (time_codes) begin
            for (int w = SpwCodeWaiting; w <= SpwCodeInFlight; w++)
              if (!code_reached[kind][chosen[p]][w]) begin
                trial_codes(kind, chosen[p], 0, w, got, outcome);
                if (got >= 0) reached[kind][got] = 1;
                if (got >= 0 && outcome inside {SpwCodeWaiting, SpwCodeInFlight}) code_reached[kind][got][outcome] = 1;
                if (got != chosen[p] || outcome != w)
                  env.note($sformatf("%s error aimed at position %0d with the port's code %s reached %0d with it %s",
                                     kind_name(kind), chosen[p], outcome_name(w), got, outcome_name(outcome)));
              end
          end
      foreach (chosen[p])
        if (!reached[kind][chosen[p]]) begin
          missing++;
          env.err($sformatf("no %s error reached position %0d", kind_name(kind), chosen[p]));
        end else if (time_codes) begin
          for (int w = SpwCodeWaiting; w <= SpwCodeInFlight; w++)
            if (!code_reached[kind][chosen[p]][w]) begin
              missing++;
              env.err($sformatf("no %s error reached position %0d with the port's code %s", kind_name(kind), chosen[p],
                                outcome_name(w)));
            end
        end

      // Aim at the guard points
      order = {};
      for (int g = 0; g < SpwGuardPoints; g++) order.push_back(g);
      for (int g = 0; g < guard_points && g < SpwGuardPoints; g++) begin
        int j = guard_points < SpwGuardPoints ? env.rng.range(g, SpwGuardPoints - 1) : g;
        int t = order[g];
        order[g] = order[j];
        order[j] = t;
        if (!time_codes) trial(kind, -1, offsets[order[g]], got);
        else
          for (int w = SpwCodeWaiting; w <= SpwCodeInFlight; w++) begin
            outcome = -1;
            for (int attempt = 0; attempt < 3 && outcome != w; attempt++)
              trial_codes(kind, -1, offsets[order[g]], w, got, outcome);
            if (outcome != w) begin
              guards_missed++;
              env.err($sformatf("no %s error %0d ticks after the EOP with the port's code %s", kind_name(kind),
                                offsets[order[g]], outcome_name(w)));
            end
          end
      end
    end

    // Drain and report
    env.drain();
    read_counts();
    env.note($sformatf("%0d trials, %0d pairs let pass, %0d packets expected again, %0d repeats seen, %0d positions missed",
                       trials, passed_pairs, resent_expected, env.spw.repeats, missing));
    if (time_codes) begin
      read_time_codes(rx);
      env.note($sformatf("%0d node codes ahead of the errors; port's codes at the falls: %0d waiting, %0d in flight, %0d sent whole, %0d queued after the exit, %0d unclear; %0d guard points missed",
                         node_codes_sent, code_outcomes[SpwCodeWaiting], code_outcomes[SpwCodeInFlight],
                         code_outcomes[SpwCodeWhole], code_outcomes[SpwCodeLate], code_outcomes[SpwCodeUnclear],
                         guards_missed));
      env.note($sformatf("%0d strobes while the link started again, %0d of their codes sent and %0d lost; %0d units cut in their first character told to the model",
                         restart_strobes, restart_sent, restart_lost, units_cut));
      if (vt_model_spw_tc_codes(3) != 0) env.err($sformatf("%0d time codes still waiting", vt_model_spw_tc_codes(3)));
    end
    stop_link();
  endtask

  // Restart after errors in Run at the fastest rate
  task restart_rate();
    int kinds[3] = '{SpwKindParity, SpwKindDisconnect, SpwKindEscape};
    vt_image img = link_image(64);
    longint fall;
    int runs;

    run_ticks = SpwMinPeriod;
    env.configure(img);
    start_link(run_ticks, 2);

    // Cut a packet with each kind, then wait for Run
    foreach (kinds[i]) begin
      int unsigned chars0 = env.spw.nchars;
      int mid = env.rng.range(2, 3 * SpwPacketChars - 4);
      longint deadline = env.tick + 4000;
      void'(requests(3, 150, 250));
      while (env.spw.nchars < chars0 + mid && env.tick < deadline) env.wait_ticks(1);
      env.note($sformatf("%s error after %0d characters", kind_name(kinds[i]), env.spw.nchars - chars0));
      runs = run_segments;
      error_now(kinds[i], fall);
      wait_run();
      settle_link();
      if (run_segments != runs + 1) env.err("the transmitter run before the error was not in Run");
    end

    // Drain and count the runs
    env.drain();
    read_counts();
    stop_link();
    env.wait_ticks(SpwMaxPeriod + 20);
    if (run_segments < 4) env.err($sformatf("%0d transmitter runs reached Run, expected 4", run_segments));
  endtask

  // Write SPW_RATE above 240 and below 2, in an order drawn by seed
  task rate_limits();
    int values[4] = '{241, 255, 0, 1};
    vt_image img = link_image(64);
    for (int i = 0; i < 3; i++) begin
      int j = env.rng.range(i, 3);
      int t = values[i];
      values[i] = values[j];
      values[j] = t;
    end
    env.configure(img);
    foreach (values[i]) begin
      int period = values[i] > SpwMaxPeriod ? SpwMaxPeriod : (values[i] < SpwMinPeriod ? SpwMinPeriod : values[i]);
      int packets = period == SpwMaxPeriod ? 1 : 2;
      longint bits0;
      longint whole0 = env.spw.whole;
      bit [31:0] v;

      // Write the rate and read it back
      env.note($sformatf("SPW_RATE %0d, bit period %0d ticks in Run", values[i], period));
      env.reg_wr("SPW_RATE", values[i]);
      env.reg_rd("SPW_RATE", v);
      if (v != values[i]) env.err($sformatf("SPW_RATE reads %0d after %0d was written", v, values[i]));

      // Start the link at the clamped period
      run_ticks = period;
      env.spw.peer_enable = 1;
      env.spw.expect_run_ticks = period;
      env.spw.apply();
      env.reg_wr("SPW_CTRL", ctrl_word(1, 2));
      wait_run();

      // Send packets and count their bits
      bits0 = run_bits_total + run_bits;
      void'(requests(packets, 100, 200));
      wait_for("whole", whole0 + packets, longint'(packets) * 300 * period + 20_000);
      env.reg_rd("SPW_RATE", v);
      if (v != values[i]) env.err($sformatf("SPW_RATE reads %0d in Run after %0d was written", v, values[i]));
      bits0 = run_bits_total + run_bits - bits0;
      env.note($sformatf("%0d bits of %0d ticks in Run for %0d packets", bits0, period, packets));
      if (bits0 < longint'(packets) * (SpwMessageBytes * SpwDataBits + SpwEopBits))
        env.err($sformatf("%0d bits of %0d ticks for %0d packets", bits0, period, packets));
      stop_link();
    end
    env.drain();
    read_counts();
  endtask

  // Throughput

  // Check for a guard time that could end between the fall of the pins and the link scoreboard's
  // notice of it, 51 ticks of silence later. The injector waits while one could.
  function bit guard_end_near(int kind);
    foreach (recent_eops[i]) begin
      longint finish = recent_eops[i] + SpwGuard;
      if (finish >= env.tick + lag_low(kind) - 20 && finish <= env.tick + lag_high(kind) + SpwStartPeriod + 40)
        return 1;
    end
    return 0;
  endfunction

  // Inject an error of a random kind at a random tick every gap_min to gap_max whole packets
  task inject_errors(int gap_min, int gap_max);
    longint fall;
    while (!traffic_done) begin
      longint target = env.spw.whole + env.rng.range(gap_min, gap_max);
      int kind = int'(env.rng.below(SpwKinds));
      while (env.spw.whole < target && !traffic_done) env.wait_ticks(16);
      if (traffic_done) break;
      injector_busy = 1;
      env.wait_ticks(env.rng.range(0, 2000));
      while (!env.spw.in_run || guard_end_near(kind)) env.wait_ticks(4);
      env.note($sformatf("%s error after %0d whole packets", kind_name(kind), env.spw.whole));
      error_now(kind, fall);
      wait_run();
      injector_busy = 0;
    end
  endtask

  // Run Poisson requests at 250 kHz on the link alone, under link errors
  task throughput_errors();
    int count = arg("+REQUESTS", 60);
    int gap_min = arg("+ERROR_GAP_MIN", 50);
    int gap_max = arg("+ERROR_GAP_MAX", 200);
    int total = 0;
    vt_image img = new();
    bit [31:0] dead;
    bit [31:0] lost;
    longint start;

    run_ticks = arg("+RATE", 5);
    img.randomize_legal(env.rng, 960, 960, 0.05, 0.0);
    img.set_busy_enables(0);
    for (int w = 0; w < 256; w++) img.set_entry(w, 16'h0001);
    img.set_engine(0, 0, 3, 0);
    img.set_menu(8'hFF, 4'hF);
    env.configure(img);
    env.rec.ready_prob = 0.75;
    env.acc.ready_prob = 0.9;
    start_link(run_ticks, 2);
    strobe_counts(dead, lost);
    start = env.tick;

    // Inject beside the traffic. The node sends no time codes here, because an error it injects on the
    // character after one would change whether the port takes it.
    if ($test$plusargs("TIME_CODES")) time_codes_on(6000, 0);
    fork
      inject_errors(gap_min, gap_max);
    join_none
    env.traffic(1920.0, env.tick + longint'(count) * 1920);
    traffic_done = 1;
    while (injector_busy) env.wait_ticks(16);
    if ($test$plusargs("TIME_CODES")) time_codes_off();

    // Drain and report
    env.drain(400_000);
    strobe_counts(dead, lost);
    foreach (injected[k]) total += injected[k];
    env.note($sformatf("%0d Poisson requests, %0d accepts over %0d ticks at a bit period of %0d ticks", env.events,
                       env.accepts, env.tick - start, run_ticks));
    env.note($sformatf("%0d link errors (%0d parity, %0d escape, %0d disconnect, %0d credit)", total,
                       injected[SpwKindParity], injected[SpwKindEscape], injected[SpwKindDisconnect],
                       injected[SpwKindCredit]));
    env.note($sformatf("link: %0d whole packets, %0d cut, %0d repeats; Fifo dead %0d ticks (%0.3f%%), %0d requests lost to Fifo",
                       env.spw.whole, env.spw.cut, env.spw.repeats, dead, 100.0 * real'(dead) / real'(env.tick - start),
                       lost));
    if (total == 0) env.err("no link error injected");
    read_counts();
    stop_link();
  endtask
endclass
