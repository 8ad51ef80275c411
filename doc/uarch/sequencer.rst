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

Every micro-op carries the vtype, vl, vstart and vxrm of its instruction,
except that a segment store micro-op carries the end of its range as vl.
Register fields that a micro-op does not use are zero. Micro-op k has ``index`` k, ``first``
on k = 0 and ``last`` on the final one.

.. list-table::
   :header-rows: 1

   * - instruction class
     - micro-ops
     - registers of micro-op k
   * - element-wise, widening, extension
     - one per destination register (EMUL of vd, one when fractional)
     - vd+k, each source at the register holding the same elements
   * - narrowing
     - one per vs2 register (EMUL of vs2, one when fractional)
     - vd+k/2, vs2+k, vs1+k/2, ``dst_chain`` on even k when vs2 spans two
       or more registers
   * - compare, carry-out, reduction
     - one per vs2 register
     - vd in every micro-op, ``dst_chain`` on all but the last
   * - vrgather, vrgatherei16, slides, vcompress
     - one per destination register
     - vd+k, vs1 (if any) at the register holding the same elements, the
       whole vs2 group in the source group
   * - unit-stride, strided, indexed load
     - one per data register, field-major for segments
     - vd + field x EMUL + k, first index register in ``src1``, index
       registers in the source group
   * - store with one field
     - one per data register
     - data register in ``src3``, first index register in ``src1``, index
       registers in the source group
   * - segment store
     - one per element range (see below)
     - every field register in the source group, index register in ``src1``
   * - whole-register load, store, move
     - one per register
     - vd+k, vs2+k or vs3+k
   * - vmv.x.s, vcpop.m, vfirst.m, mask logical, vmv.s.x, vlm.v, vsm.v
     - one
     - as encoded

``elem_base`` is k times the elements of one register at the EEW that is
stepped (destination EEW, data EEW for memory, SEW for chains). For segment
stores it is the first segment of the range.
A narrow source of a widening or extending micro-op k is register k/F of its
group, with F element slots per source element, and the lanes take part
k mod F of it, so ``index`` also selects the part.
The two micro-ops of a narrowing destination register share its
``elem_base``, and the lanes take ``index`` mod 2 as the half they fill (see
Lane, Narrowing pack). The second always reads the chain register of the
first as old vd.
``old_valid`` is set when the destination may keep a byte: a masked form
other than vmerge, vadc and vsbc, a multiply-add, a mask or element-0
destination (``vlm.v`` included), a chain, a fractional destination EMUL,
``vstart`` above ``elem_base``, or ``vl`` below the end of the register. ``mask_valid`` is
``!vm``.

The scalar operand is rs1 for .vx forms and memory accesses. The 5-bit
immediate is sign-extended, except for shifts, clips, vrgather.vi and the
slides, where it is zero-extended. ``scalar2`` holds rs2 for strided
accesses only.

Memory micro-ops carry ``mop`` as encoded and ``umop`` from lumop (whole
register, mask or fault-only-first), so whole-register and mask accesses are
unit-stride micro-ops. ``src_eew`` is the index EEW of an indexed access and
the data EEW of any other. Whole-register accesses and moves use ``sew`` = EEW,
``lmul`` = register count and ``vl`` = evl = registers x VLEN / EEW, with
``fields`` zero because their nf counts registers. They are legal with vill
set, and a whole-register move then runs at EEW 8. A move goes to either
integer pipe (``UNIT_INT``) unmasked, with vs2+k in ``src2``. Because its
``vl`` is evl, every element is body and the old destination is not read.
A vtype that RVV would
have replaced by vill (vill set, reserved, or SEW above LMUL x 64) is carried
with ``vta`` and ``vma`` clear, which only whole-register accesses and moves
can show. Mask loads and stores use EEW 8 and ``vl`` = ceil(vl / 8).
vrgatherei16 at SEW 8 with LMUL 1 or more needs two vs1 registers per
destination register, vs1+2k in ``src1`` and vs1+2k+1 in ``src3``.

Source groups
-------------

Some micro-ops read more registers than the five operand fields can name. They
carry a source group of ``group_count`` registers from ``group_base``, and
rename looks every register of the group up in the map as it stood before the
instruction (``pgroup``). The registers named by a group stay busy while the
micro-op is queued, like any other operand.

.. list-table::
   :header-rows: 1

   * - micro-op
     - ``group_base``
     - ``group_count``
   * - vrgather (.vv .vx .vi), vrgatherei16, vslideup, vslidedown,
       vslide1up, vslide1down, vcompress
     - vs2
     - vs2 registers (EMUL, one when fractional)
   * - indexed load or store with one field, and every micro-op of an
       indexed segment load, data register k of its field
     - vs2 + k x 2^(I-D) when the index EMUL is the larger, else
       vs2 + k / 2^(D-I)
     - 2^(I-D) when the index EMUL is the larger, else one
   * - segment store, range in data register k of each field
     - vd + k
     - (fields - 1) x EMUL + 1
   * - any other
     - ``group_valid`` is clear
     -

I and D are log2 of the index EMUL and the data EMUL, each counted as zero
when fractional. The index group of an indexed micro-op thus names exactly the
index registers that hold the indices of its elements, one to eight of them in
order, and ``src1`` repeats the first. For a segment store with EMUL above one
the field registers of one position are EMUL apart, so the group also names the
registers of the other positions in between. They belong to the same store, and
the only cost is that they stay busy until this micro-op leaves. A plain store
keeps its data register in ``src3`` and has no group unless it is indexed.

Segment store ranges
--------------------

A segment store micro-op covers the segments from ``elem_base`` up to its own
``vl``, which is the smaller of the instruction's vl and the end of the range.
Segments below ``vstart`` are skipped as in any store. A range never crosses a
data register of the fields, and for an indexed store never crosses an index
register, so ``src1`` names the one index register that holds the indices of
the range. The range length S is a power of two:

* S is the largest power of two for which S x P fits in half the store address
  queue (``STORE_QUEUE`` / 2 entries). P counts the element parts of a segment,
  fields rounded up to a power of two, times two when EEW is above 8, because
  such an element may straddle a line and is then translated as two parts.
* S is then limited to the elements of one data register, and for an indexed
  store to the indices of one index register.
* S is at least the elements of all data registers of a field divided by 8,
  so an instruction never has more than eight micro-ops.

There are EMUL x (elements per register / S) micro-ops, in element order, and
the micro-op count does not depend on vl. Ranges past vl are empty. The last
rule never applies on either build, because half the queue is VLENB entries
(32 small, 128 large) and fields times EMUL is at most eight. On a build
with a smaller queue it would stretch the ranges past half the queue rather
than go beyond eight micro-ops.

.. list-table::
   :header-rows: 1

   * - example
     - small build
     - large build
   * - vsseg3e16.v at LMUL 2
     - S = 4, 8 micro-ops
     - S = 16, 8 micro-ops
   * - vsseg8e8.v at LMUL 1
     - S = 4, 8 micro-ops
     - S = 16, 8 micro-ops
   * - vsuxseg2ei64.v at SEW 8, LMUL 1
     - S = 4 (one index register), 8 micro-ops
     - S = 16, 8 micro-ops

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

Ops that can set vxsat (vsaddu, vsadd, vssubu, vssub, vsmul, vnclipu,
vnclip) carry ``exec_commit``, because their response waits for vxsat. So do
vmv.x.s, vcpop.m and vfirst.m, whose response carries the scalar.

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
micro-op during squash, the first, last and index sequence of every
instruction, a source group inside v0 to v31 with one to eight registers, and
at most ``STORE_QUEUE`` / 2 element parts in a segment store micro-op.

``make unit-seq`` builds three testbenches on the chosen build. In the first
two the expected results come from a reference decode in the testbench, written
from the RVV 1.0 specification as a mnemonic table with LMUL in eighths. The
third (``tb_seq_rename``) connects the sequencer to
``kok_rename`` and ``kok_rob`` with their checkers, plays the issue side and
the load-store unit, and checks directed instructions micro-op by micro-op
after rename. Its expected registers come from the destinations the testbench
saw allocated to earlier instructions and from the rules above.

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
       vmerge.vim, vle32.v, vse8.v, a masked vlse16.v with a negative
       stride, vsoxei8.v, vluxei64.v, vl4re32.v and vlm.v, every micro-op
       field
   * - stream_rate
     - 64 single-micro-op instructions in 64 cycles
   * - random_implemented, random_legality
     - random traffic with random ready on both sides, every micro-op field.
       The memory share draws every enabled access class, and 30% of the
       whole-register accesses carry vill with any vl
   * - access_classes
     - random_implemented decoded at least ten legal accesses of each class:
       unit-stride, fault-only-first, strided, both indexed orders,
       whole-register with and without vill, and mask
   * - epoch_discard
     - dispatches of the previous epoch after each trap
   * - squash
     - memory-fault traps with a squash pulse in mid-traffic
   * - reset_mid_traffic
     - reset under traffic, with a dispatch offered in the first cycle after it
   * - group_gather_index_emul8
     - vluxei64.v at SEW 8, LMUL 1 after v8 to v15 were written by eight
       instructions: one micro-op whose ``pgroup`` holds the eight registers
       allocated to them
   * - group_slide_renamed_source
     - vslidedown.vx v8, v8 at LMUL 8 after v8 to v15 were written one at a
       time: every micro-op's ``pgroup`` holds those eight registers and none
       of its own instruction's destinations. Micro-ops 1 to 7 are held in
       issue after micro-op 0 leaves, and the old v8, released at commit and
       named only in their groups, must not be freed until they leave
   * - compare_chain_lmul4
     - vmseq.vv and a masked vmadc.vvm at LMUL 4: three chain micro-ops and
       the last, each merging the previous destination, and only the last
       mapping vd
   * - segment_shapes
     - vlseg3e16.v field-major, vsseg3e16.v with vl short of VLMAX,
       vsuxseg2ei64.v with an eight-register index group and vsseg8e8.v:
       range bounds, ``vl``, group and index register of each micro-op
   * - segment_store_sweep
     - every field count, EEW and LMUL of unit-stride segment stores, and of
       ordered indexed segment stores with every legal index EEW, whose
       groups fit v8 to v15 (424 shapes), with vl at VLMAX or random: range
       bounds, ``vl``, group and index register of each micro-op against the
       rule above, computed independently in the testbench
   * - whole_mask_fault_first
     - vl8re64.v, vs8r.v and vmv8r.v with vill set, vmv2r.v at SEW 64 and
       vmv4r.v onto itself (unit, ``vl``, ``sew`` and registers of every
       move micro-op), vlm.v and vsm.v at vl 17, vle64ff.v
   * - permute_groups
     - vrgather.vv and vcompress.vm at LMUL 4, vrgatherei16.vv at SEW 8, LMUL 2
   * - arith_decode
     - vsmul, vsadd and vnclip carry ``exec_commit``, vsmul.vv and vmulh.vv at
       SEW 64 trap as illegal
   * - narrow_pairs_overlap
     - vnsrl.wv at SEW 16, LMUL 4: eight micro-ops in pairs, the registers,
       chain flag, part and old vd of each and the map after it. vnclip.wi
       v16, v16 at LMUL 1 and a masked vnclipu.wx v4, v4 at LMUL 1/2 are
       legal. vd over the upper half of the wide group at LMUL 1, 2 and 4,
       and a masked vd of v0, trap

Results on seed 1 (small): all twenty tests pass. The nineteen older tests
also passed on seeds 2 and 11 (small) and seed 1 (large) before the
narrowing split was added. The two group tests fail when the group fields
are left clear (checked on a copy of the decoder).

Known issues
------------

* The path from ``uop_out.ready`` to the queue pop has no skid buffer, so
  the ready of rename reaches the decode register enables in one cycle.
