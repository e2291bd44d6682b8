// Seeded-cone jet finder over the global sorter's pair stream. Each candidate is tested as it
// enters against the seed table of its event and against the pair ahead of it, and on the next
// clock priority logic decides both candidates of a pair. The jet sums follow, and the tau
// signal-cone sums two clocks later, once each candidate's distance to its own seed has been
// squared. Two events overlap, so the seed table and its counters come in two sets selected by
// the event's parity.

`include "bpf_assert.svh"

module bpf_jet_finder
  import bpf_pkg::*;
#(
    parameter int unsigned JETS  = bpf_pkg::MAX_JETS,
    parameter int unsigned PAIRS = bpf_pkg::FRAME_WORDS
) (
    input  logic                                                                clk_i,
    input  logic                                                                rst_ni,
    input  logic                                                                pair_valid_i,
    input  logic                   [                   5:0]                     pair_index_i,
    input  bpf_pkg::bpf_cand_t     [                   1:0]                     pair_i,
    input  bpf_pkg::bpf_tag_t                                                   pair_tag_i,
    input  bpf_pkg::bpf_pt_t                                                    seed_pt_i,
    input  logic                   [bpf_pkg::TAU_DR2_W-1:0]                     signal_dr2_i,
    output logic                                                                jets_valid_o,
    output bpf_pkg::bpf_jet_t      [              JETS-1:0]                     jets_o,
    output bpf_pkg::bpf_tau_sums_t [              JETS-1:0]                     sums_o,
    output logic                                                                overflow_o,
    output bpf_pkg::bpf_tag_t                                                   jets_tag_o,
    output logic                   [                   1:0]                     decide_valid_o,
    output logic                   [                   1:0][$clog2(JETS+1)-1:0] decide_jet_o,
    output logic                   [                   1:0]                     decide_seed_o,
    output logic                                                                decide_parity_o
);

  localparam int unsigned ConeDepth = 1;
  localparam int unsigned JetW = $clog2(JETS + 1);
  localparam int unsigned CountW = $clog2(2 * PAIRS + 1);
  localparam int unsigned SumW = PT_W + 2;
  localparam logic [5:0] LastPair = 6'(PAIRS - 1);

  typedef logic [JetW-1:0] jet_index_t;
  typedef logic [$clog2(JETS)-1:0] slot_t;

  // Entry register
  logic                      in_valid_q;
  logic      [          5:0] in_index_q;
  bpf_cand_t [          1:0] in_pair_q;
  bpf_tag_t                  in_tag_q;
  bpf_pt_t                   in_seed_pt_q;
  logic      [TAU_DR2_W-1:0] in_signal_dr2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= pair_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    in_index_q      <= pair_index_i;
    in_pair_q       <= pair_i;
    in_tag_q        <= pair_tag_i;
    in_seed_pt_q    <= seed_pt_i;
    in_signal_dr2_q <= signal_dr2_i;
  end

  // Cone pipeline, stage 0 is the entry register
  logic     [ConeDepth:0]                stage_valid;
  logic     [ConeDepth:0]                stage_parity;
  logic     [ConeDepth:0]                stage_last;
  logic     [ConeDepth:0][          1:0] stage_cand;
  logic     [ConeDepth:0][          1:0] stage_strong;
  bpf_eta_t [ConeDepth:0][          1:0] stage_eta;
  bpf_phi_t [ConeDepth:0][          1:0] stage_phi;
  bpf_pt_t  [ConeDepth:0][          1:0] stage_pt;
  logic     [ConeDepth:0][       PT_W:0] stage_pair_pt;
  logic     [ConeDepth:0][          1:0] stage_hadron;
  logic     [ConeDepth:0][          1:0] stage_charge;
  logic     [ConeDepth:0][          1:0] stage_photon;
  logic     [ConeDepth:0][          1:0] stage_lepton;
  logic     [ConeDepth:0][          1:0] stage_displaced;
  logic     [ConeDepth:0][TAU_DR2_W-1:0] stage_signal_dr2;
  logic                                  clear;

  assign stage_valid[0] = in_valid_q;
  assign stage_parity[0] = in_tag_q.seq[0];
  assign stage_last[0] = in_index_q == LastPair;
  assign stage_pair_pt[0] = (PT_W + 1)'(in_pair_q[0].pt) + (PT_W + 1)'(in_pair_q[1].pt);
  assign stage_signal_dr2[0] = in_signal_dr2_q;
  assign clear = in_valid_q && (in_index_q == '0);

  for (genvar half = 0; half < 2; half++) begin : g_entry
    assign stage_cand[0][half] = in_valid_q && in_pair_q[half].valid;
    assign stage_strong[0][half] = in_pair_q[half].pt >= in_seed_pt_q;
    assign stage_eta[0][half] = in_pair_q[half].eta;
    assign stage_phi[0][half] = in_pair_q[half].phi;
    assign stage_pt[0][half] = in_pair_q[half].pt;
    assign stage_hadron[0][half] = in_pair_q[half].pid == PID_HADRON;
    assign stage_charge[0][half] = in_pair_q[half].charge;
    assign stage_photon[0][half] = in_pair_q[half].pid == PID_PHOTON;
    assign stage_lepton[0][half] = (in_pair_q[half].pid == PID_ELECTRON)
        || (in_pair_q[half].pid == PID_MUON);
    assign stage_displaced[0][half] = in_pair_q[half].displaced;
  end

  for (genvar stage = 1; stage <= ConeDepth; stage++) begin : g_stage
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_valid[stage] <= 1'b0;
        stage_cand[stage]  <= '0;
      end else begin
        stage_valid[stage] <= stage_valid[stage-1];
        stage_cand[stage]  <= stage_cand[stage-1];
      end
    end

    always_ff @(posedge clk_i) begin
      stage_parity[stage]     <= stage_parity[stage-1];
      stage_last[stage]       <= stage_last[stage-1];
      stage_strong[stage]     <= stage_strong[stage-1];
      stage_eta[stage]        <= stage_eta[stage-1];
      stage_phi[stage]        <= stage_phi[stage-1];
      stage_pt[stage]         <= stage_pt[stage-1];
      stage_pair_pt[stage]    <= stage_pair_pt[stage-1];
      stage_hadron[stage]     <= stage_hadron[stage-1];
      stage_charge[stage]     <= stage_charge[stage-1];
      stage_photon[stage]     <= stage_photon[stage-1];
      stage_lepton[stage]     <= stage_lepton[stage-1];
      stage_displaced[stage]  <= stage_displaced[stage-1];
      stage_signal_dr2[stage] <= stage_signal_dr2[stage-1];
    end
  end

  // Seed table and counters, one set per parity
  logic       [1:0][   JETS-1:0]      seed_valid_q;
  bpf_eta_t   [1:0][   JETS-1:0]      seed_eta_q;
  bpf_phi_t   [1:0][   JETS-1:0]      seed_phi_q;
  jet_index_t [1:0]                   jet_count_q;
  logic       [1:0]                   overflow_q;
  bpf_tag_t   [1:0]                   tag_q;

  // Cone flags
  logic       [1:0][   JETS-1:0]      table_hit;
  logic       [1:0][ConeDepth:1][1:0] flight_hit;
  logic                               partner_hit;
  logic       [1:0][   JETS-1:0]      table_no_signal;
  logic       [1:0][ConeDepth:1][1:0] flight_no_signal;
  logic                               partner_no_signal;
  logic                               entry_parity;

  assign entry_parity = stage_parity[0];

  for (genvar half = 0; half < 2; half++) begin : g_cand
    for (genvar slot = 0; slot < JETS; slot++) begin : g_table
      bpf_jet_cone u_cone (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .valid_i     (stage_cand[0][half] && !clear && seed_valid_q[entry_parity][slot]),
          .eta_a_i     (stage_eta[0][half]),
          .phi_a_i     (stage_phi[0][half]),
          .eta_b_i     (seed_eta_q[entry_parity][slot]),
          .phi_b_i     (seed_phi_q[entry_parity][slot]),
          .signal_dr2_i('0),
          .hit_o       (table_hit[half][slot]),
          .signal_o    (table_no_signal[half][slot])
      );
    end

    for (genvar stage = 1; stage <= ConeDepth; stage++) begin : g_flight
      for (genvar other = 0; other < 2; other++) begin : g_other
        bpf_jet_cone u_cone (
            .clk_i(clk_i),
            .rst_ni(rst_ni),
            .valid_i     (stage_cand[0][half] && stage_cand[stage][other]
                          && (stage_parity[stage] == entry_parity)),
            .eta_a_i(stage_eta[0][half]),
            .phi_a_i(stage_phi[0][half]),
            .eta_b_i(stage_eta[stage][other]),
            .phi_b_i(stage_phi[stage][other]),
            .signal_dr2_i('0),
            .hit_o(flight_hit[half][stage][other]),
            .signal_o(flight_no_signal[half][stage][other])
        );
      end
    end
  end

  bpf_jet_cone u_partner_cone (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (stage_cand[0][1] && stage_cand[0][0]),
      .eta_a_i     (stage_eta[0][1]),
      .phi_a_i     (stage_phi[0][1]),
      .eta_b_i     (stage_eta[0][0]),
      .phi_b_i     (stage_phi[0][0]),
      .signal_dr2_i('0),
      .hit_o       (partner_hit),
      .signal_o    (partner_no_signal)
  );

  // The jet cones leave the signal flag to the signal cones further down
  logic unused_signal;
  assign unused_signal = ^{table_no_signal, flight_no_signal, partner_no_signal};

  // Decisions of the last clocks, entry 1 being the previous clock
  logic       [ConeDepth:1][1:0] history_seed_q;
  jet_index_t [ConeDepth:1][1:0] history_jet_q;
  logic       [ConeDepth:1]      history_parity_q;

  // Decision
  localparam int unsigned Decide = ConeDepth;

  logic             decide_parity;
  jet_index_t       jet_count;
  logic       [1:0] joined;
  logic       [1:0] seeded;
  logic       [1:0] overflowed;
  jet_index_t [1:0] jet;

  assign decide_parity = stage_parity[Decide];
  assign jet_count = jet_count_q[decide_parity];

  // A joining candidate takes the oldest jet whose cone holds it, the table's jets first, then the
  // in-flight seeds from the oldest, then for the second candidate the first one's new seed
  always_comb begin
    joined     = '0;
    seeded     = '0;
    overflowed = '0;
    jet        = {2{jet_index_t'(JETS)}};

    for (int half = 0; half < 2; half++) begin
      for (int stage = 1; stage <= ConeDepth; stage++) begin
        for (int other = 1; other >= 0; other--) begin
          if (flight_hit[half][stage][other] && history_seed_q[stage][other]) begin
            joined[half] = 1'b1;
            jet[half]    = history_jet_q[stage][other];
          end
        end
      end
      for (int index = JETS - 1; index >= 0; index--) begin
        if (table_hit[half][index]) begin
          joined[half] = 1'b1;
          jet[half]    = jet_index_t'(index);
        end
      end
    end

    if (!joined[0] && stage_cand[Decide][0] && stage_strong[Decide][0]) begin
      if (jet_count < jet_index_t'(JETS)) begin
        seeded[0] = 1'b1;
        jet[0]    = jet_count;
      end else begin
        overflowed[0] = 1'b1;
      end
    end

    if (!joined[1] && partner_hit && seeded[0]) begin
      joined[1] = 1'b1;
      jet[1]    = jet_count;
    end

    if (!joined[1] && stage_cand[Decide][1] && stage_strong[Decide][1]) begin
      if (jet_count + jet_index_t'(seeded[0]) < jet_index_t'(JETS)) begin
        seeded[1] = 1'b1;
        jet[1]    = jet_count + jet_index_t'(seeded[0]);
      end else begin
        overflowed[1] = 1'b1;
      end
    end

    for (int half = 0; half < 2; half++) begin
      if (!stage_cand[Decide][half]) begin
        jet[half] = jet_index_t'(JETS);
      end
    end
  end

  // Table writes and clears
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_valid_q <= '0;
      jet_count_q  <= '0;
      overflow_q   <= '0;
    end else begin
      if (stage_valid[Decide]) begin
        jet_count_q[decide_parity] <= jet_count + jet_index_t'(seeded[0]) + jet_index_t'(seeded[1]);
        if (|overflowed) begin
          overflow_q[decide_parity] <= 1'b1;
        end
        for (int half = 0; half < 2; half++) begin
          if (seeded[half]) begin
            seed_valid_q[decide_parity][slot_t'(jet[half])] <= 1'b1;
          end
        end
      end
      if (clear) begin
        seed_valid_q[entry_parity] <= '0;
        jet_count_q[entry_parity]  <= '0;
        overflow_q[entry_parity]   <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int half = 0; half < 2; half++) begin
      if (stage_valid[Decide] && seeded[half]) begin
        seed_eta_q[decide_parity][slot_t'(jet[half])] <= stage_eta[Decide][half];
        seed_phi_q[decide_parity][slot_t'(jet[half])] <= stage_phi[Decide][half];
      end
    end
    if (clear) begin
      tag_q[entry_parity] <= in_tag_q;
    end
  end

  // Decision register and history
  logic                       sum_valid_q;
  logic                       sum_parity_q;
  logic                       sum_last_q;
  logic       [          1:0] sum_cand_q;
  jet_index_t [          1:0] sum_jet_q;
  bpf_pt_t    [          1:0] sum_pt_q;
  logic       [       PT_W:0] sum_pair_pt_q;
  bpf_eta_t   [          1:0] sum_eta_q;
  bpf_phi_t   [          1:0] sum_phi_q;
  logic       [TAU_DR2_W-1:0] sum_signal_dr2_q;
  logic       [          1:0] sum_hadron_q;
  logic       [          1:0] sum_charge_q;
  logic       [          1:0] sum_photon_q;
  logic       [          1:0] sum_lepton_q;
  logic       [          1:0] sum_displaced_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q    <= 1'b0;
      sum_cand_q     <= '0;
      history_seed_q <= '0;
    end else begin
      sum_valid_q <= stage_valid[Decide];
      sum_cand_q  <= stage_cand[Decide];
      for (int stage = ConeDepth; stage > 1; stage--) begin
        history_seed_q[stage] <= history_seed_q[stage-1];
      end
      history_seed_q[1] <= seeded & {2{stage_valid[Decide]}};
    end
  end

  always_ff @(posedge clk_i) begin
    sum_parity_q     <= decide_parity;
    sum_last_q       <= stage_last[Decide];
    sum_jet_q        <= jet;
    sum_pt_q         <= stage_pt[Decide];
    sum_pair_pt_q    <= stage_pair_pt[Decide];
    sum_eta_q        <= stage_eta[Decide];
    sum_phi_q        <= stage_phi[Decide];
    sum_signal_dr2_q <= stage_signal_dr2[Decide];
    sum_hadron_q     <= stage_hadron[Decide];
    sum_charge_q     <= stage_charge[Decide];
    sum_photon_q     <= stage_photon[Decide];
    sum_lepton_q     <= stage_lepton[Decide];
    sum_displaced_q  <= stage_displaced[Decide];
    for (int stage = ConeDepth; stage > 1; stage--) begin
      history_jet_q[stage]    <= history_jet_q[stage-1];
      history_parity_q[stage] <= history_parity_q[stage-1];
    end
    history_jet_q[1]    <= jet;
    history_parity_q[1] <= decide_parity;
  end

  // Jet sums
  // One set of sums serves both parities. A jet's first candidate is its seed, which loads the
  // sums instead of adding to them, and the next event's first pair reaches the sums only after
  // the output has taken this event's, which EventGap checks.
  localparam int unsigned PtMax = 2 ** PT_W - 1;
  localparam int unsigned DisplacedMax = 2 ** JET_DISP_W - 1;

  bpf_pt_t [JETS-1:0]                 jet_pt_q;
  logic    [JETS-1:0][    CountW-1:0] jet_members_q;
  logic    [JETS-1:0][JET_DISP_W-1:0] jet_displaced_q;
  logic    [JETS-1:0][           1:0] jet_add;
  logic    [JETS-1:0]                 jet_new;
  bpf_pt_t [JETS-1:0]                 jet_pt_next;
  logic    [JETS-1:0][    CountW-1:0] jet_members_next;
  logic    [JETS-1:0][JET_DISP_W-1:0] jet_displaced_next;

  function automatic bpf_pt_t add_saturated(bpf_pt_t total, logic [1:0] add, bpf_pt_t [1:0] pt,
                                            logic [PT_W:0] pair_pt);
    logic [  PT_W:0] addend;
    logic [SumW-1:0] sum;

    case (add)
      2'b11:   addend = pair_pt;
      2'b01:   addend = (PT_W + 1)'(pt[0]);
      2'b10:   addend = (PT_W + 1)'(pt[1]);
      default: addend = '0;
    endcase
    sum = SumW'(total) + SumW'(addend);
    return (sum > SumW'(PtMax)) ? bpf_pt_t'(PtMax) : bpf_pt_t'(sum);
  endfunction

  // Displaced constituents, saturating
  function automatic logic [JET_DISP_W-1:0] add_displaced(logic [JET_DISP_W-1:0] total,
                                                          logic [1:0] add);
    logic [JET_DISP_W:0] sum;

    sum = (JET_DISP_W + 1)'(total) + (JET_DISP_W + 1)'(add[0]) + (JET_DISP_W + 1)'(add[1]);
    return (sum > (JET_DISP_W + 1)'(DisplacedMax)) ? JET_DISP_W'(DisplacedMax) : JET_DISP_W'(sum);
  endfunction

  always_comb begin
    for (int index = 0; index < JETS; index++) begin
      for (int half = 0; half < 2; half++) begin
        jet_add[index][half] = sum_valid_q && sum_cand_q[half]
            && (sum_jet_q[half] == jet_index_t'(index));
      end
      jet_new[index] = (jet_add[index] & history_seed_q[1]) != '0;

      jet_pt_next[index] = add_saturated(jet_new[index] ? '0 : jet_pt_q[index], jet_add[index],
                                         sum_pt_q, sum_pair_pt_q);
      jet_members_next[index] = (jet_new[index] ? '0 : jet_members_q[index])
          + CountW'(jet_add[index][0]) + CountW'(jet_add[index][1]);
      jet_displaced_next[index] = add_displaced(jet_new[index] ? '0 : jet_displaced_q[index],
                                                jet_add[index] & sum_displaced_q);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < JETS; index++) begin
      if (jet_add[index] != '0) begin
        jet_pt_q[index]        <= jet_pt_next[index];
        jet_members_q[index]   <= jet_members_next[index];
        jet_displaced_q[index] <= jet_displaced_next[index];
      end
    end
  end

  // Signal cones
  // Every seed of a decided pair is in the table a clock later, so each candidate is tested there
  // against the seed of its own jet. A new seed meets itself at distance 0, which is in every
  // signal cone. The limit travels with the pair and is taken on the clock of the compare.
  logic [          1:0] own_hit;
  logic [          1:0] signal;
  logic [TAU_DR2_W-1:0] signal_dr2_q;

  always_ff @(posedge clk_i) begin
    signal_dr2_q <= sum_signal_dr2_q;
  end

  for (genvar half = 0; half < 2; half++) begin : g_signal
    slot_t own_slot;

    assign own_slot = slot_t'(sum_jet_q[half]);

    bpf_jet_cone #(
        .SIGNAL(1'b1)
    ) u_cone (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .valid_i     (sum_valid_q && sum_cand_q[half] && (sum_jet_q[half] != jet_index_t'(JETS))),
        .eta_a_i     (sum_eta_q[half]),
        .phi_a_i     (sum_phi_q[half]),
        .eta_b_i     (seed_eta_q[sum_parity_q][own_slot]),
        .phi_b_i     (seed_phi_q[sum_parity_q][own_slot]),
        .signal_dr2_i(signal_dr2_q),
        .hit_o       (own_hit[half]),
        .signal_o    (signal[half])
    );
  end

  // Tau stages, the second one meeting the signal flags
  typedef struct packed {
    logic             parity;
    logic             last;
    logic [1:0]       seeded;
    jet_index_t [1:0] jet;
    bpf_pt_t [1:0]    pt;
    logic [PT_W:0]    pair_pt;
    logic [1:0]       hadron;
    logic [1:0]       charge;
    logic [1:0]       photon;
    logic [1:0]       lepton;
  } tau_step_t;

  logic      [1:0]      tau_valid_q;
  logic      [1:0][1:0] tau_cand_q;
  tau_step_t [1:0]      tau_step_q;
  tau_step_t            tau;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tau_valid_q <= '0;
      tau_cand_q  <= '0;
    end else begin
      tau_valid_q <= {tau_valid_q[0], sum_valid_q};
      tau_cand_q  <= {tau_cand_q[0], sum_cand_q};
    end
  end

  always_ff @(posedge clk_i) begin
    tau_step_q[0] <= '{
        parity: sum_parity_q,
        last: sum_last_q,
        seeded: history_seed_q[1],
        jet: sum_jet_q,
        pt: sum_pt_q,
        pair_pt: sum_pair_pt_q,
        hadron: sum_hadron_q,
        charge: sum_charge_q,
        photon: sum_photon_q,
        lepton: sum_lepton_q
    };
    tau_step_q[1] <= tau_step_q[0];
  end

  assign tau = tau_step_q[1];

  // Tau signal-cone sums
  // A candidate's kind selects its accumulator, so when both candidates of a pair add their pT to
  // one sum they are of one kind and the pair pT formed at entry is their sum. A seed is in its
  // own signal cone, so it loads the sums like the jet sums.
  bpf_tau_sums_t [JETS-1:0]      tau_sums_q;
  logic          [JETS-1:0][1:0] tau_add;
  logic          [JETS-1:0][1:0] charged_add;
  logic          [JETS-1:0][1:0] photon_add;
  bpf_tau_sums_t [JETS-1:0]      tau_sums_next;

  always_comb begin
    for (int index = 0; index < JETS; index++) begin
      bpf_tau_sums_t base;
      bpf_tau_sums_t sums;

      for (int half = 0; half < 2; half++) begin
        tau_add[index][half] = tau_valid_q[1] && tau_cand_q[1][half] && signal[half]
            && (tau.jet[half] == jet_index_t'(index));
        charged_add[index][half] = tau_add[index][half] && tau.hadron[half];
        photon_add[index][half] = tau_add[index][half] && tau.photon[half];
      end

      base = ((tau_add[index] & tau.seeded) != '0) ? '0 : tau_sums_q[index];
      sums = base;
      for (int half = 0; half < 2; half++) begin
        if (charged_add[index][half]) begin
          sums.prongs = sums.prongs + TAU_PRONG_W'(1);
          sums.charge = tau.charge[half] ? sums.charge + TAU_CHARGE_W'(1)
              : sums.charge - TAU_CHARGE_W'(1);
        end
        if (tau_add[index][half] && tau.lepton[half]) begin
          sums.lepton = 1'b1;
        end
      end

      if (sums.prongs > TAU_PRONG_W'(TAU_PRONG_MAX)) begin
        sums.prongs = TAU_PRONG_W'(TAU_PRONG_MAX);
      end
      sums.charged_pt = add_saturated(base.charged_pt, charged_add[index], tau.pt, tau.pair_pt);
      sums.photon_pt = add_saturated(base.photon_pt, photon_add[index], tau.pt, tau.pair_pt);
      tau_sums_next[index] = sums;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < JETS; index++) begin
      if (tau_add[index] != '0) begin
        tau_sums_q[index] <= tau_sums_next[index];
      end
    end
  end

  // Output
  logic out_pending_q;
  logic out_parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_pending_q <= 1'b0;
      jets_valid_o  <= 1'b0;
    end else begin
      out_pending_q <= tau_valid_q[1] && tau.last;
      jets_valid_o  <= out_pending_q;
    end
  end

  always_ff @(posedge clk_i) begin
    out_parity_q <= tau.parity;
    if (out_pending_q) begin
      for (int index = 0; index < JETS; index++) begin
        jets_o[index] <= '0;
        sums_o[index] <= '0;
        if (seed_valid_q[out_parity_q][index]) begin
          jets_o[index].valid     <= 1'b1;
          jets_o[index].pt        <= jet_pt_q[index];
          jets_o[index].eta       <= seed_eta_q[out_parity_q][index];
          jets_o[index].phi       <= seed_phi_q[out_parity_q][index];
          jets_o[index].count     <= JET_COUNT_W'(jet_members_q[index]);
          jets_o[index].displaced <= jet_displaced_q[index];
          sums_o[index]           <= tau_sums_q[index];
        end
      end
      overflow_o <= overflow_q[out_parity_q];
      jets_tag_o <= tag_q[out_parity_q];
    end
  end

  // Decision ports
  assign decide_valid_o  = sum_cand_q & {2{sum_valid_q}};
  assign decide_jet_o    = sum_jet_q;
  assign decide_seed_o   = history_seed_q[1];
  assign decide_parity_o = sum_parity_q;

  // Stream order
  // Idle clocks between pairs are allowed, because a candidate that entered more than a clock
  // ahead is already in the seed table, so the order is checked against the last pair
  logic           seen_valid_q;
  logic     [5:0] seen_index_q;
  bpf_tag_t       seen_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_valid_q <= 1'b0;
    end else if (pair_valid_i) begin
      seen_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_valid_i) begin
      seen_index_q <= pair_index_i;
      seen_tag_q   <= pair_tag_i;
    end
  end

  `BPF_ASSERT(
      PairInOrder,
      pair_valid_i && (pair_index_i != '0) |-> seen_valid_q && (pair_index_i == seen_index_q + 1) && (pair_tag_i == seen_tag_q),
      clk_i, rst_ni)
  `BPF_ASSERT(EventAfterLastPair,
              pair_valid_i && (pair_index_i == '0) |-> !seen_valid_q || (seen_index_q == LastPair),
              clk_i, rst_ni)
  `BPF_ASSERT(
      PhiWrapped,
      stage_cand[0] != '0 |-> (stage_phi[0][0] >= bpf_phi_t'(PHI_MIN)) && (stage_phi[0][1] >= bpf_phi_t'(PHI_MIN)),
      clk_i, rst_ni)

  // A clear never meets work of its own parity
  for (genvar stage = 1; stage <= ConeDepth; stage++) begin : g_clear_check
    `BPF_ASSERT(ClearAlone,
                clear |-> !(stage_valid[stage] && (stage_parity[stage] == entry_parity)), clk_i,
                rst_ni)
  end

  `BPF_ASSERT(
      ClearAfterSums,
      clear |-> !(sum_valid_q && (sum_parity_q == entry_parity)) && !(out_pending_q && (out_parity_q == entry_parity)),
      clk_i, rst_ni)

  // The sums have one set, so the next event's first pair may only reach them once the output
  // has taken this event's
  `BPF_ASSERT(
      EventGap,
      clear |-> !(stage_valid[Decide] && stage_last[Decide]) && !(sum_valid_q && sum_last_q),
      clk_i, rst_ni)

  for (genvar step = 0; step < 2; step++) begin : g_clear_tau_check
    `BPF_ASSERT(ClearAfterTauSums,
                clear |-> !(tau_valid_q[step] && (tau_step_q[step].parity == entry_parity)), clk_i,
                rst_ni)
  end

  // Parities never cross
  for (genvar stage = 1; stage <= ConeDepth; stage++) begin : g_parity_check
    `BPF_ASSERT(FlightSameParity,
                stage_valid[Decide] && ((|flight_hit[0][stage]) || (|flight_hit[1][stage]))
                |-> history_parity_q[stage] == decide_parity,
                clk_i, rst_ni)
  end

  for (genvar half = 0; half < 2; half++) begin : g_join_check
    `BPF_ASSERT(JoinedSeedExists,
                sum_valid_q && sum_cand_q[half] && (sum_jet_q[half] != jet_index_t'(JETS))
                |-> seed_valid_q[sum_parity_q][slot_t'(sum_jet_q[half])],
                clk_i, rst_ni)
  end

  // Every candidate counted once
  logic [       1:0][CountW-1:0] decided_q;
  logic [       1:0][CountW-1:0] unclustered_q;
  logic [CountW-1:0]             members_total;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_q     <= '0;
      unclustered_q <= '0;
    end else begin
      if (sum_valid_q) begin
        decided_q[sum_parity_q] <= decided_q[sum_parity_q] + CountW'(sum_cand_q[0])
            + CountW'(sum_cand_q[1]);
        unclustered_q[sum_parity_q] <= unclustered_q[sum_parity_q]
            + CountW'(sum_cand_q[0] && (sum_jet_q[0] == jet_index_t'(JETS)))
            + CountW'(sum_cand_q[1] && (sum_jet_q[1] == jet_index_t'(JETS)));
      end
      if (clear) begin
        decided_q[entry_parity]     <= '0;
        unclustered_q[entry_parity] <= '0;
      end
    end
  end

  always_comb begin
    members_total = unclustered_q[out_parity_q];
    for (int index = 0; index < JETS; index++) begin
      if (seed_valid_q[out_parity_q][index]) begin
        members_total = members_total + CountW'(jet_members_q[index]);
      end
    end
  end

  // Tau sums
  logic prongs_in_range;

  always_comb begin
    prongs_in_range = 1'b1;
    for (int index = 0; index < JETS; index++) begin
      if (seed_valid_q[out_parity_q][index]
          && (tau_sums_q[index].prongs > TAU_PRONG_W'(TAU_PRONG_MAX))) begin
        prongs_in_range = 1'b0;
      end
    end
  end

  `BPF_ASSERT(ProngsAtMostFour, out_pending_q |-> prongs_in_range, clk_i, rst_ni)

  // Displaced flags come on charged candidates only, and a jet never counts more of them than
  // constituents
  for (genvar half = 0; half < 2; half++) begin : g_displaced_check
    `BPF_ASSERT(DisplacedCharged,
                stage_cand[0][half] && in_pair_q[half].displaced
                |-> !(in_pair_q[half].pid inside {PID_NEUTRAL, PID_PHOTON}),
                clk_i, rst_ni)
  end

  for (genvar index = 0; index < JETS; index++) begin : g_displaced_count_check
    `BPF_ASSERT(DisplacedWithinCount,
                out_pending_q && seed_valid_q[out_parity_q][index]
                |-> CountW'(jet_displaced_q[index]) <= jet_members_q[index],
                clk_i, rst_ni)
  end

  // The table's cone and the squared distance agree on every candidate's own jet
  for (genvar half = 0; half < 2; half++) begin : g_own_check
    `BPF_ASSERT(OwnSeedInCone,
                tau_valid_q[1] && tau_cand_q[1][half] && (tau.jet[half] != jet_index_t'(JETS))
                |-> own_hit[half],
                clk_i, rst_ni)
  end

  `BPF_ASSERT(EveryCandidateOnce, out_pending_q |-> members_total == decided_q[out_parity_q],
              clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(JetsValidKnown, jets_valid_o, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(DecisionKnown, stage_valid[Decide] ? {seeded, jet} : '0, clk_i, rst_ni)

endmodule
