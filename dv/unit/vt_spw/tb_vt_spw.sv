// SpaceWire port unit testbench

module tb_vt_spw;
  import vt_pkg::*;
  import vt_tb_spw_pkg::*;

  localparam longint ClkHalf = 1040;
  localparam longint TickPs = 2 * ClkHalf;
  localparam longint MaxTicks = 4_000_000;
  localparam int unsigned MaxErrors = 20;

  // Figures of the specification
  localparam int unsigned StartTicks = 48;
  localparam int unsigned ResetTicks = 3072;
  localparam int unsigned WaitTicks = 6144;
  localparam int unsigned StartTimeoutTicks = 6144;
  localparam longint GuardTicks = 3456;
  localparam int unsigned CreditLimit = 56;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned MessageBytes = 24;
  localparam int unsigned CountLag = 4;
  localparam longint DisconnectTicks = 408;

  localparam int unsigned StErrorReset = SpwNodeErrorReset;
  localparam int unsigned StErrorWait = SpwNodeErrorWait;
  localparam int unsigned StReady = SpwNodeReady;
  localparam int unsigned StStarted = SpwNodeStarted;
  localparam int unsigned StConnecting = SpwNodeConnecting;
  localparam int unsigned StRun = SpwNodeRun;

  // Ticks to reach Run from any state, two full restarts of the slower end
  localparam int unsigned RunLimit = 50_000;

  // Event pulses, in the order of event_bits
  typedef enum int unsigned {
    EvDisconnect,
    EvParity,
    EvEscape,
    EvCredit,
    EvSequence,
    EvStartTimeout,
    EvCreditTimeout,
    EvLeftRun,
    EvResent,
    EvReceived,
    EvSent
  } ev_e;
  localparam int unsigned NumEvents = 11;
  localparam int unsigned NumErrorKinds = 5;

  typedef struct {
    ev_e         kind;
    longint      tick;
    int unsigned state;
  } ev_log_t;

  // Message queue entry, as the queue's link reader holds it
  typedef struct {
    int unsigned seq;
    msg_beats_t  beats;
    bit          started;
    bit          pending;
  } entry_t;

  typedef struct {
    int unsigned seq;
    longint      eop;
  } guard_t;

  // Packet started by the port: a message by its sequence number with the header bytes read
  // at its start, or a reply by its number
  typedef struct {
    int unsigned  seq;
    bit           reply;
    byte unsigned header[$];
  } flight_t;

  // Clock and resets
  logic clk = 1'b0;
  logic rst_raw_n = 1'b1;
  logic rst_n;

  always #(ClkHalf) clk = ~clk;

  vt_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_raw_n),
      .rst_no(rst_n)
  );

  // Device under test and its peer
  spw_cfg_t cfg;
  spw_status_t status;
  spw_events_t events;
  logic msg_valid = 1'b0;
  msg_beats_t msg = '0;
  logic msg_again = 1'b0;
  logic msg_start;
  logic msg_sent;
  logic msg_finish;
  logic msg_rewind;
  logic dut_d;
  logic dut_s;
  logic node_d;
  logic node_s;
  spw_tc_cfg_t tc_cfg = '0;
  time_t time_count = '0;
  logic strobe = 1'b0;
  logic flywheel = 1'b0;
  logic [DataWidth-1:0] fly_period = DataWidth'(480000480);
  spw_tc_status_t tc_status;
  spw_tc_events_t tc_events;
  logic rx_valid;
  spw_nchar_t rx_char;
  logic rx_pop;
  logic reply_valid = 1'b0;
  spw_nchar_t reply_char = '0;
  logic reply_take;
  logic reply_sent;
  logic reply_drop;

  vt_spw dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .status_o     (status),
      .events_o     (events),
      .msg_valid_i  (msg_valid),
      .msg_i        (msg),
      .msg_again_i  (msg_again),
      .msg_start_o  (msg_start),
      .msg_sent_o   (msg_sent),
      .msg_finish_o (msg_finish),
      .msg_rewind_o (msg_rewind),
      .rx_valid_o   (rx_valid),
      .rx_char_o    (rx_char),
      .rx_pop_i     (rx_pop),
      .reply_valid_i(reply_valid),
      .reply_char_i (reply_char),
      .reply_take_o (reply_take),
      .reply_sent_o (reply_sent),
      .reply_drop_o (reply_drop),
      .spw_d_i      (node_d),
      .spw_s_i      (node_s),
      .spw_d_o      (dut_d),
      .spw_s_o      (dut_s),
      .tc_cfg_i     (tc_cfg),
      .time_i       (time_count),
      .strobe_i     (strobe),
      .flywheel_i   (flywheel),
      .fly_period_i (fly_period),
      .tc_status_o  (tc_status),
      .tc_events_o  (tc_events)
  );

  vt_tb_spw_node node (
      .clk_i (clk),
      .rst_ni(rst_raw_n),
      .d_i   (dut_d),
      .s_i   (dut_s),
      .d_o   (node_d),
      .s_o   (node_s)
  );

  // Seeded generator, the same sequence in every simulator
  longint unsigned rng_state;

  function automatic int unsigned rnd(int unsigned n);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return int'((rng_state >> 11) % longint'(n));
  endfunction

  function automatic logic [63:0] rnd64();
    void'(rnd(2));
    return rng_state;
  endfunction

  // Reporting
  int unsigned errors = 0;
  longint tick = -1;
  string test_name;

  function automatic void note(string text);
    $display("[tick %0d] %s", tick, text);
  endfunction

  function automatic void fail(string text);
    errors++;
    $display("ERROR [tick %0d] %s: %s", tick, test_name, text);
    if (errors >= MaxErrors) $fatal(1, "TEST FAILED: too many errors");
  endfunction

  function automatic string ev_name(int unsigned kind);
    ev_e e;
    e = ev_e'(kind);
    return e.name();
  endfunction

  // The field of the sequence error is named by a keyword, so the struct is read by position
  function automatic logic [NumEvents-1:0] event_bits(spw_events_t e);
    logic [NumEvents-1:0] packed_events;
    logic [NumEvents-1:0] bits;
    packed_events = e;
    for (int k = 0; k < int'(NumEvents); k++) bits[k] = packed_events[NumEvents-1-k];
    return bits;
  endfunction

  // Observed history
  int unsigned ev_count[NumEvents] = '{default: 0};
  ev_log_t ev_log[$];
  int unsigned state_now = StErrorReset;
  int unsigned state_prev = StErrorReset;
  longint state_since[6] = '{default: -1};
  longint state_length[6] = '{default: -1};
  bit errors_allowed = 1'b0;
  longint credit_zero_tick = -1;
  longint starve_start = -1;
  longint starve_end = -1;
  int unsigned starve_events = 0;
  longint left_run_tick = -1;
  bit pin_x = 1'b0;
  longint pin_change = -1;
  bit pin_collect = 1'b0;
  bit pin_bits[$];
  int unsigned first_nulls = 0;
  int unsigned quiet_ticks = 0;
  int unsigned sent_late = 0;
  bit node_x = 1'b0;
  longint node_change = -1;

  // Message queue reference and what is expected on the link
  entry_t entries[$];
  int unsigned link_ptr = 0;
  int unsigned next_seq = 0;
  int unsigned want_messages = 0;
  msg_beats_t message_store[int unsigned];
  longint last_move = -10;
  flight_t in_flight[$];
  int unsigned stale = 0;
  bit reset_cut = 1'b0;
  guard_t guards[$];
  longint last_eop = -1;
  int unsigned finishes = 0;
  int unsigned starts = 0;
  int unsigned resent_starts = 0;
  int unsigned complete_packets = 0;
  int unsigned cut_packets = 0;
  int unsigned seq_received[int unsigned];

  // Drop the queue with the rest of the block at a reset
  task automatic queue_reset();
    entries = {};
    link_ptr = 0;
    want_messages = 0;
    in_flight = {};
    stale = 0;
    guards = {};
    reset_cut = 1'b1;
  endtask

  function automatic int unsigned oldest_pending();
    foreach (entries[i]) if (entries[i].pending) return i;
    return entries.size();
  endfunction

  function automatic byte unsigned message_byte(msg_beats_t beats, int unsigned index);
    return beats[index/8][8*(index%8)+:8];
  endfunction

  // Count a packet started by the port, dropping those that a link exit lost on the way
  function automatic void start_flight(flight_t f);
    if (stale > 0) begin
      repeat (stale) void'(in_flight.pop_front());
      stale = 0;
    end
    reset_cut = 1'b0;
    in_flight.push_back(f);
  endfunction

  // One tick of the queue's link reader, from the port's outputs on tick t
  task automatic queue_step(longint t);
    int unsigned index;
    if (msg_start) begin
      if (!msg_valid) begin
        fail("msg_start_o with no message offered");
      end else begin
        if (t == last_move + 1) fail("packet started on the tick after a move of the pointer");
        if (msg_again != entries[link_ptr].started) fail("msg_again_i model mismatch");
        entries[link_ptr].started = 1'b1;
        begin
          flight_t f;
          f.seq   = entries[link_ptr].seq;
          f.reply = 1'b0;
          if (cfg.addr_enable) f.header.push_back(cfg.addr);
          if (cfg.pid_enable) f.header.push_back(cfg.pid);
          start_flight(f);
        end
        message_started(t);
        starts++;
        if (msg_again) resent_starts++;
      end
    end
    if (msg_sent) begin
      if (!msg_valid) fail("msg_sent_o with no message offered");
      else link_ptr++;
      last_move = t;
    end
    if (msg_rewind) begin
      link_ptr = oldest_pending();
      last_move = t;
      stale = in_flight.size();
    end
    if (msg_finish && cfg.enable) begin
      index = oldest_pending();
      if (index < entries.size()) entries[index].pending = 1'b0;
      else fail("msg_finish_o with no message sent");
    end

    // Abandon while the link is disabled
    if (!cfg.enable) begin
      index = oldest_pending();
      if (index < entries.size()) entries[index].pending = 1'b0;
    end

    // Release the oldest finished message
    if (entries.size() != 0 && !entries[0].pending) begin
      void'(entries.pop_front());
      if (link_ptr > 0) link_ptr--;
    end
    if (link_ptr < entries.size() && !entries[link_ptr].pending) link_ptr++;

    // Accept a new message when there is room
    if (want_messages > 0 && entries.size() < QueueDepth) begin
      entry_t e;
      e.seq = next_seq++;
      for (int b = 0; b < int'(MsgBeats); b++) e.beats[b] = rnd64();
      e.beats[0][31:0] = e.seq;
      e.started = 1'b0;
      e.pending = 1'b1;
      message_store[e.seq] = e.beats;
      entries.push_back(e);
      want_messages--;
    end
  endtask

  // Guard time: finish exactly on e + G while the link stays in Run and enabled, never
  // otherwise. A clear enable drops the guards on its own tick, as the queue abandons the
  // messages then anyway.
  task automatic guard_step(longint t, int unsigned state);
    if (state != StRun || !cfg.enable) guards = {};
    if (msg_finish) begin
      if (guards.size() == 0) begin
        fail($sformatf("msg_finish_o with no packet in its guard time (state %0d)", state));
      end else begin
        if (guards[0].eop + GuardTicks != t)
          fail($sformatf("message %0d finished on tick %0d, expected %0d (eop_tick %0d + %0d)",
                         guards[0].seq, t, guards[0].eop + GuardTicks, guards[0].eop,
                         GuardTicks));
        void'(guards.pop_front());
        finishes++;
      end
    end else if (guards.size() != 0 && guards[0].eop + GuardTicks == t) begin
      fail($sformatf("message %0d not finished on tick %0d (eop_tick %0d + %0d)", guards[0].seq,
                     t, guards[0].eop, GuardTicks));
      void'(guards.pop_front());
    end
  endtask

  `include "tb_vt_spw_tc.svh"
  `include "tb_vt_spw_queue.svh"

  // Sample the port once per tick and drive the queue side like registers
  logic next_valid;
  msg_beats_t next_msg;
  logic next_again;
  longint unsigned edges = 0;

  task automatic observe(longint t);
    logic [NumEvents-1:0] bits;
    int unsigned state;
    tick = t;
    state = int'(status.state);
    state_prev = state_now;
    state_now = state;
    if (state_prev == StRun && state != StRun) begin
      left_run_tick = t;
      credit_left_run = rx_credit_prev;
    end
    rx_credit_prev = int'(status.rx_credit);
    if (state != state_prev || state_since[state] < 0) begin
      if (state_since[state_prev] >= 0) state_length[state_prev] = t - state_since[state_prev];
      state_since[state] = t;
    end

    // Log the event pulses with the state they arose in
    bits = event_bits(events);
    for (int k = 0; k < int'(NumEvents); k++) begin
      if (bits[k]) begin
        ev_count[k]++;
        ev_log.push_back('{ev_e'(k), t, (state != StErrorReset) ? state : state_prev});
        if (k < int'(NumErrorKinds) && !errors_allowed)
          fail($sformatf("unexpected %s event in state %0d", ev_name(k), state_prev));
      end
    end

    if (status.tx_credit == 0 && credit_zero_tick < 0) credit_zero_tick = t;
    if (status.tx_credit != 0) credit_zero_tick = -1;

    // Allow one credit timeout per stretch in Run without credit, once it has lasted SPW_CREDIT_TO
    if (state == StRun && status.tx_credit == 0) begin
      if (starve_end != t - 1) begin
        starve_start  = t;
        starve_events = 0;
      end
      starve_end = t;
    end
    if (bits[EvCreditTimeout]) begin
      if (cfg.credit_timeout == 0 || starve_start < 0 || t > starve_end + longint'(CountLag) ||
          starve_end - starve_start + 1 < longint'(cfg.credit_timeout) || starve_events != 0)
        fail($sformatf("credit timeout after %0d ticks in Run without credit (limit %0d, %0d before)",
                       (starve_start < 0) ? 0 : starve_end - starve_start + 1, cfg.credit_timeout,
                       starve_events));
      starve_events++;
    end
    if (int'(status.tx_credit) > int'(CreditLimit) || int'(status.rx_credit) > int'(CreditLimit))
      fail($sformatf("credit above the limit: transmit %0d, receive %0d", status.tx_credit,
                     status.rx_credit));

    // Leave Started only after a whole NULL
    if (state_prev == StStarted && state == StConnecting &&
        t - state_since[StStarted] < 7 * StartTicks)
      fail($sformatf("Connecting after %0d ticks in Started, before a whole NULL was sent",
                     t - state_since[StStarted]));

    // Transmitter pins low while it is reset
    if (state <= StReady) quiet_ticks++;
    else quiet_ticks = 0;
    if (quiet_ticks == 2 && (dut_d || dut_s)) fail($sformatf("pins high in state %0d", state));

    // First NULL after a silence, sent as 0 1 1 1 0 1 0 0
    if ((dut_d ^ dut_s) != pin_x) begin
      if (pin_change < 0 || t - pin_change > longint'(2 * ResetTicks)) begin
        pin_collect = 1'b1;
        pin_bits = {};
      end
      if (pin_collect) begin
        pin_bits.push_back(dut_d);
        if (pin_bits.size() == 8) begin
          logic [7:0] first;
          foreach (pin_bits[i]) first[7-i] = pin_bits[i];
          pin_collect = 1'b0;
          if (first != 8'b01110100)
            fail($sformatf("first character after a silence sent as %b", first));
          else first_nulls++;
        end
      end
      pin_change = t;
    end
    check_bit(t, state);
    pin_x = dut_d ^ dut_s;

    if ((node_d ^ node_s) != node_x) node_change = t;
    node_x = node_d ^ node_s;

    // Sent events with the last bit of each EOP on the pins
    if (bits[EvSent] && (last_eop < 0 || last_eop > t || t > last_eop + CountLag)) sent_late++;

    tc_observe(t, state);
    level_step(t, state);
    reader_step(t);
    reply_step(t, state);
    queue_step(t);
    guard_step(t, state);
    next_valid = link_ptr < entries.size() && entries[link_ptr].pending;
    next_msg   = next_valid ? entries[link_ptr].beats : msg;
    next_again = next_valid && entries[link_ptr].started;
  endtask

  always @(posedge clk or negedge rst_raw_n) begin
    if (!rst_raw_n) begin
      edges = 0;
      queue_reset();
      tc_reference_reset();
      msg_valid <= 1'b0;
      msg_again <= 1'b0;
      strobe <= 1'b0;
      flywheel <= 1'b0;
      tc_cfg.tx_write <= 1'b0;
    end else begin
      if (edges >= 2) begin
        observe(longint'(edges) - 2);
        msg_valid <= next_valid;
        msg <= next_msg;
        msg_again <= next_again;
      end
      drive_time(longint'(edges) - 1);
      edges++;
    end
  end

  // Check every packet the node receives against the message the port started
  int unsigned packets_checked = 0;

  task automatic check_packet(spw_packet_t p);
    flight_t flight;
    int unsigned seq;
    byte unsigned expect_bytes[$];
    string where;
    // A link cut inside a control character can leave the node a lone EEP
    if (in_flight.size() == 0) begin
      if (!(p.eep && (reset_cut || p.bytes.size() == 0)))
        fail("packet received with no message started");
      return;
    end
    flight = in_flight.pop_front();
    if (stale > 0) stale--;
    if (flight.reply) begin
      check_reply_packet(flight.seq, p);
      return;
    end
    seq = flight.seq;
    expect_bytes = flight.header;
    for (int i = 0; i < int'(MessageBytes); i++)
      expect_bytes.push_back(message_byte(message_store[seq], i));
    if (!p.eep) begin
      where = "";
      foreach (p.bytes[i]) begin
        if (i >= expect_bytes.size() || p.bytes[i] != expect_bytes[i]) begin
          where = $sformatf(", first difference at byte %0d", i);
          break;
        end
      end
      if (where != "" || p.bytes.size() != expect_bytes.size()) begin
        fail($sformatf("packet of message %0d: %0d bytes, expected %0d%s", seq, p.bytes.size(),
                       expect_bytes.size(), where));
      end
      guards.push_back('{seq, longint'(p.eop_tick)});
      last_eop = longint'(p.eop_tick);
      complete_packets++;
      if (seq_received.exists(seq)) seq_received[seq]++;
      else seq_received[seq] = 1;
    end else begin
      if (p.bytes.size() > expect_bytes.size()) fail("cut packet longer than its message");
      foreach (p.bytes[i])
      if (i < expect_bytes.size() && p.bytes[i] != expect_bytes[i]) begin
        fail($sformatf("cut packet of message %0d differs at byte %0d", seq, i));
        break;
      end
      cut_packets++;
    end
  endtask

  initial begin
    forever begin
      @(node.packet_ev);
      while (packets_checked < node.received.size()) begin
        check_packet(node.received[packets_checked]);
        packets_checked++;
      end
    end
  end

  // Test steps
  task automatic ticks(int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_state(int unsigned state, int unsigned limit, string what);
    for (int unsigned i = 0; i < limit; i++) begin
      if (int'(status.state) == state) return;
      @(negedge clk);
    end
    fail($sformatf("%s: state %0d not reached in %0d ticks (state %0d)", what, state, limit,
                   status.state));
  endtask

  task automatic wait_run(string what);
    for (int unsigned i = 0; i < RunLimit; i++) begin
      if (int'(status.state) == StRun && node.state == StRun) return;
      @(negedge clk);
    end
    fail($sformatf("%s: link not in Run after %0d ticks (port %0d, node %0d)", what, RunLimit,
                   status.state, node.state));
  endtask

  task automatic link_up(string what);
    node.withhold_credit = 1'b0;
    node.enable = 1'b1;
    cfg.enable = 1'b1;
    wait_run(what);
  endtask

  // Bring both ends to a silent Ready
  task automatic quiesce();
    int unsigned quiet;
    cfg.enable = 1'b0;
    node.enable = 1'b0;
    node.withhold_credit = 1'b0;
    quiet = 0;
    for (int unsigned i = 0; i < 2 * RunLimit && quiet < 500; i++) begin
      if (int'(status.state) == StReady && node.state == StReady) quiet++;
      else quiet = 0;
      @(negedge clk);
    end
    if (quiet < 500)
      fail($sformatf("link not quiet in Ready (port %0d, node %0d)", status.state, node.state));
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_raw_n = 1'b0;
    ticks(3);
    rst_raw_n = 1'b1;
  endtask

  // Queue messages and wait until every one is finished and released
  task automatic send_messages(int unsigned count, int unsigned limit, string what);
    want_messages += count;
    for (int unsigned i = 0; i < limit; i++) begin
      if (want_messages == 0 && entries.size() == 0) return;
      @(negedge clk);
    end
    fail($sformatf("%s: messages not finished after %0d ticks (%0d queued, %0d to come)", what,
                   limit, entries.size(), want_messages));
  endtask

  function automatic int unsigned message_ticks(int unsigned period);
    return (MessageBytes + 2) * 10 * period + GuardTicks + 1000;
  endfunction

  function automatic int unsigned clamp_rate(int unsigned rate);
    if (rate < 2) return 2;
    if (rate > 240) return 240;
    return rate;
  endfunction

  task automatic set_rate(int unsigned rate);
    cfg.rate = 8'(rate);
    node.expect_run_ticks = clamp_rate(rate);
  endtask

  function automatic int unsigned error_events();
    int unsigned n;
    n = 0;
    for (int k = 0; k < int'(NumErrorKinds); k++) n += ev_count[k];
    return n;
  endfunction

  // The node may find errors in the bits cut by a deliberate link drop, so only its rate check
  // counts here
  function automatic void expect_no_errors(string what);
    if (node.rate_errors != 0) fail($sformatf("%s: %0d node rate errors", what, node.rate_errors));
  endfunction

  function automatic longint last_tick(ev_e kind);
    for (int n = ev_log.size() - 1; n >= 0; n--) if (ev_log[n].kind == kind) return ev_log[n].tick;
    return -1;
  endfunction

  // Link start, and the change to P_run in Run
  task automatic test_start();
    int unsigned bits_before;
    set_rate(10);
    reset_dut();
    note("link enabled after reset, P_run 10");
    link_up("start");
    note($sformatf("link in Run, node measured %0d bits", node.bits_measured));
    send_messages(10, 10 * message_ticks(10), "start");
    ticks(2000);
    if (int'(status.tx_credit) != node.rx_credit || int'(status.rx_credit) != CreditLimit ||
        node.tx_credit != int'(CreditLimit))
      fail($sformatf("idle link with credit %0d and %0d, expected %0d (the node's grant) and %0d",
                     status.tx_credit, status.rx_credit, node.rx_credit, CreditLimit));
    else note($sformatf("idle credit: transmit %0d, receive %0d", status.tx_credit,
                        status.rx_credit));
    if (node.run_bits == 0) fail("no bit measured at P_run");
    if (node.nulls_seen == 0 || node.fcts_seen == 0) fail("node saw no NULL or no FCT");
    note($sformatf("%0d messages, %0d bits measured, %0d at P_run", complete_packets,
                   node.bits_measured, node.run_bits));

    // Restart from the link enable and time each state
    cfg.enable = 1'b0;
    wait_state(StErrorWait, 2 * ResetTicks, "disable");
    wait_state(StReady, 2 * WaitTicks, "disable");
    ticks(2);
    if (state_length[StErrorReset] != ResetTicks || state_length[StErrorWait] != WaitTicks)
      fail($sformatf("ErrorReset lasted %0d ticks and ErrorWait %0d, expected %0d and %0d",
                     state_length[StErrorReset], state_length[StErrorWait], ResetTicks, WaitTicks));
    bits_before = node.bits_measured;
    link_up("restart");
    send_messages(3, 3 * message_ticks(10), "restart");
    if (node.bits_measured <= bits_before) fail("no bits measured after the restart");
    expect_no_errors("start");
  endtask

  // Restart at 10 Mb/s after an error in Run at P_run 2
  task automatic test_restart();
    int unsigned prior;
    set_rate(2);
    reset_dut();
    link_up("first start");
    send_messages(4, 4 * message_ticks(2), "P_run 2");
    note($sformatf("running at P_run 2, %0d bits measured", node.bits_measured));
    errors_allowed = 1'b1;
    prior = ev_count[EvParity];
    node.inject(SpwInjParity, 2);
    wait_state(StErrorReset, 2000, "parity error in Run");
    ticks(CountLag);
    if (ev_count[EvParity] != prior + 1) fail("no parity event");
    wait_state(StErrorWait, ResetTicks + 10, "restart");
    wait_state(StReady, WaitTicks + 10, "restart");
    ticks(2);
    if (state_length[StErrorReset] != ResetTicks || state_length[StErrorWait] != WaitTicks)
      fail($sformatf("ErrorReset lasted %0d ticks and ErrorWait %0d, expected %0d and %0d",
                     state_length[StErrorReset], state_length[StErrorWait], ResetTicks, WaitTicks));
    wait_run("restart");
    errors_allowed = 1'b0;
    note($sformatf("back in Run, %0d bits measured, %0d rate errors", node.bits_measured,
                   node.rate_errors));
    send_messages(4, 4 * message_ticks(2), "after restart");
    if (node.rate_errors != 0) fail($sformatf("%0d node rate errors", node.rate_errors));
  endtask

  // Clamped bit periods in Run
  task automatic test_rates();
    int unsigned rates[8] = '{241, 255, 0, 1, 240, 2, 3, 100};
    foreach (rates[i]) begin
      int unsigned run_before;
      int unsigned count;
      quiesce();
      set_rate(rates[i]);
      run_before = node.run_bits;
      link_up($sformatf("rate %0d", rates[i]));
      count = (clamp_rate(rates[i]) > 100) ? 1 : 3;
      send_messages(count, count * message_ticks(clamp_rate(rates[i])) + 20_000,
                    $sformatf("rate %0d", rates[i]));
      note($sformatf("SPW_RATE %0d: %0d bits at %0d ticks, %0d rate errors", rates[i],
                     node.run_bits - run_before, clamp_rate(rates[i]), node.rate_errors));
      if (node.run_bits - run_before < 100)
        fail($sformatf("rate %0d: only %0d bits measured in Run", rates[i],
                       node.run_bits - run_before));
    end
    expect_no_errors("rates");
  endtask

  // Random packets from the node, counted and discarded by the port
  task automatic node_packets(int unsigned count, int unsigned max_length);
    for (int unsigned n = 0; n < count; n++) begin
      byte unsigned bytes[$];
      int unsigned length;
      length = (n == 0) ? 0 : (n == 1) ? 1 : rnd(max_length + 1);
      repeat (length) bytes.push_back(8'(rnd(256)));
      node.send_packet(bytes);
    end
  endtask

  task automatic wait_node_sent(int unsigned received_before, int unsigned count, string what);
    for (int unsigned i = 0; i < 400_000; i++) begin
      if (node.send_queue.size() == 0 && ev_count[EvReceived] >= received_before + count) break;
      @(negedge clk);
    end
    ticks(CountLag);
    if (ev_count[EvReceived] != received_before + count)
      fail($sformatf("%s: %0d packets counted, %0d sent", what, ev_count[EvReceived] -
                     received_before, count));
  endtask

  // Receive limits: short node bit periods with skew, and slower ones
  task automatic test_limits();
    int unsigned periods[7] = '{4, 4, 4, 5, 6, 48, 200};
    int skews[7] = '{1, -1, 0, 1, -1, 1, -1};
    set_rate(8);
    foreach (periods[i]) begin
      int unsigned prior;
      quiesce();
      node.run_period_ps = real'(periods[i] * TickPs);
      node.skew_ps = real'(skews[i] * TickPs);
      node.start_period_ps = (i == 1) ? real'(4 * TickPs) : 100_000.0;
      link_up($sformatf("node period %0d", periods[i]));
      prior = ev_count[EvReceived];
      node_packets(12, (periods[i] > 8) ? 8 : 40);
      want_messages += 2;
      wait_node_sent(prior, 12, $sformatf("node period %0d", periods[i]));
      send_messages(0, 3 * message_ticks(8), "with packets received");
      note($sformatf("node bits of %0d ticks, skew %0d: %0d packets counted", periods[i],
                     skews[i], ev_count[EvReceived] - prior));
    end
    node.run_period_ps = 100_000.0;
    node.start_period_ps = 100_000.0;
    node.skew_ps = 0.0;
    expect_no_errors("limits");
  endtask

  // Packets received while sending, and the receive credit
  task automatic test_receive();
    int unsigned prior;
    int unsigned credit_errors;
    quiesce();
    set_rate(240);
    node.run_period_ps = real'(4 * TickPs);
    link_up("slow port");
    prior = ev_count[EvReceived];
    credit_errors = node.errors_detected[SpwErrCredit];
    node_packets(30, 100);
    wait_node_sent(prior, 30, "slow port");
    if (node.errors_detected[SpwErrCredit] != credit_errors)
      fail("the port granted more credit than the node's buffer");
    note($sformatf("P_run 240: %0d packets counted, node credit errors %0d",
                   ev_count[EvReceived] - prior, node.errors_detected[SpwErrCredit] - credit_errors));
    quiesce();
    set_rate(3);
    link_up("fast port");
    prior = ev_count[EvReceived];
    node_packets(20, 60);
    want_messages += 12;
    wait_node_sent(prior, 20, "fast port");

    // Count a packet ended by EEP
    prior = ev_count[EvReceived];
    node.inject(SpwInjEep, 1);
    ticks(1000);
    if (ev_count[EvReceived] != prior + 1) fail("packet ended by EEP not counted");
    send_messages(0, 12 * message_ticks(3), "while receiving");
    note($sformatf("P_run 3: %0d packets counted while %0d messages were sent",
                   ev_count[EvReceived] - prior, complete_packets));
    node.run_period_ps = 100_000.0;
    expect_no_errors("receive");
  endtask

  // Wait for the next complete packet at the node
  task automatic next_complete(output longint eop, output int unsigned seq);
    int unsigned count;
    count = complete_packets;
    wait (complete_packets > count);
    eop = guards[$].eop;
    seq = guards[$].seq;
  endtask

  task automatic test_packets();
    longint eop;
    int unsigned seq;
    int unsigned prior;
    int unsigned finish_prior;

    // Packets without and with the address byte
    quiesce();
    set_rate(8);
    cfg.addr_enable = 1'b0;
    link_up("packets");
    send_messages(12, 12 * message_ticks(8), "no address");
    note($sformatf("%0d packets without address, %0d finished", complete_packets, finishes));
    cfg.addr_enable = 1'b1;
    cfg.addr = 8'(rnd(256));
    set_rate(2);
    quiesce();
    link_up("packets at P_run 2");
    send_messages(12, 12 * message_ticks(2), "address");
    note($sformatf("%0d packets in all, %0d finished", complete_packets, finishes));

    // Link down within G after an EOP
    errors_allowed = 1'b1;
    set_rate(8);
    quiesce();
    link_up("guard");
    prior = resent_starts;
    want_messages += 3;
    next_complete(eop, seq);
    node.inject(SpwInjDisconnect, 0);
    note($sformatf("message %0d ended on tick %0d, node cut the link", seq, eop));
    wait_state(StErrorReset, 3000, "disconnect inside G");
    if (tick >= eop + GuardTicks) fail("link left Run after G");
    wait_run("after the cut");
    send_messages(0, 6 * message_ticks(8), "resent");
    if (!seq_received.exists(seq) || seq_received[seq] < 2)
      fail($sformatf("message %0d not sent again", seq));
    if (resent_starts == prior) fail("no packet started again");
    note($sformatf("message %0d received %0d times, %0d packets started again", seq,
                   seq_received[seq], resent_starts - prior));

    // Link down inside a packet
    prior = cut_packets;
    want_messages += 2;
    begin
      int unsigned chars;
      chars = node.nchars_received;
      wait (node.nchars_received >= chars + 10);
    end
    node.inject(SpwInjDisconnect, 0);
    wait_state(StErrorReset, 3000, "disconnect inside a packet");
    wait_run("after the cut packet");
    send_messages(0, 6 * message_ticks(8), "cut packet");
    if (cut_packets == prior) fail("no packet ended by EEP at the node");
    note($sformatf("%0d packets ended by EEP, all messages finished", cut_packets));

    errors_allowed = 1'b0;

    // Clear the enable on ticks around e + G
    for (int offset = -2; offset <= 2; offset++) begin
      longint cleared;
      link_up("guard edge");
      finish_prior = finishes;
      want_messages += 1;
      next_complete(eop, seq);
      errors_allowed = 1'b1;
      while (tick + 1 < eop + GuardTicks + offset) @(negedge clk);
      cleared = tick + 1;
      cfg.enable = 1'b0;
      wait (int'(status.state) != StRun);
      ticks(2);
      note($sformatf("message %0d, EOP on %0d, enable cleared on e + G %0d, out of Run on e + G %0d, finished %0d",
                     seq, eop, cleared - eop - GuardTicks, left_run_tick - eop - GuardTicks,
                     finishes - finish_prior));
      if ((cleared > eop + GuardTicks) != (finishes > finish_prior))
        fail($sformatf("finish %0s with the enable cleared on e + G %0d",
                       (cleared > eop + GuardTicks) ? "missing" : "given",
                       cleared - eop - GuardTicks));
      wait_state(StReady, 20_000, "disable");
      errors_allowed = 1'b0;
    end
    cfg.addr_enable = 1'b0;
    expect_no_errors("packets");
  endtask

  // Withheld credit and the timeouts
  task automatic test_credit();
    longint zero_tick;
    longint event_tick;
    int unsigned prior;
    int unsigned start_before;
    int unsigned credit_errors;

    // Credit timeout while a packet waits
    quiesce();
    set_rate(4);
    cfg.credit_timeout = 24'd500;
    link_up("credit");
    credit_errors = node.errors_detected[SpwErrCredit];
    node.withhold_credit = 1'b1;
    prior = ev_count[EvCreditTimeout];
    want_messages += 4;
    wait (status.tx_credit == 0);
    ticks(2);
    zero_tick = credit_zero_tick;
    wait (ev_count[EvCreditTimeout] > prior);
    event_tick = last_tick(EvCreditTimeout);
    note($sformatf("credit 0 from tick %0d, credit timeout event on tick %0d (+%0d)", zero_tick,
                   event_tick, event_tick - zero_tick));
    if (event_tick - zero_tick < 500 - 1 || event_tick - zero_tick > 500 + CountLag)
      fail($sformatf("credit timeout %0d ticks after the credit ran out, expected 500",
                     event_tick - zero_tick));
    ticks(2000);
    if (ev_count[EvCreditTimeout] != prior + 1)
      fail($sformatf("%0d credit timeouts in one stretch", ev_count[EvCreditTimeout] - prior));
    if (int'(status.state) != StRun) fail("link left Run on a credit timeout");
    if (node.errors_detected[SpwErrCredit] != credit_errors)
      fail("the port sent characters beyond the node's credit");
    node.withhold_credit = 1'b0;
    send_messages(0, 4 * message_ticks(4), "credit returned");

    // No timeout with the check off
    cfg.credit_timeout = 24'd0;
    node.withhold_credit = 1'b1;
    prior = ev_count[EvCreditTimeout];
    want_messages += 4;
    wait (status.tx_credit == 0);
    ticks(5000);
    if (ev_count[EvCreditTimeout] != prior) fail("credit timeout with the check off");
    node.withhold_credit = 1'b0;
    send_messages(0, 4 * message_ticks(4), "credit returned");
    note("no credit timeout with SPW_CREDIT_TO at 0");
    cfg.credit_timeout = 24'd48000;

    // Start timeout in Started with no peer, twice
    errors_allowed = 1'b1;
    quiesce();
    start_before = ev_count[EvStartTimeout];
    prior = error_events();
    cfg.enable = 1'b1;
    for (int round = 0; round < 2; round++) begin
      wait_state(StStarted, 2 * (ResetTicks + WaitTicks), "no peer");
      wait_state(StErrorReset, StartTimeoutTicks + 100, "start timeout");
      ticks(CountLag);
      note($sformatf("Started lasted %0d ticks, %0d start timeouts", state_length[StStarted],
                     ev_count[EvStartTimeout] - start_before));
      if (state_length[StStarted] != StartTimeoutTicks)
        fail($sformatf("start timeout after %0d ticks in Started, expected %0d",
                       state_length[StStarted], StartTimeoutTicks));
    end
    if (ev_count[EvStartTimeout] != start_before + 2)
      fail($sformatf("%0d start timeouts, expected 2", ev_count[EvStartTimeout] - start_before));
    if (error_events() != prior) fail("error events with no peer");

    // Start timeout in Connecting with the node's credit withheld
    quiesce();
    start_before = ev_count[EvStartTimeout];
    node.withhold_credit = 1'b1;
    node.enable = 1'b1;
    cfg.enable = 1'b1;
    wait_state(StConnecting, 20_000, "withheld FCT");
    wait_state(StErrorReset, StartTimeoutTicks + 100, "start timeout in Connecting");
    ticks(CountLag);
    if (ev_count[EvStartTimeout] != start_before + 1)
      fail("no start timeout in Connecting");
    note("start timeout in Connecting");
    link_up("after the timeouts");
    errors_allowed = 1'b0;
    send_messages(2, 2 * message_ticks(4), "after the timeouts");
  endtask

  // Every error kind in every state where it can arise
  function automatic ev_e error_of(spw_inject_e kind, int unsigned state);
    case (kind)
      SpwInjDisconnect: return EvDisconnect;
      SpwInjParity: return EvParity;
      SpwInjEscape, SpwInjEscEsc, SpwInjEscEep: return EvEscape;
      SpwInjCreditFct, SpwInjNchar: return (state == StRun) ? EvCredit : EvSequence;
      default: return EvSequence;
    endcase
  endfunction

  // Ticks from the start of the character before the injected one to cfg.enable, so that the
  // error lands in the middle of the port's first NULL in Started
  function automatic int unsigned started_delay(spw_inject_e kind);
    case (kind)
      SpwInjParity: return 244;
      SpwInjCreditFct: return 340;
      SpwInjEscape, SpwInjEscEsc, SpwInjEscEep: return 533;
      SpwInjNchar: return 629;
      default: return 821;
    endcase
  endfunction

  task automatic error_case(int unsigned state, spw_inject_e kind);
    int unsigned mark;
    int unsigned left_before;
    int unsigned chars;
    ev_e expect_kind;
    string label;
    expect_kind = error_of(kind, state);
    label = $sformatf("%s in state %0d", kind.name(), state);
    errors_allowed = 1'b1;
    quiesce();

    // Bring the port to the state with the node sending
    case (state)
      StErrorWait: begin
        @(negedge clk);
        rst_raw_n = 1'b0;
        node.enable = 1'b1;
        ticks(3);
        rst_raw_n = 1'b1;
        wait_state(StErrorWait, ResetTicks + 100, label);
        ticks(900);
      end
      StReady: begin
        node.enable = 1'b1;
        ticks(900);
      end
      StStarted: begin
        if (kind == SpwInjDisconnect) begin
          cfg.enable = 1'b1;
          wait_state(StStarted, 1000, label);
          ticks(500);
          node.enable = 1'b1;
          ticks(100);
          node.enable = 1'b0;
        end else begin
          node.enable = 1'b1;
          ticks(900);
        end
      end
      StConnecting: begin
        node.withhold_credit = 1'b1;
        node.enable = 1'b1;
        cfg.enable = 1'b1;
        wait_state(StConnecting, 20_000, label);
        wait (node.state == StRun);
      end
      default: begin
        link_up(label);
        send_messages(1, message_ticks(clamp_rate(cfg.rate)) + 10_000, label);
      end
    endcase

    // Inject
    mark = ev_log.size();
    left_before = ev_count[EvLeftRun];
    if (!(state == StStarted && kind == SpwInjDisconnect)) begin
      chars = node.chars_sent;
      node.inject(kind, 1);
      if (state == StStarted) begin
        wait (node.chars_sent == chars + 1);
        ticks(started_delay(kind));
        cfg.enable = 1'b1;
      end
    end

    // Judge the first error event after the injection
    for (int unsigned i = 0; i < 5000; i++) begin
      bit found;
      found = 1'b0;
      for (int unsigned n = mark; n < ev_log.size(); n++)
      if (ev_log[n].kind < NumErrorKinds) found = 1'b1;
      if (found) break;
      @(negedge clk);
    end
    begin
      int unsigned first;
      first = ev_log.size();
      for (int unsigned n = mark; n < ev_log.size(); n++) begin
        if (ev_log[n].kind < NumErrorKinds) begin
          first = n;
          break;
        end
      end
      if (first == ev_log.size()) begin
        fail($sformatf("%s: no error event", label));
      end else begin
        if (ev_log[first].kind != expect_kind || ev_log[first].state != state)
          fail($sformatf("%s: %s event in state %0d, expected %s in state %0d", label,
                         ev_name(ev_log[first].kind), ev_log[first].state, expect_kind.name(),
                         state));
        else note($sformatf("%s: %s event on tick %0d", label, expect_kind.name(),
                            ev_log[first].tick));

        // Disconnect 408 ticks after the last change, plus the synchronizer
        if (expect_kind == EvDisconnect &&
            (ev_log[first].tick - node_change < DisconnectTicks ||
             ev_log[first].tick - node_change > DisconnectTicks + 2 + CountLag))
          fail($sformatf("%s: disconnect event %0d ticks after the last change at the pins",
                         label, ev_log[first].tick - node_change));

        // One error per trip to ErrorReset
        wait_state(StErrorWait, ResetTicks + 100, label);
        ticks(2);
        if (state_length[StErrorReset] != ResetTicks)
          fail($sformatf("%s: ErrorReset lasted %0d ticks", label, state_length[StErrorReset]));
        for (int unsigned n = first + 1; n < ev_log.size(); n++)
        if (ev_log[n].kind < NumErrorKinds && ev_log[n].tick < tick)
          fail($sformatf("%s: second error event %s on tick %0d", label,
                         ev_name(ev_log[n].kind), ev_log[n].tick));
      end
    end
    if (state == StRun && ev_count[EvLeftRun] != left_before + 1)
      fail($sformatf("%s: %0d left-Run events", label, ev_count[EvLeftRun] - left_before));

    // Back to Run
    link_up({label, ", restart"});
    errors_allowed = 1'b0;
    send_messages(1, message_ticks(clamp_rate(cfg.rate)) + 10_000, {label, ", restart"});
  endtask

  // Peer that stops granting credit and then falls silent while a packet waits
  task automatic starved_disconnect();
    longint zero_tick;
    longint event_tick;
    int unsigned prior;
    int unsigned mark;
    int unsigned first;
    errors_allowed = 1'b1;
    quiesce();
    cfg.credit_timeout = 24'd300;
    link_up("starved port");
    prior = ev_count[EvCreditTimeout];
    node.withhold_credit = 1'b1;
    want_messages += 4;
    wait (status.tx_credit == 0);
    ticks(2);
    zero_tick = credit_zero_tick;
    wait (ev_count[EvCreditTimeout] > prior || tick > zero_tick + 300 + 100);
    event_tick = last_tick(EvCreditTimeout);
    if (ev_count[EvCreditTimeout] != prior + 1 || event_tick - zero_tick < 300 - 1 ||
        event_tick - zero_tick > longint'(300 + CountLag))
      fail($sformatf("starved port: credit 0 from tick %0d, %0d credit timeouts, the last on %0d",
                     zero_tick, ev_count[EvCreditTimeout] - prior, event_tick));
    else note($sformatf("starved port: credit timeout %0d ticks after the credit ran out",
                        event_tick - zero_tick));

    // Silence the node and expect a disconnect out of Run
    mark = ev_log.size();
    node.inject(SpwInjDisconnect, 0);
    wait_state(StErrorReset, int'(DisconnectTicks) + 100, "starved port, silent peer");
    ticks(CountLag);
    first = ev_log.size();
    for (int unsigned n = mark; n < ev_log.size(); n++) begin
      if (ev_log[n].kind < NumErrorKinds) begin
        first = n;
        break;
      end
    end
    if (first == ev_log.size() || ev_log[first].kind != EvDisconnect ||
        ev_log[first].state != StRun)
      fail("starved port, silent peer: no disconnect event in Run");
    else if (ev_log[first].tick - node_change < DisconnectTicks ||
             ev_log[first].tick - node_change > DisconnectTicks + 2 + CountLag)
      fail($sformatf("starved port: disconnect event %0d ticks after the last change at the pins",
                     ev_log[first].tick - node_change));
    else note($sformatf("starved port: disconnect event on tick %0d", ev_log[first].tick));

    // Restart and send the waiting messages again
    link_up("starved port, restart");
    errors_allowed = 1'b0;
    send_messages(0, 4 * message_ticks(clamp_rate(cfg.rate)) + 10_000, "starved port, restart");
    cfg.credit_timeout = 24'd48000;
  endtask

  task automatic test_errors();
    spw_inject_e early[6] = '{
        SpwInjDisconnect, SpwInjParity, SpwInjEscape, SpwInjCreditFct, SpwInjNchar, SpwInjTimeCode
    };
    spw_inject_e connecting[5] = '{
        SpwInjDisconnect, SpwInjParity, SpwInjEscape, SpwInjNchar, SpwInjTimeCode
    };
    spw_inject_e running[6] = '{
        SpwInjDisconnect, SpwInjParity, SpwInjEscape, SpwInjEscEsc, SpwInjEscEep, SpwInjCreditFct
    };
    int unsigned prior;
    set_rate(8);
    foreach (early[i]) error_case(StErrorWait, early[i]);
    foreach (early[i]) error_case(StReady, early[i]);
    foreach (early[i]) error_case(StStarted, early[i]);
    foreach (connecting[i]) error_case(StConnecting, connecting[i]);
    foreach (running[i]) error_case(StRun, running[i]);

    // Data without credit needs a port slower than the node's flood
    set_rate(240);
    node.run_period_ps = real'(4 * TickPs);
    error_case(StRun, SpwInjNchar);
    node.run_period_ps = 100_000.0;
    set_rate(8);

    // A time code in Run is no error
    quiesce();
    link_up("time code in Run");
    prior = error_events();
    node.inject(SpwInjTimeCode, 1);
    ticks(3000);
    if (error_events() != prior || int'(status.state) != StRun)
      fail("time code in Run taken as an error");
    else note("time code in Run taken without an error");

    starved_disconnect();
  endtask

  // Stop a run that hangs
  initial begin
    #(MaxTicks * TickPs);
    $fatal(1, "TEST FAILED: watchdog after %0d ticks", MaxTicks);
  end

  initial begin
    int unsigned seed;
    seed = $urandom();
    void'($value$plusargs("seed=%d", seed));
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "start";
    void'($value$plusargs("RATE=%d", run_rate));
    $display("vt_spw testbench: test %s, seed %0d", test_name, seed);

    // Assert reset with an edge, so every flop clears before the first clock
    #1 rst_raw_n = 1'b0;
    cfg = '0;
    cfg.rate = 8'd48;
    cfg.credit_timeout = 24'd48000;
    cfg.route = 2'd2;
    node.enable = 1'b0;
    node.log_units = 1'b1;
    ticks(4);
    rst_raw_n = 1'b1;

    case (test_name)
      "start": test_start();
      "restart": test_restart();
      "rates": test_rates();
      "limits": test_limits();
      "receive": test_receive();
      "packets": test_packets();
      "credit": test_credit();
      "errors": test_errors();
      "tc_receive": test_tc_receive();
      "tc_exit": test_tc_exit();
      "tc_send": test_tc_send();
      "tc_start": test_tc_start();
      "rate_change": test_rate_change();
      "error_meet": test_error_meet();
      "queue_full": test_queue_full();
      "queue_cut": test_queue_cut();
      "reply_turns": test_reply_turns();
      "reply_drop": test_reply_drop();
      "pid": test_pid();
      default: fail("unknown test");
    endcase

    ticks(100);
    $display("%s: %0d ticks, %0d packets received whole, %0d cut, %0d finished, %0d resent", test_name,
             tick, complete_packets, cut_packets, finishes, resent_starts);
    $display("first NULLs checked at the pins: %0d", first_nulls);
    $display("events: disconnect %0d, parity %0d, escape %0d, credit %0d, sequence %0d, start timeout %0d, credit timeout %0d, left Run %0d, received %0d, sent %0d",
             ev_count[EvDisconnect], ev_count[EvParity], ev_count[EvEscape], ev_count[EvCredit],
             ev_count[EvSequence], ev_count[EvStartTimeout], ev_count[EvCreditTimeout],
             ev_count[EvLeftRun], ev_count[EvReceived], ev_count[EvSent]);
    if (ev_count[EvSent] != complete_packets)
      fail($sformatf("%0d sent events for %0d packets received whole", ev_count[EvSent],
                     complete_packets));
    if (sent_late != 0)
      fail($sformatf("%0d sent events more than %0d ticks from the EOP at the node", sent_late,
                     CountLag));
    if (first_nulls == 0) fail("no first NULL seen at the pins");
    if (ev_count[EvResent] != resent_starts)
      fail($sformatf("%0d resent events for %0d packets started again", ev_count[EvResent],
                     resent_starts));
    foreach (wait_worst[period])
      $display("longest wait of a time code at P_run %0d: %0d ticks, bound %0d", period,
               wait_worst[period], code_bound(period));
    reply_summary();
    if (node.tc_rule_errors != 0)
      fail($sformatf("node found %0d time-code rule errors", node.tc_rule_errors));
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
