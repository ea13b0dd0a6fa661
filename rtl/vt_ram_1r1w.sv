// One-read one-write RAM

`include "vt_assert.svh"

module vt_ram_1r1w #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 32,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o
);

  localparam int unsigned FlopBitsMax = 4096;
  localparam bit UseMacro = Width * Depth > FlopBitsMax;

  // Pick the register-file macro by depth
  localparam int unsigned MacroDepth = (Depth <= 32) ? 32 : (Depth <= 64) ? 64 : 128;
  localparam int unsigned MacroWidth = (Depth <= 32) ? 46 : 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PaddedWidth = Columns * MacroWidth;

  if (!UseMacro) begin : gen_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    // Write port
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // Read port, old word on a same-address write
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end else begin : gen_macro
    logic [   PaddedWidth-1:0] wdata_padded;
    logic [   PaddedWidth-1:0] rdata_padded;
    logic [MacroAddrWidth-1:0] waddr_macro;
    logic [MacroAddrWidth-1:0] raddr_macro;

    // Widen data and addresses to the macro
    always_comb begin
      wdata_padded = '0;
      wdata_padded[Width-1:0] = wdata_i;
      waddr_macro = '0;
      waddr_macro[AddrWidth-1:0] = waddr_i;
      raddr_macro = '0;
      raddr_macro[AddrWidth-1:0] = raddr_i;
    end

    for (genvar column = 0; column < Columns; column++) begin : gen_column
      localparam int unsigned Lsb = column * MacroWidth;

      if (MacroDepth == 32) begin : gen_rf32
        fakeregfile_32x46 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (re_i),
            .raddr_in (raddr_macro),
            .rdata_out(rdata_padded[Lsb+:MacroWidth]),
            .wen_in   (we_i),
            .waddr_in (waddr_macro),
            .wdata_in (wdata_padded[Lsb+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}})
        );
      end else if (MacroDepth == 64) begin : gen_rf64
        fakeregfile_64x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (re_i),
            .raddr_in (raddr_macro),
            .rdata_out(rdata_padded[Lsb+:MacroWidth]),
            .wen_in   (we_i),
            .waddr_in (waddr_macro),
            .wdata_in (wdata_padded[Lsb+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}})
        );
      end else begin : gen_rf128
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (re_i),
            .raddr_in (raddr_macro),
            .rdata_out(rdata_padded[Lsb+:MacroWidth]),
            .wen_in   (we_i),
            .waddr_in (waddr_macro),
            .wdata_in (wdata_padded[Lsb+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}})
        );
      end
    end

    assign rdata_o = rdata_padded[Width-1:0];
  end

  // Check the size against the macros on offer
  `VT_ASSERT_INIT(DepthSupported, !UseMacro || Depth <= 128)

  // Check addresses whenever a port is used, out of reset. The array itself has no reset.
  `VT_ASSERT(WriteAddrKnown, we_i |-> !$isunknown(waddr_i) && 32'(waddr_i) < Depth)
  `VT_ASSERT(ReadAddrKnown, re_i |-> !$isunknown(raddr_i) && 32'(raddr_i) < Depth)
  `VT_ASSERT(WriteDataKnown, we_i |-> !$isunknown(wdata_i))

endmodule
