// Merge node of the leaves, fed two descending streams that are whole in their queues before the
// window opens. Every word carries its key and a marker bit, and at most one word of an event is
// marked, so counting marked words shows that each word is output exactly once.

module bpf_merge_node_formal #(
    parameter int unsigned KEY_W = 3,
    parameter int unsigned DEPTH = 2
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [31:0] stim_i,
    output logic [31:0] checks_o
);

  localparam int unsigned Width = KEY_W + 1;
  localparam int unsigned Window = 2 * DEPTH;
  localparam int unsigned CountW = 5;
  localparam int unsigned PushW = $clog2(DEPTH + 1);

  typedef logic [KEY_W-1:0] key_t;
  typedef logic [Width-1:0] element_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [PushW-1:0] push_count_t;

  // Event phases: flush, load both streams whole, then one window and the clock of its last pair
  logic        running_q;
  logic        flush_q;
  count_t      run_clocks_q;
  push_count_t a_pushes_q;
  push_count_t b_pushes_q;
  logic        loaded;
  logic        start;
  logic        done;

  assign loaded = a_pushes_q == PushW'(DEPTH) && b_pushes_q == PushW'(DEPTH);
  assign start  = !running_q && !flush_q && loaded && stim_i[0];
  assign done   = running_q && run_clocks_q == count_t'(Window + 1);

  // Descending streams, zero once the key has run out
  key_t a_last_q;
  key_t b_last_q;
  logic marked_q;
  logic a_push;
  logic b_push;
  element_t [1:0] a_data;
  element_t [1:0] b_data;
  logic [3:0] mark;

  assign a_push = !running_q && !flush_q && a_pushes_q != PushW'(DEPTH) && stim_i[1];
  assign b_push = !running_q && !flush_q && b_pushes_q != PushW'(DEPTH) && stim_i[2];

  function automatic key_t lower(input key_t key, input logic [1:0] step);
    return (key > key_t'(step)) ? key - key_t'(step) : '0;
  endfunction

  always_comb begin
    key_t key;
    logic marked;

    marked = marked_q;
    key = a_last_q;
    for (int half = 0; half < 2; half++) begin
      key = lower(key, stim_i[4+2*half+:2]);
      mark[half] = a_push && stim_i[12+half] && key != '0 && !marked;
      marked |= mark[half];
      a_data[half] = (key == '0) ? '0 : {key, mark[half]};
    end
    key = b_last_q;
    for (int half = 0; half < 2; half++) begin
      key = lower(key, stim_i[8+2*half+:2]);
      mark[2+half] = b_push && stim_i[14+half] && key != '0 && !marked;
      marked |= mark[2+half];
      b_data[half] = (key == '0) ? '0 : {key, mark[2+half]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q    <= 1'b0;
      flush_q      <= 1'b1;
      run_clocks_q <= '0;
      a_pushes_q   <= '0;
      b_pushes_q   <= '0;
      a_last_q     <= '1;
      b_last_q     <= '1;
      marked_q     <= 1'b0;
    end else begin
      flush_q <= done;
      if (start) begin
        running_q    <= 1'b1;
        run_clocks_q <= count_t'(1);
      end else if (done) begin
        running_q <= 1'b0;
      end else if (running_q) begin
        run_clocks_q <= run_clocks_q + 1'b1;
      end
      if (flush_q) begin
        a_pushes_q <= '0;
        b_pushes_q <= '0;
        a_last_q   <= '1;
        b_last_q   <= '1;
        marked_q   <= 1'b0;
      end else begin
        if (a_push) begin
          a_pushes_q <= a_pushes_q + 1'b1;
          a_last_q   <= a_data[1][Width-1-:KEY_W];
        end
        if (b_push) begin
          b_pushes_q <= b_pushes_q + 1'b1;
          b_last_q   <= b_data[1][Width-1-:KEY_W];
        end
        marked_q <= marked_q || (|mark);
      end
    end
  end

  logic     [1:0] a_popped;
  logic     [1:0] b_popped;
  logic           out_valid;
  element_t [1:0] out_data;

  bpf_merge_node #(
      .KEY_W     (KEY_W),
      .WIDTH     (Width),
      .A_DEPTH   (DEPTH),
      .A_LIMIT   (DEPTH),
      .B_DEPTH   (DEPTH),
      .B_LIMIT   (DEPTH),
      .OUT_CREDIT(0),
      .WINDOW    (Window)
  ) u_node (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start),
      .a_flush_i   (flush_q),
      .a_push_i    (a_push),
      .a_data_i    (a_data),
      .a_popped_o  (a_popped),
      .b_flush_i   (flush_q),
      .b_push_i    (b_push),
      .b_data_i    (b_data),
      .b_popped_o  (b_popped),
      .out_valid_o (out_valid),
      .out_data_o  (out_data),
      .out_popped_i(2'b00)
  );

  // Words in and out of the event
  count_t in_words_q;
  count_t out_words_q;
  count_t out_words;
  logic   in_marked_q;
  count_t out_marked_q;
  count_t out_marked;
  key_t   last_key_q;
  logic   last_valid_q;
  key_t   out_key_0;
  key_t   out_key_1;

  assign out_key_0 = out_data[0][Width-1-:KEY_W];
  assign out_key_1 = out_data[1][Width-1-:KEY_W];
  assign out_words = out_words_q
      + (out_valid ? count_t'(out_key_0 != '0) + count_t'(out_key_1 != '0) : '0);
  assign out_marked = out_marked_q
      + (out_valid ? count_t'(out_data[0][0]) + count_t'(out_data[1][0]) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_words_q   <= '0;
      out_words_q  <= '0;
      in_marked_q  <= 1'b0;
      out_marked_q <= '0;
      last_key_q   <= '0;
      last_valid_q <= 1'b0;
    end else if (flush_q) begin
      in_words_q   <= '0;
      out_words_q  <= '0;
      in_marked_q  <= 1'b0;
      out_marked_q <= '0;
      last_valid_q <= 1'b0;
    end else begin
      in_words_q <= in_words_q
          + (a_push ? count_t'(a_data[0] != '0) + count_t'(a_data[1] != '0) : '0)
          + (b_push ? count_t'(b_data[0] != '0) + count_t'(b_data[1] != '0) : '0);
      in_marked_q <= in_marked_q || (|mark);
      out_words_q <= out_words;
      out_marked_q <= out_marked;
      if (out_valid) begin
        last_key_q   <= out_key_1;
        last_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_o <= '0;
    end else if (done && in_words_q != '0) begin
      checks_o <= checks_o + 1'b1;
    end
  end

  logic unused;
  assign unused = ^{stim_i[31:16], stim_i[3], a_popped, b_popped};

`ifdef FORMAL
  logic started = 1'b0;

  always @(posedge clk_i) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_ni);
  end

  PairOrdered :
  assert property (@(posedge clk_i) !rst_ni || !out_valid || out_key_0 >= out_key_1);
  PairsDescending :
  assert property (@(posedge clk_i)
      !rst_ni || !out_valid || !last_valid_q || out_key_0 <= last_key_q);
  NoWordInvented :
  assert property (@(posedge clk_i) !rst_ni || out_words <= in_words_q);
  MarkedWordOnce :
  assert property (@(posedge clk_i) !rst_ni || out_marked <= count_t'(in_marked_q));
  AllWordsOut :
  assert property (@(posedge clk_i)
      !rst_ni || !done || (out_words_q == in_words_q && out_marked_q == count_t'(in_marked_q)));
  NoOutputOutsideWindow :
  assert property (@(posedge clk_i) !rst_ni || running_q || !out_valid);
`else
  PairOrdered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> out_key_0 >= out_key_1);
  PairsDescending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid && last_valid_q |-> out_key_0 <= last_key_q);
  NoWordInvented :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> out_words <= in_words_q);
  MarkedWordOnce :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid |-> out_marked <= count_t'(in_marked_q));
  AllWordsOut :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done |-> out_words_q == in_words_q && out_marked_q == count_t'(in_marked_q));
  NoOutputOutsideWindow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> running_q);
`endif

endmodule
