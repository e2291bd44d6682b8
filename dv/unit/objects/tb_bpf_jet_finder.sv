// Jet finder against the C reference model, with directed and random events at the full pair rate

module tb_bpf_jet_finder;
  import bpf_pkg::*;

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

  localparam int unsigned Ranks = 2 * FRAME_WORDS;
  localparam int unsigned JetWidth = $clog2(MAX_JETS + 1);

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
    SCENE_COUNT
  } scene_e;

  typedef struct {
    int pt;
    int eta;
    int phi;
  } point_t;

  typedef struct {
    int       number;
    scene_e   scene;
    bpf_jet_t jets[MAX_JETS];
    bit       overflow;
    bpf_tag_t tag;
  } expected_t;

  typedef struct {
    int number;
    int rank;
    int jet;
    bit seed;
  } decision_t;

  logic                                   clk;
  logic                                   rst_n;
  logic                                   pair_valid;
  logic      [         5:0]               pair_index;
  bpf_cand_t [         1:0]               pair;
  bpf_tag_t                               pair_tag;
  bpf_pt_t                                seed_pt;
  logic                                   jets_valid;
  bpf_jet_t  [MAX_JETS-1:0]               jets;
  logic                                   overflow;
  bpf_tag_t                               jets_tag;
  logic      [         1:0]               decide_valid;
  logic      [         1:0][JetWidth-1:0] decide_jet;
  logic      [         1:0]               decide_seed;
  logic                                   decide_parity;

  bpf_jet_finder u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .pair_valid_i   (pair_valid),
      .pair_index_i   (pair_index),
      .pair_i         (pair),
      .pair_tag_i     (pair_tag),
      .seed_pt_i      (seed_pt),
      .jets_valid_o   (jets_valid),
      .jets_o         (jets),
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
  int unsigned     scene_seen      [SCENE_COUNT];
  longint unsigned cycle;

  expected_t       expected_q      [          $];
  longint unsigned last_pair_q     [          $];
  decision_t       decision_q      [          2] [$];
  int              latency;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      if (failures <= 40) $display("FAIL jet_finder %s", what);
    end
  endtask

  // Stimulus helpers
  function automatic int wrap_phi(input int phi);
    if (phi > 719) return phi - 1440;
    if (phi < -720) return phi + 1440;
    return phi;
  endfunction

  function automatic int clamp_eta(input int eta);
    if (eta > 1023) return 1023;
    if (eta < -1024) return -1024;
    return eta;
  endfunction

  function automatic int pick(input int values[$]);
    return values[$urandom_range(values.size()-1)];
  endfunction

  function automatic point_t point(input int pt, input int eta, input int phi);
    point_t result;
    result.pt  = pt;
    result.eta = clamp_eta(eta);
    result.phi = wrap_phi(phi);
    return result;
  endfunction

  // Other candidate fields are random because the finder must ignore them
  function automatic bpf_cand_t make_cand(input point_t p);
    bpf_cand_t cand;
    cand        = '0;
    cand.valid  = 1'b1;
    cand.pt     = bpf_pt_t'(p.pt);
    cand.eta    = bpf_eta_t'(p.eta);
    cand.phi    = bpf_phi_t'(p.phi);
    cand.pid    = bpf_pid_e'($urandom_range(5, 1));
    cand.z0     = bpf_z0_t'($urandom());
    cand.weight = WEIGHT_W'($urandom());
    cand.charge = 1'($urandom());
    return cand;
  endfunction

  // Sorted by pT, earlier points first on a tie, then spread over the ranks with nulls between
  function automatic void place(input point_t points[$], input int null_percent,
                                output bpf_cand_t ranks[Ranks]);
    int     slots [$];
    int     chosen[$];
    point_t sorted[$];
    sorted = points;
    for (int i = 1; i < sorted.size(); i++) begin
      point_t moving = sorted[i];
      int j = i - 1;
      while (j >= 0 && sorted[j].pt < moving.pt) begin
        sorted[j+1] = sorted[j];
        j--;
      end
      sorted[j+1] = moving;
    end
    while (sorted.size() > Ranks) void'(sorted.pop_back());
    foreach (ranks[r]) ranks[r] = '0;
    if (null_percent == 0) begin
      foreach (sorted[i]) ranks[i] = make_cand(sorted[i]);
      return;
    end
    for (int r = 0; r < Ranks; r++) slots.push_back(r);
    slots.shuffle();
    for (int i = 0; i < sorted.size(); i++) chosen.push_back(slots[i]);
    chosen.sort();
    foreach (sorted[i]) ranks[chosen[i]] = make_cand(sorted[i]);
  endfunction

  point_t previous_points[$];

  // Seeds far apart on a 200 grid in eta and phi, all above the threshold
  function automatic void seed_grid(input int count, input int pt_top, ref point_t points[$]);
    for (int i = 0; i < count; i++) begin
      points.push_back(point(pt_top - i, -700 + 200 * (i % 7), -700 + 200 * (i / 7)));
    end
  endfunction

  function automatic void make_event(input scene_e scene, output bpf_cand_t ranks[Ranks],
                                     output int unsigned threshold);
    point_t points       [$];
    int     null_percent;
    int     count;
    null_percent = pick('{0, 0, 5, 20, 60});
    threshold = pick('{8, 8, 40, 200, 1000, $urandom_range(2000)});
    if ($urandom_range(30) == 0) threshold = 0;
    if ($urandom_range(30) == 0) threshold = 65535;

    case (scene)
      SCENE_RANDOM: begin
        count = $urandom_range(Ranks);
        for (int i = 0; i < count; i++) begin
          points.push_back(
              point($urandom_range(3000), $urandom_range(2047) - 1024, $urandom_range(1439) - 720));
        end
      end

      SCENE_CLUSTER: begin
        int centres = $urandom_range(24, 1);
        int eta0[$];
        int phi0[$];
        for (int c = 0; c < centres; c++) begin
          eta0.push_back($urandom_range(1200) - 600);
          phi0.push_back($urandom_range(1439) - 720);
        end
        for (int i = 0; i < Ranks; i++) begin
          int c = $urandom_range(centres - 1);
          points.push_back(point(
                           threshold + $urandom_range(
                               500
                           ),
                           eta0[c] + $urandom_range(
                               260
                           ) - 130,
                           phi0[c] + $urandom_range(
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
    place(points, null_percent, ranks);
  endfunction

  // Model result and the expected decisions of one event
  function automatic void expect_event(input int number, input scene_e scene,
                                       input bpf_cand_t ranks[Ranks], input int unsigned threshold,
                                       input bpf_tag_t tag);
    longint unsigned words          [128];
    int unsigned     jet_pt         [ 16];
    int              jet_eta        [ 16];
    int              jet_phi        [ 16];
    int unsigned     jet_count      [ 16];
    int              model_overflow;
    int              member         [128];
    int              created;
    bit              seeded         [ 16];
    expected_t       result;
    foreach (ranks[r]) words[r] = 64'(ranks[r]);
    created = bpf_model_jets_from_ranks(words, threshold, jet_pt, jet_eta, jet_phi, jet_count,
                                        model_overflow, member);
    result.number = number;
    result.scene = scene;
    result.overflow = model_overflow != 0;
    result.tag = tag;
    for (int j = 0; j < MAX_JETS; j++) begin
      result.jets[j] = '0;
      if (j < created) begin
        result.jets[j].valid = 1'b1;
        result.jets[j].pt = bpf_pt_t'(jet_pt[j]);
        result.jets[j].eta = bpf_eta_t'(jet_eta[j]);
        result.jets[j].phi = bpf_phi_t'(jet_phi[j]);
        result.jets[j].count = JET_COUNT_W'(jet_count[j]);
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
      if (member[r] >= 0) seeded[member[r]] = 1'b1;
      decision_q[tag.seq[0]].push_back(decision);
    end
  endfunction

  // Stimulus between events is random and must be ignored
  task automatic drive_idle();
    pair_valid <= 1'b0;
    pair_index <= 6'($urandom());
    pair <= {$urandom(), $urandom(), $urandom(), $urandom()};
    pair_tag <= bpf_tag_t'({$urandom(), $urandom()});
    seed_pt <= bpf_pt_t'($urandom());
    @(posedge clk);
  endtask

  task automatic drive_event(input bpf_cand_t ranks[Ranks], input int unsigned threshold,
                             input bpf_tag_t tag);
    for (int i = 0; i < FRAME_WORDS; i++) begin
      pair_valid <= 1'b1;
      pair_index <= 6'(i);
      pair[0] <= ranks[2*i];
      pair[1] <= ranks[2*i+1];
      pair_tag <= tag;
      seed_pt <= bpf_pt_t'(threshold);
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
            check(jets[j] == want.jets[j], $sformatf(
                  "event %0d (%s) jet %0d: valid %0d pt %0d eta %0d phi %0d count %0d, expected valid %0d pt %0d eta %0d phi %0d count %0d",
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
                  want.jets[j].valid,
                  want.jets[j].pt,
                  $signed(
                      want.jets[j].eta
                  ),
                  $signed(
                      want.jets[j].phi
                  ),
                  want.jets[j].count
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
    int unsigned threshold;
    bpf_cand_t   ranks        [Ranks];
    bpf_tag_t    tag;
    scene_e      scene;
    if (!$value$plusargs("events=%d", events)) events = 600;
    if (!$value$plusargs("gap=%d", gap)) gap = -1;
    if (!$value$plusargs("scene=%d", forced_scene)) forced_scene = -1;
    latency = -1;
    rst_n = 1'b0;
    pair_valid = 1'b0;
    pair_index = '0;
    pair = '0;
    pair_tag = '0;
    seed_pt = '0;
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
      make_event(scene, ranks, threshold);
      tag = bpf_tag_t'({$urandom(), $urandom()});
      tag.seq[0] = number[0];
      expect_event(number, scene, ranks, threshold, tag);
      if (number != 0) begin
        idle = gap >= 0 ? gap : pick('{2, 2, 2, 65, $urandom_range(70, 3)});
        repeat (idle) drive_idle();
      end
      drive_event(ranks, threshold, tag);
    end
    repeat (300) drive_idle();

    check(expected_q.size() == 0, $sformatf("%0d events without jets_valid_o", expected_q.size()));
    check(decision_q[0].size() == 0 && decision_q[1].size() == 0, $sformatf(
          "%0d decisions missing", decision_q[0].size() + decision_q[1].size()));
    check(events_done == events, $sformatf("%0d of %0d events out", events_done, events));
    $display("jet_finder: %0d events, %0d with overflow, latency %0d", events_done,
             overflow_events, latency);
    if (failures != 0 || checks == 0) begin
      $display("FAIL jet_finder: %0d of %0d checks failed", failures, checks);
    end else begin
      $display("PASS jet_finder: %0d checks", checks);
    end
    $finish;
  end

endmodule
