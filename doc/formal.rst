=====================================
Silvester-LCE Formal Proofs
=====================================

1. Method
=========

Each proof has a harness module in ``formal/`` that is the top of the proof. The harness instantiates the unit, leaves its inputs free except for the assumptions stated in section 4, and keeps its own shadow state written from the architecture and the interface specification. The proofs run in SymbiYosys on Yosys's SystemVerilog reader, which accepts no sequence operators, so the properties are immediate assertions evaluated in every cycle. Internal signals are read through hierarchical references. The properties are also written as concurrent SVA in the units' bound checkers, so the simulator checks them on every test, and section 6 lists where they stand. The invariants of section 3.1 serve the proof alone (section 6).

Every proof is unbounded, and none is a bounded check. The tag pipeline is proved by k-induction at depth 2, closed by the invariants listed with its properties. The other proofs use property-directed reachability (PDR), which needs no invariants. Every harness holds its reset in the first cycle and starts from arbitrary values in every register that has no reset.

``make formal`` runs every proof in parallel, one per core, and prints one line for each. It is part of continuous integration. A proof passes only on a PASS, so a failure, an error, a time-out (``FORMAL_TIMEOUT``, 1,200 s) or an undecided result fails the target. Logs and traces are written below ``build/formal/proofs``.

2. Proofs
=========

The proofs, their sizes and their results are listed in the following table. Run times were measured by ``make formal`` on 8 cores with all proofs running at once, before the tag pipeline proof at 8 lines was added, and the whole target took 3 minutes 22 seconds. The 8-line proof took 141 s in a later run of the whole target with two proofs at a time, on a machine that carried about twice as many jobs as cores. With the victim order properties and the one-hot victim register, the 4-line and 8-line proofs passed in 82 s and 777 s, run one after the other on a machine that carried about five times as many jobs as cores. The 8-line proof then left 423 s of its 1,200 s time-out. On fewer cores the proofs share them, and the target takes longer.

.. list-table::
   :header-rows: 1

   * - Proof
     - Module
     - Size
     - Engine
     - Kind
     - Result
     - Time
   * - slv_fetch_tag.lines4
     - slv_fetch_tag with slv_fetch_fill
     - SLICE_LINES = 4, line addresses 0 to 7, at most 1,020 pending pixel uses
     - smtbmc, bitwuzla
     - Full, k-induction at depth 2
     - PASS
     - 156 s
   * - slv_fetch_tag.lines8
     - slv_fetch_tag with slv_fetch_fill
     - SLICE_LINES = 8, line addresses 0 to 15, at most 1,020 pending pixel uses
     - smtbmc, bitwuzla
     - Full, k-induction at depth 2
     - PASS
     - 141 s
   * - slv_fifo.flops
     - slv_fifo, register storage
     - DEPTH = 3, WIDTH = 4
     - abc pdr
     - Full
     - PASS
     - 6 s
   * - slv_fifo.flops_pow2
     - slv_fifo, register storage
     - DEPTH = 4, WIDTH = 4
     - abc pdr
     - Full
     - PASS
     - 9 s
   * - slv_fifo.ram
     - slv_fifo, RAM storage and head queue
     - DEPTH = 5, RAM_MIN_DEPTH = 4, WIDTH = 4
     - abc pdr
     - Full
     - PASS
     - 13 s
   * - slv_handshake.prove
     - slv_handshake_req and slv_handshake_ack on two clocks
     - STAGES = 2, clock half periods of 1 or 2 base cycles, answer within 2 base cycles
     - abc pdr
     - Full
     - PASS
     - 71 s
   * - slv_rr_arbiter.three
     - slv_rr_arbiter
     - N = 3
     - abc pdr
     - Full
     - PASS
     - 3 s
   * - slv_rr_arbiter.nine
     - slv_rr_arbiter
     - N = 9, the size of the read arbiter
     - abc pdr
     - Full
     - PASS
     - 7 s
   * - slv_stream_out.prove
     - slv_stream_out with slv_pixel_buffer and slv_stream_flight
     - MAX_WIDTH = 4, every input free but the ray generator's pixels, held low, so the skip slot is not proved
     - abc pdr
     - Full
     - PASS
     - 11 s
   * - slv_stream_out.order
     - slv_stream_out with slv_pixel_buffer and slv_stream_flight
     - 2 x 2 display, 3 lines a frame, MAX_WIDTH = 2, the ray generator's pixels held low
     - abc pdr
     - Full
     - PASS
     - 109 s

In the CI run of ``doc/build.rst`` section 6, with the stream output's rule for beats while no frame is in production, ``slv_stream_out.order`` took 154 s and ``slv_stream_out.prove`` 2 s, within a target of 155 s.

The tag pipeline is proved at 4 and 8 lines, below the smallest shipped slice of 16. The pipeline has the same structure at every size, and 4 lines already let a lookup, a hit on a pending line, an allocation and a release meet on one line in one cycle. At 16 lines and more the order queue of the fill unit moves to RAM storage, and the harness then adds invariants on the head queue, the read under way and the RAM contents. Without i_head_refill and i_head_ready the induction step at depth 2 failed in 232 s from a state that cannot be reached, with the head queue empty, one entry in the RAM, no read under way and the last beat of a fill due. These two invariants exclude it, because the RAM read starts as soon as the head empties and refills it before the first beat of the next fill. With them the induction step ran for 20 minutes on a loaded machine without an answer and was stopped. 8 lines is therefore the largest size proved, and the proof is not run at 16 lines in CI. ``slv_fifo.ram`` proves the RAM variant of the queue on its own.

3. Properties
=============

3.1 Tag Pipeline
----------------

The harness follows every allocation, release, error release and invalidation at the ports and keeps a queue of the fills in flight, a tag and valid bit for each line, the lookups in the three pipeline stages and the pixel uses that each line still owes. The properties are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - a_alloc_free
     - A line is allocated only while it owes no pixel use and has no fill in flight
   * - a_alloc_room
     - An allocation names a line inside the slice
   * - a_alloc_unique
     - An allocated line address is held by no valid line
   * - a_tags_unique
     - No two valid lines hold the same tag
   * - a_alloc_looked_up
     - An allocation is made only for the lookup in stage 2, with its line address
   * - a_count_exact
     - Each pending count equals the uses reported by the results less the drops
   * - a_count_floor
     - A drop never finds a count of zero, so a count never wraps below zero
   * - a_release_queued
     - A release comes only while a fill is in flight
   * - a_release_order
     - Fills are released in the order in which they were allocated
   * - a_released_count
     - The release count at the port equals the number of releases
   * - a_fills_idle
     - The idle output is high exactly when no fill is in flight
   * - a_result_once
     - Every lookup gives exactly one result, three stages after issue
   * - a_result_fields
     - A result carries the pixels and entry of its own lookup
   * - a_result_slot
     - A result names a line that exists
   * - a_result_line
     - A result names the line that holds the looked-up address
   * - a_result_wait_named
     - A result that waits names the fill number of a fill in flight for its own line, or the fill released in the previous cycle
   * - a_result_ready
     - A result that does not wait names a line with no fill in flight
   * - a_victim_oldest
     - A preselected victim is the lowest line of the oldest age among the lines that, in the previous cycle, owed no pixel use, had no fill in flight and were neither taken nor hit by stage 2
   * - a_victim_none
     - The victim register is empty only if no such line existed in the previous cycle
   * - a_age_touched
     - A line named by a result has age 0

The invariants that close the induction are listed in the following table. Each one is also checked as a property.

.. list-table::
   :header-rows: 1

   * - Invariant
     - Statement
   * - i_stage_s1, i_stage_s2
     - The stage registers hold the lookups that the harness issued
   * - i_valid, i_used, i_line_tag
     - Valid bits and tags equal those of the shadow lines
   * - i_line_match, i_match_idle
     - The compare result held in stage 2 equals a fresh compare against the valid lines, and is empty with no lookup there
   * - i_inflight, i_alloc_count
     - The in-flight bits and the allocation count match the shadow queue
   * - i_entry_number, i_entry_distinct
     - Each queued fill holds its fill number, and no line is queued twice
   * - i_entry_order, i_order_count, i_order_pointers
     - The order queue of the fill unit holds the shadow queue
   * - i_victim
     - A preselected victim owes no pixel use and has no fill in flight
   * - i_victim_onehot
     - The one-hot copy of the victim register names the same line
   * - i_outstanding, i_outstanding_limit
     - The pixel uses issued and not dropped equal those in the stages and lines
   * - i_queue_room
     - No more fills are in flight than there are lines
   * - i_order_split, i_head_room, i_head_pointers, i_ram_pointers, i_entry_head, i_entry_read, i_entry_ram
     - With RAM storage (16 lines and more), the queue is split between the head queue, the read under way and the RAM, and each part holds its stretch of the shadow queue
   * - i_head_refill, i_head_ready
     - With RAM storage, an empty head queue with fills queued has a RAM read under way, and the head queue is not empty once a beat of the next fill has arrived

3.2 FIFO
--------

One push, chosen freely by the solver, is followed to its pop with the number of entries ahead of it. Because any push can be the one followed, the properties in the following table show that nothing is lost or duplicated and that order is kept.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - a_count
     - The count equals pushes less pops
   * - a_full
     - Full is high exactly at DEPTH entries
   * - a_empty_none
     - Empty is high whenever no entry is held
   * - a_empty_exact
     - With register storage, empty is high exactly when no entry is held
   * - a_order
     - The followed entry leaves with its own data when every entry ahead of it has left
   * - a_watched_inside
     - The followed entry stays inside the FIFO until it leaves
   * - a_head_shown
     - With RAM storage, entries are held back from the head for at most 2 cycles

3.3 Four-Phase Crossing
-----------------------

The two clocks are derived from a base clock. Each toggles on base edges chosen by the solver, and at least once every 2 base cycles, so the clocks run at any ratio up to 2 with any phase. Each domain reset is asserted on any base edge and released on its own clock. As in the configuration crossing, each half is also held in reset by a synchronizer that the other domain's reset clears at once. The properties are listed in the following table, with bounds in base cycles.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - a_request_after_release
     - The request rises only while the acknowledge is low
   * - a_reset_idle
     - While either domain reset is asserted, request, acknowledge and hold are low
   * - a_ack_bound
     - Outside reset a request is acknowledged within 18 base cycles
   * - a_settle_req, a_settle_ack
     - After 66 base cycles out of reset without a start, both halves are idle

The bounds follow from the clock bound, the synchronizer depth and the answer bound. A level crosses in at most 3 periods of the receiving clock, so the acknowledge needs one crossing, the answer wait and one more period, and a full handshake needs one more crossing for each of its other three edges.

3.4 Round-Robin Arbiter
-----------------------

Each requester has a counter of the grants that other requesters take while it requests without being served. The properties are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - a_grant_onehot
     - At most one grant is high
   * - a_grant_requested
     - A grant goes only to a requester
   * - a_grant_given
     - A grant is given whenever any requester asks
   * - a_wait_bound
     - A requester that keeps asking is served before N - 1 other grants have been taken

3.5 Stream Output
-----------------

In ``slv_stream_out.prove`` every input of the stream output is free, including the display strobes and the configuration. The properties are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - a_beat_held
     - A beat offered and not taken is offered again in the next cycle with the same TDATA, TUSER and TLAST
   * - a_reset_quiet
     - TVALID is low while the reset is asserted
   * - a_padding
     - The TDATA bits above the pixel are zero

In ``slv_stream_out.order`` the harness models the display, frame control and the pixel producer. The display starts its lines in order and offers each slot of an active line by raising TREADY until the transfer. Frame control takes once in each vertical blanking, which flips the frame parity and counts the frame. The producer offers the frame's pixels in quad order at the fetch head, and each released pixel leaves the blend one cycle later with data that encodes its frame count, row and column. Because the display offers each slot exactly once, the properties in the following table show that every slot receives exactly one pixel in raster order.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - a_slot_served
     - TREADY is never held for 3 cycles without a transfer
   * - a_slot_user
     - A transfer carries TUSER exactly in slot (0, 0)
   * - a_slot_last
     - A transfer carries TLAST exactly in the last slot of a line
   * - a_slot_pixel
     - A transfer carries the background, or the pixel of its own slot and frame while the frame is produced

4. Assumptions
==============

The assumptions of each harness model the unit's parent and are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Proof
     - Assumption
   * - slv_fetch_tag
     - The issue stage advances only while the tag stage does not stall
   * - slv_fetch_tag
     - Invalidation comes only with no lookup issued or in the stages and no fill in flight
   * - slv_fetch_tag
     - A lookup is issued only while fewer than 1,017 pixel uses are pending, which models the room of the quad ring and the latency FIFO
   * - slv_fetch_tag
     - Fill beats come only while a fill is in flight, with a free error flag
   * - slv_fetch_tag
     - A drop names a line that owes a pixel use and has no fill in flight, and the four drops of one sample name different lines
   * - slv_fetch_tag
     - Line addresses take values 0 to 7, and the request port of the fill unit is free
   * - slv_fifo
     - No push while full and no pop while empty
   * - slv_handshake
     - The answer comes within 2 base cycles of the acknowledging half starting to hold
   * - slv_stream_out.order
     - A line starts only after every slot of the line before has been taken, and line 0 only after a take
   * - slv_stream_out.order
     - The display runs on through a core reset, and the checks start at the first line 0 after it
   * - slv_rr_arbiter
     - An accept comes only with a grant

5. What the Proofs Leave Out
============================

The proofs leave out what the following table lists.

.. list-table::
   :header-rows: 1

   * - Proof
     - Left out
   * - slv_fetch_tag
     - Slices of 16 lines and more, which every shipped build has (section 2), the request port of the fill unit, the bank data and the zero marks of errored lines
   * - slv_fetch_tag
     - Progress of a stalled lookup, which needs the whole texel fetch
   * - slv_fifo
     - Depths above 5 and data wider than 4 bits, where the logic is the same
   * - slv_handshake
     - Clock ratios above 2, metastability, and reset pulses shorter than a base cycle
   * - slv_stream_out
     - Displays larger than 2 x 2, lines of fixed length that start whether or not their slots were taken, configuration changes, and a take missed in a blanking
   * - all
     - The units that hold them, except where section 4 models the parent

6. Findings and Checker Coverage
================================

Without the cross reset of section 3.3, a reset of the requesting half alone breaks the four-phase order. The acknowledging half can answer the withdrawn request before it sees the request fall, and the requester, already idle, can raise a new request while that stale acknowledge is still high, and then take it as its own. The proof finds this in a trace of 47 steps. The configuration crossing avoids it by holding the acknowledging half in reset while either domain reset is asserted, so every instance of the pair must keep that structure.

The concurrent assertion that holds each proof property in simulation is listed in the following table. The checkers are bound through ``rtl/slv_check.f``, which every unit test of these units and every top-level test compiles, so each assertion runs in the unit tests named in the table and in all top-level tests.

.. list-table::
   :header-rows: 1

   * - Proof property
     - Concurrent assertion
     - Unit tests
   * - a_alloc_free
     - a_victim_free (slv_fetch_tag_check)
     - fetch_*
   * - a_release_queued
     - a_release_in_flight (slv_fetch_tag_check)
     - fetch_*
   * - Other properties of section 3.1
     - Same name in slv_fetch_tag_check
     - fetch_*
   * - a_count, a_order, a_empty_exact
     - Same name in slv_fifo_check, against a shadow queue of every entry
     - lib_fifo_*
   * - a_full, a_empty_none, a_head_shown
     - a_full_count, a_empty_count, a_empty_bound (slv_fifo_check)
     - lib_fifo_*
   * - a_watched_inside
     - Held by a_order, whose shadow queue follows every entry and not one chosen entry
     - lib_fifo_*
   * - a_request_after_release
     - Same name in slv_handshake_req_check
     - lib_handshake*
   * - a_reset_idle, a_ack_bound
     - Same names in slv_cfg_cdc_check, on the take, counter and event crossings
     - regs_cdc*
   * - a_settle_req, a_settle_ack
     - Same names in slv_handshake_pair_check, bound into each event crossing
     - regs_cdc*
   * - Properties of section 3.4
     - Same names in slv_rr_arbiter_check
     - lib_rr_arbiter*, axi_read*
   * - a_beat_held, a_padding, a_reset_quiet
     - a_tvalid_held, a_tdata_padding, a_reset_quiet (slv_stream_out_check)
     - stream_out_*
   * - a_slot_served
     - Same name in slv_stream_out_check, from the first line 0 after a reset
     - stream_out_*

The settling properties are checked on the eleven event crossings of ``slv_cfg_cdc``, the only places where both halves of the proved pair meet. The take and counter crossings have requesters of their own and are not covered by them. Every event crossing answers at once, inside the proof's answer bound. The proof counts base cycles, and a clock period is at most 4 of them. The checker therefore counts the periods of each clock since the last start or the last release of either half's reset, and asserts both halves idle once both counts have reached 17, which is the proof's bound rounded up to whole periods of the slower clock. The acknowledging side sees a start one edge late at worst, so its count never overstates the time that has passed. The unit tests of the crossing run the core clock 2.7 times faster than the APB clock and then 1.85 times slower, so either clock is the slower one in turn, and the top-level tests run the APB clock 3.4 times slower. Only the ratio of 1.85 lies inside the proof's bound of 2, so at the other two the assertions are a simulation check alone. The pair checker is not bound in the library test of the handshake (``lib_handshake*``), because that testbench answers after up to 4 cycles and has no cross reset, both outside the proof's assumptions.

a_slot_served counts the cycles in which TREADY is high without a beat, from the first line 0 after a reset on, where the order checks of the proof also start (section 4). Before that line an armed stream leaves the slots unanswered, which the top-level display offers at a fixed pace from line 250 on. After it the assertion runs under the display of each testbench, including lines that start whether or not their slots were taken, which the proof leaves out (section 5).

Each new assertion was seen to fire with a fault planted by hand in a scratch copy of the RTL, which was not committed. The runs are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Fault
     - Test
     - Result
   * - The requesting half of every event crossing sees a constant-high acknowledge
     - regs_cdc
     - a_settle_req fails on every event crossing
   * - The acknowledging half of every event crossing sees a constant-high request
     - regs_cdc
     - a_settle_ack fails on every event crossing
   * - The acknowledging half resets into its busy state, so only the hold is high
     - regs_cdc
     - a_reset_idle and a_reset_idle_pclk fail
   * - Settling bound of 8 periods in place of 17
     - regs_cdc
     - a_settle_req fails, and at 10 periods the test passes
   * - The stream output offers no background in an underflow cycle
     - stream_out_small
     - a_slot_served fails, as does the testbench's own check of the beat after an underflow

The properties in the following table have no concurrent counterpart in a bound checker.

.. list-table::
   :header-rows: 1

   * - Property
     - Where it stands instead
   * - Invariants of section 3.1
     - Nowhere in simulation. They close the induction and compare the design with the harness's own shadow of every line and queue entry, which no checker keeps.
   * - a_slot_user, a_slot_last, a_slot_pixel
     - They need the display's position, so the display pipe sink of the top-level testbench and the stream output unit testbench check them

7. Proof Sensitivity
====================

Each proof was also run with a fault planted in a copy of the RTL, or with a bound tighter than the one derived, and every such run failed. The faults are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Unit
     - Fault
     - First failing property
   * - slv_fetch_tag
     - Victim preselection ignores the lines hit in the same cycle
     - a_alloc_free, step 9
   * - slv_fetch_tag
     - No bypass from stage 2 to stage 1
     - i_line_match, step 4
   * - slv_fetch_tag
     - Fill number one lower than the allocation count
     - i_entry_number, step 4
   * - slv_fetch_tag
     - Drops leave the count unchanged
     - a_count_exact, step 9
   * - slv_fifo
     - Read pointer wraps at a power of two (DEPTH = 3)
     - a_order, step 7
   * - slv_handshake
     - No cross reset
     - a_request_after_release, step 47
   * - slv_handshake
     - Acknowledge bound 3 base cycles shorter
     - a_ack_bound, step 59
   * - slv_rr_arbiter
     - Wait bound of N - 2 grants
     - a_wait_bound, step 4
   * - slv_stream_out
     - Beat on the port dropped at a flush
     - a_beat_held, step 6
   * - slv_pixel_buffer
     - A pixel counted present one column before it is written
     - a_slot_pixel, step 5
