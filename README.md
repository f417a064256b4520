# Floro-SF

Floro-SF is a 64-port, four-class, cell-switched three-stage buffered Clos
fabric, C(8,8,8), written in Verilog-2005. It moves 128-byte cells on 512-bit
AXI4-Stream ports at one cell per two cycles of a 384 MHz clock. Every stage
keeps a separate location per (module input, destination port, class) with one
reserved cell and a pool shared per class, availability flows one way from
each stage to the stage before it, and order is kept by exclusive occupancy of
the center stage, after "Three-Stage Clos-Network Switch Architecture with
Buffered Center Stage for Multi-Class Traffic" (Sections 3.1 and 3.2).

```
                 +-------------+   +------------+        +----------+        +----------+   +------------+
 s_axis[g] ----> | flo_ingress |-->| flo_im_buf |==link==>|  flo_cm  |==link==>|  flo_om  |-->| flo_egress |--> m_axis[d]
                 |  (r)        |   |  (r)       |        |  (m)     |        |  (r)     |   |  (r)       |<-- pause
                 +-------------+   +------------+        +----------+        +----------+   +------------+
 avail_*   <-----------------------+  ^      |              |    ^                |
                                  gnt |      | enq   returns|    | returns        |
                                   +--------------+   +------------+   +------------+
                                   | flo_im_disp  |<--| flo_credit |   | flo_credit |
                                   |  (r)         |   | CM to IM   |   | OM to CM   |
                                   +--------------+   +------------+   +------------+
 APB4 <--> flo_regs, flo_stats, flo_fence                      irq
```

## Features

- C(n, m, r) with n from 2 to 8, m from n to 2n, r from 2 to 8 and 2 to 4
  classes, set by the parameters `MOD_PORTS`, `CENTERS`, `MODULES` and
  `CLASSES` of `flo_top`.
- Per-port AXI4-Stream input and output with TLAST framing, header check and
  a cycle-exact availability contract for an upstream scheduler with up to
  `UPSTREAM_LAG` cycles of pipeline.
- Reserved cell per location and a pool capped per class and per location in
  every stage, so class 0 and unpaused flows keep their credit loops.
- Dispatch without request and grant: a pipelined two-pass wavefront (class 0
  first) with a pin table and exact per-location credit counters. The
  correction for grants still in the pipeline is exact per resource for
  class 0, a class-0 turn and urgent count per bank bound a class-0 queue's
  wait, and a grant budget per location keeps the summed CM location cap
  exact within a slot.
- Class 0 at strict priority in every stage, DWRR among the other classes at
  the egress, per-(port, class) pause.
- (72,64) SECDED on every data word, on the control words beside each
  cell and on every credit return and drop notice. Poisoned cells are dropped
  at the egress with their credits intact, a cell whose control words are
  uncorrectable is dropped with its charges reversed exactly, a lost return
  is repaired location by location in the center module before the fence
  clears the input modules' counts, and every single and double error
  report in the cells is counted.
- Center-module fence, automatic fence of a center module blamed for a lost
  return or a counter out of range (`CTRL.AUTO_FENCE`), port flush, multicast group
  table with hitless commit, per-(port, class) counters and latency
  histograms, APB4 registers and a C register header (`sw/flo_regs.h`).
- Every center module reports a level of its link backlog toward each output
  module and class to every input module on a coded lane. The dispatcher does
  not act on the levels yet (Known issues).

The design manual is `doc/architecture.rst`, the interface specification
`doc/interface.rst`, the review findings with their tests
`doc/design_review.rst`, and the formal proofs `doc/formal.rst`. The tests are
described in `dv/tests/README.rst` and the mutants in `dv/mutants/README.rst`.
The team's own EDA tools and their commands are described in
`tools/README.rst`.

## Release

Release 1.0 will be cut on the RTL that the changes since the candidate of
commit 1052be4 produce: the dispatcher's exact class-0 correction and summed
CM cap, the per-location repair of a lost OM-to-CM return, and center-module
choice from link backlog levels with moves of pinned queues. `VERSION` reads
0x00010000. Main is not that release yet. The tables below name the RTL each
figure was measured on, and the known issues that remain are listed at the
end. None of them is a loss, duplication or reordering of cells or a hang.

## Build and test

`make ci` is the test command of CI (`.ci/run` calls it). It runs these
targets:

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` on the top level at C(4,4,4) with two classes and on every unit alone at C(8,8,8), and slang on the top level at C(8,8,8) and C(4,4,4) |
| `make test` | unit tests (`dv/unit/tests.txt`) and top-level tests (`dv/tests/tests.txt`, `ci` list) in the simulator, one of them at C(8,8,8), which runs first, then the others longest first |
| `make elab` | synthesis's reader on the whole design at C(8,8,8) and C(4,4,4): no latch, loop, undriven or multiply driven net |
| `make coverage` | line and branch coverage of selected top-level tests in Verilator at C(2,2,2) and C(2,4,2) with two classes, merged (`dv/tests/README.rst`) |
| `make formal` | SymbiYosys proofs at C(2,2,2) with two classes (`doc/formal.rst`) |
| `make mutants` | deliberate one-line faults, each on a copy of the RTL, against its test (`dv/mutants/README.rst`) |

`make ci` runs its targets side by side, as described under CI run time in `dv/tests/README.rst`, and ends with one result line for each target.

A fresh clone of commit e9d2dea ran `.ci/run` pinned to two cores of the development machine in 45.3 minutes (4,314 s of processor time) and passed every target: lint, elab, coverage (95.0% of lines, 499 of 525, 93.4% of branches, 833 of 892, 32 of 32 cover points), formal (16 jobs pass, and `im_disp_free` stops undecided as listed), mutants (36 of 36 rows) and 136 test lines, of which 126 passed and the ten listed known issues failed at the gates their rows name. Meanwhile full-size acceptance runs used the other cores, and the full-size line of the run waited for one of them to end. The runner excuses a listed line only when every failed check names a gate of its row in `dv/tests/known_issues.txt`, no assertion fired, the model counted no error and the line ended by its own `FAIL` line within its time limit (`dv/tests/README.rst`, Known issues). After that run only documents and the known-issue row of a line outside the `ci` list changed. On eight cores `make ci` passed on commit 920c4ba in 15.5 minutes beside layouts and syntheses. Aims: 30 minutes on eight cores and 75 on two, with a hard limit of two hours.

Outside CI: `make test-long` (full-size acceptance runs, each C(8,8,8) run
alone), `make formal-induct` (k-induction of the cell stores, the dispatcher and the fence with the credit counts, `doc/formal.rst`), `make formal-deep` (order from source to destination on the whole fabric, listed in `dv/formal/known_issues.txt`),
`make model` (Murphi models, needs rumur), `make synth SYN_TOP=unit`,
`make synth-units`, `make synth` (the whole design in two levels),
`make pnr`, `make equiv` and `make gate-test` (a top-level test on the
synthesized netlist at C(2,2,2)).

## Measured results

Each figure names the target that measured it. A target with a test name in
parentheses ran that line of its list.

### Acceptance at the default size, C(8,8,8) with four classes

The RTL column gives the commit whose RTL each figure was measured on. The
RTL of main is that of commit 920c4ba, and commit 1052be4 is the former
release candidate. Rows of older RTL have not been run again for lack of
machine time (listed below).

| Use case and test | Result | Target | RTL | Measured by |
|---|---|---|---|---|
| 1. zero-load class-0 latency, header in to header out | 24 to 25 cycles over 58 cells | at most 32 | 920c4ba | `make test` (`zero_load_latency.c888`) |
| 1. class-0 latency, classes 1 to 3 at full load, class 0 at 0.2, 100,000 cycles | at most 57 cycles over 638,222 class-0 cells (2,205 s, 13.4 GB) | at most 96 | 920c4ba | `make test-long` (`class0_latency`) |
| 2. eight pairs paused for 20,000 cycles, every other flow's change of delivery rate, random pairs | 0.471% worst change of rate on seed 150 (count change 1.470%, 870 s, 13.4 GB), and 0.368% and 0.314% on seeds 250 and 350 on bed3cc3 (count change 1.099% and 1.020%), no loss or reordering (c) | below 1% | 920c4ba, seeds 250 and 350 bed3cc3 (d) | `make test-long` (`pause_flows`, `pause_flows.s250`, `pause_flows.s350`) |
| 2. the same, hard placement (eight class-3 pairs on one output module fed by one input module) | 0.100% worst flow change, no loss or reordering | below 1% | bed3cc3 (d) | `make test-long` (`pause_flows.hard`) |
| 3. uniform load 0.95, all classes, 50,000 cycles after 10,000 of warm-up | 1.0000 of offered (1,520,104 of 1,520,120 cells), 0.11% of it still owed at the window's end, steady window, order kept (1,151 s, 13.2 GB) | 0.99 | 920c4ba | `make test-long` (`uniform.long`) |
| 3. hot spot, seven inputs of one IM at 1/7 of line rate to one port, the eighth at line rate to another port of the same OM | 1.0000 and 1.0000 of line rate, steady window | 0.99 | 920c4ba | `make test-long` (`hot_spot.c888`) |
| 3. permutation, every input one flow at 0.95 to its own output, a shift by one output module, four classes | throughput 0.8512, slowest flow 0.0000 (port 15 to port 15, class 3), steady window, listed below | every flow 0.99 | a2a8ecc | `make test-long` (`permutation.shift.c888`) |
| 2. a line-rate flow beside one paused location fed from every input of its input module, granted on every center module in one slot | 0.850% change of rate, summed pool of the location within `CM_LOC_CAP` in every cycle | below 1% | 920c4ba | `make test-long` (`pause_parked.together.c888`) |
| 2. the same row case with the eight queues of the paused location pinned on eight center modules and granted in one slot, a line-rate flow of the same input module, output module and class beside it | the flow at 1.0000 of line rate, the location's summed pool at most 9 cells against `CM_LOC_CAP` 9, eight queues entering in one slot | flow 0.99, cap never passed | 920c4ba | `make test-long` (`summed_cap_row.c888`) |
| 3. unbalanced traffic, w = 1, every input one flow at line rate | 0.9505 of line rate, slowest flow 0.9462 (port 61), steady window | 0.92, flow 0.99 | bed3cc3 (d) | `make test-long` (`unbalanced.w100`), listed below |
| 3. unbalanced traffic, w = 0, 0.25, 0.5 and 0.75 | not run at this size, listed below | 0.92 | | `make test-long` (`unbalanced.w0` to `unbalanced.w75`) |
| 4. multicast to all 64 ports, one member paused | other classes of the paused port 0.9937 of offered, other members 0.9953, unicast 1.0001, every copy once and in order (109,504 copies) | 0.97 | 920c4ba | `make test-long` (`multicast_member_pause`) |
| 5. fence at line rate, fenced over unfenced rate 1,000 to 2,000 cycles after the request | 0.8928 (0.8722 of line rate fenced, 0.9769 unfenced), drained in 120 cycles, no loss or reordering, but not a steady measurement: the unfenced run was still filling (e) | 7/8 | 1052be4 | `make test-long` (`fence_line_rate`), listed below |
| 5. a line-rate flow through each fenced module in turn | 0.9929 of line rate, longest drain 21 cycles, no loss or reordering | | 920c4ba | `make test-long` (`fence_flow`) |
| reset under full traffic, a beat on every input in the first cycle after it | pass, two resets, every port accessed in the first cycle | | 920c4ba | `make test-long` (`reset_all_ports`) |

The corner cases of the requirements at C(8,8,8):

| Corner case and test | Result | RTL | Measured by |
|---|---|---|---|
| a pinned flow whose center module is fenced mid-flow, three rounds | pass: the fenced module held 6 to 8 cells of the flow at the request, drained in 21 to 27 cycles, the flow moved to another module and every cell arrived once and in order | 920c4ba | `make test-long` (`fence_pinned.c888`) |
| a paused pair whose input location is at its cap | pass: 23 of 24 forced cells dropped as expected at the cap of 7, the flow of the same input and class at 1.0000 of offered, the held cells delivered in order after the pause | 920c4ba | `make test-long` (`pause_queue_cap.c888`) |
| multicast to all 64 ports with one member paused | the row of use case 4 above | 920c4ba | `make test-long` (`multicast_member_pause`) |
| reset under full traffic, all 64 inputs sending, twice | pass: 2,172 and 2,207 cells inside at the resets, every register back at its reset value, first-cycle access on every port | 920c4ba | `make test-long` (`reset_full.c888`) |

A double error in a cell's second beat passed at full size on 920c4ba
(`ecc_double.c888`: 16 bit flips in data words 8 to 15 in the IM, CM and OM
banks, every double-error count and poisoned drop as expected (7 of 7), then
7 line-rate flows at 1.0000).
`pool_cap_pause.long` and `reset_traffic.c888` have not run at full size. The C(2,2,2) lines of every corner case run in `make test` and
pass (`dv/tests/README.rst`, Corner cases).

(c) The gate is the change of each
flow's delivery rate, the least-squares slope of its delivered count over
the window sampled every 250 cycles, as the interface specification states
(Pause isolation). The change of the plain count over the window is printed
beside it and stays a listed known issue (`pause_flows.count`, 1.470% on seed
150). On each seed the flow whose count changed most differed by at most 11
cells at the ends of the first three quarters of the window and by 16 to 21
at its end, so its cells were late at the end and its rate kept: the worst,
from port 61 to port 46 in class 3 on seed 150, differed by +1, -11, -2 and
+21 cells, and its rate by 0.128%. (d) The RTL of commit bed3cc3, run
straight in the simulator on two cores beside other jobs, without the pause
monitor (`dv/tests/README.rst` gives each run's time and memory). Commit
1052be4 adds two dispatcher changes to it, the registered resynchronization and
the one-hot choice of the granted queue. With them, 33 unit and top-level
lines gave the same result lines as before, a bounded comparison of the old
and new matching agreed on every valid output for 16 cycles at C(2,2,2)
(G2 of the design review), and the registered resynchronization changes
only what follows a resynchronization, which these runs do not have. (e) Seed 153, center module 0
fenced, after 20,000 cycles of warm-up. Over the unfenced run's window of
6,000 cycles from the request the cells inside the fabric grew from 10,092
to 10,829, 0.384% of the cells offered where the steady-state method allows
0.2%, so the test fails as not a measurement. The run took 46.7 minutes and
12.2 GiB at most.

A C(8,8,8) run needs 11 to 16 GB in the simulator while it builds and 8 to
10 GB while it runs at full load. On the RTL of 920c4ba, each run alone in
the simulator beside small jobs, `class0_latency` took 36.8 minutes and 14.0 GB
at most, `pause_flows` (two runs of 22,000 cycles) 14.5 minutes, and the
shorter lines 2.4 to 5 minutes each, 13.1 to 13.5 GB. `fence_line_rate` on
1052be4, two runs of about 26,000 and 22,000 cycles at full load, took 46.7
minutes. With the pause monitor bound, which sorts what each flow waited on,
a `pause_flows` run took 94 minutes (`dv/tests/README.rst`).

### Reduced sizes

A figure measured by `make test` is of the RTL of main (commit 920c4ba) unless its row names another commit, and a figure measured by `make test-long` names its RTL.

| Figure | Result | Target | Measured by |
|---|---|---|---|
| zero-load class-0 latency, C(4,4,4) | 25 cycles | 32 | `make test` (`zero_load_latency`) |
| class-0 latency under bulk load, C(4,4,4), 2,000 cycles | 33 cycles | 96 | `make test` (`class0_latency.short`) |
| zero-load class-0 latency, m = 2n | 25 cycles at C(4,8,4), and 24 to 25 over 29 cells at C(8,16,4) on 1052be4 (61 s, 6.0 GiB) | 32 | `make test` (`zero_load_latency.c484`), `make test-long` (`zero_load_latency.c8164`) |
| class-0 latency beside a class-3 backlog of the same bank, C(4,4,4), 3,000 cycles | 29 cycles on 920c4ba | 96 | `make test` (`class0_free_queue`) |
| single flow at line rate | 1.000 | 1.000 | `make test` (`single_flow`) |
| single flow at line rate, C(4,8,4) | 1.000 | 0.99 | `make test` (`single_flow.c484`) |
| hot spot, three inputs of one input module sharing a port beside a line-rate flow to the same output module, C(4,4,4) | 1.000 and 1.000 of line rate | 0.99 | `make test` (`hot_spot`) |
| flow beside a paused class of its port | 1.000 of line rate | 0.99 | `make test` (`pause_beside_flow`) |
| pause isolation, C(4,4,4), 2 classes | 0.347% change | below 1% | `make test` (`pause_isolation.short`) |
| pause isolation flow by flow, C(4,4,4), 16,000 cycles | 0.221% worst change of rate on seed 141 on 920c4ba (count change 0.664%), and 0.247% and 0.183% on seeds 142 and 143 on bed3cc3 (count change 0.415% and 0.914%) | below 1% | `make test-long` (`pause_flows.c444`, the other seeds in scratch lines) |
| pause isolation pair by pair, C(4,4,4), 3 classes, 3,000 cycles | 1.567% worst pair change on the shipped RTL, 5 cells more with the pause and 5 fewer owed at the window end, below the window's resolution | below 1% | `make test-long` (`pause_isolation.c444`), listed below |
| pause isolation pair by pair, C(4,4,4), 3 classes, 9,000 cycles | 0.115% worst pair change | below 1% | `make test-long` (`pause_isolation.c444.long`) |
| pause isolation, hard placement, C(4,4,4) | 0.059% worst change of rate, 0.056% of count | below 1% | `make test-long` (`pause_flows.hard.c444`) |
| flow beside pairs parked from every input of one input module, C(4,4,4) | 0.000% change with one pair, with one pair fed by multicast and with one pair fed at line rate from every input at once, 9.760% with three and 42.713% with three and a multicast location, on 920c4ba | below 1% | `make test` (`pause_parked.*`), listed below |
| flow of 0.5 beside eight pairs paused in turn during bursts from its input, C(4,4,4) | 0.000% change in class 2, in class 3 and with a multicast burst added, the bursts at the 0.5 of line rate that the flow leaves | below 1% | `make test` (`pause_in_turn`, `pause_in_turn.class3`, `pause_in_turn.multicast`) |
| line-rate flow beside the multicast queues of every input of its input module, parked on every center module behind one paused member, C(4,4,4) | 0.000% change | below 1% | `make test` (`pause_spread`) |
| flow beside a paused pair at its pool cap, from the same input and in the same class, C(4,4,4), four classes, lag 2 | 1.004 of offered | 0.99 | `make test` (`pool_cap_pause.lag2`) |
| line-rate flow beside nine locations of its input and class, eight unicast and one multicast, each filled by a line-rate burst before it parked, C(4,4,4) | 85.7% change | below 1% | `make test` (`im_cap_pause`), listed below |
| uniform load 0.95, steady windows, one seed each | 1.0009 at C(2,3,2) and 1.0014 at C(2,4,2), on 920c4ba | 0.99 | `make test` (`uniform.c233`, `uniform.c242`) |
| uniform load 0.95, C(2,2,2), two classes, the reference model's upstream scheduler (strict class order, destinations round robin), 20,000 cycles after 10,000 of warm-up, seeds 60 and 1 to 19 | 0.99 or more on most seeds but not on all: 0.9874 to 0.9999 on 920c4ba, 17 of 20 seeds at 0.99 or more, every window steady; seeds 60, 1, 2 and 3 gave 0.9955, 0.9968, 0.9922 and 0.9906, and seeds 4, 5 and 11 gave 0.9889, 0.9891 and 0.9874 (listed below) | 0.99 | `make test` (`uniform.c222`), `make test-long` (`uniform.c222.s1` to `.s3`), seeds 4 to 19 in scratch lines of `uniform.c222` |
| uniform load 0.95, C(4,4,4), 8,000 cycles after 6,500 of warm-up, seeds 1, 2 and 3 | 1.0001, 0.9984 and 1.0009, on 920c4ba | 0.99 | `make test-long` (`uniform.s1` to `.s3`) |
| uniform load 0.95, C(2,3,2) and C(2,4,2), seeds 1, 2 and 3 | 0.9986 to 1.0009 and 0.9987 to 0.9992, on the dispatcher before its class-0 retry | 0.99 | `make test-long` (`uniform.c233.s*`, `uniform.c242.s*`) |
| uniform load 0.95, 100,000 cycles | 1.0001 at C(4,4,4), 0.9993 at C(2,2,2) | 0.99 | `make test-long` (`uniform.c444.long` on the dispatcher before its last change, `uniform.c222.long`) |
| unbalanced traffic, C(4,4,4), w = 0, 0.25, 0.5, 0.75, 1, steady-state windows (6,000 cycles measured after 35,000 cycles of warm-up at w = 0 to 0.5 and 19,000 above) | 0.9710, 0.9688, 0.9708, 0.9671, and 0.9611 at w = 1 with the slowest flow at 0.9547 of line rate (seeds 10 to 14), on 920c4ba | 0.92, flow 0.99 at w = 1 | `make test-long` (`unbalanced.*.c444`), w = 1 listed below |
| unbalanced traffic, C(4,4,4), two classes, w = 0.5, steady-state window | 0.9269 (seed 343) | 0.92 | `make test-long` (`unbalanced.w50.c444c2`) |
| unbalanced traffic, w = 1, C(4,8,4) and C(4,5,4), 6,000 cycles after 19,000, four seeds each, on bed3cc3 | throughput 0.9822 to 0.9828 and 0.9646 to 0.9664, slowest flow 0.9773 and 0.9560 on the worst seed | 0.92, flow 0.99 | `make test-long` (`unbalanced.w100.c484`, `unbalanced.w100.c454`), listed below |
| unbalanced traffic, C(4,4,4), 20,000 cycles, with the window of the time, on commit 953f0ec | 0.981, 0.971, 0.960, 0.954 (before the dispatcher's spread rule), 0.962 with the slowest flow at w = 1 at 0.959 | 0.92, flow 0.99 | `make test-long` (`unbalanced.*.c444.long`), listed below |
| line-rate flows from every input module to its own port of one output module, C(4,4,4) and C(2,2,2) | slowest flow 0.500 of line rate in one class, 0.000 for class 1 beside class 0, on 920c4ba | 0.99 | `make test` (`om_fan_in`, `om_fan_in.c222`), listed below |
| permutation, every input one flow at 0.95 to its own output, a shift by one output module and a random permutation, four classes, steady windows | C(4,8,4): slowest flow 0.9990 and 0.9989; C(4,4,4): slowest flow 0.0000 (shift) and 0.0491 (random), on 920c4ba | every flow 0.99 | `make test` (`permutation.*`), `make test-long` (their seeds), C(4,4,4) listed below |
| DWRR byte shares | within 0.3% of the quantum shares, and within 0.1% at C(4,8,4) with three classes on 920c4ba | within 5% | `make test` (`dwrr_shares`), `make test-long` (`dwrr_shares.c484`) |
| DWRR with quanta below `LEN`, C(2,2,2): class 1 alone with `LEN` 120 at quanta 60 and 1, and three classes at quanta 1, 3 and 60 with `LEN` 120, 40 and 100 | a cell in every slot (1.0000 of line rate in each case), byte shares within 1.12% of the quanta | 0.99, shares within 5% | `make test` (`dwrr_small_quantum`, `dwrr_small_quantum.shares`) |
| class 1 beside a queued class 0 on a port whose `tready` stalls for 300 cycles and then rises one cycle in 20, C(2,2,2) with two classes and C(4,4,4) with four | no class-1 cell began while class-0 cells were queued for the port (238 and 65 class-0 cells began in the measured phase) | 0 | `make test` (`strict_backpressure.c222`, `strict_backpressure`) |
| latency histogram of cells held by a pause for 65,566 cycles, unicast and multicast, C(2,2,2) | every held cell and copy in bin 15 (latencies 65,565 to 65,646 cycles), every other cell in its bin | | `make test` (`latency_bins`) |
| multicast, every member one copy in order, commit while cells arrive | pass at C(2,2,2), C(4,4,4) and C(3,3,2) with three classes | | `make test` (`multicast*`), C(4,4,4) in `make test-long` |
| multicast of one port at line rate to every port, C(4,4,4) | 1.000 of line rate, and 0.248 to 0.252 for each of four ports of one input module | 0.99 | `make test` (`multicast_rate`) |
| fence mid-traffic, C(4,4,4) at 0.675 load | no loss or reordering, 0.999 of offered delivered | 0.97 | `make test` (`fence`) |
| capacity after a fence, load 1.0, fenced over unfenced rate 1,000 to 2,000 cycles after the request | 0.5210, 0.5348, 0.5296 and 0.5294 on seeds 144, 1, 2 and 3 at C(2,2,2) (fenced 0.4965 to 0.4995 of line rate), the unfenced run steady over 10,000 cycles from the request, and 0.7737 on seed 143 at C(4,4,4) (fenced 0.7494), its unfenced run steady over 10,000 cycles after 25,000 of warm-up, on 920c4ba; on earlier RTL 0.7763 and 0.7652 on seeds 1 and 2, and 0.7678 on seed 3, whose unfenced run needed 40,000 | 0.5 and 0.75 | `make test` (`fence_line_rate.c222`), `make test-long` (`fence_line_rate.c444` and its `.s1` to `.s3`) |
| flush with a stalled or paused port | no flushed cell delivered, other ports unaffected | | `make test` (`flush*.c222`), `make test-long` (`flush*` at C(4,4,4)) |
| single and double errors in data words of both beats at every stage | corrected or dropped, counted once per copy and stage, credits back to capacity, then line rate | | `make test` (`ecc_single`, `ecc_double.c222`, `ecc_multicast.c222`), `make test-long` (`ecc_double`, `ecc_multicast`) |
| errors in control words, several reports in one cycle | every report counted | | `make test` (`ecc_control`, `ecc_same_cycle`) |
| control double error on a link into or out of a center module, `AUTO_FENCE` set and clear, and the module last in service | pass at C(4,4,4): cell dropped and counted once, its charges reversed, nothing fenced, the flow served afterwards, every credit back | | `make test` (`ecc_auto_fence`) |
| control double errors on IM-to-CM and CM-to-OM links, in a multicast cell and read from an IM bank, `AUTO_FENCE` set and clear, C(4,4,4) and C(2,2,2) | cell counted once, every other cell once and in order, the lost cell's flow served afterwards, credits back to capacity, nothing fenced | | `make test` (`contain_*.c222`), `make test-long` (`contain_*` at C(4,4,4)) |
| lost return, also with `FENCE_REQ` written 0 during the repair, on a module already draining, held draining by a pause, and on the last module in service | the blamed module fenced and resynchronized, then back in service carrying traffic, no loss or reordering | | `make test` (`lost_return*.c222`, `fence_first_cycle.c222`), `make test-long` (the same at C(4,4,4)) |
| lost OM-to-CM return repaired location by location, with `OM_LOC_CAP` at 0 and with the location's own pair paused, C(4,4,4) | repair done 94 cycles after the loss at cap 0 and 69 cycles after the pause ended, no cell lost or reordered, the flow then at 1.0000 of line rate, class-0 cells of the module's other queues at most 36 and 30 cycles during the repair, on 920c4ba | class 0 96, flow 0.99 | `make test` (`repair_loc_cap0`, `repair_paused_pool`) |
| level lanes unreadable (two-bit errors) over the window or over the whole run, uniform load 0.9, against the same seed without | no change of delivered cells, every cell once and in order, credits back to capacity, C(2,2,2) on 920c4ba and C(4,4,4) on a2a8ecc | change within 0.2% | `make test` (`level_*.c222`), `make test-long` (`level_corrupt`, `level_max`) |

### Checks

| Figure | Result | Target | Measured by |
|---|---|---|---|
| line and branch coverage of the RTL, C(2,2,2) and C(2,4,2) merged | 95.0% of lines (499 of 525), 93.4% of branches (833 of 892), 32 of 32 cover points, 618 s beside the other targets on two cores, every checker bound | 90% | `make coverage` in a fresh clone |
| formal proofs at C(2,2,2), two classes (egress four) | 16 jobs pass, 4 of them (five properties) bounded at 10 to 16 cycles, the class-0 bound of a pinned queue to 32; by k-induction the egress class-0 service within 11 cycles with no bulk cell dequeued while class 0 is eligible, the bulk-class turn within 2 other cells, a waiting bulk class served within 1 + floor(119/Q) refills, at most D(Q(d)) cells of a class between rounds and no idle slot while every eligible class may go (`egress_round`, D(Q) the largest Q * 2^j up to max(Q, 119)), the dispatcher's credit and in-flight counts, which are zero after a resynchronization and exact again, and a fence that resynchronizes a center module only when no copy of the input module is on a link toward it, in it or on the return network (`fence`, 5 s alone, under the link and dispatcher latencies that `flo_fence_inv` checks in the tests); 2,718 s beside the other targets on two cores, `im_disp_free` stopped at its 600 s limit | | `make formal` (`doc/formal.rst`) |
| dispatcher class-0 bound of the interface specification, one other class-0 queue in the bank, C(2,2,2), URGENT_SLOTS at 1 | pinned queue: pass to 32 cycles, 55 s; any queue: steps 0 to 30 proved, step 31 undecided at a 1,800 s limit, stopped at 600 s in `make formal` (known issue) | | `make formal` (`im_disp_pinned`, `im_disp_free`, `doc/formal.rst`) |
| unbounded order and reuse of the cell stores, C(2,2,2), two classes | OM bank pass by 1-induction in four groups, 1,462 s; CM bank undecided: its counts, list and free-list groups pass (147, 400 and 373 s with bitwuzla alone), its address group stopped undecided at 30 and again at 25 minutes; IM bank undecided: the induction step of its first group at the 30-minute limit with about 6 GB, after a first attempt that did not fit in 2.5 GB | | `make formal-induct` (`doc/formal.rst`) |
| fence and the dispatcher's credit counts in one slice, C(2,2,2), two classes | pass by 1-induction, 197 s: at every resynchronization the module is drained, and the location, pool, class-pool and load counts toward it are zero in the next cycle and exact again until the next lost return; resynchronization after a lost return reached in cycle 33 (130 s) | | `make formal-induct` (`fence_counts`, `fence_reach`) |
| order from source to destination on `flo_top`, C(2,2,2), two classes, a watched pair of cells | out of reach (known issue): assertions hold through step 12 of the 63 cycles a cell's transit and two credit loops need, step 13 undecided at the 1,200 s limit, so the bound checks no cell that crosses the fabric; the twin `flo_order_inv` checks order per flow in every top-level test | 63 cycles | `make formal-deep` (`top_order`) |
| dispatcher credits and one CM per queue without a bound, C(2,2,2), two classes, no fence | pass by 1-induction in six groups with the room of every grant in the matching pipeline as an invariant, 805 s | | `make formal-induct` (`doc/formal.rst`) |
| one-line RTL faults (mutants), 18 in control logic and 18 in data | 29 killed, 7 proved equivalent, none open, none waived, each row against the shortest line that kills it; 2,062 s beside the other targets on two cores | 30 rows, at most 2 waived | `make mutants` in a fresh clone |
| pin, credit, return and fence messages | no error, 680,763 states, 217 s | | `make model` (`protocol.m`) |
| repair of a lost return location by location, one center module, one OM port with two classes, up to three faults, drop notices and a paused location | no error, 1,356,460 states, 29 s, 65 MB | | `make model` (`repair.m`) |
| dispatcher read-ahead pipeline as built, with the class-0 turn, the per-bank urgent count and the exact class-0 correction, cut down (doc/formal.rst) | the class-0 bound holds, 767,081 states, 186 s, 65 MB | | `make model` (`disp_pipeline.m`) |

### Synthesis

Synthesis at the slow ASAP7 corner (RVT, SS) against `syn/flo.sdc` at
384 MHz, each unit alone at default size. Slack is the synthesis estimate of
the layout. Area includes the RAM macros. The flo_egress row is of the RTL of
commit 920c4ba, and the rows of flo_ingress, flo_im_buf, flo_cm, flo_om,
flo_credit and flo_stats of commit 77c52ac, whose units main has unchanged.
The rows of flo_im_disp, flo_fence and flo_regs are of the RTL of commit
a2a8ecc. Their files are unchanged on main, and the shared definitions
differ only in the stamp and latency widths, which these units do not use.

| Unit | Slack (ps) | Cells | Registers | Macros | Area (um2) | Measured by |
|---|---|---|---|---|---|---|
| flo_ingress | 189 | 75,489 | 16,881 | 128 | 40,725 | `make synth SYN_TOP=flo_ingress` |
| flo_im_buf | 18 | 533,312 | 78,555 | 288 | 502,536 | `make synth SYN_TOP=flo_im_buf` |
| flo_im_disp | 49 | 1,248,993 | 84,780 | 0 | 140,964 | `make synth SYN_TOP=flo_im_disp SYN_PARAMS=CENTERS=8` |
| flo_im_disp at m = 12 | 13 | 1,651,015 | 98,041 | 0 | 185,146 | `make synth SYN_TOP=flo_im_disp SYN_PARAMS=CENTERS=12` |
| flo_im_disp at m = 16 | -350 | 2,013,454 | 108,981 | 0 | 224,342 | `make synth SYN_TOP=flo_im_disp SYN_PARAMS=CENTERS=16` |
| flo_cm | 1 | 980,526 | 194,490 | 320 | 1,014,305 | `make synth SYN_TOP=flo_cm` |
| flo_om | 6 | 317,122 | 56,524 | 320 | 529,385 | `make synth SYN_TOP=flo_om` |
| flo_egress | 74 | 91,146 | 25,981 | 0 | 13,995 | `make synth SYN_TOP=flo_egress` |
| flo_credit | 1,615 | 22,143 | 7,680 | 0 | 3,176 | `make synth SYN_TOP=flo_credit` |
| flo_fence | 476 | 712 | 120 | 0 | 86 | `make synth SYN_TOP=flo_fence` |
| flo_stats | 14 | 616,787 | 72,800 | 0 | 84,365 | `make synth SYN_TOP=flo_stats` |
| flo_stats at C(4,4,4) | 10 | 109,706 | 19,312 | 0 | 15,343 | `make synth SYN_TOP=flo_stats SYN_PARAMS="MOD_PORTS=4 CENTERS=4 MODULES=4"` |
| flo_regs | 2 | 2,687 | 619 | 0 | 372 | `make synth SYN_TOP=flo_regs` |
| flo_top at C(2,2,2), two classes, flat | 19 | 338,144 | 64,239 | 168 | 250,537 | `make gate-test` |

The worst paths of flo_cm and flo_om run from a register of the unit to a
register of the same output or port: in flo_cm from the level block to a
scheduler's room count, in flo_om from a port's load select to its error
report. flo_egress's runs from `rd_stamp` through the 32-bit latency to its
saturated register. A unit synthesized alone on eight shared cores took from
1 s (flo_credit) to 3.2 minutes and 3.4 GB (flo_stats), and flo_cm 2.4
minutes and 4.1 GB.

flo_stats counts the ECC reports with one adder tree for each (port, class)
counter and kind of error, 512 trees of 201 report bits each at default
size. Synthesized alone as `flo_stats_ecc`, with the parameters that
flo_stats gives it, the trees and their port and class matches measured:

| Block | Slack (ps) | Cells | Registers | Area (um2) | Share of flo_stats |
|---|---|---|---|---|---|
| flo_stats_ecc at C(4,4,4) | 1,278 | 21,644 | 1,536 | 2,780 | 18% of area, 20% of cells |
| flo_stats_ecc at default size | 522 | 296,956 | 7,936 | 38,188 | 45% of area, 48% of cells |

Measured by `make synth SYN_TOP=flo_stats_ecc SYN_LISTS="rtl/common/files.f rtl/stats/files.f"`
with `SYN_PARAMS="SOURCES=256 DOUBLE_SOURCES=192 SINGLE_FIRST=64 LOCAL_SOURCES=16 LOCAL_DOUBLE_SOURCES=8 LOCAL_SINGLE_FIRST=8"`
at default size and with `MOD_PORTS=4 CENTERS=4 MODULES=4 SOURCES=64
DOUBLE_SOURCES=48 SINGLE_FIRST=16 LOCAL_SOURCES=8 LOCAL_DOUBLE_SOURCES=4
LOCAL_SINGLE_FIRST=4` at C(4,4,4), on the RTL of 1052be4, whose ECC counting
main has unchanged. The trees dominate the unit's lint time, about a minute
of processor time and 1 GB in `make lint`.

The rows measured by `make synth` come from its first level, where each unit
is timed with the port budgets of `syn/flo.sdc`, the dequeue's split of the
cycle between flo_egress and flo_om included.

The whole design is synthesized in two levels, each repeated unit once and
then the top level with those units as timing models written by OpenROAD's
timer (`tools/README.rst`). At C(2,2,2) with two classes it met the clock on
the RTL of commit 920c4ba, in 3.7 minutes and 0.56 GB at most:

| Level | Instances | Slack (ps) | Cells | Registers | Macros | Area (um2) |
|---|---|---|---|---|---|---|
| flo_ingress | 2 | 513 | 21,376 | 4,919 | 32 | 10,510 |
| flo_im_buf | 2 | 100 | 45,802 | 7,810 | 12 | 39,502 |
| flo_im_disp | 2 | 552 | 11,926 | 1,658 | 0 | 1,472 |
| flo_cm | 2 | 9 | 34,507 | 4,856 | 20 | 35,114 |
| flo_om | 2 | 88 | 30,975 | 5,706 | 20 | 34,743 |
| flo_egress | 2 | 5 | 20,663 | 6,367 | 0 | 3,223 |
| top level, units as models | 1 | 5 | 22,585 | 4,220 | 0 | 257,524 |
| whole design | | 5 | 353,071 | 66,852 | 168 | 252,146 |

Measured by `make synth SYN_FULL_PARAMS="MOD_PORTS=2 CENTERS=2 MODULES=2 CLASSES=2"`.
At C(4,4,4) with two classes it met the clock as well, in 15 minutes and
1.8 GB at most, beside layouts:

| Level | Instances | Slack (ps) | Cells | Registers | Macros | Area (um2) |
|---|---|---|---|---|---|---|
| flo_ingress | 4 | 338 | 38,988 | 8,838 | 64 | 20,507 |
| flo_im_buf | 4 | 24 | 117,379 | 19,943 | 24 | 82,828 |
| flo_im_disp | 4 | 15 | 73,017 | 7,773 | 0 | 8,766 |
| flo_cm | 4 | 21 | 113,291 | 17,497 | 80 | 136,745 |
| flo_om | 4 | 17 | 79,155 | 13,676 | 80 | 132,458 |
| flo_egress | 4 | 64 | 41,113 | 12,701 | 0 | 6,423 |
| top level, units as models | 1 | 5 | 84,161 | 14,770 | 0 | 1,597,528 |
| whole design | | 5 | 1,935,909 | 336,482 | 992 | 1,562,441 |

Measured by `make synth SYN_FULL_PARAMS="MOD_PORTS=4 CENTERS=4 MODULES=4 CLASSES=2"`.
The top level's cells count each unit instance once, and the whole design
counts the cells of every instance. The top level's area includes the units'
models, and the whole design's area counts each unit's own area in their
place. At C(2,2,2) the top level's worst path runs inside flo_stats, from an
event class register to a histogram count, and at C(4,4,4) from
`s_apb_paddr` to `s_apb_prdata`.

At C(8,8,8) with four classes the two levels have not run on the RTL of main
(Known issues). The last complete run, with models built by a script of the
team's own from the synthesis estimate, on RTL older than 1052be4, missed the
clock by 30 ps in flo_im_disp, on a path from the `cm_enable` input that the
dispatcher now registers.

The netlist of the flat C(2,2,2) row passes the `multicast` test from X in
the simulator with the kit's cell models (`make gate-test`, 48 s and 2.0 GB
with its synthesis, on the RTL of commit 920c4ba). Every control output is
known from the first cycle after reset on, which the top-level checker
asserts. To show that this check is evaluated on the netlist, a copy of the
checker was once given an assertion that every control output is still
unknown in the first cycle after reset, and it failed in that cycle.

### Layout

Layout with `make pnr`, one unit at a time at C(4,4,4) with two classes from
`syn/config.mk` and `syn/flo.sdc`, at the WC and BC corners, and equivalence
of the routed netlist with `make equiv`. A layout passes when every net is
routed, the router reports no DRC or antenna violation, no setup or hold
slack is negative at either corner, and the final report counts no slew,
load or fanout violation. The top level is not laid out (Known issues).

The ports are timed against the virtual clock of `syn/flo.sdc` until the
clock tree is built, and from then on against the clock's arrival at the
unit's own flop with the middle arrival (`syn/port_clock.tcl`), at each
corner. Neighbouring units sit on the same balanced tree, so their flops see
the clock as this unit's flops do. One latency for both corners cannot
serve, because the slow corner's tree is about 1.7 times the fast one's.
Timing repair, hold included, follows global routing. Design repair aims a
fifth inside the slew and load limits, and runs once more after that timing
repair (`syn/repair_after_timing.tcl`), so the buffers it inserts are checked
too. flo_im_buf, whose 24 RAMs each bring all 523 pins out on M4 along one
edge, is placed with 10 um halos, 35% utilization and a density of 0.50.

| Unit | RTL | Cells, fill included | Setup WC / BC (ps) | Hold WC / BC (ps) | Router DRC | Slew / cap violations | Equivalence | Time, memory | Make target |
|---|---|---|---|---|---|---|---|---|---|
| flo_ingress | 77c52ac | 156,420 | 565.8 / 754.1 | 35.3 / 21.1 | 0 | 0 / 0 | proved | 2.6 min, 1.3 GB | `make pnr equiv PNR_TOP=flo_ingress` |
| flo_im_buf | 77c52ac | 752,025 | 429.2 / 756.5 | 34.9 / 15.1 | 0 | 0 / 0 | proved in two jobs, x of the RTL as don't-care | 7.2 min, 3.0 GB | `make pnr equiv PNR_TOP=flo_im_buf` |
| flo_im_disp | 77c52ac | 165,613 | 375.4 / 931.5 | 50.6 / 18.1 | 0 | 0 / 0 | proved in two jobs, x of the RTL as don't-care | 2.9 min, 2.4 GB | `make pnr equiv PNR_TOP=flo_im_disp` |
| flo_cm | 77c52ac | 761,601 | 320.5 / 964.7 | 19.4 / 10.5 | 0 | 0 / 0 | proved, x of the RTL as don't-care | 10.7 min, 3.7 GB | `make pnr equiv PNR_TOP=flo_cm` |
| flo_om | 77c52ac | 688,698 | 325.7 / 704.5 | 24.4 / 18.3 | 0 | 0 / 0 | proved | 5.2 min, 3.1 GB | `make pnr equiv PNR_TOP=flo_om` |
| flo_egress | 920c4ba | 107,412 | 230.3 / 513.6 | 36.2 / 17.4 | 0 | 0 / 0 | proved, x of the RTL as don't-care | 1.7 min, 1.1 GB | `make pnr equiv PNR_TOP=flo_egress` |
| flo_credit | 77c52ac | 8,237 | 1,290.0 / 1,540.1 | 27.1 / 22.9 | 0 | 0 / 0 | proved | 0.7 min, 0.4 GB | `make pnr equiv PNR_TOP=flo_credit` |
| flo_fence | 77c52ac | 867 | 735.5 / 870.4 | 45.3 / 20.9 | 0 | 0 / 0 | proved | 0.6 min, 0.4 GB | `make pnr equiv PNR_TOP=flo_fence` |
| flo_stats | 77c52ac | 144,046 | 622.6 / 1,257.1 | 21.5 / 18.8 | 0 | 0 / 0 | proved | 1.7 min, 1.3 GB | `make pnr equiv PNR_TOP=flo_stats` |
| flo_regs | 77c52ac | 3,745 | 318.9 / 669.6 | 43.8 / 20.2 | 0 | 0 / 0 | proved | 0.6 min, 0.4 GB | `make pnr equiv PNR_TOP=flo_regs` |

The RTL column names the commit that was laid out. Every unit other than
flo_egress has the same RTL on main as at commit 77c52ac, and flo_egress the
same as at commit 920c4ba. No ECO or metal change was applied to any row.
Antenna counts were 0 in every row. Each run is the whole of `make pnr
equiv` for its unit, synthesis included, two units at a time with four
threads each on the eight cores of the development machine beside small
simulations. Each "proved" is one equivalence job of the routed netlist
against the RTL. The references of flo_cm, flo_im_buf, flo_im_disp and
flo_egress hold undefined values (reads past the end of arrays of other than
2^n entries, or an undefined default of a multiplexer that the unit never
selects), so their proofs let such a value of the RTL be any value, and the
netlist agrees wherever the RTL's value is defined (`tools/README.rst`).
flo_im_buf and flo_im_disp are proved in two jobs (`make equiv`): the RTL
against the synthesized netlist, guided by the stages that synthesis writes,
then the synthesized netlist against the routed one, register by register
(`make equiv-layout`).

## Known issues

Main has the issues below. Failing and unrun test lines are
listed one a line in `dv/tests/known_issues.txt`, failing proofs in
`dv/formal/known_issues.txt` and failing models in
`dv/murphi/known_issues.txt`. None of them is a loss, duplication or
reordering of cells or a hang.

| Issue | Reason or figure |
|---|---|
| Several C(8,8,8) acceptance lines have not run on the RTL of main | On the RTL of main (920c4ba), `class0_latency`, `zero_load_latency.c888`, `pause_flows` (seed 150), `uniform.long`, `multicast_member_pause`, `hot_spot.c888`, `fence_flow`, `reset_all_ports`, `ecc_double.c888`, the four corner-case lines, `summed_cap_row.c888` and `pause_parked.together.c888` passed at full size. `permutation.shift.c888` failed as listed on a2a8ecc. `pause_flows` on seeds 250 and 350, `pause_flows.hard` and `unbalanced.w100` ran on commit bed3cc3, and `fence_line_rate` on 1052be4 without a steady window. `permutation.random.c888`, the unbalanced sweep at w = 0 to 0.75, the second and third seeds of every throughput line and the full-size lines of pause isolation, backpressure, DWRR shares, header errors, reset with traffic and the IM location at its pool cap have not run at full size. A C(8,8,8) run takes 13 to 15 GB and runs alone, about 20 ms of wall time per cycle at full load. |
| The rate after a fence at C(8,8,8) is not a steady measurement | After 20,000 cycles of warm-up the fenced run delivered 0.8928 of the unfenced rate 1,000 to 2,000 cycles after the request (7/8 required), but the unfenced run was still filling (0.384% of the offered cells over its window, 0.2% allowed), so `fence_line_rate` fails as not a measurement. At C(2,2,2) and C(4,4,4) the ratio is 0.5136 to 0.5345 and 0.7652 to 0.7770 over four seeds each, above their limits of 0.5 and 0.75, one C(4,4,4) seed needing 40,000 cycles of warm-up. |
| Flows at w = 1 miss line rate | At w = 1 the slowest flow ran at 0.9462 of line rate at C(8,8,8) (bed3cc3, seed 114), and on the worst of four seeds on a2a8ecc at 0.9533 at C(4,4,4), 0.9560 at C(4,5,4) and 0.9773 at C(4,8,4), each over a steady window, against 0.99. Throughput passes its 0.92 at every size. The slot monitor puts the loss in drained class queues placed on links of other banks (S16 of `doc/design_review.rst`). Offering a free queue the links of its own bank first put every flow at line rate at C(4,4,4), C(4,5,4) and C(4,8,4), but slowed the flow of `pause_in_turn` from 0.500 to 0.274 of line rate with the pause, and without the own-bank preference `pause_parked.together` changed by 14.2%. It was taken back, the second build of such a rule to be taken back. |
| Uniform load 0.95 at C(2,2,2) misses 0.99 on some seeds | At C(2,2,2) with two classes, load 0.95 is delivered at 0.99 or more of offered load on most seeds but not on all, with the reference model's upstream scheduler and with an oldest-first one alike, so this README's 0.99 for that size is missed. With the reference model's scheduler `uniform.c222` is below 0.99 on 3 of 20 seeds (the uniform C(2,2,2) row of Reduced sizes above gives the figures). Under the Test conditions of the interface specification, with Bernoulli arrivals drawn once per cell time (every other cycle) with probability 0.95 as the reference model draws them, destinations and both classes uniform, and 10,000 cycles of warm-up and 20,000 measured, every window steady, twelve seeds of a probe outside the test lists gave 0.9820 to 0.9955 with the reference model's scheduler, two below 0.99 (0.9888 and 0.9820), and 0.9880 to 0.9957 with a scheduler that starts the oldest allowed cell first, class 0 first, three below 0.99 (0.9880, 0.9896 and 0.9898). The testbench has no oldest-first scheduler. The requirement's 0.99 remains a target of the default size, where `uniform.long` gives 1.0000 on its one seed run. |
| The dispatcher's class-0 bound is proved for a pinned queue only | The interface specification bounds a class-0 queue's wait at (k + 1)(`URGENT_SLOTS` + 4) + k eligible slots, k being the other class-0 queues of its input with cells. `im_disp_pinned` proves it to 32 cycles at C(2,2,2). For any queue (`im_disp_free`) the solver proved steps 0 to 30 and was undecided in step 31, the first in which the bound can be broken, at a 1,800 s limit, and `make formal` stops it at 600 s. Neither proof has the summed CM cap. Class-0 multicast keeps the two-cell correction, so a class-0 multicast cell beside bulk grants to its output modules on every link is bounded only by the urgent claim, about 136 cycles at the default `URGENT_SLOTS`, above the 96-cycle target, and no test covers that case (J15 of `doc/design_review.rst`). The unit line `im_disp.model` and the top-level class-0 lines pass. |
| A kept class-0 request can wait one slot behind a bulk cell of its bank | In the second pass a kept class-0 request sits beside the pinned bulk requests of its bank, so when the wave reaches the bulk request's link first the bulk cell takes the bank for that slot (F2 of `doc/design_review.rst`). `class0_free_queue` stays at 33 cycles against 96. |
| Paused pairs fed in bursts can still close a class share | IM locations that released no cell for 16 to 32 cycles are held to 6 pool cells, and `CM_LOC_CAP` applies to a CM location summed over the center modules. That brings `pause_flows.hard` to 0.100% at C(8,8,8) and 0.056% at C(4,4,4), and `pool_cap_pause` to 1.005 of offered. The design review of the rule found two serious cases it does not meet (S13 and S14 of `doc/design_review.rst`). Bursts at line rate into pairs as they are paused still fill a class share of an IM bank, and a flow beside them fell to 0.280 of offered in the review's run, while `pause_in_turn` at C(4,4,4) with bursts sharing the input with the flow changed nothing. `im_cap_pause` at C(4,4,4) fills nine locations of one input and class, eight unicast and one multicast, with a line-rate burst each before they park, and they hold all 64 pool cells of the share, so a line-rate flow of that input and class changed by 85.7%. Parked cells spread over every CM slow a flow to a port of the same OM: with three pairs parked from every input of one IM it delivered 1,017 cells against 1,127 without pause (`pause_parked.three`), and 680 against 1,187 with a multicast location parked as well (`pause_parked.multicast`). The rule lowered `unbalanced.w100.c444` from 0.976 to 0.960 in 2,000 cycles, and summing `CM_LOC_CAP` lowered `uniform` from 0.985 to 0.983. |
| Parked cells of a location can spread over every CM | The dispatcher pins queues, not locations, so the parked cells of a location can spread over every CM (`pause_parked.three` 9.760% and `pause_parked.multicast` 42.713% change on the RTL of main, against 1%). One CM per location and the CM multicast pool part were withdrawn from the architecture after the two builds below. A build of the rule, with the pin table kept per location, a 9-cell multicast pool part per class in each CM bank (108 cells), the class-0 retry of S7 and the S8 fix, lost throughput at m = n: `uniform` 0.937, `uniform.c222` 0.885 and `uniform.c242` 0.943 against 0.991 and 0.998 before, `unbalanced.w0.c444` and `unbalanced.w25.c444` 0.909 and 0.912 against the 0.92 limit, and `fence` 0.945 of offered against 0.97. The slot monitor put the loss in the matching: a location's count holds the cells of every bank, so a location is free far less often than a queue, banks have fewer free candidates to fill the links their pinned queues leave, and stage B dropped 2.9% of link slots as offers of one location from two banks. Choosing one owner bank per location ahead of stage A cut the drops but left as many slots idle for want of a free candidate. Passing tests would have failed, so the rule was not merged. A second build on the current dispatcher, with the pin table per location, one owner bank per free location by round robin in stage A, a 9-cell multicast pool part per class, the reversals and resynchronization of the error containment, and a share-hold fix, brought `pause_parked.three` and `pause_parked.multicast` to 2.641% and 4.674%, but gave `uniform` 0.938, `uniform.c222` 0.945, `uniform.c242` 0.961, `unbalanced.w0.c444` 0.895 and `fence` 0.911 on the dispatcher before the spread rule. Lower-bank priority for shared offers (0.946 and 0.935 on `uniform` and `uniform.c222`), least choice first (0.952 and 0.904), a second free pick (0.951 and 0.904) and one augmenting step per idle link (0.942 and 0.945) did not close the gap. With every bank of an input module feeding one location, 8.7% of link slots idled while the banks that wanted them were granted other links, against 5.1% with queue pins. |
| The fixed IM location cap and the 72-cell IM class share were withdrawn | A build with `IM_LOC_CAP` fixed at 7 and a 548-cell IM bank met `pause_in_turn` (0.000%), `pool_cap_pause` at lags 0, 2 and 4, `single_flow` at lags 0, 2 and 4, and lowered `pause_flows.c444` from 0.670% to 0.170% (by the count of the time), but `uniform.c222` fell from 0.991 to 0.968 (0.99 required), and a cap of 14 gave 0.973. With fewer cells per IM location the dispatcher has fewer candidates, and the matching loses slots (see the row above). At C(8,8,8) `pause_flows` (seed 150) gave 2.423% on that build against 1.172% with the park cap. A passing test would have failed, so the rule was not merged, and the park cap stays. A fixed cap of 6 with the 64-cell share met `im_cap_pause` (0.000%, 85.7% with the park cap) but ran `single_flow.lag4` at 0.635 of line rate, so it was taken back as well (E5 of `doc/design_review.rst`). |
| The dispatcher does not act on the link backlog levels, so flows of several input modules can share a center module's link to one output module | Every center module reports its levels and every input module receives them, but the dispatcher places a free queue by its own input module's load and never moves a pinned queue, so `MOVE_COUNT` reads 0. Two input modules can then pin line-rate flows to two ports of one output module on the same center module, and the flows share that link for good: 0.500 of line rate each in `om_fan_in` at C(4,4,4), a class-1 flow with no cell delivered beside a class-0 flow in `om_fan_in.c222`, and the line-rate phase after the events of `ecc_double.c242` and `fence_first_cycle.c232`. A permutation at m = n meets this at most output modules (`permutation.shift` and `permutation.random` at C(4,4,4), slowest flows 0.0000 and 0.0491), while at C(4,8,4) every flow keeps 0.99. Two builds of placement by level and moves of pinned queues (the architecture's center-module choice from depth feedback) ran `om_fan_in`, `om_fan_in.c222` and `ecc_double.c242` at line rate, but left `permutation.shift` and `permutation.random` at C(4,4,4) at 0.8791 and 0.6178 of offered, because a moved queue lands on a link that another bank of its own input module uses (J8 of `doc/design_review.rst`), and together with the exact class-0 correction and the summed cap they lowered `uniform.c222` on seed 3 to 0.9873, below the 0.9894 worst of four seeds before, so they were taken back (the moves are in the history of main, commit 5cafb3a). |
| A paused pair's location keeps its center module out of service for the pause | After a lost OM-to-CM return only the OM locations that the lost lane names are repaired, and a location of an unpaused port is cleared within 16 cycles of its last cell leaving the OM, but the repair of a paused pair's location waits for the pause to end, and the fence that then clears the input modules' counts keeps the module out of service meanwhile. Under uniform load at 0.95 the other flows lose about one eighth of their links for as long as the pause lasts (J6 of `doc/design_review.rst`, worked by hand, no test). |
| A level lane stuck at zero reads as every level idle | The all-zero word is a valid codeword of the level lane, so a broken lane driver shows no error, and uncorrectable level lanes are not counted (J12 of `doc/design_review.rst`). Levels are not used by the dispatcher yet. |
| `contain_mc.c222` fails on two further seeds | A sweep of the fence, lost-return and containment lines on seeds 1001 to 1003 (57 runs, not in the lists) failed `contain_mc.c222` on seeds 1001 and 1003: after the poisoned cells the class-1 flow from port 2 to port 0 ran at 0.0000 of line rate. It fails the same way on the RTL before the per-location repair, every cell was delivered once and in order, and the cause was not traced. |
| Latency bins of waits of 2^32 cycles or more | The egress takes a cell's latency from 32-bit cycle counts, so a cell that waits 2^32 cycles (about 11.2 s at 384 MHz) or more is binned by its latency modulo 2^32, as the interface specification states. `latency_bins` checks waits of 65,565 to 65,646 cycles. |
| A port fed across input modules can run short of a bulk class | In `dwrr_small_quantum.spread` at C(2,2,2), class 3 fed from one input of each input module, each beside a line-rate feed of class 1 or 2 that the port serves rarely, left the port without a class-3 cell in 896 of the 6,000 cycles of the window, so the byte shares followed the cells delivered (0.0219, 0.0657 and 0.9124 against quanta shares of 0.0156, 0.0469 and 0.9375). The egress serves the quanta when every class stays queued (`dwrr_small_quantum.shares`, within 1.12%). The cause in the dispatcher's placement was not traced. |
| Single-bit errors on return lanes are corrected but not counted | The lanes of the return networks have no ECC report of their own. |
| `flo_im_disp` misses 384 MHz at m = 16 | On the RTL of commit a2a8ecc the dispatcher misses by 350 ps at m = 16 (`make synth SYN_TOP=flo_im_disp SYN_PARAMS=CENTERS=16`, n = 8, r = 8, four classes), on a path from the slot phase register to a queue's hold register, where it missed by 174 ps on 1052be4 and by 159 ps with the exact class-0 correction alone. It meets the clock with 49 ps to spare at m = 8 and 13 ps at m = 12. The slot added at m = 16 with the CM class share and `CM_LOC_CAP` one cell larger is not built. |
| Whole-design synthesis at C(8,8,8) not run on the RTL of main | `make synth` at C(8,8,8) has not run on the RTL of main. Every unit meets the clock alone at default size (Synthesis), and the two levels meet it at C(2,2,2) and C(4,4,4) with two classes. The last complete run at C(8,8,8), with timing models built by a script of the team's own from the synthesis estimate on RTL older than 1052be4, missed by 30 ps in the dispatcher on a path that the dispatcher now registers, and a run with OpenROAD's models on 1052be4 was stopped after 49 minutes while the timer was still writing the model of flo_im_buf. |
| The top level is not placed and routed | Only the units are laid out, at C(4,4,4) (`tools/README.rst`). |
| Verilator does not lint the full-size top level | `make lint` lints every unit alone at C(8,8,8) and the top level at C(4,4,4). Alone at full size, with two shared cores, `flo_stats` took 628 s and 1.4 GB (its ECC adder trees) before its ECC counting was restructured and 73 s of processor time and 1.0 GB after, `flo_im_disp` 271 s and 1.5 GB, `flo_cm` 74 s and the others under 45 s, all without a warning. The dispatcher fits since its queue and credit blocks drive their status and credit vectors one bank or center module at a time, where Verilator had walked the whole vectors once for every bit read. Verilator's `-Wall` lint of the full-size `flo_top` (`verilator --lint-only -Wall` with the top file list and no size parameters) ran out of the machine's memory twice: beside a full-size simulation it was killed at 15.0 GB after 186 s of processor time, and alone in the full-size slot, beside the two-core CI run, at 22.8 GB after 494 s and 14.5 minutes. The three declarations that it reported as hiding outer names before it was killed have been renamed. It does not fit the CI machine and is not in `make lint`. slang and synthesis's reader check the full-size top level. |
| Coverage runs at reduced sizes only | `make coverage` merges C(2,2,2) and C(2,4,2) with two classes. A C(4,4,4) build with two classes took 752 s with two jobs and was left out of CI (`dv/tests/README.rst`). |
| Formal jobs still bounded, order out of reach, and the dispatcher's class-0 bound undecided for a free queue | In `make formal` the dispatcher credit and one-CM check as a whole runs 10 cycles (two of them in reset), the CM bank order check 12, the IM bank check 15 and the OM bank check 16. `make formal-induct` proves the OM bank, the dispatcher's credits and one CM per queue (without fence, repair and resynchronization, which its credit and queue units cover alone) and the fence with the credit counts without a bound, and its passing jobs take about 43 minutes, so it stays outside CI. The CM and IM banks stay bounded: in the CM bank's induction three of four groups pass but the group of address invariants was stopped undecided at 30 and again at 25 minutes, and the IM bank's first group was undecided at 30 minutes with about 6 GB, so their shadow invariants are checked beyond the bound only by their twins in the top-level tests. The fence proof assumes the latencies from a center module's enable to the last charge (8 cycles) and to the last link cell (15 cycles), which `flo_fence_inv` checks in the tests but no proof derives, and it leaves out drop notices and the repair of the CM to OM counts, which the repair model (`repair.m`) and the CM scheduler's proof cover. Order from source to destination is argued from the order of each stage and checked on `flo_top` only to 13 cycles, which no cell crosses (`make formal-deep`, a known issue). The dispatcher's class-0 bound is proved for a pinned queue to 32 cycles and is undecided for any queue (`im_disp_free`, a known issue, see above), and its twin `flo_im_disp_wait` is checked only in the lines with `+disp_bound` (`class0_latency.short`, `class0_free_queue`, `hot_spot`). The wait of a bulk class at the egress is proved by k-induction in refill rounds and cells per round (`egress_round`). |
| Multicast of a paused class | stalls for every member while the pause lasts, as the interface specification states. Only the other classes keep their rate (`multicast_pause`). |
| Mutants are proved equivalent at one size | Seven rows are proved equivalent on their modules at C(2,2,2) only. Four of those proofs rely on the reader of an output ignoring it without its valid bit (`dv/mutants/equivalent.txt`). |
| Synthesis reader warnings | reads that can pass the end of arrays of non-power-of-two depth (`make elab`), which no test has shown the design to issue. |
