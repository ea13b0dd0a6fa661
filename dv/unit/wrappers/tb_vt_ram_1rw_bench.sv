// Single-port RAM bench for one size

module tb_vt_ram_1rw_bench #(
    parameter int unsigned Width = 16,
    parameter int unsigned Depth = 32
) (
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned NumCycles = 20_000;
  localparam int unsigned WatchdogCycles = 100_000;

  logic                        clk;
  logic                        en;
  logic                        we;
  logic        [AddrWidth-1:0] addr;
  logic        [    Width-1:0] wdata;
  logic        [    Width-1:0] rdata;

  logic        [    Width-1:0] model          [Depth];
  logic                        written        [Depth];
  logic        [    Width-1:0] expected;
  logic                        expected_valid;
  int unsigned                 cycle;
  int unsigned                 reads;
  int unsigned                 writes;
  int                          errors;

  vt_ram_1rw #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (1'b1),
      .en_i   (en),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  assign errors_o = errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "1rw %0dx%0d: watchdog expired", Depth, Width);
    end
  end

  // An enabled tick returns the old word, known only once written
  always @(posedge clk) begin
    if (en) begin
      expected = model[addr];
      expected_valid = written[addr];
      if (we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
        writes++;
      end else begin
        reads++;
      end
    end
  end

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int unsigned chunk = 0; chunk < Width; chunk += 32) begin
      word = (word << 32) | Width'($urandom);
    end
    return word;
  endfunction

  initial begin
    done_o = 1'b0;
    errors = 0;
    cycle = 0;
    reads = 0;
    writes = 0;
    expected_valid = 1'b0;
    foreach (written[index]) written[index] = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;

    for (int unsigned step = 0; step < NumCycles; step++) begin
      @(negedge clk);

      // Check the word read on the last edge, held while the port idles
      if (expected_valid && rdata !== expected) begin
        errors++;
        if (errors < 10) $error("1rw %0dx%0d: read %h, expected %h", Depth, Width, rdata, expected);
      end

      // Draw the next access, reading only written words
      addr = AddrWidth'($urandom_range(Depth - 1));
      wdata = random_word();
      we = !written[addr] || ($urandom_range(99) < 40);
      en = $urandom_range(99) < 75;
      if ((step + 1) % 5000 == 0) begin
        $display("1rw %0dx%0d: %0d cycles, %0d reads, %0d writes, %0d errors", Depth, Width,
                 step + 1, reads, writes, errors);
      end
    end
    done_o = 1'b1;
  end

endmodule
