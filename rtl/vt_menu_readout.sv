// Towers read and window length

`include "vt_assert.svh"

module vt_menu_readout
  import vt_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             req_i,
    input  readout_scope_e                   scope_i,
    input  tower_set_t                       tower_set_i,
    input  readout_cfg_t                     readout_cfg_i,
    output logic                             req_o,
    output tower_set_t                       tower_read_o,
    output logic           [WindowWidth-1:0] window_len_o
);

  localparam int unsigned ReadoutStages = 3;
  localparam int unsigned ProductWidth = TowerCountWidth + TowerStepWidth;
  localparam int unsigned SumWidth = ((ProductWidth > WindowWidth) ? ProductWidth : WindowWidth) + 1;

  typedef logic [TowerCountWidth-1:0] count_t;
  typedef logic [ProductWidth-1:0] product_t;
  typedef logic [SumWidth-1:0] sum_t;
  typedef logic [WindowWidth-1:0] window_t;

  `VT_ASSERT_INIT(CountFitsTowers, (1 << TowerCountWidth) > NumTowers)

  // Grow the set by the neighbours of its towers
  // Neighbours are symmetric, so a tower is next to the set when its own neighbours meet it.
  tower_set_t grown;

  for (genvar tower = 0; tower < NumTowers; tower++) begin : gen_grow
    localparam tower_set_t Near = tower_neighbours(tower);

    assign grown[tower] = tower_set_i[tower] || (tower_set_i & Near) != '0;
  end

  // Select the towers by scope and mask the disabled ones
  tower_set_t chosen;
  tower_set_t read_s1_d;
  tower_set_t read_s1_q;
  logic req_s1_q;

  always_comb begin
    unique case (scope_i)
      ScopeEnabled:    chosen = '1;
      ScopeSet:        chosen = tower_set_i;
      ScopeNeighbours: chosen = grown;
      ScopeNone:       chosen = '0;
      default:         chosen = '0;
    endcase
  end

  assign read_s1_d = req_i ? chosen & readout_cfg_i.tower_enable : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_s1_q  <= 1'b0;
      read_s1_q <= '0;
    end else begin
      req_s1_q  <= req_i;
      read_s1_q <= read_s1_d;
    end
  end

  // Count the towers read
  count_t count_s2_q;
  tower_set_t read_s2_q;
  logic req_s2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_s2_q   <= 1'b0;
      read_s2_q  <= '0;
      count_s2_q <= '0;
    end else begin
      req_s2_q   <= req_s1_q;
      read_s2_q  <= read_s1_q;
      count_s2_q <= count_t'($countones(read_s1_q));
    end
  end

  // Multiply by the step and raise the base to the minimum
  window_t base_s3_d;
  window_t base_s3_q;
  product_t product_s3_q;
  tower_set_t read_s3_q;
  logic req_s3_q;

  assign base_s3_d = (readout_cfg_i.window_len < window_t'(MinWindow)) ? window_t'(MinWindow) :
      readout_cfg_i.window_len;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_s3_q     <= 1'b0;
      read_s3_q    <= '0;
      base_s3_q    <= '0;
      product_s3_q <= '0;
    end else begin
      req_s3_q     <= req_s2_q;
      read_s3_q    <= read_s2_q;
      base_s3_q    <= base_s3_d;
      product_s3_q <= product_t'(count_s2_q) * product_t'(readout_cfg_i.tower_step);
    end
  end

  // Add and saturate
  // The sum leaves unregistered, because the slot register that takes it closes this stage.
  sum_t sum;
  logic saturate;

  assign sum = sum_t'(base_s3_q) + sum_t'(product_s3_q);
  assign saturate = sum > sum_t'(MaxWindow);

  assign req_o = req_s3_q;
  assign tower_read_o = read_s3_q;
  assign window_len_o = !req_s3_q ? '0 : saturate ? window_t'(MaxWindow) : window_t'(sum);

  // Check the outputs
  `VT_ASSERT(QuietWithoutRequest, !req_o |-> tower_read_o == '0 && window_len_o == '0)
  `VT_ASSERT(WindowAtLeastMin, req_o |-> window_len_o >= window_t'(MinWindow))
  `VT_ASSERT(RequestCarried, req_i |-> ##ReadoutStages req_o)
  `VT_ASSERT(OutputsKnown, !$isunknown({req_o, tower_read_o, window_len_o}))

  `VT_COVER(ScopeEnabledOnRequest, req_i && scope_i == ScopeEnabled)
  `VT_COVER(ScopeSetOnRequest, req_i && scope_i == ScopeSet)
  `VT_COVER(ScopeNeighboursOnRequest, req_i && scope_i == ScopeNeighbours)
  `VT_COVER(ScopeNoneOnRequest, req_i && scope_i == ScopeNone)
  `VT_COVER(EmptySetUnderSetScope,
            req_i && scope_i inside {ScopeSet, ScopeNeighbours} && tower_set_i == '0)
  `VT_COVER(DisabledTowerInSet, req_i && (tower_set_i & ~readout_cfg_i.tower_enable) != '0)
  `VT_COVER(NothingRead, req_o && tower_read_o == '0)
  `VT_COVER(EveryTowerRead, req_o && tower_read_o == '1)
  `VT_COVER(WindowSaturated, req_s3_q && saturate)

  // Check each stage against the inputs it was given
  // These copies of the inputs exist for the checks only.
`ifndef SYNTHESIS
  // Set and every tower next to it, from the grid
  function automatic tower_set_t plain_grow(tower_set_t towers);
    tower_set_t grown_towers;
    grown_towers = '0;
    for (int unsigned tower = 0; tower < NumTowers; tower++) begin
      for (int unsigned other = 0; other < NumTowers; other++) begin
        int column_step;
        int row_step;
        column_step = int'(other % GridColumns) - int'(tower % GridColumns);
        row_step = int'(other / GridColumns) - int'(tower / GridColumns);
        if (towers[tower] && column_step >= -1 && column_step <= 1 && row_step >= -1 &&
            row_step <= 1) begin
          grown_towers[other] = 1'b1;
        end
      end
    end
    return grown_towers;
  endfunction

  readout_scope_e scope_s1_q;
  tower_set_t set_s1_q;
  tower_set_t enable_s1_q;
  window_t length_s3_q;
  logic [TowerStepWidth-1:0] step_s3_q;
  int unsigned expected_window;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scope_s1_q  <= ScopeEnabled;
      set_s1_q    <= '0;
      enable_s1_q <= '0;
      length_s3_q <= '0;
      step_s3_q   <= '0;
    end else begin
      scope_s1_q  <= scope_i;
      set_s1_q    <= tower_set_i;
      enable_s1_q <= readout_cfg_i.tower_enable;
      length_s3_q <= readout_cfg_i.window_len;
      step_s3_q   <= readout_cfg_i.tower_step;
    end
  end

  assign expected_window = accept_window(
      int'(length_s3_q), int'(step_s3_q), $countones(tower_read_o)
  );

  `VT_ASSERT(ReadOnlyEnabled, (read_s1_q & ~enable_s1_q) == '0)
  `VT_ASSERT(NoneReadsNothing, req_s1_q && scope_s1_q == ScopeNone |-> read_s1_q == '0)
  `VT_ASSERT(EnabledReadsEnables,
             req_s1_q && scope_s1_q == ScopeEnabled |-> read_s1_q == enable_s1_q)
  `VT_ASSERT(SetAlwaysRead,
             req_s1_q && scope_s1_q != ScopeNone |-> (set_s1_q & enable_s1_q & ~read_s1_q) == '0)
  `VT_ASSERT(SetScopeStaysInSet,
             req_s1_q && scope_s1_q == ScopeSet |-> (read_s1_q & ~set_s1_q) == '0)
  `VT_ASSERT(NeighboursRead, req_s1_q && scope_s1_q == ScopeNeighbours |-> read_s1_q == (plain_grow(
                             set_s1_q) & enable_s1_q))
  `VT_ASSERT(WindowFromCount, req_o |-> int'(window_len_o) == expected_window)

  `VT_COVER(NeighboursAdded,
            req_s1_q && scope_s1_q == ScopeNeighbours && (read_s1_q & ~set_s1_q) != '0)
  `VT_COVER(ShortWindowRaised, req_o && length_s3_q < window_t'(MinWindow))
`endif

endmodule
