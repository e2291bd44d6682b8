// Runs the reference model self-test, then a short run through the DPI imports
module tb_bpf_model;

  import bpf_model_dpi_pkg::*;

  int failures;

  task automatic check(input string name, input bit ok);
    if (!ok) begin
      failures++;
      $display("FAIL model_dpi %s", name);
    end
  endtask

  // bc0 on clock 10 of the small build, no frames, one event out
  task automatic run_dpi();
    longint unsigned data[16];
    longint unsigned words[132];
    longint unsigned word0_clock;
    longint unsigned start;
    longint unsigned deadline;
    longint unsigned out_data;
    int unsigned tag[4];
    int unsigned counts[8];
    int unsigned stored[4];
    int out_valid;
    int out_ctrl;
    int pslverr;
    int seen;
    bpf_model_init(0);
    foreach (data[i]) data[i] = 64'h8000_0000_0000_0000 | 64'(i);
    seen = 0;
    for (int clock = 0; clock < 600; clock++) begin
      bpf_model_clock(int'(clock == 10), 0, 32'h0, 32'h0, 32'h3f, data);
      bpf_model_output(1, out_valid, out_ctrl, out_data);
      if (clock == 480) check("idle before word 0", out_valid == 0);
      if (clock == 481) begin
        check("word 0 valid", out_valid == 1 && out_ctrl == 1);
        check("word 0 error word", out_data == 64'h0400_003f_0000_0000);
        seen = 1;
      end
    end
    check("word 0 seen", seen == 1);
    check("clock count", bpf_model_clock_count() == 600);
    check("event ready", bpf_model_event_ready() == 1);
    void'(bpf_model_pop_event(word0_clock, words, tag));
    bpf_model_event_times(start, deadline);
    check("event timing", start == 10 && deadline == 82 && word0_clock == 481);
    check("event tag", tag[0] == 0 && tag[1] == 0 && tag[2] == 0 && tag[3] == 0);
    check("event error word", words[66] == 64'h0400_003f_0000_0000);
    bpf_model_event_region(0, counts, stored);
    check("event region", counts[0] == 0 && stored[0] == 0);
    check("resync counter", bpf_model_apb_read(32'h744, pslverr) == 1 && pslverr == 0);
    check("table", bpf_model_table(1, 256) == 45426);
  endtask

  // Worked example of the hadronic taus through the three tau imports
  function automatic longint unsigned rank_word(int pt, int eta, int phi, int id, int charge);
    return {1'b1, 16'(pt), 11'(eta), 11'(phi), 3'(id), 10'd0, 9'd256, 1'(charge), 2'd0};
  endfunction

  task automatic run_taus();
    longint unsigned ranks[128];
    longint unsigned objects[26];
    longint unsigned tau_words[8];
    longint unsigned expected;
    int unsigned jet_pt[16];
    int unsigned jet_count[16];
    int unsigned prongs[16];
    int unsigned charged_pt[16];
    int unsigned photon_pt[16];
    int jet_eta[16];
    int jet_phi[16];
    int member[128];
    int charge[16];
    int lepton[16];
    int jets;
    int overflow;
    int sent;
    foreach (ranks[i]) ranks[i] = 0;
    ranks[0] = rank_word(60, 0, 0, 1, 0);
    ranks[1] = rank_word(44, 30, 0, 4, 0);
    ranks[2] = rank_word(20, 5, 5, 5, 0);
    ranks[3] = rank_word(16, -10, 3, 5, 0);
    expected = {1'b1, 16'd96, 11'd0, 11'd0, 2'd1, 1'b0, 1'b0, 16'd44, 5'd0};
    bpf_model_objects_from_ranks(ranks, 8, 60, 525, 80, 10, 64, objects);
    check("tau objects word 1", objects[1] == {20'd140, 5'd1, 4'd1, 35'd0});
    check("tau objects word", objects[18] == expected && objects[19] == 0);
    jets =
        bpf_model_tau_sums_from_ranks(ranks, 8, 525, prongs, charge, charged_pt, photon_pt, lepton);
    check("tau sums",
          jets == 1 && prongs[0] == 1 && charge[0] == -1 && charged_pt[0] == 60 &&
          photon_pt[0] == 36 && lepton[0] == 0);
    jets =
        bpf_model_jets_from_ranks(ranks, 8, jet_pt, jet_eta, jet_phi, jet_count, overflow, member);
    sent = bpf_model_taus_from_jets(
        jets,
        jet_pt,
        jet_eta,
        jet_phi,
        prongs,
        charge,
        charged_pt,
        photon_pt,
        lepton,
        80,
        10,
        64,
        tau_words,
        overflow
    );
    check("taus from jets",
          sent == 1 && overflow == 0 && tau_words[0] == expected && tau_words[1] == 0);
  endtask

  initial begin
    failures = bpf_model_selftest();
    run_dpi();
    run_taus();
    if (failures == 0) $display("PASS model_selftest");
    else $display("FAIL model_selftest: %0d failures", failures);
    $finish;
  end

endmodule
