// Local edge counters of the rate monitor

`include "vt_assert.svh"

module vt_mon_count
  import vt_pkg::*;
#(
    parameter  int unsigned NumWords   = 73,
    parameter  int unsigned Lanes      = 8,
    parameter  int unsigned LocalWidth = 6,
    parameter  int unsigned NumBanks   = 3,
    localparam int unsigned WordWidth  = $clog2(NumWords),
    localparam int unsigned LaneWidth  = $clog2(Lanes),
    localparam int unsigned BankWidth  = $clog2(NumBanks)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic [ NumLines-1:0]                 raw_edge_i,
    input  logic                                 strobe_i,
    input  logic [BankWidth-1:0]                 live_i,
    input  logic [BankWidth-1:0]                 next_live_i,
    input  logic [WordWidth-1:0]                 sweep_word_i,
    output logic [    Lanes-1:0][LocalWidth-1:0] capture_o,
    input  logic [WordWidth-1:0]                 read_word_i,
    input  logic [BankWidth-1:0]                 read_bank_i,
    output logic [    Lanes-1:0][LocalWidth-1:0] pending_o
);

  localparam int unsigned NumSlots = NumWords * Lanes;
  localparam int unsigned LocalMax = (1 << LocalWidth) - 1;

  typedef logic [LocalWidth-1:0] local_t;
  typedef logic [BankWidth-1:0] bank_t;

  logic   [NumSlots-1:0] edges;
  logic   [NumWords-1:0] visit;
  local_t                total  [NumSlots];
  local_t                count_d[NumSlots] [NumBanks];
  local_t                count_q[NumSlots] [NumBanks];

  // Pad the channels to whole words
  always_comb begin
    edges = '0;
    edges[NumLines-1:0] = raw_edge_i;
  end

  // Decode the word under the sweeper
  always_comb begin
    for (int unsigned w = 0; w < NumWords; w++) begin
      visit[w] = sweep_word_i == WordWidth'(w);
    end
  end

  // Count into the live slot, hand it to the sweeper, clear the slot that goes live next
  // Every channel keeps one slot per bank. The slots of the two closed banks hold what the
  // sweeper had not yet collected at their strobe, and the read path adds them to the RAM
  // word, so nothing has to be drained after a strobe however close the next one comes.
  always_comb begin
    for (int unsigned c = 0; c < NumSlots; c++) begin
      total[c] = local_t'(edges[c]);
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (bank_t'(b) == live_i) begin
          total[c] += count_q[c][b];
        end
      end
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (bank_t'(b) == live_i) begin
          count_d[c][b] = visit[c/Lanes] ? '0 : total[c];
        end else if (strobe_i && bank_t'(b) == next_live_i) begin
          count_d[c][b] = '0;
        end else begin
          count_d[c][b] = count_q[c][b];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumSlots; c++) begin
        for (int unsigned b = 0; b < NumBanks; b++) begin
          count_q[c][b] <= '0;
        end
      end
    end else begin
      for (int unsigned c = 0; c < NumSlots; c++) begin
        for (int unsigned b = 0; b < NumBanks; b++) begin
          count_q[c][b] <= count_d[c][b];
        end
      end
    end
  end

  // Select the swept word and the word being read
  always_comb begin
    capture_o = '0;
    pending_o = '0;
    for (int unsigned w = 0; w < NumWords; w++) begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (visit[w]) begin
          capture_o[l] = total[w*Lanes+l];
        end
        for (int unsigned b = 0; b < NumBanks; b++) begin
          if (read_word_i == WordWidth'(w) && read_bank_i == bank_t'(b)) begin
            pending_o[l] = count_q[w*Lanes+l][b];
          end
        end
      end
    end
  end

  // Check the width against the sweep period
`ifndef SYNTHESIS
  logic wrap;

  always_comb begin
    wrap = 1'b0;
    for (int unsigned c = 0; c < NumSlots; c++) begin
      wrap |= edges[c] && total[c] == '0;
    end
  end

  `VT_ASSERT(LocalCountNeverWraps, !wrap)
`endif

  `VT_ASSERT_INIT(WidthCoversSweep, (NumWords + 1) / 2 <= LocalMax)
  `VT_ASSERT_INIT(LanesPowerOfTwo, Lanes == (1 << LaneWidth))
  `VT_ASSERT(EdgesTwoTicksApart, (raw_edge_i & $past(raw_edge_i)) == '0)
  `VT_ASSERT(SweepWordInRange, 32'(sweep_word_i) < NumWords)
  `VT_ASSERT(ReadWordInRange, 32'(read_word_i) < NumWords)
  `VT_ASSERT(NextLiveIsClosed, next_live_i != live_i)

endmodule
