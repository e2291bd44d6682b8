// Commit copy of the configuration control, with the APB side reduced to a requester on the
// core clock that holds its shadow set while it requests. A withdrawn request stands for an APB
// reset, which also returns the shadow set to its reset values.

module bpf_cfg_ctrl_formal
  import bpf_pkg::*;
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
  localparam int unsigned Settle = 8;

  typedef logic [1:0] tag_t;
  typedef logic [GuardW-1:0] guard_t;

  function automatic bpf_cfg_t with_tag(input tag_t tag);
    bpf_cfg_t cfg;
    cfg = CFG_RESET;
    cfg.qual_count = CFG_RESET.qual_count ^ 8'(tag);
    return cfg;
  endfunction

  // Requester
  typedef enum logic [1:0] {
    COMMIT_IDLE,
    COMMIT_WAIT,
    COMMIT_RELEASE
  } commit_state_e;

  commit_state_e       commit_q;
  logic                req_q;
  tag_t                tag_q;
  tag_t                shadow_tag_q;
  logic          [3:0] quiet_q;
  logic                withdraw;
  logic                notice_ack_q;

  logic                ack;
  logic                notice;
  logic                apb_ready;
  logic                resync_req;
  logic                clear;
  bpf_cfg_t      [1:0] cfg;
  logic                epoch;
  logic                abort_apb;
  logic                orbit_start;

  assign withdraw = commit_q == COMMIT_WAIT && stim_i[3] && stim_i[4];
  assign orbit_start = stim_i[5];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q     <= COMMIT_IDLE;
      req_q        <= 1'b0;
      tag_q        <= '0;
      shadow_tag_q <= '0;
      quiet_q      <= 4'(Settle);
      notice_ack_q <= 1'b0;
    end else begin
      notice_ack_q <= notice && !req_q;
      if (quiet_q != '0) begin
        quiet_q <= quiet_q - 1'b1;
      end
      case (commit_q)
        COMMIT_IDLE: begin
          if (stim_i[2] && !ack && !notice && quiet_q == '0) begin
            commit_q     <= COMMIT_WAIT;
            req_q        <= 1'b1;
            tag_q        <= stim_i[7:6];
            shadow_tag_q <= stim_i[7:6];
          end else if (!req_q) begin
            shadow_tag_q <= stim_i[9:8];
          end
        end
        COMMIT_WAIT: begin
          if (withdraw) begin
            commit_q     <= COMMIT_IDLE;
            req_q        <= 1'b0;
            shadow_tag_q <= '0;
            quiet_q      <= 4'(Settle);
          end else if (ack) begin
            commit_q <= COMMIT_RELEASE;
            req_q    <= 1'b0;
          end
        end
        default: begin
          if (!ack) begin
            commit_q <= COMMIT_IDLE;
          end
        end
      endcase
    end
  end

  bpf_cfg_ctrl #(
      .FLIP_GUARD(FLIP_GUARD)
  ) u_ctrl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .apb_rst_ni    (1'b1),
      .commit_req_i  (req_q),
      .commit_ack_o  (ack),
      .shadow_i      (with_tag(shadow_tag_q)),
      .notice_o      (notice),
      .notice_ack_i  (notice_ack_q),
      .read_busy_i   (1'b0),
      .apb_ready_o   (apb_ready),
      .resync_pulse_i(1'b0),
      .clear_pulse_i (1'b0),
      .resync_req_o  (resync_req),
      .clear_o       (clear),
      .orbit_start_i (orbit_start),
      .cfg_o         (cfg),
      .epoch_o       (epoch),
      .abort_apb_o   (abort_apb)
  );

  // Copy states by their encoding in the unit, COPY_IDLE to COPY_ACK as 0 to 3
  logic copy_idle;
  logic copy_busy;
  logic copy_wait;
  logic staged;
  logic copy_done;

  assign copy_idle = u_ctrl.state_q == 2'd0;
  assign copy_busy = u_ctrl.state_q == 2'd1 || u_ctrl.state_q == 2'd2;
  assign copy_wait = u_ctrl.state_q == 2'd2;
  assign staged = u_ctrl.state_q[1];
  assign copy_done = u_ctrl.state_q == 2'd3;

  // Bank writes of the current request, flips, the clocks between them and copies held by the guard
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_q      <= '0;
      ack_q         <= 1'b0;
      epoch_q       <= 1'b0;
      pending_q     <= 1'b0;
      since_flip_q  <= guard_t'(FlipGuard);
      cfg_q         <= {CFG_RESET, CFG_RESET};
      past_valid_q  <= 1'b0;
      held_q        <= 1'b0;
      guard_open_q  <= 1'b1;
      early_write_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
      ack_q        <= ack;
      epoch_q      <= u_ctrl.epoch_q;
      cfg_q        <= cfg;
      if (commit_q == COMMIT_IDLE && stim_i[2] && !ack && !notice && quiet_q == '0) begin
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
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_o <= '0;
    end else if (ack && !ack_q) begin
      checks_o <= checks_o + 1'b1;
    end
  end

  logic unused;
  assign unused = ^{apb_ready, resync_req, clear, abort_apb};

  logic ack_rise;
  logic active_kept;
  logic written_bank_ok;

  assign ack_rise = ack && !ack_q;
  assign active_kept = cfg[u_ctrl.epoch_q] == cfg_q[u_ctrl.epoch_q] || !past_valid_q;
  assign written_bank_ok = cfg[!u_ctrl.epoch_q] == with_tag(tag_q);

`ifdef FORMAL
  logic started = 1'b0;

  always @(posedge clk_i) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_ni);
  end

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
      !rst_ni || (commit_q <= COMMIT_RELEASE && req_q == (commit_q == COMMIT_WAIT)));
  ShadowHeld :
  assert property (@(posedge clk_i) !rst_ni || commit_q != COMMIT_WAIT || shadow_tag_q == tag_q);
  AckWhenDone :
  assert property (@(posedge clk_i) !rst_ni || ack == copy_done);
  IdleDuringNotice :
  assert property (@(posedge clk_i)
      !rst_ni || !notice || (copy_idle && commit_q == COMMIT_IDLE && writes_q == '0));
  BusyBeforeWrite :
  assert property (@(posedge clk_i) !rst_ni || !copy_busy || writes_q == '0);
  DoneAfterWrite :
  assert property (@(posedge clk_i) !rst_ni || !copy_done || writes_q == 2'd1);
  QuietBounded :
  assert property (@(posedge clk_i) !rst_ni || quiet_q <= 4'(Settle));

  // Commits and flips that the proof relies on being reachable
  AckSeen :
  cover property (@(posedge clk_i) rst_ni && ack_rise);
  FlipSeen :
  cover property (@(posedge clk_i) rst_ni && flip && writes_q == 2'd1);
  // A flip of a copy that the guard held back and that was written on the first clock allowed
  GuardedFlipSeen :
  cover property (@(posedge clk_i) rst_ni && flip && early_write_q);
`else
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_ctrl.write |-> u_ctrl.stage_q == with_tag(
      tag_q
  ));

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
      commit_q <= COMMIT_RELEASE && req_q == (commit_q == COMMIT_WAIT));
  ShadowHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_q == COMMIT_WAIT |-> shadow_tag_q == tag_q);
  AckWhenDone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack == copy_done);
  IdleDuringNotice :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      notice |-> copy_idle && commit_q == COMMIT_IDLE && writes_q == '0);
  BusyBeforeWrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_busy |-> writes_q == '0);
  DoneAfterWrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_done |-> writes_q == 2'd1);
  QuietBounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiet_q <= 4'(Settle));

`endif

endmodule
