// RMAP target unit testbench

module tb_vt_rmap;
  import vt_pkg::*;

  localparam longint ClkHalf = 1040;
  localparam longint TickPs = 2 * ClkHalf;
  localparam longint MaxTicks = 3_000_000;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned IdleLimit = 40_000;

  // Figures of the specification, kept apart from the package
  localparam int unsigned QueueDepth = 64;
  localparam int unsigned MaxLength = 256;
  localparam longint AddrLast = 64'h7FFC;
  localparam logic [7:0] ProtocolRmap = 8'h01;
  localparam logic [7:0] CtrlAddrReset = 8'hFE;
  localparam logic [7:0] CtrlKeyReset = 8'h00;

  localparam int unsigned St0 = 0;
  localparam int unsigned St2 = 2;
  localparam int unsigned St3 = 3;
  localparam int unsigned St4 = 4;
  localparam int unsigned St5 = 5;
  localparam int unsigned St6 = 6;
  localparam int unsigned St7 = 7;
  localparam int unsigned St10 = 10;

  typedef logic [7:0] byte_q[$];
  typedef spw_nchar_t nchar_q[$];
  typedef int int_q[$];

  int_q  no_results;
  byte_q no_bytes;

  // Command header fields as the initiator sets them
  typedef struct packed {
    logic [7:0]       target;
    logic [7:0]       protocol;
    logic [7:0]       instr;
    logic [7:0]       key;
    logic [11:0][7:0] reply_addr;
    logic [7:0]       initiator;
    logic [15:0]      tid;
    logic [7:0]       ext;
    logic [31:0]      addr;
    logic [23:0]      length;
  } cmd_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(ClkHalf) clk = ~clk;

  // Device under test
  rmap_cfg_t cfg;
  logic rx_valid = 1'b0;
  spw_nchar_t rx_char = '0;
  logic rx_pop;
  logic reply_valid;
  spw_nchar_t reply_char;
  logic take_enable = 1'b0;
  logic reply_take;
  logic reply_sent = 1'b0;
  logic reply_drop;
  logic drop_q = 1'b0;
  logic drop_arm_q = 1'b0;
  logic sink_idle_q = 1'b1;
  reg_access_t reg_req;
  reg_answer_t reg_ans = '0;
  rmap_result_t result;
  rmap_events_t events;

  // Drop a reply on its first shown tick when armed, as a link leaving Run on that tick would
  assign reply_drop = drop_q | (drop_arm_q & sink_idle_q & reply_valid);
  assign reply_take = take_enable & reply_valid & ~reply_drop;

  vt_rmap dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .rx_valid_i   (rx_valid),
      .rx_char_i    (rx_char),
      .rx_pop_o     (rx_pop),
      .reply_valid_o(reply_valid),
      .reply_char_o (reply_char),
      .reply_take_i (reply_take),
      .reply_sent_i (reply_sent),
      .reply_drop_i (reply_drop),
      .reg_req_o    (reg_req),
      .reg_ans_i    (reg_ans),
      .result_o     (result),
      .events_o     (events)
  );

  // Seeded generator, the same sequence in every simulator
  longint unsigned rng_state;

  function automatic int unsigned rnd(int unsigned n);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return int'((rng_state >> 11) % longint'(n));
  endfunction

  function automatic int rnd_range(int low, int high);
    return low + int'(rnd(int'(high - low + 1)));
  endfunction

  // Reporting
  int unsigned errors = 0;
  longint tick = -1;
  string test_name;
  string case_name = "";
  bit case_bad = 1'b0;
  int unsigned cases_run = 0;
  int unsigned cases_failed = 0;
  int unsigned resets_in_traffic = 0;
  longint ticks_total = 0;

  function automatic void note(string text);
    $display("[tick %0d] %s", tick, text);
  endfunction

  function automatic void fail(string text);
    errors++;
    $display("ERROR [tick %0d] %s/%s: %s", tick, test_name, case_name, text);
    if (errors >= MaxErrors) $fatal(1, "TEST FAILED: too many errors");
  endfunction

  // CRC-8 of the RMAP standard, one data bit at a time, least significant bit first. The
  // encoder's functions touch no state and stay out of line, because Verilator's compile time
  // grows with every call that it inlines.
  function automatic logic [7:0] crc_step(logic [7:0] crc, logic [7:0] data);
    /* verilator no_inline_task */
    logic [7:0] value;
    logic feedback;
    value = crc;
    for (int b = 0; b < 8; b++) begin
      feedback = value[0] ^ data[b];
      value = {1'b0, value[7:1]};
      if (feedback) value ^= 8'hE0;
    end
    return value;
  endfunction

  function automatic logic [7:0] crc_of(byte_q bytes);
    /* verilator no_inline_task */
    logic [7:0] crc = 8'h00;
    foreach (bytes[i]) crc = crc_step(crc, bytes[i]);
    return crc;
  endfunction

  // Check the first entries of the standard's table and the package's step
  task automatic crc_setup();
    if (crc_step(
            8'h00, 8'h00
        ) != 8'h00 || crc_step(
            8'h00, 8'h01
        ) != 8'h91 || crc_step(
            8'h00, 8'h02
        ) != 8'hE3 || crc_step(
            8'h00, 8'h03
        ) != 8'h72)
      fail("CRC table does not start 00 91 E3 72");
    for (int c = 0; c < 256; c++) begin
      for (int d = 0; d < 256; d++) begin
        if (rmap_crc8(8'(c), 8'(d)) != crc_step(8'(c), 8'(d))) begin
          fail($sformatf("package CRC step differs for crc %h data %h", c, d));
          return;
        end
      end
    end
  endtask

  // Command encoder
  function automatic int unsigned reply_words(cmd_t c);
    /* verilator no_inline_task */
    return int'(c.instr[1:0]);
  endfunction

  function automatic byte_q encode_header(cmd_t c);
    /* verilator no_inline_task */
    byte_q bytes;
    bytes = {c.target, c.protocol, c.instr, c.key};
    for (int i = 0; i < 4 * int'(reply_words(c)); i++) bytes.push_back(c.reply_addr[i]);
    bytes.push_back(c.initiator);
    bytes.push_back(c.tid[15:8]);
    bytes.push_back(c.tid[7:0]);
    bytes.push_back(c.ext);
    for (int i = 3; i >= 0; i--) bytes.push_back(c.addr[8*i+:8]);
    for (int i = 2; i >= 0; i--) bytes.push_back(c.length[8*i+:8]);
    bytes.push_back(crc_of(bytes));
    return bytes;
  endfunction

  // Whole command: header, and for a write its data and data CRC
  function automatic byte_q encode(cmd_t c, byte_q data);
    /* verilator no_inline_task */
    byte_q bytes;
    bytes = encode_header(c);
    if (c.instr[5]) begin
      foreach (data[i]) bytes.push_back(data[i]);
      bytes.push_back(crc_of(data));
    end
    return bytes;
  endfunction

  function automatic int unsigned header_length(cmd_t c);
    return 16 + 4 * reply_words(c);
  endfunction

  function automatic byte_q random_bytes(int unsigned n);
    byte_q bytes;
    repeat (n) bytes.push_back(8'(rnd(256)));
    return bytes;
  endfunction

  // Receive queue driver: characters wait in the feed until their tick, then enter the queue
  typedef struct {
    spw_nchar_t c;
    longint     at;
  } feed_t;

  typedef struct {
    spw_nchar_t c;
    longint     shown;
  } queue_entry_t;

  feed_t feed[$];
  queue_entry_t rx_queue[$];
  int unsigned queue_peak = 0;
  longint feed_last = -1;

  function automatic spw_nchar_t data_char(logic [7:0] value);
    spw_nchar_t c;
    c.kind = SpwCharData;
    c.data = value;
    return c;
  endfunction

  function automatic spw_nchar_t end_char(spw_kind_e kind);
    spw_nchar_t c;
    c.kind = kind;
    c.data = 8'h00;
    return c;
  endfunction

  // Queue bytes and an end marker, one character every gap ticks from tick at (or at once)
  task automatic send(byte_q bytes, spw_kind_e ending = SpwCharEop, int unsigned gap = 1,
                      longint at = -1);
    longint when;
    when = (at >= 0) ? at : tick + 2;
    if (feed_last >= when) when = feed_last + 1;
    foreach (bytes[i]) begin
      feed.push_back('{data_char(bytes[i]), when});
      feed_last = when;
      when += gap;
    end
    if (ending != SpwCharData) begin
      feed.push_back('{end_char(ending), when});
      feed_last = when;
    end
  endtask

  // Register block model: word memory, refused addresses, wait states and a log
  typedef struct {
    longint      setup;
    longint      answer;
    logic        write;
    logic [15:0] addr;
    logic [31:0] wdata;
    logic [31:0] rdata;
    logic        err;
  } access_log_t;

  logic [31:0] memory[int unsigned];
  bit refuse_write[int unsigned];
  bit refuse_read[int unsigned];
  int unsigned wait_min = 0;
  int unsigned wait_max = 0;
  access_log_t access_log[$];
  bit reg_busy = 1'b0;
  longint reg_answer_tick = 0;
  access_log_t reg_current;

  function automatic logic [31:0] mem_read(logic [15:0] addr);
    if (memory.exists(addr)) return memory[addr];
    return {addr, ~addr} ^ 32'h5A3C_96E1;
  endfunction

  // Reply sink: take pace, sent delay and drop plans
  typedef enum int unsigned {
    DropNever,
    DropAfterShown,
    DropAfterEop,
    DropOnShown
  } drop_e;

  int unsigned take_percent = 100;
  int unsigned sent_min = 1;
  int unsigned sent_max = 1;
  drop_e drop_mode = DropNever;
  int unsigned drop_after = 0;
  int unsigned drop_percent = 0;
  bit sink_active = 1'b0;
  longint sink_shown = -1;
  longint sink_eop = -1;
  longint sink_sent_tick = -1;
  longint sink_drop_tick = -1;
  drop_e sink_plan = DropNever;
  int unsigned sink_after = 0;
  nchar_q sink_chars;

  // Reference model of the target
  typedef enum int unsigned {
    PktIdle,
    PktDiscard,
    PktHeader,
    PktData,
    PktEop,
    PktSkip,
    PktSilent
  } parse_e;

  parse_e m_parse = PktIdle;
  int unsigned m_pos = 0;
  int unsigned m_crc_index = 0;
  rmap_cfg_t m_cfg;
  byte_q m_header;
  logic [7:0] m_crc = '0;
  logic [7:0] m_dcrc = '0;
  logic [7:0] m_instr = '0;
  logic [15:0] m_tid = '0;
  logic [31:0] m_addr = '0;
  int unsigned m_length = 0;
  int unsigned m_status = 0;
  byte_q m_data;
  logic [31:0] m_read_words[$];
  bit m_access = 1'b0;
  bit m_execute = 1'b0;
  logic m_access_write = 1'b0;
  logic [15:0] m_access_addr = '0;
  logic [31:0] m_access_wdata = '0;
  int unsigned m_word = 0;
  bit m_reply_out = 1'b0;
  bit m_eop_taken = 1'b0;
  nchar_q m_reply;
  int unsigned m_reply_index = 0;
  bit m_end_next = 1'b0;
  int unsigned m_end_status = 0;
  logic [15:0] m_end_tid = '0;

  // Case bookkeeping, from the model
  int unsigned case_results[$];
  logic [15:0] case_tids[$];
  int unsigned case_headers = 0;
  int unsigned case_discards = 0;
  int unsigned case_writes = 0;
  int unsigned case_reads = 0;
  int unsigned case_sent = 0;
  int unsigned case_dropped = 0;
  int unsigned status_seen[int unsigned];
  int unsigned total_commands = 0;
  int unsigned total_headers = 0;
  int unsigned total_discards = 0;
  int unsigned total_accesses = 0;
  int unsigned total_refused = 0;
  int unsigned total_sent = 0;
  int unsigned total_dropped = 0;

  function automatic bit m_reading();
    return !m_access && !m_execute && !m_reply_out;
  endfunction

  function automatic bit m_idle();
    return m_parse == PktIdle && !m_access && !m_execute && !m_reply_out && !m_end_next;
  endfunction

  task automatic m_clear();
    m_parse = PktIdle;
    m_pos = 0;
    m_access = 1'b0;
    m_execute = 1'b0;
    m_reply_out = 1'b0;
    m_eop_taken = 1'b0;
    m_end_next = 1'b0;
    m_reply = {};
    m_reply_index = 0;
    m_header = {};
    m_data = {};
    m_read_words = {};
  endtask

  task automatic m_start_access(int unsigned word);
    m_access = 1'b1;
    m_word = word;
    m_access_write = m_instr[5];
    m_access_addr = 16'(m_instr[2] ? m_addr + 32'(4 * word) : m_addr);
    m_access_wdata = '0;
    if (m_instr[5])
      m_access_wdata = {m_data[4*word], m_data[4*word+1], m_data[4*word+2], m_data[4*word+3]};
  endtask

  // Reply as the specification lays it out
  function automatic nchar_q build_reply();
    byte_q head;
    byte_q body;
    byte_q data;
    nchar_q chars;
    int unsigned n;
    bit leading;
    logic [7:0] reply_instr;
    n = 4 * int'(m_instr[1:0]);
    leading = 1'b1;
    for (int i = 0; i < int'(n); i++) begin
      if (m_header[4+i] != 8'h00) leading = 1'b0;
      if (!leading) head.push_back(m_header[4+i]);
    end
    reply_instr = {2'b00, m_instr[5:0]};
    body = {
      m_header[4+n], ProtocolRmap, reply_instr, 8'(m_status), m_header[0], m_tid[15:8], m_tid[7:0]
    };
    if (!m_instr[5]) begin
      body.push_back(8'h00);
      for (int i = 2; i >= 0; i--)
      body.push_back((m_status == 0) ? 8'(m_length >> (8 * i)) : 8'h00);
    end
    body.push_back(crc_of(body));
    if (!m_instr[5]) begin
      if (m_status == 0)
        foreach (m_read_words[w])
        for (int i = 3; i >= 0; i--) data.push_back(m_read_words[w][8*i+:8]);
      body = {body, data};
      body.push_back((m_status == 0) ? crc_of(data) : 8'h00);
    end
    foreach (head[i]) chars.push_back(data_char(head[i]));
    foreach (body[i]) chars.push_back(data_char(body[i]));
    chars.push_back(end_char(SpwCharEop));
    return chars;
  endfunction

  // The command is over, with its last character read or its last access answered
  task automatic m_complete();
    m_execute = 1'b0;
    m_end_status = m_status;
    m_end_tid = m_tid;
    if (m_instr[3]) begin
      m_reply = build_reply();
      m_reply_out = 1'b1;
      m_reply_index = 0;
      m_eop_taken = 1'b0;
    end else begin
      m_end_next = 1'b1;
    end
  endtask

  // Judge a header whose CRC passed
  task automatic m_judge();
    int unsigned n;
    logic [3:0] code;
    logic [7:0] ext;
    longint last;
    n = 4 * int'(m_instr[1:0]);
    m_tid = {m_header[5+n], m_header[6+n]};
    ext = m_header[7+n];
    m_addr = {m_header[8+n], m_header[9+n], m_header[10+n], m_header[11+n]};
    m_length = int'({m_header[12+n], m_header[13+n], m_header[14+n]});
    code = m_instr[5:2];
    last = m_instr[2] ? longint'(m_addr) + longint'(m_length) - 4 : longint'(m_addr);
    m_status = St0;
    if (m_instr[7:6] != 2'b01 || !(code inside {4'd2, 4'd3, 4'd7, [4'd8 : 4'd15]})) m_status = St2;
    else if (m_header[3] != m_cfg.key) m_status = St3;
    else if (code == 4'd7 || ext != 0 || m_addr[1:0] != 0 || m_length % 4 != 0 ||
             m_length < 4 || m_length > MaxLength || last > AddrLast)
      m_status = St10;
    m_data = {};
    m_read_words = {};
    m_dcrc = 8'h00;
    if (m_status != St0) m_parse = PktSkip;
    else if (m_instr[5]) m_parse = PktData;
    else m_parse = PktEop;
  endtask

  // One character read by the target
  task automatic m_read(spw_nchar_t c, inout rmap_events_t ev);
    bit is_end;
    bit is_eep;
    is_end = c.kind != SpwCharData;
    is_eep = c.kind == SpwCharEep;
    case (m_parse)
      PktIdle: begin
        m_cfg = cfg;
        if (is_end) begin
          ev.discarded = 1'b1;
        end else begin
          m_pos = 1;
          if (cfg.enable && c.data == cfg.addr) begin
            m_parse = PktHeader;
            m_header = {c.data};
            m_crc = crc_step(8'h00, c.data);
            m_crc_index = 1000;
          end else begin
            m_parse = PktDiscard;
          end
        end
      end
      PktDiscard: begin
        if (is_end) begin
          ev.discarded = 1'b1;
          m_parse = PktIdle;
        end
      end
      PktSilent: if (is_end) m_parse = PktIdle;
      PktHeader: begin
        if (is_end) begin
          if (m_pos == 1) ev.discarded = 1'b1;
          else ev.header = 1'b1;
          m_parse = PktIdle;
        end else if (m_pos == 1 && c.data != ProtocolRmap) begin
          m_parse = PktDiscard;
        end else if (m_pos < m_crc_index) begin
          m_header.push_back(c.data);
          m_crc = crc_step(m_crc, c.data);
          if (m_pos == 2) begin
            m_instr = c.data;
            m_crc_index = 15 + 4 * int'(c.data[1:0]);
          end
          m_pos++;
        end else if (c.data != m_crc) begin
          ev.header = 1'b1;
          m_parse   = PktSilent;
        end else begin
          m_judge();
        end
      end
      PktData: begin
        if (is_end) begin
          m_status = is_eep ? St7 : St5;
          m_parse  = PktIdle;
          m_complete();
        end else if (m_data.size() < m_length) begin
          m_data.push_back(c.data);
          m_dcrc = crc_step(m_dcrc, c.data);
          if (!m_instr[4] && m_data.size() % 4 == 0) m_start_access(m_data.size() / 4 - 1);
        end else if (c.data != m_dcrc) begin
          m_status = St4;
          m_parse  = PktSkip;
        end else begin
          m_parse = PktEop;
        end
      end
      PktEop: begin
        if (is_end) begin
          m_parse = PktIdle;
          if (is_eep) m_status = St7;
          if (m_status == St0 && (!m_instr[5] || m_instr[4])) begin
            m_execute = 1'b1;
            m_start_access(0);
          end else begin
            m_complete();
          end
        end else begin
          m_status = St6;
          m_parse  = PktSkip;
        end
      end
      PktSkip: begin
        if (is_end) begin
          m_parse = PktIdle;
          m_complete();
        end
      end
      default:   ;
    endcase
  endtask

  // Compare the target's outputs of one tick with the model's, then step the model
  function automatic string char_text(spw_nchar_t c);
    if (c.kind == SpwCharData) return $sformatf("%02h", c.data);
    if (c.kind == SpwCharEop) return "EOP";
    if (c.kind == SpwCharEep) return "EEP";
    return $sformatf("kind %0d", c.kind);
  endfunction

  function automatic string access_text(reg_access_t a);
    if (!a.req) return "none";
    if (!a.write) return $sformatf("read %04h", a.addr);
    return $sformatf("write %04h data %08h", a.addr, a.wdata);
  endfunction

  function automatic string event_text(rmap_events_t e);
    return $sformatf(
        "done %0d error %0d header %0d discarded %0d reply_sent %0d reply_dropped %0d",
        e.done,
        e.error,
        e.header,
        e.discarded,
        e.reply_sent,
        e.reply_dropped
    );
  endfunction

  task automatic mismatch(string what, string expected, string seen);
    if (case_bad) return;
    fail($sformatf(
         "%s: expected %s, seen %s (model: parse %s, access %0d, execute %0d, reply %0d, queue %0d)",
         what,
         expected,
         seen,
         m_parse.name(),
         m_access,
         m_execute,
         m_reply_out,
         rx_queue.size()
         ));
    case_bad = 1'b1;
  endtask

  task automatic model_step();
    logic exp_pop;
    reg_access_t exp_req;
    logic exp_valid;
    spw_nchar_t exp_char;
    rmap_result_t exp_result;
    rmap_events_t exp_events;

    // Outputs that follow from the state on entry to the tick. Reading starts again on the tick
    // the reply counts as sent or is dropped, as on the end tick of a command without reply.
    exp_pop = (m_reading() || (m_reply_out && (reply_sent || reply_drop))) && rx_valid;
    exp_req = '0;
    if (m_access) begin
      exp_req.req   = 1'b1;
      exp_req.write = m_access_write;
      exp_req.addr  = m_access_addr;
      exp_req.wdata = m_access_wdata;
    end
    exp_valid  = m_reply_out && !m_eop_taken;
    exp_char   = exp_valid ? m_reply[m_reply_index] : '0;
    exp_result = '0;
    exp_events = '0;

    // End of a command without reply
    if (m_end_next) begin
      exp_result.valid = 1'b1;
      exp_result.status = rmap_status_e'(m_end_status);
      exp_result.tid = m_end_tid;
      m_end_next = 1'b0;
    end

    // Reply taken, sent or dropped
    if (m_reply_out) begin
      if (reply_take && exp_valid) begin
        if (m_reply[m_reply_index].kind != SpwCharData) m_eop_taken = 1'b1;
        else m_reply_index++;
      end
      if (reply_sent || reply_drop) begin
        exp_result.valid = 1'b1;
        exp_result.status = rmap_status_e'(m_end_status);
        exp_result.tid = m_end_tid;
        exp_events.reply_sent = reply_sent;
        exp_events.reply_dropped = reply_drop;
        m_reply_out = 1'b0;
        m_eop_taken = 1'b0;
      end
    end
    if (exp_result.valid) begin
      exp_events.done  = exp_result.status == RmapOk;
      exp_events.error = exp_result.status != RmapOk;
    end

    // Access answered
    if (m_access && reg_ans.ack) begin
      m_access = 1'b0;
      if (reg_ans.err) begin
        m_status = St10;
        total_refused++;
      end else if (m_access_write) begin
        case_writes++;
      end else begin
        case_reads++;
        m_read_words.push_back(reg_ans.rdata);
      end
      total_accesses++;
      if (m_execute) begin
        if (!reg_ans.err && m_word + 1 < m_length / 4) m_start_access(m_word + 1);
        else m_complete();
      end else if (reg_ans.err) begin
        m_parse = PktSkip;
      end
    end

    // Character read
    if (exp_pop) m_read(rx_char, exp_events);

    // Compare
    if (rx_pop !== exp_pop)
      mismatch("rx_pop_o", $sformatf("%0d", exp_pop), $sformatf("%0d", rx_pop));
    if (exp_req.req ? (reg_req.req !== 1'b1 || reg_req.write !== exp_req.write ||
                       reg_req.addr !== exp_req.addr ||
                       (exp_req.write && reg_req.wdata !== exp_req.wdata)) : (reg_req.req !== 1'b0))
      mismatch("reg_req_o", access_text(exp_req), access_text(reg_req));
    if (reply_valid !== exp_valid)
      mismatch("reply_valid_o", $sformatf("%0d", exp_valid), $sformatf("%0d", reply_valid));
    else if (exp_valid && reply_char !== exp_char)
      mismatch($sformatf("reply character %0d", m_reply_index), char_text(exp_char), char_text(
               reply_char));
    if (result.valid !== exp_result.valid)
      mismatch("result_o.valid", $sformatf("%0d", exp_result.valid), $sformatf("%0d", result.valid
               ));
    else if (exp_result.valid && (result.status !== exp_result.status || result.tid !== exp_result.tid))
      mismatch("result_o", $sformatf("status %0d tid %04h", exp_result.status, exp_result.tid),
               $sformatf("status %0d tid %04h", result.status, result.tid));
    if (events !== exp_events) mismatch("events_o", event_text(exp_events), event_text(events));

    // Bookkeeping
    if (exp_result.valid) begin
      case_results.push_back(int'(exp_result.status));
      case_tids.push_back(exp_result.tid);
      total_commands++;
      if (status_seen.exists(int'(exp_result.status))) status_seen[int'(exp_result.status)]++;
      else status_seen[int'(exp_result.status)] = 1;
    end
    if (exp_events.header) begin
      case_headers++;
      total_headers++;
    end
    if (exp_events.discarded) begin
      case_discards++;
      total_discards++;
    end
    if (exp_events.reply_sent) begin
      case_sent++;
      total_sent++;
    end
    if (exp_events.reply_dropped) begin
      case_dropped++;
      total_dropped++;
    end
  endtask

  // Drivers: decide every input of tick t + 1 from the outputs of tick t
  logic next_rx_valid;
  spw_nchar_t next_rx_char;
  reg_answer_t next_ans;
  logic next_take;
  logic next_sent;
  logic next_drop;
  logic next_arm;

  task automatic queue_step(longint t);
    if (rx_pop && rx_queue.size() != 0 && rx_queue[0].shown <= t) void'(rx_queue.pop_front());
    if (feed.size() != 0 && feed[0].at <= t + 1 && rx_queue.size() < QueueDepth)
      rx_queue.push_back('{feed.pop_front().c, t + 2});
    if (rx_queue.size() > queue_peak) queue_peak = rx_queue.size();
    next_rx_valid = rx_queue.size() != 0 && rx_queue[0].shown <= t + 1;
    next_rx_char  = next_rx_valid ? rx_queue[0].c : spw_nchar_t'(rnd(1024));
  endtask

  task automatic register_step(longint t);
    next_ans.ack   = 1'b0;
    next_ans.err   = 1'(rnd(2));
    next_ans.rdata = 32'(rnd(32'hFFFF_FFFF));
    if (reg_req.req && (reg_req.addr[1:0] != 2'b00 || reg_req.addr >= 16'h8000))
      mismatch("register address", "aligned and below 8000", $sformatf("%04h", reg_req.addr));
    if (reg_busy && reg_answer_tick == t) begin
      reg_busy = 1'b0;
      access_log.push_back(reg_current);
    end else if (reg_busy && reg_req.req !== 1'b1) begin
      mismatch("reg_req_o.req", "held until the answer", "low");
      reg_busy = 1'b0;
    end else if (!reg_busy && reg_req.req === 1'b1) begin
      reg_busy = 1'b1;
      reg_current.setup = t;
      reg_current.answer = t + 1 + longint'(rnd_range(int'(wait_min), int'(wait_max)));
      reg_current.write = reg_req.write;
      reg_current.addr = reg_req.addr;
      reg_current.wdata = reg_req.wdata;
      reg_answer_tick = reg_current.answer;
    end
    if (reg_busy && reg_answer_tick == t + 1) begin
      reg_current.err = reg_current.write ? refuse_write.exists(reg_current.addr) :
          refuse_read.exists(reg_current.addr);
      reg_current.rdata = '0;
      if (!reg_current.err) begin
        if (reg_current.write) memory[reg_current.addr] = reg_current.wdata;
        else reg_current.rdata = mem_read(reg_current.addr);
      end
      next_ans.ack   = 1'b1;
      next_ans.err   = reg_current.err;
      next_ans.rdata = reg_current.rdata;
    end
  endtask

  task automatic sink_step(longint t);
    drop_e plan;
    int unsigned after;
    next_sent = 1'b0;
    next_drop = 1'b0;

    // Follow the reply offered, from its first shown tick to its end
    if (reply_sent || reply_drop) begin
      sink_active = 1'b0;
    end else if (!sink_active && reply_valid === 1'b1) begin
      sink_active = 1'b1;
      sink_shown = t;
      sink_eop = -1;
      sink_sent_tick = -1;
      sink_drop_tick = -1;
      sink_chars = {};
      plan = drop_mode;
      after = drop_after;
      if (drop_percent != 0) begin
        plan  = (rnd(100) < drop_percent) ? drop_e'(1 + rnd(2)) : DropNever;
        after = rnd(40);
      end
      sink_plan  = plan;
      sink_after = after;
      if (plan == DropAfterShown) sink_drop_tick = t + 1 + longint'(after);
    end

    // Confirm or drop after the EOP is taken
    if (sink_active && reply_take) begin
      sink_chars.push_back(reply_char);
      if (reply_char.kind != SpwCharData) begin
        sink_eop = t;
        sink_sent_tick = t + longint'(rnd_range(int'(sent_min), int'(sent_max)));
        if (sink_plan == DropAfterEop) begin
          sink_drop_tick = t + 1 + longint'(sink_after);
          if (sink_drop_tick >= sink_sent_tick) sink_sent_tick = sink_drop_tick + 1;
        end
      end
    end
    if (sink_active) begin
      if (sink_drop_tick == t + 1 && (sink_sent_tick < 0 || sink_sent_tick > t + 1))
        next_drop = 1'b1;
      else if (sink_sent_tick == t + 1) next_sent = 1'b1;
    end

    // Arm a drop on the next reply's first shown tick
    next_arm = 1'b0;
    if (!sink_active)
      next_arm = drop_mode == DropOnShown || (drop_percent != 0 && rnd(100) < drop_percent / 4);

    // Take at the chosen pace, never on a drop tick or the tick after one
    next_take = rnd(100) < take_percent;
    if (reply_drop || next_drop) next_take = 1'b0;
  endtask

  // Monitor in the middle of each tick, inputs change with the clock edge
  initial begin
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        tick = -1;
        continue;
      end
      tick++;
      ticks_total++;
      model_step();
      queue_step(tick);
      register_step(tick);
      sink_step(tick);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_valid <= 1'b0;
      rx_char <= '0;
      reg_ans <= '0;
      take_enable <= 1'b0;
      reply_sent <= 1'b0;
      drop_q <= 1'b0;
      drop_arm_q <= 1'b0;
      sink_idle_q <= 1'b1;
    end else if (tick >= 0) begin
      rx_valid <= next_rx_valid;
      rx_char <= next_rx_char;
      reg_ans <= next_ans;
      take_enable <= next_take;
      reply_sent <= next_sent;
      drop_q <= next_drop;
      drop_arm_q <= next_arm;
      sink_idle_q <= !sink_active;
    end
  end

  // Test steps run one unit after each rising edge
  task automatic ticks(int unsigned n);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic drivers_clear();
    feed = {};
    rx_queue = {};
    feed_last = -1;
    reg_busy = 1'b0;
    sink_active = 1'b0;
    next_rx_valid = 1'b0;
    next_rx_char = '0;
    next_ans = '0;
    next_take = 1'b0;
    next_sent = 1'b0;
    next_drop = 1'b0;
    next_arm = 1'b0;
  endtask

  task automatic reset_target();
    rst_n = 1'b0;
    m_clear();
    drivers_clear();
    ticks(3);
    rst_n = 1'b1;
    ticks(2);
  endtask

  function automatic bit all_idle();
    return feed.size() == 0 && rx_queue.size() == 0 && m_idle() && !reg_busy && !sink_active &&
        reply_valid !== 1'b1;
  endfunction

  task automatic wait_idle(int unsigned limit = IdleLimit);
    int unsigned quiet;
    quiet = 0;
    for (int unsigned i = 0; i < limit && quiet < 3; i++) begin
      if (case_bad && i >= 2000) break;
      ticks(1);
      if (all_idle()) quiet++;
      else quiet = 0;
    end
    if (quiet < 3) begin
      mismatch("idle", $sformatf("idle within %0d ticks", limit), $sformatf(
               "feed %0d, queue %0d, parse %0d, access %0d, reply %0d",
               feed.size(),
               rx_queue.size(),
               m_parse,
               m_access,
               m_reply_out
               ));
      case_bad = 1'b1;
    end
  endtask

  // Cases: each names what it expects, the model checks every tick
  task automatic case_start(string name);
    case_name = name;
    case_results = {};
    case_tids = {};
    case_headers = 0;
    case_discards = 0;
    case_writes = 0;
    case_reads = 0;
    case_sent = 0;
    case_dropped = 0;
    access_log = {};
  endtask

  task automatic case_end(int_q results, int headers = 0, int discards = 0, int writes = -1,
                          int reads = -1, bit judge = 1'b1);
    string seen;
    wait_idle();
    cases_run++;
    if (!case_bad && judge) begin
      seen = "";
      foreach (case_results[i]) seen = {seen, $sformatf(" %0d", case_results[i])};
      if (case_results.size() != results.size()) begin
        fail($sformatf("statuses%s, expected %0d commands", seen, results.size()));
      end else begin
        foreach (results[i])
        if (results[i] != int'(case_results[i]))
          fail($sformatf("statuses%s, command %0d expected %0d", seen, i, results[i]));
      end
      if (int'(case_headers) != headers)
        fail($sformatf("%0d header errors, expected %0d", case_headers, headers));
      if (int'(case_discards) != discards)
        fail($sformatf("%0d discarded packets, expected %0d", case_discards, discards));
      if (writes >= 0 && int'(case_writes) != writes)
        fail($sformatf("%0d words written, expected %0d", case_writes, writes));
      if (reads >= 0 && int'(case_reads) != reads)
        fail($sformatf("%0d words read, expected %0d", case_reads, reads));
    end
    if (case_bad) begin
      cases_failed++;
      note($sformatf("case %s failed, access log:", case_name));
      foreach (access_log[i])
      if (i < 24)
        $display(
            "  setup %0d answer %0d %s %04h wdata %08h rdata %08h err %0d",
            access_log[i].setup,
            access_log[i].answer,
            access_log[i].write ? "write" : "read",
            access_log[i].addr,
            access_log[i].wdata,
            access_log[i].rdata,
            access_log[i].err
        );
      reset_target();
      case_bad = 1'b0;
    end
  endtask

  // Command builders
  logic [15:0] next_tid = 16'h1000;

  function automatic cmd_t make_command(logic [3:0] code, logic [31:0] addr, int unsigned length,
                                        int unsigned reply_len, logic [7:0] target, logic [7:0] key,
                                        logic [15:0] tid);
    /* verilator no_inline_task */
    cmd_t c;
    c.target = target;
    c.protocol = ProtocolRmap;
    c.instr = {2'b01, code, 2'(reply_len / 4)};
    c.key = key;
    c.reply_addr = '0;
    for (int i = 0; i < int'(reply_len); i++)
    c.reply_addr[i] = 8'(8'h31 * (i + 1) + tid[7:0]) | 8'h01;
    c.initiator = 8'h67;
    c.tid = tid;
    c.ext = 8'h00;
    c.addr = addr;
    c.length = 24'(length);
    return c;
  endfunction

  function automatic cmd_t command(logic [3:0] code, logic [31:0] addr, int unsigned length,
                                   int unsigned reply_len = 0);
    next_tid++;
    return make_command(code, addr, length, reply_len, cfg.addr, cfg.key, next_tid);
  endfunction

  // Cases wait in a list with the settings of the moment they are added, so that each test
  // has few call sites of the long tasks below
  class case_c;
    string name;
    byte_q bytes;
    spw_kind_e ending;
    int unsigned gap;
    int_q results;
    int headers;
    int discards;
    int writes;
    int reads;
    int replies;
    int dropped;
    bit has_command;
    cmd_t command;
    rmap_cfg_t cfg;
    int unsigned wait_min;
    int unsigned wait_max;
    int unsigned take_percent;
    int unsigned sent_min;
    int unsigned sent_max;
    drop_e drop_mode;
    int unsigned drop_after;
    bit refuse_write[int unsigned];
    bit refuse_read[int unsigned];
  endclass

  case_c queued_cases[$];
  int expect_replies = -1;
  int expect_dropped = -1;

  task automatic add_packet(string name, byte_q bytes, spw_kind_e ending, int_q results,
                            int headers = 0, int discards = 0, int writes = -1, int reads = -1,
                            int unsigned gap = 1);
    case_c k;
    k = new;
    k.name = name;
    k.has_command = 1'b0;
    k.bytes = bytes;
    k.ending = ending;
    k.gap = gap;
    k.results = results;
    k.headers = headers;
    k.discards = discards;
    k.writes = writes;
    k.reads = reads;
    k.replies = expect_replies;
    k.dropped = expect_dropped;
    k.cfg = cfg;
    k.wait_min = wait_min;
    k.wait_max = wait_max;
    k.take_percent = take_percent;
    k.sent_min = sent_min;
    k.sent_max = sent_max;
    k.drop_mode = drop_mode;
    k.drop_after = drop_after;
    k.refuse_write = refuse_write;
    k.refuse_read = refuse_read;
    queued_cases.push_back(k);
  endtask

  // Add a command with data of its length, encoded when it runs
  task automatic add_command(string name, cmd_t c, int status, int writes = -1, int reads = -1,
                             int unsigned gap = 1);
    add_packet(name, no_bytes, SpwCharEop, {status}, 0, 0, writes, reads, gap);
    queued_cases[$].has_command = 1'b1;
    queued_cases[$].command = c;
  endtask

  // Run the cases added so far, each from an idle target
  task automatic run_cases();
    case_c k;
    while (queued_cases.size() != 0) begin
      k = queued_cases.pop_front();
      cfg = k.cfg;
      wait_min = k.wait_min;
      wait_max = k.wait_max;
      take_percent = k.take_percent;
      sent_min = k.sent_min;
      sent_max = k.sent_max;
      drop_mode = k.drop_mode;
      drop_after = k.drop_after;
      refuse_write = k.refuse_write;
      refuse_read = k.refuse_read;
      case_start(k.name);
      if (k.has_command)
        k.bytes = encode(
            k.command, random_bytes((k.command.length > 300) ? 300 : int'(k.command.length))
        );
      send(k.bytes, k.ending, k.gap);
      case_end(k.results, k.headers, k.discards, k.writes, k.reads);
      if (k.replies >= 0 && int'(case_sent + case_dropped) != k.replies)
        fail($sformatf(
             "%s: %0d replies sent and %0d dropped, expected %0d in all",
             k.name,
             case_sent,
             case_dropped,
             k.replies
             ));
      if (k.dropped >= 0 && int'(case_dropped) != k.dropped)
        fail($sformatf("%s: %0d replies dropped, expected %0d", k.name, case_dropped, k.dropped));
    end
  endtask

  function automatic int unsigned word_count(cmd_t c);
    return int'(c.length) / 4;
  endfunction

  function automatic logic [31:0] free_addr(int unsigned length);
    return 32'(4 * rnd((int'(AddrLast) + 4 - int'(length)) / 4 + 1));
  endfunction

  `include "tb_vt_rmap_cases.svh"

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
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "commands";
    $display("vt_rmap testbench: test %s, seed %0d", test_name, seed);

    cfg.enable = 1'b1;
    cfg.addr = CtrlAddrReset;
    cfg.key = CtrlKeyReset;
    crc_setup();
    m_clear();
    drivers_clear();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    ticks(2);

    case (test_name)
      "commands": test_commands();
      "errors": test_errors();
      "cuts": test_cuts();
      "limits": test_limits();
      "refused": test_refused();
      "timing": test_timing();
      "random": test_random();
      default: fail("unknown test");
    endcase

    ticks(20);
    $display(
        "%s: %0d ticks, %0d cases (%0d failed), %0d commands, %0d header errors, %0d discarded, %0d accesses (%0d refused), %0d replies sent, %0d dropped, queue peak %0d",
        test_name, ticks_total, cases_run, cases_failed, total_commands, total_headers,
        total_discards, total_accesses, total_refused, total_sent, total_dropped, queue_peak);
    foreach (status_seen[s]) $display("status %0d: %0d commands", s, status_seen[s]);
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
