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
    output logic             second_out_o,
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

  // Everything that a disable clears
  typedef struct packed {
    period_t timer;
    count_t  left;
    rest_t   rest;
    logic    parity;
    logic    null_unit;
    logic    eop_unit;
    logic    d;
    logic    s;
    logic    null_sent;
    logic    eop_out;
    logic    first_out;
    logic    second_out;
    logic    fct_started;
    logic    after_time;
  } tx_state_t;

  localparam tx_state_t TxClear = '{timer: period_t'(1), default: '0};

  tx_state_t tx_d, tx_q;
  period_t timer_d;
  period_t period;
  count_t left_d;
  rest_t rest_d;
  logic parity_d;
  logic null_d;
  logic eop_d;
  logic d_d;
  logic s_d;
  logic null_sent_d;
  logic eop_out_d;
  logic first_out_d;
  logic second_out_d;
  logic fct_started_d;
  logic after_time_d;

  logic bit_end;
  logic bit_load;
  logic pick;
  logic time_ok;
  send_e send;
  logic first_bit;
  rest_t pick_rest;
  count_t pick_left;
  logic pick_parity;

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
  assign bit_end  = tx_q.timer == period_t'(1);
  assign bit_load = enable_i && bit_end;
  assign pick     = bit_load && tx_q.left == '0;

  // Choose the next unit
  // A time code waits for the first FCT, because the peer may still be in Connecting, and
  // never follows another time code.
  assign time_ok  = run_i && time_valid_i && tx_q.fct_started && !tx_q.after_time;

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
        first_bit = tx_q.parity;
        pick_rest = rest_t'({CodeFct, 1'b1});
      end
      SendNchar: begin
        case (nchar_i.kind)
          SpwCharEop: begin
            first_bit   = tx_q.parity;
            pick_rest   = rest_t'({CodeEop, 1'b1});
            pick_parity = 1'b1;
          end
          default: begin
            first_bit   = ~tx_q.parity;
            pick_rest   = rest_t'({nchar_i.data, 1'b0});
            pick_left   = count_t'(CharBits - 1);
            pick_parity = ^nchar_i.data;
          end
        endcase
      end
      SendTime: begin
        first_bit   = tx_q.parity;
        pick_rest   = {time_code_i, 1'b0, 1'b1, CodeEsc, 1'b1};
        pick_left   = count_t'(UnitBits - 1);
        pick_parity = ^time_code_i;
      end
      default: begin
        first_bit = tx_q.parity;
        pick_rest = rest_t'({CodeFct, 1'b1, 1'b0, CodeEsc, 1'b1});
        pick_left = count_t'(7);
      end
    endcase
  end

  // Shift out the rest of the character
  always_comb begin
    rest_d   = tx_q.rest;
    left_d   = tx_q.left;
    parity_d = tx_q.parity;
    null_d   = tx_q.null_unit;
    eop_d    = tx_q.eop_unit;
    d_d      = tx_q.d;
    if (pick) begin
      d_d      = first_bit;
      rest_d   = pick_rest;
      left_d   = pick_left;
      parity_d = pick_parity;
      null_d   = send == SendNull;
      eop_d    = send == SendNchar && nchar_i.kind == SpwCharEop;
    end else if (bit_load) begin
      d_d    = tx_q.rest[0];
      rest_d = tx_q.rest >> 1;
      left_d = tx_q.left - 1'b1;
    end
  end

  // Follow the first FCT and the last unit started
  assign fct_started_d = tx_q.fct_started || fct_sent_o;
  assign after_time_d = pick ? send == SendTime : tx_q.after_time;

  // Toggle the strobe when the data bit repeats
  assign s_d = (bit_load && d_d == tx_q.d) ? ~tx_q.s : tx_q.s;

  // Mark the last bit of a NULL or an EOP
  assign null_sent_d = bit_load && !pick && tx_q.left == count_t'(1) && tx_q.null_unit;
  assign eop_out_d = bit_load && !pick && tx_q.left == count_t'(1) && tx_q.eop_unit;

  // Mark the second bit of every unit
  assign first_out_d = pick || (tx_q.first_out && !bit_load);
  assign second_out_d = bit_load && !pick && tx_q.first_out;

  // Time the bit
  // The link leaves Run only for ErrorReset, which disables the transmitter, so the reset
  // below is what brings the bit timer back to the start period.
  always_comb begin
    if (bit_load) begin
      timer_d = period;
    end else begin
      timer_d = tx_q.timer - 1'b1;
    end
  end

  // Gather the next state
  assign tx_d = '{
          timer: timer_d,
          left: left_d,
          rest: rest_d,
          parity: parity_d,
          null_unit: null_d,
          eop_unit: eop_d,
          d: d_d,
          s: s_d,
          null_sent: null_sent_d,
          eop_out: eop_out_d,
          first_out: first_out_d,
          second_out: second_out_d,
          fct_started: fct_started_d,
          after_time: after_time_d
      };

  // Hold everything in reset while disabled
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_q <= TxClear;
    end else if (!enable_i) begin
      tx_q <= TxClear;
    end else begin
      tx_q <= tx_d;
    end
  end

  assign d_o          = tx_q.d;
  assign s_o          = tx_q.s;
  assign null_sent_o  = tx_q.null_sent;
  assign eop_out_o    = tx_q.eop_out;
  assign second_out_o = tx_q.second_out;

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
  `VT_ASSERT(TimeAfterFct, time_take_o |-> tx_q.fct_started)
  `VT_ASSERT(TimeNotTwice, time_take_o |-> !tx_q.after_time)
  `VT_ASSERT(TimeUnitWhole, pick && tx_q.after_time |-> unit_bits_q == UnitBits)

  // Check the pins
  `VT_ASSERT(PinsLowDisabled, !$past(enable_i)
                              |-> !d_o && !s_o && !null_sent_o && !eop_out_o && !second_out_o)
  `VT_ASSERT(OnePinPerBit, $past(enable_i && bit_load) |-> $changed(d_o) != $changed(s_o))
  `VT_ASSERT(PinsHeldInBit, $past(enable_i && !bit_load) |-> $stable(d_o) && $stable(s_o))
  `VT_ASSERT(BitPeriodExact, bit_load && bit_whole_q |-> bit_ticks_q == bit_period_q)
  `VT_ASSERT(PeriodInRange, period >= MinPeriod && period <= MaxPeriod)
  `VT_ASSERT(TimerNeverZero, tx_q.timer != '0)

  // Cover every character and both ends of the rate
  `VT_COVER(SentNull, pick && send == SendNull)
  `VT_COVER(SentFct, fct_sent_o)
  `VT_COVER(SentData, nchar_take_o && nchar_i.kind == SpwCharData)
  `VT_COVER(SentEop, nchar_take_o && nchar_i.kind == SpwCharEop)
  `VT_COVER(SentTime, time_take_o)
  `VT_COVER(TimeWaitsOneUnit, pick && run_i && time_valid_i && tx_q.after_time)
  `VT_COVER(NullOut, null_sent_o)
  `VT_COVER(EopOut, eop_out_o)
  `VT_COVER(SecondOut, second_out_o)
  `VT_COVER(FastestBit, bit_load && run_i && period == MinPeriod)
  `VT_COVER(SlowestBit, bit_load && run_i && period == MaxPeriod)

endmodule
