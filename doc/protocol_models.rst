Protocol models of the interval controller
==========================================

The interval, release, victimization and rollback protocol is checked in two
small Murphi models under ``model/``, run with rumur by ``make model`` (outside
CI). ``ivl_msg.m`` looks at the protocol as messages between ``rdd_ivl``,
``rdd_rcm``, ``rdd_vsb``, ``rdd_rpl`` and ``rdd_rbk``. ``ivl_cycle.m`` steps the
``rdd_ivl`` pipeline one clock at a time, with the slot and store state it
drives. Both run at the smallest size at which requests still collide: two
pending intervals, three checkpoint rows and three-bit tags. The message model
has a triple variant, ``ivl_triple``, for the votes and the resynchronization
of the triple build, and a split variant, ``ivl_split``, for split mode and
the switches between lockstep and split mode.

The decisions listed under `Decisions`_ were made while writing the models. The
RTL follows them and the unit testbench (``dv/unit/ivl``) checks them. The
split variant has decisions of its own, listed in its section.

Message model
-------------

Every unit is a receiver with one FIFO channel, so messages to one unit keep
their order but the units run in any interleaving. A message that the receiver
does not expect in its state is an error. The core retires plain records,
stores and boundary records. ``rdd_ivl`` may close after any record, and
``rdd_sig`` answers each close, in order, with a match or a mismatch.

.. list-table::
   :header-rows: 1
   :widths: 18 20 62

   * - message
     - path
     - meaning
   * - ``SNAP``
     - ivl to rcm
     - take a checkpoint into a row, with a flag set when the row is taken over
       from a release in the same close
   * - ``FREE``
     - ivl to rcm, rbk to rcm
     - clear a row (old target, victim, merged entry, discard)
   * - ``FREED``
     - rcm to ivl
     - the slots of a victim are back and the next victim may go
   * - ``CMP_OK``, ``CMP_BAD``
     - sig to ivl
     - compare of the oldest closed interval
   * - ``STORE``, ``LOG``
     - core to vsb and rpl
     - a buffered store of an interval, or a special request sent to the fabric
   * - ``COMMIT``
     - ivl to vsb and rpl
     - the target has moved to the end of this interval
   * - ``DISCARD``
     - rbk to vsb and rpl
     - drop everything after the target

It checks that a store leaves only after its interval matched and only once,
that no verified store is discarded, that the rows ``rdd_rcm`` holds are
exactly those ``rdd_ivl`` uses for the target and the pending intervals, that a
special request leaves only when its boundary is the target, and that no state
is stuck (rumur's ``stuck`` deadlock check).

The model has no slots, lanes or counts. Length and store closes are "a close
after any record", the pool is short whenever the model likes, and the settle
wait is replaced by the ``FREED`` reply. The store buffer holds one store and
the replay log one entry, and replay after a rollback is not modelled.
Mismatches come only while a target exists, so the uncorrectable path is left
out, as is self-test. Three bounds stand in for the fixed timing of the RTL: at
most three closes wait for their compare, at most one close follows a mismatch
before the halt, and no close is made while the open tag is ``TAGS`` - 2 or
more ahead of the last commit (the tag room of the RTL keeps the lead in the
same range). The release side is also assumed to keep up with commits (in the
RTL it acts in the cycle of the commit). The model has no instructions, so the
rule that keeps closes out of an instruction is checked only in the cycle
model.

Cycle model
-----------

One rule is one clock. In each cycle the model picks a record for each lane
(none, a register write, the first record of a two-record instruction, a store
to one of two granules, or a boundary record), a compare result for the
interval whose compare is due, and whether the core starts a read. It then does
what the RTL does in that cycle, in the same order, with the timing and sizes
listed under `Cycle model and RTL`_:

1. take the compare of the oldest pending interval (pop on a match of its tag,
   freeze on a mismatch),
2. decide the close position from the two lanes, or an unmarked close,
3. drop a checkpoint (a close that finds the list full, or a victim),
4. write the slots, buffer the stores and take the snapshot after lane 0 or
   lane 1,
5. push the new pending interval and move the tags.

The pool has five slots for one entry. The reference rows are kept as slot
maps and a slot is free when no row and no live map uses it, so ``rcm_short``
(fewer than three free) and the ready (at least two free) follow from the
slots. A read waits while a buffered store of its granule is unreleased. The
core retires nothing meanwhile, except that the last record of an instruction
that was open when the read started may still retire. A boundary record makes
the core wait for ``ivl_special_ok``. A mismatch halts the core one cycle later
and then discards back to the target.

Like ``rdd_ivl_close``, the model keeps the continued flag of the newest record
(lane 1 when it is valid, else lane 0) in ``mid_instr_q`` and makes no unmarked
close while it is set. A register write followed by the first record of an
instruction (W0, CONT) sets it, and both records of one instruction in one
cycle (CONT, W0) leave it clear. Retirement ready falls when fewer than two
slots are free or when the open tag leads the target tag by more than
``ROOM_SPAN``, and with no interval pending either reason makes the stall
close.

It checks that checkpoint rows are never shared and never freed while in use,
that a dropped checkpoint is only ever left alone at the head of the list, that
``ivl_special_ok`` implies no pending interval, that the open tag never wraps
onto the target tag and never leads it by more than ``LEAD_MAX`` (six, the
specification's 2^``RDD_TAG_W`` - 2 for three-bit tags), that no close falls
between the records of one instruction, that stores leave only after their
interval matched and that no verified store is discarded. For the
instruction check, a close taken while the core has retired only the first
record of an instruction sets ``split_close``, and an invariant requires it to
stay clear. The core tracks its open instruction itself, so the check does not
rely on ``mid_instr_q``. A liveness property asks that from every state the
store buffer can drain with no special request waiting, which covers the held
read (also while an instruction is open), the doorbell store before a wait for
interrupt and the slot stall.

Cycle model and RTL
~~~~~~~~~~~~~~~~~~~

The cycle model leaves out the values, device, atomic and exclusive records,
the replay log and self-test. Where it keeps a mechanism, it differs from the
RTL in these places:

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - item
     - RTL
     - cycle model
   * - compare of a close
     - decision in cycle d, compare in d+3
     - in d+1
   * - halt after a mismatch
     - three cycles
     - one cycle
   * - retirement ready and ``rcm_short``
     - registered in ``rdd_rcm``, ``rdd_vsb``, ``rdd_ivl`` and ``rdd_stg``
     - taken from the slots and tags of the same cycle
   * - tag room
     - lead of more than 2^``RDD_TAG_W`` - 7
     - lead of more than ``ROOM_SPAN`` (``TAGS`` - 4, four)
   * - store-buffer space
     - ``vsb_space_ok`` in the ready and in the stall close
     - a cycle's stores must fit in the free entries, and the stall close
       does not look at the buffer
   * - map and pool
     - 96 entries, 192 slots in each of two parity groups
     - one entry and five slots
   * - interval length and store watermark
     - ``cfg_ivl_len`` and 32
     - two and two
   * - idle close count and settle wait
     - ``cfg_idle_close`` and ``RDD_RCM_SETTLE``
     - one cycle each
   * - tags
     - ``RDD_TAG_W`` bits
     - three bits, rotated so that the target tag is always seven (states that
       differ only by a rotation merge)

The ready has no register stage in the model, so fewer closes follow its
fall and the tag room is three tags wider than in the RTL. Because a compare
comes in the cycle after its close, an interval stays pending longer only
behind a mismatch, and only there can the list fill, as in the full build.
The model therefore does not reach the merges of the reduced build in normal
operation, which is where the tag room acts in the RTL. Scratch copies with
extra invariants showed that the lead is at most two without a mismatch and
at most four behind one, so the tag room never acts in this model either. A
scratch copy with the tag room taken out reached the same 577,703 states with
no error.

The stall close is never made for its own reason in the cycle model. With no
interval pending, only the live map and the target row hold slots, so at
least three of the five are free. A scratch copy that flagged a close made
only for the stall reason reached the same 577,703 states without one. Like
the full build, the model has no stall close to hold back inside an
instruction, and the old close rule fails only through the held-read and idle
closes.

A scratch copy with the compare two cycles after the close had explored 3.7
million states after 8.5 minutes without finishing, well past the five-minute
limit, so the model keeps the one-cycle compare.

Triple message model
--------------------

The triple build's votes and resynchronization are checked in the message
model itself. ``model/Makefile`` copies ``ivl_msg.m`` with the constant
``TRIPLE`` set and runs the copy as ``ivl_triple``. With ``TRIPLE`` clear none
of the new rules fire and the new variables keep their start values, so the
dual model reaches the same 12,362,344 states as before.

In the triple variant ``rdd_sig`` sends each compare as a ``VOTE`` message
that carries the three-way outcome of the interval: equal, checker outvoted,
third core outvoted, main core outvoted or no majority. An output-vote rule
stands for ``rdd_cmp``. Once a target exists it can fire in any step before
the halt, with any outcome but equal. ``rdd_err`` is folded into the receive
of ``VOTE`` and into that rule, and classifies as the interface specification
does:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - outcome and state
     - action in the model
   * - a trailing core outvoted, no recovery running
     - resynchronization starts and masks that core. On a signature vote the
       interval matches first and the target moves
   * - main core outvoted or no majority, no recovery running
     - rollback, compares stop (the freeze of the dual model)
   * - a difference between the two voting cores during a resynchronization
     - compares stop, and the restore takes the target as it stands
   * - any outcome during a rollback or after that difference
     - after-effect, no action

While a core is masked, the two others are compared as a pair. An outcome
that names only the masked core counts as equal and any other as no
majority.

Records still retire after the start until the halt, with at most one close,
as behind a mismatch in the dual model. The halt step makes the
resynchronization close when the open interval holds a record and no close
when it is empty. The records carry no flags, so the halt step also chooses
whether the newest record was continued. If it was, no close is made and the
target ends wherever the remaining compares leave it. Compares go on while the
cores are halted, with the mask. The restore waits until every closed interval
has been compared, which stands for the later of S+D and E. It then discards
and restores as a rollback does and clears the mask.

The model takes an output vote and a signature compare of one cycle as two
events, in either order. With the compare taken first, every combination ends
with the target that the cycle table gives for the cycle, because the
signature vote alone decides whether the interval matches and the match is
applied before the classification. For example, the third core outvoted in
the W group and the checker outvoted on the signature of interval k give no
majority in one cycle, and the pair rolls back to k. In the model the compare
matches k and starts a resynchronization of the checker, and the output vote,
now a difference between the main and third cores, turns it into a rollback
to k. Counters and records are not modelled, so the two orders differ only in
what would be counted.

The triple variant checks these properties:

* No store is released from an interval that lay after the target when the
  main core lost a vote, on an output or a signature. The ghost that marks
  these intervals compares the three copies pairwise without the masked core,
  so it is written apart from the cycle table that the classification uses.
* The restore of a resynchronization that met no difference between the
  voting cores finds no interval pending. Without the continued flag its
  target is the newest close, with no record retired after it. This covers
  the resynchronization close and the case with no close.
* No interval that the restore of a resynchronization discards has matched,
  so the target is where the matches before a difference left it.
* A core is masked only while a resynchronization runs.
* The drain cannot deadlock. rumur's stuck check runs, and every step taken
  while the cores are halted must lower a weighted count of the compares and
  messages still outstanding (the dual model checks the same count). The
  drain therefore has no loop and always reaches the restore.
* A two-way compare in the triple variant is an error, like a ``VOTE`` in the
  dual model and every other message that a state does not expect.

It leaves out the following:

* Victims and boundary records, and with them special requests and the replay
  log. Scratch variants with victims (23.4 million states) or with boundary
  records (10.2 million states) ran for 17 and 11 minutes on two threads of
  the loaded machine. Without victims, intervals merge only when a close finds
  the list full, and a resynchronization never meets a dropped checkpoint
  alone at the head. The case with no close relies on the newest checkpoint
  being kept while the open interval is empty, which only the dual model
  checks.
* Uncorrectable outcomes: a vote with no target, a difference after the last
  halt acknowledge (the output-vote rule stops at the halt), escalation, the
  repeated-target rule and self-test.
* Counters, records and cycle counts. The halt is one step and stands for E.
* The triple build's longer compare path. The closes keep the dual model's
  bounds (three waiting for a compare, one after a vote event), where the
  triple build has up to four pending intervals and records from up to six
  main cycles between the last record of the outvoted interval and the halt.
  The resynchronization close is made outside these bounds, so up to four
  closes can wait for a compare.
* Outcomes that cannot change the result. A compare carries no difference
  while compares are stopped, and while a core is masked it does not offer
  main core outvoted or no majority, which would act like the other trailing
  core.
* Instructions. The continued flag is a choice at the halt, so the rule that
  no close falls inside an instruction stays with the cycle model.

The model found no counterexample against the specification, and needed no
new decision. To be sure that the checks can fail, we ran uncommitted scratch
copies, each with one change:

.. list-table::
   :header-rows: 1
   :widths: 40 45 15

   * - change
     - check that failed
     - states
   * - no resynchronization close
     - target short of the last retired record
     - 179
   * - restore without waiting for the drain
     - interval still pending after the drain
     - 680
   * - every outcome taken as equal while a core is masked
     - store released from an interval the main core lost
     - 3,188
   * - no majority starts a resynchronization
     - interval still pending after the drain
     - 2,366
   * - compares still applied after a difference between the voting cores
     - store released from an interval the main core lost
     - 1,526
   * - no compare while the cores are halted for a resynchronization
     - stuck state
     - 162

Further scratch copies, each with a failing assertion in one branch, showed
that the model reaches the continued-flag case, the case with no close, a
resynchronization close that merges, a match on which only the masked core
differs, a difference with the third core masked, a difference after the
continued-flag case, and a restore that discards pending intervals.

A liveness property (from every state a state with no recovery running) was
tried first. In a scratch run its proof took longer than the exploration
(290 s against 240 s on two threads), so the drain is checked with the count
of outstanding work instead.

Split message model
-------------------

Split mode and the two switches between the modes are checked in a third
variant of the message model. ``model/Makefile`` copies ``ivl_msg.m`` with the
constant ``SPLIT`` set and runs the copy as ``ivl_split``. With ``SPLIT`` clear
none of the new rules fire and the new variables keep their start values, so
the dual and triple variants reach the same states as before.

The pair leaves reset in lockstep. In split mode ``rdd_sig`` answers every
close with a match at the usual latency and never with a mismatch. The main
core keeps its intervals, checkpoints, victims, replay log and tagged half of
the store buffer. The checker core runs a program of its own, made of stores,
boundary records and its own special request, which is not logged. The buffer
is a ring of two entries in lockstep and two halves of one entry in split mode,
with the checker's half above the main core's. A pointer steps back to the
base of its region only from the region's last entry, so a pointer left outside
its region runs on into the other half. Every release goes to a fabric that
owes one write response for it. The fabric returns the responses of the two
cores in any order, and while the pair is halted in split mode it may hold
every write response until a halted core takes an invalidation.

A switch goes through these steps in the model:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - step
     - action in the model
   * - request
     - Software writes the request. It waits while a rollback runs, and it is
       dropped while the pair is uncorrectable, also when it was already
       waiting.
   * - halt
     - Both cores halt in one step and the pending intervals stay. On a switch
       back the checker's tail closes, its unsent special request is dropped
       and an outstanding one is abandoned. In split mode each core may halt
       with an invalidation in its FIFO.
   * - pending results
     - Every pending interval gets its compare, a forced match on a switch
       back. A mismatch freezes the compares as in a rollback, and the switch
       goes on from the target as it stands.
   * - restore
     - This waits for every pending result. The switch back also waits until
       the checker's outstanding request and the main core's outstanding
       special request have been answered or dropped. The discard drops the
       main core's unverified stores, and both cores are restored from the
       target.
   * - drain
     - The main core's verified stores and all stores of the checker are
       released and their write responses come back. Invalidations are
       accepted and dropped, and both FIFOs are emptied.
   * - mode change
     - The mode changes once the buffer is empty, every write response is in,
       no checker request is outstanding and both FIFOs are empty. Both
       queues restart from their bases and the cores resume. The main core
       starts at the target, and after a switch to split the checker starts
       with nothing buffered or outstanding.

After every restore, of a rollback or a switch, a main core whose target is a
boundary first issues that boundary's special request again. The log holds an
entry from the moment the request goes out and answers a request that finds
its own entry once the response is in, in either mode.

An uncorrectable event (escalation, a double-bit error or a missing
acknowledge) is one rule. It keeps the mode, the request register and what the
fabric still owes, and clears everything else, because nothing is released or
switched after it. The fabric then drains, and the pair is reset once the port
is idle. A rule that is enabled in every state would hide every stuck state,
so a switch and an uncorrectable event start only where the ``busy`` function
shows that some other rule is enabled too. A first version allowed both
everywhere, and a scratch copy without the drop of invalidations then passed.

The split variant checks these properties:

* No store of either core overwrites a live entry, is released twice or out of
  its core's program order, or is still in the buffer at a mode change. The
  order comes from a ghost sequence number in each entry, counted from the
  oldest store of the same core, which is found by content and not by pointer.
* A main store is marked verified only when its interval has matched, and it
  is released only once marked. No pending result crosses a mode change, so a
  store retired in lockstep is verified only by a real compare.
* A logged request reaches the fabric once. A ghost records that the request
  just after the target has gone out, and the target's next move clears it.
* The main core's special request goes out only while its boundary is the
  target, in both modes.
* The restore of a switch back finds no interval pending, and its target is
  the main core's last close unless a victim dropped that close's checkpoint.
* No response to a checker request arrives in lockstep.
* No switch runs and the mode never changes while the pair is uncorrectable.
* Nothing gets stuck (rumur's stuck check), including the drain while the
  fabric holds a write response.

Decisions of the split variant
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The split-mode plan leaves these points open, and the model takes them as
follows. They are not yet in the RTL.

* The target of a switch back is the newest close that still holds its
  checkpoint. That is the main core's last close, unless a victim dropped its
  checkpoint while the open interval held records. The forced match of that
  close then pops it without moving the target. Nothing after the target has
  been released, so the older target is safe, and the main core re-executes
  the merged intervals in lockstep.
* The switch back waits for every pending forced match before its restore, as
  the switch to split waits for its real compares. Without the wait its target
  falls short of the last close.
* The mode change waits until both invalidation FIFOs are empty. In the first
  version it did not, and the model changed to lockstep with an invalidation
  still in the checker's own FIFO. Lockstep feeds the checker from the main
  core's bundle, so that entry has no place to go.
* After uncorrectable the block accepts and drops the invalidations of both
  halted cores, as during a switch. Otherwise a write response that the
  fabric holds until a halted core takes an invalidation keeps the port busy,
  and ``fabric_idle`` never rises.
* A main store keeps its verified mark until it is released, even after a
  later close reuses its tag, because a release can wait behind the fabric
  for longer than the tags last. ``rdd_vsb`` already keeps a verified bit in
  every entry, so nothing changes there.
* The checker's tail closes when it is the only entry of its half, at every
  boundary record and at the halt.
* The checker's special request waits until its half is empty and every write
  response of the checker is in. At a halt an unsent one is dropped, and the
  response of an outstanding one is dropped when it comes.
* A request made while a rollback runs starts its switch when the rollback
  ends. If the pair becomes uncorrectable first, the request is dropped.

The switch back's wait for the main core's own outstanding special request is
not needed by any property of the model, because the log answers the request
only once the response is in. A scratch copy without that wait passed. The
model keeps the wait as the plan gives it.

What the split variant leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The rows of ``rdd_rcm``, the ``FREED`` wait after a victim and the channel to
  ``rdd_vsb`` and ``rdd_rpl``, all of which the dual variant checks. Stores
  land in the buffer as they retire, a commit marks its entries when the match
  is taken, and the discard is made at the restore. Release stays a separate
  step, so verified stores can wait at the head.
* A larger buffer. In a scratch copy without victims and without split mode,
  a ring of four entries passed 21 million states in five minutes without
  finishing, against 459,429 states with two entries. With halves of one
  entry, the order within a half in split mode is checked only across the
  switches.
* Invalidations while the cores run, because a running core takes them and
  they only delay, and invalidations that name both cores. In lockstep the
  fabric never holds a write response of the pair. The fabric owes at most one
  write response per core.
* Invalidations taken by a halted core. The core contract of the interface
  specification (rule 8) says that a halted core keeps accepting them, and the
  model does not rely on it.
* Plain core reads, lines, granules and data. The read rules of the fabric
  port and the wait of a special request for the older write responses are
  not checked, and a scratch copy without that wait passed.
* Cycles. The stagger, the acknowledges (the halt is one step), the fixed
  length of a switch and the timing of the pending results are not modelled.
  Every pending result of a switch is recoverable in the model, whatever it
  meets.
* Self-test, the split enable and the lock, a request without a target or
  during a switch, the registers, counters and interrupt of split mode and
  the not-in-lockstep output. Reset comes only after uncorrectable.
* An uncorrectable event in a state where no other rule is enabled.

To be sure that the checks can fail, we ran uncommitted scratch copies, each
with one change:

.. list-table::
   :header-rows: 1
   :widths: 40 45 15

   * - change
     - check that failed
     - states
   * - mode change without the drain, and no check at the mode change
     - store overwrites a live entry
     - 928
   * - queues not restarted from their bases
     - store overwrites a live entry
     - 3,521
   * - no drop of invalidations during a switch, FIFOs kept across the mode
       change
     - stuck state: the fabric holds the checker's write response for the
       halted main core, whose FIFO is full
     - 8,347
   * - no drop of invalidations after uncorrectable
     - stuck state
     - 13,859
   * - the checker's tail closes only at boundary records
     - stuck state
     - 2,683
   * - switch back without waiting for the pending results
     - target short of the last close
     - 1,491
   * - switch back without waiting for the checker's request
     - checker response in lockstep
     - 8,368
   * - the log emptied by a switch
     - logged request reaches the fabric twice
     - 613
   * - a request starts a switch while uncorrectable
     - switch while uncorrectable
     - 10
   * - a commit marks entries up to the open interval
     - store verified before its interval matched
     - 68
   * - the discard also drops verified entries
     - verified store discarded
     - 191
   * - target check without the victim case
     - target short of the last close
     - 21,363

Further scratch copies, each with an error in one branch, showed that the
model reaches a mismatch during the halt of a switch to split followed by its
mode change, a logged request answered from the log after each switch, a
checker response dropped at a switch back, a write response held on a full
FIFO during a switch back, a switch back after a victim, verified main stores
and checker stores draining during a switch, a waiting request dropped at
uncorrectable, a main queue away from its base at a mode change, a rollback
in the first interval after a switch back, and a switch that starts at the
end of a rollback. Each scratch copy was generated with ``rumur --threads 1``.

Decisions
---------

These hold in the RTL and are checked by the unit testbench.

* Compares are taken in the cycle they arrive. The target, commit and free
  registers change at the end of that cycle, so a compare in the next cycle is
  classified against the new target. The mismatch flag gates only the pop.
* The pending list never holds more than ``RDD_PENDING`` entries. A dropped
  checkpoint merges its interval into the next entry, which keeps its own tag
  and checkpoint. Compares of the merged older tags are only recorded, and the
  entry pops on a match of its own tag. A dropped checkpoint with no younger
  entry stays alone at the head and the next close absorbs it.
* With the fixed compare latency (decision in cycle d, compare in d+3) at most
  three intervals wait for a compare, so the full build only merges on a full
  list behind a mismatch. The reduced build merges in normal operation.
* A snapshot takes the lowest row used neither by the target nor by a pending
  interval. When there is none, it takes the row released in the same cycle
  (the old target on a match, the oldest pending row on a merge). That row is
  not sent on ``ivl_free_mask``, so ``rdd_rcm`` and ``rdd_cps`` must treat a
  snapshot as a whole-row write.
* A match wins over a victim. No checkpoint is victimized in a cycle with a pop
  or a close.
* The victim is the oldest pending checkpoint, except that the newest one is
  never dropped while the open interval is empty. Dropping it would free no
  slot (the live map equals it), and it is the boundary of a waiting special
  request or the checkpoint of a slot-stall close that must reach the target.
* After any row is freed (target move, drop or discard) the next victim waits
  ``RDD_RCM_SETTLE`` cycles.
* No checkpoint is victimized while the main core is halted, or from T+3 of a
  mismatch that starts a rollback or is uncorrectable. Both models still allow
  victims behind a mismatch until the discard, so there they check more
  behaviours than the RTL has.
* Victims stop while the open tag is more than 2^``RDD_TAG_W`` - 10 (at least
  two) ahead of the target tag. A mismatch with the intervals behind it and the
  closes before the halt takes up to seven tags, and a victim lets the target
  stand still while tags move on.
* Retirement ready falls while the open tag leads the target tag by more than
  2^``RDD_TAG_W`` - 7 (9 with four-bit tags), and that fall makes the stall
  close like a slot or store-buffer stall. Drops by a full list have no span
  limit, so without it a run of fences in the reduced build would wrap the
  tags. Records already past the port can still close intervals after the
  fall, and one unmarked close can follow them, which takes the lead up to
  2^``RDD_TAG_W`` - 2 and no further.
* Unmarked closes are not made during a freeze, ``err_freeze``,
  ``stc_st_active``, a discard or while the main core is halted, and need at
  least one record after the newest existing checkpoint. A close empties that
  part, so a condition that stays true does not close again. The idle close is
  made in the cycle in which the run of cycles without a record reaches
  ``cfg_idle_close``, that cycle included.
* No unmarked close is made while the newest record on the main port carries
  the continued flag (``rdd_ivl_mid_instr_q``), because a checkpoint between
  the records of one instruction would resume the core after an instruction
  that was only partly restored. The close waits for the last record.
* Records retired before the halt still close intervals during the freeze, and
  ``rdd_vsb`` and ``rdd_rpl`` take their stores and requests. The discard comes
  after they have landed. Nothing closes in the discard cycle.
* Out of reset the open tag is 0 and ``ivl_target_tag`` is all ones, so the
  open tag is always the target tag plus the intervals since.

Counterexamples
---------------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - trace
     - decision
     - unit test case
   * - message model: a store retired before the halt reaches ``rdd_vsb``
       after the halt and was rejected
     - records before the halt still count
     - close in the mismatch cycle
   * - message model: a snapshot reused a row whose ``FREE`` was still on its
       way, and the row check fired
     - row operations keep their order, a row taken over is not freed
     - random streams (snapshot index and free mask every cycle)
   * - message model: closes ran ahead of compares and the list overflowed
     - merge into the next entry on a full list
     - merge of a full list
   * - message model: the target stood still while victims merged matched
       intervals, the tags wrapped and a store was released before its
       interval matched
     - victims stop near the end of the tag space
     - victims stop before the tags wrap
   * - message model without the newest-checkpoint rule: a boundary checkpoint
       was dropped while its special request waited, and nothing could move
     - never drop the newest checkpoint while the open interval is empty
     - boundary checkpoint kept while short, stall checkpoint kept while short
   * - cycle model with the old unmarked-close rule: a store and the first
       record of a two-record instruction retired together, and after one
       cycle without records the idle close fell between the two records
     - no unmarked close while the newest record carries the continued flag
     - ``unit/ivl_split``, idle stretch after a buffered store

The first four traces came up while the models were written. The fifth came
from the message model with the rule taken out. The cycle model passes without
that rule, because its pool cannot go short on a checkpoint that equals the
live map, and it also passes without the victim span rule, because its halt
comes one cycle after a mismatch. The same-cycle match and victim of the cycle
model is a decision rather than a trace, and its unit test case is "match wins
over a victim of the same checkpoint".

The sixth trace shows that the instruction check can fail. We put the old
close rule back (the unmarked close without ``!mid_instr_q``) in a scratch copy
of ``ivl_cycle.m`` outside the repository and generated it with
``rumur --threads 1`` so that the search finds the shortest trace. rumur
reported ``invariant "close between the records of one instruction" failed``
after 975 states, with the three-cycle trace in the table. With the idle and
stall conditions also taken out of that copy, the held-read close fails the
same way after 969 states: the store and the first record retire together,
the core starts a read of the store's granule, and the held-read close falls
in the next cycle. That trace needs a read to start while an instruction is
open, which the model allows since the continued-flag rule came in.

Results
-------

Figures from one ``make model`` run on the current models, on the shared
eight-core machine with a load average between 16 and 20 from other jobs.
Each run time is the checker's own figure. The whole target took 6 min 42 s,
and the rest of it went to generating and compiling the C.

.. list-table::
   :header-rows: 1

   * - model
     - states
     - rules fired
     - run time (8 threads)
     - result
   * - ``ivl_msg.m``
     - 12,362,344
     - 38,224,787
     - 145 s
     - no error, no stuck state
   * - ``ivl_triple`` (``ivl_msg.m`` with ``TRIPLE``)
     - 3,044,325
     - 10,199,776
     - 47 s
     - no error, no stuck state
   * - ``ivl_split`` (``ivl_msg.m`` with ``SPLIT``)
     - 3,389,301
     - 17,262,791
     - 49 s
     - no error, no stuck state
   * - ``ivl_cycle.m``
     - 577,703
     - 1,614,185
     - 115 s, with the liveness proof
     - no error, liveness holds

Each model must finish within the 300 s that ``model/Makefile`` allows, and
the run times depend mostly on machine load. With a load average between 7.6
and 9.5, ``ivl_msg.m``, ``ivl_triple`` and ``ivl_cycle.m`` took 64 s, 15 s and
78 s (about 50 s of it the liveness proof), and with a load average between 26
and 45 they took 177 s, 61 s and 181 s. An earlier run of ``ivl_split`` took
68 s with a load average near 22. The tag-room change of the RTL changed only
a comment in ``ivl_cycle.m``, because the model keeps its own ``ROOM_SPAN``,
and that model alone then took 204 s with a load average near 11. Earlier runs took 20 s to 85 s for ``ivl_msg.m`` and 100 s to 251 s for
the previous ``ivl_cycle.m`` (0.53 million states), so both models have little
margin on a heavily loaded machine. In a scratch run, the continued-flag rules
and the tag room alone gave 543,859 states, and letting a read start while an
instruction is open added the rest.

The unit test ``unit/ivl`` runs the full build.
