// Link stage of one region engine: particle identities, neutral hadrons and photons.
// The two linkers start with the link strobe and work on the region store while it is stable.
// When the muon and EM assignments are in we form the identities and the electrons' closest EM
// clusters, then add the charged hadrons of each track group into per-cluster sums, two tracks
// per clock. Residuals, thresholds and neutrals follow, and the result is handed over on the
// clock of the pile-up strobe and held until the next handoff.

`include "bpf_assert.svh"

module bpf_link_stage
  import bpf_pkg::*;
#(
    // Slots built of each kind, from the first. Fewer than the capacities are only for a
    // reduced-size layout, where the store slots above them read as empty.
    parameter int unsigned TRACKS = CAP_TRACK,
    parameter int unsigned HAD_CLUSTERS = CAP_HAD,
    parameter int unsigned EM_CLUSTERS = CAP_EM,
    parameter int unsigned MUONS = CAP_MUON
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  bpf_cfg_t          [1:0] cfg_i,
    // Only the link and pile-up strobes are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  bpf_sched_t              sched_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bpf_region_store_t       store_i,
    input  logic                    store_valid_i,
    input  bpf_tag_t                store_tag_i,
    output bpf_linked_t             linked_o,
    output logic                    linked_valid_o,
    output bpf_tag_t                linked_tag_o
);

  localparam int unsigned LimitSqW = $clog2(LINK_LIMIT_MAX * LINK_LIMIT_MAX + 1);
  localparam int unsigned Dr2W = $clog2(2 * (LINK_LIMIT_MAX + 1) * (LINK_LIMIT_MAX + 1) + 1);
  localparam int unsigned TrackIndexW = $clog2(CAP_TRACK);
  localparam int unsigned HadIndexW = $clog2(CAP_HAD);
  localparam int unsigned SumW = 22;
  localparam int unsigned ResidualW = SumW + 1;
  localparam int unsigned ResIndexW = $clog2(RES_BINS);
  localparam int unsigned GroupTracks = CAP_TRACK / 2;
  localparam int unsigned FeedWidth = 2;
  localparam int unsigned FeedSteps = GroupTracks / FeedWidth;
  localparam int unsigned FeedStepW = $clog2(FeedSteps);

  // Clocks after the link strobe. The first three are the linkers' result clocks, which the
  // assertions below check, and the handoff is fixed by the pile-up strobe.
  localparam int unsigned StepGroupA = 29;
  localparam int unsigned StepMuem = 37;
  localparam int unsigned StepGroupB = 53;
  localparam int unsigned StepFeedA = StepMuem + 1;
  localparam int unsigned StepFeedB = StepGroupB;
  localparam int unsigned StepResidual = StepFeedB + FeedSteps + 2;
  localparam int unsigned StepThreshold = StepResidual + 1;
  localparam int unsigned StepNeutral = StepResidual + 2;
  localparam int unsigned StepHandoff = T_PU - T_LINK - 1;
  localparam int unsigned StepLast = StepHandoff;

  // Slots built
  localparam logic [CAP_TRACK-1:0] TrackBuilt = {CAP_TRACK{1'b1}} >> (CAP_TRACK - TRACKS);
  localparam logic [CAP_HAD-1:0] HadBuilt = {CAP_HAD{1'b1}} >> (CAP_HAD - HAD_CLUSTERS);
  localparam logic [CAP_EM-1:0] EmBuilt = {CAP_EM{1'b1}} >> (CAP_EM - EM_CLUSTERS);
  localparam logic [CAP_MUON-1:0] MuonBuilt = {CAP_MUON{1'b1}} >> (CAP_MUON - MUONS);

  typedef logic [LimitSqW-1:0] limit_sq_t;
  typedef logic [Dr2W-1:0] dr2_t;
  typedef logic [TrackIndexW-1:0] track_index_t;
  typedef logic [HadIndexW-1:0] had_index_t;
  typedef logic [SumW-1:0] sum_t;
  typedef logic signed [ResidualW-1:0] residual_t;
  typedef logic [ResIndexW-1:0] res_index_t;

  // Schedule
  logic              [   StepLast:1]                  step_q;
  bpf_tag_t                                           tag_q;
  bpf_tag_t                                           result_tag_q;
  limit_sq_t                                          limit_had_sq_q;
  limit_sq_t                                          limit_em_sq_q;
  limit_sq_t                                          limit_mu_sq_q;
  // The stage reads the link limits and the resolution thresholds only
  /* verilator lint_off UNUSEDSIGNAL */
  bpf_cfg_t                                           cfg_start;
  bpf_cfg_t                                           cfg_event;
  /* verilator lint_on UNUSEDSIGNAL */

  // Store with phi wrapped once
  bpf_region_store_t                                  store;

  // Linker results
  logic              [CAP_TRACK-1:0]                  tkcalo_valid;
  logic              [CAP_TRACK-1:0][  HadIndexW-1:0] tkcalo_index;
  logic              [ CAP_MUON-1:0]                  muem_mu_valid;
  logic              [   CAP_EM-1:0]                  muem_em_valid;
  logic              [CAP_TRACK-1:0]                  link_valid;
  logic              [CAP_TRACK-1:0][  HadIndexW-1:0] link_index;
  logic              [          1:0]                  group_done;
  logic              [ CAP_MUON-1:0]                  mu_valid;
  logic              [ CAP_MUON-1:0][TrackIndexW-1:0] mu_track;
  logic              [   CAP_EM-1:0]                  em_valid;
  logic              [   CAP_EM-1:0][TrackIndexW-1:0] em_track;
  dr2_t              [   CAP_EM-1:0]                  em_dr2;
  logic                                               muem_done;

  // Identities
  logic              [CAP_TRACK-1:0]                  muon_hit_q;
  logic              [CAP_TRACK-1:0]                  em_hit_q;
  logic              [   CAP_EM-1:0]                  em_blocked_q;
  logic              [CAP_TRACK-1:0]                  charged_hadron;
  logic              [   CAP_EM-1:0]                  absorbed;

  // Charged sums
  logic                                               feed_run_q;
  logic                                               feed_group_q;
  logic              [FeedStepW-1:0]                  feed_step_q;
  logic                                               sel_valid_q;
  logic                                               sel_first_q;
  had_index_t        [FeedWidth-1:0]                  sel_index_q;
  bpf_pt_t           [FeedWidth-1:0]                  sel_pt_q;
  logic                                               pair_valid_q;
  logic                                               pair_first_q;
  logic              [  CAP_HAD-1:0][         PT_W:0] pair_sum_q;
  sum_t              [  CAP_HAD-1:0]                  sum_q;

  // Residuals and neutrals
  residual_t         [  CAP_HAD-1:0]                  residual_q;
  res_index_t        [  CAP_HAD-1:0]                  res_index_q;
  bpf_calo_t         [  CAP_HAD-1:0]                  cluster_q;
  bpf_pt_t           [  CAP_HAD-1:0]                  threshold_q;
  logic              [  CAP_HAD-1:0]                  makes_neutral;
  bpf_pt_t           [  CAP_HAD-1:0]                  neutral_pt;
  bpf_pt_t           [  CAP_HAD-1:0]                  share;

  // Result and handoff
  bpf_linked_t                                        result_q;
  bpf_linked_t                                        linked_q;
  logic                                               linked_valid_q;
  bpf_tag_t                                           linked_tag_q;

  function automatic bpf_phi_t wrap_phi(bpf_phi_t phi);
    logic signed [PHI_W:0] wide;
    wide = (PHI_W + 1)'(phi);
    if (wide > (PHI_W + 1)'(PHI_MAX)) begin
      wide = wide - (PHI_W + 1)'(PHI_PERIOD);
    end else if (wide < (PHI_W + 1)'(PHI_MIN)) begin
      wide = wide + (PHI_W + 1)'(PHI_PERIOD);
    end
    return bpf_phi_t'(wide);
  endfunction

  function automatic limit_sq_t limit_square(logic [7:0] field);
    logic [7:0] limit;
    limit = field > 8'(LINK_LIMIT_MAX) ? 8'(LINK_LIMIT_MAX) : field;
    return limit_sq_t'(limit * limit);
  endfunction

  // Schedule
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else begin
      step_q <= {step_q[StepLast-1:1], sched_i.link.pulse};
    end
  end

  assign cfg_start = cfg_i[sched_i.link.tag.epoch];
  assign cfg_event = cfg_i[tag_q.epoch];

  always_ff @(posedge clk_i) begin
    if (sched_i.link.pulse) begin
      tag_q          <= sched_i.link.tag;
      limit_had_sq_q <= limit_square(cfg_start.limit_had);
      limit_em_sq_q  <= limit_square(cfg_start.limit_em);
      limit_mu_sq_q  <= limit_square(cfg_start.limit_mu);
    end
  end

  // Phi wrap, slots not built read as empty
  always_comb begin
    store = store_i;
    for (int unsigned slot = 0; slot < CAP_TRACK; slot++) begin
      store.trk[slot].phi = wrap_phi(store_i.trk[slot].phi);
      if (!TrackBuilt[slot]) store.trk[slot] = '0;
    end
    for (int unsigned slot = 0; slot < CAP_HAD; slot++) begin
      store.had[slot].phi = wrap_phi(store_i.had[slot].phi);
      if (!HadBuilt[slot]) store.had[slot] = '0;
    end
    for (int unsigned slot = 0; slot < CAP_EM; slot++) begin
      store.em[slot].phi = wrap_phi(store_i.em[slot].phi);
      if (!EmBuilt[slot]) store.em[slot] = '0;
    end
    for (int unsigned slot = 0; slot < CAP_MUON; slot++) begin
      store.mu[slot].phi = wrap_phi(store_i.mu[slot].phi);
      if (!MuonBuilt[slot]) store.mu[slot] = '0;
    end
  end

  // Linkers
  bpf_tkcalo_linker #(
      .LIMIT_SQ_W(LimitSqW),
      .DR2_W     (Dr2W)
  ) u_tkcalo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (sched_i.link.pulse),
      .trk_i       (store.trk),
      .had_i       (store.had),
      .limit_sq_i  (limit_had_sq_q),
      .link_valid_o(tkcalo_valid),
      .link_index_o(tkcalo_index),
      .group_done_o(group_done)
  );

  bpf_muem_linker #(
      .LIMIT_SQ_W(LimitSqW),
      .DR2_W     (Dr2W)
  ) u_muem (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (sched_i.link.pulse),
      .trk_i        (store.trk),
      .em_i         (store.em),
      .mu_i         (store.mu),
      .limit_em_sq_i(limit_em_sq_q),
      .limit_mu_sq_i(limit_mu_sq_q),
      .mu_valid_o   (muem_mu_valid),
      .mu_track_o   (mu_track),
      .em_valid_o   (muem_em_valid),
      .em_track_o   (em_track),
      .em_dr2_o     (em_dr2),
      .done_o       (muem_done)
  );

  // Results of slots not built are dropped. The linkers cannot know that those slots stay
  // empty, and without this their lanes would be kept.
  always_comb begin
    for (int unsigned slot = 0; slot < CAP_TRACK; slot++) begin
      link_valid[slot] = tkcalo_valid[slot] && TrackBuilt[slot];
      link_index[slot] = TrackBuilt[slot] ? tkcalo_index[slot] : '0;
    end
  end

  assign mu_valid = muem_mu_valid & MuonBuilt;
  assign em_valid = muem_em_valid & EmBuilt;

  // Identities
  always_ff @(posedge clk_i) begin
    if (step_q[StepMuem]) begin
      for (int unsigned slot = 0; slot < CAP_TRACK; slot++) begin
        logic muon_hit;
        logic em_hit;
        muon_hit = 1'b0;
        em_hit   = 1'b0;
        for (int unsigned muon = 0; muon < CAP_MUON; muon++) begin
          muon_hit |= mu_valid[muon] && mu_track[muon] == track_index_t'(slot);
        end
        for (int unsigned em = 0; em < CAP_EM; em++) begin
          em_hit |= em_valid[em] && em_track[em] == track_index_t'(slot);
        end
        muon_hit_q[slot] <= muon_hit && TrackBuilt[slot];
        em_hit_q[slot]   <= em_hit && TrackBuilt[slot];
      end
      for (int unsigned em = 0; em < CAP_EM; em++) begin
        logic blocked;
        blocked = 1'b0;
        for (int unsigned other = 0; other < CAP_EM; other++) begin
          logic closer;
          closer = em_dr2[em] < em_dr2[other] ||
              (em_dr2[em] == em_dr2[other] && store.em[em].src < store.em[other].src);
          if (other != em && em_valid[other] && em_track[other] == em_track[em] && !closer) begin
            blocked = 1'b1;
          end
        end
        em_blocked_q[em] <= blocked;
      end
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < CAP_TRACK; slot++) begin
      charged_hadron[slot] = store.trk[slot].valid && !muon_hit_q[slot] && !em_hit_q[slot];
    end
    for (int unsigned em = 0; em < CAP_EM; em++) begin
      absorbed[em] = em_valid[em] && !em_blocked_q[em] && !muon_hit_q[em_track[em]];
    end
  end

  // Charged sums, two tracks per clock per group
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feed_run_q   <= 1'b0;
      feed_group_q <= 1'b0;
      feed_step_q  <= '0;
    end else if (step_q[StepFeedA-1] || step_q[StepFeedB-1]) begin
      feed_run_q   <= 1'b1;
      feed_group_q <= step_q[StepFeedB-1];
      feed_step_q  <= '0;
    end else if (feed_run_q) begin
      feed_step_q <= feed_step_q + 1'b1;
      feed_run_q  <= feed_step_q != FeedStepW'(FeedSteps - 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q  <= 1'b0;
      sel_first_q  <= 1'b0;
      pair_valid_q <= 1'b0;
      pair_first_q <= 1'b0;
    end else begin
      sel_valid_q  <= feed_run_q;
      sel_first_q  <= feed_run_q && !feed_group_q && feed_step_q == '0;
      pair_valid_q <= sel_valid_q;
      pair_first_q <= sel_first_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < FeedWidth; port++) begin
      track_index_t slot;
      slot = track_index_t'(GroupTracks * feed_group_q + FeedWidth * feed_step_q + port);
      sel_index_q[port] <= link_index[slot];
      sel_pt_q[port] <= link_valid[slot] && charged_hadron[slot] ? store.trk[slot].pt : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned cluster = 0; cluster < CAP_HAD; cluster++) begin
      logic [PT_W:0] pair_sum;
      pair_sum = '0;
      for (int unsigned port = 0; port < FeedWidth; port++) begin
        if (sel_index_q[port] == had_index_t'(cluster)) begin
          pair_sum += (PT_W + 1)'(sel_pt_q[port]);
        end
      end
      pair_sum_q[cluster] <= pair_sum;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_valid_q) begin
      for (int unsigned cluster = 0; cluster < CAP_HAD; cluster++) begin
        sum_q[cluster] <= (pair_first_q ? '0 : sum_q[cluster]) + sum_t'(pair_sum_q[cluster]);
      end
    end
  end

  // Residuals
  always_ff @(posedge clk_i) begin
    if (step_q[StepResidual]) begin
      for (int unsigned cluster = 0; cluster < CAP_HAD; cluster++) begin
        residual_q[cluster] <= residual_t'({1'b0, store.had[cluster].et}) -
            residual_t'({1'b0, sum_q[cluster]});
        res_index_q[cluster] <= sum_q[cluster] >= sum_t'((RES_BINS - 1) << RES_SHIFT) ?
            res_index_t'(RES_BINS - 1) : res_index_t'(sum_q[cluster] >> RES_SHIFT);
        cluster_q[cluster] <= store.had[cluster];
      end
    end
  end

  // Thresholds
  always_ff @(posedge clk_i) begin
    if (step_q[StepThreshold]) begin
      for (int unsigned cluster = 0; cluster < CAP_HAD; cluster++) begin
        threshold_q[cluster] <= cfg_event.res_thr[res_index_q[cluster]];
      end
    end
  end

  // Neutral hadrons and charged shares
  always_comb begin
    for (int unsigned cluster = 0; cluster < CAP_HAD; cluster++) begin
      makes_neutral[cluster] = residual_q[cluster] > residual_t'({1'b0, threshold_q[cluster]});
      neutral_pt[cluster] = makes_neutral[cluster] ? bpf_pt_t'(residual_q[cluster]) : '0;
      if (!cluster_q[cluster].valid) begin
        share[cluster] = '0;
      end else if (makes_neutral[cluster]) begin
        share[cluster] = bpf_pt_t'(sum_q[cluster]);
      end else begin
        share[cluster] = cluster_q[cluster].et;
      end
    end
  end

  // Result
  always_ff @(posedge clk_i) begin
    if (step_q[StepResidual]) begin
      result_tag_q <= tag_q;
      for (int unsigned slot = 0; slot < CAP_TRACK; slot++) begin
        bpf_charged_t charged;
        charged = '0;
        if (store.trk[slot].valid) begin
          charged.valid = 1'b1;
          charged.core = store.trk[slot].core;
          charged.pid = muon_hit_q[slot] ? PID_MUON : em_hit_q[slot] ? PID_ELECTRON : PID_HADRON;
          charged.pt = store.trk[slot].pt;
          charged.eta = store.trk[slot].eta;
          charged.phi = store.trk[slot].phi;
          charged.z0 = store.trk[slot].z0;
          charged.charge = store.trk[slot].charge;
          charged.displaced = store.trk[slot].displaced;
        end
        result_q.trk[slot] <= charged;
      end
      for (int unsigned em = 0; em < CAP_EM; em++) begin
        bpf_neutral_t photon;
        photon = '0;
        if (store.em[em].valid && store.em[em].core && !absorbed[em]) begin
          photon.valid = 1'b1;
          photon.pid = PID_PHOTON;
          photon.pt = store.em[em].et;
          photon.eta = store.em[em].eta;
          photon.phi = store.em[em].phi;
        end
        result_q.neu[CAP_HAD+em] <= photon;
      end
    end
    if (step_q[StepNeutral]) begin
      for (int unsigned cluster = 0; cluster < CAP_HAD; cluster++) begin
        bpf_neutral_t neutral;
        neutral = '0;
        if (cluster_q[cluster].valid && cluster_q[cluster].core && makes_neutral[cluster]) begin
          neutral.valid = 1'b1;
          neutral.pid = PID_NEUTRAL;
          neutral.pt = neutral_pt[cluster];
          neutral.eta = cluster_q[cluster].eta;
          neutral.phi = cluster_q[cluster].phi;
        end
        result_q.neu[cluster] <= neutral;
        result_q.had_share[cluster] <= share[cluster];
      end
    end
  end

  // Handoff. The result is staged because the next event's result is complete before this
  // one's 66 clocks at the output are over.
  always_ff @(posedge clk_i) begin
    if (step_q[StepHandoff]) begin
      linked_q     <= result_q;
      linked_tag_q <= result_tag_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      linked_valid_q <= 1'b0;
    end else begin
      linked_valid_q <= step_q[StepHandoff];
    end
  end

  assign linked_o       = linked_q;
  assign linked_valid_o = linked_valid_q;
  assign linked_tag_o   = linked_tag_q;

  if (TRACKS < 1 || TRACKS > CAP_TRACK || HAD_CLUSTERS < 1 || HAD_CLUSTERS > CAP_HAD ||
      EM_CLUSTERS < 1 || EM_CLUSTERS > CAP_EM || MUONS < 1 || MUONS > CAP_MUON) begin : g_slot_check
    $error("bpf_link_stage: every slot count must be from 1 to its capacity");
  end

  // Schedule checks. The store and the tag of an event may be replaced 66 clocks after its link
  // strobe, so every read of them must come earlier.
  if (StepNeutral >= StepHandoff || StepNeutral >= SLOT_CLOCKS) begin : g_schedule_check
    $error("bpf_link_stage: the neutrals are formed too late");
  end

  `BPF_ASSERT(StoreWithLink,
              sched_i.link.pulse |-> store_valid_i && store_tag_i == sched_i.link.tag, clk_i,
              rst_ni)
  `BPF_ASSERT(LinkWithStore, store_valid_i |-> sched_i.link.pulse, clk_i, rst_ni)
  `BPF_ASSERT(LinkSpacing, sched_i.link.pulse |-> step_q[SLOT_CLOCKS-1:1] == '0, clk_i, rst_ni)
  `BPF_ASSERT(GroupATiming, group_done[0] == step_q[StepGroupA], clk_i, rst_ni)
  `BPF_ASSERT(GroupBTiming, group_done[1] == step_q[StepGroupB], clk_i, rst_ni)
  `BPF_ASSERT(MuemTiming, muem_done == step_q[StepMuem], clk_i, rst_ni)
  `BPF_ASSERT(SumsDone, step_q[StepResidual] |-> !feed_run_q && !sel_valid_q && !pair_valid_q,
              clk_i, rst_ni)
  `BPF_ASSERT(HandoffOnPu, linked_valid_o == sched_i.pu.pulse, clk_i, rst_ni)
  `BPF_ASSERT(HandoffTag, linked_valid_o |-> linked_tag_o == sched_i.pu.tag, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(HandoffKnown, linked_valid_o ? linked_o : '0, clk_i, rst_ni)

  for (genvar cluster = 0; cluster < CAP_HAD; cluster++) begin : g_energy
    `BPF_ASSERT(EnergyKept,
                step_q[StepNeutral] && cluster_q[cluster].valid |->
                {1'b0, share[cluster]} + {1'b0, neutral_pt[cluster]} == {1'b0, cluster_q[cluster].et},
                clk_i, rst_ni)
  end

endmodule
