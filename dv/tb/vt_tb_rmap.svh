// RMAP initiator and target tests

// Registers and fields of the RMAP target, from the specification
localparam int RmapCtrlReg = 'h168;
localparam int RmapStatusReg = 'h16C;
localparam int RmapCount0Reg = 'h170;
localparam int RmapCount1Reg = 'h174;
localparam int RmapCount2Reg = 'h178;
localparam int RmapIrqBit = 14;
localparam bit [31:0] SpwPidEnableBit = 32'h4;
localparam int SpwPidShift = 24;
localparam bit [7:0] RmapTargetReset = 8'hFE;
localparam bit [7:0] RmapInitiator = 8'h67;
localparam bit [7:0] MessagePid = 8'hF5;

// Registers the tests read and write freely, none of which starts anything
localparam int ScratchRegs[4] = '{'h018, 'h01C, 'h030, 'h034};
localparam int ThresholdReg = 'h110;
localparam int UnmappedReg = 'h05C;

// Ticks a test waits for a reply before it gives up
localparam longint RmapReplyLimit = 200_000;

// Node packets and settings, and the node's logs, which tb_top passes on every tick
typedef struct {
  byte unsigned bytes[$];
  bit eep;
} rmap_node_packet_t;

rmap_node_packet_t rmap_node_sends[$];
bit rmap_node_log;
bit rmap_node_addr_enable;
bit rmap_node_pid_enable;
byte unsigned rmap_node_msg_pid = MessagePid;
byte unsigned rmap_node_prefixes[$][$];
vt_tb_spw_pkg::spw_nchar_tx_t rmap_node_chars[$];
vt_tb_spw_pkg::spw_packet_t rmap_node_replies[$];
vt_tb_spw_pkg::spw_packet_t rmap_node_strays[$];
int unsigned rmap_node_pid_messages;
int rmap_node_tx_credit;
int rmap_node_send_waiting;

// Port's pins decoded, with the tick on which the pins carry the second bit of the character
// after each EOP, which is when a reply counts as sent
class vt_rmap_pins extends vt_spw_chars;
  longint after_eop = -1;
  longint sent_tick[longint];
  bit log_edges;
  longint edges[$];

  function bit take(longint t, bit d, bit s);
    bit ended;
    if ((d ^ s) != x) begin
      if (log_edges) edges.push_back(t);
      if (last_bit < 0 || t - last_bit > SpwMaxPeriod + 10) after_eop = -1;
      else if (bits == 1 && after_eop >= 0) begin
        sent_tick[after_eop] = t;
        after_eop = -1;
      end
    end
    ended = super.take(t, d, s);
    if (ended && kind == SpwCharEop) after_eop = last;
    return ended;
  endfunction
endclass

// Reply the model expects
class vt_rmap_expected;
  byte unsigned bytes[$];
  longint ready;
  longint earliest;
endclass

// One command, the status the test expects (-1 to take the node's own), and what came back
class vt_rmap_txn;
  vt_tb_spw_pkg::rmap_command cmd;
  int want_status = -1;
  bit done;
  bit cut;
  int status = -1;
  byte unsigned data[$];
  longint sent;
  longint eop_k = -1;
  longint reply_eop = -1;
  longint reply_first = -1;
  longint reply_sent = -1;
  longint ready = -1;
  int reply_chars;

  function new();
    cmd = new();
  endfunction

  function bit [31:0] word(int i);
    return {data[4*i], data[4*i+1], data[4*i+2], data[4*i+3]};
  endfunction
endclass

// Initiator on the node and scoreboard of the target
class vt_rmap;
  vt_env env;
  vt_rmap_pins pins;
  vt_rmap_txn pending[$];
  vt_rmap_expected expected[$];
  bit [15:0] next_tid;
  longint await_eop[$];
  vt_rmap_txn await_txn[$];
  longint last_end_k = -1;
  longint end_ks[$];

  // target settings as the node believes them
  byte unsigned key;
  byte unsigned target = RmapTargetReset;
  bit enable = 1'b1;

  // counts for the report
  longint chars;
  longint commands;
  longint answered;
  longint replies;
  longint replies_cut;
  longint skipped;
  longint sent_told;
  longint link_clears;
  longint setups;
  int status_seen[int];

  function new(vt_env env);
    this.env = env;
    pins = new();
  endfunction

  // Start the per-tick work and the watch of APB setups
  task start();
    rmap_node_log = 1;
    fork
      forever begin
        @(env.tick_ev);
        if (!env.in_reset) step();
      end
      watch_apb();
    join_none
  endtask

  // Tell the model of every APB setup phase, after the driver has set it up and before the
  // step of its tick
  task watch_apb();
    forever begin
      @(posedge env.vif.clk);
      #(Period / 2 + 1);
      if (!env.in_reset && env.vif.psel === 1'b1 && env.vif.penable === 1'b0) begin
        vt_model_apb_setup(env.tick, int'(env.vif.pwrite), int'(env.vif.paddr) & 'hFFFC);
        setups++;
      end
    end
  endtask

  function void step();
    int length;
    longint ready;
    longint earliest;
    longint clear;

    // characters the port took, in order
    while (rmap_node_chars.size() != 0) begin
      vt_tb_spw_pkg::spw_nchar_tx_t c = rmap_node_chars.pop_front();
      if (!c.exact) env.err($sformatf("node character with its last bit on a clock edge, tick %0d", c.k));
      if (longint'(c.k) + 3 <= env.tick) env.err($sformatf("node character of tick %0d told late", c.k));
      vt_model_rmap_char(int'(c.kind), int'(c.data), longint'(c.k));

      // the port counts every packet it takes, on the tick it takes the packet's end
      if (c.kind != vt_tb_spw_pkg::SpwNcharData) begin
        last_end_k = longint'(c.k);
        end_ks.push_back(last_end_k);
        vt_model_spw_event(env.c("SPW_RECEIVED"), longint'(c.k) + 1, longint'(c.k) + 3);
      end
      chars++;
    end

    // replies the model has ready
    for (length = vt_model_rmap_reply(ready, earliest); length >= 0; length = vt_model_rmap_reply(ready, earliest)) begin
      vt_rmap_expected r = new();
      for (int i = 0; i < length; i++) r.bytes.push_back(8'(vt_model_rmap_reply_byte(i)));
      r.ready = ready;
      r.earliest = earliest;
      expected.push_back(r);
    end

    void'(pins.take(env.tick, env.vif.spw_d_o, env.vif.spw_s_o));
    while (rmap_node_replies.size() != 0) got_reply(rmap_node_replies.pop_front());
    while (rmap_node_strays.size() != 0) begin
      vt_tb_spw_pkg::spw_packet_t p = rmap_node_strays.pop_front();
      env.err($sformatf("packet of %0d bytes starting %p is neither a reply nor a message", p.bytes.size(),
                        p.bytes.size() > 4 ? p.bytes[0:3] : p.bytes));
    end

    // each whole reply counts as sent when the next character's second bit shows
    while (await_eop.size() != 0 && pins.sent_tick.exists(await_eop[0])) begin
      vt_model_rmap_reply_sent(pins.sent_tick[await_eop[0]]);
      await_txn[0].reply_sent = pins.sent_tick[await_eop[0]];
      pins.sent_tick.delete(await_eop[0]);
      void'(await_eop.pop_front());
      void'(await_txn.pop_front());
      sent_told++;
    end
    if (await_eop.size() != 0 && !env.spw.sending) begin
      await_eop.delete();
      await_txn.delete();
    end

    // a link enable cleared by RMAP leaves Run from the tick given
    clear = vt_model_rmap_link_clear();
    if (clear >= 0) begin
      link_clears++;
      if (clear != env.tick + 1) env.err($sformatf("link enable cleared from tick %0d, told on tick %0d", clear, env.tick));
      env.spw.note_write(env.c("SPW_CTRL"), env.spw.ctrl & ~env.c("SPW_ENABLE"));
      env.note($sformatf("RMAP cleared the link enable from tick %0d", clear));
    end
  endfunction

  // Leading bytes of every reply still awaited, for the node's dispatch
  function void refresh_prefixes();
    rmap_node_prefixes.delete();
    foreach (pending[i]) begin
      byte unsigned prefix[$];
      bit known = 0;
      pending[i].cmd.reply_prefix(prefix);
      foreach (rmap_node_prefixes[j]) if (rmap_node_prefixes[j] == prefix) known = 1;
      if (!known) rmap_node_prefixes.push_back(prefix);
    end
  endfunction

  // Tid of a reply to the command, or -1 when the bytes are too short
  function int reply_tid(vt_rmap_txn t, byte unsigned bytes[$]);
    byte unsigned prefix[$];
    int at;
    t.cmd.reply_prefix(prefix);
    at = prefix.size() - 2;
    if (bytes.size() < at + 7) return -1;
    foreach (prefix[i]) if (bytes[i] != prefix[i]) return -1;
    return int'({bytes[at+5], bytes[at+6]});
  endfunction

  function void got_reply(vt_tb_spw_pkg::spw_packet_t p);
    int index = -1;
    vt_rmap_txn t;
    vt_rmap_expected e;
    byte unsigned prefix[$];
    string why;
    int at;
    foreach (pending[i]) if (reply_tid(pending[i], p.bytes) == int'(pending[i].cmd.tid)) begin
      index = i;
      break;
    end
    if (p.eep) begin
      replies_cut++;
      env.note($sformatf("reply of %0d bytes cut by the link", p.bytes.size()));
      if (index >= 0) forget(pending[index]);
      return;
    end
    if (index < 0) begin
      env.err($sformatf("whole reply of %0d bytes to no command awaited", p.bytes.size()));
      return;
    end

    // replies to older commands were dropped
    while (index > 0) begin
      forget(pending[0]);
      skipped++;
      index--;
    end
    t = pending.pop_front();
    refresh_prefixes();
    t.done = 1;
    t.eop_k = last_end_k;
    t.reply_eop = longint'(p.eop_tick);
    t.reply_first = longint'(p.start_tick);
    replies++;
    await_eop.push_back(longint'(p.eop_tick));
    await_txn.push_back(t);
    vt_model_spw_event(env.c("SPW_SENT"), longint'(p.eop_tick) - 3 * env.spw.run_period() - SpwPinLag - 1,
                       longint'(p.eop_tick) + env.spw.run_period() + SpwPinLag);
    e = model_reply(t);
    if (e == null) begin
      env.err($sformatf("reply to tid %04h that the model does not have ready", t.cmd.tid));
      return;
    end
    t.ready = e.ready;
    t.reply_chars = e.bytes.size() + 1;
    if (e.bytes != p.bytes) begin
      env.err($sformatf("reply to tid %04h: %0d bytes %p, model %0d bytes %p", t.cmd.tid, p.bytes.size(), p.bytes,
                        e.bytes.size(), e.bytes));
    end
    if (longint'(p.start_tick) < e.ready)
      env.err($sformatf("reply to tid %04h on the pins from tick %0d, ready only on %0d", t.cmd.tid, p.start_tick,
                        e.ready));

    // the node's own reading: CRCs, fields, and the status it expects
    t.cmd.reply_prefix(prefix);
    at = prefix.size() - 2;
    t.status = p.bytes.size() > at + 3 ? int'(p.bytes[at+3]) : -1;
    why = t.cmd.check_reply(p.bytes, t.status, t.data);
    if (why != "") env.err($sformatf("reply to tid %04h: %s", t.cmd.tid, why));
    if (t.want_status < 0) t.want_status = int'(t.cmd.expected_status());
    if (t.status != t.want_status)
      env.err($sformatf("reply to %s: status %0d, expected %0d", t.cmd.describe(), t.status, t.want_status));
    status_seen[t.status] = status_seen.exists(t.status) ? status_seen[t.status] + 1 : 1;
  endfunction

  // Take the model's reply to a command out of those it has ready
  function vt_rmap_expected model_reply(vt_rmap_txn t);
    vt_rmap_expected e;
    foreach (expected[i])
      if (reply_tid(t, expected[i].bytes) == int'(t.cmd.tid)) begin
        e = expected[i];
        expected.delete(i);
        return e;
      end
    return null;
  endfunction

  // A command whose reply the link dropped or cut
  function void forget(vt_rmap_txn t);
    t.done = 1;
    t.cut = 1;
    pending = pending.find(item) with (item != t);
    void'(model_reply(t));
    refresh_prefixes();
  endfunction

  // Queue a command at the node
  function void send(vt_rmap_txn t);
    byte unsigned bytes[$];
    bit eep;
    t.cmd.target_key = key;
    t.cmd.target_address = target;
    t.cmd.target_enable = enable;
    if (t.cmd.tid == 0) begin
      next_tid++;
      t.cmd.tid = next_tid;
    end
    t.cmd.encode(bytes, eep);
    t.sent = env.tick;
    if (t.cmd.answered()) begin
      pending.push_back(t);
      refresh_prefixes();
      answered++;
    end else t.done = 1;
    rmap_node_sends.push_back('{bytes, eep});
    commands++;
    if (env.trace) env.note($sformatf("RMAP %s", t.cmd.describe()));
  endfunction

  // Wait for a command's reply
  task wait_done(vt_rmap_txn t, longint limit = RmapReplyLimit);
    longint start = env.tick;
    while (!t.done) begin
      env.wait_ticks(1);
      if (env.tick - start > limit) begin
        env.err($sformatf("no reply to %s within %0d ticks", t.cmd.describe(), limit));
        forget(t);
        return;
      end
    end
  endtask

  // Wait until every command has been sent and answered, and the target has read everything
  task wait_idle(longint limit = RmapReplyLimit);
    longint start = env.tick;
    while (pending.size() != 0 || rmap_node_sends.size() != 0 || rmap_node_send_waiting != 0 ||
           vt_model_rmap_state(8) != 0) begin
      env.wait_ticks(8);
      if (env.tick - start > limit) begin
        env.err($sformatf("%0d replies still awaited after %0d ticks", pending.size(), limit));
        pending.delete();
        refresh_prefixes();
        return;
      end
    end
    env.wait_ticks(300);
  endtask

  // Command builders
  function vt_rmap_txn make(bit write, int addr, int words, bit increment = 1, bit verify = 0, bit reply = 1);
    vt_rmap_txn t = new();
    t.cmd.target = target;
    t.cmd.key = key;
    t.cmd.initiator = RmapInitiator;
    t.cmd.write = write;
    t.cmd.verify = verify;
    t.cmd.reply = reply;
    t.cmd.increment = increment;
    t.cmd.address = 32'(addr);
    t.cmd.length = 4 * words;
    return t;
  endfunction

  function void set_data(vt_rmap_txn t, bit [31:0] words[$]);
    t.cmd.data.delete();
    foreach (words[i]) for (int b = 3; b >= 0; b--) t.cmd.data.push_back(words[i][8*b+:8]);
    t.cmd.length = 4 * words.size();
  endfunction

  task read(int addr, int words, output bit [31:0] values[$], output int status, input bit increment = 1);
    vt_rmap_txn t = make(0, addr, words, increment);
    send(t);
    wait_done(t);
    values.delete();
    for (int i = 0; i < t.data.size() / 4; i++) values.push_back(t.word(i));
    status = t.status;
  endtask

  task write(int addr, bit [31:0] words[$], output int status, input bit verify = 1, input bit increment = 1);
    vt_rmap_txn t = make(1, addr, words.size(), increment, verify);
    set_data(t, words);
    send(t);
    wait_done(t);
    status = t.status;
  endtask

  function void report(string name);
    string s = "";
    if (expected.size() > vt_model_rmap_state(5))
      env.err($sformatf("%0d replies of the model never reached the node, %0d dropped", expected.size(),
                        vt_model_rmap_state(5)));
    foreach (status_seen[k]) s = {s, $sformatf(" %0d:%0d", k, status_seen[k])};
    $display("%s: RMAP %0d commands, %0d answered, %0d replies whole (statuses%s), %0d cut, %0d not received, %0d told sent, %0d node characters, %0d APB setups told, %0d link clears",
             name, commands, answered, replies, s, replies_cut, skipped, sent_told, chars, setups, link_clears);
    $display("%s: model: %0d commands ended, %0d with status 0, %0d header errors, %0d discarded, %0d replies sent, %0d dropped, %0d word accesses, %0d APB accesses waited",
             name, vt_model_rmap_state(0), vt_model_rmap_state(1), vt_model_rmap_state(2), vt_model_rmap_state(3),
             vt_model_rmap_state(4), vt_model_rmap_state(5), vt_model_rmap_state(6), vt_model_rmap_state(12));
  endfunction
endclass

// Top-level tests of the RMAP target
class vt_rmap_test extends vt_spw_test;
  vt_rmap rmap;

  function new(vt_env env, string name);
    super.new(env, name);
    rmap = new(env);
  endfunction

  task run();
    env.note($sformatf("%s: RMAP test", name));
    rmap.start();
    case (name)
      "rmap_commands": commands();
      "rmap_cuts": cuts();
      "rmap_link_errors": link_errors();
      "rmap_link_clear": link_clear();
      "rmap_pid": pid_messages();
      "rmap_queue_full": queue_full();
      "rmap_meet": meet();
      "rmap_image": image();
      "rmap_throughput": throughput_reads();
      "rmap_delay": delay();
      default: env.err($sformatf("no RMAP test %s", name));
    endcase
    rmap.wait_idle();
    read_rmap_counts();
    rmap.report(name);
  endtask

  // Counts, status and interrupt of the target, each judged by the model
  task read_rmap_counts();
    bit [31:0] v[5];
    int regs[5];
    regs = '{RmapStatusReg, RmapCount0Reg, RmapCount1Reg, RmapCount2Reg, 0};
    regs[4] = env.c("IRQ_STATUS");
    foreach (regs[i]) env.rd(regs[i], v[i]);
    env.note($sformatf("RMAP_STATUS %h, counts %h %h %h, IRQ_STATUS %h", v[0], v[1], v[2], v[3], v[4]));
  endtask

  // Link up with the node logging what it sends, and the node's dispatch set to the port's bytes
  task rmap_link(int period, int route = 2, bit address_enable = 0, bit pid_enable = 0);
    // The node's bits must miss the clock edges, so that each character's tick is exact. A node
    // that starts from Ready on the enable does, and one that starts on its own timer may not.
    env.wait_tick(TcIdleTicks);
    rmap_node_addr_enable = address_enable;
    rmap_node_pid_enable = pid_enable;
    rmap_node_msg_pid = MessagePid;
    start_link(period, route, address_enable, 8'h5A);
    if (pid_enable) env.reg_wr("SPW_CTRL", env.spw.ctrl | SpwPidEnableBit | (32'(MessagePid) << SpwPidShift));
  endtask

  function vt_rmap_txn random_good(bit write);
    int addr;
    int words;
    vt_rmap_txn t;
    bit [31:0] values[$];
    if (write) begin
      if (env.rng.chance(0.5)) begin
        addr = ThresholdReg + 4 * env.rng.below(4);
        words = env.rng.range(1, 4 - (addr - ThresholdReg) / 4);
      end else begin
        addr = ScratchRegs[env.rng.below(4)];
        words = 1;
      end
    end else begin
      addr = env.rng.chance(0.5) ? 'h000 : 'h018;
      words = env.rng.range(1, addr == 0 ? 4 : 6);
    end
    t = rmap.make(write, addr, words, 1, write && env.rng.chance(0.5), env.rng.chance(0.8));
    if (words == 1 && env.rng.chance(0.3)) begin
      t.cmd.increment = 0;
      words = env.rng.range(1, 3);
      t.cmd.length = 4 * words;
    end
    repeat (words) values.push_back(env.rng.next() >> 32);
    if (write) rmap.set_data(t, values);
    t.cmd.reply_words = env.rng.below(4);
    for (int i = 0; i < 12; i++) t.cmd.reply_address[i] = env.rng.chance(0.4) ? 0 : 8'(env.rng.below(256));
    return t;
  endfunction

  // Send a command and wait for it; one without a reply waits a little for its end
  task run_one(vt_rmap_txn t, int want = -1);
    t.want_status = want;
    rmap.send(t);
    if (t.cmd.answered()) rmap.wait_done(t);
    else rmap.wait_idle();
  endtask

  // Every command kind and every status, each answered over the link and judged by the model
  task commands();
    bit [31:0] values[$];
    byte unsigned no_bytes[$];
    int status;
    vt_rmap_txn t;
    rmap_link(4);

    // every command code of the table, written and read back
    for (int code = 0; code < 16; code++) begin
      bit [3:0] c = 4'(code);
      t = rmap.make(c[3], ThresholdReg, c[0] ? 4 : 1, c[0], c[2], c[1]);
      t.cmd.write = c[3];
      t.cmd.verify = c[2];
      t.cmd.reply = c[1];
      t.cmd.increment = c[0];
      if (c[3]) begin
        values.delete();
        repeat (t.cmd.length / 4) values.push_back(env.rng.next() >> 32);
        rmap.set_data(t, values);
      end
      env.note($sformatf("command code %b", c));
      run_one(t);
      rmap.read(ThresholdReg, 4, values, status);
    end

    // packet types other than a command
    for (int kind = 0; kind < 4; kind++) begin
      if (kind == 1) continue;
      t = rmap.make(0, 0, 1);
      t.cmd.packet_type = kind;
      run_one(t);
      t = rmap.make(1, ThresholdReg, 1);
      t.cmd.packet_type = kind;
      rmap.set_data(t, '{32'h1234_5678});
      run_one(t);
    end

    // header statuses: key, extended address, alignment, length and range
    t = rmap.make(0, 0, 1);
    t.cmd.key = 8'h33;
    run_one(t);
    t = rmap.make(1, ThresholdReg, 1, 1, 1);
    rmap.set_data(t, '{32'h1});
    t.cmd.key = 8'h01;
    run_one(t);
    t = rmap.make(0, 0, 1);
    t.cmd.extended = 8'h01;
    run_one(t);
    t = rmap.make(0, 'h42, 1);
    run_one(t);
    for (int i = 0; i < 5; i++) begin
      t = rmap.make(0, 0, 1);
      t.cmd.length = i == 0 ? 0 : (i == 1 ? 3 : (i == 2 ? 6 : (i == 3 ? 260 : 512)));
      run_one(t);
    end
    t = rmap.make(0, 'h7FF8, 3);
    run_one(t);
    t = rmap.make(0, 'h7FFC, 1);
    run_one(t);
    t = rmap.make(0, 'h8000, 1, 0);
    run_one(t);
    t = rmap.make(0, 'h7FFC, 2, 0);
    run_one(t);

    // refused words: an unmapped read, a write to a read-only register, and a write that stops at
    // its third word
    t = rmap.make(0, UnmappedReg, 1);
    run_one(t, vt_tb_spw_pkg::RmapStatusNotPossible);
    t = rmap.make(0, 'h050, 4);
    run_one(t, vt_tb_spw_pkg::RmapStatusNotPossible);
    t = rmap.make(1, 'h000, 1);
    rmap.set_data(t, '{32'h1});
    run_one(t, vt_tb_spw_pkg::RmapStatusNotPossible);
    for (int verify = 0; verify < 2; verify++) begin
      t = rmap.make(1, 'h0F0, 3, 1, verify);
      rmap.set_data(t, '{32'h0, 32'h0000_4000, 32'h5});
      run_one(t, vt_tb_spw_pkg::RmapStatusNotPossible);
      rmap.read(env.c("IRQ_ENABLE"), 1, values, status);
    end
    env.reg_wr("IRQ_ENABLE", 0);

    // data CRC, early EOP, extra data and EEP after the header, each with and without verify
    for (int verify = 0; verify < 2; verify++) begin
      for (int fault = 0; fault < 4; fault++) begin
        t = rmap.make(1, ThresholdReg, 4, 1, verify);
        values.delete();
        repeat (4) values.push_back(env.rng.next() >> 32);
        rmap.set_data(t, values);
        case (fault)
          0: t.cmd.fault = vt_tb_spw_pkg::RmapFaultDataCrc;
          1: begin
            t.cmd.fault = vt_tb_spw_pkg::RmapFaultEarlyEop;
            t.cmd.keep = env.rng.range(0, 16);
          end
          2: begin
            t.cmd.fault = vt_tb_spw_pkg::RmapFaultExtra;
            t.cmd.extra = env.rng.range(1, 5);
          end
          default: begin
            t.cmd.fault = vt_tb_spw_pkg::RmapFaultEep;
            t.cmd.keep = env.rng.range(0, 17);
          end
        endcase
        run_one(t);
        rmap.read(ThresholdReg, 4, values, status);
      end
    end
    t = rmap.make(0, 0, 2);
    t.cmd.fault = vt_tb_spw_pkg::RmapFaultExtra;
    run_one(t);
    t = rmap.make(0, 0, 2);
    t.cmd.fault = vt_tb_spw_pkg::RmapFaultEep;
    t.cmd.keep = 0;
    run_one(t);

    // header CRC errors and packets that are not commands of this target: no reply
    t = rmap.make(0, 0, 1);
    t.cmd.fault = vt_tb_spw_pkg::RmapFaultHeaderCrc;
    run_one(t);
    t = rmap.make(1, ThresholdReg, 1);
    rmap.set_data(t, '{32'h7});
    t.cmd.fault = vt_tb_spw_pkg::RmapFaultHeaderCrc;
    run_one(t);
    t = rmap.make(0, 0, 1);
    t.cmd.target = 8'h21;
    run_one(t);
    rmap_node_sends.push_back('{'{RmapTargetReset, 8'hF5, 8'h4C, 8'h00}, 1'b0});
    rmap_node_sends.push_back('{'{RmapTargetReset}, 1'b0});
    rmap_node_sends.push_back('{no_bytes, 1'b0});
    rmap_node_sends.push_back('{'{RmapTargetReset, 8'h01}, 1'b1});
    rmap.wait_idle();

    // target disabled, then a new address and key written over RMAP, which apply from the next packet
    env.reg_wr("IRQ_ENABLE", 1 << RmapIrqBit);
    begin
      bit slverr;
      env.wr(RmapCtrlReg, 32'h0000_FE00, slverr);
      rmap.enable = 0;
      t = rmap.make(0, 0, 1);
      run_one(t);
      env.wr(RmapCtrlReg, 32'h0000_FE01, slverr);
      rmap.enable = 1;
    end
    t = rmap.make(1, RmapCtrlReg, 1, 1, 1);
    rmap.set_data(t, '{32'h0042_3301});
    run_one(t);
    rmap.target = 8'h33;
    rmap.key = 8'h42;
    rmap.read(RmapCtrlReg, 1, values, status);
    if (status == 0 && values.size() == 1 && values[0] != 32'h0042_3301)
      env.err($sformatf("RMAP_CTRL read %h over RMAP", values[0]));

    // bit periods written over RMAP without and with verify, then read back
    rate_over_rmap(3, 0);
    rate_over_rmap(SpwMinPeriod, 1);
    rmap.read(env.c("SPW_RATE"), 1, values, status);
    if (status != 0 || values.size() != 1 || values[0] != SpwMinPeriod)
      env.err($sformatf("SPW_RATE read over RMAP: status %0d, %p", status, values));

    // random good commands with reply addresses of every length, several in flight
    repeat (arg("+COMMANDS", 40)) begin
      t = random_good(env.rng.chance(0.5));
      rmap.send(t);
      if (env.rng.chance(0.3)) rmap.wait_idle();
      else env.wait_ticks(env.rng.range(0, 400));
    end
    rmap.wait_idle();
    irq_clear();
    stop_link();
  endtask

  // An RMAP write of SPW_RATE takes effect as from APB, so its reply already leaves at the new
  // period, and every bit from the reply's first to its EOP is timed on the pins. The node checks
  // every bit period again from the end of the reply.
  task rate_over_rmap(int period, bit verify);
    longint start;
    longint ends = rmap.last_end_k;
    longint from = -1;
    longint last = -1;
    int wrong = 0;
    longint edges[$];
    string how = verify ? " with verify" : "";
    vt_rmap_txn t = rmap.make(1, env.c("SPW_RATE"), 1, 1, verify);
    rmap.set_data(t, '{32'(period)});
    env.spw.expect_run_ticks = 0;
    env.spw.apply();
    rmap.pins.edges.delete();
    rmap.pins.log_edges = 1;
    rmap.send(t);

    // tell the link side of the new period once the word is written, on k + 6 at the latest
    start = env.tick;
    while (rmap.last_end_k == ends && env.tick - start < RmapReplyLimit) env.wait_ticks(1);
    env.wait_tick(rmap.last_end_k + 6);
    env.spw.note_write(env.c("SPW_RATE"), 32'(period));
    rmap.wait_done(t);
    rmap.pins.log_edges = 0;
    if (t.status != 0) env.err($sformatf("write of SPW_RATE answered status %0d", t.status));

    // time the reply's bits
    edges = rmap.pins.edges;
    foreach (edges[i]) begin
      longint e = edges[i];
      if (e < t.reply_first || e > t.reply_eop) continue;
      if (from < 0) from = e;
      else if (e - last != period) wrong++;
      last = e;
    end
    env.note($sformatf("SPW_RATE %0d written over RMAP%s: reply bits from tick %0d to %0d, %0d of them not %0d ticks long",
                       period, how, from, last, wrong, period));
    if (from != t.reply_first || last != t.reply_eop) env.err("reply's first or last bit not seen on the pins");
    if (wrong != 0) env.err($sformatf("%0d bits of the reply to the SPW_RATE write not at the new period", wrong));
    env.spw.expect_run_ticks = period;
    env.spw.apply();
  endtask

  // Commands cut at every header byte, with EOP and with EEP, and just after the header CRC.
  // Each is followed by a good read, which must be answered.
  task cuts();
    bit [31:0] values[$];
    int status;
    vt_rmap_txn t;
    rmap_link(4);
    env.reg_wr("IRQ_ENABLE", 1 << RmapIrqBit);
    for (int words = 0; words < 2; words++) begin
      for (int write = 0; write < 2; write++) begin
        int header = 16 + 4 * words;
        for (int keep = 0; keep <= header + 1; keep++) begin
          for (int eep = 0; eep < 2; eep++) begin
            t = rmap.make(write, ThresholdReg, 2);
            if (write) rmap.set_data(t, '{32'hA5A5_0000 + keep, 32'h5A5A_0000 + eep});
            t.cmd.reply_words = words;
            t.cmd.reply_address = '{0, 0, 0, 9, 0, 0, 0, 0, 0, 0, 0, 0};
            t.cmd.fault = vt_tb_spw_pkg::RmapFaultCut;
            t.cmd.keep = keep;
            t.cmd.cut_eep = eep;

            // a read has no data, so one byte past its header is extra data
            if (keep == header + 1 && !write) begin
              t.cmd.fault = eep ? vt_tb_spw_pkg::RmapFaultEep : vt_tb_spw_pkg::RmapFaultExtra;
              t.cmd.keep = 0;
            end
            run_one(t);
            if (env.rng.chance(0.25)) begin
              rmap.read(ThresholdReg, 2, values, status);
              if (status != 0) env.err($sformatf("read after a cut at byte %0d answered status %0d", keep, status));
            end
          end
        end
      end
    end
    rmap.wait_idle();
    irq_clear();
    stop_link();
  endtask

  // Link errors at random points of commands and of replies. The node breaks the link with a
  // parity error or a disconnection, the port writes EEP for a cut command and drops a cut
  // reply, and the next command is answered once the link is back in Run.
  task link_errors();
    bit [31:0] values[$];
    int status;
    rmap_link(4);
    for (int round = 0; round < arg("+ERRORS", 8); round++) begin
      longint stops = env.spw.stops;
      vt_rmap_txn t = random_good(env.rng.chance(0.5));
      bit on_reply = env.rng.chance(0.5);
      vt_tb_spw_pkg::spw_inject_e kind = env.rng.chance(0.5) ? vt_tb_spw_pkg::SpwInjParity :
          vt_tb_spw_pkg::SpwInjDisconnect;
      longint ends = ended();
      longint chars = rmap.chars;
      longint delay;
      bit held;
      t.cmd.reply = 1;
      rmap.send(t);

      // the command takes about 2,000 ticks at the node's rate and its reply follows
      delay = on_reply ? env.rng.range(1500, 4000) : env.rng.range(0, 1500);

      // Break the link at once in the first round, before the node can send any character of the
      // command, so that the node keeps it whole.
      if (round == 0) begin
        kind = vt_tb_spw_pkg::SpwInjDisconnect;
        delay = 0;
      end
      env.wait_ticks(delay);
      env.note($sformatf("%s injected %0d ticks after a command was queued", kind.name(), delay));
      env.spw.inject(kind, 0);
      wait_for("stops", stops + 1, 4000);
      vt_model_spw_event(env.c(kind == vt_tb_spw_pkg::SpwInjParity ? "SPW_PARITY" : "SPW_DISCONNECT"),
                         env.spw.stop_lo - SpwPinLag, env.spw.stop_hi);
      wait_run();

      // check whether the node still holds the command whole
      held = rmap_node_sends.size() != 0 || rmap_node_send_waiting != 0;
      if (round == 0 && !held) env.err("the node started the command before the link broke");
      settle_after_error(t, ends, chars, held);
      rmap.read(ThresholdReg, 4, values, status);
      if (status != 0) env.err($sformatf("read after a link error answered status %0d", status));

      // Wait for the model to end the read too, so that the next count of ended packets starts
      // after it.
      rmap.wait_idle();
    end
    rmap.wait_idle();
    read_counts();
    stop_link();
  endtask

  // Packets the target has finished with: commands ended, header errors and discarded packets
  function longint ended();
    return vt_model_rmap_state(0) + vt_model_rmap_state(2) + vt_model_rmap_state(3);
  endfunction

  // After a link error, wait for the model to end the command, then for its reply if one is on
  // its way. A reply dropped by the link never comes. The node drops a command it had started
  // when it left Run but keeps one of which it sent no character, and sends that one whole once
  // the link is back in Run, so it must be answered.
  task settle_after_error(vt_rmap_txn t, longint ends, longint chars, bit held);
    longint start = env.tick;
    if (held) begin
      env.note($sformatf("tid %04h was held whole by the node through the error and is sent now", t.cmd.tid));
      rmap.wait_done(t);
      return;
    end
    while (ended() == ends && env.tick - start < 40_000) env.wait_ticks(8);
    if (ended() == ends && rmap.chars != chars) env.err("the model never ended a command cut by a link error");
    start = env.tick;
    while (!t.done && env.tick - start < 2000) env.wait_ticks(8);
    if (!t.done) begin
      env.note($sformatf("no reply to tid %04h, dropped or cut", t.cmd.tid));
      rmap.forget(t);
    end
  endtask

  // An RMAP write of several words that clears the link enable, with reply: the command is
  // written whole and answered first, and the link leaves Run when it ends
  task link_clear();
    longint start;
    int tx;
    bit [31:0] v;
    bit [31:0] values[$];
    int status;
    vt_rmap_txn t;
    for (int round = 0; round < 2; round++) begin
      bit verify = round == 1;
      rmap_link(4);
      t = rmap.make(1, env.c("SPW_CTRL"), 3, 1, verify);
      rmap.set_data(t, '{env.spw.ctrl & ~env.c("SPW_ENABLE"), 32'(env.spw.rate), 32'(24_000 + round)});
      rmap.send(t);
      rmap.wait_done(t);
      if (t.status != 0) env.err($sformatf("link-clearing write answered status %0d", t.status));
      start = env.tick;
      while (env.spw.sending && env.tick - start < 3000) env.wait_ticks(4);
      if (env.spw.sending) env.err("port still sending after an RMAP write cleared its enable");
      if (rmap.link_clears != round + 1) env.err($sformatf("%0d link clears from the model", rmap.link_clears));
      env.spw.peer_enable = 0;
      env.spw.apply();
      env.wait_ticks(500);
      env.reg_rd("SPW_STATUS", v);
      env.reg_rd("SPW_RATE", v);
      env.reg_rd("SPW_CREDIT_TO", v);
    end
    // A later APB write of SPW_CTRL cancels the clear. Messages use up the port's credit while
    // the node holds its own back, so the reply of the clearing write waits behind them.
    env.configure(link_image(64));
    rmap_link(4, 2);
    env.spw.withhold_credit = 1;
    env.spw.apply();
    void'(requests(4, 100, 200));
    start = env.tick;
    do begin
      env.wait_ticks(200);
      read_status(8'h20, tx);
    end while (tx != 0 && env.tick - start < 20_000);
    if (tx != 0) env.err("messages did not use up the port's credit");
    t = rmap.make(1, env.c("SPW_CTRL"), 1, 1, 1);
    rmap.set_data(t, '{env.spw.ctrl & ~env.c("SPW_ENABLE")});
    rmap.send(t);
    env.wait_ticks(2500);
    if (t.done) env.err("the reply of the clearing write did not wait for credit");
    env.reg_wr("SPW_CTRL", env.spw.ctrl);
    env.spw.withhold_credit = 0;
    env.spw.apply();
    rmap.wait_done(t);
    env.wait_ticks(500);
    if (!env.spw.sending || rmap.link_clears != 2) env.err("a later APB write did not cancel the RMAP clear");
    env.drain();
    rmap.read(ThresholdReg, 2, values, status);
    stop_link();
  endtask

  // Messages and replies to one node with the protocol identifier on: every packet is told apart
  // by the byte after the address byte
  task pid_messages();
    vt_image img = link_image(64);
    longint stop;
    bit slverr;
    bit [31:0] values[$];
    int status;
    env.configure(img);
    rmap_link(4, 2, 1, 1);

    // identifiers outside the user range are refused
    env.wr(env.c("SPW_CTRL"), (env.spw.ctrl & 32'h00FF_FFFF) | (32'h01 << SpwPidShift), slverr);
    if (!slverr) env.err("SPW_CTRL took protocol identifier 0x01");
    env.wr(env.c("SPW_CTRL"), (env.spw.ctrl & 32'h00FF_FFFF) | (32'hFF << SpwPidShift), slverr);
    if (!slverr) env.err("SPW_CTRL took protocol identifier 0xFF");

    stop = requests(arg("+REQUESTS", 30), 150, 600);
    while (env.tick < stop) begin
      vt_rmap_txn t = random_good(env.rng.chance(0.3));
      t.cmd.reply = 1;
      rmap.send(t);
      env.wait_ticks(env.rng.range(100, 1200));
    end
    rmap.wait_idle();
    env.drain();
    env.note($sformatf("%0d message packets with the identifier, %0d whole", rmap_node_pid_messages, env.spw.whole));
    if (rmap_node_pid_messages < env.spw.whole) env.err("message packets without the identifier");
    read_counts();
    stop_link();
  endtask

  // The node sends commands while it holds its credit back, so replies wait and the receive queue
  // fills. The node must never see a credit above 56, and every command is answered once it lets
  // the replies go.
  task queue_full();
    int most = 0;
    longint start;
    longint released;
    int tx;
    int first_end = rmap.end_ks.size();
    vt_rmap_txn sent[$];
    rmap_link(4);
    env.spw.withhold_credit = 1;
    env.spw.apply();
    repeat (arg("+COMMANDS", 12)) begin
      vt_rmap_txn t = random_good(env.rng.chance(0.5));
      t.cmd.reply = 1;
      rmap.send(t);
      sent.push_back(t);
    end
    start = env.tick;
    while (env.tick - start < 20_000) begin
      env.wait_ticks(1);
      if (rmap_node_tx_credit > most) most = rmap_node_tx_credit;
      if (rmap_node_tx_credit > 56) env.err($sformatf("node credit %0d", rmap_node_tx_credit));
    end
    read_status(8'h20, tx);
    env.note($sformatf("queue held: node credit %0d (most %0d), model queue level %0d, %0d commands waiting at the node",
                       rmap_node_tx_credit, most, vt_model_rmap_state(8), rmap_node_send_waiting));
    if (rmap_node_tx_credit != 0) env.err("node credit not used up with the replies held");
    env.spw.withhold_credit = 0;
    env.spw.apply();
    released = env.tick;
    rmap.wait_idle();
    unread_stretch(sent, first_end, released);
    read_counts();
    stop_link();
  endtask

  // Longest stretch without a read of the receive queue, judged against the specification's bound
  // for local registers (w = 0). The pins show neither the read of a command's EOP nor the end of
  // the stretch exactly, so each stretch is taken at its longest: from the earliest tick the EOP
  // can be read (k + 3, and never before the previous command ends) to the tick the pins show the
  // reply counted as sent. The bound holds only while the node grants credit, so a stretch that
  // started while it withheld credit is reported and not judged.
  task unread_stretch(vt_rmap_txn sent[$], int first_end, longint released);
    longint bound = 128 + 3121 * longint'(env.spw.run_period());
    longint longest = -1;
    longint held = -1;
    longint previous_end = -1;
    if (rmap.end_ks.size() - first_end != sent.size()) begin
      env.err($sformatf("%0d packet ends for %0d commands", rmap.end_ks.size() - first_end, sent.size()));
      return;
    end
    foreach (sent[i]) begin
      longint from = rmap.end_ks[first_end+i] + 3;
      longint stretch;
      if (sent[i].reply_sent < 0) begin
        env.err($sformatf("reply to tid %04h never counted as sent", sent[i].cmd.tid));
        return;
      end
      if (previous_end > from) from = previous_end;
      stretch = sent[i].reply_sent - from - 1;
      if (from < released) begin
        if (stretch > held) held = stretch;
      end else if (stretch > longest) longest = stretch;
      previous_end = sent[i].reply_sent;
    end
    env.note($sformatf("longest stretch without a queue read at most %0d ticks with credit granted, bound %0d; %0d ticks while credit was withheld",
                       longest, bound, held));
    if (longest < 0) env.err("no stretch without a queue read seen with credit granted");
    if (longest > bound) env.err($sformatf("queue left unread for up to %0d ticks, bound %0d", longest, bound));
  endtask

  // APB and RMAP on one register and on the latched pairs. RMAP writes and reads of a scratch
  // register run while APB reads and writes it, and RMAP incrementing reads of TIME_LO and
  // TIME_HI (8 bytes) and of the time-code capture (12 bytes) run beside APB reads of both pairs
  // and single-word RMAP reads that share the RMAP latch.
  task meet();
    bit [31:0] values[$];
    int status;
    bit stop = 0;
    longint sent_on;
    rmap_link(2);
    fork
      while (!stop) begin
        bit [31:0] v;
        bit slverr;
        case (env.rng.below(4))
          0: env.wr(ScratchRegs[0], env.rng.next() >> 32, slverr);
          1: env.rd(ScratchRegs[0], v);
          2: env.rd(env.c("TIME_LO"), v);
          default: env.rd(env.c("TIME_HI"), v);
        endcase
        env.wait_ticks(env.rng.below(3));
      end
    join_none
    repeat (arg("+COMMANDS", 40)) begin
      vt_rmap_txn t;
      case (env.rng.below(5))
        0: begin
          t = rmap.make(1, ScratchRegs[0], 1, 1, env.rng.chance(0.5));
          rmap.set_data(t, '{env.rng.next() >> 32});
        end
        1: t = rmap.make(0, ScratchRegs[0], env.rng.range(1, 3), 0);
        2: t = rmap.make(0, env.c("TIME_LO"), 2);
        3: t = rmap.make(0, env.c("SPW_TC_TIME_LO"), 3);
        default: t = rmap.make(0, env.c(env.rng.chance(0.5) ? "TIME_LO" : "TIME_HI"), 1);
      endcase
      sent_on = env.tick;
      rmap.send(t);
      if (env.rng.chance(0.5)) begin
        rmap.wait_done(t);
        if (t.cmd.address == env.c("TIME_LO") && t.cmd.length == 8 && t.status == 0) begin
          longint seen = longint'({t.word(1), t.word(0)});
          if (seen < sent_on || seen > env.tick)
            env.err($sformatf("TIME pair over RMAP reads %0d, sent on %0d, answered by %0d", seen, sent_on, env.tick));
        end
      end
    end
    rmap.wait_idle();
    stop = 1;
    env.wait_ticks(20);
    env.note($sformatf("%0d APB accesses waited for the target", vt_model_rmap_state(12)));
    if (vt_model_rmap_state(12) == 0) env.err("no APB access met an RMAP access");
    stop_link();
  endtask

  // Upload a whole staging image over RMAP, set CFG_CRC, arm and commit over RMAP, under trigger
  // traffic. Every record is judged by the model under the image its epoch names.
  task image();
    int rounds = arg("+ROUNDS", 2);
    rmap_link(2, 1);
    env.acc.ready_prob = 0.8;
    env.rec.ready_prob = 0.8;
    fork
      begin
        fork
          env.traffic(4800.0, 64'h7FFF_FFFF_FFFF);
        join_none
        upload_rounds(rounds);
        disable fork;
      end
    join
    env.drain();
    stop_link();
  endtask

  task upload_rounds(int rounds);
    for (int r = 0; r < rounds; r++) begin
      vt_image img = new();
      bit [31:0] values[$];
      bit [31:0] cfg;
      int status;
      int e0;
      int a = 0;
      img.randomize_legal(env.rng, 64, 400, 0.05, 0.01);
      env.epoch(e0);

      // runs of listed words, at most 64 to a command
      while (a < 512) begin
        int first;
        bit [31:0] words[$];
        while (a < 512 && !vt_image::listed(a)) a++;
        first = a;
        while (a < 512 && vt_image::listed(a) && a - first < 64) begin
          words.push_back(img.word[a]);
          a++;
        end
        if (words.size() == 0) break;
        rmap.write(env.c("IMG_STAGING") + 4 * first, words, status, env.rng.chance(0.5));
        if (status != 0) env.err($sformatf("staging write from word 0x%03h answered status %0d", first, status));
        for (int i = 0; i < words.size(); i++) env.staged.word[first+i] = words[i];
      end
      rmap.write(env.c("CFG_CRC"), '{img.crc()}, status);
      rmap.write(env.c("CFG_CMD"), '{32'(env.c("CMD_ARM"))}, status);
      do begin
        env.wait_ticks(16);
        rmap.read(env.c("CFG_STATUS"), 1, values, status);
        cfg = values.size() != 0 ? values[0] : 0;
      end while ((cfg & (env.c("CFG_STATUS_ARMING") | env.c("CFG_STATUS_VERIFYING"))) != 0);
      if ((cfg & env.c("CFG_STATUS_ARMED")) == 0) begin
        env.err($sformatf("arm over RMAP refused, status %h", cfg));
        continue;
      end
      rmap.write(env.c("CFG_KEY"), '{32'(env.c("COMMIT_KEY"))}, status);
      env.wait_switch(e0);
      env.take(img);
      env.note($sformatf("image %0d uploaded and committed over RMAP, epoch %0d", r, e0 + 1));
      env.wait_ticks(2000);
      irq_clear();
    end
  endtask

  // The throughput run of release 1.5 with the protocol identifier on, while the node reads 16
  // words over RMAP every 100 us
  task throughput_reads();
    int count = arg("+REQUESTS", 100);
    int period = arg("+RATE", 5);
    vt_image img = new();
    longint stop;
    bit [31:0] dead;
    bit [31:0] lost;
    img.randomize_legal(env.rng, 960, 960, 0.05, 0.0);
    img.set_busy_enables(0);
    for (int w = 0; w < 256; w++) img.set_entry(w, 16'h0001);
    img.set_engine(0, 0, 3, 0);
    img.set_menu(8'hFF, 4'hF);
    env.configure(img);
    env.rec.ready_prob = 0.75;
    env.acc.ready_prob = 0.9;
    rmap_link(period, 2, 1, 1);
    strobe_counts(dead, lost);
    stop = env.tick + longint'(count) * 1920;
    fork
      env.traffic(1920.0, stop);
      while (env.tick < stop) begin
        vt_rmap_txn t = rmap.make(0, env.c("IMG_ACTIVE"), 16);
        rmap.send(t);
        env.wait_ticks(48_000);
      end
    join
    rmap.wait_idle();
    env.drain(200_000);
    strobe_counts(dead, lost);
    env.note($sformatf("%0d accepts, %0d message packets with the identifier, %0d RMAP replies, Fifo dead %0d ticks, %0d lost",
                       env.accepts, rmap_node_pid_messages, rmap.replies, dead, lost));
    if (env.spw.repeats != 0 || env.spw.cut != 0) env.err("packets cut or repeated while the link stayed up");
    read_counts();
    stop_link();
  endtask

  // Reply delay of reads and verified writes of 1 and 64 words in local registers, the staging
  // window and the monitor window, each against the specification's timing bounds
  task delay();
    int period = arg("+RATE", 2);
    rmap_link(period);
    for (int area = 0; area < 3; area++)
      for (int words = 1; words <= 64; words += 63)
        for (int write = 0; write < 2; write++) if (!(write && area == 2)) delay_one(area, words, write, period);
    stop_link();
  endtask

  task delay_one(int area, int words, bit write, int period);
    string names[3] = '{"local", "staging", "monitor"};
    int addresses[3] = '{'h018, 'h1400, 'h4000};
    int waits = area == 0 ? 0 : (area == 2 ? 5 : (write ? 1 : 4));
    longint codes = env.spw.tc_port_codes;
    longint setups = rmap.setups;
    longint start;
    longint k;
    longint ready;
    longint first_bound;
    longint sent_bound;
    string what;
    bit [31:0] values[$];
    vt_rmap_txn t = rmap.make(write, addresses[area], words, area != 0, write);
    if (write) begin
      for (int w = 0; w < words; w++) values.push_back(32'(w) * 32'h0101_0101);
      rmap.set_data(t, values);
    end
    rmap.send(t);
    rmap.wait_done(t);
    start = env.tick;
    while (!t.cut && t.reply_sent < 0 && env.tick - start < 4 * SpwMaxPeriod) env.wait_ticks(1);
    what = write ? "verified write of" : "read";
    what = $sformatf("%s %0d word%s %s", what, words, words == 1 ? "" : "s", names[area]);
    if (t.cut || t.eop_k < 0 || t.reply_sent < 0 || t.ready < 0) begin
      env.err($sformatf("%s: reply not timed (command EOP %0d, ready %0d, sent %0d)", what, t.eop_k, t.ready,
                        t.reply_sent));
      return;
    end
    if (write && area == 1 && t.status == 0) for (int w = 0; w < words; w++) env.staged.word['h100+w] = values[w];

    // ready on k + 4 plus 2 + w ticks a word, then the bounds of the first bit and of the sending
    k = t.eop_k;
    codes = env.spw.tc_port_codes - codes;
    ready = k + 4 + longint'(words) * (2 + waits);
    first_bound = ready + 1 + (36 + 14 * codes) * period;
    sent_bound = ready + 1 + (10 * t.reply_chars + 31 + 14 * codes) * period;
    env.note($sformatf("%s: ready k+%0d (model k+%0d), first bit k+%0d, bound k+%0d, sent k+%0d, bound k+%0d, %0d characters, %0d time codes, %0d APB setups",
                       what, ready - k, t.ready - k, t.reply_first - k, first_bound - k, t.reply_sent - k,
                       sent_bound - k, t.reply_chars, codes, rmap.setups - setups));
    if (t.ready != ready) env.err($sformatf("%s: the model has the reply ready on k+%0d, the specification on k+%0d", what,
                                            t.ready - k, ready - k));
    if (t.reply_first > first_bound)
      env.err($sformatf("%s: first bit on k+%0d, after the bound k+%0d", what, t.reply_first - k, first_bound - k));
    if (t.reply_sent > sent_bound)
      env.err($sformatf("%s: sent on k+%0d, after the bound k+%0d", what, t.reply_sent - k, sent_bound - k));
  endtask
endclass

function automatic vt_test make_rmap_test(vt_env env, string name);
  vt_rmap_test test = new(env, name);
  return test;
endfunction
