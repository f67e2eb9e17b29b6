==================================
Silvester-LCE Microarchitecture
==================================

1. Overview
===========

The engine races the display beam. A slice of 32 rows is set up from the newest head pose a fixed time before the slice is scanned out, and its pixels are produced a few display lines ahead of the stream. One pixel per clock enters and leaves each eye's pipeline. The lanes of an eye work in lockstep on the same pixel, each for a different layer, so four lanes give four layers per pixel at one 2 x 2 quad every four clocks.

The units and their instance counts are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Instances
     - Job
   * - Registers and layer table
     - slv_regs
     - 1 (pclk)
     - APB4 slave, pending and committed copies, interrupt
   * - Configuration crossing
     - slv_cfg_cdc
     - 1
     - Take handshake, active copy, level offsets, counters, events
   * - Frame control
     - slv_frame_ctrl
     - 1
     - Line tracking, take point, slice boundaries, pose window
   * - Slice setup
     - slv_setup
     - 1
     - One pipelined FP32 multiply-add running a fixed program
   * - Transform table
     - slv_xform_table
     - 2
     - Two banks of per-layer transforms per eye, forms the binner's layer origin
   * - Grid fetch
     - slv_grid_fetch
     - 1
     - Ring of three distortion grid rows per eye
   * - Cell binner
     - slv_binner
     - 2
     - Conservative cell tests, culling, drops, lane packing
   * - Ray generator
     - slv_raygen
     - 2
     - Bilinear ray interpolation, quad traversal, row pair skip
   * - Intersection lane
     - slv_lane
     - 2 x LANES_PER_EYE
     - Plane or cylinder solve, level, texel address
   * - Texel fetch
     - slv_texel_fetch
     - 2
     - Tag pipeline, cache slices, latency FIFO, in-order release
   * - AXI read
     - slv_axi_read
     - 1
     - Round-robin read issue, ID routing, error handling
   * - Filter
     - slv_filter
     - 2 x LANES_PER_EYE
     - Texel decode, sRGB, premultiply, bilinear weights
   * - Blend
     - slv_blend
     - 2
     - Back-to-front over, two-pass merge, dither
   * - Stream output
     - slv_stream_out
     - 2
     - Three-row pixel buffer, slot-locked AXI4-Stream, row pair flight

2. Data Flow
============

The pixel path of one eye runs through the ray generator, the lanes, the texel fetch, the filters, the blend and the stream output. The lanes, filters and blend are fixed-latency pipelines that never stall. Stalls occur at three places: the ray generator's issue, which waits for skid buffer credits, the tag stage, which waits for a free victim, and the latency FIFO head, which waits for its fills and for pixel buffer space.

The waits form a chain that ends outside the block, so the pipeline cannot deadlock. The FIFO head waits only for fills already requested, fills need only RREADY, which is never withheld, and the pixel buffer drains at the display's rate or discards late pixels. The tag stage waits for pending counts that fall as the head advances.

3. Timing
=========

The design point is a 2,000 x 1,950 total display at a 351 MHz pixel clock against the 425 MHz core clock. The figures in the following table follow from it.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Display line
     - 2,422 core cycles, 2,325 of them active
   * - Slice of 32 lines
     - 77,490 core cycles
   * - Row pair at one pixel per clock
     - 3,840 cycles against 4,843 of display
   * - Head start of the first row pair
     - 1,515 cycles

The pose-to-pixel budget at MAX_LAYERS 16 is 1,045 cycles of setup as measured (``make test-setup_layers16``), 200 to the first cell list, 700 of pipeline including one cold miss, and the 1,515-cycle head start. The lead must therefore be at least 3,459 cycles (section 8.4 of the specification), and a lead of 4,500 cycles with a pose window of up to 498 cycles keeps the figure within 5,000 cycles, because a window that begins in the line before its boundary can last one cycle longer than POSE_WINDOW and the lead can exceed its nominal value by one cycle (section 8.3 of the specification). The head start holds for a row pair produced at one pixel per clock. At full width the first row pair of a slice misses on most lines and takes up to 4,993 cycles (``make test-top_full_width``). Both eyes' transforms are written within three cycles of each other, so neither eye has more lead than the other.

Frame control keeps one frame state, which records whether the frame of the last slice 0 boundary is produced, skipped or not produced, and whether a take has armed the frame after it. Slice 0's pose window opens only while a frame is armed and the windows of later slices only while the frame is produced, so a stopped or skipped frame takes no pose and counts no late pose. After an immediate take the next frame is held as taken until the first cycle of its slice 0 window, or its slice 0 boundary where POSE_WINDOW is 0. It is armed there if the take's work is done and declined otherwise, and a take that comes after the window has begun declines it at once. The window therefore opens only for a frame that is produced, and a declined frame is skipped at its boundary.

After a core reset frame control knows no V_TOTAL until the immediate take, so it predicts no line start before then and places no window. A line start that was not predicted is decoded one cycle late. Where it starts slice 0's boundary line, the boundary and a window that begins in that line are still counted from it, and a window that begins in an earlier line is not armed. A line start that was not predicted is also remembered until the next slice 0 boundary. A slice 0 window found overdue began before frame control could place it, as after such a line start or a take that raised POSE_WINDOW, so a taken frame declines that frame as if the take had come after the window began. The window stays closed, the frame is skipped at its boundary, and it takes again at its own take point, which arms the frame after it. An immediate take that comes after slice 0's boundary in the blanking skips the frame of that boundary in the same way. After a core reset that boundary can pass before frame control knows V_TOTAL, so a taken frame that reaches line 0 with no slice 0 boundary seen or counting down is skipped as well. The take at once after a core reset counts from the release, but ENABLE reaches frame control only in the fourth cycle after it. A line 0 in those cycles therefore comes after the take, and its frame is skipped.

A take at the take point replaces the active copy while the blanking lines of the old frame are still to come. Frame control therefore holds the old display height from the take point until the next line 0, and uses it for the take point, the abandon one line later and the decode of boundary rows of the old frame, while rows after the next line 0 are decoded with the active copy. The hold goes to both eyes (``frame_eye_size_hold``), and the stream output places lines by the same held height, so the blanking lines below a taller new height leave a finished stream armed for line 0. An immediate take applies the display size at once.

A take at the take point applies its V_TOTAL from the next line 0. Its copy can complete at or after that line 0 only in a frame that raises TIMING_ERROR. The held display height has then already ended, so the new V_TOTAL is loaded in the cycle in which the copy completes, and a copy that completes in the strobe cycle of line 0 is treated the same way. The frame after the take is then produced from its slice 0 boundary with the old copy's slice count, which the frame start replaces with the new one.

Each line is decoded in the four cycles after the line start before it, and a take whose copy completes decodes the next line again with the new copy. A placed window records the slice of its boundary and the number of lines to that boundary's line. It blocks a second window only while each decode still finds that boundary ahead at the expected distance. Where a take has removed or moved the boundary, the window is dropped in the last step of the decode, its timer is stopped and, if it has opened, it is closed. The window of the boundary that the new copy gives is then placed as section 8.3 of the specification describes. A window that is due to open within about five cycles of the copy, or of the first line start after a copy that completes in the last four cycles of a line, can open before it is found stale. It is then closed again, and the frame decision made at its first cycle stands.

A take decided at the take point waits for the frame in production before it asks the crossing for the copy. ENABLE seen low during that wait cancels it, so the armed frame is not produced and the engine stops at the next slice 0 boundary. A take already asked for is left to the crossing, which discards it after an APB reset. ENABLE written again after the reset while the engine still runs arms nothing, so the engine stops at the next slice 0 boundary and takes at once from there, because it is stopped with ENABLE high.

4. Slice Setup
==============

The setup owns one FP32 fused multiply-add and a program held in a constant table, which a committed generator schedules so that independent operations of different layers hide the multiply-add's latency. Per frame, it converts each layer's quaternion to a matrix, inverts the layer pose and folds the texture scale into the rows. Per slice, it converts the head pose to a rotation H and places each eye's origin in world space, H e + h. Eye space has the head's axes, so the rotation A^-1 H of a layer and its scaled rows are the same for both eyes. They are formed once and written to both eyes' entries by one instruction, whose both-eyes bit enables both transform tables, and only the translation is formed per eye. A layer takes 60 operations, 36 of them shared. Head-locked layers read the identity and the eyes' head positions, which the per-frame program keeps beside the head rotation, in place of H and the world origins.

The program always runs the full MAX_LAYERS schedule, so its latency does not depend on the number of enabled layers. The layers are written in order, both eyes' entries of a layer together, and both eyes' transforms are written at 1,042 and 1,045 cycles at MAX_LAYERS 16 (``make test-setup_layers16``).

The binner's record holds the layer's axes and origin in eye space. The origin, o = -B t with B the axes and t the layer-from-eye translation, is needed by the binner alone, so the setup writes t in its place and the transform table forms o on a multiply-add of its own while it stores the entry. Three chains of three steps take 25 cycles after the entry's last word. The generator therefore holds every write of an entry until two cycles after the last write of the same eye's previous entry, so that the entries of one eye arrive one at a time and end at least 25 cycles apart, and it checks both. The scaled transform of the lanes stays on the setup's multiply-add, so the whole layer-from-eye composition is done there.

5. Cell Binning
===============

Each eye has a binner that lists, for every 32 x 32 cell of a slice, the layers that can cover a pixel centre of the cell, by the rule of section 10 of the interface specification. It reads the binner's record of each transform table entry, which holds the layer's axes and origin in eye space in metres (section 4), and the grid's corner tangent pairs.

At the start of a slice every visible layer passes once through a preparation pipeline, one corner phase per clock and four phases per layer. A quad's phase takes two neighbouring corners. It forms the plane through the eye and their edge, projects the first corner and clips the edge at the near plane. Each corner is summed from the origin by multiply-adds, and the step that both corners of the phase share is added first, so that the middle sum is the edge's midpoint M, rounded once. The edge's plane has the normal M x A, where A is the edge's axis signed in the direction of the edge, and the edge is clipped along A from M. Formed from the two corners, the normal of an edge 2^20 m long would be the small difference of products near 2^38 m^2, and the corners' own rounding would exceed the edge's offset from the eye. A cylinder's phase takes one vertical edge of the box around its arc, both of its corners. It projects both corners and clips the vertical edge, the bottom and top edges to the previous phase's corners and, in the last phase, those back to phase 0, so the twelve edges of the box are clipped over the four phases. The record keeps the bounding box of the projected points and up to five half-planes, in fixed point with 18 fraction bits.

The box's half extents and the range test's limits depend only on the layer table. A small pipeline with one reciprocal, four multipliers, one multiply-add and two adders refreshes them for one layer per clock in turn, and a slice waits one full round after a frame start.

Each cell is then tested against every record, one layer per clock. Its corner tangents are converted to fixed point by one converter per axis, the upper row in the cycle after the grid read and the lower row in the next. A cylinder seen from inside its radius also needs the range test, which takes the hit angle and height of every grid point's corner rays in a pipeline of about 100 clocks. Two copies of that pipeline take a grid point's upper and lower rays together, one layer per clock, and run up to six cells ahead of the cell tests. The eye terms of a cylinder (the eye in layer space, r\ :sup:`2` and the offset term of the quadratic) depend on the layer alone and are formed once for both copies (``slv_binner_eye``). While the angle is formed, a third unit tests the rays against the vertical plane that touches the cylinder at the upper ray's hit, both the grid point's own plane and the one kept from the grid point to its left, so the height bound adds no latency. It holds one hit per layer for the next grid point. On the shared transform table port the preparation goes first and the range pipelines take the remaining reads.

The binner's latencies at MAX_LAYERS 16 are given in the following table, as printed by ``make test-binner_lanes4``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Budget (cycles)
     - Measured (cycles)
   * - First cell listed after the eye's transforms, mixed layers
     - 200
     - 157
   * - First cell listed with sixteen cylinders
     - 200
     - 183
   * - One cell
     - 64
     - 37

The share of cycles in which each pipeline takes an input over full-width slices (1,920 pixels, four slices of 60 cells) at MAX_LAYERS 16 is given in the following table, as printed by ``make test-binner_busy``. The extent unit takes a layer every cycle.

.. list-table::
   :header-rows: 1

   * - Pipeline
     - Sixteen cylinders seen from inside
     - Sixteen random layers
     - Sixteen opaque quads
   * - Preparation
     - 2.8%
     - 2.8%
     - 2.0%
   * - Range test arcs and tangent plane
     - 42.3%
     - 16.1%
     - 0.0%
   * - Corner conversion
     - 5.3%
     - 5.4%
     - 3.8%
   * - Cell test
     - 41.6%
     - 42.1%
     - 59.3%
   * - Packing
     - 2.6%
     - 2.6%
     - 1.9%
   * - First cell, worst cell (cycles)
     - 183, 36
     - 156, 36
     - 172, 52

The preparation, the range test and the cell test are idle more than half the time but are not shared over two clocks, because their work comes in bursts. At half rate the preparation and the range test would delay the first cell past its budget of 200 cycles, and the cell test would need more than 64 cycles for a cell of sixteen opaque quads, each of which is tested twice. The packing unit's stages each do different work, so it has no unit to share.

The box is loose where the arc is wide, because it bounds the sine and cosine of the half angle by their series. In ``make test-binner_outside``, 463 of the 1,720 cell listings of cylinders seen from outside (26.9%) covered no pixel centre of the cell.

The range test is tight for a wall seen from inside. In ``make test-binner_lanes4``, a wall of 3 radians on a radius of 2 m, seen from 0.7 m off its axis and above its rim in twelve views, was listed in 135 of 384 cells, of which 128 had a pixel centre that hit it.

The quad listing is conservative up to the specified size of 2^20 m as far as the layer record's FP32 values allow. With M and A, the offset of an edge from the eye carries a rounding error of about 2^-24 of the eye's distance from the layer origin, and the near-plane line one of about 2^-14 of that distance in tangent. In ``make test-binner_limits``, 256 quads up to 2^20 m, seen facing, grazing and edge-on, from the near plane out to 2^21 m and in or far off the view, were listed in every cell that a pixel centre hits. The test sets aside draws whose eye lies closer to an edge line than 2^-10 of its distance from the origin, closer to the plane than 2^-20 of it, or within 1/8 m of the plane and more than 1 m from the origin, where the transform's own accuracy moves the quad by more than the margin. There the listing can miss cells (``doc/known_issues.rst``).

6. Clock Crossing
=================

The take of the configuration, the counter reads and the events cross between ``pclk`` and ``clk`` through four-phase request and acknowledge handshakes. Multi-bit data is held stable by its sender while the other side samples it once. The committed copy and a counter's value are held from before the request until the acknowledge, and the counter index is registered at least one ``pclk`` cycle before the request rises and held until the acknowledge falls. Every data path between the two clocks has a maximum delay of about one core period in the constraints.

Each side sees the other side's reset as an alive level, which reaches it only through a synchronizer on the receiving clock that the other reset does not clear. Anything that gates a load or ``apb_pready`` is derived from state that changes only on its own clock's edge. The requesting half of an event pair is reset by ``rst_n`` and, from about three core cycles after ``presetn`` falls, by the synchronized APB reset, and it launches nothing while the APB side is down. Its acknowledging half delivers each event through a synchronizer that ``presetn`` alone resets. In every pair the acknowledging half is held in reset by either reset, so that it cannot answer a request that a reset has withdrawn, which the requester would take as the answer to its next request. The requester withdraws its request when it sees the other side in reset. Events cross with a handshake rather than a toggle, because a toggle left at one by a reset of one side alone would raise a false event.

ENABLE crosses to the core through a synchronizer that ``rst_n`` alone resets, and the core sees it high only while the synchronized APB alive level is high as well. That level is low for at least one core cycle at every APB reset, however short, and rises again only once both ENABLE stages hold samples taken after ``presetn`` fell, so the core never sees an ENABLE written before the reset. The take reads the same alive level, so ENABLE and the take's discard change together, and only on clock edges. The counter read answers no request that stands across a core reset until it has seen that request low, so a value already on its way to ``pclk`` is never reloaded under it.

A take is accepted only if the acknowledge stays high for seven core cycles after the capture, four for the acknowledge and three for the alive level's synchronizer. An APB reset during the capture therefore discards the copy instead of displaying a configuration whose fields were partly reset. An APB reset seen while the request still waits for its acknowledge discards the take as well, because the register side answers the standing request once its reset ends, with the committed copy at its reset values.

The library also holds a pulse synchronizer (``slv_sync_pulse``) and a single-port RAM (``slv_ram_1rw``), which the block does not use. ``slv_sync_pulse`` gives one destination pulse of one cycle for each source pulse, at most STAGES + 1 destination cycles after it. Source pulses less than two destination cycles apart may merge or be lost, and both sides must be reset together, because a reset of one side alone gives one false pulse. ``slv_ram_1rw`` returns the word of a read (``en`` high, ``wr_en`` low) after the next clock edge, and ``rd_data`` holds otherwise.

7. Texel Fetch
==============

Each lane owns a cache slice of whole 128-byte lines, split into four banks by texel column and row parity, so the four texels of any footprint come from four different banks. A quad's lines are looked up one per clock per lane over a pipelined tag stage. Each line keeps a count of pending samples. A lookup adds the number of the quad's pixels that use the line, and a sample subtracts one after its bank read. A miss takes a victim whose count is zero and which has no fill in flight, and among those the line whose last lookup is oldest. Each line has a 3-bit age that a lookup clears and that steps, saturating at 7, once every SLICE_LINES / 8 fills of the slice. The victim register takes the lowest line of the oldest age present. Fills are released in request order when their last beat is written. Every sample carries the sequence number of the newest fill it waits for, and the latency FIFO head leaves when every lane has released that fill.

The fill and release protocol and the tag pipeline are model-checked (``make model``). The models are small: one lane with two lines, three addresses, a latency FIFO of three samples and lines of two beats, with data abstracted to the line address. They leave out the other lanes, interleaving across IDs, invalidation at the take point and the bank reads. The models check that no line is evicted or refilled while samples are pending, that a sample reads its own line after its fill, that fills are released once and in order, that counts never fall below zero, and that the pipeline cannot deadlock. Three rules of the design came from their counterexamples, and each is listed with its test in the design review table:

- A hit on a line with no fill in flight waits for no fill and carries the current release count. A sample that carried the number of the line's old fill deadlocked once the release count had lapped it. The sequence numbers must also span twice the number of fills that can be issued while a sample waits in the latency FIFO.
- The victim register, computed from registered state, must skip a line that the allocating stage hits in the same cycle. Otherwise a line is evicted with a sample pending. The register skips the line that stage 2 hits even while the stage is held, so that the advance, which gathers the stalls of every lane, does not feed the age comparison. A one-hot copy of the register feeds the comparison and the allocation, so that no decoder leads them.
- A compare-stage hit on the line that the allocating stage evicts in the same cycle must become a miss, in addition to the bypass that turns a miss into a hit for a line allocated ahead.

The caches are invalidated at each take point once the previous frame's samples and fills have drained, so an image rewritten in memory between frames is read again.

The lanes' fills and the grid fetch share one AXI4 read master and are served round robin. Each requester is taken into a two-entry queue of its own, whose ready is the queue's fill state, so no requester valid and no ARREADY reaches a ready in the same cycle. The queue heads are arbitrated into the address register, so a request reaches ARVALID two cycles after its handshake, and a requester that asks every cycle is still taken every cycle. Both eyes' transforms are written together, so the eyes start each slice's first row pair at the same time and share the bus and the read limit evenly.

8. Level Selection
==================

The level is the LOD rounded up, not to nearest, so that the texel density stays at or below one texel per pixel. At four layers per pixel on both eyes this keeps the full-load demand at about 80% of the bus. Software that prefers sharper text can set a negative LOD bias, which trades bandwidth for detail. On a cylinder, derivatives are taken only between pixels that hit the same surface, near or far, so the pixels at an arc's opening keep their own detail.

The lane scales the texel coordinates to the level in fixed point with 20 fraction bits and rounds the footprint's position to 10 fraction bits. The fractions travel with the sample through the skid buffer and the latency FIFO. The filter forms the weights 1024 - f and f with 11 bits, so that a weight of one is exact, and keeps 24 fraction bits of the weighted sum before scaling it to the 16-bit linear output.

9. Output Stream
================

The stream is locked to the display's slots. While no frame is in production, and in every line that it does not place once a take has placed it, the stream counts the display's own line width from its transfers, and offers beats ahead only within it, after the display has asked for the line's first slot. Before that first placement after a core reset it answers each TREADY alone, because a line that the display served late would give a wrong width. A line that the display begins with TREADY still high from the line before is not measured either, and an armed stream offers it no filler ahead, which could otherwise stay queued into line 0. A mode change with the engine stopped then leaves no beat on the port for a line that the display does not show, which would otherwise reach slot (0, 0) of the next produced frame. A display still in a taller mode than the active copy finds one background beat per cycle in the copy's blanking lines. For the same reason an armed stream prepares the first pixels of a produced frame only in a blanking line of the active copy that follows a line without TREADY. A display still in a taller mode after an immediate take asks for slots in the copy's blanking, and its active lines run on from line 0 without a gap. After an underflow cycle, the stream offers the background for that slot and for each following slot whose pixel is still missing, one per clock, until a slot's pixel is present when it is reached. A whole missing row therefore takes one clock per slot and never overruns its line.

Up to 256 pixels in the skid buffer and 512 in the latency FIFO lie between the ray generator and the stream. When the texel fetch falls behind the display, this backlog drains at the fetch's rate, so a row pair whose first slot has not yet passed when it is started can still arrive rows too late. A skip that only compares the pair with the stream's next slot therefore lets the engine produce, fetch and discard pair after pair. In ``make test-top_uc4_dense_load`` that rule lost the whole frame after the first late row pair, with 910 of 131,072 pixels kept and the bus 87% busy.

The stream therefore measures the flight of one row pair at a time (``slv_stream_flight``), from the pair's first pixel at the ray generator to the last pixel of its top row at the texel fetch head, in slots that the stream decided meanwhile. That span holds both the backlog ahead of the pair and the pair's own production. While the eye is behind, the skip slot is the next slot advanced by that flight less W - 1 slots, and the ray generator skips a pair whose first slot comes before it. The walk judges the pair when it reads its cell lists, and the issue stage judges it again at the first cell, because up to four cells wait in the record queue between the two. The issue stage also drops, unissued, any cell whose slots have all passed. The walk also releases the cell list bank of a slice whose remaining row pairs have all passed, and the binner may then finish listing that slice into the released bank, which nothing reads before the next slice start on it.

The projection applies only while the eye is behind. An eye that is ahead holds pixels at the latency FIFO head until their row is within three rows of the stream, so its flights are long although no pixel is late, and projecting them would skip pairs that are on time. A pair is always skipped whole, and a cell is dropped only once its slots have passed, so that no hole opens ahead of the stream. The issue stage therefore begins a record only in the cycle after its late and skip flags were formed. The pixel buffer tracks each row as the run of adjacent columns written last, and a write that jumps past some columns starts a new run. A hole ahead of the stream then costs the background in its own slots and in the unread slots of the run before it, and the buffer never shows the older row that its locations still hold.

A row pair issued while the eye is in time and finished while it is behind does not replace the flight in use. Such a pair was caught by whatever put the eye behind, typically a memory stall, and its flight lasts as long as the stall. Projected after the stall, that flight skipped the row pairs near the stream and let the ray generator begin the next kept pair rows before its slot. The pair then waited at the latency FIFO head for its rows to come within reach of the stream, so its own flight came out nearly as long as the projection, and the eye kept skipping. In ``make test-top_recovery_stall_data`` the left eye was in time again only from row 172. Keeping the flight measured in time limits the skip after a stall to the eye's lead before it, at most 5 W + 768 slots, and the next row pair issued while behind measures the backlog that is left.

10. Budgets
===========

Bandwidth is the binding limit at full load. At one texel per pixel a 4 x 8 tile serves three consecutive row pairs, so a line is fetched once only while the slice holds the lines of a whole row of its layer, two tile rows deep. A 64-line slice does this for a layer footprint up to 256 texels wide, which covers the 256 x 256 display of the full-load test. At 1920 x 1920 a full-width layer is fetched about three times over, so the bus sustains about three such layer-eyes, a property of the cache size that the requirements set.

A rolled layer's row pair crosses more tiles, because a tile is half as tall as it is wide. Section 12.2 of the specification gives the lines that a row pair touches and the measured reads per line. At 0.87 texels per pixel across 256 pixels a row pair touches 42 lines unrolled and 72 lines at 45 degrees, so a 64-line slice holds a row pair and the lines kept for the next one only up to a roll of about 16 degrees. Beyond it the slice cannot keep most lines from one row pair to the next, and each line is read 3 to 4 times. A victim taken as the lowest free line, as before the age was added, reread each line 1.8 times even unrolled (the test of ``make test-fetch_default`` run with the previous tag pipeline), because it tends to evict a line soon after the row pair releases it, and those lines are the first that the next row pair needs.

The scene of ``top_uc4_dense_load`` puts four layers rolled 0, 15, 30 and 45 degrees over both eyes at 0.87 texels per pixel. Read once, its texels need 4 x 0.75 x 4 = 12 bytes per pixel, or 6,144 bytes for the two eyes in an active line of 288 cycles, which is two thirds of the 9,216 bytes that the bus carries. The rereads of the two layers rolled past the limit take the demand past the bus. The test therefore stays a known failure with the age-based victim, and the limit is stated in the specification.

The RAMs of one eye at the default parameters are listed in the following table.

.. list-table::
   :header-rows: 1

   * - RAM
     - Organisation
     - Bits
   * - Cache banks
     - 16 banks of 128 words x 128 bits, 1R1W
     - 262,144
   * - Latency FIFO
     - 512 pixels x 342 bits, 1R1W
     - 175,104
   * - Pixel buffer
     - 3 x 1920 pixels x 30 bits, 1R1W
     - 172,800
   * - Transform table
     - 2 banks x 16 layers x 24 FP32 words
     - 24,576
   * - Grid ring
     - 3 rows x 61 points x 64 bits
     - 11,712
