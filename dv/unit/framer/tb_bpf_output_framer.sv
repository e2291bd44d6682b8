// Output framer against the output frame rules, with bit flips in the output buffers

module tb_bpf_output_framer;

  import bpf_pkg::*;

  import "DPI-C" function void crc_bitwise_reset();
  import "DPI-C" function void crc_bitwise_push(input longint unsigned word);
  import "DPI-C" function int unsigned crc_bitwise_value();
  import "DPI-C" function int crc_bitwise_selftest();

  localparam int unsigned Pairs = GLOBAL_TOP / 2;
  localparam int unsigned Words = OUT_WORDS;
  localparam int unsigned FirstWord = LATENCY - 1;
  localparam int unsigned FlipTime = 380;
  localparam int unsigned Depth = 128;
  localparam int unsigned CodeWidth = 72;
  localparam int unsigned Watchdog = 2000000;
  localparam int unsigned Links = OUT_LINKS;
  localparam int unsigned BankWords = OBJ_LIVE_WORDS;
  // The object bank is written between the end of the previous event's read and word 0
  localparam int unsigned BankEarliest = T_OUT + BankWords + 1 - SLOT_CLOCKS;
  localparam int unsigned BankLatest = T_OUT + 1;
  localparam int unsigned BankFree = T_OUT + BankWords + 1;

  class event_c;
    int unsigned        w;
    bpf_tag_t           tag;
    int unsigned        merge_start;
    bpf_vertex_t        vertex;
    logic        [63:0] error_word;
    logic        [63:0] ranks       [GLOBAL_TOP];
    logic        [ 1:0] doubled     [     Pairs];
    logic        [63:0] objects     [ BankWords];
    int unsigned        bank_write;
    logic        [63:0] expected    [     Links] [Words];
  endclass

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  int unsigned                     cycle = 0;

  bpf_sched_t                      sched;
  logic                            merge_valid;
  logic            [          5:0] merge_index;
  bpf_cand_t       [          1:0] merge_data;
  bpf_tag_t                        merge_tag;
  bpf_vertex_t                     vertex;
  logic                            vertex_valid;
  bpf_tag_t                        vertex_tag;
  bpf_error_word_t                 err_word;
  logic                            err_word_valid;
  bpf_tag_t                        err_word_tag;
  bpf_word_t       [BankWords-1:0] obj_bank;
  bpf_tag_t                        obj_bank_tag;
  bpf_word_t       [    Links-1:0] out_data;
  logic            [    Links-1:0] out_valid;
  logic            [    Links-1:0] out_ctrl;
  logic            [          1:0] ob_corrected;
  logic            [          1:0] ob_uncorrectable;
  logic                            event_sent;

  event_c                          flight                     [$];
  int unsigned                     errors = 0;
  int unsigned                     checks = 0;
  int unsigned                     events_sent = 0;
  int unsigned                     sent_pulses = 0;
  int unsigned                     corrected_pulses = 0;
  int unsigned                     uncorrectable_pulses = 0;
  int unsigned                     expected_corrected = 0;
  int unsigned                     expected_uncorrectable = 0;
  int unsigned                     writebacks = 0;
  int unsigned                     dropped_writebacks = 0;
  int unsigned                     singles = 0;
  int unsigned                     doubles = 0;

  // Shadow of each output buffer: bit flips since the last write, as seen at the RAM ports
  logic                            known                      [2] [Depth];
  int unsigned                     flips                      [2] [Depth];
  int unsigned                     flipped_bit                [2] [Depth];
  logic                            found                      [2] [Depth];
  logic                            counted                    [2] [Depth];
  logic            [CodeWidth-1:0] stored                     [2] [Depth];

  logic                            faults;
  int unsigned                     background;

  // The sorter sends at a fixed offset, the last pair by the frame strobe at the latest
  int unsigned                     merge_start;
  logic                            traffic = 1'b1;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  bpf_output_framer u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .sched_i           (sched),
      .merge_valid_i     (merge_valid),
      .merge_index_i     (merge_index),
      .merge_data_i      (merge_data),
      .merge_tag_i       (merge_tag),
      .vertex_i          (vertex),
      .vertex_valid_i    (vertex_valid),
      .vertex_tag_i      (vertex_tag),
      .err_word_i        (err_word),
      .err_word_valid_i  (err_word_valid),
      .err_word_tag_i    (err_word_tag),
      .obj_bank_i        (obj_bank),
      .obj_bank_tag_i    (obj_bank_tag),
      .out_data_o        (out_data),
      .out_valid_o       (out_valid),
      .out_ctrl_o        (out_ctrl),
      .ob_corrected_o    (ob_corrected),
      .ob_uncorrectable_o(ob_uncorrectable),
      .event_sent_o      (event_sent)
  );

  function automatic void fail(input string message);
    errors++;
    if (errors <= 30) begin
      $display("error at cycle %0d: %s", cycle, message);
    end
  endfunction

  // Output frame rules
  function automatic void build_expected(input event_c e);
    logic [1:0] lates;

    for (int link = 0; link < 2; link++) begin
      logic late;

      if (link == 0) begin
        // valid, z, frac, 24 reserved, sum pT
        e.expected[0][0] = e.vertex.valid ? {1'b1, e.vertex.z, e.vertex.frac, 24'd0,
                                             e.vertex.sum_pt} : 64'd0;
      end else begin
        e.expected[1][0] = {3'b000, e.error_word[60:0]};
      end
      late = 1'b0;
      for (int pair = 0; pair < Pairs; pair++) begin
        e.expected[link][1+pair] = e.doubled[pair][link] ? 64'd0 : e.ranks[2*pair+link];
        late = late || e.doubled[pair][link];
      end
      crc_bitwise_reset();
      for (int word = 0; word < Words - 1; word++) begin
        crc_bitwise_push(e.expected[link][word]);
      end
      e.expected[link][Words-1] = {
        crc_bitwise_value(), e.tag.epoch, late, e.tag.slot, e.tag.bx, e.tag.orbit[7:0]
      };
      lates[link] = late;
    end

    // Objects link: the bank, null words, then the trailer with both late error bits
    for (int word = 0; word < Words - 1; word++) begin
      e.expected[OBJ_LINK][word] = (word < BankWords) ? e.objects[word] : 64'd0;
    end
    crc_bitwise_reset();
    for (int word = 0; word < Words - 1; word++) begin
      crc_bitwise_push(e.expected[OBJ_LINK][word]);
    end
    e.expected[OBJ_LINK][Words-1] = {
      crc_bitwise_value(), e.tag.epoch, lates[0], lates[1], e.tag.slot, e.tag.bx, e.tag.orbit[6:0]
    };
  endfunction

  function automatic event_c new_event(input int unsigned w, input int unsigned sequence_number);
    event_c e;
    logic   empty;

    e = new();
    e.w = w;
    e.tag = {$urandom, $urandom};
    e.tag.seq = 3'(sequence_number);
    e.merge_start = merge_start;
    empty = ($urandom % 6 == 0);
    e.vertex = {$urandom, $urandom};
    if (empty) begin
      e.vertex.valid = 1'b0;
    end
    e.error_word = {$urandom, $urandom};
    if ($urandom % 3 == 0) begin
      e.error_word = '0;
    end
    for (int rank = 0; rank < GLOBAL_TOP; rank++) begin
      if (empty || rank >= $urandom_range(0, 400)) begin
        e.ranks[rank] = '0;
      end else begin
        e.ranks[rank] = {1'b1, 63'({$urandom, $urandom})};
      end
    end
    for (int pair = 0; pair < Pairs; pair++) begin
      e.doubled[pair] = 2'b00;
    end
    for (int word = 0; word < BankWords; word++) begin
      e.objects[word] = ($urandom % 4 == 0) ? 64'd0 : {$urandom, $urandom};
    end
    e.bank_write = $urandom_range(BankEarliest, BankLatest);
    return e;
  endfunction

  // Fault injection through the RAM model
  function automatic void flip(input int link, input int unsigned addr,
                               input int unsigned bit_index);
    if (link == 0) begin
      u_dut.g_link[0].u_buffer.u_ecc_ram.flip_bit(addr, bit_index);
    end else begin
      u_dut.g_link[1].u_buffer.u_ecc_ram.flip_bit(addr, bit_index);
    end
  endfunction

  function automatic logic inject(input int link, input int unsigned addr,
                                  input int unsigned count);
    int unsigned first;
    int unsigned second;

    if (!known[link][addr] || flips[link][addr] != 0) begin
      return 1'b0;
    end
    first = $urandom % CodeWidth;
    flip(link, addr, first);
    if (count == 2) begin
      second = (first + $urandom_range(1, CodeWidth - 1)) % CodeWidth;
      flip(link, addr, second);
      doubles++;
    end else begin
      singles++;
    end
    flips[link][addr] = count;
    flipped_bit[link][addr] = first;
    found[link][addr] = 1'b0;
    return 1'b1;
  endfunction

  // Buffer port monitors: the first read of a word with one flipped bit is one correction, and a
  // write that restores a found word is a scrub write-back
  for (genvar link = 0; link < 2; link++) begin : g_shadow
    always @(posedge clk) begin
      logic                 read_enable;
      logic [          6:0] read_addr;
      logic                 write_enable;
      logic [          6:0] write_addr;
      logic [CodeWidth-1:0] write_code;

      read_enable  = u_dut.g_link[link].u_buffer.u_ecc_ram.u_ram.re_i;
      read_addr    = u_dut.g_link[link].u_buffer.u_ecc_ram.u_ram.raddr_i;
      write_enable = u_dut.g_link[link].u_buffer.u_ecc_ram.u_ram.we_i;
      write_addr   = u_dut.g_link[link].u_buffer.u_ecc_ram.u_ram.waddr_i;
      write_code   = u_dut.g_link[link].u_buffer.u_ecc_ram.u_ram.wdata_i;

      // A reset leaves the contents, and no word counts again until it is written
      if (!rst_n) begin
        for (int addr = 0; addr < Depth; addr++) counted[link][addr] = 1'b1;
      end

      // A scrub read is a RAM read without a live read at the buffer port
      if (rst_n && read_enable && known[link][read_addr] && flips[link][read_addr] == 1) begin
        if (!counted[link][read_addr]) expected_corrected++;
        counted[link][read_addr] = 1'b1;
        if (!u_dut.g_link[link].u_buffer.rd_en_i) begin
          found[link][read_addr] = 1'b1;
        end
      end
      if (write_enable) begin
        if (known[link][write_addr] && flips[link][write_addr] == 1 && found[link][write_addr]
            && write_code == stored[link][write_addr]) begin
          writebacks++;
        end else begin
          if (known[link][write_addr] && flips[link][write_addr] == 1 && found[link][write_addr])
          begin
            dropped_writebacks++;
          end
          stored[link][write_addr] = write_code;
          known[link][write_addr]  = 1'b1;
        end
        flips[link][write_addr]   = 0;
        found[link][write_addr]   = 1'b0;
        counted[link][write_addr] = 1'b0;
      end
    end
  end

  // Inputs: every event in flight drives its strobes at their offsets from W
  always @(negedge clk) begin
    sched          = '0;
    merge_valid    = 1'b0;
    merge_index    = 6'($urandom);
    merge_data     = {$urandom, $urandom, $urandom, $urandom};
    merge_tag      = {$urandom, $urandom};
    vertex         = {$urandom, $urandom};
    vertex_valid   = 1'b0;
    vertex_tag     = {$urandom, $urandom};
    err_word       = {$urandom, $urandom};
    err_word_valid = 1'b0;
    err_word_tag   = {$urandom, $urandom};
    if (rst_n) begin
      foreach (flight[i]) begin
        event_c e;
        int     relative;

        e = flight[i];
        relative = int'(cycle) - int'(e.w);
        if (relative == T_VERTEX) begin
          vertex_valid = 1'b1;
          vertex       = e.vertex;
          vertex_tag   = e.tag;
        end
        if (relative >= int'(e.merge_start) && relative < int'(e.merge_start + Pairs)) begin
          int pair;

          pair          = relative - e.merge_start;
          merge_valid   = 1'b1;
          merge_index   = 6'(pair);
          merge_data[0] = e.ranks[2*pair];
          merge_data[1] = e.ranks[2*pair+1];
          merge_tag     = e.tag;
        end
        if (relative == T_FRAME) begin
          sched.frame.pulse = 1'b1;
          sched.frame.tag   = e.tag;
        end
        if (relative == T_FRAME + 1) begin
          err_word_valid = 1'b1;
          err_word       = e.error_word;
          err_word_tag   = e.tag;
        end
        if (relative == T_OUT) begin
          sched.out.pulse = 1'b1;
          sched.out.tag   = e.tag;
        end

        // Object bank: scribbled once the framer has read it, and written for the next event
        if (relative == BankFree) begin
          obj_bank     = {BankWords{$urandom, $urandom}};
          obj_bank_tag = {$urandom, $urandom};
        end
        if (relative == int'(e.bank_write)) begin
          for (int word = 0; word < BankWords; word++) begin
            obj_bank[word] = e.objects[word];
          end
          obj_bank_tag = e.tag;
        end

        // Flips between the buffer write and the send of this event
        if (faults && relative == FlipTime) begin
          int unsigned count;

          count = $urandom_range(0, 3);
          for (int n = 0; n < count; n++) begin
            int unsigned pair;
            int          link;
            int unsigned bits;

            pair = $urandom % Pairs;
            link = $urandom % 2;
            bits = ($urandom % 2) + 1;
            if (inject(link, {e.tag.seq[0], 6'(pair)}, bits) && bits == 2) begin
              e.doubled[pair][link] = 1'b1;
            end
          end
        end
      end

      // Background single flips anywhere
      if (faults && traffic && background != 0 && $urandom % 1000 < background) begin
        void'(inject($urandom % 2, $urandom % Depth, 1));
      end
    end
  end

  // Output checker
  always @(posedge clk) begin
    if (!rst_n) begin
      flight.delete();
    end else begin
      event_c sending;
      int     word;

      sending = null;
      word = 0;
      foreach (flight[i]) begin
        int relative;

        relative = int'(cycle) - int'(flight[i].w) - int'(FirstWord);
        if (relative >= 0 && relative < int'(Words)) begin
          sending = flight[i];
          word = relative;
        end
      end

      corrected_pulses += ob_corrected;
      uncorrectable_pulses += ob_uncorrectable;
      sent_pulses += event_sent;
      checks++;
      if (sending == null) begin
        if (out_valid !== '0 || out_ctrl !== '0 || out_data !== '0 || event_sent !== 1'b0) begin
          fail($sformatf(
               "output not idle: valid %b ctrl %b data %h %h %h",
               out_valid,
               out_ctrl,
               out_data[2],
               out_data[1],
               out_data[0]
               ));
        end
      end else begin
        if (word == 0) begin
          build_expected(sending);
        end
        if (out_valid !== '1) begin
          fail($sformatf("word %0d of slot %0d not valid", word, sending.tag.slot));
        end
        if (out_ctrl !== ((word == 0 || word == Words - 1) ? '1 : '0)) begin
          fail($sformatf("word %0d ctrl %b", word, out_ctrl));
        end
        for (int link = 0; link < Links; link++) begin
          checks++;
          if (out_data[link] !== sending.expected[link][word]) begin
            fail($sformatf(
                 "link %0d word %0d: got %016h want %016h",
                 link,
                 word,
                 out_data[link],
                 sending.expected[link][word]
                 ));
          end
          if (link < 2 && word >= 1 && word <= Pairs && sending.doubled[word-1][link]) begin
            expected_uncorrectable++;
          end
        end
        if (event_sent !== (word == Words - 1)) begin
          fail($sformatf("event_sent %b on word %0d", event_sent, word));
        end
        if (word == Words - 1) begin
          events_sent++;
          foreach (flight[i]) begin
            if (flight[i] == sending) begin
              flight.delete(i);
              break;
            end
          end
        end
      end
    end
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("FAIL framer: watchdog");
    $fatal(1, "watchdog");
  end

  // Schedule: slots 66 clocks apart, sometimes lengthened, reset at random points
  initial begin
    int unsigned events;
    int unsigned reset_every;
    int unsigned next_w;
    int unsigned sequence_number;
    int unsigned started;
    int unsigned max_gap;
    logic        require_race;

    if (!$value$plusargs("events=%d", events)) events = 30;
    if (!$value$plusargs("reset_every=%d", reset_every)) reset_every = 0;
    if (!$value$plusargs("background=%d", background)) background = 0;
    if (!$value$plusargs("max_gap=%d", max_gap)) max_gap = 100;
    faults = $test$plusargs("faults");
    merge_start = $urandom_range(T_MERGE + 6, T_FRAME - Pairs);
    require_race = $test$plusargs("require_race");
    $display("framer: %0d events, faults %b, background %0d per 1000 clocks, reset every %0d",
             events, faults, background, reset_every);
    $display("merged pairs from W + %0d", merge_start);

    checks++;
    if (crc_bitwise_selftest() != 1) begin
      fail("bitwise CRC fails its check value");
    end

    sched = '0;
    obj_bank = '0;
    obj_bank_tag = '0;
    for (int link = 0; link < 2; link++) begin
      for (int addr = 0; addr < Depth; addr++) begin
        known[link][addr] = 1'b0;
        flips[link][addr] = 0;
        found[link][addr] = 1'b0;
        counted[link][addr] = 1'b0;
        stored[link][addr] = '0;
        flipped_bit[link][addr] = 0;
      end
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    next_w = cycle + 10;
    sequence_number = 0;
    started = 0;

    while (started < events) begin
      @(negedge clk);
      if (cycle == next_w) begin
        flight.push_back(new_event(next_w, sequence_number));
        sequence_number++;
        started++;
        next_w += SLOT_CLOCKS;
        if (max_gap != 0 && $urandom % 4 == 0) begin
          next_w += $urandom_range(1, max_gap);
        end
        if (reset_every != 0 && started % reset_every == 0) begin
          repeat ($urandom_range(0, 500)) @(negedge clk);
          rst_n = 1'b0;
          repeat ($urandom_range(1, 4)) @(negedge clk);
          rst_n = 1'b1;
          sequence_number = $urandom % 8;
          next_w = cycle + $urandom_range(1, 80);
        end
      end
    end

    // Drain, then leave the scrubber an idle stretch
    repeat (LATENCY + 200) @(negedge clk);
    traffic = 1'b0;
    repeat (1500) @(negedge clk);

    checks++;
    if (flight.size() != 0) begin
      fail($sformatf("%0d events never sent", flight.size()));
    end
    checks++;
    if (sent_pulses != events_sent || events_sent == 0) begin
      fail($sformatf("%0d event_sent pulses for %0d events", sent_pulses, events_sent));
    end
    checks++;
    if (corrected_pulses != expected_corrected) begin
      fail($sformatf("%0d correction pulses, want %0d", corrected_pulses, expected_corrected));
    end
    checks++;
    if (uncorrectable_pulses != expected_uncorrectable) begin
      fail($sformatf(
           "%0d uncorrectable pulses, want %0d", uncorrectable_pulses, expected_uncorrectable));
    end

    // The scrubber has repaired every single flip, and repaired words are the written ones
    for (int link = 0; link < 2; link++) begin
      for (int addr = 0; addr < Depth; addr++) begin
        if (known[link][addr]) begin
          checks++;
          if (flips[link][addr] == 1) begin
            fail($sformatf("link %0d address %0d still holds a single flip", link, addr));
          end else if (flips[link][addr] == 0) begin
            logic [CodeWidth-1:0] content;

            content = (link == 0) ? u_dut.g_link[0].u_buffer.u_ecc_ram.u_ram.mem_q[addr] :
                u_dut.g_link[1].u_buffer.u_ecc_ram.u_ram.mem_q[addr];
            if (content !== stored[link][addr]) begin
              fail($sformatf(
                   "link %0d address %0d holds %018h, written %018h",
                   link,
                   addr,
                   content,
                   stored[link][addr]
                   ));
            end
          end
        end
      end
    end
    if (require_race) begin
      checks++;
      if (writebacks == 0 || dropped_writebacks == 0) begin
        fail($sformatf(
             "scrub cases not reached: %0d write-backs, %0d dropped", writebacks, dropped_writebacks
             ));
      end
    end

    $display("%0d events sent, %0d single and %0d double flips, %0d corrections, %0d null words,",
             events_sent, singles, doubles, corrected_pulses, uncorrectable_pulses);
    $display("%0d write-backs, %0d dropped for a live write, %0d checks, %0d errors", writebacks,
             dropped_writebacks, checks, errors);
    if (errors == 0) begin
      $display("PASS framer");
      $finish;
    end else begin
      $display("FAIL framer");
      $fatal(1, "framer failed");
    end
  end

endmodule
