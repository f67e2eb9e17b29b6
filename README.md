# Silvester-LCE

Silvester-LCE is a dual-eye VR layer compositor in SystemVerilog. It intersects up to 16 quad and cylinder layers per eye along lens-distorted view rays, picks a mip level per 2 x 2 pixel quad, filters bilinearly and blends the layers back to front in linear light into two AXI4-Stream outputs of up to 1920 x 1920 pixels. A new head pose is taken for every slice of 32 rows, a fixed time before the slice is scanned out. The target clock is 425 MHz in ASAP7.

Version 1.0 was made at revision 2e7bad7, which carries no tag in this repository, and main holds the fixes made since for the release. Missed targets, failing tests and open checks are listed in `doc/known_issues.rst`.

## Block Diagram

```
            APB4 (pclk)                      pose (valid/ready)   display timing
                |                                   |                   |
        +---------------+   take, counters   +----------------+         |
        | registers and |<------------------>| frame control  |<--------+
        | layer table   |   (four-phase)     | pose window    |
        +---------------+                    +----------------+
                | committed copy                    | slice start, pose
                v                                   v
        +---------------+                    +----------------+
        | configuration |--- active copy --->| slice setup    |  one FP32 multiply-add
        | crossing      |                    | (fixed program)|
        +---------------+                    +----------------+
                                                    | transforms, two banks
             +--------------------------------------+----------------------+
             |            eye pipeline (x2)                                 |
             |  grid ring -> ray generator -> lanes x4 -> texel fetch ->    |
             |      ^            ^             (plane,    (tags, cache,     |
             |      |        cell binner        cylinder,  latency FIFO)    |
             |      |                           LOD)            |           |
             |      |                          filters x4 <-----+           |
             |      |                              |                        |
             |      |                           blend -> pixel buffer ->    |---> AXI4-Stream
             +------|-------------------------------------------------------+
                    |                                   ^
              grid fetch ----------+          line reads | fills
                                   v                    |
                             +--------------------------------+
                             | AXI4 read master, 256-bit,     |<---> DRAM
                             | 128 reads outstanding          |
                             +--------------------------------+
```

## Features

- Quad and cylinder layers after OpenXR geometry, world- or head-locked, premultiplied or straight alpha, RGBA8 (linear or sRGB) and RGB10A2 textures in 4 x 8-texel tiled mip chains.
- Per-slice head pose through a windowed valid/ready port, FP32 slice setup on one pipelined multiply-add running a generated constant program.
- Per-eye distortion grids fetched from memory, bilinear ray interpolation, 2 x 2 quad traversal, conservative cell binning with opaque culling, four layers per cell and drop counting.
- Ray-plane and ray-cylinder intersection lanes in FP32 with per-quad level selection (LOD rounded up, per-layer bias, per-surface derivatives on cylinders).
- Per-lane texel caches with a pipelined tag stage, pending-sample counts, in-order fill release and a 512-pixel latency FIFO, on one 256-bit AXI4 read master with up to 128 reads outstanding.
- Bilinear filter with sRGB decode, back-to-front blend in linear light, 4 x 4 ordered dither to 10 bits, and slot-locked AXI4-Stream outputs that fill late slots with the background and count them.
- APB4 registers with pending, committed and active configuration copies, counters read across the clock crossing, and interrupts.

Open items are listed in `doc/known_issues.rst`.

## Measured Results

The results in the following table were measured by the make target named in each row, at the default parameters unless stated.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Pixels within 1 LSB of the reference, random tilted quads and poses | at least 99.9% | 100.0% of 131,072 pixels, largest error 1 LSB | `make test-top_uc1_world_panels` |
| Texel coordinate error at the lane outputs | at most 1/64 texel | 0.00098 texel (1/1024), no level mismatch, 15,970 lane samples | `make test-top_uc1_world_panels` |
| Pose handshake to first pixel of its slice | at most 5,000 cycles, same for 1 and 16 layers | at most 3,733 cycles; boundary to first pixel 3,235 to 3,236 cycles for both | `make test-top_uc2_pose_latency` |
| Level choice on random cylinders up to just under 2 pi, seam anywhere, viewer inside and outside the radius | the reference's level except within 1/8 of a level boundary | no mismatch on three seeds, 100.0% of pixels within 1 LSB | `make test-top_uc3_random_cylinders` (and `_s2`, `_s3`) |
| Mixed random scene: quads and cylinders of every format and alpha mode, world- and head-locked, stacked to four and five per cell, random poses, latency 100 to 425 cycles with read backpressure | at least 99.9% of pixels within 1 LSB, no underflow at four lanes | 100.0% of 131,072 pixels within 1 LSB, no underflow; at two and three lanes, where cells of more layers than lanes run at half rate and the streams underflow, every pixel of the slots not filled with the background within 1 LSB (81,364 and 103,773 pixels) | `make test-top_mixed_random` (and `_lanes2`, `_lanes3`) |
| Underflow cycles at full load (16 layers, 256 x 256, latency 100 to 425 cycles, read backpressure) | 0 | 0, at 3.32 bytes per pixel and 14.1% bus occupancy | `make test-top_uc4_full_load` |
| Underflow cycles at the worst texel density (4 layers over every pixel of both eyes at 0.87 level-0 texels per pixel, rolled 0 to 45 degrees, same memory) | 0 | 99 (missed), 43,765 of 131,072 pixels kept, at 18.46 bytes per slot, 78.6% bus occupancy, 128 reads outstanding, at revision b507b1b | `make test-top_uc4_dense_load KNOWN_TIMEOUT=900` |
| Full-size frame, 1920 x 1920 per eye on the 2,000 x 1,950 timing, a wall over both eyes and a translucent panel over half of each eye's width, latency 100 to 425 cycles, POSE_WINDOW 400 | at least 99.9% of pixels within 1 LSB, 0 underflow cycles, no background slot, pose to first pixel at most 5,000 cycles per eye | 100.0% of 7,372,800 pixels within 1 LSB, 0 underflow cycles and 0 background slots in both eyes, pose to first pixel 4,597 to 4,900 cycles in each eye, 10.60 bytes per pixel and 51.7% bus occupancy, 1,526 s of processor time beside other runs, at revision 26e64b0 | `make test-top_full_frame` (in `make test-long`) |
| Full-width slices, the full-size frame's scene on rows 576 to 703, same lead, pose window and memory | 0 underflow cycles, each slice's first row pair ends at least 400 cycles before its first row's last slot in both eyes | 0 in both eyes, 100.0% of 491,520 pixels within 1 LSB; smallest margin 348 cycles in the left eye and 306 in the right (both missed) | `make test-top_full_width`, `make test-top_full_width_margin KNOWN_TIMEOUT=1800` |
| Full-width slices on rows 800 to 927 and 928 to 1,055 | as on rows 576 to 703 | 0 underflow cycles in both eyes, 100.0% of 491,520 pixels within 1 LSB; smallest margin 543 cycles left and 462 right on rows 800 to 927, 264 left and 371 right (both missed) on rows 928 to 1,055, at revision 64dffaf, before the read master's request queues | `make test-top_full_width_row800`, `make test-top_full_width_row928` |
| Slice setup latency at MAX_LAYERS 16 | none of its own, it sets the lead (doc/interface.rst, section 8.4) | left eye written at 1,042 cycles, both at 1,045 | `make test-setup_layers16` |
| Texel fetch rate at 425 cycles of memory latency | 1 pixel per clock | 1.000 at 32 and 64 KiB; 0.25 at 8 KiB with 4 lanes | `make test-fetch_default`, `make test-fetch_largest`, `make test-fetch_smallest` |
| Clock, whole block synthesized, slow corner | 425 MHz (2,350 ps) | +27 ps estimated slack, -319 ps with wires, 206 ps with pin loads alone, 3.14 million cells, every line of the block constraints run, at revision 43eb7ae | `make synth-top` |
| Routed units, slow and fast corners | no negative slack, no DRC error, every unit equal to its RTL | 14 of 14 units routed with no violation and proved equal to the RTL of this revision, with border budgets that add up to one period and a border hold split at the sender's clock-to-output delay; least slack 17 ps setup (transform table, slow) and 5 ps hold (texel fetch, fast) | `make pnr`, `make pnr-<unit>` |
| Line and branch coverage of the RTL, unit tests and three limits tests | 90% each | 99.5% of lines, 98.5% of branches, every cover point of the test plan reached or excused with its reason | `make coverage` |
| Deliberate one-line faults, 30 rows | every row caught or proved equivalent, at most two waived | 28 caught (one of them by a later test), 2 waived | `make mutants` |
| Formal proofs | every proof passes | 10 of 10, the tag pipeline at 8 lines | `make formal` |
| Synthesized netlist of the smallest build, top-level test and reset from unknown values | pass, every control output known | pass on the netlist of revision 43eb7ae (2.05 million cells), which has the RTL of this revision: every control output known in and after reset, test passed with 100.0% of 131,072 pixels within 1 LSB and no underflow | `make gates` |

The block is laid out unit by unit. Its 3.14 million cells and over 350 macros would make every layout run of a change a long one, while a unit takes minutes, and most of the block is made of repeated units (two eyes, each with four lanes and four filters). Each distinct unit is therefore placed, routed and checked for equivalence with its RTL alone, with its ports timed as wires to its neighbours. `make pnr-<unit>` runs one unit and `make pnr` runs all of them.

## Build Parameters

| Parameter | Range | Default |
| --- | --- | --- |
| MAX_LAYERS | 4 to 16 | 16 |
| LANES_PER_EYE | 2 to 4 | 4 |
| CACHE_KIB | 8 to 64 | 32 |
| MAX_WIDTH | 256 to 1920 | 1920 |

## Layout

| Folder | Contents |
| --- | --- |
| rtl/ | RTL, file lists `slv_rtl.f` (design) and `slv_check.f` (bound checkers) |
| rtl/lib/, rtl/fp/ | Common library (FIFO, RAM and synchronizer wrappers, arbiter) and FP32 units |
| rtl/gen/ | Generators of the two constant tables (setup program, sRGB decode) |
| sw/ | Register header `slv_regs.h` |
| dv/ | Unit testbenches, top-level testbench and reference model, test list, mutant table |
| formal/ | Formal proofs |
| model/ | Protocol models of the texel fill order and tag pipeline |
| syn/ | Timing constraints and synthesis settings |
| doc/ | Specification, microarchitecture, design review, test plan, known issues |
| tools/ | Everything that names the simulator, synthesis, layout and equivalence tools |

## Use

The test command is `make -k lint test elab coverage formal mutants`, which `.ci/run` runs one step at a time to time each. The tools that run each step and their versions are listed in `tools/README.rst`.

`.ci/run` took 3,544 s (59 minutes) on two cores (`taskset -c 0,1`) at revision c951d35, with other runs on the machine's remaining cores, and used 7,002 s of processor time (4,087 s in `make test`, 2,286 s in `make coverage`). The step times are given in `doc/build.rst`, section 6. A release also runs `make test-long`, whose 78 tests (77 passed and one known failure at revision 26e64b0, 7,833 s of processor time) hold further seeds, builds, display starts and scenarios of the top-level benches, among them the full-size frame.

| Target | Step |
| --- | --- |
| `make lint` | Verilator and slang lint of each shipped build |
| `make test` | Unit and top-level tests, ends with a line `N passed, M failed` |
| `make test-long` | Further seeds, builds, display starts and scenarios of the top-level benches (outside CI, run for a release with `make test`) |
| `make elab` | Whole-design read by synthesis, checks for latches, loops, undriven and multiply driven nets |
| `make model` | Protocol models of the texel fill order and tag pipeline (outside CI) |
| `make coverage` | Line and branch coverage in Verilator over the unit tests less those of `COVER_SKIP` and the top-level tests of `COVER_TOP_TESTS`, 90% target, cover points merged over the suite; `make coverage-full` takes every test |
| `make formal` | Formal proofs, described in `doc/formal.rst` |
| `make mutants` | Deliberate one-line faults of `dv/mutants.tsv`, each against its own test |
| `make synth`, `make pnr` | Synthesis of the block and each unit, layout and equivalence of each unit (outside CI), described in `doc/synthesis.rst` |
| `make gates` | Synthesis of the smallest build, then a top-level test and a reset from unknown values on its netlist (outside CI), described in `doc/test_plan.rst` |

## Documents

- `doc/interface.rst`: the specification of everything seen at the ports and registers.
- `doc/architecture.rst`: the microarchitecture.
- `doc/design_review.rst`: review findings with their fixes and tests.
- `doc/test_plan.rst`: the top-level testbench and tests.
- `doc/formal.rst`, `doc/synthesis.rst`, `doc/build.rst`: proofs, synthesis and layout, build flow.
- `doc/known_issues.rst`: failing tests, missed targets and missing features.
