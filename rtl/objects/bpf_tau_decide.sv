// Tau decision for the jets of one event, Lanes jets per clock. The finder holds its jets and sums
// until its next event, so we read group g on the g-th clock after in_valid_i. The first stage
// forms the tau pT, the isolation and the cone tests, and the second compares 256 x isolation with
// TAU_ISO x PT in one multiply-accumulate and clears every jet that is not a tau. Each group leaves
// with its index and the event's tag, the last one with out_last_o.

`include "bpf_assert.svh"

module bpf_tau_decide
  import bpf_pkg::*;
#(
    parameter  int unsigned JETS   = bpf_pkg::MAX_JETS,
    localparam int unsigned Lanes  = (JETS < bpf_pkg::TAU_LANES) ? JETS : bpf_pkg::TAU_LANES,
    localparam int unsigned Groups = JETS / Lanes,
    localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1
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
    output logic                   [            GroupW-1:0] out_group_o,
    output logic                                            out_last_o,
    output bpf_pkg::bpf_tau_t      [             Lanes-1:0] taus_o,
    output bpf_pkg::bpf_tag_t                               out_tag_o
);

  // The product is formed from radix-4 digits of PT, each picking 0, 1, 2 or 3 x TAU_ISO
  localparam int unsigned Digits = PT_W / 2;
  localparam int unsigned MultipleW = TAU_ISO_W + 2;
  localparam int unsigned BalanceW = PT_W + TAU_ISO_W + 2;
  localparam int unsigned IsoShift = 8;

  localparam logic signed [TAU_CHARGE_W-1:0] ChargePlus = TAU_CHARGE_W'(1);
  localparam logic signed [TAU_CHARGE_W-1:0] ChargeMinus = -TAU_CHARGE_W'(1);

  if (JETS != (1 << $clog2(JETS)) || JETS < 2 || JETS > MAX_JETS) begin : g_bad_jets
    $error("JETS must be a power of two from 2 to MAX_JETS");
  end

  typedef struct packed {
    logic          candidate;
    bpf_tau_mode_e mode;
    logic          positive;
    bpf_pt_t       pt;
    bpf_pt_t       isolation;
    bpf_eta_t      eta;
    bpf_phi_t      phi;
  } first_t;

  // Group read. The group counter rests at 0, so group 0 is read on the clock of in_valid_i, and
  // it wraps back to 0 after the last group.
  logic [GroupW-1:0] read_group_q;
  logic              reading;
  logic              read_valid;
  logic              read_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_group_q <= '0;
    end else if (read_valid && Groups > 1) begin
      read_group_q <= read_group_q + 1'b1;
    end
  end

  assign reading    = read_group_q != '0;
  assign read_valid = in_valid_i || reading;
  assign read_last  = 32'(read_group_q) == Groups - 1;

  bpf_jet_t      [Lanes-1:0] group_jets;
  bpf_tau_sums_t [Lanes-1:0] group_sums;

  if (Groups == 1) begin : g_one_group
    assign group_jets = jets_i;
    assign group_sums = sums_i;
  end else begin : g_groups
    bpf_jet_t      [Groups-1:0][Lanes-1:0] jet_groups;
    bpf_tau_sums_t [Groups-1:0][Lanes-1:0] sum_groups;

    assign jet_groups = jets_i;
    assign sum_groups = sums_i;
    assign group_jets = jet_groups[read_group_q];
    assign group_sums = sum_groups[read_group_q];
  end

  // Limits of the event, taken with in_valid_i. Group 0 compares with TAU_PI0_PT on that clock.
  bpf_pt_t                  pt_min_q;
  bpf_pt_t                  pi0_pt_q;
  logic     [TAU_ISO_W-1:0] iso_q;
  logic     [MultipleW-1:0] iso_triple_q;
  bpf_tag_t                 tag_q;
  bpf_pt_t                  pi0_limit;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      pt_min_q     <= pt_min_i;
      pi0_pt_q     <= pi0_pt_i;
      iso_q        <= iso_i;
      iso_triple_q <= MultipleW'(iso_i) + {iso_i, 1'b0};
      tag_q        <= in_tag_i;
    end
  end

  assign pi0_limit = in_valid_i ? pi0_pt_i : pi0_pt_q;

  // Valid, group and last beside the two stages. The next event can be read while the last
  // groups are still in the stages, so the tag is copied once more when group 0 leaves stage 1.
  logic     [1:0]             valid_q;
  logic     [1:0][GroupW-1:0] group_q;
  logic     [1:0]             last_q;
  bpf_tag_t                   out_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[0], read_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    group_q <= {group_q[0], read_group_q};
    last_q  <= {last_q[0], read_last};
    if (valid_q[0] && group_q[0] == '0) begin
      out_tag_q <= tag_q;
    end
  end

  // Tau pT, isolation and the cone tests. The isolation PJ - PT is formed from the three pT
  // beside their sum. A saturated PT leaves PJ - 65535, which wraps to PJ + 1.
  first_t [Lanes-1:0] first_d;
  first_t [Lanes-1:0] first_q;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      logic    [PT_W:0] sum;
      bpf_pt_t          difference;
      logic             three_prongs;

      sum = (PT_W + 1)'(group_sums[lane].charged_pt) + (PT_W + 1)'(group_sums[lane].photon_pt);
      difference = group_jets[lane].pt - group_sums[lane].charged_pt - group_sums[lane].photon_pt;
      three_prongs = group_sums[lane].prongs == TAU_PRONG_W'(3);
      first_d[lane].pt = sum[PT_W] ? '1 : sum[PT_W-1:0];
      first_d[lane].isolation = sum[PT_W] ? group_jets[lane].pt + 1'b1 : difference;
      first_d[lane].candidate = group_jets[lane].valid && !group_sums[lane].lepton
          && (group_sums[lane].prongs == TAU_PRONG_W'(1) || three_prongs)
          && (group_sums[lane].charge == ChargePlus || group_sums[lane].charge == ChargeMinus);
      first_d[lane].mode = three_prongs ? TAU_THREE_PRONGS
          : (group_sums[lane].photon_pt >= pi0_limit) ? TAU_ONE_PRONG_PI0 : TAU_ONE_PRONG;
      first_d[lane].positive = group_sums[lane].charge == ChargePlus;
      first_d[lane].eta = group_jets[lane].eta;
      first_d[lane].phi = group_jets[lane].phi;
    end
  end

  always_ff @(posedge clk_i) begin
    first_q <= first_d;
  end

  // Isolation test TAU_ISO x PT - 256 x I >= 0 in one multiply-accumulate, threshold and clear of
  // the jets that are not taus
  bpf_tau_t [Lanes-1:0] taus_d;
  bpf_tau_t [Lanes-1:0] taus_q;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      logic [BalanceW-1:0] balance;

      balance = '0;
      for (int unsigned digit = 0; digit < Digits; digit++) begin
        logic [MultipleW-1:0] multiple;

        case (first_q[lane].pt[2*digit+:2])
          2'd0: multiple = '0;
          2'd1: multiple = MultipleW'(iso_q);
          2'd2: multiple = MultipleW'({iso_q, 1'b0});
          default: multiple = iso_triple_q;
        endcase
        balance = balance + (BalanceW'(multiple) << (2 * digit));
      end
      balance = balance - (BalanceW'(first_q[lane].isolation) << IsoShift);

      taus_d[lane] = '0;
      if (first_q[lane].candidate && first_q[lane].pt >= pt_min_q) begin
        taus_d[lane].valid     = 1'b1;
        taus_d[lane].pt        = first_q[lane].pt;
        taus_d[lane].eta       = first_q[lane].eta;
        taus_d[lane].phi       = first_q[lane].phi;
        taus_d[lane].mode      = first_q[lane].mode;
        taus_d[lane].charge    = first_q[lane].positive;
        taus_d[lane].iso       = !balance[BalanceW-1];
        taus_d[lane].isolation = first_q[lane].isolation;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    taus_q <= taus_d;
  end

  assign out_valid_o = valid_q[1];
  assign out_group_o = group_q[1];
  assign out_last_o  = last_q[1];
  assign taus_o      = taus_q;
  assign out_tag_o   = out_tag_q;

`ifndef SYNTHESIS
  // Rules in plain integers on a delayed copy of each group's inputs
  typedef struct packed {
    logic     valid;
    bpf_pt_t  pt;
    bpf_eta_t eta;
    bpf_phi_t phi;
  } jet_check_t;

  typedef struct packed {
    bpf_pt_t              pt_min;
    bpf_pt_t              pi0_pt;
    logic [TAU_ISO_W-1:0] iso;
  } limits_t;

  jet_check_t [Lanes-1:0] jets_d;
  limits_t                limits_d;
  limits_t                event_limits_q;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_jet_check
    assign jets_d[lane] = '{
            valid: group_jets[lane].valid,
            pt: group_jets[lane].pt,
            eta: group_jets[lane].eta,
            phi: group_jets[lane].phi
        };
  end

  assign limits_d = in_valid_i ? limits_t
'{pt_min: pt_min_i, pi0_pt: pi0_pt_i, iso: iso_i}
      : event_limits_q;

  jet_check_t    [1:0][Lanes-1:0] check_jets_q;
  bpf_tau_sums_t [1:0][Lanes-1:0] check_sums_q;
  limits_t       [1:0]            check_limits_q;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      event_limits_q <= limits_d;
    end
    check_jets_q   <= {check_jets_q[0], jets_d};
    check_sums_q   <= {check_sums_q[0], group_sums};
    check_limits_q <= {check_limits_q[0], limits_d};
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

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_check
    // The jet pT sums every constituent with the same saturation, so it never falls below PT
    `BPF_ASSERT(IsolationNotNegative,
                read_valid && first_d[lane].candidate |-> group_jets[lane].pt >= first_d[lane].pt,
                clk_i, rst_ni)
    `BPF_ASSERT(NotTauZero, out_valid_o && !taus_o[lane].valid |-> taus_o[lane] == '0, clk_i,
                rst_ni)
    `BPF_ASSERT(TauMatchesRules,
                out_valid_o |-> taus_o[lane] == expected_tau(
                    check_jets_q[1][lane],
                    check_sums_q[1][lane],
                    int'(check_limits_q[1].pt_min),
                    int'(check_limits_q[1].pi0_pt),
                    longint'(check_limits_q[1].iso)
                ),
                clk_i, rst_ni)
  end

  // The finder holds the event until its next one, and events are far apart
  `BPF_ASSERT(InputsHeld, reading |-> $stable(jets_i) && $stable(sums_i), clk_i, rst_ni)
  `BPF_ASSERT(NoEventWhileReading, in_valid_i |-> !reading, clk_i, rst_ni)

  // The constituent count is not part of a tau
  logic unused_count;
  assign unused_count = ^{jets_i};

  `BPF_ASSERT_KNOWN(InValidKnown, in_valid_i, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(OutValidKnown, out_valid_o, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(TausKnown, out_valid_o ? {taus_o, out_group_o, out_last_o} : '0, clk_i, rst_ni)

endmodule
