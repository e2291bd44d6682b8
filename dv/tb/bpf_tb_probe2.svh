// Link counts of zero, one-clock link drops, crc ahead of id, and a second commit before the flip

// Link error bits [47:0] of source slots from..to against the rules, zero where none is listed
function automatic void expect_link_bits(int from, int to, const ref logic [47:0] want[int],
                                         input string what);
  for (int index = from; index <= to; index++) begin
    seen_event e;
    logic [47:0] expected;
    e = seen_of(index);
    expected = want.exists(index) ? want[index] : '0;
    if (e == null) begin
      fail($sformatf("%s: no event of source slot %0d", what, index));
    end else if (e.error_word() [47:0] !== expected) begin
      fail($sformatf(
           "%s: source slot %0d has link bits %012h, expected %012h",
           what,
           index,
           e.error_word() [47:0],
           expected
           ));
    end
  end
endfunction

// Link counters at the end of a run. Every link first misses the slots of its first
// qualification, `base_missing` of them, and the faults add their steps.
task automatic expect_link_counts(input int base_missing, const ref int steps[int],
                                  input string what);
  string names[4] = '{"crc", "id", "missing", "lock lost"};
  for (int l = 0; l < NL; l++) begin
    for (int c = 0; c < 4; c++) begin
      int unsigned value;
      bit error;
      int want;
      want = steps.exists(4 * l + c) ? steps[4*l+c] : 0;
      if (c == 2) want += base_missing;
      apb_read(REG_LINK_COUNT + 16 * l + 4 * c, value, error);
      if (error || value != want) begin
        fail($sformatf(
             "%s: link %0d %s counter reads %0d (PSLVERR %0d), expected %0d",
             what,
             l,
             names[c],
             value,
             error,
             want
             ));
      end
    end
  end
endtask

// QUAL_COUNT and ERR_LIMIT of 0 act as 1. Every link is delivered from slot 1, and a single
// missing frame (link 2, slot 20) or crc frame (link 0, slot 26) loses the lock at once and
// costs one more slot of qualification.
task automatic test_qual_limit_zero();
  tb_config cfg;
  logic [47:0] want[int];
  int steps[int];

  cfg = new();
  cfg.qual_count = 0;
  cfg.err_limit = 0;
  injection_plan[20*16+2] = INJ_DROP;
  injection_plan[26*16+0] = INJ_CRC_PAYLOAD;
  standard_start(cfg, 1);
  min_events = 40;

  finish_checks_at(slot_end(42));

  want[0] = '0;
  for (int l = 0; l < NL; l++) want[0][ERR_MISSING+l] = 1;
  want[20] = 48'd1 << (ERR_MISSING + 2);
  want[21] = 48'd1 << (ERR_MISSING + 2);
  want[26] = 48'd1 << (ERR_CRC + 0);
  want[27] = 48'd1 << (ERR_MISSING + 0);
  expect_link_bits(0, 40, want, "QUAL_COUNT and ERR_LIMIT 0");

  steps[4*2+2] = 2;
  steps[4*2+3] = 1;
  steps[4*0+0] = 1;
  steps[4*0+2] = 1;
  steps[4*0+3] = 1;
  expect_link_counts(1, steps, "QUAL_COUNT and ERR_LIMIT 0");
endtask

// link_up_i low for one clock. Inside a frame (link 0 on its header, link 1 in mid-frame, link 3
// on its trailer) the frame is abandoned and the link requalifies over the next QUAL_COUNT good
// frames. Before the header (link 5) the frame still counts as the first good one. We hold every
// frame at a skew of 8 so that each drop comes after the verdict of the slot before, which would
// otherwise see the link hunting and flag it one slot earlier.
task automatic test_link_up_one_clock();
  tb_config cfg;
  logic [47:0] want[int];
  int steps[int];
  int slot[4];
  int link[4];
  int offset[4];
  int first[4];
  int headers_checked;

  cfg = new();
  foreach (phy[l]) phy[l].skew = HEADER_WINDOW;
  standard_start(cfg, 1);
  min_events = 40;

  slot = '{16, 20, 24, 28};
  link = '{0, 1, 3, 5};
  offset = '{8, 30, 71, 7};
  first = '{0, 0, 0, 1};
  foreach (slot[i]) begin
    window_t w;
    w.link = link[i];
    w.from = planned_start(slot[i]) + offset[i];
    w.to   = w.from + 1;
    down_windows.push_back(w);
  end

  // The drops must hit the header and trailer clocks as sent
  headers_checked = 0;
  foreach (slot[i]) begin
    int size;
    longint start;
    start = planned_start(slot[i]);
    wait_clock(start + 1);
    size = phy[link[i]].beat_time.size();
    if (size < FRAME_WORDS || phy[link[i]].beat_time[size-FRAME_WORDS] != start + 8 ||
        phy[link[i]].beat_time[size-1] != start + 71) begin
      fail($sformatf(
           "slot %0d link %0d: frame not sent on clocks 8 to 71 of the slot", slot[i], link[i]));
    end else begin
      headers_checked++;
    end
  end

  finish_checks_at(slot_end(44));

  foreach (slot[i]) begin
    int missing;
    missing = int'(cfg.qual_count) + 1 - first[i];
    for (int k = slot[i]; k < slot[i] + missing; k++) begin
      if (!want.exists(k)) want[k] = '0;
      want[k][ERR_MISSING+link[i]] = 1;
    end
    steps[4*link[i]+2] = missing;
  end
  expect_link_bits(6, 42, want, "link_up_i low for one clock");
  expect_link_counts(int'(cfg.qual_count), steps, "link_up_i low for one clock");
  $display("link up one clock: %0d frames placed as planned", headers_checked);
endtask

// Flips bit 0 of a word of the frame just queued on `link`, counted back from its trailer
task automatic corrupt_queued(input int link, input int from_end);
  int index;
  index = phy[link].beat_data.size() - 1 - from_end;
  if (index < 1 || !phy[link].beat_ctrl[$] ||
      phy[link].beat_data[$][63:48] != SYNC_TRAILER || phy[link].beat_time[index] <= cycle + 1) begin
    fail($sformatf("link %0d: no queued frame to corrupt at clock %0d", link, cycle));
    return;
  end
  phy[link].beat_data[index] ^= 64'd1;
endtask

// A frame with a CRC error and an ID error takes the crc verdict. Each of the three ID faults
// goes with a flipped payload word or trailer CRC.
task automatic test_crc_before_id();
  tb_config cfg;
  logic [47:0] want[int];
  int steps[int];
  int slot[3];
  int link[3];
  int from_end[3];

  cfg = new();
  slot = '{20, 22, 24};
  link = '{0, 3, 4};
  from_end = '{32, 0, 1};
  injection_plan[slot[0]*16+link[0]] = INJ_CROSSING;
  injection_plan[slot[1]*16+link[1]] = INJ_ORBIT;
  injection_plan[slot[2]*16+link[2]] = INJ_LINK_ID;
  standard_start(cfg, 1);
  min_events = 35;

  foreach (slot[i]) begin
    wait_clock(planned_start(slot[i]) + 1);
    corrupt_queued(link[i], from_end[i]);
  end
  finish_checks_at(slot_end(36));

  foreach (slot[i]) begin
    want[slot[i]] = 48'd1 << (ERR_CRC + link[i]);
    steps[4*link[i]+0] = 1;
  end
  expect_link_bits(6, 34, want, "crc and id in one frame");
  expect_link_counts(int'(cfg.qual_count), steps, "crc and id in one frame");
endtask

// Two commits complete between the flip of the first bc0 and the start of orbit 1. The first
// masks the muon link and sets the neutral minimum to 40, the second unmasks it and sets 24. The
// flip must bring the second set alone.
task automatic test_commit_before_flip();
  tb_config old_cfg;
  tb_config first_set;
  tb_config second_set;
  longint flip;
  int unsigned data;
  bit error;
  int epoch_before;
  int first_epoch;
  int small_before;
  int between_after;
  int muons_after;

  old_cfg = new();
  bpf_gen_set("pileup_x10", 100);
  bpf_gen_set("muon_pct", 60);
  standard_start(old_cfg, 2);
  flip = orbit_plan[1].start;
  max_cycles = flip + 8000;
  min_events = 550;

  first_set = old_cfg.clone();
  first_set.link_mask = 1 << (NL - 1);
  first_set.neutral_pt_min = 40;
  first_set.zcut = 12;
  second_set = first_set.clone();
  second_set.link_mask = 0;
  second_set.neutral_pt_min = 24;

  wait_clock(first_bc0 + 700);
  apb_read(REG_CORE_STATUS, data, error);
  epoch_before = int'(data[0]);
  program_config(first_set, 0);
  commit_config();
  program_config(second_set, 0);
  commit_config();
  apb_read(REG_CORE_STATUS, data, error);
  if (cycle >= flip - 100) fail("both commits not done well before the flip");
  if (error || int'(data[0]) != epoch_before) begin
    fail($sformatf(
         "CORE_STATUS %08h (PSLVERR %0d) before the flip, epoch was %0d", data, error, epoch_before
         ));
  end

  wait_clock(flip + 200);
  apb_read(REG_CORE_STATUS, data, error);
  if (error || int'(data[0]) == epoch_before) begin
    fail($sformatf(
         "CORE_STATUS %08h (PSLVERR %0d) after the flip, epoch was %0d", data, error, epoch_before
         ));
  end
  finish_checks_at(flip + 3000);

  // One epoch change, at the flip, with the second set's mask and minimum after it
  first_epoch   = -1;
  small_before  = 0;
  between_after = 0;
  muons_after   = 0;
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
      fail($sformatf("slot %0d after the flip: muon link flagged missing", e.slot));
    end
    for (int l = 0; l < 2; l++) begin
      for (int w = 1; w <= 64; w++) begin
        word_t c;
        c = e.words[l][w];
        if (!c[63]) continue;
        if (e.start >= flip && c[24:22] == 3) muons_after++;
        if (!(c[24:22] inside {3'd4, 3'd5})) continue;
        if (e.start < flip && c[62:47] < 24) small_before++;
        if (e.start >= flip && c[62:47] < 24) begin
          fail($sformatf("slot %0d after the flip has a neutral of pT %0d", e.slot, c[62:47]));
        end
        if (e.start >= flip && c[62:47] >= 24 && c[62:47] < 40) between_after++;
      end
    end
  end
  if (small_before == 0) fail("no neutral below 24 before the flip");
  if (between_after == 0) fail("no neutral of pT 24 to 39 after the flip");
  if (muons_after == 0) fail("no muon after the flip");
  $display("commit before flip: %0d neutrals of pT 24 to 39 and %0d muons after the flip",
           between_after, muons_after);
endtask
