// One pair lane of the pile-up weighting: the term P2 x V << (14 - b) of one track against the
// neutral on the broadcast bus, zero when the track is no neighbour. The inverse 1/d comes from
// the T table with linear interpolation, and the 24 x 19 bit product is split into 16-bit
// partial products over three stages. A new neutral can enter every clock.

`include "bpf_assert.svh"

module bpf_pu_lane
  import bpf_pkg::*;
  import bpf_pu_tables_pkg::*;
#(
    parameter int unsigned P2_W   = 2 * $clog2(PU_PT_SAT + 1),
    parameter int unsigned TERM_W = PU_SUM_W - $clog2(CAP_TRACK)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  neutral_valid_i,
    input  bpf_eta_t              neutral_eta_i,
    input  bpf_phi_t              neutral_phi_i,
    input  bpf_eta_t              track_eta_i,
    input  bpf_phi_t              track_phi_i,
    input  logic                  track_kept_i,
    input  logic     [  P2_W-1:0] track_p2_i,
    output logic                  term_valid_o,
    output logic     [TERM_W-1:0] term_o
);

  localparam int unsigned Stages = 10;
  localparam int unsigned DiffW = ETA_W + 1;
  localparam int unsigned SquareW = 14;
  localparam int unsigned Dr2W = SquareW + 1;
  localparam int unsigned DistW = 14;
  localparam int unsigned ShiftW = 4;
  localparam int unsigned ProductW = 42;
  localparam int signed PhiHalfTurn = PHI_PERIOD / 2;

  logic [Stages:1] valid_q;

  // Differences
  logic signed [DiffW-1:0] eta_diff_q;
  logic signed [DiffW-1:0] phi_diff_q;

  always_ff @(posedge clk_i) begin
    logic signed [DiffW-1:0] phi_raw;

    eta_diff_q <= DiffW'(neutral_eta_i) - DiffW'(track_eta_i);
    phi_raw = DiffW'(neutral_phi_i) - DiffW'(track_phi_i);
    if (phi_raw >= DiffW'(PhiHalfTurn)) begin
      phi_diff_q <= phi_raw - DiffW'(PHI_PERIOD);
    end else if (phi_raw < -DiffW'(PhiHalfTurn)) begin
      phi_diff_q <= phi_raw + DiffW'(PHI_PERIOD);
    end else begin
      phi_diff_q <= phi_raw;
    end
  end

  // Window and squares
  logic               window_q;
  logic [SquareW-1:0] eta_square_q;
  logic [SquareW-1:0] phi_square_q;

  function automatic logic in_window(logic signed [DiffW-1:0] diff);
    return diff <= signed'(DiffW'(PU_DCOORD_MAX)) && diff >= -signed'(DiffW'(PU_DCOORD_MAX));
  endfunction

  // Inside the window both differences fit eight signed bits, so the squares are 8 x 8
  function automatic logic [SquareW-1:0] square(logic signed [7:0] diff);
    return SquareW'(diff * diff);
  endfunction

  always_ff @(posedge clk_i) begin
    window_q     <= in_window(eta_diff_q) && in_window(phi_diff_q);
    eta_square_q <= square(eta_diff_q[7:0]);
    phi_square_q <= square(phi_diff_q[7:0]);
  end

  // Distance and neighbour decision
  logic             near_q;
  logic [DistW-1:0] dist_q;

  always_ff @(posedge clk_i) begin
    logic [Dr2W-1:0] dr2;

    dr2 = Dr2W'(eta_square_q) + Dr2W'(phi_square_q);
    near_q <= window_q && track_kept_i && dr2 <= Dr2W'(PU_DR2_MAX);
    dist_q <= (dr2 < Dr2W'(PU_DR2_MIN)) ? DistW'(PU_DR2_MIN) : dr2[DistW-1:0];
  end

  // Normalization and table read
  logic               near_table_q;
  logic [T_WIDTH-1:0] inverse_lo_q;
  logic [T_WIDTH-1:0] inverse_hi_q;
  logic [        4:0] fraction_q;
  logic [ ShiftW-1:0] shift_q;

  always_ff @(posedge clk_i) begin
    logic [ 3:0] length;
    logic [11:0] mantissa;
    logic [ 6:0] index;

    length = 4'd5;
    for (int unsigned position = 5; position < DistW; position++) begin
      if (dist_q[position]) length = 4'(position + 1);
    end
    if (length == 4'd14) begin
      mantissa = 12'(dist_q >> 1);
    end else begin
      mantissa = 12'(dist_q << (4'd13 - length));
    end
    index = mantissa[11:5];

    near_table_q <= near_q;
    inverse_lo_q <= T_TABLE[index];
    inverse_hi_q <= T_TABLE[8'(index)+8'd1];
    fraction_q   <= mantissa[4:0];
    shift_q      <= 4'd14 - length;
  end

  // Interpolation
  localparam int unsigned StepW = T_WIDTH + 5;

  logic               near_step_q;
  logic [T_WIDTH-1:0] inverse_base_q;
  logic [  StepW-1:0] step_q;
  logic [ ShiftW-1:0] shift_step_q;
  logic               near_inverse_q;
  logic [T_WIDTH-1:0] inverse_q;
  logic [ ShiftW-1:0] shift_inverse_q;

  always_ff @(posedge clk_i) begin
    near_step_q     <= near_table_q;
    inverse_base_q  <= inverse_lo_q;
    step_q          <= StepW'(inverse_lo_q - inverse_hi_q) * StepW'(fraction_q);
    shift_step_q    <= shift_q;

    near_inverse_q  <= near_step_q;
    inverse_q       <= inverse_base_q - T_WIDTH'(step_q >> 5);
    shift_inverse_q <= shift_step_q;
  end

  // Product P2 x V in partial products of at most 16 x 16 bits
  logic              near_partial_q;
  logic [      31:0] partial_ll_q;
  logic [      18:0] partial_lh_q;
  logic [      23:0] partial_hl_q;
  logic [      10:0] partial_hh_q;
  logic [ShiftW-1:0] shift_partial_q;

  always_ff @(posedge clk_i) begin
    near_partial_q  <= near_inverse_q;
    partial_ll_q    <= 32'(track_p2_i[15:0]) * 32'(inverse_q[15:0]);
    partial_lh_q    <= 19'(track_p2_i[15:0]) * 19'(inverse_q[18:16]);
    partial_hl_q    <= 24'(track_p2_i[23:16]) * 24'(inverse_q[15:0]);
    partial_hh_q    <= 11'(track_p2_i[23:16]) * 11'(inverse_q[18:16]);
    shift_partial_q <= shift_inverse_q;
  end

  logic                near_cross_q;
  logic [ProductW-1:0] outer_q;
  logic [        24:0] cross_q;
  logic [  ShiftW-1:0] shift_cross_q;
  logic                near_product_q;
  logic [ProductW-1:0] product_q;
  logic [  ShiftW-1:0] shift_product_q;

  always_ff @(posedge clk_i) begin
    near_cross_q    <= near_partial_q;
    outer_q         <= ProductW'({partial_hh_q, partial_ll_q});
    cross_q         <= 25'(partial_lh_q) + 25'(partial_hl_q);
    shift_cross_q   <= shift_partial_q;

    near_product_q  <= near_cross_q;
    product_q       <= outer_q + (ProductW'(cross_q) << 16);
    shift_product_q <= shift_cross_q;
  end

  // Scaled term
  always_ff @(posedge clk_i) begin
    term_o <= near_product_q ? (TERM_W'(product_q) << shift_product_q) : '0;
  end

  // Stage valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], neutral_valid_i};
    end
  end

  assign term_valid_o = valid_q[Stages];

  `BPF_ASSERT(TermKnown, term_valid_o |-> !$isunknown(term_o), clk_i, rst_ni)
  `BPF_ASSERT(InverseMonotonic, valid_q[4] |-> inverse_lo_q >= inverse_hi_q, clk_i, rst_ni)
  `BPF_ASSERT(ShiftInRange, valid_q[4] && near_table_q |-> shift_q <= 4'd9, clk_i, rst_ni)

endmodule
