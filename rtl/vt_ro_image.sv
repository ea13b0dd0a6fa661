// Readout image words

`include "vt_assert.svh"

module vt_ro_image
  import vt_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  cfg_bus_t                   cfg_i,
    output code_t                      cfg_rdata_o,
    output logic         [NumBusy-1:0] next_busy_enable_o,
    output readout_cfg_t               readout_cfg_o,
    output img_flags_t                 disagree_o
);

  localparam ro_ctrl_t DefinedCtrl = '{tower_step: '1, busy_enable: '1, window_len: '1};
  localparam ro_ctrl_t ResetCtrl = ro_ctrl_t'(DefaultRoCtrl);

  ro_ctrl_t ctrl_next;
  tower_set_t tower_enable;
  code_t towers_read_word;
  img_flags_t towers_disagree;
  img_flags_t ctrl_disagree;
  logic [WindowWidth-1:0] window_len_q;
  logic [TowerStepWidth-1:0] tower_step_q;

  // Hold the tower enables, answering reads through the control word's bank
  vt_img_bank #(
      .NumWords      (1),
      .Width         (NumTowers),
      .BaseAddr      (ImgRoTowers),
      .DefinedBits   ('1),
      .ResetValue    (DefaultRoTowers[NumTowers-1:0]),
      .ReadRegistered(1'b0)
  ) u_towers (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .other_rdata_i('0),
      .cfg_rdata_o  (towers_read_word),
      .active_o     (tower_enable),
      .disagree_o   (towers_disagree)
  );

  // Hold the control word and present the word in use on the next tick
  vt_img_bank #(
      .NumWords   (1),
      .BaseAddr   (ImgRoCtrl),
      .DefinedBits(DefinedCtrl),
      .ResetValue (DefaultRoCtrl),
      .ActiveNext (1'b1)
  ) u_ctrl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .other_rdata_i(towers_read_word),
      .cfg_rdata_o  (cfg_rdata_o),
      .active_o     (ctrl_next),
      .disagree_o   (ctrl_disagree)
  );

  assign disagree_o = towers_disagree | ctrl_disagree;

  assign next_busy_enable_o = ctrl_next.busy_enable;

  // Register the window fields, so that they are those of the image in use on this tick
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_len_q <= ResetCtrl.window_len;
      tower_step_q <= ResetCtrl.tower_step;
    end else begin
      window_len_q <= ctrl_next.window_len;
      tower_step_q <= ctrl_next.tower_step;
    end
  end

  assign readout_cfg_o.window_len   = window_len_q;
  assign readout_cfg_o.tower_step   = tower_step_q;
  assign readout_cfg_o.tower_enable = tower_enable;

  `VT_ASSERT_INIT(ResetTowersDefined, DefaultRoTowers[DataWidth-1:NumTowers] == '0)

  `VT_ASSERT(NextWordKnown, !$isunknown(next_busy_enable_o))
  `VT_ASSERT(ReadoutConfigKnown, !$isunknown(readout_cfg_o))
  `VT_COVER(TowerDisabled, !(&tower_enable))
  `VT_COVER(TowerStepSet, tower_step_q != '0)

endmodule
