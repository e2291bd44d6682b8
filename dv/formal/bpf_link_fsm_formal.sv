// Link state machine against counts of consecutive verdicts kept here

module bpf_link_fsm_formal
  import bpf_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [31:0] stim_i,
    output logic [31:0] checks_o
);

  typedef struct packed {
    logic       up;
    logic       requalify;
    logic       verdict_valid;
    logic       verdict_good;
    logic [7:0] qual_count;
    logic [7:0] err_limit;
  } link_inputs_t;

  // Inputs on the pins' clock, and one clock later on the lane's
  link_inputs_t ahead;
  link_inputs_t current_q;

  assign ahead.up = stim_i[2:0] != '0 || stim_i[31];
  assign ahead.requalify = &stim_i[7:3];
  assign ahead.verdict_valid = stim_i[8];
  assign ahead.verdict_good = stim_i[9] || stim_i[10];
  assign ahead.qual_count = stim_i[28] ? stim_i[18:11] : {6'd0, stim_i[12:11]};
  assign ahead.err_limit = stim_i[29] ? stim_i[26:19] : {6'd0, stim_i[20:19]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q <= '0;
    end else begin
      current_q <= ahead;
    end
  end

  // The verdict's bank holds the targets and the other bank their complement
  logic            epoch_ahead;
  logic [1:0][7:0] qual_banks;
  logic [1:0][7:0] err_banks;

  assign epoch_ahead = stim_i[30];

  always_comb begin
    qual_banks = {2{~ahead.qual_count}};
    err_banks = {2{~ahead.err_limit}};
    qual_banks[epoch_ahead] = ahead.qual_count;
    err_banks[epoch_ahead] = ahead.err_limit;
  end

  bpf_link_state_e state;
  bpf_link_state_e state_ahead;
  logic            active;
  logic            lock_lost;

  bpf_link_fsm u_fsm (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .link_up_i            (current_q.up),
      .requalify_i          (current_q.requalify),
      .verdict_valid_i      (current_q.verdict_valid),
      .verdict_good_i       (current_q.verdict_good),
      .qual_count_i         (current_q.qual_count),
      .err_limit_i          (current_q.err_limit),
      .link_up_ahead_i      (ahead.up),
      .requalify_ahead_i    (ahead.requalify),
      .verdict_valid_ahead_i(ahead.verdict_valid),
      .verdict_good_ahead_i (ahead.verdict_good),
      .verdict_epoch_ahead_i(epoch_ahead),
      .qual_count_ahead_i   (qual_banks),
      .err_limit_ahead_i    (err_banks),
      .state_o              (state),
      .state_ahead_o        (state_ahead),
      .active_o             (active),
      .lock_lost_o          (lock_lost)
  );

  // Runs of good verdicts while hunting or qualifying, and of bad ones while active
  logic [8:0] good_run_q;
  logic [8:0] good_run;
  logic [8:0] bad_run_q;
  logic [8:0] bad_run;
  logic [7:0] qual_target;
  logic [7:0] err_target;
  logic       verdict;
  logic       hunting;

  assign verdict = current_q.up && current_q.verdict_valid;
  assign hunting = state == LINK_HUNTING || state == LINK_QUALIFYING;
  assign qual_target = (current_q.qual_count == '0) ? 8'd1 : current_q.qual_count;
  assign err_target = (current_q.err_limit == '0) ? 8'd1 : current_q.err_limit;

  always_comb begin
    good_run = good_run_q;
    bad_run  = bad_run_q;
    if (verdict) begin
      good_run = '0;
      bad_run  = '0;
      if (current_q.verdict_good) begin
        good_run = (good_run_q == '1) ? good_run_q : good_run_q + 1'b1;
      end else begin
        bad_run = (bad_run_q == '1) ? bad_run_q : bad_run_q + 1'b1;
      end
    end
  end

  // A run ends with the state it was counted in
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      good_run_q <= '0;
      bad_run_q  <= '0;
    end else begin
      good_run_q <= current_q.up && !current_q.requalify && hunting ? good_run : '0;
      bad_run_q  <= current_q.up && !current_q.requalify && state == LINK_ACTIVE ? bad_run : '0;
    end
  end

  // Previous clock
  logic            past_valid_q;
  logic            past_valid_2_q;
  bpf_link_state_e past_state_q;
  link_inputs_t    past_inputs_q;
  logic            past_lock_lost_q;
  logic            past_qualified_q;
  bpf_link_state_e past_ahead_q;
  bpf_link_state_e past_ahead_2_q;
  logic            expect_lock_lost;
  logic            legal;

  assign expect_lock_lost = verdict && !current_q.verdict_good && state == LINK_ACTIVE
      && bad_run >= {1'b0, err_target};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q     <= 1'b0;
      past_valid_2_q   <= 1'b0;
      past_state_q     <= LINK_DOWN;
      past_inputs_q    <= '0;
      past_lock_lost_q <= 1'b0;
      past_qualified_q <= 1'b0;
      past_ahead_q     <= LINK_DOWN;
      past_ahead_2_q   <= LINK_DOWN;
    end else begin
      past_valid_q     <= 1'b1;
      past_valid_2_q   <= past_valid_q;
      past_state_q     <= state;
      past_inputs_q    <= current_q;
      past_lock_lost_q <= lock_lost;
      past_qualified_q <= good_run >= {1'b0, qual_target};
      past_ahead_q     <= state_ahead;
      past_ahead_2_q   <= past_ahead_q;
    end
  end

  always_comb begin
    case (past_state_q)
      LINK_DOWN: legal = state == LINK_DOWN || state == LINK_HUNTING;
      LINK_ACTIVE: legal = state != LINK_QUALIFYING;
      default: legal = 1'b1;
    endcase
  end

  logic entered_active;
  logic left_active;

  assign entered_active = past_state_q != LINK_ACTIVE && state == LINK_ACTIVE;
  assign left_active = past_state_q == LINK_ACTIVE && state == LINK_HUNTING
      && !past_inputs_q.requalify;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_o <= '0;
    end else if (lock_lost || entered_active) begin
      checks_o <= checks_o + 1'b1;
    end
  end

  logic unused_active;
  assign unused_active = active;

`ifdef FORMAL
  logic started = 1'b0;

  always @(posedge clk_i) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_ni);
  end

  LegalTransition :
  assert property (@(posedge clk_i) !rst_ni || !past_valid_q || legal);
  DownWhenLinkDown :
  assert property (@(posedge clk_i)
      !rst_ni || !past_valid_q || past_inputs_q.up || state == LINK_DOWN);
  RequalifyHunts :
  assert property (@(posedge clk_i)
      !rst_ni || !past_valid_q || !past_inputs_q.up || !past_inputs_q.requalify
      || past_state_q == LINK_DOWN || state == LINK_HUNTING);
  ActiveAfterQualifying :
  assert property (@(posedge clk_i)
      !rst_ni || !past_valid_q || !entered_active || past_qualified_q);
  LockLostCounted :
  assert property (@(posedge clk_i) !rst_ni || lock_lost == expect_lock_lost);
  LockLostExplained :
  assert property (@(posedge clk_i) !rst_ni || !past_valid_q || !left_active || past_lock_lost_q);
  StateAhead :
  assert property (@(posedge clk_i) !rst_ni || !past_valid_2_q || state == past_ahead_2_q);

  // Invariants on the state machine's own counter that close the induction
  QualifyingCountIsRun :
  assert property (@(posedge clk_i)
      !rst_ni || state != LINK_QUALIFYING || {1'b0, u_fsm.count_q} == good_run_q);
  ActiveCountIsRun :
  assert property (@(posedge clk_i)
      !rst_ni || state != LINK_ACTIVE || {1'b0, u_fsm.count_q} == bad_run_q);
  HuntingRunEmpty :
  assert property (@(posedge clk_i) !rst_ni || state != LINK_HUNTING || good_run_q == '0);
  CountNeverFull :
  assert property (@(posedge clk_i) !rst_ni || u_fsm.count_q != 8'hff);
`else
  LegalTransition :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q |-> legal);
  DownWhenLinkDown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !current_q.up |=> state == LINK_DOWN);
  RequalifyHunts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      current_q.up && current_q.requalify && state != LINK_DOWN |=> state == LINK_HUNTING);
  ActiveAfterQualifying :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state != LINK_ACTIVE && good_run < {1'b0, qual_target} |=> state != LINK_ACTIVE);
  LockLostCounted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_lost == expect_lock_lost);
  LockLostExplained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state == LINK_ACTIVE && current_q.up && !current_q.requalify && !lock_lost
      |=> state == LINK_ACTIVE);
  StateAhead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_2_q |-> state == $past(
      state_ahead, 2
  ));

  QualifyingCountIsRun :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state == LINK_QUALIFYING |-> {1'b0, u_fsm.count_q} == good_run_q);
  ActiveCountIsRun :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state == LINK_ACTIVE |-> {1'b0, u_fsm.count_q} == bad_run_q);
  HuntingRunEmpty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state == LINK_HUNTING |-> good_run_q == '0);
  CountNeverFull :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_fsm.count_q != 8'hff);
`endif

endmodule
