// SpaceWire transmitter

`include "vt_assert.svh"

module vt_spw_tx
  import vt_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             enable_i,
    input  logic             run_i,
    input  logic       [7:0] rate_i,
    input  logic             fct_allowed_i,
    input  logic             fct_due_i,
    input  logic             nchar_valid_i,
    input  spw_nchar_t       nchar_i,
    input  logic             credit_ok_i,
    input  logic             time_valid_i,
    input  spw_code_t        time_code_i,
    output logic             nchar_take_o,
    output logic             time_take_o,
    output logic             fct_sent_o,
    output logic             null_sent_o,
    output logic             eop_out_o,
    output logic             d_o,
    output logic             s_o
);

  localparam int unsigned CharBits = 10;
  localparam int unsigned UnitBits = 14;
  localparam int unsigned CountWidth = $clog2(UnitBits);

  typedef logic [7:0] period_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [UnitBits-2:0] rest_t;

  localparam period_t StartPeriod = period_t'(SpwStartPeriod);
  localparam period_t MinPeriod = period_t'(SpwMinPeriod);
  localparam period_t MaxPeriod = period_t'(SpwMaxPeriod);

  // Control codes as {c1, c0}
  localparam logic [1:0] CodeFct = 2'b00;
  localparam logic [1:0] CodeEop = 2'b10;
  localparam logic [1:0] CodeEsc = 2'b11;

  typedef enum logic [1:0] {
    SendNull,
    SendFct,
    SendNchar,
    SendTime
  } send_e;

  period_t timer_d, timer_q;
  period_t period;
  count_t left_d, left_q;
  rest_t rest_d, rest_q;
  logic parity_d, parity_q;
  logic null_d, null_q;
  logic eop_d, eop_q;
  logic d_d, d_q;
  logic s_d, s_q;
  logic null_sent_d, null_sent_q;
  logic eop_out_d, eop_out_q;
  logic fct_started_d, fct_started_q;
  logic after_time_d, after_time_q;

  logic   bit_end;
  logic   bit_load;
  logic   pick;
  logic   time_ok;
  send_e  send;
  logic   first_bit;
  rest_t  pick_rest;
  count_t pick_left;
  logic   pick_parity;

  // Length of a bit that starts on this tick
  always_comb begin
    if (!run_i) begin
      period = StartPeriod;
    end else if (rate_i < MinPeriod) begin
      period = MinPeriod;
    end else if (rate_i > MaxPeriod) begin
      period = MaxPeriod;
    end else begin
      period = rate_i;
    end
  end

  // Start the next bit when the timer runs out
  // The reset state reads as the end of a character, so the first enabled tick picks at once.
  assign bit_end  = timer_q == period_t'(1);
  assign bit_load = enable_i && bit_end;
  assign pick     = bit_load && left_q == '0;

  // Choose the next unit
  // A time code waits for the first FCT, because the peer may still be in Connecting, and
  // never follows another time code.
  assign time_ok  = run_i && time_valid_i && fct_started_q && !after_time_q;

  always_comb begin
    if (time_ok) begin
      send = SendTime;
    end else if (fct_allowed_i && fct_due_i) begin
      send = SendFct;
    end else if (run_i && nchar_valid_i && credit_ok_i) begin
      send = SendNchar;
    end else begin
      send = SendNull;
    end
  end

  assign nchar_take_o = pick && send == SendNchar;
  assign fct_sent_o   = pick && send == SendFct;
  assign time_take_o  = pick && send == SendTime;

  // Encode the chosen unit
  // The parity history holds the XOR of the previous character's data or control bits. The
  // FCT half of a NULL always sends parity 0, and the data half of a time code parity 1,
  // because the ESC before them has control bits 11.
  always_comb begin
    first_bit   = 1'b0;
    pick_rest   = '0;
    pick_left   = count_t'(3);
    pick_parity = 1'b0;
    case (send)
      SendFct: begin
        first_bit = parity_q;
        pick_rest = rest_t'({CodeFct, 1'b1});
      end
      SendNchar: begin
        case (nchar_i.kind)
          SpwCharEop: begin
            first_bit   = parity_q;
            pick_rest   = rest_t'({CodeEop, 1'b1});
            pick_parity = 1'b1;
          end
          default: begin
            first_bit   = ~parity_q;
            pick_rest   = rest_t'({nchar_i.data, 1'b0});
            pick_left   = count_t'(CharBits - 1);
            pick_parity = ^nchar_i.data;
          end
        endcase
      end
      SendTime: begin
        first_bit   = parity_q;
        pick_rest   = {time_code_i, 1'b0, 1'b1, CodeEsc, 1'b1};
        pick_left   = count_t'(UnitBits - 1);
        pick_parity = ^time_code_i;
      end
      default: begin
        first_bit = parity_q;
        pick_rest = rest_t'({CodeFct, 1'b1, 1'b0, CodeEsc, 1'b1});
        pick_left = count_t'(7);
      end
    endcase
  end

  // Shift out the rest of the character
  always_comb begin
    rest_d   = rest_q;
    left_d   = left_q;
    parity_d = parity_q;
    null_d   = null_q;
    eop_d    = eop_q;
    d_d      = d_q;
    if (pick) begin
      d_d      = first_bit;
      rest_d   = pick_rest;
      left_d   = pick_left;
      parity_d = pick_parity;
      null_d   = send == SendNull;
      eop_d    = send == SendNchar && nchar_i.kind == SpwCharEop;
    end else if (bit_load) begin
      d_d    = rest_q[0];
      rest_d = rest_q >> 1;
      left_d = left_q - 1'b1;
    end
  end

  // Follow the first FCT and the last unit started
  assign fct_started_d = fct_started_q || fct_sent_o;
  assign after_time_d = pick ? send == SendTime : after_time_q;

  // Toggle the strobe when the data bit repeats
  assign s_d = (bit_load && d_d == d_q) ? ~s_q : s_q;

  // Mark the last bit of a NULL or an EOP
  assign null_sent_d = bit_load && !pick && left_q == count_t'(1) && null_q;
  assign eop_out_d = bit_load && !pick && left_q == count_t'(1) && eop_q;

  // Time the bit
  // The link leaves Run only for ErrorReset, which disables the transmitter, so the reset
  // below is what brings the bit timer back to the start period.
  always_comb begin
    if (bit_load) begin
      timer_d = period;
    end else begin
      timer_d = timer_q - 1'b1;
    end
  end

  // Hold everything in reset while disabled
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q       <= period_t'(1);
      left_q        <= '0;
      rest_q        <= '0;
      parity_q      <= 1'b0;
      null_q        <= 1'b0;
      eop_q         <= 1'b0;
      d_q           <= 1'b0;
      s_q           <= 1'b0;
      null_sent_q   <= 1'b0;
      eop_out_q     <= 1'b0;
      fct_started_q <= 1'b0;
      after_time_q  <= 1'b0;
    end else if (!enable_i) begin
      timer_q       <= period_t'(1);
      left_q        <= '0;
      rest_q        <= '0;
      parity_q      <= 1'b0;
      null_q        <= 1'b0;
      eop_q         <= 1'b0;
      d_q           <= 1'b0;
      s_q           <= 1'b0;
      null_sent_q   <= 1'b0;
      eop_out_q     <= 1'b0;
      fct_started_q <= 1'b0;
      after_time_q  <= 1'b0;
    end else begin
      timer_q       <= timer_d;
      left_q        <= left_d;
      rest_q        <= rest_d;
      parity_q      <= parity_d;
      null_q        <= null_d;
      eop_q         <= eop_d;
      d_q           <= d_d;
      s_q           <= s_d;
      null_sent_q   <= null_sent_d;
      eop_out_q     <= eop_out_d;
      fct_started_q <= fct_started_d;
      after_time_q  <= after_time_d;
    end
  end

  assign d_o         = d_q;
  assign s_o         = s_q;
  assign null_sent_o = null_sent_q;
  assign eop_out_o   = eop_out_q;

`ifndef SYNTHESIS
  // Measure each bit on the pins
  // A bit counts only if the transmitter stayed enabled under it.
  period_t bit_ticks_q;
  period_t bit_period_q;
  logic    bit_whole_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bit_ticks_q  <= '0;
      bit_period_q <= '0;
      bit_whole_q  <= 1'b0;
    end else if (bit_load || !enable_i) begin
      bit_ticks_q  <= period_t'(1);
      bit_period_q <= period;
      bit_whole_q  <= enable_i;
    end else begin
      bit_ticks_q <= bit_ticks_q + 1'b1;
    end
  end

  // Count the bits of each unit
  int unsigned unit_bits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_bits_q <= 0;
    end else if (pick) begin
      unit_bits_q <= 1;
    end else if (bit_load) begin
      unit_bits_q <= unit_bits_q + 1;
    end
  end
`endif

  // Check the handshakes
  `VT_ASSERT(TakeWithCredit, nchar_take_o |-> credit_ok_i && nchar_valid_i && run_i)
  `VT_ASSERT(FctWhenDue, fct_sent_o |-> fct_allowed_i && fct_due_i)
  `VT_ASSERT(OneSendPerPick, !(nchar_take_o && fct_sent_o))
  `VT_ASSERT(PulsesOnlyEnabled, !enable_i |-> !nchar_take_o && !fct_sent_o)
  `VT_ASSERT(OfferNeverEep, nchar_valid_i |-> nchar_i.kind != SpwCharEep)
  `VT_ASSERT(RunFallsWithEnable, $fell(run_i) |-> !enable_i)

  // Check the time codes
  `VT_ASSERT(TimeOnlyInRun, time_take_o |-> run_i && time_valid_i)
  `VT_ASSERT(TimeAfterFct, time_take_o |-> fct_started_q)
  `VT_ASSERT(TimeNotTwice, time_take_o |-> !after_time_q)
  `VT_ASSERT(TimeUnitWhole, pick && after_time_q |-> unit_bits_q == UnitBits)

  // Check the pins
  `VT_ASSERT(PinsLowDisabled, !$past(enable_i) |-> !d_o && !s_o && !null_sent_o && !eop_out_o)
  `VT_ASSERT(OnePinPerBit, $past(enable_i && bit_load) |-> $changed(d_o) != $changed(s_o))
  `VT_ASSERT(PinsHeldInBit, $past(enable_i && !bit_load) |-> $stable(d_o) && $stable(s_o))
  `VT_ASSERT(BitPeriodExact, bit_load && bit_whole_q |-> bit_ticks_q == bit_period_q)
  `VT_ASSERT(PeriodInRange, period >= MinPeriod && period <= MaxPeriod)
  `VT_ASSERT(TimerNeverZero, timer_q != '0)

  // Cover every character and both ends of the rate
  `VT_COVER(SentNull, pick && send == SendNull)
  `VT_COVER(SentFct, fct_sent_o)
  `VT_COVER(SentData, nchar_take_o && nchar_i.kind == SpwCharData)
  `VT_COVER(SentEop, nchar_take_o && nchar_i.kind == SpwCharEop)
  `VT_COVER(SentTime, time_take_o)
  `VT_COVER(TimeWaitsOneUnit, pick && run_i && time_valid_i && after_time_q)
  `VT_COVER(NullOut, null_sent_o)
  `VT_COVER(EopOut, eop_out_o)
  `VT_COVER(FastestBit, bit_load && run_i && period == MinPeriod)
  `VT_COVER(SlowestBit, bit_load && run_i && period == MaxPeriod)

endmodule
