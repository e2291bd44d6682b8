// Large-build test of full output events, included in bpf_tb

localparam int FULL_FIRST = 6;
localparam int FULL_SLOTS = 36;

// Vertex of the event from its track words, as the interface defines it
function automatic bit full_vertex(source_slot s, tb_config cfg, output int z, output bit frac);
  longint weights[128];
  longint z_sums[128];
  longint best;
  longint sum_w;
  longint sum_z;
  int centre;
  foreach (weights[b]) begin
    weights[b] = 0;
    z_sums[b]  = 0;
  end

  // Histogram of accepted tracks
  for (int row = 0; row < ROWS; row++) begin
    for (int link = 0; link < NL; link++) begin
      word_t word;
      int pt;
      int z0;
      int bin;
      word = s.payload[row*16+link];
      if (kind_of_link(link) != KIND_TRACK || !word[63]) continue;
      pt = int'(word[62:47]);
      z0 = int'($signed(word[24:15]));
      if (int'(word[13:11]) < int'(cfg.qual_min) || pt < int'(cfg.pt_min)) continue;
      if (pt > int'(cfg.vtx_sat)) pt = int'(cfg.vtx_sat);
      bin = (z0 + 512) >> 3;
      weights[bin] += longint'(pt);
      z_sums[bin] += longint'(pt) * z0;
    end
  end

  // Winning window, lowest centre on a tie
  best   = 0;
  centre = 0;
  for (int b = 1; b < 127; b++) begin
    longint window;
    window = weights[b-1] + weights[b] + weights[b+1];
    if (window > best) begin
      best   = window;
      centre = b;
    end
  end
  z = 0;
  frac = 0;
  if (best == 0) return 0;
  sum_w = best;
  sum_z = z_sums[centre-1] + z_sums[centre] + z_sums[centre+1];

  // Division rounded towards minus infinity
  z = int'(sum_z / sum_w);
  frac = sum_z % sum_w != 0;
  if (frac && sum_z < 0) z--;
  return 1;
endfunction

// Charged candidates per region: core tracks within the store capacity that pass the cut
function automatic void full_charged(source_slot s, tb_config cfg, output int charged[9]);
  int cores [9];
  int z;
  bit frac;
  bit valid;
  valid = full_vertex(s, cfg, z, frac);
  foreach (charged[r]) begin
    charged[r] = 0;
    cores[r]   = 0;
  end
  for (int row = 0; row < ROWS; row++) begin
    for (int link = 0; link < NL; link++) begin
      word_t word;
      int region;
      int z0;
      word = s.payload[row*16+link];
      if (kind_of_link(link) != KIND_TRACK || !word[63]) continue;
      region = bpf_gen_core_region(int'($signed(word[46:36])), int'($signed(word[35:25])));
      if (region < 0 || region >= NR) continue;
      cores[region]++;
      if (cores[region] > kind_capacity(KIND_TRACK)) continue;
      z0 = int'($signed(word[24:15]));
      if (valid && z0 >= z + int'(frac) - int'(cfg.zcut) && z0 <= z + int'(cfg.zcut)) begin
        charged[region]++;
      end
    end
  end
endfunction

// Core objects per region and kind in the source payload
function automatic void full_core_counts(source_slot s, output int counts[9][4]);
  foreach (counts[r, k]) counts[r][k] = 0;
  for (int row = 0; row < ROWS; row++) begin
    for (int link = 0; link < NL; link++) begin
      word_t word;
      int region;
      word = s.payload[row*16+link];
      if (!word[63]) continue;
      region = bpf_gen_core_region(int'($signed(word[46:36])), int'($signed(word[35:25])));
      if (region >= 0 && region < NR) counts[region][kind_of_link(link)]++;
    end
  end
endfunction

// Full output ranks
//
// Full-store events fill every region with as many core objects of each kind as it holds, and
// rank-edge events keep 127, 128 or 129 tracks in turn and nothing else. We count the charged
// candidates from the source payload with our own vertex and pile-up cut, and the output must
// fill exactly as many ranks as that count allows. The scoreboard compares every word with the
// model as usual.

task automatic test_large_output_full();
  tb_config cfg;
  int full_events;
  int edge_seen[int];
  cfg = new();
  for (int i = FULL_FIRST; i < FULL_FIRST + FULL_SLOTS; i++) begin
    mode_plan[i] = i % 3 == 2 ? GEN_RANK_EDGE : GEN_FULL_STORES;
  end
  standard_start(cfg, 1);
  min_events = FULL_SLOTS;
  finish_checks_at(slot_end(FULL_FIRST + FULL_SLOTS + 2));

  full_events = 0;
  for (int index = FULL_FIRST; index < FULL_FIRST + FULL_SLOTS; index++) begin
    seen_event e;
    source_slot s;
    int charged[9];
    int counts[9][4];
    int assured;
    int expected;
    e = seen_of(index);
    s = src_by_index.exists(index) ? src_by_index[index] : null;
    if (e == null || s == null || !e.matched) begin
      fail($sformatf("no event of source slot %0d", index));
      continue;
    end
    if (!clean_event(e)) begin
      fail($sformatf("source slot %0d differs from the model or is late", index));
      continue;
    end

    // Every store of every region at capacity
    full_core_counts(s, counts);
    for (int r = 0; r < NR; r++) begin
      for (int kind = 0; kind < 4; kind++) begin
        int want;
        want = s.mode == GEN_RANK_EDGE && kind != KIND_TRACK ? 0 : kind_capacity(kind);
        if (counts[r][kind] != want) begin
          fail($sformatf(
               "source slot %0d: region %0d has %0d core objects of kind %0d, expected %0d",
               index,
               r,
               counts[r][kind],
               kind,
               want
               ));
        end
      end
    end

    // Each region ranks at least its charged candidates, up to 32
    full_charged(s, cfg, charged);
    assured = 0;
    for (int r = 0; r < NR; r++) assured += charged[r] > 32 ? 32 : charged[r];
    if (s.mode == GEN_RANK_EDGE) begin
      expected = assured > 128 ? 128 : assured;
      edge_seen[assured]++;
    end else begin
      expected = 128;
      if (assured < 128) begin
        fail($sformatf(
             "source slot %0d: only %0d charged candidates survive the cut", index, assured));
      end
    end
    if (e.candidates() != expected) begin
      fail($sformatf(
           "source slot %0d: %0d output ranks filled, %0d charged candidates give %0d",
           index,
           e.candidates(),
           assured,
           expected
           ));
    end
    if (e.candidates() == 128) full_events++;
  end

  foreach (edge_seen[count])
    $display("output full: %0d rank edge events keep %0d tracks", edge_seen[count], count);
  for (int count = 127; count <= 129; count++) begin
    if (!edge_seen.exists(count)) fail($sformatf("no rank edge event keeps %0d tracks", count));
  end
  if (full_events < FULL_SLOTS / 2) fail($sformatf("only %0d events fill 128 ranks", full_events));
  $display("output full: %0d events with all 128 output ranks filled", full_events);
  expect_no_link_errors(FULL_FIRST, FULL_FIRST + FULL_SLOTS, "full output");
endtask

task automatic full_run_test(input string name, output bit known);
  known = 1;
  case (name)
    "tb_large_output_full": begin
      if (LARGE) test_large_output_full();
      else fail($sformatf("%s needs the large build", name));
    end
    default: known = 0;
  endcase
endtask
