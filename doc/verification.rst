============
Verification
============

The block is verified against one transaction-level reference model written in C from the interface
specification, called from SystemVerilog over DPI. The hardest units also have testbenches of their
own, each with an independent sequential model of its rules written in the testbench. Expected
values always come from a model, never from the design. All tests run in Verilator with assertions
on, from random initial state (``+verilator+rand+reset+2``) and with fixed seeds.

Reference model
===============

The model (``dv/model``) has a clock-level front end and an event-level back end. The front end
follows the timebase, every link lane and the link state machines clock by clock, because frame
acceptance depends on clocks. At each deadline it takes the verdicts and hands the delivered rows
of the event to the back end, which applies the regionizer, vertex, linking, pile-up and sorting
rules and builds every output word of links 0 and 1, then computes the event objects of link 2
from its own 128 ranks. It also predicts the clock of word 0 and keeps
side information for the invariant checks: the region and slot of every input object's core copy
or its truncation, and the charged share and neutral of every cluster. The readings the model had
to choose where the text was open are listed in ``dv/model/NOTES.md`` and have since been written
into the specification.

The model also takes the testbench's list of memory errors. Each entry flips one bit of one
stored word of an event buffer, a candidate buffer bank or an output buffer on a given clock. The
model works out from the flip windows of the microarchitecture document which event's data the
flip lands on, and predicts the corrected or dropped words, the ``ecc`` bit, the late error bits
of the trailers and the six memory counters. A flip whose effect the specification leaves open
(for example one outside the flip windows, or three bits in one word) counts as a situation outside
the specification, which fails the test. The unit tests of the protected RAM and the three buffers
also flip stored bits through the RAM model.

``make weights`` checks the model's pile-up arithmetic with NumPy in two parts. First it builds
the inverse tables T and K from their formulas, compares them with the model's, and checks that no
entry lies within 10^-6 of its rounding step. It then computes the term of step 2 for every ``p``
from 0 to 4095 and every ``d`` from 16 to 8403 and compares it with the model's term and with
``P2 / d x 2^31`` in double precision. The relative error must stay within 3 x 10^-4, and the
mantissas must stay in their ranges (``R`` 4096 to 8191, ``M`` 8192 to 16382, ``V`` 8193 to
16383). Second it runs the model's whole weight path on 144,000 neutrals in 4,000 generated
regions, with medians placed close to the neutrals' alpha for most of them and inverse RMS over
its whole register range, and compares each weight with ``erf(t / sqrt(2))`` evaluated in double
precision. The bound is 1/256. At its default seed ``make weights`` measured a worst term error
of 2.74 x 10^-4 (at ``p = 725``, ``d = 253``) and a worst weight error of 0.00241, with ``R`` from
4096 to 8190, ``M`` from 8192 to 16382 and ``V`` from 8193 to 16383.

``make model-check`` compares the model's event processing with a second implementation of the
rules in Python (``dv/py/check_events.py``). We wrote it from the sections Object formats, Event
processing and Output frames of the interface specification and the model's header, without
reading the model's functions. Both sides get the same events through
``bpf_model_event_direct``, 500 per build at the default seed. They come from every mode of the
generator in turn, from empty events and from our own random objects, which sit on the core and
halo edges of the regions, at the phi seam and outside -720 to 719, share pT values and distances,
and crowd one region past its capacity. In the small build some events also carry words on links
that the build does not have, which must be ignored. The shadow registers keep their reset values
for the first third of the events and then take random values every 8 events, link limits above
30 included.

For every event the check compares the region and store slot of each object, the truncations,
halo drops and stored objects of each region and kind, the number of ranked candidates per
region, the charged share and neutral of every stored cluster, the vertex with ``SW`` and ``SZ``,
and all 132 output words with the trailers and their CRC. In about 40 % of the events it also marks
random ranks as lost and compares the output ranks of ``bpf_model_event_lost``. The pile-up weight
is worked out bit for bit from steps 2 to 6 with the tables built from their formulas, so the
exact integer weight is checked here and its distance from double precision by ``make weights``.
The script counts 50 cases of the rules, such as a halo eviction, a tie of distances, a saturated
weight, a lost word placed in the first 128, a tau with a neutral pion and a tau pT tie, and fails
when a run never reaches one of them.
Every difference fails the check unless it matches the script's list of known model differences,
which is empty.

Some rules are checked only in part. The links of tracks to clusters, muons and EM clusters are
seen through their effects (charged shares, candidate identities and photons), because the model
does not return them. The check drives only the event-level entry, so the front end, the memory
errors other than lost ranks and the registers are not covered by it. ``bpf_model_event_lost``
leaves the error word and the trailers as they were without the loss, so the ``ecc`` bit and the
trailer CRC of such an event are not compared.

The objects of link 2 are compared word by word, the tau words and the tau fields of word 1
included, and a difference names the word and its fields. Every eighth generated event comes from
a generator rich in taus (a jet seeded by a charged hadron with one or three charged hadrons and
photons in its signal cone). The tau registers take random values with the other shadow
registers, ``TAU_SIGNAL_DR2`` above 8403 among them. Exact tau edges rarely come out of the whole
chain, so 29 directed tau cases in each build run under a register set in which every input object
becomes a candidate of its own pT (the pile-up weight forced to 1, and links only between objects
on the same spot). Each case must reach its situation, for example the nine-taus case its overflow
flag. The same rank lists, with and without null ranks, and 2,000 random lists rich in taus go
straight into ``bpf_model_objects_from_ranks`` and are compared in all 26 words. The clocked run
commits the four tau registers, checks that writes after the copy do not reach the next orbit,
and reads ``TAU_OVERFLOW``.

At the default seed ``make model-check`` compared 1,000 events with 169,854
objects and 3,667 taus and found no difference. Over all its frames it saw 6,890 taus of one prong,
1,681 with a neutral pion and 2,002 of three prongs, and 432 frames with the tau overflow flag.
Before the taus were added, runs of the script at seeds 8 to 12 with 2,000 events per build
(20,000 events, 4.3 million objects) found none either. To show that the check can fail, we ran it against four
copies of the model outside the tree, each with one rule changed: the upper edge of the extended
eta range of row 1 taken as inclusive, the link limits clamped at 31, the neighbour bound lowered
to ``dr2 <= 8401`` and the sort pT of a lost rank 0 set to 65534. It failed on every copy, in 251,
110, 2 and 52 of the 1,000 events. For the taus we changed one rule at a time in the script's own
copy (the signal cone edge taken as exclusive, the isolation bound, the two thresholds, the tie
order, no overflow, no lepton veto, the pi0 bound off by one, the charge bit inverted, a pT that
wraps instead of saturating and the wrong bank), and each of the 11 changes was found, both as a
difference from the model and as a directed case that missed its situation. Eleven copies of the
model with one tau rule or register changed each failed the model's self-test.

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
first flip and write it back over the second. The candidate flips of most tests go to the region
with the most candidates, found by running the model on the source payload, so that the flipped
word reaches the output. Flips below a null rank are made on purpose by ``tb_mem_below_null``.

The events that take these candidate flips come from the generator's busy-regions mode
(``GEN_BUSY_REGIONS``). It puts ten tracks at the vertex into the core of every region ahead of a
physics event, with pT from 2000 up in steps of 40 and each region 4 above the one before.
Physics objects rarely reach that pT, so every region ranks these tracks near its top, and in the
output any two of them from one region have a track of another region between them, which
``tb_mem_middle`` needs. Generated physics alone left some seeds without a region of 8
candidates.

The event buffer window of a row opens once the lane's last write of the row has landed, two
clocks after the word was on the pins, and never before ``W``. The PHY model keeps the clock of
every payload word of the frame it sent last, so the testbench computes each row's window and
fails a plan that flips before it. ``tb_mem_late_row`` flips a row stored on the edge of ``W``
itself, the latest that a delivered row can be stored.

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
tb_mem_middle                two bits of a rank in the middle of a region's     CB uncorrectable 1
                             list at ``W + 280``, at the first rank that has a
                             candidate of another region between it and the
                             rank above it in the error-free output
tb_mem_below_null            two bits of a rank below a null, in the region     CB corrected 1,
                             with the fewest candidates, at ``W + 277`` to      uncorrectable 1
                             ``W + 284``, and one bit of such a rank in a
                             second event
tb_mem_unread                two bits of an object of link 0 while it           EB corrected 1,
                             qualifies (slot 2), of an object of a masked       all others 0
                             link, and of row 62 or 63 of two links, one bit
                             of row 62 or 63, and one bit of an object of
                             link 0 once it is delivered
tb_large_mem_unplaced        two bits of a candidate that is sorted below       CB uncorrectable 1
                             output rank 127, in the first full-load event of
                             the large build from slot 10 on that has one
tb_mem_masked                one bit of a random row of a link on the first     EB corrected 1,
                             verdict after its mask takes effect (slot 594),    all others 0
                             in the frame the link delivered two slots before,
                             while the link sends nothing, and one bit of a
                             delivered link in slot 12
tb_mem_abandoned             one bit of a row written by an abandoned frame     EB corrected 1,
                             (short frame, bad control word or a second         all others 0
                             header, drawn from the seed) and one bit of a row
                             it left unwritten, at ``W`` or ``W + 1``, and one
                             bit of a delivered link in slot 12
tb_mem_rejected              one bit of a random row of a frame with a crc or   EB corrected 1,
                             id verdict, one bit of a frame of a link still     all others 0
                             qualifying (slot 2), and one bit of a delivered
                             link in slot 12
tb_mem_late_row              one bit of row 61 of a link whose frames all       EB corrected 1,
                             start 8 clocks late, at ``W``, the first clock of  EB uncorrectable 1
                             the row's window, and two bits of it in another
                             event
============================ ================================================== =====================

``tb_mem_single_seed22``, ``tb_mem_double_seed27``, ``tb_mem_banks_seed28`` and
``tb_mem_middle_seed36`` run the same tests with other seeds, and so do the seeds 1010, 1011 and
1020 of the seed batch (section Seeds), which had no region of 8 candidates before the busy-regions
mode. In ``tb_mem_double`` the touched events must carry the ``ecc`` bit (event and candidate
buffers) or the late error bit of the touched link (output buffer), the lost candidate must leave a
null rank with candidates after it, and the touched output words must be sent as nulls. In
``tb_mem_middle`` the null must directly follow the rank above the lost word, because the lost word
is sorted with that rank's pT. Every other event must be bit-exact with no memory bit set.

The interface specification has every rank of every region read for every event, so a flip in
a rank below a null or below output rank 127 counts like any other, and a double-bit error there
sets the ``ecc`` bit while the output ranks stay those of the error-free event.
``tb_mem_below_null`` and ``tb_large_mem_unplaced`` check that the touched event's ranks and error
word equal a model run on the source payload without flips, with only the ``ecc`` bit added. The
release reads only the buffers of delivered links, and rows 62 and 63 of an event buffer are
never written, so ``tb_mem_unread`` expects no ``ecc`` bit and no count from any of its flips but
the last. ``tb_mem_below_null_seed38``, ``tb_mem_unread_seed40`` and
``tb_large_mem_unplaced_seed44`` run these tests with other seeds. The large testbench is now
built with ``+define+BPF_TB_FLIP`` as well, for ``tb_large_mem_unplaced``, which uses full-load
events because they rank more than 128 candidates.

A single-bit error in an event buffer counts only while its half holds a delivered frame, so
``tb_mem_masked``, ``tb_mem_abandoned`` and ``tb_mem_rejected`` expect no count from the words
they flip, and one from a control flip on a delivered link. The abandoned or rejected frame's own
header ends the delivered half, and its event must carry the missing, crc or id bit of its link
alone. The masked link sends nothing from slot 594 on, so in ``tb_mem_masked`` only the masked
verdict ends the half. ``tb_mem_abandoned`` and ``tb_mem_rejected`` leave the faulted link
silent for 130 slots, and ``tb_mem_masked`` leaves the masked link silent for 150 slots. All three
read the counters at least 130 slots after the last flip, so the scrubber has had the 128 slots
that the specification gives it to reach every word, and a count it should not make would show.
Over that time every event must be present with the link bits that the silence sets, which are
none for the masked link. The mask is committed at ``first_bc0 + 2000`` and takes effect at the
second orbit start, so ``tb_mem_masked`` runs for about one and a quarter orbits of mostly empty
events. ``tb_mem_late_row`` holds every frame of one link at 8 clocks of skew without bubbles,
so row 61 arrives at ``W - 2``. Its flips land on ``W``, and the test fails unless all three hit
a row stored on the edge of ``W``. The single flip must count and the double flip must drop the
word, so a write landing after the flip would show. ``tb_mem_abandoned_seed49`` and
``tb_mem_rejected_seed51`` draw other faults and links.

Row 61 of such a frame is stored by the edge of ``W``, not on the edge after it. In a run of
``tb_mem_late_row`` (seed 52) with the flips at ``W + 0`` while the model still took a write on
``t + 3``, the model reported all three flips as landing before the write, but the block's
``EB_CORRECTED`` and ``EB_UNCORRECTABLE`` of 1, its ``ecc`` bit and every output word were those
of flips that land on the stored word. The test passed with its flips at ``W + 1`` as well.
Every small-build memory test of the table passed at the 20 seeds 1001 to 1020, with the
simulator's random initial state drawn from the same seed (220 runs on one build of
``tb_small``). These were one-off runs of the simulation binary with the arguments of
``scripts/run_tests.py`` (section Seeds), and only the seeds listed there stayed as tests.

The model self-test works the placement of lost words by hand on one event with six photons in
three regions. It loses a rank 0, a rank in the middle of a list, the null word just below a
region's last candidate, rank 0 and 1 of one region together, and words below a null, which
leave the output unchanged.
It also runs empty events with flips in null ranks, in a link that is not delivered and in
rows 62 and 63, and checks the ``ecc`` bit and the four event and candidate buffer counters.
A clock-level case follows the delivered halves over one orbit. In it a delivered word counts, and
so does a late row 61 flipped at ``W``. A silent link's word counts through the scrubber. The words
of an abandoned and of a rejected frame do not count, and neither does a masked link's word flipped
on its first masked verdict, so ``EB_CORRECTED`` ends at 3. Two more runs of it expect one
ambiguity each, for row 61 of a frame whose trailer misses the deadline, flipped at ``W`` before
its write lands, and for a header of the silent link less than 128 slots after its counted flip.

Tests
=====

===================== =====================================================================
folder                what the tests check
===================== =====================================================================
dv/unit/common        SECDED with every single and double error, CRC-32 against a bitwise C
                      reference, the RAM model, the RAM wrapper's macro tiling against
                      models of the register-file macros, the protected RAM against a model
                      of the counting rule (two RAMs on shared controls, random flips,
                      scrub races with live writes, write-backs held off by write bursts, a
                      reset in mid-traffic, no write-back of a word not written since the
                      reset), reads and writes of one word on one clock (live and scrub
                      reads against live writes and write-backs, at read latencies 2 and
                      3), the scrub address, and the event buffer's scrub counting against
                      its delivered halves and the lane's writes
dv/unit/timebase      strobes and tags, bc0 early, late, missing and misplaced, skips, resync,
                      ocr, reset in mid-traffic, the orbit number after a late bc0 with and
                      without ocr and at half an orbit
dv/unit/ingress       skew 0 to 8, bubbles, late frames, CRC, ID and link ID errors, bad control
                      words, link down, the link state machine, masks, ECC flips and scrubbing,
                      a cut frame alone in its buffer slot, flips that must not count (masked
                      links, abandoned and rejected frames) and one that must (a silent slot)
dv/unit/regionizer    edges, corners and the seam, evictions, back-to-back overflow, accounting,
                      and the membership of one lane over every edge, both builds
dv/unit/vertex        histogram, window ties (within and across scan steps), floor and fraction,
                      cuts, saturation, no tracks
dv/unit/link_stage    linking, identities, residuals, ties by input position, the clamp and the
                      three-link chain, the energy invariant, also at the layout's reduced size,
                      and the linker's results held between their group strobes
dv/unit/pu_weight     the fixed-point weighting against a C implementation and double precision
dv/unit/region_sorter sort order and ties, the candidate buffer with ECC flips and scrubbing
dv/unit/engine        a whole region engine against the model, also at the layout's reduced size
dv/unit/global_sorter merge order and ties, all ranks in one region, fixed merge time, ECC
                      with a correction in every word of an event
dv/unit/framer        output timing, words and trailer CRC, output buffer ECC and scrubbing,
                      and link 2 from a random objects bank with its null words, ctrl bits,
                      trailer fields and CRC
dv/unit/error_ctrl    error word bits, counters, saturation, clear against increment, and
                      ``JET_OVERFLOW`` and ``TAU_OVERFLOW`` counted on the clock of ``EVENTS``,
                      each flag alone and both in one event
dv/unit/met           the energy sums and CORDIC against the model's missing transverse energy,
                      bit for bit: random events back to back and with bubbles, the axes and one
                      unit either side of every quadrant edge, the zero vector, near-zero sums,
                      128 candidates at pT 65535 and the cancelling case of 126 candidates
dv/unit/objects       the jet finder against the model's one-pass jets and signal-cone sums at
                      two candidates per clock: random streams, seeds on every clock,
                      back-to-back events, clusters, the cone edges, the seam, a new tau signal
                      cone on every event, candidates on the signal cone's edge and one unit
                      outside it, four and five charged hadrons, leptons, and core resets in
                      mid-event, and the jet and signal cone testers alone against the cone
                      rule in integers on every clock, idle clocks included
dv/unit/tau           the tau decision and the tau sorter, connected as in the stage, against
                      the model's taus: each group of jets out of the decision, isolation on
                      its bound and one over, tau pT at ``TAU_PT_MIN`` and one below, photon
                      pT at ``TAU_PI0_PT`` and one below, 0 to 13 charged hadrons with every
                      charge, leptons, saturated sums, equal tau pT, 9 to 16 taus, ``TAU_ISO`` 0
                      and 65535, events 4 clocks apart with new thresholds, constant latency
                      and tags, and core resets in mid-event
dv/unit/jet_sorter    the jet sorter against a stable sort written in the testbench: ties,
                      ``JET_PT_MIN`` edges, no jets, 16 jets at pT 65535, a new threshold on
                      every clock, events on consecutive clocks, and core resets in
                      mid-sort
dv/unit/object_stage  the whole objects stage against the model's objects of the event's ranks,
                      all 26 words and ``tau_overflow_o``: both configuration banks with random
                      jet and tau thresholds and random epochs, back-to-back events, idle
                      clocks between pairs, a scene rich in taus, and a core reset in mid-event
dv/unit/regs          register map (the jet and tau registers and ``TAU_OVERFLOW`` included),
                      PSLVERR, commit and epoch, RESYNC and CLEAR while a commit waits out
                      the guard, each reset alone, first access,
                      and the read bridge's request two core clocks behind the APB side's,
                      and the clock crossings against APB resets at fractions of a clock
                      (``regs_cross_*``, below)
dv/unit/model         the reference model's self-test on hand-worked cases
dv/formal             the formal harnesses under random stimulus, properties as assertions
dv/tb                 top-level tests on both builds, listed below
===================== =====================================================================

The testbenches of the objects units and the jet finder's formal harness build their
candidates, ranks and cluster centres with the functions of
``dv/unit/common/bpf_objects_tb_pkg.sv``. The harness is also read by Yosys, so the few functions
it takes from there (the candidate word and the phi wrap) are kept synthesizable. The unit
testbenches wait for each unit's valid strobe rather than count clocks. They check that every
event takes as long as the first, and hold the energy sums and the jet sorter to a limit of 30
and 20 clocks.

The tau decision reads the 16 jets in four groups of four, group ``g`` on the ``g``-th clock after
``in_valid_i``. The testbench therefore holds the jets and sums on the inputs until the next event,
while the tag and the thresholds are random on every clock but that of ``in_valid_i``. The unit
asserts that no event arrives while it reads, so events are at least 4 clocks apart, and the
back-to-back tests (``+gap=0``) run at exactly that spacing. We compare each group out of the
decision with the model's taus of its four jets, each jet taken alone, and the sorter's output
with the model's taus of the whole event.

A core reset of a unit clears its output valid strobes at once, and the events in flight are lost.
The data registers are not reset and keep whatever they held. In ``tau_reset``,
``tau_reset_back_to_back``, ``jet_sorter_reset`` and ``jet_sorter_reset_back_to_back`` we assert
``rst_ni`` for 1 to 8 clocks while an event is in the unit, and send the next event on the first
clock after ``rst_ni`` rises. That event must come out right. The tests also check that the strobes
stay low during the reset, that no output carries the tag of a lost event, that every reset lost
at least one event and that every event sent straight after a reset was compared.

The crossing testbench of the register block (``dv/unit/regs/tb_bpf_regs_cross.sv``) runs the
register block with the error controller and slot traffic against a register model and a counter
model of its own, with ``pclk_i`` periods from 1.0 ns to 10 ns against the 2.268 ns core clock.
It keeps both ends of every reset pulse a few ps off every clock edge, so that no result depends
on the simulator's order within a time step, except in ``held_cut``, which places resets on the
completing edge on purpose. The master takes ``PREADY`` as a flop does, at its value before the
rising edge, so a reset that asserts on that edge comes too late to withdraw it and the write
completes. Every ``CTRL`` write with a request bit is checked in three ways. The core must have
taken each request, as the pulse to the timebase or the error controller, exactly once by the
``pclk_i`` edge that completes the write. Each request must reach the core exactly once, a write
held through an APB reset included, and never for a write refused with ``PSLVERR``, and no
request may reach the core without a write. The write must
complete within 9 ``pclk_i`` cycles plus 8 core clocks of its setup phase, and a core read, which
must have a wait state, within 9 ``pclk_i`` cycles plus 12 core clocks. After an APB reset both
bounds start no earlier than 8 core clocks plus 3 ``pclk_i`` cycles after the reset window, by
which the core has drained what the reset cut. Registers below 0x400 must answer without wait
states, or in the first cycle after the window. The cases are these.

=================== ============================================== ================================
case                stimulus                                       checks
=================== ============================================== ================================
commit_abort        a commit written 20 core clocks after a flip,  ``ABORT_APB`` set, no bank write
                    so that its copy waits out the 640-clock       and no flip at the orbit start
                    guard, and an APB reset of 3 ``pclk_i``        after the guard, then a commit
                    cycles 0.3 ns and 0.53 periods after the       that completes and flips. Once
                    edge that completes the write                  without the reset, the copy
                                                                   after the guard and its flip
request_reset       a ``RESYNC`` or ``CLEAR`` write and an APB     the request taken before the
                    reset of 3 cycles 0.1, 0.3, 2.5, 5.3 and       write completes, the counters
                    7.8 ns after its completion, then an access    cleared by ``CLEAR``, and the
                    set up on the first, second or third           first access after the window
                    ``pclk_i`` edge after the window               with its data and timing
request_reset_sweep the same at 78 delays from 0.1 ns in steps of  the same
                    0.1 ns
short_reset         a ``RESYNC`` or ``CLEAR`` write, and five      no request without a write,
                    slots later an APB reset of 150 ps or 300 ps   and the counters of the model
                    from 20 ps after a core clock edge, released   over a whole orbit after
                    at most 0.5 ns before a ``pclk_i`` edge        ``RESYNC``
short_reset_sweep   such resets at 220 phases, 20 offsets in the   no request without a write at
                    core clock times 11 bins of the time from the  any phase, the count of phases
                    release to the next ``pclk_i`` edge, each      with one printed
                    after a write of both bits
back_to_back        two writes of ``CLEAR``, of ``RESYNC`` and of  each write taken once, and the
                    both, the second set up on the edge after the  counters cleared by the second
                    first completes, and three in the first of 8   ``CLEAR``
                    rounds
read_cut            reads of ``LINK_STATE``, ``CORE_STATUS`` and   each held read completes without
                    ``ID`` and ``RESYNC`` or ``CLEAR`` writes,     ``PSLVERR`` and with its
                    held by the master through APB resets of       register's data, and so does
                    0.3, 0.7 and 3 ns from 0.2 to 12 ns after      the next read. Each held write
                    their setup                                    acts once
held_cut            writes of ``RESYNC``, ``CLEAR``, ``COMMIT``,   every request reaches the core
                    ``RESYNC`` with ``CLEAR`` and ``COMMIT`` with  exactly once and the write
                    ``RESYNC``, held by the master through APB     completes without ``PSLVERR``.
                    resets of 0.3 ns, 0.45, 1.3 and 3.2 ``pclk_i`` A commit taken before the reset
                    cycles and 40 core clocks. Each reset is swept is aborted with ``ABORT_APB``
                    from the setup phase to past the completing    set and no later copy, or its
                    edge in steps of the smaller of a ``pclk_i``   copy stands alone, and
                    eighth and a core clock quarter, then placed   ``COMMIT_PENDING`` reads 0
                    on the completing edge and 1 and 3 ps either   after the held write. A commit
                    side of it, and on the edge before. A          not taken is copied once, with
                    reference write without a reset gives the      the reset values. ``ABORT_APB``
                    take and completion times, and each commit     clears only with a commit.
                    trial first commits another set and waits out  The case fails unless every bit
                    the guard                                      was cut both before and after
                                                                   its take, a reset withdrew
                                                                   ``PREADY``, a reset fell on the
                                                                   completing edge, and a commit
                                                                   was both aborted and raised
                                                                   after the reset
core_cut            writes of ``RESYNC``, ``CLEAR``, ``COMMIT``    a cut ``RESYNC`` or ``CLEAR``
                    and ``RESYNC`` with ``CLEAR``, held and cut by write completes without
                    a core reset of 0.4 ns, 0.45 ``pclk_i``        ``PSLVERR`` only if its request
                    cycles, 3.3 and 17.5 core clocks through the   was raised before the reset, at
                    testbench's reset synchronizer, swept from the most one request per write and
                    setup phase to past the completing edge in     none after the reset. ``COMMIT``
                    steps of the smaller of a ``pclk_i`` eighth    completes without ``PSLVERR``,
                    and a core clock quarter, and for a commit to  with ``CONFIG_LOST`` set and
                    3 core clocks past the copy of a reference     ``ABORT_CORE`` set unless the
                    write. The APB side stays out of reset         bank held the new set at the
                                                                   reset. It may read either way
                                                                   for a write held over the reset
                                                                   whose copy was less than two
                                                                   ``pclk_i`` cycles before it.
                                                                   Both banks return to
                                                                   their reset values. After the
                                                                   window a new write of the same
                                                                   bits acts once. ``+no_commit``
                                                                   leaves out the commit
dropped_held        writes of ``RESYNC``, ``CLEAR`` and both, cut  the given-up write raised each
                    after the core's take by APB resets of 0.3 ns, bit at most once, a new write
                    0.45 and 3.2 ``pclk_i`` cycles and 40 core     after the window acts exactly
                    clocks, during which the master gives up the   once within the bound, and so
                    transfer (against the rule of the interface    does a further one. ``STATUS``
                    specification), then new writes with a setup   reads 0
                    phase
=================== ============================================== ================================

``regs_cross_small_10ns``, ``regs_cross_large_10ns``, ``regs_cross_small_1ns37``,
``regs_cross_large_1ns37`` and ``regs_cross_large_1ns0`` run every case at the period of their
name. ``regs_cross_small_1ns0``, ``regs_cross_small_1ns6``, ``regs_cross_large_1ns6``,
``regs_cross_small_2ns268`` and ``regs_cross_large_4ns`` run the cases their test line names at
1.0, 1.6, 2.268 and 4 ns. ``regs_cross_small_held_10ns``, ``regs_cross_large_held_10ns``,
``regs_cross_small_held_1ns37``, ``regs_cross_large_held_1ns37`` and
``regs_cross_small_held_3ns31`` run ``held_cut`` alone. ``regs_cross_*_core_cut_10ns`` and
``_1ns37`` run ``core_cut`` in both builds. The two at 1.37 ns are known failures (Known issues),
because a commit whose write completed before the core reset and whose copy finished less than a
``pclk_i`` cycle before it is reported with ``ABORT_CORE`` set. A ``COMMIT`` write completes
about 13 ns after its copy at 10 ns and about 8 ns before it at 1.37 ns, so neither period drives
a held write whose copy was two ``pclk_i`` cycles or more before the reset.
``regs_cross_small_core_cut_requests_10ns`` and ``regs_cross_large_core_cut_requests_1ns37`` run
it without the commit, and ``regs_cross_*_dropped_10ns`` and ``_1ns37`` run ``dropped_held``. The section Run records gives the
outcome of the tests on the register block before the request handshakes, and before the record
of taken requests.

Small build at the top level
============================

The small build (6 links, 1 x 3 regions) runs most top-level tests, because it builds in a few
minutes. As in every top-level test, each test below compares every output word and the clock of
word 0 of every event with the model. It fails unless every event has the same latency, with
that latency plus 8 within 600 clocks, and it ends by reading the status registers and the link
and region counters against the model. Tests marked "clean" also fail on any link error bit in
the events after the links have qualified. The recovery, memory, reset-window and cover tests of
the small build are described in their own sections below, and ``tb_gate_smoke`` under Gate-level
check.

============================ ======================================================================
test                         what it checks
============================ ======================================================================
tb_occupancy                 60 slots that cycle through an empty event and 0, 2, 5, 20 and 140
                             pile-up vertices with 2 to 20 jets. At least one event must overflow a
                             region, one must have 64 candidates or more and one must be empty.
                             Clean. ``tb_occupancy_seed7`` runs it at seed 7 with the random initial
                             state drawn from it.
tb_no_tracks                 Every other event has no tracks. Those events must have a zero vertex
                             word, no charged candidate and every neutral at weight 256, and at
                             least five of them must carry neutrals.
tb_noise                     Random bits in null words, reserved payload bits, idle words between
                             frames and the reserved bits of the header and trailer, and a fifth of
                             the objects sent with phi outside -720 to 719. Clean.
tb_full_region               The generator's full-region mode in slots 10 to 17 and 25 to 27. The
                             target region's overflow bit must be set in each of them, and at least
                             two overflowing events must come back to back. Clean.
tb_edges                     The generator's edge mode in four events of five: objects on both sides
                             of every core and halo edge in phi, the seam, raw phi values outside
                             -720 to 719 and links across the seam. At least 1,000 objects are
                             checked. Clean.
tb_largest_last              The largest object of an event comes last in its region's store, as the
                             32nd track or the 12th EM cluster in turn. The model must place it in
                             the last slot of its kind, and rank 0 of output link 0 must carry its pT
                             and eta, in at least 20 events.
tb_ties                      The generator's tie mode: equal pT within and across regions, a track,
                             an EM cluster and a muon each at equal distance from two partners, an
                             electron with two EM clusters at equal distance, equal photons and
                             neutral hadrons in two regions, and two vertex windows of equal weight.
                             Clean.
tb_alpha                     Neutrals whose alpha lies on or next to the median of their eta bin,
                             with the inverse RMS at 0x4000 and 0xFFFF in alternate bins. At least
                             100 of them must lie within 2 units of the median. Clean.
tb_crc_error                 A payload CRC error on link 1 in slot 20. That event must carry the crc
                             bit of link 1 and no other link error bit, and every other event must
                             be clean.
tb_frame_errors              Eleven frame faults in eleven slots on links 0 to 5: a CRC error in the
                             payload or the trailer, a crossing, orbit or link ID mismatch, a dropped
                             frame, a frame 9 clocks late or 8 clocks late with a bubble, a short
                             frame, a bad control word and a second header. Each event must carry
                             the crc, id or missing bit of its link.
tb_skew_sweep                Every link steps through start skews 0 to 8 with up to two bubbles. A
                             frame must start at every skew on every link, and at least one frame
                             must have skew plus bubbles equal to 8. Clean.
tb_skew_high                 Every link holds a skew of 6 to 8 with up to two bubbles, so that many
                             frames end exactly at the deadline. The same checks as the sweep,
                             except that only the held skew must be seen.
tb_link_down                 Link 2 is down over slots 12 to 15, the frames of link 4 are dropped
                             for four slots and link 3 is masked. ``LINK_STATE`` must show link 2
                             down, its events must carry its missing bit until it is delivered again
                             within ``QUAL_COUNT`` slots, the dropped frames must be flagged, link 4
                             must count one lock loss and the masked link must never be flagged.
                             Clean from slot 38.
tb_offsets                   A frame offset of 100 clocks and a crossing offset of 4,000. The clock
                             of word 0 and the crossing number in the trailer of every event must
                             equal the values worked out from the offsets. Clean.
tb_bc0_early                 The bc0 of the second orbit comes 5 clocks early. At least one event
                             must carry the bc0 bit, the number of events with the skipped bit must
                             equal the testbench's own count (``expected_skips()``), and from 20
                             slots after the realignment every event must be free of error bits
                             other than overflow.
tb_commit_traffic            A second commit written 60 clocks after the first bc0 stays pending
                             until 640 clocks after the flip, and a shadow write and another commit
                             meanwhile are refused. The new set takes effect at the next orbit
                             start with exactly one epoch change there. Neutrals below the new
                             minimum must appear before it and not after, and muons only after it,
                             when the unmasked muon link is delivered without requalifying. A third
                             commit ended by an APB reset must set ``ABORT_APB`` and leave the
                             epoch alone.
tb_core_reset                A core reset of 400 clocks in traffic. Core-side reads during it end
                             with ``PSLVERR`` and APB-domain reads work, ``CONFIG_LOST`` is set, and
                             an access in the first cycle after it completes normally. After a new
                             commit and bc0, at least 20 events must follow, and every one more
                             than eight slots after the restart must have no link error bit.
tb_apb_reset                 An APB reset in traffic with a read of ``ID`` held over it.
                             ``PREADY`` must stay low during the reset and the read must complete
                             with the right data after at least two wait cycles. The shadow
                             registers return to their reset values while the core keeps its bank,
                             and a second reset is followed by an access in its first cycle. Clean.
tb_commit_after_reset_seed42 ``tb_commit_after_reset`` (Recovery and load tests) at seed 42.
tb_counter_clear             A crc error on link 1, an id error on link 2, a lock loss on link 4
                             and a full region come first, and the counters they touch must read
                             the counts of the link rules (12 missing and one lock loss on link 4).
                             ``CTRL.CLEAR`` is then written among empty events, at a slot phase
                             away from the step of ``EVENTS``. Every counter must then read zero
                             except ``EVENTS``, which must lie between the counts of events sent
                             wholly and partly after the write. ``CTRL`` must read zero, and a
                             later crc error on link 1 must count one.
tb_offsets_commit            The run starts at frame offset 10. A commit of frame offset 20 and
                             crossing offset 500 flips the epoch at the start of orbit 1, whose
                             slots must keep the old offsets, because no resynchronization comes.
                             A second commit, of offsets 40 and 1,000, is written together with
                             ``RESYNC``, so the flip and the resynchronization fall on the bc0 of
                             orbit 2, and its slots must use the new offsets. Word 0, slot,
                             crossing and epoch of every event are worked out from the offsets of
                             its orbit without the model, and each orbit must have all its events.
tb_resync_masked_down        Link 4 is masked and sends nothing, link 5 is down up to slot 24 and
                             link 3 has a CRC error in each of slots 0 to 7. The resynchronization
                             of the first bc0 must set the resync bit of slots 0 to 11, while link
                             3 hunts, and of no slot from 14 on, although link 4 never qualifies
                             and link 5 is down until slot 24. ``LINK_STATE`` is read at slot 18
                             and ``CORE_STATUS`` at slots 18 and 34. Link 4 must never be flagged,
                             and link 5 must be delivered from slot 28 on.
tb_qual_limit_zero           ``QUAL_COUNT`` and ``ERR_LIMIT`` are both 0, which must act as 1. Every
                             link must be flagged missing in slot 0 only and be delivered from slot
                             1. A dropped frame on link 2 in slot 20 and a CRC error on link 0 in
                             slot 26 must each lose the lock at once, so link 2 is missing in slots
                             20 and 21, and link 0 has its crc bit in slot 26 and is missing in
                             slot 27. The link bits of slots 0 to 40 and every link counter are
                             worked out from these rules without the model.
tb_link_up_one_clock         Every frame starts 8 clocks after its slot, after the verdict of the
                             slot before. ``link_up_i`` is low for one clock on the header of link
                             0 in slot 16, in the middle of the frame of link 1 in slot 20 and on
                             the trailer of link 3 in slot 24. Each of those frames must be
                             missing, and the link must be missing for the next four slots while
                             it qualifies again. On link 5 the clock falls one before the header
                             of slot 28, so that frame counts as the first good one and the link
                             is missing for four slots. No lock loss may be counted. The testbench
                             checks that each frame was sent on the planned clocks, and the link
                             bits of slots 6 to 42 and the link counters are worked out without
                             the model.
tb_crc_before_id             Three frames carry an ID error together with a CRC error: a crossing
                             ID on link 0 in slot 20 with a flipped payload word, an orbit ID on
                             link 3 in slot 22 with a flipped trailer CRC, and a link ID on link 4
                             in slot 24 with a flipped payload word. Each of those events must
                             carry the crc bit of its link and no id bit, every other event from
                             slot 6 to 34 must be clean, and the crc counters must read one each
                             with every id counter at zero.
tb_commit_before_flip        Two commits complete between the flip of the first bc0 and the start
                             of orbit 1. The first masks the muon link and raises the neutral
                             minimum to 40, and the second unmasks it and sets 24. ``EPOCH`` must
                             not change before orbit 1 and must change there, exactly once over
                             the run. Events after the flip must have no neutral below 24, at
                             least one of 24 to 39 and at least one muon, and the muon link must
                             never be flagged missing.
tb_unused_bits               A core reset sets ``ABORT_CORE`` and ``CONFIG_LOST``, and ``STATUS``
                             written with every bit but ``ABORT_CORE`` must keep both. ``CTRL``
                             written with its unused bits alone must change nothing, and ``ID``
                             and ``BUILD`` must refuse a write of ones. Every shadow register is
                             then written with ones in its unused bits and must read back its
                             fields alone, and the set is committed with the unused ``CTRL`` bits
                             set. The fields are chosen so that a neighbouring unused bit taken in
                             would change the result, for example a frame offset of 10. Two orbits
                             of traffic follow, with unused ``CTRL`` bits written again in slot
                             20. Events from slot 6 on must be clean and ``RESYNCS`` must read 1.
tb_abort_apb_clear           A commit written just after the first bc0 waits for the flip guard of
                             640 clocks and is ended there by an APB reset. ``ABORT_APB`` must
                             then read 1, also after a second APB reset and while a second commit
                             waits for the guard, and 0 once that commit has completed.
tb_apb_reset_after_copy      An APB reset after a commit has completed and before the next orbit
                             start. ``STATUS`` and every shadow register must read their reset
                             values, ``ABORT_APB`` must stay clear and ``EPOCH`` unchanged until
                             the orbit start. The epoch must change there, exactly once over the
                             run, and the committed set must apply from then on, with no neutral
                             below the new minimum of 40 and with muons from the muon link, which
                             was masked before.
tb_core_reset_pulses         A core reset of 400 clocks in traffic, with a bc0 and an ocr pulse
                             100 and 160 clocks into it and both on its last clock. 200 and 2,200
                             clocks after it ``CORE_STATUS`` must show the timebase stopped, with
                             ``RESYNCS``, ``BC0_ERRORS`` and ``EVENTS`` at zero, and no event may
                             leave before the next bc0. After a commit and that bc0, word 0, slot
                             and orbit ID of every event over two orbits are worked out from the
                             restart without the model. Orbit 1 must carry orbit ID 1, events from
                             slot 8 on must be clean, and ``RESYNCS`` must read 1 with no bc0
                             error.
tb_link_up_before_verdict    ``link_up_i`` goes low in the first six clocks of slot ``k + 1``,
                             after the frame of slot ``k`` has completed and before its verdict:
                             on clock 0 of the slot on link 0, clocks 1 to 3 on link 1, clock 4 on
                             link 3 and clock 5 on link 4. Slot ``k`` must be missing on that
                             link. The frames of links 1 and 3 from slot ``k + 1`` on start 8
                             clocks late, after the drop, and these links must be missing for
                             ``QUAL_COUNT`` slots from slot ``k``. The frame of slot ``k + 1`` is
                             lost on link 0, whose drop falls on the slot start, and dropped on
                             link 4 (Known issues), so these two must be missing for
                             ``QUAL_COUNT`` + 2 slots. ``LINK_STATE`` must show links 0, 1 and 3
                             ``QUALIFYING`` after the verdict of slot ``k``. The link bits of
                             slots 6 to 42 and the link counters are worked out without the
                             model, and no lock loss may be counted.
tb_register_map              Every word address from 0x000 to 0xFFC is read in traffic. An unmapped
                             address must answer with ``PSLVERR`` and zero, an APB-domain register
                             with the model's value and no wait state, and a core register with the
                             model's value after at least one wait state. Counters of links and
                             regions that the build lacks must read zero. A read with address bits
                             1:0 set must equal the aligned one. Ones are then written to every
                             unmapped address, ``ID``, ``BUILD`` and every core-domain address,
                             and each write must end with ``PSLVERR``. Every shadow register must
                             still read its programmed value and ``STATUS`` zero. Clean.
tb_core_reset_state          A core reset in traffic after a crc error, a full region and a
                             corrected event buffer word have counted, with frame offset 30,
                             crossing offset 100, ``QUAL_COUNT`` 2 and the muon link masked in the
                             committed set. Before the next bc0 ``CORE_STATUS`` must read zero,
                             every link ``DOWN`` or ``HUNTING``, every counter zero, ``STATUS``
                             ``CONFIG_LOST`` alone and every shadow register its programmed value.
                             No commit follows, so the events after that bc0 must use the reset
                             values: word 0 and crossing ID from offsets of 0, epoch 0, and every
                             link, the muon link included, missing in slots 0 to 3 only.
tb_core_read_at_reset        Reads of ``EVENTS``, ``LINK_STATE``, a link counter and
                             ``CORE_STATUS`` each meet a core reset asserted one clock after their
                             setup edge (the first two) or first access edge (the others), while
                             they wait for the core. Each must end after the reset with
                             ``PSLVERR`` and data zero.
tb_abort_apb_no_flip         A commit that unmasks the muon link and raises the neutral minimum to
                             40 waits for the flip guard after the first bc0 and is ended by an APB
                             reset. ``ABORT_APB`` must be set and still set after the next orbit
                             start, the epoch must not change anywhere in the run, and after that
                             orbit start the muon link must stay masked (no muon, never flagged)
                             while neutrals below 40 still appear.
tb_link_up_on_verdict        Every frame starts 8 clocks after its slot. ``link_up_i`` is low on
                             the verdict clock ``W(k)`` alone, after a whole good frame, on links
                             0, 2, 4 and 5 in slots 16, 20, 24 and 28. The link must read
                             ``HUNTING`` after that verdict, and slot ``k`` must be missing
                             together with the next ``QUAL_COUNT`` slots, because the verdict
                             taken while the link was down does not count. The link bits of
                             slots 6 to 42 and the link counters are worked out without the model.
                             The payload of slot ``k`` is checked against the model alone (Known
                             issues, section Known weaknesses).
tb_error_run_cleared         Runs of bad verdicts one short of ``ERR_LIMIT`` broken by one good
                             frame: three crc frames twice on link 1, and crc, id and missing,
                             then id, id and missing on the muon link. Neither link may lose its
                             lock.
                             On link 3 three dropped frames, one good frame and four crc frames
                             lose it once, and the link is then missing for ``QUAL_COUNT`` slots.
                             The link bits of slots 6 to 48 and the link counters are worked out
                             without the model.
tb_id_full_width             Four headers with one high bit of an ID field flipped and the trailer
                             CRC made to match: crossing ID bit 11 on link 0, orbit ID bit 23 on
                             link 2, orbit ID bit 8 on link 4 and link ID bit 3 on link 5. Each of
                             those events must carry the id bit of its link alone, and each of the
                             four id counters must read one.
tb_header_early              A whole, correct frame whose header comes one clock before its slot
                             start, on link 3 in slot 20 and on link 0 in slot 30, with no frame
                             in the slot before. Both slots must be missing on that link and the
                             link must keep its lock. The link bits and the link counters are
                             worked out without the model.
tb_mem_counter_clear         One bit flipped in each buffer as in ``tb_mem_single``, then
                             ``CTRL.CLEAR``. The six memory counters must read 1, 0, 1, 0, 1 and 0
                             before the clear and zero after it. A single-bit and a double-bit
                             error in the event buffer after the clear must count one each, with
                             the ``ecc`` bit on the second event alone.
tb_verdict_clock_drop        ``link_up_i`` goes low on the verdict clock ``W(k)`` itself, for one
                             clock on link 0 in slot 16 and for two clocks on link 2 in slot 24,
                             after a good frame of an ``ACTIVE`` link. Slot ``k`` must be missing
                             on that link, and its output words must equal those of the model's
                             event level run on the source payload without the link, which must
                             differ from those with it. ``LINK_STATE`` must show the link
                             ``HUNTING`` after the verdict. The next frames start 8 clocks late,
                             after the drop, so the link must be missing for ``QUAL_COUNT`` + 1
                             slots from slot ``k``. The link bits of slots 6 to 42 and the link
                             counters are worked out without the model.
tb_reset_order_together      Both resets are released at power-on, ``presetn_i`` 1 ps after
                             ``rst_ni``. ``STATUS`` must read 0 in the first ``pclk_i`` cycle after
                             them, 300 clocks later, after the first commit and after 24 slots of
                             traffic.
tb_reset_order_same_instant  The same, with ``presetn_i`` released in the time step of the rise of
                             ``rst_ni``, which the test waits on. The wait starts one clock after
                             the fall of ``rst_ni``, as a board holds its reset, because Verilator
                             loses a fall that a process writes in the time step in which it starts
                             to wait on the same signal (Known issues, section Known weaknesses).
                             Run at the random initial states 1, 2, 8 and 10.
tb_reset_order_core_late     At power-on ``presetn_i`` is released at clock 40 and ``rst_ni`` at
                             clock 600. ``STATUS`` must read 0 in the first cycle after the APB
                             reset, inside the core reset, where ``CORE_STATUS`` must answer with
                             ``PSLVERR``, in the first cycle after the core reset and 300 clocks
                             later, and after the commit and the traffic.
tb_reset_order_apb_late      At power-on ``rst_ni`` is released at clock 16 and ``presetn_i`` at
                             clock 600. A ``STATUS`` read started in the first cycle after the core
                             reset is held over the APB reset and must return 0, as must the read
                             in the next cycle, one 300 clocks later and those after the commit and
                             the traffic.
tb_reset_order_core_alone    A core reset of 400 clocks in traffic after a commit. ``STATUS`` must
                             read 0 before it and 4 (``CONFIG_LOST``) inside it, in the first
                             cycle after it and 300 clocks later, then 0 once a new commit has
                             completed.
tb_mem_header_link_down      The muon link delivers its frame of slot 18 and is down from 20
                             clocks before slot 20 until 129 slots after the flip. A lone header
                             with the IDs of slot 22 arrives on clock 3 of that slot, while the
                             link is down, and one bit of a random row of the buffer half of slot
                             18 is flipped at ``W(24)``. The header is not received, so the half
                             still holds the delivered frame and ``EB_CORRECTED`` must read 1.
============================ ======================================================================

``tb_counter_clear``, ``tb_offsets_commit`` and ``tb_resync_masked_down`` pass in ``make test``
with their names in ``TEST_FILTER``. Each was also run on a copy of the tree with one change to its
test, and each then failed on its own checks. Without the ``CTRL.CLEAR`` write every counter
touched before it read nonzero, with orbit 1 expected at frame offset 20 none of its 594 events
fitted the schedule, and with link 4 unmasked the resync bit stayed set and ``CORE_STATUS`` showed
the resynchronization in progress at slots 18 and 34.

The four tests from ``tb_qual_limit_zero`` to ``tb_commit_before_flip`` pass in ``make test`` with
their names in ``TEST_FILTER``. Each was also run on a copy of the tree with its expected values
changed (one link bit set in every expected error word, and two epoch changes expected instead of
one), and each then failed on its own check.

The five tests from ``tb_unused_bits`` to ``tb_link_up_before_verdict`` pass in ``make test`` with
their names in ``TEST_FILTER`` (650, 75, 667, 663 and 90 events compared with the model). Each was
also run on a copy of the tree with one of its expected values changed, and each then failed on that
check. With the unused bits expected back, all 88 shadow read-backs failed. With ``ABORT_APB``
expected to stay set after the completed commit, or to be set by the APB reset after the copy, the
read of ``CORE_STATUS`` failed. With orbit ID 0 expected in orbit 1 after the core reset, all 21
events of that orbit failed. With the missing bits of each drop expected from slot ``k + 1`` instead
of slot ``k``, the link bits of slot ``k`` and of the first slot delivered again failed for every
drop. All five also passed at seeds 1001 to 1003, with the random initial state drawn from the same
seed, in 15 one-off runs of the simulation binary of that build with the arguments of
``scripts/run_tests.py``. These runs are not tests.

The nine tests from ``tb_register_map`` to ``tb_mem_counter_clear`` pass in ``make test`` with their
names in ``TEST_FILTER`` (506, 98, 83, 667, 90, 96, 78, 86 and 90 events compared with the
model). Each was also run on a copy of the tree with one of its expected values changed, and each
then failed on that check. With ``PSLVERR`` low expected from unmapped addresses, all 784 unmapped
reads failed. With the reset values expected to keep every link missing for one slot more, slot 4
after the restart failed. With ``PSLVERR`` low expected from the reads that met a core reset, all
four failed. With one epoch change expected, the count of changes failed. With the missing bits of a
drop on the verdict clock expected for ``QUAL_COUNT`` slots instead of one more, the last slot of
each of the four drops failed, and with a lock loss expected on link 1 of ``tb_error_run_cleared``
its lock-lost counter failed. With the missing bit expected in place of the id bit, all four
rewritten headers failed, and with the early frames expected to be taken, both of their slots
failed. With the memory counters expected to keep their counts over ``CTRL.CLEAR``, the three that
had counted failed.

The interface specification has a counter of a link or region that the build lacks read as zero
without ``PSLVERR``, and ``tb_register_map`` fails on any other answer. The small build answers
all 88 such reads with zero and no ``PSLVERR``, as the reference model does, and refuses all 934
writes of ones. The first run of
``tb_mem_counter_clear`` sent generated events over the clear, and seven region counters then read
up to 13 more than the model at the end. The block adds an event's region counts some clocks after
its verdict, which the specification leaves open, so a count that lands between the two clears stays
in the block alone. The test now sends empty events from slot 24 to 38, as ``tb_counter_clear`` does
around its clear.

The six tests from ``tb_verdict_clock_drop`` to ``tb_mem_header_link_down`` were run with
``scripts/run_tests.py`` at the seeds of their lines. The first five pass (90, 59, 59, 59 and 97
events compared with the model), and ``tb_reset_order_together`` also passed at the random initial
states of ``+verilator+seed+1`` to ``+verilator+seed+12``. ``tb_mem_header_link_down`` first failed on the
block, whose link lane gave up the delivered half on a header while the link was down. The lane
now gives it up only on a header it receives, and the test passes. Each of the six was also run on
a copy of the tree with one of its expected values changed, and each then failed on that check.
With the link missing for ``QUAL_COUNT`` slots instead of ``QUAL_COUNT`` + 1, the link bits of
slots 20 and 28 and both missing counters failed. With ``CONFIG_LOST`` expected in the first read
after the last reset of ``tb_reset_order_together``, ``tb_reset_order_core_late`` and
``tb_reset_order_apb_late``, or clear in the first read after the core reset of
``tb_reset_order_core_alone``, that read failed against the block and against the model. With
``EB_CORRECTED`` expected to read 0 in ``tb_mem_header_link_down``, the read still failed against
the model, which counts the flip.

``tb_reset_order_same_instant`` passes in ``make test``, and it also passed at the random initial
states of ``+verilator+seed+1`` to ``+verilator+seed+12`` in one-off runs of the simulation binary,
which are not tests. Without the clock between the fall of ``rst_ni`` and the wait, it failed at
states 1, 2, 8 and 10 on core assertions at the first clock edge.

Large build at the top level
============================

The large build (16 links, 3 x 3 regions) is the main build, so its top level has tests of its own,
in ``dv/tb/bpf_tb_large.svh``. Every test compares every output word of every event and the clock of
word 0 with the model, and reads the counters and link states against the model at the end. Several
tests also place objects themselves and check a result that they compute from the specification,
without the model. In those directed events the testbench applies the region store rules (capacity
per kind, core copies before halo copies, eviction of the newest halo copy) to every one of the nine
regions and checks the overflow bits of the error word against them. Every test runs at three seeds
at least, apart from ``tb_large_bc0_late_ocr`` at one (see Seeds of the large-build tests below).

========================= ===========================================================================
test                      what it checks
========================= ===========================================================================
tb_large_smoke            generated events at 30 pile-up vertices per event
tb_large_occupancy        empty events and 0 to 140 pile-up vertices with 2 to 16 jets, at least one
                          event with a region over capacity and one with 64 candidates or more
tb_large_edges            the generator's edge mode: objects on both sides of every eta and phi edge
                          of the grid and of every halo, the phi seam, raw phi values outside -720 to
                          719, and links across the seam
tb_large_corners          36 directed events: tracks at every eta value next to a row or halo edge
                          (18 values) times every phi value next to a core or halo edge of the three
                          sectors and at the seam (44 values), so every corner of the grid is hit,
                          with hadronic and EM clusters over the same grid and muons over part of it
tb_large_full_region      the generator's full-region mode in regions of any row, back to back
tb_large_full_halo        eleven events, eight of them back to back, that fill a middle-row region
                          (4, then 3 and 5 across the seam) with eta, phi and corner halo copies
                          first, then more core copies than it holds, then late halo copies. The
                          overflow bit of the target region must be set in each
tb_large_clamp_chain      the three-link chain (cluster, track, EM cluster, competing track) across
                          both row edges in both directions, 83 units long, with link limits
                          programmed above 30. Decoys 35 units from the cluster and 33 units from
                          the decoy track would link without the clamp. In the events without a
                          vertex the test checks each chain's neutral pT (cluster ET minus the near
                          track pT) and that only the decoy EM cluster is a photon
tb_large_link_faults      on links 0 (track), 9 (hadronic), 13 (EM) and 15 (muon): a CRC error in the
                          payload or trailer, a crossing, orbit or link ID mismatch, a dropped or
                          late frame and two slots of link down. Each fault slot carries exactly its
                          one error bit, a down link reads ``DOWN`` in ``LINK_STATE``, and the link
                          is delivered again ``QUAL_COUNT`` slots after it comes back up
tb_large_skew_sweep       every one of the 16 links steps through start skews 0 to 8 with up to two
                          bubbles, some frames ending exactly at the deadline
tb_large_commit_traffic   a commit during traffic: one epoch change at the orbit start, the new
                          neutral minimum and the unmasked muon link only from then on, a commit
                          refused within 640 clocks of a flip, an APB reset that aborts a copy
tb_large_core_reset       a core reset alone in traffic, core reads with ``PSLVERR`` during it, an
                          APB access in the first pclk cycle after it, recovery after a new commit
tb_large_apb_reset        an APB reset alone in traffic, a transfer held over it, an access in the
                          first cycle after a second reset, traffic undisturbed
tb_large_reset_reads      an APB reset in traffic at 60 pile-up vertices, then six core resets, the
                          first in traffic, each one clock longer than the last. After each reset a
                          core-side read (``EVENTS``, ``CORE_STATUS``) starts in the first pclk
                          cycle and is checked against the model. ``PSLVERR`` is accepted only when
                          the read starts within the two clocks in which the core holds its reset
========================= ===========================================================================

The large testbench is one flat model of about 115 MB of C++, most of it the nine region engines
and the regionizer. Its build line has Verilator split the C++ into files of about 1 MB, put them
in 24 groups and compile the groups on four jobs, with the usual optimisation (``-Os``) on the
fast path. Three such builds took 912 s to 984 s of CPU time (user and system) and 1,106 s to
1,236 s of wall time, on the 8-core machine while other builds kept it loaded two to four times
over (``make test``), and a fourth took 1,091 s of CPU time and 874 s of wall time. CI builds it
with user coverage (Coverage), and the README (section Results) gives the time of that build in the
CI run of the delivered tree against its aim of 15 minutes. Each large-build test then runs in under
a minute, the commit test in 38 s to 52 s and the others in 5 s to 13 s.

Most of that build went into one file. The testbench's initial process, with every test inlined,
is a single coroutine of about 140,000 lines of C++ in the first file of the testbench class. At
``-Os`` this file alone took over 15 minutes of CPU time, while the rest of the build ran on four
jobs and then waited for it. Both top-level builds now compile this one object at ``-O0``
(``dv/tb/bpf_tb_objects.mk``), where it takes about a minute, and keep ``-Os`` for the design.

We built ``tb_large`` both ways with user coverage, one after the other on the same machine with
a load average of 15 to 20, through ``scripts/run_tests.py --coverage`` with the arguments that
``make coverage`` gives it. The ``-Os`` build took 1,493 s of wall time and 1,497 s of CPU time,
the new one 309 s and 601 s. ``tb_large_smoke``, ``tb_large_commit_traffic``,
``tb_large_reset_reads`` and ``tb_large_output_full`` passed on both binaries with the same
seeds, took about the same CPU time (``tb_large_commit_traffic`` 30.4 s and 27.7 s, run side by
side) and wrote byte-identical coverage files. Later, ``make coverage TEST_FILTER='tb_large_*'
JOBS=4`` built ``tb_large`` in 194 s of wall time and 439 s of CPU time, and all 45 large-build
tests passed in 253 s from the start of the build. They hit ``cp_output_full`` 156 times. The
target itself fails on such a filtered run, as described under Coverage.

Full output events
------------------

Only the large build can fill all 128 output ranks, because its nine regions rank up to 288
candidates and the small build's three at most 96. ``tb_large_output_full``
(``dv/tb/bpf_tb_large_full.svh``) sends 36 events back to back from source slot 6, two full-store
events and then one rank-edge event in turn. Both are modes of the generator.

* A full-store event places in the core of every region exactly as many objects of each kind as
  the region's store holds: 32 tracks, 24 hadronic clusters, 12 EM clusters and 4 muons. Three
  tracks in four lie within 6 units of the primary vertex in z and the others at least 48 units
  from it, so the pile-up cut removes about a quarter of them. Core copies near an edge also reach
  the neighbouring regions as halo copies and are evicted there, so nearly every region overflows.
* A rank-edge event has a full track store in every region and nothing else. In turn 127, 128 or
  129 of its tracks lie within 3 units of the vertex, with one of eight pT values from 8 to 64,
  and the others have quality 0 and lie far from the vertex. The tie rules of the global sort then
  decide the last output ranks.

The scoreboard compares every word with the model, as in every test. The test also counts the
charged candidates itself from the source payload. It finds the vertex with the histogram rules of
the interface, takes the first 32 core tracks of each region in input position order and applies
the pile-up cut. A region ranks at least its kept tracks, up to 32, so a full-store event must fill
all 128 ranks and a rank-edge event exactly as many as it keeps, up to 128. Every one of the 36
events must match the model in every word and on time, every store must be at capacity in the
source, and each of the three rank-edge counts must occur.

With seed 45 (``make test TEST_FILTER=tb_large_output_full``) 32 of the 36 events filled all 128
ranks, namely the 24 full-store events and the 8 rank-edge events that keep 128 or 129 tracks.
``make coverage`` records the hits of ``cp_output_full`` from this test, because it builds the
large testbench with user coverage (Coverage).

Timebase and memory errors
--------------------------

The timebase and memory error tests of the small build also run on the large build, under names
of their own (``dv/tb/bpf_tb_large_errors.svh``). Each one calls the small build's test, so its
checks are those described for it under Small build at the top level, Recovery and load tests and
Memory errors at the top level, with all 16 links and 9 regions in the error words, the link bits
and the closing register reads. As in every top-level test, every output word and the clock of
word 0 are compared with the model.

========================== ====================== ==================================================
test                       small-build test       on the large build
========================== ====================== ==================================================
tb_large_bc0_early         tb_bc0_early           the same case
tb_large_resync_ctrl       tb_resync_ctrl         all 16 links requalify after ``CTRL.RESYNC``
tb_large_resync_bc0_error  tb_resync_bc0_error    all 16 links requalify after the misplaced bc0
tb_large_bc0_late          tb_bc0_late            the same case, and ``tb_large_bc0_late_ocr`` with
                                                  ``+late_ocr`` as in ``tb_bc0_late_ocr``
tb_large_bc0_shift_on_slot tb_bc0_shift_on_slot   the same case, at frame offset 23
tb_large_bc0_late_far      tb_bc0_late_far        the same case
tb_large_bc0_late_past     tb_bc0_late_past       all 16 links hunt through the orbit that runs
                                                  ahead of the source
tb_large_mem_single        tb_mem_single          the event buffer flip goes to one of the 13 track
                                                  and hadronic links
tb_large_mem_double        tb_mem_double          the event buffer words are objects whose loss
                                                  changes an output word, on link 0 and on a
                                                  link from 9 up
tb_large_mem_late_row      tb_mem_late_row        the late link is drawn from all 16
tb_large_mem_scrub         tb_mem_scrub           the down link is the muon link, 15
tb_large_mem_unread        tb_mem_unread          the masked link is drawn from links 1 to 15
tb_large_mem_masked        tb_mem_masked          the masked link is drawn from all 16
tb_large_mem_abandoned     tb_mem_abandoned       the link is drawn from all 16
tb_large_mem_rejected      tb_mem_rejected        the link is drawn from all 16
========================== ====================== ==================================================

The bc0 tests needed more time on the large build. Its closing reads of the status registers, 143
against 55 on the small build, take longer than the 8,000 clocks that these tests allowed after
the resynchronization. Their first runs on the large build passed every check up to those reads
and then stopped at the watchdog, so the bc0 tests, and ``tb_mem_masked`` with the same limit
counted from 130 slots after its flip, now allow 16,000 clocks on the large build.

``tb_large_mem_double`` also picks its two event buffer words differently. The small build's test
flips the first object of link 0 and the second of link 2, and a lost object there often changes
no output word, so only the ``ecc`` bit and ``EB_UNCORRECTABLE`` show the error, and both count
the event once for the two words. The large-build test instead takes the first object of link 0
whose loss changes an output word of the event, and the first such object of the first link from
link 9 up that has one. It finds them by running the model on the source payload with and without
each object. A word that the block fails to drop then shows in the comparison with the model. The
second word is on link 9 at seed 146, on link 10 at seed 158 and on EM link 13 at seed 157, where
no hadronic cluster of the event changes the output. The test fails when no link has such an
object.

The runs below come from two builds of ``tb_large``, one for the first nine tests of the table and
one for the other seven (``make test TEST_FILTER=<the test names> JOBS=3``), with the wall time
of each simulation as Verilator reports it. The machine was loaded two to three times over. The
builds took 554 s and 490 s, and their 25 and 21 runs took 430 s and 495 s of CPU time at three
jobs. ``tb_large_mem_double`` was run again on a third build after its change of picks
(``make test TEST_FILTER='tb_large_mem_double*' JOBS=3``), and its row is from that run. The rows
of ``tb_large_mem_unread``, ``tb_large_mem_masked``, ``tb_large_mem_abandoned`` and
``tb_large_mem_rejected`` are of these tests before they kept their flipped words unwritten until
the scrubber had read them. In that form all 12 of their lines passed on one more build
(``make test TEST_FILTER='tb_large_mem_unread*,tb_large_mem_abandoned*,tb_large_mem_rejected*,tb_large_mem_masked*'
JOBS=3``), whose run times are not in the table.

========================== ============= ========== ==================
test                       seeds         result     wall time per run
========================== ============= ========== ==================
tb_large_bc0_early         141, 147, 148 3 passed   52 s to 59 s
tb_large_resync_ctrl       142, 149, 150 3 passed   30 s to 32 s
tb_large_resync_bc0_error  143, 151, 152 3 passed   29 s to 32 s
tb_large_bc0_late          144, 153, 154 3 passed   30 s to 34 s
tb_large_bc0_late_ocr      159           passed     34 s
tb_large_mem_single        145, 155, 156 3 passed   5 s
tb_large_mem_double        146, 157, 158 3 passed   4 s to 5 s
tb_large_mem_late_row      160, 161, 162 3 passed   6 s
tb_large_mem_scrub         163, 164, 165 3 passed   10 s to 11 s
tb_large_bc0_shift_on_slot 166, 167, 168 3 passed   25 s to 30 s
tb_large_bc0_late_far      169, 170, 171 3 passed   36 s to 41 s
tb_large_bc0_late_past     172, 173, 174 3 passed   59 s to 63 s
tb_large_mem_unread        175, 176, 177 3 passed   5 s
tb_large_mem_masked        178, 179, 180 3 passed   24 s to 30 s
tb_large_mem_abandoned     181, 182, 183 3 passed   4 s to 6 s
tb_large_mem_rejected      184, 185, 186 3 passed   4 s to 5 s
========================== ============= ========== ==================

The recovery on the large build is that of the small build. After ``CTRL.RESYNC`` and after the
misplaced bc0 all 16 links are delivered bit-exact again 5 slots after the resynchronization, with
``QUAL_COUNT`` at 4, and after the ``ocr_i`` of ``tb_large_bc0_late_past`` 6 slots after the
orbit start that follows it, at every seed. Over these seeds the event buffer flips reach every
link but link 4, for example EM link 14 through the rejected frame of
``tb_large_mem_rejected_seed185``. The output buffer flips hit the same words as on the small
build, because the output buffers are the same in both builds.

Each of these tests was also run on a copy of the tree with a changed expectation, at two of its
seeds (one for ``tb_large_bc0_late_ocr``), and failed on that expectation (``make test`` with the
names in ``TEST_FILTER``). At the first seed the test's own expected value was changed: 3
resynchronizations instead of 2 in the bc0 tests, the resync bit on one more new-phase slot, one
count more or less in a planned memory counter, and in ``tb_large_mem_double`` no late error bit of
output link 1 in the event of source slot 24. Each run failed on that check alone. At the second
seed the model was told something other than what the block saw: the bc0 of orbit 1 one clock later,
no early or misplaced bc0, no ``CTRL.RESYNC`` write, no ``ocr_i`` pulse, or no flip of one buffer.
Those runs failed against the model, on ``out_valid_o`` and ``out_ctrl_o``, on output words, on an
overdue event, on the verdicts of clean frames or on a counter read over APB. Two such runs passed,
and neither points at the block. An early bc0 moved by one clock in ``tb_large_bc0_early_seed147``
stays in the same slot and requests the same resynchronization, so no output changes, and the test
failed on ``BC0_ERRORS`` once the model was given no early bc0 at all. In
``tb_large_mem_double_seed157`` and ``_seed158``, still with the picks of the small build's test,
the model was not told of the double-bit error on link 9 and on link 0 respectively, and the runs
passed, because the object that the block drops changes no output word (Known issues, section Known
weaknesses). This is why ``tb_large_mem_double`` now picks objects whose loss changes the output.
With the new picks, a copy whose model was not told of the second word's error (seeds 146 and 158)
or of the first word's (seed 157) failed on 18, 8 and 34 of the event's 132 output words.

Seeds of the large-build tests
------------------------------

Every large-build test runs at three seeds in ``make test``, apart from ``tb_large_bc0_late_ocr``,
the ``+late_ocr`` variant of ``tb_large_bc0_late``, at one, and the crossing tests, which run once
at each of two ``pclk_i`` periods (Register block crossings). The first line of each test keeps its
original seed, and the others are named after their seed (for example ``tb_large_smoke_seed116``).
The seed draws the generated events, the bit flips and, through ``+verilator+seed`` set to the same
value, the random initial state. The directed events of ``tb_large_corners``, ``tb_large_full_halo``
and ``tb_large_clamp_chain`` do not depend on it, but their other slots do. The seeds 116 to 140
were new when they were added, one per test line. The results below are from one build of
``tb_large`` (``make test TEST_FILTER='tb_large_*' JOBS=4``), with the wall time of each simulation
as Verilator reports it.

========================= ============= ========== ==================
test                      seeds         result     wall time per run
========================= ============= ========== ==================
tb_large_smoke            20, 116, 117  3 passed   7 s to 8 s
tb_large_occupancy        21, 32, 118   3 passed   7 s to 8 s
tb_large_edges            22, 33, 119   3 passed   6 s to 9 s
tb_large_corners          23, 120, 121  3 passed   8 s to 9 s
tb_large_full_region      24, 101, 122  3 passed   6 s to 8 s
tb_large_full_halo        25, 123, 124  3 passed   7 s to 8 s
tb_large_clamp_chain      26, 125, 126  3 passed   5 s to 8 s
tb_large_link_faults      27, 103, 127  3 passed   8 s to 10 s
tb_large_skew_sweep       28, 128, 129  3 passed   8 s to 10 s
tb_large_commit_traffic   29, 130, 131  3 passed   38 s to 52 s
tb_large_core_reset       30, 132, 133  3 passed   11 s to 12 s
tb_large_apb_reset        31, 134, 135  3 passed   8 s to 9 s
tb_large_reset_reads      34, 136, 137  3 passed   10 s to 13 s
tb_large_mem_unplaced     43, 44, 138   3 passed   7 s to 9 s
tb_large_output_full      45, 139, 140  3 passed   7 s to 8 s
========================= ============= ========== ==================

The build took 874 s of wall time and 1,091 s of CPU time, with the machine loaded about twice
over. The 25 runs at seeds 116 to 140 took 294 s of wall time and 207 s of CPU time together, and
all 45 runs finished 142 s after the build at four jobs. ``tb_large_commit_traffic`` is the
longest run at every seed.

Before these lines were added, every large-build test was also run by hand at seeds 101 to 105
(75 runs), and the twelve tests other than the three directed ones at seeds 106 to 115 (120 runs),
calling the simulation binary directly with the arguments and the pass rule of
``scripts/run_tests.py``. These were one-off runs without a make target. Any of them can be
repeated by adding its line to ``dv/tb/tests.txt`` and running ``make test`` with its name in
``TEST_FILTER``. All of those runs passed. Two of them stay as tests.
``tb_large_full_region_seed101`` puts its full regions in regions 4, 5 and 6 of the middle row
among others, which seed 24 never picks, and ``tb_large_link_faults_seed103`` draws its CRC bit
flips and its generated events from another seed.

Recovery and load tests
=======================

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
tb_bc0_late_past      The bc0 of the second orbit is 19,602 clocks late, half an orbit, so it
                      is not the late bc0 of its orbit. The missed orbit start and the
                      resynchronization on the bc0 both increment the orbit number, which
                      then runs one above the source's count, until an ``ocr_i`` pulse in the
                      middle of that orbit brings both back to 0 at the next orbit start.
tb_bc0_late_past_skip The same with the bc0 26,000 clocks late, so the first new-phase slot
                      would start 62 clocks after the last old-phase one and is skipped.
tb_bc0_shift_on_slot  The bc0 of the second orbit is late by the frame offset plus 66 clocks,
                      so the resynchronization falls on the clock where old-phase slot 1 of
                      the missed orbit is due. That slot must not start and the new-phase
                      slot 0 must not be skipped. Slot starts, slot indexes, crossing IDs and
                      the skipped and resync bits within three slots of the resynchronization
                      are checked against the schedule, and so are ``SKIPPED`` and
                      ``RESYNCS``. Frame offset 23, and 0 and 65 with ``+frame_offset`` in
                      the tests ending in ``_f0`` and ``_f65``.
                      ``tb_bc0_shift_before_slot`` and ``tb_bc0_shift_after_slot`` move the
                      bc0 one clock earlier and later, the earlier one at frame offsets 23
                      and 0 only. One clock later the old-phase slot starts one clock before
                      the resynchronization, and new-phase slot 0 is skipped unless the
                      frame offset is 65.
tb_load_hadronic      Three events in four carry 24 hadronic clusters in the core of every
                      region, 72 over links 2 and 3, and a track on every word of links 0
                      and 1. Every event must be bit-exact.
tb_commit_after_reset Four core resets, each with a new link masked in the shadow set.
                      ``CTRL.COMMIT`` written in the reset is aborted without ``PSLVERR``,
                      and with ``RESYNC`` or ``CLEAR`` it is refused with ``PSLVERR``. In
                      the window after the reset, ``COMMIT`` alone and ``COMMIT`` with
                      ``RESYNC`` may take either outcome. After the window they start a
                      commit. STATUS, ``PSLVERR`` and ``CORE_STATUS`` are checked against
                      the model, and the epoch and missing bits of the first three events
                      after the restart show which bank they use.
===================== ===================================================================

The two tests of a bc0 past half an orbit work out the timebase's orbit starts and numbers from
the source's orbit plan and the ``ocr_i`` pulse, and check the trailer orbit ID of every event
against them. Between the late bc0 and the orbit start after the ``ocr_i``, every event must carry
one more than the source sent and the model must give the verdict id on every frame that arrived
intact. ``LINK_STATE`` is read once in every slot of that orbit, between two verdicts, and must
show every link ``HUNTING``, so a single good frame would be seen as ``QUALIFYING``. The error
bits of every event are worked out from the link rules with these verdicts. Every event of that
orbit must carry the resync bit and the missing bit of every link, each link must count one lock
loss (in the old-phase slots without frames before the late bc0) and no id error, and
``CORE_STATUS`` must show the resynchronization in progress until the links qualify again after
the ``ocr_i``. In a trial with the test's own rule changed to take a bc0 exactly half an orbit
late as a late bc0, ``tb_bc0_late_past`` failed on the trailer orbit ID of every event of that
orbit.

The recovery figures below were measured with ``make test TEST_FILTER='tb_re*'``, and the last one
with ``make test TEST_FILTER='tb_bc0_late_past*'``. Each one is the number of slots against the
target of 594. With ``QUAL_COUNT`` at 4 a link is delivered again in the fifth slot, and at 255 in
the 256th, so even the largest qualification count stays well within one orbit. After the
``ocr_i`` it takes one slot more, because the last slot before the orbit start still gets the
verdict id and does not count towards the qualification.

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
tb_bc0_late_past      all links after the orbit start that       6
                      follows ``ocr_i``
===================== ========================================== =======

Resets, clock phases and seeds
==============================

APB reset window
----------------

``tb_apb_reset_window`` drives APB transfers edge by edge over an APB reset while traffic runs on
the small build. We number the ``pclk_i`` edges from the one on which ``presetn_i`` is released
(edge 0). ``PREADY`` must be low on every edge from the assertion of the reset up to edge 3,
whether or not a transfer is in progress. An access to an APB-domain register that is set up by
edge 3 completes at edge 4, and one set up later completes without wait states. For example, a
read set up at edge 1 waits on edges 2 and 3 and completes at edge 4, and a read set up at edge 4
completes at edge 5. Read data and ``PSLVERR`` come from the model after its own APB reset.

======================================= ================ ===========================================
transfer                                reset, setup     checks
======================================= ================ ===========================================
read of ``LINK_QUAL``, written with a   3 cycles, edges  reset value from the model
new value before each reset             -1 to 5
write of ``NEUTRAL_PT_MIN``             3 cycles, edges  ``PSLVERR`` from the model, the value read
                                        -1 to 5          back once the domain is out of reset
read of ``STATUS``                      1 cycle, edge 1  model value
read and write of ``LINK_QUAL``         6 cycles, edges  model value, the write read back
                                        -4 and 3
read of ``ID``                          2 cycles, edge 0 ``0x42504601``
reads of ``CORE_STATUS`` and ``EVENTS`` 2 and 3 cycles,  low to edge 3, then the wait states of the
                                        edges 1 and 4    core handshake, and the model value at the
                                                         setup or at the completion
======================================= ================ ===========================================

``presetn_i`` is released on a ``pclk_i`` edge in every case, because the specification counts the
window in cycles from the release. Built against the register block of the previous revision,
whose window ended after two cycles, the test reports ``PREADY`` high at edge 3 in every transfer
but the ``CORE_STATUS`` read, which still waits for the core handshake there.

Register block crossings
------------------------

The crossing tests (``dv/tb/bpf_tb_crossing.svh``) take the cases of the register block's
crossing testbench (Tests) to the whole block in traffic, on both builds, the large one as
``tb_large_*`` with seeds of its own. Each test runs at a ``pclk_i`` period of 10 ns (the name ends
in ``_10ns``) and of 1.37 ns (``_fast_apb``). Every APB reset starts and ends between ``pclk_i``
edges, and the model takes the reset when it asserts. As in every top-level test, every output
word is compared with the model.

====================== ===========================================================================
test                   case and checks
====================== ===========================================================================
tb_apb_reset_commit    A commit written 20 clocks after a flip waits out the 640-clock guard, and
                       an APB reset of three ``pclk_i`` cycles comes 0.03 and 0.53 of a period
                       after the edge that completes the write, so that only the core holds the
                       commit. ``STATUS`` must read zero after the reset, and ``CORE_STATUS``
                       must show ``ABORT_APB`` with the old epoch then, after the guard and after
                       the next orbit start. A completed commit between the two cuts flips at its
                       orbit start, so the epoch of the events must change exactly once.
tb_apb_reset_request   ``CLEAR``, then an APB reset of three cycles 0.01 and 0.78 of a period
                       after the edge that completes the write. ``RESYNCS`` must read zero in the
                       first access after the reset, and two slots later ``RESYNCS``,
                       ``BC0_ERRORS``, ``SKIPPED`` and, in the first round, every link, region
                       and memory counter and ``JET_OVERFLOW`` and ``TAU_OVERFLOW`` must read
                       zero, and ``EVENTS`` must count only events sent after the ``CLEAR``.
                       Then ``RESYNC`` with every link ``ACTIVE``, the same reset, and a bc0 pulse
                       on a slot boundary off the orbit phase about 60 clocks after the write.
                       That pulse must perform the resynchronization (no link ``ACTIVE``,
                       ``RESYNCS`` one up, no bc0 error), and the links must qualify again.
tb_apb_reset_short     APB resets of 150 ps and 300 ps from 20 ps after a core clock edge, with
                       the next ``pclk_i`` edge 0 to 0.5 ns after the release. Five slots after a
                       ``CLEAR`` such a reset must leave ``EVENTS`` counting on from the
                       ``CLEAR``. Five slots after a ``RESYNC``, which a bc0 pulse performs, a bc0
                       pulse off the orbit phase four slots after the reset must count as a bc0
                       error and perform nothing (``RESYNCS`` one up in all, every link
                       ``ACTIVE``).
tb_ctrl_back_to_back   Two ``CLEAR`` writes, the second set up on the edge after the first
                       completes, must leave ``RESYNCS`` and ``BC0_ERRORS`` at zero and
                       ``EVENTS`` counting from the second. Two ``RESYNC`` writes before one bc0
                       pulse off the orbit phase must give one resynchronization and no bc0
                       error, and the links must qualify again. At the run's period, then at
                       1.6, 1.37 and 1.0 ns.
tb_core_read_apb_reset Reads of ``LINK_STATE`` with every link ``ACTIVE``, held by the master
                       through an APB reset of 0.3, 0.7 and 3 ns from 3.5 and 6.5 ns after their
                       setup edge, at the run's period and at 1.37, 2.268 and 4 ns. ``PREADY``
                       must stay low on the three ``pclk_i`` edges after the release, and the read
                       must complete without ``PSLVERR`` and with the link states, and so must
                       the next read.
tb_apb_reset_held      A ``RESYNC`` write with every link ``ACTIVE``, held by the master through
_resync                an APB reset that falls after the core has taken the request and before
                       the write would complete (32.3 ns after the setup edge at 10 ns, 9.1 ns
                       at 1.37 ns, at least 150 ps from any edge). A bc0 pulse off the orbit
                       phase on the first slot boundary 60 clocks after the reset performs the
                       resynchronization, and the reset ends 100 clocks later. The held write
                       must complete without ``PSLVERR`` no earlier than the fourth ``pclk_i``
                       edge after the release, ``RESYNCS`` must be one higher, ``BC0_ERRORS``
                       unchanged, and the links must qualify again. After the regular bc0 one
                       orbit later ``RESYNCS`` must still be one higher, every link must stay
                       ``ACTIVE``, and the first 8 events after it must match the model with no
                       link missing and no resync bit. The model takes the request when the
                       reset asserts.
====================== ===========================================================================

Clock phases
------------

The testbench takes ``+pclk_start_ps=N``, the time in ps for which ``pclk_i`` stays low before it
starts (3,300 by default), and ``+pclk_half_ps=N``, the half period in ps (4,885 by default, a
period of 9.77 ns). The reset window of the commit tests, the window of
``cp_apb_after_core_reset`` and the read window of ``tb_large_reset_reads`` follow the period.
Note that a phase alone hardly moves the
change-over in ``tb_commit_after_reset``. Every case of that test starts on the ``pclk_i`` edge
that ends an APB transfer, so the release of ``rst_ni`` always falls at nearly the same point of a
``pclk_i`` period, and a phase moves that point by less than one core clock.
``tb_commit_window_sweep`` therefore starts each case 0 to 4 core clocks later, which walks the
release over a whole ``pclk_i`` period, and writes ``CTRL`` at every core clock from 0 to 11 after
the release (``COMMIT`` alone at even delays, with ``RESYNC`` at odd ones). With a ``pclk_i``
period above five core clocks the start moves in steps of a quarter period instead. The outcomes
allowed are those of ``tb_commit_after_reset``. Both tests also run at ``+pclk_start_ps`` 4,300,
6,800, 9,500 and 12,100, as tests named with ``_pclk`` and the value.

The two commit tests and ``tb_apb_reset_window`` also run at ``pclk_i`` periods of 1.37 ns and
100 ns, as tests ending in ``_fast_apb`` and ``_slow_apb``. When the window is longer than 33 core
clocks, ``tb_commit_after_reset`` lengthens its delay step so that the last delay falls at least
8 clocks after the window, and the commit tests hold the core reset for at least 10 ``pclk_i``
cycles (40 with writes inside the reset). At 100 ns a core-side read of the reset-window test
waits four ``pclk_i`` cycles, 176 core clocks, in which a counter steps several times, so a
counter read there may return any value between the model's values at its setup and at its
completion, as the other checked reads of the testbench allow. Before that rule the slow run
failed on an ``EVENTS`` read of 0xCC between 0xCA and 0xCE.

The figures below are of the ``.ci/run`` of commit e798f28 (``make coverage``), the same as in the
run of commit 8da46b1.
The starts are counted from the release of ``rst_ni``. In the sweep every write that started up to
21.0 ns after the release was taken as in reset and every one from 21.4 ns on as normal, at all
five phases. The change-over thus lies well inside the window of the specification, which is
57.2 ns at these clocks.

================================ ========== ======== ======== =========== ===========
test                             phase (ps) writes   taken as latest as   earliest
                                            in the   in reset in reset    normal
                                            window            (ns)        (ns)
================================ ========== ======== ======== =========== ===========
tb_commit_after_reset            3,300      6        2        16.3        34.7
tb_commit_after_reset_pclk4300   4,300      6        2        16.4        35.5
tb_commit_after_reset_pclk6800   6,800      6        2        16.6        35.8
tb_commit_after_reset_pclk9500   9,500      6        2        17.3        35.5
tb_commit_after_reset_pclk12100  12,100     6        2        16.7        35.8
tb_commit_window_sweep           3,300      60       17       20.9        21.4
tb_commit_window_sweep_pclk4300  4,300      60       17       21.0        21.6
tb_commit_window_sweep_pclk6800  6,800      60       18       20.9        21.4
tb_commit_window_sweep_pclk9500  9,500      60       17       20.9        21.6
tb_commit_window_sweep_pclk12100 12,100     60       18       20.8        21.8
tb_commit_after_reset_fast_apb   3,300      4        2        2.4         19.7
tb_commit_after_reset_slow_apb   3,300      6        0        none        141.5
tb_commit_window_sweep_fast_apb  3,300      50       25       11.6        12.8
tb_commit_window_sweep_slow_apb  3,300      60       0        none        114.0
================================ ========== ======== ======== =========== ===========

Within one sweep the change-over does move with the release. At the default phase, for example,
the latest start taken as in reset is 14.5 ns with the case start moved by one core clock and
20.9 ns with it moved by two.

Seeds
-----

We ran 22 small-build tests at the 20 new seeds 1001 to 1020, 440 runs on one build of
``tb_small``, with the simulator's random initial state drawn from the same seed
(``+verilator+seed+N``). The runs called the simulation of ``make test`` directly and applied the
pass rule of ``scripts/run_tests.py``, so no make target measured them. A run is repeated as a test
line with its seed, as for the seeds kept below. The tests were those with generated events
(``tb_occupancy``, ``tb_no_tracks``, ``tb_noise``), the directed modes (``tb_full_region``,
``tb_edges``, ``tb_largest_last``, ``tb_ties``, ``tb_alpha``), the link tests (``tb_crc_error``,
``tb_frame_errors``, ``tb_skew_sweep``, ``tb_skew_high``, ``tb_link_down``), the memory tests
(``tb_mem_single``, ``tb_mem_double``, ``tb_mem_scrub``, ``tb_mem_banks``, ``tb_mem_middle``,
``tb_mem_below_null``, ``tb_mem_unread``), ``tb_commit_after_reset`` and ``tb_apb_reset_window``.
426 runs passed. The 14 failures stay in as tests. The nine of ``tb_mem_unread`` came from a scrub
write-back of a word never written since the core reset, which the protected RAM no longer makes,
and they pass now (``make coverage``). The other five failed in their testbench and pass now that
their tests build a busy-regions event (section Memory errors at the top level).

============================ ======================== ==============================================
test                         failing seeds            seen
============================ ======================== ==============================================
tb_mem_unread                1003, 1005, 1007, 1012,  ``EB_CORRECTED`` 2 where the model counts 1
                             1016 to 1020
tb_mem_single                1011                     no region with 8 candidates in the event
                                                      chosen for the candidate flip (testbench),
                                                      passes since the test builds that event
tb_mem_double                1011                     the same
tb_mem_middle                1011                     the same
tb_mem_banks                 1010, 1020               the same
============================ ======================== ==============================================

Four passing seeds stay as tests, each the heaviest run of its test in the batch:
``tb_occupancy_seed1008`` (96 candidates in one event), and ``tb_noise_seed1018``,
``tb_edges_seed1015`` and ``tb_skew_high_seed1013`` (7,032, 3,333 and 9,226 input objects
checked).

A later batch ran the 78 small-build test lines that differ in more than their seed at the 40
seeds 2001 to 2040, 3,120 runs, with the initial state drawn from the same seed. Every run that
finished passed, and the six that hit the time-out while the machine was out of memory passed
when run again (Known issues). None of these runs is a test line.

Objects link at the top level
=============================

Every top-level test compares link 2 with the model on every clock, valid, ctrl and data, next
to the event comparison of links 0 and 1. The tests below are aimed at the objects link. For
each event the testbench also keeps the model's 66 objects words and checks them against our own
reading of the Event objects section, worked out from the event's output ranks on links 0 and 1
and the jet and tau registers of the event's epoch. The jets, the taus, ``HT``, the jet and tau
counts, both overflow flags and the scalar sum must match exactly. The missing transverse energy must lie within 2 units plus
``SS / 65536`` of the double-precision vector sum, and its direction within one phi unit wherever
the specification bounds it. The trailer must carry the event's epoch, slot, crossing, orbit and
the late error bits of the model's links 0 and 1, with a CRC computed in the testbench. Words 26
to 64 and the reserved bits must be zero. When an output buffer error has nulled a rank, only the
frame is checked, because the objects still count the lost rank.

A case of the list below counts for an event only when all 66 words of its objects frame matched
the model on time. The case is found from the model's output ranks and objects of that event, so
an input that misses its case does not count. Each test fails when one of its cases is not
reached. Every test also reads ``JET_OVERFLOW`` and ``TAU_OVERFLOW`` once only empty events are
in flight and expects the number of events sent with each overflow flag. Each case is also a test
plan cover point named after it (``OC_JET_OVERFLOW`` gives ``cp_obj_jet_overflow``), hit at the
end of a test that counted the case, and ``make coverage`` fails when one of these 83 points is
never hit.

========================== ===========================================================================
test                       case and checks
========================== ===========================================================================
tb_obj_directed            One directed event per case from slot 8 on, built from hadronic and EM
                           clusters without tracks, so that each passes as a neutral candidate of
                           unchanged pT. All directed cases below must be reached.
tb_obj_directed_large      The same events on the large build, where the full events fill 128
                           ranks.
tb_obj_random              48 generated events that cycle through empty events, 0, 5, 20 and 140
                           pile-up vertices, busy regions, ties and edges, with ``JET_SEED_PT``
                           from 0 to 120 and ``JET_PT_MIN`` from 0 to 400 drawn from the seed. An
                           empty event, an event with a jet sent and one with 8 jets or more must
                           be reached.
tb_obj_random_large        The same on the large build.
tb_obj_overflow_counter    17 seeds in slots 10, 11, 14, 40 and 41. ``JET_OVERFLOW`` is read while
                           the first events leave (between the model's values), then exactly once
                           slot 14 has left, then cleared by ``CTRL.CLEAR`` and read as 0 before
                           slot 40, and read again at the end.
tb_obj_cand_null           Two bits of a rank in the middle of the busiest region's ranks of slot
                           16, as in ``tb_mem_middle``. The output must hold a null rank with a
                           candidate after it.
tb_obj_outbuf_flip         Two bits in one output buffer word of link 0 in slot 16, of link 1 in
                           slot 20 and of both in slot 24. ``OB_UNCORRECTABLE`` must read 4, and
                           bits 30 and 29 of every link 2 trailer at the ports must equal bit 30 of
                           the trailers of links 0 and 1.
tb_obj_outbuf_flip_large   The same on the large build.
tb_obj_threshold_swap      ``JET_SEED_PT`` 40 and ``JET_PT_MIN`` 200, then 200 and 40 committed
                           1,500 clocks after the first bc0. Slots 588 to 599 hold the same four
                           clusters, whose jets differ between the two settings. The last event of
                           orbit 0 and the first of orbit 1 must both match, with different
                           epochs.
tb_obj_core_reset          A 400-clock core reset starting at word 30 of the objects frame of slot
                           20 (17 seeds), after a full event in slot 19. Link 2 must be idle on at
                           least 390 of those clocks, and at least 20 objects frames must match
                           after the new commit and the new first bc0.
tb_obj_skipped_slot        A bc0 three clocks late at the start of orbit 1 skips a slot. Exactly one
                           event carries the skipped bit, and busy-region events and jet overflow
                           events around it must match.
========================== ===========================================================================

========================== =========================================================================
case                       reached when
========================== =========================================================================
OC_PHI_<phi>               the only candidate of the event has that phi, for -720, -719, -361,
                           -360, -359, -1, 0, 1, 359, 360, 361 and 719 (12 cases)
OC_MET_ZERO                two or more candidates with a zero missing transverse energy
OC_EMPTY                   no candidate
OC_FULL_MAX_PT             every rank that the build can fill (96 small, 128 large) at pT 65535
OC_SUM_SATURATED           the scalar sum above 1,048,575
OC_MET_SATURATED           the missing transverse energy at 65535
OC_JET_SATURATED           a jet whose constituents add up above 65535
OC_JET_SEAM                two constituents of one jet on both sides of the phi seam
OC_DETA_92                 two seeds 92 apart in eta with ``|dphi| <= 10``
OC_DETA_300                two seeds 300 apart in eta with ``|dphi| <= 10``
OC_DPHI_92_SEAM            two seeds 92 apart in phi across the seam, equal eta
OC_DETA_91_IN              a member 91 from its seed in eta with ``|dphi| <= 10``
OC_DPHI_91_SEAM_IN         a member 91 from its seed in phi across the seam
OC_TWO_CONES               a member also in the cone of a later jet seeded before it
OC_PAIR_SEED_MEMBER        a seed at an even rank and its member at the next rank
OC_SEEDS_CONSECUTIVE       seeds in two consecutive rank pairs
OC_MEMBER_NEXT_PAIR        a member in the rank pair after its seed's pair
OC_EQUAL_PT_JETS           two jets sent with equal pT
OC_BELOW_SEED              an unclustered candidate below ``JET_SEED_PT``
OC_JETS_16                 16 jets and no overflow
OC_JET_OVERFLOW            the jet overflow flag
OC_PT_MIN_EXACT            a jet at exactly ``JET_PT_MIN``
OC_PT_MIN_BELOW            a jet one unit below ``JET_PT_MIN``
OC_LAST_IN_NEXT_CONE       the last rank of a full event in the cone of a seed of the next slot
OC_SEED_OVERLAP            a seed at the position of a seed of the event in the slot before
OC_JETS_SENT               at least one jet sent
OC_MANY_JETS               8 jets or more
OC_NULL_MID                a null rank with a candidate at a later rank
OC_LATE_LINK0              the late error bit of link 0
OC_LATE_LINK1              the late error bit of link 1
OC_OBJECTS_BEFORE_BUFFER   a late error whose lost rank changes the objects, so they were taken
                           before the output buffer
OC_BANK_MATTERS            the other bank's thresholds would give other jets
OC_EPOCH_FLIP              an epoch differing from the event in the slot before
OC_SKIPPED                 the skipped bit in the error word
OC_RESET_CUT               link 2 valid without ctrl on the clock before a core reset
OC_RESET_IDLE              link 2 idle over the core reset
OC_AFTER_RESET             matched objects frames after the core reset
OC_OVERFLOW_READ           ``JET_OVERFLOW`` read equal to the events sent with the flag
OC_OVERFLOW_CLEARED        ``JET_OVERFLOW`` read as 0 after ``CTRL.CLEAR``
========================== =========================================================================

``make test TEST_FILTER='tb_obj_*'`` passed all 11 tests, with no difference on any link and every
required case reached. The random tests drew ``JET_SEED_PT`` 30 and ``JET_PT_MIN`` 302 (small)
and 114 and 91 (large). The longest runs are ``tb_obj_skipped_slot`` and
``tb_obj_threshold_swap``, which cross an orbit start and took 24 and 26 s of simulation.

Hadronic taus
-------------

The tau tests build each scene from tracks, EM clusters, hadronic clusters and muons around a
seed, one scene per event from slot 8 on, with empty events in between and after. Every track has
quality 4 and z0 0, so the vertex is at 0 and every track is kept. All three link limits are 1,
so a cluster two units from a track stays a photon or a neutral hadron, and an electron or a muon
is a track with an EM cluster or a muon on its own position. Every ``PU_MEDIAN`` is 0xF00000 and
every ``PU_INVRMS`` 0xFFFF. This gives every neutral with a track within dR 0.4 the weight 256,
so photons and neutral hadrons keep their ET as pT and a photon can be placed at an exact pT.

Each scene also names the taus it is built for, and the test fails when link 2 sends other taus
for that event, even when the design and the model agree. The taus are written as one token per
tau word in sort order: the decay mode, the sign of the charge and an ``i`` when the isolation bit
is set, followed by ``overflow`` when the tau overflow flag is set. For example ``1-i 0+`` is an
isolated negative tau with a neutral pion followed by a positive one-prong tau that is not
isolated, and an empty list means no tau.

========================== ===========================================================================
test                       scenes and checks
========================== ===========================================================================
tb_obj_tau_prongs          Reset values. One prong, then photons of pT 9 and 10 next to it. The
                           example of the Hadronic taus section (tau pT 96, isolation 44, decay mode
                           1, negative, isolation bit clear). Three prongs of charge sum +1 (with a neutral hadron in
                           the cone that puts the isolation exactly on the bound), -1, +3 and -3,
                           and three prongs with a fourth hadron outside the signal cone. Two, four
                           and five hadrons, where the first three of the four and all five add up
                           to +1, so a count that stops at 3 would make a tau. An electron, and a
                           muon, next to a one-prong tau. A photon seed with its hadron two ranks
                           behind it.
tb_obj_tau_thresholds      ``TAU_SIGNAL_DR2`` 60000, ``TAU_PT_MIN`` 100, ``TAU_PI0_PT`` 25,
                           ``TAU_ISO`` 40 and ``JET_PT_MIN`` 250. Tau pT 100 and 99, from one
                           hadron and from a hadron with a photon. Photons of 24 and 25. Isolation
                           20 and 21 at tau pT 128. Three prongs with one prong at dr2 8402, which
                           is in the signal cone only when the register acts as 8403. Charged and
                           photon pT adding up above 65535, the only scene whose jet is sent.
tb_obj_tau_cone_edge       ``TAU_SIGNAL_DR2`` 400. Hadrons at dr2 400 and 401 along eta and along
                           phi, photons at 400 and 401, and a hadron 82 in phi from an older seed
                           and 18 from a younger one, which counts for the older jet only.
tb_obj_tau_overflow        Reset values. 8, 9, 16 and 17 one-prong taus in slots 10 to 13, 8 taus
                           and a jet of two hadrons in slot 14, 17 neutral seeds in slot 15, then 9
                           and 12 taus in slots 40 and 41. ``TAU_OVERFLOW`` is read while slot 11
                           leaves, and must read exactly 3 (``JET_OVERFLOW`` 2) once slot 15 has
                           left. ``CTRL.CLEAR`` before slot 40 must bring it to 0, and it must read
                           2 at the end.
tb_obj_tau_order           Reset values. Two jets whose taus come in the other order. Two taus of
                           equal pT 150, whose jets are sent in the other order, in creation order.
                           Five jets created in falling seed pT whose taus rise. One tau between
                           jets that are not taus.
tb_obj_tau_seam            Reset values. Three prongs with the seed at phi 715 and a prong at -715,
                           photons across the seam on either side, and hadrons at dr2 400 (in) and
                           529 (out) across the seam from a seed at phi -720.
tb_obj_tau_swap            ``TAU_SIGNAL_DR2`` 400, ``TAU_PT_MIN`` 80, ``TAU_PI0_PT`` 10 and
                           ``TAU_ISO`` 64, then 60000, 120, 30 and 10 committed 1,500 clocks after
                           the first bc0 while slots 20 to 39 hold a scene of two taus. The commit
                           must complete before slot 39 starts. Slots 588 to 599 hold the same
                           scene, which gives two taus with the first bank and one with the second.
                           The last event of orbit 0 and the first of orbit 1 must both match, with
                           different epochs.
========================== ===========================================================================

Every test above also runs on the large build under the same name with ``_large`` appended, and
the scenes sit at eta 0 or at eta -100 and 100, inside row 1 of the large build.

In the cases below a near tau is a jet that passes every tau rule except the one the case is
about. The distances are those to the jet's seed, and ``D`` is ``min(TAU_SIGNAL_DR2, 8403)``.

========================== ============================================================= =====================
case                       reached when                                                  test
========================== ============================================================= =====================
OC_TAU_ONE_PRONG           a tau of decay mode 0                                         tb_obj_tau_prongs
OC_TAU_PI0_BELOW           a one-prong tau with photon pT ``TAU_PI0_PT - 1``             tb_obj_tau_prongs
OC_TAU_PI0_EXACT           a tau with photon pT ``TAU_PI0_PT`` and one prong             tb_obj_tau_prongs
OC_TAU_THREE_PLUS          a three-prong tau of charge sum +1                            tb_obj_tau_prongs
OC_TAU_THREE_MINUS         a three-prong tau of charge sum -1                            tb_obj_tau_prongs
OC_TAU_CHARGE_P3           a near tau with three hadrons of charge sum +3                tb_obj_tau_prongs
OC_TAU_CHARGE_M3           a near tau with three hadrons of charge sum -3                tb_obj_tau_prongs
OC_TAU_TWO_HADRONS         a near tau with two hadrons                                   tb_obj_tau_prongs
OC_TAU_FOUR_HADRONS        a near tau with four hadrons, the first three adding up to    tb_obj_tau_prongs
                           +1 or -1
OC_TAU_FIVE_HADRONS        a near tau with five hadrons of charge sum +1 or -1           tb_obj_tau_prongs
OC_TAU_ELECTRON            a near tau with an electron in the signal cone                tb_obj_tau_prongs
OC_TAU_MUON                a near tau with a muon in the signal cone                     tb_obj_tau_prongs
OC_TAU_NEUTRAL             a tau with a neutral hadron in its signal cone                tb_obj_tau_prongs
OC_TAU_OUTER_HADRON        a tau with a hadron of its jet outside the signal cone        tb_obj_tau_prongs
OC_TAU_CONE_EDGE           a hadron of a jet at dr2 ``D``                                tb_obj_tau_cone_edge
OC_TAU_CONE_OUTSIDE        a hadron of a jet at dr2 ``D + 1``                            tb_obj_tau_cone_edge
OC_TAU_OTHER_CONE          a hadron of one jet within ``D`` of another jet's seed        tb_obj_tau_cone_edge
OC_TAU_ISO_EXACT           a tau with ``256 x I = TAU_ISO x PT`` and ``I > 0``           tb_obj_tau_thresholds
OC_TAU_ISO_OVER            a tau whose isolation is one unit over the bound              tb_obj_tau_thresholds
OC_TAU_PT_MIN_EXACT        a tau of pT ``TAU_PT_MIN``                                    tb_obj_tau_thresholds
OC_TAU_PT_MIN_BELOW        a near tau of pT ``TAU_PT_MIN - 1``                           tb_obj_tau_thresholds
OC_TAU_PT_SATURATED        a tau whose charged and photon pT add up above 65535          tb_obj_tau_thresholds
OC_TAU_WIDE_CONE           ``TAU_SIGNAL_DR2`` above 8403 and a prong of a tau at dr2     tb_obj_tau_thresholds
                           above 8191
OC_TAU_UNSENT_JET          a tau whose jet is below ``JET_PT_MIN``                       tb_obj_tau_thresholds
OC_TAU_EIGHT               exactly 8 taus                                                tb_obj_tau_overflow
OC_TAU_OVERFLOW            the tau overflow flag                                         tb_obj_tau_overflow
OC_TAU_OVERFLOW_READ       ``TAU_OVERFLOW`` read equal to the events sent with the flag  tb_obj_tau_overflow
OC_TAU_OVERFLOW_CLEARED    ``TAU_OVERFLOW`` read as 0 after ``CTRL.CLEAR``               tb_obj_tau_overflow
OC_TAU_ORDER               a tau sent before another whose jet has the higher pT         tb_obj_tau_order
OC_TAU_EQUAL_PT            two taus sent with equal pT                                   tb_obj_tau_order
OC_TAU_PHOTON_SEED         a tau whose seed is a photon                                  tb_obj_tau_prongs
OC_TAU_SEAM                a prong in the signal cone across the phi seam from its seed  tb_obj_tau_seam
OC_TAU_BANK_MATTERS        the other bank's tau registers would give other taus          tb_obj_tau_swap
========================== ============================================================= =====================

``make test TEST_FILTER='tb_obj_*'`` passed all 25 objects tests, the 14 tau tests among them, with
no difference on any link, the taus of every scene as built and every required case reached. The
generated events of ``tb_obj_random`` and ``tb_obj_random_large`` matched our reading of the tau
rules as well, and reached 16 of the tau cases, the tau overflow flag among them.
``tb_obj_tau_swap`` crosses an orbit start and took 29 s (small) and 57 s (large) of simulation,
and the other tau tests took 3 to 11 s. ``tb_register_map``, ``tb_unused_bits``,
``tb_cover_apb``, ``tb_core_reset_state``, ``tb_core_read_at_reset`` and ``tb_large_apb_reset``
passed with the tau registers in the testbench's register map.

Displaced tracks at the top level
=================================

The displaced-track tests build their scenes from tracks of chosen d0, one scene per event from
slot 8 on, with empty events between and after the scenes. Every word of the three links is
compared with the model as in every other test. The testbench also checks each event against our
own reading of the Displaced tracks and Pile-up weighting sections of the interface
specification, using the settings of the bank of the event's epoch:

* Every charged candidate is traced back to its track by pT, eta, phi, z0 and charge, and its
  bit 1 must equal ``m > DISP_D0`` for the magnitude ``m`` of the track's d0 (-1024 counts as
  1023). A candidate that a displaced and a prompt track could both have made is skipped. Neutral
  candidates must have bit 1 clear, and every candidate bit 0.
* In a directed event every track must give exactly one charged candidate when the keep rule
  keeps it and none otherwise, with ``DISP_ZCUT`` for a displaced track and ``PU_ZCUT`` for a
  prompt one around the vertex of the event's vertex word.
* The displaced count of every jet word sent on link 2 must equal the number of displaced
  constituents of our own jets of the event's ranks, saturated at 15. Our jets also count them in
  the check of the model's objects words (Objects link at the top level).
* The overflow bits of every directed event must follow the region store rules.

The first two checks also run on the model's words of links 0 and 1, so the model is held to our
reading of the rules as well.

A scene that is built for a property fails its test when the property does not show, even when
the design and the model agree. The neutral scenes come in three events: with a displaced track
of pT 200 within dR 0.4 of the neutral but outside the link limit, without it, and with the same
track prompt. The neutral's candidate word must be the same in the first two events and differ in
the third. The linking scenes run with every ``PU_MEDIAN`` at 0xF00000 and every ``PU_INVRMS`` at
0xFFFF, so a neutral with a prompt neighbour gets the weight 256. The neutral's pT plus the pT of
the displaced hadron linked to its cluster must then equal the cluster's ET at the ports.

========================== ===========================================================================
test                       scenes and checks
========================== ===========================================================================
tb_disp_d0_edges           ``DISP_D0`` 10. Three events, in phi sectors 0, 1 and 2 and in eta rows
                           0, 1 and 2 of the large build, each with tracks of d0 -1024, -1023,
                           -1022, -11, -10, -9, 0, 9, 10, 11, 1022 and 1023 at the vertex.
tb_disp_release            Reset values. The same three scenes at ``DISP_D0`` 1023, then six
                           generated events at 6 pile-up vertices whose tracks carry random bits
                           10:0, each followed by its twin with those bits cleared. Each twin must
                           give the same words as its event on all three links (trailers aside),
                           and no candidate may carry bit 1.
tb_disp_pileup             ``DISP_D0`` 50 and ``DISP_ZCUT`` 60. Eight displaced tracks of pT 80 at
                           z0 120 and a pile-up vertex of five tracks of pT 8 at z0 -100: the vertex
                           word must give z 120 with the fraction flag clear, the eight tracks must
                           come out flagged and the pile-up tracks removed. Displaced and prompt
                           tracks of quality 0 on both edges of both windows, and 5 units outside
                           the prompt window, at vertex z 0 with the fraction flag clear and set
                           and at z -37 with it set. An event with only tracks of quality 0, so
                           no vertex. Neutral scenes in one region (neutral at phi 0), with the
                           displaced track's halo copy in the neutral's region (neutral at phi
                           280, track at phi 235) and across the phi seam (neutral at -700, track
                           at 705).
tb_disp_linking            ``DISP_D0`` 50, weights forced to 256. A displaced track of pT 120 linked
                           to a cluster of ET 300. A displaced muon and a displaced electron. A
                           displaced track in sector 1 (phi 235) linked through its halo copy to a
                           cluster at phi 250, and one at phi 715 linked across the seam to a
                           cluster at -710.
tb_disp_jets               ``DISP_D0`` 50. Jets of 18 and 16 displaced constituents (displaced count
                           15), of 15 displaced and 3 prompt (15) and of 5 displaced and 4 prompt
                           (5). Then 40 displaced tracks in the core of one region in two
                           consecutive events, and the same tracks prompt in the next: the
                           region's overflow bit must be set in all three, with 32, 32 and 0
                           flagged candidates.
tb_disp_swap               ``DISP_D0`` 40 and ``DISP_ZCUT`` 150, then 150 and 40 committed 1,500
                           clocks after the first bc0 while slots 20 to 39 hold a scene of five
                           tracks whose keep and flag outcomes differ between the two banks. The
                           commit must complete before slot 39 starts. Slots 588 to 599 hold the
                           same scene, and the last event of orbit 0 and the first of orbit 1 must
                           both match, with different epochs.
tb_disp_random             40 generated events with a mean of two long-lived decays each
                           (``displaced_x10`` 20), 0 to 15 pile-up vertices, and ``DISP_D0`` from 5
                           to 200 and ``DISP_ZCUT`` from 20 to 400 drawn from the seed.
========================== ===========================================================================

Every test above also runs on the large build under the same name with ``_large`` appended.

Each case below counts for an event only when all words of its three links matched the model, and
each test fails when one of its cases is not reached. Each case is also a test plan cover point
named after it (``DC_HARD_SCATTER`` gives ``cp_disp_hard_scatter``), hit at the end of a test that
counted the case. In the window cases ``z`` and ``f`` come from the vertex word, and ``D`` is
``DISP_ZCUT``.

========================== ============================================================= =====================
case                       reached when                                                  test
========================== ============================================================= =====================
DC_D0_M1024                a track of d0 -1024 flagged, ``DISP_D0`` below 1023           tb_disp_d0_edges
DC_D0_M1023                the same for d0 -1023                                         tb_disp_d0_edges
DC_D0_P1023                the same for d0 1023                                          tb_disp_d0_edges
DC_D0_M1024_RESET          a track of d0 -1024 not flagged at ``DISP_D0`` 1023           tb_disp_release
DC_D0_BELOW_POS, _NEG      ``|d0| = DISP_D0 - 1``, positive and negative d0              tb_disp_d0_edges,
                                                                                         tb_disp_release
DC_D0_EQUAL_POS, _NEG      ``|d0| = DISP_D0``                                            tb_disp_d0_edges,
                                                                                         tb_disp_release
DC_D0_ABOVE_POS, _NEG      ``|d0| = DISP_D0 + 1``                                        tb_disp_d0_edges
DC_RELEASE_TWIN            an event with random bits 10:0 equal to its cleared twin      tb_disp_release
DC_HARD_SCATTER            the vertex at the displaced hard scatter, its tracks kept     tb_disp_pileup
DC_WIDE_KEPT               a displaced track kept outside the prompt window              tb_disp_pileup,
                                                                                         tb_disp_swap
DC_LOW_IN_F0, _F1          a displaced track at ``z0 = z + f - D`` kept, for ``f`` 0, 1  tb_disp_pileup
DC_LOW_OUT_F0, _F1         a displaced track at ``z0 = z + f - D - 1`` removed           tb_disp_pileup
DC_HIGH_IN_F0, _F1         a displaced track at ``z0 = z + D`` kept                      tb_disp_pileup
DC_HIGH_OUT_F0, _F1        a displaced track at ``z0 = z + D + 1`` removed               tb_disp_pileup
DC_INVALID_VERTEX          a displaced track removed because the vertex is invalid       tb_disp_pileup
DC_NOT_NEIGHBOUR           a neutral scene in one region                                 tb_disp_pileup
DC_HALO_NOT_NEIGHBOUR      a neutral scene with the track's halo copy                    tb_disp_pileup
DC_SEAM_NOT_NEIGHBOUR      a neutral scene across the phi seam                           tb_disp_pileup
DC_LINKED                  the energy sum of a cluster linked to a displaced track       tb_disp_linking
DC_HALO_LINKED             the same through the track's halo copy                        tb_disp_linking
DC_SEAM_LINKED             the same across the phi seam                                  tb_disp_linking
DC_MUON                    a flagged muon                                                tb_disp_linking
DC_ELECTRON                a flagged electron                                            tb_disp_linking
DC_JET_COUNT               a jet of 1 to 14 displaced constituents                       tb_disp_jets
DC_JET_FIFTEEN             a jet of exactly 15 displaced constituents                    tb_disp_jets
DC_JET_SATURATED           a jet of 16 or more displaced constituents, count 15          tb_disp_jets
DC_FULL_REGION             the three full-region events                                  tb_disp_jets
DC_BANK_MATTERS            the other bank would keep or flag other tracks of the scene   tb_disp_swap
DC_EPOCH_FLIP              the scene in the last event of orbit 0 and the first of       tb_disp_swap
                           orbit 1, with different epochs
DC_GENERATED               a flagged candidate in a generated event                      tb_disp_random
DC_GENERATED_JET           a jet with displaced constituents in a generated event        tb_disp_random
========================== ============================================================= =====================

``DISP_D0`` and ``DISP_ZCUT`` are in the testbench's register map, so ``tb_register_map``,
``tb_unused_bits``, ``tb_cover_apb`` and the reset reads of the other register tests cover them.
``tb_register_map`` programs them to 700 and 150 and ``tb_unused_bits`` to 300 and 90, and
``tb_cover_apb`` reads 0x038 as its unmapped address.

``make test TEST_FILTER='tb_disp_*'`` passed all 14 tests with no difference on any link, every
required case reached and no difference between the model and our reading of the rules. The
random tests drew ``DISP_D0`` 28 and ``DISP_ZCUT`` 164 (small) and 99 and 390 (large) and flagged
261 and 209 candidates. The runs took 2 to 3 s on the small build and 5 to 6 s on the large one,
except ``tb_disp_swap``, which crosses an orbit start and took 19 s (small) and 32 s (large).
``tb_register_map``, ``tb_unused_bits``, ``tb_cover_apb``, ``tb_core_reset_state``,
``tb_core_read_at_reset``, ``tb_large_reset_reads`` and ``tb_large_apb_reset`` passed with the
two registers in the testbench's register map.

Formal proofs
=============

Where a fault would show only under a rare order of events, we prove the property with
SymbiYosys instead of waiting for a test to hit it. Each harness in ``dv/formal`` instantiates
one unit at a small size and models its surroundings: a producer that keeps to its credit, a
requester on another clock, or streams that are sorted by construction. The harness keeps its own
reference state, such as a queue, a count of words or a run of verdicts, and states the
properties against it. ``make formal`` runs every proof, two at a time, and prints one line per
proof. Any result other than a pass fails the target, so a failed, undecided, errored or
timed-out proof (1,200 s each) is never counted as a pass. A proof listed in
``dv/formal/known_failures.txt`` is reported as ``XFAIL`` without failing the target, the way
``dv/known_failures.txt`` works for tests.

Proofs that take longer than CI can afford are listed in ``dv/formal/long_proofs.txt`` with their
own time-out. ``make formal`` leaves them out and prints a ``NOT RUN`` line for each, and runs one
only when ``FORMAL_FILTER`` gives its name in full, for example
``make formal FORMAL_FILTER=bpf_merge_node_queue4``.

Yosys reads the harnesses with ``read_slang`` and accepts only a clocked assertion of one
expression, so every property is written that way for the proof and again as a concurrent SVA
property with ``|->`` or ``|=>`` for Verilator. Note that ``read_slang`` drops a concurrent
assertion with an implication without a message. The units are read with ``SYNTHESIS`` defined,
so their own assertions are not part of the proofs. The first step of every proof is in reset,
and reset can be asserted again at any later step.

The README (section Results) gives the result of ``make formal`` in the CI run of the delivered
tree.

========================== ================================================== ========================
proof                      unit and size                                      method
========================== ================================================== ========================
bpf_merge_fifo             ``bpf_merge_fifo``, 3-bit words, ``DEPTH`` 4       abc pdr, unbounded
bpf_merge_node             ``bpf_merge_node``, 3-bit keys, queues and limits  abc pdr, unbounded
                           of 2, window of 4 clocks, no output credit
bpf_link_fsm               ``bpf_link_fsm``, 8-bit targets                    k-induction, depth 6
bpf_core_read_bridge       ``bpf_core_read_bridge`` between random APB and    abc pdr, unbounded
                           core clocks, APB resets that withdraw the request
bpf_core_read_bridge_cover the same                                           cover, depth 100
bpf_region_slots           ``bpf_region_slots``, 4 slots, 2 lanes, events of  abc pdr, unbounded
                           up to 6 rows
bpf_cfg_ctrl               ``bpf_cfg_ctrl``, one clock, ``CTRL`` writes of    k-induction, depth 8
                           ``COMMIT``, ``RESYNC`` and ``CLEAR`` held over
                           APB resets, flip guard of 640 clocks
bpf_cfg_ctrl_cover         the same with a flip guard of 24 clocks            cover, depth 50
bpf_cfg_ctrl_cut           the same as ``bpf_cfg_ctrl``, with a commit cut at bmc, depth 24, a known
                           the APB reset itself                               failure
bpf_jet_finder             ``bpf_jet_finder``, 2 jets, 2 pairs per event,     bmc, depth 20
                           valid candidates in ranks 0 to 3 on a grid of 46
                           units, events 3 clocks apart
========================== ================================================== ========================

The properties are these.

* bpf_jet_finder: every candidate ends in exactly one jet or unclustered, and the one-pass jets
  (axis, pT, count) and the overflow flag equal those of the iterative algorithm, which takes the
  highest remaining candidate as a seed, claims every remaining candidate in its cone and repeats.
  The finder's pairs per event are a parameter (``PAIRS``, 64 in the product) for this proof
  alone. At depth 20 three events reach their jets, the second starting 3 clocks after the
  first's last pair, so both parities are in the cone pipeline at once and the first parity's
  table is used again. Seeds on consecutive clocks and a seed with a member of its cone in one
  pair are reached. The proof is bounded because abc pdr gave no result in 900 s. At the
  product's 64 pairs, bmc at depth 80 was still on step 73 after 900 s with yices and on step 74
  after 1,393 s with abc bmc3. Breaking the parity match of the in-flight cone tests fails the
  proof at step 15, and dropping the clear from the table's cone tests fails it at step 20.
  Cones off the grid, more candidates and jets, and pT saturation are left to the random runs of
  the harness at 64 pairs (``formal_jet_finder_random``, ``formal_jet_finder_reset``) and to the
  unit tests. The candidates also carry a kind and a charge, every event takes its own signal
  cone limit, and the prong count, charge and lepton bit of every jet's tau sums must equal those
  of the iterative jets (``TauCountsMatchIterative``). The proof takes the limits 0 and 65535 only,
  and the pT sums of the signal cone (``TauPtMatchIterative``) and the limits 2116 and 4231 are
  checked in the random runs alone, because either one took the bounded check past five minutes.
  With the tau sums the proof took 208 s (``make formal FORMAL_FILTER=bpf_jet_finder``), against
  about 50 s before. Sampling the limit one stage early fails it at step 11.

* bpf_merge_fifo: the head always equals the head of a reference queue, so words leave in order and
  none is lost or duplicated, and an empty queue shows zero. Every pop of a word is reported once
  and no other. No push finds the queue full while the producer keeps to its credit of one word per
  place, restarted by the flush.
* bpf_merge_node: each output pair is ordered, pairs descend within a window, no word is invented,
  the marked word is output at most once, and by the end of the window every word, the marked one
  included, has been output.
* bpf_link_fsm: transitions are legal, the link goes down when the PHY drops it and back to hunting
  on a resynchronization, it becomes active only after as many consecutive good verdicts as the
  qualification count asks, lock loss is flagged exactly when the run of bad verdicts reaches the
  error limit, active is left for hunting only by a lock loss or a resynchronization, and the
  look-ahead state equals the state two clocks later.
* bpf_core_read_bridge: each request makes at most one register read, at the held address, the
  acknowledge carries the data of that read, it rises within 7 core clocks of the request when a
  register read takes up to 3, and it falls within 3 core clocks of the request falling. The busy
  output is high exactly while the request is in the bridge's synchronizer or a read or
  acknowledge of the bridge is up, and it falls within 6 core clocks of the request falling. A
  request that an APB reset withdraws before the bridge has taken it is never read or answered.
  The requester stands for the APB side. After a withdrawal it starts a new request only once the
  core has opened the APB side again, two core clocks after the withdrawal and with the bridge not
  busy, as in the register block.
* bpf_region_slots: core copies kept plus core copies truncated equal the core copies that arrived,
  and halo copies kept plus dropped equal the halo copies that arrived. No core copy is truncated
  while a halo copy is stored, halo copies are dropped only from a full store, and core copies fill
  from slot 0 and halo copies from the top with no gap.
* bpf_cfg_ctrl: every commit request writes the inactive bank at most once, the acknowledge rises
  only after that write and with the requested set in the inactive bank, a write only ever carries
  the set of the latest request, the active bank is never written, the epoch flips only with a
  written bank pending, and no write comes within 640 clocks of a flip or while the reset notice is
  raised. A commit that an APB reset withdraws before its bank write is written, if at all, only
  in the two clocks in which the core's synchronizer still shows the request, and three clocks
  after the withdrawal its copy has ended and, unless written, has set ``ABORT_APB``
  (``NoWriteAfterCutSeen``, ``CutAbortsUnwritten``, ``CutEndsCopy``). Every ``RESYNC`` or ``CLEAR``
  pulse to the timebase or the error controller answers a request that was raised and not yet
  taken, no request is acknowledged before its pulse, no pulse comes while the reset notice is
  raised, and an acknowledge is high only while the core sees its request. The core closes the APB
  side while the APB reset is asserted, opens it only on a clock on which every handshake has
  drained and no completion toggle is on its way, then opens it at once, and closes it only for an
  APB reset. Each request of a write acts once across APB resets: every ``RESYNC`` or ``CLEAR``
  pulse belongs to a write of that bit that has not had one yet (``ResyncTakenOnce``,
  ``ClearTakenOnce``), every copy starts in a ``COMMIT`` write that has not started one yet
  (``CommitStartedOnce``), and when a write completes the core has taken each of its bits, raised
  or left out (``TakenByCompletion``). A write that continues after an APB reset leaves out exactly
  the bits the core took for it (``HeldWriteSkipsTaken``), and a commit so left out has ended with
  exactly one of a bank write and ``ABORT_APB`` (``HeldCommitSettled``). The core never takes a
  request on the clock on which it sees a completion of the same bit (``TakeNotOnCompletion``,
  which restates the unit's assertion, because the proofs read the RTL with ``SYNTHESIS``
  defined).
* bpf_cfg_ctrl_cut: the property ``CutAbortsAtApbReset`` asks that a commit not yet written when
  the APB reset asserts is never written and sets ``ABORT_APB``. It fails at step 17, because the
  core still writes such a copy in the two clocks its synchronizer takes, and the copy then stands
  without ``ABORT_APB``, as the interface specification allows (APB reset alone). The proof is
  listed in ``dv/formal/known_failures.txt``.

Every word of the merge node harness carries a marker bit, and at most one word of an event is
marked. The proof lets the mark sit on any word, so the marked word shows that each word is output
exactly once, and the count shows that nothing else comes out. The streams of both inputs are
whole in their queues before the window opens, as for the leaves of the global sorter.

The link state machine needs four invariants on its own counter to close the induction: the
counter equals the run of good verdicts while qualifying and the run of bad verdicts while
active, the run is empty while hunting, and the counter never reaches 255. They are proved with
the rest.

The requester of the ``bpf_cfg_ctrl`` harness stands in for the master and the APB side on the
core clock, and sees the unit's outputs without synchronizers. Its master, reset only with the
harness, keeps one ``CTRL`` request write going until it completes, through any APB reset, and
leaves out writes that would end with ``PSLVERR``. Its APB side raises the bits of the write as
four-phase requests after random delays, holds its shadow set while it requests a commit, and
raises nothing while the reset notice is up or the APB side is closed. A write held over an APB
reset, with no setup phase since the reset, leaves out the bits in ``req_took_o``, and every write
waits until ``req_seen_o`` equals ``req_done`` on its bits. The ``req_done`` toggles, reset only
with the harness, flip for every bit of a write when it completes. An APB reset of the harness
withdraws every request at once and returns the shadow set to its reset values, and the core sees
the withdrawal through its synchronizers. The proof is unbounded and uses the real flip guard
of 640 clocks. A flip after the guard lies more than 640 clocks from reset, and at that depth a
single step of a bounded check takes minutes, so we prove it by induction. The harness counts the
clocks since the last flip itself, and once the unit's guard counter is tied to that count an
induction over 8 clocks closes. These invariants are needed for it and are proved with the other
properties.

========================= ==========================================================================
invariant                 holds that
========================= ==========================================================================
GuardCounted              the guard counter of the unit equals the harness count since the last flip
GuardInRange              that count stays between 1 and 640
PendingCounted            the pending flip of the unit equals the harness copy of it
StagedRequested           in ``COPY_WAIT`` and ``COPY_ACK`` the staging register holds the requested
                          set
RequestWhileWaiting       the commit request is up exactly while a ``COMMIT`` write waits or the
                          commit is pending
ShadowHeld                the requester holds the shadow set of its request while the commit request
                          is up
AckWhenDone               the acknowledge is raised exactly in ``COPY_ACK``
IdleDuringNotice          while the reset notice is raised, the copy and the requester are idle, no
                          request or write is up, no bank has been written, and ``req_done`` and
                          ``req_took_q`` are zero
ResyncAckHeld             while a ``RESYNC`` request is up and acknowledged, the core has seen it on
                          each of the last three clocks (``ClearAckHeld`` the same for ``CLEAR``)
BusyBeforeWrite           no bank has been written for the request in ``COPY_CHECK`` and
                          ``COPY_WAIT``
DoneAfterWrite            exactly one bank has been written for it in ``COPY_ACK``
WriteHeld                 a write is in progress exactly while it has request bits, and only its own
                          bits are raised while it waits
CommitPendingAlone        a pending commit has no ``COMMIT`` write beside it
TookInWrite               the harness record of takes holds only bits of the write in progress
TookRecorded              outside completions the core has not seen yet, ``req_took_q`` equals that
                          record
RaisedAfterSeen           a write that waits has none of its bits in flight
RaisedTaken               in a waiting write, the bits left out and those acknowledged have been
                          taken
NothingTakenBeforeRaise   a write that has not raised since its setup has nothing taken
CommitTakenSettles        a taken commit whose copy is idle has settled
WrittenNotAborted         a written commit never shows ``ABORT_APB``
========================= ==========================================================================

Note that the harness reads the copy state by its encoding in the unit (``COPY_IDLE`` to
``COPY_ACK`` as 0 to 3), so a new encoding must be copied into the harness. The proof does catch
a short guard. In a trial run by hand on a copy of the unit that compared its counter with 639,
the induction step failed on ``WriteAfterGuard``, which ``make formal`` counts as a failure.

The cover run ``bpf_cfg_ctrl_cover`` shows that the proved states are actually reached. It sets the
``FLIP_GUARD`` parameter of the unit to 24 clocks, which no other build changes. It reaches a
pulse of a request that an APB reset withdrew after the core had sampled it at step 10, a taken
``RESYNC`` and ``CLEAR`` at step 11, a commit aborted by an APB reset at step 12 and the APB side
opened again after it at step 13, the first acknowledge and flip at step 16, and at step 41 a flip
whose copy was held in ``COPY_WAIT`` by the guard and written on the first clock the guard
allowed. Of the held writes, it reaches a bit raised before an APB reset, not taken and raised
again at step 10, a bit left out, a ``RESYNC`` or ``CLEAR`` left out, a left-out commit that was
aborted and a held write that completes at step 13, and a left-out commit that was written at
step 18. A held write that leaves out one bit and raises another that it had raised before is
never reached, because the core takes every raised bit of a write on the same clock when its
synchronizer flops all settle alike. The shorter guard keeps this
meaningful because the guard is one counter compared with the parameter and nothing else in the
unit depends on its value. With 640 clocks the same sequence only waits longer. The long proof
``bpf_cfg_ctrl_cover_640`` looks for every cover point at the real guard over steps 659 to 670
only, and reaches each of them, the flip of a copy held by the guard included, at step 659. It
took 427 s on a loaded machine, which is why it is left out of the default run.

Two clocks are modelled by making both from the harness clock with random enables, so either
clock can run faster, slower or stall for any time. Metastability is not modelled, so a
synchronizer flop always settles to the value at its input. The bounds of the read bridge are
tight, because the proof fails with an acknowledge bound of 6 core clocks or a busy bound of 5.
The cover run ``bpf_core_read_bridge_cover`` reaches, at step 45, an acknowledge of a request that
an APB reset withdrew after the bridge had taken it, and at step 93 a read completed after such an
acknowledge.

Each harness also runs in Verilator under random stimulus from ``dv/formal/bpf_formal_tb.sv``,
with its properties as concurrent assertions (``dv/formal/tests.txt``, picked up by
``make test``). Every harness runs once without and once with random resets, and a run fails if
no property applied. The units' own assertions are active in these runs.

Long proofs
-----------

Both long proofs were run with ``make formal FORMAL_FILTER=<name>`` on the shared machine,
``bpf_cfg_ctrl_cover_640`` on the configuration control with the record of taken requests.

====================== ================================================= ============
long proof             result                                            time-out
====================== ================================================= ============
bpf_cfg_ctrl_cover_640 passes, every cover point reached at step 659, in 900 s
                       427 s
bpf_merge_node_queue4  undecided after 1,500 s, listed as a known        1,500 s
                       failure
====================== ================================================= ============

The ``bpf_merge_node_queue4`` proof runs the merge node harness with queues and limits of 4 and
a window of 8 clocks (``DEPTH`` 4). Within 8 minutes abc pdr proved ``PairOrdered``,
``NoOutputOutsideWindow``, ``PairsDescending`` and ``MarkedWordOnce``. ``AllWordsOut`` and
``NoWordInvented`` were still open when the time-out stopped it, and their last time-outs were in
frames 16 and 23. An earlier run by hand with the same harness and engine was stopped after
25 minutes with the same two properties open. Because it is listed in
``dv/formal/known_failures.txt``, running it reports ``XFAIL``.

Not proved
----------

* The merge node with its real queue depth of 4 or more, with output credits and back pressure,
  and with a stream that arrives while the window is open. With queues of 4, ``AllWordsOut`` and
  ``NoWordInvented`` stay undecided (section Long proofs). The whole global sorter is not proved.
* The merge queue with a ``LIMIT`` stream and pops of an empty queue.
* The commit copy and the requests of ``bpf_cfg_ctrl`` with the APB side on its own clock. The
  harness runs the requester on the core clock, and its APB reset reaches the unit on that clock.
  In the default run a flip after the guard is covered only with the guard shortened to 24 clocks.
  The clearing of the reset notice is not checked. A core reset alone, with the APB side out of
  reset, is not proved, because in both harnesses a core reset resets the requester as well. The
  APB registers and the register block as a whole are not proved.
* Payload order in the region slots, which store is read by ``show_i`` while the other is written,
  and the full capacity of 32 slots.

Mutants
=======

``dv/mutants/mutants.tsv`` holds deliberate test bugs, drawn with ``shuf`` by
``scripts/mutants.py draw`` over the RTL of the units, on lines that the script classes as control
logic or data, each with a fault from a fixed list of operators. Each row gives the file, the
line, the old and the new text and the test that catches it. ``make mutants`` runs every named
test on the tree as it is before any of its rows, because a test that already fails would kill
every row. It then applies each row to its own copy of the tree, never to the product, and runs
the row's test there. Every row ends in one of the classes below, and the target passes only when every row is
killed, equivalent or waived.

============ ============================================================================
class        meaning
============ ============================================================================
killed       the test failed by its own check: a ``FAIL`` line, a failed assertion or a
             ``$fatal`` (the cycle watchdogs included), or an end without its ``PASS`` line
equivalent   the test passed, and the eqy proofs in ``dv/mutants/proofs/<id>/`` show the
             mutant equal to the design
waived       the test passed, and the row is one of at most two in ``dv/mutants/waivers.txt``
survived     the test passed
no-build     the mutant does not compile
line-gone    no single line of the file holds the old text any more
error        anything else, for example a test that fails without the fault, a wall-clock
             time-out, a simulator that dies without a message or an unparsed result
============ ============================================================================

A build error or a wall-clock time-out is never a kill. A row that does not build or whose line
is gone fails the run until ``scripts/mutants.py prune`` moves it to ``dv/mutants/retired.tsv``,
which keeps its id from being used again. ``scripts/mutants.py draw`` then appends new rows until
the table holds 52. Each class takes what it lacks of 26 rows, control rows first, up to the 52
in all. Rows are never replaced or redrawn. Every unit's own tests pass, so every row runs in CI.

Five rows of the table name a test other than the unit test they were drawn with. M19 only
changes the link index of the second EM link, which exists in the large build alone, so it runs
against ``regionizer_large``. M45 moves the upper eta edge of the first region row, and only the
large build has more than one row, so it runs against ``region_member_large``. M36 and M41 break
every output frame, so they run against ``framer_basic``, the shortest framer test, instead of
``framer_faults``. M08 did the same with ``ingress_small_cut_frame``, which sends a frame one
word short as the only frame of its buffer slot and expects the scrubber to correct a flip in its
last row within 128 slots. The test stays, but M08 has left the table because its line went with the
event buffer's own scrubber when the buffers moved to the protected RAM. Its replacement, M31,
changes only the generate condition around an assertion of the vertex divider. It survives
``vertex_small`` and is proved equal to the design by ``dv/mutants/proofs/M31/divider.eqy``,
because synthesis drops the assertion. M88 runs against the cone's own test (Rows of the
redesigned objects stage).

M01 and M14 have left the table as well. M01 changed the generate condition of an assertion
in the window maximum, which went when the window maximum was rebuilt as a scan, and M14
changed the APB access decode, which now also waits for the response enable after an APB
reset. M32 and M33 were drawn in their place.

M34 to M45 were added for the 17 modules that had no row: the output buffer and framer, the
protected RAM, the SECDED encoder and decoder, the CRC, the APB registers, the core read bridge,
the candidate buffer, the closest-match lanes, the distance, the track-calorimeter linker, the
event buffer, the link state machine, the region membership, the vertex histogram and the
window maximum. ``draw`` takes module names as well as unit folders, and ``--rows`` draws that
many rows on top of the table, half of them control rows. The rows were drawn with::

    scripts/mutants.py draw --rows 12 bpf_output_buffer bpf_output_framer bpf_ecc_ram \
        bpf_secded_enc bpf_secded_dec bpf_crc32_64 bpf_apb_regs bpf_core_read_bridge \
        bpf_cand_buffer bpf_closest_match bpf_link_dr2 bpf_tkcalo_linker bpf_event_buffer \
        bpf_link_fsm bpf_region_member bpf_vertex_histogram bpf_vertex_window_max

The seed is the default ``butuan-pf``, which the draw extends with the first new id to
``butuan-pf-M34``, and the same command on the table before these rows gives the same rows. The
draw picks lines, not modules, so the 12 rows fell in seven modules: four in the APB registers,
two each in the output framer and the track-calorimeter linker, and one each in the protected
RAM, the vertex histogram, the distance and the region membership. The other ten modules got
their rows in the next draw, below. The map of tests now sends the protected RAM, the SECDED
code, the CRC and the event buffer to their tests in ``dv/unit/common``, the distance to
``link_stage_dr2`` and the region membership to ``region_member_small``. Every drawn line is
reached by a unit test, so no row needed the small top-level build.

Eleven of the 12 rows were killed on their first run. M38 survived ``link_stage_random``. It
lets the track-calorimeter linker write a half of its results on every update of the stream
instead of the last one only. The final values are the same, and the link stage reads each half
only after its group strobe, so the linked output does not change. The linker's own outputs do
change while the clusters stream, so the row is not equivalent. The link stage testbench now
checks on every clock that each half of the linker's results changes only when its group strobe
is high, and M38 fails ``link_stage_random`` by that check.

A run of the 12 rows alone with the check in place (``make mutants JOBS=2`` and their ids)
killed all 12 in 138 s, with 432 s of CPU, on the shared machine. The first run, before the
check, took 256 s and 668 s of CPU at a higher load. The unmutated build of
``common_ecc_ram_d8_l2`` was the slowest part of both runs.

M46 to M55 give one row to each of those ten modules. We drew them one module at a time, in the
order of the table below, each with ``scripts/mutants.py draw --rows 1 <module>`` and the default
seed. The draw extends the seed with the first new id, so the rows came from the seeds
``butuan-pf-M46`` to ``butuan-pf-M55`` in turn. The draw needed two changes for these modules.
The SECDED encoder and the CRC are plain XOR trees, and no line of either holds an operator of
the fixed list. When the named modules give no line at all, the draw now also takes
``bitxor-to-bitor``, which replaces an XOR by an OR. A single row is a data row, and the SECDED
decoder has control lines only, so a class with fewer free lines than it wants now hands the rest
to the other class. Neither change touches a draw that had lines enough, and the draw of M34 to
M45, repeated on the table before those rows, gives the same 12 rows.

Each row runs the unit test that ``dv/mutants/tests.map`` gives for its file, and none needed a
top-level build. The output buffer runs ``framer_faults`` rather than the shorter
``framer_basic``, because only a test that injects bit errors counts corrections. The link state
machine, the core read bridge, the closest-match lanes and the window maximum have no testbench
of their own, so they run the tests of the ingress, the register block, the link stage and the
vertex finder. The formal-harness runs of the link state machine and the read bridge, and the
shorter ``link_stage_directed`` for M52, were not tried against these rows.

=== ==================== ========================================================= =======================
row module               fault                                                     test
=== ==================== ========================================================= =======================
M46 output buffer        no correction is ever flagged, because it needs a live    ``framer_faults``
                         read and a scrub to correct on the same clock
M47 SECDED encoder       the check bits OR the data columns instead of XOR         ``common_secded``
M48 SECDED decoder       a single error is never flagged and reads as a double     ``common_secded``
                         error
M49 CRC                  the polynomial is ORed into the remainder                 ``common_crc32``
M50 core read bridge     the request synchronizer resets to 1                      ``regs_small``
M51 candidate buffer     the scrubbers of both banks never get their grant         ``cand_buffer``
M52 closest-match lanes  an object at the best distance, or from a lower source at ``link_stage_random``
                         any distance, replaces the best
M53 event buffer         the scrubber never gets its grant                         ``common_event_buffer``
M54 link state machine   ``QUAL_COUNT`` above 1 qualifies on the first good frame, ``ingress_small``
                         and 0 or 1 on the second
M55 window maximum       every step of the scan is numbered 0                      ``vertex_small``
=== ==================== ========================================================= =======================

Nine of the ten rows were killed on their first run. M50 survived ``regs_small``. With the
fault, the bridge sees a read request for the first two clocks out of a core reset, reports
itself busy, and would start a core read if it were enabled. In the register block it is enabled
only once the reset notice has been acknowledged, and that acknowledge crosses a synchronizer of
its own that also resets to 0, so it arrives no earlier than the real request. No port of the
register block changes, but the bridge alone is not equal to its mutant, because enabled
straight out of reset it starts a core read. The register testbench now checks on every core
clock that the bridge's synchronized request equals the APB side's request of two core clocks
before, 0 out of a core reset. The five ``regs_*`` tests pass with the check, and M50 fails
``regs_small`` by it, first on the clock after the power-on reset.

A run of the ten rows alone with the check in place (``make mutants JOBS=2`` and their ids)
killed all ten in 132 s, with 395 s of CPU, on the shared machine. The first run, before the
check, took 135 s and 402 s of CPU.

Every row builds its own mutated copy with ``make test`` and runs its own test, as the tests
themselves do. Verilator writes every C++ file of a build again, so make would compile all of
them, although a fault changes only one or two. ``make mutants`` therefore hands
``scripts/mutants.py compile`` to Verilator's makefile as ``OBJCACHE``. It preprocesses each
compile and copies the object of an earlier compile in the same run when the command, the
preprocessed text and the bytes of the precompiled header are all the same. Otherwise it compiles.
The unmutated build of each test fills this store first, and the test's rows start as soon as
that run has passed. A row with an eqy proof goes first, because its proof follows the test, and
the other rows follow in the order of their tests' unmutated run times, longest first. The store
is emptied at the start of every run.

A fault that adds or removes a signal of the model changes the precompiled header, and its row
compiles everything again (M22, M27 and M29). Most unit testbenches now compile their C++ at
``-O0``, which roughly halves a row's build, and the timebase, ingress and pile-up weighting
testbenches keep ``-Os`` because their simulations run long enough to lose more than the build
saves (CI time, below). The error controller testbench's three rows (M03, M06, M07) once took
about 370 s of CPU each, because Verilator inlined the testbench's clock step at every call,
and now take about 12 s.

The table compares ``make mutants JOBS=4`` before and after these changes, the last row being the
current script. All three runs are of the earlier table, which still held M01 and M14. They
shared the 8 cores with other work at a load average between 15 and 50, so the wall times are long
and only roughly comparable, and the CPU times are the better measure. The CPU time of the row
builds alone fell from 2,838 s to 1,452 s. Every row ended in the same class in every run except
M01, which its proof, since retired with the row, moved from waived to equivalent. Before these
changes, the CI run of ``.ci/run`` with ``JOBS`` at 8 took 842 s for ``make mutants``. The README
(section Results) gives the classes of the rows in the CI run of the delivered tree.

================================ ======= ======= =============================================
run                              wall    CPU     rows
================================ ======= ======= =============================================
before                           4,140 s 5,200 s 27 killed, M31 equivalent, M01 and M28 waived
shared objects                   1,626 s 3,078 s 27 killed, M01 and M31 equivalent, M28 waived
shared objects, proof rows first 1,172 s 3,088 s 27 killed, M01 and M31 equivalent, M28 waived
================================ ======= ======= =============================================

=== =========================================================================================
row reason for the waiver
=== =========================================================================================
M28 The fault swaps the two lanes of a merge node on equal keys. The global order (pT, then
    region, then rank) leaves no two candidates equal, and all 19 global sorter tests of both
    builds, the tie modes among them, pass with the fault. A merge node alone is not equal to
    its mutant, because two different words with equal keys change places. The keys are unique
    because the merge strobes keep the spacing that the sorter's ``StrobeSpacing`` assertion
    checks, but eqy compares the two designs for every input sequence, closer strobes included.
    An eqy proof over the small build's global sorter was stopped unfinished.
=== =========================================================================================

Rows of the objects stage
-------------------------

M56 to M69 were drawn as the rows of the event objects stage, two for each of its six modules,
one module at a time with ``scripts/mutants.py draw --rows 2 <module>`` in the order of the table
below, and two more for the jet sorter after M64 left the table. The quarter-wave table package
is a generated constant and has no row. The energy sums and the CORDIC run against
``met_mixed``, the jet finder and the cone against ``jet_finder_mixed``, the sorter against
``jet_sorter_random``, and the stage against ``object_stage_gaps``. M66 and M67 were first run
against ``tb_obj_directed``, where M66 survived, and then named the stage's own test. Nine of
these rows left the table when the stage was redesigned (Rows of the redesigned objects stage).

=== ==================== ========================================================= =======================
row module               fault                                                     outcome
=== ==================== ========================================================= =======================
M56 energy sums          the accumulators load on every pair but pair 0            killed
M57 energy sums          SX subtracts each pair instead of adding it               killed
M58 CORDIC               the zero-vector check moves from the first iteration to   left the table, line
                         every other one                                           gone
M59 CORDIC               y adds the shifted x instead of subtracting it            left the table, line
                                                                                   gone
M60 cone                 the hit ignores the pipeline's valid bit                  left the table, line
                                                                                   gone
M61 cone                 the seam test of dphi needs both ends                     left the table, line
                                                                                   gone
M62 jet finder           the in-pair cone test runs when either candidate is       left the table, line
                         valid, not both                                           gone
M63 jet finder           the second candidate of a pair never seeds                killed
M64 jet sorter           the parameter check rejects the legal jet counts          left the table, does
                                                                                   not build
M65 jet sorter           the network's upper element is taken below the base       left the table, line
                                                                                   gone
M66 objects stage        the stream tag is taken on every pair, and on idle        killed by
                         clocks with index 0                                       ``object_stage_gaps``
M67 objects stage        the bank is written when either result is in              left the table, line
                                                                                   gone
M68 jet sorter           the partner of an element is looked up the wrong way      left the table, line
                                                                                   gone
M69 jet sorter           the first comparator of a merge step moves                left the table, line
                                                                                   gone
=== ==================== ========================================================= =======================

M64 made the sorter's parameter check fail at the product's 16 jets. Verilator only warns on an
elaboration-time ``$error`` of a generate block, so the mutant built and its test passed. Every
such check of the design is now a build failure in ``make test`` (``scripts/run_tests.py``), as it
already was in slang. We ran Verilator's elaboration on all 53 build lines first, and none gives
the warning on the product. With the check in place M64 does not build and left the table for
``dv/mutants/retired.tsv``, and M68 and M69 were drawn for the sorter. The same prune retired
M39, whose line of the APB registers now appears four times since ``JET_SEED_PT`` and
``JET_PT_MIN`` were added. M66 survived ``tb_obj_directed``, because the global sorter sends the
pairs of an event on consecutive clocks and the tag is taken again only between events. The
stage testbench puts idle clocks with index 0 and other tags between pairs, which the stage and
its units accept, and the stage's ``StreamInOrder`` then fails on the mutant.

M62 was waived while its line was in the table. The in-pair cone flag is read only when the first
candidate of the pair has just created a jet, and a null second candidate then has its jet forced
to none, so no port of the finder could change. An eqy proof of the finder failed at the
partition of the cone's valid input, which is the register the fault changes.

Rows of the tau units
---------------------

M70 to M81 were drawn as the rows of the taus, one module at a time with ``scripts/mutants.py
draw --rows <n> <module>``: four each for the tau decision and the tau sorter, and two each for
the jet finder and the cone, which gained the signal-cone sums. The draw now leaves out code
between ```ifndef SYNTHESIS`` and its ```endif``, such as the integer reference of the decision's
``TauMatchesRules``, and the conditions of generate blocks that hold only an elaboration check or
assertions (``g_bad_*`` and ``g_*_check``), because synthesis drops both and a fault there only
breaks a check. The decision and the sorter run against ``tau_mixed``. At that time the sorting
network had moved out of the jet sorter into ``bpf_sort_network``, which both sorters used, and
M65, M68 and M69 moved with their lines.

=== ============= ========================================================== =======================
row module        fault                                                      outcome
=== ============= ========================================================== =======================
M70 tau decision  no jet ever leaves as a tau                                left the table, line
                                                                             gone
M71 tau decision  a jet is a candidate when it is valid or has no lepton     left the table, line
                                                                             gone
M72 tau decision  a candidate is a tau at any pT, or any jet at TAU_PT_MIN   left the table, line
                                                                             gone
M73 tau decision  the three-prong mode is given to every other prong count   left the table, line
                                                                             gone
M74 tau sorter    no tau enters the network as valid                         left the table, line
                                                                             gone
M75 tau sorter    exactly 8 taus set the overflow flag                       left the table, line
                                                                             gone
M76 tau sorter    the tau count is limited at 8 also at exactly 8            left the table, line
                                                                             gone
M77 tau sorter    the inverted creation index starts at 17, which wraps      left the table, line
                                                                             gone
M78 jet finder    a 17th jet is created when 16 exist                        killed
M79 jet finder    every candidate but an electron counts as a lepton         killed
M80 cone          the signal flag is set for every valid candidate           left the table, line
                                                                             gone
M81 cone          the wrapped dphi is taken at 91 as well                    killed
=== ============= ========================================================== =======================

Before the redesign M76 gave 8 for exactly 8 taus either way, so it survived ``tau_mixed`` and
was proved equal to the design by an eqy proof in ``dv/mutants/proofs/M76``. The proof read the
sorting network as a black box of its ports and let the overflow flag's logic join the count's
partition, because synthesis built the count from the flag in one tree and not in the other.

Rows of the redesigned objects stage
------------------------------------

The objects stage was redesigned to fit its cell budget (microarchitecture document, section
Event objects), and ``scripts/mutants.py run`` then reported 18 of its 25 rows as line-gone.
``scripts/mutants.py prune`` moved them to ``dv/mutants/retired.tsv``. Their lines left in the
redesign as follows:

* M65, M68 and M69 were in ``bpf_sort_network``, which was deleted when the jet sorter moved to a
  rank count and the tau sorter to a merge.
* M58 and M59 were lines of the unrolled CORDIC stages, which are now one iteration stage used
  over 16 clocks.
* M60, M61 and M80 were lines of the cone that squared both distances over four clocks. The jet
  cone now takes one clock and a table, and only the signal cone squares, on a second clock.
* M67 wrote the bank once all three results were in, and each result is now written as it
  arrives.
* M70 to M73 were lines of the decision's loop over all 16 jets, and the decision now takes four
  jets a clock.
* M74 and M77 built the entries of the tau sorter's network, which the merge replaced. M75 and
  M76 read a count that is now a register of the merge under another name. M76's proof was
  deleted with the row.
* M62's port connection is still in the finder, but it is now aligned with the other ports, so no
  line holds its old text. Its waiver was removed with the row.

The other seven rows (M56, M57, M63, M66, M78, M79 and M81) kept their lines and were killed
again on the new RTL. We then drew two rows for each changed module, one module at a time in the
order of the table below, each with ``scripts/mutants.py draw --rows 2 <module>`` and the default
seed. Each draw gave one control row and one data row. The sorter rows run against
``jet_sorter_random``, the tau rows against ``tau_mixed``, the finder rows and M89 against
``jet_finder_mixed``, the CORDIC rows against ``met_mixed`` and the stage rows against
``object_stage_gaps``. M88 runs against the new ``jet_cone_sweep``.

=== ============= ========================================================== ========
row module        fault                                                      outcome
=== ============= ========================================================== ========
M82 jet sorter    a jet at exactly ``JET_PT_MIN`` is cleared                 killed
M83 jet sorter    ``HT`` subtracts each jet's pT instead of adding it        killed
M84 tau decision  ``out_last_o`` marks every group but the last              killed
M85 tau decision  ``256 x I`` is added to the isolation balance instead of   killed
                  subtracted
M86 tau sorter    the tau count subtracts the taus of each group             killed
M87 tau sorter    a list entry that stays or moves down loses its creation   killed
                  index
M88 cone          a signal tester's cone test takes the valid bit or the     killed
                  distance instead of both
M89 cone          the signal flag is set inside the jet cone or the signal   killed
                  limit instead of both
M90 jet finder    every jet adds both candidates of every valid pair         killed
M91 jet finder    every charged hadron adds 1 to the charge sum              killed
M92 CORDIC        a direction of exactly -720 is wrapped up by a turn        left the table,
                                                                             line gone
M93 CORDIC        the zero vector is taken when x is not zero and y is zero  killed
M94 objects stage the framer's read count steps down only from zero          killed
M95 objects stage the framer's read count never steps down                   killed
=== ============= ========================================================== ========

M87, M94 and M95 change logic that only assertions read, the tau sorter's creation index and the
stage's count of the words the framer reads. The tau sorter's ``KeysDescending`` and the stage's
``SumsNotWhileRead`` kill them.

M88 survived ``jet_finder_mixed``. With the fault, a signal tester raises its hit two clocks after
an idle input whose stale distances lie in the cone. The finder reads the signal flag only for a
candidate that has a jet, and every such candidate is in the cone of its own seed, so no port of
the finder changes. The new test ``jet_cone_sweep`` (``dv/unit/objects/tb_bpf_jet_cone.sv``)
checks a jet cone tester and a signal cone tester side by side on every clock, idle clocks
included, against the cone rule written in integers. It expects ``hit_o`` one clock after the
inputs of the jet cone and two clocks after those of the signal cone, and ``signal_o`` from the
limit given on the second clock. The stimulus covers every difference up to 93 in both
coordinates around the cone edge, every phi and eta difference, 40,000 random pairs with idle
clocks inside the cone, limits on the distance and one below it, and 20 core resets. M88 fails it,
and so do M81 and M89 when run against it, so ``dv/mutants/tests.map`` now sends the
cone to ``jet_cone_sweep``. M81 and M89 keep ``jet_finder_mixed``, which kills them too.

M92 survived ``met_mixed`` and the other nine met tests, because the CORDIC's lower wrap of the
direction could never be taken. The 16 iterations turn the vector by at most 399.5 in units of
phi, so the direction lies in -400 to 400 before the wrap, or in 320 to 1120 after the half turn.
An eqy proof failed at the partition of the wrap, where the unreset direction enters as a free
value. The lower wrap was dead logic, so it was removed from ``bpf_object_cordic``, and the new
assertion DirectionAboveMin checks the range it relied on. M92's line is gone with it, and the row
left the table for ``dv/mutants/retired.tsv``.

A run of the 21 objects rows alone (``scripts/mutants.py run`` with ``objects``), before M92
left, killed 20 and waived M92, in 143 s with 371 s of CPU on the shared machine. The met unit
tests, the stage tests and the small and large ``tb_obj_directed`` pass with the wrap removed.

Rows of the displaced tracks
----------------------------

M20 and M83 left the table because their lines are gone. The pile-up window now has a prompt and a
displaced pair of limits, and the jet sorter sums ``HT`` in four quarters and a second add. The
other rows of the changed modules kept their text and moved, so the table gives their new lines,
and every one was killed again. We drew two rows each for the regionizer, the pile-up weighting,
the pair lane, the jet finder, the jet sorter and the objects stage, one module at a time with
``scripts/mutants.py draw --rows 2 <module>`` and the default seed. The link stage and the register
block gained only lines without an operator of the fixed list, so they got no rows. M98 and M99
fall on the displaced window select and the neighbour mask.

===== ================= ====================================================================== ==========
row   module            fault                                                                  outcome
===== ================= ====================================================================== ==========
M96   regionizer        the store sequence starts on every valid row and on idle clocks with   killed
                        the last index
M97   regionizer        the muon link index is taken as ``MuonFirst - lane``                   equivalent
M98   pile-up weighting with a valid vertex every slot is kept, whatever its z0 and valid bit  killed
M99   pile-up weighting every prompt track is a neighbour, kept or not                         killed
M100  pair lane         a pair is in the window when either its eta or its phi difference is   killed
M101  pair lane         the fraction is cast at 15 bits instead of 13                          equivalent
M102  jet finder        the signal cone tests only candidates without a jet                    killed
M103  jet finder        every candidate but a charged hadron counts as a hadron                killed
M104  jet sorter        an earlier jet wins only on a greater key, so equal jets share a rank  killed
M105  jet sorter        the index of a rank's jet is ANDed instead of ORed                     killed
M106  objects stage     the strobe flag clears on every pair and on idle clocks with index 0   killed
M107  objects stage     the expected next stream index is one below the last                   killed
===== ================= ====================================================================== ==========

M97 and M101 survive their tests and are proved equal by eqy. Both builds have one muon link, so
``lane`` is always 0 and the link index is the same constant. The proofs in
``dv/mutants/proofs/M97`` read the membership and slot units as black boxes and merge the
registers, entries and ports into a few partitions, because the default of one partition per bit
gives 13,063 in the small build. Run against a real change of the index (``MuonFirst + 1``) the
proof fails. In M101 the cast only sets the width of the shift, and ``fraction`` keeps the low 13
bits, which a left shift gives the same at either width. Three runs of ``scripts/mutants.py run``
with three jobs covered every row of the table then. M31, M97 and M101 were equivalent, M28 was
waived and every other row was killed.

The forward regionizer rewrote the row edges of ``bpf_region_member``, so the line of M45 is
gone and the row moved to ``retired.tsv``. A draw of two rows on the regionizer added M108 and
M109. M109 is killed by ``region_member_small``. M108 turns ``used_end < CAP`` into ``<=`` in the
selection of ``used_next`` in ``bpf_region_slots``, and at ``used_end = CAP`` both sides select
``CAP``, which the proof in ``dv/mutants/proofs/M108`` confirms, so M108 is equivalent.

Rows of the register block
--------------------------

The request handshakes of the register block rewrote the line of M13, the condition that clears
the reset notice in ``bpf_cfg_ctrl``, which now also waits for the ``RESYNC`` and ``CLEAR``
requests, and the row moved to ``retired.tsv``. M34, M37, M43 and M50 kept their text on one
line each. We drew two rows each for the APB registers, the configuration control and the core
read bridge, one module at a time with ``scripts/mutants.py draw --rows 2 <module>`` and the
default seed. ``bpf_register_block`` has no line with an operator of the fixed list and got no
row. The read bridge has no free data line besides that of M50, so both of its rows are control
rows. Every row runs against ``regs_small``.

===== ================= ===================================================== =====================
row   module            fault                                                 killed by
===== ================= ===================================================== =====================
M110  APB registers     every pending commit is aborted, not only one that    the testbench's cycle
                        meets a core in reset                                 watchdog
M111  APB registers     every completed write clears ``ABORT_CORE``           a ``STATUS`` read
                                                                              after a core reset
                                                                              during a read
M112  configuration     the reset notice clears on its acknowledge while a    a ``STATUS`` read
      control           request or read is still up                           after a short core
                                                                              reset
M113  configuration     the commit's check count never advances, so no copy   the testbench's cycle
      control           completes                                             watchdog
M114  core read bridge  a read starts when the bridge is enabled, with or     a counter read
                        without a request
M115  core read bridge  the acknowledge drops while the request is still high ``AckHeldUntilRelease``
===== ================= ===================================================== =====================

A run of the 13 rows on ``rtl/control`` alone (``make mutants MUTANTS='M03 M06 M07 M34 M37 M43
M50 M110 M111 M112 M113 M114 M115' JOBS=3``), the three rows of the error controller included,
killed all 13 in 163 s with 404 s of CPU on the shared machine. M111 fails a single check.

The record of taken requests added the rows below, written by hand on its new lines because a
random draw does not aim at them. M124 to M126 survived every ``regs_*`` test of the time, which
led to the cases ``core_cut`` and ``dropped_held``. M126 is waived in ``dv/mutants/waivers.txt``,
because the comparison it drops matters only when the flops of one synchronizer settle a clock
apart, which neither the simulation nor the proofs model.

===== ================= ===================================================== =====================
row   module            fault                                                 killed by
===== ================= ===================================================== =====================
M116  APB registers     a held write raises the bits the core took again      a second request in
                                                                              ``held_cut``
M117  configuration     the APB side opens with a completion on its way       ``OpenOnlyWhenDrained``
      control                                                                 in the formal
                                                                              harness's random run
M118  configuration     the record is cleared by a take, so it never holds    no request from a
      control                                                                 held write
M119  APB registers     any request write drops a pending commit's request    the phase "requests
                                                                              during a commit"
M120  APB registers     a setup phase is seen on ``PSEL`` or not ``PENABLE``  a second request in
                                                                              ``held_cut``
M121  configuration     a commit is never recorded as taken                   a second copy after
      control                                                                 an aborted commit
M122  APB registers     a completion on every clock of a request write        ``TakeNotOnCompletion``
M123  configuration     every toggle bit reads as a completion                ``TakeNotOnCompletion``
      control
M124  APB registers     a new write leaves out the bits of a stale record     no request from a new
                                                                              write in
                                                                              ``dropped_held``
M125  APB registers     a write that a core reset ends toggles its bits       ``DoneOnlyOnCompletion``
                                                                              in ``core_cut``
M126  APB registers     a new write does not wait for the core to see the     waived
                        last completion of its bits
===== ================= ===================================================== =====================

The rows M116 to M123 and the seven earlier rows of the two files were killed in one run of 255 s
(``make mutants MUTANTS='M34 M37 M43 M110 M111 M112 M113 M116 M117 M118 M119 M120 M121 M122
M123' JOBS=3``), and M124 and M125 in a run of 297 s.

Cover points
============

The cover points are things a user of the block would want to see happen at least once in the
regression. They live in ``dv/tb/bpf_tb_cover.svh`` as labelled immediate covers named ``cp_*``,
which Verilator records with ``--coverage-user``. Each point counts only what the block did and
the model agreed with, so an idle block or one that diverges from the model reaches none of them.

* An output point counts an event only when every word of both links matched the model and word
  0 came out on time. The point is then read from the event's own words.
* A register point counts a read only when ``PSLVERR`` was low and the data equalled the model's
  value when the transfer completed (``STATUS`` without ``COMMIT_PENDING``, as in the checked
  read).
* A ``PSLVERR`` point counts a transfer that completed with ``PSLVERR`` high for the listed
  reason, found from the address, the write data, ``rst_ni`` during the transfer and the
  model's ``COMMIT_PENDING`` when the transfer started. A refused read must return zero.
* The timebase points follow ``bc0_i``, ``ocr_i`` and ``CTRL.RESYNC`` with our own copy of the
  timebase rules, clock by clock from the ports. A resynchronization counts for its causes once
  a matched event that starts on or after the clock it was performed carries the resync bit. A
  bc0 error must also have set the bc0 bit of a matched event that starts on or after it.

Points are sampled at four places. ``event`` is a matched event as it leaves the block,
``model`` is the model's side information of that event (link verdicts and states, region
counts), ``APB`` is a completed transfer on the bus and ``ports`` is the timebase follower.

=========================== ============================================================ ============
point                       meaning                                                      sampled
=========================== ============================================================ ============
cp_err_crc                  a crc bit set in the error word                              event
cp_err_id                   an id bit set in the error word                              event
cp_err_missing              a missing bit set for a link that was ``ACTIVE`` and whose   event, model
                            verdict was missing (a lost frame, not a link still
                            qualifying)
cp_err_ecc                  the ``ecc`` bit set                                          event
cp_err_skipped              the skipped bit set                                          event
cp_late_error_link0         the late error bit set in the trailer of output link 0       event
cp_late_error_link1         the late error bit set in the trailer of output link 1       event
cp_epoch_flip               the trailer epoch differs from that of the previous matched  event
                            event, with no core reset between them
cp_commit_traffic           a ``CTRL.COMMIT`` accepted while the timebase runs, followed APB, event
                            by an epoch flip in a later event
cp_truncate_track           an overflow bit set for a region that truncated a core track event, model
cp_truncate_hadronic        the same for a hadronic cluster                              event, model
cp_truncate_em              the same for an EM cluster                                   event, model
cp_truncate_muon            the same for a muon                                          event, model
cp_halo_drop                an overflow bit set for a region that dropped a halo copy    event, model
cp_output_full              all 128 output ranks hold candidates, which only the large   event
                            build can reach (the small build has at most 96)
cp_output_short             between 1 and 127 output ranks hold candidates               event
cp_vertex_invalid           a zero vertex word in an event with candidates               event
cp_resync_first_bc0         the first bc0 after a core reset starts the timebase         ports, event
cp_resync_missing_bc0       a resynchronization after an orbit start without bc0         ports, event
cp_resync_misplaced_bc0     a resynchronization after a bc0 off the orbit start          ports, event
cp_resync_ctrl              a resynchronization requested by ``CTRL.RESYNC``             ports, APB,
                                                                                         event
cp_bc0_late                 a resynchronization on the late bc0 of an orbit              ports, event
cp_ocr                      an orbit ID of 0 in the trailer after an ``ocr_i`` pulse     ports, event
                            while the timebase runs
cp_pslverr_unmapped         an access to an unmapped address                             APB
cp_pslverr_read_only        a write to ``ID``, ``BUILD`` or a core-side register         APB
cp_pslverr_shadow_locked    a shadow register write while a commit is pending            APB
cp_pslverr_commit_pending   a ``CTRL.COMMIT`` write while a commit is pending            APB
cp_pslverr_core_read_reset  a core-side read during a core reset                         APB
cp_pslverr_ctrl_reset       a ``CTRL.RESYNC`` or ``CTRL.CLEAR`` write during a core      APB
                            reset
cp_apb_after_apb_reset      a transfer set up on the first pclk edge after               APB
                            ``presetn_i`` rises completes normally
cp_apb_after_core_reset     the first transfer after ``rst_ni`` rises, set up within two APB
                            pclk cycles of it, completes normally
cp_apb_reset_after_request  ``presetn_i`` asserts less than one ``pclk_i`` period after  APB
                            a ``CTRL`` write with a request bit completed
cp_apb_reset_short          the first transfer after an APB reset shorter than a core    APB
                            clock period completes normally
cp_ctrl_back_to_back        a ``CTRL`` write of ``RESYNC`` or ``CLEAR``, set up on the   APB
                            edge after a request write of the same bit completed,
                            completes normally
cp_core_read_over_apb_reset a core-side read over which ``presetn_i`` asserted completes APB
                            normally with the model's value
cp_ctrl_held_over_apb_reset a ``CTRL`` write with a request bit over which ``presetn_i``  APB
                            asserted completes without ``PSLVERR``
cp_abort_core               ``STATUS.ABORT_CORE`` read as 1                              APB
cp_abort_apb                ``CORE_STATUS.ABORT_APB`` read as 1                          APB
cp_eb_corrected             ``EB_CORRECTED`` read above zero                             APB
cp_eb_uncorrectable         ``EB_UNCORRECTABLE`` read above zero                         APB
cp_cb_corrected             ``CB_CORRECTED`` read above zero                             APB
cp_cb_uncorrectable         ``CB_UNCORRECTABLE`` read above zero                         APB
cp_ob_corrected             ``OB_CORRECTED`` read above zero                             APB
cp_ob_uncorrectable         ``OB_UNCORRECTABLE`` read above zero                         APB
cp_link_<kind>_<state>      ``LINK_STATE`` shows a link of that kind (track, hadronic,   APB
                            em, muon) in that state (down, hunting, qualifying, active),
                            16 points
=========================== ============================================================ ============

The 38 points ``cp_disp_*`` of the displaced-track cases are listed with the tests that hit them
in Displaced tracks at the top level. Like the points of the objects link, each is hit at the end
of a test that counted its case.

The small-build tests reach every point but ``cp_output_full``, which needs the 128 output ranks
of the large build and is reached by ``tb_large_output_full`` (Full output events). The other
large-build tests reach fewer points. Their link faults come from ``tb_large_link_faults`` and
their memory errors from ``tb_large_mem_unplaced``, which flips candidate buffer words only. No
large-build test is aimed at the timebase (bc0 errors, ``CTRL.RESYNC`` or a late bc0) or at
errors in the event and output buffers. Two small-build tests exist only to reach points that
the others leave out.

==================== ==========================================================================
test                 case and checks
==================== ==========================================================================
tb_cover_link_states Links 0, 2, 4 and 5, one of each kind, with ``QUAL_COUNT`` 6 and
                     ``ERR_LIMIT`` 2. Their frames are dropped over slots 12 to 17, their
                     ``link_up_i`` is low over slots 28 to 31 and their frames are dropped again
                     over slots 32 and 33. ``LINK_STATE`` is read while qualifying, active,
                     hunting, requalifying, down and hunting again, and each of the four links
                     must show exactly one lock loss.
tb_cover_apb         A commit written within 640 clocks of the flip at the first bc0 is still
                     pending when a core reset comes, so ``STATUS`` must show ``ABORT_CORE`` and
                     ``CONFIG_LOST`` with ``COMMIT_PENDING`` clear. After a new commit and a new
                     first bc0, reads and writes of unmapped addresses and writes to ``ID`` and
                     ``EVENTS`` must end with ``PSLVERR``.
==================== ==========================================================================

Coverage
========

``make coverage`` builds every testbench of ``make test`` again with Verilator's coverage, runs
the same tests with the same seeds and pass rules, and fails whenever ``make test`` would. Each
run writes its own coverage file. The files of the passing runs are then merged with
``verilator_coverage`` and checked by ``scripts/coverage.py``. Every point is summed over
instances, builds and tests, so a line counts as hit when any test of any build reaches it in any
instance.

Most builds get line and user coverage (``--coverage-line --coverage-user``). Three builds are
handled apart, to keep the run short and its memory within reach of a shared machine:

========================================== =============== =====================================
build                                      coverage        reason
========================================== =============== =====================================
``dv/tb/tb_large`` (``COVERAGE_USER``)     user only       Line coverage would more than double
                                                           its compile time, which sets the
                                                           length of the run. The user points
                                                           cost next to nothing, and they hold
                                                           ``cp_output_full``.
``dv/unit/regionizer/regionizer_small``    none            ``tb_small`` alone reaches every line
(``COVERAGE_PLAIN``)                                       and branch of the regionizer, and the
                                                           coverage compile of this build needs
                                                           9.6 GB.
``dv/unit/regionizer/regionizer_large``    none            Its lines are those of the small
(``COVERAGE_PLAIN``)                                       build and the eta rows of the region
                                                           membership, which
                                                           ``region_member_large`` covers.
========================================== =============== =====================================

The runs of a user-only build count for the cover points alone. In the full run of 195 tests that
came before the region membership had tests of its own, the only lines that no build with line
coverage reached were the eta rows of ``bpf_region_member.sv``, which only the large build
elaborates. They are now covered by ``region_member_large``, a unit test of that module with
``BUILD=1`` (Measured figures).

Two figures are checked, and each must reach 90 % after the exclusions:

* Lines. A source line counts once, and it is hit when every line or branch point whose
  statements include it is hit, which is the rule of ``verilator_coverage --annotate``.
* Branches. These are the arms of every ``if`` (an ``if`` without ``else`` has an empty else
  arm), every ``case`` (the ``default`` arm included) and every ``?:``.

The test plan's cover points are the user coverage points of the top-level builds whose name
contains ``cp_``: SVA cover statements and covergroup bins in ``dv/tb``. The target lists each
one with its hits per build (``cp_output_full`` shows ``tb_large 156, tb_small 0``) and fails on
a point with no hits in either build. It also fails when a ``cp_`` label in the ``dv/tb``
sources has no point in the data, for example because its build ran without coverage.

The target fails as well when data it expects is missing:

* a missing or empty coverage file of a passing test, or an unparsed line in one,
* a build with coverage none of whose tests gave data, for example because all of them failed,
* a run of a user-only build whose data holds no user point,
* data without a single RTL line or branch point, or an error of ``verilator_coverage``.

Tests that fail are reported as in ``make test`` and leave their data out, because a simulation
that stops on ``$fatal`` writes none.

Exclusions
----------

``dv/coverage/*.txt`` holds one exclusion a line: either a place (``rtl/<file>:<line>`` or
``rtl/<file>:<first>-<last>``) or the name of a cover point (a glob), followed by its reason. An
exclusion takes only missed points, so a reached line is never hidden. An exclusion without a
reason, or one that takes no missed point, fails the target. We exclude only what no stimulus
can reach, such as the default arm of a case that already names every value.

Verilator 5.052 does not count an ``if`` or ``case`` arm of a function that ends in ``return``.
In ``if (value > PHI_MAX) return value - PHI_PERIOD;`` the ``if`` arm reads zero however often
it is taken, while the same test written with a result variable and ``else`` is counted. Such
arms are reached, so we leave them missed rather than excluded. The functions in which they were
found (in ``bpf_link_dr2.sv``, ``bpf_pu_weight.sv``, ``bpf_region_member.sv`` and the slot map of
``bpf_region_engine.sv``) now set a result variable, and no such arm is known to remain.
To see whether one is taken, compare its function's call count with the count of the opposite
arm in ``annotated/``.

Output
------

The target writes these into ``build/ci/coverage`` (``COVERAGE_DIR``):

===================== =====================================================================
file                  contents
===================== =====================================================================
``report.txt``        lines and branches per RTL file and in total, the table it prints
``merged.dat``        the merged coverage data of every passing run
``annotated/``        the sources annotated by ``verilator_coverage``, missed lines marked
                      ``%000000``
``missed.txt``        every missed line and branch arm after the exclusions
``holes.txt``         the missed places as line ranges, largest first
===================== =====================================================================

``COVERAGE_USER`` and ``COVERAGE_PLAIN`` take globs of builds (``dv/tb/tb_large``). A build
matching neither gets line and user coverage, and one matching both fails the target. The tests
of every build count for the pass or fail of the target.

Measured figures
----------------

The tests, lines, branches and cover points of the README (section Results) come from the whole
run of ``make coverage`` in the CI run of the delivered tree. In it ``tb_large`` records its cover
points alone, the large and small regionizer builds run plain and the four exclusions of
``dv/coverage`` apply. An earlier run had 7 lines and 7 arms missed, in the region engine's slot
map and the link stage's unbuilt slots. The reduced-size unit builds
``link_stage_reduced`` and ``engine_reduced`` and the slot map written with a result variable
now reach them (see the runs of those two folders below). With ``region_member_small`` alone the
membership keeps the miss of earlier runs (41 of 51 lines, 4 of 12 branches), so its eta rows
are recorded by ``region_member_large``.

The region membership tests (``region_member_small``, ``region_member_large`` and
``region_member_large_seed7``) drive one ``bpf_region_member`` lane. The lane gets every phi value
from -1024 to 1023 at 24 eta values in the large build (6 in the small one), which are both
sides of every row edge, the ends of the range, 0 and plus and minus 600. It then gets every eta
value at 38 phi values, which are both sides of every core and halo edge of every sector, at the
edge and at its aliases one period away, so that every edge is also reached through the input
wrap. 40,000 random objects follow,
half of their coordinates from those values, with idle clocks between them. One clock later
``phi_o``, ``core_o`` and ``halo_o`` are compared with our own implementation of the Regions
rules of the interface, which writes the edges as numbers instead of taking them from
``bpf_pkg``. The test also fails unless every region saw a core copy and a halo copy, phi wrapped
from both sides, and in the large build an object reached four regions. Moving one edge of the
implementation by a unit (the row edge -23 or 115, the core half-width 240 or a sector centre)
or the latency by a clock made the tests fail.

Three unit cases were added for the misses of an earlier run. ``link_stage_dr2`` drives
``bpf_link_dr2`` alone with every phi and eta difference, every pair of differences from -33 to
33 and 60,000 random pairs, and checks each distance against the linking model's ``distance2``
with each coordinate above 30 counted as 31. The register test writes ``CTRL.COMMIT`` again as
soon as the last request drops, with an orbit start in between, and checks that both banks
then hold the commit. ``regs_large_faster_apb`` (pclk period 1.37 ns) is the test in which the
request waits for the last acknowledge to fall. ``pu_weight`` weighs one neutral against a
single neighbour in each of the 32 track slots in turn. The other misses of that run were arms
of functions that end in ``return``, which Verilator does not count, and the functions now set
a result instead. A run filtered with ``TEST_FILTER`` fails the target as a whole, because the
exclusions of files outside it take no missed point and the top-level cover points have no data.

The link stage and the region engine each have a second unit build at the parameters of their
layouts, because some of their lines are only taken when a unit builds fewer slots than the
store holds:

====================== ======================================================= ================
build                  parameters                                              tests
====================== ======================================================= ================
``link_stage_reduced`` ``TRACKS`` 8, ``HAD_CLUSTERS`` 4, ``EM_CLUSTERS`` 4,    directed, random,
                       ``MUONS`` 2                                             timing, reset
``engine_reduced``     ``LINK_TRACKS`` 4, ``LINK_HAD_CLUSTERS`` 2,             seeds 1 and 7,
                       ``LINK_EM_CLUSTERS`` 2, ``LINK_MUONS`` 1, ``PU_LANES``  200 events each
                       2, ``RANKS`` 4
====================== ======================================================= ================

The random stores still fill every slot of every kind. The models are given the store with the
slots that are not built emptied, and the engine model also gives no pile-up term to a track
from slot ``PU_LANES`` on and keeps ``RANKS`` ranks. A comparison against such a model could
pass without ever meeting an object in an unbuilt slot, so every random test of these builds
fails unless some event would have come out otherwise with every slot built (and, in the engine,
with every lane). With seed 1 that was 243 of the 300 events of ``link_stage_reduced_random``
and 177 of the 200 events of ``engine_reduced``, where 21 events also changed with the lanes
(``make test TEST_FILTER='link_stage_reduced_random,engine_reduced'``).
The directed test adds a case ``unbuilt`` in which the closest partner of a built object sits in
the first unbuilt slot of each kind (a track, a hadronic cluster, an EM cluster, and a muon on a
track that also has a built EM cluster), with the results worked out by hand. We checked that
the tests fail on altered copies of the RTL. Without the emptying of unbuilt track slots all four
``link_stage_reduced`` tests fail, and both ``engine_reduced`` tests fail with the pile-up
weighting built with ``LINK_TRACKS`` lanes or with the second arm of the slot map moved by one.

The coverage tools were run on these two folders alone, once before the reduced builds were
added and once after, every test of both folders each time::

    scripts/run_tests.py --coverage --out <dir>/test --jobs 4 --seed 1 dv/unit/engine dv/unit/link_stage
    scripts/coverage.py --runs <dir>/test/coverage_runs.txt --out <dir>/cov

All 8 and then all 14 tests passed.

========================== ======================= ======================= ===================
file                       figure                  before                  after
========================== ======================= ======================= ===================
``bpf_link_stage.sv``      lines                   173 of 178              178 of 178
\                          branches                53 of 58                58 of 58
``bpf_region_engine.sv``   lines                   2 of 4                  9 of 9
\                          branches                2 of 4                  0 of 0
========================== ======================= ======================= ===================

The emptying of unbuilt slots (lines 183, 187, 191 and 195 of the link stage) and the dropped
result of an unbuilt track (line 240) are now hit. No exclusion was added. The region sorter's
exclusion still takes its point, and the other three fail these runs as unused only because
their files are in neither folder, as do the 55 cover labels of ``dv/tb``. The other misses of
these runs are in the RAM models, whose other lines are reached by tests of other folders.

The slot map ``cand_slot`` of ``bpf_region_engine.sv`` first read as two lines and two arms
missed in these runs, although the product build reaches all three of its returns (the function
was entered 657,196 times in the four engine tests). Its arms ended in ``return``, which
Verilator does not count (Exclusions). The function is now written with a result variable and
``else if`` arms, as the other functions were, and ``make equiv EQUIV_GATE=.`` found the change
equivalent in both builds. The same two folders then gave 9 of 9 lines of the region engine and
818 of 837 lines and 212 of 215 branches in total, every miss of them in the RAM models.

Coverage costs build time above all. The first table compares ``make test`` and ``make
coverage`` at ``JOBS=2`` on the same machine, in runs made when ``tb_small`` had 40 tests. Other
jobs loaded the machine three to five times over, so only the CPU times (user and system)
compare.

============================================ ================ ====================
build                                        ``make test``    ``make coverage``
============================================ ================ ====================
``tb_small``, build                          603 s            1,358 s
``tb_small``, the 40 tests it had then       120 s            162 s
``formal_cfg_ctrl``, build                   22 s             34 s
``formal_merge_fifo``, build                 17 s             29 s
``ecc_ram_d8_l2``, build                     71 s             117 s
``tb_large``, build                          912 s to 984 s   not built with lines
============================================ ================ ====================

The test times are the simulator's own CPU figures from the run logs, and the ``tb_large`` figure
for ``make test`` is the one given under Large build at the top level. In CI, ``make coverage``
took 1,403 s in an earlier run on an otherwise idle machine, and its tests took 1,654 s in a
later run with two layouts beside it.

The second table gives the build times of three runs. The filtered runs are ``make coverage``
with ``TEST_FILTER`` set, at ``JOBS=4`` with a load average of about 18 on the 8 cores, made when
the regionizer unit tests were first built without coverage. The earlier CI run is the
clean-clone ``.ci/run`` of 33 min 6 s on an otherwise idle machine, in which ``tb_large`` was
built plain and ``regionizer_small`` with coverage. The CI run with two layouts is a later
run of ``.ci/run`` with two layouts running beside it, which did not record the unit builds.

=============================== ===================== ===================== =====================
build                           filtered runs         earlier CI run        CI run, two layouts
=============================== ===================== ===================== =====================
``tb_large``, user coverage     939 s, CPU 1,197 s    788 s, CPU 1,340 s    820 s, CPU 1,154 s
alone                                                 (plain)
``tb_small``, line and user     934 s, CPU 993 s      826 s                 576 s
coverage
``regionizer_small``, plain     30 s, CPU 48 s,       460 s, 9.6 GB         not recorded
                                0.8 GB                (coverage)
``region_member_small`` and     17 s and 24 s         not yet a test        not recorded
``_large``, line and user
coverage
=============================== ===================== ===================== =====================

The user points leave the compile of ``tb_large`` about as long as the plain one, and the plain
``regionizer_small`` saves about 400 s of its coverage build.

Since these runs both top-level builds compile the testbench's initial process at ``-O0`` (Large
build at the top level), and ``tb_small`` is split like ``tb_large`` and compiled on four jobs.
We ran ``scripts/run_tests.py --coverage`` with the arguments of ``make coverage``,
``TEST_FILTER='tb_*,!tb_large*'`` and four jobs, at a load average of about 15. ``tb_small``
built with line and user coverage in 126 s of wall time and 245 s of CPU time, and all 98 of its
tests passed 284 s after the build started. Verilator declares the same coverage points in the
same order with the split build line as with the earlier one, compared in the generated C++. We
also compiled the initial process of that build at ``-Os`` (285 s of CPU time for the one file)
and linked it in place of the ``-O0`` object. ``tb_commit_window_sweep_slow_apb``,
``tb_mem_unread``, ``tb_cover_apb`` and ``tb_bc0_late_past_skip`` wrote byte-identical coverage
files with both binaries, and the first took 40.0 s and 41.1 s of CPU time, run side by side.

The runner also compiles Verilator's run-time library and the DPI sources once per run and copies
the objects into every other build with the same flags. A coverage run at ``JOBS=3`` of the 13
builds that ``dv/unit/common`` had then copied 65 of the 72 such objects. The five run-time objects of a
coverage build took 16 s of CPU time to compile when we timed them once, so each build that
copies them saves about that much.

CI time
=======

``.ci/run`` runs ``make coverage``, which builds and runs every test of ``make test``, and beside
it ``make -j $(nproc) lint elab weights model-check formal``. On four cores or more it starts
``make mutants`` once that is done and both top-level testbenches are built, on half the cores.
On fewer cores the two builds run one at a time, and the mutants start at once on every core.
They run at ``nice`` 5. Every other make takes its number of jobs from ``nproc``, which counts the
cores the run is given, so ``taskset -c 0,1 .ci/run`` runs on two jobs throughout, and a build
line's own ``-j`` is cut to ``JOBS``. The runner writes the start and end of every build and test
run to ``build/ci/coverage/test/timeline.txt``, and ``make mutants`` prints each row's build and
run in its log. The table below sums them per build, per test folder and per mutant test.

The mutants used to start with the side targets. In a run of commit 737ea1f on 8 cores, four
mutant builds reached their limit of 1,800 s with no CPU time used, the two top-level testbench
builds took about 2,550 s instead of 1,323 s, and the run failed after 3,280 s. The same four rows
were killed in 3 minutes on the idle machine. A second start of that run, with ``free`` read every
5 s and stopped after 7 minutes, left 160 MB of the 24 GB free four minutes in, with the
Verilator processes of the two top-level testbenches at 7.4 GB and 3.5 GB, the elaboration of the
large build at 3.3 GB and the mutant builds beside them. Every process then stalled. The two
builds alone reach about 21 GB later on, when the compiles of their largest files (100 MB and
87 MB of C++) run at 8.5 GB and 6.9 GB side by side. With the mutants waiting for the side
targets alone (commit a7772f3), ``.ci/run`` passed in 1,240 s with 2.5 GB free at that point. With
the mutants waiting for the two builds as well, the runs of commits f6c1a45 and 7f109a9 passed in
1,609 s and 1,604 s, with at least 4.9 GB and 2.6 GB free, read the same way. The low point of both
is that pair of compiles, before the mutants start. We kept the slower order, because it keeps
the mutant builds out of that point whatever their timing, although these three runs do not show
a larger margin for it.

The README (section Results) gives the time of ``.ci/run`` on the delivered tree. The table
below measures the changes listed after it, on earlier trees. The run before them is ``.ci/run``
on a clean clone with an empty HOME on the 8-core machine, with other builds and two syntheses
beside it at a load average of 7 to 17. The run after them is the same command on the tree with
the redesigned objects stage, before displaced tracks, with one layout on three threads beside it.
Times are in seconds, wall and CPU (user and system). The side targets and the coverage merge
were timed apart, one at a time, on the tree before the objects stage was redesigned, because
``.ci/run`` runs them together. A step that is missing in one column did not exist in that run.

============================================== =========== ========== ========== =========
step (tests or rows before, after)             before wall before CPU after wall after CPU
============================================== =========== ========== ========== =========
build tb/tb_large                              388         687        632        807
tests of tb/tb_large (101, 101)                2,329       1,895      2,089      1,805
build tb/tb_small                              214         420        561        560
tests of tb/tb_small (145, 145)                1,810       1,714      1,763      1,523
build formal/formal_cfg_ctrl                   4           4          3          3
tests of formal/formal_cfg_ctrl (2, 2)         1           1          6          6
build formal/formal_core_read_bridge           3           3          3          3
tests of formal/formal_core_read_bridge (2, 2) 1           0          2          1
build formal/formal_jet_finder                 9           17         9          14
tests of formal/formal_jet_finder (2, 2)       1           1          5          5
build formal/formal_link_fsm                   3           4          3          3
tests of formal/formal_link_fsm (2, 2)         0           0          2          2
build formal/formal_merge_fifo                 3           3          3          3
tests of formal/formal_merge_fifo (2, 2)       0           0          1          1
build formal/formal_merge_node                 4           4          4          3
tests of formal/formal_merge_node (2, 2)       1           0          2          2
build formal/formal_pulse_sync                 3           3          3          3
tests of formal/formal_pulse_sync (2, 2)       0           0          2          1
build formal/formal_region_slots               4           4          3          3
tests of formal/formal_region_slots (2, 2)     1           0          2          2
build common/crc32                             4           4          3          3
tests of common/crc32 (2, 2)                   0           0          0          0
build common/ecc_ram_d128_l3                   55          90         16         26
tests of common/ecc_ram_d128_l3 (1, 1)         1           0          2          1
build common/ecc_ram_d8_l2                     55          89         15         24
tests of common/ecc_ram_d8_l2 (2, 2)           1           0          2          1
build common/ecc_ram_d8_l3                     55          90         15         24
tests of common/ecc_ram_d8_l3 (2, 2)           1           0          2          1
build common/event_buffer                      6           6          3          3
tests of common/event_buffer (2, 2)            0           0          0          0
build common/pulse                             3           4          3          3
tests of common/pulse (1, 1)                   0           0          0          0
build common/ram                               4           5          3          3
tests of common/ram (2, 2)                     0           0          1          1
build common/ram_macro_100x50                  3           4          3          4
tests of common/ram_macro_100x50 (1, 1)        0           0          0          0
build common/ram_macro_128x72                  4           5          3          3
tests of common/ram_macro_128x72 (2, 2)        0           0          1          1
build common/ram_macro_256x40                  4           4          3          3
tests of common/ram_macro_256x40 (1, 1)        0           0          1          0
build common/ram_macro_32x150                  10          19         11         18
tests of common/ram_macro_32x150 (1, 1)        0           0          0          0
build common/ram_macro_64x64                   4           4          3          4
tests of common/ram_macro_64x64 (1, 1)         0           0          0          0
build common/ram_macro_64x80                   4           4          3          3
tests of common/ram_macro_64x80 (1, 1)         0           0          0          0
build common/secded                            4           4          3          3
tests of common/secded (2, 2)                  0           0          1          0
build engine/engine                            30          50         16         22
tests of engine/engine (2, 2)                  0           0          2          1
build engine/engine_reduced                    25          44         14         20
tests of engine/engine_reduced (2, 2)          1           0          3          3
build error_ctrl/large                         685         803        12         19
tests of error_ctrl/large (2, 2)               1           0          5          4
build error_ctrl/small                         485         565        11         17
tests of error_ctrl/small (2, 2)               1           0          4          3
build framer/framer                            11          17         8          14
tests of framer/framer (6, 6)                  1           0          3          2
build global_sorter/gs_large                   29          49         23         36
tests of global_sorter/gs_large (10, 10)       4           2          17         15
build global_sorter/gs_small                   11          20         9          16
tests of global_sorter/gs_small (9, 9)         2           0          2          1
build ingress/ingress_large                    90          138        92         127
tests of ingress/ingress_large (2, 2)          30          26         24         22
build ingress/ingress_small                    31          50         30         50
tests of ingress/ingress_small (4, 4)          23          17         18         15
build jet_sorter/jet_sorter                    11          19         14         23
tests of jet_sorter/jet_sorter (11, 13)        5           2          19         15
build link_stage/link_dr2                      6           6          4          4
tests of link_stage/link_dr2 (1, 1)            0           0          1          1
build link_stage/link_stage                    28          39         13         21
tests of link_stage/link_stage (5, 5)          2           1          9          7
build link_stage/link_stage_reduced            26          49         12         21
tests of link_stage/link_stage_reduced (4, 4)  1           1          6          5
build met/met                                  6           6          4          4
tests of met/met (10, 10)                      2           1          4          3
build model/model                              10          18         9          14
tests of model/model (1, 1)                    1           0          1          1
build object_stage/object_stage                52          78         17         31
tests of object_stage/object_stage (9, 9)      12          8          54         46
build objects/jet_cone                                                10         15
tests of objects/jet_cone (0, 1)                                      1          1
build objects/jet_finder                       17          29         11         19
tests of objects/jet_finder (11, 11)           10          7          23         19
build pu_weight/pu_weight                      22          40         21         34
tests of pu_weight/pu_weight (2, 2)            10          8          10         8
build region_sorter/cand_buffer                11          21         10         14
tests of region_sorter/cand_buffer (2, 2)      1           0          1          1
build region_sorter/region_sorter              9           10         5          5
tests of region_sorter/region_sorter (2, 2)    3           2          11         10
build regionizer/region_member_large           8           15         9          12
tests of regionizer/region_member_large (2, 2) 2           1          4          4
build regionizer/region_member_small           4           5          3          4
tests of regionizer/region_member_small (1, 1) 0           0          1          1
build regionizer/regionizer_large              62          89         62         79
tests of regionizer/regionizer_large (2, 2)    6           5          5          4
build regionizer/regionizer_small              20          30         22         31
tests of regionizer/regionizer_small (2, 2)    1           1          1          1
build regs/large                               21          40         14         23
tests of regs/large (3, 3)                     1           1          6          5
build regs/small                               23          43         13         18
tests of regs/small (2, 2)                     1           0          2          2
build tau/tau                                  14          26         14         20
tests of tau/tau (11, 13)                      5           3          22         18
build timebase/timebase_large                  36          60         46         53
tests of timebase/timebase_large (1, 1)        18          18         13         12
build timebase/timebase_small                  22          43         22         37
tests of timebase/timebase_small (2, 2)        39          37         25         25
build vertex/vertex_large                      22          41         19         28
tests of vertex/vertex_large (2, 2)            2           1          1          1
build vertex/vertex_small                      15          27         14         24
tests of vertex/vertex_small (2, 2)            1           0          1          0
mutants on cand_buffer (1, 1 rows)                         47                    34
mutants on common_crc32 (1, 1 rows)                        8                     6
mutants on common_ecc_ram_d8_l2 (1, 1 rows)                154                   46
mutants on common_event_buffer (1, 1 rows)                 9                     6
mutants on common_secded (2, 2 rows)                       11                    10
mutants on error_ctrl_small (3, 3 rows)                    1,561                 61
mutants on framer_basic (2, 2 rows)                        54                    28
mutants on framer_faults (1, 1 rows)                       12                    6
mutants on gs_small_random (5, 5 rows)                     112                   70
mutants on ingress_small (3, 3 rows)                       197                   213
mutants on jet_cone_sweep (0, 1 rows)                                            20
mutants on jet_finder_mixed (8, 7 rows)                    147                   119
mutants on jet_sorter_random (3, 2 rows)                   92                    35
mutants on link_stage_dr2 (1, 1 rows)                      10                    9
mutants on link_stage_random (8, 8 rows)                   268                   164
mutants on met_mixed (4, 3 rows)                           48                    21
mutants on object_stage_gaps (2, 3 rows)                   122                   101
mutants on pu_weight (3, 3 rows)                           135                   129
mutants on region_member_large (1, 1 rows)                 10                    9
mutants on region_sorter (1, 1 rows)                       18                    15
mutants on regionizer_large (1, 1 rows)                    154                   190
mutants on regionizer_small (2, 2 rows)                    66                    72
mutants on regs_small (5, 5 rows)                          161                   100
mutants on tau_mixed (8, 4 rows)                           171                   65
mutants on timebase_small (4, 4 rows)                      152                   197
mutants on vertex_small (5, 5 rows)                        130                   125
make lint (measured apart)                                            106        60
make elab (measured apart)                                            175        164
make weights (measured apart)                                         19         17
make model-check (measured apart)                                     23         22
make formal (measured apart)                                          105        181
coverage merge and report (measured apart)                            36         30
make coverage in all                           1,377                  1,301
make mutants in all                            875         4,092      434        1,922
.ci/run in all                                 2,288       12,266     1,332      8,540
============================================== =========== ========== ========== =========

The changes, each of which leaves the tests, their seeds and lengths, the assertions, the
coverage thresholds, the cover points and every mutant row's outcome as they were:

* The error controller testbench called its clock step from 188 places, and Verilator inlines a
  task at every call, so each of its two builds generated about 100 MB of C++ (685 s and 485 s
  of wall time with coverage) and each of its three mutant rows took about 370 s of CPU. The
  step's body now runs in a process of its own, and ``step()`` only asks for a clock and waits for
  it. The four test logs are identical, line for line, before and after, and each build takes
  about 20 s.
* Most unit testbenches compile their C++ at ``-O0`` (``-MAKEFLAGS OPT_FAST=-O0`` and the like on
  their build lines). Their runs are short, so the build time saved is larger than the run time
  lost, in ``make coverage`` and in every mutant row. The timebase, ingress and pile-up weighting
  testbenches keep ``-Os``, because at ``-O0`` ``timebase_small`` ran 85 s instead of 12 s and
  ``ingress_small`` 24 s instead of 5 s.
* ``make mutants`` runs beside ``make coverage`` instead of after it. It fills the cores that the
  top-level builds and the last long tests leave idle, and runs at a lower priority so that the
  top-level builds, which set the length of the run, keep theirs.
* The side make takes ``nproc`` jobs instead of 4, and the runner gives no build more compile
  jobs than ``JOBS``.
* The wall-clock limits of a test run (900 s), a build (3,600 s) and a proof (1,200 s) are sized
  for a two-core run, where the large testbench took 1,636 s to build beside the mutants and the
  jet finder proof did not finish in its old limit of 400 s. They only catch a hung process.

Every mutant row already ran against a unit test, and each row builds only its test's
testbench. No long test was shortened, because no test plan analysis showed which of their cover
points and checks a shorter run would keep.

On two cores (``taskset -c 0,1`` on the whole of ``.ci/run``, on a clean clone with an empty
HOME) the tree before the new mutant rows of the redesigned objects stage took 75 min 31 s and
8,503 s of CPU, within the aim of 100 minutes. That run failed, because the jet finder proof hit
its old limit of 400 s while sharing the two cores. The limits were raised after it, and the
two-core run was not repeated on the delivered tree (known issues).

Gate-level check
================

``make gate`` simulates a synthesized ``bpf_top`` netlist of the small build in Icarus Verilog with
the ASAP7 RVT cell models and ``empty.v`` from ``platforms/asap7/verilog/stdcell`` under
``FLOW_HOME``. The netlist is the ``make synth`` result of ``bpf_top`` unless ``NETLIST`` names
another. The register-file macros are simulated by the macro models of the unit tests
(``dv/unit/common/regfile``), started with every word and read register at X (``+regfile_x``).
Icarus leaves every flop at X too, so both checks start from an unknown state. A macro model reports
an access with an unknown enable or address as an error, which fails the check, and turns into X
every bit that such a write might change. The testbench (``dv/gate/bpf_gate_tb.sv``) uses the clock
phases of the top-level testbench, a core half period of 1,134 ps from time 0 and an APB half period
of 4,885 ps from 3.3 ns. A missing netlist, cell model, Verilator binary or replay file, a compile
error, a time-out and an unparsed line all fail the target. The run script ``dv/gate/run_gate.py``
writes the compile and run times and the peak memory to ``build/ci/gate/summary.txt``. It reads the
netlist with ``scripts/yosys_netlist.py``, the reader that ``dv/gate/x_cone.py`` and
``syn/parts_check.py`` use as well. The reader stops with the line's number on any line that is
not a statement Yosys writes, on a line inside an instance that is not a connection and on a
block that does not close, and it also stops on a file that ends inside a statement or a module.

Check 1 starts from X with every input low and the links down:

================================ =============================================================
step                             when
================================ =============================================================
both resets fall                 200 ps
``rst_ni`` released              core edge 16
``presetn_i`` released           APB edge 8, about 36 core clocks in
``bc0_i`` high for one clock     core clock 100, so that the event schedule runs
``out_valid_o``, ``out_ctrl_o``  0 or 1 at every core edge from edge 4 to ``GATE_HORIZON``
                                 (default 1,024)
``pready_o``, ``pslverr_o``      0 or 1 at every APB edge from edge 4 to the end
================================ =============================================================

An X or Z fails with the signal and the clock. The outputs are sampled half a clock before each
edge.

Check 2 replays one top-level test (``GATE_TEST``, default ``tb_gate_smoke``). That test sends
eight events over skewed links with ``QUAL_COUNT`` 1, writes a second commit during traffic, which
stays pending until 640 clocks after the flip at the first bc0, checks that a shadow write is
refused meanwhile and accepted afterwards, and reads the status registers, every counter of link
0, the missing count of every link and every counter of the full region against the model. It
runs 1,671 core clocks with 15 whole events, 2,020 output words and 38 reads, against 5,776
clocks for ``tb_ties``, as the replay check of ``make gate`` counts them (its ``replay:`` line).
Every top-level test ends two APB edges after its last read, so that the dump holds that read's
completion. ``GATE_SIM=verilator`` runs the replay in Verilator instead of
Icarus, with the macro words and the flops at random values from ``GATE_SEED``, so only check 1
sees X. ``make gate`` runs the test through ``make test`` first, then runs its Verilator binary
again with ``+gate_dump=<folder>``, which must pass as well. The hook in
``dv/tb/bpf_tb_dump.svh`` then writes two files, 2 ps after every rising edge. ``core.txt`` has one
line per core clock with the inputs driven after that edge and the model's output for that edge.
Its output fields hold the check bits, valid and ctrl bits and data words of all three output
links, link 2 (the objects link) first. Link 2 is compared word by word with the same rules as
links 0 and 1. The replay fails when it compared no word of the objects link, and ``run_gate.py``
counts the valid words of every link in ``core.txt`` and fails a whole replay whose counts differ.
``run_gate.py --dump-from <folder>`` replays the files of an earlier run.
``apb.txt`` has one line per APB edge with the APB inputs, the number of core edges so far and,
where a transfer completed, the model's value at its setup and completion edges. The gate-level
testbench drives the same inputs on the same edges and compares the outputs with the same rules
as the top-level scoreboard:

=============== ======================================== =========================================
output          compared                                 expected
=============== ======================================== =========================================
``out_valid_o`` every clock but the first                model, low during the core reset
``out_ctrl_o``  while the model's output is valid        model
``out_data_o``  while valid, and from 2 clocks after the model, zero when idle
                reset release
``prdata_o``    every completed read                     model at setup or completion, for
                                                         counters (``0x500`` to ``0x7FF``) any
                                                         value in between, STATUS bit 0 masked
``pslverr_o``   every completed read                     model at setup or completion
``pready_o``    every APB edge of a recorded transfer    high where the transfer completed, low
                                                         in its wait states
=============== ======================================== =========================================

We compare ``pready_o`` with the recorded handshake because a replay cannot wait for it. A netlist
that answers on another edge fails there instead of running out of step with the file. Each APB
line also carries the core edge count of the Verilator run, which must match, so the two clocks
keep their phases. ``GATE_CLOCKS=N`` stops the replay after N core clocks for a partial run, which
is reported as a failure because it did not reach the end of the test.

Both checks start the macro words at X. ``GATE_RAM_ZERO=1`` starts them at zero instead, a valid
SECDED codeword, for the replay only. The protected RAMs neither count nor write back a word that
has not been written since the core reset (Microarchitecture, section Protected RAM), so an X word
stays in its buffer until it is written and never reaches a macro's write enable or address.

A flop without reset can also stay at X in Icarus where the RTL clears it, because synthesis may
fold the clear into the logic of the next value. For example, a bit of a running sum may be
written as ``~q & q`` on the clearing clock, which is 0 in silicon and X in simulation. With
``GATE_EXPAND`` set, ``GATE_START=random`` therefore starts every flop and macro word of the Icarus
replay at a random value drawn from ``GATE_SEED``, as the top-level tests and silicon do. The reset
check always starts from X.

To find where an X comes from, ``GATE_WAVE`` names the netlist scopes that Icarus dumps into
``wave_<check>.fst`` in the run folder, as instance paths below ``bpf_top`` with ``/`` between
the instances and an optional depth in front. ``GATE_WAVE='u_output_framer 1:u_vertex_finder'``
dumps the whole output framer and the nets of the vertex finder's own level, and
``GATE_WAVE_FROM=N`` starts the dump at core clock N. ``GATE_DIR`` moves the run folder (default
``build/gate`` under ``BUILD_DIR``), so that two netlists can be checked side by side. The compile
of the synthesized top needs about 12 GB, so on a shared machine ``GATE_LOCK=<file>`` holds that
file with ``flock`` while a bench compiles.

A dump shows where an X is but not whether silicon would have it too. ``dv/gate/x_cone.py`` reads
one module of the netlist and the dump of one of its instances, takes the values 1 ps before a
given core edge, and finds every flop of the module whose next value is X there. It then sets the
X leaves of that flop's input cone (flop outputs and module inputs) to every combination of 0 and
1. When all of them give the same next value, the X exists only in simulation, and the script
names the cell where the two complementary inputs meet. A flop that holds an unknown value depends
on its own output and is listed as such, which is correct. For example:

.. code-block:: text

   python3 dv/gate/x_cone.py --netlist <1_2_yosys.v> --module '<module of the instance>' \
     --wave build/ci/gate/wave_replay.fst --scope '<instance path in the dump>' --edge 700 \
     --flops 'sum_q.*'

Gate-level results
------------------

The README (section Results) gives both checks on the small top of the delivered tree. The runs
below are of earlier trees. The small top with the objects stage and displaced tracks, before the
build parameter (``make synth SYNTH_TOP=bpf_top SYNTH_HIERARCHICAL=1``, 1,712,223 cells, 73 min
48 s at 8.2 GB), passed both checks of ``make gate GATE_EXPAND=table GATE_START=random``. Check 1
passed from X in 231 s with ``out_valid_o`` high on 453 clocks, and the replay of
``tb_gate_smoke`` compared 3,030 output words (1,010 on the objects link), 38 reads and 6 writes
without a difference in 412 s. Each compile took about 100 s at 5.60 GB.

An earlier replay on the word-level netlist of ``make gate-word-netlist`` failed on 8 objects-link
words, where the missing transverse energy came out about 100 counts high. The cause was in the
CORDIC's gain products. slang types a part-select of a variable of a signed typedef as signed, so
Yosys sign-extended the low and high slices of ``x`` into the products, while Verilator
zero-extends them. The slices now go through plain unsigned vectors. The met unit tests pass on a
word-level netlist of ``bpf_object_met`` with the fix and failed on 129 of 2,612 checks without
it. We then listed, from slang's AST dump of the large build, every part- or bit-select that slang
types as signed. The only ones widened by a cast or an assignment were those two slices, and the
rest are sign tests, same-width compares and concatenations. That list was made once by hand and
is not a CI check. The rows below predate the objects link and compare links 0 and 1 only.

The synthesized small-build top before the event objects (``make synth SYNTH_TOP=bpf_top
SYNTH_HIERARCHICAL=1``, ``1_2_yosys.v``, 311 modules and 1,567,780 cells and macros) compiles in
Icarus with ``GATE_EXPAND=table`` in 99 to 125 s at 5.13 GB, and a run takes 1.40 GB. The netlist
of the tree before the region slots stopped clearing their bodies had 1,592,058 cells. It did not
compile in Icarus within 12 GB with one instance per cell. With ``GATE_EXPAND=1``, each of its
1,421,352 combinational cells written as one assignment, it compiled in 130 s at 11.7 GB and a run
took 3.4 GB. That was measured before the flop output buffers were dropped from the copy and has
not been run since. On a copy of that netlist without the link stages and pile-up weighting, both
forms gave the same value on each of the 223,832 dumped nets at every clock edge of an 830-clock
replay from X. The figures below come from ``make gate`` with ``GATE_EXPAND=table`` unless the row
says otherwise, and the rows marked earlier netlist were run on the netlist before the change.

========================================== ====================================================
run                                        result
========================================== ====================================================
check 1 from X, ``GATE_HORIZON=1024``      passed in 233 s, 1.40 GB, control outputs known from
                                           clock 4, ``out_valid_o`` high on 453 clocks
check 2, ``tb_gate_smoke``,                passed in 487 s, 1.40 GB: 1,671 clocks, 2,020 output
``GATE_START=random``, ``GATE_SEED=1``     words, 38 reads and 6 writes compared
the same with ``GATE_SEED=2``              passed in 496 s, 1.40 GB, the same counts
check 2, ``tb_ties``,                      earlier netlist, passed in 1,717 s, 1.4 GB: 5,776
``GATE_START=random``, ``GATE_SEED=1``     clocks, 9,936 output words, 61 reads and 1 write
                                           compared
check 2, ``tb_gate_smoke`` from X          failed in 470 s, 1.41 GB, 1,890 failures: word 0 of
                                           link 0 at X from clock 661 (``xxx0000000xxxxxx``,
                                           expected zero). On the earlier netlist the same, with
                                           candidate words at X from clock 728 and the output
                                           buffers' macro write enable at X from clock 750
check 2, ``tb_ties`` from X,               earlier netlist, failed in 2,752 s, 3.4 GB: all 5,767
``GATE_EXPAND=1``                          clocks and 9,918 output words replayed, 9,475
                                           failures, ``out_data_o`` at X from clock 808
========================================== ====================================================

The run of ``tb_ties`` from X is older than the other rows. At that time the replay of
``tb_ties`` took 5,767 clocks with 9,918 output words, as in the word-level runs below, and it now
takes 5,776 clocks with 9,936 output words.

The replay from X fails because of the vertex histogram. Its running sums (``weight_q`` and
``fine_q`` of each bin) have no reset, because the first row of every event clears them. In the
netlist the clear is folded into the adder, and for some bits the next value on the clearing clock
is ``(~q | 0) & (0 | q)``. That is 0 for either value of ``q`` but X in simulation, so these bits
never leave X. After the first event, 19 bits of the held weights and 11 of the held fine sums are
X, and through the window sums and the best sum so is the valid bit of every vertex. Word 0 of link
0 carries the vertex, and the CRC of that link's trailer covers it. The vertex also goes to the
pile-up weighting of every region engine, whose candidates then carry X through the candidate
buffers and the global sorter into the output buffers. There the scrubber decodes an X word, and
its write-back makes the macro write enable X on clocks without a live write. In silicon and with
random start values these bits are cleared as the RTL intends, so this is a limit of X simulation
and not a design fault. The link stages' outputs also carry X bits on most events from the second
on (between 34 and 49 of 3,624 in the first region engine). They come from the same kind of clear,
of the link stage's charged sums on the first pair of an event (Known issues, section Known
weaknesses). The replay therefore runs with ``GATE_START=random``, and check 1 stays from X.

Before the synthesized netlist existed, both checks ran on the word-level netlist of ``make
gate-word-netlist`` (Yosys after ``proc`` and ``flatten``, the macros as instances), which has the
behaviour of the RTL and resolves an X in a condition one way. With the macro words at X, check 1
passed in 147 s and check 2 with ``tb_ties`` in 2,947 s (about 2 clocks per second, 0.32 GB),
with 5,767 clocks, 9,918 output words and 60 APB reads compared. The same replay passes in
Verilator (``GATE_SIM=verilator``). With one expected word changed in a copy of the dump the
replay failed at clock 808 with that word, and ``GATE_CLOCKS=812`` stopped it and was reported as
a failure. Neither check printed an unknown macro enable or address on the word-level netlist.

Run records
===========

Register block crossings before the request handshakes
------------------------------------------------------

The crossing tests of the register block were run on the tree before the request handshakes
(commit 6bf2968), where ``RESYNC``, ``CLEAR`` and ``COMMIT`` crossed as toggles through
``bpf_pulse_sync``. The testbench and the test lines of ``regs_cross_*`` were copied in, with
``rtl/common/bpf_pulse_sync.sv`` in the file list of the register tests, and run with ``make test
TEST_FILTER='regs_cross*' JOBS=3``. All ten failed::

    FAIL regs_cross_large_10ns (exit code 1)
    FAIL regs_cross_large_1ns0 (exit code 1)
    FAIL regs_cross_large_1ns37 (exit code 1)
    FAIL regs_cross_large_1ns6 (exit code 1)
    FAIL regs_cross_large_4ns (failure reported)
    FAIL regs_cross_small_10ns (exit code 1)
    FAIL regs_cross_small_1ns0 (exit code 1)
    FAIL regs_cross_small_1ns37 (exit code 1)
    FAIL regs_cross_small_1ns6 (exit code 1)
    FAIL regs_cross_small_2ns268 (exit code 1)
    test: 0 passed, 10 failed

An exit code of 1 is a stop on an assertion of the design. The first messages were of these kinds::

    error: [commit, reset 0.300 ns after] core read: read 400 = 00000003 pslverr 0, expected 0000000b
    %Error: bpf_pulse_sync.sv:52: Assertion failed in tb_bpf_regs_cross.dut.u_resync_sync.DstPulseSingle
    error: [RESYNC, reset 0.100 ns after] one request per write: RESYNC write gave 0 requests at the core
    error: [RESYNC, then a 150 ps reset] request at the core without a write: RESYNC pulse at core clock 421
    error: [read 404, 0.3 ns reset 8.6 ns after setup] read cut by an APB reset: read 404 = 00000000 pslverr 0, expected 00000713

Each case was then run alone (``+case=<name>``) on the small build at every period. The large
build gave the same outcome at every period.

=================== ==========================================================================
case                outcome before the request handshakes
=================== ==========================================================================
commit_abort        ``CORE_STATUS`` reads 0x3 after the APB reset, ``ABORT_APB`` clear where
                    0xb is due, at every period
request_reset and   the write completes before the core has the request, and an APB reset
request_reset_sweep after it loses the request, so the counters are not cleared. The next
                    write stops on ``DstPulseSingle`` at every period
short_reset and     requests without a write at the core after APB resets of 150 ps and
short_reset_sweep   300 ps, at 22 and 15 of 220 phases at 1.37 ns, 8 and 4 at 1.6 ns and 66
                    and 48 at 1.0 ns, and ``EVENTS`` below the model after a false ``CLEAR``.
                    None at 10 ns
back_to_back        ``DstPulseSingle`` at 1.0, 1.37 and 1.6 ns. At 10 ns the case ran to its
                    end with 64 failures of "one request per write"
read_cut            held reads of core registers complete without ``PSLVERR`` and with data
                    0 for resets 8.6 to 11.8 ns after their setup at 1.0 and 1.37 ns. The
                    resets 3.5 and 6.5 ns after setup did not reproduce it
every case          every ``CTRL`` request write fails "request taken before the write
                    completes", because the write completed without wait states
=================== ==========================================================================

Top-level crossing tests before the request handshakes
------------------------------------------------------

The new top-level tests of the small build were run on the tree of commit 6bf2968 with the
testbench of this tree (``make test TEST_FILTER='tb_apb_reset_commit*,tb_apb_reset_request*,``
``tb_apb_reset_short*,tb_ctrl_back_to_back*,tb_core_read_apb_reset*'``). The large-build tests
were not run on that tree, because both of their builds were stopped for lack of memory beside a
layout. Nine of the ten failed::

    FAIL tb_apb_reset_commit_10ns (failure reported)
    FAIL tb_apb_reset_commit_fast_apb (failure reported)
    FAIL tb_apb_reset_request_10ns (failure reported)
    FAIL tb_apb_reset_request_fast_apb (exit code 1)
    PASS tb_apb_reset_short_10ns
    FAIL tb_apb_reset_short_fast_apb (exit code 1)
    FAIL tb_core_read_apb_reset_10ns (failure reported)
    FAIL tb_core_read_apb_reset_fast_apb (failure reported)
    FAIL tb_ctrl_back_to_back_10ns (exit code 1)
    FAIL tb_ctrl_back_to_back_fast_apb (exit code 1)
    test: 1 passed, 9 failed

The first messages were of these kinds::

    FAIL tb_apb_reset_commit seed 240: commit cut 0.30 ns after it completes: CORE_STATUS 00000007 (PSLVERR 0), expected EPOCH 1 and ABORT_APB 1
    FAIL tb_apb_reset_request seed 242: CLEAR cut 0.10 ns after it completes: RESYNCS 1 (PSLVERR 0)
    FAIL tb_apb_reset_short seed 245: APB reset of 150 ps after a CLEAR: EVENTS reads 3 (PSLVERR 0), 7 to 8 events sent since the CLEAR
    [4558000] %Error: bpf_pulse_sync.sv:52: Assertion failed in bpf_tb.u_dut.u_register_block.u_clear_sync.DstPulseSingle: assertion DstPulseSingle failed
    FAIL tb_core_read_apb_reset seed 248: LINK_STATE read cut by 0.3 ns of APB reset from 3.5 ns after setup, quarter 0: PSLVERR 0 data 00000000, expected 00000fff

``tb_apb_reset_short_10ns`` passed on that tree, because at a 10 ns ``pclk_i`` none of its 14
short resets made the old block clear or resynchronize. ``tb_ctrl_back_to_back_10ns`` failed at
its 1.6 ns step.

Held request writes before the record of taken requests
-------------------------------------------------------

The tests of a ``CTRL`` request write held over an APB reset were run on the tree before the
record of taken requests (commit 89820b6), with the testbenches of this tree copied in. The
crossing case ``held_cut`` ran with ``make test TEST_FILTER='regs_cross_*held*' JOBS=3``, and
all five tests failed::

    FAIL regs_cross_large_held_10ns (failure reported)
    FAIL regs_cross_large_held_1ns37 (failure reported)
    FAIL regs_cross_small_held_10ns (failure reported)
    FAIL regs_cross_small_held_1ns37 (failure reported)
    FAIL regs_cross_small_held_3ns31 (failure reported)
    test: 0 passed, 5 failed

The failures per kind, the same in both builds, were these.

=================================================== ========= =========== ==========
failure                                             10 ns     1.37 ns     3.31 ns
=================================================== ========= =========== ==========
request of a write held through a reset (2 taken)   1,391     1,271       869
``ABORT_APB`` cleared only by a commit              201       514         303
no commit after an aborted one                      201       514         303
one commit per held write (a second copy)           361       0           40
commit taken before the reset not pending           0         514         303
=================================================== ========= =========== ==========

The first messages were of these kinds::

    error: [CTRL 00000002, 0.300 ns reset 22.397 ns after setup] request of a write held through a reset: RESYNC write gave 2 requests at 9848.790 ns
    error: [CTRL 00000001, 0.300 ns reset 20.129 ns after setup] no commit after an aborted one: 1 bank writes, ABORT_APB raised 1 times at 531305.082 ns
    error: [CTRL 00000001, 0.300 ns reset 32.036 ns after setup] one commit per held write: 2 bank writes, 0 aborts, VTX_SAT 400 at 577114.146 ns
    error: [CTRL 00000001, 0.300 ns reset 3.339 ns after setup] commit taken before the reset not pending: STATUS 00000001 after the held write at 176571.738 ns

On that tree seven of the other ``regs_cross_*`` tests failed as well. ``regs_cross_small_1ns0``
and ``regs_cross_small_1ns6`` failed only in ``read_cut``, whose held writes gave two requests,
and the five tests that run every case failed in ``held_cut`` too.

The phase "requests during a commit" of ``tb_bpf_regs.sv`` writes ``RESYNC`` and ``CLEAR`` while
a commit waits out the 640-clock guard. On the same tree all five ``regs_*`` tests of that
testbench failed in it, with the commit still pending after more than 1,000 core clocks, no copy
and ``ABORT_APB`` set::

    error: [requests during a commit] commit still pending after 1049 clocks at 75672000
    error: [requests during a commit] commit copied after the requests at 75680000
    error: [requests during a commit] commit not aborted by the requests at 75680000

The four top-level tests ``tb_apb_reset_held_resync_10ns``, ``_fast_apb`` and their
``tb_large_`` counterparts were run on the same tree with the testbench of this tree (``make test
TEST_FILTER='tb_apb_reset_held*'`` and ``'tb_large_apb_reset_held*'``), and all four failed after
the regular bc0 and nowhere before it. The held write had completed without ``PSLVERR`` and the
bc0 inside the reset had performed the resynchronization, so the reset fell after the core's
take. The regular bc0 then performed a second one, and the events after it went out with every
link missing (267, 284, 311 and 357 failures)::

    FAIL tb_apb_reset_held_resync seed 260: RESYNC held through an APB reset, links after the regular bc0: register 404 reads 2730 (PSLVERR 0), expected 4095
    FAIL tb_apb_reset_held_resync seed 260: RESYNC held through an APB reset, after the regular bc0: register 744 reads 3 (PSLVERR 0), expected 2
    FAIL tb_apb_reset_held_resync seed 260: slot 593 crossing 3558 orbit 1 link 0 word 0: expected fe100000000001e7 (vertex valid 1 z -16 frac 1 sum 487) seen 0000000000000000 (vertex valid 0 z 0 frac 0 sum 0)

Commits cut by a core reset before the window of two cycles
-----------------------------------------------------------

Until the interface specification gave a held ``COMMIT`` write a window of two ``pclk_i`` cycles
(Core reset alone), ``core_cut`` expected ``ABORT_CORE`` clear for every commit whose copy had
reached the bank before the reset. With that check (commit 500a0d9), ``make test
TEST_FILTER='regs_cross_*_core_cut_*' JOBS=8`` failed the four tests that run the commit::

    XFAIL regs_cross_large_core_cut_10ns (failure reported)
    XFAIL regs_cross_large_core_cut_1ns37 (failure reported)
    XFAIL regs_cross_small_core_cut_10ns (failure reported)
    XFAIL regs_cross_small_core_cut_1ns37 (failure reported)

At 10 ns both builds gave 26 errors, each a write held over the reset with its copy up to
3.95 ns before it. At 1.37 ns both gave 4 errors, each a write that had completed before the reset
with its copy 0.62 to 0.79 ns before it::

    error: [CTRL 00000001, 0.400 ns core reset 37.706 ns after setup] STATUS after a commit cut by a core reset: STATUS 00000006, expected 00000004, copied 0.434 ns and 0 pclk rises before the reset at 665595.470 ns
    error: [CTRL 00000001, 0.400 ns core reset 20.268 ns after setup] STATUS after a commit cut by a core reset: STATUS 00000006, expected 00000004, copied 0.621 ns and 0 pclk rises before the reset at 187552.785 ns

With the window the 10 ns tests pass, with 80 held writes read with ``ABORT_CORE`` clear and 26
with it set inside the window in each build. The 1.37 ns tests still fail with the same 4 errors,
because the window covers held writes only (Known issues).
