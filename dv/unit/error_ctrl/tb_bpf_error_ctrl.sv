// Error controller against a cycle model of the error word and counter rules

`include "bpf_assert.svh"

module tb_bpf_error_ctrl;
  import bpf_pkg::*;
  import bpf_reg_pkg::*;

  parameter int unsigned BUILD = BUILD_SMALL;
  localparam bit LARGE = BUILD == BUILD_LARGE;

  localparam int NumLinks = num_links(LARGE);
  localparam int NumRegions = num_regions(LARGE);
  localparam int Period = 4;
  localparam longint unsigned MaxCycles = 400000;
  localparam longint unsigned CountMax = 64'hFFFF_FFFF;

  logic clk = 1'b0;
  logic rst_n;

  always #(Period / 2) clk = ~clk;

  // DUT ports
  bpf_sched_t sched;
  bpf_tb_flags_t tb_flags;
  logic skip_pulse;
  logic resync_pulse;
  logic bc0_error_pulse;
  logic running;
  logic resync_active;
  logic ingress_valid;
  bpf_ingress_report_t ingress_report;
  bpf_tag_t ingress_tag;
  logic [NumLinks-1:0] eb_scrub;
  bpf_link_state_e [NumLinks-1:0] link_state;
  logic region_valid;
  bpf_tag_t region_tag;
  bpf_region_report_t [NumRegions-1:0] region_report;
  logic [NumRegions-1:0][1:0] cb_scrub;
  logic sorter_valid;
  bpf_tag_t sorter_tag;
  logic sorter_uncorrectable;
  logic [CB_CORRECTED_W-1:0] sorter_corrected;
  logic [1:0] ob_corrected;
  logic [1:0] ob_uncorrectable;
  logic event_sent;
  logic jet_overflow_valid;
  logic jet_overflow;
  bpf_tag_t jet_overflow_tag;
  logic tau_overflow;
  logic clear;
  logic epoch;
  logic abort_apb;
  logic rd_req;
  bpf_addr_t rd_addr;
  bpf_data_t rd_data;
  logic rd_ack;
  bpf_error_word_t err_word;
  logic err_word_valid;
  bpf_tag_t err_word_tag;

  bpf_error_ctrl #(
      .BUILD(BUILD)
  ) dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .sched_i               (sched),
      .tb_flags_i            (tb_flags),
      .skip_pulse_i          (skip_pulse),
      .resync_pulse_i        (resync_pulse),
      .bc0_error_pulse_i     (bc0_error_pulse),
      .running_i             (running),
      .resync_active_i       (resync_active),
      .ingress_valid_i       (ingress_valid),
      .ingress_report_i      (ingress_report),
      .ingress_tag_i         (ingress_tag),
      .eb_scrub_corrected_i  (eb_scrub),
      .link_state_i          (link_state),
      .region_valid_i        (region_valid),
      .region_tag_i          (region_tag),
      .region_report_i       (region_report),
      .cb_scrub_corrected_i  (cb_scrub),
      .sorter_valid_i        (sorter_valid),
      .sorter_tag_i          (sorter_tag),
      .sorter_uncorrectable_i(sorter_uncorrectable),
      .sorter_corrected_i    (sorter_corrected),
      .ob_corrected_i        (ob_corrected),
      .ob_uncorrectable_i    (ob_uncorrectable),
      .event_sent_i          (event_sent),
      .jet_overflow_valid_i  (jet_overflow_valid),
      .jet_overflow_i        (jet_overflow),
      .jet_overflow_tag_i    (jet_overflow_tag),
      .tau_overflow_i        (tau_overflow),
      .clear_i               (clear),
      .epoch_i               (epoch),
      .abort_apb_i           (abort_apb),
      .rd_req_i              (rd_req),
      .rd_addr_i             (rd_addr),
      .rd_data_o             (rd_data),
      .rd_ack_o              (rd_ack),
      .err_word_o            (err_word),
      .err_word_valid_o      (err_word_valid),
      .err_word_tag_o        (err_word_tag)
  );

  // Bookkeeping
  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned cycle = 0;
  int unsigned words_checked = 0;
  int unsigned reads_checked = 0;
  int unsigned saturated_seen = 0;
  int unsigned jet_reads = 0;
  int unsigned tau_reads = 0;
  int unsigned objects_sent = 0;
  int unsigned sent_jet_only = 0;
  int unsigned sent_tau_only = 0;
  int unsigned sent_both = 0;

  task automatic check(input string what, input logic condition);
    checks++;
    if (condition !== 1'b1) begin
      errors++;
      if (errors < 20) $display("error: %s (cycle %0d)", what, cycle);
    end
  endtask

  always @(posedge clk) begin
    if (cycle > MaxCycles) $fatal(1, "watchdog: no end after %0d cycles", MaxCycles);
  end

  // Model of the interface rules
  longint unsigned m_link[MAX_LINKS][4];
  longint unsigned m_region[MAX_REGIONS][NUM_KINDS][2];
  longint unsigned m_ecc[6];
  longint unsigned m_tb[4];
  logic [63:0] m_word[8];
  longint unsigned m_jet;
  longint unsigned m_tau;

  function automatic longint unsigned add_sat(longint unsigned value, longint unsigned increment);
    return (value + increment > CountMax) ? CountMax : value + increment;
  endfunction

  function automatic int popcount(logic [31:0] bits);
    int total = 0;
    for (int i = 0; i < 32; i++) total += int'(bits[i]);
    return total;
  endfunction

  task automatic model_reset();
    foreach (m_link[l, c]) m_link[l][c] = 0;
    foreach (m_region[r, k, x]) m_region[r][k][x] = 0;
    foreach (m_ecc[i]) m_ecc[i] = 0;
    foreach (m_tb[i]) m_tb[i] = 0;
    foreach (m_word[i]) m_word[i] = '0;
    m_jet = 0;
    m_tau = 0;
  endtask

  // Expected register value, by address, from the register table
  function automatic longint unsigned model_read(bpf_addr_t addr);
    int offset;
    if (addr == 12'h400) begin
      return {60'd0, abort_apb, resync_active, running, epoch};
    end
    if (addr == 12'h404) begin
      logic [63:0] value = '0;
      for (int l = 0; l < NumLinks; l++) value[2*l+:2] = link_state[l];
      return value;
    end
    if (addr >= 12'h500 && addr < 12'h600) begin
      offset = int'(addr) - 'h500;
      return (offset / 16 < NumLinks) ? m_link[offset/16][(offset%16)/4] : 0;
    end
    if (addr >= 12'h600 && addr < 12'h720) begin
      offset = int'(addr) - 'h600;
      return (offset / 32 < NumRegions) ? m_region[offset/32][(offset%32)/8][(offset%8)/4] : 0;
    end
    if (addr >= 12'h720 && addr < 12'h738) return m_ecc[(int'(addr)-'h720)/4];
    if (addr >= 12'h740 && addr < 12'h750) return m_tb[(int'(addr)-'h740)/4];
    if (addr == 12'h750) return m_jet;
    if (addr == 12'h754) return m_tau;
    return 0;
  endfunction

  // Events of the current traffic phase
  typedef struct {
    bpf_tag_t tag;
    longint unsigned start;
    longint unsigned ingress_at;
    longint unsigned region_at;
    longint unsigned sorter_at;
    longint unsigned frame_at;
    bpf_tb_flags_t flags;
    bpf_ingress_report_t ingress;
    bpf_region_report_t [MAX_REGIONS-1:0] region;
    logic sorter_unc;
    logic [CB_CORRECTED_W-1:0] sorter_corr;
    longint unsigned bank_at;
    longint unsigned out_at;
    longint unsigned sent_at;
    logic jet_flag;
    logic tau_flag;
  } event_t;

  event_t events[$];
  int unsigned next_seq = 0;
  int unsigned next_slot = 0;

  // Object phases follow the real spacing: out strobes at least a slot apart, the trailer 67
  // clocks after the out strobe, and the object bank written in the 40 clocks before the strobe
  logic objects_phase = 1'b0;
  int unsigned jet_chance = 0;
  int unsigned tau_chance = 0;
  localparam int unsigned OutAfterFrame = T_OUT - T_FRAME;
  localparam int unsigned SentAfterOut = OUT_LEAD + OUT_WORDS - 1;

  function automatic logic [9:0] small_count(int unsigned chance);
    if ($urandom_range(99) >= chance) return '0;
    return ($urandom_range(9) == 0) ? 10'($urandom_range(1023)) : 10'($urandom_range(5));
  endfunction

  task automatic plan_events(input int count, input int unsigned period,
                             input longint unsigned first, input int unsigned error_chance);
    for (int n = 0; n < count; n++) begin
      event_t e;
      e.start = first + longint'(n) * period;
      e.ingress_at = e.start + 1 + 64'($urandom_range(period - 1));
      e.region_at = e.start + 2 * period + 1 + 64'($urandom_range(period - 1));
      e.sorter_at = e.start + 4 * period + 1 + 64'($urandom_range(period - 1));
      e.frame_at = e.start + 6 * period;
      e.out_at = e.frame_at + OutAfterFrame;
      e.sent_at = e.out_at + SentAfterOut;
      e.bank_at = e.out_at - 64'($urandom_range(1, 40));
      e.jet_flag = ($urandom_range(99) < jet_chance);
      e.tau_flag = ($urandom_range(99) < tau_chance);
      e.tag = '{
          seq: 3'(next_seq),
          epoch: 1'($urandom_range(1)),
          slot: 10'(next_slot % SLOTS_PER_ORBIT),
          bx: 12'($urandom_range(3563)),
          orbit: 24'($urandom)
      };
      next_seq++;
      next_slot++;
      e.flags   = ($urandom_range(99) < error_chance) ? 3'($urandom_range(7)) : '0;
      e.ingress = '0;
      if ($urandom_range(99) < error_chance) begin
        e.ingress.crc = 16'($urandom);
        e.ingress.id_mismatch = 16'($urandom);
        e.ingress.missing = 16'($urandom);
        e.ingress.lock_lost = 16'($urandom) & 16'($urandom);
        e.ingress.ecc_uncorrectable = ($urandom_range(3) == 0);
        e.ingress.ecc_corrected = EB_CORRECTED_W'($urandom_range(MAX_LINKS * PAYLOAD_WORDS));
      end
      e.region = '0;
      for (int r = 0; r < MAX_REGIONS; r++) begin
        for (int k = 0; k < NUM_KINDS; k++) begin
          e.region[r].core_trunc[k] = small_count(error_chance);
          e.region[r].halo_drop[k]  = small_count(error_chance);
        end
        e.region[r].overflow = (e.region[r].core_trunc != '0) || (e.region[r].halo_drop != '0);
      end
      e.sorter_unc = ($urandom_range(99) < error_chance / 2);
      e.sorter_corr = ($urandom_range(99) < error_chance) ?
          CB_CORRECTED_W'($urandom_range(MAX_REGIONS * REGION_TOP)) : '0;
      events.push_back(e);
    end
  endtask

  // Per-cycle random background and requests from the test sequence
  int unsigned pulse_chance = 0;
  logic clear_request = 1'b0;
  int unsigned read_chance = 0;
  int unsigned clear_chance = 0;
  int unsigned read_gap = 0;
  logic read_request = 1'b0;
  bpf_addr_t read_request_addr;

  task automatic drive_idle();
    sched = '0;
    tb_flags = '0;
    skip_pulse = 1'b0;
    resync_pulse = 1'b0;
    bc0_error_pulse = 1'b0;
    ingress_valid = 1'b0;
    ingress_report = '0;
    ingress_tag = '0;
    eb_scrub = '0;
    region_valid = 1'b0;
    region_tag = '0;
    region_report = '0;
    cb_scrub = '0;
    sorter_valid = 1'b0;
    sorter_tag = '0;
    sorter_uncorrectable = 1'b0;
    sorter_corrected = '0;
    ob_corrected = '0;
    ob_uncorrectable = '0;
    event_sent = 1'b0;
    jet_overflow_valid = 1'b0;
    jet_overflow = 1'b0;
    jet_overflow_tag = '0;
    tau_overflow = 1'b0;
    clear = 1'b0;
    rd_req = 1'b0;
    rd_addr = '0;
  endtask

  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic drive_cycle();
    drive_idle();
    foreach (events[i]) begin
      if (events[i].start == cycle) begin
        sched.slot_start = '{pulse: 1'b1, tag: events[i].tag};
        tb_flags = events[i].flags;
      end
      if (events[i].ingress_at == cycle) begin
        ingress_valid = 1'b1;
        ingress_report = events[i].ingress;
        ingress_tag = events[i].tag;
      end
      if (events[i].region_at == cycle) begin
        region_valid = 1'b1;
        region_tag   = events[i].tag;
        for (int r = 0; r < NumRegions; r++) region_report[r] = events[i].region[r];
      end
      if (events[i].sorter_at == cycle) begin
        sorter_valid = 1'b1;
        sorter_tag = events[i].tag;
        sorter_uncorrectable = events[i].sorter_unc;
        sorter_corrected = events[i].sorter_corr;
      end
      if (events[i].frame_at == cycle) begin
        sched.frame = '{pulse: 1'b1, tag: events[i].tag};
      end
    end
    if (objects_phase) begin
      jet_overflow = 1'($urandom_range(1));
      jet_overflow_tag = {$urandom, $urandom};
      tau_overflow = 1'($urandom_range(1));
      foreach (events[i]) begin
        if (events[i].bank_at == cycle) begin
          jet_overflow_valid = 1'b1;
          jet_overflow = events[i].jet_flag;
          jet_overflow_tag = events[i].tag;
          tau_overflow = events[i].tau_flag;
        end
        if (events[i].out_at == cycle) begin
          sched.out = '{pulse: 1'b1, tag: events[i].tag};
        end
      end
    end
    skip_pulse = chance(pulse_chance);
    resync_pulse = chance(pulse_chance);
    bc0_error_pulse = chance(pulse_chance);
    event_sent = chance(pulse_chance);
    if (objects_phase) begin
      foreach (events[i]) begin
        if (events[i].sent_at == cycle) event_sent = 1'b1;
      end
    end
    for (int l = 0; l < NumLinks; l++) eb_scrub[l] = chance(pulse_chance / 2);
    for (int r = 0; r < NumRegions; r++) begin
      for (int bank = 0; bank < 2; bank++) cb_scrub[r][bank] = chance(pulse_chance / 2);
    end
    // Both output links can report on one clock
    ob_corrected = 2'(chance(pulse_chance / 2)) + 2'(chance(pulse_chance / 2));
    ob_uncorrectable = 2'(chance(pulse_chance / 4)) + 2'(chance(pulse_chance / 4));
    clear = clear_request || chance(clear_chance);
    rd_req = read_request;
    rd_addr = read_request_addr;
    if (!read_request && read_gap == 0 && chance(read_chance)) begin
      rd_req  = 1'b1;
      rd_addr = bpf_addr_t'('h500 + 4 * $urandom_range(('h738 - 'h500) / 4 - 1));
      if (objects_phase && chance(60)) rd_addr = bpf_addr_t'('h74C + 4 * $urandom_range(2));
    end
  endtask

  // Model update with the inputs sampled at this edge
  logic expect_word_valid = 1'b0;
  logic [63:0] expect_word;
  bpf_tag_t expect_tag;

  task automatic model_clock();
    logic [15:0] link_bits;
    logic [31:0] scrub_bits;
    link_bits = 16'((32'd1 << NumLinks) - 1);
    expect_word_valid = sched.frame.pulse;

    // Error words
    if (sched.slot_start.pulse) begin
      m_word[sched.slot_start.tag.seq] = '0;
      m_word[sched.slot_start.tag.seq][59] = tb_flags.skipped;
      m_word[sched.slot_start.tag.seq][58] = tb_flags.resync;
      m_word[sched.slot_start.tag.seq][60] = tb_flags.bc0_error;
    end
    if (ingress_valid) begin
      m_word[ingress_tag.seq][15:0] |= ingress_report.crc & link_bits;
      m_word[ingress_tag.seq][31:16] |= ingress_report.id_mismatch & link_bits;
      m_word[ingress_tag.seq][47:32] |= ingress_report.missing & link_bits;
      m_word[ingress_tag.seq][57] |= ingress_report.ecc_uncorrectable;
    end
    if (region_valid) begin
      for (int r = 0; r < NumRegions; r++) begin
        m_word[region_tag.seq][48+r] |= region_report[r].overflow;
      end
    end
    if (sorter_valid) m_word[sorter_tag.seq][57] |= sorter_uncorrectable;
    if (sched.frame.pulse) begin
      expect_word = m_word[sched.frame.tag.seq];
      expect_tag  = sched.frame.tag;
    end

    // Counters, the clear wins over every increment of its clock
    if (clear) begin
      model_reset_counters();
      return;
    end
    if (ingress_valid) begin
      for (int l = 0; l < NumLinks; l++) begin
        m_link[l][0] = add_sat(m_link[l][0], 64'(ingress_report.crc[l]));
        m_link[l][1] = add_sat(m_link[l][1], 64'(ingress_report.id_mismatch[l]));
        m_link[l][2] = add_sat(m_link[l][2], 64'(ingress_report.missing[l]));
        m_link[l][3] = add_sat(m_link[l][3], 64'(ingress_report.lock_lost[l]));
      end
      m_ecc[0] = add_sat(m_ecc[0], 64'(ingress_report.ecc_corrected));
      m_ecc[1] = add_sat(m_ecc[1], 64'(ingress_report.ecc_uncorrectable));
    end
    if (region_valid) begin
      for (int r = 0; r < NumRegions; r++) begin
        for (int k = 0; k < NUM_KINDS; k++) begin
          m_region[r][k][0] = add_sat(m_region[r][k][0], 64'(region_report[r].core_trunc[k]));
          m_region[r][k][1] = add_sat(m_region[r][k][1], 64'(region_report[r].halo_drop[k]));
        end
      end
    end
    if (sorter_valid) begin
      m_ecc[2] = add_sat(m_ecc[2], 64'(sorter_corrected));
      m_ecc[3] = add_sat(m_ecc[3], 64'(sorter_uncorrectable));
    end
    scrub_bits = 32'(eb_scrub);
    m_ecc[0] = add_sat(m_ecc[0], 64'(popcount(scrub_bits)));
    scrub_bits = 32'(cb_scrub);
    m_ecc[2] = add_sat(m_ecc[2], 64'(popcount(scrub_bits)));
    m_ecc[4] = add_sat(m_ecc[4], 64'(ob_corrected));
    m_ecc[5] = add_sat(m_ecc[5], 64'(ob_uncorrectable));
    m_tb[0] = add_sat(m_tb[0], 64'(skip_pulse));
    m_tb[1] = add_sat(m_tb[1], 64'(resync_pulse));
    m_tb[2] = add_sat(m_tb[2], 64'(bc0_error_pulse));
    m_tb[3] = add_sat(m_tb[3], 64'(event_sent));
    if (objects_phase && event_sent) begin
      foreach (events[i]) begin
        if (events[i].sent_at == cycle) begin
          objects_sent++;
          if (events[i].jet_flag && events[i].tau_flag) sent_both++;
          else if (events[i].jet_flag) sent_jet_only++;
          else if (events[i].tau_flag) sent_tau_only++;
          m_jet = add_sat(m_jet, 64'(events[i].jet_flag));
          m_tau = add_sat(m_tau, 64'(events[i].tau_flag));
        end
      end
    end
  endtask

  task automatic model_reset_counters();
    foreach (m_link[l, c]) m_link[l][c] = 0;
    foreach (m_region[r, k, x]) m_region[r][k][x] = 0;
    foreach (m_ecc[i]) m_ecc[i] = 0;
    foreach (m_tb[i]) m_tb[i] = 0;
    m_jet = 0;
    m_tau = 0;
  endtask

  // Reads in flight: the value must lie between the model at the request and at the ack
  typedef struct {
    bpf_addr_t addr;
    longint unsigned low;
    longint unsigned requested;
  } read_t;

  read_t reads[$];
  int read_latency = -1;
  bpf_data_t last_read[bpf_addr_t];

  task automatic check_outputs();
    check($sformatf("error word valid %0d expected %0d", err_word_valid, expect_word_valid),
          err_word_valid == expect_word_valid);
    if (expect_word_valid && err_word_valid) begin
      words_checked++;
      check($sformatf("error word %h expected %h", err_word, expect_word), err_word == expect_word);
      check("error word tag", err_word_tag == expect_tag);
    end
    if (rd_ack) begin
      read_t r;
      longint unsigned high;
      if (reads.size() == 0) begin
        check("acknowledge without a read", 1'b0);
        return;
      end
      r = reads.pop_front();
      if (read_latency < 0) read_latency = int'(cycle - r.requested);
      check($sformatf("read latency %0d, first was %0d", cycle - r.requested, read_latency),
            int'(cycle - r.requested) == read_latency && read_latency <= 4);
      high = model_read(r.addr);
      reads_checked++;
      if (rd_data == 32'hFFFF_FFFF) saturated_seen++;
      if (r.addr == 12'h750) jet_reads++;
      if (r.addr == 12'h754) tau_reads++;
      last_read[r.addr] = rd_data;
      check($sformatf("read %h = %h, expected %h to %h", r.addr, rd_data, r.low, high),
            64'(rd_data) >= r.low && 64'(rd_data) <= high);
    end
  endtask

  // JET_OVERFLOW and TAU_OVERFLOW count an event on the same clock as EVENTS does
  logic [1:0][31:0] last_overflow_count = '0;
  logic [31:0] last_event_count = '0;

  task automatic check_overflow_with_events();
    logic [1:0][31:0] overflow_count;
    logic [31:0] event_count;
    overflow_count = dut.overflow_count_q;
    event_count = dut.tb_count_q[TB_EVENTS];
    for (int f = 0; f < 2; f++) begin
      if (overflow_count[f] == last_overflow_count[f] + 1) begin
        check($sformatf(
              "%s %0d to %0d while EVENTS %0d to %0d",
              f == 0 ? "JET_OVERFLOW" : "TAU_OVERFLOW",
              last_overflow_count[f],
              overflow_count[f],
              last_event_count,
              event_count
              ), event_count == last_event_count + 1 || last_event_count == 32'hFFFF_FFFF);
      end
    end
    last_overflow_count = overflow_count;
    last_event_count = event_count;
  endtask

  // One clock: drive at the falling edge, model and check at the rising edge. The clock runs in
  // a process of its own, and step() only asks for it, because Verilator inlines a task at every
  // call and this body with the model took most of the testbench's build time.
  int unsigned steps_asked = 0;
  int unsigned steps_done = 0;

  task automatic step();
    steps_asked++;
    wait (steps_done == steps_asked);
  endtask

  initial begin : clock_steps
    forever begin
      wait (steps_asked != steps_done);
      @(negedge clk);
      drive_cycle();
      if (rd_req) begin
        reads.push_back('{addr: rd_addr, low: model_read(rd_addr), requested: cycle});
        read_gap = 3;
      end else if (read_gap != 0) begin
        read_gap--;
      end
      @(posedge clk);
      if (rst_n) model_clock();
      cycle++;
      #1;
      if (rst_n) check_outputs();
      if (rst_n) check_overflow_with_events();
      drive_idle();
      clear_request = 1'b0;
      read_request  = 1'b0;
      steps_done++;
    end
  end

  task automatic run(input longint unsigned last);
    while (cycle < last) step();
  endtask

  task automatic read_register(input bpf_addr_t addr);
    while (read_gap != 0) step();
    read_request = 1'b1;
    read_request_addr = addr;
    step();
    repeat (6) step();
  endtask

  task automatic read_all();
    read_register(12'h400);
    read_register(12'h404);
    for (int a = 'h500; a <= 'h754; a += 4) begin
      if (a >= 'h738 && a < 'h740) continue;
      read_register(bpf_addr_t'(a));
    end
  endtask

  task automatic traffic(input int count, input int unsigned period,
                         input int unsigned error_chance, input int unsigned pulses);
    longint unsigned first = cycle + 3;
    events.delete();
    plan_events(count, period, first, error_chance);
    pulse_chance = pulses;
    run(first + 64'(count + 7) * period);
    pulse_chance = 0;
    repeat (4) step();
  endtask

  task automatic reset_core();
    @(negedge clk);
    rst_n = 1'b0;
    events.delete();
    reads.delete();
    expect_word_valid = 1'b0;
    model_reset();
    next_seq = 0;
    repeat (3) step();
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) step();
  endtask

  task automatic objects_traffic(input int count, input int unsigned period,
                                 input int unsigned jet_percent, input int unsigned tau_percent);
    longint unsigned first = cycle + 3;
    events.delete();
    objects_phase = 1'b1;
    jet_chance = jet_percent;
    tau_chance = tau_percent;
    plan_events(count, period, first, 50);
    run(first + 64'(count - 1) * period + 6 * period + OutAfterFrame + SentAfterOut + 3);
    repeat (4) step();
    objects_phase = 1'b0;
  endtask

  // Sim-only preload of every counter of the DUT and of the model
  task automatic preload(input longint unsigned base);
    @(negedge clk);
    for (int l = 0; l < NumLinks; l++) begin
      for (int c = 0; c < 4; c++) begin
        m_link[l][c] = base - longint'($urandom_range(3));
        dut.link_count_q[l][c] = 32'(m_link[l][c]);
      end
    end
    for (int r = 0; r < NumRegions; r++) begin
      for (int k = 0; k < NUM_KINDS; k++) begin
        for (int x = 0; x < 2; x++) begin
          m_region[r][k][x] = base - longint'($urandom_range(700));
          dut.region_count_q[r][k][x] = 32'(m_region[r][k][x]);
        end
      end
    end
    for (int i = 0; i < 6; i++) begin
      m_ecc[i] = base - longint'($urandom_range(300));
      dut.ecc_count_q[i] = 32'(m_ecc[i]);
    end
    for (int i = 0; i < 4; i++) begin
      m_tb[i] = base - longint'($urandom_range(3));
      dut.tb_count_q[i] = 32'(m_tb[i]);
    end
    m_jet = base - longint'($urandom_range(3));
    m_tau = base - longint'($urandom_range(3));
    dut.overflow_count_q[0] = 32'(m_jet);
    dut.overflow_count_q[1] = 32'(m_tau);
  endtask

  initial begin
    drive_idle();
    running = 1'b0;
    resync_active = 1'b0;
    epoch = 1'b0;
    abort_apb = 1'b0;
    link_state = '0;
    model_reset();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) step();

    // Reset values
    read_all();

    // Error words only
    traffic(24, 12, 100, 0);

    // Error words with every counter input busy, and status inputs
    traffic(40, 10, 60, 30);
    for (int n = 0; n < 8; n++) begin
      running = 1'($urandom_range(1));
      resync_active = 1'($urandom_range(1));
      epoch = 1'($urandom_range(1));
      abort_apb = 1'($urandom_range(1));
      for (int l = 0; l < NumLinks; l++) link_state[l] = bpf_link_state_e'($urandom_range(3));
      read_register(12'h400);
      read_register(12'h404);
    end
    read_all();

    // Reads during traffic
    read_chance = 30;
    traffic(30, 9, 70, 40);
    read_chance = 0;
    read_all();

    // Clear on clocks with increments
    clear_chance = 4;
    traffic(30, 9, 80, 60);
    clear_chance = 0;
    read_all();

    // Saturation from a preload just below the maximum
    preload(CountMax - 2);
    traffic(20, 10, 100, 60);
    read_all();
    check($sformatf("saturated reads seen %0d", saturated_seen), saturated_seen > 20);

    // Clear wins at saturation too
    clear_request = 1'b1;
    pulse_chance  = 100;
    step();
    pulse_chance = 0;
    repeat (4) step();
    read_all();

    // Core reset in the middle of traffic, then traffic again
    events.delete();
    plan_events(12, 10, cycle + 3, 100);
    pulse_chance = 30;
    run(cycle + 50);
    pulse_chance = 0;
    reset_core();
    read_all();
    traffic(20, 11, 80, 30);
    read_all();

    // Jet and tau overflow counts, at the real slot spacing, with reads and clears during
    // traffic. A core reset first leaves no object flag behind from the random event_sent pulses
    // above.
    reset_core();
    read_chance = 30;
    objects_traffic(30, SLOT_CLOCKS, 50, 50);
    read_all();
    objects_traffic(20, SLOT_CLOCKS + 9, 80, 30);
    read_all();
    check($sformatf(
          "JET_OVERFLOW %0d, TAU_OVERFLOW %0d after %0d events sent", m_jet, m_tau, objects_sent),
          m_jet > 10 && m_jet < 50 && m_tau > 5 && m_tau < 45 && objects_sent == 50);

    // Tau flag alone, then both flags in every event, from zero. No read may be in flight at the
    // clear, because the read check takes the model's values at the request and the acknowledge.
    read_chance = 0;
    repeat (8) step();
    clear_request = 1'b1;
    step();
    repeat (4) step();
    objects_traffic(10, SLOT_CLOCKS, 0, 100);
    read_register(12'h750);
    read_register(12'h754);
    check($sformatf("tau flag alone, %0d and %0d", last_read[12'h750], last_read[12'h754]),
          last_read[12'h750] == 0 && last_read[12'h754] == 10);
    objects_traffic(10, SLOT_CLOCKS, 100, 100);
    read_register(12'h750);
    read_register(12'h754);
    check($sformatf("both flags, %0d and %0d", last_read[12'h750], last_read[12'h754]),
          last_read[12'h750] == 10 && last_read[12'h754] == 20);
    check($sformatf(
          "events sent with both flags %0d, jet only %0d, tau only %0d",
          sent_both,
          sent_jet_only,
          sent_tau_only
          ), sent_both > 10 && sent_jet_only > 0 && sent_tau_only > 10);

    // A core reset between an out strobe and its trailer drops the held flags, so later
    // event_sent pulses count nothing
    events.delete();
    objects_phase = 1'b1;
    jet_chance = 100;
    tau_chance = 100;
    plan_events(4, SLOT_CLOCKS, cycle + 3, 50);
    run(events[2].out_at + 10);
    objects_phase = 1'b0;
    check("overflow flags held before the core reset", dut.overflow_out_q != '0);
    reset_core();
    traffic(10, 10, 50, 30);
    read_register(12'h750);
    read_register(12'h754);
    check($sformatf(
          "no count after the core reset, %0d and %0d", last_read[12'h750], last_read[12'h754]),
          last_read[12'h750] == 0 && last_read[12'h754] == 0);

    // Clears during traffic
    reset_core();
    clear_chance = 2;
    objects_traffic(30, SLOT_CLOCKS, 70, 70);
    clear_chance = 0;
    read_all();

    // Saturation and CLEAR
    read_chance = 30;
    saturated_seen = 0;
    preload(CountMax - 2);
    objects_traffic(12, SLOT_CLOCKS, 100, 100);
    read_chance = 0;
    read_register(12'h750);
    read_register(12'h754);
    check(
        $sformatf(
        "JET_OVERFLOW and TAU_OVERFLOW saturate, %h and %h", last_read[12'h750], last_read[12'h754]
        ), last_read[12'h750] == 32'hFFFF_FFFF && last_read[12'h754] == 32'hFFFF_FFFF);
    read_all();
    check($sformatf("saturated reads seen %0d", saturated_seen), saturated_seen > 20);
    clear_request = 1'b1;
    step();
    repeat (4) step();
    read_register(12'h750);
    read_register(12'h754);
    check("JET_OVERFLOW and TAU_OVERFLOW cleared",
          last_read[12'h750] == 0 && last_read[12'h754] == 0);

    $display(
        "%0d checks, %0d errors, %0d error words, %0d reads, %0d of JET_OVERFLOW, %0d of TAU_OVERFLOW",
        checks, errors, words_checked, reads_checked, jet_reads, tau_reads);
    if (errors == 0 && words_checked > 100 && reads_checked > 500 && jet_reads > 20 &&
        tau_reads > 20) begin
      $display("PASS bpf_error_ctrl");
    end else begin
      $display("FAIL bpf_error_ctrl");
    end
    $finish;
  end

endmodule
