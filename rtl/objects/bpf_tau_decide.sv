// Tau decision for the jets of one event. Each jet's tau pT is the saturated sum of its signal-cone
// charged and photon pT, and its prongs, charge and lepton flag decide whether it is a tau. The
// isolation product gets a clock to itself, and the last clock compares it and clears every jet
// that is not a tau.

`include "bpf_assert.svh"

module bpf_tau_decide
  import bpf_pkg::*;
#(
    parameter int unsigned JETS = bpf_pkg::MAX_JETS
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            in_valid_i,
    input  bpf_pkg::bpf_jet_t      [              JETS-1:0] jets_i,
    input  bpf_pkg::bpf_tau_sums_t [              JETS-1:0] sums_i,
    input  bpf_pkg::bpf_tag_t                               in_tag_i,
    input  bpf_pkg::bpf_pt_t                                pt_min_i,
    input  bpf_pkg::bpf_pt_t                                pi0_pt_i,
    input  logic                   [bpf_pkg::TAU_ISO_W-1:0] iso_i,
    output logic                                            out_valid_o,
    output bpf_pkg::bpf_tau_t      [              JETS-1:0] taus_o,
    output bpf_pkg::bpf_tag_t                               out_tag_o
);

  localparam int unsigned ProductW = PT_W + TAU_ISO_W;

  localparam logic signed [TAU_CHARGE_W-1:0] ChargePlus = TAU_CHARGE_W'(1);
  localparam logic signed [TAU_CHARGE_W-1:0] ChargeMinus = -TAU_CHARGE_W'(1);

  typedef struct packed {
    logic     candidate;
    logic     three_prongs;
    logic     pi0;
    logic     positive;
    bpf_pt_t  jet_pt;
    bpf_pt_t  pt;
    bpf_eta_t eta;
    bpf_phi_t phi;
  } first_t;

  typedef struct packed {
    logic          tau;
    bpf_tau_mode_e mode;
    logic          positive;
    bpf_pt_t       pt;
    bpf_pt_t       isolation;
    bpf_eta_t      eta;
    bpf_phi_t      phi;
  } second_t;

  // Valid and tag
  logic     [3:0] valid_q;
  bpf_tag_t [3:0] tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q <= {tag_q[2:0], in_tag_i};
  end

  // Tau pT and the cone sums
  first_t  [     JETS-1:0] first_d;
  first_t  [     JETS-1:0] first_q;
  bpf_pt_t                 pt_min_q;
  logic    [TAU_ISO_W-1:0] iso_q;

  always_comb begin
    for (int unsigned j = 0; j < JETS; j++) begin
      logic [PT_W:0] sum;

      sum = (PT_W + 1)'(sums_i[j].charged_pt) + (PT_W + 1)'(sums_i[j].photon_pt);
      first_d[j].pt = sum[PT_W] ? '1 : sum[PT_W-1:0];
      first_d[j].candidate    = jets_i[j].valid && !sums_i[j].lepton
          && (sums_i[j].prongs == TAU_PRONG_W'(1) || sums_i[j].prongs == TAU_PRONG_W'(3))
          && (sums_i[j].charge == ChargePlus || sums_i[j].charge == ChargeMinus);
      first_d[j].three_prongs = sums_i[j].prongs == TAU_PRONG_W'(3);
      first_d[j].pi0 = sums_i[j].photon_pt >= pi0_pt_i;
      first_d[j].positive = sums_i[j].charge == ChargePlus;
      first_d[j].jet_pt = jets_i[j].pt;
      first_d[j].eta = jets_i[j].eta;
      first_d[j].phi = jets_i[j].phi;
    end
  end

  always_ff @(posedge clk_i) begin
    first_q  <= first_d;
    pt_min_q <= pt_min_i;
    iso_q    <= iso_i;
  end

  // Isolation, threshold and decay mode
  second_t [     JETS-1:0] second_d;
  second_t [     JETS-1:0] second_q;
  logic    [TAU_ISO_W-1:0] iso_2_q;

  always_comb begin
    for (int unsigned j = 0; j < JETS; j++) begin
      second_d[j].tau = first_q[j].candidate && first_q[j].pt >= pt_min_q;
      second_d[j].mode      = first_q[j].three_prongs ? TAU_THREE_PRONGS
                            : first_q[j].pi0 ? TAU_ONE_PRONG_PI0 : TAU_ONE_PRONG;
      second_d[j].positive = first_q[j].positive;
      second_d[j].pt = first_q[j].pt;
      second_d[j].isolation = first_q[j].jet_pt - first_q[j].pt;
      second_d[j].eta = first_q[j].eta;
      second_d[j].phi = first_q[j].phi;
    end
  end

  always_ff @(posedge clk_i) begin
    second_q <= second_d;
    iso_2_q  <= iso_q;
  end

  // Isolation product
  second_t [JETS-1:0]               third_q;
  logic    [JETS-1:0][ProductW-1:0] product_q;

  always_ff @(posedge clk_i) begin
    third_q <= second_q;
    for (int unsigned j = 0; j < JETS; j++) begin
      product_q[j] <= ProductW'(iso_2_q) * ProductW'(second_q[j].pt);
    end
  end

  // Isolation bit and clear of the jets that are not taus
  bpf_tau_t [JETS-1:0] taus_d;
  bpf_tau_t [JETS-1:0] taus_q;

  always_comb begin
    for (int unsigned j = 0; j < JETS; j++) begin
      taus_d[j] = '0;
      if (third_q[j].tau) begin
        taus_d[j].valid     = 1'b1;
        taus_d[j].pt        = third_q[j].pt;
        taus_d[j].eta       = third_q[j].eta;
        taus_d[j].phi       = third_q[j].phi;
        taus_d[j].mode      = third_q[j].mode;
        taus_d[j].charge    = third_q[j].positive;
        taus_d[j].iso       = ProductW'({third_q[j].isolation, 8'd0}) <= product_q[j];
        taus_d[j].isolation = third_q[j].isolation;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    taus_q <= taus_d;
  end

  assign out_valid_o = valid_q[3];
  assign taus_o      = taus_q;
  assign out_tag_o   = tag_q[3];

`ifndef SYNTHESIS
  // Rules in plain integers on a delayed copy of the inputs
  typedef struct packed {
    logic     valid;
    bpf_pt_t  pt;
    bpf_eta_t eta;
    bpf_phi_t phi;
  } jet_check_t;

  jet_check_t [JETS-1:0] jets_d;

  for (genvar j = 0; j < JETS; j++) begin : g_jet_check
    assign jets_d[j] = '{
            valid: jets_i[j].valid,
            pt: jets_i[j].pt,
            eta: jets_i[j].eta,
            phi: jets_i[j].phi
        };
  end

  jet_check_t    [3:0][     JETS-1:0] check_jets_q;
  bpf_tau_sums_t [3:0][     JETS-1:0] check_sums_q;
  bpf_pt_t       [3:0]                check_pt_min_q;
  bpf_pt_t       [3:0]                check_pi0_pt_q;
  logic          [3:0][TAU_ISO_W-1:0] check_iso_q;

  always_ff @(posedge clk_i) begin
    check_jets_q   <= {check_jets_q[2:0], jets_d};
    check_sums_q   <= {check_sums_q[2:0], sums_i};
    check_pt_min_q <= {check_pt_min_q[2:0], pt_min_i};
    check_pi0_pt_q <= {check_pi0_pt_q[2:0], pi0_pt_i};
    check_iso_q    <= {check_iso_q[2:0], iso_i};
  end

  function automatic bpf_tau_t expected_tau(jet_check_t jet, bpf_tau_sums_t sums, int pt_min,
                                            int pi0_pt, longint iso);
    bpf_tau_t tau;
    int       prongs;
    int       charge;
    int       pt;
    int       isolation;
    tau       = '0;
    prongs    = int'(sums.prongs);
    charge    = int'(sums.charge);
    pt        = int'(sums.charged_pt) + int'(sums.photon_pt);
    pt        = (pt > 65535) ? 65535 : pt;
    isolation = int'(jet.pt) - pt;
    if (jet.valid && (prongs == 1 || prongs == 3) && (charge == 1 || charge == -1) && !sums.lepton
        && pt >= pt_min) begin
      tau.valid = 1'b1;
      tau.pt = bpf_pt_t'(pt);
      tau.eta = jet.eta;
      tau.phi = jet.phi;
      tau.mode      = (prongs == 3) ? TAU_THREE_PRONGS
                    : (int'(sums.photon_pt) >= pi0_pt) ? TAU_ONE_PRONG_PI0 : TAU_ONE_PRONG;
      tau.charge = charge == 1;
      tau.iso = 256 * longint'(isolation) <= iso * longint'(pt);
      tau.isolation = bpf_pt_t'(isolation);
    end
    return tau;
  endfunction
`endif

  for (genvar j = 0; j < JETS; j++) begin : g_check
    // The jet pT sums every constituent with the same saturation, so it never falls below PT
    `BPF_ASSERT(IsolationNotNegative,
                valid_q[0] && first_q[j].candidate |-> first_q[j].jet_pt >= first_q[j].pt, clk_i,
                rst_ni)
    `BPF_ASSERT(NotTauZero, out_valid_o && !taus_o[j].valid |-> taus_o[j] == '0, clk_i, rst_ni)
    `BPF_ASSERT(TauMatchesRules,
                out_valid_o |-> taus_o[j] == expected_tau(
                    check_jets_q[3][j],
                    check_sums_q[3][j],
                    int'(check_pt_min_q[3]),
                    int'(check_pi0_pt_q[3]),
                    longint'(check_iso_q[3])
                ),
                clk_i, rst_ni)
  end

  // The constituent count is not part of a tau
  logic unused_count;
  assign unused_count = ^{jets_i};

  `BPF_ASSERT_KNOWN(InValidKnown, in_valid_i, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(OutValidKnown, out_valid_o, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(TausKnown, out_valid_o ? taus_o : '0, clk_i, rst_ni)

endmodule
