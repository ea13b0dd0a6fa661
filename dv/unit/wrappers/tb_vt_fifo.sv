// FIFO wrapper test

module tb_vt_fifo;

  localparam int unsigned NumBenches = 4;

  logic [NumBenches-1:0] done;
  int errors[NumBenches];

  tb_vt_fifo_bench #(
      .Depth(1)
  ) u_depth1 (
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  tb_vt_fifo_bench #(
      .Depth(4)
  ) u_depth4 (
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  tb_vt_fifo_bench #(
      .Depth(5)
  ) u_depth5 (
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  tb_vt_fifo_bench #(
      .Depth(8)
  ) u_depth8 (
      .done_o  (done[3]),
      .errors_o(errors[3])
  );

  tb_verdict #(
      .NumBenches(NumBenches),
      .Name      ("fifo")
  ) u_verdict (
      .done_i  (done),
      .errors_i(errors)
  );

endmodule
