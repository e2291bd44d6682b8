// Unused register bits, ABORT_APB, resets around a commit and link drops before a verdict

// Bits of a shadow register that no field uses
function automatic int unsigned rules_unused_bits(int unsigned addr);
  if (addr == REG_TIMING) return 32'hF000_FF80;
  if (addr == REG_VTX_CUT) return 32'h0000_FFF8;
  if (addr == REG_PU_ZCUT) return 32'hFFFF_FC00;
  if (addr == REG_DISP_D0 || addr == REG_DISP_ZCUT) return 32'hFFFF_FC00;
  if (addr == REG_LINK_LIMIT) return 32'hFF00_0000;
  if (addr >= REG_PU_MEDIAN && addr < REG_PU_INVRMS) return 32'hFF00_0000;
  return 32'hFFFF_0000;
endfunction

task automatic rules_expect_abort_apb(input bit want, input string what);
  int unsigned value;
  bit error;
  apb_read(REG_CORE_STATUS, value, error);
  if (error || value[3] != want) begin
    fail($sformatf(
         "%s: CORE_STATUS %08h (PSLVERR %0d), expected ABORT_APB %0d", what, value, error, want));
  end
endtask

// Shadow registers back at their reset values, against the model and the register table
task automatic rules_expect_shadow_reset(input string what);
  tb_config reset_values;
  int unsigned addrs[$];
  int unsigned values[$];
  reset_values = new();
  reset_values.registers(addrs, values);
  foreach (addrs[i]) read_expect(addrs[i], values[i], what);
endtask

// Ones in every bit that no field uses. A core reset first sets ABORT_CORE and CONFIG_LOST, so
// that STATUS writes can show that its read-only bits hold. The shadow set is then written with
// each field at a value whose meaning would change if a neighbouring unused bit were taken in,
// committed with unused CTRL bits set, and run over two orbits. CTRL with unused bits alone is
// written once in traffic, and a RESYNC taken from it would show at the second bc0.
task automatic test_unused_bits();
  tb_config cfg;
  int unsigned addrs[$];
  int unsigned values[$];
  longint reset_start;
  longint reset_end;

  cfg = new();
  cfg.frame_offset = 10;
  cfg.bx_offset = 100;
  cfg.qual_count = 3;
  cfg.err_limit = 2;
  cfg.qual_min = 1;
  cfg.zcut = 20;
  cfg.neutral_pt_min = 6;
  cfg.disp_d0 = 300;
  cfg.disp_zcut = 90;
  cfg.median[7] = 'hF80000;
  foreach (cfg.res_thr[i]) cfg.res_thr[i] = 16 + i % 8;
  cfg.jet_seed_pt = 12;
  cfg.jet_pt_min = 48;
  cfg.tau_signal_dr2 = 600;
  cfg.tau_pt_min = 72;
  cfg.tau_pi0_pt = 14;
  cfg.tau_iso = 80;
  bpf_gen_set("pileup_x10", 50);
  default_mode = GEN_EMPTY;
  for (int i = 0; i < 1300; i++) if (i < 48 || i % 16 == 0) mode_plan[i] = GEN_PHYSICS;

  power_on();
  apb_check(REG_ID);
  apb_check(REG_STATUS);
  shadow_now  = new();

  // ABORT_CORE and CONFIG_LOST
  reset_start = cycle + 20;
  reset_end   = reset_start + 400;
  reset_from.push_back(reset_start);
  reset_to.push_back(reset_end);
  wait_clock(reset_start + 20);
  apb_write(REG_CTRL, CTRL_COMMIT);
  apb_write(REG_CTRL, 32'hFFFF_FFF8);
  apb_write(REG_STATUS, 32'hFFFF_FFFD);
  read_expect(REG_STATUS, 32'h6, "STATUS in the core reset");
  if (cycle >= reset_end) fail("STATUS writes not done inside the core reset");

  wait_clock(reset_end + 200);
  read_expect(REG_STATUS, 32'h6, "STATUS after the core reset");
  apb_write(REG_STATUS, 32'hFFFF_FFFF);
  read_expect(REG_STATUS, 32'h4, "STATUS with ABORT_CORE cleared");
  apb_write(REG_CTRL, 32'hFFFF_FFF8);
  wait_clocks(40);
  read_expect(REG_STATUS, 32'h4, "STATUS after a CTRL write of unused bits");
  read_expect(REG_CTRL, 0, "CTRL");

  // Read-only registers refuse the write and keep their values
  apb_write(REG_ID, 32'hFFFF_FFFF);
  apb_write(REG_BUILD, 32'hFFFF_FFFF);
  read_expect(REG_ID, 32'h4250_4601, "ID after a write");
  read_expect(REG_BUILD, NL | NR << 8, "BUILD after a write");

  // Shadow set with ones around every field
  cfg.registers(addrs, values);
  foreach (addrs[i]) apb_write(addrs[i], values[i] | rules_unused_bits(addrs[i]));
  shadow_now = cfg.clone();
  obj_follow_shadow(cfg);
  for (int i = 0; i < 8; i++) bpf_gen_set($sformatf("median%0d", i), int'(cfg.median[i]));
  foreach (addrs[i]) read_expect(addrs[i], values[i], "shadow register with unused bits written");

  apb_write(REG_CTRL, CTRL_COMMIT | 32'hFFFF_FFF8);
  commit_wait();
  obj_follow_commit();
  read_expect(REG_STATUS, 0, "STATUS after the commit");

  // Traffic over two orbits
  src_frame_offset = effective_offset(cfg.frame_offset);
  src_bx_offset = effective_bx(cfg.bx_offset);
  first_bc0 = cycle + bc0_lead;
  plan_orbits(first_bc0, 2);
  max_cycles = orbit_plan[1].start + 8000;
  min_events = 600;

  wait_clock(planned_start(20));
  apb_write(REG_CTRL, 32'hFFFF_FFF8);
  finish_checks_at(
      orbit_plan[1].start + src_frame_offset + 20 * SLOT_CLOCKS + DESKEW + LATENCY + OUT_WORDS);

  expect_no_link_errors(6, SLOTS_PER_ORBIT + 19, "unused bits");
  read_expect(REG_RESYNCS, 1, "RESYNCS over two orbits");
  read_expect(REG_STATUS, 0, "STATUS at the end");
endtask

// ABORT_APB is set by an APB reset that ends a commit and stays set through a second APB reset
// and while the next commit waits. The first bc0 flips to the commit of the start, so a commit
// written just after it waits for the 640-clock guard, and both resets and reads fall inside it.
task automatic test_abort_apb_clear();
  tb_config cfg;
  tb_config second_set;
  longint   guard_end;

  cfg = new();
  bpf_gen_set("pileup_x10", 50);
  standard_start(cfg, 1);
  min_events = 40;
  guard_end  = first_bc0 + 640;

  wait_clock(first_bc0 + 20);
  apb_write(REG_CTRL, CTRL_COMMIT);
  spec_expect_status(1, "commit held by the flip guard");
  rules_expect_abort_apb(0, "before the APB reset");
  apb_reset_pulse(4);
  shadow_now = new();
  rules_expect_abort_apb(1, "after the APB reset that ended the commit");

  apb_reset_pulse(2);
  shadow_now = new();
  rules_expect_abort_apb(1, "after a second APB reset");

  // A pending commit leaves it set, its completion clears it
  second_set = cfg.clone();
  second_set.neutral_pt_min = 30;
  program_config(second_set, 0);
  apb_write(REG_CTRL, CTRL_COMMIT);
  spec_expect_status(1, "second commit held by the flip guard");
  rules_expect_abort_apb(1, "while the second commit is pending");
  if (cycle >= guard_end) begin
    fail($sformatf(
         "reads of the pending commit ended at clock %0d, after the guard at %0d", cycle, guard_end
         ));
  end
  commit_wait();
  rules_expect_abort_apb(0, "after the second commit completed");
  apb_check(REG_STATUS);

  finish_checks_at(slot_end(40));
  expect_no_link_errors(6, 40, "ABORT_APB");
endtask

// An APB reset after a copy has completed. The copy stands and flips at the next orbit start,
// while STATUS and the shadow registers read their reset values and ABORT_APB stays clear. The
// new set unmasks the muon link and raises the neutral minimum, so the events show the flip.
task automatic test_apb_reset_after_copy();
  tb_config old_cfg;
  tb_config new_cfg;
  longint flip;
  int unsigned data;
  bit error;
  int epoch_before;
  int first_epoch;
  int small_before;
  int muons_before;
  int muons_after;

  old_cfg = new();
  old_cfg.link_mask = 1 << (NL - 1);
  bpf_gen_set("pileup_x10", 100);
  bpf_gen_set("muon_pct", 60);
  standard_start(old_cfg, 2);
  flip = orbit_plan[1].start;
  max_cycles = flip + 8000;
  min_events = 550;

  new_cfg = old_cfg.clone();
  new_cfg.link_mask = 0;
  new_cfg.neutral_pt_min = 40;
  new_cfg.zcut = 12;

  wait_clock(first_bc0 + 2000);
  apb_read(REG_CORE_STATUS, data, error);
  epoch_before = int'(data[0]);
  program_config(new_cfg, 0);
  commit_config();

  apb_reset_pulse(4);
  shadow_now = new();
  read_expect(REG_STATUS, 0, "STATUS after the APB reset");
  rules_expect_shadow_reset("shadow register after the APB reset");
  apb_read(REG_CORE_STATUS, data, error);
  if (error || int'(data[0]) != epoch_before || data[3]) begin
    fail($sformatf(
         "CORE_STATUS %08h (PSLVERR %0d) after the APB reset, epoch was %0d",
         data,
         error,
         epoch_before
         ));
  end
  if (cycle >= flip - 100) fail("APB reset and reads not done well before the flip");

  wait_clock(flip + 200);
  apb_read(REG_CORE_STATUS, data, error);
  if (error || int'(data[0]) == epoch_before || data[3]) begin
    fail($sformatf(
         "CORE_STATUS %08h (PSLVERR %0d) after the flip, epoch was %0d", data, error, epoch_before
         ));
  end
  finish_checks_at(flip + 3000);

  // One epoch change, at the flip, with the committed mask and minimum after it
  first_epoch  = -1;
  small_before = 0;
  muons_before = 0;
  muons_after  = 0;
  if (sb.epoch_changes != 1) fail($sformatf("epoch changed %0d times", sb.epoch_changes));
  foreach (sb.seen[i]) begin
    seen_event e;
    e = sb.seen[i];
    if (!e.matched) continue;
    if (first_epoch < 0) first_epoch = int'(e.words[0][65][31]);
    if ((e.start >= flip) != (int'(e.words[0][65][31]) != first_epoch)) begin
      fail($sformatf(
           "slot %0d starting at %0d has epoch %0d, flip at %0d",
           e.slot,
           e.start,
           e.words[0][65][31],
           flip
           ));
    end
    if (e.start >= flip && e.error_word() [ERR_MISSING+NL-1]) begin
      fail($sformatf("slot %0d after the flip: unmasked muon link flagged missing", e.slot));
    end
    for (int l = 0; l < 2; l++) begin
      for (int w = 1; w <= 64; w++) begin
        word_t c;
        c = e.words[l][w];
        if (!c[63]) continue;
        if (c[24:22] == 3) begin
          if (e.start < flip) muons_before++;
          else muons_after++;
        end
        if (!(c[24:22] inside {3'd4, 3'd5}) || c[62:47] >= 40) continue;
        if (e.start < flip) small_before++;
        else fail($sformatf("slot %0d after the flip has a neutral of pT %0d", e.slot, c[62:47]));
      end
    end
  end
  if (small_before == 0) fail("no neutral below the new minimum before the flip");
  if (muons_before != 0) fail($sformatf("%0d muons while the muon link is masked", muons_before));
  if (muons_after == 0) fail("no muon after the flip");
  $display("APB reset after copy: %0d muons after the flip, %0d small neutrals before it",
           muons_after, small_before);
endtask

// bc0_i and ocr_i pulses while rst_ni is low, deep in the reset and on its last clock, are
// ignored. The timebase stays stopped until the next bc0, which starts orbit 0 with one
// resynchronization and no bc0 error, and the orbit start after it counts on to orbit 1.
task automatic test_core_reset_pulses();
  tb_config cfg;
  longint reset_start;
  longint reset_end;
  longint restart;
  int unsigned data;
  bit error;
  int early;
  int counts[2];

  cfg = new();
  bpf_gen_set("pileup_x10", 30);
  default_mode = GEN_EMPTY;
  for (int i = 0; i < 1400; i++) if (i < 40 || i % 16 == 0) mode_plan[i] = GEN_PHYSICS;
  standard_start(cfg, 1);
  min_events  = 620;

  reset_start = first_bc0 + 20 * SLOT_CLOCKS + 30;
  reset_end   = reset_start + 400;
  reset_from.push_back(reset_start);
  reset_to.push_back(reset_end);
  bc0_extra[reset_start+100] = 1;
  ocr_at[reset_start+160] = 1;
  bc0_extra[reset_end-1] = 1;
  ocr_at[reset_end-1] = 1;

  // Still stopped once the APB side sees the core out of reset, with every counter at zero
  wait_clock(reset_end + 200);
  apb_read(REG_CORE_STATUS, data, error);
  if (error || data[1]) begin
    fail($sformatf("CORE_STATUS %08h (PSLVERR %0d) after the reset, before any bc0", data, error));
  end
  read_expect(REG_RESYNCS, 0, "RESYNCS after the reset");
  read_expect(REG_BC0_ERRORS, 0, "BC0_ERRORS after the reset");
  read_expect(REG_EVENTS, 0, "EVENTS after the reset");
  wait_clocks(2000);
  apb_read(REG_CORE_STATUS, data, error);
  if (error || data[1]) begin
    fail($sformatf("CORE_STATUS %08h (PSLVERR %0d) 2,200 clocks after the reset", data, error));
  end

  commit_config();
  restart = cycle + 300;
  restart_orbits(restart, 2);
  first_bc0  = restart;
  max_cycles = restart + ORBIT_CLOCKS + 8000;
  finish_checks_at(restart + ORBIT_CLOCKS + 20 * SLOT_CLOCKS + DESKEW + LATENCY + OUT_WORDS);

  // Word 0, slot and orbit ID of every event after the reset from the restart alone
  early  = 0;
  counts = '{0, 0};
  foreach (sb.seen[i]) begin
    word_t trailer;
    int k;
    int orbit;
    trailer = sb.seen[i].words[0][65];
    if (sb.seen[i].word0 < reset_start) continue;
    if (sb.seen[i].word0 < restart) begin
      early++;
      continue;
    end
    k = int'(trailer[29:20]);
    orbit = sb.seen[i].word0 >= restart + ORBIT_CLOCKS + DESKEW - 1 + LATENCY ? 1 : 0;
    counts[orbit]++;
    if (sb.seen[i].word0 != restart + longint'(orbit) * ORBIT_CLOCKS + longint'(k) * SLOT_CLOCKS +
        DESKEW - 1 + LATENCY) begin
      fail($sformatf(
           "orbit %0d slot %0d: word 0 at %0d, restart at %0d", orbit, k, sb.seen[i].word0, restart
           ));
    end
    if (int'(trailer[7:0]) != orbit) begin
      fail($sformatf("orbit %0d slot %0d: trailer orbit ID %0d", orbit, k, trailer[7:0]));
    end
    if (sb.seen[i].start > restart + 8 * SLOT_CLOCKS &&
        (sb.seen[i].error_word() [47:0] != 0 || sb.seen[i].error_word() [63:57] != 0)) begin
      fail($sformatf(
           "orbit %0d slot %0d after the reset has error word %016h",
           orbit,
           k,
           sb.seen[i].error_word()
           ));
    end
  end
  if (early != 0) fail($sformatf("%0d events left between the reset and the restart", early));
  if (counts[0] != SLOTS_PER_ORBIT || counts[1] < 20) begin
    fail($sformatf("%0d and %0d events in orbits 0 and 1 after the restart", counts[0], counts[1]));
  end
  read_expect(REG_RESYNCS, 1, "RESYNCS after the restart");
  read_expect(REG_BC0_ERRORS, 0, "BC0_ERRORS after the restart");
  $display("core reset pulses: %0d and %0d events in orbits 0 and 1 after the restart", counts[0],
           counts[1]);
endtask

// link_up_i low in the first six clocks of slot k + 1, after the frame of slot k has completed
// and before its verdict at N(k + 1) + 6. The link is not ACTIVE at that verdict, so slot k is
// missing, and its good frame counts as the first of the new qualification. Each link's frames
// from slot k + 1 on start 8 clocks late, so that the next header comes after the drop.
//
// Two drops lose the frame of slot k + 1 as well, and the link is then missing for two slots
// more. The source sends no frame for a slot whose first clock finds the link down (link 0). A
// drop on the clock before the verdict leaves open whether that verdict still counts towards the
// new qualification, so the next frame of link 4 is dropped and both readings give one outcome.
task automatic test_link_up_before_verdict();
  tb_config cfg;
  logic [47:0] want[int];
  int steps[int];
  int slot[4];
  int link[4];
  int offset[4];
  int length[4];
  bit next_sent[4];
  int missing[4];

  cfg = new();
  slot = '{16, 20, 24, 28};
  link = '{0, 1, 3, 4};
  offset = '{0, 1, 4, 5};
  length = '{1, 3, 1, 1};
  next_sent = '{0, 1, 1, 0};
  foreach (missing[i]) missing[i] = int'(cfg.qual_count) + (next_sent[i] ? 0 : 2);

  injection_plan[(slot[3]+1)*16+link[3]] = INJ_DROP;
  standard_start(cfg, 1);
  min_events = 40;
  foreach (slot[i]) begin
    window_t w;
    w.link = link[i];
    w.from = planned_start(slot[i] + 1) + offset[i];
    w.to   = w.from + length[i];
    down_windows.push_back(w);
  end

  foreach (slot[i]) begin
    longint next;
    int size;
    int unsigned state;
    bit error;
    next = planned_start(slot[i] + 1);
    wait_clock(next - 10);
    phy[link[i]].skew = HEADER_WINDOW;
    wait_clock(next + 1);
    if (!src_by_index.exists(slot[i]) || !src_by_index[slot[i]].clean[link[i]]) begin
      fail($sformatf("slot %0d link %0d: frame not whole before the drop", slot[i], link[i]));
    end
    size = phy[link[i]].beat_time.size();
    if (next_sent[i] &&
        (size < FRAME_WORDS || phy[link[i]].beat_time[size-FRAME_WORDS] != next + HEADER_WINDOW))
    begin
      fail($sformatf(
           "slot %0d link %0d: header not sent on clock 8 of the slot", slot[i] + 1, link[i]));
    end

    // Qualifying after the verdict, except after the drop on the clock before it
    if (offset[i] < 5) begin
      wait_clock(next + 16);
      apb_read(REG_LINK_STATE, state, error);
      if (error || state[2*link[i]+:2] != 2'(STATE_QUALIFYING)) begin
        fail($sformatf(
             "slot %0d link %0d: state %0d after the verdict (PSLVERR %0d)",
             slot[i],
             link[i],
             state[2*link[i]+:2],
             error
             ));
      end
      if (cycle >= next + SLOT_CLOCKS + 6) begin
        fail(
            $sformatf(
            "LINK_STATE read of slot %0d ended at clock %0d, after the next verdict", slot[i], cycle
            ));
      end
    end
  end

  finish_checks_at(slot_end(44));

  foreach (slot[i]) begin
    for (int k = slot[i]; k < slot[i] + missing[i]; k++) begin
      if (!want.exists(k)) want[k] = '0;
      want[k][ERR_MISSING+link[i]] = 1;
    end
    steps[4*link[i]+2] = missing[i];
  end
  expect_link_bits(6, 42, want, "link_up_i low before the verdict");
  expect_link_counts(int'(cfg.qual_count), steps, "link_up_i low before the verdict");
endtask

task automatic rules_run_test(input string name, output bit known);
  known = 1;
  case (name)
    "tb_unused_bits": test_unused_bits();
    "tb_abort_apb_clear": test_abort_apb_clear();
    "tb_apb_reset_after_copy": test_apb_reset_after_copy();
    "tb_core_reset_pulses": test_core_reset_pulses();
    "tb_link_up_before_verdict": test_link_up_before_verdict();
    default: known = 0;
  endcase
endtask
