// Formal harness of the message queue against the queue of release 1.4

module vt_evt_same_formal
  import vt_pkg::*;
#(
    localparam int unsigned Width = 1
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               push_i,
    input logic   [Width-1:0] wdata_i,
    input route_t             route_i,
    input logic               tready_i,
    input logic               link_enable_i,
    input logic               link_rewind_i
);

  localparam int unsigned BeatIndexWidth = $clog2(MsgBeats);
  localparam int unsigned LevelWidth = $clog2(MsgDepth + 1);

  // Reset on the first tick only
  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  always_comb assume (rst_ni == started);

  // Send every message to the stream port alone, and accept only with room
  logic new_full, old_full;

  always_comb begin
    assume (route_i == route_t'(1) || route_i == '0);
    if (rst_ni) assume (!(push_i && new_full));
  end

  logic [Width-1:0] new_head, old_head;
  logic [BeatIndexWidth-1:0] new_beat, old_beat;
  beat_t new_tdata, old_tdata;
  logic new_tvalid, old_tvalid, new_tlast, old_tlast;
  logic [LevelWidth-1:0] new_level, old_level;
  logic link_valid, link_again, link_abandon;
  logic [Width-1:0] link_head;

  vt_evt_msg #(
      .Width(Width),
      .Depth(MsgDepth),
      .Beats(MsgBeats)
  ) u_new (
      .clk_i,
      .rst_ni,
      .push_i,
      .wdata_i,
      .route_i,
      .head_o        (new_head),
      .beat_o        (new_beat),
      .beat_data_i   (beat_t'({new_beat, new_head})),
      .tdata_o       (new_tdata),
      .tvalid_o      (new_tvalid),
      .tready_i,
      .tlast_o       (new_tlast),
      .link_enable_i,
      .link_valid_o  (link_valid),
      .link_head_o   (link_head),
      .link_again_o  (link_again),
      .link_start_i  (1'b0),
      .link_sent_i   (1'b0),
      .link_finish_i (1'b0),
      .link_rewind_i,
      .link_abandon_o(link_abandon),
      .full_o        (new_full),
      .level_o       (new_level)
  );

  vt_evt_stream #(
      .Width(Width),
      .Depth(MsgDepth),
      .Beats(MsgBeats)
  ) u_old (
      .clk_i,
      .rst_ni,
      .reserve_i  (push_i),
      .push_i,
      .wdata_i,
      .head_o     (old_head),
      .beat_o     (old_beat),
      .beat_data_i(beat_t'({old_beat, old_head})),
      .tdata_o    (old_tdata),
      .tvalid_o   (old_tvalid),
      .tready_i,
      .tlast_o    (old_tlast),
      .full_o     (old_full),
      .level_o    (old_level)
  );

  // Strengthen the induction with the state that both queues share
  always_comb begin
    if (rst_ni) begin
      assert (u_old.u_queue.wptr_q == 3'(u_new.write_ptr_q));
      assert (u_old.u_queue.rptr_q == 3'(u_new.stream_ptr_q));
      assert (u_old.u_queue.level_q == 4'(u_new.write_ptr_q - u_new.stream_ptr_q));
      assert (u_old.level_q == 4'(u_new.occupancy));
      assert (u_old.count_q == u_new.count_q && u_old.done_q == u_new.release_q);
      assert (u_old.beat_q == u_new.beat_q && u_old.tvalid_q == u_new.tvalid_q);
      assert (u_old.tlast_q == u_new.tlast_q);
      assert (!u_new.tvalid_q || u_old.tdata_q == u_new.tdata_q);
      assert (u_new.link_pending_q == '0);
      assert (4'(u_new.stream_ptr_q - u_new.oldest_ptr_q) == 4'(u_new.tvalid_q && u_new.tlast_q));
    end
  end

  for (genvar i = 0; i < MsgDepth; i++) begin : gen_slot
    always_comb begin
      if (rst_ni) begin
        assert (u_new.stream_pending_q[i] == (3'(i - 3'(u_new.oldest_ptr_q)) < u_new.occupancy));
        assert (!u_new.stream_pending_q[i] || u_old.u_queue.mem_q[i] == u_new.mem_q[i]);
      end
    end
  end

  // Match the release 1.4 queue on every tick
  always_comb begin
    if (rst_ni) begin
      assert (new_tvalid == old_tvalid);
      assert (new_tlast == old_tlast);
      assert (!new_tvalid || new_tdata == old_tdata);
      assert (new_full == old_full);
      assert (new_level == old_level);
      assert (!link_valid && !link_abandon);
    end
  end

endmodule
