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

  // Displaced tracks through the event level, against words built here from the rules
  import "DPI-C" function int bpf_model_pu_weight(
    input int count,
    input int unsigned pt[2],
    input int unsigned dr2[2],
    input int median,
    input int unsigned invrms,
    output longint alpha
  );

  localparam int unsigned REG_PU_MEDIAN0 = 32'h040;
  localparam int unsigned REG_DISP_D0 = 32'h030;
  localparam int unsigned REG_DISP_ZCUT = 32'h034;

  longint unsigned payload[992];
  longint unsigned frame[132];
  int unsigned event_tag[4];

  function automatic longint unsigned track_word(int pt, int eta, int phi, int z0, int quality,
                                                 int d0);
    return {1'b1, 16'(pt), 11'(eta), 11'(phi), 10'(z0), 1'b1, 3'(quality), 11'(d0)};
  endfunction

  function automatic longint unsigned charged_word(int pt, int eta, int phi, int z0, bit displaced);
    return {1'b1, 16'(pt), 11'(eta), 11'(phi), 3'd1, 10'(z0), 9'd256, 1'b1, displaced, 1'b0};
  endfunction

  function automatic longint unsigned output_rank(int rank);
    return frame[(rank%2)*66+1+rank/2];
  endfunction

  task automatic clear_payload();
    foreach (payload[i]) payload[i] = 0;
    event_tag = '{0, 0, 0, 0};
  endtask

  // Track n of the event on the two track links of the small build
  task automatic put_track(int n, longint unsigned word);
    payload[(n/2)*16+n%2] = word;
  endtask

  task automatic run_event();
    bpf_model_event_direct(payload, 0, event_tag, frame);
  endtask

  // Tracks at the vertex with d0 on the magnitude edges and around DISP_D0, pT falling with n
  task automatic run_d0_edges();
    int d0_values[12] = '{-1024, -1023, 1023, 9, 10, 11, -9, -10, -11, 0, 1, -1};
    bit at_10[12] = '{1, 1, 1, 0, 0, 1, 0, 0, 1, 0, 0, 0};
    bit at_0[12] = '{1, 1, 1, 1, 1, 1, 1, 1, 1, 0, 1, 1};
    bit expected;
    bit all_match;
    foreach (d0_values[n]) put_track(n, track_word(100 - n, 30 * n, 10 * n, 0, 7, d0_values[n]));
    for (int pass = 0; pass < 3; pass++) begin
      int threshold = pass == 0 ? 10 : pass == 1 ? 1023 : 0;
      void'(bpf_model_apb_write(REG_DISP_D0, threshold));
      run_event();
      all_match = 1;
      foreach (d0_values[n]) begin
        expected = pass == 0 ? at_10[n] : pass == 1 ? 1'b0 : at_0[n];
        if (output_rank(n) != charged_word(100 - n, 30 * n, 10 * n, 0, expected)) begin
          all_match = 0;
          $display("  DISP_D0 %0d d0 %0d rank %0d: 0x%016x, expected displaced %0d", threshold,
                   d0_values[n], n, output_rank(n), expected);
        end
      end
      check($sformatf("d0 edges at DISP_D0 %0d", threshold), all_match && output_rank(12) == 0);
    end
  endtask

  // Vertex z 40 with the fraction flag set (five tracks, one at 41) or clear (all five at 40).
  // The tracks under test have quality 0, so they stay out of the vertex, and pT from 18 down.
  task automatic run_windows(bit frac);
    int z0_values[9];
    bit displaced[9] = '{1, 1, 1, 1, 1, 0, 0, 0, 0};
    bit kept[9];
    int expected_pt[$];
    bit expected_flag[$];
    int vertex_valid;
    int vertex_z;
    int vertex_frac;
    longint sum_w;
    longint sum_z;
    bit all_match;
    clear_payload();
    void'(bpf_model_apb_write(REG_DISP_D0, 10));
    void'(bpf_model_apb_write(REG_DISP_ZCUT, 200));

    // Prompt 21 to 60 and displaced -159 to 240 with the flag set, one lower without it
    if (frac) z0_values = '{-160, -159, 240, 241, 100, 20, 21, 60, 61};
    else z0_values = '{-161, -160, 240, 241, 100, 19, 20, 60, 61};
    kept = '{0, 1, 1, 0, 1, 0, 1, 1, 0};
    for (int n = 0; n < 5; n++) begin
      put_track(n, track_word(54 - n, -300 + 20 * n, 0, n == 4 && frac ? 41 : 40, 7, 0));
      expected_pt.push_back(54 - n);
      expected_flag.push_back(0);
    end
    foreach (z0_values[n]) begin
      put_track(5 + n, track_word(
                18 - n, 200 + 20 * n, 40, z0_values[n], 0, displaced[n] ? 500 : -10));
      if (kept[n]) begin
        expected_pt.push_back(18 - n);
        expected_flag.push_back(displaced[n]);
      end
    end
    run_event();
    bpf_model_event_vertex(vertex_valid, vertex_z, vertex_frac, sum_w, sum_z);
    check($sformatf("window vertex, fraction %0d", frac),
          vertex_valid == 1 && vertex_z == 40 && vertex_frac == int'(frac));
    all_match = 1;
    foreach (expected_pt[r]) begin
      if (!output_rank(
              r
          ) [63] || output_rank(
              r
          ) [62:47] != 16'(expected_pt[r]) || output_rank(
              r
          ) [1] != expected_flag[r]) begin
        all_match = 0;
        $display("  rank %0d: 0x%016x, expected pT %0d displaced %0d", r, output_rank(r),
                 expected_pt[r], expected_flag[r]);
      end
    end
    check($sformatf("window edges, fraction %0d", frac), all_match && output_rank(expected_pt.size()
          ) == 0);
  endtask

  // A photon at (0, 0) with a prompt track at deta 40 and, in the second event, a displaced
  // track at deta -40. Both are kept and beyond the EM link limit.
  task automatic run_neighbours();
    int unsigned pt[2] = '{20, 40};
    int unsigned dr2[2] = '{1600, 1600};
    int unsigned weight_prompt;
    int unsigned weight_both;
    longint alpha;
    longint unsigned photon[2];
    clear_payload();
    void'(bpf_model_apb_write(REG_DISP_D0, 10));
    void'(bpf_model_apb_write(REG_PU_MEDIAN0, 32'hFE0000));
    weight_prompt = bpf_model_pu_weight(1, pt, dr2, -131072, 32'h2000, alpha);
    weight_both   = bpf_model_pu_weight(2, pt, dr2, -131072, 32'h2000, alpha);
    check("neighbour case discriminates",
          weight_prompt > 0 && weight_prompt < 256 && weight_both != weight_prompt);

    payload[4] = {1'b1, 16'd100, 11'd0, 11'd0, 25'd0};
    put_track(0, track_word(20, 40, 0, 0, 7, 0));
    for (int with_displaced = 0; with_displaced < 2; with_displaced++) begin
      if (with_displaced == 1) put_track(1, track_word(40, -40, 0, 0, 7, -500));
      run_event();
      photon[with_displaced] = 0;
      for (int r = 0; r < 4; r++) begin
        if (output_rank(r) [63] && output_rank(r) [24:22] == 3'd5)
          photon[with_displaced] = output_rank(r);
      end
    end
    check("photon weight without a displaced neighbour",
          photon[0][11:3] == 9'(weight_prompt) && photon[0][1] == 0);
    check("displaced track is not a neighbour", photon[1] == photon[0]);
    check("displaced track kept", output_rank(0) == charged_word(40, -40, 0, 0, 1) || output_rank(1
          ) == charged_word(40, -40, 0, 0, 1));
    void'(bpf_model_apb_write(REG_PU_MEDIAN0, 32'h040000));
  endtask

  // Every track of quality 0 leaves the vertex invalid, which removes displaced tracks too
  task automatic run_invalid_vertex();
    clear_payload();
    void'(bpf_model_apb_write(REG_DISP_D0, 10));
    for (int n = 0; n < 4; n++) put_track(n, track_word(50 + n, 100 * n, 0, 0, 0, 600));
    run_event();
    check("no vertex, displaced tracks removed", frame[0] == 0 && output_rank(0) == 0);
  endtask

  // One jet of 20 charged hadrons, of which the first k carry the displaced bit
  task automatic run_jet_counts();
    int counts[5] = '{0, 14, 15, 16, 20};
    int saturated[5] = '{0, 14, 15, 15, 15};
    longint unsigned ranks[128];
    longint unsigned objects[26];
    int unsigned displaced[16];
    int jets;
    foreach (counts[c]) begin
      foreach (ranks[r]) ranks[r] = 0;
      for (int r = 0; r < 20; r++)
      ranks[r] = charged_word(100 - r, 3 * r, -2 * r, 0, r < counts[c]);
      jets = bpf_model_jet_displaced_from_ranks(ranks, 8, displaced);
      bpf_model_objects_from_ranks(ranks, 8, 60, 525, 80, 10, 64, objects);
      check($sformatf("jet of %0d displaced constituents", counts[c]),
            jets == 1 && displaced[0] == saturated[c] && displaced[1] == 0 &&
            objects[2][63] && objects[2][24:17] == 8'd20 && objects[2][16:13] == 4'(saturated[c])
            && objects[2][12:0] == 0);
    end

    // Two jets far apart, the second seeded later with three displaced constituents
    foreach (ranks[r]) ranks[r] = 0;
    ranks[0] = charged_word(300, 0, 0, 0, 0);
    ranks[1] = charged_word(200, 500, 500, 0, 1);
    ranks[2] = charged_word(150, 510, 505, 0, 1);
    ranks[3] = charged_word(20, 5, 5, 0, 0);
    ranks[4] = charged_word(10, 490, 495, 0, 1);
    jets = bpf_model_jet_displaced_from_ranks(ranks, 8, displaced);
    bpf_model_objects_from_ranks(ranks, 8, 60, 525, 80, 10, 64, objects);
    check("displaced count per jet",
          jets == 2 && displaced[0] == 0 && displaced[1] == 3 && objects[2][62:47] == 16'd360 &&
          objects[2][16:13] == 4'd3 && objects[3][62:47] == 16'd320 && objects[3][16:13] == 0);
  endtask

  task automatic run_displaced();
    bpf_model_init(0);
    clear_payload();
    run_d0_edges();
    run_windows(1);
    run_windows(0);
    run_neighbours();
    run_invalid_vertex();
    run_jet_counts();
    void'(bpf_model_apb_write(REG_DISP_D0, 1023));
  endtask

  initial begin
    failures = bpf_model_selftest();
    run_dpi();
    run_taus();
    run_displaced();
    if (failures == 0) $display("PASS model_selftest");
    else $display("FAIL model_selftest: %0d failures", failures);
    $finish;
  end

endmodule
