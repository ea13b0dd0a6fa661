// Formal harness of vt_evt

module vt_evt_formal
  import vt_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         accept_i,
    input accept_info_t accept_info_i,
    input epoch_t       epoch_i,
    input time_t        time_i,
    input logic         pile_done_i,
    input pile_info_t   pile_info_i,
    input logic         acc_tready_i,
    input logic         rec_tready_i,
    input seq_t         watch_i,
    input route_t       route_i,
    input logic         spw_enable_i,
    input logic         spw_rewind_i
);

  beat_t acc_tdata, rec_tdata;
  logic acc_tvalid, acc_tlast, rec_tvalid, rec_tlast;
  logic fifo_full;
  seq_t seq;
  logic spw_msg_valid, spw_msg_again, spw_abandon;
  msg_beats_t spw_msg;

  // Reset on the first tick only
  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  always_comb assume (rst_ni == started);

  // Send every message to the stream port alone
  // The link has nothing to start, send or finish then, and may rewind or be disabled at will.
  always_comb assume (route_i == route_t'(1) || route_i == '0);

  vt_evt u_evt (
      .clk_i,
      .rst_ni,
      .accept_i,
      .accept_info_i,
      .epoch_i,
      .time_i,
      .pile_done_i,
      .pile_info_i,
      .acc_tdata_o    (acc_tdata),
      .acc_tvalid_o   (acc_tvalid),
      .acc_tready_i,
      .acc_tlast_o    (acc_tlast),
      .rec_tdata_o    (rec_tdata),
      .rec_tvalid_o   (rec_tvalid),
      .rec_tready_i,
      .rec_tlast_o    (rec_tlast),
      .fifo_full_o    (fifo_full),
      .seq_o          (seq),
      .msg_level_o    (),
      .rec_level_o    (),
      .route_i,
      .spw_enable_i,
      .spw_msg_valid_o(spw_msg_valid),
      .spw_msg_o      (spw_msg),
      .spw_msg_again_o(spw_msg_again),
      .spw_start_i    (1'b0),
      .spw_sent_i     (1'b0),
      .spw_finish_i   (1'b0),
      .spw_rewind_i,
      .spw_abandon_o  (spw_abandon)
  );

  vt_evt_check u_check (
      .clk_i,
      .rst_ni,
      .accept_i,
      .pile_done_i,
      .fifo_full_o     (fifo_full),
      .seq_o           (seq),
      .acc_tdata_o     (acc_tdata),
      .acc_tvalid_o    (acc_tvalid),
      .acc_tready_i,
      .acc_tlast_o     (acc_tlast),
      .rec_tdata_o     (rec_tdata),
      .rec_tvalid_o    (rec_tvalid),
      .rec_tready_i,
      .rec_tlast_o     (rec_tlast),
      .msg_queue_full_i(u_evt.u_msg.queue_full),
      .rec_queue_full_i(u_evt.u_rec.queue_full),
      .route_i,
      .spw_enable_i,
      .spw_msg_valid_o (spw_msg_valid),
      .spw_msg_o       (spw_msg),
      .spw_abandon_o   (spw_abandon)
  );

  // Follow one accept, chosen freely, through both streams
  // Its readout fields are captured at the accept and its energy at the window's end. The last
  // beat of its message must carry the fields in bits 35 to 0, and that of its record the
  // energy in bits 51 to 36 as well.
  localparam int unsigned ReadoutWidth = 1 + 1 + 2 + WindowWidth + NumTowers;
  localparam int unsigned EnergyLsb = $bits(pile_info_t) - CalSumWidth;

  seq_t watch_q;
  logic [ReadoutWidth-1:0] watch_fields_q;
  cal_sum_t watch_energy_q;
  beat_t watch_beat;
  beat_t watch_rec_beat;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_i;
    if (accept_i && seq == watch_i) begin
      watch_fields_q <= {
        accept_info_i.ctx.cal_down,
        accept_info_i.sample,
        accept_info_i.filter_class,
        accept_info_i.window_len,
        accept_info_i.tower_read
      };
    end
    if (pile_done_i && u_evt.pending_q.head.seq == watch_i) begin
      watch_energy_q <= pile_info_i.energy;
    end
  end

  always_comb begin
    if (started) assume (watch_i == watch_q);
  end

  always_comb begin
    watch_beat                = '0;
    watch_beat[35]            = watch_fields_q[ReadoutWidth-1];
    watch_beat[34]            = watch_fields_q[ReadoutWidth-2];
    watch_beat[33:32]         = watch_fields_q[ReadoutWidth-3-:2];
    watch_beat[31:16]         = watch_fields_q[NumTowers+:WindowWidth];
    watch_beat[NumTowers-1:0] = watch_fields_q[NumTowers-1:0];
    watch_rec_beat            = watch_beat;
    watch_rec_beat[51:36]     = watch_energy_q;
  end

  always_comb begin
    if (rst_ni) begin
      if (acc_tvalid && acc_tready_i && u_check.msg_beat_q == MsgBeats - 1 &&
          u_check.msg_done_count_q == watch_q) begin
        assert (acc_tdata == watch_beat);
      end
      if (rec_tvalid && rec_tready_i && u_check.rec_beat_q == RecBeats - 1 &&
          u_check.rec_done_count_q == watch_q) begin
        assert (rec_tdata == watch_rec_beat);
      end
    end
  end

  // Strengthen the induction with the state of both queues
  // These facts are proved with the properties, and let the induction step start only from
  // queue contents that the stream can reach.
  localparam int unsigned MsgSeqLsb = TimeWidth;
  localparam int unsigned RecSeqLsb = $bits(
      pile_info_t
  ) + TimeWidth + 1 + NumTowers * (1 + PairIdxWidth) + NumTiles + MultWidth + 1 + NumPairs;
  localparam int unsigned MsgSlotWidth = $clog2(MsgDepth);
  localparam int unsigned MsgPtrWidth = MsgSlotWidth + 1;
  localparam int unsigned RecPtrWidth = $clog2(RecDepth);
  localparam int unsigned MsgReadoutLsb = MsgSeqLsb + BeatWidth;
  localparam int unsigned RecReadoutLsb = RecSeqLsb + BeatWidth;

  // Beat presented by a stream whose next beat to load is beat_next
  function automatic int unsigned beat_shown(int unsigned beat_next, int unsigned beats);
    return (beat_next == 0) ? beats - 1 : beat_next - 1;
  endfunction

  seq_t msg_next, rec_next;

  assign msg_next = u_check.msg_done_count_q + seq_t'(u_evt.u_msg.tvalid_q && u_evt.u_msg.tlast_q);
  assign rec_next = u_check.rec_done_count_q + seq_t'(u_evt.u_rec.tvalid_q && u_evt.u_rec.tlast_q);

  always_comb begin
    if (rst_ni) begin
      assert (u_evt.u_msg.link_pending_q == '0);
      assert (u_evt.u_msg.occupancy <= MsgDepth);
      assert (u_evt.u_msg.occupancy == u_check.msg_held);
      assert (u_evt.u_msg.full_q == (u_evt.u_msg.occupancy == MsgDepth));
      assert (u_evt.u_msg.count_q == u_evt.u_msg.occupancy + u_evt.u_msg.release_q);
      assert (MsgPtrWidth'(u_evt.u_msg.stream_ptr_q - u_evt.u_msg.oldest_ptr_q) ==
              MsgPtrWidth'(u_evt.u_msg.tvalid_q && u_evt.u_msg.tlast_q));
      assert (u_evt.u_msg.tvalid_q || u_evt.u_msg.beat_q == 0);
      assert (!u_evt.u_msg.tvalid_q || u_evt.u_msg.tlast_q == (u_evt.u_msg.beat_q == 0));
      assert (u_evt.u_msg.beat_q < MsgBeats);
      assert (u_check.msg_beat_q == (u_evt.u_msg.tvalid_q ? beat_shown(
          u_evt.u_msg.beat_q, MsgBeats
      ) : 0));
      assert (!(u_evt.u_msg.tvalid_q && u_evt.u_msg.beat_q == 1) ||
              u_evt.u_msg.tdata_q[SeqWidth-1:0] == u_check.msg_done_count_q);
      assert (u_check.msg_wait_q <= (u_evt.u_msg.tvalid_q ? u_check.msg_beat_q + 1'b1 : '0));
      assert (u_check.msg_accept_count_q == u_check.accept_count_q);

      assert (u_evt.u_rec.u_queue.wptr_q ==
              RecPtrWidth'(u_evt.u_rec.u_queue.rptr_q + u_evt.u_rec.u_queue.level_q));
      assert (u_evt.u_rec.u_queue.level_q <= RecDepth);
      assert (u_evt.u_rec.u_queue.full_q == (u_evt.u_rec.u_queue.level_q == RecDepth));
      assert (u_evt.u_rec.u_queue.empty_q == (u_evt.u_rec.u_queue.level_q == 0));
      assert (u_evt.u_rec.level_q == u_check.rec_held);
      assert (u_evt.u_rec.full_q == (u_evt.u_rec.level_q >= RecDepth));
      assert (u_evt.u_rec.u_queue.level_q + (u_evt.u_rec.tvalid_q && u_evt.u_rec.tlast_q) ==
              u_check.rec_pushed_held);
      assert (u_evt.u_rec.tvalid_q || u_evt.u_rec.beat_q == 0);
      assert (!u_evt.u_rec.tvalid_q || u_evt.u_rec.tlast_q == (u_evt.u_rec.beat_q == 0));
      assert (u_evt.u_rec.beat_q < RecBeats);
      assert (u_check.rec_beat_q == (u_evt.u_rec.tvalid_q ? beat_shown(
          u_evt.u_rec.beat_q, RecBeats
      ) : 0));
      assert (!(u_evt.u_rec.tvalid_q && u_evt.u_rec.beat_q == 2) ||
              u_evt.u_rec.tdata_q[SeqWidth-1:0] == u_check.rec_done_count_q);
      assert (u_check.rec_wait_q <= (u_evt.u_rec.tvalid_q ? u_check.rec_beat_q + 1'b1 : '0));

      assert (u_evt.pending_valid_q == u_check.window_open_q);
      assert (u_check.accept_count_q == u_check.pushed_count_q + u_evt.pending_valid_q);
      assert (!u_evt.pending_valid_q || u_evt.pending_q.head.seq == u_check.pushed_count_q);

      assert (!(u_evt.u_msg.tvalid_q && u_evt.u_msg.beat_q == 0) || u_check.msg_readout_clean);
      assert (!(u_evt.u_rec.tvalid_q && u_evt.u_rec.beat_q == 0) || u_check.rec_readout_clean);
      assert (!(u_evt.u_msg.tvalid_q && u_evt.u_msg.beat_q == 0) ||
              u_check.msg_done_count_q != watch_q || u_evt.u_msg.tdata_q == watch_beat);
      assert (!(u_evt.u_rec.tvalid_q && u_evt.u_rec.beat_q == 0) ||
              u_check.rec_done_count_q != watch_q || u_evt.u_rec.tdata_q == watch_rec_beat);
      assert (!u_evt.pending_valid_q || u_evt.pending_q.head.seq != watch_q ||
              u_evt.pending_q.readout == watch_fields_q);
    end
  end

  // Entries not yet loaded, from the stream pointer on
  for (genvar slot = 0; slot < MsgDepth; slot++) begin : gen_msg_slot
    logic [MsgSlotWidth-1:0] index;

    assign index = MsgSlotWidth'(u_evt.u_msg.stream_ptr_q + slot);

    always_comb begin
      if (rst_ni) begin
        assert (u_evt.u_msg.stream_pending_q[MsgSlotWidth'(u_evt.u_msg.oldest_ptr_q + slot)] ==
                (slot < u_evt.u_msg.occupancy));
        if (slot < MsgPtrWidth'(u_evt.u_msg.write_ptr_q - u_evt.u_msg.stream_ptr_q)) begin
          assert (u_evt.u_msg.mem_q[index][MsgSeqLsb+:SeqWidth] == msg_next + slot);
          assert (msg_next + slot != watch_q ||
                  u_evt.u_msg.mem_q[index][MsgReadoutLsb+:ReadoutWidth] == watch_fields_q);
        end
      end
    end
  end

  for (genvar slot = 0; slot < RecDepth; slot++) begin : gen_rec_slot
    logic [RecPtrWidth-1:0] index;

    assign index = RecPtrWidth'(u_evt.u_rec.u_queue.rptr_q + slot);

    always_comb begin
      if (rst_ni && slot < u_evt.u_rec.u_queue.level_q) begin
        assert (u_evt.u_rec.u_queue.mem_q[index][RecSeqLsb+:SeqWidth] == rec_next + slot);
        assert (rec_next + slot != watch_q ||
                u_evt.u_rec.u_queue.mem_q[index][RecReadoutLsb+:ReadoutWidth] == watch_fields_q);
        assert (rec_next + slot != watch_q ||
                u_evt.u_rec.u_queue.mem_q[index][EnergyLsb+:CalSumWidth] == watch_energy_q);
      end
    end
  end

endmodule
