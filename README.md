# Redondo-DCLS

Redondo-DCLS is a dual-core lockstep and rollback subsystem for a pair of
two-wide RV64 cores. The checker core runs exactly two cycles behind the main
core. Every output is compared before anything reaches the fabric, stores wait
in a verified-store buffer until both cores' CRC-64 signatures of their
interval match, and a transient fault is recovered by rolling both cores back
to the last verified checkpoint in a fixed number of cycles, without reset.
A triple-core build adds a third core three cycles behind the main core and
turns every compare into a two-out-of-three vote, so an outvoted trailing
core is resynchronized instead of rolled back. The dual build is release 1.0,
and the triple build is in progress (below). Split mode, a run-time switch of
the dual build between lockstep and two independent cores, is being built:
its specification and RTL are in, and its top-level tests do not pass yet
(Known issues).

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

In the triple build `rdd_stg` also carries the third core's port group
(`third_`, bundle three cycles behind the main core), `rdd_cmp` and `rdd_sig`
vote over three copies, and `rdd_err`, `rdd_ivl` and `rdd_rbk` run the
resynchronization.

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
- Triple-core build (`rtl/triple.f`, reduced `rtl/triple_reduced.f`), from
  the same sources: third core exactly three cycles behind the main core,
  per-group and signature votes, resynchronization of an outvoted trailing
  core in a fixed 62 cycles with no retired instruction executed again,
  rollback when the main core is outvoted or no two cores agree, and the
  registers `CNT_RESYNC`, `CORES` and `ST_VOTE`. Its proofs, protocol
  model, cover points and synthesis are in. Its layout is partly done, and it
  has no release number yet (Known issues).

The port-level specification is `doc/interface.rst`. The units and their
connections are described in `doc/microarchitecture.rst`.

## Building and testing

The flow uses Verilator 5, slang, Yosys with read_slang and Verible, which come
with the rtl-flow machine image.

| command | what it does |
|---|---|
| `make test` | builds and runs every unit test and the top-level tests of the full, reduced, triple and reduced triple builds (`top/`, `reduced/`, `top3/`, `reduced3/`), one build per file list and each with coverage, prints `N passed, N failed`. `RDD_COVERAGE=0` builds without coverage |
| `make sweep` | reruns every top-level and reduced line with `SEEDS` more seeds and fault points drawn from them, prints passed, failed, missed and known counts (outside CI) |
| `make lint` | Verilator `-Wall` and slang on the full and the reduced build, dual and triple-core |
| `make elab` | Yosys reads the whole design, dual and triple-core, and checks for latches, loops and undriven or multiply driven nets |
| `make lint-triple`, `make elab-triple` | the triple-core part of `make lint` (`rtl/triple.f`, `rtl/triple_reduced.f`) and of `make elab` (full triple-core build) alone |
| `make measure` | runs the measurement tests and prints the target figures |
| `make formal` | SymbiYosys proofs on the reduced builds |
| `make mutants` | applies each deliberate test bug to a copy and runs its test |
| `make coverage` | reads the coverage data that the last `make test` left (it fails if a run's data is missing or older than the sources) and checks lines, branches, expression terms and cover points, for the RTL as a whole and for each unit |
| `make model` | runs the rumur protocol models, installing rumur from Debian where it is missing (outside CI) |
| `make synth` | ORFS synthesis of the full-size dual design on ASAP7 and OpenSTA timing at 450 MHz, `RDD_SIZE=triple` for the triple build (outside CI) |
| `make pnr` | the stock ORFS flow unit by unit, then the gate-level checks of `make gls` (outside CI) |
| `make gls` | one top-level test on the synthesized netlist and the start-from-X reset check in Icarus (outside CI) |

CI runs `.ci/run`, which runs `make lint`, `make elab`, `make formal`,
`make test` and `make mutants` side by side, and last `make coverage`. The
mutants' equivalence proofs start at once, but their simulations wait for
`make test` and draw from the same pool of `nproc` job tokens and the same
ccache (installed from Debian), so a mutant recompiles only its own module.

## Release 1.0

Release 1.0 contains every feature above but the triple build, in the full
build that goes on the chip and the reduced build that the proofs and the
slot-pool tests use. Before the release the RTL was read unit by unit for data corruption and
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

## Since release 1.0

Work after the release went first to the layout of every unit and to the
RTL faults that stood in its way, then to the triple-core build.

- `rdd_ivl` no longer passes the signature compare through to `rdd_err` in
  one cycle. It gives `rdd_err` the standing target and the target that a
  match of its oldest pending interval would make, both from registers, and
  `rdd_err` applies the match itself (microarchitecture, Match first). Every
  output of `rdd_ivl` is now a register, the SDC's special arrival for the
  signature-compare inputs is gone, and `unit/err` drives the match-first
  inputs. ivl and err now route clean (layout table).
- `rdd_rpl` answers a replayed request that meets its entry's response in
  the same cycle, and `rdd_stg` asks the log whatever its fill, so a
  replayed request never waits on `rpl_full` (release review row 3.8,
  `unit/rpl_wait`, `unit/rpl`, `unit/stg`).
- The escalation window ran from the latest rollback instead of the one
  that opened it (row 4.1, `unit/err`).
- `rdd_cps_pool` lost its checker-only `hold_overflow` output and the SDC its
  false path. `rdd_rcm` counts free slots in runs of 16 columns in the
  column-OR cycle. After global routing rcm is at +39.3 ps where the release
  RTL had -1.8 ps.
- Every unit drives its reset tree from one reset stage of its own, one clock
  after the top-level synchronizer, so all units leave reset together and the
  block's first active cycle is the fourth rising edge after `rst_n` rises,
  one later than in release 1.0 (interface, Clock and reset). `make elab`
  checks the structure and the top-level bound checker the timing of the
  eleven unit resets in every top-level test.
- The triple build: specification (`doc/interface.rst`, Triple build), RTL in
  every unit that it touches, its unit tests (`cmp_vote`, `sig_vote`,
  `stg_triple`, `stc_triple`, `resync`), the reference model's triple mode,
  a third trace-replay core and the `top3` suite of 49 top-level tests, and
  the stagger proof of the reduced triple build. Two faults that only the
  top level showed were fixed in `rdd_stc`: the boot self-test injected into
  the compare before its registers had filled, and a vote reported in a
  requested self-test's start cycle was lost.
- In the triple build `rdd_sig` registers the three pairwise signature
  differences one cycle ahead of its output (the third accumulator compares
  its next value with the held main and checker signatures), so only the
  vote and the mask sit between registers and `sig_cmp_*`. One three-way
  vote module, `rdd_vote3`, serves every group of `rdd_cmp` and the
  signature vote. The main accumulator registers its CRC data terms instead
  of both records, and each accumulator folds its state into lane 0's
  matrix, which takes the dual `rdd_sig` from 25,248 to 23,828 cells and
  from 976 to 658 flops in a Yosys `synth -flatten` (not a make target).
- A requested self-test's start cycle is now unmasked in both builds, so a
  difference reported there is classified, recorded and counted in the dual
  build too, where release 1.0 lost it, and the self-test runs after the
  recovery (interface, Self-test). `rdd_stc` raises `stc_st_active` from a
  register in the lead cycle after it and gives the start back there from
  `rdd_err`'s registered outcome, so the compare flags no longer pass through
  `rdd_stc` into `rdd_err`, `rdd_stg` and `rdd_ivl` in one cycle
  (`unit/rbk_stc`, `unit/rbk_stc_triple`, `unit/err`, `unit/stc`,
  `unit/stc_triple`, `top/st_start_cmp`, `top/st_start_sig`,
  `top/st_start_late` and the `top3/st_start_*` lines). A requested
  self-test also ends one cycle later than in release 1.0.
- Triple-build verification: the core models accept the main core's changed
  response stream from their own lag until their restore, so
  `top3/vote_main_resp` checks the design and passes. `top3/resync_selftest`
  was a fault of the test (the outvote came after the self-test, and the core
  model dropped the `restore_ack` it owed through a new halt) and passes.
  The model checks from T+2 of every vote event that no new core request
  reaches the fabric, every restore is compared with Spike, and the reduced
  triple build has its own suite (`reduced3/`). Review rows 5.1 to 5.10 list
  each change with its test (`doc/design_review.rst`).
- Proofs of the reduced triple build (`doc/formal.rst`, Triple build): no
  core request is issued without the main core in the majority of its group
  or during a resynchronization (`rdd_stg_vote`), no store is released from
  an interval the main core lost (`rdd_vsb_vote`), and a resynchronization
  ends in its fixed length (`rdd_rbk_triple`), each unbounded with covers
  and with its SVA in the bound checkers. The rumur message model has a
  triple variant, `ivl_triple` (`doc/protocol_models.rst`).
- `make test` builds each file list once with coverage, and `make coverage`
  reads that data for every suite and checks each unit as well as the RTL
  as a whole. CI runs the simulations, the mutants and the proofs side by
  side on one pool of job tokens with a compiler cache. The triple build has
  cover points for every vote outcome and resynchronization step.
- Ten mutant rows (m37 to m46) were drawn from the lines changed since
  release 1.0 with `dv/mutants/draw.sh --add 10 --since`, and their tests
  were set to the triple unit tests where the line is triple logic, before
  any run.
- `rdd_rbk` counts a halt acknowledge after the boot halt only once
  `halt_ack` has been low at that core's port, so acknowledges left over from
  the boot halt no longer end the wait of a halt that follows within a few
  cycles (interface, Core contract rule 8 and Rollback). This changes both
  builds: a core must drop `halt_ack` for at least one cycle before it
  acknowledges the next halt. `unit/rbk_boot_ack` and
  `unit/rbk_boot_ack_triple` fail on the earlier RTL, and the `top/` and
  `top3/` `st_after_boot_1` to `_10` lines request a self-test 1 to 10 cycles
  after the boot self-test. The rollback proofs no longer assume a gap after
  boot.
- The triple build holds a core request that the fabric master loaded in
  the vote's T+1 off `fab_*valid` from T+2 and withdraws it at the halt, so
  no request goes out in T+2 of a vote event (`top3/outvote_at_head` passes
  and left the known failures, `rdd_stg_vote` proof, the `top3/sweep_*`
  lines).
- The dual build now holds requests off the port from the same cycle, on the
  same code path. This changes release 1.0's behaviour: there a core request
  that the fabric master loaded in T+1 of a mismatch still appeared on
  `fab_arvalid` (or `fab_awvalid` and `fab_wvalid`) in T+2, after the pair
  had been found diverged, so a request left the block that the rollback then
  sent again. The interface now gives the rule a cycle for both builds
  (Fabric port). `unit/stg_head` passes and left the known failures,
  `rdd_stg_vote_dual` proves the rule on the reduced dual build, and the
  bound checker asserts it in every dual top-level test (release review row
  5.14).
- Tag room stops retirement when the open tag leads the target by more than
  2^RDD_TAG_W - 7 (9) instead of 10. An unmarked close after the last closes
  that tag room let through made the lead 15, one more than the interface
  allows. In the reduced dual build `main_ret_ready` now falls one interval
  earlier in a run of fences. The full dual build never leads by more than 9
  without a mismatch, so its ports are as in release 1.0 (`a_full_tag_lead`
  in every top-level test, `unit/ivl_vsb_reduced`, `rdd_vsb_vote`).
- In the dual build too, `rdd_sig` now registers the main and checker
  signature difference a cycle ahead of its output. The checker accumulator
  compares the signature it forms with the held main signature, using the
  inverse advance for two-lane closes, so `sig_cmp_*` leave the unit from a
  register gated with the valid, in the same cycle and with the same values
  as before. `formal/sig_equiv.sh` proves `rdd_sig` of the dual and the
  triple build equal to its earlier source (commit fec891e), unbounded, with
  every input free (`doc/formal.rst`, Signature compare equivalence). The
  proof takes the two-lane compare in its direct form, and a separate exact
  check of the two constant matrices covers the inverse. It runs outside
  `make formal`, because it needs the earlier source from git.
- Mutants: a rerun of the draw at the commit that added the table gave nine
  rows the committed table never held. Seven came back as m47 to m53 with
  their drawn faults (the other two are a row the table holds as m35 and a
  line that is gone). m48 and m51 are killed by new cases in `unit/rcm` and
  `unit/ivl`, and every survivor is proved equivalent by an unbounded
  SymbiYosys miter, so no row is waived (Known issues).
- Core contract rule 5 is new and moves the later rules up by one. A trap
  taken on the response to a device read, atomic or exclusive store carries
  the instruction's flag on its first record, the one that retires after the
  response. The RTL needed no change. The testbench fabric can answer a
  scripted device read with SLVERR, the core models check RRESP, and the
  reference model takes a special flag on any one record of an instruction
  and compares RRESP and RLAST of a log answer as well as its data
  (`buserror` program, `top/trap_replay`, `top3/trap_replay`).
- The interface now settles what happens to a core request that the fabric
  accepts in the cycle halt rises (interface, Fabric port). The cores have
  abandoned it, so its response is dropped whether it arrives while halt is
  high or after halt falls, and a device, atomic or exclusive result reaches
  the cores only as the log's answer. The design already behaved this way in
  every case the tests reach.
  The reference model used to expect such a response when it arrived after
  halt fell, and now drops the response of every request that the main core
  issued before a halt. The `halt_accept_*` lines of `top/` and `top3/` hold
  a line fill, a device read, or an atomic or exclusive store at the fabric
  port until the cycle in which a requested self-test, a rollback, a
  resynchronization or the uncorrectable halt raises halt, and return its
  response while halt is high or after it falls (verification plan, Requests
  accepted as halt rises).
- In the triple build the outvoted core is now masked in exactly the votes
  reported from S up to the cycle of `main_resume` (interface, The masked
  core). The output vote used to be masked one cycle late at both edges, so a
  difference of the outvoted core reported in S rolled the pair back (or
  reached `ESC_COUNT`), and one reported in the cycle after `main_resume` was
  not counted where the interface makes it uncorrectable. `rdd_cmp` takes a
  mask of its own, `err_vote_mask_valid`, which ends a cycle before
  `err_mask_valid`, and `rdd_err` leaves the masked core out of the output
  vote reported in S (`unit/resync`, `top3/resync_mask_start`,
  `top3/resync_mask_start_esc`, `top3/resync_mask_after_resume`). The
  signature vote and `CORES` already had the interface's edges.
- The interface now says that core requests not yet sent are dropped at
  every halt, not only after a recoverable mismatch. The design already did
  so.
- `rdd_stg` and `rdd_cps_pool` of the dual build and `rdd_ivl`, `rdd_rbk`,
  `rdd_err` and `rdd_cmp` of the triple build are routed clean (layout
  table). `rdd_stg` places its pins one track apart, because at the default
  spacing its 6,249 pins needed a die on which detailed routing ran out of
  memory. `syn/rtl_equiv.sh` proves a unit's RTL equivalent to an earlier
  commit with Yosys, which carries the dual err, cmp and rbk layouts over
  the mask change and the named constants of `rdd_rbk`.
- `rdd_cps` at reduced size is routed clean on its second attempt (layout
  table).
- Split mode of the dual build (interface, Split mode): a run-time switch
  between lockstep and split mode, in which the two cores run programs of
  their own behind the one fabric port. Both switches use the rollback
  sequence without a fault. In split mode the main core keeps its intervals,
  checkpoints, replay log and store release on forced matches, so the switch
  back restores both cores from its last close. The checker core has a
  request path, response and invalidation FIFOs and a store-buffer half of
  its own. This changes the dual build's ports for every user, also with
  split mode left disabled: the fabric IDs have six bits (released stores
  use ID 32 instead of 16, bit 4 names the core), and `fab_inv_core` (the
  core mask of an invalidation) and `mode_split` (dual-rail, the pair is not
  in lockstep) are new. With `SPLIT_CFG` at its reset value the block behaves
  as in release 1.0 apart from these IDs. New registers: `SPLIT_CFG`,
  `SPLIT_PC_LO`, `SPLIT_PC_HI`, `MODE`, `CNT_SWITCH`, `STATUS` bits 12 and 13,
  `FAULT` and `IRQ_EN` bit 4 (`sw/rdd_regs.h`).
  The rumur message model has a split variant, `ivl_split`, which checks
  both switches, the forced matches, the two halves and the drain
  (`doc/protocol_models.rst`). The unit tests `stg_split`, `vsb_split`,
  `vsb_split_reduced`, `rbk_split` and `cmp_split`, and new cases in
  `unit/stc_apb`, `unit/stc`, `unit/sig` and `unit/ivl`, check the units
  against models written from the interface, and the bound checkers carry
  the split-mode invariants. The split-mode top-level suite (`top/split_*`,
  `reduced/split_*`) and the reference model's split mode are in, and one
  of its 34 lines, `top/split_stall`, still fails (Known issues). The
  interface now says that a write response taken in A of a switch makes D
  A+2, as the block did. In one `make test` every switch
  of the full build took 56 cycles (33 to split and 32 back) and every one
  of the reduced build 12 (14 each way), and with both cores running the stall workload in split mode the
  main core's retirement stalled on 45.24% of cycles and the checker's on
  45.65% (`top/split_stall_both`), which the fabric's single write channel
  bounds.
- Three halt rules changed in both builds (interface, Changes from release
  1.0). A requested self-test holds retirement ready low before its halt and
  halts only between whole instructions, because its resume restarts the
  main core at the live PC without restore writes (release 1.0 could leave
  the second record of a CSR instruction unretired and run the instruction
  again). A self-test that waits for a rollback or a switch back, or is
  requested before a sequence's restore acknowledges are in, halts in R+2
  of that resume (`main_halt` at the port in R+4). A read waiting in the
  fabric master behind the other core's read is dropped at every halt,
  which in split mode kept the switch back from performing a read with both
  cores halted. Review rows H1 to H3 list the tests that fail on the earlier
  RTL (`top/selftest_inside_csr`, `top/selftest_inside_pause`,
  `top/selftest_after_rollback`, `top/split_halt_waiting_main` and
  `_chk`), and the reference model checks every self-test halt's cycle and
  that nothing is first presented on the fabric port during a halt.
- A requested self-test raises ready at most four times for a part-retired
  instruction. With a recovery target it then halts inside it (in W+17) and
  rolls back to the target before the test, with no record, no `FAULT` bit
  and a count in `CNT_ROLLBACK`. Without one the request is dropped in
  W+14 and `STATUS` bit 9 falls (interface, Self-test). Before, a core that
  retired the last record of one instruction and the first of the next in
  every open cycle kept the halt away for as long as it did so (review rows
  H4 and H5, `top/selftest_csr_run`, `_count`, `_third`, `_no_target`,
  `_no_target_w14`, `_target_after`, `top/selftest_inside_pause` and their
  `top3` lines).
- The SDC gives inputs a minimum delay of 30 ps and outputs -30 ps, so a unit
  laid out alone holds its outputs as long as its neighbours assume (below).
- `rdd_stg` chooses between the two cores' AR registers from registers only,
  and the mismatch flags gate only the valid, so in split mode a main-core
  read hidden by the vote hold leaves the port empty for that cycle. The
  path from the flags to `fab_ar*` missed setup in the unit's layout, which
  now meets timing (layout table).
- Two bound-checker assertions stopped legal runs: `ast_window_bound` with
  the third core's halt acknowledges at the deadline and while a switch back
  waits for outstanding responses, and `ast_split_no_mismatch` after a
  difference reported in D+1 or D+2 of a switch to split. Each now follows
  the interface's windows (`reduced3/ack_deadline_*`,
  `top/split_back_atomic`, `top/split_back_device`,
  `top/split_diff_before_d`, `top/split_diff_at_d`).
- The store buffer answers the line lookup of the head read from
  registers. Before, the lookup ran from an `rdd_stg` register through
  `rdd_vsb`'s comparators and back into `rdd_stg` in one cycle, and
  `rdd_vsb` laid out alone missed setup on it by 131.8 ps. Now `rdd_stg`
  also sends the line that the slot loads next, `rdd_vsb` answers both lines
  for the next cycle, and `rdd_stg` picks one and adds its own record
  register (microarchitecture, Core requests and the fabric master). This
  changes the ports between the two units, not the block's ports or its
  behaviour. The hold of a head read is the same cycle for cycle, and the
  bound checker of `rdd_top` compares it with the buffer's state in every
  top-level test (`a_lookup_now`). vsb and stg were laid out again (layout
  table).

## Measured results

The figures below are the `MEASURE` lines that the `top/` and `top3/` tests
of one `make test` run printed, on commit 02da697 in the `.ci/run` described
below, collected the way `make measure` collects them (`make measure` runs
only the compare, signature, stall and program tests, so it gives fewer
runs). The release's dual figures were the same.

| target | requirement | dual build | triple build |
|---|---|---|---|
| stagger slip | zero in every test | 0 in 45 runs | 0 for the checker and the third core in 56 runs |
| output difference to fault outputs | exactly 3 cycles | 3 in every compare group (8 runs) | 3 (21 runs, every core and group) |
| last trailing-core retire to rollback or resynchronization start (main halt) | exactly 4 cycles | 4 (8 runs) | 4 (4 runs) |
| rollback length, excluding acknowledgements | fixed, at most 72 | 56 every time (41 runs) | 56 every time (21 runs) |
| resynchronization length, counted as the interface says | fixed, at most 80 | | 62 every time (59 runs) |
| instructions executed again by a resynchronization | none | | 0 (57 runs) |
| retirement stall, two-wide, 30% stores, random destinations, 256-instruction intervals | under 3% | 2.08% | 2.30% (1 run) |

At the release `make test` ran 20 unit tests, 42 full-build and 12
reduced-build top-level tests: 72 passed and 2 were listed known failures.
`make coverage` measured 100% of the RTL's lines (1,950), branches (741) and
expression terms (2,353) after 3 line, 5 branch and 35 term exclusions, each
with its reason in `dv/coverage/exclusions.txt` (99.3%, 99.3% and 93.9%
before them), and every cover point of the test plan but one waived as
unreachable was hit. `make model` checked the two rumur protocol models
(`ivl_msg` 12,362,344 states in 49 s, `ivl_cycle` 577,703 states in 124 s, no
error), and `make sweep` (outside CI) ran 2,500 runs with 50 seeds on the RTL
from before the release fixes without a failure, and 162 runs with 3 seeds
on the release commit, none failed (`doc/verification.rst`).

On the current tree `.ci/run` ran on a clean clone of commit a675dde,
which differs from this tree only in this paragraph and in the store
buffer's unit testbenches, which now share `dv/unit/vsb/tb_vsb_lookup.sv`
(`unit/vsb`, `unit/vsb_split` and `unit/vsb_split_reduced` passed again
with the same lookup-hit counts), with an empty HOME on
eight cores, and passed in 13 minutes 49 s, with no layout beside it. `make
test` ran every unit test and the full, reduced, triple and reduced-triple
top-level lines: 315 passed, none failed, and 2 are listed known failures
(`top/merged` and `top/split_stall`, below). `make formal` ran 21 tasks,
every one passed (`doc/formal.rst`). `make mutants` ran all 60 rows of
`dv/mutants/mutants.tsv`: 54 killed, 6 proved equivalent by unbounded
miters, none waived and none open (Known issues). `make coverage` measured
99.9% of the RTL's lines (2,712 of 2,716), 99.6% of its branches (1,136 of
1,140) and 94.8% of its expression terms (4,164 of 4,391) after the
exclusions of `dv/coverage/exclusions.txt`, every unit is above the 90% bars
for lines and branches (98.5%, 98.2% and 91.9% for the whole RTL before the
exclusions), and every cover point but the one waived is hit. `top/split_stall`
fails and writes no coverage data. `make model`
(outside CI) checked the models of this tree, `ivl_msg` (12,362,344 states
in 145 s), `ivl_triple` (3,044,325 states in 47 s), `ivl_split` (3,389,301
states in 49 s) and `ivl_cycle` (577,703 states in 115 s), with no error and
a load average of 16 to 20 from other jobs. `make measure` has not run on
this tree; its figures in the table above are from commit 02da697.
`make sweep` ran later on the `top`, `top3` and `reduced3` lines of commits
5a20435 and 16e409e, which are older than this tree (`doc/verification.rst`,
Sweep results).

`make synth` (outside CI) synthesizes the full-size dual block with the
stock ORFS flow on ASAP7 and times the netlist with OpenSTA against
`syn/constraints.sdc` at 450 MHz (2,220 ps). `make synth RDD_SIZE=triple`
does the same for the full-size triple build (`rtl/triple.f`). The dual
build ran on commit 97ff4ce, whose RTL is that of this tree. The triple build ran
on commit 960bbde, before split mode and the mask change of the outvoted
core, and with the SDC's earlier minimum port delays (111 ps on inputs,
-22.2 ps on outputs). Before placement nothing fails in either build:

| figure, measured by `make synth` | dual build (97ff4ce) | triple build (960bbde) |
|---|---|---|
| cells | 247,794 | 240,185 |
| memory macros | 4 fakeram7_128x64, 2 fakeregfile_64x64 | the same |
| area | 36,530.1 um2 | 35,888.7 um2 |
| setup at the slow corner, worst slack | +148.6 ps (`psel` to `prdata`, input to output), +826.6 ps register to register, +623.4 ps input to register, +564.7 ps register to output, no failing endpoint of 43,317 | +148.2 ps (`psel` to `prdata`), +846.1 ps register to register, no failing endpoint of 40,515 |
| hold at the fast corner, worst slack | +18.6 ps, no failing endpoint | +20.2 ps, no failing endpoint |

In the triple build the worst register-to-register paths end in `rdd_sig`'s
accumulators and registered differences (+846.1 ps), and in the dual
build the worst runs inside `rdd_vsb`, from its registered target tag to
the fence hold (+826.6 ps). The worst register-to-output paths run from
`rdd_rbk`'s split-mode flop through the checker port's mode selects
(+564.7 ps). The APB read path from `psel` to `prdata` is combinational by
the protocol and is timed with the 40% budgets at both ends.

`make gls` runs `program_copysum` on the dual netlist of commit 97ff4ce,
which passes, and checks in Icarus that the netlist, started from X, leaves
reset with all 40 control outputs known for 500 cycles (both rails of
`mode_split` among them) and 40 payload fields known while valid, which
holds. The triple netlist has no gate-level run.

The block is far past 40,000 cells (the reduced build is 97,549), so
`make pnr` lays it out unit by unit from the one config (`syn/config.mk`) and
SDC. `rdd_cps` and `rdd_vsb` run at reduced size, and `rdd_cps_pool` runs at
full size so that the four pool macros are placed. A unit laid out alone sees
the other units only through the SDC's port budgets (40% of the period on each
side), so no path between units is timed with real wires. For the block as a whole the figure is the `make synth` slack
above, taken before placement.

Hold between units laid out alone, and from the cores, is covered only by
the SDC's minimum port delays, because the whole-block hold check of `make
synth` uses ideal clocks. Every input has a minimum delay of 30 ps and every
output -30 ps, so a sending unit is signed off to hold its outputs for 30 ps
after the clock edge and a receiving unit repairs hold for inputs that change
no earlier than that. We keep the figure below the fastest clock-to-output of
the netlist's flops at the fast corner, 33.8 ps (DFFASRHQNx1, QN falling into
0.5 fF at an ideal clock edge, and 31.1 ps with no load at all), so an output
taken straight from a flop meets its budget without hold buffers and no
receiver assumes its inputs hold longer than a flop on this clock holds them.
These clock-to-output figures were measured with OpenSTA on the PDK's SEQ RVT
FF library, outside any make target. The cores' and the fabric's flops are
taken to be of the same library and on the same clock tree. The 3.8 ps
between the budget and the fastest flop is the only allowance for skew
between the clock trees of units laid out apart, which no run measures.
Every dual row and the stc (triple) row were signed off with these delays.
The other triple rows were signed off with the earlier minimum delays (111 ps
on inputs, -22.2 ps on outputs), so their hold figures do not cover the 30 ps
budget.

`make pnr` lays out the twelve units of the dual build one after the other:
stg, cmp, sig, ivl, rcm, rpl, rbk, err, stc, cps (reduced), vsb (reduced)
and cps_pool. It fails when a unit's flow stops or its sign-off check finds
an unrouted net, a router DRC violation or a negative setup or hold slack
at either corner, and then runs `make gls`. The whole run takes about nine
and a half hours here on three cores, so the figures below come from
`make pnr` runs of one or a few units each (`RDD_UNITS`). "Routed" means the
flow ran to its final report and the check found none of those faults.

| unit | RTL laid out | stage reached | setup WNS slow / fast (ps) | hold WNS slow / fast (ps) |
|---|---|---|---|---|
| stg | 97ff4ce, with the config of abc8170 | routed (116,036 instances, 0 violations after the fourth detailed-routing pass) | +39.1 / +238.1 | +13.6 / +18.1 |
| cmp | 97ff4ce | routed (6,853 instances) | +716.9 / +1055.8 | +9.0 / +16.9 |
| sig | e2c632e | routed (87,460 instances, 0 violations after five detailed-routing passes) | +4.6 / +344.1 | +15.4 / +16.6 |
| ivl | 97ff4ce | routed (5,256 instances) | +192.9 / +810.0 | +11.3 / +17.7 |
| rcm | 323872c | routed (72,228 instances, 0 violations after the fourth detailed-routing pass) | +88.9 / +284.1 | +12.0 / +18.5 |
| rpl | da25c98 | routed (78,937 instances, 0 violations after the fourth detailed-routing pass) | +153.3 / +803.0 | +4.2 / +16.8 |
| rbk | 97ff4ce | routed (3,706 instances) | +172.2 / +320.1 | +8.4 / +5.9 |
| err | 97ff4ce | routed (8,599 instances) | +346.7 / +398.5 | +18.1 / +20.5 |
| stc | 97ff4ce | routed (6,487 instances) | +115.0 / +290.7 | +12.6 / +19.1 |
| cps (reduced) | 97ff4ce | routed (44,465 instances, 0 violations after five detailed-routing passes) | +551.2 / +967.6 | +3.9 / +12.0 |
| vsb (reduced) | 97ff4ce | routed (109,948 instances, 0 violations after five detailed-routing passes) | +92.0 / +360.0 | +7.6 / +14.1 |
| cps_pool (4 macros) | e2c632e | routed (67,551 instances, 0 violations after the fourth detailed-routing pass and its repair) | +202.5 / +784.8 | +15.7 / +10.8 |
| cmp (triple) | 2203be1 | routed | +794.0 / +1088.4 | +61.1 / +28.3 |
| stc (triple) | 227c1cf | routed (7,251 instances, 0 violations after the fourth detailed-routing pass) | +131.7 / +297.6 | +10.3 / +17.8 |
| err (triple) | 2203be1 | routed | +340.6 / +885.6 | +68.2 / +30.1 |
| ivl (triple) | 5a20435 | routed | +251.0 / +838.3 | +71.1 / +31.4 |
| rbk (triple) | 5a20435 | routed | +195.1 / +332.2 | +72.4 / +32.9 |
| sig (triple) | 15bc36e | second attempt stopped in the first detailed-routing pass (1,864 violations at 50%), when the router was killed for memory at 13.4 GB; the first attempt, on 3de0a5a, was stopped for time in the same pass | -0.6 slow after global routing in both attempts, input `stg_chk_rec_r1` into the checker's CRC update | not measured |

Every dual row is of the RTL of this tree. The commits in the table differ
from it nowhere in that unit's RTL or in the SDC, and in `syn/config.mk`
only by stg's hold margin (below), with which the stg row was laid out.
The runs on 97ff4ce gave cmp, ivl, rbk, err, stc and cps (reduced) the figures of their
earlier runs on older commits with the same unit RTL to the tenth of a
picosecond, and a whole `make pnr` on e2c632e gave cps_pool its figures
again, so the flow repeats itself on the same input. rcm and rpl were not
laid out again after 323872c and da25c98.
sig runs at 28% utilization and 0.45 placement density and vsb at 30% and
0.48 (`syn/config.mk`), because their XOR and compare trees did not route
at the default density. sig's worst slow-corner path runs from the input
`stg_chk_rec_r1` through the checker's CRC update into its signature
register. vsb's runs from `rbk_discard` into its staging data. rdd_stg
carries 6,249 pins in the dual build and 7,459 in the triple build. At the
default spacing of two tracks its pins needed a die of 14% utilization,
where detailed routing passed 14 GB, so `syn/config.mk` places them one
track apart on a die of 30% utilization. Its hold repair aims at +20 ps
instead of zero (`syn/config.mk`), because with a zero margin its input-to-register hold
paths from `rbk_chk_resume_pc` lost up to 4.1 ps at the slow corner
between the parasitics that the repair sees and those extracted from the
routed unit.

The triple rows come from `rtl/triple.f` (`RDD_UNITS="ivl:triple ..."`).
stc (triple) is of the RTL of this tree. The other triple rows are of the
RTL before split mode (15bc36e or earlier, as the table gives), which split
mode has changed since: ivl (triple) and rbk (triple) were laid out on
5a20435 and err and cmp (triple) on 2203be1, with the same unit RTL as
15bc36e. The triple sig row's second attempt ran beside other layouts and was killed when the machine ran out of
memory. The triple build's `rdd_stg` and `rdd_vsb` have no layout (a run
of the triple `rdd_stg` stopped at pin placement, 7,459 pins for 6,424
positions at 18%, and a run of each on 15bc36e, with the one-track pin
spacing, was stopped after a few minutes for time, before placement).

The test programs' commit logs come from Spike, taken from the PyPI package
`spike`, which ships a Spike binary. They are generated by
`dv/tests/cases/generate.sh` and committed, so CI needs neither the compiler
nor the simulator.

## Known issues

- The triple build has no release number. A release also passes `make pnr`,
  and of the units that differ in the triple build `rdd_cmp`, `rdd_stc`,
  `rdd_err`, `rdd_ivl` and `rdd_rbk` are routed (layout table). `rdd_sig`,
  `rdd_stg` and `rdd_vsb` of the triple build have no routed layout, and
  their paths are timed only by `make synth RDD_SIZE=triple`, before
  placement. That synthesis ran on 960bbde, before the change to the mask of
  the outvoted core in `rdd_err` and `rdd_cmp` (Since release 1.0), whose
  routed triple layouts are the figures for that change.
  The triple `rdd_sig` has had two attempts, and neither got through the
  first detailed-routing pass: the first was stopped for time, and the
  second (on 15bc36e) was killed at 13.4 GB when the machine ran out of
  memory, at 50% of that pass with 1,864 violations. Its best figure is
  -0.6 ps at the slow corner after global routing, in both attempts, from
  the input `stg_chk_rec_r1` through the checker's CRC update, so the unit
  misses the 450 MHz sign-off by that margin before detailed routing.
- The store-watermark close in the cycle of an outvote cannot happen in the
  full triple build, for the same reason as in the dual build (a full-build
  interval does not reach 32 buffered stores before the halt). It runs in the
  reduced triple build (`reduced3/watermark_at_outvote`), whose cases, like
  those of `reduced/`, are reached with the committed seeds but not with
  every seed (with the committed seeds the watermark close meets 2 of the 12
  outvotes, and `reduced3/dropped_resync` reaches its dropped checkpoint in 7
  of its 24).
- Two tuned triple-build lines reach their case with only some seeds and end
  with `TEST MISSED` with the others. `top3/outvote_at_close` missed with 21
  of 40 seeds in `make sweep SEEDS=40 NAME='top3/outvote_at_close'`, and
  `reduced3/watermark_at_outvote` with 3 of 8 in `make sweep SEEDS=8
  NAME='reduced3/.*'`, because with those three seeds slot-stall closes cut
  nearly every store group (0 to 2 store-watermark closes in the run, against
  26 to 31 with the other seeds). Every other `top3/` and `reduced3/` line
  of commit 16e409e (89 and 4 lines) passed with all 8 seeds of `make sweep
  SEEDS=8`. The 38 `top3/` lines added since then have not been swept.
- The triple rumur model (`ivl_triple`) leaves out checkpoint drops and
  boundary records, and with them special requests and the replay log,
  uncorrectable paths and self-test, to stay under five minutes
  (`doc/protocol_models.rst`).
- A whole `make pnr` has not run on this tree, because it takes about nine
  and a half hours here (a run on e2c632e took 9.3 hours). Every unit it
  lays out was run on its own on RTL that is this tree's (layout table), and
  each one passes. rcm and rpl come from runs on older commits with the same
  unit RTL, config and SDC, which were not repeated. sig meets setup at the
  slow corner by 4.6 ps, on the input `stg_chk_rec_r1` through the checker's
  CRC update into its signature register, which leaves little room for a
  change of that path or of the flow. Detailed routing of stg, sig and vsb
  needs 10 to 15 GB each, so two of them do not fit side by side on a 24 GB
  machine. The paths between units are timed only through the SDC's port
  budgets (40% of the period on each side for setup, 30 ps for hold), and
  the block as a whole only by `make synth` before placement.
- `formal/sig_equiv.sh` (outside CI) has no pass on this tree. Its harness
  read a register that the dual `rdd_sig` no longer has and is fixed, and on
  this tree its dual task ran into the 30-minute limit, beside two layouts
  (`doc/formal.rst`, Signature compare equivalence).
- Split mode is not finished. Its specification, the RTL of every unit it
  touches, the unit tests and the rumur model are in, and with split mode
  disabled (its reset state) every earlier test passes. Of the 34 split-mode
  top-level lines (`top/split_*`, `reduced/split_*`), only `top/split_stall`
  fails, and it is listed in `dv/known_failures.txt`. It misses the
  split-mode stall target, because with the checker core parked the main
  core's retirement stalled on 14.29% of cycles, against under 3%. Review
  case S3 is therefore shown only by unit tests and the model
  (`doc/design_review.rst`). There is no proof of split mode yet (the store
  proofs and the rollback bound proof cover lockstep and hold with the mode
  tied to lockstep) and no mutant row over its lines. Of the units it
  changed, cmp, err, stc, rbk, ivl, stg, sig and vsb are laid out (layout
  table). The split rumur model (`ivl_split`) leaves out a buffer of more
  than two entries, plain reads, data and cycle timing
  (`doc/protocol_models.rst`). The checker's request path
  (`rdd_stg_chk_issue`) repeats parts of the main path's issue logic
  (`rdd_stg_issue`), where one shared module could serve both. In split
  mode `fab_rready` and `fab_bready` need room in both cores' response
  FIFOs, so a checker core that stops taking responses also holds back the
  main core's, and `fab_inv_ready` follows `fab_inv_core` through a few
  gates in the same cycle (interface, Fabric port in split mode). The split
  rumur model took decisions that the RTL and the interface have not all
  taken yet (protocol models, Decisions of the split variant), among them
  that after uncorrectable the block accepts and drops the invalidations of
  both halted cores, and its counterexamples are not yet top-level tests.
- A requested self-test that still meets a part-retired instruction after
  four raises of retirement ready is dropped when there is no recovery
  target (`STATUS` bit 4 low, before a checkpoint holds every entry), so
  software that requests one before that must check `STATUS` bit 9 after
  bit 2 falls (interface, Self-test). The halt of a self-test that meets a part-retired instruction
  comes later than W+5, so the lines that need a record retired right
  before the halt reach their case through the stall close made in the
  hold (`doc/verification.rst`).
- The reference model accepts either outcome of a requested self-test's
  decision in W+14 when the recovery target's match counts from W+11 to
  W+14, because the interface does not give the cycle in which `STATUS`
  bit 4 shows a new match (`doc/verification.rst`). It also takes a
  request made while a self-test runs as part of that test, where the
  interface runs it afterwards. No top-level line was found that requests
  a self-test while one runs.
- The interface gives a write error's `FAULT` bit 3 cycle (the third cycle
  after its response's handshake) but not the cycle in which it is detected,
  which the rule "records and counters change two cycles after the
  detection" depends on. `top3/outvote_wrerr_before`, `_same` and `_after`
  place the write error's handshake in T-1, T and T+1 of a checker outvote,
  so that both events are classified in one cycle for `_same`.
- `fabric_idle` covers the fabric port only. A core read that the block has
  taken but not yet sent does not hold it low, which the interface states
  (Clock and reset), because a reset drops that read with the cores.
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
- A trap taken on the response to a device read, atomic or exclusive store
  carries the instruction's flag on its first record (interface, Core
  contract rule 5), so `rdd_rpl` marks the entry retired as it does for the
  instruction itself. `top/trap_replay` and `top3/trap_replay` run the rule
  with the `buserror` program, whose device reads at an address where nothing
  answers get SLVERR and an access-fault trap. A rollback to the boundary
  before such a read replays the error from the log, and a later rollback to
  the next device read is answered from that read's own entry. No test takes
  a trap on the response to an atomic or exclusive store. The interface does
  not say what happens when a core leaves the flag out, so no test covers
  it. In that case the log keeps a stale entry, and the next rollback that
  replays a request declares the pair uncorrectable.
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
  That the full dual build never reaches it without a mismatch (lead at most
  9, which is also the largest lead that tag room lets through) is a written
  argument. The assertion `a_full_tag_lead` checks it in every top-level run,
  but no proof covers the full build, so it has no margin beyond that
  argument. The full triple build can reach a lead of 10 behind a victim, and
  its retirement ready then falls for one cycle. The cycle protocol model
  contains the rule but never exercises it.
- An unmarked close between the records of one instruction runs at the top
  level on a synthetic stream (`top/split_close`), because no committed
  program retires a CSR instruction or a trap soon after a buffered store.
  The stall close cannot fall there for pool slots in the full build, and the
  case with store-buffer space is not tested.
- The core must not trust `st_drained` for 3 cycles after it retires a
  buffered store (core contract rule 7). The testbench cores wait 8, so the
  edge of that window is not exercised.
- Mutants (`make mutants`, in CI): `dv/mutants/mutants.tsv` holds 60
  deliberate one-line faults and no row is waived. Six survivors (m17, m20,
  m34, m50, m52, m56) are proved equivalent by SymbiYosys miters in mode prove,
  unbounded (verification plan, Mutants). Two of those proofs cover the
  reduced build only, because the full-size models did not finish (m17 in
  `rdd_cps`, m52 in `rdd_cps_pool`, both with two copies of the four 128-row
  RAM models). Counted as waivers, they are the two that the table allows.
  m52 changes `rst_value` for one cycle after reset while `rst_we` is low,
  which the interface does not define, and its miter compares
  `cps_rd_value` only while `cps_rd_valid` is high. m34 changes
  `stg_cmp_main_h2` for one cycle after reset, which `rdd_cmp` ignores while
  it is not primed, so its miter includes `rdd_cmp`. m48 is killed only by a
  bank-level case of `unit/rcm`: in the integrated design a bank is never
  read while a write is held (`a_read_when_idle`), so its read-around path is
  unreachable and no top-level test can kill it. m43 (the reset value of the
  free vector) survived its unit test at first, and the reference-count
  checker's `a_free_vector` now kills it.
- Formal: every proof is unbounded, but each runs against models of the
  neighbouring units, and the invariants about those models have no
  counterpart in the bound checkers. The replay-log proof checks the log
  against a model of `rdd_stg`'s request sequence, not the `rdd_stg` RTL. The
  store merging proof draws granules from four addresses, checks data only
  where the strobe is set, and its data task holds only together with the
  control task of the same harness. Its data task took 671 s in the last
  `.ci/run` and up to 1,200 s on a loaded machine, so `formal/run.sh` allows
  30 minutes a task. The triple proofs exclude self-test, the uncorrectable
  state, atomics and exclusive stores (`doc/formal.rst`, Triple build).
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
  The model compares `CNT_AFTER` as zero or non-zero only.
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
- The cycle protocol model (`ivl_cycle`) took 78 s in the `make model` run
  of `doc/protocol_models.rst`, with a load average near 9 on eight cores, and
  up to 251 s on a more loaded machine before, against its 300 s limit.
