// Event context ring

`include "vt_assert.svh"

module vt_menu_ring
  import vt_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     write_i,
    input  evt_ctx_t ctx_i,
    input  logic     read_i,
    output evt_ctx_t ctx_o
);

  localparam int unsigned IndexWidth = $clog2(CtxRingDepth);
  localparam int unsigned SlotTick = RequestToAccept - 1;

  typedef logic [IndexWidth-1:0] index_t;

  `VT_ASSERT_INIT(RingHoldsInFlight, CtxRingDepth >= RequestToAccept)

  // Count request ticks modulo the ring depth
  // The write index leads by one because the context is written on the tick before its
  // request tick, and starting it at one makes entry T mod 32 hold request tick T.
  index_t write_index_q;
  index_t read_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_index_q <= index_t'(1);
    end else begin
      write_index_q <= write_index_q + 1'b1;
    end
  end

  assign read_index = write_index_q - index_t'(SlotTick);

  // Store the context of every rise
  evt_ctx_t ring_rdata;

  vt_ram_1r1w #(
      .Width($bits(evt_ctx_t)),
      .Depth(CtxRingDepth)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write_i),
      .waddr_i(write_index_q),
      .wdata_i(ctx_i),
      .re_i   (read_i),
      .raddr_i(read_index),
      .rdata_o(ring_rdata)
  );

  // Present the context only with a request
  logic read_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_i;
    end
  end

  assign ctx_o = read_valid_q ? ring_rdata : '0;

  // Check that every read finds the entry written for it
  logic [CtxRingDepth-1:0] written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (write_i) begin
      written_q[write_index_q] <= 1'b1;
    end
  end

  `VT_ASSERT(ReadAfterWrite, read_i |-> written_q[read_index])
  `VT_ASSERT(ContextKnown, read_valid_q |-> !$isunknown(ctx_o))

endmodule
