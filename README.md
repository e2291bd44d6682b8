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

The CI commands, which `.ci/run` runs after installing what it needs, are below. The first line
runs beside `make coverage`, because each of the side targets keeps only one or two cores busy.
On four cores or more the mutants wait for it and for the two top-level testbench builds of `make
coverage`, then run on half the cores, because beside those builds they took an 8-core machine
past its 24 GB. On fewer cores they start at once on every core. They run at a lower priority,
and every other command takes its number of jobs from the cores the run is given (`nproc`). The
side output is printed once the tests are done, and CI fails if any of the three fails.

```
make -j "$(nproc)" -O lint elab weights model-check formal
nice -n 5 make mutants JOBS=$(($(nproc) / 2))
make coverage
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, Verible format check |
| `make elab` | Yosys (read_slang) on both builds: no latch, loop, undriven or multiply driven net |
| `make test` | every unit, formal-harness and top-level test (Verilator, assertions on, fixed seeds), builds and tests sharing the cores |
| `make coverage` | the tests of `make test` built with line, branch and user coverage (the large top-level build with user coverage alone, the small and large regionizer unit builds without coverage); fails as `make test` does, below 90 % of the RTL's lines or branches after the exclusions in `dv/coverage/`, on a test plan cover point (`cp_*`) never hit, or when coverage data it expects is missing |
| `make weights` | the pile-up term, the ranges of its mantissas and the weights of the reference model against double precision with NumPy, and the model's missing transverse energy against its bounds |
| `make model-check` | the event processing of the reference model (region stores, vertex, linking, pile-up weights, both sorts, output frames, event objects and the objects link, one-pass against iterative jets) against a second implementation of the specification in Python, on generated events of both builds |
| `make formal` | SymbiYosys proofs of the merge queue and node, link state machine, slot allocator, core read bridge, commit copy with the request handshakes, and jet finder |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test |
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
periods or frame offsets carry its name with a suffix and are left out, and a test that runs only
at named periods is given with `_*`. A cell reads "none" when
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
| register block, both clock domains and resets | `tb_commit_traffic`, `tb_core_reset`, `tb_apb_reset`, `tb_apb_reset_window`, `tb_commit_after_reset`, `tb_commit_window_sweep`, `tb_cover_apb`, `tb_gate_smoke`, `tb_counter_clear`, `tb_offsets_commit`, `tb_commit_before_flip`, `tb_unused_bits`, `tb_abort_apb_clear`, `tb_apb_reset_after_copy`, `tb_core_reset_pulses`, `tb_register_map`, `tb_core_reset_state`, `tb_core_read_at_reset`, `tb_abort_apb_no_flip`, `tb_apb_reset_commit_*`, `tb_apb_reset_request_*`, `tb_apb_reset_short_*`, `tb_ctrl_back_to_back_*`, `tb_core_read_apb_reset_*`, `tb_apb_reset_held_resync_*` | `tb_large_commit_traffic`, `tb_large_core_reset`, `tb_large_apb_reset`, `tb_large_reset_reads`, and the six crossing tests with `tb_large_` |

### Results

The targets are those of the requirements. Every test, coverage, cover point, formal, mutant,
testbench build and CI time figure below is of one run of `.ci/run` on a clean clone of commit
`7f109a9` with an empty HOME, on 8 cores, and the targets named beside them ran inside that
run. The synthesis, layout and gate-level figures name their tree in the section Tree of each
figure.

| target | required | measured | measured by |
|---|---|---|---|
| tests | all pass | 480 of 482 pass, and the 2 others fail as listed known failures (known issues) | `make coverage`, which runs every test of `make test` |
| line coverage of the RTL | 90 % after the exclusions in `dv/coverage/` | 99.5 % (3,439 of 3,457) | `make coverage` |
| branch coverage of the RTL | 90 % after the exclusions in `dv/coverage/` | 99.5 % (1,036 of 1,041) | `make coverage` |
| test plan cover points (`cp_*`) | every point hit | 181 of 181 hit | `make coverage` |
| formal proofs | all pass | 9 of 10 in the default run pass, in 132 s. `bpf_cfg_ctrl_cut` fails as listed in the known issues, and of the two long proofs outside the run `bpf_merge_node_queue4` is undecided after 1,500 s, missed (known issues) | `make formal` |
| mutants | every row killed or proved equal, at most two waived | 92 killed, 4 proved equal with eqy (M31, M97, M101, M108), 2 waived (M28, M126), 0 survived, 98 rows, in 999 s beside the tests once both top-level testbenches are built | `make mutants` |
| build of the large testbench | 15 minutes | 604 s of wall time, 848 s of CPU | `make coverage` |
| CI time, 8 cores | half an hour | 26 min 44 s (1,604 s), 9,165 s of CPU, at least 2.6 GB of the 24 GB free throughout (`free` every 5 s, known issues) | `.ci/run` |
| CI time, 2 cores | 100 minutes | not run on this tree (known issues) | `taskset -c 0,1 .ci/run` |
| latency, W(k) - 1 to word 0 | identical on every event, L + 8 <= 600 | 400 clocks on every event of every top-level test of both builds, errored events included, so at most 408 from the last input word | the top-level tests |
| realignment after a link recovers | within one orbit (594 slots) | 5 slots with `QUAL_COUNT` 4 (link down, crossing-ID slip, orbit-ID slip, `CTRL.RESYNC`, misplaced bc0), 256 slots with `QUAL_COUNT` 255 | the tests `tb_recover_*` and `tb_resync_*` |
| pile-up term against P2 / d, model | within 3 x 10^-4 (specification) | worst 2.74 x 10^-4 over every p and d (34 million terms) | `make weights` |
| pile-up weight against double precision, model | within 1/256 (0.0039) | worst 0.00241 over 144,000 neutrals | `make weights` |
| pile-up weight against double precision, RTL | within 1/256 (0.0039) | worst 0.00223 (seed 1) and 0.00227 (seed 7), over 114,765 and 112,983 weights | the tests `pu_weight` and `pu_weight_seed7` |
| missing transverse energy, model | within 2 units plus SS / 65536, direction within 1 unit where bounded | worst 0.347 of the magnitude bound, 0.506 units of direction | `make weights` |
| missing transverse energy, RTL | equal to the model | equal on every event of the `met_*` tests | the tests `met_*` |
| core clock, small top | 440.88 MHz (2.268 ns), setup met at WC | +424.2 ps, 1,712,351 cells (225,633.2 um2), from `bc0_i` into the registered slot start of `u_error_ctrl` | `make synth SYNTH_TOP=bpf_top SYNTH_HIERARCHICAL=1` |
| core clock, large top | 440.88 MHz (2.268 ns), setup met at WC | +174.8 ps, 4,657,161 cells (609,622.2 um2), from a configuration bit of `u_cfg_ctrl` into the look-ahead count of a link state machine of `u_ingress` | `make synth-parts`, as in the section Synthesis |
| gate-level check | the synthesized netlist leaves reset from X with every control output known and passes one top-level test | on the synthesized small top of this RTL (1,712,351 cells) in Icarus, every combinational cell as a table primitive: the reset check from X passes, with control outputs known from clock 4 (compile 100 s at 5.60 GB, run 272 s at 1.52 GB), and the replay of `tb_gate_smoke` passes with flops and macro words started at random values (seed 1, 1,671 clocks, 3,030 output words of the three links, 37 reads and 6 writes compared, 497 s) | `make gate NETLIST=<1_2_yosys.v of the small top> GATE_EXPAND=table GATE_START=random` |
| objects stage size | 120,000 cells at 16 jets | 104,548 cells | `make synth SYNTH_TOP=bpf_object_stage` |
| core clock, objects stage alone | 440.88 MHz (2.268 ns), setup met at WC | +607.8 ps | `make synth SYNTH_TOP=bpf_object_stage` |
| core clock, objects units alone | 440.88 MHz (2.268 ns), setup met at WC | from +482.3 ps (tau decision) to +833.1 ps (jet finder) | `make synth SYNTH_TOP=<module>` |
| layout of the objects units | routed, DRC clean, setup and hold met at both corners | pass for the tau decision, the tau sorter, the energy sums, the jet sorter, the jet finder at 8 of 16 jets and the objects stage at 2 of 16 jets | `make pnr PNR_TOP=<module> JOBS=3` |
| pile-up pair lane | 1,500 cells | 3,198 cells, missed (known issues) | `make synth SYNTH_TOP=bpf_pu_lane` |

The following is not done in this release, and the known issues give each item:

- a layout of the block as a whole, and of the pile-up weighting cut out alone, which passes inside
  the reduced region engine,
- a two-core run of `.ci/run` on this tree,
- the forward-region build without tracks,
- the area target of the pile-up pair lane,
- the outcome of a commit whose write completed before a core reset and whose copy finished less
  than about a `pclk_i` cycle before it, reported with `ABORT_CORE` set where the specification
  keeps it clear (two tests listed as known failures),
- a decided proof of the merge node with queues of 4, a passing proof that an APB reset aborts
  every commit copy not yet written when it asserts (`bpf_cfg_ctrl_cut`, a window the
  specification allows), a gate-level replay from X, a gate-level run of the large build and a
  single hierarchical synthesis of the large top.

### Tree of each figure

The figures of `.ci/run` are of commit `7f109a9`, and the synthesis and layout of the
register block, the syntheses of both whole tops and the gate-level check of the small top are of
its RTL, which has not changed since commit `f6b8f92`. The layout of the core read bridge is of an
earlier tree whose bridge is the same. The register block's layout needed no ECO or metal change,
and the tree holds no ECO scripts or patches. Every other synthesis and layout figure is of an
earlier tree. All of those were made while a flag `LARGE`
selected the build. `BUILD 1` gives the same large-build design, which `make equiv` showed module
by module in both builds, so the commands use it. Some units gained reduced-size parameters after
their figures, and `make equiv` showed that the defaults of those parameters leave the product
unchanged (microarchitecture document, section Layout). The table gives every other RTL change
since each figure that touches its unit.

| figures | tree | RTL changes since that touch the unit |
|---|---|---|
| synthesis of the region engine, the link stage, the jet finder and the jet sorter, layout of the jet sorter | with displaced tracks | none |
| synthesis of the regionizer | with displaced tracks | the forward build's regionizer and region membership |
| synthesis of the objects stage | with displaced tracks | the CORDIC's gain products |
| synthesis and layout of the tau decision and the tau sorter | with the redesigned objects stage, before displaced tracks | none |
| synthesis of the energy sums and the CORDIC, layout of the energy sums | with the redesigned objects stage, before displaced tracks | the CORDIC's gain products |
| layout of the jet finder at 8 jets | before the jet finder counted displaced constituents | that count |
| layout of the objects stage at 2 jets | not recorded | not known |
| layouts of the track region slots and the reduced link stage | before the event objects | the displaced flag: the product's track slot now holds 65 bits against the 64 laid out, and the link stage copies the flag |
| layout of the reduced region engine | before the event objects | the displaced window and neighbour mask of the pile-up weighting and the flag in the link stage |
| synthesis and both layouts of the pile-up pair lane | before the event objects | the displaced window |
| synthesis and layout of the error controller | before the event objects | the `JET_OVERFLOW` and `TAU_OVERFLOW` counters |
| synthesis and layout of the output framer | before the event objects | the third output link |
| synthesis of the track-calorimeter linker, layouts of both linkers | before the event objects | the displaced flag on each track input, which the linkers do not read |
| synthesis of the ingress, layouts of the link lane and the reduced ingress | before a delivered buffer half was kept over a header on a down link | that change, one input more to the clear of the half. The reduced ingress was also laid out before the protected RAM's same-word compares |
| layouts of the muon and EM region slots | before a region slot's body was written only on a write | that change |
| layout of the reduced regionizer | before a region slot's body was written only on a write | that change, the displaced flag and the forward build's regionizer |
| layout of the region membership | before the forward build | the forward rows' edges |
| synthesis of the vertex finder, the global sorter, the timebase, the region sorter, the pile-up alpha, the merge node and the vertex divider, and every other layout | before the event objects | none |

### Synthesis

Synthesis uses the OpenROAD flow scripts on ASAP7 and is followed by setup timing at the slow
corner (WC) against the 2.268 ns clock, with the clock uncertainty of the constraints, before
placement. No hold, wire or placement-aware figure is in it. The small top is synthesized
hierarchically and timed flat. The large top is synthesized in parts (`make synth-parts
SYNTH_LIST=rtl/bpf_large.f SYNTH_PARAMS="BUILD 1" SYNTH_PARTS="bpf_region_engine bpf_regionizer
bpf_vertex_finder bpf_object_stage" SYNTH_PARTS_MODELS=bpf_region_engine`). The four parts are
synthesized alone and the top around them with the four as black boxes, side by side, and the
joined netlist is timed flat. One region engine netlist serves all nine instances, and the engine
joins the top as a liberty model of its ports.

Each unit below was synthesized alone and flat (`make synth SYNTH_TOP=<module>`, and for the large
build `SYNTH_LIST=rtl/bpf_large.f SYNTH_PARAMS="BUILD 1"`). A unit that is the same in both builds
is marked "either".

| module | build | cells | worst setup slack at WC |
|---|---|---|---|
| bpf_regionizer | large | 506,543 | +892 ps, from `cfg_i` (the displacement threshold) into a track entry |
| bpf_region_engine (one region: linkers, 32 pile-up lanes, region sort, candidate buffer) | either | 352,248 | +387 ps, inside a pile-up lane, distance to inverse |
| bpf_link_stage | either | 126,980 | +760 ps, from `store_i` to the residual |
| bpf_vertex_finder | large | 209,004 | +352 ps, from the window scan's step into a window sum |
| bpf_vertex_finder | small | 148,918 | +579 ps |
| bpf_global_sorter | large | 174,198 | +692 ps |
| bpf_object_stage (energy sums, CORDIC, jet finder with tau sums, jet sorter, tau decision, tau sorter, frame bank) | either | 104,548, and 31,544 at 4 jets and 27,245 at 2 | +608 ps, from the finder's entry parity into a cone tester's hit |
| bpf_jet_finder (16 jets, 37 cone testers, signal-cone sums, displaced counts) | either | 44,387 | +833 ps |
| bpf_jet_sorter (rank count of 16 jets, registered outputs) | either | 24,482 | +647 ps, from `pt_min_i` into the entry |
| bpf_object_met (energy sums with the CORDIC) | either | 18,279 (2,235.2 um2) | +671 ps, from `pair_i` into the quadrant step |
| bpf_tau_decide (4 jets a clock, 4 isolation products) | either | 9,392 (1,130.6 um2) | +482 ps, from `sums_i` into the first stage |
| bpf_tau_sorter (merge of 4 taus a clock into a list of 8) | either | 7,787 (998.2 um2) | +609 ps, from `taus_i` into the list |
| bpf_object_cordic (one iteration stage over 16 clocks) | either | 5,041 (598.1 um2) | +497 ps, from `sum_x_i` into the pre-rotation |
| bpf_ingress | large | 74,086 (32 register-file macros) | +83 ps, from `cfg_i` into a link state machine's look-ahead count, and the same to `link_state_now_o` |
| bpf_region_sorter | small | 50,185 | +907 ps |
| bpf_error_ctrl | large | 38,104 | +821 ps |
| bpf_register_block | small | 27,861 | +749.6 ps, from `orbit_start_i` to `epoch_o`, the crossings bounded and met |
| bpf_tkcalo_linker | either | 14,330 | +947 ps |
| bpf_timebase | small | 10,280 | +311 ps, from `bc0_i` to `sched_o` |
| bpf_pu_alpha | either | 9,639 | +763 ps |
| bpf_merge_node (global sorter node) | either | 9,237 | +931 ps |
| bpf_output_framer | either | 9,069 (4 register-file macros) | +885 ps |
| bpf_pu_lane (pile-up pair lane) | either | 3,198 (target 1,500, missed) | +302 ps |
| bpf_vertex_divider | either | 3,080 | +817 ps |

### Layout

The block has not been laid out as a whole. Its units were laid out one at a time with the stock
OpenROAD flow and checked at both corners (`make pnr PNR_TOP=<module> JOBS=3`, decided by
`syn/pnr_check.py`), with the large-build file list (`PNR_LIST=rtl/bpf_large.f`) where the unit
has a build parameter and the parameters of the table (`PNR_PARAMS`). A unit of more than about
50,000 cells was laid out through its children and a reduced-size run of its own, whose
parameters give fewer links, bins, lanes, regions or jets and default to the product. Such a run
places, routes and times every kind of path in the unit but not every copy. Every run has the
clock uncertainty of the constraints and repairs hold to 30 ps beyond them. The cell counts
include the hold buffers and the register-file macros, and every run in the table passes.

| module | parameters | reduced | cells after layout | worst setup slack, WC | worst hold slack, WC / BC | DRC | unrouted nets |
|---|---|---|---|---|---|---|---|
| `bpf_link_fsm` | none | whole | 551 | +226.0 ps | +75.1 ps / +55.0 ps | 0 | 0 |
| `bpf_link_lane` | LINK 0 | whole | 2,299 | +50.5 ps | +26.8 ps / +29.0 ps | 0 | 0 |
| `bpf_event_buffer` | none | whole | 3,525 | +698.6 ps | +38.0 ps / +27.0 ps | 0 | 0 |
| `bpf_ingress` | BUILD 1, LINKS 2, with CORE_UTILIZATION 30 | 2 of 16 links | 13,105 | +49.8 ps | +32.0 ps / +27.4 ps | 0 | 0 |
| `bpf_timebase` | BUILD 1, with CORE_UTILIZATION 18 | whole | 10,637 | +83.6 ps | +57.5 ps / +30.6 ps | 0 | 0 |
| `bpf_region_member` | BUILD 1 | whole | 330 | +961.8 ps | +37.3 ps / +39.7 ps | 0 | 0 |
| `bpf_region_slots` (muon) | CAP 4, LANES 1, WIDTH 55 | whole | 2,356 | +464.2 ps | +30.9 ps / +33.0 ps | 0 | 0 |
| `bpf_region_slots` (EM) | CAP 12, LANES 2, WIDTH 50 | whole | 6,619 | +306.3 ps | +37.5 ps / +28.7 ps | 0 | 0 |
| `bpf_vertex_window_max` | LEAVES 16, STEPS 8, SUM_W 28 | whole | 3,916 | +940.2 ps | +40.3 ps / +27.0 ps | 0 | 0 |
| `bpf_vertex_divider` | DEN_W 28, QUOT_W 10 | whole | 3,465 | +717.4 ps | +31.8 ps / +28.4 ps | 0 | 0 |
| `bpf_link_dr2` | none | whole | 539 | +1,068.5 ps | +54.1 ps / +31.7 ps | 0 | 0 |
| `bpf_pu_lane` | none | whole | 3,136 | +173.0 ps | +31.1 ps / +32.3 ps | 0 | 0 |
| `bpf_pu_alpha` | none | whole | 9,550 | +634.9 ps | +34.7 ps / +29.6 ps | 0 | 0 |
| `bpf_merge_fifo` | DEPTH 16, LIMIT 16 (leaf of the large sorter) | whole | 7,079 | +635.1 ps | +80.2 ps / +34.8 ps | 0 | 0 |
| `bpf_output_buffer` | none | whole | 3,311 | +672.6 ps | +67.5 ps / +29.1 ps | 0 | 0 |
| `bpf_output_framer` | none | whole | 10,487 | +493.5 ps | +34.4 ps / +25.8 ps | 0 | 0 |
| `bpf_tkcalo_linker` | none, with CORE_UTILIZATION 28 | whole | 15,569 | +570.2 ps | +41.0 ps / +27.5 ps | 0 | 0 |
| `bpf_muem_linker` | none, with CORE_UTILIZATION 33 | whole | 15,405 | +574.9 ps | +31.4 ps / +30.2 ps | 0 | 0 |
| `bpf_closest_match` | none | whole | 11,406 | +191.4 ps | +31.0 ps / +32.0 ps | 0 | 0 |
| `bpf_merge_node` | none | whole | 9,796 | +648.4 ps | +66.9 ps / +28.9 ps | 0 | 0 |
| `bpf_core_read_bridge` | none | whole | 295 | +1,223.2 ps | +66.3 ps / +28.7 ps | 0 | 0 |
| `bpf_vertex_finder` | BUILD 1, LANES 4, BINS 8, with CORE_UTILIZATION 24 | 4 of 9 track lanes, 8 of 128 bins | 24,288 | +576.0 ps | +33.3 ps / +26.3 ps | 0 | 0 |
| `bpf_cand_buffer` | RANKS 16 | 16 of 32 words a bank | 15,107 | +531.6 ps | +70.7 ps / +30.8 ps | 0 | 0 |
| `bpf_region_sorter` | INPUTS 32, RANKS 16 | 32 of 68 inputs, 16 of 32 ranks | 23,919 | +542.5 ps | +79.3 ps / +32.0 ps | 0 | 0 |
| `bpf_global_sorter` | BUILD 1, REGIONS 3, PAIRS 8 | 3 of 9 regions, 2 of 8 merge nodes | 30,287 | +577.3 ps | +45.2 ps / +27.4 ps | 0 | 0 |
| `bpf_regionizer` | BUILD 1, REGIONS 1, TRACK_CAP 17, HAD_CAP 9, EM_CAP 2, MUON_CAP 2 | 1 of 9 regions, 17 of 32 track, 9 of 24 hadronic, 2 of 12 EM and 2 of 4 muon slots | 34,672 | +694.4 ps | +29.6 ps / +16.7 ps | 0 | 0 |
| `bpf_vertex_histogram` | LANES 9, HIST_W 26, FINE_W 28, BINS 8 | 8 of 128 bins | 23,723 | +561.8 ps | +30.0 ps / +27.3 ps | 0 | 0 |
| `bpf_register_block` | BUILD 1 | whole | 37,551 | +621.7 ps | +58.1 ps / +28.4 ps | 0 | 0 |
| `bpf_error_ctrl` | BUILD 1 | whole | 44,219 | +508.0 ps | +43.4 ps / +28.0 ps | 0 | 0 |
| `bpf_region_slots` (hadronic) | CAP 24, LANES 4, WIDTH 50, with CORE_UTILIZATION 25 | whole | 14,286 | +238.5 ps | +52.5 ps / +28.6 ps | 0 | 0 |
| `bpf_pu_lane` | none, with PNR_PINS=dense | whole | 3,138 | +181.9 ps | +54.2 ps / +31.8 ps | 0 | 0 |
| `bpf_region_engine` | LINK_TRACKS 4, LINK_HAD_CLUSTERS 2, LINK_EM_CLUSTERS 2, LINK_MUONS 1, PU_LANES 2, RANKS 4, with CORE_UTILIZATION 17 | 4 of 32 tracks, 2 of 24 hadronic, 2 of 12 EM and 1 of 4 muon slots in the linkers, 2 of 32 pile-up lanes, 4 of 32 ranks | 52,901 | +271.9 ps | +49.9 ps / +24.8 ps | 0 | 0 |
| `bpf_region_slots` (track) | CAP 32, LANES 9, WIDTH 64, with CORE_UTILIZATION 25 | whole | 31,771 | +238.4 ps | +49.0 ps / +28.7 ps | 0 | 0 |
| `bpf_link_stage` | TRACKS 4, HAD_CLUSTERS 2, EM_CLUSTERS 2, MUONS 1, with PNR_PINS=dense and CORE_UTILIZATION 25 | 4 of 32 tracks, 2 of 24 hadronic, 2 of 12 EM and 1 of 4 muon slots | 23,066 | +761.3 ps | +37.1 ps / +27.5 ps | 0 | 0 |
| `bpf_tau_decide` | none | whole | 10,506 | +339.3 ps | +69.1 ps / +28.9 ps | 0 | 0 |
| `bpf_tau_sorter` | none | whole | 7,836 | +164.1 ps | +51.7 ps / +40.7 ps | 0 | 0 |
| `bpf_object_met` | none | whole | 17,546 | +328.1 ps | +37.8 ps / +24.4 ps | 0 | 0 |
| `bpf_jet_sorter` | none | whole | 24,945 | +312.7 ps | +39.0 ps / +28.4 ps | 0 | 0 |
| `bpf_object_stage` | JETS 2, with `PNR_PINS=dense` and CORE_UTILIZATION 40 | 2 of 16 jets | 26,037 | +369.8 ps | +48.7 ps / +23.4 ps | 0 | 0 |
| `bpf_jet_finder` | JETS 8 | 8 of 16 jets | 25,635 | +500.3 ps | +30.5 ps / +29.2 ps | 0 | 0 |

The ingress, the large timebase and the two linkers have more ports than pin positions on the edge
of a die at the default 40 % utilization, so they were laid out at the lower utilization given.
`PNR_PINS=dense` places the pins on neighbouring tracks of M4 to M7. The reduced region engine
passes with its link stage, pile-up weighting, region sorter and candidate buffer inside it. The
register block holds every crossing between `pclk_i` and `clk_i`, and its layout times the
crossing bounds of the constraints on extracted wires: the core read data reaches `prdata_o`
with +6,666.5 ps of slack against its bound of one `pclk_i` period, and the shadow set reaches
the commit staging register with +2,024.3 ps against its bound of one `clk_i` period, at WC. The tightest setup
slacks are on port paths, which leave 680 ps of the period to the neighbouring unit, from `cfg_i`
to `link_state_now_o` in the reduced ingress (+49.8 ps) and from `word_i` into the CRC register of
a lone link lane (+50.5 ps). The reduced regionizer meets hold at BC with +16.7 ps and the register
block with +28.4 ps, below the 30 ps that hold repair aims for. The units without a layout are listed in the known issues
(section Units not laid out).

What is not built yet, and every failing test, is listed in the known issues.
