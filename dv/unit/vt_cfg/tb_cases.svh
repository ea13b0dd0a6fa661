// Directed cases of the configuration testbench

// Documented timing: result of an arm on w + N + 8, restore pending on w + E + 6
localparam int unsigned ArmResultTicks = 8;
localparam int unsigned RestorePendingTicks = 6;

int unsigned read_waits, write_waits;

task automatic sync_tick(output longint now);
  @(posedge clk);
  #1;
  now = tick;
endtask

task automatic inject(img_sel_e img, img_addr_t addr, logic [31:0] data_mask,
                      logic [6:0] check_mask);
  wr(16'(hdr("VT_REG_INJ_DATA")), data_mask);
  wr(16'(hdr("VT_REG_INJ_CHECK")), 32'(check_mask));
  wr(16'(hdr("VT_REG_INJ_CTRL")), hdr("VT_INJ_START") | (32'(img) << hdr("VT_INJ_IMAGE_SHIFT"
     )) | 32'(addr));
  idle(8);
endtask

// Reset values and read-only registers
task automatic case_reset_values();
  logic [31:0] data;
  longint read_tick;
  $display("[%0d] reset values", tick);
  expect_reg("VT_REG_ID", '1, hdr("VT_ID_VALUE"));
  expect_reg("VT_REG_BUILD", '1, hdr("VT_BUILD_VALUE"));
  expect_reg("VT_REG_VERSION", '1, hdr("VT_VERSION_VALUE"));
  expect_reg("VT_REG_VERSION", '1, 32'h0000_0107);
  check(hdr("VT_NUM_DEFINED_WORDS") == SpecImageWords, $sformatf(
        "header image size %0d words", hdr("VT_NUM_DEFINED_WORDS")));
  expect_reg("VT_REG_CFG_STATUS", '1, hdr("VT_CFG_STATUS_RESET"));
  expect_reg("VT_REG_CFG_BOUND", '1, hdr("VT_CFG_BOUND_RESET"));
  expect_reg("VT_REG_SCRUB_CTRL", '1, hdr("VT_SCRUB_CTRL_RESET"));
  expect_reg("VT_REG_FLY_PERIOD", '1, hdr("VT_FLY_PERIOD_RESET"));
  check(fly_period == hdr("VT_FLY_PERIOD_RESET"), "flywheel period output");
  expect_reg("VT_REG_CFG_CRC", '1, 0);
  expect_reg("VT_REG_CFG_LAST_CRC", '1, 0);
  expect_reg("VT_REG_SCRUB_STATUS", '1, 0);
  expect_reg("VT_REG_IRQ_STATUS", '1, 0);
  expect_reg("VT_REG_IRQ_ENABLE", '1, 0);
  expect_reg("VT_REG_INJ_CTRL", '1, 0);
  expect_reg("VT_REG_CFG_UPSET_FLAGS", '1, 0);
  expect_reg("VT_REG_CFG_UPSETS", '1, 0);
  expect_reg("VT_REG_TIME_STATUS", '1, 1);
  expect_reg("VT_REG_SNAP_COUNT", '1, 7);
  expect_reg("VT_REG_EVT_SEQ", '1, 42);
  expect_reg("VT_REG_EVT_LEVEL", '1, 32'h0000_0203);
  rd(16'(hdr("VT_REG_SNAP_LAST")), data);
  check(data == 32'h3333_4444, "SNAP_LAST time low");
  rd(16'(hdr("VT_REG_SNAP_LAST") + 4), data);
  check(data == 32'h1111_2222, "SNAP_LAST time high");
  rd(16'(hdr("VT_REG_SNAP_LAST") + 36), data);
  check(data == 32'hA5A5_0001, "SNAP_LAST lost fifo");
  rd(16'(hdr("VT_REG_SNAP_PREV") + 8), data);
  check(data == 32'h0BAD_F00D, "SNAP_PREV live");
  check(hdr("VT_NUM_SNAP_WORDS") == 11 && hdr("VT_SNAP_FILTERED") == 4 * 10,
        "header snapshot set of eleven words");
  for (int w = 0; w < NumSnapWords; w++) begin
    rd(16'(hdr("VT_REG_SNAP_LAST") + 4 * w), data);
    check(data == snap_word(snap_last, w), $sformatf(
          "SNAP_LAST word %0d reads 0x%08h, expected 0x%08h", w, data, snap_word(snap_last, w)));
    rd(16'(hdr("VT_REG_SNAP_PREV") + 4 * w), data);
    check(data == snap_word(snap_prev, w), $sformatf(
          "SNAP_PREV word %0d reads 0x%08h, expected 0x%08h", w, data, snap_word(snap_prev, w)));
  end
  rd(16'(hdr("VT_REG_TIME_LO")), data);
  read_tick = setup_tick;
  check(data == 32'(read_tick), "TIME_LO holds the tick of the setup phase");
  idle(5);
  rd(16'(hdr("VT_REG_TIME_HI")), data);
  check(data == 32'hCAFE_0000 + 32'(read_tick), "TIME_HI latched by the TIME_LO read");
  rd(16'(hdr("VT_REG_CFG_CMD")), data);
  check(data == 0, "CFG_CMD reads as zero");
endtask

// Strobes, unmapped addresses and read-only targets
task automatic case_apb_errors();
  logic [31:0] data;
  bit err;
  $display("[%0d] APB error responses", tick);
  apb(1, 16'(hdr("VT_REG_CFG_CRC")), 32'h1234_5678, data, err, 4'h7);
  check(err, "partial strobe accepted");
  expect_reg("VT_REG_CFG_CRC", '1, 0);
  rd(16'h005C, data, 1);
  rd(16'h00FC, data, 1);
  rd(16'h008C, data, 1);
  rd(16'h00CC, data, 1);
  rd(16'h0108, data, 1);
  rd(16'h0FFC, data, 1);
  rd(16'h2800, data, 1);
  rd(16'hF000, data, 1);
  wr(16'h0108, 32'h1, 1);
  wr(16'(hdr("VT_REG_ID")), 32'h1, 1);
  wr(16'(hdr("VT_REG_VERSION")), 32'h1, 1);
  wr(16'(hdr("VT_REG_CFG_STATUS")), 32'h1, 1);
  wr(16'(hdr("VT_IMG_ACTIVE") + 4 * ImgRoCtrl), 32'h1, 1);
  wr(16'(hdr("VT_IMG_LASTGOOD") + 4 * ImgTableBase), 32'h1, 1);
  check(image[ImgActive][ImgRoCtrl] == code_t'(DefaultRoCtrl), "active written through the window");
  check(image[ImgLastGood][ImgTableBase] == tb_encode(DefaultTableWord), "last-good written");
  wr(staging_addr(ImgCalCtrl + 9'd1), 32'h1, 1);
  wr(staging_addr(ImgL2LimitBase + 9'(NumDistClasses)), 32'h1, 1);
  wr(staging_addr(9'h1FF), 32'h1, 1);
  rd(staging_addr(ImgCalCtrl + 9'd1), data);
  check(data == 0, "hole reads as zero");
  rd(staging_addr(ImgL2LimitBase + 9'(NumDistClasses)), data);
  check(data == 0, "hole after the class limits reads as zero");
  apb(1, staging_addr(ImgPuCtrl), 32'h155, data, err, 4'h3);
  check(err, "partial strobe on staging accepted");
  check(image[ImgStaging][ImgPuCtrl] == code_t'(DefaultPuCtrl), "partial strobe wrote staging");
  wr(16'(hdr("VT_REG_INJ_CTRL")), hdr("VT_INJ_START") | (32'd3 << hdr("VT_INJ_IMAGE_SHIFT")), 1);
endtask

// Image reads and writes through the windows
task automatic case_image_access();
  logic [31:0] data;
  img_addr_t table_word = ImgTableBase + 9'd5;
  $display("[%0d] image window accesses", tick);
  wr(staging_addr(ImgRoCtrl), 32'hFFFF_FFFF);
  write_waits = waits;
  check(image[ImgStaging][ImgRoCtrl] == code_t'(32'hFFFF_FFFF), "plain word stored fields");
  rd(staging_addr(ImgRoCtrl), data);
  read_waits = waits;
  check(data == 32'hFFFF_FFFF, "plain word read back");
  wr(staging_addr(ImgRoTowers), 32'hFFFF_FFF5);
  rd(staging_addr(ImgRoTowers), data);
  check(data == (32'hFFFF_FFF5 & SpecRoTowers), $sformatf(
        "tower enables read back as 0x%08h", data));
  wr(staging_addr(table_word), 32'h1234_5678);
  check(image[ImgStaging][table_word] == tb_encode(32'h1234_5678), "ECC word encoded on write");
  rd(staging_addr(table_word), data);
  check(data == 32'h1234_5678, "ECC word read back");
  rd(16'(hdr("VT_IMG_ACTIVE") + 4 * ImgMenuCtrl), data);
  check(data == DefaultMenuCtrl, "active read");
  rd(16'(hdr("VT_IMG_LASTGOOD") + 4 * int'(ImgInClassBase)), data);
  check(data == DefaultInClass, "last-good read");
  $display("  image read: %0d wait states, staging write: %0d wait states", read_waits,
           write_waits);
  check(read_waits == 4 && write_waits == 1, "image access wait states");
endtask

// Every class limit written, every word of every unit read back through the windows
logic [31:0] readback_expect[3][ImgWords];

function automatic code_t readback_code(img_addr_t addr, logic [31:0] data);
  return img_is_ecc(addr) ? tb_encode(data) : code_t'(data);
endfunction

task automatic read_window(img_sel_e img, bit with_holes, string what);
  logic [31:0] data;
  int unsigned words = 0;
  int unsigned differ = 0;
  string window;
  window = img == ImgStaging ? "VT_IMG_STAGING" : img == ImgActive ? "VT_IMG_ACTIVE" :
      "VT_IMG_LASTGOOD";
  for (int a = 0; a < ImgWords; a++) begin
    img_addr_t addr = img_addr_t'(a);
    if (!with_holes && !img_is_defined(addr)) continue;
    rd(16'(hdr(window) + 4 * a), data);
    words++;
    if (data != readback_expect[img][a]) begin
      differ++;
      if (differ <= 4) begin
        check(0, $sformatf("%s: %s word 0x%03h of unit %0d reads 0x%08h, expected 0x%08h", what,
                           img.name(), a, owner(addr), data, readback_expect[img][a]));
      end
    end
    if (img_is_defined(addr) && image[img][a] != readback_code(addr, readback_expect[img][a])) begin
      differ++;
      if (differ <= 4) begin
        check(0, $sformatf("%s: %s word 0x%03h of unit %0d holds 0x%010h, expected 0x%010h",
                           what, img.name(), a, owner(addr), image[img][a],
                           readback_code(addr, readback_expect[img][a])));
      end
    end
  end
  check(differ <= 4, $sformatf("%s: %0d words of %s differ", what, differ, img.name()));
  $display("  %s: %0d words of %s read", what, words, img.name());
endtask

task automatic case_class_limits_readback();
  img_addr_t addr;
  logic [31:0] value;
  longint switch_count;
  $display("[%0d] class limits written, every image word read back", tick);
  do_reset();
  idle(2);
  check(hdr("VT_IMG_L2_CTRL") == 32'h004 && hdr("VT_IMG_L2_LIMIT_BASE") == 32'h006 &&
        hdr("VT_L2_LIMIT_WORD(1u)") == 32'h007 && hdr("VT_NUM_DIST_CLASSES") == SpecDistClasses,
        "header filter and class limit words");
  check(hdr("VT_IMG_RO_TOWERS") == 32'h005 && hdr("VT_DEFAULT_RO_TOWERS") == SpecRoTowers &&
        hdr("VT_RO_TOWERS_MASK") == SpecRoTowers, "header tower enable word");
  check(hdr("VT_RO_TOWER_STEP_MASK") == 32'hFFF0_0000 && hdr("VT_RO_TOWER_STEP_SHIFT") == 20 &&
        hdr("VT_ENGINE_SCOPE_MASK") == 32'h0600_0000 && hdr("VT_ENGINE_SCOPE_SHIFT") == 25,
        "header tower step and readout scope fields");
  check(hdr("VT_DEFAULT_RO_CTRL") == 32'h000F_03C0, "header default readout word");

  // Read the default image in all three windows, holes included
  for (int i = 0; i < 3; i++) begin
    for (int a = 0; a < ImgWords; a++) begin
      readback_expect[i][a] = field_mask(img_addr_t'(a)) & default_word(img_addr_t'(a));
    end
  end
  for (int i = 0; i < 3; i++) read_window(img_sel_e'(i), 1, "default image");

  // Write every staging word, the class limits with their own minimum and maximum
  for (int a = 0; a < ImgWords; a++) begin
    addr = img_addr_t'(a);
    if (!img_is_defined(addr)) continue;
    if (img_in_range(addr, ImgL2LimitBase, NumDistClasses)) begin
      value = 32'hFFFF_F0F0 | (32'(15 - (a - ImgL2LimitBase)) << 8) | 32'(a - ImgL2LimitBase);
    end else if (addr == ImgL2Ctrl || addr == ImgEngineBase) begin
      value = 32'hFFFF_FFFF;
    end else begin
      value = random_word();
    end
    wr(staging_addr(addr), value);
    readback_expect[ImgStaging][a] = value & field_mask(addr);
  end
  for (int k = 0; k < NumDistClasses; k++) begin
    check(readback_expect[ImgStaging][ImgL2LimitBase+k] == 32'((15 - k) << 8 | k), $sformatf(
          "class limit %0d stored as 0x%08h", k, readback_expect[ImgStaging][ImgL2LimitBase+k]));
  end
  read_window(ImgStaging, 1, "written staging");

  // Commit and read the copies
  switch_count = switches;
  arm_and_wait();
  commit_key();
  idle(2);
  check(switches == switch_count + 1, "commit applied");
  for (int a = 0; a < ImgWords; a++) begin
    readback_expect[ImgLastGood][a] = readback_expect[ImgActive][a];
    readback_expect[ImgActive][a]   = readback_expect[ImgStaging][a];
  end
  for (int i = 0; i < 3; i++) read_window(img_sel_e'(i), 0, "after the commit");

  // Roll back and read the restored active image
  command(hdr("VT_CMD_ROLLBACK"));
  settle();
  wait_status(32'h44, 32'h00, 1000, "rollback applied");
  check(switches == switch_count + 2 && error_code() == 0, "rollback applied");
  for (int a = 0; a < ImgWords; a++) readback_expect[ImgActive][a] = readback_expect[ImgLastGood][a];
  for (int i = 0; i < 3; i++) read_window(img_sel_e'(i), 0, "after the rollback");
endtask

// Interrupt of an arm result, called on the tick on which the status first shows the result
// The event is the tick before the status shows it, and the status bit is set two ticks after it.
task automatic check_result_irq(int unsigned bit_index, string what);
  check(status_change_tick == tick, $sformatf("%s: called on tick %0d, status changed on %0d",
                                              what, tick, status_change_tick));
  check(!irq_status() [bit_index], $sformatf("%s interrupt set with the status", what));
  @(posedge clk);
  #1;
  check(irq_status() [bit_index], $sformatf("%s interrupt not set the tick after the status",
                                             what));
endtask

// Arm, disarm and commit on a quiet command tick
task automatic case_arm_commit();
  logic [31:0] data;
  longint arm_tick;
  code_t expected_active[ImgWords];
  code_t expected_lastgood[ImgWords];
  epoch_t epoch_before;
  $display("[%0d] arm, disarm, commit", tick);
  write_staging(12);
  clear_irq();
  wr(16'(hdr("VT_REG_CFG_CRC")), staging_crc());
  command(hdr("VT_CMD_ARM"));
  arm_tick = done_tick;
  wait (tick == arm_tick + 2);
  @(negedge clk);
  check(cfg_status[7], "staging locked from the command tick");
  wait_status(32'h3, 32'h1, 2000, "arm");
  $display("  arm walk result on w + %0d (N = %0d)", status_change_tick - arm_tick, num_defined);
  check(status_change_tick - arm_tick == num_defined + ArmResultTicks, "arm walk length");
  check_result_irq(IrqArmDone, "arm-done");
  idle(2);
  check(irq_status() [IrqArmDone], "arm-done interrupt");
  expect_reg("VT_REG_CFG_LAST_CRC", '1, staging_crc());
  command(hdr("VT_CMD_DISARM"));
  idle(2);
  check(cfg_status[7:0] == 8'h10, "disarm leaves idle and unlocked");
  clear_irq();
  arm_and_wait();
  for (int a = 0; a < ImgWords; a++) begin
    expected_active[a]   = image[ImgStaging][a];
    expected_lastgood[a] = image[ImgActive][a];
  end
  epoch_before = epoch;
  commit_key();
  idle(2);
  check(last_switch == done_tick + 1, "commit on a quiet command tick switches at once");
  check(epoch == epoch_before + 1, "epoch adds one");
  check(cfg_status[31:16] == 16'(epoch_before + 1), "status epoch");
  check(cfg_status[7:0] == 8'h10, "idle after the commit");
  check(irq_status() [IrqSwitch], "switch interrupt");
  for (int a = 0; a < ImgWords; a++) begin
    check(image[ImgActive][a] == expected_active[a], $sformatf("active word 0x%03h", a));
    check(image[ImgLastGood][a] == expected_lastgood[a], $sformatf("last-good word 0x%03h", a));
  end
endtask

// Failed arms
task automatic case_arm_failures();
  img_addr_t word = ImgTableBase + 9'd9;
  longint arm_tick;
  $display("[%0d] arm failures", tick);
  clear_irq();
  write_staging(3);
  wr(16'(hdr("VT_REG_CFG_CRC")), ~staging_crc());
  command(hdr("VT_CMD_ARM"));
  arm_tick = done_tick;
  settle();
  wait_status(32'h3, 32'h0, 2000, "failed arm");
  check(status_change_tick - arm_tick == num_defined + ArmResultTicks, "failed arm walk length");
  check_result_irq(IrqArmFail, "arm-fail");
  idle(2);
  check(error_code() == hdr("VT_ERR_CRC_MISMATCH"), "CRC mismatch error");
  check(irq_status() [IrqArmFail], "arm-fail interrupt");
  check(!cfg_status[7], "unlocked after a failed arm");
  expect_reg("VT_REG_CFG_LAST_CRC", '1, staging_crc());
  wr(staging_addr(word), 32'h0F0F_0F0F);
  inject(ImgStaging, word, 32'h0000_0011, 7'h0);
  check(tb_decode(image[ImgStaging][word], read_waits) == 2, "double error injected into staging");
  clear_irq();
  wr(16'(hdr("VT_REG_CFG_CRC")), staging_crc());
  command(hdr("VT_CMD_ARM"));
  settle();
  wait_status(32'h3, 32'h0, 2000, "arm over an uncorrectable word");
  idle(2);
  check(error_code() == hdr("VT_ERR_STAGING_ECC"), "staging ECC error");
  check(irq_status() [IrqArmFail], "arm-fail interrupt on ECC");
  wr(staging_addr(word), 32'h0F0F_0F0F);
endtask

// Every command in every state
typedef enum int {
  SIdle,
  SArming,
  SArmed,
  SPending,
  SHold,
  SVerifying,
  SPendRestore
} tb_state_e;

typedef enum int {
  CArm,
  CDisarm,
  CRollback,
  CKeyGood,
  CKeyBad,
  CUnknown
} tb_cmd_e;

task automatic enter_state(tb_state_e state);
  longint now;
  do_reset();
  idle(2);
  unique case (state)
    SIdle: ;
    SArming: begin
      wr(16'(hdr("VT_REG_CFG_CRC")), staging_crc());
      command(hdr("VT_CMD_ARM"));
    end
    SArmed: arm_and_wait();
    SPending, SHold: begin
      if (state == SHold) wr(16'(hdr("VT_REG_CFG_BOUND")), 0);
      arm_and_wait();
      sync_tick(now);
      set_window(now, now + 100_000);
      commit_key();
      idle(3);
    end
    SVerifying: command(hdr("VT_CMD_ROLLBACK"));
    SPendRestore: begin
      sync_tick(now);
      set_window(now, now + 100_000);
      command(hdr("VT_CMD_ROLLBACK"));
      wait_status(32'h44, 32'h04, 1000, "pending restore");
    end
    default: ;
  endcase
  settle();
endtask

function automatic logic [6:0] state_bits(tb_state_e state);
  unique case (state)
    SIdle: return 7'h00;
    SArming: return 7'h02;
    SArmed: return 7'h01;
    SPending: return 7'h04;
    SHold: return 7'h0C;
    SVerifying: return 7'h40;
    SPendRestore: return 7'h04;
    default: return 7'h7F;
  endcase
endfunction

task automatic case_command_matrix();
  tb_state_e after;
  string expect_error;
  $display("[%0d] command matrix", tick);
  for (int s = SIdle; s <= SPendRestore; s++) begin
    for (int c = CArm; c <= CUnknown; c++) begin
      tb_state_e state = tb_state_e'(s);
      tb_cmd_e   cmd_kind = tb_cmd_e'(c);
      enter_state(state);
      check((cfg_status[6:0] & 7'h4F) == state_bits(state), $sformatf(
            "state %s reached", state.name()));
      clear_irq();
      after = state;
      expect_error = "";
      unique case (cmd_kind)
        CArm: begin
          command(hdr("VT_CMD_ARM"));
          if (state == SIdle) after = SArming;
          else expect_error = "VT_ERR_BUSY";
        end
        CDisarm: begin
          command(hdr("VT_CMD_DISARM"));
          if (state inside {SArming, SArmed, SPending, SHold}) after = SIdle;
          else if (state == SIdle) expect_error = "VT_ERR_NOT_ARMED";
          else expect_error = "VT_ERR_BUSY";
        end
        CRollback: begin
          command(hdr("VT_CMD_ROLLBACK"));
          if (state == SIdle) after = SVerifying;
          else expect_error = "VT_ERR_BUSY";
        end
        CKeyGood: begin
          if (state == SArmed) set_window(0, tick + 100_000);
          commit_key();
          if (state == SArmed) after = SPending;
          else if (state inside {SIdle, SArming}) expect_error = "VT_ERR_NOT_ARMED";
          else expect_error = "VT_ERR_BUSY";
        end
        CKeyBad: begin
          commit_key(32'h5654_434A);
          expect_error = "VT_ERR_BAD_KEY";
        end
        default: begin
          command(32'd7);
          expect_error = "VT_ERR_BAD_COMMAND";
        end
      endcase
      idle(2);
      if (expect_error != "") begin
        check(error_code() == hdr(expect_error), $sformatf(
              "%s in %s: error %0d, expected %s",
              cmd_kind.name(),
              state.name(),
              error_code(),
              expect_error
              ));
        check(irq_status() [IrqCmdErr], $sformatf(
              "%s in %s: command-error interrupt", cmd_kind.name(), state.name()));
      end else begin
        check(error_code() == 0 && !irq_status() [IrqCmdErr], $sformatf(
              "%s in %s refused", cmd_kind.name(), state.name()));
      end
      check((cfg_status[6:0] & 7'h4F) == state_bits(after) || (after == SPending && cfg_status[2]),
            $sformatf("%s in %s: status 0x%02h", cmd_kind.name(), state.name(), cfg_status[7:0]));
      check(cfg_status[7] == (after inside {SArming, SArmed, SPending, SHold}),
            "lock follows the state");
      check(switches == 0, "no switch in the command matrix");
    end
  end
endtask

// Commit against a window edge on its command tick
task automatic case_commit_window_edge();
  longint now;
  $display("[%0d] commit against a window edge", tick);
  do_reset();
  arm_and_wait();
  sync_tick(now);
  set_window(now + 3, now + 23);
  commit_key();
  check(done_tick + 1 == now + 3, "command tick placed on the window opening");
  idle(30);
  check(switches == 1 && last_switch == now + 23, $sformatf(
        "commit as a window opens switched on tick %0d, expected %0d", last_switch, now + 23));
  arm_and_wait();
  sync_tick(now);
  set_window(now - 10, now + 3);
  commit_key();
  idle(3);
  check(switches == 2 && last_switch == now + 3,
        "commit as a window closes switches on its command tick");
endtask

// Disarm on the decision tick and one tick before it
task automatic case_disarm_race();
  longint now;
  $display("[%0d] disarm against the switch", tick);
  for (int late = 0; late < 2; late++) begin
    do_reset();
    arm_and_wait();
    sync_tick(now);
    set_window(now, now + 100_000);
    commit_key();
    clear_irq();
    sync_tick(now);
    set_window(0, now + 3 + late);
    command(hdr("VT_CMD_DISARM"));
    idle(12);
    if (late == 0) begin
      check(switches == 1 && last_switch == now + 3,
            "switch wins over a disarm on the decision tick");
      check(error_code() == hdr("VT_ERR_BUSY") && irq_status() [IrqCmdErr],
            "late disarm refused as busy");
      check(irq_status() [IrqSwitch], "switch interrupt");
    end else begin
      check(switches == 0, "disarm before the decision tick cancels");
      check(error_code() == 0 && !irq_status() [IrqCmdErr], "early disarm accepted");
    end
    check(cfg_status[7:0] == 8'h10, "idle and unlocked after the race");
  end
endtask

// Hold with the smallest and the largest bound
task automatic case_bound();
  longint now, pending_tick;
  int unsigned bounds[2] = '{0, 32'hFFFF};
  $display("[%0d] commit bound", tick);
  foreach (bounds[i]) begin
    do_reset();
    wr(16'(hdr("VT_REG_CFG_BOUND")), bounds[i]);
    arm_and_wait();
    sync_tick(now);
    set_window(now, now + 3 + bounds[i] + 40);
    commit_key();
    pending_tick = done_tick + 1;
    settle();
    wait_status(32'h4, 32'h0, bounds[i] + 100, "held switch");
    idle(2);
    check(hold_first == pending_tick + bounds[i] + 1, $sformatf(
          "bound %0d: hold from tick %0d, expected %0d",
          bounds[i],
          hold_first,
          pending_tick + bounds[i] + 1
          ));
    check(last_switch == now + 3 + bounds[i] + 40, "held switch on the first quiet tick");
    check(hold_ticks == last_switch - hold_first, "hold lasts until the tick before the switch");
  end
endtask

// Busy raised every other tick behind a short bound
task automatic case_busy_toggle();
  longint now, pending_tick, expected_switch;
  $display("[%0d] held commit with toggling busy", tick);
  do_reset();
  wr(16'(hdr("VT_REG_CFG_BOUND")), 5);
  arm_and_wait();
  sync_tick(now);
  busy_toggle = 1;
  busy_from   = now;
  busy_until  = now + 23;
  commit_key();
  pending_tick = done_tick + 1;
  expected_switch = (now + 23) % 2 == 1 ? now + 23 : now + 24;
  idle(40);
  busy_toggle = 0;
  check(hold_first == pending_tick + 6, "hold from p + B + 1");
  check(last_switch == expected_switch, $sformatf(
        "switch on tick %0d, expected %0d", last_switch, expected_switch));
  check(hold_ticks == expected_switch - hold_first, "hold until the tick before the switch");
  check(block_ticks == SwitchBlockTicks, "post-switch block of nine ticks");
endtask

// Reset in every state, then an access on the first tick out of reset
task automatic case_reset_in_state();
  logic [31:0] data;
  $display("[%0d] reset in every state", tick);
  for (int s = SIdle; s <= SPendRestore; s++) begin
    enter_state(tb_state_e'(s));
    idle(s * 7);
    #2;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    #1;
    window_until = 0;
    busy_until = 0;
    rst_n = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 16'(hdr("VT_REG_CFG_STATUS"));
    @(posedge clk);
    #1;
    penable = 1'b1;
    @(negedge clk);
    check(pready && !pslverr && prdata == hdr("VT_CFG_STATUS_RESET"), $sformatf(
          "first access after a reset in state %0d", s));
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    rd(staging_addr(ImgRoCtrl), data);
    check(data == DefaultRoCtrl, "staging back to the default image");
    arm_and_wait();
    check(cfg_status[0], "arm after the reset");
  end
endtask

// Staging lock behind a long window
task automatic case_staging_lock();
  longint now;
  code_t checked[ImgWords];
  img_addr_t word = ImgTableBase + 9'd3;
  $display("[%0d] staging lock", tick);
  do_reset();
  wr(16'(hdr("VT_REG_CFG_BOUND")), 32'hFFFF);
  write_staging(8);
  for (int a = 0; a < ImgWords; a++) checked[a] = image[ImgStaging][a];
  arm_and_wait();
  sync_tick(now);
  set_window(now, now + 3000);
  commit_key();
  idle(20);
  wr(staging_addr(word), 32'hDEAD_BEEF, 1);
  wr(staging_addr(ImgMenuCtrl), 32'h0000_00FF, 1);
  wr(16'(hdr("VT_REG_INJ_CTRL")), hdr("VT_INJ_START") | 32'(word), 1);
  check(image[ImgStaging][word] == checked[word], "locked staging written");
  check(cfg_status[2] && cfg_status[7], "pending and locked");
  wait_status(32'h4, 32'h0, 4000, "switch after the window");
  for (int a = 0; a < ImgWords; a++) begin
    check(image[ImgActive][a] == checked[a], $sformatf("applied word 0x%03h differs", a));
  end
  wr(staging_addr(word), 32'hDEAD_BEEF);
endtask

// Arm whose walk meets a staging write refused for the lock
// The write takes its one wait state and delays the walk by one tick, and nothing else changes.
task automatic case_locked_write_in_walk();
  int unsigned walk_ticks[4];
  img_addr_t word = ImgTableBase + 9'd21;
  code_t checked[ImgWords];
  logic [31:0] expected_crc;
  longint arm_tick;
  bit err;
  walk_ticks = '{1, 2, 40, num_defined - 5};
  foreach (walk_ticks[i]) begin
    $display("[%0d] staging write refused for the lock on walk tick %0d", tick, walk_ticks[i]);
    do_reset();
    wr(staging_addr(ImgRoCtrl), 32'h0123_4567 + 32'(i));
    expected_crc = staging_crc();
    for (int a = 0; a < ImgWords; a++) checked[a] = image[ImgStaging][a];
    wr(16'(hdr("VT_REG_CFG_CRC")), expected_crc);
    clear_irq();

    // Arm, then write so that the access tick is walk tick k, w + 1 + k
    @(posedge clk);
    #1;
    apb_write_now(16'(hdr("VT_REG_CFG_CMD")), hdr("VT_CMD_ARM"), err);
    arm_tick = access_tick;
    check(!err, "arm command refused");
    idle(walk_ticks[i] - 1);
    apb_write_now(staging_addr(word), 32'hC0DE_0000 + 32'(i), err);
    check(access_tick == arm_tick + 1 + walk_ticks[i], $sformatf(
          "write placed on w + %0d, expected w + %0d", access_tick - arm_tick,
          1 + walk_ticks[i]));
    check(err && waits == 1, $sformatf(
          "locked staging write: pslverr %0b after %0d wait states, expected 1 after 1", err,
          waits));

    wait_status(32'h3, 32'h1, 2000, "arm with a refused write in the walk");
    check(status_change_tick - arm_tick == num_defined + ArmResultTicks + 1, $sformatf(
          "walk tick %0d: result on w + %0d, expected w + %0d", walk_ticks[i],
          status_change_tick - arm_tick, num_defined + ArmResultTicks + 1));
    idle(2);
    check(error_code() == hdr("VT_ERR_NONE"), $sformatf(
          "walk tick %0d: last error %0d", walk_ticks[i], error_code()));
    check(irq_status() [IrqArmDone] && !irq_status() [IrqArmFail], $sformatf(
          "walk tick %0d: arm-done without arm-fail", walk_ticks[i]));
    expect_reg("VT_REG_CFG_LAST_CRC", '1, expected_crc);
    for (int a = 0; a < ImgWords; a++) begin
      check(image[ImgStaging][a] == checked[a], $sformatf("staging word 0x%03h changed", a));
    end
  end
endtask

// Arm whose walk meets window writes refused without a wait state
// These are answered by the register block and never issued on the configuration bus, so the
// walk keeps its length.
task automatic case_window_refusal_in_walk();
  logic [31:0] expected_crc;
  longint arm_tick;
  logic [15:0] targets[3];
  bit err;
  $display("[%0d] window writes refused for address and image during a walk", tick);
  targets = '{staging_addr(ImgCalCtrl + 9'd1), 16'(hdr("VT_IMG_ACTIVE") + 4 * ImgRoCtrl),
              16'(hdr("VT_IMG_LASTGOOD") + 4 * ImgTableBase)};
  foreach (targets[i]) begin
    do_reset();
    expected_crc = staging_crc();
    wr(16'(hdr("VT_REG_CFG_CRC")), expected_crc);
    @(posedge clk);
    #1;
    apb_write_now(16'(hdr("VT_REG_CFG_CMD")), hdr("VT_CMD_ARM"), err);
    arm_tick = access_tick;
    idle(1);
    apb_write_now(targets[i], 32'h1, err);
    check(err && waits == 0, $sformatf(
          "write to 0x%04h: pslverr %0b after %0d wait states, expected 1 after 0", targets[i],
          err, waits));
    wait_status(32'h3, 32'h1, 2000, "arm with a refused window write in the walk");
    check(status_change_tick - arm_tick == num_defined + ArmResultTicks, $sformatf(
          "write to 0x%04h: result on w + %0d, expected w + %0d", targets[i],
          status_change_tick - arm_tick, num_defined + ArmResultTicks));
    idle(2);
    expect_reg("VT_REG_CFG_LAST_CRC", '1, expected_crc);
  end
endtask

// Scrubber correction against a staging write refused for the lock
// The refused write is placed a few ticks after the scrubber reads a word with a single error,
// which covers the tick of the correction. The correction must land before the scrubber reads
// the word again.
img_addr_t scrub_lock_word;
longint scrub_lock_first = -1;
bit scrub_lock_watch = 0;
bit scrub_lock_stale = 0;
bit scrub_lock_again = 0;
bit scrub_lock_found = 0;
code_t scrub_lock_good;

always @(negedge clk) begin
  if (scrub_lock_watch && cfg.rd && cfg.img == ImgActive && cfg.addr == scrub_lock_word) begin
    if (scrub_lock_first < 0) begin
      scrub_lock_first = tick;
      scrub_lock_found = image[ImgActive][scrub_lock_word] != scrub_lock_good;
    end else begin
      scrub_lock_again = 1;
      scrub_lock_stale = image[ImgActive][scrub_lock_word] != scrub_lock_good;
      scrub_lock_watch = 0;
    end
  end
end

task automatic case_locked_write_scrub();
  bit err;
  int limit;
  scrub_lock_word = ImgTableBase + 9'd12;
  for (int offset = 2; offset <= 8; offset++) begin
    $display("[%0d] locked staging write %0d ticks after a scrubber read", tick, offset);
    do_reset();
    arm_and_wait();
    check(cfg_status[7], "staging locked while armed");
    scrub_lock_good = image[ImgActive][scrub_lock_word];
    inject(ImgActive, scrub_lock_word, 32'h0000_0040, 7'h0);
    check(image[ImgActive][scrub_lock_word] != scrub_lock_good, "single error injected");
    scrub_lock_first = -1;
    scrub_lock_again = 0;
    scrub_lock_stale = 0;
    scrub_lock_watch = 1;
    wait (scrub_lock_first >= 0);
    check(scrub_lock_found, "scrubber read the word before the error was in place");
    @(posedge clk);
    #1;
    while (tick < scrub_lock_first + offset - 1) idle(1);
    apb_write_now(staging_addr(ImgTableBase + 9'd2), 32'h0000_5555, err);
    check(err && waits == 1 && access_tick == scrub_lock_first + offset, $sformatf(
          "locked write on r + %0d: pslverr %0b after %0d wait states", access_tick -
          scrub_lock_first, err, waits));
    limit = 4 * NumEccWords + 100;
    for (int n = 0; n < limit && !scrub_lock_again; n++) @(negedge clk);
    scrub_lock_watch = 0;
    check(scrub_lock_again, "scrubber did not read the word again");
    check(!scrub_lock_stale, $sformatf(
          "offset %0d: word read again before its correction landed", offset));
    check(image[ImgActive][scrub_lock_word] == scrub_lock_good, "word corrected");
    check(scrub_status == 32'h0000_0001, $sformatf(
          "offset %0d: scrub status 0x%08h, expected one correction", offset, scrub_status));
  end
endtask

// INJ_CTRL start into staging next to an arm
// A start is judged by the state on its setup tick. Staging is locked from the arm's command
// tick w + 1, which is the earliest setup tick after the arm's access.
task automatic check_staging_kept(code_t checked[ImgWords], string what);
  int differ = 0;
  for (int a = 0; a < ImgWords; a++) begin
    if (image[ImgStaging][a] != checked[a]) begin
      differ++;
      if (differ <= 2) begin
        check(0, $sformatf("%s: staging word 0x%03h is 0x%010h, expected 0x%010h", what, a,
                           image[ImgStaging][a], checked[a]));
      end
    end
  end
  check(differ == 0, $sformatf("%s: %0d staging words changed", what, differ));
endtask

task automatic case_injection_on_arm();
  img_addr_t words[2];
  logic [31:0] masks[2];
  code_t checked[ImgWords];
  logic [31:0] expected_crc, start;
  longint arm_tick;
  bit err;
  words = '{ImgPuCtrl, ImgMapBase + 9'(NumMapWords - 1)};
  masks = '{32'h0000_0004, 32'h0000_0003};
  for (int from_rmap = 0; from_rmap < 2; from_rmap++) begin
    foreach (words[i]) begin
      string master = from_rmap ? "RMAP" : "APB";
      $display("[%0d] %s injection start into staging word 0x%03h on the arm's command tick",
               tick, master, words[i]);
      do_reset();
      wr(16'(hdr("VT_REG_SCRUB_CTRL")), 0);
      wr(16'(hdr("VT_REG_INJ_DATA")), masks[i]);
      wr(16'(hdr("VT_REG_INJ_CHECK")), 0);
      expected_crc = staging_crc();
      for (int a = 0; a < ImgWords; a++) checked[a] = image[ImgStaging][a];
      wr(16'(hdr("VT_REG_CFG_CRC")), expected_crc);
      clear_irq();
      start = hdr("VT_INJ_START") | (32'(ImgStaging) << hdr("VT_INJ_IMAGE_SHIFT")) |
          32'(words[i]);

      @(posedge clk);
      #1;
      apb_write_now(16'(hdr("VT_REG_CFG_CMD")), hdr("VT_CMD_ARM"), err);
      arm_tick = access_tick;
      if (from_rmap) rmap_write_now(16'(hdr("VT_REG_INJ_CTRL")), start, err);
      else apb_write_now(16'(hdr("VT_REG_INJ_CTRL")), start, err);
      check(setup_tick == arm_tick + 1, $sformatf(
            "start set up on w + %0d, expected the command tick w + 1", setup_tick - arm_tick));
      check(err, "start into staging on the arm's command tick taken");
      idle(12);
      check(!inj_busy, "injection running after a refused start");
      check_staging_kept(checked, "refused start");

      wait_status(32'h3, 32'h1, 2000, "arm after a refused start");
      check(status_change_tick - arm_tick == num_defined + ArmResultTicks, $sformatf(
            "result on w + %0d, expected w + %0d", status_change_tick - arm_tick,
            num_defined + ArmResultTicks));
      idle(2);
      check(irq_status() [IrqArmDone] && !irq_status() [IrqArmFail], "arm-done without arm-fail");
      expect_reg("VT_REG_CFG_LAST_CRC", '1, expected_crc);
      check_staging_kept(checked, "armed image");
    end
  end

  // A start set up as late as the register block allows before the arm is taken, and the
  // injection that it starts runs on the command tick, so the arm is refused as busy
  $display("[%0d] injection start into staging just before an arm", tick);
  do_reset();
  wr(16'(hdr("VT_REG_SCRUB_CTRL")), 0);
  wr(16'(hdr("VT_REG_INJ_DATA")), masks[0]);
  wr(16'(hdr("VT_REG_INJ_CHECK")), 0);
  for (int a = 0; a < ImgWords; a++) checked[a] = image[ImgStaging][a];
  checked[words[0]] = stored(words[0], checked[words[0]] ^ code_t'(masks[0]));
  wr(16'(hdr("VT_REG_CFG_CRC")), staging_crc());
  clear_irq();
  @(posedge clk);
  #1;
  apb_write_now(16'(hdr("VT_REG_INJ_CTRL")),
                hdr("VT_INJ_START") | (32'(ImgStaging) << hdr("VT_INJ_IMAGE_SHIFT")) |
                    32'(words[0]), err);
  check(!err, "start before the arm refused");
  apb_write_now(16'(hdr("VT_REG_CFG_CMD")), hdr("VT_CMD_ARM"), err);
  check(!err, "arm command answered with pslverr");
  idle(12);
  check(error_code() == hdr("VT_ERR_BUSY") && irq_status() [IrqCmdErr],
        "arm during the injection refused as busy");
  check(!cfg_status[7] && !cfg_status[1], "staging unlocked after the refused arm");
  check_staging_kept(checked, "injection before the arm");
endtask

// Rollback timing and a rollback over an uncorrectable last-good word
task automatic case_rollback();
  longint now;
  img_addr_t word = ImgTableBase + 9'd5;
  $display("[%0d] rollback", tick);
  do_reset();
  wr(16'(hdr("VT_REG_SCRUB_CTRL")), 0);
  sync_tick(now);
  set_window(now, now + 400);
  command(hdr("VT_CMD_ROLLBACK"));
  now = done_tick;
  settle();
  wait_status(32'h44, 32'h04, 400, "restore pending");
  $display("  restore pending on w + %0d (E = %0d)", status_change_tick - now, NumEccWords);
  check(status_change_tick - now == NumEccWords + RestorePendingTicks, "last-good walk length");
  wait_status(32'h4, 32'h0, 400, "restore applied");
  check(switches == 1 && epoch == 1, "rollback applied");
  inject(ImgLastGood, word, 32'h0000_0300, 7'h0);
  clear_irq();
  command(hdr("VT_CMD_ROLLBACK"));
  settle();
  wait_status(32'h44, 32'h00, 400, "rollback refused");
  idle(2);
  check(!cfg_status[4], "last-good invalid");
  check(error_code() == hdr("VT_ERR_LASTGOOD_ECC"), "last-good ECC error");
  check(irq_status() [IrqLastGoodEcc] && !irq_status() [IrqCmdErr],
        "last-good interrupt without a command error");
  check(switches == 1, "no switch after a failed check");
  command(hdr("VT_CMD_ROLLBACK"));
  idle(2);
  check(error_code() == hdr("VT_ERR_NO_LASTGOOD"), "rollback without last-good");
endtask

// Double errors in active
task automatic case_fallback();
  longint now;
  code_t lastgood[ImgWords];
  img_addr_t map_word = ImgMapBase;
  $display("[%0d] fallback from a double error in active", tick);
  do_reset();
  wr(16'(hdr("VT_REG_SCRUB_CTRL")), 0);
  arm_and_wait();
  sync_tick(now);
  set_window(now, now + 600);
  commit_key();
  for (int a = 0; a < ImgWords; a++) lastgood[a] = image[ImgLastGood][a];
  clear_irq();
  inject(ImgActive, map_word, 32'h0000_0005, 7'h0);
  idle(2);
  check(cfg_status[5] && cfg_status[6] && !cfg_status[7],
        "fallback check under way, commit cancelled");
  check(irq_status() [IrqActiveEcc], "active ECC interrupt");
  wait_status(32'h44, 32'h00, 2000, "fallback applied");
  idle(2);
  check(irq_status() [IrqFallback] && irq_status() [IrqSwitch], "fallback interrupts");
  check(!cfg_status[5] && cfg_status[4], "flag cleared, last-good valid");
  for (int a = 0; a < ImgWords; a++) begin
    check(image[ImgActive][a] == lastgood[a], $sformatf("restored word 0x%03h", a));
  end

  $display("[%0d] fallback from a table error pulse", tick);
  do_reset();
  wr(16'(hdr("VT_REG_SCRUB_CTRL")), 0);
  idle(12);
  @(posedge clk);
  #1;
  table_derr = 1'b1;
  @(posedge clk);
  #1;
  table_derr = 1'b0;
  wait_status(32'h44, 32'h00, 2000, "fallback applied");
  check(switches == 1 && !cfg_status[5], "table error fell back");

  $display("[%0d] double error in active without last-good", tick);
  do_reset();
  wr(16'(hdr("VT_REG_SCRUB_CTRL")), 0);
  inject(ImgLastGood, ImgTableBase, 32'h0000_0003, 7'h0);
  command(hdr("VT_CMD_ROLLBACK"));
  settle();
  wait_status(32'h50, 32'h00, 400, "last-good invalid");
  clear_irq();
  inject(ImgActive, map_word, 32'h0000_0005, 7'h0);
  idle(20);
  check(cfg_status[5] && !cfg_status[6] && !cfg_status[2], "flag set without a fallback");
  check(irq_status() [IrqActiveEcc] && !irq_status() [IrqFallback], "active ECC interrupt only");
  check(switches == 0, "no switch without last-good");

  $display("[%0d] commit from a flagged active", tick);
  arm_and_wait();
  commit_key();
  idle(20);
  check(switches == 1, "commit applied");
  check(!cfg_status[4] && !cfg_status[5],
        "last-good invalid and the flag cleared after the commit");
  check(tb_decode(image[ImgLastGood][map_word], read_waits) == 2,
        "corrupt image kept as last-good");
endtask

// Scrubber corrections
task automatic case_scrub_fix();
  img_addr_t active_word = ImgMapBase + 9'(NumMapWords - 1);
  img_addr_t lastgood_word = ImgTableBase + 9'd7;
  code_t active_good, lastgood_good;
  $display("[%0d] scrubber corrections", tick);
  do_reset();
  active_good   = image[ImgActive][active_word];
  lastgood_good = image[ImgLastGood][lastgood_word];
  clear_irq();
  inject(ImgActive, active_word, 32'h0000_0010, 7'h0);
  inject(ImgLastGood, lastgood_word, 32'h0, 7'h04);
  check(image[ImgActive][active_word] != active_good, "single error injected");
  wait_status(32'h0, 32'h0, 1, "");
  for (int n = 0; n < 2000 && scrub_status[15:0] < 2; n++) @(negedge clk);
  check(scrub_status == 32'h0000_0002, $sformatf("scrub status 0x%08h", scrub_status));
  check(image[ImgActive][active_word] == active_good, "active word corrected");
  check(image[ImgLastGood][lastgood_word] == lastgood_good, "last-good check bits corrected");
  idle(2);
  check(irq_status() [IrqScrubFix], "scrub-fix interrupt");
  check(cfg_status[4] && !cfg_status[5], "single errors leave the flags alone");
endtask

// A switch in the middle of a scrubber read-modify-write
longint scrub_read_tick;
img_addr_t scrub_watch;
img_sel_e scrub_watch_img = ImgActive;
bit scrub_armed_watch;
int scrub_switch_offset;

always @(negedge clk) begin
  if (scrub_armed_watch && cfg.rd && cfg.img == scrub_watch_img && cfg.addr == scrub_watch) begin
    scrub_read_tick = tick;
    window_until = tick + scrub_switch_offset;
    scrub_armed_watch = 0;
  end
end

task automatic case_scrub_switch();
  longint now;
  img_addr_t word = ImgTableBase + 9'd20;
  $display("[%0d] switch against a scrubber read-modify-write", tick);
  for (int offset = 1; offset <= 5; offset++) begin
    do_reset();
    wr(staging_addr(word), 32'h7777_0000 + 32'(offset));
    arm_and_wait();
    sync_tick(now);
    set_window(now, now + 1_000_000);
    commit_key();
    inject(ImgActive, word, 32'h0000_0008, 7'h0);
    scrub_watch = word;
    scrub_switch_offset = offset;
    scrub_armed_watch = 1;
    wait_status(32'h4, 32'h0, 2000, "switch");
    idle(8);
    check(last_switch == scrub_read_tick + offset, $sformatf(
          "switch %0d ticks after the scrub read", offset));
    check(image[ImgActive][word] == tb_encode(32'h7777_0000 + 32'(offset)), $sformatf(
          "offset %0d: old word landed in the new image", offset));
    idle(400);
    check(scrub_status[15:0] == 1, "only the last-good copy of the old word is corrected");
    check(image[ImgLastGood][word] == tb_encode(DefaultTableWord), "last-good copy corrected");
    check(image[ImgActive][word] == tb_encode(32'h7777_0000 + 32'(offset)), "active word kept");
  end

  // A last-good double error read before a commit says nothing about the new last-good
  $display("[%0d] switch against a last-good scrub result", tick);
  for (int offset = 1; offset <= 3; offset++) begin
    do_reset();
    arm_and_wait();
    sync_tick(now);
    set_window(now, now + 1_000_000);
    commit_key();
    inject(ImgLastGood, word, 32'h0000_0018, 7'h0);
    scrub_watch = word;
    scrub_watch_img = ImgLastGood;
    scrub_switch_offset = offset;
    scrub_armed_watch = 1;
    wait_status(32'h4, 32'h0, 2000, "switch");
    scrub_watch_img = ImgActive;
    idle(400);
    check(last_switch == scrub_read_tick + offset, "switch placed after the last-good read");
    check(cfg_status[4] && !irq_status() [IrqLastGoodEcc], $sformatf(
          "offset %0d: stale last-good error invalidated the new last-good", offset));
    check(scrub_status[31:16] == 0, "stale uncorrectable word counted");
  end
endtask

// Interrupt status against a clear on the same tick
task automatic case_irq();
  longint now;
  $display("[%0d] interrupt status", tick);
  do_reset();
  wr(16'(hdr("VT_REG_IRQ_ENABLE")), hdr("VT_IRQ_STROBE"));
  sync_tick(now);
  strobe_at = now + 1;
  idle(4);
  check(irq_status() == hdr("VT_IRQ_STROBE"), "strobe interrupt");
  check(irq, "irq_o follows status and enable");
  sync_tick(now);
  strobe_at = now + 2;
  wr(16'(hdr("VT_REG_IRQ_STATUS")), hdr("VT_IRQ_STROBE"));
  check(done_tick == now + 2, "clear placed on the strobe tick");
  idle(2);
  check(irq_status() == hdr("VT_IRQ_STROBE"), "set wins over a clear on the same tick");
  wr(16'(hdr("VT_REG_IRQ_STATUS")), hdr("VT_IRQ_STROBE"));
  idle(2);
  check(irq_status() == 0 && !irq, "clear");
endtask

// Injection handshake and the longest image access
task automatic case_injection();
  logic [31:0] data;
  img_addr_t word = ImgTableBase + 9'd40;
  code_t original;
  $display("[%0d] injection", tick);
  do_reset();
  wr(16'(hdr("VT_REG_SCRUB_CTRL")), 0);
  wr(16'(hdr("VT_REG_INJ_DATA")), 32'h8000_0001);
  wr(16'(hdr("VT_REG_INJ_CHECK")), 32'h41);
  original = image[ImgActive][word];
  wr(16'(hdr("VT_REG_INJ_CTRL")), hdr("VT_INJ_START") | (32'(ImgActive) << 12) | 32'(word));
  rd(16'(hdr("VT_REG_INJ_CTRL")), data);
  check(data[31] && data[8:0] == word && data[13:12] == ImgActive, "injection running");
  idle(8);
  rd(16'(hdr("VT_REG_INJ_CTRL")), data);
  check(!data[31], "injection done");
  check(image[ImgActive][word] == (original ^ {7'h41, 32'h8000_0001}), "raw word flipped");
  wr(16'(hdr("VT_REG_INJ_CTRL")), hdr("VT_INJ_START") | (32'(ImgLastGood) << 12) | 32'(word));
  wr(16'(hdr("VT_REG_INJ_CTRL")), hdr("VT_INJ_START") | 32'(word), 1);
  rd(staging_addr(ImgRoCtrl), data);
  $display("  image read behind an injection: %0d wait states", waits);
  check(waits <= 8, "wait states after an injection");
  wr(16'(hdr("VT_REG_INJ_CTRL")), hdr("VT_INJ_START") | 32'(ImgRoCtrl));
  rd(staging_addr(ImgRoCtrl), data);
  $display("  image read right behind an injection start: %0d wait states", waits);
  check(data == ((DefaultRoCtrl ^ 32'h8000_0001) & field_mask(ImgRoCtrl)), "plain word injection");
endtask

// A switch between an injection's read and its write
// The copy wins over the injection's write into active or last-good, so the word on the tick
// after the switch is the copied word, and the injection then applies to the copied word.
typedef enum int {
  RCommitActive,
  RCommitLastGood,
  RRollbackActive
} tb_restart_e;

bit inj_watch_read = 0;
bit inj_watch_rest = 0;
img_sel_e inj_watch_img = ImgActive;
img_addr_t inj_watch_addr = '0;
int inj_switch_offset;
longint inj_read_tick, inj_switch_tick, inj_write_tick, inj_done_tick;
code_t inj_after_switch;
int inj_restarts;

always @(negedge clk) begin
  if (inj_watch_read && cfg.rd && cfg.img == inj_watch_img && cfg.addr == inj_watch_addr) begin
    inj_read_tick = tick;
    window_until = tick + inj_switch_offset;
    inj_watch_read = 0;
    inj_watch_rest = 1;
  end else if (inj_watch_rest) begin
    if (cfg.commit || cfg.restore) inj_switch_tick = tick;
    if (inj_switch_tick >= 0 && tick == inj_switch_tick + 1) begin
      inj_after_switch = image[inj_watch_img][inj_watch_addr];
    end
    if (cfg.wr && cfg.img == inj_watch_img && cfg.addr == inj_watch_addr &&
        inj_write_tick < 0) begin
      inj_write_tick = tick;
    end
    if (!inj_busy && inj_done_tick < 0) inj_done_tick = tick;
  end
  if (rst_n && u_cfg.inj_restart) inj_restarts++;
end

task automatic case_injection_restart();
  longint now, access;
  logic [31:0] data;
  code_t copied, old_word, mask;
  img_addr_t word = ImgTableBase + 9'd33;
  logic [31:0] data_mask = 32'h0100_0010;
  logic [6:0] check_mask = 7'h21;
  int polls;
  $display("[%0d] injection restarted by a switch", tick);
  mask = {check_mask, data_mask};
  inj_restarts = 0;
  for (int kind = RCommitActive; kind <= RRollbackActive; kind++) begin
    for (int offset = 1; offset <= 4; offset++) begin
      tb_restart_e restart_kind = tb_restart_e'(kind);
      img_sel_e target = restart_kind == RCommitLastGood ? ImgLastGood : ImgActive;
      do_reset();
      wr(16'(hdr("VT_REG_SCRUB_CTRL")), 0);
      wr(staging_addr(word), 32'h5A00_0000 + 32'(16 * kind + offset));
      arm_and_wait();
      if (restart_kind != RCommitActive) begin
        // Commit at once, so that active and last-good differ
        commit_key();
        idle(2);
        check(switches == 1, "first commit");
      end
      if (restart_kind == RRollbackActive) begin
        // Hold the restore of the old image behind a window
        sync_tick(now);
        set_window(now, now + 1_000_000);
        command(hdr("VT_CMD_ROLLBACK"));
        settle();
        wait_status(32'h44, 32'h04, 1000, "restore pending");
        copied = image[ImgLastGood][word];
      end else begin
        // Hold the commit behind a window
        if (restart_kind == RCommitLastGood) begin
          wr(staging_addr(word), 32'h5B00_0000 + 32'(offset));
          arm_and_wait();
        end
        sync_tick(now);
        set_window(now, now + 1_000_000);
        commit_key();
        idle(3);
        check(cfg_status[2], "commit pending");
        copied = target == ImgActive ? image[ImgStaging][word] : image[ImgActive][word];
      end
      old_word = image[target][word];
      check(copied != old_word, "the copy changes the word");
      wr(16'(hdr("VT_REG_INJ_DATA")), data_mask);
      wr(16'(hdr("VT_REG_INJ_CHECK")), 32'(check_mask));

      // Start the injection and place the switch a few ticks after its read
      inj_watch_img = target;
      inj_watch_addr = word;
      inj_switch_offset = offset;
      inj_read_tick = -1;
      inj_switch_tick = -1;
      inj_write_tick = -1;
      inj_done_tick = -1;
      inj_watch_read = 1;
      wr(16'(hdr("VT_REG_INJ_CTRL")), hdr("VT_INJ_START") | (32'(target) << hdr(
         "VT_INJ_IMAGE_SHIFT")) | 32'(word));
      access = access_tick;
      polls = 0;
      do begin
        rd(16'(hdr("VT_REG_INJ_CTRL")), data);
        polls++;
      end while (data[31] && polls < 20);
      idle(4);
      inj_watch_rest = 0;
      inj_watch_read = 0;
      $display("  %s, switch on read + %0d: read a + %0d, switch a + %0d, write a + %0d, %s",
               restart_kind.name(), offset, inj_read_tick - access, inj_switch_tick - access,
               inj_write_tick - access, $sformatf("done a + %0d", inj_done_tick - access));
      check(!data[31], "injection done");
      check(inj_read_tick >= 0 && switches == (restart_kind == RCommitActive ? 1 : 2) &&
            inj_switch_tick == inj_read_tick + offset, $sformatf(
            "offset %0d: switch not placed after the injection's read", offset));
      check(inj_write_tick > inj_switch_tick, $sformatf(
            "offset %0d: injection written on tick %0d, not after the switch on tick %0d",
            offset,
            inj_write_tick,
            inj_switch_tick
            ));
      check(inj_after_switch == copied, $sformatf(
            "%s offset %0d: word after the switch 0x%010h, copied 0x%010h",
            restart_kind.name(),
            offset,
            inj_after_switch,
            copied
            ));
      check(image[target][word] == (copied ^ mask), $sformatf(
            "%s offset %0d: word 0x%010h after the injection, expected 0x%010h",
            restart_kind.name(),
            offset,
            image[target][word],
            copied ^ mask
            ));
    end
  end
  $display("  %0d restarts", inj_restarts);
  check(inj_restarts > 0, "no injection was restarted");
endtask

task automatic run_cases();
  case_reset_values();
  case_apb_errors();
  case_image_access();
  case_arm_commit();
  case_arm_failures();
  case_command_matrix();
  case_commit_window_edge();
  case_disarm_race();
  case_bound();
  case_busy_toggle();
  case_reset_in_state();
  case_staging_lock();
  case_locked_write_in_walk();
  case_window_refusal_in_walk();
  case_locked_write_scrub();
  case_injection_on_arm();
  case_rollback();
  case_fallback();
  case_scrub_fix();
  case_scrub_switch();
  case_irq();
  case_injection();
  case_injection_restart();
  case_monitor_registers();
  case_monitor_windows();
  case_proposal_single();
  case_proposal_burst();
  case_proposal_locked();
  case_proposal_arm_race();
  case_proposal_apb_race();
  case_class_limits_readback();
  case_upset_flags();
  case_upset_saturation();
  case_upset_cells();
  case_injection_copies();
  case_proposal_one_copy();
endtask
