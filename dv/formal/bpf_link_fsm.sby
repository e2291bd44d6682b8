[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -I . bpf_pkg.sv bpf_link_fsm.sv bpf_link_fsm_formal.sv --top bpf_link_fsm_formal
prep -top bpf_link_fsm_formal

[files]
../../rtl/common/bpf_assert.svh
../../rtl/bpf_pkg.sv
../../rtl/ingress/bpf_link_fsm.sv
bpf_link_fsm_formal.sv
