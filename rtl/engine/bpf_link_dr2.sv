// Distance of one object pair for the linkers, dr2_o three clocks after the inputs.
// Both coordinate differences are clamped to 31 before squaring, because nothing further than
// the largest link limit of 30 can link, so the squarers stay five bits wide.

`include "bpf_assert.svh"

module bpf_link_dr2
  import bpf_pkg::*;
#(
    parameter int unsigned DR2_W = 11
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 valid_i,
    input  bpf_eta_t             eta_a_i,
    input  bpf_phi_t             phi_a_i,
    input  bpf_eta_t             eta_b_i,
    input  bpf_phi_t             phi_b_i,
    output logic                 valid_o,
    output logic     [DR2_W-1:0] dr2_o
);

  localparam int unsigned DiffW = PHI_W + 1;
  localparam int unsigned MagW = 5;
  localparam int unsigned SquareW = 2 * MagW;
  localparam int unsigned MagOut = LINK_LIMIT_MAX + 1;
  localparam int unsigned Dr2Max = 2 * MagOut * MagOut;

  typedef logic signed [DiffW-1:0] diff_t;
  typedef logic [MagW-1:0] mag_t;

  diff_t               deta_q;
  diff_t               dphi_q;
  mag_t                mag_eta_q;
  mag_t                mag_phi_q;
  logic  [SquareW-1:0] square_eta;
  logic  [SquareW-1:0] square_phi;
  logic  [        2:0] valid_q;

  // The functions set a result rather than return early, because Verilator's coverage does not
  // count an arm that ends in a return.
  function automatic diff_t wrap_phi(diff_t value);
    diff_t wrapped;
    if (value > diff_t'(PHI_MAX)) begin
      wrapped = value - diff_t'(PHI_PERIOD);
    end else if (value < diff_t'(PHI_MIN)) begin
      wrapped = value + diff_t'(PHI_PERIOD);
    end else begin
      wrapped = value;
    end
    return wrapped;
  endfunction

  function automatic mag_t clamp_mag(diff_t value);
    mag_t magnitude;
    if (value > diff_t'(LINK_LIMIT_MAX) || value < -diff_t'(LINK_LIMIT_MAX)) begin
      magnitude = mag_t'(MagOut);
    end else if (value < 0) begin
      magnitude = mag_t'(-value);
    end else begin
      magnitude = mag_t'(value);
    end
    return magnitude;
  endfunction

  // Differences
  always_ff @(posedge clk_i) begin
    deta_q <= diff_t'(eta_a_i) - diff_t'(eta_b_i);
    dphi_q <= diff_t'(phi_a_i) - diff_t'(phi_b_i);
  end

  // Wrap and clamp
  always_ff @(posedge clk_i) begin
    mag_eta_q <= clamp_mag(deta_q);
    mag_phi_q <= clamp_mag(wrap_phi(dphi_q));
  end

  // Squares and sum
  always_comb begin
    square_eta = SquareW'(mag_eta_q) * SquareW'(mag_eta_q);
    square_phi = SquareW'(mag_phi_q) * SquareW'(mag_phi_q);
  end

  always_ff @(posedge clk_i) begin
    dr2_o <= DR2_W'(square_eta) + DR2_W'(square_phi);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], valid_i};
    end
  end

  assign valid_o = valid_q[2];

  if (DR2_W < $clog2(Dr2Max + 1)) begin : g_width_check
    $error("bpf_link_dr2 needs DR2_W of at least %0d", $clog2(Dr2Max + 1));
  end

  `BPF_ASSERT(Dr2InRange, valid_o |-> dr2_o <= DR2_W'(Dr2Max), clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(Dr2Known, valid_o ? dr2_o : '0, clk_i, rst_ni)

endmodule
