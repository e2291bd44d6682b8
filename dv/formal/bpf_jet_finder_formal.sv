// Jet finder with two jets against the iterative seeded-cone algorithm, on back-to-back events
// whose valid candidates sit in ranks 0 to 3, with their tau signal-cone sums

// The proof runs the finder with two pairs per event (PAIRS=2) on the real spacing of three clocks
// from an event's last pair to the next event's first, so consecutive events of both parities
// overlap in the cone pipeline. The bmc depth of 20 takes three events to their jets, including
// the reuse of a parity's seed table. The random runs of this harness keep the product's 64 pairs
// per event. Cones off the grid of 46, more candidates or jets, pT saturation and the saturation
// of the displaced count are left to the finder's unit tests against the model. Each event draws its own signal cone limit, so the two
// events in flight can differ. The proof takes only the limits 0 and 65535 and leaves the tau pT
// sums to the random runs, because the steps within the cone and the pT sums each take the bmc
// past five minutes.

module bpf_jet_finder_formal #(
    parameter int unsigned PAIRS = bpf_pkg::FRAME_WORDS
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [31:0] stim_i,
    output logic [31:0] checks_o
);
  import bpf_pkg::*;
  import bpf_objects_tb_pkg::cand_word;
  import bpf_objects_tb_pkg::wrap_phi;

  localparam int unsigned Jets = 2;
  localparam int unsigned Live = 4;
  localparam int unsigned JetWidth = $clog2(Jets + 1);
  localparam int unsigned Period = PAIRS + SLOT_CLOCKS - FRAME_WORDS;

  typedef logic [JetWidth-1:0] jet_index_t;

  // Event schedule: 64 pairs, then two idle clocks
  logic [6:0] phase_q;
  logic       parity_q;
  logic       pair_valid;
  logic [5:0] pair_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q  <= '0;
      parity_q <= 1'b0;
    end else if (phase_q == 7'(Period - 1)) begin
      phase_q  <= '0;
      parity_q <= ~parity_q;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  assign pair_valid = phase_q < 7'(PAIRS);
  assign pair_index = phase_q[5:0];

  // Candidates by construction: pT falls from rank to rank, coordinates on a coarse grid that
  // reaches the cone edge (46 + 46 = 92) and, with the seam bit, both sides of phi = +-720
  logic      [ 2:0] seed_pt_q;
  logic      [ 1:0] signal_choice_q;
  logic             seam_q;
  logic      [ 3:0] last_pt_q;
  bpf_pt_t          seed_pt;
  logic      [ 1:0] signal_choice;
  logic      [15:0] signal_dr2;
  bpf_cand_t [ 1:0] pair;
  logic      [ 3:0] pt_of           [2];
  logic             valid_of        [2];
  bpf_eta_t         eta_of          [2];
  bpf_phi_t         phi_of          [2];
  bpf_pid_e         pid_of          [2];
  logic             pair_seam;

  function automatic bpf_eta_t grid_eta(input logic [1:0] step);
    return bpf_eta_t'(46 * int'($signed(step)));
  endfunction

  function automatic bpf_phi_t grid_phi(input logic [1:0] step, input logic seam);
    return bpf_phi_t'(wrap_phi(46 * int'($signed(step)) + (seam ? 720 : 0)));
  endfunction

  assign pair_seam = pair_index == 6'd0 ? stim_i[20] : seam_q;

  always_comb begin
    pt_of[0] = (pair_index == 6'd0) ? stim_i[3:0] : last_pt_q - (last_pt_q < stim_i[3:2] ? last_pt_q : 4'(stim_i[3:2]));
    pt_of[1] = pt_of[0] - (pt_of[0] < stim_i[5:4] ? pt_of[0] : 4'(stim_i[5:4]));
    valid_of[0] = pair_valid && pair_index < 6'(Live / 2) && stim_i[6];
    valid_of[1] = pair_valid && pair_index < 6'(Live / 2) && stim_i[7];
    for (int lane = 0; lane < 2; lane++) begin
      eta_of[lane] = grid_eta(stim_i[8+4*lane+:2]);
      phi_of[lane] = grid_phi(stim_i[10+4*lane+:2], pair_seam);
      case (stim_i[16+2*lane+:2])
        2'd0: pid_of[lane] = PID_HADRON;
        2'd1: pid_of[lane] = PID_PHOTON;
        2'd2: pid_of[lane] = PID_NEUTRAL;
        default: pid_of[lane] = stim_i[28+lane] ? PID_MUON : PID_ELECTRON;
      endcase
      pair[lane] = '0;
      if (valid_of[lane]) begin
        pair[lane] = cand_word(bpf_pt_t'(pt_of[lane]), eta_of[lane], phi_of[lane], pid_of[lane],
                               stim_i[24+lane]);
        pair[lane].displaced = stim_i[30+lane] && pid_of[lane] != PID_PHOTON
            && pid_of[lane] != PID_NEUTRAL;
      end
    end
  end

  // Signal cone limits: the seed's spot only, exactly one step, just short of two steps, and no
  // limit. The limit is random between pairs, so a cone that samples it on the wrong clock gets a
  // stray one.
  assign signal_choice = pair_valid && (pair_index != 6'd0) ? signal_choice_q : stim_i[27:26];

  always_comb begin
    case (signal_choice)
      2'd0: signal_dr2 = 16'd0;
      2'd1: signal_dr2 = 16'd2116;
      2'd2: signal_dr2 = 16'd4231;
      default: signal_dr2 = 16'd65535;
    endcase
  end

  assign seed_pt = bpf_pt_t'(pair_index == 6'd0 ? stim_i[23:21] : seed_pt_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_pt_q       <= '0;
      signal_choice_q <= '0;
      seam_q          <= 1'b0;
      last_pt_q       <= '0;
    end else if (pair_valid) begin
      if (pair_index == 6'd0) begin
        seed_pt_q       <= stim_i[23:21];
        signal_choice_q <= stim_i[27:26];
        seam_q          <= stim_i[20];
      end
      last_pt_q <= pt_of[1];
    end
  end

  // Captured candidates of the event on the input side
  bpf_cand_t [Live-1:0]      captured_q;
  logic      [Live-1:0][3:0] captured_step_q;
  bpf_pt_t                   captured_seed_q;
  logic      [    15:0]      captured_signal_dr2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      captured_q            <= '0;
      captured_step_q       <= '0;
      captured_seed_q       <= '0;
      captured_signal_dr2_q <= '0;
    end else if (pair_valid && pair_index < 6'(Live / 2)) begin
      captured_q[2*pair_index]        <= pair[0];
      captured_q[2*pair_index+1]      <= pair[1];
      captured_step_q[2*pair_index]   <= stim_i[8+:4];
      captured_step_q[2*pair_index+1] <= stim_i[12+:4];
      captured_seed_q                 <= seed_pt;
      captured_signal_dr2_q           <= signal_dr2;
    end
  end

  // Iterative reference: the highest remaining candidate seeds, claims its cone, and repeats.
  // On the grid of 46 a candidate is in a seed's cone exactly when both steps differ by at most
  // one, because 92 is beyond the cone edge and 46 * 46 + 46 * 46 is within 8403.
  function automatic logic near_step(input logic [1:0] a, input logic [1:0] b);
    logic signed [3:0] difference;
    difference = 4'($signed(a)) - 4'($signed(b));
    return difference >= -4'sd1 && difference <= 4'sd1;
  endfunction

  logic       [Live-1:0][Live-1:0]      near;
  logic       [Live-1:0][Live-1:0][1:0] steps_apart;
  bpf_jet_t   [Jets-1:0]                iter_jets;
  logic                                 iter_overflow;
  jet_index_t [Live-1:0]                iter_member;

  always_comb begin
    for (int r = 0; r < Live; r++) begin
      near[r][r] = 1'b1;
      for (int b = 0; b < r; b++) begin
        near[r][b] = near_step(captured_step_q[r][1:0], captured_step_q[b][1:0]) &&
            near_step(captured_step_q[r][3:2], captured_step_q[b][3:2]);
        near[b][r] = near[r][b];
      end
      for (int b = 0; b < Live; b++) begin
        steps_apart[r][b] = 2'(captured_step_q[r][1:0] != captured_step_q[b][1:0]) +
            2'(captured_step_q[r][3:2] != captured_step_q[b][3:2]);
      end
    end
  end

  always_comb begin
    logic       [Live-1:0] remaining;
    logic       [Live-1:0] best;
    jet_index_t            created;
    for (int r = 0; r < Live; r++) remaining[r] = captured_q[r].valid;
    for (int r = 0; r < Live; r++) iter_member[r] = jet_index_t'(Jets);
    iter_overflow = 1'b0;
    created = '0;
    for (int round = 0; round < Live; round++) begin
      // Ranks are sorted, so the first remaining one is the highest
      best = remaining & -remaining;
      for (int b = 0; b < Live; b++) begin
        if (best[b] && captured_q[b].pt >= captured_seed_q) begin
          if (created < jet_index_t'(Jets)) begin
            for (int j = 0; j < Jets; j++) begin
              if (created == jet_index_t'(j)) begin
                for (int r = 0; r < Live; r++) begin
                  if (remaining[r] && near[r][b]) begin
                    remaining[r]   = 1'b0;
                    iter_member[r] = jet_index_t'(j);
                  end
                end
              end
            end
            created++;
          end else begin
            iter_overflow = 1'b1;
            remaining[b]  = 1'b0;
          end
        end else if (best[b]) begin
          remaining[b] = 1'b0;
        end
      end
    end
  end

  // A jet's axis is its first member, the seed
  always_comb begin
    iter_jets = '0;
    for (int j = 0; j < Jets; j++) begin
      for (int r = Live - 1; r >= 0; r--) begin
        if (iter_member[r] == jet_index_t'(j)) begin
          iter_jets[j].valid = 1'b1;
          iter_jets[j].eta   = captured_q[r].eta;
          iter_jets[j].phi   = captured_q[r].phi;
          iter_jets[j].pt += captured_q[r].pt;
          iter_jets[j].count += 1'b1;
          iter_jets[j].displaced += JET_DISP_W'(captured_q[r].displaced);
        end
      end
    end
  end

  // Signal-cone sums of the iterative jets. Within a cone the steps differ by at most one, so
  // dr2 is 2116 for each coordinate that differs.
  logic          [     1:0]           signal_reach;
  logic          [Jets-1:0][Live-1:0] seed_of;
  bpf_tau_sums_t [Jets-1:0]           iter_sums;

  assign signal_reach = captured_signal_dr2_q >= 16'd4232 ? 2'd2 :
      captured_signal_dr2_q >= 16'd2116 ? 2'd1 : 2'd0;

  always_comb begin
    for (int j = 0; j < Jets; j++) begin
      logic taken;
      taken = 1'b0;
      for (int r = 0; r < Live; r++) begin
        seed_of[j][r] = !taken && iter_member[r] == jet_index_t'(j);
        taken |= seed_of[j][r];
      end
    end
  end

  always_comb begin
    iter_sums = '0;
    for (int j = 0; j < Jets; j++) begin
      for (int r = 0; r < Live; r++) begin
        logic in_signal;
        in_signal = 1'b0;
        for (int b = 0; b < Live; b++) begin
          if (seed_of[j][b] && steps_apart[r][b] <= signal_reach) in_signal = 1'b1;
        end
        if (iter_member[r] == jet_index_t'(j) && in_signal) begin
          case (captured_q[r].pid)
            PID_HADRON: begin
              iter_sums[j].prongs += 1'b1;
              iter_sums[j].charge += captured_q[r].charge ? 3'sd1 : -3'sd1;
              iter_sums[j].charged_pt += captured_q[r].pt;
            end
            PID_PHOTON: iter_sums[j].photon_pt += captured_q[r].pt;
            PID_ELECTRON, PID_MUON: iter_sums[j].lepton = 1'b1;
            default: ;
          endcase
        end
      end
    end
  end

  // Held per parity until the event's jets come out
  bpf_jet_t      [1:0][Jets-1:0] want_jets_q;
  bpf_tau_sums_t [1:0][Jets-1:0] want_sums_q;
  logic          [1:0]           want_overflow_q;
  jet_index_t    [1:0][Live-1:0] want_member_q;
  logic          [1:0][Live-1:0] want_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      want_jets_q     <= '0;
      want_sums_q     <= '0;
      want_overflow_q <= '0;
      want_member_q   <= '0;
      want_valid_q    <= '0;
    end else if (phase_q == 7'(Live / 2)) begin
      want_jets_q[parity_q]     <= iter_jets;
      want_sums_q[parity_q]     <= iter_sums;
      want_overflow_q[parity_q] <= iter_overflow;
      want_member_q[parity_q]   <= iter_member;
      for (int r = 0; r < Live; r++) want_valid_q[parity_q][r] <= captured_q[r].valid;
    end
  end

  bpf_tag_t                 pair_tag;
  logic                     jets_valid;
  bpf_jet_t      [Jets-1:0] jets;
  bpf_tau_sums_t [Jets-1:0] sums;
  logic                     overflow;
  bpf_tag_t                 jets_tag;
  logic          [     1:0] decide_valid;
  jet_index_t    [     1:0] decide_jet;
  logic          [     1:0] decide_seed;
  logic                     decide_parity;

  always_comb begin
    pair_tag = '0;
    pair_tag.seq[0] = parity_q;
  end

  bpf_jet_finder #(
      .JETS (Jets),
      .PAIRS(PAIRS)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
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

  // Decisions of each parity in rank order, one slot per valid rank
  logic       [1:0][     2:0] decided_q;
  jet_index_t [1:0][Live-1:0] decided_jet_q;
  logic       [2:0]           decided_next;
  logic       [2:0]           decided_first;

  always_comb begin
    decided_first = decided_q[decide_parity];
    decided_next  = decided_first + 3'(decide_valid[0]) + 3'(decide_valid[1]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_q     <= '0;
      decided_jet_q <= '0;
    end else begin
      if (decide_valid != '0) begin
        decided_q[decide_parity] <= decided_next > 3'(Live) ? 3'(Live + 1) : decided_next;
        if (decide_valid[0] && decided_first < 3'(Live)) begin
          decided_jet_q[decide_parity][decided_first[1:0]] <= decide_jet[0];
        end
        if (decide_valid[1]) begin
          if (!decide_valid[0] && decided_first < 3'(Live)) begin
            decided_jet_q[decide_parity][decided_first[1:0]] <= decide_jet[1];
          end else if (decide_valid[0] && decided_first + 3'd1 < 3'(Live)) begin
            decided_jet_q[decide_parity][decided_first[1:0]+2'd1] <= decide_jet[1];
          end
        end
      end
      if (jets_valid) decided_q[jets_tag.seq[0]] <= '0;
    end
  end

  // Reference membership in the same order, valid ranks only
  logic       out_parity;
  logic [2:0] want_decided;
  logic       members_match;

  assign out_parity = jets_tag.seq[0];

  always_comb begin
    int ordinal;
    ordinal = 0;
    members_match = 1'b1;
    for (int r = 0; r < Live; r++) begin
      if (want_valid_q[out_parity][r]) begin
        if (decided_jet_q[out_parity][ordinal] != want_member_q[out_parity][r])
          members_match = 1'b0;
        ordinal++;
      end
    end
    want_decided = 3'(ordinal);
  end

  // Events whose jets have come out, after the first event of the run
  logic started_events_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_events_q <= 1'b0;
      checks_o <= '0;
    end else begin
      if (phase_q == 7'(Live / 2)) started_events_q <= 1'b1;
      if (jets_valid) checks_o <= checks_o + 1'b1;
    end
  end

  logic unused_stim;
  assign unused_stim = ^{decide_seed};

  // Tau sums against the iterative jets
  logic tau_counts_match;
  logic tau_pt_match;

  always_comb begin
    tau_counts_match = 1'b1;
    tau_pt_match = 1'b1;
    for (int j = 0; j < Jets; j++) begin
      if ({sums[j].prongs, sums[j].charge, sums[j].lepton} !=
          {want_sums_q[out_parity][j].prongs, want_sums_q[out_parity][j].charge,
           want_sums_q[out_parity][j].lepton})
        tau_counts_match = 1'b0;
      if ({sums[j].charged_pt, sums[j].photon_pt} !=
          {want_sums_q[out_parity][j].charged_pt, want_sums_q[out_parity][j].photon_pt})
        tau_pt_match = 1'b0;
    end
  end

  // Every valid candidate is decided exactly once, into the jet the iterative algorithm gives
  JetsMatchIterative :
  assert property (@(posedge clk_i) !rst_ni || !jets_valid || !started_events_q ||
                   jets == want_jets_q[out_parity]);
  OverflowMatchesIterative :
  assert property (@(posedge clk_i) !rst_ni || !jets_valid || !started_events_q ||
                   overflow == want_overflow_q[out_parity]);
  EachCandidateDecidedOnce :
  assert property (@(posedge clk_i) !rst_ni || !jets_valid || !started_events_q ||
                   decided_q[out_parity] == want_decided);
  EachCandidateInItsJet :
  assert property (@(posedge clk_i) !rst_ni || !jets_valid || !started_events_q || members_match);
  NoDecisionOnNull :
  assert property (@(posedge clk_i) !rst_ni || decided_next <= 3'(Live));

  // Each jet's signal cone holds the candidates the iterative algorithm puts there
  TauCountsMatchIterative :
  assert property (@(posedge clk_i) !rst_ni || !jets_valid || !started_events_q ||
                   tau_counts_match);

`ifdef FORMAL
  logic started = 1'b0;

  always @(posedge clk_i) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_ni);
    assume (signal_choice == 2'd0 || signal_choice == 2'd3);
  end
`else
  TauPtMatchIterative :
  assert property (@(posedge clk_i) !rst_ni || !jets_valid || !started_events_q || tau_pt_match);
`endif

endmodule
