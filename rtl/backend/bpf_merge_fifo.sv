// Input queue of a merge node with a registered head.
// The head register is what the node compares, so a pop only steers the head multiplexer between
// the body, the incoming word and zero. An empty queue shows an all-zero head, which is the
// sentinel that loses every comparison.

`include "bpf_assert.svh"

module bpf_merge_fifo #(
    parameter int unsigned WIDTH = 91,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned LIMIT = 0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             flush_i,
    input  logic             push_i,
    input  logic [WIDTH-1:0] push_data_i,
    input  logic             fire_i,
    input  logic             pop_i,
    output logic [WIDTH-1:0] head_o,
    output logic             popped_o
);

  localparam int unsigned BodyDepth = DEPTH - 1;
  localparam int unsigned PointerWidth = (BodyDepth > 1) ? $clog2(BodyDepth) : 1;
  localparam int unsigned CountWidth = $clog2(DEPTH + 1);

  typedef logic [PointerWidth-1:0] pointer_t;

  logic     [     WIDTH-1:0] head_q;
  logic                      head_valid_q;
  logic     [     WIDTH-1:0] body_q       [BodyDepth];
  pointer_t                  read_q;
  pointer_t                  write_q;
  logic     [CountWidth-1:0] count_q;
  logic                      popped_q;

  logic                      head_free;
  logic                      body_empty;
  logic                      body_read;
  logic                      body_write;

  function automatic pointer_t next_pointer(input pointer_t pointer);
    return (pointer == pointer_t'(BodyDepth - 1)) ? '0 : pointer + 1'b1;
  endfunction

  assign head_free  = !head_valid_q || pop_i;
  assign body_empty = (count_q == '0);
  assign body_read  = !flush_i && head_free && !body_empty;
  assign body_write = push_i && !flush_i && !(head_free && body_empty);

  // Head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      head_valid_q <= 1'b0;
    end else if (flush_i || (head_free && body_empty)) begin
      head_q       <= push_i ? push_data_i : '0;
      head_valid_q <= push_i;
    end else if (head_free) begin
      head_q       <= body_q[read_q];
      head_valid_q <= 1'b1;
    end
  end

  // Body
  always_ff @(posedge clk_i) begin
    if (body_write) begin
      body_q[write_q] <= push_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= '0;
      write_q <= '0;
      count_q <= '0;
    end else if (flush_i) begin
      read_q  <= '0;
      write_q <= '0;
      count_q <= '0;
    end else begin
      if (body_read) begin
        read_q <= next_pointer(read_q);
      end
      if (body_write) begin
        write_q <= next_pointer(write_q);
      end
      count_q <= count_q + CountWidth'(body_write) - CountWidth'(body_read);
    end
  end

  // Pops reported to the producer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      popped_q <= 1'b0;
    end else begin
      popped_q <= pop_i && head_valid_q && !flush_i;
    end
  end

  assign head_o   = head_q;
  assign popped_o = popped_q;

  // Under a firing consumer the head may only be empty once a stream of LIMIT words (0 for an
  // endless stream) has been read whole
  if (LIMIT == 0) begin : g_endless
    `BPF_ASSERT(NoStarvation, fire_i && !flush_i |-> head_valid_q, clk_i, rst_ni)
  end else begin : g_limited
    localparam int unsigned PopWidth = $clog2(LIMIT + 2);

    logic [PopWidth-1:0] pops_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pops_q <= '0;
      end else if (flush_i) begin
        pops_q <= '0;
      end else if (pop_i && head_valid_q) begin
        pops_q <= pops_q + 1'b1;
      end
    end

    `BPF_ASSERT(NoStarvation, fire_i && !flush_i && !head_valid_q |-> pops_q == PopWidth'(LIMIT),
                clk_i, rst_ni)
    `BPF_ASSERT(PopLimit, pops_q <= PopWidth'(LIMIT), clk_i, rst_ni)
  end

  `BPF_ASSERT(NoOverflow, push_i && !flush_i |-> head_free || count_q < CountWidth'(BodyDepth),
              clk_i, rst_ni)
  `BPF_ASSERT(HeadZeroWhenEmpty, !head_valid_q |-> head_q == '0, clk_i, rst_ni)
  `BPF_ASSERT(PopUnderFire, pop_i |-> fire_i, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(PopKnown, pop_i, clk_i, rst_ni)

endmodule
