Cross-lane unit
===============

The cross-lane unit (``kok_xlu``) sits on the operand network between the bank
reads of every lane and the function units. It executes the micro-ops of the
cross-lane queue (permutations, reductions, mask prefix and population ops,
and ``vmv.x.s``) in four engines, sends the v0 bits of a masked integer
micro-op to every lane, and packs the mask results of compares and
carry-outs.

Operand network stream
----------------------

The cross-lane queue is in order. Its head is selected when every register it
reads is ready, its whole source group included, and its engine is idle. The
issue unit then reads the head's registers one beat per cycle on the lanes'
``READ_NET`` port, in the order the engine takes them (see the stream contract
below). Each beat reserves one read slot at ``OFF_NET_READ`` of the bank slot
table before the multiply and arithmetic picks of the same cycle, so a beat
either goes in the cycle it is offered or waits for a free read port of its
bank. The engine receives the micro-op with the read of its first beat and
every beat from a register, two cycles after the read.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - S
     - head selected, its register list loaded
   * - T (from S+1)
     - beat reserves its read slot, one per cycle, in stream order
   * - T+1
     - micro-op delivered to its engine with the first beat
   * - T+2
     - bank read in every lane (``net_cmd``)
   * - T+4
     - beat registered and taken by the engine

The register list has fixed slots, and each engine uses some of them:
v0, the two index registers, vs2, the running register (beat 0 only), the old
destination, and the eight registers of the source group. ``vmv.x.s`` reads
beat 0 of vs2 only. The next head is selected only after the last beat of the previous one has been
reserved.

The engines merge into the old destination, also where ``vl`` covers the
whole register (for example the elements below a ``vslideup`` offset). The
sequencer leaves ``old_valid`` clear in that case, so the issue unit sets it
for the queue's copy of every micro-op whose engine reads the old
destination. The queue then waits for that register, and rename keeps it
until the micro-op has read it.

A beat that has waited four cycles for its read slot, and likewise a result
write that has waited four cycles for its write slots, holds the multiply and
arithmetic picks off until the table has drained, unless one of them is
starving already. Picks reserve at most seven cycles ahead, so the wait is
bounded.

Result writes
-------------

Every engine that writes a register returns it as two full beats. One result
at a time asks the issue unit for write slots (``xlu_wr_request`` with the
destination). The issue unit checks the request against the write ports of
the beat 0 bank at ``OFF_NET_WRITE`` and of the beat 1 bank one cycle later,
and when both are free it reserves them before the picks of the same cycle.
The grant reaches this unit from a register one cycle after the check, and
the request is dropped then. The lanes write the two beats on their own
write requester (``WRITE_NET``) two and three cycles after the check, and the
engine lets each beat go as it is written. The next result is posted only
after the last beat, so the late grant costs no cycle.

We reserve a slot of the existing bank write port rather than adding a bank
port, because the banks are 2R1W macros and the slot table already keeps
every write port free of arbitration. Posting the write like the divider at
the far end of the table would add seven cycles to every link of a reduction
chain, while a request that is decided ahead of the picks can take the
nearest free slot.

.. list-table::
   :header-rows: 1

   * - Cycle after the check
     - Event
   * - 1
     - grant seen here, destination ready, so a consumer selected in cycle 2
       reads it in cycle 4 or later
   * - 2, 3
     - beat 0 and beat 1 written in every lane
   * - 3
     - ``written`` set at the end of the cycle

Each engine finishes its micro-ops in order. The unit keeps a two-entry
record queue per engine with the destination, whether the micro-op writes a
register, and whether a squash dropped its scalar. The destinations of the
records are reported in ``xlu_busy``, which the issue unit adds to
``issue_busy``, so rename never frees a destination before its write.
``xlu_busy`` leaves a register loaded from the next state of the records, so
it equals the decode of the records in every cycle.

Squash
------

A squash does not flush the engines. An engine can hold the result of a
committed micro-op while it captures a squashed one, so dropping its state
would lose the committed result. Every micro-op already selected therefore
runs to its end. The stream finishes its beats, and a squashed result is
written to its own destination, which no live mapping uses and which
``xlu_busy`` keeps out of the free list until then. Scalar results
(``vmv.x.s``, ``vcpop.m``, ``vfirst.m``) commit only after they execute, so a
scalar micro-op in flight at a squash is always squashed. Its record is
marked and its result is not reported. Queued micro-ops that were not
selected are dropped by the queue as before. The engines' ``flush`` input is
tied off in the unit and remains for the engine testbench.

Scalar results
--------------

``vmv.x.s`` reads beat 0 of vs2, which holds element 0 in lane 0 at every SEW.
The move engine sign-extends the element from SEW to 64 bits. ``vcpop.m`` and
``vfirst.m`` report from the mask engine. Both go out on ``xlu_done`` from a
register, the mask engine first because its result has no ready, and a
waiting move result goes in the next cycle. The reorder buffer stores the
scalar with its entry, so a stalled response port never loses it.

Mask fragment
-------------

The mask bits of one micro-op are bits ``elem_base`` onwards of v0, at most
VLENB of them, and they always lie in one lane's 128-bit slice of v0. When a
masked micro-op is selected, every lane reads both beats of v0 in the next
cycle. The unit then picks the slice of lane ``elem_base``/128 and shifts it by
``elem_base`` mod 128 in steps of VLENB/8 bits (the element count of one
register at SEW 64), and registers the result. The lanes see it in the cycle
their first beat is in X.

.. list-table::
   :header-rows: 1

   * - Cycle after select
     - Event
   * - 1
     - v0 read in every lane
   * - 2
     - slice picked and shifted, fragment registered
   * - 3
     - fragment used by beat 0 in X, kept by the lane for beat 1

The read costs masked micro-ops one cycle compared with unmasked ones.

Mask result packing
-------------------

A compare (``vms*``) or carry-out (``vmadc``, ``vmsbc``) micro-op runs in the
ALU pipe of every lane and produces one flag per element. Its elements are
bits ``elem_base`` onwards of the destination, at most VLENB of them, so they
always lie in one lane's slice of the destination. Each lane registers, after
X, the flag of every element of the beat and whether the element is active.
Lane l, beat b holds elements (16l + 8b)/SEW onwards of the micro-op, and the
unit places each lane's flags at that position of a VLENB-bit fragment. It
collects beat 0 in one cycle, adds beat 1 in the next and registers the
fragment, which every lane receives in its P2 stage.

.. list-table::
   :header-rows: 1

   * - Cycle after the first read (R0)
     - Event
   * - 1, 2
     - beat 0 and beat 1 in X, flags registered in every lane
   * - 2
     - beat 0 flags placed
   * - 3
     - beat 1 flags placed, fragment registered
   * - 3, 4
     - old vd beats read (P1)
   * - 4, 5
     - destination beats written (P2), the fragment's active bits replacing
       the destination bits from ``elem_base`` on

With LMUL above 1 each micro-op reads the previous micro-op's destination as
old vd, so the mask destination is built as a renamed chain.

The spread stage (``kok_xlu_spread``) sits on the same network and is
described with the lane datapath (Lane, Widening, narrowing and extension).
It feeds the narrow sources of the extensions, the widening adds and
subtracts and the widening multiplies to the two integer pipes and the
multiply pipe, with one pair of operand registers per pipe. The same module
holds the fixed route of the narrowing pack (Lane, Narrowing pack).

Permutation, reduction and mask engines
---------------------------------------

Three engines carry the cross-lane work that needs more than the operand
network: ``kok_xlu_perm`` (``vrgather.vv/.vx/.vi``, ``vrgatherei16``,
``vslideup`` and ``vslidedown`` in ``.vx`` and ``.vi`` form, ``vslide1up``,
``vslide1down`` and ``vcompress``), ``kok_xlu_reduce`` (every single-width
integer reduction and ``vwredsum(u)``) and ``kok_xlu_maskops`` (``vcpop.m``,
``vfirst.m``, ``vmsbf``, ``vmsif``, ``vmsof`` and ``viota``). They are leaf
modules with their own testbench, instantiated by ``kok_xlu``. ``vid`` stays
with the ALU pipe.

Each engine takes one micro-op at a time. It receives the registers the
micro-op reads as a stream of DLEN-bit beats from the operand network, in a
fixed order, and returns its destination as two full beats in which every
byte it does not update already holds the old destination. The write can
therefore be posted as a plain two-beat register write with all byte enables
set. The result buffer is separate from the capture registers, so the next
micro-op is accepted while the previous result is still waiting for its
write slot.

Stream contract
~~~~~~~~~~~~~~~

Every channel is valid/ready. A ready never depends on the valid of the same
channel, and a valid, once raised, stays up with its data stable until taken.
While ``rst`` is high no engine raises a ready, ``out_valid`` or
``done_valid``, and a command offered in the first cycle after reset is taken
at once.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``cmd_valid``, ``cmd_ready``, ``cmd_uop``
     - in, out, in
     - Micro-op (``uop_t``). Ready only while the engine is idle.
   * - ``cmd_rob_idx``
     - in
     - Reorder entry of a ``vcpop.m`` or ``vfirst.m`` (mask engine only)
   * - ``in_valid``, ``in_ready``, ``in_data``
     - in, out, in
     - Operand beats, from the cycle after the command is taken. Lane l
       drives bits 64l to 64l+63 with its own 64-bit beat, so beat b of a
       register carries its bytes 16l+8b to 16l+8b+7.
   * - ``out_valid``, ``out_ready``, ``out_beat``, ``out_data``
     - out, in, out, out
     - Destination beat 0, then beat 1, in the same lane layout
   * - ``done_valid``, ``done_rob_idx``, ``done_scalar``
     - out
     - One-cycle scalar result of ``vcpop.m`` and ``vfirst.m``, with no ready,
       as on ``xlu_done``
   * - ``flush``
     - in
     - Drops the micro-op in progress and any unsent result

The network must send exactly the beats listed below, in this order, and
nothing else. Each register is sent as beat 0 then beat 1. ``in_ready``
stays high from the cycle after the command is taken until the last beat is
taken, so the network can send one beat per cycle at a fixed rate, with
bubbles where it has to. The bound
checkers assert the count and that no beat is offered while ``in_ready`` is
low.

.. list-table::
   :header-rows: 1

   * - Engine
     - Beats in order
     - Count
   * - permutation
     - v0 (masked, not ``vcompress``), index registers, old destination,
       source group registers 0 to ``group_count``-1
     - 2 + 2·``group_count``, plus 2 for v0 and 2 or 4 for the index
   * - reduction
     - v0 (masked), source register, beat 0 of the running register, old
       destination
     - 5, or 7 when masked
   * - mask
     - v0 (masked), vs2, old destination (not for ``vcpop.m`` and
       ``vfirst.m``)
     - 2 to 6

The index registers are vs1 of ``vrgather.vv`` (the register aligned with
the destination) and the mask register vs1 of ``vcompress``. For
``vrgatherei16`` they are the index registers that hold the indices of the
destination's elements: at SEW 8 with LMUL 1 or more that is two registers
(2d and 2d+1 for destination register d), and otherwise one, register
2·``elem_base``/VLENB, of which the engine uses the half or quarter that
``elem_base`` selects. ``.vx`` and ``.vi`` forms send no index. The running
register of a reduction is vs1 for the first micro-op and the previous
micro-op's destination for the others. Only the last micro-op of a chain
needs the real old destination, because the others pass it through into a
chain register that only the next micro-op reads.

.. list-table::
   :header-rows: 1

   * - Engine
     - ``uop_t`` fields read
   * - permutation
     - ``op``, ``sew``, ``lmul`` (for VLMAX), ``vl``, ``vstart``,
       ``elem_base``, ``use_scalar``, ``scalar`` (index, slide amount or
       slide-in value), ``mask_valid``, ``group_count``
   * - reduction
     - ``op``, ``sew``, ``vl``, ``elem_base``, ``mask_valid``
   * - mask
     - ``op``, ``sew`` (``viota`` only), ``vl``, ``elem_base`` (``viota``
       only), ``mask_valid``

A micro-op whose beats stop must be removed with ``flush``, because the
engine would otherwise wait for them. ``kok_xlu`` never stops a stream, so it
never flushes.

One checker, ``kok_xlu_stream_check``, is bound to every valid/ready channel
of the three engines (command, operand beats and result) and asserts the
handshake:

* no ready (command, beats) or valid (result) during reset
* a transfer waiting for ready stays valid with its payload unchanged
* no operand beat is offered while ``in_ready`` is low

The engine checkers (``kok_xlu_perm_check``, ``kok_xlu_reduce_check``,
``kok_xlu_maskops_check``) assert what differs between engines:

* the beats taken for a micro-op equal the count in the table above,
  recomputed from the command
* beat 1 of the result follows beat 0
* every result belongs to an accepted micro-op, at most two micro-ops are
  between command and last result beat, and a scalar is reported only for an
  accepted ``vcpop.m`` or ``vfirst.m``, once, and never during reset
* the op belongs to the engine, ``group_count`` is 1 to 8, and widening sums
  never arrive at SEW 64

``kok_xlu_check`` asserts that the unit never offers a command or a beat that
its engine cannot take, that every lane write follows its grant by one cycle
and carries exactly one engine's result, and that no scalar is reported
during a squash.

Permutation engine
~~~~~~~~~~~~~~~~~~

Gathers and slides share one datapath. For every destination element the
engine first works out a plan: take old (masked off, below ``vstart``, at or
above vl, or below the offset of ``vslideup``), take zero (index or
``i + OFFSET`` at or past VLMAX), take the scalar (element 0 of
``vslide1up``, element vl-1 of ``vslide1down``), or take source element x.
The plan is computed for all four SEWs and then spread to bytes, so each
destination byte knows the source beat number (register k, beat b) and the
byte position inside that beat that it needs. As each source beat streams
past, every byte whose beat number matches captures its byte from the beat.
No per-element crossbar over the whole group is built, and a gather over an
LMUL 8 group takes 16 beats per destination register. Offsets and indices
wider than the element count are compared in full, so an amount of 2^63
still counts as past VLMAX.

The plan has two register stages. They are fed by the v0 and index
captures, which settle one cycle after their last beat, and the two
old-destination beats between index and source beats cover both stages, so
the first source beat never waits.

``vcompress`` works on whole source registers. When both beats of register
k have arrived, the active bytes are those of elements k·n onwards whose vs1
bit is set and whose index is below vl (n elements per register). A
log-depth prefix count gives each byte the number of inactive bytes below
it. A shift network then moves each byte down by that count, one bit per
stage starting from the least significant. Two bytes never meet in this
order, because the difference in their counts is smaller than their
distance. The packed bytes are rotated behind the elements of earlier source
registers and kept where they fall inside the destination register. Bytes
that no element reaches keep the old destination, which is the tail policy
of this design.

Reduction engine
~~~~~~~~~~~~~~~~

One micro-op folds one source register into the running value. Each source
beat has its inactive elements (masked off or at or above vl) replaced by the
identity of the operation, and for the widening sums its elements are
extended to 2·SEW, which fills two words per lane. A tree then combines
words with one 64-bit SIMD operation per level and stage, then folds the
last word from 64 to 32 bits, and from 32 to 8 bits in one more stage. The
two beat results are combined, then combined with the running value in the
result stage, which also merges element 0 into the old destination. With vl
zero the old destination is returned unchanged. Sums wrap at the element
width.

Mask engine
~~~~~~~~~~~

The mask engine captures v0 and vs2 as VLEN-bit vectors and runs three
stages. The first forms the active set bits (vs2 bits below vl, and in v0
when masked), the inclusive prefix OR for the set-before-first family, and
popcounts of 64-bit chunks. The second adds the chunks in a tree, encodes
the first set bit, and counts the set bits of the destination's window
below each element for ``viota``. The third writes the result. ``viota``
runs one micro-op per destination register, and each computes its own start
count from the bits below ``elem_base``, so no count is carried between
micro-ops. Inactive and tail elements keep the old destination. ``vfirst.m``
returns all ones when no active bit is set.

Cycles per micro-op
~~~~~~~~~~~~~~~~~~~

With beats at full rate and the output taken at once, an engine accepts its
next command this many cycles after the previous one. B is the beat count
from the stream table. Both builds send two beats per register, so only the
reduction tree depth differs.

.. list-table::
   :header-rows: 1

   * - Operation
     - Large
     - Small
   * - gather, slides
     - B + 3 (25 for a masked LMUL 8 ``vrgather.vv``)
     - B + 3
   * - ``vcompress``
     - B + 6
     - B + 6
   * - reductions
     - B + 7 (12, or 14 masked)
     - B + 5 (10, or 12 masked)
   * - mask operations
     - B + 6
     - B + 6

The two result beats go out in the cycle the next command can be taken and
in the one after, so a gather over an LMUL 8 group with a mask takes 27
cycles from its command to its last result beat. A reduction chain of LMUL registers pays this once per register plus the
write and wakeup of each running register, because its micro-ops depend on
each other.

Engine testbench
~~~~~~~~~~~~~~~~

``dv/unit/xlu`` (``make unit-xlu``) lints the three engines on their own
with Verilator ``-Wall`` and slang, then drives all three through the stream
contract. Expected values come from a reference in the testbench written from
the RVV 1.0 element semantics on whole register groups, not from the engines.
It runs every operation at every SEW and every legal LMUL from 1/8 to 8, with
vl of 0, 1, VLMAX and a random value, random masks, and a nonzero ``vstart``
on one gather or slide in eight. Indices include VLMAX, VLMAX-1 and random
64-bit values. Slide amounts are 0, 1, VLMAX, just past VLMAX and above
2^63, compress selects none, all or half of the elements, reductions use
random and extreme values (all ones, the sign bit alone, the signed maximum)
so that sums wrap, and mask operations use densities of 0, 3, 50 and 100
percent. The whole set runs at full rate, and again for a random vl with
30 percent input bubbles and 40 percent output backpressure. In that second run half of the permutation and ``viota``
cases send their micro-ops back to back, so commands are taken while an
earlier result still waits, and the testbench counts how often that
happens. For each engine, a flush and a reset in the middle of its
beats are each followed by a checked micro-op, which after the reset is
offered in the first cycle. Each case counts as one test, and the bound
checkers are on throughout. The testbench also prints the longest time from
command to result of each operation at full rate.

.. list-table::
   :header-rows: 1

   * - Run (seed 1)
     - Large
     - Small
   * - ``make unit-xlu``
     - 2863 passed, 0 failed
     - 2863 passed, 0 failed

Limitations
~~~~~~~~~~~

* The sequencer still traps the instructions of these engines, because
  their classes stay switched off until the cross-lane top-level programs
  have passed on both builds. Only ``vmv.x.s`` runs at the top level through
  the stream today. The stream and write path are covered by ``unit-exec``
  for ``vmv.x.s`` only.
* Slides stream the whole source group, although at most two source
  registers can reach one destination register. A network that skips the
  others would cut an LMUL 8 slide from 19 to 7 beats.
* Each engine holds one micro-op at a time, and a reduction chain runs its
  micro-ops back to back through the register file.
* The engines have not been synthesized. The stage contents above follow the
  2.2 ns budget by estimate only. The compress prefix count and rotation and
  the mask engine's first stage (prefix OR and 64-bit popcounts) are the
  deepest and the first to check.
