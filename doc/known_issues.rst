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
   * - At CACHE_KIB 8 with four lanes the texel fetch reaches 0.25 pixels per clock (``make test-fetch_smallest`` reports it and does not check it)
     - A 16-line slice cannot hold the lines that 512 queued pixels pin, so misses serialize on memory latency. Full rate is measured at 32 and 64 KiB and with three lanes.
   * - Full load at the worst texel density underflows (``top_uc4_dense_load``, a known failure)
     - Four layers over every pixel of both eyes at 0.87 level-0 texels per pixel, rolled 0, 15, 30 and 45 degrees, with slow memory and read backpressure, give 99 underflow cycles and 87,208 background slots (48,510 left, 38,698 right) against a target of 0, and keep 43,765 of the frame's 131,072 pixels. The scene reads 18.46 bytes per slot with 128 reads outstanding, at 78.6% bus occupancy over the frame and 90.3% over rows 0 to 31. The layers rolled 30 and 45 degrees exceed the reuse limit of a 64-line slice (section 12.2 of the specification), so their lines are read 3 to 4 times, and the lines that the queued pixels pin fill the slice, so misses wait on memory latency. The texel fetch then delivers a row pair of 512 pixels in well over the 697 cycles of its display. Read once, the scene's texels alone would take two thirds of the bus. The engine skips the row pairs that would end late and keeps the others, every kept pixel within 1 LSB. As a known failure the test is stopped after 30 s in ``make test``, so its figures come from ``make test-top_uc4_dense_load KNOWN_TIMEOUT=900``.
   * - The overload test does not check the skip rule (``top_recovery_overload``)
     - The stall tests check the bound of section 14 of the specification on the flight measured before a stall, and that once a row without a background slot has ended only row pairs whose first slot has passed are skipped. Under overload each eye falls behind and recovers many times in a frame, and the stream shows neither when a row pair was judged nor whether the eye was behind then, so the overload test checks only that whole row pairs follow each late one. In ``make test-top_recovery_stall_data`` both eyes are in time again from row 128 or earlier (3,513 slots filled left, 3,033 right), against row 140 for a ray generator that skips only the row pairs whose first slot has passed.
   * - The full-size frame underflows in the right eye (``make test-top_full_frame``, a known failure)
     - At 1920 x 1920 with a lead of 4,500 cycles, the right eye misses a few slots at the end of the first row of some slices that meet the panel, between rows 800 and 1,120 at revision e1fe61b (the first near pixel (1723, 800)). That gives 5 underflow cycles and 463 background slots (468 counted by the block, with the slots of the runs) against a target of 0, where revision 147ab0e gave 8 and 499. The left eye has none, and every one of the 7,372,332 produced pixels is within 1 LSB of the model. The origin formed by the transform table and the read master's eye priority cut the figures from 32 underflow cycles and 5,095 background slots, and cleared them in ``make test-top_full_width`` (rows 576 to 703 of the same scene), but the eye written last still has too little head start on some slices. The run used 2,556 s of processor time and about 1.5 GB.
   * - The eye written last keeps little margin at full width (``make test-top_full_width``)
     - The test passes, but at revision 147ab0e the right eye's first row pair ended 164 to 235 cycles before the slot of its first row's last pixel, and the left eye's, which gives up bus share to the right, 86 to 765 cycles before it. The first row pair of a slice misses on most lines and is produced at 0.80 to 0.88 pixels per clock, so the lead's head start of 1,515 cycles (interface specification, section 8.4) holds only with the read master's priority for the eye written last.
   * - Line and branch coverage leaves out most top-level tests (``make coverage``)
     - CI measures coverage over every unit test and the top-level tests of ``COVER_TOP_TESTS`` only, because one top-level build under coverage generates about 330 MB of C++ and took 431 s of processor time (``top_quad_world``, whose run then took 66 s). The 37 top-level tests need 33 builds, about four hours of processor time in all. ``make coverage-full`` runs the whole suite, and it was not run. The figures of the CI set are given in ``doc/test_plan.rst``.
   * - One mutant is waived (``make mutants``)
     - Row 27 (the pending V_TOTAL flag set at reset) is waived, held equivalent by reasoning and not proved (``dv/mutants_known.tsv``). Row 21 is proved equivalent at four lanes by the equivalence check. Rows 5, 6, 10, 11, 15, 16 and 32 left the table because their lines are gone or no longer unique, and rows 31, 34, 35, 36 and 37 were drawn in their place.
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
   * - The block grew by 0.59 million cells, not traced to its units (``make synth-top``)
     - At revision 49acba6 the block synthesizes to 3,171,808 cells with 843,749 registers, against 2,582,195 cells and 686,424 registers at an earlier revision. The growth was not broken down by unit (``doc/synthesis.rst``, section 5).
   * - Lane proof without an answer at the default budget on a loaded machine (``make pnr-slv_lane``)
     - The lane's synthesis proof gave no answer within the default budget of 1,800 s under ``make pnr-slv_lane`` on a machine with about 2 GB free and a load of about 25, although it took 159 s with a peak of 5.9 GB when run again on the same layout (``make equiv-slv_lane EQUIV_BUDGET=3000``). Under load the target can therefore fail with no difference found, and ``equiv.txt`` of the unit tells which proof gave no answer (``doc/synthesis.rst``, section 8.3).
   * - Register file macros read with a changed abstract
     - The platform's LEFs of the register file macros leave M4 open for 0.1 um inside the side edges beside the signal pins, and routing there left thousands of violations (5,662 in the stream output). The layout reads copies whose M4 obstruction covers the whole macro, as the platform's RAM macros do. The real macros' abstracts decide whether this holds.
   * - Simulator restarts under load
     - Some top-level runs print a note of the simulator starting anew after an internal fault and then take twice their processor time or more. It was seen with the machine loaded far beyond its core count, and once with a load of about 12 and one compile thread, where ``top_full_width`` ran past 19 minutes. Tests therefore compile on two threads and have a limit of 1,800 s. No run of ``make test`` in ``.ci/run`` at revision e1fe61b started anew. The cause lies in the simulator and is not known.
   * - Level tolerance widens many pixel checks
     - Where a layer's LOD lies within 1/8 of a level boundary, the reference accepts either level for that layer, as the requirements allow. At full load this band holds about a third of the pixels (41,309 of 131,072 in ``make test-top_uc4_full_load``), so a level fault confined to that band would not be seen by the pixel check. The lane probe still compares every level outside the band.
   * - CI needs about two hours on two cores (``.ci/run``)
     - ``.ci/run`` passed at revision e1fe61b in 2,560 s with ``NPROC=6`` and other jobs beside it on the 8 cores, against an aim of about 30 minutes, and used 14,200 s of processor time. Two cores therefore need at least about 7,100 s, at the two-hour limit of CI rather than well within it. The figure is derived and not measured on two cores. The test step used 7,455 s and coverage 6,038 s (``doc/build.rst``).
   * - The texel fetch's reread check fails under the coverage build (``fetch_default`` in ``make coverage``)
     - Under Verilator the layer at 0 degrees of the rolled-layer phase was read 1.07 times per line against the test's own limit of 1.05, where the simulator's run of the same test measures 1.04 and passes. The two simulators draw different random texel footprints. The coverage step reports the failing run and does not fail on it. The limit was not changed.
   * - A quad 2^25 m wide or wider is missing from cells of the right eye (``top_limits_wide``, a known failure)
     - A quad 2^126 m wide and 0.8 m high, 3 m from the viewer and turned 15 degrees about its vertical axis, shows the background instead of the quad in part of the right eye, from pixel (245, 123) onwards at seed 1 in the simulator (88.9% of pixels within 1 LSB against a target of 99.9%), and from pixel (252, 124) at seed 3, the registered seed, in the coverage run under Verilator. No lane sampled the quad in those pixels, which points to the cell listing rather than the intersection. The same scene passed at widths of 2^8 and 2^20 m (``+wide_exponent``) and failed at 2^25, 2^30, 2^40, 2^50, 2^75 and 2^100 m. The specification now limits a quad's width and height to 2^20 m, so the test's scene lies outside the specified range. It stays in the suite as a known failure, because the limit was set after the failure was found and the binner's listing of wider quads was not made conservative.
   * - The invariants of the tag pipeline proof have no concurrent assertion
     - They close the induction and compare the design with the harness's own shadow of every line and queue entry, which no checker keeps, so the simulator does not check them. The properties they support are asserted in ``slv_fetch_tag_check`` (``doc/formal.rst``, section 6).
   * - Three stream order properties are checked by testbench code, not by concurrent assertions
     - a_slot_user, a_slot_last and a_slot_pixel need the display's position and the pixel that each slot should carry, which only the top-level and stream output testbenches hold (``doc/formal.rst``, section 6).
   * - A texture whose neighbouring texels differ by nearly the full range breaks the 3 LSB bound (``top_geo_texture_sharp``, a known failure)
     - With texels drawn at random from the codes 0 to 3 and 244 to 255, 13 of 131,072 pixels were 4 to 6 LSB from the model at seed 1, while every texel position was within 1/256 texel of it and every level matched. A filter weight that is 1/256 off moves the sample by (T1 - T0)/256, which is 4 LSB of the 10-bit output for texels at 0 and 1. The specification allows 1/64 texel, up to 16 LSB on such a texture, and also asks for every pixel within 3 LSB, so the two bounds cannot both hold for textures of this contrast. The same scene with smooth texel profiles through the same codes passes (``top_geo_texture``). The specification does not yet state the texel contrast for which the pixel bound holds.
