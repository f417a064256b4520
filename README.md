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
 avail_*   <-----|  (r)        |   |  (r)       |        |  (m)     |        |  (r)     |   |  (r)       |<-- pause
                 +-------------+   +------------+        +----------+        +----------+   +------------+
                                      ^      |              |    ^                |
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
  first) with a pin table and exact per-location credit counters.
- Class 0 at strict priority in every stage, DWRR among the other classes at
  the egress, per-(port, class) pause.
- (72,64) SECDED on every data word and on the control words beside each
  cell; poisoned cells are dropped at the egress with their credits intact.
- Center-module fence, port flush, multicast group table with hitless commit,
  per-(port, class) counters and latency histograms, APB4 registers and a C
  register header (`sw/flo_regs.h`).

The design manual is `doc/architecture.rst`, the interface specification
`doc/interface.rst`, and the review findings with their tests
`doc/design_review.rst`. The team's own EDA tools and their commands are
described in `tools/README.rst`.

## Build and test

`make ci` is the test command of CI (`.ci/run` calls it). It runs these
targets:

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the top level (see the known issues for the sizes) |
| `make test` | unit tests (`dv/unit/tests.txt`) and top-level tests (`dv/tests/tests.txt`, `ci` list) in the simulator |
| `make elab` | synthesis's reader on the whole design at C(8,8,8) and C(4,4,4): no latch, loop, undriven or multiply driven net |
| `make mutants` | deliberate one-line faults, each on a copy of the RTL, against its test (`dv/mutants/mutants.tsv`) |

Outside CI: `make test-long` (full-size acceptance runs), `make model`
(Murphi models, needs rumur), `make synth SYN_TOP=unit`, `make synth-units`,
`make pnr` and `make equiv`.

## Measured results

Each figure names the target that measured it.

| Figure | Result | Target | Measured by |
|---|---|---|---|
| zero-load class-0 latency, C(8,8,8) | 25 cycles | 32 | `zero_load_latency` at full size, run by hand with the `test` runner |
| zero-load class-0 latency, C(4,4,4) | 25 cycles | 32 | `make test` (`zero_load_latency`) |
| class-0 latency under bulk load, C(4,4,4), 2,000 cycles | 43 cycles | 96 | `make test` (`class0_latency.short`) |
| single flow at line rate | 1.000 | 1.000 | `make test` (`single_flow`) |
| flow beside a paused class of its port | 1.000 of line rate | 0.99 | `make test` (`pause_beside_flow`) |
| pause isolation, C(4,4,4), 2 classes | 0.18% change | below 1% | `make test` (`pause_isolation.short`) |
| uniform load 0.95, m = 2n | 0.996 to 1.00 | 0.99 | `make test` (`uniform.c242`, `uniform.c484`) |
| uniform load 0.95, m = n, short runs | 0.982 to 0.988 | 0.99 | `make test` (`uniform`, `uniform.c222`, `uniform.c444`, `uniform.lag0`), misses listed below |
| unbalanced traffic, C(4,4,4), w = 0, 0.25, 0.5, 0.75, 1 | 0.967, 0.962, 0.956, 0.953, 0.975 | 0.92 | `make test` (`unbalanced.*.c444`) |
| unbalanced traffic, C(4,4,4), 20,000 cycles | 0.955 to 0.977 | 0.92 | the seeds and lengths of `unbalanced.*.c444.long`, run by hand in the simulator |
| DWRR byte shares | within 0.3% of the quantum shares | | `make test` (`dwrr_shares`) |
| multicast, every member one copy in order, commit while cells arrive | pass at C(2,2,2) and C(4,4,4) | | `make test` (`multicast*`) |
| fence mid-traffic, C(4,4,4) at 0.675 load | no loss or reordering, 0.994 of offered delivered | | `make test` (`fence`) |
| flush with a stalled or paused port | no flushed cell delivered, other ports unaffected | | `make test` (`flush*`) |
| pin, credit, return and fence messages | no error, 680,763 states, 25 s | | `make model` (`protocol.m`) |
| dispatcher read-ahead pipeline | no error, 810,083 states, 125 s | | `make model` (`disp_pipeline.m`) |
| one-line RTL faults (mutants), 15 in control logic and 15 in data | 24 killed, 6 proved equivalent, none waived | 30 rows, at most 2 waived | `make mutants` (`dv/mutants/README.rst`) |

Synthesis at the slow ASAP7 corner (RVT, SS) against `syn/flo.sdc` at
384 MHz, each unit alone at default size, from `make synth-units`
(`make synth SYN_TOP=flo_im_disp` for the dispatcher's latest figure). Slack is
the synthesis estimate of the layout. Area includes the RAM macros.

| Unit | Slack (ps) | Cells | Registers | Macros | Area (um2) |
|---|---|---|---|---|---|
| flo_ingress | 150 | 75,078 | 16,561 | 128 | 40,631 |
| flo_im_buf | 14 | 494,551 | 74,203 | 288 | 499,035 |
| flo_im_disp | -52 | 889,624 | 77,477 | 0 | 101,410 |
| flo_im_disp, m = 16 (before the second attempt) | -1,016 | 1,545,812 | 98,542 | 0 | 173,325 |
| flo_cm | 77 | 945,241 | 190,374 | 320 | 1,009,794 |
| flo_om | 0 | 308,536 | 55,108 | 320 | 528,287 |
| flo_egress | 1 | 84,825 | 25,601 | 0 | 13,206 |
| flo_credit | 1,593 | 10,690 | 2,304 | 0 | 1,226 |
| flo_fence | 862 | 326 | 56 | 0 | 39 |
| flo_stats | 22 | 309,571 | 65,248 | 0 | 45,534 |
| flo_regs | 12 | 2,509 | 571 | 0 | 344 |

Layout with `make pnr`, one unit at a time from `syn/config.mk` at the WC and
BC corners, and equivalence of the routed netlist with `make equiv`:

| Unit | Size | Cells | Setup (ps) | Hold (ps) | Router DRC | Equivalence |
|---|---|---|---|---|---|---|
| flo_egress | C(4,4,4), 2 classes | 56,179 | +364.9 | +16.4 | 0 | proved |
| flo_regs | default | 3,736 | +276.4 | +15.3 | 0 | proved |
| flo_ingress | C(4,4,4), 2 classes | 75,356 | +755.1 | +20.6 | 0 | proved |
| flo_im_buf | C(4,4,4), 2 classes | 227,458 | +175.4 | -323.4 | 0 | not run |

## Known issues

Work may land with these. A release has none of them.

| Issue | Reason or figure |
|---|---|
| Uniform load 0.95 delivered below 0.99 in short runs when m = n | 0.983 at C(4,4,4) over 2,000 cycles (`uniform`, which passed at 0.995 before the dispatcher change that lifted the unbalanced sweep from 0.51 to 0.96), 0.987 at C(2,2,2), 0.988 at C(4,4,4) with two classes, 0.982 with the scheduler at lag 0. Class 3 builds a backlog in the measuring window. Over 8,000 to 20,000 cycles they deliver 0.986 at C(2,2,2) and 0.999 to 1.000 at C(4,4,4) (runs by hand). |
| Full-size acceptance runs not in any list that CI runs | The C(8,8,8) simulation peaks at about 17.5 GB, so it cannot run beside other jobs. `zero_load_latency` at full size passed by hand (25 cycles). The 100,000-cycle class-0 bound, the pause-isolation run with eight pairs and the C(8,8,8) unbalanced sweep have not been run (`make test-long`). |
| `flo_im_disp` misses 384 MHz | -52 ps at m = 8 after a second attempt that took the rank search off the path into the class-0 pass (`make synth SYN_TOP=flo_im_disp`), from -400 ps at the first. At m = 16 the first build missed by -1,016 ps, and the second has not been synthesized at m = 16. |
| `flo_im_buf` fails hold in layout | -323 ps at C(4,4,4), at inputs that drive macro data pins through a deep clock tree (`make pnr`). |
| Layout not run for most units | `flo_cm`, `flo_om`, `flo_im_disp`, `flo_credit`, `flo_fence`, `flo_stats` and the top level have not been placed and routed. Reset is not timed (false path). |
| Verilator lint runs only at C(4,4,4) | At C(8,8,8) Verilator was killed after about five minutes on this machine. slang and synthesis's reader do check the full size. |
| Coverage and formal targets are not written | Every unit now runs at the top level, so line and branch coverage, the SymbiYosys proofs and their twins as concurrent assertions are due. A Verilator build of the top-level testbench took 42 minutes at C(4,4,4). |
| ECC counters can undercount | Two stages that report an error for the same source port in one cycle are merged into one count. |
| Fencing on an uncorrectable error | `CTRL.AUTO_FENCE` is stored but has no effect. |
| ECC injection at the top level | Control-word and data errors are tested in the unit tests only. |
| Dispatcher placement rules are only partly shown | `stalled_link_moves` misses its bound at m = 8, and `free_beside_pinned` does not build up the wait it is meant to bound. The dispatcher unit test runs with `HOLD_SLOTS` 8 and `URGENT_SLOTS` 16, not the defaults of 5 and 64. The cycle model of the dispatcher picks a waiting queue's link after the correction, where the RTL now picks it before. |
| Many paused pairs of one class at one input | With `IM_LOC_CAP` at 16, four or more paused pairs of one class at one input can hold the whole 64-cell class share of that bank, and other flows of that class from that input then run on their reserved cells. One paused pair beside a line-rate flow is tested (`pool_cap_pause`). |
| Multicast of a paused class | stalls for every member while the pause lasts, as the interface specification states; only the other classes keep their rate (`multicast_pause`). |
| Mutant proofs are of modules at C(2,2,2) | Six mutants are proved equivalent rather than killed (`dv/mutants/equivalent.txt`). Four of the proofs hold an output at 0 while its valid bit is low, so they rely on the reader of that output, which is named in the file. The dispatcher has no rows in the table yet. |
| Synthesis reader warnings | warnings of reads that can pass the end of arrays of non-power-of-two depth (`make elab`), which the design never issues. |
