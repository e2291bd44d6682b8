// Merge queue against a reference queue, under a producer that keeps to its credit

module bpf_merge_fifo_formal #(
    parameter int unsigned WIDTH = 3,
    parameter int unsigned DEPTH = 4
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [31:0] stim_i,
    output logic [31:0] checks_o
);

  localparam int unsigned CountWidth = $clog2(DEPTH + 1);

  typedef logic [WIDTH-1:0] element_t;
  typedef logic [CountWidth-1:0] count_t;

  logic     flush;
  logic     push;
  element_t push_data;
  logic     pop;
  element_t head;
  logic     popped;

  // Producer with a credit per queue place, restarted by the flush
  count_t   used_q;
  count_t   used;

  assign flush = &stim_i[3:0];
  assign used = flush ? '0 : used_q - count_t'(popped);
  assign push = stim_i[4] && used < count_t'(DEPTH);
  assign push_data = stim_i[8+:WIDTH];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else begin
      used_q <= used + count_t'(push);
    end
  end

  // Reference queue
  element_t [DEPTH-1:0] model_q;
  element_t [DEPTH-1:0] model_d;
  count_t               model_count_q;
  count_t               model_count_d;
  logic                 expect_popped_q;
  logic                 overflow;

  // The consumer pops only a queue that holds words, as the merge node does under fire
  assign pop = stim_i[5] && model_count_q != '0;

  always_comb begin
    model_d = model_q;
    model_count_d = model_count_q;
    overflow = 1'b0;
    if (flush) begin
      model_count_d = '0;
    end else if (pop && model_count_d != '0) begin
      for (int place = 0; place < DEPTH - 1; place++) begin
        model_d[place] = model_d[place+1];
      end
      model_count_d = model_count_d - 1'b1;
    end
    if (push) begin
      if (model_count_d == count_t'(DEPTH)) begin
        overflow = 1'b1;
      end else begin
        model_d[model_count_d[CountWidth-1:0]] = push_data;
        model_count_d = model_count_d + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_q         <= '0;
      model_count_q   <= '0;
      expect_popped_q <= 1'b0;
    end else begin
      model_q         <= model_d;
      model_count_q   <= model_count_d;
      expect_popped_q <= pop && model_count_q != '0 && !flush;
    end
  end

  bpf_merge_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .LIMIT(0)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .push_i     (push),
      .push_data_i(push_data),
      .fire_i     (pop),
      .pop_i      (pop),
      .head_o     (head),
      .popped_o   (popped)
  );

  // Steps with a word at the head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_o <= '0;
    end else if (model_count_q != '0) begin
      checks_o <= checks_o + 1'b1;
    end
  end

  logic unused_stim;
  assign unused_stim = ^{stim_i[31:8+WIDTH], stim_i[7:6]};

`ifdef FORMAL
  logic started = 1'b0;

  always @(posedge clk_i) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_ni);
  end

  HeadInOrder :
  assert property (@(posedge clk_i) !rst_ni || head == (model_count_q != '0 ? model_q[0] : '0));
  PopReportedOnce :
  assert property (@(posedge clk_i) !rst_ni || popped == expect_popped_q);
  NoOverflowUnderCredit :
  assert property (@(posedge clk_i) !rst_ni || !overflow);
`else
  HeadInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) model_count_q != '0 |-> head == model_q[0]);
  EmptyHeadZero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) model_count_q == '0 |-> head == '0);
  PopReportedOnce :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop && model_count_q != '0 && !flush |=> popped);
  NoPopInvented :
  assert property (@(posedge clk_i) disable iff (!rst_ni) popped |-> $past(pop && !flush));
  NoOverflowUnderCredit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> !overflow);
`endif

endmodule
