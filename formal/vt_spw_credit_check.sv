// SpaceWire credit checks

module vt_spw_credit_check
  import vt_pkg::*;
#(
    localparam int unsigned LevelWidth = $clog2(SpwRxQueueDepth + 1)
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         nchar_take_i,
    input spw_status_t                  status_i,
    input logic                         queue_push_i,
    input logic                         queue_full_i,
    input logic        [LevelWidth-1:0] queue_level_i
);

  localparam spw_credit_t MaxCredit = spw_credit_t'(SpwMaxCredit);

  // Check the credits on every tick out of reset
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      TakeWithCredit : assert (!nchar_take_i || status_i.tx_credit != '0);
      TakeOnlyInRun : assert (!nchar_take_i || status_i.state == SpwRun);
      TxCreditBounded : assert (status_i.tx_credit <= MaxCredit);
      RxCreditBounded : assert (status_i.rx_credit <= MaxCredit);
      RunCreditBounded : assert (status_i.state != SpwRun || status_i.tx_credit <= MaxCredit);
      QueueNoOverflow : assert (!queue_push_i || !queue_full_i);
      QueueBounded : assert (32'(queue_level_i) <= SpwRxQueueDepth);
    end
  end

endmodule
