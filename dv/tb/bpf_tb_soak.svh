// APB reset window, and commits in clock steps after a core reset

int soak_cases = 0;
int soak_held = 0;

// One transfer driven edge by edge across an APB reset. Edges are numbered from the one at which
// presetn_i is released (edge 0). The reset is asserted at edge -hold, and the setup phase is
// sampled at edge `setup`, at least two edges later. PREADY must be low on every edge after the
// assertion up to edge 3. An APB-domain access completes at edge 4, or without wait states when
// it is set up later.
task automatic soak_window_case(input int hold, input int setup, input bit write,
                                input int unsigned addr, input int unsigned data);
  string what;
  bit core_side;
  int done_at;
  int unsigned first_value;
  int first_error;
  bit finished;
  int completed_at;
  what = write ? "write" : "read";
  what = $sformatf("%s %03h set up at edge %0d of a %0d-cycle APB reset", what, addr, setup, hold);
  core_side = addr >= 'h400;
  done_at = setup + 1 > 4 ? setup + 1 : 4;
  first_value = 0;
  first_error = 0;
  finished = 0;
  completed_at = 0;
  if (setup < 2 - hold) begin
    fail($sformatf("%s: the setup edge must follow the reset edge", what));
    return;
  end

  @(posedge pclk);
  presetn <= 1'b0;

  for (int k = -hold + 1; k <= done_at + 200 && !(finished && k > 4); k++) begin
    @(posedge pclk);
    if (k == -hold + 1) bpf_model_apb_reset();

    // Edge k as the block sees it
    if (k <= 3 && pready) fail($sformatf("%s: PREADY high at edge %0d", what, k));
    if (psel && penable && (pready || (!core_side && k >= done_at))) begin
      if (!pready) fail($sformatf("%s: PREADY low at edge %0d", what, k));
      else if (core_side ? k < done_at : k != done_at) begin
        fail($sformatf("%s: completes at edge %0d, expected %0d", what, k, done_at));
      end
      soak_window_check(what, write, addr, data, first_value, first_error);
      psel <= 1'b0;
      penable <= 1'b0;
      pwrite <= 1'b0;
      finished = 1;
      completed_at = k;
    end else if (psel && !penable) begin
      penable <= 1'b1;
      if (core_side) first_value = bpf_model_apb_read(addr, first_error);
    end

    // Drive for edge k + 1
    if (k == 0) presetn <= 1'b1;
    if (k == setup - 1) begin
      psel <= 1'b1;
      penable <= 1'b0;
      pwrite <= write;
      paddr <= 12'(addr);
      pwdata <= data;
    end
  end

  if (!finished) begin
    fail($sformatf("%s: no completion by edge %0d", what, done_at + 200));
    psel <= 1'b0;
    penable <= 1'b0;
  end
  if (finished) $display("%s: completed at edge %0d", what, completed_at);
  if (setup < 4) soak_held++;
  soak_cases++;
  repeat (4) @(posedge pclk);
endtask

// Completion of a window transfer against the model. A core-side read may return the value of
// the model at its setup or at its completion, and a counter any value between the two.
function automatic void soak_window_check(string what, bit write, int unsigned addr,
                                          int unsigned data, int unsigned first_value,
                                          int first_error);
  int unsigned value;
  int expected_error;
  if (write) begin
    expected_error = bpf_model_apb_write(addr, data);
    if (int'(pslverr) != expected_error) begin
      fail($sformatf("%s: PSLVERR %0d, expected %0d", what, pslverr, expected_error));
    end
    return;
  end
  value = bpf_model_apb_read(addr, expected_error);
  if (addr >= 'h400 && prdata == first_value && int'(pslverr) == first_error) return;

  // A counter can step more than once while a slow pclk waits for the core
  if (counter_addr(
          addr
      ) && !pslverr && first_error == 0 && expected_error == 0 && counter_between(
          prdata, first_value, value
      )) begin
    return;
  end

  if (prdata != value || int'(pslverr) != expected_error) begin
    fail($sformatf(
         "%s: data %08h PSLVERR %0d, expected %08h PSLVERR %0d",
         what,
         prdata,
         pslverr,
         value,
         expected_error
         ));
  end
endfunction

// Each setup edge from inside the reset to two past the window, for reads and writes of the
// shadow set, the APB-domain status and a core-side register, with traffic running
task automatic test_apb_reset_window();
  tb_config cfg;
  cfg = new();
  cfg.qual_count = 2;
  cfg.neutral_pt_min = 12;
  standard_start(cfg, 1);
  min_events = 35;
  wait_clock(first_bc0 + 1500);

  for (int setup = -1; setup <= 5; setup++) begin
    int unsigned value;
    value = 'h0300 + 'h10 * (setup + 2);

    // Reads of a shadow register written just before, so the reset value shows
    apb_write(REG_LINK_QUAL, value);
    soak_window_case(3, setup, 0, REG_LINK_QUAL, 0);

    // Writes that must land, read back once the domain is out of reset
    soak_window_case(3, setup, 1, REG_NEUTRAL_PT_MIN, value);
    apb_check(REG_NEUTRAL_PT_MIN);
  end

  // Longer and shorter resets, the status register and a core-side read
  soak_window_case(1, 1, 0, REG_STATUS, 0);
  soak_window_case(6, -4, 0, REG_LINK_QUAL, 0);
  soak_window_case(6, 3, 1, REG_LINK_QUAL, 'h0605);
  apb_check(REG_LINK_QUAL);
  soak_window_case(2, 1, 0, REG_CORE_STATUS, 0);
  soak_window_case(3, 4, 0, REG_EVENTS, 0);
  soak_window_case(2, 0, 0, REG_ID, 0);

  $display("APB reset window: %0d transfers, %0d of them set up inside the window", soak_cases,
           soak_held);
  apb_check(REG_STATUS);
  apb_check(REG_CORE_STATUS);
  finish_checks_at(slot_end(45));
  expect_no_link_errors(4, 45, "APB reset window");
endtask

// CTRL.COMMIT alone and with RESYNC at every core clock from the release of rst_ni to about
// 45 ns after it. Each case starts on the pclk_i edge of an APB transfer, which would tie the
// release to one phase of pclk_i, so the start is moved in five steps to walk the release over a
// whole pclk_i period. A step is one core clock up to a pclk_i period of five core clocks, and a
// quarter period above that.
task automatic test_commit_window_sweep();
  tb_config cfg;
  int shift_step;
  cfg = new();
  shift_step = spec_pclk_clocks(1) > 5 ? (spec_pclk_clocks(1) + 3) / 4 : 1;
  standard_start(cfg, 1);
  min_events = 150;
  max_cycles = 400000;
  wait_clock(first_bc0 + 8 * SLOT_CLOCKS + DESKEW + LATENCY + OUT_WORDS);
  for (int shift = 0; shift < 5; shift++) begin
    for (int delay = 0; delay < 12; delay++) begin
      wait_clocks(shift * shift_step);
      spec_commit_case(cfg, delay, delay % 2 ? CTRL_COMMIT | CTRL_RESYNC : CTRL_COMMIT);
    end
  end
  $display("window writes: %0d, %0d of them taken as in reset", spec_window_writes,
           spec_window_refused);
  if (spec_window_writes < 40) begin
    fail($sformatf("only %0d writes inside the window", spec_window_writes));
  end
  wait_clocks(10 * SLOT_CLOCKS);
endtask

function automatic bit soak_test_known(string name);
  return name inside {"tb_apb_reset_window", "tb_commit_window_sweep"};
endfunction

task automatic run_soak_test(input string name);
  case (name)
    "tb_apb_reset_window": test_apb_reset_window();
    "tb_commit_window_sweep": test_commit_window_sweep();
    default: fail($sformatf("unknown test %s", name));
  endcase
  finish_test(cycle);
endtask
