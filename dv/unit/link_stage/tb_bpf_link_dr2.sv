// Linker distance of one pair against the distance rule of the linking model

module tb_bpf_link_dr2;
  import bpf_pkg::*;

  `include "link_model.svh"

  localparam int unsigned Dr2W = 11;
  localparam int unsigned Latency = 3;
  localparam int LimitMax = LINK_LIMIT_MAX;
  localparam int ClampedSquare = (LINK_LIMIT_MAX + 1) * (LINK_LIMIT_MAX + 1);

  typedef struct {
    int eta_a;
    int phi_a;
    int eta_b;
    int phi_b;
  } pair_t;

  logic                clk = 1'b0;
  logic                rst_n = 1'b0;
  logic                valid = 1'b0;
  bpf_eta_t            eta_a = '0;
  bpf_phi_t            phi_a = '0;
  bpf_eta_t            eta_b = '0;
  bpf_phi_t            phi_b = '0;
  logic                dr2_valid;
  logic     [Dr2W-1:0] dr2;

  always #1 clk = ~clk;

  bpf_link_dr2 #(
      .DR2_W(Dr2W)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid),
      .eta_a_i(eta_a),
      .phi_a_i(phi_a),
      .eta_b_i(eta_b),
      .phi_b_i(phi_b),
      .valid_o(dr2_valid),
      .dr2_o  (dr2)
  );

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned wrapped_down = 0;
  int unsigned wrapped_up = 0;
  int unsigned clamped_eta = 0;
  int unsigned clamped_phi = 0;
  int unsigned in_reach = 0;
  pair_t       in_flight        [$];
  bit          valid_line       [$];

  function automatic void report(string what);
    errors++;
    if (errors <= 30) $display("error: %s", what);
  endfunction

  function automatic string pair_text(pair_t pair);
    return
        $sformatf("eta %0d - %0d, phi %0d - %0d", pair.eta_a, pair.eta_b, pair.phi_a, pair.phi_b);
  endfunction

  function automatic int magnitude(int value);
    return value < 0 ? -value : value;
  endfunction

  // Each coordinate beyond the largest link limit counts as 31, which keeps every in-reach
  // decision and every order among in-reach pairs of the exact distance.
  function automatic int component(int difference);
    int size;
    size = magnitude(difference);
    return size > LimitMax ? ClampedSquare : size * size;
  endfunction

  function automatic void expect_pair(pair_t pair, int got);
    int deta;
    int dphi;
    int exact;
    int want;

    deta  = pair.eta_a - pair.eta_b;
    dphi  = link_model::wrap_difference(pair.phi_a - pair.phi_b);
    exact = link_model::distance2(pair.eta_a, pair.phi_a, pair.eta_b, pair.phi_b);
    want  = component(deta) + component(dphi);

    checks++;
    if (got != want) begin
      report($sformatf("%s: dr2 %0d, want %0d", pair_text(pair), got, want));
    end
    if ((exact <= LimitMax * LimitMax) != (got <= LimitMax * LimitMax) ||
        (exact <= LimitMax * LimitMax && got != exact)) begin
      report($sformatf("%s: dr2 %0d against exact %0d", pair_text(pair), got, exact));
    end

    if (pair.phi_a - pair.phi_b > PHI_MAX) wrapped_down++;
    if (pair.phi_a - pair.phi_b < PHI_MIN) wrapped_up++;
    if (magnitude(deta) > LimitMax) clamped_eta++;
    if (magnitude(dphi) > LimitMax) clamped_phi++;
    if (exact <= LimitMax * LimitMax) in_reach++;
  endfunction

  // Output check, then the inputs of the next clock
  task automatic drive(bit pair_valid, pair_t pair);
    @(negedge clk);
    valid_line.push_back(pair_valid);
    if (valid_line.size() > Latency) begin
      bit want_valid;
      want_valid = valid_line.pop_front();
      if (dr2_valid !== want_valid) report($sformatf("valid_o %b, want %b", dr2_valid, want_valid));
      if (want_valid) expect_pair(in_flight.pop_front(), int'(dr2));
    end
    valid = pair_valid;
    eta_a = bpf_eta_t'(pair.eta_a);
    phi_a = bpf_phi_t'(pair.phi_a);
    eta_b = bpf_eta_t'(pair.eta_b);
    phi_b = bpf_phi_t'(pair.phi_b);
    if (pair_valid) in_flight.push_back(pair);
  endtask

  task automatic send(int eta_a_value, int phi_a_value, int eta_b_value, int phi_b_value);
    pair_t pair;
    pair = '{eta_a_value, phi_a_value, eta_b_value, phi_b_value};
    drive(1'b1, pair);
  endtask

  task automatic flush();
    pair_t idle;
    idle = '{0, 0, 0, 0};
    repeat (Latency + 1) drive(1'b0, idle);
  endtask

  function automatic int random_value(int low, int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  function automatic int random_phi();
    return random_value(PHI_MIN, PHI_MAX);
  endfunction

  function automatic int clamp_eta(int value);
    return value < -1024 ? -1024 : value > 1023 ? 1023 : value;
  endfunction

  function automatic int random_eta();
    return random_value(-1024, 1023);
  endfunction

  initial begin
    int base;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Every phi difference, from each end of the range
    for (int difference = PHI_MIN - PHI_MAX; difference <= PHI_MAX - PHI_MIN; difference++) begin
      base = difference >= 0 ? PHI_MIN : PHI_MAX;
      send(random_value(-2, 2), base + difference, 0, base);
    end

    // Every phi difference again, from a random start
    for (int difference = PHI_MIN - PHI_MAX; difference <= PHI_MAX - PHI_MIN; difference++) begin
      if (difference >= 0) base = random_value(PHI_MIN, PHI_MAX - difference);
      else base = random_value(PHI_MIN - difference, PHI_MAX);
      send(0, base + difference, 0, base);
    end

    // Every eta difference
    for (int difference = -2047; difference <= 2047; difference++) begin
      base = difference >= 0 ? -1024 : 1023;
      send(base + difference, random_phi(), base, random_phi());
    end

    // Both coordinates around the clamp, near the seam and in the middle
    for (int deta = -33; deta <= 33; deta++) begin
      for (int dphi = -33; dphi <= 33; dphi++) begin
        int eta;
        eta  = random_value(-600, 600);
        base = random_value(0, 2) == 0 ? random_value(PHI_MAX - 40, PHI_MAX) : random_phi();
        send(eta + deta, link_model::wrap_once(base + dphi), eta, base);
      end
    end

    // Random pairs, close and anywhere, with gaps and a reset on the way
    for (int n = 0; n < 60000; n++) begin
      int eta;
      int phi;
      eta = random_eta();
      phi = random_phi();
      if (n == 30000) begin
        flush();
        rst_n = 1'b0;
        valid = 1'b1;
        repeat (2) @(negedge clk);
        if (dr2_valid !== 1'b0) report("valid_o during reset");
        valid = 1'b0;
        rst_n = 1'b1;
        valid_line.delete();
        in_flight.delete();
      end
      if (random_value(0, 9) == 0) begin
        pair_t idle;
        idle = '{random_eta(), random_phi(), random_eta(), random_phi()};
        drive(1'b0, idle);
      end
      if (random_value(0, 1) == 0) begin
        send(eta, phi, random_eta(), random_phi());
      end else begin
        int near_eta;
        int near_phi;
        near_eta = clamp_eta(eta + random_value(-40, 40));
        near_phi = link_model::wrap_once(phi + random_value(-40, 40));
        send(eta, phi, near_eta, near_phi);
      end
    end
    flush();

    $display("%0d checks, %0d errors", checks, errors);
    $display("phi wrapped down %0d, up %0d, clamped eta %0d, phi %0d, in reach %0d", wrapped_down,
             wrapped_up, clamped_eta, clamped_phi, in_reach);
    if (wrapped_down == 0 || wrapped_up == 0 || clamped_eta == 0 || clamped_phi == 0 ||
        in_reach == 0) begin
      report("the stimulus missed a wrap, clamp or in-reach case");
    end
    if (in_flight.size() != 0) report($sformatf("%0d pairs never came out", in_flight.size()));
    if (errors == 0 && checks > 0) $display("PASS link_dr2");
    else $display("FAIL link_dr2");
    $finish;
  end

endmodule
