// Rate monitor

`include "vt_assert.svh"

module vt_mon
  import vt_pkg::*;
#(
    parameter  int unsigned CountWidth   = CounterWidth,
    localparam int unsigned IndexWidth   = 11,
    localparam int unsigned AddrWidth    = IndexWidth + 1,
    localparam int unsigned ChannelWidth = $clog2(NumLines)
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic    [    NumLines-1:0]                   raw_edge_i,
    input  logic                                         select_i,
    input  engine_t                                      select_engine_i,
    input  logic                                         accept_i,
    input  engine_t                                      accept_engine_i,
    input  logic    [ NumCalPrims-1:0]                   cal_edge_i,
    input  logic                                         strobe_i,
    input  logic                                         rd_req_i,
    input  logic    [   AddrWidth-1:0]                   rd_addr_i,
    output logic                                         rd_ready_o,
    output logic    [   DataWidth-1:0]                   rd_data_o,
    input  logic                                         detect_enable_i,
    input  logic    [NumInClasses-1:0][CounterWidth-1:0] threshold_i,
    input  logic                                         lock_i,
    output logic                                         prop_valid_o,
    output logic    [ChannelWidth-1:0]                   prop_channel_o,
    input  logic                                         prop_ready_i,
    output logic    [CounterWidth-1:0]                   prop_count_o
);

  // Banks of eight channels a word, one word swept a tick
  localparam int unsigned Lanes = 8;
  localparam int unsigned LaneWidth = $clog2(Lanes);
  localparam int unsigned NumWords = (NumLines + Lanes - 1) / Lanes;
  localparam int unsigned WordWidth = $clog2(NumWords);
  localparam int unsigned LocalWidth = $clog2((NumWords + 1) / 2 + 1);
  localparam int unsigned NumBanks = 3;
  localparam int unsigned BankWidth = $clog2(NumBanks);
  localparam int unsigned RamWidth = Lanes * CountWidth;
  localparam int unsigned TagWidth = 3;
  localparam logic [WordWidth-1:0] LastWord = WordWidth'(NumWords - 1);

  // Window words after the channels
  localparam int unsigned EngineBase = NumLines;
  localparam int unsigned NumEngineWords = 2 * NumEngines;
  localparam int unsigned NumCounterWords = NumEngineWords + NumCalPrims;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [LocalWidth-1:0] local_t;
  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [WordWidth-1:0] word_t;
  typedef logic [LaneWidth-1:0] lane_t;
  typedef logic [Lanes-1:0][CountWidth-1:0] lanes_t;
  typedef logic [Lanes-1:0][LocalWidth-1:0] locals_t;

  typedef enum logic [1:0] {
    ReadNone,
    ReadChannel,
    ReadEngine
  } read_kind_e;

  // One read of a closed bank on its way through the read pipeline
  typedef struct packed {
    logic                valid;
    logic                apb;
    logic [TagWidth-1:0] tag;
    read_kind_e          kind;
    bank_t               bank;
    word_t               word;
    lane_t               lane;
    logic                fresh;
    logic                stale;
    count_t              engine_count;
  } read_stage_t;

  // One visit of the sweeper
  typedef struct packed {
    logic  valid;
    bank_t bank;
    word_t word;
  } sweep_stage_t;

  // One answer of the read pipeline
  typedef struct packed {
    logic                valid;
    logic                apb;
    logic [TagWidth-1:0] tag;
    word_t               word;
  } read_answer_t;

  // Add with saturation
  function automatic count_t add_sat(count_t base, local_t increment);
    logic [CountWidth:0] sum;
    sum = {1'b0, base} + (CountWidth + 1)'(increment);
    return sum[CountWidth] ? '1 : sum[CountWidth-1:0];
  endfunction

  // Closed reads that need the RAM word
  function automatic logic ram_read(read_kind_e kind, logic fresh, logic stale);
    return kind == ReadChannel && !fresh && !stale;
  endfunction

  // Bank roles
  bank_t live_q, last_q, prev_q;

  // Sweeper
  word_t sweep_q;
  logic [NumBanks-1:0][NumWords-1:0] fresh_q;
  locals_t capture;
  logic sweep_fresh;
  sweep_stage_t sweep1_q, sweep2_q, sweep3_q;
  logic sweep1_fresh_q;
  locals_t capture1_q, capture2_q;
  lanes_t base2_q;
  lanes_t sum3_q;

  // Counter RAMs
  logic [NumBanks-1:0] ram_re;
  word_t ram_raddr[NumBanks];
  logic [NumBanks-1:0] ram_we;
  logic [RamWidth-1:0] ram_rdata[NumBanks];

  // Select by bank and word without reading past the last entry
  function automatic logic is_fresh(logic [NumBanks-1:0][NumWords-1:0] flags, bank_t bank,
                                    word_t word);
    logic fresh = 1'b0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned w = 0; w < NumWords; w++) begin
        if (bank_t'(b) == bank && word_t'(w) == word) begin
          fresh = flags[b][w];
        end
      end
    end
    return fresh;
  endfunction

  function automatic lanes_t bank_rdata(logic [RamWidth-1:0] words[NumBanks], bank_t bank);
    lanes_t rdata = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (bank_t'(b) == bank) begin
        rdata = words[b];
      end
    end
    return rdata;
  endfunction

  // Read pipeline
  logic det_req;
  word_t det_word;
  logic [TagWidth-1:0] det_tag;
  logic det_grant;
  logic [IndexWidth-1:0] rd_index;
  logic rd_prev;
  logic [IndexWidth-1:0] engine_offset;
  read_stage_t read0;
  read_stage_t read1_q, read2_q, read3_q;
  // The bank and the fresh flag are not needed past the RAM read
  /* verilator lint_off UNUSEDSIGNAL */
  read_stage_t read4_q;
  /* verilator lint_on UNUSEDSIGNAL */
  read_answer_t read5_q;
  logic read_issue;
  logic read_forward;
  logic read3_forward_q;
  lanes_t forward3_q;
  lanes_t closed_word4_q;
  locals_t pending;
  locals_t pending2_q, pending3_q, pending4_q;
  lanes_t closed;
  lanes_t closed5_q;
  count_t engine_count;
  count_t answer;
  count_t answer5_q;

  // Rotate the bank roles on the strobe
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= bank_t'(0);
      last_q <= bank_t'(1);
      prev_q <= bank_t'(2);
    end else if (strobe_i) begin
      live_q <= prev_q;
      last_q <= live_q;
      prev_q <= last_q;
    end
  end

  // Count edges locally
  vt_mon_count #(
      .NumWords  (NumWords),
      .Lanes     (Lanes),
      .LocalWidth(LocalWidth),
      .NumBanks  (NumBanks)
  ) u_count (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .raw_edge_i  (raw_edge_i),
      .strobe_i    (strobe_i),
      .live_i      (live_q),
      .next_live_i (prev_q),
      .sweep_word_i(sweep_q),
      .capture_o   (capture),
      .read_word_i (read1_q.word),
      .read_bank_i (read1_q.bank),
      .pending_o   (pending)
  );

  // Step the sweeper through the words
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= '0;
    end else begin
      sweep_q <= sweep_q == LastWord ? '0 : sweep_q + 1'b1;
    end
  end

  // Track words not yet written since their bank went live
  // A fresh word is never read: the sweeper adds to zero and a closed read returns the local
  // count alone. This also keeps the RAM from being read before it is first written.
  assign sweep_fresh = is_fresh(fresh_q, live_q, sweep_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '1;
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        for (int unsigned w = 0; w < NumWords; w++) begin
          if (bank_t'(b) == live_q && word_t'(w) == sweep_q) begin
            fresh_q[b][w] <= 1'b0;
          end
        end
        if (strobe_i && bank_t'(b) == prev_q) begin
          fresh_q[b] <= '1;
        end
      end
    end
  end

  // Sweep stage 1: read the live word and take the local counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep1_q       <= '0;
      sweep1_fresh_q <= 1'b0;
      capture1_q     <= '0;
    end else begin
      sweep1_q.valid <= 1'b1;
      sweep1_q.bank  <= live_q;
      sweep1_q.word  <= sweep_q;
      sweep1_fresh_q <= sweep_fresh;
      capture1_q     <= capture;
    end
  end

  // Sweep stage 2: register the old word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep2_q   <= '0;
      capture2_q <= '0;
      base2_q    <= '0;
    end else begin
      sweep2_q   <= sweep1_q;
      capture2_q <= capture1_q;
      base2_q    <= sweep1_fresh_q ? '0 : bank_rdata(ram_rdata, sweep1_q.bank);
    end
  end

  // Sweep stage 3: add, written back on the next tick
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep3_q <= '0;
      sum3_q   <= '0;
    end else begin
      sweep3_q <= sweep2_q;
      for (int unsigned l = 0; l < Lanes; l++) begin
        sum3_q[l] <= add_sat(base2_q[l], capture2_q[l]);
      end
    end
  end

  // Share each RAM between the sweeper and the closed reads
  // The sweeper owns the read port of the live bank. A closed read is issued two ticks
  // after its request. The one write of an earlier visit that lands on that tick is missed
  // by the RAM, so its word is taken from the sweeper instead.
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (bank_t'(b) == live_q) begin
        ram_re[b]    = !sweep_fresh;
        ram_raddr[b] = sweep_q;
      end else begin
        ram_re[b]    = read_issue && read2_q.bank == bank_t'(b);
        ram_raddr[b] = read2_q.word;
      end
      ram_we[b] = sweep3_q.valid && sweep3_q.bank == bank_t'(b);
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    vt_ram_1r1w #(
        .Width(RamWidth),
        .Depth(NumWords)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (ram_we[b]),
        .waddr_i(sweep3_q.word),
        .wdata_i(sum3_q),
        .re_i   (ram_re[b]),
        .raddr_i(ram_raddr[b]),
        .rdata_o(ram_rdata[b])
    );
  end

  // Engine counters
  assign rd_index = rd_addr_i[IndexWidth-1:0];
  assign rd_prev = rd_addr_i[IndexWidth];
  assign engine_offset = rd_index - IndexWidth'(EngineBase);

  vt_mon_engine #(
      .CountWidth(CountWidth)
  ) u_engine (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .select_i       (select_i),
      .select_engine_i(select_engine_i),
      .accept_i       (accept_i),
      .accept_engine_i(accept_engine_i),
      .cal_edge_i     (cal_edge_i),
      .strobe_i       (strobe_i),
      .read_prev_i    (rd_prev),
      .read_cal_i     (engine_offset[EngineWidth+1]),
      .read_accept_i  (engine_offset[EngineWidth]),
      .read_engine_i  (engine_offset[EngineWidth-1:0]),
      .read_count_o   (engine_count)
  );

  // Read stage 0: take the register request, else the detector's
  assign det_grant = det_req && !rd_req_i;

  always_comb begin
    read0 = '0;
    if (rd_req_i) begin
      read0.valid = 1'b1;
      read0.apb   = 1'b1;
      read0.bank  = rd_prev ? prev_q : last_q;
      if (32'(rd_index) < NumLines) begin
        read0.kind = ReadChannel;
        read0.word = word_t'(rd_index[IndexWidth-1:LaneWidth]);
        read0.lane = rd_index[LaneWidth-1:0];
      end else if (32'(engine_offset) < NumCounterWords) begin
        read0.kind = ReadEngine;
        read0.engine_count = engine_count;
      end
    end else if (det_req) begin
      read0.valid = 1'b1;
      read0.tag   = det_tag;
      read0.kind  = ReadChannel;
      read0.bank  = last_q;
      read0.word  = det_word;
    end
    read0.fresh = is_fresh(fresh_q, read0.bank, read0.word);
    read0.stale = strobe_i && read0.bank == prev_q;
  end

  // Read stages 1 to 3: carry the read, mark banks that go live meanwhile
  // A bank that goes live again within three ticks of the request no longer holds the
  // interval asked for, so such a read returns zero.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read1_q <= '0;
      read2_q <= '0;
      read3_q <= '0;
      read4_q <= '0;
      pending2_q <= '0;
      pending3_q <= '0;
      pending4_q <= '0;
    end else begin
      read1_q <= read0;
      read2_q <= read1_q;
      read2_q.stale <= read1_q.stale || (strobe_i && read1_q.bank == prev_q);
      read3_q <= read2_q;
      read3_q.stale <= read2_q.stale || (strobe_i && read2_q.bank == prev_q);
      read4_q <= read3_q;
      pending2_q <= pending;
      pending3_q <= pending2_q;
      pending4_q <= pending3_q;
    end
  end

  // Read stage 2: issue the RAM read and catch the write landing meanwhile
  assign read_issue = read2_q.valid && ram_read(read2_q.kind, read2_q.fresh, read2_q.stale);
  assign read_forward = sweep3_q.valid && sweep3_q.bank == read2_q.bank &&
      sweep3_q.word == read2_q.word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read3_forward_q <= 1'b0;
      forward3_q <= '0;
    end else begin
      read3_forward_q <= read_issue && read_forward;
      if (read_issue && read_forward) begin
        forward3_q <= sum3_q;
      end
    end
  end

  // Read stage 3: register the RAM word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_word4_q <= '0;
    end else if (!ram_read(read3_q.kind, read3_q.fresh, read3_q.stale)) begin
      closed_word4_q <= '0;
    end else if (read3_forward_q) begin
      closed_word4_q <= forward3_q;
    end else begin
      closed_word4_q <= bank_rdata(ram_rdata, read3_q.bank);
    end
  end

  // Read stage 4: add the local counts to the RAM word
  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      closed[l] = read4_q.stale ? '0 : add_sat(closed_word4_q[l], pending4_q[l]);
    end
    unique case (read4_q.kind)
      ReadChannel: answer = closed[read4_q.lane];
      ReadEngine:  answer = read4_q.engine_count;
      default:     answer = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read5_q   <= '0;
      closed5_q <= '0;
      answer5_q <= '0;
    end else begin
      read5_q.valid <= read4_q.valid;
      read5_q.apb <= read4_q.apb;
      read5_q.tag <= read4_q.tag;
      read5_q.word <= read4_q.word;
      closed5_q <= closed;
      answer5_q <= answer;
    end
  end

  // Read stage 5: answer the register block or the detector
  assign rd_ready_o = read5_q.valid && read5_q.apb;
  assign rd_data_o  = DataWidth'(answer5_q);

  vt_mon_detect #(
      .NumWords  (NumWords),
      .Lanes     (Lanes),
      .CountWidth(CountWidth),
      .TagWidth  (TagWidth)
  ) u_detect (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (detect_enable_i),
      .strobe_i      (strobe_i),
      .threshold_i   (threshold_i),
      .lock_i        (lock_i),
      .read_req_o    (det_req),
      .read_word_o   (det_word),
      .read_tag_o    (det_tag),
      .read_grant_i  (det_grant),
      .result_valid_i(read5_q.valid && !read5_q.apb),
      .result_word_i (read5_q.word),
      .result_tag_i  (read5_q.tag),
      .result_count_i(closed5_q),
      .prop_valid_o  (prop_valid_o),
      .prop_channel_o(prop_channel_o),
      .prop_ready_i  (prop_ready_i),
      .prop_count_o  (prop_count_o)
  );

  // Check the pipelines against the sweep period and each other
  `VT_ASSERT_INIT(SweepLongerThanWriteBack, NumWords > 4)
  `VT_ASSERT_INIT(CountFitsData, CountWidth <= DataWidth && LocalWidth <= CountWidth)
  `VT_ASSERT_INIT(WindowHoldsBank, NumLines + NumCounterWords <= (1 << IndexWidth))
  `VT_ASSERT_INIT(SumWordsAfterEngines, NumEngineWords == 1 << (EngineWidth + 1))
  `VT_ASSERT(RolesDistinct, live_q != last_q && live_q != prev_q && last_q != prev_q)
  `VT_ASSERT(RolesInRange,
             32'(live_q) < NumBanks && 32'(last_q) < NumBanks && 32'(prev_q) < NumBanks)
  `VT_ASSERT(ClosedReadNotLive, read_issue |-> read2_q.bank != live_q)
  `VT_ASSERT(
      ClosedReadAfterWrite,
      read3_q.valid && ram_read(read3_q.kind, read3_q.fresh, read3_q.stale
      ) |-> !(sweep3_q.valid && sweep3_q.bank == read3_q.bank && sweep3_q.word == read3_q.word))
  `VT_ASSERT(
      SweepNeverReadsPendingWrite,
      !sweep_fresh |-> !(sweep3_q.valid && sweep3_q.bank == live_q && sweep3_q.word == sweep_q))
  `VT_ASSERT(AnswerAfterFiveTicks, rd_req_i |-> ##5 rd_ready_o)
  `VT_ASSERT(AnswerOnlyWhenAsked, rd_ready_o |-> $past(rd_req_i, 5))
  `VT_COVER(ReadOnStrobe, rd_req_i && strobe_i)
  `VT_COVER(StaleRead, read_issue == 1'b0 && read2_q.stale && read2_q.kind == ReadChannel)
  `VT_COVER(ReadTakesWrittenWord, read_issue && read_forward)
  `VT_COVER(StrobesOnConsecutiveTicks, strobe_i && $past(strobe_i))
  `VT_COVER(DetectorHeldByRegisterRead, det_req && rd_req_i)

endmodule
