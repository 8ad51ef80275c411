Decode and sequencer
====================

The sequencer takes one instruction per cycle from the dispatch port, checks
that it is legal, and splits it into micro-ops for rename. It has three
stages:

.. list-table::
   :header-rows: 1

   * - stage
     - register
     - work
   * - dispatch
     - two-entry queue
     - takes the instruction, scalar operands and vector CSRs
   * - decode
     - instruction register
     - opcode table, legality, micro-op template and split rule
   * - split
     - output register
     - builds micro-op k from the template and drives ``uop_out``

Decode works on the queue head and the split stage emits one micro-op per
cycle. An instruction with k micro-ops occupies the split stage for k cycles,
and the next instruction is decoded while the last micro-op of the previous
one leaves, so single-micro-op instructions stream at one per cycle. The
latency from an accepted dispatch to a valid micro-op is three cycles.

``dispatch_ready`` depends only on registered state, ``rst``,
``ctrl.init_done`` and ``ctrl.trap_hold``. It is low during reset, before
``ctrl.init_done``, while ``ctrl.trap_hold`` is high, from the cycle after an
illegal instruction is decoded until ``ctrl.trap_taken``, and while the queue
is full. ``ctrl.seq_idle`` is high when the queue, the instruction register
and the output register are all empty.

Micro-op split
--------------

Every micro-op carries the vtype, vl, vstart and vxrm of its instruction. Register fields
that a micro-op does not use are zero. Micro-op k has ``index`` k, ``first``
on k = 0 and ``last`` on the final one.

.. list-table::
   :header-rows: 1

   * - instruction class
     - micro-ops
     - registers of micro-op k
   * - element-wise, widening, narrowing, extension
     - one per destination register (EMUL of vd, one when fractional)
     - vd+k, each source at the register holding the same elements
   * - narrowing
     - as above
     - vs2+2k in ``src2`` and vs2+2k+1 in ``src3`` when vs2 spans two registers
   * - compare, carry-out, reduction
     - one per vs2 register
     - vd in every micro-op, ``dst_chain`` on all but the last
   * - unit-stride, strided, indexed load
     - one per data register, field-major for segments
     - vd + field x EMUL + k, index register in ``src1``
   * - store
     - one per data register, field-major
     - data register in ``src3``
   * - whole-register load, store, move
     - one per register
     - vd+k, vs2+k or vs3+k
   * - vmv.x.s, vcpop.m, vfirst.m, mask logical, vmv.s.x, vlm.v, vsm.v
     - one
     - as encoded

``elem_base`` is k times the elements of one register at the EEW that is
stepped (destination EEW, data EEW for memory, SEW for chains).
``old_valid`` is set when the destination may keep a byte: a masked form
other than vmerge, vadc and vsbc, a multiply-add, a mask or element-0
destination, a chain, a fractional destination EMUL, ``vstart`` above
``elem_base``, or ``vl`` below the end of the register. ``mask_valid`` is
``!vm``.

The scalar operand is rs1 for .vx forms and memory accesses. The 5-bit
immediate is sign-extended, except for shifts, clips, vrgather.vi and the
slides, where it is zero-extended. ``scalar2`` holds rs2 for strided
accesses only.

Whole-register accesses and moves use ``sew`` = EEW, ``lmul`` = register
count and ``vl`` = evl = registers x VLEN / EEW. Mask loads and stores use
``vl`` = ceil(vl / 8).

Legality
--------

An illegal instruction becomes one micro-op with ``illegal`` set, ``op``
OP_ILLEGAL, ``unit`` UNIT_NONE, ``resp_kind`` RESP_TRAP, the instruction
bits in ``scalar`` and the dispatched ``vstart``. Every other field is zero.

.. list-table::
   :header-rows: 1

   * - check
     - applies to
   * - undefined encoding, OPFVV, OPFVF, vset*, scalar FP loads, mew set
     - all
   * - vill set, reserved vsew or vlmul, SEW above LMUL x 64
     - all but whole-register accesses and moves
   * - vl above VLMAX
     - all but whole-register accesses and moves
   * - vstart not zero
     - all but loads and stores
   * - EEW above 64 or below 8, EMUL outside 1/8 to 8
     - every register group operand
   * - register group not aligned to its EMUL
     - every register group operand
   * - fields x EMUL above 8, or the group past v31
     - loads and stores
   * - vd over a source of another EEW, except the top of a widening
       destination from a source of EMUL 1 or more, or the bottom of a
       narrowing source
     - all writing a register group or mask
   * - vd over any source
     - vrgather, vrgatherei16, vslideup, vslide1up, vcompress, viota,
       vmsbf, vmsif, vmsof, indexed segment loads
   * - masked vd = v0
     - all but mask and reduction results
   * - vmulh, vmulhu, vmulhsu, vsmul at SEW 64
     - Zve64x
   * - vm, vs1 or vs2 field fixed by the encoding
     - vadc, vsbc, vmv.v, vmv.s.x, vmv.x.s, vid, vcompress, mask logical,
       whole-register and mask accesses

A legal instruction that is missing from ``implemented()`` in the
sequencer package is also sent as an illegal instruction. Today that
function lists vadd, vsub, vrsub, vand, vor, vxor, vsll, vsrl, vsra, vminu,
vmin, vmaxu, vmax, vmerge, vmv.v, vmv.x.s, and unit-stride vle and vse with
one field, not whole-register, not mask and not fault-only-first.

Traps, epoch and squash
-----------------------

The sequencer keeps an epoch bit, cleared by reset and flipped on
``ctrl.trap_taken``. A dispatch with another epoch is accepted and dropped.

When decode finds an illegal instruction, the queue is flushed. Up to two
younger instructions accepted before ``dispatch_ready`` fell are dropped with
it, because the trap discards them on the core side as well. No micro-op
follows the illegal one until ``ctrl.trap_taken``.

On ``ctrl.squash`` the queue, the instruction register and the output
register are cleared, and ``uop_out.valid`` is held low in that cycle.

Verification
------------

The checker ``kok_sequencer_check`` is bound to the unit. It asserts valid
and payload stability on ``uop_out``, ready low in reset, before
``init_done``, during ``trap_hold`` and after an illegal micro-op, no valid
micro-op during squash, and the first, last and index sequence of every
instruction.

``make unit-seq`` builds two testbenches on the chosen build. The expected
results come from a reference decode in the testbench, written from the RVV
1.0 specification as a mnemonic table with LMUL in eighths.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - decode_opv_legality
     - legality of 200,000 random OP-V encodings and vtype, vl, vstart
   * - decode_memory_legality
     - the same for LOAD-FP and STORE-FP encodings
   * - decode_implemented_legality
     - the same for the implemented instructions
   * - directed_sweep
     - every SEW and LMUL, vl from 0 to VLMAX + 1, vstart, for vadd.vv,
       vmerge.vim, vle32.v and vse8.v, every micro-op field
   * - stream_rate
     - 64 single-micro-op instructions in 64 cycles
   * - random_implemented, random_legality
     - random traffic with random ready on both sides, every micro-op field
   * - epoch_discard
     - dispatches of the previous epoch after each trap
   * - squash
     - memory-fault traps with a squash pulse in mid-traffic
   * - reset_mid_traffic
     - reset under traffic, with a dispatch offered in the first cycle after it

Results on seed 1 (large) and seed 11 (small): all ten tests pass on both
builds.

Known issues
------------

* Only the implemented instructions are checked micro-op by micro-op. For
  the others the testbench checks legality alone, because they leave as
  illegal instructions today.
* A micro-op names one index register. When the index EMUL is larger than
  the data EMUL, the other index registers of that data register are not
  named, and the load-store unit cannot get them from rename.
* The cross-lane ops (vrgather, slides, vcompress) need the whole source
  group, and a micro-op names only one source register per field.
* Segment stores are split per data register, not into the element ranges
  of the plan.
* The path from ``uop_out.ready`` to the queue pop has no skid buffer, so
  the ready of rename reaches the decode register enables in one cycle.
