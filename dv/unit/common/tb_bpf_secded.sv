// SECDED encoder and decoder over every single and double error position

module tb_bpf_secded;

  localparam int unsigned CodeWidth = 72;

  logic        [63:0] data;
  logic        [71:0] code;
  logic        [71:0] error_mask;
  logic        [63:0] decoded;
  logic               single_err;
  logic               double_err;

  int unsigned        errors = 0;
  int unsigned        checks = 0;

  bpf_secded_enc u_enc (
      .data_i(data),
      .code_o(code)
  );

  bpf_secded_dec u_dec (
      .code_i      (code ^ error_mask),
      .data_o      (decoded),
      .single_err_o(single_err),
      .double_err_o(double_err)
  );

  task automatic check(input string what, input logic [63:0] want_data, input logic want_single,
                       input logic want_double);
    checks++;
    if (decoded !== want_data || single_err !== want_single || double_err !== want_double) begin
      errors++;
      if (errors <= 20) begin
        $display("error: %s data %016h mask %018h: got %016h single %b double %b", what, data,
                 error_mask, decoded, single_err, double_err);
      end
    end
  endtask

  task automatic check_word(input logic [63:0] word);
    data = word;
    error_mask = '0;
    #1;

    // Systematic layout and clean decode
    checks++;
    if (code[63:0] !== word) begin
      errors++;
      $display("error: data field of code %018h differs from data %016h", code, word);
    end
    check("clean", word, 1'b0, 1'b0);

    // Every single-bit error
    for (int i = 0; i < CodeWidth; i++) begin
      error_mask = '0;
      error_mask[i] = 1'b1;
      #1;
      check("single", word, 1'b1, 1'b0);
    end

    // Every double-bit error
    for (int i = 0; i < CodeWidth; i++) begin
      for (int j = i + 1; j < CodeWidth; j++) begin
        error_mask = '0;
        error_mask[i] = 1'b1;
        error_mask[j] = 1'b1;
        #1;
        checks++;
        if (single_err !== 1'b0 || double_err !== 1'b1) begin
          errors++;
          if (errors <= 20) begin
            $display("error: double data %016h bits %0d %0d: single %b double %b", word, i, j,
                     single_err, double_err);
          end
        end
      end
    end
  endtask

  initial begin
    int unsigned words;

    if (!$value$plusargs("words=%d", words)) begin
      words = 16;
    end

    check_word('0);
    check_word('1);
    for (int unsigned n = 0; n < words; n++) begin
      check_word({$urandom, $urandom});
    end

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("PASS bpf_secded");
      $finish;
    end else begin
      $display("FAIL bpf_secded");
      $fatal(1, "bpf_secded failed");
    end
  end

endmodule
