// Record stream checks

`include "vt_assert.svh"

module vt_evt_check
  import vt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic accept_i,
    input logic pile_done_i,
    input logic fifo_full_o,
    input seq_t seq_o,
    input beat_t acc_tdata_o,
    input logic acc_tvalid_o,
    input logic acc_tready_i,
    input logic acc_tlast_o,
    input beat_t rec_tdata_o,
    input logic rec_tvalid_o,
    input logic rec_tready_i,
    input logic rec_tlast_o,
    input logic msg_queue_full_i,
    input logic rec_queue_full_i,
    input route_t route_i,
    input logic spw_enable_i,
    input logic spw_msg_valid_o,
    input msg_beats_t spw_msg_o,
    input logic spw_abandon_o
);

  localparam int unsigned BeatCountWidth = 4;
  localparam int unsigned WaitWidth = 5;
  localparam logic [BeatCountWidth-1:0] MsgLastBeat = BeatCountWidth'(MsgBeats - 1);
  localparam logic [BeatCountWidth-1:0] RecLastBeat = BeatCountWidth'(RecBeats - 1);
  localparam logic [BeatCountWidth-1:0] RecSeqBeat = BeatCountWidth'(1);
  localparam int unsigned RecentWidth = $clog2(MsgDepth);
  localparam int unsigned MsgWaitLimit = MsgBeats + MsgDepth - 1;

  // Bits of the readout beat that may be set: link down, sample flag, filter class, window
  // length and the build's towers, and in the record the energy too
  localparam beat_t MsgReadoutBits = beat_t'({4'b1111, 16'hFFFF, 16'((32'd1 << NumTowers) - 1)});
  localparam beat_t RecReadoutBits = MsgReadoutBits | {12'd0, 16'hFFFF, 36'd0};

  seq_t acc_seq, rec_seq;
  logic msg_readout_clean, rec_readout_clean;

  assign acc_seq = acc_tdata_o[SeqWidth-1:0];
  assign rec_seq = rec_tdata_o[SeqWidth-1:0];
  assign msg_readout_clean = (acc_tdata_o & ~MsgReadoutBits) == '0;
  assign rec_readout_clean = (rec_tdata_o & ~RecReadoutBits) == '0;

  logic msg_take, msg_done, rec_take, rec_done;
  logic window_open_q;
  seq_t accept_count_q, pushed_count_q, msg_done_count_q, rec_done_count_q;
  seq_t msg_accept_count_q;
  seq_t msg_held, rec_held, rec_pushed_held;
  logic [BeatCountWidth-1:0] msg_beat_q, rec_beat_q;
  logic [WaitWidth-1:0] msg_wait_q, rec_wait_q;

  // Keep the routes of the last accepts
  // Every message that the stream still owes is among the last MsgDepth accepts, so these
  // routes name the message that the stream must deliver next.
  route_t accept_route;
  logic   msg_accept;
  logic [MsgDepth-1:0] recent_stream_q, recent_link_q;
  seq_t spw_seq;
  logic spw_recent;
  seq_t msg_floor_q;
  seq_t msg_expected;
  logic msg_expected_valid;

  assign accept_route = route_of(route_i);
  assign msg_accept   = accept_i && accept_route[RouteStream];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_stream_q <= '0;
      recent_link_q   <= '0;
    end else if (accept_i) begin
      recent_stream_q[RecentWidth'(seq_o)] <= accept_route[RouteStream];
      recent_link_q[RecentWidth'(seq_o)]   <= accept_route[RouteSpw];
    end
  end

  assign spw_seq = spw_msg_o[0][SeqWidth-1:0];
  assign spw_recent = seq_t'(accept_count_q - spw_seq - 1'b1) < seq_t'(MsgDepth);

  always_comb begin
    msg_expected = msg_floor_q;
    msg_expected_valid = 1'b0;
    for (int k = int'(MsgDepth); k > 0; k--) begin
      seq_t candidate;
      candidate = accept_count_q - seq_t'(k);
      if (!msg_expected_valid && recent_stream_q[RecentWidth'(candidate)] &&
          seq_t'(candidate - msg_floor_q) < seq_t'(accept_count_q - msg_floor_q)) begin
        msg_expected = candidate;
        msg_expected_valid = 1'b1;
      end
    end
  end

  assign msg_take = acc_tvalid_o && acc_tready_i;
  assign msg_done = msg_take && acc_tlast_o;
  assign rec_take = rec_tvalid_o && rec_tready_i;
  assign rec_done = rec_take && rec_tlast_o;

  // Count accepts, record pushes and delivered entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_open_q      <= 1'b0;
      accept_count_q     <= '0;
      msg_accept_count_q <= '0;
      msg_floor_q        <= '0;
      pushed_count_q     <= '0;
      msg_done_count_q   <= '0;
      rec_done_count_q   <= '0;
    end else begin
      if (accept_i || pile_done_i) window_open_q <= accept_i;
      if (accept_i) accept_count_q <= accept_count_q + 1'b1;
      if (msg_accept) msg_accept_count_q <= msg_accept_count_q + 1'b1;
      if (msg_take && msg_beat_q == '0) msg_floor_q <= acc_seq + 1'b1;
      if (pile_done_i) pushed_count_q <= pushed_count_q + 1'b1;
      if (msg_done) msg_done_count_q <= msg_done_count_q + 1'b1;
      if (rec_done) rec_done_count_q <= rec_done_count_q + 1'b1;
    end
  end

  assign msg_held        = msg_accept_count_q - msg_done_count_q;
  assign rec_held        = accept_count_q - rec_done_count_q;
  assign rec_pushed_held = pushed_count_q - rec_done_count_q;

  // Number the beats of each entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_beat_q <= '0;
      rec_beat_q <= '0;
    end else begin
      if (msg_take) msg_beat_q <= acc_tlast_o ? '0 : msg_beat_q + 1'b1;
      if (rec_take) rec_beat_q <= rec_tlast_o ? '0 : rec_beat_q + 1'b1;
    end
  end

  // Count ticks on which a held entry could move but its last beat was not taken
  // Ticks on which the sink holds tready low do not count, so the bound holds for any sink.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_wait_q <= '0;
      rec_wait_q <= '0;
    end else begin
      if (msg_done || msg_held == '0) begin
        msg_wait_q <= '0;
      end else if (acc_tready_i || !acc_tvalid_o) begin
        msg_wait_q <= msg_wait_q + 1'b1;
      end
      if (rec_done || rec_pushed_held == '0) begin
        rec_wait_q <= '0;
      end else if (rec_tready_i || !rec_tvalid_o) begin
        rec_wait_q <= rec_wait_q + 1'b1;
      end
    end
  end

`ifdef FORMAL
  // Assume the accept stage and pile-up rules
  always_comb begin
    if (rst_ni) begin
      AcceptWithRoom : assume (!(accept_i && fifo_full_o));
      DoneClosesWindow : assume (!(pile_done_i && !window_open_q));
      AcceptOutsideWindow : assume (!(accept_i && window_open_q && !pile_done_i));
    end
  end

  // Check numbering, order, bounds and progress
  // The proofs of vt_evt send every message to the stream port, and the queue's own proof
  // covers the other routes, so the stream order is checked against the count of messages.
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      SeqCountsAccepts : assert (seq_o == accept_count_q);
      MsgNeverAhead : assert (msg_held <= seq_t'(MsgDepth));
      RecNeverAhead : assert (rec_held <= seq_t'(RecDepth));
      MsgValidWhenHeld : assert (!(acc_tvalid_o && msg_held == '0));
      RecValidWhenPushed : assert (!(rec_tvalid_o && rec_pushed_held == '0));
      MsgLastOnLastBeat : assert (!msg_take || (acc_tlast_o == (msg_beat_q == MsgLastBeat)));
      RecLastOnLastBeat : assert (!rec_take || (rec_tlast_o == (rec_beat_q == RecLastBeat)));
      MsgSeqInOrder : assert (!(msg_take && msg_beat_q == '0) || acc_seq == msg_done_count_q);
      RecSeqInOrder :
      assert (!(rec_take && rec_beat_q == RecSeqBeat) || rec_seq == rec_done_count_q);
      MsgReadoutClean : assert (!(msg_take && acc_tlast_o) || msg_readout_clean);
      RecReadoutClean : assert (!(rec_take && rec_tlast_o) || rec_readout_clean);
      MsgProgress : assert (msg_wait_q <= WaitWidth'(MsgWaitLimit));
      RecProgress : assert (rec_wait_q <= WaitWidth'(RecBeats));
      MsgQueueNoOverflow : assert (!(accept_i && msg_queue_full_i));
      SpwShowsLinkMessage :
      assert (!spw_msg_valid_o || (spw_recent && recent_link_q[RecentWidth'(spw_seq)]));
      SpwAbandonWhenDisabled : assert (!(spw_abandon_o && spw_enable_i));
      RecQueueNoOverflow : assert (!(pile_done_i && rec_queue_full_i));
    end
  end

  // Reach the corners
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      RecordDelivered : cover (rec_done);
      QueuesFull : cover (fifo_full_o);
      MessageDelivered : cover (msg_done);
      AcceptOnDoneTick : cover (accept_i && pile_done_i);
    end
  end
`else
  // Assume the accept stage and pile-up rules
  `VT_ASSUME(AcceptWithRoom, accept_i |-> !fifo_full_o)
  `VT_ASSUME(DoneClosesWindow, pile_done_i |-> window_open_q)
  `VT_ASSUME(AcceptOutsideWindow, accept_i |-> !window_open_q || pile_done_i)

  // Check numbering, order, bounds and progress
  `VT_ASSERT(SeqCountsAccepts, seq_o == accept_count_q)
  `VT_ASSERT(MsgNeverAhead, msg_held <= seq_t'(MsgDepth))
  `VT_ASSERT(RecNeverAhead, rec_held <= seq_t'(RecDepth))
  `VT_ASSERT(MsgValidWhenHeld, acc_tvalid_o |-> msg_held != '0)
  `VT_ASSERT(RecValidWhenPushed, rec_tvalid_o |-> rec_pushed_held != '0)
  `VT_ASSERT(MsgLastOnLastBeat, msg_take |-> acc_tlast_o == (msg_beat_q == MsgLastBeat))
  `VT_ASSERT(RecLastOnLastBeat, rec_take |-> rec_tlast_o == (rec_beat_q == RecLastBeat))
  `VT_ASSERT(MsgSeqInOrder,
             msg_take && msg_beat_q == '0 |-> msg_expected_valid && acc_seq == msg_expected)
  `VT_ASSERT(RecSeqInOrder, rec_take && rec_beat_q == RecSeqBeat |-> rec_seq == rec_done_count_q)
  `VT_ASSERT(MsgReadoutClean, msg_take && acc_tlast_o |-> msg_readout_clean)
  `VT_ASSERT(RecReadoutClean, rec_take && rec_tlast_o |-> rec_readout_clean)
  `VT_ASSERT(MsgProgress, msg_wait_q <= WaitWidth'(MsgWaitLimit))
  `VT_ASSERT(RecProgress, rec_wait_q <= WaitWidth'(RecBeats))
  `VT_ASSERT(MsgQueueNoOverflow, accept_i |-> !msg_queue_full_i)
  `VT_ASSERT(SpwShowsLinkMessage,
             spw_msg_valid_o |-> spw_recent && recent_link_q[RecentWidth'(spw_seq)])
  `VT_ASSERT(SpwAbandonWhenDisabled, spw_abandon_o |-> !spw_enable_i)
  `VT_ASSERT(RecQueueNoOverflow, pile_done_i |-> !rec_queue_full_i)

  // Reach the corners
  `VT_COVER(RecordDelivered, rec_done)
  `VT_COVER(QueuesFull, fifo_full_o)
  `VT_COVER(MessageDelivered, msg_done)
  `VT_COVER(AcceptOnDoneTick, accept_i && pile_done_i)
`endif

endmodule
