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
   * - A cylinder whose radius does not contain the eye is listed in every cell
     - The projected bounding-volume test of the architecture is not built. The listing is conservative, so no pixel is lost, but such a cylinder takes a place in every cell and can push out a real layer.
   * - No full-size (1920 x 1920) frame test
     - Not written. All top-level tests run on 256 x 256 displays.
   * - CI runs lint, test and elab only
     - Coverage (``make coverage``), formal proofs (``make formal``) and mutants (``make mutants``) run outside CI, although every unit now runs at the top level. Line and branch coverage has not been measured against the 90% target over the whole suite, and the test plan's cover points are printed per test but not merged.
   * - Three mutants survive (``make mutants``)
     - Row 6 (the underflow run begun by a restart at line 0) needs a stream test of missing pixels right after a restart, and the specification does not yet say whether the background given to slot (0, 0) at a restart begins a run. Rows 21 (the AXI read's lane loop one lane longer) and 27 (the pending V_TOTAL flag set at reset) are held equivalent by reasoning but not proved: unused lane requesters are tied off by the top level, and after a core reset the active V_TOTAL is zero, which the flag would load over a zero. Rows 5 and 15 left the table because their line moved or the fault did not build, and rows 31 and 32 were drawn in their place.
   * - Negative wire slack in the datapath units
     - Built alone, the lane, filter, blend, ray generator and slice setup meet the layout estimate but keep -238, -93, -98, -87 and -50 ps of wire slack (``make synth-slv_lane`` and the other unit targets). Synthesis sizes these paths to the estimate and builds their final adders as ripple carries where it allows. The multiply-add's normalizing stage is split and no longer among them. In the whole block the wire slack is -403 ps, worst in the filters' vertical weights and then in the last stage of the binners' multiply-adds (``make synth-top``, +55 ps estimated). Routed, the lane has 62 ps, the filter 200 ps, the ray generator 332 ps and the blend 282 ps of setup slack at the slow corner (``make pnr``), and the slice setup has not been routed.
   * - Routed ray generator not proved equal to its RTL
     - The equivalence check of ``make pnr PNR_UNIT=slv_raygen`` finds a difference at ``raygen_lane_tag[16]`` five clocks after reset, at this revision and at the one before the timing changes. The cause has not been found.
   * - Layout and equivalence of the whole block
     - ``make pnr`` has routed three units alone (``slv_axi_read``, ``slv_filter``, ``slv_lane``). The equivalence proof of the routed filter gave no answer in 20 minutes, and that of the lane was not run. The gate-level top-level test and the start from unknown values were not run.
   * - Tag pipeline proof at four lines
     - ``make formal`` proves the tag pipeline at four lines. The proof at 16 lines had not finished after 20 minutes.
   * - Top-level tests take 40 to 130 s each
     - The testbench's aim is well under a minute per test. The design itself takes about 63% of the time (the eight FP32 lanes most of it), the bound checkers 26% and the reference model 11%.
   * - Simulator restarts under heavy load
     - With the machine loaded far beyond its core count, some top-level runs printed a note of the simulator starting anew and then ran past 20 minutes. Runs on a machine with free cores did not show it.
   * - No top-level test of a V_TOTAL switch, of a two-lane overload with late slices, of COMMIT held during a take or of an APB reset during a take
     - These are covered by the frame control and register unit tests only (``frame_ctrl``, ``regs_cdc``).
   * - Level tolerance widens many pixel checks
     - Where a layer's LOD lies within 1/8 of a level boundary, the reference accepts either level for that layer, as the requirements allow. At full load this band holds about a third of the pixels (41,309 of 131,072 in ``make test-top_uc4_full_load``), so a level fault confined to that band would not be seen by the pixel check. The lane probe still compares every level outside the band.
   * - CI takes about 11 minutes on 8 cores
     - ``.ci/run`` finished in 668 s on a clean clone (79 tests passed), against an aim of ten minutes. The top-level tests take most of it.
