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
    input  logic             msg_valid_i,
    input  msg_beats_t       msg_i,
    input  logic             msg_again_i,
    output logic             msg_start_o,
    output logic             msg_sent_o,
    output logic             msg_finish_o,
    output logic             rewind_o,
    output logic             nchar_valid_o,
    output spw_nchar_t       nchar_o,
    input  logic             nchar_take_i,
    input  logic             eop_out_i,
    output logic             packet_waiting_o,
    output logic             ev_resent_o,
    output logic             ev_sent_o
);

  localparam int unsigned ByteCountWidth = $clog2(MsgBytes + 1);
  localparam int unsigned StampWidth = $clog2(SpwGuardTicks + 1);
  localparam int unsigned SlotWidth = $clog2(MsgDepth);
  localparam int unsigned LevelWidth = SlotWidth + 1;

  typedef logic [ByteCountWidth-1:0] byte_count_t;
  typedef logic [MsgBytes-1:0][7:0] msg_bytes_t;
  typedef logic [StampWidth-1:0] stamp_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [LevelWidth-1:0] level_t;

  localparam spw_nchar_t EopChar = '{kind: SpwCharEop, data: '0};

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
  logic        first_q;
  logic        again_q;
  logic        sent_q;
  logic        started_q;
  logic        resent_q;
  logic        hold_q;
  spw_nchar_t  nchar_q;
  msg_bytes_t  rest_q;
  byte_count_t left_q;

  logic        hold;
  logic        load;
  logic        take_last;

  assign hold      = sent_q || rewind_q || hold_q;
  assign load      = !busy_q && run_i && enable_i && msg_valid_i && !hold;
  assign take_last = nchar_take_i && nchar_q.kind == SpwCharEop;

  // Register the message and step through its characters
  // The whole message is taken on the start tick, so the queue's multiplexer never feeds
  // the character path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      first_q   <= 1'b0;
      again_q   <= 1'b0;
      sent_q    <= 1'b0;
      started_q <= 1'b0;
      resent_q  <= 1'b0;
      hold_q    <= 1'b0;
      nchar_q   <= '0;
      rest_q    <= '0;
      left_q    <= '0;
    end else begin
      sent_q    <= take_last;
      started_q <= nchar_take_i && first_q;
      resent_q  <= nchar_take_i && first_q && again_q;
      hold_q    <= sent_q || rewind_q;

      if (!run_i) begin
        busy_q <= 1'b0;
      end else if (load) begin
        busy_q <= 1'b1;
      end else if (take_last) begin
        busy_q <= 1'b0;
      end

      if (load) begin
        first_q <= 1'b1;
        again_q <= msg_again_i;
        if (addr_enable_i) begin
          nchar_q <= '{kind: SpwCharData, data: addr_i};
          rest_q  <= msg_bytes_t'(msg_i);
          left_q  <= byte_count_t'(MsgBytes);
        end else begin
          nchar_q <= '{kind: SpwCharData, data: msg_i[0][7:0]};
          rest_q  <= msg_bytes_t'(msg_i) >> 8;
          left_q  <= byte_count_t'(MsgBytes - 1);
        end
      end else if (nchar_take_i) begin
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

  assign nchar_valid_o    = busy_q && run_i;
  assign nchar_o          = nchar_q;
  assign msg_start_o      = started_q;
  assign msg_sent_o       = sent_q;
  assign ev_resent_o      = resent_q;
  assign ev_sent_o        = eop_out_i;

  // Report a packet that waits for the link
  // On the tick of msg_sent_o the queue still shows the message just sent, so it is not
  // counted then.
  assign packet_waiting_o = run_i && (busy_q || (msg_valid_i && !sent_q));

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

  assign guarding = run_i && enable_i;
  assign push     = guarding && eop_out_i;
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
  longint unsigned eop_tick_q  [MsgDepth];
  int unsigned     taken_q;
  logic            addressed_q;
  longint unsigned guard_age;

  assign guard_age = tick_q - eop_tick_q[head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q      <= 0;
      taken_q     <= 0;
      addressed_q <= 1'b0;
    end else begin
      tick_q <= tick_q + 1;
      if (load) begin
        taken_q     <= 0;
        addressed_q <= addr_enable_i;
      end else if (nchar_take_i) begin
        taken_q <= taken_q + 1;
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
  `VT_ASSERT(PacketLength, take_last |-> taken_q == MsgBytes + 32'(addressed_q))
  `VT_ASSERT(StartAfterHold, load |-> !$past(sent_q) && !$past(rewind_q))
  `VT_ASSERT(OutputsKnown, !$isunknown({nchar_valid_o, msg_start_o, msg_sent_o, msg_finish_o,
                                        rewind_o, packet_waiting_o, ev_resent_o}))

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
