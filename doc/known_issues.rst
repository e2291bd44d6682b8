============
Known issues
============

This list holds every failing test, missed target, unbuilt feature and known weakness of the
block as it stands, one line and a reason each. Tests named here are also in
``dv/known_failures.txt``, so they run on every ``make test`` and are reported as ``XFAIL``
without failing it.

Failing tests
=============

None. The last complete run of ``make test`` passed all 90 tests.

Features and sign-off steps not built yet
=========================================

* ``make coverage`` (line, branch and cover-point coverage with exclusions) does not exist yet.
* ``make formal`` (SymbiYosys proofs at small sizes, each also as concurrent SVA) does not exist
  yet.
* ``make pnr`` (layout at both corners) and the gate-level test of the synthesized netlist from X
  in Icarus have not been set up.
* The mutant table is drawn, but ``make mutants`` is not part of CI yet.  The units' own
  tests were run against their rows during development (for example every control-plane row is
  killed), but no complete ``make mutants`` run over all 30 rows has finished yet, so no kill
  count is claimed.

Known weaknesses
================

* The pile-up pair lane misses its target of 1,500 cells. ``make synth SYNTH_TOP=bpf_pu_lane``
  gives 3,198 cells with 341.8 ps of setup slack at the slow corner. In trial syntheses with parts
  of the lane removed, the 13 x 14 product ``R x V`` took about a third of the cells, and the
  window and distance stage, the T table with its interpolation and the final shift most of the
  rest. Narrowing ``R`` or ``V`` further would use up the error budget of the weight, so the
  target needs a lane without a general multiplier.
* The reference model does not model memory errors. The ``ecc`` and late-error bits and the six
  memory counters are checked only in the unit tests of the event buffer, the candidate buffer,
  the output buffer and the global sorter, never at the top level.
* The per-event count of single-bit corrections in the ingress report is 8 bits and saturates at
  255, and so does the global sorter's, so ``EB_CORRECTED`` and ``CB_CORRECTED`` undercount an
  event with more than 255 corrections.
* The candidate buffer raises one scrub-correction pulse when both of its banks write back in the
  same clock, so ``CB_CORRECTED`` counts one correction where there were two.
* The three-link chain case of the link clamp is tested across a phi edge only, not across an
  eta edge.
* No test loads 72 hadronic clusters into one small-build event.
* The large build runs only a smoke test at the top level. Its units run their own tests on both
  builds.
* ``make test`` takes over the ten-minute aim: most of the time is spent compiling the
  top-level testbench and the larger unit testbenches.
* A late ``bc0_i`` counts two orbit starts (the clock with ``c = 0`` and the resynchronization
  a few clocks later), so the orbit number runs one ahead of the upstream count until the next
  ``ocr_i``. The specification allows this, but a user would expect the orbit number to follow
  the bc0 count.
* Synthesis and slow-corner timing have been run on single units only. A hierarchical synthesis
  of the whole small-build top (``make synth SYNTH_TOP=bpf_top SYNTH_HIERARCHICAL=1``) with the
  reworked pile-up lane was stopped after 48 minutes, before technology mapping by ABC had
  started, and a flat synthesis of the large-build regionizer alone takes about 45 minutes of
  Yosys time, so the whole block has no cell count or slack yet. The region engine with the
  reworked lane, and the global sorter and the vertex finder with the large-build parameters,
  have no synthesis result.
* In the large-build synthesis of ``bpf_ingress`` alone
  (``make synth SYNTH_TOP=bpf_ingress SYNTH_LIST=rtl/bpf_large.f SYNTH_PARAMS="LARGE 1"``) the
  combinational path from ``cfg_i`` through a lane's link state machine to ``link_state_now_o``
  misses by 0.32 ns. The timebase reads that output in the same clock, so the real path runs from
  the configuration bank through the lane into the timebase's resynchronization flag, and only a
  top-level run can say whether it closes. Every register-to-register path of the unit passes.
* The event buffer, the candidate buffer and the output buffer each carry their own SECDED
  write, decode and scrubber logic, with different read latencies and start-up rules. One
  protected-RAM module behind the RAM wrapper should serve all three. The two linkers likewise
  repeat their side-band delay lines and closest-match logic around the shared distance module.
* The register-file macros' liberty views say nothing about a read and a write of one word on
  the same clock. Their simulation models return the old data there, as the RAM wrapper
  promises, but the real macros may not, and the buffers' scrub reads can meet a write this way.
* The macro tiling of the RAM wrapper has no ``flip_bit`` hook, so memory errors are injected
  only on the behavioural RAM model that every test but the tiling test uses.
* No hold analysis, placement or routing has been run, and the synthesis figures have no wire
  load or clock uncertainty.
* ``out_data_o`` can hold random values during the power-on reset, before the reset has reached
  the output register. The specification only requires it to be zero once the core is out of
  reset.
