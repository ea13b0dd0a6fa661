// Synchronizer and reset synchronizer test

module tb_vt_sync;

  localparam int unsigned Width = 4;
  localparam logic [Width-1:0] ResetValue = 4'b1010;
  localparam int unsigned NumCycles = 5000;

  logic                    clk;
  logic                    rst_n;
  logic        [Width-1:0] d;
  logic        [Width-1:0] q;
  logic        [Width-1:0] line_q;
  logic                    rst_sync_n;

  logic        [Width-1:0] history     [3];
  logic        [Width-1:0] levels      [2];
  int unsigned             since_reset;
  int                      errors;

  vt_sync #(
      .Width     (Width),
      .ResetValue(ResetValue)
  ) u_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   (d),
      .q_o   (q)
  );

  vt_sync #(
      .Width       (Width),
      .ResetValue  (ResetValue),
      .ResetCapture(1'b0)
  ) u_line_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   (d),
      .q_o   (line_q)
  );

  vt_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Record the level present at each edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= 0;
    end else begin
      history[2]  <= history[1];
      history[1]  <= history[0];
      history[0]  <= d;
      since_reset <= since_reset + 1;
    end
  end

  // Record the level at every edge, in reset too
  always @(posedge clk) begin
    levels[1] <= levels[0];
    levels[0] <= d;
  end

  // Check every output between edges
  // The line synchronizer captures in reset too, so its first output after a release
  // is the level of the last edge in reset.
  task automatic check();
    logic [Width-1:0] expected;
    logic [Width-1:0] expected_line;
    logic expected_rst_n;
    expected = (rst_n && since_reset >= 2) ? history[1] : ResetValue;
    expected_line = (rst_n && since_reset >= 1) ? levels[1] : ResetValue;
    expected_rst_n = rst_n && since_reset >= 2;
    if (q !== expected) begin
      errors++;
      if (errors < 10)
        $error("sync: q %b, expected %b (%0d edges out of reset)", q, expected, since_reset);
    end
    if (line_q !== expected_line) begin
      errors++;
      if (errors < 10)
        $error(
            "line sync: q %b, expected %b (%0d edges out of reset)",
            line_q,
            expected_line,
            since_reset
        );
    end
    if (rst_sync_n !== expected_rst_n) begin
      errors++;
      if (errors < 10)
        $error(
            "reset sync: %b, expected %b (%0d edges out of reset)",
            rst_sync_n,
            expected_rst_n,
            since_reset
        );
    end
  endtask

  initial begin
    errors = 0;
    d = '0;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    check();
    rst_n = 1'b1;

    for (int unsigned step = 0; step < NumCycles; step++) begin
      @(negedge clk);
      check();
      d = Width'($urandom);

      // Pulse the reset between edges now and then
      if ($urandom_range(999) < 5) begin
        #2 rst_n = 1'b0;
        #1 check();
        @(negedge clk);
        check();
        rst_n = 1'b1;
      end
      if ((step + 1) % 1000 == 0) $display("sync: %0d cycles, %0d errors", step + 1, errors);
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "sync test failed");
    end
    $finish;
  end

endmodule
