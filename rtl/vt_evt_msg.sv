// Message queue with a stream reader and a link reader

`include "vt_assert.svh"

module vt_evt_msg
  import vt_pkg::*;
#(
    parameter int unsigned Width = 128,
    parameter int unsigned Depth = 8,
    parameter int unsigned Beats = 3,
    localparam int unsigned BeatIndexWidth = (Beats > 1) ? $clog2(Beats) : 1,
    localparam int unsigned LevelWidth = $clog2(Depth + 1)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Accepts
    input  logic                        push_i,
    input  logic   [         Width-1:0] wdata_i,
    input  route_t                      route_i,
    // Stream reader
    output logic   [         Width-1:0] head_o,
    output logic   [BeatIndexWidth-1:0] beat_o,
    input  beat_t                       beat_data_i,
    output beat_t                       tdata_o,
    output logic                        tvalid_o,
    input  logic                        tready_i,
    output logic                        tlast_o,
    // Link reader
    input  logic                        link_enable_i,
    output logic                        link_valid_o,
    output logic   [         Width-1:0] link_head_o,
    output logic                        link_again_o,
    input  logic                        link_start_i,
    input  logic                        link_sent_i,
    input  logic                        link_finish_i,
    input  logic                        link_rewind_i,
    output logic                        link_abandon_o,
    // Fifo test
    output logic                        full_o,
    output logic   [    LevelWidth-1:0] level_o
);

  localparam int unsigned SlotWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned PtrWidth = SlotWidth + 1;
  localparam logic [PtrWidth-1:0] FullSpan = PtrWidth'(Depth);

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [PtrWidth-1:0] ptr_t;

  // Offset from the oldest entry of the first bit set, Depth when none is
  function automatic ptr_t first_offset(logic [Depth-1:0] bits, slot_t oldest);
    ptr_t offset;
    offset = FullSpan;
    for (int k = int'(Depth) - 1; k >= 0; k--) begin
      if (bits[oldest+slot_t'(k)]) begin
        offset = ptr_t'(k);
      end
    end
    return offset;
  endfunction

  logic [Width-1:0] mem_q[Depth];
  logic [Depth-1:0] stream_pending_d, stream_pending_q;
  logic [Depth-1:0] link_pending_d, link_pending_q;
  logic [Depth-1:0] started_d, started_q;
  ptr_t write_ptr_q, oldest_ptr_q;
  ptr_t occupancy, occupancy_d;
  ptr_t stream_ptr_d, stream_ptr_q;
  ptr_t link_ptr_d, link_ptr_q;
  slot_t write_slot, oldest_slot, stream_slot, link_slot;
  route_t route;

  logic   queue_full;
  logic   oldest_held;
  logic   release_entry;
  logic   release_q;
  logic full_d, full_q;
  logic [LevelWidth-1:0] count_d, count_q;

  logic advance;
  logic load;
  logic last_beat;
  logic stream_here;
  logic stream_wanted;
  logic stream_pass;
  logic stream_done;
  logic [BeatIndexWidth-1:0] beat_q;
  logic tvalid_q;
  logic tlast_q;
  beat_t tdata_q;

  ptr_t stream_oldest, link_oldest, link_rewind_at;
  logic [Depth-1:0] stream_clear, link_clear;
  logic link_any;
  logic link_finishes;
  logic link_here;
  logic link_pass;

  assign write_slot  = slot_t'(write_ptr_q);
  assign oldest_slot = slot_t'(oldest_ptr_q);
  assign stream_slot = slot_t'(stream_ptr_q);
  assign link_slot   = slot_t'(link_ptr_q);
  assign route       = route_of(route_i);
  assign occupancy   = write_ptr_q - oldest_ptr_q;
  assign queue_full  = occupancy == FullSpan;
  assign oldest_held = write_ptr_q != oldest_ptr_q;

  // Store the message at the accept
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[write_slot] <= wdata_i;
    end
  end

  // Find the oldest entry that each port still owes
  assign stream_oldest  = first_offset(stream_pending_q, oldest_slot);
  assign link_oldest    = first_offset(link_pending_q, oldest_slot);
  assign link_any       = |link_pending_q;

  // Finish or abandon the link's oldest entry
  // While the link enable is clear a finish is ignored and the oldest entry that waits for the
  // link is dropped instead, one a tick.
  assign link_abandon_o = link_any && !link_enable_i;
  assign link_finishes  = link_any && (link_finish_i || !link_enable_i);

  always_comb begin
    stream_clear = '0;
    link_clear   = '0;
    if (stream_done) begin
      stream_clear[oldest_slot+slot_t'(stream_oldest)] = 1'b1;
    end
    if (link_finishes) begin
      link_clear[oldest_slot+slot_t'(link_oldest)] = 1'b1;
    end
  end

  // Release the oldest entry once neither port owes it
  // Each port finishes its own oldest entry, so this needs only the oldest entry's bits and not
  // the search.
  assign release_entry = oldest_held &&
      (!stream_pending_q[oldest_slot] || stream_done) &&
      (!link_pending_q[oldest_slot] || link_finish_i || !link_enable_i);

  // Update the pending and started bits
  always_comb begin
    stream_pending_d = stream_pending_q & ~stream_clear;
    link_pending_d   = link_pending_q & ~link_clear;
    started_d        = started_q;
    if (link_start_i) begin
      started_d[link_slot] = 1'b1;
    end
    if (push_i) begin
      stream_pending_d[write_slot] = route[RouteStream];
      link_pending_d[write_slot]   = route[RouteSpw];
      started_d[write_slot]        = 1'b0;
    end
  end

  // Load the next stream beat, or pass an entry that is not for the stream
  // A reader that has caught up with the write pointer of a full queue indexes the oldest
  // entry's slot, so its pending bit counts only while the reader is behind the write pointer.
  // tready only steers the load and the pointer, never tvalid directly.
  assign stream_here   = stream_ptr_q != write_ptr_q;
  assign stream_wanted = stream_here && stream_pending_q[stream_slot];
  assign stream_pass   = stream_here && !stream_pending_q[stream_slot];
  assign load          = advance && stream_wanted;
  assign stream_done   = tvalid_q && tready_i && tlast_q;

  always_comb begin
    stream_ptr_d = stream_ptr_q;
    if ((load && last_beat) || stream_pass) begin
      stream_ptr_d = stream_ptr_q + 1'b1;
    end
  end

  // Move the link pointer
  // An entry dropped at the pointer is passed on the next tick. If the entry at the pointer, or
  // the one that a rewind picks, is released on this tick, the pointer steps past it at once,
  // so that it never falls behind the oldest entry.
  assign link_here = link_ptr_q != write_ptr_q;
  assign link_pass = link_here &&
      (link_sent_i || !link_pending_q[link_slot] || (release_entry && link_ptr_q == oldest_ptr_q));
  assign link_rewind_at = (link_oldest == FullSpan) ? write_ptr_q : oldest_ptr_q + link_oldest;

  always_comb begin
    link_ptr_d = link_ptr_q;
    if (link_rewind_i) begin
      link_ptr_d = (release_entry && link_rewind_at == oldest_ptr_q) ? link_rewind_at + 1'b1 :
          link_rewind_at;
    end else if (link_pass) begin
      link_ptr_d = link_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q      <= '0;
      oldest_ptr_q     <= '0;
      stream_ptr_q     <= '0;
      link_ptr_q       <= '0;
      stream_pending_q <= '0;
      link_pending_q   <= '0;
      started_q        <= '0;
    end else begin
      write_ptr_q      <= write_ptr_q + ptr_t'(push_i);
      oldest_ptr_q     <= oldest_ptr_q + ptr_t'(release_entry);
      stream_ptr_q     <= stream_ptr_d;
      link_ptr_q       <= link_ptr_d;
      stream_pending_q <= stream_pending_d;
      link_pending_q   <= link_pending_d;
      started_q        <= started_d;
    end
  end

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

  // Flag a full queue for the next tick
  // full_q is the registered view of the next tick's occupancy, so an accept on the tick that
  // reads full_o cannot overflow the queue.
  assign occupancy_d = occupancy + ptr_t'(push_i) - ptr_t'(release_entry);
  assign full_d = occupancy_d == FullSpan;

  // Report the count of the Fifo test
  // The count takes a release off one tick late, so it equals the accepts before this tick less
  // the releases two ticks ago or earlier.
  always_comb begin
    count_d = count_q;
    if (push_i && !release_q) begin
      count_d = count_q + 1'b1;
    end else if (release_q && !push_i) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q    <= 1'b0;
      release_q <= 1'b0;
      count_q   <= '0;
    end else begin
      full_q    <= full_d;
      release_q <= release_entry;
      count_q   <= count_d;
    end
  end

  assign head_o       = mem_q[stream_slot];
  assign beat_o       = beat_q;
  assign tdata_o      = tdata_q;
  assign tvalid_o     = tvalid_q;
  assign tlast_o      = tlast_q;
  assign link_valid_o = link_here && link_pending_q[link_slot];
  assign link_head_o  = mem_q[link_slot];
  assign link_again_o = started_q[link_slot];
  assign full_o       = full_q;
  assign level_o      = count_q;

  `VT_ASSERT_INIT(DepthPowerOfTwo, Depth == 2 ** SlotWidth)

  // Check the stream reader
  `VT_ASSERT(BeatOnlyInsideEntry, beat_q != '0 |-> stream_wanted)

  // Check the queue and its readers
  `VT_ASSERT(PushOnlyWithRoom, push_i |-> !full_q && !queue_full)
  `VT_ASSERT(OccupancyBounded, occupancy <= FullSpan)
  `VT_ASSERT(CountBounded, count_q <= LevelWidth'(Depth))
  `VT_ASSERT(CountTrailsOccupancy, count_q == LevelWidth'(occupancy) + LevelWidth'(release_q))
  `VT_ASSERT(FullMatchesOccupancy, full_q == queue_full)
  `VT_ASSERT(StreamReaderInQueue, stream_ptr_q - oldest_ptr_q <= occupancy)
  `VT_ASSERT(LinkReaderInQueue, link_ptr_q - oldest_ptr_q <= occupancy)
  `VT_ASSERT(StreamDoneOwed, stream_done |-> stream_oldest != FullSpan)
  `VT_ASSERT(ReleaseOnlyFinished,
             release_entry |-> !stream_pending_d[oldest_slot] && !link_pending_d[oldest_slot])

  // Check the packetizer's pulses
  // A start or sent pulse can trail the link enable's fall by a few ticks and then name an
  // entry that was just abandoned, which the pointer tolerates, so those ticks are not checked.
  `VT_ASSERT(LinkStartOnlyWhenValid,
             link_enable_i [* 3] ##1 link_enable_i && link_start_i |-> link_valid_o)
  `VT_ASSERT(LinkSentOnlyWhenValid,
             link_enable_i [* 3] ##1 link_enable_i && link_sent_i |-> link_valid_o)
  `VT_ASSERT(LinkFinishOnlySent,
             link_finish_i && link_enable_i |-> link_oldest < link_ptr_q - oldest_ptr_q)

  `VT_COVER(StreamSkips, stream_pass)
  `VT_COVER(LinkSkips, link_here && !link_pending_q[link_slot] && !link_rewind_i)
  `VT_COVER(LinkRewinds, link_rewind_i && link_any && link_ptr_d != link_ptr_q)
  `VT_COVER(LinkAbandons, link_abandon_o)
  `VT_COVER(ReleaseWaitsOnLink,
            oldest_held && !stream_pending_q[oldest_slot] && link_pending_q[oldest_slot])
  `VT_COVER(FullForLinkOnly, count_q == LevelWidth'(Depth) && stream_pending_q == '0)
  `VT_COVER(QueueFull, full_q)
  `VT_COVER(BackToBackEntries, stream_done && load)

endmodule
