// Trigger menu

`include "vt_assert.svh"

module vt_menu
  import vt_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  cfg_bus_t                   cfg_i,
    output code_t                      cfg_rdata_o,
    input  trk_prim_t                  trk_prim_i,
    input  acd_prim_t                  acd_prim_i,
    input  cal_prim_t                  cal_prim_i,
    input  logic          [NumExt-1:0] ext_line_i,
    input  logic                       block_i,
    input  logic                       hold_i,
    input  filter_class_e              filter_class_i,
    input  sample_t                    sample_value_i,
    input  tower_set_t                 tower_set_i,
    input  readout_cfg_t               readout_cfg_i,
    output menu_slot_t                 slot_o,
    output logic                       select_o,
    output engine_t                    select_engine_o,
    output evt_ctx_t                   ctx_o,
    output logic                       busy_o,
    output logic                       table_derr_o,
    output img_flags_t                 upset_o
);

  localparam int unsigned ExtDelay = PrimOutTick - InOutTick;

  typedef logic [NumExt-1:0] ext_t;
  typedef logic [NumTowers-1:0] tower_t;

  // Combine a calorimeter line with its sum primitive
  function automatic logic cal_condition(logic line, logic prim, cal_src_e source);
    logic value;
    unique case (source)
      CalSrcLine: value = line;
      CalSrcSum: value = prim;
      CalSrcOr: value = line || prim;
      CalSrcAnd: value = line && prim;
      default: value = line;
    endcase
    return value;
  endfunction

  // Settings images
  // The reserved bits of the menu word are never stored
  /* verilator lint_off UNUSEDSIGNAL */
  menu_ctrl_t ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  engine_ctrl_t [NumEngines-1:0] engine;
  code_t [NumTableWords-1:0] table_word;
  img_flags_t image_disagree;

  vt_menu_image u_image (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (cfg_i),
      .cfg_rdata_o(cfg_rdata_o),
      .ctrl_o     (ctrl),
      .engine_o   (engine),
      .table_o    (table_word),
      .disagree_o (image_disagree)
  );

  // Register the copy disagreement of every image
  img_flags_t upset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upset_q <= '0;
    end else begin
      upset_q <= image_disagree;
    end
  end

  assign upset_o = upset_q;

  // Delay the external lines to the primitives
  ext_t [ExtDelay-1:0] ext_q;
  ext_t ext_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ext_q <= '0;
    end else begin
      ext_q[0] <= ext_line_i;
      for (int unsigned stage = 1; stage < ExtDelay; stage++) begin
        ext_q[stage] <= ext_q[stage-1];
      end
    end
  end

  assign ext_line = ext_q[ExtDelay-1];

  // Build the condition word of the aligned tick
  cond_t  cond;
  tower_t tower;

  assign tower = trk_prim_i.tower;

  always_comb begin
    cond = '0;
    cond[CondTkr] = tower != '0;
    cond[CondRoi] = (tower & acd_prim_i.shadow) != '0;
    cond[CondCalLo] = cal_condition(ext_line[ExtCalLo], cal_prim_i.low, ctrl.cal_lo_source);
    cond[CondCalHi] = cal_condition(ext_line[ExtCalHi], cal_prim_i.high, ctrl.cal_hi_source);
    cond[CondCno] = acd_prim_i.cno;
    cond[CondPeriodic] = ext_line[ExtPeriodic];
    cond[CondSolicited] = ext_line[ExtSolicited];
    cond[CondExternal] = (ext_line[ExtSpareBase+:NumSpare] & ctrl.spare_enable) != '0;
  end

  // Detect a rise against the previous word
  // The rise is found on the tick before the request tick, so the context can be written
  // into the ring straight from the primitives and formation is one gate deep.
  cond_t  cond_q;
  tower_t tower_q;
  logic   rise;
  logic   rise_q;
  logic   map_err_q;

  assign rise = ((cond & ~cond_q & ctrl.request_mask) != '0) ||
      (ctrl.request_mask[CondTkr] && (tower & ~tower_q) != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cond_q <= '0;
      tower_q <= '0;
      rise_q <= 1'b0;
      map_err_q <= 1'b0;
    end else begin
      cond_q <= cond;
      tower_q <= tower;
      rise_q <= rise;
      map_err_q <= acd_prim_i.ecc_err;
    end
  end

  // Form the request on the request tick
  logic form;
  logic pile_req;
  logic cfg_dead;

  assign form = rise_q && !block_i && !hold_i;
  assign pile_req = rise_q && !block_i;
  assign cfg_dead = block_i || hold_i;

  // Look up, prescale and delay the decision
  logic ring_read;

  vt_menu_engine u_engine (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cond_i         (cond_q),
      .form_i         (form),
      .pile_req_i     (pile_req),
      .cfg_dead_i     (cfg_dead),
      .map_err_i      (map_err_q),
      .table_i        (table_word),
      .engine_i       (engine),
      .restart_i      (cfg_i.commit || cfg_i.restore),
      .filter_class_i (filter_class_i),
      .sample_value_i (sample_value_i),
      .tower_set_i    (tower_set_i),
      .readout_cfg_i  (readout_cfg_i),
      .slot_o         (slot_o),
      .select_o       (select_o),
      .select_engine_o(select_engine_o),
      .ring_read_o    (ring_read),
      .busy_o         (busy_o),
      .table_derr_o   (table_derr_o)
  );

  // Keep the context of every rise until its slot
  evt_ctx_t ctx;

  always_comb begin
    ctx = '0;
    ctx.cal_down = cal_prim_i.link_down;
    ctx.cond = cond;
    ctx.tower = tower;
    ctx.first_pair = trk_prim_i.first_pair;
    ctx.tile_lo = acd_prim_i.tile_lo;
    ctx.mult = acd_prim_i.mult;
    ctx.cno = acd_prim_i.cno;
    ctx.stale_layers = trk_prim_i.stale_layers;
  end

  vt_menu_ring u_ring (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .write_i(rise),
      .ctx_i  (ctx),
      .read_i (ring_read),
      .ctx_o  (ctx_o)
  );

  // Check the formation rules
  `VT_ASSERT_INIT(ExtDelayed, ExtDelay >= 2)
  `VT_ASSERT(FormNeedsRise, form |-> rise_q)
  `VT_ASSERT(DeadBlocksForm, cfg_dead |-> !form)
  `VT_ASSERT(PrimitivesKnown, !$isunknown({trk_prim_i.tower, acd_prim_i.shadow, acd_prim_i.cno,
                                           cal_prim_i}))
  `VT_ASSERT(ExternalKnown, !$isunknown(ext_line_i))
  `VT_ASSERT(GatesKnown, !$isunknown({block_i, hold_i}))
  `VT_ASSERT(ContextWithSlot, slot_o.req == $past(ring_read))
  `VT_COVER(HeldRise, rise_q && hold_i && !block_i)
  `VT_COVER(BlockedRise, rise_q && block_i)
  `VT_COVER(TowerRiseUnderTkr, rise && cond[CondTkr] && cond_q[CondTkr])

  // Cover every source of both CAL bits as its sum primitive rises
  `VT_COVER(CalLoLineSumRise, ctrl.cal_lo_source == CalSrcLine && $rose(cal_prim_i.low))
  `VT_COVER(CalLoSumRise, ctrl.cal_lo_source == CalSrcSum && $rose(cal_prim_i.low))
  `VT_COVER(CalLoOrSumRise, ctrl.cal_lo_source == CalSrcOr && $rose(cal_prim_i.low))
  `VT_COVER(CalLoAndSumRise, ctrl.cal_lo_source == CalSrcAnd && $rose(cal_prim_i.low))
  `VT_COVER(CalHiLineSumRise, ctrl.cal_hi_source == CalSrcLine && $rose(cal_prim_i.high))
  `VT_COVER(CalHiSumRise, ctrl.cal_hi_source == CalSrcSum && $rose(cal_prim_i.high))
  `VT_COVER(CalHiOrSumRise, ctrl.cal_hi_source == CalSrcOr && $rose(cal_prim_i.high))
  `VT_COVER(CalHiAndSumRise, ctrl.cal_hi_source == CalSrcAnd && $rose(cal_prim_i.high))

endmodule
