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
latch, loop, undriven or multiply driven net), `make test` (unit tests on
fixed seeds with assertions on) and `make mutants` (planted faults of the
units listed in `dv/mutants/units.txt`). `make model` runs the sideband
protocol model outside CI (Debian package rumur).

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
| Binner, single-tile triangles, 20% write backpressure, mesh order | at least 0.5 triangle per clock | 0.512 | `make -f dv/unit/model/test.mk test-top` (`binner_rate`) |
| Binner, scattered single-tile triangles (reported beside) | none | 0.39 triangle per clock (list writer alone) | `make test` (`list_wr`) |
| Tile gap with lists prefetched | at most 16 cycles | 10 cycles | `make -f dv/unit/model/test.mk test-top` (`tile_gap`) |
| Blend latency, no earlier overlapping quad | at most 12 cycles from return | 10 cycles retire to write in the unit, see known issues for the top level | `make test` (`blend`) |
| Last tile store after the last return, RGBA8 4x | at most 400 cycles | see known issues | `make -f dv/unit/model/test.mk test-top` (`frame_end`) |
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

