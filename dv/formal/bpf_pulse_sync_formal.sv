// Pulse synchronizer between two clocks that run at random rates. Both clocks are made here from
// one harness clock with random enables, so one model serves SymbiYosys and Verilator.

module bpf_pulse_sync_formal (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [31:0] stim_i,
    output logic [31:0] checks_o
);

  localparam int unsigned Spacing = 3;
  localparam int unsigned Latency = 3;

  logic       src_clk_q;
  logic       dst_clk_q;
  logic       src_rise;
  logic       src_fall;
  logic       dst_rise;
  logic       src_pulse_q;
  logic       dst_pulse;

  logic [1:0] since_send_q;
  logic       pending_q;
  logic [2:0] wait_q;
  logic       send;
  logic       receive;

  assign src_rise = stim_i[0] && !src_clk_q;
  assign src_fall = stim_i[0] && src_clk_q;
  assign dst_rise = stim_i[1] && !dst_clk_q;

  // Clocks keep running under reset, as the real ones do, so they have no reset
  always_ff @(posedge clk_i) begin
    src_clk_q <= src_clk_q ^ stim_i[0];
    dst_clk_q <= dst_clk_q ^ stim_i[1];
  end

  // Source pulses change on the falling source edge and keep the required spacing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_pulse_q <= 1'b0;
    end else if (src_fall) begin
      src_pulse_q <= stim_i[2] && since_send_q == 2'(Spacing);
    end
  end

  bpf_pulse_sync u_sync (
      .src_clk_i  (src_clk_q),
      .src_rst_ni (rst_ni),
      .src_pulse_i(src_pulse_q),
      .dst_clk_i  (dst_clk_q),
      .dst_rst_ni (rst_ni),
      .dst_pulse_o(dst_pulse)
  );

  // Pulses in flight and destination clocks spent on the oldest
  assign send = src_rise && src_pulse_q;
  assign receive = dst_rise && dst_pulse;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_send_q <= 2'(Spacing);
      pending_q    <= 1'b0;
      wait_q       <= '0;
    end else begin
      if (send) begin
        since_send_q <= '0;
      end else if (dst_rise && since_send_q != 2'(Spacing)) begin
        since_send_q <= since_send_q + 1'b1;
      end
      pending_q <= send || (pending_q && !receive);
      if (send || receive) begin
        wait_q <= '0;
      end else if (pending_q && dst_rise) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_o <= '0;
    end else if (receive) begin
      checks_o <= checks_o + 1'b1;
    end
  end

  logic unused_stim;
  assign unused_stim = ^stim_i[31:3];

`ifdef FORMAL
  logic started = 1'b0;

  always @(posedge clk_i) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_ni);
  end

  NoPulseInvented :
  assert property (@(posedge clk_i) !rst_ni || !receive || pending_q);
  NoPulseLost :
  assert property (@(posedge clk_i) !rst_ni || !send || !pending_q || receive);
  PulseWithinLatency :
  assert property (@(posedge clk_i)
      !rst_ni || !pending_q || !dst_rise || receive || wait_q < 3'(Latency - 1));
`else
  NoPulseInvented :
  assert property (@(posedge clk_i) disable iff (!rst_ni) receive |-> pending_q);
  NoPulseLost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send && pending_q |-> receive);
  PulseWithinLatency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending_q && dst_rise && wait_q == 3'(Latency - 1) |-> receive);
`endif

endmodule
