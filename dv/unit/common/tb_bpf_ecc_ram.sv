// Protected RAM: two instances on shared controls against a model of the counting rules, the
// scrubber and its write-back, with collisions of reads and writes on one word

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
  addr_t scrub_addr_out    [Rams];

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
        .scrub_corrected_o   (scrub_corrected[ram]),
        .scrub_addr_o        (scrub_addr_out[ram])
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
    bit          live;
    bit          scrub;
    int unsigned addr;
    bit          check_data;
    data_t       data;
    bit          check_uncorrectable;
    bit          corrected;
    bit          uncorrectable;
    bit          scrub_corrected;
  } result_t;

  // A scrub read on its way to the clock where it decides on a write-back
  typedef struct {
    int unsigned decide;
    int unsigned addr;
    bit          found;
    bit          dirty;
  } flight_t;

  typedef struct {
    int unsigned due;
    result_t     result[Rams];
  } pending_t;

  word_t       model                        [Rams] [DEPTH];
  pending_t    pending                      [   $];
  int unsigned scrub_addr                   [Rams];
  bit          writeback_pending            [Rams];
  int unsigned writeback_addr               [Rams];
  flight_t     flights                      [Rams] [    $];

  // RAM ports the model expects on the coming clock edge
  bit          expect_we                    [Rams];
  int unsigned expect_waddr                 [Rams];
  bit          expect_re                    [Rams];
  int unsigned expect_raddr                 [Rams];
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
  int unsigned live_clashes = 0;
  int unsigned scrubs_held_by_write = 0;
  int unsigned scrubs_held_by_writeback = 0;
  int unsigned writebacks_held_by_read = 0;
  int unsigned last_scrub_hit               [Rams] [DEPTH];
  code_t       planted                      [Rams] [DEPTH];

  function automatic void fail(string text);
    errors++;
    if (errors <= 30) $display("error at cycle %0d: %s", now, text);
  endfunction

  // A read of one word as the counting rule has it. A live read that meets a live write of its
  // word returns undefined data, reported uncorrectable, and counts nothing.
  function automatic result_t model_read(int unsigned ram, int unsigned addr, bit live, bit clash);
    result_t result;
    bit      count;

    result = '{default: '0};
    result.live = live;
    result.scrub = !live;
    result.addr = addr;
    if (clash) begin
      result.check_uncorrectable = 1'b1;
      result.uncorrectable = 1'b1;
      live_clashes++;
      return result;
    end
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

  // RAM ports against the model, on every clock out of reset
  function automatic void check_ports(int unsigned ram, logic we, logic [AddrWidth-1:0] waddr,
                                      logic re, logic [AddrWidth-1:0] raddr);
    if (we !== expect_we[ram] || (we === 1'b1 && 32'(waddr) != expect_waddr[ram])) begin
      fail($sformatf(
           "ram %0d write port %b at %0d, want %b at %0d",
           ram,
           we,
           waddr,
           expect_we[ram],
           expect_waddr[ram]
           ));
    end
    if (re !== expect_re[ram] || (re === 1'b1 && 32'(raddr) != expect_raddr[ram])) begin
      fail($sformatf(
           "ram %0d read port %b at %0d, want %b at %0d",
           ram,
           re,
           raddr,
           expect_re[ram],
           expect_raddr[ram]
           ));
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      checks++;
      check_ports(0, g_ram[0].u_dut.u_ram.we_i, g_ram[0].u_dut.u_ram.waddr_i,
                  g_ram[0].u_dut.u_ram.re_i, g_ram[0].u_dut.u_ram.raddr_i);
      check_ports(1, g_ram[1].u_dut.u_ram.we_i, g_ram[1].u_dut.u_ram.waddr_i,
                  g_ram[1].u_dut.u_ram.re_i, g_ram[1].u_dut.u_ram.raddr_i);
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
      if (want.scrub && 32'(scrub_addr_out[ram]) != want.addr) begin
        fail($sformatf("ram %0d scrub address %0d, want %0d", ram, scrub_addr_out[ram], want.addr));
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
    bit       any_read;
    bit       fire     [Rams];
    bit       scrub    [Rams];

    @(negedge clk);
    now++;
    check_outputs();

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

    // Write port: the live write, else a waiting write-back unless a live read is at its word
    for (int unsigned ram = 0; ram < Rams; ram++) begin
      fire[ram] = writeback_pending[ram] && !do_write &&
          !(do_read && 32'(read_addr) == writeback_addr[ram]);
      if (writeback_pending[ram] && !do_write && !fire[ram]) writebacks_held_by_read++;
      expect_we[ram] = do_write || fire[ram];
      expect_waddr[ram] = do_write ? 32'(write_addr) : writeback_addr[ram];
    end

    // Read port: the live read, else a scrub read unless the write port is at the scrub address
    for (int unsigned ram = 0; ram < Rams; ram++) begin
      scrub[ram] = grant && !do_read && !(expect_we[ram] && expect_waddr[ram] == scrub_addr[ram]);
      if (grant && !do_read && !scrub[ram]) begin
        if (do_write) scrubs_held_by_write++;
        else scrubs_held_by_writeback++;
      end
      expect_re[ram] = do_read || scrub[ram];
      expect_raddr[ram] = do_read ? 32'(read_addr) : scrub_addr[ram];
    end

    // A read sees the word before the write of its own clock, and a scrub read goes on to
    // decide on a write-back LATENCY - 1 clocks later
    entry.due = now + LATENCY;
    any_read  = 1'b0;
    for (int unsigned ram = 0; ram < Rams; ram++) begin
      int unsigned addr;

      entry.result[ram] = '{default: '0};
      if (!expect_re[ram]) continue;
      any_read = 1'b1;
      addr = expect_raddr[ram];
      if (scrub[ram]) begin
        flights[ram].push_back('{decide: now + LATENCY - 1, addr: addr,
                               found: model[ram][addr].written && model[ram][addr].flips == 1,
                               dirty: 1'b0});
        scrub_addr[ram] = (scrub_addr[ram] + 1) % DEPTH;
      end
      entry.result[ram] =
          model_read(ram, addr, do_read, do_read && do_write && write_addr == read_addr);
    end
    if (any_read) pending.push_back(entry);

    // Write-backs. A scrub read arms one when it found a single-bit error in a written word, no
    // write reached the word from its read to its decision, and the register is free or empties
    // on this clock. A live write to the waiting word cancels it.
    for (int unsigned ram = 0; ram < Rams; ram++) begin
      bit          take;
      int unsigned take_addr;

      for (int unsigned n = 0; n < flights[ram].size(); n++) begin
        if (expect_we[ram] && expect_waddr[ram] == flights[ram][n].addr) flights[ram][n].dirty = 1;
      end
      take = 1'b0;
      take_addr = 0;
      if (flights[ram].size() != 0 && flights[ram][0].decide == now) begin
        take = flights[ram][0].found && !flights[ram][0].dirty &&
            (!writeback_pending[ram] || fire[ram]);
        take_addr = flights[ram][0].addr;
        void'(flights[ram].pop_front());
      end
      if (fire[ram]) begin
        // A word the scrubber has repaired is a new word, and its next error counts again
        writebacks++;
        repairs++;
        model[ram][writeback_addr[ram]].flips   = 0;
        model[ram][writeback_addr[ram]].counted = 1'b0;
      end
      if (take) begin
        writeback_pending[ram] = 1'b1;
        writeback_addr[ram] = take_addr;
      end else if (fire[ram] || (do_write && 32'(write_addr) == writeback_addr[ram])) begin
        writeback_pending[ram] = 1'b0;
      end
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
    for (int unsigned ram = 0; ram < Rams; ram++) begin
      scrub_addr[ram] = 0;
      writeback_pending[ram] = 1'b0;
      flights[ram].delete();
      expect_we[ram] = 1'b0;
      expect_re[ram] = 1'b0;
    end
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

  // Collisions of a read and a write on one word. Each task checks that its case was reached
  // on the model, and the model and the port checks decide what the RAMs must do.
  function automatic bit clean(int unsigned addr);
    for (int unsigned ram = 0; ram < Rams; ram++) begin
      if (!model[ram][addr].written || model[ram][addr].flips != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void reached(string what, int unsigned count_before, int unsigned count_after);
    checks++;
    if (count_after == count_before) fail($sformatf("%s not reached", what));
  endfunction

  // Live read and live write of one word. The old word holds an error that a read of the old
  // data would count, and the next read must count the error of the new word.
  task automatic live_read_meets_write(int unsigned addr);
    int unsigned count_before;

    count_before = live_clashes;
    if (!clean(addr)) step(1'b1, 1'b0, 1'b0, 0, -1, -1, addr);
    step(1'b1, 1'b1, 1'b0, 0, addr, addr, addr);
    step(1'b0, 1'b1, 1'b0, 0, addr, addr);
    repeat (LATENCY + 1) step(1'b0, 1'b0, 1'b0, 0);
    reached("live read meeting a live write", count_before, live_clashes);
  endtask

  // Live write to the word the scrubber reads next. The scrub read waits one clock and then
  // finds the error planted in the new word.
  task automatic scrub_read_meets_write();
    int unsigned count_before;
    int unsigned addr;

    count_before = scrubs_held_by_write;
    addr = scrub_addr[0];
    step(1'b1, 1'b0, 1'b1, 0, -1, clean(addr) ? int'(addr) : -1, addr);
    step(1'b0, 1'b0, 1'b1, 0, -1, addr);
    repeat (LATENCY + 1) step(1'b0, 1'b0, 1'b1, 0);
    reached("scrub read meeting a live write", count_before, scrubs_held_by_write);
  endtask

  // A write-back of a fresh error at addr, held off by live writes just behind the scrubber
  // until it waits in RAM 0 and, with until_scrub, until the scrubber is back at addr
  task automatic hold_writeback(int unsigned addr, bit until_scrub);
    int unsigned behind;
    int unsigned clocks;

    // A sweep without live traffic writes back every error left by the traffic before
    repeat (DEPTH + LATENCY + 2) step(1'b0, 1'b0, 1'b1, 0);
    step(1'b1, 1'b0, 1'b1, 0, -1, -1, addr);
    clocks = 0;
    do begin
      behind = (scrub_addr[0] + DEPTH - 1) % DEPTH;
      if (behind == addr) behind = (scrub_addr[0] + DEPTH - 2) % DEPTH;
      step(1'b1, 1'b0, 1'b1, 0, -1, clocks == 0 ? int'(addr) : -1, behind);
      clocks++;
    end while (clocks < 3 * DEPTH + 16 && !(writeback_pending[0] && writeback_addr[0] == addr &&
                                            (!until_scrub || scrub_addr[0] == addr)));
    checks++;
    if (!writeback_pending[0] || writeback_addr[0] != addr) begin
      fail($sformatf("no write-back of word %0d waits after %0d clocks", addr, clocks));
    end
  endtask

  // The scrubber reaches the word of its own waiting write-back on a clock without live
  // traffic. The write-back goes first and the scrub read waits.
  task automatic scrub_read_meets_writeback();
    int unsigned count_before;

    count_before = scrubs_held_by_writeback;
    hold_writeback((scrub_addr[0] + 3) % DEPTH, 1'b1);
    repeat (LATENCY + 2) step(1'b0, 1'b0, 1'b1, 0);
    reached("scrub read meeting a write-back", count_before, scrubs_held_by_writeback);
  endtask

  // A live read of the word of a waiting write-back. The write-back waits a clock, and the
  // read returns the corrected word without counting it again.
  task automatic live_read_meets_writeback();
    int unsigned count_before;
    int unsigned addr;

    count_before = writebacks_held_by_read;
    addr = (scrub_addr[0] + 3) % DEPTH;
    hold_writeback(addr, 1'b0);
    step(1'b0, 1'b1, 1'b1, 0, addr);
    repeat (LATENCY + 2) step(1'b0, 1'b0, 1'b1, 0);
    reached("live read meeting a write-back", count_before, writebacks_held_by_read);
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
      scrub_addr[ram] = 0;
      writeback_pending[ram] = 1'b0;
      writeback_addr[ram] = 0;
      expect_we[ram] = 1'b0;
      expect_re[ram] = 1'b0;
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
    for (int unsigned addr = 0; addr < DEPTH; addr++) step(1'b1, 1'b0, 1'b0, 0, -1, -1, addr);
    traffic(clocks / 2, 60);
    reset_dut();

    // Errors in words written count_before the reset stay until the words are written again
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
    for (int unsigned n = 0; n < DEPTH; n++) begin
      int unsigned addr;

      addr = $urandom_range(DEPTH - 1);
      step(1'b1, 1'b0, 1'b0, 0, -1, -1, addr);
      step(1'b0, 1'b1, 1'b0, 0, addr, addr);
      step(1'b1, 1'b0, 1'b0, 0, -1, -1, addr);
      step(1'b0, 1'b1, 1'b0, 0, addr, addr);
      repeat (4) step(1'b0, 1'b0, 1'b0, 0);
    end

    // Every collision of a read and a write on one word
    for (int unsigned n = 0; n < 8; n++) begin
      live_read_meets_write($urandom_range(DEPTH - 1));
      scrub_read_meets_write();
      scrub_read_meets_writeback();
      live_read_meets_writeback();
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
    $display("collisions: %0d live reads with a live write, scrub reads held %0d by a live write",
             live_clashes, scrubs_held_by_write);
    $display("and %0d by a write-back, write-backs held %0d by a live read",
             scrubs_held_by_writeback, writebacks_held_by_read);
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
