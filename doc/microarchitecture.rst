=============================
Kokanee-VPU microarchitecture
=============================

We split every vector instruction into micro-ops, one per destination register, rename them onto a pool of physical registers, execute them out of order on lockstep lanes and an in-order memory pipeline, and commit them in order. There is one clock, with a 450 MHz target on ASAP7, and one synchronous reset. The interface specification gives what is visible at the ports. This note describes how the block is built.

Units
=====

.. list-table::
   :header-rows: 1

   * - Unit
     - Top module
     - Job
   * - Decode and sequencer
     - ``kok_sequencer``
     - Legality, EMUL and field count, one micro-op per cycle with its own vtype snapshot
   * - Rename
     - ``kok_rename``
     - Map table, free list, one checkpoint per memory instruction, deferred release
   * - Reorder buffer and traps
     - ``kok_rob``
     - In-order commit of up to two micro-ops per cycle, responses, trap sequencing
   * - Issue
     - ``kok_issue``
     - Arithmetic, multiply, cross-lane and memory queues, readiness, bank slot schedule
   * - Lane (one per lane)
     - ``kok_lane``
     - Register file slice in four 2R1W banks, ALU pipe and fixed-point pipe
   * - Cross-lane unit
     - ``kok_xlu``
     - Mask fragment broadcast, scalar results
   * - Load-store unit
     - ``kok_vlsu``
     - Address generation, micro-TLB, load and store queues, disambiguation, data alignment
   * - Line buffer and AXI
     - ``kok_lbuf``
     - Lines with touch bitmaps, detection table, MSHRs, AXI4 master, ordering rules

The top ``kok_vpu`` only instantiates and connects. Units talk through SystemVerilog interfaces with modports (``rtl/if``), and the shared types live in ``kok_pkg``. Each build picks its own ``kok_cfg_pkg`` through its file list. Assertions sit in checker modules bound to each unit and are listed in ``rtl/checks.f``, which synthesis never reads.

Register layout
===============

The register file is byte-natural. Lane *l* holds bytes 16 *l* to 16 *l* + 15 of every register, so both builds keep 128 bits of each register per lane and memory bytes map straight onto register bytes. Beat *b* of a register is 64 bits in each lane, and a register is two beats on both builds, so micro-op timing does not depend on the build. Beat *b* of physical register *p* sits in bank 2 (*p* mod 2) + *b* of every lane.

Micro-op life
=============

- The sequencer decodes an instruction, checks it against the implemented list and the RVV legality rules, and emits one micro-op per cycle. Every micro-op carries SEW, LMUL, vl, vstart, vxrm, its element base and its scalar operands, so a vtype change never waits for older work.
- Rename maps the micro-op's sources from the map as it stood before the instruction, allocates its destination, and sends it from its output register to the reorder buffer and the issue unit in the next cycle.
- Arithmetic micro-ops are committable as soon as they are renamed, because illegal instructions are caught in decode. Memory micro-ops become committable once their elements have translated. Scalar-result micro-ops wait until they have executed.
- A released register returns to the free list only when neither the issue unit nor the load-store unit reports it busy, which covers pending reads, pending writes and store pins.
- Faults are handled per instruction. Every micro-op of the faulting instruction finishes up to the fault and commits, then younger work is squashed and the map is restored from the instruction's checkpoint.

Interfaces between units
========================

.. list-table::
   :header-rows: 1

   * - Interface
     - From
     - To
     - Carries
   * - ``kok_uop_if``
     - sequencer
     - rename
     - Decoded micro-ops
   * - ``kok_rob_alloc_if``
     - rename
     - reorder buffer
     - Renamed micro-ops, the tail entry and returned credits
   * - ``kok_issue_in_if``
     - rename
     - issue
     - Renamed micro-ops, and returned credits per queue
   * - ``kok_commit_if``
     - reorder buffer
     - rename
     - Released registers, checkpoint frees and map restore
   * - ``kok_ctrl_if``
     - reorder buffer and others
     - every unit
     - Squash, trap hold, committed indices, zeroing done, idle flags
   * - ``kok_preg_if``
     - issue, load-store unit
     - rename, reorder buffer
     - Busy physical registers
   * - ``kok_done_if``
     - issue, cross-lane unit
     - reorder buffer
     - Execution completions with vxsat or a scalar
   * - ``kok_mem_done_if``
     - load-store unit
     - reorder buffer
     - Translated micro-op ranges and faults
   * - ``kok_mem_uop_if``
     - issue
     - load-store unit
     - Memory micro-ops in program order, with the written registers
   * - ``kok_vrf_if``
     - load-store unit
     - issue and lanes
     - Register reads at a fixed latency of two cycles, byte-enabled writes, register done
   * - ``kok_lbuf_if``
     - load-store unit
     - line buffer
     - Load line requests and data, store line writes and acknowledgements, lines still to drop
   * - ``kok_lane_if``
     - issue
     - lanes, cross-lane unit
     - Pipe commands and bank slots

A receiver's ready never depends on the valid of the same interface. ``kok_vrf_if`` and ``kok_lbuf_if`` responses carry no ready, because the requester reserves room before it asks. ``kok_rob_alloc_if`` and ``kok_issue_in_if`` carry no ready either, because rename holds a credit for every free entry (see Registered boundaries around rename).

Timing at unit boundaries
=========================

Most signals between units leave a flop, or one short level of logic after one (a valid gated by ``ctrl.squash``, a ready formed from a registered count). The signals in the table below do not. We measured them with ``make synth SYNTH_TOP=<unit>``, which lists every output port of a unit reached more than 150 ps after the clock edge or straight from an input port (see the flow note, section Synthesis). The delay column gives the worst delay from the launching clock edge to the port, or from the input port for a path through the unit, on the large build unless the small build is named. Signals marked as read from the RTL belong to units that were not synthesized alone on the current RTL. Rename and the reorder buffer were measured on the small build with ``make synth BUILD=small SYNTH_TOP=kok_rename`` and ``SYNTH_TOP=kok_rob``, where every other output of rename reaches its port within 150 ps and ``ctrl.squash`` within 156 ps.

.. list-table::
   :header-rows: 1
   :widths: 20 14 10 56

   * - Signal
     - From, to
     - Delay (ps)
     - Driver and reason
   * - ``vrf_rd_data``, ``mask_slice``, ``spread_slice``
     - lane to issue (and on to the load-store unit), cross-lane unit, spread stage
     - 369
     - The bank read register inside the RAM wrapper, then the bank and port select, which are decoded from registered bank numbers. A register after the select would add a cycle to every register read. Every receiver writes the data into a register or buffer as it arrives, and the issue unit passes ``vrf_rd_data`` on without logic
   * - ``net_slice``
     - lane to cross-lane unit
     - 425
     - The same bank read with the network port select (``rd_bank_q``), for the same reason
   * - ``mem_uop.ruop``, ``mem_uop.valid``
     - issue to load-store unit
     - 537, 293
     - The head entry of the memory queue, read through the queue's head pointer. The load-store unit takes the micro-op in the cycle it is accepted
   * - ``vrf.rd_ready``, ``vrf.wr_ready``
     - issue to load-store unit
     - 203, 163 after the port
     - The free read or write port of the bank that the request names, so the ready depends on the request's register in the same cycle. The path starts and ends in the load-store unit
   * - ``lanes.net_wr_valid``, ``lanes.net_wr_preg``
     - issue to lanes
     - 202, 244
     - A two-entry stage register and the select between its entries
   * - ``uop_in.ready``
     - rename to sequencer
     - 262 after the port (small build)
     - The credit of the micro-op's queue is picked by its unit field, which comes from the sequencer's output register, and ANDed with rename's other registered terms. The path starts and ends in the sequencer. No ready of the reorder buffer or the issue unit reaches it (see Registered boundaries around rename)
   * - ``commit.slot``, ``ctrl.commit_mem``, ``ctrl.commit_valid``, ``commit.valid``, ``ctrl.commit_rob_idx``
     - reorder buffer to rename, issue, load-store unit
     - 948, 919, 877, 823, 599 (small build)
     - The commit decision for the two oldest entries, read from the entry array at the head pointer. Receivers act on a commit in the cycle it happens
   * - ``ctrl.trap_hold``
     - reorder buffer to sequencer
     - 684 (small build)
     - Raised as soon as the head is an illegal carrier or in the faulting instruction, from the same entry read as the commit decision
   * - ``cmd.net_wr_data``
     - cross-lane unit to lanes
     - read from the RTL
     - The write data is picked among the engines by a registered engine number

Registered boundaries around rename
===================================

Rename, the reorder buffer, the issue unit and the cross-lane unit meet at registers, so no path crosses three of them in one cycle. Rename keeps credits instead of reading the readies of the reorder buffer and the issue queues, the busy bits reach rename from registers, and the cross-lane write grant leaves a register. The cost is one cycle from the sequencer to the reorder buffer and issue queues, one cycle on every register release, and two cycles before a freed queue or buffer entry is refilled.

Rename output register and credits
----------------------------------

Rename writes every renamed micro-op into an output register. ``rob_alloc.valid``, ``issue_in.valid`` and the renamed micro-op leave that register, and the reorder buffer and the issue unit take it in the next cycle without a ready. Room is guaranteed by credits that rename keeps itself:

- one counter for the reorder buffer (32 at reset) and one per issue queue (arithmetic 8, multiply 8, cross-lane 4, memory 8 at reset),
- a micro-op is accepted only when the reorder buffer counter and, unless it is a trap carrier, its queue's counter are above zero, and the accept takes one from each,
- the reorder buffer returns ``rob_alloc.credit``, the number of entries it freed in the previous cycle, from a register: its commits (zero to two), or in the squash cycle every entry it held,
- the issue unit returns ``issue_in.credit``, per queue, the number of entries that left the queue in the previous cycle, from a register: a select or pop, or the entries a squash drops,
- a returned count is added to the counter in the cycle it arrives, and can be used from the next cycle.

Each entry is counted once, in the cycle it leaves. In a squash cycle an issue queue returns its select or pop of that cycle and the entries the squash drops as one sum, and the popped entry is not among the dropped ones. The reorder buffer returns its count after the commits of the previous cycle, which it has already returned. Rename asserts that no counter exceeds its queue depth, and the top level that every counter is back at its depth from the second cycle in which ``status_busy`` is low.

The issue unit's old queue ready had three terms: room in the queue, ``ctrl.init_done`` and ``ctrl.squash``. Room became the credit. ``ctrl.init_done`` and ``ctrl.squash`` are terms of rename's accept, and the issue unit also drops a micro-op that arrives in the squash cycle. Nothing else ever held a queue back, so the issue unit asserts that every micro-op from rename finds room in every queue.

``uop_in.ready`` is now formed from rename's own registers (credits, free list, checkpoints, the restore cycle), ``ctrl.squash`` and ``ctrl.init_done``, which leave flops in the reorder buffer and the issue unit, and fields of the sequencer's output register. No ready of the reorder buffer or the issue unit reaches it. The reorder buffer index of a micro-op is the buffer's tail pointer plus one if the output register holds a micro-op that the buffer has not yet taken.

A freed entry is seen by rename one cycle after it is freed and can be filled by a micro-op accepted in the cycle after that, which reaches the unit one cycle later again. The loop from an accept to the reuse of its credit is four cycles, so the four-entry cross-lane queue still takes one micro-op per cycle. When a queue or the reorder buffer is full, the two entries freed last stand empty for two more cycles than before.

Registered busy bits
--------------------

The cross-lane unit drives ``lanes.xlu_busy`` from a register loaded from the next state of its engine records, which gives the same value in every cycle as the decode of the records did. The issue unit registers ``preg.issue_busy``, so rename sees each busy bit one cycle late, both as it rises and as it falls. A late fall only delays a release by one cycle. A late rise is safe because a register is read or written only by micro-ops that entered the issue unit before the release of that register reached the draining set:

- Reader. A micro-op accepted by rename in cycle *a* enters its queue in *a* + 1 and is counted in the issue unit's busy OR from *a* + 2, which rename sees from *a* + 3. It enters the reorder buffer in *a* + 1 and commits in *a* + 2 at the earliest. A register it reads is released by itself or a younger micro-op, so the release is draining from *a* + 3 at the earliest.
- Writer. A producer such as ``vdiv.vv v8`` accepted in *a* is counted with its destination from *a* + 2 and seen by rename from *a* + 3. Its destination is released only by a younger micro-op, such as ``vmv1r.v v8,v0``, which rename accepts in *a* + 1 or later. That one commits in *a* + 3 at the earliest, so the release is draining from *a* + 4.
- Squash. A squashed micro-op entered its queue in *S* - 1 at the latest, so it is counted from *S* and seen by rename from *S* + 1, the first cycle in which its reclaimed registers are draining. One that is still in the output register in *S* never reaches the issue unit, and its destination is reclaimed with the others.

The top level asserts that a register joining the free list is named by nothing in the issue unit's busy OR of that cycle (``a_freed_not_in_issue`` in ``kok_vpu_check``). The reorder buffer's ``status_busy`` also sees the registered bits and the output register of rename.

Registered write grant and squash
---------------------------------

The issue unit drives ``lanes.xlu_wr_grant`` from a register. A request is checked against the slot table as before and the slots are reserved in the cycle of the check, the cross-lane unit sees the grant one cycle later and drops its request then, and the issue unit grants nothing in the cycle after a grant, in which the old request is still raised. The write still reaches the lanes two cycles after the check. The engines' next result is posted only after the last beat of the current write, so the later grant costs no cycle. The grant has no squash term.

``ctrl.squash`` leaves its own flop in the reorder buffer, set when the faulting instruction's last micro-op commits, rather than a decode of the trap state. Every unit that reads it feeds it into registers after at most one gate, so no path carries the squash across a second unit.

Squash, full queues and reset
-----------------------------

- Squash. Rename accepts nothing in the squash cycle *S* and in the restore cycle *S* + 1, and accepts again from *S* + 2, so the reorder buffer takes new micro-ops from *S* + 3 as before. A micro-op in the output register in cycle *S* is dropped by the reorder buffer and by its queue, and rename adds its credits back itself. The reorder buffer returns every entry it held in *S* + 1. The issue queues return the entries that the squash dropped in *S* + 1, and keep committed entries and their credits. A return that arrives in *S* for entries freed in *S* - 1 is counted normally.
- Full queue. A counter at zero holds the micro-op in the sequencer's output register, whatever the queue does in that cycle. The issue unit asserts that a micro-op always finds room in its queue, and the reorder buffer that it never allocates past 32 entries.
- Reset. Every counter is set to its queue depth and the output register and the return registers are cleared in the same cycle as the queues and the reorder buffer are emptied, so no return from before the reset is counted after it. The output valids are also gated by the reset, so nothing is offered in the first reset cycle. Rename accepts nothing until ``ctrl.init_done`` rises after the register file is zeroed, so no credit is used while the counters reload.
- A micro-op in the output register in cycle *S*. Its destination was allocated in *S* - 1 and is in the allocated-since set of the faulting instruction's checkpoint by *S*, so the restore reclaims it. A checkpoint it reserved as the first micro-op of a memory instruction is freed with every other checkpoint by the restore.

RAM macros
==========

Every RAM sits behind a wrapper in ``rtl/common``. ``kok_ram_1r1w`` has one read port and one write port and writes whole words. ``kok_ram_2r1w`` has two read ports, one write port and byte write enables, and serves the register file banks. In both, a read is registered and the data holds until the next read.

In ``kok_ram_1r1w`` the data of a read of the word written in the same cycle is undefined, because the macros' liberty views do not state it, and an array can sit in flops on one build and on macros on the other. Every user therefore either never reads a word in the cycle it writes it, or drops the read data and takes the written word instead. The simulation models, of the flops and of the macros, return a word that differs from both the old and the new word (the inverse of the new word, with bit 0 flipped where that would equal the old word), so a user that depends on either fails its tests. After synthesis the flops return the old word, which is one of the allowed outcomes. ``kok_ram_2r1w`` returns the old word, because the register file banks stay in flops on both builds and no ASAP7 macro has two read ports. The users of ``kok_ram_1r1w`` that meet such a read are listed below.

.. list-table::
   :header-rows: 1

   * - Array
     - Same-word read and write
     - Handling
   * - Reorder buffer scalar results (``u_rob.u_scalar_ram``)
     - a cross-lane result written to the entry that becomes the head
     - the written word is bypassed
   * - Line data (``u_lbuf.u_data.g_bank[*].u_ram``)
     - a store fetches its line while the store ahead of it writes the merged line
     - the store merges onto the previous store's written line
   * - Every other array
     - none found by reading each user: load slots are read after ``arrived``, fill data after the last beat, store entries and segment images after commit and from the other drain slot, and checkpoints only while allocated
     - none

A wrapper whose array holds 4,096 bits or fewer keeps it in flops. A larger ``kok_ram_1r1w`` is tiled onto the ASAP7 register file macros: the smallest of ``fakeregfile_32x46`` and ``fakeregfile_64x64`` that holds every word, or ``fakeregfile_128x64`` stacked in depth. Columns sit side by side on the same address, and rows of a deeper array are selected by the upper address bits, with the read data picked by the row of the last read. The macros' write masks are tied high, so a write always replaces a whole word. Their liberty views give 218 ps from clock to read data and 50 ps of setup.

We use the register file macros rather than the one-port ``fakeram``, because every large array is written by one agent and read by another in the same cycle (R beats against fill delivery, load responses against merges, address generation against drain). A one-port macro would need an arbiter and a stall on each of those paths.

.. list-table::
   :header-rows: 1

   * - Array
     - Instance
     - Build
     - Words x bits
     - Macro
     - Count
   * - Load-queue slots
     - ``u_vlsu.u_ldq.u_slots``
     - large
     - 64 x 512
     - ``fakeregfile_64x64``
     - 8
   * - Load-queue slots
     - ``u_vlsu.u_ldq.u_slots``
     - small
     - 32 x 512
     - ``fakeregfile_32x46``
     - 12
   * - MSHR fill data
     - ``u_lbuf.u_mshr.g_beat[0].u_data``
     - large
     - 48 x 512
     - ``fakeregfile_64x64``
     - 8
   * - Store address queue
     - ``u_vlsu.u_stq.u_addresses``
     - large
     - 256 x 52
     - ``fakeregfile_128x64``
     - 2
   * - Segment store images
     - ``u_vlsu.u_stq.u_segment_images``
     - large
     - 32 x 512
     - ``fakeregfile_32x46``
     - 12
   * - Line data, two banks
     - ``u_lbuf.u_data.g_bank[*].u_ram``
     - large
     - 2 x (16 x 512)
     - ``fakeregfile_32x46``
     - 24

Note that the 48 MSHRs leave 16 words of each 64-word macro unused. The small build's load-queue slots take 46-bit columns (552 bits for 512) because 32 words match the queue exactly, at about half the area of eight 64-word macros.

The line data is split into two banks by the low bit of the line index, so that a load hit and a store hit on lines of different banks are read in the same cycle. Each bank has one read and one write port like every other large array. A store that hits a held line reads the whole line, merges its own bytes and writes the line back two cycles later, because no ASAP7 macro has a write mask. On the large build each bank of 16 lines takes twelve 32-word macros with half their words unused, so the line data takes 24 macros instead of 12. From the macro's LEF size (6.08 by 16.8 um, 102 um2) that is 2,451 um2 of macro area against 1,226 um2 for one array. Every other array holds 4,096 bits or fewer and stays in flops. On the small build these include the two line data banks (4 x 512 each) and the segment store images (32 x 128), and on both builds the register file banks (32 rows of 64 bits on the large build).

The assertions in ``kok_ram_check`` are bound to every wrapper instance in the top-level tests. From the second cycle on, they require every enabled address to be below the wrapper's depth, which a macro with more words than the array would not catch. The cover point ``c_read_write_collision`` counts the same-word reads and writes of every read port.

.. include:: uarch/sequencer.rst

.. include:: uarch/rename.rst

.. include:: uarch/rob.rst

.. include:: uarch/issue.rst

.. include:: uarch/lane.rst

.. include:: uarch/xlu.rst

.. include:: uarch/vlsu.rst

.. include:: uarch/lbuf.rst
