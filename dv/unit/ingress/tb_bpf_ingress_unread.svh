// Single-bit flips in event buffer words that the release never reads

localparam int SilentLink = 1;
localparam int RejectLink = 2;
localparam int MaskedLink = 3;

// Writes of the masked link and of link 0 while watched
bit          watch_writes = 0;
int unsigned masked_writes = 0;
int unsigned link0_writes = 0;

always @(posedge clk) begin
  if (watch_writes) begin
    masked_writes += int'(u_dut.g_link[MaskedLink].write);
    link0_writes += int'(u_dut.g_link[0].write);
  end
end

function automatic logic [ECC_WORD_W-1:0] stored(input int l, input logic [6:0] addr);
  case (l)
    SilentLink: return u_dut.g_link[SilentLink].u_buffer.u_ecc_ram.u_ram.mem_q[addr];
    RejectLink: return u_dut.g_link[RejectLink].u_buffer.u_ecc_ram.u_ram.mem_q[addr];
    default: return u_dut.g_link[MaskedLink].u_buffer.u_ecc_ram.u_ram.mem_q[addr];
  endcase
endfunction

// One flip on this clock into a word of the half of slot e, and whether the model lets it count
task automatic flip_row(input int l, input event_c e, input int row, input bit counts);
  logic [6:0] addr;
  addr = {e.tag.seq[0], 6'(row)};
  expect_true($sformatf(
              "link %0d slot %0d: half %0d delivered %b want %b",
              l,
              e.tag.slot,
              addr[6],
              m_half[l][addr[6]],
              counts
              ), m_half[l][addr[6]] == counts);
  if (counts && !e.deliver[l]) outstanding_singles[l]++;
  flips[l].push_back('{addr: addr, bit_index: $urandom_range(ECC_WORD_W - 1)});
  ->flip_go;
endtask

// Waits until the scrubber has written the word back, at most 128 slots
task automatic await_scrub(input int l, input logic [6:0] addr, input logic [ECC_WORD_W-1:0] clean,
                           input string what);
  longint from;
  from = now;
  run_cycles(1);
  expect_true($sformatf("%s: flip reached the word", what), stored(l, addr) != clean);
  while (stored(l, addr) != clean && now < from + 128 * SLOT_CLOCKS) run_cycles(1);
  expect_true($sformatf("%s: scrubber corrected the word", what), stored(l, addr) == clean);
  $display("%s: corrected after %0d clocks", what, now - from);
endtask

task automatic expect_pulses(input int l, input int unsigned counted_before,
                             input int unsigned want, input string what);
  expect_true($sformatf(
              "%s: link %0d counted %0d scrub corrections, want %0d",
              what,
              l,
              scrub_pulses_by_link[l] - counted_before,
              want
              ), scrub_pulses_by_link[l] - counted_before == want);
endtask

task automatic unread_flips();
  event_c e;
  int row;
  logic [6:0] addr;
  logic [ECC_WORD_W-1:0] clean;
  int unsigned counted_before[NumLinks];
  kind_e rejected[$];

  // Every link active
  run_slots(8);
  foreach (counted_before[l]) counted_before[l] = scrub_pulses_by_link[l];

  // Silent slot after a delivered frame of its parity: the half still holds that frame, so the
  // scrubber counts the flip once
  only_parity[SilentLink] = int'(events[$].tag.seq[0]);
  run_slots(1);
  e = events[$];
  run_cycles(DEADLINE_OFFSET);
  row   = $urandom_range(Rows - 1);
  addr  = {e.tag.seq[0], 6'(row)};
  clean = stored(SilentLink, addr);
  flip_row(SilentLink, e, row, 1'b1);
  await_scrub(SilentLink, addr, clean, "silent slot");
  run_cycles(8);
  expect_pulses(SilentLink, counted_before[SilentLink], 1, "silent slot");
  only_parity[SilentLink] = -1;
  run_slots(4);

  // Abandoned and rejected frames: written, never read and never counted
  rejected = {KIND_TRUNCATED, KIND_EXTRA, KIND_SLOW, KIND_BAD_CTRL, KIND_CRC, KIND_BX, KIND_UP_LOW};
  foreach (rejected[i]) begin
    next_kind[RejectLink]  = rejected[i];
    force_skew[RejectLink] = 0;
    run_slots(1);
    e = events[$];
    run_cycles(DEADLINE_OFFSET);
    flip_row(RejectLink, e, $urandom_range(Rows - 1), 1'b0);
    run_slots(rejected[i] == KIND_UP_LOW ? 8 : 3);
  end

  // A rejected frame that nothing overwrites is still corrected
  next_kind[RejectLink]   = KIND_CRC;
  only_parity[RejectLink] = int'(!events[$].tag.seq[0]);
  run_slots(1);
  e = events[$];
  run_cycles(DEADLINE_OFFSET);
  row   = $urandom_range(Rows - 1);
  addr  = {e.tag.seq[0], 6'(row)};
  clean = stored(RejectLink, addr);
  flip_row(RejectLink, e, row, 1'b0);
  await_scrub(RejectLink, addr, clean, "crc frame");
  only_parity[RejectLink] = -1;
  run_slots(4);
  expect_pulses(RejectLink, counted_before[RejectLink], 0, "rejected frames");

  // Masked link, silent first: the word left from its last delivered frame is corrected but not
  // counted, because the masked verdict gave up its half
  cfg_want[1] = cfg_want[0];
  cfg_want[1].link_mask[MaskedLink] = 1'b1;
  phase_kind[MaskedLink] = KIND_NONE;
  epoch_want = 1'b1;
  run_slots(1);
  e = events[$];
  expect_true("first masked slot has epoch 1", e.tag.epoch == 1'b1);
  run_cycles(10);
  watch_writes = 1;
  run_cycles(DEADLINE_OFFSET - 10);
  row   = $urandom_range(Rows - 1);
  addr  = {e.tag.seq[0], 6'(row)};
  clean = stored(MaskedLink, addr);
  flip_row(MaskedLink, e, row, 1'b0);
  await_scrub(MaskedLink, addr, clean, "masked and silent");

  // Masked link with good frames: nothing is written
  phase_kind[MaskedLink] = KIND_GOOD;
  run_slots(1);
  e = events[$];
  run_cycles(DEADLINE_OFFSET);
  row   = $urandom_range(Rows - 1);
  addr  = {e.tag.seq[0], 6'(row)};
  clean = stored(MaskedLink, addr);
  flip_row(MaskedLink, e, row, 1'b0);
  await_scrub(MaskedLink, addr, clean, "masked with frames");
  run_slots(2);
  epoch_want = 1'b0;
  run_slots(1);
  watch_writes = 0;
  expect_true($sformatf("masked link wrote %0d words, link 0 wrote %0d", masked_writes, link0_writes
              ), masked_writes == 0 && link0_writes >= 3 * Rows);
  expect_pulses(MaskedLink, counted_before[MaskedLink], 0, "masked link");

  // Unmasked again: the next delivered frame counts through the release
  e = events[$];
  run_cycles(DEADLINE_OFFSET + T_RELEASE);
  expect_true("unmasked link delivers at once", e.deliver[MaskedLink]);
  row = $urandom_range(Rows - 1);
  e.flip[MaskedLink][row] = 1;
  flip_row(MaskedLink, e, row, 1'b1);
  run_slots(3);
  expect_pulses(MaskedLink, counted_before[MaskedLink], 0, "unmasked link");

  foreach (counted_before[l]) begin
    if (l != SilentLink) expect_pulses(l, counted_before[l], 0, "unread words");
  end
  $display("%0d checks, %0d errors, %0d reports", checks, errors, reports_seen);
  if (errors == 0) begin
    $display("PASS ingress unread words");
    $finish;
  end else begin
    $display("FAIL ingress unread words");
    $fatal(1, "ingress unread words failed");
  end
endtask
