// SpaceWire node model

package vt_tb_spw_pkg;

  // Link states, coded as the port's SPW_STATUS reads them
  localparam int unsigned SpwNodeErrorReset = 0;
  localparam int unsigned SpwNodeErrorWait = 1;
  localparam int unsigned SpwNodeReady = 2;
  localparam int unsigned SpwNodeStarted = 3;
  localparam int unsigned SpwNodeConnecting = 4;
  localparam int unsigned SpwNodeRun = 5;

  localparam int unsigned SpwErrKinds = 6;

  // Errors the node finds in what it receives, and its own start timeout
  typedef enum int unsigned {
    SpwErrDisconnect = 0,
    SpwErrParity     = 1,
    SpwErrEscape     = 2,
    SpwErrCredit     = 3,
    SpwErrSequence   = 4,
    SpwErrTimeout    = 5
  } spw_error_e;

  typedef enum int unsigned {
    SpwInjDisconnect,
    SpwInjParity,
    SpwInjEscape,
    SpwInjCreditFct,
    SpwInjNchar,
    SpwInjSilent,
    SpwInjTimeCode,
    SpwInjEep,
    SpwInjEscEsc,
    SpwInjEscEep
  } spw_inject_e;

  typedef struct {
    byte unsigned    bytes[$];
    bit              eep;
    longint unsigned eop_tick;
    longint unsigned start_tick;
  } spw_packet_t;

  // Time code received from the DUT, with the ticks its pins first carry the ESC's parity
  // bit and the last bit of the data character
  typedef struct {
    byte unsigned    code;
    longint unsigned first_tick;
    longint unsigned last_tick;
    int unsigned     state;
  } spw_tc_rx_t;

  // Time code sent by the node. Ticks are those on which a flop clocked at the DUT's pins
  // first holds a bit (first: the ESC's parity bit, last: the last data bit, flag: the flag
  // of the character after it, -1 until sent). Exact is clear when some of these edges fell
  // on a clock edge.
  typedef struct {
    byte unsigned code;
    longint       first_tick;
    longint       last_tick;
    longint       flag_tick;
    bit           exact;
    bit           bad_parity;
    int unsigned  state;
  } spw_tc_tx_t;

  // Unit received from the DUT: the tick its pins first carry the unit's first bit
  typedef enum int unsigned {
    SpwUnitNull,
    SpwUnitFct,
    SpwUnitNchar,
    SpwUnitTimeCode
  } spw_unit_e;

  typedef struct {
    longint unsigned tick;
    spw_unit_e       kind;
  } spw_unit_rx_t;

  // Data character, EOP or EEP the node sent whole, with the tick k on which a flop at the
  // port's pins first holds its last bit. Exact is clear when that bit fell on a clock edge.
  typedef struct {
    int unsigned     kind;
    byte unsigned    data;
    longint unsigned k;
    bit              exact;
    int unsigned     state;
  } spw_nchar_tx_t;

  localparam int unsigned SpwNcharData = 0;
  localparam int unsigned SpwNcharEop = 1;
  localparam int unsigned SpwNcharEep = 2;

  // RMAP initiator (ECSS-E-ST-50-52C)
  localparam byte unsigned RmapPid = 8'h01;
  localparam int unsigned RmapHeaderFixed = 16;

  // Instruction fields
  localparam int unsigned RmapTypeReply = 0;
  localparam int unsigned RmapTypeCommand = 1;

  // Statuses of the standard that the target answers with
  localparam int unsigned RmapStatusOk = 0;
  localparam int unsigned RmapStatusCommand = 2;
  localparam int unsigned RmapStatusKey = 3;
  localparam int unsigned RmapStatusDataCrc = 4;
  localparam int unsigned RmapStatusEarlyEop = 5;
  localparam int unsigned RmapStatusTooMuch = 6;
  localparam int unsigned RmapStatusEep = 7;
  localparam int unsigned RmapStatusNotPossible = 10;

  // Step the CRC-8 of the standard by one byte. The register is kept in the generator's own
  // order, x^7 in bit 7, and the byte's bits enter least significant first. The CRC byte is
  // that register with its bits reversed, since the standard sends x^7 first in bit 0.
  function automatic byte unsigned rmap_crc_step(byte unsigned remainder, byte unsigned value);
    bit feedback;
    for (int i = 0; i < 8; i++) begin
      feedback = remainder[7] ^ value[i];
      remainder = {remainder[6:0], 1'b0};
      if (feedback) remainder ^= 8'h07;
    end
    return remainder;
  endfunction

  function automatic byte unsigned rmap_crc_value(byte unsigned remainder);
    byte unsigned crc;
    for (int i = 0; i < 8; i++) crc[i] = remainder[7-i];
    return crc;
  endfunction

  // CRC of bytes[first] to bytes[last]
  function automatic byte unsigned rmap_crc(byte unsigned bytes[$], int first, int last);
    byte unsigned remainder = 0;
    for (int i = first; i <= last && i < bytes.size(); i++) remainder = rmap_crc_step(remainder, bytes[i]);
    return rmap_crc_value(remainder);
  endfunction

  // How a command packet is spoiled on purpose
  typedef enum int unsigned {
    RmapFaultNone,
    RmapFaultHeaderCrc,
    RmapFaultDataCrc,
    RmapFaultCut,
    RmapFaultEarlyEop,
    RmapFaultExtra,
    RmapFaultEep
  } rmap_fault_e;

  // One command and its expected reply
  class rmap_command;
    // header fields
    byte unsigned target = 8'hFE;
    int unsigned packet_type = RmapTypeCommand;
    bit write;
    bit verify;
    bit reply = 1'b1;
    bit increment = 1'b1;
    byte unsigned key;
    int unsigned reply_words;
    byte unsigned reply_address[12];
    byte unsigned initiator = 8'h67;
    bit [15:0] tid;
    byte unsigned extended;
    bit [31:0] address;
    int unsigned length;
    byte unsigned data[$];

    // spoiling: the fault, the byte count kept by a cut or an early end, whether the cut ends
    // with EEP, and the bytes added by an extra-data fault
    rmap_fault_e fault = RmapFaultNone;
    int unsigned keep;
    bit cut_eep;
    int unsigned extra = 1;

    // what the target holds, for the expected status
    byte unsigned target_key;
    byte unsigned target_address = 8'hFE;
    bit target_enable = 1'b1;

    function byte unsigned instruction();
      return byte'({2'(packet_type), write, verify, reply, increment, 2'(reply_words)});
    endfunction

    function bit [3:0] code();
      return {write, verify, reply, increment};
    endfunction

    // Command codes of the target's table
    function bit known_code();
      return code() inside {4'b0010, 4'b0011, 4'b0111} || write;
    endfunction

    function int unsigned header_bytes();
      return RmapHeaderFixed + 4 * reply_words;
    endfunction

    function bit carries_data();
      return packet_type == RmapTypeCommand && write;
    endfunction

    // Bytes of the packet before its end character, and that end (EOP, or EEP when cut_eep).
    // A cut keeps the first `keep` bytes, an early EOP the header and `keep` data bytes.
    function void encode(output byte unsigned bytes[$], output bit eep);
      int unsigned header;
      bytes = {};
      bytes.push_back(target);
      bytes.push_back(RmapPid);
      bytes.push_back(instruction());
      bytes.push_back(key);
      for (int i = 0; i < 4 * reply_words; i++) bytes.push_back(reply_address[i]);
      bytes.push_back(initiator);
      bytes.push_back(tid[15:8]);
      bytes.push_back(tid[7:0]);
      bytes.push_back(extended);
      for (int i = 3; i >= 0; i--) bytes.push_back(address[8*i+:8]);
      for (int i = 2; i >= 0; i--) bytes.push_back(8'(length >> (8 * i)));
      header = bytes.size();
      bytes.push_back(rmap_crc(bytes, 0, header - 1) ^ (fault == RmapFaultHeaderCrc ? 8'h5A : 8'h00));
      if (carries_data()) begin
        foreach (data[i]) bytes.push_back(data[i]);
        bytes.push_back(rmap_crc(data, 0, data.size() - 1) ^ (fault == RmapFaultDataCrc ? 8'h81 : 8'h00));
      end
      eep = 1'b0;
      case (fault)
        RmapFaultCut: begin
          while (bytes.size() > keep) void'(bytes.pop_back());
          eep = cut_eep;
        end
        RmapFaultEarlyEop: while (bytes.size() > header + 1 + keep) void'(bytes.pop_back());
        RmapFaultExtra: repeat (extra) bytes.push_back(8'hC3);
        RmapFaultEep: begin
          while (bytes.size() > header + 1 + keep) void'(bytes.pop_back());
          eep = 1'b1;
        end
        default: ;
      endcase
    endfunction

    // Leading bytes of the reply: the reply address without its leading zeros, the initiator
    // logical address and the protocol identifier
    function void reply_prefix(output byte unsigned bytes[$]);
      bit leading = 1'b1;
      bytes = {};
      for (int i = 0; i < 4 * reply_words; i++) begin
        if (leading && reply_address[i] == 0) continue;
        leading = 1'b0;
        bytes.push_back(reply_address[i]);
      end
      bytes.push_back(initiator);
      bytes.push_back(RmapPid);
    endfunction

    // A packet that the target takes as one of its commands, and whether its header is whole
    function bit addressed();
      return target_enable && target == target_address;
    endfunction

    function bit header_whole();
      if (fault == RmapFaultHeaderCrc) return 1'b0;
      if (fault == RmapFaultCut && keep < header_bytes()) return 1'b0;
      return 1'b1;
    endfunction

    function bit word_range_bad();
      longint last;
      if (extended != 0 || address[1:0] != 0 || length % 4 != 0 || length < 4 || length > 256) return 1'b1;
      last = increment ? longint'(address) + longint'(length) - 4 : longint'(address);
      return last > 'h7FFC;
    endfunction

    // Status found on the header CRC byte, or -1 when the header passes
    function int header_status();
      if (packet_type != RmapTypeCommand || !known_code()) return RmapStatusCommand;
      if (key != target_key) return RmapStatusKey;
      if (code() == 4'b0111 || word_range_bad()) return RmapStatusNotPossible;
      return -1;
    endfunction

    // Status the command ends with when no word access is refused. Only for a packet whose
    // header is whole and that the target takes.
    function int unsigned expected_status();
      int status = header_status();
      if (status >= 0) return status;
      if (fault == RmapFaultCut) begin
        if (cut_eep) return RmapStatusEep;
        if (write && keep < header_bytes() + data.size() + 1) return RmapStatusEarlyEop;
        return RmapStatusOk;
      end
      if (!write) begin
        if (fault == RmapFaultExtra) return RmapStatusTooMuch;
        if (fault == RmapFaultEep) return RmapStatusEep;
        return RmapStatusOk;
      end
      case (fault)
        RmapFaultDataCrc: return RmapStatusDataCrc;
        RmapFaultEarlyEop: return RmapStatusEarlyEop;
        RmapFaultExtra: return RmapStatusTooMuch;
        RmapFaultEep: return RmapStatusEep;
        default: return RmapStatusOk;
      endcase
    endfunction

    // A reply follows when the header passes and the reply bit is set
    function bit answered();
      return addressed() && header_whole() && reply;
    endfunction

    // Check a whole reply against this command: its CRCs, its fields, and the status given.
    // Returns an empty string when it matches, and the read data in data_read.
    function string check_reply(byte unsigned bytes[$], int unsigned status, output byte unsigned data_read[$]);
      byte unsigned prefix[$];
      int unsigned at;
      int unsigned header;
      int unsigned count;
      bit read_format;
      data_read = {};
      reply_prefix(prefix);
      foreach (prefix[i])
        if (i >= bytes.size() || bytes[i] != prefix[i])
          return $sformatf("reply byte %0d is not that of the reply address, initiator and protocol", i);
      at = prefix.size() - 2;
      read_format = !write;
      header = read_format ? 12 : 8;
      if (bytes.size() < at + header)
        return $sformatf("reply of %0d bytes, shorter than its header", bytes.size());
      if (rmap_crc(bytes, at, at + header - 2) != bytes[at+header-1])
        return $sformatf("reply header CRC %02h, expected %02h", bytes[at+header-1],
                         rmap_crc(bytes, at, at + header - 2));
      if (bytes[at+2] != (instruction() & 8'h3F))
        return $sformatf("reply instruction %02h, expected %02h", bytes[at+2], instruction() & 8'h3F);
      if (int'(bytes[at+3]) != status) return $sformatf("reply status %0d, expected %0d", bytes[at+3], status);
      if (bytes[at+4] != target) return $sformatf("reply target address %02h, expected %02h", bytes[at+4], target);
      if ({bytes[at+5], bytes[at+6]} != tid)
        return $sformatf("reply transaction %04h, expected %04h", {bytes[at+5], bytes[at+6]}, tid);
      if (!read_format) return bytes.size() == at + header ? "" : $sformatf("write reply of %0d bytes", bytes.size());
      if (bytes[at+7] != 8'h00) return $sformatf("reply reserved byte %02h", bytes[at+7]);
      count = 32'({bytes[at+8], bytes[at+9], bytes[at+10]});
      if (count != (status == RmapStatusOk ? length : 0))
        return $sformatf("reply data length %0d with status %0d, command length %0d", count, status, length);
      if (bytes.size() != at + header + count + 1)
        return $sformatf("read reply of %0d bytes for %0d data bytes", bytes.size(), count);
      for (int i = 0; i < count; i++) data_read.push_back(bytes[at+header+i]);
      if (rmap_crc(data_read, 0, int'(count) - 1) != bytes[bytes.size()-1])
        return $sformatf("reply data CRC %02h, expected %02h", bytes[bytes.size()-1],
                         rmap_crc(data_read, 0, int'(count) - 1));
      return "";
    endfunction

    function string describe();
      return $sformatf("tid %04h %s%s%s%s type %0d key %02h addr %08h ext %02h length %0d reply address %0d words, fault %s",
                       tid, write ? "write" : "read", verify ? " verify" : "", reply ? " reply" : "",
                       increment ? " incr" : "", packet_type, key, address, extended, length, reply_words,
                       fault.name());
    endfunction
  endclass

endpackage

module vt_tb_spw_node (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic d_i,
    input  logic s_i,
    output logic d_o,
    output logic s_o
);
  import vt_tb_spw_pkg::*;

  // Exchange-level times of the standard, in ps
  localparam longint ResetPs = 6_400_000;
  localparam longint WaitPs = 12_800_000;
  localparam longint DisconnectPs = 800_000;
  localparam longint MuteLengthPs = 2_000_000;
  localparam realtime StartNominalPs = 100_000.0;
  localparam int unsigned StartTicks = 48;
  localparam int MaxCredit = 56;
  localparam int FctCredit = 8;
  localparam int unsigned MaxRateReports = 8;
  localparam int unsigned MaxFloodChars = 1024;
  localparam longint MaxBitTicks = 240;

  typedef enum int unsigned {
    CharData,
    CharFct,
    CharEop,
    CharEep,
    CharEsc
  } char_kind_e;

  typedef struct {
    char_kind_e   kind;
    byte unsigned data;
  } char_t;

  // What one pick of the transmitter sends
  typedef enum int unsigned {
    UnitNull,
    UnitFct,
    UnitNchar,
    UnitEscape,
    UnitTimeCode,
    UnitNone
  } unit_e;

  // Settings. With enable low the node stays in Ready. A silent node resumes on a rising edge
  // of enable, so clear it and set it again.
  bit enable = 1'b1;
  realtime start_period_ps = 100_000.0;
  realtime run_period_ps = 100_000.0;
  realtime skew_ps = 0.0;
  int unsigned buffer_chars = 56;
  bit withhold_credit = 1'b0;
  bit drain = 1'b1;
  int unsigned expect_run_ticks = 0;
  bit tc_gap_check = 1'b1;

  // Observations
  int unsigned state = SpwNodeErrorReset;
  int unsigned nulls_seen = 0;
  int unsigned fcts_seen = 0;
  int unsigned errors_detected[SpwErrKinds] = '{default: 0};
  int unsigned rate_errors = 0;
  int unsigned bits_measured = 0;
  int unsigned run_bits = 0;
  int unsigned chars_sent = 0;
  int unsigned nchars_received = 0;
  int unsigned time_codes_seen = 0;
  spw_packet_t received[$];
  event packet_ev;
  event nchar_ev;
  event char_ev;
  longint unsigned link_down_tick = 0;
  longint unsigned tick = 0;

  // Link state and credit
  int unsigned state_serial = 0;
  event state_ev;
  int unsigned tx_generation = 0;
  int tx_credit = 0;
  int rx_credit = 0;
  int unsigned buffer_used = 0;
  bit silent = 1'b0;
  bit muted = 1'b0;
  longint mute_end = 0;

  // Packets to send, each ended by EOP or by EEP
  byte unsigned send_queue[$][$];
  bit send_eep[$];
  int unsigned send_pos = 0;

  // Data characters, EOPs and EEPs sent whole, for the testbench to take
  spw_nchar_tx_t nchars_sent[$];
  bit log_nchars = 1'b0;
  bit log_hold = 1'b0;

  // Dispatch of received packets: replies by their leading bytes, messages by the byte after the
  // address byte when the port sends a protocol identifier. The message checks get every byte.
  bit addr_enable = 1'b0;
  bit pid_enable = 1'b0;
  byte unsigned msg_pid = 8'hF0;
  byte unsigned reply_prefixes[$][$];
  spw_packet_t replies[$];
  spw_packet_t strays[$];
  int unsigned pid_messages = 0;
  event reply_ev;

  // Injection
  bit inject_armed = 1'b0;
  spw_inject_e inject_kind;
  int unsigned inject_countdown = 0;
  bit burst_fct = 1'b0;
  bit flood = 1'b0;
  int unsigned flood_serial = 0;
  int unsigned flood_chars = 0;

  // Transmitter
  bit tx_null_done = 1'b0;
  longint fct_end_time = -1;
  int unsigned tx_ones = 0;
  bit tx_d = 1'b0;
  bit tx_s = 1'b0;
  int unsigned tx_count = 0;

  // Receiver
  bit rx_on = 1'b0;
  bit rx_timing = 1'b0;
  bit rx_null_seen = 1'b0;
  bit rx_esc = 1'b0;
  bit rx_last_x = 1'b0;
  bit rx_bits[$];
  int unsigned rx_ones = 0;
  bit [6:0] rx_hunt = '0;
  int unsigned rx_hunt_bits = 0;
  longint rx_last_edge = 0;
  longint unsigned rx_char_tick = 0;

  // Received packet in progress
  bit rx_packet_open = 1'b0;
  spw_packet_t rx_packet;

  // Time codes to send: code, tick of the first bit (-1 for the next boundary), a wrong
  // parity bit on the next character, and a place between two N-characters of a packet
  typedef struct {
    byte unsigned code;
    longint       at_tick;
    bit           bad_parity;
    bit           in_packet;
  } tc_request_t;

  tc_request_t tc_requests[$];
  spw_tc_tx_t tc_sent[$];
  spw_tc_rx_t tc_received[$];
  spw_unit_rx_t rx_units[$];
  bit log_units = 1'b0;
  event tc_ev;
  event tc_sent_ev;
  int unsigned tc_rule_errors = 0;
  int unsigned tc_missed = 0;
  bit tc_flip_next = 1'b0;
  longint tc_at_tick = -1;
  bit tc_flag_open = 1'b0;
  bit tc_last_nchar = 1'b0;
  bit tc_hold_fct = 1'b0;
  bit rx_fct_seen = 1'b0;
  int unsigned rx_since_code = 1;
  longint unsigned rx_esc_tick = 0;
  longint unsigned rx_bit_tick = 0;
  longint rx_esc_bit_ticks = -1;
  longint rx_esc_end_tick = -1;
  bit rx_code_gap_check = 1'b0;

  // Bit period measurement
  longint rate_edge[2] = '{-1, -1};
  bit rate_run = 1'b0;
  longint tick_ps = 2080;

  initial begin
    d_o = 1'b0;
    s_o = 1'b0;
  end

  // Count ticks from the DUT's reset, as the specification numbers them
  longint unsigned high_edges = 0;
  longint last_clk_time = -1;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_edges = 0;
    end else begin
      high_edges++;
      if (last_clk_time >= 0) tick_ps = $time - last_clk_time;
      last_clk_time = $time;
    end
    tick = (high_edges >= 2) ? high_edges - 2 : 0;
  end

  function automatic bit tx_on();
    return state inside {SpwNodeStarted, SpwNodeConnecting, SpwNodeRun} && !muted && !silent;
  endfunction

  // Tick on which a flop at the DUT's pins first holds a change made at time t, and whether
  // the change missed every clock edge
  function automatic longint sample_tick(longint t, output bit exact);
    longint since;
    since = t - last_clk_time;
    exact = (since % tick_ps) != 0;
    return longint'(tick) + since / tick_ps + 1;
  endfunction

  // Time of the middle of the tick before tick t, so that a change made then is first held
  // on tick t
  function automatic longint tick_time(longint t);
    return last_clk_time + (t - longint'(tick) - 1) * tick_ps + tick_ps / 2;
  endfunction

  // Queue a time code. With at_tick at 0 or above its first bit is first held on that tick,
  // otherwise it goes at the next character boundary. With bad_parity the character after it
  // carries a wrong parity bit. With in_packet it waits for a packet of send_packet and goes
  // between two of its N-characters.
  task automatic send_time_code(byte unsigned code, longint at_tick = -1, bit bad_parity = 1'b0,
                                bit in_packet = 1'b0);
    tc_requests.push_back('{code, at_tick, bad_parity, in_packet});
  endtask

  // Arm an error on the at_char-th character sent from now. A NULL counts as one character,
  // and a new call replaces an injection that has not gone out yet.
  task automatic inject(spw_inject_e kind, int unsigned at_char);
    inject_kind = kind;
    inject_countdown = at_char;
    inject_armed = 1'b1;
  endtask

  // Queue a packet, sent when the node has credit in Run
  task automatic send_packet(input byte unsigned bytes[$]);
    send_queue.push_back(bytes);
    send_eep.push_back(1'b0);
  endtask

  // Queue a packet ended by EEP instead of EOP
  task automatic send_packet_eep(input byte unsigned bytes[$]);
    send_queue.push_back(bytes);
    send_eep.push_back(1'b1);
  endtask

  // Change state and start its timer
  task automatic go(int unsigned next);
    int unsigned mine;
    if (state == SpwNodeRun && next != SpwNodeRun) leave_run();
    state = next;
    state_serial++;
    if (next == SpwNodeRun) log_hold = 1'b0;
    mine = state_serial;
    ->state_ev;
    case (next)
      SpwNodeErrorReset: begin
        tx_generation++;
        d_o = 1'b0;
        s_o = 1'b0;
        rx_on = 1'b0;
        rx_timing = 1'b0;
        tx_credit = 0;
        rx_credit = 0;
        burst_fct = 1'b0;
        flood = 1'b0;
        rate_edge = '{-1, -1};
        rate_run = 1'b0;
        fct_end_time = -1;
        fork
          begin
            #(ResetPs);
            if (mine == state_serial) go(SpwNodeErrorWait);
          end
        join_none
      end
      SpwNodeErrorWait: begin
        rx_enable();
        fork
          begin
            #(WaitPs);
            if (mine == state_serial) go(SpwNodeReady);
          end
        join_none
      end
      SpwNodeStarted, SpwNodeConnecting: begin
        if (next == SpwNodeStarted) tx_null_done = 1'b0;
        fork
          begin
            #(WaitPs);
            if (mine == state_serial) begin
              errors_detected[SpwErrTimeout]++;
              go(SpwNodeErrorReset);
            end
          end
        join_none
      end
      default: ;
    endcase
  endtask

  task automatic leave_run();
    link_down_tick = tick;

    // Drop the rest of a packet cut by the link
    if (send_queue.size() != 0 && send_pos != 0) begin
      void'(send_queue.pop_front());
      void'(send_eep.pop_front());
    end
    send_pos = 0;

    // End a packet cut by the link with EEP, stamped with the tick it was cut
    if (rx_packet_open) begin
      rx_packet.eep = 1'b1;
      rx_packet.eop_tick = tick;
      rx_packet_open = 1'b0;
      deliver(rx_packet);
    end
  endtask

  function automatic bit starts_with(byte unsigned bytes[$], byte unsigned prefix[$]);
    if (bytes.size() < prefix.size()) return 1'b0;
    foreach (prefix[i]) if (bytes[i] != prefix[i]) return 1'b0;
    return 1'b1;
  endfunction

  // Hand a received packet to the reply decoder or to the message checks
  task automatic deliver(spw_packet_t packet);
    int unsigned head = addr_enable ? 1 : 0;
    foreach (reply_prefixes[i]) begin
      // a reply cut inside its leading bytes is still a reply
      if (starts_with(packet.bytes, reply_prefixes[i]) ||
          (packet.eep && packet.bytes.size() != 0 && starts_with(reply_prefixes[i], packet.bytes))) begin
        replies.push_back(packet);
        ->reply_ev;
        return;
      end
    end
    if (pid_enable && packet.bytes.size() > head) begin
      if (packet.bytes[head] != msg_pid) begin
        strays.push_back(packet);
        ->reply_ev;
        return;
      end
      pid_messages++;
    end
    received.push_back(packet);
    ->packet_ev;
  endtask

  task automatic link_error(spw_error_e kind);
    if (state == SpwNodeErrorReset) return;
    errors_detected[kind]++;
    $display("[tick %0d] node: %s error in state %0d", tick, kind.name(), state);
    go(SpwNodeErrorReset);
  endtask

  // Start the link while enabled
  initial begin
    go(SpwNodeErrorReset);
    forever begin
      wait (state == SpwNodeReady && enable && !silent);
      go(SpwNodeStarted);
    end
  end

  initial begin
    forever begin
      wait (state == SpwNodeStarted && rx_null_seen && tx_null_done);
      go(SpwNodeConnecting);
    end
  end

  initial begin
    forever begin
      wait (!enable && state >= SpwNodeStarted);
      go(SpwNodeErrorReset);
    end
  end

  always @(posedge enable) silent = 1'b0;
  always @(posedge drain) buffer_used = 0;

  // End a disconnect injection from ErrorReset
  initial begin
    forever begin
      wait (muted);
      if ($time < mute_end) #(mute_end - $time);
      muted = 1'b0;
      if (state inside {SpwNodeStarted, SpwNodeConnecting, SpwNodeRun}) go(SpwNodeErrorReset);
    end
  end

  // Transmitter

  function automatic int unsigned control_bits(char_kind_e kind);
    case (kind)
      CharFct: return 0;
      CharEop: return 1;
      CharEep: return 2;
      default: return 3;
    endcase
  endfunction

  // Bits of one character in the order sent, its parity from the character before
  function automatic void char_bits(char_t c, bit flip, ref bit bits[$], ref int unsigned ones);
    bit flag;
    bit payload[$];
    bit [1:0] code;
    flag = (c.kind != CharData);
    if (flag) begin
      code = 2'(control_bits(c.kind));
      payload.push_back(code[1]);
      payload.push_back(code[0]);
    end else begin
      for (int i = 0; i < 8; i++) payload.push_back(c.data[i]);
    end
    bits = {};
    bits.push_back(1'b1 ^ ones[0] ^ flag ^ flip);
    bits.push_back(flag);
    ones = 0;
    foreach (payload[i]) begin
      bits.push_back(payload[i]);
      ones += payload[i];
    end
  endfunction

  function automatic int fct_room();
    int room;
    room = int'(buffer_chars) - int'(buffer_used);
    if (room > MaxCredit) room = MaxCredit;
    return room;
  endfunction

  // Choose what goes out next, and account for it
  function automatic bit tc_due();
    if (tc_requests.size() == 0) return 1'b0;
    if (tc_requests[0].in_packet)
      return state == SpwNodeRun && tc_last_nchar && send_queue.size() != 0 && send_pos != 0 &&
          tx_credit > 0;
    return tc_requests[0].at_tick < 0 || longint'(tick) + 1 >= tc_requests[0].at_tick;
  endfunction

  function automatic unit_e pick(output char_t chars[$], output bit flip);
    char_t c;
    flip = tc_flip_next;
    tc_flip_next = 1'b0;
    chars = {};

    // Send a time code that is due
    if (!(inject_armed && inject_countdown == 0) && !flip && tc_due()) begin
      tc_request_t request;
      if (inject_armed) inject_countdown--;
      request = tc_requests.pop_front();
      tc_at_tick = request.at_tick;
      chars = '{'{CharEsc, 0}, '{CharData, request.code}};
      tc_flip_next = request.bad_parity;
      tc_hold_fct = request.in_packet;
      return UnitTimeCode;
    end

    // Fire an armed injection. The port takes no character after one that breaks the link, so
    // the log stops until the next Run.
    if (inject_armed && inject_countdown == 0) begin
      inject_armed = 1'b0;
      if (!(inject_kind inside {SpwInjEep, SpwInjTimeCode})) log_hold = 1'b1;
      case (inject_kind)
        SpwInjDisconnect: begin
          muted = 1'b1;
          mute_end = $time + MuteLengthPs;
          return UnitNone;
        end
        SpwInjSilent: begin
          silent = 1'b1;
          return UnitNone;
        end
        SpwInjParity: flip = 1'b1;
        SpwInjEscape: begin
          chars = '{'{CharEsc, 0}, '{CharEop, 0}};
          return UnitEscape;
        end
        SpwInjEscEsc: begin
          chars = '{'{CharEsc, 0}, '{CharEsc, 0}};
          return UnitEscape;
        end
        SpwInjEscEep: begin
          chars = '{'{CharEsc, 0}, '{CharEep, 0}};
          return UnitEscape;
        end
        SpwInjTimeCode: begin
          chars = '{'{CharEsc, 0}, '{CharData, 8'h15}};
          tc_at_tick = -1;
          return UnitTimeCode;
        end
        SpwInjEep: begin
          tx_credit--;
          chars = '{'{CharEep, 0}};
          return UnitNchar;
        end
        SpwInjCreditFct: burst_fct = 1'b1;
        SpwInjNchar: begin
          flood = 1'b1;
          flood_serial = state_serial;
          flood_chars = 0;
        end
        default: ;
      endcase
    end else if (inject_armed) begin
      inject_countdown--;
    end

    // Send FCTs until the DUT's credit must pass its limit, allowing for characters in flight
    if (burst_fct && rx_credit > MaxCredit + FctCredit) burst_fct = 1'b0;
    if (burst_fct) begin
      rx_credit += FctCredit;
      chars = '{'{CharFct, 0}};
      return UnitFct;
    end

    // Send data without credit until the DUT must have run out. A peer that grants credit
    // faster than the flood uses it never runs out, so the flood is also capped.
    if (flood && (state_serial != flood_serial || tx_credit < -(MaxCredit + 1) ||
                  flood_chars >= MaxFloodChars)) begin
      flood = 1'b0;
    end
    if (flood) begin
      tx_credit--;
      flood_chars++;
      chars = '{'{CharData, 8'hA5}};
      if (state != SpwNodeRun) flood = 1'b0;
      return UnitNchar;
    end

    if (state inside {SpwNodeConnecting, SpwNodeRun} && !withhold_credit && !tc_hold_fct &&
        rx_credit + FctCredit <= fct_room()) begin
      rx_credit += FctCredit;
      chars = '{'{CharFct, 0}};
      return UnitFct;
    end

    if (state == SpwNodeRun && send_queue.size() != 0 && tx_credit > 0) begin
      tx_credit--;
      if (send_pos < send_queue[0].size()) begin
        c = '{CharData, send_queue[0][send_pos]};
        send_pos++;
      end else begin
        c = '{send_eep[0] ? CharEep : CharEop, 0};
        void'(send_queue.pop_front());
        void'(send_eep.pop_front());
        send_pos = 0;
      end
      tc_hold_fct = 1'b0;
      chars = '{c};
      return UnitNchar;
    end

    tc_hold_fct = 1'b0;
    chars = '{'{CharEsc, 0}, '{CharFct, 0}};
    return UnitNull;
  endfunction

  // Wait until time t; false when the transmitter was stopped meanwhile. ErrorReset drives
  // the lines low at once, so a stopped transmitter leaves them alone.
  task automatic wait_until(longint t, output bit alive);
    int unsigned generation;
    generation = tx_generation;
    if (t > $time) #(t - $time);
    alive = tx_on() && generation == tx_generation;
  endtask

  // Ticks to the first bit of a timed code at the head of the queue, or -1
  function automatic longint tc_target();
    if (tc_requests.size() == 0 || tc_requests[0].in_packet || tc_requests[0].at_tick < 0)
      return -1;
    return tick_time(tc_requests[0].at_tick);
  endfunction

  initial begin : transmitter
    char_t chars[$];
    bit flip;
    bit bits[$];
    unit_e unit;
    bit alive;
    bit exact;
    longint slot;
    longint period;
    longint delay;
    longint d_delay;
    longint s_delay;
    longint target;
    longint gap;
    longint unit_start;
    longint unit_span;
    longint held;
    int unsigned unit_bits;
    int unsigned bit_index;
    int unsigned code_index;
    longint last_held;
    bit last_exact;
    bit next_d;
    bit next_s;
    forever begin
      wait (state >= SpwNodeStarted && !muted && !silent);
      tx_ones = 0;
      tx_count = 0;
      tx_d = 1'b0;
      tx_s = 1'b0;
      d_o = 1'b0;
      s_o = 1'b0;
      slot = $time;
      alive = 1'b1;
      tc_flag_open = 1'b0;
      tc_last_nchar = 1'b0;
      while (alive) begin
        period = longint'((state == SpwNodeRun) ? run_period_ps : start_period_ps);

        // Hold the lines still up to a timed code that is too close for another character
        target = tc_target();
        gap = target - slot;
        if (target >= 0 && gap > 0 && gap < 10 * period && gap <= 300 * tick_ps) begin
          wait_until(target, alive);
          if (!alive) break;
          slot = target;
        end

        unit = pick(chars, flip);
        if (unit == UnitNone) break;
        chars_sent++;
        ->char_ev;

        // Stretch or shrink this character to end on a timed code that follows it
        unit_bits = 0;
        foreach (chars[n]) unit_bits += (chars[n].kind == CharData) ? 10 : 4;
        target = tc_target();
        gap = target - slot;
        unit_start = slot;
        unit_span = 0;
        if (unit != UnitTimeCode && target >= 0 && gap > 0 &&
            gap - longint'(unit_bits) * period < 10 * period)
          unit_span = gap;
        if (unit == UnitTimeCode) begin
          tc_sent.push_back('{chars[1].data, -1, -1, -1, 1'b1, tc_flip_next, state});
          code_index = tc_sent.size() - 1;
        end
        bit_index = 0;
        foreach (chars[n]) begin
          char_bits(chars[n], flip && n == 0, bits, tx_ones);
          foreach (bits[i]) begin
            period  = longint'((state == SpwNodeRun) ? run_period_ps : start_period_ps);
            d_delay = (skew_ps < 0) ? longint'(-skew_ps) : 0;
            s_delay = (skew_ps > 0) ? longint'(skew_ps) : 0;

            // Data and strobe always differ after an odd count of bits
            tx_count++;
            next_d = bits[i];
            next_s = bits[i] ^ tx_count[0];
            delay  = (next_d == tx_d) ? s_delay : d_delay;
            wait_until(slot + delay, alive);
            if (!alive) break;
            tx_d = next_d;
            tx_s = next_s;
            d_o  = tx_d;
            s_o  = tx_s;

            // Note the ticks of a code's bits and of the flag after it
            held = sample_tick($time, exact);
            last_held = held;
            last_exact = exact;
            if (tc_flag_open && bit_index == 1) begin
              tc_sent[$].flag_tick = held;
              tc_sent[$].exact &= exact;
              tc_flag_open = 1'b0;
              ->tc_sent_ev;
            end
            if (unit == UnitTimeCode && (bit_index == 0 || bit_index == 13)) begin
              if (bit_index == 0) tc_sent[code_index].first_tick = held;
              else tc_sent[code_index].last_tick = held;
              tc_sent[code_index].exact &= exact;
              if (bit_index == 0 && tc_at_tick >= 0 && held != tc_at_tick) begin
                tc_missed++;
                $display("[tick %0d] node: time code %0h timed for tick %0d starts on tick %0d",
                         tick, tc_sent[code_index].code, tc_at_tick, held);
              end
            end
            bit_index++;
            if (unit_span != 0) slot = unit_start + (unit_span * bit_index) / longint'(unit_bits);
            else slot += period;
          end
          if (!alive) break;
        end
        if (!alive) break;
        if (unit == UnitTimeCode) tc_flag_open = 1'b1;
        tc_last_nchar = (unit == UnitNchar);

        // Log an N-character with the tick its last bit is first held at the port
        if (unit == UnitNchar && log_nchars && !log_hold && state == SpwNodeRun)
          nchars_sent.push_back('{chars[0].kind == CharData ? SpwNcharData :
                                  (chars[0].kind == CharEop ? SpwNcharEop : SpwNcharEep),
                                  chars[0].data, last_held, last_exact, state});

        // Note the last bit of a NULL or an FCT leaving
        if (unit == UnitNull && state == SpwNodeStarted) tx_null_done = 1'b1;
        if (unit == UnitFct && fct_end_time < 0) fct_end_time = $time;
        wait_until(slot, alive);
      end

      // Hold the lines still while muted or silent, until ErrorReset resets them
      wait (state < SpwNodeStarted);
    end
  end

  // Receiver

  task automatic rx_enable();
    rx_code_gap_check = 1'b0;
    rx_fct_seen = 1'b0;
    rx_since_code = 1;
    rx_on = 1'b1;
    rx_timing = 1'b0;
    rx_null_seen = 1'b0;
    rx_esc = 1'b0;
    rx_bits = {};
    rx_ones = 0;
    rx_hunt = '0;
    rx_hunt_bits = 0;
    rx_last_x = (d_i ^ s_i) === 1'b1;
    rate_edge = '{-1, -1};
  endtask

  // Check the DUT's bit period, one bit behind, so a bit cut by its reset is never judged
  task automatic measure(longint now);
    longint length;
    longint expect_ticks;
    bit run_bit;
    if (rate_edge[0] >= 0 && now - rate_edge[1] < DisconnectPs &&
        rate_edge[1] - rate_edge[0] < DisconnectPs) begin
      length  = rate_edge[1] - rate_edge[0];
      run_bit = 1'b0;
      if (fct_end_time >= 0 && rate_edge[0] > fct_end_time) begin
        if (rate_run || (length - longint'(StartTicks) * tick_ps) > tick_ps / 2 ||
            (longint'(StartTicks) * tick_ps - length) > tick_ps / 2) begin
          rate_run = 1'b1;
          run_bit  = 1'b1;
        end
      end
      bits_measured++;
      if (run_bit) begin
        run_bits++;
        expect_ticks = longint'(expect_run_ticks);
        if (expect_ticks != 0 &&
            (length > expect_ticks * tick_ps + tick_ps / 2 ||
             length < expect_ticks * tick_ps - tick_ps / 2)) begin
          rate_error(length, expect_ticks);
        end
      end else if (length > longint'(StartNominalPs) + tick_ps ||
                   length < longint'(StartNominalPs) - tick_ps ||
                   length > longint'(StartTicks) * tick_ps + tick_ps / 2 ||
                   length < longint'(StartTicks) * tick_ps - tick_ps / 2) begin
        rate_error(length, longint'(StartTicks));
      end
    end
    rate_edge[0] = rate_edge[1];
    rate_edge[1] = now;
  endtask

  task automatic rate_error(longint length, longint expect_ticks);
    rate_errors++;
    if (rate_errors <= MaxRateReports)
      $display(
          "[tick %0d] node: DUT bit of %0d ps, expected %0d ticks", tick, length, expect_ticks
      );
  endtask

  // Decode 1 ps after a change, so that data and strobe changing together make no bit in
  // every simulator, whatever order it updates them in
  initial begin
    bit x;
    forever begin
      @(d_i or s_i);
      #1;
      if (!$isunknown({d_i, s_i}) && rx_on) begin
        x = d_i ^ s_i;
        if (x != rx_last_x) begin
          rx_last_x = x;
          take_bit(d_i);
        end
      end
    end
  end

  // Disconnect: no bit for 800 ns once the first bit has come
  initial begin
    longint remaining;
    forever begin
      wait (rx_timing);
      remaining = rx_last_edge + DisconnectPs - $time;
      if (remaining > 0) begin
        #(remaining);
      end else begin
        rx_timing = 1'b0;
        link_error(SpwErrDisconnect);
      end
    end
  end

  task automatic take_bit(bit b);
    rx_last_edge = $time;
    rx_timing = 1'b1;
    measure($time);

    // Hunt for the first NULL, whose FCT half always has parity 0
    if (!rx_null_seen) begin
      rx_hunt = {rx_hunt[5:0], b};
      rx_hunt_bits++;
      if (rx_hunt_bits >= 7 && rx_hunt == 7'b1110100) begin
        rx_null_seen = 1'b1;
        rx_ones = 0;
        rx_bits = {};
        got_null();
      end
      return;
    end

    if (rx_bits.size() == 0) begin
      rx_char_tick = tick;
      if (rx_code_gap_check) begin
        rx_code_gap_check = 1'b0;
        if (tc_gap_check && rx_esc_bit_ticks >= 0 &&
            tick - rx_esc_end_tick > MaxBitTicks + 1 && tick - rx_esc_end_tick > rx_esc_bit_ticks + 1)
          tc_rule_error(
              $sformatf(
              "%0d ticks between the ESC of a code and its data character", tick - rx_esc_end_tick
              ));
      end
    end
    rx_bits.push_back(b);
    if (rx_bits.size() == 4 && rx_bits[1]) rx_esc_bit_ticks = longint'(tick - rx_bit_tick);
    rx_bit_tick = tick;
    if (rx_bits.size() == 2 && ((rx_ones + rx_bits[0] + rx_bits[1]) % 2) != 1) begin
      link_error(SpwErrParity);
      return;
    end
    if ((rx_bits[1] && rx_bits.size() == 4) || (!rx_bits[1] && rx_bits.size() == 10)) begin
      char_t c;
      rx_ones = 0;
      for (int i = 2; i < rx_bits.size(); i++) rx_ones += rx_bits[i];
      if (rx_bits[1]) begin
        case ({
          rx_bits[2], rx_bits[3]
        })
          2'b00:   c.kind = CharFct;
          2'b01:   c.kind = CharEop;
          2'b10:   c.kind = CharEep;
          default: c.kind = CharEsc;
        endcase
        c.data = 0;
      end else begin
        c.kind = CharData;
        for (int i = 0; i < 8; i++) c.data[i] = rx_bits[2+i];
      end
      rx_bits = {};
      got_char(c);
    end
  endtask

  task automatic got_char(char_t c);
    if (rx_esc) begin
      rx_esc = 1'b0;
      rx_code_gap_check = 1'b0;
      if (log_units && c.kind inside {CharFct, CharData})
        rx_units.push_back('{rx_esc_tick, (c.kind == CharFct) ? SpwUnitNull : SpwUnitTimeCode});
      case (c.kind)
        CharFct:  got_null();
        CharData: got_time(c.data);
        default:  link_error(SpwErrEscape);
      endcase
      return;
    end
    if (log_units && c.kind != CharEsc)
      rx_units.push_back('{rx_char_tick, (c.kind == CharFct) ? SpwUnitFct : SpwUnitNchar});
    case (c.kind)
      CharEsc: begin
        rx_esc = 1'b1;
        rx_esc_tick = rx_char_tick;
        rx_esc_end_tick = longint'(tick);
        rx_code_gap_check = 1'b1;
      end
      CharFct: got_fct();
      default: got_nchar(c);
    endcase
  endtask

  task automatic got_null();
    nulls_seen++;
    rx_since_code++;
  endtask

  task automatic tc_rule_error(string text);
    tc_rule_errors++;
    $display("[tick %0d] node: %s", tick, text);
  endtask

  // Check the rules of a received code and log it
  task automatic got_time(byte unsigned code);
    time_codes_seen++;
    if (!rx_fct_seen) tc_rule_error($sformatf("time code %0h before the first FCT", code));
    if (rx_since_code == 0)
      tc_rule_error($sformatf("time code %0h with no other character after the last one", code));
    rx_since_code = 0;
    tc_received.push_back('{code, rx_esc_tick, tick, state});
    ->tc_ev;
    if (state != SpwNodeRun) link_error(SpwErrSequence);
  endtask

  task automatic got_fct();
    fcts_seen++;
    rx_fct_seen = 1'b1;
    rx_since_code++;
    case (state)
      SpwNodeConnecting: begin
        tx_credit += FctCredit;
        go(SpwNodeRun);
      end
      SpwNodeRun: begin
        if (tx_credit + FctCredit > MaxCredit) link_error(SpwErrCredit);
        else tx_credit += FctCredit;
      end
      default: link_error(SpwErrSequence);
    endcase
  endtask

  task automatic got_nchar(char_t c);
    nchars_received++;
    rx_since_code++;
    ->nchar_ev;
    if (state != SpwNodeRun) begin
      link_error(SpwErrSequence);
      return;
    end
    if (rx_credit <= 0) begin
      link_error(SpwErrCredit);
      return;
    end
    rx_credit--;
    if (!drain) buffer_used++;
    if (!rx_packet_open) begin
      rx_packet_open = 1'b1;
      rx_packet.bytes = {};
      rx_packet.eep = 1'b0;
      rx_packet.eop_tick = 0;
      rx_packet.start_tick = rx_char_tick;
    end
    if (c.kind == CharData) begin
      rx_packet.bytes.push_back(c.data);
    end else begin
      rx_packet.eep = (c.kind == CharEep);
      rx_packet.eop_tick = tick;
      rx_packet_open = 1'b0;
      deliver(rx_packet);
    end
  endtask

endmodule
