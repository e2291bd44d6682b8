// Shared state and helpers of the reference model
#ifndef BPF_MODEL_INTERNAL_H
#define BPF_MODEL_INTERNAL_H

#include <stdint.h>

#include "bpf_model.h"

enum { KIND_TRACK, KIND_HADRONIC, KIND_EM, KIND_MUON, KINDS };
enum { STATE_DOWN, STATE_HUNTING, STATE_QUALIFYING, STATE_ACTIVE };
enum { VERDICT_MISSING, VERDICT_CRC, VERDICT_ID, VERDICT_GOOD };
enum { COPY_NONE, COPY_CORE, COPY_HALO };

#define ORBIT_CLOCKS 39204
#define SLOT_CLOCKS 66
#define SLOTS_PER_ORBIT 594
#define DESKEW_CLOCKS 72
#define HEADER_WINDOW 8
#define CROSSINGS 3564
#define MAX_OBJECTS (BPF_MODEL_ROWS * BPF_MODEL_MAX_LINKS)

// Error word bits
#define ERROR_CRC_LSB 0
#define ERROR_ID_LSB 16
#define ERROR_MISSING_LSB 32
#define ERROR_OVERFLOW_LSB 48
#define ERROR_ECC_BIT 57
#define ERROR_RESYNC_BIT 58
#define ERROR_SKIPPED_BIT 59
#define ERROR_BC0_BIT 60

// One configuration bank, as register values with unused bits cleared
typedef struct {
  uint32_t link_mask;
  uint32_t timing;
  uint32_t link_qual;
  uint32_t vtx_cut;
  uint32_t vtx_sat;
  uint32_t link_limit;
  uint32_t pu_zcut;
  uint32_t neutral_pt_min;
  uint32_t disp_d0;
  uint32_t disp_zcut;
  uint32_t pu_median[8];
  uint32_t pu_invrms[8];
  uint32_t res_thr[64];
  uint32_t jet_seed_pt;
  uint32_t jet_pt_min;
  uint32_t tau_signal_dr2;
  uint32_t tau_pt_min;
  uint32_t tau_pi0_pt;
  uint32_t tau_iso;
} bpf_config_t;

// Thresholds of the event objects, 16-bit register values
typedef struct {
  unsigned jet_seed_pt;
  unsigned jet_pt_min;
  unsigned tau_signal_dr2;
  unsigned tau_pt_min;
  unsigned tau_pi0_pt;
  unsigned tau_iso;
} bpf_object_config_t;

typedef struct {
  int large;
  int links;
  int regions;
  int eta_rows;
  int kind_of_link[BPF_MODEL_MAX_LINKS];
} bpf_build_t;

typedef struct {
  unsigned slot;
  unsigned crossing;
  unsigned orbit;
  unsigned epoch;
} bpf_tag_t;

typedef struct {
  int kind;
  int row;
  int link;
  uint64_t word;
  int pt;
  int eta;
  int phi;
  int z0;
  int charge;
  int quality;
  int d0;
  int displaced;
  int core_region;
  int core_slot;
} bpf_object_t;

// Everything the event level leaves behind for the side-information accessors
typedef struct {
  uint64_t words[BPF_MODEL_EVENT_WORDS];
  bpf_tag_t tag;
  uint64_t error;
  int vertex_valid;
  int vertex_z;
  int vertex_frac;
  int64_t sum_w;
  int64_t sum_z;
  unsigned region_counts[BPF_MODEL_MAX_REGIONS][2 * KINDS];
  unsigned region_stored[BPF_MODEL_MAX_REGIONS][KINDS];
  int cluster_copy[BPF_MODEL_MAX_REGIONS][24];
  unsigned cluster_et[BPF_MODEL_MAX_REGIONS][24];
  unsigned cluster_charged[BPF_MODEL_MAX_REGIONS][24];
  unsigned cluster_neutral[BPF_MODEL_MAX_REGIONS][24];
  int object_count;
  bpf_object_t objects[MAX_OBJECTS];
  int ranked_count[BPF_MODEL_MAX_REGIONS];
  int ranked_pt[BPF_MODEL_MAX_REGIONS][32];
  uint64_t ranked_word[BPF_MODEL_MAX_REGIONS][32];
  int out_region[128];
  int out_rank[128];
  bpf_object_config_t object_config;
  int jet_overflow;
  int tau_overflow;
  uint64_t object_words[BPF_MODEL_FRAME_WORDS];
} bpf_event_result_t;

extern bpf_build_t bpf_build;

// Configuration fields
void bpf_config_reset(bpf_config_t *config);
unsigned bpf_config_frame_offset(const bpf_config_t *config);
unsigned bpf_config_bx_offset(const bpf_config_t *config);
unsigned bpf_config_qual_count(const bpf_config_t *config);
unsigned bpf_config_err_limit(const bpf_config_t *config);

// Tables, CRC and the pile-up weight
void bpf_tables_build(void);
extern uint32_t bpf_table_t[64];
extern uint32_t bpf_table_k[64];
extern uint32_t bpf_table_g[257];
extern uint32_t bpf_table_e[257];
uint64_t bpf_pu_term(unsigned pt, unsigned dr2);
uint32_t bpf_crc32_words(const uint64_t *words, int count);
int bpf_weight(int count, const unsigned *pt, const unsigned *dr2, int64_t median, unsigned invrms,
               int64_t *alpha);

// Signed field of a word
int64_t bpf_field_signed(uint64_t word, int msb, int lsb);
uint64_t bpf_field(uint64_t word, int msb, int lsb);

// Build description
void bpf_build_set(int large);

// Event level: payload is [row * 16 + link], zero for null or undelivered words
void bpf_event_process(const uint64_t *payload, const bpf_config_t *config, const bpf_tag_t *tag,
                       uint64_t error, bpf_event_result_t *result);
// Global sort of the ranked words into the output ranks, with the ranks of region r set in
// lost[r] lost to a double-bit error (lost may be NULL)
void bpf_event_merge(bpf_event_result_t *result, const uint32_t *lost);

// Objects link words from the output ranks in result->words and the thresholds in
// result->object_config, with clear late error bits in the trailer
void bpf_objects_build(bpf_event_result_t *result);
// Trailer of the objects link again, with the late error bits of links 0 and 1
void bpf_objects_seal(bpf_event_result_t *result, int late0, int late1);

// Memory errors, applied by the front end around the event level
enum { BPF_MEM_EVENT, BPF_MEM_CANDIDATE, BPF_MEM_OUTPUT, BPF_MEM_BUFFERS };
void bpf_mem_reset(void);
void bpf_mem_clear(void);
int bpf_mem_counter(unsigned addr, uint32_t *value);
void bpf_mem_header(int link, unsigned parity);
void bpf_mem_write(int link, unsigned parity, int row, uint64_t clock);
void bpf_mem_verdict(int link, unsigned parity, int delivered, int masked);
uint64_t bpf_mem_release(uint64_t deadline, unsigned parity, const int *delivered,
                         uint64_t *payload);
void bpf_mem_send(bpf_event_result_t *result);

#endif
