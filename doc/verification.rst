Verification plan
=================

The block is verified at the top level by a SystemVerilog testbench
(``dv/tb/tb_top.sv``) that drives ``rdd_top`` from two trace-replay core
models, a fabric model, an APB host and a fault collection unit model. A
behavioral reference model (``dv/tb/rdd_tb_refmodel.sv``) watches the ports
and predicts what the block must do. Both were written from ``interface.rst``
without reading the RTL. The unit tests under ``dv/unit`` and the formal proofs
are described with their units.

Testbench
---------

The two core models replay a commit log of one of the programs in
``dv/tests/cases`` (or a synthetic record stream) at random retire rates from
one shared seed, so the checker reproduces the main core two cycles later. The
testbench sits between the cores and the block and can flip any core output
for one cycle. A retired value is flipped by architectural instruction number,
which rewinds at every resume, so the same instruction can be corrupted again
after a rollback.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - component
     - job
   * - ``rdd_tb_fabric``
     - AXI4 slave. Memory loaded from the program image, scripted device
       reads (each read takes the next value, so a second read of one request
       shows), exclusive monitor, atomics (old value on R, then B), random
       ready and response latency on every channel, a write error on a chosen
       released store, and an invalidation generator
   * - ``rdd_tb_apb``
     - APB4 host tasks
   * - ``rdd_tb_fcu``
     - checks that every dual-rail pair is 10 or 01 in every cycle after the
       first reset and records the cycle of every edge
   * - ``rdd_tb_refmodel``
     - reference model, below
   * - stagger check in ``tb_top``
     - every ``chk_`` output of the block equals the ``main_`` output of two
       cycles earlier, counted as ``stagger_slip``

Reference model
---------------

The model keeps the main stream two cycles behind the port, so in each cycle it
handles the main records of cycle c-2 and the checker records of cycle c, which
belong to the same retirement. It decides every marked close from the
interval rules (length, 32 store entries, boundary records, the move of a close
past a boundary record in lane 1, no close inside an instruction) and checks
each against the design's close of the same records. The time of an unmarked
close depends on pool and read-hold state inside the block, so the model takes
it from ``ivl_close_r2`` and checks that the close is allowed: no record in
that cycle and at least one record in the open interval. It also fails a run in
which retirement has been idle for ``IDLE_CLOSE`` + 16 cycles with buffered
stores in the open interval and no close.

For every interval the model computes both CRC-64 signatures bit by bit and
the architectural state after its last record. A match moves the target, a
mismatch is classified in T+2 by the rules of the error table, and the model
then expects the fault output edge in T+3 and the main core's halt in T+4. For
the output compare it builds the seven compare groups from both cores' ports
and classifies any difference the same way. On a rollback it collects the
restore writes, checks their order, class and index, finds which verified
checkpoint they equal, checks ``resume_pc`` and ``resume_excl``, and measures
the rollback length as defined in the interface specification.

At the fabric port the model checks that every core request matches a checker
request that handshook in an earlier cycle, that released stores leave in
program order with the predicted granule, mask and data (coalescing in the open
tail only), each after its interval matched and the target passed it, and the
ordering rules (line hold, fence, special requests alone at the target). It
checks that responses, invalidations and interrupts reach the main core
unchanged and in order, that abandoned responses are not delivered, and that
replayed requests are answered from the log.

When a victimized checkpoint makes the real target older than the newest
matched interval, the restored state identifies the real target and the model
continues from there. Such a rollback is counted and printed.

Tests
-----

Every test runs the model, the stagger check and the dual-rail checks, and
fails on any error they report. Tests are lines of ``dv/top/tests.txt``.

.. list-table::
   :header-rows: 1
   :widths: 24 36 40

   * - test
     - stimulus
     - covers
   * - ``program_*``
     - each program with random retire rates, latency and backpressure; short
       intervals; ``IDLE_CLOSE`` of 1
     - final registers and memory equal the commit log, release order, zero
       stagger slip, every close, idle close at the end of each program
   * - ``cmp_ar`` .. ``cmp_inv``
     - one checker output of one group flipped for one cycle
     - output mismatch to fault outputs in exactly 3 cycles, halt in T+4,
       recovery, first error record
   * - ``sig_chk*``, ``sig_main*``
     - one retired value of the checker or the main core flipped
     - halt exactly 4 cycles after the checker's last retire, restored state
       equals the commit log at the target, program ends correct
   * - ``no_target``
     - corruption before every entry has been written
     - uncorrectable, source no target
   * - ``repeat_target``
     - the same instruction corrupted again after the rollback
     - second rollback to one target is uncorrectable
   * - ``fault_in_rollback``
     - checker halt acknowledge dropped for a cycle during the restore
     - uncorrectable, nothing released after it, port drains
   * - ``after_effect``
     - checker retirement valids kept wrong until its halt acknowledge
     - after-effects counted, not escalated, recovery completes
   * - ``merged``
     - synthetic stream, ``RESERVE`` 80, 32-instruction intervals
     - mismatch after a dropped checkpoint, rollback to the older target
   * - ``device_replay``
     - mismatch in the interval after a device read, interrupt line held high
     - replay from the log, each scripted device read reaches the device
       once, interrupts low until the replayed read is answered
   * - ``device_replay_repeat``
     - the same corruption twice
     - target reached without retiring an instruction counts as the same
   * - ``excl_replay``
     - mismatch in the interval of an exclusive store
     - ``resume_excl`` predicted and seen
   * - ``close_at_mismatch``
     - mismatches in intervals closed by the boundary record of a fence
     - a close in the cycle a mismatch is classified, T+4 from a boundary
       record
   * - ``write_error``
     - error response to one released store
     - write-error status, record address, interrupt, buffer keeps releasing
   * - ``secded_single``, ``secded_double``
     - one or two bits flipped in every pool word during a rollback
     - latent and corrected, or uncorrectable
   * - ``registers``
     - APB accesses
     - reset values, ranges, PSLVERR, W1C, lock
   * - ``selftest``, ``selftest_device``
     - self-test request mid-run, once with a device read outstanding
     - resume with the live PC and no restore writes, results kept out of the
       fault outputs, the abandoned device read answered from the log
   * - ``reset``
     - block and cores reset alone while the fabric is idle, then an APB read,
       an invalidation and interrupts in the first cycles
     - readies low and halt high in reset, nothing lost after it
   * - ``traffic``
     - 30% ready, 40-cycle latency, invalidations and interrupts
     - responses, invalidations and interrupts end to end
   * - ``stall``
     - synthetic stream: two-wide, 30% stores, random destinations, 256
       instructions an interval
     - retirement stall under 3%

Measurements
------------

Tests print ``MEASURE name value`` lines.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - name
     - target
     - printed by
   * - ``stagger_slip``
     - 0
     - every test
   * - ``mismatch_to_fault``
     - 3
     - ``cmp_*``
   * - ``retire_to_rollback``
     - 4
     - ``sig_*``, ``close_at_mismatch``
   * - ``rollback_length``
     - the same in every rollback, at most 72
     - every rollback
   * - ``stall_percent``
     - under 3
     - ``stall``

Design review cases
-------------------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - case
     - test
   * - 1
     - ``program_idle_close`` and the end of every program (idle close), the
       model's idle check; the held-read close is taken from the design and
       checked for legality
   * - 2
     - ``cmp_ar`` (read fails comparison while rollback starts), ``sig_*``
   * - 3
     - ``after_effect``
   * - 4
     - model check on every device read, atomic and exclusive store, in
       ``program_lock`` and ``program_mmio``
   * - 5
     - ``device_replay``
   * - 6
     - reduced build only, see below
   * - 7
     - ``no_target``, ``fault_in_rollback`` (port drains after uncorrectable),
       ``reset``
   * - 8, 9
     - ``close_at_mismatch``, ``sig_*``
   * - 10, 11
     - ``stall``
   * - 12
     - layout run, no test
   * - 13
     - ``program_mmio`` with the model's close check
   * - 2.1
     - model check of ``st_drained`` and of the fence rule in every test
   * - 2.2
     - core contract only
   * - 2.3
     - ``device_replay``, ``device_replay_repeat``
   * - 2.4
     - ``selftest_device``
   * - 2.5
     - ``excl_replay``
   * - 2.6
     - ``merged`` with stores at the end of the run

Cover points
------------

The model counts these, and the named test fails when its count is zero: closes
of each kind including unmarked ones (``program_*``), rollbacks to an older
target than the newest match (``merged``), a close in the cycle of a mismatch
(``close_at_mismatch``), replay answers (``device_replay``), ``resume_excl``
(``excl_replay``), after-effect mismatches (``after_effect``), a write error
response (``write_error``), and invalidations and interrupt changes at the core
(``traffic``).

Limits
------

Two corner cases cannot happen in the full build. A store-watermark close needs
32 buffer entries, at least 16 retirement cycles, while a mismatch is classified
4 cycles after the main core's close, so the interval after a mismatching one
never reaches its watermark before the halt. ``close_at_mismatch`` covers the
same collision with a boundary close instead, and the watermark case is left to
the reduced build (4-entry watermark) and the protocol model. Likewise the
target and live maps together pin at most 96 slots of a group, so with a
4-cycle compare latency the pool rarely becomes short, and ``merged`` reports
when no checkpoint was dropped. The stall of design review case 6 needs the
reduced build's 8-slot groups.

Retire-rate randomness comes from the core models, so a port that accepts a
transfer while its logic is in reset is only checked for the APB, invalidation
and interrupt ports. The core ports are held in halt by the contract during the
boot self-test.
