Design review
=============

The plan was reviewed twice before design work, by readers who had only the
requirements and the plan and who worked concrete cases through it. Each row
below is a case that broke the plan, what was changed, and the test or run that
shows the change. A test named here is a line of ``dv/top/tests.txt`` or a unit
test under ``dv/unit``. Where no test exists yet the row says so, and the case
is also in the known issues of the README.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - A store sits in the open interval and a load to the same line misses.
       The read waits for the store, the load blocks retirement and the
       interval never closes. A doorbell store followed by a wait for
       interrupt hangs the same way.
     - high
     - Unmarked closes after the last retired record: a held read with
       buffered stores in the open interval, and idle retirement with
       buffered stores.
     - ``program_idle_close``, the idle close at the end of every program run
   * - 2
     - A read fails comparison, or waits behind the mismatching interval's
       stores. The core waits for its response before acknowledging halt, so
       rollback never passes its first step.
     - high
     - Cores abandon outstanding transactions at halt and acknowledge within
       a bound. The block drops unsent requests and the responses to
       abandoned ones, but still logs device, atomic and exclusive results.
     - ``cmp_ar``, ``sig_chk``, ``sig_main``
   * - 3
     - A diverged checker keeps driving different outputs before halt reaches
       it and acknowledges halt at another cycle. Each was taken as an error
       during rollback, so one transient became uncorrectable.
     - high
     - Mismatches from the recoverable classification to the second halt
       acknowledge are counted and recorded only. No core request goes out in
       that window and each core's acknowledge is awaited on its own.
     - ``after_effect``
   * - 4
     - An exclusive store (or a device read) went out before the interval
       ending just before it had matched. That interval then mismatched, and
       re-execution saw its own lock set and spun.
     - high
     - Device reads, atomics and exclusive stores go out only when the target
       is the boundary just before them. That checkpoint is never dropped
       while the request waits.
     - ``program_lock``, ``program_mmio`` (model check of every special request)
   * - 5
     - After a rollback to just before a logged device read, a pending
       interrupt is taken first and the handler's device read is compared
       with the log entry and declared uncorrectable.
     - medium
     - Interrupt lines to both cores are held low from resume until the
       replay pointer reaches the log tail.
     - ``device_replay``
   * - 6
     - In the reduced build the target and live maps can fill a parity group.
       All pending checkpoints are dropped, retirement stalls and no close can
       come.
     - medium
     - A slot stall with no pending checkpoint makes an unmarked close, whose
       match frees the old target's slots. The reserve register is bounded.
     - ``reduced/merged`` runs to its end in the 16-slot build. The model
       predicts every slot-stall close from the ports, checks each against
       the design cycle by cycle, and the test fails if none was made
   * - 7
     - Reset, or an uncorrectable halt, with fabric transactions outstanding.
       A stale response answers a new request, or an AW is left without its W.
     - medium
     - After uncorrectable, owed write beats are sent and responses drained
       until idle. ``fabric_idle`` is given and reset is allowed only with
       the fabric or while idle.
     - ``no_target``, ``fault_in_rollback``, ``reset``, ``unit/stg_fabric_idle``
   * - 8
     - A fence after a retire bubble, or a device request, closed the interval
       after its last record had already retired, so rollback could not start
       four cycles after that retire.
     - high
     - The core retires a boundary record before every fence, device access,
       atomic and exclusive store, and the interval closes after it. Unmarked
       closes take T from the empty retirement cycle.
     - ``close_at_mismatch``, ``sig_*``
   * - 9
     - The T+4 path ran from the mismatch register through classification,
       rollback start and the bundle register with no register between units.
     - medium
     - Compare and classify in T+2, register the rollback start in T+3, halt
       at the port in T+4.
     - ``sig_*`` (halt exactly in T+4)
   * - 10
     - With one bank per lane of a parity group, one bank can hold every
       pinned slot while the other is empty, and a same-parity pair stalls
       forever while the group shows free slots.
     - high
     - Slots come from either bank of the group, a lone record takes the
       emptier bank, and each bank has a one-entry write holding register.
     - ``unit/rcm`` (bank skew case), ``stall``
   * - 11
     - No 96 x 72 macro exists. A one-port store-buffer RAM caps retirement
       near 17% stall.
     - medium
     - Pool data in one fakeram7_128x64 per bank with check bits in flops.
       Store-buffer tail in flops and a staging FIFO into two
       fakeregfile_64x64 with release bypass.
     - ``stall``, and ``make pnr`` of ``rdd_cps_pool`` with its four macros
       (placed and globally routed, detailed routing not finished)
   * - 12
     - Separate lane-0 and lane-1 CRC variants cost about 37,000 cells per
       core.
     - low
     - The linear data terms are shared and each accumulator is its own
       module.
     - ``make pnr`` lays ``rdd_sig`` out as its own run (24,033 cells after
       synthesis), globally routed, detailed routing not finished (686
       violations left after three passes)
   * - 13
     - Back-to-back MMIO writes (fence, device store, fence, device store)
       needed two closes in one cycle.
     - medium
     - Boundary records make one close a cycle enough. A length or store
       close that meets a boundary record moves after it.
     - ``program_mmio`` with the model's close check

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 2.1
     - Two pairs run store, fence, load on crossed addresses. Both fences
       retire with the stores still buffered, both loads hit in L1 and both
       return the old value, which a full fence forbids.
     - high
     - ``st_drained`` to both cores, with the stagger. A fence does not
       complete, and no younger load executes, until it is high.
     - model check of ``st_drained`` and the fence rule in every program test
   * - 2.2
     - A diverged checker changes its predictor or instruction cache before
       halt. After the rollback the cores' timing differs and the transient
       becomes uncorrectable.
     - medium
     - On ``dc_inv`` each core puts all unrestored state that can change its
       outputs or timing into a fixed state. This is a core contract rule.
     - ``hidden_state`` (core models with an instruction cache that follow
       the rule recover), ``hidden_state_broken`` (a checker that keeps its
       cache over ``dc_inv`` leaves step after the resume and the pair is
       declared uncorrectable)
   * - 2.3
     - After a rollback to the boundary before a device read, the boundary
       record retires again and closes an empty interval. Its match frees the
       unreplayed log entry, and a repeated mismatch rolls back to a new
       target and is classed as recovered.
     - high
     - Log entries are freed only after their instruction retired again and
       the target passed it. A target reached without retiring an instruction
       counts as the previous target.
     - ``device_replay``, ``device_replay_repeat``
   * - 2.4
     - A requested self-test halts the pair while a device read is
       outstanding. The cores reissue it after the self-test and it reaches
       the device twice.
     - medium
     - After a requested self-test the replay pointer moves back to the
       oldest entry whose instruction has not retired, and the reissued read
       is answered from the log.
     - ``selftest_device``
   * - 2.5
     - After a rollback between LR and SC the core has no reservation, fails
       the SC locally and never uses the logged success, so it spins on its
       own lock.
     - high
     - ``resume_excl`` tells the core that the oldest logged request is an
       exclusive store, which it must issue whatever its reservation says.
     - ``excl_replay``
   * - 2.6
     - Interval A's checkpoint is dropped, so its store waits for open
       interval B, which has no stores. A read then waits on A's store, and
       no unmarked close applies, so the pair hangs.
     - high
     - Held-read and idle closes look at buffered stores anywhere after the
       newest kept checkpoint, not only in the open interval.
     - ``reduced/held_dropped`` (a held-read close frees the read) and
       ``reduced/doorbell_dropped`` (an idle close frees a doorbell store),
       both with retirement ready never low. On a copy whose two closes look
       only at the open interval's stores, as the plan first had them, both
       fail on their own checks and on the model's. The read never completes
       and the doorbell store stays buffered while the core waits.
       ``reduced/held_merged`` shows the slot-stall close of the same case

Release review
--------------

Before release 1.0 the RTL was read unit by unit against the interface,
looking for data corruption and hangs, and each suspected case was run as a
directed unit test. The specification was also completed where it had left a
drop outcome open. The rows below are the cases that failed, the fix and the
test that now shows it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 3.1
     - A held-read, idle or stall close fell between the records of a CSR
       instruction or trap. A rollback to that checkpoint restores the
       instruction's first writes without its last and resumes past it.
     - high
     - An unmarked close waits until the newest record on the main port has
       no continued flag. The model makes the same rule.
     - ``unit/ivl_split``, ``top/split_close`` (fails on the old RTL), the
       assertion ``a_close_whole_instr``
   * - 3.2
     - The 8-bit target id wrapped, so a fault 256 target moves after a
       rollback was taken as a repeated target and the pair halted until
       reset.
     - high
     - The error unit forgets the last rollback's target as soon as the
       target moves on.
     - ``unit/ivl_err``
   * - 3.3
     - A match that moved the target in the cycle a mismatch was classified
       was applied after the classification, while the rollback restored the
       moved target.
     - medium
     - The match is applied first for the no-target and repeated-target rules
       and the record's tag.
     - ``unit/ivl_err``, ``unit/err``
   * - 3.4
     - A requested self-test could start in the cycle a rollback started. It
       then masked a mismatch during the restore.
     - high
     - A requested self-test never runs during a rollback. It starts after
       the rollback's resume.
     - ``unit/rbk_stc``
   * - 3.5
     - In the reduced build, back-to-back fences made every close drop the
       oldest checkpoint. The target stood still, the 4-bit tags wrapped, and
       a store of the open interval was released.
     - high
     - Retirement ready falls while the open tag leads the target by more
       than 10, and that stall makes the stall close.
     - ``unit/ivl_vsb_reduced``, ``unit/ivl_vsb`` (full build never
       stalls), the assertion ``a_tag_lead``
   * - 3.6
     - ``fabric_idle`` was high in the first cycle of a request on an idle
       fabric port, so a reset taken then could leave a transaction
       outstanding.
     - medium
     - ``fabric_idle`` is also low while AR, AW or W is valid.
     - ``unit/stg_fabric_idle``
   * - 3.7
     - An APB read right behind a self-test request or a fault clear
       returned the value from before the write.
     - medium
     - The clear acts in the write's access phase and ``STATUS`` bit 2 shows
       a request from the next cycle.
     - ``unit/stc_apb``
   * - 3.8
     - The replay log never answers a replayed request that arrives in the
       same cycle as the response of its entry. ``rdd_stg`` held every
       special request while ``rpl_full`` was set, so a replayed request
       would wait forever once the log had filled, because its entry is
       freed only after it has been replayed. The block produces neither
       case, since ``rdd_stg`` starts a special request only with nothing
       outstanding and the log never fills.
     - low
     - The log takes the response from the port when the request meets it.
       ``rdd_stg`` asks the log whatever its fill, and only a request that
       the log did not answer waits in the send state for a free entry.
     - ``unit/rpl_wait``, ``unit/rpl`` (request in its response's cycle,
       replay of a full log), ``unit/stg`` (special requests while the log
       is full), ``a_answer_filled``
   * - 3.9
     - The interface left open which count fills the pending list, and from
       where the tag lead is counted before the first target.
     - medium
     - The list counts kept checkpoints, and the lead before the first
       target counts from the interval before interval 0, as the design
       does.
     - ``reduced/pending_full_dropped``, ``reduced/rows_full_at_match``,
       ``reduced/lead_no_target``
   * - 3.10
     - The interface gave no latency for ``st_drained`` and said a log
       answer gives R before B.
     - low
     - The interface gives the 3-cycle latency with the core's wait before a
       fence, and allows R and B in one cycle.
     - ``a_drained_falls_after_store`` and
       ``a_drained_falls_only_after_store`` in every top-level test

After release 1.0
-----------------

Cases found in the RTL after the release, each with its fix and the test that
failed before it.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - #
     - failing case
     - severity
     - fix
     - test
   * - 4.1
     - The escalation window restarted at every rollback inside it. With
       ``ESC_COUNT`` 3, three rollbacks each less than ``ESC_WINDOW`` cycles
       apart but spread over more than one window were declared
       uncorrectable, although the interface counts only the rollbacks in
       the window that the first one opened.
     - medium
     - The window runs from the rollback that opened it, and a later
       rollback inside it only counts.
     - ``unit/err``
   * - 4.2
     - In the reduced build a run of fences makes every close drop the
       oldest checkpoint, so the target stands still. The closes that tag
       room still let through left the lead at 14 with a record in the open
       interval, and an idle, held-read or resynchronization close then made
       it 15, one more than the interface allows. The ``rdd_vsb_vote`` cover
       reached 15 in the reduced triple build. Tags did not wrap.
     - low
     - Tag room stops retirement above a lead of 2^RDD_TAG_W - 7 (9), so the
       three closes after the ready falls stop at 13 and the unmarked close
       at 14.
     - ``unit/ivl_vsb_reduced`` (fails on the old RTL with a lead of 15),
       ``rdd_vsb_vote`` prove and its cover of a lead of 14,
       ``a_full_tag_lead``
   * - 4.3
     - ``rdd_rbk`` counted a ``halt_ack`` left over from the boot halt. A
       halt that came within a few cycles of the boot halt's end, such as a
       self-test requested right after boot, could end its wait while a core
       was still running. The triple-build proof needed an assumed 8-cycle
       gap after boot to hold.
     - medium
     - After the boot halt a core's acknowledge counts only once
       ``halt_ack`` has been low at its port. The core contract says a core
       drops ``halt_ack`` for a cycle before it acknowledges the next halt.
     - ``unit/rbk_boot_ack``, ``unit/rbk_boot_ack_triple`` (both fail on the
       old RTL), ``top/st_after_boot_*``, ``top3/st_after_boot_*``, the
       ``rdd_rbk`` and ``rdd_rbk_triple`` proofs without the gap

Review of the triple-core build plan
------------------------------------

The plan of the triple build was reviewed the same way before its RTL was
written, from the requirements, the released architecture and the plan. The
tests named here are top-level tests of the triple build (``top3``) and unit
tests, with their state on the current tree.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - T1
     - The checker is outvoted while the main core is between the records of
       a trap, with three of its four records retired. Ready falls, the last
       record never retires, and the resynchronization close after the third
       record checkpoints half an instruction, which all three cores then
       share undetected. Leaving the close out instead re-executes
       instructions.
     - high
     - The resynchronization close is made only after an instruction's last
       record. When the newest main record carries the continued flag, the
       sequence is a rollback to the target as it stands, counted as a
       rollback.
     - ``top3/resync_split`` (an outvote between the records of one
       instruction on a synthetic stream, passes) and ``unit/resync`` (the
       continued-record fallback). A trap and a CSR instruction of a
       committed program are not reached
   * - T2
     - A compared device read waits at the fabric port for older store
       responses when the checker is outvoted. Unsent core requests were not
       dropped, so after the resume the reissued read goes out beside the old
       one and the device is read twice (an atomic would update memory
       twice).
     - high
     - From the resynchronization start the fabric port behaves as after a
       recoverable mismatch: no new core request goes out and unsent core
       requests are dropped at the halt.
     - ``top3/resync_device`` (a compared device read held at the fabric
       port when the checker is outvoted, the model checks that it reaches
       the fabric once, passes) and ``unit/stg_triple`` (the drop at the
       halt). An atomic is not tested
   * - T3
     - With the third core one cycle behind the main core, a two-cycle
       supply droop gives the main core and that core the same wrong sum.
       They outvote the correct checker, and the wrong store is released and
       the wrong value becomes the target. The dual build's two-cycle
       stagger catches the same droop.
     - high
     - The third core runs three cycles behind the main core, after the
       checker, so a disturbance of up to two cycles can corrupt only the two
       trailing cores alike, which outvotes the main core and rolls back. The
       vote counts from the third core's cycle, and core requests reach the
       fabric one cycle later.
     - ``top3/droop_chk_third`` and ``top3/droop_chk_third_sig`` (checker
       and third core corrupted alike roll back, pass), the third core's
       stagger check in every ``top3`` test, and the proof
       ``rdd_stg_stagger_triple``. The proof that no fabric request leaves
       from a cycle whose group does not have the main core in its majority
       is not written
   * - T4
     - A core is outvoted while a requested self-test has already halted
       the cores, so every halt acknowledge is in. The restore then waits for
       the compare of the resynchronization close instead, the sequence is
       four cycles longer than with late acknowledges, and its length is not
       fixed.
     - medium
     - The schedule starts at the later of the close's compare (S+6) and the
       end of the halt wait, and the length is counted from the start less
       the acknowledgement wait beyond S+6. It is 62 cycles every time.
     - ``unit/resync`` (62 cycles with the acknowledges already in and with
       late ones), ``top3/resync_selftest`` (the outvote of the stall close
       made in a requested self-test's ready hold, classified with the main
       core and the checker halted and S in the third core's halt cycle,
       every acknowledge in before S+6, resume in S+62) and ``top3/st_start_cmp`` (the outvote
       classified in the self-test's start cycle)

Review of the triple build as it landed
---------------------------------------

The triple build's RTL, its tests and a clean CI run were read once more after
the build first landed. Each row is a fault found there, with its fix and the
test or run that shows it.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 5.1
     - In the triple build ``rdd_sig`` compared the held main, checker and
       third signatures in its output cycle, two 64-bit compares and the
       vote, and the result went on into ``rdd_err``'s classification and
       ``rdd_ivl``'s target update in the same cycle.
     - medium
     - The third accumulator compares its next value with the main and
       checker signatures in T+1 and registers both differences. Only the
       shared three-way vote (``rdd_vote3``) and the mask remain in the
       output cycle. The dual build's main against checker compare is still
       made in the output cycle (known issues).
     - ``unit/sig_vote`` (every vote in exactly T+2 of the third core's last
       record), the ``top3`` vote tests with unchanged figures. A timing run
       of the triple build is listed in the README
   * - 5.2
     - ``stc_st_active`` was formed from ``cmp_mismatch_q``,
       ``err_rollback_start`` and the mask in ``rdd_stc`` and gated
       ``rdd_err``'s classification and fed ``rdd_stg`` and ``rdd_ivl`` in
       the same cycle.
     - medium
     - ``stc_st_active`` is a register. A requested self-test has a start
       cycle L with the mask still down, and in the lead cycle L+1
       ``rdd_stc`` gives the start back from ``rdd_err``'s registered
       outputs, while ``rdd_err`` takes the same decision from its own
       registers.
     - ``unit/stc``, ``unit/stc_triple``, ``unit/rbk_stc``,
       ``unit/rbk_stc_triple``, ``unit/err`` (all fail on the old RTL)
   * - 5.3
     - The dual build dropped a mismatch reported in a requested self-test's
       start cycle. It was never classified, recorded or graded.
     - high
     - It is classified under the ordinary rules in both builds, and the
       self-test runs after the recovery (a change from release 1.0).
     - ``top/st_start_cmp`` (every group), ``top/st_start_sig``,
       ``top/st_start_late``, ``top3/st_start_cmp``,
       ``top3/st_start_cmp_third``, ``top3/st_start_cmp_main``,
       ``top3/st_start_sig_main``, ``top3/st_start_late``, ``unit/rbk_stc``
       (``top/st_start_cmp`` fails on the old RTL)
   * - 5.4
     - Every flop of a unit hung on the one reset synchronizer of
       ``rdd_top``. ``rdd_vsb`` laid out alone failed its recovery check by
       75.9 ps on that net.
     - medium
     - Each unit drives its reset tree from one reset stage of its own
       (``rdd_rst_stage``), one clock after the synchronizer, so the block
       leaves reset one cycle later than in release 1.0.
     - ``a_unit_resets_equal`` and ``a_unit_reset_one_late`` in every
       top-level test, the reset-net count of ``make elab``, ``top/reset``,
       ``top3/reset``, ``reduced3/reset``
   * - 5.5
     - ``top3/vote_main_resp`` stopped in the testbench: every core model
       took the main core's changed response stream and failed on it before
       the rollback restored them.
     - low
     - Each core model accepts wrong responses from its own lag until its
       next restore and checks everything after it.
     - ``top3/vote_main_resp`` (passes, off the known-failures list)
   * - 5.6
     - ``top3/resync_selftest`` missed row T4's case and saw an
       uncorrectable at the resume. The outvote came after the self-test, and
       the core model dropped the ``restore_ack`` it owed for the self-test's
       resume when the resynchronization halted it, so the design's
       restore-acknowledge timeout was right.
     - low
     - The test places the outvote in the two cycles before the self-test's
       halt, and the core model sends an owed ``restore_ack`` through a new
       halt. The design was not changed.
     - ``top3/resync_selftest`` (passes, off the list),
       ``top3/resync_after_selftest``
   * - 5.7
     - The ``top3`` checks were weaker than the interface: fabric requests
       were checked as blocked one cycle late, the restored state was
       compared with Spike after the last recovery only, and the reduced
       triple build had no suite.
     - medium
     - The model checks the block from T+2 of every classified vote event,
       every restore is compared with Spike (and a resynchronization with
       the main core's retired count), and the ``reduced3`` suite runs
       ``program``, ``reset``, ``watermark_at_outvote`` and
       ``dropped_resync``.
     - ``top3/outvote_at_head`` found that a read that became the head of
       the issue queue in T+1 still reaches ``fab_arvalid`` in T+2. It is a
       listed known failure (README)
   * - 5.8
     - ``.ci/run`` took 33 minutes on eight cores, and every simulation ran
       twice, once in ``make test`` and once in ``make coverage``.
     - low
     - Every simulation runs once in a coverage build, ``make coverage``
       reads its data, and builds and mutant runs share job tokens.
     - ``.ci/run`` on a clean clone, 18 minutes on eight cores (README)
   * - 5.9
     - ``make coverage`` counted only the dual suites, so the triple tests
       were never read and ``rdd_cmp`` stood at 68.3% of its lines.
     - medium
     - Every suite's data is read, each unit is checked against the 90%
       bars, and the triple build has cover points for every vote outcome
       and resynchronization step.
     - ``make coverage``
   * - 5.10
     - ``rdd_sig`` did not converge in detailed routing at 28% utilization
       (3,378 violations after the first pass), and its largest logic is
       the CRC update's XOR matrix over both lanes.
     - medium
     - The main accumulator registers its data terms instead of both
       records, and each accumulator folds its state into lane 0's matrix.
       The dual ``rdd_sig`` goes from 25,248 to 23,828 cells and from 976 to
       658 flops in a Yosys ``synth -flatten``. The checker and third
       accumulators have no spare stage, so their data terms stay in one
       cycle.
     - ``unit/sig`` and ``unit/sig_vote`` (bit-exact CRC-64 against the
       testbench's bit-serial model). No layout of the new ``rdd_sig`` has
       run (README, Known issues)
   * - 5.11
     - A core read that the fabric master loaded in T+1 of a vote event
       still reached ``fab_arvalid`` in T+2, because the load was decided
       before the vote reached ``rdd_stg`` (``top3/outvote_at_head``, row
       5.7).
     - medium
     - In the triple build the fabric port holds a request that was not yet
       shown off its valid from the vote's T+2 and withdraws it at the halt.
       Core writes enter only empty AW and W queues, and the replay-log issue
       waits until the request was shown. The dual build is unchanged.
     - ``top3/outvote_at_head`` (passes, off the known-failures list),
       ``top3/sweep_*``, ``rdd_stg_vote`` prove (fails at step 16 on the old
       RTL), ``a_vote_no_new_ar``, ``a_vote_no_new_aw``
   * - 5.12
     - A rerun of the mutant draw at the commit that added the table gave
       nine rows the committed table never held, and three survivors were
       excused on an argument or a bounded miter.
     - low
     - Seven rows came back as m47 to m53 (the other two are m35's fault
       and a line that is gone). Two new test cases kill m48 and m51, and
       five survivors are proved equivalent by unbounded miters.
     - ``make mutants`` (no row waived, verification plan, Mutants)
   * - 5.13
     - In the dual build ``rdd_sig`` compared the held main signature with
       the checker signature (64 bits) in its output cycle, and
       ``sig_cmp_mismatch`` went on into ``rdd_err`` and ``rdd_ivl`` in the
       same cycle, so the compare tree and the classification shared one
       period. The triple build already registered its differences.
     - low
     - The checker accumulator compares its forming signature with the held
       main signature and registers the difference, with the inverse
       advance for two-lane closes, as the third accumulator does in the
       triple build. The ports see the same cycles and values.
     - ``formal/sig_equiv.sh`` (dual and triple builds against the earlier
       source, unbounded), ``unit/sig``, ``unit/sig_vote``, ``top/`` and
       ``top3/``. No layout of the new ``rdd_sig`` has run
   * - 5.14
     - In the dual build a core request that the fabric master loaded in
       T+1 of a checker mismatch still appeared on ``fab_arvalid`` (or
       ``fab_awvalid`` and ``fab_wvalid`` for a special write) in T+2,
       because the load was decided before the mismatch flags reached
       ``rdd_stg``. The triple build already held such a request, so the two
       builds followed different rules from one source (``unit/stg_head``,
       a listed known failure).
     - medium
     - The vote hold of ``rdd_stg_fabric`` and ``rdd_stg_issue`` runs in both
       builds on one code path. A request loaded in T+1 is held off the port
       from T+2 and withdrawn at the halt with its outstanding counts, a
       core write enters only empty AW and W queues, and the replay-log
       issue comes only once the request has shown. The interface gives the
       cycle for both builds (Fabric port).
     - ``unit/stg_head`` (passes, off the known-failures list),
       ``rdd_stg_vote_dual`` prove (a bounded run fails at step 15 on the
       old RTL), ``a_vote_no_new_ar``, ``a_vote_no_new_aw`` and
       ``a_vote_no_new_w`` in every dual and triple simulation, mutants m54,
       m55 and m57 (killed by ``unit/stg``) and m56 (proved equivalent).
       ``top/hold_fill``, ``top/hold_device``, ``top/hold_atomic`` and
       ``top/hold_excl`` load each kind of request in T+1 of a mismatch in
       another group and fail on the RTL before the change

Review of the split-mode plan
-----------------------------

The plan of split mode was reviewed the same way before its RTL was
written, from the requirements, the released architecture and the plan. The
top-level tests named here marked "listed" still fail on the integrated RTL
(``dv/known_failures.txt``), so those fixes are shown so far by unit tests,
bound checkers and the protocol model only.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - Lockstep to split with the ring's head at 40 and 30 released entries
       still in it at resume: the checker's first stores overwrite main
       entries in its half. Split to lockstep with the main half wrapped
       (head 28, tail 4): the rejoined ring takes in the checker's released
       entries 32 to 63 and sends them again.
     - high
     - The mode changes in either direction only once the whole buffer is
       empty with every write response in (the drain, cycle D), and the
       halves or the ring start from their bases.
     - ``unit/vsb_split``, ``unit/vsb_split_reduced`` (switches each way
       with entries live in both halves, bases checked after each change),
       the mode-change assertions of ``rdd_vsb_chk`` and ``rdd_rbk_chk``,
       ``ivl_split`` (fails without the drain wait and without the base
       reset), ``top/split_wrap`` (passes)
   * - S2
     - The checker stores to normal memory, then fences and loads, spins on
       another line, or parks in WFI after writing its parked flag. Its tail
       entry never closes, so the load waits forever, the main core never
       sees the flag, and the switch back never drains.
     - high
     - The checker's tail closes as soon as the release side could take it,
       at every boundary record and at halt.
     - ``unit/vsb_split`` (a checker store followed by a fence and loads, a
       load loop and nothing), ``ivl_split`` (deadlocks without the closes),
       ``top/split_tail`` (passes)
   * - S3
     - Split mode, checker parked, stall workload: the store close at 32
       entries fills the main half, so every close waits for match, release
       and the registered ready (12 to 16% stall), and at 31 entries ready
       never rises again until the idle close. Strictly alternating RAM turns
       give the main core 0.5 granules a cycle against 0.6 needed.
     - medium
     - In split mode the main core's store close comes at 16 entries, and
       the RAM write and release-read turns are work-conserving.
     - ``unit/ivl`` (the close at 16 in split mode), ``unit/vsb_split`` (the
       turn assertions), ``top/split_stall`` and ``top/split_stall_both``
       (``split_stall`` is listed: with the checker parked the main core
       stalled on 14.29% of cycles, against under 3%; ``split_stall_both``
       passes and measured 45.24% for the main core)
   * - S4
     - Switch to split, halt at H, pending interval P compares at H+3. With
       acknowledges at H+1 and H+3 P's mismatch counts as after the second
       acknowledge and is uncorrectable, with slower acknowledges it is a
       counted rollback, so one transient gets either class.
     - medium
     - Every pending result of a switch is recoverable and counted. The
       after-acknowledge rule starts at A, the later of the second
       acknowledge and the last pending result.
     - ``unit/rbk_split`` (a pending mismatch from three cycles before to
       seven after the second halt acknowledge, with ``ESC_COUNT`` 1),
       ``top/split_mismatch_before``, ``_at`` and ``_after`` (all pass)
   * - S5
     - Split to lockstep: the main core is halted holding line L, the
       checker's store to L is released, the fabric holds its write response
       until the main core's invalidation is taken, and the halted main
       core's invalidation FIFO is full. The drain never ends.
     - medium
     - While the pair is halted for a switch, the fabric's invalidations are
       accepted and dropped and both invalidation FIFOs emptied, which is
       safe because the switch invalidates both L1 data caches and a halted
       core cannot refill.
     - ``unit/stg_split`` (the held write response), ``ivl_split``
       (deadlocks without the drop), ``top/split_inv_hold`` (passes)

Review of the halt rules after split mode
-----------------------------------------

These faults were found in the integrated RTL after split mode landed, by
working concrete cases through the interface's halt and self-test rules.
Each fix comes with a test that fails on the RTL before it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - H1
     - A ``CTRL`` self-test request in W, the first record of a CSR
       instruction (continued flag) retired in W+4, halt at the main port in
       W+5. The second record never retires, and the resume at the live PC
       without restore writes executes the CSR instruction again, so a
       register is wrong after a self-test that passed.
     - high
     - A requested self-test first holds retirement ready low and raises its
       halt only in a held cycle whose newest main record ends its
       instruction. While an instruction is part-retired, ready is raised
       again for one cycle in three. The hold is also a stall-close cause.
     - ``unit/stc`` (one- to three-record instructions),
       ``top/selftest_inside_csr``, ``top/selftest_inside_pause`` (fail on
       the RTL before the fix), the reference model's halt-cycle check in
       every test that requests a self-test, ``rdd_stc_chk``
   * - H2
     - A self-test requested during a switch back or a rollback raised its
       halt only four cycles after the last restore acknowledge, where the
       interface gives R+2 (``main_halt`` at the port in R+4). The same held
       for a request made from R+2 of a self-test's own resume until its
       restore acknowledges.
     - low
     - ``rdd_rbk`` leaves its acknowledge wait for the self-test's halt from
       R+2 on, and a halt acknowledge counts only after that core's
       ``restore_ack``. ``rbk_done`` still follows the last restore
       acknowledge.
     - ``unit/rbk_split``, ``unit/rbk_stc``, ``top/split_selftest``,
       ``top/selftest_after_rollback``, ``top3/st_start_late``
   * - H3
     - Split mode, ``fab_arready`` low with the main core's read on the
       port and a checker read waiting behind it in the fabric master. At
       the switch back's halt the waiting read was still presented in H+1
       and performed with both cores halted.
     - medium
     - At every halt, and after uncorrectable, a read waiting in the fabric
       master behind the other core's read is withdrawn, and the replay log
       is told of a special read only once it has shown on the port.
     - ``unit/stg_split``, ``top/split_halt_waiting_main`` and
       ``top/split_halt_waiting_chk`` (fail on the RTL before the fix),
       ``a_halt_no_new_ar`` and ``a_halt_no_new_aw`` of ``rdd_stg_chk`` and
       the reference model's check in every top-level test
   * - H4
     - A run of 400 CSR instructions with a destination, retired two records
       a cycle one record out of step, so every open cycle ends with the
       first (continued) record of the next instruction. A self-test
       requested in W = 139 raised ready 355 times and reached the main
       port with its halt only in W+1073.
     - medium
     - With a recovery target ready is raised at most four times
       (``RDD_ST_RELEASES``). A record still continued after that halts the
       pair inside the instruction in W+17, and ``rdd_stc`` asks ``rdd_err``
       in L for a rollback to the target, which starts in L+1 and is counted
       only. The test runs after its resume.
     - ``unit/stc``, ``unit/stc_triple``, ``unit/err`` and
       ``top/selftest_csr_run``, ``_count``, ``top3/selftest_csr_run`` (fail
       on the RTL before the fix), ``top/selftest_csr_run_third``,
       ``a_halt_bound`` of ``rdd_stc_chk``, the start and
       count checks of ``rdd_err_chk``
   * - H5
     - The stream of H4 without a recovery target (every entry but one
       written). A requested self-test raised ready one cycle in three
       until the run of CSR instructions ended and halted only after it, so
       such a stream kept the test away for as long as it lasted.
     - medium
     - Without a recovery target in W+14 ``rdd_stc`` drops the request
       there: no halt, ready no longer held from W+16, ``STATUS`` bits 2 and
       9 low from W+15. A request that arrives with the drop gets a hold of
       its own, and a rollback or resynchronization starting by W+14 takes
       the place of the drop.
     - ``unit/stc``, ``unit/stc_triple``, ``unit/rbk_stc``,
       ``unit/rbk_stc_triple``, ``top/selftest_csr_run_no_target``,
       ``_no_target_w14``, ``_target_after``, ``top/selftest_inside_pause``
       and the ``top3`` lines of ``_no_target`` and ``_target_after`` (fail
       on the RTL before the fix), ``_own_w13`` and ``_own_w14`` in both
       builds (fail on the first version of the fix, which raised ready early
       for a request arriving with the drop), ``_join_w12``, ``_own_w15``,
       ``_uncorr_w14``, ``_uncorr_w15``, ``_uncorr_w16``,
       ``a_drop_outcome``, ``a_drop_hold``,
       ``a_done_falls_at_drop`` and ``a_release_fresh`` of ``rdd_stc_chk``,
       mutants m60 and m61
