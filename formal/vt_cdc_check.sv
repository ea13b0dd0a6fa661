// Asynchronous queue checks

`include "vt_assert.svh"

module vt_cdc_check #(
    parameter int unsigned Width = 17,
    parameter int unsigned Depth = 4,
    localparam int unsigned AddrWidth = $clog2(Depth),
    localparam int unsigned PtrWidth = AddrWidth + 1
) (
    input logic                wr_clk_i,
    input logic                wr_rst_ni,
    input logic                wr_valid_i,
    input logic [   Width-1:0] wr_data_i,
    input logic                wr_rst_no,
    input logic                rd_clk_i,
    input logic                rd_rst_ni,
    input logic                rd_valid_o,
    input logic [   Width-1:0] rd_data_o,
    input logic                rd_mark_o,
    input logic                wr_rst_n_i,
    input logic                rd_rst_n_i,
    input logic                full_i,
    input logic                mark_i,
    input logic                slot_write_i,
    input logic [PtrWidth-1:0] wr_bin_i,
    input logic [PtrWidth-1:0] wr_gray_i,
    input logic [PtrWidth-1:0] rd_gray_synced_i,
    input logic [PtrWidth-1:0] rd_bin_i,
    input logic [PtrWidth-1:0] rd_gray_i,
    input logic [PtrWidth-1:0] wr_gray_synced_i
);

  // Count words in a range that holds twice the depth, so a difference is never ambiguous
  localparam int unsigned CountWidth = PtrWidth;
  localparam int unsigned GapWidth = 2;
  localparam logic [GapWidth-1:0] LegalGap = GapWidth'(3);
  localparam logic [GapWidth-1:0] ShowGap = GapWidth'(2);
  localparam int unsigned ReleaseEdges = 2;

  function automatic logic [PtrWidth-1:0] to_binary(logic [PtrWidth-1:0] gray);
    logic [PtrWidth-1:0] binary;
    binary[PtrWidth-1] = gray[PtrWidth-1];
    for (int bit_index = PtrWidth - 2; bit_index >= 0; bit_index--) begin
      binary[bit_index] = binary[bit_index+1] ^ gray[bit_index];
    end
    return binary;
  endfunction

  logic write;
  logic drop;
  logic pop;
  logic period_ok;
  logic [CountWidth-1:0] held;
  logic [PtrWidth-1:0] seen_level;
  logic [PtrWidth-1:0] shown_level;
  logic [PtrWidth-1:0] wr_step;
  logic [PtrWidth-1:0] rd_step;

  logic [CountWidth-1:0] written_q;
  logic dropped_q;
  logic wrote_q;
  logic fast_q;
  logic wr_toggle_q;
  logic [PtrWidth-1:0] wr_gray_last_q;

  logic [CountWidth-1:0] read_q;
  logic toggle_seen_q;
  logic [GapWidth-1:0] gap_q;
  logic [PtrWidth-1:0] rd_gray_last_q;

  logic [1:0] wr_release_q;
  logic [1:0] rd_release_q;
  logic shown_slot_written;

  assign write = wr_rst_no && wr_valid_i && !full_i;
  assign drop = wr_rst_no && wr_valid_i && full_i;
  assign pop = rd_rst_n_i && rd_valid_o;
  assign held = written_q - read_q;
  assign seen_level = wr_bin_i - to_binary(rd_gray_synced_i);
  assign shown_level = to_binary(wr_gray_synced_i) - rd_bin_i;
  assign wr_step = wr_gray_i ^ wr_gray_last_q;
  assign rd_step = rd_gray_i ^ rd_gray_last_q;

  // A write to the slot that the reader shows
  assign shown_slot_written = rd_valid_o && slot_write_i &&
      wr_bin_i[AddrWidth-1:0] == rd_bin_i[AddrWidth-1:0];

  // Count the edges of each clock since the read reset was released
  // Only the read reset may reset the pointers, so each side's reset must follow this count
  // alone, whatever the write reset does.
  always_ff @(posedge wr_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      wr_release_q <= '0;
    end else if (wr_release_q != 2'(ReleaseEdges)) begin
      wr_release_q <= wr_release_q + 1'b1;
    end
  end

  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      rd_release_q <= '0;
    end else if (rd_release_q != 2'(ReleaseEdges)) begin
      rd_release_q <= rd_release_q + 1'b1;
    end
  end

  // Count words written and drops on the write side
  always_ff @(posedge wr_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      written_q      <= '0;
      dropped_q      <= 1'b0;
      wrote_q        <= 1'b0;
      wr_toggle_q    <= 1'b0;
      fast_q         <= 1'b0;
      wr_gray_last_q <= '0;
    end else begin
      written_q      <= written_q + CountWidth'(write);
      wrote_q        <= write;
      wr_toggle_q    <= !wr_toggle_q;
      wr_gray_last_q <= wr_gray_i;
      if (drop) begin
        dropped_q <= 1'b1;
      end else if (write) begin
        dropped_q <= 1'b0;
      end
      if (!period_ok) begin
        fast_q <= 1'b1;
      end
    end
  end

  // Count words read and read edges since the last write edge
  // The write edge is seen on the first read edge after it, which is the capture tick of a
  // word written there, so a legal word shows on the read edge that finds the gap at two.
  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      read_q         <= '0;
      toggle_seen_q  <= 1'b0;
      gap_q          <= LegalGap;
      rd_gray_last_q <= '0;
    end else begin
      read_q         <= read_q + CountWidth'(pop);
      toggle_seen_q  <= wr_toggle_q;
      rd_gray_last_q <= rd_gray_i;
      if (toggle_seen_q != wr_toggle_q) begin
        gap_q <= GapWidth'(1);
      end else if (gap_q != LegalGap) begin
        gap_q <= gap_q + 1'b1;
      end
    end
  end

  // A write period is legal with at least three read edges strictly between two write edges
  assign period_ok = toggle_seen_q == wr_toggle_q && gap_q == LegalGap;

`ifdef FORMAL
  // Check pointers, room, marks and timing on the write side
  always_ff @(posedge wr_clk_i) begin
    if (rd_rst_ni) begin
      WriteResetFromRead : assert (wr_rst_n_i == (wr_release_q == 2'(ReleaseEdges)));
    end
    if (wr_rst_n_i) begin
      ShownSlotKept : assert (!shown_slot_written);
      WriteGrayStep : assert ((wr_step & (wr_step - 1'b1)) == '0);
      WriteWithinRoom : assert (seen_level <= PtrWidth'(Depth));
      WriteCarriesMark : assert (!write || mark_i == dropped_q);
      NeverFull : assert (fast_q || !full_i);
    end
  end

  // Check pointers and timing on the read side
  always_ff @(posedge rd_clk_i) begin
    if (rd_rst_ni) begin
      ReadResetFromRead : assert (rd_rst_n_i == (rd_release_q == 2'(ReleaseEdges)));
    end
    if (rd_rst_n_i) begin
      ReadGrayStep : assert ((rd_step & (rd_step - 1'b1)) == '0);
      ReadBehindWrite : assert (shown_level <= PtrWidth'(Depth));
      CaptureTick :
      assert (fast_q || rd_valid_o == (wrote_q && toggle_seen_q == wr_toggle_q && gap_q == ShowGap));
    end
  end

  // Check that no word is read before it is written or lost while held
  always_comb begin
    HeldBounded : assert (held <= CountWidth'(Depth));
  end

  // Reach the corners
  always_ff @(posedge rd_clk_i) begin
    if (rd_rst_n_i) begin
      WordRead : cover (pop);
      MarkedWordRead : cover (pop && rd_mark_o);
      BackToBack : cover (pop && held == CountWidth'(2));
    end
  end

  always_ff @(posedge wr_clk_i) begin
    if (wr_rst_n_i) begin
      WordDropped : cover (drop);
      ReachedFull : cover (full_i);
    end
  end
`else
  // Keep the words written, with their marks, by count
  logic [Width:0] expected_q[2**CountWidth];

  always_ff @(posedge wr_clk_i) begin
    if (write) begin
      expected_q[written_q] <= {dropped_q, wr_data_i};
    end
  end

  // Check resets, pointers, room, marks and timing on the write side
  `VT_ASSERT(WriteResetFromRead, wr_rst_n_i == (wr_release_q == 2'(ReleaseEdges)), wr_clk_i,
             rd_rst_ni)
  `VT_ASSERT(ShownSlotKept, !shown_slot_written, wr_clk_i, wr_rst_n_i)
  `VT_ASSERT(WriteGrayStep, (wr_step & (wr_step - 1'b1)) == '0, wr_clk_i, wr_rst_n_i)
  `VT_ASSERT(WriteWithinRoom, seen_level <= PtrWidth'(Depth), wr_clk_i, wr_rst_n_i)
  `VT_ASSERT(WriteCarriesMark, write |-> mark_i == dropped_q, wr_clk_i, wr_rst_n_i)
  `VT_ASSERT(NeverFull, !fast_q |-> !full_i, wr_clk_i, wr_rst_n_i)
  `VT_ASSERT(WriteHeldBounded, held <= CountWidth'(Depth), wr_clk_i, wr_rst_n_i)

  // Check resets, pointers, timing, order and data on the read side
  `VT_ASSERT(ReadResetFromRead, rd_rst_n_i == (rd_release_q == 2'(ReleaseEdges)), rd_clk_i,
             rd_rst_ni)
  `VT_ASSERT(ReadGrayStep, (rd_step & (rd_step - 1'b1)) == '0, rd_clk_i, rd_rst_n_i)
  `VT_ASSERT(ReadBehindWrite, shown_level <= PtrWidth'(Depth), rd_clk_i, rd_rst_n_i)
  `VT_ASSERT(
      CaptureTick,
      !fast_q |-> rd_valid_o == (wrote_q && toggle_seen_q == wr_toggle_q && gap_q == ShowGap),
      rd_clk_i, rd_rst_n_i)
  `VT_ASSERT(ReadHeldBounded, held <= CountWidth'(Depth), rd_clk_i, rd_rst_n_i)
  `VT_ASSERT(ReadInOrder, pop |-> {rd_mark_o, rd_data_o} == expected_q[read_q], rd_clk_i,
             rd_rst_n_i)
`endif

endmodule
