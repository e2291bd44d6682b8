// Region sorter into the candidate buffer against a plain sort of the interface rule

module tb_bpf_region_sorter;
  import bpf_pkg::*;

  localparam int unsigned NumCands = NUM_REGION_CANDS;
  localparam int unsigned NumPairs = REGION_TOP / 2;
  localparam int unsigned MaxCycles = 1_000_000;

  class sort_event;
    string                        name;
    int unsigned                  w;
    bpf_tag_t                     tag;
    bpf_cand_t   [  NumCands-1:0] cands;
    bpf_cand_t   [REGION_TOP-1:0] ranked;
    int unsigned                  writes;
    int unsigned                  first_write;
    int unsigned                  reads;
  endclass

  logic                      clk = 1'b0;
  logic                      rst_n;
  bpf_sched_t                sched;
  bpf_cand_t  [NumCands-1:0] cands;
  logic                      cands_valid;
  bpf_tag_t                  cands_tag;
  logic                      wr_en;
  logic       [         4:0] wr_addr;
  bpf_cand_t  [         1:0] wr_data;
  logic                      rd_en;
  logic       [         4:0] rd_addr;
  bpf_cand_t  [         1:0] rd_data;
  logic       [         1:0] rd_corrected;
  logic       [         1:0] rd_uncorrectable;
  logic       [         1:0] scrub_corrected;

  always #1.134 clk = ~clk;

  bpf_region_sorter u_sorter (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .sched_i      (sched),
      .cands_i      (cands),
      .cands_valid_i(cands_valid),
      .cands_tag_i  (cands_tag),
      .wr_en_o      (wr_en),
      .wr_addr_o    (wr_addr),
      .wr_data_o    (wr_data)
  );

  bpf_cand_buffer u_buffer (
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

  // Pending reads: clock of the result, event and pair
  typedef struct {
    int unsigned due;
    sort_event   ev;
    int unsigned pair;
  } read_t;

  // Event schedule, reference and checks
  class sort_bench;
    int unsigned now = 0;
    int unsigned errors = 0;
    int unsigned checks = 0;
    int unsigned events_checked = 0;
    int write_offset = -1;
    logic [2:0] next_seq = '0;
    sort_event pending[$];
    read_t reads_in_flight[$];

    // Inputs chosen for the clock being driven
    bpf_cand_t [NumCands-1:0] cands;
    logic cands_valid;
    bpf_tag_t cands_tag;
    bpf_sched_t sched;
    logic rd_en;
    logic [4:0] rd_addr;

    function void fail(string text);
      errors++;
      if (errors <= 30) $display("error at cycle %0d: %s", now, text);
    endfunction

    function bpf_cand_t random_cand(int pt);
      bpf_cand_t cand;
      cand = bpf_cand_t'({$urandom, $urandom});
      cand.valid = 1'b1;
      cand.pt = PT_W'(pt);
      cand.reserved = '0;
      return cand;
    endfunction

    // Reference: pT descending, then candidate index ascending, over the valid candidates only
    function void reference_sort(sort_event ev);
      int order[$];
      for (int i = 0; i < NumCands; i++) if (ev.cands[i].valid) order.push_back(i);
      for (int a = 1; a < order.size(); a++) begin
        for (int b = a; b > 0; b--) begin
          int left;
          int right;
          left  = order[b-1];
          right = order[b];
          if (ev.cands[right].pt > ev.cands[left].pt ||
              (ev.cands[right].pt == ev.cands[left].pt && right < left)) begin
            order[b-1] = right;
            order[b]   = left;
          end else begin
            break;
          end
        end
      end
      for (int r = 0; r < REGION_TOP; r++) begin
        ev.ranked[r] = r < order.size() ? ev.cands[order[r]] : '0;
      end
    endfunction

    function sort_event make_event(string name, int valid_count, int pt_max, bit largest_last);
      sort_event ev;
      int slots[$];
      ev = new();
      ev.name = name;
      ev.tag = bpf_tag_t'({$urandom, $urandom});
      ev.tag.seq = next_seq;
      next_seq = next_seq + 3'd1;
      ev.cands = '0;
      for (int i = 0; i < NumCands; i++) slots.push_back(i);
      slots.shuffle();
      for (int k = 0; k < valid_count; k++) begin
        ev.cands[slots[k]] = random_cand($urandom_range(pt_max));
      end
      if (largest_last) begin
        ev.cands[NumCands-1] = random_cand(65535);
        for (int i = 0; i < NumCands - 1; i++) begin
          if (ev.cands[i].pt == 16'hFFFF) ev.cands[i].pt = 16'hFFFE;
        end
      end
      ev.writes = 0;
      ev.reads  = 0;
      reference_sort(ev);
      return ev;
    endfunction

    function sort_event random_event();
      case ($urandom_range(
          5
      ))
        0: return make_event("all valid", NumCands, 65535, 1'b0);
        1: return make_event("fewer than 32", $urandom_range(31), 65535, 1'b0);
        2: return make_event("equal pT", $urandom_range(NumCands), 3, 1'b0);
        3: return make_event("largest last", $urandom_range(NumCands - 1), 65535, 1'b1);
        default: return make_event("random", $urandom_range(NumCands), 65535, 1'b0);
      endcase
    endfunction

    function void check_write(sort_event ev, logic [4:0] wr_addr, bpf_cand_t [1:0] wr_data);
      int unsigned pair;
      if (wr_addr[4] !== ev.tag.seq[0]) begin
        fail($sformatf("%s: write bank %0d, tag sequence %0d", ev.name, wr_addr[4], ev.tag.seq));
      end
      pair = int'(wr_addr[3:0]);
      checks++;
      if (pair != ev.writes) fail($sformatf("%s: write %0d to pair %0d", ev.name, ev.writes, pair));
      for (int half = 0; half < 2; half++) begin
        if (wr_data[half] !== ev.ranked[2*pair+half]) begin
          fail($sformatf(
               "%s: rank %0d written %h, want %h",
               ev.name,
               2 * pair + half,
               wr_data[half],
               ev.ranked[2*pair+half]
               ));
        end
      end
      if (ev.writes == 0) ev.first_write = now;
      ev.writes++;
    endfunction

    // One clock: check this clock's outputs, then choose this clock's inputs
    function void clock(logic wr_en, logic [4:0] wr_addr, bpf_cand_t [1:0] wr_data,
                        bpf_cand_t [1:0] rd_data, logic [1:0] rd_corrected,
                        logic [1:0] rd_uncorrectable);
      sort_event writer;

      now++;

      // Writes belong to the event between its sort and merge strobes
      writer = null;
      foreach (pending[i]) begin
        if (now > pending[i].w + T_SORT && now < pending[i].w + T_MERGE) writer = pending[i];
      end
      if (wr_en === 1'b1) begin
        if (writer == null) fail("write outside any event's sort window");
        else check_write(writer, wr_addr, wr_data);
      end else if (wr_en !== 1'b0) begin
        fail("wr_en unknown");
      end

      // Read results, two clocks after the read
      while (reads_in_flight.size() != 0 && reads_in_flight[0].due == now) begin
        read_t read;
        read = reads_in_flight.pop_front();
        checks++;
        for (int half = 0; half < 2; half++) begin
          if (rd_data[half] !== read.ev.ranked[2*read.pair+half] || rd_corrected[half] ||
              rd_uncorrectable[half]) begin
            fail($sformatf(
                 "%s: rank %0d read %h (flags %b %b), want %h",
                 read.ev.name,
                 2 * read.pair + half,
                 rd_data[half],
                 rd_corrected[half],
                 rd_uncorrectable[half],
                 read.ev.ranked[2*read.pair+half]
                 ));
          end
        end
        read.ev.reads++;
      end

      cands_valid = 1'b0;
      sched = '0;
      rd_en = 1'b0;
      rd_addr = '0;
      foreach (pending[i]) begin
        sort_event ev;
        ev = pending[i];
        if (now == ev.w + T_SORT) begin
          cands = ev.cands;
          cands_tag = ev.tag;
          cands_valid = 1'b1;
          sched.sort = '{pulse: 1'b1, tag: ev.tag};
        end
        // Promised stable for 66 clocks only
        if (now == ev.w + T_SORT + SLOT_CLOCKS && !cands_valid)
          cands = bpf_cand_t'({$urandom, $urandom});
        if (now >= ev.w + T_MERGE && now < ev.w + T_MERGE + NumPairs) begin
          int unsigned pair;
          pair = now - (ev.w + T_MERGE);
          rd_en = 1'b1;
          rd_addr = {ev.tag.seq[0], 4'(pair)};
          reads_in_flight.push_back('{due: now + CB_READ_LATENCY, ev: ev, pair: pair});
        end
      end

      // Retire events whose reads are complete
      foreach (pending[i]) begin
        if (now == pending[i].w + T_MERGE + NumPairs + CB_READ_LATENCY) begin
          sort_event ev;
          ev = pending[i];
          checks++;
          events_checked++;
          if (ev.writes != NumPairs) fail($sformatf("%s: %0d pair writes", ev.name, ev.writes));
          if (ev.reads != NumPairs) fail($sformatf("%s: %0d pair reads", ev.name, ev.reads));
          if (write_offset < 0) write_offset = int'(ev.first_write - ev.w);
          if (ev.writes != 0 && int'(ev.first_write - ev.w) != write_offset) begin
            fail($sformatf(
                 "%s: first write at W + %0d, earlier events at W + %0d",
                 ev.name,
                 ev.first_write - ev.w,
                 write_offset
                 ));
          end
          pending.delete(i);
          break;
        end
      end
    endfunction
  endclass

  sort_bench bench = new();

  task automatic step();
    @(negedge clk);
    if (bench.now >= MaxCycles) begin
      $fatal(1, "FAIL tb_bpf_region_sorter: watchdog after %0d cycles", bench.now);
    end
    bench.clock(wr_en, wr_addr, wr_data, rd_data, rd_corrected, rd_uncorrectable);
    cands = bench.cands;
    cands_valid = bench.cands_valid;
    cands_tag = bench.cands_tag;
    sched = bench.sched;
    rd_en = bench.rd_en;
    rd_addr = bench.rd_addr;
  endtask

  task automatic schedule(sort_event ev, int unsigned gap);
    if (bench.pending.size() != 0) ev.w = bench.pending[$].w + gap;
    else if (bench.now + 2 >= T_SORT) ev.w = bench.now + 2 - T_SORT;
    else ev.w = 0;
    bench.pending.push_back(ev);
  endtask

  task automatic run_until_room();
    while (bench.pending.size() >= 5) step();
  endtask

  task automatic drain();
    while (bench.pending.size() != 0) step();
    repeat (20) step();
  endtask

  initial begin
    int unsigned random_events;

    if (!$value$plusargs("events=%d", random_events)) random_events = 2000;

    rst_n = 1'b0;
    cands_valid = 1'b0;
    sched = '0;
    cands = '0;
    cands_tag = '0;
    rd_en = 1'b0;
    rd_addr = '0;
    repeat (5) step();
    rst_n = 1'b1;
    repeat (40) step();

    // Directed lists
    schedule(bench.make_event("all 68 valid", NumCands, 65535, 1'b0), SLOT_CLOCKS);
    schedule(bench.make_event("none valid", 0, 65535, 1'b0), SLOT_CLOCKS);
    schedule(bench.make_event("one valid", 1, 65535, 1'b0), SLOT_CLOCKS);
    schedule(bench.make_event("31 valid", 31, 65535, 1'b0), SLOT_CLOCKS);
    run_until_room();
    schedule(bench.make_event("32 valid", 32, 65535, 1'b0), SLOT_CLOCKS);
    schedule(bench.make_event("33 valid", 33, 65535, 1'b0), SLOT_CLOCKS);
    schedule(bench.make_event("all equal pT", NumCands, 0, 1'b0), SLOT_CLOCKS);
    run_until_room();
    schedule(bench.make_event("pT 0 and 1", NumCands, 1, 1'b0), SLOT_CLOCKS);
    schedule(bench.make_event("largest last, all valid", NumCands, 65535, 1'b1), SLOT_CLOCKS);
    schedule(bench.make_event("largest last, few valid", 5, 65535, 1'b1), SLOT_CLOCKS);
    drain();

    // Random lists, back to back and spaced
    for (int unsigned k = 0; k < random_events; k++) begin
      int unsigned gap;
      run_until_room();
      gap = ($urandom_range(3) == 0) ? SLOT_CLOCKS + $urandom_range(100) : SLOT_CLOCKS;
      schedule(bench.random_event(), gap);
    end
    drain();

    // Reset during the rank pipeline and during the writes, then normal traffic
    for (int unsigned k = 0; k < 2; k++) begin
      sort_event target;
      for (int unsigned m = 0; m < 3; m++) schedule(bench.random_event(), SLOT_CLOCKS);
      target = bench.pending[1];
      while (bench.now < target.w + T_SORT + (k == 0 ? 8 : 26)) step();
      rst_n = 1'b0;
      bench.pending.delete();
      bench.reads_in_flight.delete();
      repeat ($urandom_range(1, 3)) step();
      rst_n = 1'b1;
      repeat (40) step();
      for (int unsigned m = 0; m < 6; m++) begin
        run_until_room();
        schedule(bench.random_event(), SLOT_CLOCKS);
      end
      drain();
    end

    $display("%0d events checked, first write at W + %0d, %0d checks, %0d errors",
             bench.events_checked, bench.write_offset, bench.checks, bench.errors);
    if (bench.errors == 0 && bench.events_checked > 0) begin
      $display("PASS tb_bpf_region_sorter");
      $finish;
    end else begin
      $display("FAIL tb_bpf_region_sorter");
      $fatal(1, "tb_bpf_region_sorter failed");
    end
  end

endmodule
