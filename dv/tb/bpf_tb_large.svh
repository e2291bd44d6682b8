// Large-build tests of the top-level testbench, included in bpf_tb

// Directed events
//
// A test fills the object lists of a source slot here. The source then places each kind on its
// links in input position order, row by row, the same way the generator does.

word_t directed_objects[int][4][$];

localparam int KIND_TRACK = 0;
localparam int KIND_HAD = 1;
localparam int KIND_EM = 2;
localparam int KIND_MUON = 3;

function automatic int first_link_of(int kind);
  if (LARGE) return kind == KIND_TRACK ? 0 : kind == KIND_HAD ? 9 : kind == KIND_EM ? 13 : 15;
  return kind == KIND_TRACK ? 0 : kind == KIND_HAD ? 2 : kind == KIND_EM ? 4 : 5;
endfunction

function automatic int links_of(int kind);
  if (LARGE) return kind == KIND_TRACK ? 9 : kind == KIND_HAD ? 4 : kind == KIND_EM ? 2 : 1;
  return kind == KIND_MUON || kind == KIND_EM ? 1 : 2;
endfunction

function automatic word_t track_word(int pt, int eta, int phi, int z0, int quality);
  return {1'b1, 16'(pt), 11'(eta), 11'(phi), 10'(z0), 1'(pt), 3'(quality), 11'd0};
endfunction

function automatic word_t cluster_word(int et, int eta, int phi);
  return {1'b1, 16'(et), 11'(eta), 11'(phi), 25'd0};
endfunction

function automatic word_t muon_word(int pt, int eta, int phi);
  return {1'b1, 16'(pt), 11'(eta), 11'(phi), 1'(pt), 4'd9, 20'd0};
endfunction

function automatic void add_directed(int index, int kind, word_t word);
  directed_objects[index][kind].push_back(word);
endfunction

// Replaces the generated payload of a directed slot, called by the source
function automatic void directed_payload(source_slot s);
  if (!directed_objects.exists(s.index)) return;
  foreach (s.payload[i]) s.payload[i] = '0;
  s.objects = 0;
  for (int kind = 0; kind < 4; kind++) begin
    foreach (directed_objects[s.index][kind][i]) begin
      int row;
      int link;
      row  = i / links_of(kind);
      link = first_link_of(kind) + i % links_of(kind);
      if (row >= ROWS) begin
        fail($sformatf(
             "source slot %0d: %0d objects of kind %0d do not fit",
             s.index,
             directed_objects[s.index][kind].size(),
             kind
             ));
        break;
      end
      s.payload[row*16+link] = directed_objects[s.index][kind][i];
      s.objects++;
    end
  end
endfunction

// Region stores, computed here from the rules of the interface specification, give the overflow
// bits that every directed event must carry.
function automatic int kind_capacity(int kind);
  return kind == KIND_TRACK ? 32 : kind == KIND_HAD ? 24 : kind == KIND_EM ? 12 : 4;
endfunction

function automatic logic [8:0] expected_overflow(source_slot s);
  logic [8:0] overflow;
  overflow = '0;
  for (int r = 0; r < NR; r++) begin
    for (int kind = 0; kind < 4; kind++) begin
      int core_count;
      int halo_count;
      core_count = 0;
      halo_count = 0;
      for (int row = 0; row < ROWS; row++) begin
        for (int link = 0; link < NL; link++) begin
          word_t word;
          int eta;
          int phi;
          word = s.payload[row*16+link];
          if (kind_of_link(link) != kind || !word[63]) continue;
          eta = int'($signed(word[46:36]));
          phi = int'($signed(word[35:25]));
          if (bpf_gen_core_region(eta, phi) == r) begin
            if (core_count + halo_count < kind_capacity(kind)) begin
              core_count++;
            end else if (halo_count > 0) begin
              core_count++;
              halo_count--;
              overflow[r] = 1'b1;
            end else begin
              overflow[r] = 1'b1;
            end
          end else if (bpf_gen_in_extended(r, eta, phi) != 0) begin
            if (core_count + halo_count < kind_capacity(kind)) halo_count++;
            else overflow[r] = 1'b1;
          end
        end
      end
    end
  end
  return overflow;
endfunction

// Overflow bits of every directed event against the rules, counted per test
int directed_checked = 0;
int directed_overflowing = 0;

function automatic void check_directed_overflow();
  foreach (sb.seen[i]) begin
    source_slot s;
    logic [8:0] want;
    logic [8:0] seen;
    s = source_of(sb.seen[i]);
    if (s == null || !directed_objects.exists(s.index) || !sb.seen[i].matched) continue;
    want = expected_overflow(s);
    seen = sb.seen[i].error_word() [56:48];
    directed_checked++;
    if (want != 0) directed_overflowing++;
    if (seen != want) begin
      fail($sformatf(
           "source slot %0d: overflow bits %03h, the region rules give %03h", s.index, seen, want));
    end
  end
endfunction

// Output candidates at one position with one identity
function automatic int find_candidates(seen_event e, int eta, int phi, int id, output word_t found);
  int count;
  count = 0;
  found = '0;
  for (int l = 0; l < 2; l++) begin
    for (int w = 1; w <= 64; w++) begin
      word_t c;
      c = e.words[l][w];
      if (c[63] && c[24:22] == 3'(id) && c[46:36] == 11'(eta) && c[35:25] == 11'(phi)) begin
        count++;
        found = c;
      end
    end
  end
  return count;
endfunction

// Corners and edges of the 3 x 3 grid
//
// Each event puts every track at one eta value next to an edge of a region row, at every phi
// value next to a core or halo edge of the three sectors and at the seam, raw values outside
// -720 to 719 included. The other kinds take a share of the phi values at other eta values.
// Over 36 events the tracks and both cluster kinds meet every eta edge value at every phi edge
// value, and the muons a share of them.

localparam int ETA_EDGES = 18;

// Eta values next to each row and halo edge, counted from the most negative
function automatic int eta_edge(int n);
  int bases[6] = '{-207, -115, -23, 23, 115, 207};
  return bases[n/3] + n % 3 - 1;
endfunction

function automatic void edge_phis(output int phis[$]);
  int offsets[13] = '{-333, -332, -331, -241, -240, -239, 238, 239, 240, 241, 330, 331, 332};
  phis = '{};
  for (int sector = 0; sector < 3; sector++) begin
    foreach (offsets[i]) begin
      int phi;
      phi = -480 + 480 * sector + offsets[i];
      phis.push_back(phi > 719 ? phi - 1440 : phi < -720 ? phi + 1440 : phi);
    end
  end
  foreach (phis[i]) if (phis[i] == -720) phis[i] = 720;
  phis.push_back(-720);
  phis.push_back(719);
  phis.push_back(-721);
  phis.push_back(1023);
  phis.push_back(-1024);
endfunction

function automatic void plan_corner_event(int index, int step);
  int phis[$];
  int half;
  int track_eta;
  int had_eta;
  int em_eta;
  int muon_eta;
  edge_phis(phis);
  half = (step / ETA_EDGES) % 2;
  track_eta = eta_edge(step % ETA_EDGES);
  had_eta = eta_edge((step + 6) % ETA_EDGES);
  em_eta = eta_edge((step + 12) % ETA_EDGES);
  muon_eta = eta_edge((step + 3) % ETA_EDGES);
  foreach (phis[i]) begin
    int pt;
    pt = 8 + (37 * i + 11 * step) % 290;
    add_directed(index, KIND_TRACK, track_word(pt, track_eta, phis[i], i % 5 - 2, 4 + i % 4));
    if (i % 2 == half) add_directed(index, KIND_HAD, cluster_word(pt + 40, had_eta, phis[i]));
    if (i % 3 == half || (half != 0 && i % 3 == 2)) begin
      add_directed(index, KIND_EM, cluster_word(pt / 2 + 6, em_eta, phis[i]));
    end
    if (i % 8 == step % 8) add_directed(index, KIND_MUON, muon_word(pt + 3, muon_eta, phis[i]));
  end
endfunction

task automatic test_large_corners();
  tb_config cfg;
  cfg = new();
  for (int step = 0; step < 2 * ETA_EDGES; step++) plan_corner_event(6 + step, step);
  standard_start(cfg, 1);
  min_events = 40;
  finish_checks_at(slot_end(6 + 2 * ETA_EDGES + 2));
  check_directed_overflow();
  if (directed_checked < 2 * ETA_EDGES) begin
    fail($sformatf("only %0d directed events checked", directed_checked));
  end
  expect_no_link_errors(6, 6 + 2 * ETA_EDGES, "corners");
  $display("corners: %0d directed events, %0d with a region over capacity", directed_checked,
           directed_overflowing);
endtask

// Full region with halos in eta and phi, back to back
//
// The target is a region of the middle row, so that it has eta halos on both sides. Each kind
// arrives as halo copies first (eta, phi and corner halos), then more core copies than the
// region holds, which evict the halos and are then truncated, then late halo copies that are
// dropped.

function automatic void plan_full_halo(int index, int region);
  int sector;
  int centre;
  int halo_first[4] = '{12, 8, 5, 2};
  int core[4] = '{40, 30, 16, 6};
  int halo_after[4] = '{5, 4, 3, 2};
  sector = region % 3;
  centre = -480 + 480 * sector;
  for (int kind = 0; kind < 4; kind++) begin
    int total;
    total = halo_first[kind] + core[kind] + halo_after[kind];
    for (int n = 0; n < total; n++) begin
      int eta;
      int phi;
      int pt;
      int side;
      pt   = 4 + (53 * n + 17 * kind + 7 * index) % 397;
      side = n % 2 ? 1 : -1;
      if (n >= halo_first[kind] && n < halo_first[kind] + core[kind]) begin
        eta = -114 + (29 * n + 3 * index) % 228;
        phi = centre - 239 + (41 * n + 5 * index) % 478;
      end else begin
        case (n % 3)
          0: begin
            eta = side > 0 ? 115 + (13 * n) % 92 : -116 - (13 * n) % 91;
            phi = centre - 200 + (37 * n) % 400;
          end
          1: begin
            eta = -100 + (31 * n) % 200;
            phi = centre + side * (240 + (11 * n) % 92);
          end
          default: begin
            eta = side > 0 ? 115 + (7 * n) % 92 : -116 - (7 * n) % 91;
            phi = centre - side * (240 + (19 * n) % 92);
          end
        endcase
        if (phi > 719) phi -= 1440;
        if (phi < -720) phi += 1440;
      end
      case (kind)
        KIND_TRACK: add_directed(index, kind, track_word(pt, eta, phi, (n % 7) - 3, 1 + n % 7));
        KIND_MUON: add_directed(index, kind, muon_word(pt, eta, phi));
        default: add_directed(index, kind, cluster_word(pt, eta, phi));
      endcase
    end
  end
endfunction

task automatic test_large_full_halo();
  tb_config cfg;
  int run;
  int best_run;
  int region_plan[int];
  cfg = new();
  for (int i = 10; i < 18; i++) region_plan[i] = 4;
  for (int i = 22; i < 25; i++) region_plan[i] = 3;
  for (int i = 25; i < 28; i++) region_plan[i] = 5;
  foreach (region_plan[i]) plan_full_halo(i, region_plan[i]);
  standard_start(cfg, 1);
  min_events = 30;
  finish_checks_at(slot_end(34));
  check_directed_overflow();
  run = 0;
  best_run = 0;
  for (int index = 6; index < 34; index++) begin
    seen_event e;
    e = seen_of(index);
    if (e == null || !region_plan.exists(index)) begin
      run = 0;
      continue;
    end
    if (!e.error_word() [ERR_OVERFLOW+region_plan[index]]) begin
      fail($sformatf(
           "source slot %0d: region %0d over capacity without its overflow bit (%016h)",
           index,
           region_plan[index],
           e.error_word()
           ));
      run = 0;
    end else begin
      run++;
      if (run > best_run) best_run = run;
    end
  end
  if (best_run < 8) fail($sformatf("only %0d back-to-back overflowing events", best_run));
  expect_no_link_errors(6, 34, "full region with halos");
endtask

// Three-link chain across an eta edge
//
// A hadronic cluster sits 5 units inside a row edge. A track 28 units further links to it, an
// EM cluster 29 units beyond that and a competing track 26 units beyond that take each other, so
// the cluster's neutral depends on an object 83 units away, which is still inside the halo of 92.
// The link limits are programmed above 30. A decoy track 35 units on the other side of the
// cluster and a decoy EM cluster 33 units beyond it would link if the limits were not clamped.
// In every second event the tracks have quality 0, the vertex is invalid and neutrals keep their
// whole pT, and the test then checks each chain's neutral and photons itself.

typedef struct {
  int index;
  int boundary;
  int direction;
  int phi;
  int cluster_et;
  int track_pt;
  int decoy_et;
} chain_t;
chain_t chains[$];

function automatic void plan_chain(int index, int boundary, int direction, int phi, bit no_vertex);
  chain_t c;
  int cluster;
  int quality;
  quality = no_vertex ? 0 : 5;
  cluster = boundary - 5 * direction;
  c.index = index;
  c.boundary = boundary;
  c.direction = direction;
  c.phi = phi;
  c.cluster_et = 300 + 8 * chains.size();
  c.track_pt = 100 + 3 * chains.size();
  c.decoy_et = 60 + chains.size();
  add_directed(index, KIND_HAD, cluster_word(c.cluster_et, cluster, phi));
  add_directed(index, KIND_TRACK, track_word(c.track_pt, cluster + 28 * direction, phi, 0, quality
               ));
  add_directed(index, KIND_EM, cluster_word(50, cluster + 57 * direction, phi));
  add_directed(index, KIND_TRACK, track_word(80, cluster + 83 * direction, phi, 1, quality));
  add_directed(index, KIND_TRACK, track_word(70, cluster - 35 * direction, phi + 2, -1, quality));
  add_directed(index, KIND_EM, cluster_word(c.decoy_et, cluster - 68 * direction, phi + 2));
  if (no_vertex) chains.push_back(c);
endfunction

task automatic test_large_clamp_chain();
  tb_config cfg;
  int checked;
  cfg = new();
  cfg.limit_had = 45;
  cfg.limit_em = 40;
  cfg.limit_mu = 255;
  for (int i = 6; i < 30; i++) begin
    bit no_vertex;
    no_vertex = i % 2 == 0;
    for (int sector = 0; sector < 3; sector++) begin
      int phi;
      phi = -480 + 480 * sector + (i % 3) * 60 - 60;
      plan_chain(i, 115, (i / 2 + sector) % 2 ? 1 : -1, phi, no_vertex);
      plan_chain(i, -115, (i / 2 + sector) % 2 ? -1 : 1, phi + 20, no_vertex);
    end
    if (i % 4 == 1) begin
      // The same chains across the seam in phi as well
      plan_chain(i, 115, 1, 719, no_vertex);
      plan_chain(i, -115, -1, -700, no_vertex);
    end
  end
  standard_start(cfg, 1);
  min_events = 25;
  finish_checks_at(slot_end(32));
  check_directed_overflow();
  checked = 0;
  foreach (chains[i]) begin
    seen_event e;
    word_t found;
    int cluster;
    int count;
    chain_t c;
    c = chains[i];
    e = seen_of(c.index);
    if (e == null || !e.matched) begin
      fail($sformatf("no event of source slot %0d", c.index));
      continue;
    end
    if (e.words[0][0][63]) fail($sformatf("source slot %0d has a vertex", c.index));
    cluster = c.boundary - 5 * c.direction;
    count   = find_candidates(e, cluster, c.phi, 4, found);
    if (count != 1 || int'(found[62:47]) != c.cluster_et - c.track_pt) begin
      fail($sformatf(
           "source slot %0d: neutral of the cluster at eta %0d phi %0d is %s, expected pT %0d",
           c.index,
           cluster,
           c.phi,
           count == 1 ? describe_candidate(
               found
           ) : "missing",
           c.cluster_et - c.track_pt
           ));
    end
    if (find_candidates(e, cluster + 57 * c.direction, c.phi, 5, found) != 0) begin
      fail($sformatf(
           "source slot %0d: the EM cluster at eta %0d is a photon",
           c.index,
           cluster + 57 * c.direction
           ));
    end
    if (find_candidates(e, cluster - 68 * c.direction, c.phi + 2, 5, found) != 1) begin
      fail($sformatf(
           "source slot %0d: the decoy EM cluster at eta %0d is not a photon",
           c.index,
           cluster - 68 * c.direction
           ));
    end
    checked++;
  end
  if (checked < 60) fail($sformatf("only %0d chains checked", checked));
  expect_no_link_errors(6, 30, "clamp chain");
  $display("clamp chain: %0d chains checked without a vertex", checked);
endtask

// Link faults on a track, a hadronic, an EM and the muon link
//
// Each fault hits one link in one slot, spaced so that no link reaches its error limit. Then each
// link goes down for two slots and requalifies.

typedef struct {
  int index;
  int link;
  injection_e injection;
  int bit_base;
} large_fault_t;

task automatic test_large_link_faults();
  tb_config cfg;
  large_fault_t faults[$];
  int fault_links[4] = '{0, 9, 13, 15};
  int down_first[4];
  int unsigned state;
  bit error;
  cfg = new();
  for (int k = 0; k < 4; k++) begin
    int l;
    l = fault_links[k];
    faults.push_back('{10 + k, l, k % 2 ? INJ_CRC_TRAILER : INJ_CRC_PAYLOAD, ERR_CRC});
    faults.push_back('{15 + k, l, k == 1 ? INJ_ORBIT : k == 2 ? INJ_LINK_ID : INJ_CROSSING, ERR_ID
                     });
    faults.push_back('{k == 2 ? 24 : k == 3 ? 22 : 20 + k, l, k == 2 ? INJ_LATE9 : INJ_DROP,
                     ERR_MISSING});
    down_first[k] = 28 + 8 * k;
  end

  // The late frame on link 13 ends too late for the next one to start inside its header window,
  // so the PHY loses that frame as well
  faults.push_back('{25, 13, INJ_NONE, ERR_MISSING});
  foreach (faults[i]) injection_plan[faults[i].index*16+faults[i].link] = faults[i].injection;
  standard_start(cfg, 1);
  for (int k = 0; k < 4; k++) begin
    window_t w;
    w.link = fault_links[k];
    w.from = planned_start(down_first[k]) + 10;
    w.to   = planned_start(down_first[k] + 2) - 10;
    down_windows.push_back(w);
  end

  // Link state while each link is down
  for (int k = 0; k < 4; k++) begin
    wait_clock(planned_start(down_first[k] + 1) + 20);
    apb_read(REG_LINK_STATE, state, error);
    if (error || state[2*fault_links[k]+:2] != 0) begin
      fail($sformatf(
           "link %0d in state %0d while its link_up is low",
           fault_links[k],
           state[2*fault_links[k]+:2]
           ));
    end
  end

  min_events = 40;
  finish_checks_at(slot_end(62));

  // Exactly the one error bit in each fault slot
  foreach (faults[i]) begin
    seen_event e;
    logic [63:0] want;
    e = seen_of(faults[i].index);
    want = 64'd1 << (faults[i].bit_base + faults[i].link);
    if (e == null) begin
      fail($sformatf("no event of source slot %0d", faults[i].index));
    end else if ({e.error_word() [63:57], e.error_word() [47:0]} != {7'd0, want[47:0]}) begin
      fail($sformatf(
           "source slot %0d: %s on link %0d gives error word %016h",
           faults[i].index,
           faults[i].injection.name(),
           faults[i].link,
           e.error_word()
           ));
    end
  end

  // Down slots flag the link missing, and it is delivered again after requalifying
  for (int k = 0; k < 4; k++) begin
    int l;
    l = fault_links[k];
    for (int index = down_first[k]; index < down_first[k] + 8; index++) begin
      seen_event e;
      e = seen_of(index);
      if (e == null) begin
        fail($sformatf("no event of source slot %0d", index));
        continue;
      end
      if ((e.error_word() [47:0] & ~(48'd1 << (ERR_MISSING + l))) != 0) begin
        fail($sformatf("source slot %0d, link %0d down: error word %016h", index, l, e.error_word()
             ));
      end
      if (index < down_first[k] + 2 && !e.error_word() [ERR_MISSING+l]) begin
        fail($sformatf("source slot %0d: link %0d down without its missing bit", index, l));
      end
      if (index >= down_first[k] + 2 + int'(cfg.qual_count) && e.error_word() [ERR_MISSING+l]) begin
        fail($sformatf(
             "source slot %0d: link %0d still missing %0d slots after it came up",
             index,
             l,
             index - down_first[k] - 2
             ));
      end
    end
  end
  expect_no_link_errors(6, 10, "before the faults");
  expect_no_link_errors(60, 62, "after the faults");
endtask

// Core-side reads in the first cycle after each reset
//
// Both resets come in heavy traffic. After the APB reset a read of EVENTS starts in the first
// pclk cycle, is held while the APB domain leaves its reset and then crosses to the core. After
// the core reset a read of CORE_STATUS starts in the first pclk cycle. When that cycle falls
// within the two clocks in which the core still holds its reset, PSLVERR with data zero is also
// accepted.

// Core register read against the model, started on the current pclk edge
task automatic first_core_read(input int unsigned addr, input bit allow_reset_error,
                               input string what);
  int unsigned data;
  int unsigned first_value;
  int unsigned last_value;
  int first_error;
  int last_error;
  bit error;
  int waits;
  first_value = bpf_model_apb_read(addr, first_error);
  apb_cycle(0, addr, 0, data, error, waits);
  last_value = bpf_model_apb_read(addr, last_error);
  $display("%s: %03h read, PSLVERR %0d, data %08h, %0d wait states", what, addr, error, data,
           waits);
  if (error && allow_reset_error && data == 0) begin
    return;
  end else if (int'(error) != first_error && int'(error) != last_error) begin
    fail($sformatf("%s: %03h read PSLVERR %0d, the model gives %0d", what, addr, error, last_error
         ));
  end else if (!error && !(data inside {[first_value : last_value]}) && data != first_value &&
               data != last_value) begin
    fail($sformatf(
         "%s: %03h reads %08h, expected %08h to %08h", what, addr, data, first_value, last_value));
  end
endtask

// Core clocks after rst_ni rises within which the APB side may still see the core in reset
function automatic int reset_window_clocks();
  return 8 + int'($ceil(4.0 * pclk_half / CLK_HALF));
endfunction

task automatic test_large_reset_reads();
  tb_config cfg;
  longint reset_start;
  longint reset_end;
  longint restart;
  int events_before;
  cfg = new();
  bpf_gen_set("pileup_x10", 600);
  standard_start(cfg, 1);
  min_events = 40;

  // APB reset, then EVENTS in the first cycle after it
  wait_clock(first_bc0 + 1500);
  @(posedge pclk);
  presetn <= 1'b0;
  @(posedge pclk);
  bpf_model_apb_reset();
  repeat (3) @(posedge pclk);
  presetn <= 1'b1;
  first_core_read(REG_EVENTS, 0, "after the APB reset");
  shadow_now = new();

  // Core resets, the first in traffic. Their lengths differ by one clock, so that the reads start
  // at different phases. A read right after rst_ni rises may still see the core in reset, and the
  // first read after the handshake window of 8 clocks plus 4 pclk cycles must complete normally.
  events_before = 0;
  for (int k = 0; k < 6; k++) begin
    longint offset;
    reset_start = cycle + (k == 0 ? 700 : 200);
    reset_end   = reset_start + 300 + k;
    reset_from.push_back(reset_start);
    reset_to.push_back(reset_end);
    wait_clock(reset_start);
    if (k == 0) events_before = sb.compared;
    wait_clock(reset_end);
    @(posedge pclk);
    offset = cycle - reset_end;
    first_core_read(REG_CORE_STATUS, 1, $sformatf(
                    "core reset %0d, read starting %0d clocks after it", k, offset));
    wait_clock(reset_end + reset_window_clocks());
    @(posedge pclk);
    offset = cycle - reset_end;
    first_core_read(REG_CORE_STATUS, 0, $sformatf(
                    "core reset %0d, first read after the window, %0d clocks after it", k, offset));
    apb_check(REG_STATUS);
  end
  apb_check(REG_EVENTS);

  // Software commits again and the next bc0 starts the timebase
  commit_config();
  restart = cycle + 300;
  restart_orbits(restart, 1);
  first_bc0 = restart;
  finish_checks_at(slot_end(30));
  if (events_before < 15) fail($sformatf("only %0d events before the core reset", events_before));
  if (sb.compared - events_before < 20) begin
    fail($sformatf("only %0d events after the core reset", sb.compared - events_before));
  end
endtask

// Large-build tests, and the small-build tests that run on it as they are
function automatic bit large_test_known(string name);
  return name inside {"tb_large_occupancy", "tb_large_edges", "tb_large_full_region",
                      "tb_large_corners", "tb_large_full_halo", "tb_large_clamp_chain",
                      "tb_large_link_faults", "tb_large_skew_sweep", "tb_large_commit_traffic",
                      "tb_large_core_reset", "tb_large_apb_reset", "tb_large_reset_reads"};
endfunction

task automatic run_large_test(input string name);
  if (!LARGE) begin
    fail($sformatf("%s needs the large build", name));
    return;
  end
  case (name)
    "tb_large_occupancy": test_occupancy();
    "tb_large_edges": test_edges();
    "tb_large_full_region": test_full_region();
    "tb_large_corners": test_large_corners();
    "tb_large_full_halo": test_large_full_halo();
    "tb_large_clamp_chain": test_large_clamp_chain();
    "tb_large_link_faults": test_large_link_faults();
    "tb_large_skew_sweep": begin
      skew_lag = 1;
      test_skew(1);
    end
    "tb_large_commit_traffic": test_commit_traffic();
    "tb_large_core_reset": test_core_reset();
    "tb_large_apb_reset": test_apb_reset();
    "tb_large_reset_reads": test_large_reset_reads();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
