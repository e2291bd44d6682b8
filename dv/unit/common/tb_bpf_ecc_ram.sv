// Protected RAM: two instances on shared controls against a model of the counting rules

module tb_bpf_ecc_ram #(
    parameter int unsigned DEPTH   = 8,
    parameter int unsigned LATENCY = 2
);
  import bpf_secded_pkg::*;

  localparam int unsigned Rams = 2;
  localparam int unsigned AddrWidth = $clog2(DEPTH);

  typedef logic [DataWidth-1:0] data_t;
  typedef logic [CodeWidth-1:0] code_t;
  typedef logic [AddrWidth-1:0] addr_t;

  logic  clk = 1'b0;
  logic  rst_n;
  logic  write;
  addr_t write_addr;
  data_t write_data        [Rams];
  logic  read;
  addr_t read_addr;
  logic  scrub_grant;
  logic  read_valid        [Rams];
  data_t read_data         [Rams];
  logic  read_corrected    [Rams];
  logic  read_uncorrectable[Rams];
  logic  scrub_corrected   [Rams];

  always #1.134 clk = ~clk;

  for (genvar ram = 0; ram < Rams; ram++) begin : g_ram
    bpf_ecc_ram #(
        .DEPTH       (DEPTH),
        .READ_LATENCY(LATENCY)
    ) u_dut (
        .clk_i               (clk),
        .rst_ni              (rst_n),
        .write_i             (write),
        .write_addr_i        (write_addr),
        .write_data_i        (write_data[ram]),
        .read_i              (read),
        .read_addr_i         (read_addr),
        .scrub_grant_i       (scrub_grant),
        .read_valid_o        (read_valid[ram]),
        .read_data_o         (read_data[ram]),
        .read_corrected_o    (read_corrected[ram]),
        .read_uncorrectable_o(read_uncorrectable[ram]),
        .scrub_corrected_o   (scrub_corrected[ram])
    );
  end

  function automatic code_t stored_word(int unsigned ram, int unsigned addr);
    return (ram == 0) ? g_ram[0].u_dut.u_ram.mem_q[addr] : g_ram[1].u_dut.u_ram.mem_q[addr];
  endfunction

  function automatic void flip_word(int unsigned ram, int unsigned addr, int unsigned bit_index);
    if (ram == 0) g_ram[0].u_dut.flip_bit(addr, bit_index);
    else g_ram[1].u_dut.flip_bit(addr, bit_index);
  endfunction

  function automatic void store_word(int unsigned ram, int unsigned addr, code_t code);
    if (ram == 0) g_ram[0].u_dut.u_ram.mem_q[addr] = code;
    else g_ram[1].u_dut.u_ram.mem_q[addr] = code;
  endfunction

  // Codeword from the parity-check matrix
  function automatic code_t encode(data_t data);
    logic [CheckWidth-1:0] check;

    check = '0;
    for (int unsigned i = 0; i < DataWidth; i++) begin
      if (data[i]) check ^= Columns[i];
    end
    return {check, data};
  endfunction

  // Model of every word: contents known, written since reset, data, flipped bits, counted since
  // written
  typedef struct {
    bit          known;
    bit          written;
    data_t       data;
    code_t       code;
    int unsigned flips;
    bit          counted;
  } word_t;

  typedef struct {
    bit    live;
    bit    check_data;
    data_t data;
    bit    check_uncorrectable;
    bit    corrected;
    bit    uncorrectable;
    bit    scrub_corrected;
  } result_t;

  typedef struct {
    int unsigned due;
    result_t     result[Rams];
  } pending_t;

  word_t       model                 [Rams] [DEPTH];
  pending_t    pending               [   $];
  int unsigned scrub_addr = 0;
  int unsigned now = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned live_counts = 0;
  int unsigned scrub_counts = 0;
  int unsigned repeat_reads = 0;
  int unsigned double_reads = 0;
  int unsigned double_scrubs = 0;
  int unsigned both_on_one_clock = 0;
  int unsigned write_races = 0;
  int unsigned repairs = 0;
  int unsigned writebacks = 0;
  int unsigned last_scrub_hit        [Rams] [DEPTH];
  code_t       planted               [Rams] [DEPTH];

  function automatic void fail(string text);
    errors++;
    if (errors <= 30) $display("error at cycle %0d: %s", now, text);
  endfunction

  // A read of one word as the counting rule has it
  function automatic result_t model_read(int unsigned ram, int unsigned addr, bit live);
    result_t result;
    bit      count;

    result = '{default: '0};
    result.live = live;
    count = model[ram][addr].written && model[ram][addr].flips == 1 && !model[ram][addr].counted;
    if (model[ram][addr].written && model[ram][addr].flips == 1 && !count) repeat_reads++;
    if (count) model[ram][addr].counted = 1'b1;
    if (live) begin
      result.check_data = model[ram][addr].known && model[ram][addr].flips < 2;
      result.data = model[ram][addr].data;
      result.check_uncorrectable = model[ram][addr].known;
      result.uncorrectable = model[ram][addr].flips == 2;
      result.corrected = count;
      if (result.uncorrectable && result.check_uncorrectable) double_reads++;
    end else begin
      result.scrub_corrected = count;
      if (model[ram][addr].known && model[ram][addr].flips == 2) double_scrubs++;
      if (model[ram][addr].written && model[ram][addr].flips == 1) last_scrub_hit[ram][addr] = now;
    end
    return result;
  endfunction

  // Scrub write-backs, seen at the RAM port as writes on clocks without a live write
  function automatic bit port_write(int unsigned ram, output int unsigned addr);
    if (ram == 0) begin
      addr = 32'(g_ram[0].u_dut.u_ram.waddr_i);
      return g_ram[0].u_dut.u_ram.we_i;
    end
    addr = 32'(g_ram[1].u_dut.u_ram.waddr_i);
    return g_ram[1].u_dut.u_ram.we_i;
  endfunction

  always @(posedge clk) begin
    int unsigned addr;

    if (rst_n === 1'b1 && write === 1'b0) begin
      for (int unsigned ram = 0; ram < Rams; ram++) begin
        if (port_write(ram, addr)) begin
          writebacks++;
          if (!model[ram][addr].written) begin
            fail($sformatf("ram %0d wrote back word %0d, not written since the reset", ram, addr));
          end
        end
      end
    end
  end

  // Check the outputs due now
  task automatic check_outputs();
    result_t     want;
    bit          any;
    int unsigned both;

    any  = pending.size() != 0 && pending[0].due == now;
    both = 0;
    for (int unsigned ram = 0; ram < Rams; ram++) begin
      want = any ? pending[0].result[ram] : '{default: '0};
      checks++;
      if (read_valid[ram] !== want.live) begin
        fail($sformatf("ram %0d read_valid %b, want %b", ram, read_valid[ram], want.live));
      end
      if (read_corrected[ram] !== want.corrected || scrub_corrected[ram] !== want.scrub_corrected)
      begin
        fail($sformatf(
             "ram %0d corrected %b scrub %b, want %b %b",
             ram,
             read_corrected[ram],
             scrub_corrected[ram],
             want.corrected,
             want.scrub_corrected
             ));
      end
      if (want.check_uncorrectable && read_uncorrectable[ram] !== want.uncorrectable) begin
        fail($sformatf(
             "ram %0d uncorrectable %b, want %b", ram, read_uncorrectable[ram], want.uncorrectable
             ));
      end
      if (!want.live && read_uncorrectable[ram] !== 1'b0) begin
        fail($sformatf("ram %0d uncorrectable without a read", ram));
      end
      if (want.check_data && read_data[ram] !== want.data) begin
        fail($sformatf("ram %0d read %h, want %h", ram, read_data[ram], want.data));
      end
      live_counts += 32'(read_corrected[ram] === 1'b1);
      scrub_counts += 32'(scrub_corrected[ram] === 1'b1);
      both += 32'(read_corrected[ram] === 1'b1 || scrub_corrected[ram] === 1'b1);
    end
    if (both == Rams) both_on_one_clock++;
    if (any) void'(pending.pop_front());
  endtask

  // One clock: check, inject, then drive and model this clock's reads and write
  task automatic step(input bit do_write, input bit do_read, input bit grant,
                      input int unsigned flip_rate, input int read_at = -1,
                      input int flip_both_at = -1, input int write_at = -1);
    pending_t entry;

    @(negedge clk);
    now++;
    check_outputs();

    // A word the scrubber has repaired is a new word, and its next error counts again
    for (int unsigned ram = 0; ram < Rams; ram++) begin
      for (int unsigned addr = 0; addr < DEPTH; addr++) begin
        if (model[ram][addr].written && model[ram][addr].flips == 1 && stored_word(
                ram, addr
            ) === model[ram][addr].code) begin
          model[ram][addr].flips   = 0;
          model[ram][addr].counted = 1'b0;
          repairs++;
        end
      end
    end

    // Bit flips only on written words that hold no error yet
    if (flip_both_at >= 0) begin
      for (int unsigned ram = 0; ram < Rams; ram++) begin
        flip_word(ram, flip_both_at, $urandom_range(CodeWidth - 1));
        model[ram][flip_both_at].flips = 1;
      end
    end
    for (int unsigned ram = 0; ram < Rams; ram++) begin
      int unsigned addr;
      int unsigned bit_a;
      int unsigned bit_b;

      addr = $urandom_range(DEPTH - 1);
      if ($urandom_range(
              999
          ) < flip_rate && model[ram][addr].written && model[ram][addr].flips == 0) begin
        bit_a = $urandom_range(CodeWidth - 1);
        flip_word(ram, addr, bit_a);
        model[ram][addr].flips = 1;
        if ($urandom_range(3) == 0) begin
          bit_b = (bit_a + 1 + $urandom_range(CodeWidth - 2)) % CodeWidth;
          flip_word(ram, addr, bit_b);
          model[ram][addr].flips = 2;
        end
      end
    end

    write = do_write;
    write_addr = addr_t'(write_at < 0 ? $urandom_range(DEPTH - 1) : write_at);
    read = do_read;
    read_addr = addr_t'(read_at < 0 ? $urandom_range(DEPTH - 1) : read_at);
    scrub_grant = grant;
    for (int unsigned ram = 0; ram < Rams; ram++) write_data[ram] = {$urandom, $urandom};

    // A read sees the word before the write of its own clock
    entry.due = now + LATENCY;
    if (do_read || grant) begin
      for (int unsigned ram = 0; ram < Rams; ram++) begin
        entry.result[ram] = model_read(ram, do_read ? 32'(read_addr) : scrub_addr, do_read);
      end
      pending.push_back(entry);
      if (!do_read) scrub_addr = (scrub_addr + 1) % DEPTH;
    end
    if (do_write) begin
      for (int unsigned ram = 0; ram < Rams; ram++) begin
        if (model[ram][write_addr].flips == 1 && now - last_scrub_hit[ram][write_addr] <= 4) begin
          write_races++;
        end
        model[ram][write_addr] = '{
            known: 1'b1,
            written: 1'b1,
            data: write_data[ram],
            code: encode(write_data[ram]),
            flips: 0,
            counted: 1'b0
        };
      end
    end
  endtask

  task automatic reset_dut();
    @(negedge clk);
    now++;
    rst_n = 1'b0;
    write = 1'b0;
    read = 1'b0;
    scrub_grant = 1'b0;
    pending.delete();
    scrub_addr = 0;
    // Contents stay, and no word is counted or written back again until it is written
    for (int unsigned ram = 0; ram < Rams; ram++) begin
      for (int unsigned addr = 0; addr < DEPTH; addr++) model[ram][addr].written = 1'b0;
    end
    repeat (2) @(negedge clk);
    now += 2;
    rst_n = 1'b1;
  endtask

  // Random traffic in phases: plain, write bursts that hold off write-backs, read bursts
  task automatic traffic(int unsigned clocks, int unsigned flip_rate);
    for (int unsigned n = 0; n < clocks; n++) begin
      int unsigned phase;

      phase = (n / 64) % 4;
      case (phase)
        0: step($urandom_range(3) == 0, $urandom_range(1) == 0, 1'b1, flip_rate);
        1: step($urandom_range(7) != 0, $urandom_range(3) == 0, 1'b1, flip_rate);
        2: step($urandom_range(7) == 0, $urandom_range(7) != 0, $urandom_range(1) == 0, flip_rate);
        default:
        step($urandom_range(1) == 0, $urandom_range(1) == 0, $urandom_range(3) != 0, flip_rate);
      endcase
    end
  endtask

  initial begin
    int unsigned clocks;

    if (!$value$plusargs("clocks=%d", clocks)) clocks = 40000;
    rst_n = 1'b0;
    write = 1'b0;
    read = 1'b0;
    scrub_grant = 1'b0;
    write_addr = '0;
    read_addr = '0;
    for (int unsigned ram = 0; ram < Rams; ram++) write_data[ram] = '0;
    for (int unsigned ram = 0; ram < Rams; ram++) begin
      for (int unsigned addr = 0; addr < DEPTH; addr++) begin
        model[ram][addr] = '{
            known: 1'b0,
            written: 1'b0,
            data: '0,
            code: '0,
            flips: 0,
            counted: 1'b0
        };
        last_scrub_hit[ram][addr] = 0;
      end
    end
    repeat (4) @(negedge clk);
    now   = 4;
    rst_n = 1'b1;

    // Random start contents are read and scrubbed without a count. Every other word gets a
    // single-bit error pattern, which must not be written back either.
    for (int unsigned ram = 0; ram < Rams; ram++) begin
      for (int unsigned addr = 0; addr < DEPTH; addr += 2) begin
        planted[ram][addr] = encode({$urandom, $urandom}) ^
            (code_t'(1) << $urandom_range(CodeWidth - 1));
        store_word(ram, addr, planted[ram][addr]);
      end
    end
    for (int unsigned n = 0; n < 4 * DEPTH; n++) step(1'b0, $urandom_range(1) == 0, 1'b1, 0);
    for (int unsigned ram = 0; ram < Rams; ram++) begin
      for (int unsigned addr = 0; addr < DEPTH; addr += 2) begin
        checks++;
        if (stored_word(ram, addr) !== planted[ram][addr]) begin
          fail($sformatf(
               "ram %0d never-written word %0d holds %h, want %h",
               ram,
               addr,
               stored_word(
                   ram, addr
               ),
               planted[ram][addr]
               ));
        end
      end
    end

    // Fill, then traffic with flips, a reset in the middle, and more traffic
    for (int unsigned addr = 0; addr < DEPTH; addr++) begin
      @(negedge clk);
      now++;
      check_outputs();
      write = 1'b1;
      write_addr = addr_t'(addr);
      read = 1'b0;
      scrub_grant = 1'b0;
      for (int unsigned ram = 0; ram < Rams; ram++) begin
        write_data[ram] = {$urandom, $urandom};
        model[ram][addr] = '{
            known: 1'b1,
            written: 1'b1,
            data: write_data[ram],
            code: encode(write_data[ram]),
            flips: 0,
            counted: 1'b0
        };
      end
    end
    traffic(clocks / 2, 60);
    reset_dut();

    // Errors in words written before the reset stay until the words are written again
    for (int unsigned ram = 0; ram < Rams; ram++) begin
      for (int unsigned addr = ram; addr < DEPTH; addr += 3) begin
        if (model[ram][addr].flips == 0) begin
          flip_word(ram, addr, $urandom_range(CodeWidth - 1));
          model[ram][addr].flips = 1;
        end
      end
    end
    traffic(clocks / 2, 60);

    // The same word corrected in both RAMs, by a live read and then by the scrubber
    for (int unsigned n = 0; n < 2 * DEPTH; n++) begin
      int unsigned addr;

      addr = n % DEPTH;
      if (model[0][addr].flips != 0 || model[1][addr].flips != 0) continue;
      if (!model[0][addr].written || !model[1][addr].written) continue;
      if (n < DEPTH) begin
        step(1'b0, 1'b1, 1'b0, 0, addr, addr);
      end else begin
        step(1'b0, 1'b0, 1'b1, 0, -1, addr);
        for (int unsigned k = 0; k < DEPTH; k++) step(1'b0, 1'b0, 1'b1, 0);
      end
      step(1'b0, 1'b1, 1'b1, 0, addr);
    end

    // A live write between two reads of one word, each read finding its own error
    for (int unsigned n = 0; n < 2 * DEPTH; n++) begin
      int unsigned addr;

      addr = $urandom_range(DEPTH - 1);
      step(1'b1, 1'b0, 1'b0, 0, -1, -1, addr);
      step(1'b1, 1'b1, 1'b0, 0, addr, addr, addr);
      step(1'b0, 1'b1, 1'b0, 0, addr, addr);
      repeat (4) step(1'b0, 1'b0, 1'b0, 0);
    end

    // Drain with the scrubber alone, then every single-bit error must have been written back
    for (int unsigned n = 0; n < 3 * DEPTH + 8; n++) step(1'b0, 1'b0, 1'b1, 0);
    for (int unsigned ram = 0; ram < Rams; ram++) begin
      for (int unsigned addr = 0; addr < DEPTH; addr++) begin
        if (model[ram][addr].written && model[ram][addr].flips < 2) begin
          checks++;
          if (stored_word(ram, addr) !== model[ram][addr].code) begin
            fail($sformatf(
                 "ram %0d word %0d holds %h after the scrub, want %h",
                 ram,
                 addr,
                 stored_word(
                     ram, addr
                 ),
                 model[ram][addr].code
                 ));
          end
        end
      end
    end

    $display("%0d checks, %0d errors; counts: %0d live, %0d scrub, %0d both rams on one clock",
             checks, errors, live_counts, scrub_counts, both_on_one_clock);
    $display("%0d repeated reads of a counted word, %0d double-bit reads, %0d double-bit scrubs",
             repeat_reads, double_reads, double_scrubs);
    $display("%0d live writes soon after a scrub read found an error, %0d repairs, %0d write-backs",
             write_races, repairs, writebacks);
    if (live_counts == 0 || scrub_counts == 0 || both_on_one_clock == 0 || repeat_reads == 0 ||
        double_reads == 0 || double_scrubs == 0 || write_races == 0 || repairs == 0 ||
        writebacks == 0) begin
      fail("a case was not reached");
    end
    if (errors == 0 && checks > 0) begin
      $display("PASS tb_bpf_ecc_ram");
      $finish;
    end else begin
      $display("FAIL tb_bpf_ecc_ram");
      $fatal(1, "tb_bpf_ecc_ram failed");
    end
  end

endmodule
