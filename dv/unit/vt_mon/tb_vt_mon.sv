// Rate monitor unit testbench

module tb_vt_mon;
  import vt_pkg::*;

  localparam int unsigned NumInst = 2;
  localparam int unsigned NarrowWidth = 10;
  localparam int unsigned Widths[NumInst] = '{CounterWidth, NarrowWidth};
  localparam int unsigned ReadLatency = 5;
  localparam int unsigned AddrWidth = 12;
  localparam int unsigned IndexWidth = 11;
  localparam int unsigned ChannelWidth = $clog2(NumLines);
  localparam int unsigned Lanes = 8;
  localparam int unsigned NumWords = (NumLines + Lanes - 1) / Lanes;
  localparam int unsigned HistDepth = 16;
  localparam int unsigned MaxTicks = 400_000;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned SumBase = NumLines + 2 * NumEngines;

  // Configuration unit on an idle bus: a proposal taken on tick h is written to staging on
  // h + 6, and the next one can be taken on that tick
  localparam int unsigned PropPeriod = 6;
  localparam int unsigned PropWriteLag = 6;

  // A run offers its first channel 8 ticks after its start plus one tick for every word
  // walked before that channel's word
  localparam int unsigned RunSetup = 8;
  localparam int unsigned RunSpan = RunSetup + PropPeriod * NumLines + 100;

  typedef enum int unsigned {
    RateSilent,
    RateMax,
    RateHigh,
    RateLow
  } rate_e;

  // Sum primitive edge rates, SumDrawn picking one per primitive and interval
  typedef enum int unsigned {
    SumDrawn,
    SumSilent,
    SumEvery,
    SumHalf,
    SumSparse
  } sum_rate_e;

  // Channels made noisy by a phase
  typedef enum int unsigned {
    NoisyDrawn,
    NoisyAll,
    NoisyTop,
    NoisyLast,
    NoisyHalf
  } noisy_e;

  typedef struct {
    longint      tick;
    logic        prev;
    int unsigned index;
    logic        channel;
    bit          short_full;
    longint      value[NumInst];
  } read_t;

  // Knobs of one phase
  typedef struct {
    string       name;
    int unsigned intervals;
    int unsigned min_len;
    int unsigned max_len;
    int unsigned close_pct;
    int unsigned read_pct;
    int unsigned lock_pct;
    int unsigned lock_span;
    int unsigned ready_pct;
    int unsigned enable_pct;
    int unsigned select_pct;
    bit          complete;
    bit          reset_inside;
    noisy_e      noisy;
    bit          handshake_model;
    bit          enable_gap;
    bit          cut_runs;
    sum_rate_e   sum_rate;
  } phase_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // Stimulus shared by both instances
  logic [NumLines-1:0] raw_edge;
  logic [NumCalPrims-1:0] cal_edge;
  logic select;
  engine_t select_engine;
  logic accept;
  engine_t accept_engine;
  logic strobe;
  logic rd_req;
  logic [AddrWidth-1:0] rd_addr;
  logic detect_enable;
  logic [NumInClasses-1:0][CounterWidth-1:0] threshold;
  logic lock;
  logic prop_ready[NumInst];

  // Outputs per instance
  logic rd_ready[NumInst];
  logic [DataWidth-1:0] rd_data[NumInst];
  logic prop_valid[NumInst];
  logic [ChannelWidth-1:0] prop_channel[NumInst];
  logic [CounterWidth-1:0] prop_count[NumInst];

  // Full-width instance and a narrow one that saturates within a test
  vt_mon dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .raw_edge_i     (raw_edge),
      .select_i       (select),
      .select_engine_i(select_engine),
      .accept_i       (accept),
      .accept_engine_i(accept_engine),
      .cal_edge_i     (cal_edge),
      .strobe_i       (strobe),
      .rd_req_i       (rd_req),
      .rd_addr_i      (rd_addr),
      .rd_ready_o     (rd_ready[0]),
      .rd_data_o      (rd_data[0]),
      .detect_enable_i(detect_enable),
      .threshold_i    (threshold),
      .lock_i         (lock),
      .prop_valid_o   (prop_valid[0]),
      .prop_channel_o (prop_channel[0]),
      .prop_ready_i   (prop_ready[0]),
      .prop_count_o   (prop_count[0])
  );

  vt_mon #(
      .CountWidth(NarrowWidth)
  ) dut_narrow (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .raw_edge_i     (raw_edge),
      .select_i       (select),
      .select_engine_i(select_engine),
      .accept_i       (accept),
      .accept_engine_i(accept_engine),
      .cal_edge_i     (cal_edge),
      .strobe_i       (strobe),
      .rd_req_i       (rd_req),
      .rd_addr_i      (rd_addr),
      .rd_ready_o     (rd_ready[1]),
      .rd_data_o      (rd_data[1]),
      .detect_enable_i(detect_enable),
      .threshold_i    (threshold),
      .lock_i         (lock),
      .prop_valid_o   (prop_valid[1]),
      .prop_channel_o (prop_channel[1]),
      .prop_ready_i   (prop_ready[1]),
      .prop_count_o   (prop_count[1])
  );

  // Seeded generators, the same sequences in every simulator
  // The sum primitive stimulus draws from a stream of its own, so the other inputs see the
  // same draws as before it was added and the detector runs keep their timing goals.
  longint unsigned rng_state;
  longint unsigned sum_rng_state;

  function automatic longint unsigned xorshift(longint unsigned state);
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  function automatic int unsigned rnd(int unsigned n);
    rng_state = xorshift(rng_state);
    return int'((rng_state >> 11) % longint'(n));
  endfunction

  function automatic int unsigned sum_rnd(int unsigned n);
    sum_rng_state = xorshift(sum_rng_state);
    return int'((sum_rng_state >> 11) % longint'(n));
  endfunction

  function automatic int unsigned rnd_range(int unsigned lo, int unsigned hi);
    return lo + rnd(hi - lo + 1);
  endfunction

  function automatic int unsigned class_of(int unsigned c);
    if (c < AcdLoBase) return 0;
    if (c < AcdHiBase) return 1;
    if (c < ExtBase) return 2;
    return 3;
  endfunction

  function automatic longint saturate(longint value, int unsigned inst);
    longint top = (longint'(1) << Widths[inst]) - 1;
    return value > top ? top : value;
  endfunction

  // Reference counts, kept unsaturated, three intervals
  longint chan_live[NumLines];
  longint chan_last[NumLines];
  longint chan_prev[NumLines];
  longint eng_live[2][NumEngines];
  longint eng_last[2][NumEngines];
  longint eng_prev[2][NumEngines];
  longint sum_live[NumCalPrims];
  longint sum_last[NumCalPrims];
  longint sum_prev[NumCalPrims];
  bit sum_last_full[NumCalPrims];
  bit sum_prev_full[NumCalPrims];

  // Stimulus state
  rate_e rate[NumLines];
  logic edge_prev[NumLines];
  logic max_phase[NumLines];
  sum_rate_e sum_rate[NumCalPrims];
  phase_t phase;
  longint tick = 0;
  longint total_ticks = 0;
  longint interval_start = 0;
  longint next_strobe = 0;
  int unsigned close_left = 0;
  int unsigned lock_left = 0;
  int unsigned enable_left = 0;
  logic enable_prev = 1'b0;
  logic strobe_hist[HistDepth];

  // Expected reads and proposals
  read_t reads[$];
  int unsigned expect_prop[NumInst][$];
  longint prop_total[NumInst];
  longint scan_size[NumInst];
  longint open_ticks[NumInst];

  // Timing of runs against the configuration unit's handshake
  int unsigned cfg_busy[NumInst];
  bit run_timed[NumInst];
  bit run_at_bound[NumInst];
  bit run_on_enable[NumInst];
  bit run_after_cut[NumInst];
  longint run_start[NumInst];
  longint run_offset[NumInst];
  int unsigned run_size[NumInst];
  int unsigned run_taken[NumInst];
  int run_channel[NumInst];

  // Scoreboard and coverage
  int unsigned errors = 0;
  longint reads_checked = 0;
  longint nonzero_reads = 0;
  longint stale_reads = 0;
  longint saturated_reads = 0;
  longint engine_reads = 0;
  longint written_word_reads = 0;
  longint props_checked = 0;
  longint locked_with_work = 0;
  int unsigned strobes = 0;
  int unsigned close_strobes = 0;
  int unsigned adjacent_strobes = 0;
  int unsigned edge_on_strobe = 0;
  int unsigned scans_complete = 0;
  int unsigned scans_cut = 0;
  int unsigned resets_done = 0;
  longint max_rate_edges = 0;
  int unsigned runs_timed = 0;
  int unsigned runs_at_bound = 0;
  int unsigned runs_on_enable = 0;
  int unsigned runs_after_cut = 0;
  int unsigned longest_run = 0;
  int unsigned longest_size = 0;
  longint sum_edges[NumCalPrims] = '{default: 0};
  longint sum_reads[NumCalPrims][2] = '{default: '{default: 0}};
  int unsigned sum_edge_on_strobe = 0;
  int unsigned sum_close_strobes = 0;
  int unsigned sum_full_reads = 0;

  task automatic fail(string message);
    errors++;
    $display("ERROR tick %0d: %s", tick, message);
    if (errors >= MaxErrors) $fatal(1, "TEST FAILED: too many errors");
  endtask

  // Clear the model to its reset state
  task automatic model_reset();
    for (int unsigned c = 0; c < NumLines; c++) begin
      chan_live[c] = 0;
      chan_last[c] = 0;
      chan_prev[c] = 0;
      edge_prev[c] = 1'b0;
    end
    for (int unsigned k = 0; k < 2; k++) begin
      for (int unsigned e = 0; e < NumEngines; e++) begin
        eng_live[k][e] = 0;
        eng_last[k][e] = 0;
        eng_prev[k][e] = 0;
      end
    end
    for (int unsigned p = 0; p < NumCalPrims; p++) begin
      sum_live[p] = 0;
      sum_last[p] = 0;
      sum_prev[p] = 0;
      sum_last_full[p] = 1'b0;
      sum_prev_full[p] = 1'b0;
    end
    for (int unsigned i = 0; i < NumInst; i++) begin
      expect_prop[i].delete();
      prop_total[i] = 0;
      scan_size[i]  = 0;
      open_ticks[i] = 0;
      cfg_busy[i]   = 0;
      run_timed[i]  = 1'b0;
    end
    for (int unsigned i = 0; i < HistDepth; i++) strobe_hist[i] = 1'b0;
    reads.delete();
    enable_prev = 1'b0;
    tick = 0;
    interval_start = 0;
  endtask

  task automatic draw_rates();
    int unsigned first_noisy;

    // Pick the lowest noisy channel of a phase with the top channels noisy
    case (phase.noisy)
      NoisyAll:  first_noisy = 0;
      NoisyTop:  first_noisy = NumLines - rnd_range(NumLines / 2, NumLines - 9);
      NoisyLast: first_noisy = NumLines - 1;
      default:   first_noisy = NumLines;
    endcase

    for (int unsigned c = 0; c < NumLines; c++) begin
      if (phase.noisy == NoisyDrawn) begin
        case (rnd(
            40
        ))
          0: rate[c] = RateMax;
          1, 2, 3, 4: rate[c] = RateHigh;
          5, 6, 7, 8, 9, 10: rate[c] = RateSilent;
          default: rate[c] = RateLow;
        endcase
      end else if (phase.noisy == NoisyHalf) begin
        rate[c] = rnd(2) == 0 ? RateMax : RateSilent;
      end else begin
        rate[c] = c >= first_noisy ? RateMax : RateSilent;
      end
      max_phase[c] = 1'(rnd(2));
    end
    draw_sum_rates();
  endtask

  task automatic draw_sum_rates();
    for (int unsigned p = 0; p < NumCalPrims; p++) begin
      if (phase.sum_rate != SumDrawn) begin
        sum_rate[p] = phase.sum_rate;
      end else begin
        case (sum_rnd(
            6
        ))
          0, 1: sum_rate[p] = SumEvery;
          2: sum_rate[p] = SumHalf;
          3, 4: sum_rate[p] = SumSparse;
          default: sum_rate[p] = SumSilent;
        endcase
      end
    end
  endtask

  // Thresholds for the interval that closes now
  task automatic draw_thresholds(longint length);
    for (int unsigned k = 0; k < NumInClasses; k++) begin
      case (rnd(
          8
      ))
        0: threshold[k] = '0;
        1: threshold[k] = 32'(rnd_range(1, 3));
        default: threshold[k] = 32'(rnd_range(int'(length / 10), int'(length / 3)) + 1);
      endcase
    end
  endtask

  // Draw every input of this tick
  task automatic drive_inputs();
    // Edges at no more than one every two ticks
    for (int unsigned c = 0; c < NumLines; c++) begin
      logic e;
      case (rate[c])
        RateMax:  e = 1'(tick % 2) == max_phase[c];
        RateHigh: e = rnd(3) == 0;
        RateLow:  e = rnd(60) == 0;
        default:  e = 1'b0;
      endcase
      raw_edge[c] = e && !edge_prev[c];
    end

    // Sum primitive edges, up to one every tick
    for (int unsigned p = 0; p < NumCalPrims; p++) begin
      case (sum_rate[p])
        SumEvery:  cal_edge[p] = 1'b1;
        SumHalf:   cal_edge[p] = sum_rnd(2) == 0;
        SumSparse: cal_edge[p] = sum_rnd(10) == 0;
        default:   cal_edge[p] = 1'b0;
      endcase
    end

    // Engines, engine 0 favoured so it saturates
    select = rnd(100) < phase.select_pct;
    select_engine = engine_t'(rnd(2) == 0 ? 0 : rnd(NumEngines));
    accept = rnd(100) < phase.select_pct / 2;
    accept_engine = engine_t'(rnd(2) == 0 ? 0 : rnd(NumEngines));

    // Strobe at the planned tick
    strobe = tick == next_strobe;

    // Register reads
    rd_req = rnd(100) < phase.read_pct;
    rd_addr = '0;
    if (rd_req) begin
      int unsigned index;
      case (rnd(
          10
      ))
        0: index = NumLines + rnd(2 * NumEngines);
        1: index = rnd(1 << IndexWidth);
        default: index = rnd(NumLines);
      endcase
      rd_addr = {1'(rnd(2)), IndexWidth'(index)};

      // Send some reads to the sum edge counts instead
      if (sum_rnd(100) < 25) begin
        rd_addr[IndexWidth-1:0] = IndexWidth'(SumBase + sum_rnd(NumCalPrims));
      end
    end

    // Read the word swept on the strobe tick while its write is still on its way
    if (tick > 0 && strobe_hist[(tick-1)%HistDepth] && rnd(100) < phase.read_pct) begin
      int unsigned word;
      int unsigned index;
      word  = (int'(dut.sweep_q) + NumWords - 1) % NumWords;
      index = word * Lanes + rnd(Lanes);
      if (index < NumLines) begin
        rd_req  = 1'b1;
        rd_addr = {1'b0, IndexWidth'(index)};
        written_word_reads++;
      end
    end

    // Lock, ready and enable
    if (lock_left == 0) begin
      lock = rnd(100) < phase.lock_pct;
      lock_left = rnd_range(1, lock ? phase.lock_span : 2 * phase.lock_span);
    end
    lock_left--;
    prop_ready[0] = rnd(100) < phase.ready_pct;
    prop_ready[1] = prop_ready[0];
    if (enable_left == 0) begin
      detect_enable = rnd(100) < phase.enable_pct;
      enable_left   = rnd_range(20, 2000);
    end
    enable_left--;

    // Take proposals at the configuration unit's pace instead
    if (phase.handshake_model) begin
      for (int unsigned i = 0; i < NumInst; i++) begin
        prop_ready[i] = cfg_busy[i] == 0;
        if (cfg_busy[i] != 0) cfg_busy[i]--;
      end
    end

    // Switch the detector off for a few ticks after the strobe, so a run starts on the enable
    if (phase.enable_gap) begin
      detect_enable = !(tick > interval_start + 8 && tick <= interval_start + 16);
    end
  endtask

  // Check the answers and proposals of this tick
  task automatic check_outputs();
    for (int unsigned i = 0; i < NumInst; i++) begin
      // Proposal count, registered
      if (prop_count[i] !== CounterWidth'(prop_total[i])) begin
        fail($sformatf("inst %0d proposal count %0d, expected %0d", i, prop_count[i], prop_total[i]
             ));
      end

      // Proposals only while enabled and unlocked, in channel order
      if (prop_valid[i] === 1'b1 && (lock || !detect_enable)) begin
        fail($sformatf("inst %0d proposal while locked or disabled", i));
      end
      if (prop_valid[i] === 1'b1 && prop_ready[i]) begin
        if (phase.handshake_model) cfg_busy[i] = PropPeriod - 1;
        if (run_timed[i]) check_run_timing(i);
        if (expect_prop[i].size() == 0) begin
          fail($sformatf("inst %0d unexpected proposal of channel %0d", i, prop_channel[i]));
        end else if (prop_channel[i] !== ChannelWidth'(expect_prop[i][0])) begin
          fail($sformatf(
               "inst %0d proposal of channel %0d, expected %0d",
               i,
               prop_channel[i],
               expect_prop[i][0]
               ));
          void'(expect_prop[i].pop_front());
        end else begin
          void'(expect_prop[i].pop_front());
          props_checked++;
        end
        prop_total[i]++;
      end else if (prop_valid[i] !== 1'b0) begin
        if (prop_valid[i] !== 1'b1) fail($sformatf("inst %0d proposal valid unknown", i));
      end
      if (lock && detect_enable && expect_prop[i].size() != 0) locked_with_work++;
    end

    // Register read answers
    if (reads.size() != 0 && reads[0].tick + ReadLatency == tick) begin
      read_t r = reads.pop_front();
      int unsigned strobes_after = 0;
      for (int unsigned k = 0; k < 3; k++) begin
        if (strobe_hist[(r.tick+k)%HistDepth]) strobes_after++;
      end
      // A bank that goes live again before the RAM read answers zero
      if (r.channel && strobes_after >= (r.prev ? 1 : 2)) begin
        r.value = '{0, 0};
        stale_reads++;
      end
      for (int unsigned i = 0; i < NumInst; i++) begin
        if (rd_ready[i] !== 1'b1 || rd_data[i] !== DataWidth'(r.value[i])) begin
          fail($sformatf(
               "inst %0d read of %s word %0d from tick %0d: ready %b data %0d, expected %0d",
               i,
               r.prev ? "prev" : "last",
               r.index,
               r.tick,
               rd_ready[i],
               rd_data[i],
               r.value[i]
               ));
        end
      end
      reads_checked++;
      if (r.value[0] != 0) nonzero_reads++;
      if (r.value[1] != r.value[0]) saturated_reads++;
      if (!r.channel && r.index < SumBase) engine_reads++;
      if (r.index >= SumBase && r.index < SumBase + NumCalPrims && r.value[0] != 0) begin
        sum_reads[r.index-SumBase][r.prev]++;
        if (r.short_full) sum_full_reads++;
      end
    end else begin
      for (int unsigned i = 0; i < NumInst; i++) begin
        if (rd_ready[i] !== 1'b0) fail($sformatf("inst %0d answer without a read", i));
      end
    end
  endtask

  // Worst case of a run on an idle staging bus, from its start to the write of its last bit
  function automatic longint run_bound(int unsigned size);
    return longint'(RunSetup + PropPeriod * size + (NumLines - size) / Lanes);
  endfunction

  // Check one handshake of a timed run against the bound, and the run's end
  task automatic check_run_timing(int unsigned i);
    longint due;
    longint duration;
    longint bound;
    int unsigned k = run_taken[i];

    // Handshake k is due 8 ticks after the start, plus the words before the run's lowest
    // possible channel, plus one period for every proposal before it
    due = run_start[i] + run_offset[i] + longint'(PropPeriod * k);
    if (tick > due) begin
      fail($sformatf(
           "inst %0d proposal %0d of %0d taken %0d ticks after the run's start, bound %0d",
           i,
           k,
           run_size[i],
           tick - run_start[i],
           due - run_start[i]
           ));
    end
    if (int'(prop_channel[i]) <= run_channel[i]) begin
      fail($sformatf(
           "inst %0d proposal of channel %0d after channel %0d", i, prop_channel[i], run_channel[i]
           ));
    end
    run_channel[i] = int'(prop_channel[i]);
    run_taken[i]++;
    if (run_taken[i] != run_size[i]) return;

    // Last bit written by the configuration unit
    duration = tick + PropWriteLag - run_start[i];
    bound = run_bound(run_size[i]);
    if (duration > bound || (run_at_bound[i] && duration != bound)) begin
      fail($sformatf(
           "inst %0d run of %0d proposals wrote its last bit after %0d ticks, bound %0d%s",
           i,
           run_size[i],
           duration,
           bound,
           run_at_bound[i] ? ", reached by the top channels" : ""
           ));
    end
    if (i == 0) begin
      runs_timed++;
      if (run_at_bound[i]) runs_at_bound++;
      if (run_on_enable[i]) runs_on_enable++;
      if (run_after_cut[i]) runs_after_cut++;
      if (duration > longest_run) begin
        longest_run  = int'(duration);
        longest_size = run_size[i];
      end
      $display("[tick %0d] run of %0d proposals from tick %0d done in %0d ticks, bound %0d", tick,
               run_size[i], run_start[i], duration, bound);
    end
    run_timed[i] = 1'b0;
  endtask

  // Time a run from its start, the top channels being the slowest set of that size
  task automatic start_run_timing(int unsigned i, bit on_enable);
    int unsigned size = expect_prop[i].size();
    if (run_timed[i] && phase.complete) begin
      fail($sformatf(
           "inst %0d run from tick %0d cut after %0d of %0d proposals",
           i,
           run_start[i],
           run_taken[i],
           run_size[i]
           ));
    end
    run_after_cut[i] = run_timed[i];
    run_timed[i] = phase.handshake_model && size != 0;
    run_start[i] = tick;
    run_size[i] = size;
    run_taken[i] = 0;
    run_channel[i] = -1;
    run_offset[i] = longint'(RunSetup + (NumLines - size) / Lanes);
    run_on_enable[i] = on_enable;
    run_at_bound[i] = size != 0 && expect_prop[i][0] == NumLines - size;
  endtask

  // Expected proposals of a scan of the last interval
  task automatic start_scan();
    for (int unsigned i = 0; i < NumInst; i++) begin
      if (expect_prop[i].size() != 0) begin
        if (i == 0) scans_cut++;
        if (phase.complete && open_ticks[i] > 4 * NumWords + 2 * scan_size[i] + 20)
          fail($sformatf(
               "inst %0d scan left %0d proposals after %0d open ticks",
               i,
               expect_prop[i].size(),
               open_ticks[i]
               ));
      end else if (i == 0 && open_ticks[i] != 0) begin
        scans_complete++;
      end
      expect_prop[i].delete();
      for (int unsigned c = 0; c < NumLines; c++) begin
        longint limit;
        limit = longint'(threshold[class_of(c)]);
        if (limit != 0 && saturate(chan_last[c], i) > limit) expect_prop[i].push_back(c);
      end
      scan_size[i]  = expect_prop[i].size();
      open_ticks[i] = 0;
      start_run_timing(i, !enable_prev);
    end
  endtask

  // Advance the model by this tick
  task automatic update_model();
    logic restart;

    // Reads see the banks of their request tick
    if (rd_req) begin
      read_t r;
      int unsigned index = int'(rd_addr[IndexWidth-1:0]);
      r.tick = tick;
      r.prev = rd_addr[IndexWidth];
      r.index = index;
      r.channel = index < NumLines;
      r.short_full = 1'b0;
      for (int unsigned i = 0; i < NumInst; i++) begin
        longint value = 0;
        if (index < NumLines) begin
          value = r.prev ? chan_prev[index] : chan_last[index];
        end else if (index < NumLines + 2 * NumEngines) begin
          int unsigned k = (index - NumLines) / NumEngines;
          int unsigned e = (index - NumLines) % NumEngines;
          value = r.prev ? eng_prev[k][e] : eng_last[k][e];
        end else if (index < SumBase + NumCalPrims) begin
          int unsigned p = index - SumBase;
          value = r.prev ? sum_prev[p] : sum_last[p];
          r.short_full = r.prev ? sum_prev_full[p] : sum_last_full[p];
        end
        r.value[i] = saturate(value, i);
      end
      reads.push_back(r);
    end

    // Count this tick into the live interval
    for (int unsigned c = 0; c < NumLines; c++) begin
      if (raw_edge[c]) begin
        chan_live[c]++;
        if (rate[c] == RateMax) max_rate_edges++;
      end
      edge_prev[c] = raw_edge[c];
    end
    if (select) eng_live[0][select_engine]++;
    if (accept) eng_live[1][accept_engine]++;

    // Count a sum edge on the tick it reaches the port, as for channel edges. vt_cal presents
    // the edge of aligned tick a on a + 10, the first tick whose strobe counts it.
    for (int unsigned p = 0; p < NumCalPrims; p++) begin
      if (cal_edge[p]) begin
        sum_live[p]++;
        sum_edges[p]++;
      end
    end

    // Close the interval on the strobe, this tick included
    strobe_hist[tick%HistDepth] = strobe;
    if (strobe) begin
      longint length = tick - interval_start + 1;
      strobes++;
      if (length <= 60) close_strobes++;
      if (length == 1) adjacent_strobes++;
      if (raw_edge != '0) edge_on_strobe++;
      if (cal_edge != '0) sum_edge_on_strobe++;
      for (int unsigned c = 0; c < NumLines; c++) begin
        chan_prev[c] = chan_last[c];
        chan_last[c] = chan_live[c];
        chan_live[c] = 0;
      end
      for (int unsigned k = 0; k < 2; k++) begin
        for (int unsigned e = 0; e < NumEngines; e++) begin
          eng_prev[k][e] = eng_last[k][e];
          eng_last[k][e] = eng_live[k][e];
          eng_live[k][e] = 0;
        end
      end
      for (int unsigned p = 0; p < NumCalPrims; p++) begin
        bit short_full = length <= 6 && sum_live[p] == length;
        if (short_full) sum_close_strobes++;
        sum_prev[p] = sum_last[p];
        sum_last[p] = sum_live[p];
        sum_live[p] = 0;
        sum_prev_full[p] = sum_last_full[p];
        sum_last_full[p] = short_full;
      end
      interval_start = tick + 1;
      plan_strobe();

      // Change the sum edge rates at some strobes
      if (sum_rnd(3) == 0) draw_sum_rates();
    end

    // Restart the detector on a strobe or when it is switched on
    for (int unsigned i = 0; i < NumInst; i++) begin
      if (!lock && prop_ready[i] && detect_enable) open_ticks[i]++;
    end
    restart = detect_enable && (strobe || !enable_prev);
    if (restart) start_scan();
    if (!detect_enable) begin
      for (int unsigned i = 0; i < NumInst; i++) begin
        expect_prop[i].delete();
        open_ticks[i] = 0;
        run_timed[i]  = 1'b0;
      end
    end
    enable_prev = detect_enable;
  endtask

  // Plan the next strobe: mostly long intervals, sometimes a few close ones
  task automatic plan_strobe();
    if (close_left != 0) begin
      close_left--;
      case (rnd(
          4
      ))
        0: next_strobe = tick + 1;
        1: next_strobe = tick + rnd_range(2, 5);
        2: next_strobe = tick + 50;
        default: next_strobe = tick + rnd_range(6, 2 * NumWords);
      endcase
    end else begin
      if (rnd(100) < phase.close_pct) close_left = rnd_range(1, 4);
      next_strobe = tick + rnd_range(phase.min_len, phase.max_len);
    end

    // Cut every other run a few ticks in, while its reads and proposals are under way
    if (phase.cut_runs && strobes % 2 == 1) next_strobe = tick + rnd_range(4, 200);
  endtask

  // Set the thresholds on the strobe tick so the whole scan compares against them
  task automatic run_tick();
    @(posedge clk);
    #1;
    drive_inputs();
    if (strobe && phase.noisy == NoisyDrawn) draw_thresholds(tick - interval_start + 1);
    if (strobe && phase.noisy != NoisyDrawn) threshold = '{default: CounterWidth'(1)};
    #1;
    check_outputs();
    update_model();
    tick++;
    total_ticks++;
  endtask

  task automatic pulse_reset();
    @(posedge clk);
    #3;
    rst_n = 1'b0;
    raw_edge = '0;
    cal_edge = '0;
    select = 1'b0;
    accept = 1'b0;
    strobe = 1'b0;
    rd_req = 1'b0;
    model_reset();
    repeat (rnd_range(1, 4)) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    resets_done++;
    next_strobe = rnd_range(20, 400);
  endtask

  // Run one phase, a number of strobes long
  task automatic run_phase(phase_t knobs);
    int unsigned target;
    bit reset_done = 1'b0;
    phase = knobs;
    draw_rates();

    // Stop timing a run carried over from a timed phase, because reads can now delay it
    if (!phase.handshake_model) run_timed = '{default: 1'b0};
    target = strobes + phase.intervals;
    $display("[%0t] phase %s: %0d strobes so far, %0d reads and %0d proposals checked", $time,
             phase.name, strobes, reads_checked, props_checked);
    while (strobes < target) begin
      run_tick();
      if (phase.reset_inside && !reset_done && strobes == target - 1 &&
          tick == interval_start + 100) begin
        $display("[%0t] reset in traffic", $time);
        reset_done = 1'b1;
        pulse_reset();
      end
    end
  endtask

  function automatic phase_t knobs(string name, int unsigned intervals, int unsigned min_len,
                                   int unsigned max_len, int unsigned close_pct);
    phase_t p;
    p.name = name;
    p.intervals = intervals;
    p.min_len = min_len;
    p.max_len = max_len;
    p.close_pct = close_pct;
    p.read_pct = 30;
    p.lock_pct = 0;
    p.lock_span = 300;
    p.ready_pct = 100;
    p.enable_pct = 100;
    p.select_pct = 60;
    p.complete = 1'b1;
    p.reset_inside = 1'b0;
    p.noisy = NoisyDrawn;
    p.handshake_model = 1'b0;
    p.enable_gap = 1'b0;
    p.cut_runs = 1'b0;
    p.sum_rate = SumDrawn;
    return p;
  endfunction

  // Stop a run that hangs
  initial begin
    #(longint'(MaxTicks) * 10);
    $fatal(1, "TEST FAILED: watchdog after %0d ticks", MaxTicks);
  end

  initial begin
    phase_t p;
    int unsigned seed;

    // Take the simulator's seed unless one is given
    seed = $urandom();
    void'($value$plusargs("seed=%d", seed));
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed);
    sum_rng_state = 64'hc2b2_ae3d_27d4_eb4f ^ longint'(seed);
    $display("vt_mon testbench: %0d lines, %0d words, seed %0d", NumLines, NumWords, seed);

    // Assert reset with an edge so every flop clears before the first clock
    #1 rst_n = 1'b0;
    raw_edge = '0;
    cal_edge = '0;
    select = 1'b0;
    select_engine = '0;
    accept = 1'b0;
    accept_engine = '0;
    strobe = 1'b0;
    rd_req = 1'b0;
    rd_addr = '0;
    detect_enable = 1'b0;
    threshold = '0;
    lock = 1'b0;
    prop_ready = '{default: 1'b1};
    model_reset();
    draw_rates();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    next_strobe = 300;

    // Long intervals, reads, detector free to run
    p = knobs("basic", 6, 400, 1500, 0);
    run_phase(p);

    // Close strobes among long intervals
    p = knobs("close strobes", 40, 200, 900, 60);
    p.read_pct = 50;
    p.complete = 1'b0;
    run_phase(p);

    // Lock, ready and enable toggling
    p = knobs("lock toggling", 16, 400, 2000, 20);
    p.lock_pct = 50;
    p.ready_pct = 60;
    p.enable_pct = 80;
    p.complete = 1'b0;
    run_phase(p);

    // Lock toggling within a few ticks, so it often rises under a waiting proposal
    p = knobs("lock chatter", 8, 400, 1500, 0);
    p.lock_pct = 50;
    p.lock_span = 8;
    p.ready_pct = 40;
    p.complete = 1'b0;
    run_phase(p);

    // Intervals long enough to saturate the narrow counters
    p = knobs("saturation", 4, 2500, 6000, 0);
    p.select_pct = 90;
    p.read_pct = 40;
    run_phase(p);

    // Reset in traffic, then strobes every few ticks
    p = knobs("reset", 3, 300, 800, 0);
    p.reset_inside = 1'b1;
    p.complete = 1'b0;
    run_phase(p);
    p = knobs("strobe burst", 30, 1, 4, 0);
    p.read_pct = 60;
    p.complete = 1'b0;
    run_phase(p);
    p = knobs("recovery", 4, 400, 1200, 0);
    run_phase(p);

    // Noisy channels proposed at the configuration unit's pace, each run timed
    p = knobs("every channel noisy", 3, RunSpan, RunSpan, 0);
    p.read_pct = 0;
    p.noisy = NoisyAll;
    p.handshake_model = 1'b1;
    run_phase(p);
    p.name = "every channel noisy, run on the enable";
    p.intervals = 2;
    p.enable_gap = 1'b1;
    run_phase(p);
    p.name = "top channels noisy";
    p.noisy = NoisyTop;
    p.enable_gap = 1'b0;
    run_phase(p);
    run_phase(p);
    p.name  = "last channel noisy";
    p.noisy = NoisyLast;
    run_phase(p);
    p.name = "half the channels noisy";
    p.noisy = NoisyHalf;
    p.intervals = 3;
    run_phase(p);
    p = knobs("every channel noisy, strobes during runs", 8, RunSpan, RunSpan, 0);
    p.read_pct = 0;
    p.noisy = NoisyAll;
    p.handshake_model = 1'b1;
    p.complete = 1'b0;
    p.cut_runs = 1'b1;
    run_phase(p);

    // Sum edges on every tick of both primitives, strobes a few ticks apart
    p = knobs("sum edges every tick", 200, 1, 6, 0);
    p.read_pct = 60;
    p.complete = 1'b0;
    p.sum_rate = SumEvery;
    run_phase(p);
    p.name = "sum edges at random";
    p.min_len = 2;
    p.max_len = 12;
    p.sum_rate = SumHalf;
    run_phase(p);

    // Coverage goals
    if (stale_reads == 0 || saturated_reads == 0 || engine_reads == 0 || adjacent_strobes == 0 ||
        close_strobes < 10 || edge_on_strobe == 0 || scans_complete == 0 || scans_cut == 0 ||
        written_word_reads == 0 ||
        locked_with_work == 0 || resets_done == 0 || props_checked < 100 || runs_timed < 8 ||
        runs_at_bound < 4 || runs_on_enable == 0 || runs_after_cut == 0 ||
        longest_size != NumLines) begin
      fail("coverage goal missed");
    end
    for (int unsigned p = 0; p < NumCalPrims; p++) begin
      if (sum_reads[p][0] < 20 || sum_reads[p][1] < 20) fail("sum edge coverage goal missed");
    end
    if (sum_edge_on_strobe < 100 || sum_close_strobes < 100 || sum_full_reads < 20) begin
      fail("sum edge coverage goal missed");
    end
    $display("reads %0d (%0d non-zero, %0d stale, %0d saturated, %0d engine), %0d ticks",
             reads_checked, nonzero_reads, stale_reads, saturated_reads, engine_reads, total_ticks);
    $display("reads of a word being written back %0d", written_word_reads);
    $display("strobes %0d (%0d close, %0d adjacent, %0d with edges), max-rate edges %0d", strobes,
             close_strobes, adjacent_strobes, edge_on_strobe, max_rate_edges);
    $display("proposals %0d, scans complete %0d cut %0d, locked ticks with work %0d",
             props_checked, scans_complete, scans_cut, locked_with_work);
    $display("timed runs %0d (%0d at the bound, %0d on the enable, %0d after a cut run)",
             runs_timed, runs_at_bound, runs_on_enable, runs_after_cut);
    $display("longest run %0d ticks for %0d proposals", longest_run, longest_size);
    $display("sum edges %0d low %0d high, non-zero reads last %0d/%0d prev %0d/%0d", sum_edges[0],
             sum_edges[1], sum_reads[0][0], sum_reads[1][0], sum_reads[0][1], sum_reads[1][1]);
    $display("strobes with sum edges %0d, short full-rate intervals %0d, %0d of them read",
             sum_edge_on_strobe, sum_close_strobes, sum_full_reads);
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
