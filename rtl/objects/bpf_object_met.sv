// Missing transverse energy and scalar sum of the pair stream. Both candidates of a pair take
// their cosine and sine from the quarter-wave table, and the signed products are summed over the
// event in 41-bit accumulators that restart at pair 0. The clock after the last pair, the sums go
// to the pipelined CORDIC, and the result leaves with the scalar sum and the event's tag 26
// clocks after pair 63 arrived.

`include "bpf_assert.svh"

module bpf_object_met
  import bpf_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              pair_valid_i,
    input  logic                        [5:0] pair_index_i,
    input  bpf_pkg::bpf_cand_t          [1:0] pair_i,
    input  bpf_pkg::bpf_tag_t                 pair_tag_i,
    output logic                              sums_valid_o,
    output bpf_pkg::bpf_obj_sums_word_t       sums_o,
    output bpf_pkg::bpf_tag_t                 sums_tag_o
);

  import bpf_trig_table_pkg::*;

  localparam int unsigned StepW = $clog2(TRIG_QUARTER + 1);
  localparam int unsigned PositionW = PHI_W + 1;
  localparam int Quarter = int'(TRIG_QUARTER);
  localparam int unsigned ProductW = 2 * PT_W;
  localparam int unsigned TermW = ProductW + 1;
  localparam int unsigned PairW = TermW + 1;
  localparam int unsigned ScalarW = PT_W + $clog2(2 * FRAME_WORDS);
  localparam logic [5:0] LastPair = 6'(FRAME_WORDS - 1);
  localparam int unsigned MaxLatency = 30;

  typedef logic [StepW-1:0] step_t;
  typedef logic [TRIG_W-1:0] trig_t;
  typedef logic [ProductW-1:0] product_t;
  typedef logic signed [TermW-1:0] term_t;
  typedef logic signed [PairW-1:0] pair_sum_t;
  typedef logic signed [MET_SUM_W-1:0] sum_t;
  typedef logic signed [PositionW-1:0] position_t;

  // Control pipeline: decode, table, product, term, pair and accumulate
  localparam int unsigned Depth = 5;

  logic [Depth:0] valid_q;
  logic [Depth:0] first_q;
  logic [Depth:0] last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      first_q <= '0;
      last_q  <= '0;
    end else begin
      valid_q <= {valid_q[Depth-1:0], pair_valid_i};
      first_q <= {first_q[Depth-1:0], pair_valid_i && pair_index_i == '0};
      last_q  <= {last_q[Depth-1:0], pair_valid_i && pair_index_i == LastPair};
    end
  end

  // Quadrant and steps
  // The quarter turn floor(phi / 360) is -3 to 2 over the whole phi field, and the quadrant is its
  // low two bits. The step r and 360 - r are formed for every quarter turn at once, and the
  // compares pick one. Null ranks enter with pT 0 and add nothing further down.
  bpf_pt_t [1:0]      decode_pt_q;
  logic    [1:0][1:0] quadrant_q;
  step_t   [1:0]      step_q;
  step_t   [1:0]      far_step_q;

  for (genvar half = 0; half < 2; half++) begin : g_decode
    position_t       phi;
    logic      [1:0] quadrant;
    step_t           step;
    step_t           far_step;

    assign phi = position_t'(pair_i[half].phi);

    always_comb begin
      quadrant = 2'(-3);
      step     = step_t'(phi + position_t'(3 * Quarter));
      far_step = step_t'(position_t'(-2 * Quarter) - phi);
      for (int turn = -2; turn <= 2; turn++) begin
        if (phi >= position_t'(turn * Quarter)) begin
          quadrant = 2'(turn);
          step     = step_t'(phi - position_t'(turn * Quarter));
          far_step = step_t'(position_t'((turn + 1) * Quarter) - phi);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      decode_pt_q[half] <= pair_i[half].valid ? pair_i[half].pt : '0;
      quadrant_q[half]  <= quadrant;
      step_q[half]      <= step;
      far_step_q[half]  <= far_step;
    end
  end

  // Cosine and sine magnitudes and signs
  bpf_pt_t [1:0] table_pt_q;
  trig_t   [1:0] cos_q;
  trig_t   [1:0] sin_q;
  logic    [1:0] cos_neg_q;
  logic    [1:0] sin_neg_q;

  function automatic trig_t quarter_wave(step_t step);
    if (step >= step_t'(QUARTER_WAVE_SPLIT)) begin
      return QUARTER_WAVE_HIGH[7'(step-step_t'(QUARTER_WAVE_SPLIT))];
    end
    return QUARTER_WAVE_LOW[8'(step)];
  endfunction

  for (genvar half = 0; half < 2; half++) begin : g_table
    trig_t near;
    trig_t far;

    assign near = quarter_wave(step_q[half]);
    assign far  = quarter_wave(far_step_q[half]);

    always_ff @(posedge clk_i) begin
      table_pt_q[half] <= decode_pt_q[half];
      cos_q[half]      <= quadrant_q[half][0] ? near : far;
      sin_q[half]      <= quadrant_q[half][0] ? far : near;
      cos_neg_q[half]  <= quadrant_q[half][1] ^ quadrant_q[half][0];
      sin_neg_q[half]  <= quadrant_q[half][1];
    end
  end

  // Products
  // Only Q[360] = 65536 needs bit 16, and its low bits are zero, so that entry is a shift and the
  // multiplier stays 16 by 16.
  bpf_pt_t  [1:0] product_pt_q;
  product_t [1:0] product_x_q;
  product_t [1:0] product_y_q;
  logic     [1:0] product_x_neg_q;
  logic     [1:0] product_y_neg_q;

  function automatic product_t scale(bpf_pt_t pt, trig_t trig);
    if (trig[TRIG_W-1]) return {pt, PT_W'(0)};
    return product_t'(pt) * product_t'(trig[TRIG_W-2:0]);
  endfunction

  always_ff @(posedge clk_i) begin
    for (int half = 0; half < 2; half++) begin
      product_pt_q[half]    <= table_pt_q[half];
      product_x_q[half]     <= scale(table_pt_q[half], cos_q[half]);
      product_y_q[half]     <= scale(table_pt_q[half], sin_q[half]);
      product_x_neg_q[half] <= cos_neg_q[half];
      product_y_neg_q[half] <= sin_neg_q[half];
    end
  end

  // Signed terms
  term_t [1:0] term_x_q;
  term_t [1:0] term_y_q;
  logic [PT_W:0] term_pt_q;

  always_ff @(posedge clk_i) begin
    for (int half = 0; half < 2; half++) begin
      term_x_q[half] <= product_x_neg_q[half] ? -term_t'(product_x_q[half])
          : term_t'(product_x_q[half]);
      term_y_q[half] <= product_y_neg_q[half] ? -term_t'(product_y_q[half])
          : term_t'(product_y_q[half]);
    end
    term_pt_q <= (PT_W + 1)'(product_pt_q[0]) + (PT_W + 1)'(product_pt_q[1]);
  end

  // Pair sums
  pair_sum_t pair_x_q;
  pair_sum_t pair_y_q;
  logic [PT_W:0] pair_pt_q;

  always_ff @(posedge clk_i) begin
    pair_x_q  <= pair_sum_t'(term_x_q[0]) + pair_sum_t'(term_x_q[1]);
    pair_y_q  <= pair_sum_t'(term_y_q[0]) + pair_sum_t'(term_y_q[1]);
    pair_pt_q <= term_pt_q;
  end

  // Event sums
  // Pair 0 loads instead of adding. The totals of the last pair stay in place for the clock of
  // done_q, which is when the CORDIC takes them, so even a pair 0 straight after pair 63 is safe.
  sum_t               sum_x_q;
  sum_t               sum_y_q;
  logic [ScalarW-1:0] sum_pt_q;
  logic               done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= valid_q[Depth-1] && last_q[Depth-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[Depth-1]) begin
      sum_x_q  <= (first_q[Depth-1] ? '0 : sum_x_q) + sum_t'(pair_x_q);
      sum_y_q  <= (first_q[Depth-1] ? '0 : sum_y_q) + sum_t'(pair_y_q);
      sum_pt_q <= (first_q[Depth-1] ? '0 : sum_pt_q) + ScalarW'(pair_pt_q);
    end
  end

  // Missing transverse energy
  logic cordic_valid;
  bpf_pt_t met;
  bpf_phi_t met_phi;

  bpf_object_cordic u_cordic (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (done_q),
      .sum_x_i  (sum_x_q),
      .sum_y_i  (sum_y_q),
      .valid_o  (cordic_valid),
      .met_o    (met),
      .met_phi_o(met_phi)
  );

  // Scalar sum and tag, held until the result leaves
  // One event at a time is in flight after pair 63, which the assertions below check.
  logic     [SCALAR_SUM_W-1:0] scalar_q;
  bpf_tag_t                    tag_q;

  always_ff @(posedge clk_i) begin
    if (done_q) begin
      scalar_q <= sum_pt_q[ScalarW-1:SCALAR_SUM_W] != '0 ? '1 : sum_pt_q[SCALAR_SUM_W-1:0];
    end
    if (pair_valid_i && pair_index_i == LastPair) begin
      tag_q <= pair_tag_i;
    end
  end

  always_comb begin
    sums_o         = '0;
    sums_o.met     = met;
    sums_o.met_phi = met_phi;
    sums_o.sum_pt  = scalar_q;
  end

  assign sums_valid_o = cordic_valid;
  assign sums_tag_o   = tag_q;

  // Stream order and events in flight
  logic [5:0] next_index_q;
  logic       pending_q;
  logic [4:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_index_q <= '0;
      pending_q    <= 1'b0;
      age_q        <= '0;
    end else begin
      if (pair_valid_i) begin
        next_index_q <= pair_index_i + 1'b1;
      end
      if (pair_valid_i && pair_index_i == LastPair) begin
        pending_q <= 1'b1;
        age_q     <= '0;
      end else if (sums_valid_o) begin
        pending_q <= 1'b0;
      end else if (pending_q) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  `BPF_ASSERT_KNOWN(PairValidKnown, pair_valid_i, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(SumsValidKnown, sums_valid_o, clk_i, rst_ni)
  `BPF_ASSERT(PairIndexKnown, pair_valid_i |-> !$isunknown(pair_index_i), clk_i, rst_ni)
  `BPF_ASSERT(SumsKnown, sums_valid_o |-> !$isunknown({sums_o, sums_tag_o}), clk_i, rst_ni)
  `BPF_ASSERT(PairsInOrder, pair_valid_i |-> pair_index_i == next_index_q, clk_i, rst_ni)
  `BPF_ASSERT(OneEventInFlight,
              pair_valid_i && pair_index_i == LastPair |-> !pending_q || sums_valid_o, clk_i,
              rst_ni)
  `BPF_ASSERT(SumsOncePerEvent, sums_valid_o |-> pending_q, clk_i, rst_ni)
  `BPF_ASSERT(SumsInTime, pending_q |-> age_q < 5'(MaxLatency), clk_i, rst_ni)

endmodule
