Formal proofs
=============

The proofs run SymbiYosys on the reduced build (``rtl/include/reduced``): 16
slots in four banks of four, seven integer entries and the PC, two pending
intervals, an 8-entry store buffer and a 4-entry replay log. Each proof has a
harness ``formal/rdd_<unit>_formal.sv`` that instantiates the unit, drives its
inputs from free values under the rules of its neighbours, keeps shadow state
and checks the property with immediate assertions over that registered
history. ``formal/run.sh`` runs every task into ``build/formal`` and exits
non-zero unless each one reports PASS, so a failure, an unknown result or a
time-out fails the run.

The same properties are written as concurrent SVA in bound checkers
``dv/checkers/rdd_<unit>_props.sv``, so they also run in every Verilator
simulation that compiles them.

Results
-------

Run times are wall-clock on one machine with two cores in use. A bounded
result covers every trace from reset up to the stated number of cycles and
says nothing beyond it.

.. list-table::
   :header-rows: 1
   :widths: 22 30 14 14 8 12

   * - task
     - property
     - engine
     - depth
     - time
     - result
   * - ``rdd_rcm``
     - no referenced slot is handed out, no slot leaks
     - smtbmc bitwuzla
     - bounded, 10 cycles
     - 32 s
     - PASS
   * - ``rdd_stg_stagger``
     - every ``chk_`` output equals the ``main_`` output of two cycles
       earlier
     - smtbmc yices
     - unbounded (k-induction, k = 4)
     - 5 s
     - PASS
   * - ``rdd_stg_clean``
     - no fabric AR or AW carries a core request whose checker copy did not
       compare clean
     - smtbmc yices
     - bounded, 16 cycles
     - 119 s
     - PASS
   * - ``rdd_vsb``
     - releases are verified, in order and exactly once, and a verified
       store at the head goes out
     - smtbmc yices
     - bounded, 16 cycles
     - 10 s
     - PASS
   * - ``rdd_rbk``
     - a rollback reaches resume, and its length without the acknowledge
       waits is at most ``RBK_CYCLES`` + 3 (15) and at most 72
     - smtbmc yices
     - bounded, 48 cycles
     - 40 s
     - PASS

Only the stagger closes by induction. The other properties count events
through long pipelines and queues, so k-induction needs invariants we have not
written yet, and ``abc pdr`` did not converge within ten minutes on
``rdd_rcm`` or ``rdd_rbk``. The depths are where each bounded run still ends
within a few minutes, and they limit what is covered:

- ``rdd_rcm`` at 10 cycles reaches the first hand-outs after reset and the
  first replaced slot returning to the matrix, but not a freed slot handed
  out again, which needs about 13 cycles.
- ``rdd_rbk`` at 48 cycles covers complete rollbacks only where both halt
  acknowledges come within about 30 cycles of the halt, not the full 64-cycle window.
- ``rdd_stg_clean`` at 16 cycles and ``rdd_vsb`` at 16 cycles cover a few
  requests or stores through the whole pipeline, including a discard.

Properties
----------

Slot ownership (``rdd_rcm`` with ``rdd_cps``)
    The harness rebuilds the live map and every checkpoint map from the unit
    inputs and the slots handed out on ``rcm_slot_r2``, exactly as the
    microarchitecture describes the snapshot after lane 0 or lane 1. A
    checkpoint is alive from its close until ``ivl_free_mask`` frees it, and a
    close wins over a free of the same index in the same cycle. The
    assertions are:

    - a slot handed out to a lane is referenced by no written entry of the
      live map or of a live checkpoint, lies in the lane's parity group, and
      differs from the other lane's slot;
    - every referenced slot has a set column in the matrix;
    - a slot that is unreferenced and in no prefetch queue (nor being pushed)
      stays so for at most 6 cycles. This is the static form of "no leak".
      It holds because the reduced build's queues are as deep as a bank. In
      the full build a queue of 8 may leave free slots waiting, so the bound
      checker only asks there that an unreferenced slot does not keep a set
      column for more than 6 cycles.

Stagger (``rdd_stg``)
    The whole core-side bundle (ready, AXI readies and responses,
    invalidations, interrupts, ``st_drained`` and the restore port) of the
    checker is compared with the main core's bundle two cycles earlier, from
    the second cycle after reset.

Compare before issue (``rdd_stg``)
    One AR and one AW request word are chosen freely at reset. A main request
    with that word accepted in cycle t counts as clean in t+4 if the checker
    drives the same word with its valid in t+2. The number of fabric requests
    with a core ID carrying the word must never exceed the number of clean
    compares. The counters are 3 bits and are kept below 7 by assumption.

Store release (``rdd_vsb``)
    Every store gets the next 4-bit sequence number as its granule address,
    so no two stores merge and each release names its store. The shadow keeps
    each store's state (held, verified, sent) and its interval tag. A commit
    marks the held stores with tags in (old target, commit tag] verified, and
    a discard frees every store still held. The assertions are that
    ``vsb_rel_valid`` only shows a verified store, that it is the oldest one
    not yet sent, and that a verified store at the head of that order raises
    ``vsb_rel_valid`` within 8 cycles.

Rollback bound (``rdd_rbk``)
    S is the cycle of ``err_rollback_start``. W counts the cycles from S until
    both cores' halt acknowledges, as registered by ``rdd_stg``, have been
    seen. An acknowledge only counts once the core has answered the previous
    resume with ``restore_ack``, because after a self-test a core can still
    show its old halt acknowledge. The length is the distance from S to the
    main core's resume at its port, less W. The assertions are that the
    length is at most 15 and at most 72, that resume comes no later than 86
    cycles after S, and that neither acknowledge timeout fires.

Neighbour assumptions
---------------------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - harness
     - what the neighbours are assumed to do
   * - ``rdd_rcm``
     - Retirement ready is ``rcm_slot_ok`` of the previous cycle ANDed with a
       free bit, and records only retire while it is high, lane 1 only with
       lane 0. Destinations are none or x0 to x7. The ivl model registers the
       r1 records into ``ivl_alloc_r2`` and ``ivl_entry_r2`` with the rule that
       lane 0 allocates nothing when lane 1 writes the same entry and no close
       falls between them. Closes are legal for the records of their cycle (an
       empty close only without records). The snapshot index is one that is
       neither kept as pending nor the target after this cycle's frees. At
       most two pending checkpoints exist, and a close that finds two drops
       the oldest in the same cycle. Matches and victim drops take the oldest
       pending checkpoint at any time. A rollback halts retirement, discards
       every pending checkpoint no earlier than 5 cycles later, and pulses
       ``rbk_restore_live`` one or more cycles after the discard, only with a
       target. Restore reads are not driven.
   * - ``rdd_stg``
     - Every core, fabric and unit input is free in every cycle. Only
       ``cmp_mismatch_q`` is modelled, as the group compare of
       ``stg_cmp_main_h2`` and ``stg_cmp_chk`` registered twice, without
       self-test injection.
   * - ``rdd_vsb``
     - Records are stores that are neither atomic nor exclusive, with free
       device, fence, mask, data and address bit 3. Ready follows
       ``vsb_space_ok`` like the retirement ready. Lane tags follow the open
       interval, lane 1 takes the next tag after a close after lane 0. At most
       two closed intervals wait for a commit, and a commit covers the oldest
       one or both, at least 3 cycles after the last close, with the target
       tag moving in the commit cycle. A rollback stops retirement, discards
       no earlier than 4 cycles later and restarts the open interval after the
       target. Write responses come only for sent stores. ``err_uncorr`` is
       low.
   * - ``rdd_rbk``
     - ``err_rollback_start`` pulses only after boot and while ``rbk_busy``
       is low, and ``err_uncorr`` stays low. Self-test requests and boot are
       free. Each core sees halt and resume one (main) or three (checker)
       cycles after ``rdd_rbk`` drives them, raises ``halt_ack`` within
       ``RDD_HALT_ACK_MAX`` cycles of halt and holds it until resume, and
       pulses ``restore_ack`` once within ``RDD_RESTORE_ACK_MAX`` cycles of
       resume. Restore reads return ``RDD_CPS_RD_LAT`` cycles after the
       request with free data.

Notes on the flow
-----------------

Yosys reads the sources with ``read_slang``, which elaborates the whole
hierarchy at once and turns an undriven net into a constant x in every copy
of it. After ``setundef`` each copy becomes a separate free value, so the
harness would see a different input from the unit. We therefore make every
free value a port of the harness, and we load a value that must stay fixed
(the pool reserve, the watched request words) into a register in the reset
cycle instead of using ``anyconst``. ``flatten`` and ``memory_map`` run before
the solver, because array theories made the first steps of ``rdd_rcm`` slow.

The store buffer proof does not cover merging, since every store has its own
granule, and the stagger proof does not include self-test injection. The
``rdd_rcm`` proof does not drive restore reads.

The bound checkers were compiled into the unit testbenches of ``rdd_rcm``,
``rdd_stg``, ``rdd_rbk`` and ``rdd_vsb`` (full build, seed 1) and passed
there. They are not yet listed in those ``test.f`` files.
