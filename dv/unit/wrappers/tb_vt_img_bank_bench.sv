// Image bank bench for one configuration

module tb_vt_img_bank_bench
  import vt_pkg::*;
#(
    parameter int unsigned NumWords = 4,
    parameter int unsigned Width = DataWidth,
    parameter img_addr_t BaseAddr = '0,
    parameter logic [Width-1:0] DefinedBits = '1,
    parameter logic [Width-1:0] ResetValue = '0,
    parameter bit ActiveNext = 1'b0,
    parameter bit ReadRegistered = 1'b1,
    parameter int unsigned Copies = NumCopies,
    parameter int unsigned Stream = 0
) (
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned WatchdogCycles = 200_000;
  localparam int unsigned MaxReports = 20;

  typedef logic [Width-1:0] word_t;

  logic                                  clk;
  logic                                  rst_n;
  cfg_bus_t                              cfg;
  code_t                                 other_rdata;
  code_t                                 cfg_rdata;
  logic        [NumWords-1:0][Width-1:0] active;
  img_flags_t                            disagree;

  string                                 name;
  int unsigned                           cycle;
  int                                    errors;
  int unsigned                           active_errors;
  int unsigned                           read_errors;
  int unsigned                           writes;
  int unsigned                           reads;
  int unsigned                           commits;
  int unsigned                           restores;
  int unsigned                           shifted_ticks;
  int unsigned                           reads_changed [NumImages];
  int unsigned                           copy_writes;
  int unsigned                           flagged_ticks;

  vt_img_bank #(
      .NumWords      (NumWords),
      .Width         (Width),
      .BaseAddr      (BaseAddr),
      .DefinedBits   (DefinedBits),
      .ResetValue    (ResetValue),
      .ActiveNext    (ActiveNext),
      .ReadRegistered(ReadRegistered),
      .Copies        (Copies)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .other_rdata_i(other_rdata),
      .cfg_rdata_o  (cfg_rdata),
      .active_o     (active),
      .disagree_o   (disagree)
  );

  assign errors_o = errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Seeded generator, the same sequence in every simulator
  longint unsigned rng_state;

  function automatic longint unsigned rnd64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned rnd(int unsigned n);
    return int'((rnd64() >> 11) % longint'(n));
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= MaxReports) $display("ERROR %s: tick %0d: %s", name, cycle, message);
  endfunction

  // Reference images, expected copy disagreement and read delay line
  word_t image[NumWords][NumImages];
  img_flags_t disagree_next;
  code_t read_delay[CfgReadLatency];
  string note_delay[CfgReadLatency];

  function automatic logic owned(img_addr_t addr);
    return int'(addr) >= int'(BaseAddr) && int'(addr) < int'(BaseAddr) + int'(NumWords);
  endfunction

  function automatic int unsigned word_of(img_addr_t addr);
    return int'(addr) - int'(BaseAddr);
  endfunction

  // A write sets the vote when it loads two copies or more, or the word's only copy
  function automatic logic write_sets_vote(copy_mask_t copies);
    int unsigned named;
    if (Copies == 1) return 1'b1;
    named = 0;
    for (int unsigned copy = 0; copy < NumCopies; copy++) named += int'(copies[copy]);
    return named >= 2;
  endfunction

  // A write that leaves a copy unnamed makes the copies differ where it changes the vote
  function automatic logic write_splits_copies(copy_mask_t copies);
    return Copies != 1 && copies != '0 && copies != AllCopies;
  endfunction

  function automatic void reset_model();
    foreach (image[word, img]) image[word][img] = ResetValue;
    disagree_next = '0;
    foreach (read_delay[stage]) begin
      read_delay[stage] = '0;
      note_delay[stage] = "reset";
    end
  endfunction

  // Compare this tick's outputs with the model
  function automatic void check_outputs();
    word_t held;
    word_t expected;
    code_t read_now;
    code_t expected_rdata;
    string read_note;
    string expected_note;

    for (int unsigned word = 0; word < NumWords; word++) begin
      held = image[word][ImgActive];
      expected = held;
      if (cfg.commit) begin
        expected = image[word][ImgStaging];
      end else if (cfg.restore) begin
        expected = image[word][ImgLastGood];
      end else if (cfg.wr && owned(
              cfg.addr
          ) && word_of(
              cfg.addr
          ) == word && cfg.img == ImgActive && write_sets_vote(
              cfg.copies
          )) begin
        expected = cfg.wdata[Width-1:0] & DefinedBits;
      end
      if (expected != held) shifted_ticks++;
      if (!ActiveNext) expected = held;
      if (active[word] !== expected) begin
        active_errors++;
        fail($sformatf("active_o[%0d] %h, expected %h", word, active[word], expected));
      end
    end

    if (disagree !== disagree_next) begin
      fail($sformatf("disagree_o %b, expected %b", disagree, disagree_next));
    end
    if (disagree_next != '0) flagged_ticks++;

    read_now  = other_rdata;
    read_note = $sformatf("other_rdata_i %h", other_rdata);
    if (cfg.rd && owned(cfg.addr)) begin
      read_now |= code_t'(image[word_of(cfg.addr)][cfg.img]);
      read_note =
          $sformatf("image %0d word %0d read with %s", cfg.img, word_of(cfg.addr), read_note);
      if (image[word_of(cfg.addr)][cfg.img] != ResetValue) reads_changed[cfg.img]++;
    end
    if (ReadRegistered) begin
      expected_rdata = read_delay[CfgReadLatency-1];
      expected_note  = note_delay[CfgReadLatency-1];
      for (int stage = CfgReadLatency - 1; stage > 0; stage--) begin
        read_delay[stage] = read_delay[stage-1];
        note_delay[stage] = note_delay[stage-1];
      end
      read_delay[0] = read_now;
      note_delay[0] = read_note;
    end else begin
      expected_rdata = read_now;
      expected_note  = read_note;
    end
    if (cfg_rdata !== expected_rdata) begin
      read_errors++;
      fail($sformatf("cfg_rdata_o %h, expected %h (%s)", cfg_rdata, expected_rdata, expected_note));
    end
  endfunction

  // Apply this tick's bus operation to the model
  function automatic void update_model();
    word_t written;

    disagree_next = '0;
    if (cfg.wr && owned(cfg.addr)) begin
      written = cfg.wdata[Width-1:0] & DefinedBits;
      if (write_splits_copies(cfg.copies) && written != image[word_of(cfg.addr)][cfg.img]) begin
        disagree_next[cfg.img] = 1'b1;
      end
    end

    if (cfg.commit) begin
      for (int unsigned word = 0; word < NumWords; word++) begin
        image[word][ImgLastGood] = image[word][ImgActive];
        image[word][ImgActive]   = image[word][ImgStaging];
      end
    end else if (cfg.restore) begin
      for (int unsigned word = 0; word < NumWords; word++) begin
        image[word][ImgActive] = image[word][ImgLastGood];
      end
    end
    if (cfg.wr && owned(cfg.addr) && write_sets_vote(cfg.copies)) begin
      image[word_of(cfg.addr)][cfg.img] = cfg.wdata[Width-1:0] & DefinedBits;
    end
  endfunction

  // Stop a hung run, check every tick out of reset
  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "%s: watchdog expired after %0d cycles", name, cycle);
    end
    if (rst_n) begin
      check_outputs();
      update_model();
    end
  end

  // Bus operations, one per tick
  function automatic code_t random_code();
    case (rnd(
        8
    ))
      0: return '0;
      1: return '1;
      default: return code_t'({rnd64(), rnd64()});
    endcase
  endfunction

  function automatic img_sel_e random_image();
    return img_sel_e'(rnd(NumImages));
  endfunction

  function automatic img_addr_t unowned_address();
    img_addr_t addr;
    do begin
      case (rnd(
          5
      ))
        0: addr = BaseAddr - img_addr_t'(1 + rnd(3));
        1: addr = BaseAddr + img_addr_t'(NumWords + rnd(3));
        2: addr = BaseAddr ^ img_addr_t'(1 << (1 + rnd(ImgAddrWidth - 1)));
        3: addr = BaseAddr + img_addr_t'(rnd(NumWords)) + img_addr_t'(1 << rnd(ImgAddrWidth));
        default: addr = img_addr_t'(rnd(ImgWords));
      endcase
    end while (owned(
        addr
    ));
    return addr;
  endfunction

  function automatic img_addr_t random_address();
    return (rnd(5) == 0) ? unowned_address() : BaseAddr + img_addr_t'(rnd(NumWords));
  endfunction

  task automatic apply(logic wr, logic rd, img_sel_e img, img_addr_t addr, code_t wdata,
                       logic commit, logic restore, copy_mask_t copies = AllCopies);
    @(negedge clk);
    if ((wr && rd) || (commit && restore) || ((commit || restore) && wr && owned(addr))) begin
      $fatal(1, "%s: bench drove an illegal bus operation", name);
    end
    cfg.wr = wr;
    cfg.rd = rd;
    cfg.img = img;
    cfg.addr = addr;
    cfg.wdata = wdata;
    cfg.copies = copies;
    cfg.commit = commit;
    cfg.restore = restore;
    // Keep the other words quiet on a read of an owned word, because one bank owns each address
    other_rdata = ((rd && owned(addr)) || rnd(2) == 0) ? '0 : random_code();
    writes += int'(wr);
    copy_writes += int'(wr && copies != AllCopies);
    reads += int'(rd);
    commits += int'(commit);
    restores += int'(restore);
  endtask

  task automatic write_word(img_sel_e img, img_addr_t addr, code_t wdata);
    apply(1'b1, 1'b0, img, addr, wdata, 1'b0, 1'b0);
  endtask

  task automatic write_copies(img_sel_e img, img_addr_t addr, code_t wdata, copy_mask_t copies);
    apply(1'b1, 1'b0, img, addr, wdata, 1'b0, 1'b0, copies);
  endtask

  task automatic read_word(img_sel_e img, img_addr_t addr);
    apply(1'b0, 1'b1, img, addr, random_code(), 1'b0, 1'b0);
  endtask

  task automatic switch_images(logic restore);
    apply(1'b0, 1'b0, random_image(), random_address(), random_code(), !restore, restore);
  endtask

  task automatic idle();
    apply(1'b0, 1'b0, random_image(), random_address(), random_code(), 1'b0, 1'b0);
  endtask

  task automatic read_all();
    for (int unsigned img = 0; img < NumImages; img++) begin
      for (int unsigned word = 0; word < NumWords; word++) begin
        read_word(img_sel_e'(img), BaseAddr + img_addr_t'(word));
      end
    end
  endtask

  task automatic fill_image(img_sel_e img);
    for (int unsigned word = 0; word < NumWords; word++) begin
      write_word(img, BaseAddr + img_addr_t'(word), random_code());
    end
  endtask

  // Assert reset in mid-tick, release it in mid-tick so the next tick is the first out of reset
  task automatic reset_bank(int unsigned ticks);
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    cfg = '0;
    other_rdata = '0;
    reset_model();
    #1;
    for (int unsigned word = 0; word < NumWords; word++) begin
      if (active[word] !== ResetValue) begin
        fail($sformatf("active_o[%0d] %h in reset, expected %h", word, active[word], ResetValue));
      end
    end
    if (disagree !== '0) fail($sformatf("disagree_o %b in reset", disagree));
    repeat (ticks) @(posedge clk);
    #2;
    rst_n = 1'b1;
  endtask

  task automatic report(string step);
    $display("%s: %-24s %0d writes, %0d reads, %0d commits, %0d restores, %0d errors", name, step,
             writes, reads, commits, restores, errors);
  endtask

  // Random operations at the given weights, with a read or a foreign write on some switch ticks
  task automatic traffic(string step, int unsigned ticks, int unsigned write_weight,
                         int unsigned read_weight, int unsigned switch_weight,
                         int unsigned idle_weight);
    int unsigned pick;
    logic        restore;
    repeat (ticks) begin
      pick = rnd(write_weight + read_weight + switch_weight + idle_weight);
      if (pick < write_weight) begin
        write_word(random_image(), random_address(), random_code());
      end else if (pick < write_weight + read_weight) begin
        read_word(random_image(), random_address());
      end else if (pick < write_weight + read_weight + switch_weight) begin
        restore = rnd(3) == 0;
        case (rnd(
            4
        ))
          0: apply(1'b0, 1'b1, random_image(), random_address(), random_code(), !restore, restore);
          1: apply(1'b1, 1'b0, random_image(), unowned_address(), random_code(), !restore, restore);
          default: switch_images(restore);
        endcase
      end else begin
        idle();
      end
    end
    report(step);
  endtask

  // Edge cases around the switches
  task automatic directed();
    img_sel_e img;

    // Reset values
    read_all();
    report("reset values");

    // Commit and restore right after a write to each image
    for (int unsigned target = 0; target < NumImages; target++) begin
      img = img_sel_e'(target);
      fill_image(img);
      switch_images(1'b0);
      read_all();
      fill_image(img);
      switch_images(1'b1);
      read_all();
      write_word(img, BaseAddr + img_addr_t'(rnd(NumWords)), random_code());
      switch_images(rnd(2) == 1);
      switch_images(rnd(2) == 1);
      read_word(ImgActive, BaseAddr + img_addr_t'(rnd(NumWords)));
    end
    report("write then switch");

    // Read back a write to active on the next tick, and on the one after a switch
    for (int unsigned word = 0; word < NumWords; word++) begin
      write_word(ImgActive, BaseAddr + img_addr_t'(word), random_code());
      read_word(ImgActive, BaseAddr + img_addr_t'(word));
      write_word(ImgStaging, BaseAddr + img_addr_t'(word), random_code());
      switch_images(1'b0);
      read_word(ImgActive, BaseAddr + img_addr_t'(word));
      read_word(ImgLastGood, BaseAddr + img_addr_t'(word));
      switch_images(1'b1);
      read_word(img_sel_e'(rnd(NumImages)), BaseAddr + img_addr_t'(word));
    end
    report("write then read");

    // Switches back to back, with reads on the switch ticks
    repeat (4) switch_images(1'b0);
    repeat (3) switch_images(1'b1);
    for (int unsigned step = 0; step < 8; step++) begin
      fill_image(random_image());
      apply(1'b0, 1'b1, random_image(), random_address(), random_code(), step[0], !step[0]);
      apply(1'b0, 1'b1, random_image(), random_address(), random_code(), !step[1], step[1]);
    end
    report("back-to-back switches");

    // Undefined bits and neighbouring addresses
    for (int unsigned img = 0; img < NumImages; img++) begin
      write_word(img_sel_e'(img), BaseAddr, '1);
      write_word(img_sel_e'(img), BaseAddr + img_addr_t'(NumWords - 1), '1);
      write_word(img_sel_e'(img), unowned_address(), '0);
      read_word(img_sel_e'(img), BaseAddr);
      read_word(img_sel_e'(img), BaseAddr + img_addr_t'(NumWords - 1));
      read_word(img_sel_e'(img), BaseAddr - 1);
      read_word(img_sel_e'(img), BaseAddr + img_addr_t'(NumWords));
    end
    report("undefined bits");

    // Write one copy, then two, into every image, with the words read back after each
    // Each write inverts every defined bit of the vote, so that it always splits the copies.
    // The operation before each write is a read, so the model already holds the vote.
    for (int unsigned img = 0; img < NumImages; img++) begin
      for (int unsigned word = 0; word < NumWords; word++) begin
        img_addr_t  addr;
        copy_mask_t one_copy;
        addr = BaseAddr + img_addr_t'(word);
        one_copy = copy_mask_t'(1 << rnd(NumCopies));
        write_copies(img_sel_e'(img), addr, code_t'(~image[word][img]), one_copy);
        read_word(img_sel_e'(img), addr);
        write_copies(img_sel_e'(img), addr, code_t'(~image[word][img]), ~one_copy);
        read_word(img_sel_e'(img), addr);
        read_word(img_sel_e'(img), addr);
      end
    end
    report("copy writes");

    // Copy writes back to back, beside full writes and right before a switch
    for (int unsigned step = 0; step < 12; step++) begin
      img = random_image();
      write_copies(img, random_address(), random_code(), copy_mask_t'(1 + rnd(6)));
      write_copies(img, random_address(), random_code(), copy_mask_t'(1 + rnd(6)));
      write_copies(random_image(), random_address(), random_code(), copy_mask_t'(1 + rnd(7)));
      if (step % 3 == 0) switch_images(step % 2 == 1);
      read_word(img, random_address());
    end
    report("copy writes back to back");

    // Reset in mid-traffic, then a write to active and a read on the first tick out of reset
    fill_image(ImgActive);
    fill_image(ImgStaging);
    reset_bank(3);
    write_word(ImgActive, BaseAddr + img_addr_t'(rnd(NumWords)), random_code());
    read_all();
    fill_image(ImgLastGood);
    reset_bank(2);
    read_word(random_image(), BaseAddr + img_addr_t'(rnd(NumWords)));
    switch_images(1'b1);
    read_all();
    fill_image(ImgStaging);
    reset_bank(4);
    switch_images(1'b0);
    read_all();
    report("reset in traffic");
  endtask

  initial begin
    int unsigned seed;

    name = $sformatf(
        "%0dx%0d at %03h, next %0d, registered %0d, copies %0d",
        NumWords,
        Width,
        BaseAddr,
        ActiveNext,
        ReadRegistered,
        Copies
    );
    done_o = 1'b0;
    errors = 0;
    active_errors = 0;
    read_errors = 0;
    cycle = 0;
    writes = 0;
    reads = 0;
    commits = 0;
    restores = 0;
    shifted_ticks = 0;
    copy_writes = 0;
    flagged_ticks = 0;
    foreach (reads_changed[img]) reads_changed[img] = 0;

    // Take the simulator's seed unless one is given, and draw a stream of this bench's own
    seed = $urandom();
    void'($value$plusargs("seed=%d", seed));
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed) ^ ((longint'(Stream) + 64'd1) << 40);
    $display("%s: seed %0d", name, seed);

    cfg = '0;
    other_rdata = '0;
    reset_model();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;

    directed();
    traffic("mixed", 4000, 35, 35, 10, 20);
    traffic("switch heavy", 2000, 30, 30, 35, 5);
    traffic("read heavy", 2000, 15, 70, 10, 5);
    repeat (3) begin
      traffic("before reset", 50 + rnd(100), 40, 40, 15, 5);
      reset_bank(2 + rnd(3));
      traffic("after reset", 500, 40, 40, 15, 5);
    end
    idle();
    idle();
    idle();
    @(negedge clk);

    // Make sure the run reached what it is meant to check
    foreach (reads_changed[img]) begin
      if (reads_changed[img] == 0) begin
        fail($sformatf("no read of image %0d saw a written word", img));
      end
    end
    if (shifted_ticks == 0) fail("active never changed");
    if (copy_writes == 0) fail("no write named part of the copies");
    if (Copies != 1 && flagged_ticks == 0) fail("no copy write made the copies differ");
    $display("%s: done, %0d ticks with active about to change, %0d copy writes, %0d ticks flagged",
             name, shifted_ticks, copy_writes, flagged_ticks);
    $display("%s: %0d errors (%0d active, %0d read)", name, errors, active_errors, read_errors);
    done_o = 1'b1;
  end

endmodule
