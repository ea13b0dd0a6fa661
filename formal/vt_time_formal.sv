// Formal harness of vt_time

module vt_time_formal
  import vt_pkg::*;
#(
    parameter bit NearCarry = 1'b0
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        pps_i,
    input logic [31:0] fly_period_i
);

  localparam int unsigned HalfWidth = TimeWidth / 2;
  localparam logic [HalfWidth-1:0] LowStart = {{(HalfWidth - 2) {1'b1}}, 2'b00};

  time_t time_now;

  // Reset on the first tick only
  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  vt_time u_time (
      .clk_i,
      .rst_ni,
      .pps_i,
      .fly_period_i,
      .time_o(time_now),
      .strobe_o(),
      .strobe_time_o(),
      .flywheel_o(),
      .snap_count_o()
  );

  vt_time_check u_check (
      .clk_i,
      .rst_ni,
      .time_o (time_now),
      .carry_i(u_time.wrap_q)
  );

  // Start the cover four ticks before a carry
  // Reaching a carry from reset takes 2^32 ticks, so the cover starts from the state that the
  // proof shows the counter holds on such a tick. The high half is left free.
  if (NearCarry) begin : gen_near_carry
    always_comb begin
      assume (rst_ni);
      if (!started) begin
        assume (u_time.low_q == LowStart);
        assume (!u_time.wrap_q);
        assume (u_check.counting_q);
        assume (u_check.last_q == time_now - 1'b1);
      end
    end
  end else begin : gen_reset
    always_comb assume (rst_ni == started);
  end

endmodule
