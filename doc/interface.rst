Floro-SF interface specification
================================

Floro-SF is a cell switch of ``PORTS = MOD_PORTS * MODULES`` ports and
``CLASSES`` traffic classes. Cells enter on per-port AXI4-Stream slave
interfaces, leave on per-port AXI4-Stream master interfaces, and are
configured and observed through one APB4 slave. The whole block runs on
``clk`` and is reset by the synchronous, active-high ``rst``.

Parameters
----------

==================  ========  ===========  =========================================
Parameter           Default   Range        Meaning
==================  ========  ===========  =========================================
``MOD_PORTS``       8         2 to 8       ports per input and per output module (n)
``CENTERS``         8         n to 2n      center modules (m)
``MODULES``         8         2 to 8       input modules and output modules (r)
``CLASSES``         4         2 to 4       traffic classes (c)
``GROUPS``          1024      16 to 1024   multicast groups
``UPSTREAM_LAG``    2         0 to 4       see the availability contract
==================  ========  ===========  =========================================

``PORTS`` must not exceed 64. Global port ``g`` belongs to input module
``g / MOD_PORTS`` and output module ``g / MOD_PORTS``.

Ports
-----

All signals are sampled on the rising edge of ``clk``. Per-port buses are
flattened with port 0 in the least significant position.

=====================  =====  ==========================  ==========================================
Signal                 Dir    Width                       Description
=====================  =====  ==========================  ==========================================
``clk``                in     1                           clock, 384 MHz target
``rst``                in     1                           synchronous reset, active high
``s_axis_tvalid``      in     PORTS                       cell input valid
``s_axis_tready``      out    PORTS                       cell input ready
``s_axis_tdata``       in     PORTS*512                   cell input data, port g at [512g+511:512g]
``s_axis_tlast``       in     PORTS                       last beat of a cell
``avail_uc``           out    PORTS*PORTS*CLASSES         unicast availability, bit (g*PORTS+d)*CLASSES+p
``avail_mc``           out    PORTS*CLASSES               multicast availability, bit g*CLASSES+p
``avail_pool``         out    PORTS*CLASSES               shared-pool availability, bit g*CLASSES+p
``m_axis_tvalid``      out    PORTS                       cell output valid
``m_axis_tready``      in     PORTS                       cell output ready
``m_axis_tdata``       out    PORTS*512                   cell output data
``m_axis_tlast``       out    PORTS                       last beat of a cell
``pause``              in     PORTS*CLASSES               pause of output port d, class p, bit d*CLASSES+p
``s_apb_psel``         in     1                           APB select
``s_apb_penable``      in     1                           APB enable
``s_apb_pwrite``       in     1                           APB write
``s_apb_paddr``        in     16                          APB byte address
``s_apb_pwdata``       in     32                          APB write data
``s_apb_pstrb``        in     4                           APB write strobes
``s_apb_pprot``        in     3                           APB protection, ignored
``s_apb_prdata``       out    32                          APB read data
``s_apb_pready``       out    1                           APB ready
``s_apb_pslverr``      out    1                           APB error
``irq``                out    1                           level interrupt, OR of ``INT_STATUS``
=====================  =====  ==========================  ==========================================

Cells
-----

A cell is 128 bytes and always crosses an AXI4-Stream interface as exactly two
512-bit beats. ``tkeep`` and ``tstrb`` are absent because every byte is
carried. Byte 0 of a beat is ``tdata[7:0]``. The first 8 bytes of a cell are
the fabric header, a 64-bit little-endian word at ``tdata[63:0]`` of the first
beat. Bytes 8 to 127 are payload and are delivered unchanged.

=================  ======  ==================================================
Field              Bits    Meaning
=================  ======  ==================================================
``DEST``           9:0     destination port (unicast) or group (multicast)
``MC``             10      1 for multicast
reserved           11      ignored, delivered as sent
``CLASS``          13:12   traffic class, 0 is the highest priority
reserved           15:14   ignored, delivered as sent
``LEN``            22:16   payload length in bytes, 1 to 120
reserved           23      ignored, delivered as sent
``SRC``            29:24   source port, written by the fabric
user               63:30   delivered as sent
=================  ======  ==================================================

On output, ``SRC`` holds the global number of the input port that took the
cell. Every other header bit leaves as it entered. ``LEN`` is used only by the
egress scheduler. The payload bytes beyond ``LEN`` are still carried.

Framing
-------

Every input cell must be framed by ``s_axis_tlast``: the first beat has
``tlast`` low and the second has it high. ``tvalid`` may drop between the two
beats of a cell and between cells. A beat is accepted in a cycle where both
``tvalid`` and ``tready`` are 1.

A framing error is a first beat with ``tlast`` high, or a second beat with
``tlast`` low. The ingress then discards every accepted beat up to and
including the next beat with ``tlast`` high, counts one framing error on the
port, and takes the beat after it as a first beat. A first beat with
``tlast`` high is therefore discarded alone. A second beat with ``tlast`` low
discards the cell it belongs to and every beat up to the next ``tlast``. This
rule also resynchronizes a port whose upstream was in mid-cell when the block
was reset.

Header check
------------

The header is checked when the first beat is accepted. A cell that fails is
dropped whole (both beats are accepted and discarded), counted once and not
charged to any location. The checks are applied in this order, and the first
that fails names the cause.

=====  ===============================================================  ==============
Code   Condition                                                        Counter
=====  ===============================================================  ==============
1      unicast ``DEST`` is ``PORTS`` or more                            ``HDR_ERR``
1      ``CLASS`` is ``CLASSES`` or more                                 ``HDR_ERR``
1      ``LEN`` is 0 or more than 120                                    ``HDR_ERR``
1      multicast ``DEST`` is ``GROUPS`` or more, not valid, or has no   ``HDR_ERR``
       members
3      the location has no room (the upstream broke the availability    ``ROOM_DROP``
       contract)
=====  ===============================================================  ==============

A framing error (code 2) takes precedence over a header error and over a
no-room drop in the same cell, so such a cell is counted once, as a framing
error. ``CELLS_IN`` counts cells that passed the header check, were admitted
and whose second beat was well framed. Each error event, and the count of an
admitted cell in ``CELLS_IN``, falls in the second cycle after the beat that
ends the cell. For a framing error that is the beat found wrong, a first beat
with ``tlast`` 1 or a second beat with ``tlast`` 0. ``INT_RAW`` and
``ERR_LOG`` show the event from the next cycle.

Availability contract
---------------------

Each input port g exports one bit per location of its input-module bank:
``avail_uc`` for each unicast location (destination d, class p), ``avail_mc``
for each multicast location (class p), and ``avail_pool`` for each class's
share of the shared pool. All are registered outputs. They are 0 during reset
and in the first cycle after it.

The bits in cycle s account for every cell whose first beat was accepted in
cycle ``s - AVAIL_LAG`` or earlier, where ``AVAIL_LAG`` is 3. The block
promises room as follows, with ``K = (UPSTREAM_LAG + AVAIL_LAG + 1) / 2``
rounded down (3 at the default lag of 2). K is the largest number of cells a
port can start between the cycle a bit accounts for and the last cycle that
may use it.

* ``avail_pool[g,p]`` is 1 when the pool of bank g has at least K free cells
  and class p is at least K cells below its class cap.
* A location bit is 1 when the location is empty, or when it holds at most
  ``1 + LOC_CAP - K`` cells and ``avail_pool`` of its class is 1. A location
  that released no cell in the current epoch must also hold at most
  ``1 + IM_PARK_CAP - K`` cells (4 by default). The design manual gives the
  epochs and ``IM_PARK_CAP`` (Location caps under pause).

The upstream scheduler may start a cell (have its first beat accepted) in
cycle t under either rule below, where s is a cycle with
``t - UPSTREAM_LAG <= s <= t``:

a. the location bit and the class's ``avail_pool`` were both 1 in cycle s; or
b. the location bit was 1 in cycle s, and no other cell for that location
   started in cycles ``s - 2`` to ``t - 1``.

Rule a lets a scheduler with ``UPSTREAM_LAG`` cycles of pipeline run every
location at line rate while the pool has room. Rule b is the reserved cell,
one unaccounted cell into an empty location, so a location is never blocked
for good by other locations. A cell that starts against the contract is
dropped when its header is checked if its location has no room at that
moment, and counted as ``ROOM_DROP``. A cell that starts against the contract
but still finds room is accepted.

A location is charged when its header is accepted and released when the cell
leaves the input module, so the bits never depend on downstream stages.
``s_axis_tready`` is 1 in every cycle after the first cycle out of reset. The
block never applies backpressure on ``tready``.

Output and pause
----------------

Each output port sends a cell as two beats, the first with ``tlast`` low and
the second with it high, under AXI4-Stream rules: once ``tvalid`` is
asserted, the beat stays unchanged until accepted. Cells of one
(source port, destination port, class) leave in the order they entered.

A class is eligible on a port when it has a cell queued for that port and is
not paused. Only the eligible classes decide which class owns the next slot
of the port. Class 0 owns it whenever it is eligible, so it is served at
strict priority over the others. Otherwise classes 1 to ``CLASSES-1`` share
the port by deficit weighted round robin on ``LEN``, with a quantum per class
(``QUANTUM`` registers):

* each class p of 1 or more has a signed deficit, 0 after reset and set to 0
  whenever its queue is empty;
* the owner is the eligible class with a positive deficit that comes first in
  round-robin order after the class served last among classes 1 and up, and
  serving it subtracts the cell's ``LEN`` from its deficit;
* when no eligible class has a positive deficit, the deficit of every
  eligible class is raised by k times its quantum, where k is the smallest
  power of two from 1 to 128 that makes at least one of them positive, and
  the first of those in round-robin order owns the slot and is served in it;
* when no eligible class has a positive deficit or a nonzero quantum, the
  first eligible class in round-robin order owns the slot and is served with
  its deficit unchanged.

The egress holds at most ``PAUSE_SLACK`` (2) cells of a class that are taken
from their queue and not yet begun on the output, and at most three cells of
the port that are taken and not yet sent. When taking the owner would pass
either limit, the port waits and no other class is taken. The refill, the
subtraction and the round-robin order change only in the slot in which the
owner is taken, so a waiting class is never passed over. No cell of another
class is taken while a class-0 cell is eligible.

A deficit falls below zero only by the ``LEN`` of a cell served from a
positive deficit, so it is never below -119, and k = 128 always suffices for
a quantum of 1 or more. A refill therefore never costs a slot. Every eligible
class is raised by the same k, so over a long busy period each backlogged
class of 1 or more gets a share of the bytes left by class 0 in proportion to
its quantum.

``pause[d,p]`` stops class p on port d only. Once it has been 1 for
``PAUSE_LAG`` (4) consecutive cycles, at most ``PAUSE_SLACK`` (2) further
cells of that class begin on that port, counting a cell whose first beat is
already offered, until it returns to 0. A cell whose first beat was offered
is always finished. Other classes of the port and every other port are not
affected by a pause. Pause and flush together: flush wins.

Pause isolation
~~~~~~~~~~~~~~~

A flow is the traffic of one (source port, destination port, class). A flow
that reaches no paused pair keeps its throughput within 1% of its throughput
without the pause, under the placement rules below. Throughput is the flow's
delivery rate over a window of the pause, compared with a run that offers the
same cells in the same cycles without the pause.

Both runs offer the same cells, so the difference of a flow's delivered cells
is exactly the difference of its cells still owed at the end of the window
(upstream or inside the block). A flow that loses rate builds a backlog that
grows through the window. A flow that keeps its rate owes only the cells of
its latency at the end, and that number still differs from run to run. The
window must therefore let each compared flow deliver at least 100 cells for
every cell by which its cells owed at the end can differ between the runs, or
the 1% cannot be resolved. On the RTL of commit 4563cc9, in the random
placement at C(4,4,4) (flows of 0.15 of line rate, load 0.6 per port, 16,000
cycles, seeds 141 and 142), the most changed flows owed at most 9 cells at
the end in either run and changed by 1 to 5 cells, 0.42% at most on about
1,200 cells. With load 0.6 spread over every pair in three classes and a
window of 3,000 cycles, a pair of 294 cells delivered 4 cells more with the
pause and owed 4 fewer at the end, which is 1.36% and below the resolution
of that window. Over 9,000 cycles on the same seed no pair changed by more
than 2 cells of 904, or 0.22%. On the RTL of commit bed3cc3 the lines
``pause_isolation.c444`` and ``pause_isolation.c444.long`` (seed 341) gave
1.567% (a pair that delivered 324 cells with the pause against 319 without
it, owing 5 fewer at the end) and 0.115%.

The limit therefore applies to the rate, not to the count at the window end.
Each compared flow's cumulative count of delivered cells is sampled every 250
cycles of the window in both runs, the window start included. Its rate is the
least-squares slope of these samples against time, and its change is the
difference of the two slopes divided by the slope without the pause. A flow
that loses rate from the start of the pause changes its slope by as much as
its count. A difference that appears only in the last H cycles of a window of
T cycles changes the slope by 3H/T to 6H/T of the change of the count, and by
at most 0.09 of it when it appears within the last sample of 16,000 cycles.
Differences of a few cells inside the window still move the slope, by up to
0.25% for flows of about 1,200 cells at C(4,4,4). The count at the window end
is still reported beside the rate, with the difference of delivered cells at
every quarter of the window for the most changed flows, and a line of its own
at full size gates it.

The measurement was checked at C(2,2,2) over 16,000 cycles (seed 140) by
changing one compared flow of 1,224 cells in the paused run only. The cells
of every other flow were left as they were, and no other flow changed by more
than 0.088% by count or 0.022% by rate, as in the run without the change.

=============================================  ==============  =============
Change of the flow in the paused run           Count change    Rate change
=============================================  ==============  =============
2% of its cells left out                       2.288%          2.066%
Cells of the last 400 cycles held to the end   2.369%          0.273%
=============================================  ==============  =============

In the input module, every location of input g in class p draws on the class
share of bank g, 64 pool cells by default. A location that released no cell
for 16 to 32 cycles may hold at most ``IM_PARK_CAP`` (6) pool cells. Up to
``PAUSE_PAIRS`` (8) pairs can be paused, so eight parked unicast locations and
one parked multicast location of a class hold at most 54 pool cells. The 10
left cover the availability loop of a moving location of the class at line
rate at the default ``UPSTREAM_LAG``. This holds when each parked location was
fed below line rate in the 32 cycles before it stopped releasing. A location
fed at line rate until the CM and OM locations of its pair are full keeps up
to ``LOC_CAP`` (16) pool cells, and four such locations close the class share
of their input.

In the center stage, the flows from IM b to OM o in class p form a row. The
row has one crosspoint bank (j, b, o) in each of the m center modules, each
with a class share of 9 pool cells, one IM-CM-IM loop at the 18-cycle budget.
A flow's queue uses one bank of the row at a time. A parked location of the
row holds at most ``CM_LOC_CAP`` (9) pool cells summed over the m banks, so k
parked locations of the row (its multicast location included) hold at most 9k
of the 9m pool cells, and the bank they use least keeps at least
9 - floor(9k/m) free, less what moving flows of the row take there. A flow of
the row keeps its rate when that free count, plus its reserved cell, covers
its cells per loop, which is 9 times its share of line rate, and its queue is
placed on that bank. At the default m = 8:

======================  ==========  ==========  ==========  ==========  ==========  ==========  ==========  ==========  ==========
Parked locations k      0           1           2           3           4           5           6           7           8 or 9
======================  ==========  ==========  ==========  ==========  ==========  ==========  ==========  ==========  ==========
Free pool cells, least  9           8           7           6           5           4           3           2           0
Rate carried            1.00        1.00        0.89        0.78        0.67        0.56        0.44        0.33        0.11
======================  ==========  ==========  ==========  ==========  ==========  ==========  ==========  ==========  ==========

The rate is that of the 18-cycle budget, ``(1 + free) / 9`` of line rate. The
IM-CM-IM loop was measured at 14 cycles, where a line-rate flow needs only the
reserved cell and 6 pool cells, so up to three parked locations leave it line
rate in that bank. Parked pairs of other rows, and of other classes, take
nothing from the row. An OM bank holds the locations of one port, so parked
locations never share an OM class share with an unpaused flow.

The pool cells of a location summed over the CMs, with the grants that the
dispatcher has made and not yet charged, never pass ``CM_LOC_CAP`` at any
clock edge. A grant to a CM where the location holds no cell takes the
reserved cell and needs no room under the cap. A slot grants at most one cell
per module input, so a location with room for n pool cells or more is never
limited. When more module inputs offer a location than it has room for, they
are admitted in turn, and an input whose class-0 count is urgent goes first.
In the slots in which the location has room, an input that offers it is
admitted after at most one admission of each other input that offers it. An
admitted input can still lose its link or its bank in the matching, and it
then waits for its next turn.

A full loop is left in some bank of the row, however the parked cells are
spread, only when the class share is at least
``CM_LOC_CAP + floor(k * CM_LOC_CAP / m)``. With all ``PAUSE_PAIRS`` of one row paused and its
multicast location parked (k = 9), that is 19 cells, against 9. Each cell of
CM class share costs c cells in each of the r*r crosspoint banks of each of
the m center modules, 2,048 cells (256 KiB of cell data) at default size, so a
share of 19 would add 20,480 cells, 2.5 MiB of cell data, to the 86,272 cells
of the fabric.

A poisoned cell (an uncorrectable error was found in its data) is never sent.
The egress discards it when it would be served and counts it in
``DROP_POISON``. Its credit returns as for a cell sent.

Latency
-------

A unicast cell of class 0 at zero load, with ``m_axis_tready`` held at 1,
leaves its output port at most 32 cycles after its first beat was accepted,
counted from that accepting cycle to the cycle in which the output's first
beat is first offered.

Under load, a class-0 unicast queue of a module input is eligible in a slot
when it holds a cell and its location has credit for it at a center module in
service, the queue's own module while it has cells in one. A queue that is
eligible in consecutive slots is granted in the matching of at most
``(k + 1) * (URGENT_SLOTS + 4) + k`` of them, pinned or free, where k is the
number of other class-0 queues of the same module input that hold cells in
that time and ``URGENT_SLOTS`` is 64. With no other class-0 queue of its input
waiting this is 68 slots, and each other one adds 69. The cell is read from
the IM buffer one slot after its grant. A slot in which the queue is not
eligible, for example because its location has no credit, starts the count
again. The bound is proved at C(2,2,2) with one other class-0 queue and
``URGENT_SLOTS`` at 1 (``doc/formal.rst``, Progress), and checked in
simulation by ``flo_im_disp_wait`` in the lines run with ``+disp_bound``.

Multicast
---------

A multicast cell names a group in ``DEST``. The group table holds ``GROUPS``
entries of ``PORTS`` bits and a valid flag, which reset clears. A cell for an
invalid group or a group with no members is a header error. Every member port
receives exactly one copy, in the order of (source port, class). The table is
written through the ``GROUP_*`` registers: software writes the index and the
bitmap into shadow registers, then a write of 1 to ``GROUP_CMD`` commits the
whole entry and sets it valid in one cycle. The commit cycle is the cycle
after the access phase of that write. A cell whose header is accepted in the
commit cycle or later uses the new entry. A cell accepted before it, the
access cycle included, uses the old one. No cell sees a mix. An invalidation
takes effect the same way.

Multicast availability works as unicast with one location per (source port,
class). A paused member holds back multicast of its own class only: while
the pause lasts, multicast cells of that class can stall for every member,
because a cell leaves a stage only when all its members have room, while
unicast and the multicast of other classes are not affected.

One port can send multicast of one class at line rate to every member. The
ports of an IM that send multicast of the same class share that rate, one
cell per slot for the IM and class, because a turn per class lets one port
at a time offer its multicast queue. With four ports of IM 0 at C(4,4,4)
each sending class-1 multicast at line rate to its own group of four members,
every port reached its members at 0.248 to 0.252 of line rate (``make test``,
``multicast_rate``), and one port alone reached all 16 members at 1.000.

Fence and flush
---------------

Writing 1 to bit k of ``FENCE_REQ`` drains center module k. No new cell is
sent to it, cells already in it are delivered, and ``FENCE_STATUS[k]`` rises
when it holds no cell, no cell is on its way to it and no credit return from it
is in flight. ``INT_RAW.FENCE_DONE`` is set in the same cycle. Writing 0 to
the request bit returns the center module to service at once, also while it
is still draining, except while module k is under repair (see Lost returns
below), when the 0 takes effect at the end of the repair. Traffic goes on
through the other center modules with no loss, duplication or reordering. A request while a drain is under way for
another module is independent of it. A module is in service while its
``FENCE_REQ`` bit is 0, and software must keep at least one module in service.
``FENCE_STATUS`` and ``DRAINING`` show a ``FENCE_REQ`` write to a read whose
access phase is three or more cycles after the write's access phase.

With ``CTRL.AUTO_FENCE`` set, the block also fences a center module on its
own after a fatal error that can be attributed to it (see Errors). Hardware
then sets ``FENCE_REQ[k]`` and ``FENCE_AUTO[k]`` to 1 in the cycle after
``FATAL_STATUS`` reports the error, and the drain runs exactly as for a
software request: ``DRAINING``, ``FENCE_STATUS`` and ``INT_RAW.FENCE_DONE``
follow, and new traffic is dispatched to the other modules. Software returns
the module to service by writing 0 to ``FENCE_REQ[k]`` as usual and clears
``FENCE_AUTO[k]`` by writing 1 to it. The rules are:

* Only a module in service is fenced by hardware, and only for a lost
  return or drop notice or a counter out of range (see Errors). An error attributed to a
  module whose ``FENCE_REQ`` bit is already 1 changes neither register.
* Hardware never fences the last module in service. When the attributed
  modules in one cycle include every module still in service, the
  lowest-numbered of them stays in service and the others are fenced. The
  module left in service keeps carrying traffic, and its error is reported
  only through ``FATAL_STATUS``, ``ERR_LOG`` and ``INT_RAW.FATAL``.
* With ``AUTO_FENCE`` clear, or for an error that cannot be attributed to a
  center module, no fence is requested.
* The decision uses ``FENCE_REQ`` as it stood before the cycle, so a software
  write to ``FENCE_REQ`` in the same cycle is not taken into account, and
  the hardware set wins for its own bit.

Writing 1 to bit d of ``FLUSH_REQ`` flushes port d: its egress discards every
cell queued for it, one per slot, ignoring pause and ``m_axis_tready``, and
counts each in ``DROP_FLUSH``. No cell begins on a flushed port later than
the cycle after the access phase of the write. A cell whose first beat is
already offered is held in the output register until accepted, while the
discards behind it proceed. ``FLUSH_EMPTY[d]`` is 1 while nothing is queued
for d. A cell held in the output register does not count. Cells keep
arriving for a flushed port and are discarded in turn until the request is
cleared.

Errors
------

Every 64-bit word of a cell is protected by a (72,64) SECDED code from the
ingress to the egress, and so are the control fields that travel with it. A
single-bit error is corrected and counted in ``ECC_SINGLE`` of the cell's
(source port, class), once per cell copy and stage whatever the number of
words corrected. A double-bit error in the data marks the cell poisoned.
It is counted once in ``ECC_DOUBLE``, by the stage that found it, and the
cell is dropped by the egress, and no credit changes. Every report counts:
when several stages or copies report errors for one (source port, class) in
the same cycle, the counter rises by the number of reports.

A double-bit error in the control fields of an arriving cell, or a control
field arriving at a CM that decodes to a value out of range (a class of
``CLASSES`` or more, a unicast destination of ``PORTS`` or more, or a
multicast cell with no member module), loses only that cell. The receiving
stage drops it and sends a drop notice back on the return path for the link
and slot the cell came in. Links and return networks have fixed latencies, so
the sender knows the cell by the slot alone. The sender keeps the charges of
every grant (IM) or pick (CM) for as long as a notice can take to come back
(six cycles), and a notice reverses exactly the charges of that cell as if it
had been returned: its location count, the pool and class counts of its
crosspoint bank, the summed location count, the queue's in-flight count and
its pin. A multicast cell is reversed in every crosspoint bank or member port
it was charged for. An IM that finds a double error in the control fields
read from its own bank leaves that link slot empty, reverses the grant in the
same way and frees the cell. Each such drop is counted once in ``ECC_DOUBLE``
of the cell's source port and class, raises ``INT_RAW.ECC_DOUBLE`` and logs
cause 5 in ``ERR_LOG`` with that port and class. Nothing is held or fenced,
whatever ``CTRL.AUTO_FENCE`` holds, and the cell's queue is served again at
once.

A double-bit error in the control fields written into the IM bank from the
ingress is fatal (``FATAL_STATUS.CTL_DOUBLE``, cause 6). ``FATAL_STATUS``
also latches an internal counter that would underflow or overflow
(``COUNT_RANGE``, cause 7) and a push to a full tag FIFO (``TAG_OVERFLOW``,
cause 8). These break a store's own structure, and a reset is the only
recovery.

Lost returns
~~~~~~~~~~~~

Credit returns and drop notices carry a SECDED code on their lanes (see
Credit returns under Internal interfaces). A single-bit error is corrected. A
lane that arrives with an uncorrectable error is lost, and the count it would
have lowered is unknown. The loss is blamed on center module k, the module
the lane came from (CM to IM) or went to (OM to CM). It sets
``FATAL_STATUS.CTL_DOUBLE`` and ``INT_RAW.FATAL`` and logs cause 6 in
``ERR_LOG`` with k in the port field. Module k is then under repair. With
``AUTO_FENCE`` set, hardware fences k under the rules above, and software
otherwise writes 1 to ``FENCE_REQ[k]``.

A lost OM-to-CM return or drop notice leaves k's count of one OM location
one too high, and the location is not known. An OM location is the unicast
and multicast cells of one (output module o, port, class) that o holds from
k. The lane names part of it: a return lane belongs to one port of o, and a
drop notice lane to o. Every class of that port, or every location of o for a
notice, is then repaired in k, each location on its own:

#. k stops sending cells of the location to o. A multicast cell with a member
   port whose location is under repair waits as well, and so do the
   multicast cells of its class behind it in k for o.
#. Once o has held no cell of the location from k for 12 cycles in a row,
   which covers the cells still on the link and the returns and drop notices
   still on their way back, k clears its count of the location.
#. k sends cells of the location again.

This repair starts with the loss, whether k is in service, draining or
fenced, and a later loss adds the locations it names. Only the cells in k
of a location under repair are held. A location whose port is not paused is
sent cells again at most 16 cycles after its last cell has left o, or after
the loss if o holds none of its cells, so a class-0 cell in k for it waits
at most that much longer than usual. The repair of a location held by a
paused pair waits until the pause ends or the port is flushed, and the cells
of that location held in k wait as long. No other location waits for it. A
lost CM-to-IM return names no OM location.

A lost CM-to-IM return leaves an IM's count toward k too high, and only a
drain of k can clear it. Until then the IMs neither hold nor move a queue
pinned to k for its count, which may never reach 0. A lost OM-to-CM return
or notice leaves the IMs' counts exact, and their queues are treated as
usual.

Once k is draining after any of these losses and every OM location of k is
repaired, k drains as for a fence. Once k has been draining for the guard
interval (17 cycles) and reports its banks and its input and output links
empty for 12 cycles in a row, every IM clears its counts and pins toward k.
The repair ends in the next cycle, and k goes to ``FENCE_STATUS`` or back to
service as ``FENCE_REQ[k]`` holds in that cycle. From the cycle in which k
starts draining until the repair ends, ``DRAINING[k]`` stays 1 whatever
``FENCE_REQ[k]`` holds, so a 0 written meanwhile takes effect afterwards. A
lost return on a module already draining or fenced starts the same repair,
and its drain then completes through the repair. Another loss blamed on k
before the IMs' counts are cleared sends k back to wait for its OM locations.
If hardware spares k as the last module in service, or no fence is requested,
its OM locations are still repaired, and the IMs' counts toward k may stay
too high until software fences k (for the last module, after another one).

The fence keeps k out of service for the whole repair, also for a loss that
only an OM location can have suffered. While a paused pair holds a location
of k, k therefore stays out of service for as long as the pause, and the
other traffic runs on m - 1 center modules.

==========================  =============================  ==============================  =====================
Error                       Lost                           Held, and for how long          Software
==========================  =============================  ==============================  =====================
control error on a link     the cell only                  nothing                         nothing to do
from IM b into CM k
control error on a link     the cell only                  nothing                         nothing to do
from CM k into OM o
control error on reading    the cell only                  nothing                         nothing to do
the bank of IM b
lost return or drop notice  nothing more: counts toward k  the cells in k of each OM        with ``AUTO_FENCE``
from or to CM k             may stay too high until the    location named by the loss      clear, write 1 to
                            repair                         until its repair ends, those    ``FENCE_REQ[k]``
                                                           of a paused pair until the
                                                           pause ends. k stays out of
                                                           service until the repair
                                                           ends.
control fields of a cell    the cell, and the bank may     until reset                     reset the block
written into an IM bank     stay inconsistent
counter out of range, full  undefined                      until reset                     reset the block
tag FIFO pushed
==========================  =============================  ==============================  =====================

A counter out of range in CM k is also blamed on k and can start an automatic
fence, but it is not repaired.

Reset
-----

A cycle with ``rst`` high resets all control state: every queue is empty,
every credit is full, every register takes its reset value, every group is
invalid and every counter is 0. Cell RAM contents are not cleared. During
reset ``s_axis_tready``, every availability bit, ``m_axis_tvalid``,
``s_apb_pready`` and ``irq`` are 0, so no port completes a transfer. Cells
inside the block when reset is asserted are lost without being counted.

In the first cycle after reset, ``s_axis_tready`` and the availability bits
are still 0 and the first cell can start in the second cycle. An APB access
whose setup phase is the first cycle after reset completes normally. A beat
that the upstream offers in the first cycle is simply not accepted, and a
partial cell left upstream by the reset is resynchronized by the framing
rule.

Registers
---------

The APB4 slave has 32-bit registers at word-aligned byte addresses. Every
access completes in its first access cycle, with ``pready`` 1 and no wait
states. A read returns a counter as it stood in its setup phase and any other
register as it stood in its access phase. A byte lane with ``pstrb`` 0 is not
written, except in ``ERR_LOG`` and the counters, which are cleared whole as
described below. An access to an address not listed below completes with
``pslverr`` 1, reads 0 and writes nothing. A write to a read-only register is
ignored without an error. ``pprot`` is ignored. Bits outside the listed
fields read 0 and ignore writes. So do the ``GROUP_MAP`` and ``FLUSH_REQ``
bits of ports at or above ``PORTS`` and the ``GROUP_INDEX`` bits from
ceil(log2(``GROUPS``)) up. ``FLUSH_EMPTY`` bits of such ports read 1.

==========  =====================  ======  ============  ==========================================
Offset      Name                   Access  Reset         Description
==========  =====================  ======  ============  ==========================================
0x0000      ``ID``                 RO      0x464C5346    block identifier
0x0004      ``VERSION``            RO      0x00010000    release, [31:16] major, [15:0] minor (1.0)
0x0008      ``CONFIG``             RO      parameters    [7:0] n, [15:8] m, [23:16] r, [31:24] c
0x000C      ``GROUP_COUNT``        RO      ``GROUPS``    multicast groups
0x0010      ``CTRL``               RW      0             [0] ``AUTO_FENCE``, fence on a fatal error
0x0020      ``INT_RAW``            W1C     0             sticky event bits, table below
0x0024      ``INT_ENABLE``         RW      0             interrupt enables
0x0028      ``INT_STATUS``         RO      0             ``INT_RAW & INT_ENABLE``
0x0030      ``ERR_LOG``            RW      0             first error, any write clears it
0x0040      ``FATAL_STATUS``       W1C     0             sticky fatal causes
0x0100      ``IM_LOC_CAP``         RW      16            pool cells a location of an IM bank may hold
0x0110+4p   ``IM_CLASS_CAP[p]``    RW      64            pool cells class p may hold in an IM bank
0x0120      ``CM_LOC_CAP``         RW      9             pool cells a CM location may hold in all CMs together
0x0130+4p   ``CM_CLASS_CAP[p]``    RW      9
0x0140      ``OM_LOC_CAP``         RW      6             pool cells a location of an OM crosspoint bank may hold
0x0150+4p   ``OM_CLASS_CAP[p]``    RW      6
0x0180+4p   ``QUANTUM[p]``         RW      256           DWRR quantum in bytes, p of 1 or more. A
                                                         class with quantum 0 and a deficit of 0 or
                                                         less is served, its deficit unchanged, only
                                                         when no eligible class of 1 or more has a
                                                         positive deficit or a nonzero quantum
0x0200      ``FENCE_REQ``          RW      0             one bit per center module
0x0204      ``FENCE_STATUS``       RO      0             center module fenced
0x0208      ``DRAINING``           RO      0             center module requested and not yet fenced
0x020C      ``FENCE_AUTO``         W1C     0             ``FENCE_REQ`` bit set by hardware
0x0210      ``FLUSH_REQ_LO``       RW      0             flush request, ports 0 to 31
0x0214      ``FLUSH_REQ_HI``       RW      0             flush request, ports 32 to 63
0x0218      ``FLUSH_EMPTY_LO``     RO      all ones      nothing queued, ports 0 to 31
0x021C      ``FLUSH_EMPTY_HI``     RO      all ones      nothing queued, ports 32 to 63
0x0220      ``MOVE_COUNT``         RO      0             moves started by all dispatchers, wrapping
0x0400      ``GROUP_INDEX``        RW      0             group number for the next commit
0x0404      ``GROUP_MAP_LO``       RW      0             shadow bitmap, ports 0 to 31
0x0408      ``GROUP_MAP_HI``       RW      0             shadow bitmap, ports 32 to 63
0x040C      ``GROUP_CMD``          WO      0             write 1 to commit, 2 to invalidate
0x1000      per-(port, class)      RW      0             cell counters, table below
0x3000      per-port               RW      0             error counters, table below
0x3400      latency histograms     RW      0             per class, table below
==========  =====================  ======  ============  ==========================================

The ``*_CLASS_CAP`` and ``QUANTUM`` registers exist for p below ``CLASSES``,
and the others in their range are unmapped. The counter and histogram blocks
of ports at or above ``PORTS`` and of classes at or above ``CLASSES`` are
unmapped as well. ``QUANTUM[0]`` reads 0 and ignores writes. A cap is used as
``min(value, pool share of the stage)`` and takes effect for admissions from
the cycle after the write. Caps should be changed only while no traffic is
offered, because a lowered cap can break room already promised upstream and
drop cells as ``ROOM_DROP``. ``IM_LOC_CAP`` below ``K - 1`` disables rule a
of the availability contract, and the upstream must then start cells under
rule b only. ``avail_pool`` does not show it.

``INT_RAW`` bits, also used by ``INT_ENABLE`` and ``INT_STATUS``:

===  ===============  ============================================
Bit  Name             Set by
===  ===============  ============================================
0    ``HDR_ERR``      a header error on any port
1    ``FRAME_ERR``    a framing error on any port
2    ``ROOM_DROP``    a cell dropped for no room
3    ``ECC_SINGLE``   a corrected single-bit error
4    ``ECC_DOUBLE``   an uncorrectable error in cell data, or a cell
                      dropped for an error in its control fields
5    ``FATAL``        any bit of ``FATAL_STATUS``
6    ``FENCE_DONE``   a center module reached ``FENCE_STATUS``
7    ``FLUSH_DONE``   a flushed port became empty
===  ===============  ============================================

A write of 1 to an ``INT_RAW`` bit clears it. An event in the same cycle as
the clear leaves the bit set. ``irq`` is registered and follows
``INT_STATUS`` one cycle later.

``ERR_LOG`` captures the first error while its ``VALID`` bit is 0:
[31] ``VALID``, [19:16] cause code (1 header, 2 framing, 3 no room, 4 ECC
single, 5 ECC double, 6 control double, 7 counter range, 8 tag FIFO
overflow), [13:12] class, [5:0] port (the input port for codes 1 to 3, the
source port for codes 4 and 5, and for codes 6 to 8 the center module k of
a lost return, else 0, with class 0). Any write clears it, whatever its data
and strobes. An error in the same cycle as the write is captured. Of several
errors in one cycle the first in this order is captured: ingress errors,
errors found on reading an IM bank, at a CM output, in the control fields
arriving at a CM, at an OM link input and on reading an OM bank for a port,
and then codes 6, 7 and 8. Within each group the lowest port or link index
wins.

``FATAL_STATUS`` bits: [0] ``CTL_DOUBLE``, [1] ``COUNT_RANGE``,
[2] ``TAG_OVERFLOW``. A write of 1 clears a bit.

``FENCE_AUTO`` bit k is set when hardware sets ``FENCE_REQ[k]``. A write
of 1 clears a bit, and a hardware set in the same cycle leaves it set.
Clearing ``FENCE_AUTO`` does not change ``FENCE_REQ``. Bits at and above
``CENTERS`` of ``FENCE_REQ``, ``FENCE_STATUS``, ``DRAINING`` and
``FENCE_AUTO`` read 0.

``MOVE_COUNT`` rises by the number of dispatchers that pulse ``m_move`` in a
cycle and shows them from the second cycle after it. It wraps from
0xFFFFFFFF to 0 and is cleared only by reset.

``FENCE_DONE`` is set on the rising edge of ``FENCE_STATUS`` of any center
module, and ``FLUSH_DONE`` on the rising edge of ``FLUSH_REQ & FLUSH_EMPTY``
of any port, which includes a flush requested on a port that is already
empty. ``GROUP_CMD`` values other than 1 and 2 are ignored. A commit with an
all-zero map leaves the group invalid, and a group whose map names only
ports at or above ``PORTS`` is committed with an all-zero map and stays
invalid.

Counters, the histogram bins included, are 32 bits, stop at 0xFFFFFFFF and
are cleared by any write, whatever its data and strobes. ``CELLS_OUT`` and
the histogram bins count a cell in the cycle in which its first beat is first
offered. A counter shows an event from the second cycle after it, and
``ECC_SINGLE`` and ``ECC_DOUBLE`` from the third, because their reports are
summed in a pipeline stage of their own. An increment is applied in the
cycle before the counter shows it. A read in the same cycle as an increment
returns the value before it, and the increment is kept. A write in the same
cycle as an increment clears the counter and the increment is lost.
``ECC_SINGLE`` and ``ECC_DOUBLE`` rise by the number of reports of their
(source port, class) in the cycle, up to one per stage, link and port that
reads the cell.

Per-(port, class) counters, at ``0x1000 + (g*4 + p)*0x20``:

======  ===============  ====================================================
Offset  Name             Counts
======  ===============  ====================================================
0x00    ``CELLS_IN``     cells of input port g, class p accepted by the header check
0x04    ``CELLS_OUT``    cells of output port g, class p sent
0x08    ``DROP_ROOM``    cells of input port g, class p dropped for no room
0x0C    ``DROP_POISON``  poisoned cells for output port g, class p
0x10    ``DROP_FLUSH``   cells for output port g, class p flushed
0x14    ``ECC_SINGLE``   corrected errors in cells of source port g, class p
0x18    ``ECC_DOUBLE``   uncorrectable errors in cells of source port g, class p
======  ===============  ====================================================

Per-port counters at ``0x3000 + g*8``: 0x0 ``HDR_ERR``, 0x4 ``FRAME_ERR``, of
input port g.

Latency histograms at ``0x3400 + p*0x40 + b*4``: bin b of class p counts cells
sent whose latency (first beat in to first beat offered) is ``8b`` to
``8b + 7`` cycles, and bin 15 counts 120 cycles or more. The latency is taken
from 32-bit cycle counts, so a cell that waits 2^32 cycles (about 11.2 s at
384 MHz) or more is binned by its latency modulo 2^32.

Outcomes of requests that meet
------------------------------

==========================================  =====================================================
Requests in one cycle                       Outcome
==========================================  =====================================================
group commit and a header of that group     in the commit cycle, the cell uses the new entry
counter read and increment                  the read returns the old value, the increment is kept
counter write and increment                 the counter is 0 afterwards
``INT_RAW`` clear and a new event           the bit stays set
``ERR_LOG`` write and a new error           the new error is captured
fence request while a drain is under way    each module's drain is independent
request cleared while draining              the module returns to service at once, or at the
                                            end of a repair under way
lost return and a drain of that module      the drain completes through the repair
lost return during a repair of that module  the locations it names are repaired as well, and
                                            the IMs' counts wait for them
lost return on the last module in service   the module stays in service under repair
control double error on a link and          the cell is dropped and reversed, nothing is
``AUTO_FENCE`` set                          fenced
drop notice and a return on one lane        the return is taken, the reversal one cycle later
``FENCE_REQ`` write and a hardware fence    the hardware set wins for its bit, the write sets the
                                            others
``FENCE_AUTO`` clear and a hardware fence   the bit stays set
fatal errors of every module in service     the lowest-numbered one stays in service
flush and pause of one port                 flush wins and discards the paused cells
pause and a cell already offered            the offered cell finishes
flush and a cell already offered            the offered cell finishes, discards go on behind it
cells of one (port, class) from several     arrive in one slot, so their order is free
center modules in one slot
==========================================  =====================================================

Test conditions
---------------

Throughput figures are measured with the upstream scheduler of the reference
model (``dv/model/flo_model.c``). It serves the classes of a port in strict
order and the destinations of a class round robin, and in cycle t it decides
on the availability bits of cycle t - ``UPSTREAM_LAG``.

Throughput targets hold in steady state. A measurement opens its window once
the cells held inside the block (accepted at the inputs and not yet delivered
or dropped) have stopped growing, and the window is long enough that their
number changes over it by less than 0.2% of the cells offered in it. Near
saturation that number grows for thousands of cycles, and a shorter window
measures the fill of the buffers rather than the rate. Cells still waiting
upstream are not part of the criterion, because they grow by exactly what the
block fails to deliver. A target is met when the worst of three seeds meets
it.

Capacity after a fence is the rate that the block delivers with every center
module in service, not the line rate of its ports. It is measured with load
1.0 on every input in two runs of one seed from reset, one with the fence and
one without, and the rate delivered from 1,000 to 2,000 cycles after the
request must be at least (m - 1)/m of the unfenced rate over the same cycles.
Below saturation the unfenced rate is the offered load, so such a run cannot
show capacity. A window of 1,000 cycles offers too few cells to be judged
steady, so the unfenced run is judged over a longer span from the request.

Internal interfaces
-------------------

This section fixes the signals between units. Names of fields and widths are
in ``rtl/include/flo_defs.vh``. Indexing is the same as at the top level: a
module input or port within a module is ``a`` (0 to n-1), an input module is
``b``, a center module is ``j`` and an output module is ``o``. Vectors of
per-index signals are flattened with index 0 least significant.

Slot phase
~~~~~~~~~~

A slot is two cycles. Every unit keeps its own phase register, reset to
``PHASE_WRITE`` and toggled every cycle, so all units agree. A cell bank is
written only in a write cycle and read only in a read cycle.

Cell words and links
~~~~~~~~~~~~~~~~~~~~

A cell in the fabric is 16 codewords of 72 bits, 8 per beat, word w of beat
k at bits ``[576k + 72w +: 72]`` of the 1,152-bit cell. A codeword holds the
data word in [63:0] and the Hsiao check bits in [71:64], produced by
``flo_secded_enc``. Word 0 of beat 0 is the header.

The control fields travel as two more codewords (144 bits): word 0 holds the
fields below and word 1 the member bitmap.

================  ======  ==============================================
Field             Bits    Meaning
================  ======  ==============================================
``CTL_DEST``      5:0     destination port (unicast), 0 for multicast
``CTL_MC``        6       multicast
``CTL_CLASS``     9:8     class
``CTL_SRC_IN``    14:12   source module input a
``CTL_SRC_IM``    18:16   source input module b
``CTL_POISON``    20      data has an uncorrectable error
``CTL_LEN``       30:24   payload length
``CTL_STAMP``     63:32   ingress timestamp, a 32-bit cycle count
``CTL_MAP``       127:64  member bitmap: all ports from the IM, the OM's ports
                          in [n-1:0] from the CM
================  ======  ==============================================

A link from IM b to CM j or from CM j to OM o carries:

==============  =====  ==================================================
Signal          Width  Meaning
==============  =====  ==================================================
``*_vld``       1      a beat is present
``*_sop``       1      the beat is the first of a cell
``*_data``      576    the beat's 8 codewords
``*_ctl``       144    control codewords, meaningful with ``sop`` only
==============  =====  ==================================================

The two beats of a cell are sent in consecutive cycles. Link outputs are
driven from registers in the sending unit and wired to the receiver without
further logic, so every link of a stage has the same latency.

Credit returns
~~~~~~~~~~~~~~

A return is issued in the cycle a cell is read out of a bank for sending. It
is a valid bit, a destination index and a payload.

=====================  ==============================  ====================================
Return                 Payload fields                  Issued by
=====================  ==============================  ====================================
CM j to IM b           ``DEST`` [5:0], ``MC`` [6],     CM output o, one per slot, entry o
                       ``CLASS`` [8:7], ``SRC_IN``
                       [11:9]
OM o to CM j           ``MC`` [0], ``CLASS`` [2:1]     OM port a, one per slot, entry a
=====================  ==============================  ====================================

Every return lane is coded. The sender builds a data word of the valid bit
in bit 0 and the payload above it, and adds the 8 check bits of the (72,64)
code of ``flo_secded_enc`` with the missing data bits taken as 0, above the
data bits. A drop notice lane is the same with no payload.

===================  ===========  ==========  ==========  ========
Lane                 Valid        Payload     Check       Width
===================  ===========  ==========  ==========  ========
CM j to IM b return  [0]          [12:1]      [20:13]     21
OM o to CM j return  [0]          [3:1]       [11:4]      12
drop notice          [0]                      [8:1]       9
===================  ===========  ==========  ==========  ========

A drop notice is sent by CM j for the link from IM b one cycle after the
cell's first beat arrived, and by OM o for the link from CM j in the same
way. On the network a lane not addressed to a destination is all zeros, so
a lane stands alone without its valid bit. The testbench can flip one or two
bits of a lane at these wires of ``flo_top``: ``im_ret_lane`` (IM b, entry
``j*MODULES + o``), ``cm_oret_lane`` (CM j, entry ``o*MOD_PORTS + a``),
``im_drop_lane`` (IM b, entry ``j*MODULES + b``) and ``cm_odrop_lane`` (CM j,
entry ``o*CENTERS + j``), each ``LANE_*_W`` bits wide per entry.

``flo_credit`` delivers every return ``RET_LAT`` (2) cycles after it is
issued. Its output to destination b holds one entry per (source, entry), so
IM b sees ``CENTERS * MODULES`` entries, index ``j*MODULES + o``, and CM j
sees ``MODULES * MOD_PORTS`` entries, index ``o*MOD_PORTS + a``.

Link backlog levels
~~~~~~~~~~~~~~~~~~~

Every center module j reports to every input module, for each output module
o and class p, a level of the backlog on its link toward o. The backlog
B(o, p) counts the cells of class p and of every class above it (a lower
class number) that wait in the banks (., o) of j while their OM location has
credit, so they wait only for the link. Cells held by OM credit (a paused or
congested port) are not counted.

* A cell counts from the cycle after its bank write to the cycle after the
  scheduler picks it.
* Every waiting cell of unicast location (b, port k, class q) counts while the
  scheduler of output o holds room for one more cell in OM location (k, q).
* Every waiting cell of multicast location (b, q) counts while the scheduler
  holds room in the multicast location of class q of every member port of the
  location's head cell, whichever bank holds the multicast turn.

==============  =====  ==============================================================
Level           Value  Meaning
==============  =====  ==============================================================
``LEVEL_IDLE``  0      no such cell
``LEVEL_LOW``   1      a backlog below one IM-CM-IM credit loop
``LEVEL_HIGH``  2      a backlog of one loop or more
``LEVEL_MAX``   3      a lane received with an uncorrectable error
==============  =====  ==============================================================

One loop is L = ``CM_CLASS_SHARE`` + 1 cells (10 at the default size). The
level has hysteresis. It rises to ``LEVEL_HIGH`` at L cells and falls back to
``LEVEL_LOW`` only below floor(L/2) cells (5):

====================  ==============================================================
B(o, p)               New level
====================  ==============================================================
0                     ``LEVEL_IDLE``
1 to floor(L/2) - 1   ``LEVEL_LOW``
floor(L/2) to L - 1   ``LEVEL_HIGH`` if the level was ``LEVEL_HIGH``, else ``LEVEL_LOW``
L or more             ``LEVEL_HIGH``
====================  ==============================================================

A center module takes one output module per cycle in rotation and never
sends ``LEVEL_MAX``. Counting cycles from 0 at the first cycle with ``rst``
low, in cycle k it samples the waiting cells and the scheduler's room of
output module k mod ``MODULES``, and the new levels of that output module
appear on its lane in cycle k + 5. The other levels on the lane keep their
values. An input module therefore sees in cycle t levels sampled between
t - 4 - ``LEVEL_LAT`` - ``MODULES`` and t - 5 - ``LEVEL_LAT``, so a level is
at most 14 and at least 7 cycles old at the default size. Reset clears the
lane to all zeros, the codeword of every level ``LEVEL_IDLE``.

All levels of one center module travel on one coded lane. The data word
holds the level of (o, p) at bits ``[(o*CLASSES + p)*LEVEL_W +: LEVEL_W]``
(``LANE_DATA_LEVEL_W`` bits, 64 at the default size), and the 8 check bits of
the (72,64) code of ``flo_secded_enc`` stand above it (``LANE_LEVEL_W``
bits). Center module j drives its lane (``m_level_lane`` of ``flo_cm``) from
a register every cycle, and ``flo_level_net`` delivers it to every input
module ``LEVEL_LAT`` (2) cycles later, with no request. A single-bit error is
corrected. A lane with an uncorrectable error reads as ``LEVEL_MAX`` for
every (o, p) in that cycle and is neither counted nor blamed on j. Levels
are advisory: they may change where a free queue is placed and when a
pinned queue moves, never a credit count, a pin or the order of a queue. The
testbench can flip bits of a lane at ``im_level_lane`` of ``flo_top`` (IM b,
entry j, index ``b*CENTERS + j``, ``LANE_LEVEL_W`` bits per entry).

The dispatcher of each input module takes the lanes of every center module
on ``s_level_lane`` (entry j) and has an output ``m_move``, a one-cycle pulse
for each pinned queue that starts a move, which ``MOVE_COUNT`` (Registers)
counts. The present dispatcher does not act on the levels. It places free
queues by its own load and moves no queue, so ``m_move`` stays 0 and
``MOVE_COUNT`` reads 0.

Ingress to IM buffer
~~~~~~~~~~~~~~~~~~~~

Per module input a:

==================  ====================  ========================================================
Signal              Direction             Meaning
==================  ====================  ========================================================
``adm_vld``         ingress to buffer     a header passed the check; one cycle, one cycle after
                                          the header was accepted
``adm_queue``       ingress to buffer     queue: ``d*CLASSES + p`` unicast, ``UC_QUEUES + p``
                                          multicast
``adm_ok``          buffer to ingress     one cycle after ``adm_vld``: 1 admitted and charged,
                                          0 dropped for no room
``cell_vld``        ingress to buffer     in a write cycle, an admitted cell is complete
``cell_keep``       ingress to buffer     1 write it, 0 release its charge (framing error)
``cell_data``       ingress to buffer     1,152-bit encoded cell
``cell_ctl``        ingress to buffer     144-bit encoded control fields
==================  ====================  ========================================================

Every admitted cell gets exactly one ``cell_vld``, in order per input.

IM buffer and dispatcher
~~~~~~~~~~~~~~~~~~~~~~~~

Per bank a:

==================  ====================  ========================================================
Signal              Direction             Meaning
==================  ====================  ========================================================
``enq_vld``         buffer to dispatcher  a cell was written to ``enq_queue`` and can be read
                                          from the next read cycle on
``enq_queue``       buffer to dispatcher  queue index
``enq_omset``       buffer to dispatcher  multicast: OMs of the cell's members
``gnt_vld``         dispatcher to buffer  in a write cycle: read the head of ``gnt_queue`` in
                                          the next read cycle and send it to CM ``gnt_link``
``gnt_queue``       dispatcher to buffer  queue index
``gnt_link``        dispatcher to buffer  center module
==================  ====================  ========================================================

The dispatcher grants only a queue that has a cell not yet granted, at most
one grant per bank and one per link in a slot. The buffer sends the first beat
of the granted cell on link ``gnt_link`` a fixed number of cycles after the
grant and releases the cell's admission charge when it reads it.

Fence handshake
~~~~~~~~~~~~~~~

``flo_fence`` drops ``cm_enable[j]`` to every dispatcher when center module j
is requested. Each dispatcher reports ``cm_idle[j]`` as one signal: no grant
to j anywhere in its pipeline and every credit count it keeps for j at zero.
The dispatcher registers ``cm_enable`` at its input, so its candidate stage
sees a drop one cycle after the fence unit drives it. The fence unit waits
17 cycles after the request, longer than the drop takes through that
register and every dispatcher's grant stage and the report to come back, and then
declares j fenced when every dispatcher reports idle. A new request restarts
the wait. Each center module reports its fatal errors to ``flo_fence`` as a
pulse, together with the OM input links from it: a control error or a
counter out of range in CM j, and a control error at any OM input from CM j.
A pin is released only by a return from the center module, never when the
cell is sent, and a fenced center module keeps taking returns from the
output modules.

The repair after a lost return uses three more signals. The sequence is the
one under Lost returns.

====================  ====================  ========================================================
Signal                Direction             Meaning
====================  ====================  ========================================================
``loc_empty``         OM to CM              per (CM j, port, class), OM o holds no cell of that
                                            location from j, registered
``lost_ports``        return lanes to CM    per (OM o, port), the return lane of that port or the
                                            drop notice lane of o arrived at CM j with an
                                            uncorrectable error in this cycle
``repaired``          CM to fence unit      registered, no OM location of CM j is under repair, 0
                                            from the cycle after a loss that names one
====================  ====================  ========================================================

The fence unit moves module j under repair to drain its IMs' counts only
once ``repaired[j]`` is 1 with no loss blamed on j in that cycle, and it
keeps j out of service for one more cycle after it asserts ``resync`` to the
IMs.

OM and egress
~~~~~~~~~~~~~

Per port a of an OM:

==================  ====================  ========================================================
Signal              Direction             Meaning
==================  ====================  ========================================================
``head_vld``        OM to egress          per class, the port's arrival-order FIFO is not empty
``head_len``        OM to egress          per class, ``LEN`` of the oldest cell
``deq_vld``         egress to OM          in a write cycle, take the oldest cell of ``deq_class``
``deq_class``       egress to OM          class
``deq_drop``        egress to OM          free the cell without reading it (flush)
``rd_vld``          OM to egress          the cell read for a ``deq_vld``, fixed latency
``rd_data``         OM to egress          1,024 corrected data bits
``rd_poison``       OM to egress          the cell is poisoned
``rd_class``        OM to egress          class
``rd_stamp``        OM to egress          ingress timestamp
==================  ====================  ========================================================

``head_vld`` and ``head_len`` reflect every ``deq_vld`` from the next cycle
on. The OM sends the return for a dequeued cell to its CM in the read cycle.

Events to registers and statistics
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Units report events as one-cycle pulses with the port and class they concern:
header error, framing error, no-room drop and accepted cell from the ingress
and buffer, single and double ECC errors from each stage that reads a cell
(each with the cell's source port and class, the double error only where
poison is set), sent, poisoned and flushed cells from the egress (with the
latency from ``CTL_STAMP``, saturated at 127 cycles), and fatal errors from
any unit.

Shared blocks
~~~~~~~~~~~~~

Units build on these modules, whose ports are fixed here.

==================  ===============================  ================================================
Module              Parameters                       Ports
==================  ===============================  ================================================
``flo_ram_sp``      ``WIDTH``, ``DEPTH``             ``clk``, ``en``, ``we``, ``addr``, ``wdata``,
                                                     ``rdata``; read data one cycle after an
                                                     ``en`` without ``we``, held until the next read
``flo_ram_1r1w``    ``WIDTH``, ``DEPTH``             ``clk``, ``wr_en``, ``wr_addr``, ``wr_data``,
                                                     ``rd_en``, ``rd_addr``, ``rd_data``; read data
                                                     one cycle after ``rd_en``; a read of the
                                                     address written in the same cycle is undefined,
                                                     so callers bypass
``flo_secded_enc``  none                             ``data`` [63:0] in, ``code`` [71:0] out
``flo_secded_dec``  none                             ``code`` [71:0] in, ``data`` [63:0] corrected,
                                                     ``single``, ``double`` out
``flo_rr_pick``     ``WIDTH``                        ``req``, ``start`` (index searched first),
                                                     ``gnt`` one-hot, ``gnt_idx``, ``any``;
                                                     combinational
``flo_fifo``        ``WIDTH``, ``DEPTH``             ``clk``, ``rst``, ``push``, ``push_data``,
                                                     ``pop``, ``pop_data`` (head, valid while not
                                                     empty), ``empty``, ``full``, ``count``
==================  ===============================  ================================================
