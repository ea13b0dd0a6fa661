// APB4 register block

`include "vt_assert.svh"

module vt_regs
  import vt_pkg::*;
#(
    localparam int unsigned AddrWidth = 16,
    localparam int unsigned NumCfgIrq = IrqUpset + 1,
    localparam int unsigned BoundWidth = 16,
    localparam int unsigned LevelWidth = 4,
    localparam int unsigned MonAddrWidth = 12
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    // APB4 slave
    input  logic           [      AddrWidth-1:0]                   paddr_i,
    input  logic                                                   psel_i,
    input  logic                                                   penable_i,
    input  logic                                                   pwrite_i,
    input  logic           [      DataWidth-1:0]                   pwdata_i,
    input  logic           [                3:0]                   pstrb_i,
    input  logic           [                2:0]                   pprot_i,
    output logic                                                   pready_o,
    output logic           [      DataWidth-1:0]                   prdata_o,
    output logic                                                   pslverr_o,
    output logic                                                   irq_o,
    // Time and snapshots
    input  time_t                                                  time_i,
    input  logic                                                   flywheel_i,
    input  logic           [      DataWidth-1:0]                   snap_count_i,
    input  logic                                                   strobe_i,
    input  logic                                                   flywheel_strobe_i,
    output logic           [      DataWidth-1:0]                   fly_period_o,
    input  snapshot_t                                              snap_last_i,
    input  snapshot_t                                              snap_prev_i,
    // Events
    input  seq_t                                                   seq_i,
    input  logic           [     LevelWidth-1:0]                   msg_level_i,
    input  logic           [     LevelWidth-1:0]                   rec_level_i,
    // Configuration
    output img_access_t                                            img_req_o,
    input  logic                                                   img_ack_i,
    input  logic                                                   img_err_i,
    input  logic           [      DataWidth-1:0]                   img_rdata_i,
    output logic                                                   cmd_valid_o,
    output logic           [      DataWidth-1:0]                   cmd_o,
    output logic                                                   key_valid_o,
    output logic           [      DataWidth-1:0]                   key_o,
    output logic           [      DataWidth-1:0]                   crc_expected_o,
    output logic           [     BoundWidth-1:0]                   bound_o,
    output logic                                                   scrub_enable_o,
    output logic                                                   inj_start_o,
    output logic           [      DataWidth-1:0]                   inj_data_o,
    output logic           [     CheckWidth-1:0]                   inj_check_o,
    output img_addr_t                                              inj_addr_o,
    output img_sel_e                                               inj_img_o,
    output copy_mask_t                                             inj_copies_o,
    input  logic                                                   inj_busy_i,
    input  logic           [      DataWidth-1:0]                   cfg_status_i,
    input  logic                                                   lock_i,
    input  logic           [      DataWidth-1:0]                   cfg_last_crc_i,
    input  logic           [      DataWidth-1:0]                   scrub_status_i,
    input  logic           [      NumCfgIrq-1:0]                   cfg_irq_i,
    input  upset_flags_t                                           upset_flags_i,
    input  logic           [UpsetCountWidth-1:0]                   upset_count_i,
    // Calorimeter sum
    input  logic                                                   cal_link_up_i,
    input  cal_sum_t                                               cal_sum_i,
    input  logic           [  CalErrorWidth-1:0]                   cal_bad_count_i,
    input  logic           [  CalErrorWidth-1:0]                   cal_loss_count_i,
    input  logic                                                   cal_event_i,
    // Rate monitor
    output logic                                                   mon_detect_enable_o,
    output logic           [   NumInClasses-1:0][CounterWidth-1:0] mon_threshold_o,
    input  logic           [   CounterWidth-1:0]                   mon_prop_count_i,
    output logic                                                   mon_rd_req_o,
    output logic           [   MonAddrWidth-1:0]                   mon_rd_addr_o,
    input  logic                                                   mon_rd_ready_i,
    input  logic           [      DataWidth-1:0]                   mon_rd_data_i,
    // SpaceWire port
    output spw_cfg_t                                               spw_cfg_o,
    input  spw_status_t                                            spw_status_i,
    input  spw_events_t                                            spw_events_i,
    input  logic                                                   spw_abandon_i,
    output spw_tc_cfg_t                                            spw_tc_cfg_o,
    input  spw_tc_status_t                                         spw_tc_status_i,
    input  spw_tc_events_t                                         spw_tc_events_i,
    // RMAP target
    input  reg_access_t                                            rmap_req_i,
    output reg_answer_t                                            rmap_ans_o,
    output rmap_cfg_t                                              rmap_cfg_o,
    input  rmap_result_t                                           rmap_result_i,
    input  rmap_events_t                                           rmap_events_i
);

  localparam logic [DataWidth-1:0] IdValue = 32'h5654_4731;
  localparam logic [DataWidth-1:0] VersionValue = {16'h0000, 8'(ReleaseMajor), 8'(ReleaseMinor)};
  localparam logic [DataWidth-1:0] BuildValue = {
    8'(NumExt), 8'(NumTiles), 8'(NumPairs), 8'(NumTowers)
  };
  localparam logic [BoundWidth-1:0] BoundReset = 16'h0400;
  localparam logic [DataWidth-1:0] FlyPeriodReset = 32'd480_000_480;
  localparam int unsigned InjGoBit = 31;
  localparam int unsigned InjCopiesLsb = 16;

  // Word offsets of the local registers
  localparam int unsigned LocalShift = 9;
  localparam int unsigned WordWidth = LocalShift - 2;

  typedef logic [WordWidth-1:0] word_t;

  typedef enum logic [WordWidth-1:0] {
    RegId            = 7'h00,
    RegBuild         = 7'h01,
    RegVersion       = 7'h02,
    RegCfgUpsetFlags = 7'h03,
    RegCfgCmd        = 7'h04,
    RegCfgKey        = 7'h05,
    RegCfgCrc        = 7'h06,
    RegCfgBound      = 7'h07,
    RegCfgStatus     = 7'h08,
    RegCfgLastCrc    = 7'h09,
    RegScrubCtrl     = 7'h0A,
    RegScrubStatus   = 7'h0B,
    RegInjData       = 7'h0C,
    RegInjCheck      = 7'h0D,
    RegInjCtrl       = 7'h0E,
    RegCfgUpsets     = 7'h0F,
    RegTimeLo        = 7'h10,
    RegTimeHi        = 7'h11,
    RegFlyPeriod     = 7'h12,
    RegTimeStatus    = 7'h13,
    RegSnapCount     = 7'h14,
    RegCalStatus     = 7'h15,
    RegCalErrors     = 7'h16,
    RegEvtSeq        = 7'h38,
    RegEvtLevel      = 7'h39,
    RegIrqStatus     = 7'h3C,
    RegIrqEnable     = 7'h3D,
    RegMonCtrl       = 7'h40,
    RegMonProposals  = 7'h41
  } reg_e;

  localparam word_t SnapLastBase = 7'h18;
  localparam word_t SnapPrevBase = 7'h28;
  localparam word_t SnapWords = word_t'(NumSnapWords);
  localparam word_t MonThresholdBase = 7'h44;
  localparam word_t MonThresholdWords = word_t'(NumInClasses);
  localparam int unsigned ClassWidth = $clog2(NumInClasses);

  // Image windows sit at 0x1000, 0x1800 and 0x2000, 2 KiB each
  localparam int unsigned WindowShift = 11;
  localparam logic [AddrWidth-WindowShift-1:0] WindowStaging = 5'd2;
  localparam logic [AddrWidth-WindowShift-1:0] WindowLastGood = 5'd4;

  // Monitor windows sit at 0x4000 (last) and 0x6000 (previous), 8 KiB each
  localparam int unsigned MonitorShift = MonAddrWidth + 2;
  localparam logic [AddrWidth-MonitorShift-1:0] MonitorWindows = 2'd1;

  // Keep the snapshot sets apart
  `VT_ASSERT_INIT(SnapSetsApart,
                  SnapLastBase + SnapWords <= SnapPrevBase && SnapPrevBase + SnapWords <= RegEvtSeq)

  // Read the snapshot sets as words
  function automatic logic [DataWidth-1:0] snap_word(snapshot_t snap, word_t index);
    logic [DataWidth-1:0] value;
    unique case (index)
      7'd0: value = snap.strobe_time[31:0];
      7'd1: value = snap.strobe_time[63:32];
      7'd2: value = snap.live;
      7'd3: value = snap.dead_window;
      7'd4: value = snap.dead_busy;
      7'd5: value = snap.dead_fifo;
      7'd6: value = snap.dead_config;
      7'd7: value = snap.lost_window;
      7'd8: value = snap.lost_busy;
      7'd9: value = snap.lost_fifo;
      7'd10: value = snap.filtered;
      default: value = '0;
    endcase
    return value;
  endfunction

  // Local registers
  logic [DataWidth-1:0] crc_expected_q;
  logic [BoundWidth-1:0] bound_q;
  logic scrub_enable_q;
  logic [DataWidth-1:0] inj_data_q;
  logic [CheckWidth-1:0] inj_check_q;
  img_addr_t inj_addr_q;
  img_sel_e inj_img_q;
  copy_mask_t inj_copies_q;
  logic inj_start_q;
  logic [NumMasters-1:0][DataWidth-1:0] time_hi_q;
  logic [DataWidth-1:0] fly_period_q;
  logic [NumIrq-1:0] irq_status_q, irq_status_d;
  logic [NumIrq-1:0] irq_enable_q;
  logic irq_q;
  logic cmd_valid_q, key_valid_q;
  logic [DataWidth-1:0] cmd_q, key_q;
  logic mon_detect_enable_q;
  logic [NumInClasses-1:0][CounterWidth-1:0] mon_threshold_q;

  // Decode the address in the setup phase
  logic setup, access, local_read;
  logic [AddrWidth-1:2] req_addr;
  logic req_write;
  logic [DataWidth-1:0] req_wdata;
  master_e req_master;
  word_t word;
  logic [AddrWidth-WindowShift-1:0] window;
  logic is_local, is_window, is_monitor, window_write_ok;
  logic known, read_only, write_only;
  logic full_strobe;
  img_addr_t img_addr;
  img_sel_e img_sel;
  logic inj_start_ok;
  logic [DataWidth-1:0] read_value;

  // SpaceWire port and RMAP target registers
  logic spw_known, spw_read_only, spw_refused;
  logic [DataWidth-1:0] spw_read_value;
  logic spw_irq, tc_irq;
  logic rmap_known, rmap_read_only;
  logic [DataWidth-1:0] rmap_read_value;
  logic rmap_irq;

  // Transfer state
  // The master that started the last access owns the transfer under way. Reset gives it to the
  // target, so the APB goes first when both masters first meet.
  master_e owner_q;
  logic ready_q, slverr_q;
  logic [DataWidth-1:0] rdata_q;
  logic local_write_q;
  word_t local_word_q;
  img_access_t img_req_q;
  logic mon_req_q, mon_wait_q;
  logic [MonAddrWidth-1:0] mon_addr_q;

  // Start a transfer whenever a master waits and none is under way
  // When both wait, the master that did not start the last access goes first. An APB access that
  // waits is started from its access phase one or more ticks late, by the same path that takes
  // an access phase whose setup phase fell in the last tick of reset.
  logic transfer_pending, start_apb, start_rmap;

  assign transfer_pending = ready_q || img_req_q.req || mon_wait_q;
  assign req_master = (rmap_req_i.req && !(psel_i && owner_q == MasterRmap)) ? MasterRmap :
      MasterApb;
  assign start_rmap = !transfer_pending && req_master == MasterRmap;
  assign start_apb = !transfer_pending && req_master == MasterApb && psel_i;
  assign setup = start_apb || start_rmap;
  assign access = psel_i && penable_i;

  // Take the access of the master that starts
  always_comb begin
    req_addr  = paddr_i[AddrWidth-1:2];
    req_write = pwrite_i;
    req_wdata = pwdata_i;
    if (req_master == MasterRmap) begin
      req_addr  = rmap_req_i.addr[AddrWidth-1:2];
      req_write = rmap_req_i.write;
      req_wdata = rmap_req_i.wdata;
    end
  end

  assign local_read = setup && is_local && !req_write;
  assign word = req_addr[LocalShift-1:2];
  assign window = req_addr[AddrWidth-1:WindowShift];
  assign is_local = req_addr[AddrWidth-1:LocalShift] == '0;
  assign is_window = window >= WindowStaging && window <= WindowLastGood;
  assign is_monitor = req_addr[AddrWidth-1:MonitorShift] == MonitorWindows;
  assign img_sel = img_sel_e'(window - WindowStaging);
  assign img_addr = req_addr[WindowShift-1:2];
  assign window_write_ok = img_sel == ImgStaging && img_is_defined(img_addr);
  assign full_strobe = req_master == MasterRmap || pstrb_i == 4'hF;

  // Refuse an injection into an image that does not exist, into locked staging or while one runs
  // Map and table words are held in one copy, so a copy mask for one of them is refused too.
  img_sel_e  inj_img_req;
  img_addr_t inj_addr_req;
  logic inj_locked, inj_copies_bad;

  assign inj_img_req = img_sel_e'(req_wdata[13:12]);
  assign inj_addr_req = req_wdata[8:0];
  assign inj_locked = inj_img_req == ImgStaging && lock_i;
  assign inj_copies_bad = req_wdata[InjCopiesLsb+:NumCopies] != '0 && img_is_ecc(inj_addr_req);
  assign inj_start_ok = !(inj_start_q || inj_busy_i) &&
                        inj_img_req inside {ImgStaging, ImgActive, ImgLastGood} && !inj_locked &&
                        !inj_copies_bad;

  always_comb begin
    known = 1'b1;
    read_only = 1'b0;
    write_only = 1'b0;
    read_value = '0;
    if (word >= SnapLastBase && word < SnapLastBase + SnapWords) begin
      read_only  = 1'b1;
      read_value = snap_word(snap_last_i, word - SnapLastBase);
    end else if (word >= SnapPrevBase && word < SnapPrevBase + SnapWords) begin
      read_only  = 1'b1;
      read_value = snap_word(snap_prev_i, word - SnapPrevBase);
    end else if (word >= MonThresholdBase && word < MonThresholdBase + MonThresholdWords) begin
      read_value = mon_threshold_q[ClassWidth'(word-MonThresholdBase)];
    end else begin
      unique case (word)
        RegId: begin
          read_only  = 1'b1;
          read_value = IdValue;
        end
        RegBuild: begin
          read_only  = 1'b1;
          read_value = BuildValue;
        end
        RegVersion: begin
          read_only  = 1'b1;
          read_value = VersionValue;
        end
        RegCfgUpsetFlags: begin
          read_only  = 1'b1;
          read_value = upset_flags_word(upset_flags_i);
        end
        RegCfgCmd, RegCfgKey: begin
          write_only = 1'b1;
        end
        RegCfgCrc:    read_value = crc_expected_q;
        RegCfgBound:  read_value = DataWidth'(bound_q);
        RegCfgStatus: begin
          read_only  = 1'b1;
          read_value = cfg_status_i;
        end
        RegCfgLastCrc: begin
          read_only  = 1'b1;
          read_value = cfg_last_crc_i;
        end
        RegScrubCtrl: read_value = DataWidth'(scrub_enable_q);
        RegScrubStatus: begin
          read_only  = 1'b1;
          read_value = scrub_status_i;
        end
        RegInjData:   read_value = inj_data_q;
        RegInjCheck:  read_value = DataWidth'(inj_check_q);
        RegInjCtrl: begin
          read_value[8:0] = inj_addr_q;
          read_value[13:12] = inj_img_q;
          read_value[InjCopiesLsb+:NumCopies] = inj_copies_q;
          read_value[InjGoBit] = inj_start_q || inj_busy_i;
        end
        RegCfgUpsets: begin
          read_only  = 1'b1;
          read_value = DataWidth'(upset_count_i);
        end
        RegTimeLo: begin
          read_only  = 1'b1;
          read_value = time_i[31:0];
        end
        RegTimeHi: begin
          read_only  = 1'b1;
          read_value = time_hi_q[req_master];
        end
        RegFlyPeriod: read_value = fly_period_q;
        RegTimeStatus: begin
          read_only  = 1'b1;
          read_value = DataWidth'(flywheel_i);
        end
        RegSnapCount: begin
          read_only  = 1'b1;
          read_value = snap_count_i;
        end
        RegCalStatus: begin
          read_only  = 1'b1;
          read_value = {cal_sum_i, 15'd0, cal_link_up_i};
        end
        RegCalErrors: begin
          read_only  = 1'b1;
          read_value = {cal_loss_count_i, cal_bad_count_i};
        end
        RegEvtSeq: begin
          read_only  = 1'b1;
          read_value = seq_i;
        end
        RegEvtLevel: begin
          read_only  = 1'b1;
          read_value = {20'd0, rec_level_i, 4'd0, msg_level_i};
        end
        RegIrqStatus: read_value = DataWidth'(irq_status_q);
        RegIrqEnable: read_value = DataWidth'(irq_enable_q);
        RegMonCtrl:   read_value = DataWidth'(mon_detect_enable_q);
        RegMonProposals: begin
          read_only  = 1'b1;
          read_value = mon_prop_count_i;
        end
        default: begin
          known = spw_known || rmap_known;
          read_only = spw_read_only || rmap_read_only;
          read_value = spw_read_value | rmap_read_value;
        end
      endcase
    end
  end

  // Judge the transfer
  logic local_error, window_error, inj_refused;

  assign inj_refused = word == RegInjCtrl && req_wdata[InjGoBit] && !inj_start_ok;
  assign local_error = !known ||
      (req_write && (!full_strobe || read_only || inj_refused || spw_refused));
  assign window_error = req_write && (!is_window || !full_strobe || !window_write_ok);

  // Local transfers complete in their first access cycle, so the response is registered in the
  // setup phase.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= MasterRmap;
      ready_q <= 1'b0;
      slverr_q <= 1'b0;
      rdata_q <= '0;
      local_write_q <= 1'b0;
      local_word_q <= '0;
      img_req_q <= '0;
      mon_req_q <= 1'b0;
      mon_wait_q <= 1'b0;
      mon_addr_q <= '0;
    end else begin
      ready_q <= 1'b0;
      local_write_q <= 1'b0;
      mon_req_q <= 1'b0;
      if (setup) begin
        owner_q <= req_master;
        if (is_local || !(is_window || is_monitor) || window_error) begin
          ready_q <= 1'b1;
          slverr_q <= !is_local || local_error;
          rdata_q <= (is_local && !req_write && known && !write_only) ? read_value : '0;
          local_write_q <= is_local && req_write && !local_error;
          local_word_q <= word;
        end else if (is_monitor) begin
          mon_req_q  <= 1'b1;
          mon_wait_q <= 1'b1;
          mon_addr_q <= req_addr[MonitorShift-1:2];
        end else begin
          img_req_q.req   <= 1'b1;
          img_req_q.write <= req_write;
          img_req_q.img   <= img_sel;
          img_req_q.addr  <= img_addr;
          img_req_q.wdata <= req_wdata;
        end
      end
      if (img_req_q.req && img_ack_i) begin
        img_req_q.req <= 1'b0;
      end
      if (mon_rd_ready_i) begin
        mon_wait_q <= 1'b0;
      end
    end
  end

  // Answer from the register, the image window or the monitor window
  logic answer, answer_err;
  logic [DataWidth-1:0] answer_rdata;

  always_comb begin
    answer = ready_q;
    answer_rdata = rdata_q;
    answer_err = slverr_q;
    if (img_req_q.req) begin
      answer = img_ack_i;
      answer_rdata = img_rdata_i;
      answer_err = img_err_i;
    end else if (mon_wait_q) begin
      answer = mon_rd_ready_i;
      answer_rdata = mon_rd_data_i;
      answer_err = 1'b0;
    end
  end

  // Hand the answer to the master that owns the transfer
  assign pready_o = answer && owner_q == MasterApb;
  assign prdata_o = answer_rdata;
  assign pslverr_o = answer_err;
  assign rmap_ans_o.ack = answer && owner_q == MasterRmap;
  assign rmap_ans_o.err = answer_err;
  assign rmap_ans_o.rdata = answer_rdata;

  assign img_req_o = img_req_q;
  assign mon_rd_req_o = mon_req_q;
  assign mon_rd_addr_o = mon_addr_q;

  // Apply local writes in the access cycle
  // Both masters hold their write data until the answer.
  logic write_now;
  logic [DataWidth-1:0] write_data;

  assign write_now  = ready_q && local_write_q && (owner_q == MasterRmap || access);
  assign write_data = (owner_q == MasterRmap) ? rmap_req_i.wdata : pwdata_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_expected_q <= '0;
      bound_q <= BoundReset;
      scrub_enable_q <= 1'b1;
      inj_data_q <= '0;
      inj_check_q <= '0;
      inj_addr_q <= '0;
      inj_img_q <= ImgStaging;
      inj_copies_q <= '0;
      inj_start_q <= 1'b0;
      fly_period_q <= FlyPeriodReset;
      irq_enable_q <= '0;
      cmd_valid_q <= 1'b0;
      key_valid_q <= 1'b0;
      cmd_q <= '0;
      key_q <= '0;
      mon_detect_enable_q <= 1'b0;
      mon_threshold_q <= '0;
    end else begin
      cmd_valid_q <= 1'b0;
      key_valid_q <= 1'b0;
      inj_start_q <= 1'b0;
      if (write_now) begin
        unique case (local_word_q)
          RegCfgCmd: begin
            cmd_valid_q <= 1'b1;
            cmd_q <= write_data;
          end
          RegCfgKey: begin
            key_valid_q <= 1'b1;
            key_q <= write_data;
          end
          RegCfgCrc:    crc_expected_q <= write_data;
          RegCfgBound:  bound_q <= write_data[BoundWidth-1:0];
          RegScrubCtrl: scrub_enable_q <= write_data[0];
          RegInjData:   inj_data_q <= write_data;
          RegInjCheck:  inj_check_q <= write_data[CheckWidth-1:0];
          RegInjCtrl: begin
            inj_addr_q <= write_data[8:0];
            inj_img_q <= img_sel_e'(write_data[13:12]);
            inj_copies_q <= write_data[InjCopiesLsb+:NumCopies];
            inj_start_q <= write_data[InjGoBit];
          end
          RegFlyPeriod: fly_period_q <= write_data;
          RegIrqEnable: irq_enable_q <= write_data[NumIrq-1:0];
          RegMonCtrl:   mon_detect_enable_q <= write_data[0];
          default:      ;
        endcase
        for (int unsigned class_index = 0; class_index < NumInClasses; class_index++) begin
          if (local_word_q == MonThresholdBase + word_t'(class_index)) begin
            mon_threshold_q[class_index] <= write_data;
          end
        end
      end
    end
  end

  vt_regs_spw u_spw (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .word_i        (word),
      .read_i        (local_read),
      .read_master_i (req_master),
      .setup_wdata_i (req_wdata),
      .known_o       (spw_known),
      .read_only_o   (spw_read_only),
      .refused_o     (spw_refused),
      .rdata_o       (spw_read_value),
      .write_i       (write_now),
      .write_master_i(owner_q),
      .write_word_i  (local_word_q),
      .wdata_i       (write_data),
      .command_end_i (rmap_result_i.valid),
      .spw_cfg_o     (spw_cfg_o),
      .spw_status_i  (spw_status_i),
      .spw_events_i  (spw_events_i),
      .spw_abandon_i (spw_abandon_i),
      .spw_irq_o     (spw_irq),
      .tc_cfg_o      (spw_tc_cfg_o),
      .tc_status_i   (spw_tc_status_i),
      .tc_events_i   (spw_tc_events_i),
      .tc_irq_o      (tc_irq)
  );

  vt_regs_rmap u_rmap (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .word_i      (word),
      .known_o     (rmap_known),
      .read_only_o (rmap_read_only),
      .rdata_o     (rmap_read_value),
      .write_i     (write_now),
      .write_word_i(local_word_q),
      .wdata_i     (write_data),
      .rmap_cfg_o  (rmap_cfg_o),
      .result_i    (rmap_result_i),
      .events_i    (rmap_events_i),
      .irq_o       (rmap_irq)
  );

  // Latch the high half of the tick count when the low half is read
  // Each master reads into its own latch, so neither tears the other's pair.
  logic time_latch_read;

  assign time_latch_read = local_read && word == RegTimeLo;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_hi_q <= '0;
    end else if (time_latch_read) begin
      time_hi_q[req_master] <= time_i[63:32];
    end
  end

  // Delay the strobe and calorimeter events
  // The configuration unit's events arrive one tick after their own tick, so these are held
  // one tick too and every source sets its status bit two ticks after its event.
  logic strobe_event_q, flywheel_event_q, cal_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_event_q   <= 1'b0;
      flywheel_event_q <= 1'b0;
      cal_event_q      <= 1'b0;
    end else begin
      strobe_event_q   <= strobe_i;
      flywheel_event_q <= flywheel_strobe_i;
      cal_event_q      <= cal_event_i;
    end
  end

  // Interrupt status
  // A new event wins over a clear on the same tick.
  logic [NumIrq-1:0] irq_set, irq_clear;

  always_comb begin
    irq_set = '0;
    irq_set[NumCfgIrq-1:0] = cfg_irq_i;
    irq_set[IrqStrobe] = strobe_event_q;
    irq_set[IrqFlywheel] = flywheel_event_q;
    irq_set[IrqCal] = cal_event_q;
    irq_set[IrqSpw] = spw_irq;
    irq_set[IrqTimeCode] = tc_irq;
    irq_set[IrqRmap] = rmap_irq;
    irq_clear = (write_now && local_word_q == RegIrqStatus) ? write_data[NumIrq-1:0] : '0;
    irq_status_d = (irq_status_q & ~irq_clear) | irq_set;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  // Outputs
  assign irq_o = irq_q;
  assign fly_period_o = fly_period_q;
  assign cmd_valid_o = cmd_valid_q;
  assign cmd_o = cmd_q;
  assign key_valid_o = key_valid_q;
  assign key_o = key_q;
  assign crc_expected_o = crc_expected_q;
  assign bound_o = bound_q;
  assign scrub_enable_o = scrub_enable_q;
  assign inj_start_o = inj_start_q;
  assign inj_data_o = inj_data_q;
  assign inj_check_o = inj_check_q;
  assign inj_addr_o = inj_addr_q;
  assign inj_img_o = inj_img_q;
  assign inj_copies_o = inj_copies_q;
  assign mon_detect_enable_o = mon_detect_enable_q;
  assign mon_threshold_o = mon_threshold_q;

  // APB protection bits carry no meaning here
  logic unused_pprot;

  assign unused_pprot = ^pprot_i;

  // Follow each master's access from its start to its answer
`ifndef SYNTHESIS
  logic apb_started_q, rmap_started_q;
  logic [1:0] apb_passed_q, rmap_passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_started_q  <= 1'b0;
      rmap_started_q <= 1'b0;
    end else begin
      if (start_apb) begin
        apb_started_q <= 1'b1;
      end else if (pready_o) begin
        apb_started_q <= 1'b0;
      end
      if (start_rmap) begin
        rmap_started_q <= 1'b1;
      end else if (rmap_ans_o.ack) begin
        rmap_started_q <= 1'b0;
      end
    end
  end

  // Count the accesses of the other master that a waiting master lets pass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_passed_q  <= '0;
      rmap_passed_q <= '0;
    end else begin
      if (!psel_i || start_apb) begin
        apb_passed_q <= '0;
      end else if (start_rmap && apb_passed_q != '1) begin
        apb_passed_q <= apb_passed_q + 1'b1;
      end
      if (!rmap_req_i.req || start_rmap) begin
        rmap_passed_q <= '0;
      end else if (start_apb && rmap_passed_q != '1) begin
        rmap_passed_q <= rmap_passed_q + 1'b1;
      end
    end
  end
`endif

  // APB and handshake invariants
  `VT_ASSUME(PenableAfterSetup, (psel_i && !penable_i) |=> (psel_i && penable_i))
  `VT_ASSUME(StableDuringWait, (access && !pready_o) |=> ($stable(paddr_i) && $stable(pwrite_i)
                               && $stable(pwdata_i)))
  `VT_ASSERT(ReadyOnlyInAccess, pready_o |-> access)
  // Take the setup from a tick out of reset only. The disable condition reads the reset as it is
  // after the releasing edge, so a setup seen in the last reset tick would otherwise be checked.
  `VT_ASSERT(LocalWithoutWait,
             (rst_ni && start_apb && (is_local || !(is_window || is_monitor))) |=> pready_o)
  `VT_ASSERT(MonitorAfterFiveWaits,
             mon_rd_req_o |-> ##5 (mon_rd_ready_i && (pready_o || rmap_ans_o.ack)))
  `VT_ASSERT(MonitorRequestWaits, mon_rd_req_o |-> mon_wait_q)
  `VT_ASSERT(MonitorOneAtATime, (mon_wait_q && !mon_rd_ready_i) |=> !mon_rd_req_o)
  `VT_ASSERT(MonitorAnswerAwaited, mon_rd_ready_i |-> mon_wait_q)
  `VT_ASSERT(OneWindowAtATime, !(img_req_q.req && mon_wait_q))
  `VT_ASSERT(OneRequestAtATime, (img_req_q.req && !img_ack_i) |=> img_req_q.req)
  `VT_ASSERT(AckOnlyWithRequest, img_ack_i |-> img_req_q.req)
  `VT_ASSERT(WindowWriteIsStaging,
             (img_req_q.req && img_req_q.write) |-> img_req_q.img == ImgStaging)
  `VT_ASSERT(OneCommandPerTick, !(cmd_valid_q && key_valid_q))
  `VT_ASSERT(KnownResponse, !$isunknown({pready_o, rmap_ans_o.ack, irq_o}))
  `VT_ASSERT(CalIrqTwoTicksLate, $past(cal_event_i, 2) |-> irq_status_q[IrqCal])
  `VT_ASSERT(SpwIrqAfterEvent, spw_irq |=> irq_status_q[IrqSpw])
  `VT_ASSERT(TimeCodeIrqTwoTicksLate, spw_tc_events_i.tick |-> ##2 irq_status_q[IrqTimeCode])
  `VT_ASSERT(RmapIrqTwoTicksLate,
             (rmap_events_i.error || rmap_events_i.header) |-> ##2 irq_status_q[IrqRmap])

  // Second master
  `VT_ASSUME(RmapRequestHeld, (rmap_req_i.req && !rmap_ans_o.ack) |=> (rmap_req_i.req && $stable
                              (rmap_req_i)))
  `VT_ASSUME(RmapWordAddress,
             rmap_req_i.req |-> (rmap_req_i.addr[1:0] == '0 && !rmap_req_i.addr[AddrWidth-1]))
  `VT_ASSERT(RmapLocalWithoutWait,
             (start_rmap && (is_local || !(is_window || is_monitor))) |=> rmap_ans_o.ack)
  `VT_ASSERT(OneMasterStarts, !(start_apb && start_rmap))
  `VT_ASSERT(OneAccessAtATime, !(apb_started_q && rmap_started_q))
  `VT_ASSERT(StartOnlyWhenIdle, setup |-> !(apb_started_q || rmap_started_q))
  `VT_ASSERT(ReadyOnlyWhenStarted, pready_o |-> apb_started_q)
  `VT_ASSERT(RmapAckOnlyWhenStarted, rmap_ans_o.ack |-> rmap_started_q)
  `VT_ASSERT(ApbPassesOneRmapAccess, apb_passed_q <= 2'd1)
  `VT_ASSERT(RmapPassesOneApbAccess, rmap_passed_q <= 2'd1)
  for (genvar master = 0; master < NumMasters; master++) begin : gen_latch_check
    `VT_ASSERT(
        TimeLatchOnOwnLowRead,
        !$stable(time_hi_q[master]) |-> $past(time_latch_read && req_master == master_e'(master)))
  end

  `VT_COVER(MastersMeet, !transfer_pending && psel_i && rmap_req_i.req)
  `VT_COVER(ApbWaitsForRmap, start_rmap && psel_i)
  `VT_COVER(RmapWaitsForApb, start_apb && rmap_req_i.req)
  `VT_COVER(RmapWindowAccess, start_rmap && (is_window || is_monitor) && !window_error)
  `VT_COVER(RmapRefused, rmap_ans_o.ack && rmap_ans_o.err)

endmodule
