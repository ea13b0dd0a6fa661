// Formal harness of vt_cdc_fifo

module vt_cdc_formal #(
    parameter bit LegalClocks = 1'b1,
    parameter int unsigned Width = 17,
    parameter int unsigned Depth = 4
) (
    input logic             wr_clk_i,
    input logic             wr_rst_ni,
    input logic             wr_valid_i,
    input logic [Width-1:0] wr_data_i,
    input logic             rd_clk_i,
    input logic             rd_rst_ni,
    input logic             track_i
);

  localparam int unsigned PtrWidth = $clog2(Depth) + 1;
  localparam int unsigned CountWidth = PtrWidth;
  localparam int unsigned WaitWidth = 4;
  localparam logic [WaitWidth-1:0] ShowWait = WaitWidth'(2);
  localparam logic [WaitWidth-1:0] MaxWait = WaitWidth'(Depth + 4);

  logic             wr_rst_n;
  logic             rd_valid;
  logic [Width-1:0] rd_data;
  logic             rd_mark;

  vt_cdc_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_fifo (
      .wr_clk_i,
      .wr_rst_ni,
      .wr_valid_i,
      .wr_data_i,
      .wr_rst_no (wr_rst_n),
      .rd_clk_i,
      .rd_rst_ni,
      .rd_valid_o(rd_valid),
      .rd_data_o (rd_data),
      .rd_mark_o (rd_mark)
  );

  vt_cdc_check #(
      .Width(Width),
      .Depth(Depth)
  ) u_check (
      .wr_clk_i,
      .wr_rst_ni,
      .wr_valid_i,
      .wr_data_i,
      .wr_rst_no       (wr_rst_n),
      .rd_clk_i,
      .rd_rst_ni,
      .rd_valid_o      (rd_valid),
      .rd_data_o       (rd_data),
      .rd_mark_o       (rd_mark),
      .wr_rst_n_i      (u_fifo.wr_rst_n),
      .rd_rst_n_i      (u_fifo.rd_rst_n),
      .full_i          (u_fifo.full),
      .mark_i          (u_fifo.mark),
      .slot_write_i    (u_fifo.slot_write),
      .wr_bin_i        (u_fifo.wr_bin),
      .wr_gray_i       (u_fifo.wr_gray_q),
      .rd_gray_synced_i(u_fifo.rd_gray_synced),
      .rd_bin_i        (u_fifo.rd_bin_q),
      .rd_gray_i       (u_fifo.rd_gray_q),
      .wr_gray_synced_i(u_fifo.wr_gray_synced)
  );

  // Hold the read reset, which resets the whole queue, until both clocks have risen
  logic wr_started = 1'b0;
  logic rd_started = 1'b0;

  always_ff @(posedge wr_clk_i) wr_started <= 1'b1;
  always_ff @(posedge rd_clk_i) rd_started <= 1'b1;

  always_comb begin
    if (!(wr_started && rd_started)) assume (!rd_rst_ni);
  end

  // Keep three read edges between write edges
  // Both clocks are free inputs, and each formal step may raise either, both or neither.
  if (LegalClocks) begin : gen_legal
    always_ff @(posedge wr_clk_i) begin
      WritePeriod : assume (u_check.period_ok);
    end
  end

  // Follow one word, chosen freely, from its write to its read
  // It is tagged with the count of words written before it since the last read reset, and the
  // read that finds that count must return its data and the mark of a drop just before it. A
  // write reset alone does not release the word.
  logic                  armed_q;
  logic                  done_q;
  logic [CountWidth-1:0] tag_q;
  logic [     Width-1:0] tracked_data_q;
  logic                  tracked_mark_q;
  logic [ WaitWidth-1:0] wait_q;
  logic                  arm;
  logic                  pending;
  logic                  tracked_read;

  assign arm          = !armed_q && u_check.write && track_i;
  assign pending      = armed_q && !done_q;
  assign tracked_read = u_check.pop && u_check.read_q == tag_q;

  always_ff @(posedge wr_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      armed_q <= 1'b0;
    end else if (arm) begin
      armed_q <= 1'b1;
    end
  end

  always_ff @(posedge wr_clk_i) begin
    if (arm) begin
      tag_q          <= u_check.written_q;
      tracked_data_q <= wr_data_i;
      tracked_mark_q <= u_check.dropped_q;
    end
  end

  // Count read edges while the word is held
  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      done_q <= 1'b0;
      wait_q <= '0;
    end else if (pending) begin
      done_q <= tracked_read;
      if (wait_q != '1) wait_q <= wait_q + 1'b1;
    end
  end

  // Check the word once read, and that it is read in time
  always_ff @(posedge rd_clk_i) begin
    if (pending) begin
      TrackedData : assert (!tracked_read || rd_data == tracked_data_q);
      TrackedMark : assert (!tracked_read || rd_mark == tracked_mark_q);
      TrackedInTime : assert (wait_q < MaxWait);
      if (LegalClocks) begin
        TrackedOnTick : assert (tracked_read == (wait_q == ShowWait));
      end
    end
  end

  // Reach a marked word with free clocks, and a word read on its tick with legal clocks
  if (LegalClocks) begin : gen_legal_cover
    always_ff @(posedge rd_clk_i) begin
      TrackedOnTickRead : cover (pending && tracked_read && wait_q == ShowWait);
    end
  end else begin : gen_free_cover
    always_ff @(posedge rd_clk_i) begin
      TrackedMarkedRead : cover (pending && tracked_read && tracked_mark_q);
    end
  end

  // Strengthen the induction with the counts and the tracked slot
  // These facts are proved with the properties, and tie the checker's counts to the pointers
  // and the tracked word to the slot that holds it until it is read.
  localparam int unsigned AddrWidth = PtrWidth - 1;

  logic [CountWidth-1:0] ahead;
  logic [CountWidth-1:0] before_last;

  assign ahead       = tag_q - u_check.read_q;
  assign before_last = u_check.written_q - CountWidth'(u_check.wrote_q);

  always_comb begin
    assert (u_check.written_q == u_fifo.wr_bin);
    assert (u_check.read_q == u_fifo.rd_bin_q);
    assert (u_check.dropped_q == u_fifo.mark);
    assert (u_fifo.wr_gray_last_q == (before_last ^ (before_last >> 1)));
    if (pending) begin
      assert (ahead < u_check.held);
      assert (u_fifo.mem_q[tag_q[AddrWidth-1:0]] == {tracked_mark_q, tracked_data_q});
    end
  end

endmodule
