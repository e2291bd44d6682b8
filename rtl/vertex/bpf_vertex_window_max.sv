// Pipelined maximum over the window sums, one compare level per clock.
// The nodes form a heap (node n has children 2n and 2n + 1, the leaves at Span and above are the
// inputs, padded with zero sums), and a node takes its right child only when the right sum is
// strictly larger, so a tie goes to the lowest leaf index.

`include "bpf_assert.svh"

module bpf_vertex_window_max #(
    parameter int unsigned LEAVES = 126,
    parameter int unsigned SUM_W  = 28
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 valid_i,
    input  logic [        LEAVES-1:0][SUM_W-1:0] sum_i,
    output logic                                 valid_o,
    output logic [         SUM_W-1:0]            sum_o,
    output logic [$clog2(LEAVES)-1:0]            index_o
);

  localparam int unsigned Levels = $clog2(LEAVES);
  localparam int unsigned Span = 1 << Levels;

  typedef logic [Levels-1:0] index_t;

  logic   [2*Span-1:1][SUM_W-1:0] node_sum;
  index_t [2*Span-1:1]            node_index;
  logic   [Levels-1:0]            valid_q;

  // Leaves
  for (genvar leaf = 0; leaf < Span; leaf++) begin : g_leaf
    if (leaf < LEAVES) begin : g_input
      assign node_sum[Span+leaf] = sum_i[leaf];
    end else begin : g_pad
      assign node_sum[Span+leaf] = '0;
    end
    assign node_index[Span+leaf] = index_t'(leaf);
  end

  // Compare nodes, each a register
  for (genvar node = 1; node < Span; node++) begin : g_node
    logic   [SUM_W-1:0] sum_q;
    index_t             index_q;

    always_ff @(posedge clk_i) begin
      if (node_sum[2*node+1] > node_sum[2*node]) begin
        sum_q   <= node_sum[2*node+1];
        index_q <= node_index[2*node+1];
      end else begin
        sum_q   <= node_sum[2*node];
        index_q <= node_index[2*node];
      end
    end

    assign node_sum[node]   = sum_q;
    assign node_index[node] = index_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Levels-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[Levels-1];
  assign sum_o   = node_sum[1];
  assign index_o = node_index[1];

  if (LEAVES < 3) begin : g_leaves_check
    $error("bpf_vertex_window_max needs at least three leaves");
  end

  `BPF_ASSERT(IndexInRange, valid_o |-> index_o < index_t'(LEAVES), clk_i, rst_ni)
  `BPF_ASSERT(ValidSpaced, valid_i |=> !valid_i, clk_i, rst_ni)

endmodule
