Design review
=============

The architecture plan was reviewed before design work by reviewers who had no part in it and were given only the requirements and the plan. They worked concrete cases through it and reported the faults they could show. A second reading of the plan against the requirements found six more cases. The table keeps each failing case, its severity, the fix now in the design, and the test or run that covers it.

Where a row says "not yet covered", the part is not built or the test does not exist yet, and the row is also on the known-issues list in the README.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - ``vlseg2e64.v`` with field 1 of segment 5 on an unmapped page. Field 0 never finishes translating and blocks the fault, or undoing field 1 loses segments 0 to 4.
     - Deadlock, data corruption
     - Faults are handled per instruction. Every micro-op completes up to its own limit and commits, and none is undone.
     - Not yet covered: segment accesses are not built.
   * - 2
     - A gather element joins an MSHR that was sent before an older scatter to the same line was acknowledged, and returns the value from before the scatter.
     - Data corruption
     - A read of a line waits while a write to it awaits B, and a write waits while a read of its line is outstanding.
     - ``make model`` (planted read-ignores-pending-write is caught), ``unit-lbuf`` tests races and inval_race
   * - 3
     - A divide's destination is released by a younger register move before the divide writes it, reallocated, and then overwritten by the late divide.
     - Data corruption
     - A released register returns to the free list only after its producer has written it or was squashed.
     - ``unit-rename_rob`` random test with random busy bits, and the issue checker assertion ``a_not_ready_early`` in every top-level random program
   * - 4
     - ``vredsum.vs v9,v8,v1`` at LMUL 8 reads its own partial sum as source v9.
     - Data corruption
     - Sources come from the map as it stood before the instruction, and chain registers are never entered in the map.
     - ``unit-rename_rob`` checks every source against the map before the instruction, with overlapping groups. Reductions themselves are not built
   * - 5
     - ``vsadd.vv`` that saturates reports ``vxsat`` clear, because the response left at rename.
     - Wrong architectural state
     - Operations that can set ``vxsat`` commit after they execute.
     - Not yet covered: fixed-point operations are not built.
   * - 6
     - Two dependent LMUL 8 ``vadd.vv`` on one pipe in one beat phase write their last group at cycle 27, past the 26-cycle target.
     - Target
     - The ALU and fixed-point pipes form two integer pipes in opposite beat phases, and micro-ops alternate between them.
     - ``unit-exec`` measures the pair at 21 cycles in the cluster. The top-level measurement is not written yet
   * - 7
     - Generating one line per cycle caps axpy at 67% of the read bound.
     - Target
     - Unit-stride generates two lines per cycle on the large build, and the store filter holds 48 lines.
     - Not yet covered: the axpy benchmark needs the multiply-accumulate pipe, which is not built.
   * - 8
     - With 40 physical registers the small build stalls axpy at about 64% for want of registers.
     - Target
     - Load merge copies are made on entry to the load-store unit, the small build has 48 registers, and its axpy kernel is software-pipelined.
     - Not yet covered: as row 7.
   * - 9
     - The small gather target of 0.28 elements per cycle exceeds the bus bound of 0.25.
     - Target
     - The small target is 0.85 of the bus bound, 0.21 elements per cycle.
     - Not yet covered: gathers are not built.
   * - 10
     - Pins made visible to victim choice in the same cycle chain a 32-entry CAM into a masked LRU pick, about 2.5 ns.
     - Clock
     - The victim is chosen a cycle ahead from registered state, and a line-index compare moves the fill to its second choice.
     - ``unit-lbuf`` test pin_pressure checks that the second choice is taken
   * - 11
     - ``vsseg3e8.v`` at vl 32 on the small build needs 96 store queue entries against 64, and nothing drains.
     - Deadlock
     - Store micro-ops are element ranges that fit half the queue, and they commit and drain range by range.
     - Not yet covered: segment accesses are not built.
   * - 12
     - A fill with SLVERR allocates garbage, and a refused scatter leaves its data in the buffer.
     - Data corruption
     - An errored fill never allocates, and a write error invalidates the line.
     - ``make model`` (planted errored-fill-allocates and write-error-keeps-line are caught), ``unit-lbuf`` test errors, top-level ``axi_errors``
   * - 13
     - ``vs8r.v`` after a ``vsetvli`` that set ``vill`` traps, which RVV forbids.
     - Requirement
     - Whole-register loads, stores and moves ignore ``vill`` and use evl.
     - Not yet covered: whole-register moves, loads and stores are not built, so they trap as unimplemented
   * - 14
     - A scalar store to a hash bucket followed by a gather that hits the old line returns stale data.
     - Data corruption
     - The invalidate port carries the core's store line addresses and coherence requests, and can drop every line.
     - ``unit-lbuf`` tests invalidate and inval_race, and the harness invalidates the line of every scalar store in the top-level programs
   * - 15
     - With 4 KiB pages a 1 MB gather misses the 16-entry micro-TLB about 94% of the time.
     - Minor
     - The benchmark maps its data with 2 MiB pages and reports the 4 KiB figure for information.
     - Not yet covered: gathers are not built.
   * - 16
     - ALU, fixed-point, multiply-accumulate, load write-back and store data together need every bank port.
     - Minor
     - None needed for a target. The issue unit delays a micro-op by a cycle on a bank conflict.
     - Not yet covered: the multiply-accumulate pipe is not built.

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 17
     - ``vse64 v8,(a0); vle64 v16,(a0); vse64 v24,(a0)``. The load waits for the first store's B, commits because it has translated, and the second store drains before the load's read is sent, so the load returns v24's data.
     - Data corruption
     - A store write goes to the line buffer only after every older load's line requests have been accepted by it, and the line buffer holds a write while a read of its line is accepted or outstanding. A load waits only for older stores, so the two rules cannot deadlock.
     - ``make model`` (planted store-overtakes-older-load is caught), ``unit-vlsu``
   * - 18
     - A load responds while its reads are still queued behind busy read IDs, and a later scalar store to the same address lands first, so the load returns the new value.
     - Data corruption
     - The status port has ``status_loads_pending``, and the interface specification requires the core to wait for it before a scalar store that may overlap.
     - The harness fails a run when a pending flag is low while a read or write of a responded instruction is still on AXI (top-level ``mem_order`` and every program with scalar stores)
   * - 19
     - ``vslidedown.vi v8,v8,1`` at LMUL 8 with one free register. Micro-op 0 commits, its old register is freed and handed to micro-op 1 as its destination while micro-op 1 also reads it as a source, and the unit hangs.
     - Deadlock
     - The reorder buffer commits no micro-op of an instruction before its last micro-op has been renamed, so no old register is released while the instruction still reads it.
     - ``unit-rename_rob`` test free_empty empties the free list in the middle of LMUL 8 instructions
   * - 20
     - After a trap the core still holds a younger store on the dispatch port, the unit accepts it, and it writes memory before the handler runs.
     - Data corruption
     - Dispatch carries an epoch bit that the core flips when it accepts a trap. The unit discards instructions with the old epoch without a response.
     - ``unit-seq`` test epoch_discard, and the harness offers wrong-path instructions with the old epoch after every predicted trap (top-level ``illegal``, ``page_fault``)
   * - 21
     - A store hits a micro-TLB entry filled by a load from a page with W set and D clear, and writes without D being set.
     - Data corruption
     - "Writable" from the MMU means W and D both set. A store on a non-writable entry asks the MMU again with the store flag and faults only if that answer faults.
     - ``unit-vlsu``. The top-level programs map pages with D set only
   * - 22
     - A table gathered twice leaves every line temporal, so each new fill replaces the same least recently used line and a new hot table never becomes resident.
     - Target
     - Planned: a line that is not hit during a fixed number of fills loses its temporal bit, and the hot-table target is also measured from a buffer full of old temporal lines.
     - Not yet covered: the aging rule is not built
