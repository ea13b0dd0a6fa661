// Configuration path testbench


module tb;
  import vt_pkg::*;

`ifdef VT_BUILD_SMALL
  import "DPI-C" function int unsigned vt_hdr_small(
    input string name,
    output int found
  );
  function automatic int unsigned hdr_lookup(string name, output int found);
    return vt_hdr_small(name, found);
  endfunction
`else
  import "DPI-C" function int unsigned vt_hdr_large(
    input string name,
    output int found
  );
  function automatic int unsigned hdr_lookup(string name, output int found);
    return vt_hdr_large(name, found);
  endfunction
`endif

  localparam int unsigned NumUnits = 8;
  localparam int unsigned ChannelWidth = $clog2(NumLines);
  localparam int unsigned MonAnswerTicks = 5;
  localparam int unsigned WatchdogTicks = 400_000;

  // Clock, reset and tick count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint tick = 0;
  int errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tick <= 0;
    else tick <= tick + 1;
  end

  initial begin
    #(WatchdogTicks * 10);
    $fatal(1, "watchdog expired at tick %0d", tick);
  end

  function automatic int unsigned hdr(string name);
    int found;
    int unsigned value;
    value = hdr_lookup(name, found);
    if (found == 0) $fatal(1, "header constant %s missing", name);
    return value;
  endfunction

  task automatic check(bit ok, string what);
    if (!ok) begin
      errors++;
      $error("tick %0d: %s", tick, what);
    end
  endtask

  // Hsiao (39,32) code written from the specification
  function automatic logic [6:0] tb_check_bits(logic [31:0] data);
    logic [6:0] check = '0;
    int unsigned n = 0;
    for (int unsigned value = 0; value < 128 && n < 32; value++) begin
      if ($countones(value) == 3) begin
        if (data[n]) check ^= value[6:0];
        n++;
      end
    end
    return check;
  endfunction

  function automatic code_t tb_encode(logic [31:0] data);
    return {tb_check_bits(data), data};
  endfunction

  // Returns 0 ok, 1 single, 2 double, with the corrected data
  function automatic int tb_decode(code_t code, output logic [31:0] data);
    logic [6:0] syndrome;
    int unsigned n = 0;
    syndrome = code[38:32] ^ tb_check_bits(code[31:0]);
    data = code[31:0];
    if (syndrome == 0) return 0;
    if ($countones(syndrome) == 1) return 1;
    for (int unsigned value = 0; value < 128 && n < 32; value++) begin
      if ($countones(value) == 3) begin
        if (syndrome == value[6:0]) begin
          data[n] = ~data[n];
          return 1;
        end
        n++;
      end
    end
    return 2;
  endfunction

  // CRC-32 of IEEE 802.3, byte by byte
  function automatic logic [31:0] crc_bytes(logic [31:0] crc, logic [31:0] word);
    for (int b = 0; b < 4; b++) begin
      crc ^= 32'(word[8*b+:8]);
      for (int k = 0; k < 8; k++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return crc;
  endfunction

  // Image size of each build and its tower enable mask, which is also the default word
`ifdef VT_BUILD_SMALL
  localparam int unsigned SpecImageWords = 188;
  localparam int unsigned SpecEccWords = 132;
  localparam int unsigned SpecDistClasses = 2;
  localparam logic [31:0] SpecRoTowers = 32'h0000_000F;
`else
  localparam int unsigned SpecImageWords = 321;
  localparam int unsigned SpecEccWords = 176;
  localparam int unsigned SpecDistClasses = 9;
  localparam logic [31:0] SpecRoTowers = 32'h0000_FFFF;
`endif

  // Image word ownership and stored fields of the unit models
  function automatic int owner(img_addr_t addr);
    if (addr == ImgRoCtrl || addr == ImgRoTowers) return 4;
    if (addr == ImgPuCtrl) return 5;
    if (addr == ImgAcdCtrl || img_in_range(addr, ImgMapBase, NumMapWords)) return 2;
    if (addr == ImgMenuCtrl || img_in_range(
            addr, ImgEngineBase, NumEngines
        ) || img_in_range(
            addr, ImgTableBase, NumTableWords
        ))
      return 3;
    if (img_in_range(addr, ImgTrkBase, NumTowers)) return 1;
    if (addr == ImgL2Ctrl || img_in_range(addr, ImgL2LimitBase, NumDistClasses)) return 6;
    if (addr == ImgCalThreshold || addr == ImgCalCtrl) return 7;
    if (img_is_defined(addr)) return 0;
    return -1;
  endfunction

  function automatic logic [31:0] field_mask(img_addr_t addr);
    int unsigned lines;
    if (!img_is_defined(addr)) return '0;
    if (img_is_ecc(addr)) return '1;
    if (addr == ImgRoCtrl) return 32'hFFFF_FFFF;
    if (addr == ImgRoTowers) return SpecRoTowers;
    if (addr == ImgPuCtrl) return 32'h0000_03FF;
    if (addr == ImgAcdCtrl) return 32'h0000_007F;
    if (addr == ImgMenuCtrl) return 32'h0000_FFFF;
    if (addr == ImgL2Ctrl) return 32'h000F_FFFF;
    if (img_in_range(addr, ImgL2LimitBase, NumDistClasses)) return 32'h0000_0F0F;
    if (img_in_range(addr, ImgInClassBase, NumInClasses)) return 32'h001F_F7FF;
    if (addr == ImgCalThreshold) return 32'hFFFF_FFFF;
    if (addr == ImgCalCtrl) return 32'hFFFF_7FF3;
    if (img_in_range(addr, ImgTrkBase, NumTowers)) return 32'h000F_0000 | ((32'd1 << NumPairs) - 1);
    if (img_in_range(addr, ImgEngineBase, NumEngines)) return 32'h07FF_FFFF;
    if (img_in_range(addr, ImgMaskBase, NumMaskWords)) begin
      lines = NumLines - 32 * (addr - ImgMaskBase);
      return lines >= 32 ? '1 : (32'd1 << lines) - 1;
    end
    lines = NumLines - 8 * (addr - ImgDelayBase);
    return lines >= 8 ? '1 : (32'd1 << (4 * lines)) - 1;
  endfunction

  function automatic logic [31:0] default_word(img_addr_t addr);
    if (addr == ImgRoCtrl) return DefaultRoCtrl;
    if (addr == ImgPuCtrl) return DefaultPuCtrl;
    if (addr == ImgAcdCtrl) return DefaultAcdCtrl;
    if (addr == ImgMenuCtrl) return DefaultMenuCtrl;
    if (addr == ImgL2Ctrl) return DefaultL2Ctrl;
    if (addr == ImgRoTowers) return SpecRoTowers;
    if (img_in_range(addr, ImgL2LimitBase, NumDistClasses)) return DefaultL2Limit;
    if (img_in_range(addr, ImgInClassBase, NumInClasses)) return DefaultInClass;
    if (addr == ImgCalThreshold) return 32'h0000_0000;
    if (addr == ImgCalCtrl) return 32'h0100_1000;
    if (img_in_range(addr, ImgTrkBase, NumTowers)) return DefaultTrkCtrl;
    if (img_in_range(addr, ImgEngineBase, NumEngines)) return DefaultEngineCtrl;
    if (img_in_range(addr, ImgTableBase, NumTableWords)) return DefaultTableWord;
    if (img_in_range(addr, ImgMapBase, NumMapWords)) return DefaultMapWord;
    return '0;
  endfunction

  function automatic code_t stored(img_addr_t addr, code_t raw);
    if (img_is_ecc(addr)) return raw;
    return code_t'(raw[31:0] & field_mask(addr));
  endfunction

  // Banked unit models: three images, two-tick read answers, copy on the switch
  cfg_bus_t cfg;
  code_t image[3][ImgWords];
  code_t answer_1[NumUnits];
  code_t answer_2[NumUnits];
  logic map_derr;
  logic table_derr = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int a = 0; a < ImgWords; a++) begin
        for (int i = 0; i < 3; i++) begin
          image[i][a] = img_is_ecc(img_addr_t'(a)) ? tb_encode(default_word(img_addr_t'(a))) :
              stored(img_addr_t'(a), code_t'(default_word(img_addr_t'(a))));
        end
      end
      for (int u = 0; u < NumUnits; u++) begin
        answer_1[u] <= '0;
        answer_2[u] <= '0;
      end
      map_derr <= 1'b0;
    end else begin
      begin
        logic [31:0] unused_data;
        logic derr;
        derr = 1'b0;
        for (int m = 0; m < NumMapWords; m++) begin
          derr |= tb_decode(image[ImgActive][int'(ImgMapBase)+m], unused_data) == 2;
        end
        map_derr <= derr;
      end
      for (int u = 0; u < NumUnits; u++) begin
        answer_1[u] <= (cfg.rd && cfg.img != 2'd3 && owner(
            cfg.addr
        ) == u) ? image[cfg.img][cfg.addr] : '0;
        answer_2[u] <= answer_1[u];
      end
      if (cfg.commit) begin
        if (cfg.wr && cfg.img != ImgStaging) $error("image write on a commit tick");
        for (int a = 0; a < ImgWords; a++) begin
          image[ImgLastGood][a] = image[ImgActive][a];
          image[ImgActive][a]   = image[ImgStaging][a];
        end
      end else if (cfg.restore) begin
        if (cfg.wr && cfg.img != ImgStaging) $error("image write on a restore tick");
        for (int a = 0; a < ImgWords; a++) image[ImgActive][a] = image[ImgLastGood][a];
      end
      // Let a write of one copy leave the vote of a plain word as it was
      if (cfg.wr && cfg.img != 2'd3 && owner(
              cfg.addr
          ) >= 0 && !((cfg.commit || cfg.restore) && cfg.img != ImgStaging) &&
          (img_is_ecc(cfg.addr) || $countones(cfg.copies) >= 2)) begin
        image[cfg.img][cfg.addr] = stored(cfg.addr, cfg.wdata);
      end
    end
  end

  // Quiet flags, driven just after the edge that starts each tick
  logic menu_busy = 1'b0;
  logic ro_window = 1'b0;
  longint window_from = 0;
  longint window_until = 0;
  longint busy_from = 0;
  longint busy_until = 0;
  bit busy_toggle = 0;
  logic strobe = 1'b0;
  longint strobe_at = -1;

  always @(posedge clk) begin
    #1;
    ro_window = tick >= window_from && tick < window_until;
    menu_busy = (tick >= busy_from && tick < busy_until) || (busy_toggle && tick % 2 == 0);
    strobe = tick == strobe_at;
  end

  // Rate monitor side: proposals and the read port of the closed banks
  logic prop_offer = 1'b0;
  bit prop_obey_lock = 1;
  logic [ChannelWidth-1:0] prop_channel = '0;
  logic prop_valid, prop_ready, lock;
  longint prop_handshakes = 0;
  longint prop_last_handshake = -1;
  logic mon_detect_enable;
  logic [NumInClasses-1:0][CounterWidth-1:0] mon_threshold;
  logic [CounterWidth-1:0] mon_prop_count;
  logic mon_rd_req;
  logic [11:0] mon_rd_addr;
  logic mon_rd_ready;
  logic [31:0] mon_rd_data;
  logic [MonAnswerTicks-1:0] mon_pipe_valid;
  logic [11:0] mon_pipe_addr[MonAnswerTicks];
  longint mon_requests = 0;
  longint mon_last_request = -1;
  logic [11:0] mon_last_addr = '0;

  // Offer like the monitor's detector, which withdraws while staging is locked
  assign prop_valid = prop_offer && !(prop_obey_lock && lock);

  always @(negedge clk) begin
    if (rst_n && prop_valid && prop_ready) begin
      prop_handshakes++;
      prop_last_handshake = tick;
    end
  end

  // Counter of a closed bank as the model returns it, zero past the engine words
  function automatic logic [31:0] mon_word(logic [11:0] addr);
    if (32'(addr[10:0]) >= NumLines + 2 * NumEngines) return '0;
    return {8'h4D, 3'd0, addr[11], 9'd0, addr[10:0]} ^ 32'h0055_0000;
  endfunction

  // Answer every read five ticks after its request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_pipe_valid <= '0;
      for (int k = 0; k < MonAnswerTicks; k++) mon_pipe_addr[k] <= '0;
    end else begin
      mon_pipe_valid <= {mon_pipe_valid[MonAnswerTicks-2:0], mon_rd_req};
      mon_pipe_addr[0] <= mon_rd_addr;
      for (int k = 1; k < MonAnswerTicks; k++) mon_pipe_addr[k] <= mon_pipe_addr[k-1];
    end
  end

  assign mon_rd_ready = mon_pipe_valid[MonAnswerTicks-1];
  assign mon_rd_data = mon_rd_ready ? mon_word(mon_pipe_addr[MonAnswerTicks-1]) : 32'hDEAD_0000;
  assign mon_prop_count = 32'h5000_0000 + 32'(tick);

  always @(negedge clk) begin
    if (rst_n && mon_rd_req) begin
      mon_requests++;
      mon_last_request = tick;
      mon_last_addr = mon_rd_addr;
    end
  end

  // Staging never changes by a write issued while it is locked
  logic lock_before = 1'b0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (cfg.wr && cfg.img == ImgStaging) begin
        check(!lock_before, $sformatf("staging word 0x%03h written while locked", cfg.addr));
      end
      lock_before = lock;
    end else begin
      lock_before = 1'b0;
    end
  end

  // Unit upset flags, driven just after the edge like the quiet flags
  unit_upsets_t upsets = '0;
  logic own_upset = 1'b0;

  // Upset flags, count and interrupt of the specification
  // A unit flag is already registered once, the master's own flag follows its copies by one
  // tick, and the gathered flags are registered once more. own_upset is high while the bench
  // holds a copy of one of the master's cells away from the vote.
  localparam int unsigned UpsetCountMax = 65_535;

  logic own_flag_model;
  upset_flags_t flags_model, flags_before_model, flags_rise_model;
  int unsigned count_model;
  logic upset_irq_model;
  int upset_errors = 0;

  assign flags_rise_model = flags_model & ~flags_before_model;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_flag_model <= 1'b0;
      flags_model <= '0;
      flags_before_model <= '0;
      count_model <= 0;
      upset_irq_model <= 1'b0;
    end else begin
      own_flag_model <= own_upset;
      flags_model <= {own_flag_model, upsets};
      flags_before_model <= flags_model;
      count_model <= count_model + $countones(flags_rise_model) > UpsetCountMax ? UpsetCountMax :
          count_model + $countones(flags_rise_model);
      upset_irq_model <= flags_rise_model != '0;
    end
  end

  // Check the flags, the count and the interrupt source on every tick
  always @(negedge clk) begin
    if (rst_n && (upset_flags !== flags_model || 32'(upset_count) !== count_model ||
                  cfg_irq[IrqUpset] !== upset_irq_model)) begin
      upset_errors++;
      if (upset_errors <= 8) begin
        check(0, $sformatf("upset flags 0x%06h count %0d interrupt %b, expected 0x%06h %0d %b",
                           upset_flags, upset_count, cfg_irq[IrqUpset], flags_model, count_model,
                           upset_irq_model));
      end else begin
        errors++;
      end
    end
  end

  // Check the copy mask of every bus operation
  // Only the write of an injection started with a mask other than 0 and 7 names fewer copies.
  copy_mask_t inj_copies_expect = AllCopies;
  img_sel_e inj_img_expect = ImgStaging;
  img_addr_t inj_addr_expect = '0;
  int masked_writes = 0;

  always @(negedge clk) begin
    if (rst_n && (cfg.wr || cfg.rd || cfg.commit || cfg.restore) && cfg.copies != AllCopies) begin
      masked_writes++;
      check(cfg.wr && cfg.copies == inj_copies_expect && cfg.img == inj_img_expect &&
            cfg.addr == inj_addr_expect, $sformatf(
            "bus names copies %b (wr %b, image %0d, word 0x%03h), expected all or %b", cfg.copies,
            cfg.wr, cfg.img, cfg.addr, inj_copies_expect));
    end
  end

  // Devices under test
  logic [15:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic pready, pslverr, irq;
  reg_access_t rmap_req = '0;
  reg_answer_t rmap_ans;
  logic [31:0] prdata;
  img_access_t img_req;
  logic img_ack, img_err, cmd_valid, key_valid, scrub_enable, inj_start, inj_busy, block, hold;
  logic [31:0] img_rdata, cmd, key, crc_expected, inj_data, cfg_status, last_crc, scrub_status;
  logic [31:0] fly_period;
  logic [15:0] bound;
  logic [6:0] inj_check;
  img_addr_t inj_addr;
  img_sel_e inj_img;
  copy_mask_t inj_copies;
  logic [IrqUpset:0] cfg_irq;
  upset_flags_t upset_flags;
  logic [UpsetCountWidth-1:0] upset_count;
  epoch_t epoch;
  snapshot_t snap_last, snap_prev;

  // Give every snapshot word its own value, so that a misplaced word shows
  always_comb begin
    snap_last.strobe_time = 64'h1111_2222_3333_4444;
    snap_last.live        = 32'h5100_0002;
    snap_last.dead_window = 32'h5100_0003;
    snap_last.dead_busy   = 32'h5100_0004;
    snap_last.dead_fifo   = 32'h5100_0005;
    snap_last.dead_config = 32'h5100_0006;
    snap_last.lost_window = 32'h5100_0007;
    snap_last.lost_busy   = 32'h5100_0008;
    snap_last.lost_fifo   = 32'hA5A5_0001;
    snap_last.filtered    = 32'h5100_000A;
    snap_prev.strobe_time = 64'h2222_0001_2222_0000;
    snap_prev.live        = 32'h0BAD_F00D;
    snap_prev.dead_window = 32'h5200_0003;
    snap_prev.dead_busy   = 32'h5200_0004;
    snap_prev.dead_fifo   = 32'h5200_0005;
    snap_prev.dead_config = 32'h5200_0006;
    snap_prev.lost_window = 32'h5200_0007;
    snap_prev.lost_busy   = 32'h5200_0008;
    snap_prev.lost_fifo   = 32'h5200_0009;
    snap_prev.filtered    = 32'h5200_000A;
  end

  // Word of a snapshot set in register order
  function automatic logic [31:0] snap_word(snapshot_t snap, int unsigned index);
    logic [31:0] words[NumSnapWords];
    words = '{
        snap.strobe_time[31:0],
        snap.strobe_time[63:32],
        snap.live,
        snap.dead_window,
        snap.dead_busy,
        snap.dead_fifo,
        snap.dead_config,
        snap.lost_window,
        snap.lost_busy,
        snap.lost_fifo,
        snap.filtered
    };
    return words[index];
  endfunction

  vt_regs u_regs (
      .clk_i(clk),
      .rst_ni(rst_n),
      .paddr_i(paddr),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(3'b000),
      .pready_o(pready),
      .prdata_o(prdata),
      .pslverr_o(pslverr),
      .irq_o(irq),
      .time_i({32'hCAFE_0000 + 32'(tick), 32'(tick)}),
      .flywheel_i(1'b1),
      .snap_count_i(32'd7),
      .strobe_i(strobe),
      .flywheel_strobe_i(1'b0),
      .fly_period_o(fly_period),
      .snap_last_i(snap_last),
      .snap_prev_i(snap_prev),
      .seq_i(32'd42),
      .msg_level_i(4'd3),
      .rec_level_i(4'd2),
      .img_req_o(img_req),
      .img_ack_i(img_ack),
      .img_err_i(img_err),
      .img_rdata_i(img_rdata),
      .cmd_valid_o(cmd_valid),
      .cmd_o(cmd),
      .key_valid_o(key_valid),
      .key_o(key),
      .crc_expected_o(crc_expected),
      .bound_o(bound),
      .scrub_enable_o(scrub_enable),
      .inj_start_o(inj_start),
      .inj_data_o(inj_data),
      .inj_check_o(inj_check),
      .inj_addr_o(inj_addr),
      .inj_img_o(inj_img),
      .inj_copies_o(inj_copies),
      .inj_busy_i(inj_busy),
      .cfg_status_i(cfg_status),
      .lock_i(lock),
      .cfg_last_crc_i(last_crc),
      .scrub_status_i(scrub_status),
      .cfg_irq_i(cfg_irq),
      .upset_flags_i(upset_flags),
      .upset_count_i(upset_count),
      .cal_link_up_i(1'b0),
      .cal_sum_i('0),
      .cal_bad_count_i('0),
      .cal_loss_count_i('0),
      .cal_event_i(1'b0),
      .mon_detect_enable_o(mon_detect_enable),
      .mon_threshold_o(mon_threshold),
      .mon_prop_count_i(mon_prop_count),
      .mon_rd_req_o(mon_rd_req),
      .mon_rd_addr_o(mon_rd_addr),
      .mon_rd_ready_i(mon_rd_ready),
      .mon_rd_data_i(mon_rd_data),
      .spw_cfg_o(),
      .spw_status_i('0),
      .spw_events_i('0),
      .spw_abandon_i(1'b0),
      .spw_tc_cfg_o(),
      .spw_tc_status_i('0),
      .spw_tc_events_i('0),
      .rmap_req_i(rmap_req),
      .rmap_ans_o(rmap_ans),
      .rmap_cfg_o(),
      .rmap_result_i('0),
      .rmap_events_i('0)
  );

  vt_cfg u_cfg (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cfg_o(cfg),
      .in_rdata_i(answer_2[0]),
      .trk_rdata_i(answer_2[1]),
      .acd_rdata_i(answer_2[2]),
      .menu_rdata_i(answer_2[3]),
      .ro_rdata_i(answer_2[4]),
      .pu_rdata_i(answer_2[5]),
      .l2_rdata_i(answer_2[6]),
      .cal_rdata_i(answer_2[7]),
      .menu_busy_i(menu_busy),
      .ro_window_i(ro_window),
      .map_derr_i(map_derr),
      .table_derr_i(table_derr),
      .upsets_i(upsets),
      .block_o(block),
      .hold_o(hold),
      .epoch_o(epoch),
      .img_req_i(img_req),
      .img_ack_o(img_ack),
      .img_err_o(img_err),
      .img_rdata_o(img_rdata),
      .cmd_valid_i(cmd_valid),
      .cmd_i(cmd),
      .key_valid_i(key_valid),
      .key_i(key),
      .crc_expected_i(crc_expected),
      .bound_i(bound),
      .scrub_enable_i(scrub_enable),
      .inj_start_i(inj_start),
      .inj_data_i(inj_data),
      .inj_check_i(inj_check),
      .inj_addr_i(inj_addr),
      .inj_img_i(inj_img),
      .inj_copies_i(inj_copies),
      .inj_busy_o(inj_busy),
      .status_o(cfg_status),
      .last_crc_o(last_crc),
      .scrub_status_o(scrub_status),
      .upset_flags_o(upset_flags),
      .upset_count_o(upset_count),
      .irq_o(cfg_irq),
      .prop_valid_i(prop_valid),
      .prop_channel_i(prop_channel),
      .prop_ready_o(prop_ready),
      .lock_o(lock)
  );

  // Switch monitor: quiet decision, block and hold windows
  longint switches = 0;
  longint last_switch = -100;
  longint hold_first = -1;
  longint hold_ticks = 0;
  longint block_ticks = 0;
  longint status_change_tick = -1;
  logic [31:0] status_seen = '0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (cfg.commit || cfg.restore) begin
        check(!menu_busy && !ro_window, "switch on a tick that is not quiet");
        switches++;
        last_switch = tick;
      end
      check(block == (tick - last_switch <= SwitchBlockTicks - 1), $sformatf(
            "block %0b with the last switch on tick %0d", block, last_switch));
      if (hold && hold_first < 0) hold_first = tick;
      if (hold) hold_ticks++;
      if (block) block_ticks++;
      if (cfg_status[2:0] != status_seen[2:0] || cfg_status[6] != status_seen[6]) begin
        status_change_tick = tick;
      end
      status_seen = cfg_status;
    end else begin
      switches = 0;
      hold_ticks = 0;
      block_ticks = 0;
      last_switch = -100;
      hold_first = -1;
      status_seen = '0;
    end
  end

  // APB master
  longint setup_tick, access_tick, done_tick;
  int waits;

  task automatic apb(bit write, logic [15:0] addr, logic [31:0] data, output logic [31:0] rdata,
                     output bit err, input logic [3:0] strb = 4'hF);
    @(posedge clk);
    #1;
    apb_now(write, addr, data, rdata, err, strb);
  endtask

  // Access with the setup phase on the current tick, so that accesses can follow back to back
  task automatic apb_now(bit write, logic [15:0] addr, logic [31:0] data,
                         output logic [31:0] rdata, output bit err, input logic [3:0] strb = 4'hF);
    setup_tick = tick;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    @(posedge clk);
    #1;
    penable = 1'b1;
    access_tick = tick;
    waits = 0;
    @(negedge clk);
    while (!pready) begin
      waits++;
      if (waits > 8) $fatal(1, "APB access to 0x%04h waited more than 8 ticks", addr);
      @(negedge clk);
    end
    done_tick = tick;
    rdata = prdata;
    err = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic apb_write_now(logic [15:0] addr, logic [31:0] data, output bit err);
    logic [31:0] unused_rdata;
    apb_now(1'b1, addr, data, unused_rdata, err);
  endtask

  // Write from the RMAP target, issued on the current tick
  task automatic rmap_write_now(logic [15:0] addr, logic [31:0] data, output bit err);
    int ticks = 0;
    setup_tick = tick;
    rmap_req = '{req: 1'b1, write: 1'b1, addr: addr, wdata: data};
    @(negedge clk);
    while (!rmap_ans.ack) begin
      ticks++;
      if (ticks > 12) $fatal(1, "RMAP write to 0x%04h not answered", addr);
      @(negedge clk);
    end
    done_tick = tick;
    err = rmap_ans.err;
    @(posedge clk);
    #1;
    rmap_req = '0;
  endtask

  task automatic wr(logic [15:0] addr, logic [31:0] data, bit expect_err = 0);
    logic [31:0] rdata;
    bit err;
    apb(1, addr, data, rdata, err);
    check(err == expect_err, $sformatf("write 0x%04h: pslverr %0b", addr, err));
  endtask

  task automatic rd(logic [15:0] addr, output logic [31:0] data, input bit expect_err = 0);
    bit err;
    apb(0, addr, '0, data, err);
    check(err == expect_err, $sformatf("read 0x%04h: pslverr %0b", addr, err));
  endtask

  function automatic logic [31:0] status_now();
    return cfg_status;
  endfunction

  task automatic expect_reg(string reg_name, logic [31:0] mask, logic [31:0] value);
    logic [31:0] data;
    rd(16'(hdr(reg_name)), data);
    check((data & mask) == (value & mask), $sformatf(
          "%s = 0x%08h, expected 0x%08h under 0x%08h", reg_name, data, value, mask));
  endtask

  task automatic idle(int ticks);
    repeat (ticks) @(posedge clk);
    #1;
  endtask

  // Register-level helpers
  function automatic logic [15:0] staging_addr(img_addr_t addr);
    return 16'(hdr("VT_IMG_STAGING") + 4 * addr);
  endfunction

  function automatic logic [31:0] error_code();
    return 32'(cfg_status[11:8]);
  endfunction

  task automatic command(logic [31:0] value);
    wr(16'(hdr("VT_REG_CFG_CMD")), value);
  endtask

  // Return once a command's effect shows in the status
  task automatic settle();
    wait (tick >= done_tick + 3);
    #1;
  endtask

  task automatic commit_key(logic [31:0] value = 32'h0);
    wr(16'(hdr("VT_REG_CFG_KEY")), value == 0 ? hdr("VT_COMMIT_KEY") : value);
  endtask

  task automatic clear_irq();
    wr(16'(hdr("VT_REG_IRQ_STATUS")), hdr("VT_IRQ_ALL"));
  endtask

  function automatic logic [31:0] irq_status();
    return 32'(u_regs.irq_status_q);
  endfunction

  // CRC of the model's staging image
  function automatic logic [31:0] staging_crc();
    logic [31:0] crc = '1;
    logic [31:0] data;
    for (int a = 0; a < ImgWords; a++) begin
      if (img_is_defined(img_addr_t'(a))) begin
        if (img_is_ecc(img_addr_t'(a))) void'(tb_decode(image[ImgStaging][a], data));
        else data = image[ImgStaging][a][31:0];
        crc = crc_bytes(crc, data);
      end
    end
    return ~crc;
  endfunction

  int unsigned num_defined;
  int unsigned seed_value = 1;

  function automatic logic [31:0] random_word();
    seed_value = seed_value * 1103515245 + 12345;
    return {seed_value[30:15], seed_value[15:0] ^ seed_value[31:16]};
  endfunction

  // Fill a few staging words with fresh values
  task automatic write_staging(int count);
    img_addr_t addr;
    for (int n = 0; n < count; n++) begin
      do addr = img_addr_t'(random_word()); while (!img_is_defined(addr));
      wr(staging_addr(addr), random_word());
    end
  endtask

  task automatic wait_status(logic [31:0] mask, logic [31:0] value, int limit, string what);
    int n = 0;
    while ((cfg_status & mask) != value) begin
      @(negedge clk);
      n++;
      if (n > limit) begin
        check(0, $sformatf("timed out waiting for %s (status 0x%08h)", what, cfg_status));
        return;
      end
    end
    #1;
  endtask

  task automatic arm_and_wait(bit expect_ok = 1);
    wr(16'(hdr("VT_REG_CFG_CRC")), staging_crc());
    command(hdr("VT_CMD_ARM"));
    settle();
    wait_status(32'h3, expect_ok ? 32'h1 : 32'h0, 2000, "arm walk");
  endtask

  // Change the reset one unit after the falling edge, so the monitors on that edge all see the
  // same level whatever order they run in
  task automatic do_reset();
    @(negedge clk);
    #1;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    rmap_req = '0;
    window_from = 0;
    window_until = 0;
    busy_from = 0;
    busy_until = 0;
    busy_toggle = 0;
    strobe_at = -1;
    table_derr = 1'b0;
    prop_offer = 1'b0;
    prop_obey_lock = 1;
    upsets = '0;
    own_upset = 1'b0;
    inj_copies_expect = AllCopies;
    repeat (3) @(negedge clk);
    #1;
    check(!pready, "pready high in reset");
    rst_n = 1'b1;
  endtask

  task automatic set_window(longint from, longint to);
    window_from  = from;
    window_until = to;
  endtask

  `include "tb_mon_cases.svh"
  `include "tb_cases.svh"
  `include "tb_upset_cases.svh"

  initial begin
    for (int a = 0; a < ImgWords; a++) num_defined += int'(img_is_defined(img_addr_t'(a)));
    $display("configuration testbench, %0d defined words, %0d ECC words", num_defined, NumEccWords);
    check(num_defined == SpecImageWords && NumEccWords == SpecEccWords, $sformatf(
          "image of %0d words with %0d ECC words, expected %0d and %0d", num_defined, NumEccWords,
          SpecImageWords, SpecEccWords));
    check(NumDistClasses == SpecDistClasses, $sformatf(
          "%0d class limit words, expected %0d", NumDistClasses, SpecDistClasses));
    do_reset();
    run_cases();
    if (errors != 0) $fatal(1, "%0d checks failed", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
