[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -I . bpf_sync_2ff.sv bpf_pulse_sync.sv bpf_pulse_sync_formal.sv --top bpf_pulse_sync_formal
prep -top bpf_pulse_sync_formal

[files]
../../rtl/common/bpf_assert.svh
../../rtl/common/bpf_sync_2ff.sv
../../rtl/common/bpf_pulse_sync.sv
bpf_pulse_sync_formal.sv
