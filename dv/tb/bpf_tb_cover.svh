// Cover points of the test plan and the tests that reach the rare ones, included in bpf_tb

// Output points count only events that matched the model in every word and on time, and register
// points only reads that returned the model's value, so an idle or diverging block reaches none of
// them. Each point is an immediate cover evaluated once per clock of its domain.

typedef enum int {
  CP_ERR_CRC,
  CP_ERR_ID,
  CP_ERR_MISSING,
  CP_ERR_ECC,
  CP_ERR_SKIPPED,
  CP_LATE_ERROR_LINK0,
  CP_LATE_ERROR_LINK1,
  CP_EPOCH_FLIP,
  CP_COMMIT_TRAFFIC,
  CP_TRUNCATE_TRACK,
  CP_TRUNCATE_HADRONIC,
  CP_TRUNCATE_EM,
  CP_TRUNCATE_MUON,
  CP_HALO_DROP,
  CP_OUTPUT_FULL,
  CP_OUTPUT_SHORT,
  CP_VERTEX_INVALID,
  CP_RESYNC_FIRST_BC0,
  CP_RESYNC_MISSING_BC0,
  CP_RESYNC_MISPLACED_BC0,
  CP_RESYNC_CTRL,
  CP_BC0_LATE,
  CP_OCR,
  CORE_POINTS
} core_point_e;

typedef enum int {
  CP_PSLVERR_UNMAPPED,
  CP_PSLVERR_READ_ONLY,
  CP_PSLVERR_SHADOW_LOCKED,
  CP_PSLVERR_COMMIT_PENDING,
  CP_PSLVERR_CORE_READ_RESET,
  CP_PSLVERR_CTRL_RESET,
  CP_APB_AFTER_APB_RESET,
  CP_APB_AFTER_CORE_RESET,
  CP_ABORT_CORE,
  CP_ABORT_APB,
  CP_EB_CORRECTED,
  CP_EB_UNCORRECTABLE,
  CP_CB_CORRECTED,
  CP_CB_UNCORRECTABLE,
  CP_OB_CORRECTED,
  CP_OB_UNCORRECTABLE,
  CP_CTRL_BACK_TO_BACK,
  CP_APB_RESET_AFTER_REQUEST,
  CP_APB_RESET_SHORT,
  CP_CORE_READ_OVER_APB_RESET,
  CP_CTRL_HELD_OVER_APB_RESET,
  APB_POINTS
} apb_point_e;

// Displaced-track cases, each counted by a test once its event matched the model
typedef enum int {
  DC_D0_M1024,
  DC_D0_M1023,
  DC_D0_P1023,
  DC_D0_M1024_RESET,
  DC_D0_BELOW_POS,
  DC_D0_BELOW_NEG,
  DC_D0_EQUAL_POS,
  DC_D0_EQUAL_NEG,
  DC_D0_ABOVE_POS,
  DC_D0_ABOVE_NEG,
  DC_RELEASE_TWIN,
  DC_HARD_SCATTER,
  DC_WIDE_KEPT,
  DC_LOW_IN_F0,
  DC_LOW_IN_F1,
  DC_LOW_OUT_F0,
  DC_LOW_OUT_F1,
  DC_HIGH_IN_F0,
  DC_HIGH_IN_F1,
  DC_HIGH_OUT_F0,
  DC_HIGH_OUT_F1,
  DC_INVALID_VERTEX,
  DC_NOT_NEIGHBOUR,
  DC_HALO_NOT_NEIGHBOUR,
  DC_SEAM_NOT_NEIGHBOUR,
  DC_LINKED,
  DC_HALO_LINKED,
  DC_SEAM_LINKED,
  DC_MUON,
  DC_ELECTRON,
  DC_JET_COUNT,
  DC_JET_FIFTEEN,
  DC_JET_SATURATED,
  DC_FULL_REGION,
  DC_BANK_MATTERS,
  DC_EPOCH_FLIP,
  DC_GENERATED,
  DC_GENERATED_JET,
  DC_CASES
} disp_case_e;

// Resynchronization causes, in the order of the cause masks
typedef enum int {
  CAUSE_FIRST,
  CAUSE_MISSING,
  CAUSE_MISPLACED,
  CAUSE_CTRL
} resync_cause_e;

function automatic void cover_core_points(bit [CORE_POINTS-1:0] hits);
  cp_err_crc : cover (hits[CP_ERR_CRC]);
  cp_err_id : cover (hits[CP_ERR_ID]);
  cp_err_missing : cover (hits[CP_ERR_MISSING]);
  cp_err_ecc : cover (hits[CP_ERR_ECC]);
  cp_err_skipped : cover (hits[CP_ERR_SKIPPED]);
  cp_late_error_link0 : cover (hits[CP_LATE_ERROR_LINK0]);
  cp_late_error_link1 : cover (hits[CP_LATE_ERROR_LINK1]);
  cp_epoch_flip : cover (hits[CP_EPOCH_FLIP]);
  cp_commit_traffic : cover (hits[CP_COMMIT_TRAFFIC]);
  cp_truncate_track : cover (hits[CP_TRUNCATE_TRACK]);
  cp_truncate_hadronic : cover (hits[CP_TRUNCATE_HADRONIC]);
  cp_truncate_em : cover (hits[CP_TRUNCATE_EM]);
  cp_truncate_muon : cover (hits[CP_TRUNCATE_MUON]);
  cp_halo_drop : cover (hits[CP_HALO_DROP]);
  cp_output_full : cover (hits[CP_OUTPUT_FULL]);
  cp_output_short : cover (hits[CP_OUTPUT_SHORT]);
  cp_vertex_invalid : cover (hits[CP_VERTEX_INVALID]);
  cp_resync_first_bc0 : cover (hits[CP_RESYNC_FIRST_BC0]);
  cp_resync_missing_bc0 : cover (hits[CP_RESYNC_MISSING_BC0]);
  cp_resync_misplaced_bc0 : cover (hits[CP_RESYNC_MISPLACED_BC0]);
  cp_resync_ctrl : cover (hits[CP_RESYNC_CTRL]);
  cp_bc0_late : cover (hits[CP_BC0_LATE]);
  cp_ocr : cover (hits[CP_OCR]);
endfunction

function automatic void cover_apb_points(bit [APB_POINTS-1:0] hits, bit [3:0][3:0] states);
  cp_pslverr_unmapped : cover (hits[CP_PSLVERR_UNMAPPED]);
  cp_pslverr_read_only : cover (hits[CP_PSLVERR_READ_ONLY]);
  cp_pslverr_shadow_locked : cover (hits[CP_PSLVERR_SHADOW_LOCKED]);
  cp_pslverr_commit_pending : cover (hits[CP_PSLVERR_COMMIT_PENDING]);
  cp_pslverr_core_read_reset : cover (hits[CP_PSLVERR_CORE_READ_RESET]);
  cp_pslverr_ctrl_reset : cover (hits[CP_PSLVERR_CTRL_RESET]);
  cp_apb_after_apb_reset : cover (hits[CP_APB_AFTER_APB_RESET]);
  cp_apb_after_core_reset : cover (hits[CP_APB_AFTER_CORE_RESET]);
  cp_abort_core : cover (hits[CP_ABORT_CORE]);
  cp_abort_apb : cover (hits[CP_ABORT_APB]);
  cp_eb_corrected : cover (hits[CP_EB_CORRECTED]);
  cp_eb_uncorrectable : cover (hits[CP_EB_UNCORRECTABLE]);
  cp_cb_corrected : cover (hits[CP_CB_CORRECTED]);
  cp_cb_uncorrectable : cover (hits[CP_CB_UNCORRECTABLE]);
  cp_ob_corrected : cover (hits[CP_OB_CORRECTED]);
  cp_ob_uncorrectable : cover (hits[CP_OB_UNCORRECTABLE]);
  cp_ctrl_back_to_back : cover (hits[CP_CTRL_BACK_TO_BACK]);
  cp_apb_reset_after_request : cover (hits[CP_APB_RESET_AFTER_REQUEST]);
  cp_apb_reset_short : cover (hits[CP_APB_RESET_SHORT]);
  cp_core_read_over_apb_reset : cover (hits[CP_CORE_READ_OVER_APB_RESET]);
  cp_ctrl_held_over_apb_reset : cover (hits[CP_CTRL_HELD_OVER_APB_RESET]);

  // Link states by kind, from LINK_STATE reads
  cp_link_track_down : cover (states[0][0]);
  cp_link_track_hunting : cover (states[0][1]);
  cp_link_track_qualifying : cover (states[0][2]);
  cp_link_track_active : cover (states[0][3]);
  cp_link_hadronic_down : cover (states[1][0]);
  cp_link_hadronic_hunting : cover (states[1][1]);
  cp_link_hadronic_qualifying : cover (states[1][2]);
  cp_link_hadronic_active : cover (states[1][3]);
  cp_link_em_down : cover (states[2][0]);
  cp_link_em_hunting : cover (states[2][1]);
  cp_link_em_qualifying : cover (states[2][2]);
  cp_link_em_active : cover (states[2][3]);
  cp_link_muon_down : cover (states[3][0]);
  cp_link_muon_hunting : cover (states[3][1]);
  cp_link_muon_qualifying : cover (states[3][2]);
  cp_link_muon_active : cover (states[3][3]);
endfunction

function automatic void cover_disp_points(bit [DC_CASES-1:0] hits);
  cp_disp_d0_m1024 : cover (hits[DC_D0_M1024]);
  cp_disp_d0_m1023 : cover (hits[DC_D0_M1023]);
  cp_disp_d0_p1023 : cover (hits[DC_D0_P1023]);
  cp_disp_d0_m1024_reset : cover (hits[DC_D0_M1024_RESET]);
  cp_disp_d0_below_pos : cover (hits[DC_D0_BELOW_POS]);
  cp_disp_d0_below_neg : cover (hits[DC_D0_BELOW_NEG]);
  cp_disp_d0_equal_pos : cover (hits[DC_D0_EQUAL_POS]);
  cp_disp_d0_equal_neg : cover (hits[DC_D0_EQUAL_NEG]);
  cp_disp_d0_above_pos : cover (hits[DC_D0_ABOVE_POS]);
  cp_disp_d0_above_neg : cover (hits[DC_D0_ABOVE_NEG]);
  cp_disp_release_twin : cover (hits[DC_RELEASE_TWIN]);
  cp_disp_hard_scatter : cover (hits[DC_HARD_SCATTER]);
  cp_disp_wide_kept : cover (hits[DC_WIDE_KEPT]);
  cp_disp_low_in_f0 : cover (hits[DC_LOW_IN_F0]);
  cp_disp_low_in_f1 : cover (hits[DC_LOW_IN_F1]);
  cp_disp_low_out_f0 : cover (hits[DC_LOW_OUT_F0]);
  cp_disp_low_out_f1 : cover (hits[DC_LOW_OUT_F1]);
  cp_disp_high_in_f0 : cover (hits[DC_HIGH_IN_F0]);
  cp_disp_high_in_f1 : cover (hits[DC_HIGH_IN_F1]);
  cp_disp_high_out_f0 : cover (hits[DC_HIGH_OUT_F0]);
  cp_disp_high_out_f1 : cover (hits[DC_HIGH_OUT_F1]);
  cp_disp_invalid_vertex : cover (hits[DC_INVALID_VERTEX]);
  cp_disp_not_neighbour : cover (hits[DC_NOT_NEIGHBOUR]);
  cp_disp_halo_not_neighbour : cover (hits[DC_HALO_NOT_NEIGHBOUR]);
  cp_disp_seam_not_neighbour : cover (hits[DC_SEAM_NOT_NEIGHBOUR]);
  cp_disp_linked : cover (hits[DC_LINKED]);
  cp_disp_halo_linked : cover (hits[DC_HALO_LINKED]);
  cp_disp_seam_linked : cover (hits[DC_SEAM_LINKED]);
  cp_disp_muon : cover (hits[DC_MUON]);
  cp_disp_electron : cover (hits[DC_ELECTRON]);
  cp_disp_jet_count : cover (hits[DC_JET_COUNT]);
  cp_disp_jet_fifteen : cover (hits[DC_JET_FIFTEEN]);
  cp_disp_jet_saturated : cover (hits[DC_JET_SATURATED]);
  cp_disp_full_region : cover (hits[DC_FULL_REGION]);
  cp_disp_bank_matters : cover (hits[DC_BANK_MATTERS]);
  cp_disp_epoch_flip : cover (hits[DC_EPOCH_FLIP]);
  cp_disp_generated : cover (hits[DC_GENERATED]);
  cp_disp_generated_jet : cover (hits[DC_GENERATED_JET]);
endfunction

// Model facts of each event, kept until the event leaves the block

typedef struct packed {
  bit [8:0][3:0] truncated;
  bit [8:0] halo_dropped;
  bit [15:0] missing_active;
} cover_info_t;

cover_info_t cover_info[longint];

function automatic void cover_model_event(expected_event e);
  cover_info_t info;
  info = '0;
  for (int r = 0; r < NR; r++) begin
    int unsigned counts[8];
    int unsigned stored[4];
    bpf_model_event_region(r, counts, stored);
    for (int k = 0; k < 4; k++) begin
      info.truncated[r][k] = counts[2*k] != 0;
      if (counts[2*k+1] != 0) info.halo_dropped[r] = 1;
    end
  end
  for (int link = 0; link < NL; link++) begin
    int verdict;
    int state;
    int delivered;
    bpf_model_event_link(link, verdict, state, delivered);
    info.missing_active[link] = state == 3 && verdict == 0;
  end
  cover_info[e.start] = info;
endfunction

// Timebase follower, kept from the ports by the rules of the interface

typedef struct {
  longint clock;
  bit [3:0] causes;
  bit late;
} resync_record_t;

bit follower_running = 0;
int follower_release = 0;
int orbit_clock = 0;
longint last_orbit_start = -1;
bit last_start_had_bc0 = 0;
bit resync_requested = 0;
bit [3:0] pending_causes = '0;
bit ocr_seen = 0;
longint ocr_orbit_start = -1;
longint bc0_error_clock[4] = '{-1, -1, -1, -1};
bit bc0_error_flagged[4] = '{0, 0, 0, 0};
resync_record_t resync_records[$];
int core_resets = 0;
longint commit_traffic_clock = -1;

function automatic void follower_perform(longint now, bit late);
  resync_record_t record;
  record.clock  = now;
  record.causes = pending_causes;
  record.late   = late;
  resync_records.push_back(record);
  resync_requested = 0;
  pending_causes   = '0;
endfunction

function automatic void follower_bc0_error(resync_cause_e cause, longint now);
  resync_requested = 1;
  pending_causes[cause] = 1;
  bc0_error_clock[cause] = now;
  bc0_error_flagged[cause] = 0;
endfunction

function automatic void follower_step(longint now);
  bit orbit_start;
  if (!rst_ni) begin
    follower_running = 0;
    follower_release = 0;
    resync_requested = 0;
    pending_causes = '0;
    ocr_seen = 0;
    resync_records.delete();
    return;
  end

  // The two clocks of the reset release ignore their inputs
  follower_release++;
  if (follower_release <= 2) return;

  if (ocr && follower_running) ocr_seen = 1;
  orbit_start = 0;
  if (!follower_running) begin
    if (bc0) begin
      follower_running = 1;
      orbit_clock = 0;
      pending_causes[CAUSE_FIRST] = 1;
      follower_perform(now, 0);
      last_start_had_bc0 = 1;
      orbit_start = 1;
    end
  end else begin
    orbit_clock = (orbit_clock + 1) % ORBIT_CLOCKS;
    if (bc0 && resync_requested) begin
      follower_perform(now,
                       !last_start_had_bc0 && now - last_orbit_start < longint'(ORBIT_CLOCKS) / 2);
      orbit_clock = 0;
      last_start_had_bc0 = 1;
      orbit_start = 1;
    end else begin
      if (bc0 && orbit_clock != 0) follower_bc0_error(CAUSE_MISPLACED, now);
      if (orbit_clock == 0) begin
        if (!bc0) follower_bc0_error(CAUSE_MISSING, now);
        last_start_had_bc0 = bc0;
        orbit_start = 1;
      end
    end
  end

  if (orbit_start) begin
    last_orbit_start = now;
    if (ocr_seen) ocr_orbit_start = now;
    ocr_seen = 0;
  end
endfunction

// Events as they leave the block

int cover_seen_next = 0;
int last_clean_epoch = -1;
int last_clean_resets = -1;

function automatic bit clean_event(seen_event e);
  return e.matched && e.bad_words == 0 && e.latency == LATENCY;
endfunction

function automatic void cover_event(seen_event e, inout bit [CORE_POINTS-1:0] hits);
  cover_info_t info;
  word_t error;
  int candidates;
  error = e.error_word();
  info  = cover_info.exists(e.start) ? cover_info[e.start] : '0;
  cover_info.delete(e.start);

  // Error and trailer bits
  if (error[ERR_CRC+:16] != 0) hits[CP_ERR_CRC] = 1;
  if (error[ERR_ID+:16] != 0) hits[CP_ERR_ID] = 1;
  if ((error[ERR_MISSING+:16] & info.missing_active) != 0) hits[CP_ERR_MISSING] = 1;
  if (error[ERR_ECC]) hits[CP_ERR_ECC] = 1;
  if (error[ERR_SKIPPED]) hits[CP_ERR_SKIPPED] = 1;
  if (e.words[0][65][30]) hits[CP_LATE_ERROR_LINK0] = 1;
  if (e.words[1][65][30]) hits[CP_LATE_ERROR_LINK1] = 1;

  // Region stores
  for (int r = 0; r < NR; r++) begin
    if (!error[ERR_OVERFLOW+r]) continue;
    if (info.truncated[r][0]) hits[CP_TRUNCATE_TRACK] = 1;
    if (info.truncated[r][1]) hits[CP_TRUNCATE_HADRONIC] = 1;
    if (info.truncated[r][2]) hits[CP_TRUNCATE_EM] = 1;
    if (info.truncated[r][3]) hits[CP_TRUNCATE_MUON] = 1;
    if (info.halo_dropped[r]) hits[CP_HALO_DROP] = 1;
  end

  // Output ranks and vertex
  candidates = e.candidates();
  if (candidates == 128) hits[CP_OUTPUT_FULL] = 1;
  if (candidates > 0 && candidates < 128) hits[CP_OUTPUT_SHORT] = 1;
  if (candidates > 0 && e.words[0][0] == 0) hits[CP_VERTEX_INVALID] = 1;

  // Epochs, with no core reset between the two events
  if (last_clean_resets == core_resets && last_clean_epoch >= 0 &&
      int'(e.words[0][65][31]) != last_clean_epoch) begin
    hits[CP_EPOCH_FLIP] = 1;
    if (commit_traffic_clock >= 0 && e.start > commit_traffic_clock) begin
      hits[CP_COMMIT_TRAFFIC] = 1;
      commit_traffic_clock = -1;
    end
  end
  last_clean_epoch  = int'(e.words[0][65][31]);
  last_clean_resets = core_resets;

  // A bc0 error counts once an event after it carries the bc0 bit
  if (error[ERR_BC0]) begin
    foreach (bc0_error_clock[c]) begin
      if (bc0_error_clock[c] >= 0 && e.start >= bc0_error_clock[c]) bc0_error_flagged[c] = 1;
    end
  end

  // A resynchronization counts for its causes once an event after it carries the resync bit
  while (resync_records.size() > 0 && resync_records[0].clock <= e.start) begin
    if (error[ERR_RESYNC]) begin
      for (int c = 0; c < 4; c++) begin
        if (!resync_records[0].causes[c]) continue;
        if (c inside {CAUSE_MISSING, CAUSE_MISPLACED} && !bc0_error_flagged[c]) continue;
        hits[CP_RESYNC_FIRST_BC0+c] = 1;
        resync_records[0].causes[c] = 0;
      end
      if (resync_records[0].late) hits[CP_BC0_LATE] = 1;
      resync_records[0].late = 0;
      if (resync_records[0].causes != 0) break;
    end
    void'(resync_records.pop_front());
  end

  // Orbit number back to zero after an ocr_i pulse
  if (ocr_orbit_start >= 0 && e.start >= ocr_orbit_start && e.words[0][65][7:0] == 0) begin
    hits[CP_OCR] = 1;
    ocr_orbit_start = -1;
  end
endfunction

bit cover_rst_q = 0;
realtime core_release_time = -1;
bit core_release_armed = 0;

// Called once per clock by the testbench, after the output monitor
function automatic void cover_core_step(longint now);
  bit [CORE_POINTS-1:0] hits;
  hits = '0;
  if (cover_rst_q && !rst_ni) begin
    core_resets++;
    commit_traffic_clock = -1;
  end
  if (!cover_rst_q && rst_ni) begin
    core_release_time  = $realtime - 2 * CLK_HALF;
    core_release_armed = 1;
  end
  cover_rst_q = rst_ni;
  follower_step(now);
  while (cover_seen_next < sb.seen.size()) begin
    seen_event e;
    e = sb.seen[cover_seen_next];
    cover_seen_next++;
    if (clean_event(e)) cover_event(e, hits);
    else if (e.matched) cover_info.delete(e.start);
  end
  cover_core_points(hits);
endfunction

// APB transfers as seen on the bus

bit presetn_was_low = 0;
int unsigned apb_addr;
bit apb_is_write;
int unsigned apb_wdata;
bit apb_after_apb_reset;
bit apb_after_core_reset;
bit apb_core_reset_seen;
bit apb_pending_at_start;

// CTRL requests, APB resets between pclk edges and transfers held over them
longint apb_edge = 0;
longint apb_request_edge = -1;
int unsigned apb_request_bits = 0;
realtime apb_request_time = -1;
realtime apb_setup_time = -1;
realtime presetn_fall_time = -1;
bit apb_back_to_back;
bit apb_after_short_reset;
bit short_reset_pending = 0;
bit reset_after_request = 0;

// Hits of the APB points so far, for the tests that must reach one
int apb_point_hits[APB_POINTS];

always @(negedge presetn) begin
  presetn_fall_time = $realtime;
  if (apb_request_time >= 0 && $realtime - apb_request_time < 2 * pclk_half) begin
    reset_after_request = 1;
  end
end

always @(posedge presetn) begin
  if (presetn_fall_time >= 0 && $realtime - presetn_fall_time < 2 * CLK_HALF) begin
    short_reset_pending = 1;
  end
end

function automatic bit apb_mapped(int unsigned addr);
  if (addr <= REG_DISP_ZCUT) return 1;
  if (addr >= REG_PU_MEDIAN && addr < REG_PU_INVRMS + 32) return 1;
  if (addr >= REG_RES_THR && addr < REG_RES_THR + 256) return 1;
  if (addr == REG_CORE_STATUS || addr == REG_LINK_STATE) return 1;
  if (addr >= REG_LINK_COUNT && addr < 'h734 + 4) return 1;
  if (addr >= REG_JET_SEED_PT && addr <= REG_TAU_ISO) return 1;
  return addr >= REG_SKIPPED && addr <= REG_TAU_OVERFLOW;
endfunction

function automatic bit apb_shadow(int unsigned addr);
  return (addr >= REG_LINK_MASK && addr <= REG_DISP_ZCUT) ||
      (addr >= REG_PU_MEDIAN && addr < REG_PU_INVRMS + 32) ||
      (addr >= REG_RES_THR && addr < REG_RES_THR + 256) ||
      (addr >= REG_JET_SEED_PT && addr <= REG_TAU_ISO);
endfunction

function automatic void apb_completed_transfer(
    bit error, int unsigned rdata, inout bit [APB_POINTS-1:0] hits, inout bit [3:0][3:0] states);
  int unsigned model_value;
  int model_error;
  bit model_match;
  bit core_side;
  core_side   = apb_addr >= REG_CORE_STATUS;
  model_value = bpf_model_apb_read(apb_addr, model_error);
  model_match = apb_addr == REG_STATUS ? (rdata | 1) == (model_value | 1) : rdata == model_value;

  // Causes of PSLVERR
  if (error) begin
    if (!apb_mapped(apb_addr) && (apb_is_write || rdata == 0)) hits[CP_PSLVERR_UNMAPPED] = 1;
    if (apb_is_write && apb_mapped(apb_addr) && (apb_addr <= REG_BUILD || core_side)) begin
      hits[CP_PSLVERR_READ_ONLY] = 1;
    end
    if (apb_is_write && apb_shadow(apb_addr) && apb_pending_at_start) begin
      hits[CP_PSLVERR_SHADOW_LOCKED] = 1;
    end
    if (apb_is_write && apb_addr == REG_CTRL && apb_wdata[0] && apb_pending_at_start) begin
      hits[CP_PSLVERR_COMMIT_PENDING] = 1;
    end
    if (!apb_is_write && apb_mapped(
            apb_addr
        ) && core_side && apb_core_reset_seen && rdata == 0) begin
      hits[CP_PSLVERR_CORE_READ_RESET] = 1;
    end
    if (apb_is_write && apb_addr == REG_CTRL && (apb_wdata & (CTRL_RESYNC | CTRL_CLEAR)) != 0 &&
        apb_core_reset_seen) begin
      hits[CP_PSLVERR_CTRL_RESET] = 1;
    end
    return;
  end

  // Transfers right after a reset
  if (apb_is_write || model_match) begin
    if (apb_after_apb_reset) hits[CP_APB_AFTER_APB_RESET] = 1;
    if (apb_after_core_reset) hits[CP_APB_AFTER_CORE_RESET] = 1;
    if (apb_after_short_reset) hits[CP_APB_RESET_SHORT] = 1;
  end
  if (!apb_is_write && core_side && model_match && presetn_fall_time > apb_setup_time) begin
    hits[CP_CORE_READ_OVER_APB_RESET] = 1;
  end
  if (apb_is_write && ctrl_request(apb_addr, apb_wdata) && presetn_fall_time > apb_setup_time) begin
    hits[CP_CTRL_HELD_OVER_APB_RESET] = 1;
  end

  // CTRL requests, and one set up on the edge after another of the same bit
  if (apb_is_write && ctrl_request(apb_addr, apb_wdata)) begin
    if (apb_back_to_back) hits[CP_CTRL_BACK_TO_BACK] = 1;
    apb_request_edge = apb_edge;
    apb_request_bits = apb_wdata;
    apb_request_time = $realtime;
  end

  // Writes that start a resynchronization or a commit
  if (apb_is_write && apb_addr == REG_CTRL) begin
    if ((apb_wdata & CTRL_RESYNC) != 0) begin
      resync_requested = 1;
      pending_causes[CAUSE_CTRL] = 1;
    end
    if ((apb_wdata & CTRL_COMMIT) != 0 && follower_running && commit_traffic_clock < 0) begin
      commit_traffic_clock = cycle;
    end
  end
  if (apb_is_write || !model_match) return;

  // Reads that show a rare state
  if (apb_addr == REG_STATUS && rdata[1]) hits[CP_ABORT_CORE] = 1;
  if (apb_addr == REG_CORE_STATUS && rdata[3]) hits[CP_ABORT_APB] = 1;
  if (apb_addr >= 'h720 && apb_addr <= 'h734 && rdata != 0) begin
    hits[CP_EB_CORRECTED+int'(apb_addr-'h720)/4] = 1;
  end
  if (apb_addr == REG_LINK_STATE) begin
    for (int link = 0; link < NL; link++) states[kind_of_link(link)][rdata[2*link+:2]] = 1;
  end
endfunction

// Called on every rising edge of pclk
function automatic void cover_apb_step();
  bit [APB_POINTS-1:0] hits;
  bit [3:0][3:0] states;
  hits   = '0;
  states = '0;
  if (psel && !penable) begin
    apb_addr = 32'(paddr) & 'hFFC;
    apb_is_write = pwrite;
    apb_wdata = pwdata;
    apb_after_apb_reset = presetn && presetn_was_low;
    apb_after_core_reset = core_release_armed && rst_ni &&
        $realtime - core_release_time <= 4 * pclk_half;
    if (rst_ni) core_release_armed = 0;
    apb_core_reset_seen = !rst_ni;
    apb_pending_at_start = bpf_model_commit_pending() != 0;
    apb_setup_time = $realtime;
    apb_back_to_back = pwrite && apb_addr == REG_CTRL && apb_request_edge == apb_edge - 1 &&
        (pwdata & apb_request_bits & (CTRL_RESYNC | CTRL_CLEAR)) != 0;
    apb_after_short_reset = short_reset_pending;
    short_reset_pending = 0;
  end
  if (psel && !rst_ni) apb_core_reset_seen = 1;
  if (psel && penable && pready) apb_completed_transfer(pslverr, prdata, hits, states);
  presetn_was_low = !presetn;
  if (reset_after_request) begin
    hits[CP_APB_RESET_AFTER_REQUEST] = 1;
    reset_after_request = 0;
  end
  cover_apb_points(hits, states);
  for (int p = 0; p < APB_POINTS; p++) apb_point_hits[p] += int'(hits[p]);
  apb_edge++;
endfunction

// Tests for the points that the other tests leave out

// Links 0, 2, 4 and 5 (one of each kind) lose their frames, requalify, go down and come back,
// and LINK_STATE is read in every state
task automatic test_cover_link_states();
  tb_config cfg;
  int links[4] = '{0, 2, 4, 5};
  int unsigned count;
  bit error;
  cfg = new();
  cfg.qual_count = 6;
  cfg.err_limit = 2;
  standard_start(cfg, 1);
  min_events = 40;

  // Frames dropped over slots 12 to 17 and 32 to 33, link_up low over slots 28 to 31
  foreach (links[i]) begin
    window_t w;
    for (int index = 12; index < 18; index++)
    injection_plan[longint'(index*16+links[i])] = INJ_DROP;
    for (int index = 32; index < 34; index++)
    injection_plan[longint'(index*16+links[i])] = INJ_DROP;
    w.link = links[i];
    w.from = planned_start(28) - 20;
    w.to   = planned_start(32) - 10;
    down_windows.push_back(w);
  end

  check_link_states(3, links, 2, "while qualifying after the first bc0");
  check_link_states(10, links, 3, "once qualified");
  check_link_states(15, links, 1, "after ERR_LIMIT missing frames");
  check_link_states(20, links, 2, "while requalifying");
  check_link_states(30, links, 0, "with link_up low");
  check_link_states(33, links, 1, "back up without frames");

  finish_checks_at(slot_end(50));
  foreach (links[i]) begin
    apb_read(REG_LINK_COUNT + 16 * links[i] + 12, count, error);
    if (count != 1) fail($sformatf("link %0d lost lock %0d times, expected 1", links[i], count));
  end
  expect_no_link_errors(44, 50, "after the link faults");
endtask

// Reads LINK_STATE early in source slot `index`. The listed links must be in state `want`, the
// others too before slot 8 and ACTIVE after it.
task automatic check_link_states(input int index, input int links[4], input int want,
                                 input string what);
  int unsigned state;
  bit error;
  wait_clock(planned_start(index) + 4);
  apb_read(REG_LINK_STATE, state, error);
  for (int link = 0; link < NL; link++) begin
    int expected;
    expected = index < 8 ? want : 3;
    foreach (links[i]) if (links[i] == link) expected = want;
    if (error || int'(state[2*link+:2]) != expected) begin
      fail($sformatf(
           "LINK_STATE %s: link %0d in state %0d, expected %0d",
           what,
           link,
           state[2*link+:2],
           expected
           ));
    end
  end
endtask

// A commit that a core reset aborts, then refused accesses during traffic
task automatic test_cover_apb();
  tb_config cfg;
  tb_config next;
  int unsigned data;
  bit error;
  int waits;
  longint reset_start;
  longint restart;
  int unsigned refused[4] = '{'h200, 'h738, REG_ID, REG_EVENTS};
  cfg = new();
  standard_start(cfg, 1);
  min_events  = 25;

  // The first bc0 flipped the epoch, so a commit within 640 clocks of it is still pending when
  // the core reset comes
  reset_start = first_bc0 + 300;
  reset_from.push_back(reset_start);
  reset_to.push_back(reset_start + 200);
  next = cfg.clone();
  next.neutral_pt_min = 9;
  program_config(next, 0);
  wait_clock(first_bc0 + 60);
  apb_write(REG_CTRL, CTRL_COMMIT);
  if (cycle >= reset_start) fail("commit written after the core reset started");
  wait_clock(reset_start + 100);
  apb_read(REG_STATUS, data, error);
  if (error || data[0] || !data[1] || !data[2]) begin
    fail($sformatf("STATUS after a commit aborted by a core reset: %08h", data));
  end

  // Software commits again and restarts the timebase
  wait_clock(reset_start + 260);
  commit_config();
  apb_check(REG_STATUS);
  apb_check(REG_NEUTRAL_PT_MIN);
  restart = cycle + 300;
  restart_orbits(restart, 1);
  first_bc0 = restart;

  // Unmapped addresses and read-only registers refuse writes during traffic
  wait_clock(restart + 10 * SLOT_CLOCKS);
  apb_read('h038, data, error);
  if (!error || data != 0) fail($sformatf("unmapped read: PSLVERR %0d data %08h", error, data));
  foreach (refused[i]) begin
    apb_do(APB_WRITE, refused[i], 1, data, error, waits);
    if (!error) fail($sformatf("write to %03h without PSLVERR", refused[i]));
  end
  apb_check(REG_ID);
  apb_check(REG_EVENTS);
  finish_checks_at(slot_end(30));
endtask

task automatic cover_run_test(input string name, output bit known);
  known = 1;
  case (name)
    "tb_cover_link_states": test_cover_link_states();
    "tb_cover_apb": test_cover_apb();
    default: known = 0;
  endcase
endtask
