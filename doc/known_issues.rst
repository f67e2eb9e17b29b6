=============================
Silvester-LCE Known Issues
=============================

1. List
=======

Every failing test, missed target, open check and missing feature is listed in the following table with its reason. A test named here as a known failure is marked so in ``dv/tests.list``, runs in ``make test`` and does not fail it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Slice setup takes 1,938 cycles at MAX_LAYERS 16 against the 1,400-cycle target (``make test-setup_layers16``)
     - The binner's eye-from-layer record adds 21 operations per layer and eye to the 36 of the lanes' transform, about 1,914 operations on the one multiply-add. The pose-to-pixel figure stays within 5,000 cycles (3,370 to 3,701 cycles in ``make test-top_quad_world``).
   * - At CACHE_KIB 8 with four lanes the texel fetch reaches 0.25 pixels per clock (``make test-fetch_smallest`` reports it and does not check it)
     - A 16-line slice cannot hold the lines that 512 queued pixels pin, so misses serialize on memory latency. Full rate is measured at 32 and 64 KiB and with three lanes.
   * - ``top_cylinder_rim`` fails: a wall seen from inside and from above its rim loses pixels at the rim
     - The range test of a cylinder seen from inside takes the heights reached by a cell's four corner rays. Along a row of rays the depth to the far side peaks inside the cell, so a rim seen from above bulges between the corner rays. In the test, cell (5, 6) of the left eye has its corner rays 9 mm above the rim, more than the margin, while pixels (173, 223) to (180, 223) hit the wall 0.1 to 0.3 texel below it. The wall is not listed there and those pixels show the background (0x01004010 where the model gives 0x1293ea6e at (173, 223)). The specification's range test needs a height bound that holds between the corner rays.
   * - No full-size (1920 x 1920) frame test
     - Not written. All top-level tests run on 256 x 256 displays.
   * - Line and branch coverage leaves out most top-level tests (``make coverage``)
     - CI measures coverage over every unit test and the top-level tests of ``COVER_TOP_TESTS`` only, because one top-level build under coverage generates about 330 MB of C++ and took 431 s of processor time (``top_quad_world``, whose run then took 66 s). The 37 top-level tests need 33 builds, about four hours of processor time in all. ``make coverage-full`` runs the whole suite, and it was not run. The figures of the CI set are given in ``doc/test_plan.rst``.
   * - One mutant is waived (``make mutants``)
     - Row 27 (the pending V_TOTAL flag set at reset) is waived, held equivalent by reasoning and not proved (``dv/mutants_known.tsv``). Row 21 is proved equivalent at four lanes by the equivalence check, and row 6 is caught by ``stream_out_restart``, which ``make mutants`` runs after the row's own test misses it. Rows 5, 11, 15, 16 and 32 left the table because their lines are gone or no longer unique, and rows 34 and 35 were drawn in place of the last two.
   * - Timing margin of the multiply-add's normalizing stage
     - Synthesis estimates the block at +43 ps and the routed lane at +41 ps at the slow corner, but the pessimistic wire timing shows -590 ps in ``slv_fp_fma`` (leading-zero shift, rounding and exponent correction in one stage), -229 ps in the filter's premultiply and -229 ps in the blend's factor product (``make synth``). Splitting the normalizing stage changes FP_FMA_LATENCY and every user of the unit.
   * - Binner edge products at -85 ps of wire slack (``make synth-slv_binner``)
     - The 10 x 13-bit partial products of the binner's layer test miss the clock by the wire estimate of the unit built alone, although they have 298 ps of slack with pin loads alone and the layout estimate of the unit meets the clock with 25 ps to spare. The unit's worst paths, at -534 ps, are the normalizing stages of its multiply-adds.
   * - Layout and equivalence of the whole block
     - ``make pnr`` has routed three units alone (``slv_axi_read``, ``slv_filter``, ``slv_lane``). The equivalence proof of the routed filter gave no answer in 20 minutes, and that of the lane was not run. The gate-level top-level test and the start from unknown values were not run.
   * - Tag pipeline proof at 4 and 8 lines, below the shipped 16 (``make formal``)
     - At 16 lines the fill unit's order queue moves to RAM storage. The proof at 16 lines, with invariants on the head queue and the RAM, ran its induction step for 20 minutes on a loaded machine without an answer and was stopped (``doc/formal.rst``, section 2). 8 lines is the largest size proved.
   * - Top-level tests take 40 to 130 s each
     - The testbench's aim is well under a minute per test. The design itself takes about 63% of the time (the eight FP32 lanes most of it), the bound checkers 26% and the reference model 11%.
   * - Simulator restarts under heavy load
     - With the machine loaded far beyond its core count, some top-level runs printed a note of the simulator starting anew and then ran past 20 minutes. Runs on a machine with free cores did not show it.
   * - stream_out_restart_rows2 fails (known failure)
     - When a frame's rows 0 and 1 reach the stream after their slots, every slot of row 2 gets the background, although its pixels were in the buffer about 220 cycles before the slots were reached. This happens with and without a restart. After a restart with every pixel in time, slot (1, 0) also gets an underflow cycle and the background, so two slots are filled instead of one (``make test-stream_out_restart_rows2``).
   * - top_take_discard_early fails (known failure)
     - An APB reset four core cycles after a take point, before the acknowledge, is not discarded. TAKE_DISCARDED stays clear and FRAMES does not count the take, but the reset values become the active copy. The next frame shows their background (zero) from about slot (190, 0) on, every one of its slots is counted as underflow (32,768 per eye), and TIMING_ERROR is raised, although ENABLE is low. An APB reset with the acknowledge high is discarded as specified (``make test-top_take_discard``). The failure was measured with ``make KNOWN_TIMEOUT=1500 test-top_take_discard_early``, because the 30 s limit of known failures ends the run before the reset.
   * - Level tolerance widens many pixel checks
     - Where a layer's LOD lies within 1/8 of a level boundary, the reference accepts either level for that layer, as the requirements allow. At full load this band holds about a third of the pixels (41,309 of 131,072 in ``make test-top_uc4_full_load``), so a level fault confined to that band would not be seen by the pixel check. The lane probe still compares every level outside the band.
   * - CI run time
     - ``.ci/run`` with lint, test and elab finished in 668 s on a clean clone (79 tests passed). Coverage, proofs and mutants were timed only one by one on a machine shared far beyond its cores (``doc/build.rst``), and the whole run was not timed on a quiet machine.
   * - Proof properties a_settle_req and a_settle_ack have no concurrent assertion
     - The crossing's settling bound after reset is proved, but no bound checker holds it, so the simulator does not check it (``doc/formal.rst``, section 6).
   * - ``axi_read`` and ``axi_read_lanes2`` fail under Verilator (``make coverage``)
     - With seed 1 (and 2) in Verilator, the stray-beat phase counts one protocol event fewer than the stray beats sent (75 for 76, and 39 for 40), while the same tests pass in the simulator. Verilator draws other random values, so this is either a fault that the simulator's stimulus misses or an ordering difference in the testbench. The runs still write their coverage.
   * - 50 coverage points of the CI set are missed (``make coverage``)
     - The figures meet the 90% targets, and the files and lines are listed in ``doc/test_plan.rst``, section 8. No tests for them have been written yet.
