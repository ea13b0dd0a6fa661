// Calorimeter energy sum

`include "vt_assert.svh"

module vt_cal
  import vt_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           async_rst_ni,
    input  logic                           cal_clk_i,
    input  logic                           cal_rst_ni,
    input  cal_sum_t                       cal_sum_i,
    input  logic                           cal_par_i,
    input  logic                           cal_valid_i,
    input  cfg_bus_t                       cfg_i,
    output code_t                          cfg_rdata_o,
    output img_flags_t                     upset_o,
    output cal_prim_t                      cal_prim_o,
    output logic       [  NumCalPrims-1:0] mon_edge_o,
    output cal_sum_t                       accept_sum_o,
    output logic       [ CalSpanWidth-1:0] peak_span_o,
    output logic                           link_up_o,
    output cal_sum_t                       sum_o,
    output logic       [CalErrorWidth-1:0] bad_count_o,
    output logic       [CalErrorWidth-1:0] loss_count_o,
    output logic                           event_o
);

  localparam int unsigned QueueWidth = CalSumWidth + 1;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned DelayDepth = MaxDelay + 1;
  localparam int unsigned GapWidth = CalTimeoutWidth + 1;
  localparam int unsigned PairWidth = CalSumWidth + 1;
  localparam int unsigned TotalWidth = CalSumWidth + 2;

  // Ticks after the aligned tick on which the link state and the moving sum are registered
  localparam int unsigned LinkTick = CalEventTick;
  localparam int unsigned SumTick = 8;
  localparam int unsigned LinkStages = PrimOutTick - 1 - LinkTick;
  localparam int unsigned SumStages = AcceptTick - SumTick;
  localparam int unsigned StatusLinkStage = CalStatusTick - LinkTick - 1;
  localparam int unsigned StatusSumStage = CalStatusTick - SumTick - 1;

  // The gap saturates one above the largest timeout, so every timeout can see it expire
  localparam logic [GapWidth-1:0] GapMax = GapWidth'(1 << CalTimeoutWidth);

  localparam cal_ctrl_t DefinedCtrl = '{
      peak_span: '1,
      timeout: '1,
      reserved_15: 1'b0,
      stretch: '1,
      delay: '1,
      reserved_2: '0,
      samples_less_one: '1
  };

  localparam cal_ctrl_t DefaultCtrl = cal_ctrl_t'(DefaultCalCtrl);

  // Queue entry as it moves along the delay line
  typedef struct packed {
    logic      valid;
    cal_word_t word;
  } cal_entry_t;

  typedef logic [CalMaxSamples-1:0][CalSumWidth-1:0] cal_history_t;

  // Hold the sum words
  cal_threshold_t threshold;
  cal_ctrl_t      ctrl;
  code_t          threshold_rdata;
  img_flags_t     threshold_disagree;
  img_flags_t     ctrl_disagree;

  vt_img_bank #(
      .NumWords      (1),
      .BaseAddr      (ImgCalThreshold),
      .DefinedBits   ('1),
      .ResetValue    (DefaultCalThreshold),
      .ReadRegistered(1'b0)
  ) u_threshold (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .other_rdata_i('0),
      .cfg_rdata_o  (threshold_rdata),
      .active_o     (threshold),
      .disagree_o   (threshold_disagree)
  );

  vt_img_bank #(
      .NumWords   (1),
      .BaseAddr   (ImgCalCtrl),
      .DefinedBits(DefinedCtrl),
      .ResetValue (DefaultCalCtrl)
  ) u_ctrl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .other_rdata_i(threshold_rdata),
      .cfg_rdata_o  (cfg_rdata_o),
      .active_o     (ctrl),
      .disagree_o   (ctrl_disagree)
  );

  // Register the copy disagreement of every image
  img_flags_t upset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upset_q <= '0;
    end else begin
      upset_q <= threshold_disagree | ctrl_disagree;
    end
  end

  assign upset_o = upset_q;
  assign peak_span_o = ctrl.peak_span;

  // Register the sample in the calorimeter domain
  logic                  port_rst_n;
  logic                  port_valid;
  logic [QueueWidth-1:0] port_data;

  vt_cal_port u_port (
      .clk_i   (cal_clk_i),
      .rst_ni  (port_rst_n),
      .sum_i   (cal_sum_i),
      .parity_i(cal_par_i),
      .valid_i (cal_valid_i),
      .valid_o (port_valid),
      .data_o  (port_data)
  );

  // Cross into the trigger domain
  logic                  queue_valid;
  logic [QueueWidth-1:0] queue_data;
  logic                  queue_mark;

  vt_cdc_fifo #(
      .Width(QueueWidth),
      .Depth(QueueDepth)
  ) u_queue (
      .wr_clk_i  (cal_clk_i),
      .wr_rst_ni (cal_rst_ni),
      .wr_valid_i(port_valid),
      .wr_data_i (port_data),
      .wr_rst_no (port_rst_n),
      .rd_clk_i  (clk_i),
      .rd_rst_ni (async_rst_ni),
      .rd_valid_o(queue_valid),
      .rd_data_o (queue_data),
      .rd_mark_o (queue_mark)
  );

  // Take the queue output into the line
  cal_entry_t queue_entry;

  always_comb begin
    queue_entry = '0;
    if (queue_valid) begin
      queue_entry.valid = 1'b1;
      queue_entry.word = '{
          mark: queue_mark,
          parity: queue_data[CalSumWidth],
          sum: queue_data[CalSumWidth-1:0]
      };
    end
  end

  // Find a switch that changed the delay, on the tick after it
  // The line is cleared one tick late, so the tap is blanked on that tick and every entry
  // but the one taken from the queue on the switch tick is dropped. The samples lost are
  // exactly those captured up to the tick before the switch that had not reached the tap.
  logic                  switch_q;
  logic [DelayWidth-1:0] delay_prev_q;
  logic                  restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_q     <= 1'b0;
      delay_prev_q <= DefaultCtrl.delay;
    end else begin
      switch_q     <= cfg_i.commit || cfg_i.restore;
      delay_prev_q <= ctrl.delay;
    end
  end

  assign restart = switch_q && ctrl.delay != delay_prev_q;

  // Delay the stream and read the tap of aligned tick a on a+2
  cal_entry_t [DelayDepth-1:0] delay_line_q;
  cal_entry_t                  tap;
  logic       [DelayDepth-2:0] line_valid;

  assign tap = delay_line_q[ctrl.delay];

  always_comb begin
    for (int unsigned stage = 0; stage < DelayDepth - 1; stage++) begin
      line_valid[stage] = delay_line_q[stage].valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_line_q <= '0;
    end else begin
      delay_line_q[0] <= queue_entry;
      for (int unsigned stage = 1; stage < DelayDepth; stage++) begin
        delay_line_q[stage].valid <= delay_line_q[stage-1].valid && !restart;
        delay_line_q[stage].word  <= delay_line_q[stage-1].word;
      end
    end
  end

  // Check the delayed sample
  // Stage registers are named by the tick after the aligned tick on which they hold it.
  cal_entry_t stream_s3_q;
  logic       stream_bad;
  logic       new_s4_q;
  logic       bad_s4_q;
  cal_sum_t   sum_s4_q;

  assign stream_bad = stream_s3_q.valid &&
      (stream_s3_q.word.mark || !(^{stream_s3_q.word.parity, stream_s3_q.word.sum}));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_s3_q <= '0;
      new_s4_q    <= 1'b0;
      bad_s4_q    <= 1'b0;
      sum_s4_q    <= '0;
    end else begin
      stream_s3_q.valid <= tap.valid && !restart;
      stream_s3_q.word  <= tap.word;
      new_s4_q          <= stream_s3_q.valid;
      bad_s4_q          <= stream_bad;
      sum_s4_q          <= stream_s3_q.word.sum;
    end
  end

  // Count the ticks since the latest delayed sample
  logic     [GapWidth-1:0] gap_q;
  logic                    arrived_q;
  logic                    new_s5_q;
  logic                    bad_s5_q;
  cal_sum_t                sum_s5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q     <= GapMax;
      arrived_q <= 1'b0;
      new_s5_q  <= 1'b0;
      bad_s5_q  <= 1'b0;
      sum_s5_q  <= '0;
    end else begin
      if (new_s4_q) begin
        gap_q <= '0;
      end else if (gap_q != GapMax) begin
        gap_q <= gap_q + 1'b1;
      end
      arrived_q <= arrived_q || new_s4_q;
      new_s5_q  <= new_s4_q;
      bad_s5_q  <= bad_s4_q;
      sum_s5_q  <= sum_s4_q;
    end
  end

  // Judge the link and fill the history
  logic link_up;
  logic up_q;
  logic loss_q;
  logic bad_q;
  cal_sum_t last_good_d, last_good_q;
  cal_history_t history_d, history_q;

  assign link_up = arrived_q && gap_q <= GapWidth'(ctrl.timeout);

  always_comb begin
    last_good_d = last_good_q;
    history_d   = history_q;
    if (!link_up) begin
      last_good_d = '0;
      history_d   = '0;
    end else if (new_s5_q) begin
      history_d = {history_q[CalMaxSamples-2:0], bad_s5_q ? last_good_q : sum_s5_q};
      if (!bad_s5_q) begin
        last_good_d = sum_s5_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q        <= 1'b0;
      loss_q      <= 1'b0;
      bad_q       <= 1'b0;
      last_good_q <= '0;
      history_q   <= '0;
    end else begin
      up_q        <= link_up;
      loss_q      <= up_q && !link_up;
      bad_q       <= bad_s5_q;
      last_good_q <= last_good_d;
      history_q   <= history_d;
    end
  end

  assign event_o = bad_q || loss_q;

  // Count bad samples and link losses
  logic [CalErrorWidth-1:0] bad_count_q;
  logic [CalErrorWidth-1:0] loss_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bad_count_q  <= '0;
      loss_count_q <= '0;
    end else begin
      if (bad_q && bad_count_q != '1) begin
        bad_count_q <= bad_count_q + 1'b1;
      end
      if (loss_q && loss_count_q != '1) begin
        loss_count_q <= loss_count_q + 1'b1;
      end
    end
  end

  assign bad_count_o  = bad_count_q;
  assign loss_count_o = loss_count_q;

  // Add the latest K entries in two steps
  cal_history_t                  picked;
  logic         [ PairWidth-1:0] pair_low_q;
  logic         [ PairWidth-1:0] pair_high_q;
  logic         [TotalWidth-1:0] total;
  cal_sum_t                      sum_q;

  always_comb begin
    for (int unsigned entry = 0; entry < CalMaxSamples; entry++) begin
      picked[entry] = (entry <= int'(ctrl.samples_less_one)) ? history_q[entry] : '0;
    end
  end

  assign total = TotalWidth'(pair_low_q) + TotalWidth'(pair_high_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_low_q  <= '0;
      pair_high_q <= '0;
      sum_q       <= '0;
    end else begin
      pair_low_q <= PairWidth'(picked[0]) + PairWidth'(picked[1]);
      pair_high_q <= PairWidth'(picked[2]) + PairWidth'(picked[3]);
      sum_q <= (total > TotalWidth'(CalSumMax)) ? cal_sum_t'(CalSumMax) : total[CalSumWidth-1:0];
    end
  end

  // Compare against the thresholds
  logic [NumCalPrims-1:0] level_q;
  cal_sum_t [NumCalPrims-1:0] limit;

  assign limit = {threshold.high, threshold.low};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else begin
      for (int unsigned prim = 0; prim < NumCalPrims; prim++) begin
        level_q[prim] <= limit[prim] != '0 && sum_q >= limit[prim];
      end
    end
  end

  // Find leading edges and stretch them as a shield channel does
  // The line compares the old age with S - 1, which equals comparing the new age with S
  // and keeps the increment off the path.
  logic                   stretch_on;
  age_t                   stretch_last;
  logic [NumCalPrims-1:0] leading;
  logic [NumCalPrims-1:0] level_prev_q;
  logic [NumCalPrims-1:0] line_q;
  logic [NumCalPrims-1:0] edge_q;
  age_t [NumCalPrims-1:0] age_q;

  assign stretch_on   = ctrl.stretch != '0;
  assign stretch_last = age_t'(ctrl.stretch) - 1'b1;
  assign leading      = level_q & ~level_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_prev_q <= '0;
      line_q       <= '0;
      edge_q       <= '0;
      age_q        <= {NumCalPrims{age_t'(AgeMax)}};
    end else begin
      level_prev_q <= level_q;
      edge_q       <= leading;
      for (int unsigned prim = 0; prim < NumCalPrims; prim++) begin
        line_q[prim] <= stretch_on && (leading[prim] || age_q[prim] < stretch_last);
        if (leading[prim]) begin
          age_q[prim] <= '0;
        end else if (age_q[prim] != age_t'(AgeMax)) begin
          age_q[prim] <= age_q[prim] + 1'b1;
        end
      end
    end
  end

  assign mon_edge_o = edge_q;

  // Delay the link state and the sum to their output ticks
  logic      [LinkStages-1:0] link_delay_q;
  cal_sum_t  [ SumStages-1:0] sum_delay_q;
  cal_prim_t                  prim_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_delay_q <= '0;
      sum_delay_q  <= '0;
      prim_q       <= '{link_down: 1'b1, high: 1'b0, low: 1'b0};
    end else begin
      link_delay_q <= {link_delay_q[LinkStages-2:0], up_q};
      sum_delay_q  <= {sum_delay_q[SumStages-2:0], sum_q};
      prim_q       <= '{link_down: !link_delay_q[LinkStages-1], high: line_q[1], low: line_q[0]};
    end
  end

  assign cal_prim_o   = prim_q;
  assign link_up_o    = link_delay_q[StatusLinkStage];
  assign sum_o        = sum_delay_q[StatusSumStage];
  assign accept_sum_o = sum_delay_q[SumStages-1];

  // Unused reserved bits
  logic unused_ctrl;
  assign unused_ctrl = ^{ctrl.reserved_15, ctrl.reserved_2};

  `VT_ASSERT_INIT(StagesFit,
                  LinkStages >= 2 && StatusLinkStage < LinkStages && StatusSumStage < SumStages)
  `VT_ASSERT_INIT(HistoryFits, CalMaxSamples == 4)

  // Check the link, the history and the sum
  `VT_ASSERT(DownClearsHistory, !up_q |-> history_q == '0 && last_good_q == '0)
  `VT_ASSERT(SampleRaisesLink, new_s5_q |=> up_q)
  `VT_ASSERT(LossFollowsUp, loss_q |-> !up_q && $past(up_q))
  `VT_ASSERT(SumZeroWhileDown, !link_delay_q[SumTick-LinkTick-1] |-> sum_q == '0)
  `VT_ASSERT(LevelOffWhileDown, !link_delay_q[SumTick-LinkTick] |-> level_q == '0)
  `VT_ASSERT(NoEdgeWhileDown, !link_delay_q[SumTick-LinkTick+1] |-> edge_q == '0)
  `VT_ASSERT(EdgeRestartsAge, (edge_q & ~{age_q[1] == '0, age_q[0] == '0}) == '0)
  `VT_ASSERT(RestartBlanksTap, $past(restart) |-> !stream_s3_q.valid)

  // Check the counts
  `VT_ASSERT(BadCountRises, bad_count_q >= $past(bad_count_q))
  `VT_ASSERT(LossCountRises, loss_count_q >= $past(loss_count_q))
  `VT_ASSERT(EventCounted, $past(bad_q) && $past(bad_count_q) != '1 |-> bad_count_q != $past
                           (bad_count_q))

  `VT_ASSERT(OutputsKnown, !$isunknown({cal_prim_o, mon_edge_o, accept_sum_o, peak_span_o,
                                        link_up_o, sum_o, bad_count_o, loss_count_o, event_o,
                                        cfg_rdata_o, upset_o}))

  `VT_COVER(EdgeLow, mon_edge_o[0])
  `VT_COVER(EdgeHigh, mon_edge_o[1])
  `VT_COVER(BadSample, bad_q)
  `VT_COVER(MarkedSample, stream_s3_q.valid && stream_s3_q.word.mark)
  `VT_COVER(LinkLoss, loss_q)
  `VT_COVER(SumSaturated, total > TotalWidth'(CalSumMax))
  `VT_COVER(DelayRestart, restart)
  `VT_COVER(RestartDropsSample, restart && line_valid != '0)
  `VT_COVER(StretchOverLoss, cal_prim_o.link_down && (cal_prim_o.low || cal_prim_o.high))

endmodule
