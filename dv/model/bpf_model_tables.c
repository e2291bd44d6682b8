// Constant tables, CRC-32, pile-up weight and configuration fields
#include <math.h>

#include "bpf_model_internal.h"

uint32_t bpf_table_t[64];
uint32_t bpf_table_k[64];
uint32_t bpf_table_g[257];
uint32_t bpf_table_e[257];
static int tables_ready;

void bpf_tables_build(void) {
  if (tables_ready) return;
  for (int i = 0; i < 64; i++) {
    double n = 8192.0 + 128.0 * i;
    double gap = 1.0 / sqrt(n) - 1.0 / sqrt(n + 128.0);
    double chord = 134217728.0 * gap * gap;
    bpf_table_t[i] = (uint32_t)floor(134217728.0 / n - chord / 2.0);
    bpf_table_k[i] = (uint32_t)floor(134217728.0 / n - 134217728.0 / (n + 128.0) + 0.5);
  }
  for (int i = 0; i <= 256; i++) {
    bpf_table_g[i] = (uint32_t)floor(log(1.0 + i / 256.0) * 65536.0 + 0.5);
    bpf_table_e[i] = (uint32_t)floor(erf(i / 64.0 / sqrt(2.0)) * 65536.0 + 0.5);
  }
  tables_ready = 1;
}

uint64_t bpf_field(uint64_t word, int msb, int lsb) {
  int width = msb - lsb + 1;
  uint64_t mask = width == 64 ? ~0ull : (1ull << width) - 1;
  return (word >> lsb) & mask;
}

int64_t bpf_field_signed(uint64_t word, int msb, int lsb) {
  int width = msb - lsb + 1;
  uint64_t value = bpf_field(word, msb, lsb);
  if (value >> (width - 1)) return (int64_t)value - (int64_t)(1ull << width);
  return (int64_t)value;
}

// CRC-32 of zlib, words as eight bytes with the least significant byte first
uint32_t bpf_crc32_words(const uint64_t *words, int count) {
  static uint32_t table[256];
  static int ready;
  if (!ready) {
    for (uint32_t n = 0; n < 256; n++) {
      uint32_t c = n;
      for (int k = 0; k < 8; k++) c = (c & 1) ? 0xEDB88320u ^ (c >> 1) : c >> 1;
      table[n] = c;
    }
    ready = 1;
  }
  uint32_t crc = 0xFFFFFFFFu;
  for (int w = 0; w < count; w++) {
    for (int byte = 0; byte < 8; byte++) {
      uint8_t value = (uint8_t)(words[w] >> (8 * byte));
      crc = table[(crc ^ value) & 0xFF] ^ (crc >> 8);
    }
  }
  return ~crc;
}

static int bit_length(uint64_t value) {
  int length = 0;
  while (value) {
    length++;
    value >>= 1;
  }
  return length;
}

uint64_t bpf_pu_term(unsigned pt, unsigned dr2) {
  bpf_tables_build();
  uint64_t p = pt < 4095 ? pt : 4095;
  if (p == 0) return 0;

  // Rounded mantissa of P2, 4096 to 8191
  uint64_t p2 = p * p;
  int c = bit_length(p2);
  uint64_t rounded = ((p2 << 14) + (1ull << c)) >> (c + 1);

  // Inverse of d from the chord table, 8193 to 16383
  uint64_t d = dr2 < 16 ? 16 : dr2;
  int b = bit_length(d);
  uint64_t mantissa = d << (14 - b);
  unsigned i = (unsigned)((mantissa >> 7) & 63);
  unsigned g = (unsigned)(mantissa & 127);
  uint64_t inverse = bpf_table_t[i] - (((uint64_t)bpf_table_k[i] * g) >> 7);

  return ((rounded * inverse) >> 10) << (c - b + 15);
}

int bpf_weight(int count, const unsigned *pt, const unsigned *dr2, int64_t median, unsigned invrms,
               int64_t *alpha) {
  bpf_tables_build();

  // Sum of P2 / d in units of 2^-31
  uint64_t sum = 0;
  for (int j = 0; j < count; j++) sum += bpf_pu_term(pt[j], dr2[j]);
  if (alpha) *alpha = 0;
  if (sum == 0) return 0;

  // Natural log of the sum in units of 2^-16
  int e = bit_length(sum) - 1;
  uint64_t below = e >= 16 ? (sum >> (e - 16)) & 0xFFFF : (sum << (16 - e)) & 0xFFFF;
  unsigned i = (unsigned)(below >> 8);
  unsigned g = (unsigned)(below & 255);
  int64_t a = (int64_t)(e - 31) * 45426 + bpf_table_g[i] +
              (int64_t)(((uint64_t)(bpf_table_g[i + 1] - bpf_table_g[i]) * g) >> 8);
  if (alpha) *alpha = a;

  // Deviation and the erf table
  int64_t deviation = a - median;
  if (deviation <= 0) return 0;
  uint64_t t = (uint64_t)deviation * invrms;
  uint64_t ti = t >> 24;
  uint64_t tf = (t >> 16) & 255;
  if (ti >= 256) return 256;
  uint64_t q = bpf_table_e[ti] + (((uint64_t)(bpf_table_e[ti + 1] - bpf_table_e[ti]) * tf) >> 8);
  return (int)((q + 128) >> 8);
}

// Configuration reset values and fields
void bpf_config_reset(bpf_config_t *config) {
  config->link_mask = 0;
  config->timing = 0;
  config->link_qual = 0x0404;
  config->vtx_cut = 0x00080001;
  config->vtx_sat = 400;
  config->link_limit = 0x14141E;
  config->pu_zcut = 20;
  config->neutral_pt_min = 4;
  config->disp_d0 = 1023;
  config->disp_zcut = 200;
  for (int i = 0; i < 8; i++) {
    config->pu_median[i] = 0x040000;
    config->pu_invrms[i] = 0x2000;
  }
  for (int i = 0; i < 64; i++) config->res_thr[i] = 16;
  config->jet_seed_pt = 8;
  config->jet_pt_min = 60;
  config->tau_signal_dr2 = 525;
  config->tau_pt_min = 80;
  config->tau_pi0_pt = 10;
  config->tau_iso = 64;
}

unsigned bpf_config_frame_offset(const bpf_config_t *config) {
  unsigned value = config->timing & 0x7F;
  return value > 65 ? 65 : value;
}

unsigned bpf_config_bx_offset(const bpf_config_t *config) {
  return ((config->timing >> 16) & 0xFFF) % CROSSINGS;
}

unsigned bpf_config_qual_count(const bpf_config_t *config) {
  unsigned value = config->link_qual & 0xFF;
  return value ? value : 1;
}

unsigned bpf_config_err_limit(const bpf_config_t *config) {
  unsigned value = (config->link_qual >> 8) & 0xFF;
  return value ? value : 1;
}
