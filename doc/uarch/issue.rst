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
     - none yet
     - in order
     - multiply and divide pipes (not built)
   * - cross-lane
     - 4
     - in order
     - operand network read for ``kok_xlu``
   * - memory
     - 8
     - in order
     - ``mem_uop``, no readiness wait

``issue_in.queue_ready`` is a queue's free-entry flag. It is low before
``ctrl.init_done`` and during ``ctrl.squash``, and it never looks at
``issue_in.valid``. The multiply queue
reports no space, because no multiply or divide pipe exists yet. The sequencer
traps those instructions today.

The arithmetic queue picks one micro-op per cycle with an age matrix. An entry
is a candidate when every source it reads (vs1 unless scalar, vs2, the second
vs2, old vd, v0) is ready, its bank slots fit the table, and the pipe that
takes its first read slot is allowed by its unit field (``UNIT_INT`` either,
``UNIT_ALU`` pipe 0, ``UNIT_FXP`` pipe 1). The slot needs of an entry are worked
out when it is written, so the select path only compares counts.

Younger micro-ops can keep taking the bank slots that the oldest ready one
needs. When the oldest entry has had its sources ready but could not go for
four cycles, only it may be picked until it leaves. The slot table then drains
within six cycles, so the oldest ready micro-op always leaves within a bound
(the arithmetic queue checker asserts 16 cycles).

The cross-lane head goes ahead of the arithmetic pick in the same cycle. It
reserves its read slot first and the arithmetic pick sees the table with that
read added.

Pipe phases
-----------

The ALU pipe (pipe 0) reads its first beat on even cycles and the fixed-point
pipe (pipe 1) on odd cycles. Each pipe handles one beat per cycle, so a
micro-op occupies its pipe for two cycles and consecutive micro-ops of one
instruction alternate between the pipes. An unmasked micro-op selected in
cycle S reads its first beat in S+1, in the pipe whose phase that is. A masked
micro-op reads v0 in S+1 and its first beat in S+2, so it goes to the other
pipe and claims that pipe's next read slot. Because the two pipes are always
one beat apart, their source reads fall in different banks and so do their
writes.

Bank schedule
-------------

Beat b of physical register p lives in bank 2(p mod 2)+b, row p/2, in every
lane. Every bank has two read ports and one write port. The table below gives
the cycle of each bank access relative to the select cycle S. Masked micro-ops
add one cycle to every entry except the v0 read.

.. list-table::
   :header-rows: 1

   * - Access
     - Beat 0
     - Beat 1
   * - v0 read (masked only, both beats)
     - S+1
     - S+1
   * - vs1, vs2 read
     - S+1
     - S+2
   * - old vd read
     - S+2
     - S+3
   * - vd write
     - S+3
     - S+4
   * - cross-lane vs2 read
     - S+1
     - not read

The slot table holds, for the current cycle and the next five, the number of
read ports used in each bank and whether its write port is taken. A pick adds
its needs and the table shifts by one each cycle. No micro-op needs more than
two reads of one bank in one cycle, so every micro-op fits an empty table and
the queue cannot deadlock on slots. A micro-op that does not fit waits and
tries again the next cycle.

Readiness and wakeup
--------------------

``preg_ready[p]`` is cleared when a micro-op that writes p is accepted and is
set again by the writer:

* An integer pipe micro-op wakes its destination at the end of R0+2, where R0
  is its first read cycle. A consumer selected in R0+3 reads its first operand
  (or v0) in R0+4, after the last write in R0+3.
* A load sets readiness at the end of the cycle in which ``vrf.done_valid``
  names the register.

``mem_uop.written[p]`` is the true completion flag that the load-store unit
reads before it reads a register. It is cleared with readiness, set at the end
of R0+3 for pipe writers, and set one cycle after ``vrf.done_valid`` for loads,
because the load's last write may land in the bank in the cycle after done.
Both vectors are all ones after reset, when every register holds zero.

``preg.issue_busy`` is the OR of every register named by a queued micro-op, by
a masked micro-op waiting for its first read, by a pending cross-lane read, and
by every micro-op in the pipes up to and including its last write cycle. It is
built from registers only.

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
     - ``init_done`` and fewer than two reads reserved in the bank this cycle
     - bank read in the accepting cycle, ``rd_data`` two cycles after
   * - write
     - ``init_done`` and the bank write port free next cycle
     - registered in each lane, written in the next cycle
   * - done
     - always sampled
     - readiness at the end of the cycle, ``written`` one cycle later

Port reads take slots left after the pipes have reserved theirs, which is
always possible because a pick never reserves the current cycle. Port writes
never meet a pipe write, because pipes reserve writes at least three cycles
ahead.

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
* no port accepts before ``ctrl.init_done``, zeroing ends within 32 cycles and
  a read in the first cycle after it returns zero
* every mapped register after each phase, and that ``issue_busy`` clears and
  ``written`` is set for every mapped register once the cluster is idle

The random instructions use every SEW, LMUL from 1/8 to 8, vl from zero to
VLMAX, a nonzero vstart on one in eight, masks, scalar and immediate forms, and
v0 written just before masked micro-ops read it. Each run has four parts, each
counted as one test: the chaining pair from reset, random traffic at full rate,
random traffic with backpressure and squashes, and a reset in the middle of
traffic followed by more traffic. The assertions of the bound checkers are on
in every run.

.. list-table::
   :header-rows: 1

   * - Figure (``make unit-exec``)
     - Large
     - Small
     - Target
   * - cycles from the first accept to the last write of two dependent
       LMUL=8, SEW=64 ``vadd.vv``
     - 21
     - 21
     - 26
   * - cycle of the second instruction's first read, and of the first
       instruction's last write
     - 11, 13
     - 11, 13
     - first before last

The count starts with the cycle the first micro-op is accepted, taken as cycle
1, and ends with the cycle lane 0 writes the last beat of the second
instruction. The top-level figure will add the sequencer and rename latency.

Limitations
-----------

* The multiply queue accepts nothing until the multiply and divide pipes exist.
* The cross-lane head waits only for vs2, which is all ``vmv.x.s`` reads.
* The write check of the slot table cannot fail with today's pipes, because
  the two integer pipes never write one bank in the same cycle and port writes
  check the table themselves. It matters once the multiply pipe writes at a
  different latency, and no test covers it until then.
* Timing has not been measured. Synthesis has not been run on these units.
* One arithmetic micro-op is selected per cycle. The two pipes take turns, so
  this is the pipes' full rate, but a masked micro-op costs the slot in which it
  reads v0.
* The select, the slot check and the command registers that drive every lane
  are one stage. The measured chaining figure leaves five cycles against the
  target, enough for a distribution stage if synthesis shows that the fan-out
  to eight lanes does not fit.
