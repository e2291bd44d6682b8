// Largest window sum of a scan that brings LEAVES sums per clock for STEPS clocks.
// Each step goes through a pipelined compare tree, one level per clock, and the step's winner is
// kept when it is strictly larger than the best of the earlier steps. The tree also takes its
// right child only when that sum is strictly larger, so a tie goes to the lowest index overall.

`include "bpf_assert.svh"

module bpf_vertex_window_max #(
    parameter int unsigned LEAVES = 16,
    parameter int unsigned STEPS  = 8,
    parameter int unsigned SUM_W  = 28
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       valid_i,
    input  logic                                       first_i,
    input  logic [              LEAVES-1:0][SUM_W-1:0] sum_i,
    output logic                                       valid_o,
    output logic [               SUM_W-1:0]            sum_o,
    // Leaf number over the whole scan, step x LEAVES + leaf
    output logic [$clog2(LEAVES*STEPS)-1:0]            index_o
);

  localparam int unsigned Levels = $clog2(LEAVES);
  localparam int unsigned StepW = $clog2(STEPS);

  typedef logic [Levels-1:0] leaf_t;
  typedef logic [StepW-1:0] step_t;

  // Step count of the scan
  step_t step_q;
  step_t step;

  assign step = first_i ? '0 : step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else if (valid_i) begin
      step_q <= step + 1'b1;
    end
  end

  // Compare tree, node n has children 2n and 2n + 1
  logic  [2*LEAVES-1:1][SUM_W-1:0] node_sum;
  leaf_t [2*LEAVES-1:1]            node_leaf;

  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    assign node_sum[LEAVES+leaf]  = sum_i[leaf];
    assign node_leaf[LEAVES+leaf] = leaf_t'(leaf);
  end

  for (genvar node = 1; node < LEAVES; node++) begin : g_node
    logic  [SUM_W-1:0] sum_q;
    leaf_t             leaf_q;

    always_ff @(posedge clk_i) begin
      if (node_sum[2*node+1] > node_sum[2*node]) begin
        sum_q  <= node_sum[2*node+1];
        leaf_q <= node_leaf[2*node+1];
      end else begin
        sum_q  <= node_sum[2*node];
        leaf_q <= node_leaf[2*node];
      end
    end

    assign node_sum[node]  = sum_q;
    assign node_leaf[node] = leaf_q;
  end

  // Step number and flags beside the tree
  logic  [Levels-1:0] tree_valid_q;
  logic  [Levels-1:0] tree_first_q;
  logic  [Levels-1:0] tree_last_q;
  step_t [Levels-1:0] tree_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_valid_q <= '0;
      tree_first_q <= '0;
      tree_last_q  <= '0;
      tree_step_q  <= '0;
    end else begin
      tree_valid_q <= {tree_valid_q[Levels-2:0], valid_i};
      tree_first_q <= {tree_first_q[Levels-2:0], valid_i && first_i};
      tree_last_q  <= {tree_last_q[Levels-2:0], valid_i && step == step_t'(STEPS - 1)};
      tree_step_q  <= {tree_step_q[Levels-2:0], step};
    end
  end

  // Best of the steps so far
  logic              best_valid_q;
  logic  [SUM_W-1:0] best_sum_q;
  step_t             best_step_q;
  leaf_t             best_leaf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_valid_q <= 1'b0;
    end else begin
      best_valid_q <= tree_valid_q[Levels-1] && tree_last_q[Levels-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (tree_valid_q[Levels-1] && (tree_first_q[Levels-1] || node_sum[1] > best_sum_q)) begin
      best_sum_q  <= node_sum[1];
      best_step_q <= tree_step_q[Levels-1];
      best_leaf_q <= node_leaf[1];
    end
  end

  assign valid_o = best_valid_q;
  assign sum_o   = best_sum_q;
  assign index_o = {best_step_q, best_leaf_q};

  if (LEAVES < 4 || LEAVES != 1 << Levels || STEPS < 2 || STEPS != 1 << StepW) begin : g_shape_check
    $error("bpf_vertex_window_max needs powers of two, at least four leaves and two steps");
  end

  `BPF_ASSERT(FirstIsValid, first_i |-> valid_i, clk_i, rst_ni)
  `BPF_ASSERT(StepsBackToBack, valid_i && !first_i |-> $past(valid_i) && step_q != '0, clk_i,
              rst_ni)
  `BPF_ASSERT(ScanEndsOnLastStep, $past(valid_i) && !valid_i |-> step_q == '0, clk_i, rst_ni)

endmodule
