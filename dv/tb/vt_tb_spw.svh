// SpaceWire port

// Link timing in ticks, from the specification
localparam int SpwStartPeriod = 48;
localparam int SpwStartTicks = 6144;
localparam int SpwGuard = 3456;
localparam int SpwMinPeriod = 2;
localparam int SpwMaxPeriod = 240;
localparam int SpwIrqBit = 12;
localparam int SpwMessageBytes = 24;

// Ticks between the port's state and its registered pins, either way
localparam int SpwPinLag = 3;

// Node bit period in Run unless a test sets another, fast enough to return credit at 240 Mb/s
localparam int PeerRunTicks = 6;

// Ticks from the last bit of the node's first FCT at the port's pins to the port's Run, at most
localparam int SpwRunEntryTicks = 12;

// Character kinds as decoded from the pins
localparam int SpwCharData = 0;
localparam int SpwCharFct = 1;
localparam int SpwCharEop = 2;
localparam int SpwCharEep = 3;
localparam int SpwCharEsc = 4;

// Time codes to the node and the node's logs of the codes it sent and received, which tb_top passes on
typedef struct {
  byte unsigned code;
  longint at_tick;
  bit bad_parity;
  bit in_packet;
} spw_tc_request_t;

spw_tc_request_t node_tc_requests[$];
vt_tb_spw_pkg::spw_tc_tx_t node_tc_sent[$];
vt_tb_spw_pkg::spw_tc_rx_t node_tc_received[$];
int unsigned node_tc_rule_errors;
int unsigned node_tc_missed;

// Characters of one direction of the link, decoded from its pins as seen on each tick. A change after a
// silence longer than the slowest bit starts a transmitter run, whose first bit begins a character.
class vt_spw_chars;
  bit x;
  longint last_bit = -1;
  int bits;
  bit flag;
  bit [7:0] value;
  bit escaped;
  longint char_first;
  longint esc_first;

  // last character ended
  int kind;
  longint first;
  longint last;
  bit after_esc;

  function void restart();
    bits = 0;
    escaped = 0;
  endfunction

  // Take the pins of tick t; returns 1 when a character ends on this tick
  function bit take(longint t, bit d, bit s);
    if ((d ^ s) == x) return 0;
    x = d ^ s;
    if (last_bit < 0 || t - last_bit > SpwMaxPeriod + 10) restart();
    last_bit = t;
    if (bits == 0) char_first = t;
    if (bits == 1) flag = d;
    if (bits >= 2) value[bits-2] = d;
    bits++;
    if (bits < 2 || bits != (flag ? 4 : 10)) return 0;
    kind = flag ? SpwCharFct + int'({value[0], value[1]}) : SpwCharData;
    first = char_first;
    last = t;
    after_esc = escaped;
    escaped = kind == SpwCharEsc && !escaped;
    if (escaped) esc_first = char_first;
    bits = 0;
    return 1;
  endfunction
endclass

// Cover events of the link
localparam int SpwEventWhole = 0;
localparam int SpwEventCut = 1;
localparam int SpwEventRepeat = 2;
localparam int SpwEventAbandon = 3;
localparam int SpwEventExit = 4;
localparam int SpwEventStartTimeout = 5;
localparam int SpwEventCreditTimeout = 6;
localparam int SpwEventPeerPacket = 7;

// Link side of the testbench: the peer's settings, the port's pins and the scoreboard of the link
class vt_spw;
  vt_env env;
  virtual vt_tb_if vif;
  virtual vt_tb_peer_if peer;

  // port settings as last written
  bit [31:0] ctrl;
  int rate;

  // peer settings
  bit peer_enable;
  real start_period_ps;
  real run_period_ps;
  real skew_ps;
  int unsigned buffer_chars;
  bit withhold_credit;
  bit drain;
  int unsigned expect_run_ticks;

  // link messages by sequence number, the whole packets and the starts of each
  bit [191:0] message[int unsigned];
  int copies[int unsigned];
  bit started[int unsigned];
  bit abandoned[int unsigned];
  bit on_stream[int unsigned];
  longint link_messages;
  longint link_alone;
  int taken;

  // messages of the last run before a reset, for the packet that the reset cuts, and the bytes
  // ahead of a message as the model gave them on the last tick before the reset
  bit [191:0] before_reset[int unsigned];
  bit cut_by_reset;
  typedef bit [7:0] head_t[$];
  head_t head_now;
  head_t before_reset_head;
  longint head_choices;

  // pins of the port, the longest bit period in Run since their last change, and whether the port is
  // in Run as far as the pins and the peer show
  bit [1:0] pins;
  bit sending;
  int slowest;
  longint last_change;
  longint first_bit;
  int unsigned peer_state;
  longint peer_run_from;
  bit in_run;
  bit down_told;
  bit no_peer;
  longint stop_lo;
  longint stop_hi;
  longint stops;

  // last change of the peer's count of N-characters received
  int unsigned nchars;
  longint nchar_tick;

  // errors the peer found, judged once the pins show whether the port's transmitter was reset then
  int unsigned node_errors[PeerErrorKinds];
  int held_kind[$];
  longint held_tick[$];

  // stream messages of this tick, whose route the link messages complete
  int unsigned stream_seq[$];

  // time codes: characters on both lines, whether the model was told that the port entered Run, the last
  // code the node sent with the tick it is taken on, and the counts for the report
  vt_spw_chars port_chars;
  vt_spw_chars node_chars;
  bit tc_run_told;
  longint tc_run_from;
  vt_tb_spw_pkg::spw_tc_tx_t tc_last_node;
  longint tc_last_taken;
  longint tc_node_codes;
  longint tc_node_in_run;
  longint tc_port_codes;
  longint tc_port_cut;
  int unsigned tc_rule_errors;
  int unsigned tc_missed;

  // cover
  int cov_route;
  int cov_event;

  covergroup cg_spw_route;
    cp_route: coverpoint cov_route {
      bins stream = {1};
      bins link = {2};
      bins both = {3};
    }
  endgroup

  covergroup cg_spw_event;
    cp_event: coverpoint cov_event {
      bins whole = {SpwEventWhole};
      bins cut = {SpwEventCut};
      bins repeated = {SpwEventRepeat};
      bins abandon = {SpwEventAbandon};
      bins link_exit = {SpwEventExit};
      bins start_timeout = {SpwEventStartTimeout};
      bins credit_timeout = {SpwEventCreditTimeout};
      bins peer_packet = {SpwEventPeerPacket};
    }
  endgroup

  // counts for the report
  longint whole;
  longint last_eop;
  longint cut;
  longint repeats;
  longint downs;
  longint forgiven;
  int unsigned rate_errors;

  function new(vt_env env);
    this.env = env;
    vif = env.vif;
    peer = env.peer;
    rate = SpwStartPeriod;
    start_period_ps = 100_000.0;
    run_period_ps = real'(PeerRunTicks * Period);
    buffer_chars = 56;
    drain = 1;
    cg_spw_route = new();
    cg_spw_event = new();
    port_chars = new();
    node_chars = new();
    apply();
  endfunction

  function void cover_event(int kind);
    cov_event = kind;
    cg_spw_event.sample();
  endfunction

  function void cover_route(int route);
    cov_route = route;
    cg_spw_route.sample();
  endfunction

  // Hand the peer settings to the node
  function void apply();
    peer.enable = peer_enable;
    peer.start_period_ps = start_period_ps;
    peer.run_period_ps = run_period_ps;
    peer.skew_ps = skew_ps;
    peer.buffer_chars = buffer_chars;
    peer.withhold_credit = withhold_credit;
    peer.drain = drain;
    peer.expect_run_ticks = expect_run_ticks;
    peer.settings++;
  endfunction

  function void inject(vt_tb_spw_pkg::spw_inject_e kind, int unsigned at_char);
    peer.inject_kind = int'(kind);
    peer.inject_at = at_char;
    peer.injections++;
  endfunction

  function void send(bit [7:0] bytes[$]);
    if (bytes.size() > PeerMaxBytes) env.err($sformatf("peer packet of %0d bytes", bytes.size()));
    foreach (bytes[i]) if (i < PeerMaxBytes) peer.send_bytes[i] = bytes[i];
    peer.send_length = bytes.size();
    peer.sends++;
    cover_event(SpwEventPeerPacket);
  endfunction

  // Bit period in Run as the port takes SPW_RATE
  function int run_period();
    return rate < SpwMinPeriod ? SpwMinPeriod : (rate > SpwMaxPeriod ? SpwMaxPeriod : rate);
  endfunction

  // Writes to the port's settings. Clearing the enable in Run takes the link out of Run on the tick
  // after the access or soon after, so the model hears of it before it happens.
  function void note_write(int addr, bit [31:0] data);
    int a = addr & 'hFFFC;
    if (a == env.c("SPW_RATE")) rate = int'(data[7:0]);
    if (a != env.c("SPW_CTRL")) return;
    if ((ctrl & env.c("SPW_ENABLE")) != 0 && (data & env.c("SPW_ENABLE")) == 0 && in_run && !down_told) begin
      vt_model_spw_down(env.tick + 1, env.tick + SpwPinLag);
      down_told = 1;
      downs++;
      cover_event(SpwEventExit);
    end
    if ((ctrl & env.c("SPW_ENABLE")) != 0 && (data & env.c("SPW_ENABLE")) == 0 && tc_run_told) begin
      vt_model_spw_tc_run(0, env.tick + 1, env.tick + SpwPinLag);
      tc_run_told = 0;
    end
    ctrl = data;
  endfunction

  // Per tick, after the model's step
  function void check();
    bit [63:0] b0, b1, b2;
    longint seq;
    int route;

    route = vt_model_pop_link(b0, b1, b2);
    while (route != 0) begin
      message[b0[31:0]] = {b2, b1, b0};
      link_messages++;
      cover_route(route);
      if ((route & 1) != 0) on_stream[b0[31:0]] = 1;
      else begin
        link_alone++;
        env.window_of[longint'(b1)] = int'(b2[31:16]);
        void'(env.model_span(b0, b1, b2));
      end
      route = vt_model_pop_link(b0, b1, b2);
    end
    while (stream_seq.size() != 0) begin
      if (!message.exists(stream_seq[0])) cover_route(1);
      void'(stream_seq.pop_front());
    end
    for (seq = vt_model_spw_abandoned(); seq >= 0; seq = vt_model_spw_abandoned()) begin
      abandoned[32'(seq)] = 1;
      cover_event(SpwEventAbandon);
    end

    head_now = model_head(env.tick);
    watch_pins();
    while (taken != peer.received) begin
      packet(taken % PeerSlots);
      taken++;
    end
    if (peer.nchars_received != nchars) begin
      nchars = peer.nchars_received;
      nchar_tick = env.tick;
    end

    // errors the peer finds in what the port sends are failures of the port
    for (int k = 1; k < PeerErrorKinds; k++)
      if (peer.errors_detected[k] != node_errors[k]) begin
        if (k != int'(vt_tb_spw_pkg::SpwErrTimeout)) begin
          held_kind.push_back(k);
          held_tick.push_back(env.tick);
        end
        node_errors[k] = peer.errors_detected[k];
      end
    node_errors[0] = peer.errors_detected[0];
    if (peer.rate_errors != rate_errors) begin
      env.err($sformatf("peer measured %0d bits off their period", peer.rate_errors - rate_errors));
      rate_errors = peer.rate_errors;
    end
    watch_time_codes();
  endfunction

  // Time codes. The port enters Run a few ticks after the last bit of the node's first FCT reaches its
  // pins, and the model hears of it then. Codes the node sent are told with the ticks the node logged,
  // and codes the node received with the tick their ESC first showed on the port's pins.
  function void watch_time_codes();
    if (node_chars.take(env.tick, vif.spw_d_i, vif.spw_s_i) && node_chars.kind == SpwCharFct && !node_chars.after_esc &&
        sending && !tc_run_told) begin
      vt_model_spw_tc_run(1, node_chars.last, node_chars.last + SpwRunEntryTicks);
      tc_run_told = 1;
      tc_run_from = node_chars.last;
    end
    void'(port_chars.take(env.tick, vif.spw_d_o, vif.spw_s_o));
    while (node_tc_sent.size() != 0) node_code(node_tc_sent.pop_front());
    while (node_tc_received.size() != 0) begin
      vt_tb_spw_pkg::spw_tc_rx_t r = node_tc_received.pop_front();
      vt_model_spw_tc_sent(int'(r.code), longint'(r.first_tick));
      tc_port_codes++;
    end
    if (node_tc_rule_errors != tc_rule_errors) begin
      env.err($sformatf("peer found %0d time codes against the rules", node_tc_rule_errors - tc_rule_errors));
      tc_rule_errors = node_tc_rule_errors;
    end
    if (node_tc_missed != tc_missed) begin
      env.err($sformatf("peer sent %0d time codes off their tick", node_tc_missed - tc_missed));
      tc_missed = node_tc_missed;
    end
  endfunction

  // A code the node sent is taken only while both ends are in Run, which a node in Run and a port whose
  // transmitter has not stopped since its Run show. A code cut before the next flag is never taken.
  function void node_code(vt_tb_spw_pkg::spw_tc_tx_t e);
    bit taken_in_run = e.state == vt_tb_spw_pkg::SpwNodeRun && in_run && sending;
    if (e.flag_tick < 0) return;
    if (!e.exact) env.err($sformatf("node time code %h with a bit on a clock edge, whose tick cannot be judged", e.code));
    vt_model_spw_tc_received(int'(e.code), e.last_tick, e.flag_tick, int'(!e.bad_parity), int'(taken_in_run));
    tc_last_node = e;
    tc_last_taken = e.flag_tick + 3;
    tc_node_codes++;
    if (taken_in_run) tc_node_in_run++;
  endfunction

  // Tell the model of a code the pins fell inside, and of the port's exit from Run
  function void time_codes_stopped(longint lo, longint hi);
    if (port_chars.escaped && port_chars.bits >= 3 && !port_chars.flag) begin
      vt_model_spw_tc_sent(-1, port_chars.esc_first);
      tc_port_cut++;
    end else if (port_chars.escaped) vt_model_spw_tc_cut(port_chars.esc_first);
    else if (port_chars.bits != 0 && port_chars.bits <= 3) vt_model_spw_tc_cut(port_chars.char_first);
    port_chars.restart();
    if (tc_run_told) vt_model_spw_tc_run(0, lo, hi);
    tc_run_told = 0;
  endfunction

  // The transmitter sends one bit every period while it runs, and its pins are low while it is reset.
  // The port can reach Run a character before the peer shows it, and a bit period written while a
  // bit is under way leaves that bit at the old period, so a stop waits out the longest of them.
  function void watch_pins();
    bit [1:0] now = {vif.spw_d_o, vif.spw_s_o};
    int limit;
    if (run_period() > slowest) slowest = run_period();
    limit = (slowest > SpwStartPeriod ? slowest : SpwStartPeriod) + SpwPinLag;
    if ($isunknown(now)) begin
      env.err($sformatf("spw_d_o, spw_s_o %b", now));
      return;
    end
    if (now != pins) begin
      if (!sending) begin
        sending = 1;
        first_bit = env.tick;
        transmitter_started();
      end
      last_change = env.tick;
      pins = now;
      slowest = run_period();
      judge_peer_errors(0);
    end else if (sending && env.tick - last_change > limit) begin
      sending = 0;
      if (pins != 0) env.err($sformatf("transmitter stopped with its pins at %b", pins));
      judge_peer_errors(1);
      transmitter_stopped(last_change - SpwPinLag, last_change + (in_run ? slowest : SpwStartPeriod));
    end
    if (peer.state != peer_state) begin
      peer_state = peer.state;
      if (peer_state == vt_tb_spw_pkg::SpwNodeRun) peer_run_from = env.tick;
    end
    if (!in_run && sending && peer_state == vt_tb_spw_pkg::SpwNodeRun && peer_run_from >= first_bit) in_run = 1;
  endfunction

  // When the transmitter is reset, both pins fall together, and a peer whose receiver sees the last
  // fall as a bit can end a character with it. An error the peer finds on that tick is no fault of
  // the port, and any other one is.
  function void judge_peer_errors(bit stopped);
    while (held_tick.size() != 0 && (stopped || held_tick[0] < last_change)) begin
      if (stopped && held_tick[0] >= last_change) forgiven++;
      else
        env.err($sformatf("peer found a %s error on tick %0d", vt_tb_spw_pkg::spw_error_e'(held_kind[0]),
                          held_tick[0]));
      void'(held_kind.pop_front());
      void'(held_tick.pop_front());
    end
  endfunction

  // Without a peer every start attempt ends in a start timeout, 6,144 ticks into Started
  function void transmitter_started();
    if (no_peer) begin
      vt_model_spw_event(env.c("SPW_START_TIMEOUT"), first_bit + SpwStartTicks - SpwPinLag - 1,
                         first_bit + SpwStartTicks + 1);
      cover_event(SpwEventStartTimeout);
    end
  endfunction

  function void transmitter_stopped(longint lo, longint hi);
    stops++;
    stop_lo = lo;
    stop_hi = hi;
    time_codes_stopped(lo, hi);
    if (no_peer && (hi < first_bit + SpwStartTicks - SpwPinLag - 1 || lo > first_bit + SpwStartTicks + 1))
      env.err($sformatf("start attempt from tick %0d ended on %0d to %0d, not after %0d ticks", first_bit, lo, hi,
                        SpwStartTicks));
    if (in_run && !down_told) begin
      vt_model_spw_down(lo, hi);
      downs++;
      cover_event(SpwEventExit);
    end
    in_run = 0;
    down_told = 0;
  endfunction

  // Bytes ahead of a message in a packet that the port starts on the given tick, as the model has them
  function head_t model_head(longint start);
    int head;
    int count = vt_model_spw_head(start, head);
    head_t bytes;
    for (int i = 0; i < count; i++) bytes.push_back(8'(head >> (8 * i)));
    return bytes;
  endfunction

  // Every head the model gives for a packet whose first bit reached the node on the given tick.
  // The port starts the packet when its transmitter takes the first character, which can be up
  // to 36 bits ahead of that bit, behind the unit on the wire and the FCTs due.
  function void heads_for(longint first, output head_t heads[$]);
    longint from = first - 36 * (slowest > run_period() ? slowest : run_period()) - 2 * SpwPinLag;
    heads = {};
    for (longint t = from < 0 ? 0 : from; t <= first; t++) begin
      head_t head = model_head(t);
      bit known = 0;
      foreach (heads[i]) if (heads[i] == head) known = 1;
      if (!known) heads.push_back(head);
    end
  endfunction

  // Bytes of the packet of a message: the head, then beat 0 to 2, low byte first
  function void expected_bytes(bit [191:0] m, head_t head, output bit [7:0] bytes[$]);
    bytes = head;
    for (int i = 0; i < SpwMessageBytes; i++) bytes.push_back(m[8*i+:8]);
  endfunction

  // Check the head of a packet against the model's choices and return the one it carries. When
  // SPW_CTRL changed the head just before the packet, a shorter head can match the longer one's
  // leading bytes, so the head after which the bytes name a message the model routed is taken.
  function void check_head(bit [7:0] got[$], const ref bit [191:0] routed[int unsigned], input head_t heads[$],
                          output head_t head);
    int found = -1;
    foreach (heads[i]) begin
      bit same = 1;
      int n = heads[i].size();
      for (int j = 0; j < n; j++) if (j < got.size() && got[j] != heads[i][j]) same = 0;
      if (same && (found < 0 || got.size() >= n + 4 && routed.exists({got[n+3], got[n+2], got[n+1], got[n]})))
        found = i;
    end
    if (found < 0) begin
      env.err($sformatf("packet of %0d bytes starting %p, the model's head %p", got.size(),
                        got.size() > 2 ? got[0:1] : got, heads));
      found = 0;
    end
    if (heads.size() > 1) head_choices++;
    head = heads[found];
  endfunction

  function void packet(int slot);
    int length = peer.rx_length[slot];
    bit eep = peer.rx_eep[slot];
    longint eop = longint'(peer.rx_eop[slot]);
    longint start = longint'(peer.rx_start[slot]);
    bit [7:0] got[$];
    bit [7:0] want[$];
    head_t heads[$];
    head_t bytes_ahead;
    int head;
    int unsigned seq;
    longint next;

    for (int i = 0; i < length && i < PeerMaxBytes; i++) got.push_back(peer.rx_bytes[slot][i]);
    if (length > PeerMaxBytes) env.err($sformatf("packet of %0d bytes", length));

    // address byte and identifier as the model has them when the packet started
    if (eep && cut_by_reset) begin
      heads = '{before_reset_head};
      check_head(got, before_reset, heads, bytes_ahead);
    end else begin
      heads_for(start, heads);
      check_head(got, message, heads, bytes_ahead);
    end
    head = bytes_ahead.size();
    if (length < head + 4) begin
      if (!eep) env.err($sformatf("packet of %0d bytes", length));
      else begin
        cut++;
        cover_event(SpwEventCut);
      end
      env.note($sformatf("packet of %0d bytes cut by the link", length));
      return;
    end
    seq = {got[head+3], got[head+2], got[head+1], got[head]};

    // the packet that a reset cut belongs to the messages before it
    if (eep && cut_by_reset && before_reset.exists(seq)) begin
      cut_by_reset = 0;
      cut++;
      expected_bytes(before_reset[seq], bytes_ahead, want);
      foreach (got[i]) if (got[i] != want[i]) env.err($sformatf("byte %0d of the packet cut by the reset", i));
      return;
    end
    if (!message.exists(seq)) begin
      env.err($sformatf("packet of message %0d, which the model did not route to the link", seq));
      return;
    end
    expected_bytes(message[seq], bytes_ahead, want);
    foreach (got[i])
      if (i < want.size() && got[i] != want[i])
        env.err($sformatf("packet of message %0d: byte %0d %h, expected %h", seq, i, got[i], want[i]));

    // a packet of a message that started one before counts as sent again
    if (started.exists(seq))
      vt_model_spw_event(env.c("SPW_RESENT_EVENT"), start - 12 * run_period() - 8, start + SpwPinLag);
    started[seq] = 1;
    if (eep) begin
      cut++;
      cover_event(SpwEventCut);
      env.note($sformatf("packet of message %0d cut after %0d bytes", seq, length));
      return;
    end

    whole++;
    if (length != want.size()) env.err($sformatf("packet of message %0d has %0d bytes", seq, length));
    next = vt_model_spw_next();
    if (longint'(seq) != next) begin
      env.err($sformatf("packet of message %0d, the link sends %0d next", seq, next));
      return;
    end
    last_eop = eop;
    cover_event(copies.exists(seq) ? SpwEventRepeat : SpwEventWhole);
    if (copies.exists(seq)) repeats++;
    else copies[seq] = 0;
    copies[seq]++;
    vt_model_spw_packet(seq, eop);
    vt_model_spw_event(env.c("SPW_SENT"), eop - 3 * run_period() - SpwPinLag - 1, eop + run_period() + SpwPinLag);

    // the record of a message on the link alone repeats the packet
    if (copies[seq] == 1 && !on_stream.exists(seq)) env.match_copy(seq, message_of(got, head), 0);
  endfunction

  function bit [191:0] message_of(bit [7:0] bytes[$], int head);
    bit [191:0] m;
    for (int i = 0; i < SpwMessageBytes; i++) m[8*i+:8] = bytes[head+i];
    return m;
  endfunction

  // A link message that must still arrive
  function bit waiting();
    foreach (message[seq]) if (!abandoned.exists(seq) && !copies.exists(seq)) return 1;
    return 0;
  endfunction

  function void final_check();
    int missing = 0;
    foreach (message[seq]) if (!abandoned.exists(seq) && !copies.exists(seq)) missing++;
    if (missing != 0) env.err($sformatf("%0d link messages never arrived whole", missing));
  endfunction

  function void trigger_reset();
    before_reset = message;
    before_reset_head = head_now;
    cut_by_reset = in_run;
    message.delete();
    copies.delete();
    started.delete();
    abandoned.delete();
    on_stream.delete();
    link_messages = 0;
    link_alone = 0;
    ctrl = 0;
    rate = SpwStartPeriod;
    sending = 0;
    pins = 0;
    in_run = 0;
    down_told = 0;
    tc_run_told = 0;
    port_chars.restart();
    node_tc_sent.delete();
    node_tc_received.delete();
  endfunction

  function void report(string name);
    if (tc_node_codes != 0 || tc_port_codes != 0 || vt_model_spw_tc_codes(1) != 0) begin
      longint longest;
      longint bound;
      vt_model_spw_tc_wait(longest, bound);
      $display("%s: %0d time codes from the node, %0d of them in Run; %0d on the port's pins (%0d cut), model: %0d sent, %0d lost, %0d either, %0d waiting",
               name, tc_node_codes, tc_node_in_run, tc_port_codes, tc_port_cut, vt_model_spw_tc_codes(0),
               vt_model_spw_tc_codes(1), vt_model_spw_tc_codes(2), vt_model_spw_tc_codes(3));
      if (longest != 0) $display("%s: longest wait of a time code %0d ticks, its bound %0d", name, longest, bound);
    end
    if (link_messages == 0 && whole == 0 && cut == 0) return;
    $display("%s: %0d link messages, %0d abandoned, %0d whole packets, %0d cut, %0d repeats, %0d link exits, %0d transmitter stops",
             name, link_messages, abandoned.size(), whole, cut, repeats, downs, stops);
    if (head_choices != 0)
      $display("%s: %0d packets started while SPW_CTRL changed the bytes ahead of the message", name, head_choices);
    if (forgiven != 0) $display("%s: %0d peer errors on the tick the port's transmitter was reset", name, forgiven);
  endfunction
endclass

// Top-level tests of the SpaceWire port
class vt_spw_test extends vt_base_test;
  function new(vt_env env, string name);
    super.new(env, name);
  endfunction

  task run();
    env.note($sformatf("%s: SpaceWire test", name));
    case (name)
      "spw_routes": routes();
      "spw_slow": slow_link();
      "spw_no_peer": no_peer();
      "spw_withhold": withheld_credit();
      "spw_reset": reset_in_packet();
      "spw_disable": disable_in_packet();
      "spw_receive": receive_while_sending();
      "spw_resend": resend();
      "spw_throughput": throughput();
      default: env.err($sformatf("no SpaceWire test %s", name));
    endcase
  endtask

  // Plain image whose PERIODIC line forms every request
  function vt_image link_image(int window);
    vt_image img = plain_image(window, 8'(1 << CondPeriodic));
    img.set_busy_enables(0);
    return img;
  endfunction

  // Requests on the PERIODIC line, the first one 8 ticks ahead; returns the tick after the last
  function longint requests(int count, int gap_lo, int gap_hi);
    longint t = env.tick + 8;
    repeat (count) begin
      env.pulse_at(ChanExt + 2, t, 3);
      t += env.rng.range(gap_lo, gap_hi);
    end
    return t;
  endfunction

  function bit [31:0] ctrl_word(bit enable, int route, bit address_enable = 0, bit [7:0] address = 0);
    return env.put("SPW_ENABLE", enable) | env.put("SPW_ADDR_ENABLE", address_enable) |
           env.put("SPW_ADDR_MASK", address) | env.put("SPW_ROUTE_MASK", route);
  endfunction

  // Route of the next accepts, the other settings kept
  task set_route(int route);
    env.reg_wr("SPW_CTRL", (env.spw.ctrl & ~env.c("SPW_ROUTE_MASK")) | env.put("SPW_ROUTE_MASK", route));
    env.note($sformatf("route %0d", route));
  endtask

  // Enable the peer and the port, with the port's bit period in Run, and wait for Run
  task start_link(int period, int route, bit address_enable = 0, bit [7:0] address = 0);
    env.spw.peer_enable = 1;
    env.spw.expect_run_ticks = period;
    env.spw.apply();
    env.reg_wr("SPW_RATE", period);
    env.reg_wr("SPW_CTRL", ctrl_word(1, route, address_enable, address));
    wait_run();
  endtask

  task wait_run(longint limit = 40_000);
    longint start = env.tick;
    while (!env.spw.in_run) begin
      env.wait_ticks(16);
      if (env.tick - start > limit) begin
        env.err("link not in Run");
        return;
      end
    end
    env.note($sformatf("link in Run, bit period %0d ticks", env.spw.run_period()));
  endtask

  // Clear the enable, then take the peer down once the port has stopped sending, so that the peer's
  // silence never reaches the port as a disconnection. Unless told to cut in, wait for the guard
  // time of the last packet, so that no message is abandoned.
  task stop_link(bit cut_in = 0);
    longint start;
    if (!cut_in) env.wait_tick(env.spw.last_eop + SpwGuard + 10);
    start = env.tick;
    env.reg_wr("SPW_CTRL", env.spw.ctrl & ~env.c("SPW_ENABLE"));
    while (env.spw.sending && env.tick - start < 2000) env.wait_ticks(4);
    if (env.spw.sending) env.err("port still sending after its enable was cleared");
    env.spw.peer_enable = 0;
    env.spw.apply();
    env.note("link stopped");
  endtask

  // Wait until the link has seen the given number of whole packets or transmitter stops
  function longint count_of(string what);
    return what == "stops" ? env.spw.stops : env.spw.whole;
  endfunction

  task wait_for(string what, longint target, longint limit);
    longint start = env.tick;
    while (count_of(what) < target) begin
      env.wait_ticks(8);
      if (env.tick - start > limit) begin
        env.err($sformatf("%s stayed below %0d for %0d ticks", what, target, limit));
        return;
      end
    end
  endtask

  // Counts of the port, each checked by the model
  task read_counts();
    string names[$] = '{"SPW_ERRORS0", "SPW_ERRORS1", "SPW_ERRORS2", "SPW_RESENT", "SPW_PACKETS"};
    bit [31:0] v[5];
    foreach (names[i]) env.reg_rd(names[i], v[i]);
    env.note($sformatf("SpaceWire counts: errors %h %h %h, resent %h, packets %h", v[0], v[1], v[2], v[3], v[4]));

    // Write every read-only register of the port, which must be refused and change nothing
    names.push_back("SPW_STATUS");
    foreach (names[i]) begin
      bit slverr;
      env.wr(env.c(names[i]), '1, slverr);
      if (!slverr) env.err($sformatf("write to read-only %s taken", names[i]));
    end
  endtask

  // Link state and credits, which the testbench judges: the state one of the given codes, and
  // neither credit above 56. Returns the transmit credit.
  task read_status(bit [7:0] states, output int tx);
    bit [31:0] v;
    int state;
    int rx;
    env.reg_rd("SPW_STATUS", v);
    state = env.status_field(v, "SPW_STATE_MASK");
    tx = env.status_field(v, "SPW_TX_CREDIT_MASK");
    rx = env.status_field(v, "SPW_RX_CREDIT_MASK");
    if (!states[state]) env.err($sformatf("SPW_STATUS link state %0d, expected one of %b", state, states));
    if (tx > 56 || rx > 56) env.err($sformatf("SPW_STATUS credits %0d and %0d", tx, rx));
    env.note($sformatf("SPW_STATUS: state %0d, transmit credit %0d, receive credit %0d", state, tx, rx));
  endtask

  task strobe_counts(output bit [31:0] dead_fifo, output bit [31:0] lost_fifo);
    strobe_and_check();
    dead_fifo = env.snap_last[env.c("SNAP_DEAD_FIFO") / 4];
    lost_fifo = env.snap_last[env.c("SNAP_LOST_FIFO") / 4];
  endtask

  // Every route in turn while requests arrive, once with the address byte and once without
  task routes();
    int order[$] = '{2, 3, 0, 2, 1, 3};
    vt_image img = link_image(100);
    int credit;
    env.configure(img);
    env.acc.ready_prob = 0.8;
    env.rec.ready_prob = 0.8;
    for (int pass = 0; pass < 2; pass++) begin
      longint stop;
      start_link(4, 1, pass == 0, 8'h5A);
      stop = requests(40, 200, 900);
      foreach (order[i]) begin
        env.wait_ticks(env.rng.range(1000, 3000));
        set_route(order[i]);
      end
      env.wait_tick(stop);
      env.drain(200_000);
      read_counts();
      read_status(8'h20, credit);
      stop_link();
    end
    read_counts();
  endtask

  // A link at 2 Mb/s throttles accepts through Fifo ticks and loses no message, first on route 2,
  // then on route 3 with the message stream stalled. A faster rate then drains the queue.
  task slow_link();
    vt_image img = link_image(64);
    bit [31:0] dead;
    bit [31:0] lost;
    bit [31:0] level;
    env.configure(img);
    start_link(SpwMaxPeriod, 2);
    env.wait_tick(requests(6, 300, 500));
    set_route(3);
    env.acc.hold_off = 1;
    env.wait_tick(requests(6, 300, 500) + 100);
    env.reg_rd("EVT_LEVEL", level);
    strobe_counts(dead, lost);
    env.note($sformatf("queue full: EVT_LEVEL %h, Fifo dead %0d ticks, %0d requests lost", level, dead, lost));
    if (dead == 0 || lost == 0) env.err("no Fifo dead time or loss with the queue full");

    // the first release comes a guard time after the first packet's EOP
    wait_for("whole", 1, 80_000);
    env.wait_ticks(SpwGuard + 100);
    env.wait_tick(requests(3, 300, 500) + 100);
    strobe_counts(dead, lost);
    env.note($sformatf("after the first release: Fifo dead %0d ticks, %0d requests lost", dead, lost));

    // the stream takes its messages, whose releases still wait for the link
    env.acc.hold_off = 0;
    env.wait_ticks(3000);
    strobe_counts(dead, lost);
    env.note($sformatf("stream running: Fifo dead %0d ticks, %0d requests lost", dead, lost));

    env.spw.expect_run_ticks = 0;
    env.spw.apply();
    env.reg_wr("SPW_RATE", SpwMinPeriod);
    env.drain(100_000);
    strobe_counts(dead, lost);
    read_counts();
    stop_link();
  endtask

  // Without a peer every start times out and the queue fills. Clearing the enable abandons the
  // waiting messages one a tick and the trigger is live again.
  task no_peer();
    vt_image img = plain_image(64, 8'(1 << CondPeriodic | 1 << CondSolicited));
    bit [31:0] v;
    bit slverr;
    longint w;
    int credit;
    bit [31:0] dead;
    bit [31:0] lost;
    img.set_busy_enables(0);
    env.configure(img);
    env.spw.no_peer = 1;
    env.reg_wr("IRQ_ENABLE", 1 << SpwIrqBit);
    env.reg_wr("SPW_CTRL", ctrl_word(1, 2));
    read_status(8'h0F, credit);
    wait_for("stops", 1, 40_000);
    env.wait_ticks(10);
    env.reg_rd("IRQ_STATUS", v);
    env.reg_wr("IRQ_STATUS", 1 << SpwIrqBit);
    read_counts();
    read_status(8'h0F, credit);

    env.wait_tick(requests(11, 200, 400) + 100);
    strobe_counts(dead, lost);
    env.note($sformatf("no peer: Fifo dead %0d ticks, %0d requests lost", dead, lost));
    if (lost < 3) env.err($sformatf("%0d requests lost with the queue full", lost));

    wait_for("stops", 2, 40_000);
    env.wait_ticks(10);
    env.reg_rd("IRQ_STATUS", v);
    env.reg_wr("IRQ_STATUS", 1 << SpwIrqBit);

    // The first abandon and release come on the tick after the access, w + 1, so the Fifo test
    // lets accepts through from w + 3. A PERIODIC request has its accept tick on w + 2 and a
    // SOLICITED one on w + 3.
    w = env.tick + 80;
    env.pulse_at(ChanExt + 2, w + 2 - 40, 3);
    env.pulse_at(ChanExt + 3, w + 3 - 40, 3);
    env.wr_at(w, env.c("SPW_CTRL"), ctrl_word(0, 2), slverr);
    env.wait_tick(w + 4);
    if (env.last_accept != w + 3) env.err($sformatf("last accept on tick %0d, not on %0d", env.last_accept, w + 3));
    env.wait_ticks(20);
    read_counts();
    env.reg_rd("IRQ_STATUS", v);
    env.reg_wr("IRQ_STATUS", 1 << SpwIrqBit);

    // live again: accepts with the enable clear are abandoned, and route 1 goes to the stream
    env.wait_tick(requests(3, 200, 400) + 100);
    set_route(1);
    env.wait_tick(requests(3, 200, 400) + 100);
    env.drain();
    strobe_counts(dead, lost);
    read_counts();
    env.spw.no_peer = 0;
  endtask

  // A peer that stops granting credit stalls a packet. The credit timeout interrupts, the queue
  // fills, and clearing the enable abandons what waits.
  task withheld_credit();
    vt_image img = link_image(64);
    int timeout = 3000;
    int period = 8;
    bit [31:0] v;
    bit [31:0] dead;
    bit [31:0] lost;
    int unsigned granted;
    longint last;
    int credit;
    env.configure(img);
    env.reg_wr("SPW_CREDIT_TO", timeout);
    start_link(period, 2);
    env.wait_ticks(500);
    env.spw.withhold_credit = 1;
    env.spw.apply();
    env.wait_ticks(200);
    granted = env.spw.nchars;

    // the credit runs out inside the third packet, while the port goes on sending NULLs
    void'(requests(4, 150, 250));
    while (env.spw.nchars == granted || env.tick - env.spw.nchar_tick < 12 * period + 20) env.wait_ticks(4);
    if (!env.spw.sending) env.err("port stopped sending with its credit used");
    last = env.spw.nchar_tick;
    env.note($sformatf("credit used: %0d characters, the last on tick %0d", env.spw.nchars - granted, last));
    vt_model_spw_event(env.c("SPW_CREDIT_TIMEOUT"), last - 10 * period - SpwPinLag - 1 + timeout,
                       last - 3 * period + timeout + 2);
    env.spw.cover_event(SpwEventCreditTimeout);
    env.reg_wr("IRQ_ENABLE", 1 << SpwIrqBit);
    env.wait_tick(last + timeout + 20);
    env.reg_rd("IRQ_STATUS", v);
    read_status(8'h20, credit);
    if (credit != 0) env.err($sformatf("transmit credit %0d with a packet stalled", credit));

    env.wait_tick(requests(7, 200, 400) + 100);
    strobe_counts(dead, lost);
    env.note($sformatf("credit withheld: Fifo dead %0d ticks, %0d requests lost", dead, lost));
    if (dead == 0 || lost == 0) env.err("no Fifo dead time or loss with the credit withheld");

    // clear the bit only once the link has left Run, because a credit timeout may come again in Run
    stop_link(1);
    env.spw.withhold_credit = 0;
    env.spw.apply();
    env.wait_ticks(20);
    read_counts();
    env.reg_rd("IRQ_STATUS", v);
    env.reg_wr("IRQ_STATUS", 1 << SpwIrqBit);
    set_route(1);
    env.wait_tick(requests(3, 200, 400) + 100);
    env.drain();
    strobe_counts(dead, lost);
    read_counts();
  endtask

  // APB access on the first tick after rst_ni ends, which the model answers with the reset state
  task first_access();
    vt_apb_txn t = env.post(0, env.c("SPW_STATUS"), 0);
    while (!t.done) @(env.tick_ev);
    if (t.tick != 1) env.err($sformatf("first access landed on tick %0d", t.tick));
    t = env.post(0, env.c("SPW_CTRL"), 0);
    while (!t.done) @(env.tick_ev);
  endtask

  // Read a register whose setup tick is the given one; the driver must be idle two ticks before
  task read_on(longint setup, string name);
    vt_apb_txn t;
    env.wait_tick(setup - 1);
    if (env.tick != setup - 1 || env.apb_state != 0 || env.apb_q.size() != 0)
      env.err("APB driver not free for a timed read");
    t = env.post(0, env.c(name), 0);
    while (!t.done) @(env.tick_ev);
    if (t.tick != setup + 1) env.err($sformatf("timed read landed on tick %0d, not %0d", t.tick, setup + 1));
  endtask

  // rst_ni in the middle of a packet: the peer ends it with EEP, and the link starts again. Reads
  // of the link state cannot come on two ticks in a row, so the large build reads it on the last tick
  // of ErrorReset and the first of Ready, and the small build on the first of ErrorWait and the last
  // of ErrorWait.
  task reset_in_packet();
    vt_image img = link_image(64);
    longint timed[2] = SmallBuild ? '{3072, 9215} : '{3071, 9216};
    env.configure(img);
    start_link(4, 3);
    void'(requests(6, 200, 300));
    wait_for("whole", 2, 20_000);
    env.wait_ticks(env.rng.range(300, 600));
    env.note("reset in mid-packet");
    env.reset(env.rng.range(1, 6));
    first_access();
    env.wait_ticks(600);
    if (env.spw.cut_by_reset) env.err("the peer did not end the packet cut by the reset");

    env.configure(img);
    foreach (timed[i]) read_on(timed[i], "SPW_STATUS");
    start_link(4, 3);
    env.wait_tick(requests(6, 200, 300));
    env.drain();
    read_counts();
    stop_link();
  endtask

  // The enable cleared in the middle of a packet abandons it and every waiting message. Set again,
  // the link sends no abandoned message, and a message accepted on the tick of the access that sets
  // it, which waits from the tick after, is sent.
  task disable_in_packet();
    vt_image img = link_image(64);
    bit [31:0] v;
    bit slverr;
    longint w;
    env.configure(img);
    env.reg_wr("IRQ_ENABLE", 1 << SpwIrqBit);
    start_link(6, 2);
    void'(requests(5, 150, 250));
    wait_for("whole", 1, 20_000);
    env.wait_ticks(env.rng.range(400, 900));
    env.note("enable cleared in mid-packet");
    stop_link(1);
    env.wait_tick(requests(2, 200, 300) + 100);
    read_counts();
    env.reg_rd("IRQ_STATUS", v);
    env.reg_wr("IRQ_STATUS", 1 << SpwIrqBit);

    w = env.tick + 80;
    env.pulse_at(ChanExt + 2, w - 40, 3);
    env.spw.peer_enable = 1;
    env.spw.apply();
    env.wr_at(w, env.c("SPW_CTRL"), ctrl_word(1, 2), slverr);
    if (env.last_accept != w) env.err($sformatf("last accept on tick %0d, not on %0d", env.last_accept, w));
    wait_run();
    env.wait_tick(requests(4, 200, 300));
    env.drain();
    read_counts();
    stop_link();
    env.reg_rd("IRQ_STATUS", v);
    env.reg_wr("IRQ_STATUS", 1 << SpwIrqBit);
  endtask

  // Packets from the peer while the port sends: each takes receive credit, is discarded and counted.
  // The peer sends at the fastest bit period the port decodes, 4 ticks, with its strobe almost a tick
  // early or late. It sends the packets one after another, each within a quarter more than its
  // characters' time, for the FCTs and NULLs on its own line, and 500 ticks.
  task receive_while_sending();
    vt_image img = link_image(64);
    int peer_ticks = 4;
    int credit;
    longint stop;
    longint sent_by = 0;
    env.configure(img);
    env.spw.run_period_ps = real'(peer_ticks * Period);
    env.spw.skew_ps = env.rng.chance(0.5) ? real'(Period - 80) : -real'(Period - 80);
    start_link(4, 2);
    env.note($sformatf("peer bit period %0d ticks, strobe skew %0.0f", peer_ticks, env.spw.skew_ps));
    stop = requests(10, 300, 600);
    repeat (5) begin
      bit [7:0] bytes[$];
      int length = env.rng.range(1, PeerMaxBytes);
      env.wait_ticks(env.rng.range(200, 800));
      repeat (length) bytes.push_back(8'(env.rng.below(256)));
      env.spw.send(bytes);
      sent_by = (sent_by > env.tick ? sent_by : env.tick) + longint'(length + 1) * 10 * peer_ticks * 5 / 4 + 500;
      vt_model_spw_event(env.c("SPW_RECEIVED"), env.tick, sent_by);
      env.note($sformatf("peer sends a packet of %0d bytes, counted by tick %0d", length, sent_by + 4));
    end
    env.wait_tick(stop);
    env.drain();
    env.wait_tick(sent_by + 10);
    read_counts();
    read_status(8'h20, credit);
    stop_link();
  endtask

  // Link errors in mid-packet and inside a guard time: the port sends again from the oldest message
  // that the link has not finished
  task resend();
    vt_image img = link_image(64);
    bit [31:0] v;
    longint stops;
    env.configure(img);
    start_link(4, 2);

    void'(requests(6, 150, 250));
    wait_for("whole", 1, 20_000);
    env.wait_ticks(env.rng.range(300, 600));
    env.note("parity error in mid-packet");
    stops = env.spw.stops;
    env.spw.inject(vt_tb_spw_pkg::SpwInjParity, 0);
    wait_for("stops", stops + 1, 2000);
    vt_model_spw_event(env.c("SPW_PARITY"), env.spw.stop_lo - SpwPinLag, env.spw.stop_hi);
    wait_run();
    env.wait_tick(requests(3, 200, 300));

    wait_for("whole", env.spw.whole + 1, 20_000);
    env.wait_ticks(1000);
    env.note("disconnection inside a guard time");
    stops = env.spw.stops;
    env.spw.inject(vt_tb_spw_pkg::SpwInjDisconnect, 0);
    wait_for("stops", stops + 1, 2000);
    vt_model_spw_event(env.c("SPW_DISCONNECT"), env.spw.stop_lo - SpwPinLag, env.spw.stop_hi);
    wait_run();
    env.drain();
    read_counts();
    env.reg_rd("IRQ_STATUS", v);
    if (env.spw.repeats == 0) env.err("no message sent again after the link errors");
    stop_link();
  endtask

  // Time codes both ways beside other traffic until told to stop: the port as time master with a flywheel
  // period of W ticks and a late PPS a few hundred ticks after every flywheel strobe, and the node sending
  // the next code about every gap ticks (none for 0), each on a chosen tick
  bit codes_done;

  task time_codes_on(int period, int gap);
    env.reg_wr("FLY_PERIOD", period);
    env.reg_wr("SPW_TC_CTRL", env.c("SPW_TC_MASTER"));
    codes_done = 0;
    fork
      late_pps_after_flywheel(period);
      node_codes_every(gap);
    join_none
  endtask

  task time_codes_off();
    codes_done = 1;
    env.reg_wr("SPW_TC_CTRL", 0);
    env.wait_ticks(2 * SpwMaxPeriod * 14);
  endtask

  task late_pps_after_flywheel(int period);
    longint seen = -1;
    while (!codes_done) begin
      longint s;
      if (vt_model_spw_tc_strobe(s) != 0 && s != seen) begin
        seen = s;
        env.pps_at(s + env.rng.range(200, period / 2 - 100) - 3);
      end
      env.wait_ticks(8);
    end
  endtask

  task node_codes_every(int gap);
    byte unsigned value = 0;
    while (!codes_done && gap != 0) begin
      env.wait_ticks(env.rng.range(gap / 2, gap * 3 / 2));
      if (!env.spw.in_run) continue;
      value = (value + 1) & 8'h3F;
      node_tc_requests.push_back('{value, env.tick + 200, 1'b0, 1'b0});
    end
  endtask

  // Poisson requests at 250 kHz against a 2 us window, every message on the link alone
  task throughput();
    int count = arg("+REQUESTS", 60);
    int period = arg("+RATE", 5);
    bit codes = $test$plusargs("TIME_CODES");
    vt_image img = new();
    bit [31:0] dead;
    bit [31:0] lost;
    longint start;
    img.randomize_legal(env.rng, 960, 960, 0.05, 0.0);
    img.set_busy_enables(0);
    for (int w = 0; w < 256; w++) img.set_entry(w, 16'h0001);
    img.set_engine(0, 0, 3, 0);
    img.set_menu(8'hFF, 4'hF);
    env.configure(img);
    env.rec.ready_prob = 0.75;
    env.acc.ready_prob = 0.9;
    start_link(period, 2);
    strobe_counts(dead, lost);
    start = env.tick;
    if (codes) time_codes_on(6000, 3000);
    env.traffic(1920.0, env.tick + longint'(count) * 1920);
    if (codes) time_codes_off();
    env.drain(200_000);
    strobe_counts(dead, lost);
    env.note($sformatf("%0d Poisson requests, %0d accepts over %0d ticks at a bit period of %0d ticks", env.events,
                       env.accepts, env.tick - start, period));
    env.note($sformatf("link: %0d whole packets, %0d cut, %0d repeats; Fifo dead %0d ticks (%0.3f%%), %0d requests lost to Fifo",
                       env.spw.whole, env.spw.cut, env.spw.repeats, dead, 100.0 * real'(dead) / real'(env.tick - start),
                       lost));
    if (env.spw.repeats != 0 || env.spw.cut != 0) env.err("packets cut or repeated while the link stayed up");
    read_counts();
    stop_link();
  endtask
endclass

`include "vt_tb_spw_sweep.svh"
`include "vt_tb_spw_time.svh"

function automatic vt_test make_spw_test(vt_env env, string name);
  vt_spw_test test;
  vt_spw_error_test errors;
  vt_spw_time_test codes;
  if (name.substr(0, 5) == "spw_tc") begin
    codes = new(env, name);
    return codes;
  end
  if (name inside {"spw_sweep", "spw_restart_rate", "spw_rate_limits", "spw_throughput_errors"}) begin
    errors = new(env, name);
    return errors;
  end
  test = new(env, name);
  return test;
endfunction
