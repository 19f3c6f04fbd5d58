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
| `make lint` | Verilator `-Wall` and slang on the full and the reduced build |
| `make elab` | Yosys reads the whole design and checks for latches, loops and undriven or multiply driven nets |
| `make measure` | runs the measurement tests and prints the target figures |
| `make model` | runs the rumur protocol models (outside CI) |

CI runs `.ci/run`, which calls `make lint`, `make elab` and `make test`.

## Measured results

Filled in from the runs named in each row.

## Known issues
