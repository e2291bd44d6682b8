// Simple dual-port RAM, registered read, read-during-write to one address returns the old data

`include "bpf_assert.svh"

module bpf_ram_1r1w #(
    parameter int unsigned WIDTH = 72,
    parameter int unsigned DEPTH = 128
) (
    input  logic                     clk_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] waddr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(DEPTH)-1:0] raddr_i,
    output logic [        WIDTH-1:0] rdata_o
);

  localparam int unsigned AddrWidth = $clog2(DEPTH);

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  // Plain always, because the simulation-only start fill and flip_bit also write the array
  always @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_q <= mem_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

`ifndef SYNTHESIS
  // Random start contents
  initial begin
    for (int unsigned word = 0; word < DEPTH; word++) begin
      for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
        mem_q[word][bit_index] = 1'($urandom);
      end
    end
  end

  // Fault injection, called hierarchically from a testbench
  function automatic void flip_bit(input int unsigned addr, input int unsigned bit_index);
    if (addr < DEPTH && bit_index < WIDTH) begin
      mem_q[addr][bit_index] = ~mem_q[addr][bit_index];
    end else begin
      $error("flip_bit out of range: addr %0d bit %0d", addr, bit_index);
    end
  endfunction
`endif

  // Parameter and address checks
  if (DEPTH < 2) begin : g_depth_check
    $error("bpf_ram_1r1w needs DEPTH of at least 2");
  end

  if (DEPTH != 2 ** AddrWidth) begin : g_range_check
    `BPF_ASSERT(WriteAddressInRange, we_i |-> waddr_i < AddrWidth'(DEPTH), clk_i, 1'b1)
    `BPF_ASSERT(ReadAddressInRange, re_i |-> raddr_i < AddrWidth'(DEPTH), clk_i, 1'b1)
  end

endmodule
