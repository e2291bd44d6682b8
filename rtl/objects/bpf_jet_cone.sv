// Cone test of one candidate against one seed. The coordinate distances are clamped at the cone
// edge, and hit_o follows one clock after the inputs from a table that gives the largest |dphi|
// in the cone for each |deta|, so no squares are formed. With SIGNAL set the test takes a second
// clock to square the distances, and signal_o also asks for the tau signal cone with the limit
// given on that clock.

`include "bpf_assert.svh"

module bpf_jet_cone
  import bpf_pkg::*;
#(
    parameter bit SIGNAL = 1'b0
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     valid_i,
    input  bpf_eta_t                 eta_a_i,
    input  bpf_phi_t                 phi_a_i,
    input  bpf_eta_t                 eta_b_i,
    input  bpf_phi_t                 phi_b_i,
    input  logic     [TAU_DR2_W-1:0] signal_dr2_i,
    output logic                     hit_o,
    output logic                     signal_o
);

  localparam int unsigned DiffW = PHI_W + 1;
  localparam int unsigned MagW = $clog2(JET_DCOORD_MAX + 1);
  localparam int unsigned SquareW = 2 * MagW;
  localparam int unsigned SumW = SquareW + 1;

  typedef logic signed [DiffW-1:0] diff_t;
  typedef logic [DiffW-1:0] abs_t;
  typedef logic [MagW-1:0] mag_t;
  typedef mag_t [2**MagW-1:0] limit_table_t;

  // Largest m with m^2 + e^2 <= JET_DR2_MAX for every e up to the edge. Entries past the edge are
  // never read with a near candidate.
  function automatic limit_table_t cone_limits();
    limit_table_t limits;

    limits = '0;
    for (int unsigned e = 0; e <= JET_DCOORD_MAX; e++) begin
      for (int unsigned m = 0; m <= JET_DCOORD_MAX; m++) begin
        if (m * m + e * e <= JET_DR2_MAX) begin
          limits[e] = mag_t'(m);
        end
      end
    end
    return limits;
  endfunction

  localparam limit_table_t Limit = cone_limits();

  // Differences and magnitudes
  // Both signs of each difference are formed side by side, so the magnitude is a select and not
  // a negation behind the subtractor. With both phi values in -720 to 719 the wrapped magnitude
  // is |dphi| or 1440 - |dphi|, and only the low bits of the second are formed, because they
  // matter only inside the cone.
  diff_t deta;
  diff_t deta_neg;
  diff_t dphi;
  diff_t dphi_neg;
  abs_t  abs_eta;
  abs_t  abs_phi;
  logic  near;
  mag_t  mag_eta;
  mag_t  mag_phi;

  assign deta = diff_t'(eta_a_i) - diff_t'(eta_b_i);
  assign deta_neg = diff_t'(eta_b_i) - diff_t'(eta_a_i);
  assign dphi = diff_t'(phi_a_i) - diff_t'(phi_b_i);
  assign dphi_neg = diff_t'(phi_b_i) - diff_t'(phi_a_i);

  assign abs_eta = deta[DiffW-1] ? abs_t'(deta_neg) : abs_t'(deta);
  assign abs_phi = dphi[DiffW-1] ? abs_t'(dphi_neg) : abs_t'(dphi);
  assign near = (abs_eta <= abs_t'(JET_DCOORD_MAX))
      && ((abs_phi <= abs_t'(JET_DCOORD_MAX)) || (abs_phi >= abs_t'(PHI_PERIOD - JET_DCOORD_MAX)));
  assign mag_eta = mag_t'(abs_eta);
  assign mag_phi = (abs_phi > abs_t'(JET_DCOORD_MAX)) ? mag_t'(PHI_PERIOD) - mag_t'(abs_phi)
      : mag_t'(abs_phi);

  if (!SIGNAL) begin : g_hit
    // Jet cone from the table
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hit_o <= 1'b0;
      end else begin
        hit_o <= valid_i && near && (mag_phi <= Limit[mag_eta]);
      end
    end

    assign signal_o = 1'b0;

    logic unused_signal;
    assign unused_signal = ^signal_dr2_i;
  end else begin : g_signal
    // Magnitudes
    logic valid_q;
    logic near_q;
    mag_t mag_eta_q;
    mag_t mag_phi_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= valid_i;
      end
    end

    always_ff @(posedge clk_i) begin
      near_q    <= near;
      mag_eta_q <= mag_eta;
      mag_phi_q <= mag_phi;
    end

    // Radius and both compares
    // A hit already bounds dr2 by 8403, so comparing with the unclamped 16-bit limit gives the
    // clamp of the signal cone.
    logic [SumW-1:0] dr2;
    logic            in_cone;

    assign dr2 = SumW'(SquareW'(mag_eta_q) * SquareW'(mag_eta_q))
        + SumW'(SquareW'(mag_phi_q) * SquareW'(mag_phi_q));
    assign in_cone = valid_q && near_q && (dr2 <= SumW'(JET_DR2_MAX));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hit_o    <= 1'b0;
        signal_o <= 1'b0;
      end else begin
        hit_o    <= in_cone;
        signal_o <= in_cone && (TAU_DR2_W'(dr2) <= signal_dr2_i);
      end
    end
  end

  `BPF_ASSERT_KNOWN(HitKnown, hit_o, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(SignalKnown, signal_o, clk_i, rst_ni)
  `BPF_ASSERT(SignalInCone, signal_o |-> hit_o, clk_i, rst_ni)

endmodule
