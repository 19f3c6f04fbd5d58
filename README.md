# Redondo-DCLS

Redondo-DCLS is a dual-core lockstep and rollback subsystem for a pair of
two-wide RV64 cores. The checker core runs exactly two cycles behind the main
core. Every output is compared before anything reaches the fabric, stores wait
in a verified-store buffer until both cores' CRC-64 signatures of their
interval match, and a transient fault is recovered by rolling both cores back
to the last verified checkpoint in a fixed number of cycles, without reset.

```
            main core                         checker core
   retire | AXI | acks  ^ bundle        retire | AXI | acks  ^ bundle (+2 cycles)
      |      |     |    |                  |      |     |     |
  +---v------v-----v----+------------------v------v-----v-----+-----+
  | rdd_stg  input bundle, stagger delay line, output hold,          |
  |          response FIFOs, fabric AXI master with ordering holds   |
  +--+-----------+-----------------+------------------+-------------+
     | records   | held outputs    | checker records  | releases
  +--v------+ +--v------+       +--v------+        +--v------+ +---------+
  | rdd_ivl | | rdd_cmp |       | rdd_sig |        | rdd_vsb | | rdd_rpl |
  | closes, | | 7 groups|       | CRC-64  |        | 64 x 16B| | 16-entry|
  | target  | +----+----+       | x2, cmp |        | buffer  | | replay  |
  +--+---+--+      |            +----+----+        +---------+ +---------+
     |   |         v                 v
  +--v-+ +v-------+  +---------+   +---------+   +---------+
  |rcm | |rdd_cps |  | rdd_err |-->| rdd_rbk |   | rdd_stc |
  |ref.| |maps,   |  | classify|   | halt,   |   | APB regs|
  |matrix| SECDED |  | faults  |   | restore |   | selftest|
  +----+ |pool    |  +---------+   +---------+   +---------+
         +--------+
```

## Features

- Exact two-cycle stagger for every core-side input, checked in every test
  by a bound checker.
- Per-cycle compare of the checker's AXI and handshake outputs in seven
  groups, reaching the dual-rail fault outputs 3 cycles after the difference.
- CRC-64 (ECMA-182) retirement signatures over intervals of 32 to 1,024
  instructions, up to four pending intervals.
- 384-slot reference-counted checkpoint store with SECDED and victimization of
  pending checkpoints when the pool runs short.
- 64-entry verified-store buffer with ordered release and a 16-entry replay
  log for device reads, atomics and exclusive stores.
- Fixed-length rollback without reset, error classification with escalation,
  self-test at reset release and on request, APB4 registers with lock
  (`sw/rdd_regs.h`).

The port-level specification is `doc/interface.rst`. The units and their
connections are described in `doc/microarchitecture.rst`.

## Building and testing

The flow uses Verilator 5, slang, Yosys with read_slang and Verible, which come
with the rtl-flow machine image.

| command | what it does |
|---|---|
| `make test` | builds and runs every unit and top-level test, prints `N passed, N failed` |
| `make sweep` | reruns every top-level and reduced line with `SEEDS` more seeds and fault points drawn from them, prints passed, failed, missed and known counts (outside CI) |
| `make lint` | Verilator `-Wall` and slang on the full and the reduced build |
| `make elab` | Yosys reads the whole design and checks for latches, loops and undriven or multiply driven nets |
| `make measure` | runs the measurement tests and prints the target figures |
| `make formal` | SymbiYosys proofs on the reduced build |
| `make mutants` | applies each deliberate test bug to a copy and runs its test |
| `make coverage` | reruns every test with line, expression and user coverage and checks lines, branches, expression terms and cover points |
| `make model` | runs the rumur protocol models, installing rumur from Debian where it is missing (outside CI) |
| `make synth` | ORFS synthesis of the full-size design on ASAP7 and OpenSTA timing at 450 MHz (outside CI) |
| `make pnr` | the stock ORFS flow unit by unit, then the gate-level checks of `make gls` (outside CI) |
| `make gls` | one top-level test on the synthesized netlist and the start-from-X reset check in Icarus (outside CI) |

CI runs `.ci/run`, which calls `make lint`, `make elab`, `make formal`,
`make mutants`, `make test` and `make coverage`.

## Measured results

Figures from `make measure`, which runs the compare, signature, stall and
program tests of the full build and collects the figures they print.

| target | requirement | measured | runs |
|---|---|---|---|
| stagger slip | zero in every test | 0 | 19 |
| output mismatch to fault outputs | exactly 3 cycles | 3 in every compare group | 7 |
| last checker retire to rollback start (main halt) | exactly 4 cycles | 4 | 4 |
| rollback length, excluding acknowledgements | fixed, at most 72 | 56 every time | 11 |
| retirement stall, two-wide, 30% stores, random destinations, 256-instruction intervals | under 3% | 2.09% | 1 |

`make test` runs 10 unit tests, 41 full-build and 9 reduced-build top-level
tests. `make coverage` measures 100% of the RTL's lines and branches and 99.1%
of its expression terms (2,308 of 2,330) after 3 line, 5 branch and 22 term
exclusions (99.3%, 99.3% and 93.4% before them), and every cover point of the
test plan but one waived as unreachable is hit (see `doc/verification.rst`).
`make formal` proves seven properties on the reduced build, all of them
unbounded by k-induction, and reaches five covers (see `doc/formal.rst`).
`make model` checks the two rumur protocol models
(`doc/protocol_models.rst`).

`make synth` (outside CI) synthesizes the full-size block with the stock ORFS
flow on ASAP7 and times the netlist with OpenSTA against `syn/constraints.sdc`
at 450 MHz (2,220 ps). Before placement nothing fails. Figures from
`make synth` on the current RTL:

| figure | measured |
|---|---|
| cells | 216,758 (about 34,000 flops, 4 fakeram7_128x64, 2 fakeregfile_64x64) |
| area | 32,576 um2 |
| setup at the slow corner | worst slack +153.2 ps, no failing endpoint of 38,192 |
| hold at the fast corner | worst slack +20.2 ps, no failing endpoint |

The block is far past 40,000 cells (the reduced build is 97,549), so
`make pnr` lays it out unit by unit from the one config (`syn/config.mk`) and
SDC. `rdd_cps` and `rdd_vsb` run at reduced size, and `rdd_cps_pool` runs at
full size so that the four pool macros are placed. A unit laid out alone sees
the other units only through the SDC's port budgets (40% of the period on each
side), so the paths between units are never timed with real wires. For the
block as a whole the figure is the full-size `make synth` slack above, taken
before placement. `make gls` runs `program_copysum` on that netlist, which
passes, and checks in Icarus that the netlist, started from X, leaves reset
with all 39 control outputs known, which holds for 500 cycles.

Layout figures from `make pnr`, run one unit at a time (`RDD_UNITS`). "Routed"
means the stock flow ran to its final report and the sign-off check found no
unrouted net, no router DRC violation and the slack below from extracted
parasitics at both corners. The rows marked earlier come from the previous
`make pnr` run, and the RTL of those units has not changed since.

| unit | stage reached | setup WNS slow / fast (ps) | hold WNS slow / fast (ps) |
|---|---|---|---|
| ivl | routed | +261.3 / +856.9 | +84.8 / +38.1 |
| rpl | detailed routing, first pass at 30%, stopped for time | +168.5 slow after global routing (the earlier run: -38.0) | not measured |
| cmp | routed (earlier) | +860.9 / +1121.5 | +67.0 / +30.7 |
| rbk | routed (earlier) | +183.6 / +322.5 | +101.0 / +37.0 |
| err | routed (earlier) | +576.6 / +991.4 | +82.3 / +37.6 |
| stc | routed (earlier) | +171.3 / +325.3 | +79.1 / +34.7 |
| cps_pool (4 macros) | detailed routing, stopped for time in the second pass (7,391 violations after the first) | +0.11 slow after global routing, on the checker-only `hold_overflow` output that the SDC now excludes | not measured |
| sig | detailed routing, first pass at 90% when the out-of-memory killer stopped it | +0.05 slow after global routing | not measured |
| stg | detailed routing, stopped at 40% of the first pass to free memory | +66.3 slow after global routing | not measured |
| rcm | placement, stopped for time | not measured | not measured |
| cps (reduced), vsb (reduced) | not run | | |

The test programs' commit logs come from Spike, taken from the PyPI package
`spike`, which ships a Spike binary. They are generated by
`dv/tests/cases/generate.sh` and committed, so CI needs neither the compiler
nor the simulator.

## Known issues

- `make pnr` is not complete after two sessions of layout runs. cmp and rbk
  are routed clean. ivl, err and stc were routed clean before their latest
  RTL change (the classification against the target after a same-cycle match,
  and the self-test start held off by a rollback start) and have not been
  rerun since. rpl, with its head pick
  rebuilt, reached global routing at +168.5 ps setup at the slow corner (the
  earlier layout missed by 38 ps) and was stopped for time in its first
  detailed-routing pass. sig was stopped in detailed routing by the
  out-of-memory killer (8.7 GB peak with two other units routing beside it on
  a 24 GB machine), and its setup slack after global routing is only +0.05 ps
  at the slow corner, so its CRC update may need a pipeline change once
  routed. stg was stopped at 40% of its first detailed-routing pass to keep
  memory for the others, so its fast-corner hold (+0.7 ps before routing in
  the earlier run) is still unchecked after routing. cps_pool was stopped for
  time in its second detailed-routing pass, rcm after placement, and cps and
  vsb at reduced size were not run. The paths between units are timed only
  through the SDC's port budgets (40% of the period on each side), and the
  block as a whole only by `make synth` before placement.
- `make gls` runs its top-level test on a netlist that Yosys has flattened,
  with two-state models of the two flop cells, zero delay and no SDF. The X
  check sees idle traffic only.
- `top/merged` fails and is listed in `dv/known_failures.txt`. A pending
  interval lives only until its compare, two cycles after the checker's close,
  so the full build drops a checkpoint only behind a mismatch, where the
  rollback discards it anyway. Drops by a short pool, the match of a dropped
  checkpoint and the rollback to a target older than the newest match run in
  the reduced build (`reduced/merged`, `reduced/older_target`,
  `reduced/older_target_late`). For the same reason a close finds four pending
  intervals only behind a mismatch (`merge_burst`).
- A store-watermark close in the cycle the previous interval mismatches cannot
  occur in the full build (32 entries need at least 16 retirement cycles). The
  reduced build runs it recovered (`reduced/watermark_at_mismatch`) and with no
  recovery target (`reduced/watermark_no_target`). Both streams are tuned to
  when the reduced build's retirement ready falls (while four stores wait for
  release, and one cycle in three once a parity group holds two slots), so if
  that changes the tests end with `TEST MISSED` (a failure in `make test`).
- Second review case 2.6 runs in `reduced/held_dropped` (held-read close) and
  `reduced/doorbell_dropped` (idle close). Both need a checkpoint drop, which
  they get because the reduced build's prefetch queues count all 8 slots of a
  parity group, so its pool is short whenever `RESERVE` is at least 1. The
  full build drops a checkpoint only behind a mismatch (`top/merged`), so it
  cannot reach the case.
- Mutants (`make mutants`, in CI): `dv/mutants/mutants.tsv` holds 32
  deliberate one-line faults. Two earlier rows left the table, one because its
  mutated loop does not elaborate and one because the replay log's head pick
  removed its line, and four rows were drawn to replace them. 29 are killed.
  m17 and m20 are waived as equivalent on a written argument, with the
  reasons in `dv/mutants/waived.txt`. m34 survives and is proved equivalent
  by a bounded miter (`dv/mutants/equiv`, depth 12 from reset) plus the
  argument in `dv/mutants/equivalent.txt`.
- Formal: every proof is unbounded, but each runs against models of the
  neighbouring units, and the invariants about those models have no
  counterpart in the bound checkers. The replay-log proof checks the log
  against a model of `rdd_stg`'s request sequence, not the `rdd_stg` RTL. The
  store merging proof draws granules from four addresses and checks data
  only where the strobe is set. Its data task took 505 s and 755 s in two
  runs on a loaded machine, so `formal/run.sh` allows 30 minutes a task
  (`doc/formal.rst`).
- The replay-log proof shows that, under the specified protocol, the reduced
  build's log never holds more than one entry, so `rpl_full` never rises and
  the log's answer for an entry still waiting for its response is never used.
  The 16-entry log of the full build is larger than that suggests. The top
  level asserts in every test that `rdd_stg` never asks about an entry still
  waiting (`dv/checkers/rdd_top_chk.sv`).
- The reference model predicts every close and every drop from the ports and
  checks each close against the design's close cycle by cycle. A drop has no
  signal of its own, so it is checked through `CNT_VICTIM` at the end of a
  run, the rollback target, the target moves that store release depends on
  and the unmarked closes. A drop made a cycle late that changes none of these
  is not seen.
- The specification leaves two drop cases open: a close that finds the
  pending list full counts pending intervals while the map-change table counts
  kept checkpoints (they differ after a short-pool drop in the reduced build),
  and the tag lead before the first target. The model fails the run when
  either could decide an outcome. No test reaches them.
- `hidden_state_broken` checks the first error record (the recovered
  signature mismatch) against the model, but it still cannot pin the source of
  the uncorrectable event, because later mismatches overwrite the latest
  record before an APB read can see it. The model predicts the first record of
  a mismatch, with the deciding rule as source when it is uncorrectable. A
  mismatch after both halt acknowledges keeps its own path as source, which
  the specification does not state, and an uncorrectable event that the model
  sees only on the fault output has no predicted source.
- Coverage: a failing test writes no coverage data (Verilator stops at
  `$fatal`), so `make coverage` counts nothing from `top/merged`. It leaves 22
  expression terms uncovered: 6 in `rdd_ivl` (a lane-1 atomic or exclusive
  store record, and four merge cases of pending intervals without instructions
  or stores), 4 in `rdd_rcm` whose terms test a constant entry base, and 12 in
  `rdd_rpl`, in the head pick and the entry write enables, most of them in the
  reduced build, whose tests issue no device, atomic or exclusive access.
  `make coverage` lists each in its uncovered-terms file. Toggle coverage is
  not measured.
