// Switch timing checks

`include "vt_assert.svh"

module vt_cfg_check
  import vt_pkg::*;
#(
    parameter bit CheckBound = 1'b1,
    parameter int unsigned CountWidth = 18,
    parameter int unsigned SwitchSlack = RequestToAccept + 1,
    localparam int unsigned BoundWidth = 16
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  commit_i,
    input logic                  restore_i,
    input logic                  menu_busy_i,
    input logic                  ro_window_i,
    input logic                  block_o,
    input logic                  hold_o,
    input logic                  key_valid_i,
    input logic [ DataWidth-1:0] key_i,
    input logic [BoundWidth-1:0] bound_i,
    input logic [ DataWidth-1:0] status_o
);

  localparam int unsigned ArmedBit = 0;
  localparam int unsigned PendingBit = 2;
  localparam int unsigned StopWidth = 8;
  localparam int unsigned SinceWidth = 4;
  localparam logic [StopWidth-1:0] BusyDrainTicks = StopWidth'(RequestToAccept);
  localparam logic [StopWidth-1:0] WindowDrainTicks = StopWidth'(RequestToAccept + 1);
  localparam logic [SinceWidth-1:0] BlockEndTick = SinceWidth'(SwitchBlockTicks);

  logic switch_now, pending, commit_cmd, stopped;
  logic [StopWidth-1:0] stopped_run_q;
  logic [SinceWidth-1:0] since_switch_q;
  logic window_q, pending_q;
  logic [BoundWidth-1:0] bound_q;
  logic track_q;
  logic [CountWidth-1:0] age_q, track_bound_q, window_run_q, window_max_q;
  logic [CountWidth-1:0] window_run, limit;

  assign switch_now = commit_i || restore_i;
  assign pending    = status_o[PendingBit];
  assign commit_cmd = key_valid_i && key_i == CommitKey && status_o[ArmedBit];
  assign stopped    = block_o || hold_o;

  // Count the ticks on which request formation has been stopped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_run_q <= '0;
    end else if (!stopped) begin
      stopped_run_q <= '0;
    end else if (stopped_run_q != '1) begin
      stopped_run_q <= stopped_run_q + 1'b1;
    end
  end

  // Number the ticks after a switch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_switch_q <= '0;
    end else if (switch_now) begin
      since_switch_q <= SinceWidth'(1);
    end else if (since_switch_q == BlockEndTick) begin
      since_switch_q <= '0;
    end else if (since_switch_q != '0) begin
      since_switch_q <= since_switch_q + 1'b1;
    end
  end

  // Follow a pending switch from its start
  // A commit starts on its command tick and a restore on its first pending tick. The restore
  // takes the bound written one tick before, when its walk ended.
  assign window_run = ro_window_i ? window_run_q + 1'b1 : '0;
  assign limit      = track_bound_q + CountWidth'(SwitchSlack) + window_max_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q      <= 1'b0;
      pending_q     <= 1'b0;
      bound_q       <= '0;
      track_q       <= 1'b0;
      age_q         <= '0;
      track_bound_q <= '0;
      window_run_q  <= '0;
      window_max_q  <= '0;
    end else begin
      window_q  <= ro_window_i;
      pending_q <= pending;
      bound_q   <= bound_i;
      if (!track_q && !switch_now && (commit_cmd || (pending && !pending_q))) begin
        track_q       <= 1'b1;
        age_q         <= CountWidth'(1);
        track_bound_q <= CountWidth'(commit_cmd ? bound_i : bound_q);
        window_run_q  <= CountWidth'(ro_window_i);
        window_max_q  <= CountWidth'(ro_window_i);
      end else if (track_q && (switch_now || !pending)) begin
        track_q <= 1'b0;
      end else if (track_q) begin
        age_q        <= age_q + 1'b1;
        window_run_q <= window_run;
        if (window_run > window_max_q) window_max_q <= window_run;
      end
    end
  end

`ifdef FORMAL
  // Assume what the request and window paths do once formation stops
  always_comb begin
    if (rst_ni && CheckBound) begin
      BusyDrains : assume (!(menu_busy_i && stopped_run_q >= BusyDrainTicks));
      WindowOpensFromRequest :
      assume (!(ro_window_i && !window_q && stopped_run_q >= WindowDrainTicks));
    end
  end

  // Check the switch tick, the block after it and the bound
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      SwitchOnQuietTick : assert (!switch_now || (!menu_busy_i && !ro_window_i));
      BlockOnSwitchTick : assert (!switch_now || block_o);
      BlockAfterSwitch : assert (since_switch_q == '0 || since_switch_q == BlockEndTick || block_o);
      BlockEndsAfterNine : assert (!(since_switch_q == BlockEndTick && block_o && !switch_now));
      SwitchWithinBound : assert (!CheckBound || !track_q || age_q <= limit);
    end
  end
`else
  // Assume what the request and window paths do once formation stops
  if (CheckBound) begin : gen_bound
    `VT_ASSUME(BusyDrains, stopped_run_q >= BusyDrainTicks |-> !menu_busy_i)
    `VT_ASSUME(WindowOpensFromRequest,
               ro_window_i && !window_q |-> stopped_run_q < WindowDrainTicks)
    `VT_ASSERT(SwitchWithinBound, track_q |-> age_q <= limit)
  end

  // Check the switch tick, the block after it and the bound
  `VT_ASSERT(SwitchOnQuietTick, switch_now |-> !menu_busy_i && !ro_window_i)
  `VT_ASSERT(BlockNineTicks, switch_now |-> block_o [* SwitchBlockTicks] ##1 (!block_o || switch_now))
`endif

endmodule
