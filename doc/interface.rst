Kokanee-VPU interface specification
===================================

Kokanee is a RISC-V vector unit for RVV 1.0 with the Zve64x subset (integer and fixed-point, ELEN 64). It sits beside a scalar core, which executes every scalar instruction, ``vsetvl``, ``vsetvli`` and ``vsetivli``, and the vector CSR accesses itself. The core sends each other vector instruction once it is non-speculative, together with its scalar operands and the current values of ``vtype``, ``vl``, ``vstart`` and ``vxrm``. The unit executes the instruction against its own vector registers and against memory behind one AXI4 master port, and answers with exactly one response per instruction, in program order.

This document specifies everything that can be seen at the ports of the top module ``kok_vpu``. It is written so that a reference model and a testbench can be built from it without the RTL.

Builds
------

Two builds are delivered. They differ only in the parameters below, which are fixed per build in the package ``kok_cfg_pkg``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large
     - Small
   * - VLEN (bits)
     - 1024
     - 256
   * - VLENB (bytes)
     - 128
     - 32
   * - Width of ``vl`` and ``vstart`` fields (``VL_W``)
     - 11
     - 9
   * - AXI data width
     - 512
     - 128
   * - AXI ID width
     - 6
     - 4
   * - Reads outstanding on AXI (distinct IDs), at most
     - 48
     - 16
   * - Writes awaiting B, at most
     - 32
     - 16
   * - Line buffer lines (64 bytes each)
     - 32
     - 8

Physical addresses are 56 bits and virtual addresses follow Sv39. A memory line is 64 bytes on both builds.

Clock and reset
---------------

The unit has one clock ``clk`` and one synchronous, active-high reset ``rst``. There is a single clock and reset domain, so a reset always resets the whole unit. While ``rst`` is high no handshake valid or ready output is asserted, so no port accepts a transfer. In the first cycle of a reset, ``trace_valid`` and ``bus_error_valid`` can still report an event of the cycle before it.

A reset abandons every outstanding AXI transaction and MMU request. The system must reset the AXI subordinate and the MMU together with the unit, because a response that arrives after the reset for a transaction issued before it would be taken as a response to a new transaction.

When ``rst`` falls, the unit clears all 32 vector registers to zero. This takes at most 40 cycles. Until it is done, ``dispatch_ready`` and ``inval_ready`` stay low. The first dispatch can be accepted in the cycle ``dispatch_ready`` rises. After reset all counters read zero, the micro-TLB, the line buffer and its detection table are empty, and the epoch bit expected on dispatch is 0. The core must be reset with the unit, because a reset drops every accepted instruction without a response and the unit then expects epoch 0.

Ports
-----

Every transfer on a valid/ready pair happens in a cycle where both are high. A sender must hold valid and its payload stable until the transfer. The unit never makes a ready depend combinationally on the valid of the same port. Widths in the tables use the build parameters above.

Dispatch
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``dispatch_valid``
     - in
     - 1
     - An instruction is offered
   * - ``dispatch_ready``
     - out
     - 1
     - The unit accepts it in this cycle
   * - ``dispatch_insn``
     - in
     - 32
     - Instruction bits
   * - ``dispatch_rs1``
     - in
     - 64
     - Value of x[rs1], or zero where the instruction has no rs1 operand
   * - ``dispatch_rs2``
     - in
     - 64
     - Value of x[rs2] (stride), or zero
   * - ``dispatch_vtype``
     - in
     - 8
     - ``vtype[7:0]``: vma (7), vta (6), vsew (5:3), vlmul (2:0)
   * - ``dispatch_vill``
     - in
     - 1
     - ``vtype.vill``
   * - ``dispatch_vl``
     - in
     - VL_W
     - Current ``vl``
   * - ``dispatch_vstart``
     - in
     - VL_W
     - Current ``vstart``
   * - ``dispatch_vxrm``
     - in
     - 2
     - Current ``vxrm``
   * - ``dispatch_epoch``
     - in
     - 1
     - The core's trap epoch

The core sends every vector instruction except ``vsetvl``, ``vsetvli``, ``vsetivli`` and CSR instructions, in program order. The immediate forms carry their immediate in the instruction bits. The core may dispatch younger instructions before older responses arrive, with two exceptions:

- After a fault-only-first load the core dispatches nothing until that load's response, because the response may change ``vl``.
- After an instruction that returns a scalar (``vmv.x.s``), the core must not use the destination x register before the response. It may dispatch further vector instructions meanwhile.

The core keeps ``vstart`` as RVV defines it. After a ``RESP_DONE``, ``RESP_SCALAR`` or ``RESP_VL`` response it sets ``vstart`` to zero. After a ``RESP_TRAP`` response it sets ``vstart`` to the response's ``resp_vstart``.

Trap epoch
^^^^^^^^^^

The core keeps an epoch bit, which is 0 after reset, and sends it with every instruction. It flips the bit in the cycle it accepts a ``RESP_TRAP`` response. The unit keeps its own copy and flips it at the same handshake. ``dispatch_ready`` is low in every cycle in which a trap response is offered, so no dispatch is accepted in the cycle of the flip. An instruction whose epoch differs from the unit's copy is accepted and discarded without any effect and without a response. This lets a core whose dispatch register still holds a younger instruction when the trap arrives leave it there to be drained, instead of withdrawing it.

Response
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``resp_valid``
     - out
     - 1
     - A response is offered
   * - ``resp_ready``
     - in
     - 1
     - The core accepts it
   * - ``resp_kind``
     - out
     - 2
     - Kind, see below
   * - ``resp_data``
     - out
     - 64
     - Scalar result or new ``vl``
   * - ``resp_cause``
     - out
     - 5
     - Exception code of a trap
   * - ``resp_vstart``
     - out
     - VL_W
     - ``vstart`` of a trap
   * - ``resp_tval``
     - out
     - 64
     - ``xtval`` of a trap
   * - ``resp_vxsat``
     - out
     - 1
     - The instruction saturated, OR it into ``vxsat``

.. list-table:: Response kinds
   :header-rows: 1

   * - ``resp_kind``
     - Name
     - Meaning
   * - 0
     - ``RESP_DONE``
     - The instruction completed, or will complete without any further architectural event
   * - 1
     - ``RESP_SCALAR``
     - ``resp_data`` is the value for the destination x register
   * - 2
     - ``RESP_VL``
     - Fault-only-first load trimmed; ``resp_data`` is the new ``vl``
   * - 3
     - ``RESP_TRAP``
     - The instruction trapped, with ``resp_cause``, ``resp_vstart`` and ``resp_tval``

Fields that a kind does not use are zero. Every accepted instruction whose epoch matched gets exactly one response, and responses come in dispatch order. The unit holds ``resp_valid`` and the fields until ``resp_ready``. A slow core stalls the unit, but never loses or reorders a response.

A response is sent once the instruction can no longer trap and its result is known. For arithmetic instructions that is as soon as they are decoded, so ``RESP_DONE`` can arrive before the vector registers are written. The exceptions are the instructions that can set ``vxsat`` (``vsaddu``, ``vsadd``, ``vssubu``, ``vssub``, ``vsmul``, ``vnclipu``, ``vnclip``) and those that return a scalar, which respond only after they have executed, because the response carries ``vxsat`` or the value. Later vector instructions still see the new values, because the unit keeps register dependences itself. A load's response can arrive before its data has been read from memory, and a store's response before its data has been written. The memory ordering rules below say what the core must do about this.

Traps
^^^^^

.. list-table::
   :header-rows: 1

   * - ``resp_cause``
     - Exception
     - ``resp_vstart``
     - ``resp_tval``
   * - 2
     - Illegal instruction
     - The dispatched ``vstart``
     - The instruction bits
   * - 5
     - Load access fault
     - Index of the first faulting element
     - Virtual address, see below
   * - 7
     - Store access fault
     - Index of the first faulting element
     - Virtual address, see below
   * - 13
     - Load page fault
     - Index of the first faulting element
     - Virtual address, see below
   * - 15
     - Store page fault
     - Index of the first faulting element
     - Virtual address, see below

For a memory fault ``resp_tval`` is the virtual address of the first byte of the faulting access. When an element is split across two pages and the second page faults, it is the first byte on that second page. For segment accesses the element index counts segments, and the fault is the first in the order segment 0 field 0, segment 0 field 1, and so on.

When an instruction traps:

- An illegal instruction changes no state.
- A load or store that faults at element *i* has performed every active element before *i* (for segments, every field before the faulting field of segment *i*). Those elements are written to the destination registers or to memory exactly as without the fault. Every other byte of the destination registers keeps its old value. A store writes no byte of element *i* or later. A load may already have read the part of element *i* that lies before the faulting page, but reads nothing after element *i* and never writes element *i* to the register.
- Every instruction dispatched after the trapping one is discarded by the unit. It has no effect and gets no response. The core re-executes it after the trap handler, as for any trap.

A fault-only-first load that faults at element *i* > 0 does not trap. It performs the elements before *i*, responds with ``RESP_VL`` and ``resp_data`` = *i*, and leaves the bytes of later elements unchanged. A fault at element 0 traps as above. The element index counts from element 0 whatever ``vstart`` is, so a load dispatched with ``vstart`` > 0 whose first fault is at element ``vstart`` is trimmed to ``vl`` = ``vstart`` rather than trapping. For a segment load the index counts segments, and the fields of segment *i* that come before the faulting field are written.

Illegal instructions
^^^^^^^^^^^^^^^^^^^^

The unit raises an illegal-instruction trap for:

- an encoding that is not a Zve64x integer or fixed-point instruction, including every floating-point encoding and ``vsetvl``, ``vsetvli`` and ``vsetivli``;
- ``vill`` set, except for whole-register loads, stores and moves;
- a reserved ``vsew`` or ``vlmul``, a SEW above LMUL times 64, ``vl`` above VLMAX, an EEW above 64, an EMUL outside 1/8 to 8, or EMUL times fields above 8;
- a register group not aligned to its EMUL, and the register overlaps that RVV 1.0 forbids;
- ``vmulh``, ``vmulhu``, ``vmulhsu`` and ``vsmul`` at SEW 64, which Zve64x excludes;
- a nonzero ``vstart`` on any instruction that is not a load or store;
- an instruction of the subset that the unit does not yet execute (see Implemented instructions).

For the narrowing shifts and clips the destination may overlap the wide source group (``vs2``) only by starting on its lowest register, so ``vd`` equals ``vs2``. Every other overlap of the two, which RVV 1.0 reserves, raises an illegal-instruction trap, as a masked destination of v0 does. The narrow ``vs1`` group may overlap ``vd`` and ``vs2`` freely.

Whole-register moves (``vmv1r.v`` to ``vmv8r.v``) execute with ``vill`` set, as RVV 1.0 defines them independent of ``vtype``. Spike traps them in that case, so tests of them compare against the reference model only. A nonzero ``vstart`` on an arithmetic instruction is illegal here, which RVV 1.0 permits.

Illegal instructions are taken in order. Instructions dispatched after an illegal one are discarded like those after any other trap, and the unit may accept a few of them before ``dispatch_ready`` falls.

MMU
~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``mmu_req_valid``
     - out
     - 1
     - Translation request
   * - ``mmu_req_ready``
     - in
     - 1
     - The MMU accepts it
   * - ``mmu_req_vpn``
     - out
     - 27
     - Virtual page number, VA[38:12]
   * - ``mmu_req_store``
     - out
     - 1
     - The translation is for a store
   * - ``mmu_resp_valid``
     - in
     - 1
     - Answer to the outstanding request, one cycle, always accepted
   * - ``mmu_resp_ppn``
     - in
     - 44
     - PPN of the leaf entry
   * - ``mmu_resp_size``
     - in
     - 2
     - Page size: 0 is 4 KiB, 1 is 2 MiB, 2 is 1 GiB
   * - ``mmu_resp_readable``
     - in
     - 1
     - A load may use the page
   * - ``mmu_resp_writable``
     - in
     - 1
     - A store may use the page without changing the entry
   * - ``mmu_resp_fault``
     - in
     - 2
     - 0 none, 1 page fault, 2 access fault
   * - ``mmu_flush_valid``
     - in
     - 1
     - Flush request from the core
   * - ``mmu_flush_ready``
     - out
     - 1
     - The unit accepts the flush

The MMU is the core's, and it walks the page tables of the current privilege mode and ``satp``. The unit has at most one request outstanding. It raises ``mmu_req_valid`` for the next request no earlier than the cycle after the response. The response may come any number of cycles after the request is accepted. Access faults come from the MMU, and the unit has no memory map of its own.

``mmu_resp_readable`` means the leaf is readable (R, or X with MXR), A is set, and the privilege rules allow a load. ``mmu_resp_writable`` means W and D are both set and the privilege rules allow a store. For a superpage, the unit uses the low VPN bits of the address in place of the low PPN bits.

The unit translates virtual addresses whose bits 63 to 39 all equal bit 38. Any other address is a page fault at that element without an MMU request. A load on an entry that is not readable is a page fault. A store on an entry that is not writable sends a new request with ``mmu_req_store`` high, so an MMU that sets D in hardware can do so, and it faults only if that response reports a fault or is still not writable. A response with ``mmu_resp_fault`` = 1 gives the page-fault cause and 2 the access-fault cause of the access.

The core raises ``mmu_flush_valid`` after ``sfence.vma`` or a ``satp`` change and holds it until ``mmu_flush_ready``. The unit accepts it once no translation is in progress, and from then on translates only with entries loaded after the flush. Instructions accepted before the flush may already have translated some elements, so the core sends the flush only after every older vector memory instruction has responded if those must see the new mapping.

Invalidate
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``inval_valid``
     - in
     - 1
     - Invalidate request
   * - ``inval_ready``
     - out
     - 1
     - The unit accepts it
   * - ``inval_line``
     - in
     - 50
     - Physical line address, PA[55:6]
   * - ``inval_all``
     - in
     - 1
     - Invalidate every line, ``inval_line`` ignored

The line buffer is not coherent. The core sends the physical line address of each of its own stores, and of each coherence request from the system, on this port, and can drop every line at once. A vector load dispatched after the handshake never returns data held in the buffer before it.

Memory (AXI4 master)
~~~~~~~~~~~~~~~~~~~~

The port follows AMBA AXI4 with the signals listed below and no others. ``axi_awlock`` and ``axi_arlock`` are 0, ``axi_awcache`` and ``axi_arcache`` are 4'b0011, and ``axi_awprot`` and ``axi_arprot`` are 3'b000.

.. list-table::
   :header-rows: 1

   * - Channel
     - Signals
   * - AW
     - ``axi_awvalid``, ``axi_awready``, ``axi_awid``, ``axi_awaddr`` (56), ``axi_awlen``, ``axi_awsize``, ``axi_awburst``, ``axi_awlock``, ``axi_awcache``, ``axi_awprot``
   * - W
     - ``axi_wvalid``, ``axi_wready``, ``axi_wdata``, ``axi_wstrb``, ``axi_wlast``
   * - B
     - ``axi_bvalid``, ``axi_bready``, ``axi_bid``, ``axi_bresp``
   * - AR
     - ``axi_arvalid``, ``axi_arready``, ``axi_arid``, ``axi_araddr`` (56), ``axi_arlen``, ``axi_arsize``, ``axi_arburst``, ``axi_arlock``, ``axi_arcache``, ``axi_arprot``
   * - R
     - ``axi_rvalid``, ``axi_rready``, ``axi_rid``, ``axi_rdata``, ``axi_rresp``, ``axi_rlast``

.. list-table:: Transactions
   :header-rows: 1

   * - Property
     - Large
     - Small
   * - Read: one 64-byte line, line-aligned address
     - ARLEN 0, ARSIZE 6
     - ARLEN 3, ARSIZE 4
   * - Write: one 64-byte line, line-aligned address, byte strobes
     - AWLEN 0, AWSIZE 6
     - AWLEN 3, AWSIZE 4
   * - Burst type
     - INCR
     - INCR
   * - Read IDs
     - 0 to 47, each used by one read at a time
     - 0 to 15, each used by one read at a time
   * - Write ID
     - 0 for every write
     - 0 for every write

A write may carry strobes that are all zero on some beats. R beats of different IDs may come in any order and, on the small build, interleave. B responses come in order because every write uses ID 0. ``RRESP`` or ``BRESP`` of SLVERR or DECERR is an error.

The unit never has a read and a write of the same line outstanding together: a read of a line waits while a write to it awaits B, and a write waits while a read of it is accepted or outstanding. A read that waits, for a write of its line or for a free read ID, does not hold back hits or reads of other lines.

Status
~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``status_busy``
     - 1
     - An accepted instruction has not responded or has not yet written its destination registers, one of the two pending flags below is set, or the line buffer has still to drop a line after an invalidation or a write error. The vector registers hold their final values once it is low
   * - ``status_stores_pending``
     - 1
     - A vector store has an element not yet written to memory and acknowledged
   * - ``status_loads_pending``
     - 1
     - A vector load has a memory read not yet returned
   * - ``bus_error_valid``
     - 1
     - One-cycle pulse for each AXI transaction that ends with an error (a read with one or more error beats, or a write with an error B)
   * - ``bus_error_addr``
     - 56
     - Byte address of the line whose transaction failed
   * - ``bus_error_write``
     - 1
     - 1 for a write error, 0 for a read error

Counters
~~~~~~~~

``counter_value`` shows, one cycle after ``counter_index`` is presented, the 64-bit count selected by it. Counters are cleared by reset and wrap.

.. list-table::
   :header-rows: 1

   * - Index
     - Name
     - Counts
   * - 0
     - ``CNT_CYCLES``
     - Cycles since reset
   * - 1
     - ``CNT_INSTRUCTIONS``
     - Responses sent
   * - 2
     - ``CNT_UOPS``
     - Micro-ops committed
   * - 3
     - ``CNT_TRAPS``
     - Trap responses
   * - 4
     - ``CNT_LOOKUPS``
     - Line buffer lookups by indexed loads and by store writes. A load that waits is counted once.
   * - 5
     - ``CNT_HITS``
     - Lookups that hit a line, by a load or by a store
   * - 6
     - ``CNT_MISSES``
     - Indexed-load lookups that took a new read ID
   * - 7
     - ``CNT_JOINS``
     - Indexed-load lookups that joined an outstanding read
   * - 8
     - ``CNT_ALLOCATIONS``
     - Fills that allocated a line
   * - 9
     - ``CNT_EVICTIONS``
     - Lines evicted by a fill, an invalidation or a write error
   * - 10
     - ``CNT_NO_ALLOCATE``
     - Indexed fills delivered without allocating, other than those of ``CNT_ALL_PINNED``: the line was predicted nontemporal, the fill had an error, the line was invalidated while the read was outstanding, or the line was already held
   * - 11
     - ``CNT_ALL_PINNED``
     - Fills delivered without allocating because no line could be replaced
   * - 12
     - ``CNT_AXI_READS``
     - AR transfers
   * - 13
     - ``CNT_AXI_WRITES``
     - AW transfers
   * - 14
     - ``CNT_BUS_ERRORS``
     - AXI transactions that ended with an error, counted once each
   * - 15
     - ``CNT_TLB_MISSES``
     - MMU requests

The C header ``sw/kok_vpu.h`` gives these indices, the response kinds and the cause codes to software.

Trace
~~~~~

The trace port reports every allocation, hit and eviction of the line buffer, one cycle after it happens, on four slots. Each slot carries at most one event per cycle, and the fields of slot *s* are bits ``s*W`` to ``s*W+W-1`` of each signal, where *W* is the field width.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``trace_valid``
     - 4
     - Bit *s*: slot *s* holds an event in this cycle
   * - ``trace_kind``
     - 2 per slot
     - 0 allocation, 1 hit, 2 eviction
   * - ``trace_line``
     - 50 per slot
     - Physical line address, PA[55:6]
   * - ``trace_touch``
     - 16 per slot
     - Touch bitmap after the event, one bit per 32-bit word
   * - ``trace_temporal``
     - 1 per slot
     - Temporal bit after the event

.. list-table:: Slots
   :header-rows: 1

   * - Slot
     - Events
   * - 0
     - Evictions, by a fill, an invalidation or a write error
   * - 1
     - Allocations
   * - 2
     - Hits by indexed loads
   * - 3
     - Hits by stores

The events of one cycle always concern distinct lines, so a testbench may take the slots in any order. Per line, events come in the order they happen. No event is dropped, and the trace never stalls the unit.

A tour of a line runs from its allocation to its eviction. Its accesses are the indexed load whose miss read the line, every indexed load that joined that read, and every indexed load or store that hits the held line. An access sets the touch bits of the words it reads or writes (a word is written when any of its byte strobes is set). The temporal bit is set:

- at allocation, when the detection table marked the line temporal at its miss;
- by an access that touches a word already touched in the tour;
- by any second access in the tour, when the detection table did not hold the line at its miss.

An access is one line request of the load-store unit. A unit-stride, whole-register or mask store makes one request for the active bytes that one register writes in the line, and a segment store of any kind makes one request for each field of each active segment. Indexed loads, and strided and indexed stores that are not segment stores, take their active elements in groups, elements ``4k`` to ``4k+3`` of the instruction on the large build and one element on the small build. A request takes the next elements of one group, in element order, while they fall in one line. An indexed segment load groups the segments of each field in the same way. An element that crosses a line is split, and its part in the next line starts a new request. In a strided store, an element that shares a byte with an earlier element of the request also starts a new one.

The detection table holds the last 32 distinct lines evicted by a fill, each with its temporal bit at that eviction. A miss sees an eviction from the second cycle after it. An indexed load that misses a line the table marks nontemporal is answered without allocating.

An allocation carries the touch bits and temporal bit of the accesses up to the fill. The eviction event carries the final touch bitmap and temporal bit, from which a testbench classifies the tour: temporal when the temporal bit is set, spatial when more than one bit of the touch bitmap is set, which gives the four classes NTNS, NTS, TNS and TS.

A held line loses its temporal bit, with no trace event, after twice as many aging steps as the buffer has lines (64 on the large build, 16 on the small one) without being hit itself. An aging step is an indexed load that misses every line and every open MSHR and whose line the detection table holds. Its eviction event, or its next hit unless that hit sets the bit again, shows the bit clear. A hit or its own allocation starts the count again.

The trace counts agree with the counters: allocation events equal ``CNT_ALLOCATIONS``, eviction events ``CNT_EVICTIONS``, and hit events ``CNT_HITS``, over any interval that starts and ends with ``status_busy`` low.

Execution
---------

Registers and elements
~~~~~~~~~~~~~~~~~~~~~~

Register *r* holds VLENB bytes. Element *i* of a group at EEW *e* starting at register *r* occupies bytes ``i*e/8`` onwards of the group, where the group is the concatenation of registers *r*, *r*+1, and so on. Mask bit *i* is bit ``i mod 8`` of byte ``i/8`` of ``v0``.

An element is active when its index is at least ``vstart`` and below ``vl``, and either the instruction is unmasked or its mask bit is 1. Only active elements are written. Every other byte of a destination group, below ``vstart``, masked off or in the tail, keeps its old value. The unit treats tail-agnostic and mask-agnostic as undisturbed, which RVV allows. With ``vl`` = 0 or ``vstart`` >= ``vl``, an element-wise instruction changes no register and no memory, and responds with ``RESP_DONE``. ``vmv.x.s`` reads element 0 whatever ``vl`` is.

Memory accesses
~~~~~~~~~~~~~~~

Element *i* of an access at EEW *e* is at the following virtual address:

.. list-table::
   :header-rows: 1

   * - Access
     - Address of element *i*
   * - Unit-stride, fault-only-first, whole-register
     - ``rs1 + i*e/8``
   * - Mask (``vlm.v``, ``vsm.v``)
     - ``rs1 + i``, with EEW 8 and ``ceil(vl/8)`` elements
   * - Strided
     - ``rs1 + i*rs2``, with ``rs2`` signed, so zero and negative strides are allowed
   * - Indexed, ordered or unordered
     - ``rs1 + index[i]``, the index being element *i* of ``vs2`` at the index EEW, zero-extended to 64 bits

Addresses wrap at 64 bits. Elements need not be aligned. An element that crosses a page boundary is split, and each part is translated and checked on its own. Masked-off elements and elements outside ``vstart`` to ``vl`` access no memory and cannot fault, so a fully masked access sends nothing to memory. Whole-register accesses ignore ``vtype`` and are unmasked.

The first fault in element order ends the instruction. Its ``vstart`` is the faulting element, and ``tval`` is the faulting address, which is the first byte on the new page when the faulting part of a split element starts there. A fault-only-first load that faults past element 0 responds with the trimmed ``vl`` and no trap.

Every memory access, including one that the line buffer serves, reads or writes the same bytes as a sequence of single-element accesses in element order would, with the ordering rules below.

Memory ordering
~~~~~~~~~~~~~~~

Every active byte of a committed store is written to memory once, and no other byte is written. The one exception is an indexed store whose elements write the same bytes of one line: they may be merged into one write that carries the later element's bytes, so the earlier bytes never reach memory. The unit keeps the order of its own accesses where they meet on one address:

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - A vector store, then a vector load of overlapping bytes
     - The load returns the store's data
   * - A vector load, then a vector store of overlapping bytes
     - The load returns the data from before the store
   * - Two vector stores of the same bytes
     - The younger store's data remains
   * - Elements of one store with the same address
     - Performed in element order, for ordered and unordered indexed stores alike, so the highest-numbered active element's data remains. Elements in one line may be merged into one write that carries the later element's bytes
   * - Elements of one load with the same address, or two loads of one line
     - Free order, and no difference is visible because the unit writes nothing in between
   * - An AXI read and write of one line
     - Never outstanding together
   * - A read error
     - Every byte that a load takes from a line whose read returned an error on any beat is written as zero, the instruction completes normally, and ``bus_error_valid`` reports the line
   * - A write error
     - Memory holds whatever the subordinate kept, the line buffer drops its copy of the line, and ``bus_error_valid`` reports it. The store has already responded, so no trap is raised

The core's own accesses are ordered against the unit's by the core, using the status port:

- Before a scalar load that may overlap an older vector store, the core waits for that store's response and then until ``status_stores_pending`` is low.
- Before a scalar store that may overlap an older vector load or store, the core waits for that instruction's response and then until both ``status_loads_pending`` and ``status_stores_pending`` are low. It then performs the store, and sends its line address on the invalidate port before it dispatches the next vector load.

The pending flags cover every vector memory instruction from the cycle after its response at the latest, until its last read has returned or its last write has been acknowledged. An instruction that has been dispatched but has not responded may not yet be counted, which is why the core waits for the response first.
- A fence waits until ``status_busy`` is low.

Implemented instructions
~~~~~~~~~~~~~~~~~~~~~~~~

The unit executes the following instructions today. Every other legal Zve64x instruction raises an illegal-instruction trap until it is added to this table.

.. list-table::
   :header-rows: 1

   * - Group
     - Instructions
     - Forms
   * - Unit-stride loads
     - ``vle8.v``, ``vle16.v``, ``vle32.v``, ``vle64.v``, ``vlseg2e8.v`` to ``vlseg8e64.v``
     - masked or unmasked, ``nf`` = 0 to 7
   * - Unit-stride stores
     - ``vse8.v``, ``vse16.v``, ``vse32.v``, ``vse64.v``, ``vsseg2e8.v`` to ``vsseg8e64.v``
     - masked or unmasked, ``nf`` = 0 to 7
   * - Fault-only-first loads
     - ``vle8ff.v`` to ``vle64ff.v``, ``vlseg2e8ff.v`` to ``vlseg8e64ff.v``
     - masked or unmasked, ``nf`` = 0 to 7
   * - Whole-register loads and stores
     - ``vl1re8.v`` to ``vl8re64.v``, ``vs1r.v`` to ``vs8r.v``
     - every register count
   * - Mask loads and stores
     - ``vlm.v``, ``vsm.v``
     -
   * - Strided loads and stores
     - ``vlse8.v`` to ``vlse64.v``, ``vsse8.v`` to ``vsse64.v``, and their segment forms
       ``vlsseg*``, ``vssseg*``
     - masked or unmasked, ``nf`` = 0 to 7
   * - Indexed loads and stores
     - ``vluxei*.v``, ``vloxei*.v``, ``vsuxei*.v``, ``vsoxei*.v``, index EEW 8 to 64, and their
       segment forms ``vluxseg*``, ``vloxseg*``, ``vsuxseg*``, ``vsoxseg*``
     - masked or unmasked, ``nf`` = 0 to 7
   * - Add and subtract
     - ``vadd``, ``vsub``, ``vrsub``
     - .vv, .vx, .vi where RVV defines them
   * - Logic
     - ``vand``, ``vor``, ``vxor``
     - .vv, .vx, .vi
   * - Shifts
     - ``vsll``, ``vsrl``, ``vsra``
     - .vv, .vx, .vi
   * - Minimum and maximum
     - ``vminu``, ``vmin``, ``vmaxu``, ``vmax``
     - .vv, .vx
   * - Merge and move
     - ``vmerge``, ``vmv.v``
     - .vvm, .vxm, .vim and .v.v, .v.x, .v.i
   * - Scalar moves
     - ``vmv.x.s``, ``vmv.s.x``
     - sign-extended element 0 of vs2 at SEW, and element 0 of vd from rs1
   * - Add with carry and subtract with borrow
     - ``vadc``, ``vsbc``, ``vmadc``, ``vmsbc``
     - .vvm, .vxm, .vim and the unmasked carry-out forms where RVV defines them
   * - Compares
     - ``vmseq``, ``vmsne``, ``vmsltu``, ``vmslt``, ``vmsleu``, ``vmsle``, ``vmsgtu``, ``vmsgt``
     - .vv, .vx, .vi where RVV defines them
   * - Mask logical
     - ``vmand``, ``vmnand``, ``vmandn``, ``vmxor``, ``vmor``, ``vmnor``, ``vmorn``, ``vmxnor``
     - .mm
   * - Element index
     - ``vid.v``
     -
   * - Widening add and subtract
     - ``vwaddu``, ``vwadd``, ``vwsubu``, ``vwsub``
     - .vv, .vx, .wv, .wx, masked or unmasked
   * - Widening multiply and multiply-add
     - ``vwmulu``, ``vwmul``, ``vwmulsu``, ``vwmaccu``, ``vwmacc``, ``vwmaccsu``, ``vwmaccus``
     - .vv, .vx where RVV defines them, masked or unmasked
   * - Integer extension
     - ``vzext.vf2``, ``vzext.vf4``, ``vzext.vf8``, ``vsext.vf2``, ``vsext.vf4``, ``vsext.vf8``
     - masked or unmasked, at every SEW and LMUL where the source EEW is at least 8
   * - Fixed point
     - ``vsaddu``, ``vsadd``, ``vssubu``, ``vssub``, ``vaaddu``, ``vaadd``, ``vasubu``, ``vasub``, ``vssrl``, ``vssra``, ``vsmul``
     - .vv, .vx, .vi where RVV defines them, every ``vxrm``
   * - Multiply and multiply-add
     - ``vmul``, ``vmulh``, ``vmulhu``, ``vmulhsu``, ``vmacc``, ``vnmsac``, ``vmadd``, ``vnmsub``
     - .vv, .vx
   * - Divide and remainder
     - ``vdivu``, ``vdiv``, ``vremu``, ``vrem``
     - .vv, .vx
   * - Register gather
     - ``vrgather``, ``vrgatherei16``
     - .vv, .vx, .vi where RVV defines them, an index at or past VLMAX gives zero
   * - Slides
     - ``vslideup``, ``vslidedown``, ``vslide1up``, ``vslide1down``
     - .vx, .vi where RVV defines them
   * - Compress
     - ``vcompress``
     - .vm
   * - Reductions
     - ``vredsum``, ``vredand``, ``vredor``, ``vredxor``, ``vredminu``, ``vredmin``, ``vredmaxu``, ``vredmax``, ``vwredsumu``, ``vwredsum``
     - .vs, masked or unmasked, the destination may overlap the source group
   * - Mask population and prefix
     - ``vcpop.m``, ``vfirst.m``, ``vmsbf.m``, ``vmsif.m``, ``vmsof.m``, ``viota.m``
     - masked or unmasked, ``vcpop.m`` and ``vfirst.m`` answer with a scalar
   * - Whole-register moves
     - ``vmv1r.v``, ``vmv2r.v``, ``vmv4r.v``, ``vmv8r.v``
     - legal with vill set, evl elements

Model-checked rules
~~~~~~~~~~~~~~~~~~~

The ordering rules above were checked with Rumur on a message-level model of the load-store unit, the line buffer and memory (``make model``). The model has two memory lines of two words each, two read IDs, two buffer lines, three vector memory instructions of any mix and one scalar store with its invalidation. It checks that every load returns exactly the program-order value of each word it reads, that every store is written once, that a read and a write of one line are never outstanding together, that a resident line always matches memory or a write in flight, and that every instruction completes from every reachable state.

Writing the model settled three points that the rules above depend on:

- A read that the line buffer has accepted but not yet sent does not hold back a write of its line that is already on the bus. It waits for that write's B instead. A write that is not yet on the bus waits for every accepted read of its line, including a younger read of other bytes. This cannot deadlock, because such a read waits only for writes that are already on the bus.
- A store write is passed to the line buffer only after every older load has had its line requests accepted. Without this rule the model finds the case where a younger store overtakes a waiting older load of the same address.
- After a write error the contents of the line in memory are whatever the subordinate kept, so no later load of that line is checked against program order.

The model leaves out byte masks finer than a word, the cycle-level lookup pipeline with its pins and victim choice, the detection table's capacity, and reset.
