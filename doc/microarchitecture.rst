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
- Rename maps the micro-op's sources from the map as it stood before the instruction, allocates its destination, and sends it to the reorder buffer and the issue unit in the same cycle.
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
     - Renamed micro-ops and the allocated entry
   * - ``kok_issue_in_if``
     - rename
     - issue
     - Renamed micro-ops, with per-queue ready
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
     - Load line requests and data, store line writes and acknowledgements
   * - ``kok_lane_if``
     - issue
     - lanes, cross-lane unit
     - Pipe commands and bank slots

A receiver's ready never depends on the valid of the same interface. ``kok_vrf_if`` and ``kok_lbuf_if`` responses carry no ready, because the requester reserves room before it asks.

Timing at unit boundaries
=========================

Most signals between units leave a flop, or one short level of logic after one (a valid gated by ``ctrl.squash``, a ready formed from a registered count). The signals in the table below do not. We measured them with ``make synth SYNTH_TOP=<unit>``, which lists every output port of a unit reached more than 150 ps after the clock edge or straight from an input port (see the flow note, section Synthesis). The delay column gives the worst delay from the launching clock edge to the port, or from the input port for a path through the unit, on the large build. Signals marked as read from the RTL belong to units that were not synthesized alone on the current RTL.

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
   * - ``lanes.xlu_wr_grant``
     - issue to cross-lane unit
     - 757 after the port
     - The grant answers the cross-lane unit's write request in the same cycle, against the bank write slots of the cycle and ``ctrl.squash``. The path starts in the reorder buffer and ends in the cross-lane unit, so it crosses three units
   * - ``preg.issue_busy``
     - issue to rename
     - 483 after the port
     - The OR of the busy registers of every queue entry, the operand streams and ``lanes.xlu_busy``, decoded to one bit per physical register. Rename needs the current value to release a register in the cycle its last reader leaves. The path from ``lanes.xlu_busy`` crosses the cross-lane unit, the issue unit and rename
   * - ``mem_uop.ruop``, ``mem_uop.valid``
     - issue to load-store unit
     - 537, 293
     - The head entry of the memory queue, read through the queue's head pointer. The load-store unit takes the micro-op in the cycle it is accepted
   * - ``issue_in.queue_ready``, ``arith_done.valid``
     - issue to rename, reorder buffer
     - 218, 253 after the port
     - Gated by ``ctrl.squash`` from the reorder buffer in the same cycle, so no micro-op enters or completes during a squash. The ready also passes through rename into the reorder buffer and the sequencer (see rename below)
   * - ``vrf.rd_ready``, ``vrf.wr_ready``
     - issue to load-store unit
     - 203, 163 after the port
     - The free read or write port of the bank that the request names, so the ready depends on the request's register in the same cycle. The path starts and ends in the load-store unit
   * - ``lanes.net_wr_valid``, ``lanes.net_wr_preg``
     - issue to lanes
     - 202, 244
     - A two-entry stage register and the select between its entries
   * - ``rob_alloc.valid``, ``rob_alloc.ruop``, ``issue_in.valid``, ``issue_in.ruop``, ``uop_in.ready``
     - rename to reorder buffer, issue, sequencer
     - read from the RTL
     - Rename is one combinational stage. The sources are looked up in the map table from the sequencer's output register, and the micro-op is accepted only when the reorder buffer, the issue queue and the free list all have room. The paths from ``rob_alloc.ready`` and ``issue_in.queue_ready`` through rename to the sequencer, the issue unit and the reorder buffer cross three units. A register stage after rename would remove them at the cost of one cycle on every instruction
   * - ``ctrl.commit_valid``, ``ctrl.commit_rob_idx``, ``ctrl.commit_mem``, ``commit.*``
     - reorder buffer to rename, issue, load-store unit
     - read from the RTL
     - The commit decision for the two oldest entries, read from the entry array at the head pointer. Receivers act on a commit in the cycle it happens
   * - ``lanes.xlu_busy``, ``cmd.net_wr_data``
     - cross-lane unit to issue, lanes
     - read from the RTL
     - The busy bits are decoded from the engines' records, and the write data is picked among the engines by a registered engine number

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
   * - Line data (``u_lbuf.u_data.u_ram``)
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
   * - Line data
     - ``u_lbuf.u_data.u_ram``
     - large
     - 32 x 512
     - ``fakeregfile_32x46``
     - 12

Note that the 48 MSHRs leave 16 words of each 64-word macro unused. The small build's load-queue slots take 46-bit columns (552 bits for 512) because 32 words match the queue exactly, at about half the area of eight 64-word macros.

The line data has one read and one write port like every other large array. A store that hits a held line reads the whole line, merges its own bytes and writes the line back two cycles later, because no ASAP7 macro has a write mask. Every other array holds 4,096 bits or fewer and stays in flops. On the small build these include the line data (8 x 512) and the segment store images (32 x 128), and on both builds the register file banks (32 rows of 64 bits on the large build).

The assertions in ``kok_ram_check`` are bound to every wrapper instance in the top-level tests. From the second cycle on, they require every enabled address to be below the wrapper's depth, which a macro with more words than the array would not catch. The cover point ``c_read_write_collision`` counts the same-word reads and writes of every read port.

.. include:: uarch/sequencer.rst

.. include:: uarch/rename.rst

.. include:: uarch/rob.rst

.. include:: uarch/issue.rst

.. include:: uarch/lane.rst

.. include:: uarch/xlu.rst

.. include:: uarch/vlsu.rst

.. include:: uarch/lbuf.rst
