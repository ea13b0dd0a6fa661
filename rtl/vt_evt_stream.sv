// Reserved queue with an AXI4-Stream beat output

`include "vt_assert.svh"

module vt_evt_stream
  import vt_pkg::*;
#(
    parameter int unsigned Width = 128,
    parameter int unsigned Depth = 8,
    parameter int unsigned Beats = 2,
    localparam int unsigned BeatIndexWidth = (Beats > 1) ? $clog2(Beats) : 1,
    localparam int unsigned LevelWidth = $clog2(Depth + 1)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       reserve_i,
    input  logic                       push_i,
    input  logic  [         Width-1:0] wdata_i,
    output logic  [         Width-1:0] head_o,
    output logic  [BeatIndexWidth-1:0] beat_o,
    input  beat_t                      beat_data_i,
    output beat_t                      tdata_o,
    output logic                       tvalid_o,
    input  logic                       tready_i,
    output logic                       tlast_o,
    output logic                       full_o,
    output logic  [    LevelWidth-1:0] level_o
);

  localparam logic [LevelWidth-1:0] FullLevel = LevelWidth'(Depth);

  logic queue_full;
  logic queue_empty;
  logic [LevelWidth-1:0] queue_level;
  logic advance;
  logic load;
  logic last_beat;
  logic pop;
  logic [BeatIndexWidth-1:0] beat_q;
  logic tvalid_q;
  logic tlast_q;
  beat_t tdata_q;
  logic done;
  logic [LevelWidth-1:0] level_d, level_q;
  logic full_d, full_q;
  logic done_q;
  logic [LevelWidth-1:0] count_d, count_q;

  // Hold whole entries
  vt_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .wdata_i(wdata_i),
      .pop_i  (pop),
      .rdata_o(head_o),
      .full_o (queue_full),
      .empty_o(queue_empty),
      .level_o(queue_level)
  );

  // Load the next beat into the output register
  assign load = advance && !queue_empty;
  assign pop  = load && last_beat;

  // Drive the stream output register
  // The register's outputs keep the names that the proof harnesses read.
  vt_evt_out #(
      .Beats(Beats)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .advance_o  (advance),
      .load_i     (load),
      .beat_data_i(beat_data_i),
      .beat_o     (beat_q),
      .last_beat_o(last_beat),
      .tdata_o    (tdata_q),
      .tvalid_o   (tvalid_q),
      .tready_i   (tready_i),
      .tlast_o    (tlast_q)
  );

  // Track reserved and held entries
  // An entry is counted from its reservation until its last beat is taken, and full_q is the
  // registered view of the next tick's level, so a reservation on the tick that reads full_o
  // cannot overflow the queue.
  assign done = tvalid_q && tready_i && tlast_q;

  always_comb begin
    level_d = level_q;
    if (reserve_i && !done) begin
      level_d = level_q + 1'b1;
    end else if (done && !reserve_i) begin
      level_d = level_q - 1'b1;
    end
    full_d = level_d >= FullLevel;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
      full_q  <= 1'b0;
    end else begin
      level_q <= level_d;
      full_q  <= full_d;
    end
  end

  // Report the count of the Fifo test
  // The reported count takes a last beat off one tick later than level_q, so it equals the
  // reservations before this tick less the entries completed two ticks ago or earlier.
  always_comb begin
    count_d = count_q;
    if (reserve_i && !done_q) begin
      count_d = count_q + 1'b1;
    end else if (done_q && !reserve_i) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q  <= 1'b0;
      count_q <= '0;
    end else begin
      done_q  <= done;
      count_q <= count_d;
    end
  end

  assign beat_o   = beat_q;
  assign tdata_o  = tdata_q;
  assign tvalid_o = tvalid_q;
  assign tlast_o  = tlast_q;
  assign full_o   = full_q;
  assign level_o  = count_q;

  // Check the reservations
  `VT_ASSERT(ReserveOnlyWithRoom, reserve_i |-> !full_q)
  `VT_ASSERT(LevelBounded, level_q <= FullLevel && count_q <= FullLevel)
  `VT_ASSERT(CountTrailsLevel, count_q == level_q + LevelWidth'(done_q))
  `VT_ASSERT(FullMatchesLevel, full_q == (level_q == FullLevel))
  `VT_ASSERT(PushOnlyWithRoom, push_i |-> !queue_full)
  `VT_ASSERT(QueueWithinReservation, queue_level <= level_q)
  `VT_ASSERT(DoneOnlyWhenReserved, done |-> level_q != '0)
  `VT_ASSERT(BeatIdleBetweenEntries, queue_empty |-> beat_q == '0)
  `VT_COVER(ReservationsFull, full_q)
  `VT_COVER(BackToBackEntries, done && load)

endmodule
