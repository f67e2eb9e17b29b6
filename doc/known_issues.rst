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
   * - A cylinder whose radius does not contain the eye is listed in every cell
     - The projected bounding-volume test of the architecture is not built. The listing is conservative, so no pixel is lost, but such a cylinder takes a place in every cell and can push out a real layer.
   * - No full-size (1920 x 1920) frame test
     - Not written. All top-level tests run on 256 x 256 displays.
   * - CI runs lint, test and elab only
     - Coverage (``make coverage``), formal proofs (``make formal``) and mutants (``make mutants``) run outside CI, although every unit now runs at the top level. Line and branch coverage has not been measured against the 90% target over the whole suite, and the test plan's cover points are printed per test but not merged.
   * - Three mutants survive (``make mutants``)
     - Row 6 (the underflow run begun by a restart at line 0) needs a stream test of missing pixels right after a restart, and the specification does not yet say whether the background given to slot (0, 0) at a restart begins a run. Rows 21 (the AXI read's lane loop one lane longer) and 27 (the pending V_TOTAL flag set at reset) are held equivalent by reasoning but not proved: unused lane requesters are tied off by the top level, and after a core reset the active V_TOTAL is zero, which the flag would load over a zero. Rows 5 and 15 left the table because their line moved or the fault did not build, and rows 31 and 32 were drawn in their place.
   * - Timing margin of the multiply-add's normalizing stage
     - Synthesis estimates the block at +43 ps and the routed lane at +41 ps at the slow corner, but the pessimistic wire timing shows -590 ps in ``slv_fp_fma`` (leading-zero shift, rounding and exponent correction in one stage), -229 ps in the filter's premultiply and -229 ps in the blend's factor product (``make synth``). Splitting the normalizing stage changes FP_FMA_LATENCY and every user of the unit.
   * - Layout and equivalence of the whole block
     - ``make pnr`` has routed three units alone (``slv_axi_read``, ``slv_filter``, ``slv_lane``). The equivalence proof of the routed filter gave no answer in 20 minutes, and that of the lane was not run. The netlist of the smallest build passes ``tb_top_uc1_world_panels`` at gate level (``make gates``), and its reset from unknown values is listed below.
   * - Tag pipeline proof at four lines
     - ``make formal`` proves the tag pipeline at four lines. The proof at 16 lines had not finished after 20 minutes.
   * - Top-level tests take 14 to 213 s each on the shared machine (``make test-top_<name>``)
     - The testbench's aim is under a minute per test. After a shorter lead-in and cheaper checkers and scoreboard, user processor time of ``top_quad_world`` fell by 20% (130 s to 104 s), and a one-frame test still simulates about 105,000 core cycles with eight FP32 lanes. Wall-clock times were measured only with 20 to 48 runnable jobs on the 8 cores, where they vary by a factor of up to three; on an idle machine the fastest one-frame tests took 35 s before the changes. The share of the design, the checkers and the model was not measured again. Tests that run two to four frames (``top_grid_change``, ``top_reset_apb``, ``top_reset_core``, ``top_uc2_pose_latency``, ``top_axi_errors``, ``top_grid_errors``) take the longest and were not shortened.
   * - TUSER and TLAST unknown in and after reset (``make test-top_reset_from_x``, known failure, and ``gates_reset_from_x`` in ``make gates``)
     - From unknown values, both streams' TUSER and TLAST stay unknown through a reset and 2,000 cycles after it, while TVALID is low, in the RTL and in the netlist of the smallest build alike. The stream output drives them from its head beat, taken from the beat queue or the pixel buffer read, and neither is reset. Every other control output (``pose_ready``, ARVALID, RREADY, TVALID, PREADY, PSLVERR, the interrupt) is known throughout.
   * - Simulator restarts under heavy load
     - With the machine loaded far beyond its core count, some top-level runs printed a note of the simulator starting anew and then ran past 20 minutes. Runs on a machine with free cores did not show it.
   * - No top-level test of a V_TOTAL switch, of a two-lane overload with late slices, of COMMIT held during a take or of an APB reset during a take
     - These are covered by the frame control and register unit tests only (``frame_ctrl``, ``regs_cdc``).
   * - Level tolerance widens many pixel checks
     - Where a layer's LOD lies within 1/8 of a level boundary, the reference accepts either level for that layer, as the requirements allow. At full load this band holds about a third of the pixels (41,309 of 131,072 in ``make test-top_uc4_full_load``), so a level fault confined to that band would not be seen by the pixel check. The lane probe still compares every level outside the band.
   * - CI takes about 11 minutes on 8 cores
     - ``.ci/run`` finished in 668 s on a clean clone (79 tests passed), against an aim of ten minutes. The top-level tests take most of it.
