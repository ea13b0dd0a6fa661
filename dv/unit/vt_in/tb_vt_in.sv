// Channel conditioning unit testbench

module tb_vt_in;
  import vt_pkg::*;

  localparam int unsigned HistDepth = 64;
  localparam int unsigned NumPhases = 14;
  localparam int unsigned MaxTicks = 200_000;
  localparam int unsigned MaxErrors = 10;

  typedef enum int unsigned {
    OpIdle,
    OpRead,
    OpWrite,
    OpCommit,
    OpRestore
  } op_kind_e;

  typedef struct {
    op_kind_e    kind;
    img_sel_e    img;
    img_addr_t   addr;
    logic [31:0] data;
  } bus_op_t;

  typedef enum int unsigned {
    StretchZero,
    StretchOne,
    StretchShort,
    StretchMax,
    StretchAny
  } stretch_kind_e;

  localparam int unsigned NumStretchKinds = 5;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Device under test
  logic [NumLines-1:0] line;
  cfg_bus_t cfg;
  code_t cfg_rdata;
  logic [NumLines-1:0] line_out;
  logic [NumLines-1:0] edge_out;
  logic [NumLines-1:0] stale_out;
  logic [NumLines-1:0] raw_edge_out;
  img_flags_t upset;

  vt_in dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .line_i(line),
      .cfg_i(cfg),
      .cfg_rdata_o(cfg_rdata),
      .line_o(line_out),
      .edge_o(edge_out),
      .stale_o(stale_out),
      .raw_edge_o(raw_edge_out),
      .upset_o(upset)
  );

  // Seeded generator, the same sequence in every simulator
  longint unsigned rng_state;

  function automatic int unsigned rnd(int unsigned n);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return int'((rng_state >> 11) % longint'(n));
  endfunction

  function automatic int unsigned rnd_range(int unsigned lo, int unsigned hi);
    return lo + rnd(hi - lo + 1);
  endfunction

  // Reference images, written from the bus operations the testbench issues
  logic [31:0] image[NumImages][ImgWords];

  function automatic int unsigned class_of(int unsigned c);
    if (c < NumTowers * NumPairs * 2) return 0;
    if (c < NumTowers * NumPairs * 2 + NumTiles) return 1;
    if (c < NumTowers * NumPairs * 2 + 2 * NumTiles) return 2;
    return 3;
  endfunction

  // Bits of a word that vt_in keeps
  function automatic logic [31:0] kept_bits(int unsigned addr);
    logic [31:0] bits = '0;
    if (addr >= 'h40 && addr < 'h80) begin
      for (int unsigned b = 0; b < 32; b++) begin
        if ((addr - 'h40) * 32 + b < NumLines) bits[b] = 1'b1;
      end
    end else if (addr >= 'h80 && addr < 'h100) begin
      for (int unsigned n = 0; n < 8; n++) begin
        if ((addr - 'h80) * 8 + n < NumLines) bits[4*n+:4] = 4'hf;
      end
    end else if (addr >= 'h10 && addr < 'h14) begin
      bits = 32'h001f_f7ff;
    end
    return bits;
  endfunction

  function automatic logic [31:0] default_word(int unsigned addr);
    if (addr >= 'h10 && addr < 'h14) return 32'h001f_f210;
    return '0;
  endfunction

  function automatic logic chan_mask(int unsigned img, int unsigned c);
    return image[img]['h40+c/32][c%32];
  endfunction

  function automatic int unsigned chan_delay(int unsigned img, int unsigned c);
    return int'(image[img]['h80+c/8][4*(c%8)+:4]);
  endfunction

  function automatic int unsigned class_stretch(int unsigned k);
    logic [31:0] w = image[1]['h10+k];
    return k == 0 ? int'(w[8:0]) : int'(w[6:0]);
  endfunction

  function automatic int unsigned class_filter(int unsigned k);
    int unsigned f = int'(image[1]['h10+k][10:9]);
    return f == 0 ? 1 : f;
  endfunction

  function automatic int unsigned class_threshold(int unsigned k);
    return int'(image[1]['h10+k][20:12]);
  endfunction

  // Channel model state, plus a shadow that never clears its history
  logic [HistDepth-1:0] hist[NumLines];
  logic [HistDepth-1:0] shadow_hist[NumLines];
  logic level_prev[NumLines];
  logic shadow_level_prev[NumLines];
  int unsigned age[NumLines];
  int unsigned shadow_age[NumLines];

  // Stimulus state
  logic drive_level[NumLines];
  int unsigned drive_left[NumLines];
  logic quiet_chan[NumLines];

  // Scoreboard and coverage
  int unsigned errors = 0;
  int unsigned edges_checked = 0;
  int unsigned filter_delay_edges[4][16];
  int unsigned stretch_kind_ticks[2][NumStretchKinds];
  int unsigned stretch_kind_ends[2][NumStretchKinds];
  int unsigned stretch_kind_edges[2][NumStretchKinds];
  stretch_kind_e stretch_kind[NumInClasses];
  int unsigned stale_ticks = 0;
  int unsigned masked_edges = 0;
  int unsigned lost_commit_edges = 0;
  int unsigned lost_restore_edges = 0;
  int unsigned restarted_commit = 0;
  int unsigned restarted_restore = 0;
  int unsigned reads_checked[NumImages];
  int unsigned resets_done = 0;
  int unsigned directed_checks = 0;
  int unsigned blind_until[NumLines];
  logic blind_by_restore[NumLines];

  // Bus schedule and read expectations
  bus_op_t op_queue[$];
  bus_op_t last_op;
  logic [31:0] read_expect[longint];
  longint tick = 0;
  longint total_ticks = 0;

  // Write every word of an image region, in random order
  task automatic queue_image(img_sel_e img, logic [31:0] words[ImgWords], bit reads);
    int unsigned addrs[$];
    for (int unsigned a = 'h10; a < 'h14; a++) addrs.push_back(a);
    for (int unsigned a = 'h40; a < 'h40 + NumMaskWords; a++) addrs.push_back(a);
    for (int unsigned a = 'h80; a < 'h80 + NumDelayWords; a++) addrs.push_back(a);
    while (addrs.size() != 0) begin
      int unsigned i = rnd(addrs.size());
      bus_op_t op;
      op.kind = OpWrite;
      op.img  = img;
      op.addr = img_addr_t'(addrs[i]);
      op.data = words[addrs[i]];
      op_queue.push_back(op);
      if (reads && rnd(4) == 0) begin
        op.kind = OpRead;
        op.img  = img_sel_e'(rnd(NumImages));
        op_queue.push_back(op);
      end
      addrs.delete(i);
    end
  endtask

  task automatic queue_op(op_kind_e kind);
    bus_op_t op;
    op.kind = kind;
    op.img  = ImgStaging;
    op.addr = '0;
    op.data = '0;
    op_queue.push_back(op);
  endtask

  // Draw a new image: class words by phase, masks and delays at random
  function automatic logic [31:0] class_word(int unsigned phase, int unsigned k);
    logic [31:0] w = '0;
    int unsigned max_stretch = k == 0 ? 511 : 127;
    int unsigned stretch;
    int unsigned threshold;
    stretch_kind_e kind = stretch_kind_e'((phase + k) % NumStretchKinds);
    case (kind)
      StretchZero: stretch = 0;
      StretchOne: stretch = 1;
      StretchShort: stretch = rnd_range(2, 12);
      StretchMax: stretch = max_stretch;
      default: stretch = rnd(max_stretch + 1);
    endcase
    case (rnd(
        4
    ))
      0: threshold = 0;
      1: threshold = rnd_range(1, 4);
      2: threshold = rnd(stretch + 1);
      default: threshold = rnd(512);
    endcase
    w[8:0] = 9'(stretch);
    if (k != 0) w[8:7] = 2'(rnd(4));
    w[10:9] = 2'((phase + k) % 4);
    w[20:12] = 9'(threshold);
    // Set reserved bits, which must not be kept
    w[31:21] = 11'(rnd(2048));
    w[11] = 1'(rnd(2));
    return w;
  endfunction

  task automatic draw_image(int unsigned phase, ref logic [31:0] words[ImgWords],
                            input int unsigned delay_change_pct);
    for (int unsigned k = 0; k < NumInClasses; k++) words['h10+k] = class_word(phase, k);
    for (int unsigned c = 0; c < NumLines; c++) begin
      words['h40+c/32][c%32] = rnd(10) == 0;
      if (rnd(100) < delay_change_pct) words['h80+c/8][4*(c%8)+:4] = 4'(rnd(16));
    end
    // Fill undefined bits at the ends of the last words
    words['h40+NumMaskWords-1] |= ~kept_bits('h40 + NumMaskWords - 1) & 32'(rnd(1 << 30));
    words['h80+NumDelayWords-1] |= ~kept_bits('h80 + NumDelayWords - 1) & 32'(rnd(1 << 30));
  endtask

  // Reset the model and stimulus
  task automatic model_reset();
    for (int unsigned img = 0; img < NumImages; img++) begin
      for (int unsigned a = 0; a < ImgWords; a++) image[img][a] = default_word(a);
    end
    for (int unsigned c = 0; c < NumLines; c++) begin
      hist[c] = '0;
      shadow_hist[c] = '0;
      level_prev[c] = 1'b0;
      shadow_level_prev[c] = 1'b0;
      age[c] = AgeMax;
      shadow_age[c] = AgeMax;
      blind_until[c] = 0;
    end
    read_expect.delete();
    op_queue.delete();
    last_op.kind = OpIdle;
    tick = 0;
  endtask

  function automatic logic sample_at(logic [HistDepth-1:0] h, longint k);
    return h[((k%HistDepth)+HistDepth)%HistDepth];
  endfunction

  // Predict and check the outputs of the current tick
  // They hold aligned tick tick-6, computed on the previous tick under the
  // image active then (the reference images before the last bus operation).
  task automatic check_outputs();
    longint a = tick - 6;
    for (int unsigned c = 0; c < NumLines; c++) begin
      int unsigned k = class_of(c);
      int unsigned d = chan_delay(1, c);
      int unsigned f = class_filter(k);
      int unsigned s = class_stretch(k);
      int unsigned h = class_threshold(k);
      logic mask = chan_mask(1, c);
      logic [2:0] u;
      logic [2:0] shadow_u;
      logic level, shadow_level, leading, shadow_leading;
      logic exp_line, exp_edge, exp_stale;

      for (int j = 0; j < 3; j++) begin
        u[j] = sample_at(hist[c], a + j - d);
        shadow_u[j] = sample_at(shadow_hist[c], a + j - d);
      end
      level = u[0] & (f >= 2 ? u[1] : 1'b1) & (f >= 3 ? u[2] : 1'b1);
      shadow_level = shadow_u[0] & (f >= 2 ? shadow_u[1] : 1'b1) & (f >= 3 ? shadow_u[2] : 1'b1);
      leading = level & ~level_prev[c];
      shadow_leading = shadow_level & ~shadow_level_prev[c];
      level_prev[c] = level;
      shadow_level_prev[c] = shadow_level;
      age[c] = leading ? 0 : (age[c] == AgeMax ? AgeMax : age[c] + 1);
      shadow_age[c] = shadow_leading ? 0 : (shadow_age[c] == AgeMax ? AgeMax : shadow_age[c] + 1);

      exp_line = ~mask & (age[c] < s);
      exp_edge = ~mask & leading;
      exp_stale = exp_line & (age[c] >= h);

      if (shadow_leading && !leading && tick <= blind_until[c]) begin
        if (blind_by_restore[c]) lost_restore_edges++;
        else lost_commit_edges++;
      end
      if (leading) begin
        edges_checked++;
        filter_delay_edges[f][d]++;
        if (mask) masked_edges++;
      end
      if (exp_stale) stale_ticks++;
      if (!mask) begin
        if (leading) stretch_kind_edges[k!=0][stretch_kind[k]]++;
        if (exp_line) stretch_kind_ticks[k!=0][stretch_kind[k]]++;
        if (!exp_line && age[c] == s && s != 0) stretch_kind_ends[k!=0][stretch_kind[k]]++;
      end

      if (line_out[c] !== exp_line || edge_out[c] !== exp_edge || stale_out[c] !== exp_stale ||
          raw_edge_out[c] !== leading) begin
        errors++;
        $display("ERROR tick %0d chan %0d: class %0d d %0d F %0d S %0d H %0d mask %0b age %0d",
                 tick, c, k, d, f, s, h, mask, age[c]);
        $display("  got line %b edge %b stale %b raw %b, expected %b %b %b %b", line_out[c],
                 edge_out[c], stale_out[c], raw_edge_out[c], exp_line, exp_edge, exp_stale,
                 leading);
        if (errors >= MaxErrors) $fatal(1, "too many errors");
      end
    end

    // Every write names all copies, so they never differ
    if (upset !== '0) begin
      errors++;
      $display("ERROR tick %0d: upset flags %b without a copy write", tick, upset);
    end

    if (read_expect.exists(tick)) begin
      if (cfg_rdata !== {7'd0, read_expect[tick]}) begin
        errors++;
        $display("ERROR tick %0d: read data %h, expected %h", tick, cfg_rdata, read_expect[tick]);
      end
      read_expect.delete(tick);
    end else if (cfg_rdata !== '0) begin
      errors++;
      $display("ERROR tick %0d: read data %h without a read", tick, cfg_rdata);
    end
  endtask

  // Apply the bus operation of the previous tick to the reference images
  task automatic apply_op(bus_op_t op);
    logic [31:0] old_active[ImgWords];
    case (op.kind)
      OpRead: begin
        logic [31:0] word = image[op.img][op.addr] & kept_bits(op.addr);
        read_expect[tick+1] = word;
        if (word != 0) reads_checked[op.img]++;
      end
      OpWrite: image[op.img][op.addr] = op.data & kept_bits(op.addr);
      OpCommit, OpRestore: begin
        bit restore = op.kind == OpRestore;
        old_active = image[1];
        if (restore) begin
          image[1] = image[2];
        end else begin
          image[1] = image[0];
          image[2] = old_active;
        end
        // The delay line and filter of a channel with a new delay read as ones,
        // for samples captured up to the tick before the switch tick
        for (int unsigned c = 0; c < NumLines; c++) begin
          if (old_active['h80+c/8][4*(c%8)+:4] != image[1]['h80+c/8][4*(c%8)+:4]) begin
            hist[c] = {HistDepth{1'b1}};
            hist[c][(tick-1)%HistDepth] = shadow_hist[c][(tick-1)%HistDepth];
            level_prev[c] = 1'b1;
            blind_until[c] = int'(tick) + 48;
            blind_by_restore[c] = restore;
            if (restore) restarted_restore++;
            else restarted_commit++;
          end
        end
      end
      default: ;
    endcase
  endtask

  // Draw line levels: pulses of 1 to 12 ticks, gaps by channel activity
  task automatic drive_lines();
    for (int unsigned c = 0; c < NumLines; c++) begin
      if (drive_left[c] == 0) begin
        drive_level[c] = ~drive_level[c];
        if (drive_level[c]) begin
          case (rnd(
              8
          ))
            0, 1, 2: drive_left[c] = 1;
            3, 4: drive_left[c] = 2;
            5: drive_left[c] = 3;
            6: drive_left[c] = rnd_range(4, 12);
            default: drive_left[c] = rnd_range(1, 40);
          endcase
        end else if (quiet_chan[c]) begin
          drive_left[c] = rnd_range(1, 800);
        end else begin
          drive_left[c] = rnd(3) == 0 ? rnd_range(1, 3) : rnd_range(4, 40);
        end
      end
      drive_left[c]--;
      line[c] = drive_level[c];
    end
  endtask

  task automatic record_samples();
    for (int unsigned c = 0; c < NumLines; c++) begin
      hist[c][tick%HistDepth] = line[c];
      shadow_hist[c][tick%HistDepth] = line[c];
    end
  endtask

  // Pick the bus operation of this tick
  function automatic bus_op_t next_op();
    bus_op_t op;
    op.kind = OpIdle;
    op.img  = ImgStaging;
    op.addr = '0;
    op.data = '0;
    if (op_queue.size() != 0) return op_queue.pop_front();
    case (rnd(
        10
    ))
      0, 1, 2: begin
        // Read any word, defined or not
        op.kind = OpRead;
        op.img  = img_sel_e'(rnd(NumImages));
        case (rnd(
            4
        ))
          0: op.addr = img_addr_t'('h10 + rnd(16));
          1: op.addr = img_addr_t'('h40 + rnd(64));
          2: op.addr = img_addr_t'('h80 + rnd(NumDelayWords + 8));
          default: op.addr = img_addr_t'(rnd(ImgWords));
        endcase
      end
      3: begin
        // Write last-good with anything
        op.kind = OpWrite;
        op.img  = ImgLastGood;
        op.addr = img_addr_t'(rnd(2) == 0 ? 'h40 + rnd(NumMaskWords) : 'h10 + rnd(4));
        op.data = op.addr < 'h40 ? class_word(rnd(20), op.addr - 'h10) : 32'(rnd(1 << 30));
      end
      4: begin
        // Write the active mask, or an active delay word without changing it
        op.kind = OpWrite;
        op.img  = ImgActive;
        if (rnd(2) == 0) begin
          op.addr = img_addr_t'('h40 + rnd(NumMaskWords));
          op.data = '0;
          for (int unsigned b = 0; b < 32; b++) op.data[b] = rnd(8) == 0;
        end else begin
          op.addr = img_addr_t'('h80 + rnd(NumDelayWords));
          op.data = image[1][op.addr] | (~kept_bits(op.addr) & 32'(rnd(1 << 30)));
        end
      end
      default: ;
    endcase
    return op;
  endfunction

  function automatic cfg_bus_t to_bus(bus_op_t op);
    cfg_bus_t bus = '0;
    bus.rd = op.kind == OpRead;
    bus.wr = op.kind == OpWrite;
    bus.commit = op.kind == OpCommit;
    bus.restore = op.kind == OpRestore;
    bus.img = op.img;
    bus.addr = op.addr;
    bus.wdata = {7'd0, op.data};
    bus.copies = AllCopies;
    return bus;
  endfunction

  // One tick of model, check and stimulus, run at the falling edge
  task automatic run_tick();
    @(negedge clk);
    check_outputs();
    apply_op(last_op);
    record_samples();
    last_op = next_op();
    cfg = to_bus(last_op);
    drive_lines();
    tick++;
    total_ticks++;
    if (total_ticks > MaxTicks) $fatal(1, "watchdog: %0d ticks", total_ticks);
  endtask

  task automatic run_ticks(int unsigned n);
    repeat (n) run_tick();
  endtask

  task automatic drain_queue();
    while (op_queue.size() != 0) run_tick();
  endtask

  // Hold reset from a point inside a tick, check quiet outputs, release
  task automatic pulse_reset(int unsigned ticks);
    #(rnd_range(1, 4));
    rst_n = 1'b0;
    cfg   = '0;
    repeat (ticks) begin
      @(negedge clk);
      if ({line_out, edge_out, stale_out, raw_edge_out, upset} != '0 || cfg_rdata != '0) begin
        errors++;
        $display("ERROR: outputs active in reset");
      end
    end
    model_reset();

    // Take the level held at the last edge in reset as the sample of tick -1, because the line
    // synchronizers capture in reset too
    for (int unsigned c = 0; c < NumLines; c++) begin
      hist[c][HistDepth-1] = line[c];
      shadow_hist[c][HistDepth-1] = line[c];
    end
    rst_n = 1'b1;
    drive_lines();
    resets_done++;
  endtask

  // A pulse sitting in the delay line at a switch is lost, one after it is not
  // Channel 0 moves from delay 2 to delay 9 with F = 1. A pulse captured on
  // D-2 (D the switch tick) is lost, and one captured on D+4 shows its edge
  // on D+4+9+6.
  task automatic directed_delay_change();
    logic [31:0] words[ImgWords];
    int unsigned switch_tick;
    int unsigned seen_early = 0;
    int unsigned seen_late = 0;
    $display("[%0t] directed delay change on channel 0", $time);
    words = image[0];
    for (int unsigned k = 0; k < NumInClasses; k++) words['h10+k] = 32'h0000_0204;
    words['h40] = '0;
    words['h80][3:0] = 4'd2;
    queue_image(ImgStaging, words, 0);
    queue_op(OpCommit);
    drain_queue();
    words['h80][3:0] = 4'd9;
    queue_image(ImgStaging, words, 0);
    drain_queue();
    // Hold channel 0 low, then place the pulses around the commit
    drive_left[0] = 1000;
    drive_level[0] = 1'b0;
    line[0] = 1'b0;
    run_ticks(30);
    switch_tick = int'(tick) + 10;
    for (int unsigned i = 0; i < 45; i++) begin
      int unsigned next = int'(tick) + 1;
      if (tick == switch_tick) queue_op(OpCommit);
      run_tick();
      // Set the sample captured on the next tick
      drive_left[0] = 1000;
      line[0] = next == switch_tick - 2 || next == switch_tick + 4;
      if (raw_edge_out[0]) begin
        if (tick - 1 == switch_tick + 4 + 9 + 6) seen_late++;
        else seen_early++;
      end
    end
    if (seen_early != 0 || seen_late != 1) begin
      errors++;
      $display("ERROR: directed delay change: %0d early and %0d expected edges", seen_early,
               seen_late);
    end
    directed_checks++;
  endtask

  // Coverage goals, checked at the end
  task automatic check_coverage();
    for (int unsigned f = 1; f <= 3; f++) begin
      for (int unsigned d = 0; d < 16; d++) begin
        if (filter_delay_edges[f][d] == 0) begin
          errors++;
          $display("ERROR: no edge with F %0d and delay %0d", f, d);
        end
      end
    end
    for (int unsigned g = 0; g < 2; g++) begin
      if (stretch_kind_edges[g][StretchZero] == 0) begin
        errors++;
        $display("ERROR: no unmasked edge with stretch 0 in group %0d", g);
      end
      for (int unsigned s = StretchOne; s < NumStretchKinds; s++) begin
        if (stretch_kind_ticks[g][s] == 0 || stretch_kind_ends[g][s] == 0) begin
          errors++;
          $display("ERROR: stretch kind %0d of %s not covered (%0d ticks, %0d ends)", s,
                   g ? "shield/external" : "tracker", stretch_kind_ticks[g][s],
                   stretch_kind_ends[g][s]);
        end
      end
    end
    if (stale_ticks == 0 || masked_edges == 0 || lost_commit_edges == 0 ||
        lost_restore_edges == 0 || resets_done == 0 || directed_checks == 0) begin
      errors++;
      $display("ERROR: coverage: stale %0d masked edges %0d lost %0d/%0d resets %0d", stale_ticks,
               masked_edges, lost_commit_edges, lost_restore_edges, resets_done);
    end
    for (int unsigned img = 0; img < NumImages; img++) begin
      if (reads_checked[img] == 0) begin
        errors++;
        $display("ERROR: no non-zero read of image %0d", img);
      end
    end
  endtask

  initial begin
    logic [31:0] words[ImgWords];
    int unsigned seed;

    // Take the simulator's seed unless one is given
    seed = $urandom();
    void'($value$plusargs("seed=%d", seed));
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed);
    $display("vt_in testbench: %0d lines, seed %0d", NumLines, seed);

    foreach (filter_delay_edges[f, d]) filter_delay_edges[f][d] = 0;
    foreach (stretch_kind_ticks[g, s]) begin
      stretch_kind_ticks[g][s] = 0;
      stretch_kind_ends[g][s]  = 0;
      stretch_kind_edges[g][s] = 0;
    end
    foreach (reads_checked[i]) reads_checked[i] = 0;
    for (int unsigned c = 0; c < NumLines; c++) begin
      drive_level[c] = 1'b0;
      drive_left[c] = rnd(20);
      quiet_chan[c] = rnd(4) == 0;
      blind_by_restore[c] = 1'b0;
    end
    for (int unsigned k = 0; k < NumInClasses; k++) stretch_kind[k] = StretchAny;

    cfg  = '0;
    line = '0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    drive_lines();

    for (int unsigned phase = 0; phase < NumPhases; phase++) begin
      bit restore;
      restore = phase % 3 == 2;
      $display("[%0t] phase %0d: %s, %0d edges checked, %0d errors", $time, phase,
               restore ? "restore" : "commit", edges_checked, errors);

      if (restore) begin
        // Return to last-good after updating part of it directly
        words = image[2];
        draw_image(phase, words, 20);
        for (int unsigned a = 'h40; a < 'h40 + NumMaskWords; a++) words[a] = image[2][a];
        queue_image(ImgLastGood, words, 1);
        queue_op(OpRestore);
      end else begin
        words = image[0];
        draw_image(phase, words, 30);
        queue_image(ImgStaging, words, 1);
        queue_op(OpCommit);
      end
      drain_queue();
      for (int unsigned k = 0; k < NumInClasses; k++) begin
        stretch_kind[k] = restore ? StretchAny : stretch_kind_e'((phase + k) % NumStretchKinds);
      end
      for (int unsigned c = 0; c < NumLines; c++) quiet_chan[c] = rnd(4) == 0;

      if (phase == 6) begin
        run_ticks(rnd_range(50, 300));
        $display("[%0t] reset in traffic", $time);
        pulse_reset(rnd_range(1, 4));
        for (int unsigned k = 0; k < NumInClasses; k++) stretch_kind[k] = StretchAny;
        words = image[0];
        draw_image(phase, words, 100);
        queue_image(ImgStaging, words, 1);
        queue_op(OpCommit);
        drain_queue();
      end
      run_ticks(rnd_range(700, 900));
    end

    directed_delay_change();
    run_ticks(10);
    check_coverage();

    $display("edges checked %0d, lost at commit %0d (of %0d restarted), at restore %0d (of %0d)",
             edges_checked, lost_commit_edges, restarted_commit, lost_restore_edges,
             restarted_restore);
    $display("stale ticks %0d, masked edges %0d, reads %0d/%0d/%0d, %0d ticks", stale_ticks,
             masked_edges, reads_checked[0], reads_checked[1], reads_checked[2], total_ticks);
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
