=========================================
Silvester-LCE Interface Specification
=========================================

1. Function
===========

Silvester-LCE composites up to MAX_LAYERS quad and cylinder layers per eye into two raster streams. Every output pixel is computed from its own lens-distorted view ray. Each layer that can cover the pixel is intersected along that ray, its texture is sampled from one mip level of its own chain, and the samples are blended back to front in linear light over a background colour. The head pose is sampled once per slice of 32 rows, a fixed time before the slice is scanned out.

The block has two clock domains. The core clock ``clk`` runs everything except the register file, which runs on ``pclk``. The clocks are asynchronous to each other, and each domain has its own active-low asynchronous reset.

The build parameters are given in the following table.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default
     - Effect
   * - MAX_LAYERS
     - 4 to 16
     - 16
     - Layer table entries
   * - LANES_PER_EYE
     - 2 to 4
     - 4
     - Layers intersected per pixel and clock
   * - CACHE_KIB
     - 8 to 64
     - 32
     - Texel cache of each eye
   * - MAX_WIDTH
     - 256 to 1920
     - 1920
     - Largest display width

2. Ports
========

The ports of ``slv_top`` are listed in the following table. Types named ``slv_*`` are defined in ``rtl/slv_pkg.sv``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Domain
     - Description
   * - clk, rst_n
     - in
     - 1
     - clk
     - Core clock and its active-low asynchronous reset
   * - pclk, presetn
     - in
     - 1
     - pclk
     - APB clock and its active-low asynchronous reset
   * - apb_paddr
     - in
     - 13
     - pclk
     - APB4 byte address
   * - apb_psel, apb_penable, apb_pwrite
     - in
     - 1
     - pclk
     - APB4 control
   * - apb_pwdata, apb_prdata
     - in, out
     - 32
     - pclk
     - APB4 data
   * - apb_pstrb
     - in
     - 4
     - pclk
     - Write byte strobes
   * - apb_pprot
     - in
     - 3
     - pclk
     - Ignored
   * - apb_pready, apb_pslverr
     - out
     - 1
     - pclk
     - APB4 wait and error
   * - irq
     - out
     - 1
     - pclk
     - Level interrupt, OR of enabled status bits
   * - pose_valid, pose_ready
     - in, out
     - 1
     - clk
     - Pose handshake
   * - pose_data
     - in
     - 224
     - clk
     - ``slv_pose_t``: quaternion x, y, z, w then position x, y, z, FP32 each, x of the quaternion in the top word
   * - disp_line_start
     - in
     - 1
     - clk
     - One-cycle strobe at the start of every line, blanking included
   * - disp_line_index
     - in
     - 12
     - clk
     - Index of the line that starts, valid with the strobe, 0 for the first active line
   * - axi_ar*
     - out/in
     - 
     - clk
     - AXI4 read address channel: arid 4, araddr 40, arlen 8, arsize 3, arburst 2, arlock, arcache 4, arprot 3, arqos 4, arvalid, arready
   * - axi_r*
     - in/out
     - 
     - clk
     - AXI4 read data channel: rid 4, rdata 256, rresp 2, rlast, rvalid, rready
   * - left_t*, right_t*
     - out/in
     - 
     - clk
     - AXI4-Stream per eye: tdata 32, tvalid, tready, tuser 1, tlast

The block has no write channels. AXI write signals are absent and the interconnect must tie them off.

3. Resets
=========

Each reset may be asserted asynchronously and must be released synchronously to its own clock.

A core reset (``rst_n`` low) clears all core state (caches, FIFOs, transform tables and counters) and returns the active configuration to the reset values of the registers. While ``rst_n`` is low, ``pose_ready``, ``axi_arvalid``, ``axi_rready``, ``left_tvalid`` and ``right_tvalid`` are low and the core accepts no transfer. The memory slave and interconnect must be reset with the core, as AXI requires. The register file keeps its contents. After the reset ends, the core fetches the committed configuration at once (section 7.3) and resumes with the first frame that it can produce whole (section 8.2).

An APB reset (``presetn`` low) returns every register, the pending copy and the committed copy to their reset values, which clear ENABLE. ``apb_pready`` is high and no transfer completes while ``presetn`` is low. The core is not reset. It finishes the frame in production and then stops, because ENABLE has fallen. A take that has not held its captured copy for five cycles when ``presetn`` falls is discarded (section 7.3).

Both clock-domain crossings use four-phase request and acknowledge handshakes. A requester raises a new request only after the synchronized acknowledge of the previous one has fallen, so a reset of either side alone returns both sides to idle. An access in the first cycle after either reset ends is served normally.

4. Number Formats and Conventions
=================================

All geometry is IEEE 754 single precision (FP32). Arithmetic rounds to nearest even and flushes subnormal inputs and results to zero. Lengths are in metres.

Spaces are right-handed with x to the right, y up, and z toward the viewer, so a view looks along -z. A pose is an orientation quaternion (x, y, z, w) of unit length and a position. The pose of A in B maps a point of A's space into B's space, p_B = R(q) p_A + t, with the usual rotation matrix of a unit quaternion. The head pose on the pose port is the head's pose in world space. Eye space has the axes of head space and its origin at the eye, whose position in head space the eye position registers hold. An eye's own orientation, such as a canted display's, is carried by the ray directions of its distortion grid (section 6.2). A world-locked layer's pose is given in world space and a head-locked layer's pose in head space.

A pixel ray is given by its tangent pair (x, y). Its direction in eye space is (x, y, -1).

Pixel (c, r) has its centre at (c + 0.5, r + 0.5) in display coordinates, with c the column from the left and r the row from the top.

5. Registers
============

5.1 Map
-------

The global registers are listed in the following table. Registers marked S are shadowed (section 7): software writes the pending copy, reads return the pending copy, and the core uses the active copy. Unlisted offsets below 0x1000 and layer entries at or above MAX_LAYERS are unmapped.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x534C5601
     - Block identifier
   * - 0x004
     - CTRL
     - RW
     - 0
     - [0] ENABLE, not shadowed
   * - 0x008
     - COMMIT
     - WO
     - 0
     - [0] write 1 to copy the pending copy into the committed copy; reads return 0
   * - 0x00C
     - STATUS
     - RO
     - 0
     - [0] CORE_READY (core out of reset), [1] RUNNING (from slice 0's boundary of a produced frame until the next slice 0 boundary that starts no produced frame), [2] TAKE_BUSY (a take is reading the committed copy)
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - Sticky event bits, section 5.3
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - One enable per IRQ_STATUS bit
   * - 0x020
     - DISPLAY_SIZE
     - RW S
     - 0x0100_0100
     - [11:0] W, [27:16] H, active pixels and lines, multiples of 32
   * - 0x024
     - V_TOTAL
     - RW S
     - 0x12C
     - [11:0] total lines per frame
   * - 0x028
     - LEAD_LINES
     - RW S
     - 2
     - [7:0] lines of lead before a slice
   * - 0x02C
     - LEAD_CYCLES
     - RW S
     - 0
     - [15:0] core cycles of lead after that line start
   * - 0x030
     - POSE_WINDOW
     - RW S
     - 400
     - [15:0] pose window length in core cycles
   * - 0x034
     - BACKGROUND
     - RW S
     - 0
     - [29:0] background colour, same layout as TDATA
   * - 0x040, 0x044
     - GRID_BASE_LEFT_LO, _HI
     - RW S
     - 0
     - LO [31:7] address bits 31:7, HI [7:0] address bits 39:32
   * - 0x048, 0x04C
     - GRID_BASE_RIGHT_LO, _HI
     - RW S
     - 0
     - As for the left eye
   * - 0x070 to 0x078
     - EYE_POSITION_LEFT
     - RW S
     - 0
     - Three FP32 words: position x, y, z of the eye in head space
   * - 0x090 to 0x098
     - EYE_POSITION_RIGHT
     - RW S
     - 0
     - As for the left eye
   * - 0x100 to 0x124
     - Counters
     - RO
     - 0
     - Section 5.4
   * - 0x1000 + 64 n
     - LAYER n
     - RW S
     - 0
     - Section 5.2

Writes honour ``apb_pstrb`` byte by byte, and ``apb_paddr[1:0]`` is ignored. A write to a read-only register or an access to an unmapped offset completes with ``apb_pslverr`` high and changes nothing. Bits not listed read as zero and ignore writes. A write to COMMIT with bit 0 clear, or with byte lane 0 disabled, does nothing and is never held. A write of 1 to COMMIT waits while a take reads the committed copy (section 7.2), and a read of a counter waits until its value has crossed (section 5.4). Every other access completes without wait states.

5.2 Layer Entry
---------------

Each layer entry holds 16 words, listed in the following table. Words 14 and 15 are reserved, read as zero and ignore writes.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - 0x00
     - CTRL
     - [0] ENABLE, [1] CYLINDER, [2] HEAD_LOCKED, [3] EYE_LEFT, [4] EYE_RIGHT, [5] STRAIGHT_ALPHA, [6] USE_ALPHA, [9:8] FORMAT, [19:16] LEVELS, [31:24] LOD_BIAS
   * - 0x04 to 0x10
     - ORIENTATION
     - Quaternion x, y, z, w, FP32
   * - 0x14 to 0x1C
     - POSITION
     - x, y, z, FP32
   * - 0x20
     - SIZE_A
     - Quad width, or cylinder radius
   * - 0x24
     - SIZE_B
     - Quad height, or cylinder central angle in radians
   * - 0x28
     - SIZE_C
     - Cylinder aspect ratio (arc length over height), unused for quads
   * - 0x2C
     - TEX_BASE_LO
     - [31:7] texture base address bits 31:7
   * - 0x30
     - TEX_BASE_HI
     - [7:0] texture base address bits 39:32
   * - 0x34
     - TEX_SIZE
     - [12:0] level 0 width W0, [28:16] level 0 height H0, 1 to 4096 each

A quad's width and height must be positive and at most 2^20 m. The cell listing of a wider quad is not specified.

FORMAT is 0 for RGBA8, 1 for RGBA8 with sRGB-encoded colour, 2 for RGB10A2, and 3 is reserved (treated as RGBA8). LEVELS is the number of mip levels, 1 to 13. A value of 0 is treated as 1, and 14 or 15 as 13. LOD_BIAS is a two's complement number with 4 fraction bits. A layer is shown to an eye only if ENABLE and that eye's bit are set. A higher layer index has higher priority and is composited in front.

5.3 Interrupts
--------------

The IRQ_STATUS bits are set by the events in the following table and cleared by writing one. An event sets its bit at most 10 clk cycles plus 15 pclk cycles after the core cycle in which it occurs, or 2 clk cycles plus 6 pclk cycles when no earlier event of the same bit is still crossing. An event that sets its bit in the pclk cycle of the clearing write keeps the bit set. ``irq`` is registered and is high, one pclk cycle later, while any bit is set in both IRQ_STATUS and IRQ_ENABLE.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Event
   * - 0
     - FRAME
     - A take point copied a new configuration
   * - 1
     - LATE_POSE
     - A boundary passed with no pose in its window
   * - 2
     - LATE_SLICE
     - A boundary passed whose setup could not start at once
   * - 3, 4
     - DROP_LEFT, DROP_RIGHT
     - A cell kept four layers and dropped more
   * - 5, 6
     - UNDERFLOW_LEFT, UNDERFLOW_RIGHT
     - A slot of that stream was filled with the background
   * - 7
     - AXI_ERROR
     - A read completed with SLVERR or DECERR
   * - 8
     - TIMING_ERROR
     - Slice 0's boundary came before the take's work was done
   * - 9
     - PROTOCOL_ERROR
     - An R beat arrived on an ID with no read outstanding
   * - 10
     - TAKE_DISCARDED
     - A configuration copy was discarded because the APB side was reset during it

5.4 Counters
------------

The counters are 32 bits, live in the core domain, wrap at 2^32 and are cleared only by a core reset. A read holds ``apb_pready`` low until the value has crossed from the core. A read while the core is in reset completes at once with zero. The counters are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Offset
     - Counter
     - Increment
   * - 0x100
     - FRAMES
     - One per take point that copied a configuration
   * - 0x104
     - LATE_POSES
     - One per boundary with no pose in its window
   * - 0x108
     - LATE_SLICES
     - One per boundary whose setup could not start at the boundary
   * - 0x10C, 0x110
     - DROPS_LEFT, DROPS_RIGHT
     - One per layer dropped, per cell and slice
   * - 0x114, 0x118
     - UNDERFLOW_LEFT, UNDERFLOW_RIGHT
     - One per slot filled with the background while a frame is in production
   * - 0x11C
     - AXI_ERRORS
     - One per read that returned SLVERR or DECERR
   * - 0x120
     - TIMING_ERRORS
     - One per frame whose slice 0 boundary came before the take's work was done
   * - 0x124
     - PROTOCOL_ERRORS
     - One per R beat discarded for an ID with no read outstanding

6. Memory Layouts
=================

6.1 Textures
------------

A texel is one 32-bit little-endian word. RGBA8 holds R in bits 7:0, G in 15:8, B in 23:16 and A in 31:24. RGB10A2 holds R in bits 9:0, G in 19:10, B in 29:20 and A in 31:30.

Each mip level is stored as tiles of 4 rows by 8 texels, 128 bytes each, in tile-row order. Texel (x, y) of a tile is at byte 32 (y mod 4) + 4 (x mod 8), so one tile row is one 32-byte beat. Level L has width W_L = max(1, W0 >> L) and height H_L = max(1, H0 >> L), and holds T_L = ceil(W_L / 8) tiles per row and ceil(H_L / 4) tile rows. Level 0 starts at the texture base, which is 128-byte aligned, and level L + 1 starts right after level L. The line (128-byte unit) that holds texel (x, y) of level L is

    line = base / 128 + O_L + floor(y / 4) T_L + floor(x / 8),  with O_0 = 0 and O_(L+1) = O_L + T_L ceil(H_L / 4).

6.2 Distortion Grids
--------------------

Each eye has a grid of P = W / 32 + 1 points per row and H / 32 + 1 rows. Point (i, j) is the tangent pair in eye space (section 4) of the ray through display position (32 i, 32 j), a pixel corner, so the grid holds the eye's orientation in the head as well as the lens. It is stored as two FP32 words, x then y, at byte GRID_BASE + j S + 8 i, where the row pitch S = 128 ceil(P / 16) bytes. GRID_BASE is 128-byte aligned.

The ray of pixel (c, r) in the cell of points (i, j) to (i + 1, j + 1), i = floor(c / 32) and j = floor(r / 32), is the bilinear interpolation of the four corner tangent pairs with weights a = (c - 32 i + 0.5) / 32 and b = (r - 32 j + 0.5) / 32:

    ray = (1 - a)(1 - b) g(i, j) + a (1 - b) g(i + 1, j) + (1 - a) b g(i, j + 1) + a b g(i + 1, j + 1).

7. Configuration Copies
=======================

7.1 Copies
----------

Shadowed registers have three copies. Software writes the pending copy. A write of 1 to COMMIT copies the whole pending copy into the committed copy in one pclk cycle. The core copies the committed copy into its active copy at each take point. A core reset returns the active copy to the reset values of section 5. ENABLE is not shadowed and crosses to the core as a synchronized level.

7.2 Commit During a Take
------------------------

While a take is reading the committed copy (STATUS.TAKE_BUSY), a write to COMMIT is held with ``apb_pready`` low until the take has finished, and then completes. The take therefore sees either the whole old committed copy or the whole new one. Writes to the pending copy are never held.

7.3 Take
--------

A take requests the committed copy through the four-phase handshake, captures it, and keeps the request up until the acknowledge has been seen high for seven further core cycles. An APB reset that falls before the capture or within the first five of those cycles discards the captured copy, raises TAKE_DISCARDED, and no frame starts from it. A later APB reset lets the take complete with the copy captured before it. A take asked for while the APB side is in reset, or after an APB reset before ENABLE is seen high again, is discarded in the same way, so no take completes from a committed copy that an APB reset wrote after the ENABLE rise that caused the take. A take that succeeds replaces the active copy, raises FRAME and increments FRAMES.

Takes occur at these times:

- At the take point of every frame while ENABLE is high (section 8.2).
- At once when the core leaves reset with ENABLE high, and at once whenever the engine is stopped with ENABLE high. ENABLE written after an APB reset is a new request, so an engine that stops with ENABLE high after such a reset takes the committed copy as it then stands, which holds the reset values if software has committed nothing since.

The engine is stopped after a core reset, after a take that is discarded while no frame is in production, from the take point of a skipped frame at which ENABLE is low, and from slice 0's boundary of a frame that no take armed.

At an immediate take, the display size and V_TOTAL apply at once. At the take point of a running engine, a new display size and V_TOTAL apply from the next line 0, because the lines before it still belong to the old frame. If the take's copy completes at or after that line 0, which happens only in a frame that raises TIMING_ERROR, they apply when the copy completes.

8. Frame Timing
===============

8.1 Lines and Slices
--------------------

The display timing input strobes every line start with the line index, so the core knows its place in the frame at the first strobe after a reset. The strobe of an active line comes no later than the TREADY of the line's first slot, and may come in the same cycle. Lines 0 to H - 1 are active and lines H to V_TOTAL - 1 are blanking. A line of the display lasts N_L core cycles (measured by the core between strobes, for the model the display's own line length).

Slice k covers rows 32 k to 32 k + 31, k = 0 to H / 32 - 1. Its boundary is the core cycle LEAD_CYCLES cycles after the start of line (32 k - LEAD_LINES) mod V_TOTAL. Slice 0's boundary therefore falls in the previous frame's blanking. LEAD_LINES must be at least 1 and less than V_TOTAL - H, and LEAD_CYCLES must be less than the length of 32 lines.

8.2 Take Point and Frame Start
------------------------------

The take point of a frame is the start of line H of the previous frame, or the moment the previous frame has been fully produced if that is later. A skipped frame has its take point at line H, and the take there arms the frame after it. The take's work is the copy, the per-frame setup program and the fetch of grid rows 0 to 2. It takes at most T_TAKE = 3,000 core cycles at the default parameters and a memory latency of up to 425 cycles.

If the previous frame is still being produced at its take point plus one line, its remaining row pairs are abandoned and their slots are filled with the background and counted as underflow.

If slice 0's boundary comes before the take's work is done, TIMING_ERROR is raised and counted, and slice 0's setup starts when the work is done. Software avoids this with (V_TOTAL - LEAD_LINES - H) N_L + LEAD_CYCLES >= T_TAKE.

After an immediate take (section 7.3), the engine produces the frame that begins at the next line 0 if the take's work is done before the first cycle of that frame's slice 0 pose window (section 8.3), or before slice 0's boundary where POSE_WINDOW is 0, and otherwise the frame after it. The window is placed with the POSE_WINDOW of the take's own copy, so a take that raises POSE_WINDOW can find that window already begun. The take after a core reset counts from the release of the reset, so a line 0 that the core sees within its first four cycles after the release comes after the take, and its frame is skipped. The decision is therefore made before the window opens, so that the window opens only for a frame that is produced. Slots of frames that the engine does not produce are filled with the background and are not counted as underflow.

8.3 Pose Window
---------------

``pose_ready`` is high in the POSE_WINDOW cycles that end at each boundary, the cycles b - POSE_WINDOW to b - 1 for a boundary at cycle b, and low in the boundary cycle and between windows. The last cycle of every window is exactly b - 1, except for a window whose boundary a take removes or moves after the window has opened, which closes at once. A window that begins at or after the start of its boundary's own line (POSE_WINDOW at most LEAD_CYCLES) is counted from that line start, so its first cycle is exactly b - POSE_WINDOW. The first cycle of a window that begins earlier is placed as given below. Each handshake in the window overwrites the pending pose. At the boundary the newest pending pose becomes the slice pose. A pose offered after the window has closed waits for the next window. If no handshake came in the window, the previous slice pose is held, LATE_POSES is incremented and LATE_POSE is raised. Before the first pose after a core reset, the slice pose is the identity. The window opens only for slices of a frame that the engine produces, so nothing is counted as a late pose while the engine is stopped or skips a frame.

A window that begins before its boundary's own line start must open before the core has seen the line starts that fix cycle b. Its first cycle is therefore placed from the line lengths already measured, and cannot be exact when line lengths differ. Every line must last N_S or N_S + 1 core cycles, as it does when the pixel clock is not a divisor of the core clock and the strobe reaches the core after a fixed number of cycles. The core takes N_S as the shortest line it has measured since its reset, and a line more than one cycle longer than N_S is taken as new display timing, so its length becomes N_S. The window is counted from the start of the line in which it begins, j line starts before the boundary, where j is the smallest number for which j N_S is at least POSE_WINDOW - LEAD_CYCLES. It opens LEAD_CYCLES - POSE_WINDOW + j N_S cycles after that line start. Each of the j lines that lasts N_S + 1 cycles moves the first cycle one cycle earlier, so the window lasts POSE_WINDOW to POSE_WINDOW + j cycles. A window of one cycle at LEAD_CYCLES 0, for example, is high in the last cycle or the last two cycles of the line before its boundary.

Each line start takes j and the offset from N_S as it stood after the start of the line two lines earlier. The window opens in the first line after the previous boundary's line whose distance in lines to its boundary is at most j, at the offset where the distance equals j and in the strobe cycle where it is less, so that exactly one window opens before each boundary. A distance below j arises only where j has grown between two line starts, as it does when N_S falls. Until the core has measured a line of the shorter length, each line of that length among the j lines moves the first cycle one cycle later. Where the strobe of slice 0's boundary line was not predicted, as after a core reset, the boundary is still counted from it, and a window that begins in that line is placed from it. A window that begins earlier is then not known, and that frame is skipped.

The time from the latched handshake to the first pixel slot of its slice is at most POSE_WINDOW + j plus the lead, with j = 0 for a window that begins in its boundary's own line, and does not depend on the number of layers. Software keeps that sum within 5,000 cycles, and POSE_WINDOW at most 31 N_S, so that every window begins after the boundary before it and at most 31 line starts before its own. Software also keeps V_TOTAL - LEAD_LINES - H at least j + 1, so that slice 0's window begins after its frame's take point.

8.4 Slice Setup
---------------

Setup for slice k writes transform bank k mod 2. It starts at the boundary if that bank is free, which is when both eyes have finished slice k - 2. Otherwise it starts when the bank frees and uses the newest slice pose, and the boundary counts one late slice. At most one setup waits. A boundary that passes while a setup is already waiting also counts one late slice and is otherwise ignored.

The setup runs the full program of the build's MAX_LAYERS whatever the number of enabled layers, and works layer by layer. Eye space has the head's axes, so a layer's rotation is formed once for both eyes, and both eyes' entries of a layer are written together. For each layer and eye it writes the scaled layer-from-eye transform used by the lanes, and the unscaled rotation and translation used by the binner. The transform table forms the layer origin in eye space from the latter as it stores the entry, which takes 25 cycles after the entry's last word. An eye counts as written when its last entry is stored. The time from the setup's start to that point for each eye was measured by the make targets in the following table.

.. list-table::
   :header-rows: 1

   * - MAX_LAYERS
     - Left eye written (cycles)
     - Both eyes written (cycles)
     - Make target
   * - 16
     - 1,042
     - 1,045
     - ``make test-setup_layers16``
   * - 4
     - 322
     - 325
     - ``make test-setup_layers4``

The lead, LEAD_LINES N_L - LEAD_CYCLES core cycles from a boundary to the start of its slice's first line, must cover the setup, the binner's first cell list, the pixel pipeline and the head start of the first row pair. The terms for MAX_LAYERS 16 and a display 1,920 pixels wide whose active line lasts 2,325 core cycles are given in the following table.

.. list-table::
   :header-rows: 1

   * - Term
     - Cycles
     - Source
   * - Setup, both eyes written
     - 1,045
     - Measured (``make test-setup_layers16``)
   * - First cell list after the transforms
     - 199
     - Measured with sixteen cylinders (``make test-binner_lanes4``)
   * - Ray generator, lane, texel fetch with one miss at 425 cycles of memory latency, filter and blend
     - 700
     - Allowance
   * - Head start of the first row pair, produced in 3,840 cycles while its first row is shown in 2,325
     - 1,515
     - Derived
   * - Lead, at least
     - 3,459
     -

With this lead, a pose window of up to 1,540 cycles keeps the handshake-to-pixel time of section 8.3 within 5,000 cycles (1,541 cycles where the window begins in its boundary's own line).

The head start assumes that the first row pair is produced at one pixel per clock. A frame's first row pair misses the texel caches on all its lines, because the caches are invalidated at each take point, so it is produced more slowly. On displays of 128 pixels and wider, software therefore sets a lead of at least 4,500 cycles, which covers a first row pair that misses on all its lines. On a 256 x 256 display with four layers over every pixel at 0.73 texels per pixel and memory latency of 100 to 425 cycles with read backpressure, that lead gives no underflow (``make test-top_uc4_dense_lead4500``). In the full-width tests (1,920 pixels wide, a wall and a translucent panel, ``make test-top_full_width``, ``make test-top_full_width_row800`` and ``make test-top_full_width_row928``) the first row pair took 4,219 to 4,993 cycles from its first pixel, and the first pixel came 304 to 634 cycles after the first cell list. Both eyes then end their first row pairs in time at a lead of 4,500 cycles.

Slice k's boundary must also find slice k - 2 finished in both eyes, and an eye runs at most three rows and 768 pixels ahead of the display (section 14). LEAD_LINES must therefore be at most 34 + 768 / W, rounded down, or slices are late. On displays of 128 pixels and wider every lead within the 5,000 cycles of section 8.3 meets this bound, because the stream carries at most one pixel a cycle, so a line lasts at least W core cycles. A narrower display with short lines would break it at 4,500 cycles (a 64-pixel display with lines of 88 cycles, for example, where 4,500 cycles are 52 lines and slices 2 and 3 of every frame are late), but its first row pair is shorter. Such a display sets a lead of at least the cycles and at most the lead lines of the following table. Each figure was measured with the scene of ``top_uc4_dense_lead4500`` (four layers over every pixel at 0.73 texels per pixel, memory latency of 100 to 425 cycles with read backpressure) on a display of 128 lines, and one more lead line made two slices of every frame late.

.. list-table::
   :header-rows: 1

   * - Width (pixels)
     - Lead, at least (cycles)
     - LEAD_LINES, at most
     - Make targets
   * - 32
     - 2,000
     - 58
     - ``make test-top_uc4_dense_w32_lead2000``, ``make test-top_uc4_dense_w32_lines58``
   * - 64
     - 2,250
     - 46
     - ``make test-top_uc4_dense_w64_lead2250``, ``make test-top_uc4_dense_w64_lines46``
   * - 96
     - 2,500
     - 42
     - ``make test-top_uc4_dense_w96_lead2500``, ``make test-top_uc4_dense_w96_lines42``

On the 64-pixel display with lines of 88 cycles, for example, a lead of 46 lines (4,066 cycles) meets both rules.

9. Geometry
===========

9.1 Layer Transforms
--------------------

For every enabled layer and eye, the setup forms a layer-from-eye transform M = S A^-1 H E, where E is the translation by the eye's position in head space, H the slice's head pose in world space (the identity for head-locked layers), A the layer pose, and S a fixed scaling of the layer's own space. For a quad of width w, height h and level 0 size W0 x H0 texels, S maps layer point (x, y, z) to (u, v, z) = (W0 (x / w + 1/2), H0 (1/2 - y / h), z). For a cylinder of radius r, central angle θ and aspect ratio a, S maps (x, y, z) to (x / r, v, z / r) with v = H0 (1/2 - y a / (r θ)).

The transform has an accuracy of 1e-6 relative to the largest element of its row.

9.2 Quads
---------

A quad lies in its layer's plane z = 0, centred on the layer origin, with x from -w/2 to w/2 and y from -h/2 to h/2. The image's top-left texel is at (-w/2, h/2). A quad is visible from both sides.

With the ray's origin o = M (0, 0, 0, 1) and direction D = M (x, y, -1, 0), the hit parameter is t = -o_z / D_z. A ray is a miss if t is not a positive finite number (a parallel ray, or a hit behind the eye). Otherwise u = o_u + t D_u and v = o_v + t D_v, and the ray is inside the quad when 0 <= u < W0 and 0 <= v < H0.

9.3 Cylinders
-------------

In the scaled space a cylinder is x^2 + z^2 = 1 with its axis along y, and its arc is centred on -z. A point's angle is φ = atan2(x, -z), and u = W0 (φ / θ + 1/2). A point is inside when 0 <= u < W0 and 0 <= v < H0.

The ray meets the cylinder where (o_x + t D_x)^2 + (o_z + t D_z)^2 = 1, with the roots t1 <= t2. The hit is the first of t1 and t2 that is positive, finite and inside. Surface 0 is t1 and surface 1 is t2. An eye inside the cylinder sees only t2. An eye outside sees the near side where the arc covers it and the inside of the far side through the arc's opening. For level selection, a ray with no inside hit still has a geometric point, the first positive root, with its surface.

9.4 Level Selection
-------------------

Levels are chosen per 2 x 2 quad of pixels P0 (top left), P1 (top right), P2 (bottom left) and P3 (bottom right). Each pixel that has a geometric point contributes (u, v) in level 0 texels and a surface (always 0 for quads). For a cylinder, a u difference is wrapped into (-W0 π / θ, W0 π / θ].

For each surface s, the x derivative is P1 - P0 if both points exist on surface s, or else P3 - P2 if both exist on s. The y derivative is P2 - P0, or else P3 - P1, under the same rule. The length L_s is the larger Euclidean length of the derivatives found. If surface s has neither derivative, it uses the other surface's L. If neither surface has one, L = 0.

The level of each pixel on surface s is the level-0 LOD λ = log2(L_s) + LOD_BIAS, rounded up and clamped, level = min(LEVELS - 1, max(0, ceil(λ))). L = 0 gives level 0. A test accepts a level that differs from the reference only where λ lies within 1/8 of an integer.

9.5 Texel Position
------------------

At level L the bilinear footprint starts at s_x = u 2^-L - 1/2 and s_y = v 2^-L - 1/2. These are rounded to fixed point with 10 fraction bits. The footprint's top-left texel is x = floor(s_x) with fraction f_x, and likewise y and f_y. Clamping to the edge: if x < 0, then x = 0 and f_x = 0. If x >= W_L - 1, then x = W_L - 1 and f_x = 0. The same holds for y with H_L. The footprint's texels are (x, y), (x + 1, y), (x, y + 1) and (x + 1, y + 1), and a texel whose weight is zero is not read. A test accepts a texel position within 1/64 texel of the reference.

10. Binning
===========

10.1 Listing
------------

The display is divided into cells of 32 x 32 pixels. For each slice, eye, cell and enabled layer visible to that eye, the binner decides whether the layer can cover any pixel centre of the cell.

For a quad, the layer's rectangle is transformed into eye space, clipped against the near plane z = -2^-10, and projected to the tangent plane. The cell's region is the axis-aligned bounding box of its four corner tangent pairs, grown by the margin m = 2^-10 on every side. The layer is listed when the projected polygon and the grown box overlap. Because every pixel ray of the cell is a convex combination of its corner rays, a quad that any pixel centre of the cell hits in front of the near plane is always listed.

A cylinder is first tested by a box that contains its arc. The box is taken in the cylinder's layer space before the scaling S, in metres, with the axis along y and the arc centred on -z. With radius r, half angle α = θ / 2 and aspect ratio a it is

    abs(x) <= r min(α, 1),   -r <= z <= r min(α^2 / 2 - 1, 1),   abs(y) <= r α / a.

The box is transformed into eye space and clipped against the near plane z = -2^-10. Its region in the tangent plane is the convex hull of the projections (x / -z, y / -z) of the box corners that lie at z <= -2^-10 and of the points where the box's twelve edges cross the near plane, which project to 2^10 (x, y). The cylinder's bound is the axis-aligned bounding box of that region. The box test passes when the bound and the cell's grown box overlap, edges included. A box that lies wholly behind the near plane has no region and fails the test. Tangent values beyond ±128 are clamped, which moves no point across any cell of a display.

The eye is inside the radius when e_x^2 + e_z^2 < (1 - 2^-10) r^2, where e is the eye's position in the same layer space. For an eye inside the radius, the range test is applied as well. A cylinder seen from inside the radius is listed when both tests pass. A cylinder seen from outside the radius, or from a point on it or within the band 2^-10 r^2 inside it, is listed when the box test passes.

The range test works in the same layer space. Corner k of the cell (k = 0 to 3) has the direction d_k = R^T (t_x, t_y, -1), where R holds the layer's axes, and meets the far side at P_k = e + s_k d_k, where s_k is the larger root of (P_kx)^2 + (P_kz)^2 = r^2. Its angle about the arc centre is φ_k = atan2(P_kx, -P_kz) and its height is y_k = P_ky. Corner 0 is the cell's upper left corner, and the order of the others does not matter. The height bound uses the vertical plane that touches the cylinder at P_0. Each corner ray meets that plane at the height

    q_k = e_y + g d_ky / n_k,   with   n_k = P_0x d_kx + P_0z d_kz   and   g = r^2 - P_0x e_x - P_0z e_z,

and q_0 = y_0. The range test passes when any n_k <= 0, which includes every cell whose corner directions span π or more about the axis. Otherwise it passes when both of the following ranges, grown by the margin, overlap the arc. The margin here is m radians of angle and m metres of height.

* The angle range runs from the smallest to the largest φ_k. Where some φ_k exceeds π/2 and another lies below -π/2, the range runs through the back of the arc instead, from the smallest positive φ_k to π and from -π to the largest negative φ_k.
* The height range runs from the smallest to the largest of the eight values y_k and q_k.

Both tests are conservative. The box contains the arc, because abs(sin φ) <= min(α, 1) and cos φ >= 1 - α^2 / 2 for abs(φ) <= α, and every hit in front of the near plane lies in the clipped box. The angle range holds every pixel ray's hit angle, because the far hit's angle turns monotonically with the ray's direction about the axis. The corner heights alone do not bound the hit heights, because the distance to the far side can peak between the corner rays. A pixel ray d = Σ w_k d_k, with weights w_k >= 0 that sum to one, passes through a convex combination of the four hits P_k, which lies inside the cylinder and so no farther along the ray than the far hit. When every n_k is positive, the ray also passes through the convex combination of the four plane points e + g d_k / n_k with weights proportional to w_k n_k, and the cylinder lies wholly on the eye's side of the plane, so that point is no nearer than the far hit. The far hit lies between the two points, and its height lies between theirs, which are within the height range. A cylinder that any pixel centre of the cell hits at z <= -2^-10 in eye space is therefore always listed, as a quad is. A hit between the eye and the near plane, possible only for an eye within 1 mm of the surface, is not guaranteed a listing.

A test checks listings in two ways. A layer that the reference finds hit at z <= -2^-10 by any pixel centre of the cell must be listed or dropped. A layer whose separation from the cell's ungrown box exceeds 2 m must not be listed. For a quad, the separation is the distance between its projected polygon and the box. For a cylinder, it is the larger of the box test's separation, which is the gap between the bound and the box along x or y, and, for an eye inside the radius, the range test's separation. The range test's separation is zero when any n_k <= 0. Otherwise it is the larger of the angle separation in radians, which is the gap between the angle range and [-α, α], and the height separation in metres, which is the larger of min(y_k, q_k) - r α / a and -r α / a - max(y_k, q_k) over the four corners. Where e_x^2 + e_z^2 lies within 2^-20 r^2 of the threshold, a test uses the box test's separation alone. Cases between the two checks are not checked.

10.2 Culling, Keeping and Drops
-------------------------------

An opaque quad is a quad layer with USE_ALPHA clear. When the cell's box of corner tangent pairs, grown by the margin m, lies inside the opaque quad's clipped projection, every listed layer of lower priority is culled in that cell. Culled layers are not drops.

The remaining layers are kept in priority order, highest index first, up to four per cell. Each layer beyond the fourth is dropped, counted once per cell and slice in its eye's drop counter, and raises that eye's DROP event. The dropped layers are always the lowest in priority. Kept layers are blended in index order, lowest index at the back.

10.3 Lanes and Passes
---------------------

The n kept layers of a cell are packed into ceil(n / LANES_PER_EYE) passes. The back-most LANES_PER_EYE layers go in the first pass and the rest in the second. Inside a pass, a layer keeps the lane it had in the cell to its left where that lane is free, and the others take the free lanes in order. A cell with more layers than lanes is produced at half rate. This does not change pixel values.

11. Pixel Colour
================

11.1 Texels
-----------

A texel is decoded to linear values in [0, 1]. RGBA8 channels are c / 255. RGBA8 with sRGB colour decodes R, G and B with the sRGB transfer function, c_lin = c / 12.92 for c <= 0.04045 and ((c + 0.055) / 1.055)^2.4 above, with c = value / 255, and alpha as c / 255. RGB10A2 channels are c / 1023 and alpha a / 3. A layer with STRAIGHT_ALPHA set has its colour multiplied by its alpha, so every texel is premultiplied before filtering. A layer with USE_ALPHA clear has alpha 1 for every texel, so STRAIGHT_ALPHA leaves its colour unchanged.

11.2 Filter
-----------

The sample is the bilinear combination of the four footprint texels with weights w_x = f_x / 1024 and w_y = f_y / 1024:

    S = (1 - w_x)(1 - w_y) T(x, y) + w_x (1 - w_y) T(x + 1, y) + (1 - w_x) w_y T(x, y + 1) + w_x w_y T(x + 1, y + 1).

Samples travel as 16-bit unsigned fractions, 65535 for 1.0.

11.3 Blend and Dither
---------------------

Each pixel starts from the background colour, C = BACKGROUND / 1023 per channel, taken as linear light. The samples of the layers that the pixel hits inside are applied from the back to the front with the over operator on premultiplied values, C = S_rgb + (1 - S_a) C. Pixels that hit nothing show the background.

The result is dithered to 10 bits with the 4 x 4 ordered pattern B = [[0, 8, 2, 10], [12, 4, 14, 6], [3, 11, 1, 9], [15, 7, 13, 5]], indexed B[r mod 4][c mod 4] for pixel (c, r):

    out = min(1023, floor(1023 C + (B + 0.5) / 16)).

A test accepts a channel within 1 LSB of the reference for at least 99.9% of pixels and within 3 LSB for all.

12. Texel Cache
===============

12.1 Lines and Victims
----------------------

Each lane of an eye owns a slice of the eye's texel cache. A slice holds SLICE_LINES = max(16, floor(CACHE_KIB 1024 / (128 LANES_PER_EYE))) lines of section 6.1, which is 64 at the default parameters. A sample whose line is not in its lane's slice reads that line from memory and waits for it.

A line stays in its slice while any sample that reads it is between its lookup and its filter, and while its read is outstanding. The other lines are free. A miss takes the free line whose last lookup is oldest. Each line has an age that a lookup of the line clears and that rises by one, up to 7, after every max(1, floor(SLICE_LINES / 8)) reads of the slice. Among the free lines of the oldest age, the lowest-numbered one is taken. If no line is free, the lookups of the eye wait until one is.

12.2 Reuse Between Row Pairs
----------------------------

A line is read once only while the slice holds it from one row pair of the layer to the next. A row pair of a layer seen at ρ level-0 texels per pixel across a display W pixels wide, rolled by φ against the display rows, touches about the following number of lines on average::

    N = ρ W (|cos φ| / 8 + |sin φ| / 4) + ρ² W / 16 + 2

While N is at most 7/8 of SLICE_LINES, each line is read once, within 5%. Above that, the slice cannot hold a row pair and the lines that the next row pair needs, and each line is read again by most of the row pairs that cross it. The figures of the following table were measured at ρ = 0.866 and W = 256 with 64-line slices, memory latency of 100 to 425 cycles and read backpressure (``make test-fetch_default``).

.. list-table::
   :header-rows: 1

   * - Roll (degrees)
     - Lines per row pair
     - Reads per line in view
   * - 0
     - 42.0
     - 1.05
   * - 15
     - 55.7
     - 1.00
   * - 30
     - 66.1
     - 2.96
   * - 45
     - 72.0
     - 4.19

At this density a 64-line slice therefore holds a layer rolled by up to about 16 degrees. Software that shows layers rolled further at full density must budget the bus for the repeated reads, or lower the density with LOD_BIAS.

13. AXI4 Read Master
====================

Every read is one 128-byte line, an INCR burst of four 32-byte beats: ARLEN 3, ARSIZE 5, ARBURST 1, ARLOCK 0, ARCACHE 0b0011, ARPROT 0, ARQOS 0, and ARADDR 128-byte aligned, so a burst never crosses 4 KB. Beat b carries bytes 32 b to 32 b + 31 of the line.

The ID names the requester: lanes 0 to 3 of the left eye use IDs 0 to 3, lanes of the right eye use IDs 4 to 7, and the grid fetch uses ID 8. Reads of one ID must return in order, and reads of different IDs may return in any order with their beats interleaved. At most 128 reads are outstanding. Requesters, the grid fetch among them, are served round robin.

``axi_rready`` is registered. It rises at the first clock edge after ``rst_n`` is released and then stays high. A read whose response is SLVERR or DECERR on any beat completes with all texels of its line zero, counts once in AXI_ERRORS and raises AXI_ERROR. Such a line is never hit again, so a later sample of it reads memory again. A zero texel is transparent black, which an opaque layer shows as black. An R beat whose ID has no read outstanding is discarded and counted in PROTOCOL_ERRORS.

14. Output Streams
==================

Each eye's stream is locked to the display's pixel slots. The display pipe raises TREADY in each slot of the active area, holds it until the transfer, and raises it at no other time. Slot (c, r) carries pixel (c, r). TDATA holds R in bits 9:0, G in 19:10 and B in 29:20, with bits 31:30 zero. TUSER is set on pixel (0, 0) and TLAST on pixel (W - 1, r).

The stream raises TVALID as soon as the current slot's pixel has been produced. A cycle with TREADY high and TVALID low is an underflow cycle. The stream then offers the background colour for that slot from the next cycle, and for each following slot whose pixel is not yet there it offers the background at once, until a slot's pixel is present when the slot is reached. A pixel that arrives after its slot was filled is discarded. Every slot therefore receives exactly one pixel in raster order, and an underflow never shifts later pixels. Each slot filled with the background while a frame is in production counts once in that eye's underflow counter and raises its UNDERFLOW event. The stream's position returns to slot (0, 0) at every line 0.

An eye that falls behind gives up work that would arrive late, so that the work it keeps can arrive in time. The eye counts as behind from a slot filled with the background while a frame is in production until the end of the next row in which no slot is, and never into a new frame. The ray generator judges each row pair against the skip slot twice, when it reads the pair's cell lists and again when the pair's first cell would issue. While the eye is behind, the skip slot is the stream's next slot advanced by the flight in use, less W - 1 slots, but never before the next slot. Otherwise it is the next slot. A row pair whose first slot comes before the skip slot is skipped whole. Independently, a cell of a row pair whose 64 slots have all passed when its first pixel would issue is not issued. Skipped and dropped work never leaves a gap ahead of the stream within a row, its slots receive the background and count as underflow as above, and every other rule of this section holds unchanged.

A flight is the number of slots that the stream decided between the issue of a row pair's first pixel and the release of the last pixel of its top row, or of the first pixel of a later row pair if that pixel was dropped. One row pair is sampled at a time, the next one issued after a sample ends is sampled next, and a new frame cancels the sample in progress. A finished sample's flight becomes the flight in use, except when the eye was in time at the issue of the row pair's first pixel and is behind when the sample ends. Such a sample spans whatever put the eye behind, such as a memory stall, and its flight would go on skipping row pairs after the stall has ended. The flight in use is zero after reset and carries over from frame to frame.

After a stall that begins while the eye is in time, the flight in use is therefore one measured in time until a row pair issued while the eye is behind has been sampled. A row pair whose top row ends in time was issued at most 5 W + 768 slots before its first slot, because the stream releases pixels at most three rows ahead of its next slot, and the skid buffer and latency FIFO hold 768 pixels. On that flight, a row pair is skipped only if its first slot comes less than 5 W + 768 slots after the next slot. Once a row without a background slot has ended, the eye is in time and only row pairs whose first slot has passed are skipped.

A line 0 that comes while the stream is still behind in the previous frame restarts it at slot (0, 0). A beat already offered stays on the port, as AXI4-Stream requires, and goes to slot (0, 0). Otherwise slot (0, 0) receives the background at once. While a frame is in production, slot (0, 0) counts as an underflow, and the background given to it begins a run in the same way as an underflow cycle, so each following slot whose pixel is not yet there receives the background at once.

While the engine produces no frame (ENABLE low, or a frame skipped after an immediate take), every slot receives the background colour, with TUSER and TLAST as in a produced frame, and nothing is counted.

While no frame is in production, the stream offers a beat ahead of TREADY only for a slot that the display is known to ask for, because the display may run another size than DISPLAY_SIZE during a mode change and a beat left on the port would go to slot (0, 0) of the next produced frame. The same rule paces the slots of lines that the active copy takes for blanking and the slots past the active copy's width after a frame's last slot. Before the stream is first placed after a core reset, each slot receives its beat one cycle after its TREADY, because the display may still be catching up on the line that the reset cut. The first slot of each line receives its beat one cycle after its TREADY, so a line that the display does not show receives none. The further slots of the line are offered ahead, one per cycle, only up to the display's line width, which the stream counts as the transfers between two line strobes of an earlier line. A line whose strobe finds TREADY still high from the line before belongs to a display that has fallen behind. It is not counted, and a stream armed for a produced frame offers its slots nothing ahead. Until such a line has been counted, and in line 0 past a width that may be the display's previous mode's, each slot receives its beat one cycle after its TREADY. After the first take, slots past the active copy's width receive the background without TUSER and TLAST. A display of the size of DISPLAY_SIZE therefore waits one cycle for the first slot of each line of a frame that is not produced.

Before a produced frame's line 0, its first pixels are offered ahead of TREADY only in a line that DISPLAY_SIZE takes for blanking, in which the display has raised no TREADY so far and whose previous line had none. The line in which a core reset ends counts as one with TREADY, and a display of the size of DISPLAY_SIZE finds pixel (0, 0) on the port from line H + 1 once it has been produced.

Until the first take after a core reset, the active copy holds the reset values (section 7.1). Before the first line 0 every slot then receives background 0 without TUSER and TLAST. From that line 0 it frames the display as 256 x 256 pixels with TLAST on column 255, and every slot carries background 0. From the first line start after the take, the stream is placed by the new active copy as described above. A display of another size may raise TREADY in lines that the stream takes for blanking, and each such slot receives the background and is not counted.

15. Requests That Meet
======================

The outcome where two requests meet on one resource is given in the following table.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - COMMIT during a take
     - The COMMIT write waits with PREADY low until the take ends (section 7.2)
   * - Pose handshake in the last cycle of a window
     - Taken for that boundary's slice
   * - Pose offered in the boundary cycle or later
     - Waits for the next window, and the boundary just passed uses the pose latched before
   * - ENABLE falls mid-frame
     - The current frame completes, and so does a frame whose take has already succeeded. No further take occurs, and later slots get the background uncounted. A take that frame control has decided at a take point but not yet begun is cancelled when ENABLE is seen low, so the frame after it is not produced and the engine stops at the next slice 0 boundary
   * - APB read of a counter during a core reset
     - Completes at once with zero; a read waiting when the core reset starts also completes with zero
   * - Commit that changes V_TOTAL or the display size
     - Applies from the next line 0 after the take point, or when the take's copy completes if that is later
   * - APB reset during a take
     - The copy is discarded and TAKE_DISCARDED raised (section 7.3)
   * - Two requesters ready in one cycle on AXI
     - Round-robin order; the order of different IDs is free
   * - Texture memory rewritten between frames
     - The caches are invalidated at each take point, so the next frame reads the new texels; a change during a frame may show old and new texels
