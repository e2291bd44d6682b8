// Vectoring CORDIC that turns the event's sums into the missing transverse energy and its
// direction, one stage per iteration. The first stage scales the negated sums down by 2^8 and
// rotates them by half a turn when x would be negative. After the sixteen iterations the gain
// correction is split over two stages, and the last stage saturates, wraps the direction and
// forces the zero vector to 0. The result leaves 20 clocks after valid_i.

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
  logic   turn;
  sum_t   operand_x;
  sum_t   operand_y;
  sum_t   bias;
  sum_t   biased_x;
  sum_t   biased_y;
  coord_t x_q       [    Stages];
  coord_t y_q       [    Stages];
  angle_t z_q       [    Stages];
  logic   turn_q    [  Stages+1];
  logic   zero_q    [1:Stages+1];

  assign turn      = !sum_x_i[MET_SUM_W-1] && (sum_x_i != '0);
  assign operand_x = turn ? sum_x_i : ~sum_x_i;
  assign operand_y = turn ? sum_y_i : ~sum_y_i;
  assign bias      = turn ? sum_t'((1 << MET_SHIFT) - 1) : sum_t'(1);
  assign biased_x  = operand_x + bias;
  assign biased_y  = operand_y + bias;

  always_ff @(posedge clk_i) begin
    x_q[0]    <= coord_t'(ScaledW'(biased_x >>> MET_SHIFT));
    y_q[0]    <= coord_t'(ScaledW'(biased_y >>> MET_SHIFT));
    z_q[0]    <= '0;
    turn_q[0] <= turn;
  end

  // Iterations
  for (genvar i = 0; i < CORDIC_ITERATIONS; i++) begin : g_iteration
    localparam angle_t Angle = angle_t'(CORDIC_ANGLE[i]);

    coord_t x_shift;
    coord_t y_shift;

    assign x_shift = x_q[i] >>> i;
    assign y_shift = y_q[i] >>> i;

    always_ff @(posedge clk_i) begin
      if (!y_q[i][XW-1]) begin
        x_q[i+1] <= x_q[i] + y_shift;
        y_q[i+1] <= y_q[i] - x_shift;
        z_q[i+1] <= z_q[i] + Angle;
      end else begin
        x_q[i+1] <= x_q[i] - y_shift;
        y_q[i+1] <= y_q[i] + x_shift;
        z_q[i+1] <= z_q[i] - Angle;
      end
      turn_q[i+1] <= turn_q[i];
    end

    // The zero vector is found on the scaled values, next to the first iteration
    if (i == 0) begin : g_zero
      always_ff @(posedge clk_i) zero_q[1] <= x_q[0] == '0 && y_q[0] == '0;
    end else begin : g_pass
      always_ff @(posedge clk_i) zero_q[i+1] <= zero_q[i];
    end
  end

  // Gain products and direction rounding
  coord_t                        x_final;
  angle_t                        z_final;
  logic                          saturate_q;
  logic       [ LowProductW-1:0] product_low_q;
  logic       [HighProductW-1:0] product_high_q;
  direction_t                    rounded_q;

  assign x_final = x_q[Stages-1];
  assign z_final = z_q[Stages-1];

  always_ff @(posedge clk_i) begin
    saturate_q <= x_final[XW-1:MET_SAT_BIT] != '0;
    product_low_q <= LowProductW'(x_final[LowW-1:0]) * LowProductW'(CORDIC_GAIN);
    product_high_q <= HighProductW'(x_final[MET_SAT_BIT-1:LowW]) * HighProductW'(CORDIC_GAIN);
    rounded_q <= direction_t'((z_final + DirectionRound) >>> 16);
    turn_q[Stages] <= turn_q[Stages-1];
    zero_q[Stages] <= zero_q[Stages-1];
  end

  // Magnitude sum and offset
  logic                                      saturate_2q;
  logic       [ProductW-MET_ROUND_SHIFT-1:0] scaled_q;
  direction_t                                direction_q;

  always_ff @(posedge clk_i) begin
    saturate_2q <= saturate_q;
    scaled_q <= (PT_W + 1)'(((ProductW'(product_high_q) << LowW) + ProductW'(product_low_q)
        + MetRound) >> MET_ROUND_SHIFT);
    direction_q <= rounded_q + (turn_q[Stages] ? direction_t'(PHI_PERIOD / 2) : '0);
    zero_q[Stages+1] <= zero_q[Stages];
  end

  // Saturation, wrap and the zero vector
  bpf_pt_t  magnitude;
  bpf_phi_t wrapped;

  assign magnitude = (saturate_2q || scaled_q[PT_W]) ? MetMax : scaled_q[PT_W-1:0];

  always_comb begin
    wrapped = bpf_phi_t'(direction_q);
    if (direction_q > direction_t'(PHI_MAX)) begin
      wrapped = bpf_phi_t'(direction_q - direction_t'(PHI_PERIOD));
    end else if (direction_q < direction_t'(PHI_MIN)) begin
      wrapped = bpf_phi_t'(direction_q + direction_t'(PHI_PERIOD));
    end
  end

  always_ff @(posedge clk_i) begin
    met_o     <= zero_q[Stages+1] ? '0 : magnitude;
    met_phi_o <= zero_q[Stages+1] ? '0 : wrapped;
  end

  // Ranges that the widths rely on
  `BPF_ASSERT_KNOWN(ValidKnown, valid_i, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(ValidOutKnown, valid_o, clk_i, rst_ni)
  `BPF_ASSERT(SumXRange, valid_i |-> sum_x_i[MET_SUM_W-1] == sum_x_i[MET_SUM_W-2], clk_i, rst_ni)
  `BPF_ASSERT(SumYRange, valid_i |-> sum_y_i[MET_SUM_W-1] == sum_y_i[MET_SUM_W-2], clk_i, rst_ni)
  `BPF_ASSERT(StartRight, valid_q[0] |-> !x_q[0][XW-1], clk_i, rst_ni)
  `BPF_ASSERT(FinalX, valid_q[Stages-1] |-> x_final[XW-1:34] == '0, clk_i, rst_ni)
  `BPF_ASSERT(FinalZ,
              valid_q[Stages-1] |-> z_final < angle_t'(1 << 26) && z_final > -angle_t'(1 << 26),
              clk_i, rst_ni)
  `BPF_ASSERT(DirectionRange,
              valid_o |-> met_phi_o >= bpf_phi_t'(PHI_MIN) && met_phi_o <= bpf_phi_t'(PHI_MAX),
              clk_i, rst_ni)

endmodule
