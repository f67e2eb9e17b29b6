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
   * - ``test-<name>``
     - Runs one registered test
   * - ``unit UNIT=<name>``
     - The same as ``test-<name>``
   * - ``coverage``
     - Runs every registered test in Verilator with line and branch coverage, reports each RTL file and fails below 90% or on an unreached cover point (section 4.3)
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

Tests that run too long for every landing are registered in ``dv/tests_long.list`` in the same fields. ``make test`` does not read that list, and ``make test-<name>`` runs any test of either list. A test of the long list has a wall-clock limit of ``LONG_TIMEOUT``, 14,400 s by default, whether or not it is a known failure.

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

``make coverage`` runs every registered test again in Verilator with line and branch coverage points, with the same seed, arguments and parameters. Tests that share a top module, sources and parameters share one build, which is named after the first of them. A unit build is compiled at ``-O0`` on one job, because the C++ compiler takes most of its time and its run lasts seconds. A top-level build is compiled at ``-O1``, and at ``-O0`` for the code that runs once, on two jobs, because its run simulates a whole frame. The top-level builds start first. The builds run on as many jobs as there are cores, but on no more than the free memory holds at 3.5 GB each (``COVER_JOBS``), because the compile of a top-level build holds up to about 3.7 GB per job. ccache keeps the compiled Verilator runtime between builds in ``build/ccache``. The target prints the number, wall time and processor time of the builds and runs.

Coverage points are generated only where the report counts them. ``dv/coverage.vlt`` is passed to every build ahead of the sources and turns coverage off in ``dv/``, ``rtl/check/`` and ``syn/models/``, so the testbenches, the reference model, the checkers and the macro models carry no counters. The points of ``rtl/`` outside the checkers are the same with and without it. In the build of ``binner_lanes4`` the same 19,222 point registrations of those files were generated both ways, while the generated C++ fell from 159.6 MB to 147.3 MB and the build's processor time from 345 s to 300 s (3.4 GB at most both ways). In the build of ``top_quad_world`` the generated C++ fell by only 1% (387.3 MB to 383.4 MB), because nearly all of it is the design. Both builds were run without ccache on the shared 8-core machine with a load of about 20.

Each top-level build takes far longer than a unit build, so ``make coverage`` runs every unit test and only the top-level tests named in ``COVER_TOP_TESTS``, and ``make coverage-full`` runs every registered test. The cover points are read from the logs of the last ``make test`` (``build/test/<name>/sim.log``), which must therefore run first.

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
     - The row is listed as equivalent, survived its test, and the equivalence check (eqy) proved or failed to prove the faulty unit equal to the original at the listed parameters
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

``.ci/run`` installs the Debian packages that it and the Makefile need (among them python3, ccache and git) if any of their commands is missing, stops with a clear message if one of the preinstalled design tools or of the open proof and coverage tools is absent, and runs ``make -k`` on ``lint``, ``test``, ``elab``, ``coverage``, ``formal`` and ``mutants`` in turn, so every step runs even after another one has failed. It prints the time of each step and of the whole run, works with an empty or unset ``HOME``, exits with a non-zero status on any failure and repeats the test totals (``N passed, M failed``) as its last line.

``.ci/run`` was run on a clean clone with an empty ``HOME`` at revision 841c1eb, on the 8 cores with the layout of three units beside it for its first 15 minutes, with the figures of the following table. The processor time is that of the whole run, measured by ``/usr/bin/time``, and the test and coverage figures are the sums that their steps print. Every step passed but mutants, which stopped at row 36, whose line of the stream output the frame start fixes had changed. That row left the table, row 38 was drawn in its place and caught (``dv/mutants.sh run 38``), and ``.ci/run`` was run again at revision daa5b8b on an otherwise idle machine, where every step passed in 1,972 s (lint 64 s, test 1,027 s, elab 4 s, coverage 707 s, formal 126 s, mutants 44 s; 136 passed, 5 known failures, 30 of 30 mutant rows caught, proved equivalent or waived).

.. list-table::
   :header-rows: 1

   * - Step
     - Wall time
     - Processor time
   * - lint
     - 75 s
     - Not measured alone
   * - test (136 passed, 5 known failures)
     - 1,186 s
     - 7,593 s, the longest test 300 s
   * - elab
     - 4 s
     - Not measured alone
   * - coverage (55 builds and 69 runs)
     - 706 s
     - 3,034 s of builds and 1,030 s of runs
   * - formal
     - 133 s
     - Not measured alone
   * - mutants
     - 48 s
     - Not measured alone
   * - Whole run
     - 2,152 s
     - 12,475 s (12,013 s user and 462 s system)

From its processor time, the run needs at least about 6,240 s on 2 cores, 1 hour 44 minutes, within the two-hour limit of CI but not well within it, a figure derived and not measured. Further seeds, builds and display starts of the tests added with it run from ``dv/tests_long.list`` and not in CI (``doc/test_plan.rst``). The coverage builds ran on 6 jobs, the most that the free memory held (section 4.3). At revision e1fe61b, with two compile threads per test and coverage points in the testbench too, ``.ci/run`` had passed in 2,560 s with ``NPROC=6`` and 14,200 s of processor time (test 7,455 s for 117 tests, coverage 4,807 s of builds and 1,231 s of runs). Section 7 gives the effect of each change.

7. Processor Time
=================

CI must finish well within two hours on a 2-core machine, so its processor time, not its wall time, is the figure that counts. Two changes were made after the run of section 6. Each test compiles in the simulator on one thread instead of two (``tools/README.rst``, section 6), and the coverage builds carry points in the design alone (section 4.3). Their figures are given in the following table. The figures after the changes were measured on the shared 8-core machine at a load of about 20, which raises processor time against an idle machine. The test step before them comes from ``.ci/run`` with other jobs beside it, so the difference in that row also carries the spread of the load, while the two build rows were measured side by side.

.. list-table::
   :header-rows: 1

   * - Step
     - Measured by
     - Before
     - After
   * - test
     - ``make test NPROC=3``, the sum that it prints
     - 7,455 s in ``.ci/run`` at revision e1fe61b, two compile threads
     - 6,471 s at revision e575d27, one compile thread, of which 6,310 s in the 55 top-level tests (13 to 354 s each, 103 s at the median) and 161 s in the 65 unit tests; 117 passed, 3 known failures, no run started anew
   * - Coverage build of ``binner_lanes4``
     - The build's command alone, without ccache
     - 345 s, 159.6 MB of C++
     - 300 s, 147.3 MB of C++
   * - Coverage build of ``top_quad_world``
     - Verilator's step alone
     - 387.3 MB of C++
     - 383.4 MB of C++

``make coverage`` was not run in full after the change, so the step's figure is derived. The unit builds took 3,900 s of the 6,038 s at revision e1fe61b, and if they all gain as ``binner_lanes4`` did, about 13%, the step falls by about 500 s, while the top-level builds stay near their 430 s each. With that and the test step above, the run of section 6 would use about 12,700 s of processor time, so 2 cores need at least about 6,350 s (1 hour 46 minutes), a figure derived and not measured. That lies within the two-hour limit of CI, but not well within it, and far from the aim of half an hour. The suite measured had 55 top-level tests, and 29 more have been registered since, 12 of them known failures. At 103 s for each new test that passes and 30 s for each known failure they add about 2,100 s, which brings the whole run to about 14,800 s, or about 2 hours 3 minutes on 2 cores, again derived. The run of the test step itself took 3,917 s of wall time on 3 of the shared cores. The coverage builds' peak memory did not change (3.4 GB at most for the build of ``binner_lanes4`` with and without the change). With the control file, ``make coverage COVER_TESTS=top_limits_small`` built ``top_limits_levels`` in 765 s of processor time with an empty ccache and ran the test to a pass in 27 s. A top-level build took about 430 s in ``.ci/run`` at revision e1fe61b, at a lighter load, so that pair does not measure the change.

Three other ways were looked at and left out. Without module inlining (``-fno-inline``) the C++ of ``top_quad_world`` fell from 383.4 MB to 276.3 MB with the same points, but the build of ``binner_lanes4`` took 302 s against 300 s, and its effect on a top-level run, which simulates a whole frame, was not measured. Unit tests that differ only in a clock or other parameter of their testbench still get one build each, because Verilator fixes parameters at build time, and sharing their builds needs those parameters to become plusargs of the unit testbenches. The lead-ins and the closing lines of the top-level tests were not shortened. A one-frame test starts 26 lines ahead of its frame and runs 4 lines past it, 30 of its 306 lines, and close to half of its processor time is the simulator's compile rather than simulated cycles.
