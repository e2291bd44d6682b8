// DPI-C imports of the reference model (see dv/model/bpf_model.h)
package bpf_model_dpi_pkg;

  // Life cycle and clocks
  import "DPI-C" function void bpf_model_init(input int large_build);
  import "DPI-C" function void bpf_model_core_reset();
  import "DPI-C" function void bpf_model_apb_reset();
  import "DPI-C" function void bpf_model_clock(
    input int bc0,
    input int ocr,
    input int unsigned valid,
    input int unsigned ctrl,
    input int unsigned up,
    input longint unsigned data[16]
  );
  import "DPI-C" function longint unsigned bpf_model_clock_count();
  import "DPI-C" function void bpf_model_output(
    input int link,
    output int valid,
    output int ctrl,
    output longint unsigned data
  );

  // Registers and commit
  import "DPI-C" function int bpf_model_apb_write(
    input int unsigned addr,
    input int unsigned data
  );
  import "DPI-C" function int bpf_model_apb_write_seen_in_reset(
    input int unsigned addr,
    input int unsigned data
  );
  import "DPI-C" function int unsigned bpf_model_apb_read(
    input int unsigned addr,
    output int pslverr
  );
  import "DPI-C" function int bpf_model_commit_complete();
  import "DPI-C" function int bpf_model_commit_pending();
  import "DPI-C" function int bpf_model_ambiguity_count();

  // Memory errors
  import "DPI-C" function int bpf_model_mem_flip(
    input int buffer,
    input int unit,
    input int address,
    input int bit_index,
    input longint unsigned clock
  );

  // Events
  import "DPI-C" function int bpf_model_event_ready();
  import "DPI-C" function int bpf_model_pop_event(
    output longint unsigned word0_clock,
    output longint unsigned words[132],
    output int unsigned tag[4]
  );
  import "DPI-C" function void bpf_model_event_times(
    output longint unsigned start,
    output longint unsigned deadline
  );
  import "DPI-C" function void bpf_model_event_link(
    input  int link,
    output int verdict,
    output int state,
    output int delivered
  );
  import "DPI-C" function void bpf_model_event_region(
    input int region,
    output int unsigned counts[8],
    output int unsigned stored[4]
  );
  import "DPI-C" function int bpf_model_event_ranked(input int region);
  import "DPI-C" function int bpf_model_event_cluster(
    input int region,
    input int slot,
    output int unsigned et,
    output int unsigned charged,
    output int unsigned neutral
  );
  import "DPI-C" function void bpf_model_event_vertex(
    output int valid,
    output int z,
    output int frac,
    output longint sum_w,
    output longint sum_z
  );
  import "DPI-C" function int bpf_model_event_object_count();
  import "DPI-C" function void bpf_model_event_object(
    input int index,
    output int row,
    output int link,
    output longint unsigned word,
    output int region,
    output int slot
  );
  import "DPI-C" function void bpf_model_event_objects(output longint unsigned words[66]);
  import "DPI-C" function void bpf_model_event_direct(
    input longint unsigned payload[992],
    input longint unsigned error,
    input int unsigned tag[4],
    output longint unsigned words[132]
  );

  // Building blocks
  import "DPI-C" function int unsigned bpf_model_crc32(
    input longint unsigned words[66],
    input int count
  );
  import "DPI-C" function int unsigned bpf_model_table(
    input int table_index,
    input int index
  );
  import "DPI-C" function void bpf_model_objects_from_ranks(
    input longint unsigned ranks[128],
    input int unsigned jet_seed_pt,
    input int unsigned jet_pt_min,
    input int unsigned tau_signal_dr2,
    input int unsigned tau_pt_min,
    input int unsigned tau_pi0_pt,
    input int unsigned tau_iso,
    output longint unsigned words[26]
  );
  import "DPI-C" function int bpf_model_jets_from_ranks(
    input longint unsigned ranks[128],
    input int unsigned jet_seed_pt,
    output int unsigned jet_pt[16],
    output int jet_eta[16],
    output int jet_phi[16],
    output int unsigned jet_count[16],
    output int overflow,
    output int member[128]
  );
  import "DPI-C" function int bpf_model_jet_displaced_from_ranks(
    input longint unsigned ranks[128],
    input int unsigned jet_seed_pt,
    output int unsigned displaced[16]
  );
  import "DPI-C" function int bpf_model_tau_sums_from_ranks(
    input longint unsigned ranks[128],
    input int unsigned jet_seed_pt,
    input int unsigned tau_signal_dr2,
    output int unsigned prongs[16],
    output int charge[16],
    output int unsigned charged_pt[16],
    output int unsigned photon_pt[16],
    output int lepton[16]
  );
  // Entries past jets are ignored
  import "DPI-C" function int bpf_model_taus_from_jets(
    input int jets,
    input int unsigned jet_pt[16],
    input int jet_eta[16],
    input int jet_phi[16],
    input int unsigned prongs[16],
    input int charge[16],
    input int unsigned charged_pt[16],
    input int unsigned photon_pt[16],
    input int lepton[16],
    input int unsigned tau_pt_min,
    input int unsigned tau_pi0_pt,
    input int unsigned tau_iso,
    output longint unsigned tau_words[8],
    output int overflow
  );
  // count is at most 128 here
  import "DPI-C" function void bpf_model_met(
    input int count,
    input int unsigned pt[128],
    input int phi[128],
    output int unsigned met,
    output int met_phi,
    output int unsigned scalar_sum
  );
  import "DPI-C" function int bpf_model_selftest();

endpackage
