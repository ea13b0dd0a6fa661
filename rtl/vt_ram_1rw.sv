// Single-port RAM

`include "vt_assert.svh"

module vt_ram_1rw #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 32,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 en_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  localparam int unsigned FlopBitsMax = 4096;
  localparam bit UseMacro = Width * Depth > FlopBitsMax;

  // Pick the RAM macro by depth
  localparam int unsigned MacroDepth = (Depth <= 128) ? 128 : (Depth <= 256) ? 256 : 2048;
  localparam int unsigned MacroWidth = (Depth <= 128) ? 64 : (Depth <= 256) ? 32 : 39;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PaddedWidth = Columns * MacroWidth;

  if (!UseMacro) begin : gen_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    // Read the old word, then write
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        rdata_q <= mem_q[addr_i];
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end
      end
    end

    assign rdata_o = rdata_q;
  end else begin : gen_macro
    logic [   PaddedWidth-1:0] wdata_padded;
    logic [   PaddedWidth-1:0] rdata_padded;
    logic [MacroAddrWidth-1:0] addr_macro;

    // Widen data and address to the macro
    always_comb begin
      wdata_padded = '0;
      wdata_padded[Width-1:0] = wdata_i;
      addr_macro = '0;
      addr_macro[AddrWidth-1:0] = addr_i;
    end

    for (genvar column = 0; column < Columns; column++) begin : gen_column
      localparam int unsigned Lsb = column * MacroWidth;

      if (MacroDepth == 128) begin : gen_ram128
        fakeram7_128x64 u_macro (
            .clk    (clk_i),
            .ce_in  (en_i),
            .we_in  (we_i),
            .addr_in(addr_macro),
            .wd_in  (wdata_padded[Lsb+:MacroWidth]),
            .rd_out (rdata_padded[Lsb+:MacroWidth])
        );
      end else if (MacroDepth == 256) begin : gen_ram256
        fakeram7_256x32 u_macro (
            .clk    (clk_i),
            .ce_in  (en_i),
            .we_in  (we_i),
            .addr_in(addr_macro),
            .wd_in  (wdata_padded[Lsb+:MacroWidth]),
            .rd_out (rdata_padded[Lsb+:MacroWidth])
        );
      end else begin : gen_ram2048
        fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (en_i),
            .we_in  (we_i),
            .addr_in(addr_macro),
            .wd_in  (wdata_padded[Lsb+:MacroWidth]),
            .rd_out (rdata_padded[Lsb+:MacroWidth])
        );
      end
    end

    assign rdata_o = rdata_padded[Width-1:0];
  end

  // Check the size against the macros on offer
  `VT_ASSERT_INIT(DepthSupported, !UseMacro || Depth <= 2048)

  // Check the access whenever the port is enabled
  `VT_ASSERT(AccessKnown, en_i |-> !$isunknown({we_i, addr_i}) && 32'(addr_i) < Depth)
  `VT_ASSERT(WriteDataKnown, en_i && we_i |-> !$isunknown(wdata_i))

endmodule
