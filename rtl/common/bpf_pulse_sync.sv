// Single-pulse transfer between clock domains.
// A source pulse flips a toggle flop, the level crosses through bpf_sync_2ff and the destination
// turns every change of the synchronized level back into a one-clock pulse. Source pulses must be
// spaced by at least three destination clocks, otherwise two of them merge into one.

`include "bpf_assert.svh"

module bpf_pulse_sync (
    input  logic src_clk_i,
    input  logic src_rst_ni,
    input  logic src_pulse_i,
    input  logic dst_clk_i,
    input  logic dst_rst_ni,
    output logic dst_pulse_o
);

  logic src_toggle_q;
  logic dst_toggle;
  logic dst_toggle_q;

  // Source toggle
  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_toggle_q <= 1'b0;
    end else if (src_pulse_i) begin
      src_toggle_q <= ~src_toggle_q;
    end
  end

  bpf_sync_2ff #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_toggle_q),
      .q_o   (dst_toggle)
  );

  // Destination edge detect
  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_toggle_q <= 1'b0;
    end else begin
      dst_toggle_q <= dst_toggle;
    end
  end

  assign dst_pulse_o = dst_toggle ^ dst_toggle_q;

  `BPF_ASSERT_KNOWN(SrcPulseKnown, src_pulse_i, src_clk_i, src_rst_ni)
  `BPF_ASSERT(DstPulseSingle, dst_pulse_o |=> !dst_pulse_o, dst_clk_i, dst_rst_ni)

endmodule
