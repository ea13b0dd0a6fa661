// Tick counter checks

`include "vt_assert.svh"

module vt_time_check
  import vt_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input time_t time_o,
    input logic  carry_i
);

  localparam int unsigned HalfWidth = TimeWidth / 2;

  logic  counting_q;
  time_t last_q;
  time_t expected;
  logic  low_full;

  // Keep the time of the tick before
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counting_q <= 1'b0;
      last_q     <= '0;
    end else begin
      counting_q <= 1'b1;
      last_q     <= time_o;
    end
  end

  assign expected = counting_q ? last_q + 1'b1 : '0;
  assign low_full = time_o[HalfWidth-1:0] == '1;

`ifdef FORMAL
  // Check the count and the registered carry
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      TimeCountsTicks : assert (time_o == expected);
      CarryOnLowFull : assert (carry_i == low_full);
    end
  end

  // Step through the carry into the high half and the wrap of the whole count
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      HighHalfCarry : cover (counting_q && last_q[HalfWidth-1:0] == '1 && time_o == last_q + 1'b1);
      TimeWraps : cover (counting_q && last_q == '1 && time_o == '0);
    end
  end
`else
  // Check the count and the registered carry
  // The carry covers stay in the proof because simulation never reaches 2^32 ticks.
  `VT_ASSERT(TimeCountsTicks, time_o == expected)
  `VT_ASSERT(CarryOnLowFull, carry_i == low_full)
`endif

endmodule
