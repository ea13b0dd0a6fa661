// Noisy-channel detector

`include "vt_assert.svh"

module vt_mon_detect
  import vt_pkg::*;
#(
    parameter  int unsigned NumWords     = 73,
    parameter  int unsigned Lanes        = 8,
    parameter  int unsigned CountWidth   = CounterWidth,
    parameter  int unsigned TagWidth     = 3,
    parameter  int unsigned Depth        = 8,
    localparam int unsigned WordWidth    = $clog2(NumWords),
    localparam int unsigned LaneWidth    = $clog2(Lanes),
    localparam int unsigned ChannelWidth = $clog2(NumLines)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      enable_i,
    input  logic                                      strobe_i,
    input  logic [NumInClasses-1:0][CounterWidth-1:0] threshold_i,
    input  logic                                      lock_i,
    output logic                                      read_req_o,
    output logic [   WordWidth-1:0]                   read_word_o,
    output logic [    TagWidth-1:0]                   read_tag_o,
    input  logic                                      read_grant_i,
    input  logic                                      result_valid_i,
    input  logic [   WordWidth-1:0]                   result_word_i,
    input  logic [    TagWidth-1:0]                   result_tag_i,
    input  logic [       Lanes-1:0][  CountWidth-1:0] result_count_i,
    output logic                                      prop_valid_o,
    output logic [ChannelWidth-1:0]                   prop_channel_o,
    input  logic                                      prop_ready_i,
    output logic [CounterWidth-1:0]                   prop_count_o
);

  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned LevelWidth = $clog2(Depth + 1);
  localparam logic [WordWidth-1:0] LastWord = WordWidth'(NumWords - 1);
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);
  localparam logic [LevelWidth:0] CreditLimit = (LevelWidth + 1)'(Depth);

  typedef logic [WordWidth-1:0] word_t;
  typedef logic [Lanes-1:0] hits_t;
  typedef logic [LevelWidth-1:0] level_t;
  typedef logic [PtrWidth-1:0] ptr_t;

  logic enable_q;
  logic restart;
  logic flush;
  logic issue;
  logic scanning_d, scanning_q;
  word_t scan_word_d, scan_word_q;
  logic [TagWidth-1:0] tag_d, tag_q;
  level_t inflight_d, inflight_q;
  logic [LevelWidth:0] credit_used;

  hits_t result_hits;
  logic push;
  logic handshake;
  logic pop;
  word_t word_q[Depth];
  hits_t hits_q[Depth];
  ptr_t head_q, tail_q;
  level_t level_d, level_q;
  hits_t head_hits;
  hits_t head_rest;
  logic [LaneWidth-1:0] head_lane;
  logic [WordWidth+LaneWidth-1:0] head_channel;
  logic [CounterWidth-1:0] prop_count_q;
  logic [NumInClasses-1:0][CounterWidth-1:0] threshold_q;
  logic answer_valid_q;
  word_t answer_word_q;
  logic [TagWidth-1:0] answer_tag_q;
  hits_t answer_hits_q;

  // Restart on a strobe and when switched on, stop when switched off
  assign restart = enable_i && (strobe_i || !enable_q);
  assign flush = restart || !enable_i;

  // Walk the words of the last bank while the queue has room for every answer
  // Words without a hit are dropped, so the walk runs at one word a tick when nothing is noisy.
  assign credit_used = {1'b0, level_q} + {1'b0, inflight_q};
  assign read_req_o = scanning_q && enable_i && credit_used < CreditLimit;
  assign read_word_o = scan_word_q;
  assign read_tag_o = tag_q;
  assign issue = read_req_o && read_grant_i;

  always_comb begin
    scanning_d  = scanning_q;
    scan_word_d = scan_word_q;
    tag_d       = tag_q;
    if (issue) begin
      scan_word_d = scan_word_q + 1'b1;
      scanning_d  = scan_word_q != LastWord;
    end
    if (restart) begin
      scanning_d  = 1'b1;
      scan_word_d = '0;
      tag_d       = tag_q + 1'b1;
    end else if (!enable_i) begin
      scanning_d = 1'b0;
    end
  end

  // Count reads in flight, stale answers included
  // An answer stays in flight until it leaves the compare register, so the credit check
  // still covers a word whose hits are about to be queued.
  assign inflight_d = inflight_q + level_t'(issue) - level_t'(answer_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q    <= 1'b0;
      scanning_q  <= 1'b0;
      scan_word_q <= '0;
      tag_q       <= '0;
      inflight_q  <= '0;
    end else begin
      enable_q    <= enable_i;
      scanning_q  <= scanning_d;
      scan_word_q <= scan_word_d;
      tag_q       <= tag_d;
      inflight_q  <= inflight_d;
    end
  end

  // Compare each channel with its class threshold
  // The thresholds are registered first to keep the register block's wires out of the
  // comparators. An answer arrives six ticks after its strobe, later than the copy.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      threshold_q <= '0;
    end else begin
      threshold_q <= threshold_i;
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      int unsigned channel;
      logic [CounterWidth-1:0] threshold;
      logic [CounterWidth-1:0] count;
      channel = 32'({result_word_i, LaneWidth'(l)});
      threshold = threshold_q[chan_class(channel)];
      count = '0;
      count[CountWidth-1:0] = result_count_i[l];
      result_hits[l] = channel < NumLines && threshold != '0 && count > threshold;
    end
  end

  // Register the compared answer
  // The class lookup and the eight compares take most of a tick, so the queue is fed from
  // a register. A stale answer still carries its old tag and is dropped there.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_valid_q <= 1'b0;
      answer_word_q  <= '0;
      answer_tag_q   <= '0;
      answer_hits_q  <= '0;
    end else begin
      answer_valid_q <= result_valid_i;
      answer_word_q  <= result_word_i;
      answer_tag_q   <= result_tag_i;
      answer_hits_q  <= result_hits;
    end
  end

  assign push = answer_valid_q && answer_tag_q == tag_q && !flush && answer_hits_q != '0;

  // Offer the lowest channel of the head word
  always_comb begin
    head_hits = hits_q[head_q];
    head_lane = '0;
    for (int l = Lanes - 1; l >= 0; l--) begin
      if (head_hits[l]) begin
        head_lane = LaneWidth'(l);
      end
    end
    head_rest = head_hits;
    head_rest[head_lane] = 1'b0;
  end

  assign prop_valid_o = level_q != '0 && enable_i && !lock_i;
  assign head_channel = {word_q[head_q], head_lane};
  assign prop_channel_o = head_channel[ChannelWidth-1:0];
  assign handshake = prop_valid_o && prop_ready_i;
  assign pop = handshake && head_rest == '0;

  // Keep the hit words in order
  assign level_d = flush ? '0 : level_q + level_t'(push) - level_t'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      level_q <= '0;
    end else begin
      level_q <= level_d;
      if (flush) begin
        head_q <= '0;
        tail_q <= '0;
      end else begin
        if (pop) begin
          head_q <= head_q == LastPtr ? '0 : head_q + 1'b1;
        end
        if (push) begin
          tail_q <= tail_q == LastPtr ? '0 : tail_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < Depth; i++) begin
        word_q[i] <= '0;
        hits_q[i] <= '0;
      end
    end else begin
      if (handshake) begin
        hits_q[head_q] <= head_rest;
      end
      if (push) begin
        word_q[tail_q] <= answer_word_q;
        hits_q[tail_q] <= answer_hits_q;
      end
    end
  end

  // Count proposals taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prop_count_q <= '0;
    end else if (handshake && prop_count_q != '1) begin
      prop_count_q <= prop_count_q + 1'b1;
    end
  end

  assign prop_count_o = prop_count_q;

  `VT_ASSERT_INIT(DepthPowerOfTwo, Depth == (1 << PtrWidth))
  `VT_ASSERT(NoProposalWhileLocked, lock_i |-> !prop_valid_o)
  `VT_ASSERT(ProposalHeld, prop_valid_o && !prop_ready_i && !flush |=> prop_valid_o && $stable
                           (prop_channel_o) || lock_i || !enable_i)
  `VT_ASSERT(ProposalInRange, prop_valid_o |-> 32'(prop_channel_o) < NumLines)
  `VT_ASSERT(HeadHasHits, level_q != '0 |-> head_hits != '0)
  `VT_ASSERT(QueueNeverOverflows, push |-> level_q != level_t'(Depth) || pop)
  `VT_ASSERT(AnswerWasAsked, result_valid_i |-> inflight_q != '0)
  `VT_ASSERT(ComparedAnswerInFlight, answer_valid_q |-> inflight_q != '0)
  `VT_COVER(ProposalOnStrobe, handshake && strobe_i)
  `VT_COVER(LockWhileOffered, prop_valid_o && !prop_ready_i ##1 lock_i)
  `VT_COVER(QueueFull, level_q == level_t'(Depth))

endmodule
