// Pipelined restoring divider for a non-negative numerator below den << QUOT_W.
// Stage s decides quotient bit QUOT_W - 1 - s: the partial remainder above that bit is below
// 2 x den, so one subtract of DEN_W + 1 bits settles it. The quotient and a flag for a zero
// remainder leave QUOT_W clocks after the inputs.

`include "bpf_assert.svh"

module bpf_vertex_divider #(
    parameter int unsigned DEN_W  = 28,
    parameter int unsigned QUOT_W = 10
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    valid_i,
    input  logic [DEN_W+QUOT_W-1:0] num_i,
    input  logic [       DEN_W-1:0] den_i,
    output logic                    valid_o,
    output logic [      QUOT_W-1:0] quot_o,
    output logic                    exact_o
);

  localparam int unsigned NumW = DEN_W + QUOT_W;

  logic [QUOT_W-1:0]             valid_q;
  logic [QUOT_W-1:0][  NumW-1:0] rem_q;
  logic [QUOT_W-1:0][ DEN_W-1:0] den_q;
  logic [QUOT_W-1:0][QUOT_W-1:0] quot_q;

  for (genvar stage = 0; stage < QUOT_W; stage++) begin : g_stage
    localparam int unsigned Bit = QUOT_W - 1 - stage;

    logic [  NumW-1:0] rem_in;
    logic [ DEN_W-1:0] den_in;
    logic [QUOT_W-1:0] quot_in;
    logic [ DEN_W+1:0] diff;

    if (stage == 0) begin : g_first
      assign rem_in  = num_i;
      assign den_in  = den_i;
      assign quot_in = '0;
    end else begin : g_next
      assign rem_in  = rem_q[stage-1];
      assign den_in  = den_q[stage-1];
      assign quot_in = quot_q[stage-1];
    end

    // Remainder bits from Bit upwards against the divisor
    assign diff = {1'b0, rem_in[Bit+:DEN_W+1]} - {2'b00, den_in};

    always_ff @(posedge clk_i) begin
      den_q[stage]  <= den_in;
      rem_q[stage]  <= rem_in;
      quot_q[stage] <= quot_in;
      if (!diff[DEN_W+1]) begin
        rem_q[stage][Bit+:DEN_W+1] <= diff[DEN_W:0];
        quot_q[stage][Bit]         <= 1'b1;
      end
    end

    if (Bit + DEN_W + 1 < NumW) begin : g_high_check
      `BPF_ASSERT(HighBitsClear,
                  valid_q[stage-1] && den_in != '0 |-> rem_in[NumW-1:Bit+DEN_W+1] == '0, clk_i,
                  rst_ni)
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[QUOT_W-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[QUOT_W-1];
  assign quot_o  = quot_q[QUOT_W-1];
  assign exact_o = rem_q[QUOT_W-1][DEN_W-1:0] == '0;

  `BPF_ASSERT(NumeratorInRange,
              valid_i && den_i != '0 |-> num_i < ({{QUOT_W{1'b0}}, den_i} << QUOT_W), clk_i, rst_ni)
  `BPF_ASSERT(RemainderBelowDivisor,
              valid_o && den_q[QUOT_W-1] != '0 |-> rem_q[QUOT_W-1] < NumW'(den_q[QUOT_W-1]), clk_i,
              rst_ni)

endmodule
