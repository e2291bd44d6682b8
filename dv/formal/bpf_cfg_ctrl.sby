[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -I . bpf_pkg.sv bpf_reg_pkg.sv bpf_sync_2ff.sv bpf_cfg_ctrl.sv bpf_cfg_ctrl_formal.sv --top bpf_cfg_ctrl_formal
prep -top bpf_cfg_ctrl_formal

[files]
../../rtl/common/bpf_assert.svh
../../rtl/bpf_pkg.sv
../../rtl/control/bpf_reg_pkg.sv
../../rtl/common/bpf_sync_2ff.sv
../../rtl/control/bpf_cfg_ctrl.sv
bpf_cfg_ctrl_formal.sv
