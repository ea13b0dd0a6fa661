// Asynchronous queue reset test

module tb_vt_cdc_fifo_reset
  import vt_pkg::*;
;

  localparam int unsigned Width = CalSumWidth + 1;
  localparam int unsigned Depth = 4;
  localparam longint ReadPeriod = 2083;
  localparam longint ReadStart = 500;
  localparam longint WritePeriod = 8000;
  localparam longint WriteJitter = 160;
  localparam longint WriteStart = 1000;
  localparam longint Skew = 30;
  localparam longint SetupWindow = 40;
  localparam longint HoldWindow = 20;
  localparam int unsigned Rounds = 60;
  localparam int unsigned ShownErrors = 20;

  // Sample as the bench knows it: taken by the input register, written into the queue on the
  // next write edge, and whether a reset may have lost it
  typedef struct {
    logic [Width-1:0] word;
    bit               written;
    bit               lossy;
  } sample_t;

  typedef struct packed {
    logic             valid;
    logic             mark;
    logic [Width-1:0] word;
  } entry_t;

  logic             wr_clk;
  logic             cal_rst_n;
  logic             rst_n;
  logic             valid_in;
  cal_sum_t         sum_in;
  logic             parity_in;
  logic             port_rst_n;
  logic             port_valid;
  logic [Width-1:0] port_data;
  logic             rd_clk;
  logic             rd_valid;
  logic [Width-1:0] rd_data;
  logic             rd_mark;
  logic             line_rst_n;

  logic       [0:0] done = 1'b0;
  int               errors            [1];

  longint           last_write_rise;
  longint           next_write_rise;
  longint           last_read_rise;
  int unsigned      both_high;
  int unsigned      sequence_number;
  int unsigned      taken;
  int unsigned      read;
  int unsigned      kept;
  int unsigned      lost;
  int unsigned      window_hits;
  int unsigned      changes_between;
  int unsigned      unknown_reads;
  int unsigned      cal_resets;
  int unsigned      cal_resets_near;
  int unsigned      trigger_resets;
  int unsigned      empty_case_runs;
  bit               skew_on;
  int unsigned      valid_percent;
  sample_t          pending           [$];

  entry_t           entry;
  entry_t           entry_before;
  entry_t           entry_last;
  longint           entry_changed;
  entry_t           line_q;

  // Calorimeter side as in the sum unit: the input register and the queue
  vt_cal_port u_port (
      .clk_i   (wr_clk),
      .rst_ni  (port_rst_n),
      .sum_i   (sum_in),
      .parity_i(parity_in),
      .valid_i (valid_in),
      .valid_o (port_valid),
      .data_o  (port_data)
  );

  vt_cdc_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_queue (
      .wr_clk_i  (wr_clk),
      .wr_rst_ni (cal_rst_n),
      .wr_valid_i(port_valid),
      .wr_data_i (port_data),
      .wr_rst_no (port_rst_n),
      .rd_clk_i  (rd_clk),
      .rd_rst_ni (rst_n),
      .rd_valid_o(rd_valid),
      .rd_data_o (rd_data),
      .rd_mark_o (rd_mark)
  );

  // Reset of the consumer, as the trigger side's own synchronizer gives it
  vt_rst_sync u_line_rst_sync (
      .clk_i (rd_clk),
      .rst_ni(rst_n),
      .rst_no(line_rst_n)
  );

  tb_verdict #(
      .NumBenches(1),
      .Name      ("cdc fifo reset")
  ) u_verdict (
      .done_i  (done),
      .errors_i(errors)
  );

  task automatic fail(string text);
    errors[0]++;
    if (errors[0] <= ShownErrors) $display("ERROR cdc fifo reset: [%0t] %s", $time, text);
  endtask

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

  // Generate the write clock at 125 MHz with jitter, free against the read clock
  initial begin
    wr_clk          = 1'b0;
    next_write_rise = WriteStart;
    forever begin
      #(next_write_rise - $time);
      wr_clk = 1'b1;
      last_write_rise = next_write_rise;
      next_write_rise = last_write_rise + WritePeriod - WriteJitter / 2 +
          longint'($urandom_range(int'(WriteJitter)));
      #((next_write_rise - last_write_rise) / 2);
      wr_clk = 1'b0;
    end
  end

  function automatic longint next_read_rise();
    return ReadStart + (($time - ReadStart) / ReadPeriod + 1) * ReadPeriod;
  endfunction

  // Hold the write pointer's synchronizer out of reset for the skew after the read side's reset
  // The synchronizer flops keep shifting on a read edge within the skew, as they would while
  // their branch of the reset net has not yet fallen.
  logic [$clog2(Depth):0] skew_capture;
  logic [$clog2(Depth):0] skew_stable;

  always @(negedge u_queue.rd_rst_n) begin
    if (skew_on) begin
      skew_capture = u_queue.u_wr_gray_sync.capture_q;
      skew_stable  = u_queue.u_wr_gray_sync.stable_q;
      force u_queue.u_wr_gray_sync.capture_q = skew_capture;
      force u_queue.u_wr_gray_sync.stable_q = skew_stable;
      fork
        begin : shift
          forever begin
            @(posedge rd_clk);
            skew_stable  = skew_capture;
            skew_capture = u_queue.wr_gray_q;
            force u_queue.u_wr_gray_sync.capture_q = skew_capture;
            force u_queue.u_wr_gray_sync.stable_q = skew_stable;
          end
        end
        #(Skew);
      join_any
      disable fork;
      force u_queue.u_wr_gray_sync.capture_q = '0;
      force u_queue.u_wr_gray_sync.stable_q = '0;
      release u_queue.u_wr_gray_sync.capture_q;
      release u_queue.u_wr_gray_sync.stable_q;
    end
  end

  // Model the input register: a sample presented on the third edge with both resets high on
  // is taken, and is written into the queue on the next edge
  always @(posedge wr_clk) begin
    foreach (pending[index]) pending[index].written = 1'b1;
    if (cal_rst_n && rst_n) begin
      if (both_high >= 2 && valid_in) begin
        pending.push_back('{word: {parity_in, sum_in}, written: 1'b0, lossy: 1'b0});
        taken++;
      end
      both_high++;
    end
  end

  // Mark the samples that a reset may lose: those in the input register at cal_rst_ni, and
  // every sample in flight at rst_ni
  always @(negedge cal_rst_n) begin
    both_high = 0;
    foreach (pending[index]) begin
      if (!pending[index].written) pending[index].lossy = 1'b1;
    end
  end

  always @(negedge rst_n) begin
    both_high = 0;
    foreach (pending[index]) pending[index].lossy = 1'b1;
  end

  // Present a new numbered sample after each write edge
  initial begin
    valid_in  = 1'b0;
    sum_in    = '0;
    parity_in = 1'b0;
    forever begin
      @(negedge wr_clk);
      valid_in = $urandom_range(99) < valid_percent;
      if (valid_in) begin
        sum_in = cal_sum_t'(sequence_number);
        parity_in = 1'(sequence_number >> CalSumWidth);
        sequence_number++;
      end
    end
  end

  // Consumer input as the first stage of the delay line takes it
  always_comb begin
    entry = '0;
    if (rd_valid) entry = '{valid: 1'b1, mark: rd_mark, word: rd_data};
  end

  // Flag a change of the consumer's input that is not right after a read edge
  // The slot read is ungated, so it changes whenever an empty queue's next slot is written, but
  // the consumer sees it only with rd_valid_o.
  always @(entry) begin
    if ($time != entry_changed) entry_before = entry_last;
    entry_last    = entry;
    entry_changed = $time;
    if (rst_n && line_rst_n && $time != last_read_rise) begin
      changes_between++;
      fail($sformatf("consumer input changed %0d ps after a read edge, from %h to %h",
                     $time - last_read_rise, entry_before, entry));
    end
  end

  // Take the input on each read edge, as a random mix of old and new within the setup window
  function automatic entry_t mixed(entry_t old_value, entry_t new_value);
    entry_t choice;
    choice = entry_t'({$urandom, $urandom});
    return (old_value & ~choice) | (new_value & choice);
  endfunction

  always @(posedge rd_clk) last_read_rise = $time;

  always @(posedge rd_clk or negedge line_rst_n) begin
    if (!line_rst_n) begin
      line_q <= '0;
    end else if ($time != entry_changed && $time - entry_changed < SetupWindow) begin
      window_hits++;
      fail($sformatf("consumer input changed %0d ps before a read edge", $time - entry_changed));
      line_q <= mixed(entry_before, entry);
    end else begin
      line_q <= entry;
    end
  end

  // Match every sample taken by the consumer against those in flight, in order
  always @(posedge rd_clk) begin
    #1;
    if (line_rst_n && line_q.valid) check_read(line_q.word);
  end

  task automatic check_read(logic [Width-1:0] word);
    int found = -1;
    foreach (pending[index]) begin
      if (found < 0 && pending[index].word == word) found = index;
    end
    if (found < 0) begin
      unknown_reads++;
      fail($sformatf("consumer took %h, which is not in flight (read twice, mixed or never taken)",
                     word));
      return;
    end
    for (int index = 0; index < found; index++) begin
      if (!pending[0].lossy) fail($sformatf("sample %h passed over", pending[0].word));
      else lost++;
      void'(pending.pop_front());
    end
    if (pending[0].lossy) kept++;
    void'(pending.pop_front());
    read++;
  endtask

  task automatic report(string phase);
    $display("cdc_fifo_reset: %0d ticks, %-30s %0d taken, %0d read, %0d kept and %0d lost in resets, %0d errors",
             (last_read_rise - ReadStart) / ReadPeriod, phase, taken, read, kept, lost, errors[0]);
  endtask

  // Wait until a time, then change a reset there, nudged off any write edge so that the order
  // of a reset and an edge is never left to the simulator
  task automatic wait_until(longint when);
    #(when - $time);
    if ($time == next_write_rise || $time == last_write_rise) #1;
  endtask

  task automatic release_later();
    repeat ($urandom_range(1, 0)) @(posedge rd_clk);
    wait_until($time + longint'($urandom_range(int'(ReadPeriod - 2))) + 1);
  endtask

  // Assert cal_rst_ni alone at an offset from a read edge, hold it and release it
  task automatic cal_reset_at(longint before_edge, int unsigned hold);
    longint target;
    target = next_read_rise() + ReadPeriod - before_edge;
    wait_until(target);
    cal_rst_n = 1'b0;
    cal_resets++;
    if (before_edge >= -HoldWindow && before_edge <= SetupWindow) cal_resets_near++;
    repeat (hold) @(posedge rd_clk);
    release_later();
    cal_rst_n = 1'b1;
  endtask

  // Assert rst_ni alone at an offset from a read edge
  task automatic trigger_reset_at(longint before_edge, int unsigned hold);
    wait_until(next_read_rise() + ReadPeriod - before_edge);
    rst_n = 1'b0;
    trigger_resets++;
    repeat (hold) @(posedge rd_clk);
    release_later();
    rst_n = 1'b1;
  endtask

  // Set up the reported case: an empty queue with both pointers at 5, 79 ns after the last read
  task automatic empty_at_five();
    valid_percent = 0;
    repeat (4) @(posedge wr_clk);
    trigger_reset_at(ReadPeriod / 2, 3);
    repeat (4) @(posedge wr_clk);
    repeat (5) begin
      valid_percent = 100;
      @(negedge wr_clk);
      #1;
      valid_percent = 0;
      repeat (2) @(posedge wr_clk);
    end
    valid_percent = 0;
    repeat (3) @(posedge wr_clk);
    #(79000 - 3 * WritePeriod);
    if (u_queue.rd_gray_q !== 3'b111 || rd_valid !== 1'b0) begin
      fail($sformatf("case not reached: read pointer %b, valid %b", u_queue.rd_gray_q, rd_valid));
    end
    cal_reset_at(15, 4);
    empty_case_runs++;
    report("cal_rst_ni 15 ps before an edge, empty at 5");
  endtask

  initial begin
    errors[0] = 0;
    both_high = 0;
    sequence_number = 1;
    taken = 0;
    read = 0;
    kept = 0;
    lost = 0;
    window_hits = 0;
    changes_between = 0;
    unknown_reads = 0;
    cal_resets = 0;
    cal_resets_near = 0;
    trigger_resets = 0;
    empty_case_runs = 0;
    entry_changed = 0;
    last_read_rise = -1;
    valid_percent = 0;
    skew_on = !$test$plusargs("NO_SKEW");
    $display("cdc_fifo_reset: read period %0d, write period %0d, reset skew %0d, setup %0d, hold %0d",
             ReadPeriod, WritePeriod, skew_on ? Skew : 0, SetupWindow, HoldWindow);

    // Raise both resets first, so that their fall is an edge
    cal_rst_n = 1'b1;
    rst_n = 1'b1;
    #1;
    cal_rst_n = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge wr_clk);
    #(WritePeriod / 2);
    cal_rst_n = 1'b1;
    rst_n = 1'b1;
    valid_percent = 70;
    repeat (20) @(posedge wr_clk);
    report("first release");

    // Reported case first, then cal_rst_ni at offsets spread over the read cycle
    empty_at_five();
    valid_percent = 70;
    for (int unsigned round = 0; round < Rounds; round++) begin
      longint offset;
      case (round % 6)
        0: offset = 15;
        1: offset = 1;
        2: offset = -5;
        3: offset = longint'($urandom_range(int'(SetupWindow)));
        default: offset = longint'($urandom_range(int'(ReadPeriod - 1)));
      endcase
      repeat ($urandom_range(8, 2)) @(posedge wr_clk);
      #($urandom_range(int'(WritePeriod - 1)));
      cal_reset_at(offset, $urandom_range(40, 1));
      repeat ($urandom_range(8, 4)) @(posedge wr_clk);
      if (round % 10 == 9) begin
        trigger_reset_at(longint'($urandom_range(int'(ReadPeriod - 1))), $urandom_range(20, 2));
        repeat (6) @(posedge wr_clk);
      end
    end
    report("cal_rst_ni rounds");
    empty_at_five();

    // Drain
    valid_percent = 0;
    repeat (6) @(posedge wr_clk);
    repeat (8) @(posedge rd_clk);
    report("drained");

    foreach (pending[index]) begin
      if (pending[index].lossy) lost++;
      else fail($sformatf("sample %h never read", pending[index].word));
    end
    if (empty_case_runs != 2) fail("the reported case did not run twice");
    if (cal_resets_near < Rounds / 3) begin
      fail($sformatf("only %0d cal_rst_ni falls near a read edge", cal_resets_near));
    end
    $display(
        "cdc_fifo_reset: %0d cal_rst_ni (%0d near a read edge), %0d rst_ni, %0d window hits, %0d changes between edges, %0d reads not in flight",
        cal_resets, cal_resets_near, trigger_resets, window_hits, changes_between, unknown_reads);
    done[0] = 1'b1;
  end

endmodule
