Floro-SF design manual
======================

Floro-SF is a C(n, m, r) three-stage Clos fabric with buffered modules in all
three stages. It follows the competition-free memory-memory-memory (CFM3)
switch of "Three-Stage Clos-Network Switch Architecture with Buffered Center
Stage for Multi-Class Traffic" (Sections 3.1 and 3.2): every module keeps a
separate location per (module input, destination port, class), availability
flows one way from each module to the one upstream of it, and order is kept
by exclusive occupancy of the center stage. Two rules are added to the
paper's. Each output module serves each (port, class) in arrival order across
center modules, and each location keeps one reserved cell beside a shared
pool that is capped per class and per location.

The default configuration is C(8,8,8) with four classes, so there are 64
ports. The block runs on one clock at 384 MHz. A slot is two cycles, and every
link, bank and port moves at most one 128-byte cell per slot as two beats, or
192 Mcells/s. The worst 100GbE case, 121-byte packets split into two cells,
needs 177 Mcells/s.

Block diagram
-------------

::

   s_axis[g] --> flo_ingress --> flo_im_buf ==link==> flo_cm ==link==> flo_om --> flo_egress --> m_axis[d]
    (r of each)   header check   n banks      (m)    r x r banks (r)  m x n banks  DWRR, pause
                  ECC encode     admission          per-output        tag FIFOs
                  group lookup   avail export       schedulers
                                     ^    |              |  ^              |
                                     |    v              |  |              |
                                 flo_im_disp  <--flo_credit--   <--flo_credit--
                                 pin table,      CM to IM          OM to CM
                                 CM credits,  <--flo_level_net--
                                 wavefront       CM to IM, levels

   flo_regs (APB4), flo_stats, flo_fence

Units
-----

=================  =========================  ============================================================
Unit               Instances                  Job
=================  =========================  ============================================================
``flo_ingress``    r, one per input module    AXI4-Stream input, framing, header check, ECC encode,
                                              timestamps, multicast group lookup
``flo_im_buf``     r                          input-module banks, admission and caps, availability export,
                                              free lists, linked lists, reads onto the CM links
``flo_im_disp``    r                          pin table, CM credit counters, occupancy summaries, the
                                              two-pass wavefront matching of banks to links
``flo_cm``         m                          r x r crosspoint banks, per-output schedulers, OM credit
                                              counters, returns to the IMs, link backlog levels
``flo_om``         r                          m x n crosspoint banks, arrival-order tag FIFOs, reads for
                                              the egress, returns to the CMs
``flo_egress``     r, one per output module   class 0 strict, DWRR among the rest, pause, flush,
                                              AXI4-Stream output
``flo_credit``     4                          fixed-latency return and drop-notice networks, CM to IM and OM to CM
``flo_level_net``  1                          fixed-latency broadcast of the link backlog levels, CM to IM
``flo_regs``       1                          APB4 registers, interrupts, group table shadow
``flo_stats``      1                          per-(port, class) counters, latency histograms
``flo_top``        1                          instances and wiring
=================  =========================  ============================================================

Shared blocks are the RAM wrappers (``flo_ram_sp``, ``flo_ram_1r1w``), the
Hsiao SECDED encoder and decoder, a round-robin picker and a FIFO. Every RAM
is one of the two wrappers, so a PDK macro can be mapped in one place.

A unit placed once per module takes the module number on the input
``module_id``, which ``flo_top`` ties to a constant, and not as a parameter.
The ingress, the IM buffer, the IM drop log (``flo_im_drop``), the dispatcher
and the OM are therefore one module each for the simulator, lint and
synthesis, whatever r is, and so is the CM input stage (``flo_cm_in``), which
takes the number of the IM at the far end of its link. Blocks repeated per
port or per output inside a module, such as ``flo_ingress_port``,
``flo_im_check`` and the CM output stage (``flo_cm_out``), still take that
index as a parameter.

Slot timing
-----------

Every unit keeps its own slot phase register, reset to the write phase and
toggled every cycle. A cell bank is a one-port RAM as wide as a whole cell and
its control words, so it takes one cell write in the write cycle and one cell
read in the read cycle of each slot. A stage assembles the two beats of an
arriving cell before the write and sends a read cell on its output link as two
beats in consecutive cycles. Link outputs are registers, so all links of a
stage have the same latency, which the ordering argument below relies on.

Storage and accounting
----------------------

Storage is split into locations. A location is the FIFO of cells for one
(module input, destination port, class), plus one multicast location per
(module input, class). Every location owns one reserved cell. The rest of a
bank is a shared pool, divided into a share per class.

=====  ====================================  ==============================  ========  ======  =====
Stage  Bank                                  Locations                       Reserved  Pool    Cells
=====  ====================================  ==============================  ========  ======  =====
IM     one per module input a                PORTS*c unicast, c multicast    260       256     516
CM     one per crosspoint (source IM,        n*c unicast, c multicast        36        36      72
       destination OM)
OM     one per crosspoint (CM, port)         c unicast, c multicast          8         24      32
=====  ====================================  ==============================  ========  ======  =====

The pool of a bank is the class share times c, with shares of 64, 9 and 6
cells in the IM, CM and OM. The shares do not shrink with n or r, because each
covers one credit loop at line rate whatever the fabric size. At default size
this is 4,128 cells per IM, 4,608 per CM and 2,048 per OM, or 86,272 cells and
10.5 MiB of cell data in all, and about 12.3 MiB with check bits and control
words.

A location with k cells uses ``max(0, k - 1)`` pool cells. It may take one
more cell when it is empty, or when it holds fewer than ``1 + LOC_CAP`` cells,
the bank's pool is not full and its class uses less than ``CLASS_CAP`` of the
pool. The caps are registers per stage, used as ``min(value, share)``. By
default ``CLASS_CAP`` is the class share in every stage, and ``LOC_CAP`` is 16
in the IM, which covers the availability loop of one location at line rate,
and the class share in the CM and OM. Two further limits, below, keep paused
pairs from closing a class share.

Location caps under pause
~~~~~~~~~~~~~~~~~~~~~~~~~

A location whose (port, class) is paused keeps every cell it takes, and up to
``PAUSE_PAIRS`` (8) pairs may be paused at once. All eight can be of one
class and fed by one module input. One IM bank can then hold eight parked
unicast locations of the class, and its multicast location of the class when
a member of one of its groups is paused, beside a location of the same class
that still moves. The limits must leave that location its loop at line rate
whatever the order in which the others were parked.

An IM location is moving when it released a cell (a dispatch read) in the
current epoch of ``IM_MOVE_EPOCH`` (16) cycles or in the one before. A
location that is not moving may hold at most ``IM_PARK_CAP`` pool cells,
which is ``IM_CLASS_SHARE / (PAUSE_PAIRS + 2)`` rounded down, or 6. A moving
location keeps ``LOC_CAP``. Nine parked locations of a class then hold at
most 54 of the 64 pool cells of its share. Of the 10 left, a moving location
can take 7 under the K-cell margin of ``avail_pool`` (K is 3, interface
specification), and more with the cells in flight. This covers its
availability loop at line rate. A cell is released about 10 cycles after its
header is accepted, and the bits reach the upstream scheduler
``AVAIL_LAG + UPSTREAM_LAG`` (5) cycles late, so 4 or 5 cells of a line-rate
location are accounted for when the scheduler decides.

The cap depends on whether a location releases cells because no rule on pool
counts alone can tell a parked location from a moving one. A location that
fills while its class is empty keeps its cells when the class fills later, so
under any such rule that lets a lone location take more than 6 pool cells,
locations parked one after another leave the last less than they took
themselves. A fixed cap of 7 for every location met the pause placement at
C(4,4,4) but lowered the delivered share of the uniform 0.95 load at that
size from 0.984 to 0.979, because locations that wait for CM credit under
load need more than 8 cells.

Each location has two flag registers. The first is set by a release and
cleared at the end of every epoch, and the second takes the first's value
there. The availability bits use the first flag and admission uses either, so
a bit given just before the end of an epoch still finds its room when its
cell arrives, at most ``AVAIL_LAG + UPSTREAM_LAG + 1`` cycles later. The
flags are read beside the location counts and need no adder.

A location stops counting as moving at most 32 cycles after its last release.
Only the cells it takes in that time, or held before it, can exceed the park
cap. A pair that is paused while its flows are slow, as in the pause tests,
stops with a cell or two in each IM location. A pair fed near line rate until
its CM and OM locations fill can keep up to ``LOC_CAP`` pool cells in the IM,
and the bound above does not hold for it.

The park cap also holds a queue that waits 16 to 32 cycles or more for a
grant, for example while the hold rule moves it to another CM, until it is
granted again. At C(4,4,4) the park cap lowered the throughput of the
unbalanced load at w = 1 (``unbalanced.w100.c444``) from 0.976 to 0.960, and
to 0.969 with an epoch of 64 cycles, which was not adopted because it widens
the window of the previous paragraph to 128 cycles.

In the CM, the class share of 9 covers one IM-CM-IM credit loop at its
18-cycle budget (1 reserved and 9 pool cells give 10 credits in 18 cycles).
At that budget a location alone in a crosspoint bank needs all of it, and no
cap below the share per bank can leave room beside a parked location. The
loop was measured at 14 cycles, which needs 7 credits and leaves 3 (Budgets),
but the caps are sized for the budget. IM b instead applies ``LOC_CAP`` to each
of its CM locations (b, d, p) summed over all center modules. The location
may take a pool cell in CM j only while the class-share and per-bank tests of
CM j pass and its pool cells in all CMs together are below ``LOC_CAP`` (9 by
default). The traffic of a CM location is bounded by the rate of port d, so
one loop's worth of pool in total carries it at line rate however its queues
are spread over the CMs, with one reserved cell in each CM besides. A paused
pair whose queues were pinned to several CMs then holds 9 pool cells in all,
not 9 in every CM, and fills the class share of at most one crosspoint bank.

The sum is a registered count per location in ``flo_im_credit``, kept with
the same charges and returns as the per-bank counts. Queues of one location
pinned to different CMs could all be granted in one slot and take it up to
n - 1 cells past the cap, which closes the class share of every bank of its
row to a flow beside it (E4 and H5 of the design review). The dispatcher
therefore gives each location a grant budget per slot (Dispatcher pipeline),
and the sum holds exactly. The check of the sum with the charges of the
cycle, ``a_summed_cap`` in ``flo_im_disp_inv``, runs in every test.

The crosspoint banking of the CM and OM means that only one link writes a bank
and only one output reads it, so each bank sees at most one write and one
read per slot and the schedulers of a module never meet on a bank. The IM
cannot bank by output, because the center module is chosen at dispatch, so
its read conflicts are settled by the dispatcher's matching.

Availability flow
-----------------

Availability flows one way and the upstream side of every boundary keeps the
exact count.

* Upstream of the IM, each port exports a bit per location of its bank and a
  bit per class share of its pool. The contract in the interface
  specification lets a scheduler with ``UPSTREAM_LAG`` cycles of pipeline run
  a location at line rate while the pool has room, and still lets an empty
  location take one cell into its reserved cell when the pool is exhausted.
  A location is charged when its header is accepted and released when the
  cell is read for dispatch.
* IM b keeps, for every location of its own source row in every CM j, the
  count of cells sent and not yet returned, and the pool and per-class pool
  use of each crosspoint bank (j, b, o). Only IM b writes those banks, so the
  count is exact without any request or grant.
* CM j keeps the same counts for its crosspoint banks (j, d) in every OM.
* A return is issued when a cell is read out of a bank. ``flo_credit``
  delivers it two cycles later. A CM carries one return per output per slot
  to the source IM of the cell, naming the destination port, class,
  unicast or multicast and the source module input. An OM carries one return
  per port per slot to the cell's CM, naming the class and unicast or
  multicast.

For every location, the upstream count equals the cells in flight to it plus
the cells stored in it, and its capacity minus that count is its credit. This
is the first invariant of the design.

Dispatch and ordering
---------------------

Each IM has ``PORTS*c`` unicast queues and ``c`` multicast queues per module
input, stored as linked lists in that input's bank. The pin table holds, for
each queue, its pinned CM and the count of its cells that are in that CM or
on their way to it. A queue with a count of 0 is free.

Every slot the dispatcher matches the n banks to the m links. Allocator j may
take queue q when q has a cell not yet granted, q is free or pinned to j, q is
not held, CM j is in service, and the CM j location has credit. A bank gives
at most one cell per slot and a link takes at most one. Taking q pins it to j
and adds to its count, and each return for q from CM j subtracts one.

The allocators run as a wavefront in two passes. The first pass considers
class 0 only, and the second gives the banks and allocators left over to the
other classes, highest first, so a bulk cell never takes a bank that a class-0
cell could have used in the same slot. The first allocator of the wavefront
rotates every slot. Within a class an allocator prefers queues already pinned
to its CM. A free queue goes to the least-loaded CM first, where the load of
CM j is this IM's count of cells in CM j or on their way to it. Remaining ties
are broken by round-robin pointers that start apart in every allocator and
every IM.

A free unicast queue is offered only to the CMs whose crosspoint bank for its
OM holds at most four cells of this IM more than the emptiest such bank of a CM
in service, as long as at least two of those CMs have credit for it, and to
every CM with credit otherwise. The cells for one OM then spread over its
CM-to-OM links. Without the rule, the CM outputs of ``uniform`` (load 0.95,
m = n) had no cell for their OM in 6.7% of slots, where the load leaves 5%
idle, and with it in 5.2%. The two-link condition is there because a free
queue held to a single link costs the matching more slots than the spread
gains. The counts per crosspoint bank are a placement hint only. They rise with
every charge, fall with every return, and restart from 0 when their CM is
resynchronized.

Order holds because a queue has cells in at most one CM, the second invariant.
All cells of a queue in the center stage sit in one CM location, which is a
FIFO, and every CM-to-OM link has the same latency. A later cell can leave for
another CM only after the last earlier one has left its CM and its return has
arrived, so it reaches the OM strictly later. The OM then serves each
(port, class) in arrival order across CMs through its tag FIFO. Cells of one
(port, class) that reach the OM in the same slot come from different CMs, so
from different IM queues, and need no order among themselves.

Center module
-------------

A unicast cell from IM b is written into crosspoint bank (b, o) of its
destination OM. The control words are checked and corrected on arrival and
kept in control state, from which the CM routes, charges credits, sends
returns and rebuilds the outgoing control words. Each output o runs its own
scheduler over the r banks (., o): class 0 first, then by class, round-robin
among eligible (source IM, port) locations. A location is eligible when it
has a cell and its OM location has credit.

Link backlog levels
~~~~~~~~~~~~~~~~~~~

A pinned queue that never drains is never placed again, and placement by an
input module's own load cannot see the cells of other input modules, so two
line-rate flows from different IMs could share one CM's link to an OM for
good. Each CM therefore reports to every IM, per output module and class, a
level of the cells that wait in its banks only for its link (the interface
specification, Link backlog levels, gives the rule and its timing). The
levels are meant for placing free queues and moving pinned ones. The present
dispatcher receives them but does not act on them yet.

``flo_cm_level`` takes one output module per cycle. It selects that module's
waiting counts, which the banks already keep per location, masks the
locations that the scheduler holds back for OM credit, caps each count at one
loop and adds them in two pipeline stages of saturating adders, per bank and
class first, then across the banks and down from class 0. With every sum
capped at one loop the adders are four bits wide and still compare exactly
against both thresholds. An exact sum of every output module in every cycle
would take r copies of the adder tree. The rotation instead makes a level up
to r cycles older, which is short against a move of a queue, because a move
waits for a capped location to drain.

The level falls back from ``LEVEL_HIGH`` only below half a loop. Two flows
that share a link leave it for a slot or two between grants, and a level that
followed every dip would restart a move count that runs only while the
condition holds. ``flo_level_net`` carries the coded lane of
every CM to every IM in ``LEVEL_LAT`` cycles, with one shared register stage
and one copy per IM.

Output module and egress
------------------------

A cell from CM j for port a is written into bank (j, a), and the write pushes
a tag into the arrival-order FIFO of (a, class). The egress of port a picks a
class among the non-empty, non-paused FIFO heads, class 0 at strict priority
and DWRR by payload bytes among the others, pops the tag, reads the cell and
sends it as two AXI4-Stream beats. The read frees the bank cell and sends a
return to CM j. A paused (port, class) is never started, and a cell already
started finishes.

The egress takes a cell in the write cycle of a slot, through ``deq_vld`` and
``deq_class``, which reach the OM's tag FIFOs in the same cycle. The cell
arrives three cycles later into a two-cell buffer in front of the output
register. The scheduler of each port keeps:

=================  ==========================================================
Register           Contents
=================  ==========================================================
``deficit_reg``    signed deficit of each class of 1 or more
``rank_reg``       per class of 1 or more, 0 for a positive deficit, e + 1
                   when 2^e quanta are the fewest that make it positive, and
                   9 when none up to 128 does
``ahead_reg``      per pair of classes of 1 or more, whether the second has
                   a lower rank than the first
``last_reg``       the class of 1 or more served last
``pend_reg``       per class, cells taken and not yet begun, at most
                   ``PAUSE_SLACK``
``room_reg``       cells taken and not yet sent, at most 3
=================  ==========================================================

The unit also keeps one copy of the quanta (``quantum_reg``), sampled at the
end of every write cycle and in reset. A deficit changes only in a write
cycle, apart from the clear of an empty class, so the read cycle before ranks
the deficit that the write cycle will see under the sampled quanta. The write
cycle drops every eligible class that has a higher rank than another eligible
class, which leaves the eligible classes of the least rank, and picks the
first of them in round-robin order after ``last_reg``. Class 0 overrides the
pick whenever it is eligible. The owner's rank gives the refill: a raise of
the sampled quantum shifted by e for every eligible class, nothing for a
positive owner, and no change for rank 9, which an owner has only when no
eligible class has a quantum. The pending count of the owner and the room
then decide whether it is taken, and only a taken owner changes the deficits
and ``last_reg``. No eligible class has a lower rank than the owner, so each
raise is at most the class's own fewest quanta and fits the 14 bits of a
deficit. The path to ``deq_vld`` runs from ``head_vld``, ``m_axis_tready``
and the scheduler registers through the rank mask, the pick and the owner's
pending limit, and no adder lies on it.

Multicast
---------

The group table holds 1,024 entries of ``PORTS`` bits and is read in the
ingress, once per multicast cell. Each ingress keeps one 1R1W copy of the
table per two ports, so every port can look up one cell per slot. A commit writes one whole
entry into every copy in one cycle, and a lookup of the entry being written in
that cycle gets the new entry by bypass. Each group has a valid flag in flops,
cleared by reset and set by a commit.

A multicast cell is replicated on write in the CM, one copy per destination OM
with that OM's slice of the member bitmap, and on write again in the OM, one
copy per member port. The IM counts one copy per OM in the queue's count,
which serves as the fan-out counter. Multicast of one class at each IM and at
each CM output is served by a turn pointer, and the queue holding the turn
keeps it until its cell goes, so multicast cannot starve. The dispatcher reads
the next slot's candidates before the turn moves, so the holder offers the
cell after its head in that slot as well. One port can thus send multicast at
line rate, and the ports of an IM that send multicast of one class take two
slots each in turn. A paused member holds back multicast of its own class
only.

Errors
------

Every 64-bit word of a cell carries a (72,64) Hsiao code from the ingress to
the egress, and the control words that travel beside the cell carry the same
code. Each stage checks the data when it reads a cell. A single error is
corrected and counted. A double error marks the cell poisoned and is counted
where it is found. The poisoned cell keeps its place, credits and returns
through the later stages, and the egress discards it without sending it, so
credits never change for an error. A stage that reads a cell already marked
poisoned does not count it again.

A cell whose arriving control words have a double error cannot be routed, so
the receiving CM or OM drops it and sends a drop notice back on the return
network for the link it came in on. Links and return networks have fixed
latencies, so the notice needs no payload: the sender finds the cell in a
small log of its grants (``flo_im_drop``) or picks (``flo_cm_drop``), kept per
link and indexed by the cycle, and feeds the logged charges back as returns.
The reversal uses the cycle of the slot in which no return arrives on the
lanes concerned, so it joins ``flo_im_credit``, ``flo_im_queue`` and the CM
scheduler as ordinary returns. An IM that finds a double error in the control
words read from its own bank leaves the link slot empty and marks the log
entry, which is reversed at the same point. Credits therefore stay exact for
every cell dropped for an error, and no fence or reset is needed.

ECC reports are summed per (port, class) counter in a pipeline stage of
their own. The reports raised on the path of IM b, by its drop log and by
each CM's check of the control words arriving on the link from IM b, name a
port of IM b. A counter therefore adds the bank report of its own port, the
m drop and m control reports of its input module, and the reports that can
name any port: CM reads and drops, OM link arrivals and OM port reads. That
is 201 single and 201 double reports per counter at C(8,8,8). A report of
the first kind that named a port of another module would not be counted, and
the bound checker of ``flo_stats`` flags it.

Returns and drop notices carry a SECDED code of their own on every lane. A
lane with an uncorrectable error is lost, and the count it would have
lowered is unknown. The loss puts its CM under repair. A lost OM-to-CM return
or drop notice leaves the CM's count of one OM location one too high, and the
location is not known, so the CM repairs every location that the lost lane
can name, each on its own: the classes of the return lane's OM port, or every
location of the OM for a drop notice lane (``lost_ports``). The CM stops its
picks to the location, and each OM reports per (CM, port, class) whether it
holds a cell of that location (``loc_empty``). Once the location has read
empty for 12 cycles, which covers a cell picked just before the stop until
the OM holds it or its drop notice is back, and the return of the last cell
to leave, the CM clears its count of the location, takes the location's pool
cells off its bank and class counts, and picks to it again. This starts with
the loss, in service or not. A location held by a paused pair waits for the
pause, and no other location waits for it. The repair therefore cannot wait
on the count it repairs, as it would if the CM had to empty first: at
``OM_LOC_CAP`` 0, or with the location's class share held, a location whose
count is one too high can never send its last cell. Once the CM is draining
and every location is repaired, it drains as for a fence, and once it has
been drained past the guard interval and reports its banks and links empty,
every IM clears its counts and pins toward it. A loss before that clear sends
the CM back to wait for its locations. A fence request withdrawn during the
repair takes effect after it. While a lost CM-to-IM return of a CM is not
yet cleared, the hold rule ignores every queue pinned to it (``repair`` into
``flo_im_queue``), because its in-flight count may stay too high and the hold
would then last until the counts are cleared. A loss on the OM side leaves
the IMs' counts exact and does not set ``repair``.

Fence and flush
---------------

A CM is fenced through ``flo_fence``. Every IM stops sending to it, queues
pinned to it wait until their counts reach 0 and are then free for the other
CMs, and the CM is reported fenced only when every IM reports that the drain
has passed its grant stage and that all its credit counts for that CM are
zero. Those counts cover cells on the links, cells in the CM and returns in
flight. A flush of port d makes its egress discard every cell queued for d at
one per slot, ignoring pause and ``tready``. Returns are sent as for a normal
departure, so the upstream stages drain without any change.

Reset
-----

Reset clears all control state. RAM contents are not reset. Free lists hand
out never-used addresses from a counter before recycled ones, so no RAM
initialization pass is needed.

Budgets
-------

=====================================  ==========  ==================================================
Budget                                 Figure      Basis
=====================================  ==========  ==================================================
zero-load class-0 latency              32 cycles   ingress and IM write 4, allocation 5, read and
                                                   correct 3, CM 7, OM and egress 7, slot alignment
IM-CM-IM credit loop                   18 cycles   1 reserved and 9 class-share cells give 10 credits
CM-OM-CM credit loop                   14 cycles   1 reserved and 6 class-share cells give 7 credits
link rate                              192 Mc/s    one cell per two cycles at 384 MHz
logic per cycle                        2.604 ns    about two 32-bit adds at the slow corner
=====================================  ==========  ==================================================

The credit loops were measured cycle by cycle by the slot monitor
(``dv/bind/flo_slot_mon.sv``, described in ``dv/tests/README.rst``) in
``make test`` runs of the lines named below. The IM-CM-IM loop runs from the
stage-D charge of a cell to its return at the dispatcher and from a return
that gives credit to an exhausted location to that location's next charge.
The CM-OM-CM loop runs from the CM scheduler's pick to the OM return at the
scheduler and on to the next pick. The figures are the smallest seen, which
is the pipeline without queueing. The C(2,2,2) and C(8,8,8) runs were made
with a placement rule that was later taken back, which does not touch these
pipelines. At C(8,8,8) no OM location ran out of credit in a way that showed
the return-to-pick step.

============  ===============================  =========================  =========================
Size          Test line                        IM-CM-IM                   CM-OM-CM
============  ===============================  =========================  =========================
``C(2,2,2)``  ``uniform.c222``                 10 + 4 = 14 cycles         10 + 2 = 12 cycles
``C(4,4,4)``  ``uniform``, ``uniform.lag0``    10 + 4 = 14 cycles         10 + 2 = 12 cycles
``C(8,8,8)``  ``fence_line_rate``              10 + 4 = 14 cycles         10 + not reached
============  ===============================  =========================  =========================

A line-rate location needs 7 credits for the IM-CM-IM loop of 7 slots and
6 for the CM-OM-CM loop of 6 slots. It holds 10 in a CM (the reserved cell
and 9 pool cells under the summed ``CM_LOC_CAP``) and 7 in an OM (the
reserved cell and the class share of 6), so neither loop limits a single
flow, with 3 and 1 cells to spare. At imbalance factor 1 every cell of
``unbalanced.w100.c444`` took exactly 10 cycles from charge to return in both
loops, so no cell waited in a CM or OM location there.

Stage latencies
---------------

The stages are built to the cycle counts below, measured in the unit tests
and at the top level. Cycle 0 is the cycle in which the first beat of a cell
is accepted at its input port.

=======================================================  =====================
Step                                                     Cycles
=======================================================  =====================
header to admission request (``adm_vld``)                1
second beat to bank write                                1 or 2, next write cycle
bank write to dispatcher (``enq_vld``)                   1
``enq_vld`` to grant (``gnt_vld``)                       5
grant to first beat on the CM link                       3
first beat into the CM to first beat out                 6
first beat into the OM to first beat on ``m_axis``       7
credit return issued to delivered (``flo_credit``)       2
return at the dispatcher to the first grant it allows    5 or 6
=======================================================  =====================

A class-0 cell at zero load leaves its output port 24 to 25 cycles after its
first beat was accepted, at every size tested, C(8,8,8) included.

Dispatcher pipeline
-------------------

The dispatcher runs four stages over two slots, and a new matching starts
every slot. Stages A and C work in write cycles and stages B and D in read
cycles, so the matching of one slot is in stage D while the next slot's is in
stage B.

=====  ======  ================================================================
Stage  Cycle   Work
=====  ======  ================================================================
A      write   Picks from the registered tables one pinned candidate per bank,
               class and CM and one free candidate per bank and class by round
               robin, and the class-0 turn queue of each bank. Picks the link
               that an urgent free candidate will claim. Registers the link
               order by load.
B      read    Runs the class-0 pass on the candidates as stage A read them.
               Beside the pass, corrects every candidate for the matching in
               stage D and admits the banks offering each location up to its
               grant budget. Keeps only the class-0 grants that the correction
               confirms, and hands the corrected requests to stage C, those
               of class 0 with the pinned requests of the other classes.
C      write   Runs the pass for the other classes, highest class first, and
               selects the granted queue of each bank.
D      read    Updates the pin table, the queue counts and the credit
               counters, and registers the grants.
=====  ======  ================================================================

The CM enables from the fence unit are registered at the dispatcher's input.
Stage A and the spread flags of the credit block read that register, so a
fence request reaches the candidates one cycle after the fence unit drops the
enable.

Stage A reads the tables before the grants of the matching in stage D are
written, so that matching is the only one the correction must cover. A
candidate that is the queue its bank was
granted in stage D is kept only if the queue has a second cell and the link
is the same. For a multicast queue the second cell is the one after the head,
which has its own OM set. Stage A therefore also reads the OM set of that cell
and its room on every link, assuming that the head goes there, which needs
two cells in each crosspoint bank that both cells write. A kept candidate is
granted with that set.

Otherwise only the stage-D grant on the candidate's own link can take its
room, and only in a crosspoint bank that both write. For a class-0 unicast
candidate the correction is exact per resource. It is dropped when that
grant went to its own location (the same port and class, from any bank) and
the location lacks credit for two cells, or when that grant took a pool cell
and the bank has no pool cell left after it, or none of the class-0 share
when the grant was of class 0 too. A location with no cell in the
candidate's CM takes its reserved cell and no pool, so no grant of another
location drops it. Each grant carries a flag that says whether it took a
pool cell, which is set unless its location was empty in its CM. Every other
candidate that writes a crosspoint bank that the stage-D grant on its link
also writes is kept only with credit for two cells in every crosspoint bank
it writes. This two-cell rule also spreads the cells for one OM over the
links. The exact rule for every class lowered ``uniform.c222`` to 0.9844,
0.9919, 0.9915 and 0.9892 on seeds 60, 1, 2 and 3, against 0.9930, 0.9894,
0.9949 and 0.9935 with it for class 0 only.

Stage A also registers the room of every location under the summed
``CM_LOC_CAP``. That read misses the pool cells of the matching in stage D,
which are charged at the end of stage B, so stage B takes off every stage-D
grant of the location that took a pool cell, on any link, and the rest is the
location's budget for the slot. A bank counts as offering the location when
its candidate would take a pool cell and is not the queue of its stage-D grant
without a second cell. These terms come from registers and the stage-D grant
alone, not from the credit tests of the correction. The banks offering the
location are admitted in order from a pointer per location until the budget is
spent, and for a class-0 location an urgent bank goes ahead of the others. The
pointer passes the last bank admitted whether or not the matching grants it,
so a bank that loses its link or its bank to another class does not keep the
location from the others. A candidate that is not admitted keeps only the
links on which its grant would take no pool cell, that is a CM where its
location is empty and which the stage-D grant did not just reach. A multicast
cell needs the admission of its multicast location in every OM of its set. A
location with room for n cells after the stage-D grants admits every bank, so
the budget costs nothing away from the cap. The admission sits beside the
correction and adds one term to each corrected request. At m = 8 the
dispatcher still meets 384 MHz, with 66 ps of setup slack.

Each pass has a sub-pass for pinned queues and then one for free queues. Each
sub-pass is a wrapped wavefront of m diagonal steps over banks (rotated every
slot) and links (ordered least loaded first). The free sub-pass moves the
banks that have a free request to the top, whether or not the pinned sub-pass
took them, so that a lone free request meets the least-loaded link first.

The queue that a grant selects is computed for every level and link from the
registers of stage B, beside the pass, so a grant of stage C only selects it.
Stage C maps the grants back through copies of the bank rotation and the link
order taken at the end of stage B.

The ``resync`` input reaches the credit counters through a register, so a
resynchronized CM has its counts cleared a cycle after the request. The CM is
then drained and out of service, and the fence unit enables it again only
some cycles later, so no charge or return for it falls in that cycle and the
counts stay exact.

A class-0 grant that the correction does not confirm is dropped, and its bank
and link are offered to the second pass. For example, bank 0 holds one class-0
cell in queue q and is granted q on link 1 in slot s. In slot s+1, stage A has
not yet seen that grant and offers q again, and the class-0 pass grants q on
link 1 once more. The correction finds that q has one cell and drops the
grant. Every class-0 request that the correction confirms is offered again in
the pinned sub-pass of the second pass, beside the pinned requests of the
other classes, and a bank granted a link there gives it to class 0 when its
class-0 request was confirmed on that link. The class-0 requests have no
priority over bulk requests of other banks in the second pass, and a bank
keeps its bulk requests beside them, so that it is not left idle when the
links of its class-0 requests are taken.

Each bank also has a class-0 turn, the first eligible class-0 queue, pinned
or free, from a turn pointer. A pinned queue is eligible with credit in its
own CM while that CM is in service, a free one with credit in some CM in
service, and a held queue is not eligible. The pointer passes a queue
only when that queue is granted as the turn, so a queue is the turn after at
most one turn of each other eligible class-0 queue of its bank. A turn can
take two grants, when a grant of the second pass leaves the pointer on the
queue for one more slot and its second cell is granted there. A grant of
the turn queue in the first pass of an urgent bank is registered per row at
the end of stage B and mapped back to its bank in the next stage A, which
already passes that queue, so the pointer stays off the path from the pass.
Any other grant of the turn queue moves the pointer in stage D.

The urgent count of class 0 is kept per bank and follows the turn. It rises
in every slot in which the bank has a turn queue and the matching does not
grant it, whatever removed its offer, and only a grant of the turn queue
clears it. A slot whose turn queue is the queue granted in stage D with no
second cell does not count, because that cell is already granted. Grants of
the bank's other class-0 queues neither clear nor raise it. At
``URGENT_SLOTS`` (64 by default) the bank is urgent. It then offers the turn
queue alone in class 0, and that queue claims its pinned link, or the least
loaded of its free links, ahead of every request of the first pass that is
not itself an urgent claim. When the correction drops an urgent claim, its
link stays idle in the second pass, and a free claim takes the same link
again in the next slot if it still has credit there. The stage-D grant it
then meets has nothing on that link, so it can no longer take the claim's
room. The bound that follows is given in the interface specification
(Latency). A class-0 multicast candidate keeps the two-cell rule of the
correction, so a bulk grant to its OM on its link can drop it until its bank
turns urgent and its claim meets an idle link.

Above class 0 the urgent count is kept per bank and class for free queues.
A free queue that has waited ``URGENT_SLOTS`` slots claims its least loaded
link ahead of the pinned queues of its class, and its grant still needs the
correction's confirmation. The bank of an urgent queue offers none of its
pinned queues in the second pass, and when the class-0 pass has taken the
claimed link, the urgent queue asks for its other links in the free sub-pass,
which meets them least loaded first.

A pinned, backlogged queue whose CM has had no credit for it while another
in-service CM had credit is held after ``HOLD_SLOTS`` slots (5 by default) and
avoids its old CM at its next placement. A slot does not count toward the hold
when the location is at its summed cap and has cells in more than one CM,
because a move would give the queue only the reserved cell of another CM and
cost it a drain, while the banks sharing the location take turns at its
room.

The bank rotation, the tie order of the links and the round-robin pointers
of each dispatcher start from values set by its IM number. The number comes
in on the input ``module_id``, tied to a constant in ``flo_top``, and not as a
parameter, so the r dispatchers are one module for the simulator, lint and
synthesis.

The pipeline is modelled cycle by cycle in Murphi (``dv/murphi/disp_pipeline.m``,
``make model``) with one IM of two banks, two CMs, two classes and one OM.
Bank 0 holds two class-0 queues, one of them with a location that takes a
single cell, and bank 1 holds a class-1 queue. Both passes, the retry, the
correction, the class-0 turn and urgent count, and the urgent claims with
the idle link and the kept link follow the RTL. The model checks credit,
placement on one CM, the correction and progress, and it checks the class-0
bound of the interface specification on queue 1: when stage A finds it with a
cell and credit, it is granted in the matching of at most
2 * (``URGENT_SLOTS`` + 4) such slots, with ``URGENT_SLOTS`` at 1. It leaves
out multicast, the fence, the hold rule, the pool shared between locations
(so the correction drops a class-0 offer only for a grant of its own
location), the summed cap and the links, and a return takes one cycle. To
keep the run within five minutes, bank 0's pinned candidates share the
round-robin pointer of its free candidate, and the bound is not checked on
queue 0.

``make model`` finds no error, progress included, in 767,081 states, in
186 s and 65 MB. The dispatcher unit line ``im_disp.model`` holds
the cases that the model found on earlier rules at m = 4: a free class-0
cell whose location has credit for one cell beside bulk grants to its OM on
every link (``model_hits``), a free class-0 queue with credit beside a pinned
class-0 backlog and a queue whose location sits at its summed cap
(``model_count``), two such free class-0 queues of one bank (``model_pair``)
and a class-0 queue beside one parked on a CM out of service
(``model_fenced``).
