// Jet and signal cone testers against the cone rule in plain integers

module tb_bpf_jet_cone;
  import bpf_pkg::*;
  import bpf_objects_tb_pkg::*;

  localparam int Reach = JET_DCOORD_MAX;
  localparam int ConeDr2 = JET_DR2_MAX;
  localparam int LimitMax = (1 << TAU_DR2_W) - 1;

  typedef struct {
    bit valid;
    int eta_a;
    int phi_a;
    int eta_b;
    int phi_b;
  } pair_t;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic                     valid = 1'b0;
  bpf_eta_t                 eta_a = '0;
  bpf_phi_t                 phi_a = '0;
  bpf_eta_t                 eta_b = '0;
  bpf_phi_t                 phi_b = '0;
  logic     [TAU_DR2_W-1:0] signal_dr2 = '0;
  logic                     jet_hit;
  logic                     jet_signal;
  logic                     signal_hit;
  logic                     signal_in;

  always #5 clk = ~clk;

  bpf_jet_cone u_jet_cone (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .valid_i     (valid),
      .eta_a_i     (eta_a),
      .phi_a_i     (phi_a),
      .eta_b_i     (eta_b),
      .phi_b_i     (phi_b),
      .signal_dr2_i(signal_dr2),
      .hit_o       (jet_hit),
      .signal_o    (jet_signal)
  );

  bpf_jet_cone #(
      .SIGNAL(1'b1)
  ) u_signal_cone (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .valid_i     (valid),
      .eta_a_i     (eta_a),
      .phi_a_i     (phi_a),
      .eta_b_i     (eta_b),
      .phi_b_i     (phi_b),
      .signal_dr2_i(signal_dr2),
      .hit_o       (signal_hit),
      .signal_o    (signal_in)
  );

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned hits = 0;
  int unsigned edge_misses = 0;
  int unsigned seam_hits = 0;
  int unsigned signal_hits = 0;
  int unsigned signal_misses = 0;
  int unsigned masked = 0;
  int unsigned resets = 0;

  // Entry 0 was driven one clock ago and entry 1 two clocks ago. The limit driven one clock ago
  // belongs to entry 1, because the signal tester compares on its second clock.
  pair_t       history           [2];
  int          limit_q = 0;

  function automatic void report(string what);
    errors++;
    if (errors <= 30) $display("error: %s", what);
  endfunction

  function automatic int magnitude(int value);
    return value < 0 ? -value : value;
  endfunction

  function automatic int distance2(pair_t pair);
    int deta;
    int dphi;
    deta = pair.eta_a - pair.eta_b;
    dphi = wrap_phi(pair.phi_a - pair.phi_b);
    return deta * deta + dphi * dphi;
  endfunction

  function automatic bit in_cone(pair_t pair);
    int deta;
    int dphi;
    deta = pair.eta_a - pair.eta_b;
    dphi = wrap_phi(pair.phi_a - pair.phi_b);
    return magnitude(deta) <= Reach && magnitude(dphi) <= Reach && distance2(pair) <= ConeDr2;
  endfunction

  function automatic string pair_text(pair_t pair);
    return
        $sformatf("eta %0d - %0d, phi %0d - %0d", pair.eta_a, pair.eta_b, pair.phi_a, pair.phi_b);
  endfunction

  // Outputs of both testers against the pairs of the last two clocks
  function automatic void check();
    bit want_jet;
    bit want_hit;
    bit want_signal;

    want_jet = history[0].valid && in_cone(history[0]);
    want_hit = history[1].valid && in_cone(history[1]);
    want_signal = want_hit && distance2(history[1]) <= limit_q;
    checks++;

    if (jet_hit !== want_jet) begin
      report($sformatf(
             "jet cone hit %b, want %b, valid %b, %s",
             jet_hit,
             want_jet,
             history[0].valid,
             pair_text(
                 history[0]
             )
             ));
    end
    if (jet_signal !== 1'b0) report($sformatf("jet cone signal %b", jet_signal));
    if (signal_hit !== want_hit) begin
      report($sformatf(
             "signal cone hit %b, want %b, valid %b, %s",
             signal_hit,
             want_hit,
             history[1].valid,
             pair_text(
                 history[1]
             )
             ));
    end
    if (signal_in !== want_signal) begin
      report($sformatf(
             "signal cone signal %b, want %b, valid %b, %s, dr2 %0d, limit %0d",
             signal_in,
             want_signal,
             history[1].valid,
             pair_text(
                 history[1]
             ),
             distance2(
                 history[1]
             ),
             limit_q
             ));
    end

    if (want_jet) hits++;
    if (want_jet && wrap_phi(
            history[0].phi_a - history[0].phi_b
        ) != history[0].phi_a - history[0].phi_b) begin
      seam_hits++;
    end
    if (history[0].valid && !want_jet && distance2(history[0]) <= (Reach + 3) * (Reach + 3)) begin
      edge_misses++;
    end
    if (!history[0].valid && in_cone(history[0])) masked++;
    if (want_signal) signal_hits++;
    if (want_hit && !want_signal) signal_misses++;
  endfunction

  function automatic int random_value(int low, int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  function automatic int random_eta();
    return random_value(EtaMin, EtaMax);
  endfunction

  function automatic int random_phi();
    return random_value(PHI_MIN, PHI_MAX);
  endfunction

  // The limit of the pair driven one clock ago, often on its distance or one below
  function automatic int pick_limit(pair_t pair);
    int dr2;
    dr2 = distance2(pair);
    case ($urandom_range(
        0, 5
    ))
      0: return dr2 > LimitMax ? LimitMax : dr2;
      1: return dr2 > LimitMax ? LimitMax : (dr2 > 0 ? dr2 - 1 : 0);
      2: return LimitMax;
      3: return 0;
      default: return random_value(0, ConeDr2 + 200);
    endcase
  endfunction

  task automatic step(pair_t pair, bit in_reset = 1'b0);
    int limit;

    @(negedge clk);
    check();
    limit      = pick_limit(history[0]);
    rst_n      = !in_reset;
    valid      = pair.valid;
    eta_a      = bpf_eta_t'(pair.eta_a);
    phi_a      = bpf_phi_t'(pair.phi_a);
    eta_b      = bpf_eta_t'(pair.eta_b);
    phi_b      = bpf_phi_t'(pair.phi_b);
    signal_dr2 = TAU_DR2_W'(limit);

    // A reset also clears what is in flight
    history[1] = history[0];
    history[0] = pair;
    if (in_reset) begin
      history[0].valid = 1'b0;
      history[1].valid = 1'b0;
    end
    limit_q = limit;
  endtask

  // A pair at the given differences from a random seed, near the seam now and then
  function automatic pair_t offset_pair(bit pair_valid, int deta, int dphi);
    pair_t pair;
    int    base;
    base       = $urandom_range(0, 3) == 0 ? random_value(PHI_MAX - Reach, PHI_MAX) : random_phi();
    pair.valid = pair_valid;
    pair.eta_b = random_value(EtaMin + Reach + 4, EtaMax - Reach - 4);
    pair.phi_b = $urandom_range(0, 1) == 0 ? base : wrap_phi(-base - 1);
    pair.eta_a = pair.eta_b + deta;
    pair.phi_a = wrap_phi(pair.phi_b + dphi);
    return pair;
  endfunction

  function automatic pair_t near_pair(bit pair_valid);
    return offset_pair(pair_valid, random_value(-Reach - 4, Reach + 4),
                       random_value(-Reach - 4, Reach + 4));
  endfunction

  function automatic pair_t any_pair(bit pair_valid);
    pair_t pair;
    pair = '{pair_valid, random_eta(), random_phi(), random_eta(), random_phi()};
    return pair;
  endfunction

  initial begin
    history[0] = '{1'b0, 0, 0, 0, 0};
    history[1] = history[0];
    repeat (3) step(any_pair(1'b1), 1'b1);

    // Every difference around the cone edge, with an idle clock inside the cone now and then
    for (int deta = -Reach - 2; deta <= Reach + 2; deta++) begin
      for (int dphi = -Reach - 2; dphi <= Reach + 2; dphi++) begin
        step(offset_pair(1'b1, deta, dphi));
        if ($urandom_range(0, 7) == 0) step(offset_pair(1'b0, deta / 2, dphi / 2));
      end
    end

    // Every phi difference from each end of the range, and every eta difference
    for (int difference = PHI_MIN - PHI_MAX; difference <= PHI_MAX - PHI_MIN; difference++) begin
      int    base;
      pair_t pair;
      base = difference >= 0 ? PHI_MIN : PHI_MAX;
      pair = '{1'b1, random_value(-2, 2), base + difference, 0, base};
      step(pair);
    end
    for (int difference = EtaMin - EtaMax; difference <= EtaMax - EtaMin; difference++) begin
      int    base;
      int    phi;
      pair_t pair;
      base = difference >= 0 ? EtaMin : EtaMax;
      phi  = random_phi();
      pair = '{1'b1, base + difference, wrap_phi(phi + random_value(-3, 3)), base, phi};
      step(pair);
    end

    // Random pairs, near and anywhere, with idle clocks and core resets
    for (int n = 0; n < 40000; n++) begin
      if (n % 2000 == 1000) begin
        repeat (random_value(1, 4)) step(near_pair(1'b1), 1'b1);
        resets++;
      end
      case ($urandom_range(
          0, 9
      ))
        0, 1: step(near_pair(1'b0));
        2: step(any_pair(1'b0));
        3, 4: step(any_pair(1'b1));
        default: step(near_pair(1'b1));
      endcase
    end
    repeat (3) step(any_pair(1'b0));

    $display("%0d checks, %0d errors", checks, errors);
    $display("hits %0d (%0d across the seam), misses at the edge %0d, signal hits %0d, misses %0d",
             hits, seam_hits, edge_misses, signal_hits, signal_misses);
    $display("idle clocks inside the cone %0d, resets %0d", masked, resets);
    if (hits == 0 || seam_hits == 0 || edge_misses == 0 || signal_hits == 0 ||
        signal_misses == 0 || masked == 0 || resets == 0) begin
      report("the stimulus missed a hit, seam, edge, signal, idle or reset case");
    end
    if (errors == 0 && checks > 0) $display("PASS jet_cone");
    else $display("FAIL jet_cone");
    $finish;
  end

endmodule
