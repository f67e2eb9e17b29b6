==============================
Silvester-LCE Synthesis Timing
==============================

1. Flow
=======

The block is synthesized flat at the default build (MAX_LAYERS 16, LANES_PER_EYE 4, CACHE_KIB 32, MAX_WIDTH 1920) against the ASAP7 slow-corner libraries, with the constraints of ``syn/slv_top.sdc``. Every unit is also synthesized alone at its own default parameters, with ``syn/slv_unit.sdc``, so a failing unit is found without the 40 minutes that the whole block takes. ``make synth`` runs all of them and writes ``build/synth/summary.txt``, ``make synth-top`` and ``make synth-<unit>`` run one. The targets run outside CI. The tool behind each step and its version are listed in ``tools/README.rst``.

A run fails when synthesis stops with an error, when a line of the constraints is not executed, or when a report is missing. Each run folder holds the netlist and the reports in the following table.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``results.txt``, ``cells.txt``, ``area.txt``
     - Cell count, registers, area and cell usage
   * - ``clocks.txt``
     - Worst setup slack of each clock over register and macro pins and output ports
   * - ``units.txt``
     - Worst slack of every unit instance, timed with wires and with pin loads alone
   * - ``unit_paths.txt``, ``unit_paths_pins.txt``
     - The worst path of every unit instance, in both timings
   * - ``endpoints.txt``, ``endpoints_pins.txt``
     - The worst endpoints of the design
   * - ``estimate.txt``
     - The latest paths and the largest operators behind the estimated slack

A unit instance is the first instance named ``u_*`` below the top, or below an eye (``g_eye[1].u_eye.g_lane[2].u_lane``).

2. Slack Figures
================

Three slacks are reported, and they differ in how wires are counted. The estimated slack comes from a rough placement whose wire and clock-tree figures are fitted to the router, and it is the figure that synthesis sizes the cells for. The wire slack times the netlist with ideal clocks and with wires whose length follows the area of the whole design, so it is pessimistic inside a large design. The pin slack leaves wires out, so it is optimistic. The routed slack lies between the last two.

Synthesis trades spare time for area, so the estimated slack of a unit that meets the clock is small by design. A unit whose wire slack is negative has no margin for layout, and its worst path is the one to cut first. Buffer trees are built in synthesis for nets that reach eight or more register or macro pins, so the reports do not count such a net as one unbuffered load.

3. Libraries and Macros
=======================

The libraries are those of the open flow's ASAP7 platform at the slow corner, as listed in the following table. The cells that the platform bars for layout (``*x1p*_ASAP7*``, ``*xp*_ASAP7*``, ``SDF*`` and ``ICG*``) are barred in synthesis too.

.. list-table::
   :header-rows: 1

   * - Library
     - Files
   * - Standard cells, regular threshold, SS corner
     - ``asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_211120`` (INVBUF ``_220122``), ``asap7sc7p5t_SEQ_RVT_SS_nldm_220123``
   * - Register file macros
     - ``fakeregfile_128x64``, ``fakeregfile_64x64``, ``fakeregfile_32x46`` (Liberty and LEF)
   * - Technology and cell LEF
     - ``asap7_tech_1x_201209``, ``asap7sc7p5t_28_R_1x_220121a``

RAMs above 4,096 bits are built from the 1R1W register file macros, because synthesis, like the open flow, builds arrays from flip-flops only up to that size. The define ``SLV_SYNTH_MACROS`` selects the tiled body of ``rtl/lib/slv_ram_macro_1r1w.sv`` inside the RAM wrapper, and simulation keeps the behavioural array. For each RAM the macro kind with the least total area is chosen. Rows of macros are selected by the upper address bits, and the read row is registered with the read so that the output holds while ``rd_en`` is low, as in the behavioural model. Addresses past the depth read as zero and are never written. Every macro is written with its mask all ones. No one-port RAM is used, so the fakeram macros are not needed.

The RAMs that map to macros at the default build are listed in the following table.

.. list-table::
   :header-rows: 1

   * - RAM
     - Words x bits
     - Instances
     - Macros each
   * - Setup register files
     - 512 x 32
     - 3
     - 4 x ``fakeregfile_128x64``
   * - Transform table
     - 32 x 384
     - 10
     - 9 x ``fakeregfile_32x46``
   * - Binner cell lists
     - 128 x 57
     - 2
     - 1 x ``fakeregfile_128x64``
   * - Binner layer records
     - 16 x 466
     - 2
     - 11 x ``fakeregfile_32x46``
   * - Texel cache banks
     - 128 x 128
     - 32
     - 2 x ``fakeregfile_128x64``
   * - Texel fetch skid FIFO
     - 256 x 406
     - 2
     - 14 x ``fakeregfile_128x64``
   * - Latency FIFO
     - 512 x 326
     - 2
     - 24 x ``fakeregfile_128x64``
   * - Pixel buffer
     - 5,760 x 30
     - 2
     - 45 x ``fakeregfile_128x64``

The macro models in ``syn/models/`` are written from the Liberty pins: a write at ``wclk`` under ``wen_in`` and the mask, and a read at ``rclk`` under ``ren_in`` that holds its data otherwise. The test ``tb_slv_ram_macro`` checks the tiled RAM against a word model at the sizes above.

4. Constraints of a Unit
========================

A unit built alone has the clocks of the block. Its ports sit between two units, so each input arrives at a quarter of the period and each output is due a quarter of the period before the edge, and both hold for 5% of the period. Outputs drive 1 fF. In a unit with both clocks, the ports to and from the register file and the APB reset belong to ``pclk``. Setup uncertainty is 50 ps and hold uncertainty is 20 ps.

In layout, the port delays are counted from the clock pin of one register of the unit on the port's clock (``-reference_pin``), not from the ideal edge. The registers of a neighbouring unit are clocked through the same balanced tree, so an input changes one tree latency after the edge and an output is captured one tree latency after it. Timed from the ideal edge, every input would need hold buffers worth the whole tree, and every output would lose the tree latency from its setup budget. The reference pin is given only when ``syn/config.mk`` sets ``PORT_REFERENCE_PIN``, because synthesis times ideal clocks, where both references are the same.

5. Results
==========

The results at 2,350 ps are given in the following table, as measured by ``make synth``. The first row is the whole block, and the other rows are the units built alone. The estimated slack is that of the layout estimate, and the wire and pin slacks are the worst over all endpoints of the design in the two timings of section 2.

.. list-table::
   :header-rows: 1

   * - Design
     - Cells
     - Area (um2)
     - Estimated slack (ps)
     - Wire slack, clk (ps)
     - Wire slack, pclk (ps)
     - Pin slack (ps)
   * - ``slv_top``
     - 3,171,808
     - 587,575
     - 25
     - -347
     - 3630
     - 170
   * - ``slv_setup``
     - 17,334
     - 5,511
     - 53
     - -66
     - no clock
     - 284
   * - ``slv_frame_ctrl``
     - 3,420
     - 557
     - 140
     - 68
     - no clock
     - 262
   * - ``slv_lane``
     - 140,783
     - 24,880
     - 5
     - -238
     - no clock
     - 167
   * - ``slv_texel_fetch``
     - 193,680
     - 47,537
     - 12
     - -0.5
     - no clock
     - 526
   * - ``slv_axi_read``
     - 1,623
     - 271
     - 127
     - 377
     - no clock
     - 287
   * - ``slv_binner``
     - 512,858
     - 84,721
     - 17
     - -342
     - no clock
     - 154
   * - ``slv_raygen``
     - 28,671
     - 4,308
     - 17
     - -109
     - no clock
     - 193
   * - ``slv_filter``
     - 28,657
     - 3,835
     - 4
     - -93
     - no clock
     - 224
   * - ``slv_blend``
     - 18,429
     - 2,708
     - 2
     - -98
     - no clock
     - 242
   * - ``slv_stream_out``
     - 3,331
     - 12,856
     - 36
     - -179
     - no clock
     - 236
   * - ``slv_regs``
     - 46,611
     - 8,178
     - 4312
     - no clock
     - 4541
     - 4549
   * - ``slv_cfg_cdc``
     - 57,208
     - 9,581
     - 578
     - 508
     - 4878
     - 788
   * - ``slv_grid_fetch``
     - 105,962
     - 16,114
     - 278
     - 212
     - no clock
     - 495
   * - ``slv_xform_table``
     - 11,743
     - 5,169
     - 3
     - -66
     - no clock
     - 240

The block's row was measured by ``make synth-top`` at revision 49acba6, whose RTL is that of e1fe61b, and the unit rows by ``make synth-<unit>`` at revision db41347, whose RTL is also that of e1fe61b, but for the binner's row, which was measured at revision fafab3f, whose binner RTL is that of e1fe61b. Frame control changed after these runs (its layout in section 7 is of the newer RTL). The block holds 3,171,808 cells, of which 843,749 are registers, and 356 macros (244 ``fakeregfile_128x64`` and 112 ``fakeregfile_32x46``). Synthesis of the block took 832 s on four threads and 11.0 GB of memory, and by the rough count of synthesis the multiply-adds make up about a third of its gates. At revision d680087 (RTL of 147ab0e) the block had 3,167,711 cells, +10 ps of estimated slack and -380 ps of wire slack. At revision 04c5e3e it had 2,582,195 cells, of which 686,424 were registers, +55 ps of estimated slack and -403 ps of wire slack. The growth from 04c5e3e to 49acba6 is traced by unit in section 9.

Every design meets the clock by the layout estimate, and every design has positive slack with pin loads alone. Before the timing changes described below, the block had 2,280,964 cells, 437,269 um2, +43 ps of estimated slack and -590 ps of wire slack, whose worst path was the normalizing stage of the lanes' multiply-adds. With wires from the die area, 26 unit instances of the block have negative slack at revision 49acba6, the worst the vertical weights of a filter at -347 ps (169 ps with pin loads alone). At revision d680087 there were 27, and the worst of each kind at that revision are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Unit
     - Wire slack (ps)
     - Pin slack (ps)
     - Worst path
   * - Binner (left eye)
     - -380
     - 278
     - ``coarse_sig_s6`` to ``y`` of an arc hit in ``u_cylinder``
   * - Filter (``g_filter[0]`` of the right eye)
     - -371
     - 119
     - ``weight_top_s5`` to ``sum_s6``, the vertical weights
   * - Lane (``g_lane[1]`` of the left eye)
     - -238
     - 206
     - ``first_s3`` to ``product2_low_s4`` of the reciprocal
   * - Blend (left eye)
     - -224
     - 339
     - ``rest_add`` to ``product_multiply``
   * - Ray generator (right eye)
     - -199
     - 374
     - A multiply-add result to the alignment of an add in ``u_interp``
   * - Transform table (left eye)
     - -105
     - 401
     - ``start_busy_q`` to the first partial products of the origin multiply-add
   * - Texel fetch (right eye)
     - -67
     - more than 473
     - ``valid_q`` to ``victim_lines_q`` of a tag pipeline
   * - Slice setup
     - -61
     - 385
     - The first partial products to the product of the multiply-add
   * - Stream output (right eye)
     - -40
     - 339
     - Ends at ``issue_row_ahead``

The normalizing stage of ``slv_fp_fma`` is split in two. The first stage takes the leading-zero count from a tree of bit pairs and shifts by whole bytes, and the second makes the last shift of up to seven bits, rounds and packs, so the multiply-add keeps its latency of seven cycles. The rounding forms both roundings and both exponents before the round bit is known. The multiplier operands of the multiply-add and of the multiply leave out the zero test, whose result travels beside the product, and the multiply-add orders its operands and sets the alignment shift for both product ranges in the stage before the product is known. The add and the arctangent use the same leading-zero tree. In the lane, the seam-wrap addend is registered before its add (one more cycle in LANE_LEVEL_LATENCY), the level position is shifted before its single add, and the first step of the reciprocal is one product. The filter's premultiply and the blend's over products are registered as two partial products, which the next stage sums (in the blend together with the layer colour), so neither latency changes. The filter's bilinear weights are registered a stage early.

The worst remaining paths of these units built alone are listed in the following table (``make synth-slv_lane`` and the other unit targets, at revision db41347).

.. list-table::
   :header-rows: 1

   * - Unit
     - Wire slack (ps)
     - Worst path
   * - ``slv_lane``
     - -238
     - ``exponent_diff_s1`` to ``sum_s2`` of an add in ``u_level``: alignment shift and add
   * - ``slv_filter``
     - -93
     - ``texel_s2`` to ``product_high_s3``, with the vertical weights (``sum_s6``) within 6 ps of it
   * - ``slv_blend``
     - -98
     - ``rest_add`` to ``product_multiply``, with ``base_s9`` within 10 ps of it
   * - ``slv_raygen``
     - -109
     - Ends at ``exponent_diff_s1`` of an add in ``u_interp`` (-87 ps before the ray generator's later changes, from ``exponent_diff_s1`` to ``sum_s2`` of the same add)
   * - ``slv_setup``
     - -66
     - ``sum_s5`` of the multiply-add: the 52-bit add (-50 ps before the setup program was regenerated)

These paths meet the layout estimate, for which synthesis sizes the cells, and synthesis builds their final adders as ripple carries where the estimate allows (the lane's reciprocal step has 40 full adders in series). The wire timing charges such paths in several stages of a unit alike, as in the filter, whose premultiply and vertical-weight stages lie within 6 ps of each other. The routed figure is therefore the measure of margin. Four units were routed after these changes, with the results in the following table. All have no DRC error and positive slack at both corners. The proofs of the lane and the filter were stopped after the slack report, and that of the blend ended without an answer after 18 minutes, noting that the registers without reset start free. The proof of the ray generator finds its routed netlist unequal to the RTL at ``raygen_lane_tag[16]`` five clocks after reset, and it finds the same at the revision before these changes, so the cause lies outside them. It was later found in the proof setup (section 8.2), and the ray generator is now proved from its RTL to its routed netlist (section 8.3). The slice setup has since been routed (section 7).

.. list-table::
   :header-rows: 1

   * - Unit
     - Wire slack alone (ps)
     - Routed setup WC (ps)
     - Routed hold WC (ps)
     - Make target
   * - ``slv_lane``
     - -238
     - 62 (41 before)
     - 25
     - ``make pnr PNR_UNIT=slv_lane CORE_UTILIZATION=25``
   * - ``slv_filter``
     - -93
     - 198 (252 before)
     - 66
     - ``make pnr-slv_filter``
   * - ``slv_raygen``
     - -87
     - 332
     - 55
     - ``make pnr PNR_UNIT=slv_raygen``
   * - ``slv_blend``
     - -98
     - 279
     - 65
     - ``make pnr-slv_blend``

6. Layout
=========

The block holds 3.17 million cells and 356 macros, and it is laid out unit by unit. A unit takes minutes to lay out (section 7), a failing unit is found alone, and a unit that the block repeats (two eyes, four lanes and four filters in each eye) is laid out once. A unit is synthesized at its default parameters with the constraints of section 4 and is taken with its register file macros through floorplan, placement, clock tree, routing and fill in the open flow on the ASAP7 platform, from ``syn/config.mk`` and ``syn/slv_unit.sdc``. Its ports stand for the wires to its neighbours, with a quarter of the period on each side. The joined floorplan of the block is not built.

The targets are listed in the following table. Every target runs outside CI, and each unit fails on its own.

.. list-table::
   :header-rows: 1

   * - Target
     - Step
   * - ``make layout-<unit>``
     - Synthesis with the inner stages kept for the proof, layout, timing at both corners and the checks of the routed unit
   * - ``make equiv-<unit>``
     - Equivalence of the routed netlist of ``build/pnr/<unit>`` to the RTL (section 8)
   * - ``make pnr-<unit>``
     - ``layout-<unit>`` then ``equiv-<unit>``
   * - ``make pnr``
     - ``pnr-<unit>`` for every unit, then ``build/pnr/summary.txt`` with the figures and run times

After routing, ``syn/pnr_report.tcl`` times the unit at the slow (WC) and fast (BC) corners with the extracted parasitics and counts the signal nets that have two or more pins and no wire. A layout fails on a router DRC violation, an unrouted net, negative setup or hold slack at either corner, or a figure that cannot be read.

The flow settings are given in the following table.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - Core utilization
     - 45%, unless the next table says otherwise
   * - Placement density
     - 0.60
   * - Core aspect ratio and margin
     - 1, 2 um
   * - Macro halo
     - 10 um
   * - Register file LEFs
     - Copies with M4 obstructed over the whole macro
   * - Corners
     - WC for optimization, WC and BC for timing and hold repair
   * - Hold slack margin
     - 20 ps
   * - Pin layers
     - M4 and M5, unless the next table says otherwise
   * - Port delay reference
     - Clock pin of one register of the unit (section 4)

Every signal pin of a register file macro lies on M4 at one side edge, next to the ends of the macro's M4 supply straps (210 pins on the 33.6 um edge of ``fakeregfile_128x64``). The platform's LEF of these macros leaves M4 unobstructed for 0.1 um inside both side edges, and the router put wires there, which left 5,662 violations in the stream output at a 2 um halo and over 6,000 in the texel fetch at a 10 um halo. The layout therefore reads copies of the three LEFs whose M4 obstruction covers the whole macro, as the platform's RAM macros (``fakeram7_*``) do. ``syn/syn.mk`` writes them into ``build/pnr/macros`` and fails if a LEF has no such obstruction. The pins and supply straps are unchanged.

Some units need a larger core than their cells, for their macros with halos or for their ports, and these are set as in the following table.

.. list-table::
   :header-rows: 1

   * - Unit
     - Setting
     - Reason
   * - ``slv_lane``
     - Utilization 25%
     - 12,183 ports
   * - ``slv_regs``
     - Pins on M4 to M7 one track apart, at the default utilization
     - 7,165 ports, every configuration field
   * - ``slv_cfg_cdc``
     - Utilization 25%, pins on M4 to M7 one track apart
     - 18,278 ports, the committed and the active copy of every field, and one short between a port wire and the next pin at 30%
   * - ``slv_stream_out``
     - Utilization 15%
     - 45 macros with their halos, and few cells
   * - ``slv_texel_fetch``
     - Utilization 30%
     - 70 macros with their halos
   * - ``slv_setup``
     - Utilization 20%, pins on M4 to M7 one track apart
     - 7,310 ports, and 12 macros with their halos

The constraints give every port but the clocks a maximum and a minimum input or output delay. On the routed frame control, ``check_setup`` reported no unconstrained endpoint and no input without a delay.

7. Layout Results
=================

The routed units are listed in the following table, as measured by ``make layout-<unit>`` for each unit at 2,350 ps with ``PNR_CORES=2``. Cells are the standard cells after layout without taps and fill, so they include the buffers, tie cells and clock tree that layout adds, and the area is that of the cells and macros. Slack is the worst over all paths at each corner, with the extracted parasitics. Every unit listed has every net routed. The layout time is the wall time of the flow, on a machine shared with other jobs.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - DRC
     - Layout (s)
   * - ``slv_frame_ctrl``
     - 4,281
     - 0
     - 643
     - 343
     - 66
     - 791
     - 20
     - 0
     - 278
   * - ``slv_regs``
     - 58,737
     - 0
     - 9,158
     - 4,629
     - 74
     - 4,790
     - 22
     - 0
     - 220
   * - ``slv_cfg_cdc``
     - 79,507
     - 0
     - 11,379
     - 900
     - 55
     - 1,412
     - 19
     - 0
     - 401
   * - ``slv_grid_fetch``
     - 116,213
     - 0
     - 17,155
     - 739
     - 67
     - 1,264
     - 20
     - 0
     - 531
   * - ``slv_texel_fetch``
     - 216,614
     - 70
     - 50,604
     - 660
     - 18
     - 1,229
     - 19
     - 0
     - 483
   * - ``slv_axi_read``
     - 2,638
     - 0
     - 351
     - 510
     - 71
     - 827
     - 22
     - 0
     - 46
   * - ``slv_stream_out``
     - 8,992
     - 45
     - 13,917
     - 265
     - 68
     - 788
     - 20
     - 0
     - 115
   * - ``slv_setup``
     - 26,507
     - 12
     - 6,389
     - 528
     - 55
     - 1,426
     - 14
     - 0
     - 286
   * - ``slv_raygen``
     - 32,049
     - 0
     - 4,641
     - 334
     - 59
     - 945
     - 18
     - 0
     - 177
   * - ``slv_lane``
     - 207,385
     - 0
     - 30,316
     - 213
     - 34
     - 988
     - 14
     - 0
     - 416
   * - ``slv_filter``
     - 30,575
     - 0
     - 4,037
     - 198
     - 66
     - 1,284
     - 20
     - 0
     - 154
   * - ``slv_blend``
     - 20,163
     - 0
     - 2,887
     - 279
     - 65
     - 1,317
     - 19
     - 0
     - 105
   * - ``slv_xform_table``
     - 17,435
     - 45
     - 6,571
     - 278
     - 47
     - 1,260
     - 19
     - 0
     - 1,216
   * - ``slv_binner``
     - 965,309
     - 12
     - 122,097
     - 190
     - 44
     - 962
     - 11
     - 0
     - 1,684

Every unit in the table met setup and hold at both corners with no router violation. The least setup margin at the slow corner is that of the binner (190 ps), followed by the filter (198 ps), and the least hold margin is that of the binner at the fast corner (11 ps). The binner was laid out with ``PNR_CORES=4`` and the transform table with ``PNR_CORES=1``. Every unit's ports were timed from the clock at one of its registers (section 4). The binner was laid out from the netlists of its parts at revision 847ec51, whose binner RTL is that of revision 54fbb8c, the slice setup and AXI read at revision e35d05c, the transform table at revision 480647d, the register file, crossing, filter, blend, texel fetch, lane and grid fetch at revision 147ab0e, the frame control at revision 11ef6f2, whose frame control RTL is that of 7a51ce1, by ``make pnr-slv_frame_ctrl PNR_CORES=2`` (278 s of layout with a load average of about 30 on the eight cores, against 42 s at revision 147ab0e), and the ray generator and stream output at revision e0d4984. None of these units has changed since its layout. The register file's setup slack is large because its ports are timed to ``pclk``, whose period is 10,000 ps.

The earlier layout of the texel fetch, with the previous victim rule and its ports timed from the ideal edge, had 277,770 cells, 55,630 um2 and 135 ps of setup slack at the slow corner, in 1,179 s. Timed from a register's clock pin, its inputs no longer need hold buffers worth the tree latency, and hold repair inserted 1,510 buffers in all (945 after the clock tree and 565 after global routing). The core is at 32% utilization after routing, from 30% at floorplan.

The lane's earlier layout, with ports timed from the ideal edge, had 216,761 cells and 62 ps of setup slack at the slow corner. Its hold repair inserted 53,181 buffers (32,628 after the clock tree and 20,553 after global routing), and the paths of these endpoints were not broken down. The core is at 31% utilization after routing, from 25% at floorplan.

The grid fetch's earlier layout, with ports timed from the ideal edge, had 140,273 cells and 19,086 um2. Its hold repair now inserted one buffer, and the core is at 48% utilization after routing, from 45% at floorplan.

The stream output, register file and crossing were laid out again at revision 841c1eb, after the frame start fixes (the active copy's reset values, the stream's placement before the first take and after an immediate take, and the late-pixel rule of a frame that was not produced), with ``make pnr-<unit> PNR_CORES=2``, and the table holds those figures. The register file's logic did not change (its reset constant moved to the package) and it gave the same cells and slacks. All three routed netlists were proved equal to their RTL. The ray generator and the stream output were laid out again at revision e0d4984, after the issue stage's wait for trusted record flags, the pixel buffer's run rule and the row pair flight rule after a stall (``make pnr-slv_raygen PNR_CORES=2`` and ``make pnr-slv_stream_out PNR_CORES=2``), and the table holds those figures. Both routed netlists were proved equal to their RTL, in 18 s and 4 s. At an earlier revision with the flight rule alone, the first proof of the stream output was stopped after 17 minutes without an answer, and the same proof run again passed. In synthesis the ray generator's wire slack was -129 ps at that revision, against -133 ps before, and the stream output's -295 ps, against -71 ps, on a path from ``disp_line_index`` through the line decode to the enable of the flight's sample registers, although the change adds only the flag that records whether the eye was behind. Routed, the stream output has 293 ps of setup slack at the slow corner.

The binner is laid out from the netlists of its twelve proved parts joined into one design (section 8.4), not from a synthesis of the whole unit, so that every cell of the layout lies inside a border that the proofs keep. The joined netlist holds 673,686 cells and the 12 register file macros, with every floating-point unit counted at each of its instances. Its layout took 28 minutes on four threads, with a peak of 8.6 GB in detailed routing. The figures are given in the following table next to those of the earlier layout of the binner synthesized whole, which had 512,858 cells before layout. Both come from the binner's RTL of revision 54fbb8c, the revision that took the binner's delay lines from the library module, and the layout from the parts was run at revision 847ec51.

.. list-table::
   :header-rows: 1

   * - Figure
     - From the parts
     - Whole
   * - Cells after layout
     - 965,309
     - 659,275
   * - Registers
     - 155,947
     - 139,749 (before layout)
   * - Tie cells
     - 158,647
     - not counted
   * - Area (um2)
     - 122,097
     - 97,347
   * - Utilization after routing
     - 53.2% (45% at floorplan)
     - 51.6% (45% at floorplan)
   * - Clock tree
     - 5,822 buffers, latency 477 to 490 ps, skew 13 ps
     - 6,506 buffers, 9 levels, latency 478 to 487 ps, skew 10 ps
   * - Hold buffers
     - 101,222 after the clock tree and 3,446 after global routing
     - 112,137 after the clock tree and 4,806 after global routing
   * - Setup slack, WC and BC (ps)
     - 190 and 962
     - 221 and 1,002
   * - Hold slack, WC and BC (ps)
     - 44 and 11
     - 42 and 8
   * - Total negative slack, setup and hold, WC and BC
     - 0 ps
     - 0 ps
   * - Detailed routing
     - 0 violations after 11 iterations (62,637 after the first)
     - 0 violations after 12 iterations (48,398 after the first)
   * - Layout time
     - 1,684 s
     - 3,620 s

The layout from the parts has 46% more cells and 25% more area than the whole one. Synthesis cannot carry constants and unread results across the borders of the parts, which most likely accounts for the 158,647 tie cells, many of them on constant operands of the floating-point units, and for the 16,198 registers that the whole synthesis had removed. Its setup slack at the slow corner is 31 ps smaller, and its hold slack at the fast corner 3 ps larger. After the clock tree, hold repair found 57,526 endpoints short of its 20 ps margin. The paths of these endpoints were not broken down.

The first run of the detailed router was ended by the operating system after about three minutes, at 8.4 GB, while other jobs held most of the machine's memory. The flow was resumed from the global route that it had written (``5_1_grt.odb``) with the same settings, and the figures above are those of the resumed run. The layout time is the wall time of the completed steps up to the merged GDS, without the three minutes of the stopped router run. The checks of ``make layout-slv_binner`` (``syn/pnr_report.tcl`` and the checks of section 6) were run on the result.

The earlier layout of the whole binner, with the ports timed from the ideal edge, had -392 ps of hold slack before repair, which is about the tree latency less the 117.5 ps input hold budget, and its hold repair stopped at the flow's buffer limit with -108 ps left.


8. Equivalence
==============

8.1 Proofs
----------

``make equiv-<unit>`` proves the routed netlist of a unit equal to its RTL in a chain of two proofs, as listed in the following table. The RAM macros are compared at their pins. The first proof is guided by the inner stages that synthesis writes with the netlist. The second needs no guide, because layout sizes cells, inserts buffers and builds the clock tree but keeps every register. Each proof has a wall-time budget (``EQUIV_BUDGET``, 1,800 s by default) and runs on ``PNR_CORES`` threads. A proof that ends without an answer fails the target, as does a difference.

.. list-table::
   :header-rows: 1

   * - Proof
     - Reference
     - Implementation
     - Claim
   * - Synthesis
     - RTL of the unit
     - Netlist of synthesis
     - Equal outputs after a reset held for two clocks, for every power-up of the netlist matched by some power-up of the RTL, with registers free to be merged or recoded
   * - Layout
     - Netlist of synthesis
     - Routed netlist
     - Equal outputs and equal next state of every register, register by register

``make equiv-rtl-<unit>`` runs the synthesis proof alone on a netlist that is synthesized for it in ``build/equiv/``, without layout. Synthesis takes the same constraints and options as for layout, and the same inputs give the same netlist, so for a unit whose RTL has not changed since its layout the proved netlist is the one that layout was given. It is set by the variables in the following table, of which the first two narrow a proof that gives no answer for the whole unit.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Use
   * - ``EQUIV_PARAMS``
     - empty
     - Parameters of the unit as ``NAME=VALUE`` words, for a proof at reduced sizes (``LANES_PER_EYE=2``). Each set has its own folder.
   * - ``EQUIV_CUT``
     - empty
     - Sub-modules kept as boxes in the RTL and in the netlist and compared at their pins. Each is then proved by a run of its own.
   * - ``EQUIV_BUDGET``
     - 1,800
     - Wall time of each proof in seconds
   * - ``EQUIV_CORES``
     - 2
     - Threads of the proof (``make equiv-<unit>`` takes ``PNR_CORES``)
   * - ``EQUIV_MEMORY``
     - empty (6 for a unit proved in parts)
     - Memory of each proof in GB, beyond which it ends without an answer

The crossing (``slv_cfg_cdc``), which has both clocks, is proved with the check for pulses on clocks and crossings turned off, so its crossings are covered by the formal proofs and tests of the crossing, not by this proof. Where the reference holds an x (the ray generator's RTL does), the synthesis proof lets it take any value, because synthesis is free to choose it. A planted fault (an AND gate of the routed frame control changed to an OR gate) was found by the layout proof.

8.2 Registers Without Reset
---------------------------

Datapath registers without a reset power up unknown in the RTL. Synthesis replaces such a register by a constant when every value loaded into it is that constant, which is one of the values that the register can power up with. The synthesis proof therefore asks that every power-up of the netlist behaves as some power-up of the RTL. A proof that matches the netlist against every power-up of the RTL fails on such a register.

The ray generator shows the case. Bit 11 of the tag's column and of its row (output bits 16 and 28 of ``raygen_lane_tag``) is always 0 in the RTL, because a column or row within the frame needs only 11 bits. The tag travels in the unreset data registers of the interpolation delay, which synthesis ties to 0. Checked against every power-up of the RTL, the output differs from the reset until the first pixel has passed the delay. The same difference is found in the following module, whose bit 2 is tied off in the same way. Its proof against every power-up of the RTL reports the difference at ``out_data[2]``, and the proof of section 8.1 passes. With ``out_data[2]`` of the netlist tied to 1 instead, the proof of section 8.1 finds the difference.

.. code-block:: systemverilog

   module eq_case (
       input  logic       clk,
       input  logic       rst_n,
       input  logic       in_valid,
       input  logic [1:0] in_data,
       output logic       out_valid,
       output logic [2:0] out_data
   );
     logic       valid_q;
     logic [2:0] data_q;

     always_ff @(posedge clk or negedge rst_n) begin
       if (!rst_n) valid_q <= 1'b0;
       else valid_q <= in_valid;
     end

     always_ff @(posedge clk) begin
       if (in_valid) data_q <= {1'b0, in_data};
     end

     assign out_valid = valid_q;
     assign out_data  = data_q;
   endmodule

The cell record flags of the ray generator's walk (``read_has_cell_q``, ``read_epoch_q``, ``read_slice_end_q`` and ``read_frame_end_q``), which steer the record queue and the frame done marker, had no reset. They are read only behind the read kind, which is reset, so they did not cause the difference, but as control state they now have a reset.

8.3 Results
-----------

The routed netlist of every layout in section 7 was proved equal to its RTL by the chain of section 8.1 at the revision of its layout, as listed in the following table (``make pnr-<unit>``, or ``make equiv-<unit>`` on the same layout). The time is that of both proofs. The binner's synthesis proof is run in parts, and its time includes their synthesis (section 8.4). The tables after this one record earlier runs.

.. list-table::
   :header-rows: 1

   * - Unit
     - Revision
     - Synthesis proof
     - Layout proof
     - Time (s)
   * - ``slv_frame_ctrl``
     - 11ef6f2
     - Equivalent
     - Equivalent
     - 16
   * - ``slv_regs``
     - 841c1eb
     - Equivalent
     - Equivalent
     - 35
   * - ``slv_cfg_cdc``
     - 841c1eb
     - Equivalent
     - Equivalent
     - 39
   * - ``slv_setup``
     - e35d05c
     - Equivalent
     - Equivalent
     - 104
   * - ``slv_xform_table``
     - 480647d
     - Equivalent
     - Equivalent
     - 11
   * - ``slv_grid_fetch``
     - 147ab0e
     - Equivalent
     - Equivalent
     - 68
   * - ``slv_raygen``
     - e0d4984
     - Equivalent
     - Equivalent
     - 18
   * - ``slv_lane``
     - 147ab0e
     - Equivalent
     - Equivalent
     - 171
   * - ``slv_texel_fetch``
     - 147ab0e
     - Equivalent
     - Equivalent
     - 86
   * - ``slv_axi_read``
     - e35d05c
     - Equivalent
     - Equivalent
     - 2
   * - ``slv_filter``
     - 147ab0e
     - Equivalent
     - Equivalent
     - 48
   * - ``slv_blend``
     - 147ab0e
     - Equivalent
     - Equivalent
     - 22
   * - ``slv_stream_out``
     - 841c1eb
     - Equivalent
     - Equivalent
     - 9
   * - ``slv_binner``
     - 847ec51
     - Equivalent in twelve parts (section 8.4)
     - Equivalent
     - 161

The synthesis proof was run from the RTL at the default parameters for the units in the following table (``make equiv-rtl-<unit>``, budget 900 s and 1,200 s for the lane, two threads, on a machine shared with other jobs). The slice setup, stream output and crossing were proved in the routed chain further below, and the binner is proved in parts (section 8.4). The RTL is that of revision 7fadb83, and for the ray generator that of revision e807efd, which adds the reset of section 8.2. The time is that of the proof, without synthesis. The netlists of the blend, filter and lane were compared with the ones given to their layouts and are the same file.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Result
     - Time (s)
   * - ``slv_raygen``
     - 28,342
     - Equivalent
     - 51
   * - ``slv_blend``
     - 18,429
     - Equivalent
     - 38
   * - ``slv_filter``
     - 28,657
     - Equivalent
     - 119
   * - ``slv_grid_fetch``
     - 105,962
     - Equivalent
     - 253
   * - ``slv_lane``
     - 140,783
     - Equivalent
     - 587
   * - ``slv_texel_fetch``
     - 187,924
     - Equivalent
     - 285
   * - ``slv_frame_ctrl``
     - 3,420
     - Equivalent
     - 8
   * - ``slv_regs``
     - 46,611
     - Equivalent
     - 88
   * - ``slv_axi_read``
     - 1,554
     - Equivalent
     - 5

The RTL then moved on to revision df7b043, which changes the package, the tag pipeline of the texel fetch, the slice setup and the AXI read. The synthesis proof was run again at that revision and the default parameters, as listed in the following table (``make equiv-rtl-<unit>``, budget 900 s). No unit was laid out at df7b043.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Result
     - Time (s)
   * - ``slv_raygen``
     - 28,342
     - Equivalent
     - 41
   * - ``slv_blend``
     - 18,429
     - Equivalent
     - 15
   * - ``slv_filter``
     - 28,657
     - Equivalent
     - 26
   * - ``slv_grid_fetch``
     - 105,962
     - Equivalent
     - 86
   * - ``slv_texel_fetch``
     - 193,680
     - Equivalent
     - 110
   * - ``slv_setup``
     - 17,334
     - Equivalent
     - 47
   * - ``slv_frame_ctrl``
     - 3,420
     - Equivalent
     - 2
   * - ``slv_regs``
     - 46,611
     - Equivalent
     - 22
   * - ``slv_axi_read``
     - 1,623
     - Equivalent
     - 1
   * - ``slv_stream_out``
     - 2,664
     - Equivalent
     - 3
   * - ``slv_cfg_cdc``
     - 57,208
     - Equivalent
     - 19
   * - ``slv_lane``
     - 140,783
     - Equivalent
     - 261

The texel fetch was also proved at df7b043 at the parameters of the smallest build (LANES_PER_EYE 2, CACHE_KIB 8, 69,351 cells, 39 s) and at 64 KiB (254,513 cells, 260 s), both equivalent.

At the default parameters every unit was decided whole. Under the earlier claim over every power-up of the RTL (section 8.2), the blend found no relation between its registers, and the grid fetch, lane and filter gave no answer within budgets of 420 s to 1,800 s. A cut was first tried on the filter, with ``slv_filter_unpack`` kept as a box (21,087 cells, equivalent in 56 s). The unpacking has no clock, and the unit constraints stop at their clock lines without one, so it cannot be synthesized alone and was not proved apart. A sub-module without a clock is proved inside its parent.

The units were also proved at the parameters of the other builds, as listed in the following table (``make equiv-rtl-<unit> EQUIV_PARAMS=...``, budget 900 s).

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Cells
     - Result
     - Time (s)
   * - ``slv_raygen``
     - LANES_PER_EYE 2
     - 27,199
     - Equivalent
     - 77
   * - ``slv_raygen``
     - LANES_PER_EYE 3
     - 27,799
     - Equivalent
     - 80
   * - ``slv_blend``
     - LANES_PER_EYE 2
     - 17,797
     - Equivalent
     - 42
   * - ``slv_blend``
     - LANES_PER_EYE 3
     - 18,169
     - Equivalent
     - 34
   * - ``slv_grid_fetch``
     - MAX_WIDTH 256
     - 34,672
     - Equivalent
     - 50
   * - ``slv_lane``
     - MAX_LAYERS 4
     - 141,024
     - Equivalent
     - 565
   * - ``slv_texel_fetch``
     - LANES_PER_EYE 2, CACHE_KIB 8
     - 66,385
     - Equivalent
     - 187
   * - ``slv_texel_fetch``
     - LANES_PER_EYE 4, CACHE_KIB 64
     - 236,288
     - Equivalent
     - 326

The texel fetch at 64 KiB was first run with a budget of 900 s and gave no answer, and the time in the table is that of a second run with a budget of 1,800 s. The cause of the difference in time was not looked into. After the first run it was also proved in parts at the same parameters, as listed in the following table (budget 600 s each). The unit was proved with the tag pipeline, fill unit and cache slice of each lane kept as boxes, and each of these was proved alone at the 128 lines of a slice that 64 KiB gives every lane. The parts together prove netlists synthesized for the cut, not the flat netlist of the unit.

.. list-table::
   :header-rows: 1

   * - Part
     - Parameters
     - Cells
     - Result
     - Time (s)
   * - ``slv_texel_fetch`` without its boxes
     - LANES_PER_EYE 4, CACHE_KIB 64
     - 73,113
     - Equivalent
     - 109
   * - ``slv_fetch_tag``
     - SLICE_LINES 128
     - 32,996
     - Equivalent
     - 41
   * - ``slv_fetch_fill``
     - SLICE_LINES 128
     - 4,886
     - Equivalent
     - 7
   * - ``slv_fetch_slice``
     - SLICE_LINES 128
     - 2,265
     - Equivalent
     - 5

The routed chain of section 8.1 was run again for the units in the following table (``make equiv-<unit>``, two threads). The filter, blend, slice setup, stream output and crossing were proved on the layouts of section 7, and the lane on its layout before revision 147ab0e. The ray generator was laid out again at revision e807efd, and the grid fetch, frame control, AXI read and register file at revision 7fadb83 (``make pnr-<unit>`` with ``PNR_CORES=2``, layout times of 594 s, 1,971 s, 177 s, 144 s and 367 s). The time is that of both proofs.

.. list-table::
   :header-rows: 1

   * - Unit
     - Synthesis proof
     - Layout proof
     - Budget of each (s)
     - Time (s)
   * - ``slv_raygen``
     - Equivalent
     - Equivalent
     - 900
     - 58
   * - ``slv_lane``
     - Equivalent
     - Equivalent
     - 1,200
     - 1,066
   * - ``slv_filter``
     - Equivalent
     - Equivalent
     - 900
     - 125
   * - ``slv_blend``
     - Equivalent
     - Equivalent
     - 900
     - 23
   * - ``slv_setup``
     - Equivalent
     - Equivalent
     - 900
     - 429
   * - ``slv_stream_out``
     - Equivalent
     - Equivalent
     - 900
     - 12
   * - ``slv_cfg_cdc``
     - Equivalent
     - Equivalent
     - 900
     - 86
   * - ``slv_grid_fetch``
     - Equivalent
     - Equivalent
     - 900
     - 170
   * - ``slv_frame_ctrl``
     - Equivalent
     - Equivalent
     - 900
     - 9
   * - ``slv_axi_read``
     - Equivalent
     - Equivalent
     - 900
     - 10
   * - ``slv_regs``
     - Equivalent
     - Equivalent
     - 900
     - 48


At revision e35d05c the AXI read, stream output, ray generator and slice setup, at revision 480647d the transform table, and at revision 147ab0e the register file, crossing, filter and blend were laid out again and proved from their RTL to the routed netlist in the same chain (``make pnr-<unit>`` with ``PNR_CORES=2``), as listed in the following table. The time is that of both proofs.

.. list-table::
   :header-rows: 1

   * - Unit
     - Synthesis proof
     - Layout proof
     - Time (s)
   * - ``slv_axi_read``
     - Equivalent
     - Equivalent
     - 2
   * - ``slv_stream_out``
     - Equivalent
     - Equivalent
     - 9
   * - ``slv_raygen``
     - Equivalent
     - Equivalent
     - 56
   * - ``slv_setup``
     - Equivalent
     - Equivalent
     - 104
   * - ``slv_xform_table``
     - Equivalent
     - Equivalent
     - 11
   * - ``slv_regs``
     - Equivalent
     - Equivalent
     - 25
   * - ``slv_cfg_cdc``
     - Equivalent
     - Equivalent
     - 36
   * - ``slv_filter``
     - Equivalent
     - Equivalent
     - 48
   * - ``slv_blend``
     - Equivalent
     - Equivalent
     - 22

At revision 147ab0e the texel fetch, grid fetch and lane were laid out again and proved from their RTL to the routed netlist in the same chain (``make pnr-<unit>`` with ``PNR_CORES=2``), as listed in the following table. These proofs are of the layouts in section 7 and take the place of the earlier ones above. The time is that of both proofs.

.. list-table::
   :header-rows: 1

   * - Unit
     - Synthesis proof
     - Layout proof
     - Time (s)
   * - ``slv_texel_fetch``
     - Equivalent
     - Equivalent
     - 86
   * - ``slv_grid_fetch``
     - Equivalent
     - Equivalent
     - 68
   * - ``slv_lane``
     - Equivalent
     - Equivalent
     - 171

The lane's synthesis proof gave no answer in its first run under ``make pnr-slv_lane``, at the default budget of 1,800 s, while the shared machine had about 2 GB of memory free and a load of about 25 on its eight cores. The proof dropped its search guided by the stages of synthesis part way and ran unguided until the budget ran out, with 1,650 s of processor time. Whether time or memory ended the guided search was not recorded. The routed netlist was proved equal to the netlist of synthesis in that run. A second run, with a budget of 3,600 s, was stopped after three minutes at 4.9 GB, because the machine was short of memory. The chain was then run again on the same layout (``make equiv-slv_lane PNR_CORES=2 EQUIV_BUDGET=3000``), where the guided search completed and the synthesis proof took 159 s with a peak of 5.9 GB.

Every unit is thereby proved from its RTL to its routed netlist at the revisions named, the binner through its parts (section 8.4). To check that the claim of section 8.1 still finds a fault, one gate of the frame control's netlist of synthesis was changed from AND to OR and proved against the RTL with ``tools/pnr_equiv.sh``, which reported the difference.

8.4 The Binner in Parts
-----------------------

The binner synthesizes to 512,858 cells, and its synthesis proof as one design held 6.6 GB after about 150 s and was still growing. It is therefore proved in parts by ``make equiv-rtl-slv_binner``. The top of the binner is proved with its five large modules kept as boxes in the RTL and in the netlist, and each box is then proved alone at the parameters of its instance. The pre-processing and the cylinder test are cut again at their floating-point units (71 and 89 instances), which have no parameters and are proved once each. The cuts are listed in ``syn/syn.mk`` (``EQUIV_CUT_<module>``), the parts with their figures in ``build/equiv/slv_binner_parts.txt``, and the netlists of the parts joined into one design in ``build/equiv/slv_binner_parts.v``. The target reads the boxes of every proof from its reference and runs a proof for each, so no box is left unproved, and a part that is not equivalent or gives no answer fails the target. The parts run one at a time, each with the memory budget of 6 GB and the wall-time budget of 1,800 s.

The floating-point units have no reset, so their proof claims that every power-up of the netlist acts as some power-up of the RTL, with no reset cycles. One gate of the multiply-add's netlist was changed from AND to OR, and that proof reported the difference.

The parts are listed in the following table, from the RTL of revision 147ab0e, in which the binner's sources are those of revision 54fbb8c. They were run on two threads on a machine shared with other jobs. The time and memory are those of the proof, without synthesis, whose runs took 2 to 12 s and at most 621 MB each. The whole target took 219 s.

.. list-table::
   :header-rows: 1

   * - Part
     - Parameters
     - Kept as boxes
     - Cells
     - Result
     - Time (s)
     - Memory (MB)
   * - ``slv_binner``
     - defaults
     - the five modules below it
     - 7,513
     - Equivalent
     - 13
     - 719
   * - ``slv_binner_extent``
     - MAX_LAYERS 16
     - none
     - 25,351
     - Equivalent
     - 25
     - 772
   * - ``slv_binner_prep``
     - SLOT_W 4
     - floating-point units
     - 43,371
     - Equivalent
     - 21
     - 1,123
   * - ``slv_binner_cylinder``
     - none
     - floating-point units
     - 59,192
     - Equivalent
     - 50
     - 1,727
   * - ``slv_binner_test``
     - none
     - none
     - 21,612
     - Equivalent
     - 20
     - 616
   * - ``slv_binner_pack``
     - LANES_PER_EYE 4
     - none
     - 1,505
     - Equivalent
     - 3
     - 566
   * - ``slv_fp_fma``
     - none
     - none
     - 4,202
     - Equivalent
     - 6
     - 253
   * - ``slv_fp_mul``
     - none
     - none
     - 1,912
     - Equivalent
     - 4
     - 234
   * - ``slv_fp_add``
     - none
     - none
     - 1,122
     - Equivalent
     - 2
     - 191
   * - ``slv_fp_recip``
     - none
     - none
     - 3,669
     - Equivalent
     - 4
     - 285
   * - ``slv_fp_sqrt``
     - none
     - none
     - 3,161
     - Equivalent
     - 6
     - 314
   * - ``slv_fp_atan2``
     - none
     - none
     - 11,509
     - Equivalent
     - 9
     - 431

The parts were also run at the parameters of the other builds and for the right eye (``make equiv-rtl-slv_binner EQUIV_PARAMS=...``), as listed in the following table. Each run proved the same twelve parts, with the extent, pre-processing and packing at the parameters that their instances take from the binner's, and every part was equivalent. The memory is the peak of the largest proof of the run, which was the cylinder test's in every run.

.. list-table::
   :header-rows: 1

   * - Parameters
     - Parts at other parameters than the default run
     - Top cells
     - Largest proof (MB)
     - Time of the target (s)
   * - EYE 1
     - the top
     - 7,507
     - 1,588
     - 212
   * - LANES_PER_EYE 3
     - the top and packing (LANES_PER_EYE 3)
     - 7,513
     - 1,813
     - 208
   * - MAX_LAYERS 4
     - the top, extent (MAX_LAYERS 4) and pre-processing (SLOT_W 2)
     - 13,404
     - 1,683
     - 295
   * - MAX_LAYERS 4, LANES_PER_EYE 2
     - the top, extent, pre-processing and packing (LANES_PER_EYE 2)
     - 13,404
     - 1,750
     - 194

The binner is laid out from these parts. ``make layout-slv_binner`` runs ``make equiv-rtl-slv_binner`` and hands the joined netlist of the parts to layout, which flattens it. ``make equiv-slv_binner`` proves the parts again from the current RTL, fails unless their joined netlist is the same file, byte for byte, as the one in ``build/pnr/slv_binner/synth``, and then proves the routed netlist equal to it (the layout proof of section 8.1, register by register). ``make pnr-slv_binner`` runs both targets, so it fails when any part is not equivalent or gives no answer, when the netlists differ, or when the layout proof fails. The two proofs together take the binner from its RTL to its routed netlist.

The chain was run on the layout of section 7 with ``make equiv-slv_binner PNR_CORES=4`` at revision 5120d70, as listed in the following table. The target took 161 s.

.. list-table::
   :header-rows: 1

   * - Proof
     - Reference
     - Implementation
     - Result
     - Time (s)
     - Memory (MB)
   * - Twelve parts (``make equiv-rtl-slv_binner``)
     - RTL of each part
     - Netlist of each part
     - Equivalent, every part
     - 133 for the target, at most 20 for one proof
     - 1,723 (the cylinder test)
   * - Layout
     - Joined netlist of the parts (673,686 cells)
     - Routed netlist
     - Equivalent
     - 27
     - 3,043

The reference of the layout proof keeps the hierarchy of the parts, and the routed netlist is flat. To check that the proof still finds a fault across that difference, the same job was run on a design of two chained floating-point adders against a copy flattened by OpenROAD with one AND gate changed to an OR gate, and it reported the difference.

The binner synthesized whole has 512,858 cells against 673,686 in the joined parts, because synthesis of the whole unit carries constant operands and unread results across the borders of its modules. That netlist is no longer laid out. Its proof from the RTL as one design was stopped at 6.6 GB after about 150 s, and for the pre-processing alone the equivalence check of the flat netlist against the joined one gave no answer within 600 s.

9. Growth of the Block
======================

The block synthesized to 2,582,195 cells, 686,424 of them registers, at revision 04c5e3e and to 3,171,808 cells with 843,749 registers at revision 49acba6, whose RTL is that of e1fe61b (``make synth-top``). The growth of 589,613 cells and 157,325 registers is traced from the units built alone at both revisions (section 9.1) and from the counts by unit of the block's netlists of both revisions (section 9.2). ``make synth-top`` was run again in a checkout of 04c5e3e for the second, and it gave the same 2,582,195 cells and 686,424 registers.

9.1 Units Built Alone
---------------------

Every unit was synthesized alone at its default parameters (``make synth-<unit>``) in a checkout of revision 04c5e3e and in one of revision db41347, whose RTL is that of e1fe61b, with the results in the following table. The growth in the block is the growth of the unit times its instances in the default build. Synthesis gives the same netlist for the same inputs, and the lane, filter, blend, grid fetch, register file and frame control, whose RTL did not change between the two revisions, gave the same figures at both.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Cells at 04c5e3e
     - Cells at e1fe61b
     - Registers at 04c5e3e
     - Registers at e1fe61b
     - Growth in the block, cells
     - Growth in the block, registers
   * - ``slv_binner``
     - 2
     - 254,935
     - 512,858
     - 74,419
     - 139,749
     - +515,846
     - +130,660
   * - ``slv_texel_fetch``
     - 2
     - 187,924
     - 193,680
     - 41,380
     - 42,416
     - +11,512
     - +2,072
   * - ``slv_xform_table``
     - 2
     - 7,136
     - 11,743
     - 783
     - 1,874
     - +9,214
     - +2,182
   * - ``slv_stream_out``
     - 2
     - 2,408
     - 3,331
     - 278
     - 467
     - +1,846
     - +378
   * - ``slv_raygen``
     - 2
     - 28,358
     - 28,671
     - 7,128
     - 7,161
     - +626
     - +66
   * - ``slv_cfg_cdc``
     - 1
     - 57,126
     - 57,208
     - 18,533
     - 18,533
     - +82
     - 0
   * - ``slv_axi_read``
     - 1
     - 1,554
     - 1,623
     - 405
     - 419
     - +69
     - +14
   * - ``slv_setup``
     - 1
     - 19,037
     - 17,334
     - 1,942
     - 2,042
     - -1,703
     - +100
   * - ``slv_lane``, ``slv_filter``, ``slv_blend``, ``slv_grid_fetch``, ``slv_regs``, ``slv_frame_ctrl``
     - 8, 8, 2, 1, 1, 1
     - unchanged
     - unchanged
     - unchanged
     - unchanged
     - 0
     - 0
   * - Sum
     -
     - 2,587,610
     - 3,125,102
     - 716,575
     - 852,047
     - +537,492
     - +135,472

The binner accounts for 515,846 cells and 130,660 registers of the growth (section 9.3). The texel fetch grew by the tag pipeline's victim rule (the free line longest without a lookup, by a saturating age per line), the transform table by the multiply-add that forms the layer origin in eye space, which took nine operations per layer and eye off the slice setup program (so the setup shrank), and the stream output by the row pair flight that the recovery from overload measures. The ray generator, AXI read and crossing changed by less than 700 cells together. Each of these is a function added between the two revisions, and together they make up 21,646 cells. Their RTL was not read further for logic that they do not need.

The units' growth leaves 52,121 cells and 21,853 registers of the block's growth, which lie in the difference between a unit built alone and the same unit in the block (section 9.2). Built alone, the units sum to 2,587,610 cells at 04c5e3e, 5,415 more than the block, and to 3,125,102 cells at e1fe61b, 46,706 fewer than the block.

9.2 The Block by Unit
---------------------

``make synth-top`` counts the cells of every unit instance in the block's flat netlist with ``syn/unit_cells.py``, into ``unit_cells.txt`` and, for the instances one level below each unit, ``part_cells.txt`` of the run folder (``make synth-cells-<design>`` does the same for a design synthesized before). Registers and macros keep their instance names and are counted exactly. A gate without a name is counted in the instance of the net it drives where that net has a name, and otherwise in that of the nearest named cell or net that it feeds, so a gate at the border of two units counts once, on one side. The checkout of 04c5e3e has no such target, so its netlist was counted with the same script. The counts of the netlists of 04c5e3e and 49acba6 are listed in the following table, summed over the eyes, lanes and filters.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells at 04c5e3e
     - Cells at 49acba6
     - Growth, cells
     - Registers at 04c5e3e
     - Registers at 49acba6
     - Growth, registers
   * - ``slv_binner`` (2)
     - 521,976
     - 1,084,710
     - +562,734
     - 148,896
     - 301,461
     - +152,565
   * - ``slv_texel_fetch`` (2)
     - 370,910
     - 386,834
     - +15,924
     - 82,694
     - 84,758
     - +2,064
   * - ``slv_xform_table`` (2)
     - 7,092
     - 16,693
     - +9,601
     - 1,566
     - 3,748
     - +2,182
   * - ``slv_stream_out`` (2)
     - 5,076
     - 6,967
     - +1,891
     - 559
     - 935
     - +376
   * - ``slv_raygen`` (2)
     - 60,037
     - 60,146
     - +109
     - 14,242
     - 14,268
     - +26
   * - ``slv_axi_read``
     - 1,560
     - 1,833
     - +273
     - 404
     - 417
     - +13
   * - ``slv_setup``
     - 20,406
     - 17,743
     - -2,663
     - 1,941
     - 2,041
     - +100
   * - ``slv_cfg_cdc``
     - 63,967
     - 63,953
     - -14
     - 18,533
     - 18,533
     - 0
   * - ``slv_lane`` (8)
     - 1,114,959
     - 1,115,074
     - +115
     - 351,741
     - 351,740
     - -1
   * - ``slv_filter`` (8)
     - 228,879
     - 229,689
     - +810
     - 17,212
     - 17,212
     - 0
   * - ``slv_grid_fetch``
     - 104,604
     - 105,491
     - +887
     - 27,995
     - 27,995
     - 0
   * - ``slv_blend`` (2)
     - 38,032
     - 38,389
     - +357
     - 5,585
     - 5,585
     - 0
   * - ``slv_regs``
     - 41,366
     - 40,965
     - -401
     - 14,117
     - 14,117
     - 0
   * - ``slv_frame_ctrl``
     - 3,234
     - 3,245
     - +11
     - 939
     - 939
     - 0
   * - Top level
     - 97
     - 76
     - -21
     - 0
     - 0
     - 0
   * - Block
     - 2,582,195
     - 3,171,808
     - +589,613
     - 686,424
     - 843,749
     - +157,325

Every register of the growth is thereby assigned to a unit, 97% of it to the binners. The cells of the units whose RTL did not change moved by at most 887 (the grid fetch), because any change of the design draws the cells anew and a gate at the border of two units is counted on one side only. In the block the lanes hold about 28,700 fewer registers than built alone at both revisions, because synthesis of the whole block can carry constants and unread results across the borders of a unit, which a unit built alone cannot. These registers were not traced one by one.

The binners grew by 152,565 registers in the block against 130,660 built alone, and at 49acba6 they hold 21,963 registers more in the block than two binners built alone, about the 21,853 registers that section 9.1 leaves. Of these, 21,266 lie in the range tests of cylinders seen from inside (``u_cylinder``), with 287,676 and 288,597 cells in the block against 261,451 alone. Register by register, the difference is the lower arc pipeline's copy of the eye terms: the eye position in layer space, r\ :sup:`2`, the offset term c of the quadratic and the eye carried to the far hit. Both arcs read the same bound record and radius in the same cycle, and synthesis of the binner alone merged the lower copy into the upper one, while synthesis of the whole block kept both. The second arc came with revision 3b81778, which tests both corner rows of a grid point in one clock. At 04c5e3e the range test had a single arc and held 45,236 registers in the block against 45,680 alone. The copy is logic that the binner does not need, and section 9.4 removes it from the RTL.

9.3 Growth of the Binner
------------------------

The parts of the binner built alone at both revisions are listed in the following table (``make synth-slv_binner`` and ``make synth-cells-slv_binner``).

.. list-table::
   :header-rows: 1

   * - Part
     - Cells at 04c5e3e
     - Cells at e1fe61b
     - Registers at 04c5e3e
     - Registers at e1fe61b
   * - Range test of cylinders (``u_cylinder``)
     - 131,282
     - 261,451
     - 45,680
     - 78,795
   * - Pre-processing (``u_prep``)
     - 99,789
     - 192,298
     - 26,107
     - 47,955
   * - Extent of each layer (``u_extent``)
     - none
     - 25,851
     - none
     - 7,521
   * - Cell test (``u_test``)
     - 15,226
     - 24,637
     - 1,206
     - 3,814
   * - Packing (``u_pack``)
     - 1,617
     - 1,517
     - 121
     - 192
   * - Top of the binner and its grid point conversions
     - 6,491
     - 6,625
     - 1,301
     - 1,468
   * - RAM wrappers (``u_lists``, ``u_records``)
     - 530
     - 479
     - 4
     - 4
   * - Whole binner
     - 254,935
     - 512,858
     - 74,419
     - 139,749

The growth completes the listing of cylinders. The range test gained the second arc pipeline for the lower corner rows (about 111,000 cells in the block), so that a grid point's rows take one clock per layer and the first cell keeps its budget, and the tangent-plane test (``u_plane``, 46,299 cells in the block), which bounds the heights between the corner rays. The pre-processing gained the projection of both corners of a box edge and the near-plane clipping of the twelve edges of a cylinder's box over its four phases, in five clip units of about 16,000 cells each. The extent unit forms the range test limits once per layer instead of carrying them down each range pipeline, and the cell test gained the crossing heights of the tangent plane. Further cells come from stages added for 425 MHz, among them the edge products over two stages and the split lane packing. The arcs and the tangent-plane test were read for logic that they compute twice or carry unread, and for tables or FIFOs built from registers where a RAM wrapper was meant. The copy of the eye terms of section 9.2 was the only such logic found. The pre-processing, extent unit and cell test were compared by their figures only.

9.4 Eye Terms Built Twice
-------------------------

The eye position, r\ :sup:`2`, the offset term c and the eye-inside flag of a cylinder depend on its bound record and radius alone, yet each of the two arc pipelines of a range test forms its own copy, which whole-block synthesis does not merge (synthesis of the binner alone does). A change that forms them once in a module of their own (``slv_binner_eye``), read by both arc pipelines, was made and measured at revision a495a06 and then taken out again at revision fafab3f, because the binner's layout and its layout proof (sections 7 and 8.4) would have had to be run again, which needs about 9 GB for half an hour, and the machine did not have that free. The release therefore keeps both copies. The term r\ :sup:`2` d\ :sub:`y` of the tangent plane is formed from the direction at the far hit, where the arc already holds it, instead of being carried 57 cycles from the eye stage, and the eye module carried r\ :sup:`2` to the far hit with the eye. Every floating-point operation kept the values of its operands, so the range test's results were bit for bit those of the pipeline in the release. The binner's unit tests (``binner_*``, nine tests) and the top-level tests with cylinders (``top_cylinders``, ``top_cylinder_rim``, ``top_uc3_random_cylinders`` and its two other seeds, ``top_cylinders_beside_stack`` and the three ``top_mixed_random`` tests) passed on the change at a495a06.

The figures of the release's RTL and of the change are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Figure
     - RTL of e1fe61b (release)
     - Revision a495a06 (change taken out)
     - Make target
   * - Binner built alone, cells and registers
     - 512,858 and 139,749
     - 506,115 and 137,669
     - ``make synth-slv_binner``
   * - Range test in the binner built alone, cells and registers
     - 261,451 and 78,795
     - 256,876 and 76,715
     - ``make synth-cells-slv_binner``
   * - Range test of each eye in the block, cells
     - 287,676 and 288,597
     - 259,789 and 259,684
     - ``make synth-top``
   * - Range test of each eye in the block, registers
     - 89,428
     - 76,715
     - ``make synth-top``
   * - Both binners in the block, cells and registers
     - 1,084,710 and 301,461
     - 1,030,403 and 276,740
     - ``make synth-top``
   * - Block, cells and registers
     - 3,171,808 and 843,749
     - 3,123,135 and 819,027
     - ``make synth-top``
   * - Block, area (um2)
     - 587,575
     - 577,725
     - ``make synth-top``
   * - Block, estimated slack and wire slack (ps)
     - +25 and -347
     - +8 and -327
     - ``make synth-top``

With the change, the block lost 48,673 cells and 24,722 registers, of which the binners lost 54,307 cells and 24,721 registers. The cells of the other units moved by a few thousand in both directions (2,389 more in the lanes), because any change of the design draws the cells anew, and their registers did not change. In the block the range test then held as many registers as built alone. The estimated slack fell from +25 ps to +8 ps, with its latest path in a filter's vertical weights, which did not change, and the block still met the clock by the layout estimate, with 29 unit instances below zero in the wire timing, the worst a rotation step of a lane's arctangent at -327 ps.

The binner's twelve parts were proved from the changed RTL (``make equiv-rtl-slv_binner``, section 8.4), and every part was equivalent, in 252 s for the target. The range test part held 50,876 cells against 59,192 and was proved in 48 s at a peak of 1,305 MB. The change is to be taken in again together with a new layout of the binner.

9.5 What Remains Untraced
-------------------------

Nothing of the growth remains untraced. Of the 589,613 cells and 157,325 registers, the binners account for 562,734 cells and 152,565 registers, the completed listing of cylinders of section 9.3 and the second copy of the eye terms of section 9.4, which the block keeps.
