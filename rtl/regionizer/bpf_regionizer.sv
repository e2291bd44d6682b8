// Regionizer: sorts the objects of the row stream into the region stores.
// Each row is registered, every lane gets its core and halo regions from bpf_region_member, and one
// bpf_region_slots per region and kind allocates slots and writes the copies into the store bank of
// the event's sequence parity. The bank, the event tag and the drop counts are shown from
// W + T_STORE for one slot period, while the other bank takes the next event. Each track lane
// compares its saturated |d0| with DISP_D0 of the row's epoch once, so the core copy and every halo
// copy of a track carry the same displaced flag. The forward build has no track or muon links, and
// we leave out their lanes and allocators and show their slots and counts as zero.

`include "bpf_assert.svh"

module bpf_regionizer
  import bpf_pkg::*;
#(
    parameter int unsigned BUILD = BUILD_SMALL,
    // Regions and slots built. Fewer than the product's is only for a reduced-size layout.
    parameter int unsigned REGIONS = num_regions(BUILD),
    parameter int unsigned TRACK_CAP = CAP_TRACK,
    parameter int unsigned HAD_CAP = CAP_HAD,
    parameter int unsigned EM_CAP = CAP_EM,
    parameter int unsigned MUON_CAP = CAP_MUON,
    // One region's store, laid out as bpf_region_store_t
    localparam int unsigned TrackSlotW = $bits(bpf_trk_t),
    localparam int unsigned CaloSlotW = $bits(bpf_calo_t),
    localparam int unsigned MuonSlotW = $bits(bpf_mu_t),
    localparam int unsigned StoreW = TRACK_CAP * TrackSlotW + (HAD_CAP + EM_CAP) * CaloSlotW
        + MUON_CAP * MuonSlotW
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  row_valid_i,
    input  logic               [                 5:0]             row_index_i,
    input  bpf_word_t          [num_links(BUILD)-1:0]             row_data_i,
    input  bpf_tag_t                                              row_tag_i,
    // Only the displacement threshold is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  bpf_cfg_t           [                 1:0]             cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Only the store strobe is used, by the schedule checks
    /* verilator lint_off UNUSEDSIGNAL */
    input  bpf_sched_t                                            sched_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic               [         REGIONS-1:0][StoreW-1:0] store_o,
    output logic                                                  store_valid_o,
    output bpf_tag_t                                              store_tag_o,
    output bpf_region_report_t [         REGIONS-1:0]             report_o
);

  localparam int unsigned NumLinks = num_links(BUILD);
  localparam int unsigned GridRegions = num_regions(BUILD);
  localparam int unsigned NumRegions = REGIONS;
  localparam int unsigned LastRow = PAYLOAD_WORDS - 1;
  // Clocks from the last row at the input to the store strobe
  localparam int unsigned StoreDelay = T_STORE - T_ROW0 - LastRow;
  // Input register, membership, ranks, slots, bank write
  localparam int unsigned PipeDepth = 5;

  localparam int unsigned TrackFirst = first_link(BUILD, KIND_TRACK);
  localparam int unsigned HadFirst = first_link(BUILD, KIND_HAD);
  localparam int unsigned EmFirst = first_link(BUILD, KIND_EM);
  localparam int unsigned MuonFirst = first_link(BUILD, KIND_MUON);
  localparam int unsigned TrackLanes = num_kind_links(BUILD, KIND_TRACK);
  localparam int unsigned HadLanes = num_kind_links(BUILD, KIND_HAD);
  localparam int unsigned EmLanes = num_kind_links(BUILD, KIND_EM);
  localparam int unsigned MuonLanes = num_kind_links(BUILD, KIND_MUON);

  if (StoreDelay < PipeDepth) begin : g_schedule_check
    $error("bpf_regionizer: the store strobe comes before the last row is written");
  end

  if (REGIONS < 1 || REGIONS > GridRegions) begin : g_regions_check
    $error("bpf_regionizer: REGIONS must be from 1 to num_regions(BUILD)");
  end

  // A slot index needs at least one bit
  if (TRACK_CAP < 2 || TRACK_CAP > CAP_TRACK || HAD_CAP < 2 || HAD_CAP > CAP_HAD
      || EM_CAP < 2 || EM_CAP > CAP_EM || MUON_CAP < 2 || MUON_CAP > CAP_MUON)
  begin : g_cap_check
    $error("bpf_regionizer: every capacity must be from 2 to the product's");
  end

  localparam bit ProductCaps = TRACK_CAP == CAP_TRACK && HAD_CAP == CAP_HAD && EM_CAP == CAP_EM
      && MUON_CAP == CAP_MUON;

  if (ProductCaps && StoreW != $bits(bpf_region_store_t)) begin : g_store_check
    $error("bpf_regionizer: the store port no longer matches bpf_region_store_t");
  end

  // Input register
  logic                     in_valid_q;
  logic      [         5:0] in_index_q;
  logic                     in_bank_q;
  logic                     in_epoch_q;
  bpf_word_t [NumLinks-1:0] in_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_index_q <= '0;
      in_bank_q  <= 1'b0;
      in_epoch_q <= 1'b0;
    end else begin
      in_valid_q <= row_valid_i;
      in_index_q <= row_index_i;
      in_bank_q  <= row_tag_i.seq[0];
      in_epoch_q <= row_tag_i.epoch;
    end
  end

  always_ff @(posedge clk_i) begin
    in_data_q <= row_data_i;
  end

  // Membership
  logic                                      member_valid_q;
  logic                                      member_first_q;
  logic                                      member_bank_q;
  // Only the track lanes read the epoch
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                      member_epoch_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [         5:0]                  member_index_q;
  bpf_word_t [NumLinks-1:0]                  member_data_q;
  bpf_phi_t  [NumLinks-1:0]                  member_phi;
  // A reduced-size layout leaves the regions above REGIONS unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [NumLinks-1:0][GridRegions-1:0] member_core;
  logic      [NumLinks-1:0][GridRegions-1:0] member_halo;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar link = 0; link < NumLinks; link++) begin : g_member
    bpf_region_member #(
        .BUILD(BUILD)
    ) u_member (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(in_valid_q && in_data_q[link][WORD_W-1]),
        .eta_i  (in_data_q[link][46:36]),
        .phi_i  (in_data_q[link][35:25]),
        .phi_o  (member_phi[link]),
        .core_o (member_core[link]),
        .halo_o (member_halo[link])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_valid_q <= 1'b0;
      member_first_q <= 1'b0;
      member_bank_q  <= 1'b0;
      member_epoch_q <= 1'b0;
      member_index_q <= '0;
    end else begin
      member_valid_q <= in_valid_q;
      member_first_q <= in_valid_q && in_index_q == '0;
      member_bank_q  <= in_bank_q;
      member_epoch_q <= in_epoch_q;
      member_index_q <= in_index_q;
    end
  end

  always_ff @(posedge clk_i) begin
    member_data_q <= in_data_q;
  end

  // Store entries without the valid and core bits, which the allocators add
  localparam int unsigned CaloW = CaloSlotW - 2;

  logic [NumRegions-1:0][TRACK_CAP-1:0][TrackSlotW-1:0] track_slot;
  logic [NumRegions-1:0][MUON_CAP-1:0][MuonSlotW-1:0] muon_slot;
  logic show_q;
  logic [NumRegions-1:0][NUM_KINDS-1:0][DROP_COUNT_W-1:0] trunc_count;
  logic [NumRegions-1:0][NUM_KINDS-1:0][DROP_COUNT_W-1:0] drop_count;

  // Track lanes
  if (TrackLanes > 0) begin : g_track
    localparam int unsigned TrackW = TrackSlotW - 2;

    logic [D0_MAG_W-1:0] disp_d0;
    logic [TrackLanes-1:0] track_displaced;
    logic [TrackLanes-1:0][TrackW-1:0] track_entry;
    logic [1:0][TrackLanes-1:0][TrackW-1:0] track_entry_q;

    // Read two clocks after the row, which is safe because a bank is never written while events
    // of its epoch are in flight
    assign disp_d0 = cfg_i[member_epoch_q].disp_d0;

    // Valid, raw phi, d0 and reserved bits of the words are not copied
    /* verilator lint_off UNUSEDSIGNAL */
    always_comb begin
      bpf_track_word_t                track_word;
      logic            [D0_MAG_W-1:0] d0_magnitude;

      for (int lane = 0; lane < TrackLanes; lane++) begin
        track_word = member_data_q[TrackFirst+lane];

        // Saturated |d0|, where -1024 counts as 1023
        if (!track_word.d0[D0_W-1]) begin
          d0_magnitude = track_word.d0[D0_MAG_W-1:0];
        end else if (track_word.d0[D0_MAG_W-1:0] == '0) begin
          d0_magnitude = '1;
        end else begin
          d0_magnitude = D0_MAG_W'(-track_word.d0);
        end
        track_displaced[lane] = d0_magnitude > disp_d0;

        track_entry[lane] = {
          member_index_q,
          4'(TrackFirst + lane),
          track_word.pt,
          track_word.eta,
          member_phi[TrackFirst+lane],
          track_word.z0,
          track_word.charge,
          track_word.quality,
          track_displaced[lane]
        };
      end
    end
    /* verilator lint_on UNUSEDSIGNAL */

    always_ff @(posedge clk_i) begin
      track_entry_q <= {track_entry_q[0], track_entry};
    end

    for (genvar region = 0; region < NumRegions; region++) begin : g_slots
      logic [TrackLanes-1:0] core;
      logic [TrackLanes-1:0] halo;

      for (genvar lane = 0; lane < TrackLanes; lane++) begin : g_lane
        assign core[lane] = member_core[TrackFirst+lane][region];
        assign halo[lane] = member_halo[TrackFirst+lane][region];
      end

      bpf_region_slots #(
          .CAP  (TRACK_CAP),
          .LANES(TrackLanes),
          .WIDTH(TrackSlotW)
      ) u_track (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .row_valid_i(member_valid_q),
          .row_first_i(member_first_q),
          .bank_i     (member_bank_q),
          .core_i     (core),
          .halo_i     (halo),
          .entry_i    (track_entry_q[1]),
          .show_i     (show_q),
          .slot_o     (track_slot[region]),
          .trunc_o    (trunc_count[region][KIND_TRACK]),
          .drop_o     (drop_count[region][KIND_TRACK])
      );
    end

    // Displaced flag against the signed form of the rule, d0 > DISP_D0 or d0 < -DISP_D0, which
    // would flag d0 = -1024 at DISP_D0 = 1023 without the saturation
    for (genvar lane = 0; lane < TrackLanes; lane++) begin : g_flag_check
      bpf_d0_t d0;

      assign d0 = member_data_q[TrackFirst+lane][D0_W-1:0];

      `BPF_ASSERT(DisplacedFlagRule,
                  member_valid_q |-> track_displaced[lane] == (disp_d0 != '1
                  && (int'(d0) > int'(disp_d0) || int'(d0) < -int'(disp_d0))),
                  clk_i, rst_ni)
    end

    `BPF_ASSERT(NoFlagAtMaxThreshold, member_valid_q && disp_d0 == '1 |-> track_displaced == '0,
                clk_i, rst_ni)
    `BPF_COVER(DisplacedTrackSeen, member_valid_q && track_displaced != '0, clk_i, rst_ni)
  end else begin : g_no_track
    for (genvar region = 0; region < NumRegions; region++) begin : g_slots
      assign track_slot[region] = '0;
      assign trunc_count[region][KIND_TRACK] = '0;
      assign drop_count[region][KIND_TRACK] = '0;
    end
  end

  // Muon lanes
  if (MuonLanes > 0) begin : g_muon
    localparam int unsigned MuonW = MuonSlotW - 2;

    logic [MuonLanes-1:0][MuonW-1:0] muon_entry;
    logic [1:0][MuonLanes-1:0][MuonW-1:0] muon_entry_q;

    // Valid, raw phi and reserved bits of the words are not copied
    /* verilator lint_off UNUSEDSIGNAL */
    always_comb begin
      bpf_muon_word_t muon_word;

      for (int lane = 0; lane < MuonLanes; lane++) begin
        muon_word = member_data_q[MuonFirst+lane];
        muon_entry[lane] = {
          member_index_q,
          4'(MuonFirst + lane),
          muon_word.pt,
          muon_word.eta,
          member_phi[MuonFirst+lane],
          muon_word.charge,
          muon_word.quality
        };
      end
    end
    /* verilator lint_on UNUSEDSIGNAL */

    always_ff @(posedge clk_i) begin
      muon_entry_q <= {muon_entry_q[0], muon_entry};
    end

    for (genvar region = 0; region < NumRegions; region++) begin : g_slots
      logic [MuonLanes-1:0] core;
      logic [MuonLanes-1:0] halo;

      for (genvar lane = 0; lane < MuonLanes; lane++) begin : g_lane
        assign core[lane] = member_core[MuonFirst+lane][region];
        assign halo[lane] = member_halo[MuonFirst+lane][region];
      end

      bpf_region_slots #(
          .CAP  (MUON_CAP),
          .LANES(MuonLanes),
          .WIDTH(MuonSlotW)
      ) u_muon (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .row_valid_i(member_valid_q),
          .row_first_i(member_first_q),
          .bank_i     (member_bank_q),
          .core_i     (core),
          .halo_i     (halo),
          .entry_i    (muon_entry_q[1]),
          .show_i     (show_q),
          .slot_o     (muon_slot[region]),
          .trunc_o    (trunc_count[region][KIND_MUON]),
          .drop_o     (drop_count[region][KIND_MUON])
      );
    end
  end else begin : g_no_muon
    for (genvar region = 0; region < NumRegions; region++) begin : g_slots
      assign muon_slot[region] = '0;
      assign trunc_count[region][KIND_MUON] = '0;
      assign drop_count[region][KIND_MUON] = '0;
    end
  end

  // Hadronic and EM lanes
  logic [HadLanes-1:0][CaloW-1:0] had_entry;
  logic [ EmLanes-1:0][CaloW-1:0] em_entry;

  // Valid, raw phi and reserved bits of the words are not copied
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    bpf_calo_word_t calo_word;

    for (int lane = 0; lane < HadLanes; lane++) begin
      calo_word = member_data_q[HadFirst+lane];
      had_entry[lane] = {
        member_index_q, 4'(HadFirst + lane), calo_word.et, calo_word.eta, member_phi[HadFirst+lane]
      };
    end
    for (int lane = 0; lane < EmLanes; lane++) begin
      calo_word = member_data_q[EmFirst+lane];
      em_entry[lane] = {
        member_index_q, 4'(EmFirst + lane), calo_word.et, calo_word.eta, member_phi[EmFirst+lane]
      };
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Entries wait for the slot stage of the allocators
  logic [1:0][HadLanes-1:0][CaloW-1:0] had_entry_q;
  logic [1:0][ EmLanes-1:0][CaloW-1:0] em_entry_q;

  always_ff @(posedge clk_i) begin
    had_entry_q <= {had_entry_q[0], had_entry};
    em_entry_q  <= {em_entry_q[0], em_entry};
  end

  // Allocators and banks
  for (genvar region = 0; region < NumRegions; region++) begin : g_region
    logic [HadLanes-1:0] had_core;
    logic [HadLanes-1:0] had_halo;
    logic [EmLanes-1:0] em_core;
    logic [EmLanes-1:0] em_halo;

    logic [HAD_CAP-1:0][CaloSlotW-1:0] had_slot;
    logic [EM_CAP-1:0][CaloSlotW-1:0] em_slot;

    for (genvar lane = 0; lane < HadLanes; lane++) begin : g_had_lane
      assign had_core[lane] = member_core[HadFirst+lane][region];
      assign had_halo[lane] = member_halo[HadFirst+lane][region];
    end

    for (genvar lane = 0; lane < EmLanes; lane++) begin : g_em_lane
      assign em_core[lane] = member_core[EmFirst+lane][region];
      assign em_halo[lane] = member_halo[EmFirst+lane][region];
    end

    bpf_region_slots #(
        .CAP  (HAD_CAP),
        .LANES(HadLanes),
        .WIDTH(CaloSlotW)
    ) u_had (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .row_valid_i(member_valid_q),
        .row_first_i(member_first_q),
        .bank_i     (member_bank_q),
        .core_i     (had_core),
        .halo_i     (had_halo),
        .entry_i    (had_entry_q[1]),
        .show_i     (show_q),
        .slot_o     (had_slot),
        .trunc_o    (trunc_count[region][KIND_HAD]),
        .drop_o     (drop_count[region][KIND_HAD])
    );

    bpf_region_slots #(
        .CAP  (EM_CAP),
        .LANES(EmLanes),
        .WIDTH(CaloSlotW)
    ) u_em (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .row_valid_i(member_valid_q),
        .row_first_i(member_first_q),
        .bank_i     (member_bank_q),
        .core_i     (em_core),
        .halo_i     (em_halo),
        .entry_i    (em_entry_q[1]),
        .show_i     (show_q),
        .slot_o     (em_slot),
        .trunc_o    (trunc_count[region][KIND_EM]),
        .drop_o     (drop_count[region][KIND_EM])
    );

    assign store_o[region] = {track_slot[region], had_slot, em_slot, muon_slot[region]};
  end

  // Store strobe, counted from the last row of the event
  logic [StoreDelay-2:0] done_q;
  bpf_tag_t last_tag_q;
  logic store_valid_q;
  bpf_tag_t store_tag_q;
  bpf_region_report_t [NumRegions-1:0] report_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q        <= '0;
      last_tag_q    <= '0;
      store_valid_q <= 1'b0;
      store_tag_q   <= '0;
      show_q        <= 1'b0;
      report_q      <= '0;
    end else begin
      done_q        <= {done_q[StoreDelay-3:0], row_valid_i && row_index_i == 6'(LastRow)};
      store_valid_q <= done_q[StoreDelay-2];
      if (row_valid_i && row_index_i == 6'(LastRow)) begin
        last_tag_q <= row_tag_i;
      end
      if (done_q[StoreDelay-2]) begin
        store_tag_q <= last_tag_q;
        show_q      <= last_tag_q.seq[0];
        for (int region = 0; region < NumRegions; region++) begin
          report_q[region].core_trunc <= trunc_count[region];
          report_q[region].halo_drop  <= drop_count[region];
          report_q[region].overflow   <= trunc_count[region] != '0 || drop_count[region] != '0;
        end
      end
    end
  end

  assign store_valid_o = store_valid_q;
  assign store_tag_o   = store_tag_q;
  assign report_o      = report_q;

  // Row stream and schedule checks
  `BPF_ASSERT_KNOWN(RowValidKnown, row_valid_i, clk_i, rst_ni)
  `BPF_ASSERT(RowIndexInRange, row_valid_i |-> row_index_i <= 6'(LastRow), clk_i, rst_ni)
  `BPF_ASSERT(RowsInOrder, row_valid_i && row_index_i != '0 |-> $past(row_valid_i) && $past
                           (row_index_i) + 6'd1 == row_index_i, clk_i, rst_ni)
  `BPF_ASSERT(RowTagSteady, row_valid_i && row_index_i != '0 |-> row_tag_i == $past(row_tag_i),
              clk_i, rst_ni)
  `BPF_ASSERT(StoreOnStrobe, store_valid_o |-> sched_i.store.pulse, clk_i, rst_ni)
  `BPF_ASSERT(StrobeHasStore, sched_i.store.pulse |-> store_valid_o, clk_i, rst_ni)
  `BPF_ASSERT(StoreTagMatches, store_valid_o |-> store_tag_o == sched_i.store.tag, clk_i, rst_ni)
  `BPF_ASSERT(StoreValidSingle, store_valid_o |=> !store_valid_o, clk_i, rst_ni)

endmodule
