// SpaceWire credit checks

module vt_spw_credit_check
  import vt_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        nchar_take_i,
    input spw_status_t status_i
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
    end
  end

endmodule
