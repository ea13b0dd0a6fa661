// Engine selection and accept counters

`include "vt_assert.svh"

module vt_mon_engine
  import vt_pkg::*;
#(
    parameter int unsigned CountWidth = CounterWidth
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     select_i,
    input  engine_t                  select_engine_i,
    input  logic                     accept_i,
    input  engine_t                  accept_engine_i,
    input  logic                     strobe_i,
    input  logic                     read_prev_i,
    input  logic                     read_accept_i,
    input  engine_t                  read_engine_i,
    output logic    [CountWidth-1:0] read_count_o
);

  localparam int unsigned NumKinds = 2;
  localparam int unsigned KindSelect = 0;
  localparam int unsigned KindAccept = 1;

  typedef logic [CountWidth-1:0] count_t;

  logic   [NumKinds-1:0][NumEngines-1:0] increment;
  count_t                                total     [NumKinds][NumEngines];
  count_t                                live_q    [NumKinds][NumEngines];
  count_t                                last_q    [NumKinds][NumEngines];
  count_t                                prev_q    [NumKinds][NumEngines];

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

  // Select a closed count
  always_comb begin
    if (read_prev_i) begin
      read_count_o = prev_q[read_accept_i][read_engine_i];
    end else begin
      read_count_o = last_q[read_accept_i][read_engine_i];
    end
  end

  `VT_ASSERT(SelectEngineKnown, select_i |-> !$isunknown(select_engine_i))
  `VT_ASSERT(AcceptEngineKnown, accept_i |-> !$isunknown(accept_engine_i))
  `VT_COVER(SelectOnStrobe, select_i && strobe_i)
  `VT_COVER(AcceptOnStrobe, accept_i && strobe_i)

endmodule
