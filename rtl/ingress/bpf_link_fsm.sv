// Link state machine, moved by the PHY lock, the slot verdicts and resynchronization.
// One counter serves both states that count: good frames while qualifying and consecutive bad
// verdicts while active. The targets are compared with >= so that a commit lowering them
// mid-count cannot strand a link. The lane runs one clock behind the pins, so we also keep the
// state at the start of the pins' clock in a register and take one step from it, which gives the
// timebase the state on the pins' clock without two steps in series.

`include "bpf_assert.svh"

module bpf_link_fsm
  import bpf_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       link_up_i,
    input  logic                       requalify_i,
    input  logic                       verdict_valid_i,
    input  logic                       verdict_good_i,
    input  logic            [7:0]      qual_count_i,
    input  logic            [7:0]      err_limit_i,
    input  logic                       link_up_ahead_i,
    input  logic                       requalify_ahead_i,
    input  logic                       verdict_valid_ahead_i,
    input  logic                       verdict_good_ahead_i,
    input  logic                       verdict_epoch_ahead_i,
    input  logic            [1:0][7:0] qual_count_ahead_i,
    input  logic            [1:0][7:0] err_limit_ahead_i,
    output bpf_link_state_e            state_o,
    output bpf_link_state_e            state_ahead_o,
    output logic                       active_o,
    output logic                       lock_lost_o
);

  typedef struct packed {
    bpf_link_state_e state;
    logic [7:0]      count;
    logic            lock_lost;
  } step_t;

  typedef struct packed {
    logic single;
    logic qualified;
    logic lost;
  } limits_t;

  // Count against the targets of one bank
  function automatic limits_t limits(input logic [7:0] count_next, input logic [7:0] qual_count,
                                     input logic [7:0] err_limit);
    limits_t result;
    logic [7:0] qual_target;
    logic [7:0] err_target;

    qual_target = (qual_count == '0) ? 8'd1 : qual_count;
    err_target = (err_limit == '0) ? 8'd1 : err_limit;
    result.single = qual_target == 8'd1;
    result.qualified = count_next >= qual_target;
    result.lost = count_next >= err_target;
    return result;
  endfunction

  // One clock of the link rules
  function automatic step_t step(input bpf_link_state_e state, input logic [7:0] count,
                                 input logic [7:0] count_next, input logic up,
                                 input logic requalify, input logic verdict_valid,
                                 input logic verdict_good, input limits_t limit);
    step_t next;

    next = '{state: state, count: count, lock_lost: 1'b0};

    if (!up) begin
      next.state = LINK_DOWN;
      next.count = '0;
    end else if (state == LINK_DOWN) begin
      next.state = LINK_HUNTING;
      next.count = '0;
    end else begin
      if (verdict_valid) begin
        case (state)
          LINK_HUNTING: begin
            if (verdict_good) begin
              next.state = limit.single ? LINK_ACTIVE : LINK_QUALIFYING;
              next.count = limit.single ? 8'd0 : 8'd1;
            end
          end
          LINK_QUALIFYING: begin
            if (!verdict_good) begin
              next.state = LINK_HUNTING;
              next.count = '0;
            end else if (limit.qualified) begin
              next.state = LINK_ACTIVE;
              next.count = '0;
            end else begin
              next.count = count_next;
            end
          end
          LINK_ACTIVE: begin
            if (verdict_good) begin
              next.count = '0;
            end else if (limit.lost) begin
              next.state = LINK_HUNTING;
              next.count = '0;
              next.lock_lost = 1'b1;
            end else begin
              next.count = count_next;
            end
          end
          default: ;
        endcase
      end

      // A resynchronization on the verdict clock still sends the link back to hunting
      if (requalify) begin
        next.state = LINK_HUNTING;
        next.count = '0;
      end
    end
    return next;
  endfunction

  bpf_link_state_e       state_q;
  logic            [7:0] count_q;
  bpf_link_state_e       pins_state_q;
  logic            [7:0] pins_count_q;
  logic            [7:0] pins_count_next_q;
  limits_t               current_limits;
  limits_t         [1:0] start_limits;
  limits_t         [1:0] ahead_limits;
  step_t                 current;
  step_t                 pins_start;
  step_t                 ahead;

  // Lane clock
  assign current_limits = limits(count_q + 8'd1, qual_count_i, err_limit_i);
  assign current = step(
      state_q,
      count_q,
      count_q + 8'd1,
      link_up_i,
      requalify_i,
      verdict_valid_i,
      verdict_good_i,
      current_limits
  );

  // Both banks are compared before the verdict's epoch picks one, which keeps the epoch
  // fanout out of the compare
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign start_limits[bank] = limits(
        current.count + 8'd1, qual_count_ahead_i[bank], err_limit_ahead_i[bank]
    );
    assign ahead_limits[bank] = limits(
        pins_count_next_q, qual_count_ahead_i[bank], err_limit_ahead_i[bank]
    );
  end

  // State at the start of the next pins' clock, two steps into a register. It equals the
  // lane-side step of the next clock because the lane inputs are the pins' inputs one clock late.
  assign pins_start = step(
      current.state,
      current.count,
      current.count + 8'd1,
      link_up_ahead_i,
      requalify_ahead_i,
      verdict_valid_ahead_i,
      verdict_good_ahead_i,
      start_limits[verdict_epoch_ahead_i]
  );

  // State on the pins' clock
  assign ahead = step(
      pins_state_q,
      pins_count_q,
      pins_count_next_q,
      link_up_ahead_i,
      requalify_ahead_i,
      verdict_valid_ahead_i,
      verdict_good_ahead_i,
      ahead_limits[verdict_epoch_ahead_i]
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LINK_DOWN;
      count_q <= '0;
      pins_state_q <= LINK_DOWN;
      pins_count_q <= '0;
      pins_count_next_q <= 8'd1;
    end else begin
      state_q <= current.state;
      count_q <= current.count;
      pins_state_q <= pins_start.state;
      pins_count_q <= pins_start.count;
      pins_count_next_q <= pins_start.count + 8'd1;
    end
  end

  assign state_o = state_q;
  assign state_ahead_o = ahead.state;
  assign active_o = link_up_i && state_q == LINK_ACTIVE;
  assign lock_lost_o = current.lock_lost;

  // The look-ahead counts and lock losses are not needed
  logic unused_ahead;

  assign unused_ahead = ^{ahead.count, ahead.lock_lost, pins_start.lock_lost};

  // Checks
  `BPF_ASSERT_KNOWN(StateKnown, state_q, clk_i, rst_ni)
  `BPF_ASSERT(QualifyingCounts, state_q == LINK_QUALIFYING |-> count_q != '0, clk_i, rst_ni)
  `BPF_ASSERT(IdleCountZero, (state_q == LINK_DOWN || state_q == LINK_HUNTING) |-> count_q == '0,
              clk_i, rst_ni)
  `BPF_ASSERT(LockLostFromActive, lock_lost_o |-> state_q == LINK_ACTIVE, clk_i, rst_ni)
  `BPF_ASSERT(StateAhead, $past(rst_ni) && $past(rst_ni, 2) |-> state_q == $past(state_ahead_o, 2),
              clk_i, rst_ni)
  `BPF_ASSERT(PinsStartInStep, $past(rst_ni)
                               |-> pins_state_q == current.state && pins_count_q == current.count,
              clk_i, rst_ni)

endmodule
