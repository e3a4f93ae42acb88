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
- APB registers with job descriptors, error capture and 25 event counters,
  and AXI arbitration by traffic class with shared read credits.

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
with the reference model bit for bit. Random scenes of 1,500 triangles on
384x384 run out of tags, rotate every depth context and color slot, evict
from the tail cache and chain list blocks. Event counters are read over APB
and checked against the model. Two of the four performance targets are met,
and five units still miss 533 MHz or have no synthesis figure (known issues
below). Layout sign-off has not been run.

## Measured results

The figures below come from the make target named beside each one. Targets
are the customer's.

| Target | Figure | Measured | Make target |
|---|---|---|---|
| Binner, single-tile triangles, 20% write backpressure, mesh order | at least 0.5 triangle per clock | 0.512 | `make top-quick` (`binner_rate`) |
| Binner, scattered single-tile triangles (reported beside) | none | 0.39 triangle per clock (list writer alone) | `make test` (`list_wr`) |
| Tile gap with lists prefetched | at most 16 cycles | 3 cycles | `make top-quick` (`tile_gap`) |
| Blend latency, no earlier overlapping quad | at most 12 cycles from return to the color-slot write | missed: about 98.6% of quads at 12, worst 764 to 2,303 with 20 to 40 cycles of shader latency and 30 to 41 with 20 to 2,000 | `make top-full` (`blend_latency` matrix), seed 1 in `make top-quick` |
| Last tile store after the last return, RGBA8 4x | at most 400 cycles | missed on two seeds: 206 to 297 on seeds 1, 2 and 8, 417 on seed 9 and 559 on seed 4 with one instance; 207 and 208 with two and four | `make top-full` (`frame_end` matrix), seed 1 in `make top-quick` |
| Clock | 533 MHz at the slow corner | met by seven of the ten units synthesized, missed by qm_list_wr, qm_tile_sched and qm_zs, see `doc/implementation.rst` | `make synth UNIT=...` |
| Memory | 32 bytes per clock | 32.0 bytes per clock for a long render fetch at 200 cycles of latency | `make test` (`axi_regs`) |

Other checks that were run:

| Check | Result | Make target |
|---|---|---|
| Verilator -Wall and slang on `qm_top` | clean, waivers in `rtl/lint_waivers.vlt` with reasons | `make lint` |
| Yosys elaboration of `qm_top` | no latch, loop, undriven or multiply driven net | `make elab` |
| Unit tests, model self-test, FP16 cross-check against softfloatpy | all pass on fixed seeds | `make test` |
| Top-level quick tier (random scenes, watertight meshes, partial renders, errors, measurements) | passes apart from the listed known failures | `make top-quick` |
| Free-list allocator, no block handed out twice, nothing lost | unbounded proof (PDR) passes | `make formal` |
| qm_order retire order per position, each tag retired once, across an abort | k-induction proof at four tags passes, and at eight tags outside CI (`sby -f dv/formal/order/qm_order.sby kind8`, about 7 minutes) | `make formal` |
| Sideband protocol, four instances, up to three partial renders, deadlock, common cut, no double draw | no error in 270,982 states | `make model` |
| Planted faults | 30 in the table, 22 caught, 8 listed in `dv/mutants/survivors.txt` | `make mutants` |

## Known issues

Each line is a missed target, a failing test, a feature not yet built, or a
weakness found by a test or by reading. The failing tests are also listed in
`dv/known_failures.txt`.

- Blend latency: most quads are written exactly 12 cycles after their return,
  but during a sustained burst of returns the single retire port is taken by
  fresh returns every cycle, and a quad that once lost the port waits in the
  round-robin pool of qm_order for up to 2,303 cycles. An eight-entry
  priority queue for such quads was tried and withdrawn, because it moved
  more quads to 13 to 17 cycles and left the tail. The pool must be served in
  the order quads became ready, with a wait bound far below 255 selections.
- Frame end: 559 cycles on seed 4 and 417 on seed 9 with one instance,
  against 400. On these seeds qm_blend's interlock parks hundreds of quads
  per tile and each replay takes a retire cycle, so the retire stream runs
  below the return rate and over 200 returned quads still wait in qm_order
  when the last quad returns. A fix belongs in the retire choice (avoid a
  position retired in the last nine cycles) or in the replay path. With
  sample and D24S8 stores
  also asked for, the last store of any kind came 1,470 cycles after the last
  return on seed 1 (earlier RTL), because qm_resolve still stores one tile
  at a time. A copy engine that lets the next tile resolve while the
  previous tile's sample stores drain was built and backed out, because two
  of three seeds of the resolve unit test stalled with it.
- Timing after synthesis at the slow corner: qm_tile_sched misses by
  3,042 ps (a decoder write enable built from the read router drives 89
  pins) and qm_list_wr by 314 ps (each bank's accept signal is
  combinational across the four banks), and qm_zs by 14,990 ps (the late
  test's bank address drives 512 macro pins). qm_blend, qm_resolve and
  `qm_top` have no synthesis figure of their current RTL. The qm_order figure is of an earlier
  version of the retire selection.
- Layout: `make pnr` has not been run to the end for any unit, and
  qm_list_wr (537,017 cells) cannot be split into layout blocks under
  60,000 cells without RTL changes.
- Coverage (90% of lines and branches, and the test plan's cover points) is
  not measured.
- `abort_full`: after a software abort the other instance reports
  ERR.REMOTE, which the test does not expect, and the job started after the
  interrupt never sets DONE. Whether the test or the design is wrong has not
  been found.
- `axi_error` in the record re-miss class: after instance 0 has finished its
  abort, instance 1 still accepts triangles.
- `window` and `window_nomarker`: the window-wait counter reads 65 to 68
  cycles more than the testbench sees at the sideband.
- `winp` lags `cutp` by one cycle after each accepted triangle, against the
  interface's rule that `winp` is never below `cutp`. It only lowers the other
  instances' window limits, so it is counted and not failed.
- `partial_8k` (four instances at 8192x8192 with partial renders) and
  `partial_sync` (four stop requests in one cycle) have not finished a run.
  `make top-full` as a whole has not been run.
- On sparse frames (one or two triangles per tile) the list fetch does not
  hide three DRAM round trips per tile. The qm_tile_sched unit test saw up
  to 1,155 cycles at the worst tile boundary of a sparse frame.
- qm_tile_sched now assumes `ax_abort` is held for at least two cycles. The
  top-level abort tests cover it, but no assertion states it yet.
- Planted faults that survive are listed in `dv/mutants/survivors.txt`.
  Several are believed equivalent but are not proved by eqy.
- `make ci` takes longer than 60 minutes on two cores. Pinned to two cores
  of this machine, lint took 26 s, elab 110 s, test 814 s, top-quick
  1,254 s and formal 38 s, and the mutants had run 13 of 30 after 16
  minutes, so the whole is about 74 minutes. On six cores `.ci/run` took
  25 minutes. The mutant runs build a unit test each and need to share
  builds or run fewer seeds.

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
