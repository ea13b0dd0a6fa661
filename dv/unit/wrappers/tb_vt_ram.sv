// RAM wrapper test, flop and macro mappings

module tb_vt_ram;

  localparam int unsigned NumBenches = 8;

  logic [NumBenches-1:0] done;
  int errors[NumBenches];

  // Flops
  tb_vt_ram_1r1w_bench #(
      .Width(16),
      .Depth(32)
  ) u_1r1w_flops (
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  // Register-file macros, 32, 64 and 128 deep
  tb_vt_ram_1r1w_bench #(
      .Width(204),
      .Depth(32)
  ) u_1r1w_rf32 (
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  tb_vt_ram_1r1w_bench #(
      .Width(70),
      .Depth(64)
  ) u_1r1w_rf64 (
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  tb_vt_ram_1r1w_bench #(
      .Width(40),
      .Depth(120)
  ) u_1r1w_rf128 (
      .done_o  (done[3]),
      .errors_o(errors[3])
  );

  // Flops
  tb_vt_ram_1rw_bench #(
      .Width(24),
      .Depth(48)
  ) u_1rw_flops (
      .done_o  (done[4]),
      .errors_o(errors[4])
  );

  // RAM macros, 128, 256 and 2048 deep
  tb_vt_ram_1rw_bench #(
      .Width(40),
      .Depth(128)
  ) u_1rw_ram128 (
      .done_o  (done[5]),
      .errors_o(errors[5])
  );

  tb_vt_ram_1rw_bench #(
      .Width(40),
      .Depth(256)
  ) u_1rw_ram256 (
      .done_o  (done[6]),
      .errors_o(errors[6])
  );

  tb_vt_ram_1rw_bench #(
      .Width(8),
      .Depth(1000)
  ) u_1rw_ram2048 (
      .done_o  (done[7]),
      .errors_o(errors[7])
  );

  tb_verdict #(
      .NumBenches(NumBenches),
      .Name      ("ram")
  ) u_verdict (
      .done_i  (done),
      .errors_i(errors)
  );

endmodule
