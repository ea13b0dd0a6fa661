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

  logic queue_rst_n;
  logic wr_rst_n;
  logic rd_rst_n;

  logic [PtrWidth-1:0] wr_bin_d, wr_bin_q;
  logic [PtrWidth-1:0] wr_gray_q;
  logic [PtrWidth-1:0] rd_gray_synced;
  logic full;
  logic push;
  logic drop;
  logic mark_q;
  logic [Width:0] mem_q[Depth];

  logic [PtrWidth-1:0] rd_bin_d, rd_bin_q;
  logic [PtrWidth-1:0] rd_gray_q;
  logic [PtrWidth-1:0] wr_gray_synced;

  // Reset both sides by either reset
  // The AND reaches only the asynchronous inputs of the two reset synchronizers, so each side
  // enters reset at once and leaves it in its own clock.
  assign queue_rst_n = wr_rst_ni & rd_rst_ni;

  vt_rst_sync u_wr_rst_sync (
      .clk_i (wr_clk_i),
      .rst_ni(queue_rst_n),
      .rst_no(wr_rst_n)
  );

  vt_rst_sync u_rd_rst_sync (
      .clk_i (rd_clk_i),
      .rst_ni(queue_rst_n),
      .rst_no(rd_rst_n)
  );

  assign wr_rst_no = wr_rst_n;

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
  assign full     = (wr_gray_q ^ rd_gray_synced) == FullMask;
  assign push     = wr_rst_n && wr_valid_i && !full;
  assign drop     = wr_rst_n && wr_valid_i && full;
  assign wr_bin_d = wr_bin_q + PtrWidth'(push);

  always_ff @(posedge wr_clk_i or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
      mark_q    <= 1'b0;
    end else begin
      wr_bin_q  <= wr_bin_d;
      wr_gray_q <= wr_bin_d ^ (wr_bin_d >> 1);
      if (drop) begin
        mark_q <= 1'b1;
      end else if (push) begin
        mark_q <= 1'b0;
      end
    end
  end

  // Store the word with its mark
  always_ff @(posedge wr_clk_i) begin
    if (push) begin
      mem_q[wr_bin_q[AddrWidth-1:0]] <= {mark_q, wr_data_i};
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
  // A slot is written on the write edge that moves the pointer, which the reader sees two read
  // edges later, and it is not written again until its read has crossed back. Synthesis must
  // treat the slot and Gray pointer paths as asynchronous, with their skew kept under a read
  // period so that the synchronizers never see two pointer bits change at once.
  assign {rd_mark_o, rd_data_o} = mem_q[rd_bin_q[AddrWidth-1:0]];

  `VT_ASSERT_INIT(DepthPowerOfTwo, Depth >= 2 && (Depth & (Depth - 1)) == 0)

  // Check the write side
  `VT_ASSERT(WriteValidKnown, !$isunknown(wr_valid_i), wr_clk_i, wr_rst_n)
  `VT_ASSERT(WriteGrayStep, $onehot0(wr_gray_q ^ $past(wr_gray_q)), wr_clk_i, wr_rst_n)
  `VT_ASSERT(WriteGrayMatches, wr_gray_q == (wr_bin_q ^ (wr_bin_q >> 1)), wr_clk_i, wr_rst_n)
  `VT_COVER(WordDropped, drop, wr_clk_i, wr_rst_n)

  // Check the read side
  `VT_ASSERT(ReadValidKnown, !$isunknown(rd_valid_o), rd_clk_i, rd_rst_n)
  `VT_ASSERT(ReadGrayStep, $onehot0(rd_gray_q ^ $past(rd_gray_q)), rd_clk_i, rd_rst_n)
  `VT_ASSERT(ReadGrayMatches, rd_gray_q == (rd_bin_q ^ (rd_bin_q >> 1)), rd_clk_i, rd_rst_n)
  `VT_ASSERT(HeadKnown, rd_valid_o |-> !$isunknown({rd_mark_o, rd_data_o}), rd_clk_i, rd_rst_n)
  `VT_COVER(WordRead, rd_valid_o, rd_clk_i, rd_rst_n)
  `VT_COVER(MarkedWordRead, rd_valid_o && rd_mark_o, rd_clk_i, rd_rst_n)

endmodule
