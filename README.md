# Butuan-PF

Butuan-PF is a Level-1 trigger particle-flow and pile-up correlator for a hadron collider at about
200 pile-up. Every 66 core clocks it takes one time-multiplexed event over its input links, builds
particle-flow candidates in parallel region engines, finds the primary vertex, weights neutral
candidates against pile-up and sends the top 128 candidates out on two links at a fixed latency,
with every input error flagged. It is written in SystemVerilog for the ASAP7 flow at 440.88 MHz.

```
 links --> link ingress --> rows --+--> regionizer --> region stores --> region engines --> candidate buffers
 (6/16)   align, CRC, IDs,         |                                    link, pile-up,            |
          event buffers            +--> vertex finder --> vertex -----> region sort               v
 bc0   --> timebase --> schedule strobes to every stage                                    global sorter
 APB   --> register block == configuration banks ==> every stage                                  |
 error reports from every unit --> error controller --> error word --> output framer <------------+--> 2 output links
```

## Builds

| build | parameter | input links | region engines | regions (eta x phi) |
|---|---|---|---|---|
| small | `LARGE=0` | 6 | 3 | 1 x 3 |
| large | `LARGE=1` | 16 | 9 | 3 x 3 |

Both builds come from one source, `rtl/bpf_top.sv`, with the file lists `rtl/bpf_small.f` and
`rtl/bpf_large.f`.

## Documents

- `doc/interface.rst`: everything seen at the ports and registers, every bit-exact rule.
- `doc/architecture.rst`: units, the static event schedule and the internal interfaces.
- `doc/design_review.rst`: the review findings of the plan and the tests that cover them.
- `doc/verification.rst`: the test plan, the tests and what they check.
- `doc/known_issues.rst`: failing tests, missed targets and features not yet built.
- `sw/bpf_regs.h`: the register map for software.

## Building and testing

The CI command, which `.ci/run` calls after installing what it needs, is

```
make lint elab test weights
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, Verible format check |
| `make elab` | Yosys (read_slang) on both builds: no latch, loop, undriven or multiply driven net |
| `make test` | every unit and top-level test (Verilator, assertions on, fixed seeds) |
| `make weights` | pile-up weights of the reference model against double precision, bound 1/256 |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy |
| `make synth` | synthesis and slow-corner timing of a chosen top with the OpenROAD flow |

Tools: Verilator 5, slang, Verible, Yosys with read_slang, Python 3 with NumPy, and for
`make synth` the OpenROAD flow scripts with the ASAP7 platform.

## Measured results

Every figure below names the target that measured it.

| quantity | target | measured | measured by |
|---|---|---|---|
| latency, W(k) - 1 to word 0 | identical on every event, L + 8 <= 600 | 400 clocks on every event of every top-level test, so at most 408 from the last input word | `make test` (dv/tb) |
| pile-up weight against double precision, model | within 1/256 (0.0039) | worst 0.00209 over 144,000 neutrals | `make weights` |
| pile-up weight against double precision, RTL | within 1/256 (0.0039) | worst 0.00205 over about 84,000 weights | `make test` (pu_weight) |
| tests | all pass | 90 passed, 0 failed (unit tests of every unit and 21 top-level tests, 20 on the small build and 1 on the large build) | `make test` |

Synthesis with the OpenROAD flow scripts on ASAP7, followed by setup timing at the slow corner
(WC) against the 2.268 ns clock, before placement (`make synth SYNTH_TOP=<module>`, small build
where it applies). These are synthesis-only figures: no placement, routing or hold analysis has
been run, and the whole top level has not been synthesized yet.

| module | cells | worst setup slack at WC |
|---|---|---|
| bpf_merge_node (global sorter node) | 9,237 | +971 ps |
| bpf_global_sorter | 54,013 | +732 ps |
| bpf_pu_lane (pile-up pair lane) | 5,885 | +350 ps |
| bpf_pu_alpha | 9,639 | +803 ps |
| bpf_vertex_divider | 3,080 | +857 ps |
| bpf_tkcalo_linker | 13,975 | +959 ps |
| bpf_regionizer | 126,855 | +1,150 ps |
| bpf_register_block | 26,131 | +814 ps |

What is not built yet, and every failing test, is listed in `doc/known_issues.rst`.
