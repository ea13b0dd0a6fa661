// SpaceWire receiver

`include "vt_assert.svh"

module vt_spw_rx
  import vt_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       enable_i,
    input  logic       d_i,
    input  logic       s_i,
    output logic       null_seen_o,
    output logic       got_fct_o,
    output logic       got_nchar_o,
    output spw_nchar_t nchar_o,
    output logic       got_time_o,
    output spw_code_t  code_o,
    output logic       err_disconnect_o,
    output logic       err_parity_o,
    output logic       parity_ok_o,
    output logic       err_escape_o
);

  localparam int unsigned QuietWidth = $clog2(SpwDisconnectTicks + 1);
  localparam int unsigned PositionWidth = 4;

  typedef logic [QuietWidth-1:0] quiet_t;
  typedef logic [PositionWidth-1:0] position_t;

  localparam quiet_t QuietLimit = quiet_t'(SpwDisconnectTicks);
  localparam logic [7:0] NullPattern = 8'b0111_0100;

  // Positions of the flag and of the last bit of each character
  localparam position_t FlagPosition = position_t'(1);
  localparam position_t ControlLast = position_t'(3);
  localparam position_t DataLast = position_t'(9);

  // Control codes as {c1, c0}
  localparam logic [1:0] CodeFct = 2'b00;
  localparam logic [1:0] CodeEop = 2'b10;
  localparam logic [1:0] CodeEep = 2'b01;
  localparam logic [1:0] CodeEsc = 2'b11;

  logic d_sync, s_sync;
  logic d_prev_q, s_prev_q;
  logic bit_valid;
  logic bit_value;

  logic armed_q;
  quiet_t quiet_d, quiet_q;
  logic disconnect;

  logic null_seen_q;
  logic [6:0] hunt_q;
  logic found_null;

  position_t position_d, position_q;
  logic control_d, control_q;
  logic check_d, check_q;
  logic escape_d, escape_q;
  logic [7:0] shift_d, shift_q;

  logic char_end;
  logic [1:0] code;
  logic [7:0] byte_value;

  logic got_fct_d, got_fct_q;
  logic got_nchar_d, got_nchar_q;
  spw_nchar_t nchar_d, nchar_q;
  logic got_time_d, got_time_q;
  spw_code_t code_d, code_q;
  logic flag_checked;
  logic err_parity_d, err_parity_q;
  logic parity_ok_d, parity_ok_q;
  logic err_escape_d, err_escape_q;
  logic err_disconnect_q;

  // Synchronize both inputs
  vt_sync #(
      .Width(1),
      .ResetValue(1'b0)
  ) u_d_sync (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .d_i(d_i),
      .q_o(d_sync)
  );

  vt_sync #(
      .Width(1),
      .ResetValue(1'b0)
  ) u_s_sync (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .d_i(s_i),
      .q_o(s_sync)
  );

  // Take a bit on every change of the pair
  // The previous pair follows the inputs while disabled too, so enabling never sees a change
  // that happened before it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_prev_q <= 1'b0;
      s_prev_q <= 1'b0;
    end else begin
      d_prev_q <= d_sync;
      s_prev_q <= s_sync;
    end
  end

  assign bit_valid  = enable_i && (d_sync != d_prev_q || s_sync != s_prev_q);
  assign bit_value  = d_sync;

  // Count quiet ticks from the first bit
  // The count stops at the limit, so one quiet stretch gives one pulse.
  assign disconnect = armed_q && !bit_valid && quiet_q == QuietLimit - 1'b1;

  always_comb begin
    if (bit_valid) begin
      quiet_d = '0;
    end else if (armed_q && quiet_q != QuietLimit) begin
      quiet_d = quiet_q + 1'b1;
    end else begin
      quiet_d = quiet_q;
    end
  end

  // Hunt for the first NULL
  assign found_null = bit_valid && !null_seen_q && {hunt_q, bit_value} == NullPattern;

  // Follow the bit position in the character
  assign char_end = bit_valid && null_seen_q &&
      (control_q ? position_q == ControlLast : position_q == DataLast);

  always_comb begin
    position_d = position_q;
    control_d  = control_q;
    check_d    = check_q;
    shift_d    = shift_q;
    if (found_null) begin
      position_d = '0;
      check_d    = 1'b0;
    end else if (bit_valid && null_seen_q) begin
      shift_d = {bit_value, shift_q[7:1]};
      if (char_end) begin
        position_d = '0;
        check_d    = check_q ^ bit_value;
      end else if (position_q == FlagPosition) begin
        position_d = position_q + 1'b1;
        control_d  = bit_value;
        check_d    = 1'b0;
      end else begin
        position_d = position_q + 1'b1;
        check_d    = check_q ^ bit_value;
      end
    end
  end

  // Decode the character on its last bit
  assign code       = {bit_value, shift_q[7]};
  assign byte_value = {bit_value, shift_q[7:1]};

  always_comb begin
    got_fct_d    = 1'b0;
    got_nchar_d  = 1'b0;
    nchar_d      = nchar_q;
    got_time_d   = 1'b0;
    code_d       = code_q;
    err_escape_d = 1'b0;
    escape_d     = escape_q;
    if (found_null) begin
      escape_d = 1'b0;
    end else if (char_end && control_q) begin
      escape_d = code == CodeEsc && !escape_q;
      case (code)
        CodeFct: begin
          got_fct_d = !escape_q;
        end
        CodeEop: begin
          got_nchar_d = !escape_q;
          nchar_d     = '{kind: SpwCharEop, data: '0};
        end
        CodeEep: begin
          got_nchar_d = !escape_q;
          nchar_d     = '{kind: SpwCharEep, data: '0};
        end
        default: ;
      endcase
      err_escape_d = escape_q && code != CodeFct;
    end else if (char_end) begin
      escape_d    = 1'b0;
      got_time_d  = escape_q;
      got_nchar_d = !escape_q;
      nchar_d     = '{kind: SpwCharData, data: byte_value};
      if (escape_q) begin
        code_d = byte_value;
      end
    end
  end

  // Check parity on the flag
  // The check bit has gathered the previous character's data or control bits and this
  // character's parity bit, so with the flag it must make an odd count.
  assign flag_checked = bit_valid && null_seen_q && position_q == FlagPosition;
  assign err_parity_d = flag_checked && !(check_q ^ bit_value);
  assign parity_ok_d  = flag_checked && (check_q ^ bit_value);

  // Hold everything in reset while disabled
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q          <= 1'b0;
      quiet_q          <= '0;
      null_seen_q      <= 1'b0;
      hunt_q           <= '0;
      position_q       <= '0;
      control_q        <= 1'b0;
      check_q          <= 1'b0;
      escape_q         <= 1'b0;
      shift_q          <= '0;
      got_fct_q        <= 1'b0;
      got_nchar_q      <= 1'b0;
      nchar_q          <= '0;
      got_time_q       <= 1'b0;
      code_q           <= '0;
      err_parity_q     <= 1'b0;
      parity_ok_q      <= 1'b0;
      err_escape_q     <= 1'b0;
      err_disconnect_q <= 1'b0;
    end else if (!enable_i) begin
      armed_q          <= 1'b0;
      quiet_q          <= '0;
      null_seen_q      <= 1'b0;
      hunt_q           <= '0;
      position_q       <= '0;
      control_q        <= 1'b0;
      check_q          <= 1'b0;
      escape_q         <= 1'b0;
      shift_q          <= '0;
      got_fct_q        <= 1'b0;
      got_nchar_q      <= 1'b0;
      nchar_q          <= '0;
      got_time_q       <= 1'b0;
      code_q           <= '0;
      err_parity_q     <= 1'b0;
      parity_ok_q      <= 1'b0;
      err_escape_q     <= 1'b0;
      err_disconnect_q <= 1'b0;
    end else begin
      armed_q          <= armed_q || bit_valid;
      quiet_q          <= quiet_d;
      null_seen_q      <= null_seen_q || found_null;
      position_q       <= position_d;
      control_q        <= control_d;
      check_q          <= check_d;
      escape_q         <= escape_d;
      shift_q          <= shift_d;
      got_fct_q        <= got_fct_d;
      got_nchar_q      <= got_nchar_d;
      nchar_q          <= nchar_d;
      got_time_q       <= got_time_d;
      code_q           <= code_d;
      err_parity_q     <= err_parity_d;
      parity_ok_q      <= parity_ok_d;
      err_escape_q     <= err_escape_d;
      err_disconnect_q <= disconnect;
      if (bit_valid && !null_seen_q) begin
        hunt_q <= {hunt_q[5:0], bit_value};
      end
    end
  end

  assign null_seen_o      = null_seen_q;
  assign got_fct_o        = got_fct_q;
  assign got_nchar_o      = got_nchar_q;
  assign nchar_o          = nchar_q;
  assign got_time_o       = got_time_q;
  assign code_o           = code_q;
  assign err_disconnect_o = err_disconnect_q;
  assign err_parity_o     = err_parity_q;
  assign parity_ok_o      = parity_ok_q;
  assign err_escape_o     = err_escape_q;

`ifndef SYNTHESIS
  // Group the character reports
  logic [4:0] char_reports;

  assign char_reports = {got_fct_o, got_nchar_o, got_time_o, err_parity_o, err_escape_o};
`endif

  // Check that nothing is reported before its time
  `VT_ASSERT(ReportsAfterNull, char_reports != '0 |-> null_seen_o)
  `VT_ASSERT(DisconnectAfterBit, err_disconnect_o |-> armed_q)
  `VT_ASSERT(OneReportAtATime, $onehot0(char_reports))
  `VT_ASSERT(QuietAfterDisconnect, err_disconnect_o |-> quiet_q == QuietLimit)
  `VT_ASSERT(OutputsLowDisabled, !$past(enable_i)
                                 |-> !null_seen_o && !err_disconnect_o && char_reports == '0)
  `VT_ASSERT(FlagCheckedOnce, !(err_parity_o && parity_ok_o))
  `VT_ASSERT(CodeOnlyWithTime, code_o != $past(code_o) |-> got_time_o || !$past(enable_i))
  `VT_ASSERT(NullSeenHeld, $past(enable_i) && enable_i && $past(null_seen_o) |-> null_seen_o)
  `VT_ASSERT(KindKnown, got_nchar_o |-> nchar_o.kind inside {SpwCharData, SpwCharEop, SpwCharEep})

  // Cover every character and every error
  `VT_COVER(NullFound, found_null)
  `VT_COVER(GotFct, got_fct_o)
  `VT_COVER(GotData, got_nchar_o && nchar_o.kind == SpwCharData)
  `VT_COVER(GotEop, got_nchar_o && nchar_o.kind == SpwCharEop)
  `VT_COVER(GotEep, got_nchar_o && nchar_o.kind == SpwCharEep)
  `VT_COVER(GotTime, got_time_o)
  `VT_COVER(NullAfterNull, char_end && control_q && escape_q && code == CodeFct)
  `VT_COVER(ParityError, err_parity_o)
  `VT_COVER(EscapeThenEsc, char_end && control_q && escape_q && code == CodeEsc)
  `VT_COVER(EscapeThenEop, char_end && control_q && escape_q && code == CodeEop)
  `VT_COVER(EscapeThenEep, char_end && control_q && escape_q && code == CodeEep)
  `VT_COVER(DisconnectRaised, err_disconnect_o)

endmodule
