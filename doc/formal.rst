Formal proofs
=============

The proofs run SymbiYosys on the reduced build (``rtl/include/reduced``): 16
slots in four banks of four, seven integer entries and the PC, two pending
intervals, an 8-entry store buffer and a 4-entry replay log. Each proof has a
harness ``formal/rdd_<unit>_formal.sv`` (the store merging proof has its own,
``formal/rdd_vsb_merge_formal.sv``) that instantiates the unit, drives its
inputs from free values under the rules of its neighbours, keeps shadow state
and checks the property with immediate assertions over that registered
history. ``make formal`` runs ``formal/run.sh``, which runs every task
three at a time (``FORMAL_JOBS`` sets the number, and ``.ci/run`` sets two) under
``$(BUILD_DIR)/formal`` and prints each task's result, mode, depth and run
time. It exits non-zero unless every task reports PASS. A failed proof, an
undecided induction, a cover that is not reached, a missing log or status
line and a time-out (30 minutes a task) all fail the run.

The same properties are written as concurrent SVA in the bound checkers
``dv/checkers/rdd_<unit>_props.sv``, so they also run in the Verilator
simulations that compile them.

Release 1.0
-----------

For release 1.0 ``make formal`` ran once, inside ``.ci/run`` on a clean
checkout of the release commit, with three tasks at a time on a machine that
was also running layout jobs. All twelve tasks passed: eight unbounded proofs
and four cover tasks, every cover reached.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - task
     - result
     - time
   * - ``rdd_vsb_merge`` data
     - unbounded, k = 1
     - 562 s
   * - ``rdd_vsb_merge`` prove
     - unbounded, k = 1
     - 149 s
   * - ``rdd_rcm`` prove
     - unbounded, k = 7
     - 104 s
   * - ``rdd_vsb`` prove
     - unbounded, k = 1
     - 55 s
   * - ``rdd_stg_clean`` prove
     - unbounded, k = 5
     - 17 s
   * - ``rdd_stg_stagger``
     - unbounded, k = 4
     - 6 s
   * - ``rdd_rpl``
     - unbounded, k = 8
     - 5 s
   * - ``rdd_rbk``
     - unbounded, k = 6
     - 2 s
   * - ``rdd_vsb`` cover
     - reached at step 28
     - 88 s
   * - ``rdd_rcm`` cover
     - reached at step 13
     - 20 s
   * - ``rdd_vsb_merge`` cover
     - both covers reached at step 11
     - 15 s
   * - ``rdd_stg_clean`` cover
     - reached at step 10
     - 10 s

Not run for the release: the broken copies described under each proof (they
were run once when the proofs were written), the bounded miter of mutant m34
outside ``make mutants``, and any proof on the full build. The release
changes to ``rdd_ivl``, ``rdd_err`` and ``rdd_stc`` have no proof of their
own; they are covered by unit tests and the bound checkers.

Results
-------

Every proof is a k-induction: the base case checks every trace from reset up
to k cycles, and the induction step shows that k cycles in which every
assertion holds are always followed by one more. The harness of each proof
carries the invariants that make its property inductive, written as ordinary
assertions, so they are proved along with it. The data task of the store
merging proof is the one exception, since it assumes what the control task
of the same harness proves. Each of the three harnesses that used to be
bounded also has a cover task (``mode cover``), which must reach the event
that the old bound missed, and so does the store merging harness. The cover
shows that the harness can get there at all, which the induction alone does
not.

The times below are wall-clock from one ``FORMAL_JOBS=1 make formal`` on an
8-core machine shared with a layout and a synthesis run (load average near
24). That run took 880 s with one task at a time, 505 s of it in the data
task of the store merging proof. The same task took 755 s in an earlier run
at a load average near 15, which is why ``formal/run.sh`` allows 30 minutes
a task. Earlier runs of the other tasks varied by up to four times with the
load of the machine (the slot proof took 312 s at a load average near 30).

Every unit top now holds a reset stage, so a unit leaves reset one clock
after its ``rst_n`` port. The two store buffer harnesses release the port one
cycle before their own models and assert that the unit's reset rises with
them, which the induction needs. The other harnesses still release everything
after the first cycle, and their units simply start one cycle after the
models. Every task was run again for this change, one task at a time with
``sby`` at a load average of 25 to 40 rather than through ``make formal``,
and every task passed. The data task took 1,200 s there, and a first attempt
at a load average near 50 hit the 30-minute limit. Each cover is now reached
one step later than before.
The cover steps in the table are from that run and the times from the run
above.

.. list-table::
   :header-rows: 1
   :widths: 18 30 14 14 16 8

   * - task
     - property
     - engine
     - depth
     - cover
     - time
   * - ``rdd_rcm``
     - no referenced slot is handed out, every slot handed out comes from a
       prefetch queue, no slot is both free and referenced, no slot leaks
     - smtbmc bitwuzla
     - unbounded (k = 7)
     - slot reuse, step 14
     - 84 s, 14 s
   * - ``rdd_stg_stagger``
     - every ``chk_`` output equals the ``main_`` output of two cycles
       earlier
     - smtbmc yices
     - unbounded (k = 4)
     -
     - 4 s
   * - ``rdd_stg_stagger_triple``
     - in the reduced triple build, every ``third_`` output equals the
       ``main_`` output of three cycles earlier, and every ``chk_`` output
       the one of two cycles earlier
     - smtbmc yices
     - unbounded (k = 5)
     -
     - 3 s
   * - ``rdd_stg_clean``
     - no fabric AR or AW carries a core request whose checker copy did not
       compare clean, and the fabric master's two input rules hold
     - smtbmc bitwuzla
     - unbounded (k = 5)
     - held read sent, step 11
     - 13 s, 8 s
   * - ``rdd_stg_vote_dual``
     - in the dual build, no new core request (AR, AW or the W beat of a
       core write) shows on the fabric port from the T+2 of a classified
       mismatch to the main core's resume
     - smtbmc bitwuzla
     - unbounded (k = 7)
     - mismatch after the head read was loaded, step 15; after a special
       write was queued, step 17
     - 21 s, 15 s
   * - ``rdd_vsb``
     - releases are verified, in order and exactly once, and a verified
       store at the head goes out
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - index wrap, step 29
     - 39 s, 76 s
   * - ``rdd_vsb_merge``
     - stores merge as the specification allows, and releases are verified,
       in order and exactly once, with the entry's granule, merged mask and
       device flag
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - merge released and overwritten byte released, both step 12
     - 121 s, 12 s
   * - ``rdd_vsb_merge`` ``data``
     - every enabled byte of a release holds the last value that a store
       merged into the entry wrote to it
     - smtbmc bitwuzla
     - unbounded (k = 1)
     -
     - 505 s
   * - ``rdd_rbk``
     - a rollback reaches resume, and its length without the acknowledge
       waits is at most ``RBK_CYCLES`` + 3 (15) and at most 72. The pair is
       reported halted, restored and resumed only with both cores halted on
       a halt still in force
     - smtbmc yices
     - unbounded (k = 10)
     -
     - 2 s
   * - ``rdd_rpl``
     - no special request reaches the fabric twice, and every replay is
       answered from the log with its own result
     - smtbmc yices
     - unbounded (k = 8)
     -
     - 5 s

Where two times are given, the first is the proof and the second its cover
task. The ``rdd_stg_vote_dual`` row was added later and is from its own run
(see Fabric port hold below). The covers are these:

- ``rdd_rcm`` hands out a slot that it has handed out before, so the slot was
  freed and queued again in between. A freed slot joins the back of its
  bank's prefetch queue, which is why this takes 14 cycles from reset.
- ``rdd_vsb`` releases its ninth store, whose buffer index wraps to the first
  entry again, while a younger store is still buffered behind it. The buffer
  keeps room for six stores in flight, so its occupancy stays low and the
  ninth release comes only at cycle 29.
- ``rdd_vsb_merge`` releases an entry that took a merge, and one in which a
  later store overwrote a byte of an earlier one. One trace reaches both at
  step 12: both lanes store to one granule in one cycle, lane 1 merges into
  the entry that lane 0 opens and rewrites one of its bytes, the interval
  closes after lane 1, and the commit and release follow.
- ``rdd_stg_clean`` holds a read because the line lookup
  (``vsb_lookup_keep_hit``, ``vsb_lookup_next_hit``) reports a buffered
  store to its line (``stg_read_held``), and later sends that same
  request word to the fabric.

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
    - a referenced slot is never in the free vector or a prefetch queue, and
      no slot of the allocation row is set in the live row or a checkpoint
      row, so the free supply and the maps never own a slot together;
    - every referenced slot has a set column in the matrix;
    - a slot that is unreferenced and in no prefetch queue (nor being pushed)
      stays so for at most 6 cycles. This is the static form of "no leak".
      It holds because the reduced build's queues are as deep as a bank. In
      the full build a queue of 8 may leave free slots waiting, so the bound
      checker only asks there that an unreferenced slot does not keep a set
      column for more than 6 cycles;
    - every slot handed out to a lane is in a prefetch queue.

    The induction rests on these invariants. The cps live and checkpoint
    maps equal the shadow maps (written bits, and the slot of every written
    entry). Every written entry holds a slot of its own parity group, and no
    map holds one slot twice. The live row, once the r3 updates are applied,
    is exactly the set of slots the live map references. A checkpoint row is
    empty while its snapshot is in r3, and that snapshot equals the shadow
    checkpoint map. Otherwise the row is the map's slot set while the
    checkpoint is alive and empty when it is not. The allocation row is the
    queued slots plus the slots in r3, every queue holds distinct rows, and
    no queue holds an r3 slot. The free vector and the encoder candidates
    hold no slot that is in use. The harness's own models are tied down too:
    a checkpoint is alive exactly while the ivl model owns it, or until its
    registered free lands, the pending and target indices are distinct, and
    the record, r2 and r3 stages are empty from the second, third and fourth
    halt cycle on and in the restore cycle. The leak bound needs no invariant
    of its own, because 7 cycles of history are enough for it.

Stagger (``rdd_stg``)
    The whole core-side bundle (ready, AXI readies and responses,
    invalidations, interrupts, ``st_drained`` and the restore port) of the
    checker is compared with the main core's bundle two cycles earlier, from
    the second cycle after reset.

Compare before issue (``rdd_stg``)
    One AR and one AW request word are chosen freely at reset. A main request
    with that word accepted in cycle t counts as clean in t+4 if the checker
    drives the same word with its valid in t+2. Each clean compare adds a
    credit and each fabric request with a core ID carrying the word takes one
    away, and the assertion is that the credit never goes below zero. The
    credit counter saturates at 15, which can only take credit away, so the
    check holds for any number of requests.

    The induction rests on three invariants: the read queue and the fabric's
    AW queue keep their count within depth and their pointers consistent with
    it, the special request engine holds a valid write pair or read slot
    while its request is live, and the watched requests waiting in the read
    queue, the read slot, the fabric's AR register, the write pair and the AW
    queue never outnumber the credit. The hold pipeline needs none, because 5
    cycles of history cover it.

    The same task also proves the two input rules of the fabric master
    (``microarchitecture.rst``): a special write is offered only with
    ``core_aw_want``, and an AR and an atomic are never accepted in one cycle.
    Both follow from the special engine's state without extra invariants.

    The harnesses of ``rdd_stg`` hold ``rbk_split_q`` and ``vsb_rel_core``
    at 0 and leave the other split mode inputs free, so the proofs cover
    lockstep only. The request proofs (``rdd_stg_clean``, ``rdd_stg_vote``
    and ``rdd_stg_vote_dual``) assert that the checker's own AR register
    stays empty and that no entry of the AW queue carries the checker's ID
    bit, because a free induction state could otherwise start with a
    checker request on its way to the port. A fabric request counts as a
    core request for the credit only with ID bits 5 and 4 clear. With the
    checker's path in ``rdd_stg``, every task of ``rdd_stg_stagger``,
    ``rdd_stg_stagger_triple``, ``rdd_stg_clean``, ``rdd_stg_vote`` and
    ``rdd_stg_vote_dual`` passed again at the depths of their files, each in
    about a minute or less beside two layout runs.

Fabric port hold (``rdd_stg_vote_dual``)
    The harness of the compare-before-issue proof, with its comparator model,
    checks in the dual build the rule of the interface (Fabric port) that a
    classified difference keeps new core requests off the fabric port from
    its T+2 through the resume. The event is any flag of ``cmp_mismatch_q``,
    or a signature mismatch on a compare that is not a self-test compare, in
    a cycle in which ``stc_st_active`` is low. Everything else is shared with
    the triple build's vote block (Triple build, below): the end of the block
    at ``main_resume``, what counts as a new request on AR, AW and W, the
    assumption of halt or busy from T+3, the boot halt and the invariants.
    The dual task also holds ``err_resync_start`` low, as the dual
    ``rdd_err`` ties it, and it proves the credit invariants of the
    compare-before-issue proof along the way.

    On the dual RTL before the change, a bounded run of the harness from
    reset (``mode bmc``, depth 18, on a scratch copy whose harness leaves out
    the invariants that name the hold registers, which that RTL lacks)
    fails at step 15 on the read assertion after 13 s. The read at the head
    of the issue is loaded into the AR register in step 14, a signature
    mismatch is classified in step 15, and the read first shows on
    ``fab_arvalid`` in step 15. With the hold the proof passes at k = 7 and
    the cover task reaches both covers: a mismatch in the cycle after the
    head read was loaded (step 15), with the read kept off the port, and one
    in the cycle after a special write entered the AW and W queues (step
    17). A scratch copy of the RTL whose ``fab_wvalid`` ignores the hold
    fails a bounded run (depth 19) at step 17 on the W assertion after 18 s,
    with the special write queued in step 16. The two tasks of the committed
    harness ran alone with ``sby``, one after the other, on the 8-core
    machine beside two layout runs and mutant builds (load average near 27).
    They took 21 s and 15 s there, and 10 s and 14 s in an earlier run at a
    load average near 10.

    The same rule is concurrent SVA in ``rdd_stg_chk`` for both builds, so
    it runs in every unit and top-level simulation that binds the checker:
    ``a_vote_no_new_ar``, ``a_vote_no_new_aw`` and ``a_vote_no_new_w``, with
    the event, the end of the block and new requests defined as in the
    proof, and ``a_core_write_alone`` for the rule that a core write enters
    only empty AW and W queues. The event also takes a signature vote other
    than equal, which only the triple build reports.

    On the dual RTL before the change, ``unit/stg_head`` fails on
    ``a_vote_no_new_ar`` in cycle 485, the cycle of the testbench's own
    check. Every ``top/`` line but ``top/merged`` passed on that RTL with
    the new checker, so none of them loads a core request in T+1 of a
    mismatch. With the change and the checker, these passed with ``RDD_JOBS=2``
    and no coverage: the unit tests ``stg``, ``stg_head``, ``stg_fabric``,
    ``stg_fabric_idle`` and ``stg_triple``, every ``top/`` line but the
    listed known failure ``top/merged`` (66 lines), 72 ``top3/`` lines
    (``outvote_*``, ``vote_*``, ``after_device_*``, ``resync_*``,
    ``program_*`` and ``reset*``), and ``reduced/held_dropped``,
    ``reduced/doorbell_dropped``, ``reduced/watermark_at_mismatch``,
    ``reduced3/program`` and ``reduced3/watermark_at_outvote``. No assertion
    fired.

Store release (``rdd_vsb``)
    Every store gets the next 4-bit sequence number as its granule address,
    so no two stores merge and each release names its store. Merging is
    proved by ``rdd_vsb_merge`` below. A discard hands
    the dropped numbers out again, so the stores left in the buffer and the
    new ones stay consecutive. The shadow keeps each store's state (held,
    verified, sent) and its interval tag. A commit marks the held stores with
    tags in (old target, commit tag] verified, and a discard frees every store
    still held. The assertions are that ``vsb_rel_valid`` only shows a
    verified store, that it is the oldest one not yet sent, and that a
    verified store at the head of that order raises ``vsb_rel_valid`` within
    8 cycles. Together they say that no store is lost or sent twice. Only the
    record fields the harness chooses are registered in r1, so the other
    record bits are constants in the induction as well.

    The induction closes in one step with these invariants. Entry i of the
    buffer is valid exactly when it lies between head and tail, its granule
    is the head's sequence number plus its distance from the head, and its
    tag and state match the shadow (sent below ``rdd_vsb_sent_q``, verified
    or held above). Verified entries come first, unverified tags lie in
    (target, open interval] and do not decrease towards the tail, and every
    entry already read for release is verified. Sequence numbers outside the
    buffer are free or sent. The read stage and the output queue hold the
    next numbers to be released, and the entries read equal the sent ones
    plus both stages. The stores in r1 and r2 carry the numbers after the
    buffer, and the r2 tags are those of the open interval. The open tail
    granule is the newest entry and unverified. The buffer count plus the
    stores in flight plus two for each of the ready and ``vsb_space_ok``
    never exceeds 8. A verified head that is not yet shown has been waiting
    at most 2 cycles and is already in the read stage or the output queue.
    The ivl model keeps its open tag at the target plus the pending count
    plus one.

Store merging (``rdd_vsb_merge``)
    The neighbours are those of the release proof, but a store's granule is
    one of four (address bits 4 and 5 free, the bits above them zero), so
    consecutive stores often share a granule and one granule can own several
    entries. The shadow keeps one record per buffer entry, numbered like the
    stores of the release proof: state, interval tag, granule, device flag,
    byte mask and data. The data is kept for one byte lane only, which is
    chosen freely in the reset cycle and then held, so the proof covers every
    lane. A store in r2 merges into the newest entry when the
    shadow's tail is open, the granule and tag are equal and neither store is
    a device store. Otherwise it opens the next entry, which becomes the open
    tail. Lane 0 goes first. A close after lane 0 shuts the tail before lane 1
    looks at it, and any other close or a discard shuts it after both lanes. A
    merge ORs the store's mask into the entry and takes the store's bytes
    wherever its mask is set, so the latest store to a byte wins. For
    example, stores of 0x11 to byte 0 and then 0x22 to bytes 0 and 1 of one
    granule in one interval leave one entry with mask 0x0003 and bytes 0x22,
    0x22. The same two stores with a close between them leave two entries.

    The assertions are that ``vsb_rel_valid`` only shows the oldest entry not
    yet sent, that it is verified, that ``vsb_rel_addr``, ``vsb_rel_strb``
    and ``vsb_rel_device`` are the entry's, that ``vsb_rel_data`` equals the
    entry's data in every byte the strobe enables, and that a verified entry
    at the head of that order raises ``vsb_rel_valid`` within 8 cycles. Bytes
    with a clear strobe are not checked.

    The proof has two tasks. ``prove`` proves the control invariants below
    and every assertion except the one on data. ``data`` takes the control
    invariants and assertions as assumptions and proves the data invariants
    and the data assertion. That is sound because ``prove`` shows the
    assumptions for every reachable state. We split it because one task with
    everything was stopped after 11 minutes without an answer. Both tasks are
    unbounded, with k = 1. Keeping the data of all 16 lanes in the shadow
    instead of one lane did not make the data task faster (stopped after 11
    minutes).

    The control invariants are those of the release proof, stated per entry
    instead of per store, together with these:

    - every entry's mask and device flag equal the shadow's, and so do those
      of the read stage and the output queue;
    - ``rdd_vsb_open_q`` is the shadow's open tail, and an open tail is
      always full (not yet staged). A full tail register holds the newest
      entry, which is not verified and not read, with its granule, tag and
      device flag. A full tail that is closed was closed in the previous
      cycle, so no commit can be in flight for it;
    - the staging FIFO holds at most 8 granules and its write pointer is its
      read pointer plus its count. With S the staging count plus the full
      tail plus the stores in r2, S is at most 8, S plus twice
      ``vsb_space_ok`` is at most 8, S plus the stores in r1 plus twice
      ``vsb_space_ok`` is at most 9, and S plus twice the ready is at most 8.
      These bounds are what the ready rule of ``rdd_vsb`` (6 arriving stores,
      3 staging writes) gives, and they keep the FIFO from overwriting a
      granule that the RAM has not taken yet.

    The data invariants are:

    - the record data in r2 is the harness copy of the store data;
    - a full tail register holds the data of the newest entry;
    - every other entry has its data in the youngest staged copy of its
      index, or in the RAM word when no copy of the index is staged. Staging
      can still hold the copy of a discarded entry whose index was reused,
      which is why the youngest copy counts;
    - the read stage (its bypass copy or the RAM output) and the output queue
      hold the data of the entries they carry.

Rollback bound (``rdd_rbk``)
    S is the cycle of ``err_rollback_start``. W counts the cycles from S until
    both cores' halt acknowledges, as registered by ``rdd_stg``, have been
    seen. An acknowledge only counts once the core has answered the previous
    resume with ``restore_ack``, because after a self-test a core can still
    show its old halt acknowledge. Once halt has been low at a core's port,
    its acknowledge also counts only after it has been low there, because
    the core models may hold the boot halt's acknowledge for any number of
    cycles after the boot halt ends. The harness computes this from the halt
    it delays to each port, not from the sequencer. The length is the
    distance from S to the main core's resume at its port, less W. The
    assertions are that the length is at most 15 and at most 72, that resume
    comes no later than 86 cycles after S, that neither acknowledge timeout
    fires, and that every core model is halted on a halt still in force
    whenever ``rbk_halted``, a restore step or ``rbk_resume`` is up. Recoveries
    and self-test halts may start in any cycle after boot.

    The induction rests on these invariants: the sequencer never reaches its
    dead state; a core model that has not acknowledged has counted at least
    the halt timer less its bundle delay (1 cycle for the main core, 3 for the
    checker), and likewise for restore acknowledges against the restore
    timer; a resume owed by a core is always older than the halt wait; the
    harness and the sequencer agree on which acknowledges are owed; the
    harness counts a rollback exactly while the sequencer is in its halt,
    restore or rollback resume state; and the counted length is at most the
    restore step plus 3. Further invariants tie the sequencer's record of
    the first halt fall and of a low acknowledge after it to the harness's
    own, and say that a core holding its boot acknowledge has not been
    counted, that a core halted after the fall has had a low acknowledge
    counted or is raising its acknowledge in this cycle, and that a seen
    acknowledge belongs to a halted core that owes no restore acknowledge.
    The depth went from 6 to 10 with them.

Replay (``rdd_rpl``)
    The harness plays the core, ``rdd_stg`` and ``rdd_ivl`` around the log.
    Special instructions get consecutive 4-bit sequence numbers, carried in
    the request word and in the response the fabric gives it, together with
    a free data field. Each one is asked of the log with the
    ``rdd_stg`` protocol (request, answer one cycle later, otherwise send,
    then the response), and it starts only when every older special is
    committed and the open interval is empty, as ``ivl_special_ok`` requires.
    The core then retires it with its interval tag. Closes, including closes
    of an empty interval by a boundary record retired again, and commits of
    one or two intervals are free. A rollback resumes at the oldest special
    not yet committed, and a requested self-test resumes at the oldest one not
    yet retired. Halts abandon the special in flight, and its response is
    still logged. The assertions are:

    - a request goes to the fabric only with the next new sequence number,
      so nothing is sent twice;
    - a request that was logged before is answered from the log at once, and
      the log never reports a mismatch;
    - a log answer carries the sequence number of its request, and for one
      watched number chosen at reset, the data the fabric returned for it.

    The induction shows more than the assertions ask. The log never holds an
    entry older than the oldest uncommitted special, so it holds at most one
    entry and its full flag never rises. The replay pointer always names the
    special the core will ask for next, and the wait path of ``rdd_rpl`` (an
    entry matched before its response) is never used. That case would make
    ``rdd_stg``, which waits only one cycle for an answer, send the request
    again. The proof covers it for the model of the ``rdd_stg`` sequence
    above, not for the ``rdd_stg`` RTL itself.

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
       low. ``rbk_split_q`` is low and the checker's inputs are idle, so the
       proofs cover lockstep only, and the ring's registered layout is an
       invariant of the induction (lockstep).
   * - ``rdd_vsb_merge``
     - As for ``rdd_vsb``, except that address bits 4 and 5 are free as
       well and the bits above them are zero, so stores share granules.
   * - ``rdd_rbk``
     - ``err_rollback_start`` pulses only after boot and while ``rbk_busy``
       is low, and ``err_uncorr`` stays low. Self-test requests and boot are
       free. Each core sees halt and resume one (main) or three (checker)
       cycles after ``rdd_rbk`` drives them, raises ``halt_ack`` within
       ``RDD_HALT_ACK_MAX`` cycles of halt and holds it until resume, and
       pulses ``restore_ack`` once within ``RDD_RESTORE_ACK_MAX`` cycles of
       resume. After the boot halt a core may hold ``halt_ack`` for any
       number of cycles, and drops it for one cycle when the next halt
       reaches it. Restore reads return ``RDD_CPS_RD_LAT`` cycles after the
       request with free data.
   * - ``rdd_rpl``
     - One special request at a time, as ``rdd_stg`` runs it: the request,
       the answer in the next cycle, the send, and the response, which comes
       even after a halt. Device reads only, retired in lane 0. A special
       starts, a commit comes, and a rollback or self-test ends
       (``rbk_rewind``, ``stc_st_end``) only at least 3 cycles after the last
       retirement, so the retired record has reached the log. A rollback or
       self-test ends with no special request being asked or sent. At most
       two intervals are pending.

Notes on the flow
-----------------

Yosys reads the sources with ``read_slang``, which elaborates the whole
hierarchy at once and turns an undriven net into a constant x in every copy
of it. After ``setundef`` each copy becomes a separate free value, so the
harness would see a different input from the unit. We therefore make every
free value a port of the harness, and we load a value that must stay fixed
(the pool reserve, the watched request words and sequence number) into a
register in the reset cycle instead of using ``anyconst``. ``flatten`` and
``memory_map`` run before the solver, because array theories made the first
steps of ``rdd_rcm`` slow.

``abc pdr`` did not converge on ``rdd_rbk`` or ``rdd_vsb`` within ten minutes,
nor on ``rdd_rpl`` within eight, so every proof uses k-induction with written
invariants. The store buffer induction took over ten minutes with yices at
depth 4 and 90 s with bitwuzla at depth 1, so the proofs with large
harnesses use bitwuzla. Traces are written with ``vcd_sim on``, which
replays the witness in Yosys instead of asking the solver for every signal.
Asking the solver took several minutes for the 28-step cover trace of
``rdd_vsb``.

The store merging proof checks data only where the strobe is set, and only
byte addresses below 0x40 (granules 0 to 3). It does not check the line lookup, the fence
hold, the drained flag or the write-error report, and it holds
``err_uncorr`` low, as the release proof does. The stagger proof does not
include self-test injection. The
``rdd_rcm`` proof does not drive restore reads, and the ``rdd_rpl`` proof
logs device reads only (atomics and exclusive stores use the same entries
with two response halves).

Checking that the merging proof can fail
----------------------------------------

We broke the merge in two scratch copies of ``rtl/vsb`` and ``formal/``
outside the repository and ran the merging proof on each, as the task that
should catch the change and as a bounded run of 16 steps from reset
(``mode bmc``, the data run with ``RDD_FORMAL_DATA``). Neither copy is
committed.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - change
     - task
     - result
   * - lost byte: a lane 1 store that merges takes its bytes under lane 0's
       mask (``rdd_vsb_tail.v``, ``rdd_vsb_data_b_r2``)
     - ``data``
     - The induction fails after 23 s. A bounded run of the same harness
       from reset (depth 16) fails at step 6: lane 0 opens an entry and
       lane 1 merges into it in the same cycle, and the tail register's byte
       differs from the shadow's.
   * - wrong byte enable: a merge drops the mask bits the entry already had
       (``rdd_vsb_entries.v``, the ``rdd_vsb_mask_q`` update)
     - ``prove``
     - The induction fails after 12 s. A bounded run from reset fails at
       step 7: a store with mask 0x01 opens an entry, a store with mask 0x7E
       merges into it, and the entry's mask is 0x7E where the shadow has
       0x7F.

The bound checkers ``rdd_<unit>_props`` are compiled into the unit
testbenches of ``rdd_rcm``, ``rdd_stg``, ``rdd_rbk``, ``rdd_vsb`` and
``rdd_rpl``. ``rdd_rpl_props`` checks the replay properties at the ports of
``rdd_rpl``, without a model of the core: a request only goes to the fabric if
it found the replay pointer at the tail, a request that finds a complete
logged entry at the pointer is answered in the next cycle, and a matched
answer carries the request and response logged at that position. The props
checkers are not in the top-level file lists. With the ``rdd_rcm`` and
``rdd_rpl`` ones added, the full-build top-level tests ``device_replay``,
``device_replay_repeat``, ``excl_replay``, ``selftest_device``,
``program_sort``, ``program_short_intervals``, ``sig_chk`` and ``sig_main``
pass.

The induction invariants about the design are in the checkers as well.
``rdd_rcm_props`` checks the replaced slots that cps reports, that no map
holds a slot twice, the live and checkpoint rows against its shadow maps, the
allocation row, the free vector and the encoder candidates, and that every
slot handed out is queued. ``rdd_vsb_props`` checks every buffer entry
against its queue model of the unreleased entries, the order of verified
entries and tags, the read stage and output queue, the open tail granule and
the waiting verified head. ``rdd_stg_props`` checks the read and AW queue
pointers, the special engine's request and that every request waiting for the
fabric is covered by clean compares of its own word. The invariants about the
harness's own models of the neighbours (checkpoint ownership, pending
intervals, tags, rollback phases and the ready) have no counterpart in the
checkers, and neither has the store buffer's space bound, which depends on
the ready that ``rdd_stg`` derives. The unit tests of ``rdd_rcm``,
``rdd_vsb`` and ``rdd_stg`` pass with them, and so do the top-level tests
``program_copysum`` and ``traffic`` and the reduced-build test
``held_merged`` with the three checkers added to their builds.

``rdd_vsb_props`` also carries the invariants of the merging proof. Its model
keeps each entry's merged data, and it checks that a release carries the
entry's device flag and its data in every enabled byte, that every entry's
device flag and data are right (data in the tail register, the youngest
staged copy, or an image of the data RAM that it builds from the RAM's write
port), that the read stage and output queue carry the right masks, flags and
data, and the staging bounds that do not involve the ready. The bound on S
plus twice the ready depends on ``rdd_stg``, and the rule that no commit
comes while a closed tail waits to be staged depends on ``rdd_ivl``, so both
stay in the harness. The
``rdd_vsb`` unit test and the top-level test ``program_copysum``, with
``rdd_vsb_props.sv`` added to its build, pass with these checks
(``make test NAME='unit/vsb'`` and ``make test NAME='top/program_copysum'
VFLAGS_EXTRA=dv/checkers/rdd_vsb_props.sv``, both with ``RDD_JOBS=2``).
The two broken copies above also fail the unit test in simulation, the lost
byte on ``a_tail_register`` and the wrong byte enable on
``a_entries_match_model``.

Triple build
------------

The reduced triple build (``rtl/include/reduced`` with ``RDD_TRIPLE``
defined) has four proofs. The third core's stagger is covered above. The
three below take the vote to the fabric port, to the store buffer and to the
resynchronization schedule. Each is a k-induction whose harness states its
invariants as assertions, and each has a cover task that must reach the
cases listed with it.

.. list-table::
   :header-rows: 1
   :widths: 18 36 12 12 22

   * - task
     - property
     - engine
     - depth
     - covers
   * - ``rdd_stg_vote``
     - no core request reaches the fabric from a cycle in which the main core
       was not in the majority of the request's group, and none from a
       resynchronization start to the main core's resume. No new core request
       (AR, AW or the W beat of a core write) shows on the fabric port from
       the T+2 of a classified vote event to the main core's resume
     - smtbmc bitwuzla
     - unbounded (k = 7)
     - read dropped at the release stage, step 13; read sent after a
       resynchronization, step 16; vote event in the cycle after the head
       read was loaded into the AR register, step 16; vote event in the
       cycle after a special write was queued, step 18
   * - ``rdd_vsb_vote``
     - a store buffer entry turns verified only on a signature vote with the
       main core in the majority, every store released carries that
       approval, and the open tag never leads the target by more than 14
     - smtbmc bitwuzla
     - unbounded (k = 6)
     - release on a vote that outvoted a trailing core, step 13; merged
       interval committed, step 11; release after a store was discarded on
       a vote against the main core, step 13; tag lead of 14, step 18
   * - ``rdd_rbk_triple``
     - a resynchronization resumes exactly ``RBK_CYCLES`` + 6 (18) cycles
       after its start by the interface's count, a rollback exactly
       ``RBK_CYCLES`` (12) after E, and halt or busy is up from every
       recovery start to the main core's resume. The three cores are halted
       whenever the sequencer reports them halted, restores or resumes them
     - smtbmc yices
     - unbounded (k = 10)
     - resynchronization with every acknowledge in before S + 6, step 20;
       one waiting for them beyond S + 6, step 21; rollback, step 17; resume
       after a halt that met a core still holding its boot acknowledge,
       step 11

Results of the triple proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each task was run alone on commit b80839d, on an 8-core machine shared with
simulations at a load average near 15. The last column is from the
``.ci/run`` on commit 061b8bd (``FORMAL_JOBS=3`` beside ``make test`` and
``make mutants`` on eight cores), after the boot acknowledge, tag-room and
vote-hold changes, in which every task of ``make formal`` passed. There the
``rdd_vsb_vote`` prove closed at k = 6 and its cover reached all four covers
by step 18. An earlier ``make formal`` on commit 7969461 had failed the three
store buffer tasks, whose harnesses did not yet let the store buffer out of
reset together with their models.

.. list-table::
   :header-rows: 1
   :widths: 28 36 18 18

   * - task
     - result
     - time alone
     - in ``make formal``
   * - ``rdd_vsb_vote`` prove
     - unbounded, k = 6
     - 39 s
     - 33 s
   * - ``rdd_stg_vote`` prove
     - unbounded, k = 7
     - 21 s
     - 27 s
   * - ``rdd_rbk_triple`` prove
     - unbounded, k = 10
     - 5 s
     - 3 s
   * - ``rdd_vsb_vote`` cover
     - 4 covers reached, by step 19 of 30
     - 15 s
     - 11 s
   * - ``rdd_stg_vote`` cover
     - 3 covers reached, by step 16 of 24
     - 12 s
     - 12 s
   * - ``rdd_rbk_triple`` cover
     - 4 covers reached, by step 21 of 40
     - 8 s
     - 4 s

The two ``rdd_stg_vote`` rows are from a later run, after the vote block
below was added to the harness and the vote hold to ``rdd_stg_fabric``. Each
task ran alone with ``sby`` at a load average near 12. After the W beat
check, its invariants and the special write cover were added, the two tasks
ran again alone with ``sby`` at a load average near 27. The proof passed at
k = 7 in 31 s, and the cover task reached its four covers by step 18 of 24
in 25 s. The other tasks of the harness passed in the same run
(``rdd_stg_clean`` prove 15 s and cover 9 s, ``rdd_stg_stagger`` and
``rdd_stg_stagger_triple`` 6 s each).

Majority before issue (``rdd_stg_vote``)
    The harness is the one of the compare-before-issue proof, run on the
    triple build with the ``rdd_cmp`` RTL in place of its comparator model
    and without self-test injection. One AR, one AW and one W word are chosen
    at reset. A main request with the watched word accepted in t counts as a
    majority compare in t+5, the release stage of the hold pipeline, when the
    checker drove the same word in t+2 or the third core in t+3 and that core
    is not masked in t+4, the cycle in which ``rdd_cmp`` votes. The mask is
    ``rdd_cmp``'s input ``err_vote_mask_valid``, free except that it never
    names the main core, so the proof holds whichever cycles ``rdd_err``
    masks. The harness computes this from the port copies, not from the
    comparator's flags.
    Each majority compare adds a credit and each request with the word takes
    one away, AR and AW at the fabric handshake with a core ID, and W when
    the fabric master queues a special write with its data, because the W
    channel carries no ID. The credit never goes below zero. The second
    assertion covers the stretch from the ``err_resync_start`` cycle to the
    cycle after ``rbk_resume``, which is the main core's resume at its port.
    In it the fabric master loads no core read into its AR register and
    queues no special write.

    The invariants are those of the compare-before-issue proof, together
    with one more: a live special write holds its write data as well as its
    address, and the watched data word waiting there is covered by a credit.

Vote block (``rdd_stg_vote``)
    The same harness checks the rule of the interface (Fabric port, and Triple
    build, Output vote) that a classified vote event blocks new core requests
    at the fabric port from its T+2. The event is taken in T+2 from the
    registered cycle vote of ``rdd_cmp`` and from the signature vote inputs:
    any outcome but equal, on the output vote or on a real signature compare,
    while ``stc_st_active`` is low. The block lasts from that cycle through
    the cycle of ``main_resume``. A core request (ID bit 4 clear) is new on
    ``fab_arvalid`` or ``fab_awvalid`` when the same valid was not already up
    and waiting for ready in the previous cycle, because AXI requires a valid
    to stay up until its handshake. So a read that was shown in T+1 may still
    be taken in T+2, but one that first shows in T+2 is an error. This is the
    case of the top-level test ``outvote_at_head``, where the head read is
    loaded into the AR register in T+1. A W beat carries no ID, so the harness
    marks the head of the W queue as a core write's beat from the cycle in
    which the fabric master queues a special write until the W queue pops it.
    Such a beat is new on ``fab_wvalid`` by the same rule.

    From T+3 on, the harness assumes ``rbk_halt_req`` or ``rbk_busy`` until
    the block ends. Every classified event starts a rollback or a
    resynchronization in T+3, makes the pair uncorrectable (and
    ``rdd_rbk`` raises ``rbk_halt_req`` with ``err_uncorr``), or falls
    inside a recovery that is already running. The induction needs a few
    more invariants. When the AW queue holds two entries, the younger one is
    a released store, which holds because a core write enters only empty AW
    and W queues. The W queue keeps its count within depth and its pointers
    consistent with it. A fresh or held core write has its beat at the head
    of the W queue, the queue is not empty while it does, and a core beat
    there that is neither fresh nor held was shown in the previous cycle
    without being taken.

    On the RTL before the vote hold, a bounded run of the harness from reset
    (``mode bmc``, depth 17, from a scratch copy) fails at step 16 on the
    read assertion after 33 s. The read at the head of the issue is loaded
    into the AR register in step 15, a signature vote with no majority
    is classified in step 16, and the read first shows on ``fab_arvalid`` in
    step 16. The ``prove`` task itself ends undecided there. Its base case
    passes to depth 7, and the induction fails on the AW queue invariant,
    because that RTL can queue a core write behind a released store.
    With the vote hold the proof passes (k = 7), and the new cover reaches a
    vote event in the cycle after the head read was loaded, with the read
    kept off the port. The other tasks of this harness (``rdd_stg_clean``
    prove and cover, ``rdd_stg_stagger`` and ``rdd_stg_stagger_triple``)
    also passed alone on the RTL with the vote hold.

    The harness leaves out the following. The classification itself is not
    in the harness, so the one cycle in which ``rdd_err`` classifies while
    ``stc_st_active`` is high (a requested self-test given back because a
    recovery has just started) is not checked, and halt is up there anyway.
    Released stores (ID 16) are not core requests, and their W beats are
    not checked. The withdrawal of a held request at the halt, its
    outstanding counts and the later notice to the replay log are not
    checked by this proof. The dual build has its own task,
    ``rdd_stg_vote_dual`` (Fabric port hold, above).

Release on a majority vote (``rdd_vsb_vote``)
    The harness drives the ``rdd_ivl`` and ``rdd_vsb`` RTL together. The
    signature vote is an input: every close is compared four cycles after it
    counts, in order, with a free outcome, and the interval mismatches
    exactly when the vote goes against the main core or has no majority.
    Each store's granule is the tag of its interval, that is the tag its
    close will carry (the open tag of ``rdd_ivl``, or the next one for lane
    1 behind a close after lane 0). The harness keeps the vote of every tag
    since the tag last became the open tag. When a commit marks an entry
    verified, the entry's tag must hold a vote with the main core in the
    majority, and the entry is approved. A new store that takes the entry
    clears the approval. The approval follows the entry through the release
    read and the output queue, and every store on ``vsb_rel_valid`` must
    carry it. We do not read the vote of the released granule's tag
    directly, because tags wrap while a verified entry can wait for the
    fabric, and the tag's vote may by then belong to a younger interval.
    Every entry's granule must also equal its tag, so the buffer files each
    store under the interval that the compare names.

    The induction rests on these invariants. The compares in flight carry
    the tags that follow the newest compared tag, in close order, and the
    open tag follows them. While ``rdd_ivl`` still takes compares, every tag
    from the target to the newest compared one has a vote with the main core
    in the majority, and the pending intervals have not been compared yet.
    A commit opens only a window of such tags. The store buffer keeps its
    pointers, its verified entries first, its unverified tags growing towards
    the tail and inside the window after the target, and the space bound of
    the release proof. The lead of the open tag over the target stays within
    the tag room rule: the registered ``ivl_tag_room`` is the lead of the
    previous cycle against 9, the lead grows by one close a cycle at most,
    and past 9 the closes still possible (the records in r1, those on the
    port, a ready still granted and one unmarked close) never take it past 14.

Resynchronization length (``rdd_rbk_triple``)
    The rollback harness gains the third core, whose halt and resume arrive
    four cycles after ``rdd_rbk`` drives them, and ``err_resync_start``.
    E is computed from the acknowledges as the interface defines it: the
    first cycle from S + 1 on in which the third core's acknowledge has been
    seen, the checker's for two cycles and the main core's for four. The
    length of a resynchronization is the distance from S to the main core's
    resume at its port, less the cycles by which E comes after S + 6, and it
    must be exactly ``RBK_CYCLES`` + 6. The length of a rollback is the
    distance from E to that resume and must be exactly ``RBK_CYCLES``. Resume
    must come, no acknowledge timeout may fire, and halt or busy must be up
    from the start to the cycle after ``rbk_resume``, which is what the
    ``rdd_stg_vote`` proof assumes. The dual proof ``rdd_rbk`` keeps its own
    bound.

    The invariants add to those of the dual proof: the third core model
    against the halt and restore timers, the sequencer's record of seen
    acknowledges against their ages, which holds in every halt state and
    from the boot halt into the first cycle after it, no owed restore
    acknowledge or self-test state before halt first falls, no owed restore
    acknowledge once the halt wait has ended, and the restore step against
    the cycle in which the schedule started. Recoveries and self-test halts
    may start in any cycle after boot, and the third core may hold its boot
    acknowledge like the other two.

Tag lead
    The interface bounds the lead of the open tag over the target by 14
    under Tag room. In a run of boundary records every close finds both
    pending intervals and drops the oldest, so the target stands still. With
    the earlier tag-room threshold of 10, the closes that tag room still let
    through left the lead at 14 with a record in the open interval, and an
    unmarked close (idle, held read or resynchronization) then made it 15.
    The threshold is now 9, so those closes stop at 13 and the unmarked
    close reaches 14. The ``rdd_vsb_vote`` prove task asserts that the lead
    never exceeds 14 (``open_span <= LEAD_MAX``), and its cover asks for a
    lead of exactly 14 while the cores run.

    Both tasks were run alone with ``sby`` on commit b26db76, on an 8-core
    machine shared with two layout runs and a simulation build, at a load
    average between 9 and 11. Prove passed at k = 6 in 33 s, and cover
    reached its four covers by step 18 of 30 in 10 s. A scratch copy with
    the old threshold in both ``rdd_ivl_track.v`` and the harness, run as a
    bounded check from reset at depth 20, fails at step 15 on the invariant
    that bounds the lead plus the closes still to come. With that invariant
    also taken out of the copy, it fails at step 19 on the lead assertion
    itself, after 221 s. The results table above is from the earlier run and
    was not repeated for the other tasks.

Neighbour assumptions of the triple proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - harness
     - assumption
     - bound checker counterpart
   * - ``rdd_stg_vote``
     - ``rbk_halt_req`` is high for the first six cycles out of reset
     - ``ast_boot_halt`` (``rdd_rbk_chk``), halt until the boot self-test
       ends
   * - ``rdd_stg_vote``
     - the main core is never the masked one
     - ``a_mask_trailing`` (``rdd_top_chk``)
   * - ``rdd_stg_vote``
     - from a resynchronization start to the main core's resume,
       ``rbk_halt_req`` or ``rbk_busy`` is high
     - proved by ``rdd_rbk_triple``, and ``ast_recovery_halts``
       (``rdd_rbk_chk``)
   * - ``rdd_stg_vote``
     - from T+3 of a classified vote event to the main core's resume,
       ``rbk_halt_req`` or ``rbk_busy`` is high
     - ``a_vote_halts`` (``rdd_top_chk``)
   * - ``rdd_stg_vote``
     - every other input is free, the signature vote and ``stc_st_active``
       included. No self-test injection
     - none needed
   * - ``rdd_vsb_vote``
     - every close is compared four cycles after it counts unless a discard
       drops it, and an interval mismatches exactly on a vote against the
       main core or without a majority
     - ``a_compare_follows_close`` and ``a_mismatch_is_vote``
       (``rdd_top_chk``)
   * - ``rdd_vsb_vote``
     - a recovery starts only in normal running and not while the freeze of
       ``rdd_err`` is up, raises halt in its own cycle and holds it to the
       resume, and discards once, no earlier than S + 2 for a rollback and
       S + 7 for a resynchronization
     - ``a_start_not_frozen`` (``rdd_top_chk``), ``ast_start_idle``,
       ``ast_recovery_halts``, ``ast_rollback_discard_late``,
       ``ast_resync_discard_late`` and ``ast_discard_pulse``
       (``rdd_rbk_chk``)
   * - ``rdd_vsb_vote``
     - the freeze rises with a rollback start or during a halt, and falls
       only after the discard
     - ``a_freeze_rises`` and ``a_freeze_falls`` (``rdd_top_chk``)
   * - ``rdd_vsb_vote``
     - retirement ready is registered from ``vsb_space_ok``,
       ``rcm_slot_ok``, ``ivl_tag_room`` and no halt, as ``rdd_stg`` forms it
     - the ``rdd_stg`` RTL itself (``ret_ready_d``)
   * - ``rdd_vsb_vote``
     - records carry no destination and are neither atomic nor exclusive, a
       boundary record is not a store, store granules are interval tags,
       ``err_uncorr`` is low and no self-test is requested.
       ``rcm_slot_ok``, ``rcm_short``, checkpoint completeness, held reads
       and fabric readiness are free, and write responses come only for sent
       stores
     - none, these restrict the stimulus
   * - ``rdd_rbk_triple``
     - a recovery starts only while ``rbk_busy`` is low and not during boot.
       A recovery or a requested self-test may start in any cycle after it
     - ``ast_start_idle`` (``rdd_rbk_chk``)
   * - ``rdd_rbk_triple``
     - each core raises ``halt_ack`` within ``RDD_HALT_ACK_MAX`` cycles of
       halt at its port and holds it until resume, and pulses
       ``restore_ack`` once within ``RDD_RESTORE_ACK_MAX`` cycles of resume.
       After the boot halt it may hold ``halt_ack`` for any number of cycles,
       and drops it for one cycle when the next halt reaches it. Restore
       reads return ``RDD_CPS_RD_LAT`` cycles after the request, and
       ``err_uncorr`` is low
     - none, the sequencer's own timeouts report a late acknowledge

Acknowledges of the boot halt
    Earlier the triple proof assumed that no recovery or requested self-test
    started within 8 cycles of ``stc_boot_done``, and ``rdd_rbk_chk``
    asserted it as ``ast_start_after_boot``. A requested self-test can come
    that early in the block, and the sequencer then took an acknowledge left
    over from the boot halt as the answer to the new halt. The sequencer now
    counts an acknowledge after the first halt fall only once it has been low
    at the core's port (interface, Rollback), so both the assumption and the
    assertion are gone. Both proofs now let the core models hold their boot
    acknowledge and start a recovery or a self-test halt in any cycle after
    boot. A recovery in the first cycle after boot keeps halt high without a
    break, and the boot halt's acknowledges then count.

Bound checker SVA of the triple build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every property above is also a concurrent assertion in a bound checker, so it
runs in every simulation that compiles the checker:

- ``rdd_stg_chk``: ``a_vote_ar``, ``a_vote_aw`` and ``a_vote_w`` (every core
  request and write data word at the fabric was accepted from the main core
  in a cycle whose checker copy two cycles later or third core copy three
  cycles later was the same word) and ``a_resync_no_request``. Its vote
  block assertions ``a_vote_no_new_*`` now cover both builds (Fabric port
  hold, above).
- ``rdd_top_chk``: ``a_verify_on_majority`` and ``a_release_on_majority``,
  with the same tag votes and approvals as the proof, and ``a_vote_blocks_ar``
  and ``a_vote_blocks_aw`` (the vote block, with the event, the end of the
  block and new requests defined as in the proof). The majority checks sit
  in a generate on the core count and are left out of the dual build. The
  vote block assertions run in both builds, in the dual build with the
  event taken from ``cmp_mismatch_q`` and ``sig_cmp_mismatch``.
- ``rdd_rbk_chk``: ``ast_resync_length``, ``ast_triple_rollback_length`` and
  ``ast_recovery_halts``.

The SVA form of the majority check compares the main copy with the checker's
and the third core's without the mask, because a masked core only exists
during a resynchronization, when nothing goes out at all. The neighbour
assumptions of the table above that have a counterpart are checked the same
way.

With these checkers compiled, the triple build's tests ``program_copysum``,
``vote_*`` and ``resync_*`` passed (30 tests, and ``vote_main_resp`` failed
on its own testbench check, a test fault since fixed), and so did
the unit tests ``rbk``, ``rbk_stc``, ``resync``, ``stg``, ``stg_triple``,
``stg_fabric`` and ``stg_fabric_idle``. In these runs the unit checkers
followed each unit's own reset and skipped the first clock edge.

The vote block assertions were run later. On the RTL before the vote hold,
``a_vote_blocks_ar`` fired in ``outvote_at_head`` in cycle 1728, the first
cycle that the test's own check reports, while ``program_copysum``,
``vote_chk_ar``, ``vote_main_ar`` and ``resync_selftest`` passed. With the
vote hold, 41 triple tests pass with no assertion firing: ``outvote_*``
(including ``outvote_at_head``), ``vote_*``, ``resync_*``,
``after_device_*``, ``program_copysum``, ``program_mmio`` and
``program_lock``. ``a_vote_halts`` held in all of them. These runs used
``dv/run_tests.sh`` with ``RDD_JOBS=1`` and no coverage. With the checker
in their builds, ``top/program_copysum`` and ``reduced3/program`` pass as
well, so the checker still compiles in the dual and the reduced triple
builds.
``a_vote_blocks_aw`` fired in none of these runs, before or after the vote
hold, so simulation has not shown that it can fail. A broken copy of the
proof harness does reach a new core write inside the block (below).

We also broke the RTL in scratch copies and ran one or two triple tests on
each, to see every new assertion fire. Where an older check fired first, we
changed the break until the new one was reached.

.. list-table::
   :header-rows: 1
   :widths: 46 20 34

   * - change
     - test
     - first assertion to fire
   * - the hold pipeline releases every request, and the issue is held back
       and flushed by nothing but the uncorrectable state and the discard
       (``rdd_stg_hold.v``, ``rdd_stg_issue.v``, ``rdd_stg.v``)
     - ``vote_main_ar``, ``vote_main_w``
     - ``a_vote_ar``, ``a_vote_w``
   * - the fabric master flips one bit of a special write's address word
       on its way into the AW queue (``rdd_stg_fabric.v``)
     - ``vote_chk_aw``
     - ``a_vote_aw``
   * - the issue is held back and flushed by nothing but the uncorrectable
       state and the discard
     - ``vote_chk_ar``
     - ``a_resync_no_request``
   * - the commit window takes one tag more (``rdd_vsb_entries.v``)
     - ``vote_main_sig``
     - ``a_verify_on_majority``
   * - a discard marks every entry verified instead of dropping the
       unverified ones, and keeps the tail (``rdd_vsb_entries.v``)
     - ``vote_main_sig``
     - ``a_release_on_majority``
   * - the halt wait of the triple build ends with the main core's
       acknowledge seen four cycles earlier instead of three (``rdd_rbk.v``)
     - ``vote_chk_ar``, ``vote_main_ar``
     - ``ast_resync_length`` (63 cycles), ``ast_triple_rollback_length``
       (57 cycles)
   * - busy falls in the resume cycle (``rdd_rbk.v``), with the hold
       pipeline releasing every request and the vote no longer holding back
       the issue
     - ``vote_chk_ar``, ``vote_main_ar``
     - ``ast_recovery_halts``

A resynchronization floor of 5 instead of 6, tried first for the length, is
already caught by ``ast_resync_discard_late`` in ``resync_selftest``, and a
release read that ignores the verified bit by ``a_tail_staged``. In
``vote_main_ar`` the rollback's flush comes one cycle after the hold
pipeline's release stage, so the first change of the table needs the flush
removed as well before a request without a majority can leave. With that
change ``vote_main_aw`` still passes (we did not trace why), so the AW check
was shown with the flipped address bit instead.

Checking that the triple proofs can fail
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We broke the RTL in scratch copies outside the repository, ran the proof that
should catch each change, and ran the same harness as a bounded check from
reset (``mode bmc``). Where the first assertion to fail in the bounded run was
an induction invariant, we also ran it with the invariants removed to see the
property itself fail. No copy is committed.

.. list-table::
   :header-rows: 1
   :widths: 40 18 42

   * - change
     - task
     - result
   * - the hold pipeline releases every request, ignoring
       ``cmp_main_out_q`` (``rdd_stg_hold.v``)
     - ``rdd_stg_vote``
     - The induction fails. A bounded run fails at step 14, when a watched
       write data word without a majority compare reaches the special
       write pair.
   * - a resynchronization start does not block the issue
       (``rdd_stg_issue.v``, ``mismatch_now``)
     - ``rdd_stg_vote``
     - The induction fails. A bounded run fails at step 15 on the
       resynchronization assertion, a read loaded into the AR register in
       the start cycle.
   * - a match pops the oldest pending interval whatever the vote
       (``rdd_ivl_track.v``, ``rdd_ivl_pop``)
     - ``rdd_vsb_vote``
     - The induction fails. A bounded run fails at step 10 on a commit
       window invariant, and at step 10 on the verify assertion without the
       invariants.
   * - a vote against the main core does not freeze ``rdd_ivl``
       (``rdd_ivl_track.v``, ``rdd_ivl_freeze_n``)
     - ``rdd_vsb_vote``
     - The induction fails, and a bounded run without the invariants fails
       at step 11. Interval 0 holds a store and loses its checkpoint to a
       close that finds the list full, its compare goes against the main
       core, and the match of interval 1 then commits both.
   * - the vote hold keeps only a write held from an earlier cycle off the
       port, not one that entered the AW queue in T+1 (``rdd_stg_fabric.v``,
       ``wr_hide``)
     - ``rdd_stg_vote``
     - A bounded run from reset did not finish step 15 in 10 minutes. A
       cover of a new core write inside the block, added to the scratch
       harness, is reached at step 18. The special write enters the AW
       queue in step 17 and shows in step 18, the T+2 of a signature vote.
   * - the resynchronization floor is 5 instead of 6 (``rdd_rbk.v``)
     - ``rdd_rbk_triple``
     - The induction fails. A bounded run fails at step 18 on the restore
       step invariant, and at step 28 on the length (17) without the
       invariants.
   * - busy falls in the resume cycle (``rdd_rbk.v``)
     - ``rdd_rbk_triple``
     - The induction fails. A bounded run fails at step 27 on the halt or
       busy assertion.
   * - the sequencer of commit d9179b7, which counts a halt acknowledge
       left over from the boot halt (``rdd_rbk.v``)
     - ``rdd_rbk_triple``, ``rdd_rbk``
     - Not run as a proof, because some invariants name registers that this
       sequencer lacks. Bounded runs of depth 30 without those invariants
       fail at step 4 (triple) and step 5 (dual) on a seen-acknowledge
       invariant, and without any invariant both fail at step 5 on the
       assertion that the cores are halted.

Signature compare equivalence
-----------------------------

In the dual build ``rdd_sig`` used to compare the held main signature with
the checker signature in its output cycle. It now registers that difference
one cycle earlier, as the checker accumulator forms its signature, and the
triple build's held main signature moved into the triple generate. Neither
change may be visible at the ports, so ``formal/sig_equiv.sh REV`` proves
``rtl/sig`` equal to ``rdd_sig`` as it stood at the git revision REV. It is
not part of ``make formal``, because it needs the earlier source from git.

The harness ``formal/rdd_sig_equiv.sv`` places the current unit and a copy of
the earlier one (module names with the suffix ``_ref``) on the same inputs and
asserts that every ``sig_cmp_*`` output is equal in every cycle. All inputs
are free: records, closes and tags, discard, self-test request and core, the
mask, and a reset that is asserted in the first cycle and free after it. No
neighbour assumption is made, so the result holds for every input sequence.
Both tasks use the full-size configuration (``rtl/include/full``). The dual
task also asserts the register correspondence, including that the registered
difference equals the old compare of the held pair whenever a compare is
valid.

The engine is ``abc scorr -C 100000; pdr``. ``scorr`` proves equivalent
registers and nodes by induction from the initial state and merges them,
which leaves every assertion constant, and ``pdr`` then closes the proof.
The result is unbounded. We tried ``smtbmc`` k-induction at depth 2 over the
same harness first. With yices the base case had not passed step 1 after 11
minutes. With bitwuzla the base case passed in 26 s, but the induction step
was still open when we stopped it after 6 minutes. The SMT solvers have to
match two copies of every CRC tree bit by bit, which ``scorr`` does by
merging them.

The solvers we tried do not relate the two-lane compare of ``rdd_sig_acc``,
which compares ``after0`` with ``A^-255 * (data1 ^ sig)``, to the signature
``A^255 * after0 ^ data1`` itself, because that takes Gaussian elimination
over 64 bits. The dual task therefore runs on a copy of ``rdd_sig_acc`` in
which the script rewrites that one compare as ``|(rdd_sig_after1 ^
reference)``, and ``formal/rdd_sig_inverse.sv`` checks the step in between.
It multiplies the advance matrix (bits [254:191] of ``crc_row``) with the
inverse rows (``crc_inverse_row``), both taken from ``rdd_sig_acc``'s own
functions, and requires the identity for all 64 rows. With
``A^255 * A^-255 = I`` the two compares agree for every value, so the copy
and the source have the same difference register in every state. The
triple task needs no rewrite, because its third accumulator has the same
inverse compare on both sides, and it runs on ``rtl/sig`` unchanged.

The script was run as ``formal/sig_equiv.sh main``, with a ``main`` whose
``rtl/sig`` is that of commit fec891e, so ``formal/sig_equiv.sh fec891e``
repeats it. It ran twice, the second time on the committed harness. The
times are wall-clock on the shared 8-core machine beside simulations and
layout runs, and the second run had more load beside it. The script allows
30 minutes a task.

.. list-table::
   :header-rows: 1
   :widths: 30 40 15 15

   * - step
     - result
     - first run
     - second run
   * - inverse check (Icarus)
     - ``A^255 * A^-255 = I`` for all 64 rows
     - under 1 s
     - under 1 s
   * - ``dual``
     - PASS, unbounded
     - 66 s
     - 99 s
   * - ``triple``
     - PASS, unbounded
     - 538 s
     - 889 s

Split mode added ``rbk_split_q`` to ``rdd_sig``. The harness tied it to 0,
so the proof showed that the unit with the mode held in lockstep equals
the source of fec891e. ``formal/sig_equiv.sh fec891e`` passed on that
harness, the inverse check in under 1 s, ``dual`` in 267 s and ``triple``
in 920 s, beside two layout runs and other simulations.

The dual build has since dropped the held main signature that the harness
read (``rdd_sig_main_sig_r4``), so the harness no longer elaborated. It now
holds the reference's main signature in a register of its own, and drives
``rbk_split_q`` of both copies from a free input. On this tree
``formal/sig_equiv.sh HEAD`` passed the inverse check, and its ``dual``
task ran into the 30-minute limit, beside two layouts, so the script
failed there. No pass of the current harness is on record.

To see that the flow can fail, we ran it on scratch copies outside the
repository. No copy is committed.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - change
     - result
   * - one wrong tap in ``INVERSE_TAPS`` (``rdd_sig_acc.v``)
     - the inverse check fails on all 64 rows
   * - the dual ``sig_cmp_mismatch`` is gated with ``rdd_sig_test_r4``
       instead of the registered difference (``rdd_sig.v``)
     - ``dual`` fails in 98 s, at step 5 on the mismatch and vote
       assertions
   * - the two-lane compare takes ``after0`` in place of ``after1``, in the
       copy that the dual task uses
     - not shown to fail. A counterexample needs the checker's lane-0
       signature to equal the main signature, and ``pdr`` had found none
       after 7 minutes. A bounded run with ``abc bmc3`` stopped at step 4
       after 10 minutes. The same break in the source (``after0`` against
       ``reference``) fails ``unit/sig`` in cycle 74.

A break in the signature data path shows up in the proof only at two equal
signatures, which a solver has to construct through the CRC trees. The
proof never passes such a break, but it cannot be relied on to report one
quickly, so the unit tests stay the first check of the data path.
