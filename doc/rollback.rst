Rollback sequence
=================

A rollback is run by ``rdd_rbk``. It halts both cores, waits until each core has
acknowledged, and then plays one fixed schedule: discard everything after the
target, invalidate the L1 data caches, read the target checkpoint two entries a
cycle and write it to both restore ports, copy the target into the live state,
and resume at the restored PC. Only the two waits for the cores change the
length of a rollback. Everything in between takes the same number of cycles
every time.

All restore port fields leave ``rdd_rbk`` combinationally and are registered
by the bundle in ``rdd_stg``. The main core therefore sees each of them one
cycle later and the checker three cycles later.

Normal rollback
---------------

We count cycles from S, the cycle in which ``err_rollback_start`` is high. For
a signature mismatch S is T+3, where T is the cycle of the checker's last
retire of the interval. ``rbk_halt_req`` is driven from ``err_rollback_start``
in S itself, so the main core's halt rises in S+1 (T+4).

The halt wait ends in cycle E. From there on the schedule is fixed. The table
gives the full build, with 48 restore pairs.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - cycle
     - what ``rdd_rbk`` does
   * - S
     - ``err_rollback_start`` is high, ``rbk_halt_req`` rises
   * - S+1 to E
     - halt wait. ``rbk_busy`` and ``rbk_window`` are high
   * - E+1
     - ``rbk_discard``. ``rbk_window`` has fallen, ``cps_wr_idle`` must be high
   * - E+2
     - ``rbk_dc_inv``
   * - E+3 to E+50
     - ``rbk_rd_valid`` with ``rbk_rd_pair`` 0 to 47, one pair a cycle
   * - E+6 to E+53
     - restore writes of pairs 0 to 47, ``RDD_CPS_RD_LAT`` (3) cycles after
       each read
   * - E+54
     - ``rbk_restore_live`` and ``rbk_rewind``
   * - E+55
     - ``rbk_resume`` with ``rbk_resume_pc`` and ``rbk_resume_excl``.
       ``rbk_halt_req`` is low in this cycle
   * - R+2 onwards
     - wait for both restore acknowledges, R being the resume cycle E+55
   * - D
     - ``rbk_done``, one cycle after the later restore acknowledge is seen.
       ``rbk_busy`` falls after D

The length from S to ``rbk_resume`` is therefore 56 + (E - S - 1) cycles. The
fixed part is 56 cycles in the full build and 12 in the reduced build, and in
general ``RDD_PAIRS`` + ``RDD_CPS_RD_LAT`` + 5 (``RBK_CYCLES`` in
``rdd_rbk.v``). A rollback takes exactly 56 cycles when the halt wait is empty,
which happens when both cores were already halted, for instance by a requested
self-test.

The halt wait
-------------

Each core's halt acknowledge is taken on its own, as seen in
``stg_main_halt_ack_q`` and ``stg_chk_halt_ack_q``. The wait ends in the first
cycle E, no earlier than S+1, in which the checker's acknowledge has been seen
and the main core's acknowledge was seen at least two cycles before. The extra
two cycles after the main core's acknowledge are needed because the checker's
outputs are compared with the main core's outputs of two cycles earlier. A
diverged checker that acknowledges before the main core can keep showing
differences until then, and they still belong to the first fault.

For example, in a pair that stays in lockstep the main core acknowledges at
its port in S+4, so ``stg_main_halt_ack_q`` is high from S+5. The checker gets
halt two cycles later and its acknowledge is seen in S+7. E is S+7 and the
resume comes in S+62.

An acknowledge counts only once the core has answered any earlier resume
with its restore acknowledge (Self-test halt). The boot halt ends without a
resume, so after ``rbk_halt_req`` first falls an acknowledge also counts only
once it has been low at the core's port in or after the first cycle of low
halt there (microarchitecture, Halt acknowledges after boot). A core that
still holds the boot halt's acknowledge when the next halt comes is therefore
waited for until it drops the acknowledge and raises it again.

Each acknowledge has its own deadline. The halt reaches the main core one
cycle after it leaves ``rdd_rbk`` and the checker three cycles after, and the
acknowledge register at the port adds one more cycle.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - acknowledge
     - must be seen by
     - otherwise a timeout pulse in
   * - main core halt
     - S + ``RDD_HALT_ACK_MAX`` + 2
     - S + ``RDD_HALT_ACK_MAX`` + 3
   * - checker halt
     - S + ``RDD_HALT_ACK_MAX`` + 4
     - S + ``RDD_HALT_ACK_MAX`` + 5
   * - main core restore
     - R + ``RDD_RESTORE_ACK_MAX`` + 2
     - R + ``RDD_RESTORE_ACK_MAX`` + 3
   * - checker restore
     - R + ``RDD_RESTORE_ACK_MAX`` + 4
     - R + ``RDD_RESTORE_ACK_MAX`` + 5

A missed halt acknowledge pulses ``rbk_halt_timeout`` and a missed restore
acknowledge pulses ``rbk_restore_timeout``. Either one ends the sequence for
good: ``rbk_halt_req`` stays high until reset and nothing more is written or
resumed. ``rdd_err`` classes both as uncorrectable.

Restore writes
--------------

Pair p carries entry 2p in lane 0 and entry 2p+1 in lane 1, with
``rbk_rst_we`` = 2'b11 and the value taken unchanged from ``cps_rd_value``.
The class and index of each lane follow the entry numbering.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - entry e
     - class
     - index
   * - 0 to 30
     - ``RDD_DST_INT``
     - e + 1 (x1 to x31)
   * - 31 to 62
     - ``RDD_DST_FP``
     - e - 31 (f0 to f31)
   * - 63 to 94
     - ``RDD_DST_CSR``
     - e - 63 (CSR restore index)
   * - 95 (PC)
     - ``RDD_DST_NONE``
     - 0

For example, pair 15 writes x31 in lane 0 and f0 in lane 1. The last pair
writes the privilege mode (CSR restore index 31) in lane 0 and the PC in
lane 1, and the same PC is given as ``rbk_resume_pc``. ``rbk_resume_excl`` is
``rpl_head_excl`` in the resume cycle, which is the cycle after
``rbk_rewind``, so ``rdd_rpl`` must show the rewound head by then.

Status outputs
--------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - signal
     - high
   * - ``rbk_busy``
     - from S+1 to D of a rollback, and from S+1 to ``rbk_done`` of a
       switch. Not during a self-test or after a timeout
   * - ``rbk_window``
     - from S+1 to E, the after-effect window, and from S+1 to A in a switch
   * - ``rbk_halted``
     - from the cycle after both halt acknowledges have been seen until the
       resume cycle, for a rollback, a self-test halt, the boot halt and the
       halt after an uncorrectable error

``rdd_err`` covers cycle S itself with its own start pulse, so together the two
units treat every mismatch from S to E as an after-effect. It is counted and
recorded but not escalated. A mismatch from E+1 to D, while both cores are
halted, restoring or waiting for the restore acknowledges, is uncorrectable.
So are a double-bit SECDED error in a restore read and either timeout. A
single-bit SECDED error is corrected in ``rdd_cps`` and classed as latent.

Self-test halt
--------------

When ``stc_st_halt`` is high in cycle X while ``rdd_rbk`` is idle,
``rbk_halt_req`` rises in X+1. The acknowledges are waited for with the same
deadlines, counted from X+1 instead of S. Once ``stc_st_halt`` is low in a
cycle Y and both acknowledges have been seen, ``rbk_resume`` is pulsed in Y+1
with ``rbk_resume_pc`` equal to ``cps_live_pc`` of cycle Y and
``rbk_resume_excl`` from ``rpl_head_excl``. There are no restore writes, no
discard and no ``rbk_done``. The restore acknowledges are still required.

A rollback started during a self-test halt takes over the sequence. The
acknowledges already given count, so the halt wait is empty and the rollback
resumes exactly 56 cycles after S. If ``stc_st_halt`` is still high after
``rbk_done``, the pair is halted again for the self-test. A rollback started
while the restore acknowledges of a self-test resume are outstanding takes a
core's halt acknowledge only after that core's restore acknowledge, because
the core may not have dropped the old one yet.

Boot and uncorrectable errors
-----------------------------

``rbk_halt_req`` is high from reset until the cycle after ``stc_boot_done``
first goes high, and then falls with no resume pulse. Rollback starts are
ignored during boot. A rollback or self-test halt may follow in any cycle
after that. The acknowledges of the boot halt count for it only when
``err_rollback_start`` comes in the first cycle after boot and halt never
falls.

Once ``err_uncorr`` is high, ``rbk_halt_req`` is high in the same cycle and
stays high until reset. Restore writes, ``rbk_dc_inv`` and ``rbk_resume`` are
suppressed from that cycle, and restore reads stop in the next. A rollback in
progress never resumes.

Switches
--------

A switch between lockstep and split mode runs the same schedule, started by
``err_switch_start`` in S instead of ``err_rollback_start``, with
``err_switch_split`` giving the direction. ``rdd_rbk`` takes it while idle or
while it waits for the restore acknowledges of the resume before, because
``rdd_err`` may start a switch two cycles after that resume reaches the main
core. ``rbk_halt_req`` rises in S as for a rollback. The halt wait (``rbk_window``
from S+1 to A) ends in the first cycle A that meets three conditions:

- the acknowledges: in lockstep the rule of the halt wait above, in split mode
  both acknowledges seen, because halt reaches both cores in the same cycle;
- the pending results: ``ivl_pending_cnt`` is 0 or ``err_freeze`` is high,
  which ``rdd_err`` raises in the cycle after the first difference it
  classifies during the switch;
- going back to lockstep, ``stg_core_idle``.

The discard follows in A+1. From there a drain state waits for
``vsb_all_drained``, and D is the first cycle from A+1 on in which it is high.
``rbk_split_q`` takes the new mode at the end of D, and the rest of the
schedule keeps its offsets with D in the place of the discard cycle.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - cycle
     - what ``rdd_rbk`` does in a switch
   * - S
     - ``err_switch_start``, ``rbk_halt_req`` rises
   * - S+1 to A
     - halt wait, ``rbk_window`` is high. ``rbk_busy`` and
       ``rbk_switch_busy`` are high from S+1
   * - A+1
     - ``rbk_discard``
   * - A+1 to D
     - drain wait, empty when ``vsb_all_drained`` is already high in A+1.
       ``rbk_split_q`` changes at the end of D
   * - D+1
     - ``rbk_dc_inv``
   * - D+2 to D+49
     - restore reads, writes from D+5 to D+52
   * - D+53
     - ``rbk_restore_live`` and ``rbk_rewind``
   * - D+54
     - ``rbk_resume``, so the main core resumes at its port in D+55.
       ``rbk_chk_resume_pc`` is ``cfg_split_pc`` in a switch to split and
       ``rbk_resume_pc`` otherwise, and ``rdd_stg`` gives it to the checker
       with the resume
   * - D+55
     - last cycle of ``rbk_switch_busy``. ``mode_split`` falls here in a switch
       to lockstep, and it rose in S+1 of the switch to split
   * - D+56
     - ``rbk_switch_done``
   * - after the restore acknowledges
     - ``rbk_done``, as after a rollback, and ``rbk_busy`` falls after it

In split mode the checker's halt and restore acknowledges have the main
core's deadlines in the table of the halt wait, because its halt and resume
no longer pass the delay line. The mode decides: a switch that starts in
split mode halts both cores at once, and a switch to split resumes both at
once. A timeout, ``err_uncorr`` or a
double-bit error ends a switch like a rollback: the mode stays as it is,
nothing resumes and ``mode_split`` keeps its value. A switch started in the
restore acknowledge wait of a rollback or of another switch leaves that
sequence without ``rbk_done``. ``rdd_err`` clears its freeze at the switch
start instead, and ``rbk_done`` comes once, at the end of the switch.

Verification
------------

``dv/unit/rbk`` drives the sequencer with core models that acknowledge after
chosen delays and a target map model with the read latency of ``rdd_cps``. It
checks every cycle of the schedule above against S and the observed
acknowledges. It covers acknowledge delays from 1 to ``RDD_HALT_ACK_MAX``, the
exact deadlines and one cycle past each of them, a rollback from a pair halted
for self-test, self-test halt and resume, boot release, an uncorrectable error
during the restore and while idle, and a reset in the middle of a rollback. The
bound checker ``rdd_rbk_chk`` asserts the schedule offsets from the discard and
that ``cps_wr_idle`` is high at the discard in every test.

``dv/unit/rbk_split`` runs ``rdd_rbk`` and ``rdd_err`` together through switches
in both directions and checks every cycle of the switch schedule above against
its own model of the interface (see the verification plan).

``dv/unit/rbk_boot_ack``, and ``rbk_boot_ack_triple`` in the triple build, let
the cores hold the boot halt's acknowledge for a while, or raise it only in the
cycle in which halt falls at their ports, and then start a self-test halt, a
rollback or a resynchronization 1 to 8 cycles after halt falls. They check that
``rbk_halted`` rises two cycles after the last core acknowledges the new halt,
that the halt wait ends where the interface puts it, that the restore schedule
and the resume keep their offsets from there, that a later rollback keeps its
length, and that the sequencer never reports the pair halted, restores it or
resumes it while a core runs.