// FIFO bench for one depth

module tb_vt_fifo_bench #(
    parameter int unsigned Depth = 4
) (
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned Width = 16;
  localparam int unsigned LevelWidth = $clog2(Depth + 1);
  localparam int unsigned WatchdogCycles = 200_000;

  logic                         clk;
  logic                         rst_n;
  logic                         push;
  logic        [     Width-1:0] wdata;
  logic                         pop;
  logic        [     Width-1:0] rdata;
  logic                         full;
  logic                         empty;
  logic        [LevelWidth-1:0] level;

  logic        [     Width-1:0] model        [$];
  int unsigned                  push_percent;
  int unsigned                  pop_percent;
  int unsigned                  cycle;
  int unsigned                  pushes;
  int unsigned                  pops;
  int unsigned                  full_cycles;
  int                           errors;

  vt_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .push_i (push),
      .wdata_i(wdata),
      .pop_i  (pop),
      .rdata_o(rdata),
      .full_o (full),
      .empty_o(empty),
      .level_o(level)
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
      $fatal(1, "depth %0d: watchdog expired after %0d cycles", Depth, cycle);
    end
  end

  // Compare with the model, then update it
  always @(posedge clk) begin
    if (rst_n) begin
      if (int'(level) != model.size()) begin
        errors++;
        $error("depth %0d: level %0d, model %0d", Depth, level, model.size());
      end
      if (full != (model.size() == Depth)) begin
        errors++;
        $error("depth %0d: full %0b with %0d held", Depth, full, model.size());
      end
      if (empty != (model.size() == 0)) begin
        errors++;
        $error("depth %0d: empty %0b with %0d held", Depth, empty, model.size());
      end
      if (model.size() != 0 && rdata != model[0]) begin
        errors++;
        $error("depth %0d: head %h, model %h", Depth, rdata, model[0]);
      end
      if (pop) begin
        void'(model.pop_front());
        pops++;
      end
      if (push) begin
        model.push_back(wdata);
        pushes++;
      end
      if (full) begin
        full_cycles++;
      end
    end
  end

  // Drive a legal push and pop after each edge
  task automatic drive(int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      push  = !full && ($urandom_range(99) < push_percent);
      pop   = !empty && ($urandom_range(99) < pop_percent);
      wdata = Width'($urandom);
    end
    @(negedge clk);
    push = 1'b0;
    pop  = 1'b0;
  endtask

  task automatic phase(string name, int unsigned push_chance, int unsigned pop_chance,
                       int unsigned cycles);
    push_percent = push_chance;
    pop_percent  = pop_chance;
    drive(cycles);
    $display("depth %0d: %-22s level %0d, %0d pushes, %0d pops, %0d errors", Depth, name,
             model.size(), pushes, pops, errors);
  endtask

  initial begin
    done_o = 1'b0;
    errors = 0;
    cycle = 0;
    pushes = 0;
    pops = 0;
    full_cycles = 0;
    push = 1'b0;
    pop = 1'b0;
    wdata = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Fill, hold back-pressure, drain
    phase("fill", 100, 0, Depth + 2);
    if (!full) begin
      errors++;
      $error("depth %0d: not full after filling", Depth);
    end
    phase("stalled consumer", 100, 0, 20);
    phase("drain", 0, 100, Depth + 2);
    if (!empty) begin
      errors++;
      $error("depth %0d: not empty after draining", Depth);
    end

    // Run random traffic at several loads
    phase("balanced", 50, 50, 4000);
    phase("slow consumer", 90, 20, 4000);
    phase("slow producer", 20, 90, 4000);
    phase("saturated", 100, 100, 4000);
    phase("bursty consumer", 70, 5, 2000);
    phase("drain", 0, 100, Depth + 2);

    // Reset under traffic
    push_percent = 80;
    pop_percent  = 30;
    fork
      drive(200);
      begin
        repeat (97) @(posedge clk);
        #2;
        rst_n = 1'b0;
        model.delete();
        #1;
        if (!empty || full || level != 0) begin
          errors++;
          $error("depth %0d: reset did not empty the FIFO", Depth);
        end
        @(negedge clk);
        rst_n = 1'b1;
      end
    join
    phase("after reset", 60, 60, 4000);

    if (full_cycles == 0) begin
      errors++;
      $error("depth %0d: never full", Depth);
    end
    $display("depth %0d: done, %0d pushes, %0d pops, %0d cycles full", Depth, pushes, pops,
             full_cycles);
    done_o = 1'b1;
  end

endmodule
