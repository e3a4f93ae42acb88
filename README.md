# Quamash-TBR

Quamash-TBR is the tile binner and ordered raster back end of one shader
cluster of a four-cluster mobile GPU. It bins triangles exactly into 32x32
tiles, rasterizes 16 pixels per clock with 4x MSAA, runs early and late
depth/stencil tests, and blends in API order into on-chip tile memory, for
render targets up to 8192x8192. Four instances of one build share the render
target through DRAM and a registered sideband. The RTL is Verilog-2005 for
ASAP7 at 533 MHz.

```
 tri AXIS -> qm_prim_in -> qm_prim_wr -> qm_setup -> qm_bin_walk -> qm_list_wr
                                            ^   |
 DRAM lists, prims -> qm_tile_sched --------+   +--> qm_raster -> qm_zs -> qm_order -> quad AXIS
                        |  ^ sideband                  ^ HiZ      | late   ^   |
                        |  v                           +----------+  test  |   v retire
                        |                                          ret AXIS  qm_blend -> qm_resolve -> DRAM
 APB, irq <-> qm_axi_regs <-> AXI4 master (all DRAM traffic of every unit)
```

## Features

- Triangle input on a 256-bit AXI4-Stream with sequence markers, culling
  (zero area, facing, guard band, scissor) and a run-ahead window.
- Primitive blocks with vertices stored once per block, per-tile lists of
  delta-coded references, a four-bank tail cache with write combining, and
  list blocks from a driver-owned free ring.
- Exact integer edge functions with the top-left rule, and a depth plane
  within one D24 LSB of the exact value.
- Four-tile-per-clock binning walk with 8x8-tile hierarchical reject.
- Staged list fetch, four-way merge by sequence number, four depth contexts
  and two color slots.
- HiZ on 8x8 blocks, fine raster at four quads per clock, D24S8 early and
  late tests with two-sided stencil.
- A 256-quad scoreboard that retires overlapping quads in sequence order.
- RGBA8 and RGBA16F blending (fp32 with one rounding), box-filter resolve,
  clears, loads and clipped tile stores.
- Partial render on parameter-buffer watermarks across four instances.

## Layout

| Folder       | Contents                                                        |
|--------------|-----------------------------------------------------------------|
| `rtl/`       | RTL, one folder per unit, `.f` file lists, `rtl/qm.f` for all   |
| `dv/`        | testbenches, reference model, checkers, formal, Murphi model    |
| `doc/`       | interface specification, design description, review record     |
| `syn/`       | synthesis and layout configuration for the OpenROAD flow       |
| `sw/`        | register header                                                 |

## Build and test

The test command, which CI runs, is

```
make ci
```

It runs `make lint` (Verilator -Wall and slang), `make elab` (Yosys finds no
latch, loop, undriven or multiply driven net), `make test` (unit tests, the
reference model's self-test and the FP16 cross-check, on fixed seeds with
assertions on), `make top-quick` (top-level tests with every checker bound),
`make formal` and `make mutants` (planted faults of the units listed in
`dv/mutants/units.txt`). Outside CI, `make top-full` runs every top-level
test, `make model` runs the sideband protocol model (Debian package rumur),
and `make synth`, `make pnr` and `make gls` run the OpenROAD flow.

## Status

All twelve units are in RTL and wired into `qm_top`, and each has its own
self-checking unit test. The top-level testbench runs one, two and four
instances against a shared DRAM model and a shader model, and compares the
per-tile lists of every epoch and the final color, depth and stencil images
with the reference model bit for bit. The register and event-counter work is
not complete: the counter space of the register map is reserved and empty.
Coverage measurement and layout sign-off have not been run.

## Measured results

The figures below come from the make target named beside each one. Targets
are the customer's.

| Target | Figure | Measured | Make target |
|---|---|---|---|
| Binner, single-tile triangles, 20% write backpressure, mesh order | at least 0.5 triangle per clock | 0.512 | `make top-quick` (`binner_rate`) |
| Binner, scattered single-tile triangles (reported beside) | none | 0.39 triangle per clock (list writer alone) | `make test` (`list_wr`) |
| Tile gap with lists prefetched | at most 16 cycles | 10 cycles | `make top-quick` (`tile_gap`) |
| Blend latency, no earlier overlapping quad | at most 12 cycles from return | missed, up to 27 (RGBA8) and 55 (RGBA16F) at the top level; 10 cycles retire to write in the unit | `make top-quick` (`blend_latency`), `make test` (`blend`) |
| Last tile store after the last return, RGBA8 4x | at most 400 cycles | 195 (seed 1), 427 (seed 2), one instance | `make top-quick` (`frame_end`) |
| Clock | 533 MHz at the slow corner | see `doc/implementation.rst` and known issues | `make synth UNIT=...` |

Other checks that were run:

| Check | Result | Make target |
|---|---|---|
| Verilator -Wall and slang on `qm_top` | clean, waivers in `rtl/lint_waivers.vlt` with reasons | `make lint` |
| Yosys elaboration of `qm_top` | no latch, loop, undriven or multiply driven net | `make elab` |
| Unit tests, model self-test, FP16 cross-check against softfloatpy | all pass on fixed seeds | `make test` |
| Free-list allocator, no block handed out twice, nothing lost | unbounded proof (PDR) passes | `make formal` |
| qm_order retire order, each tag retired once | bounded check to depth 12 at four tags passes, not a full proof | `make formal` |
| Sideband protocol, four instances, deadlock, common cut, no double draw | no error in 144,582 states | `make model` |
| Planted faults | 30 drawn, 21 caught, 9 listed in `dv/mutants/survivors.txt` | `make mutants` |

## Known issues

Each line is a missed target, a failing test, a feature not yet built, or a
weakness found by a test or by reading.

- Blend latency at the top level: return to retire plus the late-result
  delay reaches 27 cycles at RGBA8 and 55 at RGBA16F on seeds 1 and 2,
  against 12 (`make top-quick`, `blend_latency`, listed in
  `dv/known_failures.txt`). New returns queue behind quads released from the
  payload RAM in qm_order. The blend itself takes 10 cycles from retire.
- Frame end: the last resolved-color store is issued 195 cycles (one
  instance) and 185 cycles (four) after the last return on seed 1, but 427 on
  seed 2 with one instance, against 400 (`make top-quick`, `frame_end`).
  Sample and D24S8 stores, when the descriptor asks for them, follow the
  resolved store and are not counted.
- Blend latency is measured only as return to retire plus three cycles,
  because no documented signal marks the color-slot write yet.
- Timing after synthesis at the slow corner (`make synth UNIT=...`):
  qm_order misses by 643 ps (abort fan-out into the successor array) and
  216 ps (retire list choice to successor write), qm_setup by 6.4 ps
  (high-fanout ready flop). qm_blend synthesis did not finish in 26 minutes,
  and a one-lane estimate misses by up to 180 ps. qm_axi_regs, qm_resolve,
  qm_zs, qm_list_wr, qm_tile_sched and qm_top have not been synthesized.
- Layout: no unit has finished `make pnr`. qm_setup, qm_order, qm_bin_walk
  and qm_raster are each over 40,000 cells and need reduced sizes.
- Coverage (90% of lines and branches, and the test plan's cover points) is
  not measured yet.
- The qm_order ordering properties are checked only to a bounded depth (12
  cycles at four tags in `make formal`, 15 to 17 cycles at eight tags by
  hand). The unbounded proof did not finish.
- Nine planted faults survive the unit tests (`dv/mutants/survivors.txt`).
  Seven are believed equivalent but not proved, and two (m06, m12) need new
  tests.
- Event counters are not built. The register map reserves their space.
- `partial_8k` (one instance at 8192x8192 with partial renders) timed out
  after 40 minutes and has no result.
- Top-level tests not yet written: an abort with a full scoreboard, a far
  marker together with a watermark, and a third tile waiting for a color
  slot under long shader latency.
- `window` and `window_nomarker` take identical cycle counts, and so do
  `partial` and `partial_additive`, so they may exercise the same path.
- On sparse frames (one or two triangles per tile) the list fetch does not
  hide three DRAM round trips per tile. The qm_tile_sched unit test saw up
  to 1,353 cycles at the worst tile boundary of a sparse 8192x8192 frame.
- After a partial render a new stop is taken only once both watermark
  inputs have been seen clear. A watermark still violated after the release
  therefore leads to out of memory instead of a second partial render.
- qm_resolve stores one tile at a time. With sample and D24S8 stores asked
  for, a second tile that ends together with the first waits about 1,300
  cycles for its resolve.
- qm_axi_regs buffers 128 beats for render fetch, so that class alone can
  keep only 4 KB in flight, below the 8 KB that covers 200 cycles of
  latency.
- qm_raster and qm_zs use 42- to 48-bit adders in single stages, and qm_zs
  passes `bl_rt_ready` combinationally to its input readies. Their timing is
  unproven.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | ports, beats, memory formats, numeric definitions, sideband, errors, registers |
| `doc/design.rst` | internal conventions, streams, phase sequence |
| `doc/units/*.rst` | one design description per unit |
| `doc/design_review.rst` | review findings, fixes and covering tests |
| `doc/protocol_model.rst` | the sideband protocol model and its findings |
| `doc/verification.rst` | test plan, tiers and results |
| `doc/implementation.rst` | synthesis and layout flow, constraints and results |
