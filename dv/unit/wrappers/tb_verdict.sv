// Wrapper test verdict

module tb_verdict #(
    parameter int unsigned NumBenches = 1,
    parameter string Name = "wrapper"
) (
    input logic [NumBenches-1:0] done_i,
    input int errors_i[NumBenches]
);

  // Sum the benches' errors once every bench is done
  initial begin
    int total;
    wait (&done_i);
    total = 0;
    foreach (errors_i[bench]) total += errors_i[bench];
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", total);
      $fatal(1, "%s test failed", Name);
    end
    $finish;
  end

endmodule
