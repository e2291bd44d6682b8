// Jet sorter against a stable sort of the passing jets, with directed and random jet sets and core
// resets in mid-sort

module tb_bpf_jet_sorter;
  import bpf_pkg::*;
  import bpf_objects_tb_pkg::pick;

  localparam int unsigned MaxLatency = 20;
  localparam int unsigned PtMax = 65535;
  localparam int DrainLimit = 1000;

  typedef enum int {
    SCENE_RANDOM,
    SCENE_EQUAL,
    SCENE_GROUPS,
    SCENE_BELOW,
    SCENE_THRESHOLD,
    SCENE_EMPTY,
    SCENE_FULL_MAX,
    SCENE_HOLES,
    SCENE_NEAR,
    SCENE_COUNT
  } scene_e;

  typedef struct {
    int          number;
    scene_e      scene;
    bpf_jet_t    jets[MAX_JETS];
    int unsigned count;
    int unsigned ht;
    bit          overflow;
    bpf_tag_t    tag;
    bit          after_reset;
  } expected_t;

  logic                    clk;
  logic                    rst_n;
  logic                    in_valid;
  bpf_jet_t [MAX_JETS-1:0] jets_in;
  logic                    overflow_in;
  bpf_tag_t                tag_in;
  bpf_pt_t                 pt_min;
  logic                    out_valid;
  bpf_jet_t [MAX_JETS-1:0] jets_out;
  logic     [         4:0] jet_count;
  logic     [    HT_W-1:0] ht;
  logic                    overflow_out;
  bpf_tag_t                tag_out;

  bpf_jet_sorter #(
      .JETS(MAX_JETS)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .jets_i     (jets_in),
      .overflow_i (overflow_in),
      .in_tag_i   (tag_in),
      .pt_min_i   (pt_min),
      .out_valid_o(out_valid),
      .jets_o     (jets_out),
      .jet_count_o(jet_count),
      .ht_o       (ht),
      .overflow_o (overflow_out),
      .out_tag_o  (tag_out)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned     checks;
  int unsigned     failures;
  int unsigned     compared;
  int unsigned     scene_seen       [SCENE_COUNT];
  int unsigned     tie_inputs;
  int unsigned     full_inputs;
  int unsigned     none_sent;
  int unsigned     adjacent;
  longint unsigned cycle;
  longint unsigned last_in_cycle;
  int              latency;

  expected_t       expected_q       [          $];
  longint unsigned in_cycle_q       [          $];

  // Core resets
  bpf_tag_t        lost_tags        [          $];
  int unsigned     resets_done;
  int unsigned     reset_clocks;
  int unsigned     lost_inputs;
  int unsigned     after_reset_done;
  bit              reset_clocked;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      if (failures <= 40) $display("FAIL jet_sorter %s", what);
    end
  endtask

  function automatic bpf_jet_t make_jet(input int unsigned pt);
    bpf_jet_t jet;
    jet           = '0;
    jet.valid     = 1'b1;
    jet.pt        = bpf_pt_t'(pt);
    jet.eta       = bpf_eta_t'($urandom());
    jet.phi       = bpf_phi_t'($urandom());
    jet.count     = JET_COUNT_W'($urandom_range(128, 1));
    jet.displaced = JET_DISP_W'($urandom());
    return jet;
  endfunction

  // Invalid entries carry zeros or random payload, which the sorter must drop either way
  function automatic bpf_jet_t make_empty(input bit garbage);
    bpf_jet_t jet;
    jet = garbage ? bpf_jet_t'({$urandom(), $urandom()}) : '0;
    jet.valid = 1'b0;
    return jet;
  endfunction

  function automatic int unsigned random_pt();
    int unsigned choice = $urandom_range(3);
    case (choice)
      0: return $urandom_range(PtMax);
      1: return $urandom_range(400);
      2: return $urandom_range(80, 40);
      default: return pick('{0, 1, 59, 60, 61, PtMax - 1, PtMax});
    endcase
  endfunction

  function automatic void make_input(input scene_e scene, output bpf_jet_t jets[MAX_JETS],
                                     output int unsigned threshold);
    int unsigned count;
    int unsigned levels  [$];
    bit          garbage;
    garbage   = $urandom_range(1) == 1;
    count     = pick('{MAX_JETS, $urandom_range(MAX_JETS), $urandom_range(MAX_JETS)});
    threshold = pick('{0, 60, $urandom_range(400), $urandom_range(PtMax)});
    foreach (jets[j]) jets[j] = make_empty(garbage);

    case (scene)
      SCENE_RANDOM: begin
        for (int unsigned j = 0; j < count; j++) jets[j] = make_jet(random_pt());
      end

      SCENE_EQUAL: begin
        int unsigned pt = pick('{$urandom_range(PtMax), $urandom_range(200), 60});
        if (count == 0) count = MAX_JETS;
        threshold = pick('{0, pt, $urandom_range(pt)});
        for (int unsigned j = 0; j < count; j++) jets[j] = make_jet(pt);
      end

      SCENE_GROUPS: begin
        int unsigned groups = $urandom_range(4, 2);
        for (int unsigned g = 0; g < groups; g++) levels.push_back($urandom_range(300, 1));
        threshold = pick('{0, levels[0], levels[1]});
        for (int unsigned j = 0; j < count; j++) begin
          jets[j] = make_jet(levels[$urandom_range(groups-1)]);
        end
      end

      SCENE_BELOW: begin
        threshold = pick('{1, 60, $urandom_range(PtMax, 1), PtMax});
        for (int unsigned j = 0; j < count; j++) jets[j] = make_jet($urandom_range(threshold - 1));
      end

      SCENE_THRESHOLD: begin
        int unsigned at;
        int unsigned below;
        threshold = pick('{1, 60, $urandom_range(PtMax, 1), PtMax});
        if (count < 2) count = 2;
        for (int unsigned j = 0; j < count; j++) begin
          jets[j] = make_jet(pick('{threshold, threshold - 1, random_pt()}));
        end
        at = $urandom_range(count - 1);
        below = (at + $urandom_range(count - 1, 1)) % count;
        jets[at].pt = bpf_pt_t'(threshold);
        jets[below].pt = bpf_pt_t'(threshold - 1);
      end

      SCENE_EMPTY: ;

      SCENE_FULL_MAX: begin
        threshold = pick('{0, PtMax, $urandom_range(PtMax)});
        for (int unsigned j = 0; j < MAX_JETS; j++) jets[j] = make_jet(PtMax);
      end

      // Valid entries anywhere, which the finder never hands over
      SCENE_HOLES: begin
        for (int unsigned j = 0; j < MAX_JETS; j++) begin
          if ($urandom_range(1) == 1) jets[j] = make_jet(random_pt());
        end
      end

      SCENE_NEAR: begin
        threshold = $urandom_range(PtMax);
        for (int unsigned j = 0; j < count; j++) begin
          int pt = int'(threshold) + int'($urandom_range(16)) - 8;
          if (pt < 0) pt = 0;
          if (pt > int'(PtMax)) pt = int'(PtMax);
          jets[j] = make_jet(pt);
        end
      end

      default: ;
    endcase
  endfunction

  // Reference: the passing jets in creation order, then a stable insertion sort by pT
  function automatic void expect_input(
      input int number, input scene_e scene, input bpf_jet_t jets[MAX_JETS],
      input int unsigned threshold, input bit overflow, input bpf_tag_t tag, input bit after_reset);
    expected_t want;
    int        order[$];
    bit        tied;
    tied             = 1'b0;
    want.number      = number;
    want.scene       = scene;
    want.overflow    = overflow;
    want.tag         = tag;
    want.after_reset = after_reset;
    foreach (jets[j]) if (jets[j].valid && int'(jets[j].pt) >= int'(threshold)) order.push_back(j);

    for (int i = 1; i < order.size(); i++) begin
      int moving = order[i];
      int k = i - 1;
      while (k >= 0 && jets[order[k]].pt < jets[moving].pt) begin
        order[k+1] = order[k];
        k--;
      end
      order[k+1] = moving;
    end

    foreach (want.jets[j]) want.jets[j] = '0;
    want.count = order.size();
    want.ht    = 0;
    foreach (order[i]) begin
      want.jets[i] = jets[order[i]];
      want.ht += int'(jets[order[i]].pt);
      if (i > 0 && jets[order[i]].pt == jets[order[i-1]].pt) tied = 1'b1;
    end
    if (tied) tie_inputs++;
    if (order.size() == MAX_JETS) full_inputs++;
    if (order.size() == 0) none_sent++;
    expected_q.push_back(want);
  endfunction

  // Stimulus
  task automatic drive_idle();
    in_valid    <= 1'b0;
    overflow_in <= 1'($urandom());
    tag_in      <= bpf_tag_t'({$urandom(), $urandom()});
    pt_min      <= bpf_pt_t'($urandom());
    for (int j = 0; j < MAX_JETS; j++) jets_in[j] <= bpf_jet_t'({$urandom(), $urandom()});
    @(posedge clk);
  endtask

  task automatic drive_input(input bpf_jet_t jets[MAX_JETS], input int unsigned threshold,
                             input bit overflow, input bpf_tag_t tag);
    in_valid    <= 1'b1;
    overflow_in <= overflow;
    tag_in      <= tag;
    pt_min      <= bpf_pt_t'(threshold);
    for (int j = 0; j < MAX_JETS; j++) jets_in[j] <= jets[j];
    @(posedge clk);
  endtask

  // Everything in flight is lost, so the expectations go on the falling edge inside the reset
  task automatic core_reset(input int clocks);
    rst_n <= 1'b0;
    in_valid <= 1'b0;
    @(posedge clk);
    @(negedge clk);
    lost_inputs += expected_q.size();
    foreach (expected_q[i]) lost_tags.push_back(expected_q[i].tag);
    expected_q = {};
    in_cycle_q = {};
    resets_done++;
    repeat (clocks - 1) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  function automatic bit was_lost(input bpf_tag_t tag);
    foreach (lost_tags[i]) if (lost_tags[i] == tag) return 1'b1;
    return 1'b0;
  endfunction

  function automatic string show(input bpf_jet_t jet);
    int eta;
    int phi;
    eta = int'(jet.eta);
    phi = int'(jet.phi);
    return $sformatf(
        "valid %0d pt %0d eta %0d phi %0d count %0d displaced %0d",
        jet.valid,
        jet.pt,
        eta,
        phi,
        jet.count,
        jet.displaced
    );
  endfunction

  // Output checks
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;

      // The strobe holds a random start value until the first clock in reset
      if (reset_clocked) begin
        reset_clocks++;
        check(!out_valid, "out_valid_o in reset");
      end
      reset_clocked = 1'b1;
    end else begin
      cycle <= cycle + 1;
      if (in_valid) begin
        if (in_cycle_q.size() != 0 && last_in_cycle + 1 == cycle) adjacent++;
        last_in_cycle = cycle;
        in_cycle_q.push_back(cycle);
      end

      if (out_valid) begin
        check(!was_lost(tag_out), $sformatf(
              "out_valid_o at cycle %0d for an input lost to a reset", cycle));
        if (expected_q.size() == 0 || in_cycle_q.size() == 0) begin
          check(1'b0, $sformatf("out_valid_o at cycle %0d with no input pending", cycle));
        end else begin
          expected_t       want;
          longint unsigned in_cycle;
          want = expected_q.pop_front();
          in_cycle = in_cycle_q.pop_front();
          if (latency < 0) latency = int'(cycle - in_cycle);
          check(int'(cycle - in_cycle) == latency && latency <= int'(MaxLatency), $sformatf(
                "input %0d: out_valid_o %0d clocks after in_valid_i, first input %0d, limit %0d",
                want.number,
                cycle - in_cycle,
                latency,
                MaxLatency
                ));
          check(tag_out == want.tag && overflow_out == want.overflow, $sformatf(
                "input %0d: tag %h overflow %0d, expected %h %0d",
                want.number,
                tag_out,
                overflow_out,
                want.tag,
                want.overflow
                ));
          check(int'(jet_count) == int'(want.count), $sformatf(
                "input %0d (%s): count %0d, expected %0d",
                want.number,
                want.scene.name(),
                jet_count,
                want.count
                ));
          check(int'(ht) == int'(want.ht), $sformatf(
                "input %0d (%s): HT %0d, expected %0d", want.number, want.scene.name(), ht, want.ht
                ));
          for (int j = 0; j < MAX_JETS; j++) begin
            automatic string got = show(jets_out[j]);
            automatic string expected = show(want.jets[j]);
            check(jets_out[j] == want.jets[j], $sformatf(
                  "input %0d (%s) position %0d: %s, expected %s",
                  want.number,
                  want.scene.name(),
                  j,
                  got,
                  expected
                  ));
          end
          if (want.after_reset) after_reset_done++;
          compared++;
        end
      end
    end
  end

  initial begin
    int          inputs;
    int          gap;
    int          forced_scene;
    int          resets;
    int          reset_period;
    bit          after_reset;
    int unsigned threshold;
    bpf_jet_t    jets         [MAX_JETS];
    bpf_tag_t    tag;
    bit          overflow;
    scene_e      scene;
    if (!$value$plusargs("inputs=%d", inputs)) inputs = 2000;
    if (!$value$plusargs("gap=%d", gap)) gap = -1;
    if (!$value$plusargs("scene=%d", forced_scene)) forced_scene = -1;
    if (!$value$plusargs("resets=%d", resets)) resets = 0;
    reset_period = resets > 0 ? inputs / resets : 0;
    after_reset = 1'b0;
    latency = -1;
    rst_n = 1'b0;
    in_valid = 1'b0;
    jets_in = '0;
    overflow_in = 1'b0;
    tag_in = '0;
    pt_min = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) drive_idle();

    // One input of each scene first, unless a scene is forced
    for (int number = 0; number < inputs; number++) begin
      int idle;
      if (forced_scene >= 0) scene = scene_e'(forced_scene);
      else if (number < int'(SCENE_COUNT)) scene = scene_e'(number);
      else scene = scene_e'($urandom_range(int'(SCENE_COUNT) - 1));
      scene_seen[scene]++;
      make_input(scene, jets, threshold);
      tag = bpf_tag_t'({$urandom(), $urandom()});
      overflow = 1'($urandom());
      expect_input(number, scene, jets, threshold, overflow, tag, after_reset);
      idle = gap >= 0 ? gap : pick('{0, 0, 0, 1, 2, $urandom_range(12), 65});
      if (number != 0 && !after_reset) repeat (idle) drive_idle();
      drive_input(jets, threshold, overflow, tag);

      // A core reset while this input is in the network, and the next input on the first clock
      // after it
      after_reset = 1'b0;
      if (reset_period > 0 && number % reset_period == reset_period / 2) begin
        if (latency < 0) begin
          check(1'b0, $sformatf("input %0d: reset due before any input came out", number));
        end else begin
          repeat ($urandom_range(latency - 1)) drive_idle();
          core_reset($urandom_range(8, 1));
          after_reset = 1'b1;
        end
      end
    end

    // Drain, then as long again for strobes that should not come
    for (int waited = 0; waited < DrainLimit && expected_q.size() != 0; waited++) drive_idle();
    repeat (latency + 1) drive_idle();

    check(expected_q.size() == 0, $sformatf("%0d inputs without out_valid_o", expected_q.size()));
    check(compared + lost_inputs == inputs, $sformatf(
          "%0d of %0d inputs compared, %0d lost to resets", compared, inputs, lost_inputs));
    if (resets > 0) begin
      check(resets_done == resets, $sformatf("%0d of %0d resets made", resets_done, resets));
      check(lost_inputs >= resets_done, $sformatf(
            "%0d resets lost only %0d inputs", resets_done, lost_inputs));
      check(after_reset_done == resets_done, $sformatf(
            "%0d of %0d inputs straight after a reset compared", after_reset_done, resets_done));
      check(reset_clocks >= resets_done, $sformatf(
            "out_valid_o checked on %0d clocks in reset", reset_clocks));
      $display("jet_sorter: %0d resets, %0d inputs lost", resets_done, lost_inputs);
    end
    $display("jet_sorter: %0d inputs compared, %0d on the clock after another, latency %0d",
             compared, adjacent, latency);
    $display("jet_sorter: %0d with ties among sent jets, %0d with 16 sent, %0d with none sent",
             tie_inputs, full_inputs, none_sent);
    for (int s = 0; s < int'(SCENE_COUNT); s++) begin
      if (scene_seen[s] != 0) $display("jet_sorter: %s %0d", scene_e'(s), scene_seen[s]);
    end
    if (failures != 0 || compared == 0) begin
      $display("FAIL jet_sorter: %0d of %0d checks failed, %0d inputs compared", failures, checks,
               compared);
    end else begin
      $display("PASS jet_sorter: %0d inputs compared, %0d checks", compared, checks);
    end
    $finish;
  end

endmodule
