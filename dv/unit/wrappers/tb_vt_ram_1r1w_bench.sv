// One-read one-write RAM bench for one size

module tb_vt_ram_1r1w_bench #(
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
  logic                        we;
  logic        [AddrWidth-1:0] waddr;
  logic        [    Width-1:0] wdata;
  logic                        re;
  logic        [AddrWidth-1:0] raddr;
  logic        [    Width-1:0] rdata;

  logic        [    Width-1:0] model          [Depth];
  logic                        written        [Depth];
  logic        [    Width-1:0] expected;
  logic                        expected_valid;
  int unsigned                 cycle;
  int unsigned                 reads;
  int unsigned                 collisions;
  int                          errors;

  vt_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (1'b1),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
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
      $fatal(1, "1r1w %0dx%0d: watchdog expired", Depth, Width);
    end
  end

  // Take the read from the model before the write lands
  always @(posedge clk) begin
    if (re) begin
      expected = model[raddr];
      expected_valid = 1'b1;
      reads++;
      if (we && waddr == raddr) collisions++;
    end
    if (we) begin
      model[waddr]   = wdata;
      written[waddr] = 1'b1;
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
    collisions = 0;
    expected_valid = 1'b0;
    foreach (written[index]) written[index] = 1'b0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;

    for (int unsigned step = 0; step < NumCycles; step++) begin
      @(negedge clk);

      // Check the word read on the last edge, held while no read follows
      if (expected_valid && rdata !== expected) begin
        errors++;
        if (errors < 10)
          $error("1r1w %0dx%0d: read %h, expected %h", Depth, Width, rdata, expected);
      end

      // Draw the next access, reading only written words
      we = $urandom_range(99) < 60;
      waddr = AddrWidth'($urandom_range(Depth - 1));
      wdata = random_word();
      raddr = ($urandom_range(99) < 25) ? waddr : AddrWidth'($urandom_range(Depth - 1));
      re = written[raddr] && ($urandom_range(99) < 70);
      if ((step + 1) % 5000 == 0) begin
        $display("1r1w %0dx%0d: %0d cycles, %0d reads, %0d same-address, %0d errors", Depth, Width,
                 step + 1, reads, collisions, errors);
      end
    end

    if (collisions == 0) begin
      errors++;
      $error("1r1w %0dx%0d: no same-address read and write", Depth, Width);
    end
    done_o = 1'b1;
  end

endmodule
