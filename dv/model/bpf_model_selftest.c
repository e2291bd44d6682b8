// Hand-worked checks of the reference model
#include <math.h>
#include <stdio.h>
#include <string.h>

#include "bpf_model.h"

static int failures;
static int checks;

static void check(const char *name, int ok) {
  checks++;
  if (!ok) {
    failures++;
    printf("FAIL model_selftest %s\n", name);
  }
}

static void check_value(const char *name, unsigned long long got, unsigned long long expected) {
  checks++;
  if (got != expected) {
    failures++;
    printf("FAIL model_selftest %s: got 0x%llx, expected 0x%llx\n", name, got, expected);
  }
}

// Bitwise CRC-32, kept apart from the table-driven one in the model
static unsigned bitwise_crc(const unsigned long long *words, int count) {
  unsigned crc = 0xFFFFFFFFu;
  for (int w = 0; w < count; w++) {
    for (int byte = 0; byte < 8; byte++) {
      crc ^= (unsigned)(words[w] >> (8 * byte)) & 0xFF;
      for (int bit = 0; bit < 8; bit++) crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1)));
    }
  }
  return ~crc;
}

static unsigned long long lcg_state = 12345;
static unsigned long long random64(void) {
  lcg_state = lcg_state * 6364136223846793005ull + 1442695040888963407ull;
  unsigned long long high = lcg_state >> 32;
  lcg_state = lcg_state * 6364136223846793005ull + 1442695040888963407ull;
  return (high << 32) | (lcg_state >> 32);
}

// Object words
static unsigned long long track_word(int pt, int eta, int phi, int z0, int charge, int quality) {
  return 1ull << 63 | (unsigned long long)(pt & 0xFFFF) << 47 |
         (unsigned long long)(eta & 0x7FF) << 36 | (unsigned long long)(phi & 0x7FF) << 25 |
         (unsigned long long)(z0 & 0x3FF) << 15 | (unsigned long long)(charge & 1) << 14 |
         (unsigned long long)(quality & 7) << 11;
}

static unsigned long long calo_word(int et, int eta, int phi) {
  return 1ull << 63 | (unsigned long long)(et & 0xFFFF) << 47 |
         (unsigned long long)(eta & 0x7FF) << 36 | (unsigned long long)(phi & 0x7FF) << 25;
}

static unsigned long long candidate(int pt, int eta, int phi, int id, int z0, int weight,
                                    int charge) {
  return 1ull << 63 | (unsigned long long)(pt & 0xFFFF) << 47 |
         (unsigned long long)(eta & 0x7FF) << 36 | (unsigned long long)(phi & 0x7FF) << 25 |
         (unsigned long long)(id & 7) << 22 | (unsigned long long)(z0 & 0x3FF) << 12 |
         (unsigned long long)(weight & 0x1FF) << 3 | (unsigned long long)(charge & 1) << 2;
}

static void test_crc(void) {
  // Expected values from zlib.crc32 over the little-endian bytes
  unsigned long long zero = 0;
  check_value("crc zero word", bpf_model_crc32(&zero, 1), 0x6522DF69);
  unsigned long long pattern = 0x0123456789ABCDEFull;
  check_value("crc pattern word", bpf_model_crc32(&pattern, 1), 0x443BE247);
  unsigned long long frame[63];
  frame[0] = 0xBC5Aull << 48 | 5ull << 36 | 7ull << 12 | 3ull << 8;
  for (int i = 0; i < 62; i++) frame[1 + i] = 1ull << 63 | (unsigned long long)i;
  check_value("crc frame", bpf_model_crc32(frame, 63), 0xB445D4B4);
  check_value("crc frame bitwise", bitwise_crc(frame, 63), 0xB445D4B4);

  for (int trial = 0; trial < 200; trial++) {
    unsigned long long words[66];
    int count = 1 + (int)(random64() % 66);
    for (int i = 0; i < count; i++) words[i] = random64();
    check("crc random frames", bpf_model_crc32(words, count) == bitwise_crc(words, count));
  }
}

static void test_tables(void) {
  // T[0] is floor(16384 - 0.977 / 2), K[63] is 64.504 rounded
  check_value("T[0]", bpf_model_table(0, 0), 16383);
  check_value("T[1]", bpf_model_table(0, 1), 16131);
  check_value("T[63]", bpf_model_table(0, 63), 8256);
  check_value("K[0]", bpf_model_table(3, 0), 252);
  check_value("K[1]", bpf_model_table(3, 1), 244);
  check_value("K[63]", bpf_model_table(3, 63), 65);
  check_value("G[0]", bpf_model_table(1, 0), 0);
  check_value("G[1]", bpf_model_table(1, 1), 256);
  check_value("G[256]", bpf_model_table(1, 256), 45426);
  check_value("E[0]", bpf_model_table(2, 0), 0);
  check_value("E[1]", bpf_model_table(2, 1), 817);
  check_value("E[256]", bpf_model_table(2, 256), 65532);
  for (int i = 0; i < 63; i++) {
    check("T decreasing", bpf_model_table(0, i) > bpf_model_table(0, i + 1));
    check("K not increasing", bpf_model_table(3, i) >= bpf_model_table(3, i + 1));
  }
  for (int i = 0; i < 256; i++) {
    check("G increasing", bpf_model_table(1, i) < bpf_model_table(1, i + 1));
    check("E not decreasing", bpf_model_table(2, i) <= bpf_model_table(2, i + 1));
  }
}

static unsigned long long pu_term(unsigned pt, unsigned dr2) {
  unsigned long long term = 0;
  bpf_model_pu_terms(1, &pt, &dr2, &term);
  return term;
}

// Pile-up terms of step 2, worked by hand from the tables above
static void test_pu_terms(void) {
  // p 64: P2 = 2^12, c = 13, R = 4096 exact. d 16: b = 5, M = 8192, V = T[0] = 16383.
  // (4096 x 16383) >> 10 = 65532, shifted by 13 - 5 + 15 = 23
  check_value("term exact mantissa", pu_term(64, 16), 65532ull << 23);
  check_value("term dr2 below 16", pu_term(64, 0), 65532ull << 23);

  // p 1: P2 = 1, c = 1, R = (2^14 + 2) >> 2 = 4096, shifted by 1 - 5 + 15 = 11
  check_value("term p 1", pu_term(1, 16), 65532ull << 11);

  // p 3000: P2 = 9000000, c = 24, R = 4394.53 rounded up to 4395. d 100: b = 7, M = 12800,
  // i = 36, g = 0, V = T[36] = 10485. (4395 x 10485) >> 10 = 45001, shifted by 32
  check_value("term mantissa rounded up", pu_term(3000, 100), 45001ull << 32);

  // p 91: P2 = 8281, c = 14, R = 4140.5 rounded half up to 4141. d 8403: b = 14, M = 8403,
  // i = 1, g = 83, V = 16131 - ((244 x 83) >> 7) = 15973. (4141 x 15973) >> 10 = 64593,
  // shifted by 15
  check_value("term largest d", pu_term(91, 8403), 64593ull << 15);

  // p clamped to 4095: P2 = 16769025, c = 24, R = 8188.0005 rounded down to 8188, V = 16383.
  // (8188 x 16383) >> 10 = 131000, shifted by 34, the largest term
  check_value("term largest p", pu_term(4095, 16), 131000ull << 34);
  check_value("term p clamped", pu_term(5000, 16), 131000ull << 34);

  // d 8191: b = 13, M = 16382, i = 63, g = 126, V = 8256 - ((65 x 126) >> 7) = 8193, the
  // smallest inverse. (4096 x 8193) >> 10 = 32772, shifted by 15
  check_value("term smallest inverse", pu_term(64, 8191), 32772ull << 15);

  // p 3: R = 9 << 9 = 4608. d 17: M = 8704, i = 4, g = 0, V = T[4] = 15419.
  // (4608 x 15419) >> 10 = 69385, shifted by 14
  check_value("term small p", pu_term(3, 17), 69385ull << 14);

  check_value("term p 0", pu_term(0, 16), 0);
  check_value("term p 0 far", pu_term(0, 8403), 0);
}

// Pile-up weight: one neighbour at dr2 16 with pT 64 gives S = 65532 << 23, so e = 38,
// x = 65528, i = 255, g = 248 and A = 7 x 45426 + G[255] + (((G[256] - G[255]) x 248) >> 8)
// = 317982 + 45298 + 124 = 363404, where ln(256) x 2^16 is 363408.75.
static void test_weight_case(void) {
  unsigned pt = 64;
  unsigned dr2 = 16;
  long long alpha = 0;
  int weight = bpf_model_pu_weight(1, &pt, &dr2, 0, 0x2000, &alpha);
  check_value("G[255]", bpf_model_table(1, 255), 45298);
  check_value("weight alpha", (unsigned long long)alpha, 363404);
  // D = 363404, t = D x 8192, so ti = 177 and tf = 113. E[177] = 65164 and E[178] = 65181 give
  // q = 65171 and the weight (65171 + 128) >> 8 = 255
  check_value("E[177]", bpf_model_table(2, 177), 65164);
  check_value("E[178]", bpf_model_table(2, 178), 65181);
  check_value("weight interpolated", (unsigned long long)weight, 255);
  check_value("weight zero at median",
              (unsigned long long)bpf_model_pu_weight(1, &pt, &dr2, 363404, 0x2000, NULL), 0);
  check_value("weight without neighbours",
              (unsigned long long)bpf_model_pu_weight(0, &pt, &dr2, -1000000, 0x2000, NULL), 0);
  check_value("weight saturated",
              (unsigned long long)bpf_model_pu_weight(1, &pt, &dr2, 0, 0xFFFF, NULL), 256);

  // A neighbour with p = 0 adds nothing, so S = 0 and the weight is 0 even far above the median
  unsigned zero_pt = 0;
  alpha = 1;
  check_value("weight p 0",
              (unsigned long long)bpf_model_pu_weight(1, &zero_pt, &dr2, -1000000, 0x2000, &alpha),
              0);
  check_value("weight p 0 alpha", (unsigned long long)alpha, 0);
}

// Weight against erf within 1/256 over random neutrals
static void test_weight_bound(void) {
  double worst = 0;
  for (int trial = 0; trial < 20000; trial++) {
    unsigned pt[32];
    unsigned dr2[32];
    int count = 1 + (int)(random64() % 32);
    double sum = 0;
    for (int j = 0; j < count; j++) {
      pt[j] = 1 + (unsigned)(random64() % (trial & 1 ? 400 : 8000));
      dr2[j] = (unsigned)(random64() % 8404);
      double p = pt[j] < 4095 ? pt[j] : 4095;
      double d = dr2[j] < 16 ? 16 : dr2[j];
      sum += p * p / d;
    }
    double alpha = log(sum);
    int median = (int)floor(alpha * 65536) + (int)(random64() % 40001) - 20000;
    unsigned invrms = 1 + (unsigned)(random64() % 0xFFFF);
    int weight = bpf_model_pu_weight(count, pt, dr2, median, invrms, NULL);
    double t = (alpha - median / 65536.0) * invrms / 16384.0;
    double expected = t <= 0 ? 0 : erf(t / sqrt(2.0));
    double error = fabs(weight / 256.0 - expected);
    if (error > worst) worst = error;
  }
  printf("model_selftest weight bound: worst error %.6f (1/256 = %.6f)\n", worst, 1 / 256.0);
  check("weight within 1/256 of erf", worst <= 1 / 256.0);
}

static unsigned long long payload[62 * 16];
static unsigned long long words[132];
static unsigned tag[4];

static void clear_payload(void) { memset(payload, 0, sizeof payload); }

// Small build, muon capacity 4, region 0 (phi -480 is its core, phi -200 its halo and the
// core of region 1). Worked by hand:
//   rows 0-2 halo a, b, c  -> slots 3, 2, 1
//   row 3 core d           -> slot 0
//   row 4 halo e           -> dropped (halo drop 1)
//   rows 5-7 core f, g, h  -> evict c, b, a, take slots 1, 2, 3 (halo drops 2 to 4)
//   row 8 core i           -> truncated
//   row 9 halo j           -> dropped (halo drop 5)
// Region 1 stores a, b, c, e as cores in slots 0 to 3 and truncates j.
static void test_region_slots(void) {
  bpf_model_init(0);
  clear_payload();
  static const int phis[10] = {-200, -200, -200, -480, -200, -480, -480, -480, -480, -200};
  for (int row = 0; row < 10; row++) payload[row * 16 + 5] = calo_word(1 + row, 0, phis[row]);
  unsigned zero_tag[4] = {0, 0, 0, 0};
  bpf_model_event_direct(payload, 0, zero_tag, words);

  unsigned counts[8];
  unsigned stored[4];
  bpf_model_event_region(0, counts, stored);
  check_value("region 0 muon truncations", counts[6], 1);
  check_value("region 0 muon halo drops", counts[7], 5);
  check_value("region 0 muons stored", stored[3], 4);
  bpf_model_event_region(1, counts, stored);
  check_value("region 1 muon truncations", counts[6], 1);
  check_value("region 1 muon halo drops", counts[7], 0);
  bpf_model_event_region(2, counts, stored);
  check_value("region 2 muons stored", stored[3], 0);

  static const int regions[10] = {1, 1, 1, 0, 1, 0, 0, 0, -1, -1};
  static const int slots[10] = {0, 1, 2, 0, 3, 1, 2, 3, -1, -1};
  check_value("region objects", (unsigned long long)bpf_model_event_object_count(), 10);
  for (int o = 0; o < 10; o++) {
    int row, link, region, slot;
    unsigned long long word;
    bpf_model_event_object(o, &row, &link, &word, &region, &slot);
    check("region object order", row == o && link == 5);
    check("region core copy", region == regions[o] && slot == slots[o]);
  }
  check_value("region error word", words[66], 3ull << 48);
  check_value("region no vertex", words[0], 0);
  check_value("region no candidates", words[1], 0);
}

// Large build copies: (eta 50, phi 0) is core in region 4 and halo in region 7, and
// (eta 120, phi 250) is core in region 8 and halo in regions 4, 5 and 7
static void test_large_regions(void) {
  bpf_model_init(1);
  clear_payload();
  payload[0 * 16 + 9] = calo_word(10, 50, 0);
  payload[1 * 16 + 9] = calo_word(10, 120, 250);
  unsigned zero_tag[4] = {0, 0, 0, 0};
  bpf_model_event_direct(payload, 0, zero_tag, words);
  static const unsigned expected[9] = {0, 0, 0, 0, 2, 1, 0, 2, 1};
  for (int region = 0; region < 9; region++) {
    unsigned counts[8];
    unsigned stored[4];
    bpf_model_event_region(region, counts, stored);
    check_value("large region copies", stored[1], expected[region]);
  }
  unsigned et, charged, neutral;
  check("large core slot", bpf_model_event_cluster(4, 0, &et, &charged, &neutral) == 1);
  check("large halo slot", bpf_model_event_cluster(4, 23, &et, &charged, &neutral) == 2);
  int row, link, region, slot;
  unsigned long long word;
  bpf_model_event_object(1, &row, &link, &word, &region, &slot);
  check("large core region", region == 8 && slot == 0);
}

// Phi 1000 wraps to -440 (region 0). Without tracks the vertex is invalid, so the photon keeps
// weight 256 and its full ET.
static void test_wrap_invalid_vertex(void) {
  bpf_model_init(0);
  clear_payload();
  payload[3 * 16 + 4] = calo_word(100, -7, 1000);
  payload[4 * 16 + 4] = calo_word(3, 0, 0);
  unsigned zero_tag[4] = {0, 0, 0, 0};
  bpf_model_event_direct(payload, 0, zero_tag, words);
  check_value("wrapped photon", words[1], candidate(100, -7, -440, 5, 0, 256, 0));
  check_value("photon below minimum removed", words[67], 0);
  check_value("invalid vertex word", words[0], 0);
}

// Vertex floor with negative z: z0 -7, -8 (pT 10) and -3 (pT 11) share bin 63, so SW = 31 and
// SZ = -183, z = floor(-5.90) = -6 with the fraction flag. A truncating divide gives -5.
static void test_vertex_floor(void) {
  bpf_model_init(0);
  clear_payload();
  payload[0 * 16 + 0] = track_word(10, 0, 0, -7, 1, 1);
  payload[0 * 16 + 1] = track_word(10, 0, 0, -8, 1, 1);
  payload[1 * 16 + 0] = track_word(11, 0, 0, -3, 1, 1);
  payload[1 * 16 + 1] = track_word(7, 0, 0, 100, 1, 7);
  payload[2 * 16 + 1] = track_word(300, 0, 0, 200, 1, 0);
  unsigned zero_tag[4] = {0, 0, 0, 0};
  bpf_model_event_direct(payload, 0, zero_tag, words);
  int valid, z, frac;
  long long sum_w, sum_z;
  bpf_model_event_vertex(&valid, &z, &frac, &sum_w, &sum_z);
  check("vertex valid", valid == 1);
  check_value("vertex sum w", (unsigned long long)sum_w, 31);
  check_value("vertex sum z", (unsigned long long)(sum_z + 1000), 1000 - 183);
  check_value("vertex z floor", (unsigned long long)(z + 1000), 994);
  check("vertex fraction", frac == 1);
  check_value("vertex word", words[0], 1ull << 63 | 0x3FAull << 53 | 1ull << 52 | 31);

  // Window tie: bins 61 and 62 hold 10 each, centres 61 and 62 both sum 20, 61 wins
  clear_payload();
  payload[0] = track_word(10, 0, 0, -10, 1, 1);
  payload[1] = track_word(10, 0, 0, -20, 1, 1);
  bpf_model_event_direct(payload, 0, zero_tag, words);
  bpf_model_event_vertex(&valid, &z, &frac, &sum_w, &sum_z);
  check("vertex tie valid", valid == 1 && sum_w == 20 && sum_z == -300);
  check("vertex exact", z == -15 && frac == 0);
}

// Linking tie: one track (pT 50) at eta 0 and two hadronic clusters (ET 100) at eta +3 and -3,
// both at dr2 9. The cluster with the lower input position takes the track, so its residual is
// 50 and the other keeps 100.
static void test_linking_tie(void) {
  unsigned et, charged, neutral;
  unsigned zero_tag[4] = {0, 0, 0, 0};
  for (int order = 0; order < 2; order++) {
    bpf_model_init(0);
    clear_payload();
    payload[0 * 16 + 0] = track_word(50, 0, -480, 0, 1, 7);
    int first_row = order ? 0 : 1;
    payload[first_row * 16 + 3] = calo_word(100, 3, -480);
    payload[1 * 16 + 2] = calo_word(100, -3, -480);
    bpf_model_event_direct(payload, 0, zero_tag, words);
    // Hadronic slots follow input position: slot 0 holds the earlier cluster
    int copy = bpf_model_event_cluster(0, 0, &et, &charged, &neutral);
    check("linking tie first cluster", copy == 1 && et == 100 && charged == 50 && neutral == 50);
    copy = bpf_model_event_cluster(0, 1, &et, &charged, &neutral);
    check("linking tie second cluster", copy == 1 && et == 100 && charged == 0 && neutral == 100);
    int row, link, region, slot;
    unsigned long long word;
    bpf_model_event_object(1, &row, &link, &word, &region, &slot);
    check("linking tie slot order", region == 0 && slot == 0 && row == (order ? 0 : 1));
  }

  // EM tie: two EM clusters at dr2 4 from one track, the earlier one is absorbed and the other
  // becomes a photon; the track is an electron
  bpf_model_init(0);
  bpf_model_apb_write(0x028, 1023);
  clear_payload();
  payload[0 * 16 + 0] = track_word(40, 0, 0, 0, 0, 7);
  payload[0 * 16 + 4] = calo_word(30, 0, 2);
  payload[1 * 16 + 4] = calo_word(20, 0, -2);
  bpf_model_event_direct(payload, 0, zero_tag, words);
  check_value("electron rank 0", words[1], candidate(40, 0, 0, 2, 0, 256, 0));
  unsigned track_pt = 40;
  unsigned track_dr2 = 4;
  int weight = bpf_model_pu_weight(1, &track_pt, &track_dr2, 0x040000, 0x2000, NULL);
  unsigned long long photon = 0;
  if ((20 * weight) >> 8 >= 4) photon = candidate((20 * weight) >> 8, 0, -2, 5, 0, weight, 0);
  check_value("photon rank 1", words[67], photon);
}

// Clock level: small build, bc0 at clock 10, F = 0, good frames on every link from slot 0
static unsigned long long link_data[16];
static unsigned long long frames[6][64];

static void build_frame(int link, unsigned crossing, unsigned orbit, const unsigned long long *rows) {
  unsigned long long *frame = frames[link];
  frame[0] = 0xBC5Aull << 48 | (unsigned long long)crossing << 36 |
             (unsigned long long)orbit << 12 | (unsigned long long)link << 8;
  for (int i = 0; i < 62; i++) frame[1 + i] = rows ? rows[i] : 0;
  frame[63] = 0xE7A5ull << 48 | bitwise_crc(frame, 63);
}

// Sends the frames of one slot from its slot start, with bubbles after the header per link
static void send_slot(int bc0, const int *bubbles, int clocks) {
  for (int cycle = 0; cycle < clocks; cycle++) {
    unsigned valid = 0;
    unsigned ctrl = 0;
    for (int link = 0; link < 6; link++) {
      int position = cycle;
      if (cycle >= 1 && cycle < 1 + bubbles[link]) continue;
      if (cycle >= 1 + bubbles[link]) position = cycle - bubbles[link];
      if (position > 63) continue;
      valid |= 1u << link;
      if (position == 0 || position == 63) ctrl |= 1u << link;
      link_data[link] = frames[link][position];
    }
    bpf_model_clock(bc0 && cycle == 0, 0, valid, ctrl, 0x3F, link_data);
  }
}

static void idle_clocks(int clocks, int bc0_at) {
  for (int i = 0; i < clocks; i++) bpf_model_clock(i == bc0_at, 0, 0, 0, 0x3F, link_data);
}

static void test_clock_level(void) {
  bpf_model_init(0);
  memset(link_data, 0, sizeof link_data);
  idle_clocks(10, -1);
  int pslverr;

  // Clock 10 is the bc0 and slot 0; its frames start there
  unsigned long long rows[62];
  for (int slot = 0; slot < 9; slot++) {
    memset(rows, 0, sizeof rows);
    for (int link = 0; link < 6; link++) {
      unsigned long long *content = NULL;
      if (slot == 5 && link == 0) {
        rows[0] = track_word(40, 10, 0, 20, 1, 7);
        content = rows;
      }
      build_frame(link, (unsigned)(6 * slot), 0, content);
    }
    if (slot == 6) frames[2][63] ^= 1;
    if (slot == 7) build_frame(3, 6 * 7, 1, NULL);

    // Slot 8: the trailer of link 4 lands on W(k), the one of link 5 on W(k) - 1
    int bubbles[6] = {0, 0, 0, 0, 0, 0};
    if (slot == 8) {
      bubbles[4] = 9;
      bubbles[5] = 8;
    }
    send_slot(slot == 0, bubbles, slot == 8 ? 75 : 66);
  }
  check_value("link states active", bpf_model_apb_read(0x404, &pslverr), 0xFFF);
  check("running", (bpf_model_apb_read(0x400, &pslverr) & 2) != 0);
  idle_clocks(600, -1);

  unsigned long long word0;
  int events = 0;
  while (bpf_model_event_ready()) {
    bpf_model_pop_event(&word0, words, tag);
    unsigned slot = tag[0];
    unsigned long long start, deadline;
    bpf_model_event_times(&start, &deadline);
    check_value("event slot start", start, 10 + 66ull * slot);
    check_value("event word 0 clock", word0, 10 + 66ull * slot + 471);
    check("event tag", tag[1] == 6 * slot && tag[2] == 0 && tag[3] == 0);
    unsigned long long error = words[66];
    unsigned long long expected = 0;
    if (slot < 4) expected = 0x3Full << 32;
    if (slot <= 4) expected |= 1ull << 58;
    if (slot == 6) expected |= 1ull << 2;
    if (slot == 7) expected |= 1ull << (16 + 3);
    if (slot == 8) expected |= 1ull << (32 + 4);
    if (slot > 8) expected = 0x3Full << 32;
    check_value("event error word", error, expected);
    if (slot == 5) {
      check_value("event vertex", words[0], 1ull << 63 | 20ull << 53 | 40);
      check_value("event candidate", words[1], candidate(40, 10, 0, 1, 20, 256, 1));
      check_value("event rank 1 null", words[67], 0);
    }
    events++;
  }
  check("events popped", events >= 9);

  check_value("crc counter link 2", bpf_model_apb_read(0x500 + 32, &pslverr), 1);
  check_value("id counter link 3", bpf_model_apb_read(0x500 + 48 + 4, &pslverr), 1);
  // Slots after 8 carry no frames, so every link is missing there
  unsigned idle_events = (unsigned)events - 9;
  check_value("missing counter link 4", bpf_model_apb_read(0x500 + 64 + 8, &pslverr),
              5 + idle_events);
  check_value("missing counter link 0", bpf_model_apb_read(0x500 + 8, &pslverr), 4 + idle_events);
  check_value("lock lost link 0", bpf_model_apb_read(0x500 + 12, &pslverr), 1);
  check_value("resync counter", bpf_model_apb_read(0x744, &pslverr), 1);
  check_value("bc0 errors", bpf_model_apb_read(0x748, &pslverr), 0);
}

// Output timing of the first event and a resync that skips a slot
static void test_output_and_skip(void) {
  bpf_model_init(0);
  memset(link_data, 0, sizeof link_data);
  int valid, ctrl, pslverr;
  unsigned long long data;
  idle_clocks(20, 10);
  idle_clocks(461, -1);
  bpf_model_output(0, &valid, &ctrl, &data);
  check("output idle before word 0", valid == 0 && data == 0);
  idle_clocks(1, -1);
  bpf_model_output(1, &valid, &ctrl, &data);
  check_value("output word 0 on clock 481", bpf_model_clock_count() - 1, 481);
  check("output word 0 valid", valid == 1 && ctrl == 1);
  check_value("output error word", data, 0x3Full << 32 | 1ull << 58);
  bpf_model_output(2, &valid, &ctrl, &data);
  check("objects word 0 with the others", valid == 1 && ctrl == 1 && data == 0);
  idle_clocks(64, -1);
  bpf_model_output(1, &valid, &ctrl, &data);
  check("output word 64", valid == 1 && ctrl == 0 && data == 0);
  idle_clocks(1, -1);
  bpf_model_output(1, &valid, &ctrl, &data);
  check("output trailer", valid == 1 && ctrl == 1 && (data & 0xFFFFFFFFull) == 0);
  bpf_model_output(2, &valid, &ctrl, &data);
  check("objects trailer with the others", valid == 1 && ctrl == 1 && (data & 0xFFFFFFFFull) == 0);
  static unsigned long long link2[66];
  bpf_model_pop_event(&data, words, tag);
  bpf_model_event_objects(link2);
  check_value("objects trailer of an empty event", link2[65] >> 32, bitwise_crc(link2, 65));

  // Resync at a bc0 on c = 40: the new slot 0 would start 40 clocks after the slot at c = 0,
  // so it is skipped and slot 1 carries the skipped bit
  while (bpf_model_clock_count() < 10 + 39204) idle_clocks(1, -1);
  idle_clocks(1, 0);
  bpf_model_apb_write(0x008, 2);
  idle_clocks(40, 39);
  unsigned long long resync_clock = bpf_model_clock_count() - 1;
  idle_clocks(600, -1);
  check_value("skipped counter", bpf_model_apb_read(0x740, &pslverr), 1);
  check_value("resync counter after skip", bpf_model_apb_read(0x744, &pslverr), 2);
  unsigned long long word0;
  int found = 0;
  while (bpf_model_event_ready()) {
    bpf_model_pop_event(&word0, words, tag);
    unsigned long long start, deadline;
    bpf_model_event_times(&start, &deadline);
    if (start < resync_clock) continue;
    if (!found) {
      check_value("first slot after resync", tag[0], 1);
      check_value("first start after resync", start, resync_clock + 66);
      check_value("orbit after resync", tag[2], 2);
      check("skipped bit", (words[66] >> 59) & 1);
    } else {
      check("skipped bit once", !((words[66] >> 59) & 1));
    }
    found++;
  }
  check("events after resync", found > 2);
}

// Commit of a new frame offset: the epoch flips at the next orbit start and the offset waits for
// the next resynchronization
static void test_commit_epoch(void) {
  bpf_model_init(0);
  memset(link_data, 0, sizeof link_data);
  int pslverr;
  idle_clocks(1000, 10);
  check("commit write", bpf_model_apb_write(0x014, 30) == 0 && bpf_model_apb_write(0x008, 1) == 0);
  idle_clocks(1000, -1);
  check("commit determined", bpf_model_commit_complete() == 0);
  check("commit no ambiguity", bpf_model_ambiguity_count() == 0);
  check_value("epoch before flip", bpf_model_apb_read(0x400, &pslverr) & 1, 0);
  while (bpf_model_clock_count() < 10 + 39204) idle_clocks(1, -1);
  idle_clocks(1, 0);
  check_value("epoch after flip", bpf_model_apb_read(0x400, &pslverr) & 1, 1);
  while (bpf_model_clock_count() < 10 + 2 * 39204) idle_clocks(1, -1);
  bpf_model_apb_write(0x008, 2);
  idle_clocks(1, 0);
  idle_clocks(600, -1);

  unsigned long long word0;
  int after_resync = 0;
  while (bpf_model_event_ready()) {
    bpf_model_pop_event(&word0, words, tag);
    unsigned long long start, deadline;
    bpf_model_event_times(&start, &deadline);
    unsigned epoch = start >= 10 + 39204 ? 1 : 0;
    check_value("event epoch", tag[3], epoch);
    check_value("trailer epoch", (words[65] >> 31) & 1, epoch);
    if (start < 10 + 2 * 39204) {
      check_value("old offset", (start - 10) % 66, 0);
    } else {
      if (!after_resync) {
        check_value("new offset start", start, 10 + 2 * 39204 + 30);
        check("new offset slot 0", tag[0] == 0 && tag[2] == 2 && !((words[66] >> 59) & 1));
      }
      after_resync++;
    }
  }
  check("events after new offset", after_resync > 2);
  check_value("resyncs with offset", bpf_model_apb_read(0x744, &pslverr), 2);
}

static void test_registers(void) {
  bpf_model_init(1);
  memset(link_data, 0, sizeof link_data);
  idle_clocks(3, -1);
  int pslverr;
  check_value("ID", bpf_model_apb_read(0x000, &pslverr), 0x42504601);
  check_value("BUILD", bpf_model_apb_read(0x004, &pslverr), 0x0910);
  check_value("LINK_LIMIT reset", bpf_model_apb_read(0x024, &pslverr), 0x14141E);
  check_value("JET_SEED_PT reset", bpf_model_apb_read(0x080, &pslverr), 8);
  check_value("JET_PT_MIN reset", bpf_model_apb_read(0x084, &pslverr), 60);
  check_value("JET_OVERFLOW reset", bpf_model_apb_read(0x750, &pslverr), 0);
  check("JET_OVERFLOW read-only", bpf_model_apb_write(0x750, 1) == 1);
  check("JET_PT_MIN write", bpf_model_apb_write(0x084, 0x12345) == 0);
  check_value("JET_PT_MIN masked", bpf_model_apb_read(0x084, &pslverr), 0x2345);
  check("write read-only", bpf_model_apb_write(0x000, 1) == 1);
  check("write unmapped", bpf_model_apb_write(0x038, 1) == 1);
  bpf_model_apb_read(0x038, &pslverr);
  check("read unmapped", pslverr == 1);
  check_value("DISP_D0 reset", bpf_model_apb_read(0x030, &pslverr), 1023);
  check_value("DISP_ZCUT reset", bpf_model_apb_read(0x034, &pslverr), 200);
  check("DISP_D0 write", bpf_model_apb_write(0x030, 0xFFFFF80A) == 0);
  check_value("DISP_D0 masked", bpf_model_apb_read(0x030, &pslverr), 0x00A);
  check("DISP_ZCUT write", bpf_model_apb_write(0x034, 0x12345) == 0);
  check_value("DISP_ZCUT masked", bpf_model_apb_read(0x034, &pslverr), 0x345);
  check("shadow write", bpf_model_apb_write(0x014, 0xFFFFFFFF) == 0);
  check_value("shadow masked", bpf_model_apb_read(0x014, &pslverr), 0x0FFF007F);
  check("commit", bpf_model_apb_write(0x008, 1) == 0);
  check_value("commit pending", bpf_model_apb_read(0x00C, &pslverr), 1);
  check("shadow locked", bpf_model_apb_write(0x018, 1) == 1);
  check("JET_SEED_PT locked", bpf_model_apb_write(0x080, 1) == 1);
  check("second commit refused", bpf_model_apb_write(0x008, 1) == 1);
  check("mask locked", bpf_model_apb_write(0x010, 3) == 1);
  check("DISP_D0 locked", bpf_model_apb_write(0x030, 1) == 1);
  check("DISP_ZCUT locked", bpf_model_apb_write(0x034, 1) == 1);
  check_value("DISP_D0 kept", bpf_model_apb_read(0x030, &pslverr), 0x00A);
  bpf_model_commit_complete();
  check_value("commit done", bpf_model_apb_read(0x00C, &pslverr), 0);
  bpf_model_core_reset();
  check_value("config lost", bpf_model_apb_read(0x00C, &pslverr), 4);
  bpf_model_apb_read(0x400, &pslverr);
  check("core read in reset", pslverr == 1);
  check("resync in reset", bpf_model_apb_write(0x008, 2) == 1);
  check("commit and resync in reset", bpf_model_apb_write(0x008, 3) == 1);
  check_value("refused commit", bpf_model_apb_read(0x00C, &pslverr), 4);

  // Out of reset, with the APB side still seeing the reset
  idle_clocks(3, -1);
  check("commit seen in reset", bpf_model_apb_write_seen_in_reset(0x008, 1) == 0);
  check_value("commit seen in reset aborted", bpf_model_apb_read(0x00C, &pslverr), 6);
  bpf_model_apb_write(0x00C, 2);
  check("commit and resync seen in reset", bpf_model_apb_write_seen_in_reset(0x008, 3) == 1);
  check_value("commit and resync seen in reset refused", bpf_model_apb_read(0x00C, &pslverr), 4);
  bpf_model_apb_read(0x400, &pslverr);
  check("core out of reset", pslverr == 0);
  check("commit after the window", bpf_model_apb_write(0x008, 3) == 0);
  check_value("commit after the window pending", bpf_model_apb_read(0x00C, &pslverr), 5);
}

// Late bc0: the orbit start 10 clocks before it increments O and the resync on it does not.
// With an ocr between the two, O is 0 from the late bc0 on.
static void late_bc0_run(int with_ocr, unsigned expect_before, unsigned expect_after) {
  bpf_model_init(0);
  memset(link_data, 0, sizeof link_data);
  idle_clocks(10, -1);
  idle_clocks(1, 0);
  unsigned long long missed = 10 + 39204;
  while (bpf_model_clock_count() < missed) idle_clocks(1, -1);
  for (int i = 0; i < 10; i++) bpf_model_clock(0, with_ocr && i == 5, 0, 0, 0x3F, link_data);
  unsigned long long late = bpf_model_clock_count();
  idle_clocks(1, 0);
  idle_clocks(600, -1);
  int pslverr;
  check_value("late bc0 resync counter", bpf_model_apb_read(0x744, &pslverr), 2);
  check_value("late bc0 bc0 errors", bpf_model_apb_read(0x748, &pslverr), 1);
  int before = 0;
  int after = 0;
  unsigned long long word0;
  while (bpf_model_event_ready()) {
    bpf_model_pop_event(&word0, words, tag);
    unsigned long long start, deadline;
    bpf_model_event_times(&start, &deadline);
    if (start < missed) continue;
    if (start < late) {
      check_value("orbit between the missed start and the late bc0", tag[2], expect_before);
      before++;
    } else {
      check_value("orbit after the late bc0", tag[2], expect_after);
      after++;
    }
  }
  check("slot at the missed orbit start", before == 1);
  check("events after the late bc0", after > 2);
}

static void test_late_bc0(void) {
  late_bc0_run(0, 1, 1);
  late_bc0_run(1, 1, 0);
}

// Output rank of a frame pair
static unsigned long long output_rank(int rank) { return words[(rank & 1) * 66 + 1 + rank / 2]; }

static void check_ranks(const char *name, const unsigned long long *expected, int count) {
  for (int rank = 0; rank < 128; rank++) {
    check_value(name, output_rank(rank), rank < count ? expected[rank] : 0);
  }
}

// Photons without a vertex keep their ET. Regions 0, 1 and 2 rank (100, 80, 60), (90, 50) and
// (70), so the error-free order is 100, 90, 80, 70, 60, 50. Worked by hand with lost ranks:
//   region 2 rank 0           -> sorts at 65535, null at output rank 0, the rest move down
//   region 0 rank 1           -> sorts at 100 after region 0 rank 0, null at output rank 1
//   region 0 rank 3 (a null)  -> sorts at 60 after region 0 rank 2, 50 moves to rank 6
//   region 2 ranks 0 and 1    -> both sort at 65535, nulls at output ranks 0 and 1
//   ranks below a null (region 0 rank 4, region 1 rank 3, region 2 rank 2) -> no change
static void test_lost_candidates(void) {
  bpf_model_init(0);
  clear_payload();
  static const int ets[6] = {100, 80, 60, 90, 50, 70};
  static const int phis[6] = {-480, -480, -480, 0, 0, 480};
  for (int row = 0; row < 6; row++) payload[row * 16 + 4] = calo_word(ets[row], 0, phis[row]);
  unsigned zero_tag[4] = {0, 0, 0, 0};
  bpf_model_event_direct(payload, 0, zero_tag, words);

  unsigned long long c[6];
  for (int i = 0; i < 6; i++) c[i] = candidate(ets[i], 0, phis[i], 5, 0, 256, 0);
  const unsigned long long error_free[6] = {c[0], c[3], c[1], c[5], c[2], c[4]};
  check_ranks("lost none", error_free, 6);

  const unsigned lost_rank0[3] = {0, 0, 1};
  const unsigned long long expect_rank0[6] = {0, c[0], c[3], c[1], c[2], c[4]};
  bpf_model_event_lost(lost_rank0, words);
  check_ranks("lost rank 0", expect_rank0, 6);

  const unsigned lost_middle[3] = {1u << 1, 0, 0};
  const unsigned long long expect_middle[6] = {c[0], 0, c[3], c[5], c[2], c[4]};
  bpf_model_event_lost(lost_middle, words);
  check_ranks("lost middle rank", expect_middle, 6);

  const unsigned lost_null[3] = {1u << 3, 0, 0};
  const unsigned long long expect_null[7] = {c[0], c[3], c[1], c[5], c[2], 0, c[4]};
  bpf_model_event_lost(lost_null, words);
  check_ranks("lost null below a candidate", expect_null, 7);

  const unsigned lost_pair[3] = {0, 0, 3};
  const unsigned long long expect_pair[7] = {0, 0, c[0], c[3], c[1], c[2], c[4]};
  bpf_model_event_lost(lost_pair, words);
  check_ranks("lost ranks 0 and 1", expect_pair, 7);

  const unsigned lost_below_null[3] = {1u << 4, 1u << 3, 1u << 2};
  bpf_model_event_lost(lost_below_null, words);
  check_ranks("lost below a null", error_free, 6);
}

// Flips in words that reach no output, with no frames at all: every link is undelivered and
// every rank is a null. Slot k starts at clock 10 + 66k, so W(k) = 82 + 66k.
static void test_unread_words(void) {
  bpf_model_init(0);
  memset(link_data, 0, sizeof link_data);
  int pslverr;

  // Event 0: two bits of region 1 rank 5, below a null. Event 1: one bit of region 2 rank 1.
  bpf_model_mem_flip(1, 2 * 1 + 1, 0 << 4 | 5 >> 1, 3, 82 + 280);
  bpf_model_mem_flip(1, 2 * 1 + 1, 0 << 4 | 5 >> 1, 40, 82 + 280);
  bpf_model_mem_flip(1, 2 * 2 + 1, 1 << 4 | 1 >> 1, 70, 82 + 66 + 277);

  // Event 2: two bits of link 0 row 3, not delivered. Event 3: one bit of link 1 row 62 and two
  // of link 2 row 63, never written.
  bpf_model_mem_flip(0, 0, 0 << 6 | 3, 5, 82 + 2 * 66);
  bpf_model_mem_flip(0, 0, 0 << 6 | 3, 66, 82 + 2 * 66);
  bpf_model_mem_flip(0, 1, 1 << 6 | 62, 9, 82 + 3 * 66 + 1);
  bpf_model_mem_flip(0, 2, 1 << 6 | 63, 0, 82 + 3 * 66);
  bpf_model_mem_flip(0, 2, 1 << 6 | 63, 71, 82 + 3 * 66);

  idle_clocks(20, 10);
  idle_clocks(900, -1);
  unsigned long long word0;
  while (bpf_model_event_ready()) {
    bpf_model_pop_event(&word0, words, tag);
    check_value("unread words ecc bit", (words[66] >> 57) & 1, tag[0] == 0);
    for (int rank = 0; rank < 128; rank++) check_value("unread words rank", output_rank(rank), 0);
  }
  check_value("unread EB_CORRECTED", bpf_model_apb_read(0x720, &pslverr), 0);
  check_value("unread EB_UNCORRECTABLE", bpf_model_apb_read(0x724, &pslverr), 0);
  check_value("unread CB_CORRECTED", bpf_model_apb_read(0x728, &pslverr), 1);
  check_value("unread CB_UNCORRECTABLE", bpf_model_apb_read(0x72C, &pslverr), 1);
  check("unread no ambiguity", bpf_model_ambiguity_count() == 0);
}

// Event buffer halves, small build, bc0 at clock 10 and slot k from 10 + 66k, so the sequence
// number of slot k is k. Every link sends good frames in slots 0 to 12, except as listed, and
// is silent afterwards.
//   slot 5, link 0:  delivered, row 0 flipped at W                     -> counts
//   slot 6, link 1:  bad control word after row 19, row 5 flipped       -> abandoned, no count
//   slot 7, link 2:  trailer CRC wrong, row 40 flipped at W + 1         -> rejected, no count
//   slot 8, link 3:  eight bubbles, row 61 at W - 2, flipped at W       -> counts (no frame
//                    in slot 9, which would overlap)
//   slot 9, link 4:  no frame, row 10 of slot 7's frame flipped at W    -> counts by the scrubber
//   slot 594, link 5: masked from this orbit on, row 7 of slot 12's frame flipped at W -> no count
// Variant 1 gives link 3 a ninth bubble, so its trailer misses the deadline and row 61, at W - 1,
// is stored only after the flip. Variant 2 lets link 4 send a frame in slot 11, before the
// scrubber has surely read its counted word.
#define HALF_CLOCKS 1000
static unsigned long long half_data[HALF_CLOCKS][6];
static unsigned half_valid[HALF_CLOCKS];
static unsigned half_ctrl[HALF_CLOCKS];

static void half_place(int link, int start, int bubbles, int bad_word) {
  int t = start;
  for (int i = 0; i < 64; i++) {
    if (i == 1) t += bubbles;
    half_data[t][link] = i == bad_word ? 0x3C5Aull << 48 : frames[link][i];
    half_valid[t] |= 1u << link;
    if (i == 0 || i == 63 || i == bad_word) half_ctrl[t] |= 1u << link;
    t++;
  }
}

static void half_run(int variant, unsigned long long *corrected, int *ambiguities,
                     unsigned long long *error_words) {
  static const unsigned long long first_clock = 10;
  static const unsigned long long orbit_clocks = 39204;
  bpf_model_init(0);
  memset(half_data, 0, sizeof half_data);
  memset(half_valid, 0, sizeof half_valid);
  memset(half_ctrl, 0, sizeof half_ctrl);
  unsigned long long rows[62];
  for (int slot = 0; slot <= 12; slot++) {
    for (int link = 0; link < 6; link++) {
      for (int row = 0; row < 62; row++) rows[row] = track_word(20 + row, row, slot, 0, 0, 3);
      build_frame(link, (unsigned)(6 * slot), 0, rows);
      if (slot == 7 && link == 2) frames[2][63] ^= 1;
      if (link == 4 && (slot == 9 || (slot == 11 && variant != 2))) continue;
      if (link == 3 && slot == 9) continue;
      half_place(link, (int)first_clock + 66 * slot,
                 slot == 8 && link == 3 ? (variant == 1 ? 9 : 8) : 0,
                 slot == 6 && link == 1 ? 21 : -1);
    }
  }

  unsigned long long w[13];
  for (int slot = 0; slot <= 12; slot++) w[slot] = first_clock + 72 + 66ull * slot;
  unsigned long long w594 = first_clock + orbit_clocks + 72;
  bpf_model_mem_flip(0, 0, 1 << 6 | 0, 17, w[5]);
  bpf_model_mem_flip(0, 1, 0 << 6 | 5, 33, w[6]);
  bpf_model_mem_flip(0, 2, 1 << 6 | 40, 70, w[7] + 1);
  bpf_model_mem_flip(0, 3, 0 << 6 | 61, 2, w[8]);
  bpf_model_mem_flip(0, 4, 1 << 6 | 10, 64, w[9]);
  bpf_model_mem_flip(0, 5, 0 << 6 | 7, 40, w594);

  int events = 0;
  unsigned long long word0;
  for (unsigned long long t = 0; t < w594 + 600; t++) {
    int index = t < HALF_CLOCKS ? (int)t : -1;
    bpf_model_clock(t == first_clock || t == first_clock + orbit_clocks, 0,
                    index >= 0 ? half_valid[index] : 0, index >= 0 ? half_ctrl[index] : 0, 0x3F,
                    index >= 0 ? half_data[index] : link_data);

    // Link 5 masked from the second orbit on
    if (t == 2000) {
      bpf_model_apb_write(0x010, 1u << 5);
      bpf_model_apb_write(0x008, 1);
    }
    if (t == 3000) check("halves commit determined", bpf_model_commit_complete() == 0);
    while (bpf_model_event_ready()) {
      bpf_model_pop_event(&word0, words, tag);
      if (tag[2] == 0 && tag[0] >= 5 && tag[0] <= 9) error_words[tag[0] - 5] = words[66];
      events++;
    }
  }
  check("halves events", events > 594);
  int pslverr;
  *corrected = bpf_model_apb_read(0x720, &pslverr);
  *ambiguities = bpf_model_ambiguity_count();
}

static void test_event_buffer_halves(void) {
  unsigned long long corrected;
  int ambiguities;
  unsigned long long error_words[5];
  memset(link_data, 0, sizeof link_data);

  half_run(0, &corrected, &ambiguities, error_words);
  check_value("halves EB_CORRECTED", corrected, 3);
  check_value("halves no ambiguity", (unsigned long long)ambiguities, 0);
  check_value("halves delivered slot", error_words[0] & 0xFFFFFFFFFFFFull, 0);
  check_value("halves abandoned frame", error_words[1] & 0xFFFFFFFFFFFFull, 1ull << (32 + 1));
  check_value("halves rejected frame", error_words[2] & 0xFFFFFFFFFFFFull, 1ull << 2);
  check_value("halves late row", error_words[3] & 0xFFFFFFFFFFFFull, 0);
  check_value("halves silent link", error_words[4] & 0xFFFFFFFFFFFFull, 3ull << (32 + 3));

  half_run(1, &corrected, &ambiguities, error_words);
  check_value("halves flip before the write", (unsigned long long)ambiguities, 1);
  check_value("halves row of a late frame", corrected, 2);

  half_run(2, &corrected, &ambiguities, error_words);
  check_value("halves header before the scrubber", (unsigned long long)ambiguities, 1);
}

// Event objects
static int wrap_angle(int phi) {
  if (phi >= 720) return phi - 1440;
  if (phi < -720) return phi + 1440;
  return phi;
}

// Length and angle of the vector sum of -p (cos, sin) in double precision
static void met_reference(int count, const unsigned *pt, const int *phi, double *length,
                          double *angle) {
  const double pi = 3.14159265358979323846;
  double x = 0.0;
  double y = 0.0;
  for (int i = 0; i < count; i++) {
    x -= pt[i] * cos(phi[i] * pi / 720.0);
    y -= pt[i] * sin(phi[i] * pi / 720.0);
  }
  *length = sqrt(x * x + y * y);
  *angle = atan2(y, x) * 720.0 / pi;
}

static unsigned met_pt[128];
static int met_phi_in[128];

static void check_met_bound(const char *name, int count) {
  unsigned met, sum;
  int phi;
  double length, angle;
  bpf_model_met(count, met_pt, met_phi_in, &met, &phi, &sum);
  met_reference(count, met_pt, met_phi_in, &length, &angle);
  double expected = length > 65535.0 ? 65535.0 : length;
  char text[96];
  snprintf(text, sizeof text, "%s magnitude bound", name);
  check(text, fabs(met - expected) <= 2.0 + sum / 65536.0);
  if (length >= 32.0 && length >= sum / 64.0) {
    double miss = fabs(phi - angle);
    if (miss > 720.0) miss = 1440.0 - miss;
    snprintf(text, sizeof text, "%s direction bound", name);
    check(text, miss <= 1.0);
  }
}

static void test_met(void) {
  static const int edges[] = {-720, -721, -360, -1, 0, 1, 359, 360, 361, 719, 180, -540};
  static const unsigned pts[] = {1, 100, 65535};
  unsigned met, sum;
  int phi;
  char name[64];

  // One candidate: its own length, exactly opposite
  for (unsigned e = 0; e < sizeof edges / sizeof edges[0]; e++) {
    for (unsigned k = 0; k < sizeof pts / sizeof pts[0]; k++) {
      met_pt[0] = pts[k];
      met_phi_in[0] = edges[e];
      bpf_model_met(1, met_pt, met_phi_in, &met, &phi, &sum);
      snprintf(name, sizeof name, "met pT %u phi %d", pts[k], edges[e]);
      check_value(name, met, pts[k]);
      // Below 32 units the direction has no bound
      snprintf(name, sizeof name, "met direction pT %u phi %d", pts[k], edges[e]);
      if (pts[k] >= 32) {
        check_value(name, (unsigned long long)(long long)phi,
                    (unsigned long long)(long long)wrap_angle(edges[e] + 720));
      }
      check_value("met scalar sum of one", sum, pts[k]);
      check_met_bound(name, 1);
    }
  }

  // Back to back: equal pT cancels exactly, unequal leaves the difference
  met_pt[0] = 100;
  met_phi_in[0] = 100;
  met_pt[1] = 100;
  met_phi_in[1] = -620;
  bpf_model_met(2, met_pt, met_phi_in, &met, &phi, &sum);
  check("met back to back cancels", met == 0 && phi == 0 && sum == 200);
  met_phi_in[0] = 0;
  met_phi_in[1] = -720;
  met_pt[1] = 40;
  bpf_model_met(2, met_pt, met_phi_in, &met, &phi, &sum);
  check("met back to back difference", met == 60 && phi == -720 && sum == 140);

  bpf_model_met(0, met_pt, met_phi_in, &met, &phi, &sum);
  check("met empty event", met == 0 && phi == 0 && sum == 0);

  // 128 candidates at full pT saturate the magnitude, and the word clamps SS to 20 bits
  static unsigned long long ranks[128];
  static unsigned long long objects[26];
  for (int i = 0; i < 128; i++) {
    met_pt[i] = 65535;
    met_phi_in[i] = 0;
    ranks[i] = candidate(65535, 0, 0, 1, 0, 256, 1);
  }
  bpf_model_met(128, met_pt, met_phi_in, &met, &phi, &sum);
  check("met saturated", met == 65535 && phi == -720 && sum == 128u * 65535u);
  check_met_bound("met saturated", 128);
  bpf_model_objects_from_ranks(ranks, 8, 60, 525, 80, 10, 64, objects);
  check_value("objects word 0 saturated", objects[0],
              65535ull << 48 | (unsigned long long)(-720 & 0x7FF) << 37 | 1048575ull);

  // Full pT spread evenly, so the sum nearly cancels and the table rounding shows
  for (int i = 0; i < 128; i++) met_phi_in[i] = wrap_angle((i * 45) % 1440 - 720);
  check_met_bound("met full pT spread", 128);
  for (int i = 0; i < 126; i++) met_phi_in[i] = i % 3 == 0 ? 715 : i % 3 == 1 ? -245 : 235;
  met_pt[126] = 33;
  met_phi_in[126] = 0;
  check_met_bound("met review cancelling case", 127);

  for (int trial = 0; trial < 2000; trial++) {
    int count = (int)(random64() % 129);
    for (int i = 0; i < count; i++) {
      unsigned long long roll = random64();
      met_pt[i] = roll & 1 ? (unsigned)(roll >> 8) & 0xFFFF : (unsigned)(roll >> 8) & 0xFF;
      met_phi_in[i] = (int)((roll >> 32) % 1440) - 720;
    }
    check_met_bound("met random", count);
  }
}

static unsigned long long rank_words[128];
static unsigned jet_pt[16], jet_count[16];
static int jet_eta[16], jet_phi[16], jet_member[128];

static int run_jets(int count, unsigned seed_pt, int *overflow) {
  for (int i = count; i < 128; i++) rank_words[i] = 0;
  return bpf_model_jets_from_ranks(rank_words, seed_pt, jet_pt, jet_eta, jet_phi, jet_count,
                                   overflow, jet_member);
}

static void test_jets(void) {
  int overflow;

  // Cone edges around a seed at (0, 700): steps of 91 and 92, dr2 above 8403 and the phi seam
  rank_words[0] = candidate(200, 0, 700, 1, 0, 256, 1);
  rank_words[1] = candidate(7, 92, 705, 4, 0, 256, 0);
  rank_words[2] = candidate(7, 91, 700, 4, 0, 256, 0);
  rank_words[3] = candidate(7, 300, 702, 4, 0, 256, 0);
  rank_words[4] = candidate(7, 65, 765 - 1440, 4, 0, 256, 0);
  rank_words[5] = candidate(7, 0, -648, 5, 0, 256, 0);
  rank_words[6] = candidate(7, 0, -649, 5, 0, 256, 0);
  rank_words[7] = 0;
  rank_words[8] = candidate(6, -91, 609, 5, 0, 256, 0);
  int jets = run_jets(9, 8, &overflow);
  check_value("jets cone edges count", (unsigned long long)jets, 1);
  check("jets deta 92 outside", jet_member[1] == -1);
  check("jets deta 91 inside", jet_member[2] == 0);
  check("jets deta 300 outside", jet_member[3] == -1);
  check("jets dr2 8450 outside", jet_member[4] == -1);
  check("jets dphi 92 across the seam outside", jet_member[5] == -1);
  check("jets dphi 91 across the seam inside", jet_member[6] == 0);
  check("jets null rank", jet_member[7] == -2);
  check("jets dphi -91 deta -91 outside", jet_member[8] == -1);
  check("jets cone edges sum", jet_pt[0] == 214 && jet_count[0] == 3 && overflow == 0);
  check("jets seed axis", jet_eta[0] == 0 && jet_phi[0] == 700);

  // A candidate in two cones joins the older jet
  rank_words[0] = candidate(200, 0, 0, 1, 0, 256, 1);
  rank_words[1] = candidate(150, 0, 150, 1, 0, 256, 1);
  rank_words[2] = candidate(20, 0, 80, 1, 0, 256, 1);
  rank_words[3] = candidate(20, 0, 70, 1, 0, 256, 1);
  jets = run_jets(4, 8, &overflow);
  check("jets two cones", jets == 2 && jet_member[2] == 0 && jet_member[3] == 0);
  check("jets two cones sums", jet_pt[0] == 240 && jet_pt[1] == 150 && jet_count[1] == 1);

  // Sixteen jets, then a seed outside every cone sets the overflow flag
  for (int i = 0; i < 17; i++) rank_words[i] = candidate(100, -900 + 110 * i, 0, 1, 0, 256, 1);
  jets = run_jets(17, 8, &overflow);
  check("jets seventeenth seed", jets == 16 && overflow == 1 && jet_member[16] == -1);
  check("jets sixteenth seed", jet_member[15] == 15 && jet_eta[15] == -900 + 110 * 15);
  rank_words[16] = candidate(7, 0, 500, 4, 0, 256, 0);
  jets = run_jets(17, 8, &overflow);
  check("jets seventeenth below the seed pT", jets == 16 && overflow == 0 && jet_member[16] == -1);
  rank_words[16] = candidate(100, -900, 50, 1, 0, 256, 1);
  jets = run_jets(17, 8, &overflow);
  check("jets seventeenth in a cone", overflow == 0 && jet_member[16] == 0 && jet_pt[0] == 200);

  // The constituent sum saturates
  for (int i = 0; i < 3; i++) rank_words[i] = candidate(30000, 0, 0, 1, 0, 256, 1);
  jets = run_jets(3, 8, &overflow);
  check("jets pT saturated", jets == 1 && jet_pt[0] == 65535 && jet_count[0] == 3);

  // JET_PT_MIN drops jets, the rest are sent by pT then creation order
  static unsigned long long objects[26];
  static const int pt[6] = {100, 59, 58, 40, 30, 2};
  for (int i = 0; i < 6; i++) rank_words[i] = candidate(pt[i], -900 + 150 * i, 0, 1, 0, 256, 1);
  rank_words[6] = candidate(2, -450, 10, 4, 0, 256, 0);
  rank_words[7] = candidate(1, -450, 20, 4, 0, 256, 0);
  for (int i = 8; i < 128; i++) rank_words[i] = 0;
  bpf_model_objects_from_ranks(rank_words, 8, 60, 525, 80, 10, 64, objects);
  // Jets 100, 59, 58, 43 (40 + 2 + 1) and 30, and at a seed pT of 2 also the 2 at eta -150.
  // Only the jet of 100 reaches TAU_PT_MIN as a tau.
  check_value("objects word 1 at JET_PT_MIN 60", objects[1],
              100ull << 44 | 1ull << 39 | 1ull << 35);
  check_value("objects first jet", objects[2],
              1ull << 63 | 100ull << 47 | (unsigned long long)(-900 & 0x7FF) << 36 | 1ull << 17);
  check_value("objects unused jet", objects[3], 0);
  bpf_model_objects_from_ranks(rank_words, 2, 33, 525, 80, 10, 64, objects);
  check_value("objects word 1 at JET_PT_MIN 33", objects[1],
              260ull << 44 | 4ull << 39 | 1ull << 35);
  check_value("objects second jet", objects[3],
              1ull << 63 | 59ull << 47 | (unsigned long long)(-750 & 0x7FF) << 36 | 1ull << 17);
  check_value("objects third jet", objects[4],
              1ull << 63 | 58ull << 47 | (unsigned long long)(-600 & 0x7FF) << 36 | 1ull << 17);
  check_value("objects fourth jet", objects[5],
              1ull << 63 | 43ull << 47 | (unsigned long long)(-450 & 0x7FF) << 36 | 3ull << 17);
  rank_words[1] = candidate(58, -750, 0, 1, 0, 256, 1);
  bpf_model_objects_from_ranks(rank_words, 2, 33, 525, 80, 10, 64, objects);
  check("objects pT tie by creation order",
        ((objects[3] >> 36) & 0x7FF) == (unsigned)(-750 & 0x7FF) &&
        ((objects[4] >> 36) & 0x7FF) == (unsigned)(-600 & 0x7FF));
  bpf_model_objects_from_ranks(rank_words, 2, 0, 525, 80, 10, 64, objects);
  check_value("objects all jets sent", (objects[1] >> 39) & 31, 6);
  check_value("objects HT of all jets", objects[1] >> 44, 100 + 58 + 58 + 43 + 30 + 2);
  check_value("objects tau of the first jet", objects[18],
              1ull << 63 | 100ull << 47 | (unsigned long long)(-900 & 0x7FF) << 36 | 1ull << 22 |
                  1ull << 21);
  for (int w = 19; w < 26; w++) check_value("objects unused tau word", objects[w], 0);
}

// Hadronic taus from hand-placed ranks. Unless a case says otherwise the thresholds are the reset
// values: JET_SEED_PT 8, JET_PT_MIN 60, TAU_SIGNAL_DR2 525, TAU_PT_MIN 80, TAU_PI0_PT 10 and
// TAU_ISO 64.
static unsigned long long tau_objects[26];
static int tau_ranks;
static unsigned tau_jet_pt_min, tau_signal, tau_pt_min, tau_pi0, tau_iso;

static void tau_start(void) {
  tau_ranks = 0;
  tau_jet_pt_min = 60;
  tau_signal = 525;
  tau_pt_min = 80;
  tau_pi0 = 10;
  tau_iso = 64;
}

static void put(int pt, int eta, int phi, int id, int charge) {
  rank_words[tau_ranks++] = candidate(pt, eta, phi, id, 0, 256, charge);
}

static unsigned long long tau_word(unsigned pt, int eta, int phi, unsigned mode, int positive,
                                   int isolated, unsigned isolation) {
  return 1ull << 63 | (unsigned long long)pt << 47 | (unsigned long long)(eta & 0x7FF) << 36 |
         (unsigned long long)(phi & 0x7FF) << 25 | (unsigned long long)mode << 23 |
         (unsigned long long)positive << 22 | (unsigned long long)isolated << 21 |
         (unsigned long long)isolation << 5;
}

// The same taus again from the signal-cone sums, with the charge cut to 3 bits as the design
// keeps it
static void check_taus_from_sums(const char *name, int count, int overflow) {
  static unsigned prongs[16], charged[16], photons[16];
  static int charge[16], lepton[16], jet_overflow;
  static unsigned long long words[8];
  int jets = bpf_model_jets_from_ranks(rank_words, 8, jet_pt, jet_eta, jet_phi, jet_count,
                                       &jet_overflow, jet_member);
  int created = bpf_model_tau_sums_from_ranks(rank_words, 8, tau_signal, prongs, charge, charged,
                                              photons, lepton);
  for (int jet = 0; jet < 16; jet++) charge[jet] = ((charge[jet] & 7) ^ 4) - 4;
  int sum_overflow = -1;
  int sent = bpf_model_taus_from_jets(jets, jet_pt, jet_eta, jet_phi, prongs, charge, charged,
                                      photons, lepton, tau_pt_min, tau_pi0, tau_iso, words,
                                      &sum_overflow);
  char text[96];
  snprintf(text, sizeof text, "tau %s from sums", name);
  int same = created == jets && sent == count && sum_overflow == overflow;
  for (int t = 0; t < 8; t++) same &= words[t] == tau_objects[18 + t];
  check(text, same);
}

static void check_taus(const char *name, int count, int overflow,
                       const unsigned long long *expected) {
  for (int i = tau_ranks; i < 128; i++) rank_words[i] = 0;
  bpf_model_objects_from_ranks(rank_words, 8, tau_jet_pt_min, tau_signal, tau_pt_min, tau_pi0,
                               tau_iso, tau_objects);
  char text[96];
  snprintf(text, sizeof text, "tau %s count", name);
  check_value(text, (tau_objects[1] >> 35) & 15, (unsigned long long)count);
  snprintf(text, sizeof text, "tau %s overflow", name);
  check_value(text, (tau_objects[1] >> 33) & 1, (unsigned long long)overflow);
  for (int t = 0; t < 8; t++) {
    snprintf(text, sizeof text, "tau %s word %d", name, 18 + t);
    check_value(text, tau_objects[18 + t], t < count ? expected[t] : 0);
  }
  check_taus_from_sums(name, count, overflow);
}

static unsigned sum_prongs[16], sum_charged[16], sum_photons[16];
static int sum_charge[16], sum_lepton[16];

static int run_sums(void) {
  for (int i = tau_ranks; i < 128; i++) rank_words[i] = 0;
  return bpf_model_tau_sums_from_ranks(rank_words, 8, tau_signal, sum_prongs, sum_charge,
                                       sum_charged, sum_photons, sum_lepton);
}

static void test_taus(void) {
  unsigned long long expected[8];

  // Worked example: tau pT 60 + 20 + 16 = 96, isolation 140 - 96 = 44, 11264 > 6144
  tau_start();
  put(60, 0, 0, 1, 0);
  put(44, 30, 0, 4, 0);
  put(20, 5, 5, 5, 0);
  put(16, -10, 3, 5, 0);
  expected[0] = tau_word(96, 0, 0, 1, 0, 0, 44);
  check_taus("worked example", 1, 0, expected);
  check_value("tau worked example jet word 1", tau_objects[1],
              140ull << 44 | 1ull << 39 | 1ull << 35);
  check("tau worked example sums", run_sums() == 1 && sum_prongs[0] == 1 &&
                                       sum_charge[0] == -1 && sum_charged[0] == 60 &&
                                       sum_photons[0] == 36 && sum_lepton[0] == 0);

  // One prong, photons just below and exactly at TAU_PI0_PT
  tau_start();
  put(90, 100, 200, 1, 1);
  put(9, 100, 210, 5, 0);
  expected[0] = tau_word(99, 100, 200, 0, 1, 1, 0);
  check_taus("one prong, photon 9", 1, 0, expected);
  tau_start();
  put(90, 100, 200, 1, 1);
  put(10, 100, 210, 5, 0);
  expected[0] = tau_word(100, 100, 200, 1, 1, 1, 0);
  check_taus("one prong, photon 10", 1, 0, expected);
  tau_start();
  put(90, 100, 200, 1, 1);
  put(6, 90, 200, 5, 0);
  put(4, 110, 200, 5, 0);
  check_taus("one prong, photons 6 and 4", 1, 0, expected);

  // Three prongs with charges +1, -1, +3 and -3
  static const int three[4][3] = {{1, 1, 0}, {0, 0, 1}, {1, 1, 1}, {0, 0, 0}};
  static const char *three_name[4] = {"three prongs +1", "three prongs -1", "three prongs +3",
                                      "three prongs -3"};
  for (int c = 0; c < 4; c++) {
    tau_start();
    put(50, 0, 0, 1, three[c][0]);
    put(30, 10, 0, 1, three[c][1]);
    put(20, 0, 10, 1, three[c][2]);
    expected[0] = tau_word(100, 0, 0, 2, c == 0, 1, 0);
    check_taus(three_name[c], c < 2, 0, expected);
  }
  check("tau three prongs -3 sums", run_sums() == 1 && sum_prongs[0] == 3 &&
                                        sum_charge[0] == -3 && sum_charged[0] == 100);

  // Two, four, five and seven charged hadrons. Five with charge +1 and seven with +7, which is
  // -1 in 3 bits, are no taus because N is 4.
  static const int many[4] = {2, 4, 5, 7};
  static const char *many_name[4] = {"two charged hadrons", "four charged hadrons",
                                     "five charged hadrons", "seven charged hadrons"};
  for (int c = 0; c < 4; c++) {
    tau_start();
    for (int i = 0; i < many[c]; i++) {
      int charge = many[c] == 5 ? i < 3 : many[c] == 7 ? 1 : i == 0;
      put(60 - i, i, 0, 1, charge);
    }
    check_taus(many_name[c], 0, 0, expected);
    char text[64];
    snprintf(text, sizeof text, "tau %s sums", many_name[c]);
    int charge = many[c] == 2 ? 0 : many[c] == 4 ? -2 : many[c] == 5 ? 1 : 7;
    check(text, run_sums() == 1 && sum_prongs[0] == (unsigned)(many[c] < 4 ? many[c] : 4) &&
                    sum_charge[0] == charge);
  }

  // Electron and muon in the signal cone veto the tau, an electron outside it does not
  tau_start();
  put(90, 0, 0, 1, 1);
  put(5, 5, 0, 2, 1);
  check_taus("electron in the cone", 0, 0, expected);
  check("tau electron sums", run_sums() == 1 && sum_lepton[0] == 1 && sum_charged[0] == 90);
  tau_start();
  put(90, 0, 0, 1, 1);
  put(5, 0, -5, 3, 0);
  check_taus("muon in the cone", 0, 0, expected);
  tau_start();
  put(90, 0, 0, 1, 1);
  put(5, 30, 0, 2, 1);
  expected[0] = tau_word(90, 0, 0, 0, 1, 1, 5);
  check_taus("electron outside the signal cone", 1, 0, expected);

  // A charged hadron on the edge of a signal cone of 400 and one unit outside it
  tau_start();
  tau_signal = 400;
  put(90, 0, 0, 1, 1);
  put(20, 20, 0, 1, 0);
  check_taus("charged hadron at dr2 400", 0, 0, expected);
  tau_start();
  tau_signal = 400;
  put(90, 0, 0, 1, 1);
  put(20, 20, 1, 1, 0);
  expected[0] = tau_word(90, 0, 0, 0, 1, 1, 20);
  check_taus("charged hadron at dr2 401", 1, 0, expected);

  // Isolation bound 256 x 25 = 64 x 100. The neutral hadron is inside the signal cone and still
  // only adds to the isolation.
  tau_start();
  put(100, 0, 0, 1, 1);
  put(25, 0, 10, 4, 0);
  expected[0] = tau_word(100, 0, 0, 0, 1, 1, 25);
  check_taus("isolation at the bound", 1, 0, expected);
  tau_start();
  put(100, 0, 0, 1, 1);
  put(26, 0, 10, 4, 0);
  expected[0] = tau_word(100, 0, 0, 0, 1, 0, 26);
  check_taus("isolation one over", 1, 0, expected);

  // Tau pT at TAU_PT_MIN and one below
  tau_start();
  put(70, -200, 300, 1, 0);
  put(10, -200, 310, 5, 0);
  expected[0] = tau_word(80, -200, 300, 1, 0, 1, 0);
  check_taus("tau pT 80", 1, 0, expected);
  tau_start();
  put(70, -200, 300, 1, 0);
  put(9, -200, 310, 5, 0);
  check_taus("tau pT 79", 0, 0, expected);
  check_value("tau pT 79 jet still sent", (tau_objects[1] >> 39) & 31, 1);

  // A photon at dr2 8402 (91, 11) is in the signal cone for TAU_SIGNAL_DR2 of 8402 and above,
  // values above 8403 included
  static const unsigned wide[4] = {65535, 16484, 8403, 8402};
  for (int c = 0; c < 5; c++) {
    tau_start();
    tau_signal = c < 4 ? wide[c] : 8401;
    put(90, 0, 0, 1, 1);
    put(12, 91, 11, 5, 0);
    expected[0] = c < 4 ? tau_word(102, 0, 0, 1, 1, 1, 0) : tau_word(90, 0, 0, 0, 1, 1, 12);
    char text[64];
    snprintf(text, sizeof text, "TAU_SIGNAL_DR2 %u", tau_signal);
    check_taus(text, 1, 0, expected);
  }

  // Saturated sums: PC 65535, PG 40000, tau pT 65535
  tau_start();
  put(65535, 0, 0, 1, 0);
  put(40000, 0, 5, 5, 0);
  expected[0] = tau_word(65535, 0, 0, 1, 0, 1, 0);
  check_taus("saturated", 1, 0, expected);

  // A tau whose jet is not sent
  tau_start();
  tau_jet_pt_min = 200;
  put(100, 400, -400, 1, 1);
  expected[0] = tau_word(100, 400, -400, 0, 1, 1, 0);
  check_taus("jet below JET_PT_MIN", 1, 0, expected);
  check_value("tau jet below JET_PT_MIN jets sent", (tau_objects[1] >> 39) & 31, 0);

  // Eight and nine taus of pT 180 down to 110 and 100
  for (int count = 8; count <= 9; count++) {
    tau_start();
    for (int i = 0; i < count; i++) put(180 - 10 * i, -800 + 200 * i, 0, 1, 1);
    for (int t = 0; t < 8; t++) expected[t] = tau_word(180 - 10 * t, -800 + 200 * t, 0, 0, 1, 1, 0);
    check_taus(count == 8 ? "eight taus" : "nine taus", 8, count == 9, expected);
  }
  check_value("tau nine taus word 1", tau_objects[1],
              1260ull << 44 | 9ull << 39 | 8ull << 35 | 1ull << 33);

  // Jet order A then B, tau order B then A. The tau of A keeps its seed axis, not the position of
  // its charged hadron.
  tau_start();
  put(140, 0, 0, 4, 0);
  put(120, 500, 0, 1, 1);
  put(85, 0, 10, 1, 0);
  expected[0] = tau_word(120, 500, 0, 0, 1, 1, 0);
  expected[1] = tau_word(85, 0, 0, 0, 0, 0, 140);
  check_taus("tau pT order", 2, 0, expected);
  check_value("tau pT order first jet", tau_objects[2] >> 47, 1ull << 16 | 225);

  // Tau pT tie: B was created first and is sent first, although the jet of A is sent first
  tau_start();
  put(100, 300, 0, 1, 1);
  put(80, -300, 0, 1, 0);
  put(30, -300, 10, 4, 0);
  put(20, -300, -10, 5, 0);
  expected[0] = tau_word(100, 300, 0, 0, 1, 1, 0);
  expected[1] = tau_word(100, -300, 0, 1, 0, 0, 30);
  check_taus("tau pT tie", 2, 0, expected);
  check_value("tau pT tie first jet", (tau_objects[2] >> 36) & 0x7FF, -300 & 0x7FF);

  // The charged hadron at (0, 85) joins A and lies in the signal cone of B only
  tau_start();
  put(100, 0, 0, 1, 1);
  put(95, 0, 100, 1, 1);
  put(30, 0, 85, 1, 0);
  expected[0] = tau_word(100, 0, 0, 0, 1, 0, 30);
  expected[1] = tau_word(95, 0, 100, 0, 1, 1, 0);
  check_taus("candidate of another jet", 2, 0, expected);
  check("tau candidate of another jet sums",
        run_sums() == 2 && sum_prongs[0] == 1 && sum_prongs[1] == 1 && sum_charged[1] == 95);

  // Across the phi seam: dphi from 715 to -715 is 10
  tau_start();
  put(90, 0, 715, 1, 1);
  put(15, 0, -715, 5, 0);
  expected[0] = tau_word(105, 0, 715, 1, 1, 1, 0);
  check_taus("across the phi seam", 1, 0, expected);
  tau_start();
  put(90, 0, 715, 1, 1);
  put(15, 0, -715, 1, 0);
  check_taus("charged hadron across the phi seam", 0, 0, expected);

  // The 3-bit charge is only looked at while N is at most 3
  static const unsigned prongs[2] = {4, 4};
  static const int charge[2] = {1, -1};
  static const unsigned charged[2] = {200, 200};
  static const unsigned photons[2] = {0, 0};
  static const int lepton[2] = {0, 0};
  static const unsigned pt[2] = {200, 200};
  static const int eta[2] = {0, 300};
  static const int phi[2] = {0, 0};
  int overflow = -1;
  check("tau four prongs with charge 1",
        bpf_model_taus_from_jets(2, pt, eta, phi, prongs, charge, charged, photons, lepton, 80,
                                 10, 64, expected, &overflow) == 0 &&
            overflow == 0 && expected[0] == 0);
}

// Objects link of a direct event: trailer fields and a lost candidate
static void test_objects_link(void) {
  static unsigned long long link2[66];
  bpf_model_init(0);
  clear_payload();
  payload[0 * 16 + 0] = track_word(80, 10, 20, 0, 1, 7);
  payload[1 * 16 + 0] = track_word(40, 12, 25, 0, 0, 7);
  tag[0] = 593;
  tag[1] = 3563;
  tag[2] = 0xABCDEF;
  tag[3] = 1;
  bpf_model_event_direct(payload, 0, tag, words);
  bpf_model_event_objects(link2);
  check_value("objects trailer CRC", link2[65] >> 32, bitwise_crc(link2, 65));
  check_value("objects trailer tag", link2[65] & 0xFFFFFFFFull,
              1ull << 31 | 593ull << 19 | 3563ull << 7 | (0xABCDEF & 0x7F));
  int nulls = 1;
  for (int w = 26; w < 65; w++) nulls &= link2[w] == 0;
  check("objects null words", nulls);
  check_value("objects scalar sum", link2[0] & 0xFFFFF, 120);
  check_value("objects one jet sent", link2[1], 120ull << 44 | 1ull << 39);
  check_value("objects jet word", link2[2],
              1ull << 63 | 120ull << 47 | 10ull << 36 | 20ull << 25 | 2ull << 17);

  // A lost rank adds nothing. Both tracks are in region 1.
  unsigned lost[3] = {0, 1, 0};
  bpf_model_event_lost(lost, words);
  bpf_model_event_objects(link2);
  check_value("objects with rank 0 lost", link2[0] & 0xFFFFF, 40);
}

// Jet registers over an orbit boundary, small build, bc0 at clock 10 and every link sending good
// frames. Event A holds 18 photons of pT 100 in separate cones, event B photons of pT 200 and 40.
// Orbit 0 runs on the reset bank (8, 60). The commit puts (150, 300) in bank 1, which orbit 1
// uses, and the shadow returns to (8, 60) before the flip. Event B of orbit 0 slot 9 loses output
// rank 1 to a double-bit error in the output buffer of link 1.
static int jet_content(unsigned orbit, unsigned slot) {
  if (orbit == 0) return slot == 6 || slot == 8 ? 1 : slot == 9 ? 2 : 0;
  return slot == 6 ? 1 : slot == 7 ? 2 : 0;
}

static void jet_clock(void) {
  static unsigned long long rows[62];
  unsigned long long t = bpf_model_clock_count();
  if (t < 10) {
    bpf_model_clock(0, 0, 0, 0, 0x3F, link_data);
    return;
  }
  unsigned orbit = (unsigned)((t - 10) / 39204);
  unsigned phase = (unsigned)((t - 10) % 39204);
  unsigned slot = phase / 66;
  unsigned offset = phase % 66;
  if (offset == 0) {
    for (int link = 0; link < 6; link++) {
      memset(rows, 0, sizeof rows);
      int content = link == 4 ? jet_content(orbit, slot) : 0;
      if (content == 1) {
        for (int i = 0; i < 18; i++) {
          rows[i] = calo_word(100, -750 + 300 * (i % 6), -480 + 480 * (i / 6));
        }
      } else if (content == 2) {
        rows[0] = calo_word(200, 0, 0);
        rows[1] = calo_word(40, 0, 480);
      }
      build_frame(link, 6 * slot, orbit, rows);
    }
  }
  unsigned valid = offset < 64 ? 0x3F : 0;
  unsigned ctrl = offset == 0 || offset == 63 ? 0x3F : 0;
  for (int link = 0; link < 6; link++) link_data[link] = offset < 64 ? frames[link][offset] : 0;
  bpf_model_clock(phase == 0, 0, valid, ctrl, 0x3F, link_data);
}

static int jet_events;

static void jet_run_to(unsigned long long clock) {
  static unsigned long long link2[66];
  unsigned long long word0;
  while (bpf_model_clock_count() <= clock) {
    jet_clock();
    while (bpf_model_event_ready()) {
      bpf_model_pop_event(&word0, words, tag);
      bpf_model_event_objects(link2);
      int content = jet_content(tag[2], tag[0]);
      if (tag[2] > 1 || tag[0] < 6 || !content) continue;
      jet_events++;
      check_value("jet bank epoch", tag[3], tag[2]);
      check_value("jet bank objects trailer epoch", (link2[65] >> 31) & 1, tag[2]);
      unsigned long long expected;
      if (tag[2] == 1) {
        expected = 0;
      } else if (content == 1) {
        expected = 1600ull << 44 | 16ull << 39 | 1ull << 34;
      } else {
        expected = 200ull << 44 | 1ull << 39;
      }
      check_value(tag[2] ? "jet bank 1 word 1" : "jet bank 0 word 1", link2[1], expected);

      // Orbit 0 slot 9 loses output rank 1 in the output buffer of link 1
      int lost = tag[2] == 0 && tag[0] == 9;
      check_value("objects late error bits", (link2[65] >> 29) & 3, lost);
      check_value("link 1 late error bit", (words[131] >> 30) & 1, lost);
      if (lost) {
        check_value("rank lost in the output buffer", words[67], 0);
        check_value("objects keep the lost rank", link2[0] & 0xFFFFF, 240);
        check_value("objects trailer CRC with a late error", link2[65] >> 32,
                    bitwise_crc(link2, 65));
      }
    }
  }
}

static void test_jet_registers(void) {
  bpf_model_init(0);
  jet_events = 0;
  memset(link_data, 0, sizeof link_data);
  int pslverr;
  check("JET_SEED_PT write", bpf_model_apb_write(0x080, 0xABCDE) == 0);
  check_value("JET_SEED_PT read back", bpf_model_apb_read(0x080, &pslverr), 0xBCDE);
  bpf_model_apb_write(0x080, 8);
  unsigned long long deadline = 10 + 66 * 9 + 72;
  bpf_model_mem_flip(2, 1, 1 << 6 | 0, 5, deadline + 370);
  bpf_model_mem_flip(2, 1, 1 << 6 | 0, 60, deadline + 370);

  // Slot 6 starts on clock 406, its trailer leaves on clock 942
  jet_run_to(941);
  check_value("JET_OVERFLOW before the trailer", bpf_model_apb_read(0x750, &pslverr), 0);
  jet_run_to(942);
  check_value("JET_OVERFLOW on the trailer clock", bpf_model_apb_read(0x750, &pslverr), 1);
  check_value("EVENTS on the trailer clock", bpf_model_apb_read(0x74C, &pslverr), 7);
  bpf_model_apb_write(0x008, 4);
  check_value("JET_OVERFLOW cleared", bpf_model_apb_read(0x750, &pslverr), 0);
  jet_run_to(10 + 66 * 8 + 536);
  check_value("JET_OVERFLOW after the clear", bpf_model_apb_read(0x750, &pslverr), 1);
  check_value("EVENTS after the clear", bpf_model_apb_read(0x74C, &pslverr), 2);

  jet_run_to(3000);
  bpf_model_apb_write(0x080, 150);
  bpf_model_apb_write(0x084, 300);
  bpf_model_apb_write(0x008, 1);
  check("jet registers locked", bpf_model_apb_write(0x084, 7) == 1);
  jet_run_to(4000);
  check("jet commit determined", bpf_model_commit_complete() == 0);
  bpf_model_apb_write(0x080, 8);
  bpf_model_apb_write(0x084, 60);
  check_value("JET_SEED_PT shadow after the copy", bpf_model_apb_read(0x080, &pslverr), 8);
  check_value("JET_PT_MIN shadow after the copy", bpf_model_apb_read(0x084, &pslverr), 60);
  jet_run_to(10 + 39204 + 66 * 8 + 536);
  check_value("JET_OVERFLOW with the new bank", bpf_model_apb_read(0x750, &pslverr), 1);
  check_value("jet bank events", (unsigned long long)jet_events, 5);
  check("jet registers no ambiguity", bpf_model_ambiguity_count() == 0);
}

// Tau registers over an orbit boundary, set up as for the jet registers. Event A holds nine
// tracks of pT 180 down to 100 in separate cones, so nine one-prong taus, event B none. Orbit 0
// runs on the reset bank. The commit puts TAU_PT_MIN 175 and TAU_PI0_PT 0 in bank 1, which
// orbit 1 uses, so only the tau of 180 is left and its mode is 1 without any photon.
static int tau_content(unsigned orbit, unsigned slot) {
  if (orbit == 0) return slot == 6 || slot == 8 ? 1 : slot == 7 ? 2 : 0;
  return slot == 6 ? 1 : 0;
}

static void tau_track(int i, int *eta, int *phi) {
  *eta = -750 + 300 * (i % 6);
  *phi = -480 + 480 * (i / 6);
}

static void tau_clock(void) {
  static unsigned long long rows[62];
  unsigned long long t = bpf_model_clock_count();
  if (t < 10) {
    bpf_model_clock(0, 0, 0, 0, 0x3F, link_data);
    return;
  }
  unsigned orbit = (unsigned)((t - 10) / 39204);
  unsigned phase = (unsigned)((t - 10) % 39204);
  unsigned slot = phase / 66;
  unsigned offset = phase % 66;
  if (offset == 0) {
    for (int link = 0; link < 6; link++) {
      memset(rows, 0, sizeof rows);
      if (link == 0 && tau_content(orbit, slot) == 1) {
        for (int i = 0; i < 9; i++) {
          int eta, phi;
          tau_track(i, &eta, &phi);
          rows[i] = track_word(180 - 10 * i, eta, phi, 0, 1, 7);
        }
      }
      build_frame(link, 6 * slot, orbit, rows);
    }
  }
  unsigned valid = offset < 64 ? 0x3F : 0;
  unsigned ctrl = offset == 0 || offset == 63 ? 0x3F : 0;
  for (int link = 0; link < 6; link++) link_data[link] = offset < 64 ? frames[link][offset] : 0;
  bpf_model_clock(phase == 0, 0, valid, ctrl, 0x3F, link_data);
}

static int tau_events;

static void tau_run_to(unsigned long long clock) {
  static unsigned long long link2[66];
  unsigned long long word0;
  while (bpf_model_clock_count() <= clock) {
    tau_clock();
    while (bpf_model_event_ready()) {
      bpf_model_pop_event(&word0, words, tag);
      bpf_model_event_objects(link2);
      int content = tau_content(tag[2], tag[0]);
      if (tag[2] > 1 || !content) continue;
      tau_events++;
      if (content == 2) {
        check_value("tau bank empty event word 1", link2[1], 0);
        continue;
      }
      int eta, phi;
      tau_track(0, &eta, &phi);
      if (tag[2] == 1) {
        check_value("tau bank 1 word 1", link2[1], 1260ull << 44 | 9ull << 39 | 1ull << 35);
        check_value("tau bank 1 tau", link2[18], tau_word(180, eta, phi, 1, 1, 1, 0));
        check_value("tau bank 1 unused tau", link2[19], 0);
        continue;
      }
      check_value("tau bank 0 word 1", link2[1],
                  1260ull << 44 | 9ull << 39 | 8ull << 35 | 1ull << 33);
      for (int t = 0; t < 8; t++) {
        tau_track(t, &eta, &phi);
        check_value("tau bank 0 tau", link2[18 + t], tau_word(180 - 10 * t, eta, phi, 0, 1, 1, 0));
      }
      check_value("tau bank 0 objects trailer CRC", link2[65] >> 32, bitwise_crc(link2, 65));
    }
  }
}

static void test_tau_registers(void) {
  static const unsigned addr[4] = {0x088, 0x08C, 0x090, 0x094};
  static const unsigned reset[4] = {525, 80, 10, 64};
  static const char *name[4] = {"TAU_SIGNAL_DR2", "TAU_PT_MIN", "TAU_PI0_PT", "TAU_ISO"};
  char text[64];
  int pslverr;
  bpf_model_init(0);
  tau_events = 0;
  memset(link_data, 0, sizeof link_data);
  for (int r = 0; r < 4; r++) {
    snprintf(text, sizeof text, "%s reset", name[r]);
    check_value(text, bpf_model_apb_read(addr[r], &pslverr), reset[r]);
    snprintf(text, sizeof text, "%s write", name[r]);
    check(text, bpf_model_apb_write(addr[r], 0xFFFF0000u | (0x1111u * (unsigned)(r + 1))) == 0);
    snprintf(text, sizeof text, "%s masked", name[r]);
    check_value(text, bpf_model_apb_read(addr[r], &pslverr), 0x1111u * (unsigned)(r + 1));
  }
  bpf_model_apb_reset();
  for (int r = 0; r < 4; r++) {
    snprintf(text, sizeof text, "%s after an APB reset", name[r]);
    check_value(text, bpf_model_apb_read(addr[r], &pslverr), reset[r]);
  }
  check_value("TAU_OVERFLOW reset", bpf_model_apb_read(0x754, &pslverr), 0);
  check("TAU_OVERFLOW read-only", bpf_model_apb_write(0x754, 1) == 1);

  // Slot 6 starts on clock 406, its trailer leaves on clock 942
  tau_run_to(941);
  check_value("TAU_OVERFLOW before the trailer", bpf_model_apb_read(0x754, &pslverr), 0);
  tau_run_to(942);
  check_value("TAU_OVERFLOW on the trailer clock", bpf_model_apb_read(0x754, &pslverr), 1);
  check_value("JET_OVERFLOW beside TAU_OVERFLOW", bpf_model_apb_read(0x750, &pslverr), 0);
  bpf_model_apb_write(0x008, 4);
  check_value("TAU_OVERFLOW cleared", bpf_model_apb_read(0x754, &pslverr), 0);
  tau_run_to(10 + 66 * 8 + 536);
  check_value("TAU_OVERFLOW after the clear", bpf_model_apb_read(0x754, &pslverr), 1);

  tau_run_to(3000);
  bpf_model_apb_write(0x08C, 175);
  bpf_model_apb_write(0x090, 0);
  bpf_model_apb_write(0x008, 1);
  check("tau registers locked", bpf_model_apb_write(0x094, 7) == 1);
  tau_run_to(4000);
  check("tau commit determined", bpf_model_commit_complete() == 0);
  bpf_model_apb_write(0x08C, 80);
  bpf_model_apb_write(0x090, 10);
  check_value("TAU_PT_MIN shadow after the copy", bpf_model_apb_read(0x08C, &pslverr), 80);
  tau_run_to(10 + 39204 + 66 * 6 + 536);
  check_value("TAU_OVERFLOW with the new bank", bpf_model_apb_read(0x754, &pslverr), 1);
  check_value("tau bank events", (unsigned long long)tau_events, 4);
  check("tau registers no ambiguity", bpf_model_ambiguity_count() == 0);
}

int bpf_model_selftest(void) {
  failures = 0;
  checks = 0;
  test_crc();
  test_tables();
  test_pu_terms();
  test_weight_case();
  test_weight_bound();
  test_region_slots();
  test_large_regions();
  test_wrap_invalid_vertex();
  test_lost_candidates();
  test_unread_words();
  test_event_buffer_halves();
  test_vertex_floor();
  test_linking_tie();
  test_clock_level();
  test_output_and_skip();
  test_late_bc0();
  test_commit_epoch();
  test_registers();
  test_met();
  test_jets();
  test_taus();
  test_objects_link();
  test_jet_registers();
  test_tau_registers();
  printf("model_selftest: %d checks, %d failures\n", checks, failures);
  return failures;
}
