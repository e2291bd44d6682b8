[options]
mode cover
depth 100
multiclock on
vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -I . bpf_reg_pkg.sv bpf_sync_2ff.sv bpf_core_read_bridge.sv bpf_core_read_bridge_formal.sv --top bpf_core_read_bridge_formal
prep -top bpf_core_read_bridge_formal

[files]
../../rtl/common/bpf_assert.svh
../../rtl/common/bpf_sync_2ff.sv
../../rtl/control/bpf_reg_pkg.sv
../../rtl/control/bpf_core_read_bridge.sv
bpf_core_read_bridge_formal.sv
