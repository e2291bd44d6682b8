// Link state machine, moved by the PHY lock, the slot verdicts and resynchronization.
// One counter serves both states that count: good frames while qualifying and consecutive bad
// verdicts while active. The targets are compared with >= so that a commit lowering them
// mid-count cannot strand a link.

`include "bpf_assert.svh"

module bpf_link_fsm
  import bpf_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  link_up_i,
    input  logic                  requalify_i,
    input  logic                  verdict_valid_i,
    input  logic                  verdict_good_i,
    input  logic            [7:0] qual_count_i,
    input  logic            [7:0] err_limit_i,
    output bpf_link_state_e       state_o,
    output logic                  active_o,
    output logic                  lock_lost_o
);

  bpf_link_state_e       state_q;
  bpf_link_state_e       state_d;
  logic            [7:0] count_q;
  logic            [7:0] count_d;
  logic            [7:0] count_next;
  logic            [7:0] qual_target;
  logic            [7:0] err_target;

  assign qual_target = (qual_count_i == '0) ? 8'd1 : qual_count_i;
  assign err_target  = (err_limit_i == '0) ? 8'd1 : err_limit_i;
  assign count_next  = count_q + 8'd1;

  // Next state
  always_comb begin
    state_d = state_q;
    count_d = count_q;
    lock_lost_o = 1'b0;

    if (!link_up_i) begin
      state_d = LINK_DOWN;
      count_d = '0;
    end else if (state_q == LINK_DOWN) begin
      state_d = LINK_HUNTING;
      count_d = '0;
    end else begin
      if (verdict_valid_i) begin
        case (state_q)
          LINK_HUNTING: begin
            if (verdict_good_i) begin
              state_d = (qual_target == 8'd1) ? LINK_ACTIVE : LINK_QUALIFYING;
              count_d = (qual_target == 8'd1) ? 8'd0 : 8'd1;
            end
          end
          LINK_QUALIFYING: begin
            if (!verdict_good_i) begin
              state_d = LINK_HUNTING;
              count_d = '0;
            end else if (count_next >= qual_target) begin
              state_d = LINK_ACTIVE;
              count_d = '0;
            end else begin
              count_d = count_next;
            end
          end
          LINK_ACTIVE: begin
            if (verdict_good_i) begin
              count_d = '0;
            end else if (count_next >= err_target) begin
              state_d = LINK_HUNTING;
              count_d = '0;
              lock_lost_o = 1'b1;
            end else begin
              count_d = count_next;
            end
          end
          default: ;
        endcase
      end

      // A resynchronization on the verdict clock still sends the link back to hunting
      if (requalify_i) begin
        state_d = LINK_HUNTING;
        count_d = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LINK_DOWN;
      count_q <= '0;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
    end
  end

  assign state_o  = state_q;
  assign active_o = link_up_i && state_q == LINK_ACTIVE;

  // Checks
  `BPF_ASSERT_KNOWN(StateKnown, state_q, clk_i, rst_ni)
  `BPF_ASSERT(QualifyingCounts, state_q == LINK_QUALIFYING |-> count_q != '0, clk_i, rst_ni)
  `BPF_ASSERT(IdleCountZero, (state_q == LINK_DOWN || state_q == LINK_HUNTING) |-> count_q == '0,
              clk_i, rst_ni)
  `BPF_ASSERT(LockLostFromActive, lock_lost_o |-> state_q == LINK_ACTIVE, clk_i, rst_ni)

endmodule
