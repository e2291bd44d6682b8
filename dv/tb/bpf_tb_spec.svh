// Memory errors in words that reach no output, and commits just after a core reset

// Flips chosen once the source payload of their slot is known
typedef enum int {
  SPEC_BELOW_NULL,
  SPEC_UNDELIVERED,
  SPEC_UNWRITTEN_ROW,
  SPEC_UNPLACED
} spec_target_e;

typedef struct {
  int index;
  spec_target_e target;
  int unit;
  int bits;
  int offset;
} spec_flip_t;

class spec_clean_event;
  word_t ranks[128];
  word_t error_word;
endclass

spec_flip_t spec_plan[$];
spec_clean_event spec_clean[int];
int spec_unplaced_slot = -1;

// Error-free output of a source slot with every link delivered, and its candidates per region
function automatic spec_clean_event spec_direct(source_slot s, output int count[9]);
  longint unsigned words[132];
  int unsigned tag[4];
  spec_clean_event clean;
  clean = new();
  tag   = '{0, 0, 0, 0};
  foreach (count[r]) count[r] = 0;
  bpf_model_event_direct(s.payload, 0, tag, words);
  for (int rank = 0; rank < 128; rank++) begin
    word_t word;
    int region;
    word = words[(rank%2)*OUT_WORDS+1+rank/2];
    clean.ranks[rank] = word;
    if (!word[63]) continue;
    region = bpf_gen_core_region(int'($signed(word[46:36])), int'($signed(word[35:25])));
    if (region >= 0 && region < NR) count[region]++;
  end
  clean.error_word = words[OUT_WORDS];
  return clean;
endfunction

// Pushes the flips of one word, all on one clock
function automatic void spec_push(int index, mem_buffer_e buffer, int unit, int word, int bits,
                                  int offset);
  int first;
  int second;
  mem_random_pair(first, second);
  mem_flip(mem_flip_t'{index, buffer, unit, word, first, offset});
  if (bits == 2) mem_flip(mem_flip_t'{index, buffer, unit, word, second, offset});
endfunction

// Called before mem_slot_prepared, which then places the flips pushed here
function automatic void spec_slot_prepared(source_slot s);
  foreach (spec_plan[i]) begin
    spec_flip_t plan;
    plan = spec_plan[i];
    if (plan.target == SPEC_UNPLACED) begin
      if (s.index < plan.index || spec_unplaced_slot >= 0) continue;
    end else if (plan.index != s.index) begin
      continue;
    end
    case (plan.target)

      // A rank whose rank above is a null, in the region with the fewest candidates
      SPEC_BELOW_NULL: begin
        int count  [9];
        int region;
        int rank;
        spec_clean[s.index] = spec_direct(s, count);
        region = 0;
        for (int r = 1; r < NR; r++) if (count[r] < count[region]) region = r;
        if (count[region] > 30) begin
          fail($sformatf("source slot %0d: every region has more than 30 candidates", s.index));
          continue;
        end
        rank = $urandom_range(31, count[region] + 1);
        $display("source slot %0d: region %0d has %0d candidates, rank %0d gets %0d flips",
                 s.index, region, count[region], rank, plan.bits);
        spec_push(s.index, MEM_CANDIDATE, 2 * region + rank % 2, rank / 2, plan.bits, plan.offset);
      end

      // A valid object of a link that is not delivered, any row when it has none
      SPEC_UNDELIVERED: begin
        int row;
        row = mem_valid_row(s, plan.unit, 0);
        if (row < 0) row = $urandom_range(ROWS - 1, 0);
        spec_push(s.index, MEM_EVENT, plan.unit, row, plan.bits, plan.offset);
      end

      // A candidate of a region below its last output rank and the rank after that one, so that
      // it is sorted below output rank 127. The first slot from plan.index on that has one.
      SPEC_UNPLACED: begin
        int count[9];
        spec_clean_event clean;
        clean = spec_direct(s, count);
        for (int r = 0; r < NR; r++) begin
          int ranked;
          int rank;
          ranked = bpf_model_event_ranked(r);
          if (ranked < count[r] + 2) continue;
          rank = $urandom_range(ranked - 1, count[r] + 1);
          $display(
              "source slot %0d: region %0d has %0d candidates, %0d of them sent, rank %0d gets %0d flips",
              s.index, r, ranked, count[r], rank, plan.bits);
          spec_clean[s.index] = clean;
          spec_unplaced_slot  = s.index;
          spec_push(s.index, MEM_CANDIDATE, 2 * r + rank % 2, rank / 2, plan.bits, plan.offset);
          break;
        end
      end

      // Rows 62 and 63, which no frame writes
      default: begin
        spec_push(s.index, MEM_EVENT, plan.unit, $urandom_range(63, ROWS), plan.bits, plan.offset);
      end
    endcase
  end
endfunction

// The output ranks and the error word of a source slot against its error-free run, with only the
// ecc bit added
function automatic void spec_expect_unchanged(int index);
  seen_event e;
  word_t want;
  e = seen_of(index);
  if (e == null || !spec_clean.exists(index)) begin
    fail($sformatf("source slot %0d: no event or no error-free run", index));
    return;
  end
  for (int rank = 0; rank < 128; rank++) begin
    if (e.words[rank%2][1+rank/2] != spec_clean[index].ranks[rank]) begin
      fail($sformatf(
           "source slot %0d: output rank %0d is %016h, error-free %016h",
           index,
           rank,
           e.words[rank%2][1+rank/2],
           spec_clean[index].ranks[rank]
           ));
    end
  end
  want = spec_clean[index].error_word | 64'd1 << ERR_ECC;
  if (e.error_word() != want) begin
    fail($sformatf("source slot %0d: error word %016h, expected %016h", index, e.error_word(), want
         ));
  end
endfunction

// Two bits in a candidate rank below a null: the word is read, so the ecc bit is set and the
// event counts, and the output ranks stay as they were. One bit in another such rank is corrected
// and counted.
task automatic test_mem_below_null();
  tb_config cfg;
  int empty[$];
  cfg = new();
  spec_plan.push_back(spec_flip_t'{14, SPEC_BELOW_NULL, 0, 2, $urandom_range(284, 277)});
  spec_plan.push_back(spec_flip_t'{18, SPEC_BELOW_NULL, 0, 1, $urandom_range(284, 277)});
  mem_start(cfg, 24);
  min_events = 20;
  finish_checks_at(slot_end(26));
  mem_check_counters('{0, 0, 1, 1, 0, 0});
  mem_check_flags('{14}, empty, empty);
  spec_expect_unchanged(14);
  expect_link_errors_only_ecc(6, 26);
endtask

// Two bits in words that the release never reads: a link still qualifying, a masked link, and
// rows 62 and 63. None of them drops data or counts. One bit in row 62 is not counted either,
// because the word was never written. A single-bit flip on a delivered link shows that the
// counters work. Rows 62 and 63 and the masked link's words are never written, so the counters
// are read 129 slots after the last flip, once the scrubber has read every word at least once.
task automatic test_mem_unread();
  tb_config cfg;
  int empty[$];
  int masked;
  cfg = new();
  masked = $urandom_range(NL - 1, 1);
  cfg.link_mask = 1 << masked;
  spec_plan.push_back(spec_flip_t'{2, SPEC_UNDELIVERED, 0, 2, 0});
  spec_plan.push_back(spec_flip_t'{12, SPEC_UNDELIVERED, masked, 2, $urandom_range(1, 0)});
  spec_plan.push_back(spec_flip_t'{14, SPEC_UNWRITTEN_ROW, 0, 2, $urandom_range(1, 0)});
  spec_plan.push_back(spec_flip_t'{17, SPEC_UNWRITTEN_ROW, masked, 2, $urandom_range(1, 0)});
  spec_plan.push_back(spec_flip_t'{19, SPEC_UNWRITTEN_ROW, 0, 1, $urandom_range(1, 0)});
  mem_flip(mem_flip_t'{21, MEM_EVENT, 0, -1, mem_random_bit(), 0});
  $display("link %0d is masked", masked);
  mem_start(cfg, 26);
  min_events = 140;
  finish_checks_at(planned_start(21) + DESKEW + 129 * SLOT_CLOCKS);
  mem_check_counters('{1, 0, 0, 0, 0, 0});
  mem_check_flags(empty, empty, empty);
  expect_no_link_errors(6, 28, "unread words");
endtask

// Large build: two bits in a candidate that is sorted below output rank 127, in full-load events,
// which rank more than 128 candidates. The ecc bit is set and the output ranks stay as they were.
task automatic test_large_mem_unplaced();
  tb_config cfg;
  int empty[$];
  int touched[$];
  cfg = new();
  for (int i = 0; i < 24; i++) mode_plan[i] = GEN_FULL_LOAD;
  spec_plan.push_back(spec_flip_t'{10, SPEC_UNPLACED, 0, 2, $urandom_range(284, 277)});
  mem_start(cfg, 24);
  min_events = 20;
  finish_checks_at(slot_end(26));
  if (spec_unplaced_slot < 0) begin
    fail("no event with a candidate below output rank 127");
    return;
  end
  touched.push_back(spec_unplaced_slot);
  mem_check_counters('{0, 0, 0, 1, 0, 0});
  mem_check_flags(touched, empty, empty);
  spec_expect_unchanged(spec_unplaced_slot);
  expect_link_errors_only_ecc(6, 26);
endtask

// Window after a core reset in which the APB side may still see the core in reset
function automatic realtime spec_reset_window();
  return 8 * 2 * CLK_HALF + 4 * 2 * pclk_half;
endfunction

// Core clocks spanned by n pclk cycles, rounded up
function automatic int spec_pclk_clocks(int n);
  return int'($ceil(n * pclk_half / CLK_HALF));
endfunction

// Outcomes of the writes that started inside the window, for the summary
int spec_window_writes = 0;
int spec_window_refused = 0;

// Raw CTRL write issued now, with the time its setup phase is first sampled
task automatic spec_raw_write(input int unsigned data, output bit error, output realtime start);
  int unsigned rdata;
  int waits;
  fork
    apb_transfer(1, REG_CTRL, data, rdata, error, waits);
    begin
      do @(posedge pclk); while (!psel);
      start = $realtime;
    end
  join
endtask

// Polls STATUS until the copy is done and tells the model
task automatic spec_wait_copy();
  int unsigned status;
  bit error;
  int waits;
  status = 1;
  for (int polls = 0; polls < 1000 && status[0]; polls++) begin
    apb_transfer(0, REG_STATUS, 0, status, error, waits);
    if (error) fail("STATUS read with PSLVERR");
  end
  if (status[0]) fail("COMMIT_PENDING does not clear");
  if (bpf_model_commit_complete() != 0) fail("commit completed where the model cannot follow");
endtask

// STATUS against the model, with COMMIT_PENDING checked here because the agent masks it
task automatic spec_expect_status(input bit pending, input string what);
  int unsigned status;
  bit error;
  apb_read(REG_STATUS, status, error);
  if (status[0] != pending) begin
    fail($sformatf("%s: COMMIT_PENDING %0d, expected %0d", what, status[0], pending));
  end
endtask

// First events after a restart: the trailer epoch and the missing bit of the masked link show
// which bank they use, because no link is active yet
function automatic void spec_expect_bank(longint restart, int masked, bit committed, string what);
  int checked;
  checked = 0;
  foreach (sb.seen[i]) begin
    word_t trailer;
    word_t error_word;
    trailer = sb.seen[i].words[0][65];
    error_word = sb.seen[i].error_word();
    if (sb.seen[i].word0 < restart || trailer[29:20] > 2) continue;
    checked++;
    if (trailer[31] != committed || error_word[ERR_MISSING+masked] == committed) begin
      fail($sformatf(
           "%s: slot %0d has epoch %0d and missing bits %04h, link %0d masked %0s",
           what,
           trailer[29:20],
           trailer[31],
           error_word[ERR_MISSING+:16],
           masked,
           committed ? "in the new bank" : "nowhere"
           ));
    end
  end
  if (checked != 3) fail($sformatf("%s: %0d of the first 3 events seen", what, checked));
endfunction

// One core reset with a CTRL write issued `delay` core clocks after rst_ni rises, or during the
// reset when `delay` is negative. The shadow set masks one link first, so that the next events
// show which bank they use.
task automatic spec_commit_case(input tb_config cfg, input int delay, input int unsigned data);
  string what;
  longint reset_start;
  longint restart;
  realtime rise;
  realtime start;
  bit error;
  bit in_window;
  bit refused;
  int masked;
  int expected_error;
  int hold;
  int after;
  what = $sformatf("CTRL %0h at %0d clocks", data, delay);
  reset_start = cycle + 20;
  reset_from.push_back(reset_start);
  // Each write in the reset takes about three pclk cycles, so a slow pclk needs a longer reset
  // than the 150 or 400 clocks that the default period needs
  hold = delay < 0 ? spec_pclk_clocks(40) : spec_pclk_clocks(10);
  if (hold < (delay < 0 ? 350 : 100)) hold = delay < 0 ? 350 : 100;
  reset_to.push_back(reset_start + 50 + hold);
  wait_clock(reset_start + 50);
  masked = $urandom_range(NL - 1, 0);
  cfg.link_mask = 1 << masked;
  program_config(cfg, 0);
  apb_write(REG_STATUS, 2);

  // Deep inside the reset COMMIT alone is aborted, and with RESYNC or CLEAR it is refused. A
  // commit written after the window follows.
  if (delay < 0) begin
    apb_write(REG_CTRL, CTRL_COMMIT);
    spec_expect_status(0, {what, ", aborted"});
    apb_write(REG_LINK_QUAL, 32'h0404);
    apb_write(REG_STATUS, 2);
    apb_write(REG_CTRL, CTRL_COMMIT | CTRL_RESYNC);
    apb_write(REG_CTRL, CTRL_COMMIT | CTRL_CLEAR);
    spec_expect_status(0, {what, ", refused"});
    after = int'($ceil(spec_reset_window() / (2 * CLK_HALF))) + 8;
    delay = after > 40 ? after : 40;
  end
  if (rst_ni) begin
    fail($sformatf("%s: the core reset ended before the writes", what));
    return;
  end
  @(posedge rst_ni);
  rise = $realtime;
  repeat (delay) @(posedge clk);
  spec_raw_write(data, error, start);
  in_window = start - rise < spec_reset_window();

  // Inside the window either outcome is allowed and the model follows the one seen. COMMIT alone
  // never has PSLVERR, so its ABORT_CORE tells.
  refused   = 0;
  if (in_window) begin
    refused = error;
    if (data == CTRL_COMMIT) begin
      int unsigned status;
      bit read_error;
      int waits;
      apb_transfer(0, REG_STATUS, 0, status, read_error, waits);
      refused = status[1];
    end
    spec_window_writes++;
    if (refused) spec_window_refused++;
  end
  expected_error = refused ? bpf_model_apb_write_seen_in_reset(REG_CTRL, data) :
      bpf_model_apb_write(REG_CTRL, data);
  $display("%s: started %0.1f ns after the reset, %0s the window, %0s, PSLVERR %0d", what,
           (start - rise) / 1ns, in_window ? "inside" : "after",
           refused ? "as in reset" : "normal", error);
  if (int'(error) != expected_error) begin
    fail($sformatf("%s: PSLVERR %0d, expected %0d", what, error, expected_error));
  end
  if (refused) spec_expect_status(0, {what, ", as in reset"});
  else spec_wait_copy();
  apb_check(REG_STATUS);
  apb_check(REG_CORE_STATUS);

  // The first bc0 flips the epoch when the commit took effect
  restart = cycle + 300;
  restart_orbits(restart, 1);
  first_bc0 = restart;
  wait_clock(restart + 3 * SLOT_CLOCKS + DESKEW + LATENCY + OUT_WORDS + 20);
  apb_check(REG_CORE_STATUS);
  spec_expect_bank(restart, masked, !refused, what);
endtask

// CTRL.COMMIT written in a core reset, and alone or with RESYNC at six delays from the start of
// the window after it to well past its end
task automatic test_commit_after_reset();
  tb_config cfg;
  int step;
  cfg = new();
  standard_start(cfg, 1);
  min_events = 40;
  wait_clock(first_bc0 + 8 * SLOT_CLOCKS + DESKEW + LATENCY + OUT_WORDS);

  // Steps of 8 clocks while the window is short, longer ones so that the last delay stays at
  // least 8 clocks past the end of a longer window
  step = 8;
  while (5 * step * 2 * CLK_HALF < spec_reset_window() + 8 * 2 * CLK_HALF) step += 8;
  $display("reset window %0.1f ns, delays 0 to %0d clocks", spec_reset_window() / 1ns, 5 * step);

  spec_commit_case(cfg, -1, CTRL_COMMIT);
  for (int delay = 0; delay <= 5 * step; delay += step) begin
    spec_commit_case(cfg, delay, CTRL_COMMIT);
    spec_commit_case(cfg, delay, CTRL_COMMIT | CTRL_RESYNC);
  end
  $display("window writes: %0d, %0d of them taken as in reset", spec_window_writes,
           spec_window_refused);
  if (spec_window_writes == 0) fail("no write started inside the window");
  wait_clocks(10 * SLOT_CLOCKS);
endtask

task automatic spec_run_test(input string name, output bit known);
  known = 1;
  case (name)
    "tb_mem_below_null": test_mem_below_null();
    "tb_mem_unread": test_mem_unread();
    "tb_commit_after_reset": test_commit_after_reset();
    "tb_large_mem_unplaced": test_large_mem_unplaced();
    default: known = 0;
  endcase
endtask
