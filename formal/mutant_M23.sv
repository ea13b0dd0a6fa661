// Stream register harness for the equivalence proof of mutant M23

module mutant_M23
  import vt_pkg::*;
#(
    localparam int unsigned Streams = 2,
    localparam int unsigned BeatIndexWidth = $clog2(RecBeats)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    output logic  [Streams-1:0]                     advance_o,
    input  logic  [Streams-1:0]                     load_i,
    input  beat_t [Streams-1:0]                     beat_data_i,
    output logic  [Streams-1:0][BeatIndexWidth-1:0] beat_o,
    output logic  [Streams-1:0]                     last_beat_o,
    output beat_t [Streams-1:0]                     tdata_o,
    output logic  [Streams-1:0]                     tvalid_n_o,
    input  logic  [Streams-1:0]                     tready_i,
    output logic  [Streams-1:0]                     tlast_o
);

  localparam int unsigned StreamBeats[Streams] = '{MsgBeats, RecBeats};

  // Reset on the first tick, and whenever the input asks
  logic powered_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) powered_q <= 1'b1;

  assign rst_n = rst_ni && powered_q;

  // Build the register of the message and of the record stream
  // tvalid leaves inverted, so that the compare of tlast and tdata takes it from the register
  // in both copies rather than from a shared cut point.
  for (genvar stream = 0; stream < Streams; stream++) begin : gen_stream
    localparam int unsigned Beats = StreamBeats[stream];
    localparam int unsigned IndexWidth = $clog2(Beats);

    logic  [IndexWidth-1:0] beat;
    beat_t                  tdata;
    logic                   tvalid;
    logic                   tlast;

    vt_evt_out #(
        .Beats(Beats)
    ) u_out (
        .clk_i      (clk_i),
        .rst_ni     (rst_n),
        .advance_o  (advance_o[stream]),
        .load_i     (load_i[stream]),
        .beat_data_i(beat_data_i[stream]),
        .beat_o     (beat),
        .last_beat_o(last_beat_o[stream]),
        .tdata_o    (tdata),
        .tvalid_o   (tvalid),
        .tready_i   (tready_i[stream]),
        .tlast_o    (tlast)
    );

    // Show tdata and tlast only with tvalid, as an AXI4-Stream receiver samples them
    assign beat_o[stream]     = BeatIndexWidth'(beat);
    assign tvalid_n_o[stream] = !tvalid;
    assign tdata_o[stream]    = tvalid ? tdata : '0;
    assign tlast_o[stream]    = tvalid && tlast;
  end

endmodule
