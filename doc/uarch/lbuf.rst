Line buffer and AXI interface
=============================

The line buffer (``kok_lbuf``) sits between the load-store unit and the AXI4 master port. It holds ``BUFFER_LINES`` fully associative 64-byte lines for indexed loads, tracks one miss status register (MSHR) per AXI read ID, and writes every store through to memory. Unit-stride and strided loads pass by the lines and only use an MSHR for the duration of their read.

The reuse tracking follows the effective-address scheme of *Utilizing Reuse Information in Data Cache Management* (Rivers, Tam, Tyson, Davidson and Farrens, section 4.5.1). Every line has a 16-bit touch bitmap, one bit per 32-bit word, and a temporal bit. A hit by a load or a store sets the bits of the words it reads or writes, and sets the temporal bit when one of them was already set. When a fill evicts a line, the line address and its temporal bit go into a 32-entry detection table.

We add two rules that the paper does not need, because our buffer holds far fewer lines than its cache (see Temporal bit):

- A fill of a line that the detection table marks temporal installs the line temporal.
- A line that the detection table did not hold when it missed is fresh. A fresh line becomes temporal at its second access in the tour, a join of its read or a hit, whichever words it touches.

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
     - 16
   * - Detection table entries
     - 32
     - 32
   * - Beats per line (ARLEN and AWLEN plus one)
     - 1
     - 4
   * - Wait buffer entries (``WAIT_ENTRIES``)
     - 4
     - 4
   * - Aging steps before an unhit line loses its temporal bit (``AGE_MISSES``)
     - 64
     - 16

Submodules
----------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``kok_lbuf``
     - Request stages, fill delivery, invalidation, response port, trace and events
   * - ``kok_lbuf_wait``
     - Wait buffer for load requests that step aside from the lookup stage
   * - ``kok_lbuf_lines``
     - Tags, valid and doomed bits, pin counts, touch bitmaps, temporal bits, aging counters, victim ranking and preselection
   * - ``kok_lbuf_data``
     - Line data RAM, hit reads, and the read-modify-write stages of store updates
   * - ``kok_lbuf_age``
     - Age matrix that orders entries by their last use
   * - ``kok_lbuf_lru``
     - Least recently used picks over an age matrix, used by the detection table and the wait buffer
   * - ``kok_lbuf_detect``
     - Detection table
   * - ``kok_lbuf_mshr``
     - MSHRs, waiting-request lists, AR queue, R beat capture, fill data RAMs, completion queue
   * - ``kok_lbuf_write``
     - Outstanding-write table, AW and W queues, B handling

Load pipeline
-------------

A load line request is accepted into a skid register or straight into the lookup stage, so ``ld_ready`` depends only on the skid register. The lookup stage compares the request in one cycle against the outstanding writes, the lines, the open MSHRs and the detection table. It then finishes the request with one action, or moves it into the wait buffer.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Lookup
     - An indexed hit pins the line and updates its touch bitmap, temporal bit, age and recency. An indexed request that misses joins an open MSHR of the same line. Anything else takes a free MSHR and queues its AR. A request that must wait steps aside instead (see below).
   * - Read
     - A hit reads the line RAM and unpins the line.
   * - Response
     - The hit data goes out on ``rsp``.

A hit is answered two cycles after its lookup. Hits own the response port. When a fill could not send because of a hit, the lookup stage holds for one cycle, so a run of hits never starves the fills. The lookup stage also holds for one cycle after a store hit lost its bank's read port to a load hit (see Store path).

Wait buffer
-----------

A request waits when a write of its line awaits B, or when it needs a new MSHR and no MSHR or AR queue slot is free. Such a request does not stall the lookup stage. It moves into the wait buffer (``WAIT_ENTRIES`` = 4 on both builds), and the next request enters the lookup stage in the same cycle. Hits, joins and misses to other lines therefore go on at full rate behind it.

Each entry holds the request and the reason it waits.

- An entry that waits for a write is woken when the last write of its line receives its B. The outstanding-write table keeps a bit on the youngest write of each line, so the wake is exact. No new write of the line can enter the table meanwhile, because a store waits for every accepted read of its line, including the wait buffer.
- An entry that waits for an MSHR is ready whenever an MSHR and an AR slot are free.

A ready entry goes back into the lookup stage ahead of new requests, oldest first (an age matrix over the entries), and is looked up again in full. If it must wait again, it returns to its own slot, so a replay never needs a free entry. While any entry waits for an MSHR, a new request that needs one also steps aside, so that freed MSHRs go to the oldest waiting request. When the wait buffer is full, a request that must wait holds the lookup stage as before. That cannot deadlock, because writes and fills complete without the lookup stage.

Requests never wait for a victim line, since the line is chosen when the fill returns.

MSHRs and fills
---------------

The MSHR index is the AXI read ID, so at most one read per ID is outstanding by construction. An MSHR records the line, the tags of its waiting requests as a linked list (one next pointer per load tag), the union of their touch bitmaps, a temporal bit, a fresh bit, and whether its fill may allocate a line. Only indexed requests open an MSHR for joins, and only an indexed request whose line the detection table does not mark nontemporal may allocate. The miss sets the temporal bit to the table's bit for the line, and clear when the table does not hold the line, in which case it also sets the fresh bit. A join sets the temporal bit when it touches a word already touched, or when the MSHR is fresh. The fill installs the line with the MSHR's touch bitmap, temporal bit and fresh bit, so a join counts as the hit it would have been had the line been allocated at the miss.

R beats are registered and then written into per-beat fill RAMs at the MSHR index, so beats of different IDs can interleave. The last beat puts the ID into a completion queue with one entry per ID, which never fills, so ``rready`` is never low outside reset. The delivery engine pops one completed MSHR at a time. It closes the MSHR to joins, reads its fill data, and then walks the list, sending one response per cycle. A popped MSHR that may allocate installs its line in the first cycle that has a usable victim and a free line RAM write port. Responses do not wait for the install. The MSHR is freed once its last response and its install are done, and the next one is popped in the same cycle, so single-request fills stream at one per cycle.

Before installing, the fill checks that the line is not already held (another MSHR of the same line can install first once this one stopped taking joins) and that no invalidation of the line arrives in the same cycle. Either case drops the allocation. A fill that finds no candidate line at all, because every line is pinned or waits to be dropped, is delivered without allocating, and its install is done in that same cycle.

Store path
----------

A store line goes through a skid register into the store stage. It waits while any read of its line is accepted or outstanding (the load skid register, the lookup stage, the wait buffer, or any valid MSHR), or while the outstanding-write table or the AW and W queues are full. When it proceeds, it enters the outstanding-write table and the AW and W queues. If the store hits a held line, that is also an access in the effective-address scheme: it sets the touch bits of the words it writes (a word counts when any of its byte enables is set), sets the temporal bit when one of them was already touched, clears the line's age, updates recency, and is traced and counted as a hit.

The line is then updated in place through two stages, because the line RAM has no byte enables.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Store
     - Lookup, touch and recency update, and the pin. A store hit may go in the cycle of a load hit only when the two lines are in different banks, because both read their bank in the next cycle.
   * - Fetch
     - The store reads its line from the RAM.
   * - Merge
     - The store bytes are merged over the line and the whole line is written back, and the pin is released.

The line data is split into two banks by the low bit of the line index, each with its own read and write port (see RAMs). A hit and a store fetch both read their bank exactly one cycle after they are taken, so only a load hit and a store hit taken in the same cycle can meet on a bank's read port. Such a pair reads side by side when the lines are in different banks. When they are in the same bank, the load hit goes, the store waits a cycle, and the lookup stage then holds for a cycle, so the store cannot be starved by a run of hits.

A store that fetches its line in the cycle the previous store writes the same line reads the old word, so its merge takes the line from the previous store's merge register instead. The merge write goes ahead of a fill install. A fill waits for a merge in either bank, although the other bank's write port is free, to keep the victim index off the install decision. A fill that waits holds the store stage for a cycle.

Every write uses AWID 0, so B responses arrive in order. An entry leaves the outstanding-write table one cycle after its B, in the same cycle as ``ack_valid``. A write error therefore still holds back reads of the line until the line has been invalidated.

Ordering
--------

.. list-table::
   :header-rows: 1

   * - Requests that meet on one line
     - Outcome
   * - Load, while a write of the line awaits B
     - The load steps aside into the wait buffer and is looked up again in the cycle after the last such write's ``ack_valid`` at the earliest
   * - Store, while a load of the line is accepted, waits or has a valid MSHR
     - The store waits until the MSHR is freed, which is after its fill was delivered and installed, and until no waiting load of the line remains
   * - Indexed load, while an open MSHR of the line exists
     - The load joins the MSHR and gets the same data
   * - Indexed load, while the MSHR of the line is being delivered or was invalidated
     - The load takes a new MSHR. Its fill does not allocate if the line is already held.
   * - Two loads of one line, one of them waiting
     - Free order. Both wait for the same condition, and either may be replayed first.
   * - Store merge and fill install in the same cycle
     - The merge has the write port. The fill waits, and the store stage holds for one cycle after that.
   * - Load hit and store hit in the same cycle, lines in different banks
     - Both go. They are never on the same line, because a store waits while the lookup stage holds a request of its line.
   * - Load hit and store hit in the same cycle, lines in the same bank
     - The load hit goes. The store waits a cycle, and the lookup stage then holds for a cycle.
   * - Hit and fill victim on the same line index in one cycle
     - The fill takes its second choice, or waits a cycle if that is also busy. Only an indexed load in the lookup stage or a store in the store stage makes its line busy. The stage registers keep their last address while empty, and a line installed since may match it.

A read and a write of the same line are therefore never outstanding on AXI together, and a request that joins an MSHR always gets data newer than every store acknowledged before it was accepted.

Temporal bit
------------

The paper's cache keeps a line for many accesses, so a word used twice is seen twice within one tour. Our buffer of 32 lines does not. Take the hot-table case of the requirements, a gather of a 1.5 KB table (24 lines) that touches each of 64 words once, next to a gather of 64 new sparse lines, repeated. Every hot gather misses all 24 lines and joins their reads, and no word is touched twice. With the paper's rule alone the hot lines are nontemporal, the sparse fills evict them as the least recently used nontemporal lines, and the table records them nontemporal. The next hot gather is then either not allocated (the table still holds the line) or allocated as new (64 sparse evictions have pushed it out of the table). The hot table never hits. The top-level ``hot_table`` program measured 0.2% on the large build.

A line that misses without a record in the table has no history to judge it by, so we take the evidence of its current tour. A second access of the line within the tour is reuse, whether it touches the same word or not, and the line becomes temporal. Joins count as accesses, because the line is allocated at the fill, not at the miss as in the paper. In the case above, every hot line has two or more requests per gather and is installed temporal by its first fill, while a sparse line has one request and stays nontemporal. The sparse fills then replace one another in the eight nontemporal lines, and the hot lines hit from the second gather on in the unit test ``hot_table_gathers``.

A line that the table holds was judged by its last tour, and the paper's rules apply to it. The table's nontemporal bit keeps the line from allocating, and its temporal bit installs the line temporal. Without the second rule, a temporal line evicted by aging or by a burst of temporal lines came back nontemporal, was evicted by the next sparse fill before its words were touched again, and then stayed out of the buffer until the table forgot it.

Note that a fresh line touched by two requests of one stream, such as a gather of consecutive elements, is also made temporal although the stream never returns. Such lines leave the temporal set only by aging, which needs misses of recently evicted lines, so a hot table competes with them as with an older table (see below).

Victim choice and aging
-----------------------

Victim selection runs a cycle ahead from registered state. Lines that are unpinned and not waiting to be dropped are candidates, and they are ranked in this order:

- invalid lines, lowest index first;
- valid lines with the temporal bit clear, least recently used first;
- valid lines with the temporal bit set, least recently used first.

While fewer than ``POOL_MIN`` = ``BUFFER_LINES`` / 4 - 1 valid lines that are not waiting to be dropped have their temporal bit clear, the last two groups swap, so the least recently used temporal line goes first. ``POOL_MIN`` is 7 on the large build. On the small build it is 1, and the swap changes nothing there. The count is registered, so the swap follows the line state by one cycle.

The first two candidates are offered as the first and second choice of the next cycle. The fill of the current cycle can take one of the lines offered now, and the ranking does not see that install yet. The ranking therefore keeps a third candidate, and the next pair is the first two of the three that differ from the line taken now. Only that select waits for the install decision.

In the install cycle both choices are compared against the line hit by the lookup stage, the line hit by the store stage, the line being read for a hit and the line being fetched by a store. The fill takes the first choice that matches none of them. When both match, the fill waits a cycle. The waiting requests have their data by then, because responses never wait for the install. A stream of fills never meets the line installed in the cycle before, so it installs one line per cycle while at least two nontemporal lines are candidates.

The pool minimum exists for a buffer full of temporal lines that are no longer used. Without it, every new line goes to the one or two nontemporal places and is replaced a cycle or two after its install, before a second access can make it temporal. A new hot table whose lines are each touched once per pass then never becomes temporal. Its lines come back only after more evictions than the detection table holds, so their misses are not aging steps either (see below), and the old lines keep their temporal bits. With seven places a new line stays for seven fills, long enough for the next access of a hot line at 40-cycle latency. Without the pool minimum, ``hot_table_aged`` measured 0.0% on the large build. Before fills streamed at one per cycle, the victim waits delayed deliveries enough that the second access joined the read instead, which hid the problem. The small build passes ``hot_table_aged`` without a pool minimum, because its six hot lines come back every 12 requests, within the 40-cycle read, so the second access joins the read.

``POOL_MIN`` is one less than the quarter of the buffer that the 24-line hot table of the hot-table target leaves free. With a full quarter, a refill of an evicted hot line would leave the pool one line short, so the next fill would evict another hot line and the misses would never stop. This size was chosen by that reasoning, and the full quarter was not measured on the large build.

In the install cycle the ranking still shows the line being taken as a free nontemporal line. When that line was the last nontemporal candidate, or the one ranked ahead of the other choice, the next pair can name a temporal line although the pool still has room. While the pool minimum is met, a temporal choice offered in the cycle after a fill took a nontemporal line is therefore held for that cycle, and a fill that finds nothing else waits instead. Without this hold, a nontemporal first choice busy with a hit sent the fill to the least recently used hot line, and the small build's top-level ``hot_table`` program measured 0.941 and 0.945 in regions 22 and 23. The hold lasts one cycle because no fill takes a line while it waits, so it cannot stall a fill for longer.

Pins last from the lookup to the read stage of a hit and from the store stage to the merge stage of a store, so at most three lines are pinned at once. A fill can therefore find no candidate only just after an invalidation of every line, while the invalidated lines wait to be dropped one per cycle, and then it is delivered without allocating (the ``all_pinned`` event). That window is two cycles long, and no fill reaches it in the unit tests, because an invalidation of every line also stops every outstanding MSHR from allocating.

Temporal lines are aged so that an old hot table cannot hold the buffer against a new one. Aging is driven by reuse that the buffer turns away, not by allocations. An aging step is an indexed load that takes a new MSHR for a line the detection table holds, whatever that entry's temporal bit, because such a line was evicted recently and is wanted again. The step reaches the lines one cycle after the lookup. Every line has a counter of the aging steps since its last hit. It is cleared when the line is allocated and when a load or store hits it, and it counts up at every aging step. When it reaches ``AGE_MISSES`` = 2 × ``BUFFER_LINES`` (64 on the large build, 16 on the small one), the line's temporal bit is cleared.

We do not count allocations because the number of sparse lines allocated between two gathers of a hot table is set by the program (the vector length and the ratio of sparse to hot elements), not by the buffer. With a count of allocations, a hot line is aged and then evicted whenever its gathers are further apart than the limit. Lines touched once per pass of a sparse region larger than the detection table fall out of the table before they come back, so they allocate without ever aging the buffer. A new hot table that the old temporal lines keep out is evicted as nontemporal and asked for again while the table still holds it, so every one of its misses is a step, and the old lines lose their temporal bits after ``AGE_MISSES`` of them.

Recency is an age matrix updated by load hits, store hits and installs, in that order within a cycle. The detection table has its own age matrix, updated only when an eviction is recorded. Recording takes place one cycle after the eviction. A line already in the table is updated in place, otherwise an invalid entry or the least recently used one is replaced. A table entry with the temporal bit clear makes a later indexed miss of that line non-allocating. A line that is not in the table allocates.

RAMs
----

Arrays over 4,096 bits sit in the RAM wrapper ``kok_ram_1r1w``, which behaves as the ASAP7 register-file macro (fakeregfile): one read and one write port, a registered read, and whole-word writes with no byte mask. Smaller arrays stay in flops.

.. list-table::
   :header-rows: 1

   * - Array
     - Large
     - Small
     - Kept in
   * - Line data, two banks
     - 2 x (16 x 512 bits)
     - 2 x (4 x 512 bits)
     - ``kok_ram_1r1w`` per bank, lines of even index in bank 0 and of odd index in bank 1. In each bank, hits and store fetches share the read port, and store merges and fill installs share the write port. Store bytes are merged by read-modify-write, so no byte mask is needed. A one-port macro would make every store merge stall a hit read, and a copy per read port would double the largest array, so 1R1W banks are used.
   * - Fill data, one array per beat
     - 1 x (48 x 512 bits)
     - 4 x (16 x 128 bits)
     - ``kok_ram_1r1w``, written by R beats and read when the fill is popped
   * - Tags, touch bitmaps, pins, ages, MSHR fields, detection table, outstanding writes, wait buffer
     - under 4,096 bits each
     - under 4,096 bits each
     - flops, because they are searched or updated every cycle

The banks of the small build hold 2,048 bits each, which the wrapper keeps in flops. They still go through the same wrapper, so both builds have the same read-modify-write path and the same timing. On the large build each bank of 16 lines sits on twelve 32-word ``fakeregfile_32x46`` macros with half their words unused, 24 macros in all against 12 for one array. We accept the area because the smallest macro has 32 words.

The hit response takes the bank named by a flop set in the read cycle, and the merge takes the bank of its own index, so both select from registered state.

Invalidation
------------

One invalidation is accepted per cycle, for one line or for all lines. Matching lines are marked doomed at once, so no later lookup hits them, and each is dropped (valid cleared) in a cycle in which it is unpinned and no fill installs. Matching MSHRs stop accepting joins and stop allocating. ``inval_ready`` is low in the cycle of a write error, because that error uses the same path to invalidate its own line.

While a doomed line waits, ``drop_pending`` on ``kok_lbuf_if`` keeps the load-store unit from reporting idle, so ``status_busy`` stays high until the last drop has been traced and counted. The flag leaves a register loaded from the doomed lines and from an invalidation that matches a held line, so it rises in the cycle a line is marked. A write error is acknowledged to the load-store unit in the cycle it marks its line, and the store queue empties a cycle later, so ``status_busy`` has no gap between the two.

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

The trace port has four slots, one per event source, so every allocation, hit and eviction is traced in the cycle after it happens. Nothing is queued or dropped, and the trace never stalls the unit.

.. list-table::
   :header-rows: 1

   * - Slot
     - Event
   * - 0
     - Eviction of a valid line by a fill, or its drop after an invalidation or a write error (fills and drops never happen in the same cycle)
   * - 1
     - Allocation by a fill
   * - 2
     - Hit by a load in the lookup stage
   * - 3
     - Hit by a store in the store stage

A line has at most one event per cycle. A fill never evicts a line hit in the same cycle, a line being allocated is not held, a doomed line is never hit, and a store never hits a line that the lookup stage holds. The order of the slots within a cycle is therefore free.

The events below are exact and feed the counters.

.. list-table::
   :header-rows: 1

   * - Event
     - Pulses for
   * - ``lookup``
     - An indexed load leaving the lookup stage (a request that steps aside is counted once, when it leaves)
   * - ``hit``
     - An indexed load hit
   * - ``store``
     - A store leaving the store stage
   * - ``store_hit``
     - A store that hits a line
   * - ``miss``
     - An indexed load that takes a new MSHR
   * - ``mshr_join``
     - An indexed load that joins an MSHR
   * - ``allocate``
     - A fill that installs a line
   * - ``evict``
     - A valid line replaced by a fill, or dropped after an invalidation or a write error
   * - ``no_allocate``
     - An indexed MSHR freed without installing for any reason but the next (nontemporal, error, invalidated, or line already held)
   * - ``all_pinned``
     - A fill delivered without allocating because no candidate line existed
   * - ``axi_read``, ``axi_write``
     - An AR or AW handshake
   * - ``bus_error``
     - A ``bus_error_valid`` pulse

Verification
------------

The bound checkers (``kok_lbuf_check``, ``kok_lbuf_lines_check``, ``kok_lbuf_mshr_check``, ``kok_lbuf_wait_check``, ``kok_lbuf_data_check``) assert quiet ports during reset, AR, AW and W stability, one outstanding read per ID, R only for outstanding IDs, BID 0, no AR to a line with a write awaiting B and no AW to a line with a read outstanding, acknowledgements only for accepted stores, no install from an errored fill, no line held twice, pins held by every read, fetch and merge, no pinned victim, and a completion queue that never overflows. The following were added with the wait buffer, the trace slots and the line RAM banks.

- Every accepted load is in the skid register, the lookup stage or the wait buffer until the lookup stage finishes it (``a_loads_conserved``), so none is lost or doubled by stepping aside.
- A new request parks only into a free slot, a replay returns only to its own slot, at most one replay is in flight, and a request woken by the last write of its line never finds another write of it when replayed (``a_wake_exact``).
- The number of valid lines always equals the traced allocations less the traced evictions (``a_trace_balanced``), and the slots of one cycle name distinct lines.
- A line RAM bank never gets two reads in one cycle, the banks together never get two writes in one cycle (``a_one_read``, ``a_one_write``), and a fill never writes a line being read or fetched.
- A load hit and a store hit taken in one cycle are on different lines and in different banks (``a_hits_in_two_banks``, ``a_hits_on_two_lines``), and no pin count reaches three.
- A fill without a candidate line finishes its install in that cycle.

The unit testbench (``make unit-lbuf``) drives the ports as the load-store unit does and has its own AXI memory with set latency, random backpressure on every channel, out-of-order R across IDs, beat interleaving on the small build, and injected SLVERR on R and B. Expected load data is taken from the memory model when the request is generated, and every word a request touches is compared. Error responses are accepted only for a line whose fill had an error. B errors must match in order, and every injected error must appear once on ``bus_error_valid``. The testbench follows every tour on the trace port, fails on an event outside a tour, on a second allocation of a held line and on touch bits lost within a tour. A traced load hit must be answered in the next cycle by a request of that line, and a traced store hit must belong to an open store of that line whose words it shows. At the end of every test compares the traced allocations, hits and evictions with the event counts. The tests run on fixed seeds.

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
   * - ``fill_beside_idle_registers``
     - A store and a bypass load leave the addresses of the oldest two lines in the empty store and lookup registers while a fill is in flight. The fill must find those lines free
   * - ``invalidate``
     - Invalidations of one line and of all lines, and memory changed behind the buffer before an invalidation
   * - ``errors``
     - 15% read and write errors
   * - ``reset``
     - Six resets in mid-traffic, each followed by a store and a load driven in the first cycle after reset
   * - ``hot_table``
     - Indexed 64-bit gathers alternating between a hot table (24 lines large, 6 small) and a sparse region touched once per pass (1,024 lines large, 256 small), four passes at 40-cycle latency. It measures the hit rate of the hot-table requests from the second pass on.
   * - ``hot_table_runs``
     - The ``hot_table`` traffic in turns of 4 × ``BUFFER_LINES`` hot requests and as many sparse requests, as when whole gathers of each kind alternate, so that the sparse allocations between two turns of the hot table are twice the aging limit.
   * - ``hot_table_gathers``
     - The ``hot_table`` measurement in whole gathers as the top-level ``hot_table`` program issues them. Each hot turn touches the same 64 elements of the table once (16 on the small build), in a scrambled order, so no word is touched twice in a turn, and each sparse turn reads twice the buffer in new lines.
   * - ``inval_race``
     - A hit in the cycle its line is invalidated, then a load of the line whose lookup finds it still pinned and valid (20 rounds). The second load must miss and see the new memory contents.
   * - ``random``
     - All of the above mixed, with 60% ready and valid on AXI
   * - ``slow_memory``
     - The mix again with 20 to 200 cycles of latency and 30% ready and valid on AXI
   * - ``wait_aside``
     - A load of line A waits for a 40-cycle write of A while a stream of 28 requests (three hits to every bypass load, one per cycle) goes to other lines. The stream is run once without the waiting load and once with it, with R in order, and every stream request must be accepted and answered in the same cycle both times.
   * - ``trace_stress``
     - Loads, stores and invalidations on twice the buffer size at 1 to 8 cycles of latency, so that hits, store hits, fills and drops meet in one cycle. All lines are then invalidated, and every tour must have closed in one of NTNS, NTS, TNS and TS.
   * - ``bank_pairs``
     - A store hit and a load hit offered together on two held lines, 12 rounds on lines of different banks and 12 on one bank, with every line invalidated in the cycle of the load hit in every other pair of rounds. The hits must be traced in the same cycle on different banks and a cycle apart on one bank, where the invalidation leaves the delayed store without a hit, with the touch and temporal bits of the round's own accesses, and a later load must read the testbench's own merge of the store
   * - ``store_then_load``
     - A load of a line in the cycle after a store hit of it. The load must step aside, be answered after the store's acknowledge, and return the merged line
   * - ``reset_in_bank_pair``
     - A reset in the cycle that reads one line for a load hit and fetches another for a store hit, with the memory of the hit line changed during the reset. Both lines must then come from memory
   * - ``every_slot``
     - Loads and stores on twice the buffer size, half of them on a hot set of one buffer's worth, at 1 to 6 cycles of latency. At least one cycle must carry an eviction, an allocation, a load hit and a store hit at once
   * - ``histogram``
     - Gather, add and scatter of every word of a table of half the buffer once, in random order. Each table line must end its tour as TS, and every store must count as a hit.
   * - ``hot_table_aged``
     - The ``hot_table`` measurement, started from a buffer full of temporal lines of an older table
   * - ``aging``
     - One request at a time behind a buffer full of old temporal lines, alternating between a new hot table of half the buffer (always the same word) and sparse lines. At least 90% of the hot requests in the second half must hit, which needs the old lines to age.

Results
-------

Both builds pass all 20 tests of ``make unit-lbuf`` with seed 1, with every bound assertion enabled. The hot-table tests measure the hit rate of the hot-table requests from the second pass on, against a target of at least 90%.

.. list-table::
   :header-rows: 1

   * - Build
     - ``hot_table``
     - ``hot_table_runs``
     - ``hot_table_gathers``
     - ``hot_table_aged``
   * - Large
     - 100%
     - 100%
     - 100%
     - 100%
   * - Small
     - 100%
     - 100%
     - 100%
     - 100%

Before the fresh-line and table-temporal rules, the large build reached 98.5%, 100%, 0.0% and 99.0% in these tests.

With aging counted in allocations, as first built, ``hot_table_runs`` reached 16.1% on the small build. The top-level program ``hot_table`` (``make test BUILD=small TESTS=hot_table``, seed 1) gathers 16 sparse lines between two gathers of the hot table on the small build and 64 on the large one, exactly twice the buffer size. Its hit rate was 0.544 from an empty buffer (region 22) and 0.704 from a buffer of old temporal lines (region 23) with allocation aging, because every hot line lost its temporal bit just before its next gather and was evicted. With aging steps it is 1.000 and 0.947. With the fresh-line and table-temporal rules the large build (``make test BUILD=large TESTS=hot_table``, seed 1) reaches 1.000 in both regions, up from 0.002 and 0.001. The small build reaches 1.000 in both regions as well.

The unit test models only the line buffer, so these figures leave out the address generation and the load-store queues in front of it. The ``aging`` test is the one that needs aging: without it, no hot request hits in its second half. We checked this again on both builds after the pool minimum was added.

The random gather target is measured by the top-level program ``gather_rate`` in region 20 (``make test BUILD=large TESTS=gather_rate``, seed 1). Before fills streamed at one per cycle, a stream of fills installed about two lines in three cycles, which capped the gather near that rate.

.. list-table::
   :header-rows: 1

   * - Build
     - Target
     - Waiting fills
     - Ranked victims
   * - Large
     - 0.85
     - 0.657
     - 0.861
   * - Small
     - 0.21
     - 0.234
     - 0.232

The large figure was taken before the one-cycle hold of a temporal choice was added, which cannot act in this program because it never holds a temporal line. The large build then had at most 39 reads in flight and R beats in 86% of the cycles of region 20. The top-level ``hot_table`` program measured 1.000 in regions 22 and 23 on both builds, on the large build also before the hold.

Limitations
-----------

- ``inval_ready`` rises in the first cycle after reset. The interface specification keeps it low until the register file zeroing ends, which the line buffer does not see, so the top level has to gate it.
- A fill whose two choices are both in use by a hit or a store update in the install cycle waits a cycle instead of taking the third candidate. Its requests already have their data, but the read ID stays busy and the next completed fill is popped a cycle later. A fill also waits for a cycle when its only choices are temporal lines held after a nontemporal install. Over the four hot-table tests of ``make unit-lbuf`` (seed 1), fills waited 0 times on the large build and 203 times on the small one, all of them in ``hot_table_aged``. The ``pin_pressure`` test, which hits and updates twice the buffer at short latency, had 0 cycles without a usable victim on the large build and 29 on the small one.
- During a stream of misses the pool minimum leaves temporal lines at most 25 of the 32 lines of the large build. A larger hot table gathered alongside sparse misses loses its least recently used lines to the pool.
- A fill waits for a store merge in either bank, although the merge leaves the other bank's write port free. Letting the fill into the other bank would put the victim index on the install decision, which already feeds the line state, the recency matrix and the trace, and it would change the fill rules of the hot-table and gather figures.
- The all-pinned path (a fill with no candidate line) is not reached by any test, because no traffic at the ports can produce it (see Victim choice and aging). It is checked by assertion only.
- A store hit and a load hit on lines of the same bank in one cycle cost the store one cycle and the lookup stage one cycle, because they share the bank's read port. Which bank a line gets is left to the victim choice, so about half of such pairs meet in one bank.
- The testbench accepts an error response for a request whose line had an errored fill within the 2,000 cycles before the request. It does not tie the response to the exact fill.
