// Candidate buffer: read latency, SECDED correction and flags, scrub write-back and its races

module tb_bpf_cand_buffer;
  import bpf_pkg::*;

  localparam int unsigned Depth = 32;
  localparam int unsigned MaxCycles = 500_000;

  logic            clk = 1'b0;
  logic            rst_n;
  logic            wr_en;
  logic      [4:0] wr_addr;
  bpf_cand_t [1:0] wr_data;
  logic            rd_en;
  logic      [4:0] rd_addr;
  bpf_cand_t [1:0] rd_data;
  logic      [1:0] rd_corrected;
  logic      [1:0] rd_uncorrectable;
  logic      [1:0] scrub_corrected;

  always #1.134 clk = ~clk;

  bpf_cand_buffer u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .wr_en_i           (wr_en),
      .wr_addr_i         (wr_addr),
      .wr_data_i         (wr_data),
      .rd_en_i           (rd_en),
      .rd_addr_i         (rd_addr),
      .rd_data_o         (rd_data),
      .rd_corrected_o    (rd_corrected),
      .rd_uncorrectable_o(rd_uncorrectable),
      .scrub_corrected_o (scrub_corrected)
  );

  // Expected contents and the read results still to come
  typedef struct {
    int unsigned due;
    bpf_cand_t [1:0] data;
    logic [1:0] corrected;
    logic [1:0] uncorrectable;
    bit check;
  } read_t;

  bpf_cand_t   [1:0] model                  [Depth];
  bit                written                [Depth];
  read_t             reads                  [    $];
  int unsigned       now = 0;
  int unsigned       errors = 0;
  int unsigned       checks = 0;
  int unsigned       scrub_pulses = 0;
  int unsigned       both_banks_scrub = 0;
  int unsigned       corrected_seen = 0;
  int unsigned       uncorrectable_seen = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= 30) $display("error at cycle %0d: %s", now, text);
  endfunction

  function automatic bpf_cand_t random_cand();
    return bpf_cand_t'({$urandom, $urandom});
  endfunction

  function automatic void flip(int unsigned bank, int unsigned addr, int unsigned bit_index);
    if (bank == 0) u_dut.g_bank[0].u_ecc_ram.flip_bit(addr, bit_index);
    else u_dut.g_bank[1].u_ecc_ram.flip_bit(addr, bit_index);
  endfunction

  // One clock: check the outputs of this clock, then drive the inputs of this clock
  task automatic step(input logic write = 1'b0, input int unsigned write_addr = 0,
                      input logic read = 1'b0, input int unsigned read_addr = 0);
    @(negedge clk);
    now++;
    if (now > MaxCycles) $fatal(1, "FAIL tb_bpf_cand_buffer: watchdog after %0d cycles", now);

    if (reads.size() != 0 && reads[0].due == now) begin
      read_t expected;
      expected = reads.pop_front();
      checks++;
      if (!expected.check) begin
        // Random start contents, never counted
        if (rd_corrected !== 2'b00)
          fail($sformatf("read of an unwritten word corrected %b", rd_corrected));
      end else if (rd_data !== expected.data || rd_corrected !== expected.corrected ||
          rd_uncorrectable !== expected.uncorrectable) begin
        fail($sformatf(
             "read got %h %h flags %b %b, want %h %h flags %b %b",
             rd_data[1],
             rd_data[0],
             rd_corrected,
             rd_uncorrectable,
             expected.data[1],
             expected.data[0],
             expected.corrected,
             expected.uncorrectable
             ));
      end
      corrected_seen += $countones(rd_corrected);
      uncorrectable_seen += $countones(rd_uncorrectable);
    end else if (rd_corrected !== 2'b00 || rd_uncorrectable !== 2'b00) begin
      fail("error flags without a read");
    end

    // A read never meets a write of its word, as in the schedule
    rd_en   = read;
    rd_addr = 5'(read_addr);
    if (read) begin
      reads.push_back('{due: now + CB_READ_LATENCY, data: model[read_addr], corrected: 2'b00,
                      uncorrectable: 2'b00, check: written[read_addr]});
    end
    wr_en = 1'b0;
    if (write) write_now(write_addr);
  endtask

  // Turn the clock being driven into a write
  function automatic void write_now(int unsigned addr);
    wr_en = 1'b1;
    wr_addr = 5'(addr);
    wr_data = {random_cand(), random_cand()};
    model[addr] = wr_data;
    written[addr] = 1'b1;
  endfunction

  // Scrub counts, one per bank
  always @(posedge clk) begin
    if (rst_n && !$isunknown(scrub_corrected)) begin
      scrub_pulses += $countones(scrub_corrected);
      if (scrub_corrected == 2'b11) both_banks_scrub++;
    end else if (rst_n) begin
      fail("scrub_corrected unknown");
    end
  end

  // Issue a read with the flags it should return; the result is checked two clocks later
  task automatic read_flagged(int unsigned addr, logic [1:0] corrected, logic [1:0] uncorrectable);
    step(1'b0, 0, 1'b1, addr);
    reads[$].corrected = corrected;
    reads[$].uncorrectable = uncorrectable;
    for (int bank = 0; bank < 2; bank++) if (uncorrectable[bank]) reads[$].data[bank] = '0;
  endtask

  task automatic read_with_flags(int unsigned addr, logic [1:0] corrected,
                                 logic [1:0] uncorrectable);
    read_flagged(addr, corrected, uncorrectable);
    step();
    step();
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) step();
  endtask

  // Hold reads until the scrubber is about to read the given address
  task automatic wait_for_scrub_of(int unsigned addr);
    while (!(u_dut.g_bank[0].u_ecc_ram.scrub_read &&
             u_dut.g_bank[0].u_ecc_ram.scrub_addr_q == 5'(addr))) begin
      step();
    end
  endtask

  initial begin
    int unsigned address;
    int unsigned pulses;
    int unsigned bit_a;
    int unsigned bit_b;

    rst_n   = 1'b0;
    wr_en   = 1'b0;
    rd_en   = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    repeat (4) step();
    rst_n = 1'b1;

    // After reset the scrubber and live reads count nothing in the random contents
    for (int a = 0; a < Depth; a++) written[a] = 1'b0;
    idle(40);
    for (int a = 0; a < Depth; a++) step(1'b0, 0, 1'b1, a);
    idle(200);
    checks++;
    if (scrub_pulses != 0) fail($sformatf("%0d scrub corrections after reset", scrub_pulses));

    // Fill, read back, then random traffic with reads two clocks late
    for (int a = 0; a < Depth; a++) step(1'b1, a);
    for (int a = 0; a < Depth; a++) step(1'b0, 0, 1'b1, a);
    for (int n = 0; n < 20000; n++) begin
      logic write;
      logic read;
      int unsigned write_addr;
      int unsigned read_addr;
      write = ($urandom_range(3) == 0);
      read = ($urandom_range(1) == 0);
      write_addr = $urandom_range(Depth - 1);
      read_addr = $urandom_range(Depth - 1);
      if (write && read_addr == write_addr) read_addr = (read_addr + 1) % Depth;
      step(write, write_addr, read, read_addr);
    end
    idle(4);

    // Single-bit errors are corrected and flagged on a read that comes before the scrubber
    for (int n = 0; n < 200; n++) begin
      int unsigned bank;
      address = $urandom_range(Depth - 1);
      bank = $urandom_range(1);
      step(1'b1, address);
      read_flagged(address, 2'b01 << bank, 2'b00);
      flip(bank, address, $urandom_range(ECC_WORD_W - 1));
      idle(2);
      step(1'b1, address);
    end

    // Double-bit errors return zero and are flagged, in either bank or both
    for (int n = 0; n < 200; n++) begin
      logic [1:0] banks;
      address = $urandom_range(Depth - 1);
      banks   = 2'($urandom_range(1, 3));
      step(1'b1, address);
      read_flagged(address, 2'b00, banks);
      for (int bank = 0; bank < 2; bank++) begin
        if (banks[bank]) begin
          bit_a = $urandom_range(ECC_WORD_W - 1);
          bit_b = (bit_a + 1 + $urandom_range(ECC_WORD_W - 2)) % ECC_WORD_W;
          flip(bank, address, bit_a);
          flip(bank, address, bit_b);
        end
      end
      idle(2);
      step(1'b1, address);
    end

    // Scrub write-back: a flipped bit is repaired in idle clocks and counted once
    for (int n = 0; n < 64; n++) begin
      int unsigned bank;
      address = $urandom_range(Depth - 1);
      bank = $urandom_range(1);
      flip(bank, address, $urandom_range(ECC_WORD_W - 1));
      pulses = scrub_pulses;
      idle(Depth + 4);
      checks++;
      if (scrub_pulses != pulses + 1) begin
        fail($sformatf("%0d scrub corrections for one flipped bit", scrub_pulses - pulses));
      end
      read_with_flags(address, 2'b00, 2'b00);
    end

    // A word read again before it is written counts once, live or scrub
    for (int n = 0; n < 32; n++) begin
      int unsigned bank;
      address = $urandom_range(Depth - 1);
      bank = $urandom_range(1);
      step(1'b1, address);
      idle(2);
      pulses = scrub_pulses;
      read_flagged(address, 2'b01 << bank, 2'b00);
      flip(bank, address, $urandom_range(ECC_WORD_W - 1));
      read_flagged(address, 2'b00, 2'b00);
      idle(Depth + 4);
      read_with_flags(address, 2'b00, 2'b00);
      checks++;
      if (scrub_pulses != pulses) fail("scrub counted a word that a live read had counted");
    end

    // Both banks corrected on one clock count two
    for (int n = 0; n < 16; n++) begin
      address = $urandom_range(Depth - 1);
      flip(0, address, $urandom_range(ECC_WORD_W - 1));
      flip(1, address, $urandom_range(ECC_WORD_W - 1));
      pulses = scrub_pulses;
      idle(Depth + 4);
      checks++;
      if (scrub_pulses != pulses + 2) begin
        fail($sformatf("%0d scrub counts for one flip in each bank", scrub_pulses - pulses));
      end
    end
    checks++;
    if (both_banks_scrub < 16)
      fail($sformatf("both banks counted together %0d times", both_banks_scrub));

    // A write between the scrub read and its write-back wins, at each of the three clocks. A write
    // on the clock of the scrub read holds the read, which then finds the new word clean.
    for (int n = 0; n < 96; n++) begin
      int unsigned bank;
      int unsigned delay;
      address = $urandom_range(Depth - 1);
      bank = $urandom_range(1);
      delay = n % 3;
      flip(bank, address, $urandom_range(ECC_WORD_W - 1));
      wait_for_scrub_of(address);
      pulses = scrub_pulses;
      // The scrub read goes out in this clock; the live write lands 0, 1 or 2 clocks later
      if (delay == 0) begin
        write_now(address);
      end else begin
        repeat (delay - 1) step();
        step(1'b1, address);
      end
      idle(4);
      checks++;
      // A later write leaves the old word's error counted, and the newer word reads back clean
      if (delay == 0 && scrub_pulses != pulses) fail("scrub counted a read held by a live write");
      if (delay != 0 && scrub_pulses != pulses + 1) begin
        fail("scrub count lost when a live write followed it");
      end
      read_with_flags(address, 2'b00, 2'b00);
    end

    // A live write to another address in the write-back clock holds the write-back for a clock.
    // A second flip of another bit then reads as a new single-bit error, so the word was repaired.
    for (int n = 0; n < 32; n++) begin
      int unsigned other;
      address = $urandom_range(Depth - 1);
      other   = (address + 1 + $urandom_range(Depth - 2)) % Depth;
      bit_a   = $urandom_range(ECC_WORD_W - 1);
      bit_b   = (bit_a + 1 + $urandom_range(ECC_WORD_W - 2)) % ECC_WORD_W;
      flip(0, address, bit_a);
      wait_for_scrub_of(address);
      step();
      pulses = scrub_pulses;
      step(1'b1, other);
      step();
      step();
      checks++;
      if (scrub_pulses != pulses + 1) fail("scrub count lost in the clock of a live write");
      flip(0, address, bit_b);
      read_with_flags(address, 2'b01, 2'b00);
      step(1'b1, address);
      step();
    end

    // Reset in the middle of reads, then the buffer starts clean
    step(1'b0, 0, 1'b1, 3);
    rst_n = 1'b0;
    reads.delete();
    step();
    step();
    rst_n = 1'b1;
    idle(40);
    for (int a = 0; a < Depth; a++) step(1'b0, 0, 1'b1, a);
    idle(4);

    $display("%0d checks, %0d errors, %0d corrected and %0d uncorrectable reads, %0d scrub fixes",
             checks, errors, corrected_seen, uncorrectable_seen, scrub_pulses);
    if (errors == 0 && checks > 0) begin
      $display("PASS tb_bpf_cand_buffer");
      $finish;
    end else begin
      $display("FAIL tb_bpf_cand_buffer");
      $fatal(1, "tb_bpf_cand_buffer failed");
    end
  end

endmodule
