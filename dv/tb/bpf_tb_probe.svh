// Counter clear, offsets of a committed bank, and the end of a resynchronization

// Events sent within the clocks from..to, whole or, when `whole` is clear, in part
function automatic int events_between(longint from, longint to, bit whole);
  int count;
  count = 0;
  foreach (sb.seen[i]) begin
    longint first;
    longint last;
    first = sb.seen[i].word0;
    last  = first + OUT_WORDS - 1;
    if (whole ? first > from && last <= to : last > from && first <= to) count++;
  end
  return count;
endfunction

task automatic read_expect(input int unsigned addr, input int unsigned want, input string what);
  int unsigned value;
  bit error;
  apb_read(addr, value, error);
  if (error || value != want) begin
    fail($sformatf(
         "%s: register %03h reads %0d (PSLVERR %0d), expected %0d", what, addr, value, error, want
         ));
  end
endtask

task automatic test_counter_clear();
  tb_config cfg;
  int unsigned value;
  bit error;
  int unsigned region_sum;
  longint clear_start;
  longint clear_end;
  longint read_start;
  longint read_end;
  int low;
  int high;
  bit overflow_after[9];
  int clear_slot;
  int crc_slot;

  // Faults before the clear: crc on link 1, id on link 2, a lock loss on link 4, a full region
  cfg = new();
  bpf_gen_set("pileup_x10", 30);
  injection_plan[10*16+1] = INJ_CRC_PAYLOAD;
  injection_plan[11*16+2] = INJ_CROSSING;
  for (int i = 12; i < 12 + int'(cfg.err_limit); i++) injection_plan[i*16+4] = INJ_DROP;
  mode_plan[13] = GEN_FULL_REGION;

  // Empty events from slot 26 on, so that no counter but EVENTS steps near the clear
  clear_slot = 40;
  for (int i = 26; i < 200; i++) mode_plan[i] = GEN_EMPTY;

  standard_start(cfg, 1);
  min_events = 60;

  // Every counter that the faults touch reads its count before the clear. Link 4 misses the
  // four slots of its first qualification, ERR_LIMIT dropped frames and the four of its second.
  wait_clock(planned_start(30));
  read_expect(REG_LINK_COUNT + 16 * 1 + 0, 1, "before the clear, link 1 crc");
  read_expect(REG_LINK_COUNT + 16 * 2 + 4, 1, "before the clear, link 2 id");
  read_expect(REG_LINK_COUNT + 16 * 4 + 8, 2 * cfg.qual_count + cfg.err_limit,
              "before the clear, link 4 missing");
  read_expect(REG_LINK_COUNT + 16 * 4 + 12, 1, "before the clear, link 4 lock lost");
  read_expect(REG_RESYNCS, 1, "before the clear");
  read_start = cycle;
  apb_read(REG_EVENTS, value, error);
  read_end = cycle;
  low = events_between(-1, read_start, 1);
  high = events_between(-1, read_end, 0);
  if (error || value < low || value > high || value < 20) begin
    fail($sformatf("EVENTS reads %0d before the clear, %0d to %0d events sent", value, low, high));
  end
  region_sum = 0;
  for (int c = 0; c < 8; c++) begin
    apb_read(REG_REGION_COUNT + 32 * target_region[13] + 4 * c, value, error);
    region_sum += value;
  end
  if (region_sum == 0) fail($sformatf("full region %0d counted nothing", target_region[13]));

  // The clear goes out at a fixed phase of the slot, away from the clock on which EVENTS steps
  if (cycle >= planned_start(clear_slot)) fail("reads before the clear run past its slot");
  wait_clock(planned_start(clear_slot));
  wait_slot_phase(14);
  clear_start = cycle;
  apb_write(REG_CTRL, CTRL_CLEAR);
  clear_end = cycle;
  apb_read(REG_CTRL, value, error);
  if (error || value != 0) fail($sformatf("CTRL reads %08h (PSLVERR %0d)", value, error));

  // Every counter reads what happened after the clear
  wait_clock(planned_start(clear_slot + 3));
  for (int l = 0; l < NL; l++) begin
    for (int c = 0; c < 4; c++) read_expect(REG_LINK_COUNT + 16 * l + 4 * c, 0, "after the clear");
  end
  for (int r = 0; r < NR; r++) begin
    for (int c = 0; c < 8; c++) begin
      read_expect(REG_REGION_COUNT + 32 * r + 4 * c, 0, "after the clear");
    end
  end
  for (int unsigned addr = 'h720; addr <= 'h734; addr += 4) read_expect(addr, 0, "after the clear");
  read_expect(REG_SKIPPED, 0, "after the clear");
  read_expect(REG_RESYNCS, 0, "after the clear");
  read_expect(REG_BC0_ERRORS, 0, "after the clear");

  // The block counts an event at some clock of its output, so the bounds take either end
  read_start = cycle;
  apb_read(REG_EVENTS, value, error);
  read_end = cycle;
  low = events_between(clear_end, read_start, 1);
  high = events_between(clear_start, read_end, 0);
  if (error || value < low || value > high) begin
    fail($sformatf(
         "EVENTS reads %0d after the clear, %0d to %0d events sent since", value, low, high));
  end
  if (high == 0) fail("no event sent between the clear and the read");

  // A crc error on link 1 a few slots on must count again
  crc_slot = int'((cycle - first_bc0 - src_frame_offset) / SLOT_CLOCKS) + 3;
  injection_plan[crc_slot*16+1] = INJ_CRC_PAYLOAD;

  // Counting goes on after the clear
  finish_checks_at(slot_end(crc_slot + 10));
  foreach (overflow_after[r]) overflow_after[r] = 0;
  foreach (sb.seen[i]) begin
    if (sb.seen[i].word0 <= clear_end) continue;
    for (int r = 0; r < NR; r++) begin
      if (sb.seen[i].error_word() [ERR_OVERFLOW+r]) overflow_after[r] = 1;
    end
  end
  read_expect(REG_LINK_COUNT + 16 * 1 + 0, 1, "crc after the clear, link 1");
  for (int l = 0; l < NL; l++) begin
    for (int c = 0; c < 4; c++) begin
      if (l == 1 && c == 0) continue;
      read_expect(REG_LINK_COUNT + 16 * l + 4 * c, 0, "no fault after the clear");
    end
  end
  for (int r = 0; r < NR; r++) begin
    if (overflow_after[r]) continue;
    for (int c = 0; c < 8; c++) read_expect(REG_REGION_COUNT + 32 * r + 4 * c, 0, "no overflow");
  end
  read_start = cycle;
  apb_read(REG_EVENTS, value, error);
  read_end = cycle;
  low = events_between(clear_end, read_start, 1);
  high = events_between(clear_start, read_end, 0);
  if (error || value < low || value > high) begin
    fail($sformatf(
         "EVENTS reads %0d at the end, %0d to %0d events sent since the clear", value, low, high));
  end
  $display("counter clear: CTRL written at clocks %0d to %0d, EVENTS %0d at the end", clear_start,
           clear_end, value);
endtask

// A committed bank takes over the frame and crossing offsets only at a resynchronization. The
// first commit flips at the start of orbit 1 without one. The second is written together with
// RESYNC, so the flip and the resynchronization fall on the bc0 of orbit 2.
task automatic test_offsets_commit();
  tb_config cfg;
  tb_config first_set;
  tb_config second_set;
  int frame_offset[3];
  int bx_offset[3];
  int counts[3];
  int epoch[3];

  cfg = new();
  cfg.frame_offset = 10;
  first_set = cfg.clone();
  first_set.frame_offset = 20;
  first_set.bx_offset = 500;
  second_set = cfg.clone();
  second_set.frame_offset = 40;
  second_set.bx_offset = 1000;
  frame_offset = '{10, 10, 40};
  bx_offset = '{0, 0, 1000};

  bpf_gen_set("pileup_x10", 20);
  default_mode = GEN_EMPTY;
  for (int i = 0; i < 1300; i += 8) mode_plan[i] = GEN_PHYSICS;
  standard_start(cfg, 3);
  min_events = 1200;
  max_cycles = orbit_plan[2].start + 12000;

  wait_clock(first_bc0 + 2000);
  program_config(first_set, 0);
  commit_config();
  apb_check(REG_TIMING);

  wait_clock(orbit_plan[1].start + 2000);
  apb_check(REG_CORE_STATUS);
  program_config(second_set, 0);
  apb_write(REG_CTRL, CTRL_COMMIT | CTRL_RESYNC);
  commit_wait();

  // The source moves to the new offsets between the last old-phase slot and the resync
  wait_clock(orbit_plan[2].start - 30);
  src_frame_offset = frame_offset[2];
  src_bx_offset = bx_offset[2];

  finish_checks_at(orbit_plan[2].start + 40 * SLOT_CLOCKS + DESKEW + LATENCY + OUT_WORDS);

  // Word 0, slot, crossing and epoch of every event against the offsets of its orbit
  counts = '{0, 0, 0};
  epoch  = '{-1, -1, -1};
  foreach (sb.seen[i]) begin
    word_t trailer;
    int k;
    int orbit;
    trailer = sb.seen[i].words[0][65];
    k = int'(trailer[29:20]);
    orbit = -1;
    for (int o = 0; o < 3; o++) begin
      if (sb.seen[i].word0 == orbit_plan[o].start + frame_offset[o] + longint'(k) * SLOT_CLOCKS +
          DESKEW - 1 + LATENCY) begin
        orbit = o;
      end
    end
    if (orbit < 0) begin
      fail($sformatf(
           "event with word 0 at %0d and slot %0d is off the schedule of every orbit",
           sb.seen[i].word0,
           k
           ));
      continue;
    end
    counts[orbit]++;
    if (int'(trailer[19:8]) != (bx_offset[orbit] + 6 * k) % CROSSINGS) begin
      fail($sformatf(
           "orbit %0d slot %0d: crossing %0d, expected %0d",
           orbit,
           k,
           trailer[19:8],
           (bx_offset[orbit] + 6 * k) % CROSSINGS
           ));
    end
    if (epoch[orbit] < 0) epoch[orbit] = int'(trailer[31]);
    else if (epoch[orbit] != int'(trailer[31])) begin
      fail($sformatf(
           "orbit %0d slot %0d: epoch %0d, earlier slots of the orbit %0d",
           orbit,
           k,
           trailer[31],
           epoch[orbit]
           ));
    end
  end
  if (counts[0] != SLOTS_PER_ORBIT || counts[1] != SLOTS_PER_ORBIT || counts[2] < 30) begin
    fail($sformatf(
         "events per orbit %0d, %0d and %0d on the expected schedules",
         counts[0],
         counts[1],
         counts[2]
         ));
  end
  if (epoch[1] == epoch[0] || epoch[2] != epoch[0]) begin
    fail($sformatf("epochs of the three orbits %0d, %0d and %0d", epoch[0], epoch[1], epoch[2]));
  end
  expect_counter(REG_RESYNCS, 2);
  expect_counter(REG_SKIPPED, 0);
  $display("offsets commit: %0d, %0d and %0d events in orbits 0 to 2, epochs %0d %0d %0d",
           counts[0], counts[1], counts[2], epoch[0], epoch[1], epoch[2]);
endtask

// The resynchronization of the first bc0 waits for the hunting link 3, but not for the masked
// silent link 4 or the down link 5
task automatic test_resync_masked_down();
  tb_config cfg;
  window_t w;
  int unsigned state;
  bit error;
  int last;

  cfg = new();
  cfg.link_mask = 1 << 4;
  for (int i = 0; i < 8; i++) injection_plan[i*16+3] = INJ_CRC_PAYLOAD;
  for (int i = 0; i < 200; i++) injection_plan[i*16+4] = INJ_DROP;
  standard_start(cfg, 1);
  min_events = 40;
  w.link = 5;
  w.from = 0;
  w.to = planned_start(24) - 10;
  down_windows.push_back(w);

  wait_clock(planned_start(18) + 30);
  apb_read(REG_LINK_STATE, state, error);
  for (int l = 0; l < 4; l++) begin
    if (state[2*l+:2] != 2'(STATE_ACTIVE))
      fail($sformatf("slot 18: link %0d in state %0d", l, state[2*l+:2]));
  end
  if (state[9:8] != 2'(STATE_HUNTING))
    fail($sformatf("slot 18: masked link 4 in state %0d", state[9:8]));
  if (state[11:10] != 2'(STATE_DOWN))
    fail($sformatf("slot 18: down link 5 in state %0d", state[11:10]));
  expect_resync_status(cycle, 0);

  expect_resync_status(planned_start(34), 0);
  finish_checks_at(slot_end(50));

  last = -1;
  for (int index = 0; index < 50; index++) begin
    seen_event e;
    e = seen_of(index);
    if (e == null) begin
      fail($sformatf("no event of source slot %0d", index));
      continue;
    end
    if (e.error_word() [ERR_RESYNC]) last = index;
    if (index < 12 && !e.error_word() [ERR_RESYNC]) begin
      fail($sformatf(
           "source slot %0d: link 3 still hunts, but no resync bit (%016h)", index, e.error_word()
           ));
    end
    if (index >= 14 && e.error_word() [ERR_RESYNC]) begin
      fail($sformatf(
           "source slot %0d: resync bit with links 0 to 3 active (%016h)", index, e.error_word()));
    end
    if (e.error_word()[ERR_CRC+4] || e.error_word()[ERR_ID+4] || e.error_word()[ERR_MISSING+4]) begin
      fail($sformatf("source slot %0d: masked link 4 flagged (%016h)", index, e.error_word()));
    end
    if (index >= 24 + int'(cfg.qual_count) && e.error_word() [ERR_MISSING+5]) begin
      fail($sformatf("source slot %0d: link 5 up since slot 24 but missing", index));
    end
  end
  $display("resync end: last event with the resync bit from source slot %0d", last);
endtask

task automatic probe_run_test(input string name, output bit known);
  known = 1;
  case (name)
    "tb_counter_clear": test_counter_clear();
    "tb_offsets_commit": test_offsets_commit();
    "tb_resync_masked_down": test_resync_masked_down();
    default: known = 0;
  endcase
endtask
