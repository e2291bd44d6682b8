// Missing transverse energy unit against the C reference model, directed and random events

module tb_bpf_object_met;
  import bpf_pkg::*;
  import bpf_model_dpi_pkg::bpf_model_met;
  import bpf_objects_tb_pkg::point_t;
  import bpf_objects_tb_pkg::pick;
  import bpf_objects_tb_pkg::wrap_phi;
  import bpf_objects_tb_pkg::scatter;

  localparam int unsigned Ranks = 2 * FRAME_WORDS;
  localparam int MaxLatency = 30;
  localparam int unsigned ScalarMax = (1 << SCALAR_SUM_W) - 1;

  typedef enum int {
    SCENE_RANDOM,
    SCENE_EDGE,
    SCENE_AXIS,
    SCENE_EMPTY,
    SCENE_OPPOSITE,
    SCENE_NEAR_ZERO,
    SCENE_SATURATE,
    SCENE_CANCEL,
    SCENE_COUNT
  } scene_e;

  typedef struct {
    int          number;
    scene_e      scene;
    int unsigned met;
    int          met_phi;
    int unsigned sum_pt;
    bpf_tag_t    tag;
  } expected_t;

  logic                     clk;
  logic                     rst_n;
  logic                     pair_valid;
  logic               [5:0] pair_index;
  bpf_cand_t          [1:0] pair;
  bpf_tag_t                 pair_tag;
  logic                     sums_valid;
  bpf_obj_sums_word_t       sums;
  bpf_tag_t                 sums_tag;

  bpf_object_met u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .pair_valid_i(pair_valid),
      .pair_index_i(pair_index),
      .pair_i      (pair),
      .pair_tag_i  (pair_tag),
      .sums_valid_o(sums_valid),
      .sums_o      (sums),
      .sums_tag_o  (sums_tag)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned     checks;
  int unsigned     failures;
  int unsigned     events_done;
  int unsigned     saturated;
  int unsigned     zero_vectors;
  int unsigned     scene_seen   [SCENE_COUNT];
  longint unsigned cycle;
  expected_t       expected_q   [          $];
  longint unsigned last_pair_q  [          $];
  int              latency;
  int              edge_next;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      if (failures <= 40) $display("FAIL met %s", what);
    end
  endfunction

  // Stimulus helpers
  function automatic int random_pt();
    case ($urandom_range(
        3
    ))
      0: return $urandom_range(300);
      1: return $urandom_range(5000);
      2: return $urandom_range(65535);
      default: return pick('{0, 1, 255, 256, 257, 65534, 65535});
    endcase
  endfunction

  // Phi as drawn, also outside -720 to 719
  function automatic point_t point(input int pt, input int phi);
    point_t result;
    result.pt  = pt;
    result.eta = 0;
    result.phi = phi;
    result.pid = 0;
    return result;
  endfunction

  // One unit either side of every quadrant edge, and phi values outside -720 to 719
  int edge_phis[$] = '{
      -720,
      -719,
      719,
      -361,
      -360,
      -359,
      -1,
      0,
      1,
      359,
      360,
      361,
      718,
      720,
      721,
      1023,
      -721,
      -1024
  };

  function automatic void make_event(input scene_e scene, output bpf_cand_t ranks[Ranks]);
    point_t points[$];
    case (scene)
      SCENE_RANDOM: begin
        int count = pick('{$urandom_range(Ranks), $urandom_range(8), Ranks});
        for (int i = 0; i < count; i++) begin
          points.push_back(point(random_pt(), $urandom_range(1439) - 720));
        end
      end

      SCENE_EDGE: begin
        int pt_choices[$] = '{1, 2, 255, 256, 257, 1000, 65535, $urandom_range(65535)};
        int phi = edge_phis[edge_next%edge_phis.size()];
        int pt = pt_choices[(edge_next/edge_phis.size())%pt_choices.size()];
        edge_next++;
        points.push_back(point(pt, phi));
      end

      // Vectors along and between the axes
      SCENE_AXIS: begin
        int count = $urandom_range(6, 1);
        for (int i = 0; i < count; i++) begin
          points.push_back(point(random_pt(), pick('{0, 360, -360, -720})));
        end
      end

      SCENE_EMPTY: ;

      // Equal candidates half a turn apart cancel exactly
      SCENE_OPPOSITE: begin
        int count = pick('{1, 1, 2, 3});
        for (int i = 0; i < count; i++) begin
          int pt = random_pt();
          int phi = $urandom_range(1439) - 720;
          points.push_back(point(pt, phi));
          points.push_back(point(pt, wrap_phi(phi + 720)));
        end
      end

      // Nearly opposite candidates leave sums around the scaling step
      SCENE_NEAR_ZERO: begin
        int count = $urandom_range(3, 1);
        for (int i = 0; i < count; i++) begin
          int pt = $urandom_range(600);
          int phi = $urandom_range(1439) - 720;
          int other_pt = pt + int'($urandom_range(2)) - 1;
          int other_phi = wrap_phi(phi + 720 + int'($urandom_range(2)) - 1);
          points.push_back(point(pt, phi));
          points.push_back(point(other_pt < 0 ? 0 : other_pt, other_phi));
        end
      end

      SCENE_SATURATE: begin
        int phi = pick('{0, 360, -360, -720, 180, $urandom_range(1439) - 720});
        for (int i = 0; i < Ranks; i++) points.push_back(point(65535, phi));
      end

      // Three bundles of 42 cancel to within the table rounding
      SCENE_CANCEL: begin
        for (int i = 0; i < 42; i++) begin
          points.push_back(point(65535, 715));
          points.push_back(point(65535, -245));
          points.push_back(point(65535, 235));
        end
        points.push_back(point(33, 0));
        points.shuffle();
      end

      default: ;
    endcase
    scatter(points, ranks);
  endfunction

  function automatic void expect_event(input int number, input scene_e scene,
                                       input bpf_cand_t ranks[Ranks], input bpf_tag_t tag);
    int unsigned pt      [Ranks];
    int          phi     [Ranks];
    int          count;
    int unsigned met;
    int          met_phi;
    int unsigned scalar;
    expected_t   result;
    count = 0;
    foreach (pt[i]) begin
      pt[i]  = 0;
      phi[i] = 0;
    end
    for (int r = 0; r < Ranks; r++) begin
      if (!ranks[r].valid) continue;
      pt[count]  = int'(ranks[r].pt);
      phi[count] = int'(ranks[r].phi);
      count++;
    end
    bpf_model_met(count, pt, phi, met, met_phi, scalar);
    if (scene inside {SCENE_EMPTY, SCENE_OPPOSITE}) begin
      check(met == 0 && met_phi == 0, $sformatf(
            "event %0d (%s): model gives %0d at %0d for a zero vector",
            number,
            scene.name(),
            met,
            met_phi
            ));
    end
    if (met == 0 && met_phi == 0) zero_vectors++;
    if (met == 65535) saturated++;
    result.number = number;
    result.scene = scene;
    result.met = met;
    result.met_phi = met_phi;
    result.sum_pt = scalar > ScalarMax ? ScalarMax : scalar;
    result.tag = tag;
    expected_q.push_back(result);
  endfunction

  // Stimulus between pairs is random and must be ignored
  task automatic drive_idle();
    pair_valid <= 1'b0;
    pair_index <= 6'($urandom());
    pair       <= {$urandom(), $urandom(), $urandom(), $urandom()};
    pair_tag   <= bpf_tag_t'({$urandom(), $urandom()});
    @(posedge clk);
  endtask

  task automatic drive_event(input bpf_cand_t ranks[Ranks], input bpf_tag_t tag, input bit bubbles);
    for (int i = 0; i < FRAME_WORDS; i++) begin
      if (bubbles && i != 0 && $urandom_range(15) == 0) drive_idle();
      pair_valid <= 1'b1;
      pair_index <= 6'(i);
      pair[0]    <= ranks[2*i];
      pair[1]    <= ranks[2*i+1];
      pair_tag   <= tag;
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

      if (sums_valid) begin
        if (expected_q.size() == 0 || last_pair_q.size() == 0) begin
          check(1'b0, $sformatf("sums_valid_o at cycle %0d with no event pending", cycle));
        end else begin
          expected_t want;
          longint unsigned end_cycle;
          want = expected_q.pop_front();
          end_cycle = last_pair_q.pop_front();
          if (latency < 0) latency = int'(cycle - end_cycle);
          check(int'(cycle - end_cycle) == latency && latency <= MaxLatency, $sformatf(
                "event %0d: sums_valid_o %0d clocks after pair 63, first event %0d, limit %0d",
                want.number,
                cycle - end_cycle,
                latency,
                MaxLatency
                ));
          check(sums_tag == want.tag, $sformatf(
                "event %0d: tag %h, expected %h", want.number, sums_tag, want.tag));
          check(
              int'(sums.met) == int'(want.met) && int'(sums.met_phi) == want.met_phi
                && int'(sums.sum_pt) == int'(want.sum_pt) && sums.reserved == '0,
              $sformatf(
              "event %0d (%s): met %0d phi %0d sum %0d reserved %h, expected met %0d phi %0d sum %0d",
              want.number,
              want.scene.name(),
              sums.met,
              $signed(
                  sums.met_phi
              ),
              sums.sum_pt,
              sums.reserved,
              want.met,
              want.met_phi,
              want.sum_pt
              ));
          events_done++;
        end
      end
    end
  end

  initial begin
    int        events;
    int        gap;
    int        forced_scene;
    bit        bubbles;
    bpf_cand_t ranks        [Ranks];
    bpf_tag_t  tag;
    scene_e    scene;
    if (!$value$plusargs("events=%d", events)) events = 600;
    if (!$value$plusargs("gap=%d", gap)) gap = -1;
    if (!$value$plusargs("scene=%d", forced_scene)) forced_scene = -1;
    bubbles = $test$plusargs("bubbles");
    latency = -1;
    edge_next = 0;
    rst_n = 1'b0;
    pair_valid = 1'b0;
    pair_index = '0;
    pair = '0;
    pair_tag = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) drive_idle();

    // Directed events first, one of each scene, then the forced scene or a random mix
    for (int number = 0; number < events; number++) begin
      if (number < int'(SCENE_COUNT)) scene = scene_e'(number);
      else if (forced_scene >= 0) scene = scene_e'(forced_scene);
      else scene = scene_e'($urandom_range(int'(SCENE_COUNT) - 1));
      scene_seen[scene]++;
      make_event(scene, ranks);
      tag = bpf_tag_t'({$urandom(), $urandom()});
      expect_event(number, scene, ranks, tag);
      if (number != 0) begin
        repeat (gap >= 0 ? gap : pick('{2, 2, 2, 2, $urandom_range(70, 2)})) drive_idle();
      end
      drive_event(ranks, tag, bubbles);
    end
    repeat (100) drive_idle();

    check(expected_q.size() == 0, $sformatf("%0d events without sums_valid_o", expected_q.size()));
    check(events_done == events, $sformatf("%0d of %0d events out", events_done, events));
    $display("met: %0d events compared, %0d saturated, %0d zero vectors, latency %0d", events_done,
             saturated, zero_vectors, latency);
    foreach (scene_seen[s]) $display("met: scene %s %0d events", scene_e'(s), scene_seen[s]);
    if (failures != 0 || checks == 0 || events_done == 0) begin
      $display("FAIL met: %0d of %0d checks failed, %0d events compared", failures, checks,
               events_done);
    end else begin
      $display("PASS met: %0d events compared, %0d checks", events_done, checks);
    end
    $finish;
  end

endmodule
