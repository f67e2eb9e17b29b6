=========================
Silvester-LCE Build Flow
=========================

1. Overview
===========

The Makefile at the top of the repository lints every shipped build, runs the registered tests in the simulator, checks that synthesis can read the design without structural faults, measures line and branch coverage, runs the formal proofs and runs the mutant table. Continuous integration runs all six steps through ``.ci/run``. The tools behind each step, and their versions, are listed in ``tools/README.rst``. Everything a target writes goes below ``build/``, which is never committed.

2. Targets
==========

The make targets are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Target
     - Action
   * - ``lint``
     - Verilator (``-Wall``) and slang on each shipped build of ``slv_top``, then on the checker list bound into ``slv_top`` and into every library module
   * - ``test``
     - Runs every test of ``dv/tests.list`` in parallel and ends with the line ``N passed, M failed``
   * - ``test-long``
     - Runs every test of ``dv/tests_long.list`` in parallel and ends with its own line ``N passed, M failed``
   * - ``test-<name>``
     - Runs one registered test of either list
   * - ``unit UNIT=<name>``
     - The same as ``test-<name>``
   * - ``coverage``
     - Runs the unit tests and the top-level tests of ``COVER_TOP_TESTS`` in Verilator with line and branch coverage, reports each RTL file and fails below 90% or on an unreached cover point (section 4.3)
   * - ``formal``
     - Runs every proof of ``formal/`` (``doc/formal.rst``)
   * - ``mutants``
     - Runs every fault of ``dv/mutants.tsv`` against its test and fails on a survivor that is not listed as known (section 4.4)
   * - ``elab``
     - The synthesis reader checks the default and the smallest build, and each library module, for latches, combinational loops, undriven and multiply driven nets
   * - ``format``
     - Formats every SystemVerilog file under ``rtl/`` and ``dv/`` in place
   * - ``versions``
     - Prints the versions of the simulator, synthesis, router and equivalence checker

3. Shipped Builds
=================

Lint covers the builds in the following table, and the elaboration check covers the first two.

.. list-table::
   :header-rows: 1

   * - Build
     - MAX_LAYERS
     - LANES_PER_EYE
     - CACHE_KIB
     - MAX_WIDTH
   * - default
     - 16
     - 4
     - 32
     - 1920
   * - smallest
     - 4
     - 2
     - 8
     - 256
   * - lanes3
     - 16
     - 3
     - 32
     - 1920
   * - cache64
     - 16
     - 4
     - 64
     - 1920

4. Tests
========

4.1 Registration
----------------

A test is registered by one line of ``dv/tests.list``. Lines that start with ``#`` are comments. The fields of a line are given in the following table, separated by white space.

.. list-table::
   :header-rows: 1

   * - Field
     - Content
   * - 1
     - Test name, unique in the list
   * - 2
     - Top module of the testbench
   * - 3
     - Sources, comma-separated: ``.f`` lists (paths relative to the list) and single files, relative to the repository
   * - 4
     - Seed of the simulator's random generator
   * - 5
     - ``yes`` for a known failure, else ``no``
   * - 6 onwards
     - ``NAME=VALUE`` parameters of the top module and ``+plusargs``, if any

Tests that CI leaves out for its processor time are registered in ``dv/tests_long.list`` in the same fields. ``make test`` does not read that list. ``make test-long`` runs every test of it in parallel, one per core, in the same folders as ``make test``, and keeps its closing line in ``build/test/summary_long``. A release runs ``make test test-long``, and ``make test-<name>`` runs any test of either list. A test of the long list has a wall-clock limit of ``LONG_TIMEOUT``, 14,400 s by default, whether or not it is a known failure.

4.2 Results
-----------

Each test runs in its own folder ``build/test/<name>/``, where its log is kept as ``sim.log`` and its processor time in seconds as ``processor``. The tests run in parallel, one per core, and each compiles on one thread (``SIM_BUILD_THREADS``), because more threads add processor time when every core already runs a test. A test fails when the simulator exits with a non-zero status, when it runs longer than the wall-clock limit (``TEST_TIMEOUT``, 1,800 s by default, or ``KNOWN_TIMEOUT``, 30 s, for a known failure), when its log holds a line starting with ``FAIL``, or when its log holds no line starting with ``PASS``. The result of each test is one of the statuses in the following table.

.. list-table::
   :header-rows: 1

   * - Status
     - Meaning
     - Counted as
   * - PASS
     - Passed
     - passed
   * - FAIL
     - Failed
     - failed
   * - XFAIL
     - Failed, and listed as a known failure
     - neither, listed on a line of its own
   * - XPASS
     - Passed, though listed as a known failure
     - passed, with a note to take it off the list

``make test`` prints the processor time of all tests and of the longest one, and exits with a non-zero status when any test that is not a known failure fails or leaves no result. A testbench must print a ``PASS`` line only when all of its checks have passed, and must end through a cycle watchdog if it hangs.

4.3 Coverage
------------

``make coverage`` runs the tests of ``COVER_TESTS`` again in Verilator with line and branch coverage points, with the same seed, arguments and parameters. Tests that share a top module, sources and parameters share one build, which is named after the first of them. A unit build is compiled at ``-O0`` on one job, because the C++ compiler takes most of its time and its run lasts seconds. A top-level build is compiled at ``-O1``, and at ``-O0`` for the code that runs once, on two jobs, because its run simulates a whole frame. The top-level builds start first. The builds run on as many jobs as there are cores, but on no more than the free memory holds at 3.5 GB each (``COVER_JOBS``), because the compile of a top-level build holds up to about 3.7 GB per job. ccache keeps the compiled Verilator runtime between builds in ``build/ccache``. The target prints the number, wall time and processor time of the builds and runs.

Coverage points are generated only where the report counts them. ``dv/coverage.vlt`` is passed to every build ahead of the sources and turns coverage off in ``dv/``, ``rtl/check/`` and ``syn/models/``, so the testbenches, the reference model, the checkers and the macro models carry no counters. The points of ``rtl/`` outside the checkers are the same with and without it, and the builds are smaller and faster.

Each top-level build takes far longer than a unit build, so ``make coverage`` runs the unit tests and only the top-level tests named in ``COVER_TOP_TESTS``, and ``make coverage-full`` runs every test of ``dv/tests.list``. The unit tests named in ``COVER_SKIP`` are left out as well, because their builds hold no point, hit or missed, that the rest of the set does not also hold and hit. This was measured at revision 1d0f85e, where leaving them out changed neither figure nor the list of missed points, and ``make coverage COVER_SKIP=`` runs them again. The cover points are read from the logs of the last ``make test`` (``build/test/<name>/sim.log``), which must therefore run first.

``dv/coverage.py`` merges the points of all runs. A point in ``rtl/`` outside ``rtl/check/`` counts as hit when any instance in any run reached it, and the report gives the line and branch figures of each RTL file and of the whole of ``rtl/``. It is written to ``build/coverage/report.txt`` with every missed point. The target fails when either figure is below 90%, when a run left no coverage file (a build that failed, a crash or a time-out), when a line of a coverage file cannot be parsed, when a cover point of the test plan was not reached, or when an exclusion matches no point. A test that fails under Verilator still contributes its points, and its result line is printed.

Points are left out only by a rule of ``dv/coverage_exclusions.tsv``, which gives the file, the exact text of the line and the reason. Code in a generate branch that no test builds has no points in Verilator, so it is neither hit nor missed. The cover points of the test plan are listed in ``dv/cover_points.tsv``. The report sums the COVER lines of all runs for each of them, and a point that need not be reached carries its reason in that file.

4.4 Mutants
-----------

``dv/mutants.tsv`` holds one-line RTL faults, one a row. They are deliberate faults that measure the tests and never enter the product. The columns are given in the following table. Rows are drawn once by ``dv/mutants.sh draw TEST COUNT FILE...``, which picks COUNT lines with ``shuf`` among the lines of the files that a fault operator can change, and gives each line a fault from a fixed list of operators (comparison, logic and arithmetic operators swapped, a constant bit flipped, a negation dropped, or a value forced to zero). A fault that does not build is not drawn. The table is committed before its rows are run, later draws only add rows, and a row leaves the table only when its fault no longer builds or its line is gone.

.. list-table::
   :header-rows: 1

   * - Column
     - Content
   * - id
     - Row number
   * - file, line
     - Line of the fault
   * - test
     - Registered test that is expected to catch it
   * - old, new
     - Text of the line before and after the fault, without indentation

``make mutants`` applies each fault to its own copy of the committed tree under ``build/mutants/<id>/`` and runs its test there, one row per core. The old text is looked for at the row's line, and where the line has moved, at the one line of the file that holds exactly that text. Each row ends with one of the statuses in the following table.

.. list-table::
   :header-rows: 1

   * - Status
     - Meaning
     - Fails the target
   * - caught
     - The test ran and failed by a check, an assertion or its cycle watchdog
     - No
   * - survived
     - The test passed
     - Yes, unless ``dv/mutants_known.tsv`` lists the row as a known survivor or waives it
   * - equivalent, not equivalent
     - The row is listed as equivalent, survived its test, and the equivalence check (eqy, by induction in SymbiYosys) proved or failed to prove the faulty unit equal to the original at the listed parameters
     - Only when not proved
   * - no build
     - The faulty file's module or the test's own sources no longer elaborate in slang
     - Yes
   * - timed out
     - The test ran past its wall-clock limit, which is no catch
     - Yes
   * - line gone
     - No line, or more than one, holds the old text, and the row is named in an error line
     - Yes

``dv/mutants_known.tsv`` gives each row that its own test is not expected to catch, with its verdict and reason. A row marked ``test`` names a later test written for its fault, which runs when the row's own test misses it. At most two rows may be waived.

5. Lint Waivers
===============

All Verilator waivers are kept in ``rtl/lint/waivers.vlt``, and each waiver carries a comment with its reason. The waivers of the port-only unit frames are grouped at the end of the file and are removed unit by unit as the units are written. slang runs without waivers, and any warning it gives fails the target.

6. Continuous Integration
=========================

``.ci/run`` installs the Debian packages that it and the Makefile need (among them python3, ccache and git) if any of their commands is missing, stops with a clear message if one of the preinstalled design tools or of the open proof and coverage tools is absent, and runs ``make -k`` on ``lint``, ``test``, ``elab``, ``coverage``, ``formal`` and ``mutants`` in turn, so every step runs even after another one has failed. It prints the wall time and the processor time (user and system, of every process that the step started) of each step and of the whole run, works with an empty or unset ``HOME``, exits with a non-zero status on any failure and repeats the test totals (``N passed, M failed``) as its last line.

CI must finish within 75 minutes on a 2-core machine and may never take two hours, so its processor time, not its wall time, is the figure that counts. The figures of the last measured run are given in the following table. The run was made on a clean clone at revision c951d35 with an empty ``HOME`` by ``/usr/bin/time -v taskset -c 0,1 .ci/run``, so make saw two cores, while a layout, a gate-level simulation and ``make test-long`` ran on the other six cores of the machine. Its Makefile, test lists and RTL are those of this revision, which changed documents after it.

========  =============  ==================  ===================================================
Step      Wall time (s)  Processor time (s)  Result
========  =============  ==================  ===================================================
lint      122            211                 passed
test      2,048          4,087               164 passed, 0 failed, 6 known failures
elab      4              4                   passed
coverage  1,149          2,286               passed, 99.5% of lines, 98.5% of branches
formal    152            280                 10 of 10 proofs
mutants   69             134                 30 of 30 rows caught, known or waived
Whole     3,544          7,002               passed (6,719 s user, 283 s system)
========  =============  ==================  ===================================================

The processor time of a run depends on the load beside it. In ``make coverage`` of revision 1d0f85e on 8 cores carrying about twice as many jobs as cores, the top-level coverage build took 1,290 s, against about 600 s on two lightly loaded cores.

CI runs every unit test and the top-level tests of ``dv/tests.list``, which keep each target of the requirements measured. Further seeds, builds, display starts and scenarios of the top-level benches are registered in ``dv/tests_long.list``, and a release runs ``make test test-long``. The split is given in ``doc/test_plan.rst``, section 4. The coverage step builds the unit tests less those of ``COVER_SKIP`` and one top-level build for the tests of ``COVER_TOP_TESTS`` (section 4.3). Each test compiles in the simulator on one thread, because more threads add processor time when every core already runs a test, and the coverage builds carry points in the design alone.
