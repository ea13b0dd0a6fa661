// SEC-DED encoder and decoder test

module tb_vt_secded;

  localparam int unsigned DataWidth = 32;
  localparam int unsigned CheckWidth = 7;
  localparam int unsigned CodeWidth = DataWidth + CheckWidth;
  localparam int unsigned NumRandomWords = 300;

  logic        [ DataWidth-1:0] enc_data;
  logic        [ CodeWidth-1:0] enc_code;
  logic        [ CodeWidth-1:0] dec_code;
  logic        [ DataWidth-1:0] dec_data;
  logic                         dec_single;
  logic                         dec_double;

  logic        [CheckWidth-1:0] column          [DataWidth];
  int                           errors;
  int unsigned                  singles_checked;
  int unsigned                  doubles_checked;

  vt_secded_enc u_enc (
      .data_i(enc_data),
      .code_o(enc_code)
  );

  vt_secded_dec u_dec (
      .code_i  (dec_code),
      .data_o  (dec_data),
      .single_o(dec_single),
      .double_o(dec_double)
  );

  // Build the matrix from its rule, the weight-3 values in ascending order
  function automatic void build_matrix();
    int unsigned next = 0;
    for (int unsigned value = 0; value < (1 << CheckWidth) && next < DataWidth; value++) begin
      if ($countones(value) == 3) begin
        column[next] = CheckWidth'(value);
        next++;
      end
    end
  endfunction

  function automatic logic [CodeWidth-1:0] encode(logic [DataWidth-1:0] data);
    logic [CheckWidth-1:0] check = '0;
    for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
      if (data[bit_index]) check ^= column[bit_index];
    end
    return {check, data};
  endfunction

  task automatic expect_decode(logic [CodeWidth-1:0] code, logic [DataWidth-1:0] data, logic single,
                               logic double, string what);
    dec_code = code;
    #1;
    if (dec_single !== single || dec_double !== double || (!double && dec_data !== data)) begin
      errors++;
      if (errors < 20) begin
        $error("%s: code %h gives data %h single %b double %b, expected %h %b %b", what, code,
               dec_data, dec_single, dec_double, data, single, double);
      end
    end
  endtask

  task automatic check_word(logic [DataWidth-1:0] data);
    logic [CodeWidth-1:0] code;

    // Encode
    code = encode(data);
    enc_data = data;
    #1;
    if (enc_code !== code) begin
      errors++;
      $error("encoder: data %h gives %h, expected %h", data, enc_code, code);
    end

    // Decode clean, every single error, every double error
    expect_decode(code, data, 1'b0, 1'b0, "clean");
    for (int unsigned first = 0; first < CodeWidth; first++) begin
      expect_decode(code ^ (CodeWidth'(1) << first), data, 1'b1, 1'b0, "single");
      singles_checked++;
      for (int unsigned second = first + 1; second < CodeWidth; second++) begin
        expect_decode(code ^ (CodeWidth'(1) << first) ^ (CodeWidth'(1) << second), data, 1'b0, 1'b1,
                      "double");
        doubles_checked++;
      end
    end
  endtask

  initial begin
    errors = 0;
    singles_checked = 0;
    doubles_checked = 0;
    build_matrix();

    // Check corner words, then random ones
    check_word('0);
    check_word('1);
    check_word(32'hAAAA_AAAA);
    check_word(32'h5555_5555);
    for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
      check_word(DataWidth'(1) << bit_index);
    end
    $display("corner words: %0d single and %0d double errors checked, %0d failures",
             singles_checked, doubles_checked, errors);
    for (int unsigned word = 0; word < NumRandomWords; word++) begin
      check_word($urandom);
      if ((word + 1) % 100 == 0) begin
        $display("random words: %0d done, %0d failures", word + 1, errors);
      end
    end

    $display("%0d single and %0d double errors checked", singles_checked, doubles_checked);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "secded test failed");
    end
    $finish;
  end

endmodule
