// Register map, resets, link frames and counters, checked against the interface rules

// Register map

function automatic bit ports_apb_register(int unsigned addr);
  return addr <= REG_DISP_ZCUT || (addr >= REG_PU_MEDIAN && addr < REG_PU_INVRMS + 32) ||
      (addr >= REG_RES_THR && addr < REG_RES_THR + 256) ||
      (addr >= REG_JET_SEED_PT && addr <= REG_TAU_ISO);
endfunction

// 1 for a core register of the build, 2 for a counter of a link or region that the build lacks,
// 0 for an unmapped address
function automatic int ports_core_register(int unsigned addr);
  if (addr == REG_CORE_STATUS || addr == REG_LINK_STATE) return 1;
  if (addr >= REG_LINK_COUNT && addr < REG_LINK_COUNT + 256) begin
    return (addr - REG_LINK_COUNT) / 16 < NL ? 1 : 2;
  end
  if (addr >= REG_REGION_COUNT && addr < REG_REGION_COUNT + 9 * 32) begin
    return (addr - REG_REGION_COUNT) / 32 < NR ? 1 : 2;
  end
  if (addr >= 'h720 && addr <= 'h734) return 1;
  if (addr >= REG_SKIPPED && addr <= REG_TAU_OVERFLOW) return 1;
  return 0;
endfunction

int ports_absent_reads = 0;

// One raw read, checked against the map and the model
task automatic ports_map_read(input int unsigned addr);
  int unsigned first_value;
  int unsigned last_value;
  int unsigned data;
  int first_error;
  int last_error;
  int kind;
  bit error;
  int waits;
  int unsigned aligned;
  bit matched;
  aligned = addr & 'hFFC;
  kind = ports_apb_register(aligned) ? 3 : ports_core_register(aligned);
  first_value = bpf_model_apb_read(aligned, first_error);
  apb_transfer(0, addr, 0, data, error, waits);
  last_value = bpf_model_apb_read(aligned, last_error);
  case (kind)
    0: begin
      if (!error || data != 0) begin
        fail($sformatf("unmapped %03h reads %08h with PSLVERR %0d", addr, data, error));
      end
    end
    2: begin
      if (data != 0 || error) begin
        fail($sformatf(
             "counter %03h of no link or region reads %08h with PSLVERR %0d", addr, data, error));
      end
      ports_absent_reads++;
    end
    3: begin
      if (error || waits != 0 || (data != first_value && data != last_value)) begin
        fail($sformatf(
             "APB-domain %03h reads %08h with PSLVERR %0d after %0d wait states, expected %08h",
             addr,
             data,
             error,
             waits,
             last_value
             ));
      end
    end
    default: begin
      if (counter_addr(aligned)) matched = counter_between(data, first_value, last_value);
      else matched = data == first_value || data == last_value;
      if (error || waits == 0) begin
        fail($sformatf("core %03h: PSLVERR %0d after %0d wait states", addr, error, waits));
      end else if (!matched) begin
        fail($sformatf("core %03h reads %08h, expected %08h", addr, data, last_value));
      end
    end
  endcase
endtask

// Every word address read in traffic, then ones written to every address that takes no write.
// Software-visible state must be unchanged afterwards, which the model and the scoreboard follow.
task automatic test_register_map();
  tb_config cfg;
  int unsigned addrs[$];
  int unsigned values[$];
  int refused;
  int writes;
  cfg = new();
  cfg.qual_count = 3;
  cfg.neutral_pt_min = 7;
  cfg.frame_offset = 12;
  cfg.limit_em = 9;
  cfg.disp_d0 = 700;
  cfg.disp_zcut = 150;
  foreach (cfg.res_thr[i]) cfg.res_thr[i] = 20 + i;
  cfg.jet_seed_pt = 10;
  cfg.jet_pt_min = 64;
  cfg.tau_signal_dr2 = 500;
  cfg.tau_pt_min = 90;
  cfg.tau_pi0_pt = 12;
  cfg.tau_iso = 70;
  bpf_gen_set("pileup_x10", 30);
  default_mode = GEN_EMPTY;
  for (int i = 0; i < 1300; i += 16) mode_plan[i] = GEN_PHYSICS;
  standard_start(cfg, 2);
  max_cycles = orbit_plan[1].start + 30000;
  min_events = 300;
  wait_clock(first_bc0 + 1000);

  // Reads
  for (int unsigned addr = 0; addr < 'h1000; addr += 4) ports_map_read(addr);
  for (int low = 1; low < 4; low++) begin
    ports_map_read(REG_ID | low);
    ports_map_read(REG_LINK_QUAL | low);
    ports_map_read(REG_EVENTS | low);
  end
  $display("register map: %0d reads of counters of absent links and regions", ports_absent_reads);
  if (!LARGE && ports_absent_reads == 0) fail("register map: no counter of an absent link read");

  // Writes of ones where no write is taken
  refused = 0;
  writes  = 0;
  for (int unsigned addr = 0; addr < 'h1000; addr += 4) begin
    int unsigned data;
    bit error;
    int waits;
    if (ports_apb_register(addr) && addr > REG_BUILD) continue;
    apb_transfer(1, addr, 32'hFFFF_FFFF, data, error, waits);
    writes++;
    if (error) refused++;
    else fail($sformatf("write of ones to %03h completes without PSLVERR", addr));
  end
  $display("register map: %0d writes, %0d refused", writes, refused);

  // Nothing changed
  cfg.registers(addrs, values);
  foreach (addrs[i]) read_expect(addrs[i], values[i], "shadow register after the write sweep");
  read_expect(REG_ID, 32'h4250_4601, "ID after the write sweep");
  read_expect(REG_BUILD, NL | NR << 8, "BUILD after the write sweep");
  read_expect(REG_STATUS, 0, "STATUS after the write sweep");
  apb_check(REG_CORE_STATUS);
  apb_check(REG_RESYNCS);
  apb_check(REG_EVENTS);
  finish_checks_at(cycle + 20 * SLOT_CLOCKS);
  if (cycle >= orbit_plan[1].start + 500 * SLOT_CLOCKS)
    fail("the sweeps ran past the second orbit");
  expect_no_link_errors(6, 1100, "register map");
endtask

// Core reset alone

// A core reset in traffic after counters have counted and the epoch has flipped. Before any bc0
// the core shows its reset state, and without a new commit the next bc0 runs on the reset values
// of the configuration registers, not on the set committed before the reset.
task automatic test_core_reset_state();
  tb_config cfg;
  tb_config reset_values;
  int unsigned addrs[$];
  int unsigned values[$];
  int unsigned data;
  bit error;
  longint reset_start;
  longint reset_end;
  longint restart;
  int after;
  int early;

  cfg = new();
  cfg.frame_offset = 30;
  cfg.bx_offset = 100;
  cfg.qual_count = 2;
  cfg.err_limit = 3;
  cfg.link_mask = 1 << (NL - 1);
  cfg.neutral_pt_min = 9;
  bpf_gen_set("pileup_x10", 30);
  injection_plan[10*16+1] = INJ_CRC_PAYLOAD;
  mode_plan[12] = GEN_FULL_REGION;
  mem_flip(mem_flip_t'{14, MEM_EVENT, 0, -1, mem_random_bit(), 0});
  standard_start(cfg, 1);
  min_events = 50;

  // Counters and epoch before the reset, so that the reset has something to clear
  wait_clock(planned_start(26));
  read_expect(REG_LINK_COUNT + 16 * 1 + 0, 1, "link 1 crc before the reset");
  read_expect(REG_EB_CORRECTED, 1, "EB_CORRECTED before the reset");
  read_expect(REG_RESYNCS, 1, "RESYNCS before the reset");
  apb_read(REG_CORE_STATUS, data, error);
  if (error || data != 32'h3) fail($sformatf("CORE_STATUS %08h before the reset", data));
  apb_read(REG_EVENTS, data, error);
  if (error || data < 10) fail($sformatf("EVENTS reads %0d before the reset", data));

  reset_start = planned_start(30) + 20;
  reset_end   = reset_start + 400;
  if (cycle >= reset_start) begin
    fail($sformatf(
         "core reset planned for clock %0d, but the reads before it ended on clock %0d",
         reset_start,
         cycle
         ));
  end
  reset_from.push_back(reset_start);
  reset_to.push_back(reset_end);
  wait_clock(reset_end + 200);

  // Reset state, read before any bc0
  read_expect(REG_CORE_STATUS, 0, "CORE_STATUS after the reset");
  apb_read(REG_LINK_STATE, data, error);
  for (int link = 0; link < 16; link++) begin
    if (error || (link < NL ? data[2*link+1] : data[2*link+:2] != 0)) begin
      fail($sformatf("LINK_STATE %08h after the reset, link %0d", data, link));
      break;
    end
  end
  for (int l = 0; l < NL; l++) begin
    for (int c = 0; c < 4; c++) read_expect(REG_LINK_COUNT + 16 * l + 4 * c, 0, "after the reset");
  end
  for (int r = 0; r < NR; r++) begin
    for (int c = 0; c < 8; c++)
    read_expect(REG_REGION_COUNT + 32 * r + 4 * c, 0, "after the reset");
  end
  for (int unsigned addr = 'h720; addr <= 'h734; addr += 4) read_expect(addr, 0, "after the reset");
  for (int unsigned addr = REG_SKIPPED; addr <= REG_EVENTS; addr += 4) begin
    read_expect(addr, 0, "after the reset");
  end
  read_expect(REG_STATUS, 32'h4, "STATUS after the reset");
  cfg.registers(addrs, values);
  foreach (addrs[i]) read_expect(addrs[i], values[i], "shadow register after the core reset");

  // No commit: the reset values of the banks apply from the next bc0
  reset_values = new();
  src_frame_offset = effective_offset(reset_values.frame_offset);
  src_bx_offset = effective_bx(reset_values.bx_offset);

  // The restart falls on a source slot start, so that no frame of the old schedule is in flight
  restart = next_source_start(cycle + 300);
  restart_orbits(restart, 1);
  first_bc0 = restart;
  finish_checks_at(slot_end(40));

  after = 0;
  early = 0;
  foreach (sb.seen[i]) begin
    word_t trailer;
    word_t flags;
    logic [47:0] want;
    int k;
    if (sb.seen[i].word0 < reset_start) continue;
    if (sb.seen[i].word0 < restart) begin
      early++;
      continue;
    end
    trailer = sb.seen[i].words[0][65];
    flags = sb.seen[i].error_word();
    k = int'(trailer[29:20]);
    after++;
    if (sb.seen[i].word0 != restart + longint'(k) * SLOT_CLOCKS + DESKEW - 1 + LATENCY) begin
      fail($sformatf(
           "slot %0d after the reset: word 0 at %0d, restart at %0d", k, sb.seen[i].word0, restart
           ));
    end
    if (int'(trailer[19:8]) != (6 * k) % CROSSINGS || trailer[31] != 0) begin
      fail($sformatf("slot %0d after the reset: trailer %s", k, describe_trailer(trailer)));
    end

    // Every link, the one masked before the reset included, qualifies over 4 frames
    want = '0;
    if (k < int'(reset_values.qual_count)) for (int l = 0; l < NL; l++) want[ERR_MISSING+l] = 1;
    if (flags[47:0] !== want) begin
      fail($sformatf(
           "slot %0d after the reset: link bits %012h, expected %012h", k, flags[47:0], want));
    end
  end
  if (early != 0) fail($sformatf("%0d events left between the reset and the restart", early));
  if (after < 30) fail($sformatf("only %0d events after the restart", after));
  read_expect(REG_STATUS, 32'h4, "STATUS at the end");
endtask

// A core-side read still waiting for the core when the core reset comes completes with PSLVERR
// and data zero. `access` moves the reset from the setup edge to the first access edge.
task automatic ports_read_into_reset(input int unsigned addr, input bit access, input int hold);
  int unsigned data;
  bit error;
  int waits;
  longint asserted;
  longint done;
  asserted = -1;
  fork
    begin
      apb_transfer(0, addr, 0, data, error, waits);
      done = cycle;
    end
    begin
      do @(posedge pclk); while (!(psel && penable == access));
      asserted = cycle + 1;
      reset_from.push_back(asserted);
      reset_to.push_back(asserted + hold);
    end
  join
  $display("read %03h: reset from clock %0d, completed at %0d with PSLVERR %0d data %08h", addr,
           asserted, done, error, data);
  if (done <= asserted) fail($sformatf("read %03h completed before the core reset", addr));
  else if (!error || data != 0) begin
    fail($sformatf(
         "read %03h waiting for the core at its reset: PSLVERR %0d data %08h", addr, error, data));
  end
  wait_clock(asserted + hold + 200);
endtask

task automatic test_core_read_at_reset();
  tb_config cfg;
  longint restart;
  int events_before;
  cfg = new();
  bpf_gen_set("pileup_x10", 30);
  standard_start(cfg, 1);
  min_events = 40;
  wait_clock(planned_start(26));
  events_before = sb.compared;

  ports_read_into_reset(REG_EVENTS, 0, 300);
  ports_read_into_reset(REG_LINK_STATE, 0, 200);
  ports_read_into_reset(REG_LINK_COUNT + 8, 1, 200);
  ports_read_into_reset(REG_CORE_STATUS, 1, 200);
  apb_check(REG_CORE_STATUS);
  apb_check(REG_EVENTS);

  restart = cycle + 300;
  restart_orbits(restart, 1);
  first_bc0 = restart;
  finish_checks_at(slot_end(30));
  if (events_before < 15) fail($sformatf("only %0d events before the resets", events_before));
  if (sb.compared - events_before < 20) begin
    fail($sformatf("only %0d events after the resets", sb.compared - events_before));
  end
endtask

// APB reset alone

// A commit held by the flip guard is ended by an APB reset. The next orbit start must not flip
// the epoch, and the events after it keep the bank in force: the muon link stays masked and small
// neutrals stay.
task automatic test_abort_apb_no_flip();
  tb_config old_cfg;
  tb_config new_cfg;
  longint flip;
  int unsigned data;
  bit error;
  int epoch_before;
  int small_after;
  int muons;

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
  program_config(new_cfg, 0);
  wait_clock(first_bc0 + 20);
  apb_read(REG_CORE_STATUS, data, error);
  epoch_before = int'(data[0]);
  apb_write(REG_CTRL, CTRL_COMMIT);
  spec_expect_status(1, "commit held by the flip guard");
  if (cycle >= first_bc0 + 600) fail("the commit was not pending long enough before the reset");
  apb_reset_pulse(4);
  shadow_now = new();
  rules_expect_abort_apb(1, "after the APB reset that ended the commit");
  read_expect(REG_STATUS, 0, "STATUS after the APB reset");

  wait_clock(flip + 200);
  apb_read(REG_CORE_STATUS, data, error);
  if (error || int'(data[0]) != epoch_before || !data[3]) begin
    fail($sformatf("CORE_STATUS %08h after the orbit start, epoch was %0d", data, epoch_before));
  end
  finish_checks_at(flip + 3000);

  if (sb.epoch_changes != 0) fail($sformatf("epoch changed %0d times", sb.epoch_changes));
  small_after = 0;
  muons = 0;
  foreach (sb.seen[i]) begin
    seen_event e;
    e = sb.seen[i];
    if (!e.matched) continue;
    if (e.error_word() [ERR_MISSING+NL-1])
      fail($sformatf("slot %0d: masked muon link flagged", e.slot));
    for (int l = 0; l < 2; l++) begin
      for (int w = 1; w <= 64; w++) begin
        word_t c;
        c = e.words[l][w];
        if (!c[63]) continue;
        if (c[24:22] == 3) muons++;
        if (e.start >= flip && c[24:22] inside {3'd4, 3'd5} && c[62:47] < 40) small_after++;
      end
    end
  end
  if (muons != 0) fail($sformatf("%0d muons from the masked muon link", muons));
  if (small_after == 0) fail("no neutral below 40 after the orbit start");
  $display("APB abort: %0d neutrals below 40 after the orbit start", small_after);
endtask

// Link states

// link_up_i low for exactly the verdict clock W(k) of a whole good frame on links of every kind.
// The link is DOWN for that verdict, so slot k is missing and the frame does not count, and the
// link qualifies again from the frame of slot k + 1. Every frame starts 8 clocks late, so that
// the next header comes two clocks after the drop.
task automatic test_link_up_on_verdict();
  tb_config cfg;
  logic [47:0] want[int];
  int steps[int];
  int slot[4];
  int link[4];

  cfg = new();
  foreach (phy[l]) phy[l].skew = HEADER_WINDOW;
  standard_start(cfg, 1);
  min_events = 40;
  slot = '{16, 20, 24, 28};
  link = '{0, 2, 4, 5};
  foreach (slot[i]) begin
    window_t w;
    w.link = link[i];
    w.from = planned_start(slot[i]) + DESKEW;
    w.to   = w.from + 1;
    down_windows.push_back(w);
  end

  foreach (slot[i]) begin
    int size;
    int unsigned state;
    bit error;
    longint next;
    next = planned_start(slot[i] + 1);
    wait_clock(next + 1);
    size = phy[link[i]].beat_time.size();
    if (!src_by_index.exists(
            slot[i]
        ) || !src_by_index[slot[i]].clean[link[i]] || size < FRAME_WORDS ||
            phy[link[i]].beat_time[size-FRAME_WORDS] != next + HEADER_WINDOW) begin
      fail($sformatf("slot %0d link %0d: frames not placed around the drop", slot[i], link[i]));
    end

    // HUNTING until the next verdict, because the dropped verdict did not count
    wait_clock(next + DESKEW - SLOT_CLOCKS + 4);
    apb_read(REG_LINK_STATE, state, error);
    if (error || state[2*link[i]+:2] != 2'(STATE_HUNTING)) begin
      fail($sformatf(
           "slot %0d link %0d: state %0d after the verdict", slot[i], link[i], state[2*link[i]+:2]
           ));
    end
    if (cycle >= next + DESKEW) fail("LINK_STATE read ended after the next verdict");
  end

  finish_checks_at(slot_end(44));
  foreach (slot[i]) begin
    for (int k = slot[i]; k <= slot[i] + int'(cfg.qual_count); k++) begin
      if (!want.exists(k)) want[k] = '0;
      want[k][ERR_MISSING+link[i]] = 1;
    end
    steps[4*link[i]+2] = int'(cfg.qual_count) + 1;
  end
  expect_link_bits(6, 42, want, "link_up_i low on the verdict clock");
  expect_link_counts(int'(cfg.qual_count), steps, "link_up_i low on the verdict clock");
endtask

// Runs of bad verdicts one short of ERR_LIMIT, broken by one good frame, never lose the lock, also
// when crc, id and missing verdicts mix in one run. A run of ERR_LIMIT crc verdicts loses it.
task automatic test_error_run_cleared();
  tb_config cfg;
  logic [47:0] want[int];
  int steps[int];
  injection_e muon_faults[6];
  int muon_slots[6];
  int muon_bits[6];
  int muon_link;
  cfg = new();
  muon_link = NL - 1;

  // Track link 1: three crc, one good, three crc
  for (int k = 10; k < 17; k++) begin
    if (k == 13) continue;
    injection_plan[k*16+1] = k < 13 ? INJ_CRC_PAYLOAD : INJ_CRC_TRAILER;
    want[k] = 48'd1 << (ERR_CRC + 1);
  end
  steps[4*1+0] = 6;

  // Muon link: crc, id, missing, one good, id, id, missing
  muon_slots = '{20, 21, 22, 24, 25, 26};
  muon_faults = '{INJ_CRC_PAYLOAD, INJ_CROSSING, INJ_DROP, INJ_ORBIT, INJ_LINK_ID, INJ_DROP};
  muon_bits = '{ERR_CRC, ERR_ID, ERR_MISSING, ERR_ID, ERR_ID, ERR_MISSING};
  foreach (muon_slots[i]) begin
    injection_plan[muon_slots[i]*16+muon_link] = muon_faults[i];
    want[muon_slots[i]] = 48'd1 << (muon_bits[i] + muon_link);
  end
  steps[4*muon_link+0] = 1;
  steps[4*muon_link+1] = 3;
  steps[4*muon_link+2] = 2;

  // Hadronic link 3: three dropped, one good, four crc, then four slots of qualification
  for (int k = 30; k < 33; k++) begin
    injection_plan[k*16+3] = INJ_DROP;
    want[k] = 48'd1 << (ERR_MISSING + 3);
  end
  for (int k = 34; k < 34 + int'(cfg.err_limit); k++) begin
    injection_plan[k*16+3] = INJ_CRC_PAYLOAD;
    want[k] = 48'd1 << (ERR_CRC + 3);
  end
  for (int k = 34 + int'(cfg.err_limit); k < 34 + int'(cfg.err_limit + cfg.qual_count); k++) begin
    want[k] = 48'd1 << (ERR_MISSING + 3);
  end
  steps[4*3+0] = int'(cfg.err_limit);
  steps[4*3+2] = 3 + int'(cfg.qual_count);
  steps[4*3+3] = 1;

  standard_start(cfg, 1);
  min_events = 45;
  finish_checks_at(slot_end(50));
  expect_link_bits(6, 48, want, "error runs");
  expect_link_counts(int'(cfg.qual_count), steps, "error runs");
endtask

// Link frames

// Rewrites the header of the frame just queued on `link` with `mask` XORed into it, and the
// trailer CRC to match, so that only the ID fields are wrong
task automatic ports_rewrite_header(input int index, input int link, input word_t mask);
  int first;
  frame_t words;
  first = phy[link].beat_data.size() - FRAME_WORDS;
  if (first < 0 || !phy[link].beat_ctrl[first] || phy[link].beat_data[first][63:48] != SYNC_HEADER ||
      phy[link].beat_time[first] <= cycle + 1 || !src_by_index.exists(
          index
      )) begin
    fail($sformatf("slot %0d link %0d: no queued frame to rewrite at clock %0d", index, link, cycle
         ));
    return;
  end
  phy[link].beat_data[first] ^= mask;
  foreach (words[i]) words[i] = i < FRAME_WORDS - 1 ? phy[link].beat_data[first+i] : '0;
  phy[link].beat_data[first+FRAME_WORDS-1] = trailer_word(frame_crc(words, FRAME_WORDS - 1));

  // The frame is no longer clean, so the side checks expect no good verdict
  src_by_index[index].clean[link] = 0;
endtask

// Header ID fields that differ from the expected values in one high bit only: crossing ID bit 11,
// orbit ID bits 8 and 23 (both beyond the 8 bits that the output trailer carries) and link ID
// bit 3. Each is an id verdict. Frames start 4 clocks late so that the header can be rewritten
// after the slot has been prepared.
task automatic test_id_full_width();
  tb_config cfg;
  logic [47:0] want[int];
  int steps[int];
  int slot[4];
  int link[4];
  word_t mask[4];

  cfg = new();
  foreach (phy[l]) phy[l].skew = 4;
  slot = '{12, 15, 18, 21};
  link = '{0, 2, 4, NL - 1};
  mask = '{64'd1 << 47, 64'd1 << 35, 64'd1 << 20, 64'd1 << 11};
  standard_start(cfg, 1);
  min_events = 35;
  foreach (slot[i]) begin
    wait_clock(planned_start(slot[i]) + 1);
    ports_rewrite_header(slot[i], link[i], mask[i]);
    want[slot[i]] = 48'd1 << (ERR_ID + link[i]);
    steps[4*link[i]+1] = 1;
  end
  finish_checks_at(slot_end(32));
  expect_link_bits(6, 30, want, "ID fields in full");
  expect_link_counts(int'(cfg.qual_count), steps, "ID fields in full");
endtask

// Queues a whole, correct frame for slot `index` whose header comes one clock before the slot
// starts. The source sends no frame of its own for that slot or the one before, which keeps the
// two idle clocks between frames.
task automatic ports_early_frame(input int index, input int link);
  frame_t words;
  longint start;
  start = planned_start(index);
  wait_clock(planned_start(index - 1) + 10);
  if (phy[link].beat_time.size() != 0) begin
    fail($sformatf("link %0d: words still queued before the early frame", link));
    return;
  end
  foreach (words[i]) words[i] = '0;
  words[0] = header_word((src_bx_offset + 6 * index) % CROSSINGS, orbit_plan[0].number, link);
  words[FRAME_WORDS-1] = trailer_word(frame_crc(words, FRAME_WORDS - 1));
  for (int i = 0; i < FRAME_WORDS; i++) begin
    phy[link].beat_time.push_back(start - 1 + i);
    phy[link].beat_data.push_back(words[i]);
    phy[link].beat_ctrl.push_back(i == 0 || i == FRAME_WORDS - 1);
  end
endtask

// A header one clock before N(k) opens no frame, so the whole frame after it is ignored and slot
// k is missing. Two misses stay below ERR_LIMIT, so the link keeps its lock.
task automatic test_header_early();
  tb_config cfg;
  logic [47:0] want[int];
  int steps[int];
  int slot[2];
  int link[2];
  cfg  = new();
  slot = '{20, 30};
  link = '{3, 0};
  foreach (slot[i]) begin
    injection_plan[(slot[i]-1)*16+link[i]] = INJ_DROP;
    injection_plan[slot[i]*16+link[i]] = INJ_DROP;
    for (int k = slot[i] - 1; k <= slot[i]; k++) want[k] = 48'd1 << (ERR_MISSING + link[i]);
    steps[4*link[i]+2] = 2;
  end
  standard_start(cfg, 1);
  min_events = 35;
  foreach (slot[i]) ports_early_frame(slot[i], link[i]);
  finish_checks_at(slot_end(40));
  expect_link_bits(6, 38, want, "header before the slot start");
  expect_link_counts(int'(cfg.qual_count), steps, "header before the slot start");
endtask

// Memory counters

task automatic ports_expect_memory_counters(input int unsigned want[6], input string what);
  for (int i = 0; i < 6; i++) begin
    int unsigned data;
    bit error;
    apb_read(REG_EB_CORRECTED + 4 * i, data, error);
    if (error || data != want[i]) begin
      fail($sformatf(
           "%s: %s reads %0d (PSLVERR %0d), expected %0d",
           what,
           mem_counter_name(
               i
           ),
           data,
           error,
           want[i]
           ));
    end
  end
endtask

// CTRL.CLEAR zeroes the memory counters as well, and they count again after it. The events
// around the clear are empty, because the block adds an event's region counts some time after its
// verdict, and a count that lands after the clear would stay.
task automatic test_mem_counter_clear();
  tb_config cfg;
  int touched[$];
  int empty[$];
  int first;
  int second;
  cfg = new();
  mode_plan[16] = GEN_BUSY_REGIONS;
  for (int i = 24; i < 39; i++) mode_plan[i] = GEN_EMPTY;
  mem_flip(mem_flip_t'{12, MEM_EVENT, $urandom_range(3, 0), -1, mem_random_bit(), 0});
  mem_flip(mem_flip_t'{16, MEM_CANDIDATE, -1, 0, mem_random_bit(), 277});
  mem_flip(mem_flip_t
'{20, MEM_OUTPUT, $urandom_range(1, 0), $urandom_range(4, 0), mem_random_bit(), 396});
  mem_flip(mem_flip_t'{40, MEM_EVENT, 1, -1, mem_random_bit(), 0});
  mem_random_pair(first, second);
  mem_flip(mem_flip_t'{44, MEM_EVENT, 0, -1, first, 1});
  mem_flip(mem_flip_t'{44, MEM_EVENT, 0, -1, second, 1});
  mem_start(cfg, 60);
  min_events = 50;

  wait_clock(planned_start(30));
  ports_expect_memory_counters('{1, 0, 1, 0, 1, 0}, "before the clear");
  wait_clock(planned_start(34));
  wait_slot_phase(14);
  apb_write(REG_CTRL, CTRL_CLEAR);
  wait_clock(planned_start(36));
  ports_expect_memory_counters('{0, 0, 0, 0, 0, 0}, "after the clear");

  finish_checks_at(slot_end(52));
  ports_expect_memory_counters('{1, 1, 0, 0, 0, 0}, "at the end");
  if (mem_flips_done != mem_due.size()) begin
    fail($sformatf("%0d of %0d flips reached a buffer", mem_flips_done, mem_due.size()));
  end
  touched.push_back(44);
  mem_check_flags(touched, empty, empty);
endtask

function automatic bit spec_ports_test_known(string name);
  return name inside {"tb_register_map", "tb_core_reset_state", "tb_core_read_at_reset",
                      "tb_abort_apb_no_flip", "tb_link_up_on_verdict", "tb_error_run_cleared",
                      "tb_id_full_width", "tb_header_early", "tb_mem_counter_clear"};
endfunction

task automatic run_spec_ports_test(input string name);
  case (name)
    "tb_register_map": test_register_map();
    "tb_core_reset_state": test_core_reset_state();
    "tb_core_read_at_reset": test_core_read_at_reset();
    "tb_abort_apb_no_flip": test_abort_apb_no_flip();
    "tb_link_up_on_verdict": test_link_up_on_verdict();
    "tb_error_run_cleared": test_error_run_cleared();
    "tb_id_full_width": test_id_full_width();
    "tb_header_early": test_header_early();
    "tb_mem_counter_clear": test_mem_counter_clear();
    default: fail($sformatf("unknown test %s", name));
  endcase
  finish_test(cycle);
endtask
