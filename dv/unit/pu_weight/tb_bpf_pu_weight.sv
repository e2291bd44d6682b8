// Pile-up weighting against the C model: random and directed regions, schedule and reset

module tb_bpf_pu_weight;
  import bpf_pkg::*;

  import "DPI-C" function void pum_set_track(
    input int slot,
    input int valid,
    input int core,
    input int pid,
    input int pt,
    input int eta,
    input int phi,
    input int z0,
    input int charge
  );
  import "DPI-C" function void pum_set_displaced(
    input int slot,
    input int displaced
  );
  import "DPI-C" function void pum_set_neutral(
    input int index,
    input int valid,
    input int pid,
    input int pt,
    input int eta,
    input int phi
  );
  import "DPI-C" function void pum_set_vertex(
    input int valid,
    input int z,
    input int frac
  );
  import "DPI-C" function void pum_set_config(
    input int z_cut,
    input int neutral_pt_min
  );
  import "DPI-C" function void pum_set_disp_zcut(input int z_cut);
  import "DPI-C" function void pum_set_bin(
    input int bin,
    input int median,
    input int inverse_rms
  );
  import "DPI-C" function void pum_run();
  import "DPI-C" function longint unsigned pum_cand(input int index);
  import "DPI-C" function int pum_weight(input int index);
  import "DPI-C" function longint pum_alpha(input int index);
  import "DPI-C" function real pum_reference(input int index);
  import "DPI-C" function int pum_cover_items();
  import "DPI-C" function longint pum_coverage(input int item);
  import "DPI-C" function string pum_cover_name(input int item);

  localparam int unsigned NumCands = NUM_REGION_CANDS;
  localparam int unsigned MaxCycles = 2_000_000;
  localparam longint NoAlpha = -(64'sd1 <<< 62);

  // Event under test
  class pu_event;
    string                      name;
    int unsigned                w;
    bpf_tag_t                   tag;
    bpf_linked_t                linked;
    bpf_vertex_t                vertex;
    bpf_cfg_t                   cfg;
    bpf_cand_t   [NumCands-1:0] expected;
    real                        reference[NUM_NEUTRALS];
    bit                         accuracy;
  endclass

  logic                       clk = 1'b0;
  logic                       rst_n;
  bpf_cfg_t    [         1:0] cfg;
  bpf_sched_t                 sched;
  bpf_linked_t                linked;
  logic                       linked_valid;
  bpf_tag_t                   linked_tag;
  bpf_vertex_t                vertex;
  logic                       vertex_valid;
  bpf_tag_t                   vertex_tag;
  bpf_cand_t   [NumCands-1:0] cands;
  logic                       cands_valid;
  bpf_tag_t                   cands_tag;

  always #1.134 clk = ~clk;

  bpf_pu_weight u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .sched_i       (sched),
      .linked_i      (linked),
      .linked_valid_i(linked_valid),
      .linked_tag_i  (linked_tag),
      .vertex_i      (vertex),
      .vertex_valid_i(vertex_valid),
      .vertex_tag_i  (vertex_tag),
      .cands_o       (cands),
      .cands_valid_o (cands_valid),
      .cands_tag_o   (cands_tag)
  );

  int unsigned now = 0;

  // Event generation, one object for the whole run
  class pu_factory;
    logic [2:0] next_seq = '0;
    int unsigned lone_lane_flat = 0;
    int unsigned displaced_model_errors = 0;
    int unsigned displaced_insensitive = 0;

    function int rand_range(int low, int high);
      return low + int'($urandom_range(high - low));
    endfunction

    function int wrap_phi(int value);
      if (value >= 720) return value - 1440;
      if (value < -720) return value + 1440;
      return value;
    endfunction

    function int clamp(int value, int low, int high);
      return value < low ? low : (value > high ? high : value);
    endfunction

    function bpf_cfg_t random_cfg();
      logic [$bits(bpf_cfg_t)+31:0] bits;
      for (int unsigned i = 0; i < $bits(bpf_cfg_t); i += 32) bits[i+:32] = $urandom;
      return bpf_cfg_t'(bits[$bits(bpf_cfg_t)-1:0]);
    endfunction

    function bpf_linked_t random_linked();
      logic [$bits(bpf_linked_t)+31:0] bits;
      for (int unsigned i = 0; i < $bits(bpf_linked_t); i += 32) bits[i+:32] = $urandom;
      return bpf_linked_t'(bits[$bits(bpf_linked_t)-1:0]);
    endfunction

    function bpf_tag_t new_tag();
      bpf_tag_t tag;
      tag      = bpf_tag_t'({$urandom, $urandom});
      tag.seq  = next_seq;
      next_seq = next_seq + 3'd1;
      return tag;
    endfunction

    function bpf_pid_e charged_pid();
      case ($urandom_range(
          2
      ))
        0: return PID_HADRON;
        1: return PID_ELECTRON;
        default: return PID_MUON;
      endcase
    endfunction

    function int random_pt();
      int unsigned pick;
      pick = $urandom_range(99);
      if (pick < 5) return 0;
      if (pick < 70) return rand_range(1, 100);
      if (pick < 92) return rand_range(100, 4095);
      return rand_range(4096, 65535);
    endfunction

    // Empty region: every slot invalid, with random contents in the invalid slots
    function pu_event empty_event(string name);
      pu_event ev;
      ev = new();
      ev.name = name;
      ev.tag = new_tag();
      ev.linked = random_linked();
      for (int s = 0; s < CAP_TRACK; s++) ev.linked.trk[s].valid = 1'b0;
      for (int n = 0; n < NUM_NEUTRALS; n++) begin
        ev.linked.neu[n].valid = 1'b0;
        ev.linked.neu[n].pid   = n < CAP_HAD ? PID_NEUTRAL : PID_PHOTON;
      end
      ev.vertex = bpf_vertex_t'({$urandom, $urandom});
      ev.vertex.valid = 1'b1;
      ev.vertex.z = Z0_W'(rand_range(-300, 300));
      ev.cfg = random_cfg();
      ev.cfg.pu_zcut = Z0_W'(20);
      ev.cfg.neutral_pt_min = PT_W'(0);
      for (int b = 0; b < PU_ETA_BINS; b++) begin
        ev.cfg.pu_median[b] = ALPHA_W'(4 * 65536);
        ev.cfg.pu_invrms[b] = 16'd8192;
      end
      ev.accuracy = 1'b0;
      return ev;
    endfunction

    function void set_track(pu_event ev, int slot, int pt, int eta, int phi, int z0,
                            bit core = 1'b1, bit displaced = 1'b0);
      ev.linked.trk[slot].valid     = 1'b1;
      ev.linked.trk[slot].displaced = displaced;
      ev.linked.trk[slot].core      = core;
      ev.linked.trk[slot].pid       = charged_pid();
      ev.linked.trk[slot].pt        = PT_W'(pt);
      ev.linked.trk[slot].eta       = ETA_W'(eta);
      ev.linked.trk[slot].phi       = PHI_W'(phi);
      ev.linked.trk[slot].z0        = Z0_W'(z0);
      ev.linked.trk[slot].charge    = 1'($urandom);
    endfunction

    function void set_neutral(pu_event ev, int index, int pt, int eta, int phi);
      ev.linked.neu[index].valid = 1'b1;
      ev.linked.neu[index].pid   = index < CAP_HAD ? PID_NEUTRAL : PID_PHOTON;
      ev.linked.neu[index].pt    = PT_W'(pt);
      ev.linked.neu[index].eta   = ETA_W'(eta);
      ev.linked.neu[index].phi   = PHI_W'(phi);
    endfunction

    function int vertex_z(pu_event ev);
      return int'($signed(ev.vertex.z));
    endfunction

    // Model run, filling the expected candidates
    function void model_run(pu_event ev);
      for (int s = 0; s < CAP_TRACK; s++) begin
        pum_set_track(s, int'(ev.linked.trk[s].valid), int'(ev.linked.trk[s].core),
                      int'(ev.linked.trk[s].pid), int'(ev.linked.trk[s].pt), int'($signed(
                      ev.linked.trk[s].eta)), int'($signed(ev.linked.trk[s].phi)), int'($signed(
                      ev.linked.trk[s].z0)), int'(ev.linked.trk[s].charge));
        pum_set_displaced(s, int'(ev.linked.trk[s].displaced));
      end
      for (int n = 0; n < NUM_NEUTRALS; n++) begin
        pum_set_neutral(n, int'(ev.linked.neu[n].valid), int'(ev.linked.neu[n].pid),
                        int'(ev.linked.neu[n].pt), int'($signed(ev.linked.neu[n].eta)),
                        int'($signed(ev.linked.neu[n].phi)));
      end
      pum_set_vertex(int'(ev.vertex.valid), vertex_z(ev), int'(ev.vertex.frac));
      pum_set_config(int'(ev.cfg.pu_zcut), int'(ev.cfg.neutral_pt_min));
      pum_set_disp_zcut(int'(ev.cfg.disp_zcut));
      for (int b = 0; b < PU_ETA_BINS; b++) begin
        pum_set_bin(b, int'($signed(ev.cfg.pu_median[b])), int'(ev.cfg.pu_invrms[b]));
      end
      pum_run();
      for (int i = 0; i < NumCands; i++) ev.expected[i] = bpf_cand_t'(pum_cand(i));
      for (int n = 0; n < NUM_NEUTRALS; n++) ev.reference[n] = pum_reference(n);
    endfunction

    function int eta_bin(int eta);
      int magnitude;
      magnitude = eta < 0 ? -eta : eta;
      return (magnitude >> 7) > 7 ? 7 : (magnitude >> 7);
    endfunction

    // Random region around one centre. Dense regions fill every slot close together, give every
    // neutral a large pT so that weight 0 is the only way to lose it, and put each bin median
    // near the alpha of one of its neutrals.
    function pu_event random_event(bit dense, bit mixed = 1'b0);
      pu_event ev;
      int eta_centre;
      int phi_centre;
      int spread;
      int tracks;
      int displaced_share;
      int displaced_reach;

      ev = empty_event(mixed ? (dense ? "dense, displaced" : "random, displaced") :
                       (dense ? "dense" : "random"));
      eta_centre = rand_range(-800, 800);
      phi_centre = rand_range(-720, 719);
      spread = dense ? rand_range(20, 70) : rand_range(30, 250);
      ev.vertex.valid = dense || $urandom_range(9) != 0;
      ev.vertex.frac = 1'($urandom);
      ev.cfg.pu_zcut = Z0_W'(($urandom_range(9) < 6) ? 20 : rand_range(0, 80));
      ev.cfg.neutral_pt_min = PT_W'(dense ? 0 : rand_range(0, 12));
      for (int b = 0; b < PU_ETA_BINS; b++) begin
        ev.cfg.pu_median[b] = ALPHA_W'(rand_range(-65536, 9 * 65536));
        ev.cfg.pu_invrms[b] = ($urandom_range(4) == 0) ? 16'd8192 : 16'($urandom);
      end

      tracks = dense ? rand_range(16, 32) : rand_range(0, 32);
      for (int s = 0; s < tracks; s++) begin
        set_track(ev, s, random_pt(), clamp(eta_centre + rand_range(-spread, spread), -1024, 1023),
                  wrap_phi(phi_centre + rand_range(-spread, spread)), clamp(
                  vertex_z(ev) + rand_range(-60, 60), -512, 511), $urandom_range(9) < 7);
      end

      // Displaced tracks, spread a little beyond their own cut
      if (mixed) begin
        case ($urandom_range(
            3
        ))
          0: ev.cfg.disp_zcut = Z0_W'(CFG_RESET.disp_zcut);
          1: ev.cfg.disp_zcut = Z0_W'(rand_range(0, 1023));
          default: ev.cfg.disp_zcut = Z0_W'(rand_range(0, 80));
        endcase
        displaced_share = rand_range(10, 70);
        displaced_reach = int'(ev.cfg.disp_zcut) + 30;
        for (int s = 0; s < tracks; s++) begin
          if ($urandom_range(99) < displaced_share) begin
            ev.linked.trk[s].displaced = 1'b1;
            ev.linked.trk[s].z0 = Z0_W
                '(clamp(vertex_z(ev) + rand_range(-displaced_reach, displaced_reach), -512, 511));
          end
        end
      end
      for (int n = 0; n < NUM_NEUTRALS; n++) begin
        if (dense || $urandom_range(9) < 8) begin
          set_neutral(ev, n, dense ? rand_range(32768, 65535) : rand_range(1, 2000), clamp(
                      eta_centre + rand_range(-spread, spread), -1024, 1023), wrap_phi(
                      phi_centre + rand_range(-spread, spread)));
        end
      end

      if (dense) begin
        model_run(ev);
        for (int b = 0; b < PU_ETA_BINS; b++) begin
          int candidates[$];
          int unsigned invrms;
          int unsigned shift;
          longint alpha;
          longint offset;
          longint median;

          shift  = $urandom_range(15);
          invrms = (32'd1 << shift) | ($urandom & ((32'd1 << shift) - 1));
          for (int n = 0; n < NUM_NEUTRALS; n++) begin
            if (pum_alpha(n) != NoAlpha && eta_bin(int'($signed(ev.linked.neu[n].eta))) == b) begin
              candidates.push_back(n);
            end
          end
          if (candidates.size() == 0) continue;
          alpha = pum_alpha(candidates[$urandom_range(candidates.size()-1)]);
          // Offsets up to 2.5 RMS either side, one RMS being 2^30 / invrms in alpha units
          offset = (longint'(rand_range(-2500, 2500)) * (64'sd1 <<< 30)) /
              (1000 * longint'(invrms));
          median = alpha - offset;
          if (median > 64'sd8388607) median = 64'sd8388607;
          if (median < -64'sd8388608) median = -64'sd8388608;
          ev.cfg.pu_median[b] = ALPHA_W'(median);
          ev.cfg.pu_invrms[b] = 16'(invrms);
        end
        ev.accuracy = 1'b1;
      end
      model_run(ev);
      return ev;
    endfunction

    // Directed regions
    function pu_event no_neighbour_event();
      pu_event ev;
      ev = empty_event("no neighbours");
      // Far in eta, far in phi, close but outside the vertex window, close with pT 0
      set_track(ev, 0, 100, 300, 0, vertex_z(ev));
      set_neutral(ev, 0, 500, 100, 0);
      set_track(ev, 1, 100, -500, 300, vertex_z(ev));
      set_neutral(ev, 1, 500, -500, 100);
      set_track(ev, 2, 100, 600, -400, vertex_z(ev) + 21);
      set_neutral(ev, 2, 500, 600, -400);
      set_track(ev, 3, 0, -800, 600, vertex_z(ev));
      set_neutral(ev, 3, 500, -800, 610);
      set_neutral(ev, 30, 500, 900, 0);
      model_run(ev);
      return ev;
    endfunction

    function pu_event invalid_vertex_event(bit mixed = 1'b0);
      pu_event ev;
      ev = random_event(1'b0, mixed);
      ev.name = mixed ? "invalid vertex, displaced" : "invalid vertex";
      ev.vertex.valid = 1'b0;
      model_run(ev);
      return ev;
    endfunction

    function pu_event z_edge_event(bit frac);
      pu_event ev;
      int z;
      int zcut;
      ev = empty_event(frac ? "z edges, frac 1" : "z edges, frac 0");
      ev.vertex.frac = frac;
      z = vertex_z(ev);
      zcut = rand_range(0, 40);
      ev.cfg.pu_zcut = Z0_W'(zcut);
      set_track(ev, 0, 50, 0, 0, z + zcut);
      set_track(ev, 1, 50, 0, 0, z + zcut + 1);
      set_track(ev, 2, 50, 0, 0, z + int'(frac) - zcut);
      set_track(ev, 3, 50, 0, 0, z + int'(frac) - zcut - 1);
      set_track(ev, 4, 50, 0, 0, z);
      set_track(ev, 5, 50, 0, 0, z + zcut, 1'b0);
      model_run(ev);
      return ev;
    endfunction

    // One neutral and one track per eta lane, so each weight depends on a single pair
    function void add_pair(pu_event ev, int lane, int deta, int dphi, int phi, int pt);
      int eta;
      eta = -900 + 200 * lane;
      set_neutral(ev, lane, 1000, eta, phi);
      set_track(ev, lane, pt, eta - deta, wrap_phi(phi - dphi), vertex_z(ev));
    endfunction

    // dr2 0, 13, 16, 8221 (bit length 14), 8402 (the largest below the limit), 8405 (beyond)
    function pu_event distance_event();
      pu_event ev;
      ev = empty_event("distances");
      add_pair(ev, 0, 0, 0, 0, 30);
      add_pair(ev, 1, 2, 3, 100, 30);
      add_pair(ev, 2, 4, 0, -100, 30);
      add_pair(ev, 3, 90, 11, 200, 30);
      add_pair(ev, 4, 11, 91, -200, 30);
      add_pair(ev, 5, 22, 89, 300, 30);
      add_pair(ev, 6, -91, 11, 0, 30);
      add_pair(ev, 7, 3, -2, 0, 30);
      add_pair(ev, 8, -4, 0, 0, 30);
      model_run(ev);
      return ev;
    endfunction

    // Tracks across the phi seam at a phi difference of 91 (neighbour) or 92 (not)
    function pu_event seam_event();
      pu_event ev;
      ev = empty_event("phi seam");
      add_pair(ev, 0, 0, -91, 700, 40);
      add_pair(ev, 1, 0, -92, 700, 40);
      add_pair(ev, 2, 0, 91, -700, 40);
      add_pair(ev, 3, 0, 92, -700, 40);
      add_pair(ev, 4, 5, -91, 719, 40);
      add_pair(ev, 5, 5, 91, -720, 40);
      add_pair(ev, 6, 0, 92, -720, 40);
      add_pair(ev, 7, 0, -92, 719, 40);
      model_run(ev);
      return ev;
    endfunction

    // Clamped pT, the smallest sum (pT 1 at the largest distance) and pT 0
    function pu_event pt_event();
      pu_event ev;
      ev = empty_event("track pt");
      add_pair(ev, 0, 5, 5, 0, 4095);
      add_pair(ev, 1, 5, 5, 0, 4096);
      add_pair(ev, 2, 11, 91, 0, 1);
      add_pair(ev, 3, 3, 3, 0, 0);
      add_pair(ev, 4, 5, 5, 0, 65535);
      add_pair(ev, 5, 0, 0, 0, 65535);
      model_run(ev);
      return ev;
    endfunction

    // Median and inverse RMS from the model's alpha: deviation 0, -1, +1 and t at 4
    function pu_event deviation_event(int delta, int invrms, string name);
      pu_event ev;
      longint  alpha;
      ev = empty_event(name);
      set_track(ev, 0, rand_range(5, 300), 20, 40, vertex_z(ev));
      set_track(ev, 1, rand_range(5, 300), 30, 10, vertex_z(ev), 1'b0);
      set_neutral(ev, 0, 60000, 10, 30);
      model_run(ev);
      alpha = pum_alpha(0);
      ev.cfg.pu_median[0] = ALPHA_W'(alpha - longint'(delta));
      ev.cfg.pu_invrms[0] = 16'(invrms);
      model_run(ev);
      return ev;
    endfunction

    // A single neighbour in one track slot, so that its lane's term alone makes the sum. The
    // median sits one RMS below alpha to keep the weight near 0.68, away from both limits.
    function pu_event lone_lane_event(int lane);
      pu_event ev;
      ev = empty_event($sformatf("lane %0d alone", lane));
      set_track(ev, lane, rand_range(20, 3000), 40, 60, vertex_z(ev));
      set_neutral(ev, 0, 900, 50, 70);
      model_run(ev);
      ev.cfg.pu_median[0] = ALPHA_W'(pum_alpha(0) - 65536);
      ev.cfg.pu_invrms[0] = 16'd16384;
      model_run(ev);
      if (ev.expected[CAP_TRACK].weight inside {0, 256}) lone_lane_flat++;
      return ev;
    endfunction

    function pu_event saturated_event();
      pu_event ev;
      ev = random_event(1'b0);
      ev.name = "t above 4";
      ev.vertex.valid = 1'b1;
      for (int b = 0; b < PU_ETA_BINS; b++) begin
        ev.cfg.pu_median[b] = ALPHA_W'(-(1 << 23));
        ev.cfg.pu_invrms[b] = 16'hFFFF;
      end
      model_run(ev);
      return ev;
    endfunction

    // NEUTRAL_PT_MIN at the weighted pT of neutral 0, and one above it
    function pu_event pt_min_event(int above);
      pu_event ev;
      ev = empty_event(above != 0 ? "pt min above" : "pt min equal");
      set_track(ev, 0, 200, 20, 40, vertex_z(ev));
      set_neutral(ev, 0, 37, 25, 45);
      set_neutral(ev, 1, 3, 24, 44);
      ev.cfg.pu_median[0] = ALPHA_W'(65536);
      model_run(ev);
      ev.cfg.neutral_pt_min = PT_W'(int'(ev.expected[CAP_TRACK].pt) + above);
      model_run(ev);
      return ev;
    endfunction

    // Displaced tracks at both edges of their own window and one past them, with prompt tracks
    // at the edges of theirs. A wide DISP_ZCUT puts the displaced edges outside PU_ZCUT, a
    // narrow one puts the tracks just past them inside PU_ZCUT.
    function pu_event displaced_window_event(bit frac, bit wide);
      pu_event ev;
      int z;
      int zcut;
      int dcut;
      ev = empty_event($sformatf("displaced window, %s, frac %0d", wide ? "wide" : "narrow", frac));
      ev.vertex.frac = frac;
      z = vertex_z(ev);
      if (wide) begin
        zcut = rand_range(0, 40);
        dcut = zcut + rand_range(2, 160);
      end else begin
        zcut = rand_range(20, 80);
        dcut = rand_range(0, zcut - 3);
      end
      ev.cfg.pu_zcut   = Z0_W'(zcut);
      ev.cfg.disp_zcut = Z0_W'(dcut);
      set_track(ev, 0, 60, 0, 0, z + dcut, 1'b1, 1'b1);
      set_track(ev, 1, 60, 0, 0, z + dcut + 1, 1'b1, 1'b1);
      set_track(ev, 2, 60, 0, 0, z + int'(frac) - dcut, 1'b1, 1'b1);
      set_track(ev, 3, 60, 0, 0, z + int'(frac) - dcut - 1, 1'b1, 1'b1);
      set_track(ev, 4, 60, 0, 0, z, 1'b1, 1'b1);
      set_track(ev, 5, 60, 0, 0, z + dcut, 1'b0, 1'b1);
      set_track(ev, 6, 60, 0, 0, z + zcut);
      set_track(ev, 7, 60, 0, 0, z + zcut + 1);
      set_track(ev, 8, 60, 0, 0, z + int'(frac) - zcut);
      set_track(ev, 9, 60, 0, 0, z + int'(frac) - zcut - 1);
      model_run(ev);
      return ev;
    endfunction

    // Displaced tracks next to three neutrals, each in its own eta bin: one kept beside a prompt
    // neighbour, one removed but inside PU_ZCUT beside a prompt neighbour, and one kept alone.
    // The neutrals must come out as in the same event without the displaced tracks, whose
    // medians put the first two weights near 0.68 and the third at one once it has a
    // neighbour. Marked prompt, the displaced tracks would change all three neutrals, which the
    // test checks so that it cannot pass by accident.
    function pu_event displaced_neighbour_event();
      pu_event ev;
      pu_event twin;
      pu_event prompt;
      int z;
      int neutral_bins[3] = '{0, 2, 3};

      ev = empty_event("displaced next to neutrals");
      z = vertex_z(ev);
      ev.cfg.pu_zcut = Z0_W'(40);
      ev.cfg.disp_zcut = Z0_W'(10);
      set_neutral(ev, 0, 900, 100, 0);
      set_track(ev, 0, rand_range(100, 2000), 110, 10, z);
      set_track(ev, 1, rand_range(100, 2000), 95, -5, z + 5, 1'b1, 1'b1);
      set_neutral(ev, 1, 900, -300, 200);
      set_track(ev, 2, rand_range(100, 2000), -290, 210, z);
      set_track(ev, 3, rand_range(100, 2000), -305, 195, z + 25, 1'b1, 1'b1);
      set_neutral(ev, 2, 900, 500, -400);
      set_track(ev, 4, rand_range(100, 2000), 505, -395, z - 3, 1'b0, 1'b1);

      twin = new();
      twin.name = "twin";
      twin.linked = ev.linked;
      twin.vertex = ev.vertex;
      twin.cfg = ev.cfg;
      foreach (twin.linked.trk[s])
      if (twin.linked.trk[s].displaced) twin.linked.trk[s].valid = 1'b0;
      model_run(twin);
      for (int n = 0; n < 2; n++) begin
        twin.cfg.pu_median[neutral_bins[n]] = ALPHA_W'(pum_alpha(n) - 65536);
        twin.cfg.pu_invrms[neutral_bins[n]] = 16'd16384;
      end
      twin.cfg.pu_median[neutral_bins[2]] = ALPHA_W'(-(1 << 23));
      twin.cfg.pu_invrms[neutral_bins[2]] = 16'd16384;
      model_run(twin);

      ev.cfg = twin.cfg;
      model_run(ev);
      for (int n = 0; n < NUM_NEUTRALS; n++) begin
        if (ev.expected[CAP_TRACK+n] != twin.expected[CAP_TRACK+n]) displaced_model_errors++;
        ev.expected[CAP_TRACK+n] = twin.expected[CAP_TRACK+n];
        ev.reference[n] = twin.reference[n];
      end

      prompt = new();
      prompt.linked = ev.linked;
      prompt.vertex = ev.vertex;
      prompt.cfg = ev.cfg;
      foreach (prompt.linked.trk[s]) prompt.linked.trk[s].displaced = 1'b0;
      model_run(prompt);
      for (int n = 0; n < 3; n++) begin
        if (prompt.expected[CAP_TRACK+n] == twin.expected[CAP_TRACK+n]) displaced_insensitive++;
      end
      return ev;
    endfunction
  endclass

  // Output checks and the accuracy statistics
  class pu_scoreboard;
    int unsigned errors          = 0;
    int unsigned checks          = 0;
    int unsigned events_checked  = 0;
    int unsigned accuracy_checks = 0;
    real         worst_error     = 0.0;
    string       worst_where     = "none";

    function string cand_text(bpf_cand_t cand);
      int eta;
      int phi;
      int z0;
      eta = int'($signed(cand[46:36]));
      phi = int'($signed(cand[35:25]));
      z0  = int'($signed(cand[21:12]));
      return $sformatf(
          "v%0d pt %0d eta %0d phi %0d pid %0d z0 %0d w %0d q %0d d %0d",
          cand.valid,
          cand.pt,
          eta,
          phi,
          cand.pid,
          z0,
          cand.weight,
          cand.charge,
          cand.displaced
      );
    endfunction

    function void check_event(pu_event ev, bpf_cand_t [NumCands-1:0] cands, bpf_tag_t cands_tag,
                              int unsigned now);
      int unsigned mismatches;
      mismatches = 0;
      checks++;
      events_checked++;
      if (cands_tag !== ev.tag) begin
        errors++;
        $display("error: %s at cycle %0d: tag %h want %h", ev.name, now, cands_tag, ev.tag);
      end
      for (int i = 0; i < NumCands; i++) begin
        if (cands[i] !== ev.expected[i]) begin
          mismatches++;
          if (errors + mismatches <= 30) begin
            $display("error: %s at cycle %0d, candidate %0d: got %s, want %s", ev.name, now, i,
                     cand_text(cands[i]), cand_text(ev.expected[i]));
          end
        end
      end
      if (mismatches != 0) errors++;

      // Weight against the double-precision erf, where the RTL weight can be seen
      if (ev.vertex.valid) begin
        for (int n = 0; n < NUM_NEUTRALS; n++) begin
          real weight;
          real difference;
          bpf_cand_t cand;

          cand = cands[CAP_TRACK+n];
          if (!ev.linked.neu[n].valid) continue;
          if (ev.accuracy) begin
            weight = cand.valid ? real'(cand.weight) / 256.0 : 0.0;
          end else if (cand.valid) begin
            weight = real'(cand.weight) / 256.0;
          end else begin
            continue;
          end
          difference = weight - ev.reference[n];
          if (difference < 0.0) difference = -difference;
          accuracy_checks++;
          if (difference > worst_error) begin
            worst_error = difference;
            worst_where = $sformatf(
                "%s, cycle %0d, neutral %0d: weight %0.6f, erf %0.6f",
                ev.name,
                now,
                n,
                weight,
                ev.reference[n]
            );
          end
          if (difference > 1.0 / 256.0) begin
            errors++;
            $display(
                "error: %s neutral %0d: weight %0.6f differs from erf %0.6f by more than 1/256",
                ev.name, n, weight, ev.reference[n]);
          end
        end
      end
    endfunction
  endclass

  pu_factory    factory = new();
  pu_scoreboard board = new();
  pu_event      pending          [$];
  bit           started_q = 1'b0;

  // One clock: check the outputs of this clock, then drive the inputs of this clock
  task automatic step();
    pu_event due;
    bit starting;

    @(negedge clk);
    now++;
    if (now > MaxCycles) $fatal(1, "FAIL tb_bpf_pu_weight: watchdog after %0d cycles", now);

    due = null;
    foreach (pending[i]) if (pending[i].w + T_SORT == now) due = pending[i];
    if (due != null) begin
      if (cands_valid !== 1'b1) begin
        board.errors++;
        $display("error: %s: no handoff at W + T_SORT (cycle %0d)", due.name, now);
      end else begin
        board.check_event(due, cands, cands_tag, now);
      end
      foreach (pending[i]) begin
        if (pending[i] == due) begin
          pending.delete(i);
          break;
        end
      end
    end else if (cands_valid !== 1'b0) begin
      board.errors++;
      $display("error: handoff at cycle %0d with no event due", now);
    end

    linked_valid = 1'b0;
    vertex_valid = 1'b0;
    sched = '0;
    // Both banks change right after a start, because the stage latches its bank
    if (started_q) cfg = {factory.random_cfg(), factory.random_cfg()};
    starting = 1'b0;
    if (due != null) sched.sort = '{pulse: 1'b1, tag: due.tag};
    foreach (pending[i]) begin
      pu_event ev;
      ev = pending[i];
      if (now == ev.w + T_VERTEX) begin
        vertex = ev.vertex;
        vertex_tag = ev.tag;
        vertex_valid = 1'b1;
        sched.vertex = '{pulse: 1'b1, tag: ev.tag};
      end
      if (now == ev.w + T_PU) begin
        linked = ev.linked;
        linked_tag = ev.tag;
        linked_valid = 1'b1;
        sched.pu = '{pulse: 1'b1, tag: ev.tag};
        cfg[ev.tag.epoch] = ev.cfg;
        starting = 1'b1;
      end
    end
    started_q = starting;
    // The linked event is only promised stable for 66 clocks
    foreach (pending[i]) begin
      if (!starting && now == pending[i].w + T_PU + SLOT_CLOCKS) linked = factory.random_linked();
    end
  endtask

  task automatic schedule(pu_event ev, int unsigned gap);
    int unsigned earliest;
    earliest = now + 2 - T_VERTEX;
    if (now + 2 < T_VERTEX) earliest = 0;
    if (pending.size() != 0) begin
      ev.w = pending[$].w + gap;
      if (ev.w < earliest) ev.w = earliest;
    end else begin
      ev.w = earliest;
    end
    pending.push_back(ev);
  endtask

  // Keep the queue short, so events are generated just ahead of their slot
  task automatic run_until_room();
    while (pending.size() >= 4) step();
  endtask

  task automatic drain();
    while (pending.size() != 0) step();
    repeat (80) step();
  endtask

  task automatic reset_now(int unsigned cycles);
    rst_n = 1'b0;
    pending.delete();
    repeat (cycles) step();
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned random_events;
    int unsigned dense_events;
    int unsigned mixed_events;
    int unsigned mixed_dense_events;

    if (!$value$plusargs("events=%d", random_events)) random_events = 3000;
    if (!$value$plusargs("dense=%d", dense_events)) dense_events = 1500;
    if (!$value$plusargs("mixed=%d", mixed_events)) mixed_events = 1500;
    if (!$value$plusargs("mixed_dense=%d", mixed_dense_events)) mixed_dense_events = 500;

    rst_n = 1'b0;
    linked_valid = 1'b0;
    vertex_valid = 1'b0;
    sched = '0;
    cfg = {factory.random_cfg(), factory.random_cfg()};
    linked = factory.random_linked();
    vertex = '0;
    linked_tag = '0;
    vertex_tag = '0;
    repeat (5) step();
    rst_n = 1'b1;
    repeat (3) step();

    // Directed regions, back to back
    schedule(factory.no_neighbour_event(), SLOT_CLOCKS);
    schedule(factory.invalid_vertex_event(), SLOT_CLOCKS);
    run_until_room();
    schedule(factory.z_edge_event(1'b0), SLOT_CLOCKS);
    schedule(factory.z_edge_event(1'b1), SLOT_CLOCKS);
    run_until_room();
    schedule(factory.distance_event(), SLOT_CLOCKS);
    schedule(factory.seam_event(), SLOT_CLOCKS);
    run_until_room();
    schedule(factory.pt_event(), SLOT_CLOCKS);
    schedule(factory.deviation_event(0, 8192, "deviation 0"), SLOT_CLOCKS);
    run_until_room();
    schedule(factory.deviation_event(-1, 8192, "deviation -1"), SLOT_CLOCKS);
    schedule(factory.deviation_event(1, 65535, "deviation 1"), SLOT_CLOCKS);
    run_until_room();
    schedule(factory.deviation_event(1 << 18, 16384, "t exactly 4"), SLOT_CLOCKS);
    schedule(factory.deviation_event((1 << 18) - 1, 16384, "t just below 4"), SLOT_CLOCKS);
    run_until_room();
    schedule(factory.saturated_event(), SLOT_CLOCKS);
    schedule(factory.pt_min_event(0), SLOT_CLOCKS);
    run_until_room();
    schedule(factory.pt_min_event(1), SLOT_CLOCKS);
    drain();

    // Every lane on its own
    for (int lane = 0; lane < CAP_TRACK; lane++) begin
      run_until_room();
      schedule(factory.lone_lane_event(lane), SLOT_CLOCKS);
    end
    drain();
    if (factory.lone_lane_flat != 0) begin
      board.errors++;
      $display("error: %0d lone lane events expect weight 0 or 256", factory.lone_lane_flat);
    end

    // Random regions, back to back and spaced
    for (int unsigned k = 0; k < random_events; k++) begin
      run_until_room();
      schedule(factory.random_event(1'b0), ($urandom_range(2) == 0) ? factory.rand_range(67, 200
               ) : SLOT_CLOCKS);
    end
    drain();

    // Reset while events are in flight: during the neutral stream, in the tail, just before
    // the handoff and between the vertex and the start
    pending.delete();
    for (int unsigned k = 0; k < 4; k++) begin
      int unsigned hit;
      pu_event target;
      for (int unsigned m = 0; m < 5; m++) begin
        run_until_room();
        schedule(factory.random_event(1'b0), SLOT_CLOCKS);
      end
      case (k)
        0: hit = T_PU + 20;
        1: hit = T_PU + 50;
        2: hit = T_SORT - 1;
        default: hit = T_VERTEX + 5;
      endcase
      target = pending[pending.size()-1];
      while (now < target.w + hit) step();
      reset_now($urandom_range(1, 4));
      for (int unsigned m = 0; m < 4; m++) begin
        run_until_room();
        schedule(factory.random_event(1'b0), SLOT_CLOCKS);
      end
      drain();
    end

    // Dense regions with the medians near the alphas
    for (int unsigned k = 0; k < dense_events; k++) begin
      run_until_room();
      schedule(factory.random_event(1'b1), SLOT_CLOCKS);
    end
    drain();

    // Displaced tracks: window edges, neighbour mask, invalid vertex and random mixes
    schedule(factory.displaced_window_event(1'b0, 1'b1), SLOT_CLOCKS);
    schedule(factory.displaced_window_event(1'b1, 1'b1), SLOT_CLOCKS);
    run_until_room();
    schedule(factory.displaced_window_event(1'b0, 1'b0), SLOT_CLOCKS);
    schedule(factory.displaced_window_event(1'b1, 1'b0), SLOT_CLOCKS);
    run_until_room();
    schedule(factory.displaced_neighbour_event(), SLOT_CLOCKS);
    schedule(factory.invalid_vertex_event(1'b1), SLOT_CLOCKS);
    drain();
    for (int unsigned k = 0; k < mixed_events; k++) begin
      run_until_room();
      schedule(factory.random_event(1'b0, 1'b1), ($urandom_range(2) == 0) ? factory.rand_range(
               67, 200) : SLOT_CLOCKS);
    end
    drain();
    for (int unsigned k = 0; k < mixed_dense_events; k++) begin
      run_until_room();
      schedule(factory.random_event(1'b1, 1'b1), SLOT_CLOCKS);
    end
    drain();
    if (factory.displaced_model_errors != 0) begin
      board.errors++;
      $display("error: the model weights %0d neutrals differently with the displaced tracks",
               factory.displaced_model_errors);
    end
    if (factory.displaced_insensitive != 0) begin
      board.errors++;
      $display("error: %0d neutrals of the mask event keep their weight with the tracks prompt",
               factory.displaced_insensitive);
    end

    // Coverage of the corner cases in the model
    for (int item = 0; item < pum_cover_items(); item++) begin
      $display("cover %-24s %0d", pum_cover_name(item), pum_coverage(item));
      if (pum_coverage(item) == 0) begin
        board.errors++;
        $display("error: corner case '%s' never reached", pum_cover_name(item));
      end
    end

    $display("%0d events checked, %0d weight accuracy checks, worst |weight - erf| %0.6f (%s)",
             board.events_checked, board.accuracy_checks, board.worst_error, board.worst_where);
    $display("%0d checks, %0d errors", board.checks, board.errors);
    if (board.errors == 0 && board.events_checked > 0) begin
      $display("PASS tb_bpf_pu_weight");
      $finish;
    end else begin
      $display("FAIL tb_bpf_pu_weight");
      $fatal(1, "tb_bpf_pu_weight failed");
    end
  end

endmodule
