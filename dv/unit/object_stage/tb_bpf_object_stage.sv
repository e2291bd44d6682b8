// Event objects stage against the reference model, on the pair stream with the schedule strobes

module tb_bpf_object_stage;
  import bpf_pkg::*;
  import bpf_model_dpi_pkg::bpf_model_objects_from_ranks;
  import bpf_objects_tb_pkg::*;

  localparam int unsigned Ranks = 2 * FRAME_WORDS;
  localparam int unsigned Words = OBJ_LIVE_WORDS;
  localparam int unsigned ReadWords = Words;

  // Merge strobe to pair 0 and pair 63 to out strobe, large and small build
  localparam int LeadLarge = 11;
  localparam int LeadSmall = 7;
  localparam int OutLarge = T_OUT - T_MERGE - LeadLarge - (FRAME_WORDS - 1);
  localparam int OutSmall = T_OUT - T_MERGE - LeadSmall - (FRAME_WORDS - 1);
  localparam int BankLatency = 28;
  localparam int NextPairMin = 3;
  localparam int HadronWeight = 4;

  typedef enum int {
    SCENE_RANDOM,
    SCENE_CLUSTER,
    SCENE_MANY_SEEDS,
    SCENE_THRESHOLD,
    SCENE_SATURATE,
    SCENE_SPARSE,
    SCENE_EMPTY,
    SCENE_TAUS,
    SCENE_COUNT
  } scene_e;

  class stage_event;
    int              number;
    scene_e          scene;
    bpf_tag_t        tag;
    longint          merge_at;
    longint          first_at;
    longint          last_at;
    longint          out_at;
    int unsigned     seed_pt;
    int unsigned     pt_min;
    int unsigned     signal_dr2;
    int unsigned     tau_pt_min;
    int unsigned     pi0_pt;
    int unsigned     iso;
    bpf_cand_t       ranks         [Ranks];
    longint unsigned expected      [Words];
    bit              overflow;
    bit              tau_overflow;
    bit              overflow_seen;
    bit              started;
    bit              compared;
    bit              cancelled;
    bit              mismatch;
  endclass

  logic                            clk;
  logic                            rst_n;
  bpf_cfg_t   [               1:0] cfg;
  bpf_sched_t                      sched;
  logic                            merge_valid;
  logic       [               5:0] merge_index;
  bpf_cand_t  [               1:0] merge_data;
  bpf_tag_t                        merge_tag;
  bpf_word_t  [OBJ_LIVE_WORDS-1:0] bank;
  bpf_tag_t                        bank_tag;
  logic                            overflow_valid;
  logic                            overflow;
  logic                            tau_overflow;
  bpf_tag_t                        overflow_tag;

  bpf_object_stage u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .sched_i             (sched),
      .merge_valid_i       (merge_valid),
      .merge_index_i       (merge_index),
      .merge_data_i        (merge_data),
      .merge_tag_i         (merge_tag),
      .bank_o              (bank),
      .bank_tag_o          (bank_tag),
      .jet_overflow_valid_o(overflow_valid),
      .jet_overflow_o      (overflow),
      .tau_overflow_o      (tau_overflow),
      .jet_overflow_tag_o  (overflow_tag)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Options
  int unsigned event_count;
  int unsigned reset_count;
  bit          tight;
  bit          gaps;
  bit          junk;
  bit          trace;
  int          reset_quiet;

  // Schedule, keyed by clock
  stage_event  pair_event          [longint];
  int          pair_index_at       [longint];
  stage_event  merge_event         [longint];
  stage_event  out_event           [longint];
  stage_event  events              [          $];
  stage_event  overflow_q          [          $];
  stage_event  reading;
  longint      read_end;
  int          first_open;

  longint      cycle;
  int          next_number;
  bpf_tag_t    next_tag;
  int unsigned failures;
  int unsigned compared;
  int unsigned cancelled;
  int unsigned overflow_events;
  int unsigned tau_overflow_events;
  int unsigned taus_sent;
  int unsigned full_events;
  int unsigned jets_sent;
  int unsigned displaced_jets;
  int unsigned idle_clocks;
  int unsigned scene_seen          [SCENE_COUNT];

  task automatic fail(input string what);
    failures++;
    if (failures <= 40) $display("FAIL object_stage %s", what);
  endtask

  // Candidates
  function automatic point_t anywhere(input int pt);
    return saturated_point(pt, $urandom_range(2047) - 1024, $urandom_range(1439) - 720);
  endfunction

  function automatic void make_ranks(input scene_e scene, input int seed, input int pt_min,
                                     input int tau_pt_min, output bpf_cand_t ranks[Ranks]);
    point_t points            [$];
    int     null_percent;
    int     displaced_percent;
    null_percent = pick('{0, 0, 3, 10, 30});
    displaced_percent = pick('{0, 0, 10, 50, 100});

    case (scene)
      // Charged hadrons with a few close neighbours on a grid of 200, mostly above the tau pT
      SCENE_TAUS: begin
        int seeds = pick('{4, 8, 9, 12, 16, 16});
        int low = tau_pt_min > seed ? tau_pt_min : seed;
        int cells[$];
        if (low > 60000) low = 60000;
        for (int i = 0; i < 70; i++) cells.push_back(i);
        cells.shuffle();
        for (int s = 0; s < seeds; s++) begin
          int eta = -900 + 200 * (cells[s] % 10);
          int phi = -700 + 200 * (cells[s] / 10);
          int pt = low + $urandom_range(pick('{0, 40, 400, 3000}));
          int others = $urandom_range(4);
          points.push_back(saturated_point(pt, eta, phi, 1));
          for (int i = 0; i < others; i++) begin
            int deta = $urandom_range(40) - 20;
            int dphi = $urandom_range(40) - 20;
            int pid = pick('{1, 1, 4, 5, 5, 2, 3});
            points.push_back(saturated_point($urandom_range(pt / 4), eta + deta, phi + dphi, pid));
          end
        end
        for (int i = $urandom_range(20); i > 0; i--) points.push_back(anywhere($urandom_range(20)));
        null_percent = pick('{0, 0, 5});
      end

      SCENE_RANDOM: begin
        int top = pick('{200, 3000, 3000, 20000, 65535});
        int count = $urandom_range(Ranks);
        for (int i = 0; i < count; i++) points.push_back(anywhere($urandom_range(top)));
      end

      SCENE_CLUSTER: begin
        int centres = $urandom_range(20, 1);
        int spread = pick('{30, 91, 130, 200});
        int eta[$];
        int phi[$];
        random_centres(centres, 900, eta, phi);
        for (int i = 0; i < Ranks; i++) begin
          int c = $urandom_range(centres - 1);
          points.push_back(saturated_point(
                           seed - seed / 2 + $urandom_range(
                               seed / 2 + 600
                           ),
                           eta[c] + $urandom_range(
                               2 * spread
                           ) - spread,
                           phi[c] + $urandom_range(
                               2 * spread) - spread
                           ));
        end
      end

      // Seeds on a grid of 200, so that no seed lies in another's cone
      SCENE_MANY_SEEDS: begin
        int seeds = pick('{16, 17, 18, 24, 40, 70});
        int cells[$];
        for (int i = 0; i < 70; i++) cells.push_back(i);
        cells.shuffle();
        for (int s = 0; s < seeds; s++) begin
          int eta = -900 + 200 * (cells[s] % 10);
          int phi = -700 + 200 * (cells[s] / 10);
          int pt = seed + $urandom_range(3000);
          points.push_back(saturated_point(pt, eta, phi));
          if ($urandom_range(2) == 0) begin
            points.push_back(saturated_point(
                             pt - $urandom_range(
                                 50
                             ),
                             eta + $urandom_range(
                                 120
                             ) - 60,
                             phi + $urandom_range(
                                 120) - 60
                             ));
          end
        end
        for (int i = points.size(); i < Ranks; i++) begin
          points.push_back(anywhere(seed > 0 ? $urandom_range(seed - 1) : 0));
        end
        null_percent = pick('{0, 0, 5});
      end

      SCENE_THRESHOLD: begin
        int count = $urandom_range(Ranks, 8);
        for (int i = 0; i < count; i++) begin
          points.push_back(anywhere(
                           pick('{seed - 1, seed, seed + 1, pt_min - 1, pt_min, pt_min + 1})));
        end
      end

      SCENE_SATURATE: begin
        int centres = $urandom_range(3, 1);
        int drop = pick('{0, 9000, 40000});
        int eta[$];
        int phi[$];
        random_centres(centres, 900, eta, phi);
        for (int i = 0; i < Ranks; i++) begin
          int c = $urandom_range(centres - 1);
          points.push_back(saturated_point(
                           65535 - $urandom_range(
                               drop
                           ),
                           eta[c] + $urandom_range(
                               80
                           ) - 40,
                           phi[c] + $urandom_range(
                               80) - 40
                           ));
        end
        null_percent = pick('{0, 0, 5});
      end

      SCENE_SPARSE: begin
        int count = $urandom_range(8, 1);
        for (int i = 0; i < count; i++) points.push_back(anywhere($urandom_range(4000)));
        null_percent = pick('{50, 90, 97});
      end

      default: ;
    endcase

    place_thinned(points, null_percent, HadronWeight, ranks, displaced_percent);
  endfunction

  // Configuration banks
  function automatic void random_bank(input int bank_index);
    cfg[bank_index].jet_seed_pt = bpf_pt_t
        '(pick('{0, 8, 8, 40, 200, 1000, $urandom_range(2000), $urandom_range(65535), 65535}));
    cfg[bank_index].jet_pt_min = bpf_pt_t
        '(pick('{0, 60, 60, 200, 1000, $urandom_range(5000), $urandom_range(65535), 65535}));
    cfg[bank_index].tau_signal_dr2 = TAU_DR2_W
        '(pick('{525, 525, 0, 8403, 8404, 65535, $urandom_range(16383), $urandom_range(2000)}));
    cfg[bank_index].tau_pt_min =
        bpf_pt_t'(pick('{80, 80, 0, $urandom_range(400), $urandom_range(65535), 65535}));
    cfg[bank_index].tau_pi0_pt =
        bpf_pt_t'(pick('{10, 10, 0, $urandom_range(200), $urandom_range(65535), 65535}));
    cfg[bank_index].tau_iso =
        TAU_ISO_W'(pick('{64, 64, 0, 256, $urandom_range(512), $urandom_range(65535), 65535}));
    cfg[bank_index].neutral_pt_min = bpf_pt_t'($urandom());
    cfg[bank_index].vtx_pt_min = bpf_pt_t'($urandom());
  endfunction

  // A bank is held from the merge strobe until the stage has written the event's objects. Events
  // lost to a reset keep their old times, later than those of the events scheduled after the
  // reset, so they are skipped before the list is cut at the first future merge strobe.
  function automatic bit bank_busy(input int bank_index);
    for (int i = first_open; i < events.size(); i++) begin
      stage_event e = events[i];
      if (e.cancelled) continue;
      if (e.merge_at - 1 > cycle) break;
      if (e.tag.epoch == bank_index && cycle <= e.last_at + BankLatency + 4) return 1;
    end
    return 0;
  endfunction

  // Schedule
  function automatic int gap();
    if (!gaps || $urandom_range(2) != 0) return 0;
    return pick('{1, 1, 2, 3, $urandom_range(12, 4), $urandom_range(40, 13)});
  endfunction

  function automatic int spacing();
    if (tight) return 0;
    return pick('{0, 0, 0, $urandom_range(40, 1), $urandom_range(300, 41), $urandom_range(1500)});
  endfunction

  function automatic longint schedule_segment(input longint start, input int count);
    longint first = -1;
    longint at;
    for (int k = 0; k < count; k++) begin
      stage_event e = new;
      bit large_build = $urandom_range(1) != 0;
      int lead = large_build ? LeadLarge : LeadSmall;
      int out_delay = large_build ? OutLarge : OutSmall;
      if (!tight && $urandom_range(4) == 0) out_delay = $urandom_range(66, 30);
      if (first < 0) first = start + lead;

      e.number = next_number++;
      e.tag = next_tag;
      e.tag.epoch = $urandom_range(1);
      next_tag.seq++;
      next_tag.slot = (next_tag.slot + 1) % SLOTS_PER_ORBIT;
      next_tag.bx   = 12'($urandom_range(BX_PER_ORBIT - 1));
      if (next_tag.slot == 0) next_tag.orbit++;

      e.merge_at = first - lead;
      e.first_at = first;
      at = first;
      for (int index = 0; index < FRAME_WORDS; index++) begin
        if (index > 0) at += gap();
        pair_event[at] = e;
        pair_index_at[at] = index;
        at++;
      end
      e.last_at = at - 1;
      e.out_at = e.last_at + out_delay;
      merge_event[e.merge_at] = e;
      out_event[e.out_at] = e;
      events.push_back(e);
      first = e.last_at + NextPairMin + spacing();
    end
    return events[events.size()-1].out_at + ReadWords + 4;
  endfunction

  // Everything after the reset clock is lost
  function automatic void cancel_all();
    longint keys[$];
    foreach (events[i]) begin
      if (!events[i].compared && !events[i].cancelled) begin
        events[i].cancelled = 1'b1;
        cancelled++;
      end
    end
    foreach (pair_event[key]) if (key >= cycle) keys.push_back(key);
    foreach (keys[i]) begin
      pair_event.delete(keys[i]);
      pair_index_at.delete(keys[i]);
    end
    keys = {};
    foreach (merge_event[key]) if (key >= cycle) keys.push_back(key);
    foreach (keys[i]) merge_event.delete(keys[i]);
    keys = {};
    foreach (out_event[key]) if (key >= cycle) keys.push_back(key);
    foreach (keys[i]) out_event.delete(keys[i]);
    overflow_q = {};
    reading = null;
    next_tag.seq = '0;
  endfunction

  // Model result, taken on the merge strobe with the bank of the event's epoch
  function automatic void start_event(stage_event e);
    longint unsigned words     [Ranks];
    longint unsigned objects   [Words];
    int              jet_count;
    e.scene = scene_e'($urandom_range(SCENE_COUNT - 1));
    if (e.scene == SCENE_EMPTY && $urandom_range(1) != 0) e.scene = SCENE_CLUSTER;
    e.seed_pt = cfg[e.tag.epoch].jet_seed_pt;
    e.pt_min = cfg[e.tag.epoch].jet_pt_min;
    e.signal_dr2 = cfg[e.tag.epoch].tau_signal_dr2;
    e.tau_pt_min = cfg[e.tag.epoch].tau_pt_min;
    e.pi0_pt = cfg[e.tag.epoch].tau_pi0_pt;
    e.iso = cfg[e.tag.epoch].tau_iso;
    make_ranks(e.scene, int'(e.seed_pt), int'(e.pt_min), int'(e.tau_pt_min), e.ranks);
    foreach (e.ranks[r]) words[r] = 64'(e.ranks[r]);
    bpf_model_objects_from_ranks(words, e.seed_pt, e.pt_min, e.signal_dr2, e.tau_pt_min, e.pi0_pt,
                                 e.iso, objects);
    foreach (objects[w]) e.expected[w] = objects[w];
    e.overflow = objects[1][34];
    e.tau_overflow = objects[1][33];
    if (e.tau_overflow) tau_overflow_events++;
    taus_sent += int'(objects[1][38:35]);
    jet_count = int'(objects[1][43:39]);
    e.started = 1'b1;
    scene_seen[e.scene]++;
    if (e.overflow) overflow_events++;
    if (jet_count == MAX_JETS) full_events++;
    jets_sent += jet_count;
    for (int j = 0; j < MAX_JETS; j++) begin
      if (objects[OBJ_JET_WORD+j][16:13] != 0) displaced_jets++;
    end
    overflow_q.push_back(e);
    if (trace) begin
      $display(
          "event %0d seq %0d epoch %0d merge %0d pairs %0d to %0d out %0d seed_pt %0d pt_min %0d",
          e.number, e.tag.seq, e.tag.epoch, e.merge_at, e.first_at, e.last_at, e.out_at, e.seed_pt,
          e.pt_min);
    end
  endfunction

  // Checks
  task automatic check_overflow();
    stage_event e;
    if (!overflow_valid) return;
    if (overflow_q.size() == 0) begin
      fail($sformatf("clock %0d: jet overflow pulse with no event waiting", cycle));
      return;
    end
    e = overflow_q.pop_front();
    e.overflow_seen = 1'b1;
    if (overflow !== e.overflow || tau_overflow !== e.tau_overflow || overflow_tag !== e.tag) begin
      fail($sformatf(
           "event %0d clock %0d: jet overflow %0b tau overflow %0b tag %h, expected %0b, %0b and %h",
           e.number,
           cycle,
           overflow,
           tau_overflow,
           overflow_tag,
           e.overflow,
           e.tau_overflow,
           e.tag
           ));
    end
    if (cycle <= e.last_at + 1 || cycle > e.out_at) begin
      fail($sformatf(
           "event %0d: jet overflow pulse at clock %0d, last pair %0d, out strobe %0d",
           e.number,
           cycle,
           e.last_at,
           e.out_at
           ));
    end
  endtask

  task automatic check_bank(stage_event e, input string when);
    if (bank_tag !== e.tag) begin
      e.mismatch = 1'b1;
      fail(
          $sformatf(
          "event %0d %s clock %0d: bank tag %h, expected %h", e.number, when, cycle, bank_tag, e.tag
          ));
    end
    for (int w = 0; w < Words; w++) begin
      if (bank[w] !== e.expected[w]) begin
        if (!e.mismatch) begin
          $display(
              "FAIL object_stage event %0d %s clock %0d scene %s seed_pt %0d pt_min %0d signal_dr2 %0d tau_pt_min %0d pi0_pt %0d iso %0d",
              e.number, when, cycle, e.scene.name(), e.seed_pt, e.pt_min, e.signal_dr2,
              e.tau_pt_min, e.pi0_pt, e.iso);
          if (trace) foreach (e.ranks[r]) $display("rank %0d %h", r, e.ranks[r]);
        end
        e.mismatch = 1'b1;
        fail(
            $sformatf(
            "event %0d %s word %0d: expected %h, seen %h", e.number, when, w, e.expected[w], bank[w]
            ));
      end
    end
  endtask

  task automatic check_out();
    if (out_event.exists(cycle)) begin
      stage_event e = out_event[cycle];
      check_bank(e, "out strobe");
      if (!e.overflow_seen)
        fail($sformatf("event %0d: no jet overflow pulse by the out strobe", e.number));
      e.compared = 1'b1;
      compared++;
      reading  = e;
      read_end = cycle + ReadWords;
    end else if (reading != null) begin
      if (cycle <= read_end) check_bank(reading, "read");
      else reading = null;
    end
  endtask

  // Stimulus
  function automatic bpf_tag_t junk_tag();
    bpf_tag_t tag = bpf_tag_t'({$urandom(), $urandom()});
    if ($urandom_range(2) == 0) tag = next_tag;
    return tag;
  endfunction

  task automatic drive_idle();
    merge_valid = 1'b0;
    sched = '0;
    if (junk) begin
      merge_index = $urandom_range(3) == 0 ? 6'd0 : 6'($urandom());
      merge_tag   = junk_tag();
      merge_data  = {$urandom(), $urandom(), $urandom(), $urandom()};
      sched.frame = {1'($urandom()), junk_tag()};
      sched.sort  = {1'($urandom()), junk_tag()};
    end else begin
      merge_index = '0;
      merge_tag   = '0;
      merge_data  = '0;
    end
  endtask

  task automatic drive();
    drive_idle();
    if (merge_event.exists(cycle)) begin
      stage_event e = merge_event[cycle];
      start_event(e);
      sched.merge.pulse = 1'b1;
      sched.merge.tag   = e.tag;
    end
    if (out_event.exists(cycle)) begin
      sched.out.pulse = 1'b1;
      sched.out.tag   = out_event[cycle].tag;
    end
    if (pair_event.exists(cycle)) begin
      stage_event e = pair_event[cycle];
      int index = pair_index_at[cycle];
      merge_valid = 1'b1;
      merge_index = 6'(index);
      merge_data[0] = e.ranks[2*index];
      merge_data[1] = e.ranks[2*index+1];
      merge_tag = e.tag;
    end else begin
      idle_clocks++;
    end
  endtask

  // One clock: outputs are read and inputs driven on the falling edge
  task automatic step(input bit reset);
    @(negedge clk);
    cycle++;
    if (rst_n) check_overflow();
    if (reset) begin
      if (rst_n) begin
        if (trace) $display("core reset at clock %0d", cycle);
        cancel_all();
        cfg = {CFG_RESET, CFG_RESET};
      end
      rst_n = 1'b0;
      drive_idle();
      return;
    end
    if (!rst_n && trace) $display("core reset released at clock %0d", cycle);
    rst_n = 1'b1;

    while (first_open < events.size() &&
           (events[first_open].cancelled || events[first_open].out_at + 40 < cycle))
      first_open++;
    for (int b = 0; b < 2; b++) if (!bank_busy(b) && $urandom_range(11) == 0) random_bank(b);

    check_out();
    drive();
  endtask

  initial begin
    longint     end_at;
    longint     start;
    longint     reset_at;
    int         per_segment;
    int         first_event;
    int         place_reset;
    stage_event target;

    if (!$value$plusargs("events=%d", event_count)) event_count = 200;
    if (!$value$plusargs("resets=%d", reset_count)) reset_count = 0;
    tight = $test$plusargs("tight");
    gaps  = $test$plusargs("gaps");
    junk  = $test$plusargs("junk");
    trace = $test$plusargs("trace");
    if (!$value$plusargs("reset_quiet=%d", reset_quiet)) reset_quiet = 0;
    if ($bits(bpf_cand_t) != 64) fail("candidate word is not 64 bits");

    cfg = {CFG_RESET, CFG_RESET};
    next_tag = bpf_tag_t'({$urandom(), $urandom()});
    next_tag.seq = 3'($urandom());
    next_tag.slot = 10'($urandom_range(SLOTS_PER_ORBIT - 1));
    rst_n = 1'b0;
    drive_idle();
    repeat (4) step(1'b1);

    per_segment = (event_count + reset_count) / (reset_count + 1);
    start = cycle + 5;
    for (int segment = 0; segment <= reset_count; segment++) begin
      first_event = events.size();
      end_at = schedule_segment(start, per_segment);
      if (segment < reset_count) begin
        // Reset mostly in mid-stream, else around the strobe, the bank write or the read
        target = events[first_event+$urandom_range(per_segment-1)];
        place_reset = $urandom_range(5);
        case (place_reset)
          0: reset_at = target.merge_at + $urandom_range(target.first_at - target.merge_at);
          1: reset_at = target.last_at + $urandom_range(BankLatency + 2);
          2: reset_at = target.out_at + $urandom_range(ReadWords);
          default: reset_at = target.first_at + 1 + $urandom_range(63);
        endcase
        while (cycle + 1 < reset_at) step(1'b0);
        repeat ($urandom_range(8, 1)) step(1'b1);
        start = cycle + $urandom_range(reset_quiet + 40, reset_quiet + 2);
      end else begin
        while (cycle < end_at) step(1'b0);
      end
    end

    foreach (events[i]) begin
      if (!events[i].cancelled && !events[i].compared)
        fail($sformatf("event %0d was never compared", events[i].number));
    end
    if (overflow_q.size() != 0)
      fail($sformatf("%0d jet overflow pulses missing", overflow_q.size()));
    if (compared == 0) fail("no event compared");
    if (compared >= 100 && overflow_events == 0) fail("no event set the jet overflow flag");
    if (compared >= 100 && tau_overflow_events == 0) fail("no event set the tau overflow flag");
    if (compared >= 100 && taus_sent == 0) fail("no tau sent");
    if (compared >= 100 && displaced_jets == 0) fail("no jet with displaced constituents");
    if (failures != 0) begin
      $display("FAIL object_stage: %0d failures, %0d events compared", failures, compared);
    end else begin
      $display(
          "PASS object_stage: %0d events compared, %0d lost to resets, %0d with jet overflow, %0d with 16 jets, %0d jets, %0d with displaced constituents, %0d taus, %0d with tau overflow, %0d idle clocks",
          compared, cancelled, overflow_events, full_events, jets_sent, displaced_jets, taus_sent,
          tau_overflow_events, idle_clocks);
    end
    $finish;
  end

endmodule
