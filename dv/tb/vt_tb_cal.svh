// Calorimeter sum

// Register offsets and the interrupt bit of the calorimeter
localparam int CalStatusAddr = 'h054;
localparam int CalErrorsAddr = 'h058;
localparam int IrqCalBit = 11;

// Monitor window words of the sum primitives' edge counts
localparam int MonCalLo = NumLines + 32;
localparam int MonCalHi = NumLines + 33;

// Cover events
localparam int CalEventBad = 0;
localparam int CalEventLoss = 1;
localparam int CalEventCalReset = 2;
localparam int CalEventTriggerReset = 3;
localparam int CalEventPeakLast = 4;

// Sample taken by the input register, with its capture cycle once it is written into the queue. A
// sample written in the capture window may be captured a cycle later, and one in flight at a reset
// may be lost.
typedef struct {
  int sum;
  bit par;
  longint edge_index;
  longint cycle;
  bit window;
  bit met;
  bit lossy;
} cal_sample_t;

// Sample handed to the model, for the tests that read CAL_STATUS on its aligned tick
typedef struct {
  int sum;
  int previous;
  int before_previous;
  longint tick;
  bit window;
  bit met;
  bit lossy;
} cal_handed_t;

// Digitizer pulse, one value per sample from the first edge at or after its start time
class vt_cal_pulse;
  longint start;
  longint first_edge;
  int shape[$];
endclass

// Digitizer clock and samples, and the capture tick of every sample
class vt_cal;
  localparam int Lookahead = 128;
  localparam int Margin = Period / 8;
  localparam int LatestPhase = Period / 2 + Period / 8;
  localparam int DriftLow = 16_667;
  localparam int DriftHigh = 25_000;
  localparam int CaptureWindow = 350;

  vt_env env;
  virtual vt_tb_if vif;
  vt_rng rng;

  // clock
  bit running;
  int period;
  bit drifting;
  int drift_step;
  int drift_sign;
  longint nominal;
  longint plan[$];
  longint edges;
  int both_high;

  // phase sweep: rounds of a base period plus a phase step, each starting on a phase of its own
  bit sweeping;
  int sweep_base[$];
  int sweep_step[$];
  int sweep_start[$];
  int sweep_edges[$];
  int sweep_left;
  int base;
  int step;
  longint last_rise;
  longint clock_slips;

  // digitizer
  bit traffic;
  bit stream;
  bit hold;
  bit distinct;
  int last_driven;
  int latency;
  int pedestal;
  int noise;
  real bad_prob;
  vt_cal_pulse pulses[$];
  int planned_sum[longint];
  bit planned_bad[longint];

  // input register and queue
  bit held_valid;
  cal_sample_t held;
  cal_sample_t written[$];
  longint capture_of[longint];
  longint last_capture;

  // samples lost at a reset, captures that a planned cal_rst_ni may lose, and the handed samples to read
  longint lost_at_reset;
  longint lossy_from;
  longint lossy_to;
  bit observe;
  cal_handed_t observed[$];
  int trigger_resets;
  int last_sum;
  int sum_before_last;
  longint window_samples;
  longint met_samples;

  // history of captured samples by aligned tick, bad ones entered as the last good value
  longint history_tick[$];
  int history_sum[$];
  int last_good;

  // counts
  longint samples;
  longint bad_samples;
  longint peaks_last;

  // cover
  int cov_source;
  int cov_event;

  covergroup cg_cal_source;
    cp_source: coverpoint cov_source {
      bins line = {0};
      bins sum = {1};
      bins either = {2};
      bins both = {3};
    }
  endgroup

  covergroup cg_cal_event;
    cp_event: coverpoint cov_event {
      bins bad_sample = {CalEventBad};
      bins link_loss = {CalEventLoss};
      bins cal_reset_alone = {CalEventCalReset};
      bins trigger_reset_alone = {CalEventTriggerReset};
      bins peak_on_last_tick = {CalEventPeakLast};
    }
  endgroup

  function new(vt_env env);
    int mhz;
    int value;
    this.env = env;
    vif = env.vif;
    rng = new(env.rng.state ^ 64'hC0FF_EE00_CA10_0001);
    latency = 40_000;
    pedestal = 12;
    noise = 3;
    drift_step = 6;
    drift_sign = 1;
    last_capture = -10;
    lossy_from = -10;
    lossy_to = -10;
    cg_cal_source = new();
    cg_cal_event = new();

    // Traffic stays off unless a run asks for it, so other tests see no sample
    if ($value$plusargs("CAL_MHZ=%d", mhz)) begin
      set_mhz(mhz);
      traffic = 1;
      stream = 1;
      running = 1;
      vt_image::with_cal = 1;
    end
    if ($test$plusargs("CAL_DRIFT")) set_drift();
    if ($value$plusargs("CAL_LATENCY_NS=%d", value)) latency = value * 1000;
    if ($value$plusargs("CAL_BAD_PER_MILLE=%d", value)) bad_prob = real'(value) / 1000.0;
  endfunction

  function void cover_event(int kind);
    cov_event = kind;
    cg_cal_event.sample();
  endfunction

  // Clock settings. A tick of Period units stands for 2.08 ns, so a unit is a picosecond.
  function void set_mhz(int mhz);
    period = 1_000_000 / mhz;
    drifting = 0;
    replan();
  endfunction

  function void set_drift();
    period = (DriftLow + DriftHigh) / 2;
    drifting = 1;
    replan();
  endfunction

  function void replan();
    while (plan.size() > 1) void'(plan.pop_back());
    if (plan.size() != 0) nominal = plan[0];
  endfunction

  function int next_period();
    if (drifting) begin
      period += drift_sign * drift_step;
      if (period >= DriftHigh) drift_sign = -1;
      if (period <= DriftLow) drift_sign = 1;
    end
    return period;
  endfunction

  // Move a rising edge out of the spans around a clk_i rising edge and around the tick's reset change
  static function longint clear_of_clock(longint t);
    longint phase = (t - Period / 2) % Period;
    if (phase < Margin) return t + Margin - phase;
    if (phase > LatestPhase) return t + Period - phase + Margin;
    return t;
  endfunction

  function void fill_plan();
    while (plan.size() < Lookahead) begin
      if (sweeping) plan.push_back(next_sweep());
      else begin
        if (plan.size() == 0) nominal = longint'($time) + period;
        else nominal += next_period();
        plan.push_back(clear_of_clock(nominal));
      end
    end
  endfunction

  // Phase of a time against the clk_i rising edges
  static function int phase_of(longint t);
    return int'((t - Period / 2) % Period);
  endfunction

  // Sweep the phase of the rising edges through every phase of clk_i. A round moves it by its step on
  // every edge, starting on its own phase or on the next multiple of the step, so it meets a clk_i edge
  // exactly once in each turn when the step divides the clk_i period.
  function void add_round(int base_period, int phase_step, int edge_count, int start_phase = -1);
    sweep_base.push_back(base_period);
    sweep_step.push_back(phase_step);
    sweep_edges.push_back(edge_count);
    sweep_start.push_back(start_phase);
  endfunction

  function longint next_sweep();
    longint previous = plan.size() != 0 ? plan[$] : (last_rise > 0 ? last_rise : longint'($time));
    longint t;
    if (sweep_left == 0 && sweep_base.size() != 0) begin
      int start = sweep_start.pop_front();
      int size;
      base = sweep_base.pop_front();
      step = sweep_step.pop_front();
      sweep_left = sweep_edges.pop_front();
      size = step < 0 ? -step : step;
      t = previous + base;
      if (start >= 0) t += (start - phase_of(t) + Period) % Period;
      else t += (size - phase_of(t) % size) % size;
    end else t = previous + base + step;
    if (sweep_left > 0) sweep_left--;
    return t;
  endfunction

  function void start();
    running = 1;
  endfunction

  // Stop after the next falling edge
  function void stop();
    running = 0;
  endfunction

  // Rising edge of clk_i number `cycle`, counted from 1 as the testbench counts them
  static function longint clock_time(longint cycle);
    return Period / 2 + (cycle - 1) * Period;
  endfunction

  // Time of a planned rising edge
  function longint edge_time(longint n);
    longint i = n - edges - 1;
    if (i < 0 || i >= plan.size()) begin
      env.err($sformatf("calorimeter edge %0d is not planned (%0d edges so far)", n, edges));
      return 0;
    end
    return plan[i];
  endfunction

  // Capture tick of a sample presented on edge n: the first clk_i rising edge after edge n + 1
  function longint capture_tick(longint n);
    longint t = edge_time(n + 1);
    return (t - Period / 2) / Period + 2 - env.tick0_edge;
  endfunction

  // First planned edge at or after a time
  function longint edge_after(longint t);
    foreach (plan[i]) if (plan[i] >= t) return edges + 1 + i;
    env.err("calorimeter edge beyond the plan");
    return edges + plan.size();
  endfunction

  // Clock process
  task run_clock();
    vif.cal_clk = 0;
    vif.cal_valid = 0;
    vif.cal_sum = 0;
    vif.cal_par = 1;

    // Clock the calorimeter side inside the first reset
    // A flop whose reset is already low when the run starts sees no falling edge of it, so a
    // few clock edges inside the reset load the reset values, as a part held in reset would.
    repeat (3) begin
      #(Period / 8);
      vif.cal_clk = 1;
      #(Period / 8);
      vif.cal_clk = 0;
    end

    forever begin
      longint rise;
      if (!running) begin
        plan.delete();
        while (!running) @(env.tick_ev);
      end
      fill_plan();
      rise = plan[0];
      #(rise - longint'($time));
      vif.cal_clk = 1;
      last_rise = rise;
      void'(plan.pop_front());
      on_rise();
      fill_plan();
      #((plan[0] - rise) / 2);
      vif.cal_clk = 0;
      drive();
    end
  endtask

  // Input register: a sample is taken from the third edge at which both resets are high, and
  // written into the queue on the next edge. A sample held across a reset is lost.
  function void on_rise();
    bit both = vif.cal_rst_n === 1'b1 && vif.rst_n === 1'b1;
    edges++;
    both_high = both ? both_high + 1 : 0;
    if (held_valid) begin
      if (both_high >= 4) write(held);
      else lost_at_reset++;
      held_valid = 0;
    end
    if (vif.cal_valid === 1'b1 && both_high >= 3) begin
      held.sum = int'(vif.cal_sum);
      held.par = vif.cal_par;
      held.edge_index = edges;
      held_valid = 1;
    end
  endfunction

  // Capture cycle of a sample written now: the first clk_i rising edge after the write, or the edge
  // that the write meets. A write from CaptureWindow units before a clk_i edge up to the edge itself may
  // be captured one cycle later.
  function void write(cal_sample_t s);
    longint t = longint'($time);
    int phase = phase_of(t);
    longint cycle = (t - Period / 2) / Period + 1;
    s.met = phase == 0;
    s.window = s.met || Period - phase <= CaptureWindow;
    s.cycle = s.met ? cycle : cycle + 1;
    s.lossy = 0;
    if (s.window) window_samples++;
    if (s.met) met_samples++;
    written.push_back(s);
  endfunction

  // Check that clk_i rises on the time the plans count with, so that edges planned to meet do meet
  function void on_clock();
    if (longint'($time) != clock_time(env.cyc)) clock_slips++;
    if (written.size() != 0 && written[0].cycle <= env.cyc && env.in_reset)
      env.err("calorimeter sample captured in reset");
  endfunction

  // cal_rst_ni asserted now: every sample in the queue is in flight and may be lost
  function void cal_reset_asserted();
    both_high = 0;
    foreach (written[i]) written[i].lossy = 1;
  endfunction

  // Hand the samples captured on this tick to the model, ahead of the tick's step. A sample in the
  // capture window may also be captured on the next tick, and one captured on the tick before a
  // planned cal_rst_ni or on its tick may be lost.
  function void capture();
    int count = 0;
    while (written.size() != 0 && written[0].cycle <= env.cyc) begin
      cal_sample_t s = written.pop_front();
      bit bad = ^{s.par, 16'(s.sum)} == 1'b0;
      bit lossy = s.lossy || (env.tick >= lossy_from && env.tick <= lossy_to);
      cal_handed_t h;
      if (s.cycle != env.cyc) env.err($sformatf("calorimeter sample of edge %0d missed its capture tick", s.edge_index));
      if (++count > 1) env.err("two calorimeter samples captured on one tick");
      if (s.window || lossy) vt_model_cal_capture_open(s.sum, int'(s.par), int'(s.window), int'(lossy));
      else vt_model_cal_capture(s.sum, int'(s.par));
      if (observe) begin
        h.sum = s.sum;
        h.previous = last_sum;
        h.before_previous = sum_before_last;
        h.tick = env.tick;
        h.window = s.window;
        h.met = s.met;
        h.lossy = lossy;
        observed.push_back(h);
      end
      sum_before_last = last_sum;
      last_sum = s.sum;
      capture_of[s.edge_index] = env.tick;
      last_capture = env.tick;
      samples++;
      if (bad) begin
        bad_samples++;
        cover_event(CalEventBad);
      end else last_good = s.sum;
      history_tick.push_back(env.tick + env.active.sum_delay());
      history_sum.push_back(last_good);
      if (history_tick.size() > 256) begin
        void'(history_tick.pop_front());
        void'(history_sum.pop_front());
      end
    end
  endfunction

  // Value presented on the next edge
  function void drive();
    longint n = edges + 1;
    longint t = plan[0];
    int value = pedestal + (noise > 0 ? rng.range(-noise, noise) : 0);
    bit bad = bad_prob > 0.0 && rng.chance(bad_prob);
    bit valid = stream;
    vt_cal_pulse left[$];
    foreach (pulses[i]) begin
      vt_cal_pulse p = pulses[i];
      if (p.first_edge < 0 && t >= p.start) p.first_edge = n;
      if (p.first_edge < 0) left.push_back(p);
      else begin
        int k = int'(n - p.first_edge);
        value += p.shape[k];
        if (k + 1 < p.shape.size()) left.push_back(p);
      end
    end
    pulses = left;
    if (planned_sum.exists(n)) begin
      value = planned_sum[n];
      bad = planned_bad[n];
      valid = 1;
      planned_sum.delete(n);
      planned_bad.delete(n);
    end
    if (value < 0) value = 0;
    if (value > 65535) value = 65535;
    if (distinct && value == last_driven) value = value == 65535 ? 0 : value + 1;
    last_driven = value;
    vif.cal_sum = 16'(value);
    vif.cal_par = bad ? ^16'(value) : ~^16'(value);
    vif.cal_valid = valid && !hold;
  endfunction

  // Energy of a particle whose lines are captured on tick `at`, after the digitizer's latency.
  // It rises over one or two samples and decays over two to four.
  function void deposit(longint at, int energy);
    vt_cal_pulse p;
    int rise;
    int decay;
    if (!traffic) return;
    p = new();
    p.start = clock_time(env.edge_of(at)) + latency;
    p.first_edge = -1;
    rise = rng.range(1, 2);
    decay = rng.range(2, 4);
    for (int i = 1; i <= rise; i++) p.shape.push_back(energy * i / (rise + 1));
    p.shape.push_back(energy);
    for (int i = decay; i >= 1; i--) p.shape.push_back(energy * i / (decay + 1));
    pulses.push_back(p);
  endfunction

  // Planned sample on edge n, in counts above the pedestal
  function void plan_sample(longint n, int value, bit bad = 0);
    planned_sum[n] = pedestal + value;
    planned_bad[n] = bad;
  endfunction

  // Nothing is in flight from the edge that takes a sample to the end of tick k + 1
  function bit in_flight();
    return held_valid || written.size() != 0 || vif.cal_valid === 1'b1 ||
        (!env.in_reset && env.tick <= last_capture + 1);
  endfunction

  // Keep cal_valid_i low until no sample is in flight, because a reset asserted while one is
  // may lose it. The caller releases the hold.
  task quiesce();
    hold = 1;
    while (running && in_flight()) @(env.tick_ev);
  endtask

  // Distinct samples on the edges around the one that a reset released after the given number of
  // ticks sees first, so the moving sum tells which of them were taken
  function void mark_release(int ticks);
    longint first = edge_after(longint'($time) + longint'(ticks) * Period);
    hold = 0;
    for (longint n = first - 2; n <= first + 6; n++)
      if (n >= edges + 2) plan_sample(n, 40 * int'(n - first + 3));
  endfunction

  // cal_rst_ni alone for the given number of ticks, changed at the loop's reset points
  task cal_reset(int ticks, bit with_traffic);
    quiesce();
    @(env.reset_point);
    vif.cal_rst_n = 0;
    both_high = 0;
    if (with_traffic) cover_event(CalEventCalReset);
    mark_release(ticks);
    repeat (ticks) @(env.reset_point);
    vif.cal_rst_n = 1;
  endtask

  // rst_ni is asserted: the trigger side forgets its samples, and those in flight are lost
  function void trigger_reset();
    lost_at_reset += longint'(held_valid) + longint'(written.size());
    trigger_resets++;
    observed.delete();
    both_high = 0;
    held_valid = 0;
    written.delete();
    capture_of.delete();
    history_tick.delete();
    history_sum.delete();
    last_good = 0;
    last_capture = -10;
    samples = 0;
    bad_samples = 0;
  endfunction

  // Source select of each CAL bit that formed a request, from the menu word of its read tick
  function void cover_message(bit [63:0] head, bit [63:0] accept_tick);
    bit [7:0] cond = head[63:56];
    bit [31:0] menu = vt_model_active_word_at('h003, longint'(accept_tick) - 29);
    for (int which = 0; which < 2; which++)
      if (cond[CondCalLo+which] && menu[CondCalLo+which]) begin
        cov_source = int'(menu[12+2*which+:2]);
        cg_cal_source.sample();
      end
  endfunction

  // Moving sum of aligned tick a from the history, with the link taken as up
  function int moving_sum(longint a, int length);
    int sum = 0;
    int taken = 0;
    for (int i = history_tick.size() - 1; i >= 0 && taken < length; i--)
      if (history_tick[i] <= a) begin
        sum += history_sum[i];
        taken++;
      end
    return sum > 65535 ? 65535 : sum;
  endfunction

  // A record whose energy is first reached on the last aligned tick of its peak span
  function void cover_record(item_t record);
    longint a = longint'(record[63:0]) - 40;
    int energy = int'(record[7*64+36+:16]);
    int span = env.active.peak_span();
    int length = env.active.sum_length();
    bit on_last = 0;
    int earlier = 0;
    if (span == 0) return;
    foreach (history_tick[i]) if (history_tick[i] == a + span) on_last = 1;
    if (!on_last || moving_sum(a + span, length) != energy) return;
    for (longint t = a; t < a + span; t++) begin
      int m = moving_sum(t, length);
      if (m > earlier) earlier = m;
    end
    if (earlier < energy) begin
      peaks_last++;
      cover_event(CalEventPeakLast);
    end
  endfunction
endclass

// Calorimeter tests
class vt_cal_test extends vt_base_test;
  int unsigned bad_seen;
  int unsigned losses_seen;

  // outcomes of the samples read on their aligned tick
  int met_late;
  int met_on_time;
  int near_late;
  int near_on_time;
  int lossy_kept;
  int lossy_lost;
  int reads_skipped;
  int reads_aside;

  // setup tick of the latest first access after a cal_rst_ni
  longint first_setup = -10;

  // image of the flight test, committed again after each rst_ni
  vt_image flight_image;

  function new(vt_env env, string name);
    super.new(env, name);
  endfunction

  // Plain image for calorimeter probes: engine 0 for every word, stretched tracker and external lines
  function vt_image cal_image(bit [7:0] request_mask, int window = 64);
    vt_image img = plain_image(window, request_mask);
    img.set_class(0, 511, 1, 511);
    img.set_class(3, 127, 1, 511);
    img.set_busy_enables(0);
    img.set_sum_thresholds(1000, 8000);
    img.set_sum(1, 0, 16, 1023, 0);
    img.set_cal_sources(1, 1);
    return img;
  endfunction

  // Start a steady pedestal stream and let the link come up and the history fill
  task start_stream(int mhz);
    env.cal.set_mhz(mhz);
    env.cal.noise = 0;
    env.cal.stream = 1;
    env.cal.start();
    env.wait_ticks(6 * env.cal.period / Period + 20);
  endtask

  // Ticks that cover n samples
  function int sample_ticks(int n);
    return n * env.cal.period / Period + 4;
  endfunction

  // Plan a pulse from `lead` edges ahead; returns its first edge. The value of the next edge is
  // already on the bus, so a pulse starts two edges ahead at the earliest.
  function longint plan_pulse(int lead, int values[$], bit bad[$]);
    longint n = env.cal.edges + (lead < 2 ? 2 : lead);
    foreach (values[i]) env.cal.plan_sample(n + i, values[i], bad.size() > i ? bad[i] : 1'b0);
    return n;
  endfunction

  // Pulse sample whose moving sum first reaches the threshold, with a history full of pedestal
  // before it and a bad sample entered as the last good one; -1 when none does
  function int rise_index(int values[$], bit bad[$], int length, int threshold);
    int history[$];
    int good = env.cal.pedestal;
    repeat (4) history.push_back(env.cal.pedestal);
    if (threshold == 0) return -1;
    foreach (values[i]) begin
      int sum = 0;
      if (!(bad.size() > i && bad[i])) good = env.cal.pedestal + values[i];
      history.push_back(good);
      for (int k = 0; k < length; k++) sum += history[history.size()-1-k];
      if (sum > 65535) sum = 65535;
      if (sum >= threshold) return i;
    end
    return -1;
  endfunction

  // Pulse rising over `rise` samples to `peak` and decaying over three
  function void shape(int peak, int rise, ref int values[$]);
    values.delete();
    for (int i = 1; i <= rise; i++) values.push_back(peak * i / (rise + 1));
    values.push_back(peak);
    for (int i = 3; i >= 1; i--) values.push_back(peak * i / 4);
  endfunction

  // Read CAL_STATUS and CAL_ERRORS; the model checks both, the test keeps the counts
  task read_cal(output bit [31:0] status, output bit [31:0] errors);
    env.rd(CalStatusAddr, status);
    env.rd(CalErrorsAddr, errors);
    if (errors[31:16] > losses_seen) env.cal.cover_event(CalEventLoss);
    bad_seen = errors[15:0];
    losses_seen = errors[31:16];
  endtask

  task read_cal_quiet();
    bit [31:0] status, errors;
    read_cal(status, errors);
  endtask

  // Commit an image and wait for its switch
  task commit(vt_image img);
    env.configure(img);
  endtask

  task run();
    bit [31:0] v;
    env.note($sformatf("%s: calorimeter test", name));
    env.reg_rd("IRQ_STATUS", v);
    read_cal_quiet();
    case (name)
      "cal_latency": latency();
      "cal_sweep": sweep();
      "cal_parity": parity();
      "cal_link": link();
      "cal_reset": resets();
      "cal_commit": commits();
      "cal_upset": upsets();
      "cal_monitor": monitor();
      "cal_random": random_traffic();
      "cal_window": window();
      "cal_flight": flight();
      default: env.err($sformatf("no calorimeter test %s", name));
    endcase
    env.note($sformatf("%0d samples captured, %0d bad, %0d records with the peak on the last tick of the span",
                       env.cal.samples, env.cal.bad_samples, env.cal.peaks_last));
  endtask

  // Latency through each source select
  task latency();
    int rates[3] = '{10, 50, 125};
    int probes = arg("+PROBES", 2);
    env.strict_accepts = 1;
    foreach (rates[r]) begin
      start_stream(rates[r]);
      for (int source = 0; source < 4; source++)
        for (int which = 0; which < 2; which++) begin
          vt_image img = cal_image(8'(1 << (CondCalLo + which)));
          int delay = rates[r] == 10 ? env.rng.below(8) : env.rng.below(16);
          for (int w = 0; w < 256; w++)
            img.set_entry(w, (w[CondTkr] && w[CondCalLo+which]) ? 16'h0001 : 16'h0000);
          img.set_cal_sources(source, source);
          img.set_sum(env.rng.range(1, 4), delay, 16, 1023, env.rng.below(64));
          commit(img);
          env.note($sformatf("%0d MHz, %s source %0d, K %0d, d %0d", rates[r], which ? "CAL_HI" : "CAL_LO", source,
                             img.sum_length(), img.sum_delay()));
          for (int p = 0; p < probes; p++) latency_probe(img, source, which);
        end
    end

    // TKR and CAL_LO both in the mask: the sum's request is lost in the window of the track's
    env.note("TKR and CAL_LO in the request mask");
    start_stream(125);
    begin
      vt_image img = cal_image(8'h05, 200);
      bit [31:0] lost;
      commit(img);
      strobe_and_check();
      for (int p = 0; p < 3; p++) begin
        int values[$];
        bit bad[$];
        longint at = env.tick + 10;
        longint first;
        longint aligned;
        int index;
        void'(env.probe_tower(env.rng.below(Towers), at));
        shape(3000, 1, values);
        first = env.cal.edge_after(env.cal.clock_time(env.edge_of(at)) + 20_000);
        first = plan_pulse(int'(first - env.cal.edges), values, bad);
        index = rise_index(values, bad, 1, 1000);
        aligned = env.cal.capture_tick(first + index);
        if (aligned + 40 - (at + 40) >= 200) env.err("sum request outside the window of the track's");
        env.wait_ticks(600);
      end
      strobe_and_check();
      lost = env.snap_last[env.c("SNAP_LOST_WINDOW") / 4];
      if (lost != 3) env.err($sformatf("%0d requests lost by window, 3 sum requests expected", lost));
    end
    env.drain();
  endtask

  // One particle: a track, then its sum after the digitizer latency; the request forms on the sum
  task latency_probe(vt_image img, int source, int which);
    int values[$];
    bit bad[$];
    longint at = env.tick + 10;
    longint first;
    longint aligned;
    int index;
    int length = img.sum_length();
    env.proton(env.rng.below(Towers), at);
    shape(env.rng.range(9000, 15000), env.rng.range(0, 2), values);
    first = env.cal.edge_after(env.cal.clock_time(env.edge_of(at)) + 20_000);
    first = plan_pulse(int'(first - env.cal.edges), values, bad);
    index = rise_index(values, bad, length, img.sum_threshold(which));
    if (index < 0) env.err("latency probe pulse stays below the threshold");
    aligned = env.cal.capture_tick(first + index) + img.sum_delay();
    case (source)
      0: void'(env.probe_ext(which, at + 20));
      1, 2: env.exp_acc[aligned + 40] = 1;
      default: begin
        // line stretched over the sum's rise, which forms the request
        env.pulse_at(ChanExt + which, aligned - 60 > env.tick + 4 ? aligned - 60 : env.tick + 4, 2);
        env.exp_acc[aligned + 40] = 1;
      end
    endcase
    env.wait_tick(aligned + 40 + img.window() + img.sum_stretch() + 20);
    env.wait_ticks(sample_ticks(8));
  endtask

  // Sweeps of every field of the sum words, and peaks at every offset of the span
  task sweep();
    int spans[3] = '{0, 7, 63};
    start_stream(125);

    // Peak span: a request on PERIODIC at every offset before the peak
    foreach (spans[s])
      for (int length = 1; length <= 4; length += (spans[s] == 63 ? 3 : 1)) begin
        vt_image img = cal_image(8'(1 << CondPeriodic), 64);
        int delay = env.rng.below(16);
        img.set_sum(length, delay, 16, 1023, spans[s]);
        commit(img);
        env.note($sformatf("span %0d, K %0d, d %0d", spans[s], length, delay));
        for (int offset = 0; offset <= spans[s] + 4; offset += (length == 1 ? 1 : 5)) peak_probe(img, offset);
      end

    // Thresholds, stretch and timeout: requests through the sum primitives, judged by the model
    env.note("thresholds, stretch and timeout");
    for (int round = 0; round < 12; round++) begin
      vt_image img = cal_image(8'h0C, 64);
      int low = round % 4 == 0 ? 0 : env.rng.range(20, 5000);
      int high = round % 4 == 1 ? 0 : (round % 4 == 2 ? 65535 : env.rng.range(low, 20000));
      int stretch = round % 3 == 0 ? 0 : (round % 3 == 1 ? 1 : 127);
      int timeout = round % 4 == 0 ? 0 : (round % 4 == 1 ? 5 : env.rng.range(10, 1023));
      img.set_sum_thresholds(low, high);
      img.set_sum(env.rng.range(1, 4), env.rng.below(16), stretch, timeout, env.rng.below(64));
      img.set_cal_sources(env.rng.range(1, 2), env.rng.range(1, 2));
      if (round % 2 == 1) start_stream(round % 4 == 1 ? 10 : 50);
      commit(img);
      env.note($sformatf("T_lo %0d, T_hi %0d, S %0d, W %0d, K %0d, d %0d", low, high, stretch, timeout,
                         img.sum_length(), img.sum_delay()));
      repeat (6) begin
        int values[$];
        bit bad[$];
        shape(env.rng.range(100, 40000), env.rng.range(0, 2), values);
        void'(plan_pulse(4, values, bad));
        env.wait_ticks(sample_ticks(values.size() + 6) + 200);
      end
      read_cal_quiet();
    end
    env.note($sformatf("%0d records with the peak on the last tick of the span", env.cal.peaks_last));
    env.drain();
  endtask

  // Request on PERIODIC `offset` aligned ticks before the peak of a single-sample pulse
  task peak_probe(vt_image img, int offset);
    int values[$];
    bit bad[$];
    int lead = (img.peak_span() + 40) * Period / env.cal.period + 4;
    longint first;
    longint peak;
    values.push_back(env.rng.range(2000, 9000));
    if (env.rng.chance(0.5)) values.push_back(values[0] / 2);
    first = plan_pulse(lead, values, bad);
    peak = env.cal.capture_tick(first) + img.sum_delay();
    env.pulse_at(ChanExt + 2, peak - offset, 2);
    env.wait_tick(peak + 40 + 80);
  endtask

  // Bad samples on the first, middle and last sample of a pulse and on the one that crosses
  task parity();
    int rates[2] = '{50, 125};
    int bad_sent = 0;
    bit [31:0] status, errors;
    env.strict_accepts = 1;
    env.reg_wr("IRQ_ENABLE", 1 << IrqCalBit);
    foreach (rates[r]) begin
      start_stream(rates[r]);
      for (int length = 1; length <= 3; length++) begin
        vt_image img = cal_image(8'(1 << CondCalLo));
        img.set_sum(length, env.rng.below(16), 16, 1023, 7);
        img.set_sum_thresholds(2000 * length, 0);
        commit(img);
        for (int where = 0; where < 4; where++) begin
          int values[$];
          bit bad[$];
          int index;
          longint first;
          int bad_index;
          shape(env.rng.range(3000, 6000), 2, values);
          foreach (values[i]) bad.push_back(0);
          case (where)
            0: bad_index = 0;
            1: bad_index = values.size() / 2;
            2: bad_index = values.size() - 1;
            default: bad_index = rise_index(values, bad, length, img.sum_threshold(0));
          endcase
          if (bad_index < 0) bad_index = 0;
          bad[bad_index] = 1;
          index = rise_index(values, bad, length, img.sum_threshold(0));
          first = plan_pulse(4, values, bad);
          bad_sent++;
          if (index >= 0) env.exp_acc[env.cal.capture_tick(first + index) + img.sum_delay() + 40] = 1;
          env.note($sformatf("%0d MHz, K %0d, bad sample %0d of %0d, request on sample %0d", rates[r], length,
                             bad_index, values.size(), index));
          env.wait_ticks(sample_ticks(values.size() + 6) + 120);
          read_cal(status, errors);
          irq_clear();
        end
      end
    end
    if (bad_seen != bad_sent) env.err($sformatf("CAL_ERRORS counts %0d bad samples, %0d sent", bad_seen, bad_sent));
    env.drain();
  endtask

  // Link loss by a stopped clock and by cal_valid_i held low, with the interrupt
  task link();
    bit [31:0] status, errors;
    int timeouts[3] = '{40, 100, 1023};
    env.reg_wr("IRQ_ENABLE", 1 << IrqCalBit);
    start_stream(50);
    foreach (timeouts[i]) begin
      vt_image img = cal_image(8'h0C);
      img.set_sum(2, env.rng.below(16), 30, timeouts[i], 5);
      img.set_sum_thresholds(20, 5000);
      commit(img);
      irq_clear();
      read_cal(status, errors);
      if (!status[0]) env.err("link down with samples arriving");

      env.note($sformatf("W %0d: clock stopped", timeouts[i]));
      env.cal.stop();
      env.wait_ticks(timeouts[i] + 60);
      read_cal(status, errors);
      if (status[0]) env.err("link up with the clock stopped");
      irq_clear();
      env.cal.start();
      env.wait_ticks(sample_ticks(6));
      read_cal(status, errors);

      env.note($sformatf("W %0d: cal_valid_i low", timeouts[i]));
      env.cal.stream = 0;
      env.wait_ticks(timeouts[i] + 60);
      read_cal(status, errors);
      irq_clear();
      env.cal.stream = 1;
      env.wait_ticks(sample_ticks(6));
      read_cal(status, errors);
      irq_clear();
    end

    // W of 0 drops the link between samples
    begin
      vt_image img = cal_image(8'h0C);
      img.set_sum(1, 0, 30, 0, 5);
      commit(img);
      env.note("W 0");
      env.wait_ticks(sample_ticks(10));
      read_cal(status, errors);
      irq_clear();
    end
    if (losses_seen == 0) env.err("no link loss counted");
    env.drain();
  endtask

  // Each reset alone in mid-traffic
  task resets();
    vt_image img = cal_image(8'h0D, 120);
    int trigger_length;
    env.cal.traffic = 1;
    start_stream(50);
    img.set_sum(2, 3, 40, 200, 10);
    img.set_sum_thresholds(800, 6000);
    img.set_class(0, 60, 1, 511);
    img.set_cal_sources(2, 3);
    commit(img);
    env.reg_wr("IRQ_ENABLE", 1 << IrqCalBit);
    for (int round = 0; round < 3; round++) begin
      // a short reset, one past the timeout and one shorter than a clock period
      int length = round == 0 ? env.rng.range(1, 40) : (round == 1 ? img.sum_timeout() + 100 : env.rng.range(1, 3));
      fork
        env.traffic(300.0, env.tick + 3000);
      join_none
      env.wait_ticks(env.rng.range(500, 1500));
      env.note($sformatf("cal_rst_ni alone for %0d ticks", length));
      env.cal.cal_reset(length, 1);
      watch_status(12 * env.cal.period / Period);
      env.wait_ticks(400);
      read_cal_quiet();
      wait fork;
      env.wait_ticks(300);
      read_cal_quiet();
      irq_clear();
    end

    // rst_ni alone, with samples kept out of flight when it is asserted. Its length is drawn
    // before the traffic thread starts, which draws on the same ticks.
    trigger_length = 3 * env.cal.period / Period + env.rng.range(1, 6);
    fork
      env.traffic(300.0, env.tick + 4000);
    join_none
    env.wait_ticks(env.rng.range(1000, 2500));
    trigger_reset(trigger_length);
    wait fork;
    env.lines.clear();
    env.wait_ticks(300);
    read_cal_quiet();
    commit(img);
    env.reg_wr("IRQ_ENABLE", 1 << IrqCalBit);

    // a reset shorter than one calorimeter clock period
    trigger_length = env.rng.range(1, 6);
    fork
      env.traffic(300.0, env.tick + 3000);
    join_none
    env.wait_ticks(env.rng.range(1000, 2500));
    trigger_reset(trigger_length);
    wait fork;
    env.lines.clear();
    env.wait_ticks(300);
    commit(img);
    fork
      env.traffic(300.0, env.tick + 3000);
    join
    read_cal_quiet();
    env.drain();
  endtask

  // rst_ni alone, with samples kept out of flight when it is asserted
  task trigger_reset(int ticks);
    env.note($sformatf("rst_ni alone for %0d ticks", ticks));
    env.cal.quiesce();
    env.cal.cover_event(CalEventTriggerReset);
    fork
      env.reset(ticks);
      env.cal.mark_release(ticks);
    join
    first_access();
    watch_status(12 * env.cal.period / Period);
  endtask

  // Read CAL_STATUS on every few ticks, for the samples around a reset
  task watch_status(int ticks);
    longint stop = env.tick + ticks;
    bit [31:0] v;
    while (env.tick < stop) env.rd(CalStatusAddr, v);
  endtask

  // APB access on the first tick after rst_ni ends
  task first_access();
    vt_apb_txn t = env.post(0, CalStatusAddr, 0);
    while (!t.done) @(env.tick_ev);
    if (t.tick != 1) env.err($sformatf("first access landed on tick %0d", t.tick));
  endtask

  // Read CAL_STATUS on the aligned tick of every sample handed to the model with observe set. A sample
  // whose capture is open is read with its setup on k + d + 10, where the sum shows it only if it was
  // captured on k (or not lost), so the model keeps the one outcome that the read shows. Other samples
  // are read on k + d + 9 and k + d + 10 in turn. The tests run K = 2, so a repeated sample changes the
  // sum too. A read that would hold the bus in the setup of the first access after a cal_rst_ni steps
  // aside, and an open sample's read then follows that access.
  task observe_reads();
    int turn = 0;
    forever begin
      cal_handed_t h;
      longint setup;
      int serial;
      vt_apb_txn t;
      bit open;
      bit aside;
      longint land;
      while (env.cal.observed.size() == 0) @(env.tick_ev);
      h = env.cal.observed.pop_front();
      serial = env.cal.trigger_resets;
      open = h.window || h.lossy;
      setup = h.tick + env.active.sum_delay() + 10 - (open ? 0 : turn % 2);
      if (!open) turn++;
      while ((env.in_reset || env.tick < setup - 1) && serial == env.cal.trigger_resets) @(env.tick_ev);
      if (serial != env.cal.trigger_resets) continue;

      // Decide on the read's own post tick, which always comes after the first access was planned
      aside = setup >= first_setup - 1 && setup <= first_setup + 1;
      if (aside && !open) begin
        reads_skipped++;
        continue;
      end
      land = aside ? first_setup + 3 : setup + 1;
      while (env.tick < land - 2 && serial == env.cal.trigger_resets) @(env.tick_ev);
      if (serial != env.cal.trigger_resets) continue;
      if (env.tick != land - 2 || (env.apb_state != 0 && !aside) || env.apb_q.size() != 0) begin
        reads_skipped++;
        if (open) env.err($sformatf("no read on tick %0d for the sample captured on %0d", land - 1, h.tick));
        continue;
      end
      t = env.post(0, CalStatusAddr, 0);
      while (!t.done) @(env.tick_ev);
      if (t.aborted) continue;
      if (t.tick != land) env.err($sformatf("timed read landed on tick %0d, not %0d", t.tick, land));
      if (!open) continue;
      if (aside) reads_aside++;

      // Tell the outcome from the moving sum of K = 2, which the model has checked
      if (int'(t.rdata[31:16]) == h.sum + h.previous) begin
        if (h.met) met_on_time++;
        else if (h.window) near_on_time++;
        if (h.lossy) lossy_kept++;
      end else if (int'(t.rdata[31:16]) == h.previous + h.before_previous) begin
        if (h.met) met_late++;
        else if (h.window) near_late++;
        if (h.lossy) lossy_lost++;
      end
    end
  endtask

  // Calorimeter clock swept through every phase of clk_i, edges meeting exactly included, with a
  // sample on every edge and each one read on its aligned tick
  task window();
    vt_image img = cal_image(8'(1 << CondPeriodic));
    longint late0 = vt_model_cal_late();
    longint window0;
    longint met0;
    int open;
    $printtimescale;
    start_stream(50);
    img.set_sum_thresholds(0, 0);
    img.set_sum(2, env.rng.below(5), 16, 1023, 0);
    commit(img);
    env.note($sformatf("K 2, d %0d, W 1023", img.sum_delay()));

    // Rounds of a base period and a phase step. A step that divides the clk_i period meets a
    // clk_i edge once a turn, and the step of 1 starts just ahead of the capture window.
    env.cal.add_round(4 * Period, 8, 2 * Period / 8);
    env.cal.add_round(4 * Period, -13, 2 * Period / 13);
    env.cal.add_round(10 * Period, 1, 200, Period - 150);
    env.cal.add_round(10 * Period, 40, 3 * Period / 40);
    env.cal.add_round(4 * Period, 5, Period / 5);
    env.cal.add_round(8 * Period, -26, 2 * Period / 26);
    env.cal.pedestal = 15000;
    env.cal.noise = 10000;
    env.cal.distinct = 1;
    env.cal.sweeping = 1;
    env.cal.replan();
    env.wait_ticks(sample_ticks(4));
    window0 = env.cal.window_samples;
    met0 = env.cal.met_samples;
    env.cal.observe = 1;
    fork
      observe_reads();
    join_none
    while (env.cal.sweep_left != 0 || env.cal.sweep_base.size() != 0) begin
      env.wait_ticks(500);
      env.note($sformatf("%0d samples in the capture window, %0d meeting a clk_i edge", env.cal.window_samples - window0,
                         env.cal.met_samples - met0));
    end
    env.cal.observe = 0;
    while (env.cal.observed.size() != 0) @(env.tick_ev);
    env.wait_ticks(40);
    disable fork;

    // Every open capture must have been told, and the model must agree with the reads
    open = vt_model_cal_branches();
    if (open != 1) env.err($sformatf("%0d outcomes of open captures left at the end", open));
    if (vt_model_cal_late() - late0 != longint'(met_late + near_late))
      env.err($sformatf("model took %0d samples late, the reads show %0d", vt_model_cal_late() - late0,
                        met_late + near_late));
    if (met_late + met_on_time < 3) env.err($sformatf("only %0d edges met a clk_i edge", met_late + met_on_time));
    if (env.cal.clock_slips != 0) env.err($sformatf("clk_i rose off its planned time %0d times", env.cal.clock_slips));
    env.note($sformatf("capture window: %0d samples, %0d captured late; meeting a clk_i edge: %0d, %0d late; in the window before an edge: %0d, %0d late; %0d reads skipped",
                       met_late + met_on_time + near_late + near_on_time, met_late + near_late, met_late + met_on_time,
                       met_late, near_late + near_on_time, near_late, reads_skipped));
    env.drain();
  endtask

  // Each reset alone in mid-traffic, asserted while a sample is in flight at each point of its span
  // (input register, queue, capture tick, the tick after) and on the tick after the span, with the
  // samples around it read on their aligned ticks
  task flight();
    vt_image img = cal_image(8'h0D, 120);
    longint lost0 = vt_model_cal_lost();
    int lengths[3];
    int delay;
    flight_image = img;
    env.cal.traffic = 1;
    start_stream(50);
    img.set_sum(2, env.rng.below(16), 40, 200, 10);
    img.set_sum_thresholds(800, 6000);
    img.set_class(0, 60, 1, 511);
    img.set_cal_sources(2, 3);
    commit(img);
    delay = img.sum_delay();
    env.reg_wr("IRQ_ENABLE", 1 << IrqCalBit);
    fork
      observe_reads();
    join_none

    // Lengths that keep the first access after a cal_rst_ni apart from the reads of its samples
    lengths = '{env.rng.range(1, 3), env.rng.range(26, 40), img.sum_timeout() + 100};
    for (int rate = 0; rate < 2; rate++) begin
      start_stream(rate == 0 ? 50 : 125);
      for (int position = 0; position < 5; position++)
        flight_round(0, position, lengths[(position + rate) % 3], 1500);
    end

    start_stream(50);
    for (int position = 0; position < 5; position++) flight_round(1, position, env.rng.range(1, 6), 2000);

    // A cal_rst_ni of d + 9 + j ticks, where the sample in flight is captured on r + j, puts the
    // setup of its read on the setup of the first access, so the read steps aside and lands behind it
    start_stream(50);
    for (int position = 1; position <= 3; position++) flight_round(0, position, delay + 11 - position, 1500);
    env.wait_ticks(40);
    disable fork;

    if (vt_model_cal_branches() != 1)
      env.err($sformatf("%0d outcomes of open captures left at the end", vt_model_cal_branches()));
    if (vt_model_cal_lost() - lost0 != longint'(lossy_lost))
      env.err($sformatf("model lost %0d samples at cal_rst_ni, the reads show %0d", vt_model_cal_lost() - lost0, lossy_lost));
    if (vt_model_cal_unresolved() != 0)
      env.err($sformatf("%0d open captures met rst_ni before a read told them", vt_model_cal_unresolved()));
    if (reads_aside == 0) env.err("no read of a sample in flight stepped aside for the first access after cal_rst_ni");
    env.note($sformatf("in flight at cal_rst_ni: %0d read kept and %0d lost, %0d of those reads behind the first access; %0d samples lost from the input register or queue; %0d reads skipped",
                       lossy_kept, lossy_lost, reads_aside, env.cal.lost_at_reset, reads_skipped));
    env.drain();
  endtask

  // One reset of the flight test under traffic. Every draw of the round is made before the
  // traffic thread starts, so the order of the two threads cannot change them.
  task flight_round(bit trigger, int position, int length, int traffic_ticks);
    longint n = plan_flight();
    fork
      env.traffic(300.0, env.tick + traffic_ticks);
      flight_reset(trigger, position, length, n);
    join
    if (trigger) env.lines.clear();
    env.wait_ticks(300);
    read_cal_quiet();
    if (trigger) begin
      commit(flight_image);
      env.reg_wr("IRQ_ENABLE", 1 << IrqCalBit);
    end else irq_clear();
  endtask

  // Distinct samples on the edges around planned edge n, returned
  function longint plan_flight();
    longint n = env.cal.edges + 8;
    for (longint i = n - 4; i <= n + 3; i++) env.cal.plan_sample(i, 1000 + 37 * int'(i - n + 4) + env.rng.below(30));
    return n;
  endfunction

  // Tick of the clk_i cycle that holds a time
  function longint tick_at(longint t);
    return (t - Period / 2) / Period + 1 - env.tick0_edge;
  endfunction

  // Assert one reset on a tick chosen against the span of the sample on planned edge n. Distinct
  // samples around it let the reads tell which were taken.
  task flight_reset(bit trigger, int position, int length, longint n);
    longint taken = tick_at(env.cal.edge_time(n));
    longint written = tick_at(env.cal.edge_time(n + 1));
    longint k = written + 1;
    longint r;
    string where[5] = '{"in the input register", "in the queue", "on its capture tick", "on the tick after", "after its span"};
    case (position)
      0: r = taken;
      1: r = written;
      default: r = k + position - 2;
    endcase
    env.note($sformatf("%s alone for %0d ticks on tick %0d, sample of edge %0d %s", trigger ? "rst_ni" : "cal_rst_ni",
                       length, r, n, where[position]));
    env.cal.observe = 1;
    if (trigger) begin
      env.wait_tick(r);
      env.cal.cover_event(CalEventTriggerReset);
      fork
        env.reset(length);
        env.cal.mark_release(length);
      join
      first_access();
    end else begin
      vt_apb_txn t;
      longint released;
      env.cal.lossy_from = r - 1;
      env.cal.lossy_to = r;

      // Plan the first access ahead of the reads that it must keep off the bus
      first_setup = r + length + 1;
      env.wait_tick(r);
      @(env.reset_point);
      vif_cal_reset(0);
      env.cal.cal_reset_asserted();
      env.cal.cover_event(CalEventCalReset);
      env.cal.mark_release(length);
      env.cal.lossy_from = -10;
      env.cal.lossy_to = -10;
      repeat (length) @(env.tick_ev);

      // a read whose setup falls in the first cycle after the release
      t = env.post(0, CalErrorsAddr, 0);
      @(env.reset_point);
      vif_cal_reset(1);
      released = env.tick;
      while (!t.done) @(env.tick_ev);
      if (t.tick != released + 2)
        env.err($sformatf("first access after cal_rst_ni landed on tick %0d, the reset ended on %0d", t.tick, released));
    end
    env.wait_ticks(12 * env.cal.period / Period);
    env.cal.observe = 0;
  endtask

  function void vif_cal_reset(bit level);
    env.vif.cal_rst_n = level;
  endfunction

  // Commits that change every field of the sum words and the sources with pulses running
  task commits();
    int rounds = arg("+ROUNDS", 8);
    env.cal.traffic = 1;
    start_stream(125);
    for (int round = 0; round < rounds; round++) begin
      vt_image img = cal_image(8'h0D, env.rng.range(64, 120));
      longint w, d;
      img.randomize_cal(env.rng);
      img.set_class(0, env.rng.range(30, 200), 1, 511);
      prepare(img);
      quiet(env.active.window() + 60);
      w = env.tick + 60;
      d = w + 1;
      fork
        commit_at(img, w);
      join_none
      env.wait_tick(w - 50);
      repeat (4) begin
        int values[$];
        bit bad[$];
        shape(env.rng.range(500, 30000), env.rng.range(0, 2), values);
        void'(plan_pulse(env.rng.range(1, 12), values, bad));
        if (env.rng.chance(0.5)) env.proton(env.rng.below(Towers), env.tick + env.rng.range(5, 20));
        env.wait_ticks(env.rng.range(8, 30));
      end
      wait fork;
      settle();
      env.note($sformatf("commit %0d: T %0d/%0d, K %0d, d %0d, S %0d, W %0d, X %0d, sources %0d/%0d", round,
                         img.sum_threshold(0), img.sum_threshold(1), img.sum_length(), img.sum_delay(),
                         img.sum_stretch(), img.sum_timeout(), img.peak_span(), img.cal_source(0), img.cal_source(1)));
      fork
        env.traffic(200.0, env.tick + 1500);
      join
      read_cal_quiet();
    end
    env.drain();
  endtask

  // Copy-mask injections into both sum words of every image
  task upsets();
    int words[2] = '{'h014, 'h015};
    int masks[8] = '{1, 2, 4, 3, 5, 6, 0, 7};
    bit [31:0] stored[2] = '{32'hFFFF_FFFF, 32'hFFFF_7FF3};
    int upsets = 0;
    bit [31:0] v;
    start_stream(50);
    commit(cal_image(8'(1 << CondPeriodic)));
    env.reg_wr("IRQ_ENABLE", 1 << 10);
    for (int image = 0; image < 3; image++)
      foreach (words[i])
        foreach (masks[m]) begin
          bit [31:0] flip = (32'(env.rng.next()) | 32'h1) & stored[i];
          longint access;
          bit slverr;
          bit one_copy = masks[m] == 1 || masks[m] == 2 || masks[m] == 4;
          bit partial = masks[m] != 0 && masks[m] != 7;
          env.reg_wr("INJ_DATA", flip);
          env.reg_wr("INJ_CHECK", 0);
          env.wr(env.c("INJ_CTRL"), env.put("INJ_CTRL_ADDR", words[i]) | env.put("INJ_CTRL_IMAGE", image) |
                 env.put("INJ_CTRL_COPIES", masks[m]) | env.put("INJ_CTRL_START", 1), slverr);
          access = env.tick;
          if (slverr) env.err($sformatf("injection into image %0d word 0x%03h got pslverr", image, words[i]));
          env.injecting = 1;
          do begin
            env.reg_rd("CFG_UPSET_FLAGS", v);
            if (v[31:29] != 0 && !partial) env.err($sformatf("CFG_UPSET_FLAGS %h after a full injection", v));
            env.reg_rd("INJ_CTRL", v);
            if (env.tick > access + 40) begin
              env.err("injection still running");
              break;
            end
          end while ((v & env.c("INJ_CTRL_START")) != 0);
          env.injecting = 0;
          if (partial) upsets++;
          if (!one_copy) begin
            vt_image target = image == 0 ? env.staged : (image == 1 ? env.active : env.lastgood);
            target.word[words[i]] ^= flip;
          end
          env.wait_ticks(8);
          env.reg_rd("CFG_UPSETS", v);
          if (v[15:0] != upsets) env.err($sformatf("CFG_UPSETS %0d after %0d copy disagreements", v[15:0], upsets));
          env.rd(env.c("IMG_STAGING") + 2048 * image + 4 * words[i], v);
          irq_clear();
          env.note($sformatf("image %0d word 0x%03h copies %0d flip %h", image, words[i], masks[m], flip));
        end

    // Put the active words back through a commit
    commit(cal_image(8'(1 << CondPeriodic)));
    env.drain();
  endtask

  // The monitor's counts of the sum primitives' leading edges
  task monitor();
    vt_image img = cal_image(8'h0C, 64);
    int intervals = arg("+INTERVALS", 4);
    bit [31:0] count0, count1, low, high, other;
    start_stream(125);
    img.set_sum(1, env.rng.below(16), 4, 1023, 0);
    img.set_sum_thresholds(1000, 5000);
    commit(img);
    for (int i = 0; i < intervals; i++) begin
      int want_low = 0;
      int want_high = 0;
      repeat (env.rng.range(2, 8)) begin
        int values[$];
        bit bad[$];
        int peak = env.rng.range(500, 9000);
        shape(peak, env.rng.range(0, 2), values);
        void'(plan_pulse(4, values, bad));
        if (rise_index(values, bad, 1, 1000) >= 0) want_low++;
        if (rise_index(values, bad, 1, 5000) >= 0) want_high++;
        env.wait_ticks(sample_ticks(values.size() + 4) + 80);
      end
      env.wait_ticks(40);
      env.pps_at(env.tick + 4);
      env.wait_ticks(12);
      do begin
        env.reg_rd("SNAP_COUNT", count0);
        env.rd(env.c("MON_LAST") + 4 * MonCalLo, low);
        env.rd(env.c("MON_LAST") + 4 * MonCalHi, high);
        env.rd(env.c("MON_LAST") + 4 * (MonCalHi + 1), other);
        env.rd(env.c("MON_PREV") + 4 * MonCalLo, other);
        env.reg_rd("SNAP_COUNT", count1);
      end while (count0 != count1);
      env.note($sformatf("interval %0d: %0d low and %0d high edges", i, low, high));
      if (low != want_low || high != want_high)
        env.err($sformatf("monitor counts %0d low and %0d high edges, %0d and %0d sent", low, high, want_low, want_high));
    end

    // Strobe on the tick that a low edge reaches the monitor, then on the tick before it
    // The edge of aligned tick a counts in the interval of the first strobe on a + 10 or later,
    // so it lands in the closing interval first and in the next one second. The model checks
    // both reads.
    for (int offset = 0; offset >= -1; offset--) begin
      int values[$];
      bit bad[$];
      longint first;
      longint reach;
      shape(3000, 0, values);
      first = plan_pulse(4, values, bad);
      reach = env.cal.capture_tick(first + rise_index(values, bad, 1, 1000)) + img.sum_delay() + 10;
      env.pps_at(reach + offset - 3);
      env.wait_ticks(int'(reach - env.tick) + 40);
      do begin
        env.reg_rd("SNAP_COUNT", count0);
        env.rd(env.c("MON_LAST") + 4 * MonCalLo, low);
        env.rd(env.c("MON_PREV") + 4 * MonCalLo, other);
        env.reg_rd("SNAP_COUNT", count1);
      end while (count0 != count1);
      env.note($sformatf("strobe %0d tick from the edge: %0d and %0d low edges", offset, low, other));
    end
    env.drain();
  endtask

  // Random settings and traffic from every generator on a drifting clock
  task random_traffic();
    int commits = arg("+COMMITS", 4);
    env.cal.traffic = 1;
    env.cal.noise = 4;
    env.cal.bad_prob = 0.002;
    env.cal.set_drift();
    env.cal.stream = 1;
    env.cal.start();
    env.acc.ready_prob = 0.7;
    env.rec.ready_prob = 0.6;
    env.add_noise(2, 0.0005);
    env.reg_wr("IRQ_ENABLE", 1 << IrqCalBit);
    fork
      env.traffic(600.0, 64'h7FFF_FFFF_FFFF);
      forever begin
        env.busy_at(env.rng.below(BusyLines), env.tick + 5, env.rng.range(1, 60));
        env.wait_ticks(env.rng.range(300, 1500));
      end
    join_none
    for (int i = 0; i < commits; i++) begin
      vt_image img = new();
      img.randomize_legal(env.rng, 64, 300, 0.05, 0.0);
      img.randomize_cal(env.rng);
      commit(img);
      env.note($sformatf("commit %0d: clock period %0d, T %0d/%0d, K %0d, d %0d, S %0d, W %0d, X %0d, sources %0d/%0d", i,
                         env.cal.period, img.sum_threshold(0), img.sum_threshold(1), img.sum_length(), img.sum_delay(),
                         img.sum_stretch(), img.sum_timeout(), img.peak_span(), img.cal_source(0), img.cal_source(1)));
      env.wait_ticks(env.rng.range(3000, 6000));
      read_cal_quiet();
      irq_clear();
    end
    disable fork;
    env.note($sformatf("%0d samples, %0d bad, %0d Poisson events, %0d accepts", env.cal.samples, env.cal.bad_samples,
                       env.events, env.accepts));
    env.drain();
  endtask
endclass

function automatic vt_test make_cal_test(vt_env env, string name);
  vt_cal_test test = new(env, name);
  return test;
endfunction
