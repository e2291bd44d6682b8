# M76 limits the tau count at 8 also when exactly 8 taus come in, which gives 8 either way, so
# the sorter's logic must be equal in both trees. The sorting network is the same file in both
# trees, and its ports alone, as a black box, keep the proof to the sorter's own logic.
[gold]
read_slang -D SYNTHESIS -I gold/common --top bpf_tau_sorter gold/bpf_pkg.sv proof/bpf_sort_network_box.sv gold/objects/bpf_tau_sorter.sv
prep -top bpf_tau_sorter
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS -I gate/common --top bpf_tau_sorter gate/bpf_pkg.sv proof/bpf_sort_network_box.sv gate/objects/bpf_tau_sorter.sv
prep -top bpf_tau_sorter
memory_map
opt_clean

# Synthesis may build the count from the overflow flag in one tree and not in the other, so the
# flag's logic joins the count's partition instead of being cut there
[partition *]
amend overflow_o

[strategy sat]
use sat
depth 2
