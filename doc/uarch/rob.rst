Reorder buffer
==============

``kok_rob`` holds 32 micro-ops in program order. It takes one micro-op per cycle
from rename's output register, commits up to two per cycle from the head, sends
one response per instruction to the core, and runs the trap sequence. Entry
state and the fault record are flops. Scalar results sit in a 32-word
``kok_ram_1r1w``.

The buffer has no ready toward rename. Rename holds a credit per free entry and
the buffer returns, on ``rob_alloc.credit`` from a register, the number of
entries it freed in the previous cycle: the micro-ops it committed, or in the
squash cycle every entry it held. A micro-op offered in the squash cycle is
dropped.

Entries
-------

Head and tail are 6-bit sequence numbers, the entry index with a wrap bit. Each
entry keeps the sequence number of the first micro-op of its instruction, which
identifies the instruction without ambiguity even after the first entry has
committed and its index has been reused.

.. list-table::
   :header-rows: 1

   * - Field
     - Use
   * - ``done``
     - committable
   * - ``first``, ``last``, ``first_seq``
     - instruction boundaries
   * - ``mem``
     - counted in ``ctrl.commit_mem``, frees a checkpoint when last
   * - ``illegal``, ``scalar``
     - response kind
   * - ``vxsat``
     - reported by ``arith_done``
   * - ``release_valid``, ``prelease``, ``ckpt``
     - commit slot to rename

Completion
----------

.. list-table::
   :header-rows: 1

   * - Micro-op
     - Committable
   * - arithmetic, cross-lane, trap carrier
     - at allocation
   * - ``exec_commit``
     - when ``arith_done`` or ``xlu_done`` names its index
   * - memory
     - when ``mem_done`` covers it (entries ``rob_idx - count + 1`` to ``rob_idx``)

Completion reports are ignored in the squash cycle, because they can only name
squashed entries.

Commit
------

Slot 0 is the head and slot 1 the entry after it. A slot commits when its entry
is present and committable, the earlier slot commits, and its instruction is
complete in the buffer (the youngest instruction is open until its last micro-op
is allocated). Slot 1 also must not end a second instruction in the same cycle,
carry a scalar result, or be an illegal-instruction carrier. An entry that ends
an instruction commits only when the response queue has room, so a full queue
holds commit back.

``ctrl.commit_valid`` and ``ctrl.commit_rob_idx`` broadcast the committed
indices, ``ctrl.commit_mem`` counts the memory micro-ops among them, and
``commit.slot`` carries the register release and checkpoint free to rename.

Responses
---------

Responses go through a two-entry queue, one push per cycle, in program order.
The queue head drives the response port and is held until ``resp_ready``.

.. list-table::
   :header-rows: 1

   * - Instruction
     - ``resp_kind``
     - Payload
   * - ordinary
     - ``RESP_DONE``
     - none
   * - scalar result
     - ``RESP_SCALAR``
     - ``resp_data`` from ``xlu_done``
   * - fault-only-first trimmed
     - ``RESP_VL``
     - ``resp_data`` = ``mem_done.vstart``
   * - illegal instruction
     - ``RESP_TRAP``
     - cause 2, ``vstart`` as dispatched, ``tval`` = instruction bits
   * - memory fault
     - ``RESP_TRAP``
     - cause, ``vstart`` and ``tval`` from ``mem_done``

``resp_vxsat`` is the OR of ``vxsat`` over the instruction's micro-ops. A
fault-only-first load that was not trimmed responds with ``RESP_DONE``.

The scalar RAM is read in each cycle at the head that the current commits will
leave. A write to that entry in the same cycle is bypassed from a register,
because the RAM returns the old word on a same-cycle write. A scalar result can
only commit from slot 0, so one read port is enough.

Trap sequence
-------------

The buffer keeps one fault record, the oldest fault or trim reported by
``mem_done`` while no trap is in progress. A newer report replaces it only if its
entry is older, counted from the head. The record holds the instruction's first
sequence number, checkpoint, cause, ``vstart`` and ``tval``.

.. list-table::
   :header-rows: 1

   * - State
     - ``trap_hold``
     - Action
   * - ``ST_RUN``
     - when the head is an illegal carrier or in the faulting instruction
     - normal commit, except that micro-ops of the faulting instruction wait
   * - ``ST_DRAIN``
     - 1
     - only micro-ops of the faulting instruction commit
   * - ``ST_SQUASH``
     - 1
     - ``ctrl.squash`` and ``commit.restore`` for one cycle from a register of their own, buffer emptied
   * - ``ST_REPORT``
     - 1
     - trap response pushed when the queue has room
   * - ``ST_WAIT``
     - 1
     - ``ctrl.trap_taken`` when the core accepts the trap response

A memory fault is taken when the head reaches the faulting instruction. That
cycle raises ``trap_hold`` without committing and moves to ``ST_DRAIN``. Each
micro-op of the instruction then commits as usual and releases its old
register. The commit of its last micro-op leads to ``ST_SQUASH``. Its
``ckpt_free`` is suppressed, because the restore releases all checkpoints.
Micro-ops that rename accepted after the faulting instruction are dropped by the
squash.

An illegal-instruction carrier raises ``trap_hold`` as soon as it is at the
head. It commits from slot 0 with its trap response and moves to ``ST_WAIT``.
Nothing younger exists, so there is no squash.

A trim record makes no trap. The instruction commits normally and its response
is ``RESP_VL``, which also clears the record.

``ctrl.trap_taken`` is high in the cycle in which a trap response is
accepted, and ``trap_hold`` falls in the next cycle.

Timing
------

The commit decision works on registered state only: two 32:1 entry reads, two
6-bit sequence compares per slot and the response queue count. It drives the
head pointer, the scalar RAM read address, the commit broadcast and the draining
set in rename. The ``mem_done`` range needs one 5-bit subtract and compare per
entry. Allocation writes one entry from the rename outputs. These paths have not
been through synthesis or timing analysis yet.

Status and events
-----------------

``status_busy`` is high while the buffer holds an entry, a response is queued, a
trap is in progress, or ``ctrl.seq_idle`` or ``ctrl.vlsu_idle`` is low. The event
outputs count responses accepted by the core, committed micro-ops and trap
responses taken.

Assumptions on other units
--------------------------

* ``mem_done`` reports each memory micro-op once, after its instruction's
  micro-ops have entered the load-store unit, and does not report a squashed
  micro-op after the squash cycle.
* ``xlu_done`` and ``arith_done`` report each ``exec_commit`` micro-op once.
* Nothing younger than a fault-only-first load is dispatched before its response,
  so a trim record cannot be displaced by a younger fault.

Assertions
----------

``kok_rob_check`` is bound to ``kok_rob`` and keeps a shadow of the occupancy
and instruction boundaries from the allocation port.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_occupancy_bound``, ``a_occupancy_matches``, ``a_no_alloc_when_full``
     - occupancy stays within 32 and matches allocations minus commits
   * - ``a_no_alloc_after_squash``
     - no micro-op arrives in the two cycles after a squash, in which late
       completion reports are ignored
   * - ``a_alloc_in_order``, ``a_commit_in_order``, ``a_commit_second_follows``
     - allocation at the tail (the index rename gave the micro-op), commit
       from the head, slot 1 only after slot 0
   * - ``a_commit_live``, ``a_commit_whole_instruction``
     - only allocated entries commit, and only when their instruction is complete
   * - ``a_hold_no_younger_first``, ``a_hold_no_younger_second``
     - while ``trap_hold`` is high, no younger instruction commits
   * - ``a_squash_is_restore``, ``a_squash_held``, ``a_squash_empties``,
       ``a_no_commit_in_squash``
     - squash and restore come together under ``trap_hold`` and empty the buffer
   * - ``a_squash_after_whole_instruction``
     - at the squash the faulting instruction has committed every micro-op,
       so the head, if any, is the first micro-op of a younger instruction
   * - ``a_trim_past_zero``
     - a ``RESP_VL`` response never carries zero, because a fault at element
       0 traps
   * - ``a_trap_taken_on_trap``
     - ``trap_taken`` equals a trap response handshake
   * - ``a_response_owed``, ``a_queue_owed``, ``a_response_bound``,
       ``a_one_last_per_cycle``
     - one response per completed instruction
   * - ``a_response_stable``
     - the response payload holds while ``resp_ready`` is low

Unit testbench
--------------

The testbench in ``dv/unit/rename_rob`` connects ``kok_rename`` and ``kok_rob``
to each other and plays the sequencer, the issue side, the load-store unit and
the core. It runs with ``make unit-rename_rob BUILD=large SEED=1`` (or
``BUILD=small``), both checkers bound, and random initial state.

The sequencer model generates instructions of one to eight micro-ops (arithmetic,
saturating with ``exec_commit``, reduction chains, loads, fault-only-first loads,
stores, scalar results and illegal instructions) with random, overlapping
destination groups that include ``v0``. It follows the sequencer contract: it
stops after an illegal instruction until ``trap_taken``, after a fault-only-first
load until its response, and at new instructions while ``trap_hold`` is high,
and it drops the open instruction on ``ctrl.squash``.

The issue model keeps the four queues at their depths. An entry leaves its
queue at a random time, or when a squash drops it, and its credit goes back on
``issue_in.credit`` in the next cycle. The model holds ``issue_busy`` on all
operands, the source group included, for a random time, and shows each bit two
cycles after it changes, as the issue unit's registered OR does. It sends
``arith_done`` and ``xlu_done`` (the cross-lane results in order). The load-store model takes memory micro-ops in
order, holds ``vlsu_busy``, pins store data until a random time after commit,
and reports ``mem_done`` with injected faults, faults in the middle of store
instructions, and trims. In 30% of cycles it sends a random due report instead
of the oldest, because a store report can overtake a load report in the
load-store unit. Squashed micro-ops keep their busy bits for a random time. The
core takes responses with random backpressure.

The testbench keeps a model that is independent of the design:

* a value tag per destination, written into a model register file at allocation,
  and checked for each operand when the model reads it, so a register that was
  reused too early shows up as a wrong tag,
* each source, mask, source group, old destination and release register at
  rename, computed from the model's architectural state in program order
  (40% of loads and stores carry a source group of one to eight registers),
* a state per physical register (free, held, released), so no register is
  allocated unless free, released twice, or freed while busy or unreleased, and
  the design's free list matches the model in each cycle,
* each response against the model's expected kind, data, trap fields and vxsat,
  and every micro-op of the instruction committed before it, for a fault too,
* the committed architectural registers after each response, and the design's
  map against the committed map after each trap and at the end,
* a full free list, an empty draining set and an idle ``status_busy`` at the end,
* in every cycle, each credit of rename against the testbench's queues, the
  reorder buffer's count, the returns on their way and the output register,
  every counter at its depth after each reset and at the end, and no
  checkpoint reserved at the end,
* no register freed while a micro-op in the issue or load-store model names
  it, whatever the delayed busy bits show.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``directed``
     - six stores of eight micro-ops with memory reports held until the buffer is
       full, then a fixed list, six times: each instruction kind, a reduction whose ``vd``
       lies in its ``vs2`` group, ``v0`` as destination, a trimmed
       fault-only-first load, a fault at element 0, a load fault with younger
       work behind it, a store fault in micro-op 2 of 4, an illegal instruction
   * - ``free_empty``
     - LMUL=8 arithmetic and chains with busy times up to 120 cycles, so the free
       list empties and holds one register in the middle of an instruction
   * - ``faults``
     - mostly memory instructions, 35% of them faulting
   * - ``random``
     - 4,000 instructions of every kind, with memory reports alternating every
       2,000 cycles between up to 20 and up to 90 cycles
   * - ``reset``
     - random traffic with a reset every 3,000 cycles
   * - ``restore_starved``
     - six times: an LMUL=8 load whose report is held, then younger
       instructions of 4, 8, 8 and 8 micro-ops, so the free list empties in
       the middle of one of them, then a fault on the load; random traffic
       with 20% faults after
   * - ``segment_fof``
     - ten times: a fault-only-first load trimmed at element 5, one faulting
       at element 0, then a two-field segment load faulting at segment 5
       (field 1) with younger work behind it
   * - ``full_queue``
     - memory reports held until the buffer is full, then queue entries that
       stay up to 31 cycles, and one queue at a time that keeps its entries
       for 400 cycles
   * - ``squash_credit``
     - 40% faulting memory instructions, no gaps, and new instructions started
       while a fault drains, as queued dispatches are

A test fails on any model error, any assertion, or a cycle watchdog of 20,000
cycles without a commit or response. A test also fails if the cases it exists
for did not occur:

* ``directed``: a full buffer, a memory trap, an illegal instruction, a trim, a
  squash and a scalar result,
* ``free_empty``: an empty free list in the middle of an LMUL=8 instruction, and
  a rename with one free register left,
* ``random``: a two-wide commit and a restore that reclaims registers,
* ``faults``: all checkpoints in use and a restore that reclaims registers,
* ``reset``: a reset with credits in use, and a micro-op accepted in the first
  cycle after ``ctrl.init_done``,
* ``restore_starved``: a restore of a trap that began with at most one free
  register while a younger instruction was in mid-rename, and that instruction
  still open at the squash,
* ``segment_fof``: five segment load traps, a fault-only-first trap, a trim and
  squashed younger work,
* ``random``: also a released register held only by the source group of a
  waiting micro-op,
* ``full_queue``: each queue and the reorder buffer out of credits with a
  micro-op waiting for them,
* ``squash_credit``: squashes that meet a queue return, a buffer return, an
  entry leaving and one dropped in the same queue, and the first micro-op of a
  load in rename's output register.

The segment case is seen from the reorder buffer only. The load-store model
reports the fault at segment 5 for the instruction's two micro-ops together,
and the test checks that both commit, that the younger work is squashed, that
the map equals the checkpoint taken after the load, and the trap fields. That
field 0 of segment 5 is written and field 1 is not is the load-store unit's
part and is not covered here.

All nine tests pass on seed 1 of the small build (``make unit-rename_rob
BUILD=small``).
