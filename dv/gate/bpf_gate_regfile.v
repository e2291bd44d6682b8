// Register-file macro models for gate-level simulation in Icarus

// Same ports and timing as the behavioural model of the unit tests, but every word and the read
// register start at X, as a real macro does at power-on, or at zero with +gate_ram_zero. An
// unknown write enable turns into X every bit it might change, and an unknown address does so in
// every word that its known bits can select. The first few unknown enables and addresses of each
// instance are printed, because a scrubber that reads a word still at X decides its write-back
// on X.
module bpf_gate_regfile #(
    parameter WIDTH = 64,
    parameter DEPTH = 128,
    parameter ADDR_WIDTH = 7
) (
    input                   wclk,
    input                   wen_in,
    input  [ADDR_WIDTH-1:0] waddr_in,
    input  [     WIDTH-1:0] wdata_in,
    input  [     WIDTH-1:0] wmask_in,
    input                   rclk,
    input                   ren_in,
    input  [ADDR_WIDTH-1:0] raddr_in,
    output [     WIDTH-1:0] rdata_out
);

  reg [WIDTH-1:0] mem_q[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;
  reg [WIDTH-1:0] merged;
  integer unknown_ports = 0;
  integer word;
  integer bit_index;
  reg selectable;

  task automatic write_word(input integer index, input exact);
    begin
      merged = (wdata_in & wmask_in) | (mem_q[index] & ~wmask_in);
      if (exact) mem_q[index] <= merged;
      else begin
        merged = merged ^ mem_q[index];
        mem_q[index] <= (mem_q[index] & ~merged) | ({WIDTH{1'bx}} & merged);
      end
    end
  endtask

  initial begin
    if ($test$plusargs("gate_ram_zero")) begin
      for (word = 0; word < DEPTH; word = word + 1) mem_q[word] = {WIDTH{1'b0}};
    end
  end

  // Write port
  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if (wen_in !== 1'b1 || ^waddr_in === 1'bx) begin
        unknown_ports = unknown_ports + 1;
        if (unknown_ports <= 3) begin
          $display("gate: %m: write with wen_in %b waddr_in %b at %0t", wen_in, waddr_in, $time);
        end
      end
      if (^waddr_in !== 1'bx) write_word(waddr_in, wen_in === 1'b1);
      else begin
        for (word = 0; word < DEPTH; word = word + 1) begin
          selectable = 1'b1;
          for (bit_index = 0; bit_index < ADDR_WIDTH; bit_index = bit_index + 1) begin
            if (waddr_in[bit_index] !== 1'bx && waddr_in[bit_index] !== word[bit_index]) begin
              selectable = 1'b0;
            end
          end
          if (selectable) write_word(word, 1'b0);
        end
      end
    end
  end

  // Read port
  always @(posedge rclk) begin
    if (ren_in !== 1'b0) begin
      if (ren_in !== 1'b1 || ^raddr_in === 1'bx) begin
        unknown_ports = unknown_ports + 1;
        if (unknown_ports <= 3) begin
          $display("gate: %m: read with ren_in %b raddr_in %b at %0t", ren_in, raddr_in, $time);
        end
        rdata_q <= {WIDTH{1'bx}};
      end else rdata_q <= mem_q[raddr_in];
    end
  end

  assign rdata_out = rdata_q;

endmodule

module fakeregfile_32x46 (
    input         wclk,
    input         wen_in,
    input  [ 4:0] waddr_in,
    input  [45:0] wdata_in,
    input  [45:0] wmask_in,
    input         rclk,
    input         ren_in,
    input  [ 4:0] raddr_in,
    output [45:0] rdata_out
);

  bpf_gate_regfile #(
      .WIDTH(46),
      .DEPTH(32),
      .ADDR_WIDTH(5)
  ) u_model (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );

endmodule

module fakeregfile_64x64 (
    input         wclk,
    input         wen_in,
    input  [ 5:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in,
    input         rclk,
    input         ren_in,
    input  [ 5:0] raddr_in,
    output [63:0] rdata_out
);

  bpf_gate_regfile #(
      .WIDTH(64),
      .DEPTH(64),
      .ADDR_WIDTH(6)
  ) u_model (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );

endmodule

module fakeregfile_128x64 (
    input         wclk,
    input         wen_in,
    input  [ 6:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in,
    input         rclk,
    input         ren_in,
    input  [ 6:0] raddr_in,
    output [63:0] rdata_out
);

  bpf_gate_regfile #(
      .WIDTH(64),
      .DEPTH(128),
      .ADDR_WIDTH(7)
  ) u_model (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );

endmodule
