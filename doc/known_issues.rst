============
Known issues
============

This list holds every failing test, missed target, unbuilt feature and known weakness of the
block as it stands, one line and a reason each. Tests named here are also in
``dv/known_failures.txt``, so they run on every ``make test`` and are reported as ``XFAIL``
without failing it.

Failing tests
=============

None. The last complete run of ``make test`` passed all 151 tests.

Missed targets
==============

* The pile-up pair lane misses its target of 1,500 cells. ``make synth SYNTH_TOP=bpf_pu_lane``
  gives 3,198 cells with 341.8 ps of setup slack at the slow corner. In trial syntheses with parts
  of the lane removed, the 13 x 14 product ``R x V`` took about a third of the cells, and the
  window and distance stage, the T table with its interpolation and the final shift most of the
  rest. Narrowing ``R`` or ``V`` further would use up the error budget of the weight, so the
  target needs a lane without a general multiplier.
* Synthesis and slow-corner timing have been run on single units only. A hierarchical synthesis
  of the whole small-build top (``make synth SYNTH_TOP=bpf_top SYNTH_HIERARCHICAL=1``) with the
  reworked pile-up lane was stopped after 48 minutes, before technology mapping by ABC had
  started, and a flat synthesis of the large-build regionizer alone takes about 45 minutes of
  Yosys time, so the whole block has no cell count or slack yet. The region engine of the small
  build (``make synth SYNTH_TOP=bpf_region_engine``) gives 349,788 cells and +447 ps. The global
  sorter and the vertex finder with the large-build parameters have no synthesis result.
* In the large-build synthesis of ``bpf_ingress`` alone
  (``make synth SYNTH_TOP=bpf_ingress SYNTH_LIST=rtl/bpf_large.f SYNTH_PARAMS="LARGE 1"``) the
  combinational path from ``cfg_i`` through a lane's link state machine to ``link_state_now_o``
  misses by 0.32 ns. The timebase reads that output in the same clock, so the real path runs from
  the configuration bank through the lane into the timebase's resynchronization flag, and only a
  top-level run can say whether it closes. Every register-to-register path of the unit passes.
* CI aims at ten minutes for lint, elaboration and tests, and at half an hour once coverage,
  formal and mutants join. ``make test`` took 746 s and the whole ``.ci/run`` 30 min 11 s on a
  clean clone. Most of the time goes into compiling the two top-level testbenches and the unit
  testbenches, and ``make mutants`` (842 s) compiles one unit testbench per row.

Features and sign-off steps not built yet
=========================================

* ``make coverage`` (line, branch and cover-point coverage with exclusions) does not exist yet.
* ``make pnr`` (layout at both corners) has not been set up.
* ``make gate`` has not been run on a synthesized netlist of ``bpf_top``, because the whole-top
  synthesis had not written one in time. Both checks ran on a word-level Yosys netlist of the top
  instead (Verification, section Gate-level check), and the ASAP7 cell models were compiled and
  run in Icarus only with the ``bpf_output_framer`` netlist of ``make synth``. The replay on the
  word-level netlist was stopped after clock 3,328 of 5,767 with one alignment failure from a dump
  written before its APB clock count was fixed, and no replay has passed yet.

Known weaknesses
================

* The specification gives no outcome for ``CTRL.COMMIT`` written inside the window after a core
  reset in which the APB side may still see the core in reset, nor for a write of ``COMMIT`` and
  ``RESYNC`` together there, where ``RESYNC`` may be refused. No test writes a commit in that
  window.
* The top-level memory tests flip only words whose outcome the specification fixes. No test
  flips two bits in a link that is not delivered, a null candidate rank, a candidate that does not
  reach the output, or rows 62 and 63 of an event buffer, which no frame writes. The model treats
  such flips as outside the specification.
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
* No hold analysis, placement or routing has been run, and the synthesis figures have no wire
  load or clock uncertainty.
* Two mutant rows survive their tests and are waived (see the Mutants section of the
  verification plan). M01 is equivalent by elaboration, but the eqy proof of the window maximum
  was stopped unfinished, so it is not proved with eqy. M28 swaps the lanes of a merge node on
  equal keys, which no test reaches, and its eqy proof over the small build's global sorter was
  also stopped unfinished.
* ``make formal`` proves six units at small sizes only and checks a seventh to a bound
  (Verification, section Formal proofs). The merge node is proved with queues of 2 and with
  streams that are whole before the window opens, because a queue depth of 4 did not finish
  within 10 minutes. The commit copy of ``bpf_cfg_ctrl`` is checked only to a depth of 40 clocks,
  which does not reach the end of its flip guard. The global sorter as a whole and separate
  resets of the two clock domains are not proved.
* The specification says that every rank of every region is read for every event, so a
  double-bit error in a candidate word sorted below a null sets the ``ecc`` bit and counts in
  ``CB_UNCORRECTABLE``. The model does not predict that case yet and treats such a flip as outside
  the specification, and no top-level test makes one.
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
