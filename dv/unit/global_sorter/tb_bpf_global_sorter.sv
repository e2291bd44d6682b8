// Global sorter against a plain sort of every region list

module tb_bpf_global_sorter #(
    parameter int unsigned BUILD = bpf_pkg::BUILD_SMALL
);

  import bpf_pkg::*;

  localparam bit LARGE = BUILD == BUILD_LARGE;

  localparam int unsigned NumRegions = num_regions(LARGE);
  localparam int unsigned Ranks = REGION_TOP;
  localparam int unsigned Pairs = GLOBAL_TOP / 2;
  localparam int unsigned FrameOffset = T_FRAME - T_MERGE;
  localparam int unsigned Watchdog = 400000;

  typedef enum int {
    MODE_RANDOM,
    MODE_ONE_REGION,
    MODE_TIES,
    MODE_FEW,
    MODE_EMPTY,
    MODE_ECC,
    MODE_BURSTS
  } mode_e;

  // Expected result of one event
  class event_c;
    bpf_tag_t    tag;
    int unsigned strobe_cycle;
    bpf_cand_t   ranks         [GLOBAL_TOP];
    int unsigned corrected;
    logic        uncorrectable;
  endclass

  logic                                  clk = 1'b0;
  logic                                  rst_n = 1'b0;
  int unsigned                           cycle = 0;

  bpf_sched_t                            sched;
  logic                                  cand_rd_en;
  logic        [               4:0]      cand_rd_addr;
  bpf_cand_t   [    NumRegions-1:0][1:0] cand_rd_data;
  logic        [    NumRegions-1:0][1:0] cand_rd_corrected;
  logic        [    NumRegions-1:0][1:0] cand_rd_uncorrectable;
  logic                                  merge_valid;
  logic        [               5:0]      merge_index;
  bpf_cand_t   [               1:0]      merge_data;
  bpf_tag_t                              merge_tag;
  logic                                  report_valid;
  bpf_tag_t                              report_tag;
  logic                                  report_uncorrectable;
  logic        [CB_CORRECTED_W-1:0]      report_corrected;

  // Candidate buffer contents, per bank, region and rank
  bpf_cand_t                             cb_word               [2] [NumRegions][Ranks];
  logic                                  cb_corrected          [2] [NumRegions][Ranks];
  logic                                  cb_uncorrectable      [2] [NumRegions][Ranks];

  event_c                                merge_queue           [$];
  event_c                                report_queue          [$];

  int unsigned                           errors = 0;
  int unsigned                           checks = 0;
  int unsigned                           events_merged = 0;
  int unsigned                           events_reported = 0;
  int                                    merge_offset = -1;
  int unsigned                           lost_seen = 0;
  int unsigned                           most_corrected = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  bpf_global_sorter #(
      .BUILD(BUILD)
  ) u_dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .sched_i                (sched),
      .cand_rd_en_o           (cand_rd_en),
      .cand_rd_addr_o         (cand_rd_addr),
      .cand_rd_data_i         (cand_rd_data),
      .cand_rd_corrected_i    (cand_rd_corrected),
      .cand_rd_uncorrectable_i(cand_rd_uncorrectable),
      .merge_valid_o          (merge_valid),
      .merge_index_o          (merge_index),
      .merge_data_o           (merge_data),
      .merge_tag_o            (merge_tag),
      .report_valid_o         (report_valid),
      .report_tag_o           (report_tag),
      .report_uncorrectable_o (report_uncorrectable),
      .report_corrected_o     (report_corrected)
  );

  // Candidate buffer model, read data CB_READ_LATENCY clocks after the address
  logic       read_valid_q;
  logic [4:0] read_addr_q;

  always @(posedge clk) begin
    read_valid_q <= cand_rd_en;
    read_addr_q  <= cand_rd_addr;
    for (int region = 0; region < NumRegions; region++) begin
      for (int half = 0; half < 2; half++) begin
        int unsigned bank;
        int unsigned rank;

        bank = read_addr_q[4];
        rank = 2 * read_addr_q[3:0] + half;
        if (read_valid_q) begin
          cand_rd_corrected[region][half] <= cb_corrected[bank][region][rank];
          cand_rd_uncorrectable[region][half] <= cb_uncorrectable[bank][region][rank];
          if (cb_uncorrectable[bank][region][rank]) begin
            // A double-bit error passes the stored word through with two bits flipped
            cand_rd_data[region][half] <= cb_word[bank][region][rank]
                ^ (64'd1 << ($urandom % 64)) ^ (64'd1 << 63);
          end else begin
            cand_rd_data[region][half] <= cb_word[bank][region][rank];
          end
        end else begin
          cand_rd_corrected[region][half] <= 1'b0;
          cand_rd_uncorrectable[region][half] <= 1'b0;
          cand_rd_data[region][half] <= {$urandom, $urandom};
        end
      end
    end
  end

  function automatic void fail(input string message);
    errors++;
    if (errors <= 30) begin
      $display("error at cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic bpf_cand_t random_candidate(input bpf_pt_t pt);
    bpf_cand_t cand;

    cand          = {$urandom, $urandom};
    cand.valid    = 1'b1;
    cand.pt       = pt;
    cand.pid      = bpf_pid_e'(3'($urandom_range(1, 5)));
    cand.reserved = '0;
    return cand;
  endfunction

  function automatic bpf_pt_t random_pt(input mode_e mode, input int unsigned low,
                                        input int unsigned high);
    bpf_pt_t tie_values[4] = '{16'd7, 16'd100, 16'd101, 16'hFFFF};

    if (mode == MODE_TIES) begin
      return tie_values[$urandom%4];
    end
    return bpf_pt_t'($urandom_range(low, high));
  endfunction

  // Interface rule: pT highest first, then region index, then rank. A word lost to a double-bit
  // error takes the key of the rank above it in its region (rank 0: valid, pT 0xFFFF) and is
  // sent as a null word.
  function automatic void expect_event(input int unsigned bank, input event_c event_record);
    logic        [63:0] keys          [$];
    bpf_cand_t          words         [$];
    int unsigned        corrected;
    logic               uncorrectable;

    corrected     = 0;
    uncorrectable = 1'b0;
    for (int region = 0; region < NumRegions; region++) begin
      logic    above_valid;
      bpf_pt_t above_pt;

      above_valid = 1'b1;
      above_pt    = 16'hFFFF;
      for (int rank = 0; rank < Ranks; rank++) begin
        bpf_cand_t        word;
        logic             key_valid;
        bpf_pt_t          key_pt;
        logic      [63:0] key;
        int               position;

        word = cb_word[bank][region][rank];
        if (cb_uncorrectable[bank][region][rank]) begin
          key_valid = above_valid;
          key_pt = above_pt;
          word = '0;
          uncorrectable = 1'b1;
        end else if (word.valid) begin
          key_valid = 1'b1;
          key_pt = word.pt;
        end else begin
          key_valid = 1'b0;
          key_pt = '0;
          word = '0;
        end
        if (cb_corrected[bank][region][rank]) begin
          corrected++;
        end
        above_valid = key_valid;
        above_pt = key_pt;
        key = {key_valid, key_pt, 8'(255 - region), 8'(255 - rank)};

        // Insertion into a descending list
        position = keys.size();
        for (int i = 0; i < keys.size(); i++) begin
          if (key > keys[i]) begin
            position = i;
            break;
          end
        end
        keys.insert(position, key);
        words.insert(position, word);
      end
    end
    for (int i = 0; i < GLOBAL_TOP; i++) begin
      event_record.ranks[i] = (i < words.size()) ? words[i] : '0;
    end
    event_record.corrected = corrected;
    event_record.uncorrectable = uncorrectable;
  endfunction

  // Descending pT handed out in runs to random regions, so the merge switches subtrees in bursts
  task automatic fill_bursts(input int unsigned bank);
    int unsigned filled[NumRegions];
    int unsigned pt;
    int unsigned total;

    pt = 65535;
    total = 0;
    foreach (filled[region]) filled[region] = 0;
    while (total < NumRegions * Ranks) begin
      int unsigned region;
      int unsigned run;

      region = $urandom % NumRegions;
      run = $urandom_range(1, 16);
      while (run > 0 && filled[region] < Ranks) begin
        cb_word[bank][region][filled[region]] = random_candidate(bpf_pt_t'(pt));
        cb_corrected[bank][region][filled[region]] = 1'b0;
        cb_uncorrectable[bank][region][filled[region]] = 1'b0;
        filled[region]++;
        total++;
        run--;
        pt -= $urandom_range(0, 2);
      end
    end
  endtask

  // One event's lists into the bank of its sequence number
  task automatic fill_bank(input int unsigned bank, input mode_e mode);
    int unsigned favourite;
    logic        every_word;

    if (mode == MODE_BURSTS) begin
      fill_bursts(bank);
      return;
    end
    favourite  = $urandom % NumRegions;
    // Some events have a correction in every word, the most one event can hold
    every_word = (mode == MODE_ECC) && ($urandom % 4 == 0);
    for (int region = 0; region < NumRegions; region++) begin
      int unsigned count;
      int unsigned low;
      int unsigned high;
      bpf_pt_t     pts        [$];
      logic        zero_nulls;

      low  = 0;
      high = ($urandom % 2) ? 65535 : 300;
      case (mode)
        MODE_ONE_REGION: begin
          count = (region == favourite) ? Ranks : $urandom_range(0, Ranks);
          low   = (region == favourite) ? 30000 : 0;
          high  = (region == favourite) ? 65535 : 29999;
        end
        MODE_FEW: count = $urandom_range(0, 3);
        MODE_EMPTY: count = 0;
        default: count = ($urandom % 4 == 0) ? Ranks : $urandom_range(0, Ranks);
      endcase
      for (int i = 0; i < count; i++) begin
        pts.push_back(random_pt(mode, low, high));
      end
      pts.rsort();
      zero_nulls = $urandom % 2;
      for (int rank = 0; rank < Ranks; rank++) begin
        if (rank < count) begin
          cb_word[bank][region][rank] = random_candidate(pts[rank]);
        end else begin
          cb_word[bank][region][rank] = zero_nulls ? '0 : 64'({$urandom, $urandom} >> 1);
        end
        cb_uncorrectable[bank][region][rank] = (mode == MODE_ECC) && !every_word &&
            ($urandom % 40 == 0);
        cb_corrected[bank][region][rank] = (mode == MODE_ECC || mode == MODE_RANDOM)
            && !cb_uncorrectable[bank][region][rank] && (every_word || $urandom % 8 == 0);
        if (cb_uncorrectable[bank][region][rank] && rank < count) begin
          lost_seen++;
        end
      end
    end
  endtask

  // Output checker, sampled on the clock edge
  event_c      current;
  int unsigned current_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      current = null;
      merge_queue.delete();
      report_queue.delete();
    end else begin
      if (current != null) begin
        checks++;
        if (!merge_valid) begin
          fail($sformatf("merge stream broken after pair %0d", current_index - 1));
          current = null;
        end
      end
      if (merge_valid) begin
        if (current == null) begin
          if (merge_queue.size() == 0) begin
            fail("merge output without an event");
          end else begin
            current = merge_queue.pop_front();
            current_index = 0;
            checks++;
            if (merge_offset < 0) begin
              merge_offset = cycle - current.strobe_cycle;
              $display("first pair %0d clocks after the merge strobe", merge_offset);
            end else if (cycle - current.strobe_cycle != merge_offset) begin
              fail($sformatf(
                   "first pair after %0d clocks, earlier events after %0d",
                   cycle - current.strobe_cycle,
                   merge_offset
                   ));
            end
          end
        end
        if (current != null) begin
          checks++;
          if (merge_index != 6'(current_index)) begin
            fail($sformatf("pair index %0d, want %0d", merge_index, current_index));
          end
          if (merge_tag !== current.tag) begin
            fail($sformatf("merge tag %h, want %h", merge_tag, current.tag));
          end
          for (int half = 0; half < 2; half++) begin
            checks++;
            if (merge_data[half] !== current.ranks[2*current_index+half]) begin
              fail($sformatf(
                   "rank %0d: got %016h want %016h",
                   2 * current_index + half,
                   merge_data[half],
                   current.ranks[2*current_index+half]
                   ));
            end
          end
          if (current_index == Pairs - 1) begin
            checks++;
            if (cycle - current.strobe_cycle > FrameOffset) begin
              fail($sformatf(
                   "last pair %0d clocks after the strobe, limit %0d",
                   cycle - current.strobe_cycle,
                   FrameOffset
                   ));
            end
            events_merged++;
            current = null;
          end else begin
            current_index++;
          end
        end
      end

      if (report_valid) begin
        event_c expected;

        checks++;
        if (report_queue.size() == 0) begin
          fail("report without an event");
        end else begin
          expected = report_queue.pop_front();
          if (report_tag !== expected.tag) begin
            fail($sformatf("report tag %h, want %h", report_tag, expected.tag));
          end
          if (report_uncorrectable !== expected.uncorrectable
              || report_corrected !== CB_CORRECTED_W'(expected.corrected)) begin
            fail($sformatf(
                 "report uncorrectable %b corrected %0d, want %b %0d",
                 report_uncorrectable,
                 report_corrected,
                 expected.uncorrectable,
                 expected.corrected
                 ));
          end
          if (cycle - expected.strobe_cycle >= FrameOffset) begin
            fail("report after the frame strobe");
          end
          events_reported++;
          if (report_corrected > most_corrected) most_corrected = report_corrected;
        end
      end
    end
  end

  // Watchdog
  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("FAIL global_sorter: watchdog");
    $fatal(1, "watchdog");
  end

  // Schedule and stimulus
  initial begin
    int unsigned events;
    int unsigned reset_every;
    int unsigned next_strobe;
    string       mode_name;
    mode_e       fixed_mode;
    logic        mixed;
    logic        tight;
    int unsigned sequence_number;

    if (!$value$plusargs("events=%d", events)) events = 40;
    if (!$value$plusargs("reset_every=%d", reset_every)) reset_every = 0;
    if (!$value$plusargs("mode=%s", mode_name)) mode_name = "mix";
    tight = $test$plusargs("tight");
    mixed = 1'b0;
    case (mode_name)
      "random": fixed_mode = MODE_RANDOM;
      "one_region": fixed_mode = MODE_ONE_REGION;
      "ties": fixed_mode = MODE_TIES;
      "few": fixed_mode = MODE_FEW;
      "empty": fixed_mode = MODE_EMPTY;
      "ecc": fixed_mode = MODE_ECC;
      "bursts": fixed_mode = MODE_BURSTS;
      default: begin
        fixed_mode = MODE_RANDOM;
        mixed = 1'b1;
      end
    endcase
    $display("global sorter, %s build, mode %s, %0d events", LARGE ? "large" : "small", mode_name,
             events);

    sched = '0;
    for (int bank = 0; bank < 2; bank++) begin
      for (int region = 0; region < NumRegions; region++) begin
        for (int rank = 0; rank < Ranks; rank++) begin
          cb_word[bank][region][rank] = '0;
          cb_corrected[bank][region][rank] = 1'b0;
          cb_uncorrectable[bank][region][rank] = 1'b0;
        end
      end
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    next_strobe = cycle + 5;
    sequence_number = 0;

    for (int unsigned k = 0; k < events; k++) begin
      event_c      event_record;
      mode_e       mode;
      int unsigned bank;

      while (cycle < next_strobe) @(negedge clk);

      mode = mixed ? mode_e'($urandom % 7) : fixed_mode;
      event_record = new();
      event_record.tag = {$urandom, $urandom};
      event_record.tag.seq = 3'(sequence_number);
      bank = sequence_number % 2;
      sequence_number++;
      fill_bank(bank, mode);
      expect_event(bank, event_record);
      event_record.strobe_cycle = cycle;
      merge_queue.push_back(event_record);
      report_queue.push_back(event_record);

      sched.merge.pulse = 1'b1;
      sched.merge.tag   = event_record.tag;
      @(negedge clk);
      sched.merge.pulse = 1'b0;
      sched.merge.tag = {$urandom, $urandom};

      // Back-to-back slots, sometimes lengthened
      next_strobe = event_record.strobe_cycle + SLOT_CLOCKS;
      if (!tight && $urandom % 4 == 0) begin
        next_strobe += $urandom_range(1, 40);
      end

      // Reset at a random clock of the traffic, then restart the schedule
      if (reset_every != 0 && k % reset_every == reset_every - 1) begin
        repeat ($urandom_range(0, 90)) @(negedge clk);
        rst_n = 1'b0;
        repeat ($urandom_range(1, 4)) @(negedge clk);
        rst_n = 1'b1;
        sequence_number = $urandom % 8;
        next_strobe = cycle + $urandom_range(2, 30);
      end
    end

    // Drain
    repeat (200) @(negedge clk);
    checks++;
    if (merge_queue.size() != 0 || report_queue.size() != 0 || current != null) begin
      fail($sformatf(
           "%0d merges and %0d reports never came", merge_queue.size(), report_queue.size()));
    end
    checks++;
    if (events_merged == 0) begin
      fail("no event was checked");
    end

    // The ecc mode reaches the most corrections an event can hold
    if (fixed_mode == MODE_ECC) begin
      checks++;
      if (most_corrected != NumRegions * Ranks) begin
        fail($sformatf(
             "at most %0d corrections in one report, want %0d", most_corrected, NumRegions * Ranks
             ));
      end
    end

    $display("%0d events merged, %0d reported, %0d lost candidates, %0d checks, %0d errors",
             events_merged, events_reported, lost_seen, checks, errors);
    $display("at most %0d corrections in one report", most_corrected);
    if (errors == 0) begin
      $display("PASS global_sorter");
      $finish;
    end else begin
      $display("FAIL global_sorter");
      $fatal(1, "global_sorter failed");
    end
  end

endmodule
