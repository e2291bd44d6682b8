// Read handshake between an APB-side requester and the core read bridge, each on its own clock.
// Both clocks are made here from one harness clock with random enables. The requester follows
// the APB side of the register block: it raises the request with its address held, lowers it on
// the synchronized acknowledge and starts again only once that acknowledge has fallen. An APB
// reset withdraws the request at any time and closes the APB side, which the core opens again once
// the bridge is no longer busy.

module bpf_core_read_bridge_formal
  import bpf_reg_pkg::*;
#(
    parameter int unsigned BUSY_LATENCY = 6,
    parameter int unsigned TAKE_LATENCY = 2
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [31:0] stim_i,
    output logic [31:0] checks_o
);

  // Core clocks for a register read, and from the request to its acknowledge and back
  localparam int unsigned ReadLatency = 3;
  localparam int unsigned AckLatency = 7;
  localparam int unsigned ReleaseLatency = 3;
  localparam int unsigned BusyLatency = BUSY_LATENCY;
  // Core clocks after a withdrawal by which the bridge has taken the request, if ever
  localparam int unsigned TakeLatency = TAKE_LATENCY;

  logic apb_clk_q;
  logic core_clk_q;
  logic apb_step;
  logic apb_rise;
  logic core_rise;
  logic core_fall;

  // The request never changes on a rising core edge, because Verilator would let the bridge
  // sample the new value there. So the APB clock and the withdrawal keep off those edges.
  assign core_rise = stim_i[1] && !core_clk_q;
  assign core_fall = stim_i[1] && core_clk_q;
  assign apb_step  = stim_i[0] && !core_rise;
  assign apb_rise  = apb_step && !apb_clk_q;

  // Clocks keep running under reset, as the real ones do, so they have no reset
  always_ff @(posedge clk_i) begin
    apb_clk_q  <= apb_clk_q ^ apb_step;
    core_clk_q <= core_clk_q ^ stim_i[1];
  end

  // Requester on the APB clock
  typedef enum logic [1:0] {
    REQUEST_IDLE,
    REQUEST_WAIT,
    REQUEST_RELEASE,
    REQUEST_CLOSED
  } request_state_e;

  request_state_e       request_q;
  logic                 req_q;
  bpf_addr_t            addr_q;
  logic           [1:0] ack_sync_q;
  logic           [1:0] open_sync_q;
  logic                 open_q;
  logic                 withdraw;
  logic                 ack;
  logic                 busy;
  bpf_data_t            data;
  logic                 done;

  assign done = apb_rise && request_q == REQUEST_WAIT && ack_sync_q[1];
  assign withdraw = stim_i[19:14] == '1 && !core_rise;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q   <= REQUEST_CLOSED;
      req_q       <= 1'b0;
      addr_q      <= '0;
      ack_sync_q  <= '1;
      open_sync_q <= '0;
    end else if (withdraw) begin
      request_q   <= REQUEST_CLOSED;
      req_q       <= 1'b0;
      ack_sync_q  <= '1;
      open_sync_q <= '0;
    end else if (apb_rise) begin
      ack_sync_q  <= {ack_sync_q[0], ack};
      open_sync_q <= {open_sync_q[0], open_q};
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
        REQUEST_RELEASE: begin
          request_q <= REQUEST_IDLE;
        end
        default: begin
          if (open_sync_q[1]) begin
            request_q <= REQUEST_IDLE;
          end
        end
      endcase
    end
  end

  // Core side of the APB reset, as the register block has it. The reset synchronizer releases two
  // core clocks after the withdrawal, and only then may a bridge that is not busy open the APB
  // side. Busy alone would not do, because it does not show a request that is still in the first
  // flop of the synchronizer of the bridge.
  logic [1:0] reset_stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_stage_q <= '0;
      open_q        <= 1'b0;
    end else if (withdraw) begin
      reset_stage_q <= '0;
      open_q        <= 1'b0;
    end else if (core_rise) begin
      reset_stage_q <= {reset_stage_q[0], 1'b1};
      if (reset_stage_q[1] && !busy) begin
        open_q <= 1'b1;
      end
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

  // Register reads of the current request, core clocks spent waiting on the bridge, and core
  // clocks since the request was last high
  logic [3:0] ack_wait_q;
  logic [3:0] release_wait_q;
  logic [3:0] busy_wait_q;
  logic [1:0] low_clocks_q;

  // The request as the synchronizer of the bridge holds it, and a read issued and not yet answered
  logic [1:0] req_line_q;
  logic       read_open_q;
  logic       bridge_active;
  logic       withdrawn_untaken;
  logic       stale_seen_q;

  assign bridge_active = rd_req || read_open_q || ack;
  assign withdrawn_untaken = request_q == REQUEST_CLOSED && low_clocks_q > 2'(TakeLatency) &&
      reads_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q        <= '0;
      ack_wait_q     <= '0;
      release_wait_q <= '0;
      busy_wait_q    <= '0;
      low_clocks_q   <= '0;
      req_line_q     <= '0;
      read_open_q    <= 1'b0;
      stale_seen_q   <= 1'b0;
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
      if (req_q || !busy) begin
        busy_wait_q <= '0;
      end else if (core_rise && busy_wait_q != '1) begin
        busy_wait_q <= busy_wait_q + 1'b1;
      end
      if (req_q) begin
        low_clocks_q <= '0;
      end else if (core_rise && low_clocks_q != '1) begin
        low_clocks_q <= low_clocks_q + 1'b1;
      end
      if (core_rise) begin
        req_line_q <= {req_line_q[0], req_q};
      end
      if (rd_req) begin
        read_open_q <= 1'b1;
      end else if (ack) begin
        read_open_q <= 1'b0;
      end
      if (request_q == REQUEST_CLOSED && ack) begin
        stale_seen_q <= 1'b1;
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
  BusyUntilIdle :
  assert property (@(posedge clk_i) !rst_ni || busy == (req_line_q[1] || bridge_active));
  BusyFallsWithinBound :
  assert property (@(posedge clk_i) !rst_ni || busy_wait_q <= 4'(BusyLatency));
  WithdrawnUntakenUnanswered :
  assert property (@(posedge clk_i) !rst_ni || !withdrawn_untaken || (!rd_req && !ack));

  // A withdrawn request that the bridge took and answered, and a read done after it
  StaleAckSeen :
  cover property (@(posedge clk_i) rst_ni && request_q == REQUEST_CLOSED && ack);
  ReadAfterStaleAckSeen :
  cover property (@(posedge clk_i) rst_ni && done && stale_seen_q);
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
  BusyUntilIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy == (req_line_q[1] || bridge_active));
  BusyFallsWithinBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !req_q && busy |-> busy_wait_q <= 4'(BusyLatency));
  WithdrawnUntakenUnanswered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) withdrawn_untaken |-> !rd_req && !ack);
`endif

endmodule
