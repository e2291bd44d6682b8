// Jet finder against the C reference model, with directed and random events at the full pair rate

module tb_bpf_jet_finder;
  import bpf_pkg::*;
  import bpf_objects_tb_pkg::*;

  import "DPI-C" function int bpf_model_jets_from_ranks(
    input longint unsigned ranks[128],
    input int unsigned jet_seed_pt,
    output int unsigned jet_pt[16],
    output int jet_eta[16],
    output int jet_phi[16],
    output int unsigned jet_count[16],
    output int overflow,
    output int member[128]
  );

  import "DPI-C" function int bpf_model_tau_sums_from_ranks(
    input longint unsigned ranks[128],
    input int unsigned jet_seed_pt,
    input int unsigned tau_signal_dr2,
    output int unsigned prongs[16],
    output int charge[16],
    output int unsigned charged_pt[16],
    output int unsigned photon_pt[16],
    output int lepton[16]
  );

  import "DPI-C" function int bpf_model_jet_displaced_from_ranks(
    input longint unsigned ranks[128],
    input int unsigned jet_seed_pt,
    output int unsigned displaced[16]
  );

  localparam int unsigned Ranks = 2 * FRAME_WORDS;
  localparam int unsigned JetWidth = $clog2(MAX_JETS + 1);
  localparam int unsigned ConeDr2 = 8403;
  localparam int HadronWeight = 3;

  typedef enum int {
    SCENE_RANDOM,
    SCENE_CLUSTER,
    SCENE_BOUNDARY,
    SCENE_SEAM,
    SCENE_TWO_CONES,
    SCENE_SAME_PAIR,
    SCENE_SEED_RUN,
    SCENE_SATURATE,
    SCENE_EQUAL,
    SCENE_THRESHOLD,
    SCENE_REPEAT,
    SCENE_TAU,
    SCENE_DISPLACED,
    SCENE_COUNT
  } scene_e;

  typedef struct {
    int            number;
    scene_e        scene;
    int unsigned   signal_dr2;
    bpf_jet_t      jets[MAX_JETS];
    bpf_tau_sums_t sums[MAX_JETS];
    int            charge[MAX_JETS];
    bit            overflow;
    bpf_tag_t      tag;
  } expected_t;

  typedef struct {
    int number;
    int rank;
    int jet;
    bit seed;
  } decision_t;

  logic                                        clk;
  logic                                        rst_n;
  logic                                        pair_valid;
  logic          [          5:0]               pair_index;
  bpf_cand_t     [          1:0]               pair;
  bpf_tag_t                                    pair_tag;
  bpf_pt_t                                     seed_pt;
  logic          [TAU_DR2_W-1:0]               signal_dr2;
  logic                                        jets_valid;
  bpf_jet_t      [ MAX_JETS-1:0]               jets;
  bpf_tau_sums_t [ MAX_JETS-1:0]               sums;
  logic                                        overflow;
  bpf_tag_t                                    jets_tag;
  logic          [          1:0]               decide_valid;
  logic          [          1:0][JetWidth-1:0] decide_jet;
  logic          [          1:0]               decide_seed;
  logic                                        decide_parity;

  bpf_jet_finder u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .pair_valid_i   (pair_valid),
      .pair_index_i   (pair_index),
      .pair_i         (pair),
      .pair_tag_i     (pair_tag),
      .seed_pt_i      (seed_pt),
      .signal_dr2_i   (signal_dr2),
      .jets_valid_o   (jets_valid),
      .jets_o         (jets),
      .sums_o         (sums),
      .overflow_o     (overflow),
      .jets_tag_o     (jets_tag),
      .decide_valid_o (decide_valid),
      .decide_jet_o   (decide_jet),
      .decide_seed_o  (decide_seed),
      .decide_parity_o(decide_parity)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned     checks;
  int unsigned     failures;
  int unsigned     events_done;
  int unsigned     overflow_events;
  int unsigned     lost_events;
  int unsigned     scene_seen      [SCENE_COUNT];
  int unsigned     sums_seen       [          8];
  int unsigned     displaced_seen  [          2];
  longint unsigned cycle;

  expected_t       expected_q      [          $];
  longint unsigned last_pair_q     [          $];
  decision_t       decision_q      [          2] [$];
  int              latency;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      if (failures <= 40) $display("FAIL jet_finder %s", what);
    end
  endfunction

  // An offset (deta, dphi) with deta^2 + dphi^2 = dr2, both within the jet cone's box
  function automatic bit find_offset(input int dr2, output int deta, output int dphi);
    int start = $urandom_range(91);
    for (int i = 0; i <= 91; i++) begin
      int a = (start + i) % 92;
      int rest = dr2 - a * a;
      int b;
      if (rest < 0) continue;
      b = 0;
      while ((b + 1) * (b + 1) <= rest) b++;
      if (b * b == rest && b <= 91) begin
        deta = $urandom_range(1) != 0 ? a : -a;
        dphi = $urandom_range(1) != 0 ? b : -b;
        if ($urandom_range(1) != 0) begin
          int swap = deta;
          deta = dphi;
          dphi = swap;
        end
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int charge_value(input logic [TAU_CHARGE_W-1:0] charge);
    return charge[TAU_CHARGE_W-1] ? int'(charge) - (1 << TAU_CHARGE_W) : int'(charge);
  endfunction

  function automatic int dr2_between(input bpf_cand_t a, input bpf_cand_t b);
    int deta = int'(a.eta) - int'(b.eta);
    int dphi = wrap_phi(int'(a.phi) - int'(b.phi));
    return deta * deta + dphi * dphi;
  endfunction

  point_t previous_points[$];

  // Seeds far apart on a 200 grid in eta and phi, all above the threshold
  function automatic void seed_grid(input int count, input int pt_top, ref point_t points[$]);
    for (int i = 0; i < count; i++) begin
      points.push_back(point(pt_top - i, -700 + 200 * (i % 7), -700 + 200 * (i / 7)));
    end
  endfunction

  // A new signal cone with offsets on its edge and one unit outside it, where both exist
  function automatic void tau_cone(inout int unsigned cone_dr2, output int edge_eta,
                                   output int edge_phi, output int out_eta, output int out_phi);
    int unsigned previous = cone_dr2;
    for (int tries = 0; tries < 200; tries++) begin
      cone_dr2 = pick('{$urandom_range(40), $urandom_range(600), $urandom_range(ConeDr2 - 1)});
      if (cone_dr2 != previous && find_offset(
              int'(cone_dr2), edge_eta, edge_phi
          ) && find_offset(
              int'(cone_dr2) + 1, out_eta, out_phi
          ))
        return;
    end
  endfunction

  function automatic void make_event(input scene_e scene, output bpf_cand_t ranks[Ranks],
                                     output int unsigned threshold, inout int unsigned cone_dr2);
    point_t points            [$];
    int     null_percent;
    int     count;
    int     displaced_percent;
    null_percent = pick('{0, 0, 5, 20, 60});
    displaced_percent = pick('{0, 5, 30, 100});
    threshold = pick('{8, 8, 40, 200, 1000, $urandom_range(2000)});
    if ($urandom_range(30) == 0) threshold = 0;
    if ($urandom_range(30) == 0) threshold = 65535;

    case (scene)
      // Seeds ringed by candidates on the signal cone's edge and one unit outside it, some
      // cones overlapping, up to five charged hadrons and leptons in a cone
      SCENE_TAU: begin
        int seeds = $urandom_range(MAX_JETS, 3);
        int edge_eta;
        int edge_phi;
        int out_eta;
        int out_phi;
        int others;
        if (threshold > 60000) threshold = 8;
        tau_cone(cone_dr2, edge_eta, edge_phi, out_eta, out_phi);

        for (int s = 0; s < seeds; s++) begin
          int spacing = $urandom_range(3) == 0 ? 100 : 200;
          int eta = -800 + spacing * (s % 8);
          int phi = -700 + 200 * (s / 8) + ($urandom_range(1) != 0 ? 0 : 37);
          int pt = threshold + 3000 - 7 * s;
          int hadrons = pick('{0, 1, 1, 2, 3, 3, 4, 5});
          points.push_back(point(pt, eta, phi, pick('{1, 1, 1, 1, 4, 5})));

          for (int i = 0; i < hadrons; i++) begin
            int where = $urandom_range(3);
            int deta = edge_eta;
            int dphi = edge_phi;
            if (where == 1) begin
              deta = out_eta;
              dphi = out_phi;
            end else if (where >= 2) begin
              void'(find_offset(int'(cone_dr2), deta, dphi));
              deta = deta / 2;
              dphi = dphi / 2;
            end
            points.push_back(point($urandom_range(pt - 1), eta + deta, phi + dphi, 1));
          end

          // Photons, neutral hadrons and leptons on the same rings, turned by 90 degrees
          others = $urandom_range(4);
          for (int i = 0; i < others; i++) begin
            int where = $urandom_range(2);
            int deta = where == 0 ? edge_eta : out_eta;
            int dphi = where == 0 ? edge_phi : out_phi;
            int pid = pick('{5, 5, 5, 4, 2, 3});
            if (where == 2) begin
              deta = $urandom_range(10) - 5;
              dphi = $urandom_range(10) - 5;
            end
            points.push_back(point($urandom_range(pt - 1), eta - dphi, phi + deta, pid));
          end

          if ($urandom_range(2) == 0) begin
            int deta = $urandom_range(120) - 60;
            int dphi = $urandom_range(120) - 60;
            points.push_back(point($urandom_range(pt - 1), eta + deta, phi + dphi));
          end
        end
        null_percent = pick('{0, 0, 5});
      end

      // Seeds far apart, each with 16 to 40 constituents close by, so that the displaced count
      // of a jet saturates
      SCENE_DISPLACED: begin
        int seeds = $urandom_range(3, 1);
        if (threshold > 60000) threshold = 8;
        for (int s = 0; s < seeds; s++) begin
          int eta = -600 + 400 * s;
          int phi = $urandom_range(1439) - 720;
          int pt = threshold + 3000 - s;
          int members = $urandom_range(40, 16);
          points.push_back(point(pt, eta, phi, 1));
          for (int i = 0; i < members; i++) begin
            int pid = pick('{1, 1, 1, 1, 1, 2, 3, 4, 5});
            if (i < 16) pid = 1;
            points.push_back(point(
                             $urandom_range(
                                 pt - 1
                             ),
                             eta + $urandom_range(
                                 80
                             ) - 40,
                             phi + $urandom_range(
                                 80
                             ) - 40,
                             pid
                             ));
          end
        end
        null_percent = 0;
        displaced_percent = 100;
      end

      SCENE_RANDOM: begin
        count = $urandom_range(Ranks);
        for (int i = 0; i < count; i++) begin
          points.push_back(
              point($urandom_range(3000), $urandom_range(2047) - 1024, $urandom_range(1439) - 720));
        end
      end

      SCENE_CLUSTER: begin
        int centres = $urandom_range(24, 1);
        int centre_eta[$];
        int centre_phi[$];
        random_centres(centres, 600, centre_eta, centre_phi);
        for (int i = 0; i < Ranks; i++) begin
          int c = $urandom_range(centres - 1);
          points.push_back(point(
                           threshold + $urandom_range(
                               500
                           ),
                           centre_eta[c] + $urandom_range(
                               260
                           ) - 130,
                           centre_phi[c] + $urandom_range(
                               260) - 130
                           ));
        end
        null_percent = pick('{0, 5});
      end

      SCENE_BOUNDARY: begin
        int offsets[$] = '{
            0,
            1,
            -1,
            11,
            -11,
            60,
            -60,
            69,
            -69,
            70,
            -70,
            90,
            -90,
            91,
            -91,
            92,
            -92,
            300,
            -300
        };
        int seeds = $urandom_range(4, 1);
        for (int s = 0; s < seeds; s++) begin
          int eta = $urandom_range(1000) - 500;
          int phi = $urandom_range(1439) - 720;
          points.push_back(point(threshold + 2000 - s, eta, phi));
          for (int i = 0; i < 24; i++) begin
            points.push_back(
                point($urandom_range(threshold + 1000), eta + pick(offsets), phi + pick(offsets)));
          end
        end
      end

      SCENE_SEAM: begin
        int offsets[$] = '{0, 1, 11, 60, 69, 70, 91, 92};
        for (int s = 0; s < 4; s++) begin
          int eta = $urandom_range(800) - 400;
          int phi = s[0] ? 719 - $urandom_range(40) : -720 + $urandom_range(40);
          points.push_back(point(threshold + 3000 - s, eta, phi));
          for (int i = 0; i < 12; i++) begin
            int dphi = $urandom_range(1) != 0 ? pick(offsets) : -pick(offsets);
            points.push_back(
                point($urandom_range(threshold + 500), eta + $urandom_range(40) - 20, phi + dphi));
          end
        end
      end

      // The candidate at eta + 50 lies in both cones and belongs to the first jet
      SCENE_TWO_CONES: begin
        for (int s = 0; s < 3; s++) begin
          int eta = -600 + 400 * s;
          int phi = $urandom_range(1439) - 720;
          points.push_back(point(threshold + 2000 - 2 * s, eta, phi));
          points.push_back(point(threshold + 1999 - 2 * s, eta + 100, phi + $urandom_range(20) - 10
                           ));
          points.push_back(point($urandom_range(threshold), eta + 50, phi));
          points.push_back(point(threshold + $urandom_range(50), eta + 50, phi + 40));
        end
      end

      // Seed and cone member in one pair, also across a pair boundary
      SCENE_SAME_PAIR: begin
        for (int s = 0; s < 20; s++) begin
          int eta = $urandom_range(1800) - 900;
          int phi = $urandom_range(1439) - 720;
          int pt = threshold + 5000 - 10 * s;
          points.push_back(point(pt, eta, phi));
          points.push_back(point(
                           pt - 1, eta + $urandom_range(120) - 60, phi + $urandom_range(120) - 60));
          if ($urandom_range(1) != 0) points.push_back(point(pt - 2, eta + 30, phi - 30));
        end
        null_percent = 0;
      end

      // Seeds on consecutive clocks up to the jet limit, then the case after the 16th
      SCENE_SEED_RUN: begin
        int extra = $urandom_range(4);
        int pt_top = threshold + 3000;
        seed_grid(16, pt_top, points);
        case (extra)
          0: ;
          1: points.push_back(point(pt_top - 20, 700, 700));
          2: points.push_back(point(pt_top - 20, -690, -710));
          3: points.push_back(point(threshold > 0 ? threshold - 1 : 0, 700, 700));
          default: begin
            for (int i = 0; i < 20; i++)
            points.push_back(point(pt_top - 20 - i, 700, 700 - 100 * i));
          end
        endcase
        for (int i = 0; i < 40; i++) begin
          points.push_back(
              point(
              $urandom_range(pt_top - 40), $urandom_range(1800) - 900, $urandom_range(1439) - 720));
        end
      end

      SCENE_SATURATE: begin
        int eta = $urandom_range(1000) - 500;
        int phi = $urandom_range(1439) - 720;
        for (int i = 0; i < Ranks; i++) begin
          points.push_back(point(
                           65535 - $urandom_range(
                               i < 4 ? 0 : 9000
                           ),
                           eta + $urandom_range(
                               60
                           ) - 30,
                           phi + $urandom_range(
                               60) - 30
                           ));
        end
        null_percent = pick('{0, 0, 5});
      end

      SCENE_EQUAL: begin
        int pt = $urandom_range(1) != 0 ? threshold : threshold + $urandom_range(100);
        for (int i = 0; i < Ranks; i++) begin
          points.push_back(point(pt, $urandom_range(600) - 300, $urandom_range(600) - 300));
        end
      end

      SCENE_THRESHOLD: begin
        if (threshold == 0) threshold = 1;
        for (int i = 0; i < Ranks; i++) begin
          points.push_back(point(
                           threshold + $urandom_range(
                               2
                           ) - 1,
                           $urandom_range(
                               1200
                           ) - 600,
                           $urandom_range(
                               1439) - 720
                           ));
        end
      end

      default: begin
        points = previous_points;
        if (points.size() == 0) points.push_back(point(threshold, 0, 0));
      end
    endcase

    previous_points = points;
    place_spread(points, null_percent, HadronWeight, ranks, displaced_percent);
  endfunction

  // Signal cone of an event, often on or next to the distance of a constituent to its seed
  function automatic int unsigned signal_cone(
      input bpf_cand_t ranks[Ranks], input int unsigned threshold, input int unsigned previous);
    longint unsigned words        [128];
    int unsigned     jet_pt       [ 16];
    int              jet_eta      [ 16];
    int              jet_phi      [ 16];
    int unsigned     jet_count    [ 16];
    int              jet_overflow;
    int              member       [128];
    int              seed_rank    [ 16];
    int              distances    [  $];
    int unsigned     result;
    foreach (ranks[r]) words[r] = 64'(ranks[r]);
    void'(bpf_model_jets_from_ranks(
        words, threshold, jet_pt, jet_eta, jet_phi, jet_count, jet_overflow, member
    ));
    foreach (seed_rank[j]) seed_rank[j] = -1;
    for (int r = 0; r < Ranks; r++) begin
      if (member[r] < 0) continue;
      if (seed_rank[member[r]] < 0) seed_rank[member[r]] = r;
      else distances.push_back(dr2_between(ranks[r], ranks[seed_rank[member[r]]]));
    end
    do begin
      int choice = $urandom_range(9);
      if (choice < 4 && distances.size() != 0) begin
        result = int'(pick(distances)) + $urandom_range(2) - 1;
        if (result > 65535) result = 0;
      end else begin
        int wide = $urandom_range(16383);
        result = pick('{0, 525, 8402, 8403, 8404, 16383, 65535, wide, wide / 4, wide / 32});
      end
    end while (result == previous);
    return result;
  endfunction

  // Model result and the expected decisions of one event
  function automatic void expect_event(input int number, input scene_e scene,
                                       input bpf_cand_t ranks[Ranks], input int unsigned threshold,
                                       input int unsigned cone_dr2, input bpf_tag_t tag);
    longint unsigned words          [128];
    int unsigned     jet_pt         [ 16];
    int              jet_eta        [ 16];
    int              jet_phi        [ 16];
    int unsigned     jet_count      [ 16];
    int              model_overflow;
    int              member         [128];
    int              created;
    int              summed;
    int unsigned     displaced      [ 16];
    int              counted;
    int unsigned     prongs         [ 16];
    int              charge         [ 16];
    int unsigned     charged_pt     [ 16];
    int unsigned     photon_pt      [ 16];
    int              lepton         [ 16];
    bit              seeded         [ 16];
    int              seed_rank      [ 16];
    expected_t       result;
    foreach (ranks[r]) words[r] = 64'(ranks[r]);
    created = bpf_model_jets_from_ranks(words, threshold, jet_pt, jet_eta, jet_phi, jet_count,
                                        model_overflow, member);
    summed = bpf_model_tau_sums_from_ranks(words, threshold, cone_dr2, prongs, charge, charged_pt,
                                           photon_pt, lepton);
    counted = bpf_model_jet_displaced_from_ranks(words, threshold, displaced);
    check(summed == created && counted == created, $sformatf(
          "event %0d: model sums %0d jets, counts displaced constituents of %0d and finds %0d",
          number,
          summed,
          counted,
          created
          ));
    result.number = number;
    result.scene = scene;
    result.signal_dr2 = cone_dr2;
    result.overflow = model_overflow != 0;
    result.tag = tag;
    for (int j = 0; j < MAX_JETS; j++) begin
      result.jets[j]   = '0;
      result.sums[j]   = '0;
      result.charge[j] = 0;
      if (j < created) begin
        result.sums[j].prongs = TAU_PRONG_W'(prongs[j]);
        result.sums[j].charge = TAU_CHARGE_W'(charge[j]);
        result.sums[j].charged_pt = bpf_pt_t'(charged_pt[j]);
        result.sums[j].photon_pt = bpf_pt_t'(photon_pt[j]);
        result.sums[j].lepton = lepton[j] != 0;
        result.charge[j] = charge[j];
        if (prongs[j] == TAU_PRONG_MAX) sums_seen[0]++;
        if (charge[j] > 3 || charge[j] < -4) sums_seen[1]++;
        if ((prongs[j] == 1 || prongs[j] == 3) && (charge[j] == 1 || charge[j] == -1))
          sums_seen[2]++;
        if (lepton[j] != 0) sums_seen[3]++;
        if (charged_pt[j] == 65535 || photon_pt[j] == 65535) sums_seen[4]++;
        if (photon_pt[j] != 0) sums_seen[5]++;
        result.jets[j].valid = 1'b1;
        result.jets[j].pt = bpf_pt_t'(jet_pt[j]);
        result.jets[j].eta = bpf_eta_t'(jet_eta[j]);
        result.jets[j].phi = bpf_phi_t'(jet_phi[j]);
        result.jets[j].count = JET_COUNT_W'(jet_count[j]);
        result.jets[j].displaced = JET_DISP_W'(displaced[j]);
        if (displaced[j] != 0 && displaced[j] < 15) displaced_seen[0]++;
        if (displaced[j] == 15) displaced_seen[1]++;
      end
    end
    expected_q.push_back(result);
    if (result.overflow) overflow_events++;
    for (int r = 0; r < Ranks; r++) begin
      decision_t decision;
      if (!ranks[r].valid) continue;
      decision.number = number;
      decision.rank = r;
      decision.jet = member[r] >= 0 ? member[r] : MAX_JETS;
      decision.seed = member[r] >= 0 && !seeded[member[r]];
      if (decision.seed) seed_rank[member[r]] = r;
      if (member[r] >= 0) seeded[member[r]] = 1'b1;
      decision_q[tag.seq[0]].push_back(decision);

      // Constituents on the signal cone's edge and one unit outside it
      if (member[r] >= 0 && !decision.seed) begin
        int distance = dr2_between(ranks[r], ranks[seed_rank[member[r]]]);
        if (distance == int'(cone_dr2)) sums_seen[6]++;
        if (distance == int'(cone_dr2) + 1) sums_seen[7]++;
      end
    end
  endfunction

  // Stimulus between events is random and must be ignored
  task automatic drive_idle();
    pair_valid <= 1'b0;
    pair_index <= 6'($urandom());
    pair <= {$urandom(), $urandom(), $urandom(), $urandom()};
    pair_tag <= bpf_tag_t'({$urandom(), $urandom()});
    seed_pt <= bpf_pt_t'($urandom());
    signal_dr2 <= TAU_DR2_W'($urandom());
    @(posedge clk);
  endtask

  // Everything in flight is lost, so the expectations go on the falling edge inside the reset
  task automatic core_reset(input int clocks);
    rst_n <= 1'b0;
    pair_valid <= 1'b0;
    @(posedge clk);
    @(negedge clk);
    lost_events += expected_q.size();
    expected_q = {};
    last_pair_q = {};
    decision_q[0] = {};
    decision_q[1] = {};
    repeat (clocks) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic drive_event(input bpf_cand_t ranks[Ranks], input int unsigned threshold,
                             input int unsigned cone_dr2, input bpf_tag_t tag, input int reset_at);
    for (int i = 0; i < FRAME_WORDS; i++) begin
      if (i == reset_at) begin
        core_reset($urandom_range(8, 1));
        return;
      end
      pair_valid <= 1'b1;
      pair_index <= 6'(i);
      pair[0] <= ranks[2*i];
      pair[1] <= ranks[2*i+1];
      pair_tag <= tag;
      seed_pt <= bpf_pt_t'(threshold);
      signal_dr2 <= TAU_DR2_W'(cone_dr2);
      @(posedge clk);
    end
  endtask

  // Output checks
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (pair_valid && pair_index == 6'd63) last_pair_q.push_back(cycle);

      for (int lane = 0; lane < 2; lane++) begin
        if (decide_valid[lane]) begin
          if (decision_q[decide_parity].size() == 0) begin
            check(1'b0, $sformatf(
                  "decision on lane %0d parity %0d with none expected", lane, decide_parity));
          end else begin
            decision_t want;
            want = decision_q[decide_parity].pop_front();
            check(
                want.rank % 2 == lane && int'(decide_jet[lane]) == want.jet &&
                  decide_seed[lane] == want.seed,
                $sformatf(
                "event %0d rank %0d: decision lane %0d jet %0d seed %0d, expected lane %0d jet %0d seed %0d",
                want.number,
                want.rank,
                lane,
                decide_jet[lane],
                decide_seed[lane],
                want.rank % 2,
                want.jet,
                want.seed
                ));
          end
        end
      end

      if (jets_valid) begin
        if (expected_q.size() == 0 || last_pair_q.size() == 0) begin
          check(1'b0, $sformatf("jets_valid_o at cycle %0d with no event pending", cycle));
        end else begin
          expected_t want;
          longint unsigned end_cycle;
          int parity;
          want = expected_q.pop_front();
          end_cycle = last_pair_q.pop_front();
          parity = int'(want.tag.seq[0]);
          if (latency < 0) latency = int'(cycle - end_cycle);
          check(int'(cycle - end_cycle) == latency, $sformatf(
                "event %0d: jets_valid_o %0d clocks after pair 63, first event %0d",
                want.number,
                cycle - end_cycle,
                latency
                ));
          check(jets_tag == want.tag, $sformatf(
                "event %0d: tag %h, expected %h", want.number, jets_tag, want.tag));
          check(overflow == want.overflow, $sformatf(
                "event %0d (%s): overflow %0d, expected %0d",
                want.number,
                want.scene.name(),
                overflow,
                want.overflow
                ));
          for (int j = 0; j < MAX_JETS; j++) begin
            check(sums[j] == want.sums[j], $sformatf(
                  "event %0d (%s, signal dr2 %0d) jet %0d: prongs %0d charge %0d charged pt %0d photon pt %0d lepton %0d, expected prongs %0d charge %0d (%0d) charged pt %0d photon pt %0d lepton %0d",
                  want.number,
                  want.scene.name(),
                  want.signal_dr2,
                  j,
                  sums[j].prongs,
                  charge_value(
                      sums[j].charge
                  ),
                  sums[j].charged_pt,
                  sums[j].photon_pt,
                  sums[j].lepton,
                  want.sums[j].prongs,
                  charge_value(
                      want.sums[j].charge
                  ),
                  want.charge[j],
                  want.sums[j].charged_pt,
                  want.sums[j].photon_pt,
                  want.sums[j].lepton
                  ));
            check(jets[j] == want.jets[j], $sformatf(
                  "event %0d (%s) jet %0d: valid %0d pt %0d eta %0d phi %0d count %0d displaced %0d, expected valid %0d pt %0d eta %0d phi %0d count %0d displaced %0d",
                  want.number,
                  want.scene.name(),
                  j,
                  jets[j].valid,
                  jets[j].pt,
                  $signed(
                      jets[j].eta
                  ),
                  $signed(
                      jets[j].phi
                  ),
                  jets[j].count,
                  jets[j].displaced,
                  want.jets[j].valid,
                  want.jets[j].pt,
                  $signed(
                      want.jets[j].eta
                  ),
                  $signed(
                      want.jets[j].phi
                  ),
                  want.jets[j].count,
                  want.jets[j].displaced
                  ));
          end
          check(decision_q[parity].size() == 0 || decision_q[parity][0].number != want.number,
                $sformatf(
                "event %0d: %0d candidates without a decision at jets_valid_o",
                want.number,
                decision_q[parity].size()
                ));
          while (decision_q[parity].size() != 0 && decision_q[parity][0].number == want.number) begin
            void'(decision_q[parity].pop_front());
          end
          events_done++;
        end
      end
    end
  end

  initial begin
    int          events;
    int          gap;
    int          forced_scene;
    int          resets;
    int          reset_period;
    bit          after_reset;
    int          event_seq;
    int unsigned threshold;
    int unsigned cone_dr2;
    bpf_cand_t   ranks        [Ranks];
    bpf_tag_t    tag;
    scene_e      scene;
    if (!$value$plusargs("events=%d", events)) events = 600;
    if (!$value$plusargs("gap=%d", gap)) gap = -1;
    if (!$value$plusargs("scene=%d", forced_scene)) forced_scene = -1;
    if (!$value$plusargs("resets=%d", resets)) resets = 0;
    reset_period = resets > 0 ? events / resets : 0;
    after_reset = 1'b0;
    event_seq = 0;
    latency = -1;
    rst_n = 1'b0;
    pair_valid = 1'b0;
    pair_index = '0;
    pair = '0;
    pair_tag = '0;
    seed_pt = '0;
    signal_dr2 = '0;
    cone_dr2 = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) drive_idle();

    // Directed events first, one of each scene, then a random mix
    for (int number = 0; number < events; number++) begin
      int idle;
      if (number < int'(SCENE_COUNT)) scene = scene_e'(number);
      else if (forced_scene >= 0) scene = scene_e'(forced_scene);
      else scene = scene_e'($urandom_range(int'(SCENE_COUNT) - 1));
      scene_seen[scene]++;
      make_event(scene, ranks, threshold, cone_dr2);
      if (scene != SCENE_TAU) cone_dr2 = signal_cone(ranks, threshold, cone_dr2);
      tag = bpf_tag_t'({$urandom(), $urandom()});
      tag.seq = 3'(event_seq);
      event_seq++;
      expect_event(number, scene, ranks, threshold, cone_dr2, tag);
      if (number != 0) begin
        idle = gap >= 0 ? gap : pick('{2, 2, 2, 65, $urandom_range(70, 3)});
        if (after_reset) idle = pick('{0, 1, $urandom_range(60, 20), $urandom_range(80)});
        repeat (idle) drive_idle();
      end

      // A core reset in mid-event, and the next event soon after it
      after_reset = reset_period > 0 && number % reset_period == reset_period / 2;
      drive_event(ranks, threshold, cone_dr2, tag, after_reset ? $urandom_range(63) : -1);
      if (after_reset) event_seq = 0;
    end
    repeat (300) drive_idle();

    check(expected_q.size() == 0, $sformatf("%0d events without jets_valid_o", expected_q.size()));
    check(decision_q[0].size() == 0 && decision_q[1].size() == 0, $sformatf(
          "%0d decisions missing", decision_q[0].size() + decision_q[1].size()));
    check(events_done + lost_events == events, $sformatf(
          "%0d of %0d events out, %0d lost to resets", events_done, events, lost_events));
    if (scene_seen[SCENE_DISPLACED] != 0) begin
      check(displaced_seen[1] != 0, "no jet with its displaced count saturated at 15");
    end
    if (events_done >= 100) begin
      check(displaced_seen[0] != 0, "no jet with a displaced count from 1 to 14");
    end
    if (scene_seen[SCENE_TAU] >= 20) begin
      foreach (sums_seen[i]) check(sums_seen[i] != 0, $sformatf("no jet with sums case %0d", i));
    end
    $display("jet_finder: %0d jets with a displaced count from 1 to 14, %0d saturated at 15",
             displaced_seen[0], displaced_seen[1]);
    $display(
        "jet_finder: %0d events, %0d lost to resets, %0d with overflow, latency %0d, jets with 4 prongs %0d, charge past 3 bits %0d, one or three prongs of charge 1 %0d, lepton %0d, saturated pT %0d, photons %0d, on the signal cone's edge %0d and outside %0d",
        events_done, lost_events, overflow_events, latency, sums_seen[0], sums_seen[1],
        sums_seen[2], sums_seen[3], sums_seen[4], sums_seen[5], sums_seen[6], sums_seen[7]);
    if (failures != 0 || checks == 0) begin
      $display("FAIL jet_finder: %0d of %0d checks failed", failures, checks);
    end else begin
      $display("PASS jet_finder: %0d checks", checks);
    end
    $finish;
  end

endmodule
