// Saturating event counts

`include "vt_assert.svh"

module vt_count_bank #(
    parameter int unsigned NumCounts  = 2,
    parameter int unsigned CountWidth = 16
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic [NumCounts-1:0]                 event_i,
    output logic [NumCounts-1:0]                 event_o,
    output logic [NumCounts-1:0][CountWidth-1:0] count_o
);

  logic [NumCounts-1:0] event_q;
  logic [NumCounts-1:0][CountWidth-1:0] count_q;

  // Register the events, then step each count short of all ones
  // A count therefore shows two ticks after its event.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
      count_q <= '0;
    end else begin
      event_q <= event_i;
      for (int unsigned index = 0; index < NumCounts; index++) begin
        if (event_q[index] && count_q[index] != '1) begin
          count_q[index] <= count_q[index] + 1'b1;
        end
      end
    end
  end

  assign event_o = event_q;
  assign count_o = count_q;

  // Counts
  for (genvar index = 0; index < NumCounts; index++) begin : gen_count_check
    `VT_ASSERT(CountNeverFalls, count_q[index] >= $past(count_q[index]))
    `VT_ASSERT(CountStepsByOneOnEvent,
               count_q[index] != $past(
                   count_q[index]
               ) |-> $past(
                   event_q[index]
               ) && count_q[index] == $past(
                   count_q[index]
               ) + 1'b1)
    `VT_ASSERT(
        CountTakesEveryEvent,
        $past(event_q[index] && count_q[index] != '1) |-> count_q[index] != $past(count_q[index]))
    `VT_ASSERT(CountHoldsAtAllOnes, $past(count_q[index]) == '1 |-> count_q[index] == '1)
  end

endmodule
