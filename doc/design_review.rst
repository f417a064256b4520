Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and were given only the requirements and the plan. They worked concrete cases
through it and reported only faults they could show. A second review of the
plan added the S rows. Every row gives the failing case, its severity, the fix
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
     - top-level test ``class0_latency`` (full size, 100,000 cycles, long
       list, not yet run) and ``class0_latency.short`` at C(4,4,4)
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
     - top-level tests ``unbalanced.*.c444`` and ``single_flow``; dispatcher
       unit test ``hold_rule``
   * - R4
     - m allocators in series in one slot, each masking, picking a class and
       doing a round robin, take about 3.1 ns at m = 8 against a 2.604 ns clock.
     - serious
     - Allocation pipelined, bank preference orders precomputed a stage ahead,
       so a wavefront step is a first-free-bank pick. The class-0 pass runs
       on the requests as read, and the correction only confirms its grants.
     - synthesis of ``flo_im_disp`` at m = 8 and m = 16 (not yet run on the
       current pipeline, known issue); the zero-load latency test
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
     - unit tests ``im_buf``, ``cm`` and ``om`` (control-word errors); no
       top-level injection test yet
   * - R7
     - A poisoned cell fails its check again at every later stage and is
       counted up to three times, and auto-fence can fence a healthy CM.
     - serious
     - Only the stage that sets poison counts the error and reports it.
     - unit tests ``im_buf``, ``cm`` and ``om`` (cells arriving poisoned are
       not counted again); no top-level test yet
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
     - top-level test ``reset_mid_cell``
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
     - IM ``LOC_CAP`` defaults to 16, a loop's worth, leaving most of the
       64-cell share to other locations.
     - top-level test ``pause_at_pool_cap``
   * - S5
     - Two passes of m serial steps each need 8 cycles at m/4 steps per cycle,
       which would lengthen the IM-CM credit loop past its 10 credits.
     - serious
     - A wavefront step is a diagonal of two gate levels, so both passes fit
       the five-cycle allocation. Synthesis still misses the clock in the
       stage that runs the class-0 pass.
     - zero-load latency test (25 cycles); synthesis of ``flo_im_disp``
       (missed by 52 ps at m = 8 before the correction left the class-0
       pass, not yet run since, known issue)
   * - S6
     - Preference for pinned queues can starve a free queue of the same class
       for good when two pinned queues are refilled every slot.
     - serious
     - A free queue that has waited 64 slots takes its least-loaded link
       ahead of pinned queues of its class.
     - dispatcher unit test ``free_beside_pinned`` at m = 4, 8 and 16, with
       both pinned queues of the bank backlogged, one on each link
