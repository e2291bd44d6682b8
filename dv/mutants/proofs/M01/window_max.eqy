# M01 changes only the condition of a generate block that is false in both trees, so the window
# maximum must be equal. The parameters are the small build's, which vertex_small runs.
# One partition over the whole module: split per bit, eqy spends longer cutting the 127 compare
# nodes into 8,448 partitions than proving them.
[gold]
read_slang -D SYNTHESIS -I gold/common -G LEAVES=126 -G SUM_W=25 --top bpf_vertex_window_max gold/bpf_pkg.sv gold/vertex/bpf_vertex_window_max.sv
prep -top bpf_vertex_window_max
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS -I gate/common -G LEAVES=126 -G SUM_W=25 --top bpf_vertex_window_max gate/bpf_pkg.sv gate/vertex/bpf_vertex_window_max.sv
prep -top bpf_vertex_window_max
memory_map
opt_clean

[partition *]
merge *

[strategy sat]
use sat
depth 2
