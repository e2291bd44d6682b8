// Vectoring CORDIC that turns the event's sums into the missing transverse energy and its
// direction. The first clock scales the negated sums down by 2^8 and rotates them by half a turn
// when x would be negative, and one iteration stage then runs the sixteen iterations on
// consecutive clocks, with shifts and angles picked by the iteration count. Two gain stages
// follow, then a last stage that saturates, wraps the direction and forces the zero vector to 0.
// The result leaves 20 clocks after valid_i and stays until the next vector has started.

`include "bpf_assert.svh"

module bpf_object_cordic
  import bpf_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              valid_i,
    input  logic signed       [MET_SUM_W-1:0] sum_x_i,
    input  logic signed       [MET_SUM_W-1:0] sum_y_i,
    output logic                              valid_o,
    output bpf_pkg::bpf_pt_t                  met_o,
    output bpf_pkg::bpf_phi_t                 met_phi_o
);

  import bpf_trig_table_pkg::*;

  localparam int unsigned Stages = CORDIC_ITERATIONS + 1;
  localparam int unsigned IterationW = $clog2(CORDIC_ITERATIONS);
  localparam int unsigned XW = CORDIC_X_W;
  localparam int unsigned ZW = CORDIC_Z_W;
  localparam int unsigned ScaledW = MET_SUM_W - MET_SHIFT;
  localparam int unsigned DirectionW = ZW - 16;
  localparam int unsigned LowW = 16;
  localparam int unsigned HighW = MET_SAT_BIT - LowW;
  localparam int unsigned GainW = 16;
  localparam int unsigned LowProductW = LowW + GainW;
  localparam int unsigned HighProductW = HighW + GainW;
  localparam int unsigned ProductW = MET_SAT_BIT + GainW;
  localparam int unsigned Latency = Stages + 3;
  localparam logic [ProductW-1:0] MetRound = ProductW'(1) << (MET_ROUND_SHIFT - 1);
  localparam logic signed [ZW-1:0] DirectionRound = ZW'(1) << 15;
  localparam bpf_pt_t MetMax = '1;

  typedef logic signed [MET_SUM_W-1:0] sum_t;
  typedef logic signed [XW-1:0] coord_t;
  typedef logic signed [ZW-1:0] angle_t;
  typedef logic signed [DirectionW-1:0] direction_t;

  // Control pipeline
  logic [Latency-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[Latency-1];

  // Scaling and pre-rotation
  // x = (-SX) >> 8 is negative exactly when SX > 0. Negating it then gives (SX + 255) >> 8, so
  // both cases are one add of SX or ~SX and a small constant, and so is y.
  logic turn;
  sum_t operand_x;
  sum_t operand_y;
  sum_t bias;
  sum_t biased_x;
  sum_t biased_y;

  assign turn      = !sum_x_i[MET_SUM_W-1] && (sum_x_i != '0);
  assign operand_x = turn ? sum_x_i : ~sum_x_i;
  assign operand_y = turn ? sum_y_i : ~sum_y_i;
  assign bias      = turn ? sum_t'((1 << MET_SHIFT) - 1) : sum_t'(1);
  assign biased_x  = operand_x + bias;
  assign biased_y  = operand_y + bias;

  // Iterations
  // valid_q[i] marks the clock of iteration i, which uses the vector after i iterations.
  logic                    iterating;
  logic   [IterationW-1:0] iteration_q;
  coord_t                  x_q;
  coord_t                  y_q;
  angle_t                  z_q;
  coord_t                  x_shift;
  coord_t                  y_shift;
  angle_t                  angle;
  logic                    turn_q;
  logic                    zero_q;

  assign iterating = |valid_q[CORDIC_ITERATIONS-1:0];
  assign x_shift   = x_q >>> iteration_q;
  assign y_shift   = y_q >>> iteration_q;
  assign angle     = angle_t'(CORDIC_ANGLE[iteration_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iteration_q <= '0;
    end else if (valid_i) begin
      iteration_q <= '0;
    end else if (iterating) begin
      iteration_q <= iteration_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      x_q    <= coord_t'(ScaledW'(biased_x >>> MET_SHIFT));
      y_q    <= coord_t'(ScaledW'(biased_y >>> MET_SHIFT));
      z_q    <= '0;
      turn_q <= turn;
    end else if (iterating) begin
      if (!y_q[XW-1]) begin
        x_q <= x_q + y_shift;
        y_q <= y_q - x_shift;
        z_q <= z_q + angle;
      end else begin
        x_q <= x_q - y_shift;
        y_q <= y_q + x_shift;
        z_q <= z_q - angle;
      end
    end
  end

  // The zero vector is found on the scaled values, beside the first iteration
  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      zero_q <= x_q == '0 && y_q == '0;
    end
  end

  // Gain products and direction rounding
  coord_t                        x_final;
  angle_t                        z_final;
  logic                          saturate_q;
  logic       [ LowProductW-1:0] product_low_q;
  logic       [HighProductW-1:0] product_high_q;
  direction_t                    rounded_q;

  logic       [        LowW-1:0] x_low;
  logic       [       HighW-1:0] x_high;

  assign x_final = x_q;
  assign z_final = z_q;

  // The slices go through plain vectors because Yosys-slang types a select of a signed typedef
  // as signed and would sign-extend it into the products.
  assign x_low   = x_final[LowW-1:0];
  assign x_high  = x_final[MET_SAT_BIT-1:LowW];

  always_ff @(posedge clk_i) begin
    saturate_q <= x_final[XW-1:MET_SAT_BIT] != '0;
    product_low_q <= LowProductW'(x_low) * LowProductW'(CORDIC_GAIN);
    product_high_q <= HighProductW'(x_high) * HighProductW'(CORDIC_GAIN);
    rounded_q <= direction_t'((z_final + DirectionRound) >>> 16);
  end

  // Magnitude sum and offset
  logic                                      saturate_2q;
  logic       [ProductW-MET_ROUND_SHIFT-1:0] scaled_q;
  direction_t                                direction_q;

  always_ff @(posedge clk_i) begin
    saturate_2q <= saturate_q;
    scaled_q <= (PT_W + 1)'(((ProductW'(product_high_q) << LowW) + ProductW'(product_low_q)
        + MetRound) >> MET_ROUND_SHIFT);
    direction_q <= rounded_q + (turn_q ? direction_t'(PHI_PERIOD / 2) : '0);
  end

  // Saturation, wrap and the zero vector
  bpf_pt_t  magnitude;
  bpf_phi_t wrapped;

  assign magnitude = (saturate_2q || scaled_q[PT_W]) ? MetMax : scaled_q[PT_W-1:0];

  // The angle after the iterations lies within a quarter turn of 0, and the half turn adds 720,
  // so only the upper end can need the wrap (DirectionAboveMin)
  always_comb begin
    wrapped = bpf_phi_t'(direction_q);
    if (direction_q > direction_t'(PHI_MAX)) begin
      wrapped = bpf_phi_t'(direction_q - direction_t'(PHI_PERIOD));
    end
  end

  always_ff @(posedge clk_i) begin
    met_o     <= zero_q ? '0 : magnitude;
    met_phi_o <= zero_q ? '0 : wrapped;
  end

  // Ranges that the widths rely on
  `BPF_ASSERT_KNOWN(ValidKnown, valid_i, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(ValidOutKnown, valid_o, clk_i, rst_ni)
  `BPF_ASSERT(SumXRange, valid_i |-> sum_x_i[MET_SUM_W-1] == sum_x_i[MET_SUM_W-2], clk_i, rst_ni)
  `BPF_ASSERT(SumYRange, valid_i |-> sum_y_i[MET_SUM_W-1] == sum_y_i[MET_SUM_W-2], clk_i, rst_ni)
  `BPF_ASSERT(OneVectorAtATime, valid_i |-> valid_q[Latency-2:0] == '0, clk_i, rst_ni)
  `BPF_ASSERT(StartRight, valid_q[0] |-> !x_q[XW-1], clk_i, rst_ni)
  `BPF_ASSERT(FinalX, valid_q[Stages-1] |-> x_final[XW-1:34] == '0, clk_i, rst_ni)
  `BPF_ASSERT(FinalZ,
              valid_q[Stages-1] |-> z_final < angle_t'(1 << 26) && z_final > -angle_t'(1 << 26),
              clk_i, rst_ni)
  `BPF_ASSERT(DirectionAboveMin, valid_q[Latency-2] |-> direction_q >= direction_t'(PHI_MIN),
              clk_i, rst_ni)
  `BPF_ASSERT(DirectionRange,
              valid_o |-> met_phi_o >= bpf_phi_t'(PHI_MIN) && met_phi_o <= bpf_phi_t'(PHI_MAX),
              clk_i, rst_ni)

endmodule
