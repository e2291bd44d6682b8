// Tau decision and tau sorter against the reference model, on jet sums drawn directly, with core
// resets in mid-event

module tb_bpf_tau;
  import bpf_pkg::*;
  import bpf_objects_tb_pkg::pick;

  import "DPI-C" function int bpf_model_taus_from_jets(
    input int jets,
    input int unsigned jet_pt[16],
    input int jet_eta[16],
    input int jet_phi[16],
    input int unsigned prongs[16],
    input int charge[16],
    input int unsigned charged_pt[16],
    input int unsigned photon_pt[16],
    input int lepton[16],
    input int unsigned tau_pt_min,
    input int unsigned tau_pi0_pt,
    input int unsigned tau_iso,
    output longint unsigned tau_words[8],
    output int overflow
  );

  localparam longint PtMax = 65535;
  localparam int unsigned Lanes = MAX_JETS < TAU_LANES ? MAX_JETS : TAU_LANES;
  localparam int unsigned Groups = MAX_JETS / Lanes;
  localparam int unsigned GroupW = Groups > 1 ? $clog2(Groups) : 1;
  localparam int DrainLimit = 1000;
  localparam int unsigned ReservedW = $bits(bpf_tau_word_t) - $bits(bpf_tau_t);

  typedef enum int {
    SCENE_RANDOM,
    SCENE_ISO_EDGE,
    SCENE_PT_EDGE,
    SCENE_PI0_EDGE,
    SCENE_PRONGS,
    SCENE_SATURATE,
    SCENE_EQUAL,
    SCENE_MANY,
    SCENE_ISO_LIMITS,
    SCENE_COUNT
  } scene_e;

  typedef struct packed {
    bpf_pt_t              pt_min;
    bpf_pt_t              pi0_pt;
    logic [TAU_ISO_W-1:0] iso;
  } limits_t;

  typedef struct {
    int       number;
    scene_e   scene;
    limits_t  limits;
    bpf_tag_t tag;
    int       jets;
    bpf_tau_t decided[MAX_JETS];
    bpf_tau_t sorted[MAX_TAUS];
    int       count;
    bit       overflow;
    bit       after_reset;
  } expected_t;

  // Raw signal-cone content of one jet before the finder's limits
  typedef struct {
    int     hadrons;
    int     charge;
    longint charged_pt;
    longint photon_pt;
    bit     lepton;
    longint other_pt;
  } cone_t;

  logic                            clk;
  logic                            rst_n;
  logic                            in_valid;
  bpf_jet_t      [   MAX_JETS-1:0] jets;
  bpf_tau_sums_t [   MAX_JETS-1:0] sums;
  bpf_tag_t                        in_tag;
  limits_t                         in_limits;
  logic                            decided_valid;
  logic          [     GroupW-1:0] decided_group;
  logic                            decided_last;
  bpf_tau_t      [      Lanes-1:0] decided;
  bpf_tag_t                        decided_tag;
  logic                            sorted_valid;
  bpf_tau_t      [   MAX_TAUS-1:0] sorted;
  logic          [TAU_COUNT_W-1:0] tau_count;
  logic                            overflow;
  bpf_tag_t                        sorted_tag;

  bpf_tau_decide #(
      .JETS(MAX_JETS)
  ) u_decide (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .jets_i     (jets),
      .sums_i     (sums),
      .in_tag_i   (in_tag),
      .pt_min_i   (in_limits.pt_min),
      .pi0_pt_i   (in_limits.pi0_pt),
      .iso_i      (in_limits.iso),
      .out_valid_o(decided_valid),
      .out_group_o(decided_group),
      .out_last_o (decided_last),
      .taus_o     (decided),
      .out_tag_o  (decided_tag)
  );

  bpf_tau_sorter #(
      .JETS(MAX_JETS)
  ) u_sorter (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (decided_valid),
      .in_group_i (decided_group),
      .in_last_i  (decided_last),
      .taus_i     (decided),
      .in_tag_i   (decided_tag),
      .out_valid_o(sorted_valid),
      .taus_o     (sorted),
      .tau_count_o(tau_count),
      .overflow_o (overflow),
      .out_tag_o  (sorted_tag)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned checks;
  int unsigned failures;
  int unsigned decided_done;
  int unsigned sorted_done;
  int unsigned scene_seen[SCENE_COUNT];
  int unsigned mode_seen[3];
  int unsigned iso_seen[2];
  int unsigned charge_seen[2];
  int unsigned taus_made;
  int unsigned overflow_events;
  int unsigned tie_events;
  int unsigned new_limits;
  int unsigned edge_seen[4];
  scene_e edge_scene[4] = '{SCENE_ISO_EDGE, SCENE_ISO_EDGE, SCENE_PT_EDGE, SCENE_PI0_EDGE};
  longint unsigned cycle;

  expected_t decide_q[$];
  expected_t sort_q[$];
  longint unsigned decide_in_q[$];
  longint unsigned sort_in_q[$];
  int next_group;
  int group_latency[Groups];
  int sort_latency;

  // Core resets
  bpf_tag_t lost_tags[$];
  int unsigned resets_done;
  int unsigned reset_clocks;
  bit reset_clocked;
  int unsigned lost_decided;
  int unsigned lost_sorted;
  int unsigned after_reset_done;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      if (failures <= 40) $display("FAIL tau %s", what);
    end
  endfunction

  function automatic longint saturate(input longint value);
    return value > PtMax ? PtMax : value;
  endfunction

  function automatic longint random_long(input longint low, input longint high);
    if (high <= low) return low;
    return low + longint'($urandom_range(int'(high - low)));
  endfunction

  // Thresholds
  function automatic limits_t draw_limits(input scene_e scene);
    limits_t result;
    result.pt_min =
        bpf_pt_t'(pick('{80, 80, 0, 1, $urandom_range(300), $urandom_range(65535), 65535}));
    result.pi0_pt =
        bpf_pt_t'(pick('{10, 10, 0, 1, $urandom_range(100), $urandom_range(65535), 65535}));
    result.iso =
        TAU_ISO_W'(pick('{64, 64, 0, 1, 255, 256, $urandom_range(1024), $urandom(), 65535}));
    if (scene == SCENE_ISO_LIMITS) result.iso = TAU_ISO_W'(pick('{0, 65535}));
    if (scene == SCENE_ISO_EDGE || scene == SCENE_PT_EDGE || scene == SCENE_EQUAL) begin
      if ($urandom_range(2) == 0) result.pt_min = bpf_pt_t'($urandom_range(400));
    end
    return result;
  endfunction

  // Cones
  function automatic void add_hadrons(ref cone_t cone, input int count, input longint pt_top);
    for (int i = 0; i < count; i++) begin
      cone.charge += $urandom_range(1) != 0 ? 1 : -1;
      cone.charged_pt += random_long(0, pt_top);
    end
    cone.hadrons += count;
  endfunction

  // One or three prongs of charge +1 or -1, no lepton, tau pT split between hadrons and photons
  function automatic cone_t tau_like(input longint tau_pt);
    cone_t cone;
    cone.hadrons = pick('{1, 3});
    cone.charge = $urandom_range(1) != 0 ? 1 : -1;
    cone.photon_pt = pick('{0, 1, 2}) == 0 ? 0 : random_long(0, tau_pt);
    cone.charged_pt = tau_pt - cone.photon_pt;
    cone.lepton = 1'b0;
    cone.other_pt = 0;
    return cone;
  endfunction

  function automatic longint tau_pt_from(input limits_t limits, input longint top);
    longint low = longint'(limits.pt_min);
    if (top < low) return low;
    if ($urandom_range(1) != 0) return random_long(low, top);
    return random_long(low, low + 400 < top ? low + 400 : top);
  endfunction

  // Largest isolation that still sets the bit, and the tau pT that leaves room for one more
  function automatic longint iso_bound(input limits_t limits, input longint tau_pt);
    return (longint'(limits.iso) * tau_pt) / 256;
  endfunction

  function automatic longint iso_room(input limits_t limits);
    return (PtMax * 256) / (256 + longint'(limits.iso) + 1);
  endfunction

  function automatic cone_t draw_cone(input scene_e scene, input limits_t limits,
                                      input longint equal_pt);
    cone_t  cone;
    longint tau_pt;
    cone = '{default: 0};

    case (scene)
      SCENE_ISO_EDGE, SCENE_ISO_LIMITS: begin
        longint bound;
        longint top = iso_room(limits);
        tau_pt = tau_pt_from(limits, top);
        if ($urandom_range(1) != 0 && tau_pt >= 256 && tau_pt <= top) tau_pt -= tau_pt % 256;
        cone = tau_like(tau_pt);
        bound = iso_bound(limits, tau_pt);
        cone.other_pt = bound + longint'($urandom_range(1));
        if ($urandom_range(3) == 0) cone.other_pt = random_long(0, bound);
        if (scene == SCENE_ISO_LIMITS && $urandom_range(3) == 0)
          cone.other_pt = longint'(pick('{0, 1}));
      end

      SCENE_PT_EDGE: begin
        tau_pt = limits.pt_min > 0 ? longint'(limits.pt_min) - longint'($urandom_range(1)) : 0;
        cone = tau_like(tau_pt);
        cone.other_pt = pick('{0, 1}) == 0 ? random_long(0, 400) : random_long(0, PtMax - tau_pt);
      end

      SCENE_PI0_EDGE: begin
        cone.hadrons = 1;
        cone.charge = $urandom_range(1) != 0 ? 1 : -1;
        cone.photon_pt = longint'(limits.pi0_pt) - longint'($urandom_range(1));
        if (cone.photon_pt < 0) cone.photon_pt = 0;
        cone.charged_pt = random_long(0, 600);
        if ($urandom_range(1) != 0 && longint'(limits.pt_min) > cone.photon_pt) begin
          cone.charged_pt = random_long(longint'(limits.pt_min) - cone.photon_pt, PtMax);
        end
        cone.other_pt = random_long(0, 300);
        if ($urandom_range(5) == 0) add_hadrons(cone, 2, 200);
      end

      SCENE_PRONGS: begin
        add_hadrons(cone, pick('{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 13}), 300);
        cone.photon_pt = pick('{0, 1}) == 0 ? 0 : random_long(0, 300);
        cone.lepton = $urandom_range(3) == 0;
        cone.other_pt = random_long(0, 200);
      end

      SCENE_SATURATE: begin
        int shape = $urandom_range(4);
        cone = tau_like(0);
        case (shape)
          0: begin
            cone.charged_pt = PtMax;
            cone.photon_pt  = PtMax;
          end
          1: begin
            cone.charged_pt = random_long(PtMax, 3 * PtMax);
            cone.photon_pt  = random_long(0, 2000);
          end
          2: begin
            cone.charged_pt = random_long(20000, 50000);
            cone.photon_pt  = random_long(PtMax - cone.charged_pt, PtMax);
          end
          3: begin
            cone.charged_pt = random_long(0, PtMax);
            cone.photon_pt  = random_long(PtMax, 2 * PtMax);
          end
          default: begin
            cone.charged_pt = PtMax - $urandom_range(1);
            cone.photon_pt  = 0;
          end
        endcase
        cone.other_pt = pick('{0, 1, 40000});
        if ($urandom_range(3) == 0) add_hadrons(cone, 2, PtMax);
      end

      SCENE_EQUAL: begin
        cone = tau_like(equal_pt + ($urandom_range(3) == 0 ? 1 : 0));
        cone.other_pt = random_long(0, 500);
        if ($urandom_range(4) == 0) cone.lepton = 1'b1;
      end

      SCENE_MANY: begin
        tau_pt = tau_pt_from(limits, PtMax);
        cone = tau_like(tau_pt);
        cone.other_pt = pick('{0, 1}) == 0 ? 0 : random_long(0, PtMax - tau_pt);
      end

      default: begin
        int kind = $urandom_range(3);
        if (kind == 0) begin
          cone = tau_like(tau_pt_from(limits, PtMax));
        end else begin
          add_hadrons(cone, pick('{0, 1, 1, 2, 3, 3, 4, 5, 9}), pick('{100, 2000, 40000}));
          cone.photon_pt = pick('{0, 1}) == 0 ? 0 : random_long(0, pick('{50, 2000, 40000}));
          cone.lepton = $urandom_range(5) == 0;
        end
        cone.other_pt = pick('{0, 1}) == 0 ? 0 : random_long(0, pick('{50, 2000, PtMax}));
      end
    endcase
    return cone;
  endfunction

  function automatic void make_jet(input cone_t cone, output bpf_jet_t jet,
                                   output bpf_tau_sums_t sum);
    jet = '0;
    jet.valid = 1'b1;
    jet.pt = bpf_pt_t'(saturate(cone.charged_pt + cone.photon_pt + cone.other_pt));
    jet.eta = bpf_eta_t'($urandom_range(2047) - 1024);
    jet.phi = bpf_phi_t'($urandom_range(1439) - 720);
    jet.count = JET_COUNT_W'($urandom_range(128, 1));
    sum = '0;
    sum.prongs = TAU_PRONG_W'(cone.hadrons > 4 ? 4 : cone.hadrons);
    sum.charge = TAU_CHARGE_W'(cone.charge);
    sum.charged_pt = bpf_pt_t'(saturate(cone.charged_pt));
    sum.photon_pt = bpf_pt_t'(saturate(cone.photon_pt));
    sum.lepton = cone.lepton;
  endfunction

  function automatic void make_event(input scene_e scene, input limits_t event_limits,
                                     output bpf_jet_t event_jets[MAX_JETS],
                                     output bpf_tau_sums_t event_sums[MAX_JETS], output int count);
    longint equal_pt;
    count = pick('{0, 1, 2, $urandom_range(MAX_JETS), $urandom_range(MAX_JETS), MAX_JETS});
    if (scene == SCENE_MANY) count = $urandom_range(MAX_JETS, MAX_TAUS + 1);
    if (scene == SCENE_EQUAL && count < 2) count = MAX_JETS;
    equal_pt = tau_pt_from(event_limits, PtMax - 1);
    for (int j = 0; j < MAX_JETS; j++) begin
      event_jets[j] = '0;
      event_sums[j] = '0;
      if (j < count) begin
        cone_t cone = draw_cone(scene, event_limits, equal_pt);
        if (cone.charged_pt < 0) cone.charged_pt = 0;
        if (cone.photon_pt < 0) cone.photon_pt = 0;
        if (cone.other_pt < 0) cone.other_pt = 0;
        make_jet(cone, event_jets[j], event_sums[j]);
      end
    end
  endfunction

  // Signed fields may arrive sign-extended or not, so only their own bits are used
  function automatic int signed_value(input logic [31:0] value, input int width);
    logic [31:0] field = value & ((32'd1 << width) - 1);
    return field[width-1] ? int'(field) - (1 << width) : int'(field);
  endfunction

  // Model taus of the whole event, and of every jet alone for the decision in creation order
  function automatic bpf_tau_t tau_of_word(input longint unsigned word);
    return bpf_tau_t'(word >> ReservedW);
  endfunction

  function automatic int model_taus(input int count, input bpf_jet_t event_jets[MAX_JETS],
                                    input bpf_tau_sums_t event_sums[MAX_JETS], input int first,
                                    input limits_t event_limits, output longint unsigned words[8],
                                    output int model_overflow);
    int unsigned jet_pt    [16];
    int          jet_eta   [16];
    int          jet_phi   [16];
    int unsigned prongs    [16];
    int          charge    [16];
    int unsigned charged_pt[16];
    int unsigned photon_pt [16];
    int          lepton    [16];
    for (int j = 0; j < 16; j++) begin
      int source = first + j;
      jet_pt[j] = 0;
      jet_eta[j] = 0;
      jet_phi[j] = 0;
      prongs[j] = 0;
      charge[j] = 0;
      charged_pt[j] = 0;
      photon_pt[j] = 0;
      lepton[j] = 0;
      if (j < count) begin
        jet_pt[j] = event_jets[source].pt;
        jet_eta[j] = signed_value(event_jets[source].eta, ETA_W);
        jet_phi[j] = signed_value(event_jets[source].phi, PHI_W);
        prongs[j] = event_sums[source].prongs;
        charge[j] = signed_value(event_sums[source].charge, TAU_CHARGE_W);
        charged_pt[j] = event_sums[source].charged_pt;
        photon_pt[j] = event_sums[source].photon_pt;
        lepton[j] = int'(event_sums[source].lepton);
      end
    end
    return bpf_model_taus_from_jets(
        count,
        jet_pt,
        jet_eta,
        jet_phi,
        prongs,
        charge,
        charged_pt,
        photon_pt,
        lepton,
        int'(event_limits.pt_min),
        int'(event_limits.pi0_pt),
        int'(event_limits.iso),
        words,
        model_overflow
    );
  endfunction

  function automatic void expect_event(
      input int number, input scene_e scene, input limits_t event_limits, input bpf_tag_t tag,
      input int count, input bpf_jet_t event_jets[MAX_JETS],
      input bpf_tau_sums_t event_sums[MAX_JETS], input bit after_reset);
    expected_t       result;
    longint unsigned words          [8];
    int              model_overflow;
    int              sent;
    int              taus;
    bit              tie;
    result.number = number;
    result.scene = scene;
    result.limits = event_limits;
    result.tag = tag;
    result.jets = count;
    result.after_reset = after_reset;

    taus = 0;
    for (int j = 0; j < MAX_JETS; j++) begin
      result.decided[j] = '0;
      if (j < count && model_taus(
              1, event_jets, event_sums, j, event_limits, words, model_overflow
          ) != 0) begin
        result.decided[j] = tau_of_word(words[0]);
        taus++;
      end
    end

    // Taus on the isolation, tau pT and neutral pion bounds, and one unit off them
    for (int j = 0; j < count; j++) begin
      bpf_tau_t tau = result.decided[j];
      longint   tau_pt = saturate(longint'(event_sums[j].charged_pt) + event_sums[j].photon_pt);
      longint   isolation = longint'(event_jets[j].pt) - tau_pt;
      longint   room = longint'(event_limits.iso) * tau_pt - 256 * isolation;
      if (tau.valid && room == 0 && tau.isolation != 0) edge_seen[0]++;
      if (tau.valid && room < 0 && room >= -256) edge_seen[1]++;
      if (tau.valid && tau.pt == event_limits.pt_min) edge_seen[2]++;
      if (tau.valid && event_sums[j].prongs == 1 && event_sums[j].photon_pt + 1 ==
          event_limits.pi0_pt)
        edge_seen[3]++;
    end

    sent = model_taus(count, event_jets, event_sums, 0, event_limits, words, model_overflow);
    result.count = sent;
    result.overflow = model_overflow != 0;
    for (int t = 0; t < MAX_TAUS; t++) result.sorted[t] = t < sent ? tau_of_word(words[t]) : '0;

    check(sent == (taus > MAX_TAUS ? MAX_TAUS : taus) && result.overflow == (taus > MAX_TAUS),
          $sformatf(
          "event %0d: model sends %0d taus, overflow %0d, of %0d jets that are taus",
          number,
          sent,
          model_overflow,
          taus
          ));

    tie = 1'b0;
    for (int t = 1; t < sent; t++) if (result.sorted[t].pt == result.sorted[t-1].pt) tie = 1'b1;
    for (int t = 0; t < sent; t++) begin
      mode_seen[result.sorted[t].mode]++;
      iso_seen[result.sorted[t].iso]++;
      charge_seen[result.sorted[t].charge]++;
    end
    if (tie) tie_events++;
    if (result.overflow) overflow_events++;
    taus_made += taus;
    decide_q.push_back(result);
    sort_q.push_back(result);
  endfunction

  // Stimulus. Jets and sums stay on the inputs until the next event, because the decision reads
  // its later groups from them on the clocks after in_valid_i.
  task automatic drive_idle();
    in_valid  <= 1'b0;
    in_tag    <= bpf_tag_t'({$urandom(), $urandom()});
    in_limits <= limits_t'({$urandom(), $urandom()});
    @(posedge clk);
  endtask

  task automatic drive_event(input bpf_jet_t event_jets[MAX_JETS],
                             input bpf_tau_sums_t event_sums[MAX_JETS], input bpf_tag_t tag,
                             input limits_t event_limits);
    in_valid <= 1'b1;
    for (int j = 0; j < MAX_JETS; j++) begin
      jets[j] <= event_jets[j];
      sums[j] <= event_sums[j];
    end
    in_tag <= tag;
    in_limits <= event_limits;
    @(posedge clk);
  endtask

  // Everything in flight is lost, so the expectations go on the falling edge inside the reset
  task automatic core_reset(input int clocks);
    rst_n <= 1'b0;
    in_valid <= 1'b0;
    @(posedge clk);
    @(negedge clk);
    lost_decided += decide_q.size();
    lost_sorted += sort_q.size();
    foreach (sort_q[i]) lost_tags.push_back(sort_q[i].tag);
    decide_q = {};
    sort_q = {};
    decide_in_q = {};
    sort_in_q = {};
    next_group = 0;
    resets_done++;
    repeat (clocks - 1) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  function automatic bit was_lost(input bpf_tag_t tag);
    foreach (lost_tags[i]) if (lost_tags[i] == tag) return 1'b1;
    return 1'b0;
  endfunction

  // Output checks

  function automatic string tau_text(input bpf_tau_t tau);
    return $sformatf(
        "valid %0d pt %0d eta %0d phi %0d mode %0d charge %0d iso %0d isolation %0d",
        tau.valid,
        tau.pt,
        signed_value(
            tau.eta, ETA_W
        ),
        signed_value(
            tau.phi, PHI_W
        ),
        tau.mode,
        tau.charge,
        tau.iso,
        tau.isolation
    );
  endfunction

  function automatic string event_text(input expected_t want);
    return $sformatf(
        "event %0d (%s, %0d jets, pt_min %0d pi0_pt %0d iso %0d)",
        want.number,
        want.scene.name(),
        want.jets,
        want.limits.pt_min,
        want.limits.pi0_pt,
        want.limits.iso
    );
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;

      // The strobes hold random start values until the first clock in reset
      if (reset_clocked) begin
        reset_clocks++;
        check(!decided_valid && !sorted_valid, $sformatf(
              "valid strobes in reset, decision %0d sorter %0d", decided_valid, sorted_valid));
      end
      reset_clocked = 1'b1;
    end else begin
      cycle <= cycle + 1;
      if (in_valid) decide_in_q.push_back(cycle);

      if (decided_valid) begin
        check(!was_lost(decided_tag), $sformatf(
              "decision group %0d at cycle %0d of an event lost to a reset", decided_group, cycle));
        if (decide_q.size() == 0 || decide_in_q.size() == 0) begin
          check(1'b0, $sformatf(
                "decision group %0d at cycle %0d with no event pending", decided_group, cycle));
        end else begin
          expected_t want;
          int latency;
          want = decide_q[0];
          latency = int'(cycle - decide_in_q[0]);
          if (group_latency[next_group] < 0) group_latency[next_group] = latency;
          check(latency == group_latency[next_group], $sformatf(
                "%s: group %0d out after %0d clocks, first event %0d",
                event_text(
                    want
                ),
                next_group,
                latency,
                group_latency[next_group]
                ));
          check(int'(decided_group) == next_group && decided_last == (next_group == Groups - 1),
                $sformatf(
                "%s: group %0d last %0d, expected group %0d",
                event_text(
                    want
                ),
                decided_group,
                decided_last,
                next_group
                ));
          check(decided_tag == want.tag, $sformatf(
                "%s: decision tag %h, expected %h", event_text(want), decided_tag, want.tag));
          for (int lane = 0; lane < Lanes; lane++) begin
            int j;
            j = next_group * Lanes + lane;
            check(decided[lane] == want.decided[j], $sformatf(
                  "%s jet %0d: decided %s, expected %s",
                  event_text(
                      want
                  ),
                  j,
                  tau_text(
                      decided[lane]
                  ),
                  tau_text(
                      want.decided[j]
                  )
                  ));
          end
          next_group++;
          if (next_group == Groups) begin
            void'(decide_q.pop_front());
            void'(decide_in_q.pop_front());
            sort_in_q.push_back(cycle);
            next_group = 0;
            decided_done++;
          end
        end
      end

      if (sorted_valid) begin
        check(!was_lost(sorted_tag), $sformatf(
              "sorted taus at cycle %0d of an event lost to a reset", cycle));
        if (sort_q.size() == 0 || sort_in_q.size() == 0) begin
          check(1'b0, $sformatf("sorted taus at cycle %0d with no event pending", cycle));
        end else begin
          expected_t want;
          longint unsigned in_cycle;
          want = sort_q.pop_front();
          in_cycle = sort_in_q.pop_front();
          if (sort_latency < 0) sort_latency = int'(cycle - in_cycle);
          check(int'(cycle - in_cycle) == sort_latency, $sformatf(
                "%s: sorted taus %0d clocks after the last group, first event %0d",
                event_text(
                    want
                ),
                cycle - in_cycle,
                sort_latency
                ));
          check(sorted_tag == want.tag, $sformatf(
                "%s: sorter tag %h, expected %h", event_text(want), sorted_tag, want.tag));
          check(int'(tau_count) == want.count && overflow == want.overflow, $sformatf(
                "%s: tau count %0d overflow %0d, expected %0d and %0d",
                event_text(
                    want
                ),
                tau_count,
                overflow,
                want.count,
                want.overflow
                ));
          for (int t = 0; t < MAX_TAUS; t++) begin
            check(sorted[t] == want.sorted[t], $sformatf(
                  "%s sort position %0d: %s, expected %s",
                  event_text(
                      want
                  ),
                  t,
                  tau_text(
                      sorted[t]
                  ),
                  tau_text(
                      want.sorted[t]
                  )
                  ));
          end
          if (want.after_reset) after_reset_done++;
          sorted_done++;
        end
      end
    end
  end

  initial begin
    int            events;
    int            gap;
    int            forced_scene;
    int            resets;
    int            reset_period;
    int            flight;
    bit            after_reset;
    int            count;
    scene_e        scene;
    limits_t       event_limits;
    limits_t       previous;
    bpf_jet_t      event_jets   [MAX_JETS];
    bpf_tau_sums_t event_sums   [MAX_JETS];
    bpf_tag_t      tag;
    if (!$value$plusargs("events=%d", events)) events = 1000;
    if (!$value$plusargs("gap=%d", gap)) gap = -1;
    if (!$value$plusargs("scene=%d", forced_scene)) forced_scene = -1;
    if (!$value$plusargs("resets=%d", resets)) resets = 0;
    reset_period = resets > 0 ? events / resets : 0;
    after_reset  = 1'b0;
    foreach (group_latency[g]) group_latency[g] = -1;
    sort_latency = -1;
    next_group = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    jets = '0;
    sums = '0;
    in_tag = '0;
    in_limits = '0;
    previous = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) drive_idle();

    // One event of each scene first, then the forced scene or a random mix. The gap counts the
    // idle clocks beyond the Groups - 1 on which the decision reads the later groups, so gap 0
    // is the tightest spacing the decision takes.
    for (int number = 0; number < events; number++) begin
      if (number < int'(SCENE_COUNT)) scene = scene_e'(number);
      else if (forced_scene >= 0) scene = scene_e'(forced_scene);
      else scene = scene_e'($urandom_range(int'(SCENE_COUNT) - 1));
      scene_seen[scene]++;

      // Back to back, every event gets thresholds of its own
      event_limits = draw_limits(scene);
      if (gap == 0) begin
        while (event_limits == previous) event_limits = draw_limits(scene);
      end
      if (number != 0 && event_limits != previous) new_limits++;
      previous = event_limits;

      make_event(scene, event_limits, event_jets, event_sums, count);
      tag = bpf_tag_t'({$urandom(), $urandom()});
      expect_event(number, scene, event_limits, tag, count, event_jets, event_sums, after_reset);
      if (number != 0 && !after_reset) begin
        repeat (Groups - 1 + (gap >= 0 ? gap : pick('{0, 0, 1, 2, 5, $urandom_range(70, 6)})))
            drive_idle();
      end
      drive_event(event_jets, event_sums, tag, event_limits);

      // A core reset while this event is in flight, and the next event on the first clock after
      after_reset = 1'b0;
      if (reset_period > 0 && number % reset_period == reset_period / 2) begin
        flight = group_latency[Groups-1] + sort_latency;
        if (group_latency[Groups-1] < 0 || sort_latency < 0) begin
          check(1'b0, $sformatf("event %0d: reset due before any event came out", number));
        end else begin
          repeat ($urandom_range(flight - 1)) drive_idle();
          core_reset($urandom_range(8, 1));
          after_reset = 1'b1;
        end
      end
    end

    // Drain, then as long again for strobes that should not come
    for (int waited = 0; waited < DrainLimit && sort_q.size() != 0; waited++) drive_idle();
    repeat (group_latency[Groups-1] + sort_latency + Groups) drive_idle();

    check(decide_q.size() == 0 && sort_q.size() == 0, $sformatf(
          "%0d decisions and %0d sorts missing", decide_q.size(), sort_q.size()));
    check(decided_done + lost_decided == events && sorted_done + lost_sorted == events, $sformatf(
          "%0d and %0d of %0d events out, %0d and %0d lost to resets",
          decided_done,
          sorted_done,
          events,
          lost_decided,
          lost_sorted
          ));
    if (resets > 0) begin
      check(resets_done == resets, $sformatf("%0d of %0d resets made", resets_done, resets));
      check(lost_sorted >= resets_done, $sformatf(
            "%0d resets lost only %0d events", resets_done, lost_sorted));
      check(after_reset_done == resets_done, $sformatf(
            "%0d of %0d events straight after a reset compared", after_reset_done, resets_done));
      check(reset_clocks >= resets_done, $sformatf(
            "valid strobes checked on %0d clocks in reset", reset_clocks));
    end
    if (events >= 100) begin
      check(overflow_events != 0, "no event with the tau overflow flag");
      check(tie_events != 0, "no event with equal tau pT among the taus sent");
      foreach (mode_seen[m]) check(mode_seen[m] != 0, $sformatf("no tau of decay mode %0d", m));
      foreach (iso_seen[i]) check(iso_seen[i] != 0, $sformatf("no tau with isolation bit %0d", i));
      foreach (charge_seen[c]) check(charge_seen[c] != 0, $sformatf("no tau of charge bit %0d", c));
      foreach (edge_seen[e]) begin
        if (scene_seen[edge_scene[e]] >= 50)
          check(edge_seen[e] != 0, $sformatf("no tau on edge case %0d", e));
      end
    end
    $display(
        "tau: %0d events, %0d taus, %0d with overflow, %0d with ties, modes %0d/%0d/%0d, iso bits %0d/%0d, edges %0d/%0d/%0d/%0d, groups out after %0d to %0d clocks, sorted %0d clocks after the last group",
        decided_done, taus_made, overflow_events, tie_events, mode_seen[0], mode_seen[1],
        mode_seen[2], iso_seen[0], iso_seen[1], edge_seen[0], edge_seen[1], edge_seen[2],
        edge_seen[3], group_latency[0], group_latency[Groups-1], sort_latency);
    if (resets > 0) begin
      $display("tau: %0d resets, %0d and %0d events lost in the decision and the sorter",
               resets_done, lost_decided, lost_sorted);
    end
    if (failures != 0 || checks == 0) begin
      $display("FAIL tau: %0d of %0d checks failed", failures, checks);
    end else begin
      $display("PASS tau: %0d checks", checks);
    end
    $finish;
  end

endmodule
