`verilator_config

// Package constants are shared by every unit, and a build or a lint top does not use them all
lint_off -rule UNUSEDPARAM -file "*rtl/bpf_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/common/bpf_secded_pkg.sv"

// disable iff in the BPF_ASSERT macros reads the asynchronous reset inside assertions only
lint_off -rule SYNCASYNCNET
