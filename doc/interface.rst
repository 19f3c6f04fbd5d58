Redondo-DCLS interface specification
====================================

Redondo-DCLS sits between two identical two-wide RV64 cores and the SoC
fabric. The main core runs exactly two cycles ahead of the checker core. Both
see the same inputs, the checker two cycles later, and every output of the
checker is compared with the main core's output of two cycles earlier. Nothing
the cores produce reaches the fabric before that comparison. Stores leave the
cores only on their retirement ports. They wait in a verified-store buffer
until the interval that holds them has matching CRC-64 signatures from both
cores. The architectural state at the end of the last verified interval is kept
in a checkpoint store, so a transient fault is recovered by halting both cores,
restoring that state and resuming, without reset.

This document specifies everything seen at the ports and in the registers.
Sizes and codes are named after the localparams of ``rtl/include/rdd_defs.vh``
and the build's ``rdd_cfg.vh``. Figures are for the full build unless the
section on the reduced build says otherwise.

Clock and reset
---------------

The block has one clock, ``clk``, and one active-low asynchronous reset,
``rst_n``. Reset is asserted asynchronously and released through a two-flop
synchronizer and one more register in every unit, so the first active cycle
is the fourth rising edge after ``rst_n`` rises. Reset release in this
document means that cycle, and every figure counted from reset release counts
from it.

This is a change from release 1.0, whose first active cycle was the third
rising edge. The extra register gives each unit a reset tree of its own, so
that no reset net spans more than one unit and its timing can be closed unit
by unit. All units leave reset in the same cycle.

While the block is in reset every ready it drives is low
(retirement ready, the core AXI readies, ``fab_bready``, ``fab_rready``,
``fab_inv_ready`` and ``pready``), every valid it drives is low, and ``halt``
is high to both cores. No port accepts a transfer in reset.

The block must be reset together with the fabric, or only while
``fabric_idle`` is high. A reset with fabric transactions outstanding is
outside this specification, because a late response could be taken as the
answer to a new request. ``fabric_idle`` is low in every cycle in which
``fab_arvalid``, ``fab_awvalid`` or ``fab_wvalid`` is high, a transaction is
outstanding or a write beat is owed, so it can be sampled in any cycle. A
core read that the block has taken but not yet presented does not hold it
low, because a reset drops that read with the rest of the block's state and
the cores start again from their own reset state. Once the port has nothing left, it rises in the second cycle after the
last response handshake. After reset release the boot self-test runs with both
cores held in halt. Halt then falls without a resume pulse and the cores start
from their own reset state. A transfer offered on any port in the first cycle
after reset release is either accepted under the normal rules or held off by a
low ready, never lost.

Ports
-----

Core ports come in two identical groups, prefixed ``main_`` and ``chk_``.
The triple build adds a third group, prefixed ``third_`` (see Triple build).
Lane vectors hold lane 0 in the low part. ``W`` in a width means the field
width times two lanes.

.. list-table:: Retirement port (per core, inputs unless stated)
   :header-rows: 1
   :widths: 26 10 64

   * - port
     - width
     - meaning
   * - ``ret_valid``
     - 2
     - lane valid. Lane 1 is valid only with lane 0
   * - ``ret_pc``
     - 2 x 64
     - architectural PC after the record (the resume address at a boundary)
   * - ``ret_dst_class``
     - 2 x 2
     - destination class: 0 none, 1 integer, 2 FP, 3 restorable CSR
   * - ``ret_dst_index``
     - 2 x 5
     - register number, or the restorable CSR index
   * - ``ret_value``
     - 2 x 64
     - destination value
   * - ``ret_store``
     - 2
     - the record carries a store
   * - ``ret_st_addr``
     - 2 x 40
     - store address, doubleword aligned
   * - ``ret_st_data``
     - 2 x 64
     - store data, in byte lanes of the doubleword
   * - ``ret_st_mask``
     - 2 x 8
     - byte mask of the store
   * - ``ret_flags``
     - 2 x 7
     - bit 0 continued, 1 boundary, 2 fence, 3 device, 4 atomic, 5
       exclusive, 6 trap
   * - ``ret_ready``
     - 1, out
     - records retire in a cycle where this is high

.. list-table:: Core AXI4 (per core, the block is the slave)
   :header-rows: 1
   :widths: 26 74

   * - channel
     - signals and use
   * - AW
     - ``awvalid``, ``awready`` (out), ``awid`` [3:0], ``awaddr`` [39:0],
       ``awlen``, ``awsize``, ``awburst``, ``awlock``, ``awcache``,
       ``awprot``, ``awuser`` [3:0]. Only atomics (``awuser`` holds the
       opcode) and exclusive stores (``awlock`` = 1), single beat
   * - W
     - ``wvalid``, ``wready`` (out), ``wdata`` [127:0], ``wstrb`` [15:0],
       ``wlast``
   * - B
     - ``bvalid`` (out), ``bready``, ``bid``, ``bresp``
   * - AR
     - ``arvalid``, ``arready`` (out), ``arid``, ``araddr``, ``arlen``,
       ``arsize``, ``arburst``, ``arlock``, ``arcache``, ``arprot``. Reads,
       including 64-byte line fills and exclusive loads (``arlock`` = 1)
   * - R
     - ``rvalid`` (out), ``rready``, ``rid``, ``rdata``, ``rresp``,
       ``rlast``

A request is a device access when ``AxCACHE[1]`` (modifiable) is 0. The
atomic opcodes in ``awuser`` are 1 swap, 2 add, 3 xor, 4 and, 5 or, 6 min, 7
max, 8 minu, 9 maxu. An atomic returns the old value on R and a B, both with
the AW's ID. The two channels are independent. From the fabric they reach the
core in the order the fabric returns them, and an answer from the replay log
makes ``rvalid`` and ``bvalid`` rise in the same cycle, so the core must take
them in either order.

.. list-table:: Other core-side ports (per core, outputs unless stated)
   :header-rows: 1
   :widths: 26 10 64

   * - port
     - width
     - meaning
   * - ``inv_valid``, ``inv_addr``, ``inv_ready`` (in)
     - 1, 34, 1
     - fabric invalidation of the 64-byte line ``inv_addr`` (address bits
       [39:6])
   * - ``irq``
     - 16
     - interrupt lines. ``main_irq`` is ``irq_lines`` of two cycles earlier
       (see Replay log for the hold after a rollback)
   * - ``st_drained``
     - 1
     - no store is buffered or waiting for its write response
   * - ``halt``
     - 1
     - stop retiring and issuing
   * - ``halt_ack`` (in)
     - 1
     - the core has stopped and abandoned its outstanding transactions
   * - ``dc_inv``
     - 1
     - one-cycle pulse: invalidate the L1 data cache and reset all other
       unrestored state
   * - ``rst_we``
     - 2
     - restore write per lane
   * - ``rst_class``, ``rst_index``
     - 2 x 2 (in 4), 2 x 5 (in 10)
     - entry to write, lane 0 low. Class 0 (none) with index 0 is the PC
   * - ``rst_value``
     - 2 x 64
     - value to write
   * - ``resume``
     - 1
     - one-cycle pulse in the cycle halt falls
   * - ``resume_pc``
     - 64
     - PC to restart at, valid with ``resume``
   * - ``resume_excl``
     - 1
     - valid with ``resume``: the oldest logged request is an exclusive store
   * - ``restore_ack`` (in)
     - 1
     - one-cycle pulse: the core has restarted

.. list-table:: Fabric and system ports
   :header-rows: 1
   :widths: 26 74

   * - port
     - meaning
   * - ``fab_aw*``, ``fab_w*``, ``fab_b*``, ``fab_ar*``, ``fab_r*``
     - AXI4 master, 40-bit address, 128-bit data, 6-bit ID (see Fabric port
       in split mode), ``fab_awuser`` [3:0]
   * - ``fab_inv_valid``, ``fab_inv_addr``, ``fab_inv_core`` [1:0],
       ``fab_inv_ready`` (out)
     - invalidations from the fabric, with the core mask of split mode
   * - ``irq_lines`` [15:0]
     - interrupt inputs
   * - ``psel``, ``penable``, ``pwrite``, ``paddr`` [11:0], ``pwdata``,
       ``pstrb``, ``pprot``, ``prdata``, ``pready``, ``pslverr``
     - APB4 slave, 32-bit registers
   * - ``fault_recovered``, ``fault_uncorr``, ``fault_latent``
     - dual-rail fault pairs {p, n}: 10 asserted, 01 deasserted
   * - ``fault_irq``
     - interrupt, high while an enabled fault status bit is set
   * - ``fabric_idle``
     - no fabric transaction is outstanding and no write beat is owed
   * - ``mode_split``
     - dual-rail pair {p, n}, 10 while the pair is not in lockstep, from
       S+1 of a switch to split until R of the switch back (see Split mode)

Stagger
-------

Every core-side output of the block is driven from one registered bundle:
``ret_ready``, ``awready``, ``wready``, the B and R channels, ``inv_valid``
and ``inv_addr``, ``irq``, ``st_drained`` and the whole restore port. The main
core gets the bundle directly and the checker gets it through two more
registers. So every ``chk_`` output equals the ``main_`` output of exactly two
cycles earlier, in every cycle, through stalls, rollbacks, self-test and
uncorrectable halts. Stagger slip is any cycle where this does not hold, and
must be zero. The triple build adds the third core three cycles behind the
main core (see Triple build).

The checker's handshakes are made against its delayed readies and valids and
are only compared. Responses toward the cores sit in FIFOs that the main
core's ``rready``, ``bready`` and ``inv_ready`` pop, and the checker sees the
same stream two cycles later. Fabric-side readies come from FIFO space only.

Core contract
-------------

The cores must follow these rules. The testbench core models obey them.

1. Both cores are cycle-deterministic. Given the main core's inputs two cycles
   later, the checker produces the main core's outputs two cycles later.
2. Lane 0 is older than lane 1, and lane 1 is valid only with lane 0. A record
   retires in a cycle where ``ret_ready`` is high.
3. An instruction that changes more than one restorable entry (a CSR
   instruction with a destination, a trap) retires as several records in
   order, all but the last with the continued flag.
4. Before a fence, a device load or store, an atomic or an exclusive store,
   the core retires a boundary record. It has no destination and no store,
   counts as no instruction, and its PC is the address of the instruction it
   announces. That instruction, or a trap taken in its place, retires before
   the next boundary record. A device read, atomic or exclusive store is
   issued on AXI only after its boundary record, is single-beat, and is the
   only such access outstanding. It carries the same AXI ID each time it is
   issued, because the replay log compares the whole request, ID included. The
   instruction retires after its response, with the device, atomic or
   exclusive flag set. Exactly one record of such an instruction carries that
   flag, and the exclusive flag marks exclusive stores only, never an
   exclusive load.
5. A trap taken after such a request has gone out on AXI (an access fault on
   an error response, for example) ends that instruction. The trap's first
   record retires after the response and carries the device, atomic or
   exclusive flag. The replay log takes that record as the instruction's
   retirement, and like the record of an instruction without a trap it is
   the oldest of its cycle. A trap taken before the request is issued
   carries none of these flags.
6. Stores leave only through retirement. The exclusive store and the atomic
   also retire with their store fields (for the signature) but are not
   buffered, because they went out on AXI.
7. A fence does not complete, and no younger load executes, until
   ``st_drained`` is high. ``st_drained`` falls exactly three cycles after a
   buffered store's record is on the core's own retirement port (a main
   record in cycle P drops ``main_st_drained`` in P+3 and
   ``chk_st_drained`` in P+5), so the core must not take a high
   ``st_drained`` as covering a store until that third cycle. Reads on the
   fabric do not depend on this. The store buffer counts the entries older
   than the youngest fence record until their write responses return, and
   ``rdd_stg`` holds the head read back from the fabric while that count is
   not zero (the fence rule of the fabric port). The hold starts three cycles
   after the fence record, and a read that the main core issues in the fence
   record's cycle or later reaches the head six cycles after it at the
   earliest. A load answered from the core's own cache sees no such hold, so
   for it the core must keep the three-cycle rule.
8. On halt the core stops retiring and issuing requests, abandons its
   outstanding transactions (it takes no response from then until resume),
   and raises ``halt_ack`` within ``RDD_HALT_ACK_MAX`` (64) cycles. It keeps
   ``halt_ack`` high until resume. ``halt_ack`` rises only in answer to a
   halt, in a cycle after one in which halt was high at the core's port. The
   boot halt ends without a resume (Clock and reset), and the core may keep
   ``halt_ack`` high for a while after halt falls, also while it runs. If
   the next halt comes first, ``halt_ack`` must be low for at least one cycle
   before the core acknowledges that halt, still within 64 cycles of it.
   A halted core keeps accepting invalidations. While halt is high the block flushes its response FIFOs,
   so ``rvalid`` and ``bvalid`` can fall without a handshake.
9. On ``dc_inv`` the core invalidates its L1 data cache and puts every other
   state that is not restored but can change its outputs or timing
   (instruction cache, TLBs, branch predictors, replacement state) into a
   fixed state.
10. Restore writes set the given entries. At ``resume`` the core restarts at
    ``resume_pc`` with a clean bus interface and pulses ``restore_ack`` once
    within ``RDD_RESTORE_ACK_MAX`` (64) cycles. With ``resume_excl`` set it
    issues its next exclusive store on AXI whatever its local reservation
    says, and takes the returned result.
11. Boot code writes every restorable entry before relying on recovery. Until
    a checkpoint holds every entry there is no recovery target, and a
    mismatch is uncorrectable.

Retirement records and entries
------------------------------

The 96 restorable entries are numbered as follows. Integer registers x1 to
x31 are entries 0 to 30, FP registers f0 to f31 are entries 31 to 62, the
restorable CSRs are entries 63 to 94 and the PC is entry 95. A record with
destination none, or x0, changes no entry.

.. list-table:: Restorable CSR index
   :header-rows: 1
   :widths: 20 80

   * - index
     - CSR
   * - 0 to 11
     - fcsr, mstatus, medeleg, mideleg, mie, mtvec, mcounteren, mscratch,
       mepc, mcause, mtval, mip
   * - 12 to 20
     - stvec, scounteren, sscratch, sepc, scause, stval, satp, menvcfg,
       senvcfg
   * - 21 to 30
     - pmpcfg0, pmpcfg2, pmpaddr0 to pmpaddr7
   * - 31
     - privilege mode

For the signature each lane is one 255-bit word, from the most significant
field down: PC (64), destination class (2), destination index (5), value (64),
store bit (1), store address (40), store data (64), store mask (8) and flags
(7). The field positions are the ``RDD_REC_*`` localparams (the valid bit is
bit 255 and is not part of the word).

Intervals and checkpoints
-------------------------

Retirement is cut into intervals. An interval's length counts instructions,
which are records with neither the continued nor the boundary flag. The open
interval closes after a record when one of these holds:

- it has reached the programmed length ``IVL_LEN`` (32 to 1,024
  instructions);
- the record made the interval's 32nd store-buffer entry (see the store
  buffer below for what makes an entry);
- the record is a boundary record.

A close never falls between the records of one instruction, so a length or
store close waits for the instruction's last record. At most one close falls
in a cycle. When a length or store close and a boundary record meet in one
cycle, the close moves to after the boundary record, which adds no
instruction and no store.

Every close takes a checkpoint of all 96 entries as they stand after the
closing record. A close counts in cycle T-1, where T is the cycle of the
signature timing below, so a marked close counts in the cycle after the main
core's closing record is on its port. A compare counts in T+2 of its interval.
When a close and a match count in one cycle, the match is applied first and
leaves room for the close.

Closed intervals wait for their compare (pending intervals), and up to four
of them keep their checkpoints. The list is full when four pending
checkpoints are kept after the match of the cycle has been applied. A close
that finds the list full drops the oldest kept pending checkpoint, and its
interval merges with the next, so closing never stalls. A pending interval
whose checkpoint was dropped earlier takes no place in the list, and its
match frees none. An interval is pending from the cycle after its close
counts through its compare cycle, so without a mismatch at most three are
pending, and in the full build drops by a full list occur only behind a
mismatch. An interval that mismatched stays pending until the rollback
discards it, so the closes that still fall before the halt count it, and can
merge.

The reduced build keeps two pending checkpoints, so the list fills in normal
operation. For example, when closes count in cycles c, c+1, c+2 and c+3, the
close of c+2 drops the checkpoint of c, and the close of c+3 drops the
checkpoint of c+1, although the match of interval c counts in c+3. In the
other direction, when a short pool drops the checkpoint of interval A, A
mismatches and two closes follow before the halt, the second close finds two
pending intervals but only one kept checkpoint, and it drops nothing.

Intervals are compared in close order. A match retires the oldest pending
interval. If its checkpoint is still kept, the target moves to it, the old
target's checkpoint is freed, the store buffer may release everything up to
the new target, and the replay log frees entries up to it. If its checkpoint
was dropped, the match is only recorded and the target moves at the next match
that has a checkpoint. After a signature or output mismatch, no compare is
applied until the rollback has discarded the pending intervals. A match then
moves nothing and frees nothing, and a mismatch is classified by the table of
Errors and fault outputs (an after-effect up to E of the rollback). The target
is recoverable once its checkpoint holds every entry written since reset.
Before that, targets still move for store release, but a mismatch is
uncorrectable.

Unmarked closes
~~~~~~~~~~~~~~~

Three closes are made in a main cycle M in which no record retires on the
main port. One is made in M when the open merged interval (everything retired
after the newest kept checkpoint) holds at least one record, its last record
does not carry the continued flag, and one of these conditions holds:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - close
     - condition
   * - held read
     - the head read is held in M, and the open merged interval holds a
       buffered store
   * - idle
     - M is at least the ``IDLE_CLOSE``-th cycle of a run of main cycles
       without retirement, and the open merged interval holds a buffered
       store
   * - stall
     - ``main_ret_ready`` is low and ``main_halt`` is low in M+2, and no
       interval is pending

A buffered store is a store record that is neither atomic nor exclusive. The
open merged interval and the pending list are taken as they stand after every
close, match and drop that counts in M or earlier. The close takes the
checkpoint as it stands after the last retired record, its T is M+2 (the
checker-side cycle of M) and it counts in M+1. At most one close falls in a
cycle, so when several conditions hold one close is made. Retirement ready
falls without halt for pool slots, for store-buffer space, for tag room or
before a requested self-test's halt (Self-test), and each of the four makes
the stall close. The close lets the next match free
the old target's slots and move the target. After a resume with restore
writes, retirement ready stays low until both restore acknowledges have been
seen.
Like every close, an unmarked close never falls between the records of one
instruction, because a checkpoint taken there would resume the core after an
instruction that was only partly restored. The rest of the instruction still
retires: in the full build the pool is never short while no interval is
pending (the free count is then at least 80), store-buffer space returns as
released stores drain, and the reduced build has no entry that an instruction
can change beside its destination, so it sees no continued record.
A run of cycles without retirement continues through halts. For example,
with ``IDLE_CLOSE`` at 64, a doorbell store retired in main cycle 99 and
nothing after it, the idle close is made in cycle 163 and its T is 165. A new
``IDLE_CLOSE`` applies from the main cycle of the write's access phase on.

Compared core reads wait in one queue in the order of their checker AR
handshakes, and the oldest one not yet sent is the head read. A read whose
checker AR handshake is in cycle A becomes the head in A+4. If the read
before it is still the head then, it becomes the head in the first cycle in
which that read is valid on ``fab_arvalid``, or, when the replay log answers
that read, in the cycle before the answer is valid on ``main_rvalid``, which
requires that no earlier response is still waiting for the main core. The
head read is held in cycle s when it is cacheable (``arcache[1]`` is 1) and
its 64-byte line holds a buffered store in s. A buffered store is in the line
in s when its record retired on the main port in s-1 or earlier and the
write response of the released write that carries it was not accepted on the
fabric port (``fab_bvalid`` and ``fab_bready``) before s-1. A head read that
is not held in s can be valid on ``fab_arvalid`` from s+1.

No unmarked close is made in M while ``main_halt`` is high in M+1, or when
M+1 is T+3 of a mismatch that starts a rollback or is uncorrectable (halt is
high from T+4 on), so no unmarked close falls between such a mismatch and
the ``resume`` of its rollback.

Tag room keeps the interval tags from wrapping. ``main_ret_ready`` is low in
cycle x when, after every close and match that counts in x-3 or earlier, the
open interval's tag is more than 2^RDD_TAG_W - 7 intervals ahead of the
target's (9 with the 4-bit tags of both builds). Before the first target the
lead counts from the interval before the first one, and a rollback sets it to
one before ``resume``. The closes that count in x-2, x-1 and x are still
made, and after them one unmarked close can take the records that retired
behind the last of them, so the lead never exceeds 2^RDD_TAG_W - 2 (14).
Without a mismatch the full build leads by at most 9 (a drop at a lead of 6
and three closes before the next compare), so its tag room never runs out.
The reduced build runs out in a run of fences. There every close finds two
intervals pending and drops the oldest, so the target stands still while the
lead grows by one a cycle. For example, when the close that counts in cycle c
makes the lead 10, ``main_ret_ready`` is low from c+3 to c+7. The lead
reaches 13 with the close in c+3, and the match in c+5 of the interval closed
in c+2 brings it back to 2. If the records on the main port in c+2 are a
boundary record and the device store it announces, and ``IDLE_CLOSE`` is 1,
the idle close counts in c+4 and the lead reaches 14 there.

Release 1.0 used a threshold of 2^RDD_TAG_W - 6 (10) in both builds. In the
reduced build an unmarked close after the three closes then made the lead 15.
The full dual build never leads by more than 9 without a
mismatch, and from T+4 of a mismatch its ready is low for the halt, so its
retirement ready is the same as in release 1.0.

Pool slots and drops
~~~~~~~~~~~~~~~~~~~~

Entry e takes its slots from parity group e mod 2, which has 192 slots. A
slot holds one write of one entry, and every map that holds that write
shares the slot. A write is a record whose destination is not none, x0 or
the PC. The referenced count R of a group is the number of distinct writes to
its entries held by the live map, the target's checkpoint and the pending
checkpoints that are kept. The free count of the group is 192 - R - 16, or 0
when that is negative, where 16 stands for the group's two prefetch queues
counted full. The pool is short in cycle x when the free count of either
group, taken from the maps as they stand in cycle x-3, is below the
``RESERVE`` value written by an access phase in x-2 or earlier. The maps
change in these cycles:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - event
     - first cycle with the change
   * - record on the main port in cycle P (live map)
     - P+4
   * - close counting in c (its checkpoint is added)
     - c+3
   * - match counting in c that moves the target (the old target's
       checkpoint leaves)
     - c+2
   * - drop in c (the dropped checkpoint leaves)
     - c+2
   * - either of the two above when a close counts in c while the target
       and four kept pending checkpoints exist (the new checkpoint takes the
       place of the one that leaves)
     - c+3
   * - rollback (the live map becomes the target's map)
     - before ``resume``

While the pool is short, the oldest pending checkpoint is dropped in cycle x
when all of these hold:

- the oldest pending interval that has not merged with a younger pending one
  still has its checkpoint;
- it is not the only pending interval with no record retired after its
  closing record on the main port up to cycle x-2;
- no close counts in x, and no match counts in x other than that of an
  interval that has merged with a younger pending one;
- no match that moved the target away from an earlier one and no drop
  counted in cycles x-4 to x-1, leaving out a match or drop whose
  checkpoint's place a new checkpoint took;
- the open interval's tag is at most 2^RDD_TAG_W - 10 intervals ahead of the
  target's (tags are 4 bits wide in both builds, so at most 6). Until the
  first target exists, the lead is counted from the interval before the
  first one after reset, so interval n (counting from 0 at reset) is n + 1
  ahead. With no target, a short pool can drop the checkpoints of intervals 0
  to 4 but not that of interval 5;
- ``main_halt`` is low in x, and x is not T+3 of a mismatch that starts a
  rollback or is uncorrectable.

The dropped interval merges with the next pending one, or with the open
interval when none is pending. Only when no pending checkpoint is left does
retirement stall, on both cores with the stagger.

Signature timing
----------------

Each core's signature is a CRC-64 with the ECMA-182 polynomial
(0x42F0E1EBA9EA3693), not reflected, seeded with all ones and without a final
XOR. The 255-bit words of the interval's records are shifted in most
significant bit first, lane 0 before lane 1, and the signature is the CRC
register after the interval's last record. The next interval starts again
from the seed.

For a signature mismatch, cycle T is the cycle in which the checker's last
record of the interval is on its retirement port. The cycle counts below are
exact.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - cycle
     - signature path
     - output compare path
   * - T
     - checker's last record of the interval on its port
     - checker drives an output that differs
   * - T+1
     - record registered, CRC updated
     - checker output and held main copy in compare registers
   * - T+2
     - both signatures registered, compared and classified
     - group mismatch flags registered
   * - T+3
     - rollback start registered
     - fault outputs driven
   * - T+4
     - ``main_halt`` high, ``main_ret_ready`` low
     -

So a signature mismatch raises ``main_halt`` exactly 4 cycles after T, and an
output mismatch changes the fault outputs exactly 3 cycles after T (and, when
recoverable, raises ``main_halt`` in T+4). The fault outputs of a signature
mismatch change in T+3 too, with the rollback start. For an unmarked close
there is no closing record. Its T is the checker-side cycle of the empty
retirement cycle in which the close was made, two cycles after that cycle on
the main side. A checker record retired in T of an unmarked close belongs to
the next interval.
In the triple build T is taken in the third core's cycle instead, three
cycles after the main side (see Triple build).

Output compare
--------------

The checker's outputs are compared each cycle in seven groups: AR, AW, W,
response readies (``rready``, ``bready``), retirement valids, acknowledgements
(``halt_ack``, ``restore_ack``) and invalidation ready. A group's payload is
compared only while its valid is high. The compare starts two cycles after
reset release, when the held main copy has filled, and both cores must keep
their outputs idle while halt is high after reset. A core AW that carries neither an
atomic opcode nor ``awlock`` is taken as an exclusive store. Retirement contents are covered by the
signatures, not by the output compare.

Fabric port
-----------

The fabric port carries compared core requests and released stores. Core
traffic uses ID {00, core ID}. Released stores use ID 32 (``6'b10_0000``), are
single-beat 16-byte writes (``awsize`` 4, ``awlen`` 0, ``awburst`` INCR) with
the buffer's byte mask in ``wstrb``, ``awcache`` 0011 for normal and 0000 for
device stores, and their write responses return in order. These rules hold:

- Released stores leave in program order, each exactly once.
- A core read whose 64-byte line holds a buffered store waits until that
  store has been released and its write response has returned.
- After a fence retires, later core reads wait until every store before the
  fence has its write response.
- A device read, atomic or exclusive store waits until the target is the
  boundary just before it (no pending interval and nothing retired on the main
  port since that boundary), every store before it has its write response,
  and no other core request is outstanding. A record retired there breaks
  Core contract rule 4. The compare classifies it, and whether it still holds
  back a request that is already on its way is free. It then goes out alone, and nothing else
  from the cores goes out until its response has returned.
- From T+2 of every difference that is classified (every output or
  signature mismatch outside self-test, whether it is recovered, an
  after-effect or uncorrectable) until resume, no new core request is
  presented on the fabric port. A core request that the fabric master took
  in before that cycle but had not yet presented is held off the port and
  withdrawn at the halt. The triple build applies the same rule to every
  classified vote event (see Output vote). Core requests not yet sent are
  dropped at every halt (rollback, resynchronization, self-test or switch),
  and the cores issue them again after resume. A core request that the
  fabric master took in before halt rises at the main core's port can still
  be presented in that cycle, and none is first presented after it until
  resume.

  This is a change from release 1.0 in the dual build, which gave this rule
  no cycle. There a core request that the fabric master loaded in T+1 of a
  mismatch could still appear on ``fab_arvalid`` (or ``fab_awvalid`` and
  ``fab_wvalid``) in T+2.
- The cores abandon every request that they issued before a halt (Core
  contract, rule 8), so its response is dropped (the block counts what is
  outstanding per ID). This holds whatever the cycle in which the fabric
  accepts the request, including the cycle in which halt rises, and whether
  the response arrives while halt is high or after halt falls. Device, atomic
  and exclusive results are still logged, and reach the cores only as the
  log's answer when they issue the request again.
- After the pair has been declared uncorrectable nothing new starts, owed
  write beats are sent, and responses are accepted and dropped until the port
  is idle. Nothing new starts from the cycle in which ``fault_uncorr`` rises
  (T+3 of the classification). A released store that the fabric port took
  into its AW queue before that cycle is still sent, so up to two such
  stores, the queue depth, can show on ``fab_awvalid`` from T+3 on. Such a
  store belongs to an interval that matched before the fault. After the pair
  is uncorrectable the block keeps accepting the fabric's invalidations, in
  either mode.

Outside these rules the order between released stores and core reads of other
lines is free, and so is the order among core reads. Arbitration between the
two sources is fair, so neither waits forever.

Store buffer
------------

A retired store that is neither atomic nor exclusive goes into the buffer, a
FIFO of 64 entries of one 16-byte granule each, with byte mask, interval tag
and device flag. A store merges into the tail entry when the tail is open,
holds the same granule and the same interval, and neither store is a device
store. Otherwise it opens a new entry. The tail closes when an interval
closes. For example, two 8-byte stores to 0x1000 and 0x1008 in one interval
make one entry with mask 0xFFFF, but the same stores in two intervals make two
entries. A granule's bytes hold the last value written to each. Entries are
released in FIFO order once the target has passed them. A rollback discards
every entry after the target in one cycle, while released and verified entries
keep draining. A write error response is recorded with the granule address,
sets the write-error status bit and raises the interrupt if enabled. It does
not stop the buffer. Retirement ready falls when the buffer could not take the
stores that may arrive before the ready change takes effect.

Replay log
----------

The block logs the request and response of every device read, atomic and
exclusive store that it sends to the fabric (16 entries). After a rollback the
replay pointer returns to the oldest entry, and the interrupt lines to both
cores are held low, with the stagger, until the pointer reaches the tail. A
compared request that finds the pointer short of the tail is compared with
that entry and answered from the log without reaching the fabric. If it
differs from the entry, the pair is uncorrectable.

For a replayed request let P be the seventh cycle after its checker AR
handshake, or the sixth after the later of its checker AW and W handshakes,
plus every cycle that it waits under the rule of the Fabric port for device
reads, atomics and exclusive stores. A request that differs from its entry
changes ``fault_uncorr`` in P and the record (class 2, source 12 and the
target's tag) in P+1. When the entry already holds its response, the log's
answer is valid at the main core's port from P+1, unless an earlier response
still waits there, and after the last replayed request ``main_irq`` follows
``irq_lines`` again from P.

An entry is freed only when its instruction has retired again since the last
rollback and the target has passed the interval in which it retired. After a
requested self-test the pointer moves back to the oldest entry whose
instruction has not retired, so a request that the cores abandoned at the halt
is answered from the log. When that entry is still waiting for the fabric's
response to the abandoned request, the answer waits for the response and
carries it.

A replayed request is answered whether or not all 16 entries are in use. Only
a request that finds the pointer at the tail needs a new entry, and while all
16 are in use it waits, without reaching the fabric, until an entry is freed.
Because such a request goes out only once the target is the boundary just
before it, the entries of older requests have been freed by then, so in
normal operation the log holds at most one entry and is never full.

Rollback
--------

A recoverable mismatch starts one fixed sequence, pausing only for the cores'
acknowledgements:

1. ``halt`` rises to the main core in T+4 (the checker two cycles later) and
   retirement stops. The triple build halts all three cores, and a trailing
   core outvoted alone is resynchronized instead (see Triple build). Unsent core requests are dropped. Each core's own
   ``halt_ack`` is awaited, each within 64 cycles of the rollback start.
2. Everything after the target is discarded in one cycle: store buffer
   entries, pending intervals, both accumulators and any compare in flight.
3. ``dc_inv`` pulses.
4. The target's 96 entries are written to both restore ports, two a cycle for
   48 cycles (entries 2p and 2p+1 in cycle p), with the PC in the last cycle
   as lane 1 with class 0.
5. ``resume`` pulses with ``resume_pc`` and halt falls. Both ``restore_ack``
   pulses are awaited, each within 64 cycles.

The rollback starts in S = T+3. A halt acknowledge is seen in the cycle after
it is high at the core's port, and the after-effect window closes in the
first cycle E, no earlier than S+1, in which the checker's halt acknowledge
has been seen and the main core's was seen at least two cycles earlier,
because the checker's outputs are compared with the main core's of two cycles
before. A difference classified in E itself is an after-effect. ``dc_inv``
comes in E+3, the restore pairs in E+7 to E+54 (pair p in E+7+p) and
``resume`` in E+56 at the main core's port (E+7 to E+10 and E+12 in the
reduced build), the checker two cycles later. A rollback or switch ends in
the second cycle after its last restore acknowledge is high at its port, and
a difference classified after E up to that cycle is uncorrectable.

The rollback length is the number of cycles from S to the main core's
``resume`` at its port, less E-S, which is the wait for the acknowledges. It
is 56 cycles for every rollback (12 in the reduced build), against a limit of
72, and ``make measure`` prints the measured figure. A core must drop
``halt_ack`` no later than its ``restore_ack`` pulse.

A halt acknowledge counts only once that core has pulsed ``restore_ack`` for
any earlier resume. Once halt has been low at a core's port after reset, which
first happens at the end of the boot halt, that core's acknowledge also counts
only after ``halt_ack`` has been low at the port in the first such cycle or
later. While halt has stayed high since reset, the acknowledges of the boot
halt count, so a rollback started in the first cycle after boot finds the
cores halted.

This is a change from release 1.0 in both builds. Release 1.0 counted a
``halt_ack`` left over from the boot halt, so a halt that came within a few
cycles of the boot halt's end could end its wait while a core was running.
Acknowledge deadlines are counted from the cycle halt (or resume) reaches each
core's port.

Errors and fault outputs
------------------------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - event
     - class
   * - output or signature mismatch, with a recoverable target and no rollback
       running
     - recovered, rollback starts
   * - mismatch with no recoverable target
     - uncorrectable
   * - mismatch classified from the rollback start up to E (Rollback)
     - after-effect: counted and recorded, not escalated
   * - mismatch classified after E, until the rollback ends (Rollback)
     - uncorrectable
   * - a rollback to the same target as the previous rollback (a target
       reached without retiring an instruction counts as the same)
     - uncorrectable
   * - the rollback that brings the count within the window to ``ESC_COUNT``
     - uncorrectable
   * - missing or late halt or restore acknowledge
     - uncorrectable
   * - SECDED single-bit error in a restore read
     - latent (corrected)
   * - SECDED double-bit error in a restore read
     - uncorrectable
   * - self-test miss
     - latent
   * - requested self-test halted inside an instruction (Self-test)
     - no event: rollback starts, counted in ``CNT_ROLLBACK`` only
   * - replayed request differing from its log entry
     - uncorrectable
   * - write error on a released store
     - record and interrupt only

The triple build classifies vote outcomes with the rules of its own section
(see Triple build), and the table above holds for it where that section
says nothing else.

When several events meet in one cycle, an uncorrectable one wins and no
rollback starts. A match that counts in the cycle a mismatch is classified is
applied first, as with a close and a match in one cycle, so the no-target and
repeated-target rules and the record's tag use the target that the rollback
restores. The records take the highest-priority event of the cycle, in this
order: uncorrectable mismatch, halt acknowledge timeout, restore acknowledge
timeout, double-bit error, replay mismatch, recovered, after-effect,
single-bit error, write error, self-test miss. A record's tag is the interval
tag of a signature mismatch, 0 for a write error and the target's tag
otherwise. The address of a SECDED error is the entry number and that of a
write error the granule address. The address is 0 in every other record.
Single-bit errors in both lanes of one restore read are one latent event,
which adds 1 to ``CNT_LATENT`` and records the even entry. Records and
counters change two cycles after the detection. After uncorrectable, further
mismatches are still counted and recorded.

The escalation window opens at a rollback and lasts ``ESC_WINDOW`` cycles.
Rollbacks are counted from the one that opened it. When it expires, the next
rollback opens a new window. Uncorrectable halts both cores with the stagger
kept, releases nothing more, and holds until reset.

Each fault output is a dual-rail pair, 10 while its status bit in ``FAULT`` is
set and 01 otherwise. A status bit is set by its event and stays set until
software writes 1 to it. A write error sets ``FAULT`` bit 3 in the third cycle
after its response's handshake on the fabric port. ``fault_irq`` is high while
any status bit enabled in ``IRQ_EN`` is set. The block keeps the first and the
latest error record (class, source, interval tag, address) and saturating
event counters. A self-test miss goes into the latest record only. Its outcome
already has its own status bits (``STATUS`` bits 9 and 10), and the first
record is kept for the first fault of the running pair, which a miss at the
boot self-test would otherwise take for good.

Self-test
---------

Self-test runs after reset release, with both cores held in halt, and on
request through ``CTRL``. It forces a difference into each compare group and
into the signature path, one step at a time, checks that each appears in
exactly the expected cycle and that nothing else is detected while the step
runs, and keeps the results out of the fault outputs. The triple build does
this for each core's copy (see Triple build). A miss is a latent fault. The
order of the steps and the length of the test are left to the design, so a
testbench waits for ``STATUS`` bit 9.

A requested self-test halts the pair, waits for every halt acknowledge and
for every pending interval to resolve, and then runs the same sequence as at
boot. It ends with a resume pulse carrying the live PC and no restore writes.

Its start cycle L is the later of A+3 and C+2, where A is the cycle in which
the last of the cores' ``halt_ack`` is first high at its port after the
self-test's halt, and C is the compare cycle of the last interval pending at
that halt. A halt acknowledge counts only as under Rollback. For example, if
no interval is pending and the checker acknowledges last, in cycle 3060, then
L is 3063. A signature compare never falls in L, because no interval is
pending then.

The halt falls only between whole instructions, because the resume restarts
the main core at the live PC. Let W be the access phase of the ``CTRL``
write. Retirement ready falls at the main core's port in W+2 (at the
checker's two cycles later), and halt reaches the main core's port three
cycles after the first cycle with ready low there in which the newest main
record retired before it ends its instruction. Without a part-retired
instruction that is W+5. Otherwise ready is raised again for one cycle in
every three, at most four times (in W+4, W+7, W+10 and W+13). For example,
if a CSR instruction's first record retires in W+1 and its second in W+4,
ready is high in W+4 only and halt reaches the main core's port in W+8.

A core may retire the last record of one instruction and the first, continued
record of the next in one cycle, so the newest record can still be continued
after the fourth raise. Ready is then not raised again in the hold, and
``STATUS`` bit 4, as a read whose setup phase is W+14 sees it, decides the
outcome in W+14.
With a recovery target, halt reaches the main core's port in W+17 all the
same, between the records of an instruction, and the request becomes a
rollback first. In its start cycle L (below) no test starts. A rollback to the
target starts in L+1 instead, as for a recoverable mismatch classified in L,
and discards the part-retired instruction with everything else after the
target. That rollback writes no record, sets no ``FAULT`` bit, counts in
``CNT_ROLLBACK`` in L+2, does not count towards escalation and is not a
previous rollback for the repeated-target rule. The test then starts after its
resume, as after any rollback that runs while the self-test waits (below).
Without a recovery target the request is dropped in W+14: no halt follows,
ready is no longer held from W+16 at the main core's port, and ``STATUS`` bits
2 and 9 fall in W+15, so bit 9 tells software that the test did not run
(``ST_RESULT`` and bit 10 keep the last test's results). A request whose
access phase is W+12 or earlier joins the waiting one and is dropped with it,
and one whose access phase is W+13 or later has a hold of its own. A pair that
shows ``STATUS`` bit 3 in the read of W+14 drops the request as an
uncorrectable pair does (below) and keeps bit 9. A rollback whose start cycle
is W+14 or earlier takes the place of either outcome, and the request then
waits for its resume (below). No switch ever waits for a dropped request,
because a recovery target, once present, stays and a ``MODE`` write of 1
needs one.

A self-test requested at boot can halt the pair again a few cycles after the
boot halt ends, while a core still shows the boot halt's acknowledge. That
acknowledge does not count. For example, if halt falls at the main core's port
in cycle 200, the self-test's halt reaches it in 202, and the core drops
``halt_ack`` in 203 and raises it again in 205, the main core's part of A is
205.

Every difference reported up to and including L is classified under the
ordinary rules (Errors and fault outputs), recorded and counted. For an output
difference that is the case when its T+2 is L or earlier. A rollback that it
starts (in L+1) or that starts earlier while the self-test waits runs to its
resume first. Halt is then raised again in R+2, where R is the cycle of that
resume at the main core's port (``main_halt`` at the port in R+4), as a
request whose access phase is in R-1 would raise it, whatever the restore
acknowledges. The self-test then starts
by the rule above. A difference that makes the pair uncorrectable drops the
request, as a request made while the pair is uncorrectable is dropped.

Otherwise the test runs, and from L+1 until two cycles before its resume pulse
at the main core's port, differences are not classified and reach neither the
fault outputs nor the records and counters. A difference that a step does not
expect makes that step fail instead, which is a self-test miss. One reported
in L+1 fails the first step, the checker's AR step (``ST_RESULT`` bit 0).

This is a change from release 1.0 in the dual build. There a difference
reported in L was neither classified nor graded, so it was lost. Now it is
classified as above, and the self-test starts after the recovery. A
requested self-test also ends one cycle later than in release 1.0.

Registers
---------

All registers are 32 bits wide. Accesses take no wait states, except that a
transfer whose setup cycle falls in reset gets one. ``PSLVERR`` is returned
for any access to an undefined address, a write to a read-only register, a
write with ``pstrb`` other than 1111 to any writable register, an out-of-range
value (the whole 32-bit word of a configuration register is checked), and,
once ``LOCK`` is set, any write to a configuration register or a write of 1
to the lock bit. Reserved bits of ``CTRL`` and ``FAULT`` are ignored. A write that returns
``PSLVERR`` changes nothing. Fault clearing and the self-test request remain
allowed after lock. ``pprot`` is ignored.

A new ``IVL_LEN`` applies to the records retired from the cycle of the
write's access phase on. Earlier records count against the old length.

A read sees every earlier write, including one whose access phase is in the
cycle right before the read's setup phase. A self-test request made during a
self-test runs after it, and one made while the pair is uncorrectable is
dropped. ``STATUS`` bit 2 is set from the cycle after the request's access
phase and covers the wait for the halt as well as the test itself. A request
made while the pair is uncorrectable never shows in it, and one dropped later
(Self-test) stops showing when it is dropped. Bit 0 falls when the halt is
raised, two cycles before ``main_halt`` reaches the port (in W+3 for a request
whose access phase is W when no instruction is part-retired, see Self-test). The boot self-test takes about
36 cycles from reset release.

A write of 1 to a ``FAULT`` bit clears it on the clock edge that ends the
access phase, like a write to any other register, so the bit and its fault
output read 0 from the next cycle on. An event that sets the bit on that same
edge wins, and the bit stays set. For example, a write error whose status bit
would be set in the cycle after the clear's access phase is kept.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 16 50

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x52444C01
     - block identifier
   * - 0x004
     - CTRL
     - RW
     - 0
     - [0] self-test request (write 1, reads 0), [1] lock (write 1, set until
       reset)
   * - 0x008
     - IVL_LEN
     - RW
     - 256
     - [10:0] interval length, 32 to 1,024
   * - 0x00C
     - RESERVE
     - RW
     - 16
     - [7:0] pool reserve per parity group, 0 to 80
   * - 0x010
     - IDLE_CLOSE
     - RW
     - 64
     - [15:0] idle cycles before an idle close, at least 1
   * - 0x014
     - ESC_COUNT
     - RW
     - 4
     - [7:0] rollbacks within the window that make a fault uncorrectable,
       at least 1
   * - 0x018
     - ESC_WINDOW
     - RW
     - 0x00100000
     - [31:0] escalation window in cycles, at least 1
   * - 0x01C
     - IRQ_EN
     - RW
     - 0xF
     - [4:0] interrupt enable per fault status bit (reset value 0xF, so
       bit 4 is 0)
   * - 0x020
     - STATUS
     - RO
     - 0x100
     - [0] running, [1] rollback active, [2] self-test active, [3]
       uncorrectable (from the cycle in which ``fault_uncorr`` first rises),
       [4] recovery target present, [7:5] pending intervals,
       [8] fabric idle, [9] self-test done (falls when a request is dropped
       without a recovery target, see Self-test), [10] last self-test
       passed, [11] lock, [12] split mode, [13] switch requested or running
   * - 0x024
     - FAULT
     - W1C
     - 0
     - [0] recovered, [1] uncorrectable, [2] latent, [3] write error, [4]
       switch done
   * - 0x028
     - ST_RESULT
     - RO
     - 0
     - [6:0] compare group detected, [8] signature path detected
   * - 0x030, 0x040
     - FIRST_INFO, LAST_INFO
     - RO
     - 0
     - [3:0] class, [12:8] source, [19:16] interval tag, [25:24] core
       (triple build; in the dual build 1 for a write error on a checker
       store in split mode, otherwise 0)
   * - 0x034, 0x044
     - FIRST_ADDR_LO, LAST_ADDR_LO
     - RO
     - 0
     - record address [31:0]
   * - 0x038, 0x048
     - FIRST_ADDR_HI, LAST_ADDR_HI
     - RO
     - 0
     - [7:0] record address [39:32]
   * - 0x050 to 0x068
     - CNT_ROLLBACK, CNT_MISMATCH, CNT_AFTER, CNT_LATENT, CNT_WRERR,
       CNT_VICTIM, CNT_CLOSE
     - RO
     - 0
     - saturating counters of rollbacks, classified mismatches, after-effect
       mismatches, latent faults, write errors, dropped checkpoints (by a
       close that finds the pending list full or by a short pool) and closes
   * - 0x06C
     - CNT_RESYNC
     - RO
     - 0
     - triple build only: saturating counter of resynchronization starts
   * - 0x070
     - CORES
     - RO
     - 0x3
     - triple build only: [1:0] core count (3), [8] a core is masked, [10:9]
       masked core (0 while [8] is 0)
   * - 0x074
     - ST_VOTE
     - RO
     - 0
     - triple build only: [6:0] main core's copy of each compare group
       detected and named, [7] main accumulator detected and named, [14:8]
       third core's copy of each group, [15] third core's accumulator
   * - 0x078
     - SPLIT_CFG
     - RW
     - 0
     - [0] split mode enable (configuration)
   * - 0x07C
     - SPLIT_PC_LO
     - RW
     - 0
     - [31:0] checker's split start address [31:0], bit 0 zero
       (configuration)
   * - 0x080
     - SPLIT_PC_HI
     - RW
     - 0
     - [31:0] checker's split start address [63:32] (configuration)
   * - 0x084
     - MODE
     - RW
     - 0
     - [0] requested mode, 1 split (see Split mode)
   * - 0x088
     - CNT_SWITCH
     - RO
     - 0
     - saturating counter of completed switches, both directions

Record classes are 1 recovered, 2 uncorrectable, 3 latent, 4 write error and
5 after-effect. Record sources are 0 to 6 for the compare groups in the order
above, 8 signature, 9 SECDED single, 10 SECDED double, 11 self-test, 12
replay, 13 write error, 14 halt acknowledge timeout, 15 restore acknowledge
timeout, 16 escalation, 17 repeated target and 18 no target.

Reduced build
-------------

The reduced build exists for formal proofs. It has 16 slots in four banks of
four, eight map entries (x1 to x7 and the PC, no FP or CSR entries), two
pending checkpoints, an 8-entry store buffer that closes an interval at four
entries, a 4-entry replay log and a reserve of at most 2. ``RESERVE`` resets
to 1. Its ports are those of the full build. Records with destinations outside
its entries must not be driven. A parity group has 8 slots and its prefetch
queues count 8, so the pool is short whenever ``RESERVE`` is at least 1.
Everything else behaves as specified above. Its rollback takes 12 cycles.

Split mode
----------

The dual build can switch at run time between lockstep and split mode. In
split mode the two cores run programs of their own as two unprotected cores
behind the one fabric port, for work that does not need the safety
mechanism. The block leaves reset in lockstep, and every switch in either
direction is made without reset. The triple build has no split mode (see
Registers of split mode).

The main core keeps the whole recovery bookkeeping of lockstep in split mode.
Its records still close intervals at the same points, checkpoints are still
taken, its device reads, atomics and exclusive stores are still logged, and
its stores still wait in the buffer for their interval. Only the compare is
gone. No output difference is reported, and every close of the main stream
is reported as a match in the cycle in which the compare of that interval
would count in lockstep (four cycles after the main core's closing record is
on its port). The target therefore follows the main core's closes, the main
core's stores are released soon after their interval closes, and a device
read, atomic or exclusive store of the main core goes out under the same
rule as in lockstep. This is what lets the switch back restore both cores
from a recent boundary of the main core.

The checker core is an independent core without recovery in split mode. Its
requests are not compared, and they reach the fabric through a request path
of their own. Its retirement ready, responses, invalidations, interrupts,
``st_drained`` and restore port are formed from its own state and reach its
ports in the cycle in which the main core's equivalents reach theirs, without
the two-cycle delay. Its records still reach the signature accumulator,
which ignores them. The stagger rule of the Stagger section holds in
lockstep only: from the cycle in which the mode changes to split until the
cycle in which it changes back, ``chk_`` outputs follow the checker's own
state.

Modes and switches
~~~~~~~~~~~~~~~~~~

Software requests a mode by writing ``MODE`` bit 0 (1 split, 0 lockstep).
The pair switches whenever the requested mode differs from the mode it is
in and no rollback or self-test runs or is waiting to start. A switch to
split needs ``SPLIT_CFG`` bit 0, which is a configuration field and so can
only be set before the lock, and a recovery target. A write of 1 to
``MODE`` bit 0 returns ``PSLVERR`` in the triple build, while ``SPLIT_CFG``
bit 0 is 0, or while there is no recovery target (``STATUS`` bit 4 is 0).
These conditions are taken in the write's setup phase, as a ``STATUS`` read
there would show them, and they hold while the pair is uncorrectable too.
Writes of 0 pass them always, so with all four strobes they are accepted.
While the pair is uncorrectable a write to ``MODE`` that passes them is
accepted and changes nothing, so ``MODE`` keeps reading the request made
before. A write that requests the mode the pair is already in or switching
to has no effect, and a request that is withdrawn before its switch starts
starts no switch.

Both switches use the rollback sequence without a fault. They differ from a
rollback and from each other in how they start, in the waits before the
discard and in the resume. Let W be the access phase of the ``MODE`` write.
The switch starts in S = W+2. When a rollback, a self-test or a switch in the
other direction is running or starting in that cycle, or a self-test requested
before the ``MODE`` write still waits, the switch starts in R+2 instead, where
R is the cycle in which that sequence's resume reaches the main core's port. A
rollback, self-test or switch still counts as running in R+1 of its resume. A
rollback that starts in S itself wins, and the switch waits for it. A ``MODE``
write whose access phase is S-1 or later no longer withdraws the request. The
switch runs, and the write requests the switch back, which therefore starts in
R+2 of the running switch. The restore acknowledges of that resume may still
be outstanding in S, and a core's halt acknowledge then counts only after its
``restore_ack``, as under Rollback. A switch never starts while the pair is
uncorrectable.

.. list-table:: Lockstep to split
   :header-rows: 1
   :widths: 12 88

   * - cycle
     - event
   * - S
     - switch start. ``mode_split`` is asserted from S+1
   * - S+1
     - ``halt`` rises at the main core's port, two cycles later at the
       checker's, as for a requested self-test. Retirement stops and unsent
       core requests are dropped. The open interval is not closed, and every
       pending interval is left to resolve
   * - A
     - the later of the cycle in which the after-effect window of a
       rollback would close (the checker's halt acknowledge counts and the
       main core's counted at least two cycles earlier, as under Rollback)
       and the first cycle from S+1 on in which no interval is pending. The
       intervals that the main core's last records close, counting in S or
       S+1, are waited for as well
   * - A+1
     - everything after the target is discarded, as in rollback step 2
   * - D
     - the store buffer is empty and every write response is in. D is the
       later of the second cycle after the last write response handshake of
       a released store and A+1, or of A+2 when the discard of A+1 empties
       the buffer. A handshake in A itself therefore gives A+2. The mode changes to
       split at the end of D, and both halves of the buffer start from their
       bases
   * - D+1 on
     - rollback steps 3 to 5 follow with the rollback's timing. Both cores
       are written the target's 96 entries in the same cycles, without the
       stagger. ``resume`` pulses at both ports in the same cycle R, with the
       target's PC at the main core and the 64-bit ``SPLIT_PC`` at the
       checker (``chk_resume_excl`` is 0)

Signature results of the pending intervals still count during the halt, so
their matches move the target. A pending interval that mismatches is
recoverable whatever the acknowledge timing. The first difference
classified from S up to A, a signature mismatch or an output difference, is
recorded as recovered (class 1), sets ``FAULT`` bit 0 and adds one to
``CNT_MISMATCH`` and ``CNT_ROLLBACK``. Results of younger pending intervals
are then discarded, and the switch goes on from the target as it stands.
From the cycle after that difference on, A no longer waits for pending
intervals. Later differences up to A are after-effects. A difference after
A, while the mode is still lockstep, is uncorrectable, as between halted
cores in a rollback. Outputs driven up to D are compared, so their
differences can be reported up to D+2, and outputs driven from D+1 on are
not. A switch is not a rollback for the escalation window or the
repeated-target rule, and a mismatch during its halt opens no window.
For example, when the acknowledges of a switch to split would close the
after-effect window in S+6 and the one pending interval mismatches in S+9,
A is S+10, the discard comes in S+11, and an output difference reported in
S+10 is an after-effect.

.. list-table:: Split to lockstep
   :header-rows: 1
   :widths: 12 88

   * - cycle
     - event
   * - S
     - switch start
   * - S+1
     - ``halt`` rises at both cores' ports in the same cycle. A device read,
       atomic or exclusive store of the main core that is outstanding is
       logged as in any rollback and answered from the log when the main core
       issues it again. The checker's outstanding requests are abandoned
       and their responses dropped
   * - A
     - the latest of the first cycle in which both halt acknowledges count
       (halt reached both cores in S+1, so the two-cycle rule of Rollback
       does not apply), the first cycle from S+1 on in which no interval is
       pending (as above, with the matches of split mode), and the cycle in
       which no core request of either core is outstanding (every response
       received or dropped)
   * - A+1
     - everything after the target is discarded. The target is normally
       the main core's last close. When a short pool dropped that close's
       checkpoint before its forced match, the match does not move the
       target, so the switch restores the older target, and the main core
       re-executes from there
   * - D
     - the whole buffer, both halves, is empty and every write response is
       in, as above. The mode changes to lockstep at the end of D, and the
       ring starts from its base
   * - D+1 on
     - rollback steps 3 to 5 with the stagger: both cores are written the
       target's entries, the checker two cycles after the main core, and
       ``resume`` pulses at the main core's port in R and at the checker's in
       R+2, both with the target's PC and ``resume_excl`` from the log as
       after a rollback. ``mode_split`` is deasserted from R

The checker core's split-mode program is abandoned at this halt, so
software must have parked it before the request. The main core re-executes
from its last close in lockstep, with the usual replay. The restored
checkpoint is a recovery target from the first cycle of lockstep, as the
boot state is, so a mismatch in the first interval rolls back to it. Output
differences are not reported for outputs driven before D+2. From D+2 the
cores are compared again, and a difference is uncorrectable until the switch
ends (Rollback).

A switch's length is the number of cycles from S to R, less A-S and less the
drain wait D-A-1. It is the rollback length, 56 cycles (12 in the reduced
build), for every switch in either direction, and ``make measure`` prints it.
The steps after D keep the offsets that a rollback has from its discard, with
D in the place of the discard cycle, so R is D+55 (D+11 in the reduced
build).
Halt and restore acknowledges have the deadlines of a rollback, counted from
the cycle halt or resume reaches each core's port. Halt reaches the
checker's port in S+1 when the switch starts in split mode, and resume
reaches it in R when the switch goes to split, so there its deadlines are
the main core's. A missing acknowledge, a SECDED double error or a replay
request that differs from its log entry makes the pair uncorrectable, as in
a rollback. A SECDED single
error is latent. The uncorrectable state halts both cores in either mode
(in split mode in the same cycle) and holds until reset, and a switch that
it interrupts never completes.

From S+1 until R the block accepts the fabric's invalidations and drops them,
and the invalidation FIFOs are emptied, so ``inv_valid`` is low at both cores
from the cycle halt rises at each. An invalidation taken in S, or one that a
core had not taken by then, is dropped with them. This is safe because the
switch invalidates both L1 data caches and a halted core cannot refill, and
it keeps a write response that the fabric holds until an invalidation is
taken from blocking the drain.

``STATUS`` bit 13 is high from the cycle after the access phase of a ``MODE``
write that requests the other mode until R of the switch, or until the request
is withdrawn. It is high in every cycle in which ``MODE`` bit 0 differs from
bit 12 or that lies from S+1 to R of a switch, except while the pair is
uncorrectable, when it is low because a waiting request is dropped and a
running switch never completes. Bit 12 shows the mode, and changes at the end
of D. While a switch runs, bit 1 is high and bit 0 low, as during a rollback.
``FAULT`` bit 4 (switch done) is set, and ``CNT_SWITCH`` counts, on the clock
edge that ends R+1 of every switch, so a read whose setup phase is R+2 or
later sees both. The bit follows the rules of the other ``FAULT`` bits: a set
on the edge of its clear wins, and with ``IRQ_EN`` bit 4 set ``fault_irq``
rises in R+2.

Self-test and rollback in split mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A self-test request (``CTRL`` bit 0) returns ``PSLVERR`` while ``MODE`` bit 0
is 1, that is in split mode and while a switch to split is requested or
running. A request made during a switch to lockstep waits for it and starts by
the rule of the Self-test section after R. The same holds for a request
accepted while a withdrawn switch to split still runs: it waits through that
switch and the switch back. Such a request raises its halt in R+2 of the
switch that ends in lockstep (``main_halt`` at the port in R+4), as a request
whose access phase is in R-1 would, and ``STATUS`` bit 2 shows it all along. A
switch requested during a self-test waits for its resume, and so does one
requested while an accepted self-test request waits in lockstep for its halt.
No difference is detected in split mode, so no rollback starts there.

Fabric port in split mode
~~~~~~~~~~~~~~~~~~~~~~~~~

The fabric ID has six bits in every build. Bit 5 marks a released store,
bit 4 names the core (0 main, 1 checker), and bits 3 to 0 carry the core's
own ID for core traffic and are zero for released stores. In lockstep and in
the triple build bit 4 is always 0, so core traffic uses ID {00, core ID}
and released stores ID 32 (``6'b10_0000``). In split mode the checker's
requests use {01, core ID} and its released stores ID 48 (``6'b11_0000``).
Responses are routed by bit 4 to that core, and a response with bit 4 set
in lockstep is outside this specification.

The rules of the Fabric port section hold for each core against its own
stores and requests in split mode:

- Each core's released stores leave in that core's program order, each
  exactly once. Write responses of each core's stores return in order, by
  AXI ordering per ID.
- A core read whose line holds a buffered store of the same core waits
  until that store has been released and its write response has returned.
  A buffered store of the other core does not hold it.
- After a fence of a core retires, that core's later reads wait for every
  store of that core before the fence.
- A device read, atomic or exclusive store of the main core waits as in
  lockstep, and then goes out alone among the main core's requests. One of
  the checker waits until every earlier store of the checker has its write
  response and no other request of the checker is outstanding, then goes
  out alone among the checker's requests. It is not logged. Each core may
  have one such request outstanding, and nothing orders one core's accesses
  against the other's.
- The requests and released stores of the two cores share the port with
  fair arbitration, so none waits forever.

The two cores' reads take turns on AR. A read that is ready in the fabric
master sees at most one read of the other core go out before it. The special
writes of the two cores take turns in the same way, and together they take
turns with released stores on AW. ``fab_rready`` and ``fab_bready`` need room
in the response FIFOs of both cores, so a core that stops taking its
responses also holds back the other core's. A checker read reaches the head
of the checker's path, where its line is looked up, three cycles after its AR
handshake at the earliest. It waits for every store of its line that the
checker retired before its AR handshake at the checker's port, and a younger
store does not hold it. At every halt, and after the uncorrectable state, a
read that waits in the fabric master behind the other core's read is dropped
like an unsent request, and only the read on the port completes.

Invalidations carry a core mask, ``fab_inv_core`` (bit 0 main, bit 1
checker). In lockstep every invalidation goes to both cores with the
stagger, whatever its mask. In split mode it goes to the cores its mask
names, each through an invalidation FIFO of its own, and ``fab_inv_ready``
is high when every named core's FIFO has space. It follows ``fab_inv_core``
in the same cycle, so an invalidation for one core never waits on the other
core's FIFO. An invalidation with mask 00 is accepted and dropped. The triple
build ignores the mask.

Store buffer in split mode
~~~~~~~~~~~~~~~~~~~~~~~~~~

In split mode the buffer's 64 entries form two halves of 32 (4 in the
reduced build), one per core. The main core's half keeps the tags and
releases on match as in lockstep, and the main core's store close comes at
16 buffered entries (2 in the reduced build) instead of 32. The checker's
half has no tag and releases in program order as soon as the fabric takes
its stores. A checker store merges into the checker's tail entry under the
rule of the Store buffer section, without the interval condition, and that
tail closes as soon as the release side could take it, at every boundary
record the checker retires and at halt. How many of the checker's stores
merge is therefore free, but a store followed by a fence, a load loop or
WFI always leaves. Each core's retirement ready falls when its own half
could not take the stores that may arrive before the ready change takes
effect, and each core's ``st_drained`` covers its own half with the timing
of Core contract rule 7. A write error on a checker store is recorded with
core 1 in ``INFO`` bits [25:24], and on a main store with core 0.

The release side can take the checker's tail once every older checker
entry has been handed to the fabric. Entries of the main half do not hold
it, because the two halves take the buffer's one release read a cycle in
turns, as they take its one RAM write a cycle. A half with nothing to read or
write leaves the turn to the other, so a half alone gets every cycle. The
close at halt comes after the last record that the checker retired before
its halt. The order between the released stores of the two cores is free.

The reduced build's half of four entries cannot take the stores of the
three port cycles that a ready covers. There each core's retirement ready in
split mode is high in at most two of any three cycles, also with its half
empty.

Registers of split mode
~~~~~~~~~~~~~~~~~~~~~~~

Split mode adds ``SPLIT_CFG``, ``SPLIT_PC_LO`` and ``SPLIT_PC_HI``, which
are configuration registers (checked and locked like ``IVL_LEN``), and
``MODE`` and ``CNT_SWITCH``, given in the register table. ``MODE`` stays
writable after the lock, like the self-test request. ``SPLIT_CFG`` values
other than 0 and 1 are out of range, and so is 1 in the triple build.
``SPLIT_PC_LO`` bit 0 must be 0. ``FAULT`` gains bit 4, switch done, and
``IRQ_EN`` bit 4, which is 0 at reset, so ``fault_irq`` stays as in release
1.0 until software enables it. ``MODE`` bits [31:1] are reserved and
ignored. A ``MODE`` read returns the requested mode in bit 0. The checker's
start address is {``SPLIT_PC_HI``, ``SPLIT_PC_LO``}.

Changes from release 1.0
~~~~~~~~~~~~~~~~~~~~~~~~

Split mode changes the dual build's ports: the fabric IDs ``fab_awid``,
``fab_bid``, ``fab_arid`` and ``fab_rid`` have six bits instead of five, and
released stores use ID 32 instead of 16. ``fab_inv_core`` and
``mode_split`` are new. With ``SPLIT_CFG`` at its reset value the block
behaves as in release 1.0 apart from these IDs and the three halt rules
below, in both builds.

A requested self-test now halts the pair between whole instructions, with
a hold of retirement ready before its halt, or after four raises of ready
halts inside an instruction and rolls back first, or is dropped without a
recovery target, clearing ``STATUS`` bit 9 (Self-test), where release
1.0 could halt the main core between the records of one instruction and
resume it there. A
self-test that waits for a rollback, or is requested before a sequence's
restore acknowledges are in, raises its halt in R+2 of that resume, where
release 1.0 waited for the restore acknowledges. A core read that waits in
the fabric master behind the other core's read is dropped at every halt,
where release 1.0 dropped it only after uncorrectable (in lockstep no such
read waits, so this shows in split mode only).

Triple build
------------

The triple build adds a third core to the pair and turns every compare into a
two-out-of-three vote. When one of the two trailing cores disagrees with the
other two, the block does not roll back. The majority keeps its work, its
stores are released on the majority's signatures, and the outvoted core is
brought back into lockstep by a resynchronization, which halts all three
cores at the main core's last retired instruction and gives them the same
restore. When the main core is outvoted, or no two cores agree, all three
cores roll back as in the dual build.

Everything in the sections above holds for the triple build unless this
section says otherwise. The dual build is unchanged by it: same ports, same
registers and the same cycle-exact behaviour.

Build selection
~~~~~~~~~~~~~~~

The build is chosen by the file list. ``rtl/full.f`` and ``rtl/reduced.f``
give the dual builds, and ``rtl/triple.f`` and ``rtl/triple_reduced.f`` give
the full-size and reduced triple builds. The triple lists define
``RDD_TRIPLE``, and ``rdd_defs.vh`` then sets ``RDD_CORES`` to 3 (2
otherwise). One top-level module, ``rdd_top``, and one source per unit serve
every build. The reduced triple build has the sizes of the reduced build.

Core numbers are used in votes, masks, records and registers:

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - number
     - localparam
     - core
   * - 0
     - ``RDD_CORE_MAIN``
     - main core, ports ``main_``
   * - 1
     - ``RDD_CORE_CHK``
     - checker, ports ``chk_``, two cycles behind the main core
   * - 2
     - ``RDD_CORE_THIRD``
     - third core, ports ``third_``, three cycles behind the main core

Ports of the third core
~~~~~~~~~~~~~~~~~~~~~~~

The triple build has one more core port group, prefixed ``third_``. It is
exactly the checker's group with ``chk_`` replaced by ``third_``:
``third_ret_valid`` to ``third_ret_ready``, the core AXI4 slave channels
``third_aw*``, ``third_w*``, ``third_b*``, ``third_ar*`` and ``third_r*``,
``third_inv_valid``, ``third_inv_addr``, ``third_inv_ready``, ``third_irq``,
``third_st_drained`` and the restore port ``third_halt`` to
``third_restore_ack``. Widths, directions and meanings are those of the
checker's ports in the tables above. The group exists only in the triple
build. The dual build's port list is the release's, and every other port has
the same width and meaning in both builds.

Every ``third_`` output equals the ``main_`` output of exactly three cycles
earlier, in every cycle, through stalls, rollbacks, resynchronizations,
self-test and uncorrectable halts. It is taken from one more register after
the checker's two-stage delay line, so ``third_`` outputs also equal the
``chk_`` outputs of one cycle earlier. A cycle where this does not hold is
stagger slip, and must never occur, like the checker's.

The core contract holds for the third core as for the checker. Rule 1 reads:
given the main core's inputs three cycles later, the third core produces the
main core's outputs three cycles later. Deadlines counted from the cycle halt
or resume reaches a core's port apply to the third core at its own port.

Stagger and vote timing
~~~~~~~~~~~~~~~~~~~~~~~

The main core is at least two cycles from each trailing core, as in the dual
build. A disturbance of up to two cycles can therefore corrupt only the two
trailing cores alike, and two such cores outvote the main core, which causes
a rollback and never a wrong release. A third core one cycle behind the main
core would let such a disturbance give the main core a wrong partner, which
is why the third core runs after the checker and not between.

Votes are made in the third core's cycle. For the output vote, cycle T is the
cycle in which the third core drives the output. The main core drove its copy
in T-3 and the checker in T-1. Every cycle count that the dual build takes
from the checker's cycle is taken from the third core's cycle in the triple
build, with the same offsets:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - cycle
     - output vote path
   * - T
     - the third core drives an output. Its copy is compared with the main
       core's copy of T-3 and the checker's copy of T-1
   * - T+1
     - the three copies in compare registers
   * - T+2
     - group and cycle vote registered, classified
   * - T+3
     - fault outputs driven, rollback or resynchronization start registered
   * - T+4
     - ``main_halt`` high and ``main_ret_ready`` low (``chk_halt`` in T+6,
       ``third_halt`` in T+7)

For example, the checker drives a wrong ``chk_araddr`` in cycle 101, while
the main core drove the right address in 99 and the third core drives it in
102. The vote of cycle 102 outvotes the checker in the AR group,
``fault_recovered`` changes in 105, which is the resynchronization start, and
``main_halt`` rises in 106.

The same shift applies elsewhere. The compare starts three cycles after reset
release, when the held main copy has filled. A read whose third core AR
handshake is in cycle A becomes the head read in A+4, so core requests reach
the fabric one cycle later than in the dual build. An unmarked close made in
main cycle M has its T in M+3. ``st_drained`` reaches the third core in P+6
for a main record in P, by the stagger.

Output vote
~~~~~~~~~~~

The seven compare groups of the dual build are kept. In each group the three
copies are compared pairwise, with the group's payload compared only while
its valid is high as before. A group has one of four outcomes, coded as the
``RDD_VOTE_*`` localparams:

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - code
     - outcome
     - the group's three copies
   * - 0
     - equal
     - all equal
   * - 1
     - trailing core outvoted
     - main core and one trailing core equal, the other trailing core
       differs. The outcome names that core (1 or 2)
   * - 2
     - main core outvoted
     - both trailing cores equal, the main core differs
   * - 3
     - no majority
     - no two copies equal

The outcome of a cycle over all groups is:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - groups in the cycle
     - cycle outcome
   * - every group equal
     - equal, no event
   * - every differing group names the same trailing core
     - that trailing core outvoted
   * - at least one group has the main core outvoted, and every other
       differing group also has the main core outvoted
     - main core outvoted
   * - differing groups name different cores, or a group has no majority
     - no majority

For example, the checker outvoted in AR and the third core outvoted in W in
one cycle give no majority, and the checker outvoted in AR with the main
core outvoted in W give no majority too. The signature vote of the same cycle
joins this outcome as one more group (see Classification below).

The main core is in the majority of a group when the group's outcome is equal
or a trailing core outvoted. The fabric port always takes the main core's
held copy of a request, as in the dual build, and takes it only from a cycle
in which the main core is in the majority of the request's group. Every vote
event that is classified (every outcome but equal, outside self-test) blocks
new core requests at the fabric port from its T+2, as a mismatch does in the
dual build, because it starts a resynchronization or a rollback, is an
after-effect of one, or is uncorrectable. Requests not yet sent are dropped
at the halt.

While a core is masked (see Resynchronization) its copy takes no part in the
vote. The two other cores are compared as a pair, and each group is either
equal or, when the two differ, has no majority.

Signature vote
~~~~~~~~~~~~~~

Each core has its own accumulator, with the CRC of the dual build. All three
accumulators close at the same places, decided from the main stream alone.
For a signature compare, cycle T is the cycle in which the third core's last
record of the interval is on its port. The main core's record was on its
port in T-3 and the checker's in T-1. The three final signatures are voted in
T+2 with the outcomes of the output vote (equal, one trailing core outvoted
and named, main core outvoted, no majority), and the start of a rollback or
resynchronization is registered in T+3. So the last third core retire of an
interval starts the rollback or resynchronization exactly 4 cycles later,
measured as ``main_halt`` rising in T+4.

An interval matches when the main core is in the majority (equal, or a
trailing core outvoted). A match with a trailing core outvoted retires the
interval, moves the target and releases its stores like any match, and also
reports the outvoted core, which starts a resynchronization. An interval on
which the main core is outvoted, or which has no majority, is a mismatch, and
the pair rolls back. A core masked by a resynchronization takes no part in
the signature vote either. Self-test compares are not classified.

Interval timing changes only in where the compare falls. A close still counts
in the cycle after the main core's closing record is on its port, which is
T-2, and the compare counts in T+2, one cycle later than in the dual build.
For an unmarked close made in main cycle M, T is M+3 and the compare counts in
M+5. An interval is pending one cycle longer, so without a mismatch up to
four are pending, and a close still finds the list full only behind a
mismatch. Behind a drop at a lead of 6, four closes can count before the next
compare, so the full triple build leads by at most 10, and at 10 tag room
holds retirement for one cycle. Every other rule of intervals, checkpoints,
drops and tag room is counted in main cycles and is unchanged.

Classification
~~~~~~~~~~~~~~

``rdd_err`` takes the output vote and the signature vote of one cycle as one
outcome, with the signature counted as one more group in the cycle table
above, and classifies it in T+2 as in the dual build. The fault outputs change
in T+3 and a rollback or resynchronization starts in T+3. A rollback or
resynchronization is called a recovery below.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - cycle outcome and state
     - class and action
   * - a trailing core outvoted, recoverable target, no recovery running
     - recovered, resynchronization of that core
   * - main core outvoted or no majority, recoverable target, no recovery
       running
     - recovered, rollback of all three cores
   * - either of the two with no recoverable target
     - uncorrectable (source 18)
   * - main core outvoted or no majority, where the rollback would return to
       the target of the previous rollback
     - uncorrectable (source 17)
   * - the recovery that brings the count of rollbacks and
       resynchronizations in the window to ``ESC_COUNT``
     - uncorrectable (source 16)
   * - any outcome from a rollback's start until its after-effect window
       closes
     - after-effect: counted and recorded, not escalated
   * - any outcome after the window of a rollback closes, until its end
     - uncorrectable
   * - an outcome during a resynchronization
     - see Resynchronization

The repeated-target rule applies to rollbacks only. A resynchronization is
never checked against it and does not change the remembered target, because
it restores the majority's own state and re-executes nothing. Repeated
outvotes of one core are bounded by escalation, which counts rollbacks and
resynchronizations together and opens its window at either.

The after-effect window of a rollback closes in the first cycle E, no earlier
than S+1, in which the third core's halt acknowledge has been seen, the
checker's was seen at least one cycle earlier and the main core's at least
three cycles earlier. These are the offsets at which the three cores' copies
meet in one vote. A halt acknowledge is seen and counts as in the dual build
(Rollback).

Where events meet in one cycle or overlap:

- A trailing core outvoted in the same cycle as a signature mismatch of the
  main core is one cycle outcome. Both name different cores, so it is no
  majority, and the pair rolls back. A trailing outvote together with an
  output group in which the main core is outvoted rolls back the same way.
- An outvote of any kind reported in the start cycle S of a rollback, or
  later before E, is an after-effect of that rollback. No resynchronization
  starts during a rollback.
- An outvote reported while a requested self-test waits for its halt or for
  pending intervals, or in its start cycle L, starts its recovery, which runs
  to its resume, and the self-test starts after it, as with a rollback in the
  dual build (Self-test). From L+1 until two cycles before the self-test's
  resume pulse, votes are not classified.
- After the pair is uncorrectable, further vote events are still counted and
  recorded, and start nothing.

Records and counters
~~~~~~~~~~~~~~~~~~~~

The error records and the existing counters keep their meaning, and every
class and source code keeps its value. The record of a vote event (recovered,
after-effect or uncorrectable from a compare) also names the core in
``INFO`` bits [25:24], from the cycle outcome: 0 main core outvoted, 1
checker outvoted, 2 third core outvoted, 3 no majority. The field is 0 for
every other record and always 0 in the dual build. The source is the lowest
differing group of the cycle, or 8 when only the signature differs, and the
tag follows the dual build's rule.

For example, when the checker is outvoted in the W group and the main core is
outvoted on a signature in the same cycle, the record has class 1 (recovered,
a rollback starts), source 2 and core 3.

``CNT_MISMATCH`` counts every classified vote event, as it counts mismatches
in the dual build. ``CNT_ROLLBACK`` counts rollbacks, including a
resynchronization that becomes a rollback. ``CNT_RESYNC`` counts
resynchronization starts. Records and counters change two cycles after the
classification, so a resynchronization start S = T+3 shows in
``CNT_RESYNC`` from S+1. The one exception, a resynchronization that becomes
a rollback because of the continued flag, is given under Resynchronization.

Rollback of the triple build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A rollback runs the dual build's sequence on all three cores. Halt, ``dc_inv``,
the restore writes and resume reach each core with its own stagger, and every
core's halt and restore acknowledge is awaited within its deadline. The fixed
schedule runs from E, the end of the after-effect window under
Classification, so the rollback length stays 56 cycles (12 in the reduced
triple build), counted as in the dual build. No compare is applied from the
classification, as in the dual build.

Resynchronization
~~~~~~~~~~~~~~~~~

Lockstep needs the three cores to hold identical microarchitectural state, so
the outvoted core cannot be patched alone. All three cores are halted at the
main core's last retired instruction, invalidate their L1 data caches and get
the same restore. The restored state is the majority's own, so in the normal
case no retired instruction is executed again and the majority loses no
work.

A resynchronization starts in S = T+3 of the vote that outvoted a trailing
core. From S on, the fabric port behaves as after a recoverable mismatch: no
new core request goes out (the vote already blocked them from T+2), unsent
core requests are dropped at the halt, and responses to requests issued
before the halt are dropped, except that device, atomic and exclusive results
are still logged. A device read, atomic or exclusive store that was compared
but not sent is issued again after the resume and goes out once.

Retirement ready falls in S+1, so the main core's last retired record is on
its port in S at the latest. In main cycle S+1 an unmarked close, the
resynchronization close, is made after that record when both of these hold:

- at least one record has retired on the main port since the newest close;
- the newest record on the main port does not carry the continued flag.

It counts in S+2, its T is S+4 and its compare counts in S+6 (S+D with
D = 6). The close takes a checkpoint like every close. The held-read, idle
and stall closes are not made from main cycle S-1 until the resume, as for a
rollback, so the resynchronization close is the only unmarked close of the
sequence.
Every interval closed before it is compared by S+5, because the last marked
close counts in S+1 at the latest.

When no record has retired since the newest close, no close is made. The
newest close already lies after the last retired record, and its compare
falls by S+5.

The votes continue while the halt spreads, with the outvoted core masked (see
below). A match moves the target and releases stores as usual. A pending
interval on which only the masked core differs is a match, because the two
voting cores agree. If every
interval matches, the target ends at the main core's last retired record and
nothing lies after it. The fixed schedule then restores the target to all
three cores:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - cycle
     - event
   * - T+2
     - a trailing core outvoted, classified. New core requests blocked
   * - S = T+3
     - resynchronization start, fault outputs changed, the core masked
   * - S+1
     - ``main_halt`` high, ``main_ret_ready`` low. The resynchronization close
       is made in this main cycle. ``CNT_RESYNC`` and the record change
   * - S+3, S+4
     - ``chk_halt`` and ``third_halt`` high
   * - S+5
     - last compare of an interval closed before the resynchronization close
   * - S+6
     - compare of the resynchronization close
   * - E
     - the halt wait ends, with the rule of the after-effect window under
       Classification. Every core's halt acknowledge is awaited, the masked
       core's too, each within ``RDD_HALT_ACK_MAX`` cycles of halt at its
       port
   * - F
     - the later of S+6 and E
   * - F+3
     - ``main_dc_inv`` (``chk_dc_inv`` in F+5, ``third_dc_inv`` in F+6)
   * - F+7 to F+54
     - restore writes at the main port, pair p in F+7+p, as in a rollback
   * - F+56
     - ``main_resume`` with the restored PC, halt falls. Every core's
       ``restore_ack`` is awaited within ``RDD_RESTORE_ACK_MAX`` cycles

The resynchronization length is the number of cycles from S to the main
core's ``resume`` at its port, less the cycles by which E comes after S+6. It
is 62 cycles for every resynchronization in the full build (18 in the
reduced triple build), against a limit of 80. When the cores were already
halted, for example by a requested self-test, E is S+1 and ``main_resume`` is
exactly in S+62.

The replay log rewinds at the resume as after a rollback. A logged result
whose instruction has not retired is replayed when the cores issue its
request again, and the interrupt lines are held low until the pointer
reaches the tail. ``resume_excl`` follows the rollback rule.

The masked core
~~~~~~~~~~~~~~~

From S up to and including the cycle in which ``main_resume`` is high, the
outvoted core is masked. The cycles meant are those in which a vote is
reported (T+2 of an output vote, the compare cycle of a signature), so a
difference of the outvoted core reported in S is masked, and one reported in
the cycle after ``main_resume`` is not. Its outputs and its signatures take no
part in any vote, none of its differences is counted or recorded, and its
records reach no unit except its own accumulator. Its port group keeps its stagger: it
sees the bundle three (or two) cycles after the main core, including halt,
``dc_inv``, the restore writes and resume, and its handshakes are made
against its delayed readies as before. A masked core that misses a halt or
restore acknowledge deadline makes the pair uncorrectable, like any core.
From the cycle after ``main_resume`` all three cores vote again.

While a core is masked, the two other cores are compared as a pair. Every
difference between them has no majority. ``CORES`` shows the masked core.

Outcomes during a resynchronization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sequence keeps the resynchronization's schedule in every case below, so
its length is always 62 cycles by the rule above. Only the restored target
and the counting change.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - case
     - outcome
   * - the newest record on the main port carries the continued flag in S+1
       (the main core stopped between the records of one instruction)
     - no close is made, and the sequence becomes a rollback to the target as
       it stands after the compares up to S+5. ``CNT_ROLLBACK`` changes in
       S+4. No other record is written, the escalation count is not raised
       again, and the repeated-target rule does not apply
   * - the first difference between the two voting cores, in an output
       vote reported from S to E or in a signature compare from S to S+6
     - classified as a recoverable mismatch, and the sequence becomes a
       rollback. A signature compare counts here whatever the halt
       acknowledges, because its interval retired before the halt
   * - a later difference between the voting cores up to E
     - after-effect
   * - an output difference reported after E, until the last restore
       acknowledge after the resume
     - uncorrectable
   * - a second outvote during the sequence
     - cannot happen as an outvote, because only two cores vote. It is one
       of the three cases above

The first difference between the voting cores is classified as a new
recoverable mismatch in its T+2: a record with class 1 and core 3, ``FAULT``
bit 0, and ``CNT_MISMATCH`` and ``CNT_ROLLBACK`` two cycles later. This holds
also when the continued flag has already made the sequence a rollback, which
then counts twice in ``CNT_ROLLBACK``. The escalation and repeated-target rules
apply to it as to any rollback, and either can make it uncorrectable. From
that cycle no further compare is applied, so the target stays where the
matches before it put it, and every pending interval and the open interval
after the target are discarded. Later differences up to E are
after-effects, and after E they are uncorrectable.

For example, the checker is outvoted on an output in T, so S is T+3. The
third core's signature of the pending interval k, compared in S+2, differs
from the main core's. The masked checker takes no part, so interval k has no
majority, the target stays at the interval before k, and the restore in F+7
onward writes that target to all three cores. ``CNT_RESYNC`` and
``CNT_ROLLBACK`` both count one.

Self-test of the triple build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Self-test starts and halts as in the dual build, with all three cores held
in halt and every halt acknowledge and pending interval awaited. It forces a
difference into each core's copy of each compare group and into each core's
accumulator, one at a time, and checks that the vote names the right core in
exactly the expected cycle. A difference in core c's copy of group g must
give, in its cycle, a vote in which group g alone differs, with the main core
outvoted for c = 0 and core c outvoted for c = 1 or 2, and no other vote event
while that step runs. A flipped test record in core c's accumulator must give
a signature compare with the same outcome for c.

A step that is detected and named sets its bit: the checker's steps in
``ST_RESULT`` as in the dual build, the main core's and the third core's in
``ST_VOTE``. Any missing bit is a self-test miss, a latent fault with source
11, and ``STATUS`` bit 10 stays low. Self-test votes are never classified
and never reach the fault outputs. A requested self-test never runs during a
rollback or resynchronization, so no core is masked while it runs.

A requested self-test starts in cycle L by the rule of the dual build, with
the third core's ``halt_ack`` among those awaited. A vote event reported up to
and including L is classified as usual, and the self-test starts after the
recovery that the event causes, so a resynchronization that it starts has its
S in L+1. From L+1 until two cycles before the self-test's resume pulse, vote
events are not classified. In the triple build the boot self-test starts one
cycle later than in the dual build, because the compare registers fill from
the held main copy for three cycles after reset release.

Registers of the triple build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The triple build maps three more registers, ``CNT_RESYNC`` (0x06C),
``CORES`` (0x070) and ``ST_VOTE`` (0x074), given in the register table. In
the dual build these offsets are undefined addresses, so any access returns
``PSLVERR``, as in the release. All three are read-only, so a write returns
``PSLVERR`` in the triple build.

``CORES`` bits [10:8] show the mask as it stands in the read's setup cycle.
The mask stands from S up to and including the cycle in which
``main_resume`` is high (The masked core, above). For example, a read whose setup phase is in S+10 of
a resynchronization of the third core returns 0x503.

The other registers keep their fields. ``ST_RESULT`` reports the checker's
copy of each group in bits [6:0] and the checker's accumulator in bit 8, as
in the dual build. ``STATUS`` bit 1 is high during a resynchronization as
during a rollback, and bit 10 is set only when every defined bit of
``ST_RESULT`` and ``ST_VOTE`` is set. ``INFO`` bits [25:24] name the core of
a vote event, as given under Records and counters.

Testbench access
----------------

Testbenches plant pool errors by writing the simulation model of bank ``b``'s
data macro, ``u_cps.u_pool.g_bank[b].u_bank.u_ram.g_macro.g_row[0].g_col[0].u_macro.mem[row]``
below ``rdd_top``, where slot ``{b, row}`` is held. The check bits stay in
flops in ``u_bank``. Errors must be planted only while retirement is halted
and the write holding registers are empty, for example after both halt
acknowledges of a rollback.
