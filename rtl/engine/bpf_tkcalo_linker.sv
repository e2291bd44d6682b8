// Track to hadronic cluster linking of one region.
// Sixteen pair lanes each hold one track while the 24 hadronic clusters stream past, one per
// clock, then the lanes take the other 16 tracks and the clusters stream again (48 clocks). Each
// lane keeps the closest cluster within the limit, ties going to the lower input position, and
// the result of a group is final six clocks after its last cluster entered.

`include "bpf_assert.svh"

module bpf_tkcalo_linker
  import bpf_pkg::*;
#(
    parameter int unsigned LIMIT_SQ_W = 10,
    parameter int unsigned DR2_W = 11
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            start_i,
    input  bpf_trk_t  [ CAP_TRACK-1:0]                      trk_i,
    input  bpf_calo_t [   CAP_HAD-1:0]                      had_i,
    input  logic      [LIMIT_SQ_W-1:0]                      limit_sq_i,
    output logic      [ CAP_TRACK-1:0]                      link_valid_o,
    output logic      [ CAP_TRACK-1:0][$clog2(CAP_HAD)-1:0] link_index_o,
    output logic      [           1:0]                      group_done_o
);

  localparam int unsigned Lanes = CAP_TRACK / 2;
  localparam int unsigned IndexW = $clog2(CAP_HAD);

  typedef logic [IndexW-1:0] index_t;

  // Stream control
  logic                            run_q;
  logic                            group_q;
  index_t                          cluster_q;

  // Pair inputs
  logic                            in_valid_q;
  logic                            in_first_q;
  logic                            in_last_q;
  index_t                          in_index_q;
  bpf_src_t                        in_src_q;
  logic                            in_cluster_valid_q;
  bpf_eta_t                        in_cluster_eta_q;
  bpf_phi_t                        in_cluster_phi_q;
  logic     [Lanes-1:0]            in_track_valid_q;
  bpf_eta_t [Lanes-1:0]            in_track_eta_q;
  bpf_phi_t [Lanes-1:0]            in_track_phi_q;

  // Closest clusters
  logic                            update;
  logic                            update_last;
  logic                            match_busy;
  logic     [Lanes-1:0]            match_valid;
  index_t   [Lanes-1:0]            match_index;
  // The distances of the closest clusters are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [Lanes-1:0][DR2_W-1:0] match_dr2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            result_group_q;

  // Stream control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q     <= 1'b0;
      group_q   <= 1'b0;
      cluster_q <= '0;
    end else if (start_i) begin
      run_q     <= 1'b1;
      group_q   <= 1'b0;
      cluster_q <= '0;
    end else if (run_q) begin
      if (cluster_q == index_t'(CAP_HAD - 1)) begin
        cluster_q <= '0;
        group_q   <= 1'b1;
        run_q     <= !group_q;
      end else begin
        cluster_q <= cluster_q + 1'b1;
      end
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
      in_first_q <= run_q && cluster_q == '0;
      in_last_q  <= run_q && cluster_q == index_t'(CAP_HAD - 1);
    end
  end

  always_ff @(posedge clk_i) begin
    in_index_q         <= cluster_q;
    in_src_q           <= had_i[cluster_q].src;
    in_cluster_valid_q <= had_i[cluster_q].valid;
    in_cluster_eta_q   <= had_i[cluster_q].eta;
    in_cluster_phi_q   <= had_i[cluster_q].phi;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      in_track_valid_q[lane] <= trk_i[Lanes*group_q+lane].valid;
      in_track_eta_q[lane]   <= trk_i[Lanes*group_q+lane].eta;
      in_track_phi_q[lane]   <= trk_i[Lanes*group_q+lane].phi;
    end
  end

  // Closest cluster per track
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
      .stream_valid_i(in_cluster_valid_q),
      .stream_eta_i  (in_cluster_eta_q),
      .stream_phi_i  (in_cluster_phi_q),
      .lane_valid_i  (in_track_valid_q),
      .lane_eta_i    (in_track_eta_q),
      .lane_phi_i    (in_track_phi_q),
      .limit_sq_i    ({Lanes{limit_sq_i}}),
      .update_o      (update),
      .last_o        (update_last),
      .busy_o        (match_busy),
      .match_valid_o (match_valid),
      .match_index_o (match_index),
      .match_dr2_o   (match_dr2)
  );

  // Results of a group. The groups finish in order, so one flag tells which one is done.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_group_q <= 1'b0;
    end else if (start_i) begin
      result_group_q <= 1'b0;
    end else if (update && update_last) begin
      result_group_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (update && update_last) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        link_valid_o[Lanes*result_group_q+lane] <= match_valid[lane];
        link_index_o[Lanes*result_group_q+lane] <= match_valid[lane] ? match_index[lane] : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_done_o <= '0;
    end else begin
      group_done_o <= {
        update && update_last && result_group_q, update && update_last && !result_group_q
      };
    end
  end

  `BPF_ASSERT(StartWhenIdle, start_i |-> !run_q && !in_valid_q && !match_busy, clk_i, rst_ni)
  `BPF_ASSERT(IndexInRange, in_valid_q |-> in_index_q < index_t'(CAP_HAD), clk_i, rst_ni)
  `BPF_ASSERT(GroupsInOrder, group_done_o[1] |-> group_q && !run_q, clk_i, rst_ni)
  `BPF_ASSERT(GroupWithStream, update && update_last |-> result_group_q == !run_q, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(LinksKnown,
                    group_done_o[0] ? {link_valid_o[Lanes-1:0], link_index_o[Lanes-1:0]} : '0,
                    clk_i, rst_ni)

endmodule
