// Vertex finder: weighted z0 histogram of the event's tracks and the window with the largest sum.
// Accepted tracks of every row go into bpf_vertex_histogram. After the last row the window sums
// are scanned, 16 centres per clock, bpf_vertex_window_max finds the winning centre c, and the
// numerator SZ + 512 x SW = 8 x (c x SW + H[c+1] - H[c-1]) + (fine sums of the three bins) is
// divided by SW in bpf_vertex_divider. The vertex is held from W + T_VERTEX until the next event.

`include "bpf_assert.svh"

module bpf_vertex_finder
  import bpf_pkg::*;
#(
    parameter int unsigned BUILD = BUILD_SMALL,
    // Track lanes and histogram bins built. Fewer is only for a reduced-size layout, where the
    // tracks of the lanes and bins above are not counted.
    parameter int unsigned LANES = num_kind_links(BUILD, KIND_TRACK),
    parameter int unsigned BINS  = VTX_BINS
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               row_valid_i,
    input  logic        [                 5:0] row_index_i,
    // Only the track lanes, the vertex cuts and the vertex strobe are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  bpf_word_t   [num_links(BUILD)-1:0] row_data_i,
    input  bpf_tag_t                           row_tag_i,
    input  bpf_cfg_t    [                 1:0] cfg_i,
    input  bpf_sched_t                         sched_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output bpf_vertex_t                        vertex_o,
    output logic                               vertex_valid_o,
    output bpf_tag_t                           vertex_tag_o
);

  localparam int unsigned TrackFirst = first_link(BUILD, KIND_TRACK);
  localparam int unsigned TrackLanes = LANES;
  localparam int unsigned LastRow = PAYLOAD_WORDS - 1;
  localparam int unsigned CentreW = $clog2(BINS);
  // Sums and the numerator keep the product's widths at a reduced size, so the adders and the
  // divider do too
  localparam int unsigned MaxTracks = PAYLOAD_WORDS * num_kind_links(BUILD, KIND_TRACK);
  localparam int unsigned HistW = $clog2(MaxTracks * 65535 + 1);
  localparam int unsigned FineW = $clog2(MaxTracks * 65535 * 7 + 1);
  localparam int unsigned SumW = HistW + 2;
  localparam int unsigned ProductW = SumW + $clog2(VTX_BINS);
  localparam int unsigned NumW = SumW + Z0_W;
  localparam int unsigned ScanLeaves = BINS < 32 ? BINS / 2 : 16;
  localparam int unsigned ScanSteps = BINS / ScanLeaves;
  localparam int unsigned StepW = $clog2(ScanSteps);
  localparam int unsigned LeafW = $clog2(ScanLeaves);
  // Clocks from the last row at the input to the vertex strobe
  localparam int unsigned VertexDelay = T_VERTEX - T_ROW0 - LastRow;
  // Input, accept, histogram (4), scan, window, tree, best, gather, three numerator stages,
  // divider, result
  localparam int unsigned PipeDepth = 2 + 4 + ScanSteps + 1 + LeafW + 1 + 1 + 3 + Z0_W + 1;

  if (PipeDepth >= VertexDelay) begin : g_schedule_check
    $error("bpf_vertex_finder: the vertex strobe comes before the result");
  end

  if (SumW > VTX_SUM_W) begin : g_width_check
    $error("bpf_vertex_finder: window sums do not fit the vertex word");
  end

  if (ScanLeaves * ScanSteps != BINS) begin : g_scan_check
    $error("bpf_vertex_finder: the window scan must cover the bins in whole steps");
  end

  if (BINS < 8 || BINS > VTX_BINS || BINS != 1 << CentreW) begin : g_bins_check
    $error("bpf_vertex_finder: BINS must be a power of two from 8 to VTX_BINS");
  end

  if (LANES < 1 || LANES > num_kind_links(BUILD, KIND_TRACK)) begin : g_lanes_check
    $error("bpf_vertex_finder: LANES must be from 1 to the build's track links");
  end

  // Input register and the event's cuts
  logic                             in_valid_q;
  logic                             in_first_q;
  logic                             in_last_q;
  bpf_track_word_t [TrackLanes-1:0] in_track_q;
  logic            [           2:0] qual_min_q;
  bpf_pt_t                          pt_min_q;
  bpf_pt_t                          pt_sat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_first_q <= 1'b0;
      in_last_q  <= 1'b0;
      qual_min_q <= CFG_RESET.vtx_qual_min;
      pt_min_q   <= CFG_RESET.vtx_pt_min;
      pt_sat_q   <= CFG_RESET.vtx_pt_sat;
    end else begin
      in_valid_q <= row_valid_i;
      in_first_q <= row_valid_i && row_index_i == '0;
      in_last_q  <= row_valid_i && row_index_i == 6'(LastRow);
      if (row_valid_i && row_index_i == '0) begin
        qual_min_q <= cfg_i[row_tag_i.epoch].vtx_qual_min;
        pt_min_q   <= cfg_i[row_tag_i.epoch].vtx_pt_min;
        pt_sat_q   <= cfg_i[row_tag_i.epoch].vtx_pt_sat;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    in_track_q <= row_data_i[TrackFirst+:TrackLanes];
  end

  // Track selection, weight and bin
  logic                               take_valid_q;
  logic                               take_first_q;
  logic                               take_last_q;
  logic    [TrackLanes-1:0]           take_accept_q;
  logic    [TrackLanes-1:0][     6:0] take_bin_q;
  bpf_pt_t [TrackLanes-1:0]           take_weight_q;
  logic    [TrackLanes-1:0][PT_W+2:0] take_fine_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_valid_q  <= 1'b0;
      take_first_q  <= 1'b0;
      take_last_q   <= 1'b0;
      take_accept_q <= '0;
    end else begin
      take_valid_q <= in_valid_q;
      take_first_q <= in_first_q;
      take_last_q  <= in_last_q;
      for (int lane = 0; lane < TrackLanes; lane++) begin
        take_accept_q[lane] <= in_valid_q && in_track_q[lane].valid
            && in_track_q[lane].quality >= qual_min_q && in_track_q[lane].pt >= pt_min_q;
      end
    end
  end

  // z0 + 512 is z0 with its sign bit flipped: bin above, position in the bin below
  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < TrackLanes; lane++) begin
      logic    [Z0_W-1:0] offset_z0;
      bpf_pt_t            weight;

      offset_z0 = {~in_track_q[lane].z0[Z0_W-1], in_track_q[lane].z0[Z0_W-2:0]};
      weight = in_track_q[lane].pt < pt_sat_q ? in_track_q[lane].pt : pt_sat_q;
      take_bin_q[lane]    <= offset_z0[Z0_W-1:VTX_BIN_SHIFT];
      take_weight_q[lane] <= weight;
      take_fine_q[lane]   <= (PT_W + 3)'(weight) * (PT_W + 3)'(offset_z0[VTX_BIN_SHIFT-1:0]);
    end
  end

  // Histogram
  logic                       hist_done;
  logic [BINS-1:0][HistW-1:0] hist_weight;
  logic [BINS-1:0][FineW-1:0] hist_fine;

  bpf_vertex_histogram #(
      .LANES (TrackLanes),
      .HIST_W(HistW),
      .FINE_W(FineW),
      .BINS  (BINS)
  ) u_histogram (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .row_valid_i(take_valid_q),
      .row_first_i(take_first_q),
      .row_last_i (take_last_q),
      .accept_i   (take_accept_q),
      .bin_i      (take_bin_q),
      .weight_i   (take_weight_q),
      .fine_i     (take_fine_q),
      .done_o     (hist_done),
      .weight_o   (hist_weight),
      .fine_o     (hist_fine)
  );

  // Window scan, leaf i is centre i + 1
  //
  // The held histogram stays until the next event's last row, so we read it in ScanSteps clocks
  // rather than form all 126 sums at once. The last two leaves (126 and 127) are forced to zero,
  // and a zero sum never beats an earlier leaf.
  logic             scan_valid_q;
  logic             scan_first_q;
  logic [StepW-1:0] scan_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_valid_q <= 1'b0;
      scan_first_q <= 1'b0;
      scan_step_q  <= '0;
    end else begin
      scan_first_q <= hist_done;
      if (hist_done) begin
        scan_valid_q <= 1'b1;
        scan_step_q  <= '0;
      end else if (scan_valid_q) begin
        scan_valid_q <= scan_step_q != StepW'(ScanSteps - 1);
        scan_step_q  <= scan_step_q + 1'b1;
      end
    end
  end

  // Bins of one step, ScanLeaves + 2 of them
  logic [ScanLeaves+1:0][ScanSteps-1:0][HistW-1:0] scan_table;
  logic [ScanLeaves+1:0][    HistW-1:0]            scan_bin;

  for (genvar offset = 0; offset < ScanLeaves + 2; offset++) begin : g_scan_bin
    for (genvar step = 0; step < ScanSteps; step++) begin : g_step
      if (ScanLeaves * step + offset < BINS) begin : g_bin
        assign scan_table[offset][step] = hist_weight[ScanLeaves*step+offset];
      end else begin : g_past_end
        assign scan_table[offset][step] = '0;
      end
    end

    assign scan_bin[offset] = scan_table[offset][scan_step_q];
  end

  logic                            window_valid_q;
  logic                            window_first_q;
  logic [ScanLeaves-1:0][SumW-1:0] window_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_valid_q <= 1'b0;
      window_first_q <= 1'b0;
    end else begin
      window_valid_q <= scan_valid_q;
      window_first_q <= scan_first_q;
    end
  end

  for (genvar leaf = 0; leaf < ScanLeaves; leaf++) begin : g_window
    always_ff @(posedge clk_i) begin
      if (scan_valid_q) begin
        if ({scan_step_q, LeafW'(leaf)} < CentreW'(BINS - 2)) begin
          window_sum_q[leaf] <= SumW'(scan_bin[leaf]) + SumW'(scan_bin[leaf+1])
              + SumW'(scan_bin[leaf+2]);
        end else begin
          window_sum_q[leaf] <= '0;
        end
      end
    end
  end

  // Winning window
  logic               best_valid;
  logic [   SumW-1:0] best_sum;
  logic [CentreW-1:0] best_index;

  bpf_vertex_window_max #(
      .LEAVES(ScanLeaves),
      .STEPS (ScanSteps),
      .SUM_W (SumW)
  ) u_window_max (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(window_valid_q),
      .first_i(window_first_q),
      .sum_i  (window_sum_q),
      .valid_o(best_valid),
      .sum_o  (best_sum),
      .index_o(best_index)
  );

  // Bins of the winning window, leaf i is centre i + 1
  logic                          gather_valid_q;
  logic [CentreW-1:0]            gather_centre_q;
  logic [   SumW-1:0]            gather_sum_q;
  logic [  HistW-1:0]            gather_below_q;
  logic [  HistW-1:0]            gather_above_q;
  logic [        2:0][FineW-1:0] gather_fine_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_valid_q <= 1'b0;
    end else begin
      gather_valid_q <= best_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (best_valid) begin
      gather_centre_q  <= best_index + 1'b1;
      gather_sum_q     <= best_sum;
      gather_below_q   <= hist_weight[best_index];
      gather_above_q   <= hist_weight[best_index+2];
      gather_fine_q[0] <= hist_fine[best_index];
      gather_fine_q[1] <= hist_fine[best_index+1];
      gather_fine_q[2] <= hist_fine[best_index+2];
    end
  end

  // Numerator, one add or multiply per stage
  logic                       part_valid_q;
  logic                       event_valid_q;
  logic        [    SumW-1:0] event_sum_q;
  logic        [ProductW-1:0] product_q;
  logic signed [     HistW:0] slope_q;
  logic        [   FineW+1:0] fine_sum_q;
  logic                       scaled_valid_q;
  logic        [ProductW-1:0] scaled_q;
  logic        [   FineW+1:0] scaled_fine_q;
  logic                       num_valid_q;
  logic        [    NumW-1:0] num_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q   <= 1'b0;
      scaled_valid_q <= 1'b0;
      num_valid_q    <= 1'b0;
      event_valid_q  <= 1'b0;
      event_sum_q    <= '0;
    end else begin
      part_valid_q   <= gather_valid_q;
      scaled_valid_q <= part_valid_q;
      num_valid_q    <= scaled_valid_q;
      if (gather_valid_q) begin
        event_valid_q <= gather_sum_q != '0;
        event_sum_q   <= gather_sum_q;
      end
    end
  end

  // c x SW is at least H[c-1], so the sum stays non-negative
  logic signed [ProductW:0] scaled_wide;

  assign scaled_wide = $signed({1'b0, product_q}) + (ProductW + 1)'(slope_q);

  always_ff @(posedge clk_i) begin
    product_q <= ProductW'(gather_centre_q) * ProductW'(gather_sum_q);
    slope_q <= $signed({1'b0, gather_above_q}) - $signed({1'b0, gather_below_q});
    fine_sum_q <= (FineW + 2)'(gather_fine_q[0]) + (FineW + 2)'(gather_fine_q[1])
        + (FineW + 2)'(gather_fine_q[2]);
    scaled_q <= ProductW'(scaled_wide);
    scaled_fine_q <= fine_sum_q;
    num_q <= {scaled_q, 3'b000} + NumW'(scaled_fine_q);
  end

  // Floor division
  logic            divide_valid;
  logic [Z0_W-1:0] quotient;
  logic            exact;

  bpf_vertex_divider #(
      .DEN_W (SumW),
      .QUOT_W(Z0_W)
  ) u_divider (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(num_valid_q),
      .num_i  (num_q),
      .den_i  (event_sum_q),
      .valid_o(divide_valid),
      .quot_o (quotient),
      .exact_o(exact)
  );

  // Result, tag and the strobe delay line
  logic        [VertexDelay-2:0] pending_q;
  bpf_tag_t                      last_tag_q;
  bpf_tag_t                      read_tag_q;
  bpf_tag_t                      result_tag_q;
  bpf_vertex_t                   result_q;
  logic                          vertex_valid_q;
  bpf_tag_t                      vertex_tag_q;
  bpf_vertex_t                   vertex_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q      <= '0;
      last_tag_q     <= '0;
      read_tag_q     <= '0;
      result_tag_q   <= '0;
      result_q       <= '0;
      vertex_valid_q <= 1'b0;
      vertex_tag_q   <= '0;
      vertex_q       <= '0;
    end else begin
      pending_q <= {pending_q[VertexDelay-3:0], row_valid_i && row_index_i == 6'(LastRow)};
      if (row_valid_i && row_index_i == 6'(LastRow)) begin
        last_tag_q <= row_tag_i;
      end
      if (hist_done) begin
        read_tag_q <= last_tag_q;
      end
      if (divide_valid) begin
        result_tag_q <= read_tag_q;
        if (event_valid_q) begin
          result_q <= '{
              valid: 1'b1,
              z: {~quotient[Z0_W-1], quotient[Z0_W-2:0]},
              frac: !exact,
              sum_pt: VTX_SUM_W'(event_sum_q)
          };
        end else begin
          result_q <= '0;
        end
      end
      vertex_valid_q <= pending_q[VertexDelay-2];
      if (pending_q[VertexDelay-2]) begin
        vertex_q     <= result_q;
        vertex_tag_q <= result_tag_q;
      end
    end
  end

  assign vertex_o       = vertex_q;
  assign vertex_valid_o = vertex_valid_q;
  assign vertex_tag_o   = vertex_tag_q;

  // Row stream and schedule checks
  `BPF_ASSERT_KNOWN(RowValidKnown, row_valid_i, clk_i, rst_ni)
  `BPF_ASSERT(RowsInOrder, row_valid_i && row_index_i != '0 |-> $past(row_valid_i) && $past
                           (row_index_i) + 6'd1 == row_index_i, clk_i, rst_ni)
  `BPF_ASSERT(RowTagSteady, row_valid_i && row_index_i != '0 |-> row_tag_i == $past(row_tag_i),
              clk_i, rst_ni)
  `BPF_ASSERT(ResultBeforeStrobe, divide_valid |-> !pending_q[VertexDelay-2], clk_i, rst_ni)
  `BPF_ASSERT(ScaledNotNegative, part_valid_q |-> !scaled_wide[ProductW], clk_i, rst_ni)
  `BPF_ASSERT(VertexOnStrobe, vertex_valid_o |-> sched_i.vertex.pulse, clk_i, rst_ni)
  `BPF_ASSERT(StrobeHasVertex, sched_i.vertex.pulse |-> vertex_valid_o, clk_i, rst_ni)
  `BPF_ASSERT(VertexTagMatches, vertex_valid_o |-> vertex_tag_o == sched_i.vertex.tag, clk_i,
              rst_ni)
  `BPF_ASSERT(InvalidVertexIsZero, !vertex_o.valid |-> vertex_o == '0, clk_i, rst_ni)

endmodule
