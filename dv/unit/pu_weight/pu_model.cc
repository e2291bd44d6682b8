// Pile-up weighting of one region, written from the interface rules, called over DPI

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>

enum { NUM_TRACKS = 32, NUM_NEUTRALS = 36, NUM_BINS = 8 };

enum {
  COVER_NEIGHBOUR,
  COVER_DR2_FLOOR,
  COVER_DR2_EXACT_16,
  COVER_DR2_LIMIT,
  COVER_DR2_BEYOND,
  COVER_DPHI_91_SEAM,
  COVER_DPHI_92_SEAM,
  COVER_LENGTH_14,
  COVER_PT_CLAMP,
  COVER_PT_ZERO,
  COVER_P2_EXACT,
  COVER_P2_ROUNDED_UP,
  COVER_SUM_ZERO_NEIGHBOURS,
  COVER_SUM_SMALL,
  COVER_DEV_ZERO,
  COVER_DEV_NEGATIVE,
  COVER_T_SATURATED,
  COVER_PT_MIN_CUT,
  COVER_PT_MIN_EQUAL,
  COVER_WEIGHTED_ZERO,
  COVER_KEPT_HIGH_EDGE,
  COVER_KEPT_LOW_EDGE,
  COVER_BEYOND_HIGH_EDGE,
  COVER_BEYOND_LOW_EDGE,
  COVER_VERTEX_INVALID,
  COVER_HALO_NEIGHBOUR,
  COVER_DISP_KEPT_OUTSIDE_PROMPT,
  COVER_DISP_REMOVED_INSIDE_PROMPT,
  COVER_DISP_HIGH_EDGE,
  COVER_DISP_BEYOND_HIGH_EDGE,
  COVER_DISP_LOW_EDGE_FRAC0,
  COVER_DISP_BEYOND_LOW_EDGE_FRAC0,
  COVER_DISP_LOW_EDGE_FRAC1,
  COVER_DISP_BEYOND_LOW_EDGE_FRAC1,
  COVER_DISP_VERTEX_INVALID,
  COVER_DISP_HADRON,
  COVER_DISP_ELECTRON,
  COVER_DISP_MUON,
  COVER_DISP_MASKED_KEPT,
  COVER_DISP_MASKED_PROMPT_WINDOW,
  COVER_ITEMS
};

typedef struct {
  int valid, core, pid, pt, eta, phi, z0, charge, displaced;
} track_t;

typedef struct {
  int valid, pid, pt, eta, phi;
} neutral_t;

static track_t tracks[NUM_TRACKS];
static neutral_t neutrals[NUM_NEUTRALS];
static int vertex_valid, vertex_z, vertex_frac;
static int zcut, disp_zcut, pt_min;
static int64_t medians[NUM_BINS];
static int64_t invrms[NUM_BINS];

static int64_t table_t[64], table_k[64], table_g[257], table_e[257];
static int tables_ready;

// Results of the last run
static uint64_t cand_words[NUM_TRACKS + NUM_NEUTRALS];
static int weights[NUM_NEUTRALS];
static int64_t alphas[NUM_NEUTRALS];
static int has_alpha[NUM_NEUTRALS];
static double references[NUM_NEUTRALS];
static long long coverage[COVER_ITEMS];

static int64_t round_checked(double value, const char* name, int index) {
  double fraction = value - floor(value);
  if (fabs(fraction - 0.5) <= 1e-6) {
    fprintf(stderr, "FAIL pu_model: %s[%d] is too close to a rounding tie\n", name, index);
    exit(1);
  }
  return (int64_t)floor(value + 0.5);
}

static int64_t floor_checked(double value, const char* name, int index) {
  if (fabs(value - floor(value + 0.5)) <= 1e-6) {
    fprintf(stderr, "FAIL pu_model: %s[%d] is too close to an integer\n", name, index);
    exit(1);
  }
  return (int64_t)floor(value);
}

static void build_tables(void) {
  for (int i = 0; i < 64; i++) {
    double n = 8192.0 + 128.0 * i;
    double chord = 134217728.0 * pow(1.0 / sqrt(n) - 1.0 / sqrt(n + 128.0), 2.0);
    table_t[i] = floor_checked(134217728.0 / n - chord / 2.0, "T", i);
    table_k[i] = round_checked(134217728.0 / n - 134217728.0 / (n + 128.0), "K", i);
  }
  for (int i = 0; i <= 256; i++) {
    table_g[i] = round_checked(log(1.0 + i / 256.0) * 65536.0, "G", i);
    table_e[i] = round_checked(erf(i / 64.0 / sqrt(2.0)) * 65536.0, "E", i);
  }
  tables_ready = 1;
}

static int wrap_phi(int value) {
  if (value >= 720) return value - 1440;
  if (value < -720) return value + 1440;
  return value;
}

static int bit_length(int64_t value) {
  int length = 0;
  while (value > 0) {
    length++;
    value >>= 1;
  }
  return length;
}

static int in_window(const track_t* track, int cut) {
  return vertex_z + vertex_frac - cut <= track->z0 && track->z0 <= vertex_z + cut;
}

// Displaced tracks have their own z0 cut
static int track_kept(const track_t* track) {
  if (!vertex_valid || !track->valid) return 0;
  return in_window(track, track->displaced ? disp_zcut : zcut);
}

static uint64_t pack(int valid, int pt, int eta, int phi, int pid, int z0, int weight, int charge,
                     int displaced) {
  if (!valid) return 0;
  uint64_t word = 0;
  word |= UINT64_C(1) << 63;
  word |= (uint64_t)(pt & 0xFFFF) << 47;
  word |= (uint64_t)(eta & 0x7FF) << 36;
  word |= (uint64_t)(phi & 0x7FF) << 25;
  word |= (uint64_t)(pid & 0x7) << 22;
  word |= (uint64_t)(z0 & 0x3FF) << 12;
  word |= (uint64_t)(weight & 0x1FF) << 3;
  word |= (uint64_t)(charge & 1) << 2;
  word |= (uint64_t)(displaced & 1) << 1;
  return word;
}

// Weight of one neutral by the fixed-point steps, plus the double-precision reference
static int neutral_weight(int n) {
  const neutral_t* neutral = &neutrals[n];
  uint64_t sum = 0;
  double exact_sum = 0.0;
  int neighbours = 0;

  has_alpha[n] = 0;
  references[n] = 1.0;
  if (!vertex_valid) return 256;

  for (int j = 0; j < NUM_TRACKS; j++) {
    const track_t* track = &tracks[j];

    // A displaced track is never a neighbour. Count the ones that would be, kept or in the
    // prompt window, for coverage.
    if (track->displaced) {
      if (!track->valid || !neutral->valid) continue;
      int deta = neutral->eta - track->eta;
      int dphi = wrap_phi(neutral->phi - track->phi);
      if (abs(deta) > 91 || abs(dphi) > 91 || deta * deta + dphi * dphi > 8403) continue;
      if (track_kept(track)) coverage[COVER_DISP_MASKED_KEPT]++;
      else if (in_window(track, zcut)) coverage[COVER_DISP_MASKED_PROMPT_WINDOW]++;
      continue;
    }

    if (!track_kept(track)) continue;
    int deta = neutral->eta - track->eta;
    int raw = neutral->phi - track->phi;
    int dphi = wrap_phi(raw);
    if (abs(deta) > 91 || abs(dphi) > 91) {
      if (abs(deta) <= 91 && abs(dphi) == 92 && raw != dphi) coverage[COVER_DPHI_92_SEAM]++;
      continue;
    }
    int dr2 = deta * deta + dphi * dphi;
    if (dr2 > 8403) {
      coverage[COVER_DR2_BEYOND]++;
      continue;
    }
    if (abs(dphi) == 91 && raw != dphi) coverage[COVER_DPHI_91_SEAM]++;
    if (dr2 == 8402) coverage[COVER_DR2_LIMIT]++;
    if (dr2 < 16) coverage[COVER_DR2_FLOOR]++;
    if (dr2 == 16) coverage[COVER_DR2_EXACT_16]++;
    if (!track->core) coverage[COVER_HALO_NEIGHBOUR]++;
    neighbours++;

    int64_t p = track->pt > 4095 ? 4095 : track->pt;
    if (track->pt > 4095) coverage[COVER_PT_CLAMP]++;
    int64_t p2 = p * p;
    int64_t d = dr2 < 16 ? 16 : dr2;
    int b = bit_length(d);
    if (b == 14) coverage[COVER_LENGTH_14]++;
    if (p2 == 0) {
      coverage[COVER_PT_ZERO]++;
    } else {
      int c = bit_length(p2);
      int64_t r = ((p2 << 14) + (INT64_C(1) << c)) >> (c + 1);
      if (c <= 13) coverage[COVER_P2_EXACT]++;
      if (r != (p2 << 13) >> c) coverage[COVER_P2_ROUNDED_UP]++;
      int64_t m = d << (14 - b);
      int i = (int)((m >> 7) & 63);
      int64_t g = m & 127;
      int64_t v = table_t[i] - ((table_k[i] * g) >> 7);
      if (r < 4096 || r > 8191 || v < 8193 || v > 16383) {
        fprintf(stderr, "FAIL pu_model: R = %lld or V = %lld out of range\n", (long long)r,
                (long long)v);
        exit(1);
      }
      sum += (uint64_t)((r * v) >> 10) << (c - b + 15);
    }
    exact_sum += (double)p2 / (double)d;
  }
  if (neighbours) coverage[COVER_NEIGHBOUR]++;

  if (sum == 0) {
    if (neighbours) coverage[COVER_SUM_ZERO_NEIGHBOURS]++;
    references[n] = 0.0;
    return 0;
  }

  int e = 63;
  while (!((sum >> e) & 1)) e--;
  if (e <= 17) coverage[COVER_SUM_SMALL]++;
  int64_t x = e >= 16 ? (int64_t)((sum >> (e - 16)) & 0xFFFF) : (int64_t)((sum << (16 - e)) & 0xFFFF);
  int gi = (int)(x >> 8);
  int64_t gf = x & 255;
  int64_t alpha =
      (int64_t)(e - 31) * 45426 + table_g[gi] + (((table_g[gi + 1] - table_g[gi]) * gf) >> 8);
  alphas[n] = alpha;
  has_alpha[n] = 1;

  int magnitude = abs(neutral->eta);
  int bin = (magnitude >> 7) > 7 ? 7 : (magnitude >> 7);
  int64_t deviation = alpha - medians[bin];

  double t_exact = (log(exact_sum) - (double)medians[bin] / 65536.0) * (double)invrms[bin] / 16384.0;
  references[n] = t_exact <= 0.0 ? 0.0 : erf(t_exact / sqrt(2.0));

  if (deviation <= 0) {
    coverage[deviation == 0 ? COVER_DEV_ZERO : COVER_DEV_NEGATIVE]++;
    return 0;
  }
  int64_t t = deviation * invrms[bin];
  int64_t ti = t >> 24;
  int64_t tf = (t >> 16) & 255;
  if (ti >= 256) {
    coverage[COVER_T_SATURATED]++;
    return 256;
  }
  int64_t q = table_e[ti] + (((table_e[ti + 1] - table_e[ti]) * tf) >> 8);
  return (int)((q + 128) >> 8);
}

extern "C" {

// A track is prompt until pum_set_displaced marks it
void pum_set_track(int slot, int valid, int core, int pid, int pt, int eta, int phi, int z0,
                   int charge) {
  tracks[slot] = track_t{valid, core, pid, pt, eta, phi, z0, charge, 0};
}

void pum_set_displaced(int slot, int displaced) { tracks[slot].displaced = displaced != 0; }

void pum_set_neutral(int index, int valid, int pid, int pt, int eta, int phi) {
  neutrals[index] = neutral_t{valid, pid, pt, eta, phi};
}

void pum_set_vertex(int valid, int z, int frac) {
  vertex_valid = valid;
  vertex_z = z;
  vertex_frac = frac;
}

void pum_set_config(int z_cut, int neutral_pt_min) {
  zcut = z_cut;
  pt_min = neutral_pt_min;
}

void pum_set_disp_zcut(int z_cut) { disp_zcut = z_cut; }

void pum_set_bin(int bin, int median, int inverse_rms) {
  medians[bin] = median;
  invrms[bin] = inverse_rms;
}

void pum_run(void) {
  if (!tables_ready) build_tables();
  if (!vertex_valid) coverage[COVER_VERTEX_INVALID]++;

  for (int s = 0; s < NUM_TRACKS; s++) {
    const track_t* track = &tracks[s];
    int candidate = track->core && track_kept(track);
    if (vertex_valid && track->valid && track->core && !track->displaced) {
      if (track->z0 == vertex_z + zcut) coverage[COVER_KEPT_HIGH_EDGE]++;
      if (track->z0 == vertex_z + vertex_frac - zcut) coverage[COVER_KEPT_LOW_EDGE]++;
      if (track->z0 == vertex_z + zcut + 1) coverage[COVER_BEYOND_HIGH_EDGE]++;
      if (track->z0 == vertex_z + vertex_frac - zcut - 1) coverage[COVER_BEYOND_LOW_EDGE]++;
    }
    if (track->valid && track->core && track->displaced) {
      if (!vertex_valid) {
        coverage[COVER_DISP_VERTEX_INVALID]++;
      } else {
        int low = vertex_z + vertex_frac - disp_zcut;
        if (candidate && !in_window(track, zcut)) coverage[COVER_DISP_KEPT_OUTSIDE_PROMPT]++;
        if (!candidate && in_window(track, zcut)) coverage[COVER_DISP_REMOVED_INSIDE_PROMPT]++;
        if (track->z0 == vertex_z + disp_zcut) coverage[COVER_DISP_HIGH_EDGE]++;
        if (track->z0 == vertex_z + disp_zcut + 1) coverage[COVER_DISP_BEYOND_HIGH_EDGE]++;
        if (track->z0 == low) {
          coverage[vertex_frac ? COVER_DISP_LOW_EDGE_FRAC1 : COVER_DISP_LOW_EDGE_FRAC0]++;
        }
        if (track->z0 == low - 1) {
          coverage[vertex_frac ? COVER_DISP_BEYOND_LOW_EDGE_FRAC1
                               : COVER_DISP_BEYOND_LOW_EDGE_FRAC0]++;
        }
      }
      if (candidate) {
        if (track->pid == 1) coverage[COVER_DISP_HADRON]++;
        if (track->pid == 2) coverage[COVER_DISP_ELECTRON]++;
        if (track->pid == 3) coverage[COVER_DISP_MUON]++;
      }
    }
    cand_words[s] = pack(candidate, track->pt, track->eta, track->phi, track->pid, track->z0, 256,
                         track->charge, track->displaced);
  }

  for (int n = 0; n < NUM_NEUTRALS; n++) {
    const neutral_t* neutral = &neutrals[n];
    int weight = neutral_weight(n);
    int weighted = (int)(((int64_t)neutral->pt * weight) >> 8);
    int keep = neutral->valid && weighted != 0 && weighted >= pt_min;
    if (neutral->valid && weighted == 0) coverage[COVER_WEIGHTED_ZERO]++;
    if (neutral->valid && weighted != 0 && weighted < pt_min) coverage[COVER_PT_MIN_CUT]++;
    if (neutral->valid && weighted != 0 && weighted == pt_min) coverage[COVER_PT_MIN_EQUAL]++;
    weights[n] = weight;
    cand_words[NUM_TRACKS + n] =
        pack(keep, weighted, neutral->eta, neutral->phi, neutral->pid, 0, weight, 0, 0);
  }
}

uint64_t pum_cand(int index) { return cand_words[index]; }

int pum_weight(int index) { return weights[index]; }

// Alpha of a neutral in 2^-16 units, or a huge negative value when it has no alpha
long long pum_alpha(int index) { return has_alpha[index] ? alphas[index] : INT64_MIN / 2; }

double pum_reference(int index) { return references[index]; }

int pum_cover_items(void) { return COVER_ITEMS; }

long long pum_coverage(int item) { return coverage[item]; }

const char* pum_cover_name(int item) {
  static const char* names[COVER_ITEMS] = {
      "neighbour",          "dr2 below 16",       "dr2 = 16",          "dr2 = 8402 (limit)",
      "dr2 beyond 8403",    "|dphi| = 91 seam",   "|dphi| = 92 seam",  "d bit length 14",
      "pt above 4095",      "pt 0 neighbour",     "P2 below 2^13",     "R rounded up",
      "S = 0, neighbours",  "S with e <= 17",     "D = 0",             "D < 0",
      "t >= 4",             "pt min cut",         "weighted pt = min", "weighted pt zero",
      "z0 = z + zcut",      "z0 = z + f - zcut",  "z0 = z + zcut + 1", "z0 = z + f - zcut - 1",
      "vertex invalid",     "halo neighbour",
      "displaced kept outside PU_ZCUT",       "displaced removed inside PU_ZCUT",
      "displaced z0 = z + dcut",              "displaced z0 = z + dcut + 1",
      "displaced z0 = z - dcut",              "displaced z0 = z - dcut - 1",
      "displaced z0 = z + 1 - dcut",          "displaced z0 = z - dcut (f 1)",
      "displaced, vertex invalid",            "displaced hadron kept",
      "displaced electron kept",              "displaced muon kept",
      "displaced kept next to a neutral",     "displaced in PU_ZCUT next to a neutral"};
  return names[item];
}

}  // extern "C"
