// Muon and EM cluster to track assignment of one region.
// Sixteen pair lanes hold the four muons and the twelve EM clusters, and the 32 tracks stream
// past them, one per clock. Each lane keeps the closest track within its limit, ties going to
// the lower input position, and the assignments are final six clocks after the last track.

`include "bpf_assert.svh"

module bpf_muem_linker
  import bpf_pkg::*;
#(
    parameter int unsigned LIMIT_SQ_W = 10,
    parameter int unsigned DR2_W = 11
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              start_i,
    input  bpf_trk_t  [ CAP_TRACK-1:0]                        trk_i,
    input  bpf_calo_t [    CAP_EM-1:0]                        em_i,
    input  bpf_mu_t   [  CAP_MUON-1:0]                        mu_i,
    input  logic      [LIMIT_SQ_W-1:0]                        limit_em_sq_i,
    input  logic      [LIMIT_SQ_W-1:0]                        limit_mu_sq_i,
    output logic      [  CAP_MUON-1:0]                        mu_valid_o,
    output logic      [  CAP_MUON-1:0][$clog2(CAP_TRACK)-1:0] mu_track_o,
    output logic      [    CAP_EM-1:0]                        em_valid_o,
    output logic      [    CAP_EM-1:0][$clog2(CAP_TRACK)-1:0] em_track_o,
    output logic      [    CAP_EM-1:0][            DR2_W-1:0] em_dr2_o,
    output logic                                              done_o
);

  localparam int unsigned Lanes = CAP_MUON + CAP_EM;
  localparam int unsigned IndexW = $clog2(CAP_TRACK);
  localparam int unsigned Dr2W = DR2_W;
  localparam int unsigned Depth = 3;

  typedef logic [IndexW-1:0] index_t;
  typedef logic [Dr2W-1:0] dr2_t;

  // Stream control
  logic                            run_q;
  index_t                          track_q;

  // Pair inputs
  logic                            in_valid_q;
  logic                            in_first_q;
  logic                            in_last_q;
  index_t                          in_index_q;
  bpf_src_t                        in_src_q;
  logic                            in_track_valid_q;
  bpf_eta_t                        in_track_eta_q;
  bpf_phi_t                        in_track_phi_q;
  logic     [Lanes-1:0]            in_object_valid_q;
  bpf_eta_t [Lanes-1:0]            in_object_eta_q;
  bpf_phi_t [Lanes-1:0]            in_object_phi_q;

  // Side band beside the distance pipelines
  logic     [Depth-1:0]            side_valid_q;
  logic     [Depth-1:0]            side_first_q;
  logic     [Depth-1:0]            side_last_q;
  index_t   [Depth-1:0]            side_index_q;
  bpf_src_t [Depth-1:0]            side_src_q;
  logic     [Depth-1:0][Lanes-1:0] side_pair_q;

  // Lane distances and closest tracks
  logic     [Lanes-1:0]            lane_valid;
  dr2_t     [Lanes-1:0]            lane_dr2;
  logic     [Lanes-1:0]            best_valid_q;
  dr2_t     [Lanes-1:0]            best_dr2_q;
  bpf_src_t [Lanes-1:0]            best_src_q;
  index_t   [Lanes-1:0]            best_index_q;
  logic     [Lanes-1:0]            next_valid;
  dr2_t     [Lanes-1:0]            next_dr2;
  bpf_src_t [Lanes-1:0]            next_src;
  index_t   [Lanes-1:0]            next_index;
  logic     [Lanes-1:0]            result_valid_q;
  index_t   [Lanes-1:0]            result_index_q;
  dr2_t     [Lanes-1:0]            result_dr2_q;

  logic                            update;
  logic                            update_first;
  logic                            update_last;

  // Stream control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q   <= 1'b0;
      track_q <= '0;
    end else if (start_i) begin
      run_q   <= 1'b1;
      track_q <= '0;
    end else if (run_q) begin
      track_q <= track_q + 1'b1;
      run_q   <= track_q != index_t'(CAP_TRACK - 1);
    end
  end

  // Pair inputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_first_q <= 1'b0;
      in_last_q  <= 1'b0;
    end else begin
      in_valid_q <= run_q;
      in_first_q <= run_q && track_q == '0;
      in_last_q  <= run_q && track_q == index_t'(CAP_TRACK - 1);
    end
  end

  always_ff @(posedge clk_i) begin
    in_index_q       <= track_q;
    in_src_q         <= trk_i[track_q].src;
    in_track_valid_q <= trk_i[track_q].valid;
    in_track_eta_q   <= trk_i[track_q].eta;
    in_track_phi_q   <= trk_i[track_q].phi;
    for (int unsigned muon = 0; muon < CAP_MUON; muon++) begin
      in_object_valid_q[muon] <= mu_i[muon].valid;
      in_object_eta_q[muon]   <= mu_i[muon].eta;
      in_object_phi_q[muon]   <= mu_i[muon].phi;
    end
    for (int unsigned em = 0; em < CAP_EM; em++) begin
      in_object_valid_q[CAP_MUON+em] <= em_i[em].valid;
      in_object_eta_q[CAP_MUON+em]   <= em_i[em].eta;
      in_object_phi_q[CAP_MUON+em]   <= em_i[em].phi;
    end
  end

  // Distances
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    bpf_link_dr2 #(
        .DR2_W(Dr2W)
    ) u_dr2 (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(in_valid_q),
        .eta_a_i(in_object_eta_q[lane]),
        .phi_a_i(in_object_phi_q[lane]),
        .eta_b_i(in_track_eta_q),
        .phi_b_i(in_track_phi_q),
        .valid_o(lane_valid[lane]),
        .dr2_o  (lane_dr2[lane])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_valid_q <= '0;
      side_first_q <= '0;
      side_last_q  <= '0;
    end else begin
      side_valid_q <= {side_valid_q[Depth-2:0], in_valid_q};
      side_first_q <= {side_first_q[Depth-2:0], in_first_q};
      side_last_q  <= {side_last_q[Depth-2:0], in_last_q};
    end
  end

  always_ff @(posedge clk_i) begin
    side_index_q <= {side_index_q[Depth-2:0], in_index_q};
    side_src_q   <= {side_src_q[Depth-2:0], in_src_q};
    side_pair_q  <= {side_pair_q[Depth-2:0], in_object_valid_q & {Lanes{in_track_valid_q}}};
  end

  assign update       = side_valid_q[Depth-1];
  assign update_first = side_first_q[Depth-1];
  assign update_last  = side_last_q[Depth-1];

  // Closest track per lane
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      logic [LIMIT_SQ_W-1:0] limit_sq;
      logic in_reach;
      logic closer;
      limit_sq = lane < CAP_MUON ? limit_mu_sq_i : limit_em_sq_i;
      in_reach = side_pair_q[Depth-1][lane] && lane_dr2[lane] <= dr2_t'(limit_sq);
      closer = !best_valid_q[lane] || lane_dr2[lane] < best_dr2_q[lane] ||
          (lane_dr2[lane] == best_dr2_q[lane] && side_src_q[Depth-1] < best_src_q[lane]);
      if (in_reach && (update_first || closer)) begin
        next_valid[lane] = 1'b1;
        next_dr2[lane]   = lane_dr2[lane];
        next_src[lane]   = side_src_q[Depth-1];
        next_index[lane] = side_index_q[Depth-1];
      end else begin
        next_valid[lane] = best_valid_q[lane] && !update_first;
        next_dr2[lane]   = best_dr2_q[lane];
        next_src[lane]   = best_src_q[lane];
        next_index[lane] = best_index_q[lane];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_valid_q <= '0;
    end else if (update) begin
      best_valid_q <= next_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (update) begin
      best_dr2_q   <= next_dr2;
      best_src_q   <= next_src;
      best_index_q <= next_index;
    end
  end

  // Results
  always_ff @(posedge clk_i) begin
    if (update && update_last) begin
      result_valid_q <= next_valid;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        result_index_q[lane] <= next_valid[lane] ? next_index[lane] : '0;
        result_dr2_q[lane]   <= next_valid[lane] ? next_dr2[lane] : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
    end else begin
      done_o <= update && update_last;
    end
  end

  always_comb begin
    for (int unsigned muon = 0; muon < CAP_MUON; muon++) begin
      mu_valid_o[muon] = result_valid_q[muon];
      mu_track_o[muon] = result_index_q[muon];
    end
    for (int unsigned em = 0; em < CAP_EM; em++) begin
      em_valid_o[em] = result_valid_q[CAP_MUON+em];
      em_track_o[em] = result_index_q[CAP_MUON+em];
      em_dr2_o[em]   = result_dr2_q[CAP_MUON+em];
    end
  end

  `BPF_ASSERT(StartWhenIdle, start_i |-> !run_q && !in_valid_q && side_valid_q == '0, clk_i, rst_ni)
  `BPF_ASSERT(LanesInStep, lane_valid == {Lanes{update}}, clk_i, rst_ni)
  `BPF_ASSERT(
      LimitsInRange,
      update |-> limit_em_sq_i <= LIMIT_SQ_W'(LINK_LIMIT_MAX * LINK_LIMIT_MAX) && limit_mu_sq_i <= LIMIT_SQ_W'(LINK_LIMIT_MAX * LINK_LIMIT_MAX),
      clk_i, rst_ni)
  `BPF_ASSERT(DoneAfterStream, done_o |-> !run_q && !in_valid_q, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(ResultsKnown, done_o ? {result_valid_q, result_index_q, result_dr2_q} : '0,
                    clk_i, rst_ni)

endmodule
