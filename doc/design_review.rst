=============
Design review
=============

Each case below was found by working an example through the specification, and the fix is in
the specification. The last column names the tests or runs that cover the case.

First round
===========

=== ============================================ ======== ===================================== ================================================
id  failing case                                 severity fix                                   covered by
=== ============================================ ======== ===================================== ================================================
R1  A track above its cluster's ET wrapped an    high     Signed 22-bit sums and residuals.     link_stage_directed
    unsigned residual into a huge neutral, and a          Charged share is ET minus neutral,
    sub-threshold residual lost energy.                   so share plus neutral equals ET.
R2  Halo copies arriving first pushed core       high     Core copies fill up and halo copies   regionizer_small, regionizer_large
    copies out, and a dropped halo copy was               fill down. A core copy evicts the
    counted as a truncation.                              newest halo copy. Core and halo drops
                                                          are counted apart.
R3  A weight table indexed by chi-square cannot  high     Index the table by the signed         make weights, pu_weight
    meet 1/256 near the median.                           deviation t, with interpolation.
R4  The merge started before the region sort's   medium   Every stage starts after the worst    tb_largest_last, and the tag assertions
    worst-case finish and read a stale list.              case of the stage before it.          ``StartTagMatches`` (region sorter and
                                                                                                pile-up weighting), ``CandsTag`` and
                                                                                                ``LinkedTag`` (region engine) and
                                                                                                ``HandoffTag`` (link stage), active in
                                                                                                every test that builds those units. No
                                                                                                tag assertion sits at the merge itself.
R5  An EM cluster near a muon track, or a second medium   An electron absorbs only its closest  link_stage_directed
    EM cluster on an electron, vanished.                  EM cluster. Every other one is a
                                                          photon.
R6  One region holding all top ranks needs two   high     Candidate buffers split into even and gs_small_one_region, gs_large_one_region
    reads per clock from a one-port buffer.               odd ranks, with one output bank per
                                                          link.
R7  66-word frames in 66 clocks leave no idle    high     64-word frames, two idle words per    ingress_small, tb_skew_high
    words, so bubbles turn into lasting skew.             period, skew plus bubbles at most 8.
R8  A merge node with two comparator levels in   medium   One comparator level in the loop,     ``make pnr PNR_TOP=bpf_merge_node``
    its loop misses 2.268 ns.                             bitonic stages outside it.            (+648.4 ps at WC, with the clock
                                                                                                uncertainty) and ``make synth
                                                                                                SYNTH_TOP=bpf_merge_node``. ``make
                                                                                                formal`` proves the node's function,
                                                                                                not its loop depth.
R9  A bc0 10 clocks early starts a slot 56       high     The timebase only lengthens a slot.   timebase_small (10 clocks early, the
    clocks after the last one.                            A slot that would be too short is     skip required), tb_bc0_early (5 clocks
                                                          skipped, counted and flagged.         early, the skipped bit checked against
                                                                                                the testbench's own count), tb_bc0_late
R10 A 0.25 link limit lets two regions subtract  medium   Link limits clamped in hardware (now  link_stage_directed
    one track from different clusters.                    to 30 units, see S1).
R11 An APB-only reset between commit and orbit   medium   The copy runs under a handshake, the  regs_small, regs_cross_*,
    boundary let the core flip to a reset or              flip waits for a complete copy, and   tb_commit_traffic,
    half-copied bank.                                     an APB reset aborts the copy.         tb_large_commit_traffic,
                                                                                                tb_apb_reset_commit_*,
                                                                                                tb_large_apb_reset_commit_*,
                                                                                                tb_apb_reset_held_*,
                                                                                                tb_large_apb_reset_held_*
R12 Latency measured from the actual last word   low      Latency is defined from the deadline  tb_skew_sweep, tb_skew_high, tb_link_down,
    varies with skew.                                     W(k) - 1, with L = 400.               tb_large_skew_sweep
=== ============================================ ======== ===================================== ================================================

Second round
============

=== ============================================ ======== ===================================== ================================================
id  failing case                                 severity fix                                   covered by
=== ============================================ ======== ===================================== ================================================
S1  With 46-unit limits, the decision on a core  high     Limits are clamped to 30 units, a     link_stage_directed, tb_large_clamp_chain
    cluster depends on a chain of three links             third of the halo, so the whole chain
    (cluster, track, EM cluster, competing                lies in the extended region.
    track) that can reach 138 units, beyond the
    92-unit halo, so two regions identify one
    track differently and count its energy
    twice.
S2  Equal distances were broken by the local     high     Every stored object carries its input link_stage_directed
    slot index, which differs between regions,            position (row, link), and every
    so two regions subtract one track from                linker breaks ties on it.
    different clusters.
S3  A core reset alone was undefined: a commit   medium   The core reset state is synchronized  regs_small, tb_core_reset
    or a status read could wait forever and the           into the APB domain. A waiting read
    shadow set could stay locked.                         ends with PSLVERR, a commit is
                                                          aborted and unlocked, and
                                                          CONFIG_LOST asks for a new commit.
S4  The small build's one hadronic link carries  high     The small build uses links 0 and 1    tb_load_hadronic
    62 clusters, fewer than the 72 the regions            for tracks and 2 and 3 for hadronic
    accept, and the loss is invisible.                    clusters.
S5  Rounding the vertex to 0.05 cm flips the     high     The divider gives the floor of z and  pu_weight, vertex_small
    keep decision of a track at the cut and               a fraction flag, and a track is kept
    breaks the 1/256 weight target.                       when z + f - cut <= z0 <= z + cut,
                                                          which is exact.
=== ============================================ ======== ===================================== ================================================

Later changes
=============

These cases concern the rounded pile-up term, the protected RAM and its counting rule, the orbit
number after a late bc0, the place of a lost candidate in the global sort and the window after a
core reset. The term bound (worst 2.74 x 10^-4 at p = 725, d = 253) and the margins of the T and
K tables are measured by ``make weights``.

=== ============================================ ======== ===================================== ================================================
id  failing case                                 severity fix                                   covered by
=== ============================================ ======== ===================================== ================================================
T1  A scrub read of a word rewritten before it   high     The text now says that a write        common_ecc_ram_d8_l2 and
    decides could mark the new word as counted,           between a read's address and its      common_ecc_ram_d8_l3 with random
    so the new word's error is never counted.             decision marks the read dirty, and    traffic and no directed case. The test
                                                          that a dirty read sets no quiet bit.  fails unless a live write comes within
                                                          The design already worked this way.   4 clocks of a scrub read that found an
                                                                                                error.
T2  A live read in flight behind a counting      high     The text now says that a read takes   common_ecc_ram_d8_l2 and
    scrub read, with the write-back landing               the quiet bit at its address clock    common_ecc_ram_d8_l3 with random
    between them, counts the error twice.                 and any mark made before it decides.  traffic and no directed case. The test
                                                          The design already worked this way.   fails unless a counted word is read
                                                                                                again and a write-back is made.
T3  A live write on the clock of a scrub read    high     The text now says a write on the      common_ecc_ram_d8_l2 and
    was not said to cancel the write-back, so             clock of the scrub read or later      common_ecc_ram_d8_l3, with random
    stale data could overwrite a new event.               cancels the write-back, as the        traffic and a directed case of each
                                                          design does. Since then a scrub read  same-word collision that fails if the
                                                          is not issued on the clock of a       collision is not reached
                                                          write of its word at all.
T4  Two flips of one word on different clocks    medium   The fault injection text now asks for the model's check of the flip plan,
    can meet a scrub read and become two                  both flips on one clock.              which fails any memory test that flips
    corrections.                                                                                one word on two clocks, and
                                                                                                tb_mem_double
T5  The candidate buffer flip window did not     medium   The schedule gives the sorter's last  tb_mem_double, tb_mem_banks, which flip
    follow from the schedule table.                       write, by W + 255.                    at W + 277 to W + 284. No test flips
                                                                                                between W + 256 and W + 276.
T6  "After an orbit start without a bc0" did not medium   The text names the most recent orbit  timebase_small
    say which orbit start.                                start.
T7  CTRL.COMMIT written inside the window after  medium   The text now gives the outcomes, as   tb_commit_after_reset,
    a core reset, and a write of COMMIT with              the design does. During the reset,    tb_commit_window_sweep
    RESYNC there, have no stated outcome.                 COMMIT alone is aborted with
                                                          ABORT_CORE set and COMMIT with
                                                          RESYNC gets PSLVERR. In the window
                                                          after it, either outcome is allowed.
T8  Whether every rank of every region is read   low      The text says every rank is read for  tb_mem_below_null, tb_large_mem_unplaced
    was not stated, so the ecc bit could differ.          every event.
T9  The ranges of M and V disagreed at           low      M is 8192 to 16382.                   make weights, which checks the ranges
    M = 16383, which no d reaches.                                                              of R, M and V
T10 The sentence on slots between the two orbit  low      Qualified for an ocr_i pulse.         tb_bc0_late_ocr
    starts was false with an ocr_i pulse.
=== ============================================ ======== ===================================== ================================================

At their default seeds (``make test TEST_FILTER='common_ecc_ram_d8_l2,common_ecc_ram_d8_l3'``)
the two protected RAM tests made 287 and 343 live writes within 4 clocks of a scrub read that
found an error, and read a counted word again 2,761 and 2,897 times.

Event objects
=============

These cases were found in the plan of the objects link, its energy sums and CORDIC, the jet
finder and the hadronic taus.

=== ============================================ ======== ===================================== ================================================
id  failing case                                 severity fix                                   covered by
=== ============================================ ======== ===================================== ================================================
R13 Event k's last pairs arrive at about W + 359 high     Every entry of the finder's pipeline  tb_obj_directed and tb_obj_directed_large
    and event k+1's first 3 clocks later. With            carries its event's parity, and the   (back-to-back events with overlapping seeds),
    one seed table, k+1's leading candidate               seed table, jet count, overflow flag  jet_finder_back_to_back,
    joins a stale jet of k, or, if the table is           and tag come in two sets selected by  jet_finder_tau_back_to_back (the tau sums and a
    cleared, k's last ranks lose their jet.               it. The jet and tau sums have one     new signal cone on every event), the finder's
                                                          set: a seed loads its sums instead of assertion that no seed flag crosses parities,
                                                          adding, and the next event's first    and EventGap
                                                          pair reaches them only after the
                                                          output has taken the last event's.
R14 126 candidates of maximum pT at phi 715,     high     The magnitude bound is 2 units plus   ``make weights`` (the NumPy check of the
    -245 and 235 plus one of 33 units at phi 0            SS / 65536, the direction bound holds model's MET on generated events and on
    come out at 86 units against 33 with a                where MET is at least 32 units and    this case), met_cancel
    16-bit table, far outside a 2-unit bound.             SS / 64, and the table and widths
                                                          meet them.
R15 With differences clipped to 91 before        medium   The cone keeps separate flags for     jet_finder_boundary, tb_obj_directed and
    squaring, deta 300 and dphi 11 give 8402,             deta and dphi at most 91, as the      tb_obj_directed_large (deta 92 and 300,
    inside the cone.                                      pile-up rule does.                    dphi 92 across the seam)
R16 A double-bit error in the output buffer      medium   The objects trailer carries the late  tb_obj_outbuf_flip, tb_obj_outbuf_flip_large
    nulls a rank on link 0 while the objects,             error bits of links 0 and 1.
    taken ahead of the buffer, still count it,
    and nothing tells the receiver.
R17 An event with every link masked has a zero   medium   The direction of a zero vector is 0,  tb_obj_directed (an event without
    vector. A CORDIC that treats y = 0 as                 and the specification gives every     objects, no test masks every link),
    positive returns about 400 phi units and              CORDIC step, sign rule, pre-rotation  met_axes, met_edges and met_zero, make
    atan2 returns -720, so no model written               and rounding.                         model-check
    from the text can match.
R18 A 2-bit charged-hadron count that sticks at  medium   The count runs to 4, meaning more     tb_obj_tau_prongs and tb_obj_tau_prongs_large
    3 makes a jet with five charged hadrons of            than 3.                               (two, four and five charged hadrons in the
    charge sum +1 a three-prong tau.                                                            signal cone), jet_finder_tau, tau_prongs, the
                                                                                                finder's assertion ProngsAtMostFour
R19 Two frame banks were planned for a span said low      One bank. Each part (sums, jets,      ``SumsNotWhileRead``, ``JetsNotWhileRead``,
    to exceed 66 clocks, but only words 0 to 25           taus) is written into its own words   ``TausNotWhileRead`` and ``BankAtOut`` in
    are live, and the framer has read them by             with its own tag after the framer has ``bpf_object_stage``, on in every top-level test
    W + 423, before the next stream ends at               read the last event, 28 clocks after
    W + 425.                                              the last pair, with an assertion on
                                                          the margin per part, doubled if L
                                                          grows.
R20 The size estimate left out the distance      low      Estimate corrected.                   ``make synth SYNTH_TOP=bpf_object_stage``
    tests against candidates still in the                                                       (cell count in the README)
    finder's pipeline.
=== ============================================ ======== ===================================== ================================================

Objects stage size
==================

This case was found when the size of the objects stage was compared with its plan, before the
stage was redesigned.

=== ============================================ ======== ===================================== ================================================
id  failing case                                 severity fix                                   covered by
=== ============================================ ======== ===================================== ================================================
S1  The stage came to 191,176 cells at 16 jets,  medium   The estimate is withdrawn, and the    ``make synth SYNTH_TOP=bpf_object_stage``
    about 12 % of the small top against an                budget is 120,000 cells from a count  (102,293 cells, README), the unit tests of the
    estimate of under 5 %, because decisions              of the work. Decisions made once per  objects units, the top-level objects and tau
    made once per event were built for every              event are shared over clocks, and     tests and ``make model-check``, unchanged
    clock and the frame was held twice.                   each result goes straight into its
                                                          own bank words.
=== ============================================ ======== ===================================== ================================================

Displaced tracks
================

These cases were found when displaced-track handling was worked through the specification before
it was built.

=== ============================================ ======== ===================================== ================================================
id  failing case                                 severity fix                                   covered by
=== ============================================ ======== ===================================== ================================================
R26 A reset ``DISP_D0`` of 10 would displace     medium   ``DISP_D0`` resets to 1023, which     tb_disp_release and its ``_large`` form
    about 99 % of the tracks that earlier tests           makes no track displaced, and the     (random bits 10:0 at the reset value against
    fill with random bits 10:0, so their                  generator draws d0 only under a       their cleared twins), every earlier test
    expected outputs would change.                        setting of its own, off by default,   unchanged, ``make model-check`` (generated
                                                          from its own random stream.           events unchanged with the setting off)
R27 With displaced tracks out of the vertex      high     Displaced tracks stay in the          tb_disp_pileup and its ``_large`` form (8
    histogram, 8 displaced signal tracks of 80            histogram, the vertex rule is         displaced tracks of 80 at z0 +120 against a
    at z0 +120 lose the vertex to a pile-up               unchanged, and a displaced track is   pile-up vertex of 40 at -100, the vertex at
    vertex of 40 at -100, and ``DISP_ZCUT``               kept only with a valid vertex.        +120 and the tracks kept)
    then removes every signal track.
R28 At ``DISP_D0`` 1023, d0 = -1024 would be     low      The magnitude saturates at 1023, so   tb_disp_d0_edges, tb_disp_release and their
    displaced and d0 = +1023 prompt, though               the two ends are alike and 1023       ``_large`` forms, regionizer_small_disp_edges,
    both are the field's saturated ends.                  turns the feature off.                regionizer_large_disp_edges, the regionizer's
                                                                                                assertion ``NoFlagAtMaxThreshold``
=== ============================================ ======== ===================================== ================================================
