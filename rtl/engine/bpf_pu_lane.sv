// One pair lane of the pile-up weighting: the term ((R x V) >> 10) << (c - b + 15) of one track
// against the neutral on the broadcast bus, zero when the track is no neighbour. The inverse V
// comes from one read of the T table, value and slope in one word, and the product is shifted
// into place in the stage that forms it. A new neutral can enter every clock.

`include "bpf_assert.svh"

module bpf_pu_lane
  import bpf_pkg::*;
  import bpf_pu_tables_pkg::*;
#(
    parameter int unsigned MANTISSA_W = 13,
    parameter int unsigned LENGTH_W   = 5,
    parameter int unsigned TERM_W     = PU_SUM_W - $clog2(CAP_TRACK)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      neutral_valid_i,
    input  bpf_eta_t                  neutral_eta_i,
    input  bpf_phi_t                  neutral_phi_i,
    input  bpf_eta_t                  track_eta_i,
    input  bpf_phi_t                  track_phi_i,
    input  logic                      track_neighbour_i,
    input  logic     [MANTISSA_W-1:0] track_mantissa_i,
    input  logic     [  LENGTH_W-1:0] track_length_i,
    output logic                      term_valid_o,
    output logic     [    TERM_W-1:0] term_o
);

  localparam int unsigned Stages = 4;
  localparam int unsigned DiffW = ETA_W + 1;
  localparam int unsigned NearW = 8;
  localparam int unsigned Dr2W = 15;
  localparam int unsigned DistW = 14;
  localparam int unsigned LengthW = 4;
  localparam int unsigned FractionW = 7;
  localparam int unsigned StepW = T_SLOPE_W + FractionW;
  localparam int unsigned InverseW = T_VALUE_W + 1;
  localparam int unsigned ProductW = MANTISSA_W + InverseW;
  localparam int unsigned ProductDrop = 10;
  localparam int unsigned ShiftW = 6;

  logic        [ Stages:1] valid_q;

  // Differences and window
  logic                    window_q;
  logic signed [NearW-1:0] eta_diff_q;
  logic signed [NearW-1:0] phi_diff_q;

  function automatic logic in_window(logic signed [DiffW-1:0] diff, int signed centre);
    return diff <= signed'(DiffW'(centre + PU_DCOORD_MAX)) &&
        diff >= signed'(DiffW'(centre - PU_DCOORD_MAX));
  endfunction

  // A phi difference is in the window when it lies within the window of 0 or of a full turn
  // either side. Only the low bits of a difference inside the window are kept, so the full turn
  // is taken off those bits alone.
  always_ff @(posedge clk_i) begin
    logic signed [DiffW-1:0] eta_diff;
    logic signed [DiffW-1:0] phi_raw;
    logic                    phi_above;
    logic                    phi_below;

    eta_diff  = DiffW'(neutral_eta_i) - DiffW'(track_eta_i);
    phi_raw   = DiffW'(neutral_phi_i) - DiffW'(track_phi_i);
    phi_above = in_window(phi_raw, PHI_PERIOD);
    phi_below = in_window(phi_raw, -PHI_PERIOD);
    window_q   <= in_window(eta_diff, 0) && (in_window(phi_raw, 0) || phi_above || phi_below);
    eta_diff_q <= eta_diff[NearW-1:0];
    if (phi_above) begin
      phi_diff_q <= phi_raw[NearW-1:0] - NearW'(PHI_PERIOD);
    end else if (phi_below) begin
      phi_diff_q <= phi_raw[NearW-1:0] + NearW'(PHI_PERIOD);
    end else begin
      phi_diff_q <= phi_raw[NearW-1:0];
    end
  end

  // Distance and neighbour decision

  // Sum of the squares of the two differences inside the window, written as a sum of bit
  // products so that each cross product appears once and both squares share one adder tree. A
  // negative difference is squared through its one's complement y as y^2 + 2y + 1.
  function automatic logic [Dr2W-1:0] distance(logic signed [NearW-1:0] eta_diff,
                                               logic signed [NearW-1:0] phi_diff);
    logic [Dr2W-1:0] sum;

    sum = '0;
    for (int unsigned axis = 0; axis < 2; axis++) begin
      logic             negative;
      logic [NearW-2:0] magnitude;

      negative = axis == 0 ? eta_diff[NearW-1] : phi_diff[NearW-1];
      magnitude = (axis == 0 ? eta_diff[NearW-2:0] : phi_diff[NearW-2:0]) ^ {(NearW - 1){negative}};
      sum = sum + Dr2W'(negative);
      for (int unsigned low = 0; low < NearW - 1; low++) begin
        sum = sum + (Dr2W'(magnitude[low]) << (2 * low));
        sum = sum + (Dr2W'(magnitude[low] & negative) << (low + 1));
        for (int unsigned high = low + 1; high < NearW - 1; high++) begin
          sum = sum + (Dr2W'(magnitude[low] & magnitude[high]) << (low + high + 1));
        end
      end
    end
    return sum;
  endfunction

  logic             near_q;
  logic [DistW-1:0] dist_q;

  // The top bit of R is clear only for p = 0, whose term is zero
  always_ff @(posedge clk_i) begin
    logic [Dr2W-1:0] dr2;

    dr2 = distance(eta_diff_q, phi_diff_q);
    near_q <= window_q && track_neighbour_i && track_mantissa_i[MANTISSA_W-1] &&
        dr2 <= Dr2W'(PU_DR2_MAX);
    dist_q <= dr2[DistW-1:0];
  end

  // Normalization, table read and interpolation
  logic                 near_inverse_q;
  logic [T_VALUE_W-1:0] inverse_q;
  logic [   ShiftW-1:0] shift_q;

  always_ff @(posedge clk_i) begin
    logic [  DistW-1:0] floored;
    logic [LengthW-1:0] length;
    logic [  DistW-2:0] fraction;
    logic [T_WIDTH-1:0] word;
    logic [  StepW-1:0] step;

    floored = (dist_q < DistW'(PU_DR2_MIN)) ? DistW'(PU_DR2_MIN) : dist_q;
    length  = LengthW'($clog2(PU_DR2_MIN) + 1);
    for (int unsigned position = $clog2(PU_DR2_MIN) + 1; position < DistW; position++) begin
      if (floored[position]) length = LengthW'(position + 1);
    end
    fraction = (DistW - 1)'(floored << (LengthW'(DistW) - length));
    word = T_TABLE[fraction[DistW-2:FractionW]];
    step = StepW'(word[T_SLOPE_W-1:0]) * StepW'(fraction[FractionW-1:0]);

    near_inverse_q <= near_q;
    inverse_q      <= word[T_WIDTH-1:T_SLOPE_W] - T_VALUE_W'(step >> FractionW);
    shift_q        <= ShiftW'(track_length_i) + ShiftW'(15 - 2) - ShiftW'(length);
  end

  // Product R x V and the shift into place. Both operands have their top bit set, so only the
  // bits below it are carried. The shift c - b + 15 is at least two, so shift_q holds it less two
  // and the two low bits of the term are zero.
  always_ff @(posedge clk_i) begin
    logic [ProductW-ProductDrop-1:0] product;

    product = (ProductW - ProductDrop)'((ProductW'({1'b1, track_mantissa_i[MANTISSA_W-2:0]}) *
                                         ProductW'({1'b1, inverse_q})) >> ProductDrop);
    if (near_inverse_q) begin
      term_o <= TERM_W'({(TERM_W - 2)'(product) << shift_q, 2'b00});
    end else begin
      term_o <= '0;
    end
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
  `BPF_ASSERT(InverseInRange, valid_q[3] && near_inverse_q |-> inverse_q != '0, clk_i, rst_ni)
  `BPF_ASSERT(ShiftInRange, valid_q[3] && near_inverse_q |-> shift_q <= ShiftW'(32), clk_i, rst_ni)
  `BPF_ASSERT(MantissaNormal, valid_q[3] && near_inverse_q |-> track_mantissa_i[MANTISSA_W-1],
              clk_i, rst_ni)

endmodule
