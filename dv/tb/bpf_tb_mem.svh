// Memory error tests of the top-level testbench, included in bpf_tb

typedef enum int {
  MEM_EVENT     = 0,
  MEM_CANDIDATE = 1,
  MEM_OUTPUT    = 2
} mem_buffer_e;

// One planned flip: source slot, buffer, unit (link, 2 x region + bank, or output link), word
// within the event's half of the buffer, bit, and clock counted from W(k). An event buffer row
// below zero picks a valid object of the link instead: -1 the first, -2 the second, and
// MEM_SEEN_OBJECT the first whose loss changes an output word of the event. With that row, an
// event buffer unit below zero takes the first link that has such an object, from the first link
// of kind -1 - unit up. A candidate unit below zero picks bank -1 - unit of the region with the
// most candidates, and a candidate word below zero picks the rank of that region that
// mem_middle_rank finds. The clock
// MEM_WINDOW_START is the first clock of the word's window.
typedef struct {
  int index;
  mem_buffer_e buffer;
  int unit;
  int word;
  int bit_index;
  int offset;
} mem_flip_t;

// A flip placed on its clock
typedef struct {
  longint clock;
  mem_buffer_e buffer;
  int unit;
  int address;
  int bit_index;
  bit done;
} mem_due_t;

mem_flip_t mem_plan[$];
word_t mem_middle_above;
mem_due_t mem_due[$];
int mem_flips_done = 0;
int mem_edge_rows = 0;

localparam int unsigned REG_EB_CORRECTED = 'h720;
localparam int MEM_WINDOW_FIRST[3] = '{0, 277, 360};
localparam int MEM_WINDOW_LAST[3] = '{1, 284, 396};
localparam int MEM_WINDOW_START = -1000;
localparam int MEM_SEEN_OBJECT = -100;

// A payload word at the pins on clock t is in the event buffer from the edge of t + 2
localparam int MEM_WRITE_DELAY = 2;

function automatic int mem_address_bits(mem_buffer_e buffer);
  return buffer == MEM_CANDIDATE ? 4 : 6;
endfunction

// Row of the n-th valid object of a link in the source payload, -1 when there is none
function automatic int mem_valid_row(source_slot s, int link, int n);
  for (int row = 0; row < ROWS; row++) begin
    if (s.payload[row*16+link][63]) begin
      if (n == 0) return row;
      n--;
    end
  end
  return -1;
endfunction

// Row of the first valid object of a link whose loss changes an output word, from model runs on
// the source payload (every link delivered), -1 when there is none
function automatic int mem_seen_row(source_slot s, int link);
  longint unsigned payload[992];
  longint unsigned words[132];
  longint unsigned lost_words[132];
  int unsigned tag[4];
  tag = '{0, 0, 0, 0};
  payload = s.payload;
  bpf_model_event_direct(payload, 0, tag, words);
  for (int row = 0; row < ROWS; row++) begin
    if (!payload[row*16+link][63]) continue;
    payload[row*16+link] = '0;
    bpf_model_event_direct(payload, 0, tag, lost_words);
    payload[row*16+link] = s.payload[row*16+link];
    foreach (words[i]) if (lost_words[i] != words[i]) return row;
  end
  return -1;
endfunction

// Clock from W(k) on which the slot's own frame stored an event buffer row, or a large negative
// number when the frame did not write it
function automatic int mem_row_stored(source_slot s, int link, int row);
  if (row >= ROWS || phy[link].frame_nominal != s.start || row >= phy[link].rows_sent) begin
    return -SLOT_CLOCKS;
  end
  return int'(phy[link].row_time[row] + MEM_WRITE_DELAY - (s.start + DESKEW));
endfunction

// First clock of a word's window, counted from W(k)
function automatic int mem_window_first(source_slot s, mem_buffer_e buffer, int unit, int word);
  int stored;
  if (buffer != MEM_EVENT) return MEM_WINDOW_FIRST[buffer];
  stored = mem_row_stored(s, unit, word);
  return stored > MEM_WINDOW_FIRST[buffer] ? stored : MEM_WINDOW_FIRST[buffer];
endfunction

// Region with the most candidates in the event, from a run of the model on the source payload
// (every link delivered). The flips must hit candidates that reach the output, because the merge
// may skip a null rank.
function automatic int mem_busiest_region(source_slot s, int ranks);
  longint unsigned words[132];
  int unsigned tag[4];
  int count[9];
  int best;
  tag = '{0, 0, 0, 0};
  foreach (count[r]) count[r] = 0;
  bpf_model_event_direct(s.payload, 0, tag, words);
  for (int rank = 0; rank < 128; rank++) begin
    word_t word;
    int region;
    word = words[(rank%2)*OUT_WORDS+1+rank/2];
    if (!word[63]) continue;
    region = bpf_gen_core_region(int'($signed(word[46:36])), int'($signed(word[35:25])));
    if (region >= 0 && region < NR) count[region]++;
  end
  best = 0;
  for (int r = 1; r < NR; r++) if (count[r] > count[best]) best = r;
  if (count[best] < ranks) begin
    fail($sformatf("source slot %0d: no region with %0d candidates", s.index, ranks));
  end
  return best;
endfunction

// First rank of a region with a candidate of another region between it and the rank above it in
// the error-free output, so that a lost word there moves. -1 when there is none.
function automatic int mem_middle_rank(source_slot s, int region, output word_t above);
  longint unsigned words[132];
  int unsigned tag[4];
  int rank;
  int last;
  tag = '{0, 0, 0, 0};
  bpf_model_event_direct(s.payload, 0, tag, words);
  rank = 0;
  last = -1;
  for (int i = 0; i < 128; i++) begin
    word_t word;
    word = words[(i%2)*OUT_WORDS+1+i/2];
    if (!word[63]) continue;
    if (bpf_gen_core_region(int'($signed(word[46:36])), int'($signed(word[35:25]))) != region)
      continue;
    if (rank > 0 && i > last + 1) return rank;
    above = word;
    last  = i;
    rank++;
  end
  return -1;
endfunction

// Called once a source slot is prepared. The sequence number of the event is its source index,
// because the memory tests schedule every planned slot from the first bc0 without a skip.
function automatic void mem_slot_prepared(source_slot s);
  int flips[longint];
  int busiest = -1;
  foreach (mem_plan[i]) begin
    mem_flip_t plan;
    mem_due_t due;
    int word;
    int first;
    plan = mem_plan[i];
    if (plan.index != s.index) continue;
    word = plan.word;
    if (plan.buffer == MEM_CANDIDATE && word < 0) begin
      int rank;
      if (busiest < 0) busiest = mem_busiest_region(s, 8);
      rank = mem_middle_rank(s, busiest, mem_middle_above);
      if (rank < 0) begin
        fail($sformatf("source slot %0d: no rank of region %0d to move", s.index, busiest));
        continue;
      end
      plan.unit = 2 * busiest + rank % 2;
      word = rank / 2;
    end else if (plan.buffer == MEM_CANDIDATE && plan.unit < 0) begin
      if (busiest < 0) busiest = mem_busiest_region(s, 8);
      plan.unit = 2 * busiest - 1 - plan.unit;
    end
    if (plan.buffer == MEM_EVENT && word == MEM_SEEN_OBJECT) begin
      if (plan.unit < 0) begin
        int first_link;
        first_link = first_link_of(-1 - plan.unit);
        for (int link = first_link; link < NL; link++) begin
          plan.unit = link;
          word = mem_seen_row(s, link);
          if (word >= 0) break;
        end
      end else begin
        word = mem_seen_row(s, plan.unit);
      end
      if (word < 0) begin
        fail($sformatf(
             "source slot %0d: no object of link %0d changes the output", s.index, plan.unit));
        continue;
      end
    end else if (plan.buffer == MEM_EVENT && word < 0) begin
      word = mem_valid_row(s, plan.unit, -word - 1);
      if (word < 0) begin
        fail($sformatf("source slot %0d: link %0d has no valid object to flip", s.index, plan.unit
             ));
        continue;
      end
    end
    first = mem_window_first(s, plan.buffer, plan.unit, word);
    if (plan.buffer == MEM_EVENT && mem_row_stored(s, plan.unit, word) == 0) mem_edge_rows++;
    if (plan.offset == MEM_WINDOW_START) plan.offset = first;
    if (plan.offset < first || plan.offset > MEM_WINDOW_LAST[plan.buffer]) begin
      fail($sformatf(
           "flip at W + %0d outside W + %0d to W + %0d (buffer %0d unit %0d word %0d)",
           plan.offset,
           first,
           MEM_WINDOW_LAST[plan.buffer],
           plan.buffer,
           plan.unit,
           word
           ));
    end
    due.clock = s.start + DESKEW + plan.offset;
    due.buffer = plan.buffer;
    due.unit = plan.unit;
    due.address = (s.index & 1) << mem_address_bits(plan.buffer) | word;
    due.bit_index = plan.bit_index;
    due.done = 0;
    if (bpf_model_mem_flip(
            int'(due.buffer), due.unit, due.address, due.bit_index, longint'(due.clock - model_base)
        ) != 0) begin
      fail(
          $sformatf(
          "flip of buffer %0d unit %0d word %0d rejected by the model", plan.buffer, plan.unit, word
          ));
    end
    mem_due.push_back(due);
    $display("flip: source slot %0d buffer %0d unit %0d address %0d bit %0d at W + %0d (clock %0d)",
             s.index, plan.buffer, plan.unit, due.address, due.bit_index, plan.offset, due.clock);

    // A dropped input object leaves the source copy too, so that the side checks agree
    if (plan.buffer == MEM_EVENT) begin
      longint key;
      key = longint'(plan.unit) * 64 + word;
      flips[key] = flips.exists(key) ? flips[key] + 1 : 1;
      if (flips[key] == 2 && word < ROWS) s.payload[word*16+plan.unit] = '0;
    end
  end
endfunction

function automatic void mem_flip(input mem_flip_t flip);
  mem_plan.push_back(flip);
endfunction

// Next flip due for one buffer unit on the clock just past, for the flip hooks in bpf_tb
function automatic bit mem_take(input int buffer, input int unit, output int address,
                                output int bit_index);
  foreach (mem_due[i]) begin
    if (mem_due[i].clock == cycle - 1 && int'(mem_due[i].buffer) == buffer &&
        mem_due[i].unit == unit && !mem_due[i].done) begin
      mem_due[i].done = 1;
      address = mem_due[i].address;
      bit_index = mem_due[i].bit_index;
      mem_flips_done++;
      return 1;
    end
  end
  return 0;
endfunction

// Counter names in register order
function automatic string mem_counter_name(int i);
  string names[6] = '{
      "EB_CORRECTED",
      "EB_UNCORRECTABLE",
      "CB_CORRECTED",
      "CB_UNCORRECTABLE",
      "OB_CORRECTED",
      "OB_UNCORRECTABLE"
  };
  return names[i];
endfunction

// Reads the six counters once only empty events are in flight. Each read is checked against the
// model by the APB agent and here against the count that the test planned.
task automatic mem_check_counters(input int unsigned expected[6]);
  quiet_after = cycle;
  wait_clocks(10 * SLOT_CLOCKS);
  if (mem_flips_done != mem_due.size()) begin
    fail($sformatf("%0d of %0d flips reached a buffer", mem_flips_done, mem_due.size()));
  end
  for (int i = 0; i < 6; i++) begin
    int unsigned data;
    bit error;
    apb_read(REG_EB_CORRECTED + 4 * i, data, error);
    if (error || data != expected[i]) begin
      fail($sformatf(
           "%s reads %0d (PSLVERR %0d), %0d planned", mem_counter_name(i), data, error, expected[i]
           ));
    end
  end
endtask

function automatic bit mem_listed(int list[$], int index);
  foreach (list[i]) if (list[i] == index) return 1;
  return 0;
endfunction

// Error word and trailer bits of every event: ecc only on `ecc_slots`, the late error of link l
// only on `late_slots[l]`
function automatic void mem_check_flags(int ecc_slots[$], int late0[$], int late1[$]);
  foreach (sb.seen[i]) begin
    source_slot s;
    bit want_ecc;
    bit want_late[2];
    s = source_of(sb.seen[i]);
    if (s == null) continue;
    want_ecc = mem_listed(ecc_slots, s.index);
    want_late[0] = mem_listed(late0, s.index);
    want_late[1] = mem_listed(late1, s.index);
    if (sb.seen[i].error_word() [ERR_ECC] != want_ecc) begin
      fail($sformatf(
           "source slot %0d: ecc bit %0d, expected %0d",
           s.index,
           sb.seen[i].error_word() [ERR_ECC],
           want_ecc
           ));
    end
    for (int l = 0; l < 2; l++) begin
      if (sb.seen[i].words[l][65][30] != want_late[l]) begin
        fail($sformatf(
             "source slot %0d: link %0d late error %0d, expected %0d",
             s.index,
             l,
             sb.seen[i].words[l][65][30],
             want_late[l]
             ));
      end
    end
  end
  foreach (ecc_slots[i]) if (seen_of(ecc_slots[i]) == null) fail("no event of a touched slot");
endfunction

function automatic int mem_random_bit();
  return $urandom_range(71, 0);
endfunction

// Two different bits
function automatic void mem_random_pair(output int first, output int second);
  first  = $urandom_range(71, 0);
  second = (first + 1 + $urandom_range(70, 0)) % 72;
endfunction

// Common start: physics events, empty ones from `busy` on to keep long runs short
task automatic mem_start(input tb_config cfg, input int busy);
  for (int i = busy; i < 400; i++) mode_plan[i] = GEN_EMPTY;
  standard_start(cfg, 1);
endtask

// One single-bit flip in each buffer: the data is corrected and each counter counts one
task automatic test_mem_single();
  tb_config cfg;
  int empty[$];
  cfg = new();
  mode_plan[16] = GEN_BUSY_REGIONS;
  mem_flip(mem_flip_t'{12, MEM_EVENT, $urandom_range(LARGE ? 12 : 3, 0), -1, mem_random_bit(), 0});
  mem_flip(mem_flip_t'{16, MEM_CANDIDATE, -1, 0, mem_random_bit(), 277});
  mem_flip(mem_flip_t
'{20, MEM_OUTPUT, $urandom_range(1, 0), $urandom_range(4, 0), mem_random_bit(), 396});
  mem_start(cfg, 40);
  min_events = 30;
  finish_checks_at(slot_end(32));
  mem_check_counters('{1, 0, 1, 0, 1, 0});
  mem_check_flags(empty, empty, empty);
  expect_no_link_errors(6, 32, "single-bit flips");
endtask

// Double-bit flips: two words of one event in each buffer, and one more output word. Event and
// candidate buffers count events, the output buffer counts words. With `seen` set, the event
// buffer words are objects whose loss changes the output, on link 0 and on the first link from
// the first hadronic link up that has one, so that a word the block fails to drop shows in the
// comparison with the model.
task automatic test_mem_double(input bit seen = 0);
  tb_config cfg;
  int empty[$];
  int first;
  int second;
  int first_row;
  int second_row;
  int second_link;
  seen_event e;
  cfg = new();
  first_row = seen ? MEM_SEEN_OBJECT : -1;
  second_row = seen ? MEM_SEEN_OBJECT : -2;
  second_link = seen ? -1 - KIND_HAD : first_link_of(KIND_HAD);
  mode_plan[16] = GEN_BUSY_REGIONS;

  // Event buffer: two objects of event 12, one on the first track link and one on the first
  // hadronic link. The two bits of a word land on one clock, because the scrubber may correct a
  // first flip before a second one.
  mem_random_pair(first, second);
  mem_flip(mem_flip_t'{12, MEM_EVENT, 0, first_row, first, 0});
  mem_flip(mem_flip_t'{12, MEM_EVENT, 0, first_row, second, 0});
  mem_random_pair(first, second);
  mem_flip(mem_flip_t'{12, MEM_EVENT, second_link, second_row, first, 1});
  mem_flip(mem_flip_t'{12, MEM_EVENT, second_link, second_row, second, 1});

  // Candidate buffer: ranks 0 and 3 of one region in event 16
  mem_random_pair(first, second);
  mem_flip(mem_flip_t'{16, MEM_CANDIDATE, -1, 0, first, 277});
  mem_flip(mem_flip_t'{16, MEM_CANDIDATE, -1, 0, second, 277});
  mem_random_pair(first, second);
  mem_flip(mem_flip_t'{16, MEM_CANDIDATE, -2, 1, first, 284});
  mem_flip(mem_flip_t'{16, MEM_CANDIDATE, -2, 1, second, 284});

  // Output buffer: one word per link in event 20, one word of link 1 in event 24
  mem_random_pair(first, second);
  mem_flip(mem_flip_t'{20, MEM_OUTPUT, 0, 2, first, 360});
  mem_flip(mem_flip_t'{20, MEM_OUTPUT, 0, 2, second, 360});
  mem_random_pair(first, second);
  mem_flip(mem_flip_t'{20, MEM_OUTPUT, 1, 5, first, 396});
  mem_flip(mem_flip_t'{20, MEM_OUTPUT, 1, 5, second, 396});
  mem_random_pair(first, second);
  mem_flip(mem_flip_t'{24, MEM_OUTPUT, 1, 0, first, 380});
  mem_flip(mem_flip_t'{24, MEM_OUTPUT, 1, 0, second, 380});

  mem_start(cfg, 40);
  min_events = 30;
  finish_checks_at(slot_end(32));
  mem_check_counters('{0, 1, 0, 1, 0, 3});
  mem_check_flags('{12, 16}, '{20}, '{20, 24});

  // The lost candidate leaves a null with a candidate after it, the output words are nulls
  e = seen_of(16);
  if (e != null) begin
    bit gap;
    bit null_seen;
    gap = 0;
    null_seen = 0;
    for (int rank = 0; rank < 128; rank++) begin
      word_t word;
      word = e.words[rank%2][1+rank/2];
      if (word == 0) null_seen = 1;
      else if (null_seen) gap = 1;
    end
    if (!gap) fail("source slot 16: no null rank before a candidate");
  end
  e = seen_of(20);
  if (e != null && (e.words[0][3] != 0 || e.words[1][6] != 0)) begin
    fail("source slot 20: words with double-bit errors not sent as nulls");
  end
  e = seen_of(24);
  if (e != null && e.words[1][1] != 0) fail("source slot 24: rank 1 not sent as a null");
  expect_link_errors_only_ecc(6, 32);
endtask

// Two bits of a rank in the middle of a region's list, chosen so that the null it leaves moves
// up to follow the rank above it
task automatic test_mem_middle();
  tb_config cfg;
  int empty[$];
  int first;
  int second;
  seen_event e;
  cfg = new();
  mode_plan[16] = GEN_BUSY_REGIONS;
  mem_random_pair(first, second);
  mem_flip(mem_flip_t'{16, MEM_CANDIDATE, 0, -1, first, 280});
  mem_flip(mem_flip_t'{16, MEM_CANDIDATE, 0, -1, second, 280});
  mem_start(cfg, 40);
  min_events = 30;
  finish_checks_at(slot_end(32));
  mem_check_counters('{0, 0, 0, 1, 0, 0});
  mem_check_flags('{16}, empty, empty);

  e = seen_of(16);
  if (e != null) begin
    int place;
    place = -1;
    for (int rank = 0; rank < 127; rank++) begin
      if (e.words[rank%2][1+rank/2] == mem_middle_above) place = rank + 1;
    end
    if (place < 0) fail("source slot 16: the rank above the lost word is not sent");
    else if (e.words[place%2][1+place/2] != 0) begin
      fail($sformatf("source slot 16: output rank %0d after the rank above is not a null", place));
    end
  end
  expect_link_errors_only_ecc(6, 32);
endtask

// Link error bits stay clear; the ecc bit is checked on its own
function automatic void expect_link_errors_only_ecc(int from, int to);
  foreach (sb.seen[i]) begin
    source_slot s;
    s = source_of(sb.seen[i]);
    if (s == null || s.index < from || s.index >= to) continue;
    if (sb.seen[i].error_word() [47:0] != 0 || sb.seen[i].error_word() [63:58] != 0) begin
      fail($sformatf("source slot %0d has error word %016h", s.index, sb.seen[i].error_word()));
    end
  end
endfunction

// A word of a link that is down is never rewritten, so the scrubber must find and count its
// single-bit error within 128 slots. The release may read it first, and it still counts once.
task automatic test_mem_scrub();
  tb_config cfg;
  window_t down;
  int empty[$];
  longint flip_clock;
  cfg = new();
  mem_flip(mem_flip_t'{24, MEM_EVENT, NL - 1, $urandom_range(ROWS - 1, 0), mem_random_bit(), 0});
  mem_start(cfg, 30);

  // The link is back once the scrubber has had 128 slots, so that its counters settle
  flip_clock = planned_start(24) + DESKEW;
  down.link = NL - 1;
  down.from = planned_start(20) - 20;
  down.to = flip_clock + 129 * SLOT_CLOCKS;
  down_windows.push_back(down);
  min_events = 150;
  finish_checks_at(flip_clock + 132 * SLOT_CLOCKS);
  mem_check_counters('{1, 0, 0, 0, 0, 0});
  mem_check_flags(empty, empty, empty);
endtask

// Both banks of one candidate buffer at one address on one clock: two corrections
task automatic test_mem_banks();
  tb_config cfg;
  int empty[$];
  cfg = new();
  mode_plan[14] = GEN_BUSY_REGIONS;
  mode_plan[19] = GEN_BUSY_REGIONS;
  mem_flip(mem_flip_t'{14, MEM_CANDIDATE, -1, 0, mem_random_bit(), 281});
  mem_flip(mem_flip_t'{14, MEM_CANDIDATE, -2, 0, mem_random_bit(), 281});
  mem_flip(mem_flip_t'{19, MEM_CANDIDATE, -1, 1, mem_random_bit(), 278});
  mem_flip(mem_flip_t'{19, MEM_CANDIDATE, -2, 1, mem_random_bit(), 278});
  mem_start(cfg, 40);
  min_events = 30;
  finish_checks_at(slot_end(32));
  mem_check_counters('{0, 0, 4, 0, 0, 0});
  mem_check_flags(empty, empty, empty);
  expect_no_link_errors(6, 32, "flips in both banks");
endtask

// The event of a faulted slot carries the one link error bit of its fault
function automatic void mem_expect_link_error(int index, int error_bit);
  seen_event e;
  e = seen_of(index);
  if (e == null) fail($sformatf("no event for source slot %0d", index));
  else if (e.error_word() [47:0] != 48'(64'd1 << error_bit)) begin
    fail($sformatf(
         "source slot %0d: error word %016h, expected bit %0d alone among the link bits",
         index,
         e.error_word(),
         error_bit
         ));
  end
endfunction

// One bit of an event buffer row, on its own clock
function automatic void mem_flip_row(int index, int link, int row, int offset);
  mem_flip(mem_flip_t'{index, MEM_EVENT, link, row, mem_random_bit(), offset});
endfunction

// One bit in a word that a link delivered just before its mask takes effect, flipped on the first
// masked verdict of that half. The link sends nothing from then on, so only the verdict ends the
// delivered half, and the scrubber corrects the word without counting it. The link stays silent
// until the counters are read, at least 130 slots after the flip, so that the scrubber has read the
// word by then.
task automatic test_mem_masked();
  tb_config cfg;
  tb_config masked_cfg;
  int empty[$];
  int link;
  int first_masked;
  int row;
  int offset;
  longint silent_end;
  logic [47:0] none[int];
  cfg = new();
  link = $urandom_range(NL - 1, 0);
  first_masked = SLOTS_PER_ORBIT;
  mem_flip_row(12, (link + 1) % NL, $urandom_range(ROWS - 1, 0), 0);
  row = $urandom_range(ROWS - 1, 0);
  offset = $urandom_range(1, 0);
  mem_flip_row(first_masked, link, row, offset);
  for (int i = 24; i < first_masked + 150; i++) mode_plan[i] = GEN_EMPTY;
  for (int i = first_masked; i < first_masked + 150; i++) injection_plan[i*16+link] = INJ_DROP;
  $display("link %0d masked from source slot %0d on", link, first_masked);
  standard_start(cfg, 2);
  silent_end = planned_start(first_masked) + DESKEW + offset + 130 * SLOT_CLOCKS;

  // The mask is committed early in the first orbit and takes effect at the second orbit start
  wait_clock(first_bc0 + 2000);
  masked_cfg = cfg.clone();
  masked_cfg.link_mask = 1 << link;
  program_config(masked_cfg, 0);
  commit_config();
  if (cycle > orbit_plan[1].start - 1000) fail("mask committed too close to the orbit start");

  max_cycles = silent_end + CLOSING_READ_CLOCKS;
  min_events = first_masked + 120;
  finish_checks_at(silent_end);
  mem_check_counters('{1, 0, 0, 0, 0, 0});
  mem_check_flags(empty, empty, empty);
  expect_no_link_errors(6, first_masked + 127, "masked link");

  // A masked link sets no link bit, and every slot up to here has its event
  expect_link_bits(6, first_masked + 126, none, "masked link");
endtask

// One bit in a word written by an abandoned frame and one in a row that the frame left unwritten,
// which still holds the frame delivered two slots before. The abandoned frame's header ended the
// delivered half, so neither counts. The link then sends nothing for 130 slots, so that neither
// word is written again before the scrubber has read it.
task automatic test_mem_abandoned();
  tb_config cfg;
  int empty[$];
  int link;
  int choice;
  int written;
  injection_e fault;
  logic [47:0] want[int];
  cfg = new();
  link = $urandom_range(NL - 1, 0);
  choice = $urandom_range(2, 0);
  case (choice)
    0: begin
      fault   = INJ_SHORT;
      written = ROWS - 1;
    end
    1: begin
      fault   = INJ_BAD_CTRL;
      written = 20;
    end
    default: begin
      fault   = INJ_EXTRA_HEADER;
      written = 40;
    end
  endcase
  injection_plan[14*16+link] = fault;
  for (int i = 15; i < 145; i++) injection_plan[i*16+link] = INJ_DROP;
  mem_flip_row(12, (link + 1) % NL, $urandom_range(ROWS - 1, 0), 0);
  mem_flip_row(14, link, $urandom_range(written - 1, 0), $urandom_range(1, 0));
  mem_flip_row(14, link, $urandom_range(ROWS - 1, written), $urandom_range(1, 0));
  $display("link %0d: %s in source slot 14, rows 0 to %0d written", link, fault.name(),
           written - 1);
  mem_start(cfg, 24);
  min_events = 140;
  finish_checks_at(planned_start(14) + DESKEW + 130 * SLOT_CLOCKS);
  mem_check_counters('{1, 0, 0, 0, 0, 0});
  mem_check_flags(empty, empty, empty);
  mem_expect_link_error(14, ERR_MISSING + link);
  expect_no_link_errors(6, 14, "abandoned frame");

  // Missing while the link is silent, with its lock lost after ERR_LIMIT slots
  for (int i = 15; i <= 140; i++) want[i] = 48'(64'd1 << (ERR_MISSING + link));
  expect_link_bits(15, 140, want, "abandoned frame");
endtask

// One bit in a word of a complete frame with a crc or id verdict, and one in a frame of a link
// that is still qualifying. Neither frame is delivered, so neither word counts. The first link
// then sends nothing and the second is down, both until 130 slots after the crc or id frame, so
// that neither word is written again before the scrubber has read it.
task automatic test_mem_rejected();
  tb_config cfg;
  int empty[$];
  int link;
  int qualifying;
  int choice;
  int error_bit;
  injection_e fault;
  window_t down;
  longint silent_end;
  logic [47:0] want[int];
  cfg = new();
  link = $urandom_range(NL - 1, 0);
  qualifying = (link + 2) % NL;
  choice = $urandom_range(4, 0);
  case (choice)
    0: fault = INJ_CRC_PAYLOAD;
    1: fault = INJ_CRC_TRAILER;
    2: fault = INJ_CROSSING;
    3: fault = INJ_ORBIT;
    default: fault = INJ_LINK_ID;
  endcase
  error_bit = (fault inside {INJ_CRC_PAYLOAD, INJ_CRC_TRAILER} ? ERR_CRC : ERR_ID) + link;
  injection_plan[14*16+link] = fault;
  for (int i = 15; i < 145; i++) injection_plan[i*16+link] = INJ_DROP;
  mem_flip_row(2, qualifying, $urandom_range(ROWS - 1, 0), $urandom_range(1, 0));
  mem_flip_row(12, (link + 1) % NL, $urandom_range(ROWS - 1, 0), 0);
  mem_flip_row(14, link, $urandom_range(ROWS - 1, 0), $urandom_range(1, 0));
  $display("link %0d: %s in source slot 14", link, fault.name());
  mem_start(cfg, 24);

  // Down links do not hold the first resynchronization open, silent ones would
  silent_end = planned_start(14) + DESKEW + 130 * SLOT_CLOCKS;
  down.link = qualifying;
  down.from = planned_start(3);
  down.to = silent_end;
  down_windows.push_back(down);

  min_events = 140;
  finish_checks_at(silent_end);
  mem_check_counters('{1, 0, 0, 0, 0, 0});
  mem_check_flags(empty, empty, empty);

  // The down link is missing throughout, the faulted one from the slot after its fault on
  for (int i = 6; i <= 140; i++) begin
    want[i] = 48'(64'd1 << (ERR_MISSING + qualifying));
    if (i > 14) want[i][ERR_MISSING+link] = 1;
  end
  want[14][error_bit] = 1;
  expect_link_bits(6, 140, want, "rejected frame");
endtask

// Every frame of one link starts eight clocks late, so row 61 arrives at W - 2 and is stored on
// the edge of W itself, the latest a delivered row can be. Row 61 gets one bit on the first clock
// of its window in one event and two bits in another.
task automatic test_mem_late_row();
  tb_config cfg;
  int empty[$];
  int link;
  int first;
  int second;
  cfg = new();
  link = $urandom_range(NL - 1, 0);
  phy[link].skew = HEADER_WINDOW;
  mem_flip_row(12, link, ROWS - 1, MEM_WINDOW_START);
  mem_random_pair(first, second);
  mem_flip(mem_flip_t'{16, MEM_EVENT, link, ROWS - 1, first, MEM_WINDOW_START});
  mem_flip(mem_flip_t'{16, MEM_EVENT, link, ROWS - 1, second, MEM_WINDOW_START});
  $display("link %0d sends every frame %0d clocks late", link, HEADER_WINDOW);
  mem_start(cfg, 24);
  min_events = 20;
  finish_checks_at(slot_end(26));
  if (mem_edge_rows != 3) begin
    fail($sformatf("%0d of 3 flips hit a row stored on the edge of W", mem_edge_rows));
  end
  mem_check_counters('{1, 1, 0, 0, 0, 0});
  mem_check_flags('{16}, empty, empty);
  expect_link_errors_only_ecc(6, 26);
endtask

// Returns 0 when the name is not a memory test
task automatic mem_run_test(input string name, output bit known);
  known = 1;
  case (name)
    "tb_mem_single": test_mem_single();
    "tb_mem_double": test_mem_double();
    "tb_mem_scrub": test_mem_scrub();
    "tb_mem_banks": test_mem_banks();
    "tb_mem_middle": test_mem_middle();
    "tb_mem_masked": test_mem_masked();
    "tb_mem_abandoned": test_mem_abandoned();
    "tb_mem_rejected": test_mem_rejected();
    "tb_mem_late_row": test_mem_late_row();
    default: known = 0;
  endcase
endtask
