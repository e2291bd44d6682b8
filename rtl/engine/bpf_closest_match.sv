// Closest-match lanes shared by the two linkers.
// Each lane holds one object while the linker streams the other kind past it, one per clock, and
// keeps the closest streamed object within the lane's limit, ties going to the lower input
// position. The streamed object's index, input position and first and last flags ride beside
// the distance pipelines, and the match that includes a step is on match_*_o while update_o is
// high, three clocks after the step entered.

`include "bpf_assert.svh"

module bpf_closest_match
  import bpf_pkg::*;
#(
    parameter int unsigned LANES = 16,
    parameter int unsigned INDEX_W = 5,
    parameter int unsigned LIMIT_SQ_W = 10,
    parameter int unsigned DR2_W = 11
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   step_i,
    input  logic                                   first_i,
    input  logic                                   last_i,
    input  logic     [INDEX_W-1:0]                 index_i,
    input  bpf_src_t                               src_i,
    input  logic                                   stream_valid_i,
    input  bpf_eta_t                               stream_eta_i,
    input  bpf_phi_t                               stream_phi_i,
    input  logic     [  LANES-1:0]                 lane_valid_i,
    input  bpf_eta_t [  LANES-1:0]                 lane_eta_i,
    input  bpf_phi_t [  LANES-1:0]                 lane_phi_i,
    input  logic     [  LANES-1:0][LIMIT_SQ_W-1:0] limit_sq_i,
    output logic                                   update_o,
    output logic                                   last_o,
    output logic                                   busy_o,
    output logic     [  LANES-1:0]                 match_valid_o,
    output logic     [  LANES-1:0][   INDEX_W-1:0] match_index_o,
    output logic     [  LANES-1:0][     DR2_W-1:0] match_dr2_o
);

  localparam int unsigned Depth = 3;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [DR2_W-1:0] dr2_t;

  // Side band beside the distance pipelines
  logic     [Depth-1:0]            side_valid_q;
  logic     [Depth-1:0]            side_first_q;
  logic     [Depth-1:0]            side_last_q;
  index_t   [Depth-1:0]            side_index_q;
  bpf_src_t [Depth-1:0]            side_src_q;
  logic     [Depth-1:0][LANES-1:0] side_pair_q;

  // Lane distances and closest objects
  logic     [LANES-1:0]            lane_valid;
  dr2_t     [LANES-1:0]            lane_dr2;
  logic     [LANES-1:0]            best_valid_q;
  dr2_t     [LANES-1:0]            best_dr2_q;
  bpf_src_t [LANES-1:0]            best_src_q;
  index_t   [LANES-1:0]            best_index_q;
  logic     [LANES-1:0]            next_valid;
  dr2_t     [LANES-1:0]            next_dr2;
  bpf_src_t [LANES-1:0]            next_src;
  index_t   [LANES-1:0]            next_index;

  logic                            update;
  logic                            update_first;

  // Distances
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    bpf_link_dr2 #(
        .DR2_W(DR2_W)
    ) u_dr2 (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(step_i),
        .eta_a_i(lane_eta_i[lane]),
        .phi_a_i(lane_phi_i[lane]),
        .eta_b_i(stream_eta_i),
        .phi_b_i(stream_phi_i),
        .valid_o(lane_valid[lane]),
        .dr2_o  (lane_dr2[lane])
    );
  end

  // Side band
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_valid_q <= '0;
      side_first_q <= '0;
      side_last_q  <= '0;
    end else begin
      side_valid_q <= {side_valid_q[Depth-2:0], step_i};
      side_first_q <= {side_first_q[Depth-2:0], first_i};
      side_last_q  <= {side_last_q[Depth-2:0], last_i};
    end
  end

  always_ff @(posedge clk_i) begin
    side_index_q <= {side_index_q[Depth-2:0], index_i};
    side_src_q   <= {side_src_q[Depth-2:0], src_i};
    side_pair_q  <= {side_pair_q[Depth-2:0], lane_valid_i & {LANES{stream_valid_i}}};
  end

  assign update       = side_valid_q[Depth-1];
  assign update_first = side_first_q[Depth-1];

  // Closest object per lane
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic in_reach;
      logic closer;
      in_reach = side_pair_q[Depth-1][lane] && lane_dr2[lane] <= dr2_t'(limit_sq_i[lane]);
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

  assign update_o      = update;
  assign last_o        = side_last_q[Depth-1];
  assign busy_o        = side_valid_q != '0;
  assign match_valid_o = next_valid;
  assign match_index_o = next_index;
  assign match_dr2_o   = next_dr2;

  `BPF_ASSERT(LanesInStep, lane_valid == {LANES{update}}, clk_i, rst_ni)
  `BPF_ASSERT(FlagsWithStep, (first_i || last_i) |-> step_i, clk_i, rst_ni)
  for (genvar lane = 0; lane < LANES; lane++) begin : g_limit
    `BPF_ASSERT(LimitInRange,
                update |-> limit_sq_i[lane] <= LIMIT_SQ_W'(LINK_LIMIT_MAX * LINK_LIMIT_MAX), clk_i,
                rst_ni)
  end

endmodule
