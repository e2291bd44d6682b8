===========================
Butuan-PF microarchitecture
===========================

Butuan-PF is a chain of stages on one static schedule. The timebase marks the start ``N(k)`` and
the deskew deadline ``W(k)`` of every slot, and each stage starts its event a fixed number of
clocks after ``W(k)``, takes at most 66 clocks, and hands its result to the next stage through
registers or a memory that it does not overwrite for the next 66 clocks. No stage ever waits for
data, so the output time of an event depends on nothing but its slot. This document describes the
units, the schedule and the interfaces between units. The behaviour at the ports is defined in
the interface specification, which decides wherever the two seem to differ.

.. code-block:: text

   links --> ingress lanes --> event buffers --> release --+--> regionizer --> region stores
                                                           |                        |
                                                           +--> vertex finder       v
   bc0 --> timebase --> schedule strobes                        |        region engine (per region)
                                                                +------> link, pile-up, sort
   APB --> register block == config banks ==> every stage                          |
                                                              candidate buffers <--+
                                                                     |
   error controller <-- reports from every unit      global sorter <-+
          |                                                  |
          |                                                  +--> event objects
          |                                                  |          |
          +--------------------- error word --> output framer +<--------+
                                                              |
                                                              +--> 3 output links

Schedule
========

All clocks are counted from ``W(k)``. The strobes come from the timebase as ``bpf_sched_t``, each
a one-clock pulse with the event tag of the event it starts.

============== ========== ============================================ =========================
strobe         clock      what starts                                  result ready by
============== ========== ============================================ =========================
slot_start     N(k)       link windows of slot k                       verdict at W(k)
deadline       W(k)       link verdicts                                W(k)
row_release    W + 2      event buffer reads, one row per clock        rows at W + 6 to W + 67
store          W + 76     region store bank complete                   readable W + 76 to W + 141
link           W + 76     track-calorimeter and muon-EM linking        handoff at W + 150
vertex         W + 140    vertex held for the engines                  until W + 206
pu             W + 150    pile-up weighting                            handoff at W + 215
sort           W + 215    region sort                                  candidate buffer by W + 255
merge          W + 285    global merge, two ranks per clock            output buffer by W + 360
\              W + 296    event objects, from pair 0 of the merge      objects bank by W + 387
frame          W + 360    error word and vertex word fixed             
out            W + 397    output buffer and objects bank reads         word 0 at W + 399
============== ========== ============================================ =========================

``W + 399`` is ``W(k) - 1 + L`` with ``L = 400``. Because slots never start less than 66 clocks
apart, every stage sees at most one new event per 66 clocks, and a stage's result is overwritten
no sooner than 66 clocks after it was complete. The constants are ``T_*`` in ``bpf_pkg``.

The objects stage has no strobe of its own. It takes the pairs as the global sorter sends them,
from ``W + 296`` to ``W + 359``, and writes its bank 28 clocks after the last pair (Event
objects). In the small build the merge tree is two levels shorter, and the pairs and the bank
come 4 clocks earlier.

Event tag
=========

``bpf_tag_t`` holds the slot index, expected crossing and orbit IDs, the configuration epoch and a
3-bit sequence number that counts scheduled slots. The sequence number is internal. Its low bit
selects the ping-pong bank wherever a unit double-buffers, and the error controller indexes its
ring with it. Every unit latches the tag with its input data and checks it with an assertion
against the tag of its schedule strobe.

Units
=====

Timebase (``bpf_timebase``)
---------------------------

The timebase keeps the orbit clock counter, the orbit number and the slot counter, checks
``bc0_i``, performs resynchronizations at the next bc0, and applies the lengthen-only rule. It
keeps a small ring of ``W(k)`` time stamps from which it raises every schedule strobe at its
fixed offset, so several events are in flight at once without per-stage counters. It also reports
per slot whether the slot was preceded by a skip, whether a resynchronization is in progress and
whether a bc0 error was seen (``bpf_tb_flags_t``, with the slot_start strobe), and pulses
``orbit_start`` for the epoch flip and ``requalify`` for the link lanes. A flag records whether
the last orbit start lacked its bc0, and the orbit counter still holds the distance to that
start. When a resynchronization follows less than half an orbit later, the timebase leaves the
orbit number unchanged, and a late bc0 counts its orbit only once.

Link ingress (``bpf_ingress``)
------------------------------

One lane per link (``bpf_link_lane``) finds headers, counts payload words and bubbles, checks the
CRC-32 one word per clock, compares the IDs with the tag of the slot whose window is open, and
writes payload words with SECDED into the link's event buffer. The buffer (``bpf_event_buffer``)
is one 1R1W RAM of 128 words of 72 bits, two slots of 64 words addressed by the low bit of the
sequence number and the row. Writes of slot k+2 cannot reach a row of slot k before the release
has read it, because the release reads row ``i`` of slot k at ``W + 2 + i`` and the earliest
write of row ``i`` of slot k+2 is at ``N(k) + 133 + i``.

The lane's link state machine (``bpf_link_fsm``) follows the interface rules. At ``W(k)`` the
lane decides delivery. From ``W + 2`` the release reads row ``i`` of every link in lockstep,
decodes it, zeroes null and undelivered words and words with a double-bit error, and presents the
row stream:

================ ===================== ==================================================
signal           type                  meaning
================ ===================== ==================================================
row_valid        logic                 high on rows 0 to 61, W + 6 to W + 67
row_index        logic [5:0]           row number
row_data         bpf_word_t [NL]       payload words, zero when null
row_tag          bpf_tag_t             event tag
================ ===================== ==================================================

The ingress report (``bpf_ingress_report_t``) with its tag pulses once per event after the last
row. Only the buffers of delivered links are read, so the scrubber of an undelivered link has
the whole slot, and a delivered link's scrubber uses the four read cycles per slot that the
release leaves idle.

When a header opens a frame, the lane latches the link's mask bit from the bank of the window's
epoch, and a masked frame is checked as usual but none of its words is written. The lane also
keeps one flag per buffer half (``delivered_half``) for the counting rule of the interface
specification. A delivering verdict sets the flag of its parity, and a masked verdict or any
header in the window of a slot of that parity clears it. The event buffer passes a scrub
correction on only when the flag of the half it was found in is set.

The event buffer takes the half of a scrub correction from ``scrub_addr_o`` of its
``bpf_ecc_ram``, which gives the address of the scrub read being reported. We take the flags one
clock late, so that a read is judged by the flags of the pins' clock on which it was issued. A
scrub read whose word the lane writes on the next clock never counts, because the word it read
belonged to the previous frame. This happens when the lane's last write of a frame lands at ``W``
on a word the scrubber has just read, while the verdict is about to set the flag. The buffer keeps
the lane's writes of the last two clocks for this check. A write on the clock of the scrub read
itself needs no check, because the RAM does not issue the read then. Live reads are not gated at
all. The release reads only delivered halves, and its last rows are still being read when the
header of the next frame of that parity clears the flag.

The lane works one clock behind the pins, but the timebase needs every link's state on the pins'
own clock, after that clock's verdict and requalify, to end a resynchronization on time. The
link state machine therefore keeps a second register with the state at the start of the pins'
clock, computed from its own state in two steps, and takes one step from it with the pins'
inputs. An assertion checks that this register matches the lane's own step on every clock.

Regionizer (``bpf_regionizer``)
-------------------------------

Per row, every object gets its membership in each region (core, halo or none) from comparisons
against constant edges. For each region and kind, prefix counts over the lanes of that kind give
every core copy and every halo copy of the row its rank within the row, and the running counts
``nc`` and ``nh`` turn the ranks into slots, including the evictions of the interface rules.
The copies are written into the region store bank of the event's sequence parity, at most one
write per slot per clock. The store is flops, ping-pong, and the complete bank is presented as a
``bpf_region_store_t`` per region from ``W + 76`` for 66 clocks. The first row of an event clears
the valid bit of every slot that it does not write. The rest of a slot is loaded only when the
slot is written, because a slot whose valid bit is clear is presented as zero. Per region the
truncation and halo drop counts and the overflow bit go to the error controller as
``bpf_region_report_t``.

Each track lane also decides whether its track is displaced, with one 10-bit magnitude compare of
the saturated ``|d0|`` against ``DISP_D0`` from the bank of the row tag's epoch. The track slot
keeps the one-bit result (``bpf_trk_t.displaced``) in place of d0, and every copy of a track,
core or halo, takes it from the same compare. From here on the flag is one more bit of its track
or candidate in every stage it passes. No stage gains a wide add for it, so the schedule and
``L`` are the same with and without displaced tracks.

Vertex finder (``bpf_vertex_finder``)
-------------------------------------

The finder reads the track lanes of the row stream, one track per lane per clock, and adds
accepted tracks into a histogram of 128 bins (``bpf_vertex_histogram``). Per bin it keeps the
weight sum and the sum of weight times the track's position inside the bin. Tracks of one row
that share a bin are first added into the lowest lane of that bin, so every bin takes at most one
lane's sum per row and needs one adder for each of its two sums. The sums after the last row go
into a held copy, which stays until the next event's last row, while the next event clears and
fills the running sums from its first row on.

The window sums are formed from the held copy 16 centres per clock, in 8 clocks. Each group of 16
goes through a compare tree of four registered levels, and a running maximum replaces its best
only with a strictly larger group winner (``bpf_vertex_window_max``). A tie therefore goes to the
lowest centre, as it would in one tree over all 126 windows. For example, a single track in bin
16 gives equal sums at centres 15, 16 and 17, and centre 15, the last leaf of the first group,
wins. The sums of the winning bins are then read from the held copy, and the floor division
``SZ / SW`` runs in a restoring divider of one quotient bit per stage (``bpf_vertex_divider``),
after the numerator is offset by ``512 x SW`` so that it is positive. The result is ready 35
clocks after the event's last row and waits for the vertex strobe. The vertex
(``bpf_vertex_t``) is presented at ``W + 140`` and held until the next event's vertex.

Region engine (``bpf_region_engine``)
-------------------------------------

One engine per region, with four stages.

* The link stage (``bpf_link_stage``) starts at ``W + 76``. The track-calorimeter linker
  (``bpf_tkcalo_linker``) holds 16 tracks in 16 pair lanes and streams the 24 hadronic clusters
  past them, then the other 16 tracks, 768 pairs in 48 clocks. The muon and EM linker
  (``bpf_muem_linker``) runs in parallel with its own 16 lanes over the 16 muon and EM objects
  and the 32 tracks, 512 pairs in 32 clocks. Both linkers feed the same closest-match lanes
  (``bpf_closest_match``), which carry the stream position beside the distance pipelines and
  keep each lane's closest object within its limit. Then identities, per-cluster charged sums,
  residuals and neutrals are formed, and the result is handed over as ``bpf_linked_t`` at
  ``W + 150``, stable for 66 clocks. The linkers' track view carries the displaced flag
  (``bpf_trk_t.displaced``) but no linker reads it, and the result passes it on in
  ``bpf_charged_t.displaced``.
* The pile-up stage (``bpf_pu_weight``) latches the vertex and the linked event at ``W + 150``,
  with each track's ``p`` shifted up to its leading one. On the next clock it squares that value
  into the rounded mantissa ``R`` and the bit length ``c`` of ``P2``. It runs 32 pair lanes
  (``bpf_pu_lane``) against one neutral per clock, 36 clocks. A lane has four stages: the
  differences and the window, ``dr2`` and the neighbour decision, the inverse ``V`` from one read
  of the 64-word T table (value and slope in one word), and the product ``R x V`` shifted into
  place. The terms are summed in an adder tree, and alpha, the deviation and the weight are taken
  in a pipeline. The stage hands 68 candidate slots (``bpf_cand_t``, index order of the interface
  rules) to the sorter at ``W + 215``. Per track lane the stage selects the z window of
  ``PU_ZCUT`` or of ``DISP_ZCUT`` by the track's displaced flag, and masks a displaced track out of
  the neighbour decision, kept or not. The charged candidate takes the flag into bit 1
  (``bpf_cand_t.displaced``) when it is built. The region sorter, the candidate buffer and the
  global sorter carry the bit with the rest of the word, and none of their keys contains it. Two
  assertions check that a neutral candidate or a null word never has the bit set and that a
  displaced track is never a neighbour.
* The region sorter (``bpf_region_sorter``) orders the 68 slots by pT and index and writes ranks
  0 to 31 into the candidate buffer by ``W + 255``, well before the merge reads it.
* The candidate buffer (``bpf_cand_buffer``) has two banks, even ranks and odd ranks, each a
  ``bpf_ecc_ram`` of 32 words (two events of 16 words). The global sorter reads both banks at one
  address per clock, so a region can supply two ranks per clock.

Region sort
-----------

The region sorter ranks by counting. Four candidates are issued per clock, and each is compared
with all 68 candidates of the region at once. A candidate's rank is the number of candidates that
beat it (higher pT, or equal pT and lower index), so the ranks form a permutation and every rank
below 32 is written exactly once into a register of 32 candidates. The 17 issue groups, the
comparison, two counting stages and the scatter take 21 clocks, and the 16 rank pairs follow on
consecutive clocks, 37 clocks in all. Because the count only compares keys, each comparator is a
17-bit magnitude compare (valid bit and pT) with a one-bit result, and no candidate word moves
until it is scattered to its rank.

A bitonic network was the other candidate. For 68 inputs it can sort three blocks of 32 (the
last one padded) and merge them pairwise with a half cleaner that keeps the upper 32, then a
bitonic merge of 32. Once the compare-exchange elements that see only padding or feed no output
rank are removed, 694 remain over 27 levels. At two levels per clock it would finish in about
14 clocks plus the 16 pair writes. Every compare-exchange, however, carries two multiplexers of
a full candidate word, and every register stage holds up to 96 candidate words.

============================ =============================== ===================
method                       comparators                     clocks to last pair
============================ =============================== ===================
rank count (chosen)          4 x 68 = 272 key comparators    37
bitonic block sort and merge 694 compare-exchange elements   about 31
============================ =============================== ===================

We kept the rank count because it is the smaller design, with fewer than half the comparators, no
candidate multiplexers in the comparison and one 32-word rank register, and both methods finish
well inside the 70 clocks between the sort and merge strobes.

Global sorter (``bpf_global_sorter``)
-------------------------------------

A tree of two-wide merge nodes (``bpf_merge_node``), each built on a four-input bitonic merger,
merges the regions' lists two candidates per clock. A node's feedback loop, which chooses the
input to pop, holds one comparator level, in which each head element is compared against the
mirrored element of the other input. The bitonic stages are pipelined outside the loop. The sort
key is pT, then region index, then rank, so the order is total. The tree produces ranks 0 to 127
as 64 pairs on consecutive clocks.

Output framer (``bpf_output_framer``)
-------------------------------------

The framer writes the merged pairs into the output buffer, one ``bpf_ecc_ram`` for each of links
0 and 1, two events deep, latches the vertex word and error word of the event at ``W + 360``, and
from ``W + 397`` reads the event out so that word 0 leaves at ``W + 399``. The CRC is computed
on the outgoing words, one word per clock, and placed in the trailer.

Event objects (``bpf_object_stage``)
------------------------------------

The objects stage sits beside the output framer on the pair stream of the global sorter and sees
the ranks before they reach the output buffer. One stream register feeds the energy sums
(``bpf_object_met``) and the jet finder (``bpf_jet_finder``). The jet sorter (``bpf_jet_sorter``)
orders the jets of the finder. The tau decision (``bpf_tau_decide``) finds the taus among the
same jets from the signal-cone sums that the finder keeps beside them, and the tau sorter
(``bpf_tau_sorter``) orders them. The sums, the jets and the taus go into one frame bank, which
the framer sends on link 2. The stage needs no strobe, because the stream carries the pair index
and the tag. The strobes reach it only for its assertions.

==================== ====== ===================================================================
port                 dir    function
==================== ====== ===================================================================
``merge_*_i``        in     pair stream of the global sorter, the same one the framer takes
cfg_i                in     both configuration banks, for the jet and tau thresholds
sched_i              in     merge and out strobes, used by assertions only
bank_o               out    frame words 0 to 25 of link 2
bank_tag_o           out    tag of the event in the bank
jet_overflow_valid_o out    one-clock pulse on the clock the taus are written
jet_overflow_o       out    jet overflow flag of the event, valid with the pulse
tau_overflow_o       out    tau overflow flag of the event, valid with the pulse
jet_overflow_tag_o   out    tag of the event, valid with the pulse, for both flags
==================== ====== ===================================================================

Each step has a fixed latency. The clocks below are those of the large build, in which pair 63 is
on the merge stream at ``W + 359``. The finder holds its jets and sums until its next event, so
the tau decision and the jet sorter start late and read them there. We place them so that the
jets and the taus arrive on the clock on which the sums are written (Frame bank).

====================== ============================================== =========================
step                   latency                                        clock (large build)
====================== ============================================== =========================
stream register        1 clock                                        ``W + 360``
energy sums and CORDIC 26 clocks after the stream register            ``W + 386``
jet finder             7 clocks after the stream register             ``W + 367``
tau decision           starts 14 clocks after the finder, one group   start ``W + 381``, groups
                       of four jets per clock, each group leaves 2    leave ``W + 383`` to
                       clocks after it is read                        ``W + 386``
tau sorter             1 clock after the last group                   ``W + 387``
jet sorter             starts 17 clocks after the finder, 3 clocks    ``W + 387``
bank write             sums 1 clock after they arrive, jets and taus  ``W + 387``
                       as they arrive
====================== ============================================== =========================

Energy sums
~~~~~~~~~~~

The energy sums unit handles both candidates of a pair in a pipeline of six clocks. The first clock
turns phi into a quadrant and two table steps. The quarter turn ``floor(phi / 360)`` runs from -3
to 2 over the whole 11-bit phi field, and its low two bits are the quadrant. We form ``r`` and
``360 - r`` for every quarter turn at once and let compares against the turn boundaries pick one,
which avoids a division. A null rank enters with pT 0 and adds nothing from there on. The second
clock reads the quarter-wave table at both steps. The table (``bpf_trig_table_pkg``, written by
``scripts/gen_trig_table.py``) is a constant of 361 words of 17 bits, and each of the four reads
per clock becomes a block of logic. It is split into words 0 to 255 and 256 to 360, because the
synthesis flow stops on any single array above 8,192 bits and a table of 361 words is indexed as
one of 512. The low bit of the quadrant
decides which read is the cosine and which the sine, and the quadrant gives both signs.

The third clock multiplies pT by the cosine and the sine. Only ``Q[360] = 65536`` needs bit 16,
and its low bits are zero. That entry is therefore taken as a shift, and the four multipliers stay
16 by 16 bits. The fourth clock applies the signs to the 32-bit products, the fifth adds the two
candidates of the pair (34 bits), and the sixth adds the pair into the 41-bit accumulators ``SX``
and ``SY`` and the 23-bit scalar sum. Pair 0 loads the accumulators instead of adding to them, and
they need no clear. The totals stay in place for one clock after the last pair. On that clock the
CORDIC takes them and the scalar sum is saturated to 20 bits, and a pair 0 of the next event
straight behind the last pair would do no harm. The scalar sum and the tag then wait for the
CORDIC, and OneEventInFlight checks that no second event reaches its pair 63 before they leave.

The CORDIC (``bpf_object_cordic``) takes one vector per event, so a single iteration stage does
all 16 iterations on consecutive clocks. The first clock does the scaling and the pre-rotation
together. ``x = (-SX) >> 8`` is negative when ``SX > 0``, and negating it then gives
``(SX + 255) >> 8``. Both cases are therefore one adder that takes ``SX`` or ``~SX`` and a small
constant, and ``y`` is formed the same way. ``x`` and ``y`` are 35 bits wide and ``z`` is 28 bits.
On each of the next 16 clocks the iteration stage shifts ``x`` and ``y`` by the iteration count
in a four-level barrel shifter, takes the angle from a table of 16 entries and makes one add per
register. The zero vector is found on the scaled values beside the first iteration. Two stages
follow for the gain correction. In the first, ``x`` is split at bit 16 and both parts are
multiplied by 39797. In the second, the products are added with the rounding constant and
shifted. The high part needs only 9 bits, because any ``x`` at or above ``2^25`` saturates. The
direction is rounded in the first of these stages and offset by 720 in the second when the vector
was turned. The last stage saturates the magnitude, wraps the direction into -720 to 719 and
forces both to zero for the zero vector. The iterations turn the vector by at most 399.5 units,
so the direction lies in -400 to 400, or 320 to 1120 after the offset, and only the upper end
needs the wrap. DirectionAboveMin checks that the direction never falls below -720. The result leaves 20 clocks after the vector enters, as
it would from a pipeline with a stage per iteration.

The iteration stage keeps the final vector until the next one is loaded, and the stages behind it
then hold the result too. The frame bank relies on this when it writes the sums a clock after
they arrive. OneVectorAtATime checks that no vector enters while another is in flight, and
assertions on the sums and on ``x`` and ``z`` after the last iteration check the ranges that the
widths rely on (SumXRange, SumYRange, FinalX, FinalZ).

Jet finder
~~~~~~~~~~

The finder makes the single pass of the interface rules at two candidates per clock. A
candidate's decision depends on all seeds created before it. A cone test (``bpf_jet_cone``) takes
one clock, so we test a candidate as it enters against all the seeds that can exist when it is
decided on the next clock:

* the seed table of its event as it stands on that clock, 16 slots that hold the jets in creation
  order,
* both candidates of the pair ahead of it, which are decided on the entry clock,
* for the second candidate of a pair, the first one.

On the next clock the hits are ready, and the decisions of the pair ahead sit in a one-entry
history of seed flags and jet indices. One clock of priority logic then decides both candidates of
the pair. A candidate joins the oldest jet whose cone holds it. That is the lowest table slot with
a hit, else a seed of the pair ahead with a hit, else, for the second candidate, the jet that the
first one has just created. A candidate that joins nothing and passes ``JET_SEED_PT`` creates the
next jet, or sets the overflow flag when 16 exist. For the second candidate, a jet created by the
first on the same clock counts toward the 16. New seeds are written into the table at the end of
that clock. On the next clock each jet adds the pT of the candidates that joined it and counts
them, with pT saturated at 65535. When both candidates of a pair join one jet, it adds their sum,
formed when they entered, and one adder per jet is enough. Beside the constituent count each jet
keeps a 4-bit count of the constituents with the displaced bit, which saturates at 15
(``bpf_jet_t.displaced``, bits 16:13 of the jet word). The finder registers ``JET_SEED_PT`` from
the bank of the event's epoch with each pair.

Each cone tester forms both signs of each difference, and the magnitude is then a select. It
compares ``|deta|`` and the wrapped ``|dphi|`` with 91 separately and keeps the low seven bits of
each magnitude. Instead of squaring them, it looks up the largest ``|dphi|`` of the cone for that
``|deta|`` in a table computed from ``JET_DR2_MAX`` at elaboration, which runs from 91 at
``|deta| = 0`` down to 11 at ``|deta| = 91``, and compares. For integers,
``m <= floor(sqrt(8403 - e^2))`` holds exactly when ``m^2 + e^2 <= 8403``, so the table gives the
hits of the squares. The differences, the compares and the lookup fit in one clock. The finder has 37 cone testers: 2 x 16 against the
seed table, 2 x 2 against the pair ahead and one within the pair.

Two events overlap in the finder. The last pair of event k enters at ``W + 361`` in the large
build, and the first pair of event k+1 can enter three clocks later, while the last pairs of k are
still in the signal cones and the sums. With one seed table, the leading candidates of k+1 could
join a stale jet of k, and clearing the table for k+1 would take the jets away from the last ranks
of k. The seed table, the jet count, the overflow flag and the tag therefore come in two sets,
selected by the low bit of the sequence number, and each pipeline stage carries that parity with
its pair. Pair 0 clears the set of its parity as it enters, and a candidate is tested only against
candidates ahead of it of the same parity. ClearAlone, ClearAfterSums and ClearAfterTauSums check
that a clear never meets work of its own parity, FlightSameParity that no hit crosses between the
parities, and EveryCandidateOnce that each candidate ends up in exactly one jet or unclustered.

The jet sums and the tau sums have a single set. A jet's first candidate is always its seed, and
the seed loads the sums instead of adding to them, so they need no clear. The first pair of event
k+1 reaches the jet sums at the earliest on the clock on which the output register takes the sums
of k, and that read still sees the values of k. EventGap checks that a pair 0 never enters less
than three clocks after the last pair of the event before it.

The global sorter sends the pairs of an event on consecutive clocks, but the finder also takes
idle clocks between them. A candidate that entered more than a clock ahead has been decided and
written into the table by then, so it is tested there instead of in flight. PairInOrder checks the
index and tag against the last valid pair, and the stage's unit tests put idle clocks with random
index and tag between pairs.

Every jet also sums the constituents of its signal cone for the tau decision. The jet cone testers
give no distance, so two signal testers, one per candidate of a pair, measure each candidate
against the seed of its own jet on the clock after the decision. Every seed of the pair is in the
table by then, so both testers read the table at the jet index. A new seed meets itself at
distance 0, which lies in every signal cone. A signal tester is a cone tester with ``SIGNAL`` set.
It keeps the magnitudes for a second clock, squares them, compares ``dr2`` with
``TAU_SIGNAL_DR2`` and raises ``signal_o`` when the candidate is also in the signal cone. The
finder registers the limit from the bank of the event's epoch with each pair, like
``JET_SEED_PT``, and the limit travels with the pair to the compare. Because a hit already means
``dr2 <= 8403``, we compare with the 16-bit field as it is, and the clamp at 8403 comes for free.
The signal testers also repeat the jet cone compare on the squares, and OwnSeedInCone checks that
it agrees with the table for every candidate's own jet.

On the clock after the signal flags each jet counts its charged hadrons up to 4, adds their
charges modulo 8 and their pT, adds the pT of its photons and sets its lepton bit for an electron
or a muon. The charge keeps counting after the prong count stops at 4, which does no harm because
the tau rules read it only for one or three prongs. A candidate feeds at most one of the two pT
sums. When both candidates of a pair add to the same sum they are of one kind, and the pair pT
formed at entry is their sum, so each sum still has one adder behind a mux. The tau sums leave
with the jets on ``sums_o`` in creation order, and a slot without a jet reads zero.

SignalInCone checks in each signal tester that the signal cone lies inside the jet cone, and
ProngsAtMostFour that no prong count of a jet leaving goes above 4. The proof's harness gives
every event its own limit and compares the prong count, charge and lepton bit with those of its
iterative jets (TauCountsMatchIterative). The proof takes only the limits 0 and 65535. The cone
steps at 2116 and 4231 and the pT sums (TauPtMatchIterative) are checked in the harness's random
runs, because either one takes the bounded model check past five minutes.

Once the tau sums of pair 63 are in, seven clocks after the stream register, the finder hands the
16 jets in creation order to the sorter, with the overflow flag and the tag. Its output registers
hold them until the next event's jets, so the tau decision and the jet sorter may read them late.

Jet sorter
~~~~~~~~~~

The sorter clears each jet below ``JET_PT_MIN`` of the event's epoch and writes the 16 jets into
its entry register on the clock the finder hands them over. The register loads only with
``in_valid_i`` and holds the event until the next one. On the next clock the jets are ranked by
counting. A jet beats another when its pT is higher, or when the pT is equal and it was created
first, and a jet's rank is the number of jets that beat it. A cleared jet is a zero word, so it
loses to every valid jet and the cleared jets sink to the end. Each of the 120 pairs is compared
once on the valid bit and the pT, and the creation order settles a tie without a comparator. No
two jets get the same rank, so output slot ``r`` takes the one jet of rank ``r`` through a 16-way
AND-OR select. For example, jets 0, 1 and 2 of pT 40, 75 and 40 are beaten by 1, 0 and 2 jets and
leave in the order 1, 0, 2.

The ranked jets go into a register on that clock, with the jet count and four partial ``HT``
sums of four jets each. On the third clock the outputs are registered, with ``HT`` as the total of
the four partial sums. Each four-operand sum is two carry-save rows and one carry-propagate add,
so no clock holds more than one wide add. ``HT`` needs no saturation, because 20 bits hold 16 jets
of 65535. Each jet carries its displaced count from the finder to jet word bits 16:13.

The outputs hold until the next event enters, because the two registers in front of them follow
the entry register. The sorter's latency is therefore 3 clocks, and a new event can enter on any
clock. We registered the outputs because the unit cut out alone, with 30 % of the period left
outside its ports, missed setup at the slow corner on the path from the entry register through the
rank select to the ports.

We replaced Batcher's odd-even merge sort with the rank count. Both were synthesized alone for 16
jets:

=========================================== ====== =======
method                                      cells  latency
=========================================== ====== =======
Batcher network, register after 3 layers    30,804 5
rank count (chosen)                         21,444 1
=========================================== ====== =======

Each of the 63 compare-exchange elements of the network needs a multiplexer on both of its 51-bit
outputs, and a register that loads only on a valid event costs one more multiplexer per bit,
because the cell library has no enable flop. The rank count moves every bit once, through one
select. RanksDistinct checks that every slot takes exactly one jet. KeysDescending,
SentMatchCount and HtMatchesJets check the order, the count and ``HT`` of the jets leaving.

Tau decision
~~~~~~~~~~~~

The tau decision (``bpf_tau_decide``) takes ``TAU_LANES`` = 4 jets per clock and has four
isolation multipliers. The finder holds its jets and sums until its next event, so the decision
reads group ``g``, jets ``4g`` to ``4g + 3``, on the ``g``-th clock after ``in_valid_i``. Group 0
is read on the clock of ``in_valid_i`` itself. The group counter rests at 0 and steps through the
groups, so the read select does not wait for the strobe. ``TAU_PT_MIN``, ``TAU_PI0_PT`` and
``TAU_ISO`` come from the bank of the event's epoch and are sampled with ``in_valid_i``. Group 0
compares with ``TAU_PI0_PT`` straight from its port. Each group then passes two register stages.

===== ====================================================================================
clock work
===== ====================================================================================
1     group read, tau pT ``PT = min(PC + PG, 65535)``, isolation ``I = PJ - PT``, the prong
      and charge tests, the lepton veto and ``PG >= TAU_PI0_PT``
2     ``TAU_ISO x PT - 256 x I`` in one multiply-accumulate, ``PT >= TAU_PT_MIN``, and every
      jet that is not a tau is cleared to a zero word
===== ====================================================================================

We form ``I`` from the three pT values as ``PJ - PC - PG`` beside their sum, so clock 1 has no add
behind another. When ``PC + PG`` saturates, ``PT`` is 65535 and ``I`` is ``PJ + 1``, which is
``PJ - 65535`` in 16 bits. The isolation bit is set when ``TAU_ISO x PT - 256 x I`` is not
negative, which is the rule ``256 x I <= TAU_ISO x PT``. The product is built from the 8 radix-4
digits of ``PT``, each of which picks 0, 1, 2 or 3 times ``TAU_ISO``. ``3 x TAU_ISO`` is added
once per event when the limits are sampled, and ``256 x I`` joins the carry-save tree of the
product as one more row, of which only the sign is kept. Synthesized alone, a multiplier of this
form took 1,142 cells and the flow's Booth multiplier 1,465.

The clocks below are counted from ``in_valid_i``:

===== ======== ==== ======
group jets     read leaves
===== ======== ==== ======
0     0 to 3   0    2
1     4 to 7   1    3
2     8 to 11  2    4
3     12 to 15 3    5
===== ======== ==== ======

Each group leaves with ``out_valid_o``, its number on ``out_group_o`` and the event's tag on
``out_tag_o``, and group 3 also with ``out_last_o``. The taus of a group are in creation order.
The next event can be read on the clock after the last group is read, so the decision takes
events 4 clocks apart. Its limits take effect one clock later, when the last group of the
previous event has left stage 2. The tag is copied again when group 0 leaves stage 1, because the
next event overwrites the sampled tag while the last groups are still in the stages.

The prongs count saturates at 4 and the charge sum is kept modulo 8, which is exact while there
are at most 3 prongs, so the tests ``N = 1 or 3`` and ``Q = +1 or -1`` on these fields are exact.
InputsHeld checks that the jets and sums do not change while the later groups of an event are
read, and NoEventWhileReading that no event arrives then. TauMatchesRules recomputes each group
in integers from a copy of its inputs delayed by the two stages.

Tau sorter
~~~~~~~~~~

The tau sorter (``bpf_tau_sorter``) keeps a list of the 8 leading taus of the event, highest tau
pT first, and merges each group of 4 into it on the clock the group arrives. A tau beats another
when its pT is higher, or when the pT is equal and it was created first. Every list entry was
created before the taus of the group. An element's place in the merged list is the number of
elements that beat it, so a list entry moves down by the number of new taus that beat it, and a
new tau lands on the number of list entries and other new taus that beat it. That takes 32
comparators between the list and the group and 6 within the group, all on the valid bit and the
tau pT. Each slot takes the list entry that moves onto it, from at most 4 slots above, or the new
tau placed on it. Elements placed past slot 7 fall off the list. Group 0 finds the list empty and
places only its own taus. Words that are not taus are zero and sink below every tau.

For example, group 0 leaves the list at 300, 120 and 90, and group 1 brings 120 and 200. The new
200 is beaten only by the 300 and lands on slot 1. The new 120 is beaten by the 300, the 200 and
the older 120, so it lands on slot 3, and the 90 moves down to slot 4.

The valid taus are counted over the groups. The tau count is the count limited to 8, and the
overflow flag is set when the count is above 8. The result is ready on the clock after the last
group, so the sorter's latency is 1 clock, and the taus are ready 6 clocks after the decision's
``in_valid_i``. The list, the count and the tag hold until group 0 of the next event. In a
reduced layout with 4 jets there is one group, the list has 4 slots and tau words 4 to 7 stay
zero.

The shared network of the earlier design, fed from an entry register after the last group, took
30,921 cells in synthesis, and the merge takes 7,787. GroupsInOrder and GroupsBackToBack check
that the groups of an event arrive in order on consecutive clocks, with ``in_last_i`` on the last
one. SlotOneSource checks that no slot takes two elements in a merge, and OverflowIffNinth checks
the overflow flag against the valid taus that fell off the list, found apart from the count.

Frame bank
~~~~~~~~~~

The frame bank is a single set of flops in frame layout. The energy sums take word 0, the jets
take their fields of word 1 and words 2 to 17, and the taus take their fields of word 1 and words
18 to 25. Each part is written straight from its unit into its own words, with a tag register of
its own, and the stage keeps no second copy of the frame. The jets and the taus are written as they
arrive. The energy sums unit holds its result, and the sums are written a clock after they arrive,
so all three parts of an event are written on one clock, 28 clocks after the last pair. In the
large build that is ``W + 387``, and the bank shows the event from ``W + 388``. The tau path adds
nothing to ``L``.

One bank is enough, because every part of event k is written after the framer has read event
k-1. The framer reads word ``j`` of the bank on clock ``W + 398 + j`` and has read the live words
by ``W + 423``. The next event's parts are written at ``W + 453`` at the earliest in the large
build and at ``W + 449`` in the small build. A write shows on the next clock, and
SumsNotWhileRead, JetsNotWhileRead and TausNotWhileRead forbid the writes that would show between
``W + 398`` and ``W + 423``. ``L`` could grow by 26 clocks before a write would meet a read, and
beyond that the bank would have to be doubled. ``bank_tag_o`` gives the tag of the taus, and
BankAtOut checks at the out strobe that all three parts hold the strobe's event.

The units deliver the jets at ``W + 368`` and the taus at ``W + 373`` when they start on the
finder's strobe. We start the jet sorter and the tau decision late instead, because an early write
of the next event's jets would cut the margin above to 7 clocks in the small build, and the wait
costs one flop per clock. FinderHeld checks that the finder's outputs stay while the two units
wait and read them, and SumsHeld that the sums stay until they are written. These assertions check
the stream, the results and the bank:

==================== ===================== =========================================================
assertion            module                checks that
==================== ===================== =========================================================
StreamFirstPair      ``bpf_object_stage``  pair 0 follows pair 63 of the last event and a merge
                                           strobe, with the strobe's tag
StreamInOrder        ``bpf_object_stage``  pairs 1 to 63 follow pair 0 in order, with its tag
SumsOncePerEvent     ``bpf_object_stage``  no sums are written before all three parts of the last
                                           event are in
JetsOncePerEvent     ``bpf_object_stage``  no jets are written before all three parts of the last
                                           event are in
TausOncePerEvent     ``bpf_object_stage``  no taus are written before all three parts of the last
                                           event are in
ResultTags           ``bpf_object_stage``  once all three parts of an event are in, they carry one
                                           tag
TausNotBeforeJets    ``bpf_object_stage``  the taus are written on the clock of the jets or later,
                                           with the jets' tag
FinderHeld           ``bpf_object_stage``  the finder's jets, sums, flag and tag stay while the jet
                                           sorter and the tau decision wait
SumsHeld             ``bpf_object_stage``  the sums and their tag stay until they are written
TauCountMatchesWords ``bpf_object_stage``  on the taus' write, exactly the first tau count of words
                                           18 to 25 are valid
TauOverflowFull      ``bpf_object_stage``  the tau overflow flag is written only with 8 taus
JetWordZero          ``bpf_object_stage``  a jet that is not valid arrives as a zero word
TauWordZero          ``bpf_object_stage``  a tau that is not valid arrives as a zero word
SumsNotWhileRead     ``bpf_object_stage``  no write of the sums on the out strobe or the 25 clocks
                                           after it
JetsNotWhileRead     ``bpf_object_stage``  no write of the jets on the out strobe or the 25 clocks
                                           after it
TausNotWhileRead     ``bpf_object_stage``  no write of the taus on the out strobe or the 25 clocks
                                           after it
BankAtOut            ``bpf_object_stage``  at the out strobe all three parts have been written and
                                           hold the strobe's event
PartsKnown           ``bpf_object_stage``  the write strobes of the three parts are known
ObjectBankTag        ``bpf_output_framer`` the bank's tag is the event's while words 0 to 25 are
                                           sent
IsolationNotNegative ``bpf_tau_decide``    a candidate's jet pT is not below its tau pT
TauMatchesRules      ``bpf_tau_decide``    every word leaving equals the tau rules recomputed in
                                           integers from a delayed copy of the inputs
NotTauZero           ``bpf_tau_decide``    a jet that is not a tau leaves as a zero word
InputsHeld           ``bpf_tau_decide``    the jets and sums do not change while the later groups
                                           of an event are read
NoEventWhileReading  ``bpf_tau_decide``    no event arrives while the groups of the last one are
                                           read
KeysDescending       ``bpf_tau_sorter``    the keys of the valid taus sent strictly descend, ties
                                           in creation order
TausSorted           ``bpf_tau_sorter``    the taus sent are valid first and in descending tau pT
SentMatchCount       ``bpf_tau_sorter``    exactly the first tau count of the words sent are valid
UnsentZero           ``bpf_tau_sorter``    every word past the count is zero
OverflowIffNinth     ``bpf_tau_sorter``    the overflow flag is set exactly when a valid tau fell
                                           off the list
CountInRange         ``bpf_tau_sorter``    the tau count is at most 8, and at most 4 with 4 jets
GroupsInOrder        ``bpf_tau_sorter``    the groups arrive as 0 to 3, with ``in_last_i`` exactly
                                           on the last
GroupsBackToBack     ``bpf_tau_sorter``    the groups of an event arrive on consecutive clocks
SlotOneSource        ``bpf_tau_sorter``    no list slot takes two elements in one merge
RanksDistinct        ``bpf_jet_sorter``    every output slot takes exactly one jet
TausKnown            ``bpf_tau_decide``    the words leaving with a strobe are known
OutputsKnown         ``bpf_tau_sorter``    the words, count and flag leaving with a strobe are known
==================== ===================== =========================================================

Objects link
~~~~~~~~~~~~

The framer sends link 2 straight from the bank and has no output buffer for it. Word 0 comes from
the bank where links 0 and 1 take the vertex and error words. On the clocks on which links 0 and 1
take their ranks from the output buffers, link 2 takes bank word ``j`` through a 26-way multiplexer
on the word counter, and zero after word 25. The link has its own CRC generator on the outgoing
words, like the other two. Its trailer takes the slot, crossing and orbit from the tag of the out
strobe as theirs do, and its two late error bits from the registers that fill bit 30 of their
trailers, which are complete on the clock all three trailers are formed. The bank is flops, so
link 2 has no late error of its own.

Jet and tau overflow counts
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The jet overflow flag cannot go through the error ring, because the framer takes the event's entry
at ``W + 360``, before the jets are sorted. The stage hands the flag and its tag to the error
controller on the clock on which it writes the taus instead, which is also when the jets and the
sums are written. The controller holds the flag until the event's out strobe, then shifts it into
a two-entry register, and counts it in ``JET_OVERFLOW`` on the clock on which the framer reports
the event sent, which is also when ``EVENTS`` counts it. The flag has to
leave the hold register at the out strobe, because the next event's flag can arrive as early as
``W + 449``, before this event's trailer leaves at ``W + 464``. A trailer leaves 67 clocks after
its out strobe, and the next strobe can come after 66. For that one clock the count takes the
older of the two entries. JetOverflowOnce checks that no flag arrives while one is held,
JetOverflowAtOut that the flag held at each out strobe belongs to the event of the strobe, and
JetOverflowTagLive that its tag is live in the error ring.

The stage hands over the tau overflow flag together with the jet overflow flag, on the same strobe
and with the same tag. The controller keeps the two as one 2-bit vector in the hold register and
the two-entry register, so ``TAU_OVERFLOW`` counts an event on the same clock as ``JET_OVERFLOW``
and ``EVENTS``, and saturates, clears and resets like them.

Error and recovery controller (``bpf_error_ctrl``)
--------------------------------------------------

The controller keeps a ring of eight error words indexed by the tag's sequence number. The
timebase flags, the ingress report, the region reports and the candidate buffer report OR their
bits into the entry of their tag, and the entry is cleared when its sequence number is reused at
a slot start. At ``W + 360`` the framer takes the entry of its event. The controller also keeps
the saturating counters and answers core-side register reads.

Register block (``bpf_apb_regs``, ``bpf_cfg_ctrl``)
---------------------------------------------------

The APB slave holds the shadow set and the APB-domain registers in ``pclk_i``. The core side holds
the two configuration banks (``bpf_cfg_t``), the epoch, and the copy engine that answers a
commit. ``DISP_D0`` and ``DISP_ZCUT`` are the bank fields ``disp_d0`` and ``disp_zcut`` and are
copied with the rest of the shadow set.

``COMMIT``, ``RESYNC`` and ``CLEAR`` each cross as a request level with acknowledges of its own,
in a four-phase handshake. The core takes a ``RESYNC`` or ``CLEAR`` request once, sends its
one-clock pulse to the timebase or the error controller, and holds ``resync_ack`` or
``clear_ack`` until the request drops. A commit has two acknowledges.
``commit_busy`` is high from the clock the core takes the request until its copy engine is idle
again, and ``commit_ack`` is high once the copy into the inactive bank is done. The shadow set is
stable while locked, so the core samples it into a staging register when it takes the request.
It then watches the request for four more clocks before it may write the bank, because an APB
reset withdraws the request and resets the shadow set at the same time.

A ``CTRL`` write with request bits raises their levels and is held with ``PREADY`` low until every
one of them is taken (``resync_ack``, ``clear_ack``, or ``commit_busy`` for a commit). The write
then completes and ``RESYNC`` and ``CLEAR`` drop. The commit request stays up, with
``COMMIT_PENDING`` set, until ``commit_ack``. A request bit is raised only while its previous
handshake is back at zero, so two writes of one bit back to back are each taken once. Core-side
register reads use a further handshake that carries the address and the read data.

The core raises a notice at every core reset and holds it until the APB side acknowledges it with
no request up, so the APB side sees a core reset of any width. A read, a held ``CTRL`` write or a
commit that waits for a core in reset is then ended by the APB side.

The APB reset reaches the core through a reset synchronizer of its own (``u_apb_reset_sync`` in
``bpf_register_block``), which asserts with the APB reset however short it is and releases two
core clocks after it. Its output clears the ``apb_open`` flag of ``bpf_cfg_ctrl``
asynchronously. The core sets the flag again only on a clock on which every handshake is idle: no
copy in progress, no request or acknowledge high and the read bridge idle. The APB side sees the
flag through a synchronizer and starts no core read and raises no request while it is low. We
need this because a request or read that an APB reset cuts can still be in flight in the core,
and its acknowledge must never answer a new one. Since every request is a level that the APB
reset clears, a reset can withdraw a request but never create one. The core reset leaves
``apb_open`` alone, because it empties every handshake of the core side itself.

A ``CTRL`` write that an APB reset cuts while it is held continues after the reset, because the
master keeps the transfer. The reset has dropped its request levels, so the APB side must raise
again exactly those requests that the core had not taken. The core therefore keeps a record
(``req_took``) with one bit per request, set when it takes the request and cleared when the write
that raised it completes. The APB side tells it of every completion by toggling one bit per
request bit of the write in ``req_done``, raised or not. These toggles are reset by the core reset
through a reset synchronizer of ``pclk_i`` (``u_core_reset_sync`` in ``bpf_register_block``)
rather than by the APB reset, because an APB reset just after a completion must not take it back.
Any flop of the APB domain would lose it. The APB side treats an access phase that comes with no
setup phase since its reset as the held transfer, and raises only the bits of that write that
the record does not hold. A new write raises its bits once the core has seen the last completion
of each of them (``req_seen``, the core's copy of ``req_done``), so a take and a toggle of one bit
never meet, and the core sets ``apb_open`` only with no toggle pending, so the record is final
when the held write reads it. For example, a ``RESYNC`` write cut 40 ns after its setup phase at
a 10 ns ``pclk_i`` has been taken. The record holds ``resync``, the held write raises nothing when
the APB side opens again, completes, and toggles ``req_done.resync``, which clears the record.
A commit left out this way has already been aborted with ``ABORT_APB`` or copied, and
``COMMIT_PENDING`` stays clear.

Memories
========

Every RAM is the ``bpf_ram_1r1w`` wrapper, with a behavioural model for simulation. The model
allows tests to flip stored bits. A read of the word that is written on the same clock returns
undefined data, because the liberty views of the register-file macros do not define it. The
model returns X there, or random bits under Verilator, which has no X, so that a design relying
on the old or the new word fails its tests. The macro models do the same. Region stores,
engine lanes and the objects bank are flops. The three protected buffers are each built on ``bpf_ecc_ram``, which holds the RAM, the SECDED encoder and decoder
and the scrubber, so the counting rules of the interface specification are implemented once.

========================= ============== ============ ========================================
memory                    per            words x bits notes
========================= ============== ============ ========================================
event buffer              link           128 x 72     two slots, SECDED, scrubbed
candidate buffer          region, parity 2 x 32 x 72  even and odd ranks, SECDED, scrubbed
output buffer             link 0 and 1   128 x 72     two events, SECDED, scrubbed
========================= ============== ============ ========================================

Under synthesis the wrapper builds every array of more than 4,096 bits from the ASAP7 1R1W
register-file macros (``fakeregfile_32x46``, ``_64x64`` and ``_128x64``). It picks the shallowest
macro that holds the depth, or rows of 128-word macros, and places enough macros side by side for
the width, so the event and output buffers each take two 128 x 64 macros. Smaller arrays, such as
the candidate buffer banks, stay in flops. Simulation uses the behavioural model unless
``BPF_RAM_MACROS`` is defined, which the tiling test in ``dv/unit/common`` does against the macro
models in ``dv/unit/common/regfile``. The gate-level check uses the same models.

Protected RAM
-------------

``bpf_ecc_ram`` encodes every write on the way into its ``bpf_ram_1r1w`` and decodes every read
on the way out. A live read returns the corrected word ``READ_LATENCY`` clocks after the address.
At a latency of three a register sits between the RAM and the decoder, which the event buffer uses
to keep the decoder off the RAM's output path.

On every clock without a live read for which the user raises ``scrub_grant_i``, the scrubber reads
its next location, in address order. A single-bit error it finds goes into a one-word write-back
register, which is written on the next clock without a live write and without a live read of its
word. A write to the location between the scrub read and the write-back cancels it, so a live write
always wins. A correction found while another one waits is dropped, and the next sweep finds it
again. The scrubber never writes back a double-bit error.

No read of the RAM may meet a write of its word, because its data would be undefined. The scrubber
does not issue its read on a clock on which the write port, live or write-back, is at the scrub
address, and the address stays, so the word is read on the next clock the scrubber gets. We retry
rather than skip because a skipped word would wait a whole sweep longer, which would bring the
output buffer's sweep of 64 slots up to the 128 slots of the interface specification. Retrying is
also the smaller circuit, because the address steps on every issued scrub read and on nothing else.
The write-back waits while a live read is at its word, and the live read then corrects and counts
the word as usual. A live read that meets a live write of its word cannot be held off, so the RAM
reports it uncorrectable and counts nothing. The buffers schedule their live reads so that this
never happens, and each asserts it.

Only words written since the last core reset take part. One written bit per word is cleared by
reset and set by every live write, and a read of a word whose bit is clear neither counts a
correction nor arms a write-back. Such a word holds power-up contents or data from before the
reset, and nothing is gained by rewriting it. In a gate-level run from power-on the word is also
X, and without the written bit its decode would reach the write enable of the RAM.

We count with one quiet bit per word. The read that counts a correction sets the bit of its word,
and every write to the word clears it, live or write-back. The quiet bits are not reset, because a
quiet bit only matters once the word's written bit is set, and the live write that sets it clears
the quiet bit on the same clock. A read counts a correction only when the quiet bit is clear, so a
stored error adds one however often the word is read. A read still in the pipeline also takes over a
correction that an earlier read of the same word finds before it decides. For example, a scrub read
and a live read of one flipped word on consecutive clocks count once, because the live read sees the
scrub read's mark before it decides. A single read port gives at most one correction per RAM and
clock, so a live correction and a scrub correction are separate outputs that are never both set. The
written and quiet bits cost two flops per word, 2,432 in the small build and 5,760 in the large
build.

==================== ====== ===================================================================
port                 dir    function
==================== ====== ===================================================================
write_i              in     live write of ``write_data_i`` (64 bits) at ``write_addr_i``
read_i               in     live read at ``read_addr_i``
scrub_grant_i        in     the scrubber may use the read port on clocks without a live read
read_valid_o         out    ``read_data_o`` holds the corrected word of a live read
read_corrected_o     out    the live read counted a single-bit correction
read_uncorrectable_o out    the live read found a double-bit error or met a live write
scrub_corrected_o    out    a scrub read counted a single-bit correction
scrub_addr_o         out    address of the last scrub read, valid with ``scrub_corrected_o``
==================== ====== ===================================================================

Every buffer grants the scrubber all its idle read clocks. The sweep periods below follow from the
schedule, with an event in every slot. They are well inside the 128 slots of the interface
specification. A scrub read held by a write costs one idle read clock. Every writer of the three
buffers writes ascending addresses, so once held the scrubber is behind the writer and meets it
again only after the writer pauses, for example on a bubble of the link, and a sweep loses a few
idle clocks at most.

================ ======== ============ ================================= ====================
buffer           latency  locations    idle read clocks per slot         full sweep
================ ======== ============ ================================= ====================
event buffer     3        128          4 (66 for an undelivered link)    32 slots
candidate bank   2        32           50                                1 slot
output buffer    2        128          2                                 64 slots
================ ======== ============ ================================= ====================

The candidate buffer reports one scrub correction per bank, and the output framer adds the flags of
both links, so two corrections on one clock count two. The per-event counts in the ingress report
(``EB_CORRECTED_W`` bits) and the global sorter's report (``CB_CORRECTED_W`` bits) hold a
correction in every word an event reads, 992 and 288 in the large build, so they never saturate.

Fault injection in simulation
-----------------------------

Tests inject memory errors by flipping stored bits. Every ``bpf_ecc_ram`` has a simulation-only
function ``flip_bit(addr, bit_index)`` that inverts bit ``bit_index`` (0 to 71) of the stored
codeword at ``addr``. One flip in a word is a correctable error, and two flips of different bits
in one word on the same clock are a detected double-bit error. Flips of one word on different
clocks can meet a scrub read in between, which corrects the first before the second lands. The instances below are relative to the
``bpf_top`` instance. In the address, ``s`` is the low bit of the event's sequence number, which
is 0 for the first slot scheduled after a core reset and increments for every scheduled slot.

================== ======================================================== ====================
buffer             instance                                                 address
================== ======================================================== ====================
event buffer       ``u_ingress.g_link[l].u_buffer.u_ecc_ram`` (link ``l``)  ``{s, row}``
candidate buffer   ``gen_engine[r].u_region_engine.u_buffer.g_bank[b]``     ``{s, rank >> 1}``
                   ``.u_ecc_ram`` (region ``r``, bank ``b = rank & 1``)
output buffer      ``u_output_framer.g_link[o].u_buffer.u_ecc_ram`` (link   ``{s, p}``
                   ``o``), pair ``p`` holds output rank ``2p + o``
================== ======================================================== ====================

A flip changes the data of event ``k`` only when it lands while the word holds that event's data
and before the word is read. The windows below follow the schedule table and are inside that
period for every word of the event. They move with the schedule.

================== ================================================================================
buffer             flip window
================== ================================================================================
event buffer       last write of the row, no earlier than ``W + 0``, to ``W + 1`` (row_release - 1)
candidate buffer   ``W + 277`` to ``W + 284`` (merge - 8 to merge - 1)
output buffer      ``W + 360`` to ``W + 396`` (frame to out - 1)
================== ================================================================================

An event buffer row holds the event's data once the lane's last write of it has landed. A payload
word that is on the pins on clock ``t`` is stored by the edge of clock ``t + 2``, so the window of
its row opens on the later of ``t + 2`` and ``W + 0``. A delivered frame's last payload word
arrives by ``W - 2``, so every row of it is stored by the edge of ``W`` and its window opens at
``W + 0``. For example, a frame that uses all eight spare clocks has row 61 on the pins at
``W - 2``, and a flip of that row at ``W + 0`` lands on the stored word. Only a frame whose trailer
misses the deadline can write a row later, and it is never delivered. A row that the frame of
slot ``k`` did not write, because the frame was abandoned, the link was masked or it sent
nothing, opens at ``W + 0``.

Synthesis
=========

``make synth`` runs Yosys with the slang front end and the OpenROAD flow scripts on the ASAP7
platform, then times the netlist at the slow corner (WC) before placement. Reset nets are not
buffered at that point, so only data pins are timed, and reset recovery and removal wait for
placement. A unit is synthesized alone with ``SYNTH_TOP``, and the large build with
``SYNTH_LIST=rtl/bpf_large.f SYNTH_PARAMS="BUILD 1"``. The whole top is synthesized with
``SYNTH_HIERARCHICAL=1``, which maps every module above about 1000 NAND2 equivalents as a netlist
of its own, and is then timed flat like a unit. ``make synth-sta`` times an earlier netlist again
after a change of the constraints.

The large-build top is too large for one run on a 24 GB machine in reasonable time, so ``make
synth-parts`` synthesizes it in parts (``SYNTH_PARTS``, here the region engine, the regionizer
and the vertex finder). Each part is synthesized alone, and the top with the parts as black
boxes, all side by side. A check then requires that every black box has exactly the ports of its
part's netlist, and the netlists are joined and timed flat in OpenSTA with the same report as
``make synth``. The region engine has no build parameter, so one netlist of it serves all nine
regions.

The two clocks are not declared asynchronous in ``syn/constraints.sdc``. The first flop of every
``bpf_sync_2ff`` is a false path. The flops of ``u_apb_reset_sync`` are reset by the APB reset,
and their release is asynchronous to ``clk_i``, which that synchronizer resolves, so paths from
``pclk_i`` to them are false paths as well. The same holds the other way for
``u_core_reset_sync``, which brings the core reset into the APB domain. The buses that cross
under a four-phase handshake are not cut but bounded to one period of the capturing clock, so
their skew stays below the synchronizer delay of the request or acknowledge that qualifies them. OpenSTA has no
``-datapath_only``, so the bound is ``set_max_delay -ignore_clock_latency`` with the hold check
cut, which is the same constraint. Any other crossing is timed against the closest pair of clock
edges and fails, which is how a missing synchronizer shows up. The timing report lists every
crossing path.

=================== ======================================= ================================== ======================
crossing            from                                    to                                 constraint
=================== ======================================= ================================== ======================
shadow set          ``u_apb_regs.shadow_q`` (``pclk_i``)    ``u_cfg_ctrl.stage_q`` (``clk_i``) one ``clk_i`` period
core read address   ``u_apb_regs.read_addr_q`` (``pclk_i``) ``u_read_bridge.rd_addr_q``        one ``clk_i`` period
                                                            (``clk_i``)
core read data      ``u_read_bridge.data_q`` (``clk_i``)    ``prdata_o`` (``pclk_i``)          one ``pclk_i`` period
APB reset           ``u_apb_reset.stage_q`` (``pclk_i``)    ``u_apb_reset_sync.stage_q``       false path
                                                            (``clk_i``)
core reset          ``u_core_reset.stage_q`` (``clk_i``)    ``u_core_reset_sync.stage_q``      false path
                                                            (``pclk_i``)
=================== ======================================= ================================== ======================

The APB clock has no specified frequency. The constraints assume 100 MHz, which sets the bound of
the read data path, and must follow the real APB clock.

Layout
======

``make pnr PNR_TOP=<module>`` takes one unit through the stock OpenROAD flow on ASAP7:
synthesis, floorplan, placement, clock tree, global and detailed routing, and finishing. It reads
the same ``syn/config.mk`` and ``syn/constraints.sdc`` as ``make synth``, so a unit is laid out
with exactly the port delays and clock crossings that it is synthesized with, and the file list
and parameters are chosen as for synthesis (``PNR_LIST``, ``PNR_PARAMS``). Two runs of the same
unit with different parameters need their own ``PNR_DIR``. The target runs outside the
per-landing CI. A run resumes after its last finished step, so we clean ``PNR_DIR/<module>``
after a change of RTL, config or constraints.

Units and reduced sizes
-----------------------

The block is laid out unit by unit, never as a whole. Each unit is laid out flat and on its own,
with the large-build file list and parameters where it has them (``PNR_LIST=rtl/bpf_large.f``). On
the shared machine the flow took from 3 min for the 539 cells of ``bpf_link_dr2`` to 40 min for the
7,079 of ``bpf_merge_fifo`` and 154 min for the 44,219 of ``bpf_error_ctrl`` (Results), most of it
in detailed routing, and the whole block is far beyond that (the region engine alone has 351,193
cells after ``make synth SYNTH_TOP=bpf_region_engine``). A unit of up to about 50,000 cells is laid
out whole. A larger one is laid out through its children and a reduced-size run of its own logic,
which keeps every kind of path but builds fewer copies of the repeated parts. The parameters below
exist for that purpose only, and their defaults give the product.

======================== ===================== ================================== ============
unit                     parameter             product value                      layout value
======================== ===================== ================================== ============
``bpf_ingress``          ``LINKS``             ``num_links(BUILD)``, 16           2
``bpf_regionizer``       ``REGIONS``           ``num_regions(BUILD)``, 9          1
\                        ``TRACK_CAP``         ``CAP_TRACK``, 32                  17
\                        ``HAD_CAP``           ``CAP_HAD``, 24                    9
\                        ``EM_CAP``            ``CAP_EM``, 12                     2
\                        ``MUON_CAP``          ``CAP_MUON``, 4                    2
``bpf_vertex_finder``    ``LANES``             track links, 9                     4
\                        ``BINS``              ``VTX_BINS``, 128                  8
``bpf_vertex_histogram`` ``BINS``              ``VTX_BINS``, 128                  8
``bpf_region_engine``    ``LINK_TRACKS``       ``CAP_TRACK``, 32                  4
\                        ``LINK_HAD_CLUSTERS`` ``CAP_HAD``, 24                    2
\                        ``LINK_EM_CLUSTERS``  ``CAP_EM``, 12                     2
\                        ``LINK_MUONS``        ``CAP_MUON``, 4                    1
\                        ``PU_LANES``          ``CAP_TRACK``, 32                  2
\                        ``RANKS``             ``REGION_TOP``, 32                 4
``bpf_link_stage``       ``TRACKS``            ``CAP_TRACK``, 32                  4
\                        ``HAD_CLUSTERS``      ``CAP_HAD``, 24                    2
\                        ``EM_CLUSTERS``       ``CAP_EM``, 12                     2
\                        ``MUONS``             ``CAP_MUON``, 4                    1
``bpf_pu_weight``        ``LANES``             ``CAP_TRACK``, 32                  2
``bpf_region_sorter``    ``INPUTS``            all store slots, 68                32
\                        ``RANKS``             ``REGION_TOP``, 32                 16
``bpf_cand_buffer``      ``RANKS``             ``REGION_TOP``, 32                 16
``bpf_global_sorter``    ``REGIONS``           ``num_regions(BUILD)``, 9          3
\                        ``PAIRS``             ``REGION_TOP / 2``, 16             8
``bpf_object_stage``     ``JETS``              ``MAX_JETS``, 16                   4
======================== ===================== ================================== ============

For example, the ingress with two links still has both link lanes with their state machines,
CRC and event buffers, the lockstep read of the buffers and the event report, so only the
width of the per-link loops is smaller. The histogram with 8 bins keeps all nine lanes, the
bin-mate match and the partial sums, and only builds fewer running sums. The regionizer with one
region keeps all sixteen lanes with their membership and entry pipeline, an allocator and store
of every kind, the bank select and the region report. Its store port narrows with the
capacities, so it is a plain vector rather than ``bpf_region_store_t``, with the same bit order.
The vertex finder with 8 bins and 4 lanes keeps every stage from the input register through the
histogram, window scan, numerator and divider, with the product's sum widths. The global sorter
with three regions keeps one inner node with its credits and a root fed by that node and a
delayed leaf. The reduced region engine keeps every handoff between its link stage, pile-up
weighting, sorter and candidate buffer. In a reduced link stage or pile-up weighting the objects
above the built slots and lanes get no link and no weight, so none of these runs is the
product's function. The reduced region engine is simulated at its layout size by its own unit
build, and with it the link stage at the size above. The link stage's own reduced unit build has
twice as many slots of each kind (Verification, Coverage). The other reduced runs are not
simulated.

Every default gives the product. ``make equiv EQUIV_GOLD=<gold> EQUIV_GATE=<gate>`` proves
each module that differs between two revisions equal at its default parameters, in both builds,
with its children as black boxes whose parameters and port widths must match. The proof takes
both sides' registers to start equal and leaves out assertions. We ran it across each commit or
merge that added the parameters, and all twelve modules came out equivalent in both builds with
every register paired by name:

================================================== =================== =====================
modules                                            ``EQUIV_GOLD``      ``EQUIV_GATE``
================================================== =================== =====================
``bpf_ingress``, ``bpf_pu_weight``                 ``c8e3eea~1``       ``c8e3eea``
``bpf_vertex_histogram``                           ``1f39f40~1``       ``1f39f40``
``bpf_vertex_finder``, ``bpf_global_sorter``       ``6469d99``         ``8921df3``
``bpf_link_stage``, ``bpf_region_engine``,         ``ba25118``         ``3bee335``
``bpf_region_sorter``, ``bpf_cand_buffer``
``bpf_regionizer``                                 ``9d0b65b``         ``8229d84``
``bpf_region_engine`` (slot map as a result        ``16e9567~1``       ``16e9567``
variable)
``bpf_object_stage``                               ``0efbad1~1``       ``0efbad1``
``bpf_jet_finder`` (and its relaxed order check,    ``04e6c4f~1``       ``673a36d``
which synthesis drops)
================================================== =================== =====================

Each run took under 40 s and 160 MB. ``bpf_top`` did not change in these commits and sets none
of the new parameters, so every unit in it takes its defaults.

A unit laid out alone sees its neighbours only through the port delays of the constraints, 30 %
of the period each way, so a path through two units is timed only against that budget.

The die grows with the cell area, but a unit with wide buses can have more ports than pin
positions on its edge. The IO placer then stops with PPL-0024 and names the perimeter it needs,
and we lay the unit out again with a lower ``CORE_UTILIZATION`` on the command line. The ingress
with two links (3,979 ports) is laid out at 30 % and the large timebase (3,585 ports) at 18 %.

Floorplan, repair and constraints
---------------------------------

The floorplan is square with 40 % core utilization and a 2 µm margin, and the register-file
macros keep a 2 µm halo. Placement density is the flow's lower bound plus 0.20. Timing repair
after floorplan, placement, clock tree and global routing works on every failing endpoint.
The clocks carry uncertainty (``clk_i`` 40 ps for setup and 10 ps for hold, ``pclk_i`` 100 ps
and 10 ps), so every slack below is on top of it. After routing, the clocks are propagated and
the parasitics are extracted with OpenRCX before the final timing.

Hold is repaired to 30 ps beyond the constraints (``HOLD_SLACK_MARGIN``). With a 5 ps margin the
output framer (``make pnr PNR_TOP=bpf_output_framer``) missed hold at BC by 4.7 ps on ``wen_in`` of
one register-file macro, driven from the ``writeback_q`` flop of the link 0 output buffer. The
macros hang on a clock branch of their own, which reaches them 35 ps after this flop at BC, and they
ask for 50 ps of hold. With estimated wires that path still had +9.4 ps after the clock tree, so
repair left it alone, and the extracted wires after detailed routing took the rest. With the 30 ps
margin the framer passes with +25.8 ps at BC, with 319 hold buffers in its current layout on the
protected RAM with the same-word compare (Results). The margin costs area on some units, for example
1,079 hold buffers among the 13,105 cells of the reduced ingress.

The port delays of ``syn/constraints.sdc`` are measured from the clock pin of one of the unit's
own flops (``-reference_pin``), not from the clock port. The flop that drives or captures a port
in the neighbouring unit hangs off the same clock tree as ours. Measured from the port, the
delays would leave out the insertion delay of that tree once it is built and propagated, so
every input would miss hold by that much and every output would get it as free hold slack.
With ideal clocks both give the same timing, so synthesis is not affected (we checked this on
the framer's netlist, where setup and hold at both corners come out identical). Note that the
skew between the reference flop and the flop at the port enters every port slack, in either
direction.

The first layout of the output framer showed the problem. Its port delays were still measured
from the clock port, and after the clock tree all 452 failing hold endpoints were on paths from
an input port (438 flops and 14 macro pins). On the worst path at BC the capture flop sat 130 ps
into the tree, the worst hold slack was -160 ps at WC, and hold repair put 1,669 buffers on these
paths. With the delays measured from a flop, the same netlist needs no hold buffer after the
clock tree.

Check
-----

``syn/pnr_report.tcl`` writes the figures of the finished layout and ``syn/pnr_check.py`` decides.
A run passes only if all of the following hold:

* every signal net with two or more pins has a routed wire,
* the detailed router ends with no DRC violation, in its log and in its DRC report,
* the worst setup slack and the worst hold slack are zero or more for every clock, at the slow
  corner (WC) and at the fast corner (BC).

A missing report or log, a clock without a constrained path, or a line that the check cannot
parse fails the run. The check prints one line per run with the cell count (fillers and tap
cells left out), the hold buffers among them, the cell area, the worst slacks, the DRC count, the
unrouted nets and the flow time, which is the sum of the flow's own step times. For a unit with
two clocks, the worst bounded path each way between them goes to ``7_pnr_crossings.txt`` in the
reports of the run.

Results
-------

Every run below is ``make pnr PNR_TOP=<unit> JOBS=3`` with the parameters and file list given in
the README (Measured results), and every one passes the check with no DRC violation and no
unrouted net. Runs that stopped or did not finish are listed there too. The cell counts include
the buffers that placement, clock tree and hold repair add. The machine was
shared with other jobs, so the flow times are only a guide.

=========================== ====== ============ ========== =========== =========== ======== ======== =========
unit                        cells  hold buffers area (µm²) setup WC    setup BC    hold WC  hold BC  flow time
=========================== ====== ============ ========== =========== =========== ======== ======== =========
``bpf_link_fsm``            551    0            59.3       +226.0 ps   +571.7 ps   +75.1 ps +55.0 ps 6 min
``bpf_link_lane``           2,299  14           306.2      +50.5 ps    +508.3 ps   +26.8 ps +29.0 ps 6 min
``bpf_event_buffer``        3,525  155          1,061.5    +698.6 ps   +1,140.3 ps +38.0 ps +27.0 ps 18 min
``bpf_ingress``             13,105 1,079        2,951.9    +49.8 ps    +485.4 ps   +32.0 ps +27.4 ps 45 min
``bpf_timebase``            10,637 4            1,317.5    +83.6 ps    +488.9 ps   +57.5 ps +30.6 ps 39 min
``bpf_region_member``       330    2            38.9       +961.8 ps   +1,283.9 ps +37.3 ps +39.7 ps 7 min
``bpf_region_slots`` (muon) 2,356  7            352.6      +464.2 ps   +658.5 ps   +30.9 ps +33.0 ps 10 min
``bpf_region_slots`` (EM)   6,619  7            997.3      +306.3 ps   +589.8 ps   +37.5 ps +28.7 ps 30 min
``bpf_vertex_window_max``   3,916  21           522.4      +940.2 ps   +1,272.7 ps +40.3 ps +27.0 ps 9 min
``bpf_vertex_divider``      3,465  267          539.7      +717.4 ps   +1,168.5 ps +31.8 ps +28.4 ps 13 min
``bpf_link_dr2``            539    3            69.1       +1,068.5 ps +1,323.6 ps +54.1 ps +31.7 ps 3 min
``bpf_pu_lane``             3,136  4            369.8      +173.0 ps   +914.6 ps   +31.1 ps +32.3 ps 24 min
``bpf_pu_alpha``            9,550  89           1,153.7    +634.9 ps   +1,172.4 ps +34.7 ps +29.6 ps 33 min
``bpf_merge_fifo``          7,079  0            1,105.0    +635.1 ps   +1,137.2 ps +80.2 ps +34.8 ps 40 min
``bpf_output_buffer``       3,311  147          1,004.6    +672.6 ps   +1,139.7 ps +67.5 ps +29.1 ps 15 min
``bpf_output_framer``       10,487 319          2,608.0    +493.5 ps   +1,043.1 ps +34.4 ps +25.8 ps 33 min
``bpf_tkcalo_linker``       15,569 100          2,089.0    +570.2 ps   +1,092.1 ps +41.0 ps +27.5 ps 34 min
``bpf_muem_linker``         15,405 432          2,050.3    +574.9 ps   +1,102.9 ps +31.4 ps +30.2 ps 32 min
``bpf_closest_match``       11,406 84           1,525.7    +191.4 ps   +558.9 ps   +31.0 ps +32.0 ps 23 min
``bpf_merge_node``          9,796  0            1,349.1    +648.4 ps   +1,110.1 ps +66.9 ps +28.9 ps 23 min
``bpf_core_read_bridge``    293    3            37.5       +1,243.3 ps +1,408.0 ps +58.5 ps +32.7 ps 7 min
``bpf_vertex_finder``       24,288 863          3,470.4    +576.0 ps   +1,328.3 ps +33.3 ps +26.3 ps 65 min
``bpf_cand_buffer``         15,107 32           2,242.1    +531.6 ps   +1,072.7 ps +70.7 ps +30.8 ps 49 min
``bpf_region_sorter``       23,919 9            2,902.4    +542.5 ps   +1,063.7 ps +79.3 ps +32.0 ps 97 min
``bpf_global_sorter``       30,287 194          4,462.9    +577.3 ps   +727.8 ps   +45.2 ps +27.4 ps 75 min
``bpf_regionizer``          34,672 3,241        5,445.7    +694.4 ps   +1,113.7 ps +29.6 ps +16.7 ps 137 min
``bpf_vertex_histogram``    23,723 418          3,248.1    +561.8 ps   +1,355.1 ps +30.0 ps +27.3 ps 72 min
``bpf_register_block``      34,764 273          4,667.3    +619.8 ps   +754.6 ps   +62.7 ps +28.1 ps 142 min
``bpf_error_ctrl``          44,219 505          6,001.9    +508.0 ps   +1,006.6 ps +43.4 ps +28.0 ps 154 min
``bpf_region_slots`` (had.) 14,286 9            2,158.3    +238.5 ps   +481.5 ps   +52.5 ps +28.6 ps 49 min
``bpf_region_engine``       52,901 786          6,889.1    +271.9 ps   +1,038.1 ps +49.9 ps +24.8 ps 194 min
``bpf_region_slots`` (trk.) 31,771 30           4,631.3    +238.4 ps   +523.8 ps   +49.0 ps +28.7 ps 164 min
``bpf_link_stage``          23,066 237          2,677.7    +761.3 ps   +1,187.4 ps +37.1 ps +27.5 ps 42 min
=========================== ====== ============ ========== =========== =========== ======== ======== =========

The tightest setup paths start or end at a port, which leaves 680 ps of the period to the
neighbouring unit. In the ingress the worst path runs from ``cfg_i`` straight to
``link_state_now_o`` (+49.8 ps), the one-step look-ahead of the link state machine that the timebase
reads, and pays that budget at both ends. In a link lane alone it runs from ``word_i`` through the
CRC update into ``crc_q`` (+50.5 ps). In the ingress that input comes from the input register
(``data_q``), so the same logic has the whole period there. The large timebase has +83.6 ps from
``bc0_i`` straight to ``sched_o``, and the link state machine has +226.0 ps from
``qual_count_ahead_i`` to ``state_ahead_o``. In the pile-up lane the worst path still runs from
``track_mantissa_i`` into the ``term_o`` register, now with +173.0 ps against +275.8 ps in its first
layout, which had no clock uncertainty and the older port delays. In the framer the worst setup path
runs from ``sched_i`` through the read address and the protected RAM's compare of a live read
with the waiting write-back into the write-back data (+493.5 ps). The event buffer, the output
buffer and the framer were laid out with that compare, the reduced ingress before it was added.
The link lane and the reduced ingress were laid out before the lane stopped giving up a delivered
buffer half on a header that arrives while the link is down, a change of one input of that clear.
The reduced region engine holds the link stage, the pile-up weighting, the region sorter and the
candidate buffer at the sizes of the table above. Its worst setup path lies inside a pile-up lane,
from the distance register ``dist_q`` into ``inverse_q`` (+271.9 ps), and its worst hold path at
BC inside the closest-match lane of the track linker (+24.8 ps, below the 30 ps that hold repair
aims for but meeting the check). The path from the link stage's handoff into the pile-up
weighting's ``scaled_pt_q``, which fails with port delays in the pile-up weighting cut out alone
(Known issues), meets setup here. Its detailed routing took 1 h 2 min on 3 threads and peaked at
23.3 GB, so it ran with the machine to itself, resumed from the global routing of a run that had
been stopped in detailed routing. The track region slots (``CAP 32 LANES 9 WIDTH 64``, the
product's track store, with ``CORE_UTILIZATION=25``) pass as well, after detailed routing of
1 h 33 min at a peak of 15.8 GB that left 23,308, 7,027, 6,327, 304 and 11 violations after its
first five passes and none after the sixth. Their worst setup path runs from port to port, from
``show_i`` to ``slot_o`` (+238.4 ps), and their hold slack at BC, +28.7 ps, is below the 30 ps
that hold repair aims for but meets the check. The reduced link stage cut out alone, with its
11,000 ports on neighbouring tracks (``PNR_PINS=dense``, ``CORE_UTILIZATION=25``, a die of
104.4 µm), passes with +761.3 ps of setup slack at WC from the port ``sched_i`` into
``limit_em_sq_q`` and +27.5 ps of hold slack at BC.
