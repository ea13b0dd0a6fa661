// Three-copy cell test

module tb_vt_tmr_cell;
  import vt_pkg::*;

  localparam int unsigned Width = 8;
  localparam logic [Width-1:0] ResetValue = 8'hA5;
  localparam int unsigned NumTicks = 40_000;
  localparam int unsigned ResetTick = 17_000;

  typedef logic [NumCopies-1:0][Width-1:0] copies_t;

  typedef enum int {
    KindIdle,
    KindFull,
    KindOneCopy,
    KindTwoCopies,
    KindLoad,
    KindLoadWrite
  } kind_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  copy_mask_t write;
  logic [Width-1:0] wdata;
  logic load;
  copies_t source;
  copies_t copies;
  logic [Width-1:0] value;
  logic disagree;

  int errors = 0;
  longint tick = 0;
  int kind_count[KindIdle:KindLoadWrite];
  int upsets = 0;

  always #5 clk = ~clk;

  vt_tmr_cell #(
      .Width     (Width),
      .ResetValue(ResetValue)
  ) u_cell (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .write_i   (write),
      .wdata_i   (wdata),
      .load_i    (load),
      .source_i  (source),
      .copies_o  (copies),
      .value_o   (value),
      .disagree_o(disagree)
  );

  // Bench model: each copy and the value readers expect
  copies_t model_copies;
  logic [Width-1:0] model_value;

  function automatic logic [Width-1:0] vote(copies_t ballot);
    return (ballot[0] & ballot[1]) | (ballot[1] & ballot[2]) | (ballot[0] & ballot[2]);
  endfunction

  // Step the model over one edge
  task automatic model_edge();
    copies_t next;
    for (int copy = 0; copy < NumCopies; copy++) begin
      if (load) next[copy] = vote(source);
      else if (write[copy]) next[copy] = wdata;
      else next[copy] = vote(model_copies);
    end
    model_copies = next;
    if (load) model_value = vote(source);
    else if ($countones(write) >= 2) model_value = wdata;
  endtask

  task automatic check_outputs(string when);
    logic differ;
    differ = model_copies[0] != model_copies[1] || model_copies[1] != model_copies[2];
    if (copies !== model_copies || value !== model_value || disagree !== differ) begin
      errors++;
      if (errors <= 10) begin
        $error("tick %0d %s: copies %h value %h disagree %b, expected %h %h %b", tick, when,
               copies, value, disagree, model_copies, model_value, differ);
      end
    end
  endtask

  // Upset one copy just after an edge, and release it before the next
  // A released variable keeps the forced value until its next assignment, so the copy holds
  // the upset value exactly up to the next edge, where it reloads the vote.
  task automatic upset(int copy, logic [Width-1:0] upset_value);
    case (copy)
      0: force u_cell.gen_copy[0].u_copy.value_q = upset_value;
      1: force u_cell.gen_copy[1].u_copy.value_q = upset_value;
      default: force u_cell.gen_copy[2].u_copy.value_q = upset_value;
    endcase
    model_copies[copy] = upset_value;
    upsets++;
    #1;
    check_outputs("under the upset");
    @(negedge clk);
    case (copy)
      0: release u_cell.gen_copy[0].u_copy.value_q;
      1: release u_cell.gen_copy[1].u_copy.value_q;
      default: release u_cell.gen_copy[2].u_copy.value_q;
    endcase
  endtask

  // Source copies with at most one copy off the value
  function automatic copies_t random_source();
    copies_t ballot;
    logic [Width-1:0] base;
    base = Width'($urandom);
    for (int copy = 0; copy < NumCopies; copy++) ballot[copy] = base;
    if ($urandom_range(1) == 1) ballot[$urandom_range(NumCopies - 1)] = Width'($urandom);
    return ballot;
  endfunction

  function automatic copy_mask_t one_hot_copy();
    return copy_mask_t'(1 << $urandom_range(NumCopies - 1));
  endfunction

  // Drive one tick of stimulus after the falling edge
  task automatic drive(output kind_e kind);
    int pick;
    pick = $urandom_range(99);
    kind = pick < 30 ? KindIdle : pick < 45 ? KindFull : pick < 65 ? KindOneCopy :
        pick < 75 ? KindTwoCopies : pick < 90 ? KindLoad : KindLoadWrite;
    write  = '0;
    load   = 1'b0;
    wdata  = Width'($urandom);
    source = random_source();
    unique case (kind)
      KindIdle: ;
      KindFull: write = AllCopies;
      KindOneCopy: write = one_hot_copy();
      KindTwoCopies: write = AllCopies & ~one_hot_copy();
      KindLoad: load = 1'b1;
      default: begin
        load  = 1'b1;
        write = copy_mask_t'($urandom_range(1, 7));
      end
    endcase
    kind_count[kind]++;
  endtask

  task automatic reset_cell();
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    model_copies = {NumCopies{ResetValue}};
    model_value  = ResetValue;
    check_outputs("in reset");
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    kind_e kind;
    bit partial;
    write  = '0;
    wdata  = '0;
    load   = 1'b0;
    source = '0;
    foreach (kind_count[k]) kind_count[k] = 0;
    reset_cell();

    for (int step = 0; step < NumTicks; step++) begin
      drive(kind);
      partial = !load && write != '0 && write != AllCopies;
      @(posedge clk);
      tick++;
      model_edge();
      #1;
      check_outputs(kind.name());

      // Upset a copy behind a tick that left the copies alike, one fault at a time
      if (!partial && $urandom_range(99) < 20) begin
        int copy;
        logic [Width-1:0] upset_value;
        copy = $urandom_range(NumCopies - 1);
        do upset_value = Width'($urandom); while (upset_value == model_copies[copy]);
        upset(copy, upset_value);
      end else begin
        @(negedge clk);
      end
      if (step + 1 == ResetTick) reset_cell();
      if ((step + 1) % 10_000 == 0) begin
        $display("tmr cell: %0d ticks, %0d upsets, %0d errors", step + 1, upsets, errors);
      end
    end

    $display("tmr cell: %0d idle, %0d full, %0d one-copy and %0d two-copy writes",
             kind_count[KindIdle], kind_count[KindFull], kind_count[KindOneCopy],
             kind_count[KindTwoCopies]);
    $display("tmr cell: %0d loads, %0d loads over a write", kind_count[KindLoad],
             kind_count[KindLoadWrite]);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tmr cell test failed");
    end
    $finish;
  end

endmodule
