Rename
======

``kok_rename`` renames one micro-op per cycle. A micro-op from the sequencer is
looked up in the map, given a free physical register, and written into the
output register, from which the reorder buffer and, unless it is a trap
carrier, its issue queue take it in the next cycle. All state is in flops
except the map checkpoints, which sit in a ``kok_ram_1r1w``.

Structures
----------

.. list-table::
   :header-rows: 1

   * - Structure
     - Size
     - Contents
   * - map table
     - 32 x ``PREG_W``
     - physical register of each architectural register
   * - free list
     - ``PHYS_REGS`` bits
     - registers that can be allocated
   * - draining set
     - ``PHYS_REGS`` bits
     - released registers that are still busy
   * - deferred writes
     - 8 slots
     - destination mappings of the open instruction, applied at its last micro-op
   * - chain register
     - 1
     - destination of the previous micro-op of a chain
   * - checkpoints
     - ``CHECKPOINTS`` x 32 x ``PREG_W``
     - map after the last micro-op of each memory instruction in flight
   * - allocated-since sets
     - ``CHECKPOINTS`` x ``PHYS_REGS`` bits
     - registers allocated after each checkpoint was taken

After reset, architectural register ``i`` maps to physical register ``i``, and
registers 32 to ``PHYS_REGS`` - 1 are free. No checkpoint is in use.

Renaming
--------

A micro-op is accepted when the reorder buffer credit and, unless it is a trap
carrier, the credit of its issue queue are above zero, a register is free (if it
has a destination) and, for the first micro-op of a memory instruction, a
checkpoint is free. ``uop_in.ready`` depends on the payload but not on
``uop_in.valid``. Rename accepts nothing during reset, before
``ctrl.init_done``, in the squash cycle, and in the cycle after it.

.. list-table::
   :header-rows: 1

   * - Credit
     - At reset
     - Taken
     - Returned
   * - reorder buffer
     - 32
     - one per accepted micro-op
     - ``rob_alloc.credit``, entries freed by commit or squash one cycle earlier
   * - issue queue *q*
     - queue depth (8, 8, 4, 8)
     - one per accepted micro-op of queue *q*
     - ``issue_in.credit[q]``, entries that left the queue one cycle earlier

A micro-op that is in the output register in the squash cycle is dropped by
the reorder buffer and the issue unit, and rename returns its credits to its
own counters. The reorder buffer index of a micro-op is ``rob_alloc.rob_idx``,
the buffer's tail, plus one while the output register holds a micro-op.

The lowest free register is picked by a priority encoder on the free list. The
outputs are formed as follows:

* ``psrc1``, ``psrc2``, ``psrc3`` and ``pmask`` come from the map table.
* ``pgroup`` holds the map entries of the ``group_count`` registers from
  ``group_base``, with ``pgroup_valid`` set for each of them.
* ``pdst`` is the picked register.
* ``pold`` is the map entry of the destination, or the chain register for a
  micro-op that follows a chain micro-op.
* ``prelease`` always equals ``pold``, and ``release_valid`` equals ``dst_valid``.
* ``ckpt`` is the checkpoint of the memory instruction, or zero otherwise.

Destination mappings are not written into the map until the last micro-op of the
instruction, which writes all deferred slots and its destination in one cycle.
The map therefore stays as it stood before the instruction while the instruction
is renamed, and all its micro-ops read their sources from that map, even when
the destination group overlaps a source group.

Chain micro-ops (``dst_chain``) do not enter the map. Their register is kept in
the chain register and becomes ``pold`` of the next micro-op. The first micro-op
of a chain releases the old mapping of ``vd``, and micro-op k releases the chain
register of micro-op k - 1, so an instruction of n micro-ops allocates n
registers and releases n registers.

Release rule
------------

A committed micro-op puts its ``prelease`` register into the draining set. A
draining register moves to the free list in the first cycle in which both
``preg.issue_busy`` and ``preg.vlsu_busy`` are clear for it, and it can be
allocated from the next cycle. The busy bits cover queued and executing readers,
the producer's write, load-store pins and squashed micro-ops that are still
draining. A freed register therefore cannot be read or written late.

Both busy vectors leave registers in their units. ``preg.issue_busy`` is a
register loaded from the issue unit's busy OR, so it shows a reader from two
cycles after the reader enters the issue unit, which is three cycles after
rename accepts it. The release of a register the reader names reaches the
draining set no earlier than that, because the reorder buffer takes the reader
one cycle after rename, commits it at the earliest one cycle later, and commits
nothing of an instruction before its last micro-op has been renamed. A busy
bit also falls a cycle late, which delays the release by one cycle.

Checkpoints and restore
-----------------------

The first micro-op of a memory instruction reserves the lowest free checkpoint
and stalls while none is free. The last micro-op writes the map as it stands
after that micro-op into the checkpoint RAM, arms the checkpoint, and clears its
allocated-since set. Each later allocation sets its bit in the allocated-since
sets of all armed checkpoints. The commit slot with ``ckpt_free`` releases the
checkpoint.

``commit.restore`` arrives with ``ctrl.squash`` after all micro-ops of the
faulting instruction have committed, so nothing older than the squash point is in
flight. In that cycle:

* the checkpoint RAM is read at ``restore_ckpt``,
* the allocated-since set of that checkpoint is added to the draining set,
* all checkpoints are freed, and the open instruction state is cleared.

The map is written from the RAM in the next cycle. The faulting instruction does
not free its checkpoint at commit (the reorder buffer suppresses ``ckpt_free``
for it), because rename keeps accepting younger micro-ops until the squash and
could otherwise reuse that checkpoint before the restore.

No register is freed twice or lost by a restore. The allocated-since set holds
only registers allocated by micro-ops younger than the faulting instruction.
None of those micro-ops has committed, so none of their registers has been
released, and none of them is free or draining. A register that was released by
an older micro-op and reallocated after the checkpoint appears once, as a
younger allocation. Releases that were already draining continue unchanged.

In the cycle between the restore request and the map write, the squashed
registers are already draining while the map table still holds the squashed
mappings. The registers are then accounted for by the checkpoint being read,
which is the map written at the end of that cycle: every register is free,
draining, or named by that checkpoint exactly once. The checker counts that
cycle this way, so register conservation is asserted in every cycle.

Progress with a short free list
-------------------------------

An instruction that runs out of registers in the middle of its micro-ops stalls
at rename and resumes when registers come back. They come back from older
instructions, which can always commit because the stalled instruction holds no
entry that blocks them. With 32 spare registers on the large build and 16 on
the small one, an LMUL=8 instruction always completes once older work drains.
The unit testbench runs this case with a single free register left in the
middle of LMUL=8 instructions.

Timing
------

The rename stage is a single cycle from the sequencer's registered micro-op to
the output register. The longest paths are the 32:1 map reads of the five
operands and the ready term, which combines the credit counters, and OR
reductions of the free list and checkpoint busy bits, all of them rename's own
registers. The free-register pick works on the registered free list and runs in
parallel with the map reads. Returned credits and busy bits arrive from
registers in the neighbouring units and go into rename's registers only.

Assertions
----------

``kok_rename_check`` is bound to ``kok_rename`` and keeps a shadow of the
live micro-ops, taken from rename's accept and the commit port. A micro-op is
live from the cycle after its accept, while it still sits in the output
register.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_conservation``, ``a_conservation_count``
     - in every cycle, each register is in exactly one of free, mapped,
       draining, or held by a live micro-op as its destination or the register
       it releases, and their counts sum to ``PHYS_REGS``. In the cycle after a
       restore the mapped set is the checkpoint being written
   * - ``a_restore_written``
     - the map after that cycle equals the checkpoint that was counted
   * - ``a_map_distinct``, ``a_map_never_free``
     - map entries are distinct and not free
   * - ``a_no_double_allocate``, ``a_allocate_from_free``
     - no register is the destination of two live micro-ops, and each
       destination was free
   * - ``a_release_held``, ``a_release_distinct``
     - a released register is neither free nor draining
   * - ``a_reclaim_held``
     - the registers reclaimed by a restore are neither free nor draining
   * - ``a_free_only_when_idle``
     - a register becomes free only from the draining set with both busy bits clear
   * - ``a_commit_matches_rename``
     - each commit slot carries the release of the oldest live micro-op
   * - ``a_restore_with_squash``, ``a_restore_armed``
     - a restore comes with a squash and names an armed checkpoint
   * - ``a_rob_credit_bound``, ``a_queue_credit_bound``
     - no credit counter exceeds its queue depth, so no entry is returned twice
   * - ``a_rob_credit_taken``, ``a_queue_credit_taken``
     - a micro-op is accepted only with a credit of the buffer and of its queue
   * - ``a_chain_not_last``, ``a_uop_stable``
     - sequencer side: the last micro-op is not a chain micro-op, and an offered
       micro-op is held until accepted or squashed

Rename is verified together with the reorder buffer in the rename and reorder
buffer unit testbench (see Reorder buffer, Unit testbench).
