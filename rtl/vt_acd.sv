// Shield primitives

`include "vt_assert.svh"

module vt_acd
  import vt_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  cfg_bus_t                  cfg_i,
    output code_t                     cfg_rdata_o,
    input  logic       [NumTiles-1:0] tile_lo_i,
    input  logic       [NumTiles-1:0] tile_hi_i,
    output acd_prim_t                 acd_prim_o,
    output logic                      map_derr_o,
    output img_flags_t                upset_o
);

  localparam int unsigned GroupWidth = 16;
  localparam int unsigned NumGroups = (NumTiles + GroupWidth - 1) / GroupWidth;
  localparam int unsigned GroupCountWidth = $clog2(GroupWidth + 1);
  localparam int unsigned PadStages = PrimOutTick - InOutTick - 3;
  localparam acd_ctrl_t DefinedCtrl = '{reserved: '0, cno_min: '1};

  typedef logic [NumGroups-1:0][GroupCountWidth-1:0] group_count_t;

  // Count the set bits of every tile group
  function automatic group_count_t count_groups(logic [NumTiles-1:0] tiles);
    group_count_t counts;
    for (int unsigned group = 0; group < NumGroups; group++) begin
      counts[group] = '0;
      for (int unsigned bit_index = 0; bit_index < GroupWidth; bit_index++) begin
        if (group * GroupWidth + bit_index < NumTiles) begin
          counts[group] += GroupCountWidth'(tiles[group*GroupWidth+bit_index]);
        end
      end
    end
    return counts;
  endfunction

  // Add the group counts
  function automatic logic [MultWidth-1:0] sum_groups(group_count_t counts);
    logic [MultWidth-1:0] sum;
    sum = '0;
    for (int unsigned group = 0; group < NumGroups; group++) begin
      sum += MultWidth'(counts[group]);
    end
    return sum;
  endfunction

  // Control word and map read
  acd_ctrl_t                                     ctrl_active;
  img_flags_t                                    ctrl_disagree;
  code_t                                         map_read_word;

  // Map decode
  logic         [NumMapWords-1:0][DataWidth-1:0] map_decoded;
  logic         [NumMapWords-1:0]                map_double;

  // Stage registers, named by the tick after the aligned tick
  logic         [   NumTiles-1:0]                tile_lo_s7_q;
  group_count_t                                  lo_count_s7_q;
  group_count_t                                  hi_count_s7_q;
  logic         [   NumTiles-1:0]                tile_lo_s8_q;
  logic [NumTowers-1:0][NumTiles-1:0] map_s8_d, map_s8_q;
  logic                 map_derr_s8_q;
  logic [MultWidth-1:0] mult_s8_q;
  logic [MultWidth-1:0] hi_count_s8_q;
  acd_prim_t prim_s9_d, prim_s9_q;
  acd_prim_t [PadStages-1:0] pad_q;

  // Hold the control images
  vt_img_bank #(
      .NumWords   (1),
      .BaseAddr   (ImgAcdCtrl),
      .DefinedBits(DefinedCtrl),
      .ResetValue (DefaultAcdCtrl)
  ) u_ctrl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .other_rdata_i(map_read_word),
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
      upset_q <= ctrl_disagree;
    end
  end

  assign upset_o = upset_q;

  // Map images and decoders
  vt_acd_map u_map (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (cfg_i),
      .read_word_o(map_read_word),
      .map_o      (map_decoded),
      .double_o   (map_double)
  );

  // Gather the decoded words of every tower
  always_comb begin
    for (int unsigned tower = 0; tower < NumTowers; tower++) begin
      for (int unsigned tile = 0; tile < NumTiles; tile++) begin
        map_s8_d[tower][tile] = map_decoded[tower*MapWordsPerTower+tile/DataWidth][tile%DataWidth];
      end
    end
  end

  // Apply the map and compare the high tiles
  always_comb begin
    prim_s9_d.tile_lo = tile_lo_s8_q;
    prim_s9_d.mult    = mult_s8_q;
    prim_s9_d.cno     = (ctrl_active.cno_min != '0) && (hi_count_s8_q >= ctrl_active.cno_min);
    prim_s9_d.ecc_err = map_derr_s8_q;
    for (int unsigned tower = 0; tower < NumTowers; tower++) begin
      prim_s9_d.shadow[tower] = |(map_s8_q[tower] & tile_lo_s8_q);
    end
  end

  // Stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_lo_s7_q  <= '0;
      lo_count_s7_q <= '0;
      hi_count_s7_q <= '0;
      tile_lo_s8_q  <= '0;
      map_s8_q      <= '0;
      map_derr_s8_q <= 1'b0;
      mult_s8_q     <= '0;
      hi_count_s8_q <= '0;
      prim_s9_q     <= '0;
      pad_q         <= '0;
    end else begin
      tile_lo_s7_q  <= tile_lo_i;
      lo_count_s7_q <= count_groups(tile_lo_i);
      hi_count_s7_q <= count_groups(tile_hi_i);
      tile_lo_s8_q  <= tile_lo_s7_q;
      map_s8_q      <= map_s8_d;
      map_derr_s8_q <= |map_double;
      mult_s8_q     <= sum_groups(lo_count_s7_q);
      hi_count_s8_q <= sum_groups(hi_count_s7_q);
      prim_s9_q     <= prim_s9_d;
      pad_q[0]      <= prim_s9_q;
      for (int unsigned stage = 1; stage < PadStages; stage++) begin
        pad_q[stage] <= pad_q[stage-1];
      end
    end
  end

  assign acd_prim_o = pad_q[PadStages-1];
  assign map_derr_o = map_derr_s8_q;

  // Unused reserved bits
  logic unused_ctrl;
  assign unused_ctrl = ^ctrl_active.reserved;

  `VT_ASSERT_INIT(PadStagesPositive, PadStages >= 1)
  `VT_ASSERT_INIT(MultFits, NumTiles < (1 << MultWidth))

  // Check the primitives
  `VT_ASSERT(MultMatchesTiles, prim_s9_q.mult == $countones(prim_s9_q.tile_lo))
  `VT_ASSERT(ShadowNeedsTile, prim_s9_q.tile_lo == '0 |-> prim_s9_q.shadow == '0)
  `VT_ASSERT(OutputKnown, !$isunknown({acd_prim_o, map_derr_o}))

  `VT_COVER(ShadowSeen, |prim_s9_q.shadow)
  `VT_COVER(CnoSeen, prim_s9_q.cno)
  `VT_COVER(MapDoubleError, map_derr_o)

endmodule
