// Cone test of one candidate against one seed, hit_o four clocks after the inputs. Both
// coordinate differences are clamped at the cone edge before squaring, so the squarers stay
// seven bits wide. signal_o also asks for the tau signal cone, with the limit given on the clock
// of the compare.

`include "bpf_assert.svh"

module bpf_jet_cone
  import bpf_pkg::*;
(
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
  typedef logic [SquareW-1:0] square_t;

  diff_t   deta_q;
  diff_t   deta_neg_q;
  diff_t   dphi_q;
  diff_t   dphi_neg_q;
  abs_t    abs_eta;
  abs_t    abs_phi;
  logic    near_eta;
  logic    near_phi;
  mag_t    mag_phi;
  mag_t    mag_eta_q;
  mag_t    mag_phi_q;
  logic    near_q;
  square_t square_eta_q;
  square_t square_phi_q;
  logic    near_square_q;
  logic    [SumW-1:0] dr2;
  logic    [2:0] valid_q;

  // Differences, both signs at once so that the magnitude is a select
  always_ff @(posedge clk_i) begin
    deta_q     <= diff_t'(eta_a_i) - diff_t'(eta_b_i);
    deta_neg_q <= diff_t'(eta_b_i) - diff_t'(eta_a_i);
    dphi_q     <= diff_t'(phi_a_i) - diff_t'(phi_b_i);
    dphi_neg_q <= diff_t'(phi_b_i) - diff_t'(phi_a_i);
  end

  // Magnitudes and cone edge
  // With both phi values in -720 to 719 the wrapped magnitude is |dphi| or 1440 - |dphi|. Only
  // the low bits of 1440 - |dphi| are formed, because they matter only inside the cone.
  assign abs_eta = deta_q[DiffW-1] ? abs_t'(deta_neg_q) : abs_t'(deta_q);
  assign abs_phi = dphi_q[DiffW-1] ? abs_t'(dphi_neg_q) : abs_t'(dphi_q);
  assign near_eta = abs_eta <= abs_t'(JET_DCOORD_MAX);
  assign near_phi = (abs_phi <= abs_t'(JET_DCOORD_MAX))
      || (abs_phi >= abs_t'(PHI_PERIOD - JET_DCOORD_MAX));
  assign mag_phi = (abs_phi > abs_t'(JET_DCOORD_MAX)) ? mag_t'(PHI_PERIOD) - mag_t'(abs_phi)
      : mag_t'(abs_phi);

  always_ff @(posedge clk_i) begin
    mag_eta_q <= mag_t'(abs_eta);
    mag_phi_q <= mag_phi;
    near_q    <= near_eta && near_phi;
  end

  // Squares
  always_ff @(posedge clk_i) begin
    square_eta_q  <= square_t'(mag_eta_q) * square_t'(mag_eta_q);
    square_phi_q  <= square_t'(mag_phi_q) * square_t'(mag_phi_q);
    near_square_q <= near_q;
  end

  // Sum and radius
  assign dr2 = SumW'(square_eta_q) + SumW'(square_phi_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      hit_o   <= 1'b0;
    end else begin
      valid_q <= {valid_q[1:0], valid_i};
      hit_o   <= valid_q[2] && near_square_q && (dr2 <= SumW'(JET_DR2_MAX));
    end
  end

  // Signal cone
  // signal_dr2_i is taken three clocks after the other inputs, when their sum is formed. A hit
  // already bounds dr2 by 8403, so comparing with the unclamped 16-bit limit gives the clamp.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      signal_o <= 1'b0;
    end else begin
      signal_o <= valid_q[2] && near_square_q && (dr2 <= SumW'(JET_DR2_MAX))
          && (TAU_DR2_W'(dr2) <= signal_dr2_i);
    end
  end

  `BPF_ASSERT_KNOWN(HitKnown, hit_o, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(SignalKnown, signal_o, clk_i, rst_ni)
  `BPF_ASSERT(SignalInCone, signal_o |-> hit_o, clk_i, rst_ni)

endmodule
