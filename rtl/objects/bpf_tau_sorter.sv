// Tau sorter of the objects link. The tau decision hands over the taus of an event in groups of
// Lanes on consecutive clocks, and each group is merged into a list of the leading taus on the
// clock it arrives. A tau beats another with a higher tau pT, or with an equal one when it was
// created first, so every element's place in the merged list is the number of elements that beat
// it. The list after the last group is the result, and the valid taus are counted beside it.

`include "bpf_assert.svh"

module bpf_tau_sorter
  import bpf_pkg::*;
#(
    parameter  int unsigned JETS   = bpf_pkg::MAX_JETS,
    localparam int unsigned Lanes  = (JETS < bpf_pkg::TAU_LANES) ? JETS : bpf_pkg::TAU_LANES,
    localparam int unsigned Groups = JETS / Lanes,
    localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         in_valid_i,
    input  logic              [              GroupW-1:0] in_group_i,
    input  logic                                         in_last_i,
    input  bpf_pkg::bpf_tau_t [               Lanes-1:0] taus_i,
    input  bpf_pkg::bpf_tag_t                            in_tag_i,
    output logic                                         out_valid_o,
    output bpf_pkg::bpf_tau_t [   bpf_pkg::MAX_TAUS-1:0] taus_o,
    output logic              [bpf_pkg::TAU_COUNT_W-1:0] tau_count_o,
    output logic                                         overflow_o,
    output bpf_pkg::bpf_tag_t                            out_tag_o
);

  localparam int unsigned Slots = (JETS < MAX_TAUS) ? JETS : MAX_TAUS;
  localparam int unsigned PlaceW = $clog2(Slots + Lanes);
  localparam int unsigned MovedW = $clog2(Lanes + 1);
  localparam int unsigned CountW = $clog2(JETS + 1);
  localparam int unsigned IndexW = $clog2(JETS);

  if (JETS != (1 << $clog2(JETS)) || JETS < 2 || JETS > MAX_JETS) begin : g_bad_jets
    $error("JETS must be a power of two from 2 to MAX_JETS");
  end

  typedef logic [PT_W:0] key_t;
  typedef logic [IndexW-1:0] index_t;

  // Incoming group, cleared where no tau
  logic                  first;
  bpf_tau_t [ Lanes-1:0] fresh;
  key_t     [ Lanes-1:0] fresh_key;
  logic     [MovedW-1:0] fresh_count;

  assign first = in_group_i == '0;

  always_comb begin
    fresh_count = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      fresh[lane]     = taus_i[lane].valid ? taus_i[lane] : '0;
      fresh_key[lane] = {fresh[lane].valid, fresh[lane].pt};
      fresh_count     = fresh_count + MovedW'(fresh[lane].valid);
    end
  end

  // List of the leading taus, highest first. Group 0 finds it empty. The creation index of each
  // entry is kept for the order check only, and synthesis removes it.
  bpf_tau_t [Slots-1:0] list_q;
  index_t [Slots-1:0] list_index_q;

  // A list entry was created before every incoming tau and wins a tie with it
  logic [Slots-1:0][Lanes-1:0] list_wins;
  logic [Lanes-1:0][Lanes-1:0] fresh_beats;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        list_wins[slot][lane] = !first && ({list_q[slot].valid, list_q[slot].pt} >= fresh_key[lane]);
      end
    end

    fresh_beats = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      for (int unsigned other = lane + 1; other < Lanes; other++) begin
        fresh_beats[other][lane] = fresh_key[lane] >= fresh_key[other];
        fresh_beats[lane][other] = fresh_key[lane] < fresh_key[other];
      end
    end
  end

  // Places in the merged list
  logic [Slots-1:0][MovedW-1:0] moved;
  logic [Lanes-1:0][PlaceW-1:0] fresh_place;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      moved[slot] = '0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        moved[slot] = moved[slot] + MovedW'(!list_wins[slot][lane]);
      end
    end

    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      fresh_place[lane] = '0;
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        fresh_place[lane] = fresh_place[lane] + PlaceW'(list_wins[slot][lane]);
      end
      for (int unsigned other = 0; other < Lanes; other++) begin
        fresh_place[lane] = fresh_place[lane] + PlaceW'(fresh_beats[lane][other]);
      end
    end
  end

  // Merge, each slot takes the list entry moved down onto it or the incoming tau placed on it
  logic     [Slots-1:0][Slots+Lanes-1:0] sources;
  bpf_tau_t [Slots-1:0]                  list_d;
  index_t   [Slots-1:0]                  list_index_d;

  always_comb begin
    sources = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      list_d[slot] = '0;
      list_index_d[slot] = '0;
      for (int unsigned down = 0; down <= Lanes && down <= slot; down++) begin
        if (!first && 32'(moved[slot-down]) == down) begin
          sources[slot][slot-down] = 1'b1;
          list_d[slot] = list_d[slot] | list_q[slot-down];
          list_index_d[slot] = list_index_d[slot] | list_index_q[slot-down];
        end
      end
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (32'(fresh_place[lane]) == slot) begin
          sources[slot][Slots+lane] = 1'b1;
          list_d[slot] = list_d[slot] | fresh[lane];
          list_index_d[slot] = list_index_d[slot] | index_t'(32'(in_group_i) * Lanes + lane);
        end
      end
    end
  end

  logic                  out_valid_q;
  logic     [CountW-1:0] count_q;
  bpf_tag_t              tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= in_valid_i && in_last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      list_q       <= list_d;
      list_index_q <= list_index_d;
      count_q      <= (first ? '0 : count_q) + CountW'(fresh_count);
      tag_q        <= in_tag_i;
    end
  end

  // Outputs, which hold until the next event's first group
  always_comb begin
    taus_o = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      taus_o[slot] = list_q[slot];
    end
  end

  assign out_valid_o = out_valid_q;
  assign tau_count_o = (32'(count_q) > MAX_TAUS) ? TAU_COUNT_W'(MAX_TAUS) : TAU_COUNT_W'(count_q);
  assign overflow_o  = 32'(count_q) > MAX_TAUS;
  assign out_tag_o   = tag_q;

`ifndef SYNTHESIS
  // Group order, and the valid taus that fall off the end of the list
  logic              open_q;
  logic [GroupW-1:0] expected_group_q;
  logic              dropped_q;
  logic              dropped;

  always_comb begin
    dropped = 1'b0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (!first && 32'(slot) + 32'(moved[slot]) >= Slots) dropped |= list_q[slot].valid;
    end
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (32'(fresh_place[lane]) >= Slots) dropped |= fresh[lane].valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q           <= 1'b0;
      expected_group_q <= '0;
    end else if (in_valid_i) begin
      open_q           <= !in_last_i;
      expected_group_q <= in_group_i + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      dropped_q <= (!first && dropped_q) || dropped;
    end
  end
`endif

  `BPF_ASSERT(
      GroupsInOrder,
      in_valid_i |-> in_group_i == (open_q ? expected_group_q : '0) && in_last_i == (32'(in_group_i) == Groups - 1),
      clk_i, rst_ni)
  `BPF_ASSERT(GroupsBackToBack, open_q |-> in_valid_i, clk_i, rst_ni)

  // Merge, order, count and overflow
  for (genvar slot = 0; slot < Slots; slot++) begin : g_merge_check
    `BPF_ASSERT(SlotOneSource, in_valid_i |-> $onehot0(sources[slot]), clk_i, rst_ni)
  end

  for (genvar slot = 0; slot + 1 < Slots; slot++) begin : g_order_check
    `BPF_ASSERT(KeysDescending,
                out_valid_o && list_q[slot+1].valid |->
                    {list_q[slot].valid, list_q[slot].pt, ~list_index_q[slot]}
                    > {list_q[slot+1].valid, list_q[slot+1].pt, ~list_index_q[slot+1]},
                clk_i, rst_ni)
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

  // A valid tau pushed off the list is the overflow, found apart from the count
  if (JETS > MAX_TAUS) begin : g_overflow_check
    `BPF_ASSERT(OverflowIffNinth, out_valid_o |-> overflow_o == dropped_q, clk_i, rst_ni)
  end else begin : g_no_overflow_check
    `BPF_ASSERT(NoOverflow, out_valid_o |-> !overflow_o, clk_i, rst_ni)
  end

  `BPF_ASSERT(CountInRange, out_valid_o |-> int'(tau_count_o) <= Slots, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(InValidKnown, in_valid_i, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(OutValidKnown, out_valid_o, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(OutputsKnown, out_valid_o ? {taus_o, tau_count_o, overflow_o} : '0, clk_i,
                    rst_ni)

endmodule
