// Core side of the register block: the two configuration banks, the epoch, the commit copy and
// the core halves of the request handshakes. On a commit request we sample the locked shadow set
// into a staging register and watch the request for a few more clocks, because an APB reset
// withdraws it and resets the shadow set at the same time. Only then, and no earlier than 640
// clocks after the last flip, is the staging register written into the inactive bank in one
// clock, and the epoch flips at the next orbit start. RESYNC and CLEAR arrive as request levels,
// each taken once and acknowledged until the APB side drops it. We also keep a record of the
// requests taken in a CTRL write that has not completed yet, so that a write held over an APB
// reset leaves them out when it continues. The APB side clears the record of a bit by toggling
// it in req_done_i when a write completes.
//
// After an APB reset the APB side waits for apb_open_o before it starts a handshake. The flag is
// cleared by the APB reset itself, through its own synchronizer, and set again only once every
// request that the reset cut has drained, so a cut request can never answer a new one.

`include "bpf_assert.svh"

module bpf_cfg_ctrl
  import bpf_pkg::*;
  import bpf_reg_pkg::*;
#(
    // Shortened only by the formal cover run, which could not reach a flip after 640 clocks
    parameter int unsigned FLIP_GUARD = 640
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                apb_rst_ni,
    input  logic                commit_req_i,
    output logic                commit_busy_o,
    output logic                commit_ack_o,
    input  bpf_cfg_t            shadow_i,
    input  logic                resync_req_i,
    output logic                resync_ack_o,
    input  logic                clear_req_i,
    output logic                clear_ack_o,
    input  bpf_ctrl_req_t       req_done_i,
    output bpf_ctrl_req_t       req_seen_o,
    output bpf_ctrl_req_t       req_took_o,
    output logic                notice_o,
    input  logic                notice_ack_i,
    input  logic                read_busy_i,
    output logic                apb_ready_o,
    output logic                apb_open_o,
    output logic                resync_req_o,
    output logic                clear_o,
    input  logic                orbit_start_i,
    output bpf_cfg_t      [1:0] cfg_o,
    output logic                epoch_o,
    output logic                abort_apb_o
);

  localparam int unsigned FlipGuard = FLIP_GUARD;
  localparam int unsigned GuardW = $clog2(FlipGuard + 1);
  localparam int unsigned CheckClocks = 4;

  typedef enum logic [1:0] {
    COPY_IDLE,
    COPY_CHECK,
    COPY_WAIT,
    COPY_ACK
  } copy_state_e;

  // Crossings from the APB domain
  logic commit_req;
  logic resync_req;
  logic clear_req;
  logic notice_ack;

  bpf_ctrl_req_t req_done;

  bpf_sync_2ff #(
      .WIDTH(4 + $bits(bpf_ctrl_req_t)),
      .RESET_VALUE('0)
  ) u_control_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({commit_req_i, resync_req_i, clear_req_i, notice_ack_i, req_done_i}),
      .q_o   ({commit_req, resync_req, clear_req, notice_ack, req_done})
  );

  // Reset notice
  logic notice_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      notice_q <= 1'b1;
    end else if (notice_ack && !commit_req && !resync_req && !clear_req && !read_busy_i) begin
      notice_q <= 1'b0;
    end
  end

  assign notice_o = notice_q;
  assign apb_ready_o = !notice_q;

  // RESYNC and CLEAR requests, refused while the APB side has not seen a core reset. The take
  // leaves unregistered, so the timebase and the error controller act on the same edge that
  // raises the acknowledge. Registered, it would act one clock later, and at a fast pclk_i the
  // write could complete before that.
  logic resync_take;
  logic clear_take;
  logic resync_ack_q;
  logic clear_ack_q;

  assign resync_take = resync_req && !resync_ack_q && !notice_q;
  assign clear_take  = clear_req && !clear_ack_q && !notice_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resync_ack_q <= 1'b0;
      clear_ack_q  <= 1'b0;
    end else begin
      resync_ack_q <= resync_req && (resync_ack_q || resync_take);
      clear_ack_q  <= clear_req && (clear_ack_q || clear_take);
    end
  end

  assign resync_ack_o = resync_ack_q;
  assign clear_ack_o  = clear_ack_q;
  assign resync_req_o = resync_take;
  assign clear_o      = clear_take;

  // Epoch and flip guard
  logic epoch_q;
  logic flip_pending_q;
  logic [GuardW-1:0] guard_q;
  logic flip;
  logic guard_ok;

  assign flip = orbit_start_i && flip_pending_q;
  assign guard_ok = guard_q >= GuardW'(FlipGuard);

  // Copy
  copy_state_e state_q;
  logic [$clog2(CheckClocks)-1:0] check_q;
  logic ack_q;
  logic abort_apb_q;
  bpf_cfg_t stage_q;
  bpf_cfg_t [1:0] bank_q;
  logic start;
  logic withdrawn;
  logic write;

  assign start = state_q == COPY_IDLE && commit_req && !notice_q;
  assign withdrawn = (state_q == COPY_CHECK || state_q == COPY_WAIT) && !commit_req;
  assign write = state_q == COPY_WAIT && commit_req && guard_ok && !orbit_start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= COPY_IDLE;
      check_q <= '0;
      ack_q <= 1'b0;
      abort_apb_q <= 1'b0;
    end else begin
      if (withdrawn) begin
        state_q <= COPY_IDLE;
        abort_apb_q <= 1'b1;
      end else begin
        case (state_q)
          COPY_IDLE: begin
            if (start) begin
              state_q <= COPY_CHECK;
              check_q <= '0;
            end
          end
          COPY_CHECK: begin
            check_q <= check_q + 1'b1;
            if (check_q == $bits(check_q)'(CheckClocks - 1)) begin
              state_q <= COPY_WAIT;
            end
          end
          COPY_WAIT: begin
            if (write) begin
              state_q <= COPY_ACK;
              ack_q <= 1'b1;
              abort_apb_q <= 1'b0;
            end
          end
          default: begin
            if (!commit_req) begin
              state_q <= COPY_IDLE;
              ack_q   <= 1'b0;
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= CFG_RESET;
    end else if (start) begin
      stage_q <= shadow_i;
    end
  end

  assign commit_busy_o = state_q != COPY_IDLE;
  assign commit_ack_o  = ack_q;
  assign abort_apb_o   = abort_apb_q;

  // Requests taken in a write that has not completed
  bpf_ctrl_req_t req_seen_q;
  bpf_ctrl_req_t req_took_q;
  bpf_ctrl_req_t take;
  bpf_ctrl_req_t completed;

  assign take = '{clear: clear_take, resync: resync_take, commit: start};
  assign completed = req_done ^ req_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_seen_q <= '0;
      req_took_q <= '0;
    end else begin
      req_seen_q <= req_done;
      req_took_q <= (req_took_q & ~completed) | take;
    end
  end

  assign req_seen_o = req_seen_q;
  assign req_took_o = req_took_q;

  // Banks and epoch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= {CFG_RESET, CFG_RESET};
      epoch_q <= 1'b0;
      flip_pending_q <= 1'b0;
      guard_q <= GuardW'(FlipGuard);
    end else begin
      if (write) begin
        bank_q[!epoch_q] <= stage_q;
        flip_pending_q   <= 1'b1;
      end else if (flip) begin
        flip_pending_q <= 1'b0;
      end
      if (flip) begin
        epoch_q <= !epoch_q;
        guard_q <= GuardW'(1);
      end else if (!guard_ok) begin
        guard_q <= guard_q + 1'b1;
      end
    end
  end

  // Slots that start on the flip clock already belong to the new epoch
  assign epoch_o = epoch_q ^ flip;

  assign cfg_o   = bank_q;

  // APB side open. Only the APB reset clears it, and the core reset leaves it alone, because
  // that reset already empties every handshake on this side.
  logic crossing_idle;
  logic apb_open_q;

  assign crossing_idle = state_q == COPY_IDLE && !commit_req && !resync_req && !clear_req &&
      !resync_ack_q && !clear_ack_q && !read_busy_i && completed == '0;

  always_ff @(posedge clk_i or negedge apb_rst_ni) begin
    if (!apb_rst_ni) begin
      apb_open_q <= 1'b0;
    end else if (crossing_idle) begin
      apb_open_q <= 1'b1;
    end
  end

  assign apb_open_o = apb_open_q;

  // Assertions
  `BPF_ASSERT(WriteAfterGuard, write |-> guard_ok && !flip, clk_i, rst_ni)
  `BPF_ASSERT(BankWrittenOnlyByCopy, !$past(write) |-> $stable(bank_q), clk_i, rst_ni)
  `BPF_ASSERT(FlipOnlyWhenPending, epoch_q != $past(epoch_q) |-> $past(flip_pending_q), clk_i,
              rst_ni)
  `BPF_ASSERT(AckOnlyAfterCopy, ack_q |-> state_q == COPY_ACK, clk_i, rst_ni)
  `BPF_ASSERT(NoCopyDuringNotice, notice_q |-> state_q == COPY_IDLE, clk_i, rst_ni)
  `BPF_ASSERT(RequestAckOnlyWhileRequested, resync_ack_q |-> $past(resync_req), clk_i, rst_ni)
  `BPF_ASSERT(ClearAckOnlyWhileRequested, clear_ack_q |-> $past(clear_req), clk_i, rst_ni)
  `BPF_ASSERT(TakeNotOnCompletion, (take & completed) == '0, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(EpochKnown, epoch_o, clk_i, rst_ni)

endmodule
