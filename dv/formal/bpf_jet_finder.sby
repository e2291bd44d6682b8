[options]
mode bmc
depth 20

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -I . -G PAIRS=2 bpf_pkg.sv bpf_objects_tb_pkg.sv bpf_jet_cone.sv bpf_jet_finder.sv bpf_jet_finder_formal.sv --top bpf_jet_finder_formal
prep -top bpf_jet_finder_formal

[files]
../../rtl/common/bpf_assert.svh
../../rtl/bpf_pkg.sv
../unit/common/bpf_objects_tb_pkg.sv
../../rtl/objects/bpf_jet_cone.sv
../../rtl/objects/bpf_jet_finder.sv
bpf_jet_finder_formal.sv
