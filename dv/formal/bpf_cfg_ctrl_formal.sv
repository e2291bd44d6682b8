// Configuration control with the APB side and its master reduced to a requester on the core clock

module bpf_cfg_ctrl_formal
  import bpf_pkg::*;
  import bpf_reg_pkg::*;
#(
    parameter int unsigned FLIP_GUARD = 640
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [31:0] stim_i,
    output logic [31:0] checks_o
);

  localparam int unsigned FlipGuard = FLIP_GUARD;
  localparam int unsigned GuardW = $clog2(FlipGuard + 1);

  typedef logic [1:0] tag_t;
  typedef logic [GuardW-1:0] guard_t;

  function automatic bpf_cfg_t with_tag(input tag_t tag);
    bpf_cfg_t cfg;
    cfg = CFG_RESET;
    cfg.qual_count = CFG_RESET.qual_count ^ 8'(tag);
    return cfg;
  endfunction

  // APB reset in the core domain. A reset of the harness asserts it too, because it resets the
  // requester, which stands for the APB side.
  logic apb_rst_n;

  assign apb_rst_n = rst_ni && !(stim_i[3] && stim_i[4] && stim_i[10] && stim_i[11] && stim_i[18]);

  // Unit outputs
  logic                commit_busy;
  logic                ack;
  logic                resync_ack;
  logic                clear_ack;
  bpf_ctrl_req_t       req_seen;
  bpf_ctrl_req_t       req_took;
  logic                notice;
  logic                apb_ready;
  logic                apb_open;
  logic                resync_pulse;
  logic                clear;
  bpf_cfg_t      [1:0] cfg;
  logic                epoch;
  logic                abort_apb;
  logic                orbit_start;
  logic                read_busy;

  assign orbit_start = stim_i[5];
  assign read_busy   = stim_i[16] && stim_i[17];

  // Master. It keeps one CTRL request write in its access phase until the write completes, also
  // through an APB reset. Writes that would end with PSLVERR are left out, because they never
  // reach the core.
  logic          write_q;
  bpf_ctrl_req_t bits_q;
  bpf_ctrl_req_t stim_bits;
  logic          write_start;

  // APB side. It sees the outputs of the unit without the synchronizers of the register block,
  // so it acts on them as early as it can.
  logic          ctrl_wait_q;
  bpf_ctrl_req_t raised_q;
  logic          setup_seen_q;
  logic          commit_req_q;
  logic          commit_pending_q;
  tag_t          shadow_tag_q;
  logic          notice_ack_q;
  bpf_ctrl_req_t req_done_q;
  bpf_ctrl_req_t skip;
  bpf_ctrl_req_t raise_bits;
  logic          free;
  logic          raise;
  logic          taken;
  logic          complete;
  logic          commit_raise;
  logic          commit_done;

  assign stim_bits = bpf_ctrl_req_t'(stim_i[21:19]);
  assign write_start = !write_q && stim_i[2] && stim_bits != '0 && !notice &&
      !(stim_bits.commit && commit_pending_q);

  // A held write is one whose setup phase came before the last APB reset
  assign skip = setup_seen_q ? '0 : bits_q & req_took;
  assign raise_bits = bits_q & ~skip;
  assign free = apb_open && !notice && ((req_seen ^ req_done_q) & bits_q) == '0 &&
      !(raise_bits.resync && resync_ack) && !(raise_bits.clear && clear_ack) &&
      !(raise_bits.commit && (commit_busy || ack));
  assign raise = write_q && !ctrl_wait_q && free && stim_i[12];
  assign taken = ctrl_wait_q && (!raised_q.resync || resync_ack) &&
      (!raised_q.clear || clear_ack) && (!raised_q.commit || commit_busy);
  assign complete = taken && stim_i[13];
  assign commit_raise = raise && raise_bits.commit;
  assign commit_done = commit_pending_q && ack;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      bits_q  <= '0;
    end else if (write_start) begin
      write_q <= 1'b1;
      bits_q  <= stim_bits;
    end else if (complete) begin
      write_q <= 1'b0;
      bits_q  <= '0;
    end
  end

  always_ff @(posedge clk_i or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      ctrl_wait_q      <= 1'b0;
      raised_q         <= '0;
      setup_seen_q     <= 1'b0;
      commit_req_q     <= 1'b0;
      commit_pending_q <= 1'b0;
      shadow_tag_q     <= '0;
      notice_ack_q     <= 1'b0;
    end else begin
      notice_ack_q <= notice && !commit_req_q && !raised_q.resync && !raised_q.clear;
      if (write_start) begin
        setup_seen_q <= 1'b1;
      end

      if (raise) begin
        ctrl_wait_q <= 1'b1;
        raised_q    <= raise_bits;
      end else if (complete) begin
        ctrl_wait_q <= 1'b0;
        raised_q    <= '0;
      end

      if (commit_raise) begin
        commit_req_q <= 1'b1;
        shadow_tag_q <= stim_i[7:6];
      end else begin
        if (complete && raised_q.commit) begin
          commit_pending_q <= 1'b1;
        end else if (commit_done) begin
          commit_pending_q <= 1'b0;
          commit_req_q     <= 1'b0;
        end
        if (!commit_req_q) begin
          shadow_tag_q <= stim_i[9:8];
        end
      end
    end
  end

  // Completions toggle on the core reset alone, so an APB reset keeps them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_done_q <= '0;
    end else if (complete) begin
      req_done_q <= req_done_q ^ bits_q;
    end
  end

  bpf_cfg_ctrl #(
      .FLIP_GUARD(FLIP_GUARD)
  ) u_ctrl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .apb_rst_ni   (apb_rst_n),
      .commit_req_i (commit_req_q),
      .commit_busy_o(commit_busy),
      .commit_ack_o (ack),
      .shadow_i     (with_tag(shadow_tag_q)),
      .resync_req_i (raised_q.resync),
      .resync_ack_o (resync_ack),
      .clear_req_i  (raised_q.clear),
      .clear_ack_o  (clear_ack),
      .req_done_i   (req_done_q),
      .req_seen_o   (req_seen),
      .req_took_o   (req_took),
      .notice_o     (notice),
      .notice_ack_i (notice_ack_q),
      .read_busy_i  (read_busy),
      .apb_ready_o  (apb_ready),
      .apb_open_o   (apb_open),
      .resync_req_o (resync_pulse),
      .clear_o      (clear),
      .orbit_start_i(orbit_start),
      .cfg_o        (cfg),
      .epoch_o      (epoch),
      .abort_apb_o  (abort_apb)
  );

  // RESYNC and CLEAR as bits 0 and 1
  logic [1:0] flag_req;
  logic [1:0] flag_raise;
  logic [1:0] flag_ack;
  logic [1:0] flag_pulse;

  assign flag_req   = {raised_q.clear, raised_q.resync};
  assign flag_raise = raise ? {raise_bits.clear, raise_bits.resync} : 2'b00;
  assign flag_ack   = {clear_ack, resync_ack};
  assign flag_pulse = {clear, resync_pulse};

  // Copy states by their encoding in the unit, COPY_IDLE to COPY_ACK as 0 to 3
  logic copy_idle;
  logic copy_busy;
  logic copy_wait;
  logic staged;
  logic copy_done;

  assign copy_idle = u_ctrl.state_q == 2'd0;
  assign copy_busy = u_ctrl.state_q == 2'd1 || u_ctrl.state_q == 2'd2;
  assign copy_wait = u_ctrl.state_q == 2'd2;
  assign staged    = u_ctrl.state_q[1];
  assign copy_done = u_ctrl.state_q == 2'd3;

  // Requests the core takes, COMMIT as the start of a copy
  bpf_ctrl_req_t take;

  assign take = '{clear: clear, resync: resync_pulse, commit: u_ctrl.start};

  // Bank writes of the current commit, flips, the clocks between them and copies held by the
  // guard. These and the records below survive an APB reset.
  tag_t           tag_q;
  logic     [1:0] writes_q;
  logic           ack_q;
  logic           epoch_q;
  logic           pending_q;
  guard_t         since_flip_q;
  bpf_cfg_t [1:0] cfg_q;
  logic           past_valid_q;
  logic           held_q;
  logic           guard_open_q;
  logic           early_write_q;
  logic           flip;

  assign flip = epoch != u_ctrl.epoch_q;

  // Request inputs of the last three clocks, COMMIT, RESYNC and CLEAR as bits 0 to 2. The core
  // samples the inputs through two-flop synchronizers, so on each clock it acts on stage 1.
  logic [2:0][2:0] line_q;
  logic [2:0] seen;

  assign seen = line_q[1];

  // Completions of the last three clocks, seen by the core the same way
  bpf_ctrl_req_t [2:0] done_line_q;
  bpf_ctrl_req_t in_flight;
  logic completion_seen;

  assign in_flight = req_done_q ^ req_seen;
  assign completion_seen = done_line_q[1] != done_line_q[2];

  // RESYNC and CLEAR requests raised and not yet taken
  logic [1:0] owed_q;
  logic [1:0] flag_ack_q;

  // Requests taken in the write in progress, those raised in it, and whether an APB reset has
  // cut it
  bpf_ctrl_req_t took_q;
  bpf_ctrl_req_t write_raised_q;
  logic write_cut_q;

  // APB side open on the last clock, and a last clock on which the core could have opened it
  logic apb_open_q;
  logic drained;
  logic drained_q;

  assign drained = apb_rst_n && !commit_busy && !ack && flag_ack == '0 && !read_busy &&
      seen == '0 && !completion_seen;

  // A commit that an APB reset withdrew before its bank write, and the clocks since, up to 3
  logic       commit_cut;
  logic       cut_q;
  logic [1:0] cut_age_q;

  assign commit_cut = !apb_rst_n && line_q[0][0] && writes_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q          <= '0;
      writes_q       <= '0;
      ack_q          <= 1'b0;
      epoch_q        <= 1'b0;
      pending_q      <= 1'b0;
      since_flip_q   <= guard_t'(FlipGuard);
      cfg_q          <= {CFG_RESET, CFG_RESET};
      past_valid_q   <= 1'b0;
      held_q         <= 1'b0;
      guard_open_q   <= 1'b1;
      early_write_q  <= 1'b0;
      line_q         <= '0;
      done_line_q    <= '0;
      owed_q         <= '0;
      flag_ack_q     <= '0;
      took_q         <= '0;
      write_raised_q <= '0;
      write_cut_q    <= 1'b0;
      apb_open_q     <= 1'b0;
      drained_q      <= 1'b0;
      cut_q          <= 1'b0;
      cut_age_q      <= '0;
    end else begin
      past_valid_q <= 1'b1;
      ack_q        <= ack;
      epoch_q      <= u_ctrl.epoch_q;
      cfg_q        <= cfg;
      if (commit_raise) begin
        tag_q    <= stim_i[7:6];
        writes_q <= '0;
      end else if (u_ctrl.write && writes_q != '1) begin
        writes_q <= writes_q + 1'b1;
      end
      if (u_ctrl.write) begin
        pending_q <= 1'b1;
      end else if (orbit_start && pending_q) begin
        pending_q <= 1'b0;
      end
      if (orbit_start && pending_q) begin
        since_flip_q <= guard_t'(1);
      end else if (since_flip_q != guard_t'(FlipGuard)) begin
        since_flip_q <= since_flip_q + 1'b1;
      end

      guard_open_q <= since_flip_q == guard_t'(FlipGuard);
      if (u_ctrl.write || copy_idle) begin
        held_q <= 1'b0;
      end else if (copy_wait && !u_ctrl.guard_ok) begin
        held_q <= 1'b1;
      end
      if (u_ctrl.write && held_q && !guard_open_q) begin
        early_write_q <= 1'b1;
      end else if (flip) begin
        early_write_q <= 1'b0;
      end

      line_q      <= {line_q[1], line_q[0], {flag_req, commit_req_q}};
      done_line_q <= {done_line_q[1], done_line_q[0], req_done_q};
      owed_q      <= flag_raise | (owed_q & ~flag_pulse);
      flag_ack_q  <= flag_ack;
      apb_open_q  <= apb_open;
      drained_q   <= drained;

      if (complete) begin
        took_q         <= '0;
        write_raised_q <= '0;
        write_cut_q    <= 1'b0;
      end else begin
        took_q <= took_q | take;
        if (raise) begin
          write_raised_q <= write_raised_q | raise_bits;
        end
        if (!apb_rst_n && write_q) begin
          write_cut_q <= 1'b1;
        end
      end

      if (commit_raise) begin
        cut_q <= 1'b0;
      end else if (commit_cut) begin
        cut_q <= 1'b1;
      end
      if (commit_cut) begin
        cut_age_q <= 2'd1;
      end else if (cut_q && cut_age_q != 2'd3) begin
        cut_age_q <= cut_age_q + 1'b1;
      end
    end
  end

  logic ack_rise;
  logic [1:0] flag_ack_rise;
  logic active_kept;
  logic written_bank_ok;
  logic held_raise;
  logic copy_settled;
  logic raised_taken;

  assign ack_rise = ack && !ack_q;
  assign flag_ack_rise = flag_ack & ~flag_ack_q;
  assign active_kept = cfg[u_ctrl.epoch_q] == cfg_q[u_ctrl.epoch_q] || !past_valid_q;
  assign written_bank_ok = cfg[!u_ctrl.epoch_q] == with_tag(tag_q);
  assign held_raise = raise && !setup_seen_q;
  // In a write that has raised its bits, those left out and those acknowledged have been taken
  assign raised_taken = (bits_q & ~raised_q & ~took_q) == '0 &&
      (!raised_q.resync || !resync_ack || took_q.resync) &&
      (!raised_q.clear || !clear_ack || took_q.clear) &&
      (!raised_q.commit || !commit_busy || took_q.commit);
  // Exactly one of a bank write and ABORT_APB, for a copy that has ended
  assign copy_settled = copy_idle && ((writes_q == 2'd1) != abort_apb);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_o <= '0;
    end else if (ack_rise || flag_ack_rise != '0 || complete) begin
      checks_o <= checks_o + 1'b1;
    end
  end

  logic unused;
  assign unused = ^{apb_ready, stim_i[1:0], stim_i[15:14], stim_i[31:22]};

`ifdef FORMAL
  logic started = 1'b0;

  always @(posedge clk_i) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_ni);
  end

  // Commit copy
  OneWritePerCommit :
  assert property (@(posedge clk_i) !rst_ni || writes_q <= 2'd1);
  AckAfterWrite :
  assert property (@(posedge clk_i) !rst_ni || !ack_rise || (writes_q == 2'd1 && written_bank_ok));
  ActiveBankKept :
  assert property (@(posedge clk_i) !rst_ni || u_ctrl.epoch_q != epoch_q || active_kept);
  WriteAfterGuard :
  assert property (@(posedge clk_i) !rst_ni || !u_ctrl.write || since_flip_q == guard_t'(FlipGuard));
  FlipOnlyPending :
  assert property (@(posedge clk_i) !rst_ni || epoch == u_ctrl.epoch_q || pending_q);
  NoWriteDuringNotice :
  assert property (@(posedge clk_i) !rst_ni || !u_ctrl.write || !notice);
  WriteOnlyRequested :
  assert property (@(posedge clk_i) !rst_ni || !u_ctrl.write || u_ctrl.stage_q == with_tag(tag_q));

  // Commit withdrawn by an APB reset before its bank write, as the core sees it two clocks later
  NoWriteAfterCutSeen :
  assert property (@(posedge clk_i) !rst_ni || !cut_q || cut_age_q < 2'd2 || !u_ctrl.write);
  CutAbortsUnwritten :
  assert property (@(posedge clk_i)
      !rst_ni || !cut_q || cut_age_q != 2'd3 || writes_q != '0 || abort_apb);
  CutEndsCopy :
  assert property (@(posedge clk_i) !rst_ni || !cut_q || cut_age_q != 2'd3 || !commit_busy);
`ifdef CUT_AT_APB_RESET
  // The same commit as seen by the specification, which aborts every copy not yet written when
  // the APB reset asserts. The core still writes one in the two clocks its synchronizer takes.
  CutAbortsAtApbReset :
  assert property (@(posedge clk_i)
      !rst_ni || !cut_q || cut_age_q != 2'd3 || (writes_q == '0 && abort_apb));
`endif

  // RESYNC and CLEAR
  ResyncPulseTaken :
  assert property (@(posedge clk_i) !rst_ni || !resync_pulse || owed_q[0]);
  ClearPulseTaken :
  assert property (@(posedge clk_i) !rst_ni || !clear || owed_q[1]);
  ResyncPulseBeforeAck :
  assert property (@(posedge clk_i)
      !rst_ni || !flag_req[0] || !resync_ack || !owed_q[0] || resync_pulse);
  ClearPulseBeforeAck :
  assert property (@(posedge clk_i) !rst_ni || !flag_req[1] || !clear_ack || !owed_q[1] || clear);
  NoPulseDuringNotice :
  assert property (@(posedge clk_i) !rst_ni || !notice || flag_pulse == '0);
  ResyncAckWhileRequested :
  assert property (@(posedge clk_i) !rst_ni || !resync_ack || line_q[2][1]);
  ClearAckWhileRequested :
  assert property (@(posedge clk_i) !rst_ni || !clear_ack || line_q[2][2]);

  // Each request of a CTRL write acts exactly once, across APB resets
  ResyncTakenOnce :
  assert property (@(posedge clk_i)
      !rst_ni || !resync_pulse || (write_q && bits_q.resync && !took_q.resync));
  ClearTakenOnce :
  assert property (@(posedge clk_i)
      !rst_ni || !clear || (write_q && bits_q.clear && !took_q.clear));
  CommitStartedOnce :
  assert property (@(posedge clk_i)
      !rst_ni || !u_ctrl.start || (write_q && bits_q.commit && !took_q.commit));
  TakenByCompletion :
  assert property (@(posedge clk_i) !rst_ni || !complete || (bits_q & ~took_q) == '0);
  HeldWriteSkipsTaken :
  assert property (@(posedge clk_i) !rst_ni || !held_raise || skip == (bits_q & took_q));
  HeldCommitSettled :
  assert property (@(posedge clk_i) !rst_ni || !held_raise || !skip.commit || copy_settled);
  TakeNotOnCompletion :
  assert property (@(posedge clk_i) !rst_ni || (u_ctrl.take & u_ctrl.completed) == '0);

  // APB side open
  ClosedInApbReset :
  assert property (@(posedge clk_i) !rst_ni || apb_rst_n || !apb_open);
  OpenOnlyWhenDrained :
  assert property (@(posedge clk_i) !rst_ni || !apb_open || apb_open_q || drained_q);
  OpenWhenDrained :
  assert property (@(posedge clk_i) !rst_ni || !drained_q || !apb_rst_n || apb_open);
  ClosedOnlyByApbReset :
  assert property (@(posedge clk_i) !rst_ni || !apb_open_q || apb_open || !apb_rst_n);

  // Invariants that close the induction
  GuardCounted :
  assert property (@(posedge clk_i) !rst_ni || u_ctrl.guard_q == since_flip_q);
  PendingCounted :
  assert property (@(posedge clk_i) !rst_ni || u_ctrl.flip_pending_q == pending_q);
  StagedRequested :
  assert property (@(posedge clk_i) !rst_ni || !staged || u_ctrl.stage_q == with_tag(tag_q));
  GuardInRange :
  assert property (@(posedge clk_i)
      !rst_ni || (since_flip_q != '0 && since_flip_q <= guard_t'(FlipGuard)));
  RequestWhileWaiting :
  assert property (@(posedge clk_i)
      !rst_ni || commit_req_q == (commit_pending_q || (ctrl_wait_q && raised_q.commit)));
  ShadowHeld :
  assert property (@(posedge clk_i) !rst_ni || !commit_req_q || shadow_tag_q == tag_q);
  AckWhenDone :
  assert property (@(posedge clk_i) !rst_ni || ack == copy_done);
  IdleDuringNotice :
  assert property (@(posedge clk_i)
      !rst_ni || !notice || (copy_idle && !commit_req_q && !write_q && writes_q == '0 &&
      flag_req == '0 && line_q == '0 && req_done_q == '0 && u_ctrl.req_took_q == '0));
  ResyncAckHeld :
  assert property (@(posedge clk_i)
      !rst_ni || !flag_req[0] || !resync_ack || (line_q[0][1] && line_q[1][1] && line_q[2][1]));
  ClearAckHeld :
  assert property (@(posedge clk_i)
      !rst_ni || !flag_req[1] || !clear_ack || (line_q[0][2] && line_q[1][2] && line_q[2][2]));
  BusyBeforeWrite :
  assert property (@(posedge clk_i) !rst_ni || !copy_busy || writes_q == '0);
  DoneAfterWrite :
  assert property (@(posedge clk_i) !rst_ni || !copy_done || writes_q == 2'd1);
  WriteHeld :
  assert property (@(posedge clk_i)
      !rst_ni || (write_q == (bits_q != '0) && (raised_q & ~bits_q) == '0 &&
      (!ctrl_wait_q || write_q) && (ctrl_wait_q || raised_q == '0)));
  CommitPendingAlone :
  assert property (@(posedge clk_i) !rst_ni || !commit_pending_q || !bits_q.commit);
  TookInWrite :
  assert property (@(posedge clk_i) !rst_ni || (took_q & ~bits_q) == '0);
  TookRecorded :
  assert property (@(posedge clk_i)
      !rst_ni || (((u_ctrl.req_took_q ^ took_q) & ~in_flight) == '0 && (took_q & in_flight) == '0));
  RaisedAfterSeen :
  assert property (@(posedge clk_i) !rst_ni || !ctrl_wait_q || (in_flight & bits_q) == '0);
  RaisedTaken :
  assert property (@(posedge clk_i) !rst_ni || !ctrl_wait_q || raised_taken);
  NothingTakenBeforeRaise :
  assert property (@(posedge clk_i)
      !rst_ni || !write_q || ctrl_wait_q || !setup_seen_q || took_q == '0);
  CommitTakenSettles :
  assert property (@(posedge clk_i) !rst_ni || !took_q.commit || !copy_idle || copy_settled);
  WrittenNotAborted :
  assert property (@(posedge clk_i) !rst_ni || writes_q != 2'd1 || !abort_apb);

  // Events that the proof relies on being reachable
  AckSeen :
  cover property (@(posedge clk_i) rst_ni && ack_rise);
  FlipSeen :
  cover property (@(posedge clk_i) rst_ni && flip && writes_q == 2'd1);
  // A flip of a copy that the guard held back and that was written on the first clock allowed
  GuardedFlipSeen :
  cover property (@(posedge clk_i) rst_ni && flip && early_write_q);
  ResyncSeen :
  cover property (@(posedge clk_i) rst_ni && flag_req[0] && flag_ack_rise[0]);
  ClearSeen :
  cover property (@(posedge clk_i) rst_ni && flag_req[1] && flag_ack_rise[1]);
  // A pulse of a request that an APB reset withdrew after the core had sampled it
  CutPulseSeen :
  cover property (@(posedge clk_i) rst_ni && flag_pulse != '0 && !apb_open);
  CutAbortSeen :
  cover property (@(posedge clk_i) rst_ni && cut_q && cut_age_q == 2'd3 && abort_apb);
  ReopenSeen :
  cover property (@(posedge clk_i) rst_ni && cut_q && apb_open && !apb_open_q);

  // Writes held over an APB reset
  HeldSkipSeen :
  cover property (@(posedge clk_i) rst_ni && held_raise && write_cut_q && skip != '0);
  HeldRaiseSeen :
  cover property (@(posedge clk_i)
      rst_ni && held_raise && write_cut_q && (raise_bits & write_raised_q) != '0);
  HeldFlagSkipSeen :
  cover property (@(posedge clk_i)
      rst_ni && held_raise && write_cut_q && (skip.resync || skip.clear));
  HeldCommitWrittenSeen :
  cover property (@(posedge clk_i) rst_ni && held_raise && skip.commit && writes_q == 2'd1);
  HeldCommitAbortedSeen :
  cover property (@(posedge clk_i) rst_ni && held_raise && skip.commit && abort_apb);
  HeldCompleteSeen :
  cover property (@(posedge clk_i) rst_ni && complete && write_cut_q && write_raised_q != '0);
`else
  // Commit copy
  OneWritePerCommit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_ctrl.write |-> writes_q == '0);
  AckAfterWrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ack_rise |-> writes_q == 2'd1 && written_bank_ok);
  ActiveBankKept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_ctrl.epoch_q == epoch_q |-> active_kept);
  WriteAfterGuard :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_ctrl.write |-> since_flip_q == guard_t'(FlipGuard));
  FlipOnlyPending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) epoch != u_ctrl.epoch_q |-> pending_q);
  NoWriteDuringNotice :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_ctrl.write |-> !notice);
  WriteOnlyRequested :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_ctrl.write |-> u_ctrl.stage_q == with_tag(
      tag_q
  ));

  // Commit withdrawn by an APB reset before its bank write, as the core sees it two clocks later
  NoWriteAfterCutSeen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cut_q && cut_age_q >= 2'd2 |-> !u_ctrl.write);
  CutAbortsUnwritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cut_q && cut_age_q == 2'd3 && writes_q == '0 |-> abort_apb);
  CutEndsCopy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cut_q && cut_age_q == 2'd3 |-> !commit_busy);

  // RESYNC and CLEAR
  ResyncPulseTaken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resync_pulse |-> owed_q[0]);
  ClearPulseTaken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear |-> owed_q[1]);
  ResyncPulseBeforeAck :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flag_req[0] && resync_ack && owed_q[0] |-> resync_pulse);
  ClearPulseBeforeAck :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flag_req[1] && clear_ack && owed_q[1] |-> clear);
  NoPulseDuringNotice :
  assert property (@(posedge clk_i) disable iff (!rst_ni) notice |-> flag_pulse == '0);
  ResyncAckWhileRequested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resync_ack |-> line_q[2][1]);
  ClearAckWhileRequested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_ack |-> line_q[2][2]);

  // Each request of a CTRL write acts exactly once, across APB resets
  ResyncTakenOnce :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resync_pulse |-> write_q && bits_q.resync && !took_q.resync);
  ClearTakenOnce :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear |-> write_q && bits_q.clear && !took_q.clear);
  CommitStartedOnce :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_ctrl.start |-> write_q && bits_q.commit && !took_q.commit);
  TakenByCompletion :
  assert property (@(posedge clk_i) disable iff (!rst_ni) complete |-> (bits_q & ~took_q) == '0);
  HeldWriteSkipsTaken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_raise |-> skip == (bits_q & took_q));
  HeldCommitSettled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_raise && skip.commit |-> copy_settled);
  TakeNotOnCompletion :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (u_ctrl.take & u_ctrl.completed) == '0);

  // APB side open
  ClosedInApbReset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !apb_rst_n |-> !apb_open);
  OpenOnlyWhenDrained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_open && !apb_open_q |-> drained_q);
  OpenWhenDrained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drained_q && apb_rst_n |-> apb_open);
  ClosedOnlyByApbReset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_open_q && !apb_open |-> !apb_rst_n);

  // Invariants that close the induction
  GuardCounted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_ctrl.guard_q == since_flip_q);
  PendingCounted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_ctrl.flip_pending_q == pending_q);
  StagedRequested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) staged |-> u_ctrl.stage_q == with_tag(
      tag_q
  ));
  GuardInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      since_flip_q != '0 && since_flip_q <= guard_t'(FlipGuard));
  RequestWhileWaiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_req_q == (commit_pending_q || (ctrl_wait_q && raised_q.commit)));
  ShadowHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_req_q |-> shadow_tag_q == tag_q);
  AckWhenDone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack == copy_done);
  IdleDuringNotice :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      notice |-> copy_idle && !commit_req_q && !write_q && writes_q == '0 && flag_req == '0 &&
      line_q == '0 && req_done_q == '0 && u_ctrl.req_took_q == '0);
  ResyncAckHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flag_req[0] && resync_ack |-> line_q[0][1] && line_q[1][1] && line_q[2][1]);
  ClearAckHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flag_req[1] && clear_ack |-> line_q[0][2] && line_q[1][2] && line_q[2][2]);
  BusyBeforeWrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_busy |-> writes_q == '0);
  DoneAfterWrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_done |-> writes_q == 2'd1);
  WriteHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_q == (bits_q != '0) && (raised_q & ~bits_q) == '0 && (!ctrl_wait_q || write_q) &&
      (ctrl_wait_q || raised_q == '0));
  CommitPendingAlone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_pending_q |-> !bits_q.commit);
  TookInWrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (took_q & ~bits_q) == '0);
  TookRecorded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((u_ctrl.req_took_q ^ took_q) & ~in_flight) == '0 && (took_q & in_flight) == '0);
  RaisedAfterSeen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_wait_q |-> (in_flight & bits_q) == '0);
  RaisedTaken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_wait_q |-> raised_taken);
  NothingTakenBeforeRaise :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_q && !ctrl_wait_q && setup_seen_q |-> took_q == '0);
  CommitTakenSettles :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      took_q.commit && copy_idle |-> copy_settled);
  WrittenNotAborted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) writes_q == 2'd1 |-> !abort_apb);

`endif

endmodule
