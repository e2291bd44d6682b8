// Vertex histogram of track weights, two banks by event parity.
// Tracks of one row that fall into the same bin are summed first: the lowest lane of each bin
// collects the weights of its bin mates in two adder stages, and then each bin adds at most one
// lane's sum. Per bin we keep the weight sum and the sum of weight times the track's position
// inside the bin (z0 + 512 modulo 8). The first row of an event clears the bank it writes.

`include "bpf_assert.svh"

module bpf_vertex_histogram
  import bpf_pkg::*;
#(
    parameter int unsigned LANES  = 2,
    parameter int unsigned HIST_W = 23,
    parameter int unsigned FINE_W = 26
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               row_valid_i,
    input  logic                               row_first_i,
    input  logic                               row_last_i,
    input  logic                               bank_i,
    input  logic    [   LANES-1:0]             accept_i,
    input  logic    [   LANES-1:0][       6:0] bin_i,
    input  bpf_pt_t [   LANES-1:0]             weight_i,
    input  logic    [   LANES-1:0][  PT_W+2:0] fine_i,
    // Bank of the last completed event, switched with done_o
    output logic                               done_o,
    output logic    [VTX_BINS-1:0][HIST_W-1:0] weight_o,
    output logic    [VTX_BINS-1:0][FINE_W-1:0] fine_o
);

  localparam int unsigned Groups = (LANES + 2) / 3;
  localparam int unsigned PartW = $clog2(3 * 65535 * 7 + 1);
  localparam int unsigned RowWeightW = $clog2(LANES * 65535 + 1);
  localparam int unsigned RowFineW = $clog2(LANES * 65535 * 7 + 1);

  typedef logic [6:0] bin_t;

  // Bin mates within the row
  logic                           match_valid_q;
  logic                           match_first_q;
  logic                           match_last_q;
  logic                           match_bank_q;
  logic    [LANES-1:0][LANES-1:0] match_same_q;
  logic    [LANES-1:0]            match_lead_q;
  bin_t    [LANES-1:0]            match_bin_q;
  bpf_pt_t [LANES-1:0]            match_weight_q;
  logic    [LANES-1:0][ PT_W+2:0] match_fine_q;

  logic    [LANES-1:0][LANES-1:0] same;
  logic    [LANES-1:0]            lead;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lead[lane] = row_valid_i && accept_i[lane];
      for (int mate = 0; mate < LANES; mate++) begin
        same[lane][mate] = row_valid_i && accept_i[lane] && accept_i[mate]
            && bin_i[lane] == bin_i[mate];
        if (mate < lane && same[lane][mate]) begin
          lead[lane] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_valid_q <= 1'b0;
      match_first_q <= 1'b0;
      match_last_q  <= 1'b0;
      match_bank_q  <= 1'b0;
      match_same_q  <= '0;
      match_lead_q  <= '0;
    end else begin
      match_valid_q <= row_valid_i;
      match_first_q <= row_valid_i && row_first_i;
      match_last_q  <= row_valid_i && row_last_i;
      match_bank_q  <= bank_i;
      match_same_q  <= same;
      match_lead_q  <= lead;
    end
  end

  always_ff @(posedge clk_i) begin
    match_bin_q    <= bin_i;
    match_weight_q <= weight_i;
    match_fine_q   <= fine_i;
  end

  // Partial sums over groups of three lanes
  logic                                    part_valid_q;
  logic                                    part_first_q;
  logic                                    part_last_q;
  logic                                    part_bank_q;
  logic [LANES-1:0]                        part_lead_q;
  bin_t [LANES-1:0]                        part_bin_q;
  logic [LANES-1:0][Groups-1:0][PartW-1:0] part_weight_q;
  logic [LANES-1:0][Groups-1:0][PartW-1:0] part_fine_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q <= 1'b0;
      part_first_q <= 1'b0;
      part_last_q  <= 1'b0;
      part_bank_q  <= 1'b0;
      part_lead_q  <= '0;
    end else begin
      part_valid_q <= match_valid_q;
      part_first_q <= match_first_q;
      part_last_q  <= match_last_q;
      part_bank_q  <= match_bank_q;
      part_lead_q  <= match_lead_q;
    end
  end

  always_ff @(posedge clk_i) begin
    part_bin_q <= match_bin_q;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int group = 0; group < Groups; group++) begin
        logic [PartW-1:0] weight_sum;
        logic [PartW-1:0] fine_sum;

        weight_sum = '0;
        fine_sum   = '0;
        for (int mate = 3 * group; mate < 3 * group + 3 && mate < LANES; mate++) begin
          if (match_same_q[lane][mate]) begin
            weight_sum += PartW'(match_weight_q[mate]);
            fine_sum += PartW'(match_fine_q[mate]);
          end
        end
        part_weight_q[lane][group] <= weight_sum;
        part_fine_q[lane][group]   <= fine_sum;
      end
    end
  end

  // Row sums of every lane's bin
  logic                             row_valid_q;
  logic                             row_first_q;
  logic                             row_last_q;
  logic                             row_bank_q;
  logic [LANES-1:0]                 row_lead_q;
  bin_t [LANES-1:0]                 row_bin_q;
  logic [LANES-1:0][RowWeightW-1:0] row_weight_q;
  logic [LANES-1:0][  RowFineW-1:0] row_fine_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
      row_first_q <= 1'b0;
      row_last_q  <= 1'b0;
      row_bank_q  <= 1'b0;
      row_lead_q  <= '0;
    end else begin
      row_valid_q <= part_valid_q;
      row_first_q <= part_first_q;
      row_last_q  <= part_last_q;
      row_bank_q  <= part_bank_q;
      row_lead_q  <= part_lead_q;
    end
  end

  always_ff @(posedge clk_i) begin
    row_bin_q <= part_bin_q;
    for (int lane = 0; lane < LANES; lane++) begin
      logic [PartW+1:0] weight_sum;
      logic [PartW+1:0] fine_sum;

      weight_sum = '0;
      fine_sum   = '0;
      for (int group = 0; group < Groups; group++) begin
        weight_sum += (PartW + 2)'(part_weight_q[lane][group]);
        fine_sum += (PartW + 2)'(part_fine_q[lane][group]);
      end
      row_weight_q[lane] <= RowWeightW'(weight_sum);
      row_fine_q[lane]   <= RowFineW'(fine_sum);
    end
  end

  // Accumulate, one lane per bin
  logic                read_bank_q;
  logic                done_q;
  logic [VTX_BINS-1:0] bin_hits_ok;

  for (genvar bin = 0; bin < VTX_BINS; bin++) begin : g_bin
    logic [     LANES-1:0]             hits;
    logic [RowWeightW-1:0]             weight_add;
    logic [  RowFineW-1:0]             fine_add;
    logic [           1:0][HIST_W-1:0] weight_q;
    logic [           1:0][FINE_W-1:0] fine_q;

    always_comb begin
      weight_add = '0;
      fine_add   = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        hits[lane] = row_lead_q[lane] && row_bin_q[lane] == bin_t'(bin);
        weight_add |= hits[lane] ? row_weight_q[lane] : '0;
        fine_add |= hits[lane] ? row_fine_q[lane] : '0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (row_valid_q && !row_bank_q) begin
        weight_q[0] <= (row_first_q ? '0 : weight_q[0]) + HIST_W'(weight_add);
        fine_q[0]   <= (row_first_q ? '0 : fine_q[0]) + FINE_W'(fine_add);
      end
      if (row_valid_q && row_bank_q) begin
        weight_q[1] <= (row_first_q ? '0 : weight_q[1]) + HIST_W'(weight_add);
        fine_q[1]   <= (row_first_q ? '0 : fine_q[1]) + FINE_W'(fine_add);
      end
    end

    assign weight_o[bin] = weight_q[read_bank_q];
    assign fine_o[bin] = fine_q[read_bank_q];
    assign bin_hits_ok[bin] = (hits & (hits - 1'b1)) == '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_bank_q <= 1'b0;
      done_q      <= 1'b0;
    end else begin
      done_q <= row_last_q;
      if (row_last_q) begin
        read_bank_q <= row_bank_q;
      end
    end
  end

  assign done_o = done_q;

  `BPF_ASSERT(OneLeaderPerBin, row_valid_q |-> &bin_hits_ok, clk_i, rst_ni)
  `BPF_ASSERT(NoLeaderOffRow, !row_valid_q |-> row_lead_q == '0, clk_i, rst_ni)
  `BPF_ASSERT(LastAfterFirst, row_last_q |-> !row_first_q, clk_i, rst_ni)

endmodule
