# M31 changes only the generate condition around an assertion, which synthesis drops, so the
# divider's logic must be equal in both trees
[gold]
read_slang -D SYNTHESIS -I gold/common --top bpf_vertex_divider gold/bpf_pkg.sv gold/vertex/bpf_vertex_divider.sv
prep -top bpf_vertex_divider
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS -I gate/common --top bpf_vertex_divider gate/bpf_pkg.sv gate/vertex/bpf_vertex_divider.sv
prep -top bpf_vertex_divider
memory_map
opt_clean

# Each of the 895 partitions is small, and yosys sat proves one far faster than a sby run
[strategy sat]
use sat
depth 2
