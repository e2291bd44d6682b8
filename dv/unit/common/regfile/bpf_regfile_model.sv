// Behavioural model of an ASAP7 fakeregfile macro. Write and read have their own clock, address
// and enable, wmask_in selects the written bits and the read data is registered. The liberty
// view gives no read-during-write behaviour, so we model the read of a word written on the same
// edge as returning the old data, which is what the RAM wrapper promises. An unknown enable, or
// an unknown address on an enabled port, raises an error.

module bpf_regfile_model #(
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

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  initial begin
    bpf_regfile_model_pkg::macro_count++;
    bpf_regfile_model_pkg::macro_bits += WIDTH * DEPTH;
    for (int unsigned word = 0; word < DEPTH; word++) begin
      for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
        mem_q[word][bit_index] = 1'($urandom);
      end
    end
  end

  // Write port
  always @(posedge wclk) begin
    if ($isunknown(wen_in)) begin
      $error("%m: unknown wen_in");
    end else if (wen_in) begin
      if ($isunknown(waddr_in)) begin
        $error("%m: unknown waddr_in on a write");
      end else begin
        mem_q[waddr_in] <= (wdata_in & wmask_in) | (mem_q[waddr_in] & ~wmask_in);
      end
    end
  end

  // Read port
  always @(posedge rclk) begin
    if ($isunknown(ren_in)) begin
      $error("%m: unknown ren_in");
      rdata_q <= 'x;
    end else if (ren_in) begin
      if ($isunknown(raddr_in)) begin
        $error("%m: unknown raddr_in on a read");
        rdata_q <= 'x;
      end else begin
        rdata_q <= mem_q[raddr_in];
      end
    end
  end

  assign rdata_out = rdata_q;

endmodule
