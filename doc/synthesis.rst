==============================
Silvester-LCE Synthesis Timing
==============================

1. Flow
=======

The block is synthesized flat at the default build (MAX_LAYERS 16, LANES_PER_EYE 4, CACHE_KIB 32, MAX_WIDTH 1920) against the ASAP7 slow-corner libraries, with the constraints of ``syn/slv_top.sdc``. Every unit is also synthesized alone at its own default parameters with ``syn/slv_unit.sdc``, so that a failing unit is found without the whole block.

The block holds about 3.2 million cells and over 350 macros, and it is laid out unit by unit. A unit takes minutes to lay out, a failing unit is found alone, and a unit that the block repeats (two eyes, four lanes and four filters in each eye) is laid out once. Each unit is taken with its register file macros through floorplan, placement, clock tree, routing and fill in the open flow on the ASAP7 platform, from ``syn/config.mk`` and ``syn/slv_unit.sdc``, and its routed netlist is then proved equal to its RTL. The joined floorplan of the block is not built.

The targets are listed in the following table. All of them run outside CI, and the tool behind each step is named in ``tools/README.rst``.

.. list-table::
   :header-rows: 1

   * - Target
     - Step
   * - ``make synth``
     - Synthesis of the block and of every unit, with ``build/synth/summary.txt``
   * - ``make synth-top``, ``make synth-<unit>``
     - Synthesis of the block or of one unit
   * - ``make layout-<unit>``
     - Synthesis with the inner stages kept for the proof, layout, timing at both corners and the checks of the routed unit
   * - ``make equiv-<unit>``
     - Equivalence of the routed netlist in ``build/pnr/<unit>`` to the RTL (section 5)
   * - ``make equiv-rtl-<unit>``
     - The synthesis proof of section 5 alone, on a netlist synthesized for it in ``build/equiv/``
   * - ``make pnr-<unit>``
     - ``layout-<unit>`` then ``equiv-<unit>``
   * - ``make pnr``
     - ``pnr-<unit>`` for every unit, then ``build/pnr/summary.txt``

A synthesis run fails when synthesis stops with an error, when a line of the constraints is not executed, or when a report is missing. Its folder holds the netlist, the cell count and area (``results.txt``, ``cells.txt``, ``area.txt``), the worst slack of each clock (``clocks.txt``), and the worst slack and path of every unit instance (``units.txt``, ``unit_paths.txt``). A layout fails on a router DRC violation, an unrouted net, negative setup or hold slack at either corner, or a figure that cannot be read. After routing, ``syn/pnr_report.tcl`` times the unit at the slow (WC) and fast (BC) corners with the extracted parasitics and counts the signal nets that have two or more pins and no wire.

Synthesis reports three slacks. The estimated slack comes from a rough placement whose wire and clock tree figures are fitted to the router, and it is the figure that synthesis sizes the cells for, so it is small by design in a unit that meets the clock. The wire slack times ideal clocks with wires whose length follows the area of the whole design, which is pessimistic inside a large design. The pin slack leaves wires out and is optimistic. The routed slack lies between the last two and is the measure of margin.

2. Libraries and Macros
=======================

The libraries are those of the open flow's ASAP7 platform, as listed in the following table. The cells that the platform bars for layout (``*x1p*_ASAP7*``, ``*xp*_ASAP7*``, ``SDF*`` and ``ICG*``) are barred in synthesis too.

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

RAMs above 4,096 bits are built from the 1R1W register file macros, because synthesis, like the open flow, builds arrays from flip-flops only up to that size. The define ``SLV_SYNTH_MACROS`` selects the tiled body of ``rtl/lib/slv_ram_macro_1r1w.sv`` inside the RAM wrapper, and simulation keeps the behavioural array. For each RAM the macro kind with the least total area is chosen. Rows of macros are selected by the upper address bits, and the read row is registered with the read so that the output holds while ``rd_en`` is low. Addresses past the depth read as zero and are never written, and every macro is written with its mask all ones. The macro models in ``syn/models/`` are written from the Liberty pins, and ``tb_slv_ram_macro`` checks the tiled RAM against a word model.

The RAMs that map to macros at the default build are listed in the following table.

=====================  ============  =========  ===========================
RAM                    Words x bits  Instances  Macros each
=====================  ============  =========  ===========================
Setup register files   512 x 32      3          4 x ``fakeregfile_128x64``
Transform table        32 x 384      10         9 x ``fakeregfile_32x46``
Binner cell lists      128 x 57      2          1 x ``fakeregfile_128x64``
Binner layer records   16 x 466      2          11 x ``fakeregfile_32x46``
Texel cache banks      128 x 128     32         2 x ``fakeregfile_128x64``
Texel fetch skid FIFO  256 x 422     2          14 x ``fakeregfile_128x64``
Latency FIFO           512 x 342     2          24 x ``fakeregfile_128x64``
Pixel buffer           5,760 x 30    2          45 x ``fakeregfile_128x64``
=====================  ============  =========  ===========================

3. Constraints
==============

The block has two clocks, ``clk`` at 2,350 ps and ``pclk`` at 10,000 ps. Setup uncertainty is 50 ps and hold uncertainty 20 ps. Every port but the clocks has a maximum and a minimum input or output delay. On the block's ports they are 30% and 5% of the period, and the comments of ``syn/slv_top.sdc`` state what the minimum delays ask of the SoC.

The clocks have no phase relation, and they meet only in the synchronizer wrappers and the four-phase handshakes. Handshake data is sampled about two core cycles after its request reaches a synchronizer, so every path between ``clk`` and ``pclk``, in either direction, has a maximum delay of one core period (2,350 ps) that leaves out the clock tree latency (``set_max_delay -ignore_clock_latency``). Hold is not checked between the clocks. Each reset is released synchronously to its own clock and reaches the other clock's registers only through a synchronizer, so its paths to them are false.

A unit built alone has the clocks, the crossing bound and the uncertainties of the block. A path from a register of one unit to a register of its neighbour is split at the border between them: the sender's path from its register to the port may take the border's share of the period, and the receiver's path from the port to its register the rest. The sender's output delay is therefore one minus the share, and the receiver's input delay is the share, so the two budgets of a border always add up to one period. Units register their outputs, so the default share is 25%, which leaves the receiver the 75% that the units were laid out with before. The block's own ports keep the external delays of ``syn/slv_top.sdc`` in the units that carry them, 30% of the period for setup and 5% for hold. Hold at a border between units is split at the sender's clock-to-output delay. The sender's output minimum delay is -25 ps, so layout keeps every output stable until 25 ps after the clock edge at the unit's reference pin, and the receiver's input minimum delay is +25 ps, so it counts on exactly that. The two sides therefore compose whichever units meet at the border. The figure is a little under the fastest clock-to-output of the flops that the units use, 32 ps for ``DFFHQNx1`` at BC, so a registered output meets it with few or no hold buffers. Outputs drive 1 fF, and in a unit with both clocks the ports to and from the register file and the APB reset belong to ``pclk``.

A path that runs from an input port straight to an output port of a unit crosses two borders in one period, so the unit is left the share of its output's border minus the share of its input's border. The borders after such paths, and those whose sender has logic after its registers, have their own shares, as listed in the following table. A port pattern names the port in the sending and in the receiving unit. The shares were chosen from the port paths of the synthesized units, with each one's worst path into or out of the port.

.. list-table::
   :header-rows: 1

   * - Sender port
     - Receiver port
     - Share
     - Reason
   * - ``fetch_out_head_*``
     - ``fetch_out_head_*``
     - 34%
     - Latency FIFO head state after the texel fetch's registers
   * - ``out_fetch_ready``
     - ``out_fetch_ready``
     - 60%
     - The stream output's head tag to ready path (26%), and the texel fetch's pop (40%)
   * - ``fetch_raygen_credit``
     - ``fetch_raygen_credit``
     - 30%
     - Credit count after the texel fetch's registers
   * - ``grid_raygen_corner``, ``grid_binner_corner``
     - same
     - 40%
     - Grid ring read mux
   * - ``binner_grid_*``
     - ``binner_grid_*``
     - 40%
     - Grid read decision of the binner
   * - ``raygen_grid_*``, ``raygen_binner_*``
     - same
     - 45%
     - The ray generator's bank to read path (20%)
   * - ``out_raygen_slot``
     - ``out_raygen_slot``
     - 45%
     - The stream output's frame parity to slot path (20%)
   * - ``lane_table_*``, ``binner_table_*``
     - ``unit_table_*``
     - 45%
     - The lane's ray generator to table path (20%)
   * - ``frame_cdc_take_req``
     - ``frame_cdc_take_req``
     - 40%
     - Frame control's take done to take request path (15%)
   * - ``cdc_regs_count_ack``
     - ``cdc_regs_count_ack``
     - 45%
     - The crossing's count request to acknowledge path (20% of ``pclk``)
   * - ``regs_cdc_*``
     - ``regs_cdc_*``
     - 5%
     - Register file outputs that the crossing samples on ``clk``, within the crossing bound (500 ps)

In layout, the port delays are counted from the clock pin of one register of the unit on the port's clock (``-reference_pin``), not from the ideal edge, because the registers of a neighbouring unit are clocked through the same balanced tree. Timed from the ideal edge, every input would need hold buffers worth the whole tree, and every output would lose the tree latency from its setup budget. The reference pin is given only when ``syn/config.mk`` sets ``PORT_REFERENCE_PIN``, because synthesis times ideal clocks. On the routed frame control, ``check_setup`` reported no unconstrained endpoint and no input without a delay.

4. Layout Settings
==================

The flow settings are given in the following table.

============================  =========================================================
Setting                       Value
============================  =========================================================
Core utilization              45%, unless the next table says otherwise
Placement density             0.60
Core aspect ratio and margin  1, 2 um
Macro halo                    10 um
Register file LEFs            Copies with M4 obstructed over the whole macro
Corners                       WC for optimization, WC and BC for timing and hold repair
Hold slack margin             20 ps
Pin layers                    M4 and M5, unless the next table says otherwise
Port delay reference          Clock pin of one register of the unit (section 3)
============================  =========================================================

Every signal pin of a register file macro lies on M4 at one side edge, next to the ends of the macro's M4 supply straps. The platform's LEFs of these macros leave M4 open for 0.1 um inside both side edges, and the router put wires there, which left thousands of violations beside the macros. The layout therefore reads copies of the three LEFs whose M4 obstruction covers the whole macro, as the platform's RAM macros do. ``syn/syn.mk`` writes them into ``build/pnr/macros`` and fails if a LEF has no such obstruction.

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
     - Pins on M4 to M7 one track apart
     - 7,165 ports, every configuration field
   * - ``slv_cfg_cdc``
     - Utilization 25%, pins on M4 to M7 one track apart
     - 18,278 ports, and one short between a port wire and the next pin at 30%
   * - ``slv_stream_out``
     - Utilization 15%
     - 45 macros with their halos, and few cells
   * - ``slv_texel_fetch``
     - Utilization 30%
     - 70 macros with their halos
   * - ``slv_setup``
     - Utilization 20%, pins on M4 to M7 one track apart
     - 7,310 ports, and 12 macros with their halos
   * - ``slv_xform_table``
     - Utilization 30%
     - 45 macros with their halos, and a global route that overflowed at the die edge beside them at 45%

5. Equivalence
==============

``make equiv-<unit>`` proves the routed netlist of a unit equal to its RTL in a chain of two proofs, as listed in the following table. RAM macros are compared at their pins. Each proof has a wall-time budget (``EQUIV_BUDGET``, 1,800 s by default) and runs on ``PNR_CORES`` threads, and a proof that ends without an answer fails the target, as a difference does.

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

The synthesis proof is guided by the inner stages that synthesis writes with the netlist. It matches every power-up of the netlist with some power-up of the RTL, because synthesis may replace a datapath register without reset by the one constant that is ever loaded into it, which is one of the values that the register can power up with. The crossing (``slv_cfg_cdc``), which has both clocks, is proved with the check of pulses on clocks and crossings turned off, so its crossings are covered by the formal proofs and tests of the crossing. ``EQUIV_PARAMS`` proves a unit at reduced sizes, ``EQUIV_CUT`` keeps sub-modules as boxes that are then proved alone, and ``EQUIV_MEMORY`` bounds the memory of a proof.

The binner's synthesis proof as one design grows past 6.6 GB, so the binner is proved and laid out in parts. The top of the binner is proved with its five large modules kept as boxes, each box is proved alone at the parameters of its instance, and the pre-processing and the cylinder test are cut again at their floating-point units, which are proved once each. The cuts are listed in ``syn/syn.mk`` (``EQUIV_CUT_<module>``). ``make layout-slv_binner`` lays out the netlists of the twelve proved parts joined into one design, so that every cell of the layout lies inside a border that the proofs keep, and ``make equiv-slv_binner`` proves the parts again from the current RTL, checks that their joined netlist is the one that layout was given, byte for byte, and proves the routed netlist equal to it. A planted fault (one AND gate changed to an OR gate) was found by the layout proof of the frame control, by the proof of a floating-point part, and by the layout proof across the binner's flattened hierarchy on a small design.

6. Results
==========

6.1 Synthesis
-------------

The synthesis results at 2,350 ps are given in the following table. The first row is the whole block (``make synth-top``), and the other rows are the units built alone (``make synth-<unit>``). The wire and pin slacks are the worst over all endpoints of ``clk`` in the two timings of section 1.

===================  =========  ==========  ====================  ===============  ==============  ========
Design               Cells      Area (um2)  Estimated slack (ps)  Wire slack (ps)  Pin slack (ps)  Revision
===================  =========  ==========  ====================  ===============  ==============  ========
``slv_top``          3,135,173  581,581     27                    -319             206             43eb7ae
``slv_setup``        17,334     5,511       53                    -66              284             db41347
``slv_frame_ctrl``   3,420      557         140                   68               262             db41347
``slv_lane``         140,972    24,885      13                    -308             62              41829e6
``slv_texel_fetch``  195,210    47,792      13                    -61              456             41829e6
``slv_axi_read``     1,623      271         127                   377              287             db41347
``slv_binner``       506,170    83,658      3                     -402             150             c148309
``slv_raygen``       28,671     4,308       17                    -109             193             db41347
``slv_filter``       30,447     4,108       2                     -145             249             41829e6
``slv_blend``        18,429     2,708       2                     -98              242             db41347
``slv_stream_out``   3,331      12,856      36                    -179             236             db41347
``slv_regs``         46,611     8,178       4,312                 no ``clk``       4,549           db41347
``slv_cfg_cdc``      57,208     9,581       578                   508              788             db41347
``slv_grid_fetch``   105,962    16,114      278                   212              495             db41347
``slv_xform_table``  11,743     5,169       3                     -66              240             db41347
===================  =========  ==========  ====================  ===============  ==============  ========

The block holds 825,420 registers and 356 macros (244 ``fakeregfile_128x64`` and 112 ``fakeregfile_32x46``), and its synthesis took 598 s on four threads beside other runs, with every line of ``syn/slv_top.sdc`` run. Its worst wire slack is that of the binner's cylinder eye terms (``partial_hh_s1``), fed from a read of the transform table's register file macro, and its worst pin slack that of a lane's angle pipeline. Every design meets the clock by the layout estimate and has positive slack with pin loads alone. The negative wire slacks are listed in ``doc/known_issues.rst``.

6.2 Layout and Proofs
---------------------

The routed units are listed in the following table, each measured by ``make pnr-<unit>`` at the revision given, with ``PNR_CORES=2`` unless stated. Cells are the standard cells after layout without taps and fill, so they include the buffers, tie cells and clock tree that layout adds, and the area is that of the cells and macros. Slack is the worst over all paths at each corner, with the extracted parasitics. Every unit listed has every net routed and no router DRC violation, and its routed netlist was proved equal to its RTL by both proofs of section 5 at that revision. A unit passes when it has no negative slack at either corner.

===================  =======  ======  ==========  =============  ============  =============  ============  ========  ===========
Unit                 Cells    Macros  Area (um2)  Setup WC (ps)  Hold WC (ps)  Setup BC (ps)  Hold BC (ps)  Revision  Result
===================  =======  ======  ==========  =============  ============  =============  ============  ========  ===========
``slv_frame_ctrl``   5,017    0       719         169            45            236            20            f1cfd27   Pass
``slv_regs``         61,411   0       9,210       232            46            351            11            2d602a6   Pass
``slv_cfg_cdc``      83,999   0       11,733      296            44            423            17            84f2fb2   Pass
``slv_grid_fetch``   118,240  0       17,294      214            46            384            21            2d602a6   Pass
``slv_texel_fetch``  220,784  70      51,038      165            29            374            5             2d602a6   Pass
``slv_axi_read``     5,355    0       717         283            41            417            19            2d602a6   Pass
``slv_stream_out``   9,341    45      13,953      78             27            311            17            26e64b0   Pass
``slv_setup``        25,316   12      6,292       341            38            450            16            2d602a6   Pass
``slv_raygen``       32,576   0       4,688       111            29            273            15            2d602a6   Pass
``slv_lane``         205,967  0       30,316      165            31            324            6             2d602a6   Pass
``slv_filter``       33,034   0       4,377       253            50            442            19            2d602a6   Pass
``slv_blend``        20,729   0       2,946       269            43            443            18            2d602a6   Pass
``slv_xform_table``  19,688   45      6,806       17             61            236            19            2d602a6   Pass
``slv_binner``       896,009  12      113,275     154            12            282            12            2d602a6   Pass
===================  =======  ======  ==========  =============  ============  =============  ============  ========  ===========

Every unit was laid out with the port budgets and the border hold split of section 3, the binner, the filter, the ray generator, the transform table and the blend with ``PNR_CORES=3``. The binner's layout target took 18 minutes with the proofs of its parts, 876 s of it in layout, at a peak of 7.9 GB, and its equivalence target 3 minutes. The lane took 9 minutes in all, at a peak of 5.6 GB. The least setup slack of the ray generator is that of its path from ``binner_raygen_bank_listed`` straight to ``raygen_grid_read``, that of frame control is that of ``cdc_frame_take_done`` to ``frame_cdc_take_req``, and that of the stream output is that of ``fetch_out_head_tag`` to ``out_fetch_ready`` (78 ps), each within its share. That of the transform table is that of ``table_unit_entry``, which leaves the read row mux of its register file macros within the default share. In the routed crossing, the paths from ``pclk`` to ``clk`` have at least 1,662 ps of slack against the crossing bound and those from ``clk`` to ``pclk`` 2,154 ps, at the slow corner.

The binner's least hold slack at WC is that of the paths from ``table_binner_entry`` straight into the cylinder test's delay lines through one input buffer, such as ``table_binner_entry[612]`` to ``u_cylinder/u_eye_terms.u_middle_delay.g_stages.data_q[4]`` (12.1 ps). At BC it is that of a path inside the pre-processing (11.8 ps). The least hold slack at BC of the texel fetch (4.9 ps) is that of its output ``fetch_filter_tag``, which is held to the sender's figure of section 3, and that of the lane (6.4 ps) is that of a path inside its reciprocal pipeline.
