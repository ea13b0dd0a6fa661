// Menu decision pipeline

`include "vt_assert.svh"

module vt_menu_engine
  import vt_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  cond_t                             cond_i,
    input  logic                              form_i,
    input  logic                              pile_req_i,
    input  logic                              cfg_dead_i,
    input  logic                              map_err_i,
    input  code_t         [NumTableWords-1:0] table_i,
    input  engine_ctrl_t  [   NumEngines-1:0] engine_i,
    input  logic                              restart_i,
    input  filter_class_e                     filter_class_i,
    input  sample_t                           sample_value_i,
    input  tower_set_t                        tower_set_i,
    input  readout_cfg_t                      readout_cfg_i,
    output menu_slot_t                        slot_o,
    output logic                              select_o,
    output engine_t                           select_engine_o,
    output logic                              ring_read_o,
    output logic                              busy_o,
    output logic                              table_derr_o
);

  // Place the stages in ticks after the request tick
  localparam int unsigned DecisionTick = 4;
  localparam int unsigned SlotTick = RequestToAccept - 1;
  localparam int unsigned DelayStages = SlotTick - DecisionTick;
  localparam int unsigned FilterStage = FilterClassTick - DecisionTick;
  localparam int unsigned ReadoutStages = 3;
  localparam int unsigned ReadoutStage = FilterStage + ReadoutStages + 1;

  // Split the word index between the two lookup stages
  localparam int unsigned WordIndexWidth = $clog2(NumTableWords);
  localparam int unsigned GroupIndexWidth = 3;
  localparam int unsigned NumGroups = 1 << GroupIndexWidth;
  localparam int unsigned MemberIndexWidth = WordIndexWidth - GroupIndexWidth;
  localparam int unsigned EntryWidth = DataWidth / 2;

  typedef logic [GroupIndexWidth-1:0] group_index_t;
  typedef logic [MemberIndexWidth-1:0] member_index_t;
  typedef logic [PrescaleWidth-1:0] prescale_t;
  typedef logic [DataWidth-1:0] data_t;
  typedef logic [CheckWidth-1:0] syndrome_t;
  typedef logic [FilterMaskWidth-1:0] filter_mask_t;

  // Carry the request flags through every stage
  typedef struct packed {
    logic req;
    logic pile_req;
    logic cfg_dead;
    logic map_err;
  } flags_t;

  `VT_ASSERT_INIT(EntriesFillWord, EntryWidth == NumEngines)
  `VT_ASSERT_INIT(IndexFitsCond, WordIndexWidth + 1 == CondWidth)
  `VT_ASSERT_INIT(DelayFits, DecisionTick < SlotTick)
  `VT_ASSERT_INIT(FilterInsideDelay, DecisionTick <= FilterClassTick && FilterStage < DelayStages)
  `VT_ASSERT_INIT(ReadoutInsideDelay, ReadoutStage <= DelayStages)

  flags_t form_flags;

  always_comb begin
    form_flags = '0;
    form_flags.req = form_i;
    form_flags.pile_req = pile_req_i;
    form_flags.cfg_dead = cfg_dead_i;
    form_flags.map_err = map_err_i;
  end

  // Narrow the table to one word per group and form each word's syndrome
  member_index_t member_index;
  code_t [NumGroups-1:0] group_word_d;
  // The encoder's copy of the data bits is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  code_t [NumGroups-1:0] group_check;
  /* verilator lint_on UNUSEDSIGNAL */
  data_t [NumGroups-1:0] group_data_q;
  syndrome_t [NumGroups-1:0] group_syndrome_d;
  syndrome_t [NumGroups-1:0] group_syndrome_q;
  group_index_t group_index_q;
  logic odd_entry_q;
  flags_t lookup_flags_q;

  assign member_index = cond_i[MemberIndexWidth:1];

  always_comb begin
    for (int unsigned group = 0; group < NumGroups; group++) begin
      group_word_d[group] = table_i[{group_index_t'(group), member_index}];
    end
  end

  for (genvar group = 0; group < NumGroups; group++) begin : gen_group
    vt_secded_enc u_encode (
        .data_i(group_word_d[group][DataWidth-1:0]),
        .code_o(group_check[group])
    );

    assign group_syndrome_d[group] = group_word_d[group][CodeWidth-1:DataWidth] ^
        group_check[group][CodeWidth-1:DataWidth];
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned group = 0; group < NumGroups; group++) begin
      group_data_q[group] <= group_word_d[group][DataWidth-1:0];
      group_syndrome_q[group] <= group_syndrome_d[group];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_index_q <= '0;
      odd_entry_q <= 1'b0;
      lookup_flags_q <= '0;
    end else begin
      group_index_q <= cond_i[CondWidth-1-:GroupIndexWidth];
      odd_entry_q <= cond_i[0];
      lookup_flags_q <= form_flags;
    end
  end

  // Pick the word, correct it and take the entry
  data_t table_word;
  syndrome_t table_syndrome;
  data_t table_flip;
  data_t table_data;
  logic table_single;
  logic table_double;
  engine_set_t engine_set_d;
  engine_set_t engine_set_q;
  logic table_err_q;
  logic table_derr_q;
  flags_t set_flags_q;

  assign table_word = group_data_q[group_index_q];
  assign table_syndrome = group_syndrome_q[group_index_q];

  // Decode the syndrome as the check bits of an all-zero data word
  // The syndrome is formed a tick earlier, so the decoder sees a word whose syndrome is
  // the table word's own and returns the bits to flip as its data.
  vt_secded_dec u_decode (
      .code_i  ({table_syndrome, data_t'(0)}),
      .data_o  (table_flip),
      .single_o(table_single),
      .double_o(table_double)
  );

  assign table_data = table_word ^ table_flip;

  assign engine_set_d = odd_entry_q ? table_data[DataWidth-1-:EntryWidth] :
      table_data[EntryWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_set_q <= '0;
      table_err_q  <= 1'b0;
      table_derr_q <= 1'b0;
      set_flags_q  <= '0;
    end else begin
      engine_set_q <= engine_set_d;
      table_err_q  <= table_double;
      table_derr_q <= lookup_flags_q.req && table_double;
      set_flags_q  <= lookup_flags_q;
    end
  end

  // Mask inhibited engines and grant the lowest
  engine_set_t candidates;
  engine_set_t grant_d;
  engine_set_t grant_q;
  prescale_t prescale_d;
  prescale_t prescale_q;
  mode_t mode_d;
  mode_t mode_q;
  filter_mask_t filter_mask_d;
  filter_mask_t filter_mask_q;
  logic [$bits(readout_scope_e)-1:0] scope_bits;
  readout_scope_e scope_d;
  readout_scope_e scope_q;
  logic grant_err_q;
  flags_t grant_flags_q;

  always_comb begin
    logic taken;
    taken = 1'b0;
    for (int unsigned engine = 0; engine < NumEngines; engine++) begin
      candidates[engine] = engine_set_q[engine] && !engine_i[engine].inhibit;
      grant_d[engine] = set_flags_q.req && candidates[engine] && !taken;
      taken = taken || candidates[engine];
    end
  end

  always_comb begin
    prescale_d = '0;
    mode_d = '0;
    filter_mask_d = '0;
    scope_bits = '0;
    for (int unsigned engine = 0; engine < NumEngines; engine++) begin
      prescale_d |= grant_d[engine] ? engine_i[engine].prescale : '0;
      mode_d |= grant_d[engine] ? engine_i[engine].mode : '0;
      filter_mask_d |= grant_d[engine] ? engine_i[engine].filter_mask : '0;
      scope_bits |= grant_d[engine] ? engine_i[engine].scope : '0;
    end
    scope_d = readout_scope_e'(scope_bits);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= '0;
      prescale_q <= '0;
      mode_q <= '0;
      filter_mask_q <= '0;
      scope_q <= ScopeEnabled;
      grant_err_q <= 1'b0;
      grant_flags_q <= '0;
    end else begin
      grant_q <= grant_d;
      prescale_q <= prescale_d;
      mode_q <= mode_d;
      filter_mask_q <= filter_mask_d;
      scope_q <= scope_d;
      grant_err_q <= table_err_q;
      grant_flags_q <= set_flags_q;
    end
  end

  // Count the selection in the granted engine
  prescale_t [NumEngines-1:0] count_q;
  logic [NumEngines-1:0] at_limit;
  logic pass;
  engine_t engine_number;

  always_comb begin
    for (int unsigned engine = 0; engine < NumEngines; engine++) begin
      at_limit[engine] = count_q[engine] == prescale_q;
    end
  end

  assign pass = (grant_q & at_limit) != '0;

  for (genvar engine = 0; engine < NumEngines; engine++) begin : gen_prescaler
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[engine] <= '0;
      end else if (restart_i) begin
        count_q[engine] <= '0;
      end else if (grant_q[engine]) begin
        count_q[engine] <= at_limit[engine] ? '0 : count_q[engine] + 1'b1;
      end
    end
  end

  // Encode the granted engine
  always_comb begin
    engine_number = '0;
    for (int unsigned engine = 0; engine < NumEngines; engine++) begin
      engine_number |= grant_q[engine] ? engine_t'(engine) : '0;
    end
  end

  // Assemble the decision
  menu_slot_t decision_d;

  always_comb begin
    decision_d = '0;
    decision_d.req = grant_flags_q.req;
    decision_d.pass = pass;
    decision_d.engine = engine_number;
    decision_d.mode = mode_q;
    decision_d.ecc_err = grant_flags_q.req && (grant_flags_q.map_err || grant_err_q);
    decision_d.cfg_dead = grant_flags_q.cfg_dead;
    decision_d.pile_req = grant_flags_q.pile_req;
  end

  // Carry the decision and the selection to the slot tick
  // A selection is a granted engine before the prescaler, so it is kept apart from pass.
  menu_slot_t [DelayStages:0] slot_q;
  logic [DelayStages:0] select_q;
  filter_mask_t [FilterStage:0] filter_mask_pipe_q;
  readout_scope_e [FilterStage:0] scope_pipe_q;
  menu_slot_t gated;
  menu_slot_t read_filled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q             <= '0;
      select_q           <= '0;
      filter_mask_pipe_q <= '0;
      scope_pipe_q       <= {(FilterStage + 1) {ScopeEnabled}};
    end else begin
      slot_q[0]             <= decision_d;
      select_q[0]           <= grant_q != '0;
      filter_mask_pipe_q[0] <= filter_mask_q;
      scope_pipe_q[0]       <= scope_q;
      for (int unsigned stage = 1; stage <= DelayStages; stage++) begin
        if (stage == FilterStage + 1) begin
          slot_q[stage] <= gated;
        end else if (stage == ReadoutStage) begin
          slot_q[stage] <= read_filled;
        end else begin
          slot_q[stage] <= slot_q[stage-1];
        end
        select_q[stage] <= select_q[stage-1];
      end
      for (int unsigned stage = 1; stage <= FilterStage; stage++) begin
        filter_mask_pipe_q[stage] <= filter_mask_pipe_q[stage-1];
        scope_pipe_q[stage]       <= scope_pipe_q[stage-1];
      end
    end
  end

  // Judge the passing request against its filter class
  // The class of a request formed on tick T arrives on tick T + FilterClassTick, while the
  // decision sits in stage FilterStage.
  vt_menu_gate u_gate (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .slot_i        (slot_q[FilterStage]),
      .filter_mask_i (filter_mask_pipe_q[FilterStage]),
      .filter_class_i(filter_class_i),
      .sample_value_i(sample_value_i),
      .restart_i     (restart_i),
      .slot_o        (gated)
  );

  // Work out the towers read and the window in the spare ticks after the filter stage
  logic read_req;
  tower_set_t tower_read;
  logic [WindowWidth-1:0] window_len;

  vt_menu_readout u_readout (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (slot_q[FilterStage].req),
      .scope_i      (scope_pipe_q[FilterStage]),
      .tower_set_i  (tower_set_i),
      .readout_cfg_i(readout_cfg_i),
      .req_o        (read_req),
      .tower_read_o (tower_read),
      .window_len_o (window_len)
  );

  always_comb begin
    read_filled = slot_q[ReadoutStage-1];
    read_filled.tower_read = tower_read;
    read_filled.window_len = window_len;
  end

  // Present the slot
  assign slot_o = slot_q[DelayStages];
  assign select_o = select_q[DelayStages];
  assign select_engine_o = slot_q[DelayStages].engine;
  assign ring_read_o = slot_q[DelayStages-1].req;
  assign table_derr_o = table_derr_q;

  // Flag every request still between formation and the slot
  logic [RequestToAccept-1:0] in_flight;
  logic busy_q;

  always_comb begin
    in_flight = '0;
    in_flight[0] = form_i;
    in_flight[1] = lookup_flags_q.req;
    in_flight[2] = set_flags_q.req;
    in_flight[3] = grant_flags_q.req;
    for (int unsigned stage = 0; stage <= DelayStages; stage++) begin
      in_flight[DecisionTick+stage] = slot_q[stage].req;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= in_flight != '0;
    end
  end

  assign busy_o = busy_q;

  // Check the pipeline invariants
  `VT_ASSERT_INIT(InFlightCoversBudget, DecisionTick + DelayStages + 1 == RequestToAccept)
  `VT_ASSERT(GrantOneHot, $onehot0(grant_q))
  `VT_ASSERT(GrantNeedsRequest, grant_q != '0 |-> grant_flags_q.req)
  `VT_ASSERT(PassNeedsRequest, slot_o.pass |-> slot_o.req)
  `VT_ASSERT(RequestNotDead, slot_o.req |-> !slot_o.cfg_dead && slot_o.pile_req)
  `VT_ASSERT(RestartWhenQuiet, restart_i |-> !busy_o && !form_i)
  `VT_ASSERT(SlotAfterFormation, form_i |-> ##SlotTick slot_o.req)
  `VT_ASSERT(SelectNeedsRequest, select_o |-> slot_o.req)
  `VT_ASSERT(PassNeedsSelect, slot_o.pass |-> select_o)
  `VT_ASSERT(EngineOnlyWhenSelected, !select_o |-> select_engine_o == '0)
  `VT_ASSERT(ReadoutAligned, read_req == slot_q[ReadoutStage-1].req)
  `VT_ASSERT(ScopeOnlyWithGrant, grant_q == '0 |-> scope_q == ScopeEnabled)
  `VT_ASSERT(SlotReadoutWithRequest,
             !slot_o.req |-> slot_o.tower_read == '0 && slot_o.window_len == '0)
  `VT_ASSERT(SlotWindowAtLeastMin, slot_o.req |-> slot_o.window_len >= WindowWidth'(MinWindow))
  `VT_COVER(RequestEveryTick, in_flight == '1)
  `VT_COVER(EmptyCandidates, set_flags_q.req && engine_set_q != '0 && candidates == '0)
  `VT_COVER(TableSingleError, lookup_flags_q.req && table_single)
  `VT_COVER(TableDoubleError, table_derr_o)
  `VT_COVER(PrescaledPass, pass && prescale_q != '0)
  `VT_COVER(SelectWithoutPass, select_o && !slot_o.pass)

  // Follow a request of scope none to its slot
`ifndef SYNTHESIS
  localparam int unsigned ReadToSlot = DelayStages - FilterStage;

  logic none_at_filter;

  assign none_at_filter = slot_q[FilterStage].req && scope_pipe_q[FilterStage] == ScopeNone;

  `VT_ASSERT(SlotNoneReadsNothing, none_at_filter |-> ##ReadToSlot slot_o.tower_read == '0)
`endif

endmodule
