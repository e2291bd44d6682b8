// Behavioural model of an ASAP7 fakeregfile macro for the unit tests and the gate-level bench.
// Write and read have their own clock, address and enable, wmask_in selects the written bits and
// the read data is registered. The liberty view gives no read-during-write behaviour, so a read
// of a word written on the same edge returns X, or random bits under Verilator. Every instance
// runs both ports on one clock, so the read port compares against the write port of its own edge.

// Icarus reads and writes the package counters only through an import
module bpf_regfile_model
  import bpf_regfile_model_pkg::*;
#(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128
) (
    input  logic                     wclk,
    input  logic                     wen_in,
    input  logic [$clog2(DEPTH)-1:0] waddr_in,
    input  logic [        WIDTH-1:0] wdata_in,
    input  logic [        WIDTH-1:0] wmask_in,
    input  logic                     rclk,
    input  logic                     ren_in,
    input  logic [$clog2(DEPTH)-1:0] raddr_in,
    output logic [        WIDTH-1:0] rdata_out
);

  localparam int unsigned AddrWidth = $clog2(DEPTH);
  localparam int unsigned ReportLimit = 3;

  logic        [WIDTH-1:0] mem_q             [DEPTH];
  logic        [WIDTH-1:0] rdata_q;
  int unsigned             unknown_ports = 0;

  // Start contents, random unless +regfile_zero or +regfile_x asks for zero or X
  initial begin
    macro_count++;
    macro_bits += WIDTH * DEPTH;
    if ($test$plusargs("regfile_zero")) begin
      for (int word = 0; word < DEPTH; word++) mem_q[word] = '0;
    end else if (!$test$plusargs("regfile_x")) begin
      for (int word = 0; word < DEPTH; word++) begin
        for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
          mem_q[word][bit_index] = 1'($urandom);
        end
      end
    end
  end

  // An unknown enable or address is an error. We still model it for X runs, by turning into X
  // every bit that such a write might change.
  function automatic void report(input string port, input logic enable,
                                 input logic [AddrWidth-1:0] address);
    unknown_ports++;
    if (unknown_ports <= ReportLimit) begin
      $error("%m: %s with enable %b address %b", port, enable, address);
    end
  endfunction

  function automatic logic [WIDTH-1:0] written_word(input logic [WIDTH-1:0] old, input logic exact);
    logic [WIDTH-1:0] merged;

    merged = (wdata_in & wmask_in) | (old & ~wmask_in);
    if (exact) return merged;
    return old ^ ((old ^ merged) & 'x);
  endfunction

  function automatic logic selectable(input int word);
    for (int bit_index = 0; bit_index < AddrWidth; bit_index++) begin
      if (waddr_in[bit_index] !== 1'bx && waddr_in[bit_index] !== word[bit_index]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic [WIDTH-1:0] undefined_word();
    logic [WIDTH-1:0] word;

`ifdef VERILATOR
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) word[bit_index] = 1'($urandom);
`else
    word = 'x;
`endif
    return word;
  endfunction

  // Write port
  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if (wen_in !== 1'b1 || $isunknown(waddr_in)) report("write", wen_in, waddr_in);
      if (!$isunknown(waddr_in)) begin
        mem_q[waddr_in] <= written_word(mem_q[waddr_in], wen_in === 1'b1);
      end else begin
        for (int word = 0; word < DEPTH; word++) begin
          if (selectable(word)) mem_q[word] <= written_word(mem_q[word], 1'b0);
        end
      end
    end
  end

  // Read port
  always @(posedge rclk) begin
    if (ren_in !== 1'b0) begin
      if (ren_in !== 1'b1 || $isunknown(raddr_in)) begin
        report("read", ren_in, raddr_in);
        rdata_q <= 'x;
      end else if (wen_in !== 1'b0 && selectable(int'(raddr_in))) begin
        rdata_q <= undefined_word();
      end else begin
        rdata_q <= mem_q[raddr_in];
      end
    end
  end

  assign rdata_out = rdata_q;

endmodule
