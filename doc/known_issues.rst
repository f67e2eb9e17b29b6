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
   * - Wrong pixels in slice 1 of the first frame after an immediate take at a new display size (``top_ctl_random_s2``, a known failure)
     - At 4 layers, 2 lanes, 8 KiB and 256 pixels, seed 2, the engine is stopped, the display size 160 x 128 and new grids are committed, and ENABLE rises at line 268 of 276, after slice 0's boundary of frame 3. Frame 3 is therefore skipped and frame 4 is produced from that immediate take, in the design and in the model alike. Rows 32 to 63 of frame 4 are wrong in both eyes, for example right eye pixel (49, 32) 0x139774F9 against the background 0x048EEE05, where lane 1 samples layer 3 and the model finds a miss (u 3.30, v -6.11). ``make test-top_ctl_random_s2 KNOWN_TIMEOUT=1800`` at revision 1a92d22 reports 99.3620% of 311,296 pixels within 1 LSB and a largest error of 497 LSB, and frames 5 onwards match the model.

       The wrong pixels come from the slice pose. While frame 4 is armed, ``slv_frame_ctrl`` opens the pose windows of slices 1 to 3 of the skipped frame 3, because ``window_engaged`` follows ``armed_q`` for every slice other than slice 0. The pose source completes handshakes in the windows of slices 2 and 3 (testbench times 2,206,675 to 2,318,865, 10 time units per core cycle). At those boundaries ``boundary_engaged`` is low, so ``pending_valid_q`` is cleared and ``slice_pose_q`` keeps the pose of frame 1, slice 7. The pose source then misses the windows of slices 0 and 1 of frame 4, and both slices hold a pose. The design starts both setups with the pose of frame 1 (``frame_setup_slice_pose`` at times 2,950,975 and 3,062,565, transform banks 0 and 1), while the model holds the pose handed over in the window of slice 3 of frame 3. The two poses differ by 1.5 degrees and 37 mm. Slice 0 shows no error only because no layer covers rows 0 to 31 of either eye in frame 4. The layer 3 commit in frame 3 plays no part, since both sides take frame 4 from the immediate take's copy. These signals were printed from a copy of the design and testbench outside the repository. A copy of the model that keeps only the poses handed over for produced frames passed the same run, with 100.0000% of pixels within 1 LSB and no error.

       Section 8.3 of the specification decides against the design, because a window opens only for slices of a frame that the engine produces. The design must keep the windows of a skipped frame closed, and open a window under ``armed_q`` only for a slice of the armed frame whose window begins before its line 0. No pose is then handed over in frame 3, and a slice whose window is missed holds the pose of the last produced slice on both sides. The scoreboard checks the window only for produced frames, so it did not report the open windows and the fault showed only in pixels. It must also report ``pose_ready`` high in a window of a frame that is not produced. Neither change has been made, so the test stays a known failure.
   * - At CACHE_KIB 8 with four lanes the texel fetch reaches 0.25 pixels per clock (``make test-fetch_smallest`` reports it and does not check it)
     - A 16-line slice cannot hold the lines that 512 queued pixels pin, so misses serialize on memory latency. Full rate is measured at 32 and 64 KiB and with three lanes.
   * - Full load at the worst texel density underflows (``top_uc4_dense_load``, a known failure)
     - Four layers over every pixel of both eyes at 0.87 level-0 texels per pixel, rolled 0, 15, 30 and 45 degrees, with slow memory and read backpressure, give 99 underflow cycles and 87,208 background slots (48,510 left, 38,698 right) against a target of 0, and keep 43,765 of the frame's 131,072 pixels. The scene reads 18.46 bytes per slot with 128 reads outstanding, at 78.6% bus occupancy over the frame and 90.3% over rows 0 to 31. The layers rolled 30 and 45 degrees exceed the reuse limit of a 64-line slice (section 12.2 of the specification), so their lines are read 3 to 4 times, and the lines that the queued pixels pin fill the slice, so misses wait on memory latency. The texel fetch then delivers a row pair of 512 pixels in well over the 697 cycles of its display. Read once, the scene's texels alone would take two thirds of the bus. The engine skips the row pairs that would end late and keeps the others, every kept pixel within 1 LSB. As a known failure the test is stopped after 30 s in ``make test``, so its figures come from ``make test-top_uc4_dense_load KNOWN_TIMEOUT=900``.
   * - The overload test does not check the skip rule (``top_recovery_overload``)
     - The stall tests check the bound of section 14 of the specification on the flight measured before a stall, and that once a row without a background slot has ended only row pairs whose first slot has passed are skipped. Under overload each eye falls behind and recovers many times in a frame, and the stream shows neither when a row pair was judged nor whether the eye was behind then, so the overload test checks only that whole row pairs follow each late one. In ``make test-top_recovery_stall_data`` both eyes are in time again from row 128 or earlier (3,513 slots filled left, 3,033 right), against row 140 for a ray generator that skips only the row pairs whose first slot has passed.
   * - The left eye keeps less than 400 cycles of margin at full width (``top_full_width`` and ``top_full_width_row928``, known failures)
     - Each eye must end the first row pair of every slice at least 400 cycles before the slot of its first row's last pixel. The setup now writes both eyes' entries of a layer together, so the left eye's transforms are written 1,042 cycles after the boundary and the right eye's at 1,045. The read master's eye priority of section 13 of the specification then serves the right eye first for 6,144 cycles, because its transforms were written last, and the left eye has priority for 3 cycles only. On rows 576 to 703 the left eye's lanes wait 1,102 to 1,521 cycles for the address channel against 409 to 620 for the right eye, and its latency FIFO is full for 587 to 1,056 cycles against 273 to 356. The design follows the specification here, so the rule of section 13 must change before the left eye can keep its margin. The smallest margins over each test's four slices, at revision ab4245f, are given in the following table.

       .. list-table::
          :header-rows: 1

          * - Rows
            - Left eye
            - Right eye
            - Make target
          * - 576 to 703
            - 95 (missed)
            - 793
            - ``make test-top_full_width KNOWN_TIMEOUT=1800``
          * - 800 to 927
            - 405
            - 703
            - ``make test-top_full_width_row800``
          * - 928 to 1,055
            - 141 (missed)
            - 708
            - ``make test-top_full_width_row928``

       No test underflowed, and every pixel of the three runs was within 1 LSB of the model. The pose-to-pixel time of the three runs, at POSE_WINDOW 400, was 4,657 to 4,888 cycles. As known failures, ``top_full_width`` is stopped after 30 s in ``make test``, so its figures come from ``make test-top_full_width KNOWN_TIMEOUT=1800``.
   * - Line and branch coverage leaves out most top-level tests (``make coverage``)
     - CI measures coverage over every unit test and the top-level tests of ``COVER_TOP_TESTS`` only, because one top-level build under coverage generates about 330 MB of C++ and took 431 s of processor time (``top_quad_world``, whose run then took 66 s). The 37 top-level tests need 33 builds, about four hours of processor time in all. ``make coverage-full`` runs the whole suite, and it was not run. The figures of the CI set are given in ``doc/test_plan.rst``.
   * - One mutant is waived (``make mutants``)
     - Row 27 (the pending V_TOTAL flag set at reset) is waived, held equivalent by reasoning and not proved (``dv/mutants_known.tsv``). Row 21 is proved equivalent at four lanes by the equivalence check. Rows 5, 6, 10, 11, 15, 16, 32 and 36 left the table because their lines are gone or no longer unique (row 36's line of the stream output changed with the frame start fixes), and rows 31, 34, 35, 36, 37 and 38 were drawn in their place.
   * - Binner edge products at -85 ps of wire slack (``make synth-slv_binner``)
     - The 10 x 13-bit partial products of the binner's layer test miss the clock by the wire estimate of the unit built alone, although they have 298 ps of slack with pin loads alone and the layout estimate of the unit meets the clock with 25 ps to spare. The unit's worst paths, at -534 ps, are the normalizing stages of its multiply-adds.
   * - Negative wire slack in the datapath units
     - Built alone, the lane, filter, blend, ray generator and slice setup meet the layout estimate but keep -238, -93, -98, -87 and -50 ps of wire slack (``make synth-slv_lane`` and the other unit targets). Synthesis sizes these paths to the estimate and builds their final adders as ripple carries where it allows. The multiply-add's normalizing stage is split and no longer among them. In the whole block the wire slack is -347 ps, worst in the filters' vertical weights (``make synth-top`` at revision 49acba6, +25 ps estimated, 26 unit instances below zero). Routed, the lane has 213 ps, the filter 198 ps, the ray generator 334 ps, the blend 279 ps and the slice setup 528 ps of setup slack at the slow corner (``make pnr``).
   * - Tag pipeline proof at 4 and 8 lines, below the shipped 16 (``make formal``)
     - At 16 lines the fill unit's order queue moves to RAM storage. The proof at 16 lines, with invariants on the head queue and the RAM, ran its induction step for 20 minutes on a loaded machine without an answer and was stopped (``doc/formal.rst``, section 2). 8 lines is the largest size proved.
   * - Top-level tests take 10 to 298 s of processor time each, 132 s at the median (``make test``)
     - The testbench's aim is under a minute per test. In ``.ci/run`` at revision e1fe61b the 55 top-level tests used 7,242 s of processor time, and their wall times were 13 to 322 s with six tests at a time and other jobs beside them. A one-frame test simulates about 105,000 core cycles with eight FP32 lanes, and the simulator's compile takes most of its processor time (45% of the samples of ``top_quad_world``, with the design, checkers, testbench and model at about 2.5% of the samples tied to source). Tests that run two to four frames take the longest, and lead-ins were not shortened. The simulator's batch mode and compile cache were tried for sharing a compile among tests and did not serve (``doc/build.rst``).
   * - Units laid out alone, no floorplan of the block
     - ``make pnr`` lays out every unit alone, with its ports timed as wires to its neighbours. The floorplan of the block, the wires between units and the clock tree of the block are not built.
   * - The binner's layout from its proved parts was resumed by hand (``make layout-slv_binner``)
     - The detailed router was killed for lack of memory on the shared machine, and the flow was resumed from its saved global route with the same settings. A run of ``make pnr-slv_binner`` straight through was not made. The layout proof of the routed netlist against the joined netlist of the parts then passed (``doc/synthesis.rst``, section 8.4).
   * - The binner laid out from its parts is 46% larger than when synthesized whole
     - Synthesis cannot simplify across the borders of the twelve proved parts, so the joined netlist keeps 158,647 tie cells and 16,198 registers more than the binner synthesized whole, and the layout holds 965,309 cells and 122,097 um2 against 659,275 and 97,347 um2 (``doc/synthesis.rst``, section 7). The flat netlist is not proved from the RTL.
   * - The binner builds the eye terms of a cylinder twice in the block (``make synth-top``)
     - Each arc pipeline of the binner's range test forms its own copy of the eye terms, which synthesis of the whole block does not merge, about 24,700 registers and 54,300 cells in the two binners. Forming them once was measured at revision a495a06 (3,123,135 cells against 3,171,808) and taken out again, because the binner's layout and its proof would have had to be run again (``doc/synthesis.rst``, section 9.4).
   * - Lane proof without an answer at the default budget on a loaded machine (``make pnr-slv_lane``)
     - The lane's synthesis proof gave no answer within the default budget of 1,800 s under ``make pnr-slv_lane`` on a machine with about 2 GB free and a load of about 25, although it took 159 s with a peak of 5.9 GB when run again on the same layout (``make equiv-slv_lane EQUIV_BUDGET=3000``). Under load the target can therefore fail with no difference found, and ``equiv.txt`` of the unit tells which proof gave no answer (``doc/synthesis.rst``, section 8.3).
   * - Register file macros read with a changed abstract
     - The platform's LEFs of the register file macros leave M4 open for 0.1 um inside the side edges beside the signal pins, and routing there left thousands of violations (5,662 in the stream output). The layout reads copies whose M4 obstruction covers the whole macro, as the platform's RAM macros do. The real macros' abstracts decide whether this holds.
   * - Simulator restarts under load
     - Some top-level runs print a note of the simulator starting anew after an internal fault and then take twice their processor time or more. It was seen with the machine loaded far beyond its core count, and once with a load of about 12 and one compile thread, where ``top_full_width`` ran past 19 minutes. Tests have a limit of 1,800 s, which leaves room for a restart. No run of ``make test`` in ``.ci/run`` at revision e1fe61b started anew at two compile threads, and none of the 120 runs of ``make test NPROC=3`` at one compile thread did so on a machine with a load of about 20. The cause lies in the simulator and is not known.
   * - Level tolerance widens many pixel checks
     - Where a layer's LOD lies within 1/8 of a level boundary, the reference accepts either level for that layer, as the requirements allow. At full load this band holds about a third of the pixels (41,309 of 131,072 in ``make test-top_uc4_full_load``), so a level fault confined to that band would not be seen by the pixel check. The lane probe still compares every level outside the band.
   * - CI needs about 1 hour 44 minutes on two cores (``.ci/run``)
     - ``.ci/run`` at revision 841c1eb took 2,152 s on the 8 cores with other jobs beside it for part of the run, against an aim of half an hour, and used 12,475 s of processor time, 7,593 s of it in the test step (136 tests) and 4,064 s in coverage. Two cores therefore need at least about 6,240 s, within the two-hour limit of CI but not well within it. The figure is derived and not measured on two cores (``doc/build.rst``, section 6). Further seeds, builds and display starts of the newest tests run from ``dv/tests_long.list`` for this reason.
   * - The texel fetch's reread check fails under the coverage build (``fetch_default`` in ``make coverage``)
     - Under Verilator the layer at 0 degrees of the rolled-layer phase was read 1.07 times per line against the test's own limit of 1.05, where the simulator's run of the same test measures 1.04 and passes. The two simulators draw different random texel footprints. The coverage step reports the failing run and does not fail on it. The limit was not changed.
   * - A quad 2^25 m wide or wider is missing from cells of the right eye (``top_limits_wide``, a known failure)
     - A quad 2^126 m wide and 0.8 m high, 3 m from the viewer and turned 15 degrees about its vertical axis, shows the background instead of the quad in part of the right eye, from pixel (245, 123) onwards at seed 1 in the simulator (88.9% of pixels within 1 LSB against a target of 99.9%), and from pixel (252, 124) at seed 3, the registered seed, in the coverage run under Verilator. No lane sampled the quad in those pixels, which points to the cell listing rather than the intersection. The same scene passed at widths of 2^8 and 2^20 m (``+wide_exponent``) and failed at 2^25, 2^30, 2^40, 2^50, 2^75 and 2^100 m. The specification now limits a quad's width and height to 2^20 m, so the test's scene lies outside the specified range. It stays in the suite as a known failure, because the limit was set after the failure was found and the binner's listing of wider quads was not made conservative.
   * - The invariants of the tag pipeline proof have no concurrent assertion
     - They close the induction and compare the design with the harness's own shadow of every line and queue entry, which no checker keeps, so the simulator does not check them. The properties they support are asserted in ``slv_fetch_tag_check`` (``doc/formal.rst``, section 6).
   * - Three stream order properties are checked by testbench code, not by concurrent assertions
     - a_slot_user, a_slot_last and a_slot_pixel need the display's position and the pixel that each slot should carry, which only the top-level and stream output testbenches hold (``doc/formal.rst``, section 6).
   * - A texture whose neighbouring texels differ by nearly the full range breaks the 3 LSB bound (``top_geo_texture_sharp``, a known failure)
     - With texels drawn at random from the codes 0 to 3 and 244 to 255, 11 of 131,072 pixels were 4 to 6 LSB from the model at seed 1 (``make test-top_geo_texture_sharp KNOWN_TIMEOUT=900``), while every texel position was within 1/256 texel of it and every level matched. One more pixel was 80 LSB off for the reason of the next item. A filter weight that is 1/256 off moves the sample by (T1 - T0)/256, which is 4 LSB of the 10-bit output for texels at 0 and 1. The specification allows 1/64 texel, up to 16 LSB on such a texture, and also asks for every pixel within 3 LSB, so the two bounds cannot both hold for textures of this contrast. The same scene with smooth texel profiles through the same codes passes (``top_geo_texture``). The specification does not yet state the texel contrast for which the pixel bound holds.
   * - The reference model keeps one alternative per layer and pixel (``top_geo_texture_sharp``)
     - Where a hit lies within 1/128 texel of a layer's edge and its LOD within 1/8 of a level boundary, the model accepts the miss as the layer's alternative and drops the other level. In ``top_geo_texture_sharp`` pixel (160, 102) of the right eye has the one-texel layer with thirteen levels of different colours near its edge at an LOD of 3.0018, and the block's result is 80 LSB from both accepted values. The block's level there was not probed, because the lane check skips samples near an edge. A test whose layers change colour strongly from level to level can therefore fail where the block is right. The model was not changed.
   * - Use case 1 underflows at CACHE_KIB 8 with four lanes (``top_geo_uc1_hits_cache8``, a known failure)
     - Four random panels of use case 1 at seed 10 give 19 and 13 underflow cycles and 1,330 and 1,243 background slots in the left and right eyes against a target of 0, at 1.09 bytes per pixel and 4.6% bus occupancy. Every produced pixel is within 1 LSB of the model. The bus is nearly idle, so the slots are lost in the texel fetch, whose 16-line slices at this build serialize misses on memory latency (first item of this table). With three lanes at 8 KiB (21-line slices) the scenes of ``top_geo_texture_layers8`` and ``top_geo_binner_scene_layers4`` have no underflow.
