// Configuration command and switch control

`include "vt_assert.svh"

module vt_cfg_ctrl
  import vt_pkg::*;
#(
    localparam int unsigned NumCtrlIrq = IrqFallback + 1,
    localparam int unsigned BoundWidth = 16
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       cmd_valid_i,
    input  logic      [ DataWidth-1:0] cmd_i,
    input  logic                       key_valid_i,
    input  logic      [ DataWidth-1:0] key_i,
    input  logic      [ DataWidth-1:0] crc_expected_i,
    input  logic      [BoundWidth-1:0] bound_i,
    input  logic                       menu_busy_i,
    input  logic                       ro_window_i,
    input  logic                       map_derr_i,
    input  logic                       table_derr_i,
    input  logic                       scrub_active_double_i,
    input  logic                       scrub_lastgood_double_i,
    input  logic                       inj_busy_i,
    output logic                       walk_req_o,
    output img_sel_e                   walk_img_o,
    output img_addr_t                  walk_addr_o,
    output logic                       walk_last_o,
    input  logic                       walk_issue_i,
    output logic                       walk_start_o,
    output logic                       walk_flush_o,
    input  logic                       walk_rsp_valid_i,
    input  logic                       walk_rsp_last_i,
    input  logic                       walk_rsp_double_i,
    input  logic                       arm_rsp_valid_i,
    input  logic                       arm_rsp_last_i,
    input  logic                       arm_rsp_double_i,
    input  logic      [ DataWidth-1:0] walk_crc_i,
    output logic                       commit_o,
    output logic                       restore_o,
    output logic                       block_o,
    output logic                       hold_o,
    output logic                       locked_o,
    output epoch_t                     epoch_o,
    output logic      [ DataWidth-1:0] status_o,
    output logic      [ DataWidth-1:0] last_crc_o,
    output logic      [NumCtrlIrq-1:0] irq_o,
    output logic                       upset_o
);

  localparam int unsigned BlockWidth = 4;
  localparam logic [BlockWidth-1:0] BlockAfterSwitch = BlockWidth'(SwitchBlockTicks - 1);
  localparam img_addr_t LastWalkAddr = img_addr_t'(int'(ImgTableBase) + NumEccWords - 1);

  typedef enum logic [2:0] {
    StIdle        = 3'd0,
    StArming      = 3'd1,
    StArmed       = 3'd2,
    StPendCommit  = 3'd3,
    StVerify      = 3'd4,
    StPendRestore = 3'd5
  } state_e;

  // Step to the next defined image word
  // The ranges of the image are listed in address order, so the last word of one range steps
  // to the base of the next. The table and the map come last, and the walk ends on the last
  // map word.
  function automatic img_addr_t next_word(img_addr_t addr);
    img_addr_t next;
    next = addr + 1'b1;
    for (int unsigned range = 0; range + 1 < NumImgRanges; range++) begin
      if (addr == img_addr_t'(int'(ImgRanges[range].base) + ImgRanges[range].count - 1)) begin
        next = ImgRanges[range+1].base;
      end
    end
    return next;
  endfunction

  state_e state_q, state_d;
  logic fallback_q, fallback_d;
  logic lastgood_valid_q, lastgood_valid_d;
  logic active_flag_q, active_flag_d;
  epoch_t epoch_q, epoch_d;
  cfg_err_e error_q, error_d;
  logic [DataWidth-1:0] last_crc_q, last_crc_d;
  logic hold_q, hold_d;
  logic [BoundWidth-1:0] remaining_q, remaining_d;
  logic [BlockWidth-1:0] block_q, block_d;
  logic arm_result_q, arm_result_d;
  logic arm_double_q, arm_double_d;
  logic walk_run_q, walk_run_d;
  img_sel_e walk_img_q, walk_img_d;
  img_addr_t walk_addr_q, walk_addr_d;
  logic [NumCtrlIrq-1:0] irq_q, irq_d;

  // Decode the commands
  logic cmd_arm, cmd_disarm, cmd_rollback, cmd_unknown;
  logic key_good, key_bad;

  assign cmd_arm = cmd_valid_i && cmd_i == CmdArm;
  assign cmd_disarm = cmd_valid_i && cmd_i == CmdDisarm;
  assign cmd_rollback = cmd_valid_i && cmd_i == CmdRollback;
  assign cmd_unknown = cmd_valid_i && !(cmd_arm || cmd_disarm || cmd_rollback);
  assign key_good = key_valid_i && key_i == CommitKey;
  assign key_bad = key_valid_i && !key_good;

  // Decide the switch on a quiet tick
  // A commit is pending from its command tick, so it can switch on that tick.
  logic quiet, pending, commit_take, switch_now, commit_now, restore_now;

  assign quiet = !menu_busy_i && !ro_window_i;
  assign pending = state_q inside {StPendCommit, StPendRestore};
  assign commit_take = key_good && state_q == StArmed;
  assign switch_now = quiet && (pending || commit_take);
  assign commit_now = switch_now && state_q != StPendRestore;
  assign restore_now = switch_now && state_q == StPendRestore;

  // Qualify double-error reports
  // Datapath reports during the switch and the post-switch block belong to the old image.
  logic blocking, active_double, active_first, lastgood_usable, fallback_start;

  assign blocking = block_q != '0;
  assign active_double = ((map_derr_i || table_derr_i) && !blocking) || scrub_active_double_i;
  assign active_first = active_double && !active_flag_q && !switch_now;
  assign lastgood_usable = lastgood_valid_q && !scrub_lastgood_double_i;
  assign fallback_start = active_first && lastgood_usable;

  // Judge commands against the state left by a fallback starting on the same tick
  state_e state_seen;
  logic accept_arm, accept_disarm, accept_rollback, accept_commit;
  logic command_error;
  cfg_err_e command_code;

  assign state_seen = fallback_start ? StVerify : state_q;
  // Refuse an arm while an injection runs, because its write could land in staging after the lock
  assign accept_arm = cmd_arm && state_seen == StIdle && !inj_busy_i;
  assign accept_disarm = cmd_disarm && !switch_now &&
                         state_seen inside {StArming, StArmed, StPendCommit};
  assign accept_rollback = cmd_rollback && lastgood_usable && state_seen == StIdle;
  assign accept_commit = key_good && state_seen == StArmed;

  always_comb begin
    command_error = 1'b1;
    command_code  = ErrNone;
    if (cmd_arm && !accept_arm) begin
      command_code = ErrBusy;
    end else if (cmd_disarm && !accept_disarm) begin
      command_code = (state_seen == StIdle) ? ErrNotArmed : ErrBusy;
    end else if (cmd_rollback && !lastgood_usable) begin
      command_code = ErrNoLastGood;
    end else if (cmd_rollback && !accept_rollback) begin
      command_code = ErrBusy;
    end else if (cmd_unknown) begin
      command_code = ErrBadCommand;
    end else if (key_bad) begin
      command_code = ErrBadKey;
    end else if (key_good && state_seen inside {StPendCommit, StVerify, StPendRestore}) begin
      command_code = ErrBusy;
    end else if (key_good && !accept_commit) begin
      command_code = ErrNotArmed;
    end else begin
      command_error = 1'b0;
    end
  end

  // Follow the walk results
  logic walk_abort, arm_word, verify_word, verify_fail, lastgood_cancel;

  assign lastgood_cancel = scrub_lastgood_double_i && !fallback_start &&
                           state_q inside {StVerify, StPendRestore};
  assign walk_abort = fallback_start || lastgood_cancel || (accept_disarm && state_q == StArming);
  // The arm walk's words come one tick after the answer, held ahead of the CRC update
  assign arm_word = arm_rsp_valid_i && state_q == StArming && !walk_abort;
  assign verify_word = walk_rsp_valid_i && state_q == StVerify && !walk_abort;
  assign verify_fail = verify_word && walk_rsp_double_i;

  // Next state
  logic start_arm_walk, start_verify_walk;

  always_comb begin
    state_d = state_q;
    fallback_d = fallback_q;
    lastgood_valid_d = lastgood_valid_q;
    active_flag_d = active_flag_q;
    epoch_d = epoch_q;
    error_d = error_q;
    last_crc_d = last_crc_q;
    hold_d = 1'b0;
    remaining_d = remaining_q;
    block_d = blocking ? block_q - 1'b1 : '0;
    arm_result_d = 1'b0;
    arm_double_d = arm_double_q;
    irq_d = '0;
    start_arm_walk = 1'b0;
    start_verify_walk = 1'b0;

    // Count the bound while a switch waits
    if (pending && !switch_now) begin
      hold_d = hold_q || remaining_q == '0;
      remaining_d = remaining_q - BoundWidth'(remaining_q != '0);
    end

    // Commands
    if (command_error) begin
      error_d = command_code;
      irq_d[IrqCmdErr] = 1'b1;
    end
    if (accept_arm) begin
      state_d = StArming;
      arm_double_d = 1'b0;
      start_arm_walk = 1'b1;
    end
    if (accept_disarm) begin
      state_d = StIdle;
    end
    if (accept_rollback) begin
      state_d = StVerify;
      fallback_d = 1'b0;
      start_verify_walk = 1'b1;
    end
    if (accept_commit) begin
      state_d = StPendCommit;
      hold_d = bound_i == '0;
      remaining_d = (bound_i == '0) ? '0 : bound_i - 1'b1;
    end

    // Arm walk
    if (arm_word) begin
      arm_double_d = arm_double_q || arm_rsp_double_i;
      arm_result_d = arm_rsp_last_i;
    end
    if (arm_result_q && state_q == StArming && !walk_abort) begin
      last_crc_d = ~walk_crc_i;
      if (arm_double_q) begin
        state_d = StIdle;
        error_d = ErrStagingEcc;
        irq_d[IrqArmFail] = 1'b1;
      end else if (~walk_crc_i != crc_expected_i) begin
        state_d = StIdle;
        error_d = ErrCrcMismatch;
        irq_d[IrqArmFail] = 1'b1;
      end else begin
        state_d = StArmed;
        irq_d[IrqArmDone] = 1'b1;
      end
    end

    // Last-good walk
    if (verify_word && !walk_rsp_double_i && walk_rsp_last_i) begin
      state_d = StPendRestore;
      remaining_d = bound_i;
    end

    // Switch
    if (switch_now) begin
      state_d = StIdle;
      fallback_d = 1'b0;
      epoch_d = epoch_q + 1'b1;
      block_d = BlockAfterSwitch;
      active_flag_d = 1'b0;
      irq_d[IrqSwitch] = 1'b1;
      irq_d[IrqFallback] = restore_now && fallback_q;
      if (commit_now) begin
        lastgood_valid_d = !(active_flag_q || active_double);
      end
    end

    // Last-good errors
    if (scrub_lastgood_double_i || verify_fail) begin
      lastgood_valid_d = 1'b0;
      irq_d[IrqLastGoodEcc] = lastgood_valid_q;
      if (lastgood_cancel || verify_fail) begin
        state_d = StIdle;
        fallback_d = 1'b0;
        if (!fallback_q) begin
          error_d = ErrLastGoodEcc;
        end
      end
    end

    // Active errors and the fallback
    if (active_first) begin
      active_flag_d = 1'b1;
      irq_d[IrqActiveEcc] = 1'b1;
    end
    if (fallback_start) begin
      state_d = StVerify;
      fallback_d = 1'b1;
      start_verify_walk = 1'b1;
    end

    if (!(state_d inside {StPendCommit, StPendRestore})) begin
      hold_d = 1'b0;
    end
  end

  // Walk address
  always_comb begin
    walk_run_d  = walk_run_q;
    walk_img_d  = walk_img_q;
    walk_addr_d = walk_addr_q;
    if (start_arm_walk || start_verify_walk) begin
      walk_run_d  = 1'b1;
      walk_img_d  = start_arm_walk ? ImgStaging : ImgLastGood;
      walk_addr_d = start_arm_walk ? '0 : ImgTableBase;
    end else if (walk_abort || verify_fail) begin
      walk_run_d = 1'b0;
    end else if (walk_issue_i) begin
      walk_addr_d = next_word(walk_addr_q);
      walk_run_d  = walk_addr_q != LastWalkAddr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= ErrNone;
      last_crc_q <= '0;
      hold_q <= 1'b0;
      remaining_q <= '0;
      block_q <= '0;
      arm_result_q <= 1'b0;
      walk_run_q <= 1'b0;
      walk_img_q <= ImgStaging;
      walk_addr_q <= '0;
      irq_q <= '0;
    end else begin
      error_q <= error_d;
      last_crc_q <= last_crc_d;
      hold_q <= hold_d;
      remaining_q <= remaining_d;
      block_q <= block_d;
      arm_result_q <= arm_result_d;
      walk_run_q <= walk_run_d;
      walk_img_q <= walk_img_d;
      walk_addr_q <= walk_addr_d;
      irq_q <= irq_d;
    end
  end

  // Hold the command and switch state in three-copy cells
  // A cell is written only on a tick on which its value changes. On every other tick each copy
  // reloads the vote, so an upset copy is repaired on the next tick.
  localparam int unsigned StateWidth = $bits(state_e);

  logic [NumCopies-1:0][StateWidth-1:0] state_copies;
  logic [NumCopies-1:0][EpochWidth-1:0] epoch_copies;
  logic [NumCopies-1:0] fallback_copies, lastgood_valid_copies, active_flag_copies;
  logic [ NumCopies-1:0] arm_double_copies;
  logic [StateWidth-1:0] state_value;
  logic state_upset, epoch_upset, fallback_upset, lastgood_valid_upset, active_flag_upset;
  logic arm_double_upset;

  vt_tmr_cell #(
      .Width     (StateWidth),
      .ResetValue(StateWidth'(StIdle))
  ) u_state (
      .clk_i,
      .rst_ni,
      .write_i   ((state_d != state_q) ? AllCopies : '0),
      .wdata_i   (state_d),
      .load_i    (1'b0),
      .source_i  (state_copies),
      .copies_o  (state_copies),
      .value_o   (state_value),
      .disagree_o(state_upset)
  );

  assign state_q = state_e'(state_value);

  vt_tmr_cell #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_fallback (
      .clk_i,
      .rst_ni,
      .write_i   ((fallback_d != fallback_q) ? AllCopies : '0),
      .wdata_i   (fallback_d),
      .load_i    (1'b0),
      .source_i  (fallback_copies),
      .copies_o  (fallback_copies),
      .value_o   (fallback_q),
      .disagree_o(fallback_upset)
  );

  vt_tmr_cell #(
      .Width     (EpochWidth),
      .ResetValue('0)
  ) u_epoch (
      .clk_i,
      .rst_ni,
      .write_i   ((epoch_d != epoch_q) ? AllCopies : '0),
      .wdata_i   (epoch_d),
      .load_i    (1'b0),
      .source_i  (epoch_copies),
      .copies_o  (epoch_copies),
      .value_o   (epoch_q),
      .disagree_o(epoch_upset)
  );

  vt_tmr_cell #(
      .Width     (1),
      .ResetValue(1'b1)
  ) u_lastgood_valid (
      .clk_i,
      .rst_ni,
      .write_i   ((lastgood_valid_d != lastgood_valid_q) ? AllCopies : '0),
      .wdata_i   (lastgood_valid_d),
      .load_i    (1'b0),
      .source_i  (lastgood_valid_copies),
      .copies_o  (lastgood_valid_copies),
      .value_o   (lastgood_valid_q),
      .disagree_o(lastgood_valid_upset)
  );

  vt_tmr_cell #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_active_flag (
      .clk_i,
      .rst_ni,
      .write_i   ((active_flag_d != active_flag_q) ? AllCopies : '0),
      .wdata_i   (active_flag_d),
      .load_i    (1'b0),
      .source_i  (active_flag_copies),
      .copies_o  (active_flag_copies),
      .value_o   (active_flag_q),
      .disagree_o(active_flag_upset)
  );

  vt_tmr_cell #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_arm_double (
      .clk_i,
      .rst_ni,
      .write_i   ((arm_double_d != arm_double_q) ? AllCopies : '0),
      .wdata_i   (arm_double_d),
      .load_i    (1'b0),
      .source_i  (arm_double_copies),
      .copies_o  (arm_double_copies),
      .value_o   (arm_double_q),
      .disagree_o(arm_double_upset)
  );

  // Flag a disagreement one tick after the copies differ, as the banked units do
  logic upset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upset_q <= 1'b0;
    end else begin
      upset_q <= state_upset || fallback_upset || epoch_upset || lastgood_valid_upset ||
                 active_flag_upset || arm_double_upset;
    end
  end

  assign upset_o = upset_q;

  // Outputs
  logic locked;

  assign locked = state_q inside {StArming, StArmed, StPendCommit};
  assign walk_req_o = walk_run_q;
  assign walk_img_o = walk_img_q;
  assign walk_addr_o = walk_addr_q;
  assign walk_last_o = walk_addr_q == LastWalkAddr;
  assign walk_start_o = start_arm_walk || start_verify_walk;
  assign walk_flush_o = walk_abort || verify_fail || walk_start_o;
  assign commit_o = commit_now;
  assign restore_o = restore_now;
  assign block_o = switch_now || blocking;
  assign hold_o = hold_q && !switch_now;
  assign locked_o = locked || accept_arm;
  assign epoch_o = epoch_q;
  assign last_crc_o = last_crc_q;
  assign irq_o = irq_q;

  always_comb begin
    status_o = '0;
    status_o[0] = state_q == StArmed;
    status_o[1] = state_q == StArming;
    status_o[2] = pending;
    status_o[3] = hold_o;
    status_o[4] = lastgood_valid_q;
    status_o[5] = active_flag_q;
    status_o[6] = state_q == StVerify;
    status_o[7] = locked;
    status_o[11:8] = error_q;
    status_o[31:16] = epoch_q;
  end

  // Walk order covers exactly the defined words
  function automatic logic walk_matches_image();
    img_addr_t   addr;
    int unsigned visited;
    int unsigned defined;
    addr = '0;
    visited = 1;
    defined = 0;
    for (int unsigned word = 0; word < ImgWords; word++) begin
      defined += int'(img_is_defined(img_addr_t'(word)));
    end
    if (!img_is_defined(addr)) return 1'b0;
    while (addr != LastWalkAddr && visited <= ImgWords) begin
      addr = next_word(addr);
      if (!img_is_defined(addr)) return 1'b0;
      visited++;
    end
    return visited == defined;
  endfunction

  // Ranges listed in ascending address order
  function automatic logic ranges_ascend();
    for (int unsigned range = 0; range + 1 < NumImgRanges; range++) begin
      int unsigned range_end;
      range_end = int'(ImgRanges[range].base) + ImgRanges[range].count;
      if (range_end > int'(ImgRanges[range+1].base)) return 1'b0;
    end
    return 1'b1;
  endfunction

  `VT_ASSERT_INIT(RangesAscend, ranges_ascend())
  `VT_ASSERT_INIT(WalkCoversImage, walk_matches_image())

  // Control invariants
  `VT_ASSERT(OneCommandPerTick, !(cmd_valid_i && key_valid_i))
  `VT_ASSERT(SwitchOnlyWhenQuiet, (commit_o || restore_o) |-> (!menu_busy_i && !ro_window_i))
  `VT_ASSERT(OneSwitchKind, !(commit_o && restore_o))
  `VT_ASSERT(NoSwitchInsideBlock, (commit_o || restore_o) |-> block_q == '0)
  `VT_ASSERT(HoldOnlyWhilePending, hold_q |-> pending)
  `VT_ASSERT(BlockLastsNineTicks,
             (commit_o || restore_o) |=> block_o [* (SwitchBlockTicks - 1)] ##1 !block_o)
  `VT_ASSERT(WalkOnlyInWalkState, walk_run_q |-> state_q inside {StArming, StVerify})
  `VT_ASSERT(FallbackOnlyRestores, fallback_q |-> state_q inside {StVerify, StPendRestore})
  `VT_ASSERT(HoldFollowsPending, $rose(hold_q) |-> pending)
  `VT_COVER(CommitOnCommandTick, commit_o && key_valid_i)
  `VT_COVER(HeldSwitch, (commit_o || restore_o) && $past(hold_q))

endmodule
