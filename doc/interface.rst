=====================
Butuan-PF interface
=====================

Butuan-PF takes one time-multiplexed event every 66 core clocks over its input links, builds
particle-flow candidates for every eta-phi region and sends the top 128 of them out on two links,
with the event objects computed from them on a third, a fixed number of clocks after the event's
input deadline. This document defines everything that
is seen at the ports and registers. It is written so that a reference model and a testbench can
be built from it alone. Every rule below is exact, and every event, errored or not, must match a
model built from this text bit for bit.

Builds
======

One source gives two builds, selected by the top-level parameter ``BUILD``.

========= ======= ========= ========== ============ =========== ========== ===========
build     BUILD   links     regions    eta rows     track links hadronic   EM, muon
========= ======= ========= ========== ============ =========== ========== ===========
small     0       6         3          1            0, 1        2, 3       4; 5
large     1       16        9          3            0 to 8      9 to 12    13, 14; 15
========= ======= ========= ========== ============ =========== ========== ===========

The link of each kind is fixed by the build. Link numbers of one kind are processed in ascending
order wherever an order matters.

Clocks and resets
=================

The block has two clock domains.

============ ============= =================================================================
clock        reset         domain
============ ============= =================================================================
``clk_i``    ``rst_ni``    core: links, timing inputs, output links, all event processing
``pclk_i``   ``presetn_i`` APB register interface and the shadow configuration
============ ============= =================================================================

The core clock runs at 440.88 MHz, eleven clocks per bunch crossing. The APB clock is
asynchronous to it and has no specified frequency. ``pclk_i`` may stop. The core does not depend
on it. The synthesis constraints assume 100 MHz, and the commit and reset-window tests also run
at periods of 1.37 ns and 100 ns. Both resets are active low and asynchronous. Either reset acts
at any pulse width. Inside the block each reset is released synchronously, two clocks of its own
domain after the input deasserts.

Core reset alone
----------------

While the core is in reset, link inputs, ``bc0_i`` and ``ocr_i`` are ignored and the output
links are idle (valid low). Every event whose trailer has not been sent when the reset is
asserted is lost, including one that is partly sent. After the reset the timebase waits for the
next ``bc0_i`` before it schedules any slot, every link starts in the ``DOWN`` or ``HUNTING``
state, all counters read zero, both core configuration banks hold the reset values of the
configuration registers and the epoch is 0. The shadow registers in the APB domain keep their
values. Because the core no longer holds what software programmed, ``STATUS.CONFIG_LOST`` is set,
and software must commit again.

A commit in progress when the core enters reset is aborted. The shadow set is unlocked,
``STATUS.COMMIT_PENDING`` clears and ``STATUS.ABORT_CORE`` is set. An APB read of a core-side
register (offset 0x400 and above) that is waiting for the core, or that starts while the core is
in reset, completes with ``PSLVERR`` high and read data zero. A write to ``CTRL.RESYNC`` or
``CTRL.CLEAR`` while the core is in reset completes with ``PSLVERR`` and has no effect. A write
of ``CTRL.COMMIT`` alone while the core is in reset completes without ``PSLVERR`` but is aborted
at once: the shadow set stays unlocked, ``STATUS.COMMIT_PENDING`` stays clear and
``STATUS.ABORT_CORE`` is set. Because the bits of one write act together, a write of ``COMMIT``
with ``RESYNC`` or ``CLEAR`` then completes with ``PSLVERR`` and none of its bits has an effect.

The APB side learns that a core reset has ended through a handshake between the clocks, so it
sees the core in reset for a little longer than the core itself is. A core-side read, or a write
to ``CTRL.RESYNC`` or ``CTRL.CLEAR``, that starts less than 8 core clocks plus 4 ``pclk_i``
cycles after ``rst_ni`` deasserts may still complete as if the core were in reset. The same
holds for a write of ``CTRL.COMMIT``, which is then either aborted as above or starts a commit
that completes normally. One that starts later completes normally, so the first access after
that window is the first access after the core reset.

The APB side learns that a core reset has asserted through two ``pclk_i`` flops. An access that
starts less than 4 ``pclk_i`` cycles after ``rst_ni`` asserts may likewise complete either way, and
so may a ``CTRL`` write that is still held with wait states (Registers) when ``rst_ni`` asserts.
Such a write of ``RESYNC`` or ``CLEAR`` completes with ``PSLVERR``, or without it when the core
took the request just before its reset. The core reset itself then covers the request, because it
clears the counters and stops the timebase until the next ``bc0_i``. Such a write of ``COMMIT``
alone completes without ``PSLVERR``. Its commit is aborted with ``STATUS.ABORT_CORE`` set, unless
the core finished its copy at least two ``pclk_i`` cycles before the reset, when the commit has
completed and ``ABORT_CORE`` stays clear. A copy finished less than two ``pclk_i`` cycles before the
reset may be reported either way. ``CONFIG_LOST`` is set in every case.

APB reset alone
---------------

While the APB domain is in reset, and on the first three rising edges of ``pclk_i`` after
``presetn_i`` deasserts, ``PREADY`` is low. A transfer that starts in that window is held with wait
states and completes normally once the domain is out of reset, so an access in the first cycle
after reset works. A transfer in progress when ``presetn_i`` asserts is held the same way, with
the master keeping ``PSEL``, ``PENABLE``, ``PADDR`` and ``PWDATA``. It then completes normally,
and a core-side read returns its register's data, because the APB side waits until the core has
drained the read that the reset cut. After an APB reset the first core-side read or ``CTRL``
write with a request bit also waits until the core has seen the reset and drained every handshake
that the reset cut. That wait ends at most 8 core clocks plus 3 ``pclk_i`` cycles after the window
above.

The shadow registers and ``STATUS`` return to their reset values. The core keeps running on its
active configuration bank and traffic is not disturbed.

A commit that has not completed is aborted, whether its copy into the core is in progress or has
not started yet (for example while it waits out the 640 clocks after an epoch flip). The core
discards any partly written bank, does not flip the epoch, and sets ``CORE_STATUS.ABORT_APB``. A
copy that had already completed stands, and its flip happens at the next orbit start as usual.
The core sees the withdrawn commit through a synchronizer, so a copy that completes less than 3
core clocks after ``presetn_i`` asserts may also stand, with its flip and with ``ABORT_APB``
clear.

A ``RESYNC`` or ``CLEAR`` write that completed before ``presetn_i`` asserts has already acted in
the core. A ``CTRL`` write with a request bit that the reset cuts acts once. A request that the core
took before the reset is not raised again when the held write completes, and one that it had not
taken is raised then. A commit so taken completes or is aborted with ``ABORT_APB`` set, as above.

Ports
=====

In the table, ``NL`` is the number of links of the build.

==================== ====== ============ =====================================================
port                 dir    width        meaning
==================== ====== ============ =====================================================
``clk_i``            in     1            core clock
``rst_ni``           in     1            core reset, active low
``link_data_i``      in     NL x 64      link word per link
``link_valid_i``     in     NL           word present; low is an idle or bubble clock
``link_ctrl_i``      in     NL           word is a control word (header or trailer)
``link_up_i``        in     NL           PHY lock status, high when the link is up
``bc0_i``            in     1            first clock of an orbit
``ocr_i``            in     1            orbit counter reset request (one clock pulse)
``out_data_o``       out    3 x 64       output link words (links 0 and 1 candidates, link 2 objects)
``out_valid_o``      out    3            output word present
``out_ctrl_o``       out    3            high on word 0 and on the trailer of an event
``pclk_i``           in     1            APB clock
``presetn_i``        in     1            APB reset, active low
``psel_i``           in     1            APB select
``penable_i``        in     1            APB enable
``pwrite_i``         in     1            APB write
``paddr_i``          in     12           APB byte address (bits 1:0 ignored)
``pwdata_i``         in     32           APB write data
``prdata_o``         out    32           APB read data
``pready_o``         out    1            APB ready
``pslverr_o``        out    1            APB error
==================== ====== ============ =====================================================

All link, timing and output ports are synchronous to ``clk_i``. The PHY, the SerDes and its
elastic buffer sit outside the block.

Timing and the event schedule
=============================

Orbit and timebase
------------------

An orbit is 3,564 crossings, which is 39,204 core clocks or exactly 594 event slots of 66 clocks.
``bc0_i`` is high for one clock, and that clock is clock 0 of an orbit. The timebase keeps an
orbit clock counter ``c`` (0 to 39,203) and a 24-bit orbit number ``O``.

* After reset the timebase is stopped. The first ``bc0_i`` starts it: that clock gets ``c = 0``
  and ``O = 0``, and the frame offset and crossing offset are loaded from the active
  configuration bank. This start counts as a resynchronization, and a resynchronization
  requested while the timebase is stopped is merged into it.
* While running, ``c`` advances by one every clock and wraps from 39,203 to 0. Each clock with
  ``c = 0`` is an orbit start, where ``O`` increments by one, or is set to 0 when an ``ocr_i``
  pulse was seen since the previous orbit start. A pulse on the orbit start clock itself already
  counts for that orbit start.
* A ``bc0_i`` pulse on a clock where ``c`` is not 0 is misplaced, unless it performs a requested
  resynchronization. An orbit start without a ``bc0_i`` pulse is a missing bc0. Either one counts
  as a bc0 error and requests a resynchronization, and a missing bc0 counts even while a
  resynchronization is already requested. Software can also request one (``CTRL.RESYNC``).
* A requested resynchronization is performed at the next clock with ``bc0_i`` high, whatever its
  phase. That clock becomes ``c = 0`` and an orbit start, the frame and crossing offsets are
  reloaded from the active bank, and every link in the ``QUALIFYING`` or ``ACTIVE`` state goes
  back to ``HUNTING``. Several requests before that clock are merged into one. The pulse that
  performs a resynchronization is never a bc0 error. A misplaced pulse only requests a
  resynchronization, which is then performed at the next ``bc0_i`` pulse.
* A ``bc0_i`` pulse that performs a resynchronization less than 19,602 clocks (half an orbit)
  after the most recent orbit start, when that orbit start had no ``bc0_i`` pulse, is the late
  bc0 of that orbit. Its orbit start
  leaves ``O`` unchanged, or sets it to 0 when an ``ocr_i`` pulse was seen since the previous
  orbit start, so ``O`` keeps following the count of bc0 pulses. For example, when bc0 arrives
  10 clocks late, the clock with ``c = 0`` before it increments ``O`` and the resynchronization
  on the late pulse does not. Slots scheduled between the two orbit starts carry the same
  expected orbit ID, unless an ``ocr_i`` pulse came between them.

Event slots
-----------

In each orbit, slot ``k`` (0 to 593) starts at ``N(k)``, the clock with ``c = F + 66k``, where
``F`` is the frame offset (``TIMING.FRAME_OFFSET``, values above 65 are taken as 65). Its
deskew deadline is ``W(k) = N(k) + 72``. The expected crossing ID of slot ``k`` is
``(B + 6k) mod 3564``, where ``B`` is ``TIMING.BX_OFFSET`` (values above 3563 are taken modulo
3564), and its expected orbit ID is the orbit number ``O`` at the orbit start that began the
orbit in which ``N(k)`` was scheduled.

The timebase only ever lengthens a slot. At a resynchronization the slot in progress completes.
A new-phase slot that would start less than 66 clocks after the previous slot start is skipped:
it is not scheduled, it produces no event, and the next scheduled event carries the skipped bit.
At most one slot is skipped per resynchronization. A skip is decided when the slot would start,
so a phase that a later resynchronization replaces before its first slot skips nothing. An
old-phase slot due on the clock of a resynchronization does not start, because that clock is
already ``c = 0`` of the new phase, and it does not count as skipped. Every scheduled slot
produces exactly one output event, whatever its input.

Each scheduled slot gets an event tag: slot index ``k``, expected crossing ID, expected orbit ID
and the configuration epoch in force at ``N(k)``. The tag travels with the event's data through
every stage, and the output trailer carries it.

Latency
-------

Word 0 of event ``k`` leaves on all three output links at clock ``W(k) - 1 + L`` with ``L = 400`` in
both builds. ``L`` is counted from the deskew deadline, the latest clock at which the last input
word of the event can arrive, so the latency from the actual last input word is at most
``L + 8 = 408`` clocks, within the 600-clock limit. The output time does not depend on the data
or on any error.

Link frames
===========

Words on a link
---------------

On every clock a link either carries a word (``link_valid_i`` high) or not. A carried word is a
control word when ``link_ctrl_i`` is high and a payload word otherwise. A link frame is 64
carried words: a header, 62 payload words and a trailer, with bubbles (clocks with
``link_valid_i`` low) allowed anywhere after the header. Between frames a link sends at least two
idle clocks per 66-clock period, bubbles included, so a header may follow a trailer on the next
clock.

========== ========== =========================================================================
word       ctrl       content
========== ========== =========================================================================
header     1          [63:48] sync 0xBC5A, [47:36] crossing ID, [35:12] orbit ID, [11:8] link
                      ID, [7:0] reserved
payload    0          one object or a null word, in the format of the link's kind
trailer    1          [63:48] sync 0xE7A5, [47:32] reserved, [31:0] CRC-32
========== ========== =========================================================================

A control word whose bits [63:48] are neither sync value is a bad control word. Reserved bits are
sent as zero and ignored on receipt.

The CRC-32 is the Ethernet CRC (the one computed by zlib's ``crc32``: polynomial 0x04C11DB7,
reflected, initial value and final XOR 0xFFFFFFFF) over the header and the 62 payload words, each
word taken as eight bytes with the least significant byte first.

Frame acceptance
----------------

A lane looks for a header. A header received on clock ``t`` with ``N(k) <= t <= N(k) + 8`` for
the most recent slot start ``N(k)`` opens the frame of slot ``k``. A skipped slot has no start,
so a header on the clock where it would have started opens a frame only when that clock is within
8 clocks of the start of the slot scheduled before it. A header at any other time is ignored
together with the words that follow it, up to the next header. The frame of slot ``k`` is
complete when 62 payload words and then a trailer have been received by clock ``W(k) - 1``.
Because the frame starts no earlier than ``N(k)``, start skew plus bubbles may total at most 8
words. A frame is abandoned when any of the following occurs, and the lane then waits for the next
header:

* the deadline ``W(k)`` passes before the trailer,
* a header or a bad control word arrives before the trailer,
* a trailer arrives before the 62nd payload word,
* a payload word arrives after the 62nd, where the trailer is due,
* ``link_up_i`` is low on any clock of the frame.

A word on a clock with ``link_up_i`` low is not received, because the link is ``DOWN`` on that
clock. A header there opens no frame, and a payload word or trailer there is taken into no frame,
since the frame in progress is abandoned on that clock. Such a header does not end the delivered
frame that an event buffer half holds either (Memory protection). For example, a header 3 clocks
after ``N(k)`` with ``link_up_i`` low opens no frame of slot ``k``, and a single-bit error in the
frame that the link delivered in slot ``k - 2`` still counts.

A header that abandons a frame also opens a new frame when it falls within 8 clocks of the most
recent slot start. For example, a header repeated 3 clocks
after ``N(k)`` abandons the frame it interrupts and opens a new frame of slot ``k``.

The verdict of slot ``k`` is taken at ``W(k)`` and is exactly one of the following, in this order
of precedence:

========== ===================================================================================
verdict    condition
========== ===================================================================================
missing    no frame of slot ``k`` was completed
crc        the frame completed, and the trailer CRC differs from the CRC of the received words
id         the CRC is good, and the crossing ID, orbit ID or link ID differs from the expected
           values (link ID = link number)
good       otherwise
========== ===================================================================================

Link states
-----------

Every link has a state: ``DOWN``, ``HUNTING``, ``QUALIFYING`` or ``ACTIVE``.

* On any clock with ``link_up_i`` low the link is ``DOWN``, the verdict clock included. When
  ``link_up_i`` is high a ``DOWN`` link moves to ``HUNTING``.
* At each verdict a ``HUNTING`` link with a good frame starts qualifying with a count of one, and
  any link in ``QUALIFYING`` adds one per good frame and goes back to ``HUNTING`` on any other
  verdict. When the count reaches ``LINK_QUAL.QUAL_COUNT`` (0 is taken as 1) the link is
  ``ACTIVE`` from the next slot on.
* An ``ACTIVE`` link counts consecutive verdicts that are not good. When the count reaches
  ``LINK_QUAL.ERR_LIMIT`` (0 is taken as 1) the link goes back to ``HUNTING`` and its lock-lost
  counter increments. A good verdict clears the count. A resynchronization also sends the link
  back to ``HUNTING`` but is not a lock loss.

The verdict of slot ``k`` changes the state on the verdict clock ``W(k)`` itself, and
``LINK_STATE`` and the end of a resynchronization see the new state from that clock. The
verdict takes ``QUAL_COUNT`` and ``ERR_LIMIT`` from the bank of slot ``k``'s epoch. A link that was
``DOWN`` on the clock before ``W(k)`` ignores the verdict and only moves to ``HUNTING`` when
``link_up_i`` is high. Its frame of slot ``k`` does not start a qualification. When a
resynchronization is performed on a verdict clock, the verdict is applied first and the
resynchronization then sends a ``QUALIFYING`` or ``ACTIVE`` link back to ``HUNTING``. For
example, an ``ACTIVE`` link that reaches the error limit on that clock still counts a lock loss.

The state machine runs for masked links too, so unmasking a link does not need a new
qualification.

Data delivery and link error bits
---------------------------------

The payload of slot ``k`` from link ``l`` is delivered to the event only when the link is not
masked (``LINK_MASK`` bit ``l`` clear), is ``ACTIVE`` at the verdict of slot ``k`` and the
verdict is good. Otherwise every word of the link is a null word for that event. A link is
``ACTIVE`` at the verdict when it was ``ACTIVE`` on the clock before ``W(k)`` and ``link_up_i``
is high on ``W(k)``. A link with ``link_up_i`` low on ``W(k)`` is ``DOWN`` for that verdict.
Nothing of it is delivered, and an unmasked link gets its missing bit. The link's error bits for
the event are set as follows.

======================================== ==========================================================
link situation at the verdict of slot k  error word bits for the event
======================================== ==========================================================
masked                                   none
not ACTIVE (DOWN, HUNTING, QUALIFYING)    missing
ACTIVE, verdict missing                  missing
ACTIVE, verdict crc                      crc
ACTIVE, verdict id                       id
ACTIVE, verdict good                     none
======================================== ==========================================================

A link that recovers is ``ACTIVE`` again after ``QUAL_COUNT`` good frames, well within one
orbit.

The lane of a masked link still checks its frames for the state machine, but stores none of their
words. The mask that applies to a frame is the one in the bank of its slot's epoch. Every other
lane stores each payload word as it arrives, so its event buffer also holds the words of frames
that are later abandoned or get a crc or id verdict. Only delivered payload is read for an event.

Object formats
==============

Every payload word holds one object. Bit 63 is the valid bit, and a word with bit 63 low is a null
word whatever its other bits. pT and ET are unsigned in units of 0.25 GeV. Eta and phi are signed
in units of pi/720, phi nominally from -720 to 719. z0 is signed in units of 0.05 cm. d0, the
transverse impact parameter of a track, is signed in units of 0.01 cm, from -1024 to 1023.

============ ======== =================================================================
kind         bits     fields
============ ======== =================================================================
track        63       valid
             62:47    pT
             46:36    eta
             35:25    phi
             24:15    z0
             14       charge (1 = positive)
             13:11    quality
             10:0     d0
hadronic, EM 63       valid
             62:47    ET
             46:36    eta
             35:25    phi
             24:0     reserved
muon         63       valid
             62:47    pT
             46:36    eta
             35:25    phi
             24       charge
             23:20    quality
             19:0     reserved
============ ======== =================================================================

The input position of an object is its payload word index (row, 0 to 61) and link number. Input
positions are ordered by row first and link second. This order is the same in every region, and
every tie below that is not otherwise stated is broken by it, lower position first.

Event processing
================

Rows
----

An event's 62 rows are processed in order. Row ``i`` holds payload word ``i`` of every link, with
undelivered links and words lost to an uncorrectable memory error replaced by null words. Null
words take no part in any of the processing below.

Displaced tracks
----------------

Every track is either displaced or prompt. The magnitude of its d0 is saturated to 10 bits
(``m = 1023`` for ``d0 = -1024`` and ``m = |d0|`` otherwise), so -1024, -1023 and 1023 all have
magnitude 1023. A track is displaced when ``m > DISP_D0`` and prompt otherwise, with ``DISP_D0``
taken from the configuration bank of the event's epoch like every other setting of the event. For
example, with ``DISP_D0 = 10`` a track with d0 11 or -11 is displaced and one with d0 10 or -10 is
prompt.

At its reset value of 1023, ``DISP_D0`` makes every track prompt, so no output then depends on
the d0 of any track.

The displaced flag of a track changes the z cut and the neighbours of the pile-up weighting
(Pile-up weighting), bit 1 of the candidate word (Candidate word) and the displaced count of the
jets (Jets), and nothing else. The vertex and the linking do not look at it, so a displaced track
enters the vertex histogram under the same cuts as any other track and links like any other
track. The flag takes no part in any sort key, tie, distance or cone test. A displaced charged
hadron, for example, is a tau prong like any other.

Regions
-------

Phi values outside -720 to 719 are first wrapped once by adding or subtracting 1440. Every
region has a core area and an extended area, which is the core area grown by the halo of 92 units
on every side, with phi wrapping at plus and minus pi.

=============== ===================================== ===================================
region row      core eta                              extended eta
=============== ===================================== ===================================
small build     all eta                               all eta
large, row 0    eta < -115                            eta < -23
large, row 1    -115 <= eta < 115                     -207 <= eta < 207
large, row 2    eta >= 115                            eta >= 23
=============== ===================================== ===================================

Phi sector ``p`` (0, 1, 2) is centred on ``-480``, ``0`` and ``480``. With
``d = wrap(phi - centre)`` in -720 to 719, an object is in the core of the sector when
``-240 <= d < 240`` and in its extended area when ``-332 <= d < 332``. The region index is
``3 x row + p``. Every object lies in exactly one core area.

Region stores
-------------

Each region keeps, per event, at most 32 tracks, 24 hadronic clusters, 12 EM clusters and 4 muons
(its capacity per kind). Every object is sent to every region whose extended area contains it,
as a core copy to its core region and as a halo copy to the others (up to four copies in all).
The copies of one kind reaching one region are handled one at a time in input position order,
with counts ``nc`` (core copies stored) and ``nh`` (halo copies stored), both starting at 0, and
capacity ``C``:

* a core copy with ``nc + nh < C`` is stored in slot ``nc`` and ``nc`` increments,
* a core copy with ``nc + nh = C`` and ``nh > 0`` evicts the halo copy in slot ``C - nh`` (the
  newest one), takes its slot, and ``nc`` increments while ``nh`` decrements; the eviction counts
  as a halo drop,
* a core copy with ``nc = C`` is dropped and counts as a core truncation,
* a halo copy with ``nc + nh < C`` is stored in slot ``C - 1 - nh`` and ``nh`` increments,
* a halo copy with ``nc + nh = C`` is dropped and counts as a halo drop.

Core truncations and halo drops are counted per region and kind, and either one sets the region's
overflow bit in the error word. So every input object is a stored core copy in exactly one region
or a counted core truncation. Only stored objects take part in the processing below, and only
core copies produce candidates. Halo copies take part in linking and as pile-up neighbours.

Distances
---------

Between two objects ``a`` and ``b``, ``deta = eta_a - eta_b`` and ``dphi = wrap(phi_a -
phi_b)`` into -720 to 719, both using the wrapped phi values, and ``dr2 = deta^2 + dphi^2``.

Vertex
------

The vertex is found from all delivered tracks of the event, before regionization, so that every
track counts once. A track is accepted when its quality is at least ``VTX_CUT.QUAL_MIN`` and its
pT is at least ``VTX_CUT.PT_MIN``. Its weight is ``w = min(pT, VTX_SAT)``.

1. The histogram has 128 bins, bin ``b = (z0 + 512) >> 3``. Per bin, ``H[b]`` is the sum of ``w``
   and ``Z[b]`` the sum of ``w x z0`` over accepted tracks.
2. For each centre ``b`` from 1 to 126 the window sum is ``H[b-1] + H[b] + H[b+1]``. The winning
   centre is the one with the largest window sum, the lowest ``b`` on a tie.
3. When the largest window sum is zero, the vertex is invalid. Otherwise ``SW`` and ``SZ`` are the
   sums of ``H`` and ``Z`` over the three winning bins. The vertex z is ``floor(SZ / SW)``
   (rounded towards minus infinity) and the fraction flag is set when ``SZ`` is not a multiple of
   ``SW``.

Track and calorimeter linking
-----------------------------

The link limits are ``Lh``, ``Le`` and ``Lm``, each the smaller of its ``LINK_LIMIT`` field and
30. The clamp to 30, a third of the halo, keeps every decision about a core cluster inside the
extended region: the decision can depend on a chain of three links (cluster, track, EM cluster or
muon, competing track), and three times 30 is within the halo of 92.

In each region, and over every stored object, core or halo:

1. Each track links to the hadronic cluster with the smallest ``dr2`` among those with
   ``dr2 <= Lh^2``, ties broken by input position, or to none.
2. Each muon is assigned to the track with the smallest ``dr2`` among tracks with
   ``dr2 <= Lm^2``, ties broken by input position, or to none. Each EM cluster is assigned to a
   track in the same way with ``Le``.
3. A track with a muon assigned is a muon. Otherwise a track with an EM cluster assigned is an
   electron. Otherwise it is a charged hadron.
4. An electron absorbs the closest EM cluster assigned to it (smallest ``dr2``, then input
   position). Every other EM cluster, including those assigned to a muon and those assigned to
   no track, is a photon.
5. For each hadronic cluster, ``S`` is the sum of pT over the charged hadrons linked to it (22 bits
   signed), and the residual is ``R = ET - S``. With the resolution index
   ``j = min(S >> 6, 63)``, the cluster makes a neutral hadron of pT ``R`` when
   ``R > RES_THR[j]``, and no neutral otherwise, negative residuals included. Its charged share is
   ``ET`` minus the neutral pT, so charged share plus neutral pT equals ``ET`` exactly. The
   charged hadrons in ``S`` include halo copies and tracks that the z cut of the pile-up
   weighting removes later.

Candidates of a region
----------------------

A region's candidates come from its core copies only, and each has a candidate index used for
ties: a charged candidate (charged hadron, electron or muon) from the track in store slot ``s``
has index ``s``, a neutral hadron from hadronic slot ``h`` has index ``32 + h`` and a photon from
EM slot ``g`` has index ``56 + g``. Neutral hadrons and photons are the neutral candidates. A
charged candidate carries the track's pT, eta, phi, z0 and charge. An electron's pT is its track
pT. A neutral hadron carries the residual as pT and the cluster's position, and a photon the EM
cluster's ET and position. The position of every candidate is the input eta and the wrapped phi
of its object. For example, a track sent with phi 900 gives a candidate with phi -540.

Pile-up weighting
-----------------

A track is kept when the vertex is valid and ``z + f - zcut <= z0 <= z + zcut``, where ``z`` is
the vertex z, ``f`` its fraction flag, and ``zcut`` is ``PU_ZCUT`` for a prompt track and
``DISP_ZCUT`` for a displaced track. This is exactly ``|z0 - zv| <= zcut`` for the true mean
``zv``. Charged candidates whose track is not kept are removed, so with an invalid vertex every
charged candidate is removed, displaced or not. Kept charged candidates have weight 256 (1.0) and
their pT unchanged.

For example, with vertex z 40, the fraction flag set, ``PU_ZCUT`` 20 and ``DISP_ZCUT`` 200, a
prompt track is kept for z0 from 21 to 60 and a displaced track for z0 from -159 to 240. A
displaced track at z0 239 is kept and one at 241 is removed, while a prompt track at 61 is
removed.

When the vertex is invalid, every neutral candidate gets weight 256. Otherwise each neutral
candidate ``n`` gets its weight from the following steps, which are exact integer arithmetic.

1. Neighbours are the kept prompt tracks ``j`` of the region (core and halo, electron and muon
   tracks included) with ``|deta| <= 91``, ``|dphi| <= 91`` and ``dr2 <= 8403``, which is
   ``dR < 0.4``. A displaced track is never a neighbour, even when it is kept.
2. For each neighbour, ``p = min(pT_j, 4095)`` and ``P2 = p^2``. A neighbour with ``p = 0`` adds
   nothing. Otherwise let ``c`` be the bit length of ``P2`` (1 to 24). The mantissa
   ``R = ((P2 << 14) + 2^c) >> (c + 1)`` is ``P2 x 2^(13 - c)`` rounded half up, 4096 to 8191 (no
   square rounds up to 8192). With ``d = max(dr2, 16)`` and ``b`` the bit length of ``d`` (5 to
   14), the mantissa of ``d`` is ``M = d << (14 - b)``, 8192 to 16382. With ``i = M[12:7]`` and
   ``g = M[6:0]``, the inverse is ``V = T[i] - ((K[i] x g) >> 7)``, 8193 to 16383, and the term is
   ``((R x V) >> 10) << (c - b + 15)``.
3. ``S`` is the sum of the terms over all neighbours (57 bits, units of 2^-31). When ``S = 0`` the
   weight is 0.
4. Let ``e`` be the bit position of the leading one of ``S`` and ``x`` the 16 bits below it
   (padded with zeros on the right when ``e < 16``). With ``i = x[15:8]`` and ``g = x[7:0]``,
   ``A = (e - 31) x 45426 + G[i] + (((G[i+1] - G[i]) x g) >> 8)``. ``A`` is alpha, the natural
   log of the sum of ``P2 / d``, in units of 2^-16.
5. The eta bin of the neutral is ``min(|eta| >> 7, 7)``. With its median ``PU_MEDIAN`` (signed,
   units of 2^-16) and inverse RMS ``PU_INVRMS`` (unsigned, units of 2^-14), the deviation is
   ``D = A - median``. When ``D <= 0`` the weight is 0.
6. Otherwise ``t = D x invrms`` (units of 2^-30), ``ti = t >> 24`` and ``tf = (t >> 16) & 255``.
   When ``ti >= 256`` the weight is 256. Otherwise
   ``q = E[ti] + (((E[ti+1] - E[ti]) x tf) >> 8)`` and the weight is ``(q + 128) >> 8``.

The right shifts of negative differences in steps 4 and 6 cannot occur, because the tables are
monotonic. The constant tables are:

====== ========= ====================================================================
table  entries   value
====== ========= ====================================================================
T, K   0 to 63   ``T[i] = floor(2^27 / N - C / 2)`` and ``K[i] = 2^27 / N - 2^27 / (N + 128)``
                 rounded to nearest, with ``N = 8192 + 128 i`` and
                 ``C = 2^27 x (N^(-1/2) - (N + 128)^(-1/2))^2``, the largest error of the chord
                 of ``2^27 / M`` over the segment
G      0 to 256  ``ln(1 + i / 256) x 2^16``, rounded to nearest
E      0 to 256  ``erf(i / 64 / sqrt(2)) x 2^16``, rounded to nearest
====== ========= ====================================================================

No entry of K, G or E lies within 10^-6 of a rounding tie and no entry of T within 10^-6 of an
integer, so any double-precision evaluation of the formulas gives the same tables. The term is
within 3 x 10^-4 of ``P2 / d x 2^31``, relative.

A neutral's weighted pT is ``(pT x weight) >> 8``. A neutral whose weighted pT is zero or below
``NEUTRAL_PT_MIN`` is removed, also when the vertex is invalid. The candidate keeps its weight in
the weight field.

The weight is the chi-square probability ``erf(t / sqrt(2))`` of the signed deviation
``t = (alpha - median) / RMS``, taken as zero for ``t <= 0``. The table is indexed by ``t``
rather than by ``t^2`` because the slope in ``t^2`` is infinite at zero. For ``1/RMS`` within its
register range the weight is within 1/256 of a double-precision evaluation of
``erf(t / sqrt(2))`` with ``alpha = ln(sum of P2 / d)``.

Region sort
-----------

A region's surviving candidates (up to 32 charged and 36 neutral) are ordered by pT, highest
first, ties broken by candidate index, lowest first. The first 32 are the region's ranks 0 to 31.

Global sort
-----------

All regions' ranked candidates are ordered by pT, highest first, then by region index, then by
rank, and the first 128 are the event's output ranks 0 to 127. When fewer than 128 candidates
exist, the remaining ranks are null words.

Output frames
=============

Each of the three output links sends 66 words per event on consecutive clocks, word 0 at
``W(k) - 1 + L``, so the three links always carry the same event on the same clocks.
``out_ctrl_o`` is high on words 0 and 65. Between events, and before the first event after
reset, ``out_valid_o`` and ``out_ctrl_o`` are low and ``out_data_o`` is zero. Links 0 and 1
carry the candidates as below, and link 2, the objects link, carries the event objects (Event
objects).

====== ====================== ===============================================================
word   link 0                 link 1
====== ====================== ===============================================================
0      vertex word            error word
1..64  ranks 0, 2, .. 126     ranks 1, 3, .. 127
65     trailer                trailer
====== ====================== ===============================================================

Candidate word
--------------

====== ========= ==================================================================
bits   field     value
====== ========= ==================================================================
63     valid     1 for a candidate, the whole word is zero for a null
62:47  pT        weighted pT (charged: track pT)
46:36  eta
35:25  phi
24:22  id        1 charged hadron, 2 electron, 3 muon, 4 neutral hadron, 5 photon
21:12  z0        track z0 for charged candidates, 0 for neutrals
11:3   weight    256 for charged candidates
2      charge    track charge for charged candidates, 0 for neutrals
1      displaced 1 for a charged candidate whose track is displaced, 0 for neutrals
0      reserved  0
====== ========= ==================================================================

Vertex word
-----------

====== ========= ==================================================================
bits   field     value
====== ========= ==================================================================
63     valid     vertex valid; the whole word is zero for an invalid vertex
62:53  z         vertex z, signed, 0.05 cm
52     frac      fraction flag
51:28  reserved  0
27:0   sum pT    ``SW``, the window's sum of track weights
====== ========= ==================================================================

Error word
----------

The error word has the same layout in both builds. Bits for links or regions that the build does
not have are zero.

====== ============ ==========================================================================
bits   field        set when
====== ============ ==========================================================================
15:0   crc          per link: verdict crc on an active link
31:16  id           per link: verdict id on an active link
47:32  missing      per link: verdict missing on an active link, or link not active
56:48  overflow     per region: any core truncation or halo drop in the event
57     ecc          an uncorrectable error in an event buffer or a candidate buffer dropped
                    data of this event
58     resync       the slot started during a resynchronization, which lasts from the clock
                    it is performed until no unmasked link of the build (by the mask of the
                    bank in force on that clock) with ``link_up_i`` high is ``HUNTING`` or
                    ``QUALIFYING``
59     skipped      a slot was skipped just before this event
60     bc0          a bc0 error was detected after the previous scheduled slot start, up to
                    and including the clock of this event's slot start
63:61  reserved     0
====== ============ ==========================================================================

The resync bit of a slot is taken after every change of the link states on its start clock,
whether from ``link_up_i``, a verdict or the resynchronization itself. A resynchronization can
therefore end on the clock on which it is performed, when every link is masked or has
``link_up_i`` low, and a slot starting on that clock then has the bit clear.

Every event, errored or not, is bit-exact with the rules above.

Trailer
-------

====== ============ ==========================================================================
bits   field        value
====== ============ ==========================================================================
63:32  crc          CRC-32 (as for input frames) over words 0 to 64 of this link
31     epoch        configuration epoch of the event
30     late error   an uncorrectable error in this link's output buffer; the word read with the
                    error was sent as a null word
29:20  slot         slot index ``k``
19:8   crossing     expected crossing ID of the slot
7:0    orbit        low 8 bits of the expected orbit ID
====== ============ ==========================================================================

Event objects
=============

The event objects are computed from the event's 128 output ranks alone, in rank order, and from
the configuration bank of the event's epoch. A receiver can therefore recompute them from links
0 and 1. The ranks are taken before the output buffer, so a rank that the output buffer later
loses to a double-bit error still counts here, and the objects trailer then carries that link's
late error bit. A null rank (no candidate, or a region candidate lost to a double-bit error)
adds nothing and ends nothing. Objects are computed for every event, errored or not.

In this section a candidate is a valid output rank with pT ``p``, eta ``eta`` and phi ``phi``
(its candidate word fields). Ranks are taken from 0 to 127.

Missing transverse energy
-------------------------

Cosine and sine come from the quarter-wave table ``Q[i] = round(65536 x sin(i x pi / 720))`` for
``i`` from 0 to 360, so ``Q[0] = 0`` and ``Q[360] = 65536``. With ``u = phi mod 1440`` (0 to
1439), the quadrant ``q = floor(u / 360)`` and ``r = u - 360 q``:

=== ============== ==============
q   C (cosine)     S (sine)
=== ============== ==============
0   ``Q[360-r]``   ``Q[r]``
1   ``-Q[r]``      ``Q[360-r]``
2   ``-Q[360-r]``  ``-Q[r]``
3   ``Q[r]``       ``-Q[360-r]``
=== ============== ==============

For example phi 360 gives ``C = 0`` and ``S = 65536``, and phi -1 gives ``C = 65536`` and
``S = -Q[1] = -286``.

1. The sums over all candidates are ``SX = sum(p x C)`` and ``SY = sum(p x S)`` (exact, 41 bits
   signed, units of 2^-16 x 0.25 GeV) and the scalar sum ``SS = sum(p)``.
2. ``x = (-SX) >> 8`` and ``y = (-SY) >> 8``, arithmetic shifts (rounded towards minus
   infinity). When ``x = 0`` and ``y = 0`` the missing transverse energy is 0 and its direction
   is 0, and the steps below are not taken.
3. Pre-rotation: when ``x < 0``, ``x`` and ``y`` are negated and the angle offset is
   ``a = 720``, otherwise ``a = 0``. Now ``x >= 0``.
4. Sixteen CORDIC iterations in vectoring mode, ``i`` from 0 to 15, starting with ``z = 0``:
   when ``y >= 0``, ``x' = x + (y >> i)``, ``y' = y - (x >> i)`` and ``z' = z + A[i]``,
   otherwise ``x' = x - (y >> i)``, ``y' = y + (x >> i)`` and ``z' = z - A[i]``. The shifts are
   arithmetic, and all three updates use the values before the iteration. ``y = 0`` counts as
   positive. ``A[i] = round(atan(2^-i) x 2^16 x 720 / pi)`` is 11796480, 6963869, 3679517,
   1867780, 937515, 469214, 234664, 117339, 58671, 29335, 14668, 7334, 3667, 1833, 917 and 458.
   After the last iteration ``x`` is below 2^34 and ``|z|`` below 2^26.
5. Magnitude: when ``x >= 2^25`` the missing transverse energy is 65535. Otherwise it is
   ``min((x x 39797 + 2^23) >> 24, 65535)``, where 39797 is the CORDIC gain correction
   ``round(2^16 x prod(1 / sqrt(1 + 2^-2i)))`` over the 16 iterations.
6. Direction: ``((z + 2^15) >> 16) + a``, wrapped into -720 to 719 by adding or subtracting
   1440.

The scalar sum is sent as ``min(SS, 1048575)``. The missing transverse energy is within
2 units (0.5 GeV) plus ``SS / 65536`` of the length of the double-precision vector sum of
``-p (cos(phi x pi / 720), sin(phi x pi / 720))``, and wherever that length is at least 32
units (8 GeV) and at least ``SS / 64``, its direction is within one phi unit of the vector's
angle. The term in ``SS`` is the table's rounding, which adds up over the candidates.

Jets
----

The candidates are taken in rank order in one pass. A candidate is in the cone of a seed when
``|deta| <= 91``, ``|dphi| <= 91`` and ``dr2 <= 8403`` (Distances, with the candidate as ``a``
and the seed as ``b``), which is ``dR < 0.4``. Each candidate is handled as follows:

1. It joins the first jet, in order of creation, whose seed has it in its cone.
2. Otherwise, when ``p >= JET_SEED_PT`` and fewer than 16 jets exist, it creates a new jet, is
   its seed and joins it.
3. Otherwise it is unclustered. When ``p >= JET_SEED_PT`` (16 jets exist and none has it in its
   cone) the event's jet overflow flag is set.

A jet's axis is the eta and phi of its seed, its pT the sum of its constituents' pT saturated at
65535, and its count the number of its constituents (1 to 128). Because the ranks come in
descending pT with a total order, the pass gives the jets of the iterative algorithm, which takes
the highest remaining candidate as a seed, claims every remaining candidate in its cone and
repeats, up to the jet limit. Note that a candidate can lie in two cones, and then belongs to the
older jet only.

A jet's displaced count is the number of its constituents, out of those in its count, whose
candidate word has the displaced bit (bit 1) set, saturated at 15. For example, a jet of 20
constituents of which 17 are displaced has count 20 and displaced count 15.

The jets sent are those with pT at least ``JET_PT_MIN``, ordered by pT, highest first, ties
broken by creation order, earliest first. ``HT`` is the sum of the pT of the jets sent.

Hadronic taus
-------------

Every jet is a tau candidate, whether it is sent or not. The signal cone of a jet holds those of
its constituents whose ``dr2`` to the jet's seed (Distances, with the constituent as ``a`` and the
seed as ``b``) is at most ``D = min(TAU_SIGNAL_DR2, 8403)``. The seed is always in it. A
candidate counts only for the jet it joined, even when it lies in the signal cone of another
jet. While the pass runs, each jet sums over the constituents in its signal cone:

* ``N``, the number of charged hadrons (id 1), counted up to 4, where 4 means more than 3;
* ``Q``, the sum of their charges, +1 for charge bit 1 and -1 for charge bit 0 (only its value
  while ``N`` is at most 3 matters below);
* ``PC``, the sum of their pT, and ``PG``, the sum of the pT of the photons (id 5), each
  saturated at 65535;
* ``E``, set when an electron (id 2) or a muon (id 3) is in the signal cone.

Neutral hadrons (id 4) add to none of these. From the sums and the jet's pT ``PJ``:

1. The tau pT is ``PT = min(PC + PG, 65535)`` and the isolation ``I = PJ - PT``, which is never
   negative, because the jet's pT sums every constituent with the same saturation.
2. The jet is a tau when ``N`` is 1 or 3, ``Q`` is +1 or -1, ``E`` is clear and
   ``PT >= TAU_PT_MIN``. Its charge is positive when ``Q = +1``.
3. Its decay mode is 2 (three prongs) when ``N = 3``. With ``N = 1`` it is 1 (one prong with a
   neutral pion) when ``PG >= TAU_PI0_PT`` and 0 (one prong) otherwise.
4. Its isolation bit is set when ``256 x I <= TAU_ISO x PT``, so ``TAU_ISO`` is the largest
   isolation to tau pT ratio in units of 1/256.

The axis of a tau is its jet's seed. Up to 8 taus are sent, ordered by tau pT, highest first, ties
broken by jet creation order, earliest first. When more than 8 jets are taus, the event's tau
overflow flag is set and the taus after the eighth are not sent. For example, with the reset
values a jet of pT 140 whose signal cone holds a charged hadron of pT 60 and charge bit 0 and two
photons of pT 20 and 16 is a tau of pT 96, isolation 44, decay mode 1 and negative charge, and its
isolation bit is clear, because ``256 x 44 = 11264`` is more than ``64 x 96 = 6144``.

Objects frame
-------------

Link 2 sends word 0, word 1, jets in words 2 to 17, taus in words 18 to 25, null words 26 to 64
and the trailer in word 65. Word 0 and the trailer have ``out_ctrl_o`` high. Unused jet and tau
words are null (zero).

====== ============ ==========================================================================
word   bits         field
====== ============ ==========================================================================
0      63:48        missing transverse energy, 0.25 GeV, 0 to 65535
       47:37        its direction, signed, pi/720, -720 to 719
       36:20        reserved, 0
       19:0         scalar sum ``min(SS, 1048575)``, 0.25 GeV
1      63:44        ``HT``, 0.25 GeV
       43:39        number of jets sent, 0 to 16
       38:35        number of taus sent, 0 to 8
       34           jet overflow flag
       33           tau overflow flag
       32:0         reserved, 0
2..17  63           valid, 1 for a jet, the whole word is zero for an unused word
       62:47        jet pT, 0.25 GeV
       46:36        eta of the seed
       35:25        phi of the seed
       24:17        constituent count, 1 to 128
       16:13        displaced count, 0 to 15
       12:0         reserved, 0
18..25 63           valid, 1 for a tau, the whole word is zero for an unused word
       62:47        tau pT ``PT``, 0.25 GeV
       46:36        eta of the jet's seed
       35:25        phi of the jet's seed
       24:23        decay mode, 0 one prong, 1 one prong with a neutral pion, 2 three prongs
       22           charge, 1 positive
       21           isolation bit
       20:5         isolation ``I``, 0.25 GeV
       4:0          reserved, 0
65     63:32        CRC-32 (as for input frames) over words 0 to 64 of link 2
       31           epoch
       30           late error of link 0 in this event
       29           late error of link 1 in this event
       28:19        slot index ``k``
       18:7         expected crossing ID of the slot
       6:0          low 7 bits of the expected orbit ID
====== ============ ==========================================================================

Word ``2 + j`` holds the jet of sort position ``j`` and word ``18 + t`` the tau of sort position
``t``. The late error bits repeat bit 30 of the trailers of links 0 and 1, which leave on the same
clock. The jet and tau overflow flags do not set any bit of the error word, which is fixed before
the objects are. They are counted in ``JET_OVERFLOW`` and ``TAU_OVERFLOW``.

Memory protection
=================

The link event buffers, the region candidate buffers and the output buffer hold (72,64) SECDED
words. A single-bit error is corrected on every read and counted. A double-bit error found when an
event's data is read drops the word. An input object becomes a null word and a region candidate
is lost, and either one sets the ``ecc`` bit. An output buffer word is sent as a null word with
the trailer's late error bit set.

The event buffers are read for an event only on delivered links. A double-bit error there drops
the word, sets the ``ecc`` bit and counts the event once in ``EB_UNCORRECTABLE`` also when the
word was a null word, because the block cannot tell what it held. A double-bit error in the
buffer of a link that is not delivered has no effect on the event or on any counter. An output
buffer error leaves the ``ecc`` bit clear and shows only in the trailer of its link, because the
error word is fixed before the output buffer is read.

Every rank of every region is read for every event, so a double-bit error in any of them sets
the ``ecc`` bit, even in a word that would not reach the output. A region word lost this way
still takes part in the global sort, because its stored pT cannot be
trusted. It is sorted with the sort pT of the word above it in its region's ranks, 65535 for rank
0, and with its own region index and rank as usual. It is sorted as a null word when the word
above it is sorted as a null word (no candidate). When it is placed within the first 128, its
output rank holds a null word. For example, when rank 0 of region 2 is lost and region 1's best candidate has
pT 186, output rank 0 is the null word and the candidate of pT 186 moves to rank 1.

Each buffer has a background scrubber that reads locations in otherwise idle read cycles and
writes back the corrected word, but only when the location was not written on the clock of the
scrub read or since. A live write always wins over a scrub write-back.

The scrubber reads every location of its buffer at least once every 128 slots. It never writes
back or counts a word with a double-bit error. A word that holds a single-bit error adds exactly
one to its buffer's ``CORRECTED`` counter, at the first read that corrects it, live or scrub,
however often it is read before it is written again. Two corrections found on the same clock
count two. A word counts only once it has been written after the last core reset, so the random
contents at power-up are never counted.

A read of a word on the clock on which that word is written returns undefined data, because the RAM
macros do not define it, so such a read must never count. The scrubber therefore does not read a
word on a clock on which it is written, by a live write or by its own write-back, and reads it on
its next idle read cycle instead. The schedule keeps every live read of the buffers off the clocks
on which its word is written.

In the event buffers only the words of delivered frames count. A link's buffer has one half for
each sequence parity of the slots. A half holds a delivered frame from the verdict at ``W(k)`` that
delivers the link's payload of a slot ``k`` of its parity. It stops holding one on any of these
clocks:

* the clock a header arrives in the window of a later slot of that parity, whether or not its
  frame completes,
* the verdict ``W(k)`` of a later slot of that parity for which the link is masked,
* a core reset.

A single-bit error in an event buffer counts only when the read that finds it is on a clock where
its half holds a delivered frame. A word that the lane is still writing on that clock is not yet
part of the frame. So the words of abandoned frames, of frames with a crc or id verdict, of frames
received while the link is not ``ACTIVE`` and of masked links never count, by the release or by
the scrubber, although the scrubber still corrects them. A masked link's buffer keeps the words of
its last delivered frames, and they stop counting at the first masked verdict of their parity.
A word of a delivered frame goes on counting while its link sends no header in the windows of
that parity and is not masked, for example while the link is down. The scrubber then counts an
error in it once, unless a header of that parity arrives first.

For example, when link 3 is masked from slot ``k`` on and a bit of row 5 of the frame it delivered
in slot ``k - 2`` flips on clock ``W(k)``, the scrubber corrects the word within 128 slots and
``EB_CORRECTED`` does not change. The same flip counts one when link 3 is not masked but is down
from slot ``k`` on, as long as it stays down until the scrubber has read the word.

Registers
=========

The APB3 slave is 32 bits wide. Registers below offset 0x400 live in the APB domain and answer
without wait states, except a ``CTRL`` write that sets ``COMMIT``, ``RESYNC`` or ``CLEAR``, which
is held until the core has taken its requests. Registers at 0x400 and above live in the core and
are read through a request and acknowledge handshake, with wait states. Outside the reset windows
(Clocks and resets), a read at 0x400 and above completes within 9 ``pclk_i`` cycles plus 12 core
clocks of its setup phase. An access to an unmapped address, a write to a read-only register and
a write to a shadow register while ``STATUS.COMMIT_PENDING`` is set complete with ``PSLVERR`` high
and have no effect. Reads of unmapped addresses return zero. Unused bits read as zero.

APB-domain registers
--------------------

========= ================ ====== ============= ==============================================
offset    name             access reset         fields
========= ================ ====== ============= ==============================================
0x000     ID               RO     0x42504601    block identifier
0x004     BUILD            RO     per build     [7:0] links, [15:8] regions
0x008     CTRL             W1P    0             [0] COMMIT, [1] RESYNC, [2] CLEAR
0x00C     STATUS           mixed  0             [0] COMMIT_PENDING (RO), [1] ABORT_CORE (W1C),
                                                [2] CONFIG_LOST (RO)
0x010     LINK_MASK        RW     0             [15:0] one bit per link, 1 masks the link
0x014     TIMING           RW     0             [6:0] FRAME_OFFSET, [27:16] BX_OFFSET
0x018     LINK_QUAL        RW     0x0404        [7:0] QUAL_COUNT, [15:8] ERR_LIMIT
0x01C     VTX_CUT          RW     0x00080001    [2:0] QUAL_MIN, [31:16] PT_MIN
0x020     VTX_SAT          RW     400           [15:0] pT saturation of vertex weights
0x024     LINK_LIMIT       RW     0x14141E      [7:0] HAD, [15:8] EM, [23:16] MU
0x028     PU_ZCUT          RW     20            [9:0] z0 cut of prompt tracks, 0.05 cm
0x02C     NEUTRAL_PT_MIN   RW     4             [15:0]
0x030     DISP_D0          RW     1023          [9:0] threshold on the saturated ``|d0|``,
                                                0.01 cm
0x034     DISP_ZCUT        RW     200           [9:0] z0 cut of displaced tracks, 0.05 cm
0x040+4i  PU_MEDIAN[i]     RW     0x040000      [23:0] signed, 2^-16 units, i = 0 to 7
0x060+4i  PU_INVRMS[i]     RW     0x2000        [15:0] unsigned, 2^-14 units, i = 0 to 7
0x080     JET_SEED_PT      RW     8             [15:0] jet seed threshold, 0.25 GeV
0x084     JET_PT_MIN       RW     60            [15:0] pT of the jets sent, 0.25 GeV
0x088     TAU_SIGNAL_DR2   RW     525           [15:0] tau signal cone, values above 8403
                                                act as 8403
0x08C     TAU_PT_MIN       RW     80            [15:0] tau pT of a tau, 0.25 GeV
0x090     TAU_PI0_PT       RW     10            [15:0] photon pT of a neutral pion, 0.25 GeV
0x094     TAU_ISO          RW     64            [15:0] isolation to tau pT ratio, 1/256
0x100+4i  RES_THR[i]       RW     16            [15:0], i = 0 to 63
========= ================ ====== ============= ==============================================

``CTRL`` reads as zero. Writing 1 to ``COMMIT`` locks the shadow registers (``LINK_MASK`` to
``RES_THR``) and sets ``COMMIT_PENDING`` until the core has copied them into its inactive
configuration bank. ``RESYNC`` requests a resynchronization. ``CLEAR`` clears every counter.
A write that sets ``COMMIT``, ``RESYNC`` or ``CLEAR`` is held with wait states until the core has
taken each of those requests. So when the write completes, ``RESYNC`` and ``CLEAR`` have acted in
the core (the resynchronization is requested and the counters are cleared), and the core has taken
the commit, which stays pending until its copy is complete. Outside the reset windows such a write
completes within 9 ``pclk_i`` cycles plus 8 core clocks of its setup phase. A write of a request
bit whose previous handshake is not yet back at zero is held until it is, so writes of one bit
back to back each act once.
Writing 1 to ``COMMIT`` while ``COMMIT_PENDING`` is set completes with ``PSLVERR``, and no bit of
that write has an effect, ``RESYNC`` and ``CLEAR`` included. The bits of one write act together.

``ABORT_CORE`` is set when a core reset aborts a commit and is cleared by writing 1 to it or by the
next completed commit.

``CONFIG_LOST`` tells software that the core has lost the configuration it held. It is set by every
core reset that starts while the APB domain is out of reset, and cleared by the next completed
commit and by an APB reset. A core reset that starts while the APB domain is in reset, as at
power-on, leaves it clear whichever of the two resets ends first. At power-on nothing has been
committed, so ``STATUS`` reads 0 however the two resets are released. A core reset that starts
less than 8 core clocks plus 4 ``pclk_i`` cycles before the APB domain leaves reset may set it or
not. Note that a core reset inside an APB reset is not flagged, even when the core held a committed
configuration before both resets.

Core-domain registers
---------------------

================ ================== ====== =========================================================
offset           name               access fields
================ ================== ====== =========================================================
0x400            CORE_STATUS        RO     [0] EPOCH, [1] RUNNING (timebase started), [2] RESYNC
                                           (resynchronization in progress), [3] ABORT_APB
0x404            LINK_STATE         RO     two bits per link (0 DOWN, 1 HUNTING, 2 QUALIFYING,
                                           3 ACTIVE), link ``l`` in bits ``2l+1:2l``, links 0 to 15
0x500+16l+4c     LINK_COUNT         RO     link ``l``: c = 0 crc, 1 id, 2 missing, 3 lock lost
0x600+32r+8k+4x  REGION_COUNT       RO     region ``r``, kind ``k`` (0 track, 1 hadronic, 2 EM,
                                           3 muon): x = 0 core truncations, 1 halo drops
0x720            EB_CORRECTED       RO     event buffer single-bit corrections
0x724            EB_UNCORRECTABLE   RO     events with a double-bit error on release
0x728            CB_CORRECTED       RO     candidate buffer single-bit corrections
0x72C            CB_UNCORRECTABLE   RO     events with a double-bit error on merge reads
0x730            OB_CORRECTED       RO     output buffer single-bit corrections
0x734            OB_UNCORRECTABLE   RO     output buffer double-bit errors on send
0x740            SKIPPED            RO     skipped slots
0x744            RESYNCS            RO     resynchronizations performed
0x748            BC0_ERRORS         RO     missing or misplaced bc0
0x74C            EVENTS             RO     events sent
0x750            JET_OVERFLOW       RO     events with the jet overflow flag set
0x754            TAU_OVERFLOW       RO     events with the tau overflow flag set
================ ================== ====== =========================================================

``ABORT_APB`` is set when an APB reset aborts a commit and is cleared by the next completed commit
and by a core reset. Counters are 32 bits, saturate at 0xFFFFFFFF and are cleared by
``CTRL.CLEAR``. A link counter increments once for every event on which the link had that error
bit (crc, id, missing) and once per transition from ``ACTIVE`` to ``HUNTING`` at the error limit
(lock lost). Region counters add the event's counts. The counts of an event, lock losses
included, land between ``W(k) + 70`` (the link and event buffer counters) and two clocks after its
trailer (``EVENTS``, ``JET_OVERFLOW`` and ``TAU_OVERFLOW``). ``SKIPPED``, ``RESYNCS`` and
``BC0_ERRORS`` land two clocks after their cause, which is the clock of the skipped slot start, of
the resynchronization or of the bc0 error.

On the small build the counters of links 6 to 15 and of regions 3 to 8 read as zero without
``PSLVERR``, and a write to one of them completes with ``PSLVERR``, as to any read-only register.
On the small build, ``LINK_MASK`` bits 6 to 15 read back as written and have no effect.

Configuration commit and epochs
-------------------------------

The core holds two configuration banks, and the epoch bit selects the active one. Every shadow
register, the link mask included, is part of a bank. Every event
carries the epoch in force at its slot start, and every stage reads the bank of its event's
epoch, so a commit during traffic never mixes two configurations in one event.

1. Software writes the shadow registers, then writes ``CTRL.COMMIT``. The shadow set is locked.
2. The core copies the shadow set into its inactive bank. It starts the copy no earlier than 640
   core clocks after the previous epoch flip, so that no event in flight still reads that bank.
3. When the copy is complete, ``COMMIT_PENDING`` clears and the shadow set is unlocked.
4. At the next orbit start, the epoch flips, and slots starting from then on use the new bank.
   The flip is on the orbit start clock itself, so a slot starting on that clock, and a
   resynchronization performed on it, already use the new bank. Otherwise the frame and crossing
   offsets of the new bank take effect at the next resynchronization.

A second commit completed before the flip overwrites the inactive bank again, and one flip
follows. Link limits above 30 are stored as written and clamped where they are used.

Outcomes of meeting requests
----------------------------

================================================ ===============================================
requests                                         outcome
================================================ ===============================================
shadow write while a commit is pending           ignored, ``PSLVERR``
counter clear and increment in one clock         the clear wins, the increment is lost
counter read and increment in one clock          the read returns either value (order is free)
commit during traffic                            each event uses exactly one bank, by its epoch
scrub write-back and a live write to one word    the live write wins, the write-back is dropped
resynchronization requests before one bc0        merged into one resynchronization
``RESYNC`` and ``COMMIT`` in one write           both take effect
APB access during the APB reset window           held with wait states until out of reset
core register read during a core reset           ``PSLVERR``, data zero
``COMMIT`` alone during a core reset             aborted, ``ABORT_CORE`` set, no ``PSLVERR``
``COMMIT`` and ``RESYNC`` during a core reset    ``PSLVERR``, neither takes effect
two ``CTRL`` writes of one bit back to back      each acts, the second is held until the
                                                 handshake of the first is back at zero
``CTRL`` request write cut by an APB reset       held, each of its requests acts once
core register read cut by an APB reset           held, completes with its register's data
================================================ ===============================================
