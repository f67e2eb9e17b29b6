=========================
Silvester-LCE Build Flow
=========================

1. Overview
===========

The Makefile at the top of the repository lints every shipped build, runs the registered tests in the simulator and checks that synthesis can read the design without structural faults. Continuous integration runs ``make lint test elab`` through ``.ci/run``. The tools behind each step, and their versions, are listed in ``tools/README.rst``. Everything a target writes goes below ``build/``, which is never committed.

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
     - Builds every registered test in Verilator with line and branch coverage, runs it and prints the totals over ``rtl/`` outside the checkers
   * - ``mutants``
     - Runs every fault of ``dv/mutants.tsv`` against its test and prints the results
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

Each test runs in its own folder ``build/test/<name>/``, where its log is kept as ``sim.log``. The tests run in parallel, one per core. A test fails when the simulator exits with a non-zero status, when it runs longer than the wall-clock limit (``TEST_TIMEOUT``, 180 s by default, or ``KNOWN_TIMEOUT``, 30 s, for a known failure), when its log holds a line starting with ``FAIL``, or when its log holds no line starting with ``PASS``. The result of each test is one of the statuses in the following table.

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

``make test`` exits with a non-zero status when any test that is not a known failure fails. A testbench must print a ``PASS`` line only when all of its checks have passed, and must end through a cycle watchdog if it hangs.

4.3 Coverage
------------

``make coverage`` builds each registered test again in Verilator with coverage points, runs it with the same seed, arguments and parameters, and merges the results. Only points in ``rtl/`` outside ``rtl/check/`` are counted. The annotated sources are written to ``build/coverage/annotated/``, where ``%00`` marks a line or branch that was reached fewer than ten times. No threshold is applied yet, and a test that fails under Verilator still contributes its points.

4.4 Mutants
-----------

``dv/mutants.tsv`` holds one-line RTL faults, one a row, with the columns in the following table. Rows are drawn once by ``dv/mutants.sh draw TEST COUNT FILE...``, which picks COUNT lines at random among the lines of the files that a fault operator can change, and gives each line a fault from a fixed list of operators (comparison, logic and arithmetic operators swapped, a constant bit flipped, a negation dropped, or a value forced to zero). A fault that no longer builds is not drawn. The table is committed before its rows are run, and later draws only add rows.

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

``make mutants`` applies each fault to its own copy of the repository under ``build/mutants/<id>/`` and runs its test there. A line that has moved is found again by its text where that text occurs once in the file. A row is reported as caught, survived, no build, or line gone (no line holds the old text). The target is not part of continuous integration yet.

5. Lint Waivers
===============

All Verilator waivers are kept in ``rtl/lint/waivers.vlt``, and each waiver carries a comment with its reason. The waivers of the port-only unit frames are grouped at the end of the file and are removed unit by unit as the units are written. slang runs without waivers, and any warning it gives fails the target.

6. Continuous Integration
=========================

``.ci/run`` installs the Debian packages that the Makefile needs if any of their commands is missing, stops with a clear message if one of the preinstalled design tools is absent, and runs ``make -k lint test elab``, so every step runs even after another one has failed. It works with an empty or unset ``HOME``, exits with a non-zero status on any failure and repeats the test totals as its last line.
