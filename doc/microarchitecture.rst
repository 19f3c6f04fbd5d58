Redondo-DCLS microarchitecture
==============================

This document describes how the units of Redondo-DCLS fit together inside
``rdd_top``. What is seen at the ports is specified in ``interface.rst``. The
connection list in ``rtl/top/rdd_top.v`` is the authority for names and widths.
All sizes, field positions and codes come from ``rtl/include/rdd_defs.vh``,
which includes the build's ``rdd_cfg.vh`` (``rtl/include/full`` or
``rtl/include/reduced``).

Conventions
-----------

Cycle ``t`` is the cycle in which a main-core record is on the retirement port
with ``main_ret_ready`` high. Stage suffixes count from there: ``_r1`` is
``t+1``, ``_r2`` is ``t+2`` and so on. A signal ending in ``_q`` is a register
output that is not tied to a retirement stage. Events are single-cycle pulses.
Every crossing between units is registered on the source side unless the table
says "comb", in which case the receiver must register before doing more than a
little logic.

Modules use non-ANSI port lists so that port widths can use the localparams of
``rdd_defs.vh``, which is included inside each module body.

Retirement path
---------------

``rdd_stg`` registers both retirement ports every cycle into
``stg_main_rec_r1`` and ``stg_chk_rec_r1``. Each lane is one ``RDD_REC_W`` word
laid out by the ``RDD_REC_*`` positions, lane 0 in the low half. The valid bit
of a lane is already qualified by the retirement ready that was driven to that
core in cycle ``t``.

``rdd_ivl`` decodes the ``_r1`` records combinationally, decides the close
position and slot needs, and registers them as ``_r2`` outputs. ``rdd_rcm``
hands out slots from its queue heads in ``r2``. ``rdd_cps`` writes the live map
and the pool holding registers in ``r2`` and reports the replaced slots in
``r3``, when ``rdd_rcm`` moves the new slots from the allocation row into the
live row and clears the replaced ones. ``rdd_vsb`` and ``rdd_rpl`` take their
records from ``stg_main_rec_r1`` and the tags from ``ivl_lane_tag_r2``.

The checker's records go only to ``rdd_sig``. The main accumulator takes its
data terms from ``stg_main_rec_r1`` and folds them in ``r2`` with
``ivl_close_r2``. The checker's record of the same
retirement is on the checker port in ``t+2`` (called T in the timing targets),
is in ``stg_chk_rec_r1`` in ``T+1``, and is folded in ``T+1`` with the close
decision delayed by one more register. The main signature is already a
register in ``T+1``, so the checker accumulator compares its own signature with
it as it forms and registers the difference beside the signature. The compare
therefore leaves ``rdd_sig`` in ``T+2`` as that register gated with
``sig_cmp_valid``, ``rdd_err`` registers the result, ``err_rollback_start`` is
high in ``T+3`` and the main core's halt rises in ``T+4``.

Signature accumulators
----------------------

Each accumulator (``rdd_sig_acc``) is a set of XOR trees, one per signature
bit, each over one row of the CRC matrix. A record bit with j bits after it
adds column j of the matrix, and state bit k has exactly the effect of record
bit 191+k. We use that in lane 0: the state is XORed onto the top 64 bits of
the lane-0 record, and one tree per bit covers record and state together, so
lane 0 needs no state-advance matrix. Lane 1 keeps its own data term and the
advance of the lane-0 result, because that data term is shared with the
lane-1 restart after a lane-0 close. Per signature bit there are a 255-column
tree for each lane and one 64-column tree for the advance.

The main records are in the port register one cycle before their close
decision, so the main accumulator computes its terms there (the lane-0 term
of bits [190:0], the raw top 64 bits of lane 0 and the lane-1 term) and
registers those 194 bits in ``r2`` instead of both records. The checker's and
the third core's accumulators have no such spare cycle and fold their records
in the cycle they leave the port register.

The trees are written as one reduction per row. Synthesis already merges the
pair and quad terms that rows have in common, so sharing them by hand gains
nothing.

An accumulator can also compare the signature it is forming with one or two
held signatures (``COMPARES``) and register the differences beside it. The
checker's accumulator does this with the main signature in the dual build, and
the third core's with the main and checker signatures in the triple build. A
two-lane close makes the signature ``A^255 * after0 ^ data1``, where ``after0``
is the lane-0 result, ``data1`` the lane-1 term and ``A^255`` the advance by one
record. Comparing that value directly would put the compare behind the advance
tree, the deepest path of the cycle. For that case we compare ``after0`` with
``A^-255 * (data1 ^ sig)`` instead, with ``sig`` the held signature, which
moves the advance to the data side in parallel with lane 0, so the compare adds
only its own XOR and OR trees to the lane-0 path. The inverse matrix costs
more gates than a compare behind the advance would. We have no current
measurement of either figure.

Match first
-----------

A match and a mismatch can be classified in the same cycle, and the rollback
then restores the target that the match made. ``rdd_err`` must classify
against that target (the no-target and repeated-target rules and the record's
tag), but the match is only known in T+2 from ``sig_cmp_*``. So that no path
enters ``rdd_ivl`` and leaves it in the same cycle, ``rdd_ivl`` gives
``rdd_err`` two registered targets: the target as it stands
(``ivl_target_recoverable``, ``ivl_target_tag``, ``ivl_target_id``) and the
one a match of its oldest pending interval would make (``ivl_head_*``).
``rdd_err`` decides the match itself, under the same terms as ``rdd_ivl``: a
valid compare that is neither a mismatch nor a self-test compare, carries the
head's tag, and comes while ``ivl_head_valid`` is high, ``rbk_discard`` is
low, no self-test runs, and ``err_freeze`` is low or ``ivl_discarded`` is
set. It then picks the head's target or the standing one. The assertion
``a_match_agrees`` in ``rdd_top_chk`` checks in every top-level test that
the two units take the same matches.

The head's completeness bit is a register copy of ``cps_ckpt_complete``. A
checkpoint's bit settles two cycles after its close counts, and the compare of
that interval comes three cycles after, so the copy is current whenever a match
can use it (``a_head_complete_at_match``).

Resynchronization in the triple build
-------------------------------------

In the triple build ``rdd_err`` combines the cycle's output vote
(``cmp_vote_q``, ``cmp_vote_core_q``) with the signature vote
(``sig_cmp_vote``, ``sig_cmp_vote_core``) as one more group. Equal outcomes
drop out, two outcomes that name the same trailing core, or both the main
core, stay, and anything else is no majority. A trailing core outvoted alone,
with a recoverable target and no recovery running, starts a
resynchronization instead of a rollback. The match-first rule applies as in
the dual build, so a match with a trailing core outvoted first moves the
target and then starts the resynchronization.

The three units take these steps, counted from the start S = T+3:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - cycle
     - event
   * - T+2
     - ``rdd_err`` classifies the outvote. The fault status, the record (core
       in bits 25:24) and the counters follow as for a rollback.
   * - S
     - ``err_resync_start`` with ``err_resync_core``. ``err_mask_valid``
       and ``err_vote_mask_valid`` rise. ``rdd_rbk`` raises ``rbk_halt_req`` in this cycle, so
       ``main_halt`` is high and retirement ready low in S+1. ``rdd_ivl``
       makes no held-read, idle or stall close decided in S.
   * - S+1
     - ``rdd_ivl`` takes the newest main record, including the one in
       ``stg_main_rec_r1`` now. If it carries the continued flag,
       ``ivl_resync_rollback`` pulses in S+2. ``CNT_RESYNC`` changes.
   * - S+2
     - the resynchronization close: ``rdd_ivl`` makes an empty close while
       ``main_halt`` is high, when a record retired since the last close and
       the newest one is not continued. ``ivl_close_r2`` shows it in S+3.
   * - S+3
     - ``rdd_err`` registers the fallback count, so ``CNT_ROLLBACK`` changes in
       S+4.
   * - S+6
     - the close is compared. ``rdd_rbk`` ends its halt wait no earlier.
   * - E
     - the halt wait ends: the third core's acknowledge seen, the checker's one
       cycle and the main core's three cycles before. ``rbk_window`` falls
       after E.
   * - F
     - the later of S+6 and E. ``rbk_discard`` in F+1, then the rollback's
       schedule, so ``rbk_resume`` is in F+55 and ``main_resume`` in F+56.
   * - F+56
     - ``err_vote_mask_valid`` falls, one cycle after ``rbk_resume``.
   * - F+57
     - ``err_mask_valid`` falls, one cycle after ``main_resume``.

During the sequence, ``rdd_err`` takes the first vote event (which is always
no majority, because only two cores vote) as a recoverable mismatch that
turns the sequence into a rollback, if it is an output event up to E or a
signature event up to S+6. It raises ``err_freeze`` from the next cycle, so
``rdd_ivl`` applies no further compare until the discard, and ``rdd_rbk``
keeps its schedule. The continued-record fallback needs nothing from
``rdd_rbk`` either: no close is made, and the discard in F+1 drops the open
interval as in any rollback.

Close encoding
--------------

``ivl_close_r2`` is one of ``RDD_CLOSE_NONE``, ``RDD_CLOSE_L0`` (close after
lane 0; lane 1, if valid, opens the next interval), ``RDD_CLOSE_L1`` (close
after lane 1, both lanes in the closing interval) and ``RDD_CLOSE_EMPTY`` (an
unmarked close in a cycle with no record). A close after the last valid record
is ``RDD_CLOSE_L1`` when lane 1 is valid and ``RDD_CLOSE_L0`` otherwise. Every
close takes a snapshot into checkpoint map and row ``ivl_close_ckpt_r2``.

An empty close is made only after the last record of an instruction.
``rdd_ivl_close`` keeps the continued flag of the newest record on the main
port in a register that ``rbk_discard`` clears, and holds ``RDD_CLOSE_EMPTY``
back while it is set. For example, when a slot stall begins between the
records of a trap, the stall close is made in the first cycle without a record
after the trap's last record, provided the stall still holds then.

Tag room
--------

Interval tags are ``RDD_TAG_W`` bits wide, so the open interval must stay
less than 2^RDD_TAG_W intervals ahead of the target, or one tag would name two
live intervals in the pending list and the store buffer. ``rdd_ivl_track``
compares the lead (``rdd_ivl_span``, the open tag less the target's) with
``ROOM_SPAN`` every cycle and registers the result as ``ivl_tag_room``.
``rdd_stg`` folds it into the registered retirement ready, so the ready at the
port follows the lead of three cycles earlier.

The threshold has to leave room for the closes that come after the decision.
When the ready falls, three cycles of records are already past the port, and
each cycle can close an interval. After them one unmarked close can still
come, because the last of those records may have opened a new interval: a
held-read, idle or stall close, or in the triple build the resynchronization
close, takes it. A second one would need another record, and none retires
while the ready is low. The merged records of a dropped head cannot supply
one either, because a victim needs a lead of 6 or less. So ``ROOM_SPAN`` is
2^RDD_TAG_W - 7 (9), and the lead stops at 9 + 3 + 1 = 14. With the earlier
threshold of 10 the reduced build reached 15. A run of MMIO writes (a
boundary record and its device store every cycle) followed by a wait with
``IDLE_CLOSE`` at 1 shows it, and the doorbell runs of ``unit/ivl_vsb_reduced``
reproduce it.

We moved the threshold rather than make the unmarked closes wait for room.
A held close would have to be checked against everything that waits for it.
The held read and the doorbell need their close to release their stores, and
the resynchronization close must count in S+2 so that its compare falls in
S+6 of the fixed schedule. With the threshold moved, tag room holds back
nothing but the ready, and no close ever waits for it.

The stall cannot last. While the lead is above 9 the newest pending interval
keeps its checkpoint, because every close takes one, a drop by a full list
only removes the oldest, and a victim needs a lead of 6 or less. Its compare
comes a fixed three cycles after its close (four in the triple build), and a
match moves the target to it, so the lead falls back to a few intervals. A
mismatch instead freezes the compares. The rollback then holds the ready low
anyway, its discard sets the lead to one before the resume, and an
uncorrectable pair retires nothing more. A requested self-test stops the
compares only after every pending interval has been compared, so no compare
is lost. Some interval is always pending while the lead is above 9, so the
stall close is never needed to end a tag-room stall.

The full dual build compares three cycles after each close and victimizes
only at a lead of 6 or less. Behind a victim the target stands still until
the next interval matches, and at most three more closes count before that,
so the lead stays at 9 or below without a mismatch. Its ready is low from
T+4 of a mismatch for the halt, and in T+3 it still follows the lead of T.
The threshold change therefore leaves the full dual build's ready as it was,
although 9 is now also the largest lead that keeps the ready high, so the
argument has no margin left. It is a written argument and not a proof. The
full triple build compares one cycle later, so behind such a victim it can
reach a lead of 10, and the ready then falls for one cycle.

Free-slot supply
----------------

``rdd_rcm_matrix`` changes its rows in ``r3`` (new and replaced slots and
snapshots), on ``ivl_free_valid`` and on ``rbk_restore_live``. The free
vector, the counts and the prefetch queues follow a row change registered in
cycle c like this:

.. list-table::
   :header-rows: 1
   :widths: 8 38 54

   * - cycle
     - registers
     - contents
   * - c+1
     - ``free_q``, ``rdd_rcm_free_part_q``, ``rdd_rcm_unref_part_q``
     - free vector (column OR of every row, the allocation row included), and
       the free and the unreferenced slots of every run of 16 columns (of the
       whole bank in the reduced build)
   * - c+2
     - ``bank_free_q``, ``bank_unref_q``, ``rdd_rcm_cand_row_q``
     - bank counts, each the sum of six partial counts, and each bank's lowest
       free row that is neither in the allocation row nor being pushed
   * - c+3
     - ``short_q`` (``rcm_short``), ``rdd_rcm_prefer_hi_q``, queue entries
     - unreferenced count of each group compared with ``cfg_reserve`` plus 16,
       the emptier bank of each group for a lone record, and the pushed row at
       the queue tail

A free pulse in cycle f therefore changes the rows in f+1 and ``rcm_short`` in
f+4, which is ``RDD_RCM_SETTLE``. The slots are counted in runs of 16 beside
the column OR because one 96-input count per bank between two registers was
the slowest path of ``rdd_rcm`` after global routing. Splitting the count this
way adds no cycle.

The slot choice in ``r2`` takes each lane's parity group from the record
parity that ``rdd_rcm`` registers from ``stg_main_rec_r1``, not from
``ivl_entry_r2``. ``rdd_rcm_pick`` makes the choice for a pair and for a lone
record from the queue state alone, and the other lane's ``ivl_alloc_r2`` only
selects between them at the end. We do this to keep the path from
``rdd_ivl``'s register to ``rcm_slot_r2`` within the port budgets when
``rdd_rcm`` is laid out alone. The bound checker still compares each slot's
group with ``ivl_entry_r2``.

Core requests and the fabric master
-----------------------------------

Inside ``rdd_stg``, compared core requests leave the hold pipeline at stage 4
and enter ``rdd_stg_issue``. Reads wait in a four-entry queue and then in the
read slot, where their line is looked up in the store buffer. The write pair
(AW and W) of an atomic or exclusive store waits in its own registers. A
device read, atomic or exclusive store is handled by the special engine
(idle, ask, answer, send, wait), which asks the replay log first and sends
the request only when the log did not answer it.

The lookup is answered from registers, so no path runs from ``rdd_stg``
through the buffer's comparators and back within one cycle. In each cycle
``rdd_stg`` sends the line the slot holds (``stg_lookup_line``) and the
line of the queue's head (``stg_lookup_next_line``), which the slot loads
when it takes the next read. ``rdd_vsb`` compares both with its entries and
its second record stage as they will stand in the next cycle, and registers
the two answers (``vsb_lookup_keep_hit``, ``vsb_lookup_next_hit``). In that
next cycle ``rdd_stg_lookup`` picks the answer for the line the slot took,
by a flop of the load, and adds the buffered stores of the record register,
which the buffer only receives in that cycle. The hit is the one the
comparators would give on the buffer's state of that cycle, so the head
read is held in the same cycles as before, and the bound checker of
``rdd_top`` compares the two in every top-level test (``a_lookup_now``).
Every entry has two comparators, one for each line. The checker's slot in
split mode works the same way (``stg_chk_lookup_*``, ``vsb_chk_lookup_*``).

The engine asks the log whatever its fill, because a replayed request is
answered from the entry it already has. ``rpl_full`` holds back only the
send state, where a request that the log did not answer waits for a free
entry. While it waits, ``core_aw_want`` stays low, so released stores keep
leaving. Note that a wait for room before the ask would never end for a
replayed request, because an entry is freed only after its request has been
replayed and retired.

``rdd_stg_issue`` hands requests to the fabric master ``rdd_stg_fabric``
through ``core_ar_valid`` / ``core_ar_ready`` and ``core_aw_valid`` /
``core_aw_ready``. The master keeps one AR register, a shared AW and W queue
for special writes and released stores, and per-ID counts of outstanding core
reads and writes. The counts decide which responses are dropped after a halt,
and their totals give ``core_idle`` (nothing outstanding) and ``rd_room``
(fewer than 8 reads outstanding) back to the issue stage. ``fabric_idle`` is
a flop set from these totals, the released-store count and the empty AW and W
queues. That flop lags a new request by one cycle, so its output is also
gated with the AR register's valid and the two queues' empty flags, which are
all registered. The flag therefore falls in the first cycle a request is valid
on the fabric port, and no counter sits on the output path.

The master takes three rules on these inputs for granted. The issue stage
keeps all of them by construction. The third also needs a fabric that
answers only the requests it was sent, as AXI requires.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - rule
     - why the master needs it, and how the issue stage keeps it
   * - ``core_aw_valid`` implies ``core_aw_want``
     - The round robin between a released store and the special write looks
       only at ``core_aw_want``. With a valid but no want, both could be
       accepted in one cycle, the AW queue would take the special write, and
       the store would be acknowledged to ``rdd_vsb`` and lost. The issue
       stage raises ``core_aw_want`` throughout the send state of a write pair
       while ``rpl_full`` is low, and ``core_aw_valid`` in the same cycles
       when nothing else blocks it (a
       mismatch, a rollback or self-test halt, or the uncorrectable state).
   * - ``core_ar_valid`` and an atomic on ``core_aw_valid`` are never high
       together
     - The read total adds one per cycle for ``ar_load | atomic_fire``, so an
       AR and an atomic accepted together would count as one read. When both
       responses return, the total would wrap below zero, ``core_idle`` would
       never rise again and no later device read, atomic or exclusive store
       could start. The issue stage offers a normal read only while the
       special engine is idle and no write pair is complete, offers an atomic
       only in the send state of a write pair, and never sends a special read
       and a special write together.
   * - ``core_ar_valid`` implies ``rd_room``
     - The per-ID and total read counts are 4 bits wide. Holding the total at
       8 keeps every count from wrapping, which would send a response of a
       live read to the drop path or deliver one the core abandoned. A normal
       read has ``rd_room`` in its offer, and a special read is offered only
       after the engine started with ``core_idle`` high and no other read
       could leave.

One more rule follows from the way a special request starts. The response
queues toward the core take one push a cycle, and a log answer
(``ans_r_push``, ``ans_b_push``) wins over a response from the fabric. The
special engine starts only when ``core_idle`` is high and no normal read can
be sent until it returns to idle, so no fabric response for a core ID can
arrive while a log answer is pushed. The bound checker ``rdd_stg_chk``
asserts all four in every test that contains ``rdd_stg``, and the
``rdd_stg_clean`` proof also proves the first two. That proof leaves every
port and neighbour of ``rdd_stg`` free except the comparator, so no
neighbour can break those two. It cannot show the other two, because a free
fabric can return a response that nobody asked for, which moves the read
counts.

Self-test sequencer
-------------------

``rdd_stc_test`` runs the self-test as a fixed schedule of steps. Every step
is one injection followed by a check window, and the sequencer compares the
detector outputs with the expected ones in every cycle of the window, so a
flag that comes early, late, in the wrong group or not at all fails the step.
A run starts with one lead cycle in which ``stc_st_active`` is already high,
then runs the group steps and the signature steps back to back, and drops
``stc_st_active`` with the ``stc_st_end`` pulse. Results are moved to the
result registers in the cycle after the end pulse.

A group step is four cycles. ``stc_cmp_inject`` is high in the first, the
flag of that group alone is expected in the third (``cmp_mismatch_q`` follows
an injection two cycles later) and nothing in the other three. A signature
step lasts ``RDD_SIG_TEST_LAT`` + 2 cycles. ``stc_sig_test`` is high in the
first, and exactly one self-test compare (``sig_cmp_valid`` and
``sig_cmp_test``) must arrive ``RDD_SIG_TEST_LAT`` cycles later, with none
in the other cycles. Every step watches both detectors, so an output flag in
a signature step or any signature compare in a group step fails it too, and
the lead cycle is graded with the first step. So a difference from the cores
while the mask is up is never lost. It is not classified, but it shows as a
self-test miss. The dual build steps through the seven groups and then makes
one signature step, all on the checker's copy.

The triple build makes each group step three times in a row, on the
checker's, the third core's and the main core's copy (``stc_cmp_inject_core``
1, 2, 0), and then one signature step per accumulator in the same order
(``stc_sig_test_core``). Besides the flags, the expected cycle must show the
vote naming the injected core: ``RDD_VOTE_TRAIL`` with that core in
``cmp_vote_q`` and ``cmp_vote_core_q`` for a trailing core, and
``RDD_VOTE_MAIN`` with the group's ``cmp_main_out_q`` bit for the main core.
Every other cycle of the step must show ``RDD_VOTE_EQUAL`` and no
``cmp_main_out_q`` bit. A signature step expects the same outcome in
``sig_cmp_vote`` and ``sig_cmp_vote_core``, with ``sig_cmp_mismatch`` high
only for the main accumulator, because an interval with one trailing core
outvoted still matches. ``ST_RESULT`` keeps the checker's steps and
``ST_VOTE`` takes the main core's and the third core's.

.. list-table:: Self-test length
   :header-rows: 1
   :widths: 28 18 18 36

   * - build
     - group steps
     - signature steps
     - cycles with ``stc_st_active`` high
   * - dual
     - 7 x 4
     - 1 x 6
     - 35
   * - triple
     - 21 x 4
     - 3 x 7
     - 106

The length never varies. ``stc_boot_done`` rises 36 cycles (dual) or 108
cycles (triple) after the first cycle in which ``rdd_stc`` is out of reset.
The triple build starts its boot run one cycle later than the dual build,
because ``rdd_cmp`` loads its compare registers from the held main copy for
three cycles after reset and would drop an injection made in the third.
A requested self-test adds the wait for the halt acknowledges and the pending
intervals, and one start cycle, ahead of the lead cycle.

Starting a requested test
~~~~~~~~~~~~~~~~~~~~~~~~~

A requested self-test waits (``ST_WAIT``) until the cores are halted, no
rollback runs, no rollback start is in flight, no interval is pending and, in
the triple build, no core is masked. The sequencer then spends one start
cycle (``ST_START``, the interface's L) with ``stc_st_active`` still low, so
``rdd_err``, ``rdd_ivl`` and ``rdd_stg`` treat whatever the cores report
there like any other cycle. In the lead cycle after it (``ST_LEAD``, L+1)
``stc_st_active`` is up, and the sequencer reads what ``rdd_err`` made of
the start cycle from its registered outputs. When ``err_rollback_start`` or
``err_mask_valid`` is high, it drops ``stc_st_active`` again and goes back
to wait, and when ``err_uncorr`` is high it drops the request. Otherwise the
first injection follows in L+2. The start cycle does the same check for a
recovery started from the cycle before it, so in that case the mask never
rises.

For example, the checker acknowledges halt last in cycle 3060 and
``rdd_rbk`` raises ``rbk_halted`` in 3062, so 3063 is the start cycle. An
output difference driven by the checker in 3061 is flagged in 3063 and
classified there. ``err_rollback_start`` is high in 3064, the lead cycle
gives the start back, and ``stc_st_active`` is low again from 3065. The
rollback runs with the cores already halted, resumes, and the self-test
halts the pair again and starts by the same rule.

In that lead cycle the mask meets the start of the recovery. ``rdd_err``
must not lose what the cores report there, because it is the recovery's
first cycle. It registers ``stc_st_active`` and keeps classifying in the
first cycle of the mask when its own ``rdd_err_start_q``, mask or
uncorrectable flag is set, which are the same registers that make
``rdd_stc`` give the start back. ``rdd_ivl`` and ``rdd_stg`` see the mask
for that one cycle. That is harmless, because the cores are halted, no
interval is pending and the rollback's freeze already quiets ``rdd_ivl``.

Every signal that ``rdd_stc`` sends about the test is a register, so no path
runs from the compare flags through ``rdd_stc`` into ``rdd_err`` in one
cycle. Release 1.0 raised the mask in the start cycle itself, so the dual
build did not classify a difference reported there.

Halt acknowledges after boot
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The boot halt ends without a resume, so no restore acknowledge tells
``rdd_rbk`` that a core has let go of its ``halt_ack``, and a core may still
show the boot halt's acknowledge when a self-test requested during boot halts
the pair again two cycles later. ``rdd_rbk`` therefore keeps a fall age
(``rdd_rbk_fall_age_q``, 3 bits) that starts in the first cycle with
``rbk_halt_req`` low after reset and stops at 7, and one flag per core
(``rdd_rbk_main_low_q`` and so on). A flag is set when the core's registered
acknowledge is low at fall age 2 for the main core, 4 for the checker or 5
for the third core. Those are the first cycles in which ``stg_*_halt_ack_q``
can carry a value that the core drove after halt fell at its port. While
``rbk_halt_req`` has stayed high since reset the acknowledges count as they
come, and after it first falls only with the core's flag set. The flags stay set until reset, because every later
halt ends with a resume and the restore acknowledge rule covers it.

For example, ``stc_boot_done`` is high in cycle 100, so ``rbk_halt_req`` is
low in 101 and 102, and the requested self-test raises it again in 103. The
main core sees halt low at its port in 102 and drops ``halt_ack`` in 103,
``rdd_stg`` registers that in 104 at fall age 3, and the flag is set from
105. The acknowledge that the core gives the new halt then counts, while the
one it showed until 103 never did.

The seen-acknowledge registers are cleared in any cycle in which
``rbk_halt_req`` is low. They are kept from ``ST_BOOT`` into the next cycle,
so a rollback started in the first cycle after boot, which keeps halt high
without a break, finds the cores already halted and has an empty halt wait,
as the interface counts it. That cannot happen in the block, because a
rollback needs a target, but the proofs start recoveries in any cycle after
boot.

Reset
-----

``rdd_top`` brings ``rst_n`` through one synchronizer (``rdd_rst_sync``, two
flops with asynchronous clear) to ``rst_sync_n``, and that net goes only to
the ``rst_n`` ports of the eleven unit tops. Each unit top holds one reset
stage (``rdd_rst_stage``), a single flop that clears asynchronously with
``rst_sync_n`` and sets on the first clock edge after it rises. Its output,
``rdd_<unit>_rst_n`` (``rdd_stg_rst_n``, ``rdd_vsb_rst_n`` and so on), resets
every flop of the unit, submodules included. Nothing else in a unit looks at
its ``rst_n`` port.

Every unit has the same single stage, so all units leave reset in the same
cycle, one clock after ``rst_sync_n`` rises and on the fourth rising edge
after ``rst_n`` rises. That matters because units count cycles from reset
release on both sides of a crossing. For example ``rdd_cmp`` fills its held
main copy while ``rdd_stc`` waits to inject for the boot self-test, and the
two would disagree if one unit started a cycle before the other. Assertion
is asynchronous all the way, so a unit is in reset as soon as ``rst_n`` falls.

We added the stage for layout. Before it, ``rst_sync_n`` went to every flop
of the block. A unit laid out alone takes that net as an input with the
SDC's 40% input budget and still has to buffer it out to all its flops, and
``rdd_vsb`` failed its recovery check by 75.9 ps that way. Now a unit's
``rst_n`` port reaches one flop, and its reset tree starts at a register
inside the unit with a whole cycle for recovery and removal.

``make elab`` checks the structure: the synchronizer output reaches only the
eleven stage flops, and every other flop with an asynchronous reset takes it
from a stage. The bound checker of ``rdd_top`` asserts in every top-level
test that the eleven unit resets are equal in every cycle and follow
``rst_sync_n`` by exactly one clock. The unit checkers are bound to the
unit's own reset, gated with its port reset. In a two-state simulator a
stage flop can power up low, and then its unit sees no reset edge and keeps
its power-up values until the first clock edge, so checks of reset values
start at the second edge of a run.

Inter-unit signals
------------------

.. list-table::
   :header-rows: 1
   :widths: 22 12 12 10 44

   * - signal
     - from
     - to
     - timing
     - meaning
   * - ``stg_main_rec_r1``, ``stg_chk_rec_r1``
     - stg
     - ivl, rcm, cps, vsb, rpl, sig
     - r1
     - registered retirement records, both lanes
   * - ``stg_cmp_main_h2``
     - stg
     - cmp
     - reg
     - main core's compare vector from two cycles earlier, payload zeroed
       while its valid is low
   * - ``stg_cmp_chk``
     - stg
     - cmp
     - comb
     - checker's compare vector from its ports this cycle, same layout
   * - ``cmp_mismatch_q``
     - cmp
     - err, stg, stc
     - reg
     - group mismatch flags, high in T+2 for a difference driven in T
   * - ``stc_cmp_inject``
     - stc
     - cmp
     - reg
     - flips the lowest bit of a group in the checker compare register; a
       bit set in cycle c gives ``cmp_mismatch_q`` in c+2
   * - ``stg_*_halt_ack_q``, ``stg_*_restore_ack_q``
     - stg
     - rbk
     - reg
     - each core's acknowledgement, registered once at the port
   * - ``stg_read_held``
     - stg
     - ivl
     - reg
     - a compared core read is waiting because its line hits an unreleased
       or unacknowledged buffered store
   * - ``main_halt``
     - stg
     - ivl
     - reg
     - the main core's port value; it holds back unmarked closes and drops
   * - ``vsb_space_ok``, ``rcm_slot_ok``, ``rbk_halt_req``
     - vsb, rcm, rbk
     - ivl
     - reg
     - the terms of the retirement ready before its port register; a ready
       low without a halt request makes the stall close
   * - ``ivl_tag_room``
     - ivl
     - stg
     - reg
     - the open tag led the target's by 10 or less in the previous cycle; a
       term of the retirement ready like ``rcm_slot_ok``, and inside ivl a
       third reason for the stall close
   * - ``stg_lookup_line``, ``stg_lookup_next_line`` /
       ``vsb_lookup_keep_hit``, ``vsb_lookup_next_hit``
     - stg / vsb
     - vsb / stg
     - reg, reg and a mux / reg
     - line lookup of the oldest waiting core read: the slot's line and the
       queue head's line, answered in the next cycle for each; with the
       record register's stores in ``rdd_stg`` the hit covers every entry
       from the buffer's record pipeline to the write response
   * - ``vsb_rel_*`` / ``stg_rel_ready``
     - vsb / stg
     - stg / vsb
     - valid-ready
     - released granule, one single-beat write each, in buffer order
   * - ``stg_rel_bvalid``, ``stg_rel_berr``
     - stg
     - vsb
     - reg
     - write response of the oldest released store, in order
   * - ``vsb_fence_hold``
     - vsb
     - stg
     - reg
     - a retired fence still has older stores that are not acknowledged
   * - ``vsb_drained``
     - vsb
     - stg
     - reg
     - no store in the record pipeline or buffer and none awaiting a response
   * - ``vsb_space_ok``, ``rcm_slot_ok``
     - vsb, rcm
     - stg
     - reg
     - the unit can take two more retirement cycles beyond those already in
       flight; ``stg`` ANDs them into the ready register
   * - ``vsb_wr_err_valid``, ``vsb_wr_err_addr``
     - vsb
     - err
     - reg
     - error response to a released store. The address holds the granule
       of the latest error response until the next one
   * - ``stg_rpl_req_valid``, ``stg_rpl_req``
     - stg
     - rpl
     - reg
     - a compared device read, atomic or exclusive store, presented for
       replay lookup
   * - ``rpl_ans_*``
     - rpl
     - stg
     - reg
     - one cycle later, only when the replay pointer is short of the tail:
       ``match`` with the logged response, or no match (the request differs
       and ``rpl_mismatch`` pulses). No answer means the request goes to the
       fabric. An entry still waiting for its response answers the cycle
       after the response arrives, also for a request that reaches the log
       in the response's own cycle
   * - ``stg_rpl_issue``
     - stg
     - rpl
     - reg
     - the request presented last was shown on the fabric port; log it at the
       tail. It comes in the cycle after the request first shows (see Fabric
       port hold)
   * - ``stg_rpl_resp_valid``, ``stg_rpl_resp``
     - stg
     - rpl
     - reg
     - its complete response (R and B for an atomic)
   * - ``rpl_replay_pending``, ``rpl_full``, ``rpl_head_excl``
     - rpl
     - stg, rbk
     - reg
     - replay pointer short of the tail; log full; the entry at the pointer
       is an exclusive store
   * - ``rpl_mismatch``
     - rpl
     - err
     - reg
     - a replayed request differed from its entry
   * - ``sig_cmp_valid``, ``sig_cmp_mismatch``, ``sig_cmp_tag``,
       ``sig_cmp_test``
     - sig
     - ivl, err, stc, stg
     - reg, T+2
     - compare of both final signatures of one interval, in close order;
       ``test`` marks a self-test compare, whose tag is zero. The mismatch
       is a registered difference gated with the valid, and in the triple
       build it passes the mask and the vote
   * - ``ivl_close_r2``, ``ivl_close_tag_r2``, ``ivl_close_ckpt_r2``
     - ivl
     - sig, rcm, cps, vsb
     - r2
     - close position, tag of the closing interval, checkpoint index of the
       snapshot
   * - ``ivl_alloc_r2``, ``ivl_entry_r2``
     - ivl
     - rcm, cps
     - r2
     - lane needs a new slot for this entry
   * - ``ivl_lane_tag_r2``
     - ivl
     - vsb, rpl
     - r2
     - interval tag of each lane's record
   * - ``ivl_free_valid``, ``ivl_free_mask``
     - ivl
     - rcm
     - reg
     - clear these checkpoint rows (old target, victim, or every pending row
       at a discard)
   * - ``ivl_commit_valid``, ``ivl_commit_tag``
     - ivl
     - vsb, rpl
     - reg
     - the target has moved to the end of this interval, so it and every
       older interval are verified
   * - ``ivl_target_*``, ``ivl_pending_cnt``
     - ivl
     - rbk, cps, rcm, err, stc, vsb, rpl
     - reg
     - target state. ``recoverable`` means the target checkpoint holds every
       entry; ``id`` changes only when the target moves past at least one
       instruction
   * - ``ivl_head_valid``, ``ivl_head_tag``, ``ivl_head_recoverable``,
       ``ivl_head_id``, ``ivl_head_advance``
     - ivl
     - err
     - reg
     - the target that a match of the oldest pending interval would make:
       valid while that interval still has its checkpoint and ivl takes
       compares; ``advance`` when the match would move the target past an
       instruction
   * - ``ivl_discarded``
     - ivl
     - err
     - reg
     - the rollback has discarded, so compares count again although
       ``err_freeze`` is still high
   * - ``cmp_vote_q``, ``cmp_vote_core_q``
     - cmp
     - err
     - reg, T+2
     - triple build: the cycle's output vote outcome (``RDD_VOTE_*``) and the
       trailing core it names
   * - ``sig_cmp_vote``, ``sig_cmp_vote_core``
     - sig
     - err
     - comb, T+2
     - triple build: the signature vote of the compare, beside ``sig_cmp_*``,
       formed from three registered differences and the mask
   * - ``err_resync_start``, ``err_resync_core``
     - err
     - rbk, ivl, stg
     - reg, S = T+3
     - triple build: resynchronization start pulse and the outvoted core;
       always low in the dual build
   * - ``err_mask_valid``, ``err_mask_core``
     - err
     - sig, stc (the core also cmp)
     - reg
     - triple build: the outvoted core takes no part in any vote, from S up
       to the cycle of ``main_resume``
   * - ``err_vote_mask_valid``
     - err
     - cmp
     - reg
     - triple build: the same mask one cycle shorter, from S up to the cycle
       of ``rbk_resume``
   * - ``ivl_resync_rollback``
     - ivl
     - err
     - reg, S+2
     - triple build: the main core stopped inside an instruction, so no
       resynchronization close is made and the sequence restores the target
       as it stands; counted as a rollback
   * - ``stg_third_halt_ack_q``, ``stg_third_restore_ack_q``
     - stg
     - rbk
     - reg
     - triple build: the third core's acknowledges, registered once at its
       port; low in the dual build
   * - ``ivl_special_ok``
     - ivl
     - stg
     - reg
     - no pending interval, the open interval is empty and the target is the
       boundary of the last boundary record
   * - ``rcm_slot_r2``
     - rcm
     - cps
     - comb
     - the slot of each allocating lane in r2
   * - ``rcm_short``
     - rcm
     - ivl
     - reg
     - a parity group's free count (slots in no checkpoint or live row, less
       the group's two prefetch queues counted full) is below a nonzero
       ``cfg_reserve``; reflects every row change made ``RDD_RCM_SETTLE``
       cycles earlier
   * - ``cps_old_valid_r3``, ``cps_old_slot_r3``
     - cps
     - rcm
     - r3
     - slot each lane's write replaced in the live map
   * - ``cps_ckpt_complete``, ``cps_live_complete``, ``cps_live_pc``
     - cps
     - ivl, rbk
     - reg
     - every entry written in that map; the live PC
   * - ``rbk_rd_valid``, ``rbk_rd_pair`` / ``cps_rd_*``
     - rbk / cps
     - cps / rbk, err
     - ``RDD_CPS_RD_LAT``
     - restore read of entries 2p and 2p+1 of the target map through SECDED
       correction
   * - ``rbk_*`` restore port fields
     - rbk
     - stg
     - comb
     - halt, invalidate, restore writes and resume, registered by the bundle
   * - ``rbk_discard``, ``rbk_restore_live``, ``rbk_rewind``, ``rbk_done``
     - rbk
     - all
     - reg
     - rollback steps 2 and 5 and the end of a rollback or a switch
   * - ``rbk_busy``, ``rbk_window``, ``rbk_halted``
     - rbk
     - err, stg, stc
     - reg
     - rollback or switch running; after-effect window (a switch's halt wait
       up to A); every halt acknowledge that counts has been seen
   * - ``err_rollback_start``, ``err_uncorr``, ``err_freeze``
     - err
     - rbk, stg, vsb, ivl, stc
     - reg
     - start pulse (T+3); uncorrectable, held until reset; a recoverable
       fault is classified or a rollback runs, so ivl ignores compares
   * - ``stc_st_*``, ``stc_boot_done``, ``stc_sig_test``
     - stc
     - rbk, err, sig, rpl
     - reg
     - self-test halt request, masking, end and miss; boot self-test done.
       ``rdd_err`` ignores ``stc_st_active`` in its first cycle when it has
       just started a recovery (see Starting a requested test)

Triple build
------------

The triple build is selected by ``RDD_TRIPLE`` in its file list, which sets
``RDD_CORES`` to 3. The third core's port group is declared under
```ifdef RDD_TRIPLE`` ahead of the include, and everything else that differs
is a generate on ``RDD_CORES == 3``, so none of the triple logic is
elaborated in the dual build. The inter-unit ports below exist in every build. In the dual
build they carry the dual meaning or are tied off. What is seen at the ports
is specified in the interface specification, section Triple build.

Stagger and compare alignment
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rdd_stg_bundle`` gives the third core the bundle from one more register
after the checker's two-stage delay line. The compare inputs are aligned in
the third core's cycle: the main copy held three cycles, the checker copy held
one cycle and the third core's copy live from its ports. ``rdd_cmp`` registers
all three in T+1 and registers the vote in T+2, so the figures of the dual
build (fault outputs in T+3, halt at the main port in T+4) hold with T in the
third core's cycle. The hold pipeline releases a compared request one stage
later than in the dual build, at stage 5.

The third core's records are registered at the port into
``stg_third_rec_r1`` and go only to ``rdd_sig``. Its accumulator folds them in
T+1 with the close decision delayed by two more registers than the main
accumulator's. The main and checker signatures are registers in T+1, but the
third core's signature only forms in T+1, as the next value of its
accumulator. The third accumulator compares it there with the other two
(Signature accumulators), and the main and checker signatures, held one more
cycle, are compared with each other. The three pairwise differences (main and
checker, main and third core, checker and third core) are then registers in
T+2, and only the mask and the vote lie between them and ``sig_cmp_*``.
A marked close of a main record in cycle t counts in t+1 and is voted
in t+5 (T+2 with T = t+3), one cycle later than in the dual build.

Votes
~~~~~

For each group, ``rdd_cmp`` compares the three copies pairwise and forms the
group outcome. ``cmp_mismatch_q[g]`` is high when group g is not all-equal
among the voting cores, and ``cmp_main_out_q[g]`` when the main core is not in
its majority (main outvoted or no majority). ``cmp_vote_q`` gives the cycle
outcome over the groups and ``cmp_vote_core_q`` the core it names when it is
``RDD_VOTE_TRAIL``. ``rdd_sig`` gives the same two fields for its compare.
Both units vote with ``rdd_vote3``, which takes three pairwise differences and
the mask and gives the outcome and the named core. ``rdd_cmp`` has one per
group and decodes the group outcomes into its flags, and ``rdd_sig`` has one
for its compare. ``rdd_err`` joins the two outcomes with the cycle table of the interface,
counting the signature as one more group.

The interface masks the votes reported from S up to the cycle of
``main_resume``. ``rdd_sig`` votes in the reported cycle itself, so it takes
``err_mask_valid``, which is high exactly in those cycles. ``rdd_cmp`` applies
its mask between its compare registers and its vote register, so a vote
reported in cycle x is masked when the mask was high in x-1. It gets
``err_vote_mask_valid``, high from S to the cycle of ``rbk_resume``, which
masks the votes reported from S+1 to the cycle of ``main_resume``. Both masks
are registers in ``rdd_err`` and share ``err_mask_core``. The output vote that
``rdd_err`` classifies in S itself was made without the mask, so ``rdd_err``
reads it with the masked core left out: an outcome that is equal, or that
names only the masked core, is no event, and every other outcome is a
difference between the voting cores (no majority). The three-way outcome is enough for this. When the masked core
alone differs, the other two agree in every group. In every other outcome,
some group has the main core or the unmasked trailing core outvoted, or no
majority, and in that group the voting pair differs.

Fabric port hold
~~~~~~~~~~~~~~~~

Every classified difference must keep new core requests off the fabric port
from its T+2: a checker mismatch in the dual build and a vote event in the
triple build. The flags of a difference in T reach ``rdd_stg`` in T+2
(``cmp_mismatch_q`` from registers, ``sig_cmp_*`` a few gates after
registers), and ``rdd_stg_issue`` stops loading requests into the fabric master
in that cycle. A request loaded in T+1, though, was loaded before the flags
arrived and would first show on the port in T+2. For example, in the triple
build a read whose third-core AR handshake is in cycle 100 is the head read in
104, is loaded into the AR register in 104 and shows on ``fab_arvalid`` in
105. A vote in 103 flags in 105, too late to stop the load. A checker
mismatch of the dual build leaves the same gap.

We do not add a cycle to every request. Instead both builds gate the fabric
valids with the flag of the issue stage that already blocks issue
(``vote_hold``: a group flag outside self-test, a signature mismatch or vote
other than equal on a compare that is not a self-test compare, or
``err_resync_start``, which the dual build never raises). A core request
that has not yet shown on the port is kept off it in a cycle in which
``vote_hold`` is high, and stays off from then on. A request that has shown
stays valid until its handshake, as AXI requires. The halt that every
classified difference leads to (``rbk_halt_req`` from T+3), or the
uncorrectable state, withdraws a held request. The AR register, or the AW
and W queue heads, are cleared without a handshake and the request's read
and write counts are taken back, so ``core_idle``, ``rd_room`` and the
per-ID drop counts stay right. A core write enters the AW and W queues only
when both are empty. That costs nothing, because a special write goes out
only after every store before it has its write response. A held write is
therefore the head of both queues and shows its AW and W together. One code
path serves both builds, with no generate on the core count.

The path added to the port is ``vote_hold`` into
``fab_arvalid = ar_valid_q & !ar_held_q & (ar_shown_q | !vote_hold)``, and
likewise into ``fab_awvalid`` and ``fab_wvalid`` with the queue empty flags.
From ``cmp_mismatch_q`` that is the OR of seven flags, the self-test gate, a
three-input OR and the final AND-OR, about six gate levels. In the triple
build the signature term adds the equal test of ``sig_cmp_vote`` and its
gating to what ``rdd_sig`` has after its registers. The AR register's free
signal, and with it ``core_ar_ready``, now also depends on ``vote_hold``,
which stays inside the unit.

A special request needs its log entry to agree. ``stg_rpl_issue`` comes in
the cycle after the request first shows on the port, so a withdrawn request
leaves no entry waiting for a response that will never come. The issue stage
sees that a request has not shown from ``vote_hold`` and, for a read in split
mode, from a checker read on ``fab_arvalid`` (ID bit 4) that it waits behind. The special engine goes from its wait state
back to idle when the fabric master withdraws its request. After the resume
the cores issue the request again and it goes out once, like any request
dropped at a halt. The response still reaches the log after
``stg_rpl_issue``. The earliest fabric response comes in the cycle after the
handshake and is registered once more before ``stg_rpl_resp_valid``.

In release 1.0 the dual build generated the gate and the withdraw to
constants and gave ``stg_rpl_issue`` in the cycle the request first showed.
A read loaded in T+1 of a checker mismatch then still showed in T+2
(``unit/stg_head``).

Resynchronization timing
~~~~~~~~~~~~~~~~~~~~~~~~

``err_resync_start`` is a registered single-cycle pulse in S = T+3, like
``err_rollback_start``, with ``err_resync_core``. ``rbk_halt_req`` rises in S,
so ``main_ret_ready`` is low and ``main_halt`` high from S+1, and the main
core's last retired record is on its port in S at the latest.

The resynchronization close is made in main cycle M = S+1 and is counted the
way the dual build counts an unmarked close, with T in the third core's
cycle:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - cycle
     - resynchronization close
   * - S+1
     - main cycle M, no record on the main port. ``stg_main_rec_r1`` holds
       the record of S, if any
   * - S+2
     - the close decision counts in ``rdd_ivl`` (M+1), from the empty port
       register of M and the continued flag of the newest record
   * - S+3
     - ``ivl_close_r2`` is ``RDD_CLOSE_EMPTY``, the main accumulator closes
   * - S+4
     - the checker accumulator closes. T = M+3, the third core's side of M
   * - S+5
     - the third core's accumulator closes
   * - S+6
     - all three final signatures registered and voted (T+2), so D = 6

An interval closed by a marked close of the record in S counts in S+1 and is
voted in S+5, so every pending interval is voted by S+5 and the target after
S+6 is final.

``rdd_rbk`` ends the halt wait in the first cycle E, no earlier than S+1, in
which the third core's halt acknowledge has been seen, the checker's at least
one cycle earlier and the main core's at least three cycles earlier. For a
rollback the schedule runs from E as in the dual build. For a
resynchronization it runs from F, the later of S+D and E, with the discard in
F+1, which sees the target moved by the match of S+6. The rest is the
rollback schedule: ``rbk_resume`` in F+55 and ``main_resume`` in F+56.

The length is counted from S to ``main_resume``, less the cycles by which E
comes after S+D:

- with E at or before S+6, F = S+6 and ``main_resume`` is in S+62, so the
  length is 62;
- with E after S+6, ``main_resume`` is in E+56, and E-(S+6) cycles are taken
  off, so the length is again 62.

In general it is D + ``RDD_PAIRS`` + ``RDD_CPS_RD_LAT`` + 5, which is 62 in
the full build and 18 in the reduced triple build, against the limit of 80.
In a pair of cores that stay in step, with the main core acknowledging at its
port in S+4, the acknowledges are seen in S+5, S+7 and S+8, so E is S+8 and
``main_resume`` comes in S+64. A triple-build rollback with the same
acknowledges resumes in S+64 too, and its length stays 56.

The halt acknowledge deadlines of the third core are counted like the
checker's, one cycle later: it must be seen by S + ``RDD_HALT_ACK_MAX`` + 5,
otherwise a timeout pulses in S + ``RDD_HALT_ACK_MAX`` + 6, and likewise for
the restore acknowledge from R.

The continued flag case is decided by ``rdd_ivl`` in S+2, where the close
would count. ``rdd_ivl`` reports it to ``rdd_err`` as a registered pulse in
S+3, and ``rdd_err`` adds one to ``CNT_ROLLBACK`` in S+4. ``rdd_rbk`` needs
no notice, because without the close the target simply stays where the
compares put it, and the schedule is the same.

Self-test
~~~~~~~~~

``rdd_stc`` steps through the three cores for each group, with
``stc_cmp_inject_core`` naming the copy that takes the flip. An injection set
in cycle c shows in ``cmp_mismatch_q`` and the vote in c+2 for every core,
because the flip is applied at the compare registers after the alignment.
The signature step saves all three accumulators, gives all three the test
record and flips the copy of the accumulator named by
``stc_sig_test_core``. The third core's accumulator folds one stage later
than the checker's, so the test compare arrives one cycle later than in the
dual build. ``RDD_SIG_TEST_LAT`` follows the core count, 4 cycles after
``stc_sig_test`` in the dual build and 5 in the triple build.

Triple build signals
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 10 12 10 44

   * - signal
     - from
     - to
     - timing
     - meaning
   * - ``stg_cmp_*``
     - stg
     - cmp
     - reg / comb
     - the compare vectors aligned in the third core's cycle: main held
       three, checker held one, third core live. In the dual build the main
       copy held two and the checker live
   * - ``stg_third_rec_r1``
     - stg
     - sig
     - r1
     - the third core's retirement records, registered at the port
   * - ``stg_third_halt_ack_q``, ``stg_third_restore_ack_q``
     - stg
     - rbk, err
     - reg
     - the third core's acknowledgements, registered once at the port
   * - ``stc_cmp_inject``, ``stc_cmp_inject_core``
     - stc
     - cmp
     - reg
     - forced difference per group, and the core whose copy takes it (the
       checker in the dual build)
   * - ``stc_sig_test``, ``stc_sig_test_core``
     - stc
     - sig
     - reg
     - self-test record, and the accumulator that takes the flipped copy
       (the checker in the dual build)
   * - ``err_mask_valid``, ``err_mask_core``
     - err
     - sig, stc (the core also cmp)
     - reg
     - the outvoted core is left out of every vote, from S to the
       ``main_resume`` cycle
   * - ``err_vote_mask_valid``
     - err
     - cmp
     - reg
     - the same mask from S to the ``rbk_resume`` cycle, because ``rdd_cmp``
       votes one cycle ahead of the reported cycle
   * - ``cmp_mismatch_q``, ``cmp_main_out_q``
     - cmp
     - err, stg, stc
     - T+2
     - per group: not all-equal among the voting cores; main core not in
       the majority (equal to ``cmp_mismatch_q`` in the dual build)
   * - ``cmp_vote_q``, ``cmp_vote_core_q``
     - cmp
     - err, stc
     - T+2
     - cycle outcome over the groups, and the core named by
       ``RDD_VOTE_TRAIL``
   * - ``sig_cmp_vote``, ``sig_cmp_vote_core``
     - sig
     - err, ivl, stc
     - T+2
     - outcome and named core of the compare. ``sig_cmp_mismatch`` is high
       when the main core is not in the majority
   * - ``err_resync_start``, ``err_resync_core``
     - err
     - stg, rbk, ivl
     - reg, S
     - resynchronization start pulse and the outvoted core
   * - ``ivl_resync_cont``
     - ivl
     - err
     - reg, S+3
     - the resynchronization close was not made because the newest main
       record carries the continued flag


Split mode
----------

Split mode reuses the rollback sequencer for both switches, so the new logic
sits mostly at the edges: a second request path and a second bundle half in
``rdd_stg``, two halves in ``rdd_vsb``, and the switch control in ``rdd_err``
and ``rdd_rbk``. The mode itself is one register, ``rbk_split_q``, in
``rdd_rbk``. It changes only at the end of cycle D of a switch, while both
cores are halted, the delay line carries nothing but the halt and the store
buffer is empty, so no unit ever sees a transfer that straddles the change.

``rdd_err`` decides the switch start in S from the requested mode, as it
decides a rollback start, so the two never start in one cycle. It registers
the start when ``stc_mode_req`` differs from ``rbk_split_q`` and nothing else
holds it: a rollback classified in the same cycle, the uncorrectable state, a
self-test that ``stc_st_halt`` or ``stc_st_active`` shows, a switch already
started or still before its resume (``rbk_switch_busy``), and a rollback or
requested self-test from its start through the cycle after its
``rbk_resume``, so the registered start comes in R+2.
``rdd_rbk`` accepts the start while idle or in the restore acknowledge wait
of the resume before.

``rdd_rbk`` runs the rollback sequence with two more waits before the discard
(pending results and, going back to lockstep, the outstanding core requests)
and one after it (the drain), and drives ``mode_split`` from two registers of
its own. ``rbk_busy`` and ``rbk_window`` cover a switch as they cover a
rollback, so ``rdd_stg`` keeps retirement and core requests stopped and
``rdd_stc`` waits with a self-test until ``rbk_done``. The halt wait takes
``ivl_pending_cnt`` as it stands, which covers the intervals that the main
core's records of S close in S+1, and ends early once ``err_freeze`` rises.

During a switch ``rdd_err`` keeps ``err_freeze`` low until the first
classified difference, so ``rdd_ivl`` goes on taking the pending results. A
switch can start while the rollback before it still waits for its restore
acknowledges, so ``rdd_err`` also clears a freeze left from that rollback at
the switch start. Its own switch window is its start pulse in S and
``rbk_window`` after it. There the first difference is recovered without a
rollback start (``FAULT`` bit 0, the record and both counters, but neither
the escalation count nor the repeated-target memory), and later ones are
after-effects. After the window ``rbk_busy`` makes a difference
uncorrectable, as after a rollback's halt wait. ``rdd_err`` drops every
difference reported while ``rbk_split_q`` is high, whatever ``rdd_cmp`` and
``rdd_sig`` report, so a stray one can never start a rollback in split mode.

The compare units need little for split mode. ``rdd_cmp`` loads its checker
compare register from the held main copy while ``rbk_split_q`` is high and
in the cycle after it, the way it primes after reset, so outputs driven in
split mode never differ and the compare restarts with outputs driven in D+2
of the switch back. ``rdd_sig`` keeps its close pipeline, gates the
mismatch of every compare with ``rbk_split_q`` and drops the valids of the
checker's records, so the checker's accumulator only follows the closes.
Nothing is in flight when the mode changes, so the mode of the compare cycle
is the one of the close. ``rdd_ivl`` selects the store-close limit by
``rbk_split_q`` and otherwise runs as in lockstep. It takes the pending
results during the halt of a switch because ``err_freeze`` stays low, and
it drops nothing under that halt: victims wait for ``main_halt`` to fall and
no unmarked close is made while it is high.

``rdd_stc`` holds the registers of split mode and keeps the self-test and
the switches apart. A self-test request waits in the sequencer's idle state
while ``rbk_split_q``, ``rbk_switch_busy`` or ``err_switch_start`` is high,
and ``stc_st_busy`` covers a request that waits in lockstep, so
``rdd_err`` starts no switch in the cycle after one in which it is high.
APB transfers are at least two cycles apart, so a ``MODE`` write and a
self-test request never race. ``FAULT`` bit 4 and ``CNT_SWITCH`` live in
``rdd_stc`` beside ``IRQ_EN``, and ``stc_switch_irq`` carries the bit's
interrupt to ``rdd_err``.

In split mode ``rdd_stg`` forms the checker's bundle fields in the same
bundle register as the main core's and selects them behind the last delay
register, so the checker's outputs are a mux after a register in either
mode. The checker's requests take a request path of their own, with their
own read queue, special-request state and outstanding counts, and its
released stores and responses are told apart by ID bit 4.

The checker's path is ``rdd_stg_chk_issue``. A read accepted at the checker's
port waits one cycle in a port register, then in a four-entry queue and in a
slot whose line goes to ``rdd_vsb`` as ``stg_chk_lookup_line``, so it reaches
the slot three cycles after its handshake at the earliest. A device read,
atomic or exclusive store has an engine of three states (idle, send, wait).
It starts when ``vsb_chk_drained`` is high and the fabric master counts
nothing outstanding for the checker, and the wait ends when that count is
zero again, which is how it goes out alone without watching response IDs.
Nothing is offered to ``rdd_rpl``. Every offer is also gated by
``rbk_split_q``, so the path stays silent in lockstep although the checker's
ports carry the main core's copy there.

``rdd_stg_fabric`` keeps a second AR register for the checker. The port shows
one of the two through a select formed from registers only, which stays on a
read until its handshake and otherwise gives the checker the port when the
main register is empty or held, or the last read was the main core's. A main
read that ``vote_hold`` keeps off the port in a cycle in which it has the
select leaves the port empty for that cycle, and the checker's read goes in
the next. That way the mismatch flags reach ``fab_arvalid`` alone and never
the select in front of the other ``fab_ar*`` outputs. While
``rbk_halt_req`` or ``err_uncorr`` is high, a register whose read is not the
one on the port is cleared and its read counts are taken back, as for a held
request. ``rbk_halt_req`` rises a cycle before halt at the ports and both
issue stages load nothing while it is high, so from the cycle halt rises
until resume no read first shows on ``fab_arvalid``. For example, at a switch
back with the main core's read waiting on the port and a checker read behind
it, the checker read is dropped in S and only the main core's read goes out.
A core write never waits in this way, because it enters only empty AW and W
queues and shows in the next cycle unless ``vote_hold`` keeps it off. The AW queue
takes the main core's special write, the checker's and released stores. A
flag picks between the two special writes, and the existing round robin then
picks between that winner and the store, both on ``*_aw_want``, so the rule
that a valid implies its want now holds for both cores. The outstanding
counts sit in ``rdd_stg_count``. The per-ID counts are kept for each core and
ID pair, and each core has its own totals, so ``core_idle`` and ``rd_room``
go to the main issue stage and the checker's pair to ``rdd_stg_chk_issue``.
Responses are routed by ID bit 4 into each core's R and B FIFOs, and the main
special engine snoops only responses with bit 4 clear. Write responses of
released stores leave on ``stg_rel_bvalid`` for ID 32 and on
``stg_rel_bvalid_chk`` for ID 48.

``rdd_stg_inv`` holds both invalidation FIFOs. Its ready is the registered
room of the named FIFOs, ANDed in the same cycle with the mask, so in split
mode a path runs from ``fab_inv_core`` to ``fab_inv_ready`` through three
gates. ``rbk_switch_busy`` clears both FIFOs and holds the ready high. The
bundle register gets its invalidation field forced empty from
``err_switch_start``, one cycle earlier, so each core's ``inv_valid`` is low
from the cycle its halt rises.

``rdd_vsb`` keeps one entry array and one data RAM and gives each half its
own record pipeline, tail register, staging FIFO and pointers. Its layout
follows ``rbk_split_q`` one cycle late. In D+1, while the two differ, every
pointer goes back to its base and both staging FIFOs are emptied, because
they can only hold stale copies then. The upper half's writers and its lookup line are
switched by the layout, so every entry keeps two comparators and one write
port. The RAM write and the release read each go to one half a cycle in
round-robin turns, skipping a half with nothing to do, and the two halves'
releases share the two-entry output queue in the order they were read. The
checker's tail closes in front of the cycle's records whenever every older
checker entry has been handed to the fabric, after each boundary record, and
from two cycles after ``rbk_switch_busy`` rises, which lines the halt up
with the last records in r2.

The space rule of each half changes in split mode. Instead of six
arriving stores it counts two for every port cycle that its own previous
two values allowed, plus two, and it credits two staging writes instead of
three while the other half has anything staged, in its tail register or in
its record pipeline. With the checker parked the main half keeps the
lockstep staging credit. The ``a_stage_max`` assertion checks the staging
bound in every simulation, and no proof covers split mode yet.

Split mode signals
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 12 12 10 44

   * - signal
     - from
     - to
     - timing
     - meaning
   * - ``stc_mode_req``, ``cfg_split_en``, ``cfg_split_pc``
     - stc
     - err, rbk
     - reg
     - ``MODE`` bit 0 as accepted, ``SPLIT_CFG`` bit 0 and ``SPLIT_PC``
   * - ``err_switch_start``, ``err_switch_split``
     - err
     - rbk, stc (start only), stg
     - reg, S
     - switch start pulse and its direction (1 to split)
   * - ``stc_st_busy``
     - stc
     - err
     - reg
     - a self-test runs or waits to start in lockstep: the boot test, a
       raised self-test halt request, or a request accepted from the second
       cycle after its access phase while ``rbk_split_q`` is low. No switch
       starts in the cycle after one in which it is high
   * - ``stc_switch_irq``
     - stc
     - err
     - reg
     - ``FAULT`` bit 4 with ``IRQ_EN`` bit 4, ORed into ``fault_irq``
   * - ``rbk_split_q``
     - rbk
     - stg, cmp, sig, ivl, vsb, err, stc
     - reg
     - the pair is in split mode; changes at the end of D
   * - ``rbk_switch_busy``
     - rbk
     - err, stg, stc, vsb
     - reg
     - from S+1 to R of a switch (R is the main core's resume at its
       port), both included
   * - ``rbk_switch_done``
     - rbk
     - stc
     - reg, R+1
     - a switch has resumed; sets ``FAULT`` bit 4 and counts ``CNT_SWITCH``
   * - ``rbk_chk_resume_pc``
     - rbk
     - stg
     - comb, with the restore fields
     - the checker's resume PC, ``SPLIT_PC`` when the switch goes to split
   * - ``stg_core_idle``
     - stg
     - rbk
     - reg
     - no core request of either core is outstanding at the fabric. A few
       gates after the count registers: it falls in the cycle after a core
       request is taken into the fabric master and rises in the cycle after
       the last response handshake, delivered or dropped
   * - ``stg_chk_rec_r1``
     - stg
     - vsb (also sig)
     - r1
     - the checker's records, taken by the checker's half in split mode
   * - ``vsb_chk_space_ok``, ``vsb_chk_drained``, ``vsb_chk_fence_hold``
     - vsb
     - stg
     - reg
     - the checker half's equivalents of ``vsb_space_ok``, ``vsb_drained``
       and ``vsb_fence_hold``, with the same timing from the checker's
       records; in split mode the main signals cover the main half only.
       ``stg`` ANDs ``vsb_chk_space_ok`` into the checker's ready register
   * - ``vsb_all_drained``
     - vsb
     - rbk
     - reg
     - both halves and the record pipeline empty, every write response in.
       High in c+1 when nothing is left after cycle c, so in the cycle after
       ``stg_rel_bvalid`` of the last store, and in the cycle after a discard
       that empties the buffer
   * - ``stg_chk_lookup_line``, ``stg_chk_lookup_next_line`` /
       ``vsb_chk_lookup_keep_hit``, ``vsb_chk_lookup_next_hit``
     - stg / vsb
     - vsb / stg
     - reg, reg and a mux / reg
     - line lookup of the checker's oldest waiting read in the checker half,
       answered like the main one
   * - ``vsb_rel_core``
     - vsb
     - stg
     - with ``vsb_rel_*``
     - core of the released granule, ID bit 4
   * - ``stg_rel_bvalid_chk``, ``stg_rel_berr_chk``
     - stg
     - vsb
     - reg
     - write response of the checker half's oldest released store
   * - ``vsb_wr_err_core``
     - vsb
     - err
     - reg
     - core of the store of ``vsb_wr_err_valid``, one bit (1 for the checker)
