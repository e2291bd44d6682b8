// Event buffer: scrub corrections against the delivered halves and the lane's writes

module tb_bpf_event_buffer;
  import bpf_pkg::*;

  localparam int unsigned Depth = 128;
  localparam int unsigned Rounds = 8;

  logic              clk = 1'b0;
  logic              rst_n;
  logic              write;
  logic        [6:0] write_addr;
  bpf_word_t         write_data;
  logic              read;
  logic        [6:0] read_addr;
  logic        [1:0] delivered_half;
  bpf_word_t         read_data;
  logic              read_corrected;
  logic              read_uncorrectable;
  logic              scrub_corrected;

  // Address of the scrubber's next read, from the rule that a write to it holds the read
  int unsigned       scrub_addr = 0;
  int unsigned       pulses = 0;
  int unsigned       errors = 0;
  int unsigned       checks = 0;

  always #1.134 clk = ~clk;

  bpf_event_buffer u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .write_i             (write),
      .write_addr_i        (write_addr),
      .write_data_i        (write_data),
      .read_i              (read),
      .read_addr_i         (read_addr),
      .delivered_half_i    (delivered_half),
      .read_data_o         (read_data),
      .read_corrected_o    (read_corrected),
      .read_uncorrectable_o(read_uncorrectable),
      .scrub_corrected_o   (scrub_corrected)
  );

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("error at %0t: %s", $time, text);
  endfunction

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (scrub_corrected === 1'b1) pulses++;
      if (read_corrected === 1'b1 || read_uncorrectable === 1'b1) fail("flags without a read");
    end
  end

  // One clock out of reset, with a write if asked. There are no live reads, so the scrubber reads
  // on every clock except one on which the write is at its address.
  task automatic step(input bit do_write = 1'b0, input int unsigned addr = 0);
    @(negedge clk);
    checks++;
    if (32'(u_dut.u_ecc_ram.scrub_addr_q) != scrub_addr) begin
      fail($sformatf("scrubber at %0d, want %0d", u_dut.u_ecc_ram.scrub_addr_q, scrub_addr));
    end
    rst_n = 1'b1;
    write = do_write;
    write_addr = 7'(addr);
    write_data = {$urandom, $urandom};
    if (!(do_write && addr == scrub_addr)) scrub_addr = (scrub_addr + 1) % Depth;
  endtask

  // Plant a single-bit error in a word, let the scrubber read it and the lane write the word
  // write_delay clocks later (never when negative), then count the scrub corrections
  task automatic scrub_case(input int unsigned addr, input int write_delay, input bit counts);
    int unsigned start;

    u_dut.u_ecc_ram.flip_bit(addr, $urandom_range(ECC_WORD_W - 1));
    while (scrub_addr != addr) step();
    start = pulses;
    if (write_delay < 0) begin
      step();
    end else begin
      repeat (write_delay) step();
      step(1'b1, addr);
    end
    repeat (8) step();
    checks++;
    if (pulses - start != 32'(counts)) begin
      fail($sformatf(
           "word %0h, write %0d clocks after the scrub read, half %b: %0d counts, want %0d",
           addr,
           write_delay,
           delivered_half,
           pulses - start,
           counts
           ));
    end
  endtask

  initial begin
    rst_n = 1'b0;
    write = 1'b0;
    read = 1'b0;
    read_addr = '0;
    write_addr = '0;
    write_data = '0;
    delivered_half = 2'b00;
    repeat (4) @(negedge clk);

    // Every row of both halves written
    for (int unsigned half = 0; half < 2; half++) begin
      for (int unsigned row = 0; row < PAYLOAD_WORDS; row++) step(1'b1, half * 64 + row);
    end

    // One delivered half at a time. In it an error counts unless the lane writes the word on the
    // clock of the scrub read, which holds the read, or on the next clock, when the word read
    // belonged to the previous frame.
    for (int unsigned half = 0; half < 2; half++) begin
      delivered_half = 2'b01 << half;
      repeat (4) step();
      for (int unsigned n = 0; n < Rounds; n++) begin
        int unsigned delivered_word;
        int unsigned other_word;

        delivered_word = half * 64 + $urandom_range(PAYLOAD_WORDS - 1);
        other_word = (1 - half) * 64 + $urandom_range(PAYLOAD_WORDS - 1);
        scrub_case(delivered_word, -1, 1'b1);
        scrub_case(delivered_word, 0, 1'b0);
        scrub_case(delivered_word, 1, 1'b0);
        scrub_case(delivered_word, 2, 1'b1);
        scrub_case(other_word, -1, 1'b0);
      end
    end

    $display("%0d checks, %0d errors, %0d scrub corrections", checks, errors, pulses);
    if (errors == 0 && checks > 0) begin
      $display("PASS tb_bpf_event_buffer");
      $finish;
    end else begin
      $display("FAIL tb_bpf_event_buffer");
      $fatal(1, "tb_bpf_event_buffer failed");
    end
  end

endmodule
