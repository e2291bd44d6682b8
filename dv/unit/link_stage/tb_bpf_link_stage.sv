// Link stage: directed and random regions against a sequential model of the linking rules

module tb_bpf_link_stage
  import bpf_pkg::*;
#(
    // Built slots of each kind, below the capacities for the reduced-size build
    parameter int unsigned TRACKS = CAP_TRACK,
    parameter int unsigned HAD_CLUSTERS = CAP_HAD,
    parameter int unsigned EM_CLUSTERS = CAP_EM,
    parameter int unsigned MUONS = CAP_MUON
);

  `include "link_model.svh"

  localparam int unsigned LinkToPu = T_PU - T_LINK;
  localparam int unsigned StoreHold = SLOT_CLOCKS;
  localparam int unsigned MaxCycles = 400000;
  localparam int unsigned SourcePositions = 62 * 16;
  localparam bit Reduced = TRACKS < CAP_TRACK || HAD_CLUSTERS < CAP_HAD || EM_CLUSTERS < CAP_EM ||
      MUONS < CAP_MUON;

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  bpf_cfg_t          [1:0] cfg;
  bpf_sched_t              sched;
  bpf_region_store_t       store;
  logic                    store_valid;
  bpf_tag_t                store_tag;
  bpf_linked_t             linked;
  logic                    linked_valid;
  bpf_tag_t                linked_tag;

  always #1 clk = ~clk;

  bpf_link_stage #(
      .TRACKS      (TRACKS),
      .HAD_CLUSTERS(HAD_CLUSTERS),
      .EM_CLUSTERS (EM_CLUSTERS),
      .MUONS       (MUONS)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .sched_i       (sched),
      .store_i       (store),
      .store_valid_i (store_valid),
      .store_tag_i   (store_tag),
      .linked_o      (linked),
      .linked_valid_o(linked_valid),
      .linked_tag_o  (linked_tag)
  );

  // Region and configuration makers, in a class so that Verilator does not inline them
  class region_maker;

    // Random fill
    static function logic [127:0] random_bits();
      return {$urandom, $urandom, $urandom, $urandom};
    endfunction

    static function bpf_cfg_t random_cfg();
      logic [$bits(bpf_cfg_t)+31:0] bits;
      bpf_cfg_t value;
      for (int unsigned i = 0; i < $bits(bpf_cfg_t); i += 32) bits[i+:32] = $urandom;
      value = bits[$bits(bpf_cfg_t)-1:0];
      return value;
    endfunction

    static function bpf_region_store_t garbage_store();
      logic [$bits(bpf_region_store_t)+31:0] bits;
      bpf_region_store_t value;
      for (int unsigned i = 0; i < $bits(bpf_region_store_t); i += 32) bits[i+:32] = $urandom;
      value = bits[$bits(bpf_region_store_t)-1:0];
      return value;
    endfunction

    // Empty store, with garbage behind every valid bit
    static function bpf_region_store_t empty_store();
      bpf_region_store_t value;
      value = garbage_store();
      foreach (value.trk[s]) value.trk[s].valid = 1'b0;
      foreach (value.had[s]) value.had[s].valid = 1'b0;
      foreach (value.em[s]) value.em[s].valid = 1'b0;
      foreach (value.mu[s]) value.mu[s].valid = 1'b0;
      return value;
    endfunction

    static function bpf_cfg_t base_cfg();
      bpf_cfg_t value;
      value = random_cfg();
      value.limit_had = 8'd30;
      value.limit_em = 8'd20;
      value.limit_mu = 8'd20;
      foreach (value.res_thr[i]) value.res_thr[i] = 16'd16;
      return value;
    endfunction

    static function bpf_src_t make_src(int row, int link);
      bpf_src_t src;
      src.row  = 6'(row);
      src.link = 4'(link);
      return src;
    endfunction

    static function bpf_trk_t make_track(int pt, int eta, int phi, bpf_src_t src, bit core = 1'b1);
      bpf_trk_t value;
      value = random_bits() [$bits(bpf_trk_t)-1:0];
      value.valid = 1'b1;
      value.core = core;
      value.src = src;
      value.pt = bpf_pt_t'(pt);
      value.eta = bpf_eta_t'(eta);
      value.phi = bpf_phi_t'(phi);
      return value;
    endfunction

    static function bpf_calo_t make_calo(int et, int eta, int phi, bpf_src_t src, bit core = 1'b1);
      bpf_calo_t value;
      value = random_bits() [$bits(bpf_calo_t)-1:0];
      value.valid = 1'b1;
      value.core = core;
      value.src = src;
      value.et = bpf_pt_t'(et);
      value.eta = bpf_eta_t'(eta);
      value.phi = bpf_phi_t'(phi);
      return value;
    endfunction

    static function bpf_mu_t make_muon(int pt, int eta, int phi, bpf_src_t src, bit core = 1'b1);
      bpf_mu_t value;
      value = random_bits() [$bits(bpf_mu_t)-1:0];
      value.valid = 1'b1;
      value.core = core;
      value.src = src;
      value.pt = bpf_pt_t'(pt);
      value.eta = bpf_eta_t'(eta);
      value.phi = bpf_phi_t'(phi);
      return value;
    endfunction

    // Random regions: a few jets with objects scattered around them
    static function int random_value(int low, int high);
      return low + int'($urandom_range(0, high - low));
    endfunction

    static function int random_pt(int scale);
      int pick;
      pick = random_value(0, 99);
      if (pick < 80) return random_value(0, scale);
      if (pick < 95) return random_value(0, 10 * scale);
      return random_value(0, 65535);
    endfunction

    static function bpf_region_store_t random_store(int fill);
      bpf_region_store_t value;
      bit used[SourcePositions];
      int jet_eta[6];
      int jet_phi[6];
      int jets;
      int percent;
      int centre_eta;
      int centre_phi;
      int spread;
      bit grid;

      value = empty_store();
      if (fill == 0) return value;
      foreach (used[i]) used[i] = 1'b0;
      jets = random_value(1, 6);
      centre_eta = random_value(-700, 700);
      centre_phi = random_value(-720, 719);
      grid = random_value(0, 3) == 0;
      spread = random_value(0, 2) == 0 ? 20 : 40;
      for (int j = 0; j < jets; j++) begin
        jet_eta[j] = centre_eta + random_value(-120, 120);
        jet_phi[j] = centre_phi + random_value(-150, 150);
      end
      percent = fill == 2 ? 100 : random_value(20, 90);

      for (int kind = 0; kind < 4; kind++) begin
        int slots;
        slots = kind == 0 ? CAP_TRACK : kind == 1 ? CAP_HAD : kind == 2 ? CAP_EM : CAP_MUON;
        for (int s = 0; s < slots; s++) begin
          int j;
          int eta;
          int phi;
          int position;
          bpf_src_t src;
          bit core;
          if (random_value(0, 99) >= percent) continue;
          do position = random_value(0, SourcePositions - 1); while (used[position]);
          used[position] = 1'b1;
          src = make_src(position / 16, position % 16);
          j = random_value(0, jets - 1);
          if (grid) begin
            eta = jet_eta[j] + 6 * random_value(-4, 4);
            phi = jet_phi[j] + 6 * random_value(-4, 4);
          end else begin
            eta = jet_eta[j] + random_value(-spread, spread);
            phi = jet_phi[j] + random_value(-spread, spread);
          end
          phi = link_model::wrap_once(phi);
          // A few phi values arrive unwrapped
          if (phi < -416 && random_value(0, 49) == 0) phi += PHI_PERIOD;
          core = random_value(0, 99) < 70;
          case (kind)
            0: value.trk[s] = make_track(random_pt(800), eta, phi, src, core);
            1: value.had[s] = make_calo(random_pt(2000), eta, phi, src, core);
            2: value.em[s] = make_calo(random_pt(800), eta, phi, src, core);
            default: value.mu[s] = make_muon(random_pt(800), eta, phi, src, core);
          endcase
        end
      end
      return value;
    endfunction

    static function bpf_cfg_t random_event_cfg();
      bpf_cfg_t value;
      value = random_cfg();
      value.limit_had = random_limit();
      value.limit_em = random_limit();
      value.limit_mu = random_limit();
      foreach (value.res_thr[i]) begin
        int pick;
        pick = random_value(0, 19);
        value.res_thr[i] = pick == 0 ? 16'd0 : pick == 1 ? 16'hFFFF : 16'(random_value(0, 400));
      end
      return value;
    endfunction

    static function logic [7:0] random_limit();
      int pick;
      pick = random_value(0, 9);
      if (pick < 6) return 8'(random_value(0, 30));
      if (pick < 8) return 8'(random_value(31, 255));
      return 8'd30;
    endfunction

    // Directed regions
    static function bpf_region_store_t case_no_tracks();
      bpf_region_store_t value;
      value = empty_store();
      value.had[0] = make_calo(500, 0, 0, make_src(3, 2));
      value.had[1] = make_calo(500, 100, 100, make_src(4, 2), 1'b0);
      value.had[2] = make_calo(10, 200, 200, make_src(5, 2));
      value.em[0] = make_calo(300, 0, 5, make_src(3, 4));
      value.em[1] = make_calo(300, -100, -100, make_src(4, 4), 1'b0);
      value.mu[0] = make_muon(100, 0, 0, make_src(3, 5));
      return value;
    endfunction

    static function bpf_region_store_t case_track_above_et();
      bpf_region_store_t value;
      value = empty_store();
      value.trk[0] = make_track(400, 50, 50, make_src(1, 0));
      value.had[0] = make_calo(100, 50, 60, make_src(1, 2));
      return value;
    endfunction

    static function bpf_region_store_t case_threshold();
      bpf_region_store_t value;
      value = empty_store();
      value.trk[0] = make_track(200, 0, -400, make_src(1, 0));
      value.had[0] = make_calo(1000, 0, -395, make_src(1, 2));
      value.trk[1] = make_track(200, 0, -200, make_src(2, 0));
      value.had[1] = make_calo(1001, 0, -195, make_src(2, 2));
      value.trk[2] = make_track(5000, 0, 0, make_src(3, 0));
      value.had[2] = make_calo(60000, 0, 5, make_src(3, 2));
      value.trk[3] = make_track(5000, 0, 200, make_src(4, 0));
      value.had[3] = make_calo(59999, 0, 205, make_src(4, 2));
      return value;
    endfunction

    static function bpf_region_store_t case_photon_muon();
      bpf_region_store_t value;
      value = empty_store();
      value.trk[0] = make_track(300, 0, 0, make_src(1, 0));
      value.mu[0] = make_muon(290, 0, 2, make_src(1, 5));
      value.em[0] = make_calo(250, 3, 0, make_src(1, 4));
      value.had[1] = make_calo(700, 5, 0, make_src(1, 2));
      value.trk[1] = make_track(300, 0, 200, make_src(2, 0));
      value.em[1] = make_calo(220, 0, 205, make_src(2, 4));
      value.em[2] = make_calo(180, 0, 192, make_src(3, 4));
      value.had[0] = make_calo(600, 0, 210, make_src(2, 2));
      return value;
    endfunction

    // Displaced muon, electron and two hadrons in one cluster, one of them displaced, beside a
    // prompt hadron
    static function bpf_region_store_t case_displaced();
      bpf_region_store_t value;
      value = empty_store();
      value.trk[0] = make_track(300, 0, 0, make_src(1, 0));
      value.mu[0] = make_muon(290, 0, 2, make_src(1, 5));
      value.trk[1] = make_track(300, 0, 200, make_src(2, 0));
      value.em[0] = make_calo(250, 0, 205, make_src(2, 4));
      value.trk[2] = make_track(200, 0, -400, make_src(3, 0));
      value.trk[3] = make_track(100, 0, -405, make_src(3, 1));
      value.had[0] = make_calo(1000, 0, -402, make_src(3, 2));
      value.trk[4] = make_track(50, 300, 300, make_src(4, 0));
      for (int s = 0; s < 5; s++) value.trk[s].displaced = s < 3;
      return value;
    endfunction

    // In every tie the object in the lower slot has the higher input position
    static function bpf_region_store_t case_ties();
      bpf_region_store_t value;
      value = empty_store();
      value.trk[0] = make_track(100, 0, -300, make_src(1, 0));
      value.had[0] = make_calo(500, 0, -290, make_src(9, 3));
      value.had[1] = make_calo(500, 0, -310, make_src(2, 3));
      value.mu[0] = make_muon(100, 0, 0, make_src(1, 5));
      value.trk[2] = make_track(100, 0, 5, make_src(8, 1));
      value.trk[3] = make_track(100, 0, -5, make_src(8, 0));
      value.em[0] = make_calo(150, 0, 300, make_src(1, 4));
      value.trk[4] = make_track(100, 0, 306, make_src(9, 0));
      value.trk[5] = make_track(100, 0, 294, make_src(4, 1));
      value.trk[6] = make_track(100, 0, 500, make_src(5, 0));
      value.em[1] = make_calo(210, 0, 506, make_src(7, 4));
      value.em[2] = make_calo(190, 0, 494, make_src(6, 4));
      return value;
    endfunction

    // Reduced build only: in each group the closest partner of a built object sits in the first
    // slot that is not built, so every result below changes if that slot is linked.
    static function bpf_region_store_t case_unbuilt();
      bpf_region_store_t value;
      int track;
      int cluster;
      int em;
      int muon;
      track = TRACKS;
      cluster = HAD_CLUSTERS;
      em = EM_CLUSTERS;
      muon = MUONS;
      value = empty_store();

      // Track above the built ones next to a built cluster
      value.had[0] = make_calo(500, 0, -400, make_src(1, 2));
      value.trk[0] = make_track(100, 0, -395, make_src(1, 0));
      value.trk[track] = make_track(200, 0, -405, make_src(2, 0));

      // Cluster above the built ones, closer to the track than a built cluster
      value.trk[1] = make_track(100, 0, -200, make_src(3, 0));
      value.had[cluster] = make_calo(500, 0, -198, make_src(3, 2));
      value.had[1] = make_calo(300, 0, -190, make_src(4, 2));

      // EM cluster above the built ones on a track
      value.trk[2] = make_track(100, 0, 0, make_src(5, 0));
      value.em[em] = make_calo(150, 0, 3, make_src(5, 4));

      // Muon above the built ones on a track that also has a built EM cluster
      value.trk[3] = make_track(100, 0, 200, make_src(6, 0));
      value.mu[muon] = make_muon(100, 0, 202, make_src(6, 5));
      value.em[1] = make_calo(150, 0, 205, make_src(6, 4));
      return value;
    endfunction

    static function bpf_region_store_t case_limits();
      bpf_region_store_t value;
      value = empty_store();
      value.trk[0] = make_track(100, 0, -400, make_src(1, 0));
      value.had[0] = make_calo(500, 0, -370, make_src(1, 2));
      value.trk[1] = make_track(100, 0, -200, make_src(2, 0));
      value.had[1] = make_calo(500, 31, -200, make_src(2, 2));
      value.trk[2] = make_track(100, 0, 0, make_src(3, 0));
      value.had[2] = make_calo(500, 3, 30, make_src(3, 2));
      value.trk[3] = make_track(100, 0, 200, make_src(4, 0));
      value.em[0] = make_calo(150, 18, 225, make_src(4, 4));
      value.trk[4] = make_track(100, 0, 400, make_src(5, 0));
      value.em[1] = make_calo(150, 0, 430, make_src(5, 4));
      value.trk[5] = make_track(100, 0, 631, make_src(6, 0));
      value.mu[0] = make_muon(100, 0, 600, make_src(6, 5));
      value.trk[6] = make_track(100, 0, -600, make_src(7, 0));
      value.mu[1] = make_muon(100, -30, -600, make_src(7, 5));
      return value;
    endfunction

    static function bpf_region_store_t case_phi_wrap();
      bpf_region_store_t value;
      value = empty_store();
      value.trk[0] = make_track(100, 100, 715, make_src(1, 0));
      value.had[0] = make_calo(500, 100, -715, make_src(1, 2));
      value.trk[1] = make_track(100, -100, -720, make_src(2, 0));
      value.had[1] = make_calo(500, -100, 710, make_src(2, 2));
      // Unwrapped phi 1000 is -440
      value.trk[2] = make_track(100, 300, 1000, make_src(3, 0));
      value.had[2] = make_calo(500, 300, -430, make_src(3, 2));
      return value;
    endfunction

    // Cluster C, track T1, EM cluster E and track T2 along phi, T2 with the lower position
    static function bpf_region_store_t case_chain(bit with_t2, int step_phi[4]);
      bpf_region_store_t value;
      value = empty_store();
      value.had[0] = make_calo(800, 0, step_phi[0], make_src(10, 2));
      value.trk[0] = make_track(200, 0, step_phi[1], make_src(7, 0), 1'b0);
      value.em[0] = make_calo(120, 0, step_phi[2], make_src(5, 4), 1'b0);
      if (with_t2) value.trk[1] = make_track(150, 0, step_phi[3], make_src(3, 0), 1'b0);
      return value;
    endfunction


    static function int random_fill();
      int pick;
      pick = random_value(0, 19);
      return pick == 0 ? 0 : pick < 5 ? 2 : 1;
    endfunction

  endclass

  class link_event;
    string             name;
    int unsigned       link_cycle;
    bpf_tag_t          tag;
    bpf_region_store_t store;
    bpf_region_store_t built;
    bpf_cfg_t          cfg;
    link_result_t      want;
  endclass

  // Traffic state
  int unsigned       now = 0;
  int unsigned       errors = 0;
  int unsigned       checks = 0;
  int unsigned       handoffs = 0;
  int unsigned       scheduled = 0;
  int unsigned       dropped = 0;
  int unsigned       dropped_in_flight = 0;
  int unsigned       next_seq = 0;
  int unsigned       last_link = 0;
  bit                any_link = 1'b0;
  link_event         to_link                     [$];
  link_event         to_hand                     [$];
  bit                holding = 1'b0;
  int unsigned       hold_until = 0;
  bit                stable_check = 1'b0;
  int unsigned       stable_until = 0;
  bpf_linked_t       last_linked;
  bpf_tag_t          last_tag;
  bit          [1:0] scramble = 2'b00;

  // Counts of checked situations
  int unsigned       seen_share_below = 0;
  int unsigned       seen_negative = 0;
  int unsigned       seen_neutral = 0;
  int unsigned       seen_photon = 0;
  int unsigned       seen_electron = 0;
  int unsigned       seen_muon = 0;
  int unsigned       seen_unbuilt = 0;
  int unsigned       seen_displaced_hadron = 0;
  int unsigned       seen_displaced_electron = 0;
  int unsigned       seen_displaced_muon = 0;

  function automatic void report(string what);
    errors++;
    if (errors <= 30) $display("error: cycle %0d: %s", now, what);
  endfunction

  // Event creation
  function automatic link_event new_event(string name, bpf_region_store_t value, bit epoch);
    link_event ev;
    ev = new();
    ev.name = name;
    ev.store = value;
    ev.tag.seq = 3'(next_seq);
    ev.tag.epoch = epoch;
    ev.tag.slot = 10'($urandom_range(0, SLOTS_PER_ORBIT - 1));
    ev.tag.bx = 12'($urandom_range(0, BX_PER_ORBIT - 1));
    ev.tag.orbit = 24'($urandom);
    ev.cfg = cfg[epoch];
    ev.built = link_model::built_store(value, TRACKS, HAD_CLUSTERS, EM_CLUSTERS, MUONS);
    ev.want = link_model::run(ev.built, ev.cfg);
    if (Reduced && unbuilt_matters(link_model::run(value, ev.cfg), ev.want)) seen_unbuilt++;
    next_seq++;
    return ev;
  endfunction

  // Whether the objects of the slots not built would have changed a result of a built slot
  function automatic bit unbuilt_matters(link_result_t full, link_result_t built);
    for (int s = 0; s < TRACKS; s++) begin
      if (full.linked.trk[s] != built.linked.trk[s]) return 1'b1;
    end
    for (int h = 0; h < HAD_CLUSTERS; h++) begin
      if (full.linked.neu[h] != built.linked.neu[h]) return 1'b1;
      if (full.linked.had_share[h] != built.linked.had_share[h]) return 1'b1;
    end
    for (int g = 0; g < EM_CLUSTERS; g++) begin
      if (full.linked.neu[CAP_HAD+g] != built.linked.neu[CAP_HAD+g]) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic schedule(link_event ev, int unsigned gap);
    int unsigned earliest;
    earliest = now + 2;
    if (any_link && last_link + gap > earliest) earliest = last_link + gap;
    ev.link_cycle = earliest;
    last_link = earliest;
    any_link = 1'b1;
    to_link.push_back(ev);
    scheduled++;
  endtask

  task automatic wait_idle();
    while (to_link.size() != 0 || to_hand.size() != 0 || (stable_check && now <= stable_until)) begin
      @(negedge clk);
    end
    repeat (4) @(negedge clk);
  endtask

  // Checks of one handoff
  function automatic void compare(link_event ev);
    string where;
    checks++;
    if (linked_tag !== ev.tag)
      report($sformatf("%s: tag %h, want %h", ev.name, linked_tag, ev.tag));
    for (int s = 0; s < CAP_TRACK; s++) begin
      if (linked.trk[s] !== ev.want.linked.trk[s]) begin
        report($sformatf(
               "%s: trk[%0d] %p, want %p", ev.name, s, linked.trk[s], ev.want.linked.trk[s]));
      end
    end
    for (int n = 0; n < NUM_NEUTRALS; n++) begin
      if (linked.neu[n] !== ev.want.linked.neu[n]) begin
        where = n < CAP_HAD ?
            $sformatf("neu[%0d] (hadronic %0d, sum %0d)", n, n, ev.want.charged_sum[n]) :
            $sformatf("neu[%0d] (EM %0d)", n, n - CAP_HAD);
        report($sformatf("%s: %s %p, want %p", ev.name, where, linked.neu[n], ev.want.linked.neu[n]
               ));
      end
    end
    for (int h = 0; h < CAP_HAD; h++) begin
      if (linked.had_share[h] !== ev.want.linked.had_share[h]) begin
        report($sformatf(
               "%s: had_share[%0d] %0d, want %0d",
               ev.name,
               h,
               linked.had_share[h],
               ev.want.linked.had_share[h]
               ));
      end
    end

    // Energy invariant on every cluster
    for (int h = 0; h < CAP_HAD; h++) begin
      int neutral;
      if (!ev.built.had[h].valid) begin
        if (linked.had_share[h] !== '0)
          report($sformatf("%s: share of empty slot %0d", ev.name, h));
        continue;
      end
      neutral = ev.built.had[h].core ? (linked.neu[h].valid ? int'(linked.neu[h].pt) : 0)
          : ev.want.neutral_pt[h];
      if (int'(linked.had_share[h]) + neutral != int'(ev.built.had[h].et)) begin
        report($sformatf(
               "%s: cluster %0d share %0d + neutral %0d != ET %0d",
               ev.name,
               h,
               linked.had_share[h],
               neutral,
               ev.built.had[h].et
               ));
      end
      if (ev.want.charged_sum[h] > int'(ev.built.had[h].et)) seen_negative++;
      if (linked.had_share[h] < ev.built.had[h].et) seen_share_below++;
    end

    for (int n = 0; n < NUM_NEUTRALS; n++) begin
      if (linked.neu[n].valid && n < CAP_HAD) seen_neutral++;
      if (linked.neu[n].valid && n >= CAP_HAD) seen_photon++;
    end
    for (int s = 0; s < CAP_TRACK; s++) begin
      if (linked.trk[s].valid && linked.trk[s].pid == PID_ELECTRON) seen_electron++;
      if (linked.trk[s].valid && linked.trk[s].pid == PID_MUON) seen_muon++;
      if (linked.trk[s].valid && linked.trk[s].displaced) begin
        case (linked.trk[s].pid)
          PID_HADRON: seen_displaced_hadron++;
          PID_ELECTRON: seen_displaced_electron++;
          PID_MUON: seen_displaced_muon++;
          default: ;
        endcase
      end
    end
    check_by_hand(ev);
  endfunction

  // Expectations of the directed cases, worked out by hand from the rules
  function automatic void expect_pid(link_event ev, int slot, bpf_pid_e pid);
    checks++;
    if (!linked.trk[slot].valid || linked.trk[slot].pid != pid) begin
      report($sformatf(
             "%s: by hand, trk[%0d] pid %s, want %s",
             ev.name,
             slot,
             linked.trk[slot].pid.name(),
             pid.name()
             ));
    end
  endfunction

  function automatic void expect_neutral(link_event ev, int index, int pt);
    checks++;
    if (pt < 0 ? linked.neu[index].valid
        : (!linked.neu[index].valid || int'(linked.neu[index].pt) != pt)) begin
      report($sformatf(
             "%s: by hand, neu[%0d] valid %0b pt %0d, want %0d",
             ev.name,
             index,
             linked.neu[index].valid,
             linked.neu[index].pt,
             pt
             ));
    end
  endfunction

  function automatic void expect_share(link_event ev, int cluster, int value);
    checks++;
    if (int'(linked.had_share[cluster]) != value) begin
      report($sformatf(
             "%s: by hand, had_share[%0d] %0d, want %0d",
             ev.name,
             cluster,
             linked.had_share[cluster],
             value
             ));
    end
  endfunction

  function automatic void check_by_hand(link_event ev);
    case (ev.name)
      "empty": begin
        checks++;
        if (linked !== '0) report("empty: output not all zero");
      end
      "no_tracks": begin
        expect_neutral(ev, 0, 500);
        expect_share(ev, 0, 0);
        expect_neutral(ev, 1, -1);
        expect_share(ev, 1, 0);
        expect_neutral(ev, 2, -1);
        expect_share(ev, 2, 10);
        expect_neutral(ev, CAP_HAD + 0, 300);
        expect_neutral(ev, CAP_HAD + 1, -1);
        for (int s = 0; s < CAP_TRACK; s++) begin
          if (linked.trk[s].valid) report("no_tracks: a track appeared");
        end
      end
      "track_above_et": begin
        expect_pid(ev, 0, PID_HADRON);
        expect_neutral(ev, 0, -1);
        expect_share(ev, 0, 100);
      end
      "threshold": begin
        expect_neutral(ev, 0, -1);
        expect_share(ev, 0, 1000);
        expect_neutral(ev, 1, 801);
        expect_share(ev, 1, 200);
        expect_neutral(ev, 2, 55000);
        expect_share(ev, 2, 5000);
        expect_neutral(ev, 3, -1);
        expect_share(ev, 3, 59999);
      end
      "photon_muon": begin
        expect_pid(ev, 0, PID_MUON);
        expect_pid(ev, 1, PID_ELECTRON);
        expect_neutral(ev, CAP_HAD + 0, 250);
        expect_neutral(ev, CAP_HAD + 1, -1);
        expect_neutral(ev, CAP_HAD + 2, 180);
        expect_neutral(ev, 0, 600);
        expect_neutral(ev, 1, 700);
      end
      "displaced": begin
        expect_pid(ev, 0, PID_MUON);
        expect_pid(ev, 1, PID_ELECTRON);
        expect_pid(ev, 2, PID_HADRON);
        expect_pid(ev, 3, PID_HADRON);
        expect_pid(ev, 4, PID_HADRON);
        for (int s = 0; s < CAP_TRACK; s++) begin
          checks++;
          if (linked.trk[s].displaced !== (s < 3)) begin
            report($sformatf("displaced: by hand, trk[%0d] displaced %b", s, linked.trk[s].displaced
                   ));
          end
        end
        expect_neutral(ev, 0, 700);
        expect_share(ev, 0, 300);
        expect_neutral(ev, CAP_HAD + 0, -1);
      end
      "ties": begin
        expect_neutral(ev, 0, 500);
        expect_neutral(ev, 1, 400);
        expect_share(ev, 1, 100);
        expect_pid(ev, 2, PID_HADRON);
        expect_pid(ev, 3, PID_MUON);
        expect_pid(ev, 4, PID_HADRON);
        expect_pid(ev, 5, PID_ELECTRON);
        expect_neutral(ev, CAP_HAD + 0, -1);
        expect_pid(ev, 6, PID_ELECTRON);
        expect_neutral(ev, CAP_HAD + 1, 210);
        expect_neutral(ev, CAP_HAD + 2, -1);
      end
      "limits_clamped": begin
        expect_neutral(ev, 0, 400);
        expect_neutral(ev, 1, 500);
        expect_neutral(ev, 2, 500);
        expect_pid(ev, 3, PID_HADRON);
        expect_neutral(ev, CAP_HAD + 0, 150);
        expect_pid(ev, 4, PID_ELECTRON);
        expect_neutral(ev, CAP_HAD + 1, -1);
        expect_pid(ev, 5, PID_HADRON);
        expect_pid(ev, 6, PID_MUON);
      end
      "phi_wrap": begin
        expect_neutral(ev, 0, 400);
        expect_neutral(ev, 1, 400);
        expect_neutral(ev, 2, 400);
        expect_share(ev, 2, 100);
      end
      "chain_all": begin
        expect_pid(ev, 0, PID_HADRON);
        expect_pid(ev, 1, PID_ELECTRON);
        expect_neutral(ev, 0, 600);
        expect_share(ev, 0, 200);
        expect_neutral(ev, CAP_HAD + 0, -1);
      end
      "chain_partial": begin
        expect_pid(ev, 0, PID_ELECTRON);
        expect_neutral(ev, 0, 800);
        expect_share(ev, 0, 0);
        expect_neutral(ev, CAP_HAD + 0, -1);
      end
      "chain_clamp_all": begin
        expect_pid(ev, 0, PID_HADRON);
        expect_pid(ev, 1, PID_ELECTRON);
        expect_neutral(ev, 0, 800);
      end
      "chain_clamp_partial": begin
        expect_pid(ev, 0, PID_ELECTRON);
        expect_neutral(ev, 0, 800);
      end
      "unbuilt": begin
        int track;
        track = TRACKS;
        expect_pid(ev, 0, PID_HADRON);
        expect_neutral(ev, 0, 400);
        expect_share(ev, 0, 100);
        checks++;
        if (linked.trk[track] !== '0) report("unbuilt: a track above the built slots appeared");
        expect_pid(ev, 1, PID_HADRON);
        expect_neutral(ev, 1, 200);
        expect_share(ev, 1, 100);
        expect_neutral(ev, HAD_CLUSTERS, -1);
        expect_share(ev, HAD_CLUSTERS, 0);
        expect_pid(ev, 2, PID_HADRON);
        expect_neutral(ev, CAP_HAD + EM_CLUSTERS, -1);
        expect_pid(ev, 3, PID_ELECTRON);
        expect_neutral(ev, CAP_HAD + 1, -1);
      end
      default: ;
    endcase
  endfunction

  // Schedule driver and output checker, one pass per clock on the falling edge
  always @(negedge clk) begin
    bit pu_now;
    link_event pu_event;
    pu_now = rst_n && to_hand.size() != 0 && to_hand[0].link_cycle + LinkToPu == now;
    if (pu_now) pu_event = to_hand.pop_front();

    // Outputs of this clock
    if (linked_valid !== pu_now) begin
      report($sformatf("linked_valid %b, want %b", linked_valid, pu_now));
    end
    if (pu_now) begin
      compare(pu_event);
      handoffs++;
      last_linked = linked;
      last_tag = linked_tag;
      stable_check = 1'b1;
      stable_until = now + SLOT_CLOCKS - 1;
    end else if (stable_check && now <= stable_until && rst_n) begin
      if (linked !== last_linked || linked_tag !== last_tag) begin
        report("linked output changed within 66 clocks of its handoff");
      end
    end

    // Inputs of this clock
    sched = '0;
    store_valid = 1'b0;
    if (!rst_n) begin
      dropped += to_link.size() + to_hand.size();
      dropped_in_flight += to_hand.size();
      to_link.delete();
      to_hand.delete();
      holding = 1'b0;
      stable_check = 1'b0;
    end
    if (to_link.size() != 0 && to_link[0].link_cycle == now) begin
      link_event ev;
      ev = to_link.pop_front();
      sched.link.pulse = 1'b1;
      sched.link.tag = ev.tag;
      sched.store.pulse = 1'b1;
      sched.store.tag = ev.tag;
      store_valid = 1'b1;
      store_tag = ev.tag;
      store = ev.store;
      holding = 1'b1;
      hold_until = now + StoreHold - 1;
      to_hand.push_back(ev);
    end else if (!holding || now > hold_until) begin
      holding = 1'b0;
      store = region_maker::garbage_store();
      store_tag = bpf_tag_t'(region_maker::random_bits());
    end
    if (pu_now) begin
      sched.pu.pulse = 1'b1;
      sched.pu.tag   = pu_event.tag;
    end
    for (int bank = 0; bank < 2; bank++) begin
      if (scramble[bank]) cfg[bank] = region_maker::random_cfg();
    end

    now++;
    if (now > MaxCycles) $fatal(1, "FAIL link_stage: watchdog after %0d cycles", now);
  end

  // Track-calorimeter results of each half
  // The charged sums read each half at fixed steps, so a half may only change on the clock its
  // group strobe is high. The link stage's outputs would not show a half that changed early.
  logic [CAP_TRACK-1:0]                      held_valid;
  logic [CAP_TRACK-1:0][$clog2(CAP_HAD)-1:0] held_index;
  bit                                        held_known = 1'b0;

  always @(negedge clk) begin
    for (int group = 0; group < 2; group++) begin
      for (int lane = 0; lane < CAP_TRACK / 2; lane++) begin
        int slot;
        slot = group * CAP_TRACK / 2 + lane;
        if (held_known && !u_dut.group_done[group] &&
            (u_dut.tkcalo_valid[slot] !== held_valid[slot] ||
             u_dut.tkcalo_index[slot] !== held_index[slot])) begin
          report($sformatf("linker result of track %0d changed without its group strobe", slot));
        end
      end
    end
    held_valid = u_dut.tkcalo_valid;
    held_index = u_dut.tkcalo_index;
    held_known = 1'b1;
  end

  task automatic run_one(string name, bpf_region_store_t value, bpf_cfg_t bank);
    wait_idle();
    cfg[0] = bank;
    schedule(new_event(name, value, 1'b0), SLOT_CLOCKS);
  endtask

  task automatic run_directed();
    bpf_cfg_t bank;
    int near_phi[4];
    int far_phi[4];
    scramble = 2'b10;

    run_one("empty", region_maker::empty_store(), region_maker::base_cfg());
    run_one("no_tracks", region_maker::case_no_tracks(), region_maker::base_cfg());
    run_one("track_above_et", region_maker::case_track_above_et(), region_maker::base_cfg());
    bank = region_maker::base_cfg();
    bank.res_thr[3] = 16'd800;
    bank.res_thr[63] = 16'd54999;
    run_one("threshold", region_maker::case_threshold(), bank);
    run_one("photon_muon", region_maker::case_photon_muon(), region_maker::base_cfg());
    run_one("ties", region_maker::case_ties(), region_maker::base_cfg());
    run_one("displaced", region_maker::case_displaced(), region_maker::base_cfg());
    bank = region_maker::base_cfg();
    bank.limit_had = 8'd200;
    bank.limit_em = 8'd45;
    bank.limit_mu = 8'd255;
    run_one("limits_clamped", region_maker::case_limits(), bank);
    run_one("phi_wrap", region_maker::case_phi_wrap(), region_maker::base_cfg());

    bank = region_maker::base_cfg();
    bank.limit_em = 8'd22;
    near_phi = '{238, 268, 290, 312};
    run_one("chain_all", region_maker::case_chain(1'b1, near_phi), bank);
    run_one("chain_partial", region_maker::case_chain(1'b0, near_phi), bank);
    bank = region_maker::base_cfg();
    bank.limit_had = 8'd40;
    bank.limit_em = 8'd40;
    far_phi = '{238, 276, 306, 336};
    run_one("chain_clamp_all", region_maker::case_chain(1'b1, far_phi), bank);
    run_one("chain_clamp_partial", region_maker::case_chain(1'b0, far_phi), bank);
    if (Reduced) begin
      run_one("unbuilt", region_maker::case_unbuilt(), region_maker::base_cfg());
    end

    // The same cases back to back
    wait_idle();
    cfg[0] = region_maker::base_cfg();
    schedule(new_event("no_tracks", region_maker::case_no_tracks(), 1'b0), SLOT_CLOCKS);
    schedule(new_event("track_above_et", region_maker::case_track_above_et(), 1'b0), SLOT_CLOCKS);
    schedule(new_event("photon_muon", region_maker::case_photon_muon(), 1'b0), SLOT_CLOCKS);
    schedule(new_event("ties", region_maker::case_ties(), 1'b0), SLOT_CLOCKS);
    schedule(new_event("empty", region_maker::empty_store(), 1'b0), SLOT_CLOCKS);
    schedule(new_event("phi_wrap", region_maker::case_phi_wrap(), 1'b0), SLOT_CLOCKS);
    wait_idle();
    scramble = 2'b00;
  endtask


  // Bursts of random regions: one epoch with the other bank scrambled, or both epochs mixed
  task automatic run_random(int unsigned events, bit back_to_back);
    int unsigned done_events;
    done_events = 0;
    while (done_events < events) begin
      int unsigned burst;
      bit mixed;
      bit epoch;
      wait_idle();
      cfg[0] = region_maker::random_event_cfg();
      cfg[1] = region_maker::random_event_cfg();
      mixed = region_maker::random_value(0, 1) == 1;
      epoch = region_maker::random_value(0, 1) == 1;
      scramble = mixed ? 2'b00 : (epoch ? 2'b01 : 2'b10);
      burst = region_maker::random_value(4, 16);
      for (int unsigned i = 0; i < burst && done_events < events; i++) begin
        bit event_epoch;
        int unsigned gap;
        event_epoch = mixed ? region_maker::random_value(0, 1) == 1 : epoch;
        gap = back_to_back || region_maker::random_value(0, 1) == 0 ? SLOT_CLOCKS :
            SLOT_CLOCKS + region_maker::random_value(1, 40);
        schedule(new_event(
                 "random", region_maker::random_store(region_maker::random_fill()), event_epoch),
                 gap);
        done_events++;
      end
    end
    wait_idle();
    scramble = 2'b00;
  endtask

  // Resets at random points of back-to-back traffic
  task automatic run_reset(int unsigned rounds);
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned offset;
      cfg[0] = region_maker::random_event_cfg();
      cfg[1] = region_maker::random_event_cfg();
      for (int i = 0; i < 6; i++) begin
        schedule(new_event(
                 "reset_traffic",
                 region_maker::random_store(
                     region_maker::random_fill()
                 ),
                 region_maker::random_value(
                     0, 1) == 1
                 ), SLOT_CLOCKS);
      end
      offset = region_maker::random_value(1, 5 * SLOT_CLOCKS);
      repeat (offset) @(negedge clk);
      // Both reset edges are placed a quarter clock after a falling edge. On the falling edge
      // itself the checker could see the new reset with the outputs of the old one.
      #0.5 rst_n = 1'b0;
      repeat (region_maker::random_value(1, 8)) @(negedge clk);
      if (linked_valid !== 1'b0) report("linked_valid during reset");
      #0.5 rst_n = 1'b1;
      any_link = 1'b0;
      repeat (2) @(negedge clk);
      for (int i = 0; i < 3; i++) begin
        schedule(new_event(
                 "after_reset",
                 region_maker::random_store(
                     region_maker::random_fill()
                 ),
                 region_maker::random_value(
                     0, 1) == 1
                 ), SLOT_CLOCKS);
      end
      wait_idle();
    end
  endtask

  initial begin
    string test_case;
    int unsigned events;
    if (!$value$plusargs("case=%s", test_case)) test_case = "all";
    if (!$value$plusargs("events=%d", events)) events = 200;
    if (Reduced && (TRACKS < 4 || TRACKS >= CAP_TRACK || HAD_CLUSTERS < 2 ||
                    HAD_CLUSTERS >= CAP_HAD || EM_CLUSTERS < 2 || EM_CLUSTERS >= CAP_EM ||
                    MUONS >= CAP_MUON)) begin
      $fatal(1, "FAIL link_stage: a reduced build needs 4 tracks, 2 hadronic and 2 EM clusters %s",
             "and fewer slots than the capacity of every kind");
    end
    cfg[0] = region_maker::base_cfg();
    cfg[1] = region_maker::base_cfg();
    sched = '0;
    store = region_maker::empty_store();
    store_valid = 1'b0;
    store_tag = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    if (test_case == "directed" || test_case == "all") run_directed();
    if (test_case == "random" || test_case == "all") run_random(events, 1'b0);
    if (test_case == "timing" || test_case == "all") run_random(events, 1'b1);
    if (test_case == "reset" || test_case == "all") run_reset(6);
    wait_idle();

    $display("%0d events, %0d handoffs, %0d dropped by reset, %0d checks, %0d errors", scheduled,
             handoffs, dropped, checks, errors);
    $display("seen: %0d neutrals, %0d photons, %0d electrons, %0d muons, %0d negative residuals",
             seen_neutral, seen_photon, seen_electron, seen_muon, seen_negative);
    $display("seen displaced: %0d hadrons, %0d electrons, %0d muons", seen_displaced_hadron,
             seen_displaced_electron, seen_displaced_muon);
    if (Reduced) begin
      $display("built slots %0d tracks, %0d hadronic, %0d EM, %0d muons; %0d events changed by %s",
               TRACKS, HAD_CLUSTERS, EM_CLUSTERS, MUONS, seen_unbuilt, "the slots not built");
    end
    if (handoffs + dropped != scheduled) report("some events were not handed over");
    if (handoffs == 0) report("no event was handed over");
    if (test_case != "directed" && test_case != "reset" &&
        (seen_neutral == 0 || seen_photon == 0 || seen_electron == 0 || seen_muon == 0 ||
         seen_negative == 0 || seen_share_below == 0)) begin
      report("random traffic did not reach every identity and residual case");
    end
    if (test_case != "reset" && (seen_displaced_hadron == 0 || seen_displaced_electron == 0 ||
                                 seen_displaced_muon == 0)) begin
      report("no displaced track of every identity was handed over");
    end
    if (Reduced && test_case != "reset" && seen_unbuilt == 0) begin
      report("no event had an object above the built slots that would change a result");
    end
    if (test_case == "reset" && dropped_in_flight == 0) report("no reset hit traffic in flight");
    if (errors == 0) $display("PASS link_stage_%s", test_case);
    else $display("FAIL link_stage_%s", test_case);
    $finish;
  end

endmodule
