// Region membership of one lane.
// The object's phi is wrapped once into -720 to 719, then compared against the constant core and
// extended edges of every eta row and phi sector. The outputs are registered: the wrapped phi, the
// one core region and the halo regions (extended but not core) of a valid object. The forward
// build has its row edges on the offset eta and otherwise works like the large build.

`include "bpf_assert.svh"

module bpf_region_member
  import bpf_pkg::*;
#(
    parameter int unsigned BUILD = BUILD_SMALL
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              valid_i,
    input  bpf_eta_t                          eta_i,
    input  bpf_phi_t                          phi_i,
    output bpf_phi_t                          phi_o,
    output logic     [num_regions(BUILD)-1:0] core_o,
    output logic     [num_regions(BUILD)-1:0] halo_o
);

  localparam int unsigned NumRegions = num_regions(BUILD);
  localparam int unsigned NumRows = num_eta_rows(BUILD);
  localparam int signed SectorWidth = 2 * PHI_SECTOR_HALF;
  localparam bit Forward = BUILD == BUILD_FORWARD;
  localparam int signed RowEdgeLow = Forward ? FWD_ETA_EDGE_LOW : -ETA_EDGE;
  localparam int signed RowEdgeHigh = Forward ? FWD_ETA_EDGE_HIGH : ETA_EDGE;
  // A forward row is narrower than two halos, so its middle can reach all three rows
  localparam int unsigned MaxCopies = Forward ? 6 : 4;

  // Wrap once by a full turn
  // The functions set a result rather than return early, because Verilator's coverage does not
  // count an arm that ends in a return.
  function automatic int wrap(input int value);
    int wrapped;
    if (value < PHI_MIN) begin
      wrapped = value + PHI_PERIOD;
    end else if (value > PHI_MAX) begin
      wrapped = value - PHI_PERIOD;
    end else begin
      wrapped = value;
    end
    return wrapped;
  endfunction

  // Eta bands of a region row
  function automatic logic eta_core(input int row, input int eta);
    logic in_band;
    if (NumRows == 1) begin
      in_band = 1'b1;
    end else begin
      case (row)
        0: in_band = eta < RowEdgeLow;
        1: in_band = eta >= RowEdgeLow && eta < RowEdgeHigh;
        default: in_band = eta >= RowEdgeHigh;
      endcase
    end
    return in_band;
  endfunction

  function automatic logic eta_extended(input int row, input int eta);
    logic in_band;
    if (NumRows == 1) begin
      in_band = 1'b1;
    end else begin
      case (row)
        0: in_band = eta < RowEdgeLow + HALO;
        1: in_band = eta >= RowEdgeLow - HALO && eta < RowEdgeHigh + HALO;
        default: in_band = eta >= RowEdgeHigh - HALO;
      endcase
    end
    return in_band;
  endfunction

  int phi_wrapped;
  logic [NUM_PHI_SECTORS-1:0] sector_core;
  logic [NUM_PHI_SECTORS-1:0] sector_extended;
  logic [NumRegions-1:0] core;
  logic [NumRegions-1:0] extended;

  // Phi sectors, distance from the centre wrapped again
  always_comb begin
    int offset;

    phi_wrapped = wrap(int'(phi_i));
    for (int sector = 0; sector < NUM_PHI_SECTORS; sector++) begin
      offset = wrap(phi_wrapped - (sector - 1) * SectorWidth);
      sector_core[sector] = offset >= -PHI_SECTOR_HALF && offset < PHI_SECTOR_HALF;
      sector_extended[sector] = offset >= -PHI_SECTOR_HALF - HALO
          && offset < PHI_SECTOR_HALF + HALO;
    end
  end

  // Regions of the eta-phi grid
  always_comb begin
    for (int row = 0; row < NumRows; row++) begin
      for (int sector = 0; sector < NUM_PHI_SECTORS; sector++) begin
        core[NUM_PHI_SECTORS*row+sector] = valid_i && sector_core[sector] &&
            eta_core(row, int'(eta_i));
        extended[NUM_PHI_SECTORS*row+sector] = valid_i && sector_extended[sector] &&
            eta_extended(row, int'(eta_i));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_o <= '0;
      halo_o <= '0;
    end else begin
      core_o <= core;
      halo_o <= extended & ~core;
    end
  end

  always_ff @(posedge clk_i) begin
    phi_o <= PHI_W'(phi_wrapped);
  end

  `BPF_ASSERT(OneCoreRegion, valid_i |-> $onehot(core), clk_i, rst_ni)
  `BPF_ASSERT(NoCoreWhenNull, !valid_i |-> core == '0 && extended == '0, clk_i, rst_ni)
  `BPF_ASSERT(CoreInsideExtended, (core & ~extended) == '0, clk_i, rst_ni)
  `BPF_ASSERT(CopiesBounded, $countones(extended) <= MaxCopies, clk_i, rst_ni)
  `BPF_ASSERT(WrappedPhiInRange, phi_wrapped >= PHI_MIN && phi_wrapped <= PHI_MAX, clk_i, rst_ni)

endmodule
