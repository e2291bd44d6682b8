# At used_end equal to CAP both sides select CAP, so the compare's edge case gives the same value.
[gold]
read_slang -D SYNTHESIS -I gold/common --top bpf_region_slots gold/bpf_pkg.sv gold/regionizer/bpf_region_slots.sv
prep -top bpf_region_slots
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS -I gate/common --top bpf_region_slots gate/bpf_pkg.sv gate/regionizer/bpf_region_slots.sv
prep -top bpf_region_slots
memory_map
opt_clean

[partition bpf_region_slots]
merge *_q
merge *_o

[strategy sat]
use sat
depth 2
