// Jet sorter of the objects link. Jets below the event's threshold are cleared on entry. On the
// next clock every jet's rank is the number of jets that beat it, with higher pT or equal pT and
// earlier creation, so the ranks are distinct, ties leave in creation order and the cleared jets
// sink to the end. Each slot takes the jet of its rank into a register, and the outputs are
// registered once more while HT is summed in two steps of one add each.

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
  localparam int unsigned CountW = $clog2(JETS + 1);
  localparam int unsigned Quarters = (JETS < 4) ? JETS : 4;
  localparam int unsigned QuarterJets = JETS / Quarters;
  localparam int unsigned QuarterW = PT_W + 2;

  // The count port and the HT width hold at most 16 jets
  if (JETS != (1 << LogJets) || JETS < 2 || JETS > 16) begin : g_bad_jets
    $error("JETS must be a power of two from 2 to 16");
  end

  typedef logic [LogJets-1:0] index_t;
  typedef logic [HT_W-1:0] ht_t;

  // Sum of four through two carry-save rows and one carry-propagate add. The sums never reach
  // 2^HT_W, so the carries dropped at the top are zero.
  function automatic ht_t sum_of_four(ht_t a, ht_t b, ht_t c, ht_t d);
    ht_t first_sum;
    ht_t first_carry;
    ht_t second_sum;
    ht_t second_carry;

    first_sum    = a ^ b ^ c;
    first_carry  = ((a & b) | (a & c) | (b & c)) << 1;
    second_sum   = first_sum ^ first_carry ^ d;
    second_carry = ((first_sum & first_carry) | (first_sum & d) | (first_carry & d)) << 1;
    return second_sum + second_carry;
  endfunction

  // Threshold and entry
  bpf_jet_t [JETS-1:0] passed;

  always_comb begin
    for (int unsigned j = 0; j < JETS; j++) begin
      passed[j] = '0;
      if (jets_i[j].valid && (jets_i[j].pt >= pt_min_i)) begin
        passed[j] = jets_i[j];
      end
    end
  end

  logic                entry_valid_q;
  bpf_jet_t [JETS-1:0] entry_q;
  logic                entry_overflow_q;
  bpf_tag_t            entry_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= 1'b0;
    end else begin
      entry_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      entry_q          <= passed;
      entry_overflow_q <= overflow_i;
      entry_tag_q      <= in_tag_i;
    end
  end

  // Ranks, each pair compared once. beats[j][i] is set when jet i beats jet j.
  logic   [JETS-1:0][JETS-1:0] beats;
  index_t [JETS-1:0]           rank;

  always_comb begin
    beats = '0;
    for (int unsigned i = 0; i < JETS; i++) begin
      for (int unsigned j = i + 1; j < JETS; j++) begin
        logic earlier_wins;
        earlier_wins = {entry_q[i].valid, entry_q[i].pt} >= {entry_q[j].valid, entry_q[j].pt};
        beats[j][i]  = earlier_wins;
        beats[i][j]  = !earlier_wins;
      end
    end
    for (int unsigned j = 0; j < JETS; j++) begin
      rank[j] = '0;
      for (int unsigned i = 0; i < JETS; i++) begin
        rank[j] = rank[j] + index_t'(beats[j][i]);
      end
    end
  end

  // Each slot takes the jet of its rank. The index goes to the order check only.
  logic     [JETS-1:0][JETS-1:0] slot_hits;
  bpf_jet_t [JETS-1:0]           sorted;
  index_t   [JETS-1:0]           sorted_index;

  always_comb begin
    for (int unsigned r = 0; r < JETS; r++) begin
      sorted[r] = '0;
      sorted_index[r] = '0;
      for (int unsigned j = 0; j < JETS; j++) begin
        slot_hits[r][j] = rank[j] == index_t'(r);
        if (slot_hits[r][j]) begin
          sorted[r] = sorted[r] | entry_q[j];
          sorted_index[r] = sorted_index[r] | index_t'(j);
        end
      end
    end
  end

  // Count and the partial HT sums over the entry, up to four jets each
  logic [  CountW-1:0]               count;
  logic [Quarters-1:0][QuarterW-1:0] quarter_sum;

  always_comb begin
    count = '0;
    for (int unsigned j = 0; j < JETS; j++) begin
      count = count + CountW'(entry_q[j].valid);
    end
    for (int unsigned q = 0; q < Quarters; q++) begin
      ht_t [3:0] operand;

      operand = '0;
      for (int unsigned k = 0; k < QuarterJets; k++) begin
        operand[k] = HT_W'(entry_q[q*QuarterJets+k].pt);
      end
      quarter_sum[q] = QuarterW'(sum_of_four(operand[0], operand[1], operand[2], operand[3]));
    end
  end

  // Sorted register
  logic                                  sorted_valid_q;
  bpf_jet_t [    JETS-1:0]               sorted_q;
  logic     [  CountW-1:0]               count_q;
  logic     [Quarters-1:0][QuarterW-1:0] quarter_sum_q;
  logic                                  sorted_overflow_q;
  bpf_tag_t                              sorted_tag_q;
  ht_t      [         3:0]               quarter_operand;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sorted_valid_q <= 1'b0;
    end else begin
      sorted_valid_q <= entry_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    sorted_q          <= sorted;
    count_q           <= count;
    quarter_sum_q     <= quarter_sum;
    sorted_overflow_q <= entry_overflow_q;
    sorted_tag_q      <= entry_tag_q;
  end

  // Outputs, which hold until the next event enters, because the registers in front of them
  // follow the entry register
  always_comb begin
    quarter_operand = '0;
    for (int unsigned q = 0; q < Quarters; q++) begin
      quarter_operand[q] = HT_W'(quarter_sum_q[q]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= sorted_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    jets_o <= sorted_q;
    jet_count_o <= 5'(count_q);
    ht_o <= sum_of_four(
        quarter_operand[0], quarter_operand[1], quarter_operand[2], quarter_operand[3]
    );
    overflow_o <= sorted_overflow_q;
    out_tag_o <= sorted_tag_q;
  end

`ifndef SYNTHESIS
  function automatic ht_t sent_pt_sum(bpf_jet_t [JETS-1:0] jets);
    ht_t sum;
    sum = '0;
    for (int unsigned j = 0; j < JETS; j++) sum += HT_W'(jets[j].pt);
    return sum;
  endfunction
`endif

  // Ranks, order, count and sums
  for (genvar r = 0; r < JETS; r++) begin : g_rank_check
    `BPF_ASSERT(RanksDistinct, entry_valid_q |-> $onehot(slot_hits[r]), clk_i, rst_ni)
  end

  for (genvar j = 0; j + 1 < JETS; j++) begin : g_order_check
    `BPF_ASSERT(KeysDescending,
                entry_valid_q |-> {sorted[j].valid, sorted[j].pt, ~sorted_index[j]}
                    > {sorted[j+1].valid, sorted[j+1].pt, ~sorted_index[j+1]},
                clk_i, rst_ni)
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
