// Toy event generator for the Butuan-PF testbench

#include "bpf_gen.h"

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

enum { KIND_TRACK = 0, KIND_HAD = 1, KIND_EM = 2, KIND_MUON = 3, KINDS = 4 };

#define MAX_OBJECTS 1024
#define PHI_HALO 92
#define Z_MIN (-512)
#define Z_MAX 511

typedef struct {
  int kind;
  int pt;
  int eta;
  int phi;
  int z0;
  int charge;
  int quality;
  int d0;
} object_t;

typedef struct {
  object_t items[MAX_OBJECTS];
  int count;
} object_list_t;

// Settings, changed with bpf_gen_set()
typedef struct {
  const char *name;
  int value;
} setting_t;

static setting_t settings[] = {
    {"pileup_x10", 200},     // mean pile-up vertices per event, times 10
    {"pu_tracks_x10", 40},   // mean soft tracks per pile-up vertex, times 10
    {"pu_clusters_x10", 15}, // mean soft hadronic clusters per pile-up vertex, times 10
    {"pu_photons_x10", 10},  // mean soft photons per pile-up vertex, times 10
    {"pu_sigma", 80},        // pile-up vertex z spread, 0.05 cm units
    {"pv_sigma", 20},        // primary vertex z spread, 0.05 cm units
    {"jets_min", 2},         // hard-scatter jets per event
    {"jets_max", 4},
    {"muon_pct", 20},        // chance of a muon per event
    {"electron_pct", 20},    // chance of an electron (track and EM cluster) per event
    {"qual0_pct", 10},       // tracks with quality 0
    {"gap_pct", 10},         // chance of a null word before each object
    {"null_noise", 0},       // null words carry random bits below the valid bit
    {"reserved_noise", 0},   // reserved payload bits are random
    {"phi_outside_pct", 3},  // objects whose phi is sent outside -720 to 719
    {"median0", 0x40000},    // PU_MEDIAN per eta bin, for the alpha mode
    {"median1", 0x40000},
    {"median2", 0x40000},
    {"median3", 0x40000},
    {"median4", 0x40000},
    {"median5", 0x40000},
    {"median6", 0x40000},
    {"median7", 0x40000},
    {"target_sector", -1},   // phi sector of the directed modes, -1 rotates
    {"load_had_per_region", 24}, // core hadronic clusters per region in the full load mode
    {"edge_kept", 128},      // middle of the kept track counts of the rank edge mode
    {"displaced_x10", 0},    // mean long-lived decays per physics event, times 10, 0 is off
    {NULL, 0}};

static struct {
  int large;
  uint64_t state;
  uint64_t displaced_state;
  int sector_turn;
  int edge_turn;
  int info_dropped;
  int info_target_region;
  int info_target_row;
  int info_target_link;
  int info_alpha_hits;
  int info_displaced_tracks;
  int pv_z;
  object_list_t lists[KINDS];
  int target_index[KINDS];
  uint32_t crc_table[256];
  uint32_t inverse_table[64];
  uint32_t slope_table[64];
  int32_t log_table[257];
} gen;

// Random numbers

static uint64_t stream_next(uint64_t *state) {
  uint64_t z = (*state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static uint64_t next_random(void) { return stream_next(&gen.state); }

static double uniform(void) { return (double)(next_random() >> 11) * (1.0 / 9007199254740992.0); }

// Integer in lo..hi, both included
static int random_range(int lo, int hi) {
  if (hi <= lo) return lo;
  return lo + (int)(next_random() % (uint64_t)(hi - lo + 1));
}

static int chance(int percent) { return random_range(0, 99) < percent; }

static double gaussian(void) {
  double u = uniform();
  double v = uniform();
  if (u < 1e-12) u = 1e-12;
  return sqrt(-2.0 * log(u)) * cos(2.0 * M_PI * v);
}

static int poisson(double mean) {
  if (mean <= 0.0) return 0;
  if (mean > 30.0) {
    int n = (int)lround(mean + sqrt(mean) * gaussian());
    return n < 0 ? 0 : n;
  }
  double limit = exp(-mean);
  double product = uniform();
  int n = 0;
  while (product > limit) {
    n++;
    product *= uniform();
  }
  return n;
}

static double exponential(double mean) {
  double u = uniform();
  if (u < 1e-12) u = 1e-12;
  return -mean * log(u);
}

// Displaced tracks draw from a stream of their own. With the setting off it is never used, so
// the events of every seed stay as they were before d0 existed.
static double displaced_uniform(void) {
  return (double)(stream_next(&gen.displaced_state) >> 11) * (1.0 / 9007199254740992.0);
}

static int displaced_range(int lo, int hi) {
  if (hi <= lo) return lo;
  return lo + (int)(stream_next(&gen.displaced_state) % (uint64_t)(hi - lo + 1));
}

static double displaced_gaussian(void) {
  double u = displaced_uniform();
  double v = displaced_uniform();
  if (u < 1e-12) u = 1e-12;
  return sqrt(-2.0 * log(u)) * cos(2.0 * M_PI * v);
}

static int displaced_poisson(double mean) {
  if (mean <= 0.0) return 0;
  double limit = exp(-mean);
  double product = displaced_uniform();
  int n = 0;
  while (product > limit && n < 100) {
    n++;
    product *= displaced_uniform();
  }
  return n;
}

// Settings

static int setting(const char *name) {
  for (int i = 0; settings[i].name; i++) {
    if (strcmp(settings[i].name, name) == 0) return settings[i].value;
  }
  fprintf(stderr, "bpf_gen: unknown setting %s\n", name);
  abort();
}

void bpf_gen_set(const char *name, int value) {
  for (int i = 0; settings[i].name; i++) {
    if (strcmp(settings[i].name, name) == 0) {
      settings[i].value = value;
      return;
    }
  }
  fprintf(stderr, "bpf_gen: unknown setting %s\n", name);
  abort();
}

// Link map

static int first_link(int kind) {
  static const int small[KINDS] = {0, 2, 4, 5};
  static const int large[KINDS] = {0, 9, 13, 15};
  return gen.large ? large[kind] : small[kind];
}

static int kind_links(int kind) {
  static const int small[KINDS] = {2, 2, 1, 1};
  static const int large[KINDS] = {9, 4, 2, 1};
  return gen.large ? large[kind] : small[kind];
}

// Geometry

static int wrap_once(int phi) {
  if (phi > 719) return phi - 1440;
  if (phi < -720) return phi + 1440;
  return phi;
}

static int wrap_delta(int delta) {
  int x = (delta + 720) % 1440;
  if (x < 0) x += 1440;
  return x - 720;
}

static int sector_centre(int sector) { return -480 + 480 * sector; }

static int core_row(int eta) {
  if (!gen.large) return 0;
  if (eta < -115) return 0;
  if (eta < 115) return 1;
  return 2;
}

static int in_extended_row(int row, int eta) {
  if (!gen.large) return 1;
  switch (row) {
    case 0: return eta < -23;
    case 1: return eta >= -207 && eta < 207;
    default: return eta >= 23;
  }
}

int bpf_gen_core_region(int eta, int phi) {
  int wrapped = wrap_once(phi);
  for (int sector = 0; sector < 3; sector++) {
    int d = wrap_delta(wrapped - sector_centre(sector));
    if (d >= -240 && d < 240) return 3 * core_row(eta) + sector;
  }
  return -1;
}

int bpf_gen_in_extended(int region, int eta, int phi) {
  int d = wrap_delta(wrap_once(phi) - sector_centre(region % 3));
  return d >= -332 && d < 332 && in_extended_row(region / 3, eta);
}

// Object lists

static int clamp(int value, int lo, int hi) { return value < lo ? lo : value > hi ? hi : value; }

static int displaced_on(void) { return setting("displaced_x10") > 0; }

static void add_object(int kind, int pt, int eta, int phi, int z0, int charge, int quality) {
  object_list_t *list = &gen.lists[kind];
  if (list->count >= MAX_OBJECTS) return;
  object_t *o = &list->items[list->count++];
  o->kind = kind;
  o->pt = clamp(pt, 1, 65535);
  o->eta = clamp(eta, -1024, 1023);
  o->phi = wrap_delta(phi);
  o->z0 = clamp(z0, Z_MIN, Z_MAX);
  o->charge = charge;
  o->quality = quality;
  o->d0 = 0;

  // Prompt resolution of about 0.02 cm
  if (kind == KIND_TRACK && displaced_on()) {
    o->d0 = clamp((int)lround(2.0 * displaced_gaussian()), -1024, 1023);
  }
}

static int random_charge(void) { return (int)(next_random() & 1); }

static int track_quality(void) {
  return chance(setting("qual0_pct")) ? 0 : random_range(1, 7);
}

static void add_track(int pt, int eta, int phi, int z0) {
  add_object(KIND_TRACK, pt, eta, phi, z0, random_charge(), track_quality());
}

static void add_cluster(int kind, int et, int eta, int phi) { add_object(kind, et, eta, phi, 0, 0, 0); }

static void add_muon(int pt, int eta, int phi, int charge) {
  add_object(KIND_MUON, pt, eta, phi, 0, charge, random_range(0, 15));
}

static int random_phi(void) { return random_range(-720, 719); }

static int random_eta(void) { return random_range(-600, 600); }

// Physics

static void add_jet(int pv_z) {
  int eta_axis = random_range(-520, 520);
  int phi_axis = random_phi();
  double pt_jet = 80.0 + exponential(200.0);
  int tracks = random_range(2, 7);
  double charged = pt_jet * (0.45 + 0.3 * uniform());
  double photons = pt_jet * (0.1 + 0.15 * uniform());
  double neutral = pt_jet - charged - photons;
  double weights[8];
  double total = 0.0;
  int track_eta[8];
  int track_phi[8];
  int track_pt[8];

  for (int i = 0; i < tracks; i++) {
    weights[i] = 0.2 + uniform();
    total += weights[i];
  }
  for (int i = 0; i < tracks; i++) {
    track_pt[i] = (int)lround(charged * weights[i] / total) + 1;
    track_eta[i] = eta_axis + (int)lround(18.0 * gaussian());
    track_phi[i] = phi_axis + (int)lround(18.0 * gaussian());
    add_track(track_pt[i], track_eta[i], track_phi[i], pv_z + (int)lround(1.5 * gaussian()));
  }

  // Hadronic clusters sit on groups of tracks and carry their response plus a neutral share
  int clusters = random_range(1, tracks < 3 ? tracks : 3);
  for (int c = 0; c < clusters; c++) {
    double sum = 0.0;
    double eta_sum = 0.0;
    double phi_sum = 0.0;
    for (int i = c; i < tracks; i += clusters) {
      sum += track_pt[i];
      eta_sum += track_pt[i] * track_eta[i];
      phi_sum += track_pt[i] * (phi_axis + wrap_delta(track_phi[i] - phi_axis));
    }
    double response = 0.7 + 0.5 * uniform();
    int et = (int)lround(sum * response + neutral / clusters);
    int eta = (int)lround(eta_sum / sum) + random_range(-6, 6);
    int phi = (int)lround(phi_sum / sum) + random_range(-6, 6);
    add_cluster(KIND_HAD, et, eta, phi);
  }

  int photon_count = random_range(1, 3);
  for (int i = 0; i < photon_count; i++) {
    int et = (int)lround(photons / photon_count) + random_range(0, 8);
    add_cluster(KIND_EM, et, eta_axis + (int)lround(25.0 * gaussian()),
                phi_axis + (int)lround(25.0 * gaussian()));
  }
}

static void add_lepton(int pv_z, int muon) {
  int eta = random_eta();
  int phi = random_phi();
  int pt = 20 + (int)exponential(100.0);
  int charge = random_charge();
  add_object(KIND_TRACK, pt, eta, phi, pv_z + random_range(-2, 2), charge, random_range(3, 7));
  if (muon) {
    add_muon(pt + random_range(-pt / 8, pt / 8), eta + random_range(-8, 8),
             phi + random_range(-8, 8), charge);
  } else {
    add_cluster(KIND_EM, pt + random_range(-pt / 10, pt / 10), eta + random_range(-6, 6),
                phi + random_range(-6, 6));
  }
}

static void add_pileup_vertex(void) {
  int z = (int)lround(setting("pu_sigma") * gaussian());
  int eta_axis = random_eta();
  int phi_axis = random_phi();
  int tracks = poisson(setting("pu_tracks_x10") / 10.0);
  int clusters = poisson(setting("pu_clusters_x10") / 10.0);
  int photons = poisson(setting("pu_photons_x10") / 10.0);

  for (int i = 0; i < tracks; i++) {
    add_track(2 + (int)exponential(6.0), eta_axis + (int)lround(80.0 * gaussian()),
              phi_axis + (int)lround(80.0 * gaussian()), z + (int)lround(2.0 * gaussian()));
  }
  for (int i = 0; i < clusters; i++) {
    add_cluster(KIND_HAD, 4 + (int)exponential(12.0), eta_axis + (int)lround(80.0 * gaussian()),
                phi_axis + (int)lround(80.0 * gaussian()));
  }
  for (int i = 0; i < photons; i++) {
    add_cluster(KIND_EM, 2 + (int)exponential(6.0), eta_axis + (int)lround(80.0 * gaussian()),
                phi_axis + (int)lround(80.0 * gaussian()));
  }
}

// Long-lived particle from the hard scatter: it decays at radius r (0.5 to 30 cm) and phi_decay,
// and a daughter at phi gets d0 = r sin(phi - phi_decay) in 0.01 cm. Some decays also leave a
// hadronic cluster on their tracks, so that displaced tracks link.
static void add_long_lived(int pv_z) {
  double radius = 50.0 + 2950.0 * displaced_uniform();
  int phi_decay = displaced_range(-720, 719);
  int eta_axis = displaced_range(-520, 520);
  int tracks = displaced_range(2, 5);
  double sum = 0.0;
  double eta_sum = 0.0;
  double phi_sum = 0.0;

  for (int i = 0; i < tracks; i++) {
    int dphi = (int)lround(60.0 * displaced_gaussian());
    int eta = eta_axis + (int)lround(40.0 * displaced_gaussian());
    int pt = 4 + (int)lround(-25.0 * log(1e-12 + displaced_uniform()));
    int z0 = pv_z + (int)lround(6.0 * displaced_gaussian());
    int d0 = (int)lround(radius * sin(dphi * M_PI / 720.0));
    int charge = displaced_range(0, 1);
    int quality = displaced_range(1, 7);
    object_list_t *list = &gen.lists[KIND_TRACK];
    int before = list->count;
    add_object(KIND_TRACK, pt, eta, phi_decay + dphi, z0, charge, quality);
    if (list->count == before) return;
    list->items[before].d0 = clamp(d0, -1024, 1023);
    gen.info_displaced_tracks++;
    sum += pt;
    eta_sum += (double)pt * eta;
    phi_sum += (double)pt * dphi;
  }
  if (displaced_uniform() < 0.4) {
    int et = (int)lround(sum * (0.7 + 0.5 * displaced_uniform()));
    add_cluster(KIND_HAD, et, (int)lround(eta_sum / sum), phi_decay + (int)lround(phi_sum / sum));
  }
}

static void generate_physics(int with_tracks) {
  int jets = random_range(setting("jets_min"), setting("jets_max"));
  for (int i = 0; i < jets; i++) add_jet(gen.pv_z);
  if (chance(setting("muon_pct"))) add_lepton(gen.pv_z, 1);
  if (chance(setting("electron_pct"))) add_lepton(gen.pv_z, 0);
  int vertices = poisson(setting("pileup_x10") / 10.0);
  for (int i = 0; i < vertices; i++) add_pileup_vertex();
  if (displaced_on()) {
    int decays = displaced_poisson(setting("displaced_x10") / 10.0);
    for (int i = 0; i < decays; i++) add_long_lived(gen.pv_z);
  }
  if (!with_tracks) gen.lists[KIND_TRACK].count = 0;
}

// Directed modes

static int next_sector(void) {
  int fixed = setting("target_sector");
  if (fixed >= 0) return fixed % 3;
  return gen.sector_turn++ % 3;
}

// eta inside the core of the given eta row
static int eta_in_row(int row) {
  if (!gen.large) return random_eta();
  switch (row) {
    case 0: return random_range(-600, -116);
    case 1: return random_range(-114, 114);
    default: return random_range(116, 600);
  }
}

static void generate_edges(void) {
  static const int offsets[] = {-333, -332, -331, -241, -240, -239, 238, 239, 240, 241, 330, 331, 332};
  static const int seam[] = {-720, 719, 720, -721, 1023, -1024, 900, -900};
  static const int eta_edges[] = {-208, -207, -206, -116, -115, -114, -24, -23, -22,
                                  22,   23,   24,   114,  115,  116,  206,  207,  208};
  int phis[64];
  int count = 0;
  int n_offsets = (int)(sizeof offsets / sizeof offsets[0]);
  int n_eta = (int)(sizeof eta_edges / sizeof eta_edges[0]);

  for (int sector = 0; sector < 3; sector++) {
    for (int i = 0; i < n_offsets; i++) phis[count++] = wrap_delta(sector_centre(sector) + offsets[i]);
  }
  for (int i = 0; i < (int)(sizeof seam / sizeof seam[0]); i++) phis[count++] = seam[i];

  // A random subset per kind keeps every store below capacity
  for (int kind = 0; kind < KINDS; kind++) {
    int wanted = kind == KIND_TRACK ? 20 : kind == KIND_HAD ? 14 : kind == KIND_EM ? 8 : 3;
    for (int n = 0; n < wanted; n++) {
      int phi = phis[random_range(0, count - 1)];
      int eta = gen.large && chance(60) ? eta_edges[random_range(0, n_eta - 1)] : random_eta();
      int pt = random_range(8, 300);
      if (kind == KIND_TRACK) {
        add_object(KIND_TRACK, pt, eta, phi, gen.pv_z + random_range(-1, 1), random_charge(),
                   random_range(2, 7));
      } else if (kind == KIND_MUON) {
        add_muon(pt, eta, phi, random_charge());
      } else {
        add_cluster(kind, pt, eta, phi);
      }
      // Phi is encoded outside -720 to 719 only for the seam values, so keep them raw
      if (phi > 719 || phi < -720) gen.lists[kind].items[gen.lists[kind].count - 1].phi = phi;
    }
  }

  // Links across the seam: a track on one side, its cluster or lepton partner on the other
  int eta = random_eta();
  add_object(KIND_TRACK, 120, eta, 719, gen.pv_z, 1, 5);
  add_cluster(KIND_HAD, 180, eta + 3, -720);
  add_object(KIND_TRACK, 90, eta + 200, -720, gen.pv_z, 0, 5);
  add_cluster(KIND_EM, 85, eta + 201, 719);
  add_object(KIND_TRACK, 70, eta - 200, -718, gen.pv_z, 1, 5);
  add_muon(72, eta - 199, 718, 1);
}

static int halo_phi(int sector) {
  // Inside the extended area of the sector but in the core of a neighbour
  int d = chance(50) ? random_range(240, 331) : random_range(-332, -241);
  return wrap_delta(sector_centre(sector) + d);
}

static int core_phi(int sector) { return wrap_delta(sector_centre(sector) + random_range(-240, 239)); }

static void generate_full_region(void) {
  int sector = next_sector();
  int row = gen.large ? random_range(0, 2) : 0;
  static const int halo_first[KINDS] = {10, 6, 4, 2};
  static const int core[KINDS] = {40, 30, 16, 6};
  static const int halo_after[KINDS] = {6, 4, 3, 2};

  gen.info_target_region = 3 * row + sector;
  for (int kind = 0; kind < KINDS; kind++) {
    int total = halo_first[kind] + core[kind] + halo_after[kind];
    for (int n = 0; n < total; n++) {
      int halo = n < halo_first[kind] || n >= halo_first[kind] + core[kind];
      int phi = halo ? halo_phi(sector) : core_phi(sector);
      int eta = eta_in_row(row);
      int pt = random_range(4, 400);
      if (kind == KIND_TRACK) {
        add_object(KIND_TRACK, pt, eta, phi, gen.pv_z + random_range(-3, 3), random_charge(),
                   random_range(1, 7));
      } else if (kind == KIND_MUON) {
        add_muon(pt, eta, phi, random_charge());
      } else {
        add_cluster(kind, pt, eta, phi);
      }
    }
  }
}

// Phi outside the extended area of the sector
static int far_phi(int sector) {
  return wrap_delta(sector_centre(sector) + random_range(333, 1440 - 334));
}

static void generate_last_track(void) {
  int sector = next_sector();
  int row = gen.large ? random_range(0, 2) : 0;
  int others = random_range(0, 12);

  gen.info_target_region = 3 * row + sector;
  for (int n = 0; n < 32; n++) {
    // Tracks of other regions, well away from this one, may come in between
    while (others > 0 && chance(30)) {
      add_object(KIND_TRACK, random_range(4, 300), random_eta(), far_phi(sector), gen.pv_z, random_charge(), 4);
      others--;
    }
    int pt = n == 31 ? random_range(1500, 4000) : random_range(4, 1200);
    add_object(KIND_TRACK, pt, eta_in_row(row), core_phi(sector), gen.pv_z, random_charge(), 4);
    if (n == 31) gen.target_index[KIND_TRACK] = gen.lists[KIND_TRACK].count - 1;
  }
  while (others-- > 0) add_object(KIND_TRACK, random_range(4, 300), random_eta(), far_phi(sector), gen.pv_z, random_charge(), 4);

  // Calorimeter objects below the largest track
  for (int n = 0; n < 10; n++) add_cluster(KIND_HAD, random_range(4, 1000), random_eta(), random_phi());
  for (int n = 0; n < 5; n++) add_cluster(KIND_EM, random_range(4, 1000), random_eta(), random_phi());
}

static void generate_last_neutral(void) {
  int sector = next_sector();
  int row = gen.large ? random_range(0, 2) : 0;

  gen.info_target_region = 3 * row + sector;
  for (int n = 0; n < 24; n++) {
    int et = n == 23 ? random_range(2000, 3000) : random_range(4, 1500);
    add_cluster(KIND_HAD, et, eta_in_row(row), core_phi(sector));
  }
  for (int n = 0; n < 12; n++) {
    int et = n == 11 ? random_range(3500, 5000) : random_range(4, 1500);
    add_cluster(KIND_EM, et, eta_in_row(row), core_phi(sector));
    if (n == 11) gen.target_index[KIND_EM] = gen.lists[KIND_EM].count - 1;
  }
  // A few objects elsewhere, outside the extended area of the target
  for (int n = 0; n < 6; n++) add_cluster(KIND_HAD, random_range(4, 800), random_eta(), far_phi(sector));
  for (int n = 0; n < 3; n++) add_cluster(KIND_EM, random_range(4, 800), random_eta(), far_phi(sector));
}

// Full load: each region gets its hadronic clusters in its core, each cluster has a track
// close by, and the remaining track words carry tracks spread over the whole acceptance. Both
// lists are shuffled afterwards, so the regions' clusters are interleaved on the links.
static void generate_full_load(void) {
  int regions = gen.large ? 9 : 3;
  int per_region = setting("load_had_per_region");
  int track_words = kind_links(KIND_TRACK) * BPF_GEN_ROWS;

  for (int region = 0; region < regions; region++) {
    for (int n = 0; n < per_region; n++) {
      int eta = eta_in_row(region / 3);
      int phi = core_phi(region % 3);
      add_cluster(KIND_HAD, random_range(8, 800), eta, phi);
      if (gen.lists[KIND_TRACK].count < track_words) {
        add_track(random_range(4, 500), eta + random_range(-20, 20), phi + random_range(-20, 20),
                  gen.pv_z + random_range(-6, 6));
      }
    }
  }
  while (gen.lists[KIND_TRACK].count < track_words) {
    int z0 = chance(50) ? gen.pv_z + random_range(-6, 6) : (int)lround(setting("pu_sigma") * gaussian());
    add_track(random_range(4, 300), random_eta(), random_phi(), z0);
  }
}

// Tracks far enough from the primary vertex that the pile-up cut removes them
static int far_z(void) {
  int offset = random_range(48, 400);
  return gen.pv_z > 0 ? gen.pv_z - offset : gen.pv_z + offset;
}

// Full stores: every region gets as many core objects of each kind as its store holds. Core
// copies near an edge also reach a neighbour, where they are stored as halo copies and evicted
// again, so most regions overflow.
static void generate_full_stores(void) {
  static const int capacity[KINDS] = {32, 24, 12, 4};
  int regions = gen.large ? 9 : 3;

  for (int region = 0; region < regions; region++) {
    for (int kind = 0; kind < KINDS; kind++) {
      for (int n = 0; n < capacity[kind]; n++) {
        int eta = eta_in_row(region / 3);
        int phi = core_phi(region % 3);
        if (kind == KIND_TRACK) {
          int z0 = chance(75) ? gen.pv_z + random_range(-6, 6) : far_z();
          add_object(KIND_TRACK, random_range(4, 600), eta, phi, z0, random_charge(),
                     random_range(1, 7));
        } else if (kind == KIND_MUON) {
          add_muon(random_range(4, 400), eta, phi, random_charge());
        } else {
          add_cluster(kind, random_range(8, 1200), eta, phi);
        }
      }
    }
  }
}

// Rank edge: a full track store in every region and nothing else. The kept count steps through
// edge_kept - 1, edge_kept and edge_kept + 1 from one event to the next. Kept tracks sit at the
// vertex and take eight pT values, so the last output ranks are decided by ties. The others have
// quality 0, which keeps them out of the vertex, and are far from it.
static void generate_rank_edge(void) {
  int regions = gen.large ? 9 : 3;
  int kept = clamp(setting("edge_kept") + gen.edge_turn++ % 3 - 1, 0, 32 * regions);
  int kept_in[9];

  for (int region = 0; region < regions; region++) kept_in[region] = kept / regions;
  for (int extra = kept % regions; extra > 0; extra--) {
    int region;
    do {
      region = random_range(0, regions - 1);
    } while (kept_in[region] >= 32 || kept_in[region] > kept / regions);
    kept_in[region]++;
  }

  for (int region = 0; region < regions; region++) {
    for (int n = 0; n < 32; n++) {
      int eta = eta_in_row(region / 3);
      int phi = core_phi(region % 3);
      if (n < kept_in[region]) {
        add_object(KIND_TRACK, 8 + 8 * random_range(0, 7), eta, phi,
                   gen.pv_z + random_range(-3, 3), random_charge(), random_range(1, 7));
      } else {
        add_object(KIND_TRACK, random_range(4, 600), eta, phi, far_z(), random_charge(), 0);
      }
    }
  }
}

// Busy regions: ten tracks at the vertex in the core of every region, with pT from 2000 up in
// steps of 40 and each region 4 higher than the one before, so that between two ranks of one
// region there is always a candidate of another. They go first on the links, where nothing drops
// them, and the physics event follows.
static void generate_busy_regions(void) {
  int regions = gen.large ? 9 : 3;
  for (int n = 0; n < 10; n++) {
    for (int region = 0; region < regions; region++) {
      add_object(KIND_TRACK, 2000 + 40 * n + 4 * region + random_range(0, 3),
                 eta_in_row(region / 3), core_phi(region % 3), gen.pv_z + random_range(-1, 1),
                 random_charge(), random_range(1, 7));
    }
  }
}

// Alpha of one neutral from its neighbours, following the weighting steps, to steer the inputs

static void build_tables(void) {
  for (uint32_t n = 0; n < 256; n++) {
    uint32_t c = n;
    for (int k = 0; k < 8; k++) c = (c & 1) ? 0xEDB88320u ^ (c >> 1) : c >> 1;
    gen.crc_table[n] = c;
  }
  for (int i = 0; i < 64; i++) {
    double n = 8192.0 + 128.0 * i;
    double chord = 134217728.0 * pow(1.0 / sqrt(n) - 1.0 / sqrt(n + 128.0), 2);
    gen.inverse_table[i] = (uint32_t)floor(134217728.0 / n - chord / 2.0);
    gen.slope_table[i] = (uint32_t)lround(134217728.0 / n - 134217728.0 / (n + 128.0));
  }
  for (int i = 0; i <= 256; i++) gen.log_table[i] = (int32_t)lround(log(1.0 + i / 256.0) * 65536.0);
}

static int bit_length(uint64_t value) {
  int n = 0;
  while (value) {
    n++;
    value >>= 1;
  }
  return n;
}

static uint64_t pu_term(int pt, int dr2) {
  uint64_t p = pt > 4095 ? 4095 : (uint64_t)pt;
  if (p == 0) return 0;
  uint64_t square = p * p;
  int c = bit_length(square);
  uint64_t r = ((square << 14) + (1ull << c)) >> (c + 1);
  uint64_t d = dr2 < 16 ? 16 : (uint64_t)dr2;
  int b = bit_length(d);
  uint64_t m = d << (14 - b);
  int i = (int)((m >> 7) & 63);
  uint64_t g = m & 127;
  uint64_t v = gen.inverse_table[i] - ((gen.slope_table[i] * g) >> 7);
  return ((r * v) >> 10) << (c - b + 15);
}

static int64_t pu_alpha(uint64_t sum) {
  int e = bit_length(sum) - 1;
  uint64_t x = e >= 16 ? (sum >> (e - 16)) & 0xFFFF : (sum << (16 - e)) & 0xFFFF;
  int i = (int)(x >> 8);
  int64_t g = (int64_t)(x & 255);
  return (int64_t)(e - 31) * 45426 + gen.log_table[i] +
         (((int64_t)(gen.log_table[i + 1] - gen.log_table[i]) * g) >> 8);
}

static int random_offset(int *deta, int *dphi) {
  // Neighbour inside dR < 0.4, but beyond every link limit so that it links to nothing
  for (;;) {
    *deta = random_range(-91, 91);
    *dphi = random_range(-91, 91);
    int d = *deta * *deta + *dphi * *dphi;
    if (d > 900 && d <= 8403) return d;
  }
}

// Finds two neighbours (coarse and fine) whose alpha is median + delta; returns 1 on success
static int steer_alpha(int64_t target, int *pt, int *deta, int *dphi) {
  for (int attempt = 0; attempt < 400; attempt++) {
    int d0 = random_offset(&deta[0], &dphi[0]);
    int d1 = random_offset(&deta[1], &dphi[1]);
    if (deta[0] == deta[1] && dphi[0] == dphi[1]) continue;

    // Largest coarse pT whose alpha with the smallest fine term stays at or below the target
    int lo = 1;
    int hi = 4095;
    while (lo < hi) {
      int mid = (lo + hi + 1) / 2;
      if (pu_alpha(pu_term(mid, d0) + pu_term(1, d1)) <= target) lo = mid;
      else hi = mid - 1;
    }
    if (pu_alpha(pu_term(lo, d0) + pu_term(1, d1)) > target) continue;
    for (int p1 = 1; p1 <= 400; p1++) {
      int64_t a = pu_alpha(pu_term(lo, d0) + pu_term(p1, d1));
      if (a == target) {
        pt[0] = lo;
        pt[1] = p1;
        return 1;
      }
      if (a > target) break;
    }
  }
  return 0;
}

static int median_of_bin(int bin) {
  char name[16];
  snprintf(name, sizeof name, "median%d", bin);
  int value = setting(name) & 0xFFFFFF;
  return value & 0x800000 ? value - 0x1000000 : value;
}

static void generate_alpha(void) {
  static const int etas[] = {-900, -700, -500, -300, -100, 100, 300, 500, 700, 900};
  static const int phis[] = {-700, -500, -300, -100, 100, 300, 500};
  static const int deltas[] = {0, 0, 0, 1, -1, 2, -2, 3, 1000, -1000, 3000};
  int used[10][7];
  memset(used, 0, sizeof used);

  int neutrals = gen.large ? 14 : 12;
  for (int n = 0; n < neutrals; n++) {
    int ei;
    int pi;
    do {
      ei = random_range(0, 9);
      pi = random_range(0, 6);
    } while (used[ei][pi]);
    used[ei][pi] = 1;

    int eta = etas[ei] + random_range(-5, 5);
    int phi = phis[pi] + random_range(-5, 5);
    int bin = abs(eta) >> 7;
    if (bin > 7) bin = 7;
    int delta = deltas[random_range(0, (int)(sizeof deltas / sizeof deltas[0]) - 1)];
    int pt[2];
    int deta[2];
    int dphi[2];
    if (!steer_alpha((int64_t)median_of_bin(bin) + delta, pt, deta, dphi)) continue;
    if (delta >= -2 && delta <= 2) gen.info_alpha_hits++;

    add_cluster(n % 3 == 2 ? KIND_EM : KIND_HAD, random_range(200, 4000), eta, phi);
    for (int k = 0; k < 2; k++) {
      add_object(KIND_TRACK, pt[k], eta + deta[k], phi + dphi[k], gen.pv_z, random_charge(), 6);
    }
  }
}

static void generate_ties(void) {
  int z = gen.pv_z;

  // Equal pT in every region and within one region
  for (int sector = 0; sector < 3; sector++) {
    for (int n = 0; n < 3; n++) {
      add_object(KIND_TRACK, 200, random_range(-400, -200), sector_centre(sector) - 150 + 100 * n, z, 1, 5);
    }
  }

  // A track between two clusters at equal distance, the later position first in phi
  int eta = random_range(0, 150);
  int phi = random_range(-60, 60);
  add_object(KIND_TRACK, 60, eta, phi, z, 0, 5);
  add_cluster(KIND_HAD, 90, eta, phi + 10);
  add_cluster(KIND_HAD, 90, eta + 6, phi - 8);

  // An EM cluster at equal distance from two tracks
  eta = random_range(250, 350);
  phi = random_range(-60, 60);
  add_object(KIND_TRACK, 50, eta, phi - 6, z, 1, 5);
  add_object(KIND_TRACK, 50, eta, phi + 6, z, 0, 5);
  add_cluster(KIND_EM, 48, eta, phi);

  // An electron with two EM clusters at equal distance
  eta = random_range(450, 550);
  phi = random_range(-600, -400);
  add_object(KIND_TRACK, 80, eta, phi, z, 1, 5);
  add_cluster(KIND_EM, 40, eta + 5, phi);
  add_cluster(KIND_EM, 40, eta - 3, phi + 4);

  // A muon at equal distance from two tracks
  eta = random_range(450, 550);
  phi = random_range(400, 600);
  add_object(KIND_TRACK, 70, eta, phi - 7, z, 1, 5);
  add_object(KIND_TRACK, 70, eta, phi + 7, z, 0, 5);
  add_muon(70, eta, phi, 1);

  // Equal photons in two regions, and equal neutral hadrons
  add_cluster(KIND_EM, 150, 0, -480);
  add_cluster(KIND_EM, 150, 0, 480);
  add_cluster(KIND_HAD, 150, 50, 0);
  add_cluster(KIND_HAD, 150, 50, 480 + 100);

  // Two vertex windows of equal weight; the lower one wins
  int z_low = -300 + random_range(0, 20);
  int z_high = 200 + random_range(0, 20);
  for (int n = 0; n < 4; n++) {
    add_object(KIND_TRACK, 30, random_range(-600, 600), random_phi(), z_low, 1, 6);
    add_object(KIND_TRACK, 30, random_range(-600, 600), random_phi(), z_high, 0, 6);
  }
}

// Packing

static uint64_t field(int value, int width, int low) {
  return ((uint64_t)value & ((1ull << width) - 1)) << low;
}

static uint64_t pack(const object_t *o) {
  uint64_t word = 1ull << 63;
  word |= field(o->pt, 16, 47) | field(o->eta, 11, 36) | field(o->phi, 11, 25);
  switch (o->kind) {
    case KIND_TRACK:
      word |= field(o->z0, 10, 15) | field(o->charge, 1, 14) | field(o->quality, 3, 11);

      // The noise is drawn even when d0 takes its bits, to keep the main stream in step
      if (setting("reserved_noise")) {
        uint64_t noise = next_random() & 0x7FF;
        if (!displaced_on()) word |= noise;
      }
      if (displaced_on()) word |= field(o->d0, 11, 0);
      break;
    case KIND_MUON:
      word |= field(o->charge, 1, 24) | field(o->quality, 4, 20);
      if (setting("reserved_noise")) word |= next_random() & 0xFFFFF;
      break;
    default:
      if (setting("reserved_noise")) word |= next_random() & 0x1FFFFFF;
      break;
  }
  return word;
}

static uint64_t null_word(void) {
  return setting("null_noise") ? next_random() & ~(1ull << 63) : 0;
}

// Physics lists are shuffled; directed lists keep their order, which is their input position order
static void shuffle(object_list_t *list) {
  for (int i = list->count - 1; i > 0; i--) {
    int j = random_range(0, i);
    object_t t = list->items[i];
    list->items[i] = list->items[j];
    list->items[j] = t;
  }
}

// Shuffles entries first to end - 1 only
static void shuffle_part(object_list_t *list, int first, int end) {
  for (int i = end - 1; i > first; i--) {
    int j = random_range(first, i);
    object_t t = list->items[i];
    list->items[i] = list->items[j];
    list->items[j] = t;
  }
}

static int place(unsigned long long *payload, int gaps) {
  int placed = 0;
  for (int i = 0; i < BPF_GEN_ROWS * BPF_GEN_LINKS; i++) payload[i] = null_word();

  for (int kind = 0; kind < KINDS; kind++) {
    object_list_t *list = &gen.lists[kind];
    int links = kind_links(kind);
    int capacity = links * BPF_GEN_ROWS;
    int position = 0;
    for (int i = 0; i < list->count; i++) {
      if (gaps) {
        while (position < capacity && chance(setting("gap_pct"))) position++;
      }
      if (position >= capacity) {
        gen.info_dropped++;
        continue;
      }
      object_t *o = &list->items[i];
      if (kind != KIND_TRACK && kind != KIND_MUON) o->z0 = 0;
      int row = position / links;
      int link = first_link(kind) + position % links;
      payload[row * BPF_GEN_LINKS + link] = pack(o);
      if (gen.target_index[kind] == i) {
        gen.info_target_row = row;
        gen.info_target_link = link;
      }
      position++;
      placed++;
    }
  }
  return placed;
}

// Phi encoded outside -720 to 719 for a few objects of a physics event
static void move_phi_outside(void) {
  for (int kind = 0; kind < KINDS; kind++) {
    object_list_t *list = &gen.lists[kind];
    for (int i = 0; i < list->count; i++) {
      if (!chance(setting("phi_outside_pct"))) continue;
      object_t *o = &list->items[i];
      if (o->phi >= 417) o->phi -= 1440;
      else if (o->phi < -416) o->phi += 1440;
    }
  }
}

// Interface

void bpf_gen_init(int large, int seed) {
  memset(&gen, 0, sizeof gen);
  gen.large = large;
  gen.state = 0x5EED0000ull + (uint64_t)(unsigned)seed * 0x100000001B3ull;
  gen.displaced_state = 0xD0D00000ull + (uint64_t)(unsigned)seed * 0x9E3779B97F4A7C15ull;
  build_tables();
}

int bpf_gen_event(int mode, unsigned long long *payload) {
  for (int kind = 0; kind < KINDS; kind++) {
    gen.lists[kind].count = 0;
    gen.target_index[kind] = -1;
  }
  gen.info_dropped = 0;
  gen.info_target_region = -1;
  gen.info_target_row = -1;
  gen.info_target_link = -1;
  gen.info_alpha_hits = 0;
  gen.info_displaced_tracks = 0;
  gen.pv_z = clamp((int)lround(setting("pv_sigma") * gaussian()), -400, 400);

  int gaps = 0;
  switch (mode) {
    case BPF_GEN_PHYSICS:
    case BPF_GEN_NO_TRACKS:
      generate_physics(mode == BPF_GEN_PHYSICS);
      move_phi_outside();
      for (int kind = 0; kind < KINDS; kind++) shuffle(&gen.lists[kind]);
      gaps = 1;
      break;
    case BPF_GEN_BUSY_REGIONS: {
      generate_busy_regions();
      int directed = gen.lists[KIND_TRACK].count;
      generate_physics(1);
      move_phi_outside();
      shuffle_part(&gen.lists[KIND_TRACK], 0, directed);
      shuffle_part(&gen.lists[KIND_TRACK], directed, gen.lists[KIND_TRACK].count);
      for (int kind = KIND_HAD; kind < KINDS; kind++) shuffle(&gen.lists[kind]);
      gaps = 1;
      break;
    }
    case BPF_GEN_EMPTY: break;
    case BPF_GEN_EDGES: generate_edges(); break;
    case BPF_GEN_FULL_REGION: generate_full_region(); break;
    case BPF_GEN_LAST_TRACK: generate_last_track(); break;
    case BPF_GEN_LAST_NEUTRAL: generate_last_neutral(); break;
    case BPF_GEN_ALPHA: generate_alpha(); break;
    case BPF_GEN_TIES: generate_ties(); break;
    case BPF_GEN_FULL_LOAD:
      generate_full_load();
      shuffle(&gen.lists[KIND_TRACK]);
      shuffle(&gen.lists[KIND_HAD]);
      break;
    case BPF_GEN_FULL_STORES:
    case BPF_GEN_RANK_EDGE:
      if (mode == BPF_GEN_FULL_STORES) generate_full_stores();
      else generate_rank_edge();
      for (int kind = 0; kind < KINDS; kind++) shuffle(&gen.lists[kind]);
      break;
    default:
      fprintf(stderr, "bpf_gen: unknown mode %d\n", mode);
      abort();
  }
  return place(payload, gaps);
}

int bpf_gen_info(const char *name) {
  if (strcmp(name, "dropped") == 0) return gen.info_dropped;
  if (strcmp(name, "target_region") == 0) return gen.info_target_region;
  if (strcmp(name, "target_row") == 0) return gen.info_target_row;
  if (strcmp(name, "target_link") == 0) return gen.info_target_link;
  if (strcmp(name, "alpha_hits") == 0) return gen.info_alpha_hits;
  if (strcmp(name, "displaced_tracks") == 0) return gen.info_displaced_tracks;
  fprintf(stderr, "bpf_gen: unknown info %s\n", name);
  abort();
}

unsigned int bpf_gen_crc32(const unsigned long long *words, int count) {
  if (!gen.crc_table[1]) build_tables();
  uint32_t crc = 0xFFFFFFFFu;
  for (int w = 0; w < count; w++) {
    for (int b = 0; b < 8; b++) {
      uint8_t byte = (uint8_t)(words[w] >> (8 * b));
      crc = gen.crc_table[(crc ^ byte) & 0xFF] ^ (crc >> 8);
    }
  }
  return ~crc;
}
