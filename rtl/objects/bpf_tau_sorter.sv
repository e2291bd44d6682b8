// Tau sorter of the objects link. The taus of an event are ordered in the shared Batcher network
// (bpf_sort_network) on the key {valid, tau pT, inverted creation index}, which is unique, so ties
// leave in creation order and the cleared words sink to the end. The first eight leave, and the
// count of valid inputs, taken on entry, waits beside the network for the tau count and overflow.

`include "bpf_assert.svh"

module bpf_tau_sorter
  import bpf_pkg::*;
#(
    parameter int unsigned JETS = bpf_pkg::MAX_JETS
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         in_valid_i,
    input  bpf_pkg::bpf_tau_t [                JETS-1:0] taus_i,
    input  bpf_pkg::bpf_tag_t                            in_tag_i,
    output logic                                         out_valid_o,
    output bpf_pkg::bpf_tau_t [   bpf_pkg::MAX_TAUS-1:0] taus_o,
    output logic              [bpf_pkg::TAU_COUNT_W-1:0] tau_count_o,
    output logic                                         overflow_o,
    output bpf_pkg::bpf_tag_t                            out_tag_o
);

  localparam int unsigned LogJets = $clog2(JETS);
  localparam int unsigned Layers = LogJets * (LogJets + 1) / 2;
  localparam int unsigned CountW = $clog2(JETS + 1);
  localparam int unsigned Sent = (JETS < MAX_TAUS) ? JETS : MAX_TAUS;

  if (JETS != (1 << LogJets) || JETS < 2 || JETS > MAX_JETS) begin : g_bad_jets
    $error("JETS must be a power of two from 2 to MAX_JETS");
  end

  typedef logic [LogJets-1:0] rank_t;

  // The key {valid, tau pT, inverted creation index} sits on top for the network
  typedef struct packed {
    logic    valid;
    bpf_pt_t pt;
    rank_t   rank;
  } sort_key_t;

  typedef struct packed {
    sort_key_t     key;
    bpf_eta_t      eta;
    bpf_phi_t      phi;
    bpf_tau_mode_e mode;
    logic          charge;
    logic          iso;
    bpf_pt_t       isolation;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);
  localparam int unsigned KeyW = $bits(sort_key_t);

  // Entry
  entry_t [  JETS-1:0] entry_d;
  logic   [CountW-1:0] count_d;

  always_comb begin
    count_d = '0;
    for (int unsigned j = 0; j < JETS; j++) begin
      entry_d[j] = '0;
      if (taus_i[j].valid) begin
        entry_d[j].key.valid = 1'b1;
        entry_d[j].key.pt    = taus_i[j].pt;
        entry_d[j].eta       = taus_i[j].eta;
        entry_d[j].phi       = taus_i[j].phi;
        entry_d[j].mode      = taus_i[j].mode;
        entry_d[j].charge    = taus_i[j].charge;
        entry_d[j].iso       = taus_i[j].iso;
        entry_d[j].isolation = taus_i[j].isolation;
      end
      entry_d[j].key.rank = rank_t'(JETS - 1 - j);
      count_d += CountW'(taus_i[j].valid);
    end
  end

  logic                            entry_valid_q;
  entry_t   [JETS-1:0]             entry_q;
  logic     [Layers:0][CountW-1:0] count_q;
  bpf_tag_t [Layers:0]             tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= 1'b0;
    end else begin
      entry_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
    count_q <= {count_q[Layers-1:0], count_d};
    tag_q   <= {tag_q[Layers-1:0], in_tag_i};
  end

  // Network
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

  // Outputs, the words past JETS stay zero in a reduced layout
  logic [CountW-1:0] count;

  assign count = count_q[Layers];

  always_comb begin
    taus_o = '0;
    for (int unsigned t = 0; t < Sent; t++) begin
      taus_o[t].valid     = sorted[t].key.valid;
      taus_o[t].pt        = sorted[t].key.pt;
      taus_o[t].eta       = sorted[t].eta;
      taus_o[t].phi       = sorted[t].phi;
      taus_o[t].mode      = sorted[t].mode;
      taus_o[t].charge    = sorted[t].charge;
      taus_o[t].iso       = sorted[t].iso;
      taus_o[t].isolation = sorted[t].isolation;
    end
  end

  assign out_valid_o = sorted_valid;
  assign tau_count_o = (32'(count) > MAX_TAUS) ? TAU_COUNT_W'(MAX_TAUS) : TAU_COUNT_W'(count);
  assign overflow_o  = 32'(count) > MAX_TAUS;
  assign out_tag_o   = tag_q[Layers];

  // Order, count and overflow
  for (genvar j = 0; j + 1 < JETS; j++) begin : g_order_check
    `BPF_ASSERT(KeysDescending, out_valid_o |-> sorted[j].key > sorted[j+1].key, clk_i, rst_ni)
  end

  for (genvar t = 0; t < MAX_TAUS; t++) begin : g_count_check
    `BPF_ASSERT(SentMatchCount, out_valid_o |-> taus_o[t].valid == (t < int'(tau_count_o)), clk_i,
                rst_ni)
    `BPF_ASSERT(UnsentZero, out_valid_o && !taus_o[t].valid |-> taus_o[t] == '0, clk_i, rst_ni)
  end

  for (genvar t = 0; t + 1 < MAX_TAUS; t++) begin : g_sorted_check
    `BPF_ASSERT(
        TausSorted,
        out_valid_o && taus_o[t+1].valid |-> taus_o[t].valid && taus_o[t].pt >= taus_o[t+1].pt,
        clk_i, rst_ni)
  end

  // A ninth valid word out of the network is the overflow, found apart from the count
  if (JETS > MAX_TAUS) begin : g_overflow_check
    `BPF_ASSERT(OverflowIffNinth, out_valid_o |-> overflow_o == sorted[MAX_TAUS].key.valid, clk_i,
                rst_ni)
  end else begin : g_no_overflow_check
    `BPF_ASSERT(NoOverflow, out_valid_o |-> !overflow_o, clk_i, rst_ni)
  end

  `BPF_ASSERT(CountInRange, out_valid_o |-> int'(tau_count_o) <= Sent, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(InValidKnown, in_valid_i, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(OutValidKnown, out_valid_o, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(OutputsKnown, out_valid_o ? {taus_o, tau_count_o, overflow_o} : '0, clk_i,
                    rst_ni)

endmodule
