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
dv/tb                 top-level tests on the small build and a smoke test on the large build
===================== =====================================================================

Recovery and load tests
-----------------------

The recovery tests check, on the small build, that output is realigned within one orbit (594
slots) after a link or the timebase recovers. Each one also works out the link error bits of every
event from what the source sent, with its own copy of the link state rules, and compares the
error word with them. An event whose error word is zero apart from the overflow bits must then
match the model in every word. The recovery figure of a link is the number of slot starts from the
clock on which ``link_up_i`` rises (or the first good frame after a slip) up to and including the
first event that delivers the link's words bit-exact.

===================== ===================================================================
test                  case and checks
===================== ===================================================================
tb_recover_link_down  Link 1 (track) is down for seven slots and link 3 (hadronic) for three,
                      in mid-orbit, with ``QUAL_COUNT`` 4. Checks ``LINK_STATE`` while down
                      and while qualifying, the lock-lost counters and the recovery figures.
tb_recover_qual_max   The same with ``QUAL_COUNT`` 255, the largest value.
tb_recover_bx_slip    The crossing ID of link 0 is one ahead for ``ERR_LIMIT`` + 4 events. The
                      first ``ERR_LIMIT`` of them are flagged id and the rest missing, the link
                      is ``HUNTING`` with one lock loss, and it is delivered again after
                      ``QUAL_COUNT`` good frames.
tb_recover_orbit_slip The same with the orbit ID of link 3.
tb_crc_midframe       One payload bit of word 31 is flipped in one frame each of link 0, link 3
                      and the muon link. Only those events are flagged, with crc on that link.
tb_event_timeout      One frame each of links 1, 2 and the muon link has its trailer on the
                      deadline ``W(k)``. Only those events are flagged, with missing on that
                      link.
tb_resync_ctrl        ``CTRL.RESYNC`` is written in mid-orbit and performed at the next bc0.
                      The last old-phase slot loses every link, the new phase requalifies, and
                      the resync bit, the counters and the first bit-exact event are checked.
tb_resync_bc0_error   The same after a misplaced bc0, which also sets the bc0 bit of the next
                      event.
tb_bc0_late           The bc0 of the second orbit is three clocks late. The orbit ID in the
                      trailers of every event is checked against the model and against the
                      source's own count of bc0 pulses.
tb_bc0_late_ocr       The same with an ``ocr_i`` pulse between the missed orbit start and the
                      late bc0.
tb_bc0_late_far       The same with the bc0 19,601 clocks late, the latest that still counts
                      as the late bc0 of its orbit, so about 300 old-phase slots carry the
                      orbit ID of the missed orbit start.
tb_load_hadronic      Three events in four carry 24 hadronic clusters in the core of every
                      region, 72 over links 2 and 3, and a track on every word of links 0
                      and 1. Every event must be bit-exact.
===================== ===================================================================

The recovery figures below were measured with ``make test TEST_FILTER='tb_re*'``. Each one is the
number of slots against the target of 594. With ``QUAL_COUNT`` at 4 a link is delivered again in
the fifth slot, and at 255 in the 256th, so even the largest qualification count stays well within
one orbit.

===================== ========================================== =======
test                  recovery                                   slots
===================== ========================================== =======
tb_recover_link_down  link 1 (track), ``QUAL_COUNT`` 4           5
tb_recover_link_down  link 3 (hadronic), ``QUAL_COUNT`` 4        5
tb_recover_qual_max   links 1 and 3, ``QUAL_COUNT`` 255          256
tb_recover_bx_slip    link 0 after the crossing ID slip          5
tb_recover_orbit_slip link 3 after the orbit ID slip             5
tb_resync_ctrl        all links after ``CTRL.RESYNC``            5
tb_resync_bc0_error   all links after the misplaced bc0          5
===================== ========================================== =======

Mutants
=======

``dv/mutants/mutants.tsv`` holds 30 deliberate test bugs, drawn once with ``shuf`` by
``scripts/mutants.py draw`` over the RTL of the units, half on lines that the script classes as
control logic, each with a fault from a fixed list of operators. Each row names the test that
should catch it. ``make mutants`` applies every row to a copy of the tree and runs its test. A
build error or a wall-clock time-out is not a kill, and the testbench's own cycle watchdog is.
