// Asynchronous queue

`include "vt_assert.svh"

module vt_cdc_fifo #(
    parameter int unsigned Width = 17,
    parameter int unsigned Depth = 4,
    localparam int unsigned AddrWidth = $clog2(Depth),
    localparam int unsigned PtrWidth = AddrWidth + 1
) (
    input  logic             wr_clk_i,
    input  logic             wr_rst_ni,
    input  logic             wr_valid_i,
    input  logic [Width-1:0] wr_data_i,
    output logic             wr_rst_no,
    input  logic             rd_clk_i,
    input  logic             rd_rst_ni,
    output logic             rd_valid_o,
    output logic [Width-1:0] rd_data_o,
    output logic             rd_mark_o
);

  // Gray pointers differ in exactly their two top bits when the queue is full
  localparam logic [PtrWidth-1:0] FullMask = PtrWidth'(3) << (PtrWidth - 2);

  function automatic logic [PtrWidth-1:0] to_binary(logic [PtrWidth-1:0] gray);
    logic [PtrWidth-1:0] binary;
    binary[PtrWidth-1] = gray[PtrWidth-1];
    for (int bit_index = PtrWidth - 2; bit_index >= 0; bit_index--) begin
      binary[bit_index] = binary[bit_index+1] ^ gray[bit_index];
    end
    return binary;
  endfunction

  logic input_rst_src_n;
  logic input_rst_n;
  logic wr_rst_n;
  logic rd_rst_n;

  logic [PtrWidth-1:0] wr_gray_q;
  logic [PtrWidth-1:0] wr_gray_last_q;
  logic [PtrWidth-1:0] wr_bin;
  logic [PtrWidth-1:0] wr_bin_next;
  logic [PtrWidth-1:0] wr_step;
  logic [PtrWidth-1:0] rd_gray_synced;
  logic full;
  logic push;
  logic drop;
  logic advanced;
  logic mark;
  logic slot_write;
  logic mark_q;
  logic [Width:0] mem_q[Depth];

  logic [PtrWidth-1:0] rd_bin_d, rd_bin_q;
  logic [PtrWidth-1:0] rd_gray_q;
  logic [PtrWidth-1:0] wr_gray_synced;

  // Reset the input by either reset and the pointers by the read reset alone
  // A write reset alone must not reach the read side, whose outputs feed registers that it
  // does not reset, nor the write pointer, whose reset would move several bits at once.
  assign input_rst_src_n = wr_rst_ni & rd_rst_ni;

  vt_rst_sync u_input_rst_sync (
      .clk_i (wr_clk_i),
      .rst_ni(input_rst_src_n),
      .rst_no(input_rst_n)
  );

  vt_rst_sync u_wr_rst_sync (
      .clk_i (wr_clk_i),
      .rst_ni(rd_rst_ni),
      .rst_no(wr_rst_n)
  );

  vt_rst_sync u_rd_rst_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_ni),
      .rst_no(rd_rst_n)
  );

  assign wr_rst_no = input_rst_n;

  // Bring each pointer into the other clock
  vt_sync #(
      .Width(PtrWidth)
  ) u_rd_gray_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_n),
      .d_i   (rd_gray_q),
      .q_o   (rd_gray_synced)
  );

  vt_sync #(
      .Width(PtrWidth)
  ) u_wr_gray_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_n),
      .d_i   (wr_gray_q),
      .q_o   (wr_gray_synced)
  );

  // Write or drop the presented word
  // The input reset withdraws a push at any point of a write cycle. A push therefore flips
  // only the one pointer bit that the step selects, so a withdrawn push can leave that bit at
  // its old or new value but never a mixed pointer.
  assign wr_bin      = to_binary(wr_gray_q);
  assign wr_bin_next = wr_bin + 1'b1;
  assign wr_step     = wr_gray_q ^ wr_bin_next ^ (wr_bin_next >> 1);
  assign full        = (wr_gray_q ^ rd_gray_synced) == FullMask;
  assign push        = input_rst_n && wr_valid_i && !full;
  assign drop        = input_rst_n && wr_valid_i && full;

  // Keep the mark of a drop until the pointer has moved
  // The mark clears on the registered move, not on the push, so it agrees with the pointer
  // whichever way a withdrawn push resolves.
  assign advanced    = wr_gray_q != wr_gray_last_q;
  assign mark        = mark_q && !advanced;

  always_ff @(posedge wr_clk_i or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_gray_q      <= '0;
      wr_gray_last_q <= '0;
      mark_q         <= 1'b0;
    end else begin
      wr_gray_q      <= wr_gray_q ^ (wr_step & {PtrWidth{push}});
      wr_gray_last_q <= wr_gray_q;
      mark_q         <= drop || mark;
    end
  end

  // Store the word with its mark in the slot at the pointer on every edge with room
  // The reader cannot see that slot yet. Neither the enable nor the word depends on the input
  // reset, so a withdrawn push that resolves to a move still publishes a whole word. The word
  // must therefore come from flops that the input reset does not clear.
  assign slot_write = !full;

  always_ff @(posedge wr_clk_i) begin
    if (slot_write) begin
      mem_q[wr_bin[AddrWidth-1:0]] <= {mark, wr_data_i};
    end
  end

  // Take the oldest word on every tick that holds one
  assign rd_valid_o = rd_gray_q != wr_gray_synced;
  assign rd_bin_d   = rd_bin_q + PtrWidth'(rd_valid_o);

  always_ff @(posedge rd_clk_i or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else begin
      rd_bin_q  <= rd_bin_d;
      rd_gray_q <= rd_bin_d ^ (rd_bin_d >> 1);
    end
  end

  // Read the slot across the clocks without a synchronizer
  // A slot is published by the write edge that moves the pointer, which the reader sees two
  // read edges later, and it is not written again until its read has crossed back. Synthesis
  // must treat the slot and Gray pointer paths as asynchronous, with their skew kept under a
  // read period so that the synchronizers never see two pointer bits change at once.
  assign {rd_mark_o, rd_data_o} = mem_q[rd_bin_q[AddrWidth-1:0]];

  `VT_ASSERT_INIT(DepthPowerOfTwo, Depth >= 2 && (Depth & (Depth - 1)) == 0)

  // Check the write side
  `VT_ASSERT(WriteValidKnown, !$isunknown(wr_valid_i), wr_clk_i, input_rst_n)
  // Check pushes, not the two releases, because both synchronizers take a release that meets
  // an edge independently and can leave reset one edge apart
  `VT_ASSERT(PushOutsideWriteReset, push |-> wr_rst_n, wr_clk_i, input_rst_n)
  `VT_ASSERT(WriteStepOneBit, $onehot(wr_step), wr_clk_i, wr_rst_n)
  `VT_ASSERT(WriteGrayStep, $onehot0(wr_gray_q ^ $past(wr_gray_q)), wr_clk_i, wr_rst_n)
  `VT_ASSERT(WriteMovesOnPush, advanced == $past(push), wr_clk_i, wr_rst_n)
  `VT_COVER(WordDropped, drop, wr_clk_i, wr_rst_n)
  `VT_COVER(PushAfterDrop, push && mark, wr_clk_i, wr_rst_n)

  // Check the read side
  `VT_ASSERT(ReadValidKnown, !$isunknown(rd_valid_o), rd_clk_i, rd_rst_n)
  `VT_ASSERT(ReadGrayStep, $onehot0(rd_gray_q ^ $past(rd_gray_q)), rd_clk_i, rd_rst_n)
  `VT_ASSERT(ReadGrayMatches, rd_gray_q == (rd_bin_q ^ (rd_bin_q >> 1)), rd_clk_i, rd_rst_n)
  `VT_ASSERT(HeadKnown, rd_valid_o |-> !$isunknown({rd_mark_o, rd_data_o}), rd_clk_i, rd_rst_n)
  `VT_COVER(WordRead, rd_valid_o, rd_clk_i, rd_rst_n)
  `VT_COVER(MarkedWordRead, rd_valid_o && rd_mark_o, rd_clk_i, rd_rst_n)

endmodule
