// Region engine end to end: candidate buffer contents against the linking model and the
// reference model's pile-up weight

module tb_bpf_region_engine
  import bpf_pkg::*;
#(
    // Reduced-size build: built link slots, pile-up lanes and ranks kept
    parameter int unsigned LINK_TRACKS = CAP_TRACK,
    parameter int unsigned LINK_HAD_CLUSTERS = CAP_HAD,
    parameter int unsigned LINK_EM_CLUSTERS = CAP_EM,
    parameter int unsigned LINK_MUONS = CAP_MUON,
    parameter int unsigned PU_LANES = CAP_TRACK,
    parameter int unsigned RANKS = REGION_TOP
);

  `include "link_model.svh"

  import "DPI-C" function int bpf_model_pu_weight(
    input int count,
    input int unsigned pt[CAP_TRACK],
    input int unsigned dr2[CAP_TRACK],
    input int median,
    input int unsigned invrms,
    output longint alpha
  );

  localparam int unsigned ToVertex = T_VERTEX - T_LINK;
  localparam int unsigned ToPu = T_PU - T_LINK;
  localparam int unsigned ToSort = T_SORT - T_LINK;
  localparam int unsigned ToMerge = T_MERGE - T_LINK;
  localparam int unsigned Pairs = RANKS / 2;
  localparam int unsigned ToDone = ToMerge + Pairs + CB_READ_LATENCY;
  localparam int unsigned MaxCycles = 200000;
  localparam bit Reduced = LINK_TRACKS < CAP_TRACK || LINK_HAD_CLUSTERS < CAP_HAD ||
      LINK_EM_CLUSTERS < CAP_EM || LINK_MUONS < CAP_MUON || PU_LANES < CAP_TRACK ||
      RANKS < REGION_TOP;

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  bpf_cfg_t          [1:0] cfg;
  bpf_sched_t              sched;
  bpf_region_store_t       store;
  logic                    store_valid;
  bpf_tag_t                store_tag;
  bpf_vertex_t             vertex;
  logic                    vertex_valid;
  bpf_tag_t                vertex_tag;
  logic                    rd_en;
  logic              [4:0] rd_addr;
  bpf_cand_t         [1:0] rd_data;
  logic              [1:0] rd_corrected;
  logic              [1:0] rd_uncorrectable;
  logic              [1:0] scrub_corrected;

  always #1 clk = ~clk;

  bpf_region_engine #(
      .REGION           (4),
      .LINK_TRACKS      (LINK_TRACKS),
      .LINK_HAD_CLUSTERS(LINK_HAD_CLUSTERS),
      .LINK_EM_CLUSTERS (LINK_EM_CLUSTERS),
      .LINK_MUONS       (LINK_MUONS),
      .PU_LANES         (PU_LANES),
      .RANKS            (RANKS)
  ) u_dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .cfg_i                  (cfg),
      .sched_i                (sched),
      .store_i                (store),
      .store_valid_i          (store_valid),
      .store_tag_i            (store_tag),
      .vertex_i               (vertex),
      .vertex_valid_i         (vertex_valid),
      .vertex_tag_i           (vertex_tag),
      .cand_rd_en_i           (rd_en),
      .cand_rd_addr_i         (rd_addr),
      .cand_rd_data_o         (rd_data),
      .cand_rd_corrected_o    (rd_corrected),
      .cand_rd_uncorrectable_o(rd_uncorrectable),
      .scrub_corrected_o      (scrub_corrected)
  );

  class engine_event;
    string             name;
    int unsigned       link_cycle;
    bpf_tag_t          tag;
    bpf_region_store_t store;
    bpf_vertex_t       vertex;
    bpf_cand_t         ranks        [RANKS];
    int unsigned       count;
    bit                lanes_matter;
    bit                slots_matter;
  endclass

  typedef struct {
    bpf_cand_t   word;
    int unsigned index;
  } indexed_cand_t;

  typedef bpf_cand_t cand_queue_t[$];

  // Expected ranks of one region, built from the rules
  class engine_model;

    static function bit kept(bpf_trk_t track, bpf_vertex_t vertex, bpf_cfg_t cfg);
      int z;
      int z0;
      int zcut;
      if (!vertex.valid || !track.valid) return 1'b0;
      z = int'(vertex.z);
      z0 = int'(track.z0);
      zcut = track.displaced ? int'(cfg.disp_zcut) : int'(cfg.pu_zcut);
      return z + int'(vertex.frac) - zcut <= z0 && z0 <= z + zcut;
    endfunction

    // Only the kept prompt tracks in the slots of the pile-up lanes give a term
    static function int weight(bpf_neutral_t neutral, bpf_region_store_t store, bpf_vertex_t vertex,
                               bpf_cfg_t cfg, int lanes);
      int unsigned pt[CAP_TRACK];
      int unsigned dr2[CAP_TRACK];
      int count;
      int bin;
      longint alpha;
      if (!vertex.valid) return WEIGHT_ONE;
      count = 0;
      foreach (pt[i]) begin
        pt[i]  = 0;
        dr2[i] = 0;
      end
      for (int s = 0; s < lanes; s++) begin
        int deta;
        int dphi;
        if (!kept(store.trk[s], vertex, cfg) || store.trk[s].displaced) continue;
        deta = int'(neutral.eta) - int'(store.trk[s].eta);
        dphi = link_model::wrap_difference(
            int'(neutral.phi) - link_model::wrap_once(int'(store.trk[s].phi)));
        if (deta > 91 || deta < -91 || dphi > 91 || dphi < -91) continue;
        if (deta * deta + dphi * dphi > 8403) continue;
        pt[count]  = int'(store.trk[s].pt);
        dr2[count] = deta * deta + dphi * dphi;
        count++;
      end
      bin = (neutral.eta < 0 ? -int'(neutral.eta) : int'(neutral.eta)) >> 7;
      if (bin > 7) bin = 7;
      return bpf_model_pu_weight(
          count, pt, dr2, int'(signed'(cfg.pu_median[bin])), int'(cfg.pu_invrms[bin]), alpha
      );
    endfunction

    // Every candidate of a region in rank order
    static function cand_queue_t ranked(bpf_region_store_t store, bpf_vertex_t vertex,
                                        bpf_cfg_t cfg, int lanes);
      link_result_t  linked;
      indexed_cand_t cands  [$];
      cand_queue_t   words;
      linked = link_model::run(store, cfg);

      // Charged candidates
      for (int s = 0; s < CAP_TRACK; s++) begin
        indexed_cand_t cand;
        if (!store.trk[s].valid || !store.trk[s].core) continue;
        if (!kept(store.trk[s], vertex, cfg)) continue;
        cand.word = '0;
        cand.word.valid = 1'b1;
        cand.word.pt = store.trk[s].pt;
        cand.word.eta = store.trk[s].eta;
        cand.word.phi = linked.linked.trk[s].phi;
        cand.word.pid = linked.linked.trk[s].pid;
        cand.word.z0 = store.trk[s].z0;
        cand.word.weight = WEIGHT_W'(WEIGHT_ONE);
        cand.word.charge = store.trk[s].charge;
        cand.word.displaced = store.trk[s].displaced;
        cand.index = s;
        cands.push_back(cand);
      end

      // Neutral hadrons and photons
      for (int n = 0; n < NUM_NEUTRALS; n++) begin
        indexed_cand_t cand;
        int w;
        int weighted;
        if (!linked.linked.neu[n].valid) continue;
        w = weight(linked.linked.neu[n], store, vertex, cfg, lanes);
        weighted = int'((longint'(linked.linked.neu[n].pt) * w) >> 8);
        if (weighted == 0 || weighted < int'(cfg.neutral_pt_min)) continue;
        cand.word = '0;
        cand.word.valid = 1'b1;
        cand.word.pt = bpf_pt_t'(weighted);
        cand.word.eta = linked.linked.neu[n].eta;
        cand.word.phi = linked.linked.neu[n].phi;
        cand.word.pid = linked.linked.neu[n].pid;
        cand.word.weight = WEIGHT_W'(w);
        cand.index = CAP_TRACK + n;
        cands.push_back(cand);
      end

      // pT first, then candidate index, by insertion
      for (int i = 1; i < cands.size(); i++) begin
        indexed_cand_t moving;
        int j;
        moving = cands[i];
        j = i - 1;
        while (j >= 0 && (cands[j].word.pt < moving.word.pt ||
                          (cands[j].word.pt == moving.word.pt && cands[j].index > moving.index))) begin
          cands[j+1] = cands[j];
          j--;
        end
        cands[j+1] = moving;
      end
      foreach (cands[i]) words.push_back(cands[i].word);
      return words;
    endfunction

    static function bit same_ranks(cand_queue_t words, bpf_cand_t ranks[RANKS]);
      for (int r = 0; r < RANKS; r++) begin
        if ((r < words.size() ? words[r] : '0) != ranks[r]) return 1'b0;
      end
      return 1'b1;
    endfunction

    static function void run(engine_event ev, bpf_cfg_t cfg);
      bpf_region_store_t built;
      cand_queue_t       words;
      built = link_model::built_store(ev.store, LINK_TRACKS, LINK_HAD_CLUSTERS, LINK_EM_CLUSTERS,
                                      LINK_MUONS);
      words = ranked(built, ev.vertex, cfg, PU_LANES);
      ev.count = words.size() > RANKS ? RANKS : words.size();
      for (int r = 0; r < RANKS; r++) begin
        ev.ranks[r] = r < words.size() ? words[r] : '0;
      end

      // Whether the slots and lanes left out of a reduced build changed the ranks kept
      if (Reduced) begin
        ev.lanes_matter = !same_ranks(ranked(built, ev.vertex, cfg, CAP_TRACK), ev.ranks);
        ev.slots_matter = !same_ranks(ranked(ev.store, ev.vertex, cfg, PU_LANES), ev.ranks);
      end
    endfunction

  endclass

  // Random regions with tracks close to the vertex
  class engine_maker;

    static function int random_value(int low, int high);
      return low + int'($urandom_range(0, high - low));
    endfunction

    static function bpf_region_store_t random_store(int fill, int vertex_z);
      bpf_region_store_t value;
      bit used[62*16];
      int centre_eta;
      int centre_phi;
      int percent;
      logic [$bits(bpf_region_store_t)+31:0] bits;
      for (int unsigned i = 0; i < $bits(bpf_region_store_t); i += 32) bits[i+:32] = $urandom;
      value = bits[$bits(bpf_region_store_t)-1:0];
      foreach (value.trk[s]) value.trk[s].valid = 1'b0;
      foreach (value.had[s]) value.had[s].valid = 1'b0;
      foreach (value.em[s]) value.em[s].valid = 1'b0;
      foreach (value.mu[s]) value.mu[s].valid = 1'b0;
      if (fill == 0) return value;
      foreach (used[i]) used[i] = 1'b0;
      centre_eta = random_value(-800, 800);
      centre_phi = random_value(-720, 719);
      percent = fill == 2 ? 100 : random_value(30, 90);
      for (int kind = 0; kind < 4; kind++) begin
        int slots;
        slots = kind == 0 ? CAP_TRACK : kind == 1 ? CAP_HAD : kind == 2 ? CAP_EM : CAP_MUON;
        for (int s = 0; s < slots; s++) begin
          int position;
          int eta;
          int phi;
          bpf_src_t src;
          bit core;
          if (random_value(0, 99) >= percent) continue;
          do position = random_value(0, 62 * 16 - 1); while (used[position]);
          used[position] = 1'b1;
          src.row = 6'(position / 16);
          src.link = 4'(position % 16);
          eta = centre_eta + random_value(-90, 90);
          phi = link_model::wrap_once(centre_phi + random_value(-120, 120));
          core = random_value(0, 99) < 75;
          case (kind)
            0: begin
              value.trk[s].valid = 1'b1;
              value.trk[s].core = core;
              value.trk[s].src = src;
              value.trk[s].pt = bpf_pt_t
                  '(random_value(0, 99) < 90 ? random_value(0, 600) : random_value(0, 20000));
              value.trk[s].eta = bpf_eta_t'(eta);
              value.trk[s].phi = bpf_phi_t'(phi);
              value.trk[s].displaced = random_value(0, 3) == 0;
              if (value.trk[s].displaced) begin
                int z0;
                z0 = vertex_z + random_value(-280, 280);
                if (z0 > 511) z0 = 511;
                if (z0 < -512) z0 = -512;
                value.trk[s].z0 = bpf_z0_t'(random_value(0, 2) == 0 ? random_value(-512, 511) : z0);
              end else begin
                value.trk[s].z0 = bpf_z0_t'(random_value(0, 2) == 0 ? random_value(-512, 511) :
                                            vertex_z + random_value(-30, 30));
              end
            end
            1, 2: begin
              bpf_calo_t calo;
              calo = value.had[0];
              calo.valid = 1'b1;
              calo.core = core;
              calo.src = src;
              calo.et = bpf_pt_t'(random_value(0, kind == 1 ? 2000 : 600));
              calo.eta = bpf_eta_t'(eta);
              calo.phi = bpf_phi_t'(phi);
              if (kind == 1) value.had[s] = calo;
              else value.em[s] = calo;
            end
            default: begin
              value.mu[s].valid = 1'b1;
              value.mu[s].core = core;
              value.mu[s].src = src;
              value.mu[s].pt = bpf_pt_t'(random_value(0, 600));
              value.mu[s].eta = bpf_eta_t'(eta);
              value.mu[s].phi = bpf_phi_t'(phi);
            end
          endcase
        end
      end
      return value;
    endfunction

    static function bpf_cfg_t random_cfg();
      bpf_cfg_t value;
      value = CFG_RESET;
      value.limit_had = 8'(random_value(10, 40));
      value.limit_em = 8'(random_value(10, 40));
      value.limit_mu = 8'(random_value(10, 40));
      value.pu_zcut = 10'(random_value(5, 40));
      value.disp_zcut = random_value(0, 2) == 0 ? CFG_RESET.disp_zcut : 10'(random_value(0, 250));
      value.neutral_pt_min = 16'(random_value(0, 20));
      foreach (value.pu_median[i]) value.pu_median[i] = ALPHA_W'(random_value(-200000, 800000));
      foreach (value.pu_invrms[i]) value.pu_invrms[i] = 16'(random_value(1000, 30000));
      foreach (value.res_thr[i]) value.res_thr[i] = 16'(random_value(0, 200));
      return value;
    endfunction

  endclass

  // Traffic
  int unsigned now = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned events_done = 0;
  int unsigned candidates_seen = 0;
  int unsigned weighted_seen = 0;
  int unsigned displaced_seen = 0;
  int unsigned lanes_changed = 0;
  int unsigned slots_changed = 0;
  int unsigned next_seq = 0;
  int unsigned last_link = 0;
  bit          any_link = 1'b0;
  engine_event pending             [$];
  engine_event active              [$];
  engine_event reading             [$];

  function automatic void report(string what);
    errors++;
    if (errors <= 30) $display("error: cycle %0d: %s", now, what);
  endfunction

  task automatic schedule(string name, bpf_region_store_t value, bpf_vertex_t vertex_value,
                          bit epoch, int unsigned gap);
    engine_event ev;
    int unsigned earliest;
    ev = new();
    ev.name = name;
    ev.store = value;
    ev.vertex = vertex_value;
    ev.tag = '0;
    ev.tag.seq = 3'(next_seq);
    ev.tag.epoch = epoch;
    ev.tag.slot = 10'($urandom_range(0, SLOTS_PER_ORBIT - 1));
    ev.tag.bx = 12'($urandom_range(0, BX_PER_ORBIT - 1));
    ev.tag.orbit = 24'($urandom);
    next_seq++;
    engine_model::run(ev, cfg[epoch]);
    earliest = now + 2;
    if (any_link && last_link + gap > earliest) earliest = last_link + gap;
    ev.link_cycle = earliest;
    last_link = earliest;
    any_link = 1'b1;
    pending.push_back(ev);
  endtask

  task automatic wait_idle();
    while (pending.size() != 0 || active.size() != 0 || reading.size() != 0) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  // Strobes, inputs and buffer reads, set up on the falling edge for the next rising edge
  always @(negedge clk) begin
    sched = '0;
    store_valid = 1'b0;
    vertex_valid = 1'b0;
    rd_en = 1'b0;
    rd_addr = '0;

    // Read results of this clock
    foreach (reading[i]) begin
      int unsigned pair;
      engine_event ev;
      ev   = reading[i];
      pair = now - (ev.link_cycle + ToMerge + CB_READ_LATENCY);
      if (now >= ev.link_cycle + ToMerge + CB_READ_LATENCY && pair < Pairs) begin
        for (int half = 0; half < 2; half++) begin
          checks++;
          if (rd_data[half] !== ev.ranks[2*pair+half]) begin
            report($sformatf(
                   "%s seq %0d rank %0d: %p, want %p",
                   ev.name,
                   ev.tag.seq,
                   2 * pair + half,
                   rd_data[half],
                   ev.ranks[2*pair+half]
                   ));
          end
          if (rd_data[half].valid) candidates_seen++;
          if (rd_data[half].valid && rd_data[half].displaced) displaced_seen++;
          if (rd_data[half].valid && rd_data[half].weight != WEIGHT_W'(WEIGHT_ONE)) begin
            weighted_seen++;
          end
        end
        if (rd_corrected !== 2'b00 || rd_uncorrectable !== 2'b00) begin
          report($sformatf(
                 "%s: memory flags %b %b on a clean read", ev.name, rd_corrected, rd_uncorrectable
                 ));
        end
      end
    end
    while (reading.size() != 0 && now >= reading[0].link_cycle + ToDone) begin
      engine_event ev;
      ev = reading.pop_front();
      events_done++;
      if (ev.lanes_matter) lanes_changed++;
      if (ev.slots_matter) slots_changed++;
    end

    if (!rst_n) begin
      pending.delete();
      active.delete();
      reading.delete();
    end

    // Strobes of the events in flight
    if (pending.size() != 0 && pending[0].link_cycle == now) begin
      engine_event ev;
      ev = pending.pop_front();
      sched.store.pulse = 1'b1;
      sched.store.tag = ev.tag;
      sched.link.pulse = 1'b1;
      sched.link.tag = ev.tag;
      store_valid = 1'b1;
      store_tag = ev.tag;
      store = ev.store;
      active.push_back(ev);
    end
    foreach (active[i]) begin
      engine_event ev;
      ev = active[i];
      if (now == ev.link_cycle + ToVertex) begin
        sched.vertex.pulse = 1'b1;
        sched.vertex.tag = ev.tag;
        vertex_valid = 1'b1;
        vertex_tag = ev.tag;
        vertex = ev.vertex;
      end
      if (now == ev.link_cycle + ToPu) begin
        sched.pu.pulse = 1'b1;
        sched.pu.tag   = ev.tag;
      end
      if (now == ev.link_cycle + ToSort) begin
        sched.sort = '{pulse: 1'b1, tag: ev.tag};
      end
      if (now == ev.link_cycle + ToMerge) begin
        sched.merge.pulse = 1'b1;
        sched.merge.tag   = ev.tag;
        reading.push_back(ev);
      end
    end
    while (active.size() != 0 && now >= active[0].link_cycle + ToMerge) void'(active.pop_front());

    // Reads of the global merge, one pair per clock from the merge strobe
    foreach (reading[i]) begin
      int unsigned pair;
      pair = now - reading[i].link_cycle - ToMerge;
      if (now >= reading[i].link_cycle + ToMerge && pair < Pairs) begin
        rd_en   = 1'b1;
        rd_addr = {reading[i].tag.seq[0], 4'(pair)};
      end
    end

    now++;
    if (now > MaxCycles) $fatal(1, "FAIL engine: watchdog after %0d cycles", now);
  end

  function automatic bpf_vertex_t random_vertex();
    bpf_vertex_t value;
    value = '0;
    value.valid = engine_maker::random_value(0, 9) != 0;
    value.z = bpf_z0_t'(engine_maker::random_value(-400, 400));
    value.frac = 1'(engine_maker::random_value(0, 1));
    value.sum_pt = VTX_SUM_W'($urandom);
    return value;
  endfunction

  initial begin
    int unsigned events;
    if (!$value$plusargs("events=%d", events)) events = 40;
    cfg[0] = engine_maker::random_cfg();
    cfg[1] = engine_maker::random_cfg();
    sched = '0;
    store = '0;
    store_valid = 1'b0;
    store_tag = '0;
    vertex = '0;
    vertex_valid = 1'b0;
    vertex_tag = '0;
    rd_en = 1'b0;
    rd_addr = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    // The buffer clears itself after reset
    repeat (100) @(negedge clk);

    for (int unsigned i = 0; i < events; i++) begin
      bpf_vertex_t vertex_value;
      int fill;
      vertex_value = random_vertex();
      fill = engine_maker::random_value(0, 9) == 0 ? 0 :
          engine_maker::random_value(0, 3) == 0 ? 2 : 1;
      schedule(fill == 0 ? "empty" : fill == 2 ? "full" : "typical", engine_maker::random_store(
               fill, int'(vertex_value.z)), vertex_value, 1'(engine_maker::random_value(0, 1)),
               engine_maker::random_value(0, 2) == 0 ? SLOT_CLOCKS + engine_maker::random_value(
               1, 30) : SLOT_CLOCKS);
      if (pending.size() > 4) begin
        while (pending.size() > 2) @(negedge clk);
      end
    end
    wait_idle();

    $display("%0d events, %0d checks, %0d candidates, %0d with a weight below one, %0d errors",
             events_done, checks, candidates_seen, weighted_seen, errors);
    $display("%0d displaced candidates", displaced_seen);
    if (events_done != events) report("not every event was read back");
    if (candidates_seen == 0 || weighted_seen == 0) report("no weighted candidate was seen");
    if (displaced_seen == 0) report("no displaced candidate was seen");
    if (Reduced) begin
      $display("reduced build: %0d events ranked otherwise with every lane, %0d with every slot",
               lanes_changed, slots_changed);
      if (PU_LANES < LINK_TRACKS && lanes_changed == 0) begin
        report("no event had a track above the pile-up lanes that would change the ranks");
      end
      if (slots_changed == 0) report("no event had an object above the built slots that mattered");
    end
    if (errors == 0) $display("PASS engine");
    else $display("FAIL engine");
    $finish;
  end

endmodule
