// Track-direction filter unit testbench

module tb_vt_l2;
  import vt_pkg::*;

  localparam int unsigned NumOwned = 1 + NumDistClasses;
  localparam int unsigned NumClasses = 4;
  localparam int unsigned NumSettle = MaxSettle + 1;
  localparam int unsigned RingDepth = 64;
  localparam int unsigned ClassDelay = RequestTick + FilterClassTick;
  localparam int unsigned SpanLead = ClassDelay - PrimOutTick;
  localparam int unsigned MaxFirstPair = NumPairs - 1;
  localparam int unsigned NumPhases = 40;
  localparam int unsigned ResetPhase = NumPhases / 2;
  localparam int unsigned SwitchResetPhase = NumPhases * 3 / 4;
  localparam int unsigned MaxTicks = 100_000;
  localparam int unsigned MaxErrors = 10;
  localparam int unsigned PlanLead = 30;

  // Reset values and defined bits, kept apart from the package so that a wrong package value
  // shows up as a mismatch
  localparam logic [31:0] CtrlBits = 32'h000F_FFFF;
  localparam logic [31:0] LimitBits = 32'h0000_0F0F;
  localparam logic [31:0] CtrlReset = 32'h0000_0000;
  localparam logic [31:0] LimitReset = 32'h0000_0F00;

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
  } bus_op_t;

  typedef enum int unsigned {
    MixEmpty,
    MixQuiet,
    MixTracks,
    MixBusy,
    MixNoise,
    MixFull
  } mix_e;

  localparam int unsigned NumMixes = 6;

  typedef enum int unsigned {
    LimitOpen,
    LimitInverted,
    LimitEqual,
    LimitZero,
    LimitTop,
    LimitFromZero,
    LimitToTop,
    LimitNarrow,
    LimitAny
  } limit_kind_e;

  localparam int unsigned NumLimitKinds = 9;

  typedef enum int unsigned {
    EdgeAtMin,
    EdgeAtMax,
    EdgeBelowMin,
    EdgeAboveMax,
    EdgeEqual,
    EdgeInverted
  } edge_e;

  localparam int unsigned NumEdges = 6;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Device under test
  cfg_bus_t cfg = '0;
  code_t cfg_rdata;
  trk_prim_t prim = '0;
  filter_class_e filter_class;
  tower_set_t tower_set;
  sample_t sample_value;
  img_flags_t upset;

  vt_l2 dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cfg_i(cfg),
      .cfg_rdata_o(cfg_rdata),
      .trk_prim_i(prim),
      .filter_class_o(filter_class),
      .tower_set_o(tower_set),
      .sample_value_o(sample_value),
      .upset_o(upset)
  );

  // Seeded generator, the same sequence in every simulator
  int unsigned seed;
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

  // Distance class from the grid, written apart from the package function
  function automatic int unsigned grid_class(int unsigned tower_a, int unsigned tower_b);
    int col_diff;
    int row_diff;
    int far;
    int near;
    col_diff = int'(tower_a % GridColumns) - int'(tower_b % GridColumns);
    row_diff = int'(tower_a / GridColumns) - int'(tower_b / GridColumns);
    if (col_diff < 0) col_diff = -col_diff;
    if (row_diff < 0) row_diff = -row_diff;
    far  = col_diff > row_diff ? col_diff : row_diff;
    near = col_diff + row_diff - far;
    return int'(far * (far + 1) / 2 - 1 + near);
  endfunction

  // Words of the unit
  function automatic int owned_index(img_addr_t addr);
    if (addr == 9'h004) return 0;
    if (int'(addr) >= 'h006 && int'(addr) < 'h006 + int'(NumDistClasses)) begin
      return 1 + int'(addr) - 'h006;
    end
    return -1;
  endfunction

  function automatic img_addr_t owned_addr(int unsigned index);
    return index == 0 ? 9'h004 : img_addr_t'('h006 + index - 1);
  endfunction

  function automatic logic [31:0] defined_bits(int unsigned index);
    return index == 0 ? CtrlBits : LimitBits;
  endfunction

  function automatic logic [31:0] reset_word(int unsigned index);
    return index == 0 ? CtrlReset : LimitReset;
  endfunction

  // Reference images and the record of every recent tick
  logic [31:0] image[NumImages][NumOwned];

  trk_prim_t prim_ring[RingDepth];
  bit reset_ring[RingDepth];
  bit switch_ring[RingDepth];
  logic [31:0] active_ring[RingDepth][NumOwned];

  bit read_due[RingDepth];
  longint read_tick[RingDepth];
  logic [31:0] read_word[RingDepth];

  bit want_due[RingDepth];
  longint want_tick[RingDepth];
  filter_class_e want_class[RingDepth];
  tower_set_t want_set[RingDepth];

  longint tick = 0;
  longint last_reset_tick = 0;
  int unsigned reset_left = 0;

  // Bus schedule
  bus_op_t op_queue[$];
  bit quiet_bus = 1'b1;
  bit active_writes = 1'b0;

  // Stimulus state
  trk_prim_t plan[$];
  mix_e mix = MixQuiet;
  int unsigned mix_left = 0;
  int unsigned noise_level = 0;
  int unsigned track_chance = 0;
  longint track_start[NumTowers];
  longint track_stop[NumTowers];
  longint track_change[NumTowers];
  int unsigned track_pair[NumTowers];
  int unsigned track_late_pair[NumTowers];
  int unsigned full_pair[NumTowers];
  bit full_hold = 1'b0;

  // Scoreboard and coverage
  int unsigned errors = 0;
  longint ticks_checked = 0;
  longint ticks_skipped = 0;
  longint reset_ticks_checked = 0;
  longint after_reset_checked = 0;
  longint class_ticks[NumClasses];
  longint settle_ticks[NumSettle];
  longint aligned_pairs[NumDistClasses];
  longint crossed_ticks[NumDistClasses];
  longint sole_crossed_ticks[NumDistClasses];
  longint edge_hits[NumEdges];
  longint late_member_ticks = 0;
  longint moved_pair_ticks = 0;
  longint outside_span_ticks = 0;
  longint sets_checked = 0;
  longint full_sets = 0;
  longint switch_sets_checked = 0;
  longint switch_sets_split = 0;
  longint reads_checked[NumImages];
  longint hole_reads = 0;
  longint sample_checks = 0;
  int unsigned directed_planned = 0;
  int unsigned directed_checked = 0;
  int unsigned resets_in_traffic = 0;
  int unsigned switches = 0;

  function automatic int ring(longint at);
    return int'(at % RingDepth);
  endfunction

  function automatic trk_prim_t prim_at(longint at);
    return at <= last_reset_tick ? trk_prim_t'('0) : prim_ring[ring(at)];
  endfunction

  // Every tower that triggers on some tick of the span, from the recorded primitives
  function automatic tower_set_t span_set(longint first_input, int unsigned span);
    tower_set_t towers = '0;
    for (int unsigned j = 0; j <= span; j++) towers |= prim_at(first_input + j).tower;
    return towers;
  endfunction

  task automatic fail(string text);
    errors++;
    $display("ERROR seed %0d tick %0d: %s", seed, tick, text);
    if (errors >= MaxErrors) begin
      print_summary();
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "vt_l2 testbench stopped after %0d errors", errors);
    end
  endtask

  // Show the primitives that a failing class was judged from
  task automatic show_span(longint first_input, int unsigned span, logic [31:0] words[NumOwned]);
    for (int unsigned j = 0; j <= span + 1; j++) begin
      trk_prim_t p = prim_at(first_input + j);
      string where = j > span ? ", past the span" : "";
      $display("  input tick %0d (a+%0d%s): towers %h, first pairs %h", first_input + j, j, where,
               p.tower, p.first_pair);
    end
    for (int unsigned k = 0; k < NumDistClasses; k++) begin
      $display("  distance class %0d: min %0d max %0d", k, words[1+k][3:0], words[1+k][11:8]);
    end
  endtask

  // Judge a class from the recorded primitives, looping over the towers and pairs of the set
  task automatic judge_class(longint x);
    logic [31:0] words[NumOwned];
    longint first_input;
    int unsigned span;
    bit member[NumTowers];
    int unsigned pair_of[NumTowers];
    int unsigned members;
    bit late_member;
    bit moved_pair;
    bit outside;
    bit crossed_in[NumDistClasses];
    int unsigned crossed_classes;
    filter_class_e expected;
    tower_set_t expected_set;
    trk_prim_t past;

    words = active_ring[ring(x-1)];
    span = int'(words[0][19:16]);
    first_input = x - SpanLead;
    members = 0;
    late_member = 1'b0;
    moved_pair = 1'b0;
    outside = 1'b0;
    crossed_classes = 0;
    foreach (member[t]) begin
      member[t]  = 1'b0;
      pair_of[t] = 0;
    end
    foreach (crossed_in[k]) crossed_in[k] = 1'b0;

    // Gather the set in arrival order
    for (int unsigned j = 0; j <= span; j++) begin
      trk_prim_t p = prim_at(first_input + j);
      for (int unsigned t = 0; t < NumTowers; t++) begin
        if (!p.tower[t]) continue;
        if (!member[t]) begin
          member[t]  = 1'b1;
          pair_of[t] = int'(p.first_pair[t]);
          members++;
          if (j != 0) late_member = 1'b1;
        end else if (int'(p.first_pair[t]) != pair_of[t]) begin
          moved_pair = 1'b1;
        end
      end
    end
    past = prim_at(first_input + span + 1);
    for (int unsigned t = 0; t < NumTowers; t++) begin
      if (past.tower[t] && !member[t]) outside = 1'b1;
    end

    // Test every pair of the set
    for (int unsigned i = 0; i < NumTowers; i++) begin
      for (int unsigned j = i + 1; j < NumTowers; j++) begin
        int unsigned k;
        int unsigned lo;
        int unsigned hi;
        int unsigned dl;
        if (!member[i] || !member[j]) continue;
        k  = grid_class(i, j);
        lo = int'(words[1+k][3:0]);
        hi = int'(words[1+k][11:8]);
        dl = pair_of[i] > pair_of[j] ? pair_of[i] - pair_of[j] : pair_of[j] - pair_of[i];
        if (lo > hi) edge_hits[EdgeInverted]++;
        if (lo == hi && dl == lo) edge_hits[EdgeEqual]++;
        if (lo <= hi && dl == lo) edge_hits[EdgeAtMin]++;
        if (lo <= hi && dl == hi) edge_hits[EdgeAtMax]++;
        if (lo <= hi && dl + 1 == lo) edge_hits[EdgeBelowMin]++;
        if (lo <= hi && dl == hi + 1) edge_hits[EdgeAboveMax]++;
        if (lo <= dl && dl <= hi) begin
          aligned_pairs[k]++;
        end else if (!crossed_in[k]) begin
          crossed_in[k] = 1'b1;
          crossed_classes++;
        end
      end
    end

    if (members == 0) expected = FilterNoTrack;
    else if (members == 1) expected = FilterSingle;
    else if (crossed_classes != 0) expected = FilterCrossed;
    else expected = FilterAligned;

    // Count what the check exercised
    ticks_checked++;
    if (x - last_reset_tick <= SpanLead + 4 && resets_in_traffic != 0) after_reset_checked++;
    class_ticks[expected]++;
    if (members >= 2) begin
      settle_ticks[span]++;
      if (late_member) late_member_ticks++;
      if (moved_pair) moved_pair_ticks++;
    end
    if (members >= 1 && outside) outside_span_ticks++;
    for (int unsigned k = 0; k < NumDistClasses; k++) begin
      if (!crossed_in[k]) continue;
      crossed_ticks[k]++;
      if (crossed_classes == 1) sole_crossed_ticks[k]++;
    end

    if (filter_class !== expected) begin
      fail($sformatf(
           "filter class %0d, expected %0d (aligned tick %0d, C %0d, %0d towers)",
           filter_class,
           expected,
           x - longint'(ClassDelay),
           span,
           members
           ));
      show_span(first_input, span, words);
    end

    // Check the set that the class was judged from
    expected_set = '0;
    for (int unsigned t = 0; t < NumTowers; t++) expected_set[t] = member[t];
    sets_checked++;
    if (expected_set == '1) full_sets++;
    if (tower_set !== expected_set) begin
      fail($sformatf(
           "tower set %h, expected %h (aligned tick %0d, C %0d)",
           tower_set,
           expected_set,
           x - longint'(ClassDelay),
           span
           ));
      show_span(first_input, span, words);
    end
  endtask

  // Check the set on a tick whose span meets a switch
  // The settle span may change on any of the ticks that feed the set, so the set must match
  // the one under some span in use on those ticks.
  task automatic check_set_over_switch(longint x);
    longint from = x - SpanLead;
    longint first_input = x - SpanLead;
    bit span_used[NumSettle];
    tower_set_t candidates[$];
    bit matched;
    if (from <= last_reset_tick) from = last_reset_tick + 1;
    foreach (span_used[span]) span_used[span] = 1'b0;
    for (longint at = from; at < x; at++) span_used[active_ring[ring(at)][0][19:16]] = 1'b1;
    matched = 1'b0;
    foreach (span_used[span]) begin
      if (!span_used[span]) continue;
      candidates.push_back(span_set(first_input, span));
      if (tower_set === candidates[$]) matched = 1'b1;
    end
    switch_sets_checked++;
    foreach (candidates[n]) begin
      if (candidates[n] != candidates[0]) begin
        switch_sets_split++;
        break;
      end
    end
    if (!matched) begin
      fail($sformatf(
           "tower set %h across a switch matches none of the settle spans in use", tower_set));
      foreach (span_used[span]) begin
        if (span_used[span]) $display("  C %0d: set %h", span, span_set(first_input, span));
      end
    end
  endtask

  // A class is judged when no switch falls in the ticks that feed it since the last reset
  function automatic bit judged(longint x);
    longint from = x - SpanLead;
    if (from <= last_reset_tick) from = last_reset_tick + 1;
    for (longint at = from; at < x; at++) begin
      if (switch_ring[ring(at)]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Check the outputs of the current tick
  task automatic check_outputs();
    longint x = tick;
    int slot = ring(x);
    code_t expected_rdata;

    if (reset_ring[ring(x-1)]) begin
      reset_ticks_checked++;
      if (filter_class !== FilterNoTrack || tower_set !== '0 || cfg_rdata !== '0 ||
          sample_value !== '0 || upset !== '0) begin
        fail($sformatf(
             "in reset: class %0d, tower set %h, read data %h, sample value %h, upset flags %b",
             filter_class,
             tower_set,
             cfg_rdata,
             sample_value,
             upset
             ));
      end
      read_due[slot] = 1'b0;
      want_due[slot] = 1'b0;
      return;
    end

    // Check the sample value of the image in use
    sample_checks++;
    if (sample_value !== image[ImgActive][0][15:0]) begin
      fail($sformatf("sample value %h, expected %h", sample_value, image[ImgActive][0][15:0]));
    end

    // Check the upset flags, which stay low because every write names all copies
    if (upset !== '0) fail($sformatf("upset flags %b without a copy write", upset));

    // Check read answers, and silence on every other tick
    expected_rdata = '0;
    if (read_due[slot] && read_tick[slot] == x) expected_rdata = {7'd0, read_word[slot]};
    if (cfg_rdata !== expected_rdata) begin
      string why = read_due[slot] ? "" : " (no read of a word of the unit)";
      fail($sformatf("read data %h, expected %h%s", cfg_rdata, expected_rdata, why));
    end
    read_due[slot] = 1'b0;

    // Check the filter class and the tower set
    if (judged(x)) begin
      judge_class(x);
    end else begin
      ticks_skipped++;
      check_set_over_switch(x);
    end

    // Check the classes fixed by hand in the directed cases
    if (want_due[slot] && want_tick[slot] == x) begin
      directed_checked++;
      if (!judged(x)) fail("directed class falls on a tick that is not judged");
      if (filter_class !== want_class[slot]) begin
        fail($sformatf(
             "directed case: filter class %0d, expected %0d", filter_class, want_class[slot]));
      end
      if (tower_set !== want_set[slot]) begin
        fail($sformatf("directed case: tower set %h, expected %h", tower_set, want_set[slot]));
      end
      want_due[slot] = 1'b0;
    end
  endtask

  // Bring the model to its reset state
  task automatic model_reset();
    for (int unsigned img = 0; img < NumImages; img++) begin
      for (int unsigned index = 0; index < NumOwned; index++) begin
        image[img][index] = reset_word(index);
      end
    end
    foreach (read_due[slot]) read_due[slot] = 1'b0;
    last_reset_tick = tick;
  endtask

  function automatic bit is_switch(bus_op_t op);
    if (op.kind == OpCommit || op.kind == OpRestore) return 1'b1;
    return op.kind == OpWrite && op.img == ImgActive && owned_index(op.addr) >= 0;
  endfunction

  // Apply the bus operation of this tick to the reference images
  task automatic apply_op(bus_op_t op);
    int index = owned_index(op.addr);
    case (op.kind)
      OpRead: begin
        int slot = ring(tick + CfgReadLatency);
        read_due[slot]  = 1'b1;
        read_tick[slot] = tick + CfgReadLatency;
        read_word[slot] = index >= 0 ? image[op.img][index] : '0;
        if (index < 0) hole_reads++;
        else if (read_word[slot] != '0) reads_checked[op.img]++;
      end
      OpWrite: begin
        if (index >= 0) image[op.img][index] = op.data & defined_bits(index);
      end
      OpCommit: begin
        image[ImgLastGood] = image[ImgActive];
        image[ImgActive]   = image[ImgStaging];
      end
      OpRestore: begin
        image[ImgActive] = image[ImgLastGood];
      end
      default: ;
    endcase
  endtask

  function automatic cfg_bus_t to_bus(bus_op_t op);
    cfg_bus_t bus;
    bus.wr = op.kind == OpWrite;
    bus.rd = op.kind == OpRead;
    bus.commit = op.kind == OpCommit;
    bus.restore = op.kind == OpRestore;
    bus.img = op.kind inside {OpRead, OpWrite} ? op.img : img_sel_e'(rnd(NumImages));
    bus.addr = op.kind inside {OpRead, OpWrite} ? op.addr : img_addr_t'(rnd(ImgWords));
    bus.wdata = {7'(rnd(128)), op.kind == OpWrite ? op.data : 32'(rnd(32'hffff_ffff))};
    bus.copies = AllCopies;
    return bus;
  endfunction

  // Image words of one phase
  function automatic logic [31:0] ctrl_word(int unsigned span);
    logic [31:0] word;
    int unsigned sample;
    case (rnd(
        5
    ))
      0: sample = 0;
      1: sample = 1;
      2: sample = 3;
      3: sample = 'hffff;
      default: sample = rnd(65536);
    endcase
    word = 32'(rnd(32'hffff_ffff)) & ~CtrlBits;
    word[15:0] = 16'(sample);
    word[19:16] = 4'(span);
    return word;
  endfunction

  function automatic logic [31:0] limit_word(limit_kind_e kind);
    logic [31:0] word;
    int unsigned lo;
    int unsigned hi;
    case (kind)
      LimitOpen: begin
        lo = 0;
        hi = 15;
      end
      LimitInverted: begin
        lo = rnd_range(1, 15);
        hi = rnd(lo);
      end
      LimitEqual: begin
        lo = rnd(NumPairs);
        hi = lo;
      end
      LimitZero: begin
        lo = 0;
        hi = 0;
      end
      LimitTop: begin
        lo = 15;
        hi = 15;
      end
      LimitFromZero: begin
        lo = 0;
        hi = rnd(NumPairs);
      end
      LimitToTop: begin
        lo = rnd(NumPairs);
        hi = 15;
      end
      LimitNarrow: begin
        lo = rnd(4);
        hi = lo + rnd(3);
      end
      default: begin
        lo = rnd(16);
        hi = rnd(16);
      end
    endcase
    word = 32'(rnd(32'hffff_ffff)) & ~LimitBits;
    word[3:0] = 4'(lo);
    word[11:8] = 4'(hi);
    return word;
  endfunction

  // Queue writes of every word of the unit in random order, with reads between
  task automatic queue_image(img_sel_e img, logic [31:0] words[NumOwned]);
    int unsigned order[$];
    for (int unsigned index = 0; index < NumOwned; index++) order.push_back(index);
    while (order.size() != 0) begin
      int unsigned pick = rnd(order.size());
      bus_op_t op;
      op.kind = OpWrite;
      op.img  = img;
      op.addr = owned_addr(order[pick]);
      op.data = words[order[pick]];
      op_queue.push_back(op);
      if (rnd(3) == 0) begin
        op.kind = OpRead;
        op.img  = img_sel_e'(rnd(NumImages));
        op_queue.push_back(op);
      end
      order.delete(pick);
    end
  endtask

  task automatic queue_op(op_kind_e kind, img_sel_e img = ImgStaging, img_addr_t addr = '0);
    bus_op_t op;
    op.kind = kind;
    op.img  = img;
    op.addr = addr;
    op.data = '0;
    op_queue.push_back(op);
  endtask

  // Queue reads of every word of the unit in all three images and of the words around them
  task automatic queue_readback();
    img_addr_t   holes[$];
    int unsigned order[$];
    holes = '{
        9'h000,
        9'h003,
        9'h005,
        img_addr_t'('h006 + NumDistClasses),
        img_addr_t'('h007 + NumDistClasses),
        9'h00f,
        9'h010,
        9'h104,
        9'h084,
        9'h044
    };
    for (int unsigned n = 0; n < NumImages * NumOwned; n++) order.push_back(n);
    while (order.size() != 0) begin
      int unsigned pick = rnd(order.size());
      queue_op(OpRead, img_sel_e'(order[pick] / NumOwned), owned_addr(order[pick] % NumOwned));
      order.delete(pick);
    end
    foreach (holes[n]) queue_op(OpRead, img_sel_e'(rnd(NumImages)), holes[n]);
  endtask

  // Addresses near and around the words of the unit
  function automatic img_addr_t near_addr();
    img_addr_t addr = owned_addr(rnd(NumOwned));
    case (rnd(
        6
    ))
      0: return addr;
      1: return addr | img_addr_t'(9'h008 << rnd(6));
      2: return img_addr_t'(rnd(3) + 'h003);
      3: return img_addr_t'('h006 + NumDistClasses + rnd(3));
      4: return img_addr_t'(rnd(ImgWords));
      default: return img_addr_t'(rnd(32));
    endcase
  endfunction

  // Pick the bus operation of a tick with nothing queued
  function automatic bus_op_t random_op();
    bus_op_t op;
    int unsigned draw = rnd(1000);
    op.kind = OpIdle;
    op.img  = img_sel_e'(rnd(NumImages));
    op.addr = near_addr();
    op.data = 32'(rnd(32'hffff_ffff));
    if (draw < 300) begin
      op.kind = OpRead;
    end else if (quiet_bus) begin
      op.kind = OpIdle;
    end else if (draw < 360) begin
      // Stage or keep a word that no switch uses yet
      op.kind = OpWrite;
      op.img = rnd(2) == 0 ? ImgStaging : ImgLastGood;
      op.addr = owned_addr(rnd(NumOwned));
      op.data = owned_index(op.addr) == 0 ? ctrl_word(rnd(NumSettle)) :
          limit_word(limit_kind_e'(rnd(NumLimitKinds)));
    end else if (draw < 400) begin
      op.kind = OpWrite;
      if (owned_index(op.addr) >= 0) op.kind = OpIdle;
    end else if (draw < 403 && active_writes) begin
      op.kind = OpWrite;
      op.img = ImgActive;
      op.addr = owned_addr(rnd(NumOwned));
      op.data = owned_index(op.addr) == 0 ? ctrl_word(rnd(NumSettle)) :
          limit_word(limit_kind_e'(rnd(NumLimitKinds)));
    end
    return op;
  endfunction

  // First pair of a tower that triggers, leaning to the ends of the range
  function automatic int unsigned draw_pair();
    case (rnd(
        4
    ))
      0: return 0;
      1: return MaxFirstPair;
      default: return rnd(NumPairs);
    endcase
  endfunction

  // Start one track: towers that switch on over a spread of ticks around a common slope
  task automatic start_track();
    int unsigned size;
    int unsigned spread;
    int unsigned origin;
    int unsigned base;
    int slope;
    int unsigned order[$];
    bit first;

    case (rnd(
        8
    ))
      0, 1, 2: size = 2;
      3: size = 1;
      4: size = 3;
      5: size = rnd_range(4, NumTowers);
      6: size = NumTowers;
      default: size = rnd_range(2, 4);
    endcase
    if (size > NumTowers) size = NumTowers;
    case (rnd(
        4
    ))
      0: spread = 0;
      1: spread = rnd(4);
      2: spread = rnd(16);
      default: spread = rnd(20);
    endcase
    origin = rnd(NumTowers);
    base   = draw_pair();
    slope  = int'(rnd(5)) - 2;

    for (int unsigned t = 0; t < NumTowers; t++) order.push_back(t);
    first = 1'b1;
    while (size != 0 && order.size() != 0) begin
      int unsigned pick = rnd(order.size());
      int unsigned t = order[pick];
      int unsigned length;
      int pair;
      order.delete(pick);
      size--;
      if (track_stop[t] >= tick) continue;
      case (rnd(
          4
      ))
        0: length = 1;
        1: length = rnd_range(2, 4);
        2: length = rnd_range(5, 20);
        default: length = rnd_range(1, 40);
      endcase
      pair = int'(base) + slope * (int'(t / GridColumns) - int'(origin / GridColumns));
      if (rnd(3) == 0) pair += int'(rnd(3)) - 1;
      if (rnd(6) == 0) pair = rnd(2) == 0 ? 0 : int'(MaxFirstPair);
      if (pair < 0) pair = 0;
      if (pair > int'(MaxFirstPair)) pair = int'(MaxFirstPair);
      track_start[t] = tick + 1 + (first ? 0 : rnd(spread + 1));
      track_stop[t] = track_start[t] + length - 1;
      track_pair[t] = int'(pair);
      track_change[t] = rnd(3) == 0 ? track_start[t] + rnd_range(1, length) : track_stop[t] + 1;
      track_late_pair[t] = rnd(NumPairs);
      first = 1'b0;
    end
  endtask

  // Change the kind of traffic now and then
  task automatic next_mix();
    mix = mix_e'(rnd(NumMixes));
    mix_left = rnd_range(20, 150);
    noise_level = 0;
    track_chance = 0;
    case (mix)
      MixQuiet:  track_chance = 20;
      MixTracks: track_chance = 100;
      MixBusy: begin
        track_chance = 170;
        noise_level  = 4;
      end
      MixNoise: begin
        case (rnd(
            4
        ))
          0: noise_level = 16;
          1: noise_level = 64;
          2: noise_level = 128;
          default: noise_level = 224;
        endcase
      end
      MixFull: begin
        full_hold = rnd(2) == 0;
        for (int unsigned t = 0; t < NumTowers; t++) full_pair[t] = draw_pair();
      end
      default:   ;
    endcase
  endtask

  // Primitives of the next tick
  task automatic next_stimulus(output trk_prim_t p);
    p = '0;
    p.stale_layers = NumPairs'(rnd(1 << NumPairs));
    if (plan.size() != 0) begin
      p = plan.pop_front();
      return;
    end
    if (mix_left == 0) next_mix();
    mix_left--;
    if (rnd(1000) < track_chance) start_track();
    for (int unsigned t = 0; t < NumTowers; t++) begin
      bit on = 1'b0;
      int unsigned pair = 0;
      if (tick + 1 >= track_start[t] && tick + 1 <= track_stop[t]) begin
        on   = 1'b1;
        pair = tick + 1 >= track_change[t] ? track_late_pair[t] : track_pair[t];
      end else if (mix == MixFull) begin
        on   = 1'b1;
        pair = full_hold ? full_pair[t] : draw_pair();
      end else if (noise_level != 0 && rnd(256) < noise_level) begin
        on   = 1'b1;
        pair = draw_pair();
      end
      p.tower[t] = on;
      p.first_pair[t] = on ? PairIdxWidth'(pair) : '0;
    end
  endtask

  // One tick: check the outputs, then choose, record and drive the inputs
  task automatic run_tick();
    bus_op_t op;
    trk_prim_t next;
    bit in_reset;
    int slot;

    @(negedge clk);
    tick++;
    if (tick > MaxTicks) $fatal(1, "watchdog: %0d ticks", tick);
    check_outputs();

    in_reset = reset_left != 0;
    if (in_reset) reset_left--;
    op.kind = OpIdle;
    op.img  = ImgStaging;
    op.addr = '0;
    op.data = '0;
    if (!in_reset) op = op_queue.size() != 0 ? op_queue.pop_front() : random_op();
    next_stimulus(next);

    slot = ring(tick);
    prim_ring[slot] = in_reset ? trk_prim_t'('0) : next;
    reset_ring[slot] = in_reset;
    switch_ring[slot] = !in_reset && is_switch(op);
    if (switch_ring[slot]) switches++;
    active_ring[slot] = image[ImgActive];
    if (in_reset) model_reset();
    else apply_op(op);

    cfg  = in_reset ? cfg_bus_t'('0) : to_bus(op);
    prim = next;
    if (in_reset && rst_n) begin
      // Assert reset inside the tick, away from both edges
      #2;
      rst_n = 1'b0;
    end else begin
      rst_n = !in_reset;
    end
  endtask

  task automatic run_ticks(int unsigned n);
    repeat (n) run_tick();
  endtask

  task automatic drain_queue();
    while (op_queue.size() != 0) run_tick();
  endtask

  task automatic drain_plan();
    while (plan.size() != 0) run_tick();
  endtask

  // Expect a class and a set for the request whose first primitives arrive on tick at + offset
  task automatic want(longint at, int offset, filter_class_e expected, tower_set_t towers);
    longint x = at + longint'(offset) + longint'(SpanLead);
    want_due[ring(x)]   = 1'b1;
    want_tick[ring(x)]  = x;
    want_class[ring(x)] = expected;
    want_set[ring(x)]   = towers;
    directed_planned++;
  endtask

  // Set of one or two towers
  function automatic tower_set_t towers_of(int unsigned tower_a, int tower_b = -1);
    tower_set_t towers = '0;
    towers[tower_a] = 1'b1;
    if (tower_b >= 0) towers[tower_b] = 1'b1;
    return towers;
  endfunction

  // Plan quiet ticks after the hits
  task automatic plan_quiet(int unsigned n);
    repeat (n) plan.push_back('0);
  endtask

  // Plan a hit at an offset from the start, which follows PlanLead quiet ticks
  task automatic plan_hit(int unsigned offset, int unsigned tower, int unsigned pair);
    trk_prim_t p;
    while (plan.size() <= offset + PlanLead) plan.push_back('0);
    p = plan[offset+PlanLead];
    p.tower[tower] = 1'b1;
    p.first_pair[tower] = PairIdxWidth'(pair);
    plan[offset+PlanLead] = p;
  endtask

  // A tower whose first hit in the span comes late and with another pair than its next hit
  // With C = 3 and every limit 0 to 0, tower 0 holds pair 1 on s to s+5 and tower 1 reports
  // pair 3 on s+3 and pair 1 on s+4.
  task automatic directed_first_pair();
    logic [31:0] words[NumOwned];
    longint start;
    filter_class_e expected[11];
    tower_set_t expected_set[11];
    $display("[tick %0d] directed: first pair of a late tower", tick);
    expected = '{
        FilterNoTrack,
        FilterSingle,
        FilterSingle,
        FilterSingle,
        FilterCrossed,
        FilterCrossed,
        FilterCrossed,
        FilterCrossed,
        FilterAligned,
        FilterSingle,
        FilterNoTrack
    };
    expected_set = '{
        '0,
        towers_of(0),
        towers_of(0),
        towers_of(0),
        towers_of(0, 1),
        towers_of(0, 1),
        towers_of(0, 1),
        towers_of(0, 1),
        towers_of(0, 1),
        towers_of(0),
        '0
    };
    words[0] = {12'd0, 4'd3, 16'(rnd(65536))};
    for (int unsigned k = 0; k < NumDistClasses; k++) words[1+k] = 32'h0000_0000;
    queue_image(ImgStaging, words);
    queue_op(OpCommit);
    drain_queue();

    plan.delete();
    for (int unsigned j = 0; j <= 5; j++) plan_hit(j, 0, 1);
    plan_hit(3, 1, 3);
    plan_hit(4, 1, 1);
    plan_quiet(PlanLead);
    start = tick + 1 + PlanLead;
    for (int offset = -4; offset <= 6; offset++) begin
      want(start, offset, expected[offset+4], expected_set[offset+4]);
    end
    drain_plan();
    run_ticks(SpanLead + 2);
  endtask

  // Both ends of the longest span, with one distance class made always crossed
  // With C = 15, tower 0 hits on s, the last tower on s+15 and tower 1 on s+16. The pair of
  // the first two has min 2 and max 1, and every other limit is open.
  task automatic directed_span_ends();
    logic [31:0] words[NumOwned];
    longint start;
    int unsigned last;
    int unsigned closed;
    last   = NumTowers - 1;
    closed = grid_class(0, last);
    $display("[tick %0d] directed: ends of the longest span", tick);
    if (grid_class(1, last) == closed) $fatal(1, "directed case needs two distance classes");
    words[0] = {12'd0, 4'd15, 16'(rnd(65536))};
    for (int unsigned k = 0; k < NumDistClasses; k++) words[1+k] = 32'h0000_0f00;
    words[1+closed] = 32'h0000_0102;
    queue_image(ImgStaging, words);
    queue_op(OpCommit);
    drain_queue();

    plan.delete();
    plan_hit(0, 0, 5);
    plan_hit(15, last, 5);
    plan_hit(16, 1, 9);
    plan_quiet(PlanLead);
    start = tick + 1 + PlanLead;
    want(start, -16, FilterNoTrack, '0);
    want(start, -15, FilterSingle, towers_of(0));
    want(start, -1, FilterSingle, towers_of(0));
    want(start, 0, FilterCrossed, towers_of(0, last));
    want(start, 1, FilterAligned, towers_of(1, last));
    want(start, 15, FilterAligned, towers_of(1, last));
    want(start, 16, FilterSingle, towers_of(1));
    want(start, 17, FilterNoTrack, '0);
    drain_plan();
    run_ticks(SpanLead + 2);
  endtask

  // Draw and load the image of a phase, by commit or by restore
  task automatic load_phase(int unsigned phase, int unsigned span);
    logic [31:0] words[NumOwned];
    bit restore = phase % 4 == 3;
    string how = restore ? "restore" : "commit";
    words[0] = ctrl_word(span);
    for (int unsigned k = 0; k < NumDistClasses; k++) begin
      words[1+k] = limit_word(limit_kind_e'((phase + k) % NumLimitKinds));
    end
    $display("[tick %0d] phase %0d: %s, C %0d, %0d ticks checked, %0d errors", tick, phase, how,
             span, ticks_checked, errors);
    quiet_bus = 1'b0;
    if (restore) begin
      queue_image(ImgLastGood, words);
      queue_op(OpRestore);
    end else begin
      queue_image(ImgStaging, words);
      queue_op(OpCommit);
      // Now and then go back and forth once, which leaves the staged image in use
      if (phase % 6 == 5) begin
        queue_op(OpRead, ImgLastGood, owned_addr(rnd(NumOwned)));
        queue_op(OpRestore);
        queue_op(OpCommit);
      end
    end
    queue_readback();
    drain_queue();
  endtask

  // Reset in traffic for a few ticks, then watch the first ticks after it
  task automatic reset_in_traffic();
    $display("[tick %0d] reset in traffic, %0d ticks checked, %0d errors", tick, ticks_checked,
             errors);
    op_queue.delete();
    reset_left = rnd_range(1, 4);
    while (reset_left != 0) run_tick();
    resets_in_traffic++;
    quiet_bus = 1'b1;
    run_ticks(SpanLead + 10);
    queue_readback();
    drain_queue();
    quiet_bus = 1'b0;
  endtask

  task automatic print_summary();
    $display("classes seen: no track %0d, single %0d, aligned %0d, crossed %0d", class_ticks[0],
             class_ticks[1], class_ticks[2], class_ticks[3]);
    for (int unsigned k = 0; k < NumDistClasses; k++) begin
      $display("distance class %0d: %0d aligned pairs, crossed on %0d ticks (alone on %0d)", k,
               aligned_pairs[k], crossed_ticks[k], sole_crossed_ticks[k]);
    end
    $display("limit edges: at min %0d, at max %0d, below min %0d, above max %0d",
             edge_hits[EdgeAtMin], edge_hits[EdgeAtMax], edge_hits[EdgeBelowMin],
             edge_hits[EdgeAboveMax]);
    $display("limits: equal and met %0d, inverted %0d", edge_hits[EdgeEqual],
             edge_hits[EdgeInverted]);
    $display("late towers %0d, moved pairs %0d, hits past the span %0d, directed %0d of %0d",
             late_member_ticks, moved_pair_ticks, outside_span_ticks, directed_checked,
             directed_planned);
    $display("reads %0d/%0d/%0d, holes %0d, sample values %0d", reads_checked[0], reads_checked[1],
             reads_checked[2], hole_reads, sample_checks);
    $display("resets in traffic %0d, %0d ticks in reset, %0d classes judged just after",
             resets_in_traffic, reset_ticks_checked, after_reset_checked);
    $display("tower sets: %0d checked, %0d full, %0d across a switch (%0d where the span mattered)",
             sets_checked, full_sets, switch_sets_checked, switch_sets_split);
    $display("vt_l2: %0d ticks, %0d classes checked, %0d skipped at %0d switches, %0d errors",
             tick, ticks_checked, ticks_skipped, switches, errors);
  endtask

  // Coverage goals, checked at the end
  task automatic check_coverage();
    for (int unsigned c = 0; c < NumClasses; c++) begin
      if (class_ticks[c] == 0) fail($sformatf("class %0d never judged", c));
    end
    for (int unsigned k = 0; k < NumDistClasses; k++) begin
      if (aligned_pairs[k] == 0 || crossed_ticks[k] == 0 || sole_crossed_ticks[k] == 0) begin
        fail($sformatf(
             "distance class %0d: %0d aligned pairs, crossed %0d, alone %0d",
             k,
             aligned_pairs[k],
             crossed_ticks[k],
             sole_crossed_ticks[k]
             ));
      end
    end
    for (int unsigned span = 0; span < NumSettle; span++) begin
      if (settle_ticks[span] == 0) fail($sformatf("no pair judged with C %0d", span));
    end
    for (int unsigned e = 0; e < NumEdges; e++) begin
      if (edge_hits[e] == 0) fail($sformatf("limit edge %0d never met", e));
    end
    if (late_member_ticks == 0 || moved_pair_ticks == 0 || outside_span_ticks == 0) begin
      fail("span cases not covered");
    end
    if (full_sets == 0 || switch_sets_checked == 0 || switch_sets_split == 0) begin
      fail($sformatf(
           "tower sets: %0d full, %0d across a switch, %0d where the span mattered",
           full_sets,
           switch_sets_checked,
           switch_sets_split
           ));
    end
    if (directed_checked != directed_planned || directed_planned == 0) begin
      fail($sformatf("%0d of %0d directed classes checked", directed_checked, directed_planned));
    end
    for (int unsigned img = 0; img < NumImages; img++) begin
      if (reads_checked[img] == 0) fail($sformatf("no non-zero read of image %0d", img));
    end
    if (hole_reads == 0 || resets_in_traffic == 0 || after_reset_checked == 0) begin
      fail("reads of holes or checks after a reset not covered");
    end
  endtask

  // Cycle watchdog, also against a bus that never drains
  initial begin
    #(longint'(MaxTicks + 1000) * 10);
    $fatal(1, "watchdog: simulation time ran out");
  end

  initial begin
    int unsigned span_step;
    int unsigned span;

    // Take the simulator's seed unless one is given
    seed = $urandom();
    void'($value$plusargs("seed=%d", seed));
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed);
    $display("vt_l2 testbench: %0d towers on %0d columns, %0d distance classes, seed %0d",
             NumTowers, GridColumns, NumDistClasses, seed);

    // Cross-check the package distance classes
    for (int unsigned i = 0; i < NumTowers; i++) begin
      for (int unsigned j = 0; j < NumTowers; j++) begin
        if (i != j && dist_class(i, j) != grid_class(i, j)) begin
          fail($sformatf(
               "package distance class of towers %0d and %0d is %0d, expected %0d",
               i,
               j,
               dist_class(
                   i, j
               ),
               grid_class(
                   i, j
               )
               ));
        end
      end
    end

    // Clear the scoreboard
    foreach (class_ticks[c]) class_ticks[c] = 0;
    foreach (settle_ticks[s]) settle_ticks[s] = 0;
    foreach (aligned_pairs[k]) begin
      aligned_pairs[k] = 0;
      crossed_ticks[k] = 0;
      sole_crossed_ticks[k] = 0;
    end
    foreach (edge_hits[e]) edge_hits[e] = 0;
    foreach (reads_checked[img]) reads_checked[img] = 0;
    foreach (prim_ring[slot]) begin
      prim_ring[slot] = '0;
      reset_ring[slot] = 1'b1;
      switch_ring[slot] = 1'b0;
      read_due[slot] = 1'b0;
      read_tick[slot] = -1;
      read_word[slot] = '0;
      want_due[slot] = 1'b0;
      want_tick[slot] = -1;
      want_class[slot] = FilterNoTrack;
      want_set[slot] = '0;
      for (int unsigned index = 0; index < NumOwned; index++) begin
        active_ring[slot][index] = reset_word(index);
      end
    end
    for (int unsigned t = 0; t < NumTowers; t++) begin
      track_start[t] = -1;
      track_stop[t] = -2;
      track_change[t] = -1;
      track_pair[t] = 0;
      track_late_pair[t] = 0;
      full_pair[t] = 0;
    end
    model_reset();

    // Reset, then read the defaults back under light traffic
    $display("[tick %0d] reset and defaults", tick);
    reset_left = 3;
    while (reset_left != 0) run_tick();
    queue_readback();
    drain_queue();
    run_ticks(200);

    directed_first_pair();
    directed_span_ends();

    // Phases with a new image each, every settle span once in the first sixteen
    span_step = rnd(NumSettle);
    active_writes = 1'b1;
    for (int unsigned phase = 0; phase < NumPhases; phase++) begin
      span = phase < NumSettle ? (phase * 7 + span_step) % NumSettle : rnd(NumSettle);
      load_phase(phase, span);
      if (phase == ResetPhase) begin
        run_ticks(rnd_range(50, 300));
        reset_in_traffic();
      end
      if (phase == SwitchResetPhase) begin
        queue_op(OpRestore);
        drain_queue();
        run_ticks(rnd(SpanLead));
        reset_in_traffic();
      end
      run_ticks(rnd_range(500, 800));
    end

    active_writes = 1'b0;
    quiet_bus = 1'b1;
    run_ticks(SpanLead + 10);
    check_coverage();

    print_summary();
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "vt_l2 testbench failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
