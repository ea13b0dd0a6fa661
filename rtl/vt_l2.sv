// Track-direction filter

`include "vt_assert.svh"

module vt_l2
  import vt_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  cfg_bus_t      cfg_i,
    output code_t         cfg_rdata_o,
    input  trk_prim_t     trk_prim_i,
    output filter_class_e filter_class_o,
    output tower_set_t    tower_set_o,
    output sample_t       sample_value_o,
    output img_flags_t    upset_o
);

  localparam int unsigned WindowTicks = MaxSettle + 1;
  localparam int unsigned ClassTick = RequestTick + FilterClassTick;
  localparam int unsigned NumStages = ClassTick - PrimOutTick - MaxSettle;
  localparam l2_ctrl_t DefinedCtrl = '{reserved: '0, settle: '1, sample : '1};
  localparam l2_limit_t DefinedLimit = '{
      reserved_12: '0,
      max_diff: '1,
      reserved_4: '0,
      min_diff: '1
  };

  typedef logic [PairIdxWidth-1:0] pair_idx_t;
  typedef logic [NumTowers-1:0] tower_vec_t;
  typedef logic [NumTowerPairs-1:0] pair_vec_t;

  // Number the tower pairs, lower tower first
  function automatic int unsigned pair_index(int unsigned tower_a, int unsigned tower_b);
    return tower_a * (2 * NumTowers - tower_a - 1) / 2 + tower_b - tower_a - 1;
  endfunction

  // Image words
  l2_ctrl_t ctrl_active;
  l2_limit_t [NumDistClasses-1:0] limit_active;
  code_t limit_read_word;
  img_flags_t limit_disagree;
  img_flags_t ctrl_disagree;

  vt_img_bank #(
      .NumWords      (NumDistClasses),
      .BaseAddr      (ImgL2LimitBase),
      .DefinedBits   (DefinedLimit),
      .ResetValue    (DefaultL2Limit),
      .ReadRegistered(1'b0)
  ) u_limit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .other_rdata_i('0),
      .cfg_rdata_o  (limit_read_word),
      .active_o     (limit_active),
      .disagree_o   (limit_disagree)
  );

  vt_img_bank #(
      .NumWords   (1),
      .BaseAddr   (ImgL2Ctrl),
      .DefinedBits(DefinedCtrl),
      .ResetValue (DefaultL2Ctrl)
  ) u_ctrl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .other_rdata_i(limit_read_word),
      .cfg_rdata_o  (cfg_rdata_o),
      .active_o     (ctrl_active),
      .disagree_o   (ctrl_disagree)
  );

  // Register the copy disagreement of every image
  img_flags_t upset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upset_q <= '0;
    end else begin
      upset_q <= limit_disagree | ctrl_disagree;
    end
  end

  assign upset_o = upset_q;

  assign sample_value_o = ctrl_active.sample;

  // Primitive history, newest first
  // Stage registers after it are named by the tick after the request's aligned tick a.
  // The first pairs are kept one tick longer than the tower vectors, because the pair
  // select reads them a stage after the first ticks are chosen.
  tower_vec_t [WindowTicks-1:0] tower_hist_q;
  pair_idx_t [WindowTicks:0][NumTowers-1:0] pair_hist_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tower_hist_q <= '0;
      pair_hist_q  <= '0;
    end else begin
      tower_hist_q <= {tower_hist_q[WindowTicks-2:0], trk_prim_i.tower};
      pair_hist_q  <= {pair_hist_q[WindowTicks-1:0], trk_prim_i.first_pair};
    end
  end

  // Choose the first tick of every tower inside the span
  // On this tick history entry WindowTicks - 1 - j holds aligned tick a + j.
  logic [WindowTicks-1:0] in_span;
  logic [NumTowers-1:0][WindowTicks-1:0] first_tick_s28_d, first_tick_s28_q;

  always_comb begin
    for (int unsigned tick = 0; tick < WindowTicks; tick++) begin
      in_span[tick] = tick <= ctrl_active.settle;
    end
  end

  always_comb begin
    for (int unsigned tower = 0; tower < NumTowers; tower++) begin
      logic seen;
      seen = 1'b0;
      for (int unsigned tick = 0; tick < WindowTicks; tick++) begin
        logic fires;
        fires = tower_hist_q[WindowTicks-1-tick][tower] && in_span[tick];
        first_tick_s28_d[tower][tick] = fires && !seen;
        seen = seen || fires;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_tick_s28_q <= '0;
    end else begin
      first_tick_s28_q <= first_tick_s28_d;
    end
  end

  // Take the first pair of every tower in the set
  // The history has shifted once since the select, so tick a + j sits at entry WindowTicks - j.
  tower_vec_t in_set_s29_d, in_set_s29_q;
  pair_idx_t [NumTowers-1:0] first_pair_s29_d, first_pair_s29_q;

  always_comb begin
    for (int unsigned tower = 0; tower < NumTowers; tower++) begin
      in_set_s29_d[tower] = |first_tick_s28_q[tower];
      first_pair_s29_d[tower] = '0;
      for (int unsigned tick = 0; tick < WindowTicks; tick++) begin
        first_pair_s29_d[tower] |=
            first_tick_s28_q[tower][tick] ? pair_hist_q[WindowTicks-tick][tower] : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_set_s29_q     <= '0;
      first_pair_s29_q <= '0;
    end else begin
      in_set_s29_q     <= in_set_s29_d;
      first_pair_s29_q <= first_pair_s29_d;
    end
  end

  // Test every pair against the limits of its distance class
  pair_vec_t both_in_set;
  pair_vec_t crossed_s30_d, crossed_s30_q;
  logic set_any_s30_q;
  logic set_many_s30_q;

  for (genvar tower_a = 0; tower_a < NumTowers; tower_a++) begin : gen_tower
    for (genvar tower_b = tower_a + 1; tower_b < NumTowers; tower_b++) begin : gen_pair
      localparam int unsigned Pair = pair_index(tower_a, tower_b);
      localparam int unsigned Distance = dist_class(tower_a, tower_b);

      pair_idx_t first_a;
      pair_idx_t first_b;
      pair_idx_t diff;
      pair_idx_t min_diff;
      pair_idx_t max_diff;
      logic aligned;

      assign first_a = first_pair_s29_q[tower_a];
      assign first_b = first_pair_s29_q[tower_b];
      assign diff = (first_a > first_b) ? first_a - first_b : first_b - first_a;
      assign min_diff = limit_active[Distance].min_diff;
      assign max_diff = limit_active[Distance].max_diff;
      assign aligned = diff >= min_diff && diff <= max_diff;
      assign both_in_set[Pair] = in_set_s29_q[tower_a] && in_set_s29_q[tower_b];
      assign crossed_s30_d[Pair] = both_in_set[Pair] && !aligned;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crossed_s30_q  <= '0;
      set_any_s30_q  <= 1'b0;
      set_many_s30_q <= 1'b0;
    end else begin
      crossed_s30_q  <= crossed_s30_d;
      set_any_s30_q  <= |in_set_s29_q;
      set_many_s30_q <= |both_in_set;
    end
  end

  // Gather the pair results
  logic crossed_s31_q;
  logic set_any_s31_q;
  logic set_many_s31_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crossed_s31_q  <= 1'b0;
      set_any_s31_q  <= 1'b0;
      set_many_s31_q <= 1'b0;
    end else begin
      crossed_s31_q  <= |crossed_s30_q;
      set_any_s31_q  <= set_any_s30_q;
      set_many_s31_q <= set_many_s30_q;
    end
  end

  // Carry the set beside its class
  tower_vec_t in_set_s30_q, in_set_s31_q, tower_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_set_s30_q <= '0;
      in_set_s31_q <= '0;
      tower_set_q  <= '0;
    end else begin
      in_set_s30_q <= in_set_s29_q;
      in_set_s31_q <= in_set_s30_q;
      tower_set_q  <= in_set_s31_q;
    end
  end

  assign tower_set_o = tower_set_q;

  // Classify the set
  filter_class_e filter_class_d, filter_class_q;

  always_comb begin
    if (crossed_s31_q) begin
      filter_class_d = FilterCrossed;
    end else if (set_many_s31_q) begin
      filter_class_d = FilterAligned;
    end else if (set_any_s31_q) begin
      filter_class_d = FilterSingle;
    end else begin
      filter_class_d = FilterNoTrack;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filter_class_q <= FilterNoTrack;
    end else begin
      filter_class_q <= filter_class_d;
    end
  end

  assign filter_class_o = filter_class_q;

  // Unused fields
  logic unused_fields;
  logic [NumDistClasses-1:0] unused_limit_bits;

  for (genvar distance = 0; distance < NumDistClasses; distance++) begin : gen_unused
    assign unused_limit_bits[distance] =
        ^{limit_active[distance].reserved_12, limit_active[distance].reserved_4};
  end

  assign unused_fields = ^{trk_prim_i.stale_layers, ctrl_active.reserved, unused_limit_bits};

  // Check the stage count and the pair numbering
  `VT_ASSERT_INIT(StagesFitBudget, NumStages == 6)
  `VT_ASSERT_INIT(PairsNumbered, pair_index(NumTowers - 2, NumTowers - 1) == NumTowerPairs - 1)

  // Check the first ticks and the pipeline
  for (genvar tower = 0; tower < NumTowers; tower++) begin : gen_tower_check
    `VT_ASSERT(FirstTickOneHot, $onehot0(first_tick_s28_q[tower]))
    `VT_ASSERT(FirstTickInSpan, (first_tick_s28_d[tower] & ~in_span) == '0)
  end
  `VT_ASSERT(CrossedNeedsTwo, crossed_s30_q != '0 |-> set_many_s30_q)
  `VT_ASSERT(OutputsKnown, !$isunknown({filter_class_o, tower_set_o, sample_value_o, cfg_rdata_o}))
  `VT_ASSERT(EmptySetNoTrack, (tower_set_o == '0) == (filter_class_o == FilterNoTrack))
  `VT_ASSERT(OneTowerOneClass, $onehot(tower_set_o) == (filter_class_o == FilterSingle))

  `VT_COVER(ClassNoTrack, filter_class_o == FilterNoTrack)
  `VT_COVER(ClassSingle, filter_class_o == FilterSingle)
  `VT_COVER(ClassAligned, filter_class_o == FilterAligned)
  `VT_COVER(ClassCrossed, filter_class_o == FilterCrossed)

  // Check the set against the span and cover its corners
  // The span vector and the record of crossed distance classes exist for these checks only.
`ifndef SYNTHESIS
  // Mark the pairs of one distance class
  function automatic pair_vec_t class_pairs(int unsigned distance);
    pair_vec_t pairs;
    pairs = '0;
    for (int unsigned tower_a = 0; tower_a < NumTowers; tower_a++) begin
      for (int unsigned tower_b = tower_a + 1; tower_b < NumTowers; tower_b++) begin
        pairs[pair_index(tower_a, tower_b)] = dist_class(tower_a, tower_b) == distance;
      end
    end
    return pairs;
  endfunction

  localparam int unsigned SpanAge = NumStages - 1;

  tower_vec_t span_towers;
  logic span_empty;
  logic span_single;
  logic late_first_tick;
  logic [NumDistClasses-1:0] inverted_in_use;
  logic [NumDistClasses-1:0] crossed_at_distance;
  logic [NumDistClasses-1:0] crossed_seen_q;

  always_comb begin
    span_towers = '0;
    late_first_tick = 1'b0;
    for (int unsigned tick = 0; tick < WindowTicks; tick++) begin
      span_towers |= in_span[tick] ? tower_hist_q[WindowTicks-1-tick] : '0;
    end
    for (int unsigned tower = 0; tower < NumTowers; tower++) begin
      late_first_tick |= first_tick_s28_d[tower][WindowTicks-1:1] != '0;
    end
  end

  assign span_empty  = span_towers == '0;
  assign span_single = $onehot(span_towers);

  for (genvar distance = 0; distance < NumDistClasses; distance++) begin : gen_distance
    localparam pair_vec_t ClassPairs = class_pairs(distance);

    assign inverted_in_use[distance] =
        limit_active[distance].min_diff > limit_active[distance].max_diff &&
        (both_in_set & ClassPairs) != '0;
    assign crossed_at_distance[distance] = (crossed_s30_q & ClassPairs) != '0;

    `VT_ASSERT_INIT(ClassOnGrid, ClassPairs != '0)
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crossed_seen_q <= '0;
    end else begin
      crossed_seen_q <= crossed_seen_q | crossed_at_distance;
    end
  end

  `VT_ASSERT(SetMatchesSpan, 1'b1 |=> in_set_s29_d == $past(span_towers))
  `VT_ASSERT(NoTowerNoTrack, span_empty |-> ##SpanAge filter_class_o == FilterNoTrack)
  `VT_ASSERT(TowerGivesTrack, !span_empty |-> ##SpanAge filter_class_o != FilterNoTrack)
  `VT_ASSERT(OneTowerSingle, span_single |-> ##SpanAge filter_class_o == FilterSingle)
  `VT_ASSERT(SingleNeedsOneTower, !span_single |-> ##SpanAge filter_class_o != FilterSingle)
  `VT_ASSERT(SetLeavesWithClass, 1'b1 |-> ##SpanAge tower_set_o == $past(span_towers, SpanAge))

  `VT_COVER(InvertedLimitInUse, inverted_in_use != '0)
  `VT_COVER(SetOverSpan, late_first_tick)
  `VT_COVER(CrossedAtEveryDistance, crossed_seen_q == '1)
`endif

endmodule
