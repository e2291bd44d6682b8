# Both builds have one muon link, so lane is always 0 and the link index is the same constant.
# The membership and slot units are unchanged and read as black boxes.
[gold]
read_slang -D SYNTHESIS -I gold/common --top bpf_regionizer --blackboxed-module bpf_region_member --blackboxed-module bpf_region_slots -G BUILD=0 gold/bpf_pkg.sv gold/regionizer/bpf_region_member.sv gold/regionizer/bpf_region_slots.sv gold/regionizer/bpf_regionizer.sv
prep -top bpf_regionizer
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS -I gate/common --top bpf_regionizer --blackboxed-module bpf_region_member --blackboxed-module bpf_region_slots -G BUILD=0 gate/bpf_pkg.sv gate/regionizer/bpf_region_member.sv gate/regionizer/bpf_region_slots.sv gate/regionizer/bpf_regionizer.sv
prep -top bpf_regionizer
memory_map
opt_clean

# Registers, entries and ports are merged into a few partitions. Without this eqy makes one
# partition per bit (13,063 in the small build), and merging every name crashes the partitioner.
[partition bpf_regionizer]
merge *_q
merge *_entry
merge *_o

[strategy sat]
use sat
depth 2
