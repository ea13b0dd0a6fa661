// SpaceWire time codes

// Node bit period in Run of the time-code tests, and the node's start period of the start race
localparam int TcNodeTicks = 6;
localparam int TcRaceNodeTicks = 4;

// Bits from the first bit of a code's ESC to the flag of the character after it
localparam int TcFlagBits = 15;

// Ticks from the flag after a received code to the tick it is taken, and from there to its interrupt bit
localparam int TcTakeLag = 3;
localparam int TcIrqLag = 2;

// A link enabled on tick w is in Started from w + 1 after it has been out of reset and idle this long
localparam int TcIdleTicks = 9300;

// Bits of a NULL, and the port's link states as SPW_STATUS codes them
localparam int TcNullBits = 8;
localparam int TcErrorReset = 0;
localparam int TcErrorWait = 1;
localparam int TcReady = 2;
localparam int TcStarted = 3;
localparam int TcConnecting = 4;
localparam int TcResetTicks = 3072;

// Ways of sending codes with the port out of Run: Ready then ErrorWait, Started, and Connecting
localparam int TcOutOfRunWays = 3;

class vt_spw_time_test extends vt_spw_test;
  // codes the node sends next, strobes seen, and codes sent with the port out of Run by way
  byte unsigned next_code;
  longint strobes_seen;
  int out_of_run_done[TcOutOfRunWays];

  function new(vt_env env, string name);
    super.new(env, name);
  endfunction

  task run();
    env.note($sformatf("%s: SpaceWire time-code test", name));
    env.spw.run_period_ps = real'(TcNodeTicks * Period);
    case (name)
      "spw_tc_receive": receive();
      "spw_tc_send": send();
      "spw_tc1_start_race": start_race();
      "spw_tc2_late_pps": late_pps();
      "spw_tc3_close_strobes": close_strobes();
      "spw_tc4_wait": wait_bound();
      "spw_tc5_reserved": reserved();
      "spw_tc6_parity": parity_after();
      "spw_tc_random": random_codes();
      default: env.err($sformatf("no SpaceWire time-code test %s", name));
    endcase
    settle_codes();
    read_codes();
    settle_reads();
    if (vt_model_spw_tc_codes(3) != 0) env.err($sformatf("%0d time codes still waiting", vt_model_spw_tc_codes(3)));
    env.note($sformatf("%0d codes cut by a link exit, %0d of them never shown by a read as sent or lost",
                       vt_model_spw_tc_codes(2), vt_model_spw_tc_codes(5)));
  endtask

  // Helpers

  // Every register of the time codes, each checked by the model, and writes to the read-only ones refused
  task read_codes();
    string names[$] = '{"SPW_TC_CTRL", "SPW_TC_TX", "SPW_TC_RX", "SPW_TC_TIME_LO", "SPW_TC_TIME_HI", "SPW_TC_CODE",
                        "SPW_TC_COUNT0", "SPW_TC_COUNT1", "SPW_TC_COUNT2"};
    bit [31:0] v[9];
    foreach (names[i]) env.reg_rd(names[i], v[i]);
    env.note($sformatf("time codes: ctrl %h, tx %h, rx %h, capture %h_%h code %h, counts %h %h %h", v[0], v[1], v[2],
                       v[4], v[3], v[5], v[6], v[7], v[8]));
    for (int i = 2; i < names.size(); i++) begin
      bit slverr;
      env.wr(env.c(names[i]), '1, slverr);
      if (!slverr) env.err($sformatf("write to read-only %s taken", names[i]));
    end
  endtask

  // Ask the node for a code whose ESC first reaches the port's flop on tick at, or at its next character
  // with at below 0, and wait until the node has logged it with the flag after it
  task node_code(byte unsigned code, longint at = -1, bit bad_parity = 0, bit in_packet = 0);
    longint count0 = env.spw.tc_node_codes;
    node_tc_requests.push_back('{code, at, bad_parity, in_packet});
    wait_node_code(count0, code);
  endtask

  task wait_node_code(longint count0, byte unsigned code);
    longint deadline = env.tick + 20_000;
    while (env.spw.tc_node_codes == count0 && env.tick < deadline) env.wait_ticks(1);
    if (env.spw.tc_node_codes == count0) env.err($sformatf("node time code %h never sent", code));
  endtask

  // A code the node sends on a tick a little ahead, then the wait until it is taken and its interrupt set
  task node_code_taken(byte unsigned code);
    node_code(code, env.tick + env.rng.range(150, 400));
    env.wait_tick(env.spw.tc_last_taken + TcIrqLag + 2);
  endtask

  // Clear the time-code interrupt, which the tests enable so that irq_o shows every tick
  task clear_irq();
    bit [31:0] v;
    env.reg_rd("IRQ_STATUS", v);
    env.reg_wr("IRQ_STATUS", env.c("IRQ_TIME_CODE"));
  endtask

  // Wait until every link message is finished, so that a link exit cuts none and sends none again
  task quiet_link(longint limit = 200_000);
    longint start = env.tick;
    env.drain();
    while (vt_model_spw_next() >= 0 && env.tick - start < limit) env.wait_ticks(16);
    env.wait_tick(env.spw.last_eop + SpwGuard + 20);
  endtask

  // Wait until no code waits in the model
  task settle_codes(longint limit = 40_000);
    longint start = env.tick;
    while (vt_model_spw_tc_codes(3) != 0 && env.tick - start < limit) env.wait_ticks(16);
  endtask

  // Wait until the model has judged every read of the counts, each against its own tick
  task settle_reads(longint limit = 40_000);
    longint start = env.tick;
    while (vt_model_spw_tc_codes(4) != 0 && env.tick - start < limit) env.wait_ticks(16);
    if (vt_model_spw_tc_codes(4) != 0) env.err($sformatf("%0d reads of the time-code counts never judged", vt_model_spw_tc_codes(4)));
  endtask

  // Read the sent and lost counts every gap ticks or as fast as the bus allows, for span ticks
  task count_reads(longint span, int gap = 1);
    longint stop = env.tick + span;
    bit [31:0] v;
    int reads = 0;
    while (env.tick < stop) begin
      env.reg_rd(reads % 2 == 0 ? "SPW_TC_COUNT1" : "SPW_TC_COUNT2", v);
      reads++;
      if (gap > 1) env.wait_ticks(gap);
    end
  endtask

  // Reads of the counts from a strobe until its code has had time to leave
  task count_reads_on_strobe(longint limit);
    longint s;
    bit flywheel;
    int p = env.spw.run_period();
    wait_strobe(env.tick, s, flywheel, limit);
    count_reads(3 + (24 * p > 48 + 11 * p ? 24 * p : 48 + 11 * p) + TcFlagBits * p + 40, p > 8 ? p / 4 : 1);
  endtask

  // The next strobe after the last one the model took, from the flywheel with period w
  function longint next_flywheel(int w);
    longint s;
    void'(vt_model_spw_tc_strobe(s));
    return s + longint'(w);
  endfunction

  // Wait for a strobe after the given tick; returns its tick and whether it came from the flywheel
  task wait_strobe(longint after, output longint s, output bit flywheel, input longint limit = 20_000);
    longint start = env.tick;
    flywheel = vt_model_spw_tc_strobe(s) != 0;
    while (s <= after && env.tick - start < limit) begin
      env.wait_ticks(1);
      flywheel = vt_model_spw_tc_strobe(s) != 0;
    end
    if (s <= after) env.err($sformatf("no strobe after tick %0d", after));
  endtask

  function bit [31:0] master(bit on);
    return on ? env.c("SPW_TC_MASTER") : 0;
  endfunction

  // Receiving

  // Valid ticks, out-of-step codes and the wrap of the counter, each followed by every register and the
  // interrupt, then a tick that arrives between the reads of SPW_TC_TIME_LO and SPW_TC_TIME_HI
  task receive();
    byte unsigned codes[$] = '{8'h01, 8'h02, 8'h03, 8'h0A, 8'h0B, 8'h3F, 8'h00, 8'h01, 8'h01, 8'h05};
    longint at;
    longint m;
    vt_image img = link_image(64);
    env.configure(img);
    env.reg_wr("IRQ_ENABLE", env.c("IRQ_TIME_CODE"));
    start_link(4, 2);
    void'(requests(4, 300, 600));
    foreach (codes[i]) begin
      node_code_taken(codes[i]);
      read_codes();
      clear_irq();
    end

    // The node's ESC reaches the flop on at, its last data bit on at + 13 periods and the next flag on
    // at + 15 periods, so the code is taken on m = at + 15 periods + 3
    for (int round = 0; round < 3; round++) begin
      at = env.tick + 300;
      m = at + TcFlagBits * TcNodeTicks + TcTakeLag;
      node_tc_requests.push_back('{8'(6 + 2 * round), at, 1'b0, 1'b0});
      read_on(m - 1, "SPW_TC_TIME_LO");
      read_on(m + 1, "SPW_TC_TIME_HI");
      read_on(m + 3, "SPW_TC_CODE");
      if (env.spw.tc_last_taken != m) env.err($sformatf("node code taken on %0d, not %0d", env.spw.tc_last_taken, m));
      env.note($sformatf("tick on %0d between the reads of SPW_TC_TIME_LO and SPW_TC_TIME_HI", m));
      read_codes();
      clear_irq();
      node_code_taken(8'(7 + 2 * round));
      read_codes();
      clear_irq();
    end
    env.drain();
    stop_link();
  endtask

  // TC5: codes with each reserved flag value between valid codes change only the last code and their count
  task reserved();
    vt_image img = link_image(64);
    env.configure(img);
    env.reg_wr("IRQ_ENABLE", env.c("IRQ_TIME_CODE"));
    start_link(4, 2);
    for (int value = 1; value < 5; value++) begin
      node_code_taken(8'(value));
      read_codes();
      clear_irq();
      for (int flags = 1; flags < 4; flags++) begin
        node_code_taken(8'(flags << 6 | (value + 1)));
        read_codes();
        node_code_taken(8'(flags << 6 | env.rng.below(64)));
        read_codes();
      end
    end
    node_code_taken(8'h05);
    read_codes();
    clear_irq();
    stop_link();
  endtask

  // TC6: a code whose next character has a wrong parity bit changes nothing, and the parity error takes
  // the link down. The same code once the link is back is a tick, or out of step.
  task parity_after();
    byte unsigned codes[$] = '{8'h02, 8'h02, 8'h09, 8'h03, 8'h43, 8'h04};
    vt_image img = link_image(64);
    env.configure(img);
    env.reg_wr("IRQ_ENABLE", env.c("IRQ_TIME_CODE"));
    start_link(4, 2);
    node_code_taken(8'h01);
    clear_irq();
    foreach (codes[i]) begin
      longint stops = env.spw.stops;
      if (i % 2 == 0) begin
        node_code(codes[i], env.tick + 200, 1);
        wait_for("stops", stops + 1, 4000);
        vt_model_spw_event(env.c("SPW_PARITY"), env.spw.stop_lo - SpwPinLag, env.spw.stop_hi);
        env.note($sformatf("code %h followed by a parity error, link down on %0d to %0d", codes[i], env.spw.stop_lo,
                           env.spw.stop_hi));
        read_codes();
        wait_run();
      end else begin
        node_code_taken(codes[i]);
        read_codes();
        clear_irq();
      end
    end
    read_counts();
    stop_link();
  endtask

  // Sending

  // The transmit counter on flywheel strobes, written on a strobe's access tick and the tick before,
  // and with the master enable cleared and set again
  task send();
    int w = 3000;
    bit slverr;
    longint s;
    bit flywheel;
    vt_image img = link_image(64);
    env.configure(img);
    start_link(4, 2);
    env.reg_wr("FLY_PERIOD", w);
    env.reg_wr("SPW_TC_CTRL", master(1));
    void'(requests(6, 500, 1500));
    for (int i = 0; i < 12; i++) begin
      s = next_flywheel(w);
      case (i % 4)
        1: begin
          env.wr_at(s, env.c("SPW_TC_TX"), env.rng.below(64), slverr);
          read_on(s + 2, "SPW_TC_TX");
        end
        2: begin
          env.wr_at(s - 1, env.c("SPW_TC_TX"), env.rng.below(64), slverr);
          read_on(s + 1, "SPW_TC_TX");
        end
        default: begin
          if (i % 4 == 3) env.wr_at(env.tick + env.rng.range(40, w / 2), env.c("SPW_TC_TX"), 32'hFFFF_FFC0 | env.rng.below(64), slverr);
          if (i % 2 == 0) read_on(s + 1, "SPW_TC_TX");
          else begin
            read_on(s, "SPW_TC_TX");
            read_on(s + 2, "SPW_TC_TX");
          end
        end
      endcase
      env.note($sformatf("flywheel strobe on %0d", s));
    end
    env.reg_wr("SPW_TC_CTRL", master(0));
    repeat (2) begin
      wait_strobe(env.tick, s, flywheel);
      read_on(s + 2, "SPW_TC_TX");
    end
    env.reg_wr("SPW_TC_CTRL", master(1));
    repeat (3) wait_strobe(env.tick, s, flywheel);
    settle_codes();
    read_codes();
    env.reg_wr("SPW_TC_CTRL", master(0));
    env.drain();
    stop_link();
  endtask

  // TC1: a strobe just before a link start. The node starts fast, so its FCT reaches the port while the
  // port may still finish its first NULL, and the port can be in Run before it has sent an FCT. Each
  // start puts the strobe at another offset from the enable.
  task start_race();
    int trials = arg("+TRIALS", 12);
    bit slverr;
    longint w;
    longint s;
    bit flywheel;
    vt_image img = link_image(64);
    env.configure(img);
    env.spw.start_period_ps = real'(TcRaceNodeTicks * Period);
    env.reg_wr("SPW_TC_CTRL", master(1));
    env.reg_wr("SPW_RATE", 4);
    for (int trial = 0; trial < trials; trial++) begin
      longint sent0 = vt_model_spw_tc_codes(0);
      longint lost0 = vt_model_spw_tc_codes(1);
      longint either0 = vt_model_spw_tc_codes(2);
      env.wait_tick(env.tick + TcIdleTicks);
      env.spw.peer_enable = 1;
      env.spw.expect_run_ticks = 4;
      env.spw.apply();
      w = env.tick + 4;
      env.pps_at(w + 320 + 10 * trial + env.rng.below(10) - 3);
      env.wr_at(w, env.c("SPW_CTRL"), ctrl_word(1, 2), slverr);
      wait_run();
      wait_strobe(w, s, flywheel);
      settle_codes();
      env.note($sformatf("start race: enable on %0d, port's first bit on %0d, node's first FCT at the port on %0d, strobe on %0d (%0d ticks after the FCT), code sent %0d, lost %0d, either %0d",
                         w, env.spw.first_bit, env.spw.tc_run_from, s, s - env.spw.tc_run_from,
                         vt_model_spw_tc_codes(0) - sent0, vt_model_spw_tc_codes(1) - lost0, vt_model_spw_tc_codes(2) - either0));
      read_codes();
      stop_link();
    end
  endtask

  // TC2: a late PPS a few hundred ticks after each flywheel strobe neither steps the counter nor queues a
  // code, and every fourth PPS comes at half a period or later and does
  task late_pps();
    int w = 4000;
    longint s;
    longint d;
    bit flywheel;
    vt_image img = link_image(64);
    env.configure(img);
    start_link(5, 2);
    env.reg_wr("FLY_PERIOD", w);
    env.reg_wr("SPW_TC_CTRL", master(1));
    for (int i = 0; i < 16; i++) begin
      wait_strobe(env.tick, s, flywheel);
      if (!flywheel) begin
        i--;
        continue;
      end
      d = i % 4 == 3 ? w / 2 + env.rng.below(500) : env.rng.range(200, 400);
      env.pps_at(s + d - 3);
      read_on(s + 2, "SPW_TC_TX");
      read_on(s + d + 1, "SPW_TC_TX");
      env.note($sformatf("flywheel strobe on %0d, PPS strobe %0d ticks later%s", s, d, 2 * d < w ? ", late" : ""));
    end
    settle_codes();
    read_codes();
    env.reg_wr("SPW_TC_CTRL", master(0));
    stop_link();
  endtask

  // TC3: strobes every 100 ticks while a code takes 280 (14 bits of 20 ticks), with packets both ways.
  // Codes are replaced, every packet still arrives whole, and the node's packets are taken, so the
  // port still sends FCTs. The counts are read on every other tick between the node's packets.
  task close_strobes();
    int peer_ticks = 4;
    longint stop;
    longint sent_by = 0;
    vt_image img = link_image(64);
    env.configure(img);
    env.spw.run_period_ps = real'(peer_ticks * Period);
    start_link(20, 2);
    env.reg_wr("FLY_PERIOD", 100);
    env.reg_wr("SPW_TC_CTRL", master(1));
    stop = requests(8, 400, 900);
    repeat (5) begin
      bit [7:0] bytes[$];
      int length = env.rng.range(8, PeerMaxBytes);
      count_reads(env.rng.range(200, 800));
      repeat (length) bytes.push_back(8'(env.rng.below(256)));
      env.spw.send(bytes);
      sent_by = (sent_by > env.tick ? sent_by : env.tick) + longint'(length + 1) * 10 * peer_ticks * 5 / 4 + 500;
      vt_model_spw_event(env.c("SPW_RECEIVED"), env.tick, sent_by);
    end
    env.wait_tick(stop);
    env.drain();
    env.wait_tick(sent_by + 10);
    env.reg_wr("SPW_TC_CTRL", master(0));
    env.reg_wr("FLY_PERIOD", 480_000_480);
    settle_codes();
    read_codes();
    read_counts();
    if (vt_model_spw_tc_codes(1) == 0) env.err("no code replaced with strobes 100 ticks apart");
    stop_link();
  endtask

  // TC4: codes at bit periods of 2, 5, 48 and 240 ticks, strobes at random phases against packets. The
  // model checks the wait of every code against s + 3 + max(24 P, 48 + 11 P), and every other code's
  // counts are read from its strobe until it has left.
  task wait_bound();
    int rates[4] = '{2, 5, 48, 240};
    int codes = arg("+CODES", 8);
    vt_image img = link_image(64);
    env.configure(img);
    foreach (rates[r]) begin
      int p = rates[r];
      int bound = 3 + (24 * p > 48 + 11 * p ? 24 * p : 48 + 11 * p);
      int w = bound + 600 + 30 * p;
      longint s;
      bit flywheel;
      env.spw.expect_run_ticks = p;
      start_link(p, 2);
      env.reg_wr("FLY_PERIOD", w);
      env.reg_wr("SPW_TC_CTRL", master(1));
      for (int i = 0; i < codes; i++) begin
        if (p <= 5 && env.rng.chance(0.6)) void'(requests(2, 20, 600));
        env.pps_at(env.tick + env.rng.range(10, w / 2));
        wait_strobe(env.tick, s, flywheel, 2 * w);
        if (i % 2 == 0) count_reads(bound + TcFlagBits * p + 40, p > 8 ? p / 4 : 1);
      end
      env.reg_wr("SPW_TC_CTRL", master(0));
      settle_codes();
      env.drain();
      env.note($sformatf("P_run %0d: bound %0d ticks after the strobe", p, bound));
      read_codes();
      stop_link();
    end
  endtask

  // Random

  // Codes from the node at random ticks, inside packets, followed by a parity error, with each flag
  // value, and with the port in every state before Run; strobes from the flywheel and PPS, writes to
  // SPW_TC_TX and the master enable, packets both ways and link restarts, and the counts read on
  // every other tick while codes leave and while the link leaves Run
  task random_codes();
    int steps = arg("+STEPS", 60);
    int rate = env.rng.chance(0.5) ? 4 : 8;
    int w = env.rng.range(2000, 6000);
    int way = env.rng.below(TcOutOfRunWays);
    vt_image img = link_image(64);
    env.configure(img);
    env.reg_wr("IRQ_ENABLE", env.c("IRQ_TIME_CODE"));
    start_link(rate, 2);
    env.reg_wr("FLY_PERIOD", w);
    env.reg_wr("SPW_TC_CTRL", master(1));
    for (int step = 0; step < steps; step++) begin
      byte unsigned code = env.rng.chance(0.7) ? 8'(next_code + 1) & 8'h3F : 8'(env.rng.below(256));
      case (env.rng.below(10))
        0, 1: begin
          node_code_taken(code);
          next_code = code;
        end
        2: begin
          longint stops;
          quiet_link();
          stops = env.spw.stops;
          node_code(code, env.tick + env.rng.range(150, 400), 1);
          count_reads(2 * SpwStartPeriod + 60);
          wait_for("stops", stops + 1, 4000);
          vt_model_spw_event(env.c("SPW_PARITY"), env.spw.stop_lo - SpwPinLag, env.spw.stop_hi);
          wait_run();
        end
        3: begin
          bit [7:0] bytes[$];
          int length = env.rng.range(4, PeerMaxBytes);
          repeat (length) bytes.push_back(8'(env.rng.below(256)));
          env.spw.send(bytes);
          node_code(code, -1, 0, 1);
          vt_model_spw_event(env.c("SPW_RECEIVED"), env.tick, env.tick + longint'(length + 2) * 10 * TcNodeTicks * 2 + 600);
          env.wait_ticks(longint'(length + 2) * 10 * TcNodeTicks * 2 + 600);
        end
        4: env.pps_at(env.tick + env.rng.range(8, w));
        5: begin
          bit slverr;
          if (env.rng.chance(0.5)) env.wr_at(next_flywheel(w) > env.tick + 4 ? next_flywheel(w) : env.tick + 4,
                                             env.c("SPW_TC_TX"), env.rng.below(64), slverr);
          else env.reg_wr("SPW_TC_TX", env.rng.below(64));
        end
        6: void'(requests(env.rng.range(1, 3), 100, 400));
        7: begin
          out_of_run(way);
          way = (way + 1) % TcOutOfRunWays;
        end
        8: count_reads_on_strobe(2 * w);
        default: begin
          read_codes();
          clear_irq();
        end
      endcase
      env.wait_ticks(env.rng.range(10, 800));
    end
    foreach (out_of_run_done[i]) if (out_of_run_done[i] == 0) out_of_run(i);
    env.note($sformatf("codes with the port out of Run: %0d times in Ready and ErrorWait, %0d in Started, %0d in Connecting",
                       out_of_run_done[0], out_of_run_done[1], out_of_run_done[2]));
    env.drain();
    read_counts();
    env.reg_wr("SPW_TC_CTRL", master(0));
    stop_link();
  endtask

  // Out of Run

  // Read SPW_STATUS with its setup on the given tick, and check the link state
  task state_on(longint setup, int state);
    vt_apb_txn t;
    int seen;
    env.wait_tick(setup - 1);
    if (env.tick != setup - 1 || env.apb_state != 0 || env.apb_q.size() != 0)
      env.err("APB driver not free for a timed read");
    t = env.post(0, env.c("SPW_STATUS"), 0);
    while (!t.done) @(env.tick_ev);
    seen = env.status_field(t.rdata, "SPW_STATE_MASK");
    if (seen != state) env.err($sformatf("link state %0d on tick %0d, not %0d", seen, setup, state));
  endtask

  // A code whose ESC reaches the port's flop on tick at, with the link state read on tick check. The port
  // has seen a NULL, so the code is a character sequence error, which the port finds from k to f + 3
  // and counts within 4 ticks. Returns the last tick of that span.
  task sequence_code(byte unsigned code, longint at, int state, longint check, output longint found);
    longint count0 = env.spw.tc_node_codes;
    longint k;
    node_tc_requests.push_back('{code, at, 1'b0, 1'b0});
    state_on(check, state);
    wait_node_code(count0, code);
    k = env.spw.tc_last_node.last_tick;
    found = env.spw.tc_last_node.flag_tick + TcTakeLag + 4;
    vt_model_spw_event(env.c("SPW_SEQUENCE"), k, found);
    env.note($sformatf("code %h from the node in state %0d with the port in state %0d, data ending on %0d",
                       code, env.spw.tc_last_node.state, state, k));
  endtask

  // Codes from the node while the port is out of Run, starting with both ends idle in Ready, the port's
  // enable clear. The node starts at 4 ticks a bit, the fastest the port decodes, so that a code fits
  // where it must. Way 0 sends the node's first character as a code, which the port ignores because
  // it has seen no NULL yet, then a code in Ready and one in the ErrorWait that follows. Way 1 sets the
  // enable and sends a code in Started, while the port sends its first NULL. Way 2 sends a code in
  // Connecting, between the port's first NULL and its first FCT, from a node that withholds its own
  // FCTs, so the port's error cuts its FCT and neither end reaches Run.
  task out_of_run(int way);
    real start_period = env.spw.start_period_ps;
    byte unsigned code = 8'((next_code + 1) & 8'h3F);
    longint count0;
    longint stops;
    longint at;
    longint w;
    longint found;
    bit slverr;
    bit [31:0] v;
    quiet_link();
    stop_link();
    env.wait_ticks(TcIdleTicks + 800);

    // Enable the SpaceWire interrupt only here, because the testbench hears of an exit from Run up to
    // 51 ticks late, while irq_o may already show it
    env.reg_rd("IRQ_STATUS", v);
    env.reg_wr("IRQ_STATUS", 1 << SpwIrqBit);
    env.reg_wr("IRQ_ENABLE", env.c("IRQ_TIME_CODE") | 1 << SpwIrqBit);
    env.spw.start_period_ps = real'(TcRaceNodeTicks * Period);
    env.spw.withhold_credit = way == 2;
    env.spw.peer_enable = 1;
    stops = env.spw.stops;
    case (way)
      0: begin
        // A code of no run of three ones, which the port's search for a NULL cannot take for one
        count0 = env.spw.tc_node_codes;
        node_tc_requests.push_back('{8'h00, env.tick + 30, 1'b0, 1'b0});
        env.wait_ticks(1);
        env.spw.apply();
        wait_node_code(count0, 8'h00);
        env.note($sformatf("code 00 as the node's first character, data ending on %0d", env.spw.tc_last_node.last_tick));
        at = env.tick + 300;
        sequence_code(code, at, TcReady, at - 20, found);
        state_on(found + 100, TcErrorReset);
        at = found + TcResetTicks + 200;
        sequence_code(8'((code + 1) & 8'h3F), at, TcErrorWait, at - 20, found);
        env.wait_tick(found + 100);
        env.spw.peer_enable = 0;
        env.spw.apply();
        env.wait_ticks(TcIdleTicks + 800);
        state_on(env.tick + 10, TcReady);
        start_link(env.spw.run_period(), 2);
      end
      1: begin
        env.spw.apply();
        env.wait_ticks(300);
        w = env.tick + 40;
        state_on(w - 10, TcReady);
        env.wr_at(w, env.c("SPW_CTRL"), ctrl_word(1, 2), slverr);
        sequence_code(code, w + 120, TcStarted, w + 80, found);
        wait_for("stops", stops + 1, 4000);
        wait_run();
      end
      default: begin
        env.spw.apply();
        env.wait_ticks(300);
        w = env.tick + 40;
        state_on(w - 10, TcReady);
        env.wr_at(w, env.c("SPW_CTRL"), ctrl_word(1, 2), slverr);
        while (!env.spw.sending && env.tick < w + 100) env.wait_ticks(1);
        at = env.spw.first_bit + TcNullBits * SpwStartPeriod + 8;
        sequence_code(code, at, TcConnecting, at + 20, found);
        wait_for("stops", stops + 1, 4000);
        if (env.peer.state == vt_tb_spw_pkg::SpwNodeRun) env.err("node in Run with the port in Connecting");
        env.spw.withhold_credit = 0;
        env.spw.apply();
        wait_run();
      end
    endcase
    env.spw.start_period_ps = start_period;
    env.spw.apply();
    env.wait_ticks(500);
    read_counts();
    env.reg_rd("IRQ_STATUS", v);
    env.reg_wr("IRQ_ENABLE", env.c("IRQ_TIME_CODE"));
    read_codes();
    out_of_run_done[way]++;
  endtask
endclass
