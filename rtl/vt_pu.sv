// Pile-up flags

`include "vt_assert.svh"

module vt_pu
  import vt_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  cfg_bus_t                      cfg_i,
    output code_t                         cfg_rdata_o,
    input  logic                          accept_i,
    input  logic       [ WindowWidth-1:0] window_len_i,
    input  logic                          pile_req_i,
    input  logic       [    NumTiles-1:0] tile_edge_i,
    input  cal_sum_t                      accept_sum_i,
    input  logic       [CalSpanWidth-1:0] peak_span_i,
    output logic                          pile_done_o,
    output pile_info_t                    pile_info_o,
    output img_flags_t                    upset_o
);

  localparam int unsigned GapWidth = PreWindowWidth + 1;
  localparam logic [GapWidth-1:0] GapMax = GapWidth'(1 << PreWindowWidth);
  localparam int unsigned EdgeRingDepth = 32;
  localparam int unsigned EdgeRegStages = EdgeToAccept - EdgeRingDepth;
  localparam int unsigned EdgePtrWidth = $clog2(EdgeRingDepth);
  localparam logic [EdgePtrWidth-1:0] EdgePtrPrimed = EdgePtrWidth'(EdgeRingDepth - 2);
  localparam pu_ctrl_t DefinedCtrl = '{reserved: '0, pre_window: '1};

  // Control word
  pu_ctrl_t                                     ctrl_active;
  img_flags_t                                   ctrl_disagree;

  // Tile edges in accept time
  logic       [ EdgePtrWidth-1:0]               edge_ptr_q;
  logic       [ EdgePtrWidth-1:0]               edge_read_ptr;
  logic                                         edge_primed_q;
  logic                                         edge_valid_q;
  logic       [     NumTiles-1:0]               edge_rdata;
  logic       [EdgeRegStages-1:0][NumTiles-1:0] edge_delay_q;
  logic       [     NumTiles-1:0]               late_edge;

  // Window state
  logic [GapWidth-1:0] gap_d, gap_q;
  logic open_d, open_q;
  logic [WindowWidth-1:0] remaining_d, remaining_q;
  logic last_tick;
  logic done_d, done_q;
  logic pre_flag_d, pre_flag_q;
  logic in_flag_d, in_flag_q;
  logic [PileCountWidth-1:0] in_count_d, in_count_q;
  logic [NumTiles-1:0] late_tiles_d, late_tiles_q;

  // Energy peak
  logic [CalSpanWidth-1:0] span_left_d, span_left_q;
  cal_sum_t energy_d, energy_q;
  logic energy_higher;

  // Hold the control images
  vt_img_bank #(
      .NumWords   (1),
      .BaseAddr   (ImgPuCtrl),
      .DefinedBits(DefinedCtrl),
      .ResetValue (DefaultPuCtrl)
  ) u_ctrl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .other_rdata_i('0),
      .cfg_rdata_o  (cfg_rdata_o),
      .active_o     (ctrl_active),
      .disagree_o   (ctrl_disagree)
  );

  // Register the copy disagreement of every image
  img_flags_t upset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upset_q <= '0;
    end else begin
      upset_q <= ctrl_disagree;
    end
  end

  assign upset_o = upset_q;

  // Delay tile edges to accept time through a ring and a short register chain. Every tick
  // reads the slot that the next tick overwrites, so a word leaves the ring EdgeRingDepth ticks
  // after it went in. Reads start once the ring has been filled after reset, and the chain
  // carries zeros until then.
  assign edge_read_ptr = edge_ptr_q + 1'b1;

  vt_ram_1r1w #(
      .Width(NumTiles),
      .Depth(EdgeRingDepth)
  ) u_edge_ring (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (1'b1),
      .waddr_i(edge_ptr_q),
      .wdata_i(tile_edge_i),
      .re_i   (edge_primed_q),
      .raddr_i(edge_read_ptr),
      .rdata_o(edge_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_ptr_q    <= '0;
      edge_primed_q <= 1'b0;
      edge_valid_q  <= 1'b0;
      edge_delay_q  <= '0;
    end else begin
      edge_ptr_q      <= edge_ptr_q + 1'b1;
      edge_primed_q   <= edge_primed_q || (edge_ptr_q == EdgePtrPrimed);
      edge_valid_q    <= edge_primed_q;
      edge_delay_q[0] <= edge_valid_q ? edge_rdata : '0;
      for (int unsigned stage = 1; stage < EdgeRegStages; stage++) begin
        edge_delay_q[stage] <= edge_delay_q[stage-1];
      end
    end
  end

  assign late_edge = edge_delay_q[EdgeRegStages-1];

  // Count ticks since the last request
  assign gap_d = pile_req_i ? GapWidth'(1) : ((gap_q == GapMax) ? GapMax : gap_q + 1'b1);

  // Track the window and collect its flags
  assign last_tick = open_q && (remaining_q == '0);

  always_comb begin
    open_d       = open_q;
    remaining_d  = remaining_q;
    pre_flag_d   = pre_flag_q;
    in_flag_d    = in_flag_q;
    in_count_d   = in_count_q;
    late_tiles_d = late_tiles_q;
    done_d       = last_tick;

    if (accept_i) begin
      open_d       = 1'b1;
      remaining_d  = window_len_i - WindowWidth'(2);
      pre_flag_d   = gap_q <= GapWidth'(ctrl_active.pre_window);
      in_flag_d    = 1'b0;
      in_count_d   = '0;
      late_tiles_d = '0;
    end else if (open_q) begin
      open_d = !last_tick;
      if (!last_tick) begin
        remaining_d = remaining_q - 1'b1;
      end
      in_flag_d    = in_flag_q || pile_req_i;
      late_tiles_d = late_tiles_q | late_edge;
      in_count_d   = in_count_q + PileCountWidth'(pile_req_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q        <= GapMax;
      open_q       <= 1'b0;
      remaining_q  <= '0;
      done_q       <= 1'b0;
      pre_flag_q   <= 1'b0;
      in_flag_q    <= 1'b0;
      in_count_q   <= '0;
      late_tiles_q <= '0;
    end else begin
      gap_q        <= gap_d;
      open_q       <= open_d;
      remaining_q  <= remaining_d;
      done_q       <= done_d;
      pre_flag_q   <= pre_flag_d;
      in_flag_q    <= in_flag_d;
      in_count_q   <= in_count_d;
      late_tiles_q <= late_tiles_d;
    end
  end

  // Track the peak moving sum over the span that starts on the accept
  assign energy_higher = accept_sum_i > energy_q;

  always_comb begin
    span_left_d = span_left_q;
    energy_d    = energy_q;
    if (accept_i) begin
      span_left_d = peak_span_i;
      energy_d    = accept_sum_i;
    end else if (span_left_q != '0) begin
      span_left_d = span_left_q - 1'b1;
      if (energy_higher) begin
        energy_d = accept_sum_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_left_q <= '0;
      energy_q    <= '0;
    end else begin
      span_left_q <= span_left_d;
      energy_q    <= energy_d;
    end
  end

  // Hold the result from the done strobe until the next accept
  assign pile_done_o = done_q;
  assign pile_info_o.energy = energy_q;
  assign pile_info_o.pre_flag = pre_flag_q;
  assign pile_info_o.in_flag = in_flag_q;
  assign pile_info_o.in_count = in_count_q;
  assign pile_info_o.late_tiles = late_tiles_q;

  // Unused reserved bits
  logic unused_ctrl;
  assign unused_ctrl = ^ctrl_active.reserved;

  `VT_ASSERT_INIT(EdgeRegStagesLegal, EdgeToAccept > EdgeRingDepth)
  `VT_ASSERT_INIT(SpanInsideWindow, (1 << CalSpanWidth) <= MinWindow)

  // Check the accepts against the window
  `VT_ASSERT(AcceptOutsideWindow, accept_i |-> !open_q)
  `VT_ASSERT(AcceptCarriesRequest, accept_i |-> pile_req_i)
  `VT_ASSERT(WindowLengthLegal, accept_i |-> window_len_i >= WindowWidth'(MinWindow))
  `VT_ASSERT(DoneAfterWindow, pile_done_o |-> !open_q)
  `VT_ASSERT(CountFlagAgree, pile_done_o |-> (pile_info_o.in_flag == (pile_info_o.in_count != '0)))
  `VT_ASSERT(GapNeverZero, gap_q != '0)

  // A window holds at most 65,534 request ticks, so the count cannot reach its ceiling
  `VT_ASSERT(CountNoWrap, open_q |-> in_count_q != '1)

  // The span ends before the window closes, so the record sees the whole peak
  `VT_ASSERT(SpanEndsInWindow, span_left_q != '0 |-> open_q)
  `VT_ASSERT(SpanDoneAtRecord, pile_done_o |-> span_left_q == '0)

  `VT_COVER(AcceptOnDone, accept_i && pile_done_o)
  `VT_COVER(PreFlagSet, pile_done_o && pile_info_o.pre_flag)
  `VT_COVER(LateTileSeen, pile_done_o && pile_info_o.late_tiles != '0)
  `VT_COVER(PeakOnLastSpanTick, span_left_q == CalSpanWidth'(1) && energy_higher)

endmodule
