// SpaceWire packetizer and guard time

`include "vt_assert.svh"

module vt_spw_pkt
  import vt_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             run_i,
    input  logic             enable_i,
    input  logic             addr_enable_i,
    input  logic       [7:0] addr_i,
    input  logic             pid_enable_i,
    input  logic       [7:0] pid_i,
    input  logic             msg_valid_i,
    input  msg_beats_t       msg_i,
    input  logic             msg_again_i,
    output logic             msg_start_o,
    output logic             msg_sent_o,
    output logic             msg_finish_o,
    output logic             rewind_o,
    input  logic             reply_valid_i,
    input  spw_nchar_t       reply_char_i,
    output logic             reply_take_o,
    output logic             reply_sent_o,
    output logic             reply_drop_o,
    output logic             nchar_valid_o,
    output spw_nchar_t       nchar_o,
    input  logic             nchar_take_i,
    input  logic             eop_out_i,
    input  logic             second_out_i,
    output logic             packet_waiting_o,
    output logic             ev_resent_o,
    output logic             ev_sent_o
);

  localparam int unsigned RestBytes = MsgBytes + 1;
  localparam int unsigned ByteCountWidth = $clog2(RestBytes + 1);
  localparam int unsigned StampWidth = $clog2(SpwGuardTicks + 1);
  localparam int unsigned SlotWidth = $clog2(MsgDepth);
  localparam int unsigned LevelWidth = SlotWidth + 1;

  typedef logic [ByteCountWidth-1:0] byte_count_t;
  typedef logic [MsgBytes-1:0][7:0] msg_bytes_t;
  typedef logic [RestBytes-1:0][7:0] rest_bytes_t;
  typedef logic [StampWidth-1:0] stamp_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [LevelWidth-1:0] level_t;

  localparam spw_nchar_t EopChar = '{kind: SpwCharEop, data: '0};

  // Phases of a reply, from the first tick it waits until it counts as sent
  typedef enum logic [2:0] {
    ReplyIdle,
    ReplyWaiting,
    ReplySending,
    ReplyEopTaken,
    ReplyEopOut
  } reply_e;

  // Follow the link leaving Run
  logic run_q;
  logic rewind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q    <= 1'b0;
      rewind_q <= 1'b0;
    end else begin
      run_q    <= run_i;
      rewind_q <= run_q && !run_i;
    end
  end

  assign rewind_o = rewind_q;

  // Decide when a packet may start
  // The queue shows the next message from the tick after msg_sent_o or rewind_o, through its
  // multiplexer, so a start waits one tick more than that.
  logic        busy_q;
  logic        from_reply_q;
  logic        reply_next_q;
  logic        first_q;
  logic        again_q;
  logic        sent_q;
  logic        started_q;
  logic        resent_q;
  logic        hold_q;
  spw_nchar_t  nchar_q;
  rest_bytes_t rest_q;
  byte_count_t left_q;
  reply_e reply_d, reply_q;
  logic drop_q;

  logic hold;
  logic link_up;
  logic free;
  logic msg_ready;
  logic reply_new;
  logic reply_waiting;
  logic reply_open;
  logic load;
  logic load_reply;
  logic take_last;
  logic msg_take;
  logic reply_sent;
  logic reply_drop;

  assign hold          = sent_q || rewind_q || hold_q;
  assign link_up       = run_i && enable_i;
  assign free          = !busy_q && link_up;
  assign msg_ready     = msg_valid_i && !hold;

  // Follow the reply from its first valid tick
  // The tick after a drop is ignored, because the target lowers its valid only then.
  assign reply_new     = reply_q == ReplyIdle && reply_valid_i && !drop_q;
  assign reply_waiting = reply_new || reply_q == ReplyWaiting;
  assign reply_open    = reply_new || reply_q != ReplyIdle;

  // Take turns when a reply and a message both wait
  assign load_reply    = free && reply_waiting && (!msg_ready || reply_next_q);
  assign load          = free && msg_ready && !load_reply;

  assign nchar_o       = from_reply_q ? reply_char_i : nchar_q;
  assign take_last     = nchar_take_i && nchar_o.kind == SpwCharEop;
  assign msg_take      = nchar_take_i && !from_reply_q;

  // End the reply once sent, or drop it while the link is down
  // A reply whose sending point meets the link's exit counts as sent, since the pins already
  // carry the bit.
  assign reply_sent    = reply_q == ReplyEopOut && second_out_i;
  assign reply_drop    = reply_open && !reply_sent && !link_up;

  always_comb begin
    reply_d = reply_q;
    if (reply_sent || reply_drop) begin
      reply_d = ReplyIdle;
    end else begin
      unique case (reply_q)
        ReplyIdle: begin
          if (load_reply) reply_d = ReplySending;
          else if (reply_new) reply_d = ReplyWaiting;
        end
        ReplyWaiting: begin
          if (load_reply) reply_d = ReplySending;
        end
        ReplySending: begin
          if (take_last) reply_d = ReplyEopTaken;
        end
        ReplyEopTaken: begin
          if (eop_out_i) reply_d = ReplyEopOut;
        end
        ReplyEopOut: begin
          reply_d = ReplyEopOut;
        end
        default: begin
          reply_d = ReplyIdle;
        end
      endcase
    end
  end

  // Register the packet and step through its characters
  // The whole message is taken on the start tick, so the queue's multiplexer never feeds
  // the character path. A reply's characters come straight from the target.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      from_reply_q <= 1'b0;
      reply_next_q <= 1'b0;
      first_q      <= 1'b0;
      again_q      <= 1'b0;
      sent_q       <= 1'b0;
      started_q    <= 1'b0;
      resent_q     <= 1'b0;
      hold_q       <= 1'b0;
      nchar_q      <= '0;
      rest_q       <= '0;
      left_q       <= '0;
      reply_q      <= ReplyIdle;
      drop_q       <= 1'b0;
    end else begin
      sent_q    <= take_last && !from_reply_q;
      started_q <= msg_take && first_q;
      resent_q  <= msg_take && first_q && again_q;
      hold_q    <= sent_q || rewind_q;
      reply_q   <= reply_d;
      drop_q    <= reply_drop;

      if (!run_i || (reply_drop && from_reply_q)) begin
        busy_q <= 1'b0;
      end else if (load || load_reply) begin
        busy_q <= 1'b1;
      end else if (take_last) begin
        busy_q <= 1'b0;
      end

      if (load_reply) begin
        from_reply_q <= 1'b1;
        reply_next_q <= 1'b0;
        first_q      <= 1'b0;
      end else if (load) begin
        from_reply_q <= 1'b0;
        reply_next_q <= 1'b1;
      end

      // Put the address byte and the identifier ahead of the message
      if (load) begin
        first_q <= 1'b1;
        again_q <= msg_again_i;
        unique case ({
          addr_enable_i, pid_enable_i
        })
          2'b11: begin
            nchar_q <= '{kind: SpwCharData, data: addr_i};
            rest_q  <= {msg_bytes_t'(msg_i), pid_i};
            left_q  <= byte_count_t'(MsgBytes + 1);
          end
          2'b10: begin
            nchar_q <= '{kind: SpwCharData, data: addr_i};
            rest_q  <= rest_bytes_t'(msg_i);
            left_q  <= byte_count_t'(MsgBytes);
          end
          2'b01: begin
            nchar_q <= '{kind: SpwCharData, data: pid_i};
            rest_q  <= rest_bytes_t'(msg_i);
            left_q  <= byte_count_t'(MsgBytes);
          end
          default: begin
            nchar_q <= '{kind: SpwCharData, data: msg_i[0][7:0]};
            rest_q  <= rest_bytes_t'(msg_i) >> 8;
            left_q  <= byte_count_t'(MsgBytes - 1);
          end
        endcase
      end else if (msg_take) begin
        first_q <= 1'b0;
        if (left_q == '0) begin
          nchar_q <= EopChar;
        end else begin
          nchar_q <= '{kind: SpwCharData, data: rest_q[0]};
          rest_q  <= rest_q >> 8;
          left_q  <= left_q - 1'b1;
        end
      end
    end
  end

  // Offer a reply's characters only while the link is enabled
  assign nchar_valid_o    = busy_q && run_i && (!from_reply_q || enable_i);
  assign msg_start_o      = started_q;
  assign msg_sent_o       = sent_q;
  assign ev_resent_o      = resent_q;
  assign ev_sent_o        = eop_out_i;

  assign reply_take_o     = nchar_take_i && from_reply_q;
  assign reply_sent_o     = reply_sent;
  assign reply_drop_o     = reply_drop;

  // Report a packet that waits for the link
  // On the tick of msg_sent_o the queue still shows the message just sent, so it is not
  // counted then.
  assign packet_waiting_o = run_i && (busy_q || (msg_valid_i && !sent_q) || reply_waiting);

  // Keep the guard of every EOP sent
  // Each slot holds the tick stamp on which its guard ends, less one, and only the oldest
  // slot is compared. EOPs leave hundreds of ticks apart, so the next compare can wait a tick.
  logic guarding;
  logic push;
  logic finish;
  stamp_t clock_q;
  stamp_t [MsgDepth-1:0] stamp_q;
  slot_t head_q;
  slot_t tail_q;
  level_t level_q;
  logic due_q;

  // A reply's EOP gets no guard
  assign guarding = run_i && enable_i;
  assign push     = guarding && eop_out_i && reply_q != ReplyEopTaken;
  assign finish   = guarding && due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clock_q <= '0;
      stamp_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      level_q <= '0;
      due_q   <= 1'b0;
    end else begin
      clock_q <= clock_q + 1'b1;
      if (!guarding) begin
        head_q  <= '0;
        tail_q  <= '0;
        level_q <= '0;
        due_q   <= 1'b0;
      end else begin
        if (push) begin
          stamp_q[tail_q] <= clock_q + stamp_t'(SpwGuardTicks - 1);
          tail_q          <= tail_q + 1'b1;
        end
        if (finish) begin
          head_q <= head_q + 1'b1;
        end
        level_q <= level_q + level_t'(push) - level_t'(finish);
        due_q   <= level_q != '0 && stamp_q[head_q] == clock_q;
      end
    end
  end

  assign msg_finish_o = finish;

`ifndef SYNTHESIS
  // Keep the EOP tick of every guard and count the characters of each packet
  longint unsigned tick_q;
  longint unsigned eop_tick_q [MsgDepth];
  int unsigned     taken_q;
  int unsigned     header_q;
  logic            msg_open_q;
  longint unsigned guard_age;

  assign guard_age = tick_q - eop_tick_q[head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q     <= 0;
      taken_q    <= 0;
      header_q   <= 0;
      msg_open_q <= 1'b0;
    end else begin
      tick_q <= tick_q + 1;
      if (load) begin
        taken_q  <= 0;
        header_q <= 32'(addr_enable_i) + 32'(pid_enable_i);
      end else if (msg_take) begin
        taken_q <= taken_q + 1;
      end
      if (!run_i || (msg_take && take_last)) begin
        msg_open_q <= 1'b0;
      end else if (msg_take) begin
        msg_open_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      eop_tick_q[tail_q] <= tick_q;
    end
  end
`endif

  // Check the packet
  `VT_ASSERT(TakeOnlyOffered, nchar_take_i |-> nchar_valid_o)
  `VT_ASSERT(PacketLength, msg_take && take_last |-> taken_q == MsgBytes + header_q)
  `VT_ASSERT(StartAfterHold, load |-> !$past(sent_q) && !$past(rewind_q))
  `VT_ASSERT(OutputsKnown, !$isunknown({nchar_valid_o, msg_start_o, msg_sent_o, msg_finish_o,
                                        rewind_o, packet_waiting_o, ev_resent_o, reply_take_o,
                                        reply_sent_o, reply_drop_o}))

  // Check the reply handshake
  `VT_ASSERT(ReplyTakeValid, reply_take_o |-> reply_valid_i && reply_q == ReplySending)
  `VT_ASSERT(ReplyNeverSplitsMessage, reply_take_o |-> !msg_open_q)
  `VT_ASSERT(MessageNeverSplitsReply, msg_take |-> reply_q != ReplySending)
  `VT_ASSERT(ReplyHeldToEop, reply_q == ReplySending && busy_q && run_i |-> reply_valid_i)
  `VT_ASSERT(ReplyCharKnown, reply_q == ReplySending && busy_q |-> !$isunknown(reply_char_i))
  `VT_ASSERT(ReplyEndsOnce, !(reply_sent_o && reply_drop_o))
  `VT_ASSERT(ReplyEndsOpen, reply_sent_o || reply_drop_o |-> reply_open)
  `VT_ASSERT(ReplyClosedAfterEnd, reply_sent_o || reply_drop_o |=> reply_q == ReplyIdle)
  `VT_ASSERT(ReplyLowAfterEop, reply_take_o && take_last |=> !reply_valid_i)

  `VT_COVER(ReplyBeforeMessage, load_reply && msg_ready)
  `VT_COVER(MessageBeforeReply, load && reply_waiting)
  `VT_COVER(ReplySent, reply_sent_o)
  `VT_COVER(ReplyDroppedWaiting, reply_drop_o && reply_waiting)
  `VT_COVER(ReplyDroppedSending, reply_drop_o && reply_q == ReplySending)
  `VT_COVER(ReplyDroppedAfterEop, reply_drop_o && reply_q inside {ReplyEopTaken, ReplyEopOut})
  `VT_COVER(IdentifiedPacket, load && pid_enable_i)

  // Check the guard time
  `VT_ASSERT(GuardRoom, push |-> level_q < level_t'(MsgDepth))
  `VT_ASSERT(GuardExact, finish |-> guard_age == 64'(SpwGuardTicks))
  `VT_ASSERT(GuardNotMissed, level_q != '0 |-> guard_age <= 64'(SpwGuardTicks))
  `VT_ASSERT(FinishOnlyInRun, msg_finish_o |-> run_i && enable_i)
  `VT_ASSERT(RewindAfterRun, rewind_o |-> !run_i && !run_q)

  `VT_COVER(PacketStarted, msg_start_o)
  `VT_COVER(AddressedPacket, load && addr_enable_i)
  `VT_COVER(PacketResent, ev_resent_o)
  `VT_COVER(PacketCut, busy_q && !run_i)
  `VT_COVER(StartHeld, !busy_q && run_i && enable_i && msg_valid_i && hold_q)
  `VT_COVER(GuardFinished, msg_finish_o)
  `VT_COVER(GuardsOverlap, level_q >= level_t'(2))
  `VT_COVER(RewindWithGuards, run_q && !run_i && level_q != '0)

endmodule
