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
     - 3,167,711
     - 587,301
     - 10
     - -380
     - 3594
     - 119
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

The block's row was measured by ``make synth-top`` at revision d680087, whose RTL is that of 147ab0e, and the unit rows are those of earlier runs. The block holds 3,167,711 cells, of which 843,754 are registers, and 356 macros (244 ``fakeregfile_128x64`` and 112 ``fakeregfile_32x46``). Synthesis of the block took 18 minutes on four threads and 10.9 GB of memory, and by the rough count of synthesis the multiply-adds make up about a third of its gates. The previous run of the block had 2,582,195 cells, of which 686,424 were registers, +55 ps of estimated slack and -403 ps of wire slack. That growth of about 157,000 registers has not been traced to its units.

Every design meets the clock by the layout estimate, and every design has positive slack with pin loads alone. Before the timing changes described below, the block had 2,280,964 cells, 437,269 um2, +43 ps of estimated slack and -590 ps of wire slack, whose worst path was the normalizing stage of the lanes' multiply-adds. With wires from the die area, 27 unit instances of the block have negative slack. The worst of each kind are listed in the following table.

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
     - 4,208
     - 0
     - 631
     - 498
     - 35
     - 841
     - 20
     - 0
     - 67
   * - ``slv_regs``
     - 58,737
     - 0
     - 9,158
     - 4,629
     - 74
     - 4,790
     - 22
     - 0
     - 107
   * - ``slv_cfg_cdc``
     - 79,707
     - 0
     - 11,396
     - 886
     - 58
     - 1,423
     - 19
     - 0
     - 222
   * - ``slv_grid_fetch``
     - 140,273
     - 0
     - 19,086
     - 728
     - 64
     - 1,242
     - 21
     - 0
     - 543
   * - ``slv_texel_fetch``
     - 277,770
     - 70
     - 55,630
     - 135
     - 25
     - 956
     - 15
     - 0
     - 1,179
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
     - 9,145
     - 45
     - 13,893
     - 238
     - 65
     - 839
     - 20
     - 0
     - 242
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
     - 32,283
     - 0
     - 4,654
     - 300
     - 59
     - 944
     - 18
     - 0
     - 265
   * - ``slv_lane``
     - 216,761
     - 0
     - 31,217
     - 62
     - 25
     - 962
     - 8
     - 0
     - 658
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
     - 659,275
     - 12
     - 97,347
     - 221
     - 42
     - 1,002
     - 8
     - 0
     - 3,620

Every unit in the table met setup and hold at both corners with no router violation. The least setup margin at the slow corner is that of the lane (62 ps), and the least hold margin that of the lane and the binner at the fast corner (8 ps). The binner was laid out with ``PNR_CORES=4``. The binner, the transform table, and the AXI read, stream output, slice setup and ray generator, which were laid out again at revision e35d05c after the read master's eye priority, the overload recovery and the new setup program, are the units whose ports were timed from the clock at one of their registers (section 4). The register file, the crossing, the filter and the blend were laid out again at revision 147ab0e in the same way. The register file has only ``pclk``, and every one of its ports is timed from the clock pin of ``committed_global_q[0]``, a ``pclk`` register. In the crossing, the ``pclk`` ports are timed from the clock pin of ``g_event[0].u_event_sync.u_ack.state_q[0]``, a ``pclk`` register, and the ``clk`` ports from that of ``core_running_q``, a ``clk`` register. The constraints written by layout and the clock of each of these registers show this. The crossing's first layout at 30% utilization ended with one short on M6, where the wire of the input ``regs_cdc_committed[1161]`` ran over the pin of the output ``cdc_core_active[4035]`` at the right edge, and the extraction refused the layout. At 25% the router left no violation. The other units were laid out before that change, with port delays counted from the ideal edge, and have not been laid out again. Of these, only the texel fetch changed since its layout (its victim choice), so its figures are those of the previous victim rule. The transform table is a unit of its own since it holds the multiply-add that forms the binner's layer origin, and was laid out at revision 480647d with ``PNR_CORES=1``. The lane was laid out again after the pipelining of the multiply-add, filter and blend, and the table holds those figures. The other units are unchanged since their layout. The register file's setup slack is large because its ports are timed to ``pclk``, whose period is 10,000 ps.

The binner is laid out whole. It synthesizes to 512,858 cells, of which 139,749 are registers, in 518 s of wall time, and its layout took 60 minutes on four threads, with a peak of 5.3 GB in detailed routing. Its figures are given in the following table, from the RTL of revision 54fbb8c, the revision that took the binner's delay lines from the library module.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Utilization after routing
     - 51.6% (45% at floorplan)
   * - Clock tree
     - 6,506 buffers, 9 levels, latency 478 to 487 ps, skew 10 ps
   * - Hold buffers
     - 112,137 after the clock tree and 4,806 after global routing
   * - Total negative slack, setup and hold, WC and BC
     - 0 ps
   * - Detailed routing
     - 0 violations after 12 iterations (48,398 after the first)

After the clock tree, hold repair found 66,385 endpoints short of its 20 ps margin, the worst at -38 ps, among them the register file inputs and the delay lines beside the clip's multiply-adds. The paths of the other endpoints were not broken down. An earlier run of the same netlist, with the ports timed from the ideal edge, had -392 ps of hold slack before repair, which is about the tree latency less the 117.5 ps input hold budget, and its hold repair stopped at the flow's buffer limit with -108 ps left. That run was stopped in global routing, and the layout steps of ``make layout-slv_binner`` were run again on the netlist that its synthesis had written, from the same RTL.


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

The synthesis proof was run from the RTL at the default parameters for the units in the following table (``make equiv-rtl-<unit>``, budget 900 s and 1,200 s for the lane, two threads, on a machine shared with other jobs). The slice setup, stream output and crossing were proved in the routed chain further below, and the binner was not proved. The RTL is that of revision 7fadb83, and for the ray generator that of revision e807efd, which adds the reset of section 8.2. The time is that of the proof, without synthesis. The netlists of the blend, filter and lane were compared with the ones given to their layouts and are the same file.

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

The routed chain of section 8.1 was run again for the units in the following table (``make equiv-<unit>``, two threads). The lane, filter, blend, slice setup, stream output and crossing were proved on the layouts of section 7. The ray generator was laid out again at revision e807efd, and the grid fetch, frame control, AXI read and register file at revision 7fadb83 (``make pnr-<unit>`` with ``PNR_CORES=2``, layout times of 594 s, 1,971 s, 177 s, 144 s and 367 s). The time is that of both proofs.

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
   * - ``slv_binner``
     - Stopped
     - Equivalent
     - 1,500
     - 34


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

Every unit but the texel fetch and the binner is thereby proved from its RTL to its routed netlist at the revisions named. The texel fetch's netlist of synthesis is proved equal to its RTL, but its layout was not run again, so it is not shown that its routed netlist is the one proved. To check that the claim of section 8.1 still finds a fault, one gate of the frame control's netlist of synthesis was changed from AND to OR and proved against the RTL with ``tools/pnr_equiv.sh``, which reported the difference. The binner's layout proof took 34 s (``EQUIV_STEPS=layout``). Its synthesis proof was stopped after about 150 s, when it held 6.6 GB and the shared machine had little memory left, so the time in the table is that of the layout proof alone.
