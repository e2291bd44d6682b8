// CRC-32 word update against the C reference

module tb_bpf_crc32;

  import "DPI-C" function int crc32_ref_selftest();
  import "DPI-C" function int unsigned crc32_ref_word(
    input int unsigned crc,
    input longint unsigned word
  );
  import "DPI-C" function void crc32_ref_stream_reset();
  import "DPI-C" function void crc32_ref_stream_push(input longint unsigned word);
  import "DPI-C" function int unsigned crc32_ref_stream_crc();

  logic [31:0] crc_in;
  logic [63:0] word;
  logic [31:0] crc_out;

  int unsigned lengths[7] = '{1, 2, 3, 8, 62, 64, 257};
  int unsigned errors = 0;
  int unsigned checks = 0;

  bpf_crc32_64 u_dut (
      .crc_i (crc_in),
      .data_i(word),
      .crc_o (crc_out)
  );

  task automatic expect_equal(input string what, input logic [31:0] got, input logic [31:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      if (errors <= 20) begin
        $display("error: %s: got %08h want %08h", what, got, want);
      end
    end
  endtask

  task automatic run_stream(input int unsigned length);
    logic [31:0] crc;
    logic [31:0] ref_crc;

    crc = 32'hFFFF_FFFF;
    ref_crc = 32'hFFFF_FFFF;
    crc32_ref_stream_reset();
    for (int unsigned n = 0; n < length; n++) begin
      crc_in = crc;
      word   = {$urandom, $urandom};
      #1;
      ref_crc = crc32_ref_word(ref_crc, word);
      crc32_ref_stream_push(word);
      expect_equal($sformatf("length %0d word %0d register", length, n), crc_out, ref_crc);
      crc = crc_out;
    end
    expect_equal($sformatf("length %0d final", length), ~crc, crc32_ref_stream_crc());
  endtask

  initial begin
    int unsigned streams;

    if (!$value$plusargs("streams=%d", streams)) begin
      streams = 4;
    end

    // Reference check value
    checks++;
    if (crc32_ref_selftest() != 1) begin
      errors++;
      $display("error: C reference fails the 123456789 check value");
    end

    // "12345678" packed little-endian, zlib.crc32 gives 9ae0daaf
    crc_in = 32'hFFFF_FFFF;
    word   = 64'h3837_3635_3433_3231;
    #1;
    expect_equal("ascii 12345678", ~crc_out, 32'h9AE0_DAAF);

    // Random streams of several lengths
    for (int unsigned s = 0; s < streams; s++) begin
      foreach (lengths[i]) begin
        run_stream(lengths[i]);
      end
    end

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("PASS bpf_crc32");
      $finish;
    end else begin
      $display("FAIL bpf_crc32");
      $fatal(1, "bpf_crc32 failed");
    end
  end

endmodule
