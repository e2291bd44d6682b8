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

  typedef logic [IndexW-1:0] index_t;
  typedef logic [DR2_W-1:0] dr2_t;
  typedef logic [LIMIT_SQ_W-1:0] limit_sq_t;

  // Stream control
  logic                  run_q;
  index_t                track_q;

  // Pair inputs
  logic                  in_valid_q;
  logic                  in_first_q;
  logic                  in_last_q;
  index_t                in_index_q;
  bpf_src_t              in_src_q;
  logic                  in_track_valid_q;
  bpf_eta_t              in_track_eta_q;
  bpf_phi_t              in_track_phi_q;
  logic      [Lanes-1:0] in_object_valid_q;
  bpf_eta_t  [Lanes-1:0] in_object_eta_q;
  bpf_phi_t  [Lanes-1:0] in_object_phi_q;
  limit_sq_t [Lanes-1:0] lane_limit_sq;

  // Closest tracks
  logic                  update;
  logic                  update_last;
  logic                  match_busy;
  logic      [Lanes-1:0] match_valid;
  index_t    [Lanes-1:0] match_index;
  dr2_t      [Lanes-1:0] match_dr2;
  logic      [Lanes-1:0] result_valid_q;
  index_t    [Lanes-1:0] result_index_q;
  dr2_t      [Lanes-1:0] result_dr2_q;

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

  // Closest track per muon and EM cluster
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      lane_limit_sq[lane] = lane < CAP_MUON ? limit_mu_sq_i : limit_em_sq_i;
    end
  end

  bpf_closest_match #(
      .LANES     (Lanes),
      .INDEX_W   (IndexW),
      .LIMIT_SQ_W(LIMIT_SQ_W),
      .DR2_W     (DR2_W)
  ) u_match (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .step_i        (in_valid_q),
      .first_i       (in_first_q),
      .last_i        (in_last_q),
      .index_i       (in_index_q),
      .src_i         (in_src_q),
      .stream_valid_i(in_track_valid_q),
      .stream_eta_i  (in_track_eta_q),
      .stream_phi_i  (in_track_phi_q),
      .lane_valid_i  (in_object_valid_q),
      .lane_eta_i    (in_object_eta_q),
      .lane_phi_i    (in_object_phi_q),
      .limit_sq_i    (lane_limit_sq),
      .update_o      (update),
      .last_o        (update_last),
      .busy_o        (match_busy),
      .match_valid_o (match_valid),
      .match_index_o (match_index),
      .match_dr2_o   (match_dr2)
  );

  // Results
  always_ff @(posedge clk_i) begin
    if (update && update_last) begin
      result_valid_q <= match_valid;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        result_index_q[lane] <= match_valid[lane] ? match_index[lane] : '0;
        result_dr2_q[lane]   <= match_valid[lane] ? match_dr2[lane] : '0;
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

  `BPF_ASSERT(StartWhenIdle, start_i |-> !run_q && !in_valid_q && !match_busy, clk_i, rst_ni)
  `BPF_ASSERT(DoneAfterStream, done_o |-> !run_q && !in_valid_q, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(ResultsKnown, done_o ? {result_valid_q, result_index_q, result_dr2_q} : '0,
                    clk_i, rst_ni)

endmodule
