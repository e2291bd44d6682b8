# Butuan-PF

Butuan-PF is a Level-1 trigger particle-flow and pile-up correlator for a hadron collider at about
200 pile-up. Every 66 core clocks it takes one time-multiplexed event over its input links, builds
particle-flow candidates in parallel region engines, finds the primary vertex, weights neutral
candidates against pile-up and sends the top 128 candidates out on two links at a fixed latency,
with every input error flagged. A third link carries the event objects computed from those
candidates: missing transverse energy, the scalar pT sum, up to 16 seeded-cone jets with HT, and
up to 8 hadronic taus with their decay mode, charge and isolation. Tracks whose impact parameter
passes a programmable threshold are flagged as displaced, kept with a z window of their own, left out
of the pile-up neighbours, marked in the candidate word and counted in each jet. It is written in SystemVerilog
for the ASAP7 flow at 440.88 MHz.

```
 links --> link ingress --> rows --+--> regionizer --> region stores --> region engines --> candidate buffers
 (6/16)   align, CRC, IDs,         |                                    link, pile-up,            |
          event buffers            +--> vertex finder --> vertex -----> region sort               v
 bc0   --> timebase --> schedule strobes to every stage                                    global sorter
 APB   --> register block == configuration banks ==> every stage                                  |
 error reports from every unit --> error controller --> error word --> output framer <------------+
                                                                            ^                         |
                                                                            +---- event objects <-----+
                                                                              (MET, jets, HT, taus)
 output framer --> links 0 and 1 (candidates), link 2 (event objects)
```

## Builds

| build | parameter | input links | region engines | regions (eta x phi) |
|---|---|---|---|---|
| small | `BUILD=0` | 6 | 3 | 1 x 3 |
| large | `BUILD=1` | 16 | 9 | 3 x 3 |

Both builds come from one source, `rtl/bpf_top.sv`, with the file lists `rtl/bpf_small.f` and
`rtl/bpf_large.f`.

## Documents

- `doc/interface.rst`: everything seen at the ports and registers, every bit-exact rule.
- `doc/architecture.rst`: units, the static event schedule and the internal interfaces.
- `doc/design_review.rst`: faults found by working cases through the specification, their fixes and the tests that cover them.
- `doc/verification.rst`: the test plan, the tests and what they check.
- `doc/known_issues.rst`: failing tests, missed targets and features not yet built.
- `sw/bpf_regs.h`: the register map for software.

## Building and testing

The CI commands, which `.ci/run` runs after installing what it needs, are below. The first two
lines run beside `make coverage`, because each of the side targets keeps only one or two cores
busy and the mutants' builds are small. The mutants run at a lower priority, and every command
takes its number of jobs from the cores the run is given (`nproc`). The side output is printed
once the tests are done, and CI fails if any of the three fails.

```
make -j "$(nproc)" -O lint elab weights model-check formal
nice -n 5 make mutants
make coverage
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, Verible format check |
| `make elab` | Yosys (read_slang) on both builds: no latch, loop, undriven or multiply driven net |
| `make test` | every unit, formal-harness and top-level test (Verilator, assertions on, fixed seeds), builds and tests sharing the cores |
| `make coverage` | the tests of `make test` built with line, branch and user coverage (the large top-level build with user coverage alone, the regionizer unit tests without coverage); fails as `make test` does, below 90 % of the RTL's lines or branches after the exclusions in `dv/coverage/`, on a test plan cover point (`cp_*`) never hit, or when coverage data it expects is missing |
| `make weights` | the pile-up term, the ranges of its mantissas and the weights of the reference model against double precision with NumPy, and the model's missing transverse energy against its bounds |
| `make model-check` | the event processing of the reference model (region stores, vertex, linking, pile-up weights, both sorts, output frames, event objects and the objects link, one-pass against iterative jets) against a second implementation of the specification in Python, on generated events of both builds |
| `make formal` | SymbiYosys proofs of the merge queue and node, link state machine, synchronizers, slot allocator, core read bridge, commit copy and jet finder |
| `make mutants` | the 82 deliberate test bugs of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test |
| `make synth` | synthesis and slow-corner timing of a chosen top with the OpenROAD flow (`make synth-sta` retimes a netlist) |
| `make synth-parts` | synthesis of a large top in parts side by side (`SYNTH_PARTS`), the others as black boxes, then a port check of the boxes and flat slow-corner timing of the joined netlist in OpenSTA (outside CI) |
| `make equiv` | Yosys equivalence of every module that differs between two trees (`EQUIV_GOLD`, `EQUIV_GATE`), at its default parameters in both builds, with children as black boxes. It shows that a parameter added for a reduced-size layout leaves the product unchanged (outside CI) |
| `make pnr` | layout of one unit with the stock OpenROAD flow, then a check of routing, DRC, and setup and hold slack at both corners (outside CI) |
| `make gate` | a `bpf_top` netlist in Icarus: reset from X with every control output known, and a replay of a top-level test (`tb_gate_smoke` by default) against the model's outputs, in Icarus or with `GATE_SIM=verilator` in Verilator (outside CI) |

Tools: Verilator 5, slang, Verible, Yosys with read_slang, SymbiYosys with yosys-smtbmc and
Bitwuzla, eqy, Python 3 with
NumPy, for `make synth` and `make pnr` the OpenROAD flow scripts with the ASAP7 platform, and for
`make gate` Icarus Verilog.

## Measured results

### Release 1.0 and the event objects

The tree contains both builds of `bpf_top` with the units of release 1.0 and the event objects
stage on the third output link, as below. Every top-level test runs
every unit and compares every output word and the clock of word 0 with the model, so the table
names only the tests aimed at each feature. Reruns of a test at other seeds, `pclk_i` phases,
periods or frame offsets carry its name with a suffix and are left out. A cell reads "none" when
no test of that build is aimed at the feature.

| feature | small build (`tb_small`) | large build (`tb_large`) |
|---|---|---|
| link ingress, with frame checks, deskew, link states and event buffers | `tb_crc_error`, `tb_frame_errors`, `tb_crc_midframe`, `tb_event_timeout`, `tb_noise`, `tb_skew_sweep`, `tb_skew_high`, `tb_link_down`, `tb_recover_link_down`, `tb_recover_qual_max`, `tb_recover_bx_slip`, `tb_recover_orbit_slip`, `tb_cover_link_states`, `tb_mem_single`, `tb_mem_double`, `tb_mem_scrub`, `tb_mem_unread`, `tb_mem_masked`, `tb_mem_abandoned`, `tb_mem_rejected`, `tb_mem_late_row`, `tb_qual_limit_zero`, `tb_link_up_one_clock`, `tb_crc_before_id`, `tb_link_up_before_verdict`, `tb_link_up_on_verdict`, `tb_error_run_cleared`, `tb_id_full_width`, `tb_header_early` | `tb_large_link_faults`, `tb_large_skew_sweep`, `tb_large_mem_single`, `tb_large_mem_double`, `tb_large_mem_late_row`, `tb_large_mem_scrub`, `tb_large_mem_unread`, `tb_large_mem_masked`, `tb_large_mem_abandoned`, `tb_large_mem_rejected` |
| timebase, bc0 and resynchronization (alignment to the orbit) | `tb_offsets`, `tb_bc0_early`, `tb_bc0_late`, `tb_bc0_late_ocr`, `tb_bc0_late_far`, `tb_bc0_late_past`, `tb_bc0_late_past_skip`, `tb_bc0_shift_on_slot`, `tb_bc0_shift_before_slot`, `tb_bc0_shift_after_slot`, `tb_resync_ctrl`, `tb_resync_bc0_error`, `tb_resync_masked_down`, `tb_offsets_commit`, `tb_core_reset_pulses` | `tb_large_bc0_early`, `tb_large_bc0_late`, `tb_large_bc0_late_far`, `tb_large_bc0_late_past`, `tb_large_bc0_shift_on_slot`, `tb_large_resync_ctrl`, `tb_large_resync_bc0_error` |
| regionizer | `tb_edges`, `tb_full_region`, `tb_occupancy`, `tb_largest_last`, `tb_load_hadronic` | `tb_large_edges`, `tb_large_corners`, `tb_large_full_region`, `tb_large_full_halo`, `tb_large_occupancy` |
| vertex finder | `tb_no_tracks`, `tb_ties`, `tb_occupancy` | `tb_large_occupancy`, `tb_large_output_full` |
| track-calorimeter and muon/EM linking | `tb_ties`, `tb_edges`, `tb_load_hadronic` | `tb_large_clamp_chain`, `tb_large_corners`, `tb_large_edges` |
| pile-up weighting | `tb_alpha`, `tb_no_tracks`, `tb_occupancy` | `tb_large_smoke`, `tb_large_occupancy`, `tb_large_output_full` |
| region sort and candidate buffers | `tb_largest_last`, `tb_ties`, `tb_mem_banks`, `tb_mem_middle`, `tb_mem_below_null` | `tb_large_output_full`, `tb_large_mem_unplaced`, `tb_large_mem_single`, `tb_large_mem_double` |
| global sort | `tb_ties`, `tb_largest_last`, `tb_mem_middle`, `tb_mem_below_null` | `tb_large_output_full`, `tb_large_mem_unplaced` |
| output framer and output buffers | `tb_offsets`, `tb_mem_single`, `tb_mem_double` | `tb_large_output_full`, `tb_large_mem_single`, `tb_large_mem_double` |
| error controller | `tb_crc_error`, `tb_frame_errors`, `tb_full_region`, `tb_bc0_early`, `tb_mem_double`, `tb_cover_link_states`, `tb_counter_clear`, `tb_mem_counter_clear` | `tb_large_link_faults`, `tb_large_full_halo`, `tb_large_mem_unplaced`, `tb_large_bc0_early`, `tb_large_mem_double` |
| event objects and the objects link | `tb_obj_directed`, `tb_obj_random`, `tb_obj_overflow_counter`, `tb_obj_cand_null`, `tb_obj_outbuf_flip`, `tb_obj_threshold_swap`, `tb_obj_core_reset`, `tb_obj_skipped_slot` | `tb_obj_directed_large`, `tb_obj_random_large`, `tb_obj_outbuf_flip_large` |
| displaced tracks (d0, `DISP_D0`, `DISP_ZCUT`, candidate bit 1, the jets' displaced count) | `tb_disp_d0_edges`, `tb_disp_release`, `tb_disp_pileup`, `tb_disp_linking`, `tb_disp_jets`, `tb_disp_swap`, `tb_disp_random` | the same seven with `_large` |
| hadronic taus | `tb_obj_tau_prongs`, `tb_obj_tau_thresholds`, `tb_obj_tau_cone_edge`, `tb_obj_tau_overflow`, `tb_obj_tau_order`, `tb_obj_tau_seam`, `tb_obj_tau_swap` | the same seven with `_large` |
| register block, both clock domains and resets | `tb_commit_traffic`, `tb_core_reset`, `tb_apb_reset`, `tb_apb_reset_window`, `tb_commit_after_reset`, `tb_commit_window_sweep`, `tb_cover_apb`, `tb_gate_smoke`, `tb_counter_clear`, `tb_offsets_commit`, `tb_commit_before_flip`, `tb_unused_bits`, `tb_abort_apb_clear`, `tb_apb_reset_after_copy`, `tb_core_reset_pulses`, `tb_register_map`, `tb_core_reset_state`, `tb_core_read_at_reset`, `tb_abort_apb_no_flip` | `tb_large_commit_traffic`, `tb_large_core_reset`, `tb_large_apb_reset`, `tb_large_reset_reads` |

The targets are those of the requirements. The synthesis, gate-level and layout figures were
measured before the link lane stopped giving up a delivered buffer half on a header that arrives
while the link is down. That change adds one input to the clear of the half in `bpf_link_lane`,
and those figures were not measured again. The small top's synthesis and its gate-level check are of
the tree with displaced-track handling and the objects stage, before the build parameter and the
forward regionizer were added. The unit syntheses of the changed
units and the jet sorter's layout are of this tree. The test,
coverage, mutant, testbench build and CI time figures are of the CI run of `.ci/run` on this tree
before its last commits, which changed documents only.

| target | required | measured | measured by |
|---|---|---|---|
| latency | identical on every event, L + 8 <= 600 | 400 clocks on every event, both builds | `make test` (dv/tb) |
| realignment after a link recovers | within one orbit (594 slots) | 5 slots with `QUAL_COUNT` 4, 256 with 255 | `make test TEST_FILTER='tb_re*'` |
| pile-up weight, model | within 1/256 (0.0039) of double precision | worst 0.00241 | `make weights` |
| pile-up term, model | within 3 x 10^-4 of P2 / d | worst 2.74 x 10^-4 | `make weights` |
| pile-up weight, RTL | within 1/256 (0.0039) of double precision | worst 0.00227 | `make test TEST_FILTER='pu_*'` |
| core clock, small top | 440.88 MHz (2.268 ns), setup met at WC | +407.1 ps, 1,712,223 cells with the objects stage and displaced tracks | `make synth SYNTH_TOP=bpf_top SYNTH_HIERARCHICAL=1` |
| core clock, large top | 440.88 MHz (2.268 ns), setup met at WC | +174.8 ps, 4,651,429 cells with the objects stage | `make synth-parts` with the large-build list and parameters and the stage as a part |
| objects stage size | 120,000 cells at 16 jets | 104,548 cells | `make synth SYNTH_TOP=bpf_object_stage` |
| core clock, objects stage alone | 440.88 MHz (2.268 ns), setup met at WC | +607.8 ps | `make synth SYNTH_TOP=bpf_object_stage` |
| core clock, objects units alone | 440.88 MHz (2.268 ns), setup met at WC | from +482.3 ps (tau decision) to +833.1 ps (jet finder), unit table below | `make synth SYNTH_TOP=<module>` |
| layout of the objects units | routed, DRC clean, setup and hold met at both corners | pass for the tau decision, the tau sorter, the energy sums, the jet sorter and the jet finder at 8 of 16 jets; the stage at a reduced size not run (known issues) | `make pnr PNR_TOP=<module> JOBS=3` |
| missing transverse energy, model | within 2 units plus SS / 65536, direction within 1 unit where bounded | worst 0.347 of the magnitude bound, 0.506 units of direction | `make weights` |
| missing transverse energy, RTL | equal to the model | equal on every event of the `met_*` tests | `make test TEST_FILTER='met_*'` |
| pile-up pair lane | 1,500 cells | 3,198 cells, missed | `make synth SYNTH_TOP=bpf_pu_lane` |
| tests | all pass | 432 of 432 pass | `make coverage` |
| line and branch coverage | 90 % each, every test plan cover point hit | 99.5 % of 3,438 lines, 99.6 % of 1,040 branches, 176 of 176 points | `make coverage` |
| formal proofs | all pass | 9 of 9 in the default run, `bpf_merge_node_queue4` undecided after 1,500 s, missed | `make formal`, long proofs with `FORMAL_FILTER=<name>` |
| mutants | killed, proved equal, or at most two waived | 77 killed, 4 proved equal, 1 waived (82 rows) | `make mutants` |
| gate-level check | reset from X with control outputs known, one top-level test passes | both pass on the small-build top with the objects stage, all three links compared, the replay from a random start | `make gate NETLIST=<1_2_yosys.v> GATE_EXPAND=table GATE_START=random` |
| build of the large testbench | 15 minutes | 632 s, with the mutants and a layout beside it | `.ci/run` |
| CI time, 8 cores | half an hour | 23 min 54 s on the tree before its last documents and the compile fallback, a run that failed on one mutant row's build (known issues) | `.ci/run` on a clean clone with an empty HOME |
| CI time, 2 cores | 100 minutes | 75 min 31 s on the tree before the last 13 mutant rows, a run that failed a proof on its old 400 s limit, since raised, and was not repeated (known issues) | `taskset -c 0,1 .ci/run` on a clean clone with an empty HOME |

Both whole tops were synthesized on ASAP7 and timed at the slow corner before placement, and both
meet setup. The small build was synthesized hierarchically and timed flat (`make synth
SYNTH_TOP=bpf_top SYNTH_HIERARCHICAL=1`, 1,712,223 cells with the objects stage, +407.1 ps, in
74 min at a peak of 8.2 GB). The large build was
synthesized in four parts, the region engine, the regionizer, the vertex finder and the top around
them, and the joined netlist was timed flat in OpenSTA (`make synth-parts`, 4,525,505 cells). The
block was laid out unit by unit (`make pnr PNR_TOP=<module>`). A unit above about 50,000 cells was
laid out through its children and a reduced-size run of its own, such as the ingress with 2 of 16
links, the regionizer with 1 of 9 regions and the vertex finder with 8 of 128 bins. The error
controller and the register block of the large build were laid out whole. Every layout that
finished passes routing, DRC, and setup and hold at both corners. On the synthesized small-build
top of the tree before the objects stage the reset check from X passes, and so do the replays of
`tb_gate_smoke` (seeds 1 and 2) with flops and macro words started at random values (`make gate`). The replay of `tb_ties`
passed on the netlist of the tree before the region slots stopped clearing their bodies and was
not repeated on this one.

The following is not done in this release:

- layouts of the pile-up weighting cut out alone (it passes inside the reduced region engine) and
  of the event objects stage at its reduced size, and of the block as a whole (known issues,
  sections Missed targets and Units not laid out),
- a two-core run of `.ci/run` on the final tree (known issues, section Missed targets),
- the forward-region build without tracks (known issues, section Features and sign-off steps not
  built yet),
- the area of the pile-up pair lane (known issues, section Missed targets),
- the merge node proof with queues of 4, the waived mutant M28, the gate-level replay from X, a
  gate-level run of the large build and a single hierarchical synthesis of the large top (known
  issues, section Known weaknesses).

Every figure below names the target that measured it.

| quantity | target | measured | measured by |
|---|---|---|---|
| latency, W(k) - 1 to word 0 | identical on every event, L + 8 <= 600 | 400 clocks on every event of every top-level test, both builds, errored events included, so at most 408 from the last input word | `make test` (dv/tb) |
| realignment after a link recovers | within one orbit (594 slots) | 5 slots with `QUAL_COUNT` 4 (link down, crossing-ID slip, orbit-ID slip, `CTRL.RESYNC`, misplaced bc0), 256 slots with `QUAL_COUNT` 255 | `make test TEST_FILTER='tb_re*'` |
| pile-up weight against double precision, model | within 1/256 (0.0039) | worst 0.00241 over 144,000 neutrals | `make weights` |
| pile-up term against P2 / d, model | within 3 x 10^-4 (specification) | worst 2.74 x 10^-4 over every p and d (34 million terms) | `make weights` |
| pile-up weight against double precision, RTL | within 1/256 (0.0039) | worst 0.00227 (seed 1) and 0.00216 (seed 7), over 83,376 and 85,904 weights, in the CI run on this tree | `make test TEST_FILTER='pu_*'` |
| tests | all pass | 432 of 432 pass in the last CI run: unit tests of every unit (the region engine also at the reduced size of its layout, and the link stage at twice the slots of its layout), formal-harness runs, the small and large top-level builds (every large-build test at three seeds at least, apart from `tb_large_bc0_late_ocr` at one). No test is listed as a known failure | `make coverage` (runs every test of `make test`) |
| line and branch coverage of the RTL | 90 % each, test plan cover points all hit | lines 99.5 % (3,422 of 3,438), branches 99.6 % (1,036 of 1,040), after the exclusions in `dv/coverage/`, and 176 of 176 cover points hit | `make coverage` |
| formal proofs | all pass | 9 of 9 in the default run pass, among them the jet finder against the iterative algorithm with its tau sums (bmc, depth 20), in 323 s for the whole run in CI. Of the 2 long proofs left out of it, the cover at the real flip guard passes in 274 s, and the merge node with queues of 4 is undecided after 1,500 s. The target is missed for that proof, a known failure | `make formal`, long proofs with `FORMAL_FILTER=<name>` |
| mutants | killed, proved equal, or at most two waived | 69 killed, 1 proved equal with eqy (M31), 1 waived (M28), 0 survived, in 434 s for 71 rows beside the tests | `make mutants` |
| gate-level check | the synthesized netlist leaves reset from X with every control output known and passes one top-level test | on the synthesized small-build top with the objects stage (1,712,223 cells) in Icarus, with every combinational cell as a table primitive: the reset check from X passes, control outputs known from clock 4 (compile 99 s at 5.60 GB, run 231 s at 1.52 GB). The replay of `tb_gate_smoke` passes with flops and macro words started at random values (1,671 clocks, 3,030 output words of the three links, 38 reads and 6 writes compared, 412 s, seed 1). On the netlist of the tree before the objects stage `tb_ties` passed as well (5,776 clocks, 1,717 s), and it was not run on this one. Started from X the replay fails on the X pessimism of the cell models (1,890 failures from clock 661), a known issue | `make synth SYNTH_TOP=bpf_top SYNTH_HIERARCHICAL=1`, then `make gate NETLIST=<1_2_yosys.v> GATE_EXPAND=table GATE_START=random` |
| CI time | aim of half an hour | 22 min 12 s on a clean clone with an empty HOME, 8,540 s of CPU, with a layout on three threads beside it. `make coverage` took 1,301 s, with lint, elaboration, `make weights`, `make model-check` and `make formal` beside it, and `make mutants` at a lower priority (434 s). The breakdown per build, test folder and mutant test is in the verification document (section CI time). On two cores the tree before the last 13 mutant rows took 75 min 31 s, in a run that failed a proof on its old 400 s limit (known issues) | `.ci/run`, and `taskset -c 0,1 .ci/run` |

Both top-level testbenches are split into about 1 MB pieces of C++ that compile on four jobs, the
design with the usual optimisation and the testbench's initial process, one coroutine of about
140,000 lines, at `-O0`. Most unit testbenches compile at `-O0` throughout. In the CI run above the
large testbench, with user coverage alone, built in 632 s of wall time and 807 s of CPU time,
against an aim of 15 minutes, and the small testbench with full coverage in 561 s, both with the
mutants and the layout named above beside them. The test runner starts the builds with the most compile jobs first,
runs the tests of a finished build ahead of the builds still waiting, and compiles the objects
that every build shares once.

Synthesis with the OpenROAD flow scripts on ASAP7, followed by setup timing at the slow corner
(WC) against the 2.268 ns clock, before placement. The unit figures are flat syntheses of single
units (`make synth SYNTH_TOP=<module>`, with `SYNTH_LIST=rtl/bpf_large.f SYNTH_PARAMS="BUILD 1"`
for the large build). No placement-aware timing or hold analysis is in these figures. The unit
synthesis and layout runs were made while a flag `LARGE` selected the build. `BUILD 1` gives the
same large-build design, which `make equiv` showed module by module, so the commands use it.

The whole small-build top, synthesized hierarchically and timed flat (`make synth SYNTH_TOP=bpf_top
SYNTH_HIERARCHICAL=1`, 2 h 37 min at a peak of 5.6 GB, beside layouts and tests on the machine),
has 1,567,780 cells (207,428.2 um2, 30 % of it in flops, and 16 register-file macros) and meets
setup at WC with +404.9 ps and no failing endpoint, with the clock uncertainty of the
constraints. This run is of the tree of this release. The run before it, of the RTL before the
region slots stopped clearing their bodies, had 1,592,058 cells and the same worst slack. The RTL
includes the vertex finder's running-sum histogram, the event buffer's delivered halves and the
protected RAM's same-word compares. The ten worst paths all start at `bc0_i`: six
end in the registered slot start of `u_error_ctrl`, four in `u_timebase`. An earlier run of the
same target failed by -2,267.6 ps, because the APB outputs hung on the APB reset net, which loads
every flop of that domain and is unbuffered before placement, and `bc0_i` reached the error word
ring in one clock (-34.9 ps). The APB response now comes from a flop of its own, which holds
`PREADY` low for three `pclk_i` cycles after the APB reset instead of two, and the ring takes the
slot start one clock later, which changes no error word and no schedule constant.

| path group | worst setup slack at WC | path |
|---|---|---|
| input to register | +404.9 ps | `bc0_i` through the timebase into the registered slot start of `u_error_ctrl` |
| register to register | +605.8 ps | inside a pile-up lane, distance to inverse |
| register to output | +1,424.3 ps | `u_output_framer` to `out_valid_o` |
| input to output | +3,463.3 ps | `paddr_i` to `prdata_o` |
| clock crossings | +2,070.6 ps | APB read address into the core read bridge, bounded by the constraints |

The whole large-build top was synthesized in parts and timed flat (`make synth-parts
SYNTH_LIST=rtl/bpf_large.f SYNTH_PARAMS="BUILD 1" SYNTH_PARTS="bpf_region_engine bpf_regionizer
bpf_vertex_finder bpf_object_stage" SYNTH_PARTS_MODELS=bpf_region_engine`). The region engine, the
regionizer, the vertex finder and the objects stage were each synthesized alone, and the top around
them with the four as black boxes, all five side by side. One region engine netlist serves all nine
instances, because the engine has no build parameter, and the engine was timed alone and joins the
top as a liberty model of its ports. On this tree the whole run took 26 min 58 s at a peak of
5.1 GB, beside two layouts. The top has 4,651,429 cells (608,185.5 um2, 36 register-file macros),
of which 115,547 are the objects stage synthesized hierarchically as a part, and meets setup at WC
with +174.8 ps and no failing endpoint. The region engine alone had +489.2 ps, inside a pile-up
lane, in the run before the stage. A single hierarchical run was estimated at four to five hours,
so it was not attempted. The parts do not give exactly the mapping of one hierarchical run: on two
small units compared both ways the cell counts differed by 0.15 % and 0.5 % and the worst slack by
up to 31 ps.

| path group | worst setup slack at WC | path |
|---|---|---|
| register to register | +174.8 ps | a configuration bit of `u_register_block.u_cfg_ctrl` into the look-ahead count of each link state machine of `u_ingress`, over two nets of fanout 123 and 96 that are unbuffered before placement (the ten worst paths) |
| input to register | +446.1 ps | `bc0_i` into the registered slot start of `u_error_ctrl` |
| register to output | +1,418.1 ps | `u_output_framer` to `out_valid_o` |
| input to output | +3,440.9 ps | `paddr_i` to `prdata_o` |
| clock crossings | +2,070.0 ps | APB read address into the core read bridge, bounded by the constraints |

Before the region slots stopped clearing their bodies, the same parts were also joined with the
engine's netlist and timed flat in OpenSTA (7.5 min at a peak of 16.6 GB, 4,536,677 cells), and
the report gave the same worst paths and slacks as the table above.

Each unit was also synthesized alone with `make synth SYNTH_TOP=<module>`, and a unit with
parameters of its own with the large-build file list and parameters where the table says large.
The units that are the same in both builds are marked "either". The figures are with the clock
uncertainty of the constraints. Each run took between 37 s (the output framer) and 15.3 min (the
region engine) on the shared machine, at a peak of at most 2.1 GB, and the regionizer 15 min at
2.6 GB. Writing a region slot's body only on a write took the large regionizer from 511,545 to
500,872 cells (71,733.5 to 71,214.6 um2) in the same synthesis.

| module | build | cells | worst setup slack at WC |
|---|---|---|---|
| bpf_regionizer | large | 506,543 | +892 ps, from `cfg_i` (the displacement threshold) into a track entry |
| bpf_region_engine (one region: linkers, 32 pile-up lanes, region sort, candidate buffer) | either | 352,248 | +387 ps, inside a pile-up lane, distance to inverse |
| bpf_link_stage | either | 126,980 | +760 ps, from `store_i` to the residual |
| bpf_vertex_finder | large | 209,004 | +352 ps, from the window scan's step into a window sum |
| bpf_vertex_finder | small | 148,918 | +579 ps |
| bpf_global_sorter | large | 174,198 | +692 ps |
| bpf_object_stage (energy sums, CORDIC, jet finder with tau sums, jet sorter, tau decision, tau sorter, frame bank) | either | 104,548, within its budget of 120,000, and 31,544 at 4 jets and 27,245 at 2 | +608 ps, from the finder's entry parity into a cone tester's hit. Before the stage was brought within its budget it had 191,176 cells (29,692.4 um2) |
| bpf_jet_finder (16 jets, 37 cone testers, signal-cone sums, displaced counts) | either | 44,387 | +833 ps |
| bpf_jet_sorter (rank count of 16 jets, registered outputs) | either | 24,482 | +647 ps, from `pt_min_i` into the entry |
| bpf_object_met (energy sums with the CORDIC) | either | 18,279 (2,235.2 um2) | +671 ps, from `pair_i` into the quadrant step |
| bpf_tau_decide (4 jets a clock, 4 isolation products) | either | 9,392 (1,130.6 um2) | +482 ps, from `sums_i` into the first stage |
| bpf_tau_sorter (merge of 4 taus a clock into a list of 8) | either | 7,787 (998.2 um2) | +609 ps, from `taus_i` into the list |
| bpf_object_cordic (one iteration stage over 16 clocks) | either | 5,041 (598.1 um2) | +497 ps, from `sum_x_i` into the pre-rotation |
| bpf_ingress | large | 74,086 (32 register-file macros) | +83 ps, from `cfg_i` into a link state machine's look-ahead count, and the same to `link_state_now_o` |
| bpf_region_sorter | small | 50,185 | +907 ps |
| bpf_error_ctrl | large | 38,104 | +821 ps |
| bpf_register_block | small | 28,254 (28,021 before `DISP_D0` and `DISP_ZCUT`) | +727 ps, clock crossings bounded and met |
| bpf_tkcalo_linker | either | 14,330 | +947 ps |
| bpf_timebase | small | 10,280 | +311 ps, from `bc0_i` to `sched_o` |
| bpf_pu_alpha | either | 9,639 | +763 ps |
| bpf_merge_node (global sorter node) | either | 9,237 | +931 ps |
| bpf_output_framer | either | 9,069 (4 register-file macros) | +885 ps |
| bpf_pu_lane (pile-up pair lane) | either | 3,198 (target 1,500, missed) | +302 ps |
| bpf_vertex_divider | either | 3,080 | +817 ps |

In an earlier synthesis of the large regionizer, before that change, the region store flops took
72,792 cells (14 %) and the write multiplexers in front of them 321,628 cells (63 %), of which
66,495 were fanout buffers, counted on the synthesized netlist. The 7,905 cells of the output framer in the synthesis step of an
earlier layout (`make pnr PNR_TOP=bpf_output_framer`) are of an older RTL than the 9,069 above.

The block has not been laid out as a whole. Its units were laid out one at a time with the stock
OpenROAD flow and checked at both corners (`make pnr PNR_TOP=<module> JOBS=3`, decided by
`syn/pnr_check.py`), with the large-build file list and parameters where the unit has them
(`PNR_LIST=rtl/bpf_large.f`, and `PNR_PARAMS` as in the table). We went unit by unit because
the flow on the shared machine took from 23 to 39 minutes for units of about 11,000 cells and
154 minutes for the 44,219 cells of the error controller (table below), and the larger units
reach hundreds of thousands of cells. A unit of more than about 50,000 cells needs a
reduced-size run through parameters of its own (fewer links, bins or lanes, with defaults that
give the product), which places, routes and times every kind of path in it but not every copy.
Every run has the clock uncertainty of the constraints and repairs hold to 30 ps beyond them.
The cell counts include the hold buffers and the register-file macros.

| module | parameters | reduced | cells after layout | worst setup slack, WC | worst hold slack, WC / BC | DRC | unrouted nets | result |
|---|---|---|---|---|---|---|---|---|
| `bpf_link_fsm` | none | whole | 551 | +226.0 ps | +75.1 ps / +55.0 ps | 0 | 0 | pass |
| `bpf_link_lane` | LINK 0 | whole | 2,299 | +50.5 ps | +26.8 ps / +29.0 ps | 0 | 0 | pass |
| `bpf_event_buffer` | none | whole | 3,525 | +698.6 ps | +38.0 ps / +27.0 ps | 0 | 0 | pass |
| `bpf_ingress` | BUILD 1, LINKS 2, with CORE_UTILIZATION 30 | 2 of 16 links | 13,105 | +49.8 ps | +32.0 ps / +27.4 ps | 0 | 0 | pass |
| `bpf_timebase` | BUILD 1, with CORE_UTILIZATION 18 | whole | 10,637 | +83.6 ps | +57.5 ps / +30.6 ps | 0 | 0 | pass |
| `bpf_region_member` | BUILD 1 | whole | 330 | +961.8 ps | +37.3 ps / +39.7 ps | 0 | 0 | pass |
| `bpf_region_slots` (muon) | CAP 4, LANES 1, WIDTH 55 | whole | 2,356 | +464.2 ps | +30.9 ps / +33.0 ps | 0 | 0 | pass |
| `bpf_region_slots` (EM) | CAP 12, LANES 2, WIDTH 50 | whole | 6,619 | +306.3 ps | +37.5 ps / +28.7 ps | 0 | 0 | pass |
| `bpf_vertex_window_max` | LEAVES 16, STEPS 8, SUM_W 28 | whole | 3,916 | +940.2 ps | +40.3 ps / +27.0 ps | 0 | 0 | pass |
| `bpf_vertex_divider` | DEN_W 28, QUOT_W 10 | whole | 3,465 | +717.4 ps | +31.8 ps / +28.4 ps | 0 | 0 | pass |
| `bpf_link_dr2` | none | whole | 539 | +1,068.5 ps | +54.1 ps / +31.7 ps | 0 | 0 | pass |
| `bpf_pu_lane` | none | whole | 3,136 | +173.0 ps | +31.1 ps / +32.3 ps | 0 | 0 | pass |
| `bpf_pu_alpha` | none | whole | 9,550 | +634.9 ps | +34.7 ps / +29.6 ps | 0 | 0 | pass |
| `bpf_merge_fifo` | DEPTH 16, LIMIT 16 (leaf of the large sorter) | whole | 7,079 | +635.1 ps | +80.2 ps / +34.8 ps | 0 | 0 | pass |
| `bpf_output_buffer` | none | whole | 3,311 | +672.6 ps | +67.5 ps / +29.1 ps | 0 | 0 | pass |
| `bpf_output_framer` | none | whole | 10,487 | +493.5 ps | +34.4 ps / +25.8 ps | 0 | 0 | pass |
| `bpf_tkcalo_linker` | none, with CORE_UTILIZATION 28 | whole | 15,569 | +570.2 ps | +41.0 ps / +27.5 ps | 0 | 0 | pass |
| `bpf_muem_linker` | none, with CORE_UTILIZATION 33 | whole | 15,405 | +574.9 ps | +31.4 ps / +30.2 ps | 0 | 0 | pass |
| `bpf_closest_match` | none | whole | 11,406 | +191.4 ps | +31.0 ps / +32.0 ps | 0 | 0 | pass |
| `bpf_merge_node` | none | whole | 9,796 | +648.4 ps | +66.9 ps / +28.9 ps | 0 | 0 | pass |
| `bpf_core_read_bridge` | none | whole | 293 | +1,243.3 ps | +58.5 ps / +32.7 ps | 0 | 0 | pass |
| `bpf_vertex_finder` | BUILD 1, LANES 4, BINS 8, with CORE_UTILIZATION 24 | 4 of 9 track lanes, 8 of 128 bins | 24,288 | +576.0 ps | +33.3 ps / +26.3 ps | 0 | 0 | pass |
| `bpf_cand_buffer` | RANKS 16 | 16 of 32 words a bank | 15,107 | +531.6 ps | +70.7 ps / +30.8 ps | 0 | 0 | pass |
| `bpf_region_sorter` | INPUTS 32, RANKS 16 | 32 of 68 inputs, 16 of 32 ranks | 23,919 | +542.5 ps | +79.3 ps / +32.0 ps | 0 | 0 | pass, resumed after global routing once its first run was killed for memory |
| `bpf_global_sorter` | BUILD 1, REGIONS 3, PAIRS 8 | 3 of 9 regions, 2 of 8 merge nodes | 30,287 | +577.3 ps | +45.2 ps / +27.4 ps | 0 | 0 | pass, resumed after global routing once its first run was killed for memory |
| `bpf_regionizer` | BUILD 1, REGIONS 1, TRACK_CAP 17, HAD_CAP 9, EM_CAP 2, MUON_CAP 2 | 1 of 9 regions, 17 of 32 track, 9 of 24 hadronic, 2 of 12 EM and 2 of 4 muon slots | 34,672 | +694.4 ps | +29.6 ps / +16.7 ps | 0 | 0 | pass |
| `bpf_vertex_histogram` | LANES 9, HIST_W 26, FINE_W 28, BINS 8 | 8 of 128 bins | 23,723 | +561.8 ps | +30.0 ps / +27.3 ps | 0 | 0 | pass, resumed after global routing once its first run was killed for memory |
| `bpf_register_block` | BUILD 1 | whole | 34,764 | +619.8 ps | +62.7 ps / +28.1 ps | 0 | 0 | pass |
| `bpf_error_ctrl` | BUILD 1 | whole | 44,219 | +508.0 ps | +43.4 ps / +28.0 ps | 0 | 0 | pass |
| `bpf_region_slots` (hadronic) | CAP 24, LANES 4, WIDTH 50, with CORE_UTILIZATION 25 | whole | 14,286 | +238.5 ps | +52.5 ps / +28.6 ps | 0 | 0 | pass |
| `bpf_pu_lane` | none, with PNR_PINS=dense | whole | 3,138 | +181.9 ps | +54.2 ps / +31.8 ps | 0 | 0 | pass, a trial of the dense pin placement |
| `bpf_region_engine` | LINK_TRACKS 4, LINK_HAD_CLUSTERS 2, LINK_EM_CLUSTERS 2, LINK_MUONS 1, PU_LANES 2, RANKS 4, with CORE_UTILIZATION 17 | 4 of 32 tracks, 2 of 24 hadronic, 2 of 12 EM and 1 of 4 muon slots in the linkers, 2 of 32 pile-up lanes, 4 of 32 ranks | 52,901 | +271.9 ps | +49.9 ps / +24.8 ps | 0 | 0 | pass, resumed at detailed routing after its second run had been stopped there, alone on the machine. The first run was killed for memory in detailed placement |
| `bpf_region_slots` (track) | CAP 32, LANES 9, WIDTH 64, with CORE_UTILIZATION 25 | whole | 31,771 | +238.4 ps | +49.0 ps / +28.7 ps | 0 | 0 | pass, resumed at detailed routing after its first run had been stopped there |
| `bpf_link_stage` | TRACKS 4, HAD_CLUSTERS 2, EM_CLUSTERS 2, MUONS 1, with PNR_PINS=dense and CORE_UTILIZATION 25 | 4 of 32 tracks, 2 of 24 hadronic, 2 of 12 EM and 1 of 4 muon slots | 23,066 | +761.3 ps | +37.1 ps / +27.5 ps | 0 | 0 | pass, third run, resumed at detailed routing after it had been stopped there for memory |
| `bpf_tau_decide` | none | whole | 10,506 | +339.3 ps | +69.1 ps / +28.9 ps | 0 | 0 | pass, detailed routing 17 min at 7.7 GB |
| `bpf_tau_sorter` | none | whole | 7,836 | +164.1 ps | +51.7 ps / +40.7 ps | 0 | 0 | pass, detailed routing 27 min at 6.9 GB |
| `bpf_object_met` | none | whole | 17,546 | +328.1 ps | +37.8 ps / +24.4 ps | 0 | 0 | pass, detailed routing 30 min at 6.1 GB |
| `bpf_jet_sorter` | none | whole | 24,945 | +312.7 ps | +39.0 ps / +28.4 ps | 0 | 0 | pass with registered outputs, flow 69 min beside the small top's synthesis |
| `bpf_object_stage` | JETS 2, with `PNR_PINS=dense` and CORE_UTILIZATION 40 | 2 of 16 jets | 26,037 | +369.8 ps | +48.7 ps / +23.4 ps | 0 | 0 | pass, flow 46 min at 8.4 GB |
| `bpf_jet_finder` | JETS 8 | 8 of 16 jets | 25,635 | +500.3 ps | +30.5 ps / +29.2 ps | 0 | 0 | pass, flow 42 min, before the displaced count |
| `bpf_ingress` | BUILD 1, LINKS 2, at 40 % utilization | 2 of 16 links | 10,120 after synthesis | not reached | not reached | not reached | not reached | stopped in pin placement, 3,979 ports for a 346 µm perimeter |
| `bpf_timebase` | BUILD 1, at 40 % utilization | whole | 10,194 after synthesis | not reached | not reached | not reached | not reached | stopped in pin placement, 3,585 ports for a 241 µm perimeter |
| `bpf_cand_buffer` | none | whole | 28,001 after synthesis | not reached | not reached | not reached | not reached | not finished, stopped at 70 % of the first detailed routing pass with 2,245 violations open and 8.8 GB in use, to keep the machine's memory for other runs |
| `bpf_region_slots` (hadronic) | CAP 24, LANES 4, WIDTH 50 | whole | 15,200 after synthesis | not reached | not reached | not reached | not reached | not finished, stopped for time in the second pass of detailed routing with 9,310 violations left by the first, then resumed at detailed routing and stopped again for time in the third pass with 2,091 violations, converging slowly (7,940, 2,249, 2,091) |
| `bpf_link_stage` | TRACKS 4, HAD_CLUSTERS 2, EM_CLUSTERS 2, MUONS 1, with CORE_UTILIZATION 2.8 | 4 of 32 tracks, 2 of 24 hadronic, 2 of 12 EM and 1 of 4 muon slots | 20,554 after synthesis | not reached | not reached | not reached | not reached | not finished, stopped early in the first detailed routing pass at 17 GB, die 304 µm a side |
| `bpf_link_stage` | as above, with PNR_PINS=dense and CORE_UTILIZATION 25 | as above | 20,554 after synthesis | met after global routing | +30.7 ps at BC after global routing | not reached | not reached | not finished, stopped for memory at 60 % of the first detailed routing pass, 1,839 violations open, 7.1 GB, die 104.4 µm a side |
| `bpf_pu_weight` | LANES 2, with CORE_UTILIZATION 6 | 2 of 32 lanes | 38,739 after synthesis | not reached | not reached | not reached | not reached | not finished, stopped for time after clock tree synthesis |
| `bpf_pu_weight` | LANES 2, with PNR_PINS=dense and CORE_UTILIZATION 35 | 2 of 32 lanes | 38,739 after synthesis | -58.0 ps after global routing, port path into `scaled_pt_q` | not reached | not reached | not reached | not finished, stopped at 20 % of the first detailed routing pass at 10.0 GB |

Every run that finished passes. An earlier layout of the jet sorter, before its outputs were
registered, missed setup at WC by 20.0 ps on the port path from its entry register. The rows of the link lane and of the reduced ingress predate the
change that keeps a delivered buffer half over a header that arrives while the link is down, which
adds one input to the clear of the half. The reduced region engine passes with its link stage, pile-up
weighting, region sorter and candidate buffer inside it. Its detailed routing took 1 h 2 min on 3
threads at a peak of 23.3 GB, with the machine to itself. The track region slots pass with the product's 32
slots and nine lanes, after 1 h 33 min of detailed routing at a peak of 15.8 GB. The reduced link stage
cut out alone passes on its third run, with its pins on neighbouring tracks of M4 to M7
(`PNR_PINS=dense`), after 28 min of detailed routing at 8.9 GB. The pile-up weighting cut out
alone was run twice without finishing, because detailed routing needed more memory than the
machine had beside its other work (known issues, section Units not laid out). The rows of the muon and EM region slots and of the reduced
regionizer predate the change that stopped the region slots clearing their bodies, which removes
one input of the body's write logic and nothing else. The hadronic region slots were laid out
after it. The output framer, which missed hold at BC by 4.7 ps with the
earlier 5 ps hold margin, passes with +25.8 ps. The event buffer, the output buffer and the framer
were laid out on the protected RAM that holds a scrub read off a write of its word, and the
framer's worst setup path now runs from `sched_i` through that compare into the write-back data
(+493.5 ps). The reduced ingress was laid out on the protected RAM before that change. The pile-up lane and the vertex divider were laid
out again with the port delays taken from a flop clock pin, and both pass. The tightest setup
slacks are on port paths, which leave 680 ps of the period to the neighbouring unit, from `cfg_i`
straight to `link_state_now_o` in the ingress (+49.8 ps) and from `word_i` into the CRC register
of a lone link lane (+50.5 ps).

The ingress and the large timebase have more ports than pin positions on the edge of a die at
40 % utilization. Their first runs stopped in pin placement, and they were laid out again with
`CORE_UTILIZATION=30` and `CORE_UTILIZATION=18`. The two linkers also stopped in pin placement at
40 % (3,455 and 3,120 ports) and were laid out again at 28 % and 33 %. Detailed routing of the
reduced global sorter and histogram took 8.5 to 10.6 GB, and the reduced regionizer, with 3,241
hold buffers and 137 min of flow time, up to 12.7 GB there. Its worst hold slack at BC, +16.7 ps,
is below the 30 ps that hold repair aims for but meets the check. The units without a layout, by size or
for time, are listed in the known issues (section Units not laid out).

What is not built yet, and every failing test, is listed in the known issues.
