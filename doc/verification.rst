Verification
============

Harness
-------

``kok_sim`` is a C++ Verilator harness that plays the scalar core around ``kok_vpu``. It reads a test program's ELF and the Spike commit log of that program, issues every vector instruction of the log on the dispatch port, and models the memory, the MMU and the core's side of every other port. Every response, register and stored byte is checked against both Spike and the transaction-level reference model. It is built by ``make sim`` into ``build/$(BUILD)/kok_sim`` from the build's file list and ``rtl/checks.f``, with assertions on and with every register and memory starting from a random value chosen by the seed.

Commit logs
~~~~~~~~~~~

The log must be written by Spike with both ``-l`` and ``--log-commits``, because trap records and instructions that trap as illegal appear only in the instruction trace. Spike runs at the build's VLEN:

.. code-block:: sh

   spike --isa=rv64im_zicsr_zve64x_zvl1024b -l --log-commits --log=X.commits X.elf

The small build uses ``zvl256b``. Spike needs ``dtc`` from the Debian package ``device-tree-compiler``. A log without both kinds of line is refused. The end of the log is the end of the test, and a program that links a ``tohost`` symbol must have written 1 to it on Spike, or the run fails.

From the log the harness tracks the x registers, ``vtype``, ``vl``, ``vstart``, ``vxrm``, ``satp``, the privilege mode and the SUM and MXR bits of ``mstatus``. A vector instruction is any OP-V instruction other than ``vsetvl``, ``vsetvli`` and ``vsetivli``, and any LOAD-FP or STORE-FP instruction with a vector width. It is dispatched with the values the core held before it, with ``rs1`` only where the instruction has a scalar ``rs1`` operand and ``rs2`` only for strided accesses.

Playing the core
~~~~~~~~~~~~~~~~

The harness follows the core's rules of the interface specification:

- A random gap of zero to four cycles is left between dispatches.
- After a fault-only-first load, or an instruction that traps on Spike or in the model, nothing more is dispatched until its response. After a trap response the harness goes on with the next instruction of the log, as a handler that skips the instruction would.
- After an instruction that returns a scalar (``vmv.x.s``, ``vcpop.m``, ``vfirst.m``), later vector instructions are dispatched at once, with the x register values from the log, so the unit works on behind a scalar result that is still owed. With ``--scalar-wait`` nothing is dispatched until that response, as for a core that uses the result in its next instruction.
- The epoch bit flips when a trap response is accepted. After an instruction that the model predicts to trap, one or two younger instructions from later in the log are sometimes offered with the old epoch (``--no-wrong-path`` turns this off). They must have no effect and get no response. ``dispatch_ready`` must be low in every cycle in which a trap response is offered, so such an instruction is never accepted together with the trap response.
- A scalar store waits for the responses of the older vector memory instructions, and then until ``status_loads_pending`` and ``status_stores_pending`` are both low in a cycle after the last of those responses. The harness does not track which addresses overlap, so it waits for every older vector memory instruction. The store is then applied to memory, and its line address is sent on the invalidate port before the next vector instruction.
- Before a vector memory instruction whose ``satp``, privilege mode, SUM or MXR differs from the MMU's, and after ``sfence.vma``, the harness waits until the unit is idle and sends a flush.
- A read of ``vxsat`` or ``vcsr`` by the core waits for every older response, and the value Spike read must equal the OR of the ``resp_vxsat`` bits since the last write of ``vxsat``.

Reset is held for eight cycles at the start. A ``vadd.vv`` with ``vl`` = 0, an ``inval_all`` request and an MMU flush are offered from the first cycle after reset, so each is taken in the first cycle its port allows. The probe must get ``RESP_DONE``. With ``--reset-at``, reset is raised again at that cycle for 4 to 12 cycles, memory is reloaded, the model is reset, and the program runs again from the start. The probe is offered again after this reset. The run fails if the program ends before that cycle, or if the unit is idle at that cycle with no AXI transaction outstanding, because such a reset would not be in mid-traffic. The cycle is printed with what was outstanding. ``--reset-cycles`` sets the length of this reset, down to a single cycle, because the interface sets no minimum. With ``--reset-on-mmu-hold`` the reset waits from its cycle until an MMU request has been offered and refused in the cycle before, so reset meets a held request.

In every cycle with ``rst`` high, the first included, no handshake valid or ready output may be high (``dispatch_ready``, ``resp_valid``, ``mmu_req_valid``, ``mmu_flush_ready``, ``inval_ready`` and the AXI valids and readies). ``trace_valid`` and ``bus_error_valid`` have no ready and may still report an event of the cycle before the reset, so they are checked from the second cycle of a reset on.

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - What
     - When
     - Against
   * - Response kind, data, cause, ``vstart``, ``tval`` and ``vxsat``
     - Every response
     - Model prediction, and Spike's trap record, x register write, trimmed ``vl`` and ``vxsat`` write
   * - Unused response fields are zero
     - Every response
     - Interface specification
   * - Model registers, model response and model memory
     - Every dispatch
     - Spike
   * - All 32 vector registers, read through the backdoor
     - Step mode after every instruction, stream mode at every idle point and after every trap, and at the end
     - Model and Spike
   * - Every memory page written since the last check
     - Same as registers
     - Model memory
   * - Every byte stored on Spike since the last check
     - Same as registers
     - AXI memory
   * - Counters 0, 1, 3, 12, 13, 14 and 15
     - End of the run
     - Harness counts, with counter 14 equal to the number of failed transactions
   * - Outputs and ready signals during reset and register zeroing
     - Reset
     - Interface specification
   * - Payload held until accepted on AR, AW, W, response and MMU request
     - Every cycle
     - Interface specification
   * - Burst length, size, type, alignment, ID range, IDs not reused, WLAST, writes outstanding, read and write of one line never outstanding together
     - Every AXI transfer
     - Interface specification
   * - One MMU request outstanding, none raised in the cycle of a response, flush accepted only with no translation in progress
     - Every cycle
     - Interface specification
   * - ``dispatch_ready`` low while a trap response is offered
     - Every cycle
     - Interface specification
   * - Pending flags high while a read or write is on the bus, once every vector memory instruction has responded in an earlier cycle
     - Every cycle
     - AXI model
   * - Exactly one bus error pulse for each failed transaction, naming its line and direction
     - Every pulse and end of the run
     - AXI model
   * - Assertions of the design
     - Every cycle
     - Checker modules of ``rtl/checks.f``
   * - Trace hits and evictions follow an allocation, the touch bitmap only grows within a tour
     - Every trace event
     - Interface specification
   * - An eviction traced without an allocation beside it, which is a drop, comes with ``status_busy`` high in its cycle
     - Every trace event
     - Interface specification, and the microarchitecture for fills and drops never sharing a cycle
   * - Traced allocations, hits and evictions equal counters 8, 5 and 9, and every traced eviction is classified as a tour
     - End of the run
     - Interface specification
   * - Every byte carries as many strobes in completed AXI writes as the model's stores write it, once per active element. A byte that k elements of one indexed store write may carry 1 to k strobes, because the interface lets those elements merge. Writes answered with an error count as well, and the counts start again at a reset
     - Every idle point and the end of the run
     - Model
   * - No AR or AW while a region named by ``--mark-no-memory`` is open
     - Every cycle
     - Program
   * - At least one AR or AW in a region named by ``--mark-memory``, so the no-memory check of a neighbouring region is seen to be live
     - End of the region
     - Program

Registers are read through ``dv/sim/kok_backdoor.sv``, which ``sim.mk`` compiles into every build with ``KOK_SIM_BACKDOOR`` defined. It is bound into ``kok_vpu`` and reads each architectural register through the rename map from the lane banks. A build in which the scope ``TOP.kok_vpu.u_backdoor`` is missing fails at the first comparison.

A response can arrive before the instruction has written its registers, but ``status_busy`` stays high until every accepted micro-op has written them, so the registers must equal the model's at every idle point, with no grace cycles.

The top-level checker asserts that no valid or ready output of a handshake is high while ``rst`` is high (``a_no_handshake_in_reset``), which covers the first cycle of a reset, before its clock edge. A reset may last a single clock edge, so checker properties that sample the previous cycle at their start are disabled in the first cycle after a reset. Their sample was taken before the reset edge had cleared anything.

Simulation time is the cycle number, so an assertion message of the design names the cycle. The first failed assertion ends the run with ``kok_sim: FAIL`` at that cycle. With ``+verilator+error+limit+N`` the run goes on past the first N-1 failed assertions, which is useful for seeing whether a failed assertion also corrupts data.

Measured regions
~~~~~~~~~~~~~~~~

A program marks a region with the hint ``slti x0, x0, N`` (N from 1 to 2047) and closes it with ``slti x0, x0, 0``. The harness waits for the unit and the AXI model to go idle at each mark, leaves no gap between the dispatches of the region, and measures it from its first dispatch to the last cycle in which a response was owed or ``status_busy`` was high. A region prints its cycles, instructions, AXI reads and R-channel use. It also prints the cycles from the first micro-op that leaves an issue queue to the last register write in lane 0, which the backdoor reads from the issue unit and the banks. Every lane writes in the same cycle.

Each ``--mark-`` option that sets a limit on a figure prints a line that starts with ``figure`` and the figure's name, which is the option without ``--mark-`` and the region (``min-read:1``, ``gather:20``). The line ends in ``met``, ``missed`` or, for a gather target of 0, ``for information``. A missed figure fails the run, but the run still goes on to its end with every other check, and its closing line names each missed figure (see below). ``make test`` shows every figure line. The hit rate of a range counts lookups of its lines: trace hits, AR transfers and joins. Joins are taken from counter 7, which the harness samples every cycle, so a program must give a range only where no other line can be joined. ``a0`` holds the first virtual address of the range and ``a1`` its length at the mark.

Memory and MMU models
~~~~~~~~~~~~~~~~~~~~~

The AXI subordinate returns the first R beat or the B response no earlier than ``--l2-latency`` cycles after AR or AW. Among reads whose latency has elapsed, it picks one at random for every beat, so reads of different IDs return out of order and, on the small build, interleave. B responses come in order. ``--backpressure`` is the probability that AWREADY, WREADY, ARREADY, ``resp_ready`` and ``mmu_req_ready`` are low in a cycle, and that a new R beat or B response is held back.

``--resp-stall P:N`` stalls the response port alone. When a response is offered for the first time, ``resp_ready`` is held low for the next N cycles with probability P, on top of any ``--backpressure``. The unit must hold the response and its fields for the whole stall and keep accepting younger instructions until its own queues fill. The cross-lane programs use it on ``vcpop.m`` and ``vfirst.m``, and ``stream`` on ``vmv.x.s``.

Error injection works per line, so that the reference model can see the same memory. With ``--rerr-rate`` P, a fraction P of lines answer every read with SLVERR and random data, and the model reads zeros from them. With ``--werr-rate`` P, a fraction P of lines answer every write with SLVERR and keep their old contents, and the model's writes to them are dropped. Spike's values no longer apply once the model has touched such a line or an error response has been sent, so the Spike checks stop there and the closing line says so.

The MMU walks the program's own Sv39 tables in the AXI memory with the reference model's walker. It accepts a request when it has none outstanding and answers one to eight cycles later. ``--flush-rate`` P raises a flush, and separately an invalidate, with probability P in any cycle until the program has ended and the unit is idle, so that no eviction follows the closing read of the counters. Half of the invalidates are ``inval_all`` and half name the line of the latest AR, so they meet reads in flight and lines just filled.

Options
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Option
     - Default
     - Meaning
   * - ``--elf F``
     - required
     - Program, loaded at its physical addresses
   * - ``--commits F``
     - required
     - Spike log of the same program
   * - ``--mode step|stream``
     - stream
     - Step waits for the unit to go idle and compares after every instruction
   * - ``--ref both|model``
     - both
     - With ``model``, Spike only supplies the program flow and operands, and every check is against the model. It is meant for programs where the unit and Spike rightly differ, such as instructions the unit does not yet execute.
   * - ``--l2-latency N``
     - 40
     - Cycles from AR or AW to the first R beat or B
   * - ``--backpressure P``
     - 0
     - Probability that a ready or valid of the harness is held low
   * - ``--seed S``
     - 1
     - Seeds the harness and the unit's initial state
   * - ``--mem BASE:SIZE``
     - 0x80000000:0x80000000
     - Physical memory, as given to Spike with ``-m``. A page whose physical address lies outside it gives an access fault on translation
   * - ``--max-cycles N``
     - 5000000
     - Cycle watchdog, reaching it is a failure
   * - ``--rerr-rate P``
     - 0
     - Fraction of lines whose reads fail
   * - ``--werr-rate P``
     - 0
     - Fraction of lines whose writes fail
   * - ``--flush-rate P``
     - 0
     - Probability of a random MMU flush and of a random invalidate in a cycle
   * - ``--reset-at N``
     - none
     - Reset again at cycle N and rerun the program
   * - ``--reset-cycles N``
     - 4 to 12
     - Length of the reset of ``--reset-at``, from 1
   * - ``--reset-on-mmu-hold``
     - off
     - The reset of ``--reset-at`` waits for an MMU request that the harness holds
   * - ``--mmu-stall P:N``
     - none
     - Hold ``mmu_req_ready`` low for N cycles after a fraction P of the MMU requests are first offered
   * - ``--no-wrong-path``
     - off
     - Offer no younger instructions after a trap
   * - ``--resp-stall P:N``
     - none
     - Hold ``resp_ready`` low for N cycles after a fraction P of the responses are first offered
   * - ``--scalar-wait``
     - off
     - Dispatch nothing while a scalar result is owed
   * - ``--full-isa``
     - off
     - The model executes every Zve64x instruction it knows, so a program of instructions the unit does not execute yet fails on the unit's trap
   * - ``--mark-max-cycles N:C``
     - none
     - Figure ``max-cycles:N``: region N must take at most C cycles
   * - ``--mark-max-exec N:C``
     - none
     - Figure ``max-exec:N``: region N must take at most C cycles from the first micro-op that leaves an issue queue to the last register write, both cycles counted
   * - ``--mark-max-of N:M``
     - none
     - Figure ``max-of:N``: region N must take no more cycles than region M
   * - ``--mark-max-exec-of N:M``
     - none
     - Figure ``max-exec-of:N``: region N must take no more cycles from its first issue to its last register write than region M, which must close before it
   * - ``--mark-min-read N:F``
     - none
     - Figure ``min-read:N``: the load bytes of region N must be at least a fraction F of the read-port bound, which is one AXI data beat per cycle
   * - ``--mark-gather N:L[:S]``
     - none
     - Figure ``gather:N``: active elements of indexed loads per cycle in region N must reach L on the large build and S on the small one (L when S is not given). A target of 0 reports the figure for information only
   * - ``--mark-hit-rate N:F``
     - none
     - Figure ``hit-rate:N``: the line buffer hit rate of the address range named at the mark of region N must reach F
   * - ``--mark-no-memory N``
     - none
     - Region N must see no AR or AW
   * - ``--mark-memory N``
     - none
     - Region N must see at least one AR or AW
   * - ``--keep-going``
     - off
     - Print up to 20 errors instead of stopping at the first
   * - ``--vcd F``
     - none
     - Waveform file, from a model built with ``make sim SIM_TRACE=1`` (remove ``build/<build>/kok_sim`` first)
   * - ``--stats``
     - off
     - Print counters, cycles, elements per cycle, tour classes and register comparisons
   * - ``+verilator+...``
     - none
     - Passed to the Verilator context, for example ``+verilator+error+limit+N``

``kok_sim`` prints one closing line and exits with a status that tells the outcomes apart.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Closing line
     - Exit status
     - Outcome
   * - ``kok_sim: PASS``
     - 0
     - Every check passed and every figure met its target
   * - ``kok_sim: MISSED`` and the names of the missed figures
     - 3
     - Every check passed, but the named figures missed their targets
   * - ``kok_sim: FAIL`` and the first failure
     - 1
     - A check failed, whatever the figures
   * - ``kok_sim: FAIL`` and the option
     - 2
     - A bad command line

A response that does not arrive within 200,000 cycles of the last one is a failure as well.

With ``--stats`` the elements per cycle are the active elements of all non-trapping instructions divided by the cycles from the first dispatch to the last response. A tour counts as temporal when its eviction carries the temporal bit and as spatial when more than one word of the touch bitmap is set.

Reference model
---------------

The reference model is a transaction-level C++ model of the unit, written from the interface specification without reference to the RTL. It executes one dispatched instruction at a time, in program order, and returns the response the unit must give. Its state is the 32 vector registers. Memory is reached through a ``PhysMem`` object supplied by the caller, and every element address is translated through an ``Sv39`` walker over the same memory. The harness gives the model its own copy of memory, so the model's stores can be compared with the unit's.

.. list-table::
   :header-rows: 1

   * - Call
     - Meaning
   * - ``Model(Config{vlen}, mem, mmu)``
     - Model of one build, registers zero
   * - ``reset()``
     - Clears every register, as a reset of the unit does
   * - ``execute(Dispatch)``
     - Executes one instruction with the dispatched scalar operands and CSR values, returns its ``Response``
   * - ``vreg(r)``
     - The VLENB bytes of register *r*
   * - ``set_vreg(r, bytes)``
     - Loads a register, for checkers that start from a known state
   * - ``set_full_isa(true)``
     - Accepts every Zve64x instruction the model executes, not only the implemented list
   * - ``Sv39::set_satp``, ``set_mode``, ``walk(vpn, store)``
     - Page walk for the MMU port, with the result fields of ``mmu_resp_*``

The model follows these rules of the specification:

- An instruction outside the implemented list traps as illegal, so the model predicts the traps of the unit as it is today. The other illegal cases are checked in the same way for every instruction the model knows. An illegal instruction changes nothing and reports the dispatched ``vstart`` and the instruction bits.
- Tail and masked-off elements, and elements below ``vstart``, are left undisturbed whatever ``vta`` and ``vma`` say.
- Elements are accessed in element order (segment, then field). An element that crosses a 4 KiB boundary is split, and each part is translated on its own. The first part that faults ends the instruction with ``vstart`` at that element and ``tval`` at the first byte of that part, after every earlier element has been performed.
- A fault-only-first load that faults past element 0 returns ``RESP_VL``, and a fault at element 0 traps.
- ``vrgather`` and ``vrgatherei16`` indices at or past VLMAX read zero, and the ``.vx`` index and slide offsets are the whole 64-bit ``rs1``. Reductions read every source before they write ``vd``, so ``vd`` may lie inside the ``vs2`` group or equal ``vs1``, and with ``vl`` = 0 they write nothing. Whole-register moves take one, two, four or eight registers, and the other counts are reserved.
- An address whose bits 63 to 39 differ from bit 38 is a page fault without a walk.

The walker follows the privileged specification for Sv39 with hardware A and D updates absent, as Spike does by default. A clear A bit, or a store to a page whose D bit is clear, is a page fault. ``readable`` is R (or X with MXR) and A, ``writable`` is W and D, and the U bit is checked against the privilege mode and SUM. In M mode, or with ``satp`` in Bare mode, the translation is the identity with 4 KiB pages. ``PhysMem::accessible`` marks physical holes, and a walk that reads a page table entry in a hole, or whose leaf maps a hole, gives an access fault.

The model already executes the rest of the Zve64x integer and fixed-point set: widening, narrowing and extension, compares and carries, saturating, averaging and scaling arithmetic, multiply, multiply-add and divide, reductions, mask operations, slides, gathers, compress, scalar and whole-register moves, and strided, indexed, segment, whole-register, mask and fault-only-first accesses. The top-level tests use only the implemented list.

Self-test and replay
~~~~~~~~~~~~~~~~~~~~

``make unit-model`` runs three checks and closes with one line that sums them. First ``dv/model/selftest.cpp`` checks the model against hand-computed cases at both VLENs: Sv39 walks (page sizes, A and D, U with and without SUM, MXR, reserved encodings, misaligned superpages, holes, M mode and Bare), every implemented arithmetic form, the illegal cases, unit-stride loads and stores with masks and ``vstart``, faults at a later element with the earlier elements kept, elements split across pages mapped apart, non-canonical addresses and fault-only-first trimming. A second group covers the other access forms with elements that straddle lines and pages, which Spike cannot check: strided loads and negative-stride stores, gathers with an index EEW below the data EEW, a gather fault on the second page of a split element, ordered scatters with repeated addresses, segment loads and stores that fault in field 1 of a segment, fault-only-first segments, whole-register accesses with ``vill`` set and from a nonzero ``vstart``, the ``evl`` of mask loads, and the illegal forms of index EMUL, segment overlap and field count. A third group, worked by hand from RVV 1.0, covers the cross-lane instructions (gather indices at and past VLMAX and a 64-bit ``.vx`` index, slides by VLMAX - 1 and by 2^64 - 1, compress, a reduction into its own ``vs2`` group, masked reductions with every element off, into v0 and at ``vl`` = 0, widening sums, ``vcpop.m`` and ``vfirst.m`` with and without a mask, the mask prefix operations and ``viota`` with inactive set bits, whole-register moves with ``vill`` set), widening, narrowing and extension (clips in two rounding modes with ``vxsat``, the overlaps that RVV allows and forbids, EEW above 64 and below 8), and strided and indexed segments of every field count with their illegal forms. A seeded part compares random masked ``vadd.vv`` against a direct computation. Then every top-level test program is replayed against its Spike log, as ``make tests-replay`` does. Last, four random programs of 1,500 steps drawn from the whole Zve64x integer and fixed-point set (``random_program.py --full``) are replayed with the full set accepted. They cover every arithmetic group named above and the strided, segment, whole-register, mask and fault-only-first accesses, with random ``vxrm``. Indexed accesses are covered by the random memory programs ``rmem_1`` to ``rmem_4`` (see Random programs), which are replayed among the test programs. ``vwmaccus`` and the ``.wx`` widening forms are generated only in the ``rgen_widen`` streams, which are replayed among the test programs. The self-test also checks the element arithmetic against values worked by hand from RVV 1.0: rounding in each ``vxrm`` mode, averaging, saturation and ``vxsat``, ``vsmul``, the clips, high-half multiplies, multiply-adds, division by zero and overflow, widening with mixed signs, carries, compares and reduction steps.

``kok_replay`` (``dv/model/replay.cpp``) replays a Spike log through the model. It loads the ELF, follows the x registers, vector CSRs, ``satp``, ``mstatus`` and privilege mode from the log, applies scalar stores to its memory, and executes every vector instruction on the model. For each one it compares the registers Spike wrote, the bytes stored, a scalar result and a trimmed ``vl``. An instruction that traps on Spike is found when the trap handler reads ``mepc``, and its cause, ``vstart`` and ``tval`` (read by the handler before ``mepc``) are compared with the model's trap. ``make tests-replay`` runs it on every test program.

Test plan
---------

Top-level test programs are assembly files in ``dv/tests/cases``, built by ``make tests`` into ``tests/<name>.elf`` and run on Spike at the build's VLEN into ``tests/<name>.commits``. Spike runs with ``-l --log-commits`` and an instruction limit, and a program passes on Spike only if it reaches ``tohost`` with a pass code and its log holds vector instructions. The logs are rebuilt when ``BUILD`` changes to a build with another VLEN. ``dv/tests/tests.list`` names each run with its ``kok_sim`` options.

``dv/tests/known_failing.list`` holds the target figures that are known to be missed. An entry names the test, the build (``large`` or ``small``), the figure (``min-read:1``) and the reason. A run is reported as known failing, and does not fail ``make test``, only when it closes with ``kok_sim: MISSED`` and every figure it names is listed for that test on the build under test. Every other outcome fails ``make test``: a crash, a time-out, a failed check or assertion, and a missed figure that is not listed for that build. The runner points out a listed figure that a run meets and an entry that no run of its test measured, and fails on an entry without a build, figure or reason.

Program environment
~~~~~~~~~~~~~~~~~~~

``common/crt.S`` builds the page tables, enables vectors and enters S mode with Sv39 on. Every page maps to the same physical address with A and D set, except the special pages below.

.. list-table::
   :header-rows: 1

   * - Virtual address
     - Mapping
   * - 0x80000000 to 0x801FFFFF
     - 4 KiB pages, program, tables and stack
   * - 0x801FB000
     - 4 KiB page mapped to physical 0x40000000, where Spike has no memory, so access faults
   * - 0x801FD000
     - A clear, every access page faults
   * - 0x801FE000
     - Read only, stores page fault
   * - 0x801FF000
     - Not valid
   * - 0x80200000 to 0x807FFFFF
     - 2 MiB pages, test data (``DATA_BASE``), where the linker places the section ``.testdata``

The M-mode handler records and skips illegal-instruction, misaligned, page-fault and access-fault traps. It keeps a count and the last cause, ``tval`` and ``vstart``, clears ``vstart`` and returns to the next instruction, so a program can check its own traps with ``EXPECT_TRAPS``, ``EXPECT_CAUSE`` and ``EXPECT_VSTART`` and go on. The test ends with an ``ecall`` to M mode, which writes the result to ``tohost``.

A program that sets ``demand_paging`` to a nonzero value gets page faults in the 4 KiB region resolved instead: the handler writes a leaf for the faulting page, runs ``sfence.vma``, counts the trap and returns to the same instruction with ``vstart`` kept, so the instruction resumes from the faulting element. It reads ``vstart`` and ``mepc`` on the way, which lets the replay checker compare the trap.

Programs
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Program
     - Covers
   * - ``sew_lmul``
     - ``vle``, ``vadd`` and ``vse`` at every SEW and every legal LMUL from 1/8 to 8, with ``vl`` 0, 1, 3, VLMAX/2+1, VLMAX-1 and VLMAX, masked and unmasked, undisturbed and agnostic policies
   * - ``arith_ops``
     - Every implemented arithmetic form at each SEW, masked and unmasked, with immediates at their limits, shift amounts past SEW and signed extremes
   * - ``mem_order``
     - A load of the bytes of a store still draining, of bytes shifted by one element, and of the other half of the same line, and a store between two loads of the same bytes
   * - ``scalar_move``
     - ``vmv.x.s`` at each SEW and LMUL, with ``vl`` 0, negative values and ``rd`` = x0
   * - ``illegal``
     - Reserved encodings, floating-point encodings, misaligned groups, masked ``vd`` = v0, nonzero ``vstart`` on arithmetic and ``vmv.x.s``, and ``vill``, each followed by more work
   * - ``page_fault``
     - Load and store page faults at a later element, masked-off faulting elements, the read-only and A-clear pages, and a load and store started at a nonzero ``vstart``
   * - ``access_fault``
     - Load and store access faults at element 0 and at a later element, through a page that maps a physical hole
   * - ``unimplemented``
     - ``vnsrl.wv`` and ``vnclipu.wv`` between single-width work, each destination rewritten in full before it is read again
   * - ``misaligned``
     - Elements that straddle a line, a 4 KiB page and a page with A clear
   * - ``stream``
     - 300 iterations of dependent loads, arithmetic, stores and scalar moves, for response backpressure and the reset under traffic
   * - ``axi_errors``
     - Loads and stores over many lines with every loaded value stored again, for read and write errors
   * - ``strided``
     - Strided loads and stores at every EEW with positive, negative, zero and element-sized strides, EEW unlike SEW, nonzero ``vstart``, a load fault at element 3, a store fault at element 2 that keeps elements 0 and 1, and strided segments
   * - ``gather``
     - Unordered and ordered gathers and scatters at index EEW 8 to 64 with index EMUL equal to, above and below the data EMUL, 64-bit indices that wrap below the base, ``vd`` equal to the index register, nonzero ``vstart``, a page fault at element 5 and an access fault at element 3, and indexed segments
   * - ``scatter_dup``
     - Ordered and unordered scatters with repeated indices inside one line, each followed by a gather of that line
   * - ``segment``
     - Unit-stride segments of every field count, EEW unlike SEW, ``vsseg3e8`` at VLMAX with more elements than half the store address queue, nonzero ``vstart``, loads that fault in field 1 of segment 5 on a page crossing, and segment stores that fault inside a segment
   * - ``fof``
     - Fault-only-first loads trimmed at a later element, not trimmed within ``vl``, trapping at element 0, with the faulting element masked, from a nonzero ``vstart``, and as a segment trimmed inside a segment
   * - ``whole_reg``
     - Whole-register loads and stores of one to eight registers at every EEW, with short ``vl``, with ``vill`` set, from a nonzero ``vstart``, and faulting at a later element
   * - ``mask_ldst``
     - ``vlm.v`` and ``vsm.v`` at several ``vl``, SEW and LMUL, nonzero ``vstart`` and a fault at byte 2
   * - ``trap_resume``
     - Page faults resolved by the handler and resumed from ``vstart``, for unit-stride loads, strided stores, gathers and scatters, and segment loads
   * - ``demand_paging``
     - Unit-stride loads and stores at each SEW over pages that the handler maps on their first fault, each resumed from ``vstart`` once or twice, and a masked load whose faulting elements are all masked off
   * - ``straddle``
     - Strided, indexed and segment elements that straddle lines and pages, against the model only
   * - ``histogram``
     - Gather, add and ordered scatter of 256 bins with repeated bins in every chunk, unmasked and masked, where each chunk gathers lines that the previous scatter may still be writing
   * - ``hash_probe``
     - Hash-table build with ordered scatters, probes with gathers, and probes again after scalar stores to the buckets
   * - ``gather_masked``
     - Fully masked gathers, scatters and segment and strided accesses whose indices point at faulting pages, in region 24, which must access no memory
   * - ``masked_quiet``
     - Fully masked unit-stride loads and stores in region 25, which must access no memory
   * - ``gather_rate``
     - Random 64-bit gather over 1 MiB at LMUL 8 through a 2 MiB page (region 20) and through 4 KiB pages (region 21)
   * - ``hot_table``
     - A hot table (1.5 KiB large, 384 B small) gathered beside a sparse gather that touches each line of 64 KiB (16 KiB small) once per pass, from an empty buffer (region 22) and from a buffer full of old temporal lines (region 23)
   * - ``fixed_point``
     - Saturating adds and subtracts at each SEW, then averaging adds and subtracts, scaling shifts, ``vsmul`` and ``vnclip(u)`` in each of the four ``vxrm`` modes, masked and unmasked with a tail, with ``vxsat`` read and cleared after every pair, ``vsmul`` at SEW 64 (illegal) and ``vl`` = 0
   * - ``fixed_single``
     - The single-width fixed-point operations (saturating, averaging, scaling shifts and ``vsmul``) at every SEW and several LMUL in each of the four ``vxrm`` modes, masked and unmasked with a tail, with ``vxsat`` read and cleared after every pair, small shift amounts where the rounding bits decide, ``vxrm`` and ``vxsat`` written through ``vcsr``, saturation in the last element of an LMUL 8 group only, ``vsmul`` at SEW 64 (illegal) and ``vl`` = 0
   * - ``mul_div``
     - ``vmul``, ``vmulh``, ``vmulhu``, ``vmulhsu``, the four multiply-adds and the four divides and remainders at several SEW and LMUL, division by zero and the signed overflow case, the high-half multiplies at SEW 64 (illegal) and a masked multiply-add into v0
   * - ``widen_narrow``
     - Every widening add, subtract, multiply and multiply-add in its ``.vv``, ``.vx``, ``.wv`` and ``.wx`` forms, ``vnsrl`` and ``vnsra``, ``vzext`` and ``vsext`` by 2, 4 and 8, the overlaps that RVV allows and those it forbids, and the illegal widths
   * - ``extend``
     - ``vzext`` and ``vsext`` by 2, 4 and 8 at every SEW and LMUL where the source EEW and EMUL exist, masked and unmasked with a tail, at short and empty ``vl``, chained back to back, the overlaps that RVV allows and those it forbids, and the illegal widths and groups
   * - ``compare_mask``
     - Every compare form, ``vadc``, ``vsbc``, ``vmadc`` and ``vmsbc`` with and without carry, ``vid``, ``vmv.s.x`` and the eight mask logical operations at several ``vl``, a masked compare into v0, and the forbidden mask destinations
   * - ``cross_lane``
     - ``vrgather`` in every form, ``vrgatherei16``, slides by 0, 1, 31 and beyond VLMAX, ``vcompress``, every reduction, ``vcpop``, ``vfirst``, ``vmsbf``, ``vmsif``, ``vmsof``, ``viota`` and whole-register moves, with the forbidden overlaps
   * - ``reg_reuse``
     - A divide, multiply or multiply-add whose destination a ``vmv1r.v`` replaces at once, followed by enough ``vadd`` to cycle the free list, at each SEW and at LMUL 8 (review row 3)
   * - ``reduction_overlap``
     - Reductions whose ``vd`` lies inside the ``vs2`` group or equals ``vs1`` at LMUL 4 and 8 (review row 4)
   * - ``vxsat_read``
     - ``vxsat`` read right after an instruction that saturates, one that does not, and one that saturates only in the last element of an LMUL 8 group (review row 5)
   * - ``whole_move_vill``
     - Whole-register moves with ``vill`` set and with ``vl`` = 0, against the model only
   * - ``vtype_change``
     - ``vtype`` changes while LMUL 8 work is in flight, with younger instructions at other SEW and LMUL reading and writing parts of the older group
   * - ``all_pipes``
     - Loads, stores, both integer pipes and the multiply-accumulate pipe busy at once on independent groups (review row 16)
   * - ``slide_pressure``
     - ``vslidedown.vi v8, v8, 1`` at LMUL 8 and a masked compare into v0 while loads of two LMUL 8 groups hold most physical registers
   * - ``chaining``
     - One LMUL 8, SEW 64 ``vadd.vv`` alone (region 3), two independent ones (region 2) and two dependent ones (region 1). Region 1 must take at most 26 cycles from its first issue to its last register write, and no more cycles from dispatch to idle than region 2 (review row 6)
   * - ``axpy``
     - Integer axpy on 4096 64-bit elements at LMUL 8, software-pipelined over two pairs of register groups, in region 1, which must reach 80% of the read-port bound (review rows 7 and 8)
   * - ``axpy_add``
     - The ``axpy`` kernel with ``vadd.vv`` in place of ``vmacc.vx``, for the figure of the load and store pipeline alone, with no target
   * - ``xlu_gather``
     - ``vrgather.vv``, ``.vx``, ``.vi`` and ``vrgatherei16`` at every SEW and LMUL, with indices past VLMAX and up to 2^64 - 1, masked with a tail, and at ``vl`` 0, 1 and VLMAX
   * - ``xlu_slide``
     - Slides up and down by 0, 1, VLMAX - 1, VLMAX, VLMAX + 5, 2^63 and 2^64 - 1, by immediates, and by one with a 64-bit scalar, at every SEW and LMUL, masked with a tail, at ``vl`` 0, 1 and VLMAX, and slides down in place
   * - ``xlu_reduce``
     - Every reduction and widening reduction at every SEW and LMUL, at ``vl`` 0, 1 and VLMAX, masked, with every element masked off, with ``vd`` inside the ``vs2`` group or equal to ``vs1``, and masked into v0
   * - ``xlu_mask``
     - ``vcpop.m``, ``vfirst.m`` and ``vmv.x.s`` whose results feed the next vector instructions, under response stalls, and ``vmsbf``, ``vmsif``, ``vmsof``, ``viota`` and ``vcompress`` at every SEW and several LMUL, at ``vl`` 0, 1 and VLMAX
   * - ``xlu_illegal``
     - The overlaps that RVV 1.0 forbids for gathers, slides up, compress, ``viota``, the mask prefix operations, widening and narrowing, masked destinations in v0, nonzero ``vstart``, EEW above 64 (SEW 64 widening and narrowing, memory widths with ``mew`` set), EMUL above 8 and EEW below 8, and whole-register moves of 3 and 16 registers, misaligned or masked. Every one must trap and change nothing
   * - ``widen_all``
     - Every widening, narrowing and extension form at every legal SEW and LMUL, masked with a tail, at ``vl`` 0, 1 and VLMAX, with the clips in each ``vxrm`` mode and ``vxsat`` read after each
   * - ``segment_forms``
     - Unit-stride, strided (forward, backward and zero stride) and ordered and unordered indexed segment loads and stores of every field count from 2 to 8, with EEW equal to and unlike SEW, fractional and grouped fields, masked, at ``vl`` 0, 3 and VLMAX
   * - ``segment_page``
     - Segment loads and stores of every form that cross from a mapped page into an unmapped one in the middle of a segment, including a masked load whose crossing segment is off and a load from a nonzero ``vstart``. The handler maps the page and the instruction resumes from ``vstart``
   * - ``fof_trim``
     - Fault-only-first loads with one field: trimmed at a later element at every SEW and fractional LMUL, on a page fault and on an access fault, with EEW unlike SEW, with the trimmed ``vl`` used by the next instructions, and not trimmed within ``vl``. Traps at element 0 on a page fault, an invalid page and an access fault, with the destination unchanged. Element 0 masked off on a faulting page, element 0 masked off with element 1 faulting, every element masked off, a nonzero ``vstart`` at and before the faulting element, and a trimmed load followed by one that traps
   * - ``gather_quiet``
     - Ordered and unordered gathers and scatters at index EEW 8 to 64 and several SEW and LMUL, strided and fault-only-first accesses, all with every element masked off, mask bits set only in the tail, ``vl`` = 0 and ``vstart`` = ``vl``, with indices into the pages that fault, in region 27, which must see no AR or AW. Region 28 runs one such gather with one active element and must access memory
   * - ``straddle_index``
     - Strided (positive and negative strides) and indexed (index EEW 8, 16, 32 and 64, ordered and unordered) elements that straddle a line or a 4 KiB page, an ordered scatter whose split elements overlap, a split element whose second page faults on a load, a store and a gather (trap at that element, ``tval`` on the second page, no byte of the element stored), the same element masked off, and fault-only-first loads split at element 2 and at element 0, against the model only
   * - ``trap_resume_index``
     - Strided loads and negative-stride masked stores, an unordered gather, an ordered scatter and an unordered scatter over pages that the handler maps on their first fault, each resumed from ``vstart``, and a fault-only-first load that traps at element 0, is resumed, and is then trimmed on the next unmapped page
   * - ``narrow_forms``
     - ``vnsrl``, ``vnsra``, ``vnclipu`` and ``vnclip`` in their ``.wv``, ``.wx`` and ``.wi`` forms at every SEW and every LMUL whose wide group is legal, masked and unmasked with a tail, undisturbed and agnostic, the clips in each ``vxrm`` mode with ``vxsat`` read after each pair, shift amounts at and past the wide SEW, narrowings that read a wide group an older add is still writing and whose results are read at once, a clip that saturates only in the last element of an LMUL 4 result with ``vxsat`` read right after, and ``vl`` 0 and 1
   * - ``narrow_overlap``
     - Narrowing with the destination on the lowest register of the wide source at LMUL 1/8 to 4, with the destination equal to ``vs1``, with overlapping sources and unmasked into v0, each behind LMUL 8 work in flight. Then the reserved overlaps (destination on a higher part of the wide source), a masked destination in v0, misaligned groups, SEW 64 and LMUL 8. Every one of these must trap and change nothing, and the narrowing after it must run
   * - ``narrow_trap``
     - A load page fault in the fourth register of an LMUL 8 group whose old contents three older narrowings are still reading, a masked load fault, a store page fault of a narrow result, and an illegal narrowing inside a stream of narrowings, with a repeated pass for the reset under traffic
   * - ``whole_move_rate``
     - An LMUL 8, SEW 64 ``vadd.vv`` alone (region 3) and a ``vmv8r.v`` alone (region 4), where region 4 must take no more cycles from its first issue to its last register write than region 3. Then ``vmv1r.v`` to ``vmv8r.v`` under every kind of ``vtype`` and ``vl`` = 0, chained through each other, onto themselves, between two writes of their source and in a burst of twelve, followed by the misaligned, reserved-count and masked forms, which must trap
   * - ``load_order``
     - Unit-stride loads of every EEW at LMUL 8 from line-aligned and unaligned bases, each read at once, loads that write a group an older add still reads and that overwrite each other, LMUL 4 and 2 loads back to back, strided loads with strides below, at and across a line and negative, a store and loads of its bytes in flight together, two registers that share a line where the first has no request of its own (every element masked off, below ``vstart``, or the second past ``vl``), page faults in the fifth and third register of an LMUL 8 group (unmasked and masked), a fault-only-first load trimmed in the middle of a group, a strided load that faults part way, and a first register that faults or is trimmed on the line it shares with the second. One run adds random MMU flushes, so translations miss in the middle of a group
   * - ``credit_stress``
     - Dependent LMUL 8 add, multiply and subtract chains and cross-lane bursts (gather, slides, reduction, compress, ``vmv.x.s``) that fill the reorder buffer and the queues, and illegal instructions, a load page fault and a store page fault right behind such bursts. Each trap is followed in the log by loads, which the harness offers as wrong-path instructions while the trap is owed, so that loads are renamed and then squashed
   * - ``split_fault``
     - Unit-stride, strided and indexed segment stores, and segment loads, whose element is split across two pages that both fault, with the same cause and with different causes, from a nonzero ``vstart``, behind masked-off elements and behind a stored segment, with the unit-stride store of the same element for comparison
   * - ``store_overlap``
     - Strided stores whose elements write the same bytes, with stride zero in ``x11`` and in ``x0`` at every EEW, at LMUL 1 and at VLMAX of larger groups, masked and unmasked, strided segments whose stride is below the segment size, and two stores of the same bytes back to back
   * - ``store_overlap_odd``
     - Strided stores and strided segments with strides of -1, 1, 2 and 3 bytes, so each element overwrites part of the one before, across a line and a 4 KiB page boundary, masked and unmasked
   * - ``mmu_reset``
     - Loads and stores that each start on a new 4 KiB page, so nearly every instruction requests a translation, run with every MMU request held for 20 cycles and a reset raised while one is held
   * - ``shared_lines_reset``
     - Unit-stride loads at LMUL 8 whose registers share lines with the next, in a measured region so that the timing hardly depends on the seed, run with a one-cycle reset at a cycle in which a register claims a shared line at seed 1 (cycle 646 on the small build and 657 on the large one)
   * - ``rgen_<class>_<seed>``
     - Random arithmetic streams by class, see below
   * - ``rmem_<seed>``, ``rmemone_<seed>``
     - Random memory streams, see below
   * - ``rand_1`` to ``rand_8``
     - Random programs, see below

Random programs
~~~~~~~~~~~~~~~

``dv/tests/gen/random_program.py`` writes ``tests/rand_<seed>.S`` for seeds 1 to 8. Each program starts from loaded registers and a random mask in v0 and runs 400 steps drawn from ``vsetvli`` and ``vsetivli`` with random SEW, LMUL, policies and AVL, every implemented arithmetic form, merges and moves, ``vmv.x.s`` feeding the scalar operands, and loads and stores of random EEW at element-aligned offsets in a 32 KiB region, about a third of them masked. Register groups are drawn at random among the aligned ones, so sources and destinations overlap often. About 2% of groups are deliberately unaligned and must trap.

With ``--classes``, ``random_program.py`` writes ``tests/rgen_<class>_<seed>.S``, 300 steps drawn mostly from one arithmetic class: ``alu`` (the implemented arithmetic, merges and moves), ``fixed``, ``mul``, ``div``, ``widen`` (widening, narrowing and extension), ``mask`` (compares, carries, mask logic, ``vid`` and ``vmv.s.x``) ``xlu`` (reductions, mask prefix operations, slides, compress, gathers and whole-register moves), ``narrow`` (the narrowing shifts and clips in every form with ``vxrm`` writes and ``vxsat`` reads, with the destination on the lowest wide register in about one case in seven and on a higher one, which must trap, in one in twenty) or ``wholemove`` (``vmv1r.v`` to ``vmv8r.v`` between aligned groups, mixed with the implemented arithmetic, with an occasional misaligned destination). ``saturate`` draws only the single-width fixed-point operations, which are all implemented, together with ``vxrm`` and ``vcsr`` writes, ``vxsat`` and ``vcsr`` reads, and a new mask copied into v0 about once in twenty steps. ``vl`` is 0, 1, VLMAX-1 or VLMAX four times in five, and random otherwise. A quarter of the ``vrgather.vx`` indices and ``vslidedown.vx`` offsets are the whole 64-bit scalar, so they lie past VLMAX. ``rgen_xlu_1`` runs a second time under response stalls. Unit-stride loads and stores and ``vmv.x.s`` keep the values moving. The ``fixed`` class also writes ``vxrm`` and reads ``vxsat``, which the harness checks against the OR of ``resp_vxsat``. Every class but ``alu``, ``saturate`` and ``wholemove`` runs with ``--full-isa``. Seeds 1 to 3 of ``saturate`` draw every ``vxrm`` value, every legal SEW and LMUL pair, masked and unmasked forms, and instructions that saturate. ``pressure`` keeps LMUL at 4 or 8 and draws long-latency work that fills the arithmetic queue (widening multiplies and multiply-adds from LMUL 4, ``vsmul``, saturating adds, compares, remainders and single-width multiplies) between whole-register stores.

``dv/tests/gen/random_memory.py`` writes ``tests/rmem_<seed>.S`` for seeds 1 to 4. Each program runs 300 steps over a 64 KiB scratch area drawn from random ``vtype`` and AVL, unit-stride, strided and indexed accesses of every EEW with one to eight fields (about one in ten strided or indexed accesses for each field count from 2 to 8), whole-register accesses (some with ``vill`` set), mask loads and stores, fault-only-first loads, loads and stores that run into the page with A clear, scalar stores into the scratch area, new masks and nonzero ``vstart``. Indices are loaded at their own EEW and EMUL and kept element-aligned. With ``--one-field`` the same draws are made but every access has one field, which gives ``tests/rmemone_<seed>.S`` for seeds 1 to 4. They run without ``--full-isa``, because every access they draw is implemented.

Reference for each program
~~~~~~~~~~~~~~~~~~~~~~~~~~

Spike is the reference wherever it defines the unit's outcome. It does not in four cases:

- Spike has no misaligned vector accesses and raises a misaligned trap, where the unit performs the access.
- Spike executes legal instructions that the unit does not implement yet.
- Spike takes ``vmv1r.v`` to ``vmv8r.v`` with ``vill`` set as illegal. RVV 1.0 makes whole-register moves independent of ``vtype``, so the unit executes them (``whole_move_vill``).
- Spike has no bus errors. The harness stops its Spike checks at the first error response and goes on against the model, whose memory reads zeros from failing lines and drops writes to them.

Access faults come from physical holes. Spike has memory only from 0x80000000 to 0xFFFFFFFF, so the memory given to the model and to the walker must report the same holes through ``PhysMem::accessible``, or ``access_fault`` cannot match Spike.

``misaligned``, ``unimplemented``, ``whole_move_vill``, ``split_fault`` and ``store_overlap_odd`` need the model alone as reference, which ``tests.list`` requests with ``--ref model``. ``kok_replay --ref model`` accepts these differences from Spike and counts them, and stops comparing vector state with Spike after the first misaligned access or the first instruction that only Spike takes as illegal.

Programs of instructions beyond the implemented list run with ``--full-isa``, so the model executes them as RVV 1.0 defines them and the unit's illegal-instruction trap is the failure. ``kok_replay`` gets the same option for them. ``kok_sim --ref model`` does the same against the RTL.

Unit testbenches
----------------

The hardest units have testbenches of their own in ``dv/unit``, each with
its own reference functions or data. Each is a Verilator model built with assertions on and the
unit's checker modules bound, started from random initial state
(``+verilator+rand+reset+2``) and seeded by ``SEED``.

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - Target
     - RTL under test
     - What it runs
   * - ``unit-seq``
     - decoder, sequencer, and the sequencer with rename and the reorder
       buffer
     - three testbenches: decode legality (implemented, memory and OP-V
       encodings), micro-op splitting against ``seq_ref_pkg``, and micro-ops
       through rename, segment shapes among them
   * - ``unit-rename_rob``
     - rename and reorder buffer
     - nine tests (directed, free list empty, faults, random, reset,
       restore with the free list starved, segment and fault-only-first,
       full queues, squashes that meet credit returns)
   * - ``unit-exec``
     - issue unit, lanes and cross-lane unit
     - chaining, every pipe busy, masked widening in one bank parity, then
       a random mix at full rate, with backpressure and squashes, across a
       reset in mid-traffic and across a one-cycle reset with a spread
       micro-op in a pipe, with every register write compared with the model
       as it is written
   * - ``unit-lanedp``
     - lane datapaths (adder, shifter, ALU, fixed point, multiply, divide)
     - the datapath operations at each SEW against ``lane_ref_pkg``
   * - ``unit-xlu``
     - cross-lane engines (permute, reduce, mask operations)
     - the cross-lane operations against the testbench's reference
       functions
   * - ``unit-vlsu``
     - load-store unit
     - 46 directed and random tests, among them ordering against older
       stores, faults, straddling elements, read errors, a reset with an MMU
       request held, a one-cycle reset with shared lines in flight and the
       unit-stride rates
   * - ``unit-lbuf``
     - line buffer and AXI master, with its own memory model
     - bypass, hits, joins, races, evictions, the hot-table figures, errors,
       invalidates and resets under random traffic
   * - ``unit-model``
     - reference model
     - the self-test and the replay of every program (see Reference model)

Three testbenches run shorter random loops in ``make test`` than in ``make
soak``:

- ``unit-exec`` runs 4,000 random instructions in ``make test`` and 12,000
  in ``make soak``.
- ``unit-seq`` runs half of its random decodes and random sequencer cycles
  in ``make test`` (``+random_percent=50``), which is 100,000 decodes in
  each of its three decode tests and 35,000 random sequencer cycles, and all
  of them in ``make soak``. A quarter is too short, because the sequencer
  testbench requires ten legal accesses of every access class, and with
  seed 1 on the small build it then sees only nine whole-register accesses
  with ``vill`` set.
- ``unit-vlsu`` runs half of each random program in ``make test``, and the
  whole program in ``make soak``.

The mutants run on the small build at its ``make test`` lengths.

The other testbenches run the same length in both. ``unit-lanedp`` runs in
``make test`` on the small build only, because the lane datapaths and
``lane_ref_pkg`` use no build parameter (they take only ``LANE_BEAT_BITS``
and the operation, SEW and rounding-mode types from ``kok_pkg``, none of
which depends on the build). The large build runs it in ``make soak``.

``unit-exec``, ``unit-seq`` and ``unit-rename_rob`` also run in ``make
test`` on the small build only. Their units differ between the builds only
in sizes (lanes, VLEN, registers), which the large build's top-level
programs exercise against Spike, and their model builds were the longest
jobs of the large build's step. ``unit-vlsu``, ``unit-lbuf`` and
``unit-xlu`` run on both builds, because the large build has its own
generate blocks there (four element addresses per cycle, two lines per
cycle, eight lanes in the operand network). ``make soak`` and ``make
coverage`` run every testbench on both builds.

Soak
----

``make soak`` runs before a release, on both builds and with several seeds.
It runs every unit testbench at its full length and the lines of
``dv/tests/soak.list``. Compared with ``make test`` it adds:

- ``unit-exec`` with 12,000 random instructions, three times its length in
  the small build's ``make test``
- ``rand_5`` to ``rand_8``, four more seeds of the random programs, in the
  configurations that ``rand_1`` to ``rand_4`` keep in CI (default options,
  latency 40 with backpressure 0.2, and step mode)
- ``stream`` with default options, and ``stream`` at latency 40 with
  backpressure 0.2, which CI runs with flushes added. Three other ``stream``
  lines stay in CI (a reset in mid-traffic, flushes, response stalls)
- ``gather --full-isa`` with default options. CI runs the program at full
  rate with bus errors, and with backpressure under flushes and under a
  reset in mid-traffic
- ``hash_probe --l2-latency 40 --backpressure 0.2`` without ``--full-isa``.
  The program uses only implemented instructions, so it makes the same run
  as the line with ``--full-isa``
- on the large build, the 54 lines of ``tests.list`` marked ``@small``.
  They repeat a program in another configuration, and the large build's
  ``make test`` keeps one line of each program, the one with a measured
  figure or else the one with latency and backpressure where there is one.
  The small build runs all of them in CI
- ``unit-lanedp`` on the large build
- ``unit-seq`` with all of its random decodes and sequencer cycles, and
  ``unit-vlsu`` with its whole random programs, twice their length in
  ``make test``
- on the large build, ``unit-exec``, ``unit-seq`` and ``unit-rename_rob``

A line moves from ``tests.list`` to ``soak.list`` only while CI keeps a run
of the same program, or of the same generator in the same configuration.
No line that passed has left the two lists.

Gate-level checks
-----------------

``make gate BUILD=small`` runs two checks on the netlists of
``make synth``: every unit netlist and the top netlist, linked with the
ASAP7 standard-cell models of the OpenROAD flow and the simulation models of
the register file macros in ``rtl/common``. The cell models are read from
the flow's platform folder at run time. ``GATE_SYN_DIR`` points the target at
netlists synthesized in another tree.

Reset from X
~~~~~~~~~~~~

``make gate-reset`` runs ``dv/gate/kok_gate_reset_tb.sv`` in Icarus
Verilog. Every flop and macro word starts unknown, with no initial value and
no deposit. The inputs are idle from time zero: every valid is low, every
ready from the system is high and every payload is zero. ``rst`` is held for
one clock edge, because the interface sets no minimum length for its
synchronous reset (``GATE_RESET_CYCLES`` sets another). The testbench checks
that:

- every valid and ready output is 0 in each reset cycle
- every output in the table below is 0 or 1 in each of the 80 cycles after
  reset
- ``dispatch_ready`` rises within the 40 cycles of register zeroing

The first failure is printed in full and the others are counted.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Port
     - Outputs checked after reset
   * - Dispatch
     - ``dispatch_ready``
   * - Response
     - ``resp_valid``
   * - MMU
     - ``mmu_req_valid``, ``mmu_flush_ready``
   * - Invalidate
     - ``inval_ready``
   * - AXI
     - ``axi_awvalid``, ``axi_wvalid``, ``axi_bready``, ``axi_arvalid``,
       ``axi_rready``
   * - Status
     - ``status_busy``, ``status_stores_pending``, ``status_loads_pending``,
       ``bus_error_valid``
   * - Trace
     - the four bits of ``trace_valid``
   * - Counters
     - ``counter_value``, one cycle after each index, with the index
       stepping through all 16 counters

Payload outputs are not checked, because their value does not matter while
their valid is low.

The target then runs the same testbench on a copy of the top netlist in
which the ``rst`` input of the reorder buffer instance (``GATE_BUG_UNIT``)
is tied low. This is a deliberate test bug, and the target fails unless the
testbench reports it.

``GATE_UNIT=<unit>`` checks one unit netlist alone. ``dv/gate/unit_reset_tb.py``
writes its testbench from the netlist's port list. Every input is zero. The
outputs checked are the one-bit outputs whose name ends in ``valid``,
``ready``, ``request``, ``credit``, ``busy``, ``done``, ``squash``,
``hold``, ``taken``, ``pending``, ``grant``, ``stall``, ``full``,
``empty`` or ``free``, and the wider ones whose name ends in ``valid``,
``ready``, ``request``, ``credit``, ``busy``, ``grant``, ``free`` or
``events``. A wider port named ``done`` is the payload of a done interface
and is not checked.
``GATE_UNIT_HIGH`` names inputs that are set to all ones when reset ends,
such as the ``ctrl.init_done`` that the block raises after register
zeroing. The deliberate test bug ties low every cell input on the unit's
``rst``.

With idle inputs, a flop whose next value depends only on the inputs is
known after the first edge even without a reset. The check therefore finds
a missing reset only in state that holds itself, such as counters, pointers
and state machines, and only where that state reaches a checked output
within 80 cycles.

One program on the netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-test`` builds kok_sim with Verilator from the same netlists and
cell models and runs ``arith_ops`` (``GATE_PROGRAM``) against Spike and the
reference model with default options. The netlist has no map table or bank
array for the register backdoor to read, so the harness is built without it.
Registers are then compared only through the program's stores and scalar
responses, and ``arith_ops`` stores every result it computes. Verilator
reads the PDK's cell models unchanged, flops included, and ignores their
specify blocks. The run is two-state, so it checks function only and says
nothing about unknown values.

Gate-level results
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Run
     - Netlist
     - Result
   * - ``make gate BUILD=small``
     - whole small block
     - not run, because the block's netlists were not all made
       (see Build and sign-off flow, Synthesis)
   * - ``make gate-reset BUILD=small GATE_UNIT=kok_rename``
     - small ``kok_rename``, 15,346 cells, from
       ``make synth BUILD=small SYNTH_TOP=kok_rename``
     - the netlist passes, with its 3 control outputs known in all 80
       cycles after a one-edge reset. The deliberate test bug is not
       caught, so the target fails
   * - ``make gate-reset BUILD=small GATE_UNIT=kok_rename
       GATE_UNIT_HIGH=ctrl.init_done``
     - the same
     - the netlist passes. The deliberate test bug is caught
       (``uop_in.ready`` unknown in the first cycle after reset). In the
       run above, the low ``ctrl.init_done`` had held the unit's outputs
       known
   * - ``make gate-reset BUILD=small GATE_UNIT=kok_issue``
     - small ``kok_issue``, 111,743 cells, from ``make synth BUILD=small``
     - the netlist passes, with its 14 control outputs known in all 80
       cycles. The deliberate test bug is caught
       (``issue_in.credit`` unknown in the first cycle after reset). Icarus
       took 88 s for both netlists and 1.1 GB
   * - ``make gate-reset BUILD=small GATE_UNIT=kok_rob``
     - small ``kok_rob``, 20,584 cells, from
       ``make synth BUILD=small SYNTH_TOP=kok_rob``
     - the netlist passes, with its 9 control outputs known in all 80
       cycles. The deliberate test bug is caught (``alloc.credit``)
   * - ``make gate-reset BUILD=small GATE_UNIT=kok_xlu``
     - small ``kok_xlu``, 97,947 cells, from ``make synth BUILD=small``
     - the netlist passes, with its 4 control outputs known in all 80
       cycles. The deliberate test bug is caught (``cmd.xlu_free``).
       Icarus took 73 s for both netlists and 1.0 GB
   * - ``verilator --cc --build`` with the cell models and optimization
       flags of ``gate-test``, without tracing, library only
     - small ``kok_rename``, 15,346 cells
     - builds. Verilator took 27 s of processor time and 383 MB, and the
       C++ compile 104 s with two jobs

The Verilator figure is about 25 KB per cell, so the whole small block,
which has 492,225 cells without its lanes and cross-lane unit, would need
over 12 GB for Verilator alone. That was not tried on a machine shared
with other jobs, and the build of the issue unit's netlist that would have
checked the figure was not run either.

Results
-------

The results below were measured with seed 1, by ``.ci/run`` on the current
code unless stated.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Target
     - Result
   * - ``make lint test elab BUILD=large``
     - lint and elab pass, and 3,630 checks passed and none failed, over
       four unit testbenches, the model self-test and the 101 top-level runs
       of ``tests.list`` that the large build keeps. ``axpy`` passes on the
       large build (80.1% of the read-port bound)
   * - ``make lint elab coverage BUILD=small``
     - lint and elab pass, and 40,123 checks passed and none failed, over
       the eight unit testbenches, the model self-test and the 155 top-level
       runs, with ``axpy`` the one known failure, and the coverage below
   * - ``make mutants BUILD=small``
     - 28 rows killed and two waived. In the timed run of ``.ci/run`` four ``unit-seq`` rows were stopped at the old two-minute run limit; with the limit now at ten minutes the nine ``unit-seq`` rows were run again (``dv/mutants/run.py --ids``) and all were killed
   * - ``make formal BUILD=small``
     - 18 checks passed and none failed, each deliberate test bug caught
   * - ``make coverage BUILD=large``, on the code before the two-bank line
       data
     - 3,658 checks passed and none failed, over six unit testbenches, the
       model self-test and the 100 top-level runs, with the coverage below
   * - ``make model``, on the code before the two-bank line data
     - 14 passed and none failed: the four Murphi models pass (the longest,
       the message model, in 226 s) and each of the ten deliberate test bugs
       is caught

``make soak`` was not run on the current lists. The figures of the targets
are in the README with the make target that measured each.

Mutants
-------

The table ``dv/mutants/mutants.tsv`` holds 33 rows. Each row is a deliberate
test bug: one line of a unit's RTL with one fault from the fixed list of
operators, which ``make mutants`` writes into a copy of the repository and
runs against the unit testbench named in the row. The lines were drawn with
``shuf`` over the RTL of every unit, half of each draw (rounded down) from
control logic, and each draw was committed before its first run. Every unit has joined, so ``make
mutants`` runs every row that is not waived. The flow document (section
Mutants) gives the drawing, the limits and the statuses.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Unit
     - Rows
     - Catching test
   * - ``seq``
     - 12
     - ``unit-seq``
   * - ``rob``
     - 4
     - ``unit-rename_rob``
   * - ``issue``
     - 1
     - ``unit-exec``
   * - ``lane``
     - 3
     - ``unit-exec``
   * - ``vlsu``
     - 8
     - ``unit-vlsu``
   * - ``lbuf``
     - 5
     - ``unit-lbuf``

No row falls in ``rename`` or ``xlu``. Every row that is not waived is killed
by its catching test. Two rows are caught by checks written for them:

- ``M002`` (a default of all ones for the response fields) is caught by the
  rename and reorder buffer testbench, which requires the fields that a
  response kind does not use to be zero.
- ``M024`` (the fill flags of the MSHRs set by reset) is caught by the
  assertion ``a_reset_clears`` in the MSHR checker.

Two rows are waived with their reasons in the table, which is the most the
rules allow. Both are argued equivalent by reading. We ran eqy on each, and it
proved neither:

- ``M005`` changes a bit of the age matrix that is never read while its
  slot is free. eqy on the arithmetic queue proved 88 of its partitions and
  left the age matrix rows unproven, because the mutated rows really differ
  in that unread state. With the matrix left unmatched, ABC PDR did not
  finish in 15 minutes at the queue's depth of 8.
- ``M033`` sets the default of the store queue's ``probe_store`` to all
  ones. The default is overwritten on every path that sets ``probe_wait``,
  and the value is used only where that bit is set. eqy on the store queue
  alone finds the port not equivalent, as it must, because the difference
  ends in the load request stage of the load-store unit. A proof at that
  level was not tried.

``make mutants`` does not run the waived rows. A run could only show again
that the mutant survives, and it would cost a model build and a full run of
``unit-exec`` or ``unit-vlsu``, since a survivor never stops early. Each
waived row stays in the table with its reason, and its line is still looked
up on every run, so a row whose line has changed is reported.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL over every
unit testbench and top-level test of one build, merged, together with the
cover points of the test plan. The flow document gives the mechanics. The
target is 90% of the line points and 90% of the branch points of the RTL
that is not excluded, and every cover point hit at least once. CI runs it on
the small build, and the large build is measured by the same target before a
release.

These files are excluded, each with its reason in
``dv/coverage/exclusions.list``:

- the checker modules (``*_check.sv``), which hold assertions and no design
  logic
- the simulation models of the ASAP7 register file macros
  (``fakeregfile_*.sv`` and ``kok_regfile_model.sv``), which the macros
  replace in synthesis

The cover points are concurrent ``cover property`` statements. All but
one are in ``dv/coverage/kok_cover.sv``, bound to ``kok_vpu`` in the
coverage build of ``kok_sim`` only, and are seen at the block's ports, where
the response order ties each response to its instruction.
``c_read_write_collision`` is in ``kok_ram_check``, which is bound to every
RAM wrapper.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cover point
     - Case
   * - ``c_fof_fault_first``
     - fault-only-first load that faults at element 0 and traps
   * - ``c_fof_trimmed``
     - fault-only-first load that faults past element 0 and trims ``vl``
   * - ``c_fault_later_element``
     - page fault past element 0 of any other instruction
   * - ``c_access_fault``
     - access fault from the MMU
   * - ``c_illegal``
     - illegal-instruction trap
   * - ``c_scalar_result``
     - scalar result (``vmv.x.s``, ``vcpop.m``, ``vfirst.m``)
   * - ``c_vxsat``
     - response with ``vxsat`` set
   * - ``c_response_held``
     - response held by the core
   * - ``c_read_error``, ``c_write_error``
     - R beat and B response with an error
   * - ``c_invalidate_line_under_loads``
     - line invalidate while loads are pending
   * - ``c_invalidate_all``
     - invalidate of every line
   * - ``c_mmu_flush``
     - MMU flush accepted
   * - ``c_trace_every_slot``
     - four line buffer events in one cycle
   * - ``c_reset_while_busy``
     - reset raised while the unit is busy
   * - ``c_read_write_collision``
     - RAM wrapper read of the word written in the same cycle

Both builds pass the report of ``make coverage``. On the small build (the
coverage step of ``.ci/run``) 173 data files were merged and 16 files
excluded, and every cover point was hit, between 8 times
(``c_fof_fault_first``) and 125,002 times (``c_response_held``), with
``c_trace_every_slot`` hit 21 times by the program ``trace_slots``. The
large build's figures were taken before the line data was split into two
banks and before ``trace_slots`` was added, with every unit testbench except
``unit-lanedp``. That run merged 116 data files, excluded 16 files and hit
every cover point but ``c_trace_every_slot``, between 7 times
(``c_fof_fault_first`` and ``c_access_fault``) and 27,309 times
(``c_response_held``). It has not been rerun on the current code.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Unit
     - Small, lines
     - Small, branches
     - Large, lines
     - Large, branches
   * - ``common``
     - 7/7 (100.0%)
     - 26/26 (100.0%)
     - 7/7 (100.0%)
     - 26/26 (100.0%)
   * - ``if``
     - 53/66 (80.3%)
     - 35/38 (92.1%)
     - 53/66 (80.3%)
     - 35/38 (92.1%)
   * - ``issue``
     - 106/110 (96.4%)
     - 199/200 (99.5%)
     - 106/110 (96.4%)
     - 198/200 (99.0%)
   * - ``lane``
     - 284/302 (94.0%)
     - 254/280 (90.7%)
     - 288/303 (95.0%)
     - 260/266 (97.7%)
   * - ``lbuf``
     - 125/125 (100.0%)
     - 196/198 (99.0%)
     - 124/124 (100.0%)
     - 192/196 (98.0%)
   * - ``rename``
     - 39/39 (100.0%)
     - 54/54 (100.0%)
     - 39/39 (100.0%)
     - 54/54 (100.0%)
   * - ``rob``
     - 43/44 (97.7%)
     - 64/64 (100.0%)
     - 43/44 (97.7%)
     - 64/64 (100.0%)
   * - ``seq``
     - 190/190 (100.0%)
     - 171/180 (95.0%)
     - 190/190 (100.0%)
     - 171/180 (95.0%)
   * - top level
     - 4/4 (100.0%)
     - 2/2 (100.0%)
     - 4/4 (100.0%)
     - 2/2 (100.0%)
   * - ``vlsu``
     - 268/269 (99.6%)
     - 635/644 (98.6%)
     - 266/267 (99.6%)
     - 635/642 (98.9%)
   * - ``xlu``
     - 244/259 (94.2%)
     - 294/294 (100.0%)
     - 242/257 (94.2%)
     - 294/294 (100.0%)
   * - all
     - 1,363/1,415 (96.3%)
     - 1,930/1,980 (97.5%)
     - 1,362/1,411 (96.5%)
     - 1,931/1,962 (98.4%)

Every unit reaches 90% of its lines and branches except the lines of
``if``, the interfaces and ``kok_exec_pkg``. Every missed line point of
``if`` is in a function of ``kok_exec_pkg``. In ``spread_log``,
``xlu_engine`` and ``replicate_scalar`` Verilator counts each function's
entry (from 1,920 to 7.9 million times on the large build) but none of the
case arms that return from it, the default arms included, although the
top-level programs run every operation and SEW that these arms select. This
points to the tool's count of a return inside a case arm rather than to a
gap in the tests. ``net_slots`` is counted at no line.

Corner cases
------------

Each corner case of the requirements has a program that runs in ``make
test`` on both builds:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Programs
   * - Ordered-indexed scatter with duplicate indices within one line
     - ``scatter_dup``, ``histogram``, and ``unit-vlsu``
       ordered_scatter_duplicates_in_line
   * - Fault-only-first load that faults at element 0 and at a later element
     - ``fof_trim``, ``fof`` and ``trap_resume_index``, and the cover points
       ``c_fof_fault_first`` and ``c_fof_trimmed``
   * - Fully masked gather that touches no memory
     - ``gather_quiet`` (region 27, with region 28 as its live check),
       ``gather_masked`` (region 24), and ``unit-vlsu`` fully_masked_gather
   * - Segment load that faults on a page crossing in mid-segment
     - ``segment``, ``segment_page`` and ``segment_forms``
   * - Elements straddling a line boundary
     - ``misaligned``, ``straddle`` and ``straddle_index``, and
       ``unit-vlsu`` straddling_elements

``slide_pressure`` approaches the case of a free list with exactly one
register by keeping loads in flight, because a program cannot make the free
list hold exactly one register. ``unit-rename_rob`` restore_starved covers
that case at the unit.
