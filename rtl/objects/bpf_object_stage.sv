// Event objects of the objects link, computed from the global sorter's pair stream.
// The missing transverse energy unit and the jet finder both take the stream. The jet sorter
// orders the finder's jets, and the tau decision and tau sorter turn the same jets and their
// signal-cone sums into taus. Each result is held until all three of an event are in, and the next
// clock writes the frame words into the single bank that the framer reads from its out strobe.

`include "bpf_assert.svh"

module bpf_object_stage #(
    // Jets found and sent. Fewer is only for a reduced-size layout, and the words of the jets
    // that are not built stay zero.
    parameter int unsigned JETS = bpf_pkg::MAX_JETS
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  bpf_pkg::bpf_cfg_t   [                        1:0] cfg_i,
    input  bpf_pkg::bpf_sched_t                               sched_i,
    input  logic                                              merge_valid_i,
    input  logic                [                        5:0] merge_index_i,
    input  bpf_pkg::bpf_cand_t  [                        1:0] merge_data_i,
    input  bpf_pkg::bpf_tag_t                                 merge_tag_i,
    output bpf_pkg::bpf_word_t  [bpf_pkg::OBJ_LIVE_WORDS-1:0] bank_o,
    output bpf_pkg::bpf_tag_t                                 bank_tag_o,
    output logic                                              jet_overflow_valid_o,
    output logic                                              jet_overflow_o,
    output logic                                              tau_overflow_o,
    output bpf_pkg::bpf_tag_t                                 jet_overflow_tag_o
);

  import bpf_pkg::*;

  localparam int unsigned DecideW = $clog2(JETS + 1);
  localparam int unsigned ReadWords = OBJ_LIVE_WORDS - 1;

  // Stream register
  logic            pair_valid_q;
  logic      [5:0] pair_index_q;
  bpf_cand_t [1:0] pair_q;
  bpf_tag_t        pair_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= 1'b0;
    end else begin
      pair_valid_q <= merge_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (merge_valid_i) begin
      pair_index_q <= merge_index_i;
      pair_q       <= merge_data_i;
      pair_tag_q   <= merge_tag_i;
    end
  end

  // Missing transverse energy and scalar sum
  logic               sums_valid;
  bpf_obj_sums_word_t sums;
  bpf_tag_t           sums_tag;

  bpf_object_met u_met (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pair_valid_i(pair_valid_q),
      .pair_index_i(pair_index_q),
      .pair_i      (pair_q),
      .pair_tag_i  (pair_tag_q),
      .sums_valid_o(sums_valid),
      .sums_o      (sums),
      .sums_tag_o  (sums_tag)
  );

  // Jets in creation order
  logic                                  finder_valid;
  bpf_jet_t      [JETS-1:0]              finder_jets;
  bpf_tau_sums_t [JETS-1:0]              finder_sums;
  logic                                  finder_overflow;
  bpf_tag_t                              finder_tag;
  logic          [     1:0]              decide_valid;
  logic          [     1:0][DecideW-1:0] decide_jet;
  logic          [     1:0]              decide_seed;
  logic                                  decide_parity;

  bpf_jet_finder #(
      .JETS(JETS)
  ) u_jet_finder (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pair_valid_i   (pair_valid_q),
      .pair_index_i   (pair_index_q),
      .pair_i         (pair_q),
      .pair_tag_i     (pair_tag_q),
      .seed_pt_i      (cfg_i[pair_tag_q.epoch].jet_seed_pt),
      .signal_dr2_i   (cfg_i[pair_tag_q.epoch].tau_signal_dr2),
      .jets_valid_o   (finder_valid),
      .jets_o         (finder_jets),
      .sums_o         (finder_sums),
      .overflow_o     (finder_overflow),
      .jets_tag_o     (finder_tag),
      .decide_valid_o (decide_valid),
      .decide_jet_o   (decide_jet),
      .decide_seed_o  (decide_seed),
      .decide_parity_o(decide_parity)
  );

  // Jets sent, highest pT first
  logic                jets_valid;
  bpf_jet_t [JETS-1:0] jets;
  logic     [     4:0] jet_count;
  logic     [HT_W-1:0] ht;
  logic                jet_overflow;
  bpf_tag_t            jets_tag;

  bpf_jet_sorter #(
      .JETS(JETS)
  ) u_jet_sorter (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (finder_valid),
      .jets_i     (finder_jets),
      .overflow_i (finder_overflow),
      .in_tag_i   (finder_tag),
      .pt_min_i   (cfg_i[finder_tag.epoch].jet_pt_min),
      .out_valid_o(jets_valid),
      .jets_o     (jets),
      .jet_count_o(jet_count),
      .ht_o       (ht),
      .overflow_o (jet_overflow),
      .out_tag_o  (jets_tag)
  );

  // Taus of the jets, in creation order
  logic                decide_out_valid;
  bpf_tau_t [JETS-1:0] decide_taus;
  bpf_tag_t            decide_tag;

  bpf_tau_decide #(
      .JETS(JETS)
  ) u_tau_decide (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (finder_valid),
      .jets_i     (finder_jets),
      .sums_i     (finder_sums),
      .in_tag_i   (finder_tag),
      .pt_min_i   (cfg_i[finder_tag.epoch].tau_pt_min),
      .pi0_pt_i   (cfg_i[finder_tag.epoch].tau_pi0_pt),
      .iso_i      (cfg_i[finder_tag.epoch].tau_iso),
      .out_valid_o(decide_out_valid),
      .taus_o     (decide_taus),
      .out_tag_o  (decide_tag)
  );

  // Taus sent, highest tau pT first
  logic                       taus_valid;
  bpf_tau_t [   MAX_TAUS-1:0] taus;
  logic     [TAU_COUNT_W-1:0] tau_count;
  logic                       tau_overflow;
  bpf_tag_t                   taus_tag;

  bpf_tau_sorter #(
      .JETS(JETS)
  ) u_tau_sorter (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (decide_out_valid),
      .taus_i     (decide_taus),
      .in_tag_i   (decide_tag),
      .out_valid_o(taus_valid),
      .taus_o     (taus),
      .tau_count_o(tau_count),
      .overflow_o (tau_overflow),
      .out_tag_o  (taus_tag)
  );

  // Results held until all three are in
  logic                                   sums_held_q;
  bpf_word_t                              sums_word_q;
  bpf_tag_t                               sums_tag_q;
  logic                                   jets_held_q;
  bpf_obj_counts_word_t                   counts_word_q;
  bpf_jet_word_t        [   MAX_JETS-1:0] jet_words_q;
  bpf_tag_t                               jets_tag_q;
  logic                                   taus_held_q;
  logic                 [TAU_COUNT_W-1:0] tau_count_q;
  logic                                   tau_overflow_q;
  bpf_tau_word_t        [   MAX_TAUS-1:0] tau_words_q;
  bpf_tag_t                               taus_tag_q;
  logic                                   bank_write;

  assign bank_write = sums_held_q && jets_held_q && taus_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sums_held_q <= 1'b0;
      jets_held_q <= 1'b0;
      taus_held_q <= 1'b0;
    end else begin
      sums_held_q <= sums_valid || (sums_held_q && !bank_write);
      jets_held_q <= jets_valid || (jets_held_q && !bank_write);
      taus_held_q <= taus_valid || (taus_held_q && !bank_write);
    end
  end

  always_ff @(posedge clk_i) begin
    if (sums_valid) begin
      sums_word_q <= sums;
      sums_tag_q  <= sums_tag;
    end
    if (jets_valid) begin
      counts_word_q              <= '0;
      counts_word_q.ht           <= ht;
      counts_word_q.jet_count    <= jet_count;
      counts_word_q.jet_overflow <= jet_overflow;
      jet_words_q                <= '0;
      for (int unsigned j = 0; j < JETS; j++) begin
        if (jets[j].valid) begin
          jet_words_q[j].valid <= 1'b1;
          jet_words_q[j].pt    <= jets[j].pt;
          jet_words_q[j].eta   <= jets[j].eta;
          jet_words_q[j].phi   <= jets[j].phi;
          jet_words_q[j].count <= jets[j].count;
        end
      end
      jets_tag_q <= jets_tag;
    end
    if (taus_valid) begin
      tau_count_q    <= tau_count;
      tau_overflow_q <= tau_overflow;
      tau_words_q    <= '0;
      for (int unsigned t = 0; t < MAX_TAUS; t++) begin
        if (taus[t].valid) begin
          tau_words_q[t].valid     <= 1'b1;
          tau_words_q[t].pt        <= taus[t].pt;
          tau_words_q[t].eta       <= taus[t].eta;
          tau_words_q[t].phi       <= taus[t].phi;
          tau_words_q[t].mode      <= taus[t].mode;
          tau_words_q[t].charge    <= taus[t].charge;
          tau_words_q[t].iso       <= taus[t].iso;
          tau_words_q[t].isolation <= taus[t].isolation;
        end
      end
      taus_tag_q <= taus_tag;
    end
  end

  // Word 1 takes the tau count and flag beside the jets' fields
  bpf_obj_counts_word_t counts_word;

  always_comb begin
    counts_word              = counts_word_q;
    counts_word.tau_count    = tau_count_q;
    counts_word.tau_overflow = tau_overflow_q;
  end

  // Frame bank
  logic                           bank_full_q;
  bpf_word_t [OBJ_LIVE_WORDS-1:0] bank_q;
  bpf_tag_t                       bank_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_full_q <= 1'b0;
    end else if (bank_write) begin
      bank_full_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bank_write) begin
      bank_q[0]                             <= sums_word_q;
      bank_q[1]                             <= counts_word;
      bank_q[OBJ_TAU_WORD-1:OBJ_JET_WORD]   <= jet_words_q;
      bank_q[OBJ_LIVE_WORDS-1:OBJ_TAU_WORD] <= tau_words_q;
      bank_tag_q                            <= jets_tag_q;
    end
  end

  assign bank_o               = bank_q;
  assign bank_tag_o           = bank_tag_q;

  assign jet_overflow_valid_o = bank_write;
  assign jet_overflow_o       = counts_word_q.jet_overflow;
  assign tau_overflow_o       = tau_overflow_q;
  assign jet_overflow_tag_o   = jets_tag_q;

  // Stream and strobe tags
  logic           strobe_seen_q;
  bpf_tag_t       strobe_tag_q;
  logic     [5:0] stream_next_q;
  bpf_tag_t       stream_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_seen_q <= 1'b0;
      stream_next_q <= '0;
    end else begin
      if (sched_i.merge.pulse) begin
        strobe_seen_q <= 1'b1;
      end else if (merge_valid_i && merge_index_i == '0) begin
        strobe_seen_q <= 1'b0;
      end
      if (merge_valid_i) begin
        stream_next_q <= merge_index_i + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sched_i.merge.pulse) begin
      strobe_tag_q <= sched_i.merge.tag;
    end
    if (merge_valid_i && merge_index_i == '0) begin
      stream_tag_q <= merge_tag_i;
    end
  end

  // Framer reads words 0 to 25 on the clocks after its out strobe
  logic [$clog2(OBJ_LIVE_WORDS)-1:0] read_left_q;
  logic                              framer_reading;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_left_q <= '0;
    end else if (sched_i.out.pulse) begin
      read_left_q <= ($clog2(OBJ_LIVE_WORDS))'(ReadWords);
    end else if (read_left_q != '0) begin
      read_left_q <= read_left_q - 1'b1;
    end
  end

  assign framer_reading = sched_i.out.pulse || read_left_q != '0;

  `BPF_ASSERT(
      StreamFirstPair,
      merge_valid_i && merge_index_i == '0 |-> stream_next_q == '0 && strobe_seen_q && merge_tag_i == strobe_tag_q,
      clk_i, rst_ni)
  `BPF_ASSERT(
      StreamInOrder,
      merge_valid_i && merge_index_i != '0 |-> merge_index_i == stream_next_q && merge_tag_i == stream_tag_q,
      clk_i, rst_ni)
  `BPF_ASSERT(SumsOncePerEvent, sums_valid |-> !sums_held_q || bank_write, clk_i, rst_ni)
  `BPF_ASSERT(JetsOncePerEvent, jets_valid |-> !jets_held_q || bank_write, clk_i, rst_ni)
  `BPF_ASSERT(TausOncePerEvent, taus_valid |-> !taus_held_q || bank_write, clk_i, rst_ni)
  `BPF_ASSERT(ResultTags, bank_write |-> sums_tag_q == jets_tag_q && taus_tag_q == jets_tag_q,
              clk_i, rst_ni)
  `BPF_ASSERT(TauOverflowFull, bank_write && tau_overflow_q |-> int'(tau_count_q) == MAX_TAUS,
              clk_i, rst_ni)

  for (genvar t = 0; t < MAX_TAUS; t++) begin : g_tau_check
    `BPF_ASSERT(TauCountMatchesWords,
                bank_write |-> tau_words_q[t].valid == (t < int'(tau_count_q)), clk_i, rst_ni)
  end

  `BPF_ASSERT(BankNotWhileRead, bank_write |-> !framer_reading, clk_i, rst_ni)
  `BPF_ASSERT(BankAtOut, sched_i.out.pulse |-> bank_full_q && bank_tag_q == sched_i.out.tag, clk_i,
              rst_ni)
  `BPF_ASSERT_KNOWN(BankWriteKnown, bank_write, clk_i, rst_ni)

  // Only the merge and out strobes are used, and the finder's decisions are for proofs
  logic unused_sched;
  assign unused_sched = ^{sched_i, decide_valid, decide_jet, decide_seed, decide_parity};

endmodule
