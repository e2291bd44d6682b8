// Timebase against a clock-by-clock model of the orbit, slot and resynchronization rules

module tb_bpf_timebase #(
    parameter int unsigned BUILD = bpf_pkg::BUILD_SMALL
);
  import bpf_pkg::*;
  localparam bit LARGE = BUILD == BUILD_LARGE;

  localparam int unsigned NumLinks = num_links(LARGE);
  localparam int unsigned NumStrobes = 11;
  localparam longint Never = -1;
  localparam longint HalfOrbit = 19602;

  // Offsets of the strobes from N(k), in bpf_sched_t order
  localparam int unsigned StrobeOffset[NumStrobes] = '{
      0,
      DEADLINE_OFFSET,
      DEADLINE_OFFSET + T_RELEASE,
      DEADLINE_OFFSET + T_STORE,
      DEADLINE_OFFSET + T_LINK,
      DEADLINE_OFFSET + T_VERTEX,
      DEADLINE_OFFSET + T_PU,
      DEADLINE_OFFSET + T_SORT,
      DEADLINE_OFFSET + T_MERGE,
      DEADLINE_OFFSET + T_FRAME,
      DEADLINE_OFFSET + T_OUT
  };

  logic                           clk = 1'b0;
  logic                           rst_n;
  logic                           bc0;
  logic                           ocr;
  logic                           resync_req;
  bpf_cfg_t        [         1:0] cfg;
  logic                           epoch;
  bpf_link_state_e [NumLinks-1:0] link_state;
  logic            [NumLinks-1:0] link_up;
  bpf_sched_t                     sched;
  bpf_tb_flags_t                  flags;
  logic                           running;
  logic                           resync_active;
  logic                           orbit_start;
  logic                           requalify;
  logic                           skip_pulse;
  logic                           resync_pulse;
  logic                           bc0_error_pulse;

  always #1 clk = ~clk;

  bpf_timebase #(
      .BUILD(BUILD)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .bc0_i            (bc0),
      .ocr_i            (ocr),
      .resync_req_i     (resync_req),
      .cfg_i            (cfg),
      .epoch_i          (epoch),
      .link_state_i     (link_state),
      .link_up_i        (link_up),
      .sched_o          (sched),
      .flags_o          (flags),
      .running_o        (running),
      .resync_active_o  (resync_active),
      .orbit_start_o    (orbit_start),
      .requalify_o      (requalify),
      .skip_pulse_o     (skip_pulse),
      .resync_pulse_o   (resync_pulse),
      .bc0_error_pulse_o(bc0_error_pulse)
  );

  int unsigned errors = 0;
  int unsigned checks = 0;

  task automatic expect_true(input string what, input bit ok);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 30) $display("error at cycle %0d: %s", now, what);
    end
  endtask

  function automatic bpf_strobe_t strobe_of(input bpf_sched_t s, input int unsigned index);
    case (index)
      0: return s.slot_start;
      1: return s.deadline;
      2: return s.row_release;
      3: return s.store;
      4: return s.link;
      5: return s.vertex;
      6: return s.pu;
      7: return s.sort;
      8: return s.merge;
      9: return s.frame;
      default: return s.out;
    endcase
  endfunction

  // Stimulus state, configuration changes take effect at the start of a clock
  longint now = 0;
  bpf_cfg_t [1:0] cfg_want;
  logic epoch_want;
  longint next_bc0 = Never;
  longint extra_bc0 = Never;
  bit drop_bc0 = 1'b0;
  longint ocr_at = Never;
  longint resync_at = Never;

  // Links as the lanes would move them: hunting after a requalify, active a few slots later
  int link_slots_left[NumLinks];
  bpf_link_state_e link_state_next[NumLinks];

  // Model state
  bit m_running;
  longint m_phase;
  int m_orbit;
  bit m_ocr;
  bit m_pending;
  longint m_last_start;
  bit m_start_bc0;
  int m_frame_offset;
  int m_bx_offset;
  longint m_last_slot;
  bit m_skip;
  bit m_bc0_error;
  bit m_resync;
  int unsigned m_seq;

  typedef struct {
    longint   n;
    bpf_tag_t tag;
  } event_t;

  event_t events[$];
  longint slot_times[$];
  int unsigned skips_seen;

  // Slot starts as the timebase raised them, for the directed orbit number checks
  typedef struct {
    longint n;
    int     orbit;
  } slot_seen_t;

  slot_seen_t slots_seen[$];

  function automatic void model_reset();
    m_running = 0;
    m_phase = 0;
    m_orbit = 0;
    m_ocr = 0;
    m_pending = 0;
    m_last_start = Never;
    m_start_bc0 = 1;
    m_frame_offset = 0;
    m_bx_offset = 0;
    m_last_slot = -100000;
    m_skip = 0;
    m_bc0_error = 0;
    m_resync = 0;
    m_seq = 0;
    events.delete();
  endfunction

  // One clock of the interface rules, then every output of this clock against it
  task automatic model_step();
    bit start, perform, new_phase, is_orbit_start, missing, misplaced, bc0_err, late;
    bit busy, resync_now, scheduled, skipped;
    longint c;
    int k;
    bpf_tag_t tag;
    bpf_tb_flags_t want_flags;
    bpf_cfg_t active;
    bit was_running, was_resync;

    was_running = m_running;
    was_resync = m_resync;
    active = cfg[epoch];
    start = !m_running && bc0;
    perform = m_running && m_pending && bc0;
    new_phase = start || perform;
    c = m_running ? (now - m_phase) % ORBIT_CLOCKS : 0;
    missing = m_running && c == 0 && !bc0;
    misplaced = m_running && bc0 && c != 0 && !perform;
    bc0_err = missing || misplaced;

    if (new_phase) begin
      m_phase = now;
      c = 0;
      m_frame_offset = active.frame_offset > 65 ? 65 : int'(active.frame_offset);
      m_bx_offset = int'(active.bx_offset) % BX_PER_ORBIT;
    end
    is_orbit_start = new_phase || (m_running && c == 0);

    // Late bc0: a resynchronization less than half an orbit after an orbit start without bc0
    late = perform && !m_start_bc0 && now - m_last_start < HalfOrbit;
    if (start) begin
      m_orbit = 0;
      m_ocr   = 0;
    end else if (is_orbit_start) begin
      if (m_ocr || ocr) m_orbit = 0;
      else if (!late) m_orbit = (m_orbit + 1) % (1 << 24);
      m_ocr = 0;
    end else if (m_running && ocr) begin
      m_ocr = 1;
    end
    if (is_orbit_start) begin
      m_last_start = now;
      m_start_bc0  = bc0;
    end
    m_running = m_running || start;

    busy = 0;
    for (int l = 0; l < NumLinks; l++) begin
      if (!active.link_mask[l] && link_up[l] &&
          (link_state[l] == LINK_HUNTING || link_state[l] == LINK_QUALIFYING)) begin
        busy = 1;
      end
    end
    resync_now = (new_phase || m_resync) && busy;

    scheduled = 0;
    skipped = 0;
    if (m_running && c >= m_frame_offset && (c - m_frame_offset) % SLOT_CLOCKS == 0) begin
      k = int'((c - m_frame_offset) / SLOT_CLOCKS);
      if (now - m_last_slot < SLOT_CLOCKS) begin
        skipped = 1;
      end else begin
        scheduled = 1;
        tag.seq = 3'(m_seq);
        tag.epoch = epoch;
        tag.slot = 10'(k);
        tag.bx = 12'((m_bx_offset + BX_PER_SLOT * k) % BX_PER_ORBIT);
        tag.orbit = 24'(m_orbit);
        want_flags.skipped = m_skip;
        want_flags.resync = resync_now;
        want_flags.bc0_error = m_bc0_error || bc0_err;
        events.push_back('{n: now, tag: tag});
        slot_times.push_back(now);
        m_seq++;
        m_last_slot = now;
      end
    end

    // Outputs of this clock
    expect_true("running_o", running == was_running);
    expect_true("resync_active_o", resync_active == was_resync);
    expect_true("orbit_start_o", orbit_start == is_orbit_start);
    expect_true("requalify_o", requalify == new_phase);
    expect_true("resync_pulse_o", resync_pulse == new_phase);
    expect_true("skip_pulse_o", skip_pulse == skipped);
    expect_true("bc0_error_pulse_o", bc0_error_pulse == bc0_err);
    if (scheduled) begin
      expect_true($sformatf("flags %b want %b", flags, want_flags), flags == want_flags);
    end
    if (skipped) skips_seen++;

    for (int unsigned s = 0; s < NumStrobes; s++) begin
      bpf_strobe_t got;
      bit want;
      bpf_tag_t want_tag;

      got  = strobe_of(sched, s);
      want = 0;
      foreach (events[e]) begin
        if (events[e].n + StrobeOffset[s] == now) begin
          want = 1;
          want_tag = events[e].tag;
        end
      end
      expect_true($sformatf("strobe %0d pulse %b want %b", s, got.pulse, want), got.pulse == want);
      if (want && got.pulse) begin
        expect_true($sformatf("strobe %0d tag %h want %h", s, got.tag, want_tag),
                    got.tag == want_tag);
      end
    end
    while (events.size() > 0 && events[0].n + StrobeOffset[NumStrobes-1] < now) begin
      void'(events.pop_front());
    end

    // State for the next clock
    if (scheduled) begin
      m_skip = 0;
      m_bc0_error = 0;
    end else if (bc0_err) begin
      m_bc0_error = 1;
    end
    if (skipped) m_skip = 1;
    m_resync  = resync_now;
    m_pending = (m_pending && !new_phase) || resync_req || bc0_err;
  endtask

  // One clock: drive, model and check, then the edge
  task automatic cycle();
    @(posedge clk);
    #0.1;
    now++;
    bc0 = ((now == next_bc0) && !drop_bc0) || now == extra_bc0;
    if (now == next_bc0) begin
      drop_bc0 = 1'b0;
      next_bc0 += ORBIT_CLOCKS;
    end
    ocr = now == ocr_at;
    resync_req = now == resync_at;
    cfg = cfg_want;
    epoch = epoch_want;
    foreach (link_state[l]) link_state[l] = link_state_next[l];
    #0.1;
    // Lane stand-in: the state on this clock, hunting from the clock of a resynchronization
    if (requalify) begin
      for (int l = 0; l < NumLinks; l++) begin
        if (link_up[l]) begin
          link_state[l] = LINK_HUNTING;
          link_slots_left[l] = 1 + $urandom_range(4);
        end
      end
    end
    #0.1;
    if (rst_n) begin
      model_step();
      if (sched.slot_start.pulse) begin
        slots_seen.push_back('{n: now, orbit: int'(sched.slot_start.tag.orbit)});
      end
    end
    for (int l = 0; l < NumLinks; l++) begin
      link_state_next[l] = link_state[l];
      if (!link_up[l]) begin
        link_state_next[l] = LINK_DOWN;
      end else if (link_state[l] == LINK_DOWN) begin
        link_state_next[l] = LINK_HUNTING;
      end else if (sched.slot_start.pulse && link_state[l] != LINK_ACTIVE) begin
        link_slots_left[l]--;
        link_state_next[l] = (link_slots_left[l] <= 0) ? LINK_ACTIVE : LINK_QUALIFYING;
      end
    end
  endtask

  task automatic run(input longint cycles);
    for (longint n = 0; n < cycles; n++) cycle();
  endtask

  // Slot start times since a mark, for the directed gap checks
  function automatic void gaps_since(input longint from, output longint gaps[$]);
    gaps.delete();
    for (int i = 1; i < slot_times.size(); i++) begin
      if (slot_times[i] > from) gaps.push_back(slot_times[i] - slot_times[i-1]);
    end
  endfunction

  function automatic int count_gap(input longint gaps[$], input longint value);
    int n = 0;
    foreach (gaps[i]) if (gaps[i] == value) n++;
    return n;
  endfunction

  // Orbit ID of the last slot started before clock t, and of the first one at or after it
  function automatic int orbit_before(input longint t);
    for (int i = slots_seen.size() - 1; i >= 0; i--) begin
      if (slots_seen[i].n < t) return slots_seen[i].orbit;
    end
    return -1;
  endfunction

  function automatic int orbit_after(input longint t);
    foreach (slots_seen[i]) if (slots_seen[i].n >= t) return slots_seen[i].orbit;
    return -1;
  endfunction

  function automatic bit all_gaps_at_least(input longint gaps[$], input longint value);
    foreach (gaps[i]) if (gaps[i] < value) return 0;
    return 1;
  endfunction

  // Watchdog
  initial begin
    #(2 * 3_000_000);
    $display("FAIL timebase (watchdog)");
    $fatal(1, "watchdog");
  end

  initial begin
    longint mark;
    longint gaps[$];
    longint missed_at;
    longint late_at;
    int orbit_ahead;
    int unsigned skips_before;
    int unsigned errors_before;

    rst_n = 1'b0;
    bc0 = 1'b0;
    ocr = 1'b0;
    resync_req = 1'b0;
    epoch_want = 1'b0;
    cfg_want[0] = CFG_RESET;
    cfg_want[1] = CFG_RESET;
    cfg_want[0].frame_offset = 7'd20;
    cfg_want[0].bx_offset = 12'd100;
    cfg_want[1].frame_offset = 7'd100;
    cfg_want[1].bx_offset = 12'd4000;
    link_up = '1;
    link_up[1] = 1'b0;
    cfg_want[0].link_mask[2] = 1'b1;
    cfg_want[1].link_mask[2] = 1'b1;
    foreach (link_state[l]) link_state[l] = LINK_DOWN;
    foreach (link_state_next[l]) link_state_next[l] = LINK_DOWN;
    foreach (link_slots_left[l]) link_slots_left[l] = 0;
    cfg   = cfg_want;
    epoch = epoch_want;
    model_reset();
    repeat (3) @(posedge clk);
    #0.1 rst_n = 1'b1;

    // Stopped until the first bc0, which starts the timebase
    next_bc0 = now + 500;
    run(400);
    expect_true("no slot before the first bc0", slot_times.size() == 0);
    run(2 * ORBIT_CLOCKS);
    $display("start: %0d slots", slot_times.size());
    expect_true("594 slots per orbit", slot_times.size() == 2 * SLOTS_PER_ORBIT - 1);
    gaps_since(0, gaps);
    expect_true("steady gap 66", count_gap(gaps, SLOT_CLOCKS) == gaps.size());

    // Orbit counter reset
    ocr_at = now + 1234;
    run(2 * ORBIT_CLOCKS);

    // Missing bc0: error at the orbit start, resynchronization at the next bc0
    errors_before = errors;
    drop_bc0 = 1'b1;
    mark = now;
    run(2 * ORBIT_CLOCKS + 100);
    gaps_since(mark, gaps);
    expect_true("missing bc0 keeps the gaps", count_gap(gaps, SLOT_CLOCKS) == gaps.size());

    // Misplaced bc0
    extra_bc0 = now + 7777;
    mark = now;
    run(2 * ORBIT_CLOCKS);
    gaps_since(mark, gaps);
    expect_true("misplaced bc0 keeps the gaps", count_gap(gaps, SLOT_CLOCKS) == gaps.size());

    // bc0 early by 10: one slot skipped, then the next event carries the skip flag. The first
    // early bc0 is misplaced and the orbit start 10 clocks later has none, so the second early
    // bc0 resynchronizes almost an orbit after that start and still counts an orbit.
    skips_before = skips_seen;
    missed_at = next_bc0;
    next_bc0 -= 10;
    late_at = missed_at + ORBIT_CLOCKS - 10;
    mark = now;
    run(3 * ORBIT_CLOCKS);
    orbit_ahead = orbit_before(missed_at);
    gaps_since(mark, gaps);
    expect_true("early bc0 skips one slot", skips_seen == skips_before + 1);
    expect_true("early bc0 gaps at least 66", all_gaps_at_least(gaps, SLOT_CLOCKS));
    expect_true("early bc0 long gap", count_gap(gaps, 2 * SLOT_CLOCKS - 10) == 1);
    expect_true("early bc0 missing start counts", orbit_after(missed_at) == orbit_ahead + 1);
    expect_true("early bc0 resync counts", orbit_after(late_at) == orbit_ahead + 2);

    // bc0 late by 10: no skip, one gap of 76, and the orbit number counts the missing start only
    skips_before = skips_seen;
    missed_at = next_bc0;
    next_bc0 += 10;
    late_at = missed_at + 10;
    mark = now;
    run(3 * ORBIT_CLOCKS);
    orbit_ahead = orbit_before(missed_at);
    gaps_since(mark, gaps);
    expect_true("late bc0 does not skip", skips_seen == skips_before);
    expect_true("late bc0 gap 76", count_gap(gaps, SLOT_CLOCKS + 10) == 1);
    expect_true("late bc0 other gaps 66", count_gap(gaps, SLOT_CLOCKS) == gaps.size() - 1);
    expect_true("late bc0 keeps the orbit number", orbit_after(late_at) == orbit_ahead + 1);
    expect_true("orbit after the late bc0 counts", orbit_after(late_at + ORBIT_CLOCKS
                ) == orbit_ahead + 2);

    // Late bc0 with an ocr between the missing start and the late bc0
    missed_at = next_bc0;
    next_bc0 += 10;
    late_at = missed_at + 10;
    ocr_at  = missed_at + 4;
    run(3 * ORBIT_CLOCKS);
    expect_true("ocr before the late bc0 clears", orbit_after(late_at) == 0);
    expect_true("orbit after the late bc0 and ocr", orbit_after(late_at + ORBIT_CLOCKS) == 1);

    // Late bc0 with an ocr in the orbit before the missing start
    run(ORBIT_CLOCKS / 2);
    missed_at = next_bc0;
    next_bc0 += 10;
    late_at = missed_at + 10;
    ocr_at  = missed_at - 1000;
    run(3 * ORBIT_CLOCKS);
    expect_true("late bc0 after ocr stays 0", orbit_after(late_at) == 0);
    expect_true("orbit after ocr and late bc0", orbit_after(late_at + ORBIT_CLOCKS) == 1);

    // Late bc0 one clock inside half an orbit: the slots on both sides share one orbit ID
    missed_at = next_bc0;
    next_bc0 += HalfOrbit - 1;
    late_at = missed_at + HalfOrbit - 1;
    run(3 * ORBIT_CLOCKS);
    orbit_ahead = orbit_before(missed_at);
    expect_true("just under half, between", orbit_before(late_at) == orbit_ahead + 1);
    expect_true("just under half, after", orbit_after(late_at) == orbit_ahead + 1);

    // bc0 exactly half an orbit after the missing start is not late and counts an orbit
    missed_at = next_bc0;
    next_bc0 += HalfOrbit;
    late_at = missed_at + HalfOrbit;
    run(3 * ORBIT_CLOCKS);
    orbit_ahead = orbit_before(missed_at);
    expect_true("just over half, between", orbit_before(late_at) == orbit_ahead + 1);
    expect_true("just over half, after", orbit_after(late_at) == orbit_ahead + 2);

    // Software resynchronization, new offsets from the other bank after an epoch flip
    epoch_want = 1'b1;
    run(ORBIT_CLOCKS / 2);
    resync_at = now + 100;
    run(2 * ORBIT_CLOCKS);
    cfg_want[1].frame_offset = 7'd3;
    cfg_want[1].bx_offset = 12'd3563;
    resync_at = now + 5000;
    skips_before = skips_seen;
    run(2 * ORBIT_CLOCKS);
    expect_true("smaller frame offset skips one slot", skips_seen == skips_before + 1);

    // Frame offset one lower: the new slot would start 65 clocks after the last one
    cfg_want[1].frame_offset = 7'd2;
    resync_at = now + 5000;
    skips_before = skips_seen;
    mark = now;
    run(2 * ORBIT_CLOCKS);
    gaps_since(mark, gaps);
    expect_true("gap of 65 is skipped", skips_seen == skips_before + 1);
    expect_true("gap 131 after the skip", count_gap(gaps, 2 * SLOT_CLOCKS - 1) == 1);

    // Two requests before one bc0 merge into one resynchronization
    resync_at = now + 10;
    run(20);
    resync_at = now + 10;
    run(2 * ORBIT_CLOCKS);

    // Reset in mid-traffic, then a new bc0 phase
    run(12345);
    #0.1 rst_n = 1'b0;
    bc0 = 1'b0;
    repeat (5) @(posedge clk);
    now += 5;
    model_reset();
    slots_seen.delete();
    #0.1 rst_n = 1'b1;
    next_bc0 = now + 333;
    mark = now;
    run(300);
    expect_true("stopped after reset", slot_times[slot_times.size()-1] < mark);
    run(2 * ORBIT_CLOCKS);

    // Random bc0 faults
    for (int n = 0; n < 6; n++) begin
      case ($urandom_range(
          3
      ))
        0: drop_bc0 = 1'b1;
        1: extra_bc0 = now + $urandom_range(ORBIT_CLOCKS - 1);
        2: next_bc0 += $urandom_range(80);
        default: next_bc0 -= $urandom_range(80);
      endcase
      if ($urandom_range(1)) ocr_at = now + $urandom_range(ORBIT_CLOCKS - 1);
      if ($urandom_range(3) == 0) ocr_at = next_bc0;
      run(2 * ORBIT_CLOCKS);
    end

    gaps_since(0, gaps);
    expect_true("all gaps at least 66", all_gaps_at_least(gaps, SLOT_CLOCKS));

    $display("%0d checks, %0d errors, %0d slots, %0d skips", checks, errors, slot_times.size(),
             skips_seen);
    if (errors == 0) begin
      $display("PASS timebase");
      $finish;
    end else begin
      $display("FAIL timebase");
      $fatal(1, "timebase failed");
    end
  end

endmodule
