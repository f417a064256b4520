Formal proofs
=============

The correctness of the fabric rests on exact credit counts, on a queue having
cells in at most one center module, on every cell leaving each store exactly
once and in order, and on bounded service. These are proved in SymbiYosys,
one unit at a time, at C(2,2,2) with two classes (the egress with four). Of
the eighteen properties that ``make formal`` checks, the dispatcher's
class-0 bound for any queue is undecided at its limit (a listed known issue),
six others are proved only to a bound, the class-0 bound for a pinned queue
among them, and ``make formal-induct`` proves three of those six without a
bound: the OM bank's and the dispatcher's credit and one-CM properties. Each
unit has a harness in
``dv/formal`` that instantiates the unit, drives its inputs freely within the
rules of its interface, keeps a shadow count of what has been sent and not
yet returned, and checks the invariants as immediate assertions.

``make formal`` runs every job and fails on any result other than a pass, an
undecided proof or a time-out included. ``make formal-induct`` runs the
k-induction of the three cell stores, of the dispatcher and of the fence with
the credit counts, which take too long for CI, and the cover jobs that
measure how many cycles the dispatcher's bound must reach and show that the
fence's resynchronization is reached. ``make formal-deep`` runs the bounded
check of order from source to destination on the whole fabric, whose bound
no solver reaches in CI time. Both targets are outside CI. Every target
fails in the same way, except for a job named in
``dv/formal/known_issues.txt``, whose failure is reported as listed. The list
names a job by its path under ``dv/formal`` without ``.sby``
(``im_disp_free``, ``induct/cm_bank``, ``deep/top_order``), because the
bounded and the induction job of a store share a file name. A listed job
that passes is reported too.

Every proved invariant is also written as concurrent assertions in a bound
checker that the top-level testbench loads (``dv/tb/tb.f``), so it is checked
in every top-level test at every size tested.

==================  ==========================  ==============================
Harness             Unit                        Twin in the top-level tests
==================  ==========================  ==============================
``fv_im_disp``      ``flo_im_disp``             ``flo_im_disp_inv``,
                                                ``flo_im_disp_room``,
                                                ``flo_im_disp_wait``
``fv_cm_sched``     ``flo_cm_sched``            ``flo_cm_sched_inv``
``fv_credit``       ``flo_credit``, both        ``flo_credit_chk``
``fv_om_tag``       ``flo_om_tag``              ``flo_om_tag_inv``
``fv_cm_bank``      ``flo_cm_bank``             ``flo_cm_bank_inv``
``fv_im_store``     ``flo_im_store``            ``flo_im_store_inv``
``fv_om_bank``      ``flo_om``                  ``flo_om_bank_inv``
``fv_egress``       ``flo_egress``              ``flo_egress_inv``
``fv_im_credit``    ``flo_im_credit``           ``flo_im_disp_inv``
``fv_im_queue``     ``flo_im_queue``            ``flo_im_disp_inv``
``fv_fence``        ``flo_fence``,              ``flo_fence_inv``
                    ``flo_im_credit``
``fv_top_order``    ``flo_top``                 ``flo_order_inv``
==================  ==========================  ==============================

The twin of the dispatcher's class-0 bound, ``flo_im_disp_wait``, walks
every class-0 queue in every slot, so it is checked only in test lines with
``+disp_bound`` (``class0_latency.short``, ``class0_free_queue`` and
``hot_spot`` at C(4,4,4)). It allows a queue one turn of ``URGENT_SLOTS`` + 4
slots for itself and one for each grant of another class-0 queue of its bank
during its wait. ``flo_fence_inv`` also checks the two
latencies that the fence proof assumes (abstraction 14).

Properties
----------

Credits plus occupancy equal capacity. At the IM to CM boundary, the
dispatcher's count of every CM location (CM j, OM o, port, class, unicast or
multicast) equals the copies granted to it and not yet returned, and never
exceeds one reserved cell plus ``CM_LOC_CAP``. The pool and per-class pool
counts of every CM bank equal the sum of ``max(0, k - 1)`` over its locations
and stay within the pool and the class caps. At the CM to OM boundary the same
holds for the counts that each CM output scheduler keeps of the OM locations
of its (CM, port) banks, with the OM caps. After a lost return a count
exceeds its cells by the returns lost, until the location's repair clears
it. The scheduler picks no cell for a location under repair, clears it only
with none of its cells held or on the way, and then takes exactly that
location's pool cells off its bank and class counts. Every location whose
count a lost return left too high is under repair. The cover job
``cm_sched_reach`` reaches the clear of such a location in step 18, so the
repair is not proved vacuously.

One center module per queue. For every IM queue, the copies granted and not
returned sit in one CM only, that CM is the queue's pinned CM, and the
queue's in-flight count equals their number.

Nothing lost or duplicated. Each return network delivers every return exactly
once, to its own destination, exactly two cycles after it was issued, with its
own payload. The OM tag FIFO of each (port, class) returns every tag once and
never overflows. The IM queue store, a CM bank and an OM bank each read every
stored cell once and never reuse the address of a cell that is still stored.
In the OM a bank write always takes a free address and a release always frees
a stored one.

Order. A watched tag leaves the OM tag FIFO exactly when every tag pushed
before it has left, with pushes of one cycle ordered by link. A watched cell
leaves its CM location after every earlier cell of that location and before
any later one. The same holds for a watched cell in its IM queue and, in the
OM, for a watched cell in its (port, class) queue, from the bank write to the
release of its address.

Resynchronization. A fence that repairs a lost return ends with a
resynchronization of the fenced center module j. In the cycle after it, every
count that the dispatcher keeps toward j is zero: the location, pool,
class-pool and load counts of ``flo_im_credit`` and the in-flight count of
every queue of ``flo_im_queue`` that is pinned to j. While no return of j has
been lost since its last resynchronization, every location count and in-flight
count toward j equals the copies granted to j and not yet returned, and after
a loss each is at least that number. The resynchronization therefore makes the
credit invariant hold again. At all times the summed pool count of every
location over the center modules equals the sum of ``max(0, k - 1)`` over its
per-module counts, so a resynchronization takes back exactly the pool cells of
j, and a queue holds copies in its pinned module only. Of the load count of a
module only the clearing is proved here. With its sum over the twelve location
counts of the module as an invariant, the credit job was stopped at its 300 s
limit twice. Its exactness is proved in the dispatcher's induction, through
the cell count of each crosspoint bank but without resynchronization, and
across resynchronizations it rests on ``a_load`` of the twin.

The fence asserts the resynchronization of j only when j is drained. In that
cycle no copy of the input module is on a link toward j, in j or on the
return network, and j gets no charge and sends no return. The fence first
waits for the CM to report every OM location of j repaired, then for
``GUARD`` (17) cycles with j disabled, which covers the charges and link
cells still in flight, and then ``SETTLE`` (12) cycles of j reported empty,
which cover the returns. This is the condition that the two count proofs
above assume (abstraction 12), so with them it gives the result for the
dispatcher. The fence job of ``make formal`` proves the condition alone.
The job ``fence_counts`` of ``make formal-induct`` proves it in one slice
with ``flo_im_credit``, whose location, pool, class-pool and load counts
toward j are then zero in the next cycle and exact again until the next
loss. The in-flight counts of ``flo_im_queue`` are not in that slice, and
for them the result follows from the condition and ``fv_im_queue``.

Progress. In a CM output scheduler, a class-0 request that stays eligible (a
cell waiting and room at its OM location) is picked within
``MODULES * (MOD_PORTS + 1)`` read cycles, which is six slots at C(2,2,2). The
bound is reached, so it is exact. At the egress, no cell of a bulk class is
dequeued while class 0 is eligible, and a class-0 cell that is queued and not
paused is dequeued within ``2 * READY_GAP + 7`` cycles while ``tready`` is
never low for more than ``READY_GAP`` cycles in a row. The proof fixes that
gap (``READY_GAP`` in ``fv_egress``) at two, which gives 11 cycles. The exact
bound is lower and does not grow as this formula does. Run with the bound
lowered, the job proves 7 cycles and fails from reset in 13 cycles with 6, and
with the gap at 3 and 4 (depth 24 at 4) it proves 11 and 13 cycles and fails
from reset in 17 and 19 cycles with 10 and 12. No formula of the gap was
proved for every gap, so the proof and its twin keep ``2 * READY_GAP + 7``,
which holds at the three gaps measured. Both results hold for every quantum
and for any pause of the other classes, because eligibility alone makes class
0 the owner of a slot, and while its pending limit or the room holds it the
port waits. While no class-0 cell is queued, a bulk class that is queued, not
paused and has a positive deficit is dequeued before more than ``CLASSES - 2``
cells of other classes (two at four classes), whatever the quanta, lengths and
``tready``. A bound of one fails from reset within six cycles, so two is
exact.

For a class of quantum Q, let D(Q) be the largest ``Q * 2^j``, j of 0 or more,
that is at most Q or ``MAX_PAYLOAD - 1``, whichever is larger. D(Q) is Q for Q
of 60 or more and at most 119 below. Every deficit lies between
``1 - MAX_PAYLOAD`` and D(Q). A deficit falls below zero only by the ``LEN``
of a cell served from a positive deficit. A refill by one quantum leaves at
most Q. A refill by ``2^(j+1)`` quanta finds a deficit of at most
``-Q * 2^j``, or ``2^j`` quanta would have been enough, so it leaves at most
``Q * 2^j``, and that is at most ``MAX_PAYLOAD - 1`` because the deficit was
above ``-MAX_PAYLOAD``. Both ends are reached from reset, the lower in 2
cycles and D(Q) above Q in 6. A round is a slot in which an owner without a
positive deficit is dequeued, after a refill or, for a class of quantum 0,
with its deficit kept. A slot in which the pending limit or the room holds the
owner is no round, because nothing changes until the owner goes. A write cycle
in which some class is eligible, the room is free and no eligible class is at
its pending limit always dequeues a cell, so a refill never costs a slot.

A bulk class that waits (queued, not paused and not dequeued) takes part in at
most ``1 + floor((MAX_PAYLOAD - 1) / Q)`` refills before it is dequeued,
because each raises its deficit by at least Q from above ``-MAX_PAYLOAD`` and
the refill that makes it positive is its last. The proof states this as a sum:
the quanta added to the class while it waits never exceed
``D(Q) + MAX_PAYLOAD - 1``. Between two rounds every bulk class d is dequeued
at most D(Q(d)) times, since each of its cells costs at least one byte of a
deficit that is at most D(Q(d)) when the round starts, and a class of quantum
0 once. Both hold with class-0 traffic and any pause of the other classes,
because a round needs class 0 to be idle. They count rounds and cells, not
cycles. Over R rounds at most ``(R + 1) * D(Q(d))`` cells of every other bulk
class d therefore go first. A class whose quantum is at least ``MAX_PAYLOAD``
takes part in one refill, so at most ``2 * D(Q(d))`` cells of each other bulk
class d precede it. A quantum of zero never raises the deficit, so once the
deficit of its class is 0 or less, the class gets a slot only when no eligible
class has a positive deficit or a nonzero quantum, and beside a class with a
quantum it can wait without bound.

In the dispatcher, a class-0 unicast queue is eligible in a slot when stage a
finds it with a cell and credit for one cell (``cred1``) at a center module
in service, its pinned module if it has copies in flight. The interface
specification bounds its wait in eligible slots in a row up to the matching
that grants it, and the take follows one stage-a slot later. The jobs
``im_disp_free`` and ``im_disp_pinned`` check this bound with
``URGENT_SLOTS`` at 1 (abstraction 16), for every eligible queue and for a
pinned one alone, with returns free and every module in service. Besides the
watched queue, one other class-0 queue of its bank, chosen in reset, may
hold cells, so k is 1 and the bound is ``2 * (URGENT_SLOTS + 4) + 1`` = 11
eligible slots to the matching and 12 to the take. The other bank is not
restricted. No further fairness assumption is needed to state it, because
the queue keeps its cell and its credit in every counted slot. Both jobs run
32 cycles from reset, in which the watched queue can be eligible in every
slot after its first cell and reach a wait of 13. With the bound one slot
tighter, ``im_disp_free`` fails in 30 cycles (in 888 s) on a free queue
taken after exactly 12 eligible slots, so the bound is reached.

Results
-------

Times are the wall-clock times of each job in one run of ``make formal`` with
``FORMAL_PARALLEL=1``, with Yosys 0.69 on the development machine while it
ran about 30 other jobs on eight cores at a lower priority than theirs. The
run took 1,035 s and 305 s of CPU time. Every job passed except the CM bank's,
which reached its 300 s limit in the eleventh of its 12 cycles and failed the
target. Run again by itself under the same load, it passed in 68 s (59 s of
CPU), which is the time given. The dispatcher's bounded job, whose harness
has changed since, passed in 49 s (24 s of CPU) when run again by itself. The
whole target therefore needs about twelve CPU-minutes, seven of them in the
three egress jobs below. Each job has the time
limit in its ``.sby`` file, at least five times its time alone, and a job
that runs past it fails the target. In ``make ci`` a job's limit starts when
it holds one of the job slots that the targets share, so its wall time is
close to its CPU time. A bounded proof covers the given number of cycles from
reset.

The three egress rows were timed alone, one job at a time, on two cores. Each
runs its base case and its induction side by side, in 99, 145 and 200 s of
CPU time. The class-0 row also proves that no bulk cell is dequeued while
class 0 is eligible, and the DWRR row that a write cycle in which every
eligible class may go dequeues a cell.

The last three rows were timed alone, one job at a time, on the same machine
under a similar load. The class-0 job for any queue proves steps 0 to 30 and
is stopped undecided at its limit in step 31, the first in which a wait of
13 slots can occur, so it fails the target and is listed in
``dv/formal/known_issues.txt``. The job for a pinned queue passes in 55 s.

========================  =============  ============  ===============  =================  ======  ======  =====
Property                  Scope          Abstraction   Engine           Depth              Result  Time    Limit
========================  =============  ============  ===============  =================  ======  ======  =====
IM to CM credits          flo_im_disp    1, 2, 3       smtbmc yices     bounded, 10        pass    49 s    900 s
one CM per queue          flo_im_disp    1, 2, 3       smtbmc yices     bounded, 10        pass    49 s    900 s
CM to OM credits, repair  flo_cm_sched   1, 2, 4       smtbmc yices     k-induction, 4     pass    6 s     120 s
OM location repaired      flo_cm_sched   1, 2, 4       smtbmc yices     cover, 24          pass    6 s     600 s
class-0 service bound     flo_cm_sched   1, 2, 4       smtbmc yices     k-induction, 4     pass    6 s     120 s
class-0 service bound     flo_egress     1, 10         smtbmc yices     k-induction, 16    pass    73 s    900 s
bulk-class turn bound     flo_egress     1, 10, 11     smtbmc yices     k-induction, 16    pass    95 s    900 s
DWRR rounds and shares    flo_egress     1, 10, 13     smtbmc yices     k-induction, 6     pass    176 s   900 s
return delivery           flo_credit     1             smtbmc yices     k-induction, 20    pass    5 s     120 s
tag FIFO order and count  flo_om_tag     1, 5          smtbmc yices     k-induction, 4     pass    8 s     120 s
credits across resync     flo_im_credit  1, 2, 12      smtbmc bitwuzla  k-induction, 1     pass    67 s    900 s
in-flight across resync   flo_im_queue   1, 12         smtbmc bitwuzla  k-induction, 2     pass    24 s    900 s
CM bank order and reuse   flo_cm_bank    1, 5, 6       smtbmc yices     bounded, 12        pass    68 s    900 s
IM queue order and reuse  flo_im_store   1, 5, 7, 8    abc bmc3         bounded, 15        pass    65 s    900 s
OM bank order and reuse   flo_om         1, 5, 7, 9    abc bmc3         bounded, 16        pass    169 s   900 s
drained at resync         flo_fence      1, 14         smtbmc bitwuzla  k-induction, 1     pass    5 s     120 s
class-0 grant, any        flo_im_disp    1, 2, 3, 16   smtbmc yices     bounded, 32        fail    600 s   600 s
class-0 grant, pinned     flo_im_disp    1, 2, 3, 16   smtbmc yices     bounded, 32        pass    55 s    1800 s
========================  =============  ============  ===============  =================  ======  ======  =====

The cell-store jobs of ``make formal`` are bounded. Their k-induction runs in
``make formal-induct`` (``dv/formal/induct``), on the same harnesses with the
shadow invariants below enabled (``-DINDUCTION``). Earlier runs of it were
stopped undecided after 10 to 25 minutes. Two faults of the CM and IM
harnesses made the step harder than it needs to be. The total of stored cells
was the sum of the per-location counts in a register too narrow for it, so the
step had to rule out states with a wrapped total by counting cells along the
lists. The number of used addresses was a population count, and its change at
a free address that the solver does not know is again a counting argument. The
total is now wide enough, and the population count is gone, because the
free-space relation needs only the counters. The invariants are also gathered
in four groups, and each of four jobs asserts one group while it assumes all
four in the cycle before (``INV_GROUP``). This is sound, because the four
steps together make the induction step of the conjunction, and every job
checks the base case. The OM bank, whose harness had neither fault, closed
once its invariants were split this way. In the IM store and the CM bank the
places of the cells of a queue or location are tied together through the
predecessor of each cell, which the harness records when the cell is linked,
and the oldest cell through the head register. This replaced an inverse map
of 2,560 entries in the IM store and a pairwise comparison of every two
addresses in the CM bank.

=========================  ============  ===============  ==============  ======================  ===========
Property                   Scope         Engine           Depth           Result                  Time
=========================  ============  ===============  ==============  ======================  ===========
OM bank order and reuse    flo_om        smtbmc bitwuzla  k-induction, 1  pass                    1,462 s
IM to CM credits           flo_im_disp   smtbmc both      k-induction, 1  pass                    805 s
one CM per queue           flo_im_disp   smtbmc both      k-induction, 1  pass                    805 s
CM bank order and reuse    flo_cm_bank   smtbmc bitwuzla  k-induction, 1  undecided, bounded 12   over 1,800 s
CM bank groups 0, 1, 3     flo_cm_bank   smtbmc bitwuzla  k-induction, 1  pass                    up to 400 s
IM queue order and reuse   flo_im_store  smtbmc both      k-induction, 1  undecided, bounded 15   over 1,800 s
fence and credit counts    flo_fence     smtbmc bitwuzla  k-induction, 1  pass                    106 s
fence resync reached       flo_fence     smtbmc bitwuzla  cover, 40       reached in cycle 33     30 s
=========================  ============  ===============  ==============  ======================  ===========

``fence_counts`` proves the fence and the credit counts in one slice
(abstraction 14). It needs helper invariants that tie the fence's guard and
settle counters to the cycles since the module was last enabled, and the
copies of the model to the shadow of ``fv_im_credit``. At depth 4 with fewer
of these invariants it passed in 351 s. ``fence_reach`` shows that a
resynchronization after a lost return is reached, in cycle 33, so the drained
condition is not met vacuously. Each has a limit of five times its time or
more. Since the credit block registers the ``resync``
request, the slice clears its shadow counts a cycle later as well and asserts
that the module is still drained in that cycle, which the cycle the fence
keeps the module out of service after the clear ensures. With the repair of
the OM locations ahead of the clear, it passed in 106 s and ``fence_reach``
in 30 s, the two side by side. The dispatcher's induction keeps the
registered request clear as part of its count group, because its harness
never resynchronizes.

``make formal-induct`` runs its jobs one after another. Those that pass took
about 40 minutes together (the OM bank 1,462 s, the dispatcher 805 s and the
fence 106 and 30 s). The CM bank's and the IM store's inductions do not
pass and are listed in ``dv/formal/known_issues.txt``. The CM bank's address
group and the four groups of the IM store run to their limit of 30 minutes
each (the IM store with about 6 GB), and ``induct/im_disp_reach`` reached
its covers in 281 s on the RTL of 1.0, so the target can take up to about
three and a half hours.

The OM bank's four jobs took 232, 638, 403 and 189 s, one after the other with
bitwuzla and yices side by side, and bitwuzla answered first in each. Each job
has a limit of 30 minutes. The dispatcher's six jobs, one after the other and
one solver at a time, took 96, 146, 83, 67, 237 and 176 s, and each has a
limit of 15 minutes. In the CM bank, the counts and pipeline group passed in
218 s with the pairwise form. With the predecessor form, the
address group was stopped undecided at its 30-minute limit with bitwuzla.
Split in two halves (``INV_GROUP`` 4 and 5), the predecessor half alone was
stopped undecided at a 15-minute limit with bitwuzla, and again at a 10-minute
limit with yices and the memories mapped to flip-flops. Property-directed
reachability (abc pdr) on the bounded harness, which needs no written
invariants, was stopped after 10 minutes without an answer. With bitwuzla
alone and the current harness, the counts group then passed in 147 s, the
list group in 400 s and the free-list group, which had never run, in 373 s,
each under 0.25 GB. The address group was stopped undecided again, at a
25-minute limit, so the CM bank stays bounded at 12 cycles. The IM store holds 138
addresses against the CM bank's 24, and its model for SMT is 79 MB. Before
the population count was removed, a single job with every invariant and the
predecessor form ran 13 minutes in its induction step without an answer and
was stopped. Its four-group job does not fit in 2.5 GB, the share of memory
that one proof may take on the development machine. With both engines side
by side, as in its ``.sby`` file, the job was stopped at 2.56 GB 57 s after
its solvers started. With bitwuzla alone the base case passed in groups 0
and 1 (57 and 60 s), and the induction step was stopped at 2.88 and 3.0 GB
after about two minutes. The induction step of group 0 alone with yices,
without unrolling the memories, was stopped at 2.55 GB after 42 s. Run
again with the memory it needs, both engines side by side, group 0 passed its
base case with yices and its induction step was undecided at the 30-minute
limit of the job, with about 6 GB in all. Group 1 was stopped undecided
after 11 minutes of its induction step, and groups 2 and 3 were not run. The
IM store therefore stays bounded at 15 cycles.

The IM store bound of 15 cycles covers up to seven enqueues and the dequeues
between them, far from the 138 writes that address reuse needs. The OM bound
of 16 cycles covers up to eight cells per link, half a bank. Because an OM
bank hands out its lowest free address, a freed address is taken again within
the bound, but a full bank is not reached. The CM bank bound of 12 cycles does
not reach address reuse, which needs 24 writes. For all three stores the
shadow invariants are also checked by their twins in every top-level test,
which do reach reuse and full banks. The dispatcher harness holds reset for
two cycles, because the dispatcher registers its caps, so eight of its ten
cycles in ``make formal`` carry traffic. That bound covers reset, enqueues
and the first grants with their charges and returns, but no location holding
a second cell and no queue moving to another center module. The cover job
``induct/im_disp_reach`` finds the first location with two cells at a cap of
one, and the first with three at a cap of two, in cycle 12, and the first
queue granted to a second center module in cycle 14, so a bound of 15 cycles
would be needed to cover both. Neither engine reached it: runs to 16 cycles
with yices and with abc bmc3 were stopped in the 13th cycle after 13 minutes.
The abc engines need the memories mapped before they run, because reads past
the end of a FIFO of a depth other than a power of two leave undefined bits.
The bounded job therefore stays in ``make formal`` as a quick check, and the
dispatcher's invariants are proved without a bound by ``induct/im_disp``.

The dispatcher closes by k-induction at depth 1 once every grant in the
matching pipeline is tied to the room of the CM bank locations it will be
charged to (see Helper invariants). Without those invariants its counts fail
induction, and a single job with them ran 14 minutes with bitwuzla and 9
minutes with yices without an answer. The invariants are therefore split into
six groups as for the cell stores (``INV_GROUP``): the location counts
against the shadow, the pool and class-pool counts, the load, the queue and
member FIFO state, the candidates of stage b, and the grants of stages c and
d. Stated over the shadow, the pool and load groups ran past 4 minutes with
yices without an answer. They are stated over the location counts instead,
which the first group ties to the shadow, and the load through the cell count
of each crosspoint bank (``bank_reg``), and they run with bitwuzla. The other
four groups run with yices.

Abstractions
------------

1. Each unit is proved alone, at C(2,2,2) with two classes (the egress with
   four), from one reset.
   Its inputs are free apart from the interface rules below.
2. The cap registers take any value during reset and keep it afterwards. The
   twins in the top-level tests compare occupancy with the largest cap seen
   since reset, because a cap lowered at run time leaves cells above it.
3. The dispatcher's environment enqueues one cell per bank in the read cycle
   of a slot, to a queue with fewer than ``IM_CLASS_SHARE + 1`` cells, with a
   non-empty member set exactly for multicast. Returns may arrive at any time
   after the grant, any number per cycle up to one per (CM, OM) pair, but only
   for a copy that is granted and not yet returned. This allows earlier
   returns than the links and banks can produce.
4. The scheduler's bank occupancy bits and multicast member maps are free
   inputs. Each OM port returns at most one cell per cycle and only cells it
   holds, and a return may be lost, which takes the cell out of the OM
   without reaching the scheduler. A lost return names its port
   (``lost_ports``), which may also name any other port, and the OM
   reports a location empty only while none of its cells is held or on the
   way. The link and return latencies that the 12-cycle window of a location
   covers are therefore left out, and the job checks the accounting of the
   repair, not its window. ``a_repair_quiet`` of ``flo_cm_sched_inv`` checks
   the window in simulation: no return reaches a location under repair once
   it has read empty for 8 cycles.
5. Cell data is reduced to an identifier: a one-bit tag that marks one
   watched cell among cells tagged zero, or in the CM bank the address that
   the watched cell was written to.
6. The CM bank takes a write only while it holds fewer than ``CM_DEPTH``
   cells, and its scheduler picks only a location with a cell not yet
   picked.
7. The cell store has no contents (``fv_ram_open.sv`` replaces
   ``flo_ram_sp``), so a cell is known only by its address. The next-pointer
   and free-address memories are kept.
8. The IM store's environment follows the rules of ``flo_im_buf``: an
   admission while the pending FIFO has room and while the stored cells and
   the pending admissions, counted at the start of the cycle, are fewer than
   ``IM_DEPTH``, a cell only in a write cycle with an admission pending, and
   a grant only in a write cycle to a queue with a cell not yet granted. The
   admission rule stands for the bank's credit counts, which charge a cell
   when it is admitted. A rule on kept cells alone would allow a cell to take
   an address in the write cycle right after the read cycle that freed it
   into an empty free list, which the free list cannot serve.
9. The OM receives error-free control words. Each link sends a head beat
   followed by a tail beat in the next cycle. The credit rules upstream are
   assumed as no write to a full bank and no tag FIFO overflow. Dequeues,
   their class and the drop flag are free.
10. The egress sees the output module as it is: a non-empty queue stays
    non-empty until it is dequeued, a head holds 1 to ``MAX_PAYLOAD`` bytes,
    and a dequeued cell arrives three cycles later with any poison flag.
    ``tready`` is never low for more than ``READY_GAP`` (two) cycles in a
    row, flush is off, and pause and the quanta are free.
11. For the bulk-class bound no class-0 cell is ever queued, and the watched
    bulk class of each port takes any value in reset and keeps it.
12. The resynchronization harnesses drive ``flo_im_credit`` and
    ``flo_im_queue`` alone, with free charges, grants, returns and
    resynchronizations. A return may be lost, which takes a copy out of its
    module without reaching the unit. A charge takes a location only while
    its room flag (``cred1``) is set. A grant takes a queue with a cell, to
    its pinned module while the queue is not free, and keeps its in-flight
    count within ``MODULES * (CM_CLASS_SHARE + 1)``, which the credit counts
    ensure in the dispatcher. The member set of a multicast grant is read
    from the unit's member FIFO (``mc_omset``). At a resynchronization of j,
    no copy of the input module is in j, and j gets no charge or grant and
    sends no return in that cycle.
13. For the DWRR rounds and shares the watched bulk class is chosen as in 11,
    and class-0 cells are free. The quanta are free, zero included, and held
    from the first cycle on, because the egress samples them in reset.
14. The fence harness drives ``flo_fence`` for both center modules and the
    ``flo_im_credit`` of one input module. Its charges follow 12, and a
    charge toward j comes at most ``CHARGE_LAG`` (8) cycles after the last
    cycle in which the fence enabled j. Each copy is on the input link of j
    at most ``ENTER_LAG`` (15) cycles after that cycle, each output link of j
    takes one copy a cycle, and the return of a copy reaches the input module
    exactly ``RET_LAT`` (2) cycles after the copy left j, or is lost. A lost
    return raises ``cm_lost`` of j in that cycle. The module reports itself
    empty (``cm_empty``) only in the cycle after one in which nothing of the
    input module was stored in it, arriving or leaving. Fence requests,
    ``AUTO_FENCE``, the fatal and idle flags, the CM's ``repaired`` flag
    and losses elsewhere are free. Drop notices are not modelled. The two latencies
    are checked at every charge and link cell by ``a_charge_lag`` and
    ``a_enter_lag`` of ``flo_fence_inv``.
15. The order harness drives ``flo_top`` with free input beats, free
    ``tready`` and no pause. The APB port is idle, so every register keeps
    its reset value, and ``GROUPS`` is 2. Two cells of one (source,
    destination, class) flow, chosen freely, carry a tag (bit 64 of the
    first beat) and a sequence bit (bit 65), clear in the first and set in
    the second. Every other cell has the tag clear. The cell memories are
    kept, because the tag travels in the cell data.
16. For the dispatcher's class-0 bound, ``URGENT_SLOTS`` is 1, every center
    module is in service after reset, and the watched bank and class-0
    unicast queue are chosen in reset and held. Of the other class-0 queues
    of the watched bank only one, also chosen in reset, takes cells. The
    rules of 2 and 3 apply.

The rules that the proofs assume are checked where they are produced. A
return without a matching cell drives a shadow count negative and fails the
count assertions of ``flo_im_disp_inv`` and ``flo_cm_sched_inv`` in the
top-level tests. The OM tag FIFO overflow is checked by ``flo_om_chk`` in the
unit tests and by ``flo_om_tag_inv`` at the top level. The CM bank depth
follows from the room checks of the dispatcher. The enqueue rules of the
dispatcher are those of the IM bank and are not checked at the top level.
The rules of the IM store are checked by ``flo_im_buf_chk`` and its range
error, and the OM's room by its fatal count-range and tag-overflow flags.

Helper invariants
-----------------

k-induction needs the state of each unit tied to the shadow. The harnesses
assert, and so prove, these as well: the ring pointers and entries of the tag
FIFO against the watched position, the pool, class and room registers of the
scheduler against its counts, the distance of the class-0 round-robin pointer
to a waiting request, and in the dispatcher the queue counts, the member FIFO
counts, the per-CM load and the output modules of a grant in its last stage
against the shadow. The egress room and per-class pending counts are tied to
the cells in the output module, the two-cell buffer and the output register,
every DWRR deficit lies above ``-MAX_PAYLOAD`` and at most D(Q), the sampled
quanta equal the quanta, and in a write cycle the rank of every bulk class
and the order of every pair of ranks are those of its deficit (``h_rank``,
``h_ahead``). For the DWRR rounds, the quanta added to the waiting class are
at most its deficit plus ``MAX_PAYLOAD - 1`` (``h_credited``).

The dispatcher's induction also states what each grant in the matching
pipeline will find when it is charged. Stage a reads the room flags in a
write cycle, and the grant is charged in the read cycle three cycles later,
after the grant of the slot before has been charged. Room here is the room of
one CM bank location: a count of zero, or a count of at most
``CM_LOC_CAP`` with the bank's pool below ``CM_POOL`` and its class pool
below the class cap. Room for two cells is the same with one more cell. The
summed cap of a location over the center modules is left out, because
grants in flight may pass it by design, so these invariants do not depend on
how the matching chooses.

=========================  ====================================================
Invariant                  Statement
=========================  ====================================================
candidates                 in the read cycle of stage b, a pinned candidate
                           names a queue with a cell pinned to that CM, and a
                           free candidate a queue with a cell and no copy in
                           flight, each with the output modules of its head
                           cell and its flag for a second cell right
candidate room             every CM that a candidate may take has room for
                           one cell in each of its locations, or for two where
                           the candidate's flag for two is set
next multicast cell        the member set read for the cell after the head is
                           that FIFO entry, and its room flag means room for
                           two cells where it shares a bank with the head
                           and one elsewhere
grants                     the grant of each bank in the write cycle of stage
                           c, and again in the read cycle of its charge,
                           names a queue with a cell, its pinned CM if it has
                           copies in flight and the output modules of its
                           head, with room for one cell in each, and no two
                           banks share a link
setup                      the registered caps follow the held cap inputs, and
                           the load rank is clear or a permutation
=========================  ====================================================

For the three cell stores the induction harnesses keep a shadow of every
address: whether it holds a cell, its queue or location, and its place in
it, counted from the enqueue count of that queue, or its slot in the recycled
list once freed. The invariants, written for the induction jobs only, are:

============================  =================================================
Invariant                     Statement
============================  =================================================
head and tail                 the head and tail register of a non-empty queue
                              name its oldest and newest cell, and the empty
                              flag or live bit matches the count
links                         the next pointer of every stored cell but the
                              newest names the cell one place behind it
predecessor                   the oldest stored cell of a queue is the one the
                              head register names, or in the IM store the
                              pointer just read while a read completes, and
                              every other stored cell is named by the next
                              pointer of the stored cell one place ahead of it
fresh                         no address at or above the fresh counter is used
free list                     every free address below the fresh counter sits
                              in a slot of the free list's window, and every
                              slot of the window holds a free address that
                              names that slot
counts                        stored cells plus free list entries plus
                              fresh addresses equal the depth, and each
                              queue's count and waiting count match the
                              shadow
pipeline                      a granted or picked cell is its queue's head,
                              and the successor read for it (or forwarded)
                              is the next pointer of that cell
OM holders                    a used OM address is exactly one of: written
                              with its tag push pending, queued at its place
                              in its (port, class) tag FIFO, or popped with
                              its release pending
============================  =================================================

The twins of these invariants run in every top-level test: ``a_lists`` and
``a_free_list`` of ``flo_cm_bank_inv`` and ``flo_im_store_inv`` compare the
head, tail, pipeline, successor and free-list registers with a queue model of
the stored and freed addresses, and ``a_bank_state`` of ``flo_om_bank_inv``
compares the used maps, the free address, the tag counts and each tag FIFO
head with the model. ``a_links`` of ``flo_cm_bank_inv`` and
``flo_im_store_inv`` checks that a next pointer is written only at an
enqueue behind a stored cell, at the newest cell and naming the new one,
which together with the successor check stands for the links and
predecessor invariants. ``a_load`` and ``a_total`` of ``flo_im_disp_inv``
check the load of every center module and the summed pool count of every
location against the grants and returns, across every resynchronization,
and ``a_loc_cap`` and ``a_class_cap`` check that the dispatcher's registered
caps follow the cap registers, clamped to the class share, as the credit
proof assumes. ``a_cand_room`` and ``a_take_room`` of ``flo_im_disp_room``
check the candidate, room and grant invariants of the matching pipeline
against the largest caps seen since reset, with resynchronizations and lost
returns.
The class-0 bound of the egress has its twin in
``flo_egress_inv``, with the longest run of ``tready`` low seen since reset
in place of ``READY_GAP``, and the bulk-class bound has its twin there too,
counted only while no class-0 cell is queued. ``a_class0_first``,
``a_bulk_rounds``, ``a_bulk_share`` and ``a_deficit_range`` of
``flo_egress_inv`` check the priority and the DWRR bounds, with the larger of
``MAX_PAYLOAD - 1`` and the largest quantum seen since the last reset cycle
in place of D(Q), because the quanta can be written at run time. Beyond the
proofs, ``a_owner`` and ``a_deficit_step`` follow the owner of every slot and
every change of a deficit by the rules of the interface specification, so
every test checks that a waiting owner holds its port and that no slot with
an owner free to go is left idle.

End-to-end order
----------------

Order per (source, destination, class) is not proved as one property. It
follows from the stage properties above and from three facts of the RTL that
are not proved: the ingress port admits cells into the IM store in arrival
order, every link is a fixed pipeline that carries at most one cell per slot
in order, and a CM output sends the return of a cell in the read cycle that
takes the cell from its CM bank.

Let cells A and B of one (source, destination, class) arrive in that order.
Both enter the same IM queue, which is a FIFO, so B is read and granted in a
later slot than A (IM queue order). Two cases follow.

1. A still has a copy in a CM when B is granted. The queue's in-flight count
   is then not zero, so both copies go to the queue's pinned CM (one CM per
   queue). They travel on the same link from the source IM, so they reach the
   same CM bank location in grant order, and the bank reads A first (CM bank
   order). The CM output sends both on its one link to the destination OM, so
   A is written to its OM bank and its tag pushed first (link order). The
   (port, class) tag FIFO then pops A before B (tag FIFO order and OM bank
   order).
2. Every copy of A has returned when B is granted. A return is sent when the
   copy leaves its CM bank, and returns arrive exactly once after a fixed
   two cycles (return delivery), so A left the CM bank before B was granted.
   Its CM to OM latency is fixed, while B still needs the IM to CM link, at
   least one slot in the CM bank and the same CM to OM latency. A's tag is
   therefore pushed in an earlier cycle than B's, and the tag FIFO pops A
   first.

A queue pinned to one CM cannot overtake itself because its cells share one
link, one CM location and one CM to OM link, each of which keeps order. The
pin changes only while nothing of the queue is in any CM, which is case 2.
For multicast, the argument holds per member OM, and the OM writes a copy to
every member port's bank with one tag per (port, class) in the same cycle.

The order is also checked as one property on ``flo_top`` at C(2,2,2) with
two classes, by ``top_order`` of ``make formal-deep`` (``fv_top_order``,
abstraction 15). Two cells of one flow carry a tag and a sequence bit, and
the assertions require that a tagged cell leaves only at the flow's
destination, that each leaves once, and that the first never leaves after
the second. A bound that covers a cell's transit at zero load (27 cycles on
average for class 0 at C(2,2,2) in the top-level tests) and two IM to CM
credit loops is about 27 + 2 * 18, or 63 cycles. It is out of reach. The
flattened model holds 43,075 cells, 1,529 of them registers and 210
memories, because the tag travels in the cell data and every cell memory
is kept. With yices the assertions held through step 12 (13 cycles, the
first in reset), each step from the tenth on took over a minute, and step 13
was still undecided when the job stopped at its 1,200 s limit (1.9 GB at
most). No cell can cross the fabric in 13 cycles, so the bound reached checks
nothing about order. The job therefore fails, and it is listed in
``dv/formal/known_issues.txt``. A slice that could reach 63 cycles would have
to replace the dispatcher, whose own bound stops at 12 to 13 cycles, by the
rules that its proofs establish, and drop the cell memories as in
abstraction 7 with the tag carried beside the address.

The twin ``flo_order_inv`` checks the same property in every top-level test.
It keeps the second word of the first beat of every unicast cell that
enters, per (source, destination, class), and requires every cell that
leaves to be one that entered after every cell of its flow that left before
it. Cells dropped on the way are skipped, so the check needs the words of a
flow to be distinct, which the reference model's cell identifiers are.

Protocol models
---------------

``make model`` checks the message protocols with rumur, outside CI, besides
the dispatcher pipeline model of the architecture manual. Each model is run
with one thread and a memory limit of 3 GB.

==============  =================================================  ==============  ======  =====
Model           Size                                               States          Result  Time
==============  =================================================  ==============  ======  =====
``protocol.m``  one IM with two inputs, two CMs, one OM port, one  680,763         pass    44 s
                class, three software actions, no fault
``repair.m``    one CM under repair, one OM port with two          1,356,460       pass    29 s
                classes, three faults, three software actions
==============  =================================================  ==============  ======  =====

``protocol.m`` checks pins, credits and the fence without faults:
exclusive occupancy, the in-flight counts, the credits at both boundaries,
that no granted cell is lost or duplicated, the order of a queue, that a
fenced module has nothing in flight, and that the fabric can always drain.

``repair.m`` checks the repair after a lost return. It holds CM k, the IM
that feeds it and one OM port with two classes, so two OM locations that
share the port's bank pool of one cell, each with a cap of one pool cell. A
fault is a cell dropped on the link into the OM with its drop notice, a lost
OM-to-CM return or drop notice, which names both locations, or a lost
CM-to-IM return, which names none. Software may request and clear the fence
at any time. Location 0 may be paused, and its pause ends only once location 1 is
not under repair. The model checks that every count exceeds its cells by
exactly the returns lost since it was last cleared, that a wrong count is
under repair, that no cell reaches a full OM location or pool and no return
a count of zero, and that the IMs' counts are cleared only with nothing of k
in a bank, on a link or on the way back. It also checks that from every
state location 1 can leave its repair while location 0 stays paused, that
the OM locations can always be repaired, in service too, and that a repair
of a fenced module can always end. With the locations cleared only once k is
empty, as in the earlier order, the same model finds a deadlock after 73,501
states: a location whose count is one too high never sends its last cell.

``repair.m`` leaves out the order of cells (``protocol.m`` checks it),
multicast, the other CMs and their traffic, the automatic fence and the last
module in service, the drop notices from CM to IM, the hold rule and reset.
Its time is abstracted. The 12-cycle window of a location is modelled as the
location having no cell on the link and no return or notice on the way
back, which the fixed latencies give (abstraction 4). The guard interval and
the settling of the IMs' counts are modelled as nothing of k being left in a
bank, on a link or on the way back.

Not proved
----------

Order from source to destination is argued above. As one property on
``flo_top`` it is checked to 13 cycles only, which no cell crosses. The IM
bank's admission (``flo_im_adm``) and checks
(``flo_im_check``), the OM's arrival decoding and read path, and the ECC drop
path are in no proof. End-to-end order and exactly-once delivery are checked
in simulation against the reference model.

The wait of a bulk class is bounded in refills and cells, not in cycles.
Class 0 can hold the bulk classes back without limit by design, so a bound in
cycles for them also needs a limit on class-0 traffic, and with free quanta
of up to 4,095 bytes it would run to thousands of cycles. A class of quantum
0 has no bound beside a class with a quantum. The exact class-0 bound of the
egress was found at three values of ``READY_GAP`` only.

The dispatcher's credit and one-CM invariants are proved without a bound only
in ``make formal-induct``, and there without fence, repair or
resynchronization, which the count units cover alone (``fv_im_credit`` and
``fv_im_queue``). ``make formal`` checks them to 10 cycles, which reach no
location with a second cell and no queue that moves between center modules.

The class-0 bound of the dispatcher is proved only to 30 cycles from reset,
with ``URGENT_SLOTS`` at 1 and one other class-0 queue in the watched bank,
so it covers a wait of two turns but not the general case of k other
queues. That case rests on the turn pointer, which passes a queue only when
it is granted, and on the simulation checker ``flo_im_disp_wait``.

The CM bank and the IM store are proved to 12 and 15 cycles only. Beyond that
their shadow invariants are checked by their twins in the top-level tests.
Three of the CM bank's four induction groups pass, and the induction step
of the IM store's first group was undecided at 30 minutes. Both inductions
are listed as known issues of ``make formal-induct``.

The fence is proved to resynchronize only a drained module under the
latencies of abstraction 14, which the top-level tests check at every charge
and link cell (``flo_fence_inv``) but no proof derives from the dispatcher
and the IM store. Drop notices, which also return credit, are left out of
that model. The repair of the CM to OM counts is proved in the CM scheduler
alone, without the link and return latencies that its window covers
(abstraction 4), and the fence takes the CM's ``repaired`` flag as free, so
no proof joins the two. The in-flight counts of ``flo_im_queue`` are cleared
by composition of two proofs rather than in one slice with the fence.
