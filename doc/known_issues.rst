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
   * - No full-size (1920 x 1920) frame test
     - Not written. All top-level tests run on 256 x 256 displays.
   * - CI runs lint, test and elab only
     - Coverage (``make coverage``), formal proofs (``make formal``) and mutants (``make mutants``) run outside CI, although every unit now runs at the top level. Line and branch coverage has not been measured against the 90% target over the whole suite, and the test plan's cover points are printed per test but not merged.
   * - Three mutants survive (``make mutants``)
     - Row 6 (the underflow run begun by a restart at line 0) is caught by ``make test-stream_out_restart`` and ``make test-stream_out_restart_delay``, but its row still names stream_out_small, which has no missing pixel right after a restart, so ``make mutants`` reports it as surviving until the row names the new test. Rows 21 (the AXI read's lane loop one lane longer) and 27 (the pending V_TOTAL flag set at reset) are held equivalent by reasoning but not proved: unused lane requesters are tied off by the top level, and after a core reset the active V_TOTAL is zero, which the flag would load over a zero. Rows 5 and 15 left the table because their line moved or the fault did not build, and rows 31 and 32 were drawn in their place.
   * - Timing margin of the multiply-add's normalizing stage
     - Synthesis estimates the block at +43 ps and the routed lane at +41 ps at the slow corner, but the pessimistic wire timing shows -590 ps in ``slv_fp_fma`` (leading-zero shift, rounding and exponent correction in one stage), -229 ps in the filter's premultiply and -229 ps in the blend's factor product (``make synth``). Splitting the normalizing stage changes FP_FMA_LATENCY and every user of the unit.
   * - Binner edge products at -85 ps of wire slack (``make synth-slv_binner``)
     - The 10 x 13-bit partial products of the binner's layer test miss the clock by the wire estimate of the unit built alone, although they have 298 ps of slack with pin loads alone and the layout estimate of the unit meets the clock with 25 ps to spare. The unit's worst paths, at -534 ps, are the normalizing stages of its multiply-adds.
   * - Units laid out alone, no floorplan of the block
     - ``make pnr`` lays out every unit alone, with its ports timed as wires to its neighbours. The floorplan of the block, the wires between units and the clock tree of the block are not built, and the gate-level top-level test and the start from unknown values were not run.
   * - Equivalence of the large units is not decided
     - ``make equiv-<unit>`` proved every routed netlist equal to its netlist of synthesis, but the proof from the RTL to that netlist gave no answer for the grid fetch (1,800 s, one output left open), the lane (480 s) and the blend (420 s), and was not run for the texel fetch. The synthesis proof can be cut further at the inner stages that synthesis writes, one job for each stage, or run at reduced parameters. Neither was done.
   * - The synthesis proof of the ray generator finds a difference
     - ``make equiv-slv_raygen`` reports the output ``raygen_lane_tag[16]`` not equivalent between the RTL and the netlist of synthesis, from a reset held for two clocks, with ``frame_active_q`` and the unreset register ``u_walk.read_frame_end_q`` among the suspects. The cause, a fault of synthesis or the proof's treatment of registers that the reset leaves unset, has not been found.
   * - Lane, ray generator, slice setup, filter and blend laid out before their pipelining landed
     - Their layout figures (``make layout-<unit>``) are of the versions before the pipelining of the multiply-add, filter and blend, which had not landed. They must be laid out again when it lands.
   * - The binner is not laid out
     - The extended binner synthesizes to 474,119 cells. Its layout (``make layout-slv_binner``) was stopped at the clock tree for lack of time, with 510,968 cells placed at 46% utilization, and the binner changed again after that run began.
   * - Register file macros read with a changed abstract
     - The platform's LEFs of the register file macros leave M4 open for 0.1 um inside the side edges beside the signal pins, and routing there left thousands of violations (5,662 in the stream output). The layout reads copies whose M4 obstruction covers the whole macro, as the platform's RAM macros do. The real macros' abstracts decide whether this holds.
   * - Tag pipeline proof at four lines
     - ``make formal`` proves the tag pipeline at four lines. The proof at 16 lines had not finished after 20 minutes.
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
   * - CI takes about 11 minutes on 8 cores
     - ``.ci/run`` finished in 668 s on a clean clone (79 tests passed), against an aim of ten minutes. The top-level tests take most of it.
