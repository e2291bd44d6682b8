// Recovery and load tests of the top-level testbench, included in bpf_tb

// Target of the recovery tests: realigned within one orbit
localparam int RECOVERY_SLOTS = SLOTS_PER_ORBIT;

// Model delivery and verdict of each link, by source slot index * 16 + link
bit model_delivered[longint];
int model_verdict[longint];

function automatic void recovery_popped(expected_event e, source_slot s);
  if (s == null) return;
  for (int link = 0; link < NL; link++) begin
    int verdict;
    int state;
    int delivered;
    bpf_model_event_link(link, verdict, state, delivered);
    model_delivered[longint'(s.index)*16+link] = delivered != 0;
    model_verdict[longint'(s.index)*16+link]   = verdict;
  end
endfunction

// Link verdicts and states, worked out here from what the source sent

typedef enum int {
  VERDICT_MISSING,
  VERDICT_CRC,
  VERDICT_ID,
  VERDICT_GOOD
} verdict_e;

typedef enum int {
  STATE_DOWN,
  STATE_HUNTING,
  STATE_QUALIFYING,
  STATE_ACTIVE
} state_e;

function automatic bit up_over(int link, longint from, longint to);
  for (longint t = from; t <= to; t++) if (!link_is_up(link, t)) return 0;
  return 1;
endfunction

function automatic verdict_e source_verdict(source_slot s, int link);
  if (!s.sent[link] || !up_over(link, s.start, s.start + DESKEW)) return VERDICT_MISSING;
  case (s.injection[link])
    INJ_NONE: return s.clean[link] ? VERDICT_GOOD : VERDICT_MISSING;
    INJ_CRC_PAYLOAD, INJ_CRC_TRAILER: return VERDICT_CRC;
    INJ_CROSSING, INJ_ORBIT, INJ_LINK_ID: return VERDICT_ID;
    default: return VERDICT_MISSING;
  endcase
endfunction

// Error bits 47:0 expected for every source slot from 0 to `count` - 1, and the lock losses per
// link, for a run with one resynchronization (the first bc0) and no masked link
function automatic void expected_link_bits(int count, int qual_count, int err_limit,
                                           output longint unsigned bits[$], output int lost[16]);
  state_e state[16];
  int run[16];
  int qual = qual_count == 0 ? 1 : qual_count;
  int limit = err_limit == 0 ? 1 : err_limit;
  bits.delete();
  foreach (lost[l]) lost[l] = 0;
  foreach (state[l]) begin
    state[l] = STATE_HUNTING;
    run[l]   = 0;
  end
  for (int index = 0; index < count; index++) begin
    source_slot s;
    longint unsigned word;
    word = 0;
    s = src_by_index.exists(index) ? src_by_index[index] : null;
    for (int link = 0; link < NL; link++) begin
      verdict_e verdict;
      verdict = s == null ? VERDICT_MISSING : source_verdict(s, link);
      if (s == null || !link_is_up(link, s.start + DESKEW)) begin
        word[ERR_MISSING+link] = 1;
        state[link] = STATE_DOWN;
        continue;
      end
      if (state[link] != STATE_ACTIVE) word[ERR_MISSING+link] = 1;
      else if (verdict == VERDICT_MISSING) word[ERR_MISSING+link] = 1;
      else if (verdict == VERDICT_CRC) word[ERR_CRC+link] = 1;
      else if (verdict == VERDICT_ID) word[ERR_ID+link] = 1;

      case (state[link])
        STATE_DOWN: state[link] = STATE_HUNTING;
        STATE_HUNTING, STATE_QUALIFYING: begin
          if (verdict != VERDICT_GOOD) begin
            state[link] = STATE_HUNTING;
          end else begin
            run[link]   = state[link] == STATE_HUNTING ? 1 : run[link] + 1;
            state[link] = run[link] >= qual ? STATE_ACTIVE : STATE_QUALIFYING;
            if (state[link] == STATE_ACTIVE) run[link] = 0;
          end
        end
        default: begin
          if (verdict == VERDICT_GOOD) begin
            run[link] = 0;
          end else begin
            run[link]++;
            if (run[link] >= limit) begin
              state[link] = STATE_HUNTING;
              lost[link]++;
            end
          end
        end
      endcase
    end
    bits.push_back(word);
  end
endfunction

// Every event of source slots `from` to `to` - 1 against the expected link bits, with the
// overflow bits free and every other bit zero
function automatic void check_link_bits(int from, int to, int qual_count, int err_limit,
                                        output int lost[16]);
  longint unsigned bits[$];
  int checked;
  expected_link_bits(to, qual_count, err_limit, bits, lost);
  checked = 0;
  for (int index = from; index < to; index++) begin
    seen_event e;
    word_t want;
    word_t got;
    e = seen_of(index);
    if (e == null) begin
      fail($sformatf("no output event of source slot %0d", index));
      continue;
    end
    want = bits[index];
    got = e.error_word();
    got[56:48] = 0;
    if (got != want) begin
      fail($sformatf(
           "source slot %0d: error word %016h, the link rules give %016h", index, got, want));
    end
    checked++;
  end
  $display("link bits: %0d events of source slots %0d to %0d checked", checked, from, to - 1);
endfunction

// Events whose error word is zero apart from overflow bits must also match the model word for
// word, which the scoreboard has counted
function automatic bit exact(seen_event e);
  word_t error_word;
  error_word = e.error_word();
  error_word[56:48] = 0;
  return e.matched && e.bad_words == 0 && error_word == 0;
endfunction

function automatic bit has_objects(source_slot s, int link);
  for (int row = 0; row < ROWS; row++) if (s.payload[row*16+link][63]) return 1;
  return 0;
endfunction

// Slot starts from link_up_i high at `up` up to and including the first event that delivers the
// link's words bit-exact, or -1 when no event does
function automatic int recovery_slots(int link, longint up, output int index_out);
  index_out = -1;
  foreach (sb.seen[i]) begin
    seen_event  e;
    source_slot s;
    e = sb.seen[i];
    s = source_of(e);
    if (s == null || e.start < up || !e.matched || e.bad_words != 0) continue;
    if (e.error_word() [ERR_CRC+link] || e.error_word() [ERR_ID+link]) continue;
    if (e.error_word() [ERR_MISSING+link] || !has_objects(s, link)) continue;
    if (!model_delivered.exists(longint'(s.index) * 16 + link)) continue;
    if (!model_delivered[longint'(s.index)*16+link]) continue;
    index_out = s.index;
    return int'((e.start - up) / SLOT_CLOCKS) + 1;
  end
  return -1;
endfunction

function automatic void report_recovery(string what, int link, longint up);
  int slots;
  int index;
  slots = recovery_slots(link, up, index);
  if (slots < 0) begin
    fail($sformatf("%s: link %0d never delivered bit-exact after clock %0d", what, link, up));
    return;
  end
  $display(
      "recovery: %s, link %0d delivered bit-exact from source slot %0d, %0d slots after link_up_i rose (target %0d)",
      what, link, index, slots, RECOVERY_SLOTS);
  if (slots > RECOVERY_SLOTS) begin
    fail($sformatf("%s: link %0d took %0d slots, target %0d", what, link, slots, RECOVERY_SLOTS));
  end
endfunction

task automatic check_lock_lost(input int lost[16]);
  for (int link = 0; link < NL; link++) begin
    int unsigned value;
    bit error;
    apb_read(REG_LINK_COUNT + 16 * link + 12, value, error);
    if (error || value != lost[link]) begin
      fail($sformatf(
           "link %0d lock lost reads %0d, the link rules give %0d", link, value, lost[link]));
    end
  end
endtask

task automatic expect_state(input longint at, input int link, input state_e want);
  int unsigned value;
  bit error;
  wait_clock(at);
  apb_read(REG_LINK_STATE, value, error);
  if (error || value[2*link+:2] != 2'(want)) begin
    fail($sformatf(
         "clock %0d: link %0d state %0d, expected %s", at, link, value[2*link+:2], want.name()));
  end
endtask

task automatic expect_counter(input int unsigned addr, input int unsigned want);
  int unsigned value;
  bit error;
  apb_read(addr, value, error);
  if (error || value != want)
    fail($sformatf("register %03h reads %0d, expected %0d", addr, value, want));
endtask

// Link drop in mid-orbit: link 1 (track) and link 3 (hadronic) down for several slots each

task automatic test_recover_link_down();
  tb_config cfg;
  window_t  track_window;
  window_t  had_window;
  int       lost         [16];
  int       qual;
  if (!$value$plusargs("qual=%d", qual)) qual = 4;
  cfg = new();
  cfg.qual_count = qual;
  bpf_gen_set("pileup_x10", 150);

  // A second orbit keeps traffic running while the counters are read at the end
  standard_start(cfg, 2);

  // Each window ends mid-slot, away from a header window and a deadline
  track_window.link = 1;
  track_window.from = planned_start(qual + 20) + 30;
  track_window.to   = planned_start(qual + 27) + 30;
  had_window.link   = 3;
  had_window.from   = planned_start(qual + 40) + 25;
  had_window.to     = planned_start(qual + 43) + 40;
  down_windows.push_back(track_window);
  down_windows.push_back(had_window);

  expect_state(planned_start(qual + 24), 1, STATE_DOWN);
  if (qual >= 3) expect_state(planned_start(qual + 30) + 20, 1, STATE_QUALIFYING);
  min_events = 2 * qual + 40;
  finish_checks_at(slot_end(2 * qual + 60));
  check_link_bits(qual + 2, 2 * qual + 60, qual, cfg.err_limit, lost);
  check_lock_lost(lost);
  report_recovery($sformatf("link down, QUAL_COUNT %0d", qual), 1, track_window.to);
  report_recovery($sformatf("link down, QUAL_COUNT %0d", qual), 3, had_window.to);
endtask

// Crossing or orbit ID slip on one link for `length` events, longer than ERR_LIMIT

task automatic test_recover_slip(input injection_e injection, input int link);
  tb_config cfg;
  int lost[16];
  int first;
  int length;
  longint good_again;
  cfg = new();
  first = 20;
  length = cfg.err_limit + 4;
  for (int i = first; i < first + length; i++) injection_plan[i*16+link] = injection;
  standard_start(cfg, 1);

  // HUNTING from the verdict of the ERR_LIMIT-th slipped event on
  expect_state(planned_start(first + cfg.err_limit) + 20, link, STATE_HUNTING);
  min_events = 50;
  finish_checks_at(slot_end(first + length + 30));
  check_link_bits(6, first + length + 30, cfg.qual_count, cfg.err_limit, lost);
  check_lock_lost(lost);
  if (lost[link] != 1)
    fail($sformatf("slip of %0d events gives %0d lock losses", length, lost[link]));
  for (int i = first; i < first + cfg.err_limit; i++) begin
    seen_event e;
    e = seen_of(i);
    if (e != null && !e.error_word() [ERR_ID+link]) begin
      fail($sformatf("source slot %0d: slipped ID on active link %0d not flagged id", i, link));
    end
  end

  // The first good frame after the slip counts as link_up_i for the recovery figure
  good_again = planned_start(first + length);
  report_recovery($sformatf("%s slip", injection == INJ_CROSSING ? "crossing" : "orbit"), link,
                  good_again);
endtask

// CRC error in the middle of an event on a track, a hadronic and the muon link

task automatic test_crc_midframe();
  tb_config cfg;
  int lost[16];
  int faults[3][2] = '{'{20, 0}, '{26, 3}, '{32, NL - 1}};
  cfg = new();
  bpf_gen_set("muon_pct", 100);
  foreach (faults[i]) injection_plan[faults[i][0]*16+faults[i][1]] = INJ_CRC_PAYLOAD;
  standard_start(cfg, 1);
  min_events = 40;
  finish_checks_at(slot_end(45));
  check_link_bits(6, 45, cfg.qual_count, cfg.err_limit, lost);
  foreach (faults[i]) begin
    seen_event e;
    word_t want;
    word_t got;
    e = seen_of(faults[i][0]);
    if (e == null) continue;
    want = 64'd1 << (ERR_CRC + faults[i][1]);
    got = e.error_word();
    got[56:48] = 0;
    if (got != want) begin
      fail($sformatf(
           "source slot %0d: CRC error on link %0d gives error word %016h",
           faults[i][0],
           faults[i][1],
           e.error_word()
           ));
    end
  end
  for (int index = 6; index < 45; index++) begin
    seen_event e;
    e = seen_of(index);
    if (e != null && !(index inside {20, 26, 32}) && !exact(e)) begin
      fail($sformatf("source slot %0d without a fault is not bit-exact", index));
    end
  end
endtask

// Event timeout: a frame whose trailer lands on W(k), on a track, a hadronic and the muon link

task automatic test_event_timeout();
  tb_config cfg;
  int lost[16];
  int faults[3][2] = '{'{20, 1}, '{26, 2}, '{32, NL - 1}};
  cfg = new();
  bpf_gen_set("muon_pct", 100);
  foreach (faults[i]) injection_plan[faults[i][0]*16+faults[i][1]] = INJ_TIMEOUT;
  foreach (phy[l]) phy[l].skew = l % 3;
  standard_start(cfg, 1);
  min_events = 40;
  finish_checks_at(slot_end(45));
  check_link_bits(6, 45, cfg.qual_count, cfg.err_limit, lost);
  foreach (faults[i]) begin
    seen_event e;
    source_slot s;
    word_t got;
    e = seen_of(faults[i][0]);
    s = src_by_index.exists(faults[i][0]) ? src_by_index[faults[i][0]] : null;
    if (e == null || s == null) continue;
    got = e.error_word();
    got[56:48] = 0;
    if (got != 64'd1 << (ERR_MISSING + faults[i][1])) begin
      fail($sformatf(
           "source slot %0d: timeout on link %0d gives error word %016h",
           faults[i][0],
           faults[i][1],
           e.error_word()
           ));
    end
  end
endtask

// Resynchronization during traffic, forced through CTRL.RESYNC or after a misplaced bc0. It is
// performed at the bc0 of orbit 1, which keeps the phase, so no slot is skipped.

task automatic test_resync(input bit after_bc0_error);
  tb_config cfg;
  longint resync;
  longint trigger;
  int first_new;
  int realigned;
  int flagged;
  cfg = new();
  bpf_gen_set("pileup_x10", 60);
  standard_start(cfg, 2);
  resync = orbit_plan[1].start;
  first_new = SLOTS_PER_ORBIT;
  trigger = planned_start(300) + 33;
  max_cycles = resync + 12000;
  if (after_bc0_error) bc0_extra[trigger] = 1;
  wait_clock(trigger);
  if (!after_bc0_error) apb_write(REG_CTRL, CTRL_RESYNC);
  min_events = 60;
  finish_checks_at(resync + (cfg.qual_count + 20) * SLOT_CLOCKS + DESKEW + LATENCY + OUT_WORDS);

  // The last old-phase slot has its verdict just after the resync, so every link is missing
  // there, but its good frames already count towards the new qualification. The resync bit
  // covers the new-phase slots that start before the last qualifying verdict.
  realigned = -1;
  flagged   = 0;
  foreach (sb.seen[i]) begin
    seen_event e;
    source_slot s;
    word_t want;
    word_t got;
    e = sb.seen[i];
    s = source_of(e);
    if (s == null || s.index < 6) continue;
    want = 0;
    if (s.index >= first_new - 1 && s.index < first_new + cfg.qual_count - 1) begin
      for (int link = 0; link < NL; link++) want[ERR_MISSING+link] = 1;
    end
    if (s.index >= first_new && s.index < first_new + cfg.qual_count) want[ERR_RESYNC] = 1;
    if (after_bc0_error && e.start >= trigger && e.start - SLOT_CLOCKS < trigger) begin
      want[ERR_BC0] = 1;
    end
    got = e.error_word();
    got[56:48] = 0;
    if (got != want) begin
      fail(
          $sformatf(
          "source slot %0d (slot %0d): error word %016h, expected %016h", s.index, e.slot, got, want
          ));
    end
    flagged += got[ERR_RESYNC];
    if (realigned < 0 && s.index >= first_new && exact(e)) realigned = s.index - first_new + 1;
  end
  expect_counter(REG_RESYNCS, 2);
  expect_counter(REG_BC0_ERRORS, after_bc0_error ? 1 : 0);
  expect_counter(REG_SKIPPED, 0);
  if (realigned < 0 || realigned > RECOVERY_SLOTS) begin
    fail($sformatf("output not realigned within %0d slots of the resync", RECOVERY_SLOTS));
  end
  $display(
      "recovery: %s, %0d events flagged resync, bit-exact again %0d slots after the resync (target %0d)",
      after_bc0_error ? "resync after a misplaced bc0" : "resync through CTRL.RESYNC", flagged,
      realigned, RECOVERY_SLOTS);
endtask

// Load: 24 hadronic clusters in the core of every region, 72 over links 2 and 3, and a track
// on every word of links 0 and 1

task automatic test_load_hadronic();
  tb_config cfg;
  int heavy;
  cfg = new();
  for (int i = 0; i < 40; i++) mode_plan[i] = i % 4 == 3 ? GEN_PHYSICS : GEN_FULL_LOAD;
  standard_start(cfg, 1);
  min_events = 30;
  finish_checks_at(slot_end(40));
  heavy = 0;
  for (int index = 6; index < 40; index++) begin
    seen_event e;
    source_slot s;
    int tracks;
    int clusters;
    e = seen_of(index);
    s = src_by_index.exists(index) ? src_by_index[index] : null;
    if (e == null || s == null || s.mode != GEN_FULL_LOAD) continue;
    tracks   = 0;
    clusters = 0;
    for (int row = 0; row < ROWS; row++) begin
      tracks += int'(s.payload[row*16+0][63]) + int'(s.payload[row*16+1][63]);
      clusters += int'(s.payload[row*16+2][63]) + int'(s.payload[row*16+3][63]);
    end
    if (tracks != 2 * ROWS || clusters != 72) begin
      fail($sformatf("source slot %0d carries %0d tracks and %0d clusters", index, tracks, clusters
           ));
    end
    if (!exact(e)) fail($sformatf("source slot %0d at full load is not bit-exact", index));
    heavy++;
  end
  if (heavy < 20) fail($sformatf("only %0d full load events", heavy));
  $display("load: %0d events with 72 hadronic clusters and 124 tracks, all bit-exact", heavy);
  expect_no_link_errors(6, 40, "load");
endtask

// Orbit IDs of every event against the source's own count of bc0 pulses. Slots between an
// orbit start that missed its bc0 and the late bc0 belong to the late orbit, whose number the
// missed start already gave unless an ocr came after it.
function automatic int source_orbit(longint start);
  int number;
  number = -1;
  foreach (orbit_plan[e]) begin
    longint nominal;
    if (orbit_plan[e].start <= start) begin
      number = orbit_plan[e].number;
      continue;
    end
    if (e == 0) break;
    nominal = orbit_plan[e-1].start + ORBIT_CLOCKS;
    if (start >= nominal && orbit_plan[e].start - nominal < ORBIT_CLOCKS / 2) begin
      bit ocr_before;
      ocr_before = 0;
      foreach (ocr_at[t]) if (t > orbit_plan[e-1].start && t <= nominal) ocr_before = 1;
      number = ocr_before ? 0 : (orbit_plan[e-1].number + 1) & 24'hFFFFFF;
    end
    break;
  end
  return number;
endfunction

function automatic void check_source_orbits();
  int checked;
  checked = 0;
  foreach (sb.seen[i]) begin
    seen_event e;
    int want;
    e = sb.seen[i];
    if (!e.matched) continue;
    want = source_orbit(e.start);
    for (int l = 0; l < 2; l++) begin
      if (int'(e.words[l][65][7:0]) != (want & 255)) begin
        fail($sformatf(
             "slot %0d starting at %0d: link %0d trailer orbit %0d, source count %0d",
             e.slot,
             e.start,
             l,
             e.words[l][65][7:0],
             want
             ));
      end
    end
    checked++;
  end
  $display("orbit IDs: %0d events checked against the source's bc0 count", checked);
endfunction

// Late bc0 past half an orbit. The bc0 of orbit 1 comes 19,602 clocks or more after the orbit
// start that missed it, so both orbit starts count and the expected orbit ID runs one above the
// source's count until an ocr_i pulse zeroes both.

typedef struct {
  longint start;
  int number;
} orbit_start_t;

function automatic bit ocr_between(longint from, longint to);
  foreach (ocr_at[t]) if (t > from && t <= to) return 1;
  return 0;
endfunction

// Orbit starts of the timebase and their numbers, from the orbit plan. A plan entry later than
// its due start leaves a start without bc0, and the bc0 then resynchronizes. That second start
// keeps the number only when it is less than half an orbit after the first.
function automatic void timebase_starts(output orbit_start_t starts[$]);
  starts.delete();
  foreach (orbit_plan[e]) begin
    longint due;
    orbit_start_t previous;
    orbit_start_t next;
    if (e == 0) begin
      starts.push_back('{orbit_plan[0].start, 0});
      continue;
    end
    previous = starts[$];
    due = previous.start + ORBIT_CLOCKS;
    if (orbit_plan[e].start > due) begin
      next.start  = due;
      next.number = ocr_between(previous.start, due) ? 0 : (previous.number + 1) & 24'hFFFFFF;
      starts.push_back(next);
      previous = next;
    end
    next.start = orbit_plan[e].start;
    if (ocr_between(previous.start, next.start)) next.number = 0;
    else if (next.start > previous.start && next.start - previous.start < ORBIT_CLOCKS / 2)
      next.number = previous.number;
    else next.number = (previous.number + 1) & 24'hFFFFFF;
    starts.push_back(next);
  end
endfunction

function automatic int timebase_orbit(const ref orbit_start_t starts[$], longint start);
  int number;
  number = -1;
  foreach (starts[i]) if (starts[i].start <= start) number = starts[i].number;
  return number;
endfunction

// Every link's error bits and the resync bit of every event, from what the source sent and the
// timebase's orbit numbers. Resynchronizations are performed at `resyncs`, and a clean frame
// whose orbit ID is not the expected one gets the verdict id.
function automatic void past_error_bits(
    const ref orbit_start_t starts[$], input longint resyncs[$], int qual_count, int err_limit,
    output longint unsigned bits[$], output int lost[16], output int id_frames);
  state_e state[16];
  int run[16];
  longint resync_from[$];
  longint resync_to[$];
  int next_resync;
  int qual = qual_count == 0 ? 1 : qual_count;
  int limit = err_limit == 0 ? 1 : err_limit;
  bits.delete();
  id_frames   = 0;
  next_resync = 0;
  foreach (lost[l]) lost[l] = 0;
  foreach (state[l]) begin
    state[l] = STATE_HUNTING;
    run[l]   = 0;
  end

  // Verdicts in slot order
  foreach (sb.seen[i]) begin
    seen_event e;
    source_slot s;
    longint verdict_at;
    longint unsigned word;
    bit all_active;
    e = sb.seen[i];
    word = 0;
    if (!e.matched) begin
      bits.push_back(word);
      continue;
    end
    s = source_of(e);
    verdict_at = e.start + DESKEW;
    while (next_resync < resyncs.size() && resyncs[next_resync] < verdict_at) begin
      foreach (state[l]) begin
        if (state[l] inside {STATE_QUALIFYING, STATE_ACTIVE}) state[l] = STATE_HUNTING;
      end
      resync_from.push_back(resyncs[next_resync]);
      resync_to.push_back(-1);
      next_resync++;
    end
    all_active = 1;
    for (int link = 0; link < NL; link++) begin
      verdict_e verdict;
      verdict = s == null ? VERDICT_MISSING : source_verdict(s, link);
      if (verdict == VERDICT_GOOD && s.orbit != timebase_orbit(starts, e.start)) begin
        verdict = VERDICT_ID;
        id_frames++;
      end
      if (!link_is_up(link, verdict_at)) begin
        word[ERR_MISSING+link] = 1;
        state[link] = STATE_DOWN;
        all_active = 0;
        continue;
      end
      if (state[link] != STATE_ACTIVE) word[ERR_MISSING+link] = 1;
      else if (verdict == VERDICT_MISSING) word[ERR_MISSING+link] = 1;
      else if (verdict == VERDICT_CRC) word[ERR_CRC+link] = 1;
      else if (verdict == VERDICT_ID) word[ERR_ID+link] = 1;

      case (state[link])
        STATE_DOWN: state[link] = STATE_HUNTING;
        STATE_HUNTING, STATE_QUALIFYING: begin
          if (verdict != VERDICT_GOOD) begin
            state[link] = STATE_HUNTING;
          end else begin
            run[link]   = state[link] == STATE_HUNTING ? 1 : run[link] + 1;
            state[link] = run[link] >= qual ? STATE_ACTIVE : STATE_QUALIFYING;
            if (state[link] == STATE_ACTIVE) run[link] = 0;
          end
        end
        default: begin
          if (verdict == VERDICT_GOOD) begin
            run[link] = 0;
          end else begin
            run[link]++;
            if (run[link] >= limit) begin
              state[link] = STATE_HUNTING;
              run[link]   = 0;
              lost[link]++;
            end
          end
        end
      endcase
      if (state[link] != STATE_ACTIVE) all_active = 0;
    end
    if (all_active && resync_to.size() > 0 && resync_to[$] < 0) resync_to[$] = verdict_at;
    bits.push_back(word);
  end

  // A slot started during a resynchronization carries the resync bit
  foreach (sb.seen[i]) begin
    if (!sb.seen[i].matched) continue;
    foreach (resync_from[r]) begin
      if (sb.seen[i].start >= resync_from[r] &&
          (resync_to[r] < 0 || sb.seen[i].start < resync_to[r])) begin
        bits[i][ERR_RESYNC] = 1;
      end
    end
  end
endfunction

task automatic expect_all_links(input longint at, input state_e want);
  int unsigned value;
  bit error;
  wait_clock(at);
  apb_read(REG_LINK_STATE, value, error);
  for (int link = 0; link < NL; link++) begin
    if (error || value[2*link+:2] != 2'(want)) begin
      fail($sformatf(
           "clock %0d: link %0d state %0d, expected %s", at, link, value[2*link+:2], want.name()));
    end
  end
endtask

task automatic expect_resync_status(input longint at, input bit want);
  int unsigned value;
  bit error;
  wait_clock(at);
  apb_read(REG_CORE_STATUS, value, error);
  if (error || value[2] != want) begin
    fail($sformatf("clock %0d: CORE_STATUS %08h, resync in progress expected %0d", at, value, want
         ));
  end
endtask

task automatic test_bc0_late_past();
  tb_config cfg;
  int delay;
  longint missed;
  longint resync_at;
  longint ocr_clock;
  longint recover_at;
  longint resyncs[$];
  longint previous_start;
  orbit_start_t starts[$];
  longint unsigned bits[$];
  int lost[16];
  int id_frames;
  int skips;
  int skipped;
  int ahead;
  int flagged;
  int realigned;
  int verdicts;
  int polls;
  int id_count;
  if (!$value$plusargs("late=%d", delay)) delay = ORBIT_CLOCKS / 2;
  if (delay < ORBIT_CLOCKS / 2 || delay >= ORBIT_CLOCKS) begin
    fail($sformatf("+late=%0d is not past half an orbit and within one orbit", delay));
  end
  cfg = new();
  bpf_gen_set("pileup_x10", 20);
  standard_start(cfg, 3);

  // bc0 of orbit 1 late, ocr in the middle of orbit 1
  missed = orbit_plan[1].start;
  shift_orbits(1, delay);
  resync_at = orbit_plan[1].start;
  recover_at = orbit_plan[2].start;
  ocr_clock = resync_at + ORBIT_CLOCKS / 2 + 33;
  ocr_at[ocr_clock] = 1;
  renumber_orbits();
  for (int k = 0; k < SLOTS_PER_ORBIT; k++) begin
    orbit_ahead[resync_at+src_frame_offset+k*SLOT_CLOCKS] = 1;
  end
  timebase_starts(starts);
  resyncs.push_back(first_bc0);
  resyncs.push_back(resync_at);
  $display("late bc0 %0d clocks after the missed orbit start at %0d, ocr at %0d", delay, missed,
           ocr_clock);
  foreach (starts[i])
    $display("timebase orbit start at %0d, number %0d", starts[i].start, starts[i].number);

  // No link qualifies between the late bc0 and the orbit start after the ocr. Each read falls
  // between two verdicts, so a single good frame would show as QUALIFYING.
  polls = 0;
  for (
      longint t = resync_at + src_frame_offset + SLOT_CLOCKS; t < recover_at; t += SLOT_CLOCKS
  ) begin
    expect_all_links(t + 10, STATE_HUNTING);
    if (cycle >= t + DESKEW)
      fail($sformatf("LINK_STATE read of the slot at %0d ends at %0d", t, cycle));
    if (polls == 10) expect_resync_status(t + 30, 1);
    polls++;
  end
  expect_resync_status(recover_at - 30, 1);
  expect_all_links(recover_at + src_frame_offset + (cfg.qual_count + 1) * SLOT_CLOCKS + 40,
                   STATE_ACTIVE);
  expect_resync_status(recover_at + src_frame_offset + (cfg.qual_count + 2) * SLOT_CLOCKS, 0);

  min_events = 1000;
  max_cycles = recover_at + 15000;
  finish_checks_at(recover_at + (cfg.qual_count + 20) * SLOT_CLOCKS + DESKEW + LATENCY + OUT_WORDS);

  // Trailer orbit IDs against the timebase rules, and one above the source between the late bc0
  // and the orbit start after the ocr
  ahead = 0;
  foreach (sb.seen[i]) begin
    seen_event e;
    source_slot s;
    int want;
    e = sb.seen[i];
    if (!e.matched) continue;
    want = timebase_orbit(starts, e.start);
    for (int l = 0; l < 2; l++) begin
      if (int'(e.words[l][65][7:0]) != (want & 255)) begin
        fail($sformatf(
             "slot %0d starting at %0d: link %0d trailer orbit %0d, timebase rules give %0d",
             e.slot,
             e.start,
             l,
             e.words[l][65][7:0],
             want
             ));
      end
    end
    s = source_of(e);
    if (s == null || e.start < resync_at || e.start >= recover_at) continue;
    if (want != ((s.orbit + 1) & 24'hFFFFFF)) begin
      fail($sformatf("slot start %0d: orbit %0d expected, source count %0d", e.start, want, s.orbit
           ));
    end
    ahead++;
  end
  if (ahead < SLOTS_PER_ORBIT - 2)
    fail($sformatf("only %0d events ran ahead of the source", ahead));

  // Model verdict id on every clean frame of orbit 1
  verdicts = 0;
  foreach (sb.seen[i]) begin
    source_slot s;
    s = source_of(sb.seen[i]);
    if (s == null || sb.seen[i].start < resync_at || sb.seen[i].start >= recover_at) continue;
    for (int link = 0; link < NL; link++) begin
      longint key;
      int verdict;
      key = longint'(s.index) * 16 + link;
      if (source_verdict(s, link) != VERDICT_GOOD) continue;
      verdict = model_verdict.exists(key) ? model_verdict[key] : -1;
      if (verdict != int'(VERDICT_ID)) begin
        fail($sformatf(
             "source slot %0d link %0d: model verdict %0d, expected id", s.index, link, verdict));
      end
      verdicts++;
    end
  end

  // Error bits of every event against the link rules
  past_error_bits(starts, resyncs, cfg.qual_count, cfg.err_limit, bits, lost, id_frames);
  flagged   = 0;
  realigned = -1;
  foreach (sb.seen[i]) begin
    seen_event e;
    word_t want;
    word_t got;
    e = sb.seen[i];
    if (!e.matched) continue;
    got = e.error_word();
    want = bits[i];
    got[63:59] = 0;
    got[57:48] = 0;
    if (got != want) begin
      fail($sformatf(
           "slot %0d starting at %0d: error word %016h, the link rules give %016h",
           e.slot,
           e.start,
           e.error_word(),
           want
           ));
    end
    if (e.start >= resync_at && e.start < recover_at && got[ERR_RESYNC] &&
        got[ERR_MISSING+:NL] == {NL{1'b1}}) begin
      flagged++;
    end
    if (realigned < 0 && e.start >= recover_at && exact(e)) begin
      realigned = int'((e.start - recover_at) / SLOT_CLOCKS) + 1;
    end
  end
  if (flagged != ahead)
    fail($sformatf("%0d of %0d events ahead of the source flagged", flagged, ahead));
  if (id_frames != verdicts)
    fail($sformatf("%0d id frames in the link rules, %0d in the model", id_frames, verdicts));

  // Skip at the late bc0 when the new slot 0 follows an old slot start within 66 clocks
  previous_start = -1;
  for (longint t = missed + src_frame_offset; t < resync_at; t += SLOT_CLOCKS) previous_start = t;
  skips   = resync_at + src_frame_offset - previous_start < SLOT_CLOCKS ? 1 : 0;
  skipped = 0;
  foreach (sb.seen[i]) skipped += sb.seen[i].error_word() [ERR_SKIPPED];
  if (skipped != skips)
    fail($sformatf("%0d events carry the skipped bit, expected %0d", skipped, skips));

  // Id and lock-lost counters
  expect_counter(REG_RESYNCS, 2);
  expect_counter(REG_SKIPPED, skips);
  for (int link = 0; link < NL; link++) begin
    id_count = 0;
    foreach (bits[i]) id_count += int'(bits[i][ERR_ID+link]);
    expect_counter(REG_LINK_COUNT + 16 * link + 4, id_count);
    expect_counter(REG_LINK_COUNT + 16 * link + 12, lost[link]);
  end

  if (realigned < 0 || realigned > RECOVERY_SLOTS) begin
    fail($sformatf(
         "output not realigned within %0d slots of the orbit start after the ocr", RECOVERY_SLOTS));
  end
  $display(
      "late bc0 past half an orbit: %0d events one orbit ahead of the source, %0d flagged resync with every link missing, %0d clean frames with verdict id in the model",
      ahead, flagged, verdicts);
  $display(
      "recovery: ocr_i, bit-exact again %0d slots after the orbit start that follows it (target %0d)",
      realigned, RECOVERY_SLOTS);
endtask

// Slots of the specification's schedule around a resynchronization

typedef struct {
  longint start;
  int slot;
  bit skipped;
  bit resync;
} planned_slot_t;

// Slot starts from `from` to `to` around the resynchronization at `resync`: the old phase from
// the first bc0 stops before that clock, the new phase counts it as c = 0, and its slot 0 drops
// out when expected_skips() says so. Only the first new-phase event must carry the resync bit,
// because later ones depend on how fast the links qualify.
function automatic void planned_slots(longint resync, longint from, longint to,
                                      output planned_slot_t slots[$]);
  int skips;
  slots.delete();
  for (longint orbit_start = first_bc0; orbit_start < resync; orbit_start += ORBIT_CLOCKS) begin
    for (int k = 0; k < SLOTS_PER_ORBIT; k++) begin
      longint n;
      n = orbit_start + src_frame_offset + longint'(k) * SLOT_CLOCKS;
      if (n >= resync) break;
      if (n >= from && n <= to) slots.push_back('{n, k, 1'b0, 1'b0});
    end
  end
  skips = expected_skips(resync);
  for (int k = skips; k < SLOTS_PER_ORBIT; k++) begin
    longint n;
    n = resync + src_frame_offset + longint'(k) * SLOT_CLOCKS;
    if (n > to) break;
    if (n >= from) slots.push_back('{n, k, 1'(k == skips && skips != 0), 1'(k == skips)});
  end
endfunction

// Events of the block whose slot start, taken from word 0, lies within three slots of the
// resynchronization, against the planned slots: start, slot index and crossing ID of the
// trailer, and the skipped and resync bits
function automatic void check_schedule_around(longint resync);
  planned_slot_t plan[$];
  seen_event got[$];
  longint from;
  longint to;
  from = resync - 3 * SLOT_CLOCKS;
  to   = resync + src_frame_offset + 3 * SLOT_CLOCKS;
  planned_slots(resync, from, to, plan);
  foreach (sb.seen[i]) begin
    longint start;
    start = sb.seen[i].word0 - (DESKEW - 1 + LATENCY);
    if (start >= from && start <= to) got.push_back(sb.seen[i]);
  end
  if (got.size() != plan.size()) begin
    fail($sformatf(
         "%0d events start from %0d to %0d around the resynchronization at %0d, the schedule has %0d",
         got.size(),
         from,
         to,
         resync,
         plan.size()
         ));
  end
  foreach (plan[i]) begin
    seen_event e;
    word_t trailer;
    int crossing;
    longint start;
    string note;
    crossing = (src_bx_offset + 6 * plan[i].slot) % CROSSINGS;
    note = "";
    if (plan[i].skipped) note = {note, ", after a skip"};
    if (plan[i].resync) note = {note, ", first of the new phase"};
    $display("schedule: slot %0d at %0d (resync at %0d)%s", plan[i].slot, plan[i].start, resync,
             note);
    if (i >= got.size()) break;
    e = got[i];
    trailer = e.words[0][65];
    start = e.word0 - (DESKEW - 1 + LATENCY);
    if (start != plan[i].start || int'(trailer[29:20]) != plan[i].slot ||
        int'(trailer[19:8]) != crossing) begin
      fail($sformatf(
           "event %0d around the resynchronization at %0d: slot %0d crossing %0d at %0d, the schedule gives slot %0d crossing %0d at %0d",
           i,
           resync,
           trailer[29:20],
           trailer[19:8],
           start,
           plan[i].slot,
           crossing,
           plan[i].start
           ));
    end
    if (e.error_word() [ERR_SKIPPED] != plan[i].skipped) begin
      fail($sformatf(
           "slot %0d at %0d: skipped bit %0d, expected %0d",
           plan[i].slot,
           plan[i].start,
           e.error_word() [ERR_SKIPPED],
           plan[i].skipped
           ));
    end
    if (plan[i].start < resync && e.error_word() [ERR_RESYNC]) begin
      fail($sformatf("old-phase slot %0d at %0d carries the resync bit", plan[i].slot, plan[i].start
           ));
    end
    if (plan[i].resync && !e.error_word() [ERR_RESYNC]) begin
      fail($sformatf(
           "first new-phase slot %0d at %0d lacks the resync bit", plan[i].slot, plan[i].start));
    end
  end
endfunction

// A late bc0 on the clock where old-phase slot 1 of the missed orbit would start, moved by
// `offset` clocks. The frame offset comes from +frame_offset=N (23 unless given).
task automatic test_bc0_shift_slot(input int offset);
  int frame_offset;
  if (!$value$plusargs("frame_offset=%d", frame_offset)) frame_offset = 23;
  test_bc0_shift(effective_offset(frame_offset) + SLOT_CLOCKS + offset, frame_offset);
endtask

task automatic run_recovery(output bit found);
  found = 1;
  case (test_name)
    "tb_recover_link_down": test_recover_link_down();
    "tb_recover_bx_slip": test_recover_slip(INJ_CROSSING, 0);
    "tb_recover_orbit_slip": test_recover_slip(INJ_ORBIT, 3);
    "tb_crc_midframe": test_crc_midframe();
    "tb_event_timeout": test_event_timeout();
    "tb_resync_ctrl": test_resync(0);
    "tb_resync_bc0_error": test_resync(1);
    "tb_load_hadronic": test_load_hadronic();
    "tb_bc0_late_far": test_bc0_shift(ORBIT_CLOCKS / 2 - 1);
    "tb_bc0_late_past": test_bc0_late_past();
    "tb_bc0_shift_on_slot": test_bc0_shift_slot(0);
    "tb_bc0_shift_before_slot": test_bc0_shift_slot(-1);
    "tb_bc0_shift_after_slot": test_bc0_shift_slot(1);
    default: found = 0;
  endcase
endtask
