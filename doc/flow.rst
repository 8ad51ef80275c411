Build and sign-off flow
=======================

Every check runs from the repository root through make. The build is picked
with ``BUILD=large`` (the default) or ``BUILD=small``, which selects
``rtl/large.f`` or ``rtl/small.f``, and outputs go to ``build/$(BUILD)/``.
Random tests take ``SEED=N``, which is 1 unless given.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Target
     - What it runs
     - What fails it
   * - ``lint``
     - ``verilator --lint-only -Wall`` and ``slang`` on the design list and
       ``rtl/checks.f``, with ``kok_vpu`` as the top
     - any warning or error from either tool
   * - ``elab``
     - Yosys ``read_slang`` on the design list, then ``hierarchy``,
       ``proc``, ``flatten`` and the checks in ``syn/elab.tcl``
     - a latch, an SR cell, a combinational loop, an undriven or multiply
       driven net, or a register with an initial value
   * - ``test``
     - every unit testbench (``unit-<name>`` from ``dv/unit/*/unit.mk``),
       then every line of ``dv/tests/tests.list`` through ``kok_sim``
     - any failing test that is not in ``dv/tests/known_failing.list``, a
       missing harness or program fragment, or an empty test list
   * - ``mutants``
     - the rows of ``dv/mutants/mutants.tsv`` whose unit is named in
       ``dv/mutants/joined.list``, each on a copy of the repository
     - a surviving or timed-out mutant, a catching test that fails without
       a mutant, no joined row, more than two waivers, or a waiver without
       its reason

CI runs ``make -k lint test elab`` for both builds from ``.ci/run``, which
first installs the RISC-V toolchain, ``dtc``, Rumur and the ``spike`` Python
package.
Verilator, slang and Yosys come with the machine image, and the script stops
if one of them is missing.

Lint
----

Waivers live in ``rtl/lint/``. ``verilator.vlt`` holds the Verilator
waivers and ``slang.f`` the slang warning set. Every waiver has its reason in
a comment above it, and a new waiver needs the same. slang runs with
``-Wextra`` and treats every warning as an error.

Elaboration
-----------

``read_slang`` ties a variable that nothing drives to the constant x, which
Yosys ``check`` does not report. The script therefore writes the flattened
netlist to ``build/$(BUILD)/elab/kok_vpu.il`` and fails on every net that is
connected straight to an x constant. Don't-care values inside multiplexers
are left alone. An ``always_comb`` block that leaves a variable unassigned on
some path can come out of ``read_slang`` as a feedback path rather than a
latch cell, and ``check`` then reports it as a logic loop. Concurrent assertions are skipped because ``read_slang``
cannot lower most of them, and Verilator checks them in lint and in every
test.

Tests
-----

Each unit testbench ends with the line ``unit-<name>: N passed, N failed``,
and its counts go into the total. A testbench that exits without that line
counts as one failure. A top-level test passes when ``kok_sim`` exits with
0, and its command is::

   ./build/$(BUILD)/kok_sim --elf tests/<name>.elf --commits tests/<name>.commits <options> --seed $(SEED)

The test programs and their Spike logs come from ``dv/tests/tests.mk`` and
the harness from ``dv/sim/sim.mk``. A test can be listed more than once with
different options, and its program is then built once.

A known failure still runs. It is reported with its reason and does not fail
the target, and a listed test that passes is marked as such. The target
ends with a summary line of the form ``N passed, N failed``, in which known
failures are counted apart. ``TESTS="a unit-b"`` runs only the named tests
and testbenches, and a name that matches neither fails the run. Each test and
testbench has a wall-clock limit of ``TEST_TIMEOUT`` seconds (900 unless
set), and a test that reaches it fails.

Logs are written to ``build/$(BUILD)/logs/``, and the last lines of a failing
log are printed.

Mutants
-------

The mutant table holds one row per one-line RTL fault, with the line's old
and new text and the make target that must catch it. Its columns are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Column
     - Content
   * - ``id``
     - ``M`` and a number, never reused
   * - ``unit``
     - RTL unit folder (``seq``, ``rename``, ``rob``, ``issue``, ``lane``,
       ``xlu``, ``vlsu``, ``lbuf``)
   * - ``file``, ``line``
     - where the line was when it was drawn
   * - ``operator``
     - fault applied to the line
   * - ``old``, ``new``
     - the line's code without its comment, before and after
   * - ``test``
     - make target run against the mutant
   * - ``status``
     - ``drawn``, ``killed``, ``survived``, ``timeout``, ``equivalent`` or
       ``waived``
   * - ``note``
     - reason for ``equivalent`` (with the eqy or mcy run) or ``waived``

Lines are drawn with ``dv/mutants/draw.py --count N --seed S``. It lists the
lines of the units' design files that one of the operators below applies to,
splits them into control lines (conditions, or names such as valid, ready,
state, count or pointers) and data lines, and takes half of the draw from
each class with ``shuf`` over a byte stream made from the seed. The operator
and its site on the line are picked from the same seed, so a draw can be
repeated. A later draw only appends rows and skips lines already in the
table. The first draw is 30 rows with seed 1.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Operator
     - Fault
   * - ``eq-ne``
     - ``==`` and ``!=`` swapped
   * - ``lt-le``
     - ``<`` and ``<=``, or ``>`` and ``>=``, swapped in an expression
   * - ``and-or``
     - ``&&`` and ``||`` swapped
   * - ``and-or-bits``
     - binary ``&`` and ``|`` swapped
   * - ``add-sub``
     - binary ``+`` and ``-`` swapped
   * - ``invert-if``
     - an ``if`` condition inverted
   * - ``drop-term``
     - the last term of an ``&&`` or ``||`` removed
   * - ``constant``
     - ``1'b0`` and ``1'b1``, or ``'0`` and ``'1``, exchanged
   * - ``off-by-one``
     - a sized decimal constant moved by one

The catching test is the unit's own testbench where one compiles the unit's
files, and ``test`` otherwise. It can be changed by hand before the table is
first run.

``make mutants`` copies the working tree to ``build/$(BUILD)/mutants/repo``
and runs each catching test there once without a mutant, which must pass.
Each mutant is then written into the copy, checked with ``slang``, run, and
taken out again. A failing check or the testbench's cycle watchdog kills the
mutant. A build error is not a kill, and such a row is reported as
``not-built``. A row whose line can no longer be found is reported as
``line-gone``. A run that passes the wall-clock limit of five times the
clean run, or two minutes at least, is a ``timeout`` and counts as a
survivor.

``python3 dv/mutants/run.py --build large --record`` writes the results into
the table and drops the ``not-built`` and ``line-gone`` rows, which a later
draw replaces. At most two rows may be ``waived``. A unit joins by adding
its folder name to ``joined.list`` once its own tests pass.
