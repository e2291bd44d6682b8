// Toy event generator for the Butuan-PF testbench, callable over DPI-C
#ifndef BPF_GEN_H
#define BPF_GEN_H

#ifdef __cplusplus
extern "C" {
#endif

#define BPF_GEN_ROWS 62
#define BPF_GEN_LINKS 16

// Event modes
enum {
  BPF_GEN_PHYSICS = 0,      // hard scatter plus pile-up at the current occupancy settings
  BPF_GEN_EMPTY = 1,        // every word null
  BPF_GEN_NO_TRACKS = 2,    // physics without any track
  BPF_GEN_EDGES = 3,        // objects on the phi seam and on core, halo and eta row edges
  BPF_GEN_FULL_REGION = 4,  // one region over capacity in every kind, halo copies first
  BPF_GEN_LAST_TRACK = 5,   // a full track store whose largest track is the last core copy
  BPF_GEN_LAST_NEUTRAL = 6, // no tracks, the largest photon and neutral hadron in the last slots
  BPF_GEN_ALPHA = 7,        // isolated neutrals whose alpha lands on or near the median
  BPF_GEN_TIES = 8,         // equal pT, equal distances and equal vertex windows
  BPF_GEN_FULL_LOAD = 9,    // every track word used and a full hadronic store in every region
  BPF_GEN_FULL_STORES = 10, // every store of every region at capacity, a quarter of the tracks off the vertex
  BPF_GEN_RANK_EDGE = 11,   // tracks only, about 128 of them kept by the pile-up cut
  BPF_GEN_BUSY_REGIONS = 12, // physics behind ten vertex tracks in every region, pT interleaved
  BPF_GEN_MODES = 13
};

void bpf_gen_init(int large, int seed);

// Settings by name (see the table in bpf_gen.c), kept until changed
void bpf_gen_set(const char *name, int value);

// Fills payload[row * 16 + link] for one event and returns the number of objects placed
int bpf_gen_event(int mode, unsigned long long *payload);

// Facts about the last event: "dropped" (objects beyond link capacity), "target_region",
// "target_row", "target_link" (position of the object placed last on purpose), "alpha_hits"
// (neutrals placed with alpha within 2 units of their median), "displaced_tracks" (tracks of
// long-lived decays added, before any drop at the link capacity)
int bpf_gen_info(const char *name);

// Ethernet CRC-32 of count words, least significant byte first
unsigned int bpf_gen_crc32(const unsigned long long *words, int count);

// Region geometry of the build given to bpf_gen_init, from the eta and phi fields of a word
int bpf_gen_core_region(int eta, int phi);
int bpf_gen_in_extended(int region, int eta, int phi);

#ifdef __cplusplus
}
#endif

#endif
