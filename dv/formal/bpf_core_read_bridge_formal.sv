// Read handshake between an APB-side requester and the core read bridge, each on its own clock.
// Both clocks are made here from one harness clock with random enables. The requester follows
// the APB side of the register block: it raises the request with its address held, lowers it on
// the synchronized acknowledge and starts again only once that acknowledge has fallen.

module bpf_core_read_bridge_formal
  import bpf_reg_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [31:0] stim_i,
    output logic [31:0] checks_o
);

  // Core clocks for a register read, and from the request to its acknowledge and back
  localparam int unsigned ReadLatency = 3;
  localparam int unsigned AckLatency = 7;
  localparam int unsigned ReleaseLatency = 3;

  logic apb_clk_q;
  logic core_clk_q;
  logic apb_rise;
  logic core_rise;
  logic core_fall;

  assign apb_rise  = stim_i[0] && !apb_clk_q;
  assign core_rise = stim_i[1] && !core_clk_q;
  assign core_fall = stim_i[1] && core_clk_q;

  // Clocks keep running under reset, as the real ones do, so they have no reset
  always_ff @(posedge clk_i) begin
    apb_clk_q  <= apb_clk_q ^ stim_i[0];
    core_clk_q <= core_clk_q ^ stim_i[1];
  end

  // Requester on the APB clock
  typedef enum logic [1:0] {
    REQUEST_IDLE,
    REQUEST_WAIT,
    REQUEST_RELEASE
  } request_state_e;

  request_state_e       request_q;
  logic                 req_q;
  bpf_addr_t            addr_q;
  logic           [1:0] ack_sync_q;
  logic                 ack;
  bpf_data_t            data;
  logic                 done;

  assign done = apb_rise && request_q == REQUEST_WAIT && ack_sync_q[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q  <= REQUEST_IDLE;
      req_q      <= 1'b0;
      addr_q     <= '0;
      ack_sync_q <= '0;
    end else if (apb_rise) begin
      ack_sync_q <= {ack_sync_q[0], ack};
      case (request_q)
        REQUEST_IDLE: begin
          if (stim_i[2] && !ack_sync_q[1]) begin
            request_q <= REQUEST_WAIT;
            req_q     <= 1'b1;
            addr_q    <= bpf_addr_t'(stim_i[31:20]);
          end
        end
        REQUEST_WAIT: begin
          if (ack_sync_q[1]) begin
            request_q <= REQUEST_RELEASE;
            req_q     <= 1'b0;
          end
        end
        default: begin
          request_q <= REQUEST_IDLE;
        end
      endcase
    end
  end

  // Register read on the falling core edge, answered within ReadLatency clocks. The answer must not
  // change on the rising edge that the bridge samples, because Verilator would let the bridge see
  // the new value there.
  logic            rd_req;
  bpf_addr_t       rd_addr;
  logic            rd_pending_q;
  logic      [1:0] rd_wait_q;
  logic            rd_ack_q;
  bpf_data_t       rd_data_q;
  bpf_data_t       expect_data_q;
  logic      [1:0] reads_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pending_q  <= 1'b0;
      rd_wait_q     <= '0;
      rd_ack_q      <= 1'b0;
      rd_data_q     <= '0;
      expect_data_q <= '0;
    end else if (core_fall) begin
      rd_ack_q <= 1'b0;
      if (rd_req) begin
        rd_pending_q <= 1'b1;
        rd_wait_q    <= '0;
      end else if (rd_pending_q && (stim_i[3] || rd_wait_q == 2'(ReadLatency - 1))) begin
        rd_pending_q  <= 1'b0;
        rd_ack_q      <= 1'b1;
        rd_data_q     <= {stim_i[19:4], stim_i[19:4]};
        expect_data_q <= {stim_i[19:4], stim_i[19:4]};
      end else if (rd_pending_q) begin
        rd_wait_q <= rd_wait_q + 1'b1;
      end
    end
  end

  logic busy;

  bpf_core_read_bridge u_bridge (
      .clk_i    (core_clk_q),
      .rst_ni   (rst_ni),
      .enable_i (1'b1),
      .req_i    (req_q),
      .addr_i   (addr_q),
      .ack_o    (ack),
      .data_o   (data),
      .busy_o   (busy),
      .rd_req_o (rd_req),
      .rd_addr_o(rd_addr),
      .rd_data_i(rd_data_q),
      .rd_ack_i (rd_ack_q)
  );

  // Register reads of the current request, and core clocks spent waiting on the bridge
  logic [3:0] ack_wait_q;
  logic [3:0] release_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q        <= '0;
      ack_wait_q     <= '0;
      release_wait_q <= '0;
    end else begin
      if (apb_rise && request_q == REQUEST_IDLE) begin
        reads_q <= '0;
      end else if (core_rise && rd_req && reads_q != '1) begin
        reads_q <= reads_q + 1'b1;
      end
      if (!req_q || ack) begin
        ack_wait_q <= '0;
      end else if (core_rise && ack_wait_q != '1) begin
        ack_wait_q <= ack_wait_q + 1'b1;
      end
      if (req_q || !ack) begin
        release_wait_q <= '0;
      end else if (core_rise && release_wait_q != '1) begin
        release_wait_q <= release_wait_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_o <= '0;
    end else if (done) begin
      checks_o <= checks_o + 1'b1;
    end
  end

  logic unused;
  assign unused = busy;

`ifdef FORMAL
  logic started = 1'b0;

  always @(posedge clk_i) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_ni);
  end

  ReadOnce :
  assert property (@(posedge clk_i) !rst_ni || reads_q <= 2'd1);
  ReadAddress :
  assert property (@(posedge clk_i) !rst_ni || !rd_req || rd_addr == addr_q);
  AckCarriesRead :
  assert property (@(posedge clk_i) !rst_ni || !done || (reads_q == 2'd1 && data == expect_data_q));
  AckWithinBound :
  assert property (@(posedge clk_i) !rst_ni || ack_wait_q <= 4'(AckLatency));
  ReleaseWithinBound :
  assert property (@(posedge clk_i) !rst_ni || release_wait_q <= 4'(ReleaseLatency));
`else
  ReadOnce :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_rise && rd_req |-> reads_q == '0);
  ReadAddress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req |-> rd_addr == addr_q);
  AckCarriesRead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done |-> reads_q == 2'd1 && data == expect_data_q);
  AckWithinBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_q && !ack |-> ack_wait_q <= 4'(AckLatency));
  ReleaseWithinBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !req_q && ack |-> release_wait_q <= 4'(ReleaseLatency));
`endif

endmodule
