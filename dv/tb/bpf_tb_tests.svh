// Tests of the top-level testbench, included in bpf_tb

int mode_plan[int];
int bc0_lead = 200;
gen_mode_e default_mode = GEN_PHYSICS;
int occupancy_plan[int];
int jets_plan[int];

// Per source slot facts kept for the checks
int target_region[int];
int target_row[int];
int target_link[int];
int target_slot_ok[int];
int alpha_hits = 0;

// Hooks called by the source and the model side

function automatic int event_mode(int index);
  return mode_plan.exists(index) ? mode_plan[index] : int'(default_mode);
endfunction

function automatic void event_settings(int index);
  if (occupancy_plan.exists(index)) bpf_gen_set("pileup_x10", occupancy_plan[index]);
  if (jets_plan.exists(index)) begin
    bpf_gen_set("jets_min", jets_plan[index]);
    bpf_gen_set("jets_max", jets_plan[index] + 4);
  end
endfunction

function automatic void event_generated(source_slot s);
  target_region[s.index] = bpf_gen_info("target_region");
  target_row[s.index] = bpf_gen_info("target_row");
  target_link[s.index] = bpf_gen_info("target_link");
  alpha_hits += bpf_gen_info("alpha_hits");
  directed_payload(s);
  disp_payload(s);
endfunction

// The object placed last on purpose must sit in the last slot of its kind in its region
function automatic void event_popped(expected_event e, source_slot s);
  int row;
  int link;
  longint unsigned word;
  int region;
  int slot;
  int want_slot;
  recovery_popped(e, s);
  if (s == null || !(s.mode inside {GEN_LAST_TRACK, GEN_LAST_NEUTRAL})) return;
  if (target_row[s.index] < 0) return;
  want_slot = s.mode == GEN_LAST_TRACK ? 31 : 11;
  for (int i = 0; i < bpf_model_event_object_count(); i++) begin
    bpf_model_event_object(i, row, link, word, region, slot);
    if (row == target_row[s.index] && link == target_link[s.index]) begin
      target_slot_ok[s.index] = region == target_region[s.index] && slot == want_slot;
      return;
    end
  end
endfunction

// Helpers

function automatic source_slot source_of(seen_event event_seen);
  return src_by_start.exists(event_seen.start) ? src_by_start[event_seen.start] : null;
endfunction

function automatic longint slot_end(int slots);
  return first_bc0 + src_frame_offset + longint'(slots - 1) * SLOT_CLOCKS + DESKEW - 1 + LATENCY +
      OUT_WORDS + 20;
endfunction

// Start of slot k of the first planned orbit
function automatic longint planned_start(int k);
  return slot_time(0, k);
endfunction

task automatic wait_slot_phase(input int phase);
  while (((cycle - first_bc0 - src_frame_offset) % SLOT_CLOCKS + SLOT_CLOCKS) % SLOT_CLOCKS
         != phase) begin
    @(posedge clk);
  end
endtask

// The standard start: program, commit, first bc0 shortly after
task automatic standard_start(input tb_config cfg, input int orbits);
  power_on();
  apb_check(REG_ID);
  apb_check(REG_BUILD);
  apb_check(REG_STATUS);
  shadow_now = new();
  program_config(cfg, 0);
  obj_follow_shadow(cfg);
  commit_config();
  obj_follow_commit();
  disp_follow_commit();
  src_frame_offset = effective_offset(cfg.frame_offset);
  src_bx_offset = effective_bx(cfg.bx_offset);
  first_bc0 = cycle + bc0_lead;
  plan_orbits(first_bc0, orbits);
  apb_check(REG_CORE_STATUS);
endtask

function automatic seen_event seen_of(int index);
  foreach (sb.seen[i]) begin
    source_slot s;
    s = source_of(sb.seen[i]);
    if (s != null && s.index == index) return sb.seen[i];
  end
  return null;
endfunction

// Tests

task automatic test_occupancy();
  tb_config cfg;
  int overflow;
  int crowded;
  int empty;
  int most;
  cfg = new();
  for (int i = 0; i < 60; i++) begin
    jets_plan[i] = 2;
    case (i % 6)
      0: mode_plan[i] = GEN_EMPTY;
      1: occupancy_plan[i] = 0;
      2: occupancy_plan[i] = 50;
      3: occupancy_plan[i] = 200;
      4: begin
        occupancy_plan[i] = 20;
        jets_plan[i] = 16;
      end
      default: begin
        occupancy_plan[i] = 1400;
        jets_plan[i] = 14;
      end
    endcase
  end
  standard_start(cfg, 1);
  min_events = 40;
  finish_checks_at(slot_end(48));
  overflow = 0;
  most = 0;
  crowded = 0;
  empty = 0;
  foreach (sb.seen[i]) begin
    source_slot s;
    s = source_of(sb.seen[i]);
    if (s == null || s.index < 6) continue;
    if (sb.seen[i].error_word() [56:48] != 0) overflow++;
    if (sb.seen[i].candidates() >= 64) crowded++;
    if (sb.seen[i].candidates() > most) most = sb.seen[i].candidates();
    if (s.mode == GEN_EMPTY && sb.seen[i].candidates() == 0) empty++;
  end
  if (overflow == 0) fail("no event overflowed a region");
  if (crowded == 0) fail("no event with 64 or more candidates");
  if (empty == 0) fail("no empty event");
  $display("occupancy: %0d overflowing, %0d crowded, %0d empty events, at most %0d candidates",
           overflow, crowded, empty, most);
  expect_no_link_errors(6, 48, "occupancy");
endtask

// Link errors are zero after qualification; only overflow bits may be set
function automatic void expect_no_link_errors(int from, int to, string what);
  foreach (sb.seen[i]) begin
    source_slot s;
    s = source_of(sb.seen[i]);
    if (s == null || s.index < from || s.index >= to) continue;
    if (sb.seen[i].error_word() [47:0] != 0 || sb.seen[i].error_word() [63:57] != 0) begin
      fail($sformatf(
           "%s: event of source slot %0d has error word %016h",
           what,
           s.index,
           sb.seen[i].error_word()
           ));
    end
  end
endfunction

task automatic finish_checks_at(input longint end_cycle);
  wait_clock(end_cycle);
endtask

task automatic test_no_tracks();
  tb_config cfg;
  int checked;
  cfg = new();
  for (int i = 0; i < 60; i++) mode_plan[i] = i % 2 ? GEN_NO_TRACKS : GEN_PHYSICS;
  standard_start(cfg, 1);
  min_events = 30;
  finish_checks_at(slot_end(40));
  checked = 0;
  foreach (sb.seen[i]) begin
    source_slot s;
    s = source_of(sb.seen[i]);
    if (s == null || s.index < 6 || s.mode != GEN_NO_TRACKS) continue;
    if (sb.seen[i].words[0][0] != 0)
      fail($sformatf("source slot %0d without tracks has a vertex", s.index));
    for (int l = 0; l < 2; l++) begin
      for (int w = 1; w <= 64; w++) begin
        word_t c;
        c = sb.seen[i].words[l][w];
        if (c[63] && c[24:22] inside {3'd1, 3'd2, 3'd3}) begin
          fail($sformatf("source slot %0d without tracks has a charged candidate", s.index));
        end
        if (c[63] && c[11:3] != 256) begin
          fail($sformatf(
               "source slot %0d without tracks has a neutral of weight %0d", s.index, c[11:3]));
        end
      end
    end
    if (sb.seen[i].candidates() > 0) checked++;
  end
  if (checked < 5) fail($sformatf("only %0d events without tracks carry neutrals", checked));
endtask

task automatic test_crc_error();
  tb_config  cfg;
  seen_event hit;
  cfg = new();
  injection_plan[20*16+1] = INJ_CRC_PAYLOAD;
  standard_start(cfg, 1);
  min_events = 30;
  finish_checks_at(slot_end(40));
  hit = seen_of(20);
  if (hit == null) fail("no event of source slot 20");
  else if (hit.error_word() [47:0] != 48'd1 << (ERR_CRC + 1) || hit.error_word() [63:57] != 0) begin
    fail($sformatf("source slot 20 error word %016h, expected crc on link 1 only", hit.error_word()
         ));
  end
  expect_no_link_errors(6, 20, "before the CRC error");
  expect_no_link_errors(21, 40, "after the CRC error");
endtask

task automatic test_full_region();
  tb_config cfg;
  int run;
  int best_run;
  cfg = new();
  bpf_gen_set("pileup_x10", 30);
  for (int i = 10; i < 18; i++) mode_plan[i] = GEN_FULL_REGION;
  for (int i = 25; i < 28; i++) mode_plan[i] = GEN_FULL_REGION;
  standard_start(cfg, 1);
  min_events = 30;
  finish_checks_at(slot_end(36));
  run = 0;
  best_run = 0;
  for (int index = 6; index < 36; index++) begin
    seen_event e;
    e = seen_of(index);
    if (e == null || !mode_plan.exists(index)) begin
      run = 0;
      continue;
    end
    if (!e.error_word() [ERR_OVERFLOW+target_region[index]]) begin
      fail($sformatf(
           "source slot %0d: region %0d over capacity without its overflow bit (%016h)",
           index,
           target_region[index],
           e.error_word()
           ));
      run = 0;
    end else begin
      run++;
      if (run > best_run) best_run = run;
    end
  end
  if (best_run < 2) fail("no back-to-back overflowing events");
  expect_no_link_errors(6, 36, "full region");
endtask

task automatic test_edges();
  tb_config cfg;
  cfg = new();
  default_mode = GEN_EDGES;
  for (int i = 0; i < 60; i += 5) mode_plan[i] = GEN_PHYSICS;
  standard_start(cfg, 1);
  min_events = 30;
  finish_checks_at(slot_end(40));
  expect_no_link_errors(6, 40, "edges");
  if (objects_checked < 1000) fail($sformatf("only %0d objects checked", objects_checked));
endtask

task automatic test_largest_last();
  tb_config cfg;
  int checked;
  cfg = new();
  for (int i = 0; i < 60; i++) mode_plan[i] = i % 2 ? GEN_LAST_NEUTRAL : GEN_LAST_TRACK;
  standard_start(cfg, 1);
  min_events = 30;
  finish_checks_at(slot_end(40));
  checked = 0;
  foreach (sb.seen[i]) begin
    source_slot s;
    word_t target;
    word_t rank0;
    s = source_of(sb.seen[i]);
    if (s == null || s.index < 6) continue;
    if (!target_slot_ok.exists(s.index) || !target_slot_ok[s.index]) begin
      fail($sformatf("source slot %0d: the largest object is not in the last store slot", s.index));
      continue;
    end
    target = s.payload[target_row[s.index]*16+target_link[s.index]];
    rank0  = sb.seen[i].words[0][1];
    if (rank0[62:47] != target[62:47] || rank0[46:36] != target[46:36]) begin
      fail($sformatf(
           "source slot %0d: rank 0 is %s, the largest object has pT %0d eta %0d",
           s.index,
           describe_candidate(
               rank0
           ),
           target[62:47],
           $signed(
               target[46:36]
           )
           ));
    end
    checked++;
  end
  if (checked < 20) fail($sformatf("only %0d events checked", checked));
endtask

// Skew of a link for a source slot, -1 to keep the current one
bit skew_sweep = 0;
int skew_lag = 2;

function automatic int planned_skew(int index, int link);
  int skew;
  if (!skew_sweep) return -1;
  skew = (index - skew_lag * link) / 4;
  return skew < 0 ? 0 : skew > 8 ? 8 : skew;
endfunction

// The sweep steps every link through skews 0 to 8, only ever upwards, with up to two bubbles
// and never more than 8 clocks of skew plus bubbles. The high setting holds skews of 6 to 8
// with two bubbles allowed, so that many frames end exactly at the deadline.
task automatic test_skew(input bit sweep);
  tb_config cfg;
  int full;
  cfg = new();
  skew_sweep = sweep;
  for (int l = 0; l < NL; l++) begin
    phy[l].skew = sweep ? 0 : 8 - l % 3;
    phy[l].bubble_max = 2;
  end
  standard_start(cfg, 1);
  min_events = 40;
  finish_checks_at(slot_end(54));
  expect_no_link_errors(6, 54, "skew");
  full = 0;
  for (int l = 0; l < NL; l++) begin
    full += phy[l].full_budget_frames;
    for (int i = 0; i <= 8; i++) begin
      if ((sweep || i == 8 - l % 3) && phy[l].offset_seen[i] == 0) begin
        fail($sformatf("no frame on link %0d started with skew %0d", l, i));
      end
    end
    $display("skew: link %0d frames per start offset 0..8: %0d %0d %0d %0d %0d %0d %0d %0d %0d", l,
             phy[l].offset_seen[0], phy[l].offset_seen[1], phy[l].offset_seen[2],
             phy[l].offset_seen[3], phy[l].offset_seen[4], phy[l].offset_seen[5],
             phy[l].offset_seen[6], phy[l].offset_seen[7], phy[l].offset_seen[8]);
  end
  if (full == 0) fail("no frame with skew plus bubbles equal to 8");
  $display("skew: %0d frames with skew plus bubbles equal to 8", full);
endtask

task automatic test_link_down();
  tb_config cfg;
  window_t w;
  int unsigned state;
  bit error;
  int recovered;
  cfg = new();
  cfg.link_mask = 1 << 3;
  standard_start(cfg, 1);

  // Link 2 down over slots 12 to 15, frames of link 4 dropped for ERR_LIMIT slots
  w.link = 2;
  w.from = planned_start(12) - 20;
  w.to   = planned_start(16) - 10;
  down_windows.push_back(w);
  for (int i = 25; i < 29; i++) injection_plan[i*16+4] = INJ_DROP;

  wait_clock(planned_start(14));
  apb_read(REG_LINK_STATE, state, error);
  if (state[5:4] != 0)
    fail($sformatf("link 2 is in state %0d while its link_up is low", state[5:4]));

  min_events = 40;
  finish_checks_at(slot_end(45));

  // Link 2 is back after QUAL_COUNT good frames, link 4 after its lock loss
  recovered = -1;
  for (int index = 16; index < 40 && recovered < 0; index++) begin
    seen_event e;
    e = seen_of(index);
    if (e != null && !e.error_word() [ERR_MISSING+2]) recovered = index;
  end
  if (recovered < 0 || recovered > 16 + cfg.qual_count) begin
    fail($sformatf("link 2 up again at source slot 16, delivered from slot %0d", recovered));
  end
  for (int index = 12; index < 16; index++) begin
    seen_event e;
    e = seen_of(index);
    if (e != null && !e.error_word() [ERR_MISSING+2]) begin
      fail($sformatf("source slot %0d: link 2 down but not flagged missing", index));
    end
  end
  foreach (sb.seen[i]) begin
    if (sb.seen[i].error_word()[ERR_MISSING+3] || sb.seen[i].error_word()[ERR_ID+3] ||
        sb.seen[i].error_word()[ERR_CRC+3]) begin
      fail($sformatf("slot %0d: masked link 3 has error bits", sb.seen[i].slot));
    end
  end
  for (int index = 25; index < 29; index++) begin
    seen_event e;
    e = seen_of(index);
    if (e != null && !e.error_word() [ERR_MISSING+4]) begin
      fail($sformatf("source slot %0d: dropped frame on link 4 not flagged", index));
    end
  end
  expect_no_link_errors(38, 45, "after recovery");
  apb_read(REG_LINK_COUNT + 16 * 4 + 12, state, error);
  if (state != 1) fail($sformatf("link 4 lock lost %0d times, expected 1", state));
  $display("link down: link 2 delivered again from source slot %0d", recovered);
endtask

// Each frame fault once, with the error bit it must raise
typedef struct {
  int index;
  int link;
  injection_e injection;
  int bit_base;
} fault_t;

task automatic test_frame_errors();
  tb_config cfg;
  fault_t   faults[$];
  cfg = new();
  faults.push_back('{10, 0, INJ_CRC_TRAILER, ERR_CRC});
  faults.push_back('{12, 1, INJ_CROSSING, ERR_ID});
  faults.push_back('{14, 2, INJ_ORBIT, ERR_ID});
  faults.push_back('{16, 3, INJ_LINK_ID, ERR_ID});
  faults.push_back('{18, 4, INJ_DROP, ERR_MISSING});
  faults.push_back('{20, 5, INJ_LATE9, ERR_MISSING});
  faults.push_back('{24, 0, INJ_LATE8_BUBBLE, ERR_MISSING});
  faults.push_back('{26, 1, INJ_SHORT, ERR_MISSING});
  faults.push_back('{28, 2, INJ_BAD_CTRL, ERR_MISSING});
  faults.push_back('{30, 3, INJ_EXTRA_HEADER, ERR_MISSING});
  faults.push_back('{32, 2, INJ_CRC_PAYLOAD, ERR_CRC});
  foreach (faults[i]) injection_plan[faults[i].index*16+faults[i].link] = faults[i].injection;
  standard_start(cfg, 1);
  min_events = 35;
  finish_checks_at(slot_end(42));
  foreach (faults[i]) begin
    seen_event e;
    e = seen_of(faults[i].index);
    if (e == null) begin
      fail($sformatf("no event for source slot %0d", faults[i].index));
    end else if (!e.error_word() [faults[i].bit_base+faults[i].link]) begin
      fail($sformatf(
           "source slot %0d: %s on link %0d, error word %016h",
           faults[i].index,
           faults[i].injection.name(),
           faults[i].link,
           e.error_word()
           ));
    end
  end
endtask

// Old-phase slots run from the first bc0 up to the clock before the resynchronization at
// `resync`. That clock is c = 0 of the new phase, so an old-phase slot due on it never starts.
// The new-phase slot 0 is skipped when it would start less than 66 clocks after the last
// old-phase start.
function automatic int expected_skips(longint resync);
  longint previous;
  previous = -1;
  for (longint orbit_start = first_bc0; orbit_start < resync; orbit_start += ORBIT_CLOCKS) begin
    for (int k = 0; k < SLOTS_PER_ORBIT; k++) begin
      longint n;
      n = orbit_start + src_frame_offset + longint'(k) * SLOT_CLOCKS;
      if (n < resync) previous = n;
    end
  end
  return resync + src_frame_offset - previous < SLOT_CLOCKS ? 1 : 0;
endfunction

task automatic test_bc0_shift(input int delta, input int frame_offset = 0);
  tb_config cfg;
  int skipped;
  int bc0_flag;
  longint resync_at;
  cfg = new();
  cfg.frame_offset = frame_offset;
  bpf_gen_set("pileup_x10", 20);
  standard_start(cfg, 3);
  shift_orbits(1, delta);
  if (delta > 0 && $test$plusargs("late_ocr")) begin
    ocr_at[orbit_plan[1].start-1] = 1;
    renumber_orbits();
  end
  resync_at  = delta > 0 ? orbit_plan[1].start : orbit_plan[2].start;
  min_events = 40;
  max_cycles = resync_at + CLOSING_READ_CLOCKS;
  finish_checks_at(resync_at + 4000);
  skipped  = 0;
  bc0_flag = 0;
  foreach (sb.seen[i]) begin
    skipped += sb.seen[i].error_word() [ERR_SKIPPED];
    bc0_flag += sb.seen[i].error_word() [ERR_BC0];
  end
  if (bc0_flag == 0) fail("no event carries the bc0 error bit");
  if (skipped != expected_skips(resync_at)) begin
    fail($sformatf(
         "%0d events carry the skipped bit, expected %0d", skipped, expected_skips(resync_at)));
  end
  check_schedule_around(resync_at);
  expect_counter(REG_SKIPPED, expected_skips(resync_at));
  expect_counter(REG_RESYNCS, 2);
  // Region overflow depends on the event's data, so only the other bits must be clear
  foreach (sb.seen[i]) begin
    word_t flags;
    flags = sb.seen[i].error_word();
    flags[56:48] = 0;
    if (sb.seen[i].start > resync_at + 20 * SLOT_CLOCKS && flags != 0) begin
      fail($sformatf(
           "slot %0d after realignment has error word %016h",
           sb.seen[i].slot,
           sb.seen[i].error_word()
           ));
    end
  end
  $display("bc0 shift %0d, frame offset %0d: %0d skipped, %0d bc0 flags, realigned at clock %0d",
           delta, src_frame_offset, skipped, bc0_flag, resync_at);
  if (delta > 0) check_source_orbits();
endtask

task automatic test_commit_traffic();
  tb_config old_cfg;
  tb_config new_cfg;
  tb_config third;
  longint flip;
  int unsigned data;
  bit error;
  int small_before;
  int first_epoch;
  int muons_before;
  int muons_after;
  old_cfg = new();
  old_cfg.link_mask = 1 << (NL - 1);
  bpf_gen_set("pileup_x10", 100);
  bpf_gen_set("muon_pct", 60);
  bc0_lead = 4000;
  standard_start(old_cfg, 2);
  flip = orbit_plan[1].start;
  max_cycles = flip + 8000;
  min_events = 200;

  // The shadow set takes the new values before the first bc0. That bc0 flips the epoch to the
  // first commit, so a commit within 640 clocks of it stays pending, and a shadow write and a
  // second commit meanwhile are refused.
  new_cfg = old_cfg.clone();
  new_cfg.link_mask = 0;
  new_cfg.neutral_pt_min = 40;
  new_cfg.zcut = 12;
  new_cfg.limit_had = 20;
  foreach (new_cfg.res_thr[i]) new_cfg.res_thr[i] = 24 + i;
  for (int i = 0; i < 8; i++) new_cfg.median[i] = 'h030000 + 'h2000 * i;
  program_config(new_cfg, 0);
  if (cycle > first_bc0) fail("shadow writes not done by the first bc0");
  wait_clock(first_bc0 + 60);
  apb_write(REG_CTRL, CTRL_COMMIT);
  apb_write(REG_PU_ZCUT, 99);
  apb_write(REG_CTRL, CTRL_COMMIT);
  apb_read(REG_STATUS, data, error);
  if (cycle < first_bc0 + 640 && !data[0]) fail("COMMIT_PENDING clear within 640 clocks of a flip");
  commit_wait();
  apb_check(REG_PU_ZCUT);
  apb_check(REG_CORE_STATUS);

  // The same again after the flip, this time ended by an APB reset, so the epoch stays
  wait_clock(flip + 100);
  third = new_cfg.clone();
  third.neutral_pt_min = 4;
  program_config(third, 0);
  apb_write(REG_CTRL, CTRL_COMMIT);
  apb_write(REG_PU_ZCUT, 7);
  apb_reset_pulse(4);
  shadow_now = new();
  wait_clocks(200);
  apb_read(REG_CORE_STATUS, data, error);
  if (!data[3]) fail("ABORT_APB clear after an APB reset during a commit");
  apb_check(REG_STATUS);

  finish_checks_at(flip + 3000);

  // One epoch change, at the flip orbit, and the new neutral minimum only after it
  small_before = 0;
  first_epoch  = -1;
  if (sb.epoch_changes != 1) fail($sformatf("epoch changed %0d times", sb.epoch_changes));
  foreach (sb.seen[i]) begin
    seen_event e;
    e = sb.seen[i];
    if (!e.matched) continue;
    if (first_epoch < 0) first_epoch = int'(e.words[0][65][31]);
    for (int l = 0; l < 2; l++) begin
      for (int w = 1; w <= 64; w++) begin
        word_t c;
        c = e.words[l][w];
        if (!c[63] || !(c[24:22] inside {3'd4, 3'd5})) continue;
        if (e.start >= flip && c[62:47] < 40) begin
          fail($sformatf("slot %0d after the flip has a neutral of pT %0d", e.slot, c[62:47]));
        end
        if (e.start < flip && c[62:47] < 40) small_before++;
      end
    end
    if ((e.start >= flip) != (int'(e.words[0][65][31]) != first_epoch)) begin
      fail($sformatf(
           "slot %0d starting at %0d has epoch %0d, flip orbit starts at %0d",
           e.slot,
           e.start,
           e.words[0][65][31],
           flip
           ));
    end
  end
  if (small_before == 0) fail("no neutral below the new minimum before the flip");

  // The muon link, masked before the flip, is delivered from the flip on without requalifying
  muons_before = 0;
  muons_after  = 0;
  foreach (sb.seen[i]) begin
    seen_event e;
    e = sb.seen[i];
    if (!e.matched) continue;
    if (e.start >= flip && e.error_word() [ERR_MISSING+NL-1]) begin
      fail($sformatf("slot %0d after the flip: unmasked muon link flagged missing", e.slot));
    end
    for (int l = 0; l < 2; l++) begin
      for (int w = 1; w <= 64; w++) begin
        if (e.words[l][w][63] && e.words[l][w][24:22] == 3) begin
          if (e.start < flip) muons_before++;
          else muons_after++;
        end
      end
    end
  end
  if (muons_before != 0) fail($sformatf("%0d muons while the muon link is masked", muons_before));
  if (muons_after == 0) fail("no muon after the muon link is unmasked");
endtask

task automatic commit_wait();
  int unsigned status;
  bit error;
  int waits;
  for (int polls = 0; polls < 1000; polls++) begin
    apb_transfer(0, REG_STATUS, 0, status, error, waits);
    if ((status & 1) == 0) begin
      if (bpf_model_commit_complete() != 0) fail("commit completed where the model cannot follow");
      return;
    end
  end
  fail("COMMIT_PENDING does not clear");
endtask

// APB reset for `cycles` pclk cycles; an access starts in the first cycle after it
task automatic apb_reset_pulse(input int cycles);
  int unsigned data;
  bit error;
  int waits;
  @(posedge pclk);
  presetn <= 1'b0;
  @(posedge pclk);
  bpf_model_apb_reset();
  repeat (cycles) @(posedge pclk);
  presetn <= 1'b1;
  apb_cycle(0, REG_LINK_QUAL, 0, data, error, waits);
  if (error || data != 'h0404) begin
    fail($sformatf("first access after the APB reset: PSLVERR %0d data %08h", error, data));
  end
  if (waits < 1) fail($sformatf("PREADY high %0d cycles after the APB reset", waits));
endtask

task automatic test_core_reset();
  tb_config cfg;
  int unsigned data;
  bit error;
  int waits;
  longint reset_start;
  longint restart;
  int events_before;
  cfg = new();
  cfg.qual_count = 3;
  cfg.limit_had = 25;
  standard_start(cfg, 1);
  min_events  = 40;
  reset_start = first_bc0 + 2600;
  reset_from.push_back(reset_start);
  reset_to.push_back(reset_start + 400);

  // Core-side reads during the reset end with PSLVERR, the APB side works
  wait_clock(reset_start + 150);
  apb_read(REG_CORE_STATUS, data, error);
  if (!error || data != 0)
    fail($sformatf("CORE_STATUS in core reset: PSLVERR %0d data %08h", error, data));
  apb_read(REG_EVENTS, data, error);
  if (!error) fail("EVENTS read in core reset without PSLVERR");
  apb_write(REG_CTRL, CTRL_RESYNC);
  apb_check(REG_ID);
  apb_check(REG_LINK_QUAL);
  apb_read(REG_STATUS, data, error);
  if (!data[2]) fail("CONFIG_LOST clear during the core reset");

  // First cycle after the reset: an APB-domain access
  wait_clock(reset_start + 400);
  apb_transfer(0, REG_STATUS, 0, data, error, waits);
  if (error || !data[2])
    fail($sformatf("STATUS after the core reset: PSLVERR %0d data %08h", error, data));
  events_before = sb.compared;
  wait_clocks(60);
  apb_check(REG_CORE_STATUS);
  apb_check(REG_EVENTS);

  // Software commits again, then the next bc0 starts the timebase
  commit_config();
  apb_check(REG_STATUS);
  restart = cycle + 300;
  restart_orbits(restart, 1);
  first_bc0 = restart;
  finish_checks_at(slot_end(30));
  if (events_before < 15) fail($sformatf("only %0d events before the core reset", events_before));
  if (sb.compared - events_before < 20) begin
    fail($sformatf("only %0d events after the core reset", sb.compared - events_before));
  end
  foreach (sb.seen[i]) begin
    if (sb.seen[i].start > restart + 8 * SLOT_CLOCKS && sb.seen[i].error_word() [47:0] != 0) begin
      fail($sformatf(
           "slot %0d after the core reset has error word %016h",
           sb.seen[i].slot,
           sb.seen[i].error_word()
           ));
    end
  end
endtask

task automatic test_apb_reset();
  tb_config cfg;
  int unsigned data;
  bit error;
  int waits;
  cfg = new();
  cfg.neutral_pt_min = 12;
  cfg.qual_count = 2;
  standard_start(cfg, 1);
  min_events = 35;
  wait_clock(first_bc0 + 1500);

  // A transfer started inside the reset is held until the domain is out of it
  @(posedge pclk);
  presetn <= 1'b0;
  @(posedge pclk);
  bpf_model_apb_reset();
  repeat (3) @(posedge pclk);
  psel <= 1'b1;
  penable <= 1'b0;
  pwrite <= 1'b0;
  paddr <= 12'(REG_ID);
  @(posedge pclk);
  penable <= 1'b1;
  repeat (2) @(posedge pclk);
  if (pready) fail("PREADY high during the APB reset");
  presetn <= 1'b1;
  waits = 0;
  forever begin
    @(posedge pclk);
    if (pready) break;
    waits++;
    if (waits > 100) begin
      fail("transfer held over the APB reset never completes");
      break;
    end
  end
  if (waits < 2) fail($sformatf("PREADY %0d cycles after the APB reset", waits));
  if (prdata != 'h42504601 || pslverr) fail($sformatf("ID read over the reset gives %08h", prdata));
  psel <= 1'b0;
  penable <= 1'b0;

  // Shadow values are back at reset, the core keeps its bank
  apb_check(REG_NEUTRAL_PT_MIN);
  apb_check(REG_STATUS);
  apb_check(REG_CORE_STATUS);

  // A second reset with an access in the first cycle after it
  wait_clocks(500);
  apb_reset_pulse(2);
  finish_checks_at(slot_end(45));
  expect_no_link_errors(4, 45, "APB reset");
endtask

task automatic test_offsets();
  tb_config cfg;
  cfg = new();
  cfg.frame_offset = 100;
  cfg.bx_offset = 4000;
  standard_start(cfg, 1);
  min_events = 30;
  finish_checks_at(slot_end(40));
  foreach (sb.seen[i]) begin
    seen_event e;
    int k;
    e = sb.seen[i];
    k = int'(e.words[0][65][29:20]);
    if (e.word0 != first_bc0 + 65 + 66 * k + 71 + LATENCY) begin
      fail($sformatf(
           "slot %0d: word 0 at %0d, expected %0d",
           k,
           e.word0,
           first_bc0 + 65 + 66 * k + 71 + LATENCY
           ));
    end
    if (int'(e.words[0][65][19:8]) != (436 + 6 * k) % CROSSINGS) begin
      fail(
          $sformatf(
          "slot %0d: crossing %0d, expected %0d", k, e.words[0][65][19:8], (436 + 6 * k) % CROSSINGS
          ));
    end
  end
  expect_no_link_errors(6, 40, "offsets");
endtask

task automatic test_ties();
  tb_config cfg;
  cfg = new();
  default_mode = GEN_TIES;
  standard_start(cfg, 1);
  min_events = 30;
  finish_checks_at(slot_end(40));
  expect_no_link_errors(6, 40, "ties");
endtask

task automatic test_alpha();
  tb_config cfg;
  cfg = new();
  for (int i = 0; i < 8; i++) begin
    cfg.median[i] = 'h030000 + 'h6000 * i;
    cfg.invrms[i] = i % 2 ? 'hFFFF : 'h4000;
  end
  default_mode = GEN_ALPHA;
  standard_start(cfg, 1);
  min_events = 30;
  finish_checks_at(slot_end(40));
  expect_no_link_errors(6, 40, "alpha");
  if (alpha_hits < 100) fail($sformatf("only %0d neutrals placed on the median", alpha_hits));
  $display("alpha: %0d neutrals within 2 units of their median", alpha_hits);
endtask

task automatic test_noise();
  tb_config cfg;
  cfg = new();
  bpf_gen_set("null_noise", 1);
  bpf_gen_set("reserved_noise", 1);
  bpf_gen_set("phi_outside_pct", 20);
  foreach (phy[l]) phy[l].idle_noise = 1;
  control_noise = 1;
  standard_start(cfg, 1);
  min_events = 30;
  finish_checks_at(slot_end(40));
  expect_no_link_errors(6, 40, "noise");
endtask

task automatic test_large_smoke();
  tb_config cfg;
  cfg = new();
  bpf_gen_set("pileup_x10", 300);
  standard_start(cfg, 1);
  min_events = 25;
  finish_checks_at(slot_end(32));
  expect_no_link_errors(6, 32, "large");
endtask

task automatic run_test();
  case (test_name)
    "tb_occupancy": test_occupancy();
    "tb_no_tracks": test_no_tracks();
    "tb_crc_error": test_crc_error();
    "tb_full_region": test_full_region();
    "tb_edges": test_edges();
    "tb_largest_last": test_largest_last();
    "tb_skew_sweep": test_skew(1);
    "tb_skew_high": test_skew(0);
    "tb_link_down": test_link_down();
    "tb_frame_errors": test_frame_errors();
    "tb_bc0_early": test_bc0_shift(-5);
    "tb_bc0_late": test_bc0_shift(3);
    "tb_commit_traffic": test_commit_traffic();
    "tb_core_reset": test_core_reset();
    "tb_apb_reset": test_apb_reset();
    "tb_offsets": test_offsets();
    "tb_ties": test_ties();
    "tb_alpha": test_alpha();
    "tb_noise": test_noise();
    "tb_large_smoke": test_large_smoke();
    "tb_qual_limit_zero": test_qual_limit_zero();
    "tb_link_up_one_clock": test_link_up_one_clock();
    "tb_crc_before_id": test_crc_before_id();
    "tb_commit_before_flip": test_commit_before_flip();
    // Ends the run itself, without the register sweep of finish_test
    "tb_gate_smoke": test_gate_smoke();
    default: begin
      bit found;
      if (large_test_known(test_name)) begin
        run_large_test(test_name);
      end else begin
        run_recovery(found);
        if (!found) mem_run_test(test_name, found);
        if (!found) spec_run_test(test_name, found);
        if (!found) cover_run_test(test_name, found);
        if (!found) full_run_test(test_name, found);
        if (!found) probe_run_test(test_name, found);
        if (!found) rules_run_test(test_name, found);
        if (!found) large_error_run_test(test_name, found);
        if (!found) objects_run_test(test_name, found);
        if (!found) disp_run_test(test_name, found);
        if (!found) cross_run_test(test_name, found);
        if (!found) fail($sformatf("unknown test %s", test_name));
      end
    end
  endcase
  finish_test(cycle);
endtask
