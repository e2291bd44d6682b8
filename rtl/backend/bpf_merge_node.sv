// Two-wide merge node, which merges two descending streams into one at two words per clock.
// Each input is split into an even and an odd queue, so the two heads of an input are always its
// next two words. Lane x compares the even head of A with the odd head of B, lane y the odd head of
// A with the even head of B, and each lane pops the larger. This is the first level of a
// four-input bitonic merger and the only logic in the feedback loop, and the second level orders
// the pair one clock later.

`include "bpf_assert.svh"

module bpf_merge_node #(
    parameter int unsigned KEY_W      = 27,
    parameter int unsigned WIDTH      = 91,
    parameter int unsigned A_DEPTH    = 4,
    parameter int unsigned A_LIMIT    = 0,
    parameter int unsigned B_DEPTH    = 4,
    parameter int unsigned B_LIMIT    = 0,
    // Depth of the consumer queue, 0 when the output is never held back
    parameter int unsigned OUT_CREDIT = 0,
    parameter int unsigned WINDOW     = 64
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  start_i,
    input  logic                  a_flush_i,
    input  logic                  a_push_i,
    input  logic [1:0][WIDTH-1:0] a_data_i,
    output logic [1:0]            a_popped_o,
    input  logic                  b_flush_i,
    input  logic                  b_push_i,
    input  logic [1:0][WIDTH-1:0] b_data_i,
    output logic [1:0]            b_popped_o,
    output logic                  out_valid_o,
    output logic [1:0][WIDTH-1:0] out_data_o,
    input  logic [1:0]            out_popped_i
);

  localparam int unsigned WindowWidth = $clog2(WINDOW);
  localparam int unsigned CreditWidth = $clog2(OUT_CREDIT + 2);

  typedef logic [WIDTH-1:0] element_t;

  element_t [            1:0] a_head;
  element_t [            1:0] b_head;
  logic     [            1:0] a_pop;
  logic     [            1:0] b_pop;

  logic     [WindowWidth-1:0] remaining_q;
  logic                       in_window;
  logic                       room;
  logic                       fire;
  logic                       take_x;
  logic                       take_y;

  element_t [            1:0] lane_d;
  element_t [            1:0] lane_q;
  logic                       lane_valid_q;
  logic                       swap;

  typedef logic [KEY_W-1:0] key_t;

  key_t [1:0] a_key;
  key_t [1:0] b_key;
  key_t [1:0] lane_key;
  key_t [1:0] out_key;

  // Input queues, even words in queue 0 and odd words in queue 1
  for (genvar half = 0; half < 2; half++) begin : g_queue
    bpf_merge_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(A_DEPTH),
        .LIMIT(A_LIMIT)
    ) u_a_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (a_flush_i),
        .push_i     (a_push_i),
        .push_data_i(a_data_i[half]),
        .fire_i     (fire),
        .pop_i      (a_pop[half]),
        .head_o     (a_head[half]),
        .popped_o   (a_popped_o[half])
    );

    bpf_merge_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(B_DEPTH),
        .LIMIT(B_LIMIT)
    ) u_b_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (b_flush_i),
        .push_i     (b_push_i),
        .push_data_i(b_data_i[half]),
        .fire_i     (fire),
        .pop_i      (b_pop[half]),
        .head_o     (b_head[half]),
        .popped_o   (b_popped_o[half])
    );
  end

  // Window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q <= '0;
    end else if (start_i) begin
      remaining_q <= WindowWidth'(WINDOW - 1);
    end else if (remaining_q != '0) begin
      remaining_q <= remaining_q - 1'b1;
    end
  end

  assign in_window = start_i || (remaining_q != '0);

  // Credits, restarted with every window because the consumer queue is flushed then. A credit is
  // usable on the clock it returns, because a four-deep consumer queue only just covers the loop.
  if (OUT_CREDIT == 0) begin : g_free
    assign room = 1'b1;

    logic unused_popped;
    assign unused_popped = ^out_popped_i;
  end else begin : g_credit
    logic [1:0][CreditWidth-1:0] used_q;
    logic [1:0][CreditWidth-1:0] used;

    for (genvar half = 0; half < 2; half++) begin : g_half
      assign used[half] = start_i ? '0 : used_q[half] - CreditWidth'(out_popped_i[half]);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          used_q[half] <= '0;
        end else begin
          used_q[half] <= used[half] + CreditWidth'(fire);
        end
      end

      `BPF_ASSERT(CreditBound, used_q[half] <= CreditWidth'(OUT_CREDIT), clk_i, rst_ni)
      `BPF_ASSERT(CreditReturn, out_popped_i[half] && !start_i |-> used_q[half] != '0, clk_i,
                  rst_ni)
    end

    assign room = (used[0] < CreditWidth'(OUT_CREDIT)) && (used[1] < CreditWidth'(OUT_CREDIT));
  end

  assign fire = in_window && room;

  // Feedback loop: one comparator level per lane, A wins a tie
  for (genvar half = 0; half < 2; half++) begin : g_key
    assign a_key[half]    = a_head[half][WIDTH-1-:KEY_W];
    assign b_key[half]    = b_head[half][WIDTH-1-:KEY_W];
    assign lane_key[half] = lane_q[half][WIDTH-1-:KEY_W];
    assign out_key[half]  = out_data_o[half][WIDTH-1-:KEY_W];
  end

  assign take_x = a_key[0] >= b_key[1];
  assign take_y = a_key[1] >= b_key[0];
  assign a_pop[0] = fire && take_x;
  assign b_pop[1] = fire && !take_x;
  assign a_pop[1] = fire && take_y;
  assign b_pop[0] = fire && !take_y;
  assign lane_d[0] = take_x ? a_head[0] : b_head[1];
  assign lane_d[1] = take_y ? a_head[1] : b_head[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= 1'b0;
    end else begin
      lane_valid_q <= fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) begin
      lane_q <= lane_d;
    end
  end

  // Second bitonic level, outside the loop
  assign swap = lane_key[1] > lane_key[0];
  assign out_valid_o = lane_valid_q;
  assign out_data_o[0] = swap ? lane_q[1] : lane_q[0];
  assign out_data_o[1] = swap ? lane_q[0] : lane_q[1];

  // With sorted inputs the lane holding the next word of A never loses while the other lane wins
  logic odd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      odd_q <= 1'b0;
    end else if (start_i) begin
      odd_q <= fire && (take_x != take_y);
    end else if (fire) begin
      odd_q <= odd_q ^ (take_x != take_y);
    end
  end

  `BPF_ASSERT(LanesConsistent,
              fire && !start_i |-> (odd_q ? take_y : take_x) || !(odd_q ? take_x : take_y), clk_i,
              rst_ni)
  `BPF_ASSERT(FirstLanesConsistent, start_i |-> take_x || !take_y, clk_i, rst_ni)

  // Output descending across pairs within a window
  key_t last_key_q;
  logic last_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_key_q   <= '0;
    end else begin
      if (start_i) begin
        last_valid_q <= 1'b0;
      end else if (lane_valid_q) begin
        last_valid_q <= 1'b1;
      end
      if (lane_valid_q) begin
        last_key_q <= out_key[1];
      end
    end
  end

  `BPF_ASSERT(OutputDescending,
              lane_valid_q && last_valid_q && !start_i |-> out_key[0] <= last_key_q, clk_i, rst_ni)
  `BPF_ASSERT(StartOutsideWindow, start_i |-> remaining_q == '0, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(FireKnown, fire, clk_i, rst_ni)

endmodule
