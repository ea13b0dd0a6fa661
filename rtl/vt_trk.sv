// Tracker tower coincidence

`include "vt_assert.svh"

module vt_trk
  import vt_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  cfg_bus_t                     cfg_i,
    output code_t                        cfg_rdata_o,
    input  logic       [NumTrkLines-1:0] line_i,
    input  logic       [NumTrkLines-1:0] stale_i,
    output trk_prim_t                    trk_prim_o,
    output img_flags_t                   upset_o
);

  localparam int unsigned RunLenMin = 2;
  localparam int unsigned RunLenMax = 4;
  localparam int unsigned PadStages = PrimOutTick - InOutTick - 2;
  localparam trk_ctrl_t DefinedWord = '{reserved: '0, run_len: '1, or_mode: '1, layer_mask: '1};

  typedef logic [NumTowers-1:0][NumPairs-1:0] pair_vec_t;

  // Tower settings
  trk_ctrl_t [NumTowers-1:0] tower_ctrl;
  img_flags_t tower_disagree;

  // Datapath
  pair_vec_t pair_hit;
  pair_vec_t run_start;
  pair_vec_t stale_pair_d, stale_pair_q;
  logic [NumTowers-1:0] tower_d, tower_q;
  logic [NumTowers-1:0][PairIdxWidth-1:0] first_pair_d, first_pair_q;
  trk_prim_t prim_d, prim_q;
  trk_prim_t [PadStages-1:0] pad_q;

  // Hold the images of every tower
  vt_img_bank #(
      .NumWords   (NumTowers),
      .BaseAddr   (ImgTrkBase),
      .DefinedBits(DefinedWord),
      .ResetValue (DefaultTrkCtrl)
  ) u_tower (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .other_rdata_i('0),
      .cfg_rdata_o  (cfg_rdata_o),
      .active_o     (tower_ctrl),
      .disagree_o   (tower_disagree)
  );

  // Register the copy disagreement of every image
  img_flags_t upset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upset_q <= '0;
    end else begin
      upset_q <= tower_disagree;
    end
  end

  assign upset_o = upset_q;

  // Form pair hits
  always_comb begin
    for (int unsigned tower = 0; tower < NumTowers; tower++) begin
      for (int unsigned pair = 0; pair < NumPairs; pair++) begin
        logic x_line, y_line;
        x_line = line_i[trk_channel(tower, pair, 0)];
        y_line = line_i[trk_channel(tower, pair, 1)];
        pair_hit[tower][pair] = !tower_ctrl[tower].layer_mask[pair] &&
            (tower_ctrl[tower].or_mode ? (x_line || y_line) : (x_line && y_line));
        stale_pair_d[tower][pair] = stale_i[trk_channel(tower, pair, 0)] ||
            stale_i[trk_channel(tower, pair, 1)];
      end
    end
  end

  // Find runs of n hit pairs
  always_comb begin
    for (int unsigned tower = 0; tower < NumTowers; tower++) begin
      int unsigned run_length;
      run_length = int'(tower_ctrl[tower].run_len);
      if (run_length < RunLenMin) run_length = RunLenMin;
      if (run_length > RunLenMax) run_length = RunLenMax;

      for (int unsigned pair = 0; pair < NumPairs; pair++) begin
        logic run;
        run = pair + run_length <= NumPairs;
        for (int unsigned step = 0; step < RunLenMax; step++) begin
          if (step < run_length && pair + step < NumPairs) begin
            run = run && pair_hit[tower][pair+step];
          end
        end
        run_start[tower][pair] = run;
      end
    end
  end

  // Take the lowest run of every tower
  always_comb begin
    for (int unsigned tower = 0; tower < NumTowers; tower++) begin
      tower_d[tower] = |run_start[tower];
      first_pair_d[tower] = '0;
      for (int pair = NumPairs - 1; pair >= 0; pair--) begin
        if (run_start[tower][pair]) begin
          first_pair_d[tower] = PairIdxWidth'(pair);
        end
      end
    end
  end

  // Collect stale layers of triggering towers
  always_comb begin
    prim_d.tower = tower_q;
    prim_d.first_pair = first_pair_q;
    prim_d.stale_layers = '0;
    for (int unsigned tower = 0; tower < NumTowers; tower++) begin
      if (tower_q[tower]) begin
        prim_d.stale_layers |= stale_pair_q[tower];
      end
    end
  end

  // Stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tower_q      <= '0;
      first_pair_q <= '0;
      stale_pair_q <= '0;
      prim_q       <= '0;
      pad_q        <= '0;
    end else begin
      tower_q      <= tower_d;
      first_pair_q <= first_pair_d;
      stale_pair_q <= stale_pair_d;
      prim_q       <= prim_d;
      pad_q[0]     <= prim_q;
      for (int unsigned stage = 1; stage < PadStages; stage++) begin
        pad_q[stage] <= pad_q[stage-1];
      end
    end
  end

  assign trk_prim_o = pad_q[PadStages-1];

  // Unused reserved bits
  logic [NumTowers-1:0] unused_reserved;

  for (genvar tower = 0; tower < NumTowers; tower++) begin : gen_unused
    assign unused_reserved[tower] = ^tower_ctrl[tower].reserved;
  end

  `VT_ASSERT_INIT(PadStagesPositive, PadStages >= 1)
  `VT_ASSERT_INIT(PairIndexFits, NumPairs <= (1 << PairIdxWidth))

  // Check the primitives
  for (genvar tower = 0; tower < NumTowers; tower++) begin : gen_tower_check
    `VT_ASSERT(FirstPairNeedsTower, prim_q.first_pair[tower] != '0 |-> prim_q.tower[tower])
    `VT_ASSERT(FirstPairInRange, prim_q.first_pair[tower] <= PairIdxWidth'(NumPairs - RunLenMin))
  end
  `VT_ASSERT(StaleNeedsTower, prim_q.tower == '0 |-> prim_q.stale_layers == '0)
  `VT_ASSERT(OutputKnown, !$isunknown(trk_prim_o))

  `VT_COVER(TowerFired, |prim_q.tower)
  `VT_COVER(StaleLayerSeen, |prim_q.stale_layers)

endmodule
