[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -I . bpf_pkg.sv bpf_region_slots.sv bpf_region_slots_formal.sv --top bpf_region_slots_formal
prep -top bpf_region_slots_formal

[files]
../../rtl/common/bpf_assert.svh
../../rtl/bpf_pkg.sv
../../rtl/regionizer/bpf_region_slots.sv
bpf_region_slots_formal.sv
