Issue unit
==========

The issue unit (``kok_issue``) holds renamed micro-ops until their sources are
ready and bank slots are free, then starts them in the integer pipes or the
cross-lane unit, or hands them to the load-store unit. It owns register
readiness, the bank slot table that keeps every lane free of arbitration, the
register file port of the load-store unit and the zeroing after reset.

Queues
------

.. list-table::
   :header-rows: 1

   * - Queue
     - Entries
     - Order
     - Leaves to
   * - arithmetic
     - 8
     - oldest ready first
     - ALU or fixed-point pipe
   * - multiply
     - 8
     - in order
     - multiply-accumulate or divide pipe
   * - cross-lane
     - 4
     - in order
     - operand network read for ``kok_xlu``
   * - memory
     - 8
     - in order
     - ``mem_uop``, no readiness wait

The queues have no ready. Rename holds a credit for every free entry and
sends a micro-op only with a credit of its queue, and it sends nothing before
``ctrl.init_done``. ``issue_in.credit`` returns, per queue and from a
register, the number of entries that left the queue in the previous cycle:
a select or pop, and in a squash cycle every entry the squash drops. A
micro-op that arrives in the squash cycle is dropped without a credit,
because rename takes that credit back itself.

The arithmetic queue picks one micro-op per cycle with an age matrix. An entry
is a candidate when every source it reads (vs1 unless scalar, vs2, the second
vs2, old vd, v0) is ready, its bank slots fit the table, and the pipe that
takes its first read slot is allowed by its unit field (``UNIT_INT`` either,
``UNIT_ALU`` pipe 0, ``UNIT_FXP`` pipe 1). The slot needs of an entry are worked
out when it is written, so the select path only compares counts.

Younger micro-ops can keep taking the bank slots that the oldest ready one
needs. When the oldest entry has had its sources ready but could not go for
four cycles, only it may be picked until it leaves. The slot table then drains
within ten cycles, so the oldest ready micro-op always leaves within a bound
(the arithmetic queue checker asserts 24 cycles).

The cross-lane head waits until every register it reads is ready, including
each register of its source group (``pgroup``), because a gather, slide or
compress reads the whole group, and until its engine in ``kok_xlu`` is idle.
Once selected, its registers are read one beat per cycle. Each beat, and each
result write that the cross-lane unit asks for, reserves its slots ahead of
the multiply and arithmetic picks of the same cycle, which see the table with
them added. The cross-lane unit's own description gives the stream order and
the write timing.

The memory queue does not wait for readiness. The load-store unit checks
``mem_uop.written`` before it reads a source, an index register or a field
register. Every queued entry still reports all its registers, the source group
included, in ``preg.issue_busy``, so rename defers their release until the
micro-op has left the queue. From then on the load-store unit reports them.

Multiply and divide
-------------------

The multiply queue's head picks after the cross-lane head and ahead of the
arithmetic queue, once all its sources are ready. A ``UNIT_MUL`` head needs its
bank slots (multiplicands at S+2 and S+3, addend at S+3 and S+4, writes at S+6
and S+7, one cycle later when masked) and the two read cycles of the
multiply-accumulate pipe, which a small reservation vector tracks. A
``UNIT_DIV`` head needs the divider to be idle and only its read slots. One
divide runs at a time.

The divider's latency depends only on SEW (``DIV_CYCLES``), so the issue unit
counts down to the divide's last write instead of waiting for a signal from
the lanes. When the count shows that beat 0 will be written ten cycles later,
the unit posts that write at offset 10 of the slot table, beyond the reach of
every pick, and beat 1 follows in the next cycle. The lanes write both beats
on ``div_write``. Readiness is set two cycles before the last write, and
``written`` with it.

The queue holds the eight micro-ops of an LMUL=8 multiply. Rename is in
order, so a multiply that waits for load data in a shallower queue would hold
back the loads of the next strip behind it. With four entries the large
build's axpy kernel found the multiply queue full and the memory queue empty
in about a third of its cycles.

Only one micro-op may read v0, and one its narrow sources, per cycle (see
Pipe phases). A widening multiply takes its narrow sources through the
spread stage like the integer pipes and starts late in the same way, with
an early hold of its own for the two-cycle-late case.

Each of the two queues can take the bank slots that the other's oldest ready
micro-op needs. A queue whose oldest ready micro-op has been passed over for
four cycles holds the other off (the multiply head wins when both starve), and
the cross-lane head waits while either starves. Only cycles with select
enabled count. A cycle in which select is disabled (a squash, or the other
guard or a cross-lane stream holding the queue off) keeps the count, which
restarts only when the oldest micro-op leaves or is no longer ready.

Saturation reports
------------------

Micro-ops that can set vxsat (``vsadd``, ``vsaddu``, ``vssub``, ``vssubu``,
``vsmul`` and the narrowing clips) carry ``exec_commit`` and report on
``arith_done`` with the OR of the saturation flags of every lane, one cycle
after the flags come back (seven cycles after select for the integer pipes,
ten for the multiply pipe, one more when masked). Integer pipe reports take
the port first, and multiply reports wait in a two-entry queue. A squash drops
every report of a micro-op that has not reported yet, including one still in
the distribution or v0 hold registers.

Pipe phases
-----------

A selected micro-op spends one cycle in a distribution register before its
pipe command is loaded, so every command that reaches the lanes comes from a
flop, and the select, the slot check and the fan-out to eight lanes fall in
different cycles.

The ALU pipe (pipe 0) reads its first beat on even cycles and the fixed-point
pipe (pipe 1) on odd cycles. Each pipe handles one beat per cycle, so a
micro-op occupies its pipe for two cycles and consecutive micro-ops of one
instruction alternate between the pipes. An unmasked micro-op selected in
cycle S reads its first beat in S+2, in the pipe whose phase that is. A masked
micro-op reads v0 in S+2 and its first beat in S+3, so it goes to the other
pipe and claims that pipe's next read slot. A spread micro-op (an extension,
a widening add or subtract, or a narrowing ``.wv`` op) does the same with its
narrow sources. Because
the two pipes are always one beat apart, their source reads fall in
different banks and so do their writes.

A masked micro-op with two spread sources starts two cycles late (see Lane,
Spread stage). It passes through an early hold in S+2, where vs1 is read,
and the mask hold in S+3, where v0 and vs2 are read, and reads its first
beat in S+4 in the pipe of an unmasked pick. The queue is told, per start
delay, whether the first read it would take is already claimed. A pick one
cycle late in S claims the first read of S+3, and a pick two cycles late
claims that of S+4.

The v0 read and the narrow source reads are each one command per cycle,
shared by both queues. A pick claims them two cycles on (three for the v0
and vs2 reads of a two-cycle-late pick). The multiply head picks first and
reports its claims to the arithmetic queue in the same cycle, and the
claims three cycles on are registered so that the next cycle's picks of
both queues see them. The issue checker asserts that each command has at
most one requester per cycle.

Bank schedule
-------------

Beat b of physical register p lives in bank 2(p mod 2)+b, row p/2, in every
lane. Every bank has two read ports and one write port. The table below gives
the cycle of each bank access relative to the select cycle S. Masked and
spread micro-ops add one cycle to every entry except the v0 and narrow
source reads, and a masked micro-op with two spread sources adds two.

.. list-table::
   :header-rows: 1

   * - Access
     - Beat 0
     - Beat 1
   * - v0 read (masked only, both beats)
     - S+2 (S+3 two cycles late)
     - S+2 (S+3 two cycles late)
   * - narrow vs1, vs2 read (spread only, both beats)
     - S+2 (vs2 S+3 two cycles late)
     - S+2 (vs2 S+3 two cycles late)
   * - vs1, vs2 read
     - S+2
     - S+3
   * - old vd read
     - S+3
     - S+4
   * - vd write
     - S+4
     - S+5
   * - cross-lane stream beat, reserved in cycle T
     - T+2
     - T+2
   * - cross-lane result write, checked in cycle G
     - G+2
     - G+3
   * - old vd read of a compare, carry-out or narrowing op
     - S+5
     - S+6
   * - vd write of a compare, carry-out or narrowing op
     - S+6
     - S+7
   * - load-store port read or write, accepted in cycle A
     - A+1
     - A+1

The slot table holds, for the current cycle and the next ten, the number of
read ports used in each bank and whether its write port is taken. No pick
reserves offset 1, which belongs to the load-store port. A pick adds
its needs and the table shifts by one each cycle. No micro-op needs more than
two reads of one bank in one cycle, so every micro-op fits an empty table and
the queue cannot deadlock on slots. A micro-op that does not fit waits and
tries again the next cycle.

Readiness and wakeup
--------------------

``preg_ready[p]`` is cleared when a micro-op that writes p is accepted and is
set again by the writer:

* An integer pipe micro-op wakes its destination at the end of R0+1, where R0
  is its first read cycle. A consumer selected in R0+2 reads its first operand
  (or v0) in R0+4, after the last write in R0+3. A compare, carry-out or
  narrowing op writes two cycles later and wakes at the end of R0+3.
* A cross-lane result wakes its destination at the end of G+1, where G is
  the cycle its write request passes the slot check, and sets ``written`` at
  the end of G+3. The grant reaches the cross-lane unit from a register in
  G+1, so no request is checked in that cycle.
* ``vrf.done_valid`` is registered at the boundary. A load sets readiness one
  cycle after done, at the end of the cycle in which its last write lands.

``mem_uop.written[p]`` is the true completion flag that the load-store unit
reads before it reads a register. It is cleared with readiness, set at the end
of R0+3 for pipe writers, and set together with readiness for loads. An
allocation in the same cycle wins over a late set, because rename may hand out
a loaded register in the cycle after its done. Both vectors are all ones after
reset, when every register holds zero.

``preg.issue_busy`` is the OR of every register named by a queued micro-op
(source groups included), by a micro-op in the distribution register, by a
masked micro-op waiting for its first read, by the cross-lane micro-op being
streamed and its last reads, by every cross-lane destination not yet written
(``xlu_busy``), by
every micro-op in the pipes up to and including its last write cycle, and by
the registered load done. The OR is registered once more before it leaves,
so rename sees each bit one cycle late. A reader shows from two cycles after
it enters a queue, before any release of its registers can reach rename's
draining set (see Registered boundaries around rename).

Commit and squash
-----------------

Every queue entry keeps a committed flag, set when its ``rob_idx`` appears on
``ctrl.commit_valid`` and ``ctrl.commit_rob_idx`` (including in the cycle it
is accepted). On ``ctrl.squash`` entries without the flag are dropped, nothing
is selected and nothing is accepted. In the in-order queues the committed
entries are always the oldest ones, so the queue keeps its head and moves its
tail. Micro-ops already in a pipe finish their writes, and ``issue_busy`` keeps
their registers until they have. An ``exec_commit`` micro-op in a pipe loses
its report on squash, so no late ``arith_done`` names a reused reorder entry.

Load-store port
---------------

.. list-table::
   :header-rows: 1

   * - Transfer
     - Accepted when
     - Timing
   * - read
     - ``init_done`` and a read port of the bank free next cycle
     - registered in the issue unit, bank read in the next cycle, ``rd_data``
       two cycles after acceptance
   * - write
     - ``init_done`` and the bank write port free next cycle
     - registered in the issue unit, written in the next cycle
   * - done
     - always sampled
     - registered, readiness and ``written`` at the end of the next cycle

The request registers sit at the issue boundary, so neither the slot check nor
a lane's bank address depends on the load-store unit's logic in the same
cycle. ``rd_ready`` and ``wr_ready`` are per-bank flags registered from the
slot table, selected by the requested register's bank. This is possible
because no pick reserves offset 1. Ready therefore depends only on the
request offered in its own cycle, and the load-store unit may withdraw a
refused read in a squash cycle. ``rd_data`` is the bank output of every
lane through its registered bank and port select, with no further register, so
the read latency stays two cycles. Port writes never meet a pipe write,
because pipes reserve writes at least four cycles ahead.

Interface timing
----------------

No path crosses three units in one cycle. The signals that leave the
execution cluster are driven as follows.

.. list-table::
   :header-rows: 1

   * - Signal
     - Driven by
   * - lane commands (``kok_lane_if``), ``mem_uop``, ``arith_done``,
       ``xlu_done``, ``vrf.rd_data_valid``, ``mem_uop.written``
     - flops
   * - ``vrf.rd_data``
     - bank outputs through the lane's registered bank and port select
   * - ``issue_in.credit``, ``preg.issue_busy``, ``lanes.xlu_wr_grant``
     - flops
   * - ``vrf.rd_ready``, ``vrf.wr_ready``
     - registered per-bank flags, selected by the bank of the request

The port ready flags are an exception to the rule of one short level after a
flop. They are selected by the load-store unit's own request in the same
cycle, because a request to a busy bank must be refused in the cycle it is
made.

Reset
-----

After reset every bank writes one row of zeros per cycle, so the register file
is cleared in ``BANK_DEPTH`` cycles (32 on the large build and 24 on the
small one). ``ctrl.init_done`` rises in the following cycle. Until then no
queue reports space and the load-store port accepts nothing.

Cluster testbench
-----------------

The testbench in ``dv/unit/exec`` (``make unit-exec``) drives the issue unit,
every lane and the cross-lane unit the way rename, the reorder buffer and the
load-store unit would. It renames its own instructions, keeps every physical
register in an element-wise model, commits in order with random delay, squashes
at random, plays loads and stores on the register file port with random
strobes and backpressure, and reads mapped registers at random. Expected values
come from its own model, never from the design. It checks:

* every beat an integer pipe writes, against the model, as it is written
* every port read, for its data and for arriving exactly two cycles after
  acceptance
* every ``vmv.x.s`` result, and that no result is reported for a squashed
  micro-op or a micro-op selected after a squash starts
* that a cross-lane read starts only after vs2 and every register of the
  micro-op's source group have been written, from the testbench's own record
  of pending writes
* every saturation report, its ``vxsat`` against the model, and that only the
  micro-ops that commit after they execute report
* no port accepts before ``ctrl.init_done``, zeroing ends within 32 cycles and
  a read in the first cycle after it returns zero
* every mapped register after each phase, and that ``issue_busy`` clears and
  ``written`` is set for every mapped register once the cluster is idle

The random instructions use every SEW, LMUL from 1/8 to 8, vl from zero to
VLMAX, a nonzero vstart on one in eight, masks, scalar and immediate forms, and
v0 written just before masked micro-ops read it. One in three memory micro-ops
and one in two cross-lane micro-ops carries a source group of one to eight
registers, which the load-store side holds until the micro-op is done. The random mix also holds the
fixed-point ops with every ``vxrm``, the multiply and multiply-add ops,
divides (with zero divisors), ``vadc``, ``vsbc``, ``vid``, ``vmv.s.x``, the
mask logical ops, compares and carry-outs at every LMUL as renamed mask
chains, and the narrowing shifts and clips at every legal SEW and LMUL as
pairs of micro-ops with a chain register, a quarter of them with the
destination at the bottom of the wide source group. Every write of the multiply and divide pipes and of mask results is
checked as it is written. Each run has eight parts, each counted as one test: the chaining
pair from reset, a phase that keeps every pipe busy (below), masked widening
ops in one bank parity, the oldest micro-op across squashes (below), a read
withdrawn by a squash, random traffic at full rate, random traffic with
backpressure and squashes, and a reset in the middle of traffic followed by
more traffic.

In every part the testbench counts, from the queue's oldest and candidate
flags, the cycles with select enabled in which the oldest ready arithmetic
micro-op was passed over, and fails if a younger one is picked after four.
It likewise fails if an arithmetic or cross-lane pick goes ahead of a
multiply head that has waited four such cycles. The oldest-across-squashes
part queues a ``vadd.vv`` in even registers behind ALU and fixed-point
``vadd.vv`` with a partial vl, whose old vd reads take the bank reads it
needs. It commits every micro-op in the cycle after it is accepted and
squashes every six cycles, so the queued micro-ops outlive the squashes. It
runs once for each squash phase and fails if the oldest ready micro-op waits
more than 24 cycles. The withdrawn-read part squashes in a cycle in which the
port refuses a read and offers another register's read in the next cycle.

The every-pipe phase interleaves single-register ``vadd`` (ALU), ``vmacc``
and ``vsadd`` with loads and stores on other registers, while the load-store
side reads mapped registers during load write-back. It counts the cycles in
which the ALU, fixed-point and multiply pipes, a port write and a port read are
all active, and fails if there are none. The assertions of the bound checkers are on
in every run.

.. list-table::
   :header-rows: 1

   * - Figure (``make unit-exec``)
     - Large
     - Small
     - Target
   * - cycles from the first accept to the last write of two dependent
       LMUL=8, SEW=64 ``vadd.vv``
     - 22
     - 22
     - 26
   * - cycle of the second instruction's first read, and of the first
       instruction's last write
     - 12, 14
     - 12, 14
     - first before last

The count starts with the cycle the first micro-op is accepted, taken as cycle
1, and ends with the cycle lane 0 writes the last beat of the second
instruction. The top-level figure will add the sequencer and rename latency.

Limitations
-----------

* The cross-lane head, the multiply head and the arithmetic pick check the
  slot table in series in one cycle. Synthesis has not been run on this
  arrangement.
* Timing has not been measured. Synthesis has not been run on these units.
* One arithmetic micro-op is selected per cycle. The two pipes take turns, so
  this is the pipes' full rate, but a masked micro-op costs the slot in which it
  reads v0.
