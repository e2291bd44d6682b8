// Event level: regions, vertex, linking, pile-up weighting, sorting and output words
#include <stdlib.h>
#include <string.h>

#include "bpf_model_internal.h"

static const int capacity[KINDS] = {32, 24, 12, 4};

enum { ID_NONE, ID_CHARGED_HADRON, ID_ELECTRON, ID_MUON, ID_NEUTRAL_HADRON, ID_PHOTON };

typedef struct {
  int object;
  int copy;
} store_slot_t;

typedef struct {
  store_slot_t slots[KINDS][32];
} region_store_t;

typedef struct {
  int valid;
  int pt;
  int eta;
  int phi;
  int id;
  int z0;
  int weight;
  int charge;
  int displaced;
  int index;
  int region;
  int rank;
} candidate_t;

static int wrap_phi(int phi) {
  if (phi >= 720) return phi - 1440;
  if (phi < -720) return phi + 1440;
  return phi;
}

// Objects of the event in input position order
static void collect_objects(const uint64_t *payload, bpf_event_result_t *result) {
  result->object_count = 0;
  for (int row = 0; row < BPF_MODEL_ROWS; row++) {
    for (int link = 0; link < bpf_build.links; link++) {
      uint64_t word = payload[row * BPF_MODEL_MAX_LINKS + link];
      if (!(word >> 63)) continue;
      bpf_object_t *object = &result->objects[result->object_count++];
      memset(object, 0, sizeof *object);
      object->kind = bpf_build.kind_of_link[link];
      object->row = row;
      object->link = link;
      object->word = word;
      object->pt = (int)bpf_field(word, 62, 47);
      object->eta = (int)bpf_field_signed(word, 46, 36);
      object->phi = wrap_phi((int)bpf_field_signed(word, 35, 25));
      if (object->kind == KIND_TRACK) {
        object->z0 = (int)bpf_field_signed(word, 24, 15);
        object->charge = (int)bpf_field(word, 14, 14);
        object->quality = (int)bpf_field(word, 13, 11);
        object->d0 = (int)bpf_field_signed(word, 10, 0);
      } else if (object->kind == KIND_MUON) {
        object->charge = (int)bpf_field(word, 24, 24);
        object->quality = (int)bpf_field(word, 23, 20);
      }
      object->core_region = -1;
      object->core_slot = -1;
    }
  }
}

// The flag goes with the object, so its core and halo copies agree
static void mark_displaced(const bpf_config_t *config, bpf_event_result_t *result) {
  int threshold = (int)(config->disp_d0 & 0x3FF);
  for (int o = 0; o < result->object_count; o++) {
    bpf_object_t *object = &result->objects[o];
    if (object->kind != KIND_TRACK) continue;
    int magnitude = object->d0 == -1024 ? 1023 : abs(object->d0);
    object->displaced = magnitude > threshold;
  }
}

// Membership of one object in one region
static int region_copy(const bpf_object_t *object, int region) {
  static const int centre[3] = {-480, 0, 480};
  int row = region / 3;
  int sector = region % 3;
  int eta = object->eta;
  int core_eta = 1;
  int extended_eta = 1;
  if (bpf_build.large) {
    if (row == 0) {
      core_eta = eta < -115;
      extended_eta = eta < -23;
    } else if (row == 1) {
      core_eta = eta >= -115 && eta < 115;
      extended_eta = eta >= -207 && eta < 207;
    } else {
      core_eta = eta >= 115;
      extended_eta = eta >= 23;
    }
  }
  int d = wrap_phi(object->phi - centre[sector]);
  int core_phi = d >= -240 && d < 240;
  int extended_phi = d >= -332 && d < 332;
  if (core_eta && core_phi) return COPY_CORE;
  if (extended_eta && extended_phi) return COPY_HALO;
  return COPY_NONE;
}

static void regionize(bpf_event_result_t *result, region_store_t *stores) {
  for (int region = 0; region < bpf_build.regions; region++) {
    for (int kind = 0; kind < KINDS; kind++) {
      int size = capacity[kind];
      store_slot_t *slots = stores[region].slots[kind];
      for (int s = 0; s < 32; s++) {
        slots[s].object = -1;
        slots[s].copy = COPY_NONE;
      }
      int nc = 0;
      int nh = 0;
      unsigned truncations = 0;
      unsigned halo_drops = 0;
      for (int o = 0; o < result->object_count; o++) {
        bpf_object_t *object = &result->objects[o];
        if (object->kind != kind) continue;
        int copy = region_copy(object, region);
        if (copy == COPY_CORE) {
          int slot = -1;
          if (nc + nh < size) {
            slot = nc;
          } else if (nh > 0) {
            slot = size - nh;
            nh--;
            halo_drops++;
          } else {
            truncations++;
          }
          if (slot >= 0) {
            slots[slot].object = o;
            slots[slot].copy = COPY_CORE;
            nc++;
            object->core_region = region;
            object->core_slot = slot;
          }
        } else if (copy == COPY_HALO) {
          if (nc + nh < size) {
            slots[size - 1 - nh].object = o;
            slots[size - 1 - nh].copy = COPY_HALO;
            nh++;
          } else {
            halo_drops++;
          }
        }
      }
      result->region_counts[region][2 * kind] = truncations;
      result->region_counts[region][2 * kind + 1] = halo_drops;
      result->region_stored[region][kind] = (unsigned)(nc + nh);
    }
  }
}

static void find_vertex(const bpf_config_t *config, bpf_event_result_t *result) {
  int64_t histogram[128] = {0};
  int64_t moment[128] = {0};
  int qual_min = (int)(config->vtx_cut & 7);
  int pt_min = (int)((config->vtx_cut >> 16) & 0xFFFF);
  int saturation = (int)(config->vtx_sat & 0xFFFF);

  for (int o = 0; o < result->object_count; o++) {
    const bpf_object_t *track = &result->objects[o];
    if (track->kind != KIND_TRACK) continue;
    if (track->quality < qual_min || track->pt < pt_min) continue;
    int weight = track->pt < saturation ? track->pt : saturation;
    int bin = (track->z0 + 512) >> 3;
    histogram[bin] += weight;
    moment[bin] += (int64_t)weight * track->z0;
  }

  int best = -1;
  int64_t best_sum = 0;
  for (int b = 1; b <= 126; b++) {
    int64_t sum = histogram[b - 1] + histogram[b] + histogram[b + 1];
    if (sum > best_sum) {
      best_sum = sum;
      best = b;
    }
  }

  result->vertex_valid = 0;
  result->vertex_z = 0;
  result->vertex_frac = 0;
  result->sum_w = 0;
  result->sum_z = 0;
  if (best < 0) return;
  int64_t sum_w = best_sum;
  int64_t sum_z = moment[best - 1] + moment[best] + moment[best + 1];
  int64_t quotient = sum_z / sum_w;
  int64_t remainder = sum_z % sum_w;
  if (remainder != 0 && sum_z < 0) quotient--;
  result->vertex_valid = 1;
  result->vertex_z = (int)quotient;
  result->vertex_frac = remainder != 0;
  result->sum_w = sum_w;
  result->sum_z = sum_z;
}

static int64_t distance2(const bpf_object_t *a, const bpf_object_t *b) {
  int64_t deta = a->eta - b->eta;
  int64_t dphi = wrap_phi(a->phi - b->phi);
  return deta * deta + dphi * dphi;
}

static int clamp_limit(uint32_t field) { return field > 30 ? 30 : (int)field; }

static int compare_candidates(const void *left, const void *right) {
  const candidate_t *a = (const candidate_t *)left;
  const candidate_t *b = (const candidate_t *)right;
  if (a->pt != b->pt) return a->pt > b->pt ? -1 : 1;
  if (a->region != b->region) return a->region < b->region ? -1 : 1;
  if (a->rank != b->rank) return a->rank < b->rank ? -1 : 1;
  return a->index < b->index ? -1 : (a->index > b->index);
}

// One region from store to its ranked candidates; returns the number of ranks
static int process_region(int region, const region_store_t *store, const bpf_config_t *config,
                          bpf_event_result_t *result, candidate_t *ranked) {
  const bpf_object_t *objects = result->objects;
  const store_slot_t *tracks = store->slots[KIND_TRACK];
  const store_slot_t *hadrons = store->slots[KIND_HADRONIC];
  const store_slot_t *ems = store->slots[KIND_EM];
  const store_slot_t *muons = store->slots[KIND_MUON];
  int limit_had = clamp_limit(config->link_limit & 0xFF);
  int limit_em = clamp_limit((config->link_limit >> 8) & 0xFF);
  int limit_mu = clamp_limit((config->link_limit >> 16) & 0xFF);

  // Track to hadronic cluster
  int track_cluster[32];
  for (int s = 0; s < 32; s++) {
    track_cluster[s] = -1;
    if (tracks[s].copy == COPY_NONE) continue;
    int64_t best = -1;
    for (int h = 0; h < 24; h++) {
      if (hadrons[h].copy == COPY_NONE) continue;
      int64_t dr2 = distance2(&objects[tracks[s].object], &objects[hadrons[h].object]);
      if (dr2 > (int64_t)limit_had * limit_had) continue;
      if (best < 0 || dr2 < best ||
          (dr2 == best && hadrons[h].object < hadrons[track_cluster[s]].object)) {
        best = dr2;
        track_cluster[s] = h;
      }
    }
  }

  // Muons and EM clusters to tracks
  int muon_track[4];
  int em_track[12];
  int64_t em_dr2[12];
  for (int m = 0; m < 16; m++) {
    const store_slot_t *slot = m < 4 ? &muons[m] : &ems[m - 4];
    int limit = m < 4 ? limit_mu : limit_em;
    int chosen = -1;
    int64_t best = -1;
    if (slot->copy != COPY_NONE) {
      for (int s = 0; s < 32; s++) {
        if (tracks[s].copy == COPY_NONE) continue;
        int64_t dr2 = distance2(&objects[slot->object], &objects[tracks[s].object]);
        if (dr2 > (int64_t)limit * limit) continue;
        if (best < 0 || dr2 < best ||
            (dr2 == best && tracks[s].object < tracks[chosen].object)) {
          best = dr2;
          chosen = s;
        }
      }
    }
    if (m < 4) {
      muon_track[m] = chosen;
    } else {
      em_track[m - 4] = chosen;
      em_dr2[m - 4] = best;
    }
  }

  // Identities
  int track_id[32];
  int electron_em[32];
  for (int s = 0; s < 32; s++) {
    track_id[s] = ID_NONE;
    electron_em[s] = -1;
    if (tracks[s].copy == COPY_NONE) continue;
    int has_muon = 0;
    for (int m = 0; m < 4; m++) has_muon |= muon_track[m] == s;
    for (int g = 0; g < 12; g++) {
      if (em_track[g] != s) continue;
      if (electron_em[s] < 0 || em_dr2[g] < em_dr2[electron_em[s]] ||
          (em_dr2[g] == em_dr2[electron_em[s]] &&
           ems[g].object < ems[electron_em[s]].object)) {
        electron_em[s] = g;
      }
    }
    if (has_muon) {
      track_id[s] = ID_MUON;
      electron_em[s] = -1;
    } else if (electron_em[s] >= 0) {
      track_id[s] = ID_ELECTRON;
    } else {
      track_id[s] = ID_CHARGED_HADRON;
    }
  }
  int em_absorbed[12] = {0};
  for (int s = 0; s < 32; s++) {
    if (electron_em[s] >= 0) em_absorbed[electron_em[s]] = 1;
  }

  // Residuals and neutral hadrons
  int cluster_neutral[24];
  for (int h = 0; h < 24; h++) {
    cluster_neutral[h] = 0;
    result->cluster_copy[region][h] = hadrons[h].copy;
    result->cluster_et[region][h] = 0;
    result->cluster_charged[region][h] = 0;
    result->cluster_neutral[region][h] = 0;
    if (hadrons[h].copy == COPY_NONE) continue;
    int64_t sum = 0;
    for (int s = 0; s < 32; s++) {
      if (track_cluster[s] == h && track_id[s] == ID_CHARGED_HADRON) {
        sum += objects[tracks[s].object].pt;
      }
    }
    int64_t et = objects[hadrons[h].object].pt;
    int64_t residual = et - sum;
    int64_t j = sum >> 6;
    if (j > 63) j = 63;
    if (residual > (int64_t)(config->res_thr[j] & 0xFFFF)) cluster_neutral[h] = (int)residual;
    result->cluster_et[region][h] = (unsigned)et;
    result->cluster_neutral[region][h] = (unsigned)cluster_neutral[h];
    result->cluster_charged[region][h] = (unsigned)(et - cluster_neutral[h]);
  }

  // Kept tracks
  int kept[32];
  int neighbour[32];
  int prompt_zcut = (int)(config->pu_zcut & 0x3FF);
  int displaced_zcut = (int)(config->disp_zcut & 0x3FF);
  for (int s = 0; s < 32; s++) {
    kept[s] = 0;
    neighbour[s] = 0;
    if (tracks[s].copy == COPY_NONE || !result->vertex_valid) continue;
    const bpf_object_t *track = &objects[tracks[s].object];
    int zcut = track->displaced ? displaced_zcut : prompt_zcut;
    int z = result->vertex_z;
    kept[s] = z + result->vertex_frac - zcut <= track->z0 && track->z0 <= z + zcut;
    neighbour[s] = kept[s] && !track->displaced;
  }

  // Candidates from core copies
  candidate_t candidates[68];
  int count = 0;
  for (int s = 0; s < 32; s++) {
    if (tracks[s].copy != COPY_CORE || !kept[s]) continue;
    const bpf_object_t *track = &objects[tracks[s].object];
    candidate_t *candidate = &candidates[count++];
    memset(candidate, 0, sizeof *candidate);
    candidate->pt = track->pt;
    candidate->eta = track->eta;
    candidate->phi = track->phi;
    candidate->id = track_id[s];
    candidate->z0 = track->z0;
    candidate->weight = 256;
    candidate->charge = track->charge;
    candidate->displaced = track->displaced;
    candidate->index = s;
  }
  for (int n = 0; n < 36; n++) {
    int is_hadron = n < 24;
    const store_slot_t *slot = is_hadron ? &hadrons[n] : &ems[n - 24];
    if (slot->copy != COPY_CORE) continue;
    if (is_hadron && cluster_neutral[n] == 0) continue;
    if (!is_hadron && em_absorbed[n - 24]) continue;
    const bpf_object_t *cluster = &objects[slot->object];
    int pt = is_hadron ? cluster_neutral[n] : cluster->pt;

    // Pile-up weight
    int weight = 256;
    if (result->vertex_valid) {
      unsigned neighbour_pt[32];
      unsigned neighbour_dr2[32];
      int neighbours = 0;
      for (int s = 0; s < 32; s++) {
        if (!neighbour[s]) continue;
        const bpf_object_t *track = &objects[tracks[s].object];
        int64_t deta = cluster->eta - track->eta;
        int64_t dphi = wrap_phi(cluster->phi - track->phi);
        int64_t dr2 = deta * deta + dphi * dphi;
        if (llabs(deta) > 91 || llabs(dphi) > 91 || dr2 > 8403) continue;
        neighbour_pt[neighbours] = (unsigned)track->pt;
        neighbour_dr2[neighbours] = (unsigned)dr2;
        neighbours++;
      }
      int bin = abs(cluster->eta) >> 7;
      if (bin > 7) bin = 7;
      int64_t median = bpf_field_signed(config->pu_median[bin], 23, 0);
      unsigned invrms = config->pu_invrms[bin] & 0xFFFF;
      weight = bpf_weight(neighbours, neighbour_pt, neighbour_dr2, median, invrms, NULL);
    }
    int weighted = (int)(((int64_t)pt * weight) >> 8);
    if (weighted == 0 || weighted < (int)(config->neutral_pt_min & 0xFFFF)) continue;

    candidate_t *candidate = &candidates[count++];
    memset(candidate, 0, sizeof *candidate);
    candidate->pt = weighted;
    candidate->eta = cluster->eta;
    candidate->phi = cluster->phi;
    candidate->id = is_hadron ? ID_NEUTRAL_HADRON : ID_PHOTON;
    candidate->weight = weight;
    candidate->index = is_hadron ? 32 + n : 56 + (n - 24);
  }

  // Region sort by pT, then candidate index
  for (int c = 0; c < count; c++) {
    candidates[c].valid = 1;
    candidates[c].region = region;
    candidates[c].rank = 0;
  }
  qsort(candidates, (size_t)count, sizeof candidates[0], compare_candidates);
  if (count > 32) count = 32;
  for (int c = 0; c < count; c++) {
    ranked[c] = candidates[c];
    ranked[c].rank = c;
  }
  return count;
}

static uint64_t candidate_word(const candidate_t *candidate) {
  if (!candidate->valid) return 0;
  uint64_t word = 1ull << 63;
  word |= (uint64_t)(candidate->pt & 0xFFFF) << 47;
  word |= (uint64_t)(candidate->eta & 0x7FF) << 36;
  word |= (uint64_t)(candidate->phi & 0x7FF) << 25;
  word |= (uint64_t)(candidate->id & 7) << 22;
  word |= (uint64_t)(candidate->z0 & 0x3FF) << 12;
  word |= (uint64_t)(candidate->weight & 0x1FF) << 3;
  word |= (uint64_t)(candidate->charge & 1) << 2;
  word |= (uint64_t)(candidate->displaced & 1) << 1;
  return word;
}

static uint64_t trailer_word(const uint64_t *words, const bpf_tag_t *tag) {
  uint64_t word = (uint64_t)bpf_crc32_words(words, 65) << 32;
  word |= (uint64_t)(tag->epoch & 1) << 31;
  word |= (uint64_t)(tag->slot & 0x3FF) << 20;
  word |= (uint64_t)(tag->crossing & 0xFFF) << 8;
  word |= (uint64_t)(tag->orbit & 0xFF);
  return word;
}

// One entry of the global sort
typedef struct {
  int pt;
  int region;
  int rank;
  uint64_t word;
} merge_entry_t;

static int compare_entries(const void *left, const void *right) {
  const merge_entry_t *a = (const merge_entry_t *)left;
  const merge_entry_t *b = (const merge_entry_t *)right;
  if (a->pt != b->pt) return a->pt > b->pt ? -1 : 1;
  if (a->region != b->region) return a->region < b->region ? -1 : 1;
  return (a->rank > b->rank) - (a->rank < b->rank);
}

void bpf_event_merge(bpf_event_result_t *result, const uint32_t *lost) {
  static merge_entry_t entries[BPF_MODEL_MAX_REGIONS * 32];
  int total = 0;
  for (int region = 0; region < bpf_build.regions; region++) {
    // A lost word takes the sort pT of the word above it and sends a null. Below a word sorted
    // as a null it is a null too.
    int above = 65535;
    for (int rank = 0; rank < 32; rank++) {
      merge_entry_t *entry = &entries[total];
      if (lost && ((lost[region] >> rank) & 1)) {
        if (above < 0) continue;
        entry->pt = above;
        entry->word = 0;
      } else if (rank < result->ranked_count[region]) {
        entry->pt = result->ranked_pt[region][rank];
        entry->word = result->ranked_word[region][rank];
        above = entry->pt;
      } else {
        above = -1;
        continue;
      }
      entry->region = region;
      entry->rank = rank;
      total++;
    }
  }
  qsort(entries, (size_t)total, sizeof entries[0], compare_entries);

  for (int rank = 0; rank < 128; rank++) {
    uint64_t word = rank < total ? entries[rank].word : 0;
    result->out_region[rank] = rank < total ? entries[rank].region : -1;
    result->out_rank[rank] = rank < total ? entries[rank].rank : -1;
    result->words[(rank & 1) * BPF_MODEL_FRAME_WORDS + 1 + rank / 2] = word;
  }
  bpf_objects_build(result);
}

void bpf_event_process(const uint64_t *payload, const bpf_config_t *config, const bpf_tag_t *tag,
                       uint64_t error, bpf_event_result_t *result) {
  static region_store_t stores[BPF_MODEL_MAX_REGIONS];
  static candidate_t all[32];

  memset(result->region_counts, 0, sizeof result->region_counts);
  memset(result->region_stored, 0, sizeof result->region_stored);
  memset(result->cluster_copy, 0, sizeof result->cluster_copy);
  result->tag = *tag;
  result->object_config.jet_seed_pt = config->jet_seed_pt & 0xFFFF;
  result->object_config.jet_pt_min = config->jet_pt_min & 0xFFFF;
  result->object_config.tau_signal_dr2 = config->tau_signal_dr2 & 0xFFFF;
  result->object_config.tau_pt_min = config->tau_pt_min & 0xFFFF;
  result->object_config.tau_pi0_pt = config->tau_pi0_pt & 0xFFFF;
  result->object_config.tau_iso = config->tau_iso & 0xFFFF;

  collect_objects(payload, result);
  mark_displaced(config, result);
  regionize(result, stores);
  find_vertex(config, result);

  for (int region = 0; region < bpf_build.regions; region++) {
    int count = process_region(region, &stores[region], config, result, all);
    result->ranked_count[region] = count;
    for (int rank = 0; rank < count; rank++) {
      result->ranked_pt[region][rank] = all[rank].pt;
      result->ranked_word[region][rank] = candidate_word(&all[rank]);
    }
    for (int x = 0; x < 2 * KINDS; x++) {
      if (result->region_counts[region][x]) error |= 1ull << (ERROR_OVERFLOW_LSB + region);
    }
  }
  result->error = error;

  // Output words
  uint64_t *link0 = &result->words[0];
  uint64_t *link1 = &result->words[BPF_MODEL_FRAME_WORDS];
  link0[0] = 0;
  if (result->vertex_valid) {
    link0[0] = 1ull << 63;
    link0[0] |= (uint64_t)(result->vertex_z & 0x3FF) << 53;
    link0[0] |= (uint64_t)result->vertex_frac << 52;
    link0[0] |= (uint64_t)result->sum_w & 0xFFFFFFF;
  }
  link1[0] = error;
  bpf_event_merge(result, NULL);
  link0[65] = trailer_word(link0, tag);
  link1[65] = trailer_word(link1, tag);
}
