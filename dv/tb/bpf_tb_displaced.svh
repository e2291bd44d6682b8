// Displaced-track tests of the top-level testbench, included in bpf_tb

// Displacement settings by configuration bank, with the prompt z cut beside them
int unsigned disp_d0_bank[2] = '{1023, 1023};
int unsigned disp_zcut_bank[2] = '{200, 200};
int unsigned disp_pu_zcut_bank[2] = '{20, 20};

int disp_hits[DC_CASES];
disp_case_e disp_required[$];
int disp_flags_seen = 0;
int disp_generated_tracks = 0;
int disp_noise_tracks = 0;

// Directed slots in which every track must give a charged candidate exactly when it is kept
bit disp_fate_slot[int];

// Random d0 bits. A noisy slot's twin repeats its payload with bits 10:0 of every track cleared.
class disp_payload_copy;
  longint unsigned words[992];
endclass

disp_payload_copy disp_twin_payload[int];
int disp_twin_of[int];

// Scenes with a property of their own
typedef struct {
  int with_track;
  int without_track;
  int prompt_track;
  int eta;
  int phi;
  disp_case_e which;
} disp_neighbour_scene_t;

typedef struct {
  int index;
  int cluster_et;
  int cluster_eta;
  int cluster_phi;
  int track_pt;
  int track_eta;
  int track_phi;
  disp_case_e which;
} disp_link_scene_t;

typedef struct {
  int index;
  int count;
  int displaced;
} disp_jet_scene_t;

disp_neighbour_scene_t disp_neighbour_scenes[$];
disp_link_scene_t disp_link_scenes[$];
disp_jet_scene_t disp_jet_scenes[$];
int disp_hard_scatter = -1;
int disp_full_first = -1;
int disp_full_region = -1;

// Words of links 0 and 1 as the model gives them, by slot start
class disp_model_event;
  word_t words[2][66];
endclass

disp_model_event disp_model_events[longint];
bit disp_active = 0;
string disp_side = "";
int disp_printed = 0;

// The scoreboard prints the first 60 failures only, which word differences of the ports can
// use up, so the rule checks print their own
function automatic void disp_fail(string text);
  fail({disp_side, text});
  if (sb.errors > 60 && disp_printed < 30) begin
    $display("FAIL %s seed %0d: %s%s", test_name, seed, disp_side, text);
    disp_printed++;
  end
endfunction

function automatic void disp_popped(expected_event e);
  disp_model_event record;
  if (!disp_active) return;
  record = new();
  record.words = e.words;
  disp_model_events[e.start] = record;
endfunction

// Fields

function automatic int disp_signed(logic [10:0] value, int width);
  int result;
  result = int'(value) & ((1 << width) - 1);
  if (result >= (1 << (width - 1))) result -= 1 << width;
  return result;
endfunction

function automatic int disp_d0_of(word_t track);
  return disp_signed(track[10:0], 11);
endfunction

function automatic int disp_z0_of(word_t track);
  return disp_signed(11'(track[24:15]), 10);
endfunction

function automatic int disp_wrap_phi(int phi);
  if (phi > 719) return phi - 1440;
  if (phi < -720) return phi + 1440;
  return phi;
endfunction

function automatic int disp_magnitude(int d0);
  if (d0 == -1024) return 1023;
  return d0 < 0 ? -d0 : d0;
endfunction

function automatic bit disp_is_displaced(int d0, int unsigned threshold);
  return disp_magnitude(d0) > int'(threshold);
endfunction

function automatic bit disp_charged(word_t candidate);
  return candidate[63] && candidate[24:22] inside {3'd1, 3'd2, 3'd3};
endfunction

// A charged candidate made from this track
function automatic bit disp_from_track(word_t candidate, word_t track);
  return disp_charged(candidate) && candidate[62:47] == track[62:47] &&
      candidate[46:36] == track[46:36] &&
      disp_signed(candidate[35:25], 11) == disp_wrap_phi(disp_signed(track[35:25], 11)) &&
      candidate[21:12] == track[24:15] && candidate[2] == track[14];
endfunction

function automatic void disp_tracks_of(source_slot s, output word_t tracks[$]);
  tracks.delete();
  for (int row = 0; row < ROWS; row++) begin
    for (int link = 0; link < NL; link++) begin
      if (kind_of_link(link) == KIND_TRACK && s.payload[row*16+link][63]) begin
        tracks.push_back(s.payload[row*16+link]);
      end
    end
  end
endfunction

// Kept by the z cut of the track's kind, around the vertex of the event
function automatic bit disp_kept(word_t vertex, int z0, bit displaced, int epoch);
  int z;
  int frac;
  int cut;
  if (!vertex[63]) return 0;
  z = disp_signed(11'(vertex[62:53]), 10);
  frac = int'(vertex[52]);
  cut = int'(displaced ? disp_zcut_bank[epoch] : disp_pu_zcut_bank[epoch]);
  return z0 >= z + frac - cut && z0 <= z + cut;
endfunction

// Configuration

function automatic void disp_follow_commit();
  int unsigned status;
  int error;
  if (shadow_now == null) return;
  status = bpf_model_apb_read(REG_CORE_STATUS, error);
  disp_d0_bank[1-status[0]] = shadow_now.disp_d0;
  disp_zcut_bank[1-status[0]] = shadow_now.disp_zcut;
  disp_pu_zcut_bank[1-status[0]] = shadow_now.zcut;
endfunction

task automatic disp_start(input tb_config cfg, input int orbits);
  disp_active  = 1;
  default_mode = GEN_EMPTY;
  standard_start(cfg, orbits);
  apb_check(REG_DISP_D0);
  apb_check(REG_DISP_ZCUT);
endtask

// Payload hook of the source

function automatic void disp_payload(source_slot s);
  disp_payload_copy copy;
  if (disp_twin_of.exists(s.index)) begin
    copy = new();
    foreach (copy.words[i]) copy.words[i] = s.payload[i];
    for (int row = 0; row < ROWS; row++) begin
      for (int link = 0; link < NL; link++) begin
        int position;
        position = row * 16 + link;
        if (kind_of_link(link) != KIND_TRACK || !s.payload[position][63]) continue;
        s.payload[position][10:0]  = 11'($urandom);
        copy.words[position][10:0] = '0;
        if (s.payload[position][10:0] != 0) disp_noise_tracks++;
      end
    end
    disp_twin_payload[disp_twin_of[s.index]] = copy;
  end else if (disp_twin_payload.exists(s.index)) begin
    foreach (s.payload[i]) s.payload[i] = disp_twin_payload[s.index].words[i];
    s.objects = 0;
    foreach (s.payload[i]) s.objects += int'(s.payload[i][63]);
  end
  if (s.mode == GEN_PHYSICS) disp_generated_tracks += bpf_gen_info("displaced_tracks");
endfunction

// Directed objects

function automatic void disp_track(int index, int pt, int eta, int phi, int z0, int d0,
                                   int quality);
  add_directed(index, KIND_TRACK, {
               1'b1, 16'(pt), 11'(eta), 11'(phi), 10'(z0), 1'(pt), 3'(quality), 11'(d0)});
endfunction

// Three prompt tracks of pT 100, two at z0 z and one at z + frac, make the vertex z with the
// fraction flag frac
function automatic void disp_vertex(int index, int z, bit frac, int eta, int phi);
  disp_track(index, 100, eta, phi - 60, z, 0, 4);
  disp_track(index, 100, eta, phi, z, 0, 4);
  disp_track(index, 100, eta, phi + 60, z + int'(frac), 0, 4);
endfunction

function automatic bit disp_listed(const ref int values[$], input int value);
  foreach (values[i]) if (values[i] == value) return 1;
  return 0;
endfunction

// d0 at both ends of its range and around the threshold, in the sector and eta row `place`
function automatic void disp_d0_scene(int index, int threshold, int place);
  int values[$];
  int eta;
  int phi;
  eta = place == 0 ? -300 : place == 1 ? 0 : 300;
  phi = place == 0 ? -480 : place == 1 ? 0 : 480;
  values = '{-1024, -1023, -1022, 0, 1022, 1023};
  for (int step = -1; step <= 1; step++) begin
    int near;
    near = threshold + step;
    if (near >= 0 && near <= 1023 && !disp_listed(values, near)) values.push_back(near);
    if (near > 0 && !disp_listed(values, -near)) values.push_back(-near);
  end
  foreach (values[i]) begin
    disp_track(index, 20 + 4 * i, eta - 60 + 20 * (i % 6), phi - 40 + 25 * (i / 6), 0, values[i],
               4);
  end
  disp_vertex(index, 0, 0, eta + 80, phi);
  disp_fate_slot[index] = 1;
endfunction

// Eight displaced tracks of pT 80 at z0 120 and a pile-up vertex of 40 units at z0 -100
function automatic void disp_hard_scatter_scene(int index);
  for (int i = 0; i < 8; i++) begin
    disp_track(index, 80, -70 + 20 * i, -30 + 20 * (i % 4), 120,
               (i % 2 == 1 ? -1 : 1) * (150 + 40 * i), 4);
  end
  for (int i = 0; i < 5; i++) disp_track(index, 8, 0, 420 + 20 * i, -100, 0, 4);
  disp_hard_scatter = index;
  disp_fate_slot[index] = 1;
endfunction

// Tracks on both edges of both z cuts. They have quality 0, so that the vertex comes from the
// three vertex tracks alone.
function automatic void disp_window_scene(int index, int z, bit frac, int unsigned prompt_cut,
                                          int unsigned displaced_cut);
  int edges[5];
  int k;
  disp_vertex(index, z, frac, 80, 0);
  edges = '{
      z + int'(frac) - int'(displaced_cut),
      z + int'(frac) - int'(displaced_cut) - 1,
      z + int'(displaced_cut),
      z + int'(displaced_cut) + 1,
      z + int'(prompt_cut) + 5
  };
  k = 0;
  foreach (edges[i]) begin
    disp_track(index, 20 + 2 * k, -50 + 25 * (k % 5), -50 + 40 * (k / 5), edges[i], 100 + k, 0);
    k++;
  end
  edges = '{
      z + int'(frac) - int'(prompt_cut),
      z + int'(frac) - int'(prompt_cut) - 1,
      z + int'(prompt_cut),
      z + int'(prompt_cut) + 1,
      z + int'(prompt_cut) + 5
  };
  foreach (edges[i]) begin
    disp_track(index, 20 + 2 * k, -50 + 25 * (k % 5), -50 + 40 * (k / 5), edges[i], 0, 0);
    k++;
  end
  disp_fate_slot[index] = 1;
endfunction

// Only tracks of quality 0 and so no vertex. Every charged candidate goes and the neutral stays.
function automatic void disp_invalid_vertex_scene(int index);
  disp_track(index, 40, 0, 0, 0, 300, 0);
  disp_track(index, 42, 20, 30, 30, -300, 0);
  disp_track(index, 44, -20, 30, 0, 0, 0);
  obj_had(index, 50, 0, 400);
  disp_fate_slot[index] = 1;
endfunction

// A neutral with a prompt neighbour (pT 400 at dr2 1600) in three events: with a displaced track
// of pT 200 nearby, without it, and with the same track prompt. The nearby track sits outside
// the link limit of 30 but within dR 0.4 of the neutral.
function automatic void disp_neighbour_scene(int first, int eta, int phi, int track_eta,
                                             int track_phi, disp_case_e which);
  for (int variant = 0; variant < 3; variant++) begin
    int index;
    index = first + variant;
    obj_had(index, 200, eta, phi);
    disp_track(index, 400, eta + 40, phi, 0, 0, 4);
    disp_track(index, 60, 500, phi, 0, 0, 4);
    disp_track(index, 62, 500, phi + 30, 0, 0, 4);
    if (variant == 0) disp_track(index, 200, track_eta, track_phi, 0, 300, 4);
    if (variant == 2) disp_track(index, 200, track_eta, track_phi, 0, 3, 4);
    disp_fate_slot[index] = 1;
  end
  disp_neighbour_scenes.push_back('{first, first + 1, first + 2, eta, phi, which});
endfunction

// A displaced track linked to a hadronic cluster, with a prompt neighbour 45 units away in eta
// that keeps the neutral's weight at 256 under the linking test's register set
function automatic void disp_link_scene(int index, int cluster_et, int cluster_eta, int cluster_phi,
                                        int track_pt, int track_eta, int track_phi, int d0,
                                        disp_case_e which);
  obj_had(index, cluster_et, cluster_eta, cluster_phi);
  disp_track(index, track_pt, track_eta, track_phi, 0, d0, 4);
  disp_track(index, 50, cluster_eta + 45, cluster_phi, 0, 0, 4);
  disp_track(index, 60, 500, cluster_phi, 0, 0, 4);
  disp_fate_slot[index] = 1;
  disp_link_scenes.push_back('{index, cluster_et, cluster_eta, cluster_phi, track_pt, track_eta,
                             track_phi, which});
endfunction

// One jet of `displaced` displaced and `prompt` prompt charged hadrons around a displaced seed
function automatic void disp_jet_scene(int index, int displaced, int prompt);
  int members;
  members = displaced + prompt;
  disp_track(index, 60, 0, 0, 0, 200, 4);
  for (int i = 0; i < members - 1; i++) begin
    disp_track(index, 20 + i, -24 + 12 * (i % 5), -30 + 16 * (i / 5), 0,
               i < displaced - 1 ? 80 + i : 0, 4);
  end
  disp_vertex(index, 0, 0, 500, 480);
  disp_fate_slot[index] = 1;
  disp_jet_scenes.push_back('{index, members, displaced > 15 ? 15 : displaced});
endfunction

// 40 tracks in the core of one region, displaced or not
function automatic void disp_full_scene(int index, bit displaced);
  for (int i = 0; i < 40; i++) begin
    disp_track(index, 30 + i, -100 + 25 * (i % 9), -200 + 50 * (i / 9), 0,
               displaced ? 60 + 10 * i : 0, 4);
  end
  disp_vertex(index, 0, 0, 0, -480);
endfunction

// A scene whose tracks change between DISP_D0 40 with DISP_ZCUT 150 and the swapped values
function automatic void disp_swap_scene(int index);
  int d0[5] = '{100, -300, -60, 200, 45};
  int z0[5] = '{100, -30, 35, 120, 10};
  disp_vertex(index, 0, 0, 80, 0);
  foreach (d0[i]) disp_track(index, 30 + 2 * i, -60 + 30 * i, -40 + 20 * i, z0[i], d0[i], 0);
  disp_fate_slot[index] = 1;
endfunction

// Checks of one event

function automatic void disp_set(ref bit [DC_CASES-1:0] cases, input disp_case_e which);
  cases[which] = 1'b1;
endfunction

function automatic void disp_d0_cases(int d0, int threshold, ref bit [DC_CASES-1:0] cases);
  int magnitude;
  magnitude = disp_magnitude(d0);
  if (d0 == -1024) disp_set(cases, threshold == 1023 ? DC_D0_M1024_RESET : DC_D0_M1024);
  if (d0 == -1023 && threshold < 1023) disp_set(cases, DC_D0_M1023);
  if (d0 == 1023 && threshold < 1023) disp_set(cases, DC_D0_P1023);
  if (d0 == 0) return;
  if (magnitude == threshold - 1) disp_set(cases, d0 > 0 ? DC_D0_BELOW_POS : DC_D0_BELOW_NEG);
  if (magnitude == threshold) disp_set(cases, d0 > 0 ? DC_D0_EQUAL_POS : DC_D0_EQUAL_NEG);
  if (magnitude == threshold + 1) disp_set(cases, d0 > 0 ? DC_D0_ABOVE_POS : DC_D0_ABOVE_NEG);
endfunction

// Bit 1 of every candidate against the d0 of its track, where the track is known
function automatic void disp_check_candidates(seen_event e, source_slot s,
                                              ref bit [DC_CASES-1:0] cases);
  word_t tracks[$];
  int threshold;
  threshold = int'(disp_d0_bank[e.epoch]);
  disp_tracks_of(s, tracks);
  for (int l = 0; l < 2; l++) begin
    for (int w = 1; w <= 64; w++) begin
      word_t candidate;
      int flagged;
      int prompt;
      int value;
      candidate = e.words[l][w];
      if (!candidate[63]) continue;
      if (candidate[0])
        disp_fail($sformatf("slot %0d: reserved bit 0 set in %016h", e.slot, candidate));
      if (!disp_charged(candidate)) begin
        if (candidate[1]) begin
          disp_fail($sformatf(
                    "slot %0d: neutral candidate with the displaced bit: %s",
                    e.slot,
                    describe_candidate(
                        candidate
                    )
                    ));
        end
        continue;
      end
      flagged = 0;
      prompt  = 0;
      value   = 0;
      foreach (tracks[i]) begin
        if (!disp_from_track(candidate, tracks[i])) continue;
        value = disp_d0_of(tracks[i]);
        if (disp_is_displaced(value, threshold)) flagged++;
        else prompt++;
      end
      if (flagged + prompt == 0) begin
        disp_fail($sformatf(
                  "source slot %0d: charged candidate without a track: %s",
                  s.index,
                  describe_candidate(
                      candidate
                  )
                  ));
        continue;
      end
      if (flagged > 0 && prompt > 0) continue;
      if (candidate[1] != (flagged > 0)) begin
        disp_fail($sformatf(
                  "source slot %0d: %s from a track of d0 %0d, DISP_D0 %0d gives displaced %0d",
                  s.index,
                  describe_candidate(
                      candidate
                  ),
                  value,
                  threshold,
                  flagged > 0
                  ));
        continue;
      end
      if (candidate[1]) begin
        if (disp_side == "") disp_flags_seen++;
        if (candidate[24:22] == 2) disp_set(cases, DC_ELECTRON);
        if (candidate[24:22] == 3) disp_set(cases, DC_MUON);
        if (!directed_objects.exists(s.index) && s.mode == GEN_PHYSICS)
          disp_set(cases, DC_GENERATED);
      end
      if (flagged + prompt == 1) disp_d0_cases(value, threshold, cases);
    end
  end
endfunction

function automatic int disp_candidates_of(seen_event e, word_t track);
  int count;
  count = 0;
  for (int l = 0; l < 2; l++)
  for (int w = 1; w <= 64; w++) count += disp_from_track(e.words[l][w], track);
  return count;
endfunction

// Kept and displaced bits of every track of a slot under one bank, for comparing two banks
function automatic string disp_outcome(source_slot s, word_t vertex, int bank);
  word_t tracks[$];
  string text;
  disp_tracks_of(s, tracks);
  text = "";
  foreach (tracks[i]) begin
    bit displaced;
    displaced = disp_is_displaced(disp_d0_of(tracks[i]), disp_d0_bank[bank]);
    text = $sformatf("%s%0d%0d", text, disp_kept(vertex, disp_z0_of(tracks[i]), displaced, bank),
                     displaced);
  end
  return text;
endfunction

// Every track of a directed slot gives one charged candidate when the keep rule keeps it and
// none otherwise
function automatic void disp_check_fates(seen_event e, source_slot s, ref bit [DC_CASES-1:0] cases);
  word_t tracks[$];
  word_t vertex;
  int z;
  int frac;
  int displaced_cut;
  int prompt_cut;
  vertex = e.words[0][0];
  z = disp_signed(11'(vertex[62:53]), 10);
  frac = int'(vertex[52]);
  displaced_cut = int'(disp_zcut_bank[e.epoch]);
  prompt_cut = int'(disp_pu_zcut_bank[e.epoch]);
  disp_tracks_of(s, tracks);
  foreach (tracks[i]) begin
    int z0;
    int d0;
    bit displaced;
    bit kept;
    int found;
    z0 = disp_z0_of(tracks[i]);
    d0 = disp_d0_of(tracks[i]);
    displaced = disp_is_displaced(d0, disp_d0_bank[e.epoch]);
    kept = disp_kept(vertex, z0, displaced, e.epoch);
    found = disp_candidates_of(e, tracks[i]);
    if (found != int'(kept)) begin
      disp_fail($sformatf(
                "source slot %0d: track pT %0d z0 %0d d0 %0d (displaced %0d) gives %0d candidates, vertex valid %0d z %0d frac %0d keeps it: %0d",
                s.index,
                tracks[i][62:47],
                z0,
                d0,
                displaced,
                found,
                vertex[63],
                z,
                frac,
                kept
                ));
      continue;
    end
    if (!displaced) continue;
    if (!vertex[63]) begin
      disp_set(cases, DC_INVALID_VERTEX);
      continue;
    end
    if (z0 == z + frac - displaced_cut) disp_set(cases, disp_case_e'(DC_LOW_IN_F0 + frac));
    if (z0 == z + frac - displaced_cut - 1) disp_set(cases, disp_case_e'(DC_LOW_OUT_F0 + frac));
    if (z0 == z + displaced_cut) disp_set(cases, disp_case_e'(DC_HIGH_IN_F0 + frac));
    if (z0 == z + displaced_cut + 1) disp_set(cases, disp_case_e'(DC_HIGH_OUT_F0 + frac));
    if (kept && (z0 < z + frac - prompt_cut || z0 > z + prompt_cut)) disp_set(cases, DC_WIDE_KEPT);
  end
endfunction

function automatic bit disp_clean(seen_event e);
  obj_record  rec;
  source_slot s;
  s = source_of(e);
  if (s == null || !e.matched || e.bad_words != 0) return 0;
  rec = obj_record_of(s.index);
  return rec != null && rec.matched;
endfunction

function automatic void disp_count(const ref bit [DC_CASES-1:0] cases);
  for (int c = 0; c < DC_CASES; c++) disp_hits[c] += int'(cases[c]);
endfunction

function automatic void disp_check_rules(seen_event e, source_slot s, ref bit [DC_CASES-1:0] cases);
  disp_check_candidates(e, s, cases);
  if (disp_fate_slot.exists(s.index)) begin
    if (e.error_word() != 0)
      disp_fail($sformatf("source slot %0d: error word %016h", s.index, e.error_word()));
    else disp_check_fates(e, s, cases);
  end
endfunction

// The same rules on the ports and on the model's words of the event. Only the ports count cases.
function automatic void disp_check_event(seen_event e);
  source_slot s;
  seen_event model;
  bit [DC_CASES-1:0] cases;
  bit [DC_CASES-1:0] model_cases;
  s = source_of(e);
  if (s == null || !e.matched) return;
  cases = '0;
  disp_check_rules(e, s, cases);
  if (disp_clean(e)) disp_count(cases);
  if (!disp_model_events.exists(e.start)) begin
    disp_fail($sformatf("source slot %0d: no model words kept", s.index));
    return;
  end
  model = new();
  model.words = disp_model_events[e.start].words;
  model.start = e.start;
  model.slot = e.slot;
  model.epoch = e.epoch;
  model.matched = 1;
  model_cases = '0;
  disp_side = "model: ";
  disp_check_rules(model, s, model_cases);
  disp_side = "";
endfunction

// Displaced counts of the jet words that link 2 sent, against our own jets of the event's ranks
function automatic void disp_check_jets();
  foreach (obj_done[i]) begin
    obj_record rec;
    obj_jets jets;
    bit [DC_CASES-1:0] cases;
    rec  = obj_done[i];
    jets = rec.jets;
    if (rec.late[0] || rec.late[1]) continue;
    cases = '0;
    for (int p = 0; p < jets.sent && p < 16; p++) begin
      int j;
      int want;
      j = jets.order[p];
      want = jets.displaced[j] > 15 ? 15 : jets.displaced[j];
      if (int'(rec.seen[2+p][16:13]) != want) begin
        disp_fail($sformatf(
                  "slot %0d jet %0d of %0d constituents: displaced count %0d, %0d displaced constituents",
                  rec.slot,
                  p,
                  jets.count[j],
                  rec.seen[2+p][16:13],
                  jets.displaced[j]
                  ));
        continue;
      end
      if (jets.displaced[j] >= 16) disp_set(cases, DC_JET_SATURATED);
      else if (jets.displaced[j] == 15) disp_set(cases, DC_JET_FIFTEEN);
      else if (jets.displaced[j] > 0) disp_set(cases, DC_JET_COUNT);
      if (jets.displaced[j] > 0 && rec.index >= 0 && !directed_objects.exists(
              rec.index
          ) && src_by_index.exists(
              rec.index
          ) && src_by_index[rec.index].mode == GEN_PHYSICS)
        disp_set(cases, DC_GENERATED_JET);
    end
    if (rec.matched) disp_count(cases);
  end
endfunction

// Scene checks

function automatic int disp_find(seen_event e, int eta, int phi, int id, output word_t found);
  int count;
  count = 0;
  found = '0;
  for (int l = 0; l < 2; l++) begin
    for (int w = 1; w <= 64; w++) begin
      word_t candidate;
      candidate = e.words[l][w];
      if (!candidate[63] || int'(candidate[24:22]) != id) continue;
      if (disp_signed(candidate[46:36], 11) != eta || disp_signed(candidate[35:25], 11) != phi)
        continue;
      found = candidate;
      count++;
    end
  end
  return count;
endfunction

function automatic void disp_check_neighbours();
  foreach (disp_neighbour_scenes[n]) begin
    disp_neighbour_scene_t scene;
    seen_event events[3];
    word_t neutral[3];
    bit complete;
    bit clean;
    scene = disp_neighbour_scenes[n];
    events[0] = seen_of(scene.with_track);
    events[1] = seen_of(scene.without_track);
    events[2] = seen_of(scene.prompt_track);
    complete = 1;
    clean = 1;
    foreach (events[v]) begin
      if (events[v] == null || disp_find(events[v], scene.eta, scene.phi, 4, neutral[v]) != 1) begin
        disp_fail($sformatf(
                  "source slot %0d: no single neutral hadron at eta %0d phi %0d",
                  scene.with_track + v,
                  scene.eta,
                  scene.phi
                  ));
        complete = 0;
      end else if (!disp_clean(events[v])) clean = 0;
    end
    if (!complete) continue;
    if (neutral[0] != neutral[1]) begin
      disp_fail($sformatf(
                "source slot %0d: neutral %s next to a displaced track, %s without it",
                scene.with_track,
                describe_candidate(
                    neutral[0]
                ),
                describe_candidate(
                    neutral[1]
                )
                ));
    end else if (neutral[2] == neutral[1]) begin
      disp_fail($sformatf(
                "source slot %0d: the prompt track leaves the neutral at %s, so the scene tests nothing",
                scene.prompt_track,
                describe_candidate(
                    neutral[2]
                )
                ));
    end else if (clean) begin
      disp_hits[scene.which]++;
    end
  end
endfunction

// Charged share plus neutral pT equals the cluster ET, read from the candidates
function automatic void disp_check_links();
  foreach (disp_link_scenes[n]) begin
    disp_link_scene_t scene;
    seen_event e;
    word_t neutral;
    word_t charged;
    int found;
    scene = disp_link_scenes[n];
    e = seen_of(scene.index);
    if (e == null) begin
      disp_fail($sformatf("source slot %0d: no event", scene.index));
      continue;
    end
    found = disp_find(e, scene.cluster_eta, scene.cluster_phi, 4, neutral);
    found += disp_find(e, scene.track_eta, scene.track_phi, 1, charged);
    if (found != 2 || !charged[1] || charged[62:47] != scene.track_pt) begin
      disp_fail($sformatf(
                "source slot %0d: neutral %s and displaced hadron %s, the scene is built for both",
                scene.index,
                describe_candidate(
                    neutral
                ),
                describe_candidate(
                    charged
                )
                ));
    end else if (neutral[11:3] != 256) begin
      disp_fail($sformatf(
                "source slot %0d: neutral weight %0d, the scene is built for 256",
                scene.index,
                neutral[11:3]
                ));
    end else if (int'(neutral[62:47]) + int'(charged[62:47]) != scene.cluster_et) begin
      disp_fail($sformatf(
                "source slot %0d: neutral pT %0d plus linked displaced pT %0d differs from ET %0d",
                scene.index,
                neutral[62:47],
                charged[62:47],
                scene.cluster_et
                ));
    end else if (disp_clean(e)) begin
      disp_hits[scene.which]++;
    end
  end
endfunction

function automatic void disp_check_hard_scatter();
  seen_event e;
  int signal;
  int pileup;
  logic signed [9:0] z;
  if (disp_hard_scatter < 0) return;
  e = seen_of(disp_hard_scatter);
  if (e == null) begin
    disp_fail("no event of the hard-scatter scene");
    return;
  end
  z = e.words[0][0][62:53];
  signal = 0;
  pileup = 0;
  for (int l = 0; l < 2; l++) begin
    for (int w = 1; w <= 64; w++) begin
      word_t candidate;
      logic signed [9:0] z0;
      candidate = e.words[l][w];
      z0 = candidate[21:12];
      if (!disp_charged(candidate)) continue;
      if (z0 == 120 && candidate[1]) signal++;
      if (z0 == -100) pileup++;
    end
  end
  if (!e.words[0][0][63] || z != 120 || e.words[0][0][52]) begin
    disp_fail($sformatf("hard-scatter scene: vertex word %016h, expected z 120", e.words[0][0]));
  end else if (signal != 8 || pileup != 0) begin
    disp_fail($sformatf(
              "hard-scatter scene: %0d displaced signal and %0d pile-up candidates, expected 8 and 0",
              signal,
              pileup
              ));
  end else if (disp_clean(e)) begin
    disp_hits[DC_HARD_SCATTER]++;
  end
endfunction

// Two displaced full regions back to back, then the same tracks prompt
function automatic void disp_check_full_region();
  int flagged[3];
  bit clean;
  if (disp_full_first < 0) return;
  clean = 1;
  for (int k = 0; k < 3; k++) begin
    seen_event e;
    e = seen_of(disp_full_first + k);
    if (e == null) begin
      disp_fail($sformatf("source slot %0d: no event", disp_full_first + k));
      return;
    end
    if (!e.error_word() [ERR_OVERFLOW+disp_full_region]) begin
      disp_fail($sformatf(
                "source slot %0d: 40 core tracks in region %0d without its overflow bit",
                disp_full_first + k,
                disp_full_region
                ));
    end
    flagged[k] = 0;
    for (int l = 0; l < 2; l++) for (int w = 1; w <= 64; w++) flagged[k] += e.words[l][w][1];
    if (!disp_clean(e)) clean = 0;
  end
  if (flagged[0] != 32 || flagged[1] != 32 || flagged[2] != 0) begin
    disp_fail($sformatf(
              "full regions: %0d, %0d and %0d displaced candidates, expected 32, 32 and 0",
              flagged[0],
              flagged[1],
              flagged[2]
              ));
  end else if (clean) begin
    disp_hits[DC_FULL_REGION]++;
  end
endfunction

function automatic void disp_check_jet_scenes();
  foreach (disp_jet_scenes[n]) begin
    obj_record rec;
    bit found;
    rec = obj_record_of(disp_jet_scenes[n].index);
    if (rec == null) begin
      disp_fail($sformatf("source slot %0d: no objects frame", disp_jet_scenes[n].index));
      continue;
    end
    found = 0;
    for (int p = 0; p < 16; p++) begin
      if (rec.seen[2+p][63] && int'(rec.seen[2+p][24:17]) == disp_jet_scenes[n].count &&
          int'(rec.seen[2+p][16:13]) == disp_jet_scenes[n].displaced)
        found = 1;
    end
    if (!found) begin
      disp_fail($sformatf(
                "source slot %0d: no jet of %0d constituents with displaced count %0d",
                disp_jet_scenes[n].index,
                disp_jet_scenes[n].count,
                disp_jet_scenes[n].displaced
                ));
    end
  end
endfunction

// The noisy slot and its twin give the same words on all three links
function automatic void disp_check_twins();
  foreach (disp_twin_of[noisy]) begin
    seen_event first;
    seen_event second;
    obj_record first_objects;
    obj_record second_objects;
    int differences;
    string example;
    first = seen_of(noisy);
    second = seen_of(disp_twin_of[noisy]);
    first_objects = obj_record_of(noisy);
    second_objects = obj_record_of(disp_twin_of[noisy]);
    if (first == null || second == null || first_objects == null || second_objects == null) begin
      disp_fail($sformatf(
                "source slots %0d and %0d: an event is missing", noisy, disp_twin_of[noisy]));
      continue;
    end
    differences = 0;
    example = "";
    for (int l = 0; l < 2; l++) begin
      for (int w = 0; w <= 64; w++) begin
        if (first.words[l][w] == second.words[l][w]) continue;
        if (differences == 0) begin
          example = $sformatf("link %0d word %0d %016h and %016h", l, w, first.words[l][w],
                              second.words[l][w]);
        end
        differences++;
      end
    end
    for (int w = 0; w < 26; w++) begin
      if (first_objects.seen[w] == second_objects.seen[w]) continue;
      if (differences == 0) begin
        example = $sformatf("link 2 word %0d %016h and %016h", w, first_objects.seen[w],
                            second_objects.seen[w]);
      end
      differences++;
    end
    if (differences != 0) begin
      disp_fail($sformatf(
                "source slots %0d and %0d differ only in track bits 10:0, yet %0d words differ, first %s",
                noisy,
                disp_twin_of[noisy],
                differences,
                example
                ));
    end else if (disp_clean(first) && disp_clean(second)) begin
      disp_hits[DC_RELEASE_TWIN]++;
    end
  end
endfunction

function automatic void disp_require(disp_case_e which);
  disp_required.push_back(which);
endfunction

function automatic void disp_require_range(disp_case_e first, disp_case_e last);
  for (int c = first; c <= last; c++) disp_require(disp_case_e'(c));
endfunction

task automatic disp_finish();
  bit [DC_CASES-1:0] reached;
  int missing;
  obj_finish();
  foreach (sb.seen[i]) disp_check_event(sb.seen[i]);
  disp_check_jets();
  disp_check_jet_scenes();
  disp_check_twins();
  disp_check_neighbours();
  disp_check_links();
  disp_check_hard_scatter();
  disp_check_full_region();
  check_directed_overflow();
  missing = 0;
  foreach (disp_required[i]) begin
    if (disp_hits[disp_required[i]] == 0) begin
      disp_fail($sformatf("case %s not reached", disp_required[i].name()));
      missing++;
    end
  end
  for (int c = 0; c < DC_CASES; c++) begin
    disp_case_e which;
    which = disp_case_e'(c);
    if (disp_hits[c] > 0) $display("displaced case %s: %0d", which.name(), disp_hits[c]);
    reached[c] = disp_hits[c] > 0;
  end
  cover_disp_points(reached);
  $display(
      "displaced: %0d flagged candidates checked, %0d directed events checked for overflow, %0d of %0d required cases missing",
      disp_flags_seen, directed_checked, missing, disp_required.size());
endtask

// Tests

// d0 at -1024, -1023, 1023 and around DISP_D0 10, in three regions
task automatic test_disp_d0_edges();
  tb_config cfg;
  cfg = new();
  cfg.disp_d0 = 10;
  for (int place = 0; place < 3; place++) disp_d0_scene(8 + 2 * place, 10, place);
  disp_start(cfg, 1);
  min_events = 14;
  disp_require_range(DC_D0_M1024, DC_D0_P1023);
  disp_require_range(DC_D0_BELOW_POS, DC_D0_ABOVE_NEG);
  finish_checks_at(slot_end(16));
  disp_finish();
endtask

// Reset values: the d0 scenes at DISP_D0 1023, then generated events with random bits 10:0 on
// every track, each followed by its twin with the bits cleared
task automatic test_disp_release();
  tb_config cfg;
  cfg = new();
  bpf_gen_set("pileup_x10", 60);
  for (int place = 0; place < 3; place++) disp_d0_scene(8 + place, 1023, place);
  for (int i = 0; i < 6; i++) begin
    mode_plan[12+2*i] = GEN_PHYSICS;
    disp_twin_of[12+2*i] = 13 + 2 * i;
  end
  disp_start(cfg, 1);
  min_events = 20;
  disp_require(DC_D0_M1024_RESET);
  disp_require_range(DC_D0_BELOW_POS, DC_D0_EQUAL_NEG);
  disp_require(DC_RELEASE_TWIN);
  finish_checks_at(slot_end(26));
  disp_finish();
  if (disp_noise_tracks < 100)
    disp_fail($sformatf("only %0d tracks with random d0 bits", disp_noise_tracks));
  if (disp_flags_seen != 0)
    disp_fail($sformatf("%0d displaced candidates at DISP_D0 1023", disp_flags_seen));
endtask

// DISP_D0 50 and DISP_ZCUT 60: the hard scatter, both z cut windows on both edges at three
// vertices, no vertex, and a neutral next to a displaced track in one region, across a region
// boundary and across the phi seam
task automatic test_disp_pileup();
  tb_config cfg;
  cfg = new();
  cfg.disp_d0 = 50;
  cfg.disp_zcut = 60;
  disp_hard_scatter_scene(8);
  disp_window_scene(10, 0, 0, 20, 60);
  disp_window_scene(12, 0, 1, 20, 60);
  disp_window_scene(14, -37, 1, 20, 60);
  disp_invalid_vertex_scene(16);
  disp_neighbour_scene(20, 0, 0, -30, -40, DC_NOT_NEIGHBOUR);
  disp_neighbour_scene(24, 0, 280, -30, 235, DC_HALO_NOT_NEIGHBOUR);
  disp_neighbour_scene(28, 0, -700, -30, 705, DC_SEAM_NOT_NEIGHBOUR);
  disp_start(cfg, 1);
  min_events = 28;
  disp_require(DC_HARD_SCATTER);
  disp_require_range(DC_WIDE_KEPT, DC_SEAM_NOT_NEIGHBOUR);
  finish_checks_at(slot_end(33));
  disp_finish();
endtask

// Linked displaced tracks under weights forced to 256 for every neutral with a prompt neighbour
task automatic test_disp_linking();
  tb_config cfg;
  cfg = new();
  cfg.disp_d0 = 50;
  foreach (cfg.median[i]) cfg.median[i] = 'hF00000;
  foreach (cfg.invrms[i]) cfg.invrms[i] = 'hFFFF;
  disp_link_scene(8, 300, 0, 0, 120, 10, 0, 400, DC_LINKED);

  // Muon and electron, each on its displaced track
  disp_track(10, 90, 0, 300, 0, -500, 4);
  add_directed(10, KIND_MUON, muon_word(90, 0, 300));
  disp_track(10, 50, 0, 360, 0, 0, 4);
  disp_fate_slot[10] = 1;
  disp_track(12, 70, 0, -300, 0, 77, 4);
  obj_em(12, 70, 0, -300);
  disp_track(12, 50, 0, -360, 0, 0, 4);
  disp_fate_slot[12] = 1;

  // The cluster in the next region links the track's halo copy, once beside sector 1 and once
  // across the seam
  disp_link_scene(14, 250, 0, 250, 80, 0, 235, -200, DC_HALO_LINKED);
  disp_link_scene(16, 200, 0, -710, 60, 0, 715, 500, DC_SEAM_LINKED);
  disp_start(cfg, 1);
  min_events = 14;
  disp_require_range(DC_LINKED, DC_ELECTRON);
  finish_checks_at(slot_end(19));
  disp_finish();
endtask

// Jets with 18, 16, 15 and 5 displaced constituents, then two full regions of displaced tracks
// back to back and the same region prompt
task automatic test_disp_jets();
  tb_config cfg;
  cfg = new();
  cfg.disp_d0 = 50;
  disp_jet_scene(8, 18, 0);
  disp_jet_scene(10, 16, 0);
  disp_jet_scene(12, 15, 3);
  disp_jet_scene(14, 5, 4);
  disp_full_scene(18, 1);
  disp_full_scene(19, 1);
  disp_full_scene(20, 0);
  disp_full_first  = 18;
  disp_full_region = bpf_gen_core_region(0, 0);
  disp_start(cfg, 1);
  min_events = 18;
  disp_require_range(DC_JET_COUNT, DC_FULL_REGION);
  finish_checks_at(slot_end(23));
  disp_finish();
endtask

// DISP_D0 40 with DISP_ZCUT 150, then the values swapped and committed 1,500 clocks after the
// first bc0 while slots 20 to 39 hold the scene. Slots 588 to 599 hold it again around the flip.
task automatic test_disp_swap();
  tb_config cfg;
  tb_config swapped;
  longint flip;
  seen_event last_old;
  seen_event first_new;
  cfg = new();
  cfg.disp_d0 = 40;
  cfg.disp_zcut = 150;
  for (int i = 20; i < 40; i++) disp_swap_scene(i);
  for (int i = 588; i < 600; i++) disp_swap_scene(i);
  disp_start(cfg, 2);
  flip = orbit_plan[1].start;
  min_events = 500;
  disp_require(DC_BANK_MATTERS);
  disp_require(DC_EPOCH_FLIP);
  disp_require(DC_WIDE_KEPT);

  wait_clock(first_bc0 + 1500);
  swapped = cfg.clone();
  swapped.disp_d0 = 150;
  swapped.disp_zcut = 40;
  program_config(swapped, 0);
  commit_config();
  disp_follow_commit();
  apb_check(REG_DISP_D0);
  apb_check(REG_DISP_ZCUT);
  if (cycle > flip - 1000) disp_fail("commit completed too close to the orbit start");
  if (cycle > planned_start(39)) disp_fail("commit completed after the scenes of slots 20 to 39");
  finish_checks_at(slot_end(SLOTS_PER_ORBIT + 8));

  last_old  = seen_of(SLOTS_PER_ORBIT - 1);
  first_new = seen_of(SLOTS_PER_ORBIT);
  if (last_old == null || first_new == null) begin
    disp_fail("no events of the two slots around the flip");
  end else begin
    string old_outcome;
    string new_outcome;
    old_outcome = disp_outcome(source_of(last_old), last_old.words[0][0], 0);
    new_outcome = disp_outcome(source_of(last_old), last_old.words[0][0], 1);
    if (last_old.epoch == first_new.epoch)
      disp_fail("the epoch does not change at the orbit start");
    else if (old_outcome == new_outcome)
      disp_fail("the two banks give the same tracks in the scene");
    else if (disp_clean(last_old) && disp_clean(first_new)) begin
      disp_hits[DC_BANK_MATTERS]++;
      disp_hits[DC_EPOCH_FLIP]++;
    end
  end
  disp_finish();
endtask

// Generated events with long-lived decays, DISP_D0 and DISP_ZCUT drawn from the seed
task automatic test_disp_random();
  tb_config cfg;
  cfg = new();
  cfg.disp_d0 = $urandom_range(200, 5);
  cfg.disp_zcut = $urandom_range(400, 20);
  bpf_gen_set("displaced_x10", 20);
  for (int i = 0; i < 40; i++) begin
    mode_plan[i] = GEN_PHYSICS;
    occupancy_plan[i] = i % 4 == 0 ? 0 : 50 * (i % 4);
  end
  $display("random settings: DISP_D0 %0d DISP_ZCUT %0d", cfg.disp_d0, cfg.disp_zcut);
  disp_start(cfg, 1);
  min_events = 30;
  disp_require(DC_GENERATED);
  disp_require(DC_GENERATED_JET);
  finish_checks_at(slot_end(40));
  disp_finish();
  if (disp_generated_tracks == 0) disp_fail("the generator made no displaced track");
  $display("displaced: %0d tracks of long-lived decays generated", disp_generated_tracks);
endtask

task automatic disp_run_test(input string name, output bit known);
  known = 1;
  if (name.len() > 6 && name.substr(name.len() - 6, name.len() - 1) == "_large" && !LARGE) begin
    disp_fail($sformatf("%s needs the large build", name));
    return;
  end
  case (name)
    "tb_disp_d0_edges", "tb_disp_d0_edges_large": test_disp_d0_edges();
    "tb_disp_release", "tb_disp_release_large": test_disp_release();
    "tb_disp_pileup", "tb_disp_pileup_large": test_disp_pileup();
    "tb_disp_linking", "tb_disp_linking_large": test_disp_linking();
    "tb_disp_jets", "tb_disp_jets_large": test_disp_jets();
    "tb_disp_swap", "tb_disp_swap_large": test_disp_swap();
    "tb_disp_random", "tb_disp_random_large": test_disp_random();
    default: known = 0;
  endcase
endtask
