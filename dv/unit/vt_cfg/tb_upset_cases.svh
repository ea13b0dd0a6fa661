// Directed cases of the copy store: upset flags, upset copies and injection masks

localparam int unsigned StuckTicks = 5000;

function automatic int unsigned flag_index(int unsigned unit, int unsigned img);
  return NumImages * unit + img;
endfunction

// Value of CFG_UPSET_FLAGS for a set of gathered flags: unit u in bits 4u + image up to the
// readout, the calorimeter sum in bits 29 + image and the master in bit 28
function automatic logic [31:0] flags_register(upset_flags_t flags);
  logic [31:0] word = '0;
  for (int unsigned unit = 0; unit < NumUpsetUnits; unit++) begin
    for (int unsigned img = 0; img < NumImages; img++) begin
      word[unit == UpsetCal ? 29 + img : 4 * unit + img] = flags[flag_index(unit, img)];
    end
  end
  word[28] = flags[NumUpsetFlags-1];
  return word;
endfunction

// Drive the unit flags for the next tick
task automatic next_upsets(unit_upsets_t flags);
  upsets = flags;
  @(posedge clk);
  #1;
endtask

// One rise, a stuck flag among pulses, and two rises on one tick
task automatic case_upset_flags();
  longint now;
  int unsigned flag, count_before, rises;
  unit_upsets_t stuck, pattern, previous;
  logic [31:0] data;
  $display("[%0d] upset flags and count", tick);
  check(hdr("VT_UPSET_FLAG(VT_UPSET_ACD, 1u)") == flags_register(upset_flags_t'(1) << 7) &&
        hdr("VT_UPSET_CFG") == flags_register(upset_flags_t'(1) << 24) &&
        hdr("VT_UPSET_FLAG(VT_UPSET_CAL, 2u)") == flags_register(upset_flags_t'(1) << 23) &&
        hdr("VT_UPSET_FLAGS_MASK") == flags_register('1) && hdr("VT_NUM_UPSET_UNITS") == 8 &&
        hdr("VT_IRQ_UPSET") == 32'h400 && hdr("VT_REG_CFG_UPSETS") == 32'h03C &&
        hdr("VT_REG_CFG_UPSET_FLAGS") == 32'h00C && hdr("VT_INJ_COPIES_SHIFT") == 16,
        "header upset flags, count and copy mask");
  do_reset();
  idle(4);
  flag = flag_index(UpsetPu, ImgActive);

  // Raise one unit flag on d + 1 and follow it to the interrupt status
  sync_tick(now);
  upsets[UpsetPu][ImgActive] = 1'b1;
  @(posedge clk);
  #1;
  upsets = '0;
  check(upset_flags == upset_flags_t'(1) << flag && upset_count == 0 && !cfg_irq[IrqUpset],
        "gathered flag alone on d + 2");
  @(posedge clk);
  #1;
  check(upset_flags == '0 && upset_count == 1 && cfg_irq[IrqUpset] && !irq_status() [IrqUpset],
        "count and interrupt source on d + 3");
  @(posedge clk);
  #1;
  check(irq_status() [IrqUpset] && !cfg_irq[IrqUpset], "IRQ_STATUS[10] set on d + 4");
  check(tick == now + 3, "flag timing steps");
  expect_reg("VT_REG_CFG_UPSETS", '1, 1);
  expect_reg("VT_REG_CFG_UPSET_FLAGS", '1, 0);
  clear_irq();

  // Hold one flag high among pulses on the other units and images
  $display("[%0d] stuck flag held for %0d ticks", tick, StuckTicks);
  stuck = '0;
  stuck[UpsetAcd][ImgActive] = 1'b1;
  count_before = upset_count;
  rises = 0;
  previous = '0;
  for (int n = 0; n < StuckTicks; n++) begin
    pattern = stuck;
    if (n % 7 == 3) pattern[(n / 7) % NumUpsetUnits][(n / 49) % NumImages] = 1'b1;
    if (n % 50 == 20) begin
      pattern[UpsetIn][ImgStaging]  = 1'b1;
      pattern[UpsetRo][ImgLastGood] = 1'b1;
    end
    rises += $countones(pattern & ~previous);
    previous = pattern;
    next_upsets(pattern);
    if (n > 1) begin
      check(upset_flags[flag_index(UpsetAcd, ImgActive)], $sformatf(
            "stuck flag low %0d ticks after it rose", n));
    end
  end

  // Read the flags while only the stuck one is high
  upsets = stuck;
  idle(3);
  rd(16'(hdr("VT_REG_CFG_UPSET_FLAGS")), data);
  check(data == hdr("VT_UPSET_FLAG(VT_UPSET_ACD, 1u)") &&
        data == flags_register(upset_flags_t'(stuck)), $sformatf(
        "CFG_UPSET_FLAGS 0x%08h with one unit flag stuck", data));
  upsets = '0;
  idle(4);
  $display("  %0d rises with the stuck flag, count %0d to %0d", rises, count_before, upset_count);
  check(upset_count == count_before + rises, $sformatf(
        "count went from %0d to %0d, expected %0d rises", count_before, upset_count, rises));
  check(rises > StuckTicks / 7, "pulses among the stuck flag");

  // Raise two flags on one tick
  count_before = upset_count;
  pattern = '0;
  pattern[UpsetTrk][ImgStaging] = 1'b1;
  pattern[UpsetMenu][ImgLastGood] = 1'b1;
  next_upsets(pattern);
  next_upsets('0);
  idle(3);
  check(upset_count == count_before + 2, "two flags rising on one tick add 2");
  rd(16'(hdr("VT_REG_CFG_UPSETS")), data);
  check(data == 32'(count_before + 2), $sformatf("CFG_UPSETS reads %0d", data));
endtask

// Count up to the limit, then keep interrupting without counting
task automatic case_upset_saturation();
  int unsigned ticks, pulses;
  logic [31:0] data;
  unit_upsets_t all_flags = '1;
  $display("[%0d] upset count saturation", tick);
  do_reset();
  idle(2);

  // Toggle every unit flag, so that all of them rise on every other tick
  ticks = 0;
  while (upset_count < UpsetCountMax) begin
    next_upsets(ticks % 2 == 0 ? all_flags : '0);
    ticks++;
    if (ticks > 8000) begin
      check(0, $sformatf("count %0d after %0d ticks", upset_count, ticks));
      break;
    end
  end
  $display("  count saturated after %0d ticks", ticks);
  upsets = '0;
  idle(6);
  clear_irq();
  check(!irq_status() [IrqUpset], "interrupt status cleared");

  // Keep toggling at the limit, and count the pulses until the last has passed
  pulses = 0;
  for (int n = 0; n < 204; n++) begin
    next_upsets(n < 200 && n % 2 == 0 ? all_flags : '0);
    pulses += cfg_irq[IrqUpset];
    check(upset_count == UpsetCountMax, "count left the limit");
  end
  check(pulses == 100, $sformatf("%0d interrupt pulses on 100 rising ticks at the limit", pulses));
  check(irq_status() [IrqUpset], "interrupt status set at the limit");
  rd(16'(hdr("VT_REG_CFG_UPSETS")), data);
  check(data == 32'hFFFF, $sformatf("CFG_UPSETS reads 0x%08h at the limit", data));
endtask

// Upset copies of the master's own cells
typedef enum int {
  CellState,
  CellFallback,
  CellEpoch,
  CellLastGoodValid,
  CellActiveFlag,
  CellArmDouble
} tb_cell_e;

logic [EpochWidth-1:0] force_value;
int force_copy;
int cell_upsets;

function automatic logic [EpochWidth-1:0] cell_copy(tb_cell_e target, int copy);
  unique case (target)
    CellState: return EpochWidth'(u_cfg.u_ctrl.u_state.copies_o[copy]);
    CellFallback: return EpochWidth'(u_cfg.u_ctrl.u_fallback.copies_o[copy]);
    CellEpoch: return u_cfg.u_ctrl.u_epoch.copies_o[copy];
    CellLastGoodValid: return EpochWidth'(u_cfg.u_ctrl.u_lastgood_valid.copies_o[copy]);
    CellActiveFlag: return EpochWidth'(u_cfg.u_ctrl.u_active_flag.copies_o[copy]);
    default: return EpochWidth'(u_cfg.u_ctrl.u_arm_double.copies_o[copy]);
  endcase
endfunction

// Bits that an upset flips in each cell
function automatic logic [EpochWidth-1:0] cell_flip(tb_cell_e target);
  if (target == CellState) return 'h5;
  if (target == CellEpoch) return 'h8421;
  return 'h1;
endfunction

`define TB_FORCE_COPY(path, width) \
  unique case (force_copy) \
    0: force u_cfg.u_ctrl.path.gen_copy[0].u_copy.value_q = force_value[width-1:0]; \
    1: force u_cfg.u_ctrl.path.gen_copy[1].u_copy.value_q = force_value[width-1:0]; \
    default: force u_cfg.u_ctrl.path.gen_copy[2].u_copy.value_q = force_value[width-1:0]; \
  endcase

`define TB_RELEASE_COPY(path) \
  unique case (force_copy) \
    0: release u_cfg.u_ctrl.path.gen_copy[0].u_copy.value_q; \
    1: release u_cfg.u_ctrl.path.gen_copy[1].u_copy.value_q; \
    default: release u_cfg.u_ctrl.path.gen_copy[2].u_copy.value_q; \
  endcase

task automatic force_cell(tb_cell_e target);
  unique case (target)
    CellState: `TB_FORCE_COPY(u_state, 3)
    CellFallback: `TB_FORCE_COPY(u_fallback, 1)
    CellEpoch: `TB_FORCE_COPY(u_epoch, EpochWidth)
    CellLastGoodValid: `TB_FORCE_COPY(u_lastgood_valid, 1)
    CellActiveFlag: `TB_FORCE_COPY(u_active_flag, 1)
    default: `TB_FORCE_COPY(u_arm_double, 1)
  endcase
endtask

task automatic release_cell(tb_cell_e target);
  unique case (target)
    CellState: `TB_RELEASE_COPY(u_state)
    CellFallback: `TB_RELEASE_COPY(u_fallback)
    CellEpoch: `TB_RELEASE_COPY(u_epoch)
    CellLastGoodValid: `TB_RELEASE_COPY(u_lastgood_valid)
    CellActiveFlag: `TB_RELEASE_COPY(u_active_flag)
    default: `TB_RELEASE_COPY(u_arm_double)
  endcase
endtask

// Hold one copy away from the vote for a number of ticks, or only wait as long
// The force starts just after an edge and is released before the last edge. The released copy
// keeps the forced value up to that edge, where it reloads the vote.
task automatic upset_copy(tb_cell_e target, int copy, int ticks, bit apply);
  @(posedge clk);
  #1;
  if (apply) begin
    force_copy  = copy;
    force_value = cell_copy(target, copy) ^ cell_flip(target);
    force_cell(target);
    own_upset = 1'b1;
    cell_upsets++;
  end
  repeat (ticks - 1) @(posedge clk);
  @(negedge clk);
  if (apply) release_cell(target);
  @(posedge clk);
  #1;
  own_upset = 1'b0;
endtask

// Upset one copy of every cell in turn, three ticks apart
task automatic upset_cells(bit apply, int phase, string where);
  if (apply) $display("  upsets %s, status 0x%08h", where, cfg_status);
  for (int target = CellState; target <= CellArmDouble; target++) begin
    upset_copy(tb_cell_e'(target), (target + phase) % NumCopies, 1, apply);
    idle(3);
  end
endtask

// Outputs of vt_cfg that an upset copy must leave alone
localparam int unsigned TraceWidth = $bits(cfg_bus_t) + 2 + EpochWidth + 2 + DataWidth + 1 +
    3 * DataWidth + IrqUpset + 2;

typedef logic [TraceWidth-1:0] trace_t;

trace_t trace_record[longint];
int trace_mode = 0;
int trace_diffs;
longint trace_ticks;

function automatic trace_t outputs_now();
  return {cfg, block, hold, epoch, img_ack, img_err, img_rdata, inj_busy, cfg_status, last_crc,
          scrub_status, cfg_irq[IrqUpset-1:0], prop_ready, lock};
endfunction

always @(negedge clk) begin
  if (rst_n && trace_mode == 1) begin
    trace_record[tick] = outputs_now();
  end else if (rst_n && trace_mode == 2) begin
    trace_ticks++;
    if (!trace_record.exists(tick) || trace_record[tick] !== outputs_now()) begin
      trace_diffs++;
      if (trace_diffs <= 4) begin
        check(0, $sformatf("outputs differ from the run without upsets: status 0x%08h epoch %0d",
                           cfg_status, epoch));
      end
    end
  end
end

// Walk the master through its states, upsetting copies in each when asked. The trace starts
// once the reset is asserted, so the tick before it, which belongs to the case before, is left out.
task automatic upset_run(bit apply, int mode);
  longint now;
  img_addr_t staging_word = ImgTableBase + 9'd11;
  seed_value = 17;
  do_reset();
  trace_mode = mode;
  wr(16'(hdr("VT_REG_SCRUB_CTRL")), 0);
  write_staging(6);
  idle(4);
  upset_cells(apply, 0, "idle");

  // Armed, then a commit held behind a window
  arm_and_wait();
  upset_cells(apply, 1, "armed");
  sync_tick(now);
  set_window(now, now + 100_000);
  commit_key();
  idle(3);
  upset_cells(apply, 2, "commit pending");
  sync_tick(now);
  set_window(0, now + 2);
  wait_status(32'h4, 32'h0, 200, "commit");
  idle(12);
  upset_cells(apply, 0, "after a commit");

  // Rollback walk and a restore held behind a window
  sync_tick(now);
  set_window(now, now + 100_000);
  command(hdr("VT_CMD_ROLLBACK"));
  settle();
  upset_cells(apply, 1, "verifying");
  wait_status(32'h44, 32'h04, 1000, "restore pending");
  upset_cells(apply, 2, "restore pending");
  sync_tick(now);
  set_window(0, now + 2);
  wait_status(32'h44, 32'h0, 200, "restore");
  idle(12);
  upset_cells(apply, 0, "after a restore");

  // Fallback from a double error in active
  inject(ImgActive, ImgMapBase, 32'h0000_0005, 7'h0);
  idle(4);
  upset_cells(apply, 1, "fallback");
  wait_status(32'h44, 32'h0, 2000, "fallback");
  idle(12);

  // Failed arm over a double error in staging
  inject(ImgStaging, staging_word, 32'h0000_0011, 7'h0);
  wr(16'(hdr("VT_REG_CFG_CRC")), staging_crc());
  command(hdr("VT_CMD_ARM"));
  settle();
  upset_cells(apply, 2, "arming");
  wait_status(32'h3, 32'h0, 2000, "failed arm");
  idle(4);
  upset_cells(apply, 0, "after a failed arm");
  wr(staging_addr(staging_word), 32'h0F0F_0F0F);

  // Last-good lost by a refused rollback, then a flagged active
  inject(ImgLastGood, ImgTableBase, 32'h0000_0003, 7'h0);
  command(hdr("VT_CMD_ROLLBACK"));
  settle();
  wait_status(32'h50, 32'h00, 400, "last-good invalid");
  inject(ImgActive, ImgMapBase, 32'h0000_0005, 7'h0);
  idle(20);
  upset_cells(apply, 1, "last-good invalid and active flagged");

  // Commit from the flagged active
  arm_and_wait();
  commit_key();
  idle(20);
  upset_cells(apply, 2, "after a flagged commit");
  idle(20);
endtask

task automatic case_upset_cells();
  int unsigned count_before;
  $display("[%0d] upset copies of the master's cells", tick);
  trace_record.delete();
  upset_run(0, 1);
  trace_mode = 0;
  check(upset_count == 0, "count without upsets");
  $display("  %0d ticks recorded without upsets", trace_record.num());
  trace_diffs = 0;
  trace_ticks = 0;
  cell_upsets = 0;
  upset_run(1, 2);
  trace_mode = 0;
  $display("  %0d ticks compared, %0d upsets, count %0d", trace_ticks, cell_upsets, upset_count);
  check(trace_ticks == longint'(trace_record.num()), "runs of different lengths");
  check(trace_diffs == 0, $sformatf("%0d ticks differ", trace_diffs));
  check(upset_count == cell_upsets, "one count for each upset copy");

  // Hold a copy of the epoch for a long time: the flag stays high and counts once
  count_before = upset_count;
  idle(4);
  fork
    upset_copy(CellEpoch, 1, 300, 1);
    begin
      logic [31:0] data;
      idle(100);
      rd(16'(hdr("VT_REG_CFG_UPSET_FLAGS")), data);
      check(data == hdr("VT_UPSET_CFG"), $sformatf("CFG_UPSET_FLAGS 0x%08h with a copy stuck",
                                                    data));
    end
  join
  idle(4);
  check(upset_count == count_before + 1, "stuck copy of the epoch counted once");
endtask

// Copy mask of an injection on the bus
logic [31:0] masked_wdata;

always @(negedge clk) begin
  if (rst_n && cfg.wr && cfg.copies != AllCopies) masked_wdata = cfg.wdata[31:0];
end

task automatic inject_copies(img_sel_e img, img_addr_t addr, logic [31:0] data_mask,
                             copy_mask_t copies, bit expect_err = 0);
  inj_img_expect = img;
  inj_addr_expect = addr;
  inj_copies_expect = copies == '0 ? AllCopies : copies;
  wr(16'(hdr("VT_REG_INJ_DATA")), data_mask);
  wr(16'(hdr("VT_REG_INJ_CHECK")), 0);
  wr(16'(hdr("VT_REG_INJ_CTRL")), hdr("VT_INJ_START") | (32'(img) << hdr("VT_INJ_IMAGE_SHIFT"
     )) | (32'(copies) << hdr("VT_INJ_COPIES_SHIFT")) | 32'(addr), expect_err);
  idle(8);
  inj_copies_expect = AllCopies;
endtask

task automatic case_injection_copies();
  img_addr_t word = ImgMenuCtrl;
  img_addr_t table_word = ImgTableBase + 9'd2;
  logic [31:0] flip = 32'h0000_0A50;
  logic [31:0] original, expected, data;
  int masked_before;
  $display("[%0d] injection copy masks", tick);
  do_reset();
  wr(16'(hdr("VT_REG_SCRUB_CTRL")), 0);
  for (int mask = 0; mask < 8; mask++) begin
    original = image[ImgActive][word][31:0];
    masked_before = masked_writes;
    masked_wdata = '0;
    inject_copies(ImgActive, word, flip, copy_mask_t'(mask));
    rd(16'(hdr("VT_REG_INJ_CTRL")), data);
    check(data[18:16] == 3'(mask), $sformatf("INJ_CTRL copies read 0x%0h", data[18:16]));
    expected = $countones(mask) == 1 ? original : (original ^ flip) & field_mask(word);
    check(image[ImgActive][word][31:0] == expected, $sformatf(
          "mask %0d: word 0x%08h, expected 0x%08h", mask, image[ImgActive][word], expected));
    if (mask == 0 || mask == 7) begin
      check(masked_writes == masked_before, $sformatf("mask %0d wrote fewer copies", mask));
    end else begin
      check(masked_writes == masked_before + 1 && masked_wdata == (original ^ flip), $sformatf(
            "mask %0d: %0d masked writes of 0x%08h", mask, masked_writes - masked_before,
            masked_wdata));
    end
  end

  // Refuse a mask into an ECC word, and take mask 0 there
  original = image[ImgStaging][table_word][31:0];
  inject_copies(ImgStaging, table_word, flip, 3'b010, 1);
  check(image[ImgStaging][table_word][31:0] == original, "refused injection wrote a table word");
  inject_copies(ImgStaging, table_word, flip, 3'b000);
  check(image[ImgStaging][table_word][31:0] == (original ^ flip), "table word injection");
  check(upset_count == 0, "injections counted without unit flags");
endtask

// A one-copy staging write between a proposal's read and its write
task automatic case_proposal_one_copy();
  int unsigned channel = 37;
  img_addr_t word = mask_word(37);
  logic [31:0] flip = 32'hFFFF_0000;
  longint now, handshake, one_copy_tick, prop_write_tick;
  logic [31:0] prop_wdata, expected;
  int races = 0;
  $display("[%0d] proposals against one-copy staging injections", tick);
  for (int offset = -4; offset <= 8; offset++) begin
    do_reset();
    idle(2);
    take_images();
    expected = expect_img[ImgStaging][word][31:0] | mask_bit(channel);
    one_copy_tick = -1;
    prop_write_tick = -1;
    sync_tick(now);
    fork
      begin
        idle(10);
        propose(channel, handshake);
      end
      begin
        idle(6 + offset);
        inject_copies(ImgStaging, word, flip, 3'b100);
      end
      begin
        for (int n = 0; n < 40; n++) begin
          @(negedge clk);
          if (cfg.wr && cfg.img == ImgStaging && cfg.addr == word) begin
            if (cfg.copies != AllCopies) begin
              one_copy_tick = tick;
            end else begin
              prop_write_tick = tick;
              prop_wdata = cfg.wdata[31:0];
            end
          end
        end
      end
    join
    idle(4);
    expect_bit(channel);
    compare_images($sformatf("one-copy injection at offset %0d", offset));
    check(prop_write_tick >= 0 && prop_wdata == expected, $sformatf(
          "offset %0d: proposal wrote 0x%08h, expected 0x%08h", offset, prop_wdata, expected));
    if (one_copy_tick > handshake && one_copy_tick < prop_write_tick) races++;
    $display("  injection write %0s, proposal write %0s after the handshake",
             relative(one_copy_tick - handshake), relative(prop_write_tick - handshake));
  end
  check(races > 0, "no injection write fell inside a proposal's read-modify-write");
endtask
