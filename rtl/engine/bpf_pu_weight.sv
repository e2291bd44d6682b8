// Pile-up weighting of one region. At the start the vertex and the event's configuration are
// latched and every track is tested against its vertex window, the prompt or the displaced
// one. The 36 neutrals are then broadcast one per clock to 32 pair lanes, one per track
// slot, whose terms are summed in an adder tree and turned into a weight by bpf_pu_alpha. Only
// kept prompt tracks are neighbours. The candidates are assembled and handed to the sorter at a
// fixed offset from the start, stable until the next event's handoff.

`include "bpf_assert.svh"

module bpf_pu_weight
  import bpf_pkg::*;
#(
    // Pair lanes built. Fewer than CAP_TRACK is only for a reduced-size layout, where the tracks
    // above the last lane get no term.
    parameter int unsigned LANES = CAP_TRACK
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  bpf_cfg_t    [                 1:0] cfg_i,
    input  bpf_sched_t                         sched_i,
    input  bpf_linked_t                        linked_i,
    input  logic                               linked_valid_i,
    input  bpf_tag_t                           linked_tag_i,
    input  bpf_vertex_t                        vertex_i,
    input  logic                               vertex_valid_i,
    input  bpf_tag_t                           vertex_tag_i,
    output bpf_cand_t   [NUM_REGION_CANDS-1:0] cands_o,
    output logic                               cands_valid_o,
    output bpf_tag_t                           cands_tag_o
);

  localparam int unsigned NumSlots = CAP_TRACK;
  localparam int unsigned NumLanes = LANES;
  localparam int unsigned NumNeutrals = NUM_NEUTRALS;
  localparam int unsigned IndexW = $clog2(NumNeutrals);
  localparam int unsigned BinW = $clog2(PU_ETA_BINS);
  localparam int unsigned PtSatW = $clog2(PU_PT_SAT + 1);
  localparam int unsigned PtLengthW = $clog2(PtSatW + 1);
  localparam int unsigned MantissaW = 13;
  localparam int unsigned LengthW = 5;
  localparam int unsigned SquareW = 2 * PtSatW;
  localparam int unsigned TermW = PU_SUM_W - $clog2(NumSlots);
  localparam int unsigned ZW = Z0_W + 2;
  localparam int unsigned CountW = 7;

  // Pipeline depths from the broadcast register to each result
  localparam int unsigned LaneStages = 4;
  localparam int unsigned TreeStages = $clog2(NumLanes);
  localparam int unsigned AlphaStages = 10;
  localparam int unsigned SumDelay = LaneStages + TreeStages;
  localparam int unsigned WeightDelay = SumDelay + AlphaStages;

  // Clock of the event, counted from the start, at which the candidates are copied out. The
  // last neutral is broadcast at 36 and written back two stages after its weight.
  localparam int unsigned LastWrite = NumNeutrals + WeightDelay + 2;
  localparam int unsigned CopyCount = T_SORT - T_PU - 1;

  if (LastWrite > CopyCount) begin : g_latency_check
    $error("pile-up pipeline too long for the handoff at T_SORT");
  end

  if (NumLanes < 2 || NumLanes > NumSlots || (NumLanes & (NumLanes - 1)) != 0) begin : g_lane_check
    $error("bpf_pu_weight: LANES must be a power of two from 2 to CAP_TRACK");
  end

  // Event control
  logic              running_q;
  logic [CountW-1:0] count_q;
  logic              start;
  logic              issue;
  logic [IndexW-1:0] issue_index;
  logic              copy;

  assign start = linked_valid_i;
  assign copy = running_q && count_q == CountW'(CopyCount);
  assign issue = start || (running_q && count_q < CountW'(NumNeutrals) && count_q != '0);
  assign issue_index = start ? '0 : IndexW'(count_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      count_q   <= '0;
    end else if (start) begin
      running_q <= 1'b1;
      count_q   <= CountW'(1);
    end else if (copy) begin
      running_q <= 1'b0;
      count_q   <= '0;
    end else if (running_q) begin
      count_q <= count_q + CountW'(1);
    end
  end

  // Vertex, held from its pulse
  logic     vertex_held_q;
  logic     vertex_valid_q;
  bpf_z0_t  vertex_z_q;
  logic     vertex_frac_q;
  bpf_tag_t vertex_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vertex_held_q <= 1'b0;
    end else if (vertex_valid_i) begin
      vertex_held_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (vertex_valid_i) begin
      vertex_valid_q <= vertex_i.valid;
      vertex_z_q     <= vertex_i.z;
      vertex_frac_q  <= vertex_i.frac;
      vertex_tag_q   <= vertex_tag_i;
    end
  end

  // Event state latched at the start
  bpf_tag_t                                     tag_q;
  logic                                         vertex_ok_q;
  logic signed [         ZW-1:0]                prompt_low_q;
  logic signed [         ZW-1:0]                prompt_high_q;
  logic signed [         ZW-1:0]                displaced_low_q;
  logic signed [         ZW-1:0]                displaced_high_q;
  bpf_pt_t                                      pt_min_q;
  logic        [PU_ETA_BINS-1:0][  ALPHA_W-1:0] median_q;
  logic        [PU_ETA_BINS-1:0][         15:0] invrms_q;
  logic        [   NumSlots-1:0][   PtSatW-1:0] track_norm_q;
  logic        [   NumSlots-1:0][PtLengthW-1:0] track_p_length_q;

  always_ff @(posedge clk_i) begin
    if (start) begin
      logic signed [ZW-1:0] z;
      logic signed [ZW-1:0] prompt_cut;
      logic signed [ZW-1:0] displaced_cut;

      z = ZW'(vertex_z_q);
      prompt_cut = signed'(ZW'(cfg_i[linked_tag_i.epoch].pu_zcut));
      displaced_cut = signed'(ZW'(cfg_i[linked_tag_i.epoch].disp_zcut));
      tag_q            <= linked_tag_i;
      vertex_ok_q      <= vertex_held_q && vertex_valid_q;
      prompt_low_q     <= z + signed'(ZW'(vertex_frac_q)) - prompt_cut;
      prompt_high_q    <= z + prompt_cut;
      displaced_low_q  <= z + signed'(ZW'(vertex_frac_q)) - displaced_cut;
      displaced_high_q <= z + displaced_cut;
      pt_min_q         <= cfg_i[linked_tag_i.epoch].neutral_pt_min;
      median_q         <= cfg_i[linked_tag_i.epoch].pu_median;
      invrms_q         <= cfg_i[linked_tag_i.epoch].pu_invrms;
      for (int unsigned lane = 0; lane < NumSlots; lane++) begin
        logic [   PtSatW-1:0] p;
        logic [PtLengthW-1:0] length;

        if (linked_i.trk[lane].pt > bpf_pt_t'(PU_PT_SAT)) begin
          p = PtSatW'(PU_PT_SAT);
        end else begin
          p = PtSatW'(linked_i.trk[lane].pt);
        end
        length = '0;
        for (int unsigned position = 0; position < PtSatW; position++) begin
          if (p[position]) length = PtLengthW'(position + 1);
        end
        track_norm_q[lane]     <= p << (PtLengthW'(PtSatW) - length);
        track_p_length_q[lane] <= length;
      end
    end
  end

  // Vertex window, neighbour enable and the mantissa R and bit length c of P2 per track, ready on
  // the second clock of the event. The square of the normalized p has the same rounding as P2,
  // and its top bit is known from p alone (2896^2 < 2^23 <= 2897^2), so the rounding constant
  // enters the product.
  localparam int unsigned SquareHalf = 2897;

  logic [NumSlots-1:0]                kept_q;
  logic [NumSlots-1:0]                neighbour_q;
  logic [NumSlots-1:0][MantissaW-1:0] track_mantissa_q;
  logic [NumSlots-1:0][  LengthW-1:0] track_length_q;

  always_ff @(posedge clk_i) begin
    if (running_q && count_q == CountW'(1)) begin
      for (int unsigned lane = 0; lane < NumSlots; lane++) begin
        logic signed [     ZW-1:0] z0;
        logic signed [     ZW-1:0] low;
        logic signed [     ZW-1:0] high;
        logic                      kept;
        logic                      upper;
        logic        [SquareW-1:0] square;

        z0 = ZW'(linked_i.trk[lane].z0);
        low = linked_i.trk[lane].displaced ? displaced_low_q : prompt_low_q;
        high = linked_i.trk[lane].displaced ? displaced_high_q : prompt_high_q;
        kept = vertex_ok_q && linked_i.trk[lane].valid && z0 >= low && z0 <= high;
        upper = track_norm_q[lane] >= PtSatW'(SquareHalf);
        square = SquareW'(track_norm_q[lane]) * SquareW'(track_norm_q[lane]) +
            (upper ? SquareW'(1) << (SquareW - MantissaW - 1) :
                     SquareW'(1) << (SquareW - MantissaW - 2));
        kept_q[lane]      <= kept;
        neighbour_q[lane] <= kept && !linked_i.trk[lane].displaced;
        if (upper) begin
          track_mantissa_q[lane] <= MantissaW'(square >> (SquareW - MantissaW));
          track_length_q[lane]   <= LengthW'(2 * track_p_length_q[lane]);
        end else begin
          track_mantissa_q[lane] <= MantissaW'(square >> (SquareW - MantissaW - 1));
          track_length_q[lane]   <= LengthW'(2 * track_p_length_q[lane] - 1);
        end
      end
    end
  end

  // Neutral broadcast
  logic                  bcast_valid_q;
  bpf_eta_t              bcast_eta_q;
  bpf_phi_t              bcast_phi_q;
  logic     [IndexW-1:0] bcast_index_q;
  logic     [  BinW-1:0] bcast_bin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bcast_valid_q <= 1'b0;
    end else begin
      bcast_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    bpf_eta_t             eta;
    logic     [ETA_W-1:0] magnitude;

    eta = linked_i.neu[issue_index].eta;
    magnitude = eta[ETA_W-1] ? ETA_W'(-eta) : ETA_W'(eta);
    bcast_eta_q   <= eta;
    bcast_phi_q   <= linked_i.neu[issue_index].phi;
    bcast_index_q <= issue_index;
    if ((magnitude >> PU_ETA_SHIFT) >= ETA_W'(PU_ETA_BINS - 1)) begin
      bcast_bin_q <= BinW'(PU_ETA_BINS - 1);
    end else begin
      bcast_bin_q <= BinW'(magnitude >> PU_ETA_SHIFT);
    end
  end

  // Pair lanes
  logic [NumLanes-1:0]            term_valid;
  logic [NumLanes-1:0][TermW-1:0] term;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    bpf_pu_lane #(
        .MANTISSA_W(MantissaW),
        .LENGTH_W  (LengthW),
        .TERM_W    (TermW)
    ) u_lane (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .neutral_valid_i  (bcast_valid_q),
        .neutral_eta_i    (bcast_eta_q),
        .neutral_phi_i    (bcast_phi_q),
        .track_eta_i      (linked_i.trk[lane].eta),
        .track_phi_i      (linked_i.trk[lane].phi),
        .track_neighbour_i(neighbour_q[lane]),
        .track_mantissa_i (track_mantissa_q[lane]),
        .track_length_i   (track_length_q[lane]),
        .term_valid_o     (term_valid[lane]),
        .term_o           (term[lane])
    );
  end

  // Adder tree, one level per stage. Node k adds nodes 2k+1 and 2k+2, and the lane terms are
  // the leaves below the last internal node.
  localparam int unsigned NumNodes = NumLanes - 1;

  logic [NumNodes-1:0][PU_SUM_W-1:0] node_q;

  function automatic logic [PU_SUM_W-1:0] tree_input(input logic [NumNodes-1:0][PU_SUM_W-1:0] nodes,
                                                     input logic [NumLanes-1:0][TermW-1:0] leaves,
                                                     input int unsigned position);
    logic [PU_SUM_W-1:0] value;
    if (position >= NumNodes) begin
      value = PU_SUM_W'(leaves[position-NumNodes]);
    end else begin
      value = nodes[position];
    end
    return value;
  endfunction

  always_ff @(posedge clk_i) begin
    for (int unsigned node = 0; node < NumNodes; node++) begin
      node_q[node] <= tree_input(node_q, term, 2 * node + 1) +
          tree_input(node_q, term, 2 * node + 2);
    end
  end

  // Delay lines for the neutral index and eta bin
  logic [WeightDelay:1]             delay_valid_q;
  logic [WeightDelay:1][IndexW-1:0] delay_index_q;
  logic [   SumDelay:1][  BinW-1:0] delay_bin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_valid_q <= '0;
    end else begin
      delay_valid_q <= {delay_valid_q[WeightDelay-1:1], bcast_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    delay_index_q <= {delay_index_q[WeightDelay-1:1], bcast_index_q};
    delay_bin_q   <= {delay_bin_q[SumDelay-1:1], bcast_bin_q};
  end

  // Weight
  logic                weight_valid;
  logic [WEIGHT_W-1:0] weight;

  bpf_pu_alpha u_alpha (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sum_valid_i   (delay_valid_q[SumDelay]),
      .sum_i         (node_q[0]),
      .bin_i         (delay_bin_q[SumDelay]),
      .median_i      (median_q),
      .invrms_i      (invrms_q),
      .weight_valid_o(weight_valid),
      .weight_o      (weight)
  );

  // Weighted pT
  localparam int unsigned ScaledPtW = PT_W + WEIGHT_W;

  logic                   scaled_valid_q;
  logic    [  IndexW-1:0] scaled_index_q;
  logic    [WEIGHT_W-1:0] scaled_weight_q;
  bpf_pt_t                scaled_pt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scaled_valid_q <= 1'b0;
    end else begin
      scaled_valid_q <= weight_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    logic [ WEIGHT_W-1:0] weight_used;
    logic [ScaledPtW-1:0] product;

    weight_used = vertex_ok_q ? weight : WEIGHT_W'(WEIGHT_ONE);
    product = ScaledPtW'(linked_i.neu[delay_index_q[WeightDelay]].pt) * ScaledPtW'(weight_used);
    scaled_index_q  <= delay_index_q[WeightDelay];
    scaled_weight_q <= weight_used;
    scaled_pt_q     <= PT_W'(product >> 8);
  end

  // Neutral results, kept until the copy
  logic    [NumNeutrals-1:0]               neutral_keep_q;
  bpf_pt_t [NumNeutrals-1:0]               neutral_pt_q;
  logic    [NumNeutrals-1:0][WEIGHT_W-1:0] neutral_weight_q;

  always_ff @(posedge clk_i) begin
    if (scaled_valid_q) begin
      neutral_keep_q[scaled_index_q] <= linked_i.neu[scaled_index_q].valid &&
          scaled_pt_q != '0 && scaled_pt_q >= pt_min_q;
      neutral_pt_q[scaled_index_q] <= scaled_pt_q;
      neutral_weight_q[scaled_index_q] <= scaled_weight_q;
    end
  end

  // Candidate assembly and handoff
  always_ff @(posedge clk_i) begin
    if (copy) begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        cands_o[slot] <= '0;
        if (kept_q[slot] && linked_i.trk[slot].core) begin
          cands_o[slot] <= '{
              valid: 1'b1,
              pt: linked_i.trk[slot].pt,
              eta: linked_i.trk[slot].eta,
              phi: linked_i.trk[slot].phi,
              pid: linked_i.trk[slot].pid,
              z0: linked_i.trk[slot].z0,
              weight: WEIGHT_W'(WEIGHT_ONE),
              charge: linked_i.trk[slot].charge,
              displaced: linked_i.trk[slot].displaced,
              reserved: '0
          };
        end
      end
      for (int unsigned index = 0; index < NumNeutrals; index++) begin
        cands_o[NumSlots+index] <= '0;
        if (neutral_keep_q[index]) begin
          cands_o[NumSlots+index] <= '{
              valid: 1'b1,
              pt: neutral_pt_q[index],
              eta: linked_i.neu[index].eta,
              phi: linked_i.neu[index].phi,
              pid: linked_i.neu[index].pid,
              z0: '0,
              weight: neutral_weight_q[index],
              charge: 1'b0,
              displaced: 1'b0,
              reserved: '0
          };
        end
      end
      cands_tag_o <= tag_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cands_valid_o <= 1'b0;
    end else begin
      cands_valid_o <= copy;
    end
  end

  // The schedule is read by the assertions only, and the vertex sum is not needed here
  logic unused_inputs;
  assign unused_inputs = ^{sched_i, vertex_i.sum_pt};

  // Handshakes and invariants
  `BPF_ASSERT(StartOnStrobe, linked_valid_i == sched_i.pu.pulse, clk_i, rst_ni)
  `BPF_ASSERT(StartTagMatches, linked_valid_i |-> linked_tag_i == sched_i.pu.tag, clk_i, rst_ni)
  `BPF_ASSERT(VertexTagMatches, linked_valid_i && vertex_held_q |-> vertex_tag_q == linked_tag_i,
              clk_i, rst_ni)
  `BPF_ASSERT(StartSpacing, linked_valid_i |-> !running_q, clk_i, rst_ni)
  `BPF_ASSERT(HandoffOnStrobe,
              cands_valid_o |-> sched_i.sort.pulse && sched_i.sort.tag == cands_tag_o, clk_i,
              rst_ni)
  `BPF_ASSERT(TermsAligned, term_valid == {NumLanes{delay_valid_q[LaneStages]}}, clk_i, rst_ni)
  `BPF_ASSERT(WeightAligned, weight_valid == delay_valid_q[WeightDelay], clk_i, rst_ni)
  `BPF_ASSERT(CandsKnown, cands_valid_o |-> !$isunknown(cands_o) && !$isunknown(cands_tag_o),
              clk_i, rst_ni)
  `BPF_ASSERT(LinkedKnown, linked_valid_i |-> !$isunknown(linked_i) && !$isunknown(linked_tag_i),
              clk_i, rst_ni)

  // The neighbour enables are written on the second clock and the linked event is held until
  // the next start, so they can be compared with the flags from the third clock to the copy.
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_neighbour_check
    `BPF_ASSERT(
        DisplacedNoNeighbour,
        running_q && count_q > CountW'(1) && linked_i.trk[lane].displaced |-> !neighbour_q[lane],
        clk_i, rst_ni)
  end

  for (genvar slot = 0; slot < NUM_REGION_CANDS; slot++) begin : g_displaced_check
    `BPF_ASSERT(DisplacedCharged,
                cands_valid_o && cands_o[slot].displaced |->
                cands_o[slot].valid && cands_o[slot].pid inside {PID_HADRON, PID_ELECTRON, PID_MUON},
                clk_i, rst_ni)
  end

  for (genvar index = 0; index < NumNeutrals; index++) begin : g_neutral_check
    localparam bpf_pid_e Expected = index < CAP_HAD ? PID_NEUTRAL : PID_PHOTON;
    `BPF_ASSERT(NeutralPid,
                linked_valid_i && linked_i.neu[index].valid |-> linked_i.neu[index].pid == Expected,
                clk_i, rst_ni)
  end

endmodule
