============
Verification
============

The block is verified against one transaction-level reference model written in C from the
interface specification, called from SystemVerilog over DPI. The model and the top-level
testbench were written from the specification and the top-level ports alone. The hardest units
also have testbenches of their own, each with an independent sequential model of its rules
written in the testbench. Expected values always come from a model, never from the design. All
tests run in Verilator with assertions on, from random initial state (``+verilator+rand+reset+2``)
and with fixed seeds.

Reference model
===============

The model (``dv/model``) has a clock-level front end and an event-level back end. The front end
follows the timebase, every link lane and the link state machines clock by clock, because frame
acceptance depends on clocks. At each deadline it takes the verdicts and hands the delivered rows
of the event to the back end, which applies the regionizer, vertex, linking, pile-up and sorting
rules and builds every output word of both links. It also predicts the clock of word 0 and keeps
side information for the invariant checks: the region and slot of every input object's core copy
or its truncation, and the charged share and neutral of every cluster. The readings the model had
to choose where the text was open are listed in ``dv/model/NOTES.md`` and have since been written
into the specification.

The model does not inject memory errors. Memory protection is covered by the unit tests of the
event buffer, the candidate buffer and the output buffer, which flip stored bits through the RAM
model.

``make weights`` runs the model's fixed-point weight path on 144,000 neutrals in 4,000 generated
regions, with medians placed close to the neutrals' alpha for most of them and inverse RMS over
its whole range, and compares each weight with ``erf(t / sqrt(2))`` evaluated in double
precision with NumPy. The bound is 1/256.

Top-level testbench
===================

The testbench (``dv/tb``) drives the ports of ``bpf_top`` with a PHY model per link, a timing
driver for ``bc0_i`` and ``ocr_i``, and an APB driver on its own clock. The toy event generator
(``dv/gen``) makes hard-scatter jets and Poisson pile-up vertices spread in z at fixed seeds,
with directed modes for edges, the phi seam, full regions, ties and neutrals near the median. The
PHY model builds frames with the CRC computed in the testbench and applies skew, bubbles and
injected errors. The scoreboard feeds every clock's link inputs to the model and compares every
output word of every event, and the clock of word 0, with the model. It also checks the object
accounting and energy invariants from the model's side information, that each trailer carries its
own event's tag, and it measures the latency of every event from ``W(k) - 1``.

Tests
=====

===================== =====================================================================
folder                what the tests check
===================== =====================================================================
dv/unit/common        SECDED with every single and double error, CRC-32 against a bitwise C
                      reference, the RAM model, the pulse synchronizer
dv/unit/timebase      strobes and tags, bc0 early, late, missing and misplaced, skips, resync,
                      ocr, reset in mid-traffic, the orbit number after a late bc0 with and
                      without ocr and at half an orbit
dv/unit/ingress       skew 0 to 8, bubbles, late frames, CRC, ID and link ID errors, bad control
                      words, link down, the link state machine, masks, ECC flips and scrubbing
dv/unit/regionizer    edges, corners and the seam, evictions, back-to-back overflow, accounting
dv/unit/vertex        histogram, window ties, floor and fraction, cuts, saturation, no tracks
dv/unit/link_stage    linking, identities, residuals, ties by input position, the clamp and the
                      three-link chain, the energy invariant
dv/unit/pu_weight     the fixed-point weighting against a C implementation and double precision
dv/unit/region_sorter sort order and ties, the candidate buffer with ECC flips and scrubbing
dv/unit/engine        a whole region engine against the model
dv/unit/global_sorter merge order and ties, all ranks in one region, fixed merge time, ECC
dv/unit/framer        output timing, words and trailer CRC, output buffer ECC and scrubbing
dv/unit/error_ctrl    error word bits, counters, saturation, clear against increment
dv/unit/regs          register map, PSLVERR, commit and epoch, each reset alone, first access
dv/unit/model         the reference model's self-test on hand-worked cases
dv/formal             the formal harnesses under random stimulus, properties as assertions
dv/tb                 top-level tests on the small build and a smoke test on the large build
===================== =====================================================================

Formal proofs
=============

Where a fault would show only under a rare order of events, we prove the property with
SymbiYosys instead of waiting for a test to hit it. Each harness in ``dv/formal`` instantiates
one unit at a small size and models its surroundings: a producer that keeps to its credit, a
requester on another clock, or streams that are sorted by construction. The harness keeps its own
reference state, such as a queue, a count of words or a run of verdicts, and states the
properties against it. ``make formal`` runs every proof, two at a time, and prints one line per
proof. Any result other than a pass fails the target, so a failed, undecided, errored or
timed-out proof (400 s each) is never counted as a pass. A proof listed in
``dv/formal/known_failures.txt`` would be reported as ``XFAIL`` without failing the target, the
way ``dv/known_failures.txt`` works for tests. The list is empty.

Yosys reads the harnesses with ``read_slang`` and accepts only a clocked assertion of one
expression, so every property is written that way for the proof and again as a concurrent SVA
property with ``|->`` or ``|=>`` for Verilator. Note that ``read_slang`` drops a concurrent
assertion with an implication without a message. The units are read with ``SYNTHESIS`` defined,
so their own assertions are not part of the proofs. The first step of every proof is in reset,
and reset can be asserted again at any later step.

The proofs below were run with ``make formal``. In the last run the whole target took 131 s on
two cores of a shared machine, and the slowest proof, the merge node, took 109 s. Under heavier
load the merge node has taken up to 198 s.

================== ================================================== ========================
harness            unit and size                                      method
================== ================================================== ========================
merge_fifo         ``bpf_merge_fifo``, 3-bit words, ``DEPTH`` 4       abc pdr, unbounded
merge_node         ``bpf_merge_node``, 3-bit keys, queues and limits  abc pdr, unbounded
                   of 2, window of 4 clocks, no output credit
link_fsm           ``bpf_link_fsm``, 8-bit targets                    k-induction, depth 6
pulse_sync         ``bpf_pulse_sync`` between two random clocks       abc pdr, unbounded
core_read_bridge   ``bpf_core_read_bridge`` between random APB and    abc pdr, unbounded
                   core clocks
region_slots       ``bpf_region_slots``, 4 slots, 2 lanes, events of  abc pdr, unbounded
                   up to 6 rows
cfg_ctrl           ``bpf_cfg_ctrl``, one clock, APB reset as a        bounded model check,
                   withdrawn request                                  depth 40
================== ================================================== ========================

The properties are these.

* merge_fifo: the head always equals the head of a reference queue, so words leave in order and
  none is lost or duplicated, and an empty queue shows zero. Every pop of a word is reported once
  and no other. No push finds the queue full while the producer keeps to its credit of one word
  per place, restarted by the flush.
* merge_node: each output pair is ordered, pairs descend within a window, no word is invented,
  the marked word is output at most once, and by the end of the window every word, the marked
  one included, has been output.
* link_fsm: transitions are legal, the link goes down when the PHY drops it and back to hunting
  on a resynchronization, it becomes active only after as many consecutive good verdicts as the
  qualification count asks, lock loss is flagged exactly when the run of bad verdicts reaches
  the error limit, active is left for hunting only by a lock loss or a resynchronization, and
  the look-ahead state equals the state two clocks later.
* pulse_sync: no pulse is invented, none is lost while source pulses are at least three
  destination clocks apart, and each pulse comes out by the third destination clock.
* core_read_bridge: each request makes exactly one register read at the held address, the
  acknowledge carries the data of that read, it rises within 7 core clocks of the request when
  a register read takes up to 3, and it falls within 3 core clocks of the request falling.
* region_slots: core copies kept plus core copies truncated equal the core copies that arrived,
  and halo copies kept plus dropped equal the halo copies that arrived. No core copy is
  truncated while a halo copy is stored, halo copies are dropped only from a full store, and
  core copies fill from slot 0 and halo copies from the top with no gap.
* cfg_ctrl: every commit request writes the inactive bank at most once, the acknowledge rises
  only after that write and with the requested set in the inactive bank, a write only ever
  carries the set of the latest request, the active bank is never written, the epoch flips only
  with a written bank pending, and no write comes within 640 clocks of a flip or while the reset
  notice is raised.

Every word of the merge node harness carries a marker bit, and at most one word of an event is
marked. The proof lets the mark sit on any word, so the marked word shows that each word is output
exactly once, and the count shows that nothing else comes out. The streams of both inputs are
whole in their queues before the window opens, as for the leaves of the global sorter.

The link state machine needs four invariants on its own counter to close the induction: the
counter equals the run of good verdicts while qualifying and the run of bad verdicts while
active, the run is empty while hunting, and the counter never reaches 255. They are proved with
the rest.

The cfg_ctrl check is bounded. Its depth of 40 clocks covers the reset notice and one commit up
to its flip, which a cover run (``cfg_ctrl_cover``) reaches at clock 19, but not the end of the
640-clock flip guard. A second commit is covered only by the random test. The requester stands in
for the APB side on the core clock, holds its shadow set while it requests and, after
withdrawing a request, waits 8 clocks before the next one.

Two clocks are modelled by making both from the harness clock with random enables, so either
clock can run faster, slower or stall for any time. Metastability is not modelled, so a
synchronizer flop always settles to the value at its input. The bounds of the pulse synchronizer
are tight, because the proof fails with a spacing of two destination clocks or a latency bound of
two, and the acknowledge bound of the read bridge fails at six.

Each harness also runs in Verilator under random stimulus from ``dv/formal/bpf_formal_tb.sv``,
with its properties as concurrent assertions (``dv/formal/tests.txt``, picked up by
``make test``). Every harness runs once without and once with random resets, and a run fails if
no property applied. The units' own assertions are active in these runs.

Not proved
----------

* The merge node with its real queue depth of 4 or more, with output credits and back pressure,
  and with a stream that arrives while the window is open. The whole global sorter is not proved.
* The merge queue with a ``LIMIT`` stream and pops of an empty queue.
* The commit copy of ``bpf_cfg_ctrl`` beyond 40 clocks, with the APB side on its own clock, or
  with a new commit sooner than 8 clocks after a withdrawn one. The control pulses and the
  clearing of the reset notice are not checked. Separate resets of the two clock domains are not proved anywhere, and
  the read bridge proof uses one reset for both clocks.
* Payload order in the region slots, which store is read by ``show_i`` while the other is written,
  and the full capacity of 32 slots.

Mutants
=======

``dv/mutants/mutants.tsv`` holds 30 deliberate test bugs, drawn once with ``shuf`` by
``scripts/mutants.py draw`` over the RTL of the units, half on lines that the script classes as
control logic, each with a fault from a fixed list of operators. Each row names the test that
should catch it. ``make mutants`` applies every row to a copy of the tree and runs its test. A
build error or a wall-clock time-out is not a kill, and the testbench's own cycle watchdog is.
