Protocol models of the interval controller
==========================================

The interval, release, victimization and rollback protocol is checked in two
small Murphi models under ``model/``, run with rumur by ``make model`` (outside
CI). ``ivl_msg.m`` looks at the protocol as messages between ``rdd_ivl``,
``rdd_rcm``, ``rdd_vsb``, ``rdd_rpl`` and ``rdd_rbk``. ``ivl_cycle.m`` steps the
``rdd_ivl`` pipeline one clock at a time, with the slot and store state it
drives. Both run at the smallest size at which requests still collide: two
pending intervals, three checkpoint rows and three-bit tags.

The decisions listed under `Decisions`_ were made while writing the models. The
RTL follows them and the unit testbench (``dv/unit/ivl``) checks them.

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
     - lead of more than 2^``RDD_TAG_W`` - 6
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
fall and the tag room is two tags wider than in the RTL. Because a compare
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
  2^``RDD_TAG_W`` - 6 (10 with four-bit tags), and that fall makes the stall
  close like a slot or store-buffer stall. Drops by a full list have no span
  limit, so without it a run of fences in the reduced build would wrap the
  tags. Records already past the port can still close intervals after the
  fall, which takes the lead up to 2^``RDD_TAG_W`` - 2 and no further.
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

Figures from one ``make model`` run on the current models, on a machine
whose other jobs kept the load average near 15 on eight cores.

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
     - 60 s
     - no error, no stuck state
   * - ``ivl_cycle.m``
     - 577,703
     - 1,614,185
     - 113 s, most of it the liveness proof
     - no error, liveness holds

Each model must finish within the 300 s that ``model/Makefile`` allows. Earlier
runs took 20 s to 85 s for ``ivl_msg.m`` and 100 s to 251 s for the previous
``ivl_cycle.m`` (0.53 million states), depending on machine load, so the cycle
model has little margin on a loaded machine. In a scratch run, the
continued-flag rules and the tag room alone gave 543,859 states, and letting a
read start while an instruction is open added the rest.

The unit test ``unit/ivl`` runs the full build.
