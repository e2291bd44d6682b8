# The cast only sets the width at which the shift is done, and fraction keeps the low 13 bits,
# which a left shift gives the same at either width
[gold]
read_slang -D SYNTHESIS -I gold/common --top bpf_pu_lane gold/bpf_pkg.sv gold/engine/bpf_pu_tables_pkg.sv gold/engine/bpf_pu_lane.sv
prep -top bpf_pu_lane
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS -I gate/common --top bpf_pu_lane gate/bpf_pkg.sv gate/engine/bpf_pu_tables_pkg.sv gate/engine/bpf_pu_lane.sv
prep -top bpf_pu_lane
memory_map
opt_clean

[strategy sat]
use sat
depth 2
