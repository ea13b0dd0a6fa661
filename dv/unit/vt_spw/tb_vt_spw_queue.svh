// Receive queue and reply tests of the SpaceWire port unit testbench

  // Queue reader
  typedef enum int unsigned {
    DrainAlways,
    DrainStall,
    DrainTrickle
  } drain_e;

  typedef struct {
    byte unsigned bytes[$];
    bit           eep;
  } rx_packet_t;

  drain_e drain_mode = DrainAlways;
  int unsigned drain_every = 1;
  int unsigned drain_phase = 0;
  bit drain_on = 1'b1;
  bit rx_check = 1'b0;
  rx_packet_t rx_expect[$];
  byte unsigned rx_open[$];
  int unsigned rx_popped = 0;
  int unsigned rx_packets_whole = 0;
  int unsigned rx_packets_cut = 0;
  longint rx_eep_ticks[$];

  assign rx_pop = rx_valid && drain_on;

  // Pop on chosen ticks only, without drawing from the shared generator
  always @(negedge clk) begin
    case (drain_mode)
      DrainStall: drain_on = 1'b0;
      DrainTrickle: begin
        drain_on = drain_phase == 0;
        drain_phase = (drain_phase + 1) % drain_every;
      end
      default: drain_on = 1'b1;
    endcase
  end

  // Judge each packet read from the queue against what the node sent
  function automatic void rx_packet_end(spw_nchar_t c, longint t);
    rx_packet_t head;
    bit prefix;
    if (c.kind == SpwCharEep) rx_eep_ticks.push_back(t);
    if (!rx_check) begin
      rx_open = {};
      return;
    end
    if (rx_expect.size() == 0) begin
      fail($sformatf("packet of %0d bytes read from the queue with none sent", rx_open.size()));
      rx_open = {};
      return;
    end
    head   = rx_expect.pop_front();
    prefix = rx_open.size() <= head.bytes.size();
    foreach (rx_open[i]) if (i < head.bytes.size() && rx_open[i] != head.bytes[i]) prefix = 1'b0;
    if (c.kind == SpwCharEop) begin
      if (head.eep || !prefix || rx_open.size() != head.bytes.size())
        fail($sformatf(
             "queue packet of %0d bytes ended by EOP, sent %0d bytes%s",
             rx_open.size(),
             head.bytes.size(),
             head.eep ? " ended by EEP" : ""
             ));
      rx_packets_whole++;
    end else begin
      if (!prefix)
        fail($sformatf(
             "queue packet of %0d bytes ended by EEP is no prefix of the %0d sent",
             rx_open.size(),
             head.bytes.size()
             ));
      if (!head.eep) rx_packets_cut++;
    end
    rx_open = {};
  endfunction

  function automatic void reader_step(longint t);
    if (rx_pop !== 1'b1) return;
    if (rx_valid !== 1'b1) fail("pop with the queue empty");
    rx_popped++;
    if (rx_char.kind == SpwCharData) rx_open.push_back(rx_char.data);
    else rx_packet_end(rx_char, t);
  endfunction

  // Send a packet from the node and expect it in the queue
  task automatic node_send(int unsigned length, bit eep = 1'b0);
    rx_packet_t p;
    repeat (length) p.bytes.push_back(8'(rnd(256)));
    p.eep = eep;
    rx_expect.push_back(p);
    if (eep) node.send_packet_eep(p.bytes);
    else node.send_packet(p.bytes);
  endtask

  task automatic wait_queue_read(int unsigned limit, string what);
    for (int unsigned i = 0; i < limit; i++) begin
      if (rx_expect.size() == 0 && node.send_queue.size() == 0 && rx_valid !== 1'b1) return;
      @(negedge clk);
    end
    fail($sformatf(
         "%s: %0d packets not read from the queue after %0d ticks", what, rx_expect.size(), limit));
  endtask

  // Reply source, as the target drives it
  typedef struct {
    byte unsigned bytes[$];
    longint       offered;
    longint       first_take;
    longint       eop_take;
    longint       ended;
    bit           sent;
    bit           dropped;
    longint       node_eop;
    longint       node_start;
    bit           node_whole;
    int unsigned  period;
  } reply_rec_t;

  reply_rec_t reply_log[$];
  int reply_open_index = -1;
  int unsigned reply_pos = 0;
  byte unsigned reply_requests[$][$];
  bit offer_on_run = 1'b0;
  longint reply_quiet_until = 0;
  int unsigned replies_sent = 0;
  int unsigned replies_dropped = 0;
  int unsigned drops_waiting = 0;
  int unsigned drops_sending = 0;
  int unsigned drops_after_eop = 0;

  // Turns of replies and messages at packet boundaries
  int unsigned last_source = 0;
  longint boundary_tick = -1;
  bit boundary_next = 1'b0;
  bit msg_valid_at_boundary = 1'b0;
  int unsigned reply_turns = 0;
  int unsigned message_turns = 0;

  function automatic spw_nchar_t reply_nchar(int index, int unsigned position);
    if (position >= reply_log[index].bytes.size()) return '{kind: SpwCharEop, data: '0};
    return '{kind: SpwCharData, data: reply_log[index].bytes[position]};
  endfunction

  // The reply still waits for its first take at the boundary
  function automatic bit reply_waited(longint at);
    return reply_open_index >= 0 && reply_log[reply_open_index].offered <= at &&
          reply_log[reply_open_index].first_take < 0;
  endfunction

  function automatic void message_started(longint t);
    if (last_source == 1 && reply_waited(boundary_tick))
      fail($sformatf(
           "two messages in a row with a reply waiting from tick %0d",
           reply_log[reply_open_index].offered
           ));
    if (reply_waited(boundary_tick)) message_turns++;
    last_source = 1;
  endfunction

  task automatic reply_step(longint t, int unsigned state);
    bit link_up;
    link_up = state == StRun && cfg.enable;

    // Mark each packet boundary: Run entered, or an EOP taken
    if (state == StRun && state_prev != StRun) begin
      boundary_tick = t;
      msg_valid_at_boundary = msg_valid;
    end
    if (msg_sent) begin
      boundary_tick = t;
      msg_valid_at_boundary = 1'b0;
    end
    if (boundary_tick == t && boundary_next) msg_valid_at_boundary = msg_valid;
    boundary_next = 1'b0;

    if (reply_open_index >= 0 && t >= reply_log[reply_open_index].offered) begin
      int i;
      i = reply_open_index;
      if (reply_take) begin
        if (reply_valid !== 1'b1) fail("reply_take_o with no reply offered");
        if (reply_pos == 0) begin
          flight_t f;
          f.seq   = i;
          f.reply = 1'b1;
          start_flight(f);
          reply_log[i].first_take = t;
          if (last_source == 2 && msg_valid_at_boundary)
            fail("two replies in a row with a message waiting");
          if (last_source == 1 && msg_valid) reply_turns++;
          last_source = 2;
        end
        if (reply_pos == reply_log[i].bytes.size()) begin
          reply_log[i].eop_take = t;
          reply_valid <= 1'b0;
          boundary_tick = t + 1;
          boundary_next = 1'b1;
          msg_valid_at_boundary = 1'b0;
        end else begin
          reply_pos++;
          reply_char <= reply_nchar(i, reply_pos);
        end
      end
      if (reply_sent && reply_drop) fail("reply sent and dropped on one tick");
      if (!link_up && !reply_sent && !reply_drop)
        fail($sformatf(
             "reply not dropped with the link in state %0d and enable %0d", state, cfg.enable));
      if (reply_drop && link_up) fail("reply dropped with the link up");
      if (reply_sent) begin
        if (reply_log[i].eop_take < 0) fail("reply sent before its EOP was taken");
        else if (t != reply_log[i].eop_take + 1 + 5 * longint'(reply_log[i].period))
          fail($sformatf(
               "reply sent on tick %0d, EOP taken on %0d at P_run %0d",
               t,
               reply_log[i].eop_take,
               reply_log[i].period
               ));
        reply_log[i].sent = 1'b1;
        replies_sent++;
      end
      if (reply_drop) begin
        reply_log[i].dropped = 1'b1;
        replies_dropped++;
        if (reply_log[i].first_take < 0) drops_waiting++;
        else if (reply_log[i].eop_take < 0) drops_sending++;
        else drops_after_eop++;
        reply_valid <= 1'b0;
      end
      if (reply_sent || reply_drop) begin
        reply_log[i].ended = t;
        reply_open_index   = -1;
        reply_quiet_until  = t + 2;
      end
    end else if (reply_sent || reply_drop || reply_take) begin
      fail("reply event with no reply offered");
    end

    // Offer the next reply, seen by the port from the next tick
    // A tie at the entry to Run needs the offer on the tick before, which only the link's next
    // state shows.
    if (reply_open_index < 0 && reply_requests.size() != 0 && t >= reply_quiet_until &&
          (!offer_on_run || (state == StConnecting && dut.u_link.state_d == SpwRun))) begin
      reply_rec_t r;
      offer_on_run = 1'b0;
      r.bytes = reply_requests.pop_front();
      r.offered = t + 1;
      r.first_take = -1;
      r.eop_take = -1;
      r.ended = -1;
      r.node_eop = -1;
      r.node_start = -1;
      r.period = clamp_rate(cfg.rate);
      reply_log.push_back(r);
      reply_open_index = reply_log.size() - 1;
      reply_pos = 0;
      reply_valid <= 1'b1;
      reply_char  <= reply_nchar(reply_open_index, 0);
    end
  endtask

  task automatic offer_reply(int unsigned length);
    byte unsigned bytes[$];
    repeat (length) bytes.push_back(8'(rnd(256)));
    reply_requests.push_back(bytes);
  endtask

  // Check a reply packet at the node
  function automatic void check_reply_packet(int unsigned index, spw_packet_t p);
    bit same;
    same = p.bytes.size() <= reply_log[index].bytes.size();
    foreach (p.bytes[i])
    if (i < reply_log[index].bytes.size() && p.bytes[i] != reply_log[index].bytes[i]) same = 1'b0;
    if (!same || (!p.eep && p.bytes.size() != reply_log[index].bytes.size()))
      fail($sformatf(
           "reply %0d reached the node as %0d bytes%s, offered %0d",
           index,
           p.bytes.size(),
           p.eep ? " and EEP" : "",
           reply_log[index].bytes.size()
           ));
    if (!p.eep) begin
      reply_log[index].node_eop = longint'(p.eop_tick);
      reply_log[index].node_start = longint'(p.start_tick);
      reply_log[index].node_whole = 1'b1;
      last_eop = longint'(p.eop_tick);
      complete_packets++;
    end else begin
      cut_packets++;
    end
  endfunction

  task automatic wait_replies(int unsigned limit, string what);
    for (int unsigned i = 0; i < limit; i++) begin
      if (reply_requests.size() == 0 && reply_open_index < 0) return;
      @(negedge clk);
    end
    fail($sformatf(
         "%s: replies not ended after %0d ticks (%0d to come)", what, limit, reply_requests.size()));
  endtask

  // Every reply ends once, and a reply sent reached the node whole with the sending point
  // two bits after its EOP's last bit. A reply dropped after its EOP was taken may still
  // arrive whole.
  function automatic void reply_summary();
    longint worst;
    worst = -1;
    foreach (reply_log[i]) begin
      if (reply_log[i].sent && reply_log[i].dropped) fail($sformatf("reply %0d sent and dropped", i));
      if (reply_log[i].sent) begin
        if (!reply_log[i].node_whole) fail($sformatf("reply %0d sent but not received whole", i));
        else if (reply_log[i].ended != reply_log[i].node_eop + 2 * longint'(reply_log[i].period))
          fail($sformatf(
               "reply %0d sent on tick %0d, its EOP's last bit on %0d at P_run %0d",
               i,
               reply_log[i].ended,
               reply_log[i].node_eop,
               reply_log[i].period
               ));
      end
      if (reply_log[i].dropped && reply_log[i].eop_take < 0 && reply_log[i].node_whole)
        fail($sformatf("reply %0d dropped before its EOP but received whole", i));
      if (reply_log[i].node_whole && reply_log[i].node_start - reply_log[i].offered > worst)
        worst = reply_log[i].node_start - reply_log[i].offered;
    end
    if (reply_open_index >= 0 && !reply_log[reply_open_index].sent)
      fail("reply still open at the end");
    if (reply_log.size() != 0)
      $display(
          "replies: %0d offered, %0d sent, %0d dropped (%0d waiting, %0d sending, %0d after the EOP), turns %0d reply first and %0d message first, longest start %0d ticks",
          reply_log.size(),
          replies_sent,
          replies_dropped,
          drops_waiting,
          drops_sending,
          drops_after_eop,
          reply_turns,
          message_turns,
          worst
      );
    if (rx_popped != 0)
      $display(
          "queue: %0d characters read, %0d packets whole, %0d cut by EEP",
          rx_popped,
          rx_packets_whole,
          rx_packets_cut
      );
  endfunction

  // Queue level and the FCT rule, from the receive credit that the port reports: a step of -1
  // is a character taken, +8 an FCT and +7 both
  bit level_watch = 1'b0;
  int model_level = 0;
  int watch_credit = 0;
  bit watch_pop = 1'b0;
  int level_peak = 0;
  int grant_peak = 0;
  int unsigned grants_checked = 0;
  int unsigned ticks_at_limit = 0;

  task automatic start_level_watch();
    wait (rx_valid !== 1'b1 && int'(status.state) == StRun);
    @(negedge clk);
    model_level  = 0;
    watch_credit = int'(status.rx_credit);
    watch_pop    = 1'b0;
    level_watch  = 1'b1;
  endtask

  function automatic void level_step(longint t, int unsigned state);
    int credit;
    int delta;
    bit fct;
    bit taken;
    if (!level_watch) return;
    if (state != StRun) begin
      level_watch = 1'b0;
      return;
    end
    credit = int'(status.rx_credit);
    delta  = credit - watch_credit;
    fct    = delta == 7 || delta == 8;
    taken  = delta == -1 || delta == 7;
    if (!(delta inside {-1, 0, 7, 8}))
      fail($sformatf("receive credit stepped from %0d to %0d", watch_credit, credit));
    if (fct) begin
      grants_checked++;
      if (watch_credit > 48 || model_level + watch_credit > 55)
        fail($sformatf("FCT sent with credit %0d and %0d characters queued", watch_credit, model_level
             ));
    end
    model_level += int'(taken) - int'(watch_pop);
    if (model_level < 0 || model_level > int'(SpwRxQueueDepth))
      fail($sformatf("queue level %0d", model_level));
    if ((model_level != 0) != (rx_valid === 1'b1))
      fail($sformatf("rx_valid_o %0d with %0d characters queued", rx_valid, model_level));
    if (model_level > level_peak) level_peak = model_level;
    if (model_level + credit > grant_peak) grant_peak = model_level + credit;
    if (model_level + credit == int'(SpwRxQueueDepth) - 1) ticks_at_limit++;
    watch_credit = credit;
    watch_pop = rx_pop;
  endfunction

  // Hold the queue with the peer's credit at its limit, then trickle and drain it (RM1)
  task automatic test_queue_full();
    int unsigned credit_errors;
    int unsigned popped;
    int peer_peak;
    int drained_credit;
    quiesce();
    set_rate(8);
    node.run_period_ps = real'(4 * TickPs);
    rx_check = 1'b1;
    link_up("queue full");
    ticks(3000);
    if (node.tx_credit != int'(CreditLimit))
      fail($sformatf("node credit %0d on an idle link", node.tx_credit));
    credit_errors = node.errors_detected[SpwErrCredit];
    start_level_watch();
    drain_mode = DrainStall;
    popped = rx_popped;
    repeat (8) node_send(40 + rnd(80));
    peer_peak = 0;
    for (int unsigned i = 0; i < 40_000; i++) begin
      if (node.tx_credit > peer_peak) peer_peak = node.tx_credit;
      if (node.tx_credit == 0 && model_level == int'(CreditLimit)) break;
      @(negedge clk);
    end
    ticks(5000);
    note($sformatf(
         "queue held: %0d characters queued, receive credit %0d, node credit %0d",
         model_level,
         status.rx_credit,
         node.tx_credit
         ));
    if (model_level != int'(CreditLimit) || status.rx_credit != 0 || node.tx_credit != 0 ||
          rx_popped != popped)
      fail("queue not held at 56 characters with the credit spent");

    // Trickle: each pop makes room, and the grant follows once 8 places are free
    drain_mode  = DrainTrickle;
    drain_every = 120;
    for (int unsigned i = 0; i < 60_000; i++) begin
      if (node.tx_credit > peer_peak) peer_peak = node.tx_credit;
      @(negedge clk);
    end
    note($sformatf(
         "trickle: %0d FCTs checked, level peak %0d, level and credit peak %0d, %0d ticks at 63",
         grants_checked,
         level_peak,
         grant_peak,
         ticks_at_limit
         ));
    if (grant_peak != int'(SpwRxQueueDepth) - 1 || ticks_at_limit == 0)
      fail($sformatf("the queue and credit never reached 63 (peak %0d)", grant_peak));

    // Drain, and the grants resume
    drain_mode = DrainAlways;
    wait_queue_read(200_000, "queue full");
    ticks(3000);

    // An FCT is granted only at a receive credit of 48 or less, so the node's credit settles
    // short of 56 by the characters sent since the idle check, modulo 8
    drained_credit = int'(CreditLimit) - int'((rx_popped - popped) % 8);
    if (node.tx_credit != drained_credit)
      fail($sformatf(
           "node credit %0d after the queue drained, %0d expected after %0d characters",
           node.tx_credit,
           drained_credit,
           rx_popped - popped
           ));
    if (node.errors_detected[SpwErrCredit] != credit_errors || peer_peak > int'(CreditLimit))
      fail($sformatf("peer credit reached %0d", peer_peak));
    note($sformatf(
         "drained: %0d packets read whole, node credit peak %0d, back to %0d",
         rx_packets_whole,
         peer_peak,
         node.tx_credit
         ));
    level_watch = 1'b0;
    rx_check = 1'b0;
    node.run_period_ps = 100_000.0;
    expect_no_errors("queue full");
  endtask

  // EEP written on the tick the link leaves Run inside a received packet
  task automatic cut_received(int unsigned how, string label);
    int unsigned cut_before;
    int unsigned eeps_before;
    int unsigned cut_at;
    errors_allowed = 1'b1;
    cut_before = rx_packets_cut;
    eeps_before = rx_eep_ticks.size();
    node_send(400);
    cut_at = 10 + rnd(30);
    wait (rx_open.size() >= cut_at);
    case (how)
      0: cfg.enable = 1'b0;
      1: node.inject(SpwInjDisconnect, 0);
      default: node.inject(SpwInjParity, 1);
    endcase
    wait_state(StErrorReset, 5000, label);
    ticks(20);
    if (rx_packets_cut != cut_before + 1 || rx_eep_ticks.size() != eeps_before + 1)
      fail($sformatf("%s: no EEP read after the cut", label));
    else if (rx_eep_ticks[$] != left_run_tick + 1)
      fail($sformatf(
           "%s: EEP read on tick %0d, link out of Run from %0d", label, rx_eep_ticks[$], left_run_tick
           ));
    else
      note($sformatf(
           "%s: EEP read on tick %0d, out of Run from %0d", label, rx_eep_ticks[$], left_run_tick));
    link_up({label, ", restart"});
    errors_allowed = 1'b0;
    node_send(20);
    wait_queue_read(100_000, label);
  endtask

  task automatic test_queue_cut();
    int unsigned eeps_before;
    quiesce();
    set_rate(8);
    node.run_period_ps = real'(4 * TickPs);
    rx_check = 1'b1;
    link_up("queue cut");
    node_send(30);
    wait_queue_read(100_000, "queue cut");
    cut_received(0, "enable cleared in a received packet");
    cut_received(1, "disconnection in a received packet");
    cut_received(2, "parity error in a received packet");

    // No EEP for a cut between packets
    eeps_before = rx_eep_ticks.size();
    errors_allowed = 1'b1;
    cfg.enable = 1'b0;
    wait_state(StErrorReset, 5000, "cut between packets");
    ticks(20);
    if (rx_eep_ticks.size() != eeps_before) fail("EEP queued for a cut between packets");
    link_up("cut between packets, restart");
    errors_allowed = 1'b0;

    // A full queue takes the EEP of a cut as its last place
    start_level_watch();
    drain_mode = DrainStall;
    node_send(400);
    wait (model_level == int'(CreditLimit) && node.tx_credit == 0);
    drain_mode  = DrainTrickle;
    drain_every = 200;
    wait (status.rx_credit != 0);
    drain_mode = DrainStall;
    wait (model_level == int'(SpwRxQueueDepth) - 1);
    ticks(200);
    note($sformatf(
         "queue at %0d characters with credit %0d, link enable cleared", model_level, status.rx_credit
         ));
    errors_allowed = 1'b1;
    eeps_before = rx_eep_ticks.size();
    cfg.enable = 1'b0;
    wait_state(StErrorReset, 5000, "cut with the queue full");
    ticks(20);
    drain_mode = DrainAlways;
    wait (rx_eep_ticks.size() > eeps_before || tick > left_run_tick + 1000);
    if (rx_eep_ticks.size() == eeps_before) fail("no EEP after the cut with the queue full");
    link_up("after the full cut");
    errors_allowed = 1'b0;
    node_send(20);
    wait_queue_read(100_000, "after the full cut");
    note($sformatf("%0d packets read whole, %0d cut", rx_packets_whole, rx_packets_cut));
    rx_check = 1'b0;
    node.run_period_ps = 100_000.0;
  endtask

  // Replies and messages at the packet boundaries, with and without the identifier

  task automatic test_reply_turns();
    longint worst;
    int unsigned first;
    quiesce();
    set_rate(4);
    link_up("turns");
    want_messages += 12;
    for (int unsigned i = 0; i < 12; i++) offer_reply(4 + rnd(60));
    send_messages(0, 12 * message_ticks(4) + 50_000, "turns");
    wait_replies(200_000, "turns");
    note($sformatf("turns: %0d replies first, %0d messages first", reply_turns, message_turns));

    // Replies alone on an idle link, each offered at a random phase of the transmitter
    first = reply_log.size();
    for (int unsigned i = 0; i < 20; i++) begin
      ticks(rnd(200));
      offer_reply(1 + rnd(12));
      wait_replies(20_000, "reply alone");
    end
    worst = 0;
    for (int unsigned i = first; i < reply_log.size(); i++) begin
      if (reply_log[i].node_start - reply_log[i].offered > worst)
        worst = reply_log[i].node_start - reply_log[i].offered;
      if (reply_log[i].node_start > reply_log[i].offered + 36 * clamp_rate(cfg.rate) + 1)
        fail($sformatf("reply %0d offered on tick %0d started on %0d", i, reply_log[i].offered,
                       reply_log[i].node_start));
    end
    note($sformatf("replies alone: first bit on the pins at most %0d ticks after the offer (bound %0d)",
                   worst, 36 * clamp_rate(cfg.rate) + 1));

    // A tie at the entry to Run after a reply went last
    ticks(100);
    errors_allowed = 1'b1;
    node.inject(SpwInjDisconnect, 0);
    wait_state(StErrorReset, 5000, "tie at Run");
    want_messages += 2;
    offer_on_run = 1'b1;
    offer_reply(10);
    wait_run("tie at Run");
    errors_allowed = 1'b0;
    send_messages(0, 2 * message_ticks(4) + 10_000, "tie at Run");
    wait_replies(20_000, "tie at Run");
    if (message_turns == 0) fail("no message went first at a tie");
    if (reply_turns == 0) fail("no reply went first at a tie");
    expect_no_errors("turns");
  endtask

  // Reply dropped while waiting, while sent and after its EOP, and the sending point
  task automatic drop_reply_at(longint at, string label);
    while (tick + 1 < at) @(negedge clk);
    errors_allowed = 1'b1;
    cfg.enable = 1'b0;
    wait_state(StErrorReset, 100, label);
    ticks(CountLag);
    link_up({label, ", restart"});
    errors_allowed = 1'b0;
  endtask

  task automatic test_reply_drop();
    int unsigned dropped;
    int unsigned cut_at;
    int index;
    longint send_tick;
    quiesce();
    set_rate(16);
    link_up("drops");

    // Waiting behind a message
    dropped = drops_waiting;
    want_messages += 1;
    wait (msg_start === 1'b1);
    offer_reply(12);
    ticks(20);
    drop_reply_at(tick + 1, "reply waiting behind a message");
    if (drops_waiting != dropped + 1) fail("reply waiting behind a message not dropped");
    send_messages(0, message_ticks(16) + 10_000, "after the waiting drop");

    // Offered with the link down
    errors_allowed = 1'b1;
    cfg.enable = 1'b0;
    wait_state(StErrorReset, 100, "reply with the link down");
    offer_reply(6);
    ticks(10);
    if (drops_waiting != dropped + 2) fail("reply offered with the link down not dropped");
    link_up("reply with the link down, restart");
    errors_allowed = 1'b0;

    // In the middle of the reply, by a disconnection
    dropped = drops_sending;
    offer_reply(120);
    cut_at = 20 + rnd(60);
    wait (reply_pos >= cut_at);
    errors_allowed = 1'b1;
    node.inject(SpwInjDisconnect, 0);
    wait_state(StErrorReset, 5000, "disconnection in a reply");
    link_up("disconnection in a reply, restart");
    errors_allowed = 1'b0;
    if (drops_sending != dropped + 1) fail("reply cut by a disconnection not dropped");

    // After the EOP, and on each tick around the sending point
    for (int offset = -6; offset <= 1; offset++) begin
      dropped = replies_dropped;
      offer_reply(5 + rnd(20));
      index = int'(reply_log.size());
      wait (reply_log.size() > index && reply_log[index].eop_take >= 0);
      send_tick = reply_log[index].eop_take + 1 + 5 * 16;
      drop_reply_at(send_tick + offset, $sformatf("enable cleared on the sending point %0d", offset));
      if ((offset < 0) != (replies_dropped == dropped + 1) || reply_log[index].sent == (offset < 0))
        fail($sformatf(
             "enable cleared on the sending point %0d: reply %0s",
             offset,
             reply_log[index].sent ? "sent" : "dropped"
             ));
    end
    note($sformatf(
         "drops: %0d waiting, %0d sending, %0d after the EOP",
         drops_waiting,
         drops_sending,
         drops_after_eop
         ));

    // Messages and replies after the drops
    want_messages += 4;
    for (int unsigned i = 0; i < 4; i++) offer_reply(10 + rnd(30));
    send_messages(0, 4 * message_ticks(16) + 50_000, "after the drops");
    wait_replies(100_000, "after the drops");
    expect_no_errors("drops");
  endtask

  // Messages with the protocol identifier, with guards, resends and replies between them
  task automatic test_pid();
    longint eop;
    int unsigned seq;
    int unsigned prior;
    bit [1:0] modes[3] = '{2'b11, 2'b01, 2'b10};
    foreach (modes[m]) begin
      quiesce();
      set_rate(4);
      cfg.addr_enable = modes[m][1];
      cfg.pid_enable = modes[m][0];
      cfg.addr = 8'(rnd(256));
      cfg.pid = 8'(8'hF0 + rnd(15));
      link_up("identifier");
      want_messages += 6;
      for (int unsigned i = 0; i < 4; i++) offer_reply(8 + rnd(30));
      send_messages(0, 6 * message_ticks(4) + 50_000, "identifier");
      wait_replies(100_000, "identifier");
      note($sformatf(
           "address byte %0d, identifier %0d (%0h): %0d packets whole",
           modes[m][1],
           modes[m][0],
           cfg.pid,
           complete_packets
           ));
    end

    // The identifier is read when a packet starts
    want_messages += 3;
    wait (msg_start === 1'b1);
    ticks(40);
    cfg.pid = 8'(8'hF0 + rnd(15));
    send_messages(0, 3 * message_ticks(4) + 10_000, "identifier changed");

    // A disconnection inside a guard, with replies in between, resends the messages only
    errors_allowed = 1'b1;
    cfg.pid_enable = 1'b1;
    prior = resent_starts;
    want_messages += 3;
    next_complete(eop, seq);
    offer_reply(16);
    node.inject(SpwInjDisconnect, 0);
    wait_state(StErrorReset, 3000, "disconnection inside G");
    wait_run("after the cut");
    errors_allowed = 1'b0;
    offer_reply(12);
    send_messages(0, 6 * message_ticks(4) + 20_000, "resent");
    wait_replies(50_000, "resent");
    if (resent_starts == prior) fail("no message sent again");
    note($sformatf(
         "message %0d received %0d times, %0d packets started again",
         seq,
         seq_received[seq],
         resent_starts - prior
         ));
    cfg.addr_enable = 1'b0;
    cfg.pid_enable  = 1'b0;
    expect_no_errors("identifier");
  endtask
