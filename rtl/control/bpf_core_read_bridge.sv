// Core side of the four-phase handshake for APB reads of core registers. The address is held
// by the APB side for the whole request, and the read data is held here while the acknowledge
// is high. The bridge is busy from a request until it is idle again, which after an APB reset
// keeps a new request back until the cut one has drained.

`include "bpf_assert.svh"

module bpf_core_read_bridge
  import bpf_reg_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      enable_i,
    input  logic      req_i,
    input  bpf_addr_t addr_i,
    output logic      ack_o,
    output bpf_data_t data_o,
    output logic      busy_o,
    output logic      rd_req_o,
    output bpf_addr_t rd_addr_o,
    input  bpf_data_t rd_data_i,
    input  logic      rd_ack_i
);

  typedef enum logic [1:0] {
    BRIDGE_IDLE,
    BRIDGE_READ,
    BRIDGE_ACK
  } bridge_state_e;

  logic req;

  bpf_sync_2ff #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (req_i),
      .q_o   (req)
  );

  bridge_state_e state_q;
  logic rd_req_q;
  bpf_addr_t rd_addr_q;
  logic ack_q;
  bpf_data_t data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= BRIDGE_IDLE;
      rd_req_q <= 1'b0;
      rd_addr_q <= '0;
      ack_q <= 1'b0;
    end else begin
      rd_req_q <= 1'b0;
      case (state_q)
        BRIDGE_IDLE: begin
          if (req && enable_i) begin
            state_q   <= BRIDGE_READ;
            rd_req_q  <= 1'b1;
            rd_addr_q <= addr_i;
          end
        end
        BRIDGE_READ: begin
          if (rd_ack_i) begin
            state_q <= BRIDGE_ACK;
            ack_q   <= 1'b1;
          end
        end
        default: begin
          if (!req) begin
            state_q <= BRIDGE_IDLE;
            ack_q   <= 1'b0;
          end
        end
      endcase
    end
  end

  // Read data is not reset, so that a core reset right after the acknowledge cannot change it
  // under a read that the APB side is completing
  always_ff @(posedge clk_i) begin
    if (state_q == BRIDGE_READ && rd_ack_i) begin
      data_q <= rd_data_i;
    end
  end

  assign ack_o = ack_q;
  assign data_o = data_q;
  assign busy_o = req || state_q != BRIDGE_IDLE;
  assign rd_req_o = rd_req_q;
  assign rd_addr_o = rd_addr_q;

  `BPF_ASSERT(AckHeldUntilRelease, ack_q && req |=> ack_q, clk_i, rst_ni)
  `BPF_ASSERT(DataStableWhileAck, ack_q && $past(ack_q) |-> $stable(data_q), clk_i, rst_ni)
  `BPF_ASSERT(ReadAckExpected, rd_ack_i |-> state_q == BRIDGE_READ, clk_i, rst_ni)

endmodule
