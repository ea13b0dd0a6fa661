// Top-level testbench classes

// Tick arithmetic mixes 32-bit draws and settings with 64-bit ticks throughout.
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

package vt_tb_pkg;
  import vt_tb_build_pkg::*;

  typedef bit [NumLines-1:0] lines_t;
  typedef bit [511:0] item_t;

  // reference model
  import "DPI-C" function void vt_model_init(input int small_build);
  import "DPI-C" function void vt_model_reset();
  import "DPI-C" function int vt_model_step(input lines_t lines, input int pps, input int fe_busy,
                                            input int acc_last_hs, input int rec_last_hs);
  import "DPI-C" function int vt_model_apb_write(input int addr, input int unsigned data, input int strb);
  import "DPI-C" function int vt_model_apb_read(input int addr, output int unsigned data);
  import "DPI-C" function int vt_model_pop_msg(output bit [63:0] beat0, output bit [63:0] beat1,
                                               output bit [63:0] beat2);
  import "DPI-C" function int vt_model_pop_rec(output bit [511:0] record);
  import "DPI-C" function int unsigned vt_model_tower_read();
  import "DPI-C" function int unsigned vt_model_image_word(input int image, input int address);
  import "DPI-C" function longint unsigned vt_model_tick();
  import "DPI-C" function int vt_model_epoch();
  import "DPI-C" function int vt_model_window_open();
  import "DPI-C" function int vt_model_lock_refusal(input int addr, input int strb);
  import "DPI-C" function int unsigned vt_model_counter(input int set, input int index);
  import "DPI-C" function int vt_model_irq();
  import "DPI-C" function int vt_model_irq_check(input int level);
  import "DPI-C" function int vt_model_read_check(input int addr, input int unsigned seen);
  import "DPI-C" function string vt_model_allowed();
  import "DPI-C" function int vt_model_bounded_reads();
  import "DPI-C" function string vt_model_error();
  import "DPI-C" function int unsigned vt_model_active_word_at(input int address, input longint tick);
  import "DPI-C" function void vt_model_cal_capture(input int sum, input int parity);
  import "DPI-C" function void vt_model_cal_capture_open(input int sum, input int parity, input int late, input int lossy);
  import "DPI-C" function int vt_model_cal_branches();
  import "DPI-C" function longint vt_model_cal_late();
  import "DPI-C" function longint vt_model_cal_lost();
  import "DPI-C" function longint vt_model_cal_unresolved();
  import "DPI-C" function int vt_model_pop_link(output bit [63:0] beat0, output bit [63:0] beat1,
                                                output bit [63:0] beat2);
  import "DPI-C" function void vt_model_spw_event(input int kind, input longint first, input longint last);
  import "DPI-C" function void vt_model_spw_packet(input int unsigned seq, input longint eop);
  import "DPI-C" function void vt_model_spw_down(input longint first, input longint last);
  import "DPI-C" function longint vt_model_spw_next();
  import "DPI-C" function longint vt_model_spw_abandoned();
  import "DPI-C" function void vt_model_spw_tc_received(input int code, input longint k, input longint f,
                                                       input int parity_ok, input int in_run);
  import "DPI-C" function void vt_model_spw_tc_sent(input int code, input longint pins);
  import "DPI-C" function void vt_model_spw_tc_cut(input longint pins);
  import "DPI-C" function void vt_model_spw_tc_run(input int in_run, input longint first, input longint last);
  import "DPI-C" function longint vt_model_spw_tc_codes(input int outcome);
  import "DPI-C" function void vt_model_spw_tc_wait(output longint longest, output longint bound);
  import "DPI-C" function int vt_model_spw_tc_strobe(output longint tick);
  import "DPI-C" function void vt_model_apb_setup(input longint setup, input int write, input int addr);
  import "DPI-C" function longint vt_model_apb_start();
  import "DPI-C" function int vt_model_spw_head(input longint start, output int head);
  import "DPI-C" function void vt_model_rmap_char(input int kind, input int data, input longint k);
  import "DPI-C" function int vt_model_rmap_reply(output longint ready, output longint earliest);
  import "DPI-C" function int vt_model_rmap_reply_byte(input int index);
  import "DPI-C" function void vt_model_rmap_reply_sent(input longint pins);
  import "DPI-C" function longint vt_model_rmap_link_clear();
  import "DPI-C" function longint vt_model_rmap_state(input int what);
  import "DPI-C" function int vt_model_rmap_crc8_byte(input int crc, input int data);
  import "DPI-C" function void vt_model_time_preset(input longint tick, input longint unsigned value);

  // constants of the software register header
  import "DPI-C" function int vt_tb_const(input string name);
  import "DPI-C" function longint vt_tb_const64(input string name);

  // Condition word bits
  localparam int CondTkr = 0;
  localparam int CondRoi = 1;
  localparam int CondCalLo = 2;
  localparam int CondCalHi = 3;
  localparam int CondCno = 4;
  localparam int CondPeriodic = 5;
  localparam int CondSolicited = 6;
  localparam int CondExternal = 7;

  // Clock period in time units. The units are fine enough to place the calorimeter clock's edges
  // between the edges of clk_i.
  localparam int Period = 2080;

  // Phase after a clk_i rising edge at which the testbench changes a reset: one unit after the
  // tick's checks, so every thread woken on that tick has run first, and clear of the calorimeter
  // edges, which fall from Period / 8 to 5 Period / 8
  localparam int ResetPhase = Period * 3 / 4 + 1;

  // Snapshot set
  localparam int SnapWords = 11;
  localparam int SnapFiltered = 10;

  // Beats of an accept message and a record
  localparam int MsgBeats = 3;
  localparam int RecBeats = 8;

  // Readout fields, in beat 2 of a message and beat 7 of a record
  localparam int MsgTowersBit = 2 * 64;
  localparam int MsgWindowBit = 2 * 64 + 16;
  localparam int MsgClassBit = 2 * 64 + 32;
  localparam int MsgSampleBit = 2 * 64 + 34;
  localparam int RecTowersBit = 7 * 64;
  localparam int RecWindowBit = 7 * 64 + 16;
  localparam int RecClassBit = 7 * 64 + 32;
  localparam int RecSampleBit = 7 * 64 + 34;

  // Readout scopes of an engine
  localparam int ScopeEnabled = 0;
  localparam int ScopeSet = 1;
  localparam int ScopeNeighbours = 2;
  localparam int ScopeNone = 3;

  // Every tower of the build, one bit each
  localparam bit [15:0] AllTowers = 16'((32'd1 << Towers) - 1);

  // Request tick before the accept tick, and the ticks after it on which the readout words are read
  localparam int DecisionLag = 28;
  localparam int EngineRead = 2;
  localparam int EnableRead = 20;
  localparam int WindowRead = 22;

  // Window of an accept against its readout word: max(L, 64), longer by n * Lt, or held at 65,535
  localparam int SpanBase = 0;
  localparam int SpanExtended = 1;
  localparam int SpanSaturated = 2;

  function automatic int trk_chan(int tower, int pair, int plane);
    return (tower * Pairs + pair) * 2 + plane;
  endfunction

  // Tower grid
  function automatic int tower_column(int t);
    return t % GridColumns;
  endfunction

  function automatic int tower_row(int t);
    return t / GridColumns;
  endfunction

  // Tower at a column and row, or -1 off the grid
  function automatic int tower_at(int col, int row);
    if (col < 0 || col >= GridColumns || row < 0 || row >= GridRows) return -1;
    return row * GridColumns + col;
  endfunction

  function automatic bit next_to(int a, int b);
    int dc = tower_column(a) - tower_column(b);
    int dr = tower_row(a) - tower_row(b);
    return a != b && dc >= -1 && dc <= 1 && dr >= -1 && dr <= 1;
  endfunction

  // Towers next to tower t, not t itself
  function automatic bit [15:0] neighbours(int t);
    bit [15:0] n = 0;
    for (int u = 0; u < Towers; u++) n[u] = next_to(t, u);
    return n;
  endfunction

  // A tower set and every tower next to one of its towers
  function automatic bit [15:0] with_neighbours(bit [15:0] set);
    bit [15:0] n = set & AllTowers;
    for (int t = 0; t < Towers; t++) if (set[t]) n |= neighbours(t);
    return n;
  endfunction

  // xorshift64* generator
  class vt_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
      void'(next());
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'd2685821657736338717;
    endfunction

    function int unsigned below(int unsigned n);
      longint unsigned x;
      if (n == 0) return 0;
      x = next() >> 32;
      return int'(x % longint'(n));
    endfunction

    function int range(int lo, int hi);
      return lo + int'(below(hi - lo + 1));
    endfunction

    function real uniform();
      return real'(next() >> 11) / 9007199254740992.0;
    endfunction

    function bit chance(real p);
      return uniform() < p;
    endfunction

    // Exponential gap for Poisson arrivals, at least one tick
    function int gap(real mean);
      real u;
      u = 1.0 - uniform();
      return int'(-mean * $ln(u)) + 1;
    endfunction
  endclass

  // Configuration image, kept the way software writes it
  class vt_image;
    bit [31:0] word[512];

    function new();
      set_default();
    endfunction

    // Draw calorimeter settings in randomize_legal, for runs with calorimeter traffic
    static bit with_cal;

    static function bit listed(int a);
      if (a >= 0 && a <= 5) return 1;
      if (a >= 'h006 && a < 'h006 + DistClasses) return 1;
      if (a >= 'h010 && a <= 'h015) return 1;
      if (a >= 'h020 && a < 'h020 + Towers) return 1;
      if (a >= 'h030 && a <= 'h03F) return 1;
      if (a >= 'h040 && a < 'h040 + MaskWords) return 1;
      if (a >= 'h080 && a < 'h080 + DelayWords) return 1;
      if (a >= 'h100 && a < 'h180 + Towers * TileWords) return 1;
      return 0;
    endfunction

    static function bit is_ecc(int a);
      return a >= 'h100 && a < 'h180 + Towers * TileWords;
    endfunction

    function void set_default();
      foreach (word[a]) word[a] = 0;
      word['h000] = 32'h000F_03C0;
      word['h001] = 0;
      word['h002] = 1;
      word['h003] = 32'h0000_0F01;
      word['h005] = 32'(AllTowers);
      for (int k = 0; k < DistClasses; k++) word['h006 + k] = 32'h0000_0F00;
      for (int c = 0; c < 4; c++) word['h010 + c] = 32'h001F_F210;
      word['h015] = 32'h0100_1000;
      for (int t = 0; t < Towers; t++) word['h020 + t] = 32'h0006_0000;
      for (int w = 'h100; w < 'h180; w++) word[w] = 32'h0001_0001;
    endfunction

    function vt_image copy();
      vt_image c = new();
      c.word = word;
      return c;
    endfunction

    // CRC-32 of the image, reflected, as zlib computes it
    function bit [31:0] crc();
      bit [31:0] c = 32'hFFFF_FFFF;
      for (int a = 0; a < 512; a++) begin
        if (!listed(a)) continue;
        for (int b = 0; b < 4; b++) begin
          c ^= 32'(word[a][8*b+:8]);
          for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
        end
      end
      return ~c;
    endfunction

    // Field accessors
    function int window();
      int l = int'(word['h000][15:0]);
      return l < 64 ? 64 : l;
    endfunction

    function void set_window(int l);
      word['h000][15:0] = 16'(l);
    endfunction

    function void set_busy_enables(bit [3:0] en);
      word['h000][19:16] = en;
    endfunction

    function void set_tower_step(int lt);
      word['h000][31:20] = 12'(lt);
    endfunction

    function int tower_step();
      return int'(word['h000][31:20]);
    endfunction

    // Bits of towers that the build does not have are not stored
    function void set_tower_enable(bit [15:0] enables);
      word['h005] = 32'(enables & AllTowers);
    endfunction

    function bit [15:0] tower_enable();
      return word['h005][15:0];
    endfunction

    function void set_menu(bit [7:0] request_mask, bit [3:0] spares);
      word['h003] = {20'h0, spares, request_mask};
    endfunction

    // Sources of CAL_LO and CAL_HI, after set_menu
    function void set_cal_sources(int low, int high);
      word['h003][13:12] = 2'(low);
      word['h003][15:14] = 2'(high);
    endfunction

    function int cal_source(int which);
      return which == 0 ? int'(word['h003][13:12]) : int'(word['h003][15:14]);
    endfunction

    // Sum thresholds and sum word
    function void set_sum_thresholds(int low, int high);
      word['h014] = {16'(high), 16'(low)};
    endfunction

    function void set_sum(int length, int delay, int stretch, int timeout, int span);
      word['h015] = {6'(span), 10'(timeout), 1'b0, 7'(stretch), 4'(delay), 2'b0, 2'(length - 1)};
    endfunction

    function int sum_threshold(int which);
      return which == 0 ? int'(word['h014][15:0]) : int'(word['h014][31:16]);
    endfunction

    function int sum_length();
      return int'(word['h015][1:0]) + 1;
    endfunction

    function int sum_delay();
      return int'(word['h015][7:4]);
    endfunction

    function int sum_stretch();
      return int'(word['h015][14:8]);
    endfunction

    function int sum_timeout();
      return int'(word['h015][25:16]);
    endfunction

    function int peak_span();
      return int'(word['h015][31:26]);
    endfunction

    // Random calorimeter settings
    function void randomize_cal(vt_rng rng);
      int low = rng.chance(0.15) ? 0 : rng.range(200, 4000);
      int high = rng.chance(0.15) ? 0 : low + rng.range(500, 20000);
      set_sum_thresholds(low, high > 65535 ? 65535 : high);
      set_sum(rng.range(1, 4), rng.below(16), rng.chance(0.1) ? 0 : rng.range(1, 127), rng.range(50, 1023),
              rng.chance(0.2) ? 0 : rng.below(64));
      set_cal_sources(rng.below(4), rng.below(4));
    endfunction

    function void set_filter(int sample, int settle);
      word['h004] = {12'h0, 4'(settle), 16'(sample)};
    endfunction

    function int sample_value();
      return int'(word['h004][15:0]);
    endfunction

    function int settle();
      return int'(word['h004][19:16]);
    endfunction

    function void set_limits(int k, int min_dl, int max_dl);
      word['h006 + k] = {20'h0, 4'(max_dl), 4'h0, 4'(min_dl)};
    endfunction

    function void set_filter_mask(int e, bit [3:0] mask);
      word['h030 + e][24:21] = mask;
    endfunction

    function bit [3:0] filter_mask(int e);
      return word['h030 + e][24:21];
    endfunction

    function void set_scope(int e, int scope);
      word['h030 + e][26:25] = 2'(scope);
    endfunction

    function int scope(int e);
      return int'(word['h030 + e][26:25]);
    endfunction

    // Towers read by an accept of engine e whose request has the given tower set
    function bit [15:0] towers_read(int e, bit [15:0] set);
      bit [15:0] towers;
      case (scope(e))
        ScopeEnabled: towers = AllTowers;
        ScopeSet: towers = set & AllTowers;
        ScopeNeighbours: towers = with_neighbours(set);
        default: towers = 0;
      endcase
      return towers & tower_enable();
    endfunction

    // Window length L(A) of an accept that reads the given towers
    function int read_window(bit [15:0] towers);
      longint length = longint'(window()) + longint'($countones(towers & AllTowers)) * longint'(tower_step());
      return length > 65535 ? 65535 : int'(length);
    endfunction

    function void set_class(int cls, int stretch, int filter, int stale);
      word['h010 + cls] = {11'h0, 9'(stale), 1'b0, 2'(filter), 9'(stretch)};
    endfunction

    function int stretch(int cls);
      return cls == 0 ? int'(word['h010][8:0]) : int'(word['h010 + cls][6:0]);
    endfunction

    function int filter(int cls);
      int f = int'(word['h010 + cls][10:9]);
      return f == 0 ? 1 : f;
    endfunction

    function void set_tower(int t, bit [15:0] layer_mask, bit or_mode, int run);
      word['h020 + t] = {12'h0, 3'(run), or_mode, layer_mask};
    endfunction

    function void set_engine(int e, int prescale, int mode, bit inhibit);
      word['h030 + e] = {11'h0, inhibit, 4'(mode), 16'(prescale)};
    endfunction

    function void set_mask(int chan, bit m);
      word['h040 + chan / 32][chan % 32] = m;
    endfunction

    function bit masked(int chan);
      return word['h040 + chan / 32][chan % 32];
    endfunction

    function void set_delay(int chan, int d);
      word['h080 + chan / 8][4*(chan%8)+:4] = 4'(d);
    endfunction

    function int delay(int chan);
      return int'(word['h080 + chan / 8][4*(chan%8)+:4]);
    endfunction

    function void set_entry(int w, bit [15:0] engines);
      word['h100 + w / 2][16*(w%2)+:16] = engines;
    endfunction

    function void set_map(int t, int tile, bit v);
      word['h180 + t * TileWords + tile / 32][tile % 32] = v;
    endfunction

    function bit map_bit(int t, int tile);
      return word['h180 + t * TileWords + tile / 32][tile % 32];
    endfunction

    function int class_of(int chan);
      if (chan < ChanLo) return 0;
      if (chan < ChanHi) return 1;
      if (chan < ChanExt) return 2;
      return 3;
    endfunction

    // Random legal settings; the knobs keep windows and stretches short enough for a test
    function void randomize_legal(vt_rng rng, int lmin, int lmax, real delay_prob, real mask_prob);
      set_default();
      set_window(rng.range(lmin, lmax));
      set_busy_enables(4'(rng.below(16)));
      word['h001] = rng.below(1024);
      word['h002] = rng.chance(0.4) ? 0 : rng.range(3, 12);
      set_menu(8'(rng.below(256)) | (rng.chance(0.85) ? 8'h01 : 8'h00) | 8'h04,
               4'(rng.below(16)));
      set_class(0, rng.range(8, 60), rng.below(4), rng.below(512));
      set_class(1, rng.range(4, 60), rng.below(4), rng.below(512));
      set_class(2, rng.range(4, 60), rng.below(4), rng.below(512));
      set_class(3, rng.range(2, 60), rng.below(4), rng.below(512));
      for (int cls = 1; cls < 4; cls++) word['h010 + cls][8:7] = 2'(rng.below(4));
      for (int t = 0; t < Towers; t++) begin
        bit [15:0] lm = 0;
        if (rng.chance(0.2)) lm[rng.below(Pairs)] = 1'b1;
        set_tower(t, lm, rng.chance(0.2), rng.below(8));
      end
      for (int e = 0; e < 16; e++)
        set_engine(e, rng.chance(0.6) ? 0 : rng.range(1, 4), rng.below(16), rng.chance(0.15));
      for (int c = 0; c < NumLines; c++) begin
        if (rng.chance(mask_prob)) set_mask(c, 1'b1);
        if (rng.chance(delay_prob)) set_delay(c, rng.below(16));
      end
      for (int w = 0; w < 256; w++) begin
        bit [15:0] set = 0;
        for (int e = 0; e < 16; e++) if (rng.chance(0.2)) set[e] = 1'b1;
        if (set == 0 && rng.chance(0.9)) set[rng.below(16)] = 1'b1;
        set_entry(w, set);
      end
      for (int t = 0; t < Towers; t++) begin
        int n = rng.range(1, 3);
        for (int i = 0; i < n; i++) set_map(t, rng.below(Tiles), 1'b1);
      end
      if (with_cal) randomize_cal(rng);
    endfunction

    // Random filter settings on top of the rest of the image, drawn only by the filter tests
    function void randomize_filter(vt_rng rng);
      case (rng.below(5))
        0: set_filter(0, rng.below(16));
        1: set_filter(1, rng.below(16));
        2, 3: set_filter(rng.range(2, 4), rng.below(16));
        default: set_filter(rng.range(5, 40), rng.below(16));
      endcase
      for (int k = 0; k < DistClasses; k++) begin
        int low = rng.below(8);
        if (rng.chance(0.15)) set_limits(k, rng.range(8, 15), rng.below(8));
        else set_limits(k, low, low + rng.below(16 - low));
      end
      for (int e = 0; e < 16; e++) set_filter_mask(e, rng.chance(0.2) ? 4'h0 : 4'(rng.below(16)));
    endfunction

    // Random readout settings on top of the rest of the image, drawn only by the readout tests.
    // Steps are at most max_step, so that windows stay short unless a test asks for more.
    function void randomize_readout(vt_rng rng, int max_step = 32);
      bit [15:0] enables = AllTowers;
      for (int e = 0; e < 16; e++)
        case (rng.below(8))
          0, 1: set_scope(e, ScopeEnabled);
          2, 3, 4: set_scope(e, ScopeSet);
          5, 6: set_scope(e, ScopeNeighbours);
          default: set_scope(e, ScopeNone);
        endcase
      if (rng.chance(0.6))
        for (int t = 0; t < Towers; t++) enables[t] = rng.chance(0.75);
      set_tower_enable(enables);
      set_tower_step(rng.chance(0.25) ? 0 : rng.range(1, max_step));
    endfunction

    // Route one condition word to a plain engine: lowest in its set, not inhibited, no prescale
    function void make_plain(int cond_word, int engine);
      set_entry(cond_word, 16'(1 << engine));
      word['h030 + engine][15:0] = 0;
      word['h030 + engine][20] = 1'b0;
    endfunction
  endclass

  // Line, PPS and busy levels built from scheduled pulses
  class vt_lines;
    localparam int PpsChan = NumLines;
    localparam int BusyChan = NumLines + 1;
    localparam int AllChans = NumLines + 1 + BusyLines;

    int unsigned count[AllChans];
    int sched[longint][$];
    int noisy[$];
    real noise_prob;
    vt_rng rng;
    lines_t level;
    bit pps;
    bit [BusyLines-1:0] busy;

    function new(vt_rng rng);
      this.rng = rng;
      noise_prob = 0.0;
    endfunction

    // Pulse present at capture edges start to start+len-1
    function void pulse(int chan, longint start, int len);
      if (len <= 0) return;
      sched[start].push_back(chan * 2 + 1);
      sched[start+len].push_back(chan * 2);
    endfunction

    function void clear();
      sched.delete();
      noisy.delete();
      foreach (count[c]) count[c] = 0;
      level = '0;
      pps = 0;
      busy = 0;
    endfunction

    // Levels present at capture edge cyc
    function void advance(longint cyc);
      int now[$];
      foreach (noisy[i])
        if (rng.chance(noise_prob)) pulse(noisy[i], cyc, rng.range(1, 3));
      if (!sched.exists(cyc)) return;
      now = sched[cyc];
      foreach (now[i]) begin
        int chan = now[i] >> 1;
        if (now[i] & 1) count[chan]++;
        else if (count[chan] > 0) count[chan]--;
        if (chan < NumLines) level[chan] = count[chan] != 0;
        else if (chan == PpsChan) pps = count[chan] != 0;
        else busy[chan-BusyChan] = count[chan] != 0;
      end
      sched.delete(cyc);
    endfunction
  endclass

  // AXI4-Stream sink with random ready
  class vt_sink;
    string name;
    int beats_per_item;
    vt_rng rng;
    real ready_prob;
    bit hold_off;
    bit ready;
    bit [63:0] beats[$];
    item_t done_items[$];
    bit stalled;
    bit [63:0] stall_data;
    bit stall_last;
    longint valid_ticks;
    longint hs_beats;
    longint items;
    bit presented_first;

    function new(string name, int beats_per_item, vt_rng rng);
      this.name = name;
      this.beats_per_item = beats_per_item;
      this.rng = rng;
      ready_prob = 1.0;
    endfunction

    function void draw();
      if (hold_off) ready = 0;
      else if (ready_prob >= 1.0) ready = 1;
      else ready = rng.chance(ready_prob);
    endfunction

    function void flush();
      valid_ticks = 0;
      hs_beats = 0;
      items = 0;
      beats.delete();
      done_items.delete();
      stalled = 0;
      presented_first = 0;
    endfunction
  endclass

  class vt_apb_txn;
    bit write;
    int addr;
    bit [31:0] data;
    bit [3:0] strb;
    bit [31:0] rdata;
    bit err;
    bit done;
    bit aborted;
    int waits;
    longint tick;
    bit check;  // compare against the model
    bit setup_in_reset;
    longint setup_tick;
  endclass

  typedef class vt_env;
  typedef class vt_cal;
  typedef class vt_spw;

  // Test base
  class vt_test;
    vt_env env;
    string name;

    function new(vt_env env, string name);
      this.env = env;
      this.name = name;
    endfunction

    virtual task run();
    endtask
  endclass

  // Drivers, monitors and scoreboard around the model
  class vt_env;
    virtual vt_tb_if vif;
    virtual vt_tb_peer_if peer;
    vt_rng rng;
    vt_lines lines;
    vt_sink acc;
    vt_sink rec;
    vt_image staged;
    vt_image active;
    vt_image lastgood;
    vt_cal cal;
    vt_spw spw;

    // time
    longint cyc;
    longint tick;
    longint tick0_edge;
    bit in_reset;
    int high_edges;
    longint max_ticks;
    event tick_ev;
    event reset_point;

    // captured inputs of the current tick
    lines_t cap_lines;
    bit cap_pps;
    bit [BusyLines-1:0] cap_busy;

    // APB
    vt_apb_txn apb_q[$];
    vt_apb_txn apb_cur;
    int apb_state;
    int reg_cache[string];

    // scoreboard
    int errors;
    int max_errors;
    longint accepts;
    longint events;
    longint last_accept;
    int unsigned next_rec_seq;
    longint stream_messages;
    item_t exp_msg[$];
    longint exp_msg_due[$];
    int exp_msg_span[$];
    item_t exp_rec[$];
    longint exp_rec_due[$];
    longint msg_last_hs_tick;
    longint rec_last_hs_tick;
    bit exp_acc[longint];
    bit strict_accepts;
    longint quiet_until;
    int epoch_seen;
    int window_floor;
    bit trace;
    bit injecting;
    longint irq_rises;
    bit irq_prev;
    item_t last_msg;
    item_t last_rec;

    // readout of the accepts: towers read on the last accept tick, and the model's L(A) by accept tick
    bit [15:0] last_read;
    int window_of[longint];

    // floor of the last accept's window, and the floor before the last change with the tick it holds from
    int accept_floor;
    int floor_before;
    longint floor_from;

    // message beats and their copies in the record, by sequence number until the other one arrives
    bit [191:0] msg_copy[int unsigned];
    bit [191:0] rec_copy[int unsigned];

    // compared messages by number of towers read, and by window kind
    int read_counts[17];
    int window_kinds[3];

    // filter classes of the records seen, all and sampled
    int rec_class[4];
    int rec_sampled[4];

    // snapshot bookkeeping, and the sets of the last check
    longint snap_tick[int];
    int unsigned snap_count;
    bit [31:0] snap_last[SnapWords];
    bit [31:0] snap_prev[SnapWords];

    // cover
    bit [7:0] cov_cond;
    bit [3:0] cov_engine;
    bit [3:0] cov_mode;
    int cov_error;
    int cov_class;
    bit [1:0] cov_filter_class;
    bit cov_sample;
    int cov_read_count;
    int cov_span;
    int cov_copies;
    int cov_unit;
    int cov_image;
    int cov_flag;

    covergroup cg_msg;
      cp_tkr: coverpoint cov_cond[CondTkr];
      cp_roi: coverpoint cov_cond[CondRoi];
      cp_cal_lo: coverpoint cov_cond[CondCalLo];
      cp_cal_hi: coverpoint cov_cond[CondCalHi];
      cp_cno: coverpoint cov_cond[CondCno];
      cp_periodic: coverpoint cov_cond[CondPeriodic];
      cp_solicited: coverpoint cov_cond[CondSolicited];
      cp_external: coverpoint cov_cond[CondExternal];
      cp_engine: coverpoint cov_engine;
      cp_mode: coverpoint cov_mode;
      // ROI needs a triggering tower, so ROI without TKR has no bin
      cp_tkr_roi: coverpoint cov_cond[CondRoi:CondTkr] {
        bins neither = {2'b00};
        bins tkr = {2'b01};
        bins tkr_roi = {2'b11};
      }
    endgroup

    covergroup cg_cmd;
      cp_error: coverpoint cov_error {
        bins none = {0};
        bins crc = {1};
        bins staging_ecc = {2};
        bins bad_command = {3};
        bins bad_key = {4};
        bins not_armed = {5};
        bins busy = {6};
        bins no_lastgood = {7};
        bins lastgood_ecc = {8};
      }
    endgroup

    covergroup cg_class;
      cp_class: coverpoint cov_class {
        bins live = {0};
        bins window = {1};
        bins busy = {2};
        bins fifo = {3};
        bins configuration = {4};
        bins lost_window = {5};
        bins lost_busy = {6};
        bins lost_fifo = {7};
        bins filtered = {8};
      }
    endgroup

    covergroup cg_filter;
      cp_filter_class: coverpoint cov_filter_class;
      cp_sample: coverpoint cov_sample;
      cx_class_sample: cross cp_filter_class, cp_sample;
    endgroup

    covergroup cg_readout;
      cp_read: coverpoint cov_read_count {
        bins none = {0};
        bins one = {1};
        bins some = {[2:Towers-1]};
        bins every = {Towers};
      }
      cp_span: coverpoint cov_span {
        bins base = {SpanBase};
        bins extended = {SpanExtended};
        bins saturated = {SpanSaturated};
      }
    endgroup

    covergroup cg_upset;
      cp_copies: coverpoint cov_copies {
        bins mask[] = {[0:7]};
      }
      cp_unit: coverpoint cov_unit {
        bins unit[] = {[0:6]};
      }
      cp_image: coverpoint cov_image {
        bins image[] = {[0:2]};
      }
      cx_unit_image: cross cp_unit, cp_image;
    endgroup

    // Flag bits caught high by a CFG_UPSET_FLAGS read, unit u in 4u + image
    covergroup cg_upset_flag;
      cp_flag: coverpoint cov_flag {
        bins flag[] = {0, 1, 2, 4, 5, 6, 8, 9, 10, 12, 13, 14, 16, 17, 18, 20, 21, 22, 24, 25, 26};
      }
    endgroup

    function new(virtual vt_tb_if vif, virtual vt_tb_peer_if peer, longint unsigned seed);
      this.vif = vif;
      this.peer = peer;
      rng = new(seed);
      lines = new(rng);
      acc = new("acc", MsgBeats, rng);
      rec = new("rec", RecBeats, rng);
      staged = new();
      active = new();
      lastgood = new();
      max_errors = 10;
      void'($value$plusargs("MAX_ERRORS=%d", max_errors));
      trace = $test$plusargs("TRACE");
      max_ticks = 2_000_000;
      in_reset = 1;
      last_accept = -1;
      window_floor = 64;
      accept_floor = 64;
      floor_before = 64;
      floor_from = -1;
      cg_msg = new();
      cg_cmd = new();
      cg_class = new();
      cg_filter = new();
      cg_readout = new();
      cg_upset = new();
      cg_upset_flag = new();
      cal = new(this);
      spw = new(this);
    endfunction

    // Coverage of the injections and of the upset flags read
    function void cover_upset(int copies, int unit, int image);
      cov_copies = copies;
      cov_unit = unit;
      cov_image = image;
      cg_upset.sample();
    endfunction

    function void cover_flag(int bit_index);
      cov_flag = bit_index;
      cg_upset_flag.sample();
    endfunction

    // Reporting
    function void err(string msg);
      errors++;
      $display("ERROR tick %0d: %s", tick, msg);
      if (errors >= max_errors) begin
        $display("TEST FAILED (%0d errors)", errors);
        $fatal(1, "too many errors");
      end
    endfunction

    function void note(string msg);
      $display("[tick %0d] %s", tick, msg);
    endfunction

    function longint edge_of(longint t);
      return tick0_edge + t;
    endfunction

    // Register offsets and codes from the software header
    function int c(string name);
      if (!reg_cache.exists(name)) begin
        int v = vt_tb_const(name);
        if (v == -1) $fatal(1, "register header has no constant %s", name);
        reg_cache[name] = v;
      end
      return reg_cache[name];
    endfunction

    function longint c64(string name);
      longint v = vt_tb_const64(name);
      if (v == -1) $fatal(1, "register header has no constant %s", name);
      return v;
    endfunction

    // The header's image layout, fields and snapshot order must be the ones the images here are built with
    function void check_header();
      bit header_small = c64("BUILD_SMALL") != 0;
      int listed_words = 0;
      string names[$] = '{"IMG_TRK_BASE", "IMG_ENGINE_BASE", "IMG_MASK_BASE", "IMG_DELAY_BASE", "IMG_TABLE_BASE",
                          "IMG_MAP_BASE", "IN_FILTER_MASK", "IN_STALE_MASK", "TRK_RUN_LEN_MASK", "ENGINE_INHIBIT",
                          "SNAP_LIVE", "SNAP_DEAD_WINDOW", "SNAP_DEAD_BUSY", "SNAP_DEAD_FIFO", "SNAP_DEAD_CONFIG",
                          "SNAP_LOST_WINDOW", "SNAP_LOST_BUSY", "SNAP_LOST_FIFO", "SNAP_FILTERED", "IMG_L2_CTRL",
                          "IMG_L2_LIMIT_BASE", "L2_SETTLE_MASK", "L2_MAX_DIFF_MASK", "ENGINE_FILTER_MASK",
                          "VERSION_VALUE", "IMG_RO_CTRL", "IMG_RO_TOWERS", "RO_WINDOW_LEN_MASK", "RO_BUSY_ENABLE_MASK",
                          "RO_TOWER_STEP_SHIFT", "RO_TOWER_STEP_MASK", "DEFAULT_RO_CTRL", "DEFAULT_ENGINE_CTRL",
                          "ENGINE_SCOPE_SHIFT", "ENGINE_SCOPE_MASK", "SCOPE_ENABLED", "SCOPE_SET", "SCOPE_NEIGHBOURS",
                          "SCOPE_NONE", "MSG_BEATS", "READOUT_TOWERS_SHIFT", "READOUT_TOWERS_MASK",
                          "READOUT_WINDOW_SHIFT", "READOUT_WINDOW_MASK", "READOUT_CLASS_SHIFT", "READOUT_CLASS_MASK",
                          "READOUT_SAMPLE", "NUM_TOWERS", "RO_TOWERS_MASK", "DEFAULT_RO_TOWERS", "NUM_DEFINED_WORDS",
                          "NUM_ECC_WORDS"};
      longint values[$] = '{'h020, 'h030, 'h040, 'h080, 'h100, 'h180, 'h600, 'h1F_F000, 'hE_0000, 'h10_0000,
                            8, 12, 16, 20, 24, 28, 32, 36, 40, 'h004, 'h006, 'hF_0000, 'hF00, 'h1E0_0000,
                            'h107, 'h000, 'h005, 'hFFFF, 'hF_0000, 20, 'hFFF0_0000, 'h000F_03C0, 0,
                            25, 'h600_0000, ScopeEnabled, ScopeSet, ScopeNeighbours, ScopeNone, MsgBeats, 0, 'hFFFF,
                            16, 'hFFFF_0000, 32, 'h3_0000_0000, 'h4_0000_0000,
                            // the C side does not see the Verilog defines, so these follow its own BUILD_SMALL
                            header_small ? 4 : 16, header_small ? 'hF : 'hFFFF, header_small ? 'hF : 'hFFFF,
                            header_small ? 188 : 321, header_small ? 132 : 176};
      foreach (names[i])
        if (c64(names[i]) != values[i])
          err($sformatf("register header gives %s = 0x%0h, expected 0x%0h", names[i], c64(names[i]), values[i]));

      // count the image words of the testbench's own layout
      for (int a = 0; a < 512; a++) if (vt_image::listed(a)) listed_words++;
      if (listed_words != ImageWords) err($sformatf("testbench image lists %0d words, expected %0d", listed_words, ImageWords));
    endfunction

    // Per-cycle loop: edge bookkeeping, drive at the falling edge, check before the next edge
    task run();
      drive_idle();
      forever begin
        @(posedge vif.clk);
        cyc++;
        if (vif.rst_n !== 1'b1) begin
          high_edges = 0;
          in_reset = 1;
        end else begin
          high_edges++;
          if (in_reset && high_edges == 2) begin
            in_reset = 0;
            tick = 0;
            tick0_edge = cyc;
          end else if (!in_reset) tick++;
        end
        cal.on_clock();
        if (!in_reset && tick > max_ticks) begin
          $display("TEST FAILED (watchdog at tick %0d)", tick);
          $fatal(1, "watchdog");
        end
        #(Period / 2);
        drive();
        #(Period / 4);
        if (in_reset) check_reset_outputs();
        else check_tick();
        ->tick_ev;

        // Reset changes land here, after every thread woken on the tick
        #(ResetPhase - Period * 3 / 4);
        ->reset_point;
      end
    endtask

    function void drive_idle();
      vif.trk = '0;
      vif.acd_lo = '0;
      vif.acd_hi = '0;
      vif.ext = '0;
      vif.pps = 0;
      vif.fe_busy = 0;
      vif.acc_tready = 0;
      vif.rec_tready = 0;
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.paddr = 0;
      vif.pwdata = 0;
      vif.pstrb = 0;
      vif.pprot = 0;
    endfunction

    function void drive();
      lines_t l;
      cap_lines = lines.level;
      cap_pps = lines.pps;
      cap_busy = lines.busy;
      lines.advance(cyc + 1);
      l = lines.level;
      vif.trk = l[TrkLines-1:0];
      vif.acd_lo = l[ChanLo+:Tiles];
      vif.acd_hi = l[ChanHi+:Tiles];
      vif.ext = l[ChanExt+:ExtLines];
      vif.pps = lines.pps;
      vif.fe_busy = lines.busy;
      acc.draw();
      rec.draw();
      vif.acc_tready = acc.ready;
      vif.rec_tready = rec.ready;
      drive_apb();
    endfunction

    function void drive_apb();
      if (vif.rst_n !== 1'b1) begin
        vif.psel = 0;
        vif.penable = 0;
        return;
      end
      if (apb_state == 2) return;
      if (apb_state == 1) begin
        vif.penable = 1;
        apb_state = 2;
        return;
      end
      if (apb_q.size() != 0) begin
        apb_cur = apb_q.pop_front();
        apb_cur.setup_in_reset = in_reset;
        apb_cur.setup_tick = in_reset ? -1 : tick;
        vif.psel = 1;
        vif.penable = 0;
        vif.pwrite = apb_cur.write;
        vif.paddr = 16'(apb_cur.addr) | 16'(rng.below(4));
        vif.pwdata = apb_cur.write ? apb_cur.data : rng.next() >> 32;
        vif.pstrb = apb_cur.write ? apb_cur.strb : 4'(rng.below(16));
        vif.pprot = 3'(rng.below(8));
        apb_state = 1;
      end else begin
        vif.psel = 0;
        vif.penable = 0;
        vif.paddr = 16'(rng.below(65536));
      end
    endfunction

    function void check_reset_outputs();
      if (vif.pready !== 1'b0) err("pready_o not low in reset");
      if (vif.acc_tvalid !== 1'b0) err("acc_tvalid_o not low in reset");
      if (vif.rec_tvalid !== 1'b0) err("rec_tvalid_o not low in reset");
      if (vif.trig_accept !== 1'b0) err("trig_accept_o not low in reset");
      if (vif.tower_read !== '0) err($sformatf("tower_read_o %b in reset", vif.tower_read));
      if (vif.irq !== 1'b0) err("irq_o not low in reset");
      if (vif.spw_d_o !== 1'b0 || vif.spw_s_o !== 1'b0) err("spw_d_o or spw_s_o not low in reset");
      // a transfer in progress across the reset is dropped
      if (apb_state != 0 && vif.rst_n !== 1'b1) begin
        apb_cur.done = 1;
        apb_cur.aborted = 1;
        apb_state = 0;
      end
    endfunction

    // Stream monitor: AXI4-Stream rules, beat assembly; returns the last-beat handshake
    function bit observe(vt_sink s, bit valid_in, bit [63:0] data, bit last, ref bit started);
      bit hs;
      started = 0;
      if (valid_in === 1'bx || valid_in === 1'bz) err($sformatf("%s_tvalid_o unknown", s.name));
      if (s.stalled) begin
        if (valid_in !== 1'b1) err($sformatf("%s_tvalid_o dropped while stalled", s.name));
        else if (data !== s.stall_data || last !== s.stall_last)
          err($sformatf("%s tdata/tlast changed while stalled", s.name));
      end
      s.stalled = 0;
      if (valid_in !== 1'b1) return 0;
      s.valid_ticks++;
      if (!s.presented_first) begin
        started = 1;
        s.presented_first = 1;
      end
      if (!s.ready) begin
        s.stalled = 1;
        s.stall_data = data;
        s.stall_last = last;
        return 0;
      end
      hs = 1;
      s.hs_beats++;
      s.beats.push_back(data);
      if (last !== (s.beats.size() == s.beats_per_item))
        err($sformatf("%s_tlast_o %0b on beat %0d", s.name, last, s.beats.size() - 1));
      if (last === 1'b1 || s.beats.size() == s.beats_per_item) begin
        item_t it = '0;
        foreach (s.beats[b]) it[64*b+:64] = s.beats[b];
        s.done_items.push_back(it);
        s.beats.delete();
        s.presented_first = 0;
        s.items++;
        return last === 1'b1;
      end
      return 0;
    endfunction

    function void check_tick();
      bit acc_hs, rec_hs, acc_start, rec_start;
      int exp_accept;
      bit [Towers-1:0] exp_read;
      bit [63:0] b0, b1, b2;
      item_t r;

      // streams
      acc_hs = observe(acc, vif.acc_tvalid, vif.acc_tdata, vif.acc_tlast, acc_start);
      rec_hs = observe(rec, vif.rec_tvalid, vif.rec_tdata, vif.rec_tlast, rec_start);

      // model tick, after the calorimeter samples captured on it
      cal.capture();
      exp_accept = vt_model_step(cap_lines, int'(cap_pps), int'(cap_busy), int'(acc_hs), int'(rec_hs));
      if (vt_model_tick() != longint'(tick)) err($sformatf("model tick %0d out of step", vt_model_tick()));

      if (trace)
        $display("[tick %0d] ext %b pps %b busy %b, epoch %0d, window %0d, accept %b model %0d, towers %h model %h",
                 tick, cap_lines[ChanExt+:ExtLines], cap_pps, cap_busy, vt_model_epoch(), vt_model_window_open(),
                 vif.trig_accept, exp_accept, vif.tower_read, vt_model_tower_read());

      // interrupt line, within the span of every bounded event
      check_irq();

      // accept line
      if (vif.trig_accept !== 1'(exp_accept))
        err($sformatf("trig_accept_o %b, model %0d", vif.trig_accept, exp_accept));
      if (exp_acc.exists(tick)) begin
        if (vif.trig_accept !== 1'b1) err("testbench-predicted accept missing");
        exp_acc.delete(tick);
      end else if (strict_accepts && vif.trig_accept === 1'b1) err("accept not predicted by the testbench");

      // towers read
      exp_read = Towers'(vt_model_tower_read());
      if ($isunknown(vif.tower_read)) err($sformatf("tower_read_o %b unknown", vif.tower_read));
      else if (vif.tower_read !== exp_read) err($sformatf("tower_read_o %h, model %h", vif.tower_read, exp_read));
      if (exp_accept == 0 && exp_read != 0) err($sformatf("model reads towers %h without an accept", exp_read));

      // window of the previous accept: the image floor, then its own L(A) from the model
      if (vif.trig_accept === 1'b1) begin
        if (last_accept >= 0 && tick - last_accept < accept_floor)
          err($sformatf("accept %0d ticks after the accept on tick %0d, under the window floor %0d",
                        tick - last_accept, last_accept, accept_floor));
        if (last_accept >= 0 && !window_of.exists(last_accept))
          err($sformatf("no window length from the model for the accept on tick %0d", last_accept));
        else if (last_accept >= 0 && tick - last_accept < window_of[last_accept])
          err($sformatf("accept inside the window of the accept on tick %0d, L(A) %0d", last_accept,
                        window_of[last_accept]));
        if (vt_model_window_open() != 0) err("accept while the model has a window open");
        forget_windows(tick);
        accepts++;
        last_accept = tick;
        last_read = 16'(vif.tower_read);
        accept_floor = tick - DecisionLag + WindowRead >= floor_from ? window_floor : floor_before;
      end

      // APB access phase
      if (apb_state == 2 && vif.psel && vif.penable) begin
        if (vif.pready === 1'b1) apb_complete();
        else if (vif.pready !== 1'b0) err("pready_o unknown");
        else begin
          apb_cur.waits++;
          if (apb_cur.waits == 9) err($sformatf("APB access to 0x%04h over 8 wait states", apb_cur.addr));
          // give up on a hung slave so the test can go on and report
          if (apb_cur.waits == 64) begin
            apb_cur.done = 1;
            apb_cur.aborted = 1;
            apb_state = 0;
          end
        end
      end

      // expected stream contents
      while (vt_model_pop_msg(b0, b1, b2)) begin
        stream_messages++;
        spw.stream_seq.push_back(b0[31:0]);
        exp_msg.push_back({320'h0, b2, b1, b0});
        exp_msg_due.push_back(tick);
        exp_msg_span.push_back(model_span(b0, b1, b2));
        window_of[longint'(b1)] = int'(b2[31:16]);
        cal.cover_message(b0, b1);
      end
      while (vt_model_pop_rec(r)) begin
        exp_rec.push_back(r);
        exp_rec_due.push_back(tick);
      end
      spw.check();

      if (acc_start && exp_msg.size() == 0) err("accept message presented before it is due");
      if (rec_start && exp_rec.size() == 0) err("record presented before it is due");
      if (acc_hs) msg_last_hs_tick = tick;
      if (rec_hs) rec_last_hs_tick = tick;

      while (acc.done_items.size() != 0) compare_msg(acc.done_items.pop_front());
      while (rec.done_items.size() != 0) compare_rec(rec.done_items.pop_front());

      // first-beat bounds when nothing is ahead
      if (exp_msg.size() != 0 && !acc.presented_first && acc.beats.size() == 0 &&
          exp_msg_due[0] > msg_last_hs_tick && tick == exp_msg_due[0] + 5)
        err($sformatf("accept message of tick %0d not presented by A+4", exp_msg_due[0]));
      if (exp_rec.size() != 0 && !rec.presented_first && rec.beats.size() == 0 &&
          exp_rec_due[0] > rec_last_hs_tick && tick == exp_rec_due[0] + 5)
        err($sformatf("record due on tick %0d not presented by A+L+4", exp_rec_due[0]));
    endfunction

    function void check_irq();
      int expected = vt_model_irq();
      string message;
      string level = expected == 0 ? "0" : (expected == 3 ? "1" : "0 or 1");
      if (vif.irq !== 1'b0 && vif.irq !== 1'b1) err("irq_o unknown");
      else if (vt_model_irq_check(int'(vif.irq)) == 0) err($sformatf("irq_o %b, model %s", vif.irq, level));
      if (vif.irq === 1'b1 && !irq_prev) irq_rises++;
      irq_prev = vif.irq === 1'b1;
      message = vt_model_error();
      while (message != "") begin
        err({"model: ", message});
        message = vt_model_error();
      end
    endfunction

    // Readout of a message the model has just given, checked against the active words that the model
    // held on the request's read ticks. Injections can change the words while the request is in flight.
    // Returns the kind of window for the coverage.
    function int model_span(bit [63:0] head, bit [63:0] accept_tick, bit [63:0] readout);
      longint request = longint'(accept_tick) - DecisionLag;
      bit [31:0] engine = vt_model_active_word_at('h030 + int'(head[51:48]), request + EngineRead);
      bit [15:0] enables = 16'(vt_model_active_word_at('h005, request + EnableRead)) & AllTowers;
      bit [31:0] control = vt_model_active_word_at('h000, request + WindowRead);
      bit [15:0] towers = readout[15:0];
      int scope = int'(engine[26:25]);
      longint base = control[15:0] < 64 ? 64 : longint'(control[15:0]);
      longint span = base + longint'($countones(towers)) * longint'(control[31:20]);
      bit fits;
      case (scope)
        ScopeEnabled: fits = towers == enables;
        ScopeNone: fits = towers == 0;
        default: fits = (towers & ~enables) == 0;
      endcase
      if (!fits)
        err($sformatf("model reads towers %h for engine %0d, scope %0d, enables %h", towers, head[51:48], scope, enables));
      if (longint'(readout[31:16]) != (span > 65535 ? 65535 : span))
        err($sformatf("model window length %0d, the readout word gives %0d", readout[31:16], span));
      if (span > 65535) return SpanSaturated;
      return span > base ? SpanExtended : SpanBase;
    endfunction

    // Window floor from the given tick on. An accept keeps the floor of the tick on which it reads L.
    function void set_window_floor(int floor, longint from);
      floor_before = window_floor;
      window_floor = floor;
      floor_from = from;
    endfunction

    // Drop the window lengths of accepts before the given tick
    function void forget_windows(longint limit);
      longint k;
      while (window_of.first(k) && k < limit) window_of.delete(k);
    endfunction

    // The record repeats its message's beat 0 in beat 1, the accept tick in beat 0 and beat 2 in beat 7
    function void match_copy(int unsigned seq, bit [191:0] copy, bit from_record);
      bit [191:0] other;
      if (from_record ? msg_copy.exists(seq) : rec_copy.exists(seq)) begin
        other = from_record ? msg_copy[seq] : rec_copy[seq];
        if (other != copy)
          err($sformatf("record %0d does not repeat its message: %h_%h_%h against %h_%h_%h", seq,
                        copy[191:128], copy[127:64], copy[63:0], other[191:128], other[127:64], other[63:0]));
        if (from_record) msg_copy.delete(seq);
        else rec_copy.delete(seq);
      end else if (from_record) rec_copy[seq] = copy;
      else msg_copy[seq] = copy;
    endfunction

    function void compare_msg(item_t got);
      item_t want;
      int span;
      if (exp_msg.size() == 0) begin
        err($sformatf("unexpected accept message %h %h %h", got[191:128], got[127:64], got[63:0]));
        return;
      end
      want = exp_msg.pop_front();
      void'(exp_msg_due.pop_front());
      span = exp_msg_span.pop_front();
      if (got[191:0] != want[191:0])
        err($sformatf("accept message %h_%h_%h, model %h_%h_%h", got[191:128], got[127:64], got[63:0],
                      want[191:128], want[127:64], want[63:0]));
      if ((got[MsgTowersBit+:16] & ~AllTowers) != 0)
        err($sformatf("accept message %0d reads towers %h outside the build", got[31:0], got[MsgTowersBit+:16]));
      if (got[MsgWindowBit+:16] < 64)
        err($sformatf("accept message %0d gives window length %0d", got[31:0], got[MsgWindowBit+:16]));
      match_copy(got[31:0], got[191:0], 0);
      last_msg = got;
      cov_cond = got[63:56];
      cov_engine = got[51:48];
      cov_mode = got[55:52];
      cg_msg.sample();

      // readout coverage
      cov_read_count = $countones(got[MsgTowersBit+:16]);
      cov_span = span;
      read_counts[cov_read_count]++;
      window_kinds[cov_span]++;
      cg_readout.sample();
    endfunction

    function void compare_rec(item_t got);
      item_t want;
      if (exp_rec.size() == 0) begin
        err($sformatf("unexpected record %h", got));
        return;
      end
      want = exp_rec.pop_front();
      void'(exp_rec_due.pop_front());
      for (int b = 0; b < RecBeats; b++)
        if (got[64*b+:64] != want[64*b+:64])
          err($sformatf("record %0d beat %0d %h, model %h", got[95:64], b, got[64*b+:64], want[64*b+:64]));
      if (got[95:64] != next_rec_seq) err($sformatf("record sequence %0d, next is %0d", got[95:64], next_rec_seq));
      // beat 7 carries the energy above the copy of the message's beat 2
      match_copy(got[95:64], {28'h0, got[RecTowersBit+:36], got[63:0], got[127:64]}, 1);
      next_rec_seq = got[95:64] + 1;
      last_rec = got;
      cov_filter_class = got[RecClassBit+:2];
      cov_sample = got[RecSampleBit];
      rec_class[cov_filter_class]++;
      if (cov_sample) rec_sampled[cov_filter_class]++;
      cg_filter.sample();
      cal.cover_record(got);
    endfunction

    function void apb_complete();
      int unsigned mdata;
      int merr;
      apb_cur.tick = tick;
      apb_cur.err = vif.pslverr;
      apb_cur.rdata = vif.prdata;
      if (apb_cur.write) merr = vt_model_apb_write(apb_cur.addr, apb_cur.data, int'(apb_cur.strb));
      else merr = vt_model_apb_read(apb_cur.addr, mdata);
      if (vif.pslverr !== 1'(merr))
        err($sformatf("APB %s 0x%04h pslverr %b, model %0d", apb_cur.write ? "write" : "read",
                      apb_cur.addr, vif.pslverr, merr));
      if (!apb_cur.write && apb_cur.check) begin
        if ($isunknown(vif.prdata)) err($sformatf("APB read 0x%04h prdata %h", apb_cur.addr, vif.prdata));
        else if (vt_model_read_check(apb_cur.addr, vif.prdata) == 0)
          err($sformatf("APB read 0x%04h prdata %h, model %s", apb_cur.addr, vif.prdata, vt_model_allowed()));
      end
      if (apb_cur.write && merr == 0) spw.note_write(apb_cur.addr, apb_cur.data);
      check_waits(merr != 0);
      if (trace)
        $display("[tick %0d] APB %s 0x%04h data %h err %b waits %0d, model %h err %0d", tick,
                 apb_cur.write ? "write" : "read", apb_cur.addr, apb_cur.write ? apb_cur.data : vif.prdata,
                 vif.pslverr, apb_cur.waits, mdata, merr);
      apb_cur.done = 1;
      apb_state = 0;
    endfunction

    // Wait states: none for local registers (one when the setup fell in reset), none for a
    // window access refused for its address, strobe or direction, 4 for an image read and 1
    // for a staging write, also one refused by the lock
    function void check_waits(bit refused);
      int a = apb_cur.addr & 'hFFFC;
      int want;
      // An access that met an RMAP access waits for it. Only the RMAP tests tell the model of each
      // setup, and elsewhere the model gives no start tick, so nothing is added.
      longint start = vt_model_apb_start();
      int behind = (apb_cur.setup_tick >= 0 && start >= apb_cur.setup_tick) ?
                   int'(start - apb_cur.setup_tick) : 0;
      if (a < c("IMG_STAGING")) want = apb_cur.setup_in_reset ? 1 : behind;
      else if (a >= c("IMG_LASTGOOD") + 4 * 512) return;
      else if (refused) want = (apb_cur.write && vt_model_lock_refusal(a, int'(apb_cur.strb)) != 0) ? 1 : 0;
      else if (injecting) begin
        if (apb_cur.waits > 8) err($sformatf("image access 0x%04h took %0d wait states", a, apb_cur.waits));
        return;
      end else want = apb_cur.write ? 1 : 4;
      if (!(a < c("IMG_STAGING"))) want += behind;
      if (apb_cur.waits != want)
        err($sformatf("APB %s 0x%04h took %0d wait states, expected %0d", apb_cur.write ? "write" : "read", a,
                      apb_cur.waits, want));
    endfunction

    // Waiting
    task wait_ticks(longint n);
      repeat (n) @(tick_ev);
    endtask

    task wait_tick(longint t);
      while (in_reset || tick < t) @(tick_ev);
    endtask

    // Mark every transfer queued or under way as aborted, so that no thread waits for it
    function void abort_transfers();
      foreach (apb_q[i]) begin
        apb_q[i].done = 1;
        apb_q[i].aborted = 1;
      end
      apb_q.delete();
      if (apb_state != 0) begin
        apb_cur.done = 1;
        apb_cur.aborted = 1;
        apb_state = 0;
      end
    endfunction

    // Reset asserted at the next reset point and held over the given number of clk_i rising edges,
    // then released at the given phase after the last of them. The phase must keep clear of the
    // edges, the drive and the checks of the loop, and of the calorimeter edges while that clock runs.
    task reset(int cycles, int release_phase = ResetPhase);
      longint release_time;
      if (cycles < 1 || release_phase <= 0 || release_phase >= Period || release_phase == Period / 2 ||
          release_phase == Period * 3 / 4)
        err($sformatf("reset of %0d cycles released at phase %0d", cycles, release_phase));
      if (cal.running && release_phase >= Period / 8 && release_phase <= Period / 2 + Period / 8)
        err($sformatf("reset released at phase %0d among the calorimeter edges", release_phase));
      @(reset_point);
      release_time = longint'($time) + longint'(cycles) * Period + release_phase - ResetPhase;
      vif.rst_n = 0;
      vt_model_reset();
      in_reset = 1;
      high_edges = 0;
      abort_transfers();
      acc.flush();
      rec.flush();
      exp_msg.delete();
      exp_msg_due.delete();
      exp_msg_span.delete();
      window_of.delete();
      msg_copy.delete();
      rec_copy.delete();
      last_read = 0;
      exp_rec.delete();
      exp_rec_due.delete();
      exp_acc.delete();
      next_rec_seq = 0;
      stream_messages = 0;
      msg_last_hs_tick = -1;
      rec_last_hs_tick = -1;
      accepts = 0;
      last_accept = -1;
      snap_tick.delete();
      staged.set_default();
      active.set_default();
      lastgood.set_default();
      epoch_seen = 0;
      window_floor = 64;
      accept_floor = 64;
      floor_before = 64;
      floor_from = -1;
      irq_prev = 0;
      cal.trigger_reset();
      spw.trigger_reset();
      #(release_time - longint'($time));
      vif.rst_n = 1;
    endtask

    task wait_out_of_reset();
      while (in_reset) @(tick_ev);
    endtask

    // APB transfers
    function vt_apb_txn post(bit write, int addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      vt_apb_txn t = new();
      t.write = write;
      t.addr = addr;
      t.data = data;
      t.strb = strb;
      t.check = 1;
      apb_q.push_back(t);
      return t;
    endfunction

    task xfer(bit write, int addr, bit [31:0] data, bit [3:0] strb, output bit [31:0] rdata, output bit slverr);
      vt_apb_txn t = post(write, addr, data, strb);
      while (!t.done) @(tick_ev);
      rdata = t.rdata;
      slverr = t.err;
    endtask

    task wr(int addr, bit [31:0] data, output bit slverr);
      bit [31:0] unused;
      xfer(1, addr, data, 4'hF, unused, slverr);
    endtask

    task rd(int addr, output bit [31:0] data);
      bit slverr;
      xfer(0, addr, 0, 4'h0, data, slverr);
    endtask

    task reg_wr(string name, bit [31:0] data);
      bit slverr;
      wr(c(name), data, slverr);
      if (slverr) err($sformatf("write to %s got pslverr", name));
    endtask

    task reg_rd(string name, output bit [31:0] data);
      rd(c(name), data);
    endtask

    // Write access on the given tick exactly; the driver must be idle two ticks before
    task wr_at(longint access_tick, int addr, bit [31:0] data, output bit slverr);
      vt_apb_txn t;
      wait_tick(access_tick - 2);
      if (tick != access_tick - 2 || apb_state != 0 || apb_q.size() != 0)
        err("APB driver not free for a timed access");
      t = post(1, addr, data);
      while (!t.done) @(tick_ev);
      if (t.tick != access_tick) err($sformatf("timed access landed on tick %0d, not %0d", t.tick, access_tick));
      slverr = t.err;
    endtask

    // Configuration
    function int status_field(bit [31:0] status, string name);
      int m = c(name);
      return int'((status & m) >> $clog2(m & -m));
    endfunction

    task read_status(output bit [31:0] status);
      reg_rd("CFG_STATUS", status);
      cov_error = status_field(status, "CFG_STATUS_ERROR");
      cg_cmd.sample();
    endtask

    task stage(vt_image img, bit full = 0);
      bit slverr;
      for (int a = 0; a < 512; a++) begin
        if (!vt_image::listed(a)) continue;
        if (!full && img.word[a] == staged.word[a]) continue;
        wr(c("IMG_STAGING") + 4 * a, img.word[a], slverr);
        if (slverr) err($sformatf("staging write of word 0x%03h got pslverr", a));
        staged.word[a] = img.word[a];
      end
    endtask

    // Arm with the image's CRC and wait for the walk; returns the status word
    task arm(output bit [31:0] status, input bit [31:0] crc);
      reg_wr("CFG_CRC", crc);
      reg_wr("CFG_CMD", c("CMD_ARM"));
      wait_ticks(2);
      do begin
        wait_ticks(16);
        read_status(status);
      end while ((status & (c("CFG_STATUS_ARMING") | c("CFG_STATUS_VERIFYING"))) != 0);
    endtask

    task epoch(output int e);
      bit [31:0] status;
      read_status(status);
      e = status_field(status, "CFG_STATUS_EPOCH");
    endtask

    // Poll until the epoch moves on from the given value
    task wait_switch(int from, longint limit = 200_000);
      bit [31:0] status;
      longint start = tick;
      do begin
        wait_ticks(8);
        read_status(status);
        if (tick - start > limit) begin
          err($sformatf("no switch within %0d ticks", limit));
          return;
        end
      end while (status_field(status, "CFG_STATUS_EPOCH") == from);
      epoch_seen = status_field(status, "CFG_STATUS_EPOCH");
    endtask

    // Stage, arm and commit, without waiting for the switch
    task arm_commit(vt_image img, output bit ok);
      bit [31:0] status;
      stage(img);
      arm(status, img.crc());
      ok = (status & c("CFG_STATUS_ARMED")) != 0;
      if (!ok) begin
        err($sformatf("arm refused, status %h", status));
        return;
      end
      reg_wr("CFG_KEY", c("COMMIT_KEY"));
    endtask

    task configure(vt_image img);
      bit ok;
      int e0;
      epoch(e0);
      arm_commit(img, ok);
      if (!ok) return;
      wait_switch(e0);
      take(img);
    endtask

    // Track the images after a commit switch
    function void take(vt_image img);
      lastgood = active;
      active = img.copy();
      window_floor = lastgood.window() < active.window() ? lastgood.window() : active.window();
    endfunction

    function bit [31:0] put(string name, int value);
      int m = c(name);
      return (32'(value) << $clog2(m & -m)) & m;
    endfunction

    // Snapshots: live plus dead equals the elapsed ticks of every interval seen
    task check_snapshot();
      bit [31:0] count0, count1;
      bit [31:0] last[SnapWords];
      bit [31:0] prev[SnapWords];
      do begin
        reg_rd("SNAP_COUNT", count0);
        for (int i = 0; i < SnapWords; i++) rd(c("SNAP_LAST") + 4 * i, last[i]);
        for (int i = 0; i < SnapWords; i++) rd(c("SNAP_PREV") + 4 * i, prev[i]);
        reg_rd("SNAP_COUNT", count1);
      end while (count0 != count1);
      snap_count = count0;
      snap_last = last;
      snap_prev = prev;
      if (count0 == 0) return;
      snap_tick[int'(count0)] = {last[1], last[0]};
      if (count0 >= 2) snap_tick[int'(count0) - 1] = {prev[1], prev[0]};
      check_interval(int'(count0), last);
      if (count0 >= 2) check_interval(int'(count0) - 1, prev);
    endtask

    function void check_interval(int n, bit [31:0] set[SnapWords]);
      longint elapsed;
      longint sum = 0;
      longint s = {set[1], set[0]};
      if (n == 1) elapsed = s + 1;
      else if (snap_tick.exists(n - 1)) elapsed = s - snap_tick[n-1];
      else return;
      for (int i = 2; i <= 6; i++) sum += longint'(set[i]);
      if (sum != elapsed)
        err($sformatf("snapshot %0d: live plus dead %0d over %0d ticks", n, sum, elapsed));
      for (int i = 2; i < SnapWords; i++)
        if (set[i] != 0) begin
          cov_class = i - 2;
          cg_class.sample();
        end
    endfunction

    // Stimulus helpers, all times in capture ticks
    function void pulse_at(int chan, longint t, int len);
      if (edge_of(t) <= cyc + 1) err($sformatf("pulse on channel %0d scheduled for past tick %0d", chan, t));
      lines.pulse(chan, edge_of(t), len);
    endfunction

    function void pps_at(longint t, int len = 4);
      lines.pulse(vt_lines::PpsChan, edge_of(t), len);
    endfunction

    function void busy_at(int line, longint t, int len);
      lines.pulse(vt_lines::BusyChan + line, edge_of(t), len);
    endfunction

    // Proton crossing a whole tower and the tiles that shadow it
    function void proton(int t, longint at);
      int len = rng.range(3, 6);
      cal.deposit(at, cal.rng.range(250, 600));
      for (int p = 0; p < Pairs; p++)
        for (int q = 0; q < 2; q++) pulse_at(trk_chan(t, p, q), at + rng.below(2), len);
      for (int i = 0; i < Tiles; i++)
        if (active.map_bit(t, i)) pulse_at(ChanLo + i, at + rng.below(3), len);
    endfunction

    // Gamma converting inside the tower, no shield hit
    function void gamma(int t, longint at);
      int start = rng.range(1, Pairs - 4);
      int len = rng.range(3, 6);
      cal.deposit(at, cal.rng.range(2000, 20000));
      for (int p = start; p < Pairs; p++)
        for (int q = 0; q < 2; q++) pulse_at(trk_chan(t, p, q), at + rng.below(2), len);
    endfunction

    // Calorimeter backsplash: CAL lines first, shield tiles late inside the window
    function void backsplash(longint at);
      int late = rng.range(20, active.window() - 10);
      cal.deposit(at, cal.rng.range(3000, 20000));
      pulse_at(ChanExt + 0, at, rng.range(3, 8));
      if (rng.chance(0.5)) pulse_at(ChanExt + 1, at + rng.below(3), rng.range(3, 8));
      if (rng.chance(0.5)) gamma(rng.below(Towers), at);
      repeat (rng.range(1, 6)) pulse_at(ChanLo + rng.below(Tiles), at + late + rng.below(8), rng.range(3, 6));
    endfunction

    // Heavy ion: a track and many high-threshold tiles
    function void heavy_ion(longint at);
      int t = rng.below(Towers);
      cal.deposit(at, cal.rng.range(5000, 30000));
      proton(t, at);
      repeat (rng.range(8, Tiles / 2)) begin
        int i = rng.below(Tiles);
        pulse_at(ChanHi + i, at + rng.below(2), rng.range(3, 6));
        pulse_at(ChanLo + i, at + rng.below(2), rng.range(3, 6));
      end
    endfunction

    function void external(longint at);
      pulse_at(ChanExt + rng.range(2, 7), at, rng.range(3, 6));
    endfunction

    function void random_event(longint at);
      case (rng.below(6))
        0, 1: proton(rng.below(Towers), at);
        2: gamma(rng.below(Towers), at);
        3: backsplash(at);
        4: heavy_ion(at);
        default: external(at);
      endcase
    endfunction

    // Tower on the grid, or -1 off it
    function int grid_tower(int col, int row);
      if (col < 0 || col >= GridColumns || row < 0 || row >= GridRows) return -1;
      return row * GridColumns + col;
    endfunction

    // Straight track from pair `entry` of tower t that moves on by (dc, dr) towers every `step` pairs.
    // First pairs then grow by `step` for every tower crossed, so their differences follow the
    // inclination and the tower distance. A tower's lines may come up to three ticks late.
    function void inclined_track(int t, int entry, int dc, int dr, int step, longint at);
      int col = t % GridColumns;
      int row = t / GridColumns;
      int len = rng.range(3, 6);
      int pair = entry;
      while (pair < Pairs) begin
        int tower = grid_tower(col, row);
        int stop = (dc == 0 && dr == 0) ? Pairs : pair + step;
        longint start = at + (rng.chance(0.3) ? rng.range(1, 3) : 0);
        if (tower < 0) break;
        for (int p = pair; p < stop && p < Pairs; p++)
          for (int q = 0; q < 2; q++) pulse_at(trk_chan(tower, p, q), start + rng.below(2), len);
        pair = stop;
        col += dc;
        row += dr;
      end
    endfunction

    // Track from tower t at a random inclination, mostly towards a neighbour on the grid
    function void lean_track(int t, int entry, longint at);
      int col = t % GridColumns;
      int row = t / GridColumns;
      int dc = 0;
      int dr = 0;
      if (rng.chance(0.85))
        for (int i = 0; i < 8; i++) begin
          if ((dc != 0 || dr != 0) && grid_tower(col + dc, row + dr) >= 0) break;
          dc = rng.range(-1, 1);
          dr = rng.range(-1, 1);
        end
      inclined_track(t, entry, dc, dr, rng.range(2, Pairs - 2), at);
    endfunction

    // Proton at a random inclination through the shadow tiles of its entry tower
    function void inclined_proton(longint at);
      int t = rng.below(Towers);
      int len = rng.range(3, 6);
      cal.deposit(at, cal.rng.range(250, 600));
      for (int i = 0; i < Tiles; i++)
        if (active.map_bit(t, i)) pulse_at(ChanLo + i, at + rng.below(3), len);
      lean_track(t, 0, at);
    endfunction

    // Gamma converting mid-tower into two tracks that lean apart
    function void gamma_pair(longint at);
      int t = rng.below(Towers);
      int entry = rng.range(1, Pairs - 4);
      cal.deposit(at, cal.rng.range(2000, 20000));
      repeat (2) lean_track(t, entry, at);
    endfunction

    function void filter_event(longint at);
      case (rng.below(8))
        0, 1, 2: inclined_proton(at);
        3: gamma_pair(at);
        4: gamma(rng.below(Towers), at);
        5: backsplash(at);
        6: heavy_ion(at);
        default: external(at);
      endcase
    endfunction

    function void add_noise(int channels, real prob);
      lines.noise_prob = prob;
      repeat (channels) lines.noisy.push_back(rng.below(NumLines));
    endfunction

    // Poisson event traffic with the given mean gap, until the given tick. The filter tests draw
    // their own mix of events.
    task traffic(real mean_gap, longint stop_tick, bit inclined = 0);
      longint t = tick + rng.gap(mean_gap);
      while (t < stop_tick) begin
        wait_tick(t - 4);
        if (inclined) filter_event(t);
        else random_event(t);
        events++;
        t += rng.gap(mean_gap);
      end
    endtask

    // Single-line probe with its accept predicted by the testbench
    function longint probe_ext(int line, longint at, bit predict = 1);
      int chan = ChanExt + line;
      longint a = at + active.delay(chan);
      pulse_at(chan, at, active.filter(3) + rng.below(3));
      if (predict) exp_acc[a + 40] = 1;
      return a + 40;
    endfunction

    // Tower track with all lines captured together; accept at the first aligned tick of a full run
    function longint probe_tower(int t, longint at, bit predict = 1);
      int len = active.filter(0) + rng.below(3);
      int run_length = int'(active.word['h020 + t][19:17]);
      bit [15:0] lm = active.word['h020 + t][15:0];
      bit or_mode = active.word['h020 + t][16];
      longint best = -1;
      longint hit[Pairs];
      run_length = run_length < 2 ? 2 : (run_length > 4 ? 4 : run_length);
      for (int p = 0; p < Pairs; p++) begin
        longint ex = at + active.delay(trk_chan(t, p, 0));
        longint ey = at + active.delay(trk_chan(t, p, 1));
        for (int q = 0; q < 2; q++) pulse_at(trk_chan(t, p, q), at, len);
        hit[p] = lm[p] ? -1 : (or_mode ? (ex < ey ? ex : ey) : (ex > ey ? ex : ey));
      end
      for (int p = 0; p + run_length <= Pairs; p++) begin
        longint m = 0;
        bit ok = 1;
        for (int k = p; k < p + run_length; k++) begin
          if (hit[k] < 0) ok = 0;
          else if (hit[k] > m) m = hit[k];
        end
        if (ok && (best < 0 || m < best)) best = m;
      end
      if (best < 0) return -1;
      if (predict) exp_acc[best + 40] = 1;
      return best + 40;
    endfunction

    // Let everything in flight finish, then check the counts
    task drain(longint limit = 400_000);
      longint start = tick;
      acc.hold_off = 0;
      rec.hold_off = 0;
      acc.ready_prob = 1.0;
      rec.ready_prob = 1.0;
      lines.noise_prob = 0.0;
      wait_ticks(80);
      while (vt_model_window_open() || exp_msg.size() != 0 || exp_rec.size() != 0 ||
             acc.beats.size() != 0 || rec.beats.size() != 0 || spw.waiting()) begin
        wait_ticks(16);
        if (tick - start > limit) begin
          err("streams did not drain");
          break;
        end
      end
      wait_ticks(16);
      if (exp_acc.size() != 0) err($sformatf("%0d testbench-predicted accepts never checked", exp_acc.size()));
      if (acc.items != stream_messages || rec.items != accepts || longint'(next_rec_seq) != accepts ||
          stream_messages + spw.link_alone != accepts)
        err($sformatf("accepts %0d, messages %0d of %0d on the stream and %0d on the link alone, records %0d (next %0d)",
                      accepts, acc.items, stream_messages, spw.link_alone, rec.items, next_rec_seq));
      spw.final_check();
    endtask

    function void report(string name);
      $display("%s: %0d ticks, %0d accepts, %0d messages, %0d records, %0d irq_o rises, %0d reads in bounded spans, %0d errors",
               name, tick, accepts, acc.items, rec.items, irq_rises, vt_model_bounded_reads(), errors);
      if (cal.samples != 0)
        $display("%s: %0d calorimeter samples captured, %0d of them bad", name, cal.samples, cal.bad_samples);
      spw.report(name);
      if (errors == 0) $display("TEST PASSED");
      else begin
        $display("TEST FAILED");
        $fatal(1, "%0d errors", errors);
      end
    endfunction
  endclass

  `include "vt_tb_tests.svh"
  `include "vt_tb_cal.svh"
  `include "vt_tb_spw.svh"

endpackage

// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
