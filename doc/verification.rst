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
                      reference, the RAM model, the RAM wrapper's macro tiling against models
                      of the register-file macros, the pulse synchronizer
dv/unit/timebase      strobes and tags, bc0 early, late, missing and misplaced, skips, resync,
                      ocr, reset in mid-traffic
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
dv/tb                 top-level tests on the small build and a smoke test on the large build
===================== =====================================================================

Mutants
=======

``dv/mutants/mutants.tsv`` holds 30 deliberate test bugs, drawn once with ``shuf`` by
``scripts/mutants.py draw`` over the RTL of the units, half on lines that the script classes as
control logic, each with a fault from a fixed list of operators. Each row names the test that
should catch it. ``make mutants`` applies every row to a copy of the tree and runs its test. A
build error or a wall-clock time-out is not a kill, and the testbench's own cycle watchdog is.
