// RMAP target unit test cases

localparam logic [3:0] CodeRead = 4'b0010;
localparam logic [3:0] CodeReadInc = 4'b0011;
localparam logic [3:0] CodeRmw = 4'b0111;
localparam logic [3:0] CodeWrite = 4'b1000;
localparam logic [3:0] CodeWriteInc = 4'b1001;
localparam logic [3:0] CodeWriteReply = 4'b1010;
localparam logic [3:0] CodeWriteReplyInc = 4'b1011;
localparam logic [3:0] CodeVerify = 4'b1100;
localparam logic [3:0] CodeVerifyInc = 4'b1101;
localparam logic [3:0] CodeVerifyReply = 4'b1110;
localparam logic [3:0] CodeVerifyReplyInc = 4'b1111;

function automatic int unsigned writes_of(cmd_t c);
  return c.instr[5] ? word_count(c) : 0;
endfunction

function automatic int unsigned reads_of(cmd_t c);
  return c.instr[5] ? 0 : word_count(c);
endfunction

// Wait for the test thread to stand at the start of tick t
task automatic wait_tick(longint t);
  while (tick + 1 < t) ticks(1);
endtask

task automatic set_defaults();
  wait_min = 0;
  wait_max = 0;
  take_percent = 100;
  sent_min = 1;
  sent_max = 1;
  drop_mode = DropNever;
  drop_after = 0;
  drop_percent = 0;
  refuse_write.delete();
  refuse_read.delete();
endtask

// Every command kind, reply addresses, discarded packets, settings and a full queue
task automatic test_commands();
  cmd_t c;
  byte_q bytes;
  byte_q data;
  logic [3:0] codes[12] = '{
      CodeRead,
      CodeReadInc,
      CodeWrite,
      CodeWriteInc,
      CodeWriteReply,
      CodeWriteReplyInc,
      CodeVerify,
      CodeVerifyInc,
      CodeVerifyReply,
      CodeVerifyReplyInc,
      CodeRead,
      CodeReadInc
  };
  int unsigned lengths[4] = '{4, 8, 60, 256};
  longint first;
  set_defaults();

  // Each code with each reply address length
  foreach (codes[k]) begin
    for (int r = 0; r < 4; r++) begin
      c = command(codes[k], free_addr(lengths[r]), lengths[r], 4 * r);
      add_command($sformatf("code %04b reply %0d length %0d", codes[k], 4 * r, lengths[r]), c, St0,
                  writes_of(c), reads_of(c));
    end
  end

  // Leading zeros of the reply address
  c = command(CodeWriteReply, 32'h100, 4, 4);
  c.reply_addr = '0;
  add_command("reply address of zeros", c, St0, 1, 0);
  c = command(CodeReadInc, 32'h104, 8, 4);
  c.reply_addr = '0;
  c.reply_addr[2] = 8'h12;
  add_command("reply address 00 00 12 00", c, St0, 0, 2);
  c = command(CodeVerifyReplyInc, 32'h200, 12, 8);
  c.reply_addr = '0;
  c.reply_addr[7] = 8'h09;
  add_command("reply address of 8 bytes ending 09", c, St0, 3, 0);
  c = command(CodeRead, 32'h300, 4, 12);
  c.reply_addr = '0;
  c.reply_addr[1] = 8'h05;
  c.reply_addr[5] = 8'h00;
  add_command("reply address 00 05 then zeros and others", c, St0, 0, 1);
  c = command(CodeReadInc, 32'h300, 16, 12);
  c.reply_addr = '0;
  add_command("reply address of 12 zeros", c, St0, 0, 4);
  c = command(CodeWriteReplyInc, 32'h400, 8, 12);
  c.reply_addr[0] = 8'h80;
  c.reply_addr[1] = 8'h00;
  add_command("reply address starting non-zero", c, St0, 2, 0);

  // Single-address commands repeat their address
  c = command(CodeVerifyReply, 32'h7FFC, 32, 0);
  add_command("single address write of 8 words", c, St0, 8, 0);
  c = command(CodeRead, 32'h7FFC, 256, 4);
  add_command("single address read of 64 words", c, St0, 0, 64);

  // Packets for other targets and protocols, and short packets
  c = command(CodeReadInc, 32'h0, 8, 0);
  c.target = 8'hFD;
  add_packet("other logical address", encode(c, no_bytes), SpwCharEop, no_results, 0, 1, 0, 0);
  c = command(CodeReadInc, 32'h0, 8, 0);
  c.protocol = 8'h02;
  add_packet("other protocol", encode(c, no_bytes), SpwCharEop, no_results, 0, 1, 0, 0);
  c = command(CodeWriteReplyInc, 32'h0, 8, 0);
  c.protocol = 8'hF0;
  add_packet("message protocol identifier", encode(c, random_bytes(8)), SpwCharEep, no_results, 0,
             1, 0, 0);
  bytes = {};
  bytes.push_back(cfg.addr);
  add_packet("one byte, EOP", bytes, SpwCharEop, no_results, 0, 1, 0, 0);
  add_packet("one byte, EEP", bytes, SpwCharEep, no_results, 0, 1, 0, 0);
  bytes[0] = 8'h00;
  add_packet("other address, one byte", bytes, SpwCharEop, no_results, 0, 1, 0, 0);
  bytes = {};
  bytes.push_back(cfg.addr);
  bytes.push_back(ProtocolRmap);
  add_packet("address and protocol only", bytes, SpwCharEop, no_results, 1, 0, 0, 0);
  add_packet("empty packet", no_bytes, SpwCharEop, no_results, 0, 1, 0, 0);
  add_packet("long packet for another node", random_bytes(300), SpwCharEop, no_results, 0, 1, 0, 0);
  cfg.enable = 1'b0;
  c = command(CodeReadInc, 32'h0, 8, 0);
  add_packet("target disabled", encode(c, no_bytes), SpwCharEop, no_results, 0, 1, 0, 0);
  cfg.enable = 1'b1;

  // Other logical address and key
  cfg.addr = 8'h42;
  cfg.key = 8'h99;
  c = command(CodeWriteReplyInc, 32'h40, 8, 0);
  add_command("logical address 42 key 99", c, St0, 2, 0);
  c.target = CtrlAddrReset;
  c.tid++;
  add_packet("reset address after a change", encode(c, random_bytes(8)), SpwCharEop, no_results, 0,
             1, 0, 0);
  c = command(CodeReadInc, 32'h40, 8, 0);
  c.key = 8'h00;
  add_command("old key after a change", c, St3, 0, 0);
  run_cases();
  note("every command code, reply addresses and discarded packets");

  // Settings are read on the tick the first byte is read, which is the tick after it is
  // written while the target is idle
  for (int shift = -2; shift <= 2; shift++) begin
    c = command(CodeWriteReplyInc, 32'h80, 4, 0);
    c.target = 8'h33;
    c.key = 8'h44;
    first = tick + 20;
    case_start($sformatf("address and key change %0d ticks from the first byte", shift));
    send(encode(c, random_bytes(4)), SpwCharEop, 1, first);
    wait_tick(first + 1 + shift);
    cfg.addr = 8'h33;
    cfg.key  = 8'h44;
    if (shift <= 0) case_end({St0}, 0, 0, 1, 0);
    else case_end(no_results, 0, 1, 0, 0);
    cfg.addr = 8'h42;
    cfg.key  = 8'h99;
  end
  for (int shift = -1; shift <= 1; shift++) begin
    c = command(CodeWriteReplyInc, 32'h80, 4, 0);
    first = tick + 20;
    case_start($sformatf("key change %0d ticks from the first byte", shift));
    send(encode(c, random_bytes(4)), SpwCharEop, 1, first);
    wait_tick(first + 1 + shift);
    cfg.key = 8'h45;
    if (shift <= 0) case_end({St3}, 0, 0, 0, 0);
    else case_end({St0}, 0, 0, 1, 0);
    cfg.key = 8'h99;
  end
  for (int shift = -1; shift <= 1; shift++) begin
    c = command(CodeWriteInc, 32'h80, 4, 0);
    first = tick + 20;
    case_start($sformatf("enable cleared %0d ticks from the first byte", shift));
    send(encode(c, random_bytes(4)), SpwCharEop, 1, first);
    wait_tick(first + 1 + shift);
    cfg.enable = 1'b0;
    if (shift <= 0) case_end(no_results, 0, 1, 0, 0);
    else case_end({St0}, 0, 0, 1, 0);
    cfg.enable = 1'b1;
  end
  cfg.addr = CtrlAddrReset;
  cfg.key  = CtrlKeyReset;
  note("settings read on the first byte");

  // Back to back with the queue full: replies leave slowly, so the queue fills
  take_percent = 20;
  sent_min = 10;
  sent_max = 60;
  wait_min = 0;
  wait_max = 3;
  case_start("back to back with the queue full");
  begin
    int_q expected;
    int unsigned writes;
    int unsigned reads;
    writes = 0;
    reads  = 0;
    for (int i = 0; i < 16; i++) begin
      logic [3:0] code;
      code = codes[rnd(12)];
      c = command(code, free_addr(64), 4 * rnd_range(1, 16), 4 * rnd(4));
      send(encode(c, random_bytes(int'(c.length))));
      expected.push_back(St0);
      writes += writes_of(c);
      reads += reads_of(c);
    end
    // Commands without reply end on the tick the next packet's first byte can be read
    for (int i = 0; i < 8; i++) begin
      c = command(i[0] ? CodeWriteInc : CodeVerifyInc, free_addr(8), 8, 0);
      send(encode(c, random_bytes(8)));
      expected.push_back(St0);
      writes += 2;
    end
    case_end(expected, 0, 0, int'(writes), int'(reads));
  end
  if (queue_peak < QueueDepth)
    fail($sformatf("queue reached %0d characters, not full", queue_peak));
  set_defaults();
endtask

// Every status of the error table
task automatic test_errors();
  cmd_t c;
  byte_q bytes;
  byte_q data;
  logic [1:0] types[3] = '{2'b00, 2'b10, 2'b11};
  logic [3:0] bad_codes[5] = '{4'b0000, 4'b0001, 4'b0100, 4'b0101, 4'b0110};
  logic [3:0] good_codes[6] = '{
      CodeReadInc,
      CodeWriteReplyInc,
      CodeVerifyReplyInc,
      CodeRead,
      CodeWrite,
      CodeVerify
  };
  set_defaults();

  // Status 2: packet type or command code
  foreach (types[i]) begin
    foreach (good_codes[k]) begin
      c = command(good_codes[k], 32'h10, 8, 4);
      c.instr[7:6] = types[i];
      add_command($sformatf("packet type %02b code %04b", types[i], good_codes[k]), c, St2, 0, 0);
    end
  end
  foreach (bad_codes[k]) begin
    c = command(bad_codes[k], 32'h10, 8, 8);
    add_command($sformatf("command code %04b", bad_codes[k]), c, St2, 0, 0);
  end

  // Order of the header errors: 2 before 3 before 10
  c = command(CodeReadInc, 32'h10, 8, 0);
  c.instr[7:6] = 2'b11;
  c.key = 8'h77;
  add_command("type and key", c, St2, 0, 0);
  c = command(4'b0110, 32'h10, 8, 0);
  c.key = 8'h77;
  c.ext = 8'h01;
  add_command("code, key and extended address", c, St2, 0, 0);
  c = command(CodeWriteReplyInc, 32'h11, 260, 0);
  c.key = 8'h77;
  add_command("key, alignment and length", c, St3, 0, 0);

  // Status 3 for every kind
  foreach (good_codes[k]) begin
    c = command(good_codes[k], 32'h10, 8, 4);
    c.key = 8'h01;
    add_command($sformatf("key of code %04b", good_codes[k]), c, St3, 0, 0);
  end

  // Status 10 on the header
  c = command(CodeRmw, 32'h10, 8, 0);
  add_command("read-modify-write", c, St10, 0, 0);
  c = command(CodeRmw, 32'h10, 4, 4);
  add_command("read-modify-write with reply address", c, St10, 0, 0);
  foreach (good_codes[k]) begin
    c = command(good_codes[k], 32'h10, 8, 0);
    c.ext = 8'h01;
    add_command($sformatf("extended address, code %04b", good_codes[k]), c, St10, 0, 0);
    c = command(good_codes[k], 32'h12, 8, 0);
    add_command($sformatf("alignment, code %04b", good_codes[k]), c, St10, 0, 0);
    c = command(good_codes[k], 32'h10, 10, 0);
    add_command($sformatf("length 10, code %04b", good_codes[k]), c, St10, 0, 0);
    c = command(good_codes[k], 32'h8000, 4, 0);
    add_command($sformatf("address 8000, code %04b", good_codes[k]), c, St10, 0, 0);
  end

  // Status 4: data CRC, words written only without verify
  foreach (good_codes[k]) begin
    if (!good_codes[k][3]) continue;
    c = command(good_codes[k], 32'h20, 16, 4);
    data = random_bytes(16);
    bytes = encode(c, data);
    bytes[bytes.size()-1] ^= 8'h01;
    add_packet($sformatf("data CRC, code %04b", good_codes[k]), bytes, SpwCharEop, {St4}, 0, 0,
               good_codes[k][2] ? 0 : 4, 0);
  end

  // Status 5: early EOP, words complete before it without verify
  foreach (good_codes[k]) begin
    if (!good_codes[k][3]) continue;
    for (int cut = 0; cut <= 16; cut += (cut == 8) ? 1 : ((cut == 9) ? 7 : 4)) begin
      c = command(good_codes[k], 32'h20, 16, 0);
      bytes = encode_header(c);
      data = random_bytes(16);
      for (int i = 0; i < cut; i++) bytes.push_back(data[i]);
      add_packet($sformatf("EOP after %0d data bytes, code %04b", cut, good_codes[k]), bytes,
                 SpwCharEop, {St5}, 0, 0, good_codes[k][2] ? 0 : cut / 4, 0);
    end
  end

  // Status 6: a data character where the EOP must come
  foreach (good_codes[k]) begin
    c = command(good_codes[k], 32'h30, 12, 8);
    bytes = encode(c, random_bytes(12));
    bytes = {bytes, random_bytes(1 + rnd(5))};
    add_packet($sformatf("too much data, code %04b", good_codes[k]), bytes, SpwCharEop, {St6}, 0, 0,
               (good_codes[k][3] && !good_codes[k][2]) ? 3 : 0, 0);
  end

  // Status 7: EEP after the header CRC
  foreach (good_codes[k]) begin
    c = command(good_codes[k], 32'h40, 12, 0);
    data = random_bytes(12);
    bytes = encode(c, data);
    add_packet($sformatf("EEP after the data CRC, code %04b", good_codes[k]), bytes, SpwCharEep, {
               St7}, 0, 0, (good_codes[k][3] && !good_codes[k][2]) ? 3 : 0, 0);
    if (good_codes[k][3]) begin
      bytes = encode_header(c);
      for (int i = 0; i < 6; i++) bytes.push_back(data[i]);
      add_packet($sformatf("EEP after 6 data bytes, code %04b", good_codes[k]), bytes, SpwCharEep, {
                 St7}, 0, 0, good_codes[k][2] ? 0 : 1, 0);
      bytes = encode_header(c);
      for (int i = 0; i < 12; i++) bytes.push_back(data[i]);
      add_packet($sformatf("EEP in place of the data CRC, code %04b", good_codes[k]), bytes,
                 SpwCharEep, {St7}, 0, 0, good_codes[k][2] ? 0 : 3, 0);
    end
  end

  // An error found first decides, whatever ends the packet
  c = command(CodeWriteReplyInc, 32'h50, 8, 0);
  bytes = encode(c, random_bytes(8));
  bytes[bytes.size()-1] ^= 8'h80;
  bytes = {bytes, random_bytes(3)};
  add_packet("data CRC then more data and EEP", bytes, SpwCharEep, {St4}, 0, 0, 2, 0);
  c = command(CodeReadInc, 32'h50, 8, 4);
  bytes = {encode(c, no_bytes), 8'h00};
  add_packet("read with data then EEP", bytes, SpwCharEep, {St6}, 0, 0, 0, 0);
  c = command(CodeVerifyReplyInc, 32'h10, 300, 0);
  add_packet("header error then a long packet", {encode_header(c), random_bytes(300)}, SpwCharEop, {
             St10}, 0, 0, 0, 0);

  // Header CRC errors: discarded without reply, the rest of the packet read silently
  foreach (good_codes[k]) begin
    c = command(good_codes[k], 32'h60, 8, 4);
    bytes = encode(c, random_bytes(8));
    bytes[header_length(c)-1] ^= 8'h20;
    add_packet($sformatf("header CRC, code %04b", good_codes[k]), bytes, SpwCharEop, no_results, 1,
               0, 0, 0);
  end
  c = command(CodeWriteReplyInc, 32'h60, 8, 4);
  bytes = encode(c, random_bytes(8));
  bytes[5] ^= 8'h01;
  add_packet("header byte changed", bytes, SpwCharEep, no_results, 1, 0, 0, 0);
  run_cases();
endtask

// A command cut at every header byte and after its header CRC
task automatic test_cuts();
  cmd_t c;
  byte_q full;
  byte_q bytes;
  logic [3:0] codes[4] = '{CodeWriteReplyInc, CodeReadInc, CodeVerifyInc, CodeRead};
  int unsigned reply_lengths[4] = '{12, 0, 4, 8};
  spw_kind_e endings[2] = '{SpwCharEop, SpwCharEep};
  set_defaults();
  foreach (codes[k]) begin
    c = command(codes[k], 32'h100, 8, reply_lengths[k]);
    full = encode(c, random_bytes(8));
    foreach (endings[e]) begin
      for (int n = 0; n <= int'(header_length(c)); n++) begin
        string name;
        int_q results;
        int headers;
        int discards;
        bytes = {};
        for (int i = 0; i < n; i++) bytes.push_back(full[i]);
        name = $sformatf(
            "code %04b cut by %s after %0d bytes",
            codes[k],
            (endings[e] == SpwCharEop) ? "EOP" : "EEP",
            n
        );
        headers = 0;
        discards = 0;
        results = {};
        if (n < 2) discards = 1;
        else if (n < int'(header_length(c))) headers = 1;
        else if (endings[e] == SpwCharEep) results = {St7};
        else if (codes[k][3]) results = {St5};
        else results = {St0};
        add_packet(name, bytes, endings[e], results, headers, discards, 0,
                   (results.size() != 0 && results[0] == St0) ? 2 : 0);
      end
    end
  end
  run_cases();
  note("cuts at every header byte");

  // A cut header followed at once by a good command
  c = command(CodeReadInc, 32'h100, 8, 4);
  bytes = encode(c, no_bytes);
  case_start("cut header then a command");
  repeat (bytes.size() - 10) void'(bytes.pop_back());
  send(bytes, SpwCharEep);
  c.tid++;
  send(encode(c, no_bytes));
  case_end({St0}, 1, 0, 0, 2);
endtask

// Lengths, addresses and the extended address at their limits
task automatic test_limits();
  cmd_t c;
  logic [3:0] codes[6] = '{
      CodeReadInc,
      CodeWriteReplyInc,
      CodeVerifyReplyInc,
      CodeRead,
      CodeWriteReply,
      CodeVerifyReply
  };
  int unsigned good_lengths[5] = '{4, 8, 252, 256, 128};
  int unsigned bad_lengths[8] = '{0, 260, 1, 2, 3, 6, 258, 255};
  logic [31:0] good_inc[4] = '{32'h0, 32'h7F00, 32'h7FFC, 32'h7EFC};
  logic [7:0] exts[4] = '{8'h01, 8'h80, 8'hFF, 8'h10};
  set_defaults();
  foreach (codes[k]) begin
    foreach (good_lengths[i]) begin
      c = command(codes[k], codes[k][0] ? 32'h7FFC - 32'(good_lengths[i]) + 4 : 32'h7FFC,
                  good_lengths[i], 4);
      add_command($sformatf("code %04b length %0d to the last word", codes[k], good_lengths[i]), c,
                  St0, writes_of(c), reads_of(c));
    end
    foreach (bad_lengths[i]) begin
      c = command(codes[k], 32'h0, bad_lengths[i], 0);
      add_command($sformatf("code %04b length %0d", codes[k], bad_lengths[i]), c, St10, 0, 0);
    end
    c = command(codes[k], 32'h0, 4, 0);
    c.length = 24'h010004;
    add_command($sformatf("code %04b length 10004", codes[k]), c, St10, 0, 0);
    c.length = 24'hFFFFFC;
    add_command($sformatf("code %04b length FFFFFC", codes[k]), c, St10, 0, 0);
    foreach (exts[i]) begin
      c = command(codes[k], 32'h0, 4, 0);
      c.ext = exts[i];
      add_command($sformatf("code %04b extended address %02h", codes[k], exts[i]), c, St10, 0, 0);
    end
    for (int a = 1; a < 4; a++) begin
      c = command(codes[k], 32'h100 + 32'(a), 4, 0);
      add_command($sformatf("code %04b address %0d off the word", codes[k], a), c, St10, 0, 0);
    end
  end

  // Address range: an incrementing command by its last word, a single one by its address
  foreach (good_inc[i]) begin
    c = command(
        CodeReadInc,
        good_inc[i],
        32'h7FFC - good_inc[i] + 4 > 256 ? 256 : 32'h7FFC - good_inc[i] + 4,
        0
    );
    add_command($sformatf("incrementing read ending at or below 7FFC from %04h", good_inc[i]), c,
                St0, 0, word_count(c));
  end
  c = command(CodeReadInc, 32'h7FFC, 8, 0);
  add_command("incrementing read past 7FFC by a word", c, St10, 0, 0);
  c = command(CodeVerifyReplyInc, 32'h7F04, 256, 0);
  add_command("verified write of 256 bytes past 7FFC", c, St10, 0, 0);
  c = command(CodeWriteReplyInc, 32'h7F04, 256, 0);
  add_command("write of 256 bytes past 7FFC", c, St10, 0, 0);
  c = command(CodeWriteReply, 32'h7FFC, 256, 0);
  add_command("single write of 64 words at 7FFC", c, St0, 64, 0);
  c = command(CodeVerifyReplyInc, 32'h7F00, 256, 0);
  add_command("verified write of 256 bytes to 7FFC", c, St0, 64, 0);
  foreach (codes[k]) begin
    logic [31:0] bad[5] = '{32'h8000, 32'h1_0000, 32'h8000_0000, 32'hFFFF_FFFC, 32'h0001_7FFC};
    foreach (bad[i]) begin
      c = command(codes[k], bad[i], 8, 0);
      add_command($sformatf("code %04b address %08h", codes[k], bad[i]), c, St10, 0, 0);
    end
  end
  run_cases();
endtask

// A refused word in the middle, first and last of writes and reads
task automatic test_refused();
  cmd_t c;
  byte_q bytes;
  logic [3:0] codes[6] = '{
      CodeWriteReplyInc,
      CodeWriteInc,
      CodeVerifyReplyInc,
      CodeVerifyInc,
      CodeReadInc,
      CodeRead
  };
  int unsigned positions[3] = '{0, 2, 3};
  set_defaults();
  for (int waits = 0; waits <= 3; waits += 3) begin
    wait_min = waits;
    wait_max = waits;
    foreach (codes[k]) begin
      foreach (positions[p]) begin
        logic [31:0] base;
        logic [15:0] bad;
        int unsigned words_before;
        base = 32'h1000 + 32'(64 * p);
        c = command(codes[k], base, 16, 4);
        bad = 16'(c.instr[2] ? base + 32'(4 * positions[p]) : base);
        words_before = c.instr[2] ? positions[p] : 0;
        refuse_write.delete();
        refuse_read.delete();
        if (codes[k][3]) refuse_write[bad] = 1'b1;
        else refuse_read[bad] = 1'b1;
        add_command(
            $sformatf("code %04b word %0d refused, %0d wait states", codes[k], positions[p], waits),
            c, St10, codes[k][3] ? int'(words_before) : 0, codes[k][3] ? 0 : int'(words_before));
      end
    end
  end

  // A refused word decides over a later data CRC error and an EEP
  refuse_write.delete();
  refuse_write[16'h2004] = 1'b1;
  c = command(CodeWriteReplyInc, 32'h2000, 12, 0);
  bytes = encode(c, random_bytes(12));
  bytes[bytes.size()-1] ^= 8'h10;
  add_packet("refused word then data CRC", bytes, SpwCharEop, {St10}, 0, 0, 1, 0);
  c = command(CodeWriteReplyInc, 32'h2000, 12, 0);
  bytes = encode(c, random_bytes(12));
  add_packet("refused word then EEP", bytes, SpwCharEep, {St10}, 0, 0, 1, 0);

  // Reads refuse nothing that a write refuses
  c = command(CodeReadInc, 32'h2000, 12, 0);
  add_command("read over a word refused for writes", c, St0, 0, 3);
  run_cases();
  refuse_write.delete();
  set_defaults();
endtask

// Wait states, pacing, gaps between characters, slow confirmation and drops
task automatic test_timing();
  cmd_t c;
  logic [3:0] codes[8] = '{
      CodeReadInc,
      CodeWriteReplyInc,
      CodeVerifyReplyInc,
      CodeRead,
      CodeWriteInc,
      CodeVerifyInc,
      CodeWriteReply,
      CodeVerifyReply
  };
  int unsigned gaps[4] = '{1, 2, 5, 11};
  set_defaults();

  // Wait states of the register block
  for (int waits = 0; waits <= 5; waits++) begin
    wait_min = waits;
    wait_max = waits;
    foreach (codes[k]) begin
      c = command(codes[k], free_addr(16), 16, 4);
      add_command($sformatf("code %04b with %0d wait states", codes[k], waits), c, St0, writes_of(c
                  ), reads_of(c));
    end
  end
  wait_min = 0;
  wait_max = 7;
  foreach (codes[k]) begin
    c = command(codes[k], free_addr(64), 64, 0);
    add_command($sformatf("code %04b with 0 to 7 wait states", codes[k]), c, St0, writes_of(c),
                reads_of(c));
  end
  wait_max = 0;

  // Characters arriving apart
  foreach (gaps[g]) begin
    foreach (codes[k]) begin
      c = command(codes[k], free_addr(12), 12, 0);
      add_command($sformatf("code %04b with a character every %0d ticks", codes[k], gaps[g]), c,
                  St0, writes_of(c), reads_of(c), gaps[g]);
    end
  end

  // Reply pace and confirmation delay
  for (int pace = 10; pace <= 100; pace += 45) begin
    take_percent = pace;
    sent_min = 1;
    sent_max = 200;
    foreach (codes[k]) begin
      c = command(codes[k], free_addr(20), 20, 8);
      add_command($sformatf("code %04b, reply taken at %0d percent", codes[k], pace), c, St0,
                  writes_of(c), reads_of(c));
    end
  end
  take_percent = 100;
  sent_min = 1;
  sent_max = 1;

  // Replies dropped before their first character, inside, on the EOP and before they count
  expect_replies = 1;
  for (int after = 0; after < 6; after++) begin
    drop_mode = DropAfterShown;
    drop_after = after * 3;
    take_percent = 50;
    foreach (codes[k]) begin
      if (!codes[k][1] && codes[k][3]) continue;
      c = command(codes[k], free_addr(8), 8, 4);
      add_command($sformatf("code %04b, reply dropped %0d ticks after shown", codes[k], drop_after),
                  c, St0, writes_of(c), reads_of(c));
    end
  end
  expect_dropped = 1;
  drop_mode = DropOnShown;
  foreach (codes[k]) begin
    if (!codes[k][1] && codes[k][3]) continue;
    c = command(codes[k], free_addr(8), 8, 4 * (k % 4));
    add_command($sformatf("code %04b, reply dropped on its first shown tick", codes[k]), c, St0,
                writes_of(c), reads_of(c));
  end
  for (int after = 0; after < 4; after++) begin
    drop_mode = DropAfterEop;
    drop_after = after;
    sent_min = 10;
    sent_max = 10;
    c = command(CodeReadInc, free_addr(8), 8, 0);
    add_command($sformatf("reply dropped %0d ticks after its EOP is taken", after), c, St0, 0, 2);
  end
  expect_replies = -1;
  expect_dropped = -1;
  run_cases();
  set_defaults();

  // Commands waiting while a reply is out, and errors in a row
  sent_min = 30;
  sent_max = 30;
  case_start("commands queued behind a slow reply");
  begin
    int_q expected;
    for (int i = 0; i < 6; i++) begin
      c = command(codes[i], free_addr(8), 8, 0);
      if (i == 3) c.key = 8'h12;
      send(encode(c, random_bytes(8)));
      expected.push_back((i == 3) ? St3 : St0);
    end
    case_end(expected);
  end
  set_defaults();
endtask

// Seeded random traffic
task automatic test_random();
  cmd_t c;
  byte_q bytes;
  byte_q data;
  int unsigned batches;
  logic [3:0] codes[16];
  for (int i = 0; i < 16; i++) codes[i] = 4'(i);
  batches = 1500;
  void'($value$plusargs("BATCHES=%d", batches));
  set_defaults();
  for (int unsigned b = 0; b < batches; b++) begin
    int unsigned count;
    wait_min = rnd(3);
    wait_max = wait_min + rnd(4);
    take_percent = 10 + rnd(91);
    sent_min = 1 + rnd(5);
    sent_max = sent_min + rnd(60);
    drop_percent = rnd(3) == 0 ? 30 : 0;
    refuse_write.delete();
    refuse_read.delete();
    repeat (rnd(
        4
    )) begin
      logic [15:0] bad;
      bad = 16'(4 * rnd(64));
      if (rnd(2) == 0) refuse_write[bad] = 1'b1;
      else refuse_read[bad] = 1'b1;
    end
    if (rnd(8) == 0) begin
      cfg.addr = (rnd(2) == 0) ? CtrlAddrReset : 8'(rnd(256));
      cfg.key  = 8'(rnd(256));
    end
    cfg.enable = rnd(20) != 0;
    case_start($sformatf("random batch %0d", b));
    count = 1 + rnd(6);
    for (int unsigned p = 0; p < count; p++) begin
      int unsigned length;
      int unsigned kind;
      int unsigned index;
      spw_kind_e   ending;
      length = (rnd(4) == 0) ? 4 * rnd_range(1, 64) : 4 * rnd_range(1, 6);
      c = command(
          (rnd(
              3
          ) == 0) ? codes[rnd(
              16
          )] : ((rnd(
              2
          ) == 0) ? 4'b0011 : 4'(8 + rnd(
              8
          ))),
          32'(4 * rnd(
              80
          )),
          length,
          4 * rnd(
              4)
      );
      if (rnd(10) == 0) c.instr[7:6] = 2'(rnd(4));
      if (rnd(12) == 0) c.key ^= 8'(1 << rnd(8));
      if (rnd(15) == 0) c.ext = 8'(rnd(256));
      if (rnd(15) == 0) c.addr = 32'(rnd(32'h9000));
      if (rnd(15) == 0) c.length = 24'(rnd(300));
      if (rnd(20) == 0) c.target ^= 8'(1 << rnd(8));
      if (rnd(20) == 0) c.protocol = 8'(rnd(256));
      data   = random_bytes(int'(c.length) > 300 ? 300 : int'(c.length));
      bytes  = encode(c, data);
      ending = SpwCharEop;
      kind   = rnd(20);
      index  = rnd(bytes.size());
      if (kind == 0) repeat (bytes.size() - index - 1) void'(bytes.pop_back());
      else if (kind == 1) bytes[index] ^= 8'(1 << rnd(8));
      else if (kind == 2) bytes = {bytes, random_bytes(1 + rnd(4))};
      if (rnd(15) == 0) ending = SpwCharEep;
      if (kind == 3) bytes = {};
      send(bytes, ending, (rnd(4) == 0) ? 1 + rnd(6) : 1);
    end
    // Now and then reset the target in mid-traffic, then check it from reset on
    if (rnd(25) == 0) begin
      ticks(rnd(400));
      reset_target();
      resets_in_traffic++;
    end
    case_end(no_results, 0, 0, -1, -1, 1'b0);
  end
  cfg.enable = 1'b1;
  cfg.addr = CtrlAddrReset;
  cfg.key = CtrlKeyReset;
  set_defaults();
  note($sformatf("%0d resets in traffic", resets_in_traffic));
  if (resets_in_traffic == 0) fail("no reset in traffic");
endtask
