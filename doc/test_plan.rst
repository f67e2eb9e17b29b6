=====================================
Silvester-LCE Top-Level Test Plan
=====================================

1. Testbench
============

The top-level testbench places ``slv_top`` among models of everything that the block meets in a headset: an APB requester, a head pose source, a display timing generator, two display pipe sinks and a DRAM behind an AXI4 slave. Every expected value comes from one transaction-level reference model written in double-precision reals from the interface specification. The testbench never reads an RTL signal to decide what is correct. It probes the lane outputs for their level and texel position, and it compares them with the model.

The parts of the testbench are listed in the following table. All of them sit in ``dv/tb``.

.. list-table::
   :header-rows: 1

   * - File
     - Part
     - Function
   * - slv_tb_pkg.sv
     - Reference model
     - FP32 conversion, transforms, grid rays, binning, intersection, level selection, texel positions, sampling, blend and dither, sparse memory with the texture and grid layouts
   * - slv_tb_sb_pkg.sv
     - Scoreboard
     - Register images, take points, frame modes, slice boundaries, pose window and latch, expected counters, pixel and sample comparison, figures and cover counts
   * - slv_tb_apb.sv
     - APB requester
     - Read, write, expected-error and timed-read tasks on ``pclk``, and with ``+vary_read_wdata`` a new PWDATA in every wait state of a read
   * - slv_tb_pose.sv
     - Pose source
     - Random per-slice head poses offered inside each window, late on request
   * - slv_tb_display.sv
     - Display timing
     - Programmable slots per line, active width, lines per frame and active height, slots at 351/425 of the core clock or at a ratio that a test sets, line-start strobe with index
   * - slv_tb_stream.sv
     - Display pipe sink
     - TREADY in active slots only, slot timing, markers, raster order, underflow runs
   * - slv_tb_axi_mem.sv
     - Memory
     - Random latency per read, AR and R backpressure, a window without R data or without ARREADY, per-ID order, interleaving across IDs, error responses, stray beats, burst checks
   * - slv_tb_lane_probe.sv
     - Lane probe
     - Level and texel position of every lane sample
   * - tests/tb_geom_image_check.sv
     - Image check
     - Layer, level, texel and line of every lane sample inside the layer's own mip chain, samples counted per layer, used by the geometry tests
   * - slv_tb_env.sv
     - Harness
     - Clocks, resets, the block, the models, scene helpers, counter checks, verdict

The core clock runs 3.4 times faster than the APB clock, unless a test gives another half period of ``pclk`` with ``+pclk_half``. That half period may have a fraction, and each edge then falls on the nearest time unit. Only cycle counts matter, so the time unit is left at the default. The display of most tests is 256 x 256 with 288 slots per line, which gives about 349 core cycles per line, and 276 lines per frame. LEAD_LINES is 11, LEAD_CYCLES is 600 and POSE_WINDOW is 500, so the pose-to-pixel bound is about 3,740 cycles and the blanking meets the specification's minimum with 274 lines. The display starts 40 lines before the end of a frame, so the first produced frame follows about 14,000 cycles after the engine is enabled, and a test stops the engine in the middle of its last produced frame.

The eyes of the tests are those of a 64 mm head, with EYE_POSITION_LEFT at x = -0.032 m and EYE_POSITION_RIGHT at x = 0.032 m. Each eye is also canted outward by 0.01 rad about y. The cant is folded into the lens grids that the harness generates, so every grid ray is turned by the eye's rotation before its tangent pair is stored.

The line-start strobe and the TREADY of the line's first slot come in the same cycle. The plusarg ``+slot_delay=N`` moves every slot N cycles after its strobe, for a display whose pipe starts later.

Tests drive and sample every task-driven signal on the falling clock edge, one time unit after the edge. This gives the same order of events in the simulator and in Verilator, which resumes waiting tasks after the block's own clock edge.

2. Reference Model
==================

The model computes every output pixel of a produced frame and, for each kept layer, the lane sample of every pixel. It works a row pair at a time, when the stream monitor reaches the row pair or a probe sample asks for it, from the active configuration of the frame and the slice pose that the scoreboard latched at the slice boundary. Its steps follow the specification's sections in the following order.

.. list-table::
   :header-rows: 1

   * - Step
     - Section
     - Model
   * - Frame and slice timing
     - 8.1 to 8.4
     - Take points from the display lines, slice boundaries, frames produced after an immediate take
   * - Pose window and late rule
     - 8.3
     - Newest handshake before the boundary of a produced frame, previous pose held otherwise, identity after a core reset
   * - Layer transforms
     - 9.1
     - M = S A\ :sup:`-1` H E in doubles from the FP32 register values, E the translation by the eye position
   * - Rays
     - 6.2
     - Bilinear interpolation of the grid words read back from the memory model
   * - Binning
     - 10
     - Listing from pixel-centre hits and from the separation of the quad's clipped polygon, the cylinder's clipped box bound and, for an eye inside the radius, its angle and height range, then opaque culling, four kept layers per cell, range of drops
   * - Intersection
     - 9.2, 9.3
     - Plane solve for quads, nearest inside root for cylinders
   * - Level selection
     - 9.4
     - Derivatives per surface across the 2 x 2 quad, ceiling of the LOD, clamp
   * - Texel position
     - 9.5
     - Fixed point with 10 fraction bits, clamp to the level's edge
   * - Sampling and filter
     - 6.1, 11.1, 11.2
     - Texels read through the tiled layout, decoded, premultiplied, weighted, rounded to 16 bits
   * - Blend and dither
     - 11.3
     - Over operator from the back, ordered dither, clamp at 1023

Where the specification lets a result vary, the model gives every allowed result and the check takes the closest one. Each layer of a pixel has its own set of accepted values: its sample at each level that the LOD allows, and no contribution where the hit may count as missed or the binner may drop the layer. The pixel check accepts the blend of every combination of these values, one per layer, over the layers whose set holds more than one value, at most four per pixel and 81 combinations. The cases are given in the following table.

.. list-table::
   :header-rows: 1

   * - Case
     - Rule
   * - LOD within 1/8 of an integer
     - Either neighbouring level is accepted for that layer and pixel, independently for each such layer of the pixel
   * - Hit within 1/128 texel of a layer edge
     - The layer may count as hit or missed for that pixel. Where its LOD is also within 1/8 of an integer, the hit at either level and the miss are all accepted.
   * - Layer separation from a cell between zero and 2 m
     - The listing may go either way, so the expected drops are a range
   * - Pixel centres of a cell that hit a layer only between the eye and the near plane
     - The listing may go either way, and the layer is accepted with and without its contribution in every pixel of the cell. Where the eye lies close enough to a layer's surface for such a hit, the model tests every pixel centre of the cell, and a single hit at z <= -2^-10 makes the listing certain. An opaque quad that a corner of the cell's grown box meets nearer than the near plane may cull or not, because the binner culls with the clipped projection alone.
   * - More than four layers listed in a cell, with a layer of that band among the four highest
     - Each lower layer that the binner may then keep, because fewer than four certain listings lie above it, is accepted with and without its contribution, and its lane samples are checked. Together with the level cases, at most four layers of a pixel vary.
   * - Eye within 2^-20 r^2 of a cylinder's inside threshold
     - Only the box test's separation decides that the cylinder must not be listed
   * - A corner ray of a cell that is edge-on to the range test's tangent plane, within a relative tolerance of 10^-6
     - The range test's separation is zero, because rounding may find that corner edge-on
   * - Grid rows whose read failed
     - Rays are unknown, so tests that fail grid reads pause the pixel and sample checks for that frame
   * - Opaque cover within 2% of the rectangle's edge at a corner of the cell's box grown by the margin
     - Culling may go either way, so the lowest expected drop count is zero. The box corners are tested rather than the cell's own corners, because the box of a skewed cell reaches past them.
   * - Slot after an underflow
     - The background or the produced pixel is accepted until the first produced pixel arrives

The unit test ``model_alternatives`` (``dv/unit/model/tb_model_alternatives.sv``) checks these sets on the model's own functions. A one-texel layer with thirteen levels of different colours is hit 0.0015 texel inside its edge at an LOD of 3.0018, and the pixel check must accept level 4, level 3 and the miss, and reject level 5 and a grey. The test also covers a hit just outside the edge, each tolerance alone, a translucent layer in front that varies on its own (nine accepted pixels), and a layer that the binner may drop. Its expected pixels come from the blend and dither rules of the specification. The unit test ``model_near_plane`` (``dv/unit/model/tb_model_near_plane.sv``) checks the listing rule at the near plane on an undistorted grid of 90 degrees. A floor 0.4 mm below the eye must be listed for certain in the cell rows whose pixel centres meet it at least 2^-10 in front of the eye and only optionally in the rows below them, where every pixel centre meets it nearer, and a cylinder wall 0.4 mm ahead of the eye is optional in every cell. A pixel of an optional row must also accept the background, and the floor made opaque must not be taken as a certain cull there.

3. Checks in Every Test
=======================

The checks in the following table run in every top-level test. A check that fails prints an ERROR line with the pixel, sample or transfer, and the test ends with FAIL.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Pixel value
     - Every channel within 3 LSB of the model, and at least 99.9% of pixels within 1 LSB
   * - Texel position
     - Within 1/64 texel of the model at the level that the lane chose
   * - Level
     - Equal to the model's, or its neighbour where the LOD is within 1/8 of an integer
   * - Stream markers
     - TUSER on pixel (0, 0) only, TLAST on the last column only, TDATA[31:30] zero
   * - Slot lock
     - One transfer per slot in raster order, every slot of a row served before the next line starts, at most four slots waiting
   * - Underflow
     - TVALID high with the background in the cycle after an underflow cycle, UNDERFLOW counters within the observed range
   * - Frames not produced
     - Every slot carries the background
   * - Pose window
     - While the engine runs, ``pose_ready`` is high in one run of cycles that ends at b - 1 before each boundary b. The run starts exactly at b - POSE_WINDOW where POSE_WINDOW is at most LEAD_CYCLES, and within two cycles of it otherwise. From the previous boundary up to a boundary of a frame that is not produced, and after the last boundary of a test that ends with the engine stopped, ``pose_ready`` stays low. A pose handed over there is reported and does not become a slice pose
   * - AXI read address
     - ARLEN 3, ARSIZE 5, ARBURST 1, ARCACHE 0b0011, other attributes zero, line-aligned address, used IDs only, request held until accepted, at most 128 outstanding
   * - Core reset
     - ``pose_ready``, ARVALID and RREADY low from the second cycle of a core reset, RREADY high from the second cycle after it
   * - Counters
     - FRAMES, LATE_POSES, LATE_SLICES, DROPS, UNDERFLOW, AXI_ERRORS, TIMING_ERRORS and PROTOCOL_ERRORS against the scoreboard after the engine has stopped
   * - Watchdog
     - Each test ends within its own cycle budget

4. Tests
========

The tests are registered in ``dv/tests.list``, which CI runs with ``make test``, or in ``dv/tests_long.list``, which a release runs as well with ``make test-long``. Which top-level tests run in CI is given at the end of this section. They are listed in the following table with the requirement or review row that each covers. Review rows refer to the design review table.

.. list-table::
   :header-rows: 1

   * - Test
     - Configuration
     - What it checks
     - Covers
   * - top_quad_world
     - One tilted world-locked RGBA8 quad, random per-slice poses, one frame
     - The whole pixel path through the real top level
     - First quad end to end
   * - top_quad_world_min_blank
     - As above with 274 lines per frame
     - Slice 0 setup at the minimum blanking, no timing error
     - R9
   * - top_quad_head
     - One head-locked quad under head turns of 10 degrees
     - Head-locked transforms ignore the slice pose
     - Head locking
   * - top_formats
     - Six panels: RGBA8, sRGB and RGB10A2, each opaque or with texture alpha, premultiplied or straight
     - Texel decode, sRGB, alpha modes
     - Formats and alpha modes
   * - top_blend4
     - Four overlapping quads with priority against depth order
     - Back-to-front order by index, over operator, dither
     - Blending
   * - top_uc1_world_panels
     - Four random tilted quads with random formats, alpha modes and LOD bias, random poses up to 4 degrees and 3 cm, two frames, seeds 1 and 2
     - The accuracy targets, with the measured figures printed. At seed 1 (``make test-top_uc1_world_panels``) every pixel is within 1 LSB and the largest texel error is 0.00098 texel, with no level mismatch.
     - Use case 1
   * - top_uc1_lanes2, top_uc1_lanes3, top_uc1_cache64, top_uc1_smallest
     - Use case 1 at two and three lanes, at 64 KiB, and at 4 layers, 2 lanes, 8 KiB and 256 pixels
     - Parameters across their range
     - Parameter ranges, R4
   * - top_uc1_layers8, top_uc4_full_load_cache16
     - Use case 1 at 8 layers, and the full-load scene at 16 KiB
     - Parameters across their range at the top level
     - Parameter ranges
   * - top_uc2_pose_latency
     - One layer for a frame, then MAX_LAYERS layers
     - Pose handshake to first pixel of its slice at most 5,000 cycles, boundary to pixel the same with 1 and 16 layers, no underflow
     - Use case 2, R2
   * - top_uc4_full_load
     - Sixteen layers in four stacks of four, no cell with five, latency 100 to 425, ARREADY withheld 20% and R idle 10% of cycles
     - Zero underflow cycles, bytes per pixel and bus occupancy reported
     - Use case 4, R1, R3, R17
   * - top_uc4_dense_load
     - Four layers over every pixel of both eyes at 0.87 level-0 texels per pixel (LOD -0.21, level 0) through a rectilinear lens, rolled 0, 15, 30 and 45 degrees, RGBA8 and RGB10A2, the other layers behind the head, latency 100 to 425, ARREADY withheld 20% and R idle 10% of cycles
     - Zero underflow cycles at the worst texel density, bytes per pixel, bus occupancy over the frame and the busiest 32 lines, most outstanding reads
     - Use case 4, R1
   * - top_uc4_dense_lead4500
     - The scene of top_uc4_dense_load at 0.73 level-0 texels per pixel (290 texels a side), V_TOTAL 280, LEAD_LINES 14, LEAD_CYCLES 382 and POSE_WINDOW 400, so the lead is 4,500 cycles at lines of 348.7 cycles
     - Zero underflow cycles on row 0, whose row pair misses the caches on all its lines, and on every other row, every pixel against the model
     - Lead of a frame's first row pair, section 8.4
   * - top_uc4_dense_w32_lead2000, _w64_lead2250, _w96_lead2500, _w32_lines58, _w64_lines46, _w96_lines42 (long list)
     - The same scene on displays 32, 64 and 96 pixels wide and 128 lines high, with lines of 49.6, 88.4 and 121.1 cycles, at the shortest lead and at the most lead lines of section 8.4's table
     - Zero underflow cycles, no late slice, every pixel against the model
     - Lead on narrow displays, section 8.4
   * - top_uc4_fifth_layer
     - Five overlapping translucent panels
     - Lowest layer dropped where five are listed, drops counted, no hang
     - Use case 4, R6
   * - top_full_width
     - The scene of top_full_frame on rows 576 to 703 of the full-size frame, shown as a 1920 x 128 display with V_TOTAL 140, the same lead, pose window and memory
     - Zero underflow cycles, every pixel against the model, and in each eye a margin of at least 400 cycles from every slice's first row pair end to the slot of its first row's last pixel. The smallest margin of each eye is printed. For each slice and eye it prints the time from the boundary to the transforms, first cell, first ray, first pixel and whole first row pair, the margin from the row pair's end to the slot of its first row's last pixel, the eye's share of the read beats, the cycles its lanes waited for the address channel and the read master sat at 128 reads, and the cycles its fetch waited for credits, the tag stage, a full latency FIFO, fills and the stream
     - Full-size frame, use case 2 at full width, V3
   * - top_full_width_row800
     - As top_full_width on rows 800 to 927 (FIRST_ROW 800), where the right eye of the full-size frame first underflows
     - As top_full_width
     - Full-size frame, use case 2 at full width
   * - top_lod_clamp
     - A panel at about seven pixels per texel, and a far panel with three levels
     - Level clamped at both ends, a line pinned by many quads
     - LOD clamp corner, R7
   * - top_grid_change
     - New grid bases and a narrower lens committed mid-frame
     - The next frame uses the new grids from row 0
     - R8
   * - top_underflow
     - Read data withheld for 3,000 cycles mid-frame
     - Every later pixel in its own slot, underflow counted, the next frame exact
     - R10
   * - top_late_pose
     - Three windows answered just after they close, window opening before its line start
     - Previous pose held, LATE_POSES and LATE_POSE, a late pose waits for the next window
     - Late pose corner, R2
   * - top_reset_core
     - Core reset mid-frame with a half-written pending layer, released where both streams are asked for a slot, with an APB write and reads and a pose offer in the first cycle after it
     - TVALID low during the reset, no pose taken in the first cycle, resumption at a later frame with the committed table
     - Reset corner, R11, R15
   * - top_reset_apb
     - APB reset mid-frame with the same accesses in the first cycle after it, then programmed again
     - The frame completes, later frames show the background, production resumes
     - R14, R15
   * - top_axi_errors
     - SLVERR and DECERR on 5% of texel reads for a frame, three stray beats
     - AXI_ERRORS and PROTOCOL_ERRORS counted, AXI_ERROR and PROTOCOL_ERROR raised, the next frame exact
     - R16
   * - top_grid_errors
     - SLVERR and DECERR on 30% of grid reads for a frame
     - AXI_ERRORS counts each failed read once, no hang, the next frame exact
     - R16
   * - top_cylinders
     - A wall of 6.2 radians turned so that its seam faces a viewer off its axis, and a drum seen from outside its radius
     - Cylinder intersection, seam wrap of the u derivative, level selection within 1/8 of a boundary
     - Use case 3
   * - top_vtotal_switch
     - V_TOTAL committed from 276 to 300 lines in one running frame and back in the next, the display following at each frame boundary
     - The new V_TOTAL applies from the next line 0, slice 0's boundary falls at the old one, every pixel in its slot
     - R12
   * - top_commit_held
     - A moved panel and a new background committed in the middle of a take
     - COMMIT held with PREADY low until the take ends, the frame of that take with the old copy, the next frame with the new one
     - Commit during a take
   * - top_take_discard
     - On a 256 x 128 display, APB resets at up to five takes, the block programmed again after each
     - No frame from a discarded copy, TAKE_DISCARDED raised and FRAME not, FRAMES not counted; a take that ends before the reset reaches it gives a whole frame
     - S5, R15
   * - top_take_discard_early
     - As above with an APB reset four core cycles after the take point, held to line 0, with accesses on every port in the first cycle after it
     - The copy discarded, TAKE_DISCARDED raised, the next frame background, production resumes
     - S5, R15
   * - top_enable_reset_apb, top_enable_reset_apb_late
     - At 4 layers, 2 lanes, 8 KiB and 256 pixels, ``pclk`` at 1.02 core clock periods and a 32 x 32 display of 119 lines with 58 slots per line at one slot per core cycle. For each delay from 1 to 8 pclk cycles (12 to 18 in top_enable_reset_apb_late, where most takes end before the reset) the core is reset, takes once in blanking, produces a frame and stops. ENABLE is then written with the configuration committed and its grids at non-zero bases, ``presetn`` is asserted for 2 pclk cycles from that many cycles after the write, and accesses follow in the first cycle after the release
     - No frame from the take (FRAMES unchanged, FRAME not raised), or a take of the copy that software committed before the reset with its frame against the model. No read outside the grids and textures that software gave. After a new commit and ENABLE written 0 and then 1, the next frame is produced against the model
     - S5, R15, APB reset after ENABLE
   * - top_enable_reset_take_point
     - As top_enable_reset_apb, but ``pclk`` at 3.4 core clock periods. Each case starts with a core reset at line H with ENABLE high, so the next frame is produced. In that frame ``presetn`` is asserted for 2 pclk cycles from 0, 5, 10 and so on to 40 core cycles after the strobe of line H. ENABLE is written again 3 pclk cycles after the release, and then the configuration with another background and a COMMIT
     - A take that completed before the reset gives its frame against the model and raises no TAKE_DISCARDED. Otherwise FRAMES is unchanged when read before slice 0's boundary and FRAME is not raised. The engine then stops at that boundary with ENABLE high and takes the new copy at once, so the next frame is skipped with the new background and the take at its line H counts in FRAMES. No read outside the grids and textures that software gave, so no frame from the reset copy. After a new commit and ENABLE written 0 and then 1 before that line H, the frame after it is produced against the model
     - S5, R15, ENABLE falling mid-frame
   * - top_enable_reset_take_point_stall
     - As top_enable_reset_take_point at delays of 0 to 50 core cycles in steps of 10, with AR held back for 3,000 cycles from line 95 before the frame, so that the frame is still being produced at line H and its take waits for the end of production or the next line
     - As top_enable_reset_take_point. A take decided at line H that has not begun when ENABLE is seen low is cancelled, so FRAMES is unchanged and TAKE_DISCARDED is not required
     - S5, R15, ENABLE falling mid-frame
   * - top_enable_after_reset
     - At the default build, a 32 x 32 display of 140 lines with 58 slots per line at one slot per core cycle, LEAD_LINES 40 and ``pclk`` at 3.4 core clock periods. Frames are produced with ENABLE high and poses offered. ``presetn`` is asserted for 3 pclk cycles from 13 core cycles after the strobe of line H, accesses follow in the first pclk cycle after the release, and 180 core cycles after the assertion software writes the configuration with another background, COMMIT and ENABLE
     - The take of line H is discarded, with FRAMES unchanged before slice 0's boundary. The engine stops at that boundary with ENABLE high and takes the new copy at once, so that frame is skipped with the new background and no pose window, and the take at its line H gives the frame after it. By that frame's line 0 FRAMES has risen by two and FRAME is raised. The frame is produced against the model, with its pose window open, the pose offered after the reset taken and grid rows read
     - S5, R15, first access after a reset, ENABLE after an APB reset
   * - top_enable_after_reset_stall
     - As top_enable_after_reset, with AR held back from line 102 before the frame to line 30, so that the frame is still in production at line H and its take waits
     - As top_enable_after_reset, except that the take of line H is cancelled when ENABLE is seen low, so TAKE_DISCARDED is not required
     - S5, R15, ENABLE after an APB reset
   * - top_reset_apb_enable_first, top_reset_apb_enable_first_fast
     - At 4 layers, 2 lanes, 8 KiB and 256 pixels, a display of the registers' reset size, V_TOTAL, lead and pose window (lines of 680 slots). The engine is stopped, ``presetn`` is asserted for 2 pclk cycles in blanking, and ENABLE is written in the first pclk cycle after the release, with ``pclk`` at 3.4 core clock periods (0.6 in top_reset_apb_enable_first_fast). The layers are committed during the first frame
     - Immediate take of the reset copy, its frame background 0 with no underflow, the next frame produced from the committed layers against the model, FRAMES 2
     - S5, first access after a reset
   * - top_enable_toggle
     - ENABLE low and high again before a take point, low just after a take point, high while the engine is stopped
     - No frame lost when ENABLE returns before the take point, the frame already taken produced in full, background uncounted while stopped, immediate take
     - R14
   * - top_lanes2_overload
     - Eight translucent panels across a band of rows over an opaque backdrop at LANES_PER_EYE 2, then the backdrop and one panel from the next frame
     - Background in the skipped slots, UNDERFLOW and LATE_SLICES as predicted, every slot in place, no slot filled in the next frame
     - R13, R4
   * - top_cylinders_beside_stack
     - Four translucent quads stacked over the upper left of the view and, at higher indices, a drum of 4 radians seen from 2.5 m low on the right and a wall of 2.2 radians around the viewer from about 15 degrees right of ahead to behind
     - Neither cylinder is listed in the stacked cells, no quad pixel changes, both drop counters exactly zero as the model predicts
     - Use case 3, use case 4, R6
   * - top_uc3_random_cylinders, top_uc3_random_cylinders_s2, top_uc3_random_cylinders_s3
     - Per seed, an opaque wall of just under 2 pi with its seam near straight ahead, a translucent wall of any angle with its seam anywhere, both around a viewer up to 0.55 radii off the axis, and two drums seen from outside with tilted axes, random formats and LOD bias, head turns up to 5 degrees and 4 cm per slice, seeds 1 to 3
     - Cylinder intersection on both surfaces, seam wrap, level of every lane sample, every sample inside its layer's image, seam crossings and far-side hits printed per layer
     - Use case 3, S6
   * - top_cylinder_rim
     - A head-locked wall of 3 radians, radius 2 m and height 0.8 m, with the eyes 0.7 m off its axis and 1.972 m above its rim
     - The wall is listed in cell (5, 6) of the left eye, where its corner rays pass 9 mm above the rim and eight pixel centres of the bottom row hit it
     - R6, listing of a cylinder seen from inside
   * - top_quad_edge_behind
     - Two head-locked quads in the vertical planes through the eye centres, a quad wholly behind the viewer facing it, an opaque floor and a translucent wall that both cross the eye plane
     - No sample of a quad by the eye that lies in its plane, none of the quad behind, pixels against the model where a quad is clipped at the near plane, every sample inside its layer's image
     - Quad corner cases, R6
   * - top_regs, top_regs_layers4
     - Register map at 16 and at 4 layers
     - Reset values (POSE_WINDOW 400, eye positions 0), implemented bits, byte strobes, PSLVERR on read-only and unmapped offsets, among them reads and writes of 0x060 to 0x06C and 0x080 to 0x08C, which leave the eye positions unchanged, W1C interrupt status, ``irq``, counter reads during a core reset, accesses in the first cycle after each reset
     - Registers, R15
   * - top_regs_read_wdata
     - Engine stopped, every counter read with a new PWDATA in each wait state (``+vary_read_wdata``)
     - Each read completes with zero and no assertion fires
     - Registers, APB4 reads
   * - top_mixed_random, top_mixed_random_lanes2, top_mixed_random_lanes3
     - A wall around the viewer, a drum in front, panels stacked three deep in each quadrant of the view and four deep in one, and an opaque quad nearest, 16 layers in all, so that most cells of a quadrant list four layers and some five or six. Formats in turn, texture alpha used or ignored, premultiplied or straight colour, a quarter of the layers head-locked and an eighth seen by one eye, LOD bias from -2 to +2 with at most 0.9 level-0 texels per pixel under a negative bias and 1.8 otherwise. Poses up to 4 degrees and 3 cm per slice, latency 100 to 425 cycles, ARREADY withheld in 20% and R idle in 10% of cycles, one frame. Seed 1 at the default build, seed 6 at LANES_PER_EYE 2 and seed 7 at LANES_PER_EYE 3
     - Every check of section 3 with lane samples of every format and alpha mode, some cell listing a fifth layer by the model's drop range, and at four lanes no underflow cycle and every slot compared. At two and three lanes, cells with more layers than lanes run at half rate and the streams underflow, so only the slots not filled are compared.
     - Use cases 1, 3 and 4 together
   * - top_reset_from_x
     - Both resets held from time zero with every flop unknown, then 2,000 cycles with the environment's models idle and the display model giving line strobes from line 250, also run on the netlist (``make gates``)
     - ``pose_ready``, ARVALID, RREADY, each stream's TVALID, TUSER and TLAST, PREADY, PSLVERR and ``irq`` known in and after reset
     - Reset from unknown state
   * - top_ctl_random, top_ctl_random_s2, top_ctl_random_s3
     - Seeds 1 and 2 at 4 layers, 2 lanes, 8 KiB and 256 pixels, and seed 3 at the default build (seeds 4 to 8 of the long list at the build of seeds 1 and 2), five frames of random register traffic with ARREADY withheld in 20% and R idle in 10% of cycles. Layer entries are rewritten whole or in one byte of CTRL, the background is written under random strobes, COMMIT is written plain, with bit 0 clear or with byte lane 0 disabled, ENABLE is toggled, the pose source skips windows or pauses, pending writes run from a take point on, and two new display sizes are taken at an immediate take in the last lines of blanking
     - Every pixel against the model, the pending copy read back against a register model after strobed writes at addresses with random low bits, PSLVERR on read-only and unmapped offsets and on layer entries past MAX_LAYERS with nothing changed, counters never falling, each IRQ_STATUS bit set when its counter moved after the bit was cleared, kept until cleared and set only after its counter moved, ``irq`` high while an enabled bit is set, STATUS in mid-frame, pending writes from the take point on completed within 4 pclk cycles, counters at the end. UNDERFLOW counts must match the slots that the streams filled, and fills are not themselves an error
     - Registers, commit, ENABLE, late pose, display size
   * - top_ctl_reset_core, top_ctl_reset_core_mid, top_ctl_reset_core_line41
     - At 4 layers, 2 lanes, 8 KiB and 256 pixels, core resets in random order at points chosen by ``+points``: during an R burst, in a pose handshake, in the access phase of a FRAMES read, in blanking after the take point, and while a take holds a COMMIT. ARREADY is withheld in 20% and R idle in 10% of cycles. Each reset is released where both display sinks ask for a slot, with an APB write and reads and a pose offer in that cycle. top_ctl_reset_core resets in blanking and in the take, so it releases with the strobe of line 0. top_ctl_reset_core_mid releases in the cycle of a line start from line 40 on, and top_ctl_reset_core_line41 at the first slot asked for from line 40 on, which at its seed is the first slot of line 41
     - ``pose_ready``, ARVALID, RREADY and TVALID low from the second cycle of the reset, the pending copy kept and readable, counter reads at once with zero and a read waiting at the reset completing with zero, the held COMMIT completed, STATUS.CORE_READY clear, the slot asked for in the first cycle after the release served within eight cycles, the frames after each release against the model
     - R11, R15, S4
   * - top_ctl_reset_apb
     - As top_ctl_reset_core with APB resets at the same points except the held COMMIT, each followed by programming the block again once the engine has stopped
     - PREADY high and the cut read not completed, registers at their reset values in the first cycle after the release, the frame in production and a frame already taken produced in full, background after them, production resumed
     - R14, R15
   * - top_ctl_enable_late, top_ctl_display_size
     - At 4 layers, 2 lanes, 8 KiB and 256 pixels, one panel, the engine stopped and ENABLE raised at line 268 of 276, after slice 0's boundary, so the next frame is skipped. top_ctl_display_size commits 192 x 160 and new grids first, and the display follows from its next line 0
     - The skipped frame shows the background, and the frame after it is produced with no underflow cycle and no slot filled
     - Immediate take, display size
   * - top_ctl_size_taller, top_ctl_size_taller_vtotal, top_ctl_size_shorter, top_ctl_size_wider
     - At the default build, a 64 x 32 display of 107 lines with 126 slots per line at one slot per core cycle, LEAD_LINES 16, LEAD_CYCLES 85 and POSE_WINDOW 1,262, two panels over an opaque back layer. A new size and new grids are committed at line 2 of a produced frame, and the display follows from its next line 0. top_ctl_size_taller commits 64 x 64, top_ctl_size_taller_vtotal 64 x 64 with V_TOTAL 139, top_ctl_size_shorter goes from 64 x 64 to 64 x 32 and top_ctl_size_wider from 64 x 32 to 96 x 32
     - The take at the running take point copies the new size, which applies from the next line 0. The two frames after it are produced with no underflow cycle and no slot filled, every pixel against the model
     - Take at a running take point, display size
   * - top_ctl_skip_pose_window, top_ctl_skip_pose_window_early
     - At 4 layers, 2 lanes, 8 KiB and 256 pixels, a 128 x 128 display with 160 slots per line, V_TOTAL 156 and LEAD_LINES 13, a wall over the whole view and a translucent panel. From reset the engine is stopped, the display size, grids and layers are committed, and ENABLE rises at line 148, after slice 0's boundary, which comes LEAD_CYCLES after the start of line 143, so the next frame is skipped. The pose source offers a new pose in every cycle, so a handshake follows in every cycle of an open window. One frame is produced, then the engine stops. top_ctl_skip_pose_window_early sets LEAD_CYCLES 100 and POSE_WINDOW 800, so that every window begins four line starts before its boundary
     - No handshake in the skipped frame or while the engine is stopped, every handshake inside a window of the produced frame, each slice's pose handed over in the last cycle of its own window, LATE_POSES zero, every pixel against the model
     - Pose window of a skipped frame, immediate take
   * - top_ctl_take_in_window, top_ctl_take_in_window_reset, top_ctl_take_near_window
     - As top_ctl_skip_pose_window, but ENABLE is cleared in the skipped frame, so the engine stops at the take point of the produced frame, and is written again in that frame's blanking. top_ctl_take_in_window sets LEAD_CYCLES 700 and POSE_WINDOW 3,100, a window longer than the take's work, and writes ENABLE once slice 0's window must have begun, about 13 lines before its boundary, so the take's work ends inside that window and the next frame is skipped. It first runs with POSE_WINDOW 500 and widens the window in the commit before the second take. top_ctl_take_in_window_reset makes the first take after reset the one inside the window, at LEAD_CYCLES 900, with the display started at line 128 so that the window's line is placed from a measured line. Handshake to first pixel stays within 5,000 cycles. top_ctl_take_near_window writes ENABLE 1,500 cycles earlier at the default window, so the window decides, and stops the engine in the first frame produced after it
     - As top_ctl_skip_pose_window. In top_ctl_take_in_window the take's work bound (T_TAKE after the take) comes before slice 0's boundary. In top_ctl_take_near_window a window that opens is placed as in every produced frame and followed by production
     - Immediate take inside or near slice 0's window
   * - top_ctl_mode_change_wider, top_ctl_mode_change_narrower
     - Lines of 118 core cycles at one slot per core cycle, V_TOTAL 132, LEAD_LINES 40, LEAD_CYCLES 85 and POSE_WINDOW 300, two panels over an opaque back layer. The engine runs 64 x 64 (96 x 64 in top_ctl_mode_change_narrower, at 8 layers, 3 lanes, 16 KiB and 256 pixels), and ENABLE is cleared at line 10, so the next frame is not produced. The display changes to 96 x 32 (32 x 32) at its next line 0, where the stream is still placed by the old copy. The new size and grids are committed, and ENABLE rises at line 34, in blanking of the new mode but in active lines of the old one
     - Every slot of the stopped frame carries the background, with TUSER and TLAST checked only where the display's size matches the active copy. The next frame is produced from slot (0, 0), which carries pixel (0, 0) with TUSER. No underflow is counted or raised, and every pixel is compared with the model
     - Display mode change while stopped, section 14
   * - top_ctl_take_before_mode, top_ctl_take_before_mode_layers4
     - Lines of 162 core cycles at one slot per core cycle, LEAD_LINES 29, LEAD_CYCLES 95 and POSE_WINDOW 30, a translucent panel over an opaque back layer (top_ctl_take_before_mode_layers4 at 4 layers, 2 lanes and 8 KiB). The engine runs 64 x 128 with V_TOTAL 178, ENABLE is cleared at line 10 and the next frame passes stopped. In line 2 of the frame after it, 64 x 32 with V_TOTAL 82 is committed and ENABLE written, so the take applies the new size at once, while the display keeps 64 x 128 until its next line 0. Slice 0's boundary then comes in line 53 of the old mode
     - Every slot of the old-mode frame carries the background uncounted, TUSER only at (0, 0) of that frame and TLAST on column 63 in its first 32 rows. The first slot of each line of the two frames not produced, and every slot in rows 32 to 127, gets its beat exactly one cycle after the display asked for it. The frame from the display's next line 0 is produced from slot (0, 0) with TUSER, every pixel against the model, no underflow counted
     - Immediate take before the display changes mode, section 14
   * - top_ctl_take_before_window, top_ctl_take_before_window_lead
     - At 4 layers, 2 lanes and 8 KiB, lines of 197 core cycles at one slot per core cycle, LEAD_CYCLES 61 and POSE_WINDOW 71, so every window begins 187 cycles after the line start before its boundary's line. The old copy is taken after its slice 0 boundary, its frame is skipped and ENABLE is cleared in it, so the engine stops with the old copy active. In top_ctl_take_before_window the old copy is 64 x 128 with V_TOTAL 170 and LEAD_LINES 24, the display changes to 64 x 32 with 74 lines, and 64 x 32 with V_TOTAL 74 is committed. ENABLE is written 20 cycles before the strobe of line 6, so the copy completes in line 6, before slice 1's window of the old copy in line 7. top_ctl_take_before_window_lead keeps a 64 x 32 display with 80 lines, moves LEAD_LINES from 44 to 25 and writes ENABLE before the strobe of line 34, before slice 0's window of the old copy in line 35
     - ``pose_ready`` high in exactly the cycles b - 71 to b - 1 of the new copy's slice 0 boundary b (line 50, or line 55, plus 61 cycles) and in no other cycle from the take on, the frame from the next line 0 produced with the pose latched in that window, every pixel against the model, LATE_POSES zero. The STATUS reads that saw TAKE_BUSY are printed against the strobe of the line after the take line
     - Immediate take just before a window of the old copy, sections 8.2 and 8.3
   * - top_ctl_take_near_boundary, top_ctl_take_late_lead24
     - At 8 layers, 3 lanes and 64 KiB, a 64 x 32 display with 100 slots per line at one slot per core cycle, LEAD_LINES 30 and V_TOTAL 63, so slice 0's boundary comes LEAD_CYCLES after the line that follows the take point. POSE_WINDOW is 11. One frame from an immediate take, then two from running takes, then ENABLE is cleared. At LEAD_CYCLES 36 the take's copy completes two cycles before the boundary, so the frame starts in the cycle before TIMING_ERROR. top_ctl_take_late_lead24 runs at LEAD_CYCLES 24
     - The run completes with no assertion fired, TIMING_ERRORS 2, FRAMES 3, no underflow cycle and every pixel within 1 LSB. LATE_SLICES may count the late slice 0 of each running take
     - Take's work past slice 0's boundary, section 8.2

The stream output's unit testbench has a restart mode, selected by the plusarg ``+restart=N``. Slots passed over by the display leave the stream behind, so the next line 0 restarts it, and the next frame's first N rows are produced too late for their slots. The testbench records when each pixel reaches the stream. A slot reached inside a run must carry its pixel if the pixel was there four cycles before the slot was reached, and the background if it came four cycles after or later. The restart tests are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Test
     - Configuration
     - What it checks
     - Covers
   * - stream_out_restart, stream_out_restart_delay
     - Restarts with a beat on offer and with none, row 0 late, slots at the line start and two cycles after it
     - The background given to slot (0, 0) begins a run, every slot of row 0 filled with no underflow cycle, one underflow per filled slot, a restart while stopped fills nothing
     - R10, S2
   * - stream_out_restart_rows2
     - Rows 0 and 1 late with and without a restart, and a restart with every pixel in time
     - Slot (0, 2) filled and rows 2 onwards shown, only slot (0, 0) filled when the pixels are in time
     - R10

The recovery tests run ``tb_top_recovery``, whose scene has three random panels per seed, as in use case 1, in front of an opaque backdrop that fills the view at about one level-0 texel per pixel. Every pixel therefore shows a layer, so a slot filled with the background is told apart from a produced pixel, and the scoreboard records these slots per frame, eye and row. In the blanking after each produced frame, each UNDERFLOW counter must equal the slots that its stream filled, and each UNDERFLOW event must be set exactly when its counter moved. Every other slot is compared with the model to the use case 1 tolerance.

A stall must fill slots in at least two row pairs (one for the short stalls), none above the line where it began, and must leave a later row pair of the same frame whole, unless it outlasts the first slot of the frame's last row pair. The frame after it must fill no slot. The skip rule of the specification (section 14) bounds how far ahead the flight measured before a stall can skip (5 W + 768 slots past the next slot), and once a row without a background slot has ended it allows only row pairs whose first slot has passed to be skipped. The stall tests check both from the stream. A row pair with no lane sample was skipped, and it was judged no later than the first lane sample of the next row pair begun, so the stream's next slot at that sample bounds the next slot at the judgement. Up to the first lane sample of a row pair begun after the stall ended, a skipped row pair's first slot must come less than 5 W + 768 slots (plus 4 slots for the placement of the line strobes) after that next slot. After the first row with no filled slot that follows a filled one has ended, a skipped row pair whose two previous row pairs began after that row ended must have had its first slot passed by that next slot. The test also prints the row from which the eye is in time again next to the row by which a ray generator that skips every row pair whose first slot has passed would be back. The overload test does not check the skip rule, because its eyes fall behind and recover many times in a frame, and the times of the judgements cannot be told from the stream. For each row pair begun after the stall, it prints the first lane sample's time from the row pair's first slot, and a first lane sample more than the 700-cycle pipeline allowance after that slot is an error, because such a row pair must have been skipped. It also names the row pairs that had no lane sample at all. Under overload, every overloaded frame must fill slots and still produce a whole row pair after its first filled one, and the test checks that the scene's demand, read in the frame after the load drops, exceeds what the withheld bus carries. The tests are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Test
     - Configuration
     - What it checks
     - Covers
   * - top_recovery_stall_data
     - R data withheld for 4,200 cycles from the start of line 110
     - At least two row pairs filled, a whole row pair after them in the same frame, counters and events per frame, the next frame clean
     - R10
   * - top_recovery_stall_address
     - ARREADY low for 4,200 cycles from the start of line 110
     - As above, with every read request held until accepted
     - R10
   * - top_recovery_end_before_pair, top_recovery_end_after_pair
     - The same scene, R data withheld from line 116 until 4 cycles before, or 4 cycles after, the first slot of row 122, a stall of about six lines that makes the row pairs then in production late in both eyes
     - As above with at least one row pair filled, and the slots of rows 122 and 123 that were filled
     - R10
   * - top_recovery_stall_frame_end
     - R data withheld for 6,800 cycles from line 236, past the first slot of row 254
     - The late frame still being produced at its take point, the next frame clean and without a timing error
     - R10, take point plus one line
   * - top_recovery_overload
     - Latency 425 on every read, ARREADY withheld 50% and R idle 92% of cycles for two frames, the usual memory from the third frame's take point
     - A whole row pair after the first filled one in each overloaded frame, counters and events per frame, the third frame clean
     - R10

The skip test runs ``tb_top_behind_slices`` on a 128 x 96 display whose lines last 146 core cycles at one slot a cycle, with LEAD_LINES 3 and V_TOTAL 112. Three cylinders around the head cover the view at about 1.7 level-0 texels per pixel, and a LOD bias of -1 keeps every sample at level 0. The back cylinder is opaque, so a filled slot is told apart from a produced pixel. Reads keep their latency of 100 to 425 cycles, with ARREADY withheld in 50% and R idle in 72% of cycles. Both eyes then fall behind at the start of the first frame and skip most row pairs. Because the short lead leaves each slice's listing to the last lines before it, an eye can pass a whole slice while its cell lists are still being written. At that frame's take point the LOD bias is cleared, the backpressure ends and the display slows to one slot in five cycles, so the second frame must fill no slot and sample every row pair.

In the loaded frame a row pair with no lane sample must carry the background in all 2 W of its slots, and a sampled row pair's first lane sample may follow its first slot by no more than the 700-cycle pipeline allowance. The test prints each slice's row pairs as skipped or sampled, with the row pairs skipped whole, the slices that end in two or more skipped row pairs and the slices skipped whole. An eye with no slice that ends in two skipped row pairs fails the test, because the load did not reach the case. Each UNDERFLOW counter must equal the slots that its stream filled, read after each frame, and every produced pixel is compared with the model to the use case 1 tolerance. The tests are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Test
     - Configuration
     - What it checks
     - Covers
   * - top_behind_slices
     - MAX_LAYERS 8, LANES_PER_EYE 3 and CACHE_KIB 64, seed 1
     - Skipped row pairs filled whole, sampled row pairs begun in time, slices passed whole in both eyes, UNDERFLOW counters per frame, the slow frame clean
     - R10
   * - top_behind_slices_default
     - The default build, seed 2
     - As above
     - R10

In both runs each eye skipped 41 of the loaded frame's 48 row pairs and slices 1 and 2 whole, and the loaded frame kept no pixel, although the bus was busy in only 7% of its cycles (``make test-top_behind_slices``). The specification does not bound the pixels kept, so the test reports them and does not check them.

The tests in the following table run from the long list alone and have no row in the other tables.

.. list-table::
   :header-rows: 1

   * - Test
     - Configuration
     - What it checks
     - Covers
   * - top_full_frame
     - 1920 x 1920 per eye on the 2,000 x 1,950 timing at the default build, LEAD_LINES 2 and LEAD_CYCLES 343 (a lead of 4,500 cycles), POSE_WINDOW at its reset value of 400, an opaque RGBA8 wall over both eyes and a translucent RGB10A2 panel over about half of each eye's width, both at about 0.9 level-0 texels per pixel at the lens centre, latency 100 to 425, one frame
     - Every pixel of one full-size frame against the model, zero underflow cycles and no background slot, bus figures, and per eye the largest time from a latched pose handshake to the first pixel slot of its slice against the 5,000-cycle bound, with a PROGRESS line every 160 rows
     - Full-size frame, use case 2 at full width
   * - top_full_width_row928
     - As top_full_width on rows 928 to 1,055 (FIRST_ROW 928)
     - As top_full_width
     - Full-size frame, use case 2 at full width

The geometry tests of the following table take the block to the limits of its display, lens grid, textures and layer geometry. Each of them also checks every lane sample against its layer's image (``tb_geom_image_check``), and checks that every pixel and layer that the model keeps for certain and hits inside, away from an edge, received a lane sample (``tb_geo_hits_pkg``). Only the eyes that filled no slot with the background are checked this way, and a missing sample is accepted under a kept opaque quad of higher priority, because the model keeps layers whose cull is in doubt. This makes the binner's listing visible at the lanes, where the pixel check cannot see a layer whose texels are transparent.

.. list-table::
   :header-rows: 1

   * - Test
     - Configuration
     - What it checks
     - Covers
   * - top_geo_display_wide
     - A 544 x 96 display (18 grid points per row, a row pitch of 256 bytes) with 576 slots per line, V_TOTAL 120, LEAD_LINES 6 and LEAD_CYCLES 0, a wall around the viewer, two random panels and a head-locked RGB10A2 panel
     - Every check of section 3 on a display wider than 256 and only three slices high
     - Display sizes, grid layout
   * - top_geo_display_cell
     - A display of one cell (32 x 32) with 64 slots per line, V_TOTAL 120 and LEAD_LINES 40, the same scene
     - One slice and one cell per frame, produced in full
     - Display sizes
   * - top_geo_display_tall
     - A 96 x 480 display with 128 slots per line and V_TOTAL 540 at MAX_LAYERS 4, LANES_PER_EYE 3, CACHE_KIB 16 and MAX_WIDTH 256
     - Fifteen slices of three cells, at a build of three lanes and a 16 KiB cache
     - Display sizes, parameter ranges
   * - top_geo_display_wide_lens, top_geo_display_narrow_lens
     - Lens grids of 86 degrees half field with k1 = 3 (tangents up to 109.7), and of 3 degrees with k1 = -0.2 and the x tangents negated, which mirrors the view
     - Cell bounds, levels and texel positions with grids near the binner's tangent clamp, at strong magnification, and with cells whose corner order is mirrored
     - Distortion grid at its limits
   * - top_geo_display_start_active, top_geo_display_vtotal290, top_geo_display_enable_before_take_point
     - The display started at line 100 and the engine enabled two lines later, V_TOTAL 290 with the display started in the blanking, and V_TOTAL 290 with the display started at line 200 and the engine enabled at line 250
     - The first frame produced after the display's first strobe, with ENABLE rising before the display's first line H
     - Display timing
   * - top_geo_display_start_last, top_geo_display_start_last_enable_late, top_geo_display_start_last_frames2, top_geo_display_vtotal300_start_last, top_geo_display_enable_after_take_point, top_geo_display_wide_start_last, top_geo_display_tall_start_active
     - The display started at line 255 of 290 or 300 lines and the engine enabled at line 257 or 270, for one or two frames, the display started at line 200 and the engine enabled at line 257, the 544 x 96 display with V_TOTAL 110 started at line 95 and enabled at line 97, and the 96 x 480 display with V_TOTAL 530 started at line 477
     - The first produced frame when ENABLE rises after, or shortly before, the display's first line H
     - Display timing
   * - top_geo_display_enable_after_idle_frame, top_geo_display_enable_after_idle_frames, top_geo_display_vtotal300_idle_frames
     - The display started in the blanking and run for one or two whole frames before ENABLE is written, at V_TOTAL 290, 276 and 300
     - The slots of the idle frames, background 0 framed by the reset values, and the first produced frame
     - Display timing, start-up
   * - top_geo_texture, top_geo_texture_layers8
     - Eight quads at 16 and at 8 layers (the latter at LANES_PER_EYE 3 and CACHE_KIB 8): a backdrop with a 4096 x 4 texture and 13 levels, a 4 x 4096 sRGB texture with straight alpha, a texture one texel wide with LEVELS written as 0, a 1 x 1 texture with 13 levels at LOD_BIAS +7.9375, a premultiplied RGBA8 panel whose colour exceeds its alpha, a panel with texture alpha ignored at LOD_BIAS -8, a one-level sRGB panel, and a panel of the reserved format. Texel codes run over smooth profiles through 0, 1, 2, 3 and 252 to 255 (0 to 3 and 1020 to 1023 for RGB10A2, with its four alpha codes), at most 28 codes apart between neighbours.
     - Every check of section 3, every layer sampled, the blend's clamp at 1023 over a background of 1023 blue
     - Formats and alpha modes at their limits, level clamps, texture sizes
   * - top_geo_texture_sharp
     - As top_geo_texture with texels drawn at random from the codes near 0 and 1, so neighbours differ by up to the full range
     - As above, where a weight's last fraction bit moves a pixel by 1 LSB
     - Pixel tolerance against texel tolerance
   * - top_geo_binner_scene, top_geo_binner_scene_s2, top_geo_binner_scene_layers8, top_geo_binner_scene_layers4, top_geo_binner_scene_lanes2
     - Per seed, every layer drawn from these kinds: quads 0.4 to 6% of their distance across anywhere in the view and beyond its sides, quads within 2.5 degrees of edge-on, head-locked quads whose plane passes 3 to 6 mm beside an eye, quads behind the viewer, steep quads that cross the near plane, quads of the largest size (2^20 m) seen as a floor or a wall, thin poles seen from outside, and head-locked cylinders whose surface passes 1 to 3 cm inside or outside the head centre. At 16 and 8 layers, six translucent panels in a stack near the centre of the view, every other one head-locked, so that many cells list five or more. Builds: the default, seed 2, MAX_LAYERS 8 with CACHE_KIB 64, MAX_LAYERS 4 with LANES_PER_EYE 3, CACHE_KIB 8 and MAX_WIDTH 256, and LANES_PER_EYE 2 with CACHE_KIB 16
     - Every check of section 3, the drop counters against the model's drop range, every kept hit sampled. Below four lanes, cells with more layers than lanes run at half rate and the streams may underflow, so only the slots not filled are compared, as in top_mixed_random.
     - Binner invariant, quad and cylinder corner cases, fifth layer at 8 and 16 layers, parameter ranges
   * - top_geo_uc1_hits, top_geo_uc1_hits_layers4, top_geo_uc1_hits_cache8
     - The scene of top_uc1_world_panels at seeds 8, 9 and 10, at the default build, at MAX_LAYERS 4, CACHE_KIB 16 and MAX_WIDTH 256 with four lanes, and at CACHE_KIB 8 with four lanes (a known failure, ``doc/known_issues.rst``)
     - Every check of section 3, with the texel position of every lane sample, every kept hit sampled
     - Use case 1, binner invariant, parameter ranges

The top-level tests are split between CI and the long list as in the following table, and every unit test runs in CI. CI keeps the first run of each bench that a target of the requirements needs, while further seeds, builds, display starts and scenarios run from the long list. Benches that the table does not name run wholly in CI. The top-level tests of the long list took 3,971 s of processor time in ``make test`` at revision 1d0f85e, those of CI 4,054 s, to which the tests added since add about 600 s.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Bench
     - In CI
     - In the long list
   * - ``tb_top_ctl_display_size``
     - None
     - top_ctl_display_size, top_ctl_enable_late, top_ctl_size_taller, top_ctl_size_taller_vtotal, top_ctl_size_shorter, top_ctl_size_wider
   * - ``tb_top_ctl_mode_change``
     - top_ctl_mode_change_wider
     - top_ctl_mode_change_narrower
   * - ``tb_top_ctl_random``
     - top_ctl_random
     - top_ctl_random_s3, top_ctl_random_s4, top_ctl_random_s5, top_ctl_random_s6, top_ctl_random_s7, top_ctl_random_s8, top_ctl_random_s2
   * - ``tb_top_ctl_reset_points``
     - None
     - top_ctl_reset_apb, top_ctl_reset_core, top_ctl_reset_core_mid, top_ctl_reset_core_line41
   * - ``tb_top_ctl_skip_pose_window``
     - top_ctl_skip_pose_window
     - top_ctl_skip_pose_window_early, top_ctl_take_in_window, top_ctl_take_in_window_reset, top_ctl_take_near_window
   * - ``tb_top_ctl_take_near_boundary``
     - top_ctl_take_near_boundary
     - top_ctl_take_late_lead24
   * - ``tb_top_cylinder_rim``
     - None
     - top_cylinder_rim
   * - ``tb_top_cylinders_beside_stack``
     - None
     - top_cylinders_beside_stack
   * - ``tb_top_enable_after_reset``
     - top_enable_after_reset
     - top_enable_after_reset_stall
   * - ``tb_top_enable_reset``
     - top_enable_reset_apb
     - top_enable_reset_apb_late, top_enable_reset_take_point, top_enable_reset_take_point_stall
   * - ``tb_top_full_frame``
     - None
     - top_full_frame
   * - ``tb_top_full_width``
     - top_full_width, top_full_width_margin
     - top_full_width_row928, top_full_width_row800
   * - ``tb_top_geo_binner_scene``
     - top_geo_binner_scene
     - top_geo_binner_scene_s2, top_geo_binner_scene_layers8, top_geo_binner_scene_lanes2, top_geo_binner_scene_layers4
   * - ``tb_top_geo_display``
     - top_geo_display_wide, top_geo_display_cell, top_geo_display_start_last, top_geo_display_wide_start_last, top_geo_display_tall_start_active
     - top_geo_display_narrow_lens, top_geo_display_start_active, top_geo_display_start_last_enable_late, top_geo_display_enable_after_take_point, top_geo_display_start_last_frames2, top_geo_display_vtotal290, top_geo_display_vtotal300_start_last, top_geo_display_enable_before_take_point, top_geo_display_enable_after_idle_frames, top_geo_display_vtotal300_idle_frames, top_geo_display_tall, top_geo_display_wide_lens, top_geo_display_enable_after_idle_frame
   * - ``tb_top_geo_texture``
     - top_geo_texture, top_geo_texture_layers8
     - top_geo_texture_sharp
   * - ``tb_top_geo_uc1_hits``
     - top_geo_uc1_hits, top_geo_uc1_hits_cache8
     - top_geo_uc1_hits_layers4
   * - ``tb_top_grid_change``
     - None
     - top_grid_change
   * - ``tb_top_limits``
     - None
     - top_limits_levels, top_limits_window, top_limits_wide, top_limits_small
   * - ``tb_top_mixed_random``
     - top_mixed_random
     - top_mixed_random_lanes2, top_mixed_random_lanes3
   * - ``tb_top_quad_world``
     - top_quad_world
     - top_quad_world_min_blank
   * - ``tb_top_recovery``
     - top_recovery_stall_data, top_recovery_overload
     - top_recovery_stall_address, top_recovery_end_before_pair, top_recovery_end_after_pair, top_recovery_stall_frame_end
   * - ``tb_top_reset_apb``
     - top_reset_apb
     - top_reset_apb_enable_first, top_reset_apb_enable_first_fast
   * - ``tb_top_take_discard``
     - top_take_discard
     - top_take_discard_early
   * - ``tb_top_uc1_world_panels``
     - top_uc1_world_panels, top_uc1_lanes2, top_uc1_lanes3, top_uc1_cache64, top_uc1_smallest
     - top_uc1_world_panels_s2, top_uc1_layers8
   * - ``tb_top_uc3_random_cylinders``
     - top_uc3_random_cylinders
     - top_uc3_random_cylinders_s2, top_uc3_random_cylinders_s3
   * - ``tb_top_uc4_dense_load``
     - top_uc4_dense_load
     - top_uc4_dense_lead4500, top_uc4_dense_w32_lead2000, top_uc4_dense_w32_lines58, top_uc4_dense_w64_lead2250, top_uc4_dense_w64_lines46, top_uc4_dense_w96_lead2500, top_uc4_dense_w96_lines42
   * - ``tb_top_uc4_full_load``
     - top_uc4_full_load
     - top_uc4_full_load_cache16

Every target of the requirements is still measured in CI by the tests in the following table.

.. list-table::
   :header-rows: 1

   * - Target
     - Tests in CI
   * - Use cases 1 to 4 and the mixed random scene
     - top_uc1_world_panels, top_uc2_pose_latency, top_uc3_random_cylinders, top_uc4_full_load, top_uc4_fifth_layer, top_mixed_random
   * - Corner cases
     - top_quad_edge_behind (a quad in the eye's plane and one behind the eye), top_cylinders (eye outside the cylinder), top_late_pose, top_lod_clamp, top_reset_core (reset mid-frame)
   * - MAX_LAYERS 4 to 16
     - top_uc1_smallest (4), top_ctl_take_near_boundary (8), the other tests at the default build (16)
   * - LANES_PER_EYE 2 to 4
     - top_uc1_lanes2, top_uc1_lanes3, the other tests at the default build (4)
   * - CACHE_KIB 8 to 64
     - top_uc1_smallest (8), the tests at the default build (32), top_uc1_cache64 (64)
   * - Backpressure
     - top_uc4_full_load and top_mixed_random (AR and R backpressure), top_recovery_stall_data (R data withheld)
   * - Errors
     - top_axi_errors
   * - Reset of each domain under traffic, access in the first cycle after it
     - top_reset_core, top_reset_apb
   * - Random initial state
     - top_reset_from_x

Where a row of the design review names a top-level test of the long list, the same row is covered in CI by the unit tests that it names beside it: grid_fetch for R8, frame_ctrl for R9, R12, R13, R14, V5 and V6, stream_out_small and stream_out_restart for R10, regs_cdc for S5, binner_lanes4 for R6 and V1, filter_formats for V9 and binner_limits for V11. Every cover point of section 5 is reached by the tests of CI.

5. Cover Points
===============

Each test prints a COVER line for every cover point that it reached, and ``make coverage`` sums them over the whole suite run in Verilator. Every point must be reached by some test, except the samples of the reserved format 3 and of straight alpha without texture alpha, which the filter unit test checks instead. The full list of points, with the reason for each one that need not be reached, is kept in ``dv/cover_points.tsv``. The cover points are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Reached by
   * - late pose
     - top_late_pose
   * - second pose in one window
     - Every test with a pose source
   * - underflow slot
     - top_underflow
   * - layer dropped in a slice
     - top_uc4_fifth_layer
   * - level clamped at 0
     - top_lod_clamp
   * - level clamped at the last level
     - top_lod_clamp
   * - texel clamped at the far edge
     - top_lod_clamp, top_uc1_world_panels
   * - sample of each format, alpha mode and texture-alpha use
     - top_formats
   * - read answered with an error
     - top_axi_errors
   * - AR held by ARREADY low
     - top_uc4_full_load, top_uc4_dense_load
   * - R beats of two IDs interleaved
     - Every test with texture traffic

6. Figures
==========

Every test prints FIGURE lines with the values in the following table, whether it passes or not.

.. list-table::
   :header-rows: 1

   * - Figure
     - Meaning
   * - pixels checked, within 1 LSB, largest error
     - Pixel comparison against the model
   * - largest texel error, level mismatches
     - Lane sample comparison
   * - underflow cycles, background slots
     - Stream behaviour per eye
   * - bytes per pixel, occupancy, most outstanding
     - Read beats times 32 over produced pixel slots, beats over cycles of produced frames
   * - pose to first pixel, boundary to first pixel
     - Smallest and largest over the slices whose first pixel arrived in its slot
   * - counter values
     - Each counter with its expected range
   * - busiest slice
     - Read beats over cycles in the busiest 32 displayed lines of the produced frame (top_uc4_dense_load)
   * - first underflow, UNDERFLOW lines
     - Display slot at which an underflow cycle was counted (top_uc4_dense_load, top_full_frame)

7. Interpretations
==================

The specification leaves the following points open, and the testbench takes the reading given here.

- RREADY may still be low at the first clock edge after a core reset is released, and must be high from the next one.
- A slice boundary is checked against the core cycle in which the line-start strobe is sampled, plus LEAD_CYCLES.
- A line start whose index is V_TOTAL or more, from a display still in a longer mode than the active copy, places no slice boundary.
- A slot's TREADY is the cycle in which the display asks for that slot. A display at one slot per core cycle therefore expects a beat in every cycle of a line that the stream takes for blanking, each one cycle after its slot.
- Boundaries that pass while no frame is produced may or may not count as late poses, so LATE_POSES is checked as a range.
- The lane sample's line address identifies its layer through the texture address ranges.
- A core reset leaves the stream's position unknown until the next line 0, and no slot is checked before it.
- The take's work after an immediate take ends after the APB write of ENABLE and at most T_TAKE plus 16 cycles later, the 16 cycles allowing for the crossing of ENABLE. Slice 0's window is expected to open within one cycle per line between the take and the boundary's line, plus the placement slack of the pose window check. The next frame is taken as produced when the window opens after that bound, and as skipped when it opens before the APB write. Between the two, the window decides. A window that opens must then be placed as in every produced frame, the frame is checked as produced, and the window of its slice 1 must open too. Where that window stays closed, an error is reported, the pose handed over in slice 0's window is not latched and the frame's pixels are not checked. No window means a skipped frame, checked as such. Produced or skipped, that frame has its take point at line H, and the frame after it is expected from the committed copy of that moment, with one more take counted in FRAMES. After a core reset released before the core has measured a line, the next frame is not checked and the same take is expected at its line H.
- A take at the take point that an APB reset overtakes while ENABLE is written again a few pclk cycles later gives no frame from the reset copy. The test accepts TAKE_DISCARDED or none where FRAMES is unchanged, for the same reason as below.
- A producing engine whose next frame no take armed, because ENABLE was low at the take point or the take was discarded or cancelled, is taken as running until that frame's slice 0 boundary. It stops there, and with ENABLE high by then it takes the committed copy of that moment at once and skips that frame. A skipped frame stops the engine at its own take point.
- No pose is taken in the first cycle after a core reset, because no window can be open before the core has seen a line start.
- A take is in its handshake while STATUS reads see TAKE_BUSY. A test places a COMMIT in the middle of the span that such reads saw at the previous take point. APB resets start six cycles after the first read that saw it and come two cycles earlier at each further take, until one is discarded.
- An APB reset a few cycles after ENABLE rises may find the take past its handshake with the copy that software committed. Such a take is valid and its frame is checked as produced. FRAMES tells it apart, because the reset may have cleared FRAME. Where FRAMES is unchanged, TAKE_DISCARDED is not required, because a take that had not begun leaves nothing to discard.
- The transform bank of slice k - 2 is taken as free when the last lane sample of that slice has left both eyes, give or take 400 cycles, so LATE_SLICES is checked as a range around that prediction.
- For an eye inside a cylinder's radius, the heights reached by a cell's corner rays do not bound the heights of the rays between them, because a ray's depth to the far side peaks inside the cell. The model therefore searches every pixel centre of a cell that the range test misses by less than 1/16 radian or metre, and a hit found there at z <= -2^-10 must be listed, as the listing rule of the specification requires.

8. Coverage, Proofs and Mutants
===============================

Three further measures of the tests run in continuous integration. Their mechanics are described in ``doc/build.rst`` and ``doc/formal.rst``, and their targets are given in the following table.

.. list-table::
   :header-rows: 1

   * - Measure
     - Make target
     - Target
   * - Line and branch coverage of ``rtl/`` outside the checkers, over every registered test
     - ``make coverage``
     - At least 90% of lines and of branches, every exclusion with its reason in ``dv/coverage_exclusions.tsv``
   * - Cover points of section 5, over every registered test
     - ``make coverage``
     - Every point reached, or listed with its reason
   * - Formal proofs of the tag pipeline, FIFO, four-phase crossing, arbiter and stream output
     - ``make formal``
     - Every proof concludes with PASS
   * - Deliberate one-line faults of ``dv/mutants.tsv``, each against its own test
     - ``make mutants``
     - Every row caught or proved equivalent, except the rows of ``dv/mutants_known.tsv``

The figures in the following table were measured by ``make coverage`` in continuous integration at revision ee4b7eb, over the unit tests of ``COVER_TESTS`` and the top-level tests ``top_limits_levels``, ``top_limits_wide`` and ``top_limits_small`` of ``COVER_TOP_TESTS``, with the cover points merged over the suite. 27 line and branch points remain missed, listed in ``build/coverage/report.txt`` and, by behaviour, in the table further below.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - Line coverage of ``rtl/``
     - 90%
     - 99.5% (1,116 of 1,122 points)
   * - Branch coverage of ``rtl/``
     - 90%
     - 98.5% (1,345 of 1,366 points)

The case arms that return from the eye position word function of ``slv_regs.sv`` and the constant operand function of ``slv_setup_operand.sv`` are excluded. Verilator counts such an arm's line after the return statement, so the point stays at zero whichever arm runs, as a small test case run under the same Verilator showed. The arms are exercised by ``regs_cdc``, which reads back every eye position word, and by ``setup_layers16``, whose transforms use every constant.

The tests in the following table were written for the missed points. Each checks the outcome that the specification gives for its case, with expected values from the reference model or, in the unit tests, from the formulas of the specification. The limits tests are one testbench, ``tb_top_limits``, selected by plusargs, so they share one coverage build.

.. list-table::
   :header-rows: 1

   * - Test
     - Configuration
     - What it checks
     - Missed points aimed at
   * - lib_ram_past_end
     - Two-port and single-port RAMs of depth 40, written in full and read at every address of the 6-bit port, four rounds. The bound checkers, which flag a read past the depth, are left out.
     - Reads at 40 to 63 return zero and reads below 40 return the last word written
     - Read address past DEPTH in both RAMs
   * - blend_bright
     - Two passes of four lanes for every pixel, with premultiplied samples brighter than their alpha (colour 0.6 to 1.0, alpha below 1/16) as an additive layer gives, over full-scale, black and random backgrounds
     - Every channel against the over operator and dither of section 11.3 of the specification, clamped at 1023, at least 99.9% within 1 LSB and all within 3 LSB
     - Blend saturation
   * - top_limits_levels
     - LEVELS 15 with LOD bias 6.5 on a 128 x 128 texture that holds fifteen levels, a 64 x 64 RGB10A2 chain at the largest bias, POSE_WINDOW 2 with LEAD_CYCLES 0, the first line strobe 70,000 cycles after the reset, one frame
     - Pixels and lane levels against the model, a pose window that ends in the cycle before every boundary and lasts two or three cycles, all counters
     - Level count above LEVEL_LIMIT, line counter at its limit, pose window counted from the line before its boundary
   * - top_limits_window
     - As top_limits_levels with POSE_WINDOW 1 and the display started at once
     - A pose window that ends in the cycle before every boundary and lasts one or two cycles, with lines of 348 and 349 cycles
     - One-cycle window counted from the line before its boundary
   * - top_limits_wide
     - A quad 2^126 m wide and 0.8 m high across the view beside the two layers of top_limits_levels, POSE_WINDOW 500, LEAD_CYCLES 600. The quad lies beyond the specified 2^20 m.
     - Pixels against the model
     - Seed exponent at or above SEED_EXP_LIMIT
   * - top_limits_small
     - A 32 x 32 display of one slice, 36 slots a line and V_TOTAL 200, with LEAD_LINES 2, LEAD_CYCLES 0 and POSE_WINDOW 20, three frames
     - Every slot filled with the background and counted as underflow, three frames taken, no late slice and no timing error
     - The take waiting for the slice setup before the frame starts, the walk past a slice whose row pairs have all gone by (neither reached)
   * - binner_queued
     - ``tb_binner`` at four lanes with ``+queued_frames=3``. A display 1,920 pixels wide with 16 random layers, 30% of them cylinders, whose slices are offered 1,675 cycles apart, the length of the setup program at 16 layers, in the first frame and up to 500 cycles later in the others.
     - Every cell list against the listing model, as in ``binner_lanes4``, and at least one slice offered while the binner still lists the slice before
     - A second slice job queued behind the first (not reached)
   * - binner_queued_layers4
     - As binner_queued at two lanes and a build of four layers, with slices offered 523 cycles apart, the length of the setup program at four layers
     - As binner_queued
     - A second slice job queued behind the first, at four layers (not reached)
   * - binner_extremes
     - ``tb_binner`` at four lanes with ``+extremes``, four frames. Quads 2^-126 m wide, high or both, and a cylinder of 2^-126 radians, in front of a large quad and a cylinder of 5 radians. Quads through the near plane that contain the eye, so that they cross it at x = 0 and at y = 0, and quads 2^119 m to the side of the eye that cross it beyond the FP32 range once scaled by 2^10. Cylinders of 2.5 to 6.2 radians seen from inside and outside. A grid whose corner tangents reach 128 - 2^-11, with layers that stay within 128.
     - Every cell list against the listing model. Layers that no pixel centre hits, or that lie 2^119 m to the side, are not listed where the model finds them apart from the cell, and the layers behind them are listed.
     - The zero result of the extent's halving, the clamp of the half angle at one, zero and overflow results of the scaling by 2^10, both tangent clamps of a grown cell bound
   * - binner_queued_rows
     - As binner_queued with ``+hold_rows=50``, four frames. Each slice's last grid row is reported loaded at an offset from the next slice's offer, from 5 cycles before it to 4 cycles after it in turn or 50 cycles after it, so that each slice job waits until about the time the next one arrives.
     - As binner_queued
     - A second slice job queued behind the first (lines 124 and 142 reached)
   * - binner_limits
     - ``tb_binner`` at four lanes with ``+sweep``, 64 frames of four quads at seed 10. Each quad is 2^20 m wide, high or both in half of the draws, and otherwise 2^-6 to 2^20 m on each side. It is placed by a point on an edge, whose distance from the edge's middle is drawn evenly in its logarithm from 2^-24 of the half length to all of it, by a point near a corner or by one inside. The eye sees that point at a depth of 0.5 to 4 times the near distance, or from 2^-8 to 2^21 m away, seen facing (0 to 1.4 radians from the normal), grazing (2^-20 to 1/4 radian from the plane) or edge-on (2^-20 to 2^-18 of the eye's distance from the layer origin from the plane). The point is seen in the view, just beyond its sides, nearly at right angles to it or behind the eye, with any roll. Every fourth frame has a grid whose corner tangents reach 100, and the top quad is opaque in every other frame. Frame 0 also holds a floor 2^20 m wide whose near edge lies in the eye's plane z = 0. Draws where the transform's accuracy of 2^-20 of the eye's distance e from the layer origin moves the quad by more than the margin are set aside: e above 2^10 times the eye's distance from an edge line, above 2^20 times its distance from the plane, or above 1 m with the plane within 1/8 m. The test prints each quad and the number set aside, and takes about 13 s of processor time.
     - Every cell list against the listing model of ``binner_lanes4``: every quad that a pixel centre hits at z <= -2^-10 is listed or dropped (no quad is dropped with four per frame), and none is listed that lies more than twice the margin from the cell
     - Quad listing at the limits of the specified size, edge planes and near-plane crossings of edges 2^20 m long, an edge plane with no x or y component
   * - binner_limits_unbounded
     - As binner_limits with ``+sweep_unbounded``, which keeps every draw (a known failure, ``doc/known_issues.rst``)
     - As binner_limits
     - Quad listing beyond the accuracy of the transform

Gaps in coverage are closed with tests. The binner tests of the table above were measured together with ``make coverage COVER_TESTS="binner_queued binner_queued_rows binner_extremes"``, and ``top_limits_small`` alone with ``make coverage COVER_TESTS=top_limits_small``. Both runs stop at the merge of cover points, which needs the log of every registered test from ``make test``, so their line and branch points were read from the runs' point files with ``dv/coverage.py``. The binner tests reach three of the missed points, lines 124 and 142 of ``slv_binner.sv`` (a slice job offered while another waits) and line 530 of ``slv_binner_prep.sv`` (an edge plane with no x or y component, given then by an edge of zero length). An edge of zero length no longer gives such a plane, because the plane is now formed from the edge's midpoint and axis. The floor of ``binner_limits`` gives one instead, and a simulator run of that test with a print on the branch showed it taken in four phases. The coverage run was not repeated. ``top_limits_small`` reaches none of the two it was aimed at. The points still missed lie in the files and lines of the following table, each with its reason. None of them is excluded.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Missed
     - Reason
   * - slv_regs.sv
     - 129, 164, 196
     - The default arm of the pose word write, and the branch past the right eye's pose words in the read and the write
     - Defensive. The word index of a pose is always 0 to 6, and the decoder passes only the mapped global words to these functions. Unmapped offsets are checked by ``regs_cdc``.
   * - slv_frame_ctrl.sv
     - 176 (165 at e1fe61b)
     - The pose window search that ends still before a line start
     - The search stops after 31 lines, so it ends before a line start only for POSE_WINDOW above LEAD_CYCLES + 31 N_S. Section 8.3 of the specification keeps POSE_WINDOW at most 31 N_S, which excludes that.
   * - slv_lane_level.sv
     - 598
     - The guard of the level offset read against a level index at or past LEVEL_LIMIT
     - Defensive. Levels are clamped to LEVELS - 1 and LEVELS to 13 before the read, which ``top_limits_levels`` checks with LEVELS 15.
   * - slv_raygen_interp.sv
     - 41
     - A bilinear weight of zero
     - Unreachable. The weights of section 6.2 of the specification lie between 1/64 and 63/64, so no product of two of them is zero.
   * - slv_frame_ctrl.sv
     - 534 (483 at e1fe61b)
     - The take waiting for the frame start
     - Reachable only at the top level, with a take point that comes while the slice setup runs. ``top_limits_small`` was aimed at it and does not reach it (``make coverage COVER_TESTS=top_limits_small``). Its frame of one slice is produced only after that slice's setup, and the take point waits for the frame, so it never falls inside a setup. No test yet.
   * - slv_binner.sv
     - 131, 149, 152
     - A slice job offered in the cycle that another one starts, with and without a job queued behind it
     - No test yet. ``binner_queued_rows`` releases the grid rows of a waiting job from 5 cycles before to 4 cycles after the next offer and did not reach them. Lines 124 and 142, a job offered while another waits, are now reached by it.
   * - slv_frame_ctrl.sv
     - 707, 709, 720, 726, 727, 733, 742, 745
     - Frame-state arms: a take discarded or cancelled while the frame is taken, declined or skipped, a skipped frame's take point with ENABLE low, a take point in the cycle of slice 0's boundary, a take discarded while no frame is produced, and the default arm
     - No test in the coverage set yet. The top-level tests that discard and cancel takes (``top_enable_after_reset``, ``top_enable_reset_take_point``) are not among ``COVER_TOP_TESTS``, so this run did not count them, and whether they reach these arms was not measured. The default arm is defensive, because every encoding of the state is named.
   * - slv_cfg_counters.sv
     - 196
     - A counter read launched while the core is seen in reset, answered with zero at once
     - No test in the coverage set yet. ``top_reset_core`` reads counters across a core reset, but it is not among ``COVER_TOP_TESTS`` and whether it reaches this arm was not measured.
   * - slv_binner.sv
     - 528, 529
     - Both tangent clamps of a grown cell bound
     - Not countable. Each is an if arm that returns from a function, which Verilator counts at zero even when it runs, as a small test case of the same form showed under the same Verilator. ``binner_extremes`` gives them grid corners at 128 - 2^-11 on both sides, whose cell bounds grown by the margin pass 128, and its cell lists match the model.
   * - slv_binner_extent.sv
     - 29, 35
     - The zero result of the halving function, and the clamp of the half angle at one
     - Not countable, for the same reason. ``binner_extremes`` gives them sizes and a central angle of 2^-126, which halve to zero, and cylinders of 2.5 to 6.2 radians, and its cell lists match the model.
   * - slv_binner_prep.sv
     - 47, 48
     - Zero and overflow results of the scaling by 2^10
     - Not countable, for the same reason. ``binner_extremes`` gives them near-plane crossings at exactly x = 0 and y = 0 and 2^119 m to the side, and its cell lists match the model.

The walk at the end of a slice whose last row pair has gone by (``slv_raygen_walk.sv`` lines 190 and 191) was reached in ``make coverage`` at revision e1fe61b, although ``top_limits_small`` alone had not reached it in an earlier run.

The rows of the mutant table that are not expected to be caught are listed in the following table. Their reasons are given in full in ``dv/mutants_known.tsv``.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Verdict
   * - 21
     - The AXI read's loop over used lanes runs one lane longer
     - Waived. Equal at four lanes, the build of its test, because the constant of used requesters is unchanged, and not proved, because the equivalence check of the read master with its request queues does not end within its budget
   * - 27
     - The pending V_TOTAL flag left set after a take loads V_TOTAL at once
     - Waived. Equal at the block's outputs, because the crossing changes the active copy only when a take's copy completes, and not provable in frame control alone, whose active copy is a free input

9. Run Time
===========

A top-level test simulates one produced frame of 256 x 256 pixels per eye, or two to four frames where it changes something between them, at 349 core cycles per line. A one-frame test runs about 300 lines (105,000 core cycles): 24 lines of lead-in from the engine's enable, 256 active lines, and 20 lines of blanking and 4 lines of the next frame in which every slot must carry the background. Unit tests take seconds, and the 43 top-level tests of CI take nearly all of the processor time of ``make test``.

9.1 Where the Time Goes
-----------------------

The simulator compiles the design while it simulates, and by default it compiles on many threads. The processor time of single runs is given in the following table. Every run was measured once on a machine shared with other users, whose load was 15 to 35 runnable jobs on the 8 cores, so only the processor times are comparable.

.. list-table::
   :header-rows: 1

   * - Run
     - Compile threads
     - Processor time
   * - ``top_quad_world``, whole test
     - Default
     - 124 s and 137 s in two runs
   * - ``top_quad_world``, whole test (``make test-top_quad_world``)
     - 1
     - 67 s
   * - ``top_quad_world``, first 200,000 time units only
     - Default, 2 and 1
     - 66 s, 41 s and 35 s
   * - ``top_full_width`` (``make test-top_full_width``)
     - 1 and 2
     - 265 s and 264 s
   * - ``binner_lanes4``
     - Default and 1
     - 9.4 s and 7.6 s

The first 200,000 time units (20,000 core cycles) cost about half of the whole run, because most of the compile work falls early in the run. The sampling profile of ``top_quad_world`` at one compile thread puts 45% of the samples on the compile thread and 55% on the simulation thread. Of the samples that the profile ties to source, the design has 1.3%, the bound checkers 0.1%, the testbench's modules 0.2%, and the scoreboard and reference model functions about 0.8%. The rest of the simulation thread runs compiled code of the design and testbench that the profile does not split by source. The testbench is therefore not where the time goes, and it was left unchanged beyond the measures of section 9.2.

9.2 Measures
------------

The following measures shorten the runs without dropping a check.

- Each test compiles on one thread (``SIM_BUILD_THREADS`` in ``tools/tools.mk``) rather than the simulator's default of many, which keeps ``make -j$(NPROC)`` from oversubscribing the cores. Against two threads it halved the processor time of ``top_quad_world`` at the same load (``tools/README.rst``, section 6, and ``doc/build.rst``, section 7).
- ``top_full_width`` and ``top_full_frame`` take their display timing, lead, layers, memory latency and head motion from one module, ``tb_full_frame_scene``. ``top_full_width`` gave the same timeline, counters and pixel results as before. ``top_full_frame`` was checked by slang only, because it runs for about half an hour.
- ``make test`` and ``make coverage`` start the top-level tests and builds first, so that the short unit tests fill the cores at the end of the run.
- ``dv/run_test.sh`` writes the processor time of each test to ``build/test/<name>/processor``, and ``make test`` prints their sum and the longest one.
- A unit build for coverage is compiled at ``-O0``, while top-level builds stay at ``-O1``, and no build gives coverage points to the testbench, the reference model or the checkers (``doc/build.rst``, section 4.3).
- Earlier, the display was made to start at line 250 rather than 236, the tag pipeline's checker was given one assertion per vector of line counts, the lane checker a ring of tags, and the scoreboard one array of counts by format and alpha mode.

Two ways of sharing one compile among tests were tried and are not used. The simulator's batch mode runs many rows on one compile, but every row takes the same seed. The 55 top-level tests form 43 groups of the same top, sources and parameters, but 54 with the seed added, where only ``top_recovery_end_before_pair`` and ``top_recovery_end_after_pair`` share one. The simulator's compile cache kept work only for the smallest unit tests, and nothing for the binner's unit test or any top-level test.

The wall and processor times of ``make test`` and ``make coverage`` are given in ``doc/build.rst``, section 6.

10. Gate-Level Runs
===================

``make gates`` synthesizes the smallest build (MAX_LAYERS 4, LANES_PER_EYE 2, CACHE_KIB 8, MAX_WIDTH 256) with the block's constraints, then runs the netlist in place of ``rtl/`` with the regular-threshold cell models of the layout flow's ASAP7 platform, its file of empty physical cells and the macro models of ``syn/models``. The cells run without timing, and every flop and macro word starts unknown. The target runs outside CI.

For the netlist the testbench is compiled with the macro ``SLV_TB_NETLIST``. The block is then instantiated without parameters, and the lane probes are left out because their signals do not survive synthesis. The pixel stream, the counters and every port check are compared with the reference model as in the RTL run.

``make gates-sim`` runs the two tests again on the netlist left in ``build/gates/synth/`` and fails at once when there is none. The tests run one after the other, because each holds the whole netlist (4.7 GB at the peak for the top-level run). ``dv/report_gates.sh`` then prints the netlist, the revision that ``make gates`` wrote beside it, the cell count, each result line and the figure lines checked (the twelve control outputs of the reset run, and the pixel and underflow figures of the top-level run). The target fails when the netlist, a result or one of those figure lines is missing, or when a test fails or runs past ``GATES_TIMEOUT`` (10,800 s). A revision marked as having changes in ``rtl/`` or ``syn/`` was synthesized from an uncommitted tree.

The runs of the target are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Run
     - Test
     - Result
   * - gates_reset_from_x
     - ``tb_reset_from_x``, as ``top_reset_from_x``
     - Passed on the netlist of revision 095f49c in 5 s. Every control output was known from the first sampled cycle of reset on, with the values of the next table.
   * - gates_world_panels
     - ``tb_top_uc1_world_panels`` at seed 6 with the parameters of ``top_uc1_smallest``
     - Passed on the netlist of revision 095f49c in 1,743 s (1,517 s of processor time), beside a whole-block synthesis and other tests: 131,072 pixels compared, all within 1 LSB with the largest error 1 LSB, no underflow and no background slot, every counter as expected.

The control outputs of the reset run on the netlist are given in the following table, sampled on the falling clock edge in the last cycle of reset and 2,000 cycles after its release, with the display model giving line strobes and every other port idle. The RTL run ``top_reset_from_x`` gives the same values.

.. list-table::
   :header-rows: 1

   * - Output
     - In reset
     - 2,000 cycles after
   * - pose_ready
     - 0
     - 0
   * - axi_arvalid
     - 0
     - 0
   * - axi_rready
     - 0
     - 1
   * - left_tvalid, right_tvalid
     - 0
     - 1
   * - left_tuser, right_tuser
     - 0
     - 0
   * - left_tlast, right_tlast
     - 0
     - 0
   * - apb_pready
     - 1
     - 1
   * - apb_pslverr
     - 0
     - 0
   * - irq
     - 0
     - 0

The current netlist was synthesized by ``make gates`` at revision 095f49c. It holds 2,052,093 cells in 355,778 um\ :sup:`2`, from 596 s of synthesis beside other runs, and ``make gates-sim`` passed on it. ``dv/report_gates.sh build/gates`` found the netlist, both results and every figure line, and passed.
