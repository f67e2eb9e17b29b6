=============================
Silvester-LCE Design Review
=============================

1. Findings
===========

The plan was reviewed before design work by readers who had only the requirements and the plan, and who worked concrete cases through it. A second reading of the plan added cases S1 to S6, the protocol models added M1 to M3, the top-level geometry tests added V1, the load tests added V2 to V4, and the tests written before release added V5 to V14. Each finding is listed in the following table with its failing case, its severity, the fix or the reason for none, and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Four full-width layers per eye at 1920 x 1920 need about 2.4 times the bus, because a 64-line slice cannot hold a 241-line tile row and every tile is fetched three times.
     - High
     - None in the design, because the cache size is the requirements'. The budget states the refetch factor, and the full-load test runs at 256 x 256.
     - top_uc4_full_load reports bus occupancy at 256 x 256, and ``make test-top_full_frame`` reports it at 1920 x 1920 (V3)
   * - R2
     - A pose port that is always ready and overwritten by each handshake gives up to 82,000 cycles from handshake to pixel.
     - High
     - The port is ready only in a window ending at each boundary, so the bound is the window plus the lead.
     - frame_ctrl (window edges), top_uc2_pose_latency
   * - R3
     - Rounding LOD 0.45 to level 0 gives 1.87 texels per pixel, and four such layers exceed the bus at 256 x 256.
     - High
     - Superseded by S3: the level is rounded up.
     - lane_geometry (level rounded up), top_uc4_full_load (bytes per pixel)
   * - R4
     - With two or three lanes, fixed lane slots put two layers of a cell on one lane and halve the rate.
     - Medium
     - Kept layers are packed into the fewest passes, and a layer keeps its lane only where that adds no pass.
     - binner_lanes2, binner_lanes3, binner_lanes4, top_uc1_lanes2, top_uc1_lanes3
   * - R5
     - A single-cycle tag loop of compare, hit reduction, victim write and stall does not close at 2.35 ns for a 256-line slice.
     - Medium
     - The lookup is pipelined with a bypass, and victims are preselected from registered state.
     - fetch_default (lookups one, two and three clocks after a miss), ``make synth``
   * - R6
     - A floor quad whose horizon crosses a slice, or a wide cylinder seen from near its axis, is listed in cells it does not cover and pushes out a real layer.
     - High
     - Quads are clipped at a near plane, projected and tested with separating axes. Cylinders are tested by the clipped, projected bound of a box around the arc, and from inside also by angle and height range.
     - binner_lanes4 (floor quad, rotated quads, wide cylinder beside four layers), binner_outside (cylinders seen from outside, the eye on and across the radius, cylinders partly behind the eye), top_quad_edge_behind (floor and wall across the eye plane), top_cylinders_beside_stack (drum and wall clear of a stack of four)
   * - R7
     - A magnified panel where one line serves many quads: counts that rose per lookup and fell per sample went below zero.
     - High
     - Counts are kept in samples. A lookup adds the quad's pixels using the line, and each leaving sample subtracts one.
     - fetch_default (8 pixels per texel), slv_fetch_tag_check count assertions
   * - R8
     - The first grid rows of a frame were fetched before the take point with the old grid base and width.
     - Medium
     - The first three rows are fetched after the take, and slice 0's binner waits for them.
     - grid_fetch (base and width change), top_grid_change
   * - R9
     - Short blanking puts slice 0's boundary before the take point, so slice 0 uses the old layer table.
     - Medium
     - Slice 0 waits for the take's work, the minimum blanking is specified, and a shorter one raises a timing error.
     - frame_ctrl (minimum blanking and one line below), top_quad_world_min_blank
   * - R10
     - One underflow cycle delays every later pixel by a slot, and the lag never shrinks.
     - High
     - The stream is locked to the display's slots, fills an empty slot with the background, discards late pixels and restarts at every line 0.
     - stream_out_small (whole missing row pair), stream_out_restart (missing pixels right after a restart), top_underflow
   * - R11
     - A core reset while software has half-written the pending table reloads a torn configuration, and frame control cannot find its place after the reset.
     - High
     - A committed copy is made in the pclk domain at COMMIT, and the timing port gives the line index.
     - regs_cdc, frame_ctrl (core reset mid-frame), top_reset_core
   * - R12
     - A commit that changes V_TOTAL from 1950 to 280 puts slice 0's boundary on a line the old frame never reaches.
     - Medium
     - A new V_TOTAL applies from the next line 0.
     - frame_ctrl (V_TOTAL 1950 to 280 and back), top_vtotal_switch
   * - R13
     - With two lanes and four layers per cell the engine falls a slice behind, a waiting setup's pose is overwritten and a request is lost.
     - Medium
     - Setup starts when its bank frees with the newest pose, every unserved boundary counts a late slice, and at most one setup waits.
     - frame_ctrl (busy bank, late slices, one waiting setup), top_lanes2_overload
   * - R14
     - ENABLE was shadowed, yet an APB reset was expected to stop the core through it.
     - Low
     - ENABLE crosses as a synchronized level.
     - frame_ctrl (ENABLE falling mid-frame), regs_cdc, top_enable_toggle
   * - R15
     - After a short reset of one side, the other side's old acknowledge is taken as new.
     - Medium
     - Four-phase handshakes, and no new request before the acknowledge has fallen.
     - regs_cdc (resets during reads and takes, access in the first cycle after each reset), top_reset_core, top_reset_apb, lib_handshake, ``make formal`` (slv_handshake)
   * - R16
     - R beats arrive after a core reset for reads issued before it.
     - Low
     - The interconnect shares the core reset. A beat with no read outstanding is discarded and counted.
     - axi_read (stray beats), top_axi_errors
   * - R17
     - Full load needs about 80% of the bus during active lines, and a slice that must pin more lines than it holds limits the run-ahead.
     - Low
     - Stated in the budget.
     - fetch_smallest (rate reported), top_uc4_full_load
   * - S1
     - A small layer stays in the cache across frames, so an image rewritten in memory is never read again.
     - High
     - The caches are invalidated at each take point after the previous frame has drained.
     - fetch_default (memory rewritten at the invalidation)
   * - S2
     - Underflow took two clocks per missing pixel, so a missing row overran its line and shifted later pixels.
     - High
     - After an underflow cycle, each following missing slot gets the background at once, one per clock.
     - stream_out_small (missing row pair at 1.21 clocks per slot), ``make formal`` (slv_stream_out.order)
   * - S3
     - Four layers at 1.4 texels per pixel round to level 0 and need about 150% of the bus with no reuse.
     - High
     - The level is the LOD rounded up, and the LOD bias lets software trade bandwidth for sharpness.
     - lane_geometry, top_lod_clamp
   * - S4
     - After a core reset the display height and V_TOTAL reach the core only at the take, too late for slice 0 of the next frame.
     - Medium
     - After a core reset or a rise of ENABLE the core takes the committed copy at once and applies its timing at once.
     - frame_ctrl (immediate take with the new V_TOTAL at once)
   * - S5
     - An APB reset during a take gives the core a copy with some fields reset, which it then displays.
     - Medium
     - The core keeps its request up until the acknowledge has stayed high for four cycles after the capture, and discards the copy otherwise. An APB reset seen before the capture discards the take as well.
     - regs_cdc (APB reset during a take and in each cycle before its capture), top_take_discard, top_take_discard_early
   * - S6
     - At a cylinder's opening one quad hits both the near and the far surface, and the derivative across them picks a tiny level.
     - Medium
     - Derivatives are taken only between pixels on the same surface, with a level per surface.
     - lane_geometry (cylinders with the eye outside, per-surface derivatives), top_uc3_random_cylinders (drums with their openings turned at random)
   * - M1
     - A hit on a line filled long ago carried that fill's sequence number, which the release count lapped, so the FIFO head waited forever.
     - High
     - A hit on a line with no fill in flight carries the current release count, and the sequence numbers span twice the fills possible during a sample's wait.
     - ``make model`` (fill_order), ``make formal`` (slv_fetch_tag)
   * - M2
     - The victim chosen from registered state was hit by the allocating stage in the same cycle and then evicted with a sample pending.
     - High
     - The victim register skips a line hit in the same cycle.
     - ``make model`` (tag_pipeline), ``make formal`` (slv_fetch_tag), fetch_default
   * - M3
     - A compare-stage hit on the line that the allocating stage evicts in the same cycle counted a sample on the new line.
     - High
     - That hit becomes a miss.
     - ``make model`` (tag_pipeline), ``make formal`` (slv_fetch_tag), fetch_default
   * - V1
     - A wall of radius 2 m seen from 0.7 m off its axis and 1.972 m above its rim: cell (5, 6) of the left eye has its corner rays 9 mm above the rim, so the range test rules the wall out, yet eight pixel centres of the cell's bottom row hit it, because the depth to the far side peaks between the corner rays.
     - Medium
     - The height range also takes the heights where the corner rays cross the vertical plane that touches the cylinder at corner 0's far hit, which bound every ray of the cell. A cell whose corners do not all face that plane is listed.
     - top_cylinder_rim, binner_lanes4 (wall seen from above its rim)
   * - V2
     - Four layers over every pixel of both eyes at 0.87 level-0 texels per pixel, rolled 0, 15, 30 and 45 degrees, at 256 x 256 with latency 100 to 425 cycles. A rolled layer's row pair crosses more tiles than a 64-line slice holds together with the lines kept for the next row pair, so its lines are read several times. The texel fetch then delivers a row pair of 512 pixels in 1,400 to 2,500 cycles against 697 cycles of display, because the lines that the queued pixels pin fill the slice and misses wait on memory latency. The first row pair falls behind its slots. Since V4 the engine keeps the row pairs it can still make in time and fills the other slots with the background.
     - High
     - The victim is the free line whose last lookup is oldest, in place of the lowest free line, which reread each line 1.8 times even unrolled. Each line is now read once up to a roll of about 16 degrees at this density, and 3 to 4 times beyond it. Beyond that roll the slice is too small for a row pair and the lines kept for the next one, and the cache size is the requirements', so the limit is stated in section 12.2 of the specification and section 10 of the architecture.
     - fetch_* (rolled layers, checked where a row pair fits the slice), top_uc4_dense_load (known failure)
   * - V3
     - The full-size frame at 1920 x 1920 with a wall over both eyes and a translucent panel over half of each eye's width. The right eye's transforms are written after the left eye's, about 950 cycles later, so the right eye starts each slice with little more than the head start, and the first misses on the panel's lines make the last slots of the slice's first row late (32 underflow cycles).
     - Medium
     - Fixed on the reduced scene. The binner's layer origin is formed by the transform table on its own multiply-add, which takes 9 of 57 operations per layer and eye out of the setup program, so the right eye is written at 1,675 cycles instead of 1,938. That alone left 5 underflow cycles in the reduced test, because the first row pair misses on most lines and is produced at 0.80 to 0.88 pixels per clock. The read master therefore serves an eye's lanes first for 6,144 cycles after its transforms are written, which lets the eye written last catch up, and the reduced test has no underflow. Serving first the eye with fewer reads outstanding was tried instead and gained nothing (519 background slots against 507). In the full-size frame the right eye still has 8 underflow cycles on some slices (499 background slots, against 5,095 before), so the fault is reduced there but not removed.
     - ``make test-top_full_width``, and ``make test-top_full_frame`` (known failure, outside ``make test``)
   * - V4
     - In the case of V2, after the first row pair fell behind, the rest of the frame showed the background (130,162 of 131,072 slots) while the texel fetch kept the bus 87% busy. The ray generator started every row pair whose first slot had not yet passed, but up to 256 pixels in the skid buffer and 512 in the latency FIFO lay ahead of it and drained at the fetch's rate. Each started pair arrived rows late and was fetched in full only to be discarded.
     - High
     - While the eye is behind, a row pair is skipped whole when the measured flight of the last sampled pair says that its top row would end late. The ray generator judges the pair when it reads the cell lists and again at its first cell, and never issues a cell whose slots have all passed (interface specification, section 14). The flight of a row pair issued in time and finished behind is not taken into use. The frame now keeps 43,765 pixels, against 910, at 78.6% bus occupancy, together with the victim choice of V2.
     - top_uc4_dense_load (pixels kept and background slots reported), top_lanes2_overload, top_underflow, slv_raygen_check (a_drop_not_begun, a_drop_whole_pair), slv_stream_flight_check (a_flight_kept_in_time), stream_out_* (two stalls, the second projected). With the flight of a row pair issued in time kept out once the eye is behind, both eyes are in time again from row 128 in ``make test-top_recovery_stall_data``, ``make test-top_recovery_end_before_pair`` and ``make test-top_recovery_end_after_pair``. Under overload the same change keeps more pixels, for a reason not traced (``make test-top_uc4_dense_load KNOWN_TIMEOUT=900``).
   * - V5
     - Engine stopped, a new display size and grids committed, ENABLE rising after slice 0's boundary, so the next frame is skipped. Frame control opened the pose windows of slices 1 to 3 of the skipped frame, the poses handed over there were lost, and slices 0 and 1 of the produced frame held a pose of an earlier frame, which gave wrong pixels in rows 32 to 63 (``top_ctl_random_s2``).
     - High
     - Frame control keeps one frame state (stopped, skipped, taken, armed, declined, produced), and a window opens only for a frame that is armed or produced, so the rule of section 8.3 of the specification holds by construction.
     - top_ctl_skip_pose_window (a pose on offer in every cycle), top_ctl_random_s2, top_ctl_display_size, frame_ctrl, the scoreboard's check of ``pose_ready`` outside produced windows, slv_frame_ctrl_check (a_ready_in_produced_frame)
   * - V6
     - An immediate take whose work ends inside slice 0's window. The window opened because the frame was armed, but the frame was skipped at the boundary, so the pose handed over was discarded. A take arriving after the window had begun left it closed, and a late pose was counted for a produced frame.
     - Medium
     - Production of an immediately taken frame is decided in the first cycle of its slice 0 window, or at the boundary where POSE_WINDOW is 0 (section 8.2 of the specification). The first take after a core reset is not yet decided this way (``doc/known_issues.rst``).
     - top_ctl_take_in_window, top_ctl_take_near_window, frame_ctrl, slv_frame_ctrl_check (a_ready_for_taken_frame, a_frame_decided), top_ctl_take_in_window_reset
   * - V7
     - The full-size frame. The setup wrote the left eye's transforms at 871 cycles and the right eye's at 1,675, so the right eye's first row pair of a slice competed with the left eye's for the bus with 800 cycles less lead and underflowed (5 cycles, 463 background slots).
     - High
     - Eye space takes the head's axes and the eye's orientation is carried by its grid, so each layer's rotation is formed once for both eyes and both eyes' entries of a layer are written together. Both eyes are written at 1,042 and 1,045 cycles.
     - setup_layers16, setup_layers4, ``make test-top_full_frame`` (no underflow), top_full_width, top_full_width_row800, top_full_width_row928
   * - V8
     - With both eyes written together, the read master's rule that served the eye written last first for 6,144 cycles gave the right eye priority over the left by three cycles, and the left eye's first row pair ended only 95 cycles before its slots at full width.
     - Medium
     - The eye priority is taken out and every requester is served round robin. The smallest margin is 264 cycles against a target of 400 (``doc/known_issues.rst``).
     - axi_read, top_full_width, top_full_width_margin and top_full_width_row928 (known failures on the margin)
   * - V9
     - A texture whose neighbouring texels differ by nearly the full range. A bilinear weight of 8 fraction bits is up to 1/256 off, which moves a 10-bit result by 4 LSB, against the 3 LSB bound on every pixel.
     - Medium
     - Texel positions and weights carry 10 fraction bits through the lane, the texel fetch and the filter (sections 9.5 and 11.2 of the specification).
     - top_geo_texture_sharp, filter_formats, lane_geometry, fetch_default
   * - V10
     - A hit within 1/128 texel of a layer's edge with its LOD within 1/8 of a level boundary. The reference model kept one alternative per layer, so it judged a right pixel wrong by 80 LSB.
     - Low
     - The model keeps every accepted combination of edge and level per layer and blends each.
     - model_alternatives, top_geo_texture_sharp
   * - V11
     - A quad 0.017 x 2^20 m seen from 11.6 m beside its edge, 70 m from its centre. The binner formed each edge plane as the cross product of the edge's two FP32 corners, which cancel on a long edge, and four cells that the quad covers were not listed.
     - High
     - Each edge plane is formed from the edge's midpoint and axis, and the near-plane crossing is taken from the midpoint along the axis.
     - binner_limits (quads swept to the specified size at grazing, edge-on, near-plane and off-axis views), top_limits_wide, binner_limits_unbounded (known failure beyond the transform's accuracy)
   * - V12
     - The full-size frame at POSE_WINDOW 500 and a lead of 4,501 cycles. By the placement rule of section 8.3 of the specification the window can last 501 cycles, and the handshake-to-pixel time can reach 5,002 cycles.
     - Low
     - POSE_WINDOW resets to 400.
     - ``make test-top_full_frame`` (pose to first pixel at most 4,900 cycles in each eye), top_regs (reset value)
   * - V13
     - Each arc pipeline of the binner's range test formed its own copy of a cylinder's eye terms, about 24,700 registers in the block, and the four corner converters were busy about 5% of the time.
     - Low
     - The eye terms are formed once for both arcs, and one converter per axis takes the upper and then the lower row of a grid point. Other pipelines were measured and not shared, because the first-cell time or the 64-cycle cell budget would break.
     - binner_lanes4 (first cell and cell times), binner_busy (pipeline use), ``make synth-slv_binner``, ``make pnr-slv_binner``
   * - V14
     - A quad that passes 0.65 mm from the right eye, whose pixel centres in two cells of the slice meet it only 0.4 to 0.84 mm in front of the eye, nearer than the near plane. The binner left it out of those cells, as section 10.1 of the specification allows, but the reference model took every hit inside the rectangle as a required listing and judged 2,048 right pixels wrong by 409 LSB.
     - Low
     - The model requires a listing only for a hit at z <= -2^-10. Where the eye lies close enough to a layer for a nearer hit, it tests every pixel centre of the cell, and a layer that only nearer hits reach is optional in that cell and in its pixels. An opaque quad that the cell's box corners meet nearer than that is not taken as a certain cull. No change to the design.
     - model_near_plane, top_geo_binner_scene
