// Tracker tower coincidence

`include "vt_assert.svh"

module vt_trk
  import vt_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  cfg_bus_t                    cfg_i,
    output code_t                       cfg_rdata_o,
    input  logic      [NumTrkLines-1:0] line_i,
    input  logic      [NumTrkLines-1:0] stale_i,
    output trk_prim_t                   trk_prim_o
);

  localparam int unsigned TowerIdxWidth = (NumTowers > 1) ? $clog2(NumTowers) : 1;
  localparam int unsigned RunLenMin = 2;
  localparam int unsigned RunLenMax = 4;
  localparam int unsigned PadStages = PrimOutTick - InOutTick - 2;
  localparam int unsigned NumImages = 3;
  localparam trk_ctrl_t ResetWord = trk_ctrl_t'(DefaultTrkCtrl);

  typedef logic [NumTowers-1:0][NumPairs-1:0] pair_vec_t;

  // Tower images
  logic      [NumTowers-1:0][NumImages-1:0] tower_image_write;
  trk_ctrl_t [NumTowers-1:0][NumImages-1:0] tower_image;
  trk_ctrl_t [NumTowers-1:0]                tower_ctrl;

  // Bus read pipeline
  logic [DataWidth-1:0] read_word_d, read_word_q;
  code_t cfg_rdata_d, cfg_rdata_q;
  logic read_own_d, read_own_q;

  // Datapath
  pair_vec_t pair_hit;
  pair_vec_t run_start;
  pair_vec_t stale_pair_d, stale_pair_q;
  logic [NumTowers-1:0] tower_d, tower_q;
  logic [NumTowers-1:0][PairIdxWidth-1:0] first_pair_d, first_pair_q;
  trk_prim_t prim_d, prim_q;
  trk_prim_t [    PadStages-1:0] pad_q;

  // Decode the bus address
  img_addr_t                     cfg_offset;
  logic      [TowerIdxWidth-1:0] cfg_index;
  logic                          cfg_own;
  logic                          cfg_write;
  logic      [    NumImages-1:0] image_hit;
  trk_ctrl_t                     cfg_word;

  assign cfg_offset = cfg_i.addr - ImgTrkBase;
  assign cfg_index = cfg_offset[TowerIdxWidth-1:0];
  assign cfg_own = img_in_range(cfg_i.addr, ImgTrkBase, NumTowers);
  assign cfg_write = cfg_i.wr && cfg_own;

  always_comb begin
    for (int unsigned img = 0; img < NumImages; img++) begin
      image_hit[img] = cfg_i.img == img_sel_e'(img);
    end
  end

  // Keep the defined fields only
  always_comb begin
    cfg_word = trk_ctrl_t'(cfg_i.wdata[DataWidth-1:0]);
    cfg_word.reserved = '0;
  end

  // Hold the images of every tower
  for (genvar tower = 0; tower < NumTowers; tower++) begin : gen_tower
    assign tower_image_write[tower] =
        (cfg_write && cfg_index == TowerIdxWidth'(tower)) ? image_hit : '0;

    vt_img_word #(
        .Width     ($bits(trk_ctrl_t)),
        .ResetValue(ResetWord)
    ) u_word (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .write_i  (tower_image_write[tower]),
        .wdata_i  (cfg_word),
        .commit_i (cfg_i.commit),
        .restore_i(cfg_i.restore),
        .image_o  (tower_image[tower])
    );

    assign tower_ctrl[tower] = tower_image[tower][ImgActive];
  end

  // Read the word held on the read tick
  always_comb begin
    read_own_d  = cfg_i.rd && cfg_own;
    read_word_d = '0;
    if (read_own_d) begin
      unique case (cfg_i.img)
        ImgStaging:  read_word_d = tower_image[cfg_index][ImgStaging];
        ImgActive:   read_word_d = tower_image[cfg_index][ImgActive];
        ImgLastGood: read_word_d = tower_image[cfg_index][ImgLastGood];
        default:     read_word_d = '0;
      endcase
    end
  end

  always_comb begin
    cfg_rdata_d = '0;
    if (read_own_q) begin
      cfg_rdata_d[DataWidth-1:0] = read_word_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_own_q  <= 1'b0;
      read_word_q <= '0;
      cfg_rdata_q <= '0;
    end else begin
      read_own_q  <= read_own_d;
      read_word_q <= read_word_d;
      cfg_rdata_q <= cfg_rdata_d;
    end
  end

  assign cfg_rdata_o = cfg_rdata_q;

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

  // Unused bus bits
  logic unused_cfg;
  assign unused_cfg = ^{cfg_offset, cfg_i.wdata[CodeWidth-1:DataWidth]};

  `VT_ASSERT_INIT(PadStagesPositive, PadStages >= 1)
  `VT_ASSERT_INIT(PairIndexFits, NumPairs <= (1 << PairIdxWidth))

  // Check bus operations
  `VT_ASSERT(CfgImageKnown, (cfg_i.wr || cfg_i.rd) |-> cfg_i.img != 2'd3)
  `VT_ASSERT(CfgOneSwitch, !(cfg_i.commit && cfg_i.restore))
  `VT_ASSERT(CfgNoWriteOnSwitch, (cfg_i.commit || cfg_i.restore) |-> !cfg_write)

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
