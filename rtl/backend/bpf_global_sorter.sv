// Global sort, which merges the regions' top 32 lists into the event's ranks 0 to 127.
// From the merge strobe every region's candidate buffer is read at one shared address per clock,
// and each list streams into the leaf queues of a tree of two-wide merge nodes. Every node runs a
// 64-clock window two clocks ahead of its consumer, so the root sends its 64 pairs on consecutive
// clocks at a fixed offset from the strobe. A word lost to a double-bit error keeps the sort key of
// the rank above it in its region, so the list stays sorted, and it is sent as a null word.

`include "bpf_assert.svh"

module bpf_global_sorter #(
    parameter int unsigned BUILD   = bpf_pkg::BUILD_SMALL,
    // Regions merged and pairs read per region. Fewer is only for a reduced-size layout.
    parameter int unsigned REGIONS = bpf_pkg::num_regions(BUILD),
    parameter int unsigned PAIRS   = bpf_pkg::REGION_TOP / 2
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  bpf_pkg::bpf_sched_t                                    sched_i,
    output logic                                                   cand_rd_en_o,
    output logic                [                        4:0]      cand_rd_addr_o,
    input  bpf_pkg::bpf_cand_t  [                REGIONS-1:0][1:0] cand_rd_data_i,
    input  logic                [                REGIONS-1:0][1:0] cand_rd_corrected_i,
    input  logic                [                REGIONS-1:0][1:0] cand_rd_uncorrectable_i,
    output logic                                                   merge_valid_o,
    output logic                [                        5:0]      merge_index_o,
    output bpf_pkg::bpf_cand_t  [                        1:0]      merge_data_o,
    output bpf_pkg::bpf_tag_t                                      merge_tag_o,
    output logic                                                   report_valid_o,
    output bpf_pkg::bpf_tag_t                                      report_tag_o,
    output logic                                                   report_uncorrectable_o,
    output logic                [bpf_pkg::CB_CORRECTED_W-1:0]      report_corrected_o
);

  import bpf_pkg::*;

  localparam int unsigned NumRegions = REGIONS;
  localparam int unsigned NumNodes = NumRegions - 1;
  localparam int unsigned NumStreams = NumRegions + NumNodes;
  localparam int unsigned RootNode = NumNodes - 1;
  localparam int unsigned RootStream = NumStreams - 1;
  localparam int unsigned RegionPairs = PAIRS;
  localparam int unsigned OutPairs = GLOBAL_TOP / 2;
  localparam int unsigned NodeDepth = 4;
  localparam int unsigned NodeLatency = 2;

  // Sort key above the candidate word: live, valid, pT, inverted region, inverted rank
  localparam int unsigned RegionWidth = 4;
  localparam int unsigned RankWidth = 5;
  localparam int unsigned KeyWidth = 2 + PT_W + RegionWidth + RankWidth;
  localparam int unsigned ElementWidth = KeyWidth + WORD_W;

  if (REGIONS < 2 || REGIONS > num_regions(BUILD)) begin : g_regions_check
    $error("bpf_global_sorter: REGIONS must be from 2 to the build's region count");
  end

  if (PAIRS < 2 || PAIRS > REGION_TOP / 2) begin : g_pairs_check
    $error("bpf_global_sorter: PAIRS must be from 2 to REGION_TOP / 2");
  end

  typedef logic [ElementWidth-1:0] element_t;
  typedef element_t [1:0] element_pair_t;

  // Tree shape: adjacent streams are paired round by round, an odd one waits for the next round
  function automatic int unsigned tree_child(int unsigned node, int unsigned side);
    int unsigned list[MAX_REGIONS];
    int unsigned next_list[MAX_REGIONS];
    int unsigned count;
    int unsigned next_count;
    int unsigned id;
    int unsigned child;

    for (int unsigned i = 0; i < MAX_REGIONS; i++) begin
      list[i] = i;
      next_list[i] = 0;
    end
    count = NumRegions;
    id = NumRegions;
    child = 0;
    for (int unsigned round = 0; round < MAX_REGIONS; round++) begin
      if (count > 1) begin
        next_count = 0;
        for (int unsigned i = 0; i + 1 < count; i += 2) begin
          if (id == NumRegions + node) begin
            child = list[i+side];
          end
          next_list[next_count] = id;
          next_count++;
          id++;
        end
        if (count % 2 == 1) begin
          next_list[next_count] = list[count-1];
          next_count++;
        end
        list  = next_list;
        count = next_count;
      end
    end
    return child;
  endfunction

  function automatic int unsigned tree_parent(int unsigned stream);
    int unsigned parent;

    parent = RootNode;
    for (int unsigned node = 0; node < NumNodes; node++) begin
      if (tree_child(node, 0) == stream || tree_child(node, 1) == stream) begin
        parent = node;
      end
    end
    return parent;
  endfunction

  function automatic int unsigned tree_side(int unsigned stream);
    return (tree_child(tree_parent(stream), 1) == stream) ? 1 : 0;
  endfunction

  function automatic int unsigned node_depth(int unsigned node);
    int unsigned depth;
    int unsigned current;

    depth   = 0;
    current = node;
    for (int unsigned step = 0; step < MAX_REGIONS; step++) begin
      if (current != RootNode) begin
        current = tree_parent(NumRegions + current);
        depth++;
      end
    end
    return depth;
  endfunction

  function automatic int unsigned tree_height();
    int unsigned height;

    height = 0;
    for (int unsigned node = 0; node < NumNodes; node++) begin
      if (node_depth(node) > height) begin
        height = node_depth(node);
      end
    end
    return height;
  endfunction

  // Schedule, counted from the merge strobe
  localparam int unsigned FirstWindow = CB_READ_LATENCY + 1;
  localparam int unsigned RootWindow = FirstWindow + NodeLatency * tree_height();

  function automatic int unsigned node_window(int unsigned node);
    return RootWindow - NodeLatency * node_depth(node);
  endfunction

  // Strobe delay line
  logic     [RootWindow:1] strobe_q;
  logic     [RootWindow:0] strobe;
  bpf_tag_t                tag_q;
  bpf_tag_t                out_tag_q;
  logic     [         6:0] gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_q <= '0;
    end else begin
      strobe_q <= strobe[RootWindow-1:0];
    end
  end

  assign strobe = {strobe_q, sched_i.merge.pulse};

  always_ff @(posedge clk_i) begin
    if (sched_i.merge.pulse) begin
      tag_q <= sched_i.merge.tag;
    end
    if (strobe[RootWindow]) begin
      out_tag_q <= tag_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= 7'd127;
    end else if (sched_i.merge.pulse) begin
      gap_q <= 7'd1;
    end else if (gap_q != 7'd127) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  `BPF_ASSERT(StrobeSpacing, sched_i.merge.pulse |-> gap_q >= 7'(SLOT_CLOCKS), clk_i, rst_ni)

  // Candidate buffer reads, every region at one address
  logic       reading_q;
  logic [3:0] read_pair_q;
  logic       read_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q   <= 1'b0;
      read_pair_q <= '0;
      read_bank_q <= 1'b0;
    end else if (sched_i.merge.pulse) begin
      reading_q   <= 1'b1;
      read_pair_q <= 4'd1;
      read_bank_q <= sched_i.merge.tag.seq[0];
    end else if (reading_q) begin
      reading_q   <= (read_pair_q != 4'(RegionPairs - 1));
      read_pair_q <= read_pair_q + 1'b1;
    end
  end

  assign cand_rd_en_o = sched_i.merge.pulse || reading_q;
  assign cand_rd_addr_o = sched_i.merge.pulse ? {sched_i.merge.tag.seq[0], 4'd0} :
      {read_bank_q, read_pair_q};

  // Read data returns CB_READ_LATENCY clocks later
  logic [CB_READ_LATENCY-1:0]      return_valid_q;
  logic [CB_READ_LATENCY-1:0][3:0] return_pair_q;
  logic                            arrive_valid;
  logic [                3:0]      arrive_pair;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_valid_q <= '0;
      return_pair_q  <= '0;
    end else begin
      return_valid_q <= {return_valid_q[CB_READ_LATENCY-2:0], cand_rd_en_o};
      return_pair_q  <= {return_pair_q[CB_READ_LATENCY-2:0], cand_rd_addr_o[3:0]};
    end
  end

  assign arrive_valid = return_valid_q[CB_READ_LATENCY-1];
  assign arrive_pair  = return_pair_q[CB_READ_LATENCY-1];

  // Leaf elements with their sort keys
  element_pair_t leaf_pair[NumRegions];

  for (genvar region = 0; region < NumRegions; region++) begin : g_leaf
    logic          [1:0] key_valid;
    bpf_pt_t       [1:0] key_pt;
    logic          [1:0] present;
    element_pair_t       pair;
    logic                prev_valid_q;
    bpf_pt_t             prev_pt_q;

    always_comb begin
      logic    above_valid;
      bpf_pt_t above_pt;

      above_valid = (arrive_pair == '0) ? 1'b1 : prev_valid_q;
      above_pt    = (arrive_pair == '0) ? '1 : prev_pt_q;
      for (int half = 0; half < 2; half++) begin
        present[half] = cand_rd_data_i[region][half].valid
            && !cand_rd_uncorrectable_i[region][half];
        if (cand_rd_uncorrectable_i[region][half]) begin
          key_valid[half] = above_valid;
          key_pt[half]    = above_pt;
        end else begin
          key_valid[half] = present[half];
          key_pt[half]    = present[half] ? cand_rd_data_i[region][half].pt : '0;
        end
        above_valid = key_valid[half];
        above_pt = key_pt[half];
        pair[half] = {
          1'b1,
          key_valid[half],
          key_pt[half],
          ~RegionWidth'(region),
          ~{arrive_pair, 1'(half)},
          present[half] ? cand_rd_data_i[region][half] : '0
        };
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        prev_valid_q <= 1'b0;
        prev_pt_q    <= '0;
      end else if (arrive_valid) begin
        prev_valid_q <= key_valid[1];
        prev_pt_q    <= key_pt[1];
      end
    end

    assign leaf_pair[region] = pair;

    // Each list arrives sorted by the region rule
    `BPF_ASSERT(ListSorted,
                arrive_valid |->
                {key_valid[0], key_pt[0]} >= {key_valid[1], key_pt[1]} &&
                (arrive_pair == '0 ||
                 {prev_valid_q, prev_pt_q} >= {key_valid[0], key_pt[0]}),
                clk_i, rst_ni)
  end

  // Streams: the leaves, then one per node
  logic                stream_push  [NumStreams];
  logic                stream_flush [NumStreams];
  element_pair_t       stream_data  [NumStreams];
  logic                node_start   [  NumNodes];
  logic          [1:0] node_a_popped[  NumNodes];
  logic          [1:0] node_b_popped[  NumNodes];

  // A leaf waits until two clocks before its consumer window, so the consumer has finished the
  // previous event before the leaf queue is flushed.
  for (genvar region = 0; region < NumRegions; region++) begin : g_leaf_delay
    localparam int unsigned Delay = node_window(tree_parent(region)) - FirstWindow;

    if (Delay == 0) begin : g_direct
      assign stream_push[region]  = arrive_valid;
      assign stream_flush[region] = arrive_valid && (arrive_pair == '0);
      assign stream_data[region]  = leaf_pair[region];
    end else begin : g_delayed
      logic          [Delay-1:0] valid_q;
      logic          [Delay-1:0] first_q;
      element_pair_t             data_q  [Delay];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q <= '0;
          first_q <= '0;
        end else begin
          valid_q[0] <= arrive_valid;
          first_q[0] <= arrive_valid && (arrive_pair == '0);
          for (int stage = 1; stage < Delay; stage++) begin
            valid_q[stage] <= valid_q[stage-1];
            first_q[stage] <= first_q[stage-1];
          end
        end
      end

      always_ff @(posedge clk_i) begin
        data_q[0] <= leaf_pair[region];
        for (int stage = 1; stage < Delay; stage++) begin
          data_q[stage] <= data_q[stage-1];
        end
      end

      assign stream_push[region]  = valid_q[Delay-1];
      assign stream_flush[region] = first_q[Delay-1];
      assign stream_data[region]  = data_q[Delay-1];
    end
  end

  // Merge tree
  for (genvar node = 0; node < NumNodes; node++) begin : g_node
    localparam int unsigned ChildA = tree_child(node, 0);
    localparam int unsigned ChildB = tree_child(node, 1);
    localparam bit LeafA = ChildA < NumRegions;
    localparam bit LeafB = ChildB < NumRegions;
    localparam bit IsRoot = node == RootNode;

    logic [1:0] out_popped;

    if (IsRoot) begin : g_root
      assign out_popped = '0;
    end else begin : g_inner
      localparam int unsigned Parent = tree_parent(NumRegions + node);

      if (tree_side(NumRegions + node) == 0) begin : g_side_a
        assign out_popped = node_a_popped[Parent];
      end else begin : g_side_b
        assign out_popped = node_b_popped[Parent];
      end
    end

    assign node_start[node]              = strobe[node_window(node)];
    assign stream_flush[NumRegions+node] = node_start[node];

    bpf_merge_node #(
        .KEY_W     (KeyWidth),
        .WIDTH     (ElementWidth),
        .A_DEPTH   (LeafA ? RegionPairs : NodeDepth),
        .A_LIMIT   (LeafA ? RegionPairs : 0),
        .B_DEPTH   (LeafB ? RegionPairs : NodeDepth),
        .B_LIMIT   (LeafB ? RegionPairs : 0),
        .OUT_CREDIT(IsRoot ? 0 : NodeDepth),
        .WINDOW    (OutPairs)
    ) u_node (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .start_i     (node_start[node]),
        .a_flush_i   (stream_flush[ChildA]),
        .a_push_i    (stream_push[ChildA]),
        .a_data_i    (stream_data[ChildA]),
        .a_popped_o  (node_a_popped[node]),
        .b_flush_i   (stream_flush[ChildB]),
        .b_push_i    (stream_push[ChildB]),
        .b_data_i    (stream_data[ChildB]),
        .b_popped_o  (node_b_popped[node]),
        .out_valid_o (stream_push[NumRegions+node]),
        .out_data_o  (stream_data[NumRegions+node]),
        .out_popped_i(out_popped)
    );
  end

  // Root output
  logic                     merge_valid_q;
  logic      [         5:0] merge_index_q;
  logic      [         5:0] out_count_q;
  bpf_cand_t [         1:0] merge_data_q;
  logic      [KeyWidth-1:0] root_key_0;
  logic      [KeyWidth-1:0] root_key_1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_valid_q <= 1'b0;
      merge_index_q <= '0;
      out_count_q   <= '0;
    end else begin
      merge_valid_q <= stream_push[RootStream];
      if (strobe[RootWindow]) begin
        out_count_q <= '0;
      end else if (stream_push[RootStream]) begin
        merge_index_q <= out_count_q;
        out_count_q   <= out_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stream_push[RootStream]) begin
      merge_data_q[0] <= stream_data[RootStream][0][WORD_W-1:0];
      merge_data_q[1] <= stream_data[RootStream][1][WORD_W-1:0];
    end
  end

  assign merge_valid_o = merge_valid_q;
  assign merge_index_o = merge_index_q;
  assign merge_data_o  = merge_data_q;
  assign merge_tag_o   = out_tag_q;
  assign root_key_0    = stream_data[RootStream][0][ElementWidth-1-:KeyWidth];
  assign root_key_1    = stream_data[RootStream][1][ElementWidth-1-:KeyWidth];

  // The root never holds back, so its window gives exactly the 64 pairs
  `BPF_ASSERT(RootStartsClean, strobe[RootWindow] |-> !stream_push[RootStream], clk_i, rst_ni)
  `BPF_ASSERT(RootPairCount, merge_valid_q && merge_index_q != 6'(OutPairs - 1) |=> merge_valid_q,
              clk_i, rst_ni)
  `BPF_ASSERT(RootFirstIndex, merge_valid_q && !$past(merge_valid_q) |-> merge_index_q == '0,
              clk_i, rst_ni)
  `BPF_ASSERT(RootSentinelLast,
              stream_push[RootStream] && !root_key_0[KeyWidth-1] |-> !root_key_1[KeyWidth-1],
              clk_i, rst_ni)

  // ECC report, one per event once the reads are in
  logic                      flags_valid_q;
  logic                      flags_first_q;
  logic                      flags_last_q;
  logic [  2*NumRegions-1:0] flags_corrected_q;
  logic                      flags_uncorrectable_q;
  logic [CB_CORRECTED_W-1:0] corrected_count_q;
  logic                      uncorrectable_q;
  logic [CB_CORRECTED_W-1:0] corrected_sum;
  logic                      uncorrectable_sum;
  logic                      report_valid_q;
  logic                      report_uncorrectable_q;
  logic [CB_CORRECTED_W-1:0] report_corrected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_valid_q         <= 1'b0;
      flags_first_q         <= 1'b0;
      flags_last_q          <= 1'b0;
      flags_corrected_q     <= '0;
      flags_uncorrectable_q <= 1'b0;
    end else begin
      flags_valid_q         <= arrive_valid;
      flags_first_q         <= arrive_valid && (arrive_pair == '0);
      flags_last_q          <= arrive_valid && (arrive_pair == 4'(RegionPairs - 1));
      flags_corrected_q     <= arrive_valid ? cand_rd_corrected_i : '0;
      flags_uncorrectable_q <= arrive_valid && (|cand_rd_uncorrectable_i);
    end
  end

  assign corrected_sum = (flags_first_q ? '0 : corrected_count_q) + CB_CORRECTED_W'($countones(
      flags_corrected_q
  ));
  assign uncorrectable_sum = (!flags_first_q && uncorrectable_q) || flags_uncorrectable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_count_q      <= '0;
      uncorrectable_q        <= 1'b0;
      report_valid_q         <= 1'b0;
      report_uncorrectable_q <= 1'b0;
      report_corrected_q     <= '0;
    end else begin
      if (flags_valid_q) begin
        corrected_count_q <= corrected_sum;
        uncorrectable_q   <= uncorrectable_sum;
      end
      report_valid_q <= flags_last_q;
      if (flags_last_q) begin
        report_uncorrectable_q <= uncorrectable_sum;
        report_corrected_q     <= corrected_sum;
      end
    end
  end

  assign report_valid_o         = report_valid_q;
  assign report_tag_o           = tag_q;
  assign report_uncorrectable_o = report_uncorrectable_q;
  assign report_corrected_o     = report_corrected_q;

  `BPF_ASSERT(ReportAfterReads, report_valid_q |-> !reading_q && !arrive_valid, clk_i, rst_ni)
  `BPF_ASSERT(ReadAddressKnown, cand_rd_en_o |-> !$isunknown(cand_rd_addr_o), clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(MergeValidKnown, merge_valid_o, clk_i, rst_ni)

  // Only the merge strobe is used, and a leaf feeding the root leaves one pop port open
  logic unused_inputs;
  assign unused_inputs = ^{sched_i, node_b_popped[RootNode], node_a_popped[RootNode]};

endmodule
