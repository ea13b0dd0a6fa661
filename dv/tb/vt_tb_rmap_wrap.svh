// RMAP reads of the latched pairs across a carry

// Tick count that tb_top deposits in the time unit, and the tick on which it reads so, or -1
longint wrap_preset_tick = -1;
longint unsigned wrap_preset_value;

// Port bit period in Run. The reply of the TIME read must outlast the next command on the link.
localparam int WrapPortPeriod = 6;

// Node characters in bits: a time code, a data character, an EOP, and a read command's header
localparam int WrapCodeBits = 14;
localparam int WrapDataBits = 10;
localparam int WrapEopBits = 4;
localparam int WrapHeaderBytes = 16;

// Ticks from a code's first bit to its last data bit, and from there to the tick captured
localparam int WrapCodeLast = 13;
localparam int WrapCaptureLag = 2;

// Ticks from a command's end to the first access of a command waiting whole in the receive queue:
// one character a tick from the end tick, and the access on the tick after its EOP is read
localparam int WrapQueuedAccess = WrapHeaderBytes + 1;

// Ticks before the TIME read's end by which the third code is asked for. It lands 74 ticks before
// the end, and the node takes the request at the end of the character it is sending.
localparam int WrapCodeLead = 150;

// The carry needs 2^32 ticks from reset, so tb_top deposits a count a few tens of thousands of
// ticks short of it in the time unit's registers (+TIME_PRESET) and tells the model the same. The
// deposit is the testbench's own, and the product has no way to set the count.
class vt_rmap_wrap_test extends vt_rmap_test;
  longint carry;
  int node_period;

  // model's word accesses by the tick they were counted on, the port's packet ends before the
  // test, and node codes sent
  longint accesses[$];
  int first_end;
  vt_tb_spw_pkg::spw_tc_tx_t codes[$];

  // port's pins, and the first bit of the first data character after watch_from
  vt_spw_chars port;
  longint watch_from = -1;
  longint reply_first = -1;
  longint port_fcts[$];

  function new(vt_env env, string name);
    super.new(env, name);
    port = new();
    node_period = PeerRunTicks;
  endfunction

  // Tick count on tick t, after the deposit
  function longint unsigned count_on(longint t);
    return wrap_preset_value + longint'(t - wrap_preset_tick);
  endfunction

  // Packet ends the port took since the test began, and the tick of each
  function int ends_seen();
    return rmap.end_ks.size() - first_end;
  endfunction

  function longint end_k(int index);
    return rmap.end_ks[first_end+index];
  endfunction

  // Tick on which the low word read lo, within 2^31 ticks of the carry
  function longint tick_of_low(bit [31:0] lo);
    return carry + longint'(int'(lo));
  endfunction

  task run();
    env.note($sformatf("%s: RMAP reads of the latched pairs across a carry of TIME_LO", name));
    if (wrap_preset_tick < 0) begin
      env.err("no tick count deposited, so the carry is out of reach");
      return;
    end
    carry = wrap_preset_tick + longint'(33'h1_0000_0000 - {1'b0, wrap_preset_value[31:0]});
    env.note($sformatf("tick count 0x%h on tick %0d, so TIME_LO carries on tick %0d", wrap_preset_value,
                       wrap_preset_tick, carry));
    rmap.start();
    first_end = rmap.end_ks.size();
    fork
      watch();
    join_none
    rmap_link(WrapPortPeriod);
    pairs();
    rmap.wait_idle();
    read_time();
    stop_link();
    read_rmap_counts();
    rmap.report(name);
  endtask

  // Log every tick: the model's word accesses, the node's codes and the port's characters
  task watch();
    longint counted = 0;
    longint sent = 0;
    forever begin
      @(env.tick_ev);
      if (env.in_reset) continue;
      while (counted < vt_model_rmap_state(6)) begin
        accesses.push_back(env.tick);
        counted++;
      end
      if (env.spw.tc_node_codes != sent) begin
        sent = env.spw.tc_node_codes;
        codes.push_back(env.spw.tc_last_node);
      end
      if (port.take(env.tick, env.vif.spw_d_o, env.vif.spw_s_o) && watch_from >= 0 && port.first > watch_from) begin
        if (port.kind == SpwCharData && reply_first < 0) reply_first = port.first;
        if (port.kind == SpwCharFct && !port.after_esc) port_fcts.push_back(port.first);
      end
    end
  endtask

  // APB read set up on the given tick, which may wait for an RMAP access
  task timed_read(longint setup, string name, output bit [31:0] value, output longint access);
    vt_apb_txn t;
    env.wait_tick(setup - 1);
    if (env.tick != setup - 1 || env.apb_state != 0 || env.apb_q.size() != 0)
      env.err($sformatf("APB driver not free for the read of %s set up on tick %0d", name, setup));
    t = env.post(0, env.c(name), 0);
    while (!t.done) @(env.tick_ev);
    value = t.rdata;
    access = t.tick;
    env.note($sformatf("APB %s set up on tick %0d, access tick %0d: %h", name, t.setup_tick, t.tick, t.rdata));
  endtask

  // The node sends a code whose first bit lands on a0, then the 8-byte read of TIME_LO, a code
  // between that command's header CRC and its EOP, and the 12-byte read of SPW_TC_TIME_LO. The
  // TIME read's low word is set up on the tick before the carry and its high word after it. The
  // TC read waits whole in the receive queue behind the TIME read's reply, and a third code is
  // taken between its low word and its high word, so the two captures it sits between straddle
  // the carry.
  task pairs();
    int n = node_period;
    longint low_setup = carry - 1;
    longint a1 = low_setup - 4 - (WrapCodeBits + WrapEopBits - 1) * n;
    longint a0 = a1 - (WrapCodeBits + WrapHeaderBytes * WrapDataBits) * n;
    vt_rmap_txn time_read;
    vt_rmap_txn code_read;
    if (env.tick > a0 - 400) begin
      env.err($sformatf("link in Run on tick %0d, too late for a code on tick %0d", env.tick, a0));
      return;
    end
    env.wait_tick(a0 - 400);
    node_tc_requests.push_back('{8'h01, a0, 1'b0, 1'b0});
    node_tc_requests.push_back('{8'h02, a1, 1'b0, 1'b0});
    env.note($sformatf("node codes on ticks %0d and %0d, the TIME read's EOP due on %0d", a0, a1,
                       a1 + (WrapCodeBits + WrapEopBits - 1) * n));

    // queue both commands behind the first code
    env.wait_tick(a0 + 1);
    time_read = rmap.make(0, env.c("TIME_LO"), 2);
    code_read = rmap.make(0, env.c("SPW_TC_TIME_LO"), 3);
    rmap.send(time_read);
    rmap.send(code_read);
    watch_from = low_setup;
    fork
      time_pair_apb();
      code_pair();
      rmap.wait_done(time_read);
      rmap.wait_done(code_read);
    join
    env.wait_ticks(50);
    judge(time_read, code_read);
  endtask

  // APB pair of TIME around the carry: the low word before the RMAP low word, the high word
  // against the RMAP high word
  task time_pair_apb();
    bit [31:0] lo;
    bit [31:0] hi;
    longint at;
    timed_read(carry - 3, "TIME_LO", lo, at);
    timed_read(carry + 1, "TIME_HI", hi, at);
    if ({hi, lo} != count_on(carry - 3))
      env.err($sformatf("APB TIME pair %h_%h, not the count 0x%h of tick %0d", hi, lo, count_on(carry - 3),
                        carry - 3));
  endtask

  // Place the third code from the first bit of the TIME read's reply, which ends the command a
  // fixed number of bits later. Then the APB pair of the capture around the same ticks.
  task code_pair();
    int n = node_period;
    int fcts;
    longint ended;
    longint low_setup;
    longint taken;
    longint at;
    bit [31:0] v[3];
    longint access;
    while (reply_first < 0 && env.tick < carry + 20_000) env.wait_ticks(1);
    if (reply_first < 0) begin
      env.err("no reply of the TIME read on the port's pins");
      return;
    end

    // Move the end on by each FCT that the port sends inside the reply. The TC read's characters
    // arriving at the port make them due, and the last of them is in before the code is asked for.
    do begin
      env.wait_ticks(1);
      fcts = 0;
      foreach (port_fcts[i]) if (port_fcts[i] > reply_first) fcts++;
      ended = reply_first + ((12 + 8 + 1) * WrapDataBits + WrapEopBits + 1 + 4 * fcts) * WrapPortPeriod;
    end while (env.tick < ended - WrapCodeLead);
    if (ends_seen() != 2 || env.tick < end_k(1) + 2 * WrapDataBits * WrapPortPeriod)
      env.err("the TC read was not in the receive queue long enough before the third code was placed");
    low_setup = ended + WrapQueuedAccess;
    taken = low_setup + 2;
    at = taken - TcFlagBits * n - TcTakeLag;
    env.note($sformatf("reply from tick %0d with %0d FCTs inside, so the TIME read ends on %0d, the TC read's low word is set up on %0d, and the third code lands on %0d to be taken on %0d",
                       reply_first, fcts, ended, low_setup, at, taken));
    if (at < env.tick + WrapDataBits * n + 4) begin
      env.err($sformatf("third code due on tick %0d, too close to tick %0d", at, env.tick));
      return;
    end
    node_tc_requests.push_back('{8'h03, at, 1'b0, 1'b0});
    timed_read(low_setup - 2, "SPW_TC_TIME_LO", v[0], access);
    timed_read(taken, "SPW_TC_TIME_HI", v[1], access);
    timed_read(access + 1, "SPW_TC_CODE", v[2], access);
    void'(capture_check("APB", v[0], v[1], v[2]));
  endtask

  // A capture pair must be one capture whole: its tick count and its code
  function int capture_check(string who, bit [31:0] lo, bit [31:0] hi, bit [31:0] code);
    foreach (codes[i]) begin
      longint unsigned count = count_on(codes[i].last_tick + WrapCaptureLag);
      if (count[31:0] != lo) continue;
      if (count[63:32] != hi || 32'(codes[i].code) != code)
        env.err($sformatf("%s capture %h_%h code %h torn: the low word is that of code %h, %h_%h", who, hi, lo, code,
                          codes[i].code, count[63:32], count[31:0]));
      else env.note($sformatf("%s capture %h_%h code %h is the capture of code %h whole", who, hi, lo, code,
                              codes[i].code));
      return i;
    end
    env.err($sformatf("%s capture %h_%h code %h matches no code the node sent", who, hi, lo, code));
    return -1;
  endfunction

  // Coherence of both RMAP pairs, and whether the words of each were taken on either side
  function void judge(vt_rmap_txn time_read, vt_rmap_txn code_read);
    longint lag;
    longint low_tick;
    longint taken;
    int which;
    if (time_read.status != 0 || time_read.data.size() != 8 || code_read.status != 0 ||
        code_read.data.size() != 12) begin
      env.err($sformatf("reads answered status %0d with %0d bytes and status %0d with %0d bytes", time_read.status,
                        time_read.data.size(), code_read.status, code_read.data.size()));
      return;
    end
    if (accesses.size() != 5 || codes.size() != 3 || ends_seen() != 2) begin
      env.err($sformatf("%0d word accesses, %0d node codes and %0d command ends, expected 5, 3 and 2",
                        accesses.size(), codes.size(), ends_seen()));
      return;
    end
    foreach (codes[i])
      env.note($sformatf("node code %h: first bit on %0d, capture of tick %0d (0x%h), taken on %0d", codes[i].code,
                         codes[i].first_tick, codes[i].last_tick + WrapCaptureLag,
                         count_on(codes[i].last_tick + WrapCaptureLag), codes[i].flag_tick + TcTakeLag));
    env.note($sformatf("command EOPs on ticks %0d and %0d, word accesses counted on %p", end_k(0), end_k(1),
                       accesses));
    env.note($sformatf("TIME read's reply: ready %0d, first data bit on the pins %0d, at the node %0d to %0d, sent %0d",
                       time_read.ready, reply_first, time_read.reply_first, time_read.reply_eop,
                       time_read.reply_sent));
    env.note($sformatf("FCTs of the port from tick %0d: %p", watch_from, port_fcts));

    // the TIME read's low word names its setup tick, and with it the lag of the access count
    low_tick = tick_of_low(time_read.word(0));
    lag = accesses[0] - low_tick;
    env.note($sformatf("RMAP TIME pair %h_%h: low word of tick %0d, high word set up on %0d, carry on %0d",
                       time_read.word(1), time_read.word(0), low_tick, accesses[1] - lag, carry));
    if ({time_read.word(1), time_read.word(0)} != count_on(low_tick) || low_tick < time_read.sent)
      env.err($sformatf("RMAP TIME pair %h_%h is not the count of one tick", time_read.word(1), time_read.word(0)));
    if (!(low_tick < carry && accesses[1] - lag >= carry))
      env.err("the words of the RMAP TIME pair were not taken on either side of the carry");

    // the TC read: its low word before the third code is taken, its high word and code after
    taken = codes[2].flag_tick + TcTakeLag;
    env.note($sformatf("RMAP TC capture %h_%h code %h: words set up on %0d, %0d and %0d, third code taken on %0d",
                       code_read.word(1), code_read.word(0), code_read.word(2), accesses[2] - lag,
                       accesses[3] - lag, accesses[4] - lag, taken));
    which = capture_check("RMAP", code_read.word(0), code_read.word(1), code_read.word(2));
    if (!(accesses[2] - lag < taken && accesses[3] - lag >= taken))
      env.err("the words of the RMAP TC capture were not taken on either side of the third code");
    if (count_on(codes[1].last_tick + WrapCaptureLag) >= count_on(carry) ||
        count_on(codes[2].last_tick + WrapCaptureLag) < count_on(carry))
      env.err("the second and third captures do not straddle the carry");
    if (which != 1) env.err("the RMAP TC read did not return the capture before the carry");
  endfunction

  // Time registers after the carry, judged by the model: the snapshot count and set, and the status
  task read_time();
    bit [31:0] v[6];
    env.reg_rd("TIME_LO", v[0]);
    env.reg_rd("TIME_HI", v[1]);
    env.reg_rd("SNAP_COUNT", v[2]);
    env.reg_rd("TIME_STATUS", v[3]);
    env.rd(env.c("SNAP_LAST"), v[4]);
    env.rd(env.c("SNAP_LAST") + 4, v[5]);
    env.note($sformatf("after the carry: TIME %h_%h, SNAP_COUNT %0d, TIME_STATUS %h, SNAP_LAST time %h_%h", v[1],
                       v[0], v[2], v[3], v[5], v[4]));
  endtask
endclass
