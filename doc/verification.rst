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
after a rollback. The directed synthetic streams (``+case_stream``) retire two
records in every cycle with ready high instead, and ``+skew=1`` makes their
first retirement cycle take one record, so the pairs run one record out of
step.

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
       released store, and an invalidation generator. A test can close the
       AR or AW ready to hold a core request on the port, open it in a cycle
       of its choice and give that request's response a fixed latency. The
       model also fails a run in which ``fab_arvalid``, ``fab_awvalid`` or
       ``fab_wvalid`` falls, or its payload changes, before the handshake,
       unless the block is in reset. For split mode it drives
       ``fab_inv_core`` with masks taken from a hash of the invalidation
       count (so the mask changes no other random draw, and lockstep tests
       see random masks too), can let responses of different IDs pass each
       other (``reorder``), answers one core's device reads after a fixed
       latency, and can hold one core's released-store write response until
       an invalidation is taken
   * - ``rdd_tb_apb``
     - APB4 host tasks
   * - ``rdd_tb_fcu``
     - checks that every dual-rail pair is 10 or 01 in every cycle after the
       first reset and records the cycle of every edge
   * - ``rdd_tb_refmodel``
     - reference model, below
   * - stagger check in ``tb_top``
     - every ``chk_`` output of the block equals the ``main_`` output of two
       cycles earlier, counted as ``stagger_slip``, except from D of a switch
       to split up to D of the switch back (Split mode, below)

Reference model
---------------

The model keeps the main stream two cycles behind the port. In cycle c it
decides the events that count in c-1, in the order the interface gives: the
compare of that cycle (and any output mismatch classified in it), then the
close made by the main records of c-2 or the unmarked close of main cycle c-2,
then a drop for a short pool. The checker records of cycle c then close the
checker's signature at the same position, which is T of that interval. Every
close is predicted from the ports and compared with the design's close of the
same main cycle (``ivl_close_r2``) in both directions, so a missing, extra,
early or late close fails the run. That compare is the only signal inside the
design the model reads.

Marked closes follow the interval rules (length, 32 store entries, boundary
records, the move of a close past a boundary record in lane 1, no close
inside an instruction). The unmarked closes follow the conditions of the
interface for a main cycle M without retirement:

- held read: the model queues compared reads in the order of their checker
  AR handshakes. A read becomes the head 4 cycles after its handshake, or
  when the read before it is first valid on ``fab_arvalid`` or is answered
  from the log. The head is held in M when it is cacheable and its line holds
  a buffered store that retired by M-1 and whose write response was not taken
  before M-1;
- idle: the run of main cycles without retirement, counted through halts, has
  reached ``IDLE_CLOSE`` as written by M;
- stall: ``main_ret_ready`` is low and ``main_halt`` low in M+2 and no
  interval is pending.

Each also needs a record in the open merged interval whose newest record does
not carry the continued flag, and none is made while ``main_halt`` is high in M+1 or when M+1 is T+3 of a mismatch that starts a
rollback or is uncorrectable.

A requested self-test's halt is predicted from its ready hold. From W+2,
where W is the access phase of the ``CTRL`` write, ``main_ret_ready`` must be
low, except in every third cycle while the newest main record carries the
continued flag. The first cycle of the hold with ready low whose newest main
record does not carry that flag gives the halt three cycles later, and
``main_halt`` must rise at the port in exactly that cycle and nowhere else. A
request that waits for a rollback, resynchronization or switch back holds as
one whose access phase is R-1 of that resume. A self-test halt that no hold
predicted fails the run, and so does a predicted halt that does not come, so
every test that requests a self-test checks its halt cycle.

Ready is raised at most four times, in W+4, W+7, W+10 and W+13, and the model
keeps the cycle of every raise for the tests. If the newest main record is
still continued in W+14, the recovery target decides the request there. With a
recoverable target the halt is due in W+17 and the request falls back to a
rollback. Without one the request is dropped, so any later halt fails the run.
A rollback whose start cycle is W+14 or earlier takes the place of either
outcome, and the request then waits for its resume as above.

After a drop the model checks every ``STATUS`` read whose setup phase is W+14
or later. Bit 2 must still be 1 in W+14. From W+15 bit 9 must be 0 up to the
start cycle L of the next self-test, and bit 2 must be 0 up to the access
phase of the next request and 1 after it. Ready at the main core's port is
only counted, because ready can also fall for reasons that the model does not
follow here. Every cycle from W+16 to W+18 with ready low, outside a halt, a
rollback, the uncorrectable state and a new request's hold, counts in
``st_drop_ready_lows``, and the tests judge the count. The model also counts
the drops and the ``STATUS`` reads it checked after them.

A second request whose access phase is W+12 or earlier joins the waiting one
and is dropped with it. One from W+13 on waits for the decision in W+14, and
after a drop it has a hold of its own from its own access phase W', with bit 2
kept high for it. The model takes ``STATUS`` bit 3 to rise with
``fault_uncorr``. If it rises by W+14 the request is dropped as by an
uncorrectable pair and bit 9 is kept. A rise in W+16 or later leaves the drop
for want of a target, and for a rise in W+15 the test's ``STATUS`` read set up
in W+14 tells which rule applies.

The hold step sees a target two cycles after the cycle m in which its match
counts (T+2 of the interval), so in W+14 it sees a match that counted by W+12.
The interface ties the outcome to ``STATUS`` bit 4 as a read whose setup phase
is W+14 sees it, but it does not say from which cycle bit 4 shows a new match,
so the model cannot tell the outcome exactly when m is close to W+14. For a
match that counts from W+11 to W+14 it accepts either one: a halt in W+17 is
the fallback, and ready high in W+16 or no halt in W+17 is the drop. Each such
case counts as a loose decision, and the ``selftest_csr_run`` lines, which aim
at one outcome, report one as a missed case.

For the free count the model numbers every write (a record whose destination
is not none or x0) and keeps, for the live map and every checkpoint, the write
that holds each entry. A record reaches the counted live map four cycles after
it retires, a checkpoint three cycles after its close counts, and a
checkpoint that leaves (the old target on a match, or a dropped one) two
cycles after, or three when the close of that cycle takes its row. A group's
free count is its slots less the distinct writes held by the live map, the
target and the kept pending checkpoints, less the 16 slots of its prefetch
queues (8 in the reduced build), and never below zero. A drop for a short pool
is predicted in its exact cycle from the conditions of the interface, and a
drop by a full list at the close that finds the list full. For example, in
the reduced build with ``RESERVE`` 2 every group is short, so the newest
pending checkpoint is dropped two cycles after its close counts, once a
record has retired after it, while halt is low and no target move or drop
came in the four cycles before.

A predicted drop is checked through what it changes at the ports. Every test
that does not end uncorrectable reads ``CNT_VICTIM`` at its end and compares it
with the predicted drops. Every rollback must restore exactly the predicted
target, so a wrong checkpoint dropped moves the rollback. A drop also decides
whether the next match moves the target, which the store release check sees,
and it widens the open merged interval, which the unmarked closes see. The
testbench has no signal for the drop itself, so a drop made a cycle late that
changes none of these passes.

For every interval the model computes both CRC-64 signatures bit by bit and
the architectural state after its last record. A match moves the target, a
mismatch is classified in T+2 by the rules of the error table, and the model
then expects the fault output edge in T+3 and the main core's halt in T+4. For
the output compare it builds the seven compare groups from both cores' ports
and classifies any difference the same way. On a rollback it collects the
restore writes, checks their order, class and index, checks that they equal
the predicted target, checks ``resume_pc`` and ``resume_excl``, and measures
the rollback length as defined in the interface specification.

At the fabric port the model checks that every core request matches a checker
request that handshook in an earlier cycle, that core reads leave in the order
of their checker handshakes, that released stores leave in program order with
the predicted granule, mask and data (coalescing in the open tail only), each
after its interval matched and the target passed it, and the ordering rules
(line hold, fence, special requests alone at the target). It checks that
responses, invalidations and interrupts reach the main core unchanged and in
order, that abandoned responses are not delivered, and that replayed requests
are answered from the log. A response is abandoned when ``main_halt`` was
high in any cycle from its request's handshake at the main core's port until
the response reaches the fabric port, whenever the fabric accepted the
request (Requests accepted as halt rises). From T+3 of an uncorrectable classification no new
core request may start. Released stores that the fabric port had already
queued may still go out, so the model accepts up to two of them (the AW queue
depth) from T+3 on, each from an interval that the target had passed before
T+3, and fails a third.

From T+2 of every classified difference (an output or signature mismatch
outside self-test, whether recovered, an after-effect or uncorrectable) up to
the resume no new core request may be presented. The model classifies a
difference one cycle after its T+2, so it keeps the core read and the core
write first presented in each cycle and fails the run when one of them was
presented in the T+2 of a classified difference. From T+3 the rollback or
the uncorrectable state keeps the port blocked. A W beat pairs with the AWs
in their order, and the beat of a core write may go out inside the block
only when its AW went out before the block. Every run prints how many
differences blocked the port and in how many a head read that no store held
was kept back in T+2. ``rdd_top_chk`` checks the same block in both builds
(``a_vote_blocks_ar``, ``a_vote_blocks_aw``), taking the event from
``cmp_mismatch_q`` and the signature mismatch in the dual build.

The model follows the interface on two drop rules that are easy to misread.
A close drops a checkpoint only when the kept pending checkpoints
fill the list after the match of its cycle, whatever the number of pending
intervals. The model counts the two kinds of close where that differs from
counting pending intervals: a close that finds the list full of intervals but
not of kept checkpoints (a short-pool drop behind a mismatch), and a close
that finds the list full of kept checkpoints in the cycle of a match (the
match of a checkpoint that a full list dropped). Before the first target,
the tag lead of a short-pool drop is counted from the interval before the
first one, and the model counts the drops this stops that a lead counted
from the first interval would have allowed. Each count has a reduced-build
test that fails when it stays zero, and each outcome is checked through
``CNT_VICTIM`` and the release and close checks.

For a requested self-test the model takes the halt that the test raises,
waits until every core's ``halt_ack`` is high and computes the start cycle L
as the interface gives it (the later of three cycles after the last
acknowledge and two after the last pending compare). It classifies every
difference reported up to and including L, and drops those reported from L+1
until the test's resume without counting them. A recovery classified while
the cores are already halted for the test raises no new halt edge, keeps the
acknowledges already seen, and moves L to the test's next halt after the
resume. An uncorrectable classification drops the request. A fallback starts
its rollback in L+1 unless a difference classified up to L started one first.
That rollback runs like a recovered one with the acknowledges already in, so
E is L+2, but it expects no fault output edge and no record, takes no step of
the escalation window and leaves the target of the previous rollback as it
was. It counts in the model's rollbacks, which the tests compare with
``CNT_ROLLBACK``.

The model only checks that ``st_drained`` never claims an old store has
drained. Its exact latency (three cycles at the main port, five at the
checker's) is asserted in every top-level run of ``make test`` by
``a_drained_falls_after_store`` and ``a_drained_falls_only_after_store`` in
``dv/checkers/rdd_top_chk.sv``. The same checker holds the full builds' tag
lead in ``a_full_tag_lead``: while ``rdd_ivl`` takes compares, the open tag
leads the target by at most 9 in the dual build and 10 in the triple build.
The dual figure is the largest lead at which the tag room keeps the ready
high, so in every top-level run the assertion checks that the full dual build
does not stall for tag room outside a recovery.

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
     - synthetic stream whose bodies rewrite all 48 even entries, ``RESERVE``
       80, corruption once a checkpoint was dropped
     - a drop without a mismatch (known failure, see the limits below)
   * - ``merge_burst``, ``merge_burst_main``
     - bursts of fences that close an interval every cycle, one fence
       corrupted in the checker or the main core
     - closes behind the mismatch that find four pending and merge, exact
       drop count in ``CNT_VICTIM``, rollback to the exact target
   * - ``cov_close_moved``
     - ``mmio`` program with 40-instruction intervals
     - a length close moved past a boundary record
   * - ``reduced/merged``, ``reduced/older_target``,
       ``reduced/older_target_late``
     - reduced build, synthetic stream with stores, ``RESERVE`` 2, a
       corruption at a fixed instruction after a short-pool drop
     - drops by a short pool, a match of a dropped checkpoint, rollback to a
       target older than the newest match
   * - ``reduced/merge_burst``
     - the fence bursts in the reduced build, ``RESERVE`` 0
     - a drop by a full list, exact drop count
   * - ``reduced/held_merged``
     - reduced build, synthetic stream with probe stores on lines of their
       own, each read back after a few records without stores
     - a read held behind the store of an interval whose checkpoint was
       dropped is released after a close and a match, without a hang
   * - ``reduced/held_dropped``
     - reduced build, ``RESERVE`` 1, a stream that writes no register, with
       one probe store in each length-closed interval and, after the close,
       records without stores and a load of the probe line
     - the store's checkpoint is dropped and the read is held with no store in
       the open interval, a held-read close frees it, retirement ready never
       falls and no slot-stall close happens
   * - ``reduced/doorbell_dropped``
     - the same with a store as the last record of a length-closed interval,
       four records without stores and a 300-cycle wait, ``IDLE_CLOSE`` 40
     - the idle close releases the store behind the dropped checkpoint while
       the core still waits
   * - ``reduced/pending_full_dropped``
     - reduced build, fence stream (40-record segments ending in a boundary,
       a fence, two records and three boundary and fence pairs, no stores),
       every entry written, one checker instruction corrupted in an interval
       whose checkpoint the short pool drops
     - two closes behind the mismatch, the second finding two pending
       intervals but one kept checkpoint, no drop by it, exact drop count
   * - ``reduced/rows_full_at_match``
     - the fence stream with four pairs and no register written, so four
       closes come in consecutive cycles
     - a close that finds both rows kept in the cycle of the match of a
       checkpoint dropped by a full list, and drops, exact drop count
   * - ``reduced/lead_no_target``
     - the watermark stream with 100-record segments and one store each, no
       register written, length closes from reset
     - short-pool drops of intervals 0 to 4 with no target, interval 5 kept
       and made the target, so its match releases the stores before it,
       exact drop count
   * - ``reduced/watermark_at_mismatch``
     - reduced build, segments of 34 records and four stores with 32-record
       intervals, every entry written, one checker record corrupted
     - the close at the fourth store counts in the cycle the interval before
       it is classified (design close and fault output against the store's
       retire cycle), recovered
   * - ``reduced/watermark_no_target``
     - the same with 38-record segments and one entry written in each parity
       group, so there is no recovery target
     - the same coincidence, uncorrectable, nothing released after it
   * - ``hidden_state``, ``hidden_state_broken``
     - core models with a 16-line instruction cache (20-cycle miss) that the
       corrupted core's wrong path fills before its halt, ``dc_inv`` resets
       it, or the checker keeps it in the broken variant
     - recovery with equal cache state at the resume, or the pair leaves step
       after the resume and is declared uncorrectable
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
   * - ``trap_replay``
     - ``buserror`` program, whose device read gets SLVERR and traps with the
       device flag on the trap's first record, a mismatch right after the
       trap and one right after the next device read
     - two rollbacks, the log answers the trapped read with SLVERR and the
       next read from its own entry, each device read reaches the device
       once, never uncorrectable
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
   * - ``st_start_cmp``
     - seven self-test requests, each with a checker output of one compare
       group changed while the cores are halted, so its T+2 is the test's
       start cycle L
     - each classified as the model predicts (recovered, a rollback with the
       acknowledges already in), then the self-test runs after the resume and
       passes. Restore against Spike after every rollback, counters and the
       first record
   * - ``st_start_sig``
     - the checker's copy of the interval that the stall close of the
       self-test's ready hold takes (main cycle H-3) corrupted, so its compare
       comes in H+1, while the test waits (no compare can fall in L)
     - rollback from H+2 before the test starts, the test after the resume
   * - ``st_start_late``
     - as ``st_start_cmp``, one cycle later (L+1)
     - not classified, not counted, the test's first step fails (``ST_RESULT``
       0x17E, a latent record with source 11)
   * - ``selftest_inside_csr``
     - up to 40 self-test requests at stepped leads before the two-record FP
       instructions of ``copysum`` (the triple build has the same line)
     - no halt between the records of one instruction unless the model
       predicts a fallback, Spike's final state
   * - ``selftest_inside_pause``
     - a synthetic stream that pauses for 40 cycles between the two records
       of a CSR instruction while a self-test is requested, 12 requests
     - ready raised four times, then the halt in W+17 inside the instruction
       and a rollback first where a recovery target exists, and the drop
       where none does, with no halt and ``st_drop_ready_lows`` zero.
       ``CNT_ROLLBACK`` counts the fallbacks, ``STATUS`` bit 9 is low after
       the last request only when it was dropped, no fault output, the
       stream's final state. The committed seed gives 9 fallbacks and 2
       drops. Fails on the RTL of commit 48bf825
   * - ``selftest_csr_run``, ``selftest_csr_run_count``
     - ``csr_run`` stream: 95 records that write every entry, then 400 CSR
       instructions of two records, retired two a cycle and one record out of
       step, so every open cycle holds the last record of one instruction and
       the continued first record of the next. ``IVL_LEN`` 32,
       ``ESC_COUNT`` 2, ``CTRL`` written with its access phase in cycle 139.
       Both lines are in ``top``. The first is in ``top3`` too, where the
       request follows the same 178 retired records (cycle 211), because the
       triple build's boot self-test ends later
     - raises in W+4, W+7, W+10 and W+13 only, ``main_halt`` in W+17, no test
       in L and a rollback from L+1 that resumes in E+56 with E = L+2,
       ``CNT_ROLLBACK`` still 0 in a read whose setup phase is in L+1 and 1
       in one whose setup phase is in L+2 (below),
       ``STATUS`` bits 1 and 2 during it, no record, no ``FAULT`` bit and no
       fault output edge. The self-test halts again in R+4 and passes. A
       value flipped in the first main instruction after it rolls back to
       the same target and is recovered, so the fallback counted neither for
       escalation nor as the previous rollback. Every entry of every core
       equals the model's live state at the end
   * - ``selftest_csr_run_third``
     - the same stream with 60 CSR instructions, the request placed so that
       the last one ends at the third raise (``top`` and ``top3``)
     - raises in W+4, W+7 and W+10, ``main_halt`` in W+14, no rollback
   * - ``selftest_csr_run_no_target``
     - 40 entry records, one record of skew (``+skew=1``) and 60 CSR
       instructions before the other entries are written, so no checkpoint
       holds every entry. The request is placed so that the run's last
       record retires in W+24 (``top`` and ``top3``)
     - raises in W+4, W+7, W+10 and W+13 only, then the drop: no
       ``main_halt``, ready high from W+16 to the end of the run, ``STATUS``
       bits 2, 3, 4 and 9 low and bit 10 high in a read set up in W+15,
       bits 2, 4 and 9 still low after the run, ``ST_RESULT`` still 0x17F.
       A second request halts in W+5 and its self-test passes, no rollback,
       and every entry of every core equals the model's live state at the
       end. Fails on the RTL of commit 48bf825 in both builds
   * - ``selftest_csr_run_no_target_w14``
     - as ``selftest_csr_run_no_target``, with the first ``STATUS`` read set
       up in W+14
     - ``STATUS`` bits 2, 9 and 10 high and bit 4 low in that read, the rest
       as in ``selftest_csr_run_no_target``. Fails on the RTL of commit
       48bf825
   * - ``selftest_csr_run_late_target``
     - the stream of ``selftest_csr_run`` with ``IVL_LEN`` 64, so the first
       checkpoint that holds every entry closes after record 160. The
       request follows 152 retired records, so the match counts during the
       raises (W+8 in ``top``, W+9 in ``top3``), clear of the loose window.
       ``ESC_COUNT`` 2 and ``CNT_ROLLBACK`` read in L+2 (``top`` and
       ``top3``)
     - ``STATUS`` bit 2 high and bit 4 low in a read set up in W+2, both
       high in one set up in W+14, raises in W+4, W+7, W+10 and W+13 only,
       ``main_halt`` in W+17, then the fallback and the checks of
       ``selftest_csr_run``, with ``STATUS`` bit 4 high in its rollback. A
       run whose match does not count from W+3 to W+10 is a missed case
   * - ``selftest_csr_run_target_after``
     - the stream of ``selftest_csr_run_late_target`` with the request
       after 142 retired records, so the target's match counts after W+14
       while the run still retires (``top`` and ``top3``)
     - the drop and its checks as in ``selftest_csr_run_no_target``, except
       that ``STATUS`` bit 4 is high after the run. The later target brings
       neither a halt nor a fallback. A run without such a target is a
       missed case. Fails on the RTL of commit 48bf825 in both builds
   * - ``selftest_csr_run_join_w12``
     - the stream of ``selftest_csr_run_no_target`` with a second request in
       W+12 (``top`` and ``top3``)
     - one drop only: raises in W+4, W+7, W+10 and W+13, no halt, ready high
       from W+16 to the end of the run, ``STATUS`` bits 2 and 9 low from a
       read set up in W+15. A third request halts in W+5 and passes
   * - ``selftest_csr_run_own_w13``
     - the same with the second request in W' = W+13 (``top`` and ``top3``)
     - ready every cycle from W+2 to W'+13, bits 2 and 10 set and 3 and 9
       clear in a read set up in W+15, four raises from W'+4 and the drop in
       W'+14 with its checks, then a third request that halts in W+5. Fails
       on the RTL of commit d00663d in both builds (ready high in W'+3)
   * - ``selftest_csr_run_own_w14``
     - the same with the second request in W' = W+14 (``top`` and ``top3``)
     - raises in W'+4 and W'+7, the halt in W'+11, the test passes with
       bits 9 and 10 set again, no rollback, the model's live state at the
       end. Fails on the RTL of commit d00663d in both builds (ready high in
       W'+2, halt in W'+9)
   * - ``selftest_csr_run_own_w15``
     - the same with the second request in W' = W+15 (``top``)
     - ready high in W+16 only between the holds, raises in W'+4 and W'+7,
       the halt in W'+11
   * - ``selftest_csr_run_uncorr_w14``
     - the no-target stream with a one-cycle difference in the checker's
       ``halt_ack``, so ``fault_uncorr`` rises in W+14 (``top`` and ``top3``,
       where the difference comes a cycle earlier)
     - four raises, bit 3 in the read set up in W+14, then bits 3, 9 and 10
       set and bit 2 clear, no test, ``ST_RESULT`` still 0x17F, the last
       record uncorrectable with source 18
   * - ``selftest_csr_run_uncorr_w15``, ``selftest_csr_run_uncorr_w16``
     - the same with ``fault_uncorr`` rising in W+15 (``top``) or W+16
       (``top`` and ``top3``)
     - the read set up in W+14 shows bit 2 and not bit 3, and bit 9 falls
   * - ``selftest_after_rollback``
     - a self-test requested during a rollback, every ``restore_ack`` at
       least 12 cycles after the resume
     - ``main_halt`` at the port in R+4, before the restore acknowledges
   * - ``st_after_boot_1`` .. ``st_after_boot_10``
     - a self-test request whose access phase is 1 to 10 cycles after the
       boot self-test ends, with the cores' boot acknowledge held until the
       new halt (below)
     - the test waits for fresh acknowledges, passes, and resumes the pair
       with the live PC. Registers, records and counters untouched, Spike's
       final state
   * - ``halt_accept_*``
     - a core request held at the fabric port and accepted in the cycle
       ``main_halt`` rises, its response returned while halt is high or
       after it falls (below)
     - the response never reaches the cores, a device, atomic or exclusive
       result is answered from the log, Spike's final state
   * - ``hold_fill``, ``hold_device``, ``hold_atomic``, ``hold_excl``
     - a line fill, device read, atomic or exclusive store loaded into the
       fabric master in T+1 of a checker mismatch in the acknowledgement or
       invalidation group (below)
     - the request never shows at the fabric port before the resume, its
       reissue reaches the fabric once, Spike's final state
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
   * - ``split_close``
     - doorbell stream of 102-record segments with two stores, whose last
       record is the continued first record of a CSR instruction, a 40-cycle
       pause after it and after the record that ends the instruction, a line
       fill of the last store's line in the first pause, ``IDLE_CLOSE`` 8
     - no unmarked close between the records of one instruction, the held
       close in the pause after it, fill data equal to the store

The interface gives the cycle from which a register holds a new value, and
for writes it says which reads see them. We take the value of a register in
cycle c to be what a read whose setup phase is in c returns, so a counter
that counts in L+2 shows in a read set up in L+2 and not in one set up in
L+1. ``selftest_csr_run`` and ``selftest_csr_run_count`` check both sides.

Self-test right after boot
~~~~~~~~~~~~~~~~~~~~~~~~~~

Software may request a self-test at any time after the boot self-test, so
the ``st_after_boot_*`` lines of ``top`` and ``top3`` place the request as
early as it gets. The boot self-test ends in cycle B, in which ``main_halt``
falls without a resume pulse, and the access phase of the ``CTRL`` write
falls in B+1 to B+10. The APB setup phase of B+1 comes before B can be seen,
so the test boots once to measure B from the release of ``rst_n``, resets the
block and the cores while the fabric is idle, and boots again with the write
timed from the first boot. It fails if the second boot ends in another cycle.

With ``+boot_ack_hold=0`` each core model raises ``halt_ack`` for the boot
halt in its first cycle out of reset, so the acknowledge is steady before
the compare starts, and keeps it high after halt falls at its port until it
sees halt again. It drops it in the next cycle and raises it again after its
drawn delay. The core contract has a core hold ``halt_ack`` until resume and
drop it no later than its ``restore_ack``. The boot halt ends without a
resume pulse and no ``restore_ack`` is owed after it, so the interface gives
no limit, and we take the longest hold the core model can make while still
giving a fresh acknowledge. ``+boot_ack_hold=N`` holds it for N cycles
instead. Every other test keeps the boot halt unacknowledged.

The reference model counts a halt acknowledge only once that core's
``halt_ack`` has been low, or its ``restore_ack`` has pulsed, since halt last
fell at its port. It finds L from these fresh acknowledges and fails a
self-test resume before L+2, and a core model fails a resume that reaches it
before it has acknowledged the halt. These two checks hold in every test.
After the early self-test the test reads ``STATUS`` (done and passed, no
self-test, rollback or uncorrectable bit), ``ST_RESULT``, ``FAULT``, both
records and the mismatch, rollback and latent counters, and in the triple
build ``ST_VOTE``, ``CORES`` and ``CNT_RESYNC``. Every core must have seen
one resume without restore writes. A second self-test is requested 2,000
cycles later, and the early one must take the same number of cycles from L
to its resume, because a requested self-test runs the same sequence every
time. The program must end on Spike's state with no fault output raised. A
core whose boot acknowledge was already low when the new halt reached it
makes the run a miss.

On the RTL of commit d9179b7 every one of the 20 lines failed. In the dual
build the self-test started in the cycle its halt reached the main core, on
the acknowledges the cores still held, and resumed the pair 0 to 28 cycles
after L where the later self-test took 38. With the request 1 to 3 cycles
after boot the resume came before L, and once before the main core had
acknowledged the new halt. In the triple build the early self-test took 71
to 100 cycles from L to its resume against 109, and with the request 1 or 2
cycles after boot ``ast_start_after_boot`` stopped the run. No run showed a
self-test miss, a fault output or a wrong final state, so only the
start-cycle checks above see the fault. With the sequencer of commit 43a642e,
which counts an acknowledge after the first halt fall only once it has been
low at the port, the early self-test of every line takes 38 cycles (dual
build) or 109 cycles (triple build) from L to its resume, as the later one
does.

``top3/st_after_boot_9`` then failed on a fault of the reference model. In
its second self-test the fabric port accepted a line fill in the cycle
``main_halt`` rose (cycle 2426 of the committed seed). The fill came back
while halt was high and the block flushed it, as the interface requires, but
the model kept it for the main core and expected every later fill one
response late. The model then dropped every beat that reached the fabric
port while the main core's halt was high, and all 20 lines passed (Triple
build, Latest suite runs). It still expected the response if it came back
after halt fell, which the next section settles.

Requests accepted as halt rises
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cores abandon every request they issued before a halt, so its response
must never reach them, even when the fabric accepts the request in the cycle
in which halt rises and the response comes back after halt falls
(interface, Fabric port). The ``halt_accept_*`` lines of ``top`` and ``top3``
build that case on purpose. The fabric model keeps its AR ready low (its AW
ready with ``+atomic``) until a core request waits on the port and raises it
in the first cycle in which ``main_halt`` is high, so the request is accepted
there. ``+gate_latency`` then returns its response after 2 cycles, while halt
is still high (``_high``), or after 400, once halt has fallen (``_low``). A
line whose request is not accepted in the halt cycle, or whose response
comes on the other side of the halt fall, ends as a miss.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - lines
     - halt
     - held request
   * - ``st_high``, ``st_low``
     - requested self-test
     - line fill of ``sort``
   * - ``rb_high``, ``rb_low``
     - rollback, the checker's ``halt_ack`` flipped for a cycle (in ``top3``
       the main core's)
     - line fill of ``sort``
   * - ``resync_high``, ``resync_low`` (``top3`` only)
     - resynchronization, the checker's ``halt_ack`` flipped
     - line fill of ``sort``
   * - ``uncorr``
     - uncorrectable, the checker's ``halt_ack`` flipped with ``ESC_COUNT`` 1.
       Halt never falls, so only the response while halt is high exists
     - line fill of ``sort``
   * - ``dev_st_high``, ``dev_st_low``, ``dev_rb_low``, ``dev_resync_low``
     - as above, the ``resync`` lines in ``top3`` only
     - device read of ``mmio``
   * - ``amo_st_high``, ``amo_st_low``, ``amo_rb_low``, ``amo_resync_low``
     - as above, the ``resync`` lines in ``top3`` only
     - an atomic or exclusive store of ``lock`` (its AW)

The reference model takes such a response as abandoned (Reference model),
so a device, atomic or exclusive result reaches the main core only as a log
answer. It counts beats per ID, so a response that the block passes on
anyway makes every later beat of that ID one response late and fails the
run, and the core models fail a response that they do not expect.

Before this rule the model expected the response of a request accepted in
the halt cycle when it came back after halt fell. ``top3/halt_accept_st_low``,
``_resync_low`` and ``_rb_low`` then failed with 1,047 to 1,094 model errors,
about one for every later fill beat, while the core models found nothing and the
program ended on Spike's state. So the block had dropped the late response,
as the rule now says.

With the model as it now stands, ``RDD_JOBS=1 RDD_COVERAGE=0 make test
NAME='top3/.*'`` passed all 102 lines on commit 5210f0b (built with one
comment of ``tb_top.sv`` already as in a393c5f), and the same
command with ``NAME='top/.*|top3/halt_accept_.*_high|reduced/.*|reduced3/.*'``
on commit a393c5f passed 86 lines, with ``top/merged`` as its one known
failure. The unit tests, ``make coverage``, ``make formal``,
``make mutants`` and ``make sweep`` were not run for this change.

Requests loaded in T+1 of a mismatch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

No new core request may be presented at the fabric port from T+2 of a
classified difference until the resume (interface, Fabric port). The hardest
case is a request that the fabric master loads in T+1, where the load was
decided before the mismatch flags reach it. The ``hold_*`` lines of ``top``
build that case for a line fill of ``copysum``, a device read of ``mmio``,
and an atomic and an exclusive store of ``lock``.

The interface gives a read's head cycle (A+4 for a checker handshake in A)
but not the cycles that the fabric master takes after it, and none for a
special request, so the test measures them first. Before any fault it takes
the first four requests of the kind and keeps the fewest cycles from the
main core's handshake h to the first show at the fabric port as the lead d.
Each try then waits for the next request of the kind with a target that a
rollback may return to, and flips the checker's ``halt_ack`` (``hold_fill``,
``hold_excl``) or its ``inv_ready`` while an invalidation is valid
(``hold_device``, ``hold_atomic``) in T = h+d-2. The retirement valids are
never live then, because the request does not retire before its response,
and the core has no other request in flight for the AR, AW or W groups. A
try counts as the case when all of these hold:

- the request has not shown by T+1 and, for a read, every older compared
  read has, with no store or fence holding it in its head cycle or in T+1;
- for a device read, atomic or exclusive store, the model has the target at
  the boundary before it, every store acknowledged, no core request
  outstanding and no logged answer waiting by its head cycle;
- the AR (or AW) port is not stalled in T+1;
- the model classifies the difference in T+2.

Other tries are plain rollbacks, and after 40 of them the line is a miss.

The reference model fails a request shown in T+2 (Reference model). The test
also counts the request's shows at the fabric port from T+2 up to the resume,
which must be none, and from its reissue at the main port to the main core's
response, which must be one, and the program must end on Spike's state.

On the RTL of commit 91a00d6 the first try of every line was the case, with
leads of 7 (fill), 10 (device read) and 9 cycles (atomic, exclusive store),
and all four lines failed. The request showed in T+2, so the model reported
a new core read or write presented in T+2 of a classified difference,
``a_vote_blocks_ar`` or ``a_vote_blocks_aw`` fired in the same cycle and
stopped the run. With ``+verilator+error+limit+1000`` the runs went on. The
device read, atomic and exclusive store were logged when they showed, so
the reissue was answered from the log and never reached the fabric, the fill
went out a second time after the resume, and every program still ended on
Spike's state. These lines are not in ``dv/known_failures.txt`` and wait for
the fabric master to hold such a request.

With the block checked in the dual build, ``RDD_JOBS=2 RDD_COVERAGE=0
dv/run_tests.sh`` on the same RTL passed every other line of ``top`` (66,
with ``top/merged`` as its known failure), all 12 lines of ``reduced``, the
``vote_*`` lines and ``outvote_at_head`` of ``top3`` (26) and all 4 lines of
``reduced3``. No existing line presents a core request in T+2 of a classified
difference. The other ``top3`` lines, the unit tests, ``make formal`` and
``make mutants`` were not run for this change.

Unit pairs
~~~~~~~~~~

A few corners sit between two checkpoint-side units and need both RTL units
in one testbench, with the rest of the block replaced by a small model of its
timing. Each test takes its expected outcome from ``interface.rst``. Those
that fail on the current RTL are listed in ``dv/known_failures.txt``.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - test
     - stimulus
     - expected
   * - ``unit/ivl_err``
     - ``rdd_ivl`` and ``rdd_err``. A recovered output mismatch, then 0, 1,
       255 or 256 target moves that each retire an instruction, then a second
       one. Also an output mismatch classified in the cycle in which a match
       moves the target, then a second one with nothing retired in between
     - the second fault is uncorrectable (repeated target) exactly when no
       instruction retired since the first rollback's target. In the
       same-cycle case the first record carries the matched interval's tag,
       and a mismatch beside the first match after reset is recovered
   * - ``unit/rbk_boot_ack``, ``unit/rbk_boot_ack_triple``
     - ``rdd_rbk`` with core models in the dual and the triple build. The
       cores hold the boot halt's acknowledge for 0 to 30 cycles after halt
       falls at their ports, or raise it only in that cycle. A self-test
       halt, a rollback or a resynchronization starts 1 to 8 cycles after
       halt falls, and a rollback follows later in the run
     - ``rbk_halted`` rises two cycles after the last core acknowledges the
       new halt at its port, the discard and the resume come at their fixed
       offsets from the end of the halt wait as the interface counts it, and
       the pair is never reported halted, restored or resumed while a core
       runs. Both tests fail without the change to boot acknowledges
   * - ``unit/rbk_stc``, ``unit/rbk_stc_triple``
     - ``rdd_rbk``, ``rdd_err`` and ``rdd_stc_test`` with core models, in the
       dual and the triple build. A self-test request and an output mismatch
       0 to 15 cycles later, then either a second mismatch after the discard
       or nothing more. Then a difference in every compare group and in a
       signature compare, in each trailing core's and the main core's copy,
       reported in the start cycle L that the interface gives (three cycles
       after the last halt acknowledge), once followed by a second difference
       in L+1, and once with no target
     - a mismatch reported up to L is recovered and a later one is masked,
       every recovered rollback makes the second mismatch uncorrectable, and
       the self-test never runs beside a rollback but passes after its
       resume. At least one offset must start the rollback while the halted
       pair waits for the test. A difference in L is recorded with its source
       and core and counted, starts a rollback or a resynchronization (the
       L+1 difference is an after-effect), or without a target makes the pair
       uncorrectable and drops the request. After a recovery the test starts
       by the same rule, and nothing it injects is counted
   * - ``unit/rbk_split``
     - ``rdd_rbk`` and ``rdd_err`` with models of both restore ports (the
       checker behind the delay line in lockstep and beside the main core in
       split mode), the pool reads and a pending list that takes compares as
       ``rdd_ivl`` does. Switches in both directions with halt and restore
       acknowledges from 1 to 64 cycles, pending intervals compared before
       and after the second halt acknowledge, a pending interval that
       mismatches 3 cycles before to 7 cycles after it with and without an
       output difference behind it, a difference in S, drain waits, core
       requests outstanding into lockstep, differences in split mode, a
       rollback started in W+1, W+2 and before the write, a requested
       self-test, a second write during a switch, a difference after A, a
       double-bit error in the restore, halt and restore acknowledge
       timeouts of either core in both modes and write errors of both cores
     - S, A, D and R as the interface gives them from the logged
       acknowledges, pending list, idle and drained inputs, every cycle of
       the schedule, length 56 in every switch, the halt and resume at each
       port, the mode, ``mode_split`` and the switch status, the restored
       target and both resume PCs. Every pending mismatch is recovered with
       ``ESC_COUNT`` 1, the younger result does not move the target, the
       counters move as classified, split-mode differences are not counted,
       the uncorrectable cases never resume or change the mode again, and
       each timeout comes at the deadline of that core's port
   * - ``unit/resync``
     - triple build: ``rdd_ivl``, ``rdd_err``, ``rdd_rbk`` and ``rdd_cmp`` with
       models of three staggered restore ports, the pool reads and the
       signature compares of each close. A checker and a third core outvoted
       on an output with prompt, late and already seen halt acknowledges, a
       continued record on the main port in S, a no-majority signature of a
       pending interval in S+2, a difference after the halt wait, the main
       core outvoted, no majority, an outvote without target, two trailing
       cores outvoted in one cycle, and two outvotes with ``ESC_COUNT`` 2.
       The mask edges with ``rdd_cmp`` voting on three copies: the checker's
       AW copy differs in votes reported in S-1, S and S+1 (and S-1 and S with
       ``ESC_COUNT`` 2), in S-1 and S beside a no-majority signature in S, and
       from S+12 on through the resume
     - resynchronization start in T+3 naming the core, the mask from S to
       the main resume, the close in S+2 and the target on it, 62 cycles
       counted as the interface says (resume in S+62 when the acknowledges
       were already in), the continued case as a rollback counted in S+4,
       the first difference recorded with core 3 and counted as a rollback
       with an after-effect behind it, uncorrectable after the wait, a
       rollback for the main core outvoted, no majority or two trailing
       cores, source 18 without a target and source 16 on the second outvote.
       On the edges, one vote event and one resynchronization with nothing
       else counted, the signature alone as the first difference in S
       (source 8, core 3), and the first classified vote reported in the
       cycle after ``main_resume``, uncorrectable with core 1. The output
       mask reaches ``rdd_cmp`` from S to the cycle before ``main_resume``
   * - ``unit/ivl_vsb``, ``unit/ivl_vsb_reduced``
     - ``rdd_ivl`` and ``rdd_vsb`` in the full and the reduced build. A run of
       8 to 39 retirement cycles that each retire a fence and the next
       boundary record, then a store in an interval that never closes. Then
       runs of 8 to 23 cycles that each retire a boundary record and the
       fence it announces, ending in a boundary record with its device store
       (a doorbell) and a wait, with ``cfg_idle_close`` at 1. Records wait while
       ``ivl_tag_room``, registered as ``rdd_stg`` does, holds the port's
       ready low
     - the store is never released, every doorbell is released by its idle
       close, and the open tag never leads the target by more than 14
       (``a_tag_lead`` and the testbench's own count). The port's ready
       equals the tag-room rule (low for a lead of more than 9), applied by the
       testbench to its own pending list, in every cycle. The full build
       drops no checkpoint and never stalls. The reduced build stalls in
       every fence run of 16 or more, and some doorbell run must reach a
       lead of exactly 14
   * - ``unit/rcm_ready``
     - ``rdd_rcm`` and ``rdd_cps``. Every entry written twice with a
       checkpoint between, then 1,500 cycles of two writes into the even group
     - the slot ready never falls in the full build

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
   * - ``switch_to_split``, ``switch_to_lockstep``
     - 56 in every switch, as the rollback
     - every switch of the ``split_*`` lines
   * - ``split_stall_percent``
     - under 3
     - ``split_stall`` (main core in split mode, checker parked)
   * - ``split_stall_main_both``, ``split_stall_chk_both``
     - measured only
     - ``split_stall_both`` (both cores run the stall workload)

Design review cases
-------------------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - case
     - test
   * - 1
     - ``program_idle_close`` and the end of every program (idle close),
       held-read closes in the ``program_*`` runs, each predicted by the model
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
     - ``hidden_state``, ``hidden_state_broken``
   * - 2.3
     - ``device_replay``, ``device_replay_repeat``
   * - 2.4
     - ``selftest_device``
   * - 2.5
     - ``excl_replay``
   * - 2.6
     - ``reduced/held_dropped`` (held-read close), ``reduced/doorbell_dropped``
       (idle close), ``reduced/held_merged`` (slot-stall close)
   * - S1
     - ``split_wrap``
   * - S2
     - ``split_tail``, and the end of every ``split`` program run
   * - S3
     - ``split_stall``, ``split_stall_both``
   * - S4
     - ``split_mismatch_before``, ``split_mismatch_at``, ``split_mismatch_after``
   * - S5
     - ``split_inv_hold``

Coverage
--------

Every simulation of ``make test`` is built with Verilator's line, expression
and user coverage, so one run gives both its verdict and its coverage data
(``NAME.dat`` beside its log in ``build/sim``). ``make coverage`` runs no
simulation. It merges the data of the last ``make test`` with
``verilator_coverage`` and checks it with ``dv/coverage/report.py``. The list
of runs comes from ``dv/run_tests.sh --list``, so every suite that the runner
builds counts (``unit/``, ``top/``, ``reduced/``, ``top3/``, ``reduced3/`` and
any suite added later). The check fails when a run's data is missing or older
than any file under ``rtl/`` or ``dv/`` that a build reads. With
``RDD_COVERAGE=0``, ``make test`` builds without coverage, which is quicker
while a test is being written. It leaves no data, so ``make coverage`` fails
after it. Only files under ``rtl/`` count, without the macro simulation models.
``dv/coverage/scope.vlt`` switches the counters off in the testbench and the
checkers, which shortens the runs and leaves only the cover points there. The
report gives three figures for each unit (the folder under ``rtl/``) and for
the whole RTL:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - figure
     - what counts
   * - lines
     - a source line is covered when every line and branch point on it was hit
   * - branches
     - every decision arm that Verilator records: the if and else arms
       (including the empty else), both arms of ``?:``, the arms of if-else-if
       chains and every case item including ``default``
   * - expression terms
     - every point on Verilator's ``v_expr`` page, in ``assign`` statements as
       well as in processes

Plain ``assign`` statements carry no line points, and only their ``?:``
operators carry branch points, so expression coverage is what reaches most of
the continuous logic. Verilator splits each logical expression into the minimal
conditions that decide its value and counts each one. For example
``assign rdd_vsb_pop = vsb_rel_valid & stg_rel_ready;`` gives three terms:
``(vsb_rel_valid==0) => 0``, ``(stg_rel_ready==0) => 0`` and
``(vsb_rel_valid==1 && stg_rel_ready==1) => 1``. A term is covered when its
condition held at least once. Terms are summed over instances and runs, and a
term of a generate loop or of one build carries its own index or width in its
text (``i[1:0]`` in the reduced build, ``i[3:0]`` in the full one), so it
counts separately. Expressions beyond Verilator's ``--coverage-expr-max`` limit
get no terms. We keep that limit at its default. Toggle coverage is not
measured.

The limit is 90% of all of ``rtl/`` for each of the three figures, and 90% of
the lines and of the branches of each unit on its own, so a unit under the bar
fails the check with its figures even when the RTL as a whole is above it. The
check also fails on a run without coverage data (except a listed known failure,
because a failing test stops in ``$fatal`` and writes none), on a run whose
data holds no expression terms, on an exclusion whose quoted source line has
changed or that matches no point, and on an unhit cover point without a waiver.
``build/sim/coverage/uncovered.txt`` lists every uncovered line, branch and
term.

Exclusions and waivers are in ``dv/coverage/exclusions.txt``, one a line, each
with the source line it applies to and its reason:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - form
     - drops
   * - ``line FILE:LINE | TEXT | REASON``
     - every point of the line, its expression terms included
   * - ``branch FILE:LINE ARM | TEXT | REASON``
     - one arm (if, else, elsif, case, cond_then, cond_else)
   * - ``expr FILE:LINE TERM | TEXT | REASON``
     - one term, written as in ``uncovered.txt``
   * - ``cover NAME | REASON``
     - waives a cover point

The line exclusions drop the bodies of constant functions, which run only at
elaboration: the CRC row function of ``rdd_sig_acc`` and the group field
functions of ``rdd_cmp``, whose never-run case items had held ``rdd_cmp`` at
68.3% of its lines. The expression exclusions fall into these groups:

- Constants decide half of some terms. The CRC restart term of
  ``rdd_sig_acc`` combines a per-row constant with a data bit (one line), and
  the entry parity in ``rdd_rcm`` uses bit 0 of ``RDD_FP_BASE`` and
  ``RDD_CSR_BASE``, which is 1 in both builds (4 terms).
- In the pool, a restore read never meets a new or held write
  (``a_read_when_idle`` in ``rdd_cps_chk``), and each read lane only reads the
  banks of its entry parity (18 terms).
- The fabric never answers R on the store ID, flush is always set with
  ``err_uncorr`` in ``rdd_top``, and the release queue never holds three words
  (3 terms).
- In ``rdd_ivl``, an atomic or exclusive store record never comes on lane 1,
  because the core issues it only after its boundary record has retired and
  retires it only after its response (core contract rules 2 and 4, asserted
  as ``a_special_lane0`` in ``rdd_ivl_chk``). The merged flags of
  ``rdd_ivl_track`` are never set while an interval is pending, because only
  a head that was dropped alone pops into them and the next push clears them
  (``a_merged_list_empty``). The saturation in ``rdd_ivl_close`` that the
  store-entry close keeps out of reach is already excluded as a branch. These
  are 5 terms.
- In the head pick of ``rdd_rpl``, Verilator 5.052 counts the terms of a loop
  body after the last statement of the body. By then ``rdd_rpl_seen_upper``
  and ``rdd_rpl_seen_any`` already include the entry itself, so the term that
  needs the entry's own bit high with the seen flag low is never counted,
  although the condition holds in every cycle in which an entry stays
  (4 terms, two in each build).

``unit/rpl_reduced`` runs the testbench of ``unit/rpl`` on the reduced
build's 4-entry log. The reduced top-level tests issue no device read, atomic
or exclusive store, so without it the reduced log's wrap, full and lane-1
retirement terms were never reached. Like ``unit/rpl``, it fills the log
further than the top level can (see ``formal.rst``).

``unit/stg_fabric`` drives ``rdd_stg_fabric`` with reads and special writes on
all 16 core IDs and checks the fabric channels and the responses toward the
core against its own model of the port. It halts the core while responses are
in flight on every ID, fills the write response queue toward the core, and runs
an uncorrectable error and resets in mid-traffic. The top-level cores use only
a few fixed IDs, so before this test many of the per-ID counters were never
exercised. It also fills the read count on a single ID (8 reads) and abandons
all of them at one halt, keeps 16 released stores waiting for their write
responses, and holds special writes back with ``core_aw_want`` high while
releases wait, as the issue stage does when a mismatch blocks a send. Its
stimulus keeps the fabric master's input rules (``microarchitecture.rst``).

``unit/stg_triple`` builds ``rdd_stg`` for the triple build. Two trailing
cores replay the main core's outputs two and three cycles later, and a vote
model in the testbench stands in for ``rdd_cmp``. For each group it takes the
main copy of T-3, the checker's copy of T-1 and the third core's copy of T,
and in T+2 raises ``cmp_mismatch_q`` when the three differ and
``cmp_main_out_q`` when neither trailing copy equals the main one. Beside the
bound checkers, the testbench checks in every cycle that each ``third_``
output equals the ``main_`` output of three cycles earlier, that the three
copies handed to the vote are those of T-3, T-1 and T, and the third core's
records and acknowledgement registers. Reads run through ready stalls and two
rollbacks first. Then each trailing core and the main core are outvoted in
the cycle of a read, in AR and on retirement, with the start and halt that
``rdd_err`` and ``rdd_rbk`` would give in T+3. The read of the vote cycle must
enter the issue queue exactly when the main core is in the majority, no core
read may reach the fabric from T+2 until resume, and each read must go out
once after resume. The same hold from T+2 is checked for an output vote and a
signature vote that outvote a trailing core while a read waiting on a
buffered line is let go in that cycle. Last, ``err_resync_start`` is raised
while a device read waits for store responses and while a normal read waits
on a buffered line. Neither may leave from that cycle on, also when the halt
comes three cycles later and the wait ends in between, and each must go out
exactly once after resume. The shortest time from the main core's AR
handshake to the fabric in this test is 8 cycles.

``unit/stg_split`` drives ``rdd_stg`` through a switch to split mode and
back, with a testbench model of both cores, a fabric that answers each ID in
order but interleaves IDs and read beats, and stubs of the store buffer and
the replay log. The comparator reports no difference, as in split mode, and
in lockstep the checker's ports carry the main core's outputs of two cycles
earlier. In split mode both cores issue reads with the same IDs at once, and
each core must get exactly its own responses with the data of its own
addresses. A read waiting in the fabric master may see at most one read of
the other core go out first. Each core's read is held by a buffered store in
its line and by its own fence, and by neither of the other core's. A checker
device read must leave only after its older store's write response and its
own older read's last beat, nothing of the checker may leave beside it, and
a main device read meanwhile goes out without waiting for the checker. Both
cores' atomics and exclusive stores run beside released stores of both
cores, and no checker request reaches the replay log. Invalidations run with
every mask in both modes. With one core's queue full, an invalidation for
the other core must still be taken and one that names the full core held
off. During each switch every invalidation is taken and dropped and none
reaches a core. The last case is review row S5: the main core does not take
invalidations, its queue is full, and the fabric holds the write response of
a checker store until an invalidation of the main core is taken. The switch
back must drain and resume, and the checker's read that was outstanding at
the halt must be answered before the resume and dropped. The checker's
retirement ready, ``st_drained``, interrupt lines (without the replay hold
that the main core gets) and resume PC are checked against one register of
their terms. Two more switches back run with ``fab_arready`` low, one core's
read on the port and the other core's read waiting behind it in the fabric
master, the main core's read first and then the checker's. The waiting read
is a checker read in the first and a main device read in the second. From
the cycle after halt rises up to the resume no read may first show on AR,
exactly one read (the one on the port) may be taken, and the dropped device
read must not reach the replay log. The bound checker's ``a_halt_no_new_ar``
and ``a_halt_no_new_aw`` state the rule for core reads and writes in every
test that binds it. Sixteen one-line faults of the split logic were each run
against this test once and all were caught. With the drop during a switch
turned off (and its assertion with it) the S5 switch stuck before its mode
change.

The last part of ``unit/stg_triple`` places an outvote of the checker's
acknowledge so that its T+1 is the cycle in which a request is loaded into the
fabric master, for a normal read, a device read, an exclusive store and an
atomic. A first request of each kind, without a vote, measures when it shows
on the port, and the second places the vote from that and checks that the
load did happen in T+1. The request must not show in T+2, must go out exactly
once after the resume, must reach the core once, must make exactly one replay
log entry when it is special, and the port must be idle afterwards. The dual
build has the same case in ``unit/stg_head``, which runs ``tb_stg`` with only
a checker mismatch placed the same way.

``unit/vsb_split`` drives ``rdd_vsb`` through six switches in each direction,
as ``rdd_rbk`` runs them, with random traffic from both cores in between and
the checker's records copied from the main core's two cycles late in
lockstep, which the buffer must ignore. Its model keeps the main half as
``unit/vsb`` does and the checker's stores in program order. Consecutive
checker stores to one granule get disjoint byte masks until a boundary or
another granule, so each checker release names exactly the stores it
merged, and the model fails a merge across a boundary or with a device
store. Directed cases cover a checker store followed by a fence and loads, by
a load loop or by nothing (WFI), a boundary while the release side is busy,
the tail at a halt with the fabric stalled, and write errors on both cores.
Every switch waits for ``vsb_all_drained``, checks the drain's end against
the last write response or the discard, and checks every pointer at its base
two cycles after the mode change. The test also resets the block in split
mode in mid-traffic and holds it uncorrectable there. ``unit/vsb_split_reduced``
runs the same test on the reduced build's halves of four entries. On the
commit that added them both passed, and so did ``unit/vsb``, ``unit/ivl_vsb``
and ``unit/ivl_vsb_reduced``.

A few unit tests pin single corners that the larger tests reach only by
chance, or not at all. Each checks against its own reference, taken from the
specification.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - corner
   * - ``unit/vsb`` (last phase)
     - the buffer is filled with unverified stores to distinct granules
       until it holds at least 52 entries, and a discard drops all of them in
       one cycle. This runs three times, and the test fails unless at least one
       of the dropped runs of entries crosses the index wrap.
   * - ``unit/stg_fabric_idle``
     - one read, one released store and one exclusive store on an idle
       port, with the fabric ready and then stalling. ``fabric_idle`` must be
       low in every cycle where a request is valid on the fabric port, a
       write beat is owed or a response is missing.
   * - ``unit/stc_apb``
     - back-to-back APB transfers to ``rdd_stc`` with ``rdd_err`` behind
       it, the next setup phase in the cycle after each access: reads right
       behind configuration writes, writes right behind the lock, reserved
       bits of ``CTRL`` under the lock, and reads of ``STATUS`` and ``FAULT``
       right behind a self-test request and a fault clear. A write error is
       then swept from six cycles before to three cycles after the clear's
       access phase. The errors must split into cleared and kept at one
       offset, and the first kept one must already show in the read right
       behind the clear.
   * - ``unit/stc_apb`` (split mode)
     - after a second reset, the registers of split mode against a register
       model in the testbench: reset values, every range, strobe, read-only
       and lock case, the three refusals of a ``MODE`` write of 1 and the
       ``CTRL`` self-test request refused while ``MODE`` reads 1, ``STATUS``
       bits 12 and 13 right behind ``MODE`` writes, then 800 random bursts
       over the whole map with the target, the mode and a running switch
       changing between bursts. A switch-done pulse is swept from six cycles
       before to three cycles after a ``FAULT`` clear, and only the pulse in
       the clear's access phase may show in the read behind it. Last, the
       pair is made uncorrectable and ``MODE`` writes must change nothing.
   * - ``unit/stc`` (switch)
     - a self-test request made in split mode waits through the switch back
       and raises its halt in R+2, and ``stc_st_busy`` rises two cycles
       after a request's access phase, with a switch started from the cycle
       before holding the request back.
   * - ``unit/cmp_split``
     - the dual-build ``rdd_cmp`` with every group differing around both
       mode changes and injections beside them. A model compares an output
       driven in cycle t only when the mode is lockstep in t and t-1.
   * - ``unit/sig`` (split mode)
     - eight switches in each direction between runs of random records,
       the checker retiring a program of its own in split mode. Every close
       must compare as a match with its tag, the checker accumulator must
       ignore the checker's records, and after each switch back the
       signatures must again match the bit-serial model.
   * - ``unit/ivl`` (split mode)
     - a store-heavy stream with 24 switches, each halted right after a
       close with the pool short. The model closes at 16 entries in split
       mode, and every interval pending at the halt must match under it
       with no checkpoint dropped.
   * - ``unit/rpl_wait``
     - a replayed request reaches ``rdd_rpl`` from three cycles before to two
       cycles after the response of the entry it matches, which is still
       waiting after a requested self-test. The answer must come in the cycle
       after the later of the two and carry that response. ``rdd_stg``
       cannot produce this case.
   * - ``unit/rpl`` (full phase)
     - 16 entries are logged and retired, a rollback rewinds the pointer,
       and each entry is replayed while ``rpl_full`` is still set. Every
       replay must be answered with its logged response, and the commit
       after their retirement must free the whole log.
   * - ``unit/stg`` (full log)
     - with ``rpl_full`` held high, a replayed device read must be asked and
       answered from the log without reaching the fabric. An atomic that the
       log does not answer must wait without reaching the fabric while four
       released stores leave, and go out once when ``rpl_full`` falls.

.. list-table:: Figures of ``make coverage``
   :header-rows: 1
   :widths: 12 22 22 22 22

   * - unit
     - lines
     - branches
     - expression terms
     - terms before exclusions
   * - cmp
     - 11 of 11 (100.0%)
     - 4 of 4 (100.0%)
     - 4 of 4 (100.0%)
     - 100.0%
   * - cps
     - 254 of 254 (100.0%)
     - 82 of 82 (100.0%)
     - 210 of 210 (100.0%)
     - 92.5%
   * - err
     - 164 of 164 (100.0%)
     - 55 of 55 (100.0%)
     - 146 of 146 (100.0%)
     - 100.0%
   * - ivl
     - 232 of 232 (100.0%)
     - 83 of 83 (100.0%)
     - 308 of 314 (98.1%)
     - 97.8%
   * - lib
     - 40 of 40 (100.0%)
     - 28 of 28 (100.0%)
     - 29 of 29 (100.0%)
     - 100.0%
   * - rbk
     - 114 of 114 (100.0%)
     - 58 of 58 (100.0%)
     - 163 of 163 (100.0%)
     - 100.0%
   * - rcm
     - 198 of 198 (100.0%)
     - 58 of 58 (100.0%)
     - 117 of 121 (96.7%)
     - 96.7%
   * - rpl
     - 97 of 97 (100.0%)
     - 32 of 32 (100.0%)
     - 112 of 117 (95.7%)
     - 95.7%
   * - sig
     - 69 of 69 (100.0%)
     - 37 of 37 (100.0%)
     - 55 of 55 (100.0%)
     - 58.8%
   * - stc
     - 241 of 241 (100.0%)
     - 86 of 86 (100.0%)
     - 131 of 131 (100.0%)
     - 100.0%
   * - stg
     - 267 of 267 (100.0%)
     - 111 of 111 (100.0%)
     - 659 of 659 (100.0%)
     - 99.7%
   * - vsb
     - 227 of 227 (100.0%)
     - 86 of 86 (100.0%)
     - 268 of 268 (100.0%)
     - 99.6%
   * - all
     - 1,914 of 1,914 (100.0%)
     - 720 of 720 (100.0%)
     - 2,202 of 2,217 (99.3%)
     - 93.4%

The 15 terms left uncovered are in ``rdd_ivl``, ``rdd_rcm`` and ``rdd_rpl`` and
are listed in the known issues of the README.

The test plan's cover points are ``cover property`` statements in
``dv/checkers/rdd_cover.sv``, bound into ``rdd_top``: closes of each kind
(length, stores, boundary, lane, held read, idle, slot stall, moved past a
boundary, finding four pending), each compare group, recovered, uncorrectable
and after-effect mismatches, drops, a rollback to a target older than the
newest match (``reduced/older_target``), replay answers, ``resume_excl``, a
close in the cycle of a mismatch, write errors, SECDED single and double
errors, APB errors, lock and fault clear, self-test requests, accesses right
after reset, invalidations, interrupt changes and the three stall causes.
The report prints each point with its hit count and the runs that hit it. A
fence hold at the fabric port cannot be reached with cores that obey the fence
rule and is waived. It is exercised by ``unit/vsb`` and ``unit/stg``.

The triple build adds its own cover points, generated only when the core
count is 3, so they count the ``top3`` runs alone. The vote points are the
three copies all equal at a signature compare, each core outvoted in each of
the seven groups and in the signature (24 points), and no majority in the
output vote and in the signature vote. Group outcomes are taken in the cycle
of ``cmp_mismatch_q`` and outside self-test, because the self-test outvotes
every core in every group on its own. The resynchronization points follow its
steps: the start for each trailing core, the main core's halt rising with its
retirement ready low, the close after the main core's last record and its
absence when the open interval holds no instruction, the fallback to a
rollback on a continued record, a difference between the voting cores that
turns the sequence into a rollback, the schedule starting at the close's
compare (every halt acknowledge already in) and at the last halt acknowledge,
restore writes reaching the third core's port, and the resume.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds one-line faults, each with
its old text, new text and the test that should catch it. ``make mutants``
(``dv/mutants/run.sh``, which also takes row IDs) first runs every named test
on an unmutated copy of the tree, and the run fails without applying the rows
of a test that fails there. It applies each other row to its own copy under
``build/mutants/ID`` and runs the test there. A row
is killed when the test fails a check or its cycle watchdog fires. A build
error, a wall-clock time-out or a run without a verdict leaves the row open.

A row that survives counts as proved equivalent only if it has a line in
``dv/mutants/equivalent.txt`` and its proof passes in the same run. A listed
proof that fails, whatever the reason, leaves the row open. A survivor without
a proof may be waived in ``dv/mutants/waived.txt`` with its reason, at most two
rows for the whole table, and ``run.sh`` fails when more are waived. No row is
waived at present. The script prints one line per row and then the counts of
killed, proved, waived and open rows, and exits non-zero while any row is open.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

``dv/mutants/equiv/run.sh ID`` builds the mutated copy of the row's module,
renamed with the suffix ``_ID``. Enclosing modules listed in ``ID.parents``
get renamed copies that instantiate it. The script then runs every task of
``ID.sby`` and passes only if each one ends in PASS. It rejects a ``.sby``
with any mode other than ``prove``, and a FAIL, an undecided induction, the
task time-out of 300 s, the outer time-out (``EQUIV_TIMEOUT``, 600 s) or a
crash fails the proof.

Each proof is a miter of the original and the mutated copy with shared
inputs. One ``rst_n`` input resets both copies. It is assumed low in the
first cycle and is free after that, so a reset in mid-operation is covered
too. Every output that another module reads is asserted equal in every cycle,
including the reset cycle. The engine is SymbiYosys in mode ``prove``,
``smtbmc`` (k-induction) or ``abc pdr``, so the results are unbounded. Where the outputs alone
are not inductive, the miter also asserts that every flop of the two copies is
equal in every cycle and that the mutated flop is equal whenever its reader
uses it. These strengthening assertions are proved in the same run, so they
add no assumption. Flops without reset (data registers, map slot indices, RAM
rows) are assumed to power up alike in both copies, in the first cycle only.
We do not use Yosys' ``equiv_induct`` for these rows. It only shows that two
designs which agree for N cycles keep agreeing, and a reset value is exactly
what that leaves out.

.. list-table::
   :header-rows: 1
   :widths: 8 30 18 24 20

   * - row
     - miter
     - builds
     - engine and depth
     - run time
   * - m17
     - ``rdd_cps``, every output
     - reduced only
     - smtbmc bitwuzla, k = 1
     - 24 s
   * - m20
     - ``rdd_rbk``, every output
     - full, reduced, triple, reduced triple
     - smtbmc yices, k = 1
     - 6 s for the four tasks
   * - m34
     - ``rdd_stg_hold`` and ``rdd_cmp``, every output that leaves the pair
       (the compare vectors stay inside), request words while valid
     - dual, triple
     - smtbmc yices, k = 8
     - 19 s (dual 4 s, triple 15 s)
   * - m50
     - ``rdd_ivl_track``, every output
     - full
     - abc pdr
     - 10 s
   * - m52
     - ``rdd_cps_pool``, every output, ``cps_rd_value`` only while
       ``cps_rd_valid`` is high
     - reduced only
     - smtbmc bitwuzla, k = 1
     - 36 s

The run times are those that ``dv/mutants/equiv/run.sh`` printed inside
``RDD_JOBS=2 dv/mutants/run.sh m17 m20 m34`` and ``... m47 m48 m49 m50 m51 m52
m53`` (the script of ``make mutants``),
on the 8-core machine while two layout runs shared it. That run reported all
three rows as surviving their tests and proved equivalent, with none killed,
waived or open. Each proof runs one solver process.

m17 powers ``rd_is_pc_s1`` up as 1. Its only reader, ``rdd_cps_pool``, uses
it together with ``rd_valid_s1``, which is reset low and first rises after a
cycle with a restore read, and that cycle loads ``rd_is_pc_s1``. The output
of ``rdd_cps_maps`` itself differs after reset, so the miter is the whole
``rdd_cps``. The proof is of the reduced build only, which is also the
module of the reduced triple build because ``rdd_cps`` has no core-count
logic. In one attempt at full size, Yosys needed about 2.5 minutes and 3.7 GB
just to build the model (two copies of the 4,608-bit checkpoint maps and of
four 128-row RAM models in flops), and the task did not finish within its
300 s limit. The full build uses the same RTL with other sizes, but it is not
proved.

m20 resets ``rdd_rbk_step_q`` to all ones. The sequencer reads it only in
``ST_RESTORE``, and reset enters ``ST_BOOT``, where the next step is always 0.
The first edge after reset overwrites it, and ``ST_RESTORE`` is at least three
edges away (boot, idle, halt).

m34 resets ``vec_h1`` to all ones. Unlike the other two, this one does change
an output of ``rdd_stg``. In the second cycle in which ``rdd_stg_rst_n`` is
high (the third in the triple build), ``stg_cmp_main_h2`` is all ones, every
valid bit included, instead of zero, for one cycle. ``rdd_cmp`` leaves reset
in the same cycle and is not yet primed then, so it loads its checker copy
from that same vector and flags nothing.
The miter therefore takes ``rdd_stg_hold`` with its only reader of that
vector, ``rdd_cmp``, and puts an ``rdd_rst_stage`` in front of each hold copy
as ``rdd_stg`` does, so both leave reset together. Every flop of the pair is
reloaded from the shared inputs within a few cycles, so the induction closes
at depth 8 without strengthening.

m50 resets the store flags of the pending list to ones. A pending entry's
flag is read only while the entry is valid, and it is written whenever the
entry becomes valid. The miter is ``rdd_ivl_track`` alone, and abc pdr finds
the invariant itself.

m52 resets ``cps_rd_value`` to all ones. It is loaded on every edge after
reset, so it differs only in the first cycle, while ``cps_rd_valid`` is low.
``rdd_rbk`` takes it only with ``cps_rd_valid`` high (restore writes and the
resume PC), so the miter compares it only then and every other output in every
cycle. Note that the mutant does reach the restore ports: ``rst_value`` is all
ones for one cycle after reset (the checker's two cycles later) while
``rst_we`` is low. The interface does not say what ``rst_value`` carries while
``rst_we`` is low, so the proof rests on reading it as a value that matters only
with its write. That comes from reading ``rdd_stg_bundle``, not from a run. The
proof is of the reduced build, where the bank RAM wrapper is built from flops.
Three full-build attempts (yices at depth 4, bitwuzla at depth 1, each stopped
after 3 to 10 minutes) did not finish, so the full build is not proved.

Each miter was also run once, outside ``make mutants``, against a change that
is not equivalent (the reset value of ``rdd_rbk_halt_q`` for m20 and of
``rd_valid_s1`` for m17, and an added assertion on ``stg_cmp_main_h2`` for
m34, in both of its builds). Each failed from reset, which shows that the
assertions can fail and that the assumptions leave the reset sequence
reachable.

Rows of the first draw
~~~~~~~~~~~~~~~~~~~~~~

Rerunning ``dv/mutants/draw.sh`` at the commit that first added the table
gives nine rows that the committed table never held. No record says why. Of
these, m03 is the same line and fault as m35, and the line of
``rdd_rpl_free_count`` no longer exists, because the replay log now picks its
new head instead of counting the freed entries. The other seven came back as
m47 to m53, each with its drawn fault on the line that does that job today
and its drawn test. m28 (a loop that did not elaborate) and m29 (whose line
left the RTL) stay out of the table. No row has been redrawn or its fault
rewritten, and m06, m09 and m13 followed their moved lines with the same
fault.

Two of the returned rows needed new test cases. m48 takes the held check
bits for a read of another row while a bank's holding register is valid.
Through ``rdd_cps`` that case cannot happen, because ``rdd_rbk`` starts restore
reads only with ``cps_wr_idle`` high (``a_read_when_idle``), so ``unit/rcm``
drives one ``rdd_cps_bank`` on its own with random reads and writes and checks
every read against the last word and check bits written to its row. In the
integrated design the bank's read-around-a-held-write path is unreachable.
m51 merges a dropped head's store flag with AND. ``unit/ivl`` now has a directed
case of two drops in a row, with stores on one side of the first merge, which
ends in an idle close that the reference model expects and the mutant loses.

Seed sweep
----------

CI runs every top-level line with the one ``+seed`` it lists. ``make sweep``
(outside CI) runs the same lines again with other seeds, to look for hangs and
data corruption that the fixed seeds do not reach. It builds each of the four
configurations that has a selected line once and runs every selected line of
``dv/top/tests.txt``, ``tests_reduced.txt``, ``tests_triple.txt`` and
``tests_triple_reduced.txt`` ``SEEDS`` more times (10 by default). Run k of
a line with ``+seed=S`` gets seed S*1000+k and is named ``NAME@SEED``, so the
third run of ``sig_chk`` is ``top/sig_chk@21003``. ``NAME`` selects lines as
in ``make test``, and the unit tests are not run::

    RDD_JOBS=2 make sweep SEEDS=50 NAME='reduced/.*' BUILD_DIR=build

The seed changes the core models' retire rates, the synthetic streams and the
fabric's random readies and latencies. A fault point given as ``+at``,
``+store``, ``+after`` or ``+corrupt_at`` is drawn from the seed as well,
between half and one and a half times its listed value and at least 500
instructions before the end of the stream. For example ``sig_chk``
(``+at=700``) corrupts an instruction between 350 and 1050, and ``no_target``
(``+at=20``) one between 10 and 30, which is still ahead of the first complete
checkpoint. Every other plusarg keeps its listed value. The first line of each
log (``build/sweep/SUITE/NAME@SEED.log``, SUITE being ``top``, ``reduced``,
``top3`` or ``reduced3``) holds the plusargs of that run. To repeat it, give
them to ``build/sweep/SUITE/obj/sim`` with ``+test=NAME`` and
``+verilator+rand+reset+2``.

The sweep does not cover the unit tests, the gate-level run, and the
parameters that keep their listed value. These are the compare group and
injection cycle of ``cmp_*`` (the first cycle a difference can show), the
self-test request of ``selftest`` (3,000 cycles), the reset point of
``reset``, the fence chosen in ``merge_burst``, the fabric's ready and
latency limits, ``IVL_LEN``, ``RESERVE`` and the shape of every synthetic and
case stream. In the triple suites they also include the group, offset, count
and spacing of the placed outvotes (``+group``, ``+offset``, ``+count``,
``+spacing``).

Missed cases
~~~~~~~~~~~~

Several tests drive a stream tuned so that the design meets one particular
case, for example a store-watermark close in the cycle of a mismatch. Another
seed moves the timing, and the case may then not happen at all. These tests
decide from the stimulus and the reference model, never from the design,
whether the case was reached. When it was not, the test prints ``MISSED`` with
the reason and ends with ``TEST MISSED`` (and ``$fatal``) instead of ``TEST
PASSED``. All other checks of the run still apply, so a run that misses its
case and fails a check is a failure. The table lists the main ones and names
the dual full build's lines without their suite.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - test
     - case not reached
   * - ``reduced/held_dropped``, ``reduced/doorbell_dropped``,
       ``reduced/held_merged``
     - no held read or doorbell store behind the store of a dropped
       checkpoint
   * - ``reduced/watermark_at_mismatch``, ``reduced/watermark_no_target``
     - the segment's fourth store did not retire on the main port in the cycle
       before the mismatch was classified. The close checks of the test then
       do not apply.
   * - ``merged``, ``reduced/merged``, ``reduced/older_target``,
       ``reduced/older_target_late``
     - the mismatch had no recovery target, the model dropped no checkpoint
       before it, the rollback did not return past a merged interval, or no
       slot-stall close was made (``+expect_stall_close``)
   * - ``merge_burst``, ``merge_burst_main``, ``reduced/merge_burst``
     - no close found the pending list full, or the pool could run short so
       that drops cannot be predicted exactly
   * - ``close_at_mismatch``
     - no close in the cycle of a signature mismatch
   * - ``after_effect``
     - the model saw no after-effect mismatch
   * - ``hidden_state``, ``hidden_state_broken``
     - the corrupted checker followed no wrong path, or the wrong path left
       both instruction caches equal
   * - ``program_idle_close``
     - no unmarked close was made
   * - ``top3/outvote_at_close``
     - no close fell in the cycle of an outvote
   * - ``top3/outvote_at_head``
     - no outvote met a head read that only the vote could hold
   * - ``top3/sweep_*``
     - a group named in ``+require`` was never voted at one of the offsets -3
       to +3
   * - ``top3/st_start_*``, ``top3/resync_selftest``
     - the self-test's start cycle L or the recovery start was not the cycle
       that the testbench aimed at
   * - most ``top3/resync_*`` lines
     - the outvote started no resynchronization in the cycle aimed at, or the
       request, response or second difference placed against it did not meet
       it
   * - ``reduced3/program``
     - no store-watermark close, or no checkpoint dropped by a short pool
   * - ``reduced3/reset``
     - the block was not reset while the program ran
   * - ``reduced3/watermark_at_outvote``
     - no store-watermark close counted in the classification cycle of an
       outvote
   * - ``reduced3/dropped_resync``
     - no outvoted interval had lost its checkpoint

``dv/run_tests.sh`` reports each run with one of four outcomes:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - outcome
     - meaning
   * - ``PASS``
     - ``TEST PASSED`` and no error, ``$fatal`` or assertion failure
   * - ``FAIL``
     - anything else: a failed check, a model or checker error, an assertion,
       a time-out, a crash or a build error
   * - ``MISS``
     - ``TEST MISSED`` and nothing else wrong
   * - ``KNOWN``
     - a failing run of a line listed in ``dv/known_failures.txt``

In ``make test`` a miss counts as a failure, because there the seed is chosen
to reach the case and a miss means the test no longer covers it. In ``make
sweep`` misses are counted on their own and do not change the exit status,
which is non-zero on any ``FAIL``.

Sweep results
~~~~~~~~~~~~~

The latest sweeps ran one command at a time with ``RDD_JOBS=1 make sweep``,
on commit 5a20435 and, after the testbench fix described below, on 16e409e,
which changes only ``dv/tb/tb_top.sv``. That tree has 55 ``top``, 89 ``top3``
and 4 ``reduced3`` lines. The times are wall time.

.. list-table:: Latest runs of ``make sweep``
   :header-rows: 1
   :widths: 32 10 8 8 8 8 8 18

   * - ``SEEDS``, ``NAME``
     - commit
     - runs
     - passed
     - failed
     - missed
     - known
     - time
   * - 3, ``top3/.*``
     - 5a20435
     - 267
     - 265
     - 0
     - 2
     - 0
     - 20 min 24 s
   * - 3, ``reduced3/.*``
     - 5a20435
     - 12
     - 12
     - 0
     - 0
     - 0
     - 7 min 10 s
   * - 2, ``top/.*``
     - 5a20435
     - 110
     - 108
     - 0
     - 0
     - 2
     - 8 min 13 s
   * - 40, ``top3/outvote_at_close``
     - 5a20435
     - 40
     - 19
     - 0
     - 21
     - 0
     - 1 min 3 s
   * - 8, ``top3/.*``
     - 5a20435
     - 712
     - 707
     - 1
     - 4
     - 0
     - 35 min 25 s
   * - 8, ``top3/.*``
     - 16e409e
     - 712
     - 708
     - 0
     - 4
     - 0
     - 39 min 12 s
   * - 8, ``reduced3/.*``
     - 16e409e
     - 32
     - 29
     - 0
     - 3
     - 0
     - 7 min 6 s

The one failure was a testbench fault, in ``top3/st_start_cmp_main`` with
seed 177007. The test measured its wait before each self-test request from
the target that it saw at the request. With this seed a pending interval
matched during the wait, so the rollback restored a newer target, the next
request came before the target moved again, and its rollback repeated the
target, which is uncorrectable. The test now measures the wait from the
target that each recovery restored. After the fix the six lines that use the
changed task (``top/st_start_cmp``, ``top/st_start_late`` and
``top3/st_start_cmp``, ``_cmp_third``, ``_cmp_main``, ``_late``) passed 48 of
48 runs with ``SEEDS=8``, and the whole ``top3`` suite had no
failure. The two known runs are ``top/merged`` with its listed reason. No
hang and no data corruption was seen.

Two lines missed their case:

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - line
     - misses
     - reason
   * - ``top3/outvote_at_close``
     - 2 of 3 (``SEEDS=3``), 21 of 40 (``SEEDS=40``), 4 of 8 (``SEEDS=8`` on
       16e409e)
     - no close fell in the cycle of an outvote
   * - ``reduced3/watermark_at_outvote``
     - 0 of 3 (``SEEDS=3``), 3 of 8 (``SEEDS=8``, seeds 203005, 203006 and
       203008)
     - slot-stall closes cut nearly every store group, so these runs had 0
       to 2 store-watermark closes against 26 to 31 with the other seeds

Every figure that these runs printed met its target:

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - figure
     - target
     - measured
   * - ``stagger_slip``, ``third_stagger_slip``
     - 0
     - 0
   * - ``mismatch_to_fault``, ``vote_to_fault``
     - 3
     - 3
   * - ``retire_to_rollback``, ``retire_to_recovery``
     - 4
     - 4
   * - ``rollback_length``
     - 56
     - 56
   * - ``resync_length``
     - 62 (18 reduced)
     - 62, 18 in ``reduced3``
   * - ``resync_reexecuted``
     - 0
     - 0
   * - ``stall_percent``
     - under 3
     - 2.41 to 2.69 (``SEEDS=3``, ``top3/.*``)

The tree has changed since 16e409e. Six RTL files and the testbench changed,
and 12 ``top`` and 38 ``top3`` lines were added, so these runs do not cover
the current RTL or the new lines. The dual ``reduced`` lines and the unit
tests were not swept in this round.

Earlier sweep of the dual build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Before the triple build, the dual suites ran with ``RDD_JOBS=2 make sweep
SEEDS=50``, 50 seeds for each of the 41 full-build and 9 reduced-build lines.
It took 2,738 s of wall time, both builds included.

.. list-table:: Figures of ``make sweep SEEDS=50``
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - build
     - lines
     - runs
     - passed
     - failed
     - missed
     - known
   * - full
     - 41
     - 2,050
     - 1,996
     - 0
     - 4
     - 50
   * - reduced
     - 9
     - 450
     - 345
     - 0
     - 105
     - 0
   * - both
     - 50
     - 2,500
     - 2,341
     - 0
     - 109
     - 50

No run failed, so no hang and no data corruption was seen. The 50 known
runs are ``top/merged``, every one of them with its listed reason (no
checkpoint dropped in the whole run). The misses fall on five lines:

.. list-table::
   :header-rows: 1
   :widths: 34 10 56

   * - line
     - misses
     - reason
   * - ``reduced/older_target``
     - 44
     - no recovery target, because the fault point fell before the first
       complete checkpoint (21), or a rollback to the newest matched interval
       (23, two of them with no drop before the mismatch)
   * - ``reduced/older_target_late``
     - 43
     - no rollback past a merged interval
   * - ``reduced/merge_burst``
     - 18
     - no close found the two-entry pending list full
   * - ``close_at_mismatch``
     - 3
     - no close in the cycle of a mismatch (two of them with ``+after=168``)
   * - ``after_effect``
     - 1
     - no after-effect mismatch (``+at=458``)

The two ``older_target`` lines are tuned to their listed seed. Both the
synthetic stream and the fault point change with the seed, so the sweep
reaches their case only a few times (6 and 7 of 50) and adds little there.
``reduced/doorbell_dropped`` ended after the same number of cycles with
every seed, so the seed does not move its timing and the sweep adds nothing
for that line. The other tuned lines reached their case in
every run: ``reduced/held_dropped`` 42 cases each, ``reduced/held_merged``
between 2 and 15, and both watermark lines their one coincidence.

Earlier sweeps found two faults in the testbench, which are fixed. The
reference model kept response beats that had reached the block's FIFO
before a halt, which the block flushes as the interface requires, so every
later R to that ID compared one beat off (``cmp_resp`` seeds 14003 and 14005,
``selftest`` seed 42005). And ``test_merged`` waited for the stores to drain
after an early fault point had made the mismatch uncorrectable
(``reduced/older_target`` seeds 29004 and 29010), which ended in its drain
time-out. No design failure was found.


Split mode
----------

The dual build's split-mode tests run in the ``top`` and ``reduced`` suites,
on the same testbench and model, and every one of them is a line whose name
starts with ``split_``. A switch in either direction is requested by writing
``MODE`` and checked from the request to the resume.

Checker program
~~~~~~~~~~~~~~~

In split mode the checker core model plays a second commit log, ``split`` or
``splitdev`` (``dv/tests/cases/README.rst``), from its first record, when a
resume with restore writes brings it the program's start PC. Both programs
write every restorable entry first, because the checker arrives there with
the main core's restored state, and store only to their own RAM region, so
the main program's final memory and theirs are checked side by side. When the
checker reaches the end of its log it is parked. It retires nothing more, and
its registers are compared with the log's final ones. A later resume with
restore writes and any other PC brings the checker back to the main core's
log, at the instruction end (searched back and then forward from where it
left) whose state equals the restore, so after every switch back both cores
replay the one log from the restored instruction count. The reduced build and
the stall lines use a synthetic stream of the checker's own instead
(``+split_synthetic``), with stores into a region of its own. Records of a
synthetic stream depend on the cycle's random words and on the record number,
so with ``+stream_rewind`` both cores restart a plain synthetic stream after
the record whose PC a resume carries, which keeps them in step after a
switch back.

Every test clears the parked flag before a switch to split and loads the
split program's device script again for each run, and a switch back waits
until the flag is in the fabric's memory, as software must.

Model
~~~~~

The model follows the Split mode section of the interface. In split mode it
takes the main core's requests from the main port and the checker's from the
checker port instead of comparing them, and it makes every close of the main
stream a match in the cycle in which its compare would count in lockstep. So
the release, replay and boundary-target checks of the main core run
unchanged, with the store close at 16 entries (2 in the reduced build). The
checker's records feed a store list of its own. A released checker store
(ID ``6'b11_0000``) must carry the oldest unreleased checker store, merged
with as many of the following ones as its data and mask show, where a store
may join the one before it only while the tail could still be open: same
granule, no device store, no boundary record between them, and retired before
the release's AW. The checker's reads are checked against its own stores only
(line, fence and special-request rules), its special requests are not logged,
and responses with ID bit 4 set must reach the checker's port unchanged and
in order per ID, unless its request was abandoned at a halt. Invalidations go
to both cores in lockstep whatever their mask, to the named cores in split
mode, and nowhere from S+1 to R of a switch, when neither core may see one.

For a switch the model finds S (two cycles after the access phase of the
``MODE`` write, or two cycles after the resume of a rollback, self-test or
switch in the other direction that runs or waits then), expects the halt at
S+1 (at both ports in the same cycle when leaving split mode), and finds A as
the latest of three cycles: the close of a rollback's after-effect window
going to split (the checker's acknowledge seen, the main core's seen two
cycles before), or the cycle in which both acknowledges are seen going back;
the first cycle with no interval pending, counting the intervals that close
in S and S+1 and ending after the first classified difference; and, going
back to lockstep, the cycle after the last one with a core request out or
waiting on the port. D is the later of A+1 (A+2 when the discard of A+1
empties the buffer) and the second cycle after the last released store's
write response handshake, also when that handshake falls in A itself. The
model changes its mode at the end of D. At the resume it checks the restore
against the target, the checker's restore port against the main core's (to
split), the checker's resume at ``SPLIT_PC``, and the length
(R-S)-(A-S)-(D-A-1), which must be the rollback's 56 cycles (12 in the
reduced build). ``mode_split`` is checked in every cycle, 10 from S+1 of a
switch to split until R of the switch back.

A difference classified from S to A of a switch to split is recovered (record
class 1, ``FAULT`` bit 0, counted as a mismatch and a rollback) the first
time and an after-effect after that, without escalation or the
repeated-target rule. One after A, and one reported from D+2 to R of a switch
back, is uncorrectable. An output difference is reported only when the
checker drove it in lockstep (up to D of a switch to split) and at least
D+2 of the latest switch back. A self-test requested while a switch runs
holds from that switch's resume as a request in R-1, so ``main_halt`` reaches
the port in R+4 at the earliest.

The model predicts every ``PSLVERR`` of ``MODE``, ``SPLIT_CFG``,
``SPLIT_PC_LO`` and ``SPLIT_PC_HI`` (for ``MODE`` it leaves open the three
cycles after the target first becomes recoverable), refuses a self-test
request while ``MODE`` bit 0 is 1, and compares every read of those
registers, of ``CNT_SWITCH``, of ``FAULT`` bit 4, of ``STATUS`` bits 12 and
13, and of bits 1 and 0 while a switch runs, in which its prediction stands
still over the read's cycle and the two before it.

The interface gives no cycle for a main-core read to become the head read in
split mode, so within two cycles of a held read the model follows the
design's own decision on a held-read close, and checks every other close
exactly.

Tests
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 36 40

   * - test
     - stimulus
     - covers
   * - ``split_program``, ``split_program_dev``
     - two round trips with ``copysum`` and ``split`` (one with ``mmio`` and
       ``splitdev``), responses reordered by ID, invalidations with random
       masks
     - both programs end on Spike's state and memory, restore equals the log
       after every switch, registers of each mode, ``CNT_SWITCH``
   * - ``split_pending``
     - 32-instruction intervals, 60-cycle responses, each ``MODE`` write made
       while intervals are pending and stores are out
     - both switches with pending intervals and stores in flight
   * - ``split_mismatch_before``, ``split_mismatch_at``,
       ``split_mismatch_after``
     - fence-burst stream, the checker's record of S+2 flipped so that the
       last interval closed before the halt mismatches, with late
       acknowledges or with both as early as they come (the compare in the
       cycle of the second acknowledge); or the checker's ``halt_ack``
       dropped for a cycle after A while slow responses hold D back
     - recovered and counted however the acknowledges fall, the switch goes
       on from the target, or uncorrectable after A with the mode still
       lockstep
   * - ``split_dev_wait``, ``split_dev_accept``, ``split_dev_accept_back``
     - a main-core device read held on the port and accepted 10 cycles after
       the switch's halt or in its cycle, in each direction
     - the device reads once, the main core is answered from the log
   * - ``split_chk_device``
     - the checker's device read answered after 300 cycles, the switch back
       requested while it is out
     - A waits for its response, which the checker never gets
   * - ``split_back_atomic``, ``split_back_device``
     - the fabric answering in 100 to 200 cycles, and the switch back
       requested once an atomic of the main core (after the checker parked)
       or a device read of the checker is accepted there
     - A waits for the response, the atomic is answered from the log after
       the switch, and the checker never gets its read's response
   * - ``split_diff_before_d``, ``split_diff_at_d``
     - the checker's ``inv_ready`` different in D-1 or in D of a switch to
       split, with stores in flight so that the drain sets D
     - uncorrectable three cycles after the difference (class 2, source 6),
       counted in ``CNT_MISMATCH`` while the mode is already split
   * - ``split_ack_before_d``
     - the checker's ``halt_ack`` dropped in D-1 of a switch to split, so
       that the acknowledge is low when the mode changes at the end of D
     - the mode still changes at the end of D, and the drop is uncorrectable
       three cycles later (class 2, source 5)
   * - ``split_lines``
     - synthetic probe streams on both cores into the same four lines
       (other granules), probe loads of each core's own stores
     - reads held by their own core's stores and not by the other's
   * - ``split_inv``
     - invalidations with all four masks at 20% in lockstep, split mode and
       lockstep again
     - delivery to the named cores in split mode and to both in lockstep
   * - ``split_wrerr_main``, ``split_wrerr_chk``
     - write error on a released store of one core in split mode
     - record with the core in ``INFO`` bits 25:24, status, counter
   * - ``split_in_rollback``, ``split_in_selftest``
     - ``MODE`` written while a rollback or a requested self-test runs
     - S two cycles after its resume
   * - ``split_selftest``
     - self-test requests with ``MODE`` bit 0 at 1, then one during the
       switch back
     - ``PSLVERR``, the last one halts with ``main_halt`` at the port in R+4
   * - ``split_halt_waiting_main``, ``split_halt_waiting_chk``
     - ``fab_arready`` low with one core's read on the port and the other
       core's read waiting behind it, then ``MODE`` 0
     - the waiting read never shows on ``fab_arvalid`` from the cycle after
       the halt until resume
   * - ``split_registers``
     - requests without the enable, out of range, with no target, after the
       lock
     - ``PSLVERR`` rules, lock, ``IRQ_EN`` bit 4 off at reset
   * - ``split_reset``
     - block and fabric reset together in split mode with traffic out, an
       APB read and an invalidation in the first cycles after it
     - lockstep after reset, nothing lost, a switch works again
   * - ``split_wrap``, ``split_tail``, ``split_stall``,
       ``split_stall_both``, ``split_inv_hold``
     - design review cases S1, S2, S3 and S5 (Design review cases, above)
     - see below
   * - ``reduced/split_synthetic``, ``reduced/split_mismatch_before``
     - synthetic streams on both cores in the reduced build
     - 12-cycle switches, both directions

``split_wrap`` (S1) keeps write responses 150 cycles long so that released
entries stay in the buffer, and requests the switch to split once the ring
has wrapped with live entries in both halves, then the switch back once the
main half has wrapped, with the parked flag's response held until the switch
drops an invalidation. ``split_tail`` (S2) checks that the checker's store
before its 400-load loop reaches the fabric while the loop still runs, and
that the parked flag does. ``split_stall`` (S3) measures the main core's
stall over the split period after the checker parked, with the stall
workload, and fails at 3%. ``split_stall_both`` runs the same workload on the
checker and only prints both figures. ``split_inv_hold`` (S5) holds the
main core's ``inv_ready`` low in split mode until the invalidation FIFO
toward it is full, makes the fabric hold the parked flag's write response
until an invalidation is taken, and switches back. The switch must drop the
invalidations and finish.

Triple build
------------

The triple build adds a third core three cycles behind the main core and
turns every compare into a two-out-of-three vote. The same testbench and
reference model serve it under ``RDD_TRIPLE``, so the dual build's testbench,
its tests and their results are unchanged. ``dv/top/test_triple.f`` builds the
testbench on ``rtl/triple.f`` and ``dv/run_tests.sh`` runs
``dv/top/tests_triple.txt`` as the ``top3`` suite.

A third trace-replay core plays the same program from the same seed and gets
the third core's ports. Every test checks in every cycle that each ``third_``
input equals the ``main_`` input of exactly three cycles earlier
(``third_stagger_slip``), beside the checker's two-cycle check. The testbench
can flip any output of any core, so a test corrupts one core or two, in a
chosen compare group and cycle, or a retired value by instruction number,
which reaches only that core's signature.

Closes still count in the cycle after the main core's closing record, so the
model follows the main stream as in the dual build and checks the design's
close of the same main cycle. The checker's records close its signature at
that position, and the third core's records close its own one cycle later, at
T of the interval. The three signatures are voted in T+2 with the output vote
of the same cycle, the signature counting as one more group. The output vote
compares the main copy held three cycles, the checker's held one and the third
core's live copy, group by group, and forms the cycle's outcome as the
interface specification gives it. An interval matches while the main core is in
the majority. A trailing core outvoted with a recoverable target starts a
resynchronization, and the main core outvoted, or no majority, starts the
dual build's rollback. Outvotes count toward escalation together with
rollbacks, and the first record names the core (0 main, 1 checker, 2 third, 3
no majority).

For a resynchronization started in S the model masks the outvoted core for
every event classified from S to the main core's resume, expects the fault
output in S and the main core's halt in S+1, and makes the resynchronization
close in main cycle S+1. When the main core's newest record carries the
continued flag there is no close and the sequence becomes a rollback to the
target as it stands. The first difference between the two voting cores (an
output vote up to the end of the halt wait, or a signature compare up to S+6)
is a new recoverable mismatch that turns the sequence into a rollback, later
ones are after-effects, and differences after the halt wait are
uncorrectable. At the resume the model checks that the restore equals the
checkpoint of the resynchronization close, so that no retired instruction
runs again, and that the length, from S to the resume less the wait beyond
S+6, is 62 cycles.

Every restore is also compared with Spike's state at the restored
instruction count in the cycle after its resume, by one process of the
testbench that serves every triple test. A run with several rollbacks or
resynchronizations (``outvote_at_close``, ``resync_selftest`` and the
``reduced3`` lines below) therefore checks each one, not only the last. For a
resynchronization that did not become a rollback, the restored count must
also equal the main core's retired count, which the testbench takes from its
own count of main records at the port.

Fabric requests are queued from the main core's handshakes in the third
core's cycle, so a request at the fabric before its vote fails. Every
classified vote event blocks new core requests from its T+2, checked as a
classified difference of the dual build is (Reference model). From T+3 the
rollback or resynchronization keeps the port blocked up to the resume. Of
the triple lines only ``outvote_at_head`` arranges on purpose that a head read
that no store held is kept back in T+2.

.. list-table:: Triple-build tests (``top3``)
   :header-rows: 1
   :widths: 28 72

   * - test
     - what it checks
   * - ``program_*``
     - clean runs of the five committed programs: Spike's final registers
       and memory, no recovery, ``CNT_RESYNC`` zero
   * - ``vote_chk_*``, ``vote_third_*``
     - one trailing core outvoted in each of the seven groups and on its
       signature: one resynchronization and no rollback, fault output 3
       cycles after the third core's cycle of the difference, halt 4 cycles
       after the third core's last retire, restore equal to Spike's state at
       the main core's retired count, nothing re-executed, every store
       released once, record and counters
   * - ``vote_main_*``
     - the main core outvoted in each group and on its signature: one
       rollback, restore equal to Spike's state at the target
   * - ``split_*``, ``droop_*``
     - two cores wrong apart in one vote (no majority) and the two trailing
       cores wrong alike (main core outvoted): rollback in both
   * - ``resync_drain``, ``resync_restore``
     - the third core corrupted while the outvoted checker drains (rollback)
       and after every halt acknowledge (uncorrectable, with at most the two
       queued released stores sent after it)
   * - ``outvote_no_target``, ``outvote_escalate``
     - an outvote before the first complete checkpoint, and repeated
       outvotes of the checker up to ``ESC_COUNT``: uncorrectable, the
       record names the checker
   * - ``resync_split``
     - review row T1: the checker outvoted while the main core waits after
       the first record of a CSR instruction, which must be a rollback
   * - ``resync_device``
     - review row T2: the checker outvoted while a compared device read
       waits at the fabric port behind buffered stores. The read goes out
       once after the resume
   * - ``resync_selftest``
     - review row T4: the checker outvoted on the signature of the interval
       that the stall close of a requested self-test's ready hold takes in
       main cycle H-3, the last close before the halt H. The vote is
       classified in H+2 with the main core and the checker halted, S is H+3
       as the third core's halt reaches it, every halt acknowledge is in
       before S+6, ``main_resume`` comes in S+62 and the self-test runs after
       it
   * - ``resync_after_selftest``
     - the checker outvoted two cycles after a requested self-test's resume,
       so the halt reaches the cores before their ``restore_ack`` of that
       resume, which each core still owes
   * - ``st_start_cmp``, ``st_start_cmp_third``, ``st_start_cmp_main``,
       ``st_start_sig_main``, ``st_start_late``
     - the dual build's tests of a requested self-test's start cycle L, for
       the checker, the third core and the main core. A trailing core
       outvoted in L is resynchronized with its S in L+1
   * - ``after_device_*``, ``outvote_at_close``, ``outvote_write_error``
     - outvotes in the interval after a device read, just before fences so
       a close meets the outvote, and beside a write error
   * - ``trap_replay``
     - the dual build's test of a device read that traps on SLVERR, with the
       main core outvoted so that both recoveries are rollbacks
   * - ``outvote_at_head``
     - six outvotes of the checker on its acknowledge, placed so that their
       T+2 falls in turn on the head cycle A+4 of a compared read of the
       main core (A its third core handshake) and one and two cycles later.
       The case is a head read that no store holds in T+2, so only the vote
       keeps it from the fabric port (a miss when no outvote meets one)
   * - ``sweep_read_*``, ``sweep_device_*``, ``sweep_atomic_*``,
       ``sweep_write_*``
     - outvotes of the checker, the third core or the main core, in every
       compare group and on the signature, placed around compared requests
       of one kind (cacheable reads in ``copysum``, device reads in ``mmio``,
       atomics and exclusive stores in ``lock``). The fabric port must show
       no new core request from T+2 of each vote until the main core's
       resume, and the run must end on Spike's state with one recovery for
       each outvote (below)
   * - ``reset``, ``selftest``, ``selftest_device``, ``stall``
     - reset in mid-traffic and a transfer in the first cycle after it, the
       self-test on request with ``ST_VOTE`` and ``CORES``, and the stall
       figure, all in the triple build
   * - ``st_after_boot_1`` .. ``st_after_boot_10``
     - the dual build's test of a self-test requested right after boot, with
       the third core's acknowledge among those awaited
   * - ``halt_accept_*``
     - the dual build's lines of a request accepted as halt rises, with a
       resynchronization of the checker and a rollback from the main core's
       flipped acknowledge (Requests accepted as halt rises)
   * - ``registers``
     - the dual build's register test, and ``CNT_RESYNC``, ``CORES`` and
       ``ST_VOTE`` after boot, each read-only (``PSLVERR`` on a write, value
       kept). The dual build's run checks that these offsets return
       ``PSLVERR`` on a read and a write
   * - ``no_target_main``, ``repeat_target_main``
     - the main core outvoted on a signature before the first complete
       checkpoint (source 18), and twice at one instruction so the second
       rollback returns to the first one's target (source 17). Both
       uncorrectable, every core halted, the record names the main core
   * - ``fault_in_rollback_main``
     - the main core outvoted, then the checker's halt acknowledge flipped
       for a cycle during the restore: uncorrectable
   * - ``secded_single_resync``, ``secded_double_resync``,
       ``secded_double_main``
     - one or two bits planted in every pool word after the halt wait of a
       resynchronization (the checker outvoted) or of a rollback (the main
       core outvoted): corrected with a latent record, or uncorrectable
   * - ``resync_atomic``, ``resync_excl``
     - review row T2 with an atomic or an exclusive store of ``lock``
       compared and waiting at the fabric port when the checker is
       outvoted. It must reach the fabric once, after the resume, and the
       program must end on Spike's memory. When the request leaves before
       S the test outvotes the checker again at the next one, up to four
       times, and reports a miss if none waits until S
   * - ``resync_device_free``
     - review row T2 with a compared device read of ``mmio`` that no store
       holds. The checker is outvoted on its acknowledge while the read is
       still unsent, so the vote keeps the read back from its T+2 and the
       halt drops it. It must go out once after the resume. Up to four
       outvotes as above, each restore checked against Spike
   * - ``outvote_escalate_mixed``
     - ``ESC_COUNT`` recoveries alternating a checker outvote
       (resynchronization) and a main core outvote (rollback). The last one
       is uncorrectable with source 16 and names the main core
   * - ``resync_pair_sig_same``, ``resync_pair_sig_at_s``,
       ``resync_pair_sig_last``, ``resync_pair_sig_close``
     - the checker outvoted on its acknowledge while the third core's
       signature of one interval differs, with that interval compared in
       S-1 (one cycle outcome, no majority, rollback with source 5), in S,
       in S+5 (the last marked close) or in S+6 (the resynchronization
       close). From S on this is the first difference of the voting pair: a
       rollback with a record of class 1, source 8 and core 3. Each try that
       lands elsewhere is still a recovery that the model predicts, and the
       line is a miss when no try of ``+tries`` reaches its offset
   * - ``resync_pair_escalate``, ``resync_pair_repeat``,
       ``resync_pair_after``
     - the third core's acknowledge differs in S of a checker
       resynchronization, so the pair differs in S+2. With ``ESC_COUNT`` 2
       the rollback escalates (source 16), right after a main core rollback
       it would return to that rollback's target (source 17), and a second
       difference in S+5, before E, is an after-effect
   * - ``resync_pair_selftest``
     - a requested self-test's halt with the third core's copy of a main
       record left open at the halt changed (behind a length close still
       pending in W+2, so no stall close takes it), and the checker's
       acknowledge different in L. The
       resynchronization finds every acknowledge in (E is S+1), and its
       close's compare in S+6 is the first difference of the pair, a
       recoverable rollback although E has passed. The self-test runs after
       it
   * - ``resync_split_esc``, ``resync_split_pair``
     - ``resync_split`` with ``ESC_COUNT`` 2 (the continued-flag rollback
       does not raise the escalation count again), and with the third
       core's acknowledge different in S, which counts the sequence twice in
       ``CNT_ROLLBACK``
   * - ``resync_split_repeat``
     - ``resync_split``, then the main core outvoted right after its
       restore acknowledge, before any interval matches, so the rollback
       returns to the continued-flag rollback's target. The interface
       exempts that rollback from the repeated-target rule but does not say
       whether it sets the remembered target. The reference model takes it
       as not set, so the second rollback is recovered. The counters must
       agree with the model and the run must end on the stream's final
       registers, and the latest record is printed
   * - ``resync_st_before``, ``resync_st_during``, ``resync_st_restore``
     - a self-test requested with its access phase in S-4, S+20 and S+58 of
       a checker resynchronization. ``STATUS`` shows the request beside the
       resynchronization, the self-test runs only after the resume and passes
   * - ``resync_write_error``
     - a write error response to a released store arrives between S and the
       resume. The resynchronization is unchanged, the latest record is the
       write error, ``FAULT`` reads 0x9 and the program ends on Spike's memory
   * - ``resync_ack_timeout``
     - the masked checker never acknowledges the halt: uncorrectable with
       source 14, later than ``RDD_HALT_ACK_MAX`` cycles after halt reached
       its port
   * - ``resync_restore_timeout_chk``, ``resync_restore_timeout_third``
     - the masked core never acknowledges the restore. Its missing pulse is
       an acknowledge group difference reported after the resume, so the pair
       is uncorrectable from that vote (class 2, source 5, the masked core
       named), before ``RDD_RESTORE_ACK_MAX`` cycles have passed. The latest
       record is read again after the deadline and printed, since the
       interface does not say whether a timeout after uncorrectable is
       recorded
   * - ``outvote_wrerr_before``, ``outvote_wrerr_same``,
       ``outvote_wrerr_after``
     - the testbench holds a write error response to a released store and
       lets it go so that the write error counts one cycle before, in, or
       one cycle after T+2 of a checker outvote. A write error sets
       ``FAULT`` bit 3 in the third cycle after its handshake on the fabric
       port, as an outvote classified in T+2 sets bit 0 in T+3, so it counts
       two cycles after the handshake, which falls in T-1, T or T+1. In the
       shared cycle the records take the recovered outvote, before it the
       first record is the write error and after it the latest record is,
       and ``fault_irq`` rises with the earlier of the two bits.
       ``CNT_WRERR`` reads 1, and the first outvote must reach the case,
       with one resynchronization and no rollback. ``ESC_COUNT`` is 255, so
       a try that misses leaves the run recoverable and later tries show
       whether another one would land
   * - ``resync_mask_start``, ``resync_mask_start_esc``, ``resync_mask_end``,
       ``resync_mask_after_resume``
     - the mask edges, counted in the cycle a difference is reported (its
       T+2). The checker's acknowledge differs in three (two) cycles from the
       outvote, so the later ones are reported in S and S+1 and are masked,
       with ``ESC_COUNT`` 2 in the second line. A difference reported in the
       cycle of ``main_resume`` is masked, and one reported in the cycle after
       it meets the wait for the restore acknowledges and is uncorrectable
   * - ``resync_masked_sig``, ``resync_masked_request``
     - the masked checker retires wrong values up to its halt, so the
       intervals compared during the mask differ in its signature alone and
       match, and it presents reads of its own, which take no part in the
       vote. One resynchronization, nothing executed again
   * - ``resync_again_chk``
     - the checker outvoted again right after its resynchronization ended:
       a second resynchronization with its own record

The main core's ``rready`` and ``bready`` pop the response FIFOs of all
three cores, so flipping one of them changes the response stream of every
core, each from its own lag on (the main core's in the next cycle, the
checker's two and the third core's three cycles later). A trailing core's
readies are only voted and change nothing. When the testbench flips the main
core's ready it tells each core model when its stream changes, and from then
up to that core's next resume with restore writes the model counts wrong data,
IDs, RLAST, unasked beats and answers ahead of their request instead of
failing on them. Everything the block does is still checked by the reference
model (the classification, the rollback, the restored state against Spike
and the final state), and a wrong response outside that window still fails.
What the cores read inside the window is not checked. In ``vote_main_resp``
each of the three cores takes three wrong responses before its restore.

The ``sweep_*`` tests place one outvote at a time and wait for its recovery
before the next. We count offsets from the head cycle H = A+4 of a request of
the line's kind (A its third core handshake, taken for core writes as for
reads) to T+2 of the vote, and aim at every offset from -3 to +3. An output
group is changed in the cycle that gives the wanted offset, if the group is
live there (a valid on that core, and for the acknowledge group always), and
a cell is given up after six requests that did not reach it. The signature is
changed on the boundary record that a trailing core retires, with a PC bit,
so its interval is voted with T+2 five cycles after the main core retired the
record, and the offset is scored against the requests that follow. A main
core outvote that would need the main core's copy changed before the request
is seen is made by changing both trailing cores alike, which the vote cannot
tell apart. From T+2 of every outvote until the main core's ``resume`` the
testbench fails any core request that is new on ``fab_arvalid`` or
``fab_awvalid`` (valid with no earlier valid still waiting for its ready),
and names the vote and the head in the message. Each run prints, per group
and offset, how many votes fell at that offset from a head and from a first
show at the fabric port. A required cell that was never reached is a miss.
Every line tries all eight groups (``+groups``), but most output groups
have no valid near the request (AW and W beside a read, responses while the
request waits, retirement while the core waits for it), and the signature is
voted only where a boundary record falls. So each line's ``+require`` mask
names only the acknowledge group, which is live in every cycle and reaches
all seven offsets on every line, and the other groups are printed. On the
committed seeds the signature reaches offset -3 of atomics and device reads,
which is the compare of the boundary interval that lets the request go out.
Before ``rdd_stg`` kept a request that was loaded in T+1 off the port, the
read lines failed with a read shown in T+2 whose head was T+1, and the atomic
and write lines with a core write shown on ``fab_awvalid`` in T+2 whose head
was T-1, in the acknowledge and the invalidation group alike.

Review row T3 is the stagger itself, checked in every test, and the
``droop_*`` tests show that the two trailing cores wrong alike roll back.
Every test prints ``stagger_slip`` and ``third_stagger_slip``. The outvote
tests print ``vote_to_fault`` (target 3), ``retire_to_recovery`` (4),
``resync_length`` (fixed, at most 80), ``resync_reexecuted`` (0) and
``rollback_length`` (56, as in the dual build), and ``stall`` prints
``stall_percent`` (under 3). ``make measure`` collects them from both suites.

The triple suite was written before the triple RTL was complete. It was run
on an intermediate state in which only ``rdd_stg``, ``rdd_cmp`` and
``rdd_sig`` had their triple logic, with the bound checkers left out, because
those of ``rdd_cmp`` and ``rdd_sig`` still held dual-build rules there. In that
state the clean runs of ``copysum``, ``mmio`` and ``lock`` met every check but
the read of ``CNT_RESYNC``, which was not yet mapped, with no stagger slip on
either trailing core. The outvote of the main core, and the two trailing cores
corrupted alike or apart, rolled back to the right target and ended on Spike's
state, with a rollback length of 55 against the interface's 56 and, for no
majority, a first record without its core field.

Once the triple RTL was in place, the whole ``top3`` suite ran on it with
``RDD_JOBS=2 dv/run_tests.sh build/t3 'top3/.*'`` (main at commit a22a1bf
with this testbench merged in). All 49 tests stopped in cycle 221, in the
boot self-test, on ``a_test_latency`` in ``dv/checkers/rdd_sig_chk.sv``. That
checker adds the core count to ``RDD_SIG_TEST_LAT`` a second time, so in the
triple build it expects the signature self-test compare one cycle later than
``rdd_defs.vh`` gives it. The run says nothing about the testbench checks,
and no test is listed for it in ``dv/known_failures.txt``.

We then ran the same 49 lines on the same commit with a local copy of that
checker whose latency is ``RDD_SIG_TEST_LAT``, as it was at c49555c. The copy
is not part of the project. In that run 46 tests passed and 3 failed, each
listed in ``dv/known_failures.txt``. The boot self-test still misses the
checker's AR group (``selftest``, ``selftest_device``), and in
``vote_main_resp`` the checker stops on the wrong load data that the main
core's flipped ``rready`` gives every core. The figures over that run:

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - figure
     - target
     - measured
   * - ``stagger_slip``, ``third_stagger_slip``
     - 0
     - 0 in 48 runs (``vote_main_resp`` stops before its end)
   * - ``vote_to_fault``
     - 3
     - 3 in 20 runs, every core and group but the main core's
       response readies
   * - ``retire_to_recovery``
     - 4
     - 4 in 4 runs
   * - ``resync_length``
     - fixed, at most 80 (62 by the schedule)
     - 62 in 38 runs
   * - ``resync_reexecuted``
     - 0
     - 0 in 36 runs
   * - ``rollback_length``
     - 56
     - 56 in 12 runs
   * - ``stall_percent``
     - under 3
     - 2.34

In ``resync_selftest`` the outvote was classified two cycles after the
self-test's halt rose, the halt wait ended in S+3 and ``main_resume`` came in
S+62. ``resync_restore`` passed with the model's rule for released stores
already queued at an uncorrectable classification. The whole ``make test``
was not run on the triple RTL.

A requested self-test holds ``main_ret_ready`` low from W+2 and, in these
lines, raises its halt between whole instructions (interface specification,
Self-test, where a part-retired instruction after the fourth raise gives the
halt in W+17 or the drop instead), so the last main record before the halt H
retires in H-4 at the latest, and
no marked close can fall in the last two main cycles before H any more. The
last close before the halt is now the stall close that the ready hold makes
in main cycle H-3, whose compare falls in H+1 (H+2 in the triple build),
after the halt. ``resync_selftest``, ``st_start_sig`` and ``st_start_sig_main``
corrupt that interval. The testbench writes the request while no interval is
pending, the open interval holds records and its length close (every
interval is 32 instructions long) is at least 14 instructions away, so
nothing closes before the hold. It flips the trailing copies of the first
main record retired after the request at their ports, and the try counts
only when the model made the stall close in H-3. Otherwise the self-test
runs and the test tries again, up to 24 times. In ``resync_selftest`` the
outvote is then classified in H+2 and S is H+3, when the third core's halt
reaches it. The core models acknowledge halt as early as they can
(``+halt_ack_max=1``), so every acknowledge is in well before S+6. The test
reports a miss when S is not M+6 of the stall close M, fails when the halt
wait ends after S+5, checks ``main_resume`` against the later of S+6 and the
end of that wait, and checks the restored state against Spike at every
recovery. ``st_start_sig`` and ``st_start_sig_main`` expect the rollback to
start in M+LAG+3. The main core's difference of ``st_start_sig_main`` is
made as the two trailing copies changed alike, which outvotes the main core
in the same way.

``resync_pair_selftest`` needs records left open at the halt for the
resynchronization close, so it keeps the stall close away instead. It
requests the self-test a few instructions before a length close, and changes
the third core's copy of a lane 0 record retired after the closing record
only when that close came in W-LAG+1 or later, which keeps the interval
pending in W+2 (the stall close needs none pending). Otherwise the self-test
runs, the request moves by one instruction and the test tries again.

A core model owes the ``restore_ack`` of a resume even when the next halt
reaches it first, and then acknowledges that halt within the contract's 64
cycles. Before, a model halted between a resume and its ``restore_ack`` never
pulsed it, and the block rightly declared a restore acknowledge timeout
(source 15) 64 cycles after that resume. This was the uncorrectable fault of
the earlier ``resync_selftest``, whose outvote could come just after the
self-test's resume. ``resync_after_selftest`` places that case on purpose and
fails with the old core model.

With these changes the lines
``top/(program_copysum|selftest.*|st_.*|fault_in_rollback|after_effect|cmp_resp|cmp_ack|repeat_target|sig_chk|sig_main)``
and
``top3/(program_copysum|vote_.*|resync.*|selftest.*|st_.*|outvote_.*|after_device_.*|split_.*|droop_.*)``
ran with ``RDD_JOBS=2 dv/run_tests.sh``, with the bound checkers taking each
unit's reset from its own reset stage. 61 passed, and ``top/st_start_cmp``
failed as listed in ``dv/known_failures.txt``, because the dual build's RTL
still drops a difference reported in L. The other lines of ``make test`` were
not run.

Reduced triple build
~~~~~~~~~~~~~~~~~~~~

``dv/top/test_triple_reduced.f`` builds the testbench on
``rtl/triple_reduced.f``, and ``dv/run_tests.sh`` runs
``dv/top/tests_triple_reduced.txt`` as the ``reduced3`` suite. The reduced
builds keep only x1 to x7 and the PC, so the committed programs cannot run
there. Every ``reduced3`` line plays ``reduced`` instead, a program of the
committed set that writes x1 to x7 only (``dv/tests/cases``). The restores and
the final registers and memory are therefore checked against Spike as in the
full build, and every rule of the model runs as in ``top3``.

The reduced sizes reach two cases that the full triple build cannot. A
store-watermark close needs only four buffer entries, so it can count in the
cycle in which the interval before it is outvoted, and ``RESERVE`` 1 makes the
pool short in every cycle, so most checkpoints are dropped before their
compare. Retirement ready also falls often in the reduced builds, and the
stall closes that follow cut most intervals to a few records (2,132 of the
2,280 closes of ``reduced3/program``), so length closes hardly occur. The
program therefore ends with 48 groups, each a fence, four stores to four
granules and 32 instructions that write no register. The fence's boundary
record closes the interval before the group at a known point.

.. list-table:: Reduced triple tests (``reduced3``)
   :header-rows: 1
   :widths: 24 76

   * - test
     - what it checks
   * - ``program``
     - clean run: Spike's final registers and memory, no recovery,
       ``CNT_RESYNC`` zero, and at least one store-watermark close and one
       short-pool drop (each checked against the design by the close check
       and ``CNT_VICTIM``)
   * - ``reset``
     - the block reset alone while the program runs (a miss unless the main
       core had retired some but not all of it), every ready low and halt
       high in reset, a transfer on every port in the first cycle after it,
       and the rerun ending on Spike's state
   * - ``watermark_at_outvote``
     - the checker outvoted on the interval that a group's boundary record
       closes, for 12 groups, by flipping a PC bit of that checker record.
       The case is the store-watermark close after the group counting in the
       classification cycle of the outvote, which needs the fourth store on
       the main port four cycles after the boundary record. ``RESERVE`` is 0
       here, so no drop moves the timing
   * - ``dropped_resync``
     - the checker outvoted on 24 instructions spread over the program, with
       ``RESERVE`` 1. The case is an outvoted interval whose checkpoint a short
       pool dropped before its compare, so its match moves no target and the
       resynchronization close alone gives the restore
   * - ``ack_deadline_rollback``, ``ack_deadline_resync``
     - the main core (a rollback) or the checker (a resynchronization)
       outvoted on AR, with every core raising ``halt_ack`` exactly
       ``RDD_HALT_ACK_MAX`` cycles after halt reaches its own port (S+65,
       S+67 and S+68), so the halt wait ends in E = S+69. The recovery keeps
       its 12 or 18 cycles, restores Spike's state and is not uncorrectable

``watermark_at_outvote`` and ``dropped_resync`` expect one resynchronization
per outvote and no rollback, check each restore against Spike and against the
main core's retired count, and read ``CNT_ROLLBACK``, ``CNT_RESYNC`` and the
first record. The cases depend on the retire rates that the seed draws, so
they are tuned like the ``reduced`` streams. With the committed seeds
``watermark_at_outvote`` reaches its case twice in 12 outvotes and
``dropped_resync`` seven times in 24.

Both suites ran with ``RDD_JOBS=2 dv/run_tests.sh build/final
'(top3|reduced3)/.*'`` on commit cdcbf88, whose RTL is that of 00e08e5, with
local copies of two bound checkers that are not part of the project. On that
RTL every triple test stops at the first clock edge on
``a_reset_third_readies`` in ``dv/checkers/rdd_stg_chk.sv``, because the
third core's readies are not all low at the first edge after the power-up
reset, and past that edge on ``a_main_out_t2`` in
``dv/checkers/rdd_cmp_chk.sv``, whose model of the compare leaves reset one
cycle before the unit does. The first copy skips only the first edge of the
simulation, so the first edge of a reset in mid-traffic is still checked, and
the second follows the unit's reset one cycle late. With them 48 ``top3``
tests passed, ``vote_main_resp`` and ``outvote_at_head`` failed as listed, and
the four ``reduced3`` tests passed. No run had stagger slip on either trailing
core. ``resync_length`` was 62 in 44 full-build runs and 18 in 36
reduced-build runs, and ``rollback_length`` was 56 in 12 runs. Of the 67 vote
events in ``top3``, three kept back a head read that no store held, by the
vote alone. ``make test`` was not run as a whole, and neither were the dual
builds' suites, which share the model and testbench.

Latest suite runs
~~~~~~~~~~~~~~~~~

The four top-level suites ran on commit 9674b4c, one command at a time:
``RDD_JOBS=2 make test NAME='top3/.*'``, then ``NAME='top/.*'``, then
``NAME='reduced/.*|reduced3/.*'``. Only documents and
``dv/known_failures.txt`` changed after that commit. The unit tests,
``make coverage``, ``make formal``, ``make mutants`` and ``make sweep`` were
not run.

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 12 48

   * - suite
     - lines
     - passed
     - failed
     - known failures
   * - ``top``
     - 55
     - 54
     - 0
     - ``top/merged``
   * - ``reduced``
     - 12
     - 12
     - 0
     -
   * - ``top3``
     - 89
     - 89
     - 0
     -
   * - ``reduced3``
     - 4
     - 4
     - 0
     -

No run had stagger slip on the checker or the third core. The figures that
these runs printed:

.. list-table::
   :header-rows: 1
   :widths: 30 20 25 25

   * - figure
     - target
     - ``top`` and ``reduced``
     - ``top3`` and ``reduced3``
   * - ``mismatch_to_fault``, ``vote_to_fault``
     - 3
     - 3 in 8 runs
     - 3 in 21 runs
   * - ``retire_to_rollback``, ``retire_to_recovery``
     - 4
     - 4 in 9 runs
     - 4 in 4 runs
   * - ``rollback_length``
     - 56 (12 reduced)
     - 56 in 41 runs, 12 in 6
     - 56 in 198 runs
   * - ``resync_length``
     - 62 (18 reduced)
     -
     - 62 in 420 runs, 18 in 36
   * - ``resync_reexecuted``
     - 0
     -
     - 0 in 454 runs
   * - ``stall_percent``
     - under 3
     - 2.08
     - 2.30

An earlier ``top3`` run of the same lines on commit 027b27f, before the model
dropped beats that reach the fabric port during a halt, had 88 passed and
``st_after_boot_9`` failed as then listed.

Limits
------

Two corner cases cannot happen in the full build. A store-watermark close needs
32 buffer entries, at least 16 retirement cycles, while a mismatch is classified
4 cycles after the main core's close, so the interval after a mismatching one
never reaches its watermark before the halt. ``close_at_mismatch`` covers the
same collision with a boundary close instead. The reduced build (4-entry
watermark) runs the watermark case recovered in
``reduced/watermark_at_mismatch`` and without a target in
``reduced/watermark_no_target``, and the reduced triple build runs it with an
outvote in ``reduced3/watermark_at_outvote``. Likewise the
target and live maps together pin at most 96 slots of a group, and a pending
checkpoint lives only until its compare two cycles after its close, so the
full build drops a checkpoint only behind a mismatch. ``merged`` fails when no
checkpoint was dropped, and the rollback to an older target runs in the reduced
build (``reduced/older_target``). The stall of design review case 6 needs the
reduced build's 8-slot groups.

In ``split_close`` the model counts the pauses inside an instruction in which
the held-read or the idle condition held. The test fails unless each count
reaches 8 and the model predicts at least 8 held-read closes in the run
(``make test NAME=top/split_close`` reaches 20 of 20 pauses for both
conditions). We use a synthetic stream because no committed program retires
a continued record while its open interval holds a buffered store. In
``copysum`` the 100 continued records (``fcsr`` writes of FP instructions)
come at least 1,214 instructions after the last store, more than the longest
interval of 1,024, and the trap and CSR writes of ``mmio`` follow device
stores and boundary records only. A stall close between the records of one
instruction is not tested. For pool slots it cannot happen in the full build,
because the pool is never short while no interval is pending. For
store-buffer space it would need the buffer nearly full of released stores
that drain slowly while no interval is pending, and no test builds that.

Retire-rate randomness comes from the core models, so a port that accepts a
transfer while its logic is in reset is only checked for the APB, invalidation
and interrupt ports. The core ports are held in halt by the contract during the
boot self-test.

Release 1.0
-----------

For release 1.0 the checks below ran on clean checkouts of the release
commits, on one 8-core machine that was running layout jobs at the same time.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - run
     - result
   * - ``.ci/run``
     - lint, elaboration, all twelve formal tasks, the mutants (29 killed,
       3 equivalent) and ``make test`` (72 passed, 0 failed, 2 known:
       ``top/merged`` and ``unit/rpl_wait``) passed in 64 minutes. The last
       step of ``make coverage`` failed on four exclusion lines whose line
       numbers a merge had moved. With the numbers corrected the report,
       run again over the same coverage data, passes with 100% of lines,
       branches and expression terms after exclusions
   * - ``make measure``
     - every target met (README)
   * - ``make model``
     - both models, no error
   * - ``make sweep SEEDS=3``
     - 162 runs of the release RTL: 151 passed, 3 known (``top/merged``) and 8
       missed their tuned case (``older_target`` 2, ``older_target_late`` 2,
       ``merge_burst`` 1, ``pending_full_dropped`` 3). The three runs of
       ``pending_full_dropped`` first failed on their own case-reach check,
       which the next commit reports as a miss like the other tuned tests, and
       their rerun reports three misses
   * - ``make synth``, ``make gls``
     - on a commit with the same RTL: nothing fails before placement, and
       the netlist passes ``program_copysum`` and the X check
   * - ``make pnr``
     - only the units whose RTL changed since their last layout, as far as
       the time allowed (README)

The 50-seed sweep above ran on the RTL and testbench from before the release
fixes. Not run for the release: the 50-seed sweep on the release RTL, a sweep
of the unit tests, gate-level simulation of more than one test or with
delays, and a layout of ``rdd_stg``, whose RTL changed in the release.
