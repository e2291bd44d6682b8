// Jet sorter of the objects link. Jets below the event's threshold are cleared on entry, and the
// shared Batcher network (bpf_sort_network) then orders all of them on the key {valid, pT,
// inverted creation index}, which is unique, so ties leave in creation order and cleared jets sink
// to the end. The HT and count trees run beside the network, one add per clock, then wait for it
// to finish.

`include "bpf_assert.svh"

module bpf_jet_sorter
  import bpf_pkg::*;
#(
    parameter int unsigned JETS = bpf_pkg::MAX_JETS
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  in_valid_i,
    input  bpf_pkg::bpf_jet_t [         JETS-1:0] jets_i,
    input  logic                                  overflow_i,
    input  bpf_pkg::bpf_tag_t                     in_tag_i,
    input  bpf_pkg::bpf_pt_t                      pt_min_i,
    output logic                                  out_valid_o,
    output bpf_pkg::bpf_jet_t [         JETS-1:0] jets_o,
    output logic              [              4:0] jet_count_o,
    output logic              [bpf_pkg::HT_W-1:0] ht_o,
    output logic                                  overflow_o,
    output bpf_pkg::bpf_tag_t                     out_tag_o
);

  localparam int unsigned LogJets = $clog2(JETS);
  localparam int unsigned Layers = LogJets * (LogJets + 1) / 2;
  localparam int unsigned Delay = Layers - LogJets;
  localparam int unsigned CountW = $clog2(JETS + 1);

  // The count port and HT width hold at most 16 jets, and the tree needs at least 4 leaves
  if (JETS != (1 << LogJets) || JETS < 4 || JETS > 16) begin : g_bad_jets
    $error("JETS must be 4, 8 or 16");
  end

  typedef logic [LogJets-1:0] rank_t;

  // The key {valid, pT, inverted creation index} sits on top for the network
  typedef struct packed {
    logic    valid;
    bpf_pt_t pt;
    rank_t   rank;
  } sort_key_t;

  typedef struct packed {
    sort_key_t              key;
    bpf_eta_t               eta;
    bpf_phi_t               phi;
    logic [JET_COUNT_W-1:0] count;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);
  localparam int unsigned KeyW = $bits(sort_key_t);

  // Threshold and entry
  entry_t [JETS-1:0] entry_d;

  always_comb begin
    for (int unsigned j = 0; j < JETS; j++) begin
      entry_d[j] = '0;
      if (jets_i[j].valid && (jets_i[j].pt >= pt_min_i)) begin
        entry_d[j].key.valid = 1'b1;
        entry_d[j].key.pt    = jets_i[j].pt;
        entry_d[j].eta   = jets_i[j].eta;
        entry_d[j].phi   = jets_i[j].phi;
        entry_d[j].count = jets_i[j].count;
      end
      entry_d[j].key.rank = rank_t'(JETS - 1 - j);
    end
  end

  logic                entry_valid_q;
  entry_t   [JETS-1:0] entry_q;
  logic     [Layers:0] overflow_q;
  bpf_tag_t [Layers:0] tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= 1'b0;
    end else begin
      entry_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    entry_q    <= entry_d;
    overflow_q <= {overflow_q[Layers-1:0], overflow_i};
    tag_q      <= {tag_q[Layers-1:0], in_tag_i};
  end

  // Sort
  logic                          sorted_valid;
  logic   [JETS-1:0][EntryW-1:0] sorted_bits;
  entry_t [JETS-1:0]             sorted;

  bpf_sort_network #(
      .COUNT(JETS),
      .WIDTH(EntryW),
      .KEY_W(KeyW)
  ) u_network (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (entry_valid_q),
      .elements_i (entry_q),
      .out_valid_o(sorted_valid),
      .elements_o (sorted_bits)
  );

  assign sorted = sorted_bits;

  // HT and count trees, node n has children 2n+1 and 2n+2, leaves are the entries
  logic [HT_W-1:0] ht_node_q[JETS-1];
  logic [CountW-1:0] count_node_q[JETS-1];

  for (genvar node = 0; node < JETS - 1; node++) begin : g_node
    logic [1:0][  HT_W-1:0] child_ht;
    logic [1:0][CountW-1:0] child_count;

    for (genvar side = 0; side < 2; side++) begin : g_child
      localparam int unsigned Child = 2 * node + 1 + side;

      if (Child >= JETS - 1) begin : g_leaf
        assign child_ht[side]    = HT_W'(entry_q[Child-(JETS-1)].key.pt);
        assign child_count[side] = CountW'(entry_q[Child-(JETS-1)].key.valid);
      end else begin : g_inner
        assign child_ht[side]    = ht_node_q[Child];
        assign child_count[side] = count_node_q[Child];
      end
    end

    always_ff @(posedge clk_i) begin
      ht_node_q[node]    <= child_ht[0] + child_ht[1];
      count_node_q[node] <= child_count[0] + child_count[1];
    end
  end

  // Wait for the network
  logic [HT_W-1:0] ht_delay_q[Delay];
  logic [CountW-1:0] count_delay_q[Delay];

  always_ff @(posedge clk_i) begin
    ht_delay_q[0]    <= ht_node_q[0];
    count_delay_q[0] <= count_node_q[0];
    for (int unsigned s = 1; s < Delay; s++) begin
      ht_delay_q[s]    <= ht_delay_q[s-1];
      count_delay_q[s] <= count_delay_q[s-1];
    end
  end

  // Outputs
  for (genvar j = 0; j < JETS; j++) begin : g_out
    assign jets_o[j] = '{
            valid: sorted[j].key.valid,
            pt: sorted[j].key.pt,
            eta: sorted[j].eta,
            phi: sorted[j].phi,
            count: sorted[j].count
        };
  end

  assign out_valid_o = sorted_valid;
  assign jet_count_o = 5'(count_delay_q[Delay-1]);
  assign ht_o        = ht_delay_q[Delay-1];
  assign overflow_o  = overflow_q[Layers];
  assign out_tag_o   = tag_q[Layers];

`ifndef SYNTHESIS
  function automatic logic [HT_W-1:0] sent_pt_sum(bpf_jet_t [JETS-1:0] jets);
    logic [HT_W-1:0] sum;
    sum = '0;
    for (int unsigned j = 0; j < JETS; j++) sum += HT_W'(jets[j].pt);
    return sum;
  endfunction
`endif

  // Order, count and sums
  for (genvar j = 0; j + 1 < JETS; j++) begin : g_order_check
    `BPF_ASSERT(KeysDescending, out_valid_o |-> sorted[j].key > sorted[j+1].key, clk_i, rst_ni)
    `BPF_ASSERT(
        JetsSorted,
        out_valid_o && jets_o[j+1].valid |-> jets_o[j].valid && (jets_o[j].pt >= jets_o[j+1].pt),
        clk_i, rst_ni)
  end

  for (genvar j = 0; j < JETS; j++) begin : g_count_check
    `BPF_ASSERT(SentMatchCount, out_valid_o |-> jets_o[j].valid == (j < int'(jet_count_o)), clk_i,
                rst_ni)
    `BPF_ASSERT(UnsentZero, out_valid_o && !jets_o[j].valid |-> jets_o[j] == '0, clk_i, rst_ni)
  end

  `BPF_ASSERT(CountInRange, out_valid_o |-> int'(jet_count_o) <= JETS, clk_i, rst_ni)
  `BPF_ASSERT(HtMatchesJets, out_valid_o |-> ht_o == sent_pt_sum(jets_o), clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(InValidKnown, in_valid_i, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(OutValidKnown, out_valid_o, clk_i, rst_ni)

endmodule
