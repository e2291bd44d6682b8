// Event objects of the objects link, computed from the global sorter's pair stream.
// The missing transverse energy unit and the jet finder both take the stream. The jet sorter
// orders the finder's jets, and the tau decision and tau sorter turn the same jets and their
// signal-cone sums into taus. Each of the three results is written into its own words of the
// single frame bank as it arrives, because the framer has read the previous event by then.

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

  // Late starts of the jet sorter and the tau decision
  // The finder holds its jets and sums until its next event, so both units start late and read
  // them there. The jets and the taus then reach the bank on the clock of the sums, 28 clocks
  // after the last pair. Earlier writes would bring the next event's jets within 7 clocks of
  // this event's read in the small build. The jet sorter takes three clocks, and the tau
  // decision and tau sorter take six.
  localparam int unsigned JetWait = 17;
  localparam int unsigned TauWait = 14;

  logic [JetWait-1:0] finder_wait_q;
  logic               jets_start;
  logic               taus_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finder_wait_q <= '0;
    end else begin
      finder_wait_q <= {finder_wait_q[JetWait-2:0], finder_valid};
    end
  end

  assign jets_start = finder_wait_q[JetWait-1];
  assign taus_start = finder_wait_q[TauWait-1];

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
      .in_valid_i (jets_start),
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

  // Taus of the jets, in creation order, a group of lanes per clock
  localparam int unsigned Lanes = (JETS < TAU_LANES) ? JETS : TAU_LANES;
  localparam int unsigned GroupW = (JETS / Lanes > 1) ? $clog2(JETS / Lanes) : 1;

  logic                  decide_out_valid;
  logic     [GroupW-1:0] decide_group;
  logic                  decide_last;
  bpf_tau_t [ Lanes-1:0] decide_taus;
  bpf_tag_t              decide_tag;

  bpf_tau_decide #(
      .JETS(JETS)
  ) u_tau_decide (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (taus_start),
      .jets_i     (finder_jets),
      .sums_i     (finder_sums),
      .in_tag_i   (finder_tag),
      .pt_min_i   (cfg_i[finder_tag.epoch].tau_pt_min),
      .pi0_pt_i   (cfg_i[finder_tag.epoch].tau_pi0_pt),
      .iso_i      (cfg_i[finder_tag.epoch].tau_iso),
      .out_valid_o(decide_out_valid),
      .out_group_o(decide_group),
      .out_last_o (decide_last),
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
      .in_group_i (decide_group),
      .in_last_i  (decide_last),
      .taus_i     (decide_taus),
      .in_tag_i   (decide_tag),
      .out_valid_o(taus_valid),
      .taus_o     (taus),
      .tau_count_o(tau_count),
      .overflow_o (tau_overflow),
      .out_tag_o  (taus_tag)
  );

  // Frame bank
  // Each part takes its own fields and tag as it arrives. The jets and the taus share word 1. The
  // sums are written a clock after they leave their unit, which holds them, so that all three parts
  // of an event are written on one clock.
  logic                        sums_write_q;
  bpf_pt_t                     met_q;
  bpf_phi_t                    met_phi_q;
  logic     [SCALAR_SUM_W-1:0] sum_pt_q;
  bpf_tag_t                    sums_tag_q;
  logic     [        HT_W-1:0] ht_q;
  logic     [             4:0] jet_count_q;
  logic                        jet_overflow_q;
  bpf_jet_t [        JETS-1:0] jets_q;
  bpf_tag_t                    jets_tag_q;
  logic     [ TAU_COUNT_W-1:0] tau_count_q;
  logic                        tau_overflow_q;
  bpf_tau_t [    MAX_TAUS-1:0] taus_q;
  bpf_tag_t                    taus_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sums_write_q <= 1'b0;
    end else begin
      sums_write_q <= sums_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sums_write_q) begin
      met_q      <= sums.met;
      met_phi_q  <= sums.met_phi;
      sum_pt_q   <= sums.sum_pt;
      sums_tag_q <= sums_tag;
    end
    if (jets_valid) begin
      ht_q           <= ht;
      jet_count_q    <= jet_count;
      jet_overflow_q <= jet_overflow;
      jets_q         <= jets;
      jets_tag_q     <= jets_tag;
    end
    if (taus_valid) begin
      tau_count_q    <= tau_count;
      tau_overflow_q <= tau_overflow;
      taus_q         <= taus;
      taus_tag_q     <= taus_tag;
    end
  end

  // Frame words
  bpf_obj_sums_word_t                  sums_word;
  bpf_obj_counts_word_t                counts_word;
  bpf_jet_word_t        [MAX_JETS-1:0] jet_words;
  bpf_tau_word_t        [MAX_TAUS-1:0] tau_words;

  always_comb begin
    sums_word                = '0;
    sums_word.met            = met_q;
    sums_word.met_phi        = met_phi_q;
    sums_word.sum_pt         = sum_pt_q;

    counts_word              = '0;
    counts_word.ht           = ht_q;
    counts_word.jet_count    = jet_count_q;
    counts_word.jet_overflow = jet_overflow_q;
    counts_word.tau_count    = tau_count_q;
    counts_word.tau_overflow = tau_overflow_q;

    jet_words                = '0;
    for (int unsigned j = 0; j < JETS; j++) begin
      jet_words[j].valid = jets_q[j].valid;
      jet_words[j].pt    = jets_q[j].pt;
      jet_words[j].eta   = jets_q[j].eta;
      jet_words[j].phi   = jets_q[j].phi;
      jet_words[j].count = jets_q[j].count;
      jet_words[j].displaced = jets_q[j].displaced;
    end

    tau_words = '0;
    for (int unsigned t = 0; t < MAX_TAUS; t++) begin
      tau_words[t].valid     = taus_q[t].valid;
      tau_words[t].pt        = taus_q[t].pt;
      tau_words[t].eta       = taus_q[t].eta;
      tau_words[t].phi       = taus_q[t].phi;
      tau_words[t].mode      = taus_q[t].mode;
      tau_words[t].charge    = taus_q[t].charge;
      tau_words[t].iso       = taus_q[t].iso;
      tau_words[t].isolation = taus_q[t].isolation;
    end
  end

  assign bank_o[0]                             = sums_word;
  assign bank_o[1]                             = counts_word;
  assign bank_o[OBJ_TAU_WORD-1:OBJ_JET_WORD]   = jet_words;
  assign bank_o[OBJ_LIVE_WORDS-1:OBJ_TAU_WORD] = tau_words;
  assign bank_tag_o                            = taus_tag_q;

  // Overflow hand-over on the taus' write
  // The jets are written on the same clock or earlier, so their flag is taken from the sorter or
  // from word 1.
  assign jet_overflow_valid_o                  = taus_valid;
  assign jet_overflow_o                        = jets_valid ? jet_overflow : jet_overflow_q;
  assign tau_overflow_o                        = tau_overflow;
  assign jet_overflow_tag_o                    = taus_tag;

  // Parts written since the last reset, and parts of the event being collected
  logic [2:0] written_q;
  logic [2:0] fresh_q;
  logic [2:0] arriving;
  logic       complete;

  assign arriving = {taus_valid, jets_valid, sums_write_q};
  assign complete = &fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      fresh_q   <= '0;
    end else begin
      written_q <= written_q | arriving;
      fresh_q   <= arriving | (complete ? '0 : fresh_q);
    end
  end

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
  `BPF_ASSERT(SumsOncePerEvent, sums_write_q |-> !fresh_q[0] || complete, clk_i, rst_ni)
  `BPF_ASSERT(JetsOncePerEvent, jets_valid |-> !fresh_q[1] || complete, clk_i, rst_ni)
  `BPF_ASSERT(TausOncePerEvent, taus_valid |-> !fresh_q[2] || complete, clk_i, rst_ni)
  `BPF_ASSERT(ResultTags, complete |-> sums_tag_q == jets_tag_q && taus_tag_q == jets_tag_q, clk_i,
              rst_ni)
  `BPF_ASSERT(
      TausNotBeforeJets,
      taus_valid |-> jets_valid ? jets_tag == taus_tag : fresh_q[1] && !complete && jets_tag_q == taus_tag,
      clk_i, rst_ni)
  `BPF_ASSERT(FinderHeld, finder_wait_q != '0 |-> $stable({finder_jets, finder_sums,
                                                           finder_overflow, finder_tag}), clk_i,
              rst_ni)
  `BPF_ASSERT(SumsHeld, sums_write_q |-> $stable({sums, sums_tag}), clk_i, rst_ni)
  `BPF_ASSERT(TauOverflowFull, taus_valid && tau_overflow |-> int'(tau_count) == MAX_TAUS, clk_i,
              rst_ni)

  for (genvar t = 0; t < MAX_TAUS; t++) begin : g_tau_check
    `BPF_ASSERT(TauCountMatchesWords, taus_valid |-> taus[t].valid == (t < int'(tau_count)), clk_i,
                rst_ni)
    `BPF_ASSERT(TauWordZero, taus_valid && !taus[t].valid |-> taus[t] == '0, clk_i, rst_ni)
  end

  for (genvar j = 0; j < JETS; j++) begin : g_jet_check
    `BPF_ASSERT(JetWordZero, jets_valid && !jets[j].valid |-> jets[j] == '0, clk_i, rst_ni)
  end

  `BPF_ASSERT(SumsNotWhileRead, sums_write_q |-> !framer_reading, clk_i, rst_ni)
  `BPF_ASSERT(JetsNotWhileRead, jets_valid |-> !framer_reading, clk_i, rst_ni)
  `BPF_ASSERT(TausNotWhileRead, taus_valid |-> !framer_reading, clk_i, rst_ni)
  `BPF_ASSERT(
      BankAtOut,
      sched_i.out.pulse |-> written_q == '1 && sums_tag_q == sched_i.out.tag && jets_tag_q == sched_i.out.tag && taus_tag_q == sched_i.out.tag,
      clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(PartsKnown, arriving, clk_i, rst_ni)

  // Only the merge and out strobes are used, the finder's decisions are for proofs and the
  // reserved bits of the sums are rebuilt as zero
  logic unused_sched;
  assign unused_sched = ^{sched_i, decide_valid, decide_jet, decide_seed, decide_parity, sums.reserved};

endmodule
