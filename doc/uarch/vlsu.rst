Load-store unit
===============

The load-store unit (``kok_vlsu``) takes memory micro-ops from the memory queue in program order, translates them line by line through a micro-TLB, sends load line requests and store line writes to the line buffer, and writes load data into the register file through its own VRF port. It keeps program order on every address it touches, so the line buffer never sees a load overtake an older store of the same bytes or the reverse.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Block
     - Module
     - Contents
   * - Address generation
     - ``kok_vlsu_agen``
     - entry, mask and generation stages, fault detection, ``mem_done`` for stores and unstopped loads
   * - Micro-TLB
     - ``kok_vlsu_utlb``
     - 16 entries, 4K, 2M and 1G pages, MMU request port, flush
   * - Load requests
     - ``kok_vlsu_ldreq``
     - load tag ring, request payload per tag, in-order send with the store wait
   * - Load queue
     - ``kok_vlsu_ldq``
     - load micro-op queue, data slots, merge copies, rotation and register write-back
   * - Store queue
     - ``kok_vlsu_stq``
     - store micro-op queue, store address queue, store filter, drain and acknowledgements
   * - Top
     - ``kok_vlsu``
     - VRF read arbiter, commit order ring, status and busy registers

Normal operation
----------------

A micro-op spends one cycle in the entry stage when it is unmasked. A masked micro-op first reads both beats of ``v0`` through the VRF port, once ``mem_uop.written`` shows ``v0`` written. The mask stage turns the mask bits, ``vstart``, ``vl`` and the element width into one active bit per register byte, and shifts that byte mask into line order. Register byte *j* of micro-op *k* lives at virtual address ``rs1 + k*VLENB + j``, so a register spans at most three lines on the large build and two on the small one.

The generation stage walks the lines that hold at least one active byte, in address order, which is element order for unit-stride accesses. It looks up two lines per cycle on the large build and one on the small one (``UNIT_LINES_PER_CYCLE``). Stores generate one line per cycle on both builds. Every generated line takes a load tag or a store address queue entry in the same cycle, and is written into its queue one cycle later together with its physical line address.

Loads
~~~~~

Load tags are handed out as a ring, and requests leave for the line buffer in tag order, at most one per cycle. Returned lines are written into a data slot per tag (``kok_ram_1r1w``, one line wide) in any order. Write-back takes the load micro-ops in order. Once every line of the oldest micro-op has returned, it reads the slots one per cycle, rotates each line by the line offset of register byte 0, and merges it into a register image. The last line goes straight into the write stage, which writes both beats with the active bytes as strobes and then reports ``done`` for the destination. A line that returned with ``rsp_error`` contributes zero bytes.

Inactive bytes (masked off, below ``vstart``, at or past ``vl``, or past a fault) are copied from the old destination by the merge copy as soon as generation of the micro-op ends. It reads both beats of ``pold`` and writes ``pdst`` with the inverted byte mask, so the copy and the load data never write the same byte and need no ordering between them. ``pold`` stays busy only until both copy writes are accepted.

A load instruction reports ``mem_done`` once for all its micro-ops, when generation of its last micro-op ends without a fault.

Stores
~~~~~~

Each store line gets an entry in the store address queue (line address and position in the micro-op) and is entered in the store filter. A store micro-op reports ``mem_done`` as soon as its own lines are translated. After commit, the drain reads the data register (``psrc3``) once ``written`` shows it, shifts the register into line order and sends one write per line, in program order, with the active bytes as strobes. A line whose bytes were all trimmed by a fault is skipped. Acknowledgements come back in order and retire the queue entries.

Ordering rules
--------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - What the unit does
   * - An older undrained store and a load line request of overlapping bytes
     - The load request records the youngest such store when it is translated and is not sent until that store is acknowledged
   * - An older load and a younger store write
     - The store write waits until every load request taken before the store micro-op entered generation has been sent or cancelled
   * - A store line that finds the store filter full
     - The line is kept out of the filter and becomes the barrier, and every later load waits until it is acknowledged
   * - Two stores
     - Written in program order, one write per line, acknowledged in order

We keep the youngest store queue index per filter line instead of a count of undrained stores. Writes are acknowledged in order, so the entry is free exactly when that store retires, and a load that waits for it has also waited for every older store to the line. The check is made when the load line is translated, because only then does the filter hold exactly the older stores.

Faults
------

The first line in element order that is non-canonical, unmapped, refused by the MMU or lacks the permission stops generation for the instruction. The faulting element is the first active element with a byte in that line, and ``tval`` is the later of its start address and the line address, which is the first byte on the faulting page when an element is split across pages. Bytes of that element and of later elements are removed from the micro-op byte mask, so they come from the old destination (loads) or are never written (stores). Later micro-ops of the instruction generate nothing.

A store reports the fault on the micro-op that holds the faulting element and on every later micro-op of the instruction. A stopped load reports from write-back, after every micro-op of the instruction has written its data, finished its merge copy and seen its own reads return. A fault-only-first load that stops past element 0 reports ``trim`` with ``vstart`` set to the new ``vl`` and no fault. Until the stopped instruction has been reported, no micro-op of a younger instruction enters generation, so one fault record is enough.

A store that hits a micro-TLB entry without write permission asks the MMU again with ``mmu_req_store`` set. The answer replaces that entry and the store faults only if the answer still refuses it.

Squash
------

Memory micro-ops are committed in the order they leave generation. A 32-entry ring of load or store flags turns ``ctrl.commit_mem`` into a commit count per queue. On ``ctrl.squash`` the pipeline stages are emptied, uncommitted store micro-ops and their address queue entries are removed, and uncommitted load micro-ops are marked squashed. One cycle later every load request of a squashed micro-op that has not been sent is cancelled. Requests already sent keep their tags and their destination stays busy until the line returns and is dropped by write-back. Filter entries whose youngest store was removed fall back to the youngest surviving store.

Sizes
-----

.. list-table::
   :header-rows: 1

   * - Structure
     - Large
     - Small
   * - Load tags and data slots
     - 64
     - 32
   * - Load micro-op queue
     - 32
     - 16
   * - Store address queue
     - 256
     - 64
   * - Store micro-op queue
     - 32
     - 16
   * - Store filter lines
     - 48
     - 16
   * - Micro-TLB entries
     - 16
     - 16

Verification
------------

The unit testbench (``make unit-vlsu``) models the VRF port, the line buffer with random latency, out-of-order responses, random ready and read errors, the MMU with 4K and 2M pages and D-bit updates, and an in-order commit with squash after a trap. It checks every load register against an element-wise reference executed at commit, every store write (line, strobes and data, in order) against the expected writes, and final memory. Directed tests check that their scenario occurred, read from inside the unit.

.. list-table::
   :header-rows: 1

   * - Test
     - Scenario
   * - ``basic``
     - every EEW, two registers, masked and unmasked
   * - ``load_waits_for_older_store``
     - load of bytes an undrained store writes
   * - ``store_behind_older_load``
     - store to the line of an older load whose request is held back
   * - ``straddling_elements``
     - elements split across lines, 4K pages and 2M pages
   * - ``faults``
     - page and access faults at element 0 and later, split elements, read-only and clean pages, non-canonical address, fault-only-first at element 0 and later
   * - ``squash_after_fault``
     - younger loads and stores in flight when the trap squashes them
   * - ``read_errors``
     - lines that return ``rsp_error``
   * - ``vl_vstart_mask_edges``
     - ``vl`` = 0, ``vstart`` next to ``vl``, fully masked load and store
   * - ``store_filter_overflow``
     - more undrained store lines than filter entries, then overlapping loads
   * - ``load_tags_full``
     - long read latency until every load tag is in use (large build only, because the small build runs out of load queue entries first)
   * - ``random_*``
     - 200 to 300 random instructions with backpressure, faults and errors

The bound checker ``kok_vlsu_check`` asserts handshake stability on every port, one MMU request outstanding, no flush during a translation, no load tag reused before its response, no empty store write and an idle flag that implies nothing pending.

Known limits
------------

- Strided, indexed, segment, whole-register and mask accesses are not built yet. The queues carry a line position per request, so they can be added behind the same interfaces.
- A masked micro-op reads ``v0`` again for every register of its group and takes four cycles in the entry stage.
- The drain reads one data register at a time, so stores drain at two lines per four cycles.
- A load of a line that a misaligned register shares with the next register is requested once per micro-op.
- The load request payload is held in flops, one entry per tag.
- A load line that holds the first part of a faulting split element has been requested before the fault is found. Its bytes of that element are never written.
