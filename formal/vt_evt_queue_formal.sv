// Formal harness of the message queue

module vt_evt_queue_formal
  import vt_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input logic   push_i,
    input route_t route_i,
    input logic   tready_i,
    input logic   link_enable_i,
    input logic   link_start_i,
    input logic   link_sent_i,
    input logic   link_finish_i,
    input logic   link_rewind_i
);

  localparam int unsigned Depth = MsgDepth;
  localparam int unsigned TagWidth = 5;
  localparam int unsigned IndexWidth = $clog2(Depth);
  localparam int unsigned BeatIndexWidth = $clog2(MsgBeats);
  localparam int unsigned LevelWidth = $clog2(Depth + 1);

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [IndexWidth-1:0] index_t;

  // Reset on the first tick only
  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  always_comb assume (rst_ni == started);

  // Each entry holds the accept's number modulo 32, and each beat names its entry and place
  tag_t accept_count_q, release_count_q, release_prev_q;
  tag_t head, link_head;
  logic [BeatIndexWidth-1:0] beat;
  beat_t tdata;
  logic tvalid, tlast;
  logic link_valid, link_again, link_abandon;
  logic full;
  logic [LevelWidth-1:0] level;

  vt_evt_msg #(
      .Width(TagWidth),
      .Depth(Depth),
      .Beats(MsgBeats)
  ) u_msg (
      .clk_i,
      .rst_ni,
      .push_i,
      .wdata_i       (accept_count_q),
      .route_i,
      .head_o        (head),
      .beat_o        (beat),
      .beat_data_i   (beat_t'({beat, head})),
      .tdata_o       (tdata),
      .tvalid_o      (tvalid),
      .tready_i,
      .tlast_o       (tlast),
      .link_enable_i,
      .link_valid_o  (link_valid),
      .link_head_o   (link_head),
      .link_again_o  (link_again),
      .link_start_i,
      .link_sent_i,
      .link_finish_i,
      .link_rewind_i,
      .link_abandon_o(link_abandon),
      .full_o        (full),
      .level_o       (level)
  );

  // Keep a model of every entry held, indexed by its number
  // Entries are held in order from release_count_q to accept_count_q, at most Depth of them,
  // so the low bits of the number pick a model entry without clashes.
  typedef struct packed {
    route_t route;
    logic   stream_done;
    logic   link_done;
    logic   sent;
    logic   started;
  } entry_t;

  entry_t entry_q[Depth];
  tag_t stream_floor_q, link_floor_q;
  tag_t stream_tag_q;
  logic [BeatIndexWidth-1:0] stream_beat_q;

  function automatic logic held(tag_t tag, tag_t oldest, tag_t next);
    return tag_t'(tag - oldest) < tag_t'(next - oldest);
  endfunction

  // Hold a floor inside the entries held, so that it never falls behind the oldest by a wrap
  function automatic tag_t clamp_floor(tag_t floor, tag_t oldest, tag_t next);
    return (tag_t'(floor - oldest) <= tag_t'(next - oldest)) ? floor : oldest;
  endfunction

  // Search from a floor for the first entry that a port owes
  function automatic tag_t first_owed(tag_t from, tag_t oldest, tag_t next, logic [Depth-1:0] owed,
                                      output logic found);
    tag_t tag;
    tag   = next;
    found = 1'b0;
    for (int k = int'(Depth) - 1; k >= 0; k--) begin
      if (held(tag_t'(from + tag_t'(k)), oldest, next) && owed[index_t'(from+tag_t'(k))]) begin
        tag   = tag_t'(from + tag_t'(k));
        found = 1'b1;
      end
    end
    return tag;
  endfunction

  logic [Depth-1:0] stream_owed, link_owed;
  tag_t stream_expected, link_expected, link_oldest;
  logic stream_expected_found, link_expected_found, link_oldest_found;
  logic stream_take, stream_first, stream_last;
  logic   link_clear;
  logic   release_model;
  entry_t oldest;
  tag_t release_next, accept_next, stream_floor_d, link_floor_d;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      stream_owed[i] = entry_q[i].route[RouteStream];
      link_owed[i]   = entry_q[i].route[RouteSpw] && !entry_q[i].link_done;
    end
    stream_expected = first_owed(stream_floor_q, release_count_q, accept_count_q, stream_owed,
                                 stream_expected_found);
    link_expected =
        first_owed(link_floor_q, release_count_q, accept_count_q, link_owed, link_expected_found);
    link_oldest =
        first_owed(release_count_q, release_count_q, accept_count_q, link_owed, link_oldest_found);
  end

  assign stream_take = tvalid && tready_i;
  assign stream_first = stream_take && stream_beat_q == '0;
  assign stream_last = stream_take && tlast;
  assign link_clear = link_oldest_found && (link_finish_i || !link_enable_i);
  assign oldest = entry_q[index_t'(release_count_q)];

  // Release the oldest entry once each of its ports has finished it, on this tick or before
  assign release_model = release_count_q != accept_count_q &&
      (!oldest.route[RouteStream] || oldest.stream_done ||
       (stream_last && tag_t'(tdata) == release_count_q)) &&
      (!oldest.route[RouteSpw] || oldest.link_done ||
       (link_clear && link_oldest == release_count_q));

  // Move the floors past the entries each port has taken
  assign release_next = release_count_q + tag_t'(release_model);
  assign accept_next = accept_count_q + tag_t'(push_i);

  always_comb begin
    stream_floor_d = stream_first ? tag_t'(tdata) + 1'b1 : stream_floor_q;
    link_floor_d   = link_floor_q;
    if (link_rewind_i) begin
      link_floor_d = release_count_q;
    end else if (link_sent_i) begin
      link_floor_d = link_head + 1'b1;
    end
  end

  // Assume the accept stage and the packetizer
  // A finish comes only for the oldest message that the link owes, once its packet was sent
  // since the last rewind.
  always_comb begin
    if (rst_ni) begin
      assume (!(push_i && full));
      assume (!(link_start_i && !link_valid));
      assume (!(link_sent_i && !link_valid));
      assume (!(link_finish_i && link_enable_i &&
                !(link_oldest_found && entry_q[index_t'(link_oldest)].sent)));
    end
  end

  // Follow the model
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_count_q  <= '0;
      release_count_q <= '0;
      release_prev_q  <= '0;
      stream_floor_q  <= '0;
      link_floor_q    <= '0;
      stream_tag_q    <= '0;
      stream_beat_q   <= '0;
      for (int unsigned i = 0; i < Depth; i++) begin
        entry_q[i] <= '0;
      end
    end else begin
      release_prev_q <= release_count_q;
      if (release_model) begin
        release_count_q <= release_count_q + 1'b1;
      end

      if (stream_take) begin
        stream_beat_q <= tlast ? '0 : stream_beat_q + 1'b1;
      end
      stream_floor_q <= clamp_floor(stream_floor_d, release_next, accept_next);
      link_floor_q   <= clamp_floor(link_floor_d, release_next, accept_next);
      if (stream_first) begin
        stream_tag_q <= tag_t'(tdata);
      end
      if (stream_last) begin
        entry_q[index_t'(tdata)].stream_done <= 1'b1;
      end

      if (link_clear) begin
        entry_q[index_t'(link_oldest)].link_done <= 1'b1;
      end
      if (link_start_i) begin
        entry_q[index_t'(link_head)].started <= 1'b1;
      end
      if (link_rewind_i) begin
        for (int unsigned i = 0; i < Depth; i++) begin
          entry_q[i].sent <= 1'b0;
        end
      end else if (link_sent_i) begin
        entry_q[index_t'(link_head)].sent <= 1'b1;
      end

      if (push_i) begin
        accept_count_q <= accept_count_q + 1'b1;
        entry_q[index_t'(accept_count_q)] <= '{route: route_of(route_i), default: '0};
      end
    end
  end

  // Check the release rule, the Fifo count and both readers against the model
  always_comb begin
    if (rst_ni) begin
      assert (u_msg.release_entry == release_model);
      assert (full == (tag_t'(accept_count_q - release_count_q) == Depth));
      assert (level == LevelWidth'(tag_t'(accept_count_q - release_prev_q)));
      assert (level <= Depth);
      assert (tag_t'(accept_count_q - release_count_q) <= Depth);

      assert (!stream_take || tdata[TagWidth+:BeatIndexWidth] == stream_beat_q);
      assert (!stream_take || tlast == (stream_beat_q == MsgBeats - 1));
      assert (!stream_take || tdata[BeatWidth-1:TagWidth+BeatIndexWidth] == '0);
      assert (!stream_first || (stream_expected_found && tag_t'(tdata) == stream_expected));
      assert (!(stream_take && !stream_first) || tag_t'(tdata) == stream_tag_q);

      assert (!link_valid || (link_expected_found && link_head == link_expected));
      assert (!link_valid || link_again == entry_q[index_t'(link_head)].started);
      assert (link_abandon == (link_oldest_found && !link_enable_i));
    end
  end

  // Strengthen the induction with the relation between the model and the queue
  tag_t held_count, stream_floor_at, link_floor_at, shown_tag;
  logic [3:0] stream_at, link_at;

  assign held_count      = accept_count_q - release_count_q;
  assign stream_floor_at = stream_floor_q - release_count_q;
  assign link_floor_at   = link_floor_q - release_count_q;
  assign stream_at       = u_msg.stream_ptr_q - u_msg.oldest_ptr_q;
  assign link_at         = u_msg.link_ptr_q - u_msg.oldest_ptr_q;
  assign shown_tag       = tag_t'(tdata);

  always_comb begin
    if (rst_ni) begin
      assert (4'(held_count) == u_msg.occupancy);
      assert (index_t'(u_msg.oldest_ptr_q) == index_t'(release_count_q));
      assert (tag_t'(release_count_q - release_prev_q) <= 1);
      assert (u_msg.release_q == (release_count_q != release_prev_q));
      assert (stream_floor_at <= held_count && link_floor_at <= held_count);
      assert (stream_at <= held_count && link_at <= held_count);
      assert (link_floor_at <= link_at);

      assert (stream_beat_q < MsgBeats && u_msg.beat_q < MsgBeats);
      assert (stream_beat_q == '0 || stream_floor_q == stream_tag_q + 1'b1);
      assert (u_msg.tvalid_q || (stream_beat_q == '0 && u_msg.beat_q == '0));
      assert (!u_msg.tvalid_q ||
              u_msg.beat_q == ((stream_beat_q == MsgBeats - 1) ? '0 : stream_beat_q + 1'b1));
      assert (!u_msg.tvalid_q || (tdata[TagWidth+:BeatIndexWidth] == stream_beat_q &&
                                   tdata[BeatWidth-1:TagWidth+BeatIndexWidth] == '0 &&
                                   tlast == (stream_beat_q == MsgBeats - 1)));
      assert (!u_msg.tvalid_q || stream_beat_q == '0 || shown_tag == stream_tag_q);
      assert (!u_msg.tvalid_q || held(shown_tag, release_count_q, accept_count_q));
      assert (!u_msg.tvalid_q || (entry_q[index_t'(shown_tag)].route[RouteStream] &&
                                   !entry_q[index_t'(shown_tag)].stream_done));
      assert (!u_msg.tvalid_q || tlast ||
              (index_t'(u_msg.stream_ptr_q) == index_t'(shown_tag) && stream_at < held_count));
      assert (!(u_msg.tvalid_q && tlast) || tag_t'(shown_tag - release_count_q) < 5'(stream_at));
      assert (!u_msg.tvalid_q || stream_beat_q != '0 ||
              tag_t'(shown_tag - release_count_q) >= stream_floor_at);
      assert (5'(stream_at) + 5'(u_msg.tvalid_q && !tlast && stream_beat_q != '0) >=
              stream_floor_at);
    end
  end

  for (genvar i = 0; i < Depth; i++) begin : gen_entry
    index_t at;
    logic   here;
    tag_t   tag;
    entry_t entry;

    assign at    = index_t'(i) - index_t'(release_count_q);
    assign here  = 5'(at) < held_count;
    assign tag   = release_count_q + 5'(at);
    assign entry = entry_q[i];

    always_comb begin
      if (rst_ni) begin
        assert (!here || u_msg.mem_q[i] == tag);
        assert (u_msg.stream_pending_q[i] ==
                (here && entry.route[RouteStream] && !entry.stream_done));
        assert (u_msg.link_pending_q[i] == (here && entry.route[RouteSpw] && !entry.link_done));
        assert (!here || u_msg.started_q[i] == entry.started);
        assert (!here || entry.route != '0);
        assert (!here || !entry.stream_done || entry.route[RouteStream]);
        assert (!here || !entry.link_done || entry.route[RouteSpw]);
        assert (!here || !entry.sent || 4'(at) < link_at);
        assert (!here || !entry.stream_done || 5'(at) < stream_floor_at);
        assert (!here || 4'(at) < stream_at || !entry.stream_done);
        assert (!(here && 5'(at) >= stream_floor_at && 4'(at) < stream_at) ||
                !entry.route[RouteStream] || (u_msg.tvalid_q && tlast && tag == shown_tag));
        assert (!(here && 5'(at) < stream_floor_at && entry.route[RouteStream] &&
                  !entry.stream_done) || (u_msg.tvalid_q && stream_beat_q != '0 &&
                                          tag == stream_tag_q));
        assert (!(here && 5'(at) >= link_floor_at && 4'(at) < link_at) ||
                !entry.route[RouteSpw] || entry.link_done);
      end
    end
  end

  // Reach the corners of both readers
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (u_msg.stream_pass);
      cover (u_msg.link_here && !link_valid && !link_rewind_i);
      cover (link_rewind_i && u_msg.link_ptr_d != u_msg.link_ptr_q && link_expected_found);
      cover (link_abandon);
      cover (link_valid && link_again && link_start_i);
      cover (release_count_q != accept_count_q && oldest.route[RouteSpw] && !oldest.link_done &&
             (!oldest.route[RouteStream] || oldest.stream_done));
      cover (level == Depth && stream_owed == '0);
      cover (release_model && oldest.route == route_t'(3));
    end
  end

endmodule
