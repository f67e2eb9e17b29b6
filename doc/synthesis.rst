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
     - 2,582,195
     - 492,263
     - 55
     - -403
     - 3538
     - 186
   * - ``slv_setup``
     - 19,037
     - 5,685
     - 9
     - -50
     - no clock
     - 223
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
     - 187,924
     - 46,655
     - 3
     - -70
     - no clock
     - 462
   * - ``slv_axi_read``
     - 1,554
     - 261
     - 217
     - 345
     - no clock
     - 362
   * - ``slv_binner``
     - 122,847
     - 19,769
     - 20
     - -316
     - no clock
     - 206
   * - ``slv_raygen``
     - 28,358
     - 4,264
     - 8
     - -87
     - no clock
     - 184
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
     - 2,394
     - 12,716
     - 234
     - 18
     - no clock
     - 396
   * - ``slv_regs``
     - 46,611
     - 8,178
     - 4312
     - no clock
     - 4541
     - 4549
   * - ``slv_cfg_cdc``
     - 57,126
     - 9,576
     - 545
     - 477
     - 4878
     - 755
   * - ``slv_grid_fetch``
     - 105,978
     - 16,118
     - 290
     - 203
     - no clock
     - 498

The block holds 2,582,195 cells, of which 686,424 are registers, and 356 macros (244 ``fakeregfile_128x64`` and 112 ``fakeregfile_32x46``). Synthesis of the block took 12 minutes on six threads and 9.3 GB of memory, and the lanes' floating-point units make up about a quarter of its gates.

Every design meets the clock by the layout estimate, and every design has positive slack with pin loads alone. Before the timing changes described below, the block had 2,280,964 cells, 437,269 um2, +43 ps of estimated slack and -590 ps of wire slack, whose worst path was the normalizing stage of the lanes' multiply-adds. The growth since then (about 106,000 registers) has not been traced to its units. With wires from the die area, 23 unit instances of the block have negative slack. The worst of each kind are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Unit
     - Wire slack (ps)
     - Pin slack (ps)
     - Worst path
   * - Filter (``g_filter[3]`` of the left eye)
     - -403
     - 186
     - ``sum_s6``, the vertical weights
   * - Binner (left eye)
     - -318
     - 327
     - The last stage of a multiply-add in ``u_prep``: fine shift, rounding and packing
   * - Lane (``g_lane[3]`` of the left eye)
     - -196
     - 224
     - A rotation step of the arctangent
   * - Blend (left eye)
     - -189
     - 359
     - ``rest_add`` to ``product_multiply``
   * - Ray generator (right eye)
     - -109
     - 407
     - The first partial products of a multiply-add in ``u_interp``
   * - Slice setup
     - -38
     - 406
     - The last stage of the multiply-add

The normalizing stage of ``slv_fp_fma`` is split in two. The first stage takes the leading-zero count from a tree of bit pairs and shifts by whole bytes, and the second makes the last shift of up to seven bits, rounds and packs, so the multiply-add keeps its latency of seven cycles. The rounding forms both roundings and both exponents before the round bit is known. The multiplier operands of the multiply-add and of the multiply leave out the zero test, whose result travels beside the product, and the multiply-add orders its operands and sets the alignment shift for both product ranges in the stage before the product is known. The add and the arctangent use the same leading-zero tree. In the lane, the seam-wrap addend is registered before its add (one more cycle in LANE_LEVEL_LATENCY), the level position is shifted before its single add, and the first step of the reciprocal is one product. The filter's premultiply and the blend's over products are registered as two partial products, which the next stage sums (in the blend together with the layer colour), so neither latency changes. The filter's bilinear weights are registered a stage early.

The worst remaining paths of these units built alone are listed in the following table (``make synth-slv_lane`` and the other unit targets).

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
     - -87
     - ``exponent_diff_s1`` to ``sum_s2`` of an add in ``u_interp``, and the 52-bit add of its multiply-adds
   * - ``slv_setup``
     - -50
     - ``sum_s5`` of the multiply-add: the 52-bit add

These paths meet the layout estimate, for which synthesis sizes the cells, and synthesis builds their final adders as ripple carries where the estimate allows (the lane's reciprocal step has 40 full adders in series). The wire timing charges such paths in several stages of a unit alike, as in the filter, whose premultiply and vertical-weight stages lie within 6 ps of each other. The routed figure is therefore the measure of margin. Four units were routed after these changes, with the results in the following table. All have no DRC error and positive slack at both corners. The proofs of the lane and the filter were stopped after the slack report, and that of the blend ended without an answer after 18 minutes, noting that the registers without reset start free. The proof of the ray generator finds its routed netlist unequal to the RTL at ``raygen_lane_tag[16]`` five clocks after reset, and it finds the same at the revision before these changes, so the cause lies outside them and has not been found. The slice setup has not been routed.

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
     - 200 (252 before)
     - 49
     - ``make pnr PNR_UNIT=slv_filter``
   * - ``slv_raygen``
     - -87
     - 332
     - 55
     - ``make pnr PNR_UNIT=slv_raygen``
   * - ``slv_blend``
     - -98
     - 282
     - 46
     - ``make pnr PNR_UNIT=slv_blend``

6. Layout of One Unit
=====================

``make pnr`` synthesizes one unit (``PNR_UNIT``, by default ``slv_axi_read``) and takes it through placement, clock tree and routing in the open flow, from ``syn/config.mk`` and ``syn/slv_unit.sdc``. The routed unit is timed at both corners by ``syn/pnr_report.tcl`` and proved equal to its RTL from a reset held for two clocks. The target fails on a routing DRC, on negative setup or hold slack at either corner, or on a proof that does not pass.

The floorplan is sized for 45% utilization, and the flow runs at the slow corner (WC) with both corners timed (WC and BC). The routed units are listed in the following table, where ``slv_axi_read`` is the default of ``make pnr`` and the others were run with ``PNR_UNIT``. The lane has 12,183 ports, which do not fit round a core at 45%, so it was laid out at 25% (``CORE_UTILIZATION=25``). All three routed with no DRC error.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after layout
     - Area (um2)
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
   * - ``slv_axi_read``
     - 2,735
     - 341
     - 669
     - 37
     - 901
     - 24
   * - ``slv_filter``
     - 28,731
     - 3,595
     - 252
     - 56
     - 1,313
     - 19
   * - ``slv_lane``
     - 225,917
     - 30,861
     - 41
     - 31
     - 958
     - 10

The routed netlist of ``slv_axi_read`` is proved equal to its RTL. The proof of ``slv_filter`` ends without an answer after 20 minutes, because the flow does not yet keep the stages of synthesis that guide the proof through the filter's products.
