Design review
=============

The architecture plan was reviewed before design work by reviewers who had no part in it and were given only the requirements and the plan. They worked concrete cases through it and reported the faults they could show. A second reading of the plan against the requirements found six more cases. A code review of the landed main path and the work on the units since then added the rows in the code review and design tables, among them three cases found by working the narrowing design through while it was built and one found by a top-level rate test. The plans that registered the boundaries around rename and that write load data back out of order were reviewed the same way before they were built, and their cases are in the two tables after the design findings. The plan that splits the line data into two banks has the next table, and the last holds a case that verifiers found by measuring the trace port at the top level. The table keeps each failing case, its severity, the fix now in the design, and the test or run that covers it.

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
     - ``unit-rename_rob`` test segment_fof and ``unit-seq`` test segment_shapes cover the reorder buffer and sequencer side, and ``unit-vlsu`` tests segment_load_fault_in_mid_segment, segment_store_fault_in_mid_segment and random_segments_faults the load-store side at every field count and EEW. The top-level programs ``segment_page``, ``trap_resume`` and ``rmem_1`` to ``rmem_4`` run it on both builds
   * - 2
     - A gather element joins an MSHR that was sent before an older scatter to the same line was acknowledged, and returns the value from before the scatter.
     - Data corruption
     - A read of a line waits while a write to it awaits B, and a write waits while a read of its line is outstanding.
     - ``make model`` (planted read-ignores-pending-write is caught), ``unit-lbuf`` tests races and inval_race
   * - 3
     - A divide's destination is released by a younger register move before the divide writes it, reallocated, and then overwritten by the late divide.
     - Data corruption
     - A released register returns to the free list only after its producer has written it or was squashed.
     - ``unit-rename_rob`` random test with random busy bits, the issue checker assertions ``a_not_ready_early`` and ``a_div_busy_to_write`` with random divides and squashes in ``unit-exec``, and the top-level ``reg_reuse`` program
   * - 4
     - ``vredsum.vs v9,v8,v1`` at LMUL 8 reads its own partial sum as source v9.
     - Data corruption
     - Sources come from the map as it stood before the instruction, and chain registers are never entered in the map.
     - ``unit-rename_rob`` checks every source against the map before the instruction, with overlapping groups, and the top-level programs ``reduction_overlap`` and ``xlu_reduce`` run reductions whose destination lies inside the source group
   * - 5
     - ``vsadd.vv`` that saturates reports ``vxsat`` clear, because the response left at rename.
     - Wrong architectural state
     - Operations that can set ``vxsat`` commit after they execute.
     - ``unit-exec`` checks every vxsat report against its model and that none comes before execution or after a squash, ``unit-seq`` test arith_decode checks that every op that can set vxsat, ``vsmul`` included, commits after execution
   * - 6
     - Two dependent LMUL 8 ``vadd.vv`` on one pipe in one beat phase write their last group at cycle 27, past the 26-cycle target.
     - Target
     - The ALU and fixed-point pipes form two integer pipes in opposite beat phases, and micro-ops alternate between them.
     - ``unit-exec`` measures the pair at 22 cycles in the cluster, and the top-level ``chaining`` program (``--mark-max-exec 1:26``) from the first issue to the last register write
   * - 7
     - Generating one line per cycle caps axpy at 67% of the read bound.
     - Target
     - Unit-stride generates two lines per cycle on the large build, and the store filter holds 48 lines.
     - ``unit-vlsu`` tests unit_stride_load_rate and unit_stride_store_rate (one line per cycle each on the large build). The top-level ``axpy`` figure is in the README
   * - 8
     - With 40 physical registers the small build stalls axpy at about 64% for want of registers.
     - Target
     - Load merge copies are made on entry to the load-store unit, the small build has 48 registers, and its axpy kernel is software-pipelined.
     - Top-level ``axpy`` on the small build, whose figure is in the README
   * - 9
     - The small gather target of 0.28 elements per cycle exceeds the bus bound of 0.25.
     - Target
     - The small target is 0.85 of the bus bound, 0.21 elements per cycle.
     - Top-level ``gather_rate``, region 20
   * - 10
     - Pins made visible to victim choice in the same cycle chain a 32-entry CAM into a masked LRU pick, about 2.5 ns.
     - Clock
     - The victim is chosen a cycle ahead from registered state, and a line-index compare moves the fill to its second choice.
     - ``unit-lbuf`` test pin_pressure checks that the second choice is taken
   * - 11
     - ``vsseg3e8.v`` at vl 32 on the small build needs 96 store queue entries against 64, and nothing drains.
     - Deadlock
     - Store micro-ops are element ranges that fit half the queue, and they commit and drain range by range.
     - ``unit-seq`` test segment_store_sweep and the sequencer assertion ``a_store_range_fits``, ``unit-vlsu`` tests segment_stores_every_nf and random_segments, whose ranges together exceed the store queue, and the top-level ``segment`` program, which holds this ``vsseg3e8.v`` case, on both builds
   * - 12
     - A fill with SLVERR allocates garbage, and a refused scatter leaves its data in the buffer.
     - Data corruption
     - An errored fill never allocates, and a write error invalidates the line.
     - ``make model`` (planted errored-fill-allocates and write-error-keeps-line are caught), ``unit-lbuf`` test errors, top-level ``axi_errors``
   * - 13
     - ``vs8r.v`` after a ``vsetvli`` that set ``vill`` traps, which RVV forbids.
     - Requirement
     - Whole-register loads, stores and moves ignore ``vill`` and use evl.
     - ``unit-seq`` test whole_mask_fault_first (decode) and top-level ``whole_reg`` (``vs8r.v`` and ``vl8re64.v`` with ``vill`` set) and ``whole_move_vill`` (``vmv<nr>r.v`` with ``vill`` set)
   * - 14
     - A scalar store to a hash bucket followed by a gather that hits the old line returns stale data.
     - Data corruption
     - The invalidate port carries the core's store line addresses and coherence requests, and can drop every line.
     - ``unit-lbuf`` tests invalidate and inval_race, and the harness invalidates the line of every scalar store in the top-level programs
   * - 15
     - With 4 KiB pages a 1 MB gather misses the 16-entry micro-TLB about 94% of the time.
     - Minor
     - The benchmark maps its data with 2 MiB pages and reports the 4 KiB figure for information.
     - Top-level ``gather_rate``, region 21 reports the 4 KiB figure for information
   * - 16
     - ALU, fixed-point, multiply-accumulate, load write-back and store data together need every bank port.
     - Minor
     - None needed for a target. The issue unit delays a micro-op by a cycle on a bank conflict.
     - ``unit-exec`` every-pipe-busy phase, which fails unless the ALU, fixed-point and multiply pipes and both load-store ports of the register file are all active in some cycle (11 such cycles on the small build and 7 on the large build)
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
     - ``unit-rename_rob`` test free_empty empties the free list in the middle of LMUL 8 instructions, and the top-level ``slide_pressure`` program runs the slide with the free list near empty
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
     - A line that is not hit during twice as many misses of recently evicted lines as the buffer has lines loses its temporal bit. Counting fills instead aged a hot table whose gathers were further apart than the limit, so sparse fills that are never asked for again do not count.
     - ``unit-lbuf`` tests aging, hot_table_aged and hot_table_runs, and the top-level ``hot_table`` region 23

Code review of the main path
----------------------------

A code review of the landed main path found the cases below in the RTL and the testbench. Each fix came with a test that fails on the design before it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 23
     - ``vluxei64.v`` at SEW 8 and LMUL 1 reads eight index registers, but the micro-op names one, so a released index register can be reallocated and overwritten while the gather still reads it. Slides, gathers and compress read a whole source group the same way.
     - Data corruption
     - Every micro-op carries a source group of up to eight registers, looked up in the map as it stood before the instruction. Readiness, busy reporting and deferred release cover every register of the group.
     - ``unit-seq`` tests group_gather_index_emul8 and group_slide_renamed_source, ``unit-exec`` group readiness
   * - 24
     - A load that waits for a 40-cycle write of line A holds back every later load, hits and bypass loads to other lines included.
     - Target
     - A four-entry wait buffer takes waiting loads aside. A load waiting on a write wakes on the last B of its line, and one waiting for a read ID retries oldest first.
     - ``unit-lbuf`` test wait_aside checks the full rate cycle by cycle, and ``make model`` runs the lookup pipeline model with the wait buffer
   * - 25
     - An allocation and a hit in one cycle lose one trace event, so tours cannot all be classified.
     - Observation
     - The trace port carries four events per cycle (eviction, allocation, load hit, store hit), the peak rate.
     - ``unit-lbuf`` test trace_stress, and every top-level run checks the traced allocations, hits and evictions against the counters
   * - 26
     - The scatter of a histogram pass hits its lines but leaves them nontemporal, because stores are not accesses.
     - Target
     - A store that hits a held line sets the touch bits of the words it writes, can set the temporal bit, counts as a hit and is traced.
     - ``unit-lbuf`` test histogram, top-level ``histogram``
   * - 27
     - The load-store unit re-reads v0 for every masked micro-op, drains about two lines per four cycles and holds load data until every line of a micro-op has returned.
     - Target
     - v0 is read once and reused while its register is unchanged, two store images are fetched ahead so stores drain a line per cycle, and load lines are merged as they arrive.
     - ``unit-vlsu`` tests unit_stride_load_rate and unit_stride_store_rate (one line per cycle on the large build, one beat per cycle on the small build). Write-back across micro-ops is still in order
   * - 28
     - The register conservation assertion was skipped in the cycle that writes a restored map, so a register lost there would not be seen.
     - Verification gap
     - The rename checker counts the checkpoint being written as the map in that cycle, and the assertion runs in every cycle.
     - ``unit-rename_rob`` test restore_starved (a fault with at most one free register)
   * - 29
     - ``.ci/run`` took 24 minutes on eight cores and would not fit two cores with room for the remaining work.
     - Process
     - The test runner runs builds and tests in parallel up to the cores present, Verilator's C++ goes through ccache, and CI runs the make targets with ``-j``.
     - The CI figures in the flow document
   * - 30
     - The chaining and hot-table figures were measured only in unit testbenches.
     - Target
     - Both are measured at the top level under ``kok_sim`` as well, the hot table also from a buffer full of old temporal lines.
     - Top-level ``chaining`` and ``hot_table``

Findings during design
----------------------

These cases were found while the units were built, by their own tests, assertions or reasoning.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 31
     - ``vrgatherei16.vv`` at SEW 8 with LMUL 1 or more needs two vs1 registers per micro-op, and only one was named.
     - Data corruption once built
     - The second index register goes in the third source field.
     - ``unit-seq`` test permute_groups
   * - 32
     - A strided EEW 8 micro-op on the large build can need 128 separate lines, more than the 64 load tags, and write-back waited for every line of the micro-op.
     - Deadlock
     - Load lines are merged into the register in tag order as they arrive.
     - ``unit-vlsu`` tests strided_negative_zero_odd and random_elements
   * - 33
     - A store waiting to drain saw its load-order check flip back when the load tag ring wrapped past its mark, and withdrew its write.
     - Hang or ordering error
     - The check is kept per store once it has held.
     - ``unit-vlsu`` test random_elements_faults, assertion ``a_store_write_stable``
   * - 34
     - With the reorder buffer's commit count registered at the store queue, a commit in the squash cycle would land after the squash.
     - Lost store
     - The reorder buffer never commits in a squash cycle.
     - Assertion ``a_no_commit_with_squash`` in every top-level trap run
   * - 35
     - A 64-bit add and its rounding increment in one stage of the fixed-point unit do not fit 2.2 ns.
     - Clock
     - The rounding increment and saturation select move to the W half, in front of the merge, so the pipe keeps four stages.
     - ``unit-lanedp`` for function. The timing is not yet shown by ``make synth``
   * - 36
     - ``vasub`` in round-to-nearest-up with an odd vs2 and even vs1 needs the low carry and the rounding bit at once, so one carry-in came out one too low.
     - Data corruption
     - The rounding bit is added in the W half.
     - ``unit-lanedp`` (a deliberate test bug on a copy is caught)
   * - 37
     - ``vnclipu`` of 0x01FF by 1 in round-to-nearest-up rounds past 0xFF and wrapped to 0x00 without setting vxsat.
     - Data corruption
     - A value at the top of the range that rounds up saturates.
     - ``unit-lanedp`` (a deliberate test bug on a copy is caught)
   * - 38
     - ``vdiv`` of -5 by 0 through a magnitude divider and a sign fix gives +1, where RVV requires -1.
     - Data corruption
     - The quotient is forced to all ones for a zero divisor.
     - ``unit-lanedp`` (a deliberate test bug on a copy is caught)
   * - 39
     - A hot table gathered next to a sparse gather of twice the buffer never hits on the large build. Each hot gather touches 64 distinct words of 24 lines once, so no word is touched twice in a tour, the hot lines stay nontemporal, the sparse fills evict them, and the detection table then either keeps them from allocating or has forgotten them.
     - Target
     - A line that the detection table does not hold at its miss becomes temporal at its second access in the tour, a join or a hit, and a fill of a line that the table marks temporal is installed temporal.
     - ``unit-lbuf`` test hot_table_gathers (0% before, 100% after on the large build), the lookup model's temporal covers in ``make model``, and the top-level ``hot_table`` program
   * - 40
     - In integer axpy at LMUL 8 a ``vmacc`` waiting for its load data filled the four-entry multiply queue, rename stopped in order, and the next strip's loads could not start.
     - Target
     - The multiply queue holds eight micro-ops.
     - ``axpy`` (the target is still missed, see the README)
   * - 41
     - A masked ``vwadd.vv`` with v0, vs1 and vs2 in physical registers of the same bank parity needs three reads of each of two banks in its read cycle, which the slot table never grants, so the arithmetic queue would never pick it.
     - Deadlock
     - vs1 is read two cycles after select, v0 and vs2 three cycles after, and the micro-op starts two cycles late with its read slots claimed ahead. The spread stage holds the early vs1 in a register of its own.
     - ``unit-exec`` phase "masked widening in one bank parity" on both builds (60 masked ``vwadd``, ``vwmacc``, ``vwsubu`` and ``vwmulsu`` micro-ops, each started two cycles late), and the top-level ``widen_forms`` program
   * - 42
     - Extension micro-ops spread back to back in both integer pipes overwrote a single spread operand register before the first micro-op's beat 1 left X.
     - Data corruption
     - Each pipe has its own spread operand register.
     - Assertions ``a_operand_a_in_x`` and ``a_operand_b_in_x`` in ``extend``, ``rgen_extend_1`` and ``rgen_extend_2`` on both builds
   * - 43
     - A two-cycle-late widening micro-op reads v0 at S+3 in the cycle a masked multiply picked at S+1 reads it, on the one v0 read command.
     - Data corruption
     - The v0 read is claimed a cycle ahead (``mask_next``) and a pick that would meet it waits.
     - Assertion ``a_one_mask_source`` in the random mix of ``unit-exec`` on both builds
   * - 44
     - Two-cycle-late picks in consecutive cycles, or from the multiply and arithmetic queues, meet on the one spread read command.
     - Data corruption
     - The spread read is claimed ahead (``spread_next``, ``spread_busy``).
     - Assertion ``a_one_spread_source`` in ``unit-exec`` on both builds
   * - 45
     - A two-cycle-late widening multiply writes at slot offset 9, where the divider posted its writes without a check.
     - Data corruption
     - The bank slot table has 11 offsets and the divider posts at offset 10.
     - Lane assertion ``a_one_write`` in ``unit-exec``, which mixes divides with widening multiplies
   * - 46
     - A two-cycle-late vs1 overwrites the previous micro-op's operand register in the same pipe while its second beat is still in use.
     - Data corruption
     - The spread stage has an early register for the late vs1.
     - Assertion ``a_operand_a_in_x`` and the same-parity phase of ``unit-exec``
   * - 47
     - A stream of fills installs two lines in three cycles, because the first victim choice for the next fill is the line just taken and both choices are then often busy. The large build's gather stops at 0.657 elements per cycle.
     - Target
     - The three best victims are ranked and the next pair leaves out the line the fill takes this cycle.
     - Top-level ``gather_rate`` region 20 on the large build, the line-buffer assertion ``a_victim_not_last_fill``, and the lookup model's consecutive-install cover in ``make model``
   * - 48
     - With fills at one per cycle, a buffer full of stale temporal lines locks out a new hot table (``hot_table_aged`` 0% on the large build).
     - Target
     - While fewer than 7 of 32 lines are nontemporal, temporal lines are chosen first (the small build's minimum is 1, which changes nothing).
     - ``unit-lbuf`` test hot_table_aged on the large build
   * - 49
     - A busy nontemporal first choice sends a fill to a hot line (small build ``hot_table`` 94%).
     - Target
     - For the cycle after a fill takes a nontemporal line, a temporal choice is held back and the fill waits.
     - Top-level ``hot_table`` on the small build
   * - 50
     - Rename's output register kept its valid in the first reset cycle, before the register cleared, so a micro-op was offered to the reorder buffer and the issue unit while they were in reset.
     - Port rule
     - The output valids are gated by the reset.
     - ``unit-rename_rob`` test reset (no port active in the first reset cycle)
   * - 51
     - With unit-stride loads sharing their lines, the small build's ``gather`` program stops after about 2,670 instructions. A fill's first and second victim choices match the addresses left in the empty lookup and store registers, both count as busy, and the fill and every response behind it wait forever.
     - Deadlock
     - Only a request present in the lookup or store stage makes its line busy.
     - ``unit-lbuf`` test fill_beside_idle_registers (hangs on the design before the fix), top-level ``gather`` on the small build at seed 1, and the load-store checker's bound on the wait of every load tag (``a_load_tag_freed_in_bound``)
   * - 52
     - ``vnsrl.wi v8, v16, 1`` at LMUL 2 is four micro-ops in two pairs. Rename kept the chain of the first pair open after its second micro-op mapped v8, so the first micro-op of the second pair read the first pair's chain register as old vd instead of v9.
     - Data corruption
     - A micro-op that maps its destination closes the chain.
     - ``unit-seq`` test narrow_pairs_overlap (the old vd of every micro-op of a ``vnsrl.wv`` at LMUL 4), and the top-level narrowing programs on both builds
   * - 53
     - Two narrowing micro-ops in one pipe, two cycles apart. With one result register per lane the second micro-op's beat 0 replaces it in the cycle the first micro-op's destination beat 1 is still being written.
     - Data corruption
     - Beat 0 results wait in a register of their own, and the result register that the pack reads loads both beats at once with beat 1, so it holds through both destination writes.
     - ``unit-exec`` random narrowing mix, top-level ``rgen_widen_1`` and ``rgen_widen_2``
   * - 54
     - A masked ``vnclip.wv`` whose element in another lane saturates while the element under the lane's own bytes is inactive. Saturation checked against the lane's own active bytes sets or misses vxsat.
     - Data corruption
     - Each pipe forms the activity of the destination elements of its own result bytes and reports saturation against that.
     - ``unit-exec`` checks vxsat of every narrowing clip, top-level ``vxsat_read`` and ``fixed_point``
   * - 55
     - ``vmv8r.v`` copied one register at a time through a cross-lane engine and took 103 cycles from its first issue to its last register write, against 13 for an LMUL=8 ``vadd.vv``.
     - Performance
     - Whole-register moves run as lane-local copies in either integer pipe, one micro-op per register, reading vs2+k and writing vd+k unmasked with ``vl`` = evl. Each micro-op reads the map of vs2+k before it renames vd+k, so a move onto itself copies the old registers.
     - Top-level ``whole_move_rate`` (its figure on both builds and every register count, SEW, LMUL and legal overlap) and ``whole_move_vill``, ``unit-seq`` test whole_mask_fault_first

Review of the registered boundaries around rename
--------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 56
     - A queue ready that held more than room, such as register file zeroing or back-pressure, would be lost when rename counts only entries, and a micro-op would be pushed into a queue that was not ready for it.
     - Data corruption
     - None needed. The old ready had three terms: room, ``ctrl.init_done`` and ``ctrl.squash``. Room became the credit, the other two are terms of rename's accept, and the issue unit drops a micro-op that arrives in the squash cycle.
     - Issue assertions ``a_push_has_room`` (every queue) and ``a_closed_before_init`` in ``unit-exec`` and every top-level run, and the queue model of ``unit-rename_rob``, which fails a push into a full queue (test full_queue runs every queue and the buffer out of credits)
   * - 57
     - The arithmetic queue selects two micro-ops in cycle *S* - 1, and in the squash cycle *S* the memory queue pops one while the squash drops three. An entry counted both as popped and as dropped, or not at all, leaves a counter too high or too low for good.
     - Overflow or hang
     - Each entry is counted once, in the cycle it leaves. A queue's return after a squash is the sum of its pop and the dropped entries, and the popped entry is not among the dropped ones. The reorder buffer returns its count after the commits of the cycle before. Rename asserts that no counter exceeds its depth, and the top level that every counter is back at its depth from the second idle cycle.
     - ``unit-rename_rob`` test squash_credit (squashes that meet queue returns, buffer returns and leaves and drops in one queue, with every counter checked against the testbench's queues in every cycle), assertions ``a_rob_credit_bound``, ``a_queue_credit_bound`` and ``a_credits_back_when_idle`` (every top-level run)
   * - 58
     - The squash comes one cycle after rename accepts the first micro-op of a load. The micro-op is in rename's output register, in neither the reorder buffer nor a queue, so its destination and its checkpoint could be lost.
     - Lost register
     - None needed. Its destination was allocated a cycle before the squash and is in the allocated-since set of the faulting instruction's checkpoint, so the restore reclaims it, and the restore frees every checkpoint.
     - ``unit-rename_rob`` test squash_credit, which requires this case, with register conservation asserted in every cycle and no checkpoint reserved at the end
   * - 59
     - A reset in mid-traffic while credits are in use and returns are in flight, and an access in the first cycle after the reset ends.
     - Question
     - Counters, output register and return registers are reset with the queues and the buffer. Rename accepts nothing before ``ctrl.init_done``, which rises after the register file is zeroed.
     - ``unit-rename_rob`` test reset (resets with credits in use, every counter full after each reset, a micro-op accepted in the first cycle after ``ctrl.init_done``), top-level ``stream --reset-at 3000`` and ``trap_resume_index --reset-at 2000``
   * - 60
     - ``vdiv.vv v8`` accepted in cycle *a*, then ``vmv1r.v v8,v0``, which commits at once and releases the divide's destination. With the busy OR registered, the release must not free the register before the divide writes it.
     - Data corruption
     - None needed. The destination is counted in the busy OR from *a* + 2 and seen by rename from *a* + 3, and the move commits in *a* + 3 at the earliest, so its release is draining from *a* + 4.
     - ``unit-rename_rob`` (busy bits delayed as the issue unit now delays them, and a register freed while a micro-op names it fails), the top-level assertion ``a_freed_not_in_issue`` in every top-level run, ``unit-exec`` random mix with divides and squashes, top-level ``reg_reuse``
   * - 61
     - With the grant one cycle late, an engine that posts results back to back would get one grant every two cycles.
     - Target
     - None needed. An engine posts its next result only after the last beat of the current write, so grants are at least five cycles apart and the cycle without a grant never holds a request.
     - Cross-lane assertion ``a_one_grant``. Top-level cycle counts before and after the change on the small build, seed 1: ``xlu_slide`` 64,249 and 64,261, ``slide_pressure`` 8,195 and 8,190, ``xlu_reduce`` 42,918 and 42,954 (``make test``)


Review of out-of-order load write-back and shared lines
-------------------------------------------------------

Out-of-order load write-back and shared lines change the load path, so their plan was reviewed again by a reviewer who had no part in it, given the requirements and the plan. The reviewer worked the squash of a micro-op whose data is written early, a fault in an older micro-op, a WAW between two loads written out of order and a reset in mid-traffic through the plan without a fault, and reported the cases below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 62
     - Micro-op 0 of a two-register load has no active byte in the line it would share (masked off, below ``vstart``, or past ``vl``). If it makes no request, micro-op 1 waits for a shared tag that was never taken.
     - Deadlock
     - None needed in the RTL. Only an emitted request marks a line shared, so micro-op 1 then requests its own first line. The plan now says so.
     - ``unit-vlsu`` test shared_line_first_reader_inactive, and the top-level program ``shared_lines`` (first register masked off, below ``vstart``, and alone inside ``vl``)
   * - 63
     - Micro-op 0 faults or is trimmed at or before the line it would share, and micro-op 1 takes the last tag taken as its line 0.
     - Deadlock, data corruption
     - None needed in the RTL. A stopped micro-op emits no shared request, so micro-op 1 starts unshared. The plan now says so.
     - ``unit-vlsu`` test shared_line_after_fault_in_micro_op_0 (misaligned base on both builds), the top-level program ``shared_lines`` (fault at element 2 and at element 0, trim at element 2), and the checker's ``a_claim_of_shared_line``
   * - 64
     - Micro-op 0 reads the shared slot before micro-op 1 starts. If the count held only started readers, the tag would be freed and reused before micro-op 1 reads it.
     - Data corruption
     - None needed in the RTL, which counts the next reader when the line arrives. The plan stated the count wrongly and now states it, with the rule that an open line is never freed, asserted by ``a_open_line_held``.
     - ``unit-vlsu`` test shared_line_reader_after_write_back
   * - 65
     - A squash in the cycle in which micro-op 1 starts could count it as started and as released, or as neither.
     - Deadlock, data corruption
     - None needed in the RTL. A micro-op never starts in a squash cycle, so a squash finds the reader started (dropped) or not (released). The plan now says so, and every taken tag must be freed within a bound.
     - ``unit-vlsu`` test shared_line_released_by_squash, and assertions ``a_load_tag_freed_in_bound``, ``a_drop_of_pending_tag`` and ``a_read_of_pending_tag`` in every ``unit-vlsu`` test. No test steers a squash to the cycles just around a start
   * - 66
     - A load ``done`` decided in the squash cycle reaches the issue unit after rename has freed and allocated the register again.
     - Data corruption
     - None needed. The register is still held by the unit in the ``done`` cycle, so rename can free it only after the issue unit has registered the ``done``, and the allocation clears readiness.
     - Assertion ``a_done_register_held`` in ``unit-vlsu`` and every top-level run
   * - 67
     - A micro-op after the faulting one of a stopped load is taken out of order after the report, and its copy from ``pold`` lands after the handler reads the register.
     - Data corruption
     - None needed. Those micro-ops have no line, the out-of-order path takes only micro-ops with a line, and in-order write-back finishes them, copy and ``done`` included, before the reporting micro-op.
     - Assertion ``a_report_after_early_entries``, ``unit-vlsu`` tests faults and random_early_writeback_faults

Review of the banked line data
------------------------------

The plan that splits the line data into two banks, so that a load hit and a store hit on different banks go in one cycle, was worked through case by case before it was built, and a review of the plan found no failing case in it. The rows below are the cases that would fail without a rule of the design, and the cover point that the change lets a program reach.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 68
     - A load hit on line index 2 and a store hit on index 4 are taken in one cycle. Both read bank 0 in the next cycle, and either the hit response or the merge gets the other line.
     - Data corruption
     - A store hit waits when a load hit of the same bank is taken, and the lookup stage holds for the next cycle, as before the split.
     - ``unit-lbuf`` test bank_pairs (one-bank rounds must be traced a cycle apart), assertions ``a_one_read`` and ``a_hits_in_two_banks`` in every unit and top-level run
   * - 69
     - A hit read of bank 0 and a store fetch of bank 1 return in the same cycle. A data select taken from the index of the current cycle would give the response the store's line.
     - Data corruption
     - The response selects the bank registered in the read cycle, and the merge selects the bank of its own registered index.
     - ``unit-lbuf`` test bank_pairs (the two-bank rounds check the hit data and the merged line), and every load data compare of ``unit-lbuf`` and the top-level programs
   * - 70
     - A store hit merges line B in cycle T+2, and a load hit of B reads it in the same cycle, which the 1R1W wrapper leaves undefined.
     - Data corruption
     - None needed. A store enters the outstanding-write table when it goes, and a load of its line steps aside until the write's acknowledge, so the load reads B two cycles after the merge at the earliest.
     - ``unit-lbuf`` test store_then_load
   * - 71
     - A fill installs into the line that a load hit or store fetch of the other bank pair reads in that cycle.
     - Data corruption
     - None needed. A line being read or fetched is busy for the victim check, now also asserted (``a_fill_not_read``).
     - ``unit-lbuf`` tests every_slot and pin_pressure, and the assertion in every run
   * - 72
     - The top-level cover point ``c_trace_every_slot`` (four trace events in one cycle) is never hit, so the trace port is never checked with every slot in use at the top level. No existing program had a fill, a load hit and a store hit in one cycle with the banks in place either.
     - Verification gap
     - The program ``trace_slots`` scatters into a hot table of four lines while it gathers new sparse lines and the table, so fills arrive while the table is hit and the scatter drains.
     - Top-level program ``trace_slots`` (18 hits in ``make coverage BUILD=small``, not yet run on the large build), and ``unit-lbuf`` test every_slot on both builds

Findings at the trace port
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 73
     - An invalidation of every line, taken shortly before the unit goes idle. ``status_busy`` falls while the doomed lines are still being dropped one per cycle, so their evictions are traced and counted after it is low, and counter 9 read at that point disagrees with the trace.
     - Port rule
     - The line buffer raises ``drop_pending`` from a register while any held line waits to be dropped, from the cycle it is marked, and the load-store unit does not report idle while it is high.
     - The harness check that every drop is traced with ``status_busy`` high in its cycle (a copy without the flag fails ``hash_probe`` on the large build at seed 1), the ``unit-vlsu`` check of the idle flag against the drop flag, ``unit-lbuf`` (no tour open and the flag low after every line is invalidated), and the assertions ``a_drop_flagged`` and ``a_doomed_flagged``
