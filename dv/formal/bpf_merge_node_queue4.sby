[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -I . -G DEPTH=4 bpf_merge_fifo.sv bpf_merge_node.sv bpf_merge_node_formal.sv --top bpf_merge_node_formal
prep -top bpf_merge_node_formal

[files]
../../rtl/common/bpf_assert.svh
../../rtl/backend/bpf_merge_fifo.sv
../../rtl/backend/bpf_merge_node.sv
bpf_merge_node_formal.sv
