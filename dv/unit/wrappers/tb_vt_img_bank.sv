// Image bank wrapper test

module tb_vt_img_bank;

  localparam int unsigned NumBenches = 6;

  logic [NumBenches-1:0] done;
  int errors[NumBenches];

  // Control words, held and look-ahead active views
  tb_vt_img_bank_bench #(
      .NumWords   (4),
      .Width      (32),
      .BaseAddr   (9'h024),
      .DefinedBits(32'h8f3c_0ff5),
      .ResetValue (32'h0a30_0c05),
      .ActiveNext (1'b0),
      .Stream     (0)
  ) u_held (
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  tb_vt_img_bank_bench #(
      .NumWords   (4),
      .Width      (32),
      .BaseAddr   (9'h024),
      .DefinedBits(32'h8f3c_0ff5),
      .ResetValue (32'h0a30_0c05),
      .ActiveNext (1'b1),
      .Stream     (1)
  ) u_next (
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  // Shield map words, read in the same tick
  tb_vt_img_bank_bench #(
      .NumWords      (12),
      .Width         (39),
      .BaseAddr      (9'h180),
      .ResetValue    (39'h51_2345_6789),
      .ReadRegistered(1'b0),
      .Copies        (1),
      .Stream        (2)
  ) u_map (
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  // Single words, one at address 0
  tb_vt_img_bank_bench #(
      .NumWords   (1),
      .Width      (32),
      .BaseAddr   (9'h003),
      .DefinedBits(32'h0007_f0f1),
      .ResetValue (32'h0006_0001),
      .ActiveNext (1'b1),
      .Stream     (3)
  ) u_single_next (
      .done_o  (done[3]),
      .errors_o(errors[3])
  );

  tb_vt_img_bank_bench #(
      .NumWords      (1),
      .Width         (8),
      .BaseAddr      (9'h000),
      .DefinedBits   (8'hb7),
      .ResetValue    (8'h81),
      .ReadRegistered(1'b0),
      .Stream        (4)
  ) u_single_held (
      .done_o  (done[4]),
      .errors_o(errors[4])
  );

  // Five words ending at the last image address
  tb_vt_img_bank_bench #(
      .NumWords      (5),
      .Width         (39),
      .BaseAddr      (9'h1fb),
      .DefinedBits   (39'h7f_0fff_fffe),
      .ResetValue    (39'h40_0000_0002),
      .ActiveNext    (1'b1),
      .ReadRegistered(1'b0),
      .Stream        (5)
  ) u_top_next (
      .done_o  (done[5]),
      .errors_o(errors[5])
  );

  tb_verdict #(
      .NumBenches(NumBenches),
      .Name      ("image bank")
  ) u_verdict (
      .done_i  (done),
      .errors_i(errors)
  );

endmodule
