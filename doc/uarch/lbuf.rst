Line buffer and AXI interface
=============================

The line buffer (``kok_lbuf``) sits between the load-store unit and the AXI4 master port. It holds ``BUFFER_LINES`` fully associative 64-byte lines for indexed loads, tracks one miss status register (MSHR) per AXI read ID, and writes every store through to memory. Unit-stride and strided loads pass by the lines and only use an MSHR for the duration of their read.

The reuse tracking follows the effective-address scheme of *Utilizing Reuse Information in Data Cache Management* (Rivers, Tam, Tyson, Davidson and Farrens, section 4.5.1). Every line has a 16-bit touch bitmap, one bit per 32-bit word, and a temporal bit. A hit sets the bits of the words it reads and sets the temporal bit when one of them was already set. When a fill evicts a line, the line address and its temporal bit go into a 32-entry detection table.

.. list-table:: Sizes
   :header-rows: 1

   * - Parameter
     - Large
     - Small
   * - Lines (``BUFFER_LINES``)
     - 32
     - 8
   * - MSHRs and read IDs (``READ_IDS``)
     - 48
     - 16
   * - Writes awaiting B (``WRITES_OUTSTANDING``)
     - 32
     - 8
   * - Detection table entries
     - 32
     - 32
   * - Beats per line (ARLEN and AWLEN plus one)
     - 1
     - 4

Submodules
----------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``kok_lbuf``
     - Request stages, fill delivery, invalidation, response port, trace and events
   * - ``kok_lbuf_lines``
     - Tags, valid and doomed bits, pin counts, touch bitmaps, temporal bits, victim preselection, line data RAM
   * - ``kok_lbuf_lru``
     - Age matrix and least recently used picks, used by the lines and the detection table
   * - ``kok_lbuf_detect``
     - Detection table
   * - ``kok_lbuf_mshr``
     - MSHRs, waiting-request lists, AR queue, R beat capture, fill data RAMs, completion queue
   * - ``kok_lbuf_write``
     - Outstanding-write table, AW and W queues, B handling

Load pipeline
-------------

A load line request is accepted into a skid register or straight into the lookup stage, so ``ld_ready`` depends only on the skid register. The lookup stage compares the request in one cycle against the outstanding writes, the lines, the open MSHRs and the detection table, and then takes exactly one action.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Lookup
     - Waits while a write of the line awaits B. An indexed hit pins the line, updates its touch bitmap, temporal bit and recency. An indexed request that misses joins an open MSHR of the same line. Anything else takes a free MSHR and queues its AR.
   * - Read
     - A hit reads the line RAM and unpins the line.
   * - Response
     - The hit data goes out on ``rsp``.

A hit is answered two cycles after its lookup. Hits own the response port. When a fill could not send because of a hit, the lookup stage holds for one cycle, so a run of hits never starves the fills.

MSHRs and fills
---------------

The MSHR index is the AXI read ID, so at most one read per ID is outstanding by construction. An MSHR records the line, the tags of its waiting requests as a linked list (one next pointer per load tag), the union of their touch bitmaps, a temporal bit set when two of them touched the same word, and whether its fill may allocate a line. Only indexed requests open an MSHR for joins, and only an indexed request whose line the detection table does not mark nontemporal may allocate.

R beats are registered and then written into per-beat fill RAMs at the MSHR index, so beats of different IDs can interleave. The last beat puts the ID into a completion queue with one entry per ID, which never fills, so ``rready`` is never low outside reset. The delivery engine pops one completed MSHR at a time. It closes the MSHR to joins, reads its fill data, and then walks the list, sending one response per cycle. A popped MSHR that may allocate installs its line in the first cycle that has a usable victim and a free line RAM write port. Responses do not wait for the install. The MSHR is freed once its last response and its install are done, and the next one is popped in the same cycle, so single-request fills stream at one per cycle.

Before installing, the fill checks that the line is not already held (another MSHR of the same line can install first once this one stopped taking joins) and that no invalidation of the line arrives in the same cycle. Either case drops the allocation.

Store path
----------

A store line goes through a skid register into the store stage. It waits while any read of its line is accepted or outstanding (the load skid register, the lookup stage, or any valid MSHR), or while the outstanding-write table or the AW and W queues are full. When it proceeds, it enters the outstanding-write table and the AW and W queues, and a line that holds it is pinned and updated with the store bytes in the following cycle through the byte enables of the line RAM. Stores never allocate lines and do not change touch bitmaps or recency.

Every write uses AWID 0, so B responses arrive in order. An entry leaves the outstanding-write table one cycle after its B, in the same cycle as ``ack_valid``. A write error therefore still holds back reads of the line until the line has been invalidated.

Ordering
--------

.. list-table::
   :header-rows: 1

   * - Requests that meet on one line
     - Outcome
   * - Load, while a write of the line awaits B
     - The load waits in the lookup stage until the cycle after ``ack_valid``
   * - Store, while a load of the line is accepted or its MSHR is valid
     - The store waits until the MSHR is freed, which is after its fill was delivered and installed
   * - Indexed load, while an open MSHR of the line exists
     - The load joins the MSHR and gets the same data
   * - Indexed load, while the MSHR of the line is being delivered or was invalidated
     - The load takes a new MSHR. Its fill does not allocate if the line is already held.
   * - Store hit and fill install in the same cycle
     - The store update has the write port. The fill waits, and the store stage holds for one cycle after that, so the fill gets the port.
   * - Hit and fill victim on the same line index in one cycle
     - The fill takes its second choice, or waits a cycle if that is also busy

A read and a write of the same line are therefore never outstanding on AXI together, and a request that joins an MSHR always gets data newer than every store acknowledged before it was accepted.

Victim choice
-------------

Victim selection runs a cycle ahead from registered state. Among lines that are unpinned and not waiting to be dropped, the first choice is the lowest invalid line, else the least recently used line with its temporal bit clear, else the least recently used line. A second choice is picked the same way with the previous first choice masked out. In the install cycle both choices are compared against the line hit by the lookup stage, the line hit by the store stage, the line being read for a hit, and the line installed in the previous cycle. The fill takes the first choice that matches none of them, or waits a cycle.

Pins last one cycle (the read stage of a hit and the update stage of a store), so at most two lines are pinned at once and a fill never finds every line pinned on either build. A fill can find no candidate only just after an invalidation of every line, while the invalidated lines wait to be dropped one per cycle. It then waits, and the ``all_pinned`` event counts those cycles. No such cycle occurred in the unit tests. The waiting requests have their data by then, because responses never wait for the install.

Recency is an age matrix updated by hits and installs. The detection table has its own age matrix, updated only when an eviction is recorded. Recording takes place one cycle after the eviction. A line already in the table is updated in place, otherwise an invalid entry or the least recently used one is replaced. A table entry with the temporal bit clear makes a later indexed miss of that line non-allocating. A line that is not in the table allocates.

Invalidation
------------

One invalidation is accepted per cycle, for one line or for all lines. Matching lines are marked doomed at once, so no later lookup hits them, and each is dropped (valid cleared) in a cycle in which it is unpinned and no fill installs. Matching MSHRs stop accepting joins and stop allocating. ``inval_ready`` is low in the cycle of a write error, because that error uses the same path to invalidate its own line.

Errors
------

.. list-table::
   :header-rows: 1

   * - Error
     - Outcome
   * - Any R beat with SLVERR or DECERR
     - Every request of the MSHR gets ``rsp_error``, the line is not allocated, and ``bus_error_valid`` pulses for one cycle with the line address and ``bus_error_write`` low, when the fill is popped
   * - B with SLVERR or DECERR
     - ``ack_error`` is set, the line is dropped if held, and ``bus_error_valid`` pulses with ``bus_error_write`` high

A fill with a read error is not popped in a cycle that reports a write error, so the two never need the error port in the same cycle.

Reset
-----

Every control register is cleared by the synchronous reset. ``ld_ready``, ``st_ready``, ``inval_ready``, ``rready`` and ``bready`` are low while ``rst`` is high, and ``arvalid``, ``awvalid`` and ``wvalid`` are forced low. Transactions outstanding on AXI are abandoned. A request in the first cycle after reset is accepted.

Trace and events
----------------

The trace port carries one event per cycle. Evictions (by a fill or by a drop) always win, because the eviction event carries the final touch bitmap and temporal bit from which the tour is classified. An allocation that meets an eviction waits in a one-entry slot and goes out in the next free cycle, ahead of hits. A newer allocation replaces a waiting one, and a hit that finds the port busy is not traced. Fills and drops never evict in the same cycle, so no eviction is lost. The events below are exact and feed the counters.

.. list-table::
   :header-rows: 1

   * - Event
     - Pulses for
   * - ``lookup``
     - An indexed request leaving the lookup stage
   * - ``hit``
     - An indexed hit
   * - ``miss``
     - An indexed request that takes a new MSHR
   * - ``mshr_join``
     - An indexed request that joins an MSHR
   * - ``allocate``
     - A fill that installs a line
   * - ``evict``
     - A valid line replaced by a fill, or dropped after invalidation
   * - ``no_allocate``
     - An indexed MSHR freed without installing (nontemporal, error, invalidated, or line already held)
   * - ``all_pinned``
     - A cycle in which a fill found no victim candidate
   * - ``axi_read``, ``axi_write``
     - An AR or AW handshake
   * - ``bus_error``
     - A ``bus_error_valid`` pulse

Verification
------------

The bound checkers (``kok_lbuf_check``, ``kok_lbuf_lines_check``, ``kok_lbuf_mshr_check``) assert quiet ports during reset, AR, AW and W stability, one outstanding read per ID, R only for outstanding IDs, BID 0, no AR to a line with a write awaiting B and no AW to a line with a read outstanding, acknowledgements only for accepted stores, no install from an errored fill, no line held twice, pins held by every read and update, no pinned victim, and a completion queue that never overflows.

The unit testbench (``make unit-lbuf``) drives the ports as the load-store unit does and has its own AXI memory with set latency, random backpressure on every channel, out-of-order R across IDs, beat interleaving on the small build, and injected SLVERR on R and B. Expected load data is taken from the memory model when the request is generated, and every word a request touches is compared. Error responses are accepted only for a line whose fill had an error. B errors must match in order, and every injected error must appear once on ``bus_error_valid``. The tests run on fixed seeds.

.. list-table::
   :header-rows: 1

   * - Test
     - Traffic
   * - ``bypass``
     - Unit-stride and strided loads and stores over 64 lines
   * - ``hits``
     - Indexed loads over half the buffer, with stores
   * - ``joins``
     - Indexed loads to four slow lines, with every line invalidated from time to time
   * - ``races``
     - Loads and narrow stores on two lines
   * - ``eviction``
     - Sparse lines touched once beside a hot table
   * - ``pin_pressure``
     - Hits and store updates on twice the buffer size at short latency, which must exercise the second victim choice
   * - ``invalidate``
     - Invalidations of one line and of all lines, and memory changed behind the buffer before an invalidation
   * - ``errors``
     - 15% read and write errors
   * - ``reset``
     - Six resets in mid-traffic, each followed by a store and a load driven in the first cycle after reset
   * - ``hot_table``
     - Indexed 64-bit gathers alternating between a hot table (24 lines large, 6 small) and a sparse region touched once per pass (1,024 lines large, 256 small), four passes at 40-cycle latency. It measures the hit rate of the hot-table requests from the second pass on.
   * - ``inval_race``
     - A hit in the cycle its line is invalidated, then a load of the line whose lookup finds it still pinned and valid (20 rounds). The second load must miss and see the new memory contents.
   * - ``random``
     - All of the above mixed, with 60% ready and valid on AXI
   * - ``slow_memory``
     - The mix again with 20 to 200 cycles of latency and 30% ready and valid on AXI

Results
-------

Both builds pass all 13 tests of ``make unit-lbuf`` with seeds 1, 2, 3 and 11, with every bound assertion enabled. The hot-table test measures the hit rate of the hot-table requests from the second pass on, against a target of at least 90%.

.. list-table::
   :header-rows: 1

   * - Build
     - Hot-table hit rate, seed 1
     - Seeds 2, 3 and 11
   * - Large
     - 98.5%
     - 99.3%, 98.8%, 99.7%
   * - Small
     - 99.7%
     - 100%, 100%, 100%

The unit test models only the line buffer, so these figures leave out the address generation and the load-store queues in front of it.

Limitations
-----------

- ``inval_ready`` rises in the first cycle after reset. The interface specification keeps it low until the register file zeroing ends, which the line buffer does not see, so the top level has to gate it.

- The load stages are in order. A load that waits for a write of its line holds back every later load, including bypass loads.
- Stores do not mark words as touched, so a scatter into a line does not make it temporal.
- An allocation event is dropped from the trace when a newer one replaces it in the waiting slot, and hit events are dropped when the port is busy. The ``allocate`` and ``hit`` events are exact.
- The testbench accepts an error response for a request whose line had an errored fill within the 2,000 cycles before the request. It does not tie the response to the exact fill.
