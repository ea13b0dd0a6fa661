// Vulpecula-TRG shared definitions

package vt_pkg;

  // Release read in the VERSION register
  localparam int unsigned ReleaseMajor = 1;
  localparam int unsigned ReleaseMinor = 7;

  // Build size
`ifdef VT_BUILD_SMALL
  localparam int unsigned NumTowers = 4;
  localparam int unsigned NumPairs = 8;
  localparam int unsigned NumTiles = 32;
`else
  localparam int unsigned NumTowers = 16;
  localparam int unsigned NumPairs = 12;
  localparam int unsigned NumTiles = 96;
`endif
  localparam int unsigned NumExt = 8;
  localparam int unsigned NumBusy = 4;

  // Channel numbering
  localparam int unsigned NumTrkLines = NumTowers * NumPairs * 2;
  localparam int unsigned NumAcdLines = 2 * NumTiles;
  localparam int unsigned NumLines = NumTrkLines + NumAcdLines + NumExt;
  localparam int unsigned TrkBase = 0;
  localparam int unsigned AcdLoBase = NumTrkLines;
  localparam int unsigned AcdHiBase = AcdLoBase + NumTiles;
  localparam int unsigned ExtBase = AcdHiBase + NumTiles;

  // Fixed record widths, the same in both builds
  localparam int unsigned MaxTowers = 16;
  localparam int unsigned MaxPairs = 12;
  localparam int unsigned MaxTiles = 96;

  typedef enum logic [1:0] {
    ClassTrk   = 2'd0,
    ClassAcdLo = 2'd1,
    ClassAcdHi = 2'd2,
    ClassExt   = 2'd3
  } chan_class_e;

  function automatic chan_class_e chan_class(int unsigned channel);
    if (channel < AcdLoBase) return ClassTrk;
    if (channel < AcdHiBase) return ClassAcdLo;
    if (channel < ExtBase) return ClassAcdHi;
    return ClassExt;
  endfunction

  // Tracker channel of tower, pair and plane (0 x, 1 y)
  function automatic int unsigned trk_channel(int unsigned tower, int unsigned pair,
                                              int unsigned plane);
    return TrkBase + (tower * NumPairs + pair) * 2 + plane;
  endfunction

  // Channel conditioning
  localparam int unsigned FilterWidth = 2;
  localparam int unsigned DelayWidth = 4;
  localparam int unsigned MaxDelay = 15;
  localparam int unsigned AgeWidth = 9;
  localparam int unsigned AgeMax = 511;
  localparam int unsigned TrkStretchWidth = 9;
  localparam int unsigned AcdStretchWidth = 7;

  typedef logic [AgeWidth-1:0] age_t;

  // Calorimeter energy sum
  localparam int unsigned CalSumWidth = 16;
  localparam int unsigned CalSumMax = (1 << CalSumWidth) - 1;
  localparam int unsigned CalMaxSamples = 4;
  localparam int unsigned CalTimeoutWidth = 10;
  localparam int unsigned CalSpanWidth = 6;
  localparam int unsigned CalErrorWidth = 16;
  localparam int unsigned NumCalPrims = 2;

  typedef logic [CalSumWidth-1:0] cal_sum_t;

  // Queue entry: the sample as it arrived, and the mark of a dropped sample ahead of it
  typedef struct packed {
    logic     mark;
    logic     parity;
    cal_sum_t sum;
  } cal_word_t;

  // Source of the CAL_LO and CAL_HI condition bits
  typedef enum logic [1:0] {
    CalSrcLine = 2'd0,
    CalSrcSum  = 2'd1,
    CalSrcOr   = 2'd2,
    CalSrcAnd  = 2'd3
  } cal_src_e;

  // Pipeline budget in ticks after the aligned tick
  localparam int unsigned InOutTick = 6;
  localparam int unsigned PrimOutTick = 11;
  localparam int unsigned RequestTick = 12;
  localparam int unsigned AcceptTick = 40;
  localparam int unsigned RequestToAccept = AcceptTick - RequestTick;
  localparam int unsigned EdgeToAccept = AcceptTick - InOutTick;
  localparam int unsigned SwitchBlockTicks = 9;

  // Calorimeter stages, in ticks after the aligned tick: status and error counts, monitor edges
  localparam int unsigned CalEventTick = 6;
  localparam int unsigned CalMonTick = 10;
  localparam int unsigned CalStatusTick = 10;

  // Condition word
  localparam int unsigned CondWidth = 8;
  typedef logic [CondWidth-1:0] cond_t;

  typedef enum int unsigned {
    CondTkr       = 0,
    CondRoi       = 1,
    CondCalLo     = 2,
    CondCalHi     = 3,
    CondCno       = 4,
    CondPeriodic  = 5,
    CondSolicited = 6,
    CondExternal  = 7
  } cond_bit_e;

  // External line numbers
  localparam int unsigned ExtCalLo = 0;
  localparam int unsigned ExtCalHi = 1;
  localparam int unsigned ExtPeriodic = 2;
  localparam int unsigned ExtSolicited = 3;
  localparam int unsigned ExtSpareBase = 4;
  localparam int unsigned NumSpare = 4;

  // Menu
  localparam int unsigned NumEngines = 16;
  localparam int unsigned EngineWidth = 4;
  localparam int unsigned ModeWidth = 4;
  localparam int unsigned PrescaleWidth = 16;
  localparam int unsigned NumTableEntries = 256;
  localparam int unsigned CtxRingDepth = 32;

  typedef logic [NumEngines-1:0] engine_set_t;
  typedef logic [EngineWidth-1:0] engine_t;
  typedef logic [ModeWidth-1:0] mode_t;

  // Track-direction filter
`ifdef VT_BUILD_SMALL
  localparam int unsigned GridColumns = 2;
`else
  localparam int unsigned GridColumns = 4;
`endif
  localparam int unsigned GridRows = NumTowers / GridColumns;
  localparam int unsigned GridSpan = (GridColumns > GridRows) ? GridColumns : GridRows;
  localparam int unsigned NumDistClasses = GridSpan * (GridSpan + 1) / 2 - 1;
  localparam int unsigned NumTowerPairs = NumTowers * (NumTowers - 1) / 2;
  localparam int unsigned SettleWidth = 4;
  localparam int unsigned MaxSettle = 15;
  localparam int unsigned SampleWidth = 16;
  localparam int unsigned FilterMaskWidth = 4;

  // Ticks after the request tick on which vt_l2 presents the request's filter class
  localparam int unsigned FilterClassTick = 20;

  typedef enum logic [1:0] {
    FilterNoTrack = 2'd0,
    FilterSingle  = 2'd1,
    FilterAligned = 2'd2,
    FilterCrossed = 2'd3
  } filter_class_e;

  typedef logic [SampleWidth-1:0] sample_t;

  function automatic int unsigned tower_column(int unsigned tower);
    return tower % GridColumns;
  endfunction

  function automatic int unsigned tower_row(int unsigned tower);
    return tower / GridColumns;
  endfunction

  function automatic int unsigned abs_diff(int unsigned a, int unsigned b);
    return (a > b) ? a - b : b - a;
  endfunction

  // Distance class of two different towers on the grid
  function automatic int unsigned dist_class(int unsigned tower_a, int unsigned tower_b);
    int unsigned dc;
    int unsigned dr;
    int unsigned far;
    int unsigned near;
    dc   = abs_diff(tower_column(tower_a), tower_column(tower_b));
    dr   = abs_diff(tower_row(tower_a), tower_row(tower_b));
    far  = (dc > dr) ? dc : dr;
    near = (dc > dr) ? dr : dc;
    return far * (far + 1) / 2 - 1 + near;
  endfunction

  // Readout and pile-up
  localparam int unsigned WindowWidth = 16;
  localparam int unsigned MinWindow = 64;
  localparam int unsigned MaxWindow = (1 << WindowWidth) - 1;
  localparam int unsigned TowerStepWidth = 12;
  localparam int unsigned TowerCountWidth = $clog2(NumTowers + 1);

  // Window length of an accept that reads the given number of towers
  function automatic int unsigned accept_window(int unsigned length, int unsigned step,
                                                int unsigned towers);
    int unsigned window;
    window = (length < MinWindow) ? MinWindow : length;
    window += towers * step;
    return (window > MaxWindow) ? MaxWindow : window;
  endfunction

  localparam int unsigned PreWindowWidth = 10;
  localparam int unsigned PileCountWidth = 16;
  localparam int unsigned PairIdxWidth = 4;
  localparam int unsigned MultWidth = 7;
  localparam int unsigned CounterWidth = 32;

  // Events and streams
  localparam int unsigned TimeWidth = 64;
  localparam int unsigned SeqWidth = 32;
  localparam int unsigned EpochWidth = 16;
  localparam int unsigned BeatWidth = 64;
  localparam int unsigned MsgBeats = 3;
  localparam int unsigned RecBeats = 8;
  localparam int unsigned MsgDepth = 8;
  localparam int unsigned RecDepth = 4;

  typedef logic [TimeWidth-1:0] time_t;
  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [EpochWidth-1:0] epoch_t;
  typedef logic [BeatWidth-1:0] beat_t;

  // SEC-DED Hsiao (39,32)
  localparam int unsigned DataWidth = 32;
  localparam int unsigned CheckWidth = 7;
  localparam int unsigned CodeWidth = DataWidth + CheckWidth;

  typedef logic [CodeWidth-1:0] code_t;

  // Check-matrix column of every data bit (the first 32 weight-3 values in ascending order)
  localparam logic [CheckWidth-1:0] HsiaoColumn[DataWidth] = '{
      7'h07,
      7'h0b,
      7'h0d,
      7'h0e,
      7'h13,
      7'h15,
      7'h16,
      7'h19,
      7'h1a,
      7'h1c,
      7'h23,
      7'h25,
      7'h26,
      7'h29,
      7'h2a,
      7'h2c,
      7'h31,
      7'h32,
      7'h34,
      7'h38,
      7'h43,
      7'h45,
      7'h46,
      7'h49,
      7'h4a,
      7'h4c,
      7'h51,
      7'h52,
      7'h54,
      7'h58,
      7'h61,
      7'h62
  };

  // Configuration image
  localparam int unsigned ImgAddrWidth = 9;
  localparam int unsigned ImgWords = 1 << ImgAddrWidth;

  typedef logic [ImgAddrWidth-1:0] img_addr_t;

  typedef enum logic [1:0] {
    ImgStaging  = 2'd0,
    ImgActive   = 2'd1,
    ImgLastGood = 2'd2
  } img_sel_e;

  localparam int unsigned NumImages = 3;

  typedef logic [NumImages-1:0] img_flags_t;

  // Copies of a plain image word and of the configuration master's state
  localparam int unsigned NumCopies = 3;

  typedef logic [NumCopies-1:0] copy_mask_t;

  localparam copy_mask_t AllCopies = '1;

  // A write decides the vote of a word when it loads two copies or more
  function automatic logic copies_decide_vote(copy_mask_t copies);
    return $countones(copies) >= 2;
  endfunction

  // Units that hold plain image words, in the order of their upset flags
  typedef enum int unsigned {
    UpsetIn   = 0,
    UpsetTrk  = 1,
    UpsetAcd  = 2,
    UpsetPu   = 3,
    UpsetL2   = 4,
    UpsetMenu = 5,
    UpsetRo   = 6,
    UpsetCal  = 7
  } upset_unit_e;

  localparam int unsigned NumUpsetUnits = 8;

  typedef img_flags_t [NumUpsetUnits-1:0] unit_upsets_t;

  // Upset flags as CFG_UPSET_FLAGS shows them: unit u in [4u+2:4u] up to the readout, the
  // calorimeter in [31:29] and the master's cells in [28]
  localparam int unsigned UpsetUnitStride = 4;
  localparam int unsigned UpsetCfgBit = 28;
  localparam int unsigned UpsetCalBit = 29;
  localparam int unsigned NumUpsetFlags = NumUpsetUnits * NumImages + 1;
  localparam int unsigned UpsetCountWidth = 16;

  typedef logic [NumUpsetFlags-1:0] upset_flags_t;

  function automatic logic [31:0] upset_flags_word(upset_flags_t flags);
    logic [31:0] word;
    word = '0;
    for (int unsigned unit = 0; unit < UpsetCal; unit++) begin
      word[UpsetUnitStride*unit+:NumImages] = flags[NumImages*unit+:NumImages];
    end
    word[UpsetCalBit+:NumImages] = flags[NumImages*UpsetCal+:NumImages];
    word[UpsetCfgBit] = flags[NumUpsetFlags-1];
    return word;
  endfunction

  localparam int unsigned NumMaskWords = (NumLines + 31) / 32;
  localparam int unsigned NumDelayWords = (NumLines + 7) / 8;
  localparam int unsigned MapWordsPerTower = (NumTiles + 31) / 32;
  localparam int unsigned NumMapWords = NumTowers * MapWordsPerTower;
  localparam int unsigned NumTableWords = NumTableEntries / 2;
  localparam int unsigned NumEccWords = NumTableWords + NumMapWords;

  localparam img_addr_t ImgRoCtrl = 9'h000;
  localparam img_addr_t ImgPuCtrl = 9'h001;
  localparam img_addr_t ImgAcdCtrl = 9'h002;
  localparam img_addr_t ImgMenuCtrl = 9'h003;
  localparam img_addr_t ImgL2Ctrl = 9'h004;
  localparam img_addr_t ImgRoTowers = 9'h005;
  localparam img_addr_t ImgL2LimitBase = 9'h006;
  localparam img_addr_t ImgInClassBase = 9'h010;
  localparam img_addr_t ImgCalThreshold = 9'h014;
  localparam img_addr_t ImgCalCtrl = 9'h015;
  localparam img_addr_t ImgTrkBase = 9'h020;
  localparam img_addr_t ImgEngineBase = 9'h030;
  localparam img_addr_t ImgMaskBase = 9'h040;
  localparam img_addr_t ImgDelayBase = 9'h080;
  localparam img_addr_t ImgTableBase = 9'h100;
  localparam img_addr_t ImgMapBase = 9'h180;

  localparam int unsigned NumInClasses = 4;

  function automatic logic img_in_range(img_addr_t addr, img_addr_t base, int unsigned count);
    return (int'(addr) >= int'(base)) && (int'(addr) < int'(base) + int'(count));
  endfunction

  // Word ranges of the image, each held by one unit
  typedef struct packed {
    img_addr_t   base;
    int unsigned count;
  } img_range_t;

  localparam int unsigned NumImgRanges = 15;

  localparam img_range_t ImgRanges[NumImgRanges] = '{
      '{ImgRoCtrl, 1},
      '{ImgPuCtrl, 1},
      '{ImgAcdCtrl, 1},
      '{ImgMenuCtrl, 1},
      '{ImgL2Ctrl, 1},
      '{ImgRoTowers, 1},
      '{ImgL2LimitBase, NumDistClasses},
      '{ImgInClassBase, NumInClasses},
      '{ImgCalThreshold, 2},
      '{ImgTrkBase, NumTowers},
      '{ImgEngineBase, NumEngines},
      '{ImgMaskBase, NumMaskWords},
      '{ImgDelayBase, NumDelayWords},
      '{ImgTableBase, NumTableWords},
      '{ImgMapBase, NumMapWords}
  };

  function automatic logic img_is_ecc(img_addr_t addr);
    return img_in_range(addr, ImgTableBase, NumTableWords) ||
        img_in_range(addr, ImgMapBase, NumMapWords);
  endfunction

  function automatic logic img_is_defined(img_addr_t addr);
    logic defined;
    defined = 1'b0;
    for (int unsigned range = 0; range < NumImgRanges; range++) begin
      defined |= img_in_range(addr, ImgRanges[range].base, ImgRanges[range].count);
    end
    return defined;
  endfunction

  // No word held by two units, and every range inside the image
  function automatic logic img_ranges_disjoint();
    for (int unsigned word = 0; word < ImgWords; word++) begin
      int unsigned owners;
      owners = 0;
      for (int unsigned range = 0; range < NumImgRanges; range++) begin
        owners +=
            int'(img_in_range(img_addr_t'(word), ImgRanges[range].base, ImgRanges[range].count));
      end
      if (owners > 1) return 1'b0;
    end
    for (int unsigned range = 0; range < NumImgRanges; range++) begin
      if (int'(ImgRanges[range].base) + ImgRanges[range].count > ImgWords) return 1'b0;
    end
    return 1'b1;
  endfunction

  localparam bit ImgLayoutDisjoint = img_ranges_disjoint();

  // Readout scope of an engine
  typedef enum logic [1:0] {
    ScopeEnabled    = 2'd0,
    ScopeSet        = 2'd1,
    ScopeNeighbours = 2'd2,
    ScopeNone       = 2'd3
  } readout_scope_e;

  typedef logic [NumTowers-1:0] tower_set_t;

  // Towers next to a tower on the grid, diagonals included
  function automatic tower_set_t tower_neighbours(int unsigned tower);
    tower_set_t near;
    near = '0;
    for (int unsigned other = 0; other < NumTowers; other++) begin
      near[other] = other != tower && abs_diff(tower_column(tower), tower_column(other)) <= 1 &&
          abs_diff(tower_row(tower), tower_row(other)) <= 1;
    end
    return near;
  endfunction

  // Image word fields
  typedef struct packed {
    logic [TowerStepWidth-1:0] tower_step;
    logic [NumBusy-1:0]        busy_enable;
    logic [WindowWidth-1:0]    window_len;
  } ro_ctrl_t;

  typedef struct packed {
    logic [DataWidth-NumTowers-1:0] reserved;
    logic [NumTowers-1:0]           enable;
  } ro_towers_t;

  typedef struct packed {
    logic [21:0]               reserved;
    logic [PreWindowWidth-1:0] pre_window;
  } pu_ctrl_t;

  typedef struct packed {
    logic [24:0] reserved;
    logic [6:0]  cno_min;
  } acd_ctrl_t;

  typedef struct packed {
    logic [15:0]         reserved;
    cal_src_e            cal_hi_source;
    cal_src_e            cal_lo_source;
    logic [NumSpare-1:0] spare_enable;
    cond_t               request_mask;
  } menu_ctrl_t;

  typedef struct packed {
    cal_sum_t high;
    cal_sum_t low;
  } cal_threshold_t;

  typedef struct packed {
    logic [CalSpanWidth-1:0]    peak_span;
    logic [CalTimeoutWidth-1:0] timeout;
    logic                       reserved_15;
    logic [AcdStretchWidth-1:0] stretch;
    logic [DelayWidth-1:0]      delay;
    logic [1:0]                 reserved_2;
    logic [1:0]                 samples_less_one;
  } cal_ctrl_t;

  typedef struct packed {
    logic [10:0]                reserved;
    logic [AgeWidth-1:0]        stale_threshold;
    logic                       reserved_11;
    logic [FilterWidth-1:0]     filter_len;
    logic [TrkStretchWidth-1:0] stretch;
  } in_class_t;

  typedef struct packed {
    logic [11:0] reserved;
    logic [2:0]  run_len;
    logic        or_mode;
    logic [15:0] layer_mask;
  } trk_ctrl_t;

  typedef struct packed {
    logic [4:0]                 reserved;
    readout_scope_e             scope;
    logic [FilterMaskWidth-1:0] filter_mask;
    logic                       inhibit;
    mode_t                      mode;
    logic [PrescaleWidth-1:0]   prescale;
  } engine_ctrl_t;

  typedef struct packed {
    logic [11:0]            reserved;
    logic [SettleWidth-1:0] settle;
    sample_t sample;
  } l2_ctrl_t;

  typedef struct packed {
    logic [19:0]             reserved_12;
    logic [PairIdxWidth-1:0] max_diff;
    logic [3:0]              reserved_4;
    logic [PairIdxWidth-1:0] min_diff;
  } l2_limit_t;

  // Default image
  localparam logic [31:0] DefaultRoCtrl = 32'h000F_03C0;
  localparam logic [31:0] DefaultPuCtrl = 32'h0000_0000;
  localparam logic [31:0] DefaultAcdCtrl = 32'h0000_0001;
  localparam logic [31:0] DefaultMenuCtrl = 32'h0000_0F01;
  localparam logic [31:0] DefaultL2Ctrl = 32'h0000_0000;
  localparam logic [31:0] DefaultRoTowers = 32'((64'd1 << NumTowers) - 1);
  localparam logic [31:0] DefaultL2Limit = 32'h0000_0F00;
  localparam logic [31:0] DefaultInClass = 32'h001F_F210;
  localparam logic [31:0] DefaultCalThreshold = 32'h0000_0000;
  localparam logic [31:0] DefaultCalCtrl = 32'h0100_1000;
  localparam logic [31:0] DefaultTrkCtrl = 32'h0006_0000;
  localparam logic [31:0] DefaultEngineCtrl = 32'h0000_0000;
  localparam logic [31:0] DefaultTableWord = 32'h0001_0001;
  localparam logic [31:0] DefaultMapWord = 32'h0000_0000;

  // Config bus, one operation a tick
  typedef struct packed {
    logic       wr;
    logic       rd;
    img_sel_e   img;
    img_addr_t  addr;
    code_t      wdata;
    copy_mask_t copies;
    logic       commit;
    logic       restore;
  } cfg_bus_t;

  localparam int unsigned CfgReadLatency = 2;

  // Tracker primitives at PrimOutTick
  typedef struct packed {
    logic [NumTowers-1:0]                   tower;
    logic [NumTowers-1:0][PairIdxWidth-1:0] first_pair;
    logic [NumPairs-1:0]                    stale_layers;
  } trk_prim_t;

  // Shield primitives at PrimOutTick
  typedef struct packed {
    logic [NumTowers-1:0] shadow;
    logic [NumTiles-1:0]  tile_lo;
    logic [MultWidth-1:0] mult;
    logic                 cno;
    logic                 ecc_err;
  } acd_prim_t;

  // Calorimeter sum primitives at PrimOutTick
  typedef struct packed {
    logic link_down;
    logic high;
    logic low;
  } cal_prim_t;

  // Event context, latched at the request tick
  typedef struct packed {
    logic                                   cal_down;
    cond_t                                  cond;
    logic [NumTowers-1:0]                   tower;
    logic [NumTowers-1:0][PairIdxWidth-1:0] first_pair;
    logic [NumTiles-1:0]                    tile_lo;
    logic [MultWidth-1:0]                   mult;
    logic                                   cno;
    logic [NumPairs-1:0]                    stale_layers;
  } evt_ctx_t;

  // Readout settings of the image in use, read by the menu's readout stages
  typedef struct packed {
    logic [WindowWidth-1:0]    window_len;
    logic [TowerStepWidth-1:0] tower_step;
    tower_set_t                tower_enable;
  } readout_cfg_t;

  // Decision slot presented to the accept stage
  // A removed request is a filter hit that was not sampled. It never passes.
  typedef struct packed {
    logic                   req;
    logic                   pass;
    logic                   removed;
    logic sample;
    filter_class_e          filter_class;
    engine_t                engine;
    mode_t                  mode;
    logic                   ecc_err;
    logic                   cfg_dead;
    logic                   pile_req;
    tower_set_t             tower_read;
    logic [WindowWidth-1:0] window_len;
  } menu_slot_t;

  // Accepted event handed to vt_evt and vt_pu
  typedef struct packed {
    engine_t                engine;
    mode_t                  mode;
    logic                   ecc_err;
    logic sample;
    filter_class_e          filter_class;
    tower_set_t             tower_read;
    logic [WindowWidth-1:0] window_len;
    evt_ctx_t               ctx;
  } accept_info_t;

  // Pile-up result, valid with its done strobe
  typedef struct packed {
    cal_sum_t                  energy;
    logic                      pre_flag;
    logic                      in_flag;
    logic [PileCountWidth-1:0] in_count;
    logic [NumTiles-1:0]       late_tiles;
  } pile_info_t;

  // Dead-time classes in priority order
  typedef enum logic [2:0] {
    TickWindow = 3'd0,
    TickBusy   = 3'd1,
    TickFifo   = 3'd2,
    TickConfig = 3'd3,
    TickLive   = 3'd4
  } tick_class_e;

  localparam int unsigned NumTickClasses = 5;
  localparam int unsigned NumLostCauses = 3;
  localparam int unsigned NumSnapWords = 11;

  // Counter snapshot taken at a strobe
  typedef struct packed {
    time_t                   strobe_time;
    logic [CounterWidth-1:0] live;
    logic [CounterWidth-1:0] dead_window;
    logic [CounterWidth-1:0] dead_busy;
    logic [CounterWidth-1:0] dead_fifo;
    logic [CounterWidth-1:0] dead_config;
    logic [CounterWidth-1:0] lost_window;
    logic [CounterWidth-1:0] lost_busy;
    logic [CounterWidth-1:0] lost_fifo;
    logic [CounterWidth-1:0] filtered;
  } snapshot_t;

  // Configuration commands
  localparam logic [31:0] CommitKey = 32'h5654_434B;

  typedef enum logic [31:0] {
    CmdArm      = 32'd1,
    CmdDisarm   = 32'd2,
    CmdRollback = 32'd3
  } cfg_cmd_e;

  typedef enum logic [3:0] {
    ErrNone        = 4'd0,
    ErrCrcMismatch = 4'd1,
    ErrStagingEcc  = 4'd2,
    ErrBadCommand  = 4'd3,
    ErrBadKey      = 4'd4,
    ErrNotArmed    = 4'd5,
    ErrBusy        = 4'd6,
    ErrNoLastGood  = 4'd7,
    ErrLastGoodEcc = 4'd8
  } cfg_err_e;

  // Interrupt sources
  typedef enum int unsigned {
    IrqArmDone     = 0,
    IrqArmFail     = 1,
    IrqSwitch      = 2,
    IrqCmdErr      = 3,
    IrqActiveEcc   = 4,
    IrqLastGoodEcc = 5,
    IrqFallback    = 6,
    IrqScrubFix    = 7,
    IrqStrobe      = 8,
    IrqFlywheel    = 9,
    IrqUpset       = 10,
    IrqCal         = 11,
    IrqSpw         = 12,
    IrqTimeCode    = 13,
    IrqRmap        = 14
  } irq_bit_e;

  localparam int unsigned NumIrq = 15;

  // SpaceWire port
  localparam int unsigned SpwStartPeriod = 48;
  localparam int unsigned SpwMinPeriod = 2;
  localparam int unsigned SpwMaxPeriod = 240;
  localparam int unsigned SpwResetTicks = 3072;
  localparam int unsigned SpwWaitTicks = 6144;
  localparam int unsigned SpwStartTicks = 6144;
  localparam int unsigned SpwDisconnectTicks = 408;
  localparam int unsigned SpwGuardTicks = 3456;
  localparam int unsigned SpwMaxCredit = 56;
  localparam int unsigned SpwFctCredit = 8;
  localparam int unsigned SpwCreditWidth = 6;
  localparam int unsigned SpwTimeoutWidth = 24;
  localparam int unsigned SpwCountWidth = 16;
  localparam int unsigned MsgBytes = MsgBeats * BeatWidth / 8;

  typedef logic [1:0] route_t;
  typedef logic [SpwCreditWidth-1:0] spw_credit_t;
  typedef logic [MsgBeats-1:0][BeatWidth-1:0] msg_beats_t;

  localparam int unsigned RouteStream = 0;
  localparam int unsigned RouteSpw = 1;

  // Route of a message, 0 acting as the stream port alone
  function automatic route_t route_of(route_t route);
    return (route == '0) ? route_t'(1) : route;
  endfunction

  typedef enum logic [2:0] {
    SpwErrorReset = 3'd0,
    SpwErrorWait  = 3'd1,
    SpwReady      = 3'd2,
    SpwStarted    = 3'd3,
    SpwConnecting = 3'd4,
    SpwRun        = 3'd5
  } spw_state_e;

  // Character handed to the transmitter or taken by the receiver
  typedef enum logic [1:0] {
    SpwCharData = 2'd0,
    SpwCharEop  = 2'd1,
    SpwCharEep  = 2'd2
  } spw_kind_e;

  typedef struct packed {
    spw_kind_e  kind;
    logic [7:0] data;
  } spw_nchar_t;

  // Settings of the port, plain registers
  typedef struct packed {
    logic                       enable;
    logic                       addr_enable;
    logic [7:0]                 addr;
    logic                       pid_enable;
    logic [7:0]                 pid;
    route_t                     route;
    logic [7:0]                 rate;
    logic [SpwTimeoutWidth-1:0] credit_timeout;
  } spw_cfg_t;

  typedef struct packed {
    spw_state_e  state;
    spw_credit_t tx_credit;
    spw_credit_t rx_credit;
  } spw_status_t;

  // Counted events of the port, each high for one tick
  typedef struct packed {
    logic disconnect;
    logic parity;
    logic escape;
    logic credit;
    logic char_sequence;
    logic start_timeout;
    logic credit_timeout;
    logic left_run;
    logic resent;
    logic received;
    logic sent;
  } spw_events_t;

  // Time codes of the SpaceWire port
  localparam int unsigned SpwTimeWidth = 6;

  typedef logic [SpwTimeWidth-1:0] spw_time_t;

  // A code as sent: control flags [7:6], time value [5:0]
  typedef logic [7:0] spw_code_t;

  // Time-master settings, plain registers; the counter write is a pulse on the access tick
  typedef struct packed {
    logic      master;
    logic      tx_write;
    spw_time_t tx_value;
  } spw_tc_cfg_t;

  typedef struct packed {
    spw_time_t rx_time;
    spw_code_t last_code;
    spw_time_t tx_time;
    time_t     capture_time;
    spw_code_t capture_code;
  } spw_tc_status_t;

  // Counted time-code events, each high for one tick
  typedef struct packed {
    logic tick;
    logic out_of_step;
    logic reserved;
    logic sent;
    logic lost;
  } spw_tc_events_t;

  // RMAP target
  localparam int unsigned SpwRxQueueDepth = 64;
  localparam int unsigned RmapBufferWords = 64;
  localparam int unsigned RmapStatusWidth = 8;
  localparam int unsigned RmapTidWidth = 16;
  localparam logic [7:0] RmapProtocolId = 8'h01;
  localparam logic [7:0] RmapLogicalAddrReset = 8'hFE;
  localparam logic [7:0] PidUserFirst = 8'hF0;
  localparam logic [7:0] PidUserLast = 8'hFE;

  typedef enum logic [RmapStatusWidth-1:0] {
    RmapOk          = 8'd0,
    RmapBadCommand  = 8'd2,
    RmapBadKey      = 8'd3,
    RmapBadDataCrc  = 8'd4,
    RmapEarlyEop    = 8'd5,
    RmapTooMuchData = 8'd6,
    RmapEep         = 8'd7,
    RmapNotPossible = 8'd10
  } rmap_status_e;

  // Target settings, read when a packet's first byte is read
  typedef struct packed {
    logic       enable;
    logic [7:0] addr;
    logic [7:0] key;
  } rmap_cfg_t;

  // Outcome of a command, valid for one tick on the tick the command ends
  typedef struct packed {
    logic                    valid;
    rmap_status_e            status;
    logic [RmapTidWidth-1:0] tid;
  } rmap_result_t;

  // Counted events of the target, each high for one tick
  typedef struct packed {
    logic done;
    logic error;
    logic header;
    logic discarded;
    logic reply_sent;
    logic reply_dropped;
  } rmap_events_t;

  // Word access of the register block by the RMAP target
  // The request holds from its setup tick until the tick after its answer.
  typedef struct packed {
    logic                 req;
    logic                 write;
    logic [15:0]          addr;
    logic [DataWidth-1:0] wdata;
  } reg_access_t;

  typedef struct packed {
    logic                 ack;
    logic                 err;
    logic [DataWidth-1:0] rdata;
  } reg_answer_t;

  // Masters of the register block, each with its own latched pairs
  localparam int unsigned NumMasters = 2;

  typedef enum logic {
    MasterApb  = 1'b0,
    MasterRmap = 1'b1
  } master_e;

  // Step the RMAP CRC-8 by one byte: x^8 + x^2 + x + 1, least significant bit first
  function automatic logic [7:0] rmap_crc8(logic [7:0] crc, logic [7:0] data);
    logic [7:0] value;
    value = crc ^ data;
    for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
      value = value[0] ? ((value >> 1) ^ 8'hE0) : (value >> 1);
    end
    return value;
  endfunction

  // Register window to the images
  typedef struct packed {
    logic                 req;
    logic                 write;
    img_sel_e             img;
    img_addr_t            addr;
    logic [DataWidth-1:0] wdata;
  } img_access_t;

endpackage
