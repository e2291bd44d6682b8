// Clock level: timebase, link lanes, link states, registers, commit and event queues
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bpf_model_internal.h"

#define SLOT_RING 4
#define OUTPUT_RING 16
#define COUNTER_MAX 0xFFFFFFFFu

bpf_build_t bpf_build;

typedef struct {
  int live;
  uint64_t start;
  uint64_t deadline;
  unsigned sequence;
  bpf_tag_t tag;
  uint64_t flags;
  int completed[BPF_MODEL_MAX_LINKS];
  uint64_t frame[BPF_MODEL_MAX_LINKS][64];
} slot_t;

typedef struct {
  int state;
  unsigned qualified;
  unsigned errors;
  int open;
  int slot;
  int count;
  uint64_t words[64];
} lane_t;

typedef struct {
  uint64_t word0_clock;
  uint64_t words[BPF_MODEL_EVENT_WORDS];
  uint64_t object_words[BPF_MODEL_FRAME_WORDS];
  int jet_overflow;
  int tau_overflow;
} output_t;

typedef struct event_node {
  struct event_node *next;
  uint64_t word0_clock;
  uint64_t start;
  uint64_t deadline;
  int verdict[BPF_MODEL_MAX_LINKS];
  int state[BPF_MODEL_MAX_LINKS];
  int delivered[BPF_MODEL_MAX_LINKS];
  bpf_event_result_t result;
} event_node_t;

static struct {
  // APB domain
  bpf_config_t shadow;
  int commit_pending;
  int abort_core;
  int config_lost;
  bpf_config_t commit_copy;
  uint64_t commit_clock;

  // Core configuration
  int core_in_reset;
  uint64_t clock;
  bpf_config_t bank[2];
  int epoch;
  int flip_pending;
  int flipped;
  uint64_t last_flip;
  int abort_apb;

  // Timebase
  int running;
  unsigned c;
  unsigned orbit;
  int ocr_seen;
  int resync_request;
  unsigned frame_offset;
  unsigned bx_offset;
  int have_slot;
  uint64_t last_slot_start;
  int recent_slot;
  int skip_pending;
  int bc0_error_seen;
  int resync_active;
  int orbit_started;
  uint64_t last_orbit_start;
  int last_start_missed_bc0;

  // Counters
  uint32_t link_count[BPF_MODEL_MAX_LINKS][4];
  uint32_t region_count[BPF_MODEL_MAX_REGIONS][2 * KINDS];
  uint32_t skipped;
  uint32_t resyncs;
  uint32_t bc0_errors;
  uint32_t events;
  uint32_t jet_overflows;
  uint32_t tau_overflows;

  lane_t lanes[BPF_MODEL_MAX_LINKS];
  slot_t slots[SLOT_RING];
  int next_slot;
  unsigned sequence;

  output_t outputs[OUTPUT_RING];
  int output_count;
  int output_valid[BPF_MODEL_OUTPUT_LINKS];
  int output_ctrl[BPF_MODEL_OUTPUT_LINKS];
  uint64_t output_data[BPF_MODEL_OUTPUT_LINKS];

  event_node_t *head;
  event_node_t *tail;
  event_node_t *popped;
  int ambiguities;
} model;

static void ambiguity(const char *text) {
  model.ambiguities++;
  fprintf(stderr, "bpf_model: clock %llu: %s\n", (unsigned long long)model.clock, text);
}

static void count(uint32_t *counter, uint32_t amount) {
  uint64_t sum = (uint64_t)*counter + amount;
  *counter = sum > COUNTER_MAX ? COUNTER_MAX : (uint32_t)sum;
}

void bpf_build_set(int large) {
  memset(&bpf_build, 0, sizeof bpf_build);
  bpf_build.large = large != 0;
  if (large) {
    static const int kinds[16] = {0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 3};
    bpf_build.links = 16;
    bpf_build.regions = 9;
    bpf_build.eta_rows = 3;
    memcpy(bpf_build.kind_of_link, kinds, sizeof kinds);
  } else {
    static const int kinds[6] = {0, 0, 1, 1, 2, 3};
    bpf_build.links = 6;
    bpf_build.regions = 3;
    bpf_build.eta_rows = 1;
    memcpy(bpf_build.kind_of_link, kinds, sizeof kinds);
  }
}

// Reset and life cycle
static void free_events(void) {
  while (model.head) {
    event_node_t *node = model.head;
    model.head = node->next;
    free(node);
  }
  model.tail = NULL;
}

void bpf_model_core_reset(void) {
  // Events whose trailer has not left are lost with the reset
  event_node_t **link = &model.head;
  model.tail = NULL;
  while (*link) {
    event_node_t *node = *link;
    if (node->word0_clock + 65 >= model.clock) {
      *link = node->next;
      free(node);
    } else {
      model.tail = node;
      link = &node->next;
    }
  }

  if (model.commit_pending) {
    model.commit_pending = 0;
    model.abort_core = 1;
  }
  model.config_lost = 1;
  model.core_in_reset = 1;
  model.clock = 0;
  bpf_config_reset(&model.bank[0]);
  bpf_config_reset(&model.bank[1]);
  model.epoch = 0;
  model.flip_pending = 0;
  model.flipped = 0;
  model.abort_apb = 0;
  model.running = 0;
  model.c = 0;
  model.orbit = 0;
  model.ocr_seen = 0;
  model.resync_request = 0;
  model.have_slot = 0;
  model.recent_slot = -1;
  model.skip_pending = 0;
  model.bc0_error_seen = 0;
  model.resync_active = 0;
  model.orbit_started = 0;
  model.last_start_missed_bc0 = 0;
  memset(model.link_count, 0, sizeof model.link_count);
  memset(model.region_count, 0, sizeof model.region_count);
  model.skipped = model.resyncs = model.bc0_errors = model.events = 0;
  model.jet_overflows = model.tau_overflows = 0;
  memset(model.lanes, 0, sizeof model.lanes);
  memset(model.slots, 0, sizeof model.slots);
  model.next_slot = 0;
  model.sequence = 0;
  model.output_count = 0;
  bpf_mem_reset();
  memset(model.output_valid, 0, sizeof model.output_valid);
  memset(model.output_ctrl, 0, sizeof model.output_ctrl);
  memset(model.output_data, 0, sizeof model.output_data);
}

void bpf_model_apb_reset(void) {
  bpf_config_reset(&model.shadow);
  if (model.commit_pending) model.abort_apb = 1;
  model.commit_pending = 0;
  model.abort_core = 0;
  model.config_lost = 0;
}

void bpf_model_init(int large) {
  bpf_tables_build();
  bpf_build_set(large);
  free_events();
  free(model.popped);
  memset(&model, 0, sizeof model);
  bpf_model_core_reset();
  bpf_model_apb_reset();
  model.abort_core = 0;
  model.config_lost = 0;
  model.abort_apb = 0;
}

// Timebase
static void orbit_start(int late_bc0, int missed_bc0) {
  if (model.ocr_seen) model.orbit = 0;
  else if (!late_bc0) model.orbit = (model.orbit + 1) & 0xFFFFFF;
  model.ocr_seen = 0;
  model.orbit_started = 1;
  model.last_orbit_start = model.clock;
  model.last_start_missed_bc0 = missed_bc0;
  if (model.flip_pending) {
    model.epoch ^= 1;
    model.flip_pending = 0;
    model.flipped = 1;
    model.last_flip = model.clock;
  }
}

static void load_offsets(void) {
  model.frame_offset = bpf_config_frame_offset(&model.bank[model.epoch]);
  model.bx_offset = bpf_config_bx_offset(&model.bank[model.epoch]);
}

static void bc0_error(void) {
  count(&model.bc0_errors, 1);
  model.bc0_error_seen = 1;
  model.resync_request = 1;
}

// Returns 1 when a resynchronization is performed on this clock
static int timebase_step(int bc0, int ocr) {
  if (!model.running) {
    if (!bc0) return 0;
    model.running = 1;
    model.c = 0;
    model.orbit = 0;
    model.ocr_seen = 1;
    orbit_start(0, 0);
    load_offsets();
    model.resync_request = 0;
    count(&model.resyncs, 1);
    return 1;
  }

  if (ocr) model.ocr_seen = 1;
  model.c = model.c + 1 == ORBIT_CLOCKS ? 0 : model.c + 1;
  if (bc0 && model.resync_request) {
    // A late bc0 belongs to the orbit whose start went by without it, so O stays
    int late_bc0 = model.c != 0 && model.last_start_missed_bc0 &&
                   model.clock - model.last_orbit_start < ORBIT_CLOCKS / 2;
    model.c = 0;
    orbit_start(late_bc0, 0);
    load_offsets();
    model.resync_request = 0;
    count(&model.resyncs, 1);
    return 1;
  }
  if (model.c == 0) {
    orbit_start(0, !bc0);
    if (!bc0) bc0_error();
  } else if (bc0) {
    bc0_error();
  }
  return 0;
}

// Slot start on this clock: returns the ring index or -1
static int slot_step(void) {
  if (model.c < model.frame_offset || (model.c - model.frame_offset) % SLOT_CLOCKS) return -1;
  unsigned k = (model.c - model.frame_offset) / SLOT_CLOCKS;
  if (model.have_slot && model.clock - model.last_slot_start < SLOT_CLOCKS) {
    model.skip_pending = 1;
    count(&model.skipped, 1);
    return -1;
  }

  int index = model.next_slot;
  model.next_slot = (model.next_slot + 1) % SLOT_RING;
  slot_t *slot = &model.slots[index];
  if (slot->live) ambiguity("slot ring overrun");
  memset(slot, 0, sizeof *slot);
  slot->live = 1;
  slot->start = model.clock;
  slot->deadline = model.clock + DESKEW_CLOCKS;
  slot->sequence = model.sequence++;
  slot->tag.slot = k;
  slot->tag.crossing = (model.bx_offset + 6 * k) % CROSSINGS;
  slot->tag.orbit = model.orbit;
  slot->tag.epoch = (unsigned)model.epoch;
  model.have_slot = 1;
  model.last_slot_start = model.clock;
  model.recent_slot = index;
  return index;
}

// Link lanes
static void lane_step(int link, int up, int valid, int ctrl, uint64_t data) {
  lane_t *lane = &model.lanes[link];

  // Nothing is received on a down clock, and a header there ends no delivered half
  if (!up) {
    lane->open = 0;
    return;
  }
  if (lane->open && model.clock >= model.slots[lane->slot].deadline) lane->open = 0;
  if (!valid) return;

  if (ctrl) {
    unsigned sync = (unsigned)(data >> 48);
    if (sync == 0xBC5A) {
      lane->open = 0;
      if (model.recent_slot >= 0 &&
          model.clock <= model.slots[model.recent_slot].start + HEADER_WINDOW) {
        lane->open = 1;
        lane->slot = model.recent_slot;
        lane->count = 0;
        lane->words[0] = data;
        bpf_mem_header(link, model.slots[lane->slot].sequence & 1);
      }
    } else if (sync == 0xE7A5) {
      if (lane->open && lane->count == BPF_MODEL_ROWS) {
        slot_t *slot = &model.slots[lane->slot];
        slot->completed[link] = 1;
        memcpy(slot->frame[link], lane->words, 63 * sizeof(uint64_t));
        slot->frame[link][63] = data;
      }
      lane->open = 0;
    } else {
      lane->open = 0;
    }
  } else if (lane->open) {
    // A payload word after the 62nd breaks the frame, as a trailer is due
    if (lane->count == BPF_MODEL_ROWS) {
      lane->open = 0;
    } else {
      const slot_t *slot = &model.slots[lane->slot];
      if (!((model.bank[slot->tag.epoch].link_mask >> link) & 1)) {
        bpf_mem_write(link, slot->sequence & 1, lane->count, model.clock);
      }
      lane->words[1 + lane->count++] = data;
    }
  }
}

static int frame_verdict(const slot_t *slot, int link) {
  if (!slot->completed[link]) return VERDICT_MISSING;
  const uint64_t *frame = slot->frame[link];
  if (bpf_crc32_words(frame, 63) != (uint32_t)frame[63]) return VERDICT_CRC;
  uint64_t header = frame[0];
  if (bpf_field(header, 47, 36) != slot->tag.crossing || bpf_field(header, 35, 12) != slot->tag.orbit ||
      bpf_field(header, 11, 8) != (uint64_t)link) {
    return VERDICT_ID;
  }
  return VERDICT_GOOD;
}

static void lose_lock(int link) {
  model.lanes[link].state = STATE_HUNTING;
  count(&model.link_count[link][3], 1);
}

static void add_event(event_node_t *node) {
  node->next = NULL;
  if (model.tail) {
    model.tail->next = node;
  } else {
    model.head = node;
  }
  model.tail = node;
}

// Verdicts of a slot at its deadline, then the event itself
static void slot_verdict(slot_t *slot, const int *previous, unsigned up) {
  const bpf_config_t *config = &model.bank[slot->tag.epoch];
  event_node_t *node = (event_node_t *)calloc(1, sizeof *node);
  static uint64_t payload[BPF_MODEL_ROWS * BPF_MODEL_MAX_LINKS];
  memset(payload, 0, sizeof payload);
  uint64_t error = slot->flags;

  for (int link = 0; link < bpf_build.links; link++) {
    lane_t *lane = &model.lanes[link];
    int verdict = frame_verdict(slot, link);
    int masked = (config->link_mask >> link) & 1;
    int active = previous[link] == STATE_ACTIVE && ((up >> link) & 1);
    int delivered = !masked && active && verdict == VERDICT_GOOD;
    node->verdict[link] = verdict;
    node->state[link] = previous[link];
    node->delivered[link] = delivered;
    bpf_mem_verdict(link, slot->sequence & 1, delivered, masked);

    // Error bits and their counters
    int bit = -1;
    if (!masked) {
      if (!active || verdict == VERDICT_MISSING) {
        bit = 2;
      } else if (verdict == VERDICT_CRC) {
        bit = 0;
      } else if (verdict == VERDICT_ID) {
        bit = 1;
      }
    }
    if (bit >= 0) {
      static const int lsb[3] = {ERROR_CRC_LSB, ERROR_ID_LSB, ERROR_MISSING_LSB};
      error |= 1ull << (lsb[bit] + link);
      count(&model.link_count[link][bit], 1);
    }

    if (delivered) {
      for (int row = 0; row < BPF_MODEL_ROWS; row++) {
        uint64_t word = slot->frame[link][1 + row];
        payload[row * BPF_MODEL_MAX_LINKS + link] = word >> 63 ? word : 0;
      }
    }

    // State machine, skipped for a link that was DOWN before this clock
    if (!((up >> link) & 1) || previous[link] == STATE_DOWN) continue;
    if (lane->state == STATE_HUNTING || lane->state == STATE_QUALIFYING) {
      if (verdict == VERDICT_GOOD) {
        lane->qualified = lane->state == STATE_HUNTING ? 1 : lane->qualified + 1;
        lane->state = STATE_QUALIFYING;
        if (lane->qualified >= bpf_config_qual_count(config)) {
          lane->state = STATE_ACTIVE;
          lane->errors = 0;
        }
      } else {
        lane->state = STATE_HUNTING;
      }
    } else if (lane->state == STATE_ACTIVE) {
      if (verdict == VERDICT_GOOD) {
        lane->errors = 0;
      } else if (++lane->errors >= bpf_config_err_limit(config)) {
        lose_lock(link);
      }
    }
  }

  error |= bpf_mem_release(slot->deadline, slot->sequence & 1, node->delivered, payload);
  bpf_event_process(payload, config, &slot->tag, error, &node->result);
  bpf_mem_send(&node->result);
  for (int region = 0; region < bpf_build.regions; region++) {
    for (int x = 0; x < 2 * KINDS; x++) {
      count(&model.region_count[region][x], node->result.region_counts[region][x]);
    }
  }
  node->start = slot->start;
  node->deadline = slot->deadline;
  node->word0_clock = slot->deadline - 1 + BPF_MODEL_LATENCY;
  slot->live = 0;

  if (model.output_count == OUTPUT_RING) {
    ambiguity("output ring overrun");
  } else {
    output_t *output = &model.outputs[model.output_count++];
    output->word0_clock = node->word0_clock;
    memcpy(output->words, node->result.words, sizeof output->words);
    memcpy(output->object_words, node->result.object_words, sizeof output->object_words);
    output->jet_overflow = node->result.jet_overflow;
    output->tau_overflow = node->result.tau_overflow;
  }
  add_event(node);
}

static void output_step(void) {
  for (int link = 0; link < BPF_MODEL_OUTPUT_LINKS; link++) {
    model.output_valid[link] = 0;
    model.output_ctrl[link] = 0;
    model.output_data[link] = 0;
  }
  while (model.output_count && model.outputs[0].word0_clock + 65 < model.clock) {
    memmove(&model.outputs[0], &model.outputs[1], (size_t)(--model.output_count) * sizeof(output_t));
  }
  if (!model.output_count || model.clock < model.outputs[0].word0_clock) return;
  int word = (int)(model.clock - model.outputs[0].word0_clock);
  for (int link = 0; link < BPF_MODEL_OUTPUT_LINKS; link++) {
    model.output_valid[link] = 1;
    model.output_ctrl[link] = word == 0 || word == 65;
  }
  model.output_data[0] = model.outputs[0].words[word];
  model.output_data[1] = model.outputs[0].words[BPF_MODEL_FRAME_WORDS + word];
  model.output_data[2] = model.outputs[0].object_words[word];
  if (word == 65) {
    count(&model.events, 1);
    if (model.outputs[0].jet_overflow) count(&model.jet_overflows, 1);
    if (model.outputs[0].tau_overflow) count(&model.tau_overflows, 1);
  }
}

void bpf_model_clock(int bc0, int ocr, unsigned int valid, unsigned int ctrl, unsigned int up,
                     const unsigned long long *data) {
  model.core_in_reset = 0;
  if (model.clock < 2) {
    output_step();
    model.clock++;
    return;
  }

  int resync = timebase_step(bc0, ocr);
  int started = model.running ? slot_step() : -1;

  // Link states follow link_up on every clock
  int previous[BPF_MODEL_MAX_LINKS];
  for (int link = 0; link < bpf_build.links; link++) {
    lane_t *lane = &model.lanes[link];
    previous[link] = lane->state;
    if (!((up >> link) & 1)) {
      lane->state = STATE_DOWN;
    } else if (lane->state == STATE_DOWN) {
      lane->state = STATE_HUNTING;
    }
    lane_step(link, (up >> link) & 1, (valid >> link) & 1, (ctrl >> link) & 1, data[link]);
  }

  for (int index = 0; index < SLOT_RING; index++) {
    slot_t *slot = &model.slots[index];
    if (slot->live && slot->deadline == model.clock) slot_verdict(slot, previous, up);
  }

  if (resync) {
    for (int link = 0; link < bpf_build.links; link++) {
      lane_t *lane = &model.lanes[link];
      if (lane->state == STATE_ACTIVE || lane->state == STATE_QUALIFYING) {
        lane->state = STATE_HUNTING;
      }
    }
    model.resync_active = 1;
  }
  if (model.resync_active) {
    int waiting = 0;
    for (int link = 0; link < bpf_build.links; link++) {
      int state = model.lanes[link].state;
      if (((model.bank[model.epoch].link_mask >> link) & 1) || !((up >> link) & 1)) continue;
      waiting |= state == STATE_HUNTING || state == STATE_QUALIFYING;
    }
    model.resync_active = waiting;
  }

  // Timing flags of a new slot
  if (started >= 0) {
    slot_t *slot = &model.slots[started];
    if (model.resync_active) slot->flags |= 1ull << ERROR_RESYNC_BIT;
    if (model.skip_pending) slot->flags |= 1ull << ERROR_SKIPPED_BIT;
    if (model.bc0_error_seen) slot->flags |= 1ull << ERROR_BC0_BIT;
    model.skip_pending = 0;
    model.bc0_error_seen = 0;
  }

  output_step();
  model.clock++;
}

unsigned long long bpf_model_clock_count(void) { return model.clock; }

void bpf_model_output(int link, int *valid, int *ctrl, unsigned long long *data) {
  if (link < 0 || link >= BPF_MODEL_OUTPUT_LINKS) link = 0;
  *valid = model.output_valid[link];
  *ctrl = model.output_ctrl[link];
  *data = model.output_data[link];
}

// Registers
static uint32_t *shadow_register(unsigned addr, uint32_t *mask) {
  bpf_config_t *s = &model.shadow;
  switch (addr) {
    case 0x010: *mask = 0xFFFF; return &s->link_mask;
    case 0x014: *mask = 0x0FFF007F; return &s->timing;
    case 0x018: *mask = 0xFFFF; return &s->link_qual;
    case 0x01C: *mask = 0xFFFF0007; return &s->vtx_cut;
    case 0x020: *mask = 0xFFFF; return &s->vtx_sat;
    case 0x024: *mask = 0xFFFFFF; return &s->link_limit;
    case 0x028: *mask = 0x3FF; return &s->pu_zcut;
    case 0x02C: *mask = 0xFFFF; return &s->neutral_pt_min;
    case 0x030: *mask = 0x3FF; return &s->disp_d0;
    case 0x034: *mask = 0x3FF; return &s->disp_zcut;
    case 0x080: *mask = 0xFFFF; return &s->jet_seed_pt;
    case 0x084: *mask = 0xFFFF; return &s->jet_pt_min;
    case 0x088: *mask = 0xFFFF; return &s->tau_signal_dr2;
    case 0x08C: *mask = 0xFFFF; return &s->tau_pt_min;
    case 0x090: *mask = 0xFFFF; return &s->tau_pi0_pt;
    case 0x094: *mask = 0xFFFF; return &s->tau_iso;
    default: break;
  }
  if (addr >= 0x040 && addr < 0x060) {
    *mask = 0xFFFFFF;
    return &s->pu_median[(addr - 0x040) / 4];
  }
  if (addr >= 0x060 && addr < 0x080) {
    *mask = 0xFFFF;
    return &s->pu_invrms[(addr - 0x060) / 4];
  }
  if (addr >= 0x100 && addr < 0x200) {
    *mask = 0xFFFF;
    return &s->res_thr[(addr - 0x100) / 4];
  }
  return NULL;
}

int bpf_model_apb_write(unsigned int addr, unsigned int data) {
  addr &= 0xFFC;
  uint32_t mask;
  uint32_t *shadow = shadow_register(addr, &mask);
  if (shadow) {
    if (model.commit_pending) return 1;
    *shadow = data & mask;
    return 0;
  }
  switch (addr) {
    case 0x008: {
      int commit = data & 1;
      int resync = (data >> 1) & 1;
      int clear = (data >> 2) & 1;
      if (commit && model.commit_pending) return 1;
      if ((resync || clear) && model.core_in_reset) return 1;
      if (commit) {
        if (model.core_in_reset) {
          model.abort_core = 1;
        } else {
          model.commit_pending = 1;
          model.commit_copy = model.shadow;
          model.commit_clock = model.clock;
        }
      }
      if (resync) model.resync_request = 1;
      if (clear) {
        memset(model.link_count, 0, sizeof model.link_count);
        memset(model.region_count, 0, sizeof model.region_count);
        model.skipped = model.resyncs = model.bc0_errors = model.events = 0;
        model.jet_overflows = model.tau_overflows = 0;
        bpf_mem_clear();
      }
      return 0;
    }
    case 0x00C:
      if ((data >> 1) & 1) model.abort_core = 0;
      return 0;
    default:
      return 1;
  }
}

int bpf_model_apb_write_seen_in_reset(unsigned int addr, unsigned int data) {
  int in_reset = model.core_in_reset;
  model.core_in_reset = 1;
  int pslverr = bpf_model_apb_write(addr, data);
  model.core_in_reset = in_reset;
  return pslverr;
}

static int core_register(unsigned addr, uint32_t *value) {
  if (addr == 0x400) {
    *value = (uint32_t)model.epoch | (uint32_t)model.running << 1 |
             (uint32_t)model.resync_active << 2 | (uint32_t)model.abort_apb << 3;
    return 1;
  }
  if (addr == 0x404) {
    *value = 0;
    for (int link = 0; link < bpf_build.links; link++) {
      *value |= (uint32_t)model.lanes[link].state << (2 * link);
    }
    return 1;
  }
  if (addr >= 0x500 && addr < 0x600) {
    int link = (int)(addr - 0x500) / 16;
    *value = link < bpf_build.links ? model.link_count[link][(addr / 4) & 3] : 0;
    return 1;
  }
  if (addr >= 0x600 && addr < 0x720) {
    int region = (int)(addr - 0x600) / 32;
    *value = region < bpf_build.regions ? model.region_count[region][(addr / 4) & 7] : 0;
    return 1;
  }
  if (bpf_mem_counter(addr, value)) return 1;
  switch (addr) {
    case 0x740: *value = model.skipped; return 1;
    case 0x744: *value = model.resyncs; return 1;
    case 0x748: *value = model.bc0_errors; return 1;
    case 0x74C: *value = model.events; return 1;
    case 0x750: *value = model.jet_overflows; return 1;
    case 0x754: *value = model.tau_overflows; return 1;
    default: return 0;
  }
}

unsigned int bpf_model_apb_read(unsigned int addr, int *pslverr) {
  addr &= 0xFFC;
  *pslverr = 0;
  uint32_t mask;
  uint32_t *shadow = shadow_register(addr, &mask);
  if (shadow) return *shadow;
  switch (addr) {
    case 0x000: return 0x42504601;
    case 0x004: return (unsigned)bpf_build.links | (unsigned)bpf_build.regions << 8;
    case 0x008: return 0;
    case 0x00C:
      return (unsigned)model.commit_pending | (unsigned)model.abort_core << 1 |
             (unsigned)model.config_lost << 2;
    default: break;
  }
  uint32_t value = 0;
  if (addr >= 0x400 && core_register(addr, &value)) {
    if (model.core_in_reset) {
      *pslverr = 1;
      return 0;
    }
    return value;
  }
  *pslverr = 1;
  return 0;
}

// Commit
int bpf_model_commit_complete(void) {
  if (!model.commit_pending) return 0;
  uint64_t earliest = model.commit_clock;
  if (model.flipped && model.last_flip + 640 > earliest) earliest = model.last_flip + 640;
  int open = model.orbit_started && model.last_orbit_start > earliest;
  if (open) ambiguity("commit completion and orbit start order not determined");
  if (model.clock < earliest) {
    open = 1;
    ambiguity("commit completed less than 640 clocks after the previous flip");
  }
  model.bank[model.epoch ^ 1] = model.commit_copy;
  model.flip_pending = 1;
  model.commit_pending = 0;
  model.abort_core = 0;
  model.config_lost = 0;
  model.abort_apb = 0;
  return open;
}

int bpf_model_commit_pending(void) { return model.commit_pending; }

int bpf_model_ambiguity_count(void) { return model.ambiguities; }

// Events
int bpf_model_event_ready(void) { return model.head != NULL; }

static void copy_tag(const bpf_tag_t *tag, unsigned int *out) {
  out[0] = tag->slot;
  out[1] = tag->crossing;
  out[2] = tag->orbit;
  out[3] = tag->epoch;
}

int bpf_model_pop_event(unsigned long long *word0_clock, unsigned long long *words,
                        unsigned int *tag) {
  if (!model.head) return 0;
  event_node_t *node = model.head;
  model.head = node->next;
  if (!model.head) model.tail = NULL;
  free(model.popped);
  model.popped = node;
  *word0_clock = node->word0_clock;
  memcpy(words, node->result.words, sizeof node->result.words);
  copy_tag(&node->result.tag, tag);
  return 1;
}

static event_node_t *last_event(void) {
  if (!model.popped) model.popped = (event_node_t *)calloc(1, sizeof *model.popped);
  return model.popped;
}

void bpf_model_event_times(unsigned long long *start, unsigned long long *deadline) {
  *start = last_event()->start;
  *deadline = last_event()->deadline;
}

void bpf_model_event_link(int link, int *verdict, int *state, int *delivered) {
  link &= 15;
  *verdict = last_event()->verdict[link];
  *state = last_event()->state[link];
  *delivered = last_event()->delivered[link];
}

void bpf_model_event_region(int region, unsigned int *counts, unsigned int *stored) {
  const bpf_event_result_t *result = &last_event()->result;
  if (region < 0 || region >= BPF_MODEL_MAX_REGIONS) region = 0;
  for (int x = 0; x < 2 * KINDS; x++) counts[x] = result->region_counts[region][x];
  for (int kind = 0; kind < KINDS; kind++) stored[kind] = result->region_stored[region][kind];
}

int bpf_model_event_ranked(int region) {
  if (region < 0 || region >= BPF_MODEL_MAX_REGIONS) return 0;
  return last_event()->result.ranked_count[region];
}

int bpf_model_event_cluster(int region, int slot, unsigned int *et, unsigned int *charged,
                            unsigned int *neutral) {
  const bpf_event_result_t *result = &last_event()->result;
  if (region < 0 || region >= BPF_MODEL_MAX_REGIONS || slot < 0 || slot >= 24) return 0;
  *et = result->cluster_et[region][slot];
  *charged = result->cluster_charged[region][slot];
  *neutral = result->cluster_neutral[region][slot];
  return result->cluster_copy[region][slot];
}

void bpf_model_event_vertex(int *valid, int *z, int *frac, long long *sum_w, long long *sum_z) {
  const bpf_event_result_t *result = &last_event()->result;
  *valid = result->vertex_valid;
  *z = result->vertex_z;
  *frac = result->vertex_frac;
  *sum_w = result->sum_w;
  *sum_z = result->sum_z;
}

void bpf_model_event_objects(unsigned long long *words) {
  const bpf_event_result_t *result = &last_event()->result;
  for (int i = 0; i < BPF_MODEL_FRAME_WORDS; i++) words[i] = result->object_words[i];
}

int bpf_model_event_object_count(void) { return last_event()->result.object_count; }

void bpf_model_event_object(int index, int *row, int *link, unsigned long long *word, int *region,
                            int *slot) {
  const bpf_event_result_t *result = &last_event()->result;
  if (index < 0 || index >= result->object_count) index = 0;
  const bpf_object_t *object = &result->objects[index];
  *row = object->row;
  *link = object->link;
  *word = object->word;
  *region = object->core_region;
  *slot = object->core_slot;
}

void bpf_model_event_direct(const unsigned long long *payload, unsigned long long error,
                            const unsigned int *tag, unsigned long long *words) {
  bpf_tables_build();
  event_node_t *node = last_event();
  memset(node, 0, sizeof *node);
  bpf_tag_t event_tag = {tag[0], tag[1], tag[2], tag[3]};
  static uint64_t rows[BPF_MODEL_ROWS * BPF_MODEL_MAX_LINKS];
  for (int i = 0; i < BPF_MODEL_ROWS * BPF_MODEL_MAX_LINKS; i++) {
    rows[i] = payload[i] >> 63 ? payload[i] : 0;
  }
  bpf_event_process(rows, &model.shadow, &event_tag, error, &node->result);
  memcpy(words, node->result.words, sizeof node->result.words);
}

// Building blocks
unsigned int bpf_model_crc32(const unsigned long long *words, int count) {
  return bpf_crc32_words((const uint64_t *)words, count);
}

unsigned int bpf_model_table(int table, int index) {
  bpf_tables_build();
  if (table == 0) return index >= 0 && index < 64 ? bpf_table_t[index] : 0;
  if (table == 1) return index >= 0 && index <= 256 ? bpf_table_g[index] : 0;
  if (table == 3) return index >= 0 && index < 64 ? bpf_table_k[index] : 0;
  return index >= 0 && index <= 256 ? bpf_table_e[index] : 0;
}

void bpf_model_pu_terms(int count, const unsigned int *pt, const unsigned int *dr2,
                        unsigned long long *terms) {
  for (int j = 0; j < count; j++) terms[j] = bpf_pu_term(pt[j], dr2[j]);
}

int bpf_model_pu_weight(int count, const unsigned int *pt, const unsigned int *dr2, int median,
                        unsigned int invrms, long long *alpha) {
  int64_t value = 0;
  int weight = bpf_weight(count, pt, dr2, median, invrms & 0xFFFF, &value);
  if (alpha) *alpha = value;
  return weight;
}

// Memory errors: flips in the event, candidate and output buffers and their counters
#define MAX_FLIPS 256

typedef struct {
  int buffer;
  int unit;
  int address;
  int bit_index;
  uint64_t clock;
  int done;
} flip_t;

// Clocks after W(k) in which a flip lands on the data of event k
static const int window_first[BPF_MEM_BUFFERS] = {0, 277, 360};
static const int window_last[BPF_MEM_BUFFERS] = {1, 284, 396};

// A payload word at the pins on clock t is stored by the edge of clock t + 2, so a flip of its
// row lands on it from clock t + 2 on
#define WRITE_DELAY 2

// The scrubber reads every word at least once in this many clocks
#define SCRUB_BOUND (128 * SLOT_CLOCKS)

static struct {
  flip_t flips[MAX_FLIPS];
  int flip_count;
  unsigned parity;
  uint64_t deadline;
  uint32_t corrected[BPF_MEM_BUFFERS];
  uint32_t uncorrectable[BPF_MEM_BUFFERS];

  // Event buffer halves: delivered frame held, first clock a flip lands on the last write of each
  // row, and the clock by which the scrubber has counted a correction of an undelivered link
  int holds[BPF_MODEL_MAX_LINKS][2];
  uint64_t written[BPF_MODEL_MAX_LINKS][2][BPF_MODEL_ROWS];
  uint64_t scrub_due[BPF_MODEL_MAX_LINKS][2];
} mem;

static void mem_ambiguity(const flip_t *flip, const char *text) {
  model.ambiguities++;
  fprintf(stderr, "bpf_model: flip of buffer %d unit %d address %d bit %d at clock %llu: %s\n",
          flip->buffer, flip->unit, flip->address, flip->bit_index,
          (unsigned long long)flip->clock, text);
}

static int address_bits(int buffer) { return buffer == BPF_MEM_CANDIDATE ? 5 : 7; }

static int unit_count(int buffer) {
  if (buffer == BPF_MEM_EVENT) return bpf_build.links;
  if (buffer == BPF_MEM_CANDIDATE) return 2 * bpf_build.regions;
  return 2;
}

void bpf_mem_reset(void) { memset(&mem, 0, sizeof mem); }

void bpf_mem_clear(void) {
  memset(mem.corrected, 0, sizeof mem.corrected);
  memset(mem.uncorrectable, 0, sizeof mem.uncorrectable);
}

int bpf_mem_counter(unsigned addr, uint32_t *value) {
  if (addr < 0x720 || addr > 0x734) return 0;
  int buffer = (int)(addr - 0x720) / 8;
  *value = (addr & 4) ? mem.uncorrectable[buffer] : mem.corrected[buffer];
  return 1;
}

int bpf_model_mem_flip(int buffer, int unit, int address, int bit_index,
                       unsigned long long clock) {
  flip_t flip = {buffer, unit, address, bit_index, clock, 0};
  if (buffer < 0 || buffer >= BPF_MEM_BUFFERS || unit < 0 || unit >= unit_count(buffer) ||
      address < 0 || address >= 1 << address_bits(buffer) || bit_index < 0 || bit_index > 71) {
    mem_ambiguity(&flip, "no such word or bit");
    return 1;
  }
  if (mem.flip_count == MAX_FLIPS) {
    mem_ambiguity(&flip, "too many flips");
    return 1;
  }
  mem.flips[mem.flip_count++] = flip;
  return 0;
}

// Delivered halves of the counting rule

static void release_half(int link, unsigned parity, const char *cause) {
  if (mem.scrub_due[link][parity] > model.clock) {
    char text[160];
    snprintf(text, sizeof text,
             "%s on link %d ends the delivered half %u before the scrubber surely read a counted "
             "word",
             cause, link, parity);
    ambiguity(text);
  }
  mem.holds[link][parity] = 0;
  mem.scrub_due[link][parity] = 0;
}

void bpf_mem_header(int link, unsigned parity) { release_half(link, parity, "a header"); }

void bpf_mem_write(int link, unsigned parity, int row, uint64_t clock) {
  mem.written[link][parity][row] = clock + WRITE_DELAY;
}

void bpf_mem_verdict(int link, unsigned parity, int delivered, int masked) {
  if (delivered) {
    mem.holds[link][parity] = 1;
  } else if (masked) {
    release_half(link, parity, "a masked verdict");
  }
}

// Rows 62 and 63 of an event buffer hold no event data and only the scrubber reads them
static int scrub_only(const flip_t *flip) {
  return flip->buffer == BPF_MEM_EVENT && (flip->address & 63) >= BPF_MODEL_ROWS;
}

// Bits flipped in one word, as a 72-bit mask: one bit is corrected, two are detected
typedef struct {
  int unit;
  int address;
  uint64_t low_bits;
  unsigned high_bits;
  int bits;
  const flip_t *first;
} word_error_t;

// Flips of `buffer` that land on the data of the event with deadline `deadline` and sequence
// parity `parity`, merged per word. Flips that no later event can claim are reported.
static int claim(int buffer, uint64_t deadline, unsigned parity, word_error_t *words) {
  int found = 0;
  uint64_t first = deadline + (uint64_t)window_first[buffer];
  uint64_t last = deadline + (uint64_t)window_last[buffer];
  int msb = address_bits(buffer) - 1;
  for (int i = 0; i < mem.flip_count; i++) {
    flip_t *flip = &mem.flips[i];
    if (flip->done || flip->buffer != buffer) continue;
    if (scrub_only(flip)) {
      if (flip->clock > deadline) continue;
    } else if (flip->clock < first) {
      flip->done = 1;
      mem_ambiguity(flip, "lands outside the window of every event");
      continue;
    } else if (flip->clock > last || (unsigned)(flip->address >> msb) != parity) {
      continue;
    }
    flip->done = 1;
    if (buffer == BPF_MEM_EVENT && !scrub_only(flip) &&
        flip->clock < mem.written[flip->unit][parity][flip->address & 63]) {
      mem_ambiguity(flip, "lands before the last write of its row");
    }

    int w = 0;
    while (w < found && !(words[w].unit == flip->unit && words[w].address == flip->address)) w++;
    if (w == found) {
      memset(&words[w], 0, sizeof words[w]);
      words[w].unit = flip->unit;
      words[w].address = flip->address;
      words[w].first = flip;
      found++;
    }
    if (flip->clock != words[w].first->clock) {
      mem_ambiguity(flip, "flips of one word on different clocks, a scrub may come between");
    }
    if (flip->bit_index < 64) {
      words[w].low_bits ^= 1ull << flip->bit_index;
    } else {
      words[w].high_bits ^= 1u << (flip->bit_index - 64);
    }
  }

  for (int w = 0; w < found; w++) {
    words[w].bits =
        __builtin_popcountll(words[w].low_bits) + __builtin_popcount(words[w].high_bits);
    if (words[w].bits > 2) {
      mem_ambiguity(words[w].first, "three or more bits in one word");
      words[w].bits = 0;
    }
  }
  return found;
}

uint64_t bpf_mem_release(uint64_t deadline, unsigned parity, const int *delivered,
                         uint64_t *payload) {
  static word_error_t words[MAX_FLIPS];
  uint64_t error = 0;
  int dropped = 0;
  mem.deadline = deadline;
  mem.parity = parity;
  int claimed = claim(BPF_MEM_EVENT, deadline, parity, words);
  for (int w = 0; w < claimed; w++) {
    int link = words[w].unit;
    int row = words[w].address & 63;
    // Rows 62 and 63 are never written and never count. The release reads only the buffers of
    // delivered links.
    if (row >= BPF_MODEL_ROWS) continue;
    if (words[w].bits == 1 && mem.holds[link][parity]) {
      count(&mem.corrected[BPF_MEM_EVENT], 1);

      // Only the scrubber reads an undelivered link, so its half must hold on until it has
      if (!delivered[link]) mem.scrub_due[link][parity] = words[w].first->clock + SCRUB_BOUND;
    } else if (words[w].bits == 2 && delivered[link]) {
      payload[row * BPF_MODEL_MAX_LINKS + link] = 0;
      dropped = 1;
    }
  }
  if (dropped) {
    error |= 1ull << ERROR_ECC_BIT;
    count(&mem.uncorrectable[BPF_MEM_EVENT], 1);
  }
  return error;
}

static void seal_trailer(uint64_t *link_words, int late) {
  uint64_t trailer = link_words[65] & 0xFFFFFFFFull;
  if (late) trailer |= 1ull << 30;
  link_words[65] = (uint64_t)bpf_crc32_words(link_words, 65) << 32 | trailer;
}

void bpf_mem_send(bpf_event_result_t *result) {
  static word_error_t words[MAX_FLIPS];
  uint64_t deadline = mem.deadline;
  unsigned parity = mem.parity;
  int late[2] = {0, 0};
  int changed = 0;

  // Candidate buffers: lost candidates are sorted again and send nulls
  int dropped = 0;
  int claimed = claim(BPF_MEM_CANDIDATE, deadline, parity, words);
  uint32_t lost[BPF_MODEL_MAX_REGIONS] = {0};
  for (int w = 0; w < claimed; w++) {
    int rank = 2 * (words[w].address & 15) + words[w].unit % 2;
    if (words[w].bits == 2) lost[words[w].unit / 2] |= 1u << rank;
  }
  bpf_event_merge(result, lost);
  // The merge reads every rank, so a word that reaches no output rank counts as well
  for (int w = 0; w < claimed; w++) {
    if (words[w].bits == 1) {
      count(&mem.corrected[BPF_MEM_CANDIDATE], 1);
    } else if (words[w].bits == 2) {
      dropped = 1;
    }
  }
  if (dropped) {
    result->error |= 1ull << ERROR_ECC_BIT;
    result->words[BPF_MODEL_FRAME_WORDS] |= 1ull << ERROR_ECC_BIT;
    count(&mem.uncorrectable[BPF_MEM_CANDIDATE], 1);
    changed = 1;
  }

  // Output buffers: a word is sent as a null and the link's trailer carries the late error
  claimed = claim(BPF_MEM_OUTPUT, deadline, parity, words);
  for (int w = 0; w < claimed; w++) {
    int link = words[w].unit;
    int pair = words[w].address & 63;
    if (words[w].bits == 1) {
      count(&mem.corrected[BPF_MEM_OUTPUT], 1);
    } else if (words[w].bits == 2) {
      result->words[link * BPF_MODEL_FRAME_WORDS + 1 + pair] = 0;
      count(&mem.uncorrectable[BPF_MEM_OUTPUT], 1);
      late[link] = 1;
      changed = 1;
    }
  }
  if (changed) {
    for (int link = 0; link < 2; link++) {
      seal_trailer(&result->words[link * BPF_MODEL_FRAME_WORDS], late[link]);
    }
  }

  // The objects were taken from the ranks before the output buffers
  bpf_objects_seal(result, late[0], late[1]);
}

void bpf_model_event_lost(const unsigned int *lost, unsigned long long *words) {
  event_node_t *node = last_event();
  uint32_t masks[BPF_MODEL_MAX_REGIONS] = {0};
  for (int region = 0; region < bpf_build.regions; region++) masks[region] = lost[region];
  bpf_event_merge(&node->result, masks);
  memcpy(words, node->result.words, sizeof node->result.words);
}
