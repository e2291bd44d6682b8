// Register block crossings under APB and core resets at fractions of a clock, with the error
// controller

module tb_bpf_regs_cross;
  import bpf_pkg::*;
  import bpf_reg_pkg::*;

  parameter int unsigned BUILD = BUILD_SMALL;

  localparam int NumLinks = num_links(BUILD);
  localparam real ClkPeriod = 2.268;
  localparam longint unsigned FlipGuard = 640;
  localparam longint unsigned MaxClocks = 3_000_000;
  localparam real Slack = 0.002;

  localparam bpf_addr_t RegSkipped = REG_TB_COUNT;
  localparam bpf_addr_t RegResyncs = REG_TB_COUNT + 4;
  localparam bpf_addr_t RegBc0Errors = REG_TB_COUNT + 8;
  localparam bpf_addr_t RegEvents = REG_TB_COUNT + 12;

  // Clocks and resets
  logic clk = 1'b0;
  logic pclk = 1'b0;
  real  pclk_period;
  real  pclk_start;
  logic rst_n_in = 1'b1;
  logic presetn_in = 1'b1;
  logic rst_n;
  logic prst_n;

  initial begin
    if (!$value$plusargs("pclk_period=%f", pclk_period)) pclk_period = 10.0;
    if (!$value$plusargs("pclk_start=%f", pclk_start)) pclk_start = 0.37;
    #(pclk_start);
    forever #(pclk_period / 2.0) pclk = ~pclk;
  end

  initial forever #(ClkPeriod / 2.0) clk = ~clk;

  bpf_reset_sync u_core_reset (
      .clk_i (clk),
      .rst_ni(rst_n_in),
      .rst_no(rst_n)
  );

  bpf_reset_sync u_apb_reset (
      .clk_i (pclk),
      .rst_ni(presetn_in),
      .rst_no(prst_n)
  );

  // APB
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  bpf_addr_t paddr = '0;
  bpf_data_t pwdata = '0;
  bpf_data_t prdata;
  logic pready;
  logic pslverr;

  // Core side
  logic orbit_start = 1'b0;
  bpf_cfg_t [1:0] cfg;
  logic epoch;
  logic abort_apb;
  logic resync_req;
  logic clear;
  logic rd_req;
  bpf_addr_t rd_addr;
  bpf_data_t rd_data;
  logic rd_ack;
  logic running = 1'b1;
  logic resync_active = 1'b0;
  logic event_sent = 1'b0;
  logic skip_pulse = 1'b0;
  logic resync_pulse = 1'b0;
  bpf_link_state_e [NumLinks-1:0] link_state = '0;

  bpf_register_block #(
      .BUILD(BUILD)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .pclk_i       (pclk),
      .presetn_i    (prst_n),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .paddr_i      (paddr),
      .pwdata_i     (pwdata),
      .prdata_o     (prdata),
      .pready_o     (pready),
      .pslverr_o    (pslverr),
      .orbit_start_i(orbit_start),
      .cfg_o        (cfg),
      .epoch_o      (epoch),
      .abort_apb_o  (abort_apb),
      .resync_req_o (resync_req),
      .clear_o      (clear),
      .rd_req_o     (rd_req),
      .rd_addr_o    (rd_addr),
      .rd_data_i    (rd_data),
      .rd_ack_i     (rd_ack)
  );

  bpf_error_ctrl #(
      .BUILD(BUILD)
  ) u_error_ctrl (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .sched_i               ('0),
      .tb_flags_i            ('0),
      .skip_pulse_i          (skip_pulse),
      .resync_pulse_i        (resync_pulse),
      .bc0_error_pulse_i     (1'b0),
      .running_i             (running),
      .resync_active_i       (resync_active),
      .ingress_valid_i       (1'b0),
      .ingress_report_i      ('0),
      .ingress_tag_i         ('0),
      .eb_scrub_corrected_i  ('0),
      .link_state_i          (link_state),
      .region_valid_i        (1'b0),
      .region_tag_i          ('0),
      .region_report_i       ('0),
      .cb_scrub_corrected_i  ('0),
      .sorter_valid_i        (1'b0),
      .sorter_tag_i          ('0),
      .sorter_uncorrectable_i(1'b0),
      .sorter_corrected_i    ('0),
      .ob_corrected_i        ('0),
      .ob_uncorrectable_i    ('0),
      .jet_overflow_valid_i  (1'b0),
      .jet_overflow_i        (1'b0),
      .jet_overflow_tag_i    ('0),
      .tau_overflow_i        (1'b0),
      .event_sent_i          (event_sent),
      .clear_i               (clear),
      .epoch_i               (epoch),
      .abort_apb_i           (abort_apb),
      .rd_req_i              (rd_req),
      .rd_addr_i             (rd_addr),
      .rd_data_o             (rd_data),
      .rd_ack_o              (rd_ack),
      /* verilator lint_off PINCONNECTEMPTY */
      .err_word_o            (),
      .err_word_valid_o      (),
      .err_word_tag_o        ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Bookkeeping per case and per kind of failure
  int unsigned errors = 0;
  int unsigned checks = 0;
  string case_name = "power-on";
  string phase = "power-on";
  int unsigned case_errors[string];
  int unsigned case_checks[string];
  int unsigned kind_errors[string];

  function automatic void check(input string kind, input logic condition, input string detail);
    checks++;
    case_checks[case_name]++;
    if (condition !== 1'b1) begin
      errors++;
      case_errors[case_name]++;
      kind_errors[{case_name, ": ", kind}]++;
      if (kind_errors[{case_name, ": ", kind}] <= 8) begin
        $display("error: [%s] %s: %s at %0.3f ns", phase, kind, detail, $realtime);
      end
    end
  endfunction

  // Edge times
  realtime pclk_rise = 0.0;
  realtime clk_rise = 0.0;

  always @(posedge pclk) pclk_rise = $realtime;
  always @(posedge clk) clk_rise = $realtime;

  function automatic real next_pclk_rise(input real after);
    real rise = pclk_rise;
    while (rise <= after) rise += pclk_period;
    return rise;
  endfunction

  function automatic real grid_distance(input real t, input real origin, input real step);
    real offset = t - origin;
    real phase_in = offset - $floor(offset / step) * step;
    return phase_in < step - phase_in ? phase_in : step - phase_in;
  endfunction

  // Keeps both ends of a reset pulse a few ps off every clock edge, so that no edge meets the
  // reset on the same time step, where the order would be up to the simulator
  function automatic logic clear_of_edges(input real t);
    return grid_distance(t, pclk_rise, pclk_period / 2.0) > 0.004 &&
        grid_distance(t, clk_rise, ClkPeriod / 2.0) > 0.004;
  endfunction

  function automatic real off_edges(input real t, input real width);
    real start = t;
    for (int n = 0; n < 40; n++) begin
      if (clear_of_edges(start) && clear_of_edges(start + width)) break;
      start += 0.009;
    end
    return start;
  endfunction

  // APB reset window: pclk rises since the last release of presetn_i
  int unsigned release_rises = 0;
  int unsigned apb_resets = 0;
  realtime open_time = 0.0;

  always @(posedge pclk or negedge presetn_in) begin
    if (!presetn_in) begin
      release_rises <= 0;
    end else begin
      if (release_rises < 1000) release_rises <= release_rises + 1;
      if (release_rises == 2) open_time <= $realtime;
    end
  end

  realtime reset_fall = -1.0;

  always @(negedge presetn_in) begin
    apb_resets++;
    reset_fall = $realtime;
  end

  // Core clock monitor: flips, bank writes, request pulses and the counter model
  longint unsigned clocks = 0;
  longint unsigned last_flip = 0;
  longint unsigned last_bank_write = 0;
  int unsigned flips = 0;
  logic guard_armed = 1'b0;
  int unsigned bank_writes = 0;
  int unsigned abort_rises = 0;
  int unsigned abort_falls = 0;
  logic monitor_armed = 1'b0;
  bpf_cfg_t [1:0] cfg_prev;
  logic epoch_prev;
  logic abort_prev;

  // Request pulses are counted against the CTRL write that opened a segment for their bit
  logic [2:0] segment_open = '0;
  logic [2:0] segment_cut = '0;
  logic [2:0] segment_error = '0;
  int unsigned segment_pulses[3] = '{0, 0, 0};
  realtime segment_first[3] = '{0.0, 0.0, 0.0};
  int unsigned stray_pulses = 0;
  int unsigned request_pulses[3] = '{0, 0, 0};

  // Rises of the request outputs, which also catch a pulse that a core reset cuts before it is
  // counted
  logic [2:0] segment_core_cut = '0;
  logic [2:0] segment_dropped = '0;
  int unsigned segment_takes[3] = '{0, 0, 0};
  realtime segment_take[3] = '{0.0, 0.0, 0.0};
  logic take_watch = 1'b0;

  // Core reset record
  realtime core_fall = -1.0;
  logic m_config_lost = 1'b0;
  logic m_abort_core = 1'b0;

  // Counter model: increments from the driven pulses, cleared by a completed CLEAR write
  longint unsigned m_events = 0;
  longint unsigned m_skipped = 0;
  longint unsigned m_resyncs = 0;

  function automatic string bit_name(input int index);
    return index == CTRL_RESYNC ? "RESYNC" : index == CTRL_CLEAR ? "CLEAR" : "COMMIT";
  endfunction

  realtime last_pulse[3] = '{0.0, 0.0, 0.0};

  function automatic void note_take(input int index);
    if (!take_watch) return;
    if (segment_open[index]) begin
      if (segment_takes[index] == 0) segment_take[index] = $realtime;
      segment_takes[index]++;
    end else begin
      check("request at the core without a write", 1'b0, $sformatf(
            "%s raised at %0.3f ns", bit_name(index), $realtime));
    end
  endfunction

  always @(posedge resync_req) note_take(CTRL_RESYNC);
  always @(posedge clear) note_take(CTRL_CLEAR);

  function automatic void count_request(input int index);
    request_pulses[index]++;
    last_pulse[index] = $realtime;
    if (segment_open[index]) begin
      if (segment_pulses[index] == 0) segment_first[index] = $realtime;
      segment_pulses[index]++;
    end else begin
      stray_pulses++;
      check("request at the core without a write", 1'b0, $sformatf(
            "%s pulse at core clock %0d", bit_name(index), clocks));
    end
  endfunction

  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (clocks > MaxClocks) $fatal(1, "watchdog: no end after %0d core clocks", MaxClocks);
    if (rst_n) begin
      if (resync_req) count_request(CTRL_RESYNC);
      if (clear) count_request(CTRL_CLEAR);
    end
    if (rst_n && monitor_armed) begin
      if (event_sent) m_events++;
      if (skip_pulse) m_skipped++;
      if (resync_pulse) m_resyncs++;
      if (epoch != epoch_prev) begin
        flips++;
        guard_armed = 1'b1;
        last_flip   = clocks;
      end
      if (abort_apb && !abort_prev) abort_rises++;
      if (!abort_apb && abort_prev) abort_falls++;
      for (int b = 0; b < 2; b++) begin
        bpf_cfg_t now;
        bpf_cfg_t previous;
        now = cfg[b];
        previous = cfg_prev[b];
        if (now != previous) begin
          bank_writes++;
          last_bank_write = clocks;
          check("bank write", b != int'(epoch_prev), $sformatf("bank %0d written while active", b));
          check("bank write", !guard_armed || clocks - last_flip >= FlipGuard, $sformatf(
                "bank written %0d clocks after a flip", clocks - last_flip));
        end
      end
    end
    cfg_prev <= cfg;
    epoch_prev <= epoch;
    abort_prev <= abort_apb;
    monitor_armed <= rst_n;
  end

  // Traffic: one event per slot, with skipped slots and resynchronizations among them
  logic traffic_on = 1'b0;
  int traffic_pause = 0;
  longint unsigned traffic_resume = 0;
  int unsigned slots = 0;
  logic extra_counts = 1'b0;

  always @(negedge clk) begin
    event_sent   = 1'b0;
    skip_pulse   = 1'b0;
    resync_pulse = 1'b0;
    if (traffic_on && traffic_pause == 0 && clocks >= traffic_resume) begin
      if (extra_counts) begin
        event_sent   = 1'b1;
        skip_pulse   = 1'b1;
        resync_pulse = 1'b1;
        extra_counts = 1'b0;
      end else if (clocks % 64'(SLOT_CLOCKS) == 0) begin
        slots++;
        event_sent   = 1'b1;
        skip_pulse   = slots % 4 == 0;
        resync_pulse = slots % 9 == 0;
      end
    end
  end

  // APB master. Its flop takes PREADY as it stood before the rising edge, so PREADY is sampled at
  // the falling edge and a reset that asserts strictly between the two withdraws it. A reset on
  // the rising edge itself comes too late for that edge, and the transfer completes. The time of
  // the reset decides this, never the order of the two events within the time step.
  int unsigned transfers = 0;
  int unsigned completions = 0;
  realtime setup_edge = 0.0;
  realtime done_edge = 0.0;
  logic last_held = 1'b0;
  logic last_cut = 1'b0;
  logic last_withdrawn = 1'b0;

  task automatic apb_transfer(input logic write, input bpf_addr_t addr, input bpf_data_t data,
                              input logic chained, output bpf_data_t rdata, output logic error);
    logic ready_seen;
    logic reset_seen;
    logic withdrawn;
    logic in_window;
    int unsigned resets_at_start;
    int unsigned rises_before;
    realtime sample_time;
    int waits = 0;
    if (chained) begin
      setup_edge = done_edge;
    end else begin
      @(posedge pclk);
      setup_edge = $realtime;
    end
    in_window = !presetn_in || release_rises < 3;
    resets_at_start = apb_resets;
    last_withdrawn = 1'b0;
    transfers++;
    #0.1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    @(posedge pclk);
    #0.1;
    penable = 1'b1;
    forever begin
      @(negedge pclk);
      sample_time = $realtime;
      ready_seen = pready;
      reset_seen = !presetn_in;
      rdata = prdata;
      error = pslverr;
      rises_before = release_rises;
      @(posedge pclk);
      withdrawn = reset_fall >= sample_time && reset_fall < $realtime;
      if (ready_seen === 1'b1 && reset_seen) begin
        check("PREADY low in an APB reset", 1'b0, $sformatf("access to %h", addr));
      end
      if (ready_seen === 1'b1 && !reset_seen && !withdrawn) break;
      if (ready_seen === 1'b1 && withdrawn) last_withdrawn = 1'b1;
      waits++;
      if (waits > 20000) $fatal(1, "APB access to %h never completes", addr);
    end
    done_edge = $realtime;
    completions++;
    last_cut  = apb_resets - (reset_fall == done_edge ? 1 : 0) != resets_at_start;
    last_held = in_window || last_cut;
    check("APB reset window", rises_before >= 3, $sformatf(
          "access to %h completed on pclk rise %0d after the reset", addr, rises_before + 1));
    #0.1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  // Registers below 0x400 answer without wait states, or in the first cycle after the window
  task automatic local_timing(input bpf_addr_t addr);
    real limit;
    limit = last_held ? (setup_edge + 2.0 * pclk_period > open_time + pclk_period ?
                         setup_edge + 2.0 * pclk_period : open_time + pclk_period) :
        setup_edge + 2.0 * pclk_period;
    check("wait states below 0x400", done_edge <= limit + Slack, $sformatf(
          "access to %h took %0.3f ns from its setup phase", addr, done_edge - setup_edge));
  endtask

  task automatic read_local(input bpf_addr_t addr, input bpf_data_t expected);
    bpf_data_t data;
    logic error;
    apb_transfer(1'b0, addr, '0, 1'b0, data, error);
    check("local read", data == expected && !error, $sformatf(
          "read %h = %h pslverr %0d, expected %h", addr, data, error, expected));
    local_timing(addr);
  endtask

  task automatic write_local(input bpf_addr_t addr, input bpf_data_t value);
    bpf_data_t unused;
    logic error;
    apb_transfer(1'b1, addr, value, 1'b0, unused, error);
    check("local write", !error, $sformatf("write %h pslverr", addr));
    local_timing(addr);
  endtask

  // After an APB reset, the first core read or CTRL request write also waits for the core to drain
  // what the reset cut, which ends at most 8 core clocks plus 3 pclk cycles after the window
  function automatic real bound_start();
    real drained = open_time + 8.0 * ClkPeriod + 3.0 * pclk_period;
    return drained > setup_edge ? drained : setup_edge;
  endfunction

  real max_read_time = 0.0;

  task automatic core_read_timing(input bpf_addr_t addr);
    real elapsed = done_edge - bound_start();
    if (elapsed > max_read_time) max_read_time = elapsed;
    check("core read time", elapsed <= 9.0 * pclk_period + 12.0 * ClkPeriod + Slack, $sformatf(
          "read %h took %0.3f ns from its setup phase", addr, done_edge - setup_edge));
  endtask

  task automatic read_core(input bpf_addr_t addr, input bpf_data_t expected);
    bpf_data_t data;
    logic error;
    apb_transfer(1'b0, addr, '0, 1'b0, data, error);
    core_read_timing(addr);
    check("core read", data == expected && !error, $sformatf(
          "read %h = %h pslverr %0d, expected %h", addr, data, error, expected));
    check("core read", done_edge - setup_edge > 2.0 * pclk_period + Slack, $sformatf(
          "read %h without wait states", addr));
  endtask

  // CTRL writes with request bits
  real max_ctrl_time = 0.0;
  real max_ctrl_time_held = 0.0;
  int unsigned ctrl_writes = 0;
  int unsigned held_ctrl_writes = 0;

  function automatic real ctrl_limit();
    return 9.0 * pclk_period + 8.0 * ClkPeriod;
  endfunction

  task automatic close_segment(input int index);
    string name = bit_name(index);
    string counts;
    if (segment_open[index]) begin
      segment_open[index] = 1'b0;
      counts = $sformatf(
          "%s write gave %0d requests, %0d raised",
          name,
          segment_pulses[index],
          segment_takes[index]
      );
      if (segment_dropped[index]) begin
        check("request of a write given up in an APB reset",
              segment_pulses[index] <= 1 && segment_takes[index] <= 1, counts);
      end else if (segment_core_cut[index]) begin
        check("request of a write cut by a core reset",
              segment_takes[index] <= 1 && segment_pulses[index] <= segment_takes[index], counts);
        check("request after the core reset",
              segment_takes[index] == 0 || segment_take[index] < core_fall, $sformatf(
              "%s raised %0.3f ns after the core reset", name, segment_take[index] - core_fall));
        if (!segment_error[index]) begin
          check("write without PSLVERR taken before the core reset", segment_takes[index] == 1,
                counts);
        end
      end else if (segment_error[index]) begin
        check("request of a refused write", segment_pulses[index] == 0, $sformatf(
              "%s write with PSLVERR gave %0d requests", bit_name(index), segment_pulses[index]));
      end else if (segment_cut[index]) begin
        check("request of a write held through a reset", segment_pulses[index] == 1, $sformatf(
              "%s write gave %0d requests", bit_name(index), segment_pulses[index]));
      end else begin
        check("one request per write", segment_pulses[index] == 1, $sformatf(
              "%s write gave %0d requests at the core", bit_name(index), segment_pulses[index]));
      end
    end
  endtask

  task automatic settle(input int count);
    repeat (count) @(posedge clk);
    close_segment(CTRL_RESYNC);
    close_segment(CTRL_CLEAR);
  endtask

  logic m_pending = 1'b0;
  logic last_ctrl_error = 1'b0;
  logic last_core_cut = 1'b0;

  task automatic ctrl_write(input bpf_data_t data, input logic chained, input logic expect_error);
    bpf_data_t unused;
    logic error;
    real start;
    real elapsed;
    int unsigned early;
    logic taken;
    string detail;
    for (int b = CTRL_RESYNC; b <= CTRL_CLEAR; b++) begin
      if (data[b]) begin
        close_segment(b);
        segment_open[b]   = 1'b1;
        segment_pulses[b] = 0;
        segment_cut[b]    = 1'b0;
        segment_error[b]  = 1'b0;
        segment_core_cut[b] = 1'b0;
        segment_dropped[b] = 1'b0;
        segment_takes[b]  = 0;
      end
    end
    if (data[CTRL_CLEAR]) traffic_pause++;
    apb_transfer(1'b1, REG_CTRL, data, chained, unused, error);
    last_ctrl_error = error;

    // A write that a core reset cuts is checked by its case
    last_core_cut   = core_fall >= setup_edge && core_fall < done_edge;
    if (!last_core_cut) begin
      check("CTRL write response", error == expect_error, $sformatf(
            "CTRL %h pslverr %0d, expected %0d", data, error, expect_error));
    end
    for (int b = CTRL_RESYNC; b <= CTRL_CLEAR; b++) begin
      if (data[b]) begin
        segment_cut[b] = last_cut;
        segment_error[b] = error;
        // The core takes a request on the clock edge that samples its pulse. The edge that
        // completes the write may not come before it, and at most one edge fits in the 0.1 ns
        // since the completion.
        early = segment_pulses[b];
        if (early > 0 && last_pulse[b] > done_edge + 0.0005) early--;
        taken = early == 1;
        if (!error && !last_core_cut) begin
          detail = $sformatf("done %0.3f ns, %0d taken by then, last %0.3f ns", done_edge, early,
                             last_pulse[b]);
          check("request taken before the write completes", taken, {bit_name(b), " ", detail});
        end
      end
    end
    if (data[2:0] != '0 && !error && !last_core_cut) begin
      check("CTRL write time", done_edge - bound_start() <= ctrl_limit() + Slack, $sformatf(
            "CTRL %h took %0.3f ns from its setup phase", data, done_edge - setup_edge));
      start   = last_held && open_time > setup_edge ? open_time : setup_edge;
      elapsed = done_edge - start;
      if (last_held) begin
        held_ctrl_writes++;
        if (elapsed > max_ctrl_time_held) max_ctrl_time_held = elapsed;
      end else begin
        ctrl_writes++;
        if (elapsed > max_ctrl_time) max_ctrl_time = elapsed;
      end
    end else if (data[2:0] == '0 && !error) begin
      local_timing(REG_CTRL);
    end
    if (data[CTRL_CLEAR]) begin
      if (!error) begin
        m_events  = 0;
        m_skipped = 0;
        m_resyncs = 0;
      end
      traffic_resume = clocks + 8;
      traffic_pause--;
    end
    if (data[CTRL_COMMIT] && !error) m_pending = 1'b1;
  endtask

  // Register model
  logic m_abort_apb = 1'b0;
  logic m_flip_due = 1'b0;
  logic m_epoch = 1'b0;
  int unsigned expected_flips = 0;
  bpf_data_t m_vtx_sat;
  bpf_data_t m_pu_zcut;
  bpf_data_t m_seed;

  task automatic model_apb_reset();
    if (m_pending) m_abort_apb = 1'b1;
    m_pending = 1'b0;
    m_config_lost = 1'b0;
    m_abort_core = 1'b0;
    m_vtx_sat = 32'd400;
    m_pu_zcut = 32'd20;
    m_seed = 32'd8;
  endtask

  function automatic bpf_data_t core_status();
    return {28'd0, m_abort_apb, resync_active, running, m_epoch};
  endfunction

  function automatic bpf_data_t link_state_word();
    bpf_data_t word = '0;
    for (int l = 0; l < NumLinks; l++) word[2*l+:2] = link_state[l];
    return word;
  endfunction

  task automatic read_counters();
    traffic_pause++;
    repeat (4) @(posedge clk);
    read_core(RegEvents, 32'(m_events));
    read_core(RegSkipped, 32'(m_skipped));
    read_core(RegResyncs, 32'(m_resyncs));
    read_core(RegBc0Errors, 32'd0);
    traffic_pause--;
  endtask

  // One clock with every driven counter incremented, so that a clear shows
  task automatic add_counts();
    extra_counts = 1'b1;
    wait (!extra_counts);
    repeat (2) @(posedge clk);
  endtask

  task automatic apb_reset_pulse(input real width);
    presetn_in = 1'b0;
    model_apb_reset();
    #(width);
    presetn_in = 1'b1;
  endtask

  // Access whose setup phase is on the first, second or third pclk rise after the release.
  // Kinds 6 and 7 are CTRL request writes, which open a core handshake at once.
  int unsigned first_index = 0;

  task automatic first_access(input int kinds, input int forced_kind);
    int kind = forced_kind >= 0 ? forced_kind : int'(first_index % kinds);
    int rise = 1 + int'((first_index / kinds) % 3);
    bpf_data_t value;
    bpf_data_t data;
    logic error;
    first_index++;
    if (kind == 5) traffic_pause++;
    repeat (rise - 1) @(posedge pclk);
    case (kind)
      0: read_local(REG_ID, ID_VALUE);
      1: read_local(REG_STATUS, {31'd0, m_pending});
      2: read_core(REG_CORE_STATUS, core_status());
      3: read_core(REG_LINK_STATE, link_state_word());
      4: begin
        value = 32'($urandom_range(65535));
        write_local(REG_JET_SEED_PT, value);
        m_seed = value;
        apb_transfer(1'b0, REG_JET_SEED_PT, '0, 1'b0, data, error);
        check("first write after a reset", data == m_seed && !error, $sformatf(
              "JET_SEED_PT reads %h, written %h", data, m_seed));
      end
      // The model is taken at the end, because an event driven just before the pause still counts
      5: begin
        apb_transfer(1'b0, RegEvents, '0, 1'b0, data, error);
        core_read_timing(RegEvents);
        check("core read", data == 32'(m_events) && !error, $sformatf(
              "EVENTS = %h pslverr %0d, expected %h", data, error, 32'(m_events)));
        traffic_pause--;
      end
      6: ctrl_write(32'h1 << CTRL_CLEAR, 1'b0, 1'b0);
      default: ctrl_write(32'h1 << CTRL_RESYNC, 1'b0, 1'b0);
    endcase
  endtask

  // Commits, told apart by VTX_SAT and PU_ZCUT
  task automatic write_commit_fields();
    write_local(REG_VTX_SAT, m_vtx_sat);
    write_local(REG_PU_ZCUT, m_pu_zcut);
  endtask

  task automatic write_shadows();
    m_vtx_sat = 32'($urandom_range(65535));
    m_pu_zcut = 32'($urandom_range(1023));
    write_commit_fields();
  endtask

  task automatic wait_commit();
    bpf_data_t data;
    logic error;
    longint unsigned start = clocks;
    do begin
      apb_transfer(1'b0, REG_STATUS, '0, 1'b0, data, error);
      check("STATUS read", !error, "pslverr");
    end while (data[STATUS_COMMIT_PENDING] && clocks - start < FlipGuard + 400);
    check("commit completes", !data[STATUS_COMMIT_PENDING], $sformatf(
          "commit still pending after %0d clocks", clocks - start));
    m_pending   = 1'b0;
    m_abort_apb = 1'b0;
    m_flip_due  = 1'b1;
    check("bank holds the commit",
          cfg[!m_epoch].vtx_pt_sat == m_vtx_sat[15:0] && cfg[!m_epoch].pu_zcut == m_pu_zcut[9:0],
          $sformatf("VTX_SAT %0d and PU_ZCUT %0d not in bank %0d", m_vtx_sat, m_pu_zcut, !m_epoch));
  endtask

  task automatic commit_and_wait();
    write_shadows();
    ctrl_write(32'h1 << CTRL_COMMIT, 1'b0, 1'b0);
    wait_commit();
  endtask

  task automatic pulse_orbit_start();
    @(negedge clk);
    orbit_start = 1'b1;
    @(negedge clk);
    orbit_start = 1'b0;
    if (m_flip_due) begin
      m_epoch = !m_epoch;
      m_flip_due = 1'b0;
      expected_flips++;
    end
    repeat (2) @(posedge clk);
    check("epoch flip", flips == expected_flips && epoch == m_epoch, $sformatf(
          "%0d flips and epoch %0d, expected %0d and %0d", flips, epoch, expected_flips, m_epoch));
  endtask

  // Case 1: a commit cut by an APB reset right after its write completed
  task automatic case_commit_abort();
    real offsets[3];
    offsets = '{-1.0, 0.3, 0.53 * pclk_period};
    foreach (offsets[i]) begin
      int unsigned start_writes;
      int unsigned start_completions;
      bpf_cfg_t inactive;
      real at;
      real offset = offsets[i];
      phase = offset < 0.0 ? "commit, no reset" : $sformatf("commit, reset %0.3f ns after", offset);
      commit_and_wait();
      write_shadows();
      pulse_orbit_start();
      while (clocks - last_flip < 20) @(posedge clk);
      start_writes = bank_writes;
      inactive = cfg[!m_epoch];
      start_completions = completions;
      fork
        ctrl_write(32'h1 << CTRL_COMMIT, 1'b0, 1'b0);
        if (offset >= 0.0) begin
          wait (completions == start_completions + 1);
          at = off_edges(done_edge + offset, 3.0 * pclk_period);
          #(at - $realtime);
          apb_reset_pulse(3.0 * pclk_period);
        end
      join
      if (offset < 0.0) begin
        read_local(REG_STATUS, 32'h1);
        read_core(REG_CORE_STATUS, core_status());
        wait_commit();
        check("copy waits for the guard", last_bank_write - last_flip >= FlipGuard, $sformatf(
              "copy %0d clocks after the flip", last_bank_write - last_flip));
        pulse_orbit_start();
      end else begin
        first_access(1, 2);
        read_local(REG_STATUS, '0);
        while (clocks - last_flip < FlipGuard + 300) @(posedge clk);
        pulse_orbit_start();
        repeat (20) @(posedge clk);
        check("no copy after an aborted commit", bank_writes == start_writes, $sformatf(
              "%0d bank writes", bank_writes - start_writes));
        check("no copy after an aborted commit", cfg[!m_epoch] == inactive,
              "inactive bank changed");
        read_core(REG_CORE_STATUS, core_status());
        commit_and_wait();
        read_core(REG_CORE_STATUS, core_status());
        pulse_orbit_start();
      end
    end
  endtask

  // Case 2: a RESYNC or CLEAR write followed by an APB reset, and the requests it must keep
  task automatic request_then_reset(input int index, input real offset, input int kinds);
    int unsigned start_completions;
    real at;
    phase = $sformatf("%s, reset %0.3f ns after", bit_name(index), offset);
    if (index == CTRL_CLEAR) add_counts();
    start_completions = completions;
    fork
      ctrl_write(32'h1 << index, 1'b0, 1'b0);
      begin
        wait (completions == start_completions + 1);
        at = off_edges(done_edge + offset, 3.0 * pclk_period);
        #(at - $realtime);
        apb_reset_pulse(3.0 * pclk_period);
      end
    join
    first_access(kinds, -1);
    settle(60);
    if (index == CTRL_CLEAR) read_counters();
  endtask

  task automatic case_request_reset();
    real offsets[5];
    offsets = '{0.1, 0.3, 2.5, 5.3, 7.8};
    foreach (offsets[i]) begin
      request_then_reset(CTRL_RESYNC, offsets[i], 8);
      request_then_reset(CTRL_CLEAR, offsets[i], 8);
    end
  endtask

  task automatic case_request_reset_sweep();
    for (int n = 0; n < 78; n++) begin
      request_then_reset(n % 2 == 0 ? CTRL_RESYNC : CTRL_CLEAR, 0.1 + 0.1 * n, 8);
      request_then_reset(n % 2 == 0 ? CTRL_CLEAR : CTRL_RESYNC, 0.1 + 0.1 * n, 8);
    end
  endtask

  // Case 3: a short APB reset long after the last write
  task automatic short_reset_at(input real clk_offset, input real width, input int pclk_bin,
                                input int bin_count, input real max_gap);
    real  start;
    real  release_at;
    real  gap;
    logic in_bin;
    int   tries = 0;
    forever begin
      @(posedge clk);
      start = $realtime + clk_offset;
      release_at = start + width;
      gap = next_pclk_rise(release_at) - release_at;
      tries++;
      if (tries > 4000) begin
        check("reset phase found", 1'b0, $sformatf("no phase for bin %0d", pclk_bin));
        break;
      end
      in_bin = int'($floor(gap / pclk_period * bin_count)) == pclk_bin;
      if (max_gap >= 0.0 ? gap <= max_gap : in_bin) begin
        if (off_edges(start, width) == start) break;
      end
    end
    #(start - $realtime);
    apb_reset_pulse(width);
  endtask

  task automatic case_short_reset();
    real widths[2];
    widths = '{0.15, 0.3};
    foreach (widths[w]) begin
      for (int index = CTRL_RESYNC; index <= CTRL_CLEAR; index++) begin
        phase = $sformatf("%s, then a %0.0f ps reset", bit_name(index), widths[w] * 1000.0);
        add_counts();
        ctrl_write(32'h1 << index, 1'b0, 1'b0);
        settle(24);
        repeat (5 * SLOT_CLOCKS) @(posedge clk);
        short_reset_at(0.02, widths[w], 0, 1, 0.5);
        first_access(6, -1);
        repeat (index == CTRL_RESYNC ? ORBIT_CLOCKS : 3 * SLOT_CLOCKS) @(posedge clk);
        read_counters();
      end
    end
  endtask

  task automatic case_short_reset_sweep();
    real widths[2];
    widths = '{0.15, 0.3};
    foreach (widths[w]) begin
      int unsigned false_phases = 0;
      for (int n = 0; n < 220; n++) begin
        int unsigned start_stray = stray_pulses;
        real clk_offset = 0.02 + (n % 20) * (ClkPeriod / 20.0);
        phase =
            $sformatf("sweep %0.0f ps, +%0.3f ns, bin %0d", widths[w] * 1000.0, clk_offset, n / 20);
        ctrl_write(32'h1 << CTRL_RESYNC | 32'h1 << CTRL_CLEAR, 1'b0, 1'b0);
        settle(16);
        short_reset_at(clk_offset, widths[w], n / 20, 11, -1.0);
        first_access(6, -1);
        repeat (16) @(posedge clk);
        if (stray_pulses != start_stray) false_phases++;
      end
      $display("%0.0f ps APB reset: false requests at %0d of 220 phases", widths[w] * 1000.0,
               false_phases);
    end
    read_counters();
  endtask

  // Case 4: two CTRL writes of one request bit with no idle cycle between them
  task automatic case_back_to_back();
    bpf_data_t ops[3];
    ops = '{32'h1 << CTRL_CLEAR, 32'h1 << CTRL_RESYNC, 32'h1 << CTRL_CLEAR | 32'h1 << CTRL_RESYNC};
    for (int rep = 0; rep < 8; rep++) begin
      foreach (ops[i]) begin
        phase = $sformatf("back to back %h, round %0d", ops[i], rep);
        add_counts();
        repeat ($urandom_range(3)) @(posedge pclk);
        repeat ($urandom_range(2)) @(posedge clk);
        ctrl_write(ops[i], 1'b0, 1'b0);
        ctrl_write(ops[i], 1'b1, 1'b0);
        if (rep == 0) ctrl_write(ops[i], 1'b1, 1'b0);
        settle(24);
        if (ops[i][CTRL_CLEAR]) read_counters();
      end
    end
  endtask

  // Case 5: a core read or a CTRL write cut by an APB reset and held by the master
  task automatic held_access(input logic write, input bpf_addr_t addr, input bpf_data_t data,
                             input real offset, input real width);
    int unsigned start_transfers = transfers;
    bpf_data_t rdata;
    bpf_data_t expected;
    logic error;
    real at;
    expected = addr == REG_LINK_STATE ? link_state_word() :
        addr == REG_CORE_STATUS ? core_status() : ID_VALUE;
    fork
      if (write) ctrl_write(data, 1'b0, 1'b0);
      else apb_transfer(1'b0, addr, '0, 1'b0, rdata, error);
      begin
        wait (transfers == start_transfers + 1);
        at = off_edges(setup_edge + offset, width);
        #(at - $realtime);
        apb_reset_pulse(width);
      end
    join
    if (!write) begin
      if (addr >= CORE_BASE) core_read_timing(addr);
      check("read cut by an APB reset", rdata == expected && !error, $sformatf(
            "read %h = %h pslverr %0d, expected %h", addr, rdata, error, expected));
    end
  endtask

  task automatic case_read_cut();
    real offsets[2];
    real widths[3];
    bpf_addr_t addrs[3];
    offsets = '{3.5, 6.5};
    widths  = '{0.3, 0.7, 3.0};
    addrs   = '{REG_LINK_STATE, REG_CORE_STATUS, REG_ID};
    for (int l = 0; l < NumLinks; l++) link_state[l] = LINK_ACTIVE;
    foreach (offsets[i]) begin
      foreach (widths[w]) begin
        phase = $sformatf("LINK_STATE, %0.1f ns reset %0.1f ns after setup", widths[w], offsets[i]);
        held_access(1'b0, REG_LINK_STATE, '0, offsets[i], widths[w]);
        read_core(REG_LINK_STATE, link_state_word());
      end
    end
    for (int n = 0; n < 60; n++) begin
      real offset = 0.2 + 0.2 * n;
      for (int l = 0; l < NumLinks; l++) link_state[l] = bpf_link_state_e'($urandom_range(3));
      phase = $sformatf("read %h, %0.1f ns reset %0.1f ns after setup", addrs[n%3], widths[n%3],
                        offset);
      held_access(1'b0, addrs[n%3], '0, offset, widths[n%3]);
      read_core(REG_LINK_STATE, link_state_word());
    end
    for (int n = 0; n < 24; n++) begin
      int  index = n % 2 == 0 ? CTRL_CLEAR : CTRL_RESYNC;
      real offset = 0.5 + 0.5 * (n / 2);
      phase = $sformatf("%s write, %0.1f ns reset %0.1f ns after setup", bit_name(index),
                        widths[n%3], offset);
      if (index == CTRL_CLEAR) add_counts();
      held_access(1'b1, REG_CTRL, 32'h1 << index, offset, widths[n%3]);
      settle(24);
      if (index == CTRL_CLEAR) read_counters();
    end
    for (int l = 0; l < NumLinks; l++) link_state[l] = LINK_ACTIVE;
  endtask

  // Case 6: CTRL writes held through APB resets swept across the core's take of their requests
  realtime held_phase = 0.0;
  int unsigned held_seen[string];

  function automatic logic clear_of_clk(input real t, input real margin);
    return grid_distance(t, clk_rise, ClkPeriod / 2.0) > margin;
  endfunction

  function automatic real phase_error(input real t);
    return grid_distance(t - held_phase, clk_rise, ClkPeriod);
  endfunction

  // Returns on the pclk rise before one that lies held_phase after a clk rise
  task automatic align_phase();
    int tries = 0;
    forever begin
      @(posedge pclk);
      tries++;
      if (phase_error($realtime + pclk_period) <= 0.05 || tries >= 5000) break;
    end
    check("write phase found", tries < 5000, $sformatf(
          "no pclk rise %0.3f ns after a clk rise", held_phase));
  endtask

  // Sweep step of the reset placements, the smaller of a pclk eighth and a core clock quarter
  function automatic real sweep_step();
    return pclk_period / 8.0 < ClkPeriod / 4.0 ? pclk_period / 8.0 : ClkPeriod / 4.0;
  endfunction

  task automatic pick_phase();
    real since;
    do @(posedge pclk); while (!clear_of_clk($realtime + pclk_period, 0.1));
    since = $realtime + pclk_period - clk_rise;
    held_phase = since - $floor(since / ClkPeriod) * ClkPeriod;
  endtask

  // A commit into a bank that holds neither the set under test nor the reset values, with no flip
  // due and the guard after the last flip served. Two commits cross an orbit start here, so the
  // inactive bank holds the previous round's set whatever the held write left.
  task automatic held_setup_round();
    m_vtx_sat = 32'($urandom_range(1000, 30000));
    m_pu_zcut = 32'($urandom_range(100, 500));
    write_commit_fields();
    ctrl_write(32'h1 << CTRL_COMMIT, 1'b0, 1'b0);
    wait_commit();
    pulse_orbit_start();
    while (clocks - last_flip < FlipGuard + 20) @(posedge clk);
  endtask

  task automatic held_shadows();
    m_vtx_sat = 32'($urandom_range(30001, 65535));
    m_pu_zcut = 32'($urandom_range(501, 1023));
    write_commit_fields();
  endtask

  task automatic held_reference(input bpf_data_t op, output real done_offset, output real done_at);
    string detail = "";
    real   write_setup;
    if (op[CTRL_COMMIT]) begin
      held_setup_round();
      held_shadows();
    end else if (op[CTRL_CLEAR]) begin
      add_counts();
    end
    align_phase();
    ctrl_write(op, 1'b0, 1'b0);
    write_setup = setup_edge;
    done_at = done_edge;
    done_offset = done_edge - setup_edge;
    if (op[CTRL_COMMIT]) wait_commit();
    settle(24);
    if (op[CTRL_CLEAR]) read_counters();
    for (int b = CTRL_RESYNC; b <= CTRL_CLEAR; b++) begin
      real taken_at = segment_first[b] - write_setup;
      if (op[b]) detail = {detail, $sformatf(", %s taken %0.3f ns", bit_name(b), taken_at)};
    end
    $display("reference CTRL %h at phase %0.3f ns: done %0.3f ns after setup%s", op, held_phase,
             done_offset, detail);
  endtask

  // Cases that every sweep must reach
  task automatic held_outcome(input bpf_data_t op, input real cut_at, input real write_done,
                              input logic withdrawn);
    string key = $sformatf("CTRL %h", op);
    if (withdrawn) held_seen[{key, ": PREADY withdrawn by the reset"}]++;
    if (cut_at >= write_done - 0.0005) begin
      held_seen[{key, ": reset after the completing edge"}]++;
      if (cut_at < write_done + 0.0005) held_seen[{key, ": reset on the completing edge"}]++;
      return;
    end
    for (int b = CTRL_RESYNC; b <= CTRL_CLEAR; b++) begin
      if (op[b] && segment_pulses[b] > 0) begin
        string side = segment_first[b] < cut_at ? "taken before" : "raised after";
        held_seen[{key, " ", bit_name(b), " ", side, " the reset"}]++;
      end
    end
  endtask

  task automatic held_commit(input bpf_data_t op, input bpf_data_t vtx, input bpf_data_t zcut,
                             input real cut_at, input real write_done, input int unsigned writes,
                             input int unsigned rises, input int unsigned falls);
    string key = $sformatf("CTRL %h", op);
    bpf_data_t status;
    bpf_data_t data;
    logic error;
    logic copied;
    logic fresh;
    longint unsigned start = clocks;
    int unsigned new_writes;
    int unsigned new_rises;
    int unsigned new_falls;

    apb_transfer(1'b0, REG_STATUS, '0, 1'b0, status, error);
    check("STATUS read", !error, "pslverr");
    data = status;
    while (data[STATUS_COMMIT_PENDING] && clocks - start < FlipGuard + 400) begin
      apb_transfer(1'b0, REG_STATUS, '0, 1'b0, data, error);
    end
    check("commit completes", !data[STATUS_COMMIT_PENDING], $sformatf(
          "commit still pending %0d clocks after the held write", clocks - start));

    // A second commit from the held write would show within these clocks
    repeat (40) @(posedge clk);
    new_writes = bank_writes - writes;
    new_rises = abort_rises - rises;
    new_falls = abort_falls - falls;
    copied = cfg[!m_epoch].vtx_pt_sat == vtx[15:0] && cfg[!m_epoch].pu_zcut == zcut[9:0];
    fresh = cfg[!m_epoch].vtx_pt_sat == m_vtx_sat[15:0] && cfg[!m_epoch].pu_zcut == m_pu_zcut[9:0];
    check("ABORT_APB cleared only by a commit", new_falls == 0, $sformatf(
          "ABORT_APB raised %0d times and cleared %0d times", new_rises, new_falls));

    // After a failed check the model follows the design, so that later trials stay meaningful
    if (new_rises > 0) begin
      held_seen[{key, ": commit taken and aborted"}]++;
      check("no commit after an aborted one", new_writes == 0 && new_rises == 1 && abort_apb,
            $sformatf("%0d bank writes, ABORT_APB raised %0d times", new_writes, new_rises));
      check("commit taken before the reset not pending", !status[STATUS_COMMIT_PENDING], $sformatf(
            "STATUS %h after the held write", status));
      m_abort_apb = abort_apb;
      m_flip_due  = new_writes > 0;
    end else if (new_writes == 1 && copied) begin
      held_seen[{key, ": commit taken and copied"}]++;
      check("commit taken before the reset not pending", !status[STATUS_COMMIT_PENDING], $sformatf(
            "STATUS %h after the held write", status));
      m_abort_apb = 1'b0;
      m_flip_due  = 1'b1;
    end else if (new_writes == 1 && fresh) begin
      held_seen[{key, ": commit raised after the reset"}]++;
      check("commit raised only for a cut write", cut_at < write_done, $sformatf(
            "reset %0.3f ns after the write completed", cut_at - write_done));
      m_abort_apb = 1'b0;
      m_flip_due  = 1'b1;
    end else begin
      bpf_cfg_t bank = cfg[!m_epoch];
      check("one commit per held write", 1'b0, $sformatf(
            "%0d bank writes, %0d aborts, VTX_SAT %0d", new_writes, new_rises, bank.vtx_pt_sat));
      m_abort_apb = abort_apb;
      m_flip_due  = new_writes > 0;
    end
    m_pending = 1'b0;
    read_local(REG_STATUS, '0);
    read_core(REG_CORE_STATUS, core_status());
  endtask

  task automatic held_trial(input bpf_data_t op, input real offset, input real width,
                            input logic exact);
    int unsigned start_transfers;
    int unsigned start_writes;
    int unsigned start_rises;
    int unsigned start_falls;
    bpf_data_t vtx;
    bpf_data_t zcut;
    real at;
    real duration;
    real cut_at;
    real write_done;

    phase = $sformatf("CTRL %h, %0.3f ns reset %0.3f ns after setup", op, width, offset);
    if (op[CTRL_COMMIT]) begin
      held_setup_round();
      held_shadows();
      vtx  = m_vtx_sat;
      zcut = m_pu_zcut;
    end else if (op[CTRL_CLEAR]) begin
      add_counts();
    end
    align_phase();
    start_transfers = transfers;
    start_writes = bank_writes;
    start_rises = abort_rises;
    start_falls = abort_falls;
    fork
      ctrl_write(op, 1'b0, 1'b0);
      begin
        wait (transfers == start_transfers + 1);
        at = setup_edge + offset;
        duration = width;
        // A reset meant for a pclk edge stays on it, and only its release moves
        if (exact) while (!clear_of_edges(at + duration)) duration += 0.009;
        else at = off_edges(at, width);
        #(at - $realtime);
        cut_at = $realtime;
        apb_reset_pulse(duration);
      end
    join
    write_done = done_edge;
    held_outcome(op, cut_at, write_done, last_withdrawn);
    if (op[CTRL_COMMIT]) begin
      held_commit(op, vtx, zcut, cut_at, write_done, start_writes, start_rises, start_falls);
    end
    settle(24);
    if (op[CTRL_CLEAR]) read_counters();
  endtask

  // Resets from the setup phase to just past the completing edge, then on and around that edge
  // and the one before it
  task automatic held_sweep(input bpf_data_t op, input real width);
    real step = sweep_step();
    real done_offset;
    real done_at;
    real near[5];
    logic found = 1'b0;

    // The completing edge must lie off the core clock's edges by more than the phase tolerance
    for (int tries = 0; tries < 20 && !found; tries++) begin
      phase = $sformatf("CTRL %h reference", op);
      pick_phase();
      held_reference(op, done_offset, done_at);
      found = clear_of_clk(done_at, 0.1);
    end
    check("reference phase found", found, $sformatf("CTRL %h", op));

    for (real offset = step / 2.0; offset <= done_offset + step / 2.0; offset += step) begin
      held_trial(op, offset, width, 1'b0);
    end
    near = '{-0.003, -0.001, 0.0, 0.001, 0.003};
    foreach (near[i]) held_trial(op, done_offset + near[i], width, 1'b1);
    for (int i = 0; i < 5; i += 2) held_trial(op, done_offset - pclk_period + near[i], width, 1'b1);
  endtask

  task automatic case_held_cut();
    bpf_data_t ops[5];
    real widths[5];
    ops = '{
        32'h1 << CTRL_RESYNC,
        32'h1 << CTRL_CLEAR,
        32'h1 << CTRL_COMMIT,
        32'h1 << CTRL_RESYNC | 32'h1 << CTRL_CLEAR,
        32'h1 << CTRL_COMMIT | 32'h1 << CTRL_RESYNC
    };
    widths = '{0.3, 0.45 * pclk_period, 1.3 * pclk_period, 3.2 * pclk_period, 40.0 * ClkPeriod};
    foreach (ops[i]) begin
      foreach (widths[w]) held_sweep(ops[i], widths[w]);
      if (ops[i][CTRL_COMMIT]) pulse_orbit_start();
    end

    // Each write must have been cut on both sides of every take and on its completing edge
    foreach (ops[i]) begin
      string key = $sformatf("CTRL %h", ops[i]);
      string needed[$];
      needed = '{": PREADY withdrawn by the reset", ": reset on the completing edge"};
      for (int b = CTRL_RESYNC; b <= CTRL_CLEAR; b++) begin
        if (ops[i][b]) begin
          needed.push_back({" ", bit_name(b), " taken before the reset"});
          needed.push_back({" ", bit_name(b), " raised after the reset"});
        end
      end
      if (ops[i][CTRL_COMMIT]) begin
        needed.push_back(": commit taken and aborted");
        needed.push_back(": commit raised after the reset");
      end
      foreach (needed[n]) begin
        check("held write coverage", held_seen.exists({key, needed[n]}), {key, needed[n]});
      end
    end
    foreach (held_seen[name]) $display("%s: %0d", name, held_seen[name]);
  endtask

  // Case 7: CTRL request writes held with wait states and cut by a core reset
  int unsigned cut_seen[string];

  function automatic bpf_data_t status_word();
    return {29'd0, m_config_lost, m_abort_core, m_pending};
  endfunction

  // The caller settles the commit, because only it knows whether the copy landed
  task automatic core_reset_pulse(input real width);
    core_fall = $realtime;
    segment_core_cut |= segment_open;
    rst_n_in = 1'b0;
    m_events = 0;
    m_skipped = 0;
    m_resyncs = 0;
    m_epoch = 1'b0;
    m_flip_due = 1'b0;
    m_abort_apb = 1'b0;
    m_config_lost = 1'b1;
    guard_armed = 1'b0;
    #(width);
    rst_n_in = 1'b1;
  endtask

  // Last bank change on a clock edge, kept also when a core reset hides it from the monitor
  realtime bank_change_at = 0.0;
  bpf_cfg_t [1:0] cfg_sampled;

  always @(posedge clk) begin
    #0.001;
    if (cfg != cfg_sampled) bank_change_at = $realtime - 0.001;
    cfg_sampled = cfg;
  end

  // How long before the reset the copy landed, split by what STATUS showed
  real lead_aborted_max = -1.0;
  real lead_clear_min = 1.0e9;
  int  rises_aborted_max = -1;
  int  rises_clear_min = 1000;

  function automatic int pclk_rises_between(input real from, input real to);
    return int'($floor((to - pclk_rise) / pclk_period)) -
        int'($floor((from - pclk_rise) / pclk_period));
  endfunction

  function automatic void note_copy_lead(input logic aborted, input real lead, input int rises);
    if (aborted) begin
      if (lead > lead_aborted_max) lead_aborted_max = lead;
      if (rises > rises_aborted_max) rises_aborted_max = rises;
    end else begin
      if (lead < lead_clear_min) lead_clear_min = lead;
      if (rises < rises_clear_min) rises_clear_min = rises;
    end
  endfunction

  // Returns once the APB side must see the core out of reset, 8 core clocks plus 4 pclk cycles
  // after rst_ni of the block rises
  task automatic wait_core_window();
    real window_end;
    wait (rst_n_in === 1'b1 && rst_n === 1'b1);
    window_end = $realtime + 8.0 * ClkPeriod + 4.0 * pclk_period;
    #(window_end - $realtime);
  endtask

  // Shadow values that neither the inactive bank nor the reset values hold
  task automatic core_shadows();
    bpf_cfg_t bank = cfg[!epoch];
    do m_vtx_sat = 32'($urandom_range(1000, 65535)); while (m_vtx_sat[15:0] == bank.vtx_pt_sat);
    do m_pu_zcut = 32'($urandom_range(100, 1023)); while (m_pu_zcut[9:0] == bank.pu_zcut);
    write_commit_fields();
  endtask

  function automatic logic commit_only(input bpf_data_t op);
    return op[CTRL_COMMIT] && !op[CTRL_RESYNC] && !op[CTRL_CLEAR];
  endfunction

  task automatic core_cut_trial(input bpf_data_t op, input real offset, input real width);
    string key = $sformatf("CTRL %h", op);
    int unsigned start_transfers;
    int unsigned writes_at_reset;
    int unsigned writes_before;
    bpf_data_t vtx;
    bpf_data_t zcut;
    bpf_cfg_t bank;
    string banks;
    string outcome;
    bpf_data_t status;
    bpf_data_t either_mask;
    real copy_lead;
    int rises;
    logic copied;
    logic cut;
    logic error;
    real at;

    phase = $sformatf("CTRL %h, %0.3f ns core reset %0.3f ns after setup", op, width, offset);
    if (op[CTRL_COMMIT]) begin
      core_shadows();
      vtx  = m_vtx_sat;
      zcut = m_pu_zcut;
    end
    if (op[CTRL_CLEAR]) add_counts();
    traffic_pause++;
    align_phase();
    start_transfers = transfers;
    copied = 1'b0;
    fork
      ctrl_write(op, 1'b0, 1'b0);
      begin
        wait (transfers == start_transfers + 1);
        at = off_edges(setup_edge + offset, width);
        #(at - $realtime);
        bank = cfg[!epoch];
        copied = bank.vtx_pt_sat == vtx[15:0] && bank.pu_zcut == zcut[9:0];
        copy_lead = $realtime - bank_change_at;
        writes_at_reset = bank_writes;
        core_reset_pulse(width);
      end
    join
    cut   = last_core_cut;
    error = last_ctrl_error;
    wait_core_window();

    // Core state after the reset
    check("no copy after the core reset", bank_writes == writes_at_reset, $sformatf(
          "%0d bank writes since the reset", bank_writes - writes_at_reset));
    banks = $sformatf(
        "epoch %0d, VTX_SAT %0d and %0d, PU_ZCUT %0d and %0d",
        epoch,
        cfg[0].vtx_pt_sat,
        cfg[1].vtx_pt_sat,
        cfg[0].pu_zcut,
        cfg[1].pu_zcut
    );
    check("banks reset by the core reset",
          cfg[0] == cfg[1] && cfg[0].vtx_pt_sat == 16'd400 && cfg[0].pu_zcut == 10'd20 &&
          cfg[0].link_mask == '0 && epoch == 1'b0,
          banks);

    // Outcome of the cut write
    if (!cut) cut_seen[{key, ": reset after the completing edge"}]++;
    else if (error) cut_seen[{key, ": PSLVERR"}]++;
    else cut_seen[{key, ": no PSLVERR, reset before the completing edge"}]++;
    for (int b = CTRL_RESYNC; b <= CTRL_CLEAR; b++) begin
      if (op[b] && segment_takes[b] > 0 && cut) begin
        outcome = error ? " taken, PSLVERR" : " taken, no PSLVERR";
        cut_seen[{key, " ", bit_name(b), outcome}]++;
      end
    end
    if (commit_only(op)) begin
      check("COMMIT cut by a core reset", !error, "completed with PSLVERR");
      outcome = copied ? ": commit copied before the reset" : ": commit aborted";
      cut_seen[{key, outcome}]++;
      m_pending = 1'b0;
      m_abort_core = !copied;
      apb_transfer(1'b0, REG_STATUS, '0, 1'b0, status, error);
      rises = pclk_rises_between(core_fall - copy_lead, core_fall);
      // A held write whose copy finished less than two pclk_i cycles before the reset may be
      // reported either way (interface specification, Core reset alone)
      either_mask = '0;
      if (cut && copied && copy_lead < 2.0 * pclk_period) begin
        either_mask[STATUS_ABORT_CORE] = 1'b1;
        outcome = $sformatf(": held, copied under two pclk cycles before, ABORT_CORE %0d",
                            status[STATUS_ABORT_CORE]);
        cut_seen[{key, outcome}]++;
      end
      outcome = copied ? $sformatf("copied %0.3f ns and %0d pclk rises before the reset", copy_lead,
                                   rises) : "not copied";
      check("STATUS after a commit cut by a core reset",
            (status & ~either_mask) == (status_word() & ~either_mask) && !error, $sformatf(
            "STATUS %h, expected %h, %s", status, status_word(), outcome));
      if (either_mask[STATUS_ABORT_CORE]) m_abort_core = status[STATUS_ABORT_CORE];
      local_timing(REG_STATUS);
      if (copied) note_copy_lead(status[STATUS_ABORT_CORE], copy_lead, rises);
    end else begin
      read_local(REG_STATUS, status_word());
    end
    read_core(REG_CORE_STATUS, core_status());
    if (op[CTRL_CLEAR]) read_counters();
    traffic_pause--;

    // The same bits again, once the window has passed
    phase =
        $sformatf("CTRL %h after a %0.3f ns core reset %0.3f ns after setup", op, width, offset);
    if (op[CTRL_CLEAR]) add_counts();
    writes_before = bank_writes;
    ctrl_write(op, 1'b0, 1'b0);
    if (op[CTRL_COMMIT]) begin
      wait_commit();
      m_config_lost = 1'b0;
      m_abort_core  = 1'b0;
      repeat (40) @(posedge clk);
      check("one copy per commit after the core reset", bank_writes - writes_before == 1, $sformatf(
            "%0d bank writes", bank_writes - writes_before));
    end
    settle(24);
    if (op[CTRL_CLEAR]) read_counters();
    read_local(REG_STATUS, status_word());
  endtask

  task automatic core_cut_reference(input bpf_data_t op, output real done_offset,
                                    output real copy_offset, output real done_at);
    real write_setup;
    if (op[CTRL_COMMIT]) core_shadows();
    if (op[CTRL_CLEAR]) add_counts();
    align_phase();
    ctrl_write(op, 1'b0, 1'b0);
    write_setup = setup_edge;
    done_at = done_edge;
    done_offset = done_edge - setup_edge;
    copy_offset = 0.0;
    if (op[CTRL_COMMIT]) begin
      wait_commit();
      m_config_lost = 1'b0;
      m_abort_core  = 1'b0;
      copy_offset   = bank_change_at - write_setup;
    end
    settle(24);
    if (op[CTRL_CLEAR]) read_counters();
    read_local(REG_STATUS, status_word());
    $display("reference CTRL %h at phase %0.3f ns: done %0.3f ns after setup, copy %0.3f ns", op,
             held_phase, done_offset, copy_offset);
  endtask

  // Resets from the setup phase to past the completing edge, and for a commit on past its copy
  task automatic core_cut_sweep(input bpf_data_t op, input real width);
    real step = sweep_step();
    real done_offset;
    real copy_offset;
    real done_at;
    real last;
    real near[6];
    logic found = 1'b0;

    for (int tries = 0; tries < 20 && !found; tries++) begin
      phase = $sformatf("CTRL %h reference", op);
      pick_phase();
      core_cut_reference(op, done_offset, copy_offset, done_at);
      found = clear_of_clk(done_at, 0.1);
    end
    check("reference phase found", found, $sformatf("CTRL %h", op));

    for (real offset = step / 2.0; offset <= done_offset + step / 2.0; offset += step) begin
      core_cut_trial(op, offset, width);
    end
    near = '{-0.02, -0.005, 0.005, 0.02, 0.5 * pclk_period, pclk_period + ClkPeriod};
    foreach (near[i]) core_cut_trial(op, done_offset + near[i], width);
    core_cut_trial(op, done_offset - pclk_period + 0.005, width);
    core_cut_trial(op, done_offset - pclk_period - 0.005, width);
    if (op[CTRL_COMMIT]) begin
      last = copy_offset > done_offset ? copy_offset : done_offset;
      if (last > done_offset + 20.0 * ClkPeriod) last = done_offset + 20.0 * ClkPeriod;
      for (
          real offset = done_offset + ClkPeriod / 2.0;
          offset <= last + 3.0 * ClkPeriod;
          offset += ClkPeriod / 2.0
      ) begin
        core_cut_trial(op, offset, width);
      end
    end
  endtask

  task automatic case_core_cut();
    bpf_data_t ops[$];
    real widths[4];
    ops = '{
        32'h1 << CTRL_RESYNC,
        32'h1 << CTRL_CLEAR,
        32'h1 << CTRL_COMMIT,
        32'h1 << CTRL_RESYNC | 32'h1 << CTRL_CLEAR
    };
    // +no_commit leaves out the commit
    if ($test$plusargs("no_commit")) begin
      ops = '{
          32'h1 << CTRL_RESYNC,
          32'h1 << CTRL_CLEAR,
          32'h1 << CTRL_RESYNC | 32'h1 << CTRL_CLEAR
      };
    end
    widths = '{0.4, 0.45 * pclk_period, 3.3 * ClkPeriod, 17.5 * ClkPeriod};
    while (guard_armed && clocks - last_flip < FlipGuard + 20) @(posedge clk);
    foreach (ops[i]) foreach (widths[w]) core_cut_sweep(ops[i], widths[w]);

    // A completed commit clears CONFIG_LOST for the cases that follow
    phase = "commit after the core resets";
    commit_and_wait();
    m_config_lost = 1'b0;
    m_abort_core  = 1'b0;
    read_local(REG_STATUS, status_word());
    pulse_orbit_start();

    foreach (ops[i]) begin
      string key = $sformatf("CTRL %h", ops[i]);
      string needed[$];
      needed = '{": reset after the completing edge"};
      if (commit_only(ops[i])) begin
        needed.push_back(": commit aborted");
        needed.push_back(": commit copied before the reset");
      end else begin
        needed.push_back(": PSLVERR");
      end
      foreach (needed[n]) begin
        check("core reset coverage", cut_seen.exists({key, needed[n]}), {key, needed[n]});
      end
    end
    foreach (cut_seen[name]) $display("%s: %0d", name, cut_seen[name]);
    $display("copy before the core reset with ABORT_CORE set: up to %0.3f ns, %0d pclk rises",
             lead_aborted_max, rises_aborted_max);
    $display("copy before the core reset with ABORT_CORE clear: from %0.3f ns, %0d pclk rises",
             lead_clear_min, rises_clear_min);
  endtask

  // Case 8: a master that gives up a CTRL request write when an APB reset cuts it
  int unsigned dropped_seen[string];

  // The reset follows the take by the given delay, so that a phase error of the write cannot put
  // it ahead of the take
  task automatic dropped_write(input bpf_data_t op, input real delay, input real width,
                               output logic completed, output real cut_at);
    logic ready_seen;
    logic error_seen;
    logic given_up;
    int   waits;
    for (int b = CTRL_RESYNC; b <= CTRL_CLEAR; b++) begin
      if (op[b]) begin
        close_segment(b);
        segment_open[b] = 1'b1;
        segment_pulses[b] = 0;
        segment_takes[b] = 0;
        segment_cut[b] = 1'b1;
        segment_error[b] = 1'b0;
        segment_core_cut[b] = 1'b0;
        segment_dropped[b] = 1'b1;
      end
    end
    completed = 1'b0;
    given_up = 1'b0;
    waits = 0;
    @(posedge pclk);
    setup_edge = $realtime;
    transfers++;
    #0.1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = REG_CTRL;
    pwdata = op;
    fork
      begin
        @(posedge pclk);
        #0.1;
        penable = 1'b1;
        forever begin
          @(negedge pclk);
          ready_seen = pready;
          error_seen = pslverr;
          @(posedge pclk);
          if (given_up) break;
          if (ready_seen === 1'b1) begin
            completed = 1'b1;
            done_edge = $realtime;
            completions++;
            check("CTRL write response", !error_seen, $sformatf("CTRL %h pslverr", op));
            #0.1;
            psel = 1'b0;
            penable = 1'b0;
            pwrite = 1'b0;
            break;
          end
          waits++;
          if (waits > 20000) $fatal(1, "CTRL write %h never completes", op);
        end
      end
      begin
        real at;
        wait ((!op[CTRL_RESYNC] || segment_takes[CTRL_RESYNC] > 0) &&
              (!op[CTRL_CLEAR] || segment_takes[CTRL_CLEAR] > 0));
        at = off_edges($realtime + delay, width);
        #(at - $realtime);
        cut_at = $realtime;
        presetn_in = 1'b0;
        given_up = 1'b1;
        model_apb_reset();
        #(width / 2.0);
        psel = 1'b0;
        penable = 1'b0;
        pwrite = 1'b0;
        #(width / 2.0);
        presetn_in = 1'b1;
      end
    join
    if (completed) segment_dropped &= ~op[2:0];
  endtask

  task automatic dropped_trial(input bpf_data_t op, input real delay, input real width);
    string key = $sformatf("CTRL %h", op);
    string outcome;
    logic  completed;
    real   cut_at;

    phase = $sformatf("CTRL %h given up, %0.3f ns reset %0.3f ns after the take", op, width, delay);
    align_phase();
    dropped_write(op, delay, width, completed, cut_at);
    wait (presetn_in === 1'b1 && release_rises >= 3);
    outcome = completed ? ": completed before the reset" : ": given up";
    dropped_seen[{key, outcome}]++;
    for (int b = CTRL_RESYNC; b <= CTRL_CLEAR; b++) begin
      if (op[b] && !completed && segment_takes[b] > 0 && segment_take[b] < cut_at) begin
        dropped_seen[{key, " ", bit_name(b), " taken before the reset"}]++;
      end
    end

    // A new write after the window, then one more
    phase = $sformatf("CTRL %h after one given up, %0.3f ns reset %0.3f ns after the take", op,
                      width, delay);
    for (int n = 0; n < 2; n++) begin
      if (op[CTRL_CLEAR]) add_counts();
      ctrl_write(op, 1'b0, 1'b0);
      settle(24);
      if (op[CTRL_CLEAR]) read_counters();
    end
    read_local(REG_STATUS, status_word());
  endtask

  task automatic dropped_sweep(input bpf_data_t op);
    real widths[4];
    real fractions[5];
    real take_offset;
    real done_offset;
    widths = '{0.3, 0.45 * pclk_period, 3.2 * pclk_period, 40.0 * ClkPeriod};
    fractions = '{0.0, 0.25, 0.5, 0.75, 1.0};
    for (int round = 0; round < 3; round++) begin
      phase = $sformatf("CTRL %h reference", op);
      pick_phase();
      if (op[CTRL_CLEAR]) add_counts();
      align_phase();
      ctrl_write(op, 1'b0, 1'b0);
      done_offset = done_edge - setup_edge;
      take_offset = 0.0;
      for (int b = CTRL_RESYNC; b <= CTRL_CLEAR; b++) begin
        if (op[b] && segment_take[b] - setup_edge > take_offset) begin
          take_offset = segment_take[b] - setup_edge;
        end
      end
      settle(24);
      if (op[CTRL_CLEAR]) read_counters();
      $display("reference CTRL %h at phase %0.3f ns: taken %0.3f ns and done %0.3f ns after setup",
               op, held_phase, take_offset, done_offset);

      // From just after the take to just before the completing edge
      foreach (widths[w]) begin
        foreach (fractions[f]) begin
          dropped_trial(op, 0.05 + fractions[f] * (done_offset - take_offset - 0.5), widths[w]);
        end
      end
    end
  endtask

  task automatic case_dropped_held();
    bpf_data_t ops[3];
    ops = '{32'h1 << CTRL_RESYNC, 32'h1 << CTRL_CLEAR, 32'h1 << CTRL_RESYNC | 32'h1 << CTRL_CLEAR};
    foreach (ops[i]) dropped_sweep(ops[i]);
    foreach (ops[i]) begin
      string key = $sformatf("CTRL %h", ops[i]);
      string given_up = {key, ": given up"};
      check("dropped write coverage", dropped_seen.exists(given_up), given_up);
      for (int b = CTRL_RESYNC; b <= CTRL_CLEAR; b++) begin
        if (ops[i][b]) begin
          string name = {key, " ", bit_name(b), " taken before the reset"};
          check("dropped write coverage", dropped_seen.exists(name), name);
        end
      end
    end
    foreach (dropped_seen[name]) $display("%s: %0d", name, dropped_seen[name]);
  endtask

  // Case selection: +case=name[,name...] or all
  string selection;
  string wanted[$];

  string known[10] = '{
      "commit_abort",
      "request_reset",
      "request_reset_sweep",
      "short_reset",
      "short_reset_sweep",
      "read_cut",
      "back_to_back",
      "held_cut",
      "core_cut",
      "dropped_held"
  };

  // The last two run only when named, because the cases of all already take most of a minute
  function automatic logic enabled(input string name);
    logic by_all = name != "core_cut" && name != "dropped_held";
    foreach (wanted[i]) if (wanted[i] == name || (wanted[i] == "all" && by_all)) return 1'b1;
    return 1'b0;
  endfunction

  task automatic run_case(input string name);
    if (!enabled(name)) return;
    case_name = name;
    phase = name;
    case_checks[name] = 0;
    case_errors[name] = 0;
    $display("case %s at %0.3f ns", name, $realtime);
    case (name)
      "commit_abort": case_commit_abort();
      "request_reset": case_request_reset();
      "request_reset_sweep": case_request_reset_sweep();
      "short_reset": case_short_reset();
      "short_reset_sweep": case_short_reset_sweep();
      "read_cut": case_read_cut();
      "held_cut": case_held_cut();
      "core_cut": case_core_cut();
      "dropped_held": case_dropped_held();
      default: case_back_to_back();
    endcase
    settle(24);
    read_local(REG_ID, ID_VALUE);
    $display("case %s: %0d checks, %0d errors", name, case_checks[name], case_errors[name]);
  endtask

  initial begin
    int start;
    int thin_cases;
    start = 0;
    if (!$value$plusargs("case=%s", selection)) selection = "all";
    for (int i = 0; i <= selection.len(); i++) begin
      if (i == selection.len() || selection[i] == ",") begin
        wanted.push_back(selection.substr(start, i - 1));
        start = i + 1;
      end
    end
    foreach (wanted[i]) begin
      logic found;
      found = wanted[i] == "all";
      foreach (known[k]) found |= wanted[i] == known[k];
      if (!found) $fatal(1, "unknown case %s", wanted[i]);
    end
    model_apb_reset();
    for (int l = 0; l < NumLinks; l++) link_state[l] = LINK_ACTIVE;

    // Power-on, core reset released first
    #0.1;
    rst_n_in   = 1'b0;
    presetn_in = 1'b0;
    #50;
    rst_n_in = 1'b1;
    #13.3;
    presetn_in = 1'b1;
    repeat (6) @(posedge pclk);
    read_local(REG_ID, ID_VALUE);
    read_local(REG_STATUS, '0);
    read_core(REG_CORE_STATUS, core_status());
    read_core(REG_LINK_STATE, link_state_word());
    traffic_on = 1'b1;
    take_watch = 1'b1;

    foreach (known[k]) run_case(known[k]);

    check("flips", flips == expected_flips, $sformatf(
          "%0d flips, %0d expected", flips, expected_flips));
    foreach (kind_errors[kind]) $display("failures: %s: %0d", kind, kind_errors[kind]);
    $display("%0d checks, %0d errors, %0d requests RESYNC, %0d CLEAR, %0d stray", checks, errors,
             request_pulses[CTRL_RESYNC], request_pulses[CTRL_CLEAR], stray_pulses);
    $display("longest CTRL request write: %0.3f ns of %0d, held by a reset %0.3f ns of %0d",
             max_ctrl_time, ctrl_writes, max_ctrl_time_held, held_ctrl_writes);
    $display("limit %0.3f ns at pclk %0.3f ns, longest core read %0.3f ns", ctrl_limit(),
             pclk_period, max_read_time);
    thin_cases = 0;
    foreach (case_checks[name]) if (name != "power-on" && case_checks[name] < 20) thin_cases++;
    if (errors == 0 && thin_cases == 0 && case_checks.num() > 1) $display("PASS bpf_regs_cross");
    else $display("FAIL bpf_regs_cross");
    $finish;
  end

endmodule
