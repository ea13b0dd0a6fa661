// SpaceWire link state machine

`include "vt_assert.svh"

module vt_spw_link
  import vt_pkg::*;
#(
    localparam int unsigned QueueLevelWidth = $clog2(SpwRxQueueDepth + 1)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              enable_i,
    input  logic        [SpwTimeoutWidth-1:0] credit_timeout_i,
    output logic                              rx_enable_o,
    input  logic                              null_seen_i,
    input  logic                              got_fct_i,
    input  logic                              got_nchar_i,
    input  logic                              got_time_i,
    input  spw_nchar_t                        nchar_i,
    input  spw_code_t                         code_i,
    input  time_t                             time_i,
    input  logic                              err_disconnect_i,
    input  logic                              err_parity_i,
    input  logic                              parity_ok_i,
    input  logic                              err_escape_i,
    output logic                              tx_enable_o,
    output logic                              run_o,
    output logic                              fct_allowed_o,
    output logic                              fct_due_o,
    output logic                              credit_ok_o,
    input  logic                              nchar_take_i,
    input  logic                              fct_sent_i,
    input  logic                              null_sent_i,
    input  logic                              packet_waiting_i,
    input  logic        [QueueLevelWidth-1:0] queue_level_i,
    output logic                              queue_push_o,
    output spw_nchar_t                        queue_char_o,
    output spw_status_t                       status_o,
    output spw_time_t                         rx_time_o,
    output spw_code_t                         last_code_o,
    output time_t                             capture_time_o,
    output spw_code_t                         capture_code_o,
    output logic                              ev_disconnect_o,
    output logic                              ev_parity_o,
    output logic                              ev_escape_o,
    output logic                              ev_credit_o,
    output logic                              ev_sequence_o,
    output logic                              ev_start_timeout_o,
    output logic                              ev_credit_timeout_o,
    output logic                              ev_left_run_o,
    output logic                              ev_received_o,
    output logic                              ev_tick_o,
    output logic                              ev_out_of_step_o,
    output logic                              ev_reserved_o
);

  localparam int unsigned TimerWidth = $clog2(SpwWaitTicks);

  typedef logic [TimerWidth-1:0] timer_t;
  typedef logic [SpwTimeoutWidth-1:0] timeout_t;

  localparam spw_credit_t MaxCredit = spw_credit_t'(SpwMaxCredit);
  localparam spw_credit_t FctCredit = spw_credit_t'(SpwFctCredit);
  localparam spw_credit_t FctLimit = MaxCredit - FctCredit;

  // Room that a grant needs: the credit, eight more characters and one EEP
  localparam int unsigned GrantWidth = QueueLevelWidth + 1;
  localparam logic [GrantWidth-1:0] GrantRoom = GrantWidth'(SpwRxQueueDepth - SpwFctCredit - 1);

  // Error kinds, lowest bit first in the order they are counted
  localparam int unsigned NumKinds = 5;
  localparam int unsigned KindDisconnect = 0;
  localparam int unsigned KindParity = 1;
  localparam int unsigned KindEscape = 2;
  localparam int unsigned KindCredit = 3;
  localparam int unsigned KindSequence = 4;

  typedef logic [NumKinds-1:0] kinds_t;

  // Control flags of a time code
  localparam logic [1:0] TimeFlags = 2'b00;

  // Length of a timed state less one, as the timer loads on entry
  function automatic timer_t timer_load(spw_state_e state);
    if (state == SpwErrorReset) begin
      return timer_t'(SpwResetTicks - 1);
    end else if (state == SpwErrorWait) begin
      return timer_t'(SpwWaitTicks - 1);
    end
    return timer_t'(SpwStartTicks - 1);
  endfunction

  // Credit after this tick's FCT and character
  function automatic spw_credit_t credit_next(spw_credit_t credit, logic clear, logic gain,
                                              logic take);
    if (clear) begin
      return '0;
    end else if (gain && take) begin
      return credit + (FctCredit - 1'b1);
    end else if (gain) begin
      return credit + FctCredit;
    end else if (take) begin
      return credit - 1'b1;
    end
    return credit;
  endfunction

  spw_state_e state_d, state_q;
  timer_t timer_d, timer_q;
  logic timer_done_d, timer_done_q;
  logic null_sent_q;
  spw_credit_t tx_credit_d, tx_credit_q;
  spw_credit_t rx_credit_d, rx_credit_q;

  logic   receiving;
  logic   in_run;
  logic   exchanging;
  logic   fct_early;
  logic   before_run;
  logic   entering;
  logic   timed_out;
  logic   clear_credits;
  logic   credit_gain;
  logic   credit_over;
  logic   credit_under;
  kinds_t found;
  kinds_t counted;
  logic   fault;

  assign receiving    = state_q != SpwErrorReset;
  assign in_run       = state_q == SpwRun;
  assign exchanging   = state_q == SpwConnecting || in_run;
  assign fct_early    = state_q == SpwErrorWait || state_q == SpwReady || state_q == SpwStarted;
  assign before_run   = fct_early || state_q == SpwConnecting;

  assign credit_over  = got_fct_i && tx_credit_q > FctLimit;
  assign credit_under = got_nchar_i && rx_credit_q == '0;

  // Find the errors of this tick
  // Receiver reports are ignored in ErrorReset, because a report registered on the tick the
  // receiver was disabled still shows on the first tick there.
  always_comb begin
    found = '0;
    found[KindDisconnect] = receiving && err_disconnect_i;
    found[KindParity] = receiving && err_parity_i;
    found[KindEscape] = receiving && err_escape_i;
    found[KindCredit] = in_run && (credit_over || credit_under);
    found[KindSequence] = (fct_early && got_fct_i) || (before_run && (got_nchar_i || got_time_i));
  end

  // Keep the first kind in table order
  assign counted = found & ~(found - 1'b1);
  assign fault   = found != '0;

  // Step the state
  // An error wins over a cleared enable, which wins over the next state, which wins over the
  // start timeout, so one cause at most is counted for each trip to ErrorReset.
  always_comb begin
    state_d   = state_q;
    timed_out = 1'b0;
    unique case (state_q)
      SpwErrorReset: begin
        if (timer_done_q) state_d = SpwErrorWait;
      end
      SpwErrorWait: begin
        if (fault) state_d = SpwErrorReset;
        else if (timer_done_q) state_d = SpwReady;
      end
      SpwReady: begin
        if (fault) state_d = SpwErrorReset;
        else if (enable_i) state_d = SpwStarted;
      end
      SpwStarted: begin
        if (fault || !enable_i) begin
          state_d = SpwErrorReset;
        end else if (null_seen_i && (null_sent_q || null_sent_i)) begin
          state_d = SpwConnecting;
        end else if (timer_done_q) begin
          state_d   = SpwErrorReset;
          timed_out = 1'b1;
        end
      end
      SpwConnecting: begin
        if (fault || !enable_i) begin
          state_d = SpwErrorReset;
        end else if (got_fct_i) begin
          state_d = SpwRun;
        end else if (timer_done_q) begin
          state_d   = SpwErrorReset;
          timed_out = 1'b1;
        end
      end
      SpwRun: begin
        if (fault || !enable_i) state_d = SpwErrorReset;
      end
      default: begin
        state_d = SpwErrorReset;
      end
    endcase
  end

  // Time the state
  // The timer loads on entry and counts down to zero, and its end is compared one tick ahead,
  // so a state of N ticks is left on its N-th tick.
  assign entering = state_d != state_q;

  always_comb begin
    if (entering) begin
      timer_d = timer_load(state_d);
    end else if (timer_q != '0) begin
      timer_d = timer_q - 1'b1;
    end else begin
      timer_d = timer_q;
    end
  end

  assign timer_done_d  = !entering && timer_q == timer_t'(1);

  // Move both credits
  assign clear_credits = state_q == SpwErrorReset || state_d == SpwErrorReset;
  assign credit_gain   = exchanging && got_fct_i;

  assign tx_credit_d   = credit_next(tx_credit_q, clear_credits, credit_gain, nchar_take_i);
  assign rx_credit_d   = credit_next(rx_credit_q, clear_credits, fct_sent_i, got_nchar_i);

  // Register the state, timer and credits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SpwErrorReset;
      timer_q      <= timer_load(SpwErrorReset);
      timer_done_q <= 1'b0;
      null_sent_q  <= 1'b0;
      tx_credit_q  <= '0;
      rx_credit_q  <= '0;
    end else begin
      state_q      <= state_d;
      timer_q      <= timer_d;
      timer_done_q <= timer_done_d;
      null_sent_q  <= state_q == SpwStarted && (null_sent_q || null_sent_i);
      tx_credit_q  <= tx_credit_d;
      rx_credit_q  <= rx_credit_d;
    end
  end

  // Time the credit starvation
  // The timeout is read on the tick before a stretch starts. The count stops at zero, so the
  // event comes once per stretch, and a timeout of 0 never reaches the compare.
  timeout_t remaining_q;
  logic     expiring_q;
  logic     starved;
  logic     credit_timed_out;

  assign starved          = in_run && tx_credit_q == '0 && packet_waiting_i;
  assign credit_timed_out = starved && expiring_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q <= '0;
      expiring_q  <= 1'b0;
    end else if (!starved) begin
      remaining_q <= credit_timeout_i;
      expiring_q  <= credit_timeout_i == timeout_t'(1);
    end else begin
      if (remaining_q != '0) begin
        remaining_q <= remaining_q - 1'b1;
      end
      expiring_q <= remaining_q == timeout_t'(2);
    end
  end

  // Register the events
  kinds_t errors_q;
  logic   start_timeout_q;
  logic   credit_timeout_q;
  logic   left_run_q;
  logic   received_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      errors_q         <= '0;
      start_timeout_q  <= 1'b0;
      credit_timeout_q <= 1'b0;
      left_run_q       <= 1'b0;
      received_q       <= 1'b0;
    end else begin
      errors_q         <= counted;
      start_timeout_q  <= timed_out;
      credit_timeout_q <= credit_timed_out;
      left_run_q       <= in_run && state_d != SpwRun;
      received_q       <= in_run && got_nchar_i && rx_credit_q != '0 && nchar_i.kind != SpwCharData;
    end
  end

  assign ev_disconnect_o = errors_q[KindDisconnect];
  assign ev_parity_o = errors_q[KindParity];
  assign ev_escape_o = errors_q[KindEscape];
  assign ev_credit_o = errors_q[KindCredit];
  assign ev_sequence_o = errors_q[KindSequence];
  assign ev_start_timeout_o = start_timeout_q;
  assign ev_credit_timeout_o = credit_timeout_q;
  assign ev_left_run_o = left_run_q;
  assign ev_received_o = received_q;

  // Drive both halves of the link
  assign rx_enable_o = receiving;
  assign tx_enable_o = state_q == SpwStarted || exchanging;
  assign run_o = in_run;
  assign fct_allowed_o = exchanging;
  assign fct_due_o           = rx_credit_q <= FctLimit &&
      GrantWidth'(queue_level_i) + GrantWidth'(rx_credit_q) <= GrantRoom;
  assign credit_ok_o = tx_credit_q != '0;

  assign status_o = '{state: state_q, tx_credit: tx_credit_q, rx_credit: rx_credit_q};

  // Hold a received code until the flag after it
  // The receiver keeps the code until its next time code, which cannot end before that flag,
  // so only the tick count is held here.
  logic  code_wait_q;
  time_t code_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_wait_q <= 1'b0;
      code_time_q <= '0;
    end else begin
      code_wait_q <= in_run && (got_time_i || (code_wait_q && !parity_ok_i && !err_parity_i));
      if (in_run && got_time_i) begin
        code_time_q <= time_i;
      end
    end
  end

  // Take the code once its parity is checked
  // The take also needs Run on the next tick, so the code's effects never show outside Run.
  spw_time_t rx_time_q;
  spw_code_t last_code_q;
  time_t     capture_time_q;
  spw_code_t capture_code_q;
  logic      tick_q;
  logic      out_of_step_q;
  logic      reserved_q;

  logic      code_take;
  logic      code_reserved;
  logic      code_in_step;

  assign code_take     = code_wait_q && parity_ok_i && in_run && state_d == SpwRun;
  assign code_reserved = code_i[7:6] != TimeFlags;
  assign code_in_step  = !code_reserved && spw_time_t'(code_i) == rx_time_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_time_q      <= '0;
      last_code_q    <= '0;
      capture_time_q <= '0;
      capture_code_q <= '0;
      tick_q         <= 1'b0;
      out_of_step_q  <= 1'b0;
      reserved_q     <= 1'b0;
    end else begin
      if (code_take) begin
        last_code_q <= code_i;
      end
      if (code_take && !code_reserved) begin
        rx_time_q <= spw_time_t'(code_i);
      end
      if (code_take && code_in_step) begin
        capture_time_q <= code_time_q;
        capture_code_q <= code_i;
      end
      tick_q        <= code_take && code_in_step;
      out_of_step_q <= code_take && !code_reserved && !code_in_step;
      reserved_q    <= code_take && code_reserved;
    end
  end

  assign rx_time_o        = rx_time_q;
  assign last_code_o      = last_code_q;
  assign capture_time_o   = capture_time_q;
  assign capture_code_o   = capture_code_q;
  assign ev_tick_o        = tick_q;
  assign ev_out_of_step_o = out_of_step_q;
  assign ev_reserved_o    = reserved_q;

  // Queue the characters received in Run
  // A packet cut by leaving Run gets an EEP on the first tick out of Run, when no character
  // can be taken.
  localparam spw_nchar_t EepChar = '{kind: SpwCharEep, data: '0};

  logic queue_take;
  logic queue_cut;
  logic in_packet_q;

  assign queue_take = in_run && got_nchar_i && rx_credit_q != '0;
  assign queue_cut  = left_run_q && in_packet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
    end else if (queue_take) begin
      in_packet_q <= nchar_i.kind == SpwCharData;
    end else if (queue_cut) begin
      in_packet_q <= 1'b0;
    end
  end

  assign queue_push_o = queue_take || queue_cut;
  assign queue_char_o = queue_take ? nchar_i : EepChar;

`ifndef SYNTHESIS
  // Steps of the state machine that the standard allows
  function automatic logic legal_step(spw_state_e from, spw_state_e to);
    unique case (from)
      SpwErrorReset: return to == SpwErrorWait;
      SpwErrorWait: return to == SpwReady || to == SpwErrorReset;
      SpwReady: return to == SpwStarted || to == SpwErrorReset;
      SpwStarted: return to == SpwConnecting || to == SpwErrorReset;
      SpwConnecting: return to == SpwRun || to == SpwErrorReset;
      SpwRun: return to == SpwErrorReset;
      default: return 1'b0;
    endcase
  endfunction

  // Count the ticks spent in the state
  int unsigned dwell_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dwell_q <= 0;
    end else if (entering) begin
      dwell_q <= 0;
    end else begin
      dwell_q <= dwell_q + 1;
    end
  end
`endif

  // Check the credits
  `VT_ASSERT(TakeWithCredit, nchar_take_i |-> tx_credit_q != '0)
  `VT_ASSERT(TakeOnlyInRun, nchar_take_i |-> in_run)
  `VT_ASSERT(TxCreditBounded, tx_credit_q <= MaxCredit)
  `VT_ASSERT(RxCreditBounded, rx_credit_q <= MaxCredit)
  `VT_ASSERT(RunCreditBounded, in_run |-> tx_credit_d <= MaxCredit)
  `VT_ASSERT(FctSentWhenAllowed, fct_sent_i |-> fct_allowed_o && fct_due_o)
  `VT_ASSERT(GrantFitsQueue,
             fct_sent_i |-> 32'(queue_level_i) + 32'(rx_credit_q) + SpwFctCredit < SpwRxQueueDepth)
  `VT_ASSERT(QueueRoom, 32'(queue_level_i) + 32'(rx_credit_q) + 32'(in_packet_q) <= SpwRxQueueDepth)
  `VT_ASSERT(CutOutOfRun, queue_cut |-> !in_run && !queue_take)
  `VT_ASSERT(CreditsZeroBeforeConnecting, !exchanging |-> tx_credit_q == '0 && rx_credit_q == '0)

  // Check the states and their timers
  `VT_ASSERT(
      StateKnown,
      state_q inside {SpwErrorReset, SpwErrorWait, SpwReady, SpwStarted, SpwConnecting, SpwRun})
  `VT_ASSERT(StepLegal, entering |-> legal_step(state_q, state_d))
  `VT_ASSERT(ResetTimed, state_q == SpwErrorReset && entering |-> dwell_q == SpwResetTicks - 1)
  `VT_ASSERT(WaitTimed,
             state_q == SpwErrorWait && state_d == SpwReady |-> dwell_q == SpwWaitTicks - 1)
  `VT_ASSERT(WaitNotLonger, state_q == SpwErrorWait |-> dwell_q < SpwWaitTicks)
  `VT_ASSERT(StartTimed, timed_out |-> dwell_q == SpwStartTicks - 1)
  `VT_ASSERT(StartNotLonger, state_q inside {SpwStarted, SpwConnecting} |-> dwell_q < SpwStartTicks)
  `VT_ASSERT(
      ConnectAfterNull,
      state_q == SpwStarted && state_d == SpwConnecting |-> null_seen_i && (null_sent_q || null_sent_i))

  // Check that each trip to ErrorReset counts one cause at most
  `VT_ASSERT(OneCause, $onehot0({counted, timed_out}))
  `VT_ASSERT(CauseLeaves, counted != '0 || timed_out |-> state_d == SpwErrorReset)
  `VT_ASSERT(NoCauseInReset, state_q == SpwErrorReset |-> counted == '0 && !timed_out)
  `VT_ASSERT(EventsKnown, !$isunknown({errors_q, start_timeout_q, credit_timeout_q, left_run_q,
                                       received_q, status_o, tick_q, out_of_step_q, reserved_q}))

  // Check the received time codes
  `VT_ASSERT(CodeHeld, code_wait_q |-> $stable(code_i))
  `VT_ASSERT(TakeAfterCheck, code_take |-> parity_ok_i && !err_parity_i && in_run)
  `VT_ASSERT(TakeKeepsRun, code_take |=> in_run)
  `VT_ASSERT(CounterOnlyOnTake, rx_time_q != $past(rx_time_q) |-> $past(code_take))
  `VT_ASSERT(CaptureOnlyOnTick, capture_time_q != $past(capture_time_q) |-> tick_q)
  `VT_ASSERT(OneCodeEvent, $onehot0({tick_q, out_of_step_q, reserved_q}))
  `VT_ASSERT(CodeEventOneWide,
             tick_q || out_of_step_q || reserved_q |=> !tick_q && !out_of_step_q && !reserved_q)

  // Cover every kind of received code
  `VT_COVER(ValidTick, tick_q)
  `VT_COVER(OutOfStep, out_of_step_q)
  `VT_COVER(ReservedFlags01, code_take && code_i[7:6] == 2'b01)
  `VT_COVER(ReservedFlags10, code_take && code_i[7:6] == 2'b10)
  `VT_COVER(ReservedFlags11, code_take && code_i[7:6] == 2'b11)
  `VT_COVER(CodeThenParityError, code_wait_q && err_parity_i)

  // Cover every state, error kind and timeout
  `VT_COVER(InErrorReset, state_q == SpwErrorReset)
  `VT_COVER(InErrorWait, state_q == SpwErrorWait)
  `VT_COVER(InReady, state_q == SpwReady)
  `VT_COVER(InStarted, state_q == SpwStarted)
  `VT_COVER(InConnecting, state_q == SpwConnecting)
  `VT_COVER(InRun, in_run)
  `VT_COVER(DisconnectError, counted[KindDisconnect])
  `VT_COVER(ParityError, counted[KindParity])
  `VT_COVER(EscapeError, counted[KindEscape])
  `VT_COVER(CreditError, counted[KindCredit])
  `VT_COVER(SequenceError, counted[KindSequence])
  `VT_COVER(StartedTimeout, timed_out && state_q == SpwStarted)
  `VT_COVER(ConnectingTimeout, timed_out && state_q == SpwConnecting)
  `VT_COVER(CreditTimeout, credit_timed_out)
  `VT_COVER(EnableClearedInRun, in_run && !enable_i)
  `VT_COVER(FullCredit, tx_credit_q == MaxCredit)
  `VT_COVER(PacketReceived, received_q)
  `VT_COVER(CutPacketQueued, queue_cut)
  `VT_COVER(GrantHeldByQueue, exchanging && rx_credit_q <= FctLimit && !fct_due_o)

endmodule
