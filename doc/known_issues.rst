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
     - A 16-line slice cannot hold the lines that 512 queued pixels pin, so misses serialize on memory latency. A build at 8 KiB with four lanes therefore underflows on ordinary scenes (last item). Full rate is measured at 32 and 64 KiB and with three lanes.
   * - Full load at the worst texel density underflows (``top_uc4_dense_load``, a known failure)
     - Four layers over every pixel of both eyes at 0.87 level-0 texels per pixel, rolled 0 to 45 degrees, with slow memory and read backpressure, give 99 underflow cycles and 87,208 background slots against a target of 0, at 18.46 bytes per slot and 78.6% bus occupancy. Layers rolled 30 and 45 degrees exceed the reuse limit of a 64-line slice (section 12.2 of the specification), so their lines are read 3 to 4 times, and the bus cannot carry the scene. The engine skips the row pairs that would end late and every kept pixel is within 1 LSB, so the user sees background bands on such a scene. ``make test-top_uc4_dense_load KNOWN_TIMEOUT=900`` gives the figures, because a known failure is stopped after 30 s in ``make test``.
   * - The overload test does not check the skip rule (``top_recovery_overload``)
     - Under overload each eye falls behind and recovers many times in a frame, and the stream shows neither when a row pair was judged nor whether the eye was behind then. The overload test therefore checks only that whole row pairs follow each late one, while the stall tests check the skip rule of section 14 of the specification (``make test-top_recovery_stall_data``).
   * - The first row pair of a full-width slice ends less than 400 cycles before its slots (``top_full_width_margin`` and ``top_full_width_row928``, known failures)
     - Each eye should end the first row pair of every slice at least 400 cycles before the slot of its first row's last pixel, so that slower memory than the test's still leaves the full-size frame without underflow. Both eyes' transforms are now written 1,042 and 1,045 cycles after the boundary, and the read master serves the lanes of both eyes round robin. Both eyes then miss on most lines of the slice's first row pair at once, the read master stays at its 128 outstanding reads for much of that row pair, and the smallest margins are those of the following table, at revision 64dffaf. No slot was late and every pixel was within 1 LSB of the model. The user sees no fault at the tested latency of 100 to 425 cycles, but the margin for slower memory is below its target.

       .. list-table::
          :header-rows: 1

          * - Rows
            - Left eye
            - Right eye
            - Make target
          * - 576 to 703
            - 342 (missed)
            - 359 (missed)
            - ``make test-top_full_width_margin KNOWN_TIMEOUT=1800``
          * - 800 to 927
            - 543
            - 462
            - ``make test-top_full_width_row800``
          * - 928 to 1,055
            - 264 (missed)
            - 371 (missed)
            - ``make test-top_full_width_row928``

       The read master's earlier rule, which served the eye whose transforms were written last first for 6,144 cycles, gave 95, 405 and 141 cycles in the left eye and 703 to 793 in the right eye on the same rows, so it was taken out. ``top_full_width`` runs the same scene with ``+margin_unchecked`` in ``make test``, and reports the margins without holding them to the target.
   * - Line and branch coverage leaves out most top-level tests (``make coverage``)
     - CI measures coverage over the unit tests and the top-level tests of ``COVER_TOP_TESTS`` only, because a top-level build under coverage takes 10 to 20 minutes of processor time, depending on the load. The unit tests of ``COVER_SKIP`` are left out as well, because at revision 1d0f85e their builds added no point that the rest of the set did not reach, and ``make coverage COVER_SKIP=`` checks that again. ``make coverage-full`` runs the whole suite and has not been run. The figures of the CI set are given in ``doc/test_plan.rst``.
   * - A counter read can load a value under a withdrawn request after an APB reset shorter than a core cycle
     - With ``pclk`` faster than the core clock, a ``presetn`` pulse shorter than one core cycle leaves the core's request synchronizer high while the next read loads its counter index. The core can then load its value register under the withdrawn request less than a core period after the index moved (``cfg_counters_fast`` counts such loads, 14 in its run, and does not fail on them). The value is never delivered, because the core's acknowledge waits for the synchronized APB alive level, which the reset has cleared, and the next read loads it again. Closing it needs a reset handshake from the core back to the register side.
   * - A stream placed after the last line start before a produced line 0 loses slot (0, 0) or its first rows
     - A stand-alone bench of the stream output, driving frame control's outputs by hand, gave slot (0, 0) the background with an underflow counted when a core reset ends in the last line of the frame and the take follows that line's start, and 77 background slots when the old copy is taller than the display's V_TOTAL and the take follows the last line start. Frame control produces such a frame only with LEAD_LINES 1 and a take whose work ends within LEAD_CYCLES - POSE_WINDOW, which was not simulated at the top level.
   * - A filler offered ahead before line 0 stays on the port if the display asks for fewer slots than the width measured before
     - In lines that the stream does not place, such as the active copy's blanking lines while the display still runs a taller or wider mode, the stream offers fillers ahead up to the display's line width that it measured from earlier lines. A display that asks for fewer slots in such a line than that width leaves a filler on the port, which is not counted as a stale beat, so an armed stream keeps it at line 0 and the produced frame is shifted by one slot. No display mode seen in the tests does this, and the stream output checker (a_idle_ahead_taken) flags it in simulation.
   * - The first whole line after a core reset is answered at one beat every two cycles
     - The stream measures the display's line width from whole lines only, and offers nothing ahead before it has one, so a display that holds TREADY from slot to slot in the first whole line after a core reset, other than line 0, is answered one cycle after each TREADY. That line belongs to a frame that is not produced and its slots receive the background, so only the display's own pacing sees the delay.
   * - A pose window placed from a decode made before a take's copy can open for a few cycles
     - When a take's copy completes, frame control decodes the next line again with the new copy and drops a window whose boundary the take removed or moved. A window of the old copy that is due within about five cycles of the copy's completion, or in a line that starts within four cycles of it, can still open before it is dropped. The window then closes, but a handshake made in it stays the pending pose, and a taken frame that it decided stays decided. A take that changes only LEAD_CYCLES or POSE_WINDOW keeps the boundary's line and slice, so a window placed before the copy keeps its first cycle, which is then not exactly b - POSE_WINDOW, while its last cycle is still b - 1.
   * - An eye that is behind on every row pair keeps no pixel
     - In ``top_behind_slices`` (128 x 96 at one slot per cycle, three cylinders at 1.7 level-0 texels per pixel, read backpressure of 50% on AR and 72% on R) both eyes skip 41 of 48 row pairs and fill all 12,288 slots of each eye in the loaded frame with the background, although the bus is 7% busy, because each row pair that is issued reaches the stream 58 to 109 cycles after its first slot. The specification sets no figure for the pixels kept under a load that the engine cannot carry, so the test reports them without a bound.
   * - Events of one bit can merge across an APB reset
     - The requesting half of each event crossing is reset about three core cycles after ``presetn`` falls, which the proof of the handshake pair does not assume. An event that was crossing when the reset fell can then be merged with the next event of the same bit, or set IRQ_STATUS after the reset ends. Events carry no data and the bits are sticky, so no count is lost, and the counters are kept on the core side.
   * - Two mutants are waived (``make mutants``)
     - Row 27 (``rtl/slv_frame_ctrl.sv``, the pending V_TOTAL flag left set after a take loads V_TOTAL at once) survives its test. It is equal to the design at the block's outputs, because the crossing changes the active copy only when a take's copy completes and that cycle loads V_TOTAL itself, so no test can catch it. It is not proved, because the equivalence check takes frame control alone, whose active copy may change at any time. Row 21 (``rtl/slv_axi_read.sv``, the loop over used lanes one lane longer) leaves the constant of used requesters unchanged at four lanes, but the equivalence check splits the read master's request queues into 4,996 partitions and proved 1,127 of them within its budget of 900 s. Both reasons are given in ``dv/mutants_known.tsv``.
   * - Binner edge products at -85 ps of wire slack (``make synth-slv_binner``)
     - The 10 x 13-bit partial products of the binner's layer test miss the clock by the wire estimate of the unit built alone, while they meet it with pin loads alone and by the layout estimate. The unit's worst wire-estimate paths, at -534 ps, are the normalizing stages of its multiply-adds. The routed binner meets the clock at both corners (``make pnr-slv_binner``).
   * - Negative wire slack in the datapath units
     - Built alone, the lane, filter, blend, ray generator and slice setup meet the layout estimate but keep -308, -145, -98, -87 and -50 ps of wire slack (``make synth-slv_lane`` and the other unit targets). The worst paths of the lane and the filter are an FP32 multiply fed from the lane's ports and the filter's premultiply, and the filter's vertical weights have -69 ps. Synthesis sizes these paths to the estimate and builds their final adders as ripple carries where it allows. The multiply-add's normalizing stage is split and no longer among them. In the whole block the wire slack is -319 ps, worst in the binner's cylinder eye terms fed from a transform table read (``make synth-top`` at revision 43eb7ae, +27 ps estimated). Routed, the lane has 184 ps, the filter 237 ps, the ray generator 334 ps, the blend 279 ps and the slice setup 528 ps of setup slack at the slow corner (``make pnr``).
   * - Tag pipeline proof at 4 and 8 lines, below the shipped 16 (``make formal``)
     - At 16 lines the fill unit's order queue moves to RAM storage, and the proof's induction step at that size gave no answer within 20 minutes. 8 lines is the largest size proved (``make formal``, ``doc/formal.rst`` section 2), so the RAM form of the queue is covered by simulation only.
   * - Top-level tests take 3 to 225 s of processor time each, 74 s at the median (``make test``)
     - The testbench's aim is under a minute per test. A one-frame test simulates about 105,000 core cycles with eight FP32 lanes, and the simulator's compile takes close to half of its processor time. Tests that run two to four frames take the longest. This sets the CI time of the next item.
   * - Some figures are of earlier revisions (``make synth-<unit>``, ``make test-top_uc4_dense_load``, ``make test-top_full_width_row800``)
     - The unit synthesis figures of ``doc/synthesis.rst`` section 6.1 and the README's rows for the worst texel density and the full-width rows 800 to 1,055 are of the earlier revisions named there, and were not repeated at this revision.
   * - Paths straight through a unit are met only by their border shares (``make pnr``)
     - Seven paths run from an input port straight to an output port: in the stream output (``fetch_out_head_tag`` to ``out_fetch_ready``, and the frame parity to ``out_raygen_slot``), the ray generator (the listed bank to the grid and binner reads), the lane (the ray generator's job to the table read), frame control (take done to take request) and the crossing (count request to acknowledge). Each is timed by the shares of its two borders in ``syn/slv_unit.sdc`` (``doc/synthesis.rst``, section 3). The loop from the texel fetch through the stream output and back is the tightest, with 78 ps of routed setup slack in the stream output, so a floorplan that lengthens the wires between the two units can break it. Layouts of nearly the same logic have given -4 to 78 ps on this path.
   * - Units laid out alone, no floorplan of the block
     - ``make pnr`` lays out every unit alone, with its ports timed as wires to its neighbours. The floorplan of the block, the wires between units and the clock tree of the block are not built, so the routed figures hold for each unit and not for the assembled block.
   * - The binner laid out from its parts is much larger than when synthesized whole (``make pnr-slv_binner``)
     - Synthesis cannot carry constants and unread results across the borders of the twelve proved parts, so the layout from the parts holds 896,009 cells against 506,170 for the binner synthesized whole before layout (``make synth-slv_binner``). Laying out the whole netlist would save area, but that netlist has no proof from the RTL, because the proof of the whole binner grows past 6.6 GB.
   * - Lane proof without an answer at the default budget on a loaded machine (``make pnr-slv_lane``)
     - On a heavily loaded machine the lane's synthesis proof can give no answer within the default budget of 1,800 s, while the same proof on the same layout takes 159 s and 5.9 GB otherwise (``make equiv-slv_lane EQUIV_BUDGET=3000``). The target then fails with no difference found, and ``equiv.txt`` of the unit tells which proof gave no answer.
   * - Register file macros read with a changed abstract
     - The platform's LEFs of the register file macros leave M4 open for 0.1 um inside the side edges beside the signal pins, and routing there left thousands of violations. The layout reads copies whose M4 obstruction covers the whole macro, as the platform's RAM macros do (``doc/synthesis.rst``, section 4). The real macros' abstracts decide whether this holds.
   * - Simulator restarts under load
     - Some top-level runs print a note of the simulator starting anew after an internal fault, and then take twice their processor time or more. It has been seen only on a machine loaded well beyond its core count. Tests have a limit of 1,800 s, which leaves room for a restart. The cause lies in the simulator and is not known.
   * - Level tolerance widens many pixel checks
     - Where a layer's LOD lies within 1/8 of a level boundary, the reference accepts either level for that layer, as the requirements allow. At full load this band holds about a third of the pixels (``make test-top_uc4_full_load``), so a level fault confined to that band would not be seen by the pixel check. The lane probe still compares every level outside the band.
   * - A layer that fits the texel cache can be read up to 7% more than once per line (``fetch_reread``, a known failure)
     - Section 12.2 of the specification says that a layer whose row pairs fit the slice is read once per line, within 5%. In the rolled-layer phase of the texel fetch test the layer at 0 degrees touches 224 lines and was read 236 times (1.054 per line) at seed 1 (``make test-fetch_reread``), and 233 to 239 times at other seeds, also before the texel fractions were widened. Under Verilator, which draws other footprints, it was read 1.07 times per line. The cost is a few percent more bus traffic than the specification states for such a layer. ``fetch_default`` runs the same phase with ``+reread_unchecked`` and reports the reads without holding them to the limit, so that the test's other checks and the mutant rows that rely on them still count.
   * - A quad's cell listing is not conservative where the eye lies very close to an edge line or to the quad's plane far from the layer origin (``binner_limits_unbounded``, a known failure)
     - The binner forms a quad's edge planes and near-plane crossings in FP32 from the layer origin O and axes of its record, so an edge's offset from the eye carries a rounding error of about 2^-24 times the eye's distance from O. Where the eye lies closer to an edge line than 2^-10 of that distance, closer to the plane than 2^-20 of it, or within 1/8 m of the plane and more than 1 m from O, the error can exceed the margin and a covered cell can be left out. In ``make test-binner_limits_unbounded`` (seed 10) a quad 1.89 m wide and 2^20 m high, seen from 0.1 m beside its left edge and 8e-5 m from its plane with O 103,732 m away (frame 6, layer 1), is hit but not listed in cells 7 of slice 1, 7 of slice 2 and 6 and 7 of slice 3, and 110 such misses occur over the test's 256 quads. The test's own model also finds 158 cell and layer pairs both hit and apart there, because at these distances the rounded axes of the record no longer describe one rectangle to within the margin. The specification limits only the width and height, but its transform accuracy of 1e-6 of the largest element of a row already moves such an edge or plane by more than the margin, so the pixels there are not accurate either. ``make test-binner_limits`` sets these draws aside and passes. On a display of about 90 degrees this needs the eye within a few millimetres of a quad's plane, or within about 1/1,000 of its distance from the quad's centre of an edge line (2 cm for a quad 40 m across).
   * - The invariants of the tag pipeline proof have no concurrent assertion
     - They close the induction and compare the design with the harness's own shadow of every line and queue entry, which no checker keeps, so the simulator does not check them. The properties they support are asserted in ``slv_fetch_tag_check`` (``doc/formal.rst``, section 6).
   * - Three stream order properties are checked by testbench code, not by concurrent assertions
     - a_slot_user, a_slot_last and a_slot_pixel need the display's position and the pixel that each slot should carry, which only the top-level and stream output testbenches hold (``doc/formal.rst``, section 6).
   * - Builds of 8 KiB underflow on ordinary scenes (``top_geo_uc1_hits_cache8`` and ``top_geo_texture_layers8``, known failures)
     - Four random panels of use case 1 at seed 10, at four lanes, give 19 and 13 underflow cycles in the left and right eyes against a target of 0, at 4.6% bus occupancy. The texture scene of ``top_geo_texture_layers8`` at three lanes (21-line slices) gives 3 and 5 underflow cycles and 534 and 804 background slots, where it had none before this revision's changes (10-bit texel positions, eyes written together, the read master served round robin and grids with a canted eye), and the change that caused it was not traced. Every produced pixel is within 1 LSB. The slots are lost in the texel fetch, whose small slices serialize misses on memory latency (the item on CACHE_KIB 8 above), so a build at 8 KiB shows background slots on ordinary scenes.
