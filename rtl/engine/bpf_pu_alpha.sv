// Weight of one neutral from its neighbour sum S: alpha from the leading one of S and the G
// table, the deviation from the median of the neutral's eta bin, t = D x invrms and the weight
// from the E table. A new sum can enter every clock. We subtract the median before adding the
// interpolated G term, which gives the same D as forming alpha first and saves a stage.

`include "bpf_assert.svh"

module bpf_pu_alpha
  import bpf_pkg::*;
  import bpf_pu_tables_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        sum_valid_i,
    input  logic [           PU_SUM_W-1:0]              sum_i,
    input  logic [$clog2(PU_ETA_BINS)-1:0]              bin_i,
    input  logic [        PU_ETA_BINS-1:0][ALPHA_W-1:0] median_i,
    input  logic [        PU_ETA_BINS-1:0][       15:0] invrms_i,
    output logic                                        weight_valid_o,
    output logic [           WEIGHT_W-1:0]              weight_o
);

  localparam int unsigned Stages = 10;
  localparam int unsigned BinW = $clog2(PU_ETA_BINS);
  localparam int unsigned PositionW = $clog2(PU_SUM_W);
  localparam int unsigned CoefW = 23;
  localparam int unsigned DevW = ALPHA_W + 2;
  localparam int unsigned InvW = 16;
  localparam int signed LogPosition = 31;

  logic [     Stages:1] valid_q;

  // Leading one
  logic                 nonzero_q;
  logic [PositionW-1:0] position_q;
  logic [ PU_SUM_W-1:0] sum_q;
  logic [     BinW-1:0] bin_lead_q;

  always_ff @(posedge clk_i) begin
    logic [PositionW-1:0] position;

    position = '0;
    for (int unsigned bit_index = 1; bit_index < PU_SUM_W; bit_index++) begin
      if (sum_i[bit_index]) position = PositionW'(bit_index);
    end
    nonzero_q  <= |sum_i;
    position_q <= position;
    sum_q      <= sum_i;
    bin_lead_q <= bin_i;
  end

  // Normalization, exponent term and bin constants
  logic                      nonzero_norm_q;
  logic        [        7:0] index_q;
  logic        [        7:0] fraction_q;
  logic signed [  CoefW-1:0] coef_q;
  logic signed [ALPHA_W-1:0] median_q;
  logic        [   InvW-1:0] invrms_norm_q;

  always_ff @(posedge clk_i) begin
    logic signed [CoefW-1:0] exponent;

    exponent = CoefW'(position_q) - CoefW'(LogPosition);
    nonzero_norm_q <= nonzero_q;
    {index_q, fraction_q} <= 16'((sum_q << (PositionW'(PU_SUM_W - 1) - position_q)) >>
                                 (PU_SUM_W - 17));
    coef_q <= exponent * signed'(CoefW'(LN2_Q16));
    median_q <= median_i[bin_lead_q];
    invrms_norm_q <= invrms_i[bin_lead_q];
  end

  // Table read and median offset
  logic                      nonzero_table_q;
  logic        [G_WIDTH-1:0] log_lo_q;
  logic        [G_WIDTH-1:0] log_hi_q;
  logic        [        7:0] fraction_table_q;
  logic signed [   DevW-1:0] offset_q;
  logic        [   InvW-1:0] invrms_table_q;

  always_ff @(posedge clk_i) begin
    nonzero_table_q  <= nonzero_norm_q;
    log_lo_q         <= G_TABLE[index_q];
    log_hi_q         <= G_TABLE[9'(index_q)+9'd1];
    fraction_table_q <= fraction_q;
    offset_q         <= DevW'(coef_q) - DevW'(median_q);
    invrms_table_q   <= invrms_norm_q;
  end

  // Interpolation and deviation
  localparam int unsigned StepW = G_WIDTH + 8;

  logic                    nonzero_step_q;
  logic        [StepW-1:0] step_q;
  logic signed [ DevW-1:0] base_q;
  logic        [ InvW-1:0] invrms_step_q;
  logic                    nonzero_dev_q;
  logic signed [ DevW-1:0] deviation_q;
  logic        [ InvW-1:0] invrms_dev_q;

  always_ff @(posedge clk_i) begin
    nonzero_step_q <= nonzero_table_q;
    step_q         <= StepW'(log_hi_q - log_lo_q) * StepW'(fraction_table_q);
    base_q         <= offset_q + DevW'(log_lo_q);
    invrms_step_q  <= invrms_table_q;

    nonzero_dev_q  <= nonzero_step_q;
    deviation_q    <= base_q + DevW'(step_q >> 8);
    invrms_dev_q   <= invrms_step_q;
  end

  // t = D x invrms, kept as t >> 16
  localparam int unsigned ScaledW = 25;

  logic               active_partial_q;
  logic [       15:0] partial_lo_q;
  logic [       23:0] partial_hi_q;
  logic               active_scaled_q;
  logic [ScaledW-1:0] scaled_q;

  always_ff @(posedge clk_i) begin
    active_partial_q <= nonzero_dev_q && deviation_q > 0;
    partial_lo_q     <= 16'((32'(deviation_q[15:0]) * 32'(invrms_dev_q)) >> 16);
    partial_hi_q     <= 24'(deviation_q[23:16]) * 24'(invrms_dev_q);

    active_scaled_q  <= active_partial_q;
    scaled_q         <= ScaledW'(partial_hi_q) + ScaledW'(partial_lo_q);
  end

  // E table read
  logic               active_table_q;
  logic               saturated_q;
  logic [E_WIDTH-1:0] erf_lo_q;
  logic [E_WIDTH-1:0] erf_hi_q;
  logic [        7:0] fraction_erf_q;

  always_ff @(posedge clk_i) begin
    logic [7:0] index;

    index = scaled_q[15:8];
    active_table_q <= active_scaled_q;
    saturated_q    <= |scaled_q[ScaledW-1:16];
    erf_lo_q       <= E_TABLE[index];
    erf_hi_q       <= E_TABLE[9'(index)+9'd1];
    fraction_erf_q <= scaled_q[7:0];
  end

  // Interpolation and rounding
  localparam int unsigned RoundW = E_WIDTH + 1;
  localparam int unsigned ErfStepW = E_WIDTH + 8;

  logic                active_round_q;
  logic                saturated_round_q;
  logic [ErfStepW-1:0] erf_step_q;
  logic [  RoundW-1:0] erf_base_q;

  always_ff @(posedge clk_i) begin
    active_round_q    <= active_table_q;
    saturated_round_q <= saturated_q;
    erf_step_q        <= ErfStepW'(erf_hi_q - erf_lo_q) * ErfStepW'(fraction_erf_q);
    erf_base_q        <= RoundW'(erf_lo_q) + RoundW'(WEIGHT_ONE / 2);
  end

  always_ff @(posedge clk_i) begin
    logic [RoundW-1:0] rounded;

    rounded = erf_base_q + RoundW'(erf_step_q >> 8);
    if (!active_round_q) begin
      weight_o <= '0;
    end else if (saturated_round_q) begin
      weight_o <= WEIGHT_W'(WEIGHT_ONE);
    end else begin
      weight_o <= WEIGHT_W'(rounded >> 8);
    end
  end

  // Stage valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], sum_valid_i};
    end
  end

  assign weight_valid_o = valid_q[Stages];

  `BPF_ASSERT(WeightKnown, weight_valid_o |-> !$isunknown(weight_o), clk_i, rst_ni)
  `BPF_ASSERT(WeightInRange, weight_valid_o |-> weight_o <= WEIGHT_W'(WEIGHT_ONE), clk_i, rst_ni)
  `BPF_ASSERT(LogMonotonic, valid_q[3] |-> log_hi_q >= log_lo_q, clk_i, rst_ni)
  `BPF_ASSERT(ErfMonotonic, valid_q[8] |-> erf_hi_q >= erf_lo_q, clk_i, rst_ni)
  `BPF_ASSERT(PositiveDeviationFits,
              valid_q[5] && deviation_q > 0 |-> deviation_q < (DevW'(1) << 24), clk_i, rst_ni)

endmodule
