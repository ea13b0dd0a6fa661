// Engine and sum primitive counters

`include "vt_assert.svh"

module vt_mon_engine
  import vt_pkg::*;
#(
    parameter int unsigned CountWidth = CounterWidth
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      select_i,
    input  engine_t                   select_engine_i,
    input  logic                      accept_i,
    input  engine_t                   accept_engine_i,
    input  logic    [NumCalPrims-1:0] cal_edge_i,
    input  logic                      strobe_i,
    input  logic                      read_prev_i,
    input  logic                      read_cal_i,
    input  logic                      read_accept_i,
    input  engine_t                   read_engine_i,
    output logic    [ CountWidth-1:0] read_count_o
);

  localparam int unsigned NumKinds = 2;
  localparam int unsigned KindSelect = 0;
  localparam int unsigned KindAccept = 1;

  typedef logic [CountWidth-1:0] count_t;

  logic   [           NumKinds-1:0][NumEngines-1:0] increment;
  count_t                                           total     [   NumKinds] [NumEngines];
  count_t                                           live_q    [   NumKinds] [NumEngines];
  count_t                                           last_q    [   NumKinds] [NumEngines];
  count_t                                           prev_q    [   NumKinds] [NumEngines];
  count_t                                           cal_total [NumCalPrims];
  count_t                                           cal_live_q[NumCalPrims];
  count_t                                           cal_last_q[NumCalPrims];
  count_t                                           cal_prev_q[NumCalPrims];
  logic   [$clog2(NumCalPrims)-1:0]                 read_prim;

  // Decode this tick's engines
  always_comb begin
    for (int unsigned e = 0; e < NumEngines; e++) begin
      increment[KindSelect][e] = select_i && select_engine_i == engine_t'(e);
      increment[KindAccept][e] = accept_i && accept_engine_i == engine_t'(e);
    end
  end

  // Count with saturation, close the interval on the strobe
  always_comb begin
    for (int unsigned k = 0; k < NumKinds; k++) begin
      for (int unsigned e = 0; e < NumEngines; e++) begin
        total[k][e] = (increment[k][e] && live_q[k][e] != '1) ? live_q[k][e] + 1'b1 : live_q[k][e];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < NumKinds; k++) begin
        for (int unsigned e = 0; e < NumEngines; e++) begin
          live_q[k][e] <= '0;
          last_q[k][e] <= '0;
          prev_q[k][e] <= '0;
        end
      end
    end else begin
      for (int unsigned k = 0; k < NumKinds; k++) begin
        for (int unsigned e = 0; e < NumEngines; e++) begin
          if (strobe_i) begin
            live_q[k][e] <= '0;
            last_q[k][e] <= total[k][e];
            prev_q[k][e] <= last_q[k][e];
          end else begin
            live_q[k][e] <= total[k][e];
          end
        end
      end
    end
  end

  // Count the sum primitive edges the same way
  always_comb begin
    for (int unsigned p = 0; p < NumCalPrims; p++) begin
      cal_total[p] = (cal_edge_i[p] && cal_live_q[p] != '1) ? cal_live_q[p] + 1'b1 : cal_live_q[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < NumCalPrims; p++) begin
        cal_live_q[p] <= '0;
        cal_last_q[p] <= '0;
        cal_prev_q[p] <= '0;
      end
    end else begin
      for (int unsigned p = 0; p < NumCalPrims; p++) begin
        if (strobe_i) begin
          cal_live_q[p] <= '0;
          cal_last_q[p] <= cal_total[p];
          cal_prev_q[p] <= cal_last_q[p];
        end else begin
          cal_live_q[p] <= cal_total[p];
        end
      end
    end
  end

  // Select a closed count
  assign read_prim = read_engine_i[$clog2(NumCalPrims)-1:0];

  always_comb begin
    if (read_cal_i) begin
      read_count_o = read_prev_i ? cal_prev_q[read_prim] : cal_last_q[read_prim];
    end else if (read_prev_i) begin
      read_count_o = prev_q[read_accept_i][read_engine_i];
    end else begin
      read_count_o = last_q[read_accept_i][read_engine_i];
    end
  end

  `VT_ASSERT(SelectEngineKnown, select_i |-> !$isunknown(select_engine_i))
  `VT_ASSERT(AcceptEngineKnown, accept_i |-> !$isunknown(accept_engine_i))
  `VT_COVER(SelectOnStrobe, select_i && strobe_i)
  `VT_COVER(AcceptOnStrobe, accept_i && strobe_i)
  `VT_COVER(CalEdgeOnStrobe, cal_edge_i != '0 && strobe_i)

endmodule
