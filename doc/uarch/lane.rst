Lane
====

Each lane (``kok_lane``, parameter ``LANE``) holds bytes 16·LANE to
16·LANE+15 of every physical register and runs the two integer pipes on them.
All lanes receive the same commands from the issue unit in the same cycle and
never arbitrate. A lane derives the element index of each of its bytes from
``elem_base``, its lane number, the beat and SEW.

Register file slice
-------------------

The slice is four banks, each a ``kok_ram_2r1w`` of ``BANK_DEPTH`` rows of 64
bits with byte write enables. Beat b of physical register p is row p/2 of bank
2(p mod 2)+b. Reads are registered in the RAM, so data is available the cycle
after the address.

Ten requesters can read in one cycle: the load-store port, the two v0 beats of
a masked micro-op, the cross-lane read, vs1 and vs2 of each pipe, and old vd of
each pipe. They take bank ports in that order, the first request to a bank on
port 0 and the second on port 1. The issue unit never schedules a third, and
the lane checker asserts it. The requester's bank and port are registered so
its data can be picked from the right RAM output the next cycle.

Writes come from the reset zeroing, the load-store port (one cycle after
acceptance) and the W stage of each pipe. At most one targets a bank in any
cycle.

Integer pipes
-------------

Both pipes are instances of ``kok_lane_pipe`` and carry the same datapath
(``kok_lane_alu``). Each handles one beat per cycle.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - I
     - issue unit selects, command register loaded
   * - R
     - vs1 and vs2 beat read, element range per byte (vstart to vl), scalar
       replicated to SEW
   * - X
     - operands from the banks, ALU at SEW, v0 bits per byte, old vd beat read
   * - W
     - active bytes from the result, others from old vd, beat written

Beat 0 of a micro-op is in R one cycle after select and beat 1 one cycle
later, so the last beat is written four cycles after select (five when
masked). Every micro-op writes all eight bytes of both beats of its
destination. A byte is active when its element lies in [vstart, vl) and, for
masked ops other than ``vmerge``, its v0 bit is set. Inactive bytes take the
old destination, or zero when the micro-op carries no old destination (the
sequencer then guarantees every byte is active).

The v0 bits arrive from the cross-lane unit while the micro-op is in X for
beat 0. The pipe keeps them for beat 1, because the next masked micro-op can
use the broadcast in the following cycle.

Operations
----------

Operand a is vs1 or the scalar, operand b is vs2.

.. list-table::
   :header-rows: 1

   * - op
     - result per element
   * - ``OP_ADD``, ``OP_SUB``, ``OP_RSUB``
     - b + a, b − a, a − b
   * - ``OP_AND``, ``OP_OR``, ``OP_XOR``
     - bitwise
   * - ``OP_SLL``, ``OP_SRL``, ``OP_SRA``
     - b shifted by the low log2(SEW) bits of a
   * - ``OP_MINU``, ``OP_MIN``, ``OP_MAXU``, ``OP_MAX``
     - from the sign or carry of b − a
   * - ``OP_MERGE``
     - a where v0 is set, else b
   * - ``OP_MV``
     - a

Each element width has its own adder, and compares share it with subtract. The
other integer ops, the fixed-point ops, the multiply-accumulate pipe and the
divider are not built. The lane checker asserts that a pipe never receives an
op outside this table. The fixed-point pipe will add its rounding and
saturation behind the same command, which already carries ``vxrm``.
