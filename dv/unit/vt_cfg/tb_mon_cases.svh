// Directed cases of the rate monitor's registers, windows and mask proposals

// Latency of a proposal on an idle bus: handshake on h, staging word changed on h + 7,
// next handshake on h + 6
localparam int unsigned PropLatencyTicks = 7;
localparam int unsigned PropPeriodTicks = 6;
localparam int unsigned MonWaitStates = 5;

code_t expect_img[3][ImgWords];

// Bus traffic to one watched staging word
bit watch_on = 0;
img_addr_t watch_word;
logic [31:0] watch_apb_value;
int watch_prop_writes;
int watch_apb_writes;
longint watch_prop_read_tick, watch_prop_write_tick, watch_apb_tick;
int staging_writes;

always @(negedge clk) begin
  if (rst_n && cfg.wr && cfg.img == ImgStaging) staging_writes++;
  if (rst_n && watch_on && cfg.img == ImgStaging && cfg.addr == watch_word) begin
    if (cfg.rd) watch_prop_read_tick = tick;
    if (cfg.wr && cfg.wdata == code_t'(watch_apb_value)) begin
      watch_apb_writes++;
      watch_apb_tick = tick;
    end else if (cfg.wr) begin
      watch_prop_writes++;
      watch_prop_write_tick = tick;
    end
  end
end

task automatic start_watch(img_addr_t word, logic [31:0] apb_value);
  watch_word = word;
  watch_apb_value = apb_value;
  watch_prop_writes = 0;
  watch_apb_writes = 0;
  watch_prop_read_tick = -1;
  watch_prop_write_tick = -1;
  watch_apb_tick = -1;
  watch_on = 1;
endtask

function automatic img_addr_t mask_word(int unsigned channel);
  return ImgMaskBase + img_addr_t'(channel / 32);
endfunction

function automatic logic [31:0] mask_bit(int unsigned channel);
  return 32'd1 << (channel % 32);
endfunction

function automatic string relative(longint ticks);
  return $sformatf("%s%0d", ticks < 0 ? "-" : "+", ticks < 0 ? -ticks : ticks);
endfunction

task automatic take_images();
  for (int i = 0; i < 3; i++) begin
    for (int a = 0; a < ImgWords; a++) expect_img[i][a] = image[i][a];
  end
endtask

function automatic void expect_bit(int unsigned channel);
  img_addr_t word = mask_word(channel);
  logic [31:0] data = expect_img[ImgStaging][word][31:0] | mask_bit(channel);
  expect_img[ImgStaging][word] = stored(word, code_t'(data));
endfunction

task automatic compare_images(string what);
  int differ = 0;
  for (int i = 0; i < 3; i++) begin
    for (int a = 0; a < ImgWords; a++) begin
      if (image[i][a] != expect_img[i][a]) begin
        differ++;
        if (differ <= 4) begin
          check(0, $sformatf("%s: image %0d word 0x%03h is 0x%010h, expected 0x%010h", what, i, a,
                             image[i][a], expect_img[i][a]));
        end
      end
    end
  end
endtask

// Offer one proposal and return its handshake tick
task automatic propose(int unsigned channel, output longint handshake);
  longint previous = prop_handshakes;
  int n = 0;
  @(posedge clk);
  #1;
  prop_channel = ChannelWidth'(channel);
  prop_offer   = 1'b1;
  @(negedge clk);
  #1;
  while (prop_handshakes == previous) begin
    n++;
    if (n > 400) $fatal(1, "proposal of channel %0d never taken", channel);
    @(negedge clk);
    #1;
  end
  handshake = prop_last_handshake;
  @(posedge clk);
  #1;
  prop_offer = 1'b0;
endtask

// Local monitor registers
task automatic case_monitor_registers();
  logic [31:0] data;
  bit err;
  logic [31:0] value;
  logic [15:0] holes[8] = '{16'h0108, 16'h010C, 16'h017C, 16'h01FC, 16'h0200, 16'h3FFC, 16'h8000,
                            16'hFFFC};
  $display("[%0d] monitor registers", tick);
  do_reset();
  idle(2);
  expect_reg("VT_REG_MON_CTRL", '1, 0);
  for (int c = 0; c < NumInClasses; c++) begin
    rd(16'(hdr("VT_REG_MON_THRESHOLD") + 4 * c), data);
    check(data == 0, $sformatf("MON_THRESHOLD %0d reset value 0x%08h", c, data));
  end
  check(!mon_detect_enable && mon_threshold == '0, "monitor outputs after reset");
  rd(16'(hdr("VT_REG_MON_PROPOSALS")), data);
  check(data == 32'h5000_0000 + 32'(setup_tick), "MON_PROPOSALS holds the setup tick's count");

  wr(16'(hdr("VT_REG_MON_CTRL")), 32'hFFFF_FFFF);
  check(mon_detect_enable, "detector enable on the tick after the access");
  expect_reg("VT_REG_MON_CTRL", '1, hdr("VT_MON_DETECT_ENABLE"));
  apb(1, 16'(hdr("VT_REG_MON_CTRL")), 32'h0, data, err, 4'hE);
  check(err && mon_detect_enable, "partial strobe on MON_CTRL");
  wr(16'(hdr("VT_REG_MON_CTRL")), 32'h0000_0002);
  check(!mon_detect_enable, "detector disabled");

  check(hdr("VT_MON_THRESHOLD_WORD(VT_CLASS_EXT)") == hdr("VT_REG_MON_THRESHOLD") + 4 * hdr(
        "VT_CLASS_EXT"), "header threshold word of a class");
  for (int c = 0; c < NumInClasses; c++) begin
    value = 32'h0101_0101 * (c + 1) ^ 32'h8000_0000;
    wr(16'(hdr("VT_REG_MON_THRESHOLD") + 4 * c), value);
  end
  for (int c = 0; c < NumInClasses; c++) begin
    value = 32'h0101_0101 * (c + 1) ^ 32'h8000_0000;
    rd(16'(hdr("VT_REG_MON_THRESHOLD") + 4 * c), data);
    check(data == value && mon_threshold[c] == value, $sformatf(
          "MON_THRESHOLD %0d reads 0x%08h, output 0x%08h", c, data, mon_threshold[c]));
  end

  wr(16'(hdr("VT_REG_MON_PROPOSALS")), 32'h1, 1);
  foreach (holes[i]) begin
    rd(holes[i], data, 1);
    check(waits == 0, $sformatf("unmapped 0x%04h answered with wait states", holes[i]));
  end
  wr(16'h010C, 32'h1, 1);
endtask

// Reads through the monitor's read port
task automatic case_monitor_windows();
  bit probe_prev[12] = '{0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1};
  int unsigned probe_word[12] = '{
      0,
      NumLines - 1,
      NumLines,
      NumLines + 16,
      NumLines + 31,
      NumLines + 32,
      2047,
      0,
      ExtBase,
      NumLines + 31,
      NumLines + 32,
      2047
  };
  logic [31:0] data;
  logic [11:0] port_addr;
  longint previous;
  $display("[%0d] monitor windows", tick);
  do_reset();
  idle(2);
  check(hdr("VT_MON_SELECT_WORD(VT_MON_LAST, 0u)") == hdr("VT_MON_LAST") + 4 * NumLines,
        "header selection word");
  check(hdr("VT_MON_ACCEPT_WORD(VT_MON_PREV, 15u)") == hdr("VT_MON_PREV") + 4 * (NumLines + 31),
        "header accept word");
  check(hdr("VT_MON_CHANNEL_WORD(VT_MON_PREV, VT_EXT_BASE)") == hdr("VT_MON_PREV") + 4 * ExtBase,
        "header channel word");
  check(hdr("VT_NUM_LINES") == NumLines && hdr("VT_MON_WINDOW_WORDS") == 2048, "header sizes");
  foreach (probe_word[i]) begin
    port_addr = {probe_prev[i], 11'(probe_word[i])};
    previous = mon_requests;
    rd(16'(hdr(probe_prev[i] ? "VT_MON_PREV" : "VT_MON_LAST") + 4 * probe_word[i]), data);
    check(data == mon_word(port_addr), $sformatf(
          "window %0d word %0d reads 0x%08h, expected 0x%08h",
          probe_prev[i],
          probe_word[i],
          data,
          mon_word(port_addr)
          ));
    check(waits == MonWaitStates, $sformatf("monitor read with %0d wait states", waits));
    check(mon_requests == previous + 1 && mon_last_addr == port_addr && mon_last_request ==
          access_tick, "one read request on the access tick");
  end
  $display("  monitor window read: %0d wait states", waits);

  // Ignore the byte offset and answer a local read right behind a window read
  rd(16'(hdr("VT_MON_LAST") + 4 * 5 + 2), data);
  check(data == mon_word(12'd5), "byte offset inside a window word");
  expect_reg("VT_REG_ID", '1, hdr("VT_ID_VALUE"));
  rd(16'(hdr("VT_MON_PREV") + 4 * 3), data);
  rd(staging_addr(ImgRoCtrl), data);
  check(data == DefaultRoCtrl && waits == 4, "image read right behind a monitor read");

  // Refuse writes without a request or a wait state
  previous = mon_requests;
  wr(16'(hdr("VT_MON_LAST") + 4), 32'h1234_5678, 1);
  check(waits == 0, "refused window write answered with wait states");
  wr(16'(hdr("VT_MON_PREV") + 16'h1FFC), 32'h0, 1);
  check(waits == 0 && mon_requests == previous, "window write reached the monitor");
endtask

// One proposal sets exactly its bit
task automatic case_proposal_single();
  int unsigned channels[6] = '{0, 31, 32, AcdLoBase + 5, ExtBase, NumLines - 1};
  longint handshake, changed;
  img_addr_t word;
  logic [31:0] data;
  $display("[%0d] single proposals", tick);
  do_reset();
  idle(4);
  foreach (channels[i]) begin
    take_images();
    expect_bit(channels[i]);
    word = mask_word(channels[i]);
    propose(channels[i], handshake);
    changed = -1;
    for (int n = 0; n < 30 && changed < 0; n++) begin
      @(negedge clk);
      if (image[ImgStaging][word] == expect_img[ImgStaging][word]) changed = tick;
    end
    if (i == 0) $display("  proposal in staging on h + %0d", changed - handshake);
    check(changed - handshake == PropLatencyTicks, $sformatf(
          "channel %0d: staging word changed on h + %0d", channels[i], changed - handshake));
    idle(4);
    compare_images($sformatf("proposal of channel %0d", channels[i]));
  end
  take_images();
  propose(channels[1], handshake);
  idle(12);
  compare_images("repeated proposal");
  rd(staging_addr(mask_word(NumLines - 1)), data);
  check(data[(NumLines-1)%32], "proposal read back through the staging window");
endtask

// Back-to-back proposals, two of them into one word and one repeated
task automatic case_proposal_burst();
  int unsigned channels[10] = '{3, 4, 35, 3, NumLines - 1, 64, 65, 66, 10, ExtBase + 7};
  longint first, last;
  $display("[%0d] back-to-back proposals", tick);
  do_reset();
  idle(4);
  take_images();
  staging_writes = 0;
  @(posedge clk);
  #1;
  prop_channel = ChannelWidth'(channels[0]);
  prop_offer = 1'b1;
  first = -1;
  foreach (channels[i]) begin
    longint previous = prop_handshakes;
    expect_bit(channels[i]);
    while (prop_handshakes == previous) begin
      @(negedge clk);
      #1;
    end
    if (first < 0) first = prop_last_handshake;
    last = prop_last_handshake;
    @(posedge clk);
    #1;
    if (i + 1 < $size(channels)) prop_channel = ChannelWidth'(channels[i+1]);
  end
  prop_offer = 1'b0;
  idle(12);
  $display("  %0d proposals taken every %0d ticks", $size(channels), (last - first) / ($size(
           channels) - 1));
  check(last - first == PropPeriodTicks * ($size(channels) - 1), "proposal period");
  check(staging_writes == $size(channels), $sformatf(
        "%0d staging writes for %0d proposals", staging_writes, $size(channels)));
  compare_images("back-to-back proposals");
endtask

// A proposal taken while staging is locked waits for the switch
task automatic case_proposal_locked();
  longint handshake, now, held_count;
  int unsigned first_channel = AcdHiBase + 2;
  int unsigned second_channel = 33;
  code_t applied[ImgWords];
  $display("[%0d] proposals against the staging lock", tick);
  do_reset();
  write_staging(6);
  arm_and_wait();
  take_images();
  prop_obey_lock = 0;
  propose(first_channel, handshake);
  idle(30);
  compare_images("proposal while armed");
  prop_channel = ChannelWidth'(second_channel);
  prop_offer   = 1'b1;
  held_count   = prop_handshakes;
  idle(20);
  check(prop_handshakes == held_count, "second proposal taken while the first one is held");
  prop_offer = 1'b0;
  for (int a = 0; a < ImgWords; a++) applied[a] = image[ImgStaging][a];
  sync_tick(now);
  set_window(now, now + 200);
  commit_key();
  idle(100);
  check(cfg_status[2] && cfg_status[7], "commit pending and staging locked");
  compare_images("proposal while a commit is pending");
  wait_status(32'h4, 32'h0, 400, "switch");
  idle(12);
  for (int a = 0; a < ImgWords; a++) begin
    expect_img[ImgLastGood][a] = expect_img[ImgActive][a];
    expect_img[ImgActive][a]   = applied[a];
  end
  expect_bit(first_channel);
  compare_images("held proposal after the switch");
  prop_obey_lock = 1;
  propose(second_channel, handshake);
  expect_bit(second_channel);
  idle(12);
  compare_images("proposal after the switch");
endtask

// A proposal near the arm's command tick never changes the armed image
task automatic case_proposal_arm_race();
  longint now, command_tick, handshake;
  code_t armed[ImgWords];
  logic [31:0] crc, data, expected_crc;
  int unsigned channel;
  $display("[%0d] proposals around the arm's command tick", tick);
  for (int offset = -8; offset <= 2; offset++) begin
    do_reset();
    idle(2);
    channel = 40 + 9 * (offset + 8);
    take_images();
    expect_bit(channel);
    expected_crc = staging_crc();
    wr(16'(hdr("VT_REG_CFG_CRC")), expected_crc);
    start_watch(mask_word(channel), 32'hFFFF_FFFF);
    prop_obey_lock = 0;
    sync_tick(now);
    command_tick = now + 13;
    fork
      begin
        idle(10);
        command(hdr("VT_CMD_ARM"));
      end
      begin
        idle(12 + offset);
        propose(channel, handshake);
      end
      begin
        wait (tick == command_tick + 1);
        @(negedge clk);
        for (int a = 0; a < ImgWords; a++) armed[a] = image[ImgStaging][a];
      end
    join
    check(done_tick + 1 == command_tick && handshake == command_tick + offset,
          "proposal placed against the command tick");
    wait_status(32'h2, 32'h0, 2000, "arm walk");
    crc = '1;
    for (int a = 0; a < ImgWords; a++) begin
      if (img_is_defined(img_addr_t'(a))) begin
        if (img_is_ecc(img_addr_t'(a))) void'(tb_decode(armed[a], data));
        else data = armed[a][31:0];
        crc = crc_bytes(crc, data);
      end
    end
    expect_reg("VT_REG_CFG_LAST_CRC", '1, ~crc);
    check(cfg_status[0] == (~crc == expected_crc), "arm result against the CRC of the armed image");
    $display("  handshake on the command tick %0s: %0s", relative(offset), cfg_status[0] ?
             "held until the disarm" : "applied before the lock");
    if (cfg_status[0]) command(hdr("VT_CMD_DISARM"));
    idle(20);
    watch_on = 0;
    check(!cfg_status[7], "unlocked");
    check(watch_prop_writes == 1, $sformatf(
          "offset %0d: %0d proposal writes", offset, watch_prop_writes));
    compare_images($sformatf("proposal on command tick %0d", offset));
  end
endtask

// A proposal racing an APB write to the same staging word
task automatic case_proposal_apb_race();
  int unsigned channel = 70;
  img_addr_t word = mask_word(70);
  logic [31:0] value = 32'h00F0_0F00;
  longint now, handshake;
  int apb_waits;
  $display("[%0d] proposals against APB writes to the same word", tick);
  check(!value[channel%32], "APB value leaves the proposed bit clear");
  for (int offset = -4; offset <= 8; offset++) begin
    do_reset();
    idle(2);
    take_images();
    start_watch(word, value);
    sync_tick(now);
    fork
      begin
        idle(10);
        propose(channel, handshake);
      end
      begin
        idle(10 + offset);
        wr(staging_addr(word), value);
        apb_waits = waits;
      end
    join
    idle(12);
    watch_on = 0;
    check(apb_waits == 1, "staging write delayed by a proposal");
    check(watch_prop_writes == 1 && watch_apb_writes == 1, "one write of each");
    expect_img[ImgStaging][word] = stored(word, code_t'(value));
    if (watch_apb_tick < watch_prop_write_tick) expect_bit(channel);
    if (watch_apb_tick > watch_prop_read_tick && watch_apb_tick < watch_prop_write_tick) begin
      check(image[ImgStaging][word][31:0] == (value | mask_bit(channel)), $sformatf(
            "offset %0d: APB write inside the read-modify-write lost", offset));
    end
    $display("  bus ticks after the handshake: APB write %0s, proposal read %0s, write %0s",
             relative(watch_apb_tick - handshake), relative(watch_prop_read_tick - handshake),
             relative(watch_prop_write_tick - handshake));
    compare_images($sformatf("APB race at offset %0d", offset));
  end
endtask
