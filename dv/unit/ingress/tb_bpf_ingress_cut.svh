// Scrubbing of a cut frame that is the only frame of its buffer slot

// Link 0 sends a frame one payload word short as the first frame after reset, which lands in
// slot 0 of its buffer, and never writes that slot again. A single-bit flip in the last written
// row must be corrected by the scrubber within 128 slots, because nothing else reads it, and it
// must not be counted, because the frame was abandoned.
task automatic cut_frame_scrub();
  event_c first;
  longint flip_at;
  longint fixed_at;
  logic [6:0] addr;
  logic [ECC_WORD_W-1:0] clean;
  int unsigned pulses_before;

  next_kind[0] = KIND_TRUNCATED;
  run_slots(1);
  first = events[$];
  expect_true("first slot after reset has sequence parity 0", first.tag.seq[0] == 1'b0);
  only_parity[0] = 1;

  // Flip after the release has read the slot
  run_cycles(int'(first.w + T_ROW0 + Rows + 4 - now));
  addr  = {1'b0, 6'(Rows - 2)};
  clean = u_dut.g_link[0].u_buffer.u_ecc_ram.u_ram.mem_q[addr];
  flips[0].push_back('{addr: addr, bit_index: $urandom_range(ECC_WORD_W - 1)});
  pulses_before = scrub_pulses_link0;
  flip_at = now;
  ->flip_go;
  run_cycles(1);
  expect_true("flip reached the cut frame",
              u_dut.g_link[0].u_buffer.u_ecc_ram.u_ram.mem_q[addr] != clean);

  while (u_dut.g_link[0].u_buffer.u_ecc_ram.u_ram.mem_q[addr] != clean &&
         now < flip_at + 128 * SLOT_CLOCKS) begin
    run_cycles(1);
  end
  fixed_at = now;
  expect_true($sformatf("scrubber corrected row %0d of the cut frame within 128 slots", Rows - 2),
              u_dut.g_link[0].u_buffer.u_ecc_ram.u_ram.mem_q[addr] == clean);
  run_slots(4);
  expect_true($sformatf(
              "%0d corrections counted in the cut frame", scrub_pulses_link0 - pulses_before),
              scrub_pulses_link0 == pulses_before);

  $display("%0d checks, %0d errors, scrub correction after %0d clocks", checks, errors,
           fixed_at - flip_at);
  if (errors == 0) begin
    $display("PASS ingress cut frame");
    $finish;
  end else begin
    $display("FAIL ingress cut frame");
    $fatal(1, "ingress cut frame failed");
  end
endtask
