// Orbit timebase and event schedule.
// We count orbit clocks from bc0, check every bc0 against the count and resynchronize at the
// next bc0 after an error or a software request. Slot starts come from the orbit count, and a
// new-phase slot closer than 66 clocks to the previous start is skipped. Every scheduled slot
// gets a ring entry with its time stamp and tag, and each schedule strobe fires at its fixed
// offset from that stamp, one clock after a registered compare.

`include "bpf_assert.svh"

module bpf_timebase
  import bpf_pkg::*;
#(
    parameter int unsigned BUILD = BUILD_SMALL
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   bc0_i,
    input  logic                                   ocr_i,
    input  logic                                   resync_req_i,
    input  bpf_cfg_t        [                 1:0] cfg_i,
    input  logic                                   epoch_i,
    input  bpf_link_state_e [num_links(BUILD)-1:0] link_state_i,
    input  logic            [num_links(BUILD)-1:0] link_up_i,
    output bpf_sched_t                             sched_o,
    output bpf_tb_flags_t                          flags_o,
    output logic                                   running_o,
    output logic                                   resync_active_o,
    output logic                                   orbit_start_o,
    output logic                                   requalify_o,
    output logic                                   skip_pulse_o,
    output logic                                   resync_pulse_o,
    output logic                                   bc0_error_pulse_o
);

  localparam int unsigned NumLinks = num_links(BUILD);
  localparam int unsigned RingSize = 8;
  localparam int unsigned TimeWidth = 10;
  localparam int unsigned NumStrobes = 10;
  localparam int unsigned OrbitCountWidth = 16;
  localparam int unsigned MaxFrameOffset = SLOT_CLOCKS - 1;
  localparam int unsigned GapWidth = 7;
  localparam int unsigned LateWindow = ORBIT_CLOCKS / 2;

  typedef logic [TimeWidth-1:0] time_t;
  typedef logic [OrbitCountWidth-1:0] orbit_count_t;

  // Strobe offsets from N(k), in ring order: deadline, row_release, store, link, vertex, pu,
  // sort, merge, frame, out
  localparam int unsigned StrobeOffset[NumStrobes] = '{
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
  localparam int unsigned LastOffset = DEADLINE_OFFSET + T_OUT;

  // State
  logic                          running_q;
  orbit_count_t                  count_q;
  logic         [          23:0] orbit_q;
  logic                          ocr_pending_q;
  logic                          bc0_missed_q;
  logic                          resync_pending_q;
  logic                          resync_active_q;
  logic         [           6:0] frame_offset_q;
  logic         [          11:0] bx_offset_q;
  orbit_count_t                  next_count_q;
  logic         [           9:0] next_slot_q;
  logic         [          11:0] next_bx_q;
  logic         [  GapWidth-1:0] gap_q;
  logic         [           2:0] seq_q;
  logic                          skip_pending_q;
  logic                          bc0_error_pending_q;
  time_t                         time_q;
  logic         [  RingSize-1:0] ring_valid_q;
  time_t                         ring_stamp_q        [RingSize];
  bpf_tag_t                      ring_tag_q          [RingSize];
  bpf_strobe_t  [NumStrobes-1:0] strobe_q;

  // Offsets loaded at a resynchronization
  logic         [ MAX_LINKS-1:0] active_mask;
  logic         [           6:0] load_frame_offset;
  logic         [          11:0] load_bx_offset;

  assign active_mask = cfg_i[epoch_i].link_mask;

  always_comb begin
    load_frame_offset = cfg_i[epoch_i].frame_offset;
    if (load_frame_offset > 7'(MaxFrameOffset)) begin
      load_frame_offset = 7'(MaxFrameOffset);
    end
    load_bx_offset = cfg_i[epoch_i].bx_offset;
    if (load_bx_offset >= 12'(BX_PER_ORBIT)) begin
      load_bx_offset = load_bx_offset - 12'(BX_PER_ORBIT);
    end
  end

  // bc0 check and resynchronization
  logic start;
  logic perform;
  logic new_phase;
  logic orbit_start;
  logic bc0_misplaced;
  logic bc0_missing;
  logic bc0_error;

  assign start = !running_q && bc0_i;
  assign perform = running_q && resync_pending_q && bc0_i;
  assign new_phase = start || perform;
  assign orbit_start = new_phase || (running_q && count_q == '0);
  assign bc0_misplaced = running_q && bc0_i && count_q != '0 && !perform;
  assign bc0_missing = running_q && count_q == '0 && !bc0_i;
  assign bc0_error = bc0_misplaced || bc0_missing;

  // Orbit clock and orbit number
  orbit_count_t        count_now;
  logic         [23:0] orbit_now;
  logic                ocr_seen;
  logic                late_bc0;

  assign count_now = new_phase ? '0 : count_q;
  assign ocr_seen = ocr_pending_q || ocr_i;

  // A bc0 that performs a resynchronization less than half an orbit after an orbit start
  // without one is the late bc0 of that orbit, whose number was already counted at that start.
  // count_q is the distance from that start, and 0 means this clock is an orbit start anyway.
  assign late_bc0 = perform && bc0_missed_q && count_q != '0 &&
      count_q < OrbitCountWidth'(LateWindow);

  always_comb begin
    orbit_now = orbit_q;
    if (start) begin
      orbit_now = '0;
    end else if (orbit_start && ocr_seen) begin
      orbit_now = '0;
    end else if (orbit_start && !late_bc0) begin
      orbit_now = orbit_q + 24'd1;
    end
  end

  // Slot due on this clock
  logic         [ 6:0] frame_offset_now;
  logic         [11:0] bx_offset_now;
  orbit_count_t        slot_count;
  logic         [ 9:0] slot_index;
  logic         [11:0] slot_bx;
  logic                slot_due;
  logic                skip;
  logic                schedule;
  logic         [11:0] bx_step;

  assign frame_offset_now = new_phase ? load_frame_offset : frame_offset_q;
  assign bx_offset_now = new_phase ? load_bx_offset : bx_offset_q;
  assign slot_count = orbit_start ? OrbitCountWidth'(frame_offset_now) : next_count_q;
  assign slot_index = orbit_start ? '0 : next_slot_q;
  assign slot_bx = orbit_start ? bx_offset_now : next_bx_q;
  assign slot_due = (running_q || start) && count_now == slot_count;
  assign skip = slot_due && gap_q < GapWidth'(SLOT_CLOCKS);
  assign schedule = slot_due && !skip;
  assign bx_step = slot_bx + 12'(BX_PER_SLOT);

  // Resynchronization in progress
  logic [NumLinks-1:0] link_busy;
  logic                resync_now;

  always_comb begin
    for (int unsigned l = 0; l < NumLinks; l++) begin
      link_busy[l] = !active_mask[l] && link_up_i[l] &&
          (link_state_i[l] == LINK_HUNTING || link_state_i[l] == LINK_QUALIFYING);
    end
  end

  // link_state_i must be the state on this clock, after this clock's verdict and requalify,
  // because the flag ends on the very clock the last link qualifies or goes down
  assign resync_now = (new_phase || resync_active_q) && |link_busy;

  // Timebase registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      count_q <= '0;
      orbit_q <= '0;
      ocr_pending_q <= 1'b0;
      bc0_missed_q <= 1'b0;
      resync_pending_q <= 1'b0;
      resync_active_q <= 1'b0;
      frame_offset_q <= '0;
      bx_offset_q <= '0;
      next_count_q <= '0;
      next_slot_q <= '0;
      next_bx_q <= '0;
      gap_q <= '1;
      seq_q <= '0;
      skip_pending_q <= 1'b0;
      bc0_error_pending_q <= 1'b0;
    end else begin
      running_q <= running_q || start;
      resync_active_q <= resync_now;
      if (running_q || start) begin
        count_q <= (count_now == OrbitCountWidth'(ORBIT_CLOCKS - 1)) ? '0 : count_now + 1'b1;
        orbit_q <= orbit_now;
        ocr_pending_q <= orbit_start ? 1'b0 : ocr_seen;
        if (orbit_start) begin
          bc0_missed_q <= bc0_missing;
        end
      end

      // A request on the clock that performs one waits for the next bc0
      resync_pending_q <= (resync_pending_q && !perform && !start) || resync_req_i || bc0_error;

      if (new_phase) begin
        frame_offset_q <= load_frame_offset;
        bx_offset_q <= load_bx_offset;
      end

      if (slot_due) begin
        next_count_q <= slot_count + OrbitCountWidth'(SLOT_CLOCKS);
        next_slot_q <= slot_index + 10'd1;
        next_bx_q <= (bx_step >= 12'(BX_PER_ORBIT)) ? bx_step - 12'(BX_PER_ORBIT) : bx_step;
      end else if (orbit_start) begin
        next_count_q <= slot_count;
        next_slot_q <= slot_index;
        next_bx_q <= slot_bx;
      end

      if (schedule) begin
        gap_q <= GapWidth'(1);
      end else if (gap_q != '1) begin
        gap_q <= gap_q + 1'b1;
      end

      if (schedule) begin
        seq_q <= seq_q + 3'd1;
      end

      if (skip) begin
        skip_pending_q <= 1'b1;
      end else if (schedule) begin
        skip_pending_q <= 1'b0;
      end

      if (schedule) begin
        bc0_error_pending_q <= 1'b0;
      end else if (bc0_error) begin
        bc0_error_pending_q <= 1'b1;
      end
    end
  end

  // Slot start strobe and flags
  bpf_tag_t slot_tag;

  assign slot_tag = '{
          seq: seq_q,
          epoch: epoch_i,
          slot: slot_index,
          bx: slot_bx,
          orbit: orbit_now
      };

  always_comb begin
    sched_o = '0;
    sched_o.slot_start.pulse = schedule;
    sched_o.slot_start.tag = schedule ? slot_tag : '0;
    sched_o.deadline = strobe_q[0];
    sched_o.row_release = strobe_q[1];
    sched_o.store = strobe_q[2];
    sched_o.link = strobe_q[3];
    sched_o.vertex = strobe_q[4];
    sched_o.pu = strobe_q[5];
    sched_o.sort = strobe_q[6];
    sched_o.merge = strobe_q[7];
    sched_o.frame = strobe_q[8];
    sched_o.out = strobe_q[9];
  end

  assign flags_o = '{
          skipped: skip_pending_q,
          resync: resync_now,
          bc0_error: bc0_error_pending_q || bc0_error
      };

  // Ring of scheduled slots
  time_t age[RingSize];

  always_comb begin
    for (int unsigned e = 0; e < RingSize; e++) begin
      age[e] = time_q - ring_stamp_q[e];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q <= '0;
      ring_valid_q <= '0;
      strobe_q <= '0;
    end else begin
      time_q <= time_q + 1'b1;
      for (int unsigned s = 0; s < NumStrobes; s++) begin
        strobe_q[s] <= '0;
        for (int unsigned e = 0; e < RingSize; e++) begin
          if (ring_valid_q[e] && age[e] == time_t'(StrobeOffset[s] - 1)) begin
            strobe_q[s].pulse <= 1'b1;
            strobe_q[s].tag   <= ring_tag_q[e];
          end
        end
      end
      for (int unsigned e = 0; e < RingSize; e++) begin
        if (ring_valid_q[e] && age[e] == time_t'(LastOffset - 1)) begin
          ring_valid_q[e] <= 1'b0;
        end
      end
      if (schedule) begin
        ring_valid_q[seq_q] <= 1'b1;
      end
    end
  end

  // Stamp and tag need no reset, ring_valid_q guards them
  always_ff @(posedge clk_i) begin
    if (schedule) begin
      ring_stamp_q[seq_q] <= time_q;
      ring_tag_q[seq_q]   <= slot_tag;
    end
  end

  // Pulses for the counters and the lanes
  assign running_o = running_q;
  assign resync_active_o = resync_active_q;
  assign orbit_start_o = orbit_start;
  assign requalify_o = new_phase;
  assign skip_pulse_o = skip;
  assign resync_pulse_o = new_phase;
  assign bc0_error_pulse_o = bc0_error;

  // Checks
  `BPF_ASSERT(CountInRange, count_q < OrbitCountWidth'(ORBIT_CLOCKS), clk_i, rst_ni)
  `BPF_ASSERT(SlotInRange, schedule |-> slot_index < 10'(SLOTS_PER_ORBIT), clk_i, rst_ni)
  `BPF_ASSERT(BxInRange, schedule |-> slot_bx < 12'(BX_PER_ORBIT), clk_i, rst_ni)
  `BPF_ASSERT(SlotsApart, schedule |-> gap_q >= GapWidth'(SLOT_CLOCKS), clk_i, rst_ni)
  `BPF_ASSERT(RingFree, schedule |-> !ring_valid_q[seq_q], clk_i, rst_ni)
  `BPF_ASSERT(NoErrorWhenStopped, !running_q |-> !bc0_error, clk_i, rst_ni)
  `BPF_ASSERT(StrobeFromLiveEntry,
              sched_o.deadline.pulse |-> ring_valid_q[sched_o.deadline.tag.seq], clk_i, rst_ni)
  `BPF_ASSERT(
      OneStrobeEntry,
      sched_o.deadline.pulse |-> !sched_o.slot_start.pulse || sched_o.slot_start.tag.seq != sched_o.deadline.tag.seq,
      clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(SlotStartKnown, sched_o.slot_start.pulse, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(StrobesKnown, strobe_q, clk_i, rst_ni)

endmodule
