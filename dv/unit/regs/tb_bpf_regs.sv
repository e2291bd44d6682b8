// Register block with the error controller behind it, APB and core clocks unrelated

module tb_bpf_regs;
  import bpf_pkg::*;
  import bpf_reg_pkg::*;

  parameter int unsigned BUILD = BUILD_SMALL;
  localparam bit LARGE = BUILD == BUILD_LARGE;

  localparam int NumLinks = num_links(LARGE);
  localparam int NumRegions = num_regions(LARGE);
  localparam real ClkPeriod = 2.268;
  localparam longint unsigned FlipGuard = 640;
  localparam longint unsigned MaxClocks = 3_000_000;

  // Clocks and resets
  logic clk = 1'b0;
  logic pclk = 1'b0;
  real  pclk_period;
  logic rst_n_in;
  logic presetn_in;
  logic rst_n;
  logic prst_n;

  initial begin
    if (!$value$plusargs("pclk_period=%f", pclk_period)) pclk_period = 7.7;
    #0.37;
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
  logic running = 1'b0;
  logic resync_active = 1'b0;
  logic event_sent = 1'b0;
  logic skip_pulse = 1'b0;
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
      .resync_pulse_i        (1'b0),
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

  // Bookkeeping
  int unsigned errors = 0;
  int unsigned checks = 0;
  string phase = "start";

  task automatic check(input string what, input logic condition);
    checks++;
    if (condition !== 1'b1) begin
      errors++;
      if (errors < 40) $display("error: [%s] %s at %0t", phase, what, $time);
    end
  endtask

  // Clocks in which a commit request waits for the last acknowledge to fall
  int unsigned ack_waits = 0;

  always @(posedge pclk) begin
    if (prst_n && dut.u_apb_regs.ctrl_request && !dut.u_apb_regs.commit_req_q &&
        pwdata[CTRL_COMMIT] && (dut.u_apb_regs.commit_busy || dut.u_apb_regs.commit_ack)) begin
      ack_waits++;
    end
  end

  // Core clock monitor: flips, bank writes and control pulses
  longint unsigned clocks = 0;
  longint unsigned last_flip = 0;
  longint unsigned last_bank_write = 0;
  int unsigned flips = 0;
  int unsigned bank_writes = 0;
  int unsigned resync_pulses = 0;
  int unsigned clear_pulses = 0;
  logic monitor_armed = 1'b0;
  logic flip_since_reset = 1'b0;
  bpf_cfg_t [1:0] cfg_prev;
  logic epoch_prev;

  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (clocks > MaxClocks) $fatal(1, "watchdog: no end after %0d core clocks", MaxClocks);
    if (rst_n && monitor_armed) begin
      if (resync_req) resync_pulses++;
      if (clear) clear_pulses++;
      if (epoch != epoch_prev) begin
        flips++;
        last_flip = clocks;
        flip_since_reset = 1'b1;
      end
      for (int b = 0; b < 2; b++) begin
        bpf_cfg_t now;
        bpf_cfg_t previous;
        now = cfg[b];
        previous = cfg_prev[b];
        if (now != previous) begin
          bank_writes++;
          last_bank_write = clocks;
          check($sformatf("bank %0d written while active", b), b != int'(epoch_prev));
          check($sformatf("bank written %0d clocks after a flip", clocks - last_flip),
                !flip_since_reset || clocks - last_flip >= FlipGuard);
        end
      end
    end
    if (!rst_n) flip_since_reset = 1'b0;
    cfg_prev <= cfg;
    epoch_prev <= epoch;
    monitor_armed <= rst_n;
  end

  // Bridge read request
  // We check the bridge's synchronized request against the APB side's request two core clocks
  // earlier, low out of a core reset. No port shows a wrong reset value, because a core reset
  // keeps the bridge disabled for longer than its synchronizer.
  logic [1:0] read_req_seen;
  int unsigned bridge_checks = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_req_seen <= '0;
    end else begin
      bridge_checks++;
      if (dut.u_read_bridge.req !== read_req_seen[1]) begin
        errors++;
        if (errors < 40) begin
          $display("error: [%s] read bridge request %b, want %b at %0t", phase,
                   dut.u_read_bridge.req, read_req_seen[1], $time);
        end
      end
      read_req_seen <= {read_req_seen[0], dut.read_req};
    end
  end

  // APB master
  task automatic apb_access(input logic write, input bpf_addr_t addr, input bpf_data_t data,
                            output bpf_data_t rdata, output logic error, output int waits);
    logic ready_seen;
    @(posedge pclk);
    #0.1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    @(posedge pclk);
    #0.1;
    penable = 1'b1;
    waits   = 0;
    forever begin
      @(negedge pclk);
      ready_seen = pready;
      rdata = prdata;
      error = pslverr;
      @(posedge pclk);
      if (ready_seen === 1'b1) break;
      waits++;
      if (waits > 5000) $fatal(1, "APB access to %h never completes", addr);
    end
    #0.1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic apb_write(input bpf_addr_t addr, input bpf_data_t data, output logic error,
                           output int waits);
    bpf_data_t unused;
    apb_access(1'b1, addr, data, unused, error, waits);
  endtask

  task automatic apb_read(input bpf_addr_t addr, output bpf_data_t data, output logic error,
                          output int waits);
    apb_access(1'b0, addr, '0, data, error, waits);
  endtask

  // Register model from the register tables
  typedef enum int {
    KIND_UNMAPPED,
    KIND_RO,
    KIND_CTRL,
    KIND_STATUS,
    KIND_SHADOW,
    KIND_CORE
  } reg_kind_e;

  bpf_data_t m_reg[1024];
  logic m_pending;
  logic m_abort_core;
  logic m_config_lost;

  function automatic reg_kind_e reg_kind(bpf_addr_t addr);
    int a = int'(addr) & 'hFFC;
    if (a >= 'h400) begin
      if (a == 'h400 || a == 'h404) return KIND_CORE;
      if (a >= 'h500 && a < 'h738) return KIND_CORE;
      if (a >= 'h740 && a <= 'h754) return KIND_CORE;
      return KIND_UNMAPPED;
    end
    if (a == 'h000 || a == 'h004) return KIND_RO;
    if (a == 'h008) return KIND_CTRL;
    if (a == 'h00C) return KIND_STATUS;
    if (a >= 'h010 && a <= 'h034) return KIND_SHADOW;
    if (a >= 'h040 && a <= 'h094) return KIND_SHADOW;
    if (a >= 'h100 && a < 'h200) return KIND_SHADOW;
    return KIND_UNMAPPED;
  endfunction

  function automatic bpf_data_t reg_mask(bpf_addr_t addr);
    int a = int'(addr) & 'hFFC;
    if (a >= 'h040 && a < 'h060) return 32'h00FF_FFFF;
    if (a >= 'h060 && a < 'h080) return 32'h0000_FFFF;
    if (a >= 'h100 && a < 'h200) return 32'h0000_FFFF;
    case (a)
      'h010:   return 32'h0000_FFFF;
      'h014:   return 32'h0FFF_007F;
      'h018:   return 32'h0000_FFFF;
      'h01C:   return 32'hFFFF_0007;
      'h020:   return 32'h0000_FFFF;
      'h024:   return 32'h00FF_FFFF;
      'h028:   return 32'h0000_03FF;
      'h02C:   return 32'h0000_FFFF;
      'h030:   return 32'h0000_03FF;
      'h034:   return 32'h0000_03FF;
      'h080:   return 32'h0000_FFFF;
      'h084:   return 32'h0000_FFFF;
      'h088:   return 32'h0000_FFFF;
      'h08C:   return 32'h0000_FFFF;
      'h090:   return 32'h0000_FFFF;
      'h094:   return 32'h0000_FFFF;
      default: return '0;
    endcase
  endfunction

  function automatic bpf_data_t reg_reset(bpf_addr_t addr);
    int a = int'(addr) & 'hFFC;
    if (a >= 'h040 && a < 'h060) return 32'h0004_0000;
    if (a >= 'h060 && a < 'h080) return 32'h0000_2000;
    if (a >= 'h100 && a < 'h200) return 32'd16;
    case (a)
      'h000:   return 32'h4250_4601;
      'h004:   return LARGE ? 32'h0000_0910 : 32'h0000_0306;
      'h018:   return 32'h0000_0404;
      'h01C:   return 32'h0008_0001;
      'h020:   return 32'd400;
      'h024:   return 32'h0014_141E;
      'h028:   return 32'd20;
      'h02C:   return 32'd4;
      'h030:   return 32'd1023;
      'h034:   return 32'd200;
      'h080:   return 32'd8;
      'h084:   return 32'd60;
      'h088:   return 32'd525;
      'h08C:   return 32'd80;
      'h090:   return 32'd10;
      'h094:   return 32'd64;
      default: return '0;
    endcase
  endfunction

  task automatic model_apb_reset();
    for (int i = 0; i < 256; i++) m_reg[i] = reg_reset(bpf_addr_t'(4 * i));
    m_pending = 1'b0;
    m_abort_core = 1'b0;
    m_config_lost = 1'b0;
  endtask

  function automatic bpf_data_t model_local_read(bpf_addr_t addr);
    case (reg_kind(
        addr
    ))
      KIND_RO, KIND_SHADOW: return m_reg[int'(addr)/4];
      KIND_STATUS: return {29'd0, m_config_lost, m_abort_core, m_pending};
      default: return '0;
    endcase
  endfunction

  // Configuration expected in a bank from the shadow registers and the live mask
  function automatic bpf_cfg_t model_cfg();
    bpf_cfg_t c;
    c.link_mask = m_reg['h010/4][15:0];
    c.frame_offset = m_reg['h014/4][6:0];
    c.bx_offset = m_reg['h014/4][27:16];
    c.qual_count = m_reg['h018/4][7:0];
    c.err_limit = m_reg['h018/4][15:8];
    c.vtx_qual_min = m_reg['h01C/4][2:0];
    c.vtx_pt_min = m_reg['h01C/4][31:16];
    c.vtx_pt_sat = m_reg['h020/4][15:0];
    c.limit_had = m_reg['h024/4][7:0];
    c.limit_em = m_reg['h024/4][15:8];
    c.limit_mu = m_reg['h024/4][23:16];
    c.pu_zcut = m_reg['h028/4][9:0];
    c.neutral_pt_min = m_reg['h02C/4][15:0];
    c.disp_d0 = m_reg['h030/4][9:0];
    c.disp_zcut = m_reg['h034/4][9:0];
    c.jet_seed_pt = m_reg['h080/4][15:0];
    c.jet_pt_min = m_reg['h084/4][15:0];
    c.tau_signal_dr2 = m_reg['h088/4][15:0];
    c.tau_pt_min = m_reg['h08C/4][15:0];
    c.tau_pi0_pt = m_reg['h090/4][15:0];
    c.tau_iso = m_reg['h094/4][15:0];
    for (int i = 0; i < 8; i++) begin
      c.pu_median[i] = m_reg[('h040+4*i)/4][23:0];
      c.pu_invrms[i] = m_reg[('h060+4*i)/4][15:0];
    end
    for (int i = 0; i < 64; i++) c.res_thr[i] = m_reg[('h100+4*i)/4][15:0];
    return c;
  endfunction

  // A CTRL write with request bits is held until the core has taken them, within 9 pclk cycles
  // plus 8 core clocks of its setup phase
  int max_ctrl_waits = 0;

  function automatic int ctrl_wait_limit();
    return 8 + int'($ceil(8.0 * ClkPeriod / pclk_period));
  endfunction

  // Checked accesses
  task automatic write_expect(input bpf_addr_t addr, input bpf_data_t data,
                              input logic expect_error);
    logic error;
    int   waits;
    apb_write(addr, data, error, waits);
    check($sformatf("write %h pslverr %0d expected %0d", addr, error, expect_error),
          error == expect_error);
    if (addr == REG_CTRL && data[2:0] != '0) begin
      max_ctrl_waits = waits > max_ctrl_waits ? waits : max_ctrl_waits;
      check($sformatf("write %h took %0d wait states", addr, waits), waits <= ctrl_wait_limit());
    end else if (addr < CORE_BASE) begin
      check($sformatf("write %h took %0d wait states", addr, waits), waits == 0);
    end
    if (!expect_error && reg_kind(addr) == KIND_SHADOW) begin
      m_reg[int'(addr)/4] = data & reg_mask(addr);
    end
  endtask

  // Write with the model deciding the response
  task automatic write_model(input bpf_addr_t addr, input bpf_data_t data);
    logic expect_error;
    case (reg_kind(
        addr
    ))
      KIND_UNMAPPED, KIND_RO, KIND_CORE: expect_error = 1'b1;
      KIND_SHADOW: expect_error = m_pending;
      KIND_CTRL: expect_error = data[0] && m_pending;
      default: expect_error = 1'b0;
    endcase
    write_expect(addr, data, expect_error);
    if (!expect_error && reg_kind(addr) == KIND_STATUS && data[1]) m_abort_core = 1'b0;
  endtask

  task automatic read_local_expect(input bpf_addr_t addr);
    bpf_data_t data;
    logic error;
    int waits;
    logic expect_error;
    apb_read(addr, data, error, waits);
    expect_error = reg_kind(addr) == KIND_UNMAPPED;
    check($sformatf("read %h = %h expected %h", addr, data, model_local_read(addr)),
          data == model_local_read(addr));
    check($sformatf("read %h pslverr %0d", addr, error), error == expect_error);
    check($sformatf("read %h took %0d wait states", addr, waits), waits == 0);
  endtask

  task automatic read_core(input bpf_addr_t addr, output bpf_data_t data, output logic error);
    int waits;
    apb_read(addr, data, error, waits);
    if (!error) check($sformatf("core read %h without wait states", addr), waits > 0);
  endtask

  task automatic read_core_expect(input bpf_addr_t addr, input bpf_data_t expected);
    bpf_data_t data;
    logic error;
    read_core(addr, data, error);
    check($sformatf("core read %h = %h expected %h", addr, data, expected), data == expected);
    check($sformatf("core read %h pslverr", addr), !error);
  endtask

  task automatic read_value_expect(input bpf_addr_t addr, input bpf_data_t expected);
    bpf_data_t data;
    logic error;
    int waits;
    apb_read(addr, data, error, waits);
    check($sformatf("read %h = %h expected %h", addr, data, expected),
          data == expected && !error && waits == 0);
  endtask

  function automatic bpf_data_t status_value();
    return {29'd0, m_config_lost, m_abort_core, m_pending};
  endfunction

  task automatic read_status(output bpf_data_t data);
    logic error;
    int   waits;
    apb_read(REG_STATUS, data, error, waits);
  endtask

  // Polls STATUS until COMMIT_PENDING clears, at most the guard and a margin of core clocks
  task automatic wait_commit();
    bpf_data_t data;
    longint unsigned start = clocks;
    do begin
      read_status(data);
    end while (data[0] && clocks - start < FlipGuard + 400);
    check($sformatf("commit still pending after %0d clocks", clocks - start), !data[0]);
    m_pending = 1'b0;
    if (!data[0]) begin
      m_abort_core  = 1'b0;
      m_config_lost = 1'b0;
    end
  endtask

  task automatic commit();
    write_expect(REG_CTRL, 32'h1, 1'b0);
    m_pending = 1'b1;
  endtask

  task automatic flip_now();
    commit();
    wait_commit();
    pulse_orbit_start();
    wait_clocks(2);
  endtask

  task automatic pulse_orbit_start();
    @(negedge clk);
    orbit_start = 1'b1;
    @(negedge clk);
    orbit_start = 1'b0;
  endtask

  task automatic wait_clocks(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic randomize_shadows(input int count);
    for (int n = 0; n < count; n++) begin
      int index = $urandom_range(255);
      bpf_addr_t addr = bpf_addr_t'(4 * index);
      if (reg_kind(addr) == KIND_SHADOW) write_model(addr, $urandom);
    end
  endtask

  task automatic read_all_local();
    for (int a = 0; a < 'h400; a += 4) read_local_expect(bpf_addr_t'(a));
  endtask

  // Core reads poll until the core answers again after a reset
  task automatic wait_core_up();
    bpf_data_t data;
    logic error;
    int polls = 0;
    do begin
      read_core(REG_CORE_STATUS, data, error);
      polls++;
    end while (error && polls < 50);
    check("core reads answer again after a core reset", !error);
  endtask

  task automatic core_reset(input int clocks_low);
    @(negedge clk);
    rst_n_in = 1'b0;
    wait_clocks(clocks_low);
    @(negedge clk);
    rst_n_in = 1'b1;
  endtask

  task automatic apb_reset(input int cycles_low);
    @(negedge pclk);
    presetn_in = 1'b0;
    repeat (cycles_low) @(negedge pclk);
    presetn_in = 1'b1;
    model_apb_reset();
  endtask

  initial begin
    bpf_data_t data;
    bpf_cfg_t expected;
    bpf_cfg_t previous;
    logic error;
    int waits;
    logic start_epoch;
    int start_flips;
    int start_writes;
    int start_pulses;
    int unsigned start_resyncs;
    int unsigned start_clears;
    int unsigned start_waits;
    static
    bpf_addr_t
    unmapped_core[7] = '{12'h408, 12'h4FC, 12'h738, 12'h73C, 12'h758, 12'h800, 12'hFFC};
    static
    bpf_addr_t
    not_writable[15] = '{
        12'h000,
        12'h004,
        12'h038,
        12'h03C,
        12'h098,
        12'h0FC,
        12'h200,
        12'h3FC,
        12'h400,
        12'h404,
        12'h500,
        12'h74C,
        12'h750,
        12'h754,
        12'hFFC
    };

    model_apb_reset();
    rst_n_in   = 1'b1;
    presetn_in = 1'b1;
    #0.1;
    rst_n_in   = 1'b0;
    presetn_in = 1'b0;
    #50;
    rst_n_in = 1'b1;
    #13.3;
    presetn_in = 1'b1;
    repeat (4) @(posedge pclk);

    // Reset values after power-on, no wait states below 0x400
    phase = "reset values";
    read_all_local();
    read_core_expect(REG_CORE_STATUS, '0);
    read_core_expect(REG_LINK_STATE, '0);
    for (int a = 'h500; a <= 'h754; a += 4) begin
      if (reg_kind(bpf_addr_t'(a)) == KIND_CORE) read_core_expect(bpf_addr_t'(a), '0);
    end
    check("banks hold the reset values", cfg[0] == CFG_RESET && cfg[1] == CFG_RESET);
    check("epoch 0 after reset", epoch == 1'b0);
    read_value_expect(REG_TAU_SIGNAL_DR2, 32'd525);
    read_value_expect(REG_TAU_PT_MIN, 32'd80);
    read_value_expect(REG_TAU_PI0_PT, 32'd10);
    read_value_expect(REG_TAU_ISO, 32'd64);
    for (int b = 0; b < 2; b++) begin
      check($sformatf("tau fields of bank %0d at reset", b),
            cfg[b].tau_signal_dr2 == 16'd525 && cfg[b].tau_pt_min == 16'd80 &&
            cfg[b].tau_pi0_pt == 16'd10 && cfg[b].tau_iso == 16'd64);
    end
    read_value_expect(REG_DISP_D0, 32'd1023);
    read_value_expect(REG_DISP_ZCUT, 32'd200);
    for (int b = 0; b < 2; b++) begin
      check($sformatf("displacement fields of bank %0d at reset", b),
            cfg[b].disp_d0 == 10'd1023 && cfg[b].disp_zcut == 10'd200);
    end

    // Unmapped core addresses and writes to read-only registers
    phase = "access types";
    foreach (unmapped_core[i]) begin
      apb_read(unmapped_core[i], data, error, waits);
      check($sformatf("unmapped core read %h", unmapped_core[i]), error && data == '0);
    end
    foreach (not_writable[i]) write_model(not_writable[i], $urandom);
    read_all_local();

    // Every read-write register, and the low address bits ignored
    for (int a = 0; a < 'h400; a += 4) begin
      if (reg_kind(bpf_addr_t'(a)) == KIND_SHADOW) begin
        write_model(bpf_addr_t'(a), $urandom);
      end
    end
    read_all_local();
    write_model(12'h017, 32'h0ABC_0042);
    read_local_expect(12'h014);
    read_local_expect(12'h106);
    write_model(REG_STATUS, '1);
    read_local_expect(REG_CTRL);
    read_local_expect(REG_STATUS);

    // Commit, copy into the inactive bank, flip at the next orbit start
    phase = "commit";
    start_epoch = epoch;
    randomize_shadows(40);
    expected = model_cfg();
    commit();
    wait_commit();
    wait_clocks(4);
    check("epoch unchanged before the orbit start", epoch == start_epoch);
    check("inactive bank holds the commit", cfg[!start_epoch] == expected);
    check("active bank unchanged", cfg[start_epoch] == CFG_RESET);
    randomize_shadows(40);
    expected = model_cfg();
    start_flips = flips;
    pulse_orbit_start();
    wait_clocks(2);
    check("epoch flipped at the orbit start", epoch == !start_epoch && flips == start_flips + 1);
    pulse_orbit_start();
    check("single flip per commit", epoch == !start_epoch && flips == start_flips + 1);

    // A commit right after a flip waits for the guard, locked, and orbit starts before the copy
    // do not flip
    phase = "lock and guard";
    start_writes = bank_writes;
    start_flips = flips;
    commit();
    check("commit inside the guard", clocks - last_flip < 400);
    fork
      begin
        read_local_expect(REG_STATUS);
        write_model(12'h014, $urandom);
        write_model(12'h1FC, $urandom);
        write_model(12'h040, $urandom);
        write_model(REG_CTRL, 32'h1);
        write_model(REG_LINK_MASK, 32'h0000_0005);
        read_local_expect(12'h014);
        read_local_expect(12'h1FC);
        read_local_expect(REG_LINK_MASK);
      end
      begin
        for (int n = 1; n <= 3; n++) begin
          while (clocks - last_flip < 64'(150 * n)) @(posedge clk);
          pulse_orbit_start();
        end
      end
    join
    check("no flip while the copy waits", flips == start_flips);
    check("no bank write inside the guard", bank_writes == start_writes);
    check("still inside the guard", clocks - last_flip < FlipGuard);
    read_local_expect(REG_STATUS);
    wait_commit();
    check("one bank write", bank_writes == start_writes + 1);
    check("copy after the guard", last_bank_write - last_flip >= FlipGuard);
    pulse_orbit_start();
    wait_clocks(2);
    check("flip after the copy", flips == start_flips + 1);
    check("new bank active", cfg[epoch] == expected);

    // Two commits before one orbit start give one flip to the second
    phase = "double commit";
    wait_clocks(int'(FlipGuard));
    start_flips = flips;
    randomize_shadows(20);
    commit();
    wait_commit();
    randomize_shadows(20);
    expected = model_cfg();
    write_expect(REG_CTRL, 32'h3, 1'b0);
    m_pending = 1'b1;
    wait_commit();
    pulse_orbit_start();
    wait_clocks(2);
    pulse_orbit_start();
    wait_clocks(2);
    check("one flip for two commits", flips == start_flips + 1);
    check("second commit active", cfg[epoch] == expected);
    check("RESYNC in the commit write", resync_pulses == 1);

    // Tau registers: unused bits, a signal cone above 8403 kept as written, the lock while the
    // commit waits for the guard, and the copy into the bank
    phase = "tau registers";
    write_model(REG_TAU_SIGNAL_DR2, 32'hC3C3_20D4);
    write_model(REG_TAU_PT_MIN, 32'hFFFF_FFFF);
    write_model(REG_TAU_PI0_PT, 32'h8000_0001);
    write_model(REG_TAU_ISO, 32'h0001_0100);
    read_value_expect(REG_TAU_SIGNAL_DR2, 32'h0000_20D4);
    read_value_expect(REG_TAU_PT_MIN, 32'h0000_FFFF);
    read_value_expect(REG_TAU_PI0_PT, 32'h0000_0001);
    read_value_expect(REG_TAU_ISO, 32'h0000_0100);
    expected = model_cfg();
    start_flips = flips;
    commit();
    write_expect(REG_TAU_SIGNAL_DR2, 32'd100, 1'b1);
    write_expect(REG_TAU_PT_MIN, 32'd100, 1'b1);
    write_expect(REG_TAU_PI0_PT, 32'd100, 1'b1);
    write_expect(REG_TAU_ISO, 32'd100, 1'b1);
    check("tau writes inside the guard", clocks - last_flip < FlipGuard);
    read_local_expect(REG_STATUS);
    read_value_expect(REG_TAU_SIGNAL_DR2, 32'h0000_20D4);
    read_value_expect(REG_TAU_PT_MIN, 32'h0000_FFFF);
    read_value_expect(REG_TAU_PI0_PT, 32'h0000_0001);
    read_value_expect(REG_TAU_ISO, 32'h0000_0100);
    wait_commit();
    check("tau fields copied into the inactive bank",
          cfg[!epoch].tau_signal_dr2 == 16'h20D4 && cfg[!epoch].tau_pt_min == 16'hFFFF &&
          cfg[!epoch].tau_pi0_pt == 16'h0001 && cfg[!epoch].tau_iso == 16'h0100);
    check("inactive bank holds the tau commit", cfg[!epoch] == expected);
    pulse_orbit_start();
    wait_clocks(2);
    check("tau bank active after the flip", flips == start_flips + 1 && cfg[epoch] == expected);

    // Displacement registers: unused bits, both ends of the field, the lock while the commit
    // waits for the guard, and the copy into the bank
    phase = "displacement registers";
    write_model(REG_DISP_D0, 32'hFFFF_FFFF);
    write_model(REG_DISP_ZCUT, 32'h0000_0000);
    read_value_expect(REG_DISP_D0, 32'h0000_03FF);
    read_value_expect(REG_DISP_ZCUT, 32'h0000_0000);
    write_model(REG_DISP_D0, 32'hFFFF_FC0A);
    write_model(REG_DISP_ZCUT, 32'h8000_0555);
    read_value_expect(REG_DISP_D0, 32'h0000_000A);
    read_value_expect(REG_DISP_ZCUT, 32'h0000_0155);
    expected = model_cfg();
    previous = cfg[epoch];
    start_flips = flips;
    commit();
    write_expect(REG_DISP_D0, 32'd500, 1'b1);
    write_expect(REG_DISP_ZCUT, 32'd20, 1'b1);
    check("displacement writes inside the guard", clocks - last_flip < FlipGuard);
    read_local_expect(REG_STATUS);
    read_value_expect(REG_DISP_D0, 32'h0000_000A);
    read_value_expect(REG_DISP_ZCUT, 32'h0000_0155);
    wait_commit();
    check("displacement fields copied into the inactive bank",
          cfg[!epoch].disp_d0 == 10'd10 && cfg[!epoch].disp_zcut == 10'h155);
    check("inactive bank holds the displacement commit", cfg[!epoch] == expected);
    check("active bank unchanged by the displacement commit", cfg[epoch] == previous);
    pulse_orbit_start();
    wait_clocks(2);
    check("displacement bank active after the flip",
          flips == start_flips + 1 && cfg[epoch] == expected);
    write_model(REG_DISP_D0, 32'd500);
    write_model(REG_DISP_ZCUT, 32'd20);
    read_value_expect(REG_DISP_D0, 32'd500);
    read_value_expect(REG_DISP_ZCUT, 32'd20);

    // Counters and CLEAR across the handshake
    phase = "counters";
    for (int n = 0; n < 37; n++) begin
      @(negedge clk);
      event_sent = 1'b1;
      skip_pulse = (n % 3 == 0);
      @(negedge clk);
      event_sent = 1'b0;
      skip_pulse = 1'b0;
    end
    wait_clocks(4);
    read_core_expect(REG_TB_COUNT + 12, 37);
    read_core_expect(REG_TB_COUNT, 13);
    read_core_expect(REG_JET_OVERFLOW, 0);
    read_core_expect(REG_TAU_OVERFLOW, 0);
    running = 1'b1;
    resync_active = 1'b1;
    for (int l = 0; l < NumLinks; l++) link_state[l] = bpf_link_state_e'((l + 1) % 4);
    data = '0;
    for (int l = 0; l < NumLinks; l++) data[2*l+:2] = 2'((l + 1) % 4);
    read_core_expect(REG_LINK_STATE, data);
    read_core_expect(REG_CORE_STATUS, {28'd0, 1'b0, 1'b1, 1'b1, epoch});
    write_model(REG_CTRL, 32'h4);
    wait_clocks(20);
    check("one clear pulse", clear_pulses == 1);
    read_core_expect(REG_TB_COUNT + 12, 0);
    read_core_expect(REG_TB_COUNT, 0);
    write_model(REG_CTRL, 32'h2);
    wait_clocks(20);
    check("one resync pulse", resync_pulses == 2);

    // APB reset during a copy in progress: no bank write, no flip, ABORT_APB, and no request
    // from the reset
    phase = "apb reset during copy";
    write_model(REG_CTRL, 32'h2);
    wait_clocks(20);
    randomize_shadows(20);
    flip_now();
    commit();
    start_flips = flips;
    start_writes = bank_writes;
    start_pulses = resync_pulses + clear_pulses;
    previous = cfg[!epoch];
    wait_clocks(100);
    apb_reset(3);
    repeat (3) @(posedge pclk);
    read_all_local();
    wait_clocks(int'(FlipGuard));
    pulse_orbit_start();
    wait_clocks(2);
    check("no flip after an aborted copy", flips == start_flips);
    check("no bank write after an aborted copy", bank_writes == start_writes);
    check("inactive bank unchanged", cfg[!epoch] == previous);
    check("no control pulse from the APB reset", resync_pulses + clear_pulses == start_pulses);
    read_core_expect(REG_CORE_STATUS, {28'd0, 1'b1, 1'b1, 1'b1, epoch});

    // The next commit clears ABORT_APB
    randomize_shadows(10);
    expected = model_cfg();
    commit();
    wait_commit();
    read_core_expect(REG_CORE_STATUS, {28'd0, 1'b0, 1'b1, 1'b1, epoch});

    // A completed copy stands through an APB reset
    phase = "apb reset after copy";
    start_flips = flips;
    apb_reset(2);
    wait_clocks(10);
    pulse_orbit_start();
    wait_clocks(2);
    check("flip after an APB reset following the copy", flips == start_flips + 1);
    check("copied bank active", cfg[epoch] == expected);

    // An access held through the APB reset window completes after it
    phase = "apb reset window";
    @(negedge pclk);
    presetn_in = 1'b0;
    @(posedge pclk);
    #0.1;
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = REG_ID;
    @(posedge pclk);
    #0.1;
    penable = 1'b1;
    repeat (3) begin
      @(negedge pclk);
      check("PREADY low in reset", pready == 1'b0);
    end
    presetn_in = 1'b1;
    model_apb_reset();
    repeat (2) begin
      @(negedge pclk);
      check("PREADY low in the three clocks after reset", pready == 1'b0);
    end
    @(negedge pclk);
    check("held access completes in the first clock after reset",
          pready == 1'b1 && prdata == ID_VALUE && !pslverr);
    @(posedge pclk);
    #0.1;
    psel = 1'b0;
    penable = 1'b0;

    // Accesses that start in the first clock after the reset window
    for (int kind = 0; kind < 3; kind++) begin
      @(negedge pclk);
      presetn_in = 1'b0;
      repeat (2) @(negedge pclk);
      presetn_in = 1'b1;
      model_apb_reset();
      @(posedge pclk);
      @(posedge pclk);
      #0.1;
      psel = 1'b1;
      penable = 1'b0;
      pwrite = (kind == 1);
      paddr = (kind == 0) ? REG_VTX_SAT : (kind == 1) ? REG_PU_ZCUT : REG_TB_COUNT + 12;
      pwdata = 32'h155;
      check("out of reset at the setup clock", prst_n == 1'b1);
      @(posedge pclk);
      #0.1;
      penable = 1'b1;
      waits   = 0;
      forever begin
        @(negedge pclk);
        data  = prdata;
        error = pslverr;
        if (pready) break;
        waits++;
      end
      @(posedge pclk);
      #0.1;
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
      if (kind == 0) check("first read after reset", data == 32'd400 && !error && waits == 0);
      if (kind == 1) begin
        check("first write after reset", !error && waits == 0);
        m_reg['h028/4] = 32'h155;
        read_local_expect(REG_PU_ZCUT);
      end
      if (kind == 2) check("first core read after reset", !error && data == 32'd0);
    end
    read_all_local();

    // Core reset alone during a commit
    phase = "core reset during commit";
    write_model(REG_CTRL, 32'h6);
    wait_clocks(20);
    randomize_shadows(20);
    flip_now();
    commit();
    wait_clocks(60);
    start_pulses = resync_pulses + clear_pulses;
    core_reset(12);
    m_pending = 1'b0;
    m_abort_core = 1'b1;
    m_config_lost = 1'b1;
    repeat (8) @(posedge pclk);
    read_all_local();
    check("banks reset by the core reset", cfg[0] == CFG_RESET && cfg[1] == CFG_RESET);
    check("epoch 0 after the core reset", epoch == 1'b0);
    wait_core_up();
    check("no control pulse from the core reset", resync_pulses + clear_pulses == start_pulses);
    write_model(REG_STATUS, 32'h2);
    m_abort_core = 1'b0;
    read_local_expect(REG_STATUS);
    randomize_shadows(10);
    expected = model_cfg();
    commit();
    wait_commit();
    read_local_expect(REG_STATUS);
    check("commit after the core reset", cfg[1] == expected);

    // Core reset alone while a core read waits, and accesses during the core reset
    phase = "core reset during read";
    fork
      begin
        apb_read(REG_TB_COUNT + 12, data, error, waits);
        check("waiting read ends with PSLVERR", error && data == '0);
      end
      begin
        @(posedge penable);
        #0.3;
        rst_n_in = 1'b0;
      end
    join
    m_config_lost = 1'b1;
    repeat (4) @(posedge pclk);
    apb_read(REG_CORE_STATUS, data, error, waits);
    check("core read during core reset", error && data == '0);
    write_expect(REG_CTRL, 32'h0, 1'b0);
    write_expect(REG_CTRL, 32'h2, 1'b1);
    write_expect(REG_CTRL, 32'h4, 1'b1);
    write_expect(REG_CTRL, 32'h5, 1'b1);
    write_expect(REG_CTRL, 32'h1, 1'b0);
    m_abort_core = 1'b1;
    read_local_expect(REG_STATUS);
    write_model(12'h020, 32'd77);
    read_local_expect(12'h020);
    @(negedge clk);
    rst_n_in = 1'b1;
    wait_core_up();
    read_all_local();
    wait_clocks(20);
    check("control pulses during the core reset have no effect",
          resync_pulses + clear_pulses == start_pulses);
    randomize_shadows(10);
    commit();
    wait_commit();
    read_local_expect(REG_STATUS);

    // A core reset much shorter than a pclk cycle is still seen
    phase = "short core reset";
    for (int n = 0; n < 4; n++) begin
      randomize_shadows(4);
      commit();
      wait_commit();
      read_local_expect(REG_STATUS);
      #($urandom_range(1000) / 100.0);
      rst_n_in = 1'b0;
      #0.4;
      rst_n_in = 1'b1;
      m_config_lost = 1'b1;
      repeat (12) @(posedge pclk);
      read_local_expect(REG_STATUS);
      wait_core_up();
    end

    // Each commit written as soon as the last one's request drops, with an orbit start in
    // between. With pclk faster than the core clock the acknowledge is then still high, and the
    // second copy only lands if the request waits for it to fall.
    phase = "commit after commit";
    start_waits = ack_waits;
    for (int n = 0; n < 4; n++) begin
      randomize_shadows(10);
      write_model(REG_PU_ZCUT, ~m_reg[REG_PU_ZCUT/4]);
      expected = model_cfg();
      start_flips = flips;
      start_writes = bank_writes;
      commit();
      @(negedge dut.u_apb_regs.commit_req_q);
      fork
        write_expect(REG_CTRL, 32'h1, 1'b0);
        pulse_orbit_start();
      join
      m_pending = 1'b1;
      wait_commit();
      wait_clocks(4);
      check("flip between the two commits", flips == start_flips + 1);
      check("both banks hold the commit", cfg[0] == expected && cfg[1] == expected);
      check("one copy into each bank", bank_writes == start_writes + 2);
      read_local_expect(REG_STATUS);
    end
    $display("commit requests waited %0d pclk cycles for the last acknowledge to fall",
             ack_waits - start_waits);
    if (pclk_period < ClkPeriod) begin
      check("a commit request waited for the acknowledge", ack_waits > start_waits);
    end

    // RESYNC and CLEAR written while a commit waits out the guard after a flip. The commit stays
    // requested and completes, and each request acts once.
    phase = "requests during a commit";
    flip_now();
    randomize_shadows(10);
    expected = model_cfg();
    start_flips = flips;
    start_writes = bank_writes;
    start_resyncs = resync_pulses;
    start_clears = clear_pulses;
    commit();
    write_model(REG_CTRL, 32'h2);
    write_model(REG_CTRL, 32'h4);
    wait_clocks(20);
    check("requests written inside the guard", clocks - last_flip < FlipGuard);
    check("one resync pulse during the commit", resync_pulses == start_resyncs + 1);
    check("one clear pulse during the commit", clear_pulses == start_clears + 1);
    read_local_expect(REG_STATUS);
    wait_commit();
    wait_clocks(4);
    check("commit copied after the requests", bank_writes == start_writes + 1);
    check("inactive bank holds the commit", cfg[!epoch] == expected);
    check("commit not aborted by the requests", !abort_apb);
    pulse_orbit_start();
    wait_clocks(2);
    check("flip after the requests", flips == start_flips + 1 && cfg[epoch] == expected);

    // Both resets together leave STATUS clear
    phase = "joint reset";
    @(negedge clk);
    rst_n_in   = 1'b0;
    presetn_in = 1'b0;
    #40;
    presetn_in = 1'b1;
    #7;
    rst_n_in = 1'b1;
    model_apb_reset();
    repeat (30) @(posedge pclk);
    read_all_local();
    wait_core_up();
    read_local_expect(REG_STATUS);

    $display("%0d checks, %0d read bridge clocks, %0d errors, %0d flips, %0d bank writes", checks,
             bridge_checks, errors, flips, bank_writes);
    $display("longest CTRL request write: %0d wait states, limit %0d", max_ctrl_waits,
             ctrl_wait_limit());
    if (errors == 0 && checks > 2000 && bridge_checks > 0) $display("PASS bpf_regs");
    else $display("FAIL bpf_regs");
    $finish;
  end

endmodule
