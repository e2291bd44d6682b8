// Scrubbing of a cut frame that is the only frame of its buffer slot

// Link 0 sends a frame one payload word short as the first frame after reset, which lands in
// slot 0 of its buffer, and never writes that slot again. A single-bit flip in the last written
// row must then be corrected by the scrubber within 128 slots, because nothing else reads it.
task automatic cut_frame_scrub();
  event_c first;
  longint flip_at;
  int unsigned pulses_before;

  next_kind[0] = KIND_TRUNCATED;
  run_slots(1);
  first = events[$];
  expect_true("first slot after reset has sequence parity 0", first.tag.seq[0] == 1'b0);
  only_parity[0] = 1;

  // Flip after the release has read the slot
  run_cycles(int'(first.w + T_ROW0 + Rows + 4 - now));
  flips[0].push_back('{addr: {1'b0, 6'(Rows - 2)}, bit_index: $urandom_range(ECC_WORD_W - 1)});
  outstanding_singles[0]++;
  pulses_before = scrub_pulses_link0;
  flip_at = now;
  ->flip_go;

  while (scrub_pulses_link0 == pulses_before && now < flip_at + 128 * SLOT_CLOCKS) begin
    run_cycles(1);
  end
  expect_true($sformatf("scrubber corrected row %0d of the cut frame within 128 slots", Rows - 2),
              scrub_pulses_link0 == pulses_before + 1);
  run_slots(4);

  $display("%0d checks, %0d errors, scrub correction after %0d clocks", checks, errors,
           now - flip_at);
  if (errors == 0) begin
    $display("PASS ingress cut frame");
    $finish;
  end else begin
    $display("FAIL ingress cut frame");
    $fatal(1, "ingress cut frame failed");
  end
endtask
