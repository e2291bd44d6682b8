// Region engine: link stage, pile-up weighting, region sort and candidate buffer of one region.
// Each stage starts on its own schedule strobe and hands over to the next on the following
// strobe, so the wrapper only connects them. The global sorter reads the ranked candidates of an
// event from the buffer at {sequence parity, pair}.

`include "bpf_assert.svh"

module bpf_region_engine
  import bpf_pkg::*;
#(
    parameter int unsigned REGION = 0,
    // Reduced-size layout only, the defaults give the product. The link stage builds the first
    // LINK_* slots of each kind, the pile-up weighting PU_LANES pair lanes, and the sorter ranks
    // the candidates of the built slots and keeps RANKS of them.
    parameter int unsigned LINK_TRACKS = CAP_TRACK,
    parameter int unsigned LINK_HAD_CLUSTERS = CAP_HAD,
    parameter int unsigned LINK_EM_CLUSTERS = CAP_EM,
    parameter int unsigned LINK_MUONS = CAP_MUON,
    parameter int unsigned PU_LANES = CAP_TRACK,
    parameter int unsigned RANKS = REGION_TOP
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  bpf_cfg_t          [1:0] cfg_i,
    input  bpf_sched_t              sched_i,
    input  bpf_region_store_t       store_i,
    input  logic                    store_valid_i,
    input  bpf_tag_t                store_tag_i,
    input  bpf_vertex_t             vertex_i,
    input  logic                    vertex_valid_i,
    input  bpf_tag_t                vertex_tag_i,
    input  logic                    cand_rd_en_i,
    input  logic              [4:0] cand_rd_addr_i,
    output bpf_cand_t         [1:0] cand_rd_data_o,
    output logic              [1:0] cand_rd_corrected_o,
    output logic              [1:0] cand_rd_uncorrectable_o,
    output logic              [1:0] scrub_corrected_o
);

  localparam int unsigned SortInputs = LINK_TRACKS + LINK_HAD_CLUSTERS + LINK_EM_CLUSTERS;
  localparam int unsigned AddrW = $clog2(RANKS);

  bpf_linked_t                        linked;
  logic                               linked_valid;
  bpf_tag_t                           linked_tag;
  bpf_cand_t   [NUM_REGION_CANDS-1:0] cands;
  logic                               cands_valid;
  bpf_tag_t                           cands_tag;
  bpf_cand_t   [      SortInputs-1:0] sort_cands;
  logic                               wr_en;
  logic        [           AddrW-1:0] wr_addr;
  bpf_cand_t   [                 1:0] wr_data;
  logic        [           AddrW-1:0] rd_addr;

  if (REGION >= MAX_REGIONS) begin : g_region_check
    $error("bpf_region_engine: REGION %0d is beyond the largest build", REGION);
  end
  if (PU_LANES > LINK_TRACKS) begin : g_lane_check
    $error("bpf_region_engine: a pile-up lane above the built tracks would be pruned");
  end

  // Candidate slot of a sorter input. The built tracks, neutral hadrons and photons follow each
  // other in slot order, which is every candidate in the product.
  function automatic int unsigned cand_slot(int unsigned index);
    int unsigned slot;
    if (index < LINK_TRACKS) begin
      slot = index;
    end else if (index < LINK_TRACKS + LINK_HAD_CLUSTERS) begin
      slot = CAP_TRACK + index - LINK_TRACKS;
    end else begin
      slot = CAP_TRACK + CAP_HAD + index - LINK_TRACKS - LINK_HAD_CLUSTERS;
    end
    return slot;
  endfunction

  bpf_link_stage #(
      .TRACKS      (LINK_TRACKS),
      .HAD_CLUSTERS(LINK_HAD_CLUSTERS),
      .EM_CLUSTERS (LINK_EM_CLUSTERS),
      .MUONS       (LINK_MUONS)
  ) u_link (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .sched_i       (sched_i),
      .store_i       (store_i),
      .store_valid_i (store_valid_i),
      .store_tag_i   (store_tag_i),
      .linked_o      (linked),
      .linked_valid_o(linked_valid),
      .linked_tag_o  (linked_tag)
  );

  bpf_pu_weight #(
      .LANES(PU_LANES)
  ) u_pu (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .sched_i       (sched_i),
      .linked_i      (linked),
      .linked_valid_i(linked_valid),
      .linked_tag_i  (linked_tag),
      .vertex_i      (vertex_i),
      .vertex_valid_i(vertex_valid_i),
      .vertex_tag_i  (vertex_tag_i),
      .cands_o       (cands),
      .cands_valid_o (cands_valid),
      .cands_tag_o   (cands_tag)
  );

  for (genvar index = 0; index < SortInputs; index++) begin : g_sort_input
    assign sort_cands[index] = cands[cand_slot(index)];
  end

  bpf_region_sorter #(
      .INPUTS(SortInputs),
      .RANKS (RANKS)
  ) u_sorter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sched_i      (sched_i),
      .cands_i      (sort_cands),
      .cands_valid_i(cands_valid),
      .cands_tag_i  (cands_tag),
      .wr_en_o      (wr_en),
      .wr_addr_o    (wr_addr),
      .wr_data_o    (wr_data)
  );

  // Address {parity, pair}, which is the whole read address in the product
  assign rd_addr = {cand_rd_addr_i[4], cand_rd_addr_i[AddrW-2:0]};

  bpf_cand_buffer #(
      .RANKS(RANKS)
  ) u_buffer (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .wr_en_i           (wr_en),
      .wr_addr_i         (wr_addr),
      .wr_data_i         (wr_data),
      .rd_en_i           (cand_rd_en_i),
      .rd_addr_i         (rd_addr),
      .rd_data_o         (cand_rd_data_o),
      .rd_corrected_o    (cand_rd_corrected_o),
      .rd_uncorrectable_o(cand_rd_uncorrectable_o),
      .scrub_corrected_o (scrub_corrected_o)
  );

  // Handoffs between the stages
  `BPF_ASSERT(LinkedOnPu, linked_valid == sched_i.pu.pulse, clk_i, rst_ni)
  `BPF_ASSERT(LinkedTag, linked_valid |-> linked_tag == sched_i.pu.tag, clk_i, rst_ni)
  `BPF_ASSERT(CandsOnSort, cands_valid == sched_i.sort.pulse, clk_i, rst_ni)
  `BPF_ASSERT(CandsTag, cands_valid |-> cands_tag == sched_i.sort.tag, clk_i, rst_ni)
  `BPF_ASSERT(VertexOnStrobe,
              vertex_valid_i |-> sched_i.vertex.pulse && vertex_tag_i == sched_i.vertex.tag, clk_i,
              rst_ni)
  `BPF_ASSERT(StoreOnStrobe,
              store_valid_i |-> sched_i.store.pulse && store_tag_i == sched_i.store.tag, clk_i,
              rst_ni)

endmodule
