Cross-lane unit
===============

The cross-lane unit (``kok_xlu``) sits on the operand network between the bank
reads of every lane and the function units. Today it does two jobs: it sends
the v0 bits of a masked micro-op to every lane, and it executes ``vmv.x.s``.
It also packs the mask results of compares and carry-outs. Its own micro-ops
leave the in-order cross-lane queue of the issue unit.

Mask fragment
-------------

The mask bits of one micro-op are bits ``elem_base`` onwards of v0, at most
VLENB of them, and they always lie in one lane's 128-bit slice of v0. When a
masked micro-op is selected, every lane reads both beats of v0 in the next
cycle. The unit then picks the slice of lane ``elem_base``/128 and shifts it by
``elem_base`` mod 128 in steps of VLENB/8 bits (the element count of one
register at SEW 64), and registers the result. The lanes see it in the cycle
their first beat is in X.

.. list-table::
   :header-rows: 1

   * - Cycle after select
     - Event
   * - 1
     - v0 read in every lane
   * - 2
     - slice picked and shifted, fragment registered
   * - 3
     - fragment used by beat 0 in X, kept by the lane for beat 1

The read costs masked micro-ops one cycle compared with unmasked ones.

Mask result packing
-------------------

A compare (``vms*``) or carry-out (``vmadc``, ``vmsbc``) micro-op runs in the
ALU pipe of every lane and produces one flag per element. Its elements are
bits ``elem_base`` onwards of the destination, at most VLENB of them, so they
always lie in one lane's slice of the destination. Each lane registers, after
X, the flag of every element of the beat and whether the element is active.
Lane l, beat b holds elements (16l + 8b)/SEW onwards of the micro-op, and the
unit places each lane's flags at that position of a VLENB-bit fragment. It
collects beat 0 in one cycle, adds beat 1 in the next and registers the
fragment, which every lane receives in its P2 stage.

.. list-table::
   :header-rows: 1

   * - Cycle after the first read (R0)
     - Event
   * - 1, 2
     - beat 0 and beat 1 in X, flags registered in every lane
   * - 2
     - beat 0 flags placed
   * - 3
     - beat 1 flags placed, fragment registered
   * - 3, 4
     - old vd beats read (P1)
   * - 4, 5
     - destination beats written (P2), the fragment's active bits replacing
       the destination bits from ``elem_base`` on

With LMUL above 1 each micro-op reads the previous micro-op's destination as
old vd, so the mask destination is built as a renamed chain.

Widening, narrowing and extension spreads are not built.

Scalar move
-----------

``vmv.x.s`` reads beat 0 of vs2, which holds element 0 in lane 0 at every SEW.
The unit sign-extends the element from SEW to 64 bits and reports it on
``xlu_done`` with the micro-op's ``rob_idx`` three cycles after select. A
squash clears both result stages, so no result is reported for a dropped
micro-op.

Limitations
-----------

Permutations, slides, compress, reductions, mask population and first-set,
and widening and narrowing spreads are not built. The operand network port
already carries a beat of every lane for them.
