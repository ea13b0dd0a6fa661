// Formal harness of vt_cfg

module vt_cfg_formal
  import vt_pkg::*;
#(
    parameter bit CheckBound = 1'b1,
    parameter int unsigned MaxBound = 3,
    parameter int unsigned MaxWindowRun = 63,
    parameter int unsigned SwitchSlack = RequestToAccept + 1,
    localparam int unsigned BoundWidth = 16,
    localparam int unsigned CountWidth = 8
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input code_t                 in_rdata_i,
    input code_t                 trk_rdata_i,
    input code_t                 acd_rdata_i,
    input code_t                 menu_rdata_i,
    input code_t                 ro_rdata_i,
    input code_t                 pu_rdata_i,
    input code_t                 l2_rdata_i,
    input code_t                 cal_rdata_i,
    input logic                  menu_busy_i,
    input logic                  ro_window_i,
    input logic                  map_derr_i,
    input logic                  table_derr_i,
    input unit_upsets_t          upsets_i,
    input img_access_t           img_req_i,
    input logic                  cmd_valid_i,
    input logic [ DataWidth-1:0] cmd_i,
    input logic                  key_valid_i,
    input logic [ DataWidth-1:0] key_i,
    input logic [ DataWidth-1:0] crc_expected_i,
    input logic [BoundWidth-1:0] bound_i,
    input logic                  scrub_enable_i,
    input logic                  inj_start_i,
    input logic [ DataWidth-1:0] inj_data_i,
    input logic [CheckWidth-1:0] inj_check_i,
    input img_addr_t             inj_addr_i,
    input img_sel_e              inj_img_i,
    input copy_mask_t            inj_copies_i,
    input logic                  prop_valid_i,
    input logic [$clog2(NumLines)-1:0] prop_channel_i
);

  cfg_bus_t cfg;
  logic block, hold;
  logic [DataWidth-1:0] status;
  logic [CountWidth-1:0] window_run_q;

  // Reset on the first tick only
  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  always_comb assume (rst_ni == started);

  // Keep the bound and the window short enough for the counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_run_q <= '0;
    end else begin
      window_run_q <= ro_window_i ? window_run_q + 1'b1 : '0;
    end
  end

  always_comb begin
    if (CheckBound) begin
      assume (bound_i <= BoundWidth'(MaxBound));
      assume (!(ro_window_i && window_run_q >= CountWidth'(MaxWindowRun)));
    end
  end

  vt_cfg u_cfg (
      .clk_i,
      .rst_ni,
      .cfg_o(cfg),
      .in_rdata_i,
      .trk_rdata_i,
      .acd_rdata_i,
      .menu_rdata_i,
      .ro_rdata_i,
      .pu_rdata_i,
      .l2_rdata_i,
      .cal_rdata_i,
      .menu_busy_i,
      .ro_window_i,
      .map_derr_i,
      .table_derr_i,
      .upsets_i,
      .block_o(block),
      .hold_o(hold),
      .epoch_o(),
      .img_req_i,
      .img_ack_o(),
      .img_err_o(),
      .img_rdata_o(),
      .cmd_valid_i,
      .cmd_i,
      .key_valid_i,
      .key_i,
      .crc_expected_i,
      .bound_i,
      .scrub_enable_i,
      .inj_start_i,
      .inj_data_i,
      .inj_check_i,
      .inj_addr_i,
      .inj_img_i,
      .inj_copies_i,
      .inj_busy_o(),
      .status_o(status),
      .last_crc_o(),
      .scrub_status_o(),
      .upset_flags_o(),
      .upset_count_o(),
      .irq_o(),
      .prop_valid_i,
      .prop_channel_i,
      .prop_ready_o(),
      .lock_o()
  );

  vt_cfg_check #(
      .CheckBound(CheckBound),
      .CountWidth(CountWidth),
      .SwitchSlack(SwitchSlack)
  ) u_check (
      .clk_i,
      .rst_ni,
      .commit_i(cfg.commit),
      .restore_i(cfg.restore),
      .menu_busy_i,
      .ro_window_i,
      .block_o(block),
      .hold_o(hold),
      .key_valid_i,
      .key_i,
      .bound_i,
      .status_o(status)
  );

  // Strengthen the induction for the bound
  // The countdown and hold of the controller follow the age of the tracked switch, formation
  // has been stopped since the hold began, and a window that is still open rose no later than
  // 29 stopped ticks into the hold.
  localparam logic [2:0] PendRestoreState = 3'd5;

  logic pending, tracked;
  logic [CountWidth-1:0] bound, age, remaining;

  assign pending   = status[2];
  assign tracked   = u_check.track_q && pending;
  assign bound     = u_check.track_bound_q;
  assign age       = u_check.age_q;
  assign remaining = (age <= bound) ? bound - age : '0;

  always_comb begin
    if (rst_ni) begin
      assert (u_check.since_switch_q <= 4'(SwitchBlockTicks));
      assert (u_cfg.u_ctrl.block_q == ((u_check.since_switch_q == '0) ?
                                       '0 : 4'(SwitchBlockTicks) - u_check.since_switch_q));
    end
    if (rst_ni && CheckBound) begin
      assert (u_check.bound_q <= BoundWidth'(MaxBound));
      assert (!u_check.track_q || bound <= CountWidth'(MaxBound));
      assert (!tracked || u_cfg.u_ctrl.remaining_q == BoundWidth'(remaining));
      assert (!tracked || u_cfg.u_ctrl.hold_q == (age > bound));
      assert (!tracked || age <= bound || u_check.stopped_run_q >= age - bound - 1'b1);
      assert (!(pending && !u_check.track_q) ||
              (!u_check.pending_q && u_cfg.u_ctrl.state_q == PendRestoreState &&
               !u_cfg.u_ctrl.hold_q && u_cfg.u_ctrl.remaining_q == u_check.bound_q));
      assert (window_run_q == '0 || u_check.stopped_run_q <= window_run_q + 8'd28);
      assert (window_run_q <= CountWidth'(MaxWindowRun));
      assert (!u_check.track_q || u_check.window_run_q ==
              ((window_run_q < age) ? window_run_q : age));
      assert (!u_check.track_q || u_check.window_run_q <= u_check.window_max_q);
      assert (!u_check.track_q || u_check.window_max_q <= age);
      assert (!u_check.track_q || u_check.window_max_q <= CountWidth'(MaxWindowRun));
      assert (u_check.window_q == (window_run_q != '0));
    end
  end

endmodule
