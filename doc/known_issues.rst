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
     - Four layers over every pixel of both eyes at 0.87 level-0 texels per pixel, with slow memory and read backpressure, give 4 underflow cycles against a target of 0. The first row pair of the frame misses its slots from about pixel (65, 0), and the rest of the frame shows the background (130,162 slots), because the engine is no faster than the bus and late pixels are discarded. The scene reads 20.45 bytes per pixel, about 1.7 times the texels in view, so the bus is 87.0% occupied over the frame and 90.2% over rows 0 to 31, with 128 reads outstanding, while the memory model leaves R idle on 10% of cycles. Without read backpressure (plusargs ``+r_gap=0 +ar_stall=0``) the scene reads 22.67 bytes per pixel at 96.5% occupancy and the first row pair is late in the same way. The architecture's budget puts this density at about 80% of the bus. As a known failure the test is stopped after 30 s in ``make test``, so its figures come from ``make test-top_uc4_dense_load KNOWN_TIMEOUT=900``.
   * - The full-size frame underflows in the right eye (``make test-top_full_frame``, a known failure)
     - At 1920 x 1920 with a lead of 4,500 cycles, the right eye misses the last slots of the first row of slices that meet the panel, between rows 576 and 1,280 (the first near pixel (1757, 576)). That gives 32 underflow cycles and 5,095 background slots against a target of 0. The left eye has none. The likely cause is the head start. The right eye's transforms are written after the left eye's, and the slice setup takes 1,938 cycles, so the right eye starts its first row pair with little more than the 1,515-cycle head start, and the first misses on the panel's lines take the rest. With the lead at 4,800 cycles and a pose window of 200, a run before the binner's two-stage edge products still gave 8 underflow cycles in the right eye, against 30 at the 4,500-cycle lead. Every produced pixel was within 1 LSB of the model.
   * - Line and branch coverage leaves out most top-level tests (``make coverage``)
     - CI measures coverage over every unit test and the top-level tests of ``COVER_TOP_TESTS`` only, because one top-level build under coverage generates about 330 MB of C++ and took 431 s of processor time (``top_quad_world``, whose run then took 66 s). The 37 top-level tests need 33 builds, about four hours of processor time in all. ``make coverage-full`` runs the whole suite, and it was not run. The figures of the CI set are given in ``doc/test_plan.rst``.
   * - One mutant is waived (``make mutants``)
     - Row 27 (the pending V_TOTAL flag set at reset) is waived, held equivalent by reasoning and not proved (``dv/mutants_known.tsv``). Row 21 is proved equivalent at four lanes by the equivalence check. Rows 5, 6, 10, 11, 15, 16 and 32 left the table because their lines are gone or no longer unique, and rows 31, 34, 35, 36 and 37 were drawn in their place.
   * - Binner edge products at -85 ps of wire slack (``make synth-slv_binner``)
     - The 10 x 13-bit partial products of the binner's layer test miss the clock by the wire estimate of the unit built alone, although they have 298 ps of slack with pin loads alone and the layout estimate of the unit meets the clock with 25 ps to spare. The unit's worst paths, at -534 ps, are the normalizing stages of its multiply-adds.
   * - Negative wire slack in the datapath units
     - Built alone, the lane, filter, blend, ray generator and slice setup meet the layout estimate but keep -238, -93, -98, -87 and -50 ps of wire slack (``make synth-slv_lane`` and the other unit targets). Synthesis sizes these paths to the estimate and builds their final adders as ripple carries where it allows. The multiply-add's normalizing stage is split and no longer among them. In the whole block the wire slack is -403 ps, worst in the filters' vertical weights and then in the last stage of the binners' multiply-adds (``make synth-top``, +55 ps estimated). Routed, the lane has 62 ps, the filter 200 ps, the ray generator 332 ps and the blend 282 ps of setup slack at the slow corner (``make pnr``), and the slice setup has not been routed.
   * - Tag pipeline proof at 4 and 8 lines, below the shipped 16 (``make formal``)
     - At 16 lines the fill unit's order queue moves to RAM storage. The proof at 16 lines, with invariants on the head queue and the RAM, ran its induction step for 20 minutes on a loaded machine without an answer and was stopped (``doc/formal.rst``, section 2). 8 lines is the largest size proved.
   * - Top-level tests take 5 to 139 s each, 68 s at the median (``make test``, eight cores)
     - The testbench's aim is under a minute per test. After a shorter lead-in and cheaper checkers and scoreboard, user processor time of ``top_quad_world`` fell from 130 s to 104 s but that of ``top_uc1_cache64`` did not change (165 s and 164 s), so no gain beyond the spread of the load is shown. A one-frame test still simulates about 105,000 core cycles with eight FP32 lanes. Wall-clock times were measured only with 20 to 48 runnable jobs on the 8 cores, where they vary by a factor of up to three; on an idle machine the fastest one-frame tests took 35 s before the changes. The share of the design, the checkers and the model was not measured again. Tests that run two to four frames (``top_grid_change``, ``top_reset_apb``, ``top_reset_core``, ``top_uc2_pose_latency``, ``top_axi_errors``, ``top_grid_errors``) take the longest and were not shortened.
   * - Units laid out alone, no floorplan of the block
     - ``make pnr`` lays out every unit alone, with its ports timed as wires to its neighbours. The floorplan of the block, the wires between units and the clock tree of the block are not built, and the gate-level top-level test and the start from unknown values were not run.
   * - Equivalence of the large units is not decided
     - ``make equiv-<unit>`` proved every routed netlist equal to its netlist of synthesis, but the proof from the RTL to that netlist gave no answer for the grid fetch (1,800 s, one output left open), the lane (480 s) and the blend (420 s), and was not run for the texel fetch. The synthesis proof can be cut further at the inner stages that synthesis writes, one job for each stage, or run at reduced parameters. Neither was done.
   * - The synthesis proof of the ray generator finds a difference
     - ``make equiv-slv_raygen`` reports the output ``raygen_lane_tag[16]`` not equivalent between the RTL and the netlist of synthesis, from a reset held for two clocks, with ``frame_active_q`` and the unreset register ``u_walk.read_frame_end_q`` among the suspects. The cause, a fault of synthesis or the proof's treatment of registers that the reset leaves unset, has not been found.
   * - The binner's routed netlist is not proved equal to its RTL (``make equiv-slv_binner``)
     - The layout proof passed, so the routed binner equals its netlist of synthesis. The synthesis proof of its 512,858 cells was stopped after about 150 s, at 6.6 GB and still growing, because the shared machine had no memory to spare. It was not run again.
   * - Units other than the binner were laid out with port delays from the ideal edge (``make pnr``)
     - The unit constraints now count port delays in layout from the clock at one of the unit's registers (``doc/synthesis.rst``, section 4). Only the binner was laid out since. The figures of the other units come from the earlier model, which is stricter on input hold and looser on output setup by their tree latency.
   * - Register file macros read with a changed abstract
     - The platform's LEFs of the register file macros leave M4 open for 0.1 um inside the side edges beside the signal pins, and routing there left thousands of violations (5,662 in the stream output). The layout reads copies whose M4 obstruction covers the whole macro, as the platform's RAM macros do. The real macros' abstracts decide whether this holds.
   * - Simulator restarts under heavy load
     - With the machine loaded far beyond its core count, some top-level runs printed a note of the simulator starting anew and then ran past 20 minutes. Runs on a machine with free cores did not show it.
   * - Level tolerance widens many pixel checks
     - Where a layer's LOD lies within 1/8 of a level boundary, the reference accepts either level for that layer, as the requirements allow. At full load this band holds about a third of the pixels (41,309 of 131,072 in ``make test-top_uc4_full_load``), so a level fault confined to that band would not be seen by the pixel check. The lane probe still compares every level outside the band.
   * - CI run time on two cores not measured
     - ``.ci/run`` on a clean clone with an empty HOME passed in 1,388 s on eight cores (lint 67 s, test 371 s, elab 5 s, coverage 771 s, formal 124 s, mutants 50 s), with the machine otherwise lightly loaded. Coverage builds take 3,110 s of processor time, of which 435 s is the one top-level build, so a two-core machine is expected to need about an hour. That figure was not measured.
   * - Proof properties a_settle_req and a_settle_ack have no concurrent assertion
     - The crossing's settling bound after reset is proved, but no bound checker holds it, so the simulator does not check it (``doc/formal.rst``, section 6).
   * - 50 coverage points of the CI set are missed (``make coverage``)
     - The figures meet the 90% targets, and the files and lines are listed in ``doc/test_plan.rst``, section 8. No tests for them have been written yet.
