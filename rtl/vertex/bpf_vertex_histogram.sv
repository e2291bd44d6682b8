// Vertex histogram of track weights, with a held copy of the last complete event.
// Tracks of one row that fall into the same bin are summed first into the lowest lane of that
// bin, so each bin adds at most one lane's sum per row. Per bin we keep the weight sum and the sum
// of weight times the track's position inside the bin (z0 + 512 modulo 8). The first row of an
// event clears the sums, and the sums after the last row are copied to the outputs.

`include "bpf_assert.svh"

module bpf_vertex_histogram
  import bpf_pkg::*;
#(
    parameter int unsigned LANES  = 2,
    parameter int unsigned HIST_W = 23,
    parameter int unsigned FINE_W = 26,
    // Bins built. Fewer than VTX_BINS is only for a reduced-size layout, where tracks in the bins
    // above are not counted.
    parameter int unsigned BINS   = VTX_BINS
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            row_valid_i,
    input  logic                            row_first_i,
    input  logic                            row_last_i,
    input  logic    [LANES-1:0]             accept_i,
    input  logic    [LANES-1:0][       6:0] bin_i,
    input  bpf_pt_t [LANES-1:0]             weight_i,
    input  logic    [LANES-1:0][  PT_W+2:0] fine_i,
    // Sums of the last completed event, replaced with done_o
    output logic                            done_o,
    output logic    [ BINS-1:0][HIST_W-1:0] weight_o,
    output logic    [ BINS-1:0][FINE_W-1:0] fine_o
);

  localparam int unsigned Groups = (LANES + 2) / 3;
  localparam int unsigned PartW = $clog2(3 * 65535 * 7 + 1);
  localparam int unsigned RowWeightW = $clog2(LANES * 65535 + 1);
  localparam int unsigned RowFineW = $clog2(LANES * 65535 * 7 + 1);

  typedef logic [6:0] bin_t;

  if (BINS < 1 || BINS > VTX_BINS) begin : g_bins_check
    $error("bpf_vertex_histogram: BINS must be from 1 to VTX_BINS");
  end

  // Bin mates within the row
  logic                           match_valid_q;
  logic                           match_first_q;
  logic                           match_last_q;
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
      match_same_q  <= '0;
      match_lead_q  <= '0;
    end else begin
      match_valid_q <= row_valid_i;
      match_first_q <= row_valid_i && row_first_i;
      match_last_q  <= row_valid_i && row_last_i;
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
  //
  // Only the leading lane's sum is used, and a leader has no bin mate below it, so each lane adds
  // its own track and the mates above it. Groups start at the lane itself, and a group that would
  // start past the last lane stays zero and is removed in synthesis.
  logic                                    part_valid_q;
  logic                                    part_first_q;
  logic                                    part_last_q;
  logic [LANES-1:0]                        part_lead_q;
  bin_t [LANES-1:0]                        part_bin_q;
  logic [LANES-1:0][Groups-1:0][PartW-1:0] part_weight_q;
  logic [LANES-1:0][Groups-1:0][PartW-1:0] part_fine_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q <= 1'b0;
      part_first_q <= 1'b0;
      part_last_q  <= 1'b0;
      part_lead_q  <= '0;
    end else begin
      part_valid_q <= match_valid_q;
      part_first_q <= match_first_q;
      part_last_q  <= match_last_q;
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
        for (int mate = lane + 3 * group; mate < lane + 3 * group + 3 && mate < LANES; mate++) begin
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
  logic [LANES-1:0]                 row_lead_q;
  bin_t [LANES-1:0]                 row_bin_q;
  logic [LANES-1:0][RowWeightW-1:0] row_weight_q;
  logic [LANES-1:0][  RowFineW-1:0] row_fine_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
      row_first_q <= 1'b0;
      row_last_q  <= 1'b0;
      row_lead_q  <= '0;
    end else begin
      row_valid_q <= part_valid_q;
      row_first_q <= part_first_q;
      row_last_q  <= part_last_q;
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
  //
  // One set of sums is enough because the last row's sums go straight into the held copy. The
  // next event clears the running sums while the copy is still being read.
  logic            done_q;
  logic [BINS-1:0] bin_hits_ok;

  for (genvar bin = 0; bin < BINS; bin++) begin : g_bin
    logic [     LANES-1:0] hits;
    logic [RowWeightW-1:0] weight_add;
    logic [  RowFineW-1:0] fine_add;
    logic [    HIST_W-1:0] weight_next;
    logic [    FINE_W-1:0] fine_next;
    logic [    HIST_W-1:0] weight_q;
    logic [    FINE_W-1:0] fine_q;
    logic [    HIST_W-1:0] held_weight_q;
    logic [    FINE_W-1:0] held_fine_q;

    always_comb begin
      weight_add = '0;
      fine_add   = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        hits[lane] = row_lead_q[lane] && row_bin_q[lane] == bin_t'(bin);
        weight_add |= hits[lane] ? row_weight_q[lane] : '0;
        fine_add |= hits[lane] ? row_fine_q[lane] : '0;
      end
    end

    assign weight_next = (row_first_q ? '0 : weight_q) + HIST_W'(weight_add);
    assign fine_next   = (row_first_q ? '0 : fine_q) + FINE_W'(fine_add);

    always_ff @(posedge clk_i) begin
      if (row_valid_q) begin
        weight_q <= weight_next;
        fine_q   <= fine_next;
      end
      if (row_last_q) begin
        held_weight_q <= weight_next;
        held_fine_q   <= fine_next;
      end
    end

    assign weight_o[bin] = held_weight_q;
    assign fine_o[bin] = held_fine_q;
    assign bin_hits_ok[bin] = (hits & (hits - 1'b1)) == '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= row_last_q;
    end
  end

  assign done_o = done_q;

  `BPF_ASSERT(OneLeaderPerBin, row_valid_q |-> &bin_hits_ok, clk_i, rst_ni)
  `BPF_ASSERT(NoLeaderOffRow, !row_valid_q |-> row_lead_q == '0, clk_i, rst_ni)
  `BPF_ASSERT(LastAfterFirst, row_last_q |-> !row_first_q, clk_i, rst_ni)

endmodule
