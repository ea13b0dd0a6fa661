// Asynchronous queue test

module tb_vt_cdc_fifo;

  localparam int unsigned Width = 17;
  localparam int unsigned Depth = 4;
  localparam longint ReadPeriod = 2083;
  localparam longint ReadStart = 500;
  localparam longint WriteStart = 1000;
  localparam longint EdgeGuard = 100;
  localparam longint LegalPeriod = 3 * ReadPeriod;
  localparam int unsigned TrafficEdges = 400;
  localparam int unsigned ResetRounds = 6;
  localparam int unsigned ShownErrors = 20;

  typedef struct {
    logic [Width-1:0] data;
    longint           capture;
    int unsigned      number;
  } word_t;

  logic                    wr_clk;
  logic                    wr_rst_n;
  logic                    wr_valid;
  logic        [Width-1:0] wr_data;
  logic                    wr_rst_released;
  logic                    rd_clk;
  logic                    rd_rst_n;
  logic                    rd_valid;
  logic        [Width-1:0] rd_data;
  logic                    rd_mark;

  logic        [      0:0] done = 1'b0;
  int                      errors          [1];

  longint                  write_period;
  longint                  fastest_drift;
  longint                  slowest_drift;
  longint                  jitter;
  longint                  drift_step;
  bit                      fast;
  string                   mode;

  longint                  last_rise;
  longint                  next_rise;
  longint                  shortest_period;
  longint                  ticks;
  int unsigned             both_high;
  int unsigned             offered;
  int unsigned             read;
  int unsigned             skipped;
  int unsigned             marks;
  int unsigned             flushed;
  int unsigned             release_checks;
  bit                      force_valid;
  int unsigned             valid_percent;
  word_t                   expected        [$];

  vt_cdc_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .wr_clk_i  (wr_clk),
      .wr_rst_ni (wr_rst_n),
      .wr_valid_i(wr_valid),
      .wr_data_i (wr_data),
      .wr_rst_no (wr_rst_released),
      .rd_clk_i  (rd_clk),
      .rd_rst_ni (rd_rst_n),
      .rd_valid_o(rd_valid),
      .rd_data_o (rd_data),
      .rd_mark_o (rd_mark)
  );

  tb_verdict #(
      .NumBenches(1),
      .Name      ("cdc fifo")
  ) u_verdict (
      .done_i  (done),
      .errors_i(errors)
  );

  task automatic fail(string text);
    errors[0]++;
    if (errors[0] <= ShownErrors) $error("cdc fifo: %s", text);
  endtask

  // Distance from a time to the nearest read-clock rise
  function automatic longint read_distance(longint when);
    longint phase;
    if (when < ReadStart) return ReadStart - when;
    phase = (when - ReadStart) % ReadPeriod;
    return (phase < ReadPeriod - phase) ? phase : ReadPeriod - phase;
  endfunction

  // Pick the next write period
  function automatic longint pick_period();
    if (drift_step != 0) begin
      if (write_period + drift_step > slowest_drift || write_period + drift_step < fastest_drift) begin
        drift_step = -drift_step;
      end
      write_period += drift_step;
    end
    return write_period - jitter / 2 + longint'($urandom_range(int'(jitter)));
  endfunction

  // Generate the read clock at 480 MHz
  initial begin
    rd_clk = 1'b0;
    #(ReadStart);
    forever begin
      rd_clk = 1'b1;
      #(ReadPeriod / 2);
      rd_clk = 1'b0;
      #(ReadPeriod - ReadPeriod / 2);
    end
  end

  // Generate the write clock with its rises kept clear of the read clock's
  initial begin
    wr_clk    = 1'b0;
    next_rise = WriteStart;
    forever begin
      #(next_rise - $time);
      wr_clk    = 1'b1;
      last_rise = next_rise;
      next_rise = last_rise + pick_period();
      if (read_distance(next_rise) < EdgeGuard) next_rise += 2 * EdgeGuard;
      #((next_rise - last_rise) / 2);
      wr_clk = 1'b0;
    end
  end

  // Wait for a moment clear of both clocks' rises
  function automatic bit near_rise(longint when);
    return read_distance(when) < EdgeGuard || when - last_rise < EdgeGuard ||
        next_rise - when < EdgeGuard;
  endfunction

  task automatic wait_clear();
    while (near_rise($time)) #(EdgeGuard / 2);
  endtask

  // Lose every held word when the read reset is asserted, and none at a write reset alone
  // The first reset comes before any clock edge, and a flop whose random start value is already
  // its reset value sees no reset edge then, so the check waits for the later resets.
  always @(negedge wr_rst_n or negedge rd_rst_n) begin
    both_high = 0;
    if (!rd_rst_n) begin
      flushed += expected.size();
      expected.delete();
    end
    #1;
    if (ticks != 0 && wr_rst_released !== 1'b0) fail("write side not in reset at once");
    if (ticks != 0 && !rd_rst_n && rd_valid !== 1'b0) fail("word shown in reset");
  end

  // Model the write side at each write edge
  always @(posedge wr_clk) begin
    if (wr_rst_n && rd_rst_n) begin
      if (wr_rst_released !== (both_high >= 2)) begin
        fail($sformatf(
             "write side released %b after %0d edges with both resets high",
             wr_rst_released,
             both_high
             ));
      end
      if (both_high == 2 && wr_valid) release_checks++;
      if (both_high >= 2 && wr_valid) begin
        expected.push_back('{data: wr_data, capture: ticks + 1, number: offered});
        offered++;
      end
      both_high++;
    end
  end

  // Expect each word on the tick after its capture tick, and nothing on other ticks
  task automatic check_legal();
    word_t head;
    if (expected.size() != 0 && expected[0].capture + 1 == ticks) begin
      head = expected.pop_front();
      if (rd_valid !== 1'b1) begin
        fail($sformatf(
             "tick %0d: word %0d captured on tick %0d not shown", ticks, head.number, head.capture
             ));
      end else if (rd_data !== head.data || rd_mark !== 1'b0) begin
        fail($sformatf(
             "tick %0d: word %0d read %h mark %b, expected %h mark 0",
             ticks,
             head.number,
             rd_data,
             rd_mark,
             head.data
             ));
      end
      read++;
    end else if (rd_valid !== 1'b0) begin
      fail($sformatf("tick %0d: word %h shown with none due", ticks, rd_data));
    end
    if (expected.size() != 0 && expected[0].capture + 1 < ticks) begin
      fail($sformatf("tick %0d: word %0d missed", ticks, expected[0].number));
      void'(expected.pop_front());
    end
  endtask

  // Find the word read among those offered, and expect the mark when some were passed over
  task automatic check_fast();
    int unsigned passed;
    if (rd_valid) begin
      passed = 0;
      while (expected.size() != 0 && expected[0].data != rd_data) begin
        void'(expected.pop_front());
        passed++;
      end
      if (expected.size() == 0) begin
        fail($sformatf("tick %0d: word %h was never written", ticks, rd_data));
      end else begin
        void'(expected.pop_front());
        if (rd_mark !== (passed != 0)) begin
          fail($sformatf("tick %0d: mark %b after %0d dropped words", ticks, rd_mark, passed));
        end
      end
      skipped += passed;
      marks += rd_mark;
      read++;
    end
  endtask

  // Check every read against the model, in fast runs by data and mark only
  // The queue's state before the first read edge is its random start value.
  always @(posedge rd_clk) begin
    if (ticks != 0) begin
      if (fast) check_fast();
      else check_legal();
    end
    ticks++;
  end

  // Check that every period of a legal run is legal
  always @(posedge wr_clk) begin
    if (last_rise != 0 && next_rise - last_rise < shortest_period) begin
      shortest_period = next_rise - last_rise;
    end
  end

  // Drive random words after each write edge
  task automatic drive(int unsigned edges);
    repeat (edges) begin
      @(negedge wr_clk);
      wr_valid = force_valid || ($urandom_range(99) < valid_percent);
      wr_data  = fast ? Width'(offered) : Width'($urandom);
    end
  endtask

  task automatic report(string phase);
    $display("cdc_fifo: %0d ticks, %-26s %0d offered, %0d read, %0d lost in resets, %0d errors",
             ticks, phase, offered, read, flushed, errors[0]);
  endtask

  // Assert one reset alone in mid-traffic, then write on the edges around its release
  task automatic reset_alone(bit write_side);
    int unsigned hold;
    drive($urandom_range(3));
    @(posedge wr_clk);
    #($urandom_range(int'(4 * ReadPeriod)));
    wait_clear();
    if (write_side) wr_rst_n = 1'b0;
    else rd_rst_n = 1'b0;
    hold = $urandom_range(1, 40);
    repeat (hold) @(posedge rd_clk);
    #(ReadPeriod / 2);
    wait_clear();
    force_valid = 1'b1;
    if (write_side) wr_rst_n = 1'b1;
    else rd_rst_n = 1'b1;
    drive(5);
    force_valid = 1'b0;
    drive(TrafficEdges / 4);
    if (write_side) report("write reset alone");
    else report("read reset alone");
  endtask

  initial begin
    done[0] = 1'b0;
    errors[0] = 0;
    ticks = 0;
    both_high = 0;
    offered = 0;
    read = 0;
    skipped = 0;
    marks = 0;
    flushed = 0;
    release_checks = 0;
    last_rise = 0;
    shortest_period = 64'h7fff_ffff_ffff_ffff;
    force_valid = 1'b0;
    valid_percent = 70;
    wr_valid = 1'b0;
    wr_data = '0;

    // Read the clocking
    write_period = 8000;
    slowest_drift = 0;
    fast = $test$plusargs("FAST");
    void'($value$plusargs("WR_PERIOD=%d", write_period));
    void'($value$plusargs("DRIFT_TO=%d", slowest_drift));
    fastest_drift = write_period;
    jitter = write_period / 50;
    drift_step = (slowest_drift > write_period) ? (slowest_drift - write_period) / 400 + 1 : 0;
    mode = "legal";
    if (fast) mode = "fast";
    mode = $sformatf(
        "%s, write period %0d to %0d against %0d",
        mode,
        write_period,
        drift_step != 0 ? slowest_drift : write_period,
        ReadPeriod
    );
    $display("cdc_fifo: %s", mode);

    // Raise both resets first, so that their fall is an edge
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;
    #1;
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    repeat (3) @(posedge wr_clk);
    #1;
    wait_clear();
    force_valid = 1'b1;
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;
    drive(5);
    force_valid = 1'b0;
    report("first release");

    if (fast) begin
      // Write on every edge, then at random
      valid_percent = 100;
      drive(TrafficEdges);
      report("every edge");
      valid_percent = 60;
      drive(TrafficEdges);
      report("random");

      // Space the last words, so that the first of them carries the mark of a trailing drop
      valid_percent = 0;
      repeat (20) begin
        force_valid = 1'b1;
        drive(1);
        force_valid = 1'b0;
        drive(4);
      end
      report("spaced");
    end else begin
      // Run random traffic, then each reset alone in turn
      drive(TrafficEdges);
      report("random");
      for (int unsigned round = 0; round < ResetRounds; round++) begin
        reset_alone(round % 2 == 0);
      end
      valid_percent = 100;
      drive(TrafficEdges);
      report("every edge");
    end

    // Drain
    wr_valid = 1'b0;
    repeat (4) @(posedge wr_clk);
    repeat (8) @(posedge rd_clk);
    report("drained");

    if (fast) begin
      if (expected.size() != 0) fail($sformatf("%0d words left unread", expected.size()));
      if (skipped == 0 || marks == 0) begin
        fail($sformatf("no drop shown (%0d dropped, %0d marks)", skipped, marks));
      end
      $display("cdc_fifo: %0d words dropped, %0d marked words read", skipped, marks);
    end else begin
      if (expected.size() != 0) fail($sformatf("%0d words left unread", expected.size()));
      if (shortest_period < LegalPeriod) begin
        fail($sformatf("bench made a write period of %0d", shortest_period));
      end
      if (release_checks < ResetRounds + 1) begin
        fail($sformatf("only %0d releases had a write on their first edge", release_checks));
      end
      $display("cdc_fifo: shortest write period %0d, %0d releases with a write on their first edge",
               shortest_period, release_checks);
    end
    done[0] = 1'b1;
  end

endmodule
