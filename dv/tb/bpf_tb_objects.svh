// Objects link tests of the top-level testbench, included in bpf_tb

// Output ranks a full event fills, 32 per region
localparam int OBJ_FULL_RANKS = LARGE ? 128 : 96;

// Cases of the objects tests, each counted once link 2 of its event matched the model
typedef enum int {
  OC_PHI_M720,
  OC_PHI_M719,
  OC_PHI_M361,
  OC_PHI_M360,
  OC_PHI_M359,
  OC_PHI_M1,
  OC_PHI_0,
  OC_PHI_1,
  OC_PHI_359,
  OC_PHI_360,
  OC_PHI_361,
  OC_PHI_719,
  OC_MET_ZERO,
  OC_EMPTY,
  OC_FULL_MAX_PT,
  OC_SUM_SATURATED,
  OC_MET_SATURATED,
  OC_JET_SATURATED,
  OC_JET_SEAM,
  OC_DETA_92,
  OC_DETA_300,
  OC_DPHI_92_SEAM,
  OC_DETA_91_IN,
  OC_DPHI_91_SEAM_IN,
  OC_TWO_CONES,
  OC_PAIR_SEED_MEMBER,
  OC_SEEDS_CONSECUTIVE,
  OC_MEMBER_NEXT_PAIR,
  OC_EQUAL_PT_JETS,
  OC_BELOW_SEED,
  OC_JETS_16,
  OC_JET_OVERFLOW,
  OC_PT_MIN_EXACT,
  OC_PT_MIN_BELOW,
  OC_LAST_IN_NEXT_CONE,
  OC_SEED_OVERLAP,
  OC_JETS_SENT,
  OC_MANY_JETS,
  OC_NULL_MID,
  OC_LATE_LINK0,
  OC_LATE_LINK1,
  OC_OBJECTS_BEFORE_BUFFER,
  OC_BANK_MATTERS,
  OC_EPOCH_FLIP,
  OC_SKIPPED,
  OC_RESET_CUT,
  OC_RESET_IDLE,
  OC_AFTER_RESET,
  OC_OVERFLOW_READ,
  OC_OVERFLOW_CLEARED,
  OC_TAU_ONE_PRONG,
  OC_TAU_PI0_BELOW,
  OC_TAU_PI0_EXACT,
  OC_TAU_THREE_PLUS,
  OC_TAU_THREE_MINUS,
  OC_TAU_CHARGE_P3,
  OC_TAU_CHARGE_M3,
  OC_TAU_TWO_HADRONS,
  OC_TAU_FOUR_HADRONS,
  OC_TAU_FIVE_HADRONS,
  OC_TAU_ELECTRON,
  OC_TAU_MUON,
  OC_TAU_NEUTRAL,
  OC_TAU_OUTER_HADRON,
  OC_TAU_CONE_EDGE,
  OC_TAU_CONE_OUTSIDE,
  OC_TAU_OTHER_CONE,
  OC_TAU_ISO_EXACT,
  OC_TAU_ISO_OVER,
  OC_TAU_PT_MIN_EXACT,
  OC_TAU_PT_MIN_BELOW,
  OC_TAU_PT_SATURATED,
  OC_TAU_WIDE_CONE,
  OC_TAU_UNSENT_JET,
  OC_TAU_EIGHT,
  OC_TAU_OVERFLOW,
  OC_TAU_OVERFLOW_READ,
  OC_TAU_OVERFLOW_CLEARED,
  OC_TAU_ORDER,
  OC_TAU_EQUAL_PT,
  OC_TAU_PHOTON_SEED,
  OC_TAU_SEAM,
  OC_TAU_BANK_MATTERS,
  OC_CASES
} obj_case_e;

localparam int OBJ_PHI_CASES[12] = '{-720, -719, -361, -360, -359, -1, 0, 1, 359, 360, 361, 719};

// Test plan cover points of the objects link, one per case, hit by a test that counted the case
function automatic void cover_object_points(bit [OC_CASES-1:0] hits);
  cp_obj_phi_m720 : cover (hits[OC_PHI_M720]);
  cp_obj_phi_m719 : cover (hits[OC_PHI_M719]);
  cp_obj_phi_m361 : cover (hits[OC_PHI_M361]);
  cp_obj_phi_m360 : cover (hits[OC_PHI_M360]);
  cp_obj_phi_m359 : cover (hits[OC_PHI_M359]);
  cp_obj_phi_m1 : cover (hits[OC_PHI_M1]);
  cp_obj_phi_0 : cover (hits[OC_PHI_0]);
  cp_obj_phi_1 : cover (hits[OC_PHI_1]);
  cp_obj_phi_359 : cover (hits[OC_PHI_359]);
  cp_obj_phi_360 : cover (hits[OC_PHI_360]);
  cp_obj_phi_361 : cover (hits[OC_PHI_361]);
  cp_obj_phi_719 : cover (hits[OC_PHI_719]);
  cp_obj_met_zero : cover (hits[OC_MET_ZERO]);
  cp_obj_empty : cover (hits[OC_EMPTY]);
  cp_obj_full_max_pt : cover (hits[OC_FULL_MAX_PT]);
  cp_obj_sum_saturated : cover (hits[OC_SUM_SATURATED]);
  cp_obj_met_saturated : cover (hits[OC_MET_SATURATED]);
  cp_obj_jet_saturated : cover (hits[OC_JET_SATURATED]);
  cp_obj_jet_seam : cover (hits[OC_JET_SEAM]);
  cp_obj_deta_92 : cover (hits[OC_DETA_92]);
  cp_obj_deta_300 : cover (hits[OC_DETA_300]);
  cp_obj_dphi_92_seam : cover (hits[OC_DPHI_92_SEAM]);
  cp_obj_deta_91_in : cover (hits[OC_DETA_91_IN]);
  cp_obj_dphi_91_seam_in : cover (hits[OC_DPHI_91_SEAM_IN]);
  cp_obj_two_cones : cover (hits[OC_TWO_CONES]);
  cp_obj_pair_seed_member : cover (hits[OC_PAIR_SEED_MEMBER]);
  cp_obj_seeds_consecutive : cover (hits[OC_SEEDS_CONSECUTIVE]);
  cp_obj_member_next_pair : cover (hits[OC_MEMBER_NEXT_PAIR]);
  cp_obj_equal_pt_jets : cover (hits[OC_EQUAL_PT_JETS]);
  cp_obj_below_seed : cover (hits[OC_BELOW_SEED]);
  cp_obj_jets_16 : cover (hits[OC_JETS_16]);
  cp_obj_jet_overflow : cover (hits[OC_JET_OVERFLOW]);
  cp_obj_pt_min_exact : cover (hits[OC_PT_MIN_EXACT]);
  cp_obj_pt_min_below : cover (hits[OC_PT_MIN_BELOW]);
  cp_obj_last_in_next_cone : cover (hits[OC_LAST_IN_NEXT_CONE]);
  cp_obj_seed_overlap : cover (hits[OC_SEED_OVERLAP]);
  cp_obj_jets_sent : cover (hits[OC_JETS_SENT]);
  cp_obj_many_jets : cover (hits[OC_MANY_JETS]);
  cp_obj_null_mid : cover (hits[OC_NULL_MID]);
  cp_obj_late_link0 : cover (hits[OC_LATE_LINK0]);
  cp_obj_late_link1 : cover (hits[OC_LATE_LINK1]);
  cp_obj_objects_before_buffer : cover (hits[OC_OBJECTS_BEFORE_BUFFER]);
  cp_obj_bank_matters : cover (hits[OC_BANK_MATTERS]);
  cp_obj_epoch_flip : cover (hits[OC_EPOCH_FLIP]);
  cp_obj_skipped : cover (hits[OC_SKIPPED]);
  cp_obj_reset_cut : cover (hits[OC_RESET_CUT]);
  cp_obj_reset_idle : cover (hits[OC_RESET_IDLE]);
  cp_obj_after_reset : cover (hits[OC_AFTER_RESET]);
  cp_obj_overflow_read : cover (hits[OC_OVERFLOW_READ]);
  cp_obj_overflow_cleared : cover (hits[OC_OVERFLOW_CLEARED]);
  cp_obj_tau_one_prong : cover (hits[OC_TAU_ONE_PRONG]);
  cp_obj_tau_pi0_below : cover (hits[OC_TAU_PI0_BELOW]);
  cp_obj_tau_pi0_exact : cover (hits[OC_TAU_PI0_EXACT]);
  cp_obj_tau_three_plus : cover (hits[OC_TAU_THREE_PLUS]);
  cp_obj_tau_three_minus : cover (hits[OC_TAU_THREE_MINUS]);
  cp_obj_tau_charge_p3 : cover (hits[OC_TAU_CHARGE_P3]);
  cp_obj_tau_charge_m3 : cover (hits[OC_TAU_CHARGE_M3]);
  cp_obj_tau_two_hadrons : cover (hits[OC_TAU_TWO_HADRONS]);
  cp_obj_tau_four_hadrons : cover (hits[OC_TAU_FOUR_HADRONS]);
  cp_obj_tau_five_hadrons : cover (hits[OC_TAU_FIVE_HADRONS]);
  cp_obj_tau_electron : cover (hits[OC_TAU_ELECTRON]);
  cp_obj_tau_muon : cover (hits[OC_TAU_MUON]);
  cp_obj_tau_neutral : cover (hits[OC_TAU_NEUTRAL]);
  cp_obj_tau_outer_hadron : cover (hits[OC_TAU_OUTER_HADRON]);
  cp_obj_tau_cone_edge : cover (hits[OC_TAU_CONE_EDGE]);
  cp_obj_tau_cone_outside : cover (hits[OC_TAU_CONE_OUTSIDE]);
  cp_obj_tau_other_cone : cover (hits[OC_TAU_OTHER_CONE]);
  cp_obj_tau_iso_exact : cover (hits[OC_TAU_ISO_EXACT]);
  cp_obj_tau_iso_over : cover (hits[OC_TAU_ISO_OVER]);
  cp_obj_tau_pt_min_exact : cover (hits[OC_TAU_PT_MIN_EXACT]);
  cp_obj_tau_pt_min_below : cover (hits[OC_TAU_PT_MIN_BELOW]);
  cp_obj_tau_pt_saturated : cover (hits[OC_TAU_PT_SATURATED]);
  cp_obj_tau_wide_cone : cover (hits[OC_TAU_WIDE_CONE]);
  cp_obj_tau_unsent_jet : cover (hits[OC_TAU_UNSENT_JET]);
  cp_obj_tau_eight : cover (hits[OC_TAU_EIGHT]);
  cp_obj_tau_overflow : cover (hits[OC_TAU_OVERFLOW]);
  cp_obj_tau_overflow_read : cover (hits[OC_TAU_OVERFLOW_READ]);
  cp_obj_tau_overflow_cleared : cover (hits[OC_TAU_OVERFLOW_CLEARED]);
  cp_obj_tau_order : cover (hits[OC_TAU_ORDER]);
  cp_obj_tau_equal_pt : cover (hits[OC_TAU_EQUAL_PT]);
  cp_obj_tau_photon_seed : cover (hits[OC_TAU_PHOTON_SEED]);
  cp_obj_tau_seam : cover (hits[OC_TAU_SEAM]);
  cp_obj_tau_bank_matters : cover (hits[OC_TAU_BANK_MATTERS]);
endfunction

// Tau registers of one bank
typedef struct packed {
  int unsigned signal_dr2;
  int unsigned pt_min;
  int unsigned pi0_pt;
  int unsigned iso;
} obj_tau_config_t;

localparam obj_tau_config_t OBJ_TAU_RESET = '{525, 80, 10, 64};

// Jets and taus of one event by the rules of the interface
class obj_jets;
  int created;
  bit overflow;
  int unsigned pt[16];
  longint unsigned raw_pt[16];
  int eta[16];
  int phi[16];
  int count[16];
  int displaced[16];
  int seed_rank[16];
  int member[128];
  int sent;
  int order[16];
  int unsigned ht;

  // Signal cone sums. The hadron count is not capped, and first_charge adds up the first three.
  obj_tau_config_t tau_config;
  int cone;
  int dr2[128];
  int hadrons[16];
  int charge[16];
  int first_charge[16];
  longint unsigned charged_pt[16];
  longint unsigned photon_pt[16];
  bit electron[16];
  bit muon[16];
  bit neutral[16];

  bit is_tau[16];
  int unsigned tau_pt[16];
  int unsigned photons[16];
  int isolation[16];
  int mode[16];
  bit iso_bit[16];
  int taus;
  int tau_order[16];
  bit tau_overflow;
endclass

class obj_record;
  longint word0;
  longint start;
  int slot;
  int crossing;
  int orbit;
  int epoch;
  int index;
  word_t ranks[128];
  word_t expected[66];
  word_t seen[66];
  word_t error;
  bit late[2];
  int clocks;
  int bad;
  bit matched;
  bit [OC_CASES-1:0] cases;
  obj_jets jets;
endclass

// Configuration banks of the jet thresholds, by epoch
int unsigned obj_seed_bank[2] = '{8, 8};
int unsigned obj_min_bank[2] = '{60, 60};
int unsigned obj_shadow_seed = 8;
int unsigned obj_shadow_min = 60;
obj_tau_config_t obj_tau_bank[2] = '{OBJ_TAU_RESET, OBJ_TAU_RESET};
obj_tau_config_t obj_shadow_tau = OBJ_TAU_RESET;

obj_record obj_open[$];
obj_record obj_done[$];
obj_record obj_previous;
int obj_hits[OC_CASES];
obj_case_e obj_required[$];
int obj_model_errors = 0;
int obj_model_checked = 0;
int obj_overflow_count = 0;
int obj_tau_overflow_count = 0;
string obj_tau_intent[int];
int obj_reset_clocks = 0;
bit obj_last_valid = 0;
bit obj_last_ctrl = 0;

// Fields

function automatic int obj_eta(word_t word);
  logic signed [10:0] value;
  value = word[46:36];
  return int'(value);
endfunction

function automatic int obj_phi(word_t word);
  logic signed [10:0] value;
  value = word[35:25];
  return int'(value);
endfunction

function automatic int obj_wrap(int delta);
  while (delta >= 720) delta -= 1440;
  while (delta < -720) delta += 1440;
  return delta;
endfunction

function automatic int obj_abs(int value);
  return value < 0 ? -value : value;
endfunction

// Candidate a in the cone of seed b
function automatic bit obj_in_cone(int eta_a, int phi_a, int eta_b, int phi_b);
  int deta;
  int dphi;
  deta = eta_a - eta_b;
  dphi = obj_wrap(phi_a - phi_b);
  return obj_abs(deta) <= 91 && obj_abs(dphi) <= 91 && deta * deta + dphi * dphi <= 8403;
endfunction

function automatic int obj_dr2(int eta_a, int phi_a, int eta_b, int phi_b);
  int deta;
  int dphi;
  deta = eta_a - eta_b;
  dphi = obj_wrap(phi_a - phi_b);
  return deta * deta + dphi * dphi;
endfunction

function automatic int unsigned obj_saturate(longint unsigned value);
  return value > 65535 ? 65535 : int'(value);
endfunction

// One pass over the ranks, then the jets sent in pT order and the taus
function automatic obj_jets obj_find_jets(const ref word_t ranks[128], input int unsigned seed_pt,
                                          input int unsigned pt_min,
                                          input obj_tau_config_t tau_config);
  obj_jets jets;
  jets = new();
  jets.created = 0;
  jets.overflow = 0;
  jets.tau_config = tau_config;
  jets.cone = tau_config.signal_dr2 > 8403 ? 8403 : int'(tau_config.signal_dr2);
  for (int r = 0; r < 128; r++) begin
    int pt;
    int eta;
    int phi;
    int joined;
    jets.member[r] = -2;
    jets.dr2[r] = -1;
    if (!ranks[r][63]) continue;
    pt = int'(ranks[r][62:47]);
    eta = obj_eta(ranks[r]);
    phi = obj_phi(ranks[r]);
    joined = -1;
    for (int j = 0; j < jets.created && joined < 0; j++) begin
      if (obj_in_cone(eta, phi, jets.eta[j], jets.phi[j])) joined = j;
    end
    if (joined < 0 && pt >= int'(seed_pt) && jets.created < 16) begin
      joined = jets.created++;
      jets.eta[joined] = eta;
      jets.phi[joined] = phi;
      jets.raw_pt[joined] = 0;
      jets.count[joined] = 0;
      jets.displaced[joined] = 0;
      jets.seed_rank[joined] = r;
      jets.hadrons[joined] = 0;
      jets.charge[joined] = 0;
      jets.first_charge[joined] = 0;
      jets.charged_pt[joined] = 0;
      jets.photon_pt[joined] = 0;
      jets.electron[joined] = 0;
      jets.muon[joined] = 0;
      jets.neutral[joined] = 0;
    end
    jets.member[r] = joined;
    if (joined < 0) begin
      if (pt >= int'(seed_pt)) jets.overflow = 1;
      continue;
    end
    jets.raw_pt[joined] += longint'(pt);
    jets.count[joined]++;
    jets.displaced[joined] += int'(ranks[r][1]);

    // Signal cone
    jets.dr2[r] = obj_dr2(eta, phi, jets.eta[joined], jets.phi[joined]);
    if (jets.dr2[r] > jets.cone) continue;
    case (int'(ranks[r][24:22]))
      1: begin
        jets.hadrons[joined]++;
        jets.charge[joined] += ranks[r][2] ? 1 : -1;
        if (jets.hadrons[joined] <= 3) jets.first_charge[joined] += ranks[r][2] ? 1 : -1;
        jets.charged_pt[joined] += longint'(pt);
      end
      2: jets.electron[joined] = 1;
      3: jets.muon[joined] = 1;
      4: jets.neutral[joined] = 1;
      5: jets.photon_pt[joined] += longint'(pt);
      default: ;
    endcase
  end

  jets.sent = 0;
  jets.ht   = 0;
  for (int j = 0; j < jets.created; j++) begin
    jets.pt[j] = jets.raw_pt[j] > 65535 ? 65535 : int'(jets.raw_pt[j]);
    if (jets.pt[j] < pt_min) continue;
    jets.order[jets.sent++] = j;
    jets.ht += jets.pt[j];
  end

  // Insertion sort keeps creation order on equal pT
  for (int i = 1; i < jets.sent; i++) begin
    int moving;
    int k;
    moving = jets.order[i];
    k = i - 1;
    while (k >= 0 && jets.pt[jets.order[k]] < jets.pt[moving]) begin
      jets.order[k+1] = jets.order[k];
      k--;
    end
    jets.order[k+1] = moving;
  end

  // Taus in creation order, then sorted by tau pT
  jets.taus = 0;
  for (int j = 0; j < jets.created; j++) begin
    int unsigned charged;
    charged = obj_saturate(jets.charged_pt[j]);
    jets.photons[j] = obj_saturate(jets.photon_pt[j]);
    jets.tau_pt[j] = obj_saturate(longint'(charged) + longint'(jets.photons[j]));
    jets.isolation[j] = int'(jets.pt[j]) - int'(jets.tau_pt[j]);
    jets.is_tau[j] = (jets.hadrons[j] == 1 || jets.hadrons[j] == 3) &&
        (jets.charge[j] == 1 || jets.charge[j] == -1) && !jets.electron[j] && !jets.muon[j] &&
        jets.tau_pt[j] >= tau_config.pt_min;
    jets.mode[j] = jets.hadrons[j] == 3 ? 2 : jets.photons[j] >= tau_config.pi0_pt ? 1 : 0;
    jets.iso_bit[j] = 256 * longint'(jets.isolation[j]) <=
        longint'(tau_config.iso) * longint'(jets.tau_pt[j]);
    if (jets.is_tau[j]) jets.tau_order[jets.taus++] = j;
  end
  for (int i = 1; i < jets.taus; i++) begin
    int moving;
    int k;
    moving = jets.tau_order[i];
    k = i - 1;
    while (k >= 0 && jets.tau_pt[jets.tau_order[k]] < jets.tau_pt[moving]) begin
      jets.tau_order[k+1] = jets.tau_order[k];
      k--;
    end
    jets.tau_order[k+1] = moving;
  end
  jets.tau_overflow = jets.taus > 8;
  return jets;
endfunction

function automatic word_t obj_word1(obj_jets jets);
  word_t word;
  word = '0;
  word[63:44] = 20'(jets.ht);
  word[43:39] = 5'(jets.sent);
  word[38:35] = 4'(jets.taus > 8 ? 8 : jets.taus);
  word[34] = jets.overflow;
  word[33] = jets.tau_overflow;
  return word;
endfunction

function automatic word_t obj_tau_word(obj_jets jets, int position);
  word_t word;
  int j;
  word = '0;
  if (position >= jets.taus || position >= 8) return word;
  j = jets.tau_order[position];
  word[63] = 1'b1;
  word[62:47] = 16'(jets.tau_pt[j]);
  word[46:36] = 11'(jets.eta[j]);
  word[35:25] = 11'(jets.phi[j]);
  word[24:23] = 2'(jets.mode[j]);
  word[22] = jets.charge[j] > 0;
  word[21] = jets.iso_bit[j];
  word[20:5] = 16'(jets.isolation[j]);
  return word;
endfunction

function automatic word_t obj_jet_word(obj_jets jets, int position);
  word_t word;
  int j;
  word = '0;
  if (position >= jets.sent) return word;
  j = jets.order[position];
  word[63] = 1'b1;
  word[62:47] = 16'(jets.pt[j]);
  word[46:36] = 11'(jets.eta[j]);
  word[35:25] = 11'(jets.phi[j]);
  word[24:17] = 8'(jets.count[j]);
  word[16:13] = 4'(jets.displaced[j] > 15 ? 15 : jets.displaced[j]);
  return word;
endfunction

function automatic longint unsigned obj_scalar_sum(const ref word_t ranks[128]);
  longint unsigned sum;
  sum = 0;
  for (int r = 0; r < 128; r++) if (ranks[r][63]) sum += ranks[r][62:47];
  return sum;
endfunction

function automatic int obj_valid_ranks(const ref word_t ranks[128]);
  int count;
  count = 0;
  for (int r = 0; r < 128; r++) count += int'(ranks[r][63]);
  return count;
endfunction

// Jets, sums and frame of the model's objects against our own reading of the rules. The jet
// words and the scalar sum are exact, the missing transverse energy is held to its stated
// bounds around the double-precision vector sum.
function automatic void obj_check_model(obj_record rec);
  word_t want;
  longint unsigned sum;
  real x;
  real y;
  real length;
  real bound;
  int met;
  word_t trailer;
  frame_t flat;

  obj_model_checked++;
  trailer = rec.expected[65];
  foreach (flat[i]) flat[i] = rec.expected[i];
  if (trailer[63:32] != frame_crc(flat, 65)) obj_model_fail(rec, 65, "trailer CRC");
  if (trailer[31] != 1'(rec.epoch) || trailer[30] != rec.late[0] || trailer[29] != rec.late[1] ||
      int'(trailer[28:19]) != rec.slot || int'(trailer[18:7]) != rec.crossing ||
      int'(trailer[6:0]) != (rec.orbit & 127)) begin
    obj_model_fail(rec, 65, "trailer tag");
  end
  for (int w = 26; w < 65; w++) if (rec.expected[w] != 0) obj_model_fail(rec, w, "reserved word");
  if (rec.expected[0][36:20] != 0 || rec.expected[1][32:0] != 0)
    obj_model_fail(rec, 0, "reserved bits");

  // Ranks lost in the output buffer still count, so only the frame is checked then
  if (rec.late[0] || rec.late[1]) return;

  sum = obj_scalar_sum(rec.ranks);
  if (rec.expected[0][19:0] != (sum > 1048575 ? 20'hFFFFF : 20'(sum)))
    obj_model_fail(rec, 0, "scalar sum");
  want = obj_word1(rec.jets);
  if (rec.expected[1] != want) obj_model_fail(rec, 1, $sformatf("expected %016h", want));
  for (int p = 0; p < 16; p++) begin
    want = obj_jet_word(rec.jets, p);
    if (rec.expected[2+p] != want) obj_model_fail(rec, 2 + p, $sformatf("expected %016h", want));
  end
  for (int p = 0; p < 8; p++) begin
    want = obj_tau_word(rec.jets, p);
    if (rec.expected[18+p] != want) obj_model_fail(rec, 18 + p, $sformatf("expected %016h", want));
  end

  x = 0.0;
  y = 0.0;
  for (int r = 0; r < 128; r++) begin
    real angle;
    if (!rec.ranks[r][63]) continue;
    angle = real'(obj_phi(rec.ranks[r])) * 3.14159265358979323846 / 720.0;
    x -= real'(rec.ranks[r][62:47]) * $cos(angle);
    y -= real'(rec.ranks[r][62:47]) * $sin(angle);
  end
  length = $sqrt(x * x + y * y);
  bound = 2.0 + real'(sum) / 65536.0;
  met = int'(rec.expected[0][63:48]);
  if (length + bound < 65535.0) begin
    if (real'(met) > length + bound || real'(met) < length - bound) begin
      obj_model_fail(rec, 0, $sformatf("missing ET %0d, vector length %.2f", met, length));
    end
  end else if (length - bound > 65535.0 && met != 65535) begin
    obj_model_fail(rec, 0, $sformatf("missing ET %0d, vector length %.2f", met, length));
  end
  if (length >= 32.0 && length >= real'(sum) / 64.0) begin
    logic signed [10:0] direction;
    real angle;
    real delta;
    direction = rec.expected[0][47:37];
    angle = $atan2(y, x) * 720.0 / 3.14159265358979323846;
    delta = real'(int'(direction)) - angle;
    while (delta >= 720.0) delta -= 1440.0;
    while (delta < -720.0) delta += 1440.0;
    if (delta > 1.0 || delta < -1.0) begin
      obj_model_fail(rec, 0, $sformatf("direction %0d, vector angle %.2f", int'(direction), angle));
    end
  end
endfunction

function automatic void obj_model_fail(obj_record rec, int word, string what);
  obj_model_errors++;
  if (obj_model_errors <= 20) begin
    fail($sformatf(
         "model objects of slot %0d, word %0d %016h: %s", rec.slot, word, rec.expected[word], what
         ));
  end
endfunction

// Cases from the model's ranks and objects of the event

function automatic void obj_set(obj_record rec, obj_case_e which);
  rec.cases[which] = 1'b1;
endfunction

function automatic void obj_classify(obj_record rec, obj_record previous);
  obj_jets jets;
  int count;
  longint unsigned sum;
  int unsigned seed_pt;
  int unsigned pt_min;
  jets = rec.jets;
  count = obj_valid_ranks(rec.ranks);
  sum = obj_scalar_sum(rec.ranks);
  seed_pt = obj_seed_bank[rec.epoch];
  pt_min = obj_min_bank[rec.epoch];

  if (count == 1) begin
    for (int i = 0; i < 12; i++) begin
      if (obj_phi(rec.ranks[0]) == OBJ_PHI_CASES[i])
        obj_set(rec, obj_case_e'(int'(OC_PHI_M720) + i));
    end
  end
  if (count >= 2 && rec.expected[0][63:48] == 0 && sum > 0) obj_set(rec, OC_MET_ZERO);
  if (count == 0) obj_set(rec, OC_EMPTY);
  if (count == OBJ_FULL_RANKS) begin
    bit all_max;
    all_max = 1;
    for (int r = 0; r < 128; r++)
    if (rec.ranks[r][63] && rec.ranks[r][62:47] != 16'hFFFF) all_max = 0;
    if (all_max) obj_set(rec, OC_FULL_MAX_PT);
  end
  if (sum > 1048575) obj_set(rec, OC_SUM_SATURATED);
  if (rec.expected[0][63:48] == 16'hFFFF) obj_set(rec, OC_MET_SATURATED);
  for (int j = 0; j < jets.created; j++) if (jets.raw_pt[j] > 65535) obj_set(rec, OC_JET_SATURATED);
  if (jets.sent > 0) obj_set(rec, OC_JETS_SENT);
  if (jets.created >= 8) obj_set(rec, OC_MANY_JETS);
  if (jets.created == 16 && !jets.overflow) obj_set(rec, OC_JETS_16);
  if (jets.overflow) obj_set(rec, OC_JET_OVERFLOW);
  for (int j = 0; j < jets.created; j++) begin
    if (jets.pt[j] == pt_min) obj_set(rec, OC_PT_MIN_EXACT);
    if (pt_min > 0 && jets.pt[j] == pt_min - 1) obj_set(rec, OC_PT_MIN_BELOW);
  end
  for (int a = 0; a < jets.sent; a++) begin
    for (int b = a + 1; b < jets.sent; b++) begin
      if (jets.pt[jets.order[a]] == jets.pt[jets.order[b]]) obj_set(rec, OC_EQUAL_PT_JETS);
    end
  end

  // Pairs of candidates, in events small enough to look at every pair
  if (count <= 24) begin
    for (int a = 0; a < 128; a++) begin
      if (!rec.ranks[a][63]) continue;
      for (int b = a + 1; b < 128; b++) begin
        int deta;
        int dphi;
        int raw;
        bit same;
        bit apart;
        if (!rec.ranks[b][63]) continue;
        deta  = obj_abs(obj_eta(rec.ranks[a]) - obj_eta(rec.ranks[b]));
        raw   = obj_abs(obj_phi(rec.ranks[a]) - obj_phi(rec.ranks[b]));
        dphi  = obj_abs(obj_wrap(obj_phi(rec.ranks[a]) - obj_phi(rec.ranks[b])));
        same  = jets.member[a] >= 0 && jets.member[a] == jets.member[b];
        apart = jets.member[a] >= 0 && jets.member[b] >= 0 && jets.member[a] != jets.member[b];
        if (same && raw > 720) obj_set(rec, OC_JET_SEAM);
        if (apart && deta == 92 && dphi <= 10) obj_set(rec, OC_DETA_92);
        if (apart && deta == 300 && dphi <= 10) obj_set(rec, OC_DETA_300);
        if (apart && deta == 0 && dphi == 92 && raw > 720) obj_set(rec, OC_DPHI_92_SEAM);
        if (same && deta == 91 && dphi <= 10) obj_set(rec, OC_DETA_91_IN);
        if (same && deta == 0 && dphi == 91 && raw > 720) obj_set(rec, OC_DPHI_91_SEAM_IN);
      end
    end
  end

  for (int r = 0; r < 128; r++) begin
    int j;
    j = jets.member[r];
    if (j == -2) continue;
    if (j == -1 && rec.ranks[r][62:47] < seed_pt) obj_set(rec, OC_BELOW_SEED);
    if (j < 0) continue;
    for (int other = 0; other < jets.created; other++) begin
      if (other != j && jets.seed_rank[other] < r && obj_in_cone(
              obj_eta(rec.ranks[r]), obj_phi(rec.ranks[r]), jets.eta[other], jets.phi[other]
          ))
        obj_set(rec, OC_TWO_CONES);
    end
    if (jets.seed_rank[j] == r) continue;
    if (r % 2 == 1 && jets.seed_rank[j] == r - 1) obj_set(rec, OC_PAIR_SEED_MEMBER);
    if (r / 2 == jets.seed_rank[j] / 2 + 1) obj_set(rec, OC_MEMBER_NEXT_PAIR);
  end
  for (int a = 0; a < jets.created; a++) begin
    for (int b = 0; b < jets.created; b++) begin
      if (jets.seed_rank[b] / 2 == jets.seed_rank[a] / 2 + 1) obj_set(rec, OC_SEEDS_CONSECUTIVE);
    end
  end

  // Nulls in mid-stream and the output buffer
  for (int r = 0; r < 127; r++) begin
    if (rec.ranks[r][63]) continue;
    for (int later = r + 1; later < 128; later++)
    if (rec.ranks[later][63]) obj_set(rec, OC_NULL_MID);
  end
  if (rec.late[0]) obj_set(rec, OC_LATE_LINK0);
  if (rec.late[1]) obj_set(rec, OC_LATE_LINK1);
  if ((rec.late[0] || rec.late[1]) && (rec.expected[1] != obj_word1(
          jets
      ) || rec.expected[0][19:0] != (sum > 1048575 ? 20'hFFFFF : 20'(sum))))
    obj_set(rec, OC_OBJECTS_BEFORE_BUFFER);
  if (rec.error[ERR_SKIPPED]) obj_set(rec, OC_SKIPPED);

  // The same ranks under the other bank's thresholds
  if (obj_seed_bank[0] != obj_seed_bank[1] || obj_min_bank[0] != obj_min_bank[1]) begin
    obj_jets other;
    other = obj_find_jets(rec.ranks, obj_seed_bank[1-rec.epoch], obj_min_bank[1-rec.epoch],
                          jets.tau_config);
    if (obj_word1(other) != obj_word1(jets)) obj_set(rec, OC_BANK_MATTERS);
    for (int p = 0; p < 16; p++) begin
      if (obj_jet_word(other, p) != obj_jet_word(jets, p)) obj_set(rec, OC_BANK_MATTERS);
    end
  end
  if (obj_tau_bank[0] != obj_tau_bank[1]) begin
    obj_jets other;
    other = obj_find_jets(rec.ranks, seed_pt, pt_min, obj_tau_bank[1-rec.epoch]);
    if (obj_word1(other) != obj_word1(jets)) obj_set(rec, OC_TAU_BANK_MATTERS);
    for (int p = 0; p < 8; p++) begin
      if (obj_tau_word(other, p) != obj_tau_word(jets, p)) obj_set(rec, OC_TAU_BANK_MATTERS);
    end
  end
  obj_classify_taus(rec);

  // The event before, one slot earlier
  if (previous != null && previous.start + SLOT_CLOCKS == rec.start) begin
    int last;
    if (previous.epoch != rec.epoch) obj_set(rec, OC_EPOCH_FLIP);
    last = -1;
    for (int r = 0; r < 128; r++) if (previous.ranks[r][63]) last = r;
    if (last == OBJ_FULL_RANKS - 1) begin
      for (int j = 0; j < jets.created; j++) begin
        if (obj_in_cone(
                obj_eta(
                    previous.ranks[last]
                ),
                obj_phi(
                    previous.ranks[last]
                ),
                jets.eta[j],
                jets.phi[j]
            ))
          obj_set(rec, OC_LAST_IN_NEXT_CONE);
      end
    end
    for (int j = 0; j < jets.created; j++) begin
      for (int k = 0; k < previous.jets.created; k++) begin
        if (jets.eta[j] == previous.jets.eta[k] && jets.phi[j] == previous.jets.phi[k])
          obj_set(rec, OC_SEED_OVERLAP);
      end
    end
  end
endfunction

// Tau cases. A near tau passes every tau rule except the one its case is about.
function automatic void obj_classify_taus(obj_record rec);
  obj_jets jets;
  obj_tau_config_t settings;
  jets = rec.jets;
  settings = jets.tau_config;

  for (int j = 0; j < jets.created; j++) begin
    int hadrons;
    int charge;
    bit prongs;
    bit unit_charge;
    bit leptons;
    bit near;
    longint product;
    hadrons = jets.hadrons[j];
    charge = jets.charge[j];
    prongs = hadrons == 1 || hadrons == 3;
    unit_charge = charge == 1 || charge == -1;
    leptons = jets.electron[j] || jets.muon[j];
    near = jets.tau_pt[j] >= settings.pt_min && !leptons;
    product = longint'(settings.iso) * longint'(jets.tau_pt[j]);
    if (jets.is_tau[j]) begin
      if (jets.mode[j] == 0) obj_set(rec, OC_TAU_ONE_PRONG);
      if (hadrons == 1 && settings.pi0_pt > 0 && jets.photons[j] == settings.pi0_pt - 1)
        obj_set(rec, OC_TAU_PI0_BELOW);
      if (hadrons == 1 && jets.photons[j] == settings.pi0_pt) obj_set(rec, OC_TAU_PI0_EXACT);
      if (hadrons == 3 && charge == 1) obj_set(rec, OC_TAU_THREE_PLUS);
      if (hadrons == 3 && charge == -1) obj_set(rec, OC_TAU_THREE_MINUS);
      if (jets.neutral[j]) obj_set(rec, OC_TAU_NEUTRAL);
      if (jets.isolation[j] > 0 && 256 * longint'(jets.isolation[j]) == product)
        obj_set(rec, OC_TAU_ISO_EXACT);
      if (256 * longint'(jets.isolation[j]) > product &&
          256 * longint'(jets.isolation[j] - 1) <= product)
        obj_set(rec, OC_TAU_ISO_OVER);
      if (jets.tau_pt[j] == settings.pt_min) obj_set(rec, OC_TAU_PT_MIN_EXACT);
      if (jets.charged_pt[j] + jets.photon_pt[j] > 65535) obj_set(rec, OC_TAU_PT_SATURATED);
      if (jets.pt[j] < obj_min_bank[rec.epoch]) obj_set(rec, OC_TAU_UNSENT_JET);
      if (rec.ranks[jets.seed_rank[j]][24:22] == 5) obj_set(rec, OC_TAU_PHOTON_SEED);
    end
    if (hadrons == 3 && charge == 3 && near) obj_set(rec, OC_TAU_CHARGE_P3);
    if (hadrons == 3 && charge == -3 && near) obj_set(rec, OC_TAU_CHARGE_M3);
    if (hadrons == 2 && near) obj_set(rec, OC_TAU_TWO_HADRONS);
    if (hadrons == 4 && obj_abs(jets.first_charge[j]) == 1 && near)
      obj_set(rec, OC_TAU_FOUR_HADRONS);
    if (hadrons == 5 && obj_abs(charge) == 1 && near) obj_set(rec, OC_TAU_FIVE_HADRONS);
    if (prongs && unit_charge && jets.tau_pt[j] >= settings.pt_min) begin
      if (jets.electron[j] && !jets.muon[j]) obj_set(rec, OC_TAU_ELECTRON);
      if (jets.muon[j] && !jets.electron[j]) obj_set(rec, OC_TAU_MUON);
    end
    if (prongs && unit_charge && !leptons && jets.tau_pt[j] + 1 == settings.pt_min)
      obj_set(rec, OC_TAU_PT_MIN_BELOW);
  end

  // Charged hadrons by their distance to the seeds
  for (int r = 0; r < 128; r++) begin
    int j;
    int eta;
    int phi;
    j = jets.member[r];
    if (j < 0 || rec.ranks[r][24:22] != 1) continue;
    eta = obj_eta(rec.ranks[r]);
    phi = obj_phi(rec.ranks[r]);
    if (jets.dr2[r] == jets.cone) obj_set(rec, OC_TAU_CONE_EDGE);
    if (jets.dr2[r] == jets.cone + 1) obj_set(rec, OC_TAU_CONE_OUTSIDE);
    if (jets.is_tau[j] && jets.dr2[r] > jets.cone) obj_set(rec, OC_TAU_OUTER_HADRON);
    if (jets.is_tau[j] && settings.signal_dr2 > 8403 && jets.dr2[r] > 8191)
      obj_set(rec, OC_TAU_WIDE_CONE);
    if (jets.is_tau[j] && jets.dr2[r] <= jets.cone && obj_abs(phi - jets.phi[j]) > 720)
      obj_set(rec, OC_TAU_SEAM);
    for (int k = 0; k < jets.created; k++) begin
      if (k != j && obj_dr2(eta, phi, jets.eta[k], jets.phi[k]) <= jets.cone)
        obj_set(rec, OC_TAU_OTHER_CONE);
    end
  end

  // Tau count and order
  if (jets.taus == 8) obj_set(rec, OC_TAU_EIGHT);
  if (jets.tau_overflow) obj_set(rec, OC_TAU_OVERFLOW);
  for (int a = 0; a < jets.taus && a < 8; a++) begin
    for (int b = a + 1; b < jets.taus && b < 8; b++) begin
      int first;
      int second;
      first  = jets.tau_order[a];
      second = jets.tau_order[b];
      if (jets.pt[first] < jets.pt[second]) obj_set(rec, OC_TAU_ORDER);
      if (jets.tau_pt[first] == jets.tau_pt[second]) obj_set(rec, OC_TAU_EQUAL_PT);
    end
  end
endfunction

// Model side: a record per event as it is popped

function automatic void objects_popped(expected_event e);
  obj_record rec;
  longint unsigned words[66];
  rec = new();
  rec.word0 = e.word0;
  rec.start = e.start;
  rec.slot = e.slot;
  rec.crossing = e.crossing;
  rec.orbit = e.orbit;
  rec.epoch = e.epoch;
  rec.index = src_by_start.exists(e.start) ? src_by_start[e.start].index : -1;
  bpf_model_event_objects(words);
  foreach (words[i]) rec.expected[i] = words[i];
  for (int r = 0; r < 128; r++) rec.ranks[r] = e.words[r%2][1+r/2];
  rec.error = e.words[1][0];
  rec.late[0] = e.words[0][65][30];
  rec.late[1] = e.words[1][65][30];
  rec.clocks = 0;
  rec.bad = 0;
  rec.matched = 0;
  rec.cases = '0;
  rec.jets = obj_find_jets(rec.ranks, obj_seed_bank[rec.epoch], obj_min_bank[rec.epoch],
                           obj_tau_bank[rec.epoch]);
  obj_check_model(rec);
  obj_classify(rec, obj_previous);
  obj_previous = rec;
  obj_open.push_back(rec);
endfunction

// Clock by clock, after the comparison of link 2 in check_objects_link
function automatic void objects_clock(longint now, int valid, longint unsigned data, bit ok);
  obj_last_valid = out_valid[2];
  obj_last_ctrl  = out_ctrl[2];
  while (obj_open.size() > 0 && obj_open[0].word0 + OUT_WORDS - 1 < now) begin
    // Lost to a core reset before its trailer
    void'(obj_open.pop_front());
  end
  if (obj_open.size() == 0 || obj_open[0].word0 > now) return;
  begin
    obj_record rec;
    int position;
    rec = obj_open[0];
    position = int'(now - rec.word0);
    if (valid == 0 || data != rec.expected[position]) begin
      obj_model_fail(rec, position, $sformatf("model output %0d %016h on the clock", valid, data));
    end
    rec.seen[position] = out_valid[2] ? out_data[2] : 64'd0;
    rec.clocks++;
    if (!ok) rec.bad++;
    if (position != OUT_WORDS - 1) return;
    void'(obj_open.pop_front());
    rec.matched = rec.clocks == OUT_WORDS && rec.bad == 0;
    if (rec.expected[1][34]) obj_overflow_count++;
    if (rec.expected[1][33]) obj_tau_overflow_count++;
    if (rec.matched) begin
      for (int c = 0; c < OC_CASES; c++) obj_hits[c] += int'(rec.cases[c]);
    end
    obj_done.push_back(rec);
  end
endfunction

// Clocks in core reset, from the idle check. Events in flight are lost.
function automatic void objects_reset_clock(longint now);
  obj_open.delete();
  obj_previous = null;
  obj_overflow_count = 0;
  obj_tau_overflow_count = 0;
  if (now == 0) return;
  if (obj_last_valid && !obj_last_ctrl && reset_from.size() > 1) obj_hits[OC_RESET_CUT]++;
  if (!out_valid[2]) obj_reset_clocks++;
  obj_last_valid = 0;
  obj_last_ctrl  = 0;
endfunction

// Configuration

task automatic obj_program(input int unsigned seed_pt, input int unsigned pt_min);
  if (seed_pt != obj_shadow_seed) apb_write(REG_JET_SEED_PT, seed_pt);
  if (pt_min != obj_shadow_min) apb_write(REG_JET_PT_MIN, pt_min);
  obj_shadow_seed = seed_pt;
  obj_shadow_min  = pt_min;
  if (shadow_now != null) begin
    shadow_now.jet_seed_pt = seed_pt;
    shadow_now.jet_pt_min  = pt_min;
  end
  apb_check(REG_JET_SEED_PT);
  apb_check(REG_JET_PT_MIN);
endtask

task automatic obj_program_tau(input obj_tau_config_t settings);
  if (settings.signal_dr2 != obj_shadow_tau.signal_dr2)
    apb_write(REG_TAU_SIGNAL_DR2, settings.signal_dr2);
  if (settings.pt_min != obj_shadow_tau.pt_min) apb_write(REG_TAU_PT_MIN, settings.pt_min);
  if (settings.pi0_pt != obj_shadow_tau.pi0_pt) apb_write(REG_TAU_PI0_PT, settings.pi0_pt);
  if (settings.iso != obj_shadow_tau.iso) apb_write(REG_TAU_ISO, settings.iso);
  obj_shadow_tau = settings;
  if (shadow_now != null) begin
    shadow_now.tau_signal_dr2 = settings.signal_dr2;
    shadow_now.tau_pt_min = settings.pt_min;
    shadow_now.tau_pi0_pt = settings.pi0_pt;
    shadow_now.tau_iso = settings.iso;
  end
  apb_check(REG_TAU_SIGNAL_DR2);
  apb_check(REG_TAU_PT_MIN);
  apb_check(REG_TAU_PI0_PT);
  apb_check(REG_TAU_ISO);
endtask

// Thresholds of a set written from the shadow register list
function automatic void obj_follow_shadow(tb_config cfg);
  obj_shadow_seed = cfg.jet_seed_pt;
  obj_shadow_min  = cfg.jet_pt_min;
  obj_shadow_tau  = '{cfg.tau_signal_dr2, cfg.tau_pt_min, cfg.tau_pi0_pt, cfg.tau_iso};
endfunction

// After a completed commit; the copy lands in the bank that is not in force
function automatic void obj_follow_commit();
  int unsigned status;
  int error;
  status = bpf_model_apb_read(REG_CORE_STATUS, error);
  obj_seed_bank[1-status[0]] = obj_shadow_seed;
  obj_min_bank[1-status[0]] = obj_shadow_min;
  obj_tau_bank[1-status[0]] = obj_shadow_tau;
endfunction

task automatic obj_commit();
  commit_config();
  obj_follow_commit();
endtask

function automatic void obj_banks_reset();
  obj_seed_bank = '{8, 8};
  obj_min_bank  = '{60, 60};
  obj_tau_bank  = '{OBJ_TAU_RESET, OBJ_TAU_RESET};
endfunction

// The standard start with the jet thresholds in the first commit
task automatic obj_start(input tb_config cfg, input int orbits, input int unsigned seed_pt,
                         input int unsigned pt_min);
  obj_start_taus(cfg, orbits, seed_pt, pt_min, OBJ_TAU_RESET);
endtask

task automatic obj_start_taus(input tb_config cfg, input int orbits, input int unsigned seed_pt,
                              input int unsigned pt_min, input obj_tau_config_t tau_config);
  power_on();
  apb_check(REG_ID);
  apb_check(REG_JET_OVERFLOW);
  apb_check(REG_TAU_OVERFLOW);
  shadow_now = new();
  program_config(cfg, 0);
  obj_program(seed_pt, pt_min);
  obj_program_tau(tau_config);
  obj_commit();
  src_frame_offset = effective_offset(cfg.frame_offset);
  src_bx_offset = effective_bx(cfg.bx_offset);
  first_bc0 = cycle + bc0_lead;
  plan_orbits(first_bc0, orbits);
  apb_check(REG_CORE_STATUS);
endtask

function automatic void obj_require(obj_case_e which);
  obj_required.push_back(which);
endfunction

function automatic obj_record obj_record_of(int index);
  foreach (obj_done[i]) if (obj_done[i].index == index) return obj_done[i];
  return null;
endfunction

function automatic string obj_join(const ref string tokens[$]);
  string text;
  text = "";
  foreach (tokens[i]) begin
    if (i > 0) text = {text, " "};
    text = {text, tokens[i]};
  end
  return text;
endfunction

// Taus of an event as link 2 sent them, one token per tau word: the decay mode, the charge sign
// and an i for the isolation bit, then overflow for the tau overflow flag
function automatic string obj_tau_summary(obj_record rec);
  string tokens[$];
  int count;
  count = int'(rec.seen[1][38:35]);
  for (int t = 0; t < count && t < 8; t++) begin
    word_t word;
    string token;
    word  = rec.seen[18+t];
    token = $sformatf("%0d", word[24:23]);
    if (word[22]) token = {token, "+"};
    else token = {token, "-"};
    if (word[21]) token = {token, "i"};
    tokens.push_back(token);
  end
  if (rec.seen[1][33]) tokens.push_back("overflow");
  return obj_join(tokens);
endfunction

// The taus a directed event is built to give, in the summary's form
function automatic void obj_intend(int index, string taus);
  obj_tau_intent[index] = taus;
endfunction

task automatic obj_check_intents();
  foreach (obj_tau_intent[index]) begin
    obj_record rec;
    string seen;
    rec = obj_record_of(index);
    if (rec == null || !rec.matched) begin
      fail($sformatf("source slot %0d: no matching objects frame", index));
      continue;
    end
    seen = obj_tau_summary(rec);
    if (seen != obj_tau_intent[index]) begin
      fail($sformatf(
           "source slot %0d (slot %0d): taus '%s', the scene is built for '%s'",
           index,
           rec.slot,
           seen,
           obj_tau_intent[index]
           ));
    end
  end
endtask

// Closing checks: JET_OVERFLOW once settled, the cases and the late bits of the trailers
task automatic obj_finish();
  int unsigned value;
  bit error;
  int missing;
  bit [OC_CASES-1:0] reached;
  quiet_after = cycle;
  wait_clocks(10 * SLOT_CLOCKS);
  apb_read(REG_JET_OVERFLOW, value, error);
  if (error || value != obj_overflow_count) begin
    fail($sformatf(
         "JET_OVERFLOW reads %0d (PSLVERR %0d), %0d events with the flag sent",
         value,
         error,
         obj_overflow_count
         ));
  end
  apb_read(REG_TAU_OVERFLOW, value, error);
  if (error || value != obj_tau_overflow_count) begin
    fail($sformatf(
         "TAU_OVERFLOW reads %0d (PSLVERR %0d), %0d events with the flag sent",
         value,
         error,
         obj_tau_overflow_count
         ));
  end
  obj_check_intents();

  // Late error bits of link 2 repeat those of links 0 and 1 at the ports
  foreach (obj_done[i]) begin
    if (!obj_done[i].matched) continue;
    foreach (sb.seen[k]) begin
      if (sb.seen[k].word0 != obj_done[i].word0) continue;
      if (obj_done[i].seen[65][30] != sb.seen[k].words[0][65][30] ||
          obj_done[i].seen[65][29] != sb.seen[k].words[1][65][30]) begin
        fail($sformatf(
             "slot %0d: link 2 late bits %0d %0d, trailers of links 0 and 1 carry %0d %0d",
             obj_done[i].slot,
             obj_done[i].seen[65][30],
             obj_done[i].seen[65][29],
             sb.seen[k].words[0][65][30],
             sb.seen[k].words[1][65][30]
             ));
      end
    end
  end

  if (objects_link_words == 0) fail("no word on link 2");
  if (obj_model_checked == 0) fail("no objects of the model checked");
  missing = 0;
  foreach (obj_required[i]) begin
    obj_case_e which;
    which = obj_required[i];
    if (obj_hits[which] == 0) begin
      fail($sformatf("case %s not reached", which.name()));
      missing++;
    end
  end
  for (int c = 0; c < OC_CASES; c++) begin
    obj_case_e which;
    which = obj_case_e'(c);
    if (obj_hits[c] > 0) $display("objects case %s: %0d", which.name(), obj_hits[c]);
    reached[c] = obj_hits[c] > 0;
  end
  cover_object_points(reached);
  $display("objects: %0d events checked against the rules, %0d of %0d required cases missing",
           obj_model_checked, missing, obj_required.size());
endtask

// Directed events

function automatic void obj_had(int index, int pt, int eta, int phi);
  add_directed(index, KIND_HAD, cluster_word(pt, eta, phi));
endfunction

function automatic void obj_em(int index, int pt, int eta, int phi);
  add_directed(index, KIND_EM, cluster_word(pt, eta, phi));
endfunction

// Position i (0 to 31) of group g of a full event. Groups are whole regions away from every
// other region's extended area: eta -15 to 15 in sectors 0, 1 and 2 and, on the large build,
// eta 255 to 285 in sector 1. Sectors 0 and 2 sit near phi -360 and 360.
function automatic void obj_grid(int group, int i, output int eta, output int phi);
  int sector;
  sector = group == 3 ? 1 : group;
  eta = (group == 3 ? 255 : -15) + 10 * (i / 8);
  if (sector == 1) phi = -140 + 40 * (i % 8);
  else if (sector == 0) phi = -380 + 5 * (i % 8);
  else phi = 345 + 5 * (i % 8);
endfunction

// A full event, 24 hadronic and 8 EM clusters per region. pT is `pt` everywhere, or falls by
// 10 per object from `pt` when `falling` is set.
function automatic void obj_full_event(int index, int pt, bit falling);
  for (int group = 0; group < OBJ_FULL_RANKS / 32; group++) begin
    for (int i = 0; i < 32; i++) begin
      int eta;
      int phi;
      int value;
      obj_grid(group, i, eta, phi);
      value = falling ? pt - 10 * (32 * group + i) : pt;
      if (i < 24) obj_had(index, value, eta, phi);
      else obj_em(index, value, eta, phi);
    end
  end
endfunction

// Seventeen clusters, each outside the cones of the others, in falling pT
function automatic void obj_isolated(int index, int count);
  for (int i = 0; i < count; i++) begin
    int eta;
    int phi;
    eta = i < 9 ? -100 : 100;
    phi = i < 9 ? -720 + 160 * i : -640 + 160 * (i - 9);
    obj_had(index, 1000 - 20 * i, eta, phi);
  end
endfunction

// Cases of the directed test, one event each from slot `first` on; returns the slot after them
function automatic int obj_directed_plan(int first);
  int index;
  int eta;
  int phi;
  index = first;

  // Single candidates at the quadrant edges
  for (int i = 0; i < 12; i++) obj_had(index++, 200, 0, OBJ_PHI_CASES[i]);

  // Balanced candidates, then nothing
  obj_had(index, 400, 0, 0);
  obj_had(index, 400, 0, -720);
  obj_had(index, 400, 0, 360);
  obj_had(index, 400, 0, -360);
  index++;
  mode_plan[index++] = GEN_EMPTY;

  // Every rank at the largest pT, then every rank in falling pT, then seeds on the positions of
  // the first event's seeds and on its last rank
  obj_full_event(index++, 65535, 0);
  obj_full_event(index++, 3000, 1);
  obj_grid(0, 0, eta, phi);
  obj_had(index, 2000, eta, phi);
  obj_grid(OBJ_FULL_RANKS / 32 - 1, 31, eta, phi);
  obj_had(index, 1900, eta, phi);
  obj_had(index, 150, eta + 20, phi);
  index++;

  // A jet over the seam
  obj_had(index, 300, 0, 700);
  obj_had(index, 100, 0, -700);
  index++;

  // Distances just outside and just inside the cone
  obj_had(index, 300, -46, 0);
  obj_had(index, 200, 46, 3);
  index++;
  obj_had(index, 300, -150, 0);
  obj_had(index, 200, 150, 3);
  index++;
  obj_had(index, 300, 0, 700);
  obj_had(index, 200, 0, -648);
  index++;
  obj_had(index, 300, -45, 0);
  obj_had(index, 200, 46, 10);
  index++;
  obj_had(index, 300, 0, 700);
  obj_had(index, 200, 0, -649);
  index++;

  // A candidate in two cones joins the older jet
  obj_had(index, 500, 0, 0);
  obj_had(index, 400, 0, 120);
  obj_had(index, 100, 0, 60);
  index++;

  // Seeds and members over the first pairs of ranks
  obj_had(index, 600, 0, 0);
  obj_had(index, 590, 0, 30);
  obj_had(index, 580, 0, 300);
  obj_had(index, 570, 0, -300);
  obj_had(index, 560, 0, 330);
  obj_had(index, 550, 200, 0);
  obj_had(index, 540, 200, 20);
  obj_had(index, 530, 0, 20);
  index++;

  // Equal pT
  obj_had(index, 300, 0, 0);
  obj_had(index, 300, 0, 300);
  obj_had(index, 300, 0, -300);
  obj_had(index, 200, 100, 0);
  obj_had(index, 200, -100, 0);
  index++;

  // Below the seed threshold, alone and in a cone
  obj_had(index, 100, 0, 0);
  obj_em(index, 6, 0, 20);
  obj_em(index, 5, 0, 400);
  obj_em(index, 7, 0, -400);
  index++;

  // Sixteen jets, then a seventeenth seed
  obj_isolated(index++, 16);
  obj_isolated(index++, 17);

  // A jet at exactly JET_PT_MIN and one below
  obj_had(index++, 60, 0, 100);
  obj_had(index++, 59, 0, 100);
  return index;
endfunction

function automatic void obj_require_directed();
  for (int c = OC_PHI_M720; c <= OC_SEED_OVERLAP; c++) obj_require(obj_case_e'(c));
endfunction

// Tests

task automatic test_obj_directed();
  tb_config cfg;
  int last;
  cfg  = new();
  last = obj_directed_plan(8);
  for (int i = last; i < 400; i++) mode_plan[i] = GEN_EMPTY;
  obj_start(cfg, 1, 8, 60);
  min_events = 30;
  obj_require_directed();
  finish_checks_at(slot_end(last + 2));
  obj_finish();
endtask

task automatic test_obj_random();
  tb_config cfg;
  int unsigned seed_pt;
  int unsigned pt_min;
  cfg = new();
  seed_pt = $urandom_range(120, 0);
  pt_min = $urandom_range(400, 0);
  for (int i = 0; i < 48; i++) begin
    jets_plan[i] = 2 + i % 15;
    case (i % 8)
      0: mode_plan[i] = GEN_EMPTY;
      1: occupancy_plan[i] = 0;
      2: occupancy_plan[i] = 50;
      3: occupancy_plan[i] = 200;
      4: mode_plan[i] = GEN_BUSY_REGIONS;
      5: mode_plan[i] = GEN_TIES;
      6: mode_plan[i] = GEN_EDGES;
      default: occupancy_plan[i] = 1400;
    endcase
  end
  for (int i = 48; i < 400; i++) mode_plan[i] = GEN_EMPTY;
  $display("random thresholds: JET_SEED_PT %0d JET_PT_MIN %0d", seed_pt, pt_min);
  obj_start(cfg, 1, seed_pt, pt_min);
  min_events = 40;
  obj_require(OC_EMPTY);
  obj_require(OC_JETS_SENT);
  obj_require(OC_MANY_JETS);
  finish_checks_at(slot_end(48));
  obj_finish();
endtask

// JET_OVERFLOW during traffic, once settled, cleared and counting again
task automatic test_obj_overflow_counter();
  tb_config cfg;
  int unsigned value;
  bit error;
  int overflowing[5] = '{10, 11, 14, 40, 41};
  cfg = new();
  foreach (overflowing[i]) obj_isolated(overflowing[i], 17);
  for (int i = 15; i < 40; i++) mode_plan[i] = GEN_EMPTY;
  for (int i = 42; i < 400; i++) mode_plan[i] = GEN_EMPTY;
  obj_start(cfg, 1, 8, 60);
  min_events = 35;
  obj_require(OC_JET_OVERFLOW);
  obj_require(OC_OVERFLOW_READ);
  obj_require(OC_OVERFLOW_CLEARED);

  wait_clock(planned_start(11) + DESKEW + LATENCY + 20);
  apb_check(REG_JET_OVERFLOW);

  // Settled after the trailer of slot 14
  wait_clock(planned_start(15) + DESKEW + LATENCY + 20);
  apb_read(REG_JET_OVERFLOW, value, error);
  if (error || value != obj_overflow_count || value < 3) begin
    fail($sformatf(
         "JET_OVERFLOW reads %0d, %0d events with the flag sent", value, obj_overflow_count));
  end else obj_hits[OC_OVERFLOW_READ]++;

  // The clear acts while its write is held, so it goes out away from the trailer clock on which
  // the counters step
  wait_slot_phase(14);
  apb_write(REG_CTRL, CTRL_CLEAR);
  obj_overflow_count = 0;
  obj_tau_overflow_count = 0;
  wait_clocks(100);
  apb_read(REG_JET_OVERFLOW, value, error);
  if (error || value != 0) fail($sformatf("JET_OVERFLOW reads %0d after the clear", value));
  else obj_hits[OC_OVERFLOW_CLEARED]++;
  if (cycle > planned_start(40) + DESKEW + LATENCY) fail("clear not done before slot 40 is sent");

  finish_checks_at(slot_end(44));
  obj_finish();
  if (obj_overflow_count < 2)
    fail($sformatf("%0d overflow events after the clear", obj_overflow_count));
endtask

// A double-bit error on a candidate rank with another region's rank above it in the output
task automatic test_obj_cand_null();
  tb_config cfg;
  int empty[$];
  int first;
  int second;
  cfg = new();
  mode_plan[16] = GEN_BUSY_REGIONS;
  mem_random_pair(first, second);
  mem_flip(mem_flip_t'{16, MEM_CANDIDATE, 0, -1, first, 280});
  mem_flip(mem_flip_t'{16, MEM_CANDIDATE, 0, -1, second, 280});
  for (int i = 40; i < 400; i++) mode_plan[i] = GEN_EMPTY;
  obj_start(cfg, 1, 8, 60);
  min_events = 30;
  obj_require(OC_NULL_MID);
  finish_checks_at(slot_end(32));
  mem_check_counters('{0, 0, 0, 1, 0, 0});
  mem_check_flags('{16}, empty, empty);
  obj_finish();
endtask

// Double-bit errors in the output buffer of link 0, of link 1 and of both in one event
task automatic test_obj_outbuf_flip();
  tb_config cfg;
  int empty[$];
  int first;
  int second;
  cfg = new();
  mode_plan[16] = GEN_BUSY_REGIONS;
  mode_plan[20] = GEN_BUSY_REGIONS;
  mode_plan[24] = GEN_BUSY_REGIONS;
  mem_random_pair(first, second);
  mem_flip(mem_flip_t'{16, MEM_OUTPUT, 0, 5, first, 360});
  mem_flip(mem_flip_t'{16, MEM_OUTPUT, 0, 5, second, 360});
  mem_random_pair(first, second);
  mem_flip(mem_flip_t'{20, MEM_OUTPUT, 1, 9, first, 380});
  mem_flip(mem_flip_t'{20, MEM_OUTPUT, 1, 9, second, 380});
  mem_random_pair(first, second);
  mem_flip(mem_flip_t'{24, MEM_OUTPUT, 0, 3, first, 370});
  mem_flip(mem_flip_t'{24, MEM_OUTPUT, 0, 3, second, 370});
  mem_random_pair(first, second);
  mem_flip(mem_flip_t'{24, MEM_OUTPUT, 1, 7, first, 370});
  mem_flip(mem_flip_t'{24, MEM_OUTPUT, 1, 7, second, 370});
  for (int i = 40; i < 400; i++) mode_plan[i] = GEN_EMPTY;
  obj_start(cfg, 1, 8, 60);
  min_events = 30;
  obj_require(OC_LATE_LINK0);
  obj_require(OC_LATE_LINK1);
  obj_require(OC_OBJECTS_BEFORE_BUFFER);
  finish_checks_at(slot_end(32));
  mem_check_counters('{0, 0, 0, 0, 0, 4});
  mem_check_flags(empty, '{16, 24}, '{20, 24});
  obj_finish();
endtask

// Events whose jets differ between the two threshold settings
function automatic void obj_swap_event(int index);
  obj_had(index, 300, 0, 0);
  obj_had(index, 150, 0, 400);
  obj_had(index, 100, 0, 430);
  obj_had(index, 45, 0, -400);
endfunction

// JET_SEED_PT and JET_PT_MIN trade values at the orbit start between two directed events
task automatic test_obj_threshold_swap();
  tb_config  cfg;
  longint    flip;
  obj_record last_old;
  obj_record first_new;
  cfg = new();
  default_mode = GEN_EMPTY;
  for (int i = 0; i < 12; i++) mode_plan[i] = GEN_PHYSICS;
  for (int i = 588; i < 600; i++) obj_swap_event(i);
  obj_start(cfg, 2, 40, 200);
  flip = orbit_plan[1].start;
  min_events = 500;
  obj_require(OC_EPOCH_FLIP);
  obj_require(OC_BANK_MATTERS);

  wait_clock(first_bc0 + 1500);
  obj_program(200, 40);
  obj_commit();
  if (cycle > flip - 1000) fail("commit completed too close to the orbit start");
  finish_checks_at(slot_end(SLOTS_PER_ORBIT + 8));

  last_old  = obj_record_of(SLOTS_PER_ORBIT - 1);
  first_new = obj_record_of(SLOTS_PER_ORBIT);
  if (last_old == null || first_new == null) begin
    fail("no objects of the two slots around the flip");
  end else begin
    if (!last_old.matched || !first_new.matched) fail("link 2 differs around the flip");
    if (last_old.epoch == first_new.epoch) fail("the epoch does not change at the orbit start");
    if (!last_old.cases[OC_BANK_MATTERS] || !first_new.cases[OC_BANK_MATTERS])
      fail("the thresholds make no difference to the events around the flip");
    if (!first_new.cases[OC_EPOCH_FLIP]) fail("the first event of the new epoch is not counted");
  end
  obj_finish();
endtask

// A core reset while link 2 sends an event, with traffic before and after
task automatic test_obj_core_reset();
  tb_config cfg;
  longint reset_start;
  longint restart;
  int frames_before;
  int frames_after;
  cfg = new();
  cfg.qual_count = 3;
  obj_full_event(19, 3000, 1);
  obj_isolated(20, 17);
  void'(obj_directed_plan(21));
  obj_start(cfg, 1, 8, 60);
  min_events = 40;
  obj_require(OC_RESET_CUT);
  obj_require(OC_RESET_IDLE);
  obj_require(OC_AFTER_RESET);

  // Word 30 of slot 20's objects frame
  reset_start = planned_start(20) + DESKEW - 1 + LATENCY + 30;
  reset_from.push_back(reset_start);
  reset_to.push_back(reset_start + 400);
  wait_clock(reset_start - 5);
  obj_reset_clocks = 0;
  wait_clock(reset_start + 2);
  obj_banks_reset();
  frames_before = obj_done.size();
  wait_clock(reset_start + 460);
  if (obj_reset_clocks >= 390) obj_hits[OC_RESET_IDLE]++;
  else fail($sformatf("link 2 idle on %0d clocks of a 400-clock reset", obj_reset_clocks));

  // Software commits again, then the next bc0 starts the timebase
  obj_commit();
  restart = cycle + 300;
  restart_orbits(restart, 1);
  first_bc0 = restart;
  finish_checks_at(slot_end(40));
  frames_after = 0;
  foreach (obj_done[i]) begin
    if (obj_done[i].start > restart && obj_done[i].matched) frames_after++;
  end
  obj_hits[OC_AFTER_RESET] += frames_after;
  if (frames_before < 10)
    fail($sformatf("only %0d objects frames before the core reset", frames_before));
  if (frames_after < 20)
    fail($sformatf("only %0d matching objects frames after the core reset", frames_after));
  obj_finish();
endtask

// A late bc0 realigns the timebase and skips a slot
task automatic test_obj_skipped_slot();
  tb_config cfg;
  longint resync_at;
  int skipped;
  cfg = new();
  default_mode = GEN_EMPTY;
  for (int i = 0; i < 12; i++) mode_plan[i] = GEN_PHYSICS;
  for (int i = 586; i < 606; i++) mode_plan[i] = GEN_BUSY_REGIONS;
  obj_isolated(SLOTS_PER_ORBIT + 1, 17);
  obj_isolated(SLOTS_PER_ORBIT + 2, 16);
  obj_start(cfg, 3, 8, 60);
  shift_orbits(1, 3);
  resync_at = orbit_plan[1].start;
  if (expected_skips(resync_at) != 1) fail("the late bc0 skips no slot");
  min_events = 500;
  obj_require(OC_SKIPPED);
  finish_checks_at(resync_at + 2400);
  skipped = 0;
  foreach (sb.seen[i]) skipped += sb.seen[i].error_word() [ERR_SKIPPED];
  if (skipped != 1) fail($sformatf("%0d events carry the skipped bit", skipped));
  obj_finish();
endtask

// Tau scenes

// A track of quality 4 at z0 0, kept by the vertex that the tracks of the event make
function automatic void obj_charged(int index, int pt, int eta, int phi, bit positive);
  add_directed(index, KIND_TRACK, {1'b1, 16'(pt), 11'(eta), 11'(phi), 10'd0, positive, 3'd4, 11'd0
               });
endfunction

function automatic void obj_electron(int index, int pt, int eta, int phi, bit positive);
  obj_charged(index, pt, eta, phi, positive);
  obj_em(index, pt, eta, phi);
endfunction

function automatic void obj_muon(int index, int pt, int eta, int phi, bit positive);
  obj_charged(index, pt, eta, phi, positive);
  add_directed(index, KIND_MUON, muon_word(pt, eta, phi));
endfunction

// Link limits of 1 let a cluster two units from a track stay a photon or a neutral hadron. The
// median far below any alpha and the largest inverse RMS give every neutral with a track
// nearby the weight 256, so photons and neutral hadrons keep their ET as pT.
function automatic tb_config obj_tau_setup();
  tb_config cfg;
  cfg = new();
  cfg.limit_had = 1;
  cfg.limit_em = 1;
  cfg.limit_mu = 1;
  foreach (cfg.median[i]) cfg.median[i] = 'hF00000;
  foreach (cfg.invrms[i]) cfg.invrms[i] = 'hFFFF;
  return cfg;
endfunction

// Prongs, photons and leptons in the default signal cone (dr2 up to 525), one scene per event
function automatic int obj_prong_plan(int first);
  int index;
  index = first;

  // One prong, then photons just below and at TAU_PI0_PT
  obj_charged(index, 100, 0, 0, 1);
  obj_intend(index++, "0+i");
  obj_charged(index, 100, 0, 0, 0);
  obj_em(index, 9, 10, 5);
  obj_intend(index++, "0-i");
  obj_charged(index, 100, 0, 0, 0);
  obj_em(index, 10, 10, 5);
  obj_intend(index++, "1-i");

  // The example of the interface: tau pT 96, isolation 44, isolation bit clear
  obj_charged(index, 60, 0, 0, 0);
  obj_em(index, 20, 10, 8);
  obj_em(index, 16, -9, 10);
  obj_had(index, 44, 40, 0);
  obj_intend(index++, "1-");

  // Three prongs; the neutral hadron in the cone puts the isolation exactly at the bound
  obj_charged(index, 50, 0, 0, 1);
  obj_charged(index, 40, 10, 5, 1);
  obj_charged(index, 30, -8, 12, 0);
  obj_had(index, 30, -12, -12);
  obj_intend(index++, "2+i");
  obj_charged(index, 50, 0, 0, 0);
  obj_charged(index, 40, 10, 5, 1);
  obj_charged(index, 30, -8, 12, 0);
  obj_intend(index++, "2-i");
  obj_charged(index, 50, 0, 0, 1);
  obj_charged(index, 40, 10, 5, 1);
  obj_charged(index, 30, -8, 12, 1);
  obj_intend(index++, "");
  obj_charged(index, 50, 0, 0, 0);
  obj_charged(index, 40, 10, 5, 0);
  obj_charged(index, 30, -8, 12, 0);
  obj_intend(index++, "");

  // A fourth hadron outside the signal cone but in the jet
  obj_charged(index, 50, 0, 0, 1);
  obj_charged(index, 40, 10, 5, 0);
  obj_charged(index, 30, -8, 12, 0);
  obj_charged(index, 25, 50, 0, 1);
  obj_intend(index++, "2-i");

  // Two, four and five hadrons. The first three of the four, and all five, add up to +1.
  obj_charged(index, 60, 0, 0, 1);
  obj_charged(index, 40, 10, 5, 1);
  obj_intend(index++, "");
  obj_charged(index, 40, 0, 0, 1);
  obj_charged(index, 35, 10, 5, 1);
  obj_charged(index, 30, -8, 12, 0);
  obj_charged(index, 25, 5, -15, 1);
  obj_intend(index++, "");
  obj_charged(index, 40, 0, 0, 1);
  obj_charged(index, 35, 10, 5, 0);
  obj_charged(index, 30, -8, 12, 1);
  obj_charged(index, 25, 5, -15, 0);
  obj_charged(index, 20, -15, -5, 1);
  obj_intend(index++, "");

  // An electron and a muon next to a one-prong tau
  obj_charged(index, 80, 0, 0, 1);
  obj_electron(index, 30, 10, 5, 0);
  obj_intend(index++, "");
  obj_charged(index, 80, 0, 0, 0);
  obj_muon(index, 30, 10, 5, 1);
  obj_intend(index++, "");

  // A photon seed with its hadron two ranks behind
  obj_em(index, 120, 0, 0);
  obj_em(index, 60, -6, -8);
  obj_charged(index, 50, 8, 6, 1);
  obj_intend(index++, "1+i");
  return index;
endfunction

// Register values that differ from the reset values, with the signal cone written as 60000
localparam obj_tau_config_t OBJ_TAU_THRESHOLDS = '{60000, 100, 25, 40};

function automatic int obj_threshold_plan(int first);
  int index;
  index = first;

  // Tau pT at TAU_PT_MIN and one unit below, from one hadron and from a hadron and a photon
  obj_charged(index, 100, 0, 0, 1);
  obj_intend(index++, "0+i");
  obj_charged(index, 99, 0, 0, 0);
  obj_intend(index++, "");
  obj_charged(index, 70, 0, 0, 0);
  obj_em(index, 30, 10, 5);
  obj_intend(index++, "1-i");
  obj_charged(index, 70, 0, 0, 1);
  obj_em(index, 29, 10, 5);
  obj_intend(index++, "");

  // Photons one unit below and at TAU_PI0_PT
  obj_charged(index, 120, 0, 0, 1);
  obj_em(index, 24, 10, 5);
  obj_intend(index++, "0+i");
  obj_charged(index, 120, 0, 0, 0);
  obj_em(index, 25, 10, 5);
  obj_intend(index++, "1-i");

  // Isolation 20 at tau pT 128 is exactly 40/256, and 21 is one unit over
  obj_charged(index, 128, 0, 0, 1);
  obj_had(index, 20, 30, 0);
  obj_intend(index++, "0+i");
  obj_charged(index, 128, 0, 0, 0);
  obj_had(index, 21, 30, 0);
  obj_intend(index++, "0-");

  // A prong at dr2 8402, in the signal cone only when the register acts as 8403
  obj_charged(index, 60, 0, 0, 1);
  obj_charged(index, 40, 91, 11, 1);
  obj_charged(index, 30, 10, 5, 0);
  obj_intend(index++, "2+i");

  // Charged and photon pT add up above 65535
  obj_charged(index, 65000, 0, 0, 1);
  obj_em(index, 60000, 10, 5);
  obj_intend(index++, "1+i");
  return index;
endfunction

// TAU_SIGNAL_DR2 400: dr2 400 is on the edge and 401 outside
localparam obj_tau_config_t OBJ_TAU_EDGE = '{400, 80, 10, 64};

function automatic int obj_edge_plan(int first);
  int index;
  index = first;

  // Hadrons on the edge and one unit outside
  obj_charged(index, 100, 0, 0, 1);
  obj_charged(index, 30, 20, 0, 1);
  obj_charged(index, 20, -10, 10, 0);
  obj_intend(index++, "2+i");
  obj_charged(index, 100, 0, 0, 1);
  obj_charged(index, 30, 20, 1, 1);
  obj_intend(index++, "0+");
  obj_charged(index, 100, 0, 0, 1);
  obj_charged(index, 30, 0, -20, 0);
  obj_charged(index, 20, -20, 0, 0);
  obj_intend(index++, "2-i");
  obj_charged(index, 100, 0, 0, 0);
  obj_charged(index, 30, -1, -20, 1);
  obj_intend(index++, "0-");

  // Photons on the edge and one unit outside
  obj_charged(index, 100, 0, 0, 0);
  obj_em(index, 10, 0, 20);
  obj_intend(index++, "1-i");
  obj_charged(index, 100, 0, 0, 0);
  obj_em(index, 10, 1, 20);
  obj_intend(index++, "0-i");

  // The hadron at phi 82 joins the older jet, though it lies in the signal cone of the other
  obj_charged(index, 200, 0, 0, 1);
  obj_charged(index, 150, 0, 100, 0);
  obj_charged(index, 40, 0, 82, 0);
  obj_intend(index++, "0+i 0-i");
  return index;
endfunction

// One-prong taus at the positions of obj_isolated, tau pT falling by 10 from 300
function automatic void obj_tau_isolated(int index, int count);
  for (int i = 0; i < count; i++) begin
    int eta;
    int phi;
    eta = i < 9 ? -100 : 100;
    phi = i < 9 ? -720 + 160 * i : -640 + 160 * (i - 9);
    obj_charged(index, 300 - 10 * i, eta, phi, i % 2 == 0);
  end
endfunction

function automatic string obj_tau_tokens(int count, bit overflow);
  string tokens[$];
  for (int t = 0; t < count && t < 8; t++) begin
    if (t % 2) tokens.push_back("0-i");
    else tokens.push_back("0+i");
  end
  if (overflow) tokens.push_back("overflow");
  return obj_join(tokens);
endfunction

function automatic void obj_overflow_plan(int index, int taus);
  obj_tau_isolated(index, taus);
  obj_intend(index, obj_tau_tokens(taus, taus > 8));
endfunction

// Taus sorted differently from their jets: by jet pT, by creation and with equal tau pT
function automatic int obj_order_plan(int first);
  int index;
  index = first;

  // Jet 0 is first by jet pT, jet 1 by tau pT
  obj_charged(index, 200, 0, 0, 1);
  obj_had(index, 100, 0, 40);
  obj_charged(index, 150, 0, 300, 0);
  obj_em(index, 80, 8, 305);
  obj_intend(index++, "1-i 0+");

  // Equal tau pT 150 keeps creation order, against the order of the jets
  obj_charged(index, 150, 0, 0, 1);
  obj_charged(index, 140, 0, -300, 0);
  obj_em(index, 10, 5, -306);
  obj_had(index, 50, 0, -260);
  obj_intend(index++, "0+i 1-");

  // Five jets created in falling seed pT, whose taus rise
  for (int i = 0; i < 5; i++) begin
    obj_charged(index, 200 - 10 * i, 0, -600 + 300 * i, i % 2 == 0);
    if (i > 0) obj_em(index, 25 * i, 6, -600 + 300 * i + 6);
  end
  obj_intend(index++, "1+i 1-i 1+i 1-i 0+i");

  // A tau between jets that are not taus
  obj_charged(index, 300, 0, 0, 1);
  obj_charged(index, 200, 5, 5, 1);
  obj_charged(index, 250, 0, 300, 0);
  obj_charged(index, 120, 0, -300, 1);
  obj_charged(index, 100, 6, -306, 0);
  obj_intend(index++, "0-i");
  return index;
endfunction

// Taus whose signal cones cross phi 720
function automatic int obj_seam_plan(int first);
  int index;
  index = first;
  obj_charged(index, 100, 0, 715, 1);
  obj_charged(index, 40, 5, -715, 0);
  obj_charged(index, 30, -8, 710, 1);
  obj_intend(index++, "2+i");
  obj_charged(index, 100, 0, -718, 0);
  obj_em(index, 15, 6, 712);
  obj_intend(index++, "1-i");
  obj_charged(index, 90, 0, 719, 1);
  obj_em(index, 10, 0, -716);
  obj_intend(index++, "1+i");

  // dr2 400 across the seam is in the default cone and dr2 529 is not
  obj_charged(index, 100, 0, -720, 1);
  obj_charged(index, 20, 0, 700, 0);
  obj_intend(index++, "");
  obj_charged(index, 100, 0, -720, 1);
  obj_charged(index, 20, 0, 697, 0);
  obj_intend(index++, "0+i");
  return index;
endfunction

// Bank A: one-prong tau of pT 100 with the photon outside its cone, and a tau of pT 90. Bank B:
// the photon joins the cone below the neutral pion threshold, and pT 90 is too low.
localparam obj_tau_config_t OBJ_TAU_BANK_A = '{400, 80, 10, 64};
localparam obj_tau_config_t OBJ_TAU_BANK_B = '{60000, 120, 30, 10};

function automatic void obj_tau_swap_event(int index, bit new_bank);
  obj_charged(index, 100, 0, 0, 1);
  obj_em(index, 20, 0, 25);
  obj_charged(index, 90, 0, 300, 0);
  obj_intend(index, new_bank ? "0+i" : "0+i 0-i");
endfunction

function automatic void obj_require_range(obj_case_e first, obj_case_e last);
  for (int c = first; c <= last; c++) obj_require(obj_case_e'(c));
endfunction

task automatic obj_tau_run(input obj_tau_config_t tau_config, input int last,
                           input int unsigned pt_min);
  tb_config cfg;
  cfg = obj_tau_setup();
  for (int i = last; i < 400; i++) mode_plan[i] = GEN_EMPTY;
  obj_start_taus(cfg, 1, 8, pt_min, tau_config);
  min_events = last;
  finish_checks_at(slot_end(last + 2));
  obj_finish();
endtask

// Tests

task automatic test_obj_tau_prongs();
  obj_require_range(OC_TAU_ONE_PRONG, OC_TAU_OUTER_HADRON);
  obj_require(OC_TAU_ISO_EXACT);
  obj_require(OC_TAU_PHOTON_SEED);
  obj_tau_run(OBJ_TAU_RESET, obj_prong_plan(8), 60);
endtask

// JET_PT_MIN 250 leaves every jet of these events unsent
task automatic test_obj_tau_thresholds();
  obj_require(OC_TAU_PI0_BELOW);
  obj_require(OC_TAU_PI0_EXACT);
  obj_require(OC_TAU_THREE_PLUS);
  obj_require_range(OC_TAU_ISO_EXACT, OC_TAU_UNSENT_JET);
  obj_tau_run(OBJ_TAU_THRESHOLDS, obj_threshold_plan(8), 250);
endtask

task automatic test_obj_tau_cone_edge();
  obj_require(OC_TAU_PI0_EXACT);
  obj_require(OC_TAU_THREE_PLUS);
  obj_require(OC_TAU_THREE_MINUS);
  obj_require_range(OC_TAU_OUTER_HADRON, OC_TAU_OTHER_CONE);
  obj_tau_run(OBJ_TAU_EDGE, obj_edge_plan(8), 60);
endtask

task automatic test_obj_tau_order();
  obj_require(OC_TAU_ORDER);
  obj_require(OC_TAU_EQUAL_PT);
  obj_tau_run(OBJ_TAU_RESET, obj_order_plan(8), 60);
endtask

task automatic test_obj_tau_seam();
  obj_require(OC_TAU_SEAM);
  obj_require(OC_TAU_THREE_PLUS);
  obj_require(OC_TAU_PI0_EXACT);
  obj_tau_run(OBJ_TAU_RESET, obj_seam_plan(8), 60);
endtask

// Eight and nine taus, sixteen, and sixteen with a seventeenth seed; nine jets of which eight
// are taus, and seventeen neutral seeds. TAU_OVERFLOW is read during traffic, once settled,
// after CTRL.CLEAR and at the end.
task automatic test_obj_tau_overflow();
  tb_config cfg;
  int unsigned value;
  bit error;
  cfg = obj_tau_setup();
  obj_overflow_plan(10, 8);
  obj_overflow_plan(11, 9);
  obj_overflow_plan(12, 16);
  obj_overflow_plan(13, 17);
  obj_tau_isolated(14, 8);
  obj_charged(14, 100, -100, 560, 1);
  obj_charged(14, 20, -90, 560, 1);
  obj_intend(14, obj_tau_tokens(8, 0));
  obj_isolated(15, 17);
  obj_intend(15, "");
  obj_overflow_plan(40, 9);
  obj_overflow_plan(41, 12);
  for (int i = 16; i < 40; i++) mode_plan[i] = GEN_EMPTY;
  for (int i = 42; i < 400; i++) mode_plan[i] = GEN_EMPTY;
  obj_start_taus(cfg, 1, 8, 60, OBJ_TAU_RESET);
  min_events = 35;
  obj_require(OC_TAU_EIGHT);
  obj_require(OC_TAU_OVERFLOW);
  obj_require(OC_TAU_OVERFLOW_READ);
  obj_require(OC_TAU_OVERFLOW_CLEARED);
  obj_require(OC_JET_OVERFLOW);

  wait_clock(planned_start(12) + DESKEW + LATENCY + 20);
  apb_check(REG_TAU_OVERFLOW);

  // Settled after the trailer of slot 15
  wait_clock(planned_start(16) + DESKEW + LATENCY + 20);
  apb_read(REG_TAU_OVERFLOW, value, error);
  if (error || value != obj_tau_overflow_count || value != 3) begin
    fail($sformatf(
         "TAU_OVERFLOW reads %0d, %0d events with the flag sent, 3 planned",
         value,
         obj_tau_overflow_count
         ));
  end else obj_hits[OC_TAU_OVERFLOW_READ]++;
  apb_read(REG_JET_OVERFLOW, value, error);
  if (error || value != obj_overflow_count || value != 2) begin
    fail($sformatf(
         "JET_OVERFLOW reads %0d, %0d events with the flag sent, 2 planned",
         value,
         obj_overflow_count
         ));
  end

  // The clear acts while its write is held, so it goes out away from the trailer clock on which
  // the counters step
  wait_slot_phase(14);
  apb_write(REG_CTRL, CTRL_CLEAR);
  obj_overflow_count = 0;
  obj_tau_overflow_count = 0;
  wait_clocks(100);
  apb_read(REG_TAU_OVERFLOW, value, error);
  if (error || value != 0) fail($sformatf("TAU_OVERFLOW reads %0d after the clear", value));
  else obj_hits[OC_TAU_OVERFLOW_CLEARED]++;
  if (cycle > planned_start(40) + DESKEW + LATENCY) fail("clear not done before slot 40 is sent");

  finish_checks_at(slot_end(44));
  obj_finish();
  if (obj_tau_overflow_count != 2)
    fail($sformatf("%0d tau overflow events after the clear, 2 planned", obj_tau_overflow_count));
endtask

// New values of all four tau registers committed during traffic, in force from the orbit start.
// Slots 20 to 39 are in flight around the commit, and slots 588 to 599 straddle the flip.
task automatic test_obj_tau_swap();
  tb_config  cfg;
  longint    flip;
  obj_record last_old;
  obj_record first_new;
  cfg = obj_tau_setup();
  default_mode = GEN_EMPTY;
  for (int i = 0; i < 12; i++) mode_plan[i] = GEN_PHYSICS;
  for (int i = 20; i < 40; i++) obj_tau_swap_event(i, 0);
  for (int i = 588; i < 600; i++) obj_tau_swap_event(i, i >= SLOTS_PER_ORBIT);
  obj_start_taus(cfg, 2, 8, 60, OBJ_TAU_BANK_A);
  flip = orbit_plan[1].start;
  min_events = 500;
  obj_require(OC_EPOCH_FLIP);
  obj_require(OC_TAU_BANK_MATTERS);
  obj_require(OC_TAU_ONE_PRONG);

  wait_clock(first_bc0 + 1500);
  obj_program_tau(OBJ_TAU_BANK_B);
  obj_commit();
  if (cycle > flip - 1000) fail("commit completed too close to the orbit start");
  if (cycle > planned_start(39)) fail("commit completed after the scenes of slots 20 to 39");
  finish_checks_at(slot_end(SLOTS_PER_ORBIT + 8));

  last_old  = obj_record_of(SLOTS_PER_ORBIT - 1);
  first_new = obj_record_of(SLOTS_PER_ORBIT);
  if (last_old == null || first_new == null) begin
    fail("no objects of the two slots around the flip");
  end else begin
    if (last_old.epoch == first_new.epoch) fail("the epoch does not change at the orbit start");
    if (!last_old.cases[OC_TAU_BANK_MATTERS] || !first_new.cases[OC_TAU_BANK_MATTERS])
      fail("the tau registers make no difference to the events around the flip");
    if (!first_new.cases[OC_EPOCH_FLIP]) fail("the first event of the new epoch is not counted");
  end
  obj_finish();
endtask

task automatic objects_run_test(input string name, output bit known);
  known = 1;
  case (name)
    "tb_obj_directed", "tb_obj_directed_large": test_obj_directed();
    "tb_obj_random", "tb_obj_random_large": test_obj_random();
    "tb_obj_overflow_counter": test_obj_overflow_counter();
    "tb_obj_cand_null": test_obj_cand_null();
    "tb_obj_outbuf_flip", "tb_obj_outbuf_flip_large": test_obj_outbuf_flip();
    "tb_obj_threshold_swap": test_obj_threshold_swap();
    "tb_obj_core_reset": test_obj_core_reset();
    "tb_obj_skipped_slot": test_obj_skipped_slot();
    "tb_obj_tau_prongs", "tb_obj_tau_prongs_large": test_obj_tau_prongs();
    "tb_obj_tau_thresholds", "tb_obj_tau_thresholds_large": test_obj_tau_thresholds();
    "tb_obj_tau_cone_edge", "tb_obj_tau_cone_edge_large": test_obj_tau_cone_edge();
    "tb_obj_tau_overflow", "tb_obj_tau_overflow_large": test_obj_tau_overflow();
    "tb_obj_tau_order", "tb_obj_tau_order_large": test_obj_tau_order();
    "tb_obj_tau_seam", "tb_obj_tau_seam_large": test_obj_tau_seam();
    "tb_obj_tau_swap", "tb_obj_tau_swap_large": test_obj_tau_swap();
    default: known = 0;
  endcase
endtask
