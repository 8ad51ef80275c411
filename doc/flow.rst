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
     - every unit testbench (``unit-<name>`` from ``dv/unit/*/unit.mk``)
       at its CI length, the reference model's self-test, then the lines
       of ``dv/tests/tests.list`` through ``kok_sim`` (see Tests)
     - any failing test that is not in ``dv/tests/known_failing.list``, a
       missing harness or program fragment, or an empty test list
   * - ``soak``
     - every unit testbench at its full length, then every line of
       ``dv/tests/soak.list``, and on the large build the lines of
       ``dv/tests/tests.list`` that ``test`` leaves to the small build
     - the same as ``test``
   * - ``coverage``
     - ``make test`` with Verilator line, branch and cover-point coverage
       on a copy of the repository, then a merged report (see Coverage)
     - a failing test, no coverage data, lines or branches of the RTL below
       90%, a cover point of the test plan never hit that is not listed as
       known missed, or an exclusion without its reason
   * - ``mutants``
     - the rows of ``dv/mutants/mutants.tsv`` whose unit is named in
       ``dv/mutants/joined.list``, each on a copy of the repository
     - a surviving or timed-out mutant, a catching test that fails without
       a mutant, no joined row, more than two waivers, or a waiver without
       its reason
   * - ``formal``
     - the SymbiYosys proofs in ``dv/formal`` listed in
       ``dv/formal/run.py``, the Verilator run of each harness that has one,
       and each deliberate test bug on a copy of its design file
     - a proof that does not pass, an assertion in the Verilator run, or a
       deliberate bug that is not caught
   * - ``model``
     - the Rumur models in ``dv/murphi``, generated, compiled with
       ``-O2 -mcx16`` and run, then each deliberate test bug listed in
       ``dv/murphi/run.py`` on a copy of its model
     - a property that fails on a model, a deliberate bug that is not caught,
       or a run past five minutes
   * - ``synth``
     - the OpenROAD flow's synthesis of the build at ASAP7 and OpenSTA at
       450 MHz, with a per-unit report (see Synthesis below)
     - a failed synthesis or a missing report section. Negative slack is
       printed as a list of failing paths

Continuous integration
----------------------

CI runs ``.ci/run`` on a fresh clone. The script installs the RISC-V
toolchain, ``dtc``, Rumur, ``ccache`` and the ``spike`` Python package, and
stops if Verilator, slang, Yosys or SymbiYosys is missing, because these
come with the machine image. It then runs these steps in order:

- ``make -k -j N lint test elab BUILD=large``
- ``make -k -j N lint elab coverage BUILD=small``
- ``make mutants BUILD=small`` with ``MUTANT_JOBS`` set to N
- ``make formal BUILD=small``

N is the number of cores, but at most one job per 2 GB of available memory,
and the test runner gets the same count (``TEST_JOBS``). The small build's
tests run once, in the instrumented models of ``make coverage``, whose
verdict is that of ``make test``. The large build's test step runs one line
of each program and leaves ``unit-lanedp`` to the small build (see Tests).
Every step runs even when an earlier one
fails, and any failure fails the job. The script prints the time of each
step and of all of them. ``make soak``, ``make model``, ``make synth`` and
the coverage of the large build run outside CI, before a release.

Most of the time goes into Verilator models, so each model is built once
per step and compiled with care:

- The unit testbench models are compiled at ``-O0`` (``TB_VERILATOR_FLAGS``
  in the Makefile), because their C++ builds take longer than their runs.
- ``kok_sim`` is compiled at ``-O1``, and its construction and trace set-up
  code, about half of the C++, at ``-O0`` (``SIM_OPT`` in
  ``dv/sim/sim.mk``). At ``-O2`` a large-build source file took six times
  as long to compile as at ``-O1``.
- Verilator groups the C++ of a model into one compile unit of evaluation
  code and one of set-up code per build job, so ``kok_sim`` gets one job
  per core (``SIM_JOBS``), or the test runner's job count when that is
  smaller.
- Every Verilator build goes through ``ccache`` (``OBJCACHE``), with paths
  hashed relative to the repository. The mutant runs build their
  testbenches with the Verilator flags of ``make coverage``, so a mutant
  build finds the C++ that the small build's coverage step has just
  compiled and recompiles only the compile units that hold changed code.
  Note that Verilator groups the files of a testbench built with ``-j 2``
  into two evaluation units and two set-up units, so a change in one
  module can recompile about half of a large testbench.
- ``unit-seq`` builds and runs its three testbenches side by side.

CI time
~~~~~~~

CI stops a job at 120 minutes. ``.ci/run`` must finish in under 75 minutes
when it is pinned to two cores (``taskset -c 0,1``) in a fresh clone with an
empty home folder, so with an empty ``ccache``, and it aims at half an hour
on eight cores. The processor time of a step hardly depends on the other
load of the machine, while its wall time does, so the budget is planned in
processor time. The test runner writes the processor seconds of every job,
longest first, to ``build/$(BUILD)/logs/cpu.txt``.

The largest consumers are the Verilator builds at ``-O0`` and the
top-level runs. The small build's CI step,
``make -k -j2 lint elab coverage BUILD=small`` with ``TEST_JOBS=2`` and an
empty ``ccache``, used 2,740 processor seconds (45.7 minutes) by
``/usr/bin/time``, with 18 min 13 s of wall time on two jobs. Its jobs in
``cpu.txt`` took 2,371 s, split as follows:

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Jobs
     - Processor time
     - Share of the step
   * - unit testbenches, each built and run (``unit-seq`` 321 s,
       ``unit-exec`` 266 s, ``unit-vlsu`` 231 s, ``unit-lanedp`` 159 s,
       the other four 233 s)
     - 1,210 s
     - 44%
   * - ``kok_sim`` build
     - 427 s
     - 16%
   * - 153 top-level runs (longest ``segment_page`` in step mode, 31 s),
       of which the 54 lines marked ``@small`` took 292 s
     - 667 s
     - 24%
   * - test programs and their Spike logs
     - 67 s
     - 2%
   * - ``lint``, ``elab``, the copy, and the coverage merge and report
     - 369 s
     - 13%

The other steps were not measured on this code, and neither was the whole
script. Our estimate for the whole script is about 134 processor minutes,
made up as follows:

- ``make lint test elab BUILD=large``, about 45 minutes. This is about 49
  minutes estimated for the step without the narrowing, whole-register
  move, load order and queue stress programs, plus about 4 minutes for
  their 16 lines, less what leaves the step: the 54 lines marked
  ``@small`` (44% of the top-level run time on the small build, about 8
  minutes at twice the small build's run time), ``unit-lanedp`` (about 2
  minutes) and half of the random loops of ``unit-seq`` and ``unit-vlsu``
  (about 2 minutes).
- ``make lint elab coverage BUILD=small``, 45.7 minutes as measured above.
- ``make mutants BUILD=small``, about 36 minutes. With the coverage step's
  models in ``ccache``, the baseline build of ``unit-rename_rob`` compiled
  nothing and its mutant ``M003`` took 35 processor seconds with its
  baseline (``dv/mutants/run.py --build small --ids M003``). The ``unit-exec``
  mutant ``M009`` took 108 s of wall time to build, against 294 s for a
  build that found almost nothing in the cache, and its run stopped at the
  first failed assertion within 2 s. The seven rows of ``unit-exec`` and
  ``unit-lbuf`` with their baselines took 664 processor seconds (the same
  command with their seven ids), of which
  about 250 s went into a ``unit-exec`` baseline build that missed the
  cache because its testbench differed from the cached one, which does not
  happen in CI. The 21 rows of ``unit-seq``, ``unit-vlsu`` and
  ``unit-rename_rob`` were not run, and are estimated at about 1,750 s from
  the cost of a row of a testbench of their size.
- ``make formal BUILD=small``, about 7 minutes.

At two cores this is about 67 minutes of wall time if both cores are kept
busy, which the serial parts of each step prevent, so the two-core time
must be measured with ``.ci/run`` under ``taskset -c 0,1`` before it is
relied on.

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
latch cell, and ``check`` then reports it as a logic loop. Concurrent
assertions are skipped because ``read_slang`` cannot lower most of them, and
Verilator checks them in lint and in every test.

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

The small build runs every line of ``tests.list``. The large build runs one
line of each program in ``make test``, and a line that starts with
``@small`` runs on the large build only in ``make soak``. Where a program
has a line with a measured figure, that line is the one kept. Otherwise it is
the line with both ``--l2-latency`` and ``--backpressure``, where there is
one. In the same way a testbench named in ``SOAK_ONLY_UNITS_<build>`` runs in
``make soak`` on that build and in ``make test`` only when ``TESTS`` names it.
``unit-lanedp`` is named for the large build, because the lane datapaths and
their reference package use no build parameter.

A known failure still runs. It is reported with its reason and does not fail
the target, and a listed test that passes is marked as such. The target
ends with a summary line of the form ``N passed, N failed``, in which known
failures are counted apart. ``TESTS="a unit-b"`` runs only the named tests
and testbenches, and a name that matches neither fails the run. Each
top-level run has a wall-clock limit of ``TEST_TIMEOUT`` seconds (900 unless
set). Each testbench target and the ``kok_sim`` build compile a model
first, so they have ``BUILD_TIMEOUT`` seconds (2,700 unless set). A test
that reaches its limit fails.

The runner starts up to ``TEST_JOBS`` jobs at once. Unless it is set, that
is the number of cores, but at most one job per 2 GB of available memory.
The ``kok_sim`` build goes first, then each test program, the unit
testbenches and the top-level runs, each as soon as its harness and program
exist. The reference model's testbench waits for every program, because it
replays their Spike logs. The result lines are printed in list order once
every job has ended, each with its wall time.

Logs are written to ``build/$(BUILD)/logs/``, and the last lines of a failing
log are printed.

Soak
----

``make soak`` is run before a release, on both builds and with more than one
seed (``SEED=N``). It runs the same runner with ``TEST_LIST`` set to
``dv/tests/soak.list`` and ``SOAK`` set, which each ``unit.mk`` turns into
the full length of its testbench. The soak list holds the longer random
streams and the configurations of a program that add little to a run of the
same program in ``tests.list``. It uses the same known-failures list. The
verification document lists what each part adds.

Model checking
--------------

``make model`` runs the Rumur models in ``dv/murphi`` with two threads each.
Each is generated, compiled with ``-O2 -mcx16`` and run with a limit of five
minutes. Then every deliberate test bug listed in ``dv/murphi/run.py`` is
written into a copy of its model, which must fail with the named property.
Idle fields are undefined in every model, so that states differ only in what
matters.

``kok_messages`` works at the level of messages between the load-store unit,
the line buffer and memory. The interface specification gives its sizes and
properties.

``kok_lookup`` models the line buffer cycle by cycle. One rule is one clock
cycle of the lookup stage, the hit read, the store stage and store update,
the wait buffer, fill delivery and install. Its inputs in each cycle are a
load and a store offered by the load-store unit, an R response for any
outstanding ID, a B response for the oldest write, and the choice among
ready waiting requests. The program is three loads or stores over two memory
lines of two words, in every combination, with two MSHRs, two wait buffer
entries and two outstanding writes. Loads are offered only once every older
overlapping store is acknowledged, and stores once every older load is
accepted, as the load-store unit does. Lines carry touch bits and temporal
bits, MSHRs carry them for their joins, and the detection table holds the
temporal bit of every evicted line. A miss of a line that the table marks
nontemporal does not allocate, and before the program starts the table may
hold the first operation's line either way. The victim is chosen a cycle
ahead among lines that no hit read or store update pins and that no fill
installs in the same cycle: the lowest invalid line, else the least recently
used line whose temporal bit is clear, else the least recently used one,
with the other candidate as second choice. A completed MSHR is popped in the
cycle the previous one is freed, so fills can install in consecutive cycles,
which a cover requires at two buffer lines. The model leaves out the minimum
of nontemporal lines in the victim order and the one-cycle hold of a
temporal choice after a nontemporal install. Both only delay or reorder
installs and never let a fill take a line in use.

It runs at three sizes. With two buffer lines and two memory lines a fill
never has to evict a held line, so ``kok_lookup_one_line`` runs the same
model with one buffer line, where the victim compares decide every install,
and ``kok_lookup_three_lines`` runs it with three memory lines, where a fill
chooses between two held lines by their temporal bits. Covers require that
a fill installs a temporal line, that a fill of a nontemporal line does not
allocate, and at three memory lines that a fill passes over a temporal least
recently used line. Rumur fails a cover that is never hit. The properties
are:

- every load returns exactly the program-order value of each word it reads
- a hit read finds its line still held, and a store update finds its line
- no R response returns while a write of its line awaits B
- no line is held twice, and a held line matches memory unless a write of
  it is in flight
- an accepted load waits in exactly one place (lookup stage, hit read, an
  MSHR list or the wait buffer)
- every operation can still complete from every reachable state

The model leaves out the skid registers, invalidation and error responses
(both are in ``kok_messages``), the detection table's capacity and its
one-cycle record delay, aging, store hits in the recency order, the trace
port, bypass loads, multi-beat fills and the AR and AW queues. A B response
arrives at most every other cycle. The second victim choice is never needed
at any of the three sizes. Reaching it takes three memory lines and four
operations, which gave 2.8 million states and did not finish the liveness
check within the limit. The liveness property asks only that completion stay
reachable, so starvation under an unfair order of inputs is not checked.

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
     - ``drawn``, ``killed``, ``survived``, ``timeout``, ``build-timeout``,
       ``equivalent`` or ``waived``
   * - ``note``
     - reason for ``equivalent`` (with the eqy or mcy run) or ``waived``

Lines are drawn with ``dv/mutants/draw.py --count N --seed S``. It lists the
lines of the units' design files that one of the operators below applies to,
splits them into control lines (conditions, or names such as valid, ready,
state, count or pointers) and data lines, and takes half of the draw from
each class with ``shuf`` over a byte stream made from the seed. The operator
and its site on the line are picked from the same seed, so a draw can be
repeated. A later draw only appends rows and skips lines already in the
table. The first draw was 30 rows with seed 1. Three rows (``M011``,
``M012`` and ``M029``) left the table because the rewrite of their units
removed their lines, and draws with seed 2 (``M031``, ``M032``) and seed 3
(``M033``) replaced them, each committed before its first run.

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

``make mutants`` copies the working tree to ``build/$(BUILD)/mutants/repoN``,
one copy per job (``MUTANT_JOBS``, 1 unless set). Each catching test first
runs once without a mutant in a copy, and it must pass. Each mutant is then
written into a copy, checked with ``slang``, built, run and taken out again.
Rows of the slowest tests start first, and each job takes the next row when
it is free. A waived or equivalent row is not run, because its mutant is
known to survive. Its line is still looked up, and a row whose line is gone
is reported as ``line-gone``.

The testbenches are built with the coverage flags of ``make coverage``
(``COVERAGE_VERILATOR_FLAGS``), so that ``ccache`` holds every file of the
unmutated models once the small build's coverage step has run, and they
write their coverage data under ``build/$(BUILD)/mutants/coverage``. They
run at their soak length (``SOAK`` set), at which every row of the table
was killed, so a shorter CI length never lets a row survive.

A unit testbench target ``unit-<name>`` has a companion ``unit-<name>-build``
that only builds its models, so the build and the run of a mutant are
limited apart:

- The build has the test target's build limit (``BUILD_TIMEOUT``, 2,700 s
  unless set). A build error is reported as ``not-built`` and a build past
  the limit as ``build-timeout``. Neither is a kill.
- The run has five times the clean run's time, and two minutes at least. A
  failing check or the testbench's cycle watchdog kills the mutant. A run
  past the limit is a ``timeout``.

The mutant runs set ``UNIT_STOP_AT_FAILURE``, and each testbench then stops
at its first failing test. ``unit-seq`` runs its decoder, sequencer and
rename testbenches in that order and stops at the first that fails, and
``unit-seq-build`` builds only the decoder testbench, so a later testbench
is built only when the run reaches it. ``unit-rename_rob`` runs none of its
tests after the first that fails, and ``unit-exec``, ``unit-vlsu`` and
``unit-lbuf`` end at their first failing test (``+stop_at_failure``).

``timeout``, ``build-timeout`` and ``survived`` fail the target. A row whose
line can no longer be found is reported as ``line-gone``.

``python3 dv/mutants/run.py --build large --record`` writes the results into
the table and drops the ``not-built`` and ``line-gone`` rows, which a later
draw replaces. At most two rows may be ``waived``. A unit joins by adding
its folder name to ``joined.list`` once its own tests pass.

Coverage
--------

``make coverage`` copies the working tree to ``build/$(BUILD)/coverage/repo``
and runs ``make test`` there with ``--coverage-line --coverage-user`` added
to every unit testbench and to ``kok_sim``. The copy keeps its models, test
programs and logs apart from the test builds of ``build/$(BUILD)``, and the
whole output of its ``make test`` is printed. The ``kok_sim`` build also
gets ``dv/coverage/kok_cover.sv``, which binds the cover points of the test
plan to the block's ports. Instrumented builds get twice the test target's
build limit (``BUILD_TIMEOUT`` 5,400 s) unless one is given.

Verilator's generated main names its data file only from the command line,
and many runs share one working folder. ``dv/coverage/coverage_file.cpp`` is
linked into every coverage build for that reason. It starts the process once
more with ``+verilator+coverage+file+`` naming a file after the process in
``build/$(BUILD)/coverage/data``. ``kok_sim`` writes its data when the
harness ends, in a coverage build only.

The data files are merged with ``verilator_coverage --write`` and annotated
into ``build/$(BUILD)/coverage/annotated``. ``scripts/coverage_report.py``
then counts the line and branch points of every file under ``rtl/`` that
``dv/coverage/exclusions.list`` does not exclude, per unit and in all. A
point counts as covered when any instance of its module reached it, so the
eight lanes of the large build count once. Verilator's line points are
blocks of statements rather than single source lines, and its branch points
are the two arms of each ``if``. A cover point listed in
``dv/coverage/known_missed.list`` with its reason is reported as known when
it is never hit and does not fail the target, in the way
``known_failing.list`` treats tests. The figures, the exclusions and the
cover points are given in the verification document.

Formal
------

``make formal`` runs ``dv/formal/run.py``, which runs every task of each
``.sby`` file with SymbiYosys from the repository root into
``build/$(BUILD)/formal``. A harness reads the design files with
``read_slang -D FORMAL`` and drives the block from free top-level inputs,
which the solver chooses in every cycle. Reset is forced in the first cycle
only. Proofs that need the block's package use ``dv/formal/kok_cfg_pkg.sv``
in place of a build's configuration, which shrinks the sizes (four read IDs,
eight load tags) so that the solvers finish.

Yosys takes immediate assertions and assumptions only, so each harness
states its properties as immediate assertions under ``FORMAL``. The FIFO
harness also states them as concurrent assertions in its other branch, draws
its inputs at random, and runs for 200,000 cycles in Verilator with the
FIFO's own checker bound. The MSHR harness constrains its inputs to the line
buffer's rules with assumptions, so it runs only in the proof. Its exclusive
ownership property is also a concurrent assertion of the MSHR checker
(``a_open_lines_distinct``), which runs in every line buffer and top-level
test.

Each proof has deliberate test bugs in ``dv/formal/run.py``. Each is written
into a copy of the design file, and the named task must fail on it. These
are test bugs, never switches in the design. The installed ``yosys-witness``
cannot convert a counterexample of the PDR engine, and SymbiYosys then ends
the task in an error rather than a failure. The FIFO's ``prove`` task
therefore sets ``aigsmt none``, which skips the conversion, so a PDR
counterexample ends the task as a failure without a trace. The ``bmc`` task
of the same file gives a trace.

.. list-table::
   :header-rows: 1
   :widths: 14 36 20 30

   * - Proof
     - Properties
     - Mode
     - Deliberate bug
   * - ``fifo``
     - ``kok_fifo`` at WIDTH 4 and DEPTH 3 (a depth that is not a power of
       two) against a reference queue: every pushed entry pops exactly once
       and in order, the count matches, and both handshakes follow the
       occupancy, with reset and flush at any time
     - ``prove`` with ABC PDR, unbounded, and ``bmc`` and cover runs to
       depth 12
     - the read pointer does not wrap (``prove``), and the count also rises
       on a push that is not accepted (``bmc``)
   * - ``mshr``
     - ``kok_lbuf_mshr`` with four read IDs: no two entries open for joins
       hold one line, the valid entries are exactly the IDs the harness saw
       allocated and not released, an AR never names an ID that is in use,
       the completion queue holds exactly the IDs whose last beat arrived,
       and it is never full when a last beat arrives
     - bounded, ``abc bmc3`` to depth 16, and a cover run to depth 16
     - the join match compares lines with ``!=``

The MSHR environment assumes what the line buffer guarantees: an indexed
request allocates only when no open entry holds its line, a join names a
line that an open entry holds, allocation waits for a free ID and room in
the AR queue, R beats come only for IDs whose AR was sent, the completion
queue is popped only when it holds an entry, and only a popped ID is
released. The line address that allocates is the one looked up.

``make formal BUILD=small`` passed all nine of its checks on cores 2 to 7
of the shared machine, in two runs: the whole target before the pointer bug
was planted again (eight checks, 7 min 3 s, 1 min 55 s of processor time)
and the FIFO proof alone after it (six checks). It now runs in CI.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Result
   * - ``fifo`` prove
     - passed, proved by ABC PDR with no bound
   * - ``fifo`` bmc and cover
     - passed to depth 12, a pop from a full FIFO reached in the cover run
   * - ``fifo`` in Verilator
     - passed, 200,000 random cycles with no failed assertion
   * - ``mshr`` bmc
     - passed to depth 16. A bound of 24 was tried once and reached depth
       16 in six minutes, each step taking about twice as long as the last
   * - ``mshr`` cover
     - passed, to depth 16
   * - deliberate bugs
     - all three caught: the FIFO pointer bug by ``prove`` (ABC PDR), the
       FIFO count bug and the MSHR join bug by ``bmc``. A bounded run does
       not catch the pointer bug, because the out-of-range read gives a
       value that the solver may choose

ABC PDR was also tried on the MSHR properties with no bound. It proved four
of the six within 15 minutes and not the other two, so the proof stays
bounded. The free-list conservation of rename and a bounded progress
property have no proof yet. The rename harness needs the reorder buffer's
commit order and the issue unit's busy flags as assumptions, and was not
written.

Synthesis
---------

``make synth`` synthesizes the whole build (top ``kok_vpu``) with the
synthesis step of the OpenROAD flow, maps it to the ASAP7 RVT cells at the
slow corner (SS, 0.63 V, 100 C) and times the netlist with OpenSTA against
the same libraries. The flow is found through ``FLOW_HOME``, which must name
the ``flow`` folder of an OpenROAD-flow-scripts installation with its own
Yosys and OpenROAD. OpenSTA (``sta``) and ``python3`` must be on ``PATH``.
Each run starts with the flow's ``clean_synth``, writes into
``build/$(BUILD)/syn/<top>`` and uses two threads.

``SYNTH_TOP`` synthesizes one unit alone from the same config and SDC, for
example ``make synth BUILD=small SYNTH_TOP=kok_lane``. The unit's interface
ports become one port per signal (``cmd.pipe_cmd``), every port gets the
block's port constraints, and the report gives the unit as one row.

The flow reads ``syn/config.mk`` and ``syn/constraint.sdc``, which are meant
to serve ``make pnr`` as well. The settings that differ from the flow's
defaults are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Reason
   * - ``SYNTH_HDL_FRONTEND = slang``
     - the RTL uses interfaces, packages and other SystemVerilog that only
       the slang frontend reads
   * - ``SYNTH_SLANG_ARGS = --unroll-limit=100000``
     - the age matrices of the line buffer victim choice and the detection
       table unroll past slang's default of 4,000 iterations
   * - ``SYNTH_ARGS = -noabc -nofsm -noshare``
     - ABC runs once, at the end, on the liberty cells. FSM extraction spent over
       five minutes on one line buffer register and SAT-based sharing over
       ten minutes on the large build, neither finishing. State encodings
       and shared operators are chosen in the RTL
   * - ``ADDER_MAP_FILE`` empty
     - adders are left to ABC
   * - ``SYNTH_CANONICALIZE_TCL = syn/keep_units.tcl``
     - keeps every unit as its own module, so cells and paths can be
       reported per unit. Logic is not optimized across unit boundaries
   * - ``SYNTH_SLANG_ARGS += --allow-toplevel-iface-ports``
     - lets a unit with interface ports be synthesized alone
   * - ``CORNER = WC``, ``CORNERS = WC BC``
     - maps at the slow corner and gives the layout flow both corners
   * - ``WC_LIB_FILES``, ``BC_LIB_FILES``
     - the corner's cell libraries and the macros' liberty views
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - ``fakeregfile_32x46``, ``fakeregfile_64x64`` and
       ``fakeregfile_128x64``, which the flow reads as black boxes in place of
       their simulation models in ``rtl/common``
   * - ``MACRO_PLACE_HALO = 2 2``, ``GDS_ALLOW_EMPTY = fake.*``
     - keeps cells 2 um off the macros, and accepts the macros' empty layouts

Constraints
~~~~~~~~~~~

Every port is assumed to face a flop on the same clock in the scalar core,
the MMU or the AXI fabric, which gets 30% of the period on its side of the
boundary.

.. list-table::
   :header-rows: 1
   :widths: 35 20 45

   * - Constraint
     - Value
     - Note
   * - ``clk`` period
     - 2222 ps
     - 450 MHz, ideal clock before placement
   * - input delay, maximum and minimum
     - 667 ps, 111 ps
     - 30% and 5% of the period, on every input but ``clk``
   * - output delay, maximum and minimum
     - 667 ps, 44 ps
     - 30% and 2% of the period, on every output
   * - input drive
     - ``BUFx2_ASAP7_75t_R``
     -
   * - output load
     - 3.9 fF
     - four ``BUFx2`` inputs, the flow's ABC load
   * - ``rst``
     - false path before placement
     - see below

The synchronous reset goes from its port to every unit on one net. The net
is unbuffered until placement, so its delay in a pre-layout run means
nothing. ``syn/timing.tcl`` sets ``pre_layout`` before it reads the SDC, and
the SDC then cuts every path from ``rst``, so only data paths are reported.
The flow's own stages read the SDC without that variable and time the reset.

RAM arrays
~~~~~~~~~~

The flow refuses an inferred memory of more than 4,096 bits
(``SYNTH_MEMORY_MAX_BITS``), and ``make synth`` keeps that limit. The RAM
wrappers map every larger ``kok_ram_1r1w`` onto register file macros, as
listed in the RAM macros section of the microarchitecture note, and the
flow reads the macros as black boxes. An earlier run of
``make synth BUILD=small`` found 86 inferred memories and none past the
limit. The largest is the line data at exactly 4,096 bits (8 x 512).

On the large build the load-store unit does not pass this check. The
segment image of the store queue (``seg_image`` in ``kok_vlsu_stq``, eight
fields of two 512-bit beats) is inferred as one memory of 8 x 1,024 bits,
and ``make synth BUILD=large SYNTH_TOP=kok_vlsu`` stops in memory inference.
The send stage reads every field of the image at once, so it cannot move
onto a one-port-read macro as it stands. It is listed as a known issue. A
run with ``SYNTH_MEMORY_MAX_BITS=8192`` on the make command line, which
lets this array through as flops and changes nothing else, passed memory
inference and was stopped by hand after 55 minutes in technology mapping,
to free the machine for the other checks. The large load-store unit
therefore has no figures.

Reports
~~~~~~~

``scripts/timing_report.py`` reads the flow's cell report
(``synth_stat.txt``) and the OpenSTA reports that ``syn/timing.tcl`` writes
to ``reports/asap7/kok_vpu/base/timing``, and prints the summary that is
also kept in ``build/$(BUILD)/syn/summary.txt``. It gives the cells and area
of every unit, the failing endpoints and negative slack per unit, and the
five worst setup paths of each unit by start and end point. A path belongs
to the unit of its capturing flop, and paths to output ports are listed
under the top level. Negative slack does not fail the target, and those
paths are printed again as a list of failing setup paths. A missing report,
a unit without cells or paths, or cell counts that do not add up to the
design total fail the target.

The summary also gives the worst slack of the paths that start at a flop.
For a unit synthesized alone this leaves out its input ports, whose 667 ps
of input delay stands for the neighbouring unit and a wire. Note that the
flow's ABC step maps against the clock period alone and is never told the
input delays, so a path from an input port is mapped as if it had the
whole cycle. A unit run also lists every output port whose worst path
starts at an input port, or starts at a flop and reaches the port more than
150 ps after the clock edge. That is about the clock-to-output delay of a
flop and one gate with its fanout at the slow corner. The per-signal data
is kept in ``boundary.rpt`` next to the other reports.

Results
~~~~~~~

Neither build has been synthesized whole on the current RTL. Every run
below was made on a machine shared with six other jobs, with each job
limited to six of the eight cores.

- ``make synth BUILD=small`` was stopped by hand after 33 minutes, at
  13.2 GB resident, in the fine optimization ahead of technology mapping,
  because the machine's memory and swap were both used up. An earlier
  attempt was killed by the kernel at 7.0 GB after 58 minutes.
- ``make synth BUILD=large`` was not started. Its elaborated netlist is
  about 3.5 times the small build's, and its load-store unit stops at the
  memory check (see RAM arrays).

Both builds were therefore synthesized unit by unit with ``SYNTH_TOP``,
from the same config and SDC. Each unit port carries the block's port
constraints, so no path between units is timed whole. The table gives
every unit run on the current RTL, with the worst setup slack of all paths
and of the paths that start at a flop, both at the slow corner. Each row
was measured by ``make synth BUILD=<build> SYNTH_TOP=<unit>``.

.. list-table::
   :header-rows: 1
   :widths: 16 8 11 10 10 10 35

   * - Unit
     - Build
     - Cells
     - Area (um2)
     - Slack (ps)
     - From flops (ps)
     - Worst path
   * - ``kok_lane``
     - large
     - 149,064
     - 17,700
     - -199
     - 183
     - ``spread_valid[1]`` port to ``g_pipe[1].u_pipe.g_fxp.u_fxp.w_value``
   * - ``kok_lane`` (before the ALU carry change)
     - small
     - 129,057
     - 15,300
     - -125
     - 173
     - ``spread_valid[1]`` port to ``g_pipe[1].u_pipe.g_fxp.u_fxp.w_value``
   * - ``kok_issue``
     - large
     - 109,254
     - 13,600
     - 132
     - 394
     - ``ctrl.squash`` port to ``lanes.xlu_wr_grant`` port

Every failing path of the lanes starts at an input port from the spread
stage (``kok_xlu_spread``), which feeds the spread operands of ``vzext``
and ``vsext`` into the integer pipes in X. The worst paths are listed below, with the
best slack each reached. In the block both ports are driven from spread
stage flops, through one multiplexer for ``spread_b``, and cross the lane
array on their way. The lanes' own paths meet timing with 183 ps to spare
on the large build.

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 36

   * - Path
     - Large (ps)
     - Small (ps)
     - Logic after the port
   * - ``spread_valid`` to the fixed-point pipe's ``w_value``
     - -199
     - -125
     - operand select with a fanout of 64, the adder and the result select
   * - ``spread_b`` to the fixed-point pipe's ``w_value``
     - -100
     - not measured
     - the same without the select fanout

The mask fragment path that failed before (``mask_fragment`` through the
ALU adder's carry chain into ``w_result``, -47 ps on the small build) now
has 521 ps to spare on the large build. The ALU adder no longer sends the
v0 carry through its prefix network. A second generate network starts
every element with a carry of one, and each element picks one of the two
carries by its v0 bit (``LATE_CARRY`` in ``kok_lane_adder``). The small
build's lane was not run again after this change, and its row above still
holds the old adder, where the fragment path had 78 ps to spare.

The large build's line buffer (``make synth BUILD=large SYNTH_TOP=kok_lbuf``)
was stopped by hand after 56 minutes, 49 of them in technology mapping,
before it finished, so its MSHR and tag CAMs are not timed.
The small build's issue, load-store, line buffer and cross-lane units, the
large build's cross-lane unit, and the sequencer, rename and reorder buffer
of both builds were not synthesized on the current RTL. The figures of an
earlier RTL follow.

Earlier RTL
~~~~~~~~~~~

The small build was measured with ``make synth BUILD=small``, on the RTL as
it stood before the last integration fixes (the line buffer's zeroing gate,
the issue unit's busy hold after a load and the reorder buffer's squash
shadow), which were not synthesized again. It has
543,017 cells and 71,600 um2 of cell area, and it meets setup at the slow
corner with a worst slack of 77 ps and no failing endpoint. The worst path
of each unit is listed below, with slack in picoseconds.

.. list-table::
   :header-rows: 1
   :widths: 16 12 10 62

   * - Unit
     - Cells
     - Slack
     - Worst path
   * - ``kok_sequencer``
     - 4,515
     - 669
     - ``u_dispatch_queue.entries`` to ``u_splitter.hold``
   * - ``kok_rename``
     - 12,578
     - 1,037
     - ``u_rob`` ``head_seq`` to ``u_rename`` ``draining``
   * - ``kok_rob``
     - 23,419
     - 1,130
     - an unnamed ``u_rob`` flop to ``u_scalar_ram.rd_data``
   * - ``kok_issue``
     - 36,993
     - 447
     - ``u_vlsu`` ``u_agen.g_line_va`` to ``u_mem_queue.tail``
   * - ``kok_lane`` (two)
     - 146,899
     - 77
     - ``u_vlsu`` through ``u_issue`` to a lane's ``g_bank[2].u_bank.rd1_data``
   * - ``kok_xlu``
     - 1,446
     - 1,551
     - lane ``rd_bank_q`` to ``done_scalar``
   * - ``kok_vlsu``
     - 183,311
     - 256
     - an unnamed ``u_rob`` flop to ``u_stq.f_last``
   * - ``kok_lbuf``
     - 125,935
     - 794
     - ``inval_line`` port to ``u_lines.u_data.mem``
   * - top level
     - 7,921
     - 785
     - ``u_vlsu`` ``u_stq.retire_ptr`` to ``status_busy``

These figures were measured before the RAM wrappers mapped to macros. More
than half of the flops in ``kok_vlsu`` and ``kok_lbuf`` were RAM wrapper
arrays then, and the small build's load-queue slots now sit in macros. Note
that the worst lane path crosses three units before it
reaches a register bank, and it has no wire delay yet. ``check_setup`` reports ``axi_bready`` and
``axi_rready`` as unconstrained, because they depend only on ``rst``.

The lane was also synthesized alone with
``make synth BUILD=small SYNTH_TOP=kok_lane``, on the lane RTL before its
datapath rewrite (code of 2026-12-20). It has 74,079 cells, 8,790 um2 of
cell area and 7,209 flops. With the block's port constraints on every lane
port it meets setup with 555 ps to spare, from ``cmd.net_cmd`` to a bank read
register. This slack is not comparable with the block's, whose worst lane
path starts in two other units.

The load-store unit of the small build was synthesized alone with
``make synth BUILD=small SYNTH_TOP=kok_vlsu`` once its load-queue slots had
moved to twelve ``fakeregfile_32x46`` macros. It has 99,411 cells and
14,100 um2 of area with the macros, against 183,311 cells in the block run
above, and meets setup with 269 ps to spare, from ``ctrl.squash`` to
``mem_uop.ready``.

Hold, the fast corner and post-layout timing are not checked by
``make synth``.
