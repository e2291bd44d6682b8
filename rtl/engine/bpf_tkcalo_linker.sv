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
  localparam int unsigned Dr2W = DR2_W;
  localparam int unsigned Depth = 3;

  typedef logic [IndexW-1:0] index_t;
  typedef logic [Dr2W-1:0] dr2_t;

  // Stream control
  logic                            run_q;
  logic                            group_q;
  index_t                          cluster_q;

  // Pair inputs
  logic                            in_valid_q;
  logic                            in_first_q;
  logic                            in_last_q;
  logic                            in_group_q;
  index_t                          in_index_q;
  bpf_src_t                        in_src_q;
  logic                            in_cluster_valid_q;
  bpf_eta_t                        in_cluster_eta_q;
  bpf_phi_t                        in_cluster_phi_q;
  logic     [Lanes-1:0]            in_track_valid_q;
  bpf_eta_t [Lanes-1:0]            in_track_eta_q;
  bpf_phi_t [Lanes-1:0]            in_track_phi_q;

  // Side band beside the distance pipelines
  logic     [Depth-1:0]            side_valid_q;
  logic     [Depth-1:0]            side_first_q;
  logic     [Depth-1:0]            side_last_q;
  logic     [Depth-1:0]            side_group_q;
  index_t   [Depth-1:0]            side_index_q;
  bpf_src_t [Depth-1:0]            side_src_q;
  logic     [Depth-1:0][Lanes-1:0] side_pair_q;

  // Lane distances and best clusters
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

  logic                            update;
  logic                            update_first;
  logic                            update_last;
  logic                            update_group;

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
      in_group_q <= 1'b0;
    end else begin
      in_valid_q <= run_q;
      in_first_q <= run_q && cluster_q == '0;
      in_last_q  <= run_q && cluster_q == index_t'(CAP_HAD - 1);
      in_group_q <= group_q;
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

  // Distances
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    bpf_link_dr2 #(
        .DR2_W(Dr2W)
    ) u_dr2 (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(in_valid_q),
        .eta_a_i(in_track_eta_q[lane]),
        .phi_a_i(in_track_phi_q[lane]),
        .eta_b_i(in_cluster_eta_q),
        .phi_b_i(in_cluster_phi_q),
        .valid_o(lane_valid[lane]),
        .dr2_o  (lane_dr2[lane])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_valid_q <= '0;
      side_first_q <= '0;
      side_last_q  <= '0;
      side_group_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[Depth-2:0], in_valid_q};
      side_first_q <= {side_first_q[Depth-2:0], in_first_q};
      side_last_q  <= {side_last_q[Depth-2:0], in_last_q};
      side_group_q <= {side_group_q[Depth-2:0], in_group_q};
    end
  end

  always_ff @(posedge clk_i) begin
    side_index_q <= {side_index_q[Depth-2:0], in_index_q};
    side_src_q   <= {side_src_q[Depth-2:0], in_src_q};
    side_pair_q  <= {side_pair_q[Depth-2:0], in_track_valid_q & {Lanes{in_cluster_valid_q}}};
  end

  assign update       = side_valid_q[Depth-1];
  assign update_first = side_first_q[Depth-1];
  assign update_last  = side_last_q[Depth-1];
  assign update_group = side_group_q[Depth-1];

  // Closest cluster per lane
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      logic in_reach;
      logic closer;
      in_reach = side_pair_q[Depth-1][lane] && lane_dr2[lane] <= dr2_t'(limit_sq_i);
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

  // Results of a group
  always_ff @(posedge clk_i) begin
    if (update && update_last) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        link_valid_o[Lanes*update_group+lane] <= next_valid[lane];
        link_index_o[Lanes*update_group+lane] <= next_valid[lane] ? next_index[lane] : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_done_o <= '0;
    end else begin
      group_done_o <= {
        update && update_last && update_group, update && update_last && !update_group
      };
    end
  end

  `BPF_ASSERT(StartWhenIdle, start_i |-> !run_q && !in_valid_q && side_valid_q == '0, clk_i, rst_ni)
  `BPF_ASSERT(LanesInStep, lane_valid == {Lanes{update}}, clk_i, rst_ni)
  `BPF_ASSERT(LimitInRange, update |-> limit_sq_i <= LIMIT_SQ_W'(LINK_LIMIT_MAX * LINK_LIMIT_MAX),
              clk_i, rst_ni)
  `BPF_ASSERT(IndexInRange, update |-> side_index_q[Depth-1] < index_t'(CAP_HAD), clk_i, rst_ni)
  `BPF_ASSERT(GroupsInOrder, group_done_o[1] |-> group_q && !run_q, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(LinksKnown,
                    group_done_o[0] ? {link_valid_o[Lanes-1:0], link_index_o[Lanes-1:0]} : '0,
                    clk_i, rst_ni)

endmodule
