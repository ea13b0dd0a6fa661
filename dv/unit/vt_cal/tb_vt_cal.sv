// Calorimeter energy-sum unit testbench

module tb_vt_cal;
  import vt_pkg::*;

  localparam int unsigned NumPhases = 16;
  localparam int unsigned CalResetPhase = 5;
  localparam int unsigned ResetPhase = 9;
  localparam int unsigned FastPhase = 12;
  localparam longint MaxTicks = 1_000_000;
  localparam int unsigned MaxErrors = 10;

  // Aligned-tick stages seen at the ports
  localparam longint ModelLag = 9;
  localparam longint CheckLag = 3;
  localparam longint KeepTicks = 96;
  localparam longint EventLag = longint'(CalEventTick);
  localparam longint MonLag = longint'(CalMonTick);
  localparam longint StatusLag = longint'(CalStatusTick);
  localparam longint PrimLag = longint'(PrimOutTick);
  localparam longint AcceptLag = longint'(AcceptTick);
  localparam longint DelayReach = longint'(MaxDelay);
  localparam int unsigned ThresholdAddr = int'(ImgCalThreshold);

  // Clock periods in simulation time units: the trigger clock near 480 MHz, and calorimeter
  // clocks at 125, 111, 50 and 10 MHz plus one above the specification
  localparam longint ClkHalf = 1042;
  localparam longint ClkPeriod = 2 * ClkHalf;
  localparam longint EdgeGuard = 200;
  localparam longint CalPeriods[5] = '{8000, 9000, 20000, 100000, 1500};
  localparam int unsigned FastRate = 4;

  // Defined bits and reset values, kept apart from the package
  localparam logic [31:0] ThresholdBits = 32'hFFFF_FFFF;
  localparam logic [31:0] CtrlBits = 32'hFFFF_7FF3;
  localparam logic [31:0] ThresholdReset = 32'h0000_0000;
  localparam logic [31:0] CtrlReset = 32'h0100_1000;

  typedef enum int unsigned {
    OpIdle,
    OpRead,
    OpWrite,
    OpCommit,
    OpRestore
  } op_kind_e;

  typedef struct {
    op_kind_e    kind;
    img_sel_e    img;
    img_addr_t   addr;
    logic [31:0] data;
    copy_mask_t  copies;
  } bus_op_t;

  typedef struct packed {
    logic mark;
    logic parity;
    logic [15:0] sum;
  } capture_t;

  // Model result of one aligned tick
  typedef struct {
    logic bad;
    logic loss;
    logic up;
    int unsigned sum;
    logic [1:0] leading;
    logic [1:0] line;
    int unsigned bad_count;
    int unsigned loss_count;
  } result_t;

  typedef struct {
    cal_prim_t prim;
    logic [1:0] mon_edge;
    cal_sum_t accept_sum;
    logic [5:0] peak_span;
    logic link_up;
    cal_sum_t sum;
    logic [15:0] bad_count;
    logic [15:0] loss_count;
    logic event_flag;
  } observed_t;

  // Clocks and resets
  logic clk = 1'b0;
  logic cal_clk = 1'b0;
  logic rst_raw_n = 1'b1;
  logic rst_n;
  logic cal_rst_n = 1'b1;

  always #(ClkHalf) clk = ~clk;

  vt_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_raw_n),
      .rst_no(rst_n)
  );

  // Device under test
  cal_sum_t cal_sum = '0;
  logic cal_par = 1'b0;
  logic cal_valid = 1'b0;
  cfg_bus_t cfg = '0;
  code_t cfg_rdata;
  img_flags_t upset;
  cal_prim_t cal_prim;
  logic [NumCalPrims-1:0] mon_edge;
  cal_sum_t accept_sum;
  logic [CalSpanWidth-1:0] peak_span;
  logic link_up;
  cal_sum_t sum_out;
  logic [CalErrorWidth-1:0] bad_count;
  logic [CalErrorWidth-1:0] loss_count;
  logic event_flag;

  vt_cal dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .async_rst_ni(rst_raw_n),
      .cal_clk_i   (cal_clk),
      .cal_rst_ni  (cal_rst_n),
      .cal_sum_i   (cal_sum),
      .cal_par_i   (cal_par),
      .cal_valid_i (cal_valid),
      .cfg_i       (cfg),
      .cfg_rdata_o (cfg_rdata),
      .upset_o     (upset),
      .cal_prim_o  (cal_prim),
      .mon_edge_o  (mon_edge),
      .accept_sum_o(accept_sum),
      .peak_span_o (peak_span),
      .link_up_o   (link_up),
      .sum_o       (sum_out),
      .bad_count_o (bad_count),
      .loss_count_o(loss_count),
      .event_o     (event_flag)
  );

  // Seeded generator, the same sequence in every simulator
  longint unsigned rng_state;

  function automatic int unsigned rnd(int unsigned n);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return int'((rng_state >> 11) % longint'(n));
  endfunction

  function automatic int unsigned rnd_range(int unsigned lo, int unsigned hi);
    return lo + rnd(hi - lo + 1);
  endfunction

  // Count the trigger clock edges, so tick t follows edge t
  longint clk_edges = 0;

  always @(posedge clk) clk_edges++;

  // Calorimeter clock, with every rising edge kept clear of the trigger clock's
  longint cal_period = CalPeriods[0];
  longint next_cal_rise = 0;
  longint last_cal_rise = 0;
  longint cal_rises = 0;

  initial begin
    forever begin
      longint rise;
      longint phase;
      rise = last_cal_rise + cal_period;
      if (rise <= longint'($time)) rise = longint'($time) + cal_period / 2;
      phase = (rise - ClkHalf) % ClkPeriod;
      if (phase < EdgeGuard) rise += EdgeGuard - phase;
      else if (phase > ClkPeriod - EdgeGuard) rise += ClkPeriod - phase + EdgeGuard;
      next_cal_rise = rise;
      #(rise - longint'($time));
      cal_clk = 1'b1;
      last_cal_rise = rise;
      cal_rises++;
      #(cal_period / 2);
      cal_clk = 1'b0;
    end
  end

  // Reference images, written from the bus operations the testbench issues
  logic [31:0] image[NumImages][2];
  logic [31:0] threshold_at[longint];
  logic [31:0] ctrl_at[longint];

  function automatic logic [31:0] defined_bits(img_addr_t addr);
    if (addr == ImgCalThreshold) return ThresholdBits;
    if (addr == ImgCalCtrl) return CtrlBits;
    return '0;
  endfunction

  // Model state
  capture_t captures[longint];
  longint restart_ticks[$];
  result_t results[longint];
  observed_t observed[longint];
  longint base_tick = 0;
  longint latest_read;
  logic model_on = 1'b0;
  int unsigned gap;
  logic arrived;
  logic up_prev;
  int unsigned last_good;
  int unsigned history[4];
  logic [1:0] level_prev;
  int unsigned age[2];
  int unsigned model_bad_count;
  int unsigned model_loss_count;

  // Calorimeter side of the model
  int unsigned both_high_edges = 0;
  logic pending_taken = 1'b0;
  capture_t pending_sample;
  logic capture_from_queue = 1'b0;

  // Stimulus
  logic cal_quiet = 1'b1;
  int unsigned gap_left = 0;
  int unsigned pulse_left = 0;
  int unsigned pulse_peak = 0;
  logic pulse_flat = 1'b0;
  int unsigned bad_pct = 3;
  int unsigned sparse_pct = 10;
  int unsigned long_gap_pct = 1;
  int unsigned long_gap_max = 100;

  // Scoreboard and coverage
  int unsigned errors = 0;
  longint tick = 0;
  longint total_ticks = 0;
  int unsigned samples_captured = 0;
  int unsigned queue_checked = 0;
  int unsigned bad_samples = 0;
  int unsigned marked_samples = 0;
  int unsigned losses = 0;
  int unsigned edges[2];
  int unsigned saturated = 0;
  int unsigned sum_just_over = 0;
  int unsigned restart_drops = 0;
  int unsigned repeated_reads = 0;
  int unsigned injections = 0;
  int unsigned copy_writes = 0;
  int unsigned upsets_seen = 0;
  int unsigned reads_checked = 0;
  int unsigned stretch_after_loss = 0;
  int unsigned taken_in_reset = 0;

  // Bus schedule and expectations
  bus_op_t op_queue[$];
  bus_op_t last_op;
  logic random_ops = 1'b1;
  logic [31:0] read_expect[longint];
  img_flags_t upset_expect[longint];

  function automatic void fail(string text);
    errors++;
    $display("ERROR [tick %0d] %s", tick, text);
    if (errors >= MaxErrors) $fatal(1, "too many errors");
  endfunction

  // Draw the sum words
  function automatic logic [31:0] draw_threshold();
    logic [15:0] low;
    logic [15:0] high;
    case (rnd(
        6
    ))
      0: low = 0;
      1: low = 16'(rnd_range(1, 400));
      default: low = 16'(rnd_range(200, 6000));
    endcase
    case (rnd(
        6
    ))
      0: high = 0;
      1: high = 16'hFFFF;
      default: high = 16'(rnd_range(3000, 40000));
    endcase
    return {high, low};
  endfunction

  function automatic logic [31:0] draw_ctrl();
    logic [31:0] w;
    int unsigned timeout;
    int unsigned stretch;
    case (rnd(
        6
    ))
      0: timeout = rnd(4);
      1: timeout = rnd_range(4, 12);
      2: timeout = rnd_range(12, 80);
      3: timeout = 1023;
      default: timeout = rnd_range(60, 400);
    endcase
    case (rnd(
        5
    ))
      0: stretch = 0;
      1: stretch = 1;
      2: stretch = 127;
      default: stretch = rnd_range(2, 40);
    endcase
    w = 32'(rnd(1 << 30)) ^ (32'(rnd(4)) << 30);
    w[1:0] = 2'(rnd(4));
    w[7:4] = 4'(rnd(16));
    w[14:8] = 7'(stretch);
    w[25:16] = 10'(timeout);
    w[31:26] = 6'(rnd(64));
    return w;
  endfunction

  task automatic queue_write(img_sel_e img, img_addr_t addr, logic [31:0] data,
                             copy_mask_t copies = AllCopies);
    bus_op_t op;
    op.kind = OpWrite;
    op.img = img;
    op.addr = addr;
    op.data = data;
    op.copies = copies;
    op_queue.push_back(op);
  endtask

  task automatic queue_switch(op_kind_e kind);
    bus_op_t op;
    op.kind = kind;
    op.img = ImgStaging;
    op.addr = '0;
    op.data = '0;
    op.copies = AllCopies;
    op_queue.push_back(op);
  endtask

  // Reset the trigger side of the model
  task automatic model_reset();
    for (int unsigned img = 0; img < NumImages; img++) begin
      image[img][0] = ThresholdReset;
      image[img][1] = CtrlReset;
    end
    captures.delete();
    restart_ticks.delete();
    results.delete();
    observed.delete();
    threshold_at.delete();
    ctrl_at.delete();
    read_expect.delete();
    upset_expect.delete();
    op_queue.delete();
    last_op.kind = OpIdle;
    gap = 2048;
    arrived = 1'b0;
    up_prev = 1'b0;
    last_good = 0;
    foreach (history[i]) history[i] = 0;
    level_prev = '0;
    age[0] = AgeMax;
    age[1] = AgeMax;
    model_bad_count = 0;
    model_loss_count = 0;
    latest_read = base_tick - 1;
  endtask

  function automatic result_t reset_result();
    result_t r;
    r.bad = 1'b0;
    r.loss = 1'b0;
    r.up = 1'b0;
    r.sum = 0;
    r.leading = '0;
    r.line = '0;
    r.bad_count = 0;
    r.loss_count = 0;
    return r;
  endfunction

  function automatic result_t result_of(longint a);
    if (a < base_tick) return reset_result();
    if (!results.exists(a)) begin
      fail($sformatf("no model result for aligned tick %0d", a));
      return reset_result();
    end
    return results[a];
  endfunction

  // Lowest capture tick that the delayed stream may read on read tick r
  function automatic longint stream_floor(longint r);
    longint floor_tick = base_tick;
    foreach (restart_ticks[i]) begin
      if (restart_ticks[i] + 1 <= r && restart_ticks[i] > floor_tick) floor_tick = restart_ticks[i];
    end
    return floor_tick;
  endfunction

  // Step the model through aligned tick a, with every field read on its own tick
  task automatic model_step(longint a);
    result_t r;
    logic [31:0] ctrl_d;
    logic [31:0] ctrl_w;
    logic [31:0] ctrl_k;
    logic [31:0] ctrl_s;
    logic [31:0] thresholds;
    longint k;
    logic valid;
    logic bad;
    logic up;
    int unsigned entry;
    int unsigned total;
    int unsigned samples;

    ctrl_d = ctrl_at[a+2];
    ctrl_w = ctrl_at[a+5];
    ctrl_k = ctrl_at[a+6];
    thresholds = threshold_at[a+8];
    ctrl_s = ctrl_at[a+9];

    // Delayed stream
    k = a - longint'(ctrl_d[7:4]);
    valid = captures.exists(k) && k >= stream_floor(a + 2);
    bad = 1'b0;
    if (valid) begin
      bad = captures[k].mark || ((^{captures[k].parity, captures[k].sum}) == 1'b0);
      if (k <= latest_read) repeated_reads++;
      else latest_read = k;
    end

    // Link and history
    if (valid) begin
      gap = 0;
      arrived = 1'b1;
    end else if (gap < 2048) begin
      gap++;
    end
    up = arrived && gap <= int'(ctrl_w[25:16]);
    r.loss = up_prev && !up;
    up_prev = up;
    r.up = up;
    r.bad = valid && bad;
    if (!up) begin
      last_good = 0;
      foreach (history[i]) history[i] = 0;
    end else if (valid) begin
      entry = bad ? last_good : int'(captures[k].sum);
      for (int i = 3; i > 0; i--) history[i] = history[i-1];
      history[0] = entry;
      if (!bad) last_good = int'(captures[k].sum);
    end

    // Moving sum
    samples = int'(ctrl_k[1:0]) + 1;
    total   = 0;
    for (int unsigned i = 0; i < samples; i++) total += history[i];
    if (total == 65536) sum_just_over++;
    if (total > 65535) begin
      saturated++;
      total = 65535;
    end
    r.sum = up ? total : 0;

    // Levels, edges and stretch
    for (int unsigned p = 0; p < 2; p++) begin
      int unsigned limit;
      logic level;
      limit = p == 0 ? int'(thresholds[15:0]) : int'(thresholds[31:16]);
      level = limit != 0 && r.sum >= limit;
      r.leading[p] = level && !level_prev[p];
      level_prev[p] = level;
      age[p] = r.leading[p] ? 0 : (age[p] == AgeMax ? AgeMax : age[p] + 1);
      r.line[p] = age[p] < int'(ctrl_s[14:8]);
      if (r.leading[p]) edges[p]++;
      if (r.line[p] && !up) stretch_after_loss++;
    end

    // Counts
    if (r.bad && model_bad_count < 65535) model_bad_count++;
    if (r.loss && model_loss_count < 65535) model_loss_count++;
    if (r.bad) bad_samples++;
    if (r.loss) losses++;
    r.bad_count  = model_bad_count;
    r.loss_count = model_loss_count;
    results[a]   = r;
  endtask

  // Compare the ports of tick x with the model
  task automatic check_tick(longint x);
    observed_t o;
    result_t r;
    logic [31:0] ctrl_x;
    if (!observed.exists(x)) return;
    o = observed[x];

    r = result_of(x - EventLag);
    if (o.event_flag !== (r.bad || r.loss)) begin
      fail($sformatf(
           "event %b, expected bad %b loss %b of aligned %0d",
           o.event_flag,
           r.bad,
           r.loss,
           x - EventLag
           ));
    end

    r = result_of(x - EventLag - 1);
    if (o.bad_count !== 16'(r.bad_count) || o.loss_count !== 16'(r.loss_count)) begin
      fail($sformatf(
           "counts %0d/%0d, expected %0d/%0d", o.bad_count, o.loss_count, r.bad_count, r.loss_count
           ));
    end

    r = result_of(x - MonLag);
    if (o.mon_edge !== r.leading) begin
      fail($sformatf("monitor edges %b, expected %b", o.mon_edge, r.leading));
    end

    r = result_of(x - StatusLag);
    if (o.link_up !== r.up || o.sum !== 16'(r.sum)) begin
      fail($sformatf("status up %b sum %0d, expected %b %0d", o.link_up, o.sum, r.up, r.sum));
    end

    r = result_of(x - PrimLag);
    if (o.prim !== '{link_down: !r.up, high: r.line[1], low: r.line[0]}) begin
      fail($sformatf(
           "primitives %b, expected down %b lines %b of aligned %0d",
           o.prim,
           !r.up,
           r.line,
           x - PrimLag
           ));
    end

    r = result_of(x - AcceptLag);
    if (o.accept_sum !== 16'(r.sum)) begin
      fail($sformatf("accept sum %0d, expected %0d", o.accept_sum, r.sum));
    end

    ctrl_x = ctrl_at.exists(x) ? ctrl_at[x] : CtrlReset;
    if (o.peak_span !== ctrl_x[31:26]) begin
      fail($sformatf("peak span %0d, expected %0d", o.peak_span, ctrl_x[31:26]));
    end
  endtask

  // Apply the bus operation of the previous tick to the reference images
  task automatic apply_op(bus_op_t op);
    int unsigned word;
    logic [31:0] old_ctrl;
    word = op.addr == ImgCalCtrl ? 1 : 0;
    case (op.kind)
      OpRead: begin
        logic [31:0] value;
        value = (op.addr == ImgCalThreshold || op.addr == ImgCalCtrl) ? image[op.img][word] : '0;
        read_expect[tick+1] = value;
        if (value != 0) reads_checked++;
      end
      OpWrite: begin
        logic [31:0] value;
        value = op.data & defined_bits(op.addr);
        if (op.copies != AllCopies && value != image[op.img][word]) begin
          upset_expect[tick+1] = upset_expect.exists(tick + 1) ? upset_expect[tick+1] : '0;
          upset_expect[tick+1][op.img] = 1'b1;
          copy_writes++;
        end
        if (copies_decide_vote(op.copies)) image[op.img][word] = value;
        if (op.img == ImgActive && op.copies == AllCopies) injections++;
      end
      OpCommit, OpRestore: begin
        old_ctrl = image[ImgActive][1];
        if (op.kind == OpRestore) begin
          image[ImgActive] = image[ImgLastGood];
        end else begin
          image[ImgLastGood] = image[ImgActive];
          image[ImgActive]   = image[ImgStaging];
        end
        if (old_ctrl[7:4] != image[ImgActive][1][7:4]) begin
          longint switch_tick = tick - 1;
          restart_ticks.push_back(switch_tick);
          for (longint k = switch_tick - 1 - DelayReach; k <= switch_tick - 1; k++) begin
            if (captures.exists(k) && k + longint'(old_ctrl[7:4]) > switch_tick - 2)
              restart_drops++;
          end
        end
      end
      default: ;
    endcase
  endtask

  // Pick the bus operation of this tick
  function automatic bus_op_t next_op();
    bus_op_t op;
    logic [31:0] value;
    op.kind = OpIdle;
    op.img = ImgStaging;
    op.addr = '0;
    op.data = '0;
    op.copies = AllCopies;
    if (op_queue.size() != 0) return op_queue.pop_front();
    if (!random_ops) return op;
    case (rnd(
        400
    ))
      0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19: begin
        op.kind = OpRead;
        op.img  = img_sel_e'(rnd(NumImages));
        op.addr = rnd(4) == 0 ? img_addr_t'(rnd(ImgWords)) : img_addr_t'(ThresholdAddr + rnd(2));
      end
      20, 21: begin
        // Inject one field of the active word
        op.kind = OpWrite;
        op.img  = ImgActive;
        if (rnd(3) == 0) begin
          op.addr = ImgCalThreshold;
          op.data = draw_threshold();
        end else begin
          op.addr = ImgCalCtrl;
          value   = draw_ctrl();
          op.data = image[ImgActive][1];
          case (rnd(
              5
          ))
            0: op.data[7:4] = value[7:4];
            1: op.data[25:16] = value[25:16];
            2: op.data[1:0] = value[1:0];
            3: op.data[14:8] = value[14:8];
            default: op.data[31:26] = value[31:26];
          endcase
        end
      end
      22: begin
        // Write some copies only
        op.kind   = OpWrite;
        op.img    = img_sel_e'(rnd(NumImages));
        op.addr   = img_addr_t'(ThresholdAddr + rnd(2));
        op.copies = copy_mask_t'(rnd_range(1, 6));
        op.data   = op.addr == ImgCalThreshold ? draw_threshold() : draw_ctrl();
      end
      23, 24: begin
        op.kind = OpWrite;
        op.img  = rnd(2) == 0 ? ImgStaging : ImgLastGood;
        op.addr = img_addr_t'(ThresholdAddr + rnd(2));
        op.data = op.addr == ImgCalThreshold ? draw_threshold() : draw_ctrl();
      end
      default: ;
    endcase
    return op;
  endfunction

  function automatic cfg_bus_t to_bus(bus_op_t op);
    cfg_bus_t bus = '0;
    bus.rd = op.kind == OpRead;
    bus.wr = op.kind == OpWrite;
    bus.commit = op.kind == OpCommit;
    bus.restore = op.kind == OpRestore;
    bus.img = op.img;
    bus.addr = op.addr;
    bus.wdata = {7'd0, op.data};
    bus.copies = op.copies;
    return bus;
  endfunction

  // Compare the queue output with the capture rule, or take the rule from it above 125 MHz
  task automatic check_queue();
    logic rd_valid;
    capture_t rd_word;
    rd_valid = dut.u_queue.rd_valid_o;
    rd_word  = {dut.u_queue.rd_mark_o, dut.u_queue.rd_data_o};
    if (capture_from_queue) begin
      if (rd_valid) begin
        captures[tick-1] = rd_word;
        samples_captured++;
        if (rd_word.mark) marked_samples++;
      end
    end else if (rd_valid !== captures.exists(
            tick - 1
        ) || (rd_valid && rd_word !== captures[tick-1])) begin
      fail($sformatf(
           "queue output %b %h, capture rule expects %b",
           rd_valid,
           rd_word,
           captures.exists(
               tick - 1
           )
           ));
    end else if (rd_valid) begin
      queue_checked++;
    end
  endtask

  // One tick of model, check and stimulus, run at the falling edge
  task automatic run_tick();
    observed_t o;
    @(negedge clk);
    tick = clk_edges;
    total_ticks++;
    if (total_ticks > MaxTicks) $fatal(1, "watchdog: %0d ticks", total_ticks);

    if (!rst_n) begin
      model_on = 1'b0;
      cfg = '0;
      if (cal_prim !==
          '{link_down: 1'b1, high: 1'b0, low: 1'b0}
          || mon_edge !== '0 || accept_sum !== '0 || link_up !== 1'b0 || sum_out !== '0 ||
              bad_count !== '0 || loss_count !== '0 || event_flag !== 1'b0 || cfg_rdata !== '0 ||
              upset !== '0) begin
        fail("outputs not at their reset values in reset");
      end
      return;
    end
    if (!model_on) begin
      model_on  = 1'b1;
      base_tick = tick;
      model_reset();
    end

    o.prim = cal_prim;
    o.mon_edge = mon_edge;
    o.accept_sum = accept_sum;
    o.peak_span = peak_span;
    o.link_up = link_up;
    o.sum = sum_out;
    o.bad_count = bad_count;
    o.loss_count = loss_count;
    o.event_flag = event_flag;
    observed[tick] = o;

    apply_op(last_op);
    threshold_at[tick] = image[ImgActive][0];
    ctrl_at[tick] = image[ImgActive][1];
    check_queue();

    if (tick - ModelLag >= base_tick) model_step(tick - ModelLag);
    check_tick(tick - CheckLag);

    // Read data and copy disagreement of this tick
    if (read_expect.exists(tick)) begin
      if (cfg_rdata !== {7'd0, read_expect[tick]}) begin
        fail($sformatf("read data %h, expected %h", cfg_rdata, read_expect[tick]));
      end
      read_expect.delete(tick);
    end else if (cfg_rdata !== '0) begin
      fail($sformatf("read data %h without a read", cfg_rdata));
    end
    if (upset !== (upset_expect.exists(tick) ? upset_expect[tick] : '0)) begin
      fail($sformatf("upset flags %b", upset));
    end
    if (upset != '0) upsets_seen++;
    upset_expect.delete(tick);

    // Forget what no check reads again
    observed.delete(tick - KeepTicks);
    results.delete(tick - KeepTicks);
    captures.delete(tick - KeepTicks);
    threshold_at.delete(tick - KeepTicks);
    ctrl_at.delete(tick - KeepTicks);
    while (restart_ticks.size() > 1 && restart_ticks[1] + KeepTicks < tick) begin
      void'(restart_ticks.pop_front());
    end

    last_op = next_op();
    cfg = to_bus(last_op);
  endtask

  task automatic run_ticks(int unsigned n);
    repeat (n) run_tick();
  endtask

  task automatic drain_queue();
    while (op_queue.size() != 0) run_tick();
  endtask

  // Present a new sample for the next edge
  task automatic drive_sample();
    logic [15:0] value;
    cal_valid = 1'b0;
    if (cal_quiet) return;
    if (gap_left != 0) begin
      gap_left--;
      return;
    end
    if (pulse_left != 0) begin
      value = pulse_flat ? 16'(pulse_peak) : 16'(pulse_peak / 2 + rnd(pulse_peak / 2 + 1));
      pulse_left--;
    end else begin
      value = 16'(rnd(300));
      if (rnd(12) == 0) begin
        pulse_left = rnd_range(1, 6);
        pulse_flat = rnd(5) == 0;
        if (pulse_flat) pulse_peak = (rnd(2) == 0) ? 32768 : 16384;
        else
          case (rnd(
              4
          ))
            0: pulse_peak = rnd_range(300, 3000);
            1: pulse_peak = rnd_range(3000, 20000);
            2: pulse_peak = rnd_range(30000, 65535);
            default: pulse_peak = rnd_range(500, 10000);
          endcase
      end
    end
    cal_valid = 1'b1;
    cal_sum   = value;
    cal_par   = ~^value;
    if (rnd(100) < bad_pct) cal_par = ~cal_par;
    if (rnd(100) < sparse_pct) gap_left = rnd_range(1, 3);
    if (rnd(1000) < long_gap_pct * 10) gap_left = rnd_range(4, long_gap_max);
  endtask

  // Follow the calorimeter side: the register takes a sample on edge e once both resets have
  // been high for three edges, and the queue writes it on e + 1, captured on the next tick
  initial begin
    forever begin
      @(posedge cal_clk);
      if (pending_taken && cal_rst_n && rst_raw_n && !capture_from_queue && model_on) begin
        captures[clk_edges+1] = pending_sample;
        samples_captured++;
      end
      both_high_edges = (cal_rst_n && rst_raw_n) ? both_high_edges + 1 : 0;
      pending_taken   = cal_valid && both_high_edges >= 3;
      if (cal_valid && !pending_taken) taken_in_reset++;
      pending_sample = '{mark: 1'b0, parity: cal_par, sum: cal_sum};
      @(negedge cal_clk);
      drive_sample();
    end
  end

  // Stop the samples long enough that none is in flight
  task automatic quiet_samples();
    longint start;
    cal_quiet = 1'b1;
    start = cal_rises;
    while (cal_rises < start + 3) run_tick();
    run_ticks(4);
  endtask

  // Change a reset level on a falling clk_i edge with no calorimeter edge near it
  task automatic wait_clear_of_cal_edges();
    do begin
      run_tick();
    end while (longint'($time) - last_cal_rise < EdgeGuard ||
               next_cal_rise - longint'($time) < EdgeGuard);
  endtask

  task automatic pulse_cal_reset();
    $display("[tick %0d] calorimeter reset alone", tick);
    quiet_samples();
    wait_clear_of_cal_edges();
    cal_rst_n = 1'b0;
    cal_quiet = 1'b0;
    gap_left  = 0;
    run_ticks(rnd_range(30, 200));
    wait_clear_of_cal_edges();
    cal_rst_n = 1'b1;
  endtask

  task automatic pulse_trigger_reset();
    $display("[tick %0d] trigger reset alone", tick);
    quiet_samples();
    wait_clear_of_cal_edges();
    rst_raw_n = 1'b0;
    cal_quiet = 1'b0;
    gap_left  = 0;
    run_ticks(rnd_range(10, 30));
    wait_clear_of_cal_edges();
    rst_raw_n = 1'b1;
  endtask

  // Load a new image by commit or by restore
  task automatic switch_image(logic restore);
    if (restore) begin
      queue_write(ImgLastGood, ImgCalThreshold, draw_threshold());
      queue_write(ImgLastGood, ImgCalCtrl, draw_ctrl());
      queue_switch(OpRestore);
    end else begin
      queue_write(ImgStaging, ImgCalCtrl, draw_ctrl());
      queue_write(ImgStaging, ImgCalThreshold, draw_threshold());
      queue_switch(OpCommit);
    end
    drain_queue();
  endtask

  // Coverage goals, checked at the end
  task automatic check_coverage();
    int unsigned goals[string];
    goals["samples"] = int'(samples_captured >= 1000);
    goals["queue checks"] = queue_checked;
    goals["bad samples"] = bad_samples;
    goals["marked samples"] = marked_samples;
    goals["link losses"] = losses;
    goals["low edges"] = edges[0];
    goals["high edges"] = edges[1];
    goals["saturated sums"] = saturated;
    goals["sums of exactly 65,536"] = sum_just_over;
    goals["saturated bad count"] = int'(model_bad_count == 65535);
    goals["saturated loss count"] = int'(model_loss_count == 65535);
    goals["samples dropped at a restart"] = restart_drops;
    goals["samples read twice"] = repeated_reads;
    goals["injections"] = injections;
    goals["copy writes"] = copy_writes;
    goals["upset flags"] = upsets_seen;
    goals["reads"] = reads_checked;
    goals["stretch after a loss"] = stretch_after_loss;
    goals["samples refused in reset"] = taken_in_reset;
    foreach (goals[name]) begin
      if (goals[name] == 0) fail($sformatf("coverage goal not met: %s", name));
    end
  endtask

  initial begin
    int unsigned seed;
    seed = $urandom();
    void'($value$plusargs("seed=%d", seed));
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed);
    $display("vt_cal testbench: seed %0d", seed);
    edges[0] = 0;
    edges[1] = 0;

    // Assert both resets with an edge, so every flop and synchronizer starts from reset
    #1;
    rst_raw_n = 1'b0;
    cal_rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_raw_n = 1'b1;
    repeat (2) @(negedge clk);
    cal_rst_n = 1'b1;
    run_ticks(20);

    for (int unsigned phase = 0; phase < NumPhases; phase++) begin
      int unsigned rate;
      logic restore;
      rate = phase == FastPhase ? FastRate : phase % FastRate;
      restore = phase % 3 == 2;
      bad_pct = phase == FastPhase ? 2 : rnd_range(0, 8);
      sparse_pct = rnd(40);
      long_gap_pct = rnd(4);
      long_gap_max = rate == 3 ? 12 : 150;

      // Enter the fast phase with nothing in flight
      if (phase == FastPhase) begin
        quiet_samples();
        run_ticks(20);
        capture_from_queue = 1'b1;
      end else if (phase == FastPhase + 1) begin
        // Leave it slowly, because a sample dropped late in the fast phase marks the next one
        // written, which must still be taken from the queue
        int unsigned target;
        cal_period = CalPeriods[0];
        run_ticks(20);
        target = samples_captured + 2;
        while (samples_captured < target) run_tick();
        quiet_samples();
        run_ticks(20);
        capture_from_queue = 1'b0;
      end
      cal_period = CalPeriods[rate];
      $display("[tick %0d] phase %0d: %s, period %0d, %0d samples, %0d errors", tick, phase,
               restore ? "restore" : "commit", cal_period, samples_captured, errors);
      switch_image(restore);
      cal_quiet = 1'b0;

      if (phase == CalResetPhase) begin
        run_ticks(rnd_range(300, 600));
        pulse_cal_reset();
      end else if (phase == ResetPhase) begin
        run_ticks(rnd_range(300, 600));
        pulse_trigger_reset();
      end

      // Switch often, so that switches meet samples in the delay line
      for (int unsigned step = 0; step < 12; step++) begin
        run_ticks(rate == 3 ? rnd_range(400, 900) : rnd_range(100, 300));
        if (rnd(2) == 0) switch_image(rnd(3) == 0);
        // Inject a new delay, which reads some samples twice or skips them
        if (rnd(2) == 0) begin
          logic [31:0] ctrl;
          ctrl = image[ImgActive][1];
          ctrl[7:4] = 4'(rnd(16));
          queue_write(ImgActive, ImgCalCtrl, ctrl);
        end
      end
    end

    // Saturate both counts: every sample bad, and the link lost after each under W = 0
    $display("[tick %0d] saturating the error counts", tick);
    queue_write(ImgStaging, ImgCalCtrl, 32'h0000_1000);
    queue_switch(OpCommit);
    drain_queue();
    cal_period = CalPeriods[0];
    bad_pct = 100;
    sparse_pct = 0;
    long_gap_pct = 0;
    gap_left = 0;
    random_ops = 1'b0;
    while (model_bad_count < 65535 || model_loss_count < 65535) run_tick();
    run_ticks(100);

    quiet_samples();
    run_ticks(60);
    check_coverage();
    $display("samples %0d (%0d checked at the queue), bad %0d, marked %0d, losses %0d",
             samples_captured, queue_checked, bad_samples, marked_samples, losses);
    $display("edges %0d/%0d, saturated %0d, dropped at restart %0d, read twice %0d", edges[0],
             edges[1], saturated, restart_drops, repeated_reads);
    $display("injections %0d, copy writes %0d, upset ticks %0d, reads %0d, untaken %0d",
             injections, copy_writes, upsets_seen, reads_checked, taken_in_reset);
    $display("vt_cal: %0d ticks, %0d errors", total_ticks, errors);
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
