// Event objects: missing transverse energy, jets and the objects link
#include <math.h>
#include <string.h>

#include "bpf_model_internal.h"

#define MAX_JETS 16
#define CONE_STEP 91
#define CONE_DR2 8403
#define PI 3.14159265358979323846

static const int64_t cordic_angle[16] = {11796480, 6963869, 3679517, 1867780, 937515, 469214,
                                         234664,   117339,  58671,   29335,   14668,  7334,
                                         3667,     1833,    917,     458};

static int64_t quarter_wave[361];
static int quarter_wave_ready;

// Arithmetic right shift, rounded towards minus infinity whatever the compiler does
static int64_t shift_down(int64_t value, int bits) {
  return value >= 0 ? value >> bits : ~((~value) >> bits);
}

static int wrap_phi(int phi) {
  if (phi >= 720) return phi - 1440;
  if (phi < -720) return phi + 1440;
  return phi;
}

static void build_quarter_wave(void) {
  if (quarter_wave_ready) return;
  for (int i = 0; i <= 360; i++) {
    quarter_wave[i] = (int64_t)floor(65536.0 * sin(i * PI / 720.0) + 0.5);
  }
  quarter_wave_ready = 1;
}

static void cosine_sine(int phi, int64_t *cosine, int64_t *sine) {
  int u = ((phi % 1440) + 1440) % 1440;
  int q = u / 360;
  int r = u - 360 * q;
  int64_t near = quarter_wave[r];
  int64_t far = quarter_wave[360 - r];
  switch (q) {
    case 0: *cosine = far; *sine = near; break;
    case 1: *cosine = -near; *sine = far; break;
    case 2: *cosine = -far; *sine = -near; break;
    default: *cosine = near; *sine = -far; break;
  }
}

static void met_from_sums(int64_t sum_x, int64_t sum_y, unsigned *met, int *met_phi) {
  int64_t x = shift_down(-sum_x, 8);
  int64_t y = shift_down(-sum_y, 8);
  if (x == 0 && y == 0) {
    *met = 0;
    *met_phi = 0;
    return;
  }

  int offset = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    offset = 720;
  }

  int64_t z = 0;
  for (int i = 0; i < 16; i++) {
    int64_t next_x;
    int64_t next_y;
    if (y >= 0) {
      next_x = x + shift_down(y, i);
      next_y = y - shift_down(x, i);
      z += cordic_angle[i];
    } else {
      next_x = x - shift_down(y, i);
      next_y = y + shift_down(x, i);
      z -= cordic_angle[i];
    }
    x = next_x;
    y = next_y;
  }

  if (x >= (1ll << 25)) {
    *met = 65535;
  } else {
    int64_t value = (x * 39797 + (1ll << 23)) >> 24;
    *met = value > 65535 ? 65535 : (unsigned)value;
  }
  *met_phi = wrap_phi((int)shift_down(z + (1 << 15), 16) + offset);
}

static int in_cone(int eta, int phi, int seed_eta, int seed_phi) {
  int deta = eta - seed_eta;
  int dphi = wrap_phi(wrap_phi(phi) - wrap_phi(seed_phi));
  if (deta > CONE_STEP || deta < -CONE_STEP) return 0;
  if (dphi > CONE_STEP || dphi < -CONE_STEP) return 0;
  return deta * deta + dphi * dphi <= CONE_DR2;
}

static int distance2(int eta, int phi, int seed_eta, int seed_phi) {
  int deta = eta - seed_eta;
  int dphi = wrap_phi(wrap_phi(phi) - wrap_phi(seed_phi));
  return deta * deta + dphi * dphi;
}

static unsigned add_saturated(unsigned sum, unsigned pt) {
  return sum + pt > 65535 ? 65535 : sum + pt;
}

typedef struct {
  int count;
  unsigned pt[MAX_JETS];
  int eta[MAX_JETS];
  int phi[MAX_JETS];
  unsigned size[MAX_JETS];
  unsigned displaced[MAX_JETS];
  int overflow;
  int member[128];
  unsigned prongs[MAX_JETS];
  int charge[MAX_JETS];
  unsigned charged_pt[MAX_JETS];
  unsigned photon_pt[MAX_JETS];
  int lepton[MAX_JETS];
} jets_t;

static void find_jets(const uint64_t *ranks, unsigned seed_pt, unsigned signal_dr2,
                      jets_t *jets) {
  int signal = signal_dr2 > CONE_DR2 ? CONE_DR2 : (int)signal_dr2;
  memset(jets, 0, sizeof *jets);
  for (int rank = 0; rank < 128; rank++) {
    uint64_t word = ranks[rank];
    if (!(word >> 63)) {
      jets->member[rank] = -2;
      continue;
    }
    unsigned pt = (unsigned)bpf_field(word, 62, 47);
    int eta = (int)bpf_field_signed(word, 46, 36);
    int phi = (int)bpf_field_signed(word, 35, 25);

    int joined = -1;
    for (int jet = 0; jet < jets->count && joined < 0; jet++) {
      if (in_cone(eta, phi, jets->eta[jet], jets->phi[jet])) joined = jet;
    }
    if (joined < 0 && pt >= seed_pt) {
      if (jets->count < MAX_JETS) {
        joined = jets->count++;
        jets->eta[joined] = eta;
        jets->phi[joined] = phi;
      } else {
        jets->overflow = 1;
      }
    }

    jets->member[rank] = joined;
    if (joined < 0) continue;
    jets->pt[joined] = add_saturated(jets->pt[joined], pt);
    jets->size[joined]++;
    if (bpf_field(word, 1, 1) && jets->displaced[joined] < 15) jets->displaced[joined]++;

    // Signal cone sums
    if (distance2(eta, phi, jets->eta[joined], jets->phi[joined]) > signal) continue;
    switch (bpf_field(word, 24, 22)) {
      case 1:
        if (jets->prongs[joined] < 4) jets->prongs[joined]++;
        jets->charge[joined] += bpf_field(word, 2, 2) ? 1 : -1;
        jets->charged_pt[joined] = add_saturated(jets->charged_pt[joined], pt);
        break;
      case 2:
      case 3:
        jets->lepton[joined] = 1;
        break;
      case 5:
        jets->photon_pt[joined] = add_saturated(jets->photon_pt[joined], pt);
        break;
      default:
        break;
    }
  }
}

// Tau words of the jets in creation order, sent by tau pT then creation order
static int find_taus(int count, const unsigned *jet_pt, const int *jet_eta, const int *jet_phi,
                     const unsigned *prongs, const int *charge, const unsigned *charged_pt,
                     const unsigned *photon_pt, const int *lepton, unsigned pt_min,
                     unsigned pi0_pt, unsigned iso, uint64_t *tau_words, int *overflow) {
  uint64_t word[MAX_JETS];
  unsigned tau_pt[MAX_JETS];
  int order[MAX_JETS];
  int taus = 0;
  for (int jet = 0; jet < count; jet++) {
    unsigned pt = add_saturated(charged_pt[jet] & 0xFFFF, photon_pt[jet] & 0xFFFF);
    unsigned n = prongs[jet];
    int q = charge[jet];
    if (n != 1 && n != 3) continue;
    if (q != 1 && q != -1) continue;
    if (lepton[jet] || pt < pt_min) continue;

    unsigned isolation = ((jet_pt[jet] & 0xFFFF) - pt) & 0xFFFF;
    unsigned mode = n == 3 ? 2 : (photon_pt[jet] & 0xFFFF) >= pi0_pt ? 1 : 0;
    int isolated = 256ull * isolation <= (unsigned long long)iso * pt;
    word[jet] = 1ull << 63 | (uint64_t)pt << 47 | (uint64_t)(jet_eta[jet] & 0x7FF) << 36 |
                (uint64_t)(jet_phi[jet] & 0x7FF) << 25 | (uint64_t)mode << 23 |
                (uint64_t)(q > 0) << 22 | (uint64_t)isolated << 21 | (uint64_t)isolation << 5;
    tau_pt[jet] = pt;

    int place = taus++;
    while (place > 0 && tau_pt[order[place - 1]] < pt) {
      order[place] = order[place - 1];
      place--;
    }
    order[place] = jet;
  }

  int sent = taus > BPF_MODEL_MAX_TAUS ? BPF_MODEL_MAX_TAUS : taus;
  for (int t = 0; t < BPF_MODEL_MAX_TAUS; t++) tau_words[t] = t < sent ? word[order[t]] : 0;
  *overflow = taus > BPF_MODEL_MAX_TAUS;
  return sent;
}

// Word 0, word 1, the jet words and the tau words of the objects link
static void live_words(const uint64_t *ranks, const bpf_object_config_t *config, uint64_t *words,
                       int *jet_overflow, int *tau_overflow) {
  build_quarter_wave();

  int64_t sum_x = 0;
  int64_t sum_y = 0;
  uint64_t scalar = 0;
  for (int rank = 0; rank < 128; rank++) {
    if (!(ranks[rank] >> 63)) continue;
    int64_t pt = (int64_t)bpf_field(ranks[rank], 62, 47);
    int64_t cosine;
    int64_t sine;
    cosine_sine((int)bpf_field_signed(ranks[rank], 35, 25), &cosine, &sine);
    sum_x += pt * cosine;
    sum_y += pt * sine;
    scalar += (uint64_t)pt;
  }
  unsigned met;
  int met_phi;
  met_from_sums(sum_x, sum_y, &met, &met_phi);

  static jets_t jets;
  find_jets(ranks, config->jet_seed_pt, config->tau_signal_dr2, &jets);

  // Jets sent, by pT then creation order
  int order[MAX_JETS];
  int sent = 0;
  for (int jet = 0; jet < jets.count; jet++) {
    if (jets.pt[jet] < config->jet_pt_min) continue;
    int place = sent++;
    while (place > 0 && jets.pt[order[place - 1]] < jets.pt[jet]) {
      order[place] = order[place - 1];
      place--;
    }
    order[place] = jet;
  }

  memset(words, 0, 26 * sizeof *words);
  uint64_t ht = 0;
  for (int j = 0; j < sent; j++) {
    int jet = order[j];
    ht += jets.pt[jet];
    words[2 + j] = 1ull << 63 | (uint64_t)jets.pt[jet] << 47 |
                   (uint64_t)(jets.eta[jet] & 0x7FF) << 36 |
                   (uint64_t)(jets.phi[jet] & 0x7FF) << 25 | (uint64_t)jets.size[jet] << 17 |
                   (uint64_t)jets.displaced[jet] << 13;
  }
  words[0] = (uint64_t)met << 48 | (uint64_t)(met_phi & 0x7FF) << 37 |
             (scalar > 1048575 ? 1048575 : scalar);

  int taus = find_taus(jets.count, jets.pt, jets.eta, jets.phi, jets.prongs, jets.charge,
                       jets.charged_pt, jets.photon_pt, jets.lepton, config->tau_pt_min,
                       config->tau_pi0_pt, config->tau_iso, &words[18], tau_overflow);
  words[1] = ht << 44 | (uint64_t)sent << 39 | (uint64_t)taus << 35 |
             (uint64_t)jets.overflow << 34 | (uint64_t)*tau_overflow << 33;
  *jet_overflow = jets.overflow;
}

void bpf_objects_build(bpf_event_result_t *result) {
  uint64_t ranks[128];
  for (int rank = 0; rank < 128; rank++) {
    ranks[rank] = result->words[(rank & 1) * BPF_MODEL_FRAME_WORDS + 1 + rank / 2];
  }
  memset(result->object_words, 0, sizeof result->object_words);
  live_words(ranks, &result->object_config, result->object_words, &result->jet_overflow,
             &result->tau_overflow);
  bpf_objects_seal(result, 0, 0);
}

void bpf_objects_seal(bpf_event_result_t *result, int late0, int late1) {
  const bpf_tag_t *tag = &result->tag;
  uint64_t *words = result->object_words;
  uint64_t trailer = (uint64_t)bpf_crc32_words(words, 65) << 32;
  trailer |= (uint64_t)(tag->epoch & 1) << 31;
  trailer |= (uint64_t)(late0 != 0) << 30;
  trailer |= (uint64_t)(late1 != 0) << 29;
  trailer |= (uint64_t)(tag->slot & 0x3FF) << 19;
  trailer |= (uint64_t)(tag->crossing & 0xFFF) << 7;
  trailer |= (uint64_t)(tag->orbit & 0x7F);
  words[65] = trailer;
}

// Building blocks
void bpf_model_objects_from_ranks(const unsigned long long *ranks, unsigned int jet_seed_pt,
                                  unsigned int jet_pt_min, unsigned int tau_signal_dr2,
                                  unsigned int tau_pt_min, unsigned int tau_pi0_pt,
                                  unsigned int tau_iso, unsigned long long *words) {
  bpf_object_config_t config = {jet_seed_pt & 0xFFFF, jet_pt_min & 0xFFFF,
                                tau_signal_dr2 & 0xFFFF, tau_pt_min & 0xFFFF,
                                tau_pi0_pt & 0xFFFF,     tau_iso & 0xFFFF};
  uint64_t live[26];
  int jet_overflow;
  int tau_overflow;
  live_words((const uint64_t *)ranks, &config, live, &jet_overflow, &tau_overflow);
  for (int i = 0; i < 26; i++) words[i] = live[i];
}

int bpf_model_jets_from_ranks(const unsigned long long *ranks, unsigned int jet_seed_pt,
                              unsigned int *jet_pt, int *jet_eta, int *jet_phi,
                              unsigned int *jet_count, int *overflow, int *member) {
  static jets_t jets;
  find_jets((const uint64_t *)ranks, jet_seed_pt & 0xFFFF, 0, &jets);
  for (int jet = 0; jet < MAX_JETS; jet++) {
    jet_pt[jet] = jets.pt[jet];
    jet_eta[jet] = jets.eta[jet];
    jet_phi[jet] = jets.phi[jet];
    jet_count[jet] = jets.size[jet];
  }
  *overflow = jets.overflow;
  for (int rank = 0; rank < 128; rank++) member[rank] = jets.member[rank];
  return jets.count;
}

int bpf_model_jet_displaced_from_ranks(const unsigned long long *ranks, unsigned int jet_seed_pt,
                                       unsigned int *displaced) {
  static jets_t jets;
  find_jets((const uint64_t *)ranks, jet_seed_pt & 0xFFFF, 0, &jets);
  for (int jet = 0; jet < MAX_JETS; jet++) displaced[jet] = jets.displaced[jet];
  return jets.count;
}

int bpf_model_tau_sums_from_ranks(const unsigned long long *ranks, unsigned int jet_seed_pt,
                                  unsigned int tau_signal_dr2, unsigned int *prongs, int *charge,
                                  unsigned int *charged_pt, unsigned int *photon_pt, int *lepton) {
  static jets_t jets;
  find_jets((const uint64_t *)ranks, jet_seed_pt & 0xFFFF, tau_signal_dr2 & 0xFFFF, &jets);
  for (int jet = 0; jet < MAX_JETS; jet++) {
    prongs[jet] = jets.prongs[jet];
    charge[jet] = jets.charge[jet];
    charged_pt[jet] = jets.charged_pt[jet];
    photon_pt[jet] = jets.photon_pt[jet];
    lepton[jet] = jets.lepton[jet];
  }
  return jets.count;
}

int bpf_model_taus_from_jets(int jets, const unsigned int *jet_pt, const int *jet_eta,
                             const int *jet_phi, const unsigned int *prongs, const int *charge,
                             const unsigned int *charged_pt, const unsigned int *photon_pt,
                             const int *lepton, unsigned int tau_pt_min, unsigned int tau_pi0_pt,
                             unsigned int tau_iso, unsigned long long *tau_words, int *overflow) {
  uint64_t words[BPF_MODEL_MAX_TAUS];
  int count = jets < 0 ? 0 : jets > MAX_JETS ? MAX_JETS : jets;
  int sent = find_taus(count, jet_pt, jet_eta, jet_phi, prongs, charge, charged_pt, photon_pt,
                       lepton, tau_pt_min & 0xFFFF, tau_pi0_pt & 0xFFFF, tau_iso & 0xFFFF, words,
                       overflow);
  for (int t = 0; t < BPF_MODEL_MAX_TAUS; t++) tau_words[t] = words[t];
  return sent;
}

void bpf_model_met(int count, const unsigned int *pt, const int *phi, unsigned int *met,
                   int *met_phi, unsigned int *scalar_sum) {
  build_quarter_wave();
  int64_t sum_x = 0;
  int64_t sum_y = 0;
  uint64_t scalar = 0;
  for (int i = 0; i < count; i++) {
    int64_t p = (int64_t)(pt[i] & 0xFFFF);
    int64_t cosine;
    int64_t sine;
    cosine_sine(phi[i], &cosine, &sine);
    sum_x += p * cosine;
    sum_y += p * sine;
    scalar += (uint64_t)p;
  }
  met_from_sums(sum_x, sum_y, met, met_phi);
  *scalar_sum = scalar > 0xFFFFFFFFu ? 0xFFFFFFFFu : (unsigned)scalar;
}
