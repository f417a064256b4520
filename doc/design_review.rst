Design review
=============

The architecture was reviewed before design, by working concrete cases
through it and reporting only faults that could be shown. A second review
added the S rows, and reviews of later changes to the architecture continue
them. Every row gives the failing case, its severity, the fix
now in the design or the reason for none, and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Bulk classes at full load fill every OM and CM pool, so a class-0
       location keeps only its reserved cell and sends one cell per credit
       loop. Bursts of class-0 cells for one port then miss the 96-cycle bound.
     - serious
     - The pool is split by class (``CLASS_CAP`` is the class share by
       default), so class 0 always has a loop's worth of pool in every bank.
     - top-level test ``class0_latency`` (full size, 100,000 cycles, at most
       54 cycles before the IM park cap) and ``class0_latency.short`` at
       C(4,4,4)
   * - R2
     - A pause on class 2 of port d fills the OM locations of that pair. A
       class-1 line-rate flow to the same port then gets too few credits for
       its loop and loses far more than 1%.
     - serious
     - Same per-class split. CM crosspoint of 36 reserved and 36 pool cells,
       OM crosspoint of 8 and 24.
     - top-level test ``pause_beside_flow``
   * - R3
     - Free queues pinned to whichever allocator reaches them first land
       unevenly on the links at imbalance factor 1, and overloaded links stay
       overloaded because their queues never drain to unpin.
     - serious
     - Free queues are placed least-loaded CM first. A queue backlogged on a
       shared link while another link of its IM is idle is held until its
       count is 0 and then placed again.
     - top-level tests ``unbalanced.*.c444``, ``unbalanced.*.c444.long``
       (0.954 to 0.981), ``unbalanced.w100`` at full size and ``single_flow``;
       dispatcher unit test ``hold_rule``
   * - R4
     - m allocators in series in one slot, each masking, picking a class and
       doing a round robin, take about 3.1 ns at m = 8 against a 2.604 ns clock.
     - serious
     - Allocation pipelined, bank preference orders precomputed a stage ahead,
       so a wavefront step is a first-free-bank pick. The class-0 pass runs
       on the requests as read, and the correction only confirms its grants.
     - synthesis of ``flo_im_disp``, which meets the clock at m = 8 and 12
       and misses by 174 ps at m = 16 (known issue); the zero-load latency
       test
   * - R5
     - A class-0 cell waits behind bulk for its IM bank, because an earlier
       allocator with no class-0 work takes a bulk queue from the same bank.
     - minor
     - Two-pass wavefront, class 0 first.
     - dispatcher unit test ``class0_beside_bulk``
   * - R6
     - A double error in a cell's control fields makes later stages route,
       charge and return from garbage, and a credit is lost for good.
     - serious
     - Control fields carry their own SECDED, are corrected on arrival and kept
       in control state. Routing, credits and returns use only that state. A
       double error in arriving control fields is fatal.
     - unit tests ``im_buf``, ``cm`` and ``om`` (control-word errors);
       top-level tests ``ecc_control`` and ``ecc_auto_fence``
   * - R7
     - A poisoned cell fails its check again at every later stage and is
       counted up to three times, and auto-fence can fence a healthy CM.
     - serious
     - Only the stage that sets poison counts the error and reports it.
     - unit tests ``im_buf``, ``cm`` and ``om`` (cells arriving poisoned are
       not counted again); top-level test ``ecc_double``, in which one cell
       hit in the IM bank and again in the CM bank is counted once
   * - R8
     - A fence request reaches an IM one slot after a grant to that CM. The
       fence is declared while the cell is on the link.
     - serious
     - Fenced only when every IM reports the drain past its grant stage and
       all its credit counts for that CM at zero.
     - protocol model ``protocol.m``; dispatcher unit test
       ``fence_with_grants_in_flight``
   * - R9
     - Reset ends while the upstream still holds the second beat of a cell,
       which is then taken as a header and misframes the port for good.
     - serious
     - TLAST framing, with a framing error that discards through the next
       TLAST.
     - top-level test ``reset_midcell``
   * - R10
     - A group commit and a lookup of the same entry meet on a 1R1W copy whose
       read-during-write result is undefined.
     - minor
     - Address-match bypass returns the new entry.
     - ingress unit test ``ingress`` (commit on every cycle of a multicast
       storm)
   * - R11
     - After reset the group table holds garbage, so a multicast to an
       uncommitted group goes to arbitrary ports.
     - minor
     - A valid flag per group in flops, cleared by reset.
     - top-level test ``header_errors``
   * - R12
     - A flush while a cell is half sent and ``tready`` is 0 would withdraw
       ``tvalid``.
     - minor
     - The started cell finishes under AXI rules and the flush discards the
       rest.
     - egress unit test ``egress`` (flush under a stalled second beat)
   * - R13
     - The memory total left out check bits and control words.
     - minor
     - Both the data and the physical totals are stated.
     - the storage table of the design manual
   * - R14
     - The IM pool was 32 cells short of 2,048 per module.
     - minor
     - IM bank of 516 cells (260 reserved, 256 pool).
     - the bank depths in ``flo_defs.vh`` (``IM_DEPTH``)
   * - S1
     - The old availability contract let a cell start in cycle t only on the
       bit of cycle t, with bits two cycles behind. A scheduler with
       registered outputs then starts a cell on a bit already withdrawn, and
       a lossless cell is dropped. Running safely would cost one cell per
       three cycles.
     - serious
     - Contract rewritten around ``UPSTREAM_LAG``. A pool bit per class
       promises room for every cell that can start within the lag, and an
       empty location still takes one unaccounted cell into its reserved
       cell.
     - top-level tests run the upstream model at lag 2 and lag 0 and check
       every start against the contract (``uniform``, ``uniform.lag0``,
       ``pool_cap_pause``)
   * - S2
     - Flushing a dead port hangs if ``tready`` stopped in the middle of a
       cell, because the started cell must finish before discarding starts.
     - serious
     - The offered cell stays in the output register while the discards
       behind it proceed.
     - egress unit test ``egress``
   * - S3
     - Two line-rate flows from two IMs to two ports of one OM pin to the same
       CM and share one CM-to-OM link at half rate for good.
     - serious
     - A pinned queue that stays backlogged without credit at its CM while
       another CM has credit is held, and its old CM is avoided at the next
       placement.
     - dispatcher unit test ``stalled_link_moves`` at m = 4, 8 and 16
   * - S4
     - A paused pair takes a whole class share of an IM bank, because
       ``LOC_CAP`` equalled ``CLASS_CAP``, and throttles other flows of its
       class from the same input.
     - serious
     - IM ``LOC_CAP`` defaults to 16, a loop's worth. A location that
       released no cell in the current or last epoch of 16 cycles is held
       to ``IM_PARK_CAP`` (6) pool cells, so nine parked locations of a
       class leave 10 of its 64 (design manual, Location caps under pause).
     - top-level tests ``pool_cap_pause`` and ``pause_flows.hard.c444``,
       figures in the README, and im_buf unit case of eight parked
       locations beside a line-rate one
   * - S5
     - Two passes of m serial steps each need 8 cycles at m/4 steps per cycle,
       which would lengthen the IM-CM credit loop past its 10 credits.
     - serious
     - A wavefront step is a diagonal of two gate levels, so both passes fit
       the five-cycle allocation. Synthesis of the dispatcher meets the
       clock at m = 8.
     - zero-load latency test (25 cycles); synthesis of ``flo_im_disp``
       (16 ps to spare at m = 8 and 9 ps at m = 12, and 174 ps short at
       m = 16, a known issue in the top ``README.md``)
   * - S6
     - Preference for pinned queues can starve a free queue of the same class
       for good when two pinned queues are refilled every slot.
     - serious
     - A free queue that has waited 64 slots takes its least-loaded link
       ahead of pinned queues of its class.
     - dispatcher unit test ``free_beside_pinned`` at m = 4, 8 and 16, with
       both pinned queues of the bank backlogged, one on each link
   * - S7
     - Bank 0 holds a class-0 queue pinned to link 1 that receives one cell
       every two slots, and one class-0 cell for another port in a free
       queue. Every grant of the pinned queue is followed in the next slot by
       a grant of the same cell that the correction drops, because stage A
       has not yet seen the first. The pinned sub-pass of the class-0 pass
       therefore takes bank 0 in every slot, and the free cell waits until it
       turns urgent after 64 slots while the second pass gives bank 0 to bulk
       queues in every other slot. The cell leaves after about 153 cycles
       (128 waiting and 25 of transit) against the 96-cycle class-0 bound.
     - serious
     - Put the corrected class-0 requests into the second pass ahead of
       class 1, so that the bank and link of a dropped class-0 grant go to
       class 0 first.
     - top-level test ``class0_free_queue`` at C(4,4,4): class 0 at one
       cell every two slots beside full class-3 load, 33 cycles on the RTL
       of the release (407 before the fix). The dispatcher unit test
       ``class0_retry`` at m = 4, 8 and
       16 was meant as the case above with a class-3 backlog in bank 0, but
       it also passes on the RTL before the fix (5 cycles), so it does not
       reproduce the case. The kept
       class-0 requests join the pinned level of the second pass, where a
       bank gives its link to class 0 first. ``uniform.c222`` and
       ``uniform.c444`` on long windows before and after the change are in
       ``dv/tests/README.rst``
   * - S8
     - At default size, port 1 of IM 0 sends class 0 at line rate to port 8
       through CM 0, which keeps fewer than ten of its cells in flight there.
       Class-3 cells of ports 2 to 7 for paused pairs are parked ten deep in
       CMs 1 to 7. Port 0 keeps two class-1 queues (ports 24 and 25, pinned to
       CMs 1 and 2) backlogged and has one class-1 cell for port 26 in a free
       queue. When that queue turns urgent, stage A picks CM 0 for it as the
       least loaded link. The class-0 pass gives CM 0 to port 1 in every slot,
       so the claim fails, and the pinned sub-pass gives bank 0 to the queue
       for port 24 or 25. The cell for port 26 is not granted for as long as
       this traffic lasts.
     - serious
     - An urgent queue masks the pinned requests of its bank in the second
       pass, and when its claim fails it requests its other links in the
       free sub-pass, where it meets the links left by the class-0 pass
       least loaded first.
     - dispatcher unit test ``free_beside_pinned_class0`` at m = 4, 8 and
       16: the case of ``free_beside_pinned`` with class-3 cells parked on
       CMs 0 and 1 and a class-0 backlog of bank 1 at line rate on CM 2
   * - S9
     - Port 0 offers class-1 multicast at 60% of line rate. Its multicast
       queue, granted in slot s, is offered again in slot s+1 and dropped,
       because the correction keeps a second grant for unicast queues only.
       The queue is granted at most every other slot, 96 Mcells/s against
       115 offered. If only the holder of the class's turn is offered, as the
       multicast rules read, the same limit applies to the eight ports of
       the IM together, although the ingress can look up one multicast cell
       per port per slot.
     - minor
     - Stage A also reads the OM set of the cell after the head of each
       multicast queue and its room on every link, so that the correction
       confirms a second grant of the queue in the next slot and the grant
       carries that set. The turn is kept as it was. Its holder offers the
       cell after its head in the slot after its grant, because that slot's
       candidates are read before the turn moves. The rate of an IM and
       class is stated in the interface specification.
     - top-level test ``multicast_rate`` at C(4,4,4): one port sending
       multicast at line rate reaches every member at 1.000 of line rate,
       and four ports of one IM at 0.248 to 0.252 each (0.500 and 0.125
       before the change)
   * - S10
     - Stage D grants a class-1 multicast cell of IM 0 on CM 1 to OMs 1
       and 2, which takes the last class-1 pool cell of crosspoint bank
       (CM 1, IM 0, OM 2). In the next slot a non-empty class-1 unicast
       location of IM 0 for port 17 (OM 2) is a candidate on CM 1, from
       tables that still show one free pool cell. The second correction rule
       compares one CM and one OM and does not say how an OM set matches, so
       as written the candidate is kept and the class exceeds ``CLASS_CAP``
       in that bank. The same holds with the two grants swapped. The Murphi
       model leaves out multicast and the shared pool, so nothing checks it.
     - minor
     - The design manual states that the rule matches every crosspoint
       bank written by the stage-D grant and read by the candidate, by the
       OM set of either cell when it is multicast, and that the candidate
       needs credit for two cells in every bank it writes. The RTL already
       compared the OM sets in this way.
     - dispatcher unit test ``correction_banks`` at m = 4, 8 and 16, the
       case above with one class-1 pool cell per bank, multicast first and
       unicast first. At the top level the CM pool counts are checked by
       ``flo_im_disp_inv`` and the CM scheduler's counts and range error by
       ``flo_cm_sched_chk``, bound in every top-level test
   * - S11
     - Port 0 sends class-2 bursts to ports 8 to 15 in turn, and each pair is
       paused once its burst has filled the OM and CM locations. The IM
       threshold lets the eight parked locations of bank 0 take 16, 16, 11,
       7, 5, 3, 2 and 1 pool cells, so F is 3, H is 0 and ``avail_pool`` of
       class 2 on port 0 stays 0. Every class-2 location of port 0 is then
       limited to rule b, one cell per availability round trip (release at
       the dispatch read about 10 cycles after the header, then
       ``AVAIL_LAG`` and ``UPSTREAM_LAG``), or about 13% of line rate. A
       class-2 flow from port 0 to port 40 at 50% of line rate drops to that
       rate, where the interface specification allows a change of less
       than 1%.
     - serious
     - The threshold was not adopted. The park cap of S4 holds each parked
       location to 6 pool cells whatever the order of filling. A burst that
       still arrives in the 32 cycles after the last release of its
       location is not covered and can keep up to ``LOC_CAP``.
     - top-level test ``pause_in_turn`` at C(4,4,4): eight class-2 pairs
       paused in turn beside a 50% class-2 flow from the same input, against
       the same seed without pause, 0.000% change. Still open: with the park
       cap the case of S13 delivers 0.280 of offered, where a fixed IM cap
       of 7 delivered 0.998
   * - S12
     - One pair (port 8, class 2) is paused after all eight inputs of IM 0
       have sent it bursts, and placement by load has pinned their eight
       queues to eight different CMs. The CM location (IM 0, port 8,
       class 2) then holds 10 cells in every CM, which is the whole class-2
       share of crosspoint bank (IM 0, OM 1) in every CM. A class-2 flow
       from IM 0 to port 9 of the same OM has only its reserved cell in
       each CM and runs at one cell per IM-CM-IM loop (18 cycles, about 11%
       of line rate). No CM is left for it to move to, contrary to the
       storage section, and with eight such pairs, one per OM, every class-2
       flow of IM 0 is limited in the same way.
     - serious
     - ``CM_LOC_CAP`` applies to the pool cells of a CM location summed
       over all CMs, kept per location by IM b. The paused pair then holds
       9 pool cells in all and fills one crosspoint bank at most, and the
       hold rule moves other flows off it. The traffic of one location is
       bounded by one output port, so one loop's worth in total carries it.
     - dispatcher unit test ``location_sum`` at m = 4, 8 and 16, and
       top-level test ``pause_parked.one`` at C(4,4,4) (0.000% change).
       Still open: the sum leaves the parked cells spread over every CM
       (S14, S15)
   * - S13
     - Port 0 sends class-2 bursts at line rate to ports 8 to 15 in turn,
       whose class-2 pairs are paused, so each burst fills the pair's OM and
       CM locations and then its IM location. Under the park cap an IM
       location counts as moving for up to 32 cycles after its last release
       and keeps taking cells at line rate up to ``1 + LOC_CAP``, so each
       parked location keeps up to 16 pool cells and four of them close the
       64-cell class share of bank 0. ``avail_pool`` of class 2 stays 0, and
       a class-2 flow from port 0 to port 40 at 50% of line rate is left
       with rule b, about one cell per 14-cycle availability round trip.
       The interface specification allows a change of less than 1%. Its
       bound on the pool cells of parked locations holds only for locations
       fed below line rate, as the design manual states. The fixed cap
       of 7 of the first version met this case but not the same case with
       a parked multicast location added, because nine locations of 7 pool
       cells, the 4 of a moving location and K free cells need 70. A cap of
       6 meets both but fails at ``UPSTREAM_LAG`` 4, where K is 4.
     - serious
     - No admission rule can take back what a location holds when it
       parks, and a location fed at line rate needs 6 pool cells at lag 2
       and 7 at lag 4 for its loop. Use a fixed ``IM_LOC_CAP`` of 6 and
       narrow ``UPSTREAM_LAG`` to 0 to 2 (lag 3 not run), and measure its
       cost on the uniform 0.95 load. Keeping lags up to 4 needs a cap of 7
       and an IM class share of 72 cells, or 288 pool cells per bank.
     - runs at C(4,4,4), not in the suite: the case above on class 3 with
       bursts to ports 4 to 11 and a flow to port 13 at 0.5 delivered 0.280
       of offered with the park cap, 0.998 with a fixed cap of 7 and 0.998
       without pause. With a multicast burst to ports 4 and 14 added it
       delivered 0.279 with the park cap and with a cap of 7, and 0.998
       with a cap of 6. ``single_flow`` with starts 25 cycles apart ran at
       1.000 at lag 2 with caps 6 and 7 and 0.664 with 5, and at lag 4 at
       1.000 with 7 and 0.635 with 6
   * - S14
     - Pairs (ports 8 to 11, class 2) are paused after all eight inputs of
       IM 0 have sent each of them bursts, with their queues pinned to CMs
       0 to 7 as in S12. The four CM locations hold 9 pool cells each in
       all, and with their bursts arriving together the 36 cells spread to
       4 or 5 of the 9 class-2 pool cells of every crosspoint bank
       (j, IM 0, OM 1). A class-2 line-rate flow from IM 0 to port 12 then
       starts and gets at most 6 credits per IM-CM-IM loop in any CM. The
       loop takes 14 cycles (``single_flow`` at C(4,4,4) ran at 1.000 with
       a per-bank cap of 6 and at 0.856 with 5), so the flow runs at about
       86% of line rate. It is never held, because its CM lacks credit for
       one slot per loop, not for ``HOLD_SLOTS``. The summed count adds to
       this. Stage A reads it before the grants of the matching in stage D
       are written, and the correction compares only grants to the same CM,
       so a pair whose eight queues are granted in every slot takes up to
       8 + 16 = 24 pool cells, 3 in every CM, not the few cells past the
       cap that the design manual allows, and with it fewer pairs are
       enough.
       The sum bounds each parked location but not what the parked
       locations leave in any one bank.
     - serious
     - Adopt the placement rule of S12 as well, so that each CM location
       holds cells in one CM and k parked pairs touch at most k banks, and
       check the sum against the location's grants in stages C and D, not
       only against the registered count.
     - run at C(4,4,4) with the summed cap, not in the suite: ports 4 to 6
       paused in class 3 after bursts from the four inputs of IM 0, then a
       flow from port 0 to port 7 at 0.95 delivered 0.762 of offered,
       against 1.001 without pause and 0.153 with the per-bank cap before
       the change. With two pairs it delivered 1.000. Top-level tests
       ``pause_parked.three`` (39.8% change) and, with a parked multicast
       location as in D3, ``pause_parked.multicast`` (74.9%, 71.5% with the
       own-bank placement of S16, since taken back, and 42.7% while S9 held
       multicast to half of line rate) fail on the RTL of commit bed3cc3 and
       are listed
   * - S15
     - The class-2 multicast queues of the eight inputs of IM 0 are pinned
       to CMs 0 to 7 and send to a group of ports 8 and 40, and pair
       (port 8, class 2) is paused. The design manual applies the summed cap
       to the unicast CM locations (b, d, p) only. Read that way, the
       multicast location of (IM 0, class 2) in crosspoint bank
       (j, IM 0, OM 1) fills to 1 + 9 cells in every CM j, the whole class-2
       share of each bank, and a class-2 unicast flow from IM 0 to port 9
       keeps one credit per IM-CM-IM loop, about 14% of line rate.
       ``flo_im_credit`` sums the multicast locations as well, so the RTL
       meets the case up to the spread of S14, and the manual does not.
     - minor
     - State in the design manual and at ``CM_LOC_CAP`` that the sum covers
       the multicast location of each (IM, OM, class) as well.
     - top-level test ``pause_parked.multicast_only`` at C(4,4,4), 0.000%
       change. It failed with 1.37% while S9 held multicast of the input to
       half of line rate in the run without pause. Top-level test
       ``pause_spread`` at C(4,4,4) sends the multicast of the four inputs of
       IM 0 in turn, so that their queues park on all four CMs, and a class-2
       line-rate flow from IM 0 to port 5 changed by 0.000%
   * - S16
     - At imbalance factor 1 every input of IM b sends one flow, in all four
       classes, to its own output of OM b, so the n banks need n distinct
       links. A class queue that drains becomes free and is placed least
       loaded first, and the loads of the links differ by a cell or two, so
       the queue lands on a link that another bank's queues are pinned to.
       In ``unbalanced.w100.c444`` (seed 14) 1,206 of 2,574 placements went
       onto such a link, and 3.8% of the IM link slots idled while the bank
       that wanted them was granted another link. Throughput was 0.960 and
       no flow reached 0.99 of line rate.
     - serious
     - Open. A free queue offered the links with credit that only its own
       bank's pinned queues use, then those of no bank, was built twice and
       taken back twice. The first build, before the spread rule, lowered
       ``uniform.c222`` on a short window. The second put every flow at
       w = 1 at line rate at C(4,4,4), C(4,5,4) and C(4,8,4), but it placed
       the flow of ``pause_in_turn`` on the CMs that held the parked cells
       of its own input, and the flow fell from 0.500 to 0.274 of line rate
       with the pause (45.2%). Without the preference for the bank's own
       links, ``pause_in_turn`` passed again and ``pause_parked.together``
       changed by 14.2% beside the location offer of E4. Both had passed
       before the rule, so it is not in the RTL.
     - top-level tests ``unbalanced.w100.c444.long``,
       ``unbalanced.w100.c454`` and ``unbalanced.w100.c484`` with the slot
       monitor (``dv/tests/README.rst``, Slot causes), listed as known
       issues, and ``unbalanced.w100`` at full size
   * - D1
     - With ``AUTO_FENCE`` clear, a control double error on the link from
       IM 0 to CM 3 drops a cell of location L, and IM 0 keeps its charge.
       A later flow of IM 5 shares CM 3's link to OM 1, the hold rule holds
       L until its count in CM 3 is zero, and the count never gets there.
       The same with ``AUTO_FENCE`` set when CM 3 is the last module in
       service, and for the whole drain otherwise.
     - serious
     - The receiving CM or OM drops the cell and sends a drop notice for
       the link and slot on the return path. The sender logs the charges of
       each grant or pick for six cycles and reverses exactly those of the
       dropped cell, as a return would. Nothing is fenced.
     - ``ecc_auto_fence``: control double errors on IM-to-CM and CM-to-OM
       links, ``AUTO_FENCE`` set and clear and with the module last in
       service, the queue of the lost cell served afterwards, credits exact
       at the end (every module fences at once)
   * - D2
     - A 0 written to ``FENCE_REQ`` just before a CM under resynchronization
       reports empty returns it to service, and a new grant's pin and count
       are cleared with the wrong ones, so the next cell overtakes it
       through another CM. A lost return on a CM that software is draining
       never lets the drain complete.
     - serious
     - A lost return or drop notice puts its CM under repair. The repair
       starts whatever ``FENCE_REQ`` holds once the guard interval has
       passed with the enable low and the CM reports its banks and links
       empty, clears the IMs' counts and pins and then the CM's OM counts,
       and runs to its end. A 0 written meanwhile takes effect after it.
     - ``fence`` unit test and the top-level lost-return tests (lane
       double errors, ``FENCE_REQ`` written 0 during the repair, a lost
       return on a draining CM), each at C(2,2,2) in ``ci`` and at C(4,4,4)
       in ``long``
   * - D3
     - Seven class-2 unicast pairs of OM 1 are parked from IM 0 on CMs 0 to
       6, and a multicast location to a group with a paused member is parked
       on CM 7. A class-2 flow from IM 0 to the eighth port of OM 1 finds no
       class share left in any CM and runs at about 11% of line rate.
     - serious
     - Withdrawn. CM multicast locations were to draw on a pool part of
       their own per class, beside one CM per location. A build of both
       lost throughput at m = n, so both rules were withdrawn: the CM bank
       keeps its 72 cells and the dispatcher pins queues, one CM per queue.
       The case is now covered by the rule for flows beside parked pairs
       of their row in the interface specification, which states when such
       a flow keeps its rate at default sizes and what class share would
       always keep it (19 cells against 9).
     - top-level test ``pause_parked.multicast`` at C(4,4,4) with three
       pairs and the multicast location, listed as failing
   * - D4
     - A double error in control information read from the IM's own bank
       is fatal and needs a reset, against the rule that a double error
       drops and counts the cell without desynchronizing credits.
     - serious
     - The IM leaves the link slot empty, marks the grant's log entry
       dropped, reverses its charges as for a drop notice, frees the cell
       and counts it once as a double error of its source port.
     - top-level tests ``contain_im_bank`` and ``contain_im_bank.c222``
   * - D5
     - Spreading each matching pass over several cycles to meet the clock
       lengthens the IM-CM-IM loop to about 32 cycles at m = 8 against 10
       credits, and a single flow at imbalance 1 gets about 62% of line
       rate.
     - serious
     - Each pass stays one chain of first-free picks in one cycle, with the
       rest computed a stage ahead. With ``cm_enable`` registered at its
       input the dispatcher met the clock at m = 8. With the granted queue
       chosen one-hot beside the matching and the ``resync`` request
       registered, it meets the clock at m = 8 and 12 and misses by 174 ps at
       m = 16 (known issue of the README). The added slot at m = 16, with the CM
       class share and ``CM_LOC_CAP`` one cell larger, is not built.
     - ``single_flow.c484`` and ``unbalanced.w100.c484`` at m = 2n, and
       ``make synth SYN_TOP=flo_im_disp`` at m = 8, 12 and 16
   * - E1
     - A steady-state window judged on the cells owed upstream is a 99.8%
       gate. The upstream queues are unbounded, so those cells change over a
       window by exactly the offered minus the delivered cells, and a change
       below 0.2% of the offered cells exists only where 99.8% is delivered.
       The saturating lines (``unbalanced`` at 0.92, the fence) could never
       qualify.
     - serious
     - The warm-up and window are judged on the cells held inside the
       fabric, which the pools bound, and the gate stays the delivered share
       of the window. Both counts are printed at the window's ends, and a
       window over which the cells inside the fabric change by 0.2% of the
       offered cells or more fails as no measurement.
     - top-level tests ``uniform``, ``unbalanced``, ``single_flow``,
       ``hot_spot``, ``multicast_rate`` and ``fence_line_rate``, each
       printing ``RESULT steady_window``. Every line has three seeds in
       ``long``, and one seed of the cheaper lines runs in ``ci``
       (``dv/tests/README.rst``). No ``unbalanced`` line is in ``ci``
   * - E2
     - A fence ratio taken below saturation does not measure capacity. At
       load 0.8 the unfenced rate is 0.80, so a fabric stuck at 0.72 after
       the fence passes.
     - serious
     - Both runs saturate every port, from reset on one seed, and the
       unfenced rate over the same cycles is the capacity. The fenced rate
       1,000 to 2,000 cycles after the request must be at least (m - 1)/m
       of it.
     - top-level test ``fence_line_rate`` at C(2,2,2) (``ci``), C(4,4,4)
       and C(8,8,8) (``long``)
   * - E4
     - The four inputs of IM 0 send class 2 at line rate to port 4, whose
       pair is then paused, and placement by load pins their four queues to
       CMs 0 to 3. Stage A reads the summed count of the CM location
       (IM 0, port 4, class 2) before the grants of the matching in stage C
       and of its own slot are charged, and the correction compares only
       grants to the same CM. With the sum one cell below ``CM_LOC_CAP``
       every queue is granted in the same slot, and again in the next, so
       the location takes up to n - 1 pool cells past the cap in one slot
       and more over two. The flow beside the pair then finds less of the
       class share in every CM than the cap leaves it.
     - serious
     - Fixed by the grant budget of H5. Two earlier rules held the cap and
       were taken back for their cost in
       uniform throughput (``uniform.c222``: C(2,2,2), two classes, 20,000
       cycles after a warm-up of 10,000, seeds 60, 1, 2 and 3). The RTL
       without either gave 0.9930, 0.9894, 0.9949 and 0.9935 (standard
       deviation 0.0023 over the seeds).

       An offer of each unicast location to one bank per slot near its
       summed cap, chosen round robin a cycle ahead, stopped ``location_slot``
       at 9 pool cells against 9, where the RTL reached 12, and brought
       ``pause_parked.together`` to 0.000%, but gave 0.9902, 0.9903, 0.9887
       and 0.9812.

       A grant budget per location and slot registered the room of every
       location under the cap in stage A. Stage B took off the grants of the
       location in stage D and admitted the banks offering it, after the
       correction, in turn from a pointer per location up to the budget. A
       free queue could still go outside the budget to a CM holding no cell
       of its location, and a multicast cell needed a budget of one in each
       of its OMs. The budget is exact when the room left after the stage-D
       grants is at least n, so such a location was never held. Nearer the
       cap a bank admitted but not granted in the wavefront still used a
       share. The logic sat beside the class-0 wavefront and before the
       register of the second pass, with no term added to a wavefront step,
       and its timing was not checked in synthesis. It passed
       ``location_slot`` (9 pool cells against 9) and
       ``pause_parked.together`` (0.000% change, both assertions on), and
       gave 0.9898, 0.9933, 0.9905 and 0.9926. The worst seed rose, but
       seeds 60 and 2 fell by 0.0032 and 0.0044, more than the standard
       deviation. A variant that took off only the stage-D grants adding a
       pool cell, and did not count banks going to an empty CM, gave 0.9883
       and 0.9900 on seeds 60 and 1. Neither budget passes the
       ``location_turns`` cases of F1: bank 1 waited 340 cycles against a
       bound of 64 (398 without the budget). The hold rule holds its queue
       on a CM full of the location's cells, and the unit test's CM model
       sends the paced location's cells from the lowest CM first, so that
       CM drains only while bank 0 has no cell in a lower one.
     - dispatcher unit line ``im_disp.location`` (``location_slot`` and the
       two ``location_turns`` cases of F1) and top-level test
       ``pause_parked.together``, both with the assertions
       ``a_location_sum`` and ``a_summed_cap`` of ``flo_im_disp_inv``,
       which run in every line, and ``pause_parked.together.c888`` in the
       long list, not run
   * - E3
     - With four classes at imbalance factor 1 a bank keeps four backlogged
       queues to one OM. Placed on one link, they meet a hold condition that
       counts queues whenever another link idles, which is always at m > n
       and in the idle slots at m = n. They are held, drain and are placed
       back on the same link, again and again.
     - serious
     - The hold of a shared link counts the banks whose pinned queues ask
       for it, not the queues, so queues of one bank on one link never set
       it off. The RTL counted banks already. The unit test written for the
       rule was taken back with the placement of S16 and is not in the
       suite.
     - top-level tests at w = 1 with four classes at m = n, n + 1 and 2n
       (``unbalanced.w100.c444.long``, ``unbalanced.w100.c454``,
       ``unbalanced.w100.c484``), every flow at 0.99 of line rate or more,
       listed as known issues with S16
   * - E5
     - The fixed IM cap of 7 of S13 does not fit a 64-cell class share.
       Nine parked locations at 7 take 63 pool cells and leave a moving
       location of the class one, about 25% of line rate at
       ``UPSTREAM_LAG`` 4.
     - minor
     - A fixed cap could replace the park cap only at 6 or less, and only if
       ``single_flow`` at lag 4 still reaches line rate with it. A fixed
       ``IM_LOC_CAP`` of 6 in place of the park cap was built and met the
       case (0.000% change), where the park cap fails it (85.7%, the parked
       locations hold all 64 pool cells). It also passed ``single_flow`` at
       lags 0 and 2, ``pool_cap_pause`` at lags 0, 2 and 4 (1.0041 to
       1.0049 of offered), ``pause_in_turn`` and ``pause_in_turn.class3``
       (0.000%), and gave 9.409% on ``pause_in_turn.multicast`` as the park
       cap then did. That was the earlier form of the test, whose bursts ran
       at line rate beside the flow. With the bursts at the half of line
       rate that the flow leaves, the test passes at 0.000% with the park
       cap (seed 169). ``uniform.c222`` over 12,000 cycles after 3,000 of
       warm-up
       on seeds 301 to 303 delivered 0.9865, 0.9936 and 0.9852 of offered,
       against 0.9826, 0.9901 and 0.9878 with the park cap. It ran ``single_flow.lag4`` at 0.635 of line rate, so it was taken
       back and the park cap stays. The pause acceptance at C(8,8,8) was not
       run on it. The case needs an IM class share of 72 cells with a cap of
       7, or ``UPSTREAM_LAG`` narrowed to 0 to 2 with a cap of 6.
     - top-level test ``im_cap_pause`` at C(4,4,4), listed as failing
   * - F1
     - Banks 0 and 1 of an IM keep backlogs of one unicast location whose
       cells come back from the CMs one every 6 cycles, so its summed count
       stays one or two cells under ``CM_LOC_CAP``. Near the cap the
       location is offered to one bank per slot, and its owner kept it for
       as long as it kept asking. The other bank was never offered it, and
       the wait count of its free queue saturated.
     - serious
     - The fix, moving the location on after one slot with an owner that
       moved to it, was built on the offer of E4 and its unit cases fail
       before it and pass with it at m = 4 and m = 8. It left with E4 when
       the offer was taken back. The grant budget of H5, with the turn
       rules of J1 and J3, passes both cases.
     - dispatcher unit cases ``location_turns`` and
       ``location_turns_second_flow`` in the line ``im_disp.location``
   * - F2
     - A bank holds a one-cell class-0 queue pinned to link 1 and a class-2
       queue pinned to link 1, and a confirmed class-0 request on link 2. The
       class-0 queue is granted again in the next slot and the correction
       drops it. Both class-0 requests join the pinned level of the second
       pass beside the bulk requests, and when the bank's diagonal reaches
       link 1 first the class-2 cell is sent, so the class-0 cell waits a
       slot.
     - minor
     - None yet. Masking the bank's bulk requests in the second pass when it
       has a retry request (a row OR beside the first pass) would keep the
       rule that a bulk cell never takes a bank that class 0 could use. The
       wait is one slot, well inside the class-0 bound.
     - ``class0_free_queue`` (33 cycles against 96) bounds the effect. The
       dispatcher unit test ``class0_retry`` does not reproduce S7
   * - F3
     - The owner of a unicast location starts at reset on bank
       ``(port * c + class) mod n``, which is the class at n = 4, so every
       location of one class starts on the same bank, and while the same
       banks ask the owners move in step. Under single-class full load only
       one bank of an IM then has that class offered in the slots that are
       not open to every bank.
     - minor
     - Left with the offer of E4, which was taken back.
     - none
   * - F4
     - The credit unit's comment still said that cells of one location
       charged to several CMs in one slot can pass the summed cap, and S14
       still proposed a check of its own for the cells in flight.
     - minor
     - The comment is true again without the offer of E4 and stays. S14
       keeps its proposal.
     - none
   * - F5
     - The shared-link hold picks as loser a bank that has no other link
       of its own, so at w = 1 with m = n a released queue can land on a
       link of another bank, and placement need not settle.
     - minor
     - Found against the placement of S16, which was taken back. The hold
       itself is unchanged.
     - ``unbalanced.w100.c444.long`` (known issue)
   * - F6
     - The own-link and clear-link choice of the S16 placement sat in series
       after the free pick in stage A.
     - minor
     - The placement was taken back. The shipped dispatcher, with the
       retry of S7, met 384 MHz at m = 8 with 29 ps to spare, and with the
       one-hot grant choice with 16 ps.
     - ``make synth SYN_TOP=flo_im_disp``
   * - F7
     - The dispatcher pipeline model (``disp_pipeline.m``) finds the bound
       of ``URGENT_SLOTS`` + 3 eligible slots for a free class-0 queue with
       a cell and credit broken, and ``im_disp.model`` reproduces both cases
       at m = 4. With the class-0 cap at 0 and class-3 backlogs of banks 1
       and 2 for OM 0 on both CMs in service, the free class-0 cell of bank 0
       for OM 0 is dropped by the correction on every link, because the
       matching in stage D writes OM 0 there and the location has credit for
       one cell, and those slots never count toward the urgent rule. The
       cell that arrived at cycle 64 was granted at cycle 811. Beside a
       pinned class-0 backlog of bank 0, a free class-0 queue with credit is
       offered in turn with one whose location sits at its summed cap, whose
       dropped offers clear the count of the class, and it still waited at
       cycle 350.
     - serious
     - Open. A fix counted a class-0 slot toward the urgent rule whenever
       the offered free queue had credit, and kept the link of an urgent
       claim dropped for the stage-D matching idle in the second pass. It met
       both unit cases (137 and 133 cycles against 148) and left
       ``uniform.c222`` unchanged on seeds 60, 1, 2 and 3. Its review found
       it serious: with two free class-0 queues of a bank offered in turn,
       each claim is dropped and its link held while the other queue claims
       the other link, so neither is granted for 370 cycles and the held
       links halve the bulk grants of both links. The model also breaks the
       bound in a third way, when the grant of the bank's other free class-0
       queue clears the count. The fix was not merged.

       A second fix counted every slot in which the bank offered a free
       class-0 queue with credit, kept the count on a free class-0 grant while
       stage A saw another eligible free class-0 queue, kept the free pointer
       on the queue whose count would be urgent in the next slot, and
       registered the claimed link per bank for that slot's claim, with no
       bulk cell of the bank on it in the second pass. It met ``model_hits``,
       ``model_count`` and a case of two free queues offered in turn (137, 131
       and 141 cycles against 148, bulk grants 145 of 148 on both links), met
       384 MHz at m = 8 with 25 ps to spare, and left ``uniform.c222``
       unchanged on the four seeds. Its review found two serious faults. The
       kept count still rose by one on such a grant, so with every bank of an
       IM sending class 0 at one cell per slot on two CMs the count stuck at
       its limit and one bank was granted 31 cells in 1,660 cycles against 341
       before, and a bank streaming class 0 to 15 ports in turn waited up to
       29 cycles against 5. The model also breaks the bound at a pinned
       class-0 queue that the stage-D matching drops every other slot while
       the slots between go to the urgent claim of the bank's other queue. A
       model run that bounds only pinned slots shows this case on the RTL
       before either fix, so a pinned class-0 queue needs a bound of its own.
       The second fix was not merged. Holding the count, not raising it, on a
       grant with another queue eligible and in a slot whose free class-0
       candidate is the queue granted in stage D are the review's candidates,
       and with both the model still failed at a later trace.
     - dispatcher unit line ``im_disp.model`` (``model_hits`` and
       ``model_count``), listed as a known issue, and ``make model``, which
       stops at the bound
   * - G1
     - The credit block clears a resynchronized CM's counts a cycle after
       the request, which cuts the ``resync`` path at m = 16. The bound
       checker moved every clear to that cycle, but the queue block still
       clears its in-flight counts on the request, so in the cycle between
       them the checker held the lost copies of a queue whose count was
       already zero, and ``a_pin`` fired after a lost return at C(2,2,2).
     - serious
     - The checker clears its queue counts on the request and its credit
       counts a cycle later, as the RTL does. A charge or return toward the
       module cannot fall in the extra cycle, because its enable stays low
       through the clear states of the fence and a charge needs four more
       pipeline cycles after it is raised again.
     - top-level tests ``lost_return*.c222`` and ``contain_*.c222``, the
       fence proofs ``fence`` and ``fence_counts`` with the twin
       ``flo_fence_inv``, and ``fv_im_credit``
   * - G2
     - The granted queue is now chosen one-hot from candidates computed
       beside the matching, so in a slot with no grant the index, output
       modules, link and class of stage C hold zero where the priority chain
       left its first candidate.
     - minor
     - None needed. Every reader qualifies them with the grant's valid bit.
       A miter of the old and new matching, inputs free in every cycle,
       agreed on every output when valid to 16 cycles at C(2,2,2) and at
       three banks, three CMs and two classes.
     - ``uniform.c222`` on four seeds and 28 top-level and 5 unit lines,
       each with the same result lines as before
   * - G3
     - The load of a resynchronized CM stays stale for one more cycle, so
       the next slot's rank can place that CM by its old load.
     - minor
     - None needed. The CM is out of service until the fence ends.
     - the fence and containment lines above, with the same result lines

Center-module choice, class-0 correction and per-location repair
----------------------------------------------------------------

Four later rules were reviewed in the same way. They choose center modules
from link backlog levels and move pinned queues, make the dispatcher's
correction exact per resource with a class-0 urgent count per bank, hold the
summed CM cap within a slot, and repair each OM location of a CM on its own
after a lost return. The H rows were found on the rules before design, and the
J rows on the manuals during design. A J row whose fix reads Open is not in
the manuals. Placement by level and moves of pinned queues (H1 to H3 and J8
to J14) were built and taken back, because together with the class-0
correction and the summed cap they lowered uniform throughput at C(2,2,2) on
the worst of four seeds, so those fixes are not in the design and their tests
stay listed known issues.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - Flows from IM 1 and IM 2 to two ports of OM 1, both at 0.95 and both
       pinned to CM 1, take turns on its link. Each location sits at its cap
       and is refused for only a slot or two between grants, so a move that
       waits for T refused slots in a row never starts, and both flows stay
       at 0.500 of line rate.
     - serious
     - The move count runs while the queue's CM reports a level of one loop
       or more toward its OM and class and another in-service CM with credit
       reports a lower one, and restarts only when that clears. T differs
       between IMs by more than the length of a move, or is drawn again for
       each move.
     - top-level test ``om_fan_in`` and the permutation lines (a shift by
       one OM and a random permutation, C(4,4,4) and C(8,8,8))
   * - H2
     - A class-1 flow shares CM 1's link with a class-0 flow at 0.95. A
       class-1 level that counts only class-1 cells reads lowest on CM 1 once
       the class-1 flow has left, and the tie-break on the queue's last link
       puts it back there.
     - serious
     - The level of class p counts the waiting cells of class p and of every
       class above it, and a queue placed after a move never returns to the
       CM it left in that move.
     - ``om_fan_in.c222``
   * - H3
     - A queue to a paused port, refused at its cap, starts a move that cannot
       end before the pause does, and the one move allowed per (IM, OM, class)
       blocks a flow of the same row that needs to move.
     - serious
     - The level counts only cells that wait for the link with OM credit, so
       parked cells never start a move, and a move not finished within a
       bound is given up.
     - ``pause_parked.three``, ``pause_in_turn`` and the hard placement of
       ``pause_flows``
   * - H4
     - A repair that stops every pick of the CM until every OM reports its
       banks of that CM empty holds every queue with cells in the CM, class 0
       included, behind any pause. One that waits for the CM to empty never
       ends at ``OM_LOC_CAP`` 0 or with the location's class share held,
       because the location whose count is one too high never sends its last
       cell.
     - serious
     - Each OM location of the CM is repaired on its own. Its picks stop, its
       count is cleared once the OM has held none of its cells for the
       window, and its picks resume, so only a paused pair's location waits
       for its pause.
     - ``repair_loc_cap0`` and ``repair_paused_pool``, with the class-0
       latency of the CM's other queues during the repair
   * - H5
     - Eight queues of one paused location pinned to CMs 0 to 7, at a summed
       count of 8, are all granted in one slot and reach 16, two pool cells
       in every bank of the row, so a line-rate flow beside them gets 8
       credits for a 9-slot loop on every CM.
     - serious
     - The dispatcher gives each location a grant budget per slot, its room
       under ``CM_LOC_CAP`` read in stage A less the pool cells of its
       stage-D grants. Only offers that are still live after the stage-D
       grant of their own queue and that would take a pool cell count
       against it, and a grant into a CM where the location (every location
       of a multicast cell) is empty needs no admission. A location with room
       for n cells admits every bank. ``uniform.c222`` gave 0.9955, 0.9968,
       0.9922 and 0.9906 on seeds 60, 1, 2 and 3, against 0.9930, 0.9894,
       0.9949 and 0.9935 without the budget.
     - dispatcher unit lines ``im_disp.location`` (``location_slot``, 9
       pool cells against 9) and ``im_disp.m8``, top-level test
       ``pause_parked.together``, and ``a_summed_cap`` and
       ``a_location_sum`` in every line
   * - J1
     - Stage A reads the summed count one slot late, and a bank admitted to
       a location near its cap can lose its link or its bank to another
       class. If the turn passed only on a grant, that bank would keep the
       location and the other banks offering it would starve.
     - serious
     - Stage B charges every stage-D grant of the location that took a pool
       cell, on any link, before it admits a bank. The turn pointer of the
       location passes the last bank admitted, whether or not the matching
       grants it.
     - ``location_slot`` and the two ``location_turns`` cases in
       ``im_disp.location``
   * - J2
     - A pinned class-0 queue counted as eligible with credit in its CM even
       while that CM drained. With its pair paused, the queue sits with two
       cells below its cap on a CM that is then fenced or repaired. The
       bank's class-0 turn rests on it, its urgent claim cannot be granted,
       and every other class-0 queue of the bank waits for the pause.
     - serious
     - A pinned queue is eligible only while its CM is in service and the
       queue is not held.
     - dispatcher unit case of a class-0 queue parked on a CM out of
       service, and a proposed fence test with a paused class-0 pair beside
       class-0 flows of the same input
   * - J3
     - A class-0 queue of a bank that is not the turn of a capped location
       waits behind the other banks offering it, whatever its urgent count.
     - serious
     - Among the banks offering a class-0 location, those whose class-0
       count is urgent are admitted first, and the rest in turn. A pinned
       queue waiting on a summed cap that cells of its location in other
       CMs share does not count toward the hold, so it keeps its turn
       instead of draining its CM.
     - ``location_turns`` (longest waits 11 and 17 cycles, bound 64) and
       ``location_turns_second_flow`` (13 and 17), ``im_disp.model``, and
       the formal jobs ``im_disp_free`` and ``im_disp_pinned``
   * - J4
     - A retry grant of an urgent bank's turn queue moves the turn pointer in
       stage D, after the next slot's stage A, so the same backlogged queue
       can be the turn and be granted twice before the next queue of its bank.
     - minor
     - None needed for the bound in slots, whose four spare slots per turn
       cover it. The sentence that a queue is the turn after at most one grant
       of each other queue should allow two after a retry.
     - ``im_disp.model`` with a retry in the trace
   * - J5
     - The design manual started the repair "once the CM drains", the
       interface "as soon as k is draining". Read as drained, that is the old
       order, which never ends at ``OM_LOC_CAP`` 0.
     - minor
     - The repair now starts with the loss, in service or not.
     - ``repair_loc_cap0`` with the loss on a module in service
   * - J6
     - A lost OM-to-CM lane can only concern one port (a return lane) or one
       OM (a drop notice lane), yet every location of the CM stopped, and
       nothing was repaired before a fence, so at ``OM_LOC_CAP`` 0 with
       ``AUTO_FENCE`` clear, or on the last module in service, the location
       never got another cell. With a paused pair in the CM, the CM is still
       out of service for the whole pause, although the IMs' counts are
       exact.
     - minor
     - Only the named locations are repaired, from the loss on and in service
       too. The fence and the IMs' clear stay for every loss, and the
       interface specification states their cost under a pause.
     - ``repair_loc_cap0`` with ``AUTO_FENCE`` clear, and a lost OM-to-CM
       return on a CM holding a paused pair's cells during ``pause_flows``
   * - J7
     - After an OM-to-CM loss with ``AUTO_FENCE`` clear and no fence written,
       the CM stays under repair for good, so the hold rule ignores its queues
       and none is moved. Two flows sharing its link stay at 0.500 of line
       rate, although the IMs' counts were never wrong. The interface also
       says ``DRAINING`` stays 1 during every repair, which is false in
       service.
     - minor
     - Only a lost CM-to-IM return, not yet cleared, exempts the queues
       pinned to the CM from the hold and move rules, and ``DRAINING`` is 1
       from the cycle the CM starts draining.
     - proposed ``om_fan_in`` with one OM-to-CM return of the shared CM lost
       and ``AUTO_FENCE`` clear
   * - J8
     - In a permutation at m = n each IM's flows use all its links, and a
       moved queue may not return to the CM it left, so it always lands on a
       link that another bank of its IM uses. At C(4,4,4), IM 0's flow to OM 1
       leaves CM 0 for the only idle CM toward OM 1, whose IM link carries IM
       0's flow to OM 2. Both run at 0.5, the levels stay low and both
       locations have credit, so neither a move nor a hold follows.
     - serious
     - Open. Hold the resident queue of an IM link that two banks' backlogged
       queues share while another link of the IM idles, the hold of R3, and
       place it by the IM's own load among CMs below ``LEVEL_HIGH``, so that
       it takes the idle link.
     - permutation lines at m = n with every flow gated, and a proposed
       directed case of this placement
   * - J9
     - At C(2,2,2) a class-1 flow beside a class-0 flow at 0.95 cannot drain,
       so its moves are given up, and because its count restarts only when no
       queue is in the move condition it is held nearly all the time. When
       the class-0 flow moves to CM 0, the held class-1 queue drains and,
       barred from CM 1, follows it. The pair swaps CMs about every 140 slots
       and the class-1 flow runs at about 0.1 of line rate.
     - serious
     - Open. A queue should start a move only if it was itself granted within
       the last loop (10 slots), and the count should restart when a move
       starts. The same condition kept per bank and class was built and taken
       back, and it would not have held, because another class-1 flow of the
       same input keeps it true for the starved queue.
     - ``om_fan_in.c222`` with both flows gated, also with a third flow of
       the same input and class
   * - J10
     - The move condition does not ask that the queue itself waits for the
       link. A parked queue on a CM whose link two other flows share enters
       it, takes its IM's (OM, class) place, cannot drain, is given up after
       64 slots and is due again at once, and its credit hold takes the place
       after every release. A flow of the same IM that needs to move waits 64
       slots for each round the parked queue wins, and at worst for the other
       IM's longer wait.
     - serious
     - Open. The per-queue grant condition of J9, and a hold takes a free
       place only when no queue in the move condition waits for it.
     - ``pause_parked.three``, ``pause_in_turn``, the hard placement of
       ``pause_flows``, and a proposed directed case with the moving flow's
       rate
   * - J11
     - The waits differ by 72 slots between IMs, but a count need not start
       when the sharing does. A queue placed by load onto a shared link, or a
       (bank, class) count already running for another queue, lets two IMs
       start their moves in one slot and meet again on the same idle CM.
     - minor
     - Open. Draw the wait again for each move, or count per queue.
     - proposed ``om_fan_in`` with the second flow placed 72 slots after the
       sharing began
   * - J12
     - A level lane with an uncorrectable error is not counted, and a lane
       stuck at zero is a valid codeword of every level ``LEVEL_IDLE``. With
       IM 3's copy of CM 5's lane stuck, a queue that IM 3 releases goes to
       CM 5 unless another CM also reads idle, and none there ever moves, so
       IM 3's moved flows collect on CM 5's links.
     - minor
     - Open. Invert the lane's check bits so that zero is no codeword, and
       count uncorrectable level lanes per CM.
     - proposed level lane forced to zero for a whole run, beside the
       unreadable-lane lines
   * - J13
     - Multicast queues never move, so two line-rate multicast flows of
       different IMs that share a CM's link to a common OM stay at 0.5 each,
       against the line rate for one port's multicast that the interface
       specification states.
     - minor
     - The interface specification now states that two such flows share
       those links at half rate each while both stay backlogged.
     - proposed ``multicast_rate`` with a second IM's multicast to an
       overlapping group
   * - J14
     - Wherever a higher-class flow near line rate goes, the lower classes on
       its link to its OM fill their locations and raise the last-class
       level. With class 0 at 0.95 from IM 0 to a port of OM 1 and class 1
       at about 0.3 on every CM's link to OM 1, the class-0 flow moves about
       every 100 slots and is held for 7 of them, 0.93 of line rate at most,
       and no class-1 cell gains.
     - minor
     - Open. Back off a queue's wait after each of its moves, or start a move
       on the last-class level only toward a CM whose last-class level is
       idle.
     - proposed directed line of this traffic with the flow's rate and the
       moves per 1,000 slots
   * - J15
     - The correction is exact for class-0 unicast candidates only, and a
       multicast candidate beside a stage-D grant that writes one of its banks
       still needs credit for two cells. At C(4,4,4) with the class-0 cap at
       0, a class-0 multicast cell of bank 0 for a port of OM 1, beside
       class-3 backlogs of all four banks for OM 1 pinned one to each link,
       is dropped on whatever link it is given in every slot, and multicast
       has no class-0 urgent claim to end the wait.
     - serious
     - Open. Apply the exact rule to class-0 multicast candidates, bank by
       bank of the OM set.
     - proposed ``model_hits`` with the class-0 cell multicast, in
       ``im_disp.model``
   * - J16
     - A queue released by a move or a hold is masked, before credit, to the
       CMs with the lowest level, and waits for credit there. Parked cells are
       not counted, so a CM whose bank of the IM's row is full of a parked
       location's pool cells reads idle. When it is the only idle CM toward
       that OM, a moving flow of the row gets one cell there on its reserved
       cell, is held for lack of credit, goes back by load to a shared link,
       and moves back again, at about half rate.
     - minor
     - Open. Take the lowest level among CMs with credit for the location,
       and rank next by the class share left in the row's bank.
     - proposed directed case in the ``pause_parked`` lines of a flow beside a
       parked location whose CM is the only one with an idle link
