// Butuan-PF transaction-level reference model, callable over DPI-C
#ifndef BPF_MODEL_H
#define BPF_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

// Clock convention
//
// The testbench calls bpf_model_clock() once for every rising edge of clk_i while rst_ni is high,
// passing the input port values that the block samples at that edge. The calls are numbered from
// 0 after bpf_model_init() or bpf_model_core_reset(), and that number is the clock index used
// everywhere below. Clocks 0 and 1 are the synchronous reset release, so their inputs are
// ignored. The clock on which bc0_i is sampled high is clock 0 of an orbit.
//
// An output word "on clock t" is the value of out_valid_o, out_ctrl_o and out_data_o seen at the
// same rising edge t. Word 0 of the event of slot k is on clock W(k) - 1 + 400, which is
// N(k) + 471, and words 1 to 65 follow on consecutive clocks.
//
// APB-domain effects (shadow writes, CTRL, LINK_MASK) take effect in the model from the next
// bpf_model_clock() call, so the testbench calls bpf_model_apb_write() at the core clock by which
// the write has certainly reached the core. Keep RESYNC writes, LINK_MASK changes and CLEAR away
// from a bc0_i pulse, a verdict and a counter read by a few tens of clocks, because the
// crossing latency is not specified.
//
// Arrays are plain pointers of 32- or 64-bit elements with the size given here. In SystemVerilog,
// import them as sized unpacked arrays, for example
//   import "DPI-C" function void bpf_model_clock(input int bc0, input int ocr, input int unsigned
//     valid, input int unsigned ctrl, input int unsigned up, input longint unsigned data[16]);

// Sizes
#define BPF_MODEL_MAX_LINKS 16
#define BPF_MODEL_MAX_REGIONS 9
#define BPF_MODEL_ROWS 62
#define BPF_MODEL_FRAME_WORDS 66
#define BPF_MODEL_EVENT_WORDS (2 * BPF_MODEL_FRAME_WORDS)
#define BPF_MODEL_LATENCY 400
#define BPF_MODEL_OUTPUT_LINKS 3
#define BPF_MODEL_OBJECT_WORDS 26
#define BPF_MODEL_MAX_JETS 16
#define BPF_MODEL_MAX_TAUS 8

// Life cycle
// Power-on: both domains reset. large is 0 for the small build and 1 for the large build.
void bpf_model_init(int large);
// Core reset asserted while the APB domain is out of reset (call when rst_ni falls). Events in
// flight are discarded, a commit in progress is aborted, the shadow registers are kept and
// STATUS.CONFIG_LOST is set. Clock numbering restarts at 0. A core reset that starts inside an
// APB reset leaves CONFIG_LOST clear, so call bpf_model_apb_reset() after this one for it.
void bpf_model_core_reset(void);
// APB reset asserted. Shadow registers return to reset values and a copy not yet completed is
// aborted (CORE_STATUS.ABORT_APB).
void bpf_model_apb_reset(void);

// One core clock of inputs. valid, ctrl and up hold bit l for link l, data holds 16 words
// (entries above the build's link count are ignored).
void bpf_model_clock(int bc0, int ocr, unsigned int valid, unsigned int ctrl, unsigned int up,
                     const unsigned long long *data);
// Clock index of the next bpf_model_clock() call
unsigned long long bpf_model_clock_count(void);

// Expected output on the clock just modelled: valid, ctrl and data of output link 0, 1 or 2
// (the objects link)
void bpf_model_output(int link, int *valid, int *ctrl, unsigned long long *data);

// Registers
// Returns 1 when the access must complete with PSLVERR. Effects as described above.
int bpf_model_apb_write(unsigned int addr, unsigned int data);
// The same write completed by an APB side that still sees the core in reset, which it may for a
// write that starts less than 8 core clocks plus 4 pclk_i cycles after rst_ni deasserts. The
// testbench picks this call or the one above from what the block answered.
int bpf_model_apb_write_seen_in_reset(unsigned int addr, unsigned int data);
// Expected read data of any register at the current clock, *pslverr as for writes. Counters
// change while traffic runs, so for a core register compare against the values at the request
// and at the completion clock and accept anything in between. EVENTS, JET_OVERFLOW and
// TAU_OVERFLOW count an event on its trailer clock.
unsigned int bpf_model_apb_read(unsigned int addr, int *pslverr);

// Commit timing. The specification lets the copy finish at any time after the COMMIT write (and
// no earlier than 640 clocks after the previous flip). Call this at the clock by which the copy
// has certainly completed, for example when a STATUS read shows COMMIT_PENDING clear. The flip
// then happens at the next orbit start. Returns 1 when an orbit start lies between the earliest
// possible completion and now, so the flip orbit is not determined by the specification.
// To stay clear of this, commit at least 1000 clocks before an orbit start and at least 640
// clocks after the previous flip, and call this before that orbit start.
int bpf_model_commit_complete(void);
// 1 while a commit is written and not yet completed in the model
int bpf_model_commit_pending(void);
// Number of situations so far whose outcome the specification leaves open (each is also printed
// to stderr with "bpf_model:"). Results that depend on them are not checkable.
int bpf_model_ambiguity_count(void);

// Memory errors
// Flips bit bit_index (0 to 71) of the stored codeword at address of one protected buffer on
// clock `clock`, as the testbench does through flip_bit. buffer 0 is an event buffer (unit link,
// address {s, row}), 1 a candidate buffer bank (unit 2 x region + bank, address {s, rank >> 1}),
// 2 an output buffer (unit output link, address {s, pair}). Give every flip before the deadline
// of the event it lands on. A flip that lands outside the flip windows of the architecture
// document, or whose count or effect the specification leaves open, counts as an ambiguity.
// Returns 1 for a flip that names no word.
int bpf_model_mem_flip(int buffer, int unit, int address, int bit_index, unsigned long long clock);

// Events
// An event record is ready at the verdict clock W(k) of its slot, long before its output. The queue
// is unbounded and a record holds about 64 kB, so pop events as they come.
int bpf_model_event_ready(void);
// Pops the oldest event. words holds link 0 words 0 to 65 then link 1 words 0 to 65.
// tag[4]: slot k, expected crossing ID, expected orbit ID (24 bits), epoch. Returns 0 when the
// queue is empty. The side information below refers to the last popped event.
int bpf_model_pop_event(unsigned long long *word0_clock, unsigned long long *words,
                        unsigned int *tag);

// Side information of the last popped event
// The 66 words of output link 2 (objects link). Also valid after bpf_model_event_direct() and
// bpf_model_event_lost().
void bpf_model_event_objects(unsigned long long *words);
// Slot start N(k) and deadline W(k) as clock indices
void bpf_model_event_times(unsigned long long *start, unsigned long long *deadline);
// Per link verdict (0 missing, 1 crc, 2 id, 3 good), state before the verdict (0 DOWN,
// 1 HUNTING, 2 QUALIFYING, 3 ACTIVE) and delivery (1 when the payload was delivered)
void bpf_model_event_link(int link, int *verdict, int *state, int *delivered);
// counts[8]: per kind (0 track, 1 hadronic, 2 EM, 3 muon) core truncations then halo drops,
// as counts[2 * kind + x]. stored[4]: objects stored per kind (core and halo).
void bpf_model_event_region(int region, unsigned int *counts, unsigned int *stored);
// Candidates ranked in a region, 0 to 32
int bpf_model_event_ranked(int region);
// Hadronic slot h (0 to 23) of a region: returns 0 empty, 1 core copy, 2 halo copy.
// et, charged share and neutral pT satisfy charged + neutral = et for every stored cluster.
int bpf_model_event_cluster(int region, int slot, unsigned int *et, unsigned int *charged,
                            unsigned int *neutral);
// Vertex: valid, z, fraction flag, SW and SZ
void bpf_model_event_vertex(int *valid, int *z, int *frac, long long *sum_w, long long *sum_z);
// Input objects of the event (delivered, non-null), in input position order
int bpf_model_event_object_count(void);
// Object i: row, link, word, region of its core copy and its store slot there, or region -1 and
// slot -1 when the core copy was truncated.
void bpf_model_event_object(int index, int *row, int *link, unsigned long long *word, int *region,
                            int *slot);

// Event level without the front end
// Processes one event from its 62 x 16 payload words (row-major, word [row * 16 + link], null
// or undelivered words zero) with the configuration currently in the shadow registers. error is
// ORed into the error word (link and timing bits), overflow bits are added. tag as in
// bpf_model_pop_event. The side information functions then refer to this event.
void bpf_model_event_direct(const unsigned long long *payload, unsigned long long error,
                            const unsigned int *tag, unsigned long long *words);
// Global sort of the last direct event again, with bit r of lost[region] marking rank r of that
// region as lost to a double-bit error (one entry per region of the build). Only the output ranks
// (words 1 to 64 of each link) change.
void bpf_model_event_lost(const unsigned int *lost, unsigned long long *words);

// Building blocks, for unit tests
unsigned int bpf_model_crc32(const unsigned long long *words, int count);
// Table 0 T (0 to 63), 1 G (0 to 256), 2 E (0 to 256), 3 K (0 to 63)
unsigned int bpf_model_table(int table, int index);
// Pile-up terms (step 2, units of 2^-31) of neighbours with pT (before the 4095 clamp) and dr2
// (0 to 8403)
void bpf_model_pu_terms(int count, const unsigned int *pt, const unsigned int *dr2,
                        unsigned long long *terms);
// Pile-up weight of one neutral from its neighbours' pT (before the 4095 clamp) and dr2, with
// the eta bin's median and inverse RMS. *alpha gets A (0 when S is 0). Returns 0 to 256.
int bpf_model_pu_weight(int count, const unsigned int *pt, const unsigned int *dr2, int median,
                        unsigned int invrms, long long *alpha);
// Event objects from 128 output rank words in rank order: words 0 to 25 of the objects link.
// Thresholds are the 16-bit register values.
void bpf_model_objects_from_ranks(const unsigned long long *ranks, unsigned int jet_seed_pt,
                                  unsigned int jet_pt_min, unsigned int tau_signal_dr2,
                                  unsigned int tau_pt_min, unsigned int tau_pi0_pt,
                                  unsigned int tau_iso, unsigned long long *words);
// Jets of 128 rank words in creation order (16 entries each, zero past the count): pT, seed eta
// and phi and constituent count. member[128] gets the jet a rank joined, -1 when unclustered and
// -2 for a null rank. Returns the number of jets created.
int bpf_model_jets_from_ranks(const unsigned long long *ranks, unsigned int jet_seed_pt,
                              unsigned int *jet_pt, int *jet_eta, int *jet_phi,
                              unsigned int *jet_count, int *overflow, int *member);
// Displaced constituents of the jets of 128 rank words (candidate word bit 1), in creation order
// as bpf_model_jets_from_ranks, 16 entries, saturated at 15 and zero past the count. Returns the
// number of jets created.
int bpf_model_jet_displaced_from_ranks(const unsigned long long *ranks, unsigned int jet_seed_pt,
                                       unsigned int *displaced);
// Signal-cone sums of the jets of 128 rank words, in creation order, 16 entries each, zero past
// the count: N (0 to 4), Q (exact charge sum over all charged hadrons in the signal cone), PC and
// PG (each saturated at 65535) and E (0 or 1). Returns the number of jets created.
int bpf_model_tau_sums_from_ranks(const unsigned long long *ranks, unsigned int jet_seed_pt,
                                  unsigned int tau_signal_dr2, unsigned int *prongs, int *charge,
                                  unsigned int *charged_pt, unsigned int *photon_pt, int *lepton);
// Tau words (8 entries, zero past the count) of jets in creation order with their signal-cone
// sums and their pT and seed eta/phi. Returns the number of taus sent and sets *overflow.
// Q is only looked at while N is at most 3, so a charge taken modulo 8 and sign-extended from
// 3 bits, as the design keeps it, gives the same words.
int bpf_model_taus_from_jets(int jets, const unsigned int *jet_pt, const int *jet_eta,
                             const int *jet_phi, const unsigned int *prongs, const int *charge,
                             const unsigned int *charged_pt, const unsigned int *photon_pt,
                             const int *lepton, unsigned int tau_pt_min, unsigned int tau_pi0_pt,
                             unsigned int tau_iso, unsigned long long *tau_words, int *overflow);
// Missing transverse energy of count candidates (pT taken as 16 bits, any phi). *scalar_sum is
// SS before the 20-bit limit of the objects word, saturated at 0xFFFFFFFF.
void bpf_model_met(int count, const unsigned int *pt, const int *phi, unsigned int *met,
                   int *met_phi, unsigned int *scalar_sum);
// Runs the built-in self-test, prints PASS or FAIL lines per case, returns the failure count
int bpf_model_selftest(void);

#ifdef __cplusplus
}
#endif

#endif
