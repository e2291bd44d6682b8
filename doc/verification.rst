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

The model also takes the testbench's list of memory errors. Each entry flips one bit of one
stored word of an event buffer, a candidate buffer bank or an output buffer on a given clock. The
model works out from the flip windows of the microarchitecture document which event's data the
flip lands on, and predicts the corrected or dropped words, the ``ecc`` bit, the late error bits
of the trailers and the six memory counters. A flip whose effect the specification leaves open
(for example a double-bit error in a link that is not delivered) counts as a situation outside the
specification, which fails the test. The unit tests of the three buffers also flip stored bits
through the RAM model.

``make weights`` checks the model's pile-up arithmetic with NumPy in two parts. First it builds
the inverse tables T and K from their formulas, compares them with the model's, and checks that no
entry lies within 10^-6 of its rounding step. It then computes the term of step 2 for every ``p``
from 0 to 4095 and every ``d`` from 16 to 8403 and compares it with the model's term and with
``P2 / d x 2^31`` in double precision. The relative error must stay within 3 x 10^-4, and the
mantissas must stay in their ranges (``R`` 4096 to 8191, ``V`` 8193 to 16383). Second it runs
the model's whole weight path on 144,000 neutrals in 4,000 generated regions, with medians placed
close to the neutrals' alpha for most of them and inverse RMS over its whole register range, and
compares each weight with ``erf(t / sqrt(2))`` evaluated in double precision. The bound is 1/256.
At its default seed ``make weights`` measured a worst term error of 2.74 x 10^-4 (at
``p = 725``, ``d = 253``) and a worst weight error of 0.00241.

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

Memory errors at the top level
------------------------------

The testbench flips stored bits through the ``flip_bit`` function of each ``bpf_ecc_ram``
instance, half a clock after the rising edge of the planned clock, and gives the same list to the
model before the deadline of the event. The calls are compiled only when the testbench is built
with ``+define+BPF_TB_FLIP``. The event of a source slot has the sequence number of the slot,
because these tests schedule every slot from the first bc0 without a skip. Each test compares
every output word of every event with the model, checks the ``ecc`` and late error bits of every
event against the slots it touched, and reads the six memory counters over APB once they have
settled. The bits, links and regions are drawn from the seed. Both bits of a double-bit error
are flipped on one clock, because the scrubber may read the word between two clocks, correct the
first flip and write it back over the second. The candidate flips go to the region with the most
candidates, found by running the model on the source payload, because a null rank may never be
read.

============================ ================================================== =====================
test                         flips                                              counters read
============================ ================================================== =====================
tb_mem_single                one bit of an object of a track or hadronic link   EB, CB and OB
                             at ``W``, one bit of rank 0 of a region's          corrected 1 each,
                             candidate buffer at ``W + 277``, one bit of an     uncorrectable 0
                             output word of pairs 0 to 4 at ``W + 396``, each
                             in its own event
tb_mem_double                two bits in each of two objects of one event       EB and CB
                             (links 0 and 2, at ``W`` and ``W + 1``), in ranks  uncorrectable 1,
                             0 and 3 of one region in a second event (at        OB uncorrectable 3
                             ``W + 277`` and ``W + 284``), in one output word
                             per link in a third event (at ``W + 360`` and
                             ``W + 396``) and in one word of link 1 in a fourth
tb_mem_scrub                 one bit of a random row of the muon link's event   EB corrected 1
                             buffer, while the link is down from slot 20 until
                             129 slots after the flip
tb_mem_banks                 one bit in each bank at one address of a region's  CB corrected 4
                             candidate buffer on one clock, in two events
============================ ================================================== =====================

``tb_mem_single_seed22``, ``tb_mem_double_seed27`` and ``tb_mem_banks_seed28`` run the same
tests with other seeds. In ``tb_mem_double`` the touched events must carry the ``ecc`` bit (event
and candidate buffers) or the late error bit of the touched link (output buffer), the lost
candidate must leave a null rank with candidates after it, and the touched output words must be
sent as nulls. Every other event must be bit-exact with no memory bit set.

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
dv/tb                 top-level tests on the small build and a smoke test on the large build
===================== =====================================================================

Mutants
=======

``dv/mutants/mutants.tsv`` holds 30 deliberate test bugs, drawn once with ``shuf`` by
``scripts/mutants.py draw`` over the RTL of the units, half on lines that the script classes as
control logic, each with a fault from a fixed list of operators. Each row names the test that
should catch it. ``make mutants`` applies every row to a copy of the tree and runs its test. A
build error or a wall-clock time-out is not a kill, and the testbench's own cycle watchdog is.
