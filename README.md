# Redondo-DCLS 1.0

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
| `make lint` | Verilator `-Wall` and slang on the full and the reduced build, dual and triple-core |
| `make elab` | Yosys reads the whole design, dual and triple-core, and checks for latches, loops and undriven or multiply driven nets |
| `make lint-triple`, `make elab-triple` | the triple-core part of `make lint` (`rtl/triple.f`, `rtl/triple_reduced.f`) and of `make elab` (full triple-core build) alone |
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

## Release 1.0

This is release 1.0. It contains every feature above, in the full build that
goes on the chip and the reduced build that the proofs and the slot-pool tests
use. Before the release the RTL was read unit by unit for data corruption and
hangs, and the specification was completed where it had left an outcome open.
Seven faults were fixed, each with a test that failed before the fix
(`doc/design_review.rst`, release review rows 3.1 to 3.7). The main ones are
an unmarked close between the records of one instruction, a false repeated
target after the 8-bit target id wrapped, a self-test that could start during
a rollback, and interval tags that could wrap in the reduced build under
back-to-back fences. No data corruption or hang that the block can reach is
known in this release. Two latent cases in the replay log that its neighbour
never produces were listed at the release and have since been fixed (release
review row 3.8).

The release runs were made on clean checkouts. `.ci/run` (with `make lint`,
`make elab`, `make formal`, `make mutants`, `make test` and `make coverage`),
`make measure` and `make model` ran on commit 4d31f56. Everything in
`.ci/run` passed there except the last check of `make coverage`, which
found four exclusion lines whose line numbers a merge had moved. Commit
a167381 corrects the numbers, and the coverage report run again over the same
coverage data passes. `.ci/run` on commit 9c7f8f5 then passed whole in 32
minutes, with 72 tests passed, 0 failed and the coverage check passed. Later commits change documents and turn the case-reach checks of two tests into misses, which `make test` still counts as failures (both tests rerun alone and pass). `make synth` and
`make gls` ran on commit c3a4692, whose `rtl/` is the same as the release's.
`make pnr` ran unit by unit on the units whose RTL changed since their last
layout, as far as the time allowed (below).

## Measured results

Figures from `make measure`, which runs the compare, signature, stall and
program tests of the full build and collects the figures they print.

| target | requirement | measured by `make measure` | runs |
|---|---|---|---|
| stagger slip | zero in every test | 0 | 42 |
| output mismatch to fault outputs | exactly 3 cycles | 3 in every compare group | 8 |
| last checker retire to rollback start (main halt) | exactly 4 cycles | 4 | 8 |
| rollback length, excluding acknowledgements | fixed, at most 72 | 56 every time | 33 |
| retirement stall, two-wide, 30% stores, random destinations, 256-instruction intervals | under 3% | 2.09% | 1 |

The runs column counts every top-level test log of the release's `make test`
that prints the figure, which `make measure` collects with its own 19 runs.

`make test` runs 20 unit tests, 42 full-build and 12 reduced-build top-level
tests: 72 pass and 2 are listed known failures (`top/merged`, below, and
`unit/rpl_wait`, which passes since the fix of release review row 3.8). `make coverage` measures 100% of the RTL's lines (1,950), branches
(741) and expression terms (2,353) after 3 line, 5 branch and 35 term
exclusions, each with its reason in `dv/coverage/exclusions.txt` (99.3%, 99.3%
and 93.9% before them), and every cover point of the test plan but one waived
as unreachable is hit. `make formal` proves eight properties on the reduced
build, all of them unbounded by k-induction, and reaches five covers
(`doc/formal.rst`). `make mutants` kills 29 of 32 deliberate test bugs, and
the other three are equivalent (below). `make model` checks the two rumur
protocol models (`ivl_msg` 12,362,344 states in 49 s, `ivl_cycle` 577,703
states in 124 s, no error). `make sweep` (outside CI) reruns the top-level
lines with new seeds and fault points. With 50 seeds it ran 2,500 runs without a failure on the RTL from
before the release fixes, and with 3 seeds on the release commit it ran 162 runs: 151 passed, 3 were the known `top/merged`, and 8 missed their tuned case, none failed
(`doc/verification.rst`).

`make synth` (outside CI) synthesizes the full-size block with the stock ORFS
flow on ASAP7 and times the netlist with OpenSTA against `syn/constraints.sdc`
at 450 MHz (2,220 ps). Before placement nothing fails:

| figure | measured by `make synth` |
|---|---|
| cells | 218,899 (4 fakeram7_128x64, 2 fakeregfile_64x64) |
| area | 32,755.8 um2 |
| setup at the slow corner | worst slack +148.7 ps, no failing endpoint of 38,194 |
| hold at the fast corner | worst slack +20.2 ps, no failing endpoint |

`make gls` runs `program_copysum` on that netlist, which passes, and checks in
Icarus that the netlist, started from X, leaves reset with all 39 control
outputs and 40 payload fields known, which holds for 500 cycles.

The block is far past 40,000 cells (the reduced build is 97,549), so
`make pnr` lays it out unit by unit from the one config (`syn/config.mk`) and
SDC. `rdd_cps` and `rdd_vsb` run at reduced size, and `rdd_cps_pool` runs at
full size so that the four pool macros are placed. A unit laid out alone sees
the other units only through the SDC's port budgets (40% of the period on each
side), so no path between units is timed with real wires. For the block as a whole the figure is the `make synth` slack
above, taken before placement.

Layout figures from `make pnr`, run one unit at a time (`RDD_UNITS`).
"Routed" means the stock flow ran to its final report and the sign-off check
found no unrouted net, no router DRC violation and the slack below from
extracted parasitics at both corners. Rows marked earlier come from an earlier
`make pnr` run whose unit RTL has not changed since.

| unit | RTL laid out | stage reached | setup WNS slow / fast (ps) | hold WNS slow / fast (ps) |
|---|---|---|---|---|
| ivl | release | routed, setup missed (below) | -72.9 (5 endpoints) / +209.8 | +86.7 / +37.2 |
| err | release | routed | +626.6 / +1003.9 | +84.9 / +37.4 |
| stc | release | routed | +131.8 / +304.1 | +78.5 / +35.3 |
| cmp | unchanged, earlier run | routed | +860.9 / +1121.5 | +67.0 / +30.7 |
| rbk | unchanged, earlier run | routed | +183.6 / +322.5 | +101.0 / +37.0 |
| sig | unchanged | detailed routing, fourth pass when the release was cut (3,776, 818 and 686 violations after the first three) | +0.05 slow after global routing | not measured |
| rpl | unchanged | global routing, then stopped in detailed routing to free memory | +168.5 slow after global routing | not measured |
| rcm | release, changed since (below) | global routing, then stopped in detailed routing to free memory | -1.8 slow after global routing (`u_free.unref_q` to `u_free.bank_unref_q`) | not measured |
| vsb (reduced) | unchanged | detailed routing, second pass (4,615 violations after the first) when the release was cut | not measured | not measured |
| cps (reduced) | unchanged | not run | | |
| cps_pool (4 macros) | earlier run, since changed only by the removal of the checker-only `hold_overflow` output | detailed routing, stopped for time in the second pass | +0.11 slow after global routing, on that `hold_overflow` output | not measured |
| stg | changed in the release (ready term, `fabric_idle`) | not run on the release RTL | +66.3 slow after global routing of the earlier RTL | not measured |

err and stc were laid out at commit c3a4692 and ivl at commit 92edf0e (the run
before it missed by 78.9 ps). Both ivl and err have changed since (the
match-first selection moved into err), and neither has been laid out again
(known issues).

The test programs' commit logs come from Spike, taken from the PyPI package
`spike`, which ships a Spike binary. They are generated by
`dv/tests/cases/generate.sh` and committed, so CI needs neither the compiler
nor the simulator.

## Known issues

- The triple build is not complete. `rdd_err`, `rdd_ivl` and `rdd_rbk`
  carry its classification, resynchronization close and schedule behind
  generates on the core count, and the dual build elaborates their release
  logic. In this tree `rdd_top` ties their vote and third-core inputs to the
  dual values, so the triple build runs only in `unit/resync`, against
  models of `rdd_cmp`, `rdd_sig`, `rdd_stg` and the pool. There every
  resynchronization takes 62 cycles, counted as the interface says, and a
  rollback of the three cores 56. No top-level test, proof, coverage run or
  layout covers the triple build yet. That the dual build of the three units
  kept its logic was checked once with Yosys (`equiv_make`, `equiv_simple`
  and `equiv_induct`, 5 steps) against their sources before the triple build,
  on the full configuration; the check is not part of any make target.

- `make pnr` is not complete. Of the twelve layout runs, ivl, err and stc
  were laid out on the release RTL and routed, ivl with a setup miss (next item), and cmp and rbk keep their
  earlier routed results. sig, rpl and rcm reached global routing on
  unchanged RTL: sig at only +0.05 ps at the slow corner, so its CRC update
  may need a pipeline change once routed, and rcm at -1.8 ps on an internal
  path of its free-slot logic. That path, a 96-input count per bank, is now
  split over the column-OR cycle, and the slot choice selects on
  `ivl_alloc_r2` last (microarchitecture document, Free-slot supply).
  Synthesis of `rdd_rcm` alone before placement gives at least +1,378.6 ps
  on both stages of the counts (+1,065.8 ps and +1,114.3 ps on the release
  RTL's free and unreferenced counts) and +140.7 ps worst slack
  (-51.5 ps on the release RTL, on the port-budget path from `ivl_entry_r2`
  to `rcm_slot_r2`). The changed rcm has not been laid out. Detailed
  routing of a 24,000 to 31,000-cell unit needs up to 9 GB and more than an
  hour here, so at most two could route at once beside the release runs.
  rpl and rcm were stopped to keep memory for sig. stg, whose RTL changed in the release, was not laid out on
  it, and cps at reduced size was not run. The paths between units are timed
  only through the SDC's port budgets (40% of the period on each side), and
  the block as a whole only by `make synth` before placement.
- `rdd_ivl` missed setup at the slow corner by 72.9 ps on five endpoints
  when laid out alone at the release. The match-first rule (review row 3.3)
  made a path that entered `rdd_ivl` (`sig_cmp_*`, `err_freeze`), passed the
  target update and left for `rdd_err` in the same cycle. `rdd_ivl` now gives
  `rdd_err` the standing target and the target a match of its oldest pending
  interval would make, both from registers, and `rdd_err` applies the match
  itself (microarchitecture, Match first), so every output of `rdd_ivl` is a
  register and the SDC no longer gives the signature-compare inputs a special
  arrival. Synthesized alone with the stock ORFS flow at commit 3866ad9
  and timed with the port budgets of the SDC, ivl has no input-to-output
  path and a worst setup slack of +395.3 ps at the slow corner before
  placement, and err +648.0 ps. Neither has been laid out again, so no placed
  figure shows the fix yet.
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
  intervals only behind a mismatch (`merge_burst`), and second review case 2.6
  runs only in the reduced build (`reduced/held_dropped`,
  `reduced/doorbell_dropped`).
- A replayed request that reaches `rdd_rpl` in the cycle its entry's
  response arrives, and a replayed request while `rpl_full` is set, are
  tested only in the unit tests (`unit/rpl_wait`, `unit/rpl`, `unit/stg`).
  `rdd_stg` starts a special request only with nothing outstanding, and the
  log never fills (below), so no top-level test reaches either case.
- The interface does not say whether a trap taken after a logged request's
  response (an access fault on an error response, say) carries the device,
  atomic or exclusive flag. If no record does, `rdd_rpl` never marks that
  entry retired. The next logged instruction's retirement marks it instead,
  and from then on the log keeps one stale entry behind the newest. The next
  rollback then compares the first replayed request with the stale entry and
  declares the pair uncorrectable. No test drives an error response to a
  special request, and the testbench cores take no traps.
- Several reduced-build streams are tuned to when the reduced build's
  retirement ready falls. `rdd_rcm_grant` reserves two slots for each of four
  retirement cycles in a parity group, and a reduced bank holds only four, so
  with one referenced or in-flight slot in a group ready falls in every cycle
  after two granted ones. The watermark pair and
  `reduced/pending_full_dropped` end with `TEST MISSED` if that changes.
  `reduced/older_target` and `older_target_late` reach their case with 6 and
  7 of 50 seeds in `make sweep`, and `doorbell_dropped` runs the same way for
  every seed, so the sweep adds little for these three.
- No top-level test reaches the tag-room stall (review row 3.5). It runs in
  `unit/ivl_vsb_reduced`, and the assertion `a_tag_lead` holds in every test.
  That the full build never reaches it without a mismatch (lead at most 9 of
  the 10 allowed) is a written argument, not a proof. The cycle protocol model
  contains the rule but never exercises it.
- An unmarked close between the records of one instruction runs at the top
  level on a synthetic stream (`top/split_close`), because no committed
  program retires a CSR instruction or a trap soon after a buffered store.
  The stall close cannot fall there for pool slots in the full build, and the
  case with store-buffer space is not tested.
- The core must not trust `st_drained` for 3 cycles after it retires a
  buffered store (core contract rule 6). The testbench cores wait 8, so the
  edge of that window is not exercised.
- Mutants (`make mutants`, in CI): `dv/mutants/mutants.tsv` holds 32
  deliberate one-line faults. 29 are killed. m17 and m20 are waived as
  equivalent on a written argument (`dv/mutants/waived.txt`), and m34 is
  proved equivalent by a bounded miter (`dv/mutants/equiv`, depth 12 from
  reset) plus the argument in `dv/mutants/equivalent.txt`.
- Formal: every proof is unbounded, but each runs against models of the
  neighbouring units, and the invariants about those models have no
  counterpart in the bound checkers. The replay-log proof checks the log
  against a model of `rdd_stg`'s request sequence, not the `rdd_stg` RTL. The
  store merging proof draws granules from four addresses, checks data only
  where the strobe is set, and its data task holds only together with the
  control task of the same harness. Its data task took up to 755 s on a
  loaded machine, so `formal/run.sh` allows 30 minutes a task.
- The replay-log proof shows that, under the specified protocol, the reduced
  build's log never holds more than one entry, so `rpl_full` never rises and
  the log's answer for an entry still waiting for its response is never used.
  Its model of `rdd_stg` asks the log whatever its fill and sends only while
  `rpl_full` is low, as `rdd_stg_issue` does, but it is kept in step with the
  RTL by hand.
  The top level asserts in every test that `rdd_stg` never asks about an entry
  still waiting (`dv/checkers/rdd_top_chk.sv`).
- The reference model predicts every close and every drop from the ports and
  checks each close against the design's close cycle by cycle. A drop has no
  signal of its own, so it is checked through `CNT_VICTIM`, the rollback
  target, the target moves that store release depends on and the unmarked
  closes. A drop made a cycle late that changes none of these is not seen.
  The model compares `CNT_AFTER` as zero or non-zero only. It delivers a
  response whose request was accepted in the cycle halt rises, which the
  specification does not settle (it cannot happen in a rollback).
- `STATUS[7:5]` is given as the number of pending intervals, which differs
  from the kept checkpoints after a short-pool drop. No test reads it in that
  state.
- `hidden_state_broken` checks the first error record against the model, but
  it cannot pin the source of the uncorrectable event, because later
  mismatches overwrite the latest record before an APB read can see it.
- Coverage: a failing test writes no coverage data (Verilator stops at
  `$fatal`), so `make coverage` counts nothing from `top/merged`. Verilator
  5.052 does not count some terms in the body of a loop that picks a head
  (four such terms of `rdd_rpl` are excluded for that reason). Toggle coverage
  is not measured.
- The cycle protocol model (`ivl_cycle`) took 124 s in the release run and
  251 s on a more loaded machine before, against its 300 s limit.
