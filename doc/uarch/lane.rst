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

Twenty-two requesters can read in one cycle: the load-store port, the two
v0 beats of a masked micro-op, the cross-lane read, both beats of the two
narrow sources of the spread stage, vs1, vs2 and old vd of each integer
pipe, the multiplicands and the addend of the multiply-accumulate pipe,
vs1, vs2 and old vd of the divide pipe, and old vd of a mask or narrowing
result in P1 of each integer pipe.
They take bank ports in that order, the first request to a bank on port 0 and the second on port 1. The
issue unit never schedules a third, and the lane checker asserts it. The
requester's bank and port are registered so its data can be picked from the
right RAM output the next cycle. The load-store port's data leaves the lane
through that select with no further register.

Writes come from the reset zeroing, the load-store port (from the request
register in the issue unit), the W stage of each integer pipe and of the
multiply-accumulate pipe, the P2 stage of each integer pipe, and the divide
pipe's result registers. At most one
targets a bank in any cycle.

Pipes
-----

Every pipe handles one beat per cycle and forms the same per-byte element
range, the scalar replicated to SEW and the v0 bits of each byte. A byte is
active when its element lies in [vstart, vl) and, for masked ops other than
``vmerge``, ``vadc`` and ``vsbc``, its v0 bit is set. ``vmv.s.x`` writes
element 0 only. The mask logical ops count vstart and vl in bits, so their
active range is formed per bit. Inactive bytes take the old destination, or
zero when the micro-op carries no old destination (the sequencer then
guarantees every byte is active).

The three pipes share this logic. The range test, the scalar replication,
the v0 bit of each byte and the merge with the old destination are functions
of ``kok_exec_pkg``, and ``kok_lane_saturation`` holds the saturation flag of
beat 0 for the integer and multiply pipes.

.. list-table::
   :header-rows: 1

   * - Pipe
     - Module
     - Stages
     - Datapath
   * - ALU (pipe 0)
     - ``kok_lane_pipe``
     - I R X W
     - ``kok_lane_alu`` in X, element index for ``vid``
   * - fixed-point (pipe 1)
     - ``kok_lane_pipe``
     - I R X W
     - ``kok_lane_fxp``, first half in X, second half in W
   * - multiply-accumulate
     - ``kok_lane_mac_pipe``
     - I R M1 M2 M3 W
     - ``kok_lane_mac``
   * - divide
     - ``kok_lane_div_pipe``
     - I R X, then iterative
     - ``kok_lane_div``

In the integer pipes vs1 and vs2 are read in R, the datapath runs in X while
old vd is read, and W merges and writes. Beat 0 of an unmasked micro-op is in
R two cycles after select and beat 1 one cycle later, so the last beat is
written five cycles after select (six when masked).

The multiply-accumulate pipe reads the multiplicands in R and the addend in
M1, one cycle later. The addend is old vd, except for ``vmadd`` and
``vnmsub``, which read old vd as operand b in R and vs2 as the addend. The
value that serves as old vd travels with the beat to W for the merge. W of
beat 1 is seven cycles after select.

The divide pipe reads vs1 and vs2 in R and old vd in X, like the integer
pipes. Beat 0 starts the divider in X, and beat 1 waits in a hold register
until beat 0 is done. Old vd, the active bytes and both results are held until
the issue unit sends the two result writes, in consecutive cycles, 2L+4 cycles
after select (one more when masked), where L is the divider latency of the
SEW.

The v0 bits arrive from the cross-lane unit while beat 0 is in X (M1 for the
multiply pipe). Each pipe keeps them for beat 1, because the next masked
micro-op can use the broadcast in the following cycle.

An integer or multiply pipe also reports, one cycle after beat 1 leaves W,
whether any active byte of either beat saturated. The issue unit ORs the flags
of every lane into the micro-op's ``vxsat``.

A compare or carry-out micro-op does not write in W. The ALU pipe registers
its element flags for the cross-lane unit and carries the micro-op through two
more stages: P1 reads old vd, and P2 merges the packed fragment into it and
writes the destination through a separate write port, two cycles after W.
A narrowing micro-op takes the same two stages in either integer pipe, with
the packed results in place of the fragment (see Narrowing pack).

Datapath
--------

The arithmetic of a lane is four leaf units, each working on one 64-bit beat
at the SEW of the micro-op. The ALU and the fixed-point unit share two
building blocks, ``kok_lane_adder`` and ``kok_lane_shifter``. The adder is one
64-bit adder with a spacer bit below every byte, so a carry either passes a
byte boundary or stops there and is replaced by the next element's carry in.
The shifter is one 64-bit logarithmic right shifter whose stages stop at
element boundaries. Left shifts run through it on the bit-reversed beat.

Operand a is vs1 or the scalar replicated to SEW, and operand b is vs2. Flag
outputs come in two forms. ``mask_bits`` has one bit per element of the beat
in element order (bit e for element e, zero above 64/SEW). ``saturated`` has
one bit per byte, set on every byte of an element that saturated, so the pipe
can AND it with its active bytes before it reports vxsat.

.. list-table:: Units and latency
   :header-rows: 1

   * - Unit
     - Stages
     - Inputs in
     - Result in
   * - ``kok_lane_alu``
     - combinational
     - X
     - X
   * - ``kok_lane_fxp``
     - two, the second in front of the W merge
     - X
     - W
   * - ``kok_lane_mac``
     - three
     - M1, addend in M2
     - M3
   * - ``kok_lane_div``
     - iterative
     - start cycle
     - done cycle, see below

Widening, narrowing and extension
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The units never move an element across a beat. The operand network spreads
narrow sources and packs narrow results, and the units expect the following.

- Widening ops (``OP_W*``, including the multiplies) run with ``sew`` set to
  the source SEW. Each narrow source sits in the low half of a 2*SEW slot, and
  the upper half is ignored. The ``.wv`` and ``.wx`` forms take b as a full
  2*SEW element. The result holds 64/(2*SEW) elements of 2*SEW bits. The
  accumulator of a widening multiply-add is a full 2*SEW element.
- Narrowing ops (``OP_NSRL``, ``OP_NSRA``, ``OP_NCLIPU``, ``OP_NCLIP``) run
  with ``sew`` set to the destination SEW. Operand b holds 64/(2*SEW) source
  elements of 2*SEW bits, and each shift amount sits in the low half of its
  2*SEW slot of a. The SEW-bit results are packed into bits 31:0 in element
  order, bits 63:32 are zero, and ``saturated`` follows the packed bytes.
- Extensions (``OP_ZEXT*``, ``OP_SEXT*``) run with ``sew`` set to the
  destination SEW. Each source element sits in the low SEW/2, SEW/4 or SEW/8
  bits of its SEW slot of b.

A scalar replicated at the source SEW fills the low half of every 2*SEW slot,
so the ``.vx`` forms need no extra step.

Spread stage
^^^^^^^^^^^^

In the byte-natural layout the narrow elements of one destination register
come from a part of one source register that other lanes hold. With F
element slots per source element (F = 2 for widening, 2, 4 or 8 for
extension), destination register j of a group takes part j mod F of source
register j/F, and lane l needs the 16/F bytes of that register from byte
(j mod F)·VLENB/F + 16l/F on. These bytes always lie in one beat of one
lane, so for a given lane they are one of 14 fixed chunks, selected by F
and the part.

The spread stage (``kok_xlu_spread``) sits between the bank reads and the
integer and multiply pipes. It spreads up to two narrow sources per
micro-op. Operand b is vs2 of an extension or of a widening ``.vv`` or
``.vx`` op, and operand a is vs1 of a widening ``.vv`` or ``.wv`` op. The
``.wv`` and ``.wx`` forms read their wide vs2 from the banks as usual, and
``.wx`` needs no spread.

A spread micro-op is handled like a masked one. It leaves the distribution
register a cycle late (an integer one goes to the other pipe), and every
lane reads both beats of each narrow source in the cycle where a masked
micro-op reads v0 (S+2). The next cycle the stage picks each lane's chunk,
places its bytes in the slots at the destination SEW and registers both
beats, one register per operand and pipe. The pipe reads neither source
from the banks, and the lane feeds the registered beats to X (M1 in the
multiply pipe) in place of the bank data. Each lane decodes the operand select itself
from the pipe command in R and registers it, so the select does not wait for
a valid from the spread stage, which crosses the lane array. The accumulator of a widening
multiply-add is old vd, read in M1 as for ``vmacc``.

.. list-table:: Spread timing, S the select cycle
   :header-rows: 1

   * - Cycle
     - Event
   * - S+2
     - narrow sources read, both beats, in every lane (v0 as well when masked)
   * - S+3
     - chunks picked and spread, both beats registered for the pipe, first
       read of the wide operands (R0)
   * - S+4, S+5
     - spread beats 0 and 1 used in X, old vd read
   * - S+5, S+6
     - destination beats written

The narrow reads take at most two reads of a bank at S+2, with one
exception. A masked micro-op with two spread sources whose v0, vs1 and vs2
have the same bank parity would need three reads of each of two banks,
which the slot table never grants. Every masked micro-op with two spread
sources therefore starts two cycles late. It reads vs1 at S+2, v0 and vs2
at S+3, and its wide operands from S+4 on in the same pipe as an unmasked
micro-op picked in S. The spread vs1 waits one cycle in an early register of
the stage before it is loaded with vs2. The issue unit keeps the pick that
would meet these reads off (see Issue, Pipe phases).

The command of a widening micro-op carries two SEWs. ``sew`` is the
destination SEW and sets the active bytes, the v0 bits and the element
index. ``data_sew`` is the source SEW, which the datapath and the scalar
replication use. They are equal for every other op.

Both source beats are read at once because, within one destination beat,
some lanes need source beat 0 and others beat 1. The stage registers both
destination beats together, and a pipe starts a micro-op at most every
other cycle, so one register per operand and pipe is enough. The path in
the spread cycle is the bank output select, a route across the lanes, a
14-way chunk select, a 6-way slot select and, for operand a, the early
register select, all from registered controls. ``kok_xlu_spread_check``
asserts that every narrow read comes exactly one cycle before the pipe's
first read (two for the early vs1 read), that the pipe reads no spread
source from the banks, and that each operand is offered exactly while the
micro-op is in X.

Narrowing pack
^^^^^^^^^^^^^^

A narrowing op reads a wide vs2 group of twice the destination EMUL. Each
lane holds its own wide elements, so the pipes compute the narrow results in
place and the operand network moves them to their destination lanes
afterwards. The sequencer gives each micro-op one wide vs2 register.

- With vs2 of two or more registers, destination register j is written by
  micro-ops 2j and 2j+1, which read vs2 registers 2j and 2j+1 (part p = 0
  and 1). Micro-op 2j writes a renamed chain register, and micro-op 2j+1
  reads it as old vd and maps vd+j, like the chain of a compare. With a
  fractional destination EMUL there is one micro-op, part 0.
- Part p fills the lanes of destination half p (lanes p·LANES/2 to
  (p+1)·LANES/2 − 1) and writes the other half from old vd, so every
  micro-op writes a whole register.
- The shift amounts of a ``.wv`` op come through the spread stage like the
  narrow vs1 of a widening ``.wv`` op, part p of vs1 register j placed in
  the low half of each 2*SEW slot.
- ``elem_base``, ``sew`` and ``data_sew`` are those of the destination, and
  ``part`` in the pipe command is the micro-op's part.

The micro-op is an ordinary two-beat micro-op in its pipe (``vnsrl`` and
``vnsra`` in the ALU pipe, ``vnclipu`` and ``vnclip`` in the fixed-point
pipe), so an instruction runs at one micro-op per cycle across both pipes.
Its write follows the mask-result timing instead of W:

.. list-table:: Narrowing timing, R0 the first read
   :header-rows: 1

   * - Cycle
     - Event
   * - R0, R0+1
     - wide vs2 beats 0 and 1 read
   * - R0+2, R0+3
     - W of beats 0 and 1, each gives 32 bits of results, and both are
       registered in the lane's narrow result register at the end of R0+3
   * - R0+3, R0+4
     - old vd beats 0 and 1 read (P1)
   * - R0+4, R0+5
     - destination beats 0 and 1 merged and written (P2)

Beat b of destination lane l takes the narrow result register of lane
2 (l mod LANES/2) + b, the results of its beat 0 in bits 31:0 and of beat 1
in bits 63:32. The route is fixed wiring in ``kok_xlu_spread`` and ends at the
P2 merge, which starts from a register. The merge uses the active bytes that
the lane computed for its own destination bytes in X, restricted to the
half of the micro-op's part.

The saturation flags of a beat belong to results that land in another lane.
The pipe therefore forms, in X, whether the destination element of each of
its four result bytes is active, from ``part``, the beat, ``vstart``, ``vl``
and the micro-op's v0 bits, and reports vxsat in the usual cycle.

ALU
~~~

.. list-table:: ``kok_lane_alu`` ports
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``op``, ``sew``
     - ``op_e``, ``sew_e``
     - operation and SEW (see the conventions above)
   * - ``a``, ``b``
     - 64
     - operands
   * - ``select``
     - 8
     - v0 bit of each byte's element, for ``vmerge`` and the carry of
       ``vadc``, ``vsbc``, ``vmadc`` and ``vmsbc``
   * - ``masked``
     - 1
     - vm = 0. Without it the carry ops take no carry or borrow in.
   * - ``result``
     - 64
     - element results
   * - ``mask_bits``
     - 8
     - compare result, carry out or borrow out of each element, defined for
       ``OP_MS*``, ``OP_MADC`` and ``OP_MSBC`` only

.. list-table:: ALU operations, per element
   :header-rows: 1

   * - op
     - result
   * - ``OP_ADD``, ``OP_SUB``, ``OP_RSUB``
     - b + a, b − a, a − b
   * - ``OP_ADC``, ``OP_SBC``
     - b + a + v0, b − a − v0
   * - ``OP_WADD*``, ``OP_WSUB*``
     - b ± a at 2*SEW, sources zero-extended (``U``) or sign-extended
   * - ``OP_AND``, ``OP_OR``, ``OP_XOR``
     - bitwise
   * - ``OP_SLL``, ``OP_SRL``, ``OP_SRA``
     - b shifted by the low log2(SEW) bits of a
   * - ``OP_NSRL``, ``OP_NSRA``
     - 2*SEW element of b shifted by the low log2(2*SEW) bits of a, low SEW
       bits kept
   * - ``OP_MINU``, ``OP_MIN``, ``OP_MAXU``, ``OP_MAX``
     - chosen by the carry or sign of b − a
   * - ``OP_MS*``
     - ``mask_bits`` set when b compares true against a
   * - ``OP_MADC``, ``OP_MSBC``
     - ``mask_bits`` is the carry out of b + a + v0, or the borrow out of
       b − a − v0
   * - ``OP_ZEXT*``, ``OP_SEXT*``
     - b extended from its low part
   * - ``OP_MAND`` to ``OP_MXNOR``
     - bitwise on the whole beat, ``andn`` and ``orn`` invert a
   * - ``OP_MERGE``
     - a where ``select`` is set, else b
   * - ``OP_MV``, ``OP_MV_S_X``
     - a
   * - ``OP_MVNR``
     - b

``vid`` is formed in the pipe from the element index, so ``OP_ID`` returns
zero here.

Fixed-point unit
~~~~~~~~~~~~~~~~

The fixed-point unit is the datapath of the second integer pipe, so it also
executes the simple ops that either pipe can take: ``OP_ADD``, ``OP_SUB``,
``OP_RSUB``, ``OP_AND``, ``OP_OR``, ``OP_XOR``, the three shifts, min and
max, ``OP_MERGE``, ``OP_MV`` and ``OP_MVNR``, with the same results as the
ALU. The
fixed-point ops are ``OP_SADDU``, ``OP_SADD``, ``OP_SSUBU``, ``OP_SSUB``,
``OP_AADDU``, ``OP_AADD``, ``OP_ASUBU``, ``OP_ASUB``, ``OP_SSRL``,
``OP_SSRA``, ``OP_NCLIPU`` and ``OP_NCLIP``, in every ``vxrm`` mode.

A 64-bit add or a shift followed by a rounding increment does not fit one
stage, so the unit is cut in two. The first half (in X) adds or shifts,
forms the rounding bit of each element and decides saturation. The stage
register is inside the unit and loads when ``valid`` is set. The second half
(in W) adds the rounding bit, packs narrowing results and selects the
saturation value, and its output feeds the old-destination merge directly.
The pipe therefore keeps the I R X W depth of the ALU pipe, and the two pipes
keep opposite beat phases.

The averaging ops add both operands shifted right by one, with the carry out
of their low bits as the carry in, and leave the rounding bit to W. A single
carry in would not do, because ``vasub`` in ``rnu`` can need the low-bit
carry and the rounding bit at once. A narrowing clip saturates when the
shifted value is already out of range, or when it sits at the top of the
range and its rounding bit is set. Both conditions are known in X, so W only
selects.

.. list-table:: ``kok_lane_fxp`` ports
   :header-rows: 1

   * - Port
     - Width
     - Stage
     - Meaning
   * - ``clk``
     - 1
     -
     - clock
   * - ``valid``
     - 1
     - X
     - loads the stage register
   * - ``op``, ``sew``, ``vxrm``
     - ``op_e``, ``sew_e``, ``vxrm_e``
     - X
     - operation, SEW and rounding mode
   * - ``a``, ``b``
     - 64
     - X
     - operands
   * - ``select``
     - 8
     - X
     - v0 bit of each byte's element, for ``vmerge``
   * - ``result``
     - 64
     - W
     - element results
   * - ``saturated``
     - 8
     - W
     - bytes of saturated elements

Multiply-accumulate unit
~~~~~~~~~~~~~~~~~~~~~~~~

The multiplier is an array of signed 17x17 multipliers, one per pair of
16-bit chunks of a and b. Of the sixteen pairs, the two whose product lies
above bit 63 and spans two 32-bit elements are left out, because no op
reads them (``vmulh*`` and ``vsmul`` do not exist at SEW 64). Each chunk is extended with its sign bit when it is the
top chunk of a signed element and with zero otherwise. At SEW 8 each
multiplier takes one byte element. In M1 each multiplier forms its 17
Baugh-Wooley partial products and reduces them to a carry-save pair, whose
sum is the product plus 2^33. M2 places both rows of every pair in a 128-bit
product space, where element e of width W owns bits 2We to 2We+2W−1, and
reduces them together with the addend and a constant in a carry-save tree
whose carries stop at element boundaries. The constant takes out the 2^33 of
each pair and adds the vsmul rounding increment or the negation correction.
M3 makes the final carry-propagate add, selects the low, high or vsmul bits
of each element and applies vsmul rounding and saturation.

No carry-propagate add is made in M1 because a spread operand reaches the
lane from the operand network's registers late in M1. Stopping at the
carry-save pair gives M1 room for that arrival, and M2 takes the second row
of each pair at the cost of two more tree levels.

The addend enters one cycle after a and b, so the issue unit can read old vd
a cycle later than the sources. For ``vmadd`` and ``vnmsub`` the pipe feeds
old vd on b and vs2 on ``addend``. ``vnmsac`` and ``vnmsub`` subtract the
product by inverting both rows of every pair in M2 and correcting the
constant.

.. list-table:: ``kok_lane_mac`` ports
   :header-rows: 1

   * - Port
     - Width
     - Stage
     - Meaning
   * - ``clk``, ``rst``
     - 1
     -
     - clock, synchronous reset of the stage valid bits
   * - ``valid``
     - 1
     - M1
     - beat present, enables the stage registers
   * - ``op``, ``sew``, ``vxrm``
     - ``op_e``, ``sew_e``, ``vxrm_e``
     - M1
     - operation, SEW and rounding mode
   * - ``a``
     - 64
     - M1
     - vs1 or scalar
   * - ``b``
     - 64
     - M1
     - vs2, or old vd for ``vmadd`` and ``vnmsub``
   * - ``addend``
     - 64
     - M2
     - old vd, or vs2 for ``vmadd`` and ``vnmsub``
   * - ``result``
     - 64
     - M3
     - element results, registered by the pipe into W
   * - ``saturated``
     - 8
     - M3
     - bytes of elements where ``vsmul`` saturated

Divider
~~~~~~~

The divider takes one beat per start and works through its elements one at
a time with a radix-2 restoring loop on magnitudes. An element takes SEW + 2
cycles: one to form the magnitudes, SEW iterations, and one to restore the
signs and apply the results of division by zero. One 64-bit adder does the
work of all three steps, and a second one forms the divisor magnitude during
setup. The latency does not depend on the data, so every lane finishes in
the same cycle.

.. list-table:: ``kok_lane_div`` ports
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``clk``, ``rst``
     - 1
     - clock, synchronous reset
   * - ``start``
     - 1
     - takes a beat, only while ``busy`` is clear
   * - ``flush``
     - 1
     - drops the beat in progress, no ``done`` follows
   * - ``op``, ``sew``
     - ``op_e``, ``sew_e``
     - ``OP_DIVU``, ``OP_DIV``, ``OP_REMU`` or ``OP_REM``, and SEW
   * - ``a``
     - 64
     - divisor (vs1 or scalar)
   * - ``b``
     - 64
     - dividend (vs2)
   * - ``busy``
     - 1
     - set from the cycle after ``start`` until the cycle before ``done``
   * - ``done``
     - 1
     - one cycle, ``result`` valid
   * - ``result``
     - 64
     - quotients or remainders

.. list-table:: Divider latency, ``start`` cycle to ``done`` cycle
   :header-rows: 1

   * - SEW
     - 8
     - 16
     - 32
     - 64
   * - cycles
     - 81
     - 73
     - 69
     - 67

A new ``start`` can be given in the ``done`` cycle. Division by zero gives a
quotient of all ones and a remainder equal to the dividend. The signed
overflow case (the most negative value divided by −1) gives the dividend as
quotient and zero as remainder.

Datapath verification
~~~~~~~~~~~~~~~~~~~~~

``unit-lanedp`` (``make test TESTS=unit-lanedp``) drives the four units
alone and compares every beat with ``lane_ref_pkg``, a set of element
functions written from the RVV 1.0 definitions and a beat function that
applies the operand conventions above. The execution cluster testbench can
import the same package.

- Every op is run at every SEW where it is legal, and the rounding ops in all
  four ``vxrm`` modes.
- Directed beats pair eight corner values in every combination: zero, one,
  two, all ones, the most negative value, the most positive value, the most
  negative value plus one, and a random value. Division by zero, the signed
  overflow of ``vdiv`` and ``vsmul``, and saturation at both ends fall among
  these pairs. Random beats follow, each field drawn apart.
- Unused upper halves of widening and narrowing slots carry random bits, so a
  unit that reads them fails.
- The fixed-point and multiply units take a beat on about seven cycles in
  eight, so back-to-back beats and stage enables are both exercised.
- The divider must raise ``done`` exactly at the latency above, with ``busy``
  set in between. Some beats start in the ``done`` cycle of the one before.
  Others follow a flush or a reset given halfway through a beat, and start
  in the first cycle after it, when the divider must already be idle.

- The narrowing pack route of ``kok_xlu_spread`` takes 64 sets of random
  lane results, and every destination beat is compared with the bytes that
  its position takes, worked out from the element layout. A copy with the
  beats of the route swapped fails 512 checks on the small build.

Mask results are compared on ``mask_bits`` alone, and every other op on
``result`` and ``saturated``. ``kok_lane_div_check`` asserts the divider
handshake and its latency per SEW.
