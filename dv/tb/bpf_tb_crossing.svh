// APB resets around CTRL requests and core reads, and CTRL writes back to back

// Last rising edges of both clocks, for resets and transfers placed at a phase
realtime cross_last_pclk = 0;
realtime cross_last_clk = 0;
always @(posedge pclk) cross_last_pclk = $realtime;
always @(posedge clk) cross_last_clk = $realtime;

// First rising pclk_i edge after time t, while the period stays as it is
function automatic realtime cross_next_pclk(realtime t);
  realtime next_rise;
  next_rise = cross_last_pclk;
  while (next_rise <= t) next_rise += 2 * pclk_half;
  return next_rise;
endfunction

// New pclk_i period, taken at a half cycle while the bus is idle
task automatic cross_set_pclk(input int half_ps);
  @(posedge pclk);
  pclk_half = half_ps * 1ps;
  repeat (4) @(posedge pclk);
  $display("pclk_i: period %0d ps from clock %0d", 2 * half_ps, cycle);
endtask

// Link states with every link of the build ACTIVE
function automatic int unsigned cross_all_active();
  return 32'((64'd1 << (2 * NL)) - 1);
endfunction

// presetn_i low for `width` from now. The model takes the reset when it asserts. An access
// started at the release is set up on the first pclk_i edge after it.
task automatic cross_reset(input realtime width);
  presetn = 1'b0;
  bpf_model_apb_reset();
  shadow_now = new();
  #(width);
  presetn = 1'b1;
endtask

// Checked CTRL write from the next pclk_i edge, returning the clock of its completion
task automatic cross_ctrl_write(input int unsigned data, output longint done);
  bit error;
  @(posedge pclk);
  apb_checked_write(REG_CTRL, data, error);
  done = cycle;
  if (error) fail($sformatf("CTRL write %0h completes with PSLVERR", data));
endtask

// Two checked CTRL writes of `data`, the second set up on the edge after the first completes
task automatic cross_double_write(input int unsigned data, output longint setup,
                                  output longint done);
  bit error[2];
  @(posedge pclk);
  setup = cycle;
  apb_checked_write(REG_CTRL, data, error[0]);
  apb_checked_write(REG_CTRL, data, error[1]);
  done = cycle;
  if (error[0] || error[1]) begin
    fail($sformatf("CTRL writes %0h back to back: PSLVERR %0d and %0d", data, error[0], error[1]));
  end
endtask

// The test's own case must have been reached, as the cover monitor saw it on the bus
function automatic void cross_expect_point(apb_point_e point, string name);
  if (apb_point_hits[point] == 0) fail($sformatf("cover point %s not reached", name));
endfunction

// Orbits of the source

// First clock at or after t a whole number of slots after the last orbit start of the source, so
// that a new orbit there keeps the slot phase
function automatic longint cross_boundary(longint t);
  longint origin;
  origin = orbit_plan[$].start;
  return origin + ((t - origin + SLOT_CLOCKS - 1) / SLOT_CLOCKS) * SLOT_CLOCKS;
endfunction

// The source starts a new orbit with its bc0 pulse at clock `at`
function automatic void cross_new_orbit(longint at);
  orbit_t entry;
  entry.start = at;
  entry.send_bc0 = 1;
  entry.restart = 0;
  entry.number = 0;
  orbit_plan.push_back(entry);
  renumber_orbits();
endfunction

// RESYNC performed by a bc0 pulse on the first slot boundary at least 60 clocks after the write.
// That clock is an orbit start.
task automatic cross_orbit_start(output longint start);
  longint done;
  cross_ctrl_write(CTRL_RESYNC, done);
  start = cross_boundary(done + 60);
  cross_new_orbit(start);
endtask

// Register checks

task automatic cross_expect_core_status(input int epoch, input bit abort, input string what);
  int unsigned value;
  bit error;
  apb_read(REG_CORE_STATUS, value, error);
  if (error || int'(value[0]) != epoch || value[3] != abort) begin
    fail($sformatf(
         "%s: CORE_STATUS %08h (PSLVERR %0d), expected EPOCH %0d and ABORT_APB %0d",
         what,
         value,
         error,
         epoch,
         abort
         ));
  end
endtask

// No link ACTIVE, as after a resynchronization
task automatic cross_expect_hunting(input string what);
  int unsigned value;
  bit error;
  apb_read(REG_LINK_STATE, value, error);
  for (int link = 0; link < NL; link++) begin
    if (error || value[2*link+:2] == 2'd3) begin
      fail($sformatf("%s: LINK_STATE %08h (PSLVERR %0d), link %0d ACTIVE", what, value, error, link
           ));
      return;
    end
  end
endtask

// EVENTS against the events sent since a CLEAR set up at clock `setup` and completed at `done`.
// Every event sent whole after `done` counts, and none that ended before `setup`.
task automatic cross_expect_events(input longint setup, input longint done, input string what);
  int unsigned value;
  bit error;
  longint read_start;
  int low;
  int high;
  read_start = cycle;
  apb_read(REG_EVENTS, value, error);
  low  = events_between(done, read_start, 1);
  high = events_between(setup, cycle, 0);
  if (error || value < low || value > high) begin
    fail($sformatf(
         "%s: EVENTS reads %0d (PSLVERR %0d), %0d to %0d events sent since the CLEAR",
         what,
         value,
         error,
         low,
         high
         ));
  end
endtask

// Case: a commit cut by an APB reset

// A commit written 20 clocks after a flip waits out the 640-clock guard. The APB reset comes
// `delay` after the edge that completes the write, so only the core holds the commit then. It is
// aborted with ABORT_APB, and neither the end of the guard nor the next orbit start flips.
task automatic cross_commit_cut(input longint flip, input realtime delay);
  string what;
  int unsigned value;
  bit error;
  int unsigned core_status;
  int model_error;
  int epoch;
  longint done;
  longint start;
  what = $sformatf("commit cut %0.2f ns after it completes", delay / 1ns);
  wait_clock(flip + 20);
  core_status = bpf_model_apb_read(REG_CORE_STATUS, model_error);
  epoch = int'(core_status[0]);
  cross_ctrl_write(CTRL_COMMIT, done);
  if (cycle >= flip + 600) fail($sformatf("%s: written after the guard", what));
  #(delay);
  cross_reset(3 * 2 * pclk_half);
  apb_checked_read(REG_STATUS, value, error);
  if (error || value != 0) fail($sformatf("%s: STATUS %08h after the reset", what, value));
  cross_expect_core_status(epoch, 1, what);

  wait_clock(flip + 640 + 200);
  read_expect(REG_STATUS, 0, {what, ", STATUS after the guard"});
  cross_expect_core_status(epoch, 1, {what, ", after the guard"});
  cross_orbit_start(start);
  wait_clock(start + 200);
  cross_expect_core_status(epoch, 1, {what, ", after the next orbit start"});
endtask

task automatic test_apb_reset_commit();
  tb_config cfg;
  real fractions[2] = '{0.03, 0.53};
  longint flip;
  int unsigned core_status;
  int model_error;
  int epoch;
  cfg = new();
  bpf_gen_set("pileup_x10", 30);
  standard_start(cfg, 1);
  min_events = 25;

  // The first bc0 flips to the commit of the start
  flip = first_bc0;
  foreach (fractions[round]) begin
    if (round > 0) begin
      // A completed commit flips at the next orbit start, and the next cut one follows it
      core_status = bpf_model_apb_read(REG_CORE_STATUS, model_error);
      epoch = int'(core_status[0]);
      obj_follow_shadow(cfg);
      commit_config();
      obj_follow_commit();
      disp_follow_commit();
      cross_orbit_start(flip);
      wait_clock(flip + 1);
      core_status = bpf_model_apb_read(REG_CORE_STATUS, model_error);
      if (int'(core_status[0]) == epoch) fail("the model did not flip to the completed commit");
    end
    cross_commit_cut(flip, fractions[round] * 2 * pclk_half);
  end
  finish_checks_at(cycle + 8 * SLOT_CLOCKS);
  cross_expect_point(CP_APB_RESET_AFTER_REQUEST, "cp_apb_reset_after_request");
  cross_expect_point(CP_ABORT_APB, "cp_abort_apb");
  if (sb.epoch_changes != 1) begin
    fail($sformatf("epoch changed %0d times in the events, expected once", sb.epoch_changes));
  end
endtask

// Case: RESYNC and CLEAR followed by an APB reset

// CLEAR, then an APB reset `delay` after the completing edge. Every counter must read as cleared.
task automatic cross_clear_cut(input realtime delay, input bit every_counter);
  string what;
  int unsigned value;
  bit error;
  longint setup;
  longint done;
  what = $sformatf("CLEAR cut %0.2f ns after it completes", delay / 1ns);
  wait_slot_phase(14);
  setup = cycle;
  cross_ctrl_write(CTRL_CLEAR, done);
  #(delay);
  cross_reset(3 * 2 * pclk_half);
  apb_checked_read(REG_RESYNCS, value, error);
  if (error || value != 0) fail($sformatf("%s: RESYNCS %0d (PSLVERR %0d)", what, value, error));

  wait_clock(done + 2 * SLOT_CLOCKS);
  read_expect(REG_RESYNCS, 0, what);
  read_expect(REG_BC0_ERRORS, 0, what);
  read_expect(REG_SKIPPED, 0, what);
  if (every_counter) begin
    for (int l = 0; l < NL; l++) begin
      for (int c = 0; c < 4; c++) read_expect(REG_LINK_COUNT + 16 * l + 4 * c, 0, what);
    end
    for (int r = 0; r < NR; r++) begin
      for (int c = 0; c < 8; c++) read_expect(REG_REGION_COUNT + 32 * r + 4 * c, 0, what);
    end
    for (int unsigned addr = 'h720; addr <= 'h734; addr += 4) read_expect(addr, 0, what);
    read_expect(REG_JET_OVERFLOW, 0, what);
    read_expect(REG_TAU_OVERFLOW, 0, what);
  end
  cross_expect_events(setup, done, what);
endtask

// RESYNC, then an APB reset `delay` after the completing edge and a bc0 pulse on a slot boundary
// off the orbit phase about 60 clocks later. The pulse must perform the resynchronization.
task automatic cross_resync_cut(input tb_config cfg, input realtime delay);
  string what;
  int unsigned value;
  int unsigned resyncs;
  int unsigned bc0_errors;
  bit error;
  longint done;
  longint start;
  what = $sformatf("RESYNC cut %0.2f ns after it completes", delay / 1ns);
  read_expect(REG_LINK_STATE, cross_all_active(), {what, ", links before"});
  apb_read(REG_RESYNCS, resyncs, error);
  apb_read(REG_BC0_ERRORS, bc0_errors, error);
  wait_slot_phase(20);
  cross_ctrl_write(CTRL_RESYNC, done);
  start = cross_boundary(done + 60);
  cross_new_orbit(start);
  #(delay);
  cross_reset(3 * 2 * pclk_half);
  apb_checked_read(REG_BC0_ERRORS, value, error);

  wait_clock(start + 12);
  cross_expect_hunting({what, ", after the bc0 pulse"});
  read_expect(REG_RESYNCS, resyncs + 1, what);
  read_expect(REG_BC0_ERRORS, bc0_errors, what);
  wait_clock(start + (cfg.qual_count + 3) * SLOT_CLOCKS);
  read_expect(REG_LINK_STATE, cross_all_active(), {what, ", links requalified"});
endtask

task automatic test_apb_reset_request();
  tb_config cfg;
  real fractions[2] = '{0.01, 0.78};
  cfg = new();
  default_mode = GEN_EMPTY;
  for (int i = 0; i < 8; i++) mode_plan[i] = GEN_PHYSICS;
  standard_start(cfg, 1);
  min_events = 30;
  wait_clock(planned_start(10));
  foreach (fractions[round]) begin
    cross_clear_cut(fractions[round] * 2 * pclk_half, round == 0);
    cross_resync_cut(cfg, fractions[round] * 2 * pclk_half);
  end
  finish_checks_at(cycle + 8 * SLOT_CLOCKS);
  cross_expect_point(CP_APB_RESET_AFTER_REQUEST, "cp_apb_reset_after_request");
endtask

// Case: APB resets shorter than a core clock

// presetn_i low for `width` from 20 ps after a core clock edge, at an edge where the next pclk_i
// edge follows the release by 0.1 ns times `step` to 0.1 ns more
task automatic cross_short_reset(input realtime width, input int step);
  for (int tries = 0; tries < 5000; tries++) begin
    realtime rise_at;
    realtime gap;
    @(posedge clk);
    rise_at = $realtime + 20ps + width;
    gap = cross_next_pclk(rise_at) - rise_at;
    if (gap > step * 100ps && gap <= (step + 1) * 100ps) begin
      #(20ps);
      cross_reset(width);
      $display("APB reset of %0d ps at clock %0d, %0d ps before the next pclk_i edge",
               int'(width / 1ps), cycle, int'(gap / 1ps));
      return;
    end
  end
  fail($sformatf(
       "no core clock edge with a pclk_i edge %0d to %0d ps after the release",
       step * 100,
       step * 100 + 100
       ));
endtask

// One CLEAR, then a short APB reset five slots later. EVENTS counts on from the CLEAR.
task automatic cross_short_after_clear(input realtime width, input int step);
  string what;
  int unsigned value;
  bit error;
  longint setup;
  longint done;
  what = $sformatf("APB reset of %0d ps after a CLEAR", int'(width / 1ps));
  wait_slot_phase(14);
  setup = cycle;
  cross_ctrl_write(CTRL_CLEAR, done);
  wait_clock(done + 5 * SLOT_CLOCKS);
  cross_short_reset(width, step);
  apb_checked_read(REG_EVENTS, value, error);
  wait_clocks(3 * SLOT_CLOCKS);
  cross_expect_events(setup, done, what);
endtask

// One RESYNC, performed on a slot boundary, then a short APB reset five slots after the write and
// a bc0 pulse off the orbit phase four slots later. The pulse is a bc0 error and performs nothing.
task automatic cross_short_after_resync(input realtime width, input int step);
  string what;
  int unsigned value;
  int unsigned resyncs;
  int unsigned bc0_errors;
  bit error;
  longint done;
  longint start;
  longint probe;
  what = $sformatf("APB reset of %0d ps after a RESYNC", int'(width / 1ps));
  apb_read(REG_RESYNCS, resyncs, error);
  apb_read(REG_BC0_ERRORS, bc0_errors, error);
  wait_slot_phase(20);
  cross_ctrl_write(CTRL_RESYNC, done);
  start = cross_boundary(done + 60);
  cross_new_orbit(start);
  wait_clock(done + 5 * SLOT_CLOCKS);
  cross_short_reset(width, step);
  apb_checked_read(REG_RESYNCS, value, error);

  probe = cross_boundary(cycle + 4 * SLOT_CLOCKS) + 33;
  bc0_extra[probe] = 1;
  wait_clock(probe + 20);
  read_expect(REG_RESYNCS, resyncs + 1, what);
  read_expect(REG_BC0_ERRORS, bc0_errors + 1, what);
  read_expect(REG_LINK_STATE, cross_all_active(), {what, ", links after the bc0 pulse"});
endtask

task automatic test_apb_reset_short();
  tb_config cfg;
  realtime  widths[2] = '{150ps, 300ps};
  cfg = new();
  default_mode = GEN_EMPTY;
  for (int i = 0; i < 8; i++) mode_plan[i] = GEN_PHYSICS;
  standard_start(cfg, 1);
  min_events = 60;
  wait_clock(planned_start(10));
  foreach (widths[w]) for (int step = 0; step < 5; step++) cross_short_after_clear(widths[w], step);
  foreach (widths[w])
    for (int step = 0; step < 2; step++) cross_short_after_resync(widths[w], step);
  finish_checks_at(cycle + 4 * SLOT_CLOCKS);
  cross_expect_point(CP_APB_RESET_SHORT, "cp_apb_reset_short");
endtask

// Case: two CTRL writes of one request bit back to back

// Both CLEAR writes act, so every counter reads what followed the second
task automatic cross_double_clear(input string what);
  longint setup;
  longint done;
  wait_slot_phase(14);
  cross_double_write(CTRL_CLEAR, setup, done);
  wait_clock(done + 2 * SLOT_CLOCKS);
  read_expect(REG_RESYNCS, 0, what);
  read_expect(REG_BC0_ERRORS, 0, what);
  cross_expect_events(setup, done, what);
endtask

// Two RESYNC writes before one bc0 give one resynchronization, on a slot boundary off the orbit
// phase
task automatic cross_double_resync(input tb_config cfg, input string what);
  int unsigned resyncs;
  int unsigned bc0_errors;
  bit error;
  longint setup;
  longint done;
  longint start;
  apb_read(REG_RESYNCS, resyncs, error);
  apb_read(REG_BC0_ERRORS, bc0_errors, error);
  wait_slot_phase(20);
  cross_double_write(CTRL_RESYNC, setup, done);
  start = cross_boundary(done + 60);
  cross_new_orbit(start);
  wait_clock(start + 12);
  cross_expect_hunting({what, ", after the bc0 pulse"});
  read_expect(REG_RESYNCS, resyncs + 1, what);
  read_expect(REG_BC0_ERRORS, bc0_errors, what);
  wait_clock(start + (cfg.qual_count + 3) * SLOT_CLOCKS);
  read_expect(REG_LINK_STATE, cross_all_active(), {what, ", links requalified"});
endtask

// At the run's pclk_i period, then at 1.6, 1.37 and 1.0 ns
task automatic test_ctrl_back_to_back();
  tb_config cfg;
  int halves[4] = '{0, 800, 685, 500};
  cfg = new();
  default_mode = GEN_EMPTY;
  for (int i = 0; i < 8; i++) mode_plan[i] = GEN_PHYSICS;
  standard_start(cfg, 1);
  min_events = 40;
  wait_clock(planned_start(10));
  foreach (halves[i]) begin
    string what;
    if (i > 0 && halves[i] * 1ps == pclk_half) continue;
    if (halves[i] != 0) cross_set_pclk(halves[i]);
    what = $sformatf("pclk_i period %0d ps", int'(2 * pclk_half / 1ps));
    cross_double_clear({"CLEAR twice, ", what});
    cross_double_resync(cfg, {"RESYNC twice, ", what});
  end
  finish_checks_at(cycle + 4 * SLOT_CLOCKS);
  cross_expect_point(CP_CTRL_BACK_TO_BACK, "cp_ctrl_back_to_back");
endtask

// Case: a core read cut by an APB reset

// A read of LINK_STATE, held by the master, with presetn_i low for `width` from `start` after its
// setup edge, which lies in quarter `quarter` of a core clock period after a core clock edge.
// A pclk_i period equal to the core clock period keeps one phase, so the search gives up after
// 40 edges. PREADY stays low on the three edges after the release, and the read then completes
// with OKAY and the state of the links.
task automatic cross_cut_read(input realtime start, input realtime width, input int quarter);
  string what;
  int unsigned first_value;
  int unsigned last_value;
  int first_error;
  int last_error;
  realtime setup;
  int after_release;
  bit finished;
  what = $sformatf(
      "LINK_STATE read cut by %0.1f ns of APB reset from %0.1f ns after setup, quarter %0d",
      width / 1ns,
      start / 1ns,
      quarter
  );
  for (int edges = 0; edges < 40; edges++) begin
    realtime phase;
    @(posedge pclk);
    phase = $realtime + 2 * pclk_half - cross_last_clk;
    while (phase >= 2 * CLK_HALF) phase -= 2 * CLK_HALF;
    if (phase >= quarter * CLK_HALF / 2 && phase < (quarter + 1) * CLK_HALF / 2) break;
  end
  first_value = bpf_model_apb_read(REG_LINK_STATE, first_error);
  psel <= 1'b1;
  penable <= 1'b0;
  pwrite <= 1'b0;
  paddr <= 12'(REG_LINK_STATE);
  @(posedge pclk);
  setup = $realtime;
  penable <= 1'b1;
  fork
    begin
      #(start);
      cross_reset(width);
    end
  join_none

  after_release = 0;
  finished = 0;
  for (int edges = 0; edges < 2000 && !finished; edges++) begin
    @(posedge pclk);
    if (presetn && presetn_rise_time > setup) after_release++;
    if (!pready) continue;
    finished = 1;
    if (presetn_rise_time < setup) fail($sformatf("%s: completes before the reset", what));
    else if (after_release <= 3) begin
      fail($sformatf("%s: PREADY high on edge %0d after the release", what, after_release));
    end
  end
  last_value = bpf_model_apb_read(REG_LINK_STATE, last_error);
  if (!finished) fail($sformatf("%s: no completion", what));
  else if (pslverr || prdata != cross_all_active() || (prdata != first_value &&
                                                       prdata != last_value)) begin
    fail($sformatf(
         "%s: PSLVERR %0d data %08h, expected %08h", what, pslverr, prdata, cross_all_active()));
  end
  psel <= 1'b0;
  penable <= 1'b0;
  read_expect(REG_LINK_STATE, cross_all_active(), {what, ", next read"});
endtask

// At the run's pclk_i period, then at 1.37, 2.268 and 4 ns
task automatic test_core_read_apb_reset();
  tb_config cfg;
  int halves[4] = '{0, 685, 1134, 2000};
  realtime starts[2] = '{3.5ns, 6.5ns};
  realtime widths[3] = '{0.3ns, 0.7ns, 3ns};
  cfg = new();
  bpf_gen_set("pileup_x10", 30);
  standard_start(cfg, 1);
  min_events = 30;
  wait_clock(planned_start(10));
  read_expect(REG_LINK_STATE, cross_all_active(), "every link ACTIVE");
  foreach (halves[i]) begin
    if (i > 0 && halves[i] * 1ps == pclk_half) continue;
    if (halves[i] != 0) cross_set_pclk(halves[i]);
    foreach (starts[s]) begin
      foreach (widths[w]) for (int q = 0; q < 4; q++) cross_cut_read(starts[s], widths[w], q);
    end
  end
  finish_checks_at(cycle + 4 * SLOT_CLOCKS);
  cross_expect_point(CP_CORE_READ_OVER_APB_RESET, "cp_core_read_over_apb_reset");
endtask

// Case: a RESYNC write held through an APB reset after the core took it

// Distance from t to the nearest rising edge of either clock
function automatic realtime cross_edge_distance(realtime t);
  realtime distance;
  realtime phase;
  phase = t - cross_last_clk;
  while (phase >= 2 * CLK_HALF) phase -= 2 * CLK_HALF;
  distance = phase < 2 * CLK_HALF - phase ? phase : 2 * CLK_HALF - phase;
  phase = t - cross_last_pclk;
  while (phase >= 2 * pclk_half) phase -= 2 * pclk_half;
  if (phase < distance) distance = phase;
  if (2 * pclk_half - phase < distance) distance = 2 * pclk_half - phase;
  return distance;
endfunction

// Time nearest to `target` that lies at least 150 ps from every rising clock edge
function automatic realtime cross_quiet_time(realtime target);
  for (int step = 0; step < 100; step++) begin
    realtime t;
    t = target + (step % 2 ? -1 : 1) * ((step + 1) / 2) * 10ps;
    if (t > $realtime && cross_edge_distance(t) >= 150ps) return t;
  end
  return target;
endfunction

// First rising clk_i edge after time t
function automatic realtime cross_next_clk(realtime t);
  realtime next_rise;
  next_rise = cross_last_clk;
  while (next_rise <= t) next_rise += 2 * CLK_HALF;
  return next_rise;
endfunction

// Window for an APB reset after the core took the request of a write set up at `setup` and before
// the write completes. The request rises on the first or the second pclk_i edge of the access
// phase, depending on the revision of the APB side, and the core takes it on the third clk_i edge
// after that. The write completes two pclk_i cycles after the first pclk_i edge that follows the
// take.
function automatic void cross_held_window(input realtime setup, output realtime latest_take,
                                          output realtime earliest_done);
  latest_take   = setup;
  earliest_done = setup + 1000 * 2 * pclk_half;
  for (int rise = 1; rise <= 2; rise++) begin
    realtime take;
    realtime done;
    take = cross_next_clk(setup + rise * 2 * pclk_half) + 4 * CLK_HALF;
    done = cross_next_pclk(take) + 4 * pclk_half;
    if (take > latest_take) latest_take = take;
    if (done < earliest_done) earliest_done = done;
  end
endfunction

// Number of pclk_i edges from the current one to the setup edge, among the next 40, with the
// widest window
function automatic int cross_held_setup_edges();
  int best;
  realtime widest;
  best   = 1;
  widest = -1;
  for (int edges = 1; edges <= 40; edges++) begin
    realtime take;
    realtime done;
    cross_held_window($realtime + edges * 2 * pclk_half, take, done);
    if (done - take > widest) begin
      widest = done - take;
      best   = edges;
    end
  end
  return best;
endfunction

// The timebase follower of the cover monitor takes the request when the core does
function automatic void cross_follower_request();
  resync_requested = 1;
  pending_causes[CAUSE_CTRL] = 1;
endfunction

// RESYNC write held by the master through an APB reset that falls after the core took the
// request. A bc0 pulse off the orbit phase inside the reset performs it, and the write completes
// after the reset. The next regular bc0, one orbit later, must find no request.
task automatic cross_held_resync(input tb_config cfg);
  string what;
  int unsigned resyncs;
  int unsigned bc0_errors;
  bit error;
  int expected_error;
  realtime setup;
  realtime latest_take;
  realtime earliest_done;
  realtime reset_at;
  realtime done_time;
  bit done_error;
  int after_release;
  longint reset_clock;
  longint start;
  longint regular;
  bit saved_request;
  bit saved_cause;
  what = "RESYNC held through an APB reset";
  read_expect(REG_LINK_STATE, cross_all_active(), {what, ", links before"});
  read_expect(REG_RESYNCS, 1, {what, ", RESYNCS before"});
  apb_read(REG_RESYNCS, resyncs, error);
  apb_read(REG_BC0_ERRORS, bc0_errors, error);

  // Setup on edge 0, access from edge 1, completion watched edge by edge
  wait_slot_phase(20);
  @(posedge pclk);
  repeat (cross_held_setup_edges() - 1) @(posedge pclk);
  psel <= 1'b1;
  penable <= 1'b0;
  pwrite <= 1'b1;
  paddr <= 12'(REG_CTRL);
  pwdata <= CTRL_RESYNC;
  @(posedge pclk);
  setup = $realtime;
  penable <= 1'b1;
  done_time = -1;
  after_release = 0;
  fork
    begin
      forever begin
        @(posedge pclk);
        if (presetn && presetn_rise_time > setup) after_release++;
        if (pready) break;
      end
      done_time  = $realtime;
      done_error = pslverr;
      psel    <= 1'b0;
      penable <= 1'b0;
      pwrite  <= 1'b0;
    end
  join_none

  // The core has taken the request when the reset asserts, so the model and the follower take
  // the write there and not at its completion
  cross_held_window(setup, latest_take, earliest_done);
  reset_at = cross_quiet_time((latest_take + earliest_done) / 2);
  #(reset_at - $realtime);
  $display("RESYNC write set up at %0.3f ns, APB reset %0.3f ns after it, window %0.3f to %0.3f ns",
           setup / 1ns, (reset_at - setup) / 1ns, (latest_take - setup) / 1ns,
           (earliest_done - setup) / 1ns);
  if (done_time >= 0) begin
    fail($sformatf(
         "%s: completes %0.3f ns after setup, before the reset", what, (done_time - setup) / 1ns));
  end
  expected_error = bpf_model_apb_write(REG_CTRL, CTRL_RESYNC);
  cross_follower_request();
  presetn = 1'b0;
  bpf_model_apb_reset();
  shadow_now = new();
  reset_clock = cycle;

  // bc0 pulse off the orbit phase inside the reset, release 100 clocks after it
  start = cross_boundary(reset_clock + 60);
  cross_new_orbit(start);
  regular = start + ORBIT_CLOCKS;
  cross_new_orbit(regular);
  wait_clock(start + 100);
  #(cross_quiet_time($realtime + CLK_HALF) - $realtime);
  saved_request = resync_requested;
  saved_cause = pending_causes[CAUSE_CTRL];
  presetn = 1'b1;

  for (int edges = 0; edges < 2000 && done_time < 0; edges++) @(posedge pclk);
  if (done_time < 0) begin
    fail($sformatf("%s: no completion 2000 pclk_i cycles after the reset", what));
    $fatal(1, "APB hang");
  end
  if (done_error || int'(done_error) != expected_error) begin
    fail($sformatf("%s: PSLVERR %0d, expected %0d", what, done_error, expected_error));
  end
  if (after_release <= 3) begin
    fail($sformatf("%s: completes on edge %0d after the release", what, after_release));
  end

  // The completion itself raises nothing, so the follower drops what its bus monitor added
  #(pclk_half);
  resync_requested = saved_request;
  pending_causes[CAUSE_CTRL] = saved_cause;

  // Performed by the pulse inside the reset
  cross_expect_hunting({what, ", after the bc0 pulse"});
  read_expect(REG_RESYNCS, resyncs + 1, {what, ", after the bc0 pulse"});
  read_expect(REG_BC0_ERRORS, bc0_errors, {what, ", after the bc0 pulse"});
  wait_clock(start + (cfg.qual_count + 3) * SLOT_CLOCKS);
  read_expect(REG_LINK_STATE, cross_all_active(), {what, ", links requalified"});

  // Physics events around the regular bc0
  wait_clock(regular - 4 * SLOT_CLOCKS);
  for (int i = 0; i < 12; i++) mode_plan[src_count+i] = GEN_PHYSICS;
  read_expect(REG_RESYNCS, resyncs + 1, {what, ", before the regular bc0"});

  wait_clock(regular + 12);
  read_expect(REG_LINK_STATE, cross_all_active(), {what, ", links after the regular bc0"});
  read_expect(REG_RESYNCS, resyncs + 1, {what, ", after the regular bc0"});
  read_expect(REG_BC0_ERRORS, bc0_errors, {what, ", after the regular bc0"});
  wait_clock(regular + (cfg.qual_count + 3) * SLOT_CLOCKS);
  read_expect(REG_LINK_STATE, cross_all_active(), {what, ", links later"});
  wait_clock(regular + LATENCY + 12 * SLOT_CLOCKS);
  cross_expect_whole_events(regular, 8, {what, ", after the regular bc0"});
endtask

// The first `count` events with their verdicts after clock `from` left the block as the model
// has them, with every link delivered and no resync bit
function automatic void cross_expect_whole_events(longint from, int count, string what);
  int checked;
  checked = 0;
  foreach (sb.seen[i]) begin
    seen_event e;
    word_t error;
    e = sb.seen[i];
    if (!e.matched || e.deadline <= from) continue;
    if (checked == count) break;
    checked++;
    error = e.error_word();
    if (e.bad_words != 0 || error[ERR_MISSING+:NL] != 0 || error[ERR_RESYNC]) begin
      fail($sformatf(
           "%s: slot %0d, %0d words off the model, missing links %04h, resync %0d",
           what,
           e.slot,
           e.bad_words,
           error[ERR_MISSING+:16],
           error[ERR_RESYNC]
           ));
    end
  end
  if (checked < count) begin
    fail($sformatf(
         "%s: %0d events with their verdicts after clock %0d, expected %0d",
         what,
         checked,
         from,
         count
         ));
  end
endfunction

// QUAL_COUNT 8 keeps every link from qualifying again before the first read after the reset
task automatic test_apb_reset_held_resync();
  tb_config cfg;
  cfg = new();
  cfg.qual_count = 8;
  default_mode = GEN_EMPTY;
  for (int i = 0; i < 8; i++) mode_plan[i] = GEN_PHYSICS;
  standard_start(cfg, 1);
  min_events = 500;
  wait_clock(planned_start(16));
  cross_held_resync(cfg);
  finish_checks_at(cycle + 4 * SLOT_CLOCKS);
  cross_expect_point(CP_CTRL_HELD_OVER_APB_RESET, "cp_ctrl_held_over_apb_reset");
endtask

// Both builds, the large one under the name with tb_large_
task automatic cross_run_test(input string name, output bit known);
  string base;
  known = 1;
  base  = name;
  if (name.len() > 9 && name.substr(0, 8) == "tb_large_") begin
    base = {"tb_", name.substr(9, name.len() - 1)};
    if (!LARGE) fail($sformatf("%s needs the large build", name));
  end
  case (base)
    "tb_apb_reset_commit": test_apb_reset_commit();
    "tb_apb_reset_request": test_apb_reset_request();
    "tb_apb_reset_short": test_apb_reset_short();
    "tb_ctrl_back_to_back": test_ctrl_back_to_back();
    "tb_core_read_apb_reset": test_core_read_apb_reset();
    "tb_apb_reset_held_resync": test_apb_reset_held_resync();
    default: known = 0;
  endcase
endtask
