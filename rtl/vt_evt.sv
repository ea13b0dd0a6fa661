// Accept messages and summary records

`include "vt_assert.svh"

module vt_evt
  import vt_pkg::*;
#(
    localparam int unsigned LevelWidth = 4
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          accept_i,
    input  accept_info_t                  accept_info_i,
    input  epoch_t                        epoch_i,
    input  time_t                         time_i,
    input  logic                          pile_done_i,
    input  pile_info_t                    pile_info_i,
    output beat_t                         acc_tdata_o,
    output logic                          acc_tvalid_o,
    input  logic                          acc_tready_i,
    output logic                          acc_tlast_o,
    output beat_t                         rec_tdata_o,
    output logic                          rec_tvalid_o,
    input  logic                          rec_tready_i,
    output logic                          rec_tlast_o,
    output logic                          fifo_full_o,
    output seq_t                          seq_o,
    output logic         [LevelWidth-1:0] msg_level_o,
    output logic         [LevelWidth-1:0] rec_level_o,
    input  route_t                        route_i,
    input  logic                          spw_enable_i,
    output logic                          spw_msg_valid_o,
    output msg_beats_t                    spw_msg_o,
    output logic                          spw_msg_again_o,
    input  logic                          spw_start_i,
    input  logic                          spw_sent_i,
    input  logic                          spw_finish_i,
    input  logic                          spw_rewind_i,
    output logic                          spw_abandon_o
);

  localparam int unsigned MsgLevelWidth = $clog2(MsgDepth + 1);
  localparam int unsigned RecLevelWidth = $clog2(RecDepth + 1);
  localparam int unsigned MsgBeatWidth = (MsgBeats > 1) ? $clog2(MsgBeats) : 1;
  localparam int unsigned RecBeatWidth = (RecBeats > 1) ? $clog2(RecBeats) : 1;
  localparam int unsigned TileSplit = 64;

  // First beat of a message, second beat of a record
  typedef struct packed {
    cond_t   cond;
    mode_t   mode;
    engine_t engine;
    epoch_t  epoch;
    seq_t    seq;
  } head_beat_t;

  // Third beat of a record
  typedef struct packed {
    logic [PileCountWidth-1:0] in_count;
    logic [3:0]                zero_47_44;
    logic [MaxPairs-1:0]       stale_layers;
    logic [3:0]                zero_31_28;
    logic                      in_flag;
    logic                      pre_flag;
    logic                      ecc_err;
    logic                      cno;
    logic                      zero_23;
    logic [MultWidth-1:0]      mult;
    logic [MaxTowers-1:0]      tower;
  } summary_beat_t;

  // Third beat of a message, eighth beat of a record
  typedef struct packed {
    logic [11:0]            zero_63_52;
    cal_sum_t               energy;
    logic                   cal_down;
    logic sample;
    filter_class_e          filter_class;
    logic [WindowWidth-1:0] window_len;
    logic [MaxTowers-1:0]   tower_read;
  } readout_beat_t;

  // Readout fields of an accept
  // They sit above the head in both queue entries, so that the sequence number keeps its
  // place there.
  typedef struct packed {
    logic                   cal_down;
    logic sample;
    filter_class_e          filter_class;
    logic [WindowWidth-1:0] window_len;
    tower_set_t             tower_read;
  } readout_t;

  typedef enum logic [MsgBeatWidth-1:0] {
    MsgBeatHead    = 2'd0,
    MsgBeatTime    = 2'd1,
    MsgBeatReadout = 2'd2
  } msg_beat_e;

  typedef struct packed {
    readout_t   readout;
    head_beat_t head;
    time_t      accept_time;
  } msg_entry_t;

  typedef enum logic [RecBeatWidth-1:0] {
    RecBeatTime    = 3'd0,
    RecBeatHead    = 3'd1,
    RecBeatSummary = 3'd2,
    RecBeatPairs   = 3'd3,
    RecBeatTiles   = 3'd4,
    RecBeatMixed   = 3'd5,
    RecBeatLate    = 3'd6,
    RecBeatReadout = 3'd7
  } rec_beat_e;

  // Fields latched at the accept
  typedef struct packed {
    readout_t                               readout;
    head_beat_t                             head;
    time_t                                  accept_time;
    logic                                   ecc_err;
    logic [NumTowers-1:0]                   tower;
    logic [NumTowers-1:0][PairIdxWidth-1:0] first_pair;
    logic [NumTiles-1:0]                    tile_lo;
    logic [MultWidth-1:0]                   mult;
    logic                                   cno;
    logic [NumPairs-1:0]                    stale_layers;
  } event_t;

  typedef struct packed {
    event_t     event_fields;
    pile_info_t pile;
  } rec_entry_t;

  // Lay out the three beats of a message
  function automatic msg_beats_t msg_beats(msg_entry_t entry);
    msg_beats_t beats;
    beats[MsgBeatHead]    = beat_t'(entry.head);
    beats[MsgBeatTime]    = entry.accept_time;
    beats[MsgBeatReadout] = beat_t'(readout_beat(entry.readout, '0));
    return beats;
  endfunction

  // Widen the readout fields to their beat, the message's with no energy
  function automatic readout_beat_t readout_beat(readout_t readout, cal_sum_t energy);
    readout_beat_t beat;
    beat                           = '0;
    beat.energy                    = energy;
    beat.cal_down                  = readout.cal_down;
    beat.sample                    = readout.sample;
    beat.filter_class              = readout.filter_class;
    beat.window_len                = readout.window_len;
    beat.tower_read[NumTowers-1:0] = readout.tower_read;
    return beat;
  endfunction

  localparam int unsigned HeadWidth = $bits(head_beat_t);
  localparam int unsigned SummaryWidth = $bits(summary_beat_t);
  localparam int unsigned ReadoutBeatWidth = $bits(readout_beat_t);
  localparam int unsigned MsgWidth = $bits(msg_entry_t);
  localparam int unsigned RecWidth = $bits(rec_entry_t);

  seq_t seq_q;
  head_beat_t accept_head;
  readout_t accept_readout;
  msg_entry_t msg_wdata;
  msg_entry_t msg_head;
  msg_entry_t spw_head;
  logic [MsgBeatWidth-1:0] msg_beat;
  beat_t msg_beat_data;
  msg_beats_t msg_head_beats;
  logic msg_full;
  logic [MsgLevelWidth-1:0] msg_level;

  event_t pending_q;
  logic pending_valid_q;
  rec_entry_t rec_wdata;
  rec_entry_t rec_head;
  logic [RecBeatWidth-1:0] rec_beat;
  beat_t rec_beat_data;
  logic rec_full;
  logic [RecLevelWidth-1:0] rec_level;

  logic [MaxTowers-1:0][PairIdxWidth-1:0] first_pair_field;
  logic [MaxTiles-1:0] tile_lo_field;
  logic [MaxTiles-1:0] late_field;
  summary_beat_t summary;
  readout_beat_t rec_readout;

  // Number the accepts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else if (accept_i) begin
      seq_q <= seq_q + 1'b1;
    end
  end

  always_comb begin
    accept_head.cond   = accept_info_i.ctx.cond;
    accept_head.mode   = accept_info_i.mode;
    accept_head.engine = accept_info_i.engine;
    accept_head.epoch  = epoch_i;
    accept_head.seq    = seq_q;
  end

  always_comb begin
    accept_readout.cal_down     = accept_info_i.ctx.cal_down;
    accept_readout.sample       = accept_info_i.sample;
    accept_readout.filter_class = accept_info_i.filter_class;
    accept_readout.window_len   = accept_info_i.window_len;
    accept_readout.tower_read   = accept_info_i.tower_read;
  end

  // Queue the message on the accept
  always_comb begin
    msg_wdata.readout     = accept_readout;
    msg_wdata.head        = accept_head;
    msg_wdata.accept_time = time_i;
  end

  vt_evt_msg #(
      .Width(MsgWidth),
      .Depth(MsgDepth),
      .Beats(MsgBeats)
  ) u_msg (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (accept_i),
      .wdata_i       (msg_wdata),
      .route_i       (route_i),
      .head_o        (msg_head),
      .beat_o        (msg_beat),
      .beat_data_i   (msg_beat_data),
      .tdata_o       (acc_tdata_o),
      .tvalid_o      (acc_tvalid_o),
      .tready_i      (acc_tready_i),
      .tlast_o       (acc_tlast_o),
      .link_enable_i (spw_enable_i),
      .link_valid_o  (spw_msg_valid_o),
      .link_head_o   (spw_head),
      .link_again_o  (spw_msg_again_o),
      .link_start_i  (spw_start_i),
      .link_sent_i   (spw_sent_i),
      .link_finish_i (spw_finish_i),
      .link_rewind_i (spw_rewind_i),
      .link_abandon_o(spw_abandon_o),
      .full_o        (msg_full),
      .level_o       (msg_level)
  );

  // Format the message beats for both ports
  assign msg_head_beats = msg_beats(msg_head);
  assign spw_msg_o      = msg_beats(spw_head);

  always_comb begin
    case (msg_beat_e'(msg_beat))
      MsgBeatHead, MsgBeatTime, MsgBeatReadout: msg_beat_data = msg_head_beats[msg_beat];
      default: msg_beat_data = '0;
    endcase
  end

  // Hold the event while its window is open
  // Windows never overlap, so one event at most waits for its pile-up result. A new accept
  // on the done tick replaces it on the same edge that pushes the record.
  always_ff @(posedge clk_i) begin
    if (accept_i) begin
      pending_q.readout      <= accept_readout;
      pending_q.head         <= accept_head;
      pending_q.accept_time  <= time_i;
      pending_q.ecc_err      <= accept_info_i.ecc_err;
      pending_q.tower        <= accept_info_i.ctx.tower;
      pending_q.first_pair   <= accept_info_i.ctx.first_pair;
      pending_q.tile_lo      <= accept_info_i.ctx.tile_lo;
      pending_q.mult         <= accept_info_i.ctx.mult;
      pending_q.cno          <= accept_info_i.ctx.cno;
      pending_q.stale_layers <= accept_info_i.ctx.stale_layers;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_valid_q <= 1'b0;
    end else if (accept_i || pile_done_i) begin
      pending_valid_q <= accept_i;
    end
  end

  // Queue the record when the window closes
  always_comb begin
    rec_wdata.event_fields = pending_q;
    rec_wdata.pile         = pile_info_i;
  end

  vt_evt_stream #(
      .Width(RecWidth),
      .Depth(RecDepth),
      .Beats(RecBeats)
  ) u_rec (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .reserve_i(accept_i),
      .push_i(pile_done_i),
      .wdata_i(rec_wdata),
      .head_o(rec_head),
      .beat_o(rec_beat),
      .beat_data_i(rec_beat_data),
      .tdata_o(rec_tdata_o),
      .tvalid_o(rec_tvalid_o),
      .tready_i(rec_tready_i),
      .tlast_o(rec_tlast_o),
      .full_o(rec_full),
      .level_o(rec_level)
  );

  // Widen the build-sized fields
  always_comb begin
    first_pair_field = '0;
    for (int unsigned t = 0; t < NumTowers; t++) begin
      first_pair_field[t] = rec_head.event_fields.first_pair[t];
    end
    tile_lo_field               = '0;
    tile_lo_field[NumTiles-1:0] = rec_head.event_fields.tile_lo;
    late_field                  = '0;
    late_field[NumTiles-1:0]    = rec_head.pile.late_tiles;
  end

  always_comb begin
    summary                            = '0;
    summary.in_count                   = rec_head.pile.in_count;
    summary.stale_layers[NumPairs-1:0] = rec_head.event_fields.stale_layers;
    summary.in_flag                    = rec_head.pile.in_flag;
    summary.pre_flag                   = rec_head.pile.pre_flag;
    summary.ecc_err                    = rec_head.event_fields.ecc_err;
    summary.cno                        = rec_head.event_fields.cno;
    summary.mult                       = rec_head.event_fields.mult;
    summary.tower[NumTowers-1:0]       = rec_head.event_fields.tower;
  end

  assign rec_readout = readout_beat(rec_head.event_fields.readout, rec_head.pile.energy);

  // Format the record beats
  always_comb begin
    case (rec_beat_e'(rec_beat))
      RecBeatTime: rec_beat_data = rec_head.event_fields.accept_time;
      RecBeatHead: rec_beat_data = beat_t'(rec_head.event_fields.head);
      RecBeatSummary: rec_beat_data = beat_t'(summary);
      RecBeatPairs: rec_beat_data = beat_t'(first_pair_field);
      RecBeatTiles: rec_beat_data = tile_lo_field[TileSplit-1:0];
      RecBeatMixed:
      rec_beat_data = {late_field[MaxTiles-TileSplit-1:0], tile_lo_field[MaxTiles-1:TileSplit]};
      RecBeatLate: rec_beat_data = late_field[MaxTiles-1:MaxTiles-TileSplit];
      RecBeatReadout: rec_beat_data = beat_t'(rec_readout);
      default: rec_beat_data = '0;
    endcase
  end

  assign fifo_full_o = msg_full || rec_full;
  assign seq_o       = seq_q;

  always_comb begin
    msg_level_o                    = '0;
    msg_level_o[MsgLevelWidth-1:0] = msg_level;
    rec_level_o                    = '0;
    rec_level_o[RecLevelWidth-1:0] = rec_level;
  end

  `VT_ASSERT_INIT(
      BeatsFitWidth,
      SummaryWidth == BeatWidth && HeadWidth == BeatWidth && ReadoutBeatWidth == BeatWidth)
  `VT_ASSERT_INIT(MessageBeatsNamed, MsgBeats == 3)
  `VT_ASSERT_INIT(LevelsFitPort, MsgLevelWidth <= LevelWidth && RecLevelWidth <= LevelWidth)

  // Check the event flow
  `VT_ASSERT(DoneOnlyWhenPending, pile_done_i |-> pending_valid_q)
  `VT_ASSERT(AcceptOnlyWhenIdle, accept_i |-> !pending_valid_q || pile_done_i)
  `VT_ASSERT(AcceptOnlyWithRoom, accept_i |-> !fifo_full_o)
  `VT_ASSERT(SequenceAdvances, accept_i |=> seq_o == $past(seq_o) + 1'b1)
  `VT_ASSERT(AcceptWindowLegal, accept_i |-> accept_info_i.window_len >= WindowWidth'(MinWindow))
  `VT_COVER(AcceptOnDoneTick, accept_i && pile_done_i)
  `VT_COVER(BothStreamsStalled, acc_tvalid_o && !acc_tready_i && rec_tvalid_o && !rec_tready_i)

endmodule
