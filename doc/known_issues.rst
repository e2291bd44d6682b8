============
Known issues
============

This list holds every failing test, missed target, unbuilt feature and known weakness of the
block as it stands, one line and a reason each. Tests named here are also in
``dv/known_failures.txt``, so they run on every ``make test`` and are reported as ``XFAIL``
without failing it.

Failing tests
=============

None. The last complete run of ``make coverage``, which runs every test of ``make test``, passed all
161 tests.

Missed targets
==============

* The pile-up pair lane misses its target of 1,500 cells. ``make synth SYNTH_TOP=bpf_pu_lane``
  gives 3,198 cells with 341.8 ps of setup slack at the slow corner. In trial syntheses with parts
  of the lane removed, the 13 x 14 product ``R x V`` took about a third of the cells, and the
  window and distance stage, the T table with its interpolation and the final shift most of the
  rest. Narrowing ``R`` or ``V`` further would use up the error budget of the weight, so the
  target needs a lane without a general multiplier.
* The whole small-build top fails setup at the slow corner. Its hierarchical synthesis
  (``make synth SYNTH_TOP=bpf_top SYNTH_HIERARCHICAL=1``, on the design before the link state
  machine change) gives 1,684,442 cells and a worst slack of -2,267.6 ps (total -61.6 ns). Every
  one of the ten worst paths runs from the APB reset synchronizer (``u_apb_reset``) through its
  reset net, which is unbuffered before placement and loads every flop of the APB domain, into
  the combinational ``pready_o``, ``pslverr_o`` and ``prdata_o``. The worst input path,
  ``bc0_i`` through the timebase into the error word register of ``u_error_ctrl``, fails by
  34.9 ps with the 30 % input delay of the constraints, and the worst register-to-register path
  has +507.4 ps. Neither failing path has been fixed in the RTL yet. The run took 3 h 42 min on a
  shared machine, 72 % of it in ABC, because the slang front end gives every instance a module of
  its own, so each of the 96 pile-up lanes is mapped again. The large build has no whole-block
  result, and its vertex finder alone (``make synth SYNTH_TOP=bpf_vertex_finder
  SYNTH_LIST=rtl/bpf_large.f SYNTH_PARAMS="LARGE 1"``) was stopped after 1 h 35 min in technology
  mapping. The global sorter with the large-build parameters gives 174,198 cells and +732.4 ps.
* CI aims at half an hour with coverage, formal and mutants. A clean-clone run took about
  46 minutes beside a whole-block synthesis: lint, elaboration and ``make coverage`` 35 min 36 s,
  and ``make weights formal mutants`` 10 min 42 s in a second clone. The coverage builds of the
  small top-level testbench and of the units take about twice the CPU time of plain builds.

Features and sign-off steps not built yet
=========================================

* ``make coverage`` builds the large top-level testbench and the large regionizer's unit test
  without coverage, to keep CI near its aim, so the eta rows of ``bpf_region_member.sv`` that only
  the large build has stay missed, and the cover point ``cp_output_full`` (128 output ranks
  filled), which only the large build can reach, is excluded.
* ``make gate`` has not been run on a synthesized netlist of ``bpf_top``, because the whole-top
  synthesis wrote its netlist only after the gate-level bench had been brought up. Both checks ran on a word-level Yosys netlist of the top
  instead (Verification, section Gate-level check), and the ASAP7 cell models were compiled and
  run in Icarus only with the ``bpf_output_framer`` netlist of ``make synth``. The replay on the
  word-level netlist was stopped after clock 3,328 of 5,767 with one alignment failure from a dump
  written before its APB clock count was fixed, and no replay has passed yet.

Known weaknesses
================

* ``tb_commit_after_reset`` runs with one fixed phase between ``clk_i`` and ``pclk_i``. In every
  run the block takes the writes that start up to 16 ns after ``rst_ni`` rises as if the core were
  still in reset, and those that start 35 ns or later as normal. Another phase could move that
  change-over anywhere in the window of the specification, which the test accepts but does not
  exercise.
* The specification does not say whether the lane of a masked link, or of a frame that is
  abandoned, writes the event buffer. The count of a single-bit flip there is left open, so no test
  makes one.
* ``tb_mem_banks`` flips two words that the merge reads on one clock, so it covers two corrections
  found by one live read. The scrubber's write-back of both banks on one clock is not isolated at
  the top level, and ``tb_mem_scrub`` cannot tell whether the scrubber or the release found its
  error, because either counts it once.
* The large-build tests at the top level run at one seed each, two for the generated occupancy and
  edge events.
* In ``tb_large_corners`` most events put more objects of some kind into a region than it holds,
  so linking near the corners is partly checked on truncated stores.
* A bc0 that arrives 19,602 clocks or more after an orbit start that missed it is not a late bc0,
  so the orbit number is incremented at both orbit starts and runs one above the upstream count.
  Every frame then has an ID error and no link qualifies until the next ``ocr_i``. This follows
  the specification, and no top-level test covers it. The late bc0 itself is tested at 3 and at
  19,601 clocks.
* The register-file macros' liberty views say nothing about a read and a write of one word on
  the same clock. Their simulation models return the old data there, as the RAM wrapper
  promises, but the real macros may not, and the buffers' scrub reads can meet a write this way.
* The macro tiling of the RAM wrapper has no ``flip_bit`` hook, so memory errors are injected
  only on the behavioural RAM model that every test but the tiling test uses.
* The timebase reads each link's state on the pins' clock from ``link_state_now_o`` of
  ``bpf_ingress``, one step of the link state machine from registers. In the large-build
  synthesis of the ingress alone (``make synth SYNTH_TOP=bpf_ingress SYNTH_LIST=rtl/bpf_large.f
  SYNTH_PARAMS="LARGE 1"``) this step meets timing with +104.1 ps from ``cfg_i`` to
  ``link_state_now_o``, and the worst path of the unit, from ``cfg_i`` into the link state
  machine's look-ahead count, has +81.6 ps, both with 680 ps of external delay at the ports. The
  whole path on through the timebase's resynchronization flag into the error controller is timed
  only in a run of the whole top.
* Placement, routing and hold analysis have been run only on the units listed in the Layout
  section of the microarchitecture. The synthesis figures have no wire load, and neither the
  synthesis nor the layout constraints give any clock uncertainty.
* One mutant row survives its test and is waived (see the Mutants section of the verification
  plan). M28 swaps the lanes of a merge node on equal keys, which no test reaches. The node alone
  is not equal to its mutant, and its eqy proof over the small build's global sorter was stopped
  unfinished.
* The M01 proof of the window maximum covers the small build's parameters only. The large build
  differs in ``SUM_W``, which the mutated condition does not read.
* A mutant row whose fault changes the model's header still compiles its whole testbench, and the
  three rows of the error controller each compile half of its model, because that testbench
  concatenates its fast code into two files.
* ``make formal`` proves six units at small sizes only and checks a seventh to a bound
  (Verification, section Formal proofs). The merge node is proved with queues of 2 and with
  streams that are whole before the window opens, because a queue depth of 4 did not finish
  within 10 minutes. The commit copy of ``bpf_cfg_ctrl`` is checked only to a depth of 40 clocks,
  which does not reach the end of its flip guard. The global sorter as a whole and separate
  resets of the two clock domains are not proved.
* Lines and branches that no test reaches, from the merged run in the verification plan
  (section Coverage), by file with the file's line and branch figures. The eta rows of
  ``bpf_region_member.sv`` exist in the large build alone, whose regionizer and top-level
  builds were not in that run.

  ===================================== ========= ========= ===================================
  file                                  lines     branches  missed places (lines)
  ===================================== ========= ========= ===================================
  ``control/bpf_apb_regs.sv``           100.0 %   98.1 %    320
  ``engine/bpf_link_dr2.sv``            83.3 %    70.0 %    41-42, 47-48
  ``engine/bpf_link_stage.sv``          99.4 %    97.9 %    136
  ``engine/bpf_pu_weight.sv``           98.7 %    97.6 %    250-251
  ``regionizer/bpf_region_member.sv``   66.7 %    25.0 %    29-33, 40-46, 51-57
  ===================================== ========= ========= ===================================

* In the gate-level replay ``pslverr_o`` of a write is only checked to be 0 or 1. The model gives
  the expected error of a write only when the testbench applies it, so the dump has no value for
  it. Reads are checked against the model.
* The protected RAMs' scrubbers start reading about four clocks after the core reset is released
  and decide the write-back of a word still at X on X. In ``make gate`` from X, the write enable
  of every macro and, in the output buffers, the write address go X from clock 20 on, and words
  of the buffers turn X. The reset check passes because the control outputs stay known. A replay
  with the macro words at X was run only with a stricter macro model, which turned every word X
  on an unknown write address, and it showed X on ``out_data_o`` from the first event on (clock
  809). The replay therefore starts the macro words at zero, a valid codeword. Buffers built from
  flops still start at X.
* Verilator applies an asynchronous reset on its edge. With some random initial states the reset
  net of the output register starts low, so ``out_valid_o`` and ``out_data_o`` keep their random
  values until the first clock edge of the power-on reset. The top-level testbench checks the idle
  outputs and watches for events from that edge on. In silicon the reset is level sensitive.

Cover holes
===========

* ``cp_output_full`` (an event with all 128 output ranks filled) is reached by no test. The small
  build cannot reach it, because its three regions give at most 96 candidates, and none of the
  large-build tests brings 128 candidates through the region stores and the pile-up cut. A
  large-build test with a full load in every region would reach it, but was not written.

Units not laid out
==================

Only the units in the results table of the Layout section of the microarchitecture have been
through ``make pnr``, and the output framer among them misses hold at BC. The whole block has not
been laid out in either build, and nor has any reduced-size build of it. The units below have a
synthesis cell count (``make synth``) but no layout. Those past 40,000 cells need a reduced-size
build or a layout of their parts, and the others did not fit in the time, because a layout of
about 3,000 cells took 46 minutes on the shared machine.

========================= ====== ========= ======================================================
unit                      build  cells     reason
========================= ====== ========= ======================================================
``bpf_regionizer``        large  512,277   size
``bpf_region_engine``     small  349,788   size
``bpf_global_sorter``     small  54,013    size
``bpf_region_sorter``     small  50,185    size
``bpf_ingress``           large  48,742    size, and 32 register-file macros
``bpf_error_ctrl``        large  37,830    time
``bpf_register_block``    small  26,375    time, stopped in detailed routing
``bpf_tkcalo_linker``     either 13,975    time
``bpf_pu_alpha``          either 9,639     time
``bpf_merge_node``        either 9,237     time
========================= ====== ========= ======================================================

The output framer (``make pnr PNR_TOP=bpf_output_framer``, 7,905 cells after synthesis) routes
with no DRC violation and no unrouted net, but fails the check with -4.7 ps of hold slack at BC,
its best figure after two layouts. The failing endpoint is ``wen_in`` of one register-file macro,
driven from the ``writeback_q`` flop of the link 0 output buffer. After the clock tree the worst
hold slack on estimated wires was +9.4 ps, so hold repair added nothing, and the extracted wires
after detailed routing took the rest, because the macro clock pins arrive 35 ps after the flop at
BC and ask for 50 ps of hold. A larger hold margin for the layout would cover this, but the framer has not been laid
out a third time to try it.

The pile-up lane and the vertex divider passed with the port delays measured from the clock
port, before they were changed to a flop clock pin, and have not been laid out again with the
present constraints.

Every other unit (the vertex finder with its histogram and window maximum, the linkers other
than the track-calorimeter one, the buffers, the timebase and the register sub-units) has no
synthesis count of its own and has not been laid out either.

A unit laid out alone sees its neighbours only through the port delays of the constraints, 30 %
of the period each way. Paths that run through two units, such as the ``cfg_i`` path of
``bpf_ingress`` in the missed targets above, are not timed by any layout so far.

The register block holds every crossing between ``pclk_i`` and ``clk_i``. Its layout (``make pnr
PNR_TOP=bpf_register_block``, 26,375 cells after synthesis) was stopped for time half way
through the first pass of detailed routing, with 1,488 violations still open, so it has no
sign-off figures. After the clock tree, with both clocks propagated and
the wires estimated from placement, it needed no hold buffer, and the worst slacks were +665.6 ps
for setup at WC and +30.5 ps for hold at BC. The crossing buses met their bounds there with a
wide margin. The shadow set (``u_apb_regs.shadow_o``) reaches the commit staging register
(``u_cfg_ctrl.stage_q``) with +2,011.2 ps of its 2,268 ps bound, and the core read data reaches
``prdata_o`` with +6,563.8 ps of the 7,000 ps left by its 10 ns bound after the 3,000 ps output
delay. These are flow estimates, and the bounds have not been checked on extracted wires.

The fast-corner libraries of the ASAP7 platform carry some arcs of the XOR, XNOR and half-adder
cells that the slow-corner ones lack (OpenSTA warning STA-1111 at every load), so the timing
through those arcs is less exact at one of the corners.
