// Shared types, formats and schedule constants of Butuan-PF
package bpf_pkg;

  // Builds
  localparam int unsigned MAX_LINKS = 16;
  localparam int unsigned MAX_REGIONS = 9;
  localparam int unsigned NUM_PHI_SECTORS = 3;
  localparam int unsigned NUM_KINDS = 4;

  typedef enum logic [1:0] {
    KIND_TRACK = 2'd0,
    KIND_HAD   = 2'd1,
    KIND_EM    = 2'd2,
    KIND_MUON  = 2'd3
  } bpf_kind_e;

  // The build parameter is an int unsigned holding one of these, because an enum parameter
  // cannot be overridden from every tool's command line.
  typedef enum int unsigned {
    BUILD_SMALL   = 0,
    BUILD_LARGE   = 1,
    BUILD_FORWARD = 2
  } bpf_build_e;

  function automatic int unsigned num_links(int unsigned build);
    return build == BUILD_LARGE ? 16 : 6;
  endfunction

  function automatic int unsigned num_eta_rows(int unsigned build);
    return build == BUILD_SMALL ? 1 : 3;
  endfunction

  function automatic int unsigned num_regions(int unsigned build);
    return num_eta_rows(build) * NUM_PHI_SECTORS;
  endfunction

  function automatic bit has_tracks(int unsigned build);
    return build != BUILD_FORWARD;
  endfunction

  // Link map: tracks, hadronic, EM and muon links in ascending link order. The forward build has
  // no track or muon links, and their first link is where they would start.
  function automatic int unsigned first_link(int unsigned build, bpf_kind_e kind);
    if (build == BUILD_LARGE) begin
      case (kind)
        KIND_TRACK: return 0;
        KIND_HAD: return 9;
        KIND_EM: return 13;
        default: return 15;
      endcase
    end else if (build == BUILD_FORWARD) begin
      case (kind)
        KIND_TRACK: return 0;
        KIND_HAD: return 0;
        KIND_EM: return 4;
        default: return 6;
      endcase
    end else begin
      case (kind)
        KIND_TRACK: return 0;
        KIND_HAD: return 2;
        KIND_EM: return 4;
        default: return 5;
      endcase
    end
  endfunction

  function automatic int unsigned num_kind_links(int unsigned build, bpf_kind_e kind);
    if (build == BUILD_LARGE) begin
      case (kind)
        KIND_TRACK: return 9;
        KIND_HAD: return 4;
        KIND_EM: return 2;
        default: return 1;
      endcase
    end else if (build == BUILD_FORWARD) begin
      case (kind)
        KIND_TRACK: return 0;
        KIND_HAD: return 4;
        KIND_EM: return 2;
        default: return 0;
      endcase
    end else begin
      case (kind)
        KIND_TRACK: return 2;
        KIND_HAD: return 2;
        KIND_EM: return 1;
        default: return 1;
      endcase
    end
  endfunction

  function automatic bpf_kind_e link_kind(int unsigned build, int unsigned link);
    if (link >= first_link(build, KIND_MUON)) return KIND_MUON;
    if (link >= first_link(build, KIND_EM)) return KIND_EM;
    if (link >= first_link(build, KIND_HAD)) return KIND_HAD;
    return KIND_TRACK;
  endfunction

  // Number formats
  localparam int unsigned PT_W = 16;
  localparam int unsigned ETA_W = 11;
  localparam int unsigned PHI_W = 11;
  localparam int unsigned Z0_W = 10;
  localparam int unsigned D0_W = 11;
  localparam int unsigned D0_MAG_W = 10;
  localparam int unsigned WEIGHT_W = 9;
  localparam int unsigned WEIGHT_ONE = 256;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned ECC_WORD_W = 72;

  typedef logic [PT_W-1:0] bpf_pt_t;
  typedef logic signed [ETA_W-1:0] bpf_eta_t;
  typedef logic signed [PHI_W-1:0] bpf_phi_t;
  typedef logic signed [Z0_W-1:0] bpf_z0_t;
  typedef logic signed [D0_W-1:0] bpf_d0_t;
  typedef logic [WORD_W-1:0] bpf_word_t;

  // Timing reference and event schedule
  localparam int unsigned CLOCKS_PER_BX = 11;
  localparam int unsigned BX_PER_ORBIT = 3564;
  localparam int unsigned ORBIT_CLOCKS = 39204;
  localparam int unsigned SLOT_CLOCKS = 66;
  localparam int unsigned BX_PER_SLOT = 6;
  localparam int unsigned SLOTS_PER_ORBIT = 594;
  localparam int unsigned FRAME_WORDS = 64;
  localparam int unsigned PAYLOAD_WORDS = 62;
  localparam int unsigned DESKEW_WORDS = 8;
  // W(k) = N(k) + DEADLINE_OFFSET
  localparam int unsigned DEADLINE_OFFSET = 72;

  // Stage start clocks, counted from W(k)
  localparam int unsigned T_RELEASE = 2;
  localparam int unsigned T_ROW0 = 6;
  localparam int unsigned T_STORE = 76;
  localparam int unsigned T_LINK = 76;
  localparam int unsigned T_VERTEX = 140;
  localparam int unsigned T_PU = 150;
  localparam int unsigned T_SORT = 215;
  localparam int unsigned T_MERGE = 285;
  localparam int unsigned T_FRAME = 360;
  localparam int unsigned OUT_LEAD = 2;
  // Latency from W(k) - 1 to output word 0, identical in both builds
  localparam int unsigned LATENCY = 400;
  localparam int unsigned T_OUT = LATENCY - 1 - OUT_LEAD;

  // Link frame
  localparam logic [15:0] SYNC_HEADER = 16'hBC5A;
  localparam logic [15:0] SYNC_TRAILER = 16'hE7A5;

  typedef struct packed {
    logic [15:0] sync;
    logic [11:0] bx;
    logic [23:0] orbit;
    logic [3:0]  link_id;
    logic [7:0]  reserved;
  } bpf_header_t;

  typedef struct packed {
    logic [15:0] sync;
    logic [15:0] reserved;
    logic [31:0] crc;
  } bpf_trailer_t;

  // Payload words, one object each; valid low means a null word
  typedef struct packed {
    logic       valid;
    bpf_pt_t    pt;
    bpf_eta_t   eta;
    bpf_phi_t   phi;
    bpf_z0_t    z0;
    logic       charge;
    logic [2:0] quality;
    bpf_d0_t    d0;
  } bpf_track_word_t;

  typedef struct packed {
    logic        valid;
    bpf_pt_t     et;
    bpf_eta_t    eta;
    bpf_phi_t    phi;
    logic [24:0] reserved;
  } bpf_calo_word_t;

  typedef struct packed {
    logic        valid;
    bpf_pt_t     pt;
    bpf_eta_t    eta;
    bpf_phi_t    phi;
    logic        charge;
    logic [3:0]  quality;
    logic [19:0] reserved;
  } bpf_muon_word_t;

  // Event tag
  typedef struct packed {
    logic [2:0]  seq;
    logic        epoch;
    logic [9:0]  slot;
    logic [11:0] bx;
    logic [23:0] orbit;
  } bpf_tag_t;

  typedef struct packed {
    logic     pulse;
    bpf_tag_t tag;
  } bpf_strobe_t;

  typedef struct packed {
    bpf_strobe_t slot_start;
    bpf_strobe_t deadline;
    bpf_strobe_t row_release;
    bpf_strobe_t store;
    bpf_strobe_t link;
    bpf_strobe_t vertex;
    bpf_strobe_t pu;
    bpf_strobe_t sort;
    bpf_strobe_t merge;
    bpf_strobe_t frame;
    bpf_strobe_t out;
  } bpf_sched_t;

  typedef struct packed {
    logic skipped;
    logic resync;
    logic bc0_error;
  } bpf_tb_flags_t;

  // Link state
  typedef enum logic [1:0] {
    LINK_DOWN       = 2'd0,
    LINK_HUNTING    = 2'd1,
    LINK_QUALIFYING = 2'd2,
    LINK_ACTIVE     = 2'd3
  } bpf_link_state_e;

  // Regions
  localparam int signed ETA_EDGE = 115;
  localparam int signed PHI_SECTOR_HALF = 240;
  localparam int signed PHI_PERIOD = 1440;
  localparam int signed PHI_MIN = -720;
  localparam int signed PHI_MAX = 719;
  localparam int signed HALO = 92;
  // Forward build rows, on the offset eta |eta| - 688
  localparam int signed FWD_ETA_EDGE_LOW = 168;
  localparam int signed FWD_ETA_EDGE_HIGH = 336;
  localparam int unsigned CAP_TRACK = 32;
  localparam int unsigned CAP_HAD = 24;
  localparam int unsigned CAP_EM = 12;
  localparam int unsigned CAP_MUON = 4;

  // Input position of an object, the same in every region: {row, link}
  typedef struct packed {
    logic [5:0] row;
    logic [3:0] link;
  } bpf_src_t;

  typedef struct packed {
    logic       valid;
    logic       core;
    bpf_src_t   src;
    bpf_pt_t    pt;
    bpf_eta_t   eta;
    bpf_phi_t   phi;
    bpf_z0_t    z0;
    logic       charge;
    logic [2:0] quality;
    logic       displaced;
  } bpf_trk_t;

  typedef struct packed {
    logic     valid;
    logic     core;
    bpf_src_t src;
    bpf_pt_t  et;
    bpf_eta_t eta;
    bpf_phi_t phi;
  } bpf_calo_t;

  typedef struct packed {
    logic       valid;
    logic       core;
    bpf_src_t   src;
    bpf_pt_t    pt;
    bpf_eta_t   eta;
    bpf_phi_t   phi;
    logic       charge;
    logic [3:0] quality;
  } bpf_mu_t;

  typedef struct packed {
    bpf_trk_t [CAP_TRACK-1:0] trk;
    bpf_calo_t [CAP_HAD-1:0]  had;
    bpf_calo_t [CAP_EM-1:0]   em;
    bpf_mu_t [CAP_MUON-1:0]   mu;
  } bpf_region_store_t;

  localparam int unsigned DROP_COUNT_W = 10;

  typedef struct packed {
    logic overflow;
    logic [NUM_KINDS-1:0][DROP_COUNT_W-1:0] core_trunc;
    logic [NUM_KINDS-1:0][DROP_COUNT_W-1:0] halo_drop;
  } bpf_region_report_t;

  // Vertex
  localparam int unsigned VTX_BINS = 128;
  localparam int unsigned VTX_BIN_SHIFT = 3;
  localparam int unsigned VTX_SUM_W = 28;

  typedef struct packed {
    logic                 valid;
    bpf_z0_t              z;
    logic                 frac;
    logic [VTX_SUM_W-1:0] sum_pt;
  } bpf_vertex_t;

  // Linking and pile-up weighting
  localparam int unsigned LINK_LIMIT_MAX = 30;
  localparam int unsigned RES_BINS = 64;
  localparam int unsigned RES_SHIFT = 6;
  localparam int unsigned NUM_NEUTRALS = CAP_HAD + CAP_EM;
  localparam int unsigned NUM_REGION_CANDS = CAP_TRACK + NUM_NEUTRALS;
  localparam int unsigned REGION_TOP = 32;
  localparam int unsigned CB_READ_LATENCY = 2;
  localparam int unsigned GLOBAL_TOP = 128;
  localparam int unsigned PU_DR2_MAX = 8403;
  localparam int unsigned PU_DR2_MIN = 16;
  localparam int unsigned PU_DCOORD_MAX = 91;
  localparam int unsigned PU_PT_SAT = 4095;
  localparam int unsigned PU_SUM_W = 57;
  localparam int unsigned PU_ETA_BINS = 8;
  localparam int unsigned PU_ETA_SHIFT = 7;
  localparam int unsigned ALPHA_W = 24;
  localparam int unsigned LN2_Q16 = 45426;

  typedef enum logic [2:0] {
    PID_NONE     = 3'd0,
    PID_HADRON   = 3'd1,
    PID_ELECTRON = 3'd2,
    PID_MUON     = 3'd3,
    PID_NEUTRAL  = 3'd4,
    PID_PHOTON   = 3'd5
  } bpf_pid_e;

  // Handoff from the linking stage to pile-up weighting, one per region and event
  typedef struct packed {
    logic     valid;
    logic     core;
    bpf_pid_e pid;
    bpf_pt_t  pt;
    bpf_eta_t eta;
    bpf_phi_t phi;
    bpf_z0_t  z0;
    logic     charge;
    logic     displaced;
  } bpf_charged_t;

  typedef struct packed {
    logic     valid;
    bpf_pid_e pid;
    bpf_pt_t  pt;
    bpf_eta_t eta;
    bpf_phi_t phi;
  } bpf_neutral_t;

  typedef struct packed {
    bpf_charged_t [CAP_TRACK-1:0]    trk;
    bpf_neutral_t [NUM_NEUTRALS-1:0] neu;
    bpf_pt_t [CAP_HAD-1:0]           had_share;
  } bpf_linked_t;

  // Candidate word, the output format
  typedef struct packed {
    logic                valid;
    bpf_pt_t             pt;
    bpf_eta_t            eta;
    bpf_phi_t            phi;
    bpf_pid_e            pid;
    bpf_z0_t             z0;
    logic [WEIGHT_W-1:0] weight;
    logic                charge;
    logic                displaced;
    logic                reserved;
  } bpf_cand_t;

  // Output words
  typedef struct packed {
    logic                 valid;
    bpf_z0_t              z;
    logic                 frac;
    logic [23:0]          reserved;
    logic [VTX_SUM_W-1:0] sum_pt;
  } bpf_vertex_word_t;

  typedef struct packed {
    logic [2:0]             reserved;
    logic                   bc0_error;
    logic                   skipped;
    logic                   resync;
    logic                   ecc;
    logic [MAX_REGIONS-1:0] overflow;
    logic [MAX_LINKS-1:0]   missing;
    logic [MAX_LINKS-1:0]   id_mismatch;
    logic [MAX_LINKS-1:0]   crc;
  } bpf_error_word_t;

  typedef struct packed {
    logic [31:0] crc;
    logic        epoch;
    logic        late_error;
    logic [9:0]  slot;
    logic [11:0] bx;
    logic [7:0]  orbit;
  } bpf_out_trailer_t;

  localparam int unsigned OUT_LINKS = 3;
  localparam int unsigned OUT_WORDS = 66;

  // Event objects
  localparam int unsigned CAND_LINKS = 2;
  localparam int unsigned OBJ_LINK = 2;
  localparam int unsigned MAX_JETS = 16;
  localparam int unsigned MAX_TAUS = 8;
  localparam int unsigned OBJ_JET_WORD = 2;
  localparam int unsigned OBJ_TAU_WORD = OBJ_JET_WORD + MAX_JETS;
  localparam int unsigned OBJ_LIVE_WORDS = OBJ_TAU_WORD + MAX_TAUS;
  localparam int unsigned JET_COUNT_W = 8;
  localparam int unsigned JET_DISP_W = 4;
  localparam int unsigned JET_DR2_MAX = PU_DR2_MAX;
  localparam int unsigned JET_DCOORD_MAX = PU_DCOORD_MAX;
  localparam int unsigned TRIG_QUARTER = 360;
  localparam int unsigned TRIG_ONE = 65536;
  localparam int unsigned MET_SUM_W = 41;
  localparam int unsigned MET_SHIFT = 8;
  localparam int unsigned CORDIC_ITERATIONS = 16;
  localparam int unsigned CORDIC_GAIN = 39797;
  localparam int unsigned CORDIC_X_W = 35;
  localparam int unsigned CORDIC_Z_W = 28;
  localparam int unsigned MET_SAT_BIT = 25;
  localparam int unsigned MET_ROUND_SHIFT = 24;
  localparam int unsigned SCALAR_SUM_W = 20;
  localparam int unsigned HT_W = 20;

  typedef struct packed {
    bpf_pt_t                 met;
    bpf_phi_t                met_phi;
    logic [16:0]             reserved;
    logic [SCALAR_SUM_W-1:0] sum_pt;
  } bpf_obj_sums_word_t;

  typedef struct packed {
    logic [HT_W-1:0] ht;
    logic [4:0]      jet_count;
    logic [3:0]      tau_count;
    logic            jet_overflow;
    logic            tau_overflow;
    logic [32:0]     reserved;
  } bpf_obj_counts_word_t;

  typedef struct packed {
    logic                   valid;
    bpf_pt_t                pt;
    bpf_eta_t               eta;
    bpf_phi_t               phi;
    logic [JET_COUNT_W-1:0] count;
    logic [JET_DISP_W-1:0]  displaced;
    logic [12:0]            reserved;
  } bpf_jet_word_t;

  typedef struct packed {
    logic [31:0] crc;
    logic        epoch;
    logic        late_error0;
    logic        late_error1;
    logic [9:0]  slot;
    logic [11:0] bx;
    logic [6:0]  orbit;
  } bpf_obj_trailer_t;

  // Jet as the finder hands it to the sorter, in creation order
  typedef struct packed {
    logic                   valid;
    bpf_pt_t                pt;
    bpf_eta_t               eta;
    bpf_phi_t               phi;
    logic [JET_COUNT_W-1:0] count;
    logic [JET_DISP_W-1:0]  displaced;
  } bpf_jet_t;

  // Hadronic taus
  localparam int unsigned TAU_PRONG_W = 3;
  localparam int unsigned TAU_PRONG_MAX = 4;
  localparam int unsigned TAU_CHARGE_W = 3;
  localparam int unsigned TAU_DR2_W = 16;
  localparam int unsigned TAU_ISO_W = 16;
  localparam int unsigned TAU_COUNT_W = 4;
  // Jets that the tau decision takes per clock, four isolation multipliers
  localparam int unsigned TAU_LANES = 4;

  typedef enum logic [1:0] {
    TAU_ONE_PRONG     = 2'd0,
    TAU_ONE_PRONG_PI0 = 2'd1,
    TAU_THREE_PRONGS  = 2'd2
  } bpf_tau_mode_e;

  // Signal-cone sums of one jet, from the finder with its jet. prongs counts the charged hadrons
  // up to TAU_PRONG_MAX (more than 3), charge is their charge sum modulo 8, which is exact while
  // prongs is at most 3, and both pT sums saturate.
  typedef struct packed {
    logic [TAU_PRONG_W-1:0]         prongs;
    logic signed [TAU_CHARGE_W-1:0] charge;
    bpf_pt_t                        charged_pt;
    bpf_pt_t                        photon_pt;
    logic                           lepton;
  } bpf_tau_sums_t;

  // Tau candidate of one jet, from the tau decision to the tau sorter, valid when it is a tau
  typedef struct packed {
    logic          valid;
    bpf_pt_t       pt;
    bpf_eta_t      eta;
    bpf_phi_t      phi;
    bpf_tau_mode_e mode;
    logic          charge;
    logic          iso;
    bpf_pt_t       isolation;
  } bpf_tau_t;

  typedef struct packed {
    logic          valid;
    bpf_pt_t       pt;
    bpf_eta_t      eta;
    bpf_phi_t      phi;
    bpf_tau_mode_e mode;
    logic          charge;
    logic          iso;
    bpf_pt_t       isolation;
    logic [4:0]    reserved;
  } bpf_tau_word_t;

  // Per-event correction counts, wide enough for every word of an event
  localparam int unsigned EB_CORRECTED_W = $clog2(MAX_LINKS * PAYLOAD_WORDS + 1);
  localparam int unsigned CB_CORRECTED_W = $clog2(MAX_REGIONS * REGION_TOP + 1);

  // Per-event ingress report
  typedef struct packed {
    logic [MAX_LINKS-1:0]      crc;
    logic [MAX_LINKS-1:0]      id_mismatch;
    logic [MAX_LINKS-1:0]      missing;
    logic [MAX_LINKS-1:0]      lock_lost;
    logic                      ecc_uncorrectable;
    logic [EB_CORRECTED_W-1:0] ecc_corrected;
  } bpf_ingress_report_t;

  // Configuration, one bank per epoch
  typedef struct packed {
    logic [MAX_LINKS-1:0]                link_mask;
    logic [6:0]                          frame_offset;
    logic [11:0]                         bx_offset;
    logic [7:0]                          qual_count;
    logic [7:0]                          err_limit;
    logic [2:0]                          vtx_qual_min;
    bpf_pt_t                             vtx_pt_min;
    bpf_pt_t                             vtx_pt_sat;
    logic [7:0]                          limit_had;
    logic [7:0]                          limit_em;
    logic [7:0]                          limit_mu;
    logic [Z0_W-1:0]                     pu_zcut;
    logic [D0_MAG_W-1:0]                 disp_d0;
    logic [Z0_W-1:0]                     disp_zcut;
    bpf_pt_t                             neutral_pt_min;
    bpf_pt_t                             jet_seed_pt;
    bpf_pt_t                             jet_pt_min;
    logic [TAU_DR2_W-1:0]                tau_signal_dr2;
    bpf_pt_t                             tau_pt_min;
    bpf_pt_t                             tau_pi0_pt;
    logic [TAU_ISO_W-1:0]                tau_iso;
    logic [PU_ETA_BINS-1:0][ALPHA_W-1:0] pu_median;
    logic [PU_ETA_BINS-1:0][15:0]        pu_invrms;
    logic [RES_BINS-1:0][PT_W-1:0]       res_thr;
  } bpf_cfg_t;

  // Reset values of the configuration registers
  localparam bpf_cfg_t CFG_RESET = '{
      link_mask: '0,
      frame_offset: 7'd0,
      bx_offset: 12'd0,
      qual_count: 8'd4,
      err_limit: 8'd4,
      vtx_qual_min: 3'd1,
      vtx_pt_min: 16'd8,
      vtx_pt_sat: 16'd400,
      limit_had: 8'd30,
      limit_em: 8'd20,
      limit_mu: 8'd20,
      pu_zcut: 10'd20,
      disp_d0: 10'd1023,
      disp_zcut: 10'd200,
      neutral_pt_min: 16'd4,
      jet_seed_pt: 16'd8,
      jet_pt_min: 16'd60,
      tau_signal_dr2: 16'd525,
      tau_pt_min: 16'd80,
      tau_pi0_pt: 16'd10,
      tau_iso: 16'd64,
      pu_median: '{default: 24'sd262144},
      pu_invrms: '{default: 16'd8192},
      res_thr: '{default: 16'd16}
  };

endpackage
