// First-word fall-through FIFO

`include "vt_assert.svh"

module vt_fifo #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 4,
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned LevelWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  push_i,
    input  logic [     Width-1:0] wdata_i,
    input  logic                  pop_i,
    output logic [     Width-1:0] rdata_o,
    output logic                  full_o,
    output logic                  empty_o,
    output logic [LevelWidth-1:0] level_o
);

  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);
  localparam logic [LevelWidth-1:0] FullLevel = LevelWidth'(Depth);

  logic [Width-1:0] mem_q[Depth];
  logic [PtrWidth-1:0] wptr_d, wptr_q;
  logic [PtrWidth-1:0] rptr_d, rptr_q;
  logic [LevelWidth-1:0] level_d, level_q;
  logic full_d, full_q;
  logic empty_d, empty_q;
  logic push_ok;
  logic pop_ok;

  // Ignore an illegal push or pop so the pointers stay consistent
  assign push_ok = push_i && !full_q;
  assign pop_ok  = pop_i && !empty_q;

  // Advance pointers and level
  always_comb begin
    wptr_d  = wptr_q;
    rptr_d  = rptr_q;
    level_d = level_q;
    if (push_ok) begin
      wptr_d = (wptr_q == LastPtr) ? '0 : wptr_q + 1'b1;
    end
    if (pop_ok) begin
      rptr_d = (rptr_q == LastPtr) ? '0 : rptr_q + 1'b1;
    end
    if (push_ok && !pop_ok) begin
      level_d = level_q + 1'b1;
    end else if (pop_ok && !push_ok) begin
      level_d = level_q - 1'b1;
    end
    full_d  = level_d == FullLevel;
    empty_d = level_d == '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q  <= '0;
      rptr_q  <= '0;
      level_q <= '0;
      full_q  <= 1'b0;
      empty_q <= 1'b1;
    end else begin
      wptr_q  <= wptr_d;
      rptr_q  <= rptr_d;
      level_q <= level_d;
      full_q  <= full_d;
      empty_q <= empty_d;
    end
  end

  // Store pushed words
  always_ff @(posedge clk_i) begin
    if (push_ok) begin
      mem_q[wptr_q] <= wdata_i;
    end
  end

  assign rdata_o = mem_q[rptr_q];
  assign full_o  = full_q;
  assign empty_o = empty_q;
  assign level_o = level_q;

  `VT_ASSERT_INIT(DepthPositive, Depth >= 1)

  // Check the handshake and the level
  `VT_ASSERT(NoPushWhenFull, !(push_i && full_o))
  `VT_ASSERT(NoPopWhenEmpty, !(pop_i && empty_o))
  `VT_ASSERT(LevelBounded, 32'(level_o) <= Depth)
  `VT_ASSERT(FullMatchesLevel, full_o == (level_o == FullLevel))
  `VT_ASSERT(EmptyMatchesLevel, empty_o == (level_o == '0))
  `VT_ASSERT(HeadKnown, !empty_o |-> !$isunknown(rdata_o))
  `VT_COVER(ReachedFull, full_o)
  `VT_COVER(PushPopWhenFull, full_o && pop_i)

endmodule
