============
Known issues
============

Failing tests
=============

Two tests of ``make test`` fail, ``regs_cross_small_core_cut_1ns37`` and
``regs_cross_large_core_cut_1ns37``, and ``dv/known_failures.txt`` lists them (Known weaknesses).
A test that fails is listed here and in that file, which keeps it running on every ``make test``
as ``XFAIL`` without failing the target. Outside ``make test``, the proof ``bpf_cfg_ctrl_cut``
and the long proof ``bpf_merge_node_queue4`` are known failures of ``make formal``, the mutant M28
survives its test and is waived in ``make mutants``, and the gate-level replays of
``tb_gate_smoke`` and ``tb_ties`` on the synthesized top fail when their flops start from X (all
under Known weaknesses). Layouts that stopped or did not finish are listed under Units not laid
out.

Missed targets
==============

* The pile-up pair lane misses its target of 1,500 cells. ``make synth SYNTH_TOP=bpf_pu_lane``
  gives 3,198 cells with 301.8 ps of setup slack at the slow corner. In trial syntheses with parts
  of the lane removed, the 13 x 14 product ``R x V`` took about a third of the cells, and the
  window and distance stage, the T table with its interpolation and the final shift most of the
  rest. Narrowing ``R`` or ``V`` further would use up the error budget of the weight, so the
  target needs a lane without a general multiplier. Its layout (``make pnr PNR_TOP=bpf_pu_lane``)
  has 3,136 cells, hold buffers included.
* The two-core run of ``.ci/run`` (``taskset -c 0,1``, aim 100 minutes) has not been made on this
  tree. The last one, on an earlier tree, is given in the verification plan (section CI time).
* ``make formal`` misses its target that every proof passes, for two proofs. The long proof
  ``bpf_merge_node_queue4`` is undecided after its time-out of 1,500 s, with four of its six
  properties proved and ``AllWordsOut`` and ``NoWordInvented`` still open (``make formal
  FORMAL_FILTER=bpf_merge_node_queue4``). The default run proves the merge node with queues of 2.
  ``bpf_cfg_ctrl_cut`` fails on the window in which a commit copy outlives an APB reset (Known
  weaknesses).

Features and sign-off steps not built yet
=========================================

The forward-region build without tracks is not built yet. The event objects and displaced-track
handling are complete. The top takes the build as an integer ``BUILD`` (0 small, 1 large), the
package has the forward link map and rows, and the regionizer has its forward build with its own unit tests
(``regionizer_forward*``, ``region_member_forward*``). The forward top, register, engine and
pile-up changes, the reference model's forward build and the forward top-level tests are not in
this release. A forward top-level testbench build did not finish compiling within 30 minutes on a
loaded machine, so its tests have not run.

No sign-off step is left unbuilt, but three have been run only in part. The layouts still missing
are listed under Units not laid out. The gate-level check has run on the small build only, and the
large top was synthesized in parts rather than in one run (both under Known weaknesses).

Known weaknesses
================

* ``.ci/run`` on 8 cores needs most of the machine's 24 GB. The two top-level testbench builds of
  ``make coverage`` reach about 21 GB together when their largest C++ files compile side by side,
  and the run of commit 7f109a9, whose mutants wait for those builds, kept only 2.6 GB free at
  that point (Verification, section CI time). A machine with the same cores and less memory would
  stall.
* The objects tests of R17 use an event without objects. No test masks every input link to get
  the zero vector.
* The small build fills at most 96 ranks, so ``tb_obj_directed`` reaches the 128 candidates at
  maximum pT only in its large-build twin.
* The arm at lines 445 to 448 of ``bpf_apb_regs.sv``, which drops the commit request when a
  write that raised it ends without completing, is never reached. A core reset aborts such a commit first, and the
  other way to end the write, a master that drops ``PSEL`` while it is held, breaks the
  assertion ``CtrlHeld``. Its two lines are the only ones of ``make coverage`` that the record of
  taken requests left unreached.
* The timebase follower of the top-level cover monitor takes a ``RESYNC`` request when its write
  completes. For a write held over an APB reset whose request the core took before the reset, it
  would see one request too many, so ``tb_apb_reset_held_resync`` records the request when the
  reset asserts and removes the extra one itself. A random test with such a write would need the
  same.
* ``tb_register_map`` and ``tb_unused_bits`` write the six jet and tau registers with values of
  their own, and with ones in bits 31 to 16, and read them back against the model. The write sweep
  of ``tb_register_map`` skips every shadow register, these included, as it always has. The
  register tests run in the small build only.
* The top-level tau tests place their own objects under special settings (link limits of 1,
  ``PU_MEDIAN`` 0xF00000 and ``PU_INVRMS`` 0xFFFF), so that photons and neutral hadrons keep their
  energy as pT and every edge lands exactly. Under the usual pile-up settings only the random
  objects tests and ``make model-check`` see taus, and they reach 16 of the 33 tau cases at the
  top level. ``TAU_SIGNAL_DR2`` above 8403 is tried at the top level with 60000 only. The unit
  tests of the finder also use 8404, 16383 and 65535.
* The jet finder's proof takes the signal cone limits 0 and 65535 only, and it checks the prong
  count, charge and lepton bit of the tau sums but not their pT sums. The limits in between and the
  pT sums are checked in the harness's random runs and the finder's unit tests, because either one
  takes the bounded check past five minutes. The proof now takes about 210 s, against about 50 s
  before the taus.
* The tau decision does not clamp the isolation at zero. It relies on the jet pT never being below
  the tau pT, which holds because both saturate the same sums, and ``IsolationNotNegative``
  checks it.
* Candidate words with an id of 0, 6 or 7 never leave the block, and the specification gives them
  no part in the tau sums. The model and ``make model-check`` count them in none, and no test
  feeds them to the stage.
* The model's ``TAU_OVERFLOW`` saturation is not tested, for the same reason as
  ``JET_OVERFLOW``'s. The RTL counter is tested at saturation from a preload in ``error_ctrl_*``,
  which reads and presets the counters through hierarchical references.
* The model's ``JET_OVERFLOW`` saturation at 0xFFFFFFFF is not tested, because it would take about
  4 x 10^9 events. The RTL counter is tested at saturation from a preload in ``error_ctrl_*``.
* The jet finder's proof is bounded at depth 20 with two pairs per event (Verification, Formal
  proofs). At the product's 64 pairs the bmc did not decide.
* The bank of the objects stage is written 28 clocks after the last pair and read up to
  ``W + 423``, so ``L`` can grow by 26 clocks before ``SumsNotWhileRead``, ``JetsNotWhileRead``
  or ``TausNotWhileRead`` fires and the bank would have to be doubled. The stage starts the jet
  sorter and the tau decision late to keep this margin, and the delays assume the units' current
  latencies, which ``TausNotBeforeJets`` and ``BankAtOut`` check.
* The jet sorter (24,482 cells with its registered outputs) and the tau decision (9,392) are above
  the shares that the plan's count gave them (10,000 and 6,000), while the stage as a whole
  (104,548) is within its budget.
  The jet sorter takes a new event on every clock, which its unit tests use, and a sorter that
  takes two jets a clock was smaller in a trial synthesis (8,705 cells) but needs events at least
  8 clocks apart. The four 16 by 16 isolation products take about 4,600 cells of the decision.
* The jet sorter sums ``HT`` in two clocks, each a four-operand sum of two carry-save rows and one
  carry-propagate add. We count that as one wide add per clock. A strict reading of two operands
  per clock would need a four-level adder tree with about 1,600 more flops.
* The mutant draws for displaced-track handling placed rows on the pile-up window select and the
  neighbour mask (M98, M99) but not on the regionizer's displaced compare, the jets' displaced
  count or the sorter's ``HT`` steps, and the candidate bit, the link stage's copy of the flag and
  the two register arms hold no operator of the script's list. Those lines are covered by tests
  and assertions, not by a row.
* The regionizer's unit test holds the row tag constant within an event, so it would not tell a
  displaced flag taken from the epoch one stage early from the right one. The top-level test
  ``tb_disp_swap`` flips the epoch between two consecutive events with different banks.
* The top-level displaced tests skip the flag check of a candidate that a displaced and a prompt
  track could both have made, which happens only in generated events. Every word is still compared
  with the model.
* Three mutant rows (M87, M94, M95) change logic that only assertions read, and the assertions
  kill them.

* The top-level builds compile the testbench's initial process at ``-O0`` through a rule for
  the object that Verilator names ``Vbpf_tb_bpf_tb__0.o`` (``dv/tb/bpf_tb_objects.mk``). A
  Verilator that names that file otherwise would build it at ``-Os`` again, which changes no
  result but takes the large build back to about 25 minutes. In ``.ci/run`` lint, elaboration
  (about 4 GB), the weight and model checks and the proofs now run beside the test builds, which
  raises the peak memory of CI.
* The interface specification gives no frequency for ``pclk_i``. At the top level
  ``tb_commit_after_reset``, ``tb_commit_window_sweep`` and ``tb_apb_reset_window`` run at 9.77 ns
  (the commit tests at five phases) and, as the tests ending in ``_fast_apb`` and ``_slow_apb``, at
  1.37 ns and 100 ns. The crossing tests run at 10 ns and 1.37 ns, with writes back to back also
  at 1.6 ns and 1.0 ns and cut core reads at 2.268 ns and 4 ns. No other period was run at the top
  level. The register block's unit tests run at ``pclk_i`` periods from 1.0 ns to 23.9 ns. The
  constraints assume 100 MHz, which sets the bound of the core read data path, and must follow
  the real APB clock.
* At a 100 ns ``pclk_i`` the commit tests never reach the part of the window in which the APB side
  still sees the core in reset. A write issued after ``rst_ni`` rises is set up on the second
  ``pclk_i`` edge at the earliest, and every write inside the window was then taken as normal.
  The sweep moves the release in steps of a quarter ``pclk_i`` period at this clock, and its
  writes started from 114 ns to 216 ns after the release, all inside the 418 ns window and all
  taken as normal (``make test TEST_FILTER='tb_commit_window_sweep_slow_apb'``). The writes after
  the window at 100 ns come from ``tb_commit_after_reset_slow_apb``, whose delays stretch to 200
  core clocks.
* ``tb_apb_reset_window`` releases ``presetn_i`` on a ``pclk_i`` edge only. A release between two
  edges is tested at the top level only with the core reads of ``tb_core_read_apb_reset_*``, which
  check ``PREADY`` on the three edges after the release, and in the register block's unit tests.
* A single-bit error in a word of a delivered frame, on a link that then sends no header of that
  sequence parity, counts only if the scrubber reads the word before the next such header, as the
  interface specification says. The count depends on where the scrubber is, which an event-level
  model cannot follow, so the tests flip such a word only where the link stays silent for a whole
  sweep.
* The event buffer's flip window takes a payload word as stored by the edge of ``t + 2`` after
  it was on the pins on clock ``t`` (microarchitecture, Fault injection in simulation). The top
  level shows only that row 61 on the pins at ``W - 2`` is stored by the edge of ``W``
  (``tb_mem_late_row``). Whether the lane stores a word earlier than ``t + 2`` is not seen,
  because no delivered row is written after ``W``.
* ``tb_mem_banks`` flips two words that the merge reads on one clock, so it covers two corrections
  found by one live read. The scrubber's write-back of both banks on one clock is not isolated at
  the top level, and ``tb_mem_scrub`` cannot tell whether the scrubber or the release found its
  error, because either counts it once.
* The large-build tests at the top level run at three seeds each in ``make test``, apart from
  ``tb_large_bc0_late_ocr`` at one. Seeds 101 to 115 were run by hand as well and passed, but only
  two of those runs are tests. The directed events of ``tb_large_corners``, ``tb_large_full_halo``
  and ``tb_large_clamp_chain`` are the same at every seed. Small-build tests were also run by hand
  at seeds 1001 to 1020 (Verification, section Seeds), and 18 of those runs are tests. A later batch
  ran the 78 small-build test lines that differ in more than their seed at seeds 2001 to 2040, with
  the random initial state drawn from the same seed. Each seed was one ``make test JOBS=3`` run on a
  list of those lines kept outside the tree (``TEST_DIRS``), so none of these runs is a test. Of the
  3,120 runs, 3,114 passed at the first attempt. Six runs of ``tb_bc0_shift_*`` at seed 2032 were
  killed at the 300 s time-out with no output while the machine had no free memory, and all eight
  ``tb_bc0_shift_*`` runs of that seed passed in 30 s when run again. Note that ``make test SEED=N``
  does not draw new events. It sets ``+verilator+seed`` only, and only on a line without one, while
  every top-level test line gives its own ``+seed``.
* A resynchronization performed on the clock where an old-phase slot is due is tested with a late
  bc0 only, on the small build. ``tb_bc0_shift_on_slot``, ``tb_bc0_shift_before_slot`` and
  ``tb_bc0_shift_after_slot`` put the late bc0 on that clock and one clock either side, at frame
  offsets 0, 23 and 65, and check the slots around it against the specification's schedule. A
  ``CTRL.RESYNC`` or a misplaced bc0 reaches that clock only at frame offset 0, where the bc0
  that performs it falls on old-phase slot 0 (``tb_resync_ctrl``, ``tb_resync_bc0_error``). The
  interface specification settles the case only through its definitions. The resynchronization
  clock becomes ``c = 0``, so the old-phase slot due on it never starts and is not a skip, but no
  sentence says so. ``expected_skips()`` of the top-level testbench used to count that slot as
  started and would have expected a skip there. It was corrected. The eight runs of the new tests
  pass, and so do ``tb_bc0_early``, ``tb_bc0_late``, ``tb_bc0_late_ocr`` and ``tb_bc0_late_far``,
  which use the same function (``make test TEST_FILTER='tb_bc0_*'``). The bc0 of
  ``tb_bc0_late_past`` is 19,602 clocks (297 slots) late, so at frame offset 0 it also falls on
  an old-phase slot start. That test counts skips by its own rule, which already left the slot
  out, and passes.
* The PHY model cannot start a frame before ``N(k)``, so ``tb_header_early`` queues its early
  frames itself, one clock before the slot start and only on two links. Counter saturation and a
  clear on the clock of an increment cannot be reached from the ports in a test of normal length
  and are left to the unit tests of the error controller.
* ``tb_unused_bits`` writes ones only to the bits outside the register fields. On the small build
  the ``LINK_MASK`` bits of links 6 to 15 lie inside the field, although the build has no such
  links. The specification has them read back as written, and no test writes them.
* ``tb_commit_traffic`` and ``tb_abort_apb_clear`` end a commit with an APB reset while the commit
  waits for the flip guard, before its copy has started, which the interface specification counts
  as an aborted commit (APB reset alone). An APB reset during the copy itself is not reached at the
  top level, because the ports do not show when the copy runs. No test checks that a core reset
  clears ``ABORT_APB``.
  ``tb_abort_apb_no_flip`` ends its commit at the same point and checks that no flip follows at
  the next orbit start.
* The verdict of slot ``k`` is taken 6 clocks after the start of slot ``k + 1``, so a drop of
  ``link_up_i`` in the first 6 clocks of a slot comes after the frame of the slot before has
  completed but before its verdict. ``tb_link_up_before_verdict`` drops the link on clocks 0 to 5,
  and ``tb_link_up_on_verdict`` and ``tb_verdict_clock_drop`` on the verdict clock itself
  (``tb_link_up_on_verdict`` compares the payload of that slot with the model only), and the
  interface specification gives
  the outcome of each (Link states, and Data delivery and link error bits). After a drop on clock 5
  the link moves from ``DOWN`` to ``HUNTING`` on the verdict clock, and that verdict starts no
  qualification. ``tb_link_up_before_verdict`` still drops that link's next frame, which it did
  while the specification was silent on this case, so both outcomes give the same events there and
  the rule is not checked. In a trial on a copy of the tree with the next frame sent, the link read
  ``HUNTING`` after the verdict and was missing for ``QUAL_COUNT`` + 1 slots, with every event equal
  to the model's, but that run is not a test. The drop on clock 0 also loses the next frame,
  because the PHY model sends no frame for a slot whose first clock finds the link down.
* Verilator 5.052 can lose an edge that a testbench process writes with a blocking assignment, when
  that process or another starts an event control on the same signal in the same time step. On the
  start of the wait it evaluates only the awaited edge, but it updates the last value that every
  edge of the signal shares. ``tb_reset_order_same_instant`` used to drive ``rst_ni`` low at 0.2 ns
  and wait on its rise straight away, so the ``negedge rst_ni`` of the core reset synchronizer never
  ran. At the random initial states where the second stage of the synchronizer started at 1, the
  core reset stayed high up to the first clock edge at 1.134 ns, and assertions saw the units'
  random flops (``CoreAndHaloApart`` in the regionizer, ``InvalidVertexIsZero`` in the vertex finder
  or ``CountInRange`` in the timebase). The block is not at fault, because the fall is a real edge.
  The test now starts its wait one clock after the fall and passes at all 12 initial states. The
  only other wait on ``rst_ni``, in the reset-window tests of ``dv/tb/bpf_tb_spec.svh``, starts many
  clocks after ``rst_ni`` was last written, and that write is nonblocking, so Verilator has
  evaluated every edge before any process resumes. No other test writes a reset with a blocking
  assignment and waits on it in one time step, but no check stops a new test from doing so.
* ``tb_error_run_cleared`` mixes crc, id and missing verdicts only in runs one short of
  ``ERR_LIMIT``. The run that loses the lock is of crc verdicts alone, so a count that restarted
  when the kind of bad verdict changed would lose no lock there and still pass. The link state
  machine takes one good or bad flag per verdict and its proof counts runs of that flag, but no
  test runs a mixed run to the limit through the whole block.
* ``tb_mem_abandoned`` and ``tb_mem_rejected`` check the link bits of every slot of their long
  silent stretch without the model, but the ecc, resync, skipped and bc0 bits of those slots only
  through the scoreboard's comparison with the model.
* A core reset that starts inside an APB reset leaves ``CONFIG_LOST`` clear (interface
  specification, APB-domain registers), so software is not told when such a pair of resets takes a
  committed configuration from the core. The tests of the reset order start both resets together
  at power-on only. No test starts a core reset inside a later APB reset, or within 8 core clocks
  plus 4 ``pclk_i`` cycles of the end of one, where either outcome is allowed.
* In ``tb_large_corners`` most events put more objects of some kind into a region than it holds,
  so linking near the corners is partly checked on truncated stores.
* The large build runs only some of the small build's timebase and memory error tests at the top
  level (Verification, section Timebase and memory errors). A late bc0 one clock before or after
  an old-phase slot start and at frame offsets 0 and 65 (``tb_bc0_shift_before_slot``,
  ``tb_bc0_shift_after_slot`` and the tests ending in ``_f0`` and ``_f65``), a bc0 so far past
  half an orbit that the first new-phase slot is skipped (``tb_bc0_late_past_skip``), a
  resynchronization with a masked and a down link (``tb_resync_masked_down``) and offsets
  committed with ``RESYNC`` (``tb_offsets_commit``) are tested on the small build only. So are
  the candidate buffer tests ``tb_mem_banks``, ``tb_mem_middle`` and ``tb_mem_below_null``, and
  the large build's candidate buffers take flips only in ``tb_large_mem_single``,
  ``tb_large_mem_double`` and ``tb_large_mem_unplaced``. ``tb_resync_masked_down`` names links 3,
  4 and 5, which are all track links on the large build, so it would need new links there rather
  than a new test line. ``tb_bc0_shift_before_slot`` and ``tb_bc0_shift_after_slot`` (seeds 166
  and 167), ``tb_resync_masked_down`` (seed 158), ``tb_mem_banks`` (seed 150) and
  ``tb_mem_middle`` (seed 151) were each run once by hand on a large build and passed, but these
  runs are not tests. Over the seeds of ``make test`` the event buffer flips of the large build
  reach every link but link 4. The recovery figures of the link tests (``tb_recover_*``) are
  measured on the small build, and ``tb_large_link_faults`` checks only that a link is delivered
  again ``QUAL_COUNT`` slots after it comes back up.
* In ``tb_mem_double`` a double-bit error in an event buffer drops an input object, and the drop
  shows only in the output words compared with the model, because the ``ecc`` bit and
  ``EB_UNCORRECTABLE`` count the event once for both words. The test flips the first object of
  link 0 and the second of link 2, and most of those objects change no output word. In a probe
  that ran the model on the source payload with and without each of them, one of the six objects
  at seeds 23, 27 and 1011 changed the output (23 words at seed 23, link 2). At those seeds the
  test would not see the block keep the other five words. The same picks on the large build
  changed the output for one object of six at seeds 146, 157 and 158, and a copy of the tree
  whose model was not told of the link 9 error at seed 157, or of the link 0 error at seed 158,
  still passed. ``tb_large_mem_double`` therefore takes objects whose loss changes the output
  (Verification, section Timebase and memory errors). The small build's test is unchanged.
* The candidate buffer holds an event's ranks from the sorter's last write by ``W + 255``, but the
  tests flip its words only from ``W + 277`` to ``W + 284``, the flip window of the
  microarchitecture (Design review, T5). Flips between ``W + 256`` and ``W + 276`` are not tested.
  The interface specification gives no clock at which a candidate buffer holds an event's ranks,
  so it states no outcome for such a flip, and the model takes a flip outside the flip window as a
  situation outside the specification. No test was written for them.
* The protected RAM cases T1 and T2 of the design review have no directed test. The random tests
  ``common_ecc_ram_d8_l2`` and ``common_ecc_ram_d8_l3`` reach them at their default seeds, but
  their pass condition is looser than the cases. T1 counts any write up to 4 clocks after a scrub
  read, while the decision falls 1 or 2 clocks after it, and T2 counts any re-read of a counted
  word. A change of traffic could lose the exact races without a test failing.
* A bc0 that arrives 19,602 clocks or more after an orbit start that missed it is not a late bc0,
  so the orbit number is incremented at both orbit starts and runs one above the upstream count.
  Every frame then has an ID error and no link qualifies until the next ``ocr_i``. This follows
  the specification. ``tb_bc0_late_past`` covers it at 19,602 and 26,000 clocks. The late bc0
  itself is tested at 3 and at 19,601 clocks.
* The macro tiling of the RAM wrapper has no ``flip_bit`` hook, so memory errors are injected
  only on the behavioural RAM model that every test but the tiling test uses.
* The timebase reads each link's state on the pins' clock from ``link_state_now_o`` of
  ``bpf_ingress``, one step of the link state machine from registers. In the large-build
  synthesis of the ingress alone (``make synth SYNTH_TOP=bpf_ingress SYNTH_LIST=rtl/bpf_large.f
  SYNTH_PARAMS="BUILD 1"``) this step meets timing with +82.9 ps from ``cfg_i`` to
  ``link_state_now_o``, and the worst path of the unit, from ``cfg_i`` into the link state
  machine's look-ahead count, has the same slack, both with 680 ps of external delay at the ports. The
  whole path on through the timebase's resynchronization flag into the error controller is timed
  in the whole-top runs of both builds (``make synth SYNTH_TOP=bpf_top SYNTH_HIERARCHICAL=1`` and,
  for the large build, ``make synth-parts``), whose worst paths are given in the README (section
  Results).
* The reset nets are not buffered before placement, so the syntheses time data pins only and
  leave reset recovery and removal to placement. Neither whole top has been placed, so the reset
  timing of the block as a whole is not checked.
* The large build's whole top is synthesized in parts (the region engine, the regionizer, the
  vertex finder, the objects stage and the top around them) and not in one hierarchical run, which
  was estimated at four to five hours alone on the machine. The joined netlist is timed flat, so
  every path across the parts is timed, but ABC maps each part without the rest of the netlist.
  On two small units synthesized both ways the parts differed from one run by 0.15 % and 0.5 % of
  the cells and up to 31 ps of slack. The region engine joins the top as a liberty model of its
  ports. The flat timing with the engine's netlist needs 16.6 GB and was last run on the tree
  before the region slots stopped clearing their bodies, where it gave the same worst paths as
  the run with the model.
* OpenSTA's ``get_cells -hierarchical`` matches a pattern within each level of the hierarchy, so
  on a hierarchical netlist the crossing bounds of the constraints find no register inside a kept
  module and the crossings go unbounded. The timing script of ``make synth-parts`` matches whole
  cell paths instead, and its report then equals OpenROAD's on the same netlist. Any other use of
  the constraints in plain OpenSTA with a hierarchical netlist has the same hazard.
* A part given to ``make synth-parts`` as a timing model (``SYNTH_PARTS_MODELS``) loses every
  constraint that names a register inside it. On the register block with ``bpf_cfg_ctrl`` as a
  model the crossing into its stage register went unbounded. Only parts without such registers
  may be models. The region engine has none, and its model run gave the same report as the flat
  one.
* Placement, routing and hold analysis have been run only unit by unit, on the units and
  reduced-size runs listed in the Layout section of the microarchitecture, never on the whole
  block. The synthesis figures have no wire load. The clock uncertainty of the constraints
  (40 ps for setup and 10 ps for hold on ``clk_i``) is an estimate and has not been checked
  against a real clock source.
* One mutant row survives its test and is waived (see the Mutants section of the verification
  plan). M28 swaps the lanes of a merge node on equal keys, which no test reaches. The node alone
  is not equal to its mutant, and its eqy proof over the small build's global sorter was stopped
  unfinished.
* A mutant row whose fault changes the model's header still compiles its whole testbench, and the
  three rows of the error controller each compile half of its model, because that testbench
  concatenates its fast code into two files.
* ``make formal`` proves seven units at small sizes only (Verification, section Formal proofs).
  The merge node is proved with queues of 2 and with streams that are whole before the window
  opens. With queues of 4 the long proof ``bpf_merge_node_queue4`` is undecided after 1,500 s.
  There abc pdr proves four of the six properties, but ``AllWordsOut`` and ``NoWordInvented`` are
  still open at frames 16 and 23. It is left out of the default run and listed in
  ``dv/formal/known_failures.txt``. The commit copy of ``bpf_cfg_ctrl`` is proved unbounded at its
  real flip guard of 640 clocks, but the default cover run reaches a flip after the guard only
  with the guard shortened to 24 clocks. The same cover at 640 clocks (``bpf_cfg_ctrl_cover_640``)
  passes and is left out of the default run to keep CI short. The global sorter as a whole
  is not proved, and neither is a core reset alone with the APB side out of reset.
* The merge node is not proved with output credits and back pressure or with a stream that arrives
  while the window is open, and the merge queue not with a ``LIMIT`` stream or pops of an empty
  queue. The commit copy and the requests of ``bpf_cfg_ctrl`` are not proved with the APB side on
  its own clock, and the clearing of the reset notice is not checked. The payload order, the store
  selection and the full capacity of 32 of the region slots are not proved either (Verification,
  section Not proved). The proofs of the configuration control and the read bridge do not model
  metastability, and the units' own assertions are not part of any proof, because the units are
  read with ``SYNTHESIS`` defined. The harness of the configuration control sees the record of
  taken requests, its copy of the completions and ``apb_open`` without synchronizers. That the
  APB side sees the record settle no later than ``apb_open``, which the held write relies on,
  rests on the record settling at least a core clock before ``apb_open`` rises, and is not
  proved.
* A commit whose copy completes less than 3 core clocks after ``presetn_i`` asserts can stand,
  with its flip and with ``ABORT_APB`` clear, because the core sees the withdrawn request through a
  synchronizer. The interface specification allows this (APB reset alone). The proof
  ``bpf_cfg_ctrl_cut`` asks instead that every copy not yet written when the APB reset asserts is
  aborted, and fails at step 17 (Verification, section Formal proofs). It runs in the default
  ``make formal`` and is listed in ``dv/formal/known_failures.txt``.
* A master that gives up a ``CTRL`` request write cut by an APB reset, instead of keeping it as
  the interface specification requires (APB reset alone), leaves the core's record of the
  requests it took before the reset in place until the next completed write of those bits. If a
  second APB reset holds a write of such a bit before that, the held write leaves the bit out,
  so that request does not act. The case ``dropped_held`` of the crossing testbench checks that
  new writes after a given-up one act once, and no test drives the second reset.
* A ``COMMIT`` write that completed before a core reset, and whose copy finished less than about
  one ``pclk_i`` cycle before ``rst_ni`` asserts, is reported as aborted, with ``ABORT_CORE`` set,
  because the APB side has not yet seen the copy's acknowledge when it learns of the reset. The
  interface specification (Core reset alone) aborts only a commit in progress when the core enters
  reset, and a commit whose copy is complete is no longer in progress (Configuration commit and
  epochs). ``CONFIG_LOST`` is set either way, and the core reset clears both banks, so software
  must commit again in both cases. ``regs_cross_small_core_cut_1ns37`` and
  ``regs_cross_large_core_cut_1ns37`` fail on this alone, with copies up to 0.79 ns before the
  reset reported as aborted, and are listed in ``dv/known_failures.txt``.
* No test drives a ``COMMIT`` write held over a core reset whose copy finished two ``pclk_i``
  cycles or more before the reset, where the interface specification (Core reset alone) keeps
  ``ABORT_CORE`` clear. Such a write completes about 13 ns after its copy at a 10 ns ``pclk_i``
  and about 8 ns before it at 1.37 ns, so the case ``core_cut`` reaches only the window of two
  cycles in which either outcome is allowed.
* Verilator 5.052 never counts an ``if`` or ``case`` arm of a function when the arm ends in
  ``return``, although the arm runs. The functions of ``bpf_link_dr2.sv``, ``bpf_pu_weight.sv``
  and ``bpf_region_member.sv`` and the slot map of ``bpf_region_engine.sv`` were therefore
  written with a result variable, and their arms are now counted. An arm of this kind written
  later would read as missed.
* ``make coverage`` records only the user cover points of the large top-level testbench, because
  line coverage would more than double its compile time. Its lines and branches come from the
  small top-level build and the unit tests alone. A line that only the large top-level tests
  reach would therefore show as missed. In the full run of 195 tests before the region membership
  had tests of its own, these were the eta rows of ``bpf_region_member.sv`` alone, which
  ``region_member_large`` now covers. The small and large regionizer unit builds run without
  coverage, so the regionizer's lines and branches count from ``tb_small``, the forward build's
  regionizer tests and the membership tests.

* The gate-level replay of the synthesized small-build top passes only when its flops and macro
  words start at random values (``make gate NETLIST=<1_2_yosys.v of make synth SYNTH_TOP=bpf_top
  SYNTH_HIERARCHICAL=1> GATE_EXPAND=table GATE_START=random``). Started from X on the netlist
  before the objects stage, ``tb_gate_smoke`` reported 1,890 failures from clock 661, and
  ``tb_ties`` reported 9,475 failures from clock 808 in an earlier run with ``GATE_EXPAND=1``,
  which has not been repeated since the flop output buffers were dropped from the netlist copy.
  The cause is X pessimism of the cell models, not a design
  fault. The running sums of the vertex histogram have no reset, and the RTL clears them on the
  first row of an event. Synthesis folds that clear into the adder, so a bit's next value on the
  clearing clock is written as ``~q & q``, which is 0 in silicon and X in simulation. The X then
  reaches the vertex word, the pile-up weighting, and through the scrubber's write-back the output
  buffers' macro write enable. The reset check always starts from X and passes. The link stage's
  output into the pile-up weighting of region 0 also carries 34 to 49 X bits of 3,624 on most events
  from the second on in the replay from X. This is the same kind of pessimism, in the link stage's
  charged sums (``sum_q`` of ``bpf_link_stage``, one per hadronic cluster). They have no reset, and
  the first pair of track pTs of an event replaces them (``pair_first_q ? '0 : sum_q``). For a few
  bits synthesis writes the next value on that clock as a cell whose inputs are ``q`` and ``~q``,
  each ORed with terms that are 0 there, for example an ``OA211x2`` as ``(q | 0) & (~q | 0)``. Such
  a bit never leaves X. Through the residual and its threshold it makes the neutral flag of its
  cluster X whenever it is valid, and with it every bit of the neutral and of the charged share that
  differs between a neutral and none. We found this on the link stage synthesized alone (``make
  synth SYNTH_TOP=bpf_link_stage SYNTH_HIERARCHICAL=1``), run from X in Icarus by a short bench
  outside the tree that gave it random but known stores and configuration. Bit 15 of the sums of
  clusters 2 and 20 and bit 17 of cluster 17 stayed X on every event, and ``dv/gate/x_cone.py``
  found each of them 0 for either value of the flop, merged in an ``OA211x2``, an ``AOI21x1`` and an
  ``OA22x2``. On the whole-top netlist before the objects stage the first X into the pile-up
  weighting of region 0 is the vertex (36 bits of ``vertex_i`` from about clock 401), and the link
  stage's output follows from about clock 477 (26 bits of ``linked_i``). In the link stage of
  region 0,
  ``x_cone.py`` found ``sum_q[86]`` and ``sum_q[392]`` 0 for either value of the flop on clock 445,
  merged in an ``OA22x2`` and an ``OA21x2``, so the construct is the same. Only clocks 405 to 471
  and these two bits were traced. In the RTL no flop of the link
  stage passes an unset value into a result. Those read before their first write (the selected track
  pTs, the pair sums and the best match of a linker lane that has none) are masked by a valid bit.
  The table primitives were compared with the one-assignment form of the cells only on a copy of the
  netlist without the link stages and pile-up weighting.
* The gate-level check has run only on the synthesized small-build top, before placement (README,
  section Results). The large build's joined netlist of ``make synth-parts`` has not been simulated
  at gate level. The replay of ``tb_ties`` and the replay from X have run only on netlists of
  earlier trees (Verification, section Gate-level results).
* ``dv/gate/x_cone.py`` counts a flop whose next value is X through a literal X on a cell input
  (``1'hx``) among the flops that are known for every value of their X leaves, with no merge
  cell. Such a cone has no leaves to set, and its one empty setting gives X. That X is the
  netlist's own and should be reported apart. We found this with a small hand-written netlist.
  The netlists of ``make synth`` read so far, the reduced link stage alone and in parts, have no
  literal at all.
* In the gate-level replay ``pslverr_o`` of a write is only checked to be 0 or 1. The model gives
  the expected error of a write only when the testbench applies it, so the dump has no value for
  it. Reads are checked against the model, with bit 0 of ``STATUS`` masked, and a counter read
  may return any value between the model's values at its setup and at its completion.
* After a core reset the scrubbers leave every word alone until it is written again, so a
  single-bit error in a word written before the reset is neither repaired nor counted until then.
  A second flip in that time makes it a double-bit error. The counting rule of the
  specification allows this, and the written bits that decide it cost one flop per word.
* Verilator applies an asynchronous reset on its edge. With some random initial states the reset
  net of the output register starts low, so ``out_valid_o`` and ``out_data_o`` keep their random
  values until the first clock edge of the power-on reset. The top-level testbench checks the idle
  outputs and watches for events from that edge on. In silicon the reset is level sensitive.
* ``JOBS`` caps the number of builds and tests that run at once, but not the compile jobs inside a
  build. The two top-level builds give ``-j 4`` on their own build lines and compile on four jobs
  at any ``JOBS``.
* Two ``make gate`` runs started together collide, because each first runs the model's test into
  the same ``build/ci/test`` folder, and by default they write the same ``GATE_DIR``. Runs side by
  side need their own ``GATE_DIR`` and must be started one after another.
* The object store of the test and mutant runners counts its copied and compiled objects by
  splitting its log on white space, so a build path with a space in it would be miscounted. GCC's
  precompiled headers are not the same byte for byte from one compile to the next, so a mutant
  row that misses the store on its header compiles every file that includes it again.
* The shared netlist reader of ``syn/parts_check.py``, ``dv/gate/run_gate.py`` and
  ``dv/gate/x_cone.py`` reads the whole small top in 16 s, where the readers it replaced took 8 s.
* ``make model-check`` compares the event processing of the model only through
  ``bpf_model_event_direct``. The clock-level path that hands the delivered rows to it is not
  compared with a second implementation. The links of tracks to clusters, muons and EM clusters
  are seen only through their effects, because the model does not return them, and the ``ecc``
  bit and trailer CRC of an event with lost ranks are not compared, because
  ``bpf_model_event_lost`` changes only the output ranks.
* ``tb_core_reset_pulses`` puts its ``bc0_i`` and ``ocr_i`` pulses only on clocks with ``rst_ni``
  low. Pulses in the two clocks after ``rst_ni`` rises, while the reset is still being released
  inside the block, are not tested. By the specification the reset is released two clocks after
  ``rst_ni`` rises and the inputs are ignored until then (Clocks and resets).
* ``dv/gate/x_cone.py`` traces X through cell instances and plain assignments only. A word-level
  netlist (``make gate-word-netlist``) keeps its registers, memories and case functions as always
  and function blocks, so the script stops on one with an error instead of tracing it.

Units not laid out
==================

The block has been laid out only unit by unit, and some units only at a reduced size (Layout
section of the microarchitecture). The pile-up weighting has no passing layout cut out alone,
though it passes inside the reduced region engine. Every unit that is too
large for a whole run has reduced-size parameters, and the table gives the runs we made, with the
cell count after ``make synth`` and what became of each. Detailed routing needs the most memory of
the flow: 6 to 12.7 GB for the layouts of 20,000 to 35,000 cells that passed, 13.7 GB for the
error controller's 44,219, 15.8 GB for the 31,771 of the track region slots, and 23.3 GB for the
52,901 of the reduced region engine, which passed with the machine to itself (README, section
table). The runs below could not finish beside the other work of the machine (24 GB). The
reduced link stage cut out alone passed on its third run, after two that were stopped in detailed
routing for memory (README, section Layout).

====================== ====== ============================================ ======= ==================================================
unit                   build  run (``PNR_PARAMS`` and utilization)         cells   what became of it
====================== ====== ============================================ ======= ==================================================
``bpf_pu_weight``      either ``LANES 2``                                  38,739  First run at 6 % stopped for time after clock tree
                                                                                   synthesis. Second run with ``PNR_PINS=dense`` at
                                                                                   35 % (die 128.7 µm) was 58.0 ps short of setup at
                                                                                   WC after the repair of global routing, at four
                                                                                   endpoints of ``scaled_pt_q``, and its detailed
                                                                                   routing reached 10.0 GB at 20 % of the first pass
                                                                                   and was stopped.
``bpf_object_stage``   small  ``JETS 4`` at 40 %                           59,214  Detailed routing killed for memory at 17.7 GB in
                                                                                   its second pass, 12,494 violations open. Resumed
                                                                                   at detailed routing, it stopped in pin access
                                                                                   without a result. This was the stage before the
                                                                                   taus and before its redesign. The redesigned
                                                                                   stage at ``JETS 2`` passes (README).
====================== ====== ============================================ ======= ==================================================

The link stage and the pile-up weighting cut out alone have over 11,000 ports each, so with the
pins of the default flow on M4 and M5 two tracks apart their dies are set by the ports, not by the
logic. ``PNR_PINS=dense`` of ``make pnr`` puts the pins on M4 and M6 and on M5 and M7, one track
apart, which fits 3.5 times as many on an edge. It routed ``bpf_pu_lane`` with every pin on
neighbouring tracks and no violation left (``make pnr PNR_TOP=bpf_pu_lane PNR_PINS=dense``, 3,138
cells, +181.9 ps setup at WC and +31.8 ps hold at BC), and the reduced link stage with its 11,000
pins (README, section Layout). The unit build ``link_stage_reduced`` simulates the link stage at twice the slot
counts of these runs (the microarchitecture's layout table), not at this size. The second runs of the link
stage and the pile-up weighting each stalled for over 18 minutes in the flow's metrics report after
the resizer, in OpenSTA's power report, and were rerun with ``SKIP_REPORT_METRICS=1`` on the make
command line. The first run of the pile-up weighting probably lost its time there as well.
``syn/config.mk`` sets ``SKIP_REPORT_METRICS`` to 1 by default, and ``SKIP_REPORT_METRICS=0`` on
the make command line brings the reports back. It skips only the flow's timing, design-rule, power
and area reports of each step and their metrics, and neither ``syn/pnr_check.py`` nor
``syn/pnr_report.tcl`` reads any of them.

The reduced pile-up weighting has only +70.0 ps of setup slack after synthesis, and was -58.0 ps
short after global routing, on a path from ``linked_i`` through the selection and the multiply
into ``scaled_pt_q`` that starts at a port with 30 % of the period taken by the port budget. In
the product this path starts at the link stage's handoff register, so a setup miss of this run
would not be a miss of the block, but a layout of the unit cut out alone cannot pass with it. The
reduced region engine holds the link stage and the pile-up weighting with that path inside it,
and passes with +271.9 ps of setup slack at WC.

The reduced runs leave out the width of the repeated parts. The ingress with two links does not
time the sixteen-link width of the event report and of the link counts. The regionizer with one
region does not time the other eight copies of the allocators and stores, or the fan-out of the
entry pipeline and the bank select to nine regions. The vertex finder with 8 bins scans 4 centres
in 2 steps instead of 16 in 8, so the step multiplexer is shallower than in the product, and the
product's worst synthesis path, from the scan step into a window sum, is not reproduced at full
depth. The global sorter with three regions merges through 2 of the 8 nodes with leaf queues 8
deep instead of 16, and leaves out the tree's four levels and the eight-stage leaf delay line.
The region sorter over 32 inputs has shorter selection and count paths than over 68. The
candidate buffer with 16 ranks has a read selection one level shallower than with 32.

Only the reduced region engine is simulated at its layout size (its own unit build), and the
link stage in it. The link stage's own reduced unit build has twice the slots of its layout run.
The other reduced runs are not simulated, and ``make equiv`` shows only that their
parameters leave the product unchanged at the defaults, with the registers of both sides started
equal. The reduced regionizer meets hold at BC
with +16.7 ps, below the 30 ps that hold repair aims for.

The whole candidate buffer (``make pnr PNR_TOP=bpf_cand_buffer``, 28,001 cells after the
synthesis step, its two banks of 32 words built from flops) was stopped at 70 % of the first
pass of detailed routing to keep memory for other runs. Its reduced run with 16 ranks passes.

The hadronic region slots (``make pnr PNR_TOP=bpf_region_slots PNR_PARAMS="CAP 24 LANES 4
WIDTH 50"``) were stopped for time twice in detailed routing at the default 40 % utilization,
the second time with 7,940, 2,249 and 2,091 violations left after its first three passes. The
third run, on the slots that no longer clear their bodies (14,814 cells after synthesis) and with
``CORE_UTILIZATION=25``, left 7,153 and 1,622 violations after its first two passes, then
converged to none and passes (README, section Layout).

The reduced ingress (``LINKS`` 2) was laid out before the protected RAM gained the compare that
holds a scrub read off a write of its word and a write-back off a live read of its word. The
event buffer, the output buffer and the framer were laid out again with it and pass.

The reduced vertex histogram has 23,723 cells after layout, more than we expected, because the
nine lanes' bin-mate match and partial sums stay whole at any bin count. It, the reduced global
sorter and the reduced region sorter were each killed once for lack of memory after global
routing and then resumed from there, which is why the README gives their results as resumed.

The large vertex finder was synthesized flat (``make synth SYNTH_TOP=bpf_vertex_finder
SYNTH_LIST=rtl/bpf_large.f SYNTH_PARAMS="BUILD 1"``) and has +352.0 ps of setup slack at WC. Its
worst path runs from the window scan's step counter (``scan_step_q``) through the bin select and
the three-bin add into ``window_sum_q``. An earlier run took 31 min on the shared machine, 22 min of it
in ABC, and the run with the clock uncertainty 12 min. The small build's finder (``make synth SYNTH_TOP=bpf_vertex_finder``) has +578.8 ps, with
its worst path from the histogram's first-row flag into a bin's running sum, and took 6 min.

The register block holds every crossing between ``pclk_i`` and ``clk_i``. Its large build is laid
out whole (README, section Layout), and that layout times the crossing bounds of the constraints
on extracted wires (``make pnr PNR_TOP=bpf_register_block PNR_LIST=rtl/bpf_large.f
PNR_PARAMS="BUILD 1"``, report ``7_pnr_crossings.txt``).

The large error controller was laid out whole as well (``make pnr PNR_TOP=bpf_error_ctrl
PNR_LIST=rtl/bpf_large.f PNR_PARAMS="BUILD 1"``). Its 37,830 cells after the flow's own synthesis
step became 44,219 after layout, 505 of them hold buffers, and detailed routing took 1 h 44 min
and 13.7 GB. The unit synthesis table gives 38,104 cells for the same unit (``make synth
SYNTH_TOP=bpf_error_ctrl``), and we have not traced the difference of 274 cells. It
passes with +508.0 ps of setup slack at WC, from the port ``clear_i`` into the link counters, and
+28.0 ps of hold slack at BC, which is below the 30 ps that hold repair aims for but meets the
check.

A unit laid out alone sees its neighbours only through the port delays of the constraints, 30 %
of the period each way. Paths that run through two units, such as the ``cfg_i`` path of
``bpf_ingress`` in the known weaknesses above, are not timed by any layout so far. The port delays
are measured from the clock pin of one of the unit's own flops, so the skew between that flop and
the flop at a port enters every port slack, in either direction.

The fast-corner libraries of the ASAP7 platform carry some arcs of the XOR, XNOR and half-adder
cells that the slow-corner ones lack (OpenSTA warning STA-1111 at every load), so the timing
through those arcs is less exact at one of the corners.
