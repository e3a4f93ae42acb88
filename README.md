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

It runs `make lint` (Verilator -Wall, slang, and Verilog-2005 parsing by
Icarus and Yosys), `make elab` (Yosys finds no latch, loop, undriven or
multiply driven net), `make test` (unit tests, the reference model's
self-test and the FP16 cross-check, on fixed seeds with assertions on),
`make top-quick` (top-level tests with every checker bound), `make formal`
and `make mutants` (planted faults of the units listed in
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
and checked against the model. Three of the four performance targets are
met. Every unit meets 533 MHz at the slow corner after synthesis, and
`qm_top`, synthesized bottom-up from the unit netlists and timed as a whole,
meets it too (2.55 million cells, worst slack +9.5 ps). Layout
sign-off has not been run.

## Measured results

The figures below come from the make target named beside each one. Targets
are the customer's.

| Target | Figure | Measured | Make target |
|---|---|---|---|
| Binner, single-tile triangles, 20% write backpressure, mesh order | at least 0.5 triangle per clock | 0.512 | `make top-quick` (`binner_rate`) |
| Binner, scattered single-tile triangles (reported beside) | none | 0.39 triangle per clock (list writer alone) | `make test` (`list_wr`) |
| Tile gap with lists prefetched | at most 16 cycles | 3 cycles | `make top-quick` (`tile_gap`) |
| Blend latency, no earlier overlapping quad | at most 12 cycles from return to the color-slot write | missed: 99.7 to 99.8% of counted quads at 12, the rest up to 93 cycles with 20 to 40 cycles of shader latency and up to 46 with 20 to 2,000 (seeds 1 to 5, one and four instances, both formats) | `make top-full` (`blend_latency` matrix), seed 1 in `make top-quick` |
| Last tile store after the last return, RGBA8 4x, resolved color | at most 400 cycles | 175 to 209 cycles on seeds 1 to 10 with one instance, 194 with four on seed 4; 174 to 197 with two and four instances on seeds 1 to 10 and 342 to 354 with the last two tiles together, measured before the copy engines were merged | `make top-full` (`frame_end` matrix), seed 1 in `make top-quick` |
| Last store of any kind, sample and D24S8 stores as well (reported beside) | none | 1,477 cycles (resolved color 194) on seed 1, limited by the 1,152 store beats of the last tile | `make top-full` (`frame_end` with `stores=all`) |
| Clock | 533 MHz at the slow corner | met: every unit at +43.9 ps (qm_list_wr) or more, `qm_top` at +9.5 ps with no negative slack, see `doc/implementation.rst` | `make synth UNIT=...`, `make synth` |
| Memory | 32 bytes per clock | 32.0 bytes per clock for a long render fetch at 200 cycles of latency | `make test` (`axi_regs`) |

Other checks that were run:

| Check | Result | Make target |
|---|---|---|
| Verilator -Wall and slang on `qm_top` | clean, waivers in `rtl/lint_waivers.vlt` with reasons | `make lint` |
| Verilog-2005 parsing: Icarus `-g2005` elaboration of `qm_top` and of each unit alone, Yosys `read_verilog` of every file with `QM_ASAP7_MACROS` | clean | `make lint` |
| Yosys elaboration of `qm_top` | no latch, loop, undriven or multiply driven net | `make elab` |
| Unit tests, model self-test, FP16 cross-check against softfloatpy | all pass on fixed seeds | `make test` |
| Top-level quick tier (random scenes, watertight meshes, partial renders, errors, measurements) | passes apart from the listed known failures | `make top-quick` |
| Free-list allocator, no block handed out twice, nothing lost | unbounded proof (PDR) passes | `make formal` |
| qm_order retire order per position, each tag retired once, across an abort | k-induction proof at four tags passes, and at eight tags outside CI (`sby -f dv/formal/order/qm_order.sby kind8`, about 7 minutes) | `make formal` |
| Sideband protocol, four instances, up to three partial renders, deadlock, common cut, no double draw | no error in 270,982 states | `make model` |
| Four instances at 8192x8192 with partial renders (`partial_8k`) | passes, four partial renders, 2,937,315 cycles, 3,966 CPU s | `make top-full` |
| Sideband abort while another instance reads its descriptor (`abort_start`, both variants) | passes, 26 to 40 CPU s per run | `make top-full` |
| Four instances reaching the watermark in one cycle (`partial_sync`) | passes, 17 partial renders, a stop raised by all four in one cycle 18 times, 1,101 CPU s | `make top-full` |
| Planted faults | 30 in the table, 25 caught, 3 proved equivalent by Yosys equivalence passes (`dv/mutants/equiv.ys`), 2 waived with reasons in `dv/mutants/survivors.txt` | `make mutants` |
| Line and branch coverage of the RTL | 99.7% of lines and 99.8% of branches as Verilator counts them, from the unit tests and 21 of the 23 top-quick runs, measured before the layout split | `make coverage` |
| Time of `make ci` on eight cores | 25 min 51 s from a clean clone, top-quick 1,886 CPU s | `.ci/run` |
| Time of `make ci` on two cores | 49 minutes (lint 23 s, elab 108 s, test 742 s, top-quick 1,446 s, formal 54 s, mutants 579 s) on a loaded machine, before the last merges | `make ci` pinned with `taskset -c 0,1` |

## Known issues

Each line is a missed target, a failing test, a feature not yet built, or a
weakness found by a test or by reading. The failing tests are also listed in
`dv/known_failures.txt`.

- Blend latency: with fresh returns always taking the retire port and the
  successors of a retired quad held in a ten-cycle cooling line, 99.7 to
  99.8% of counted quads are written 12 cycles after their return. Of the
  rest, 81 to 93% returned fewer than ten cycles after an earlier quad at
  the same position had returned. qm_blend reads the destination in its
  first stage and writes it in its tenth, so such a quad cannot be written
  within 12 cycles of its return by any retire choice. The others wait for a
  retire cycle that no fresh return takes. The cooling line costs 3.1% of the
  cycles of a blend-bound scene (RGBA8, seed 1). Three designs of the retire
  choice (fresh returns first, a priority queue, the cooling line) have
  missed the target. The test counts a quad as having no earlier overlapping quad
  pending once the earlier quad has returned, not once it is written.
- Timing margins are thin in two places: `qm_top` meets the clock by 9.5 ps
  on a path from the instance strap, which is timed as an ordinary input,
  and qm_list_wr by 43.9 ps in its own run. The reset recovery checks and
  every figure after placement are open until a layout runs.
- Layout: `make pnr` has not finished for any unit, and no layout was run
  with the current RTL. Every block of the layout partition is under 60,000
  cells except `qm_order` (66,944) and `u_stamp` of qm_raster (62,880).
- Coverage was measured on the RTL before the layout split, so the modules
  added for it (`qm_list_line`, `qm_zs_pend_ctx`, `qm_resolve_filter_row`,
  `qm_setup_edge_mac`, `qm_ts_lists`) are not in the figure. Verilator
  counts only procedural blocks and their branches, five files have no point
  in it, and eight branches are never reached and have not been classified.
- `make top-full` has not been run as a whole. On the RTL at the start of the
  last round of changes, 25 of its random runs (random order, one and two
  instances on seeds 1 to 10, four instances on seeds 1 to 4 and 6) were run with a limit of 7,200 s per run because of
  machine load, and all passed except four instances on seed 6, which misses
  the cover point of a list of two or more blocks (also on the current RTL,
  listed). On the current RTL, 20 directed runs of the tier passed with none
  failing: partial with one, two and four instances, partial_ended,
  partial_additive, partial_marker with two and four, watertight and
  watertight_blend, window, window_nomarker, reset_mid, axi_error in
  classes 0 to 4 with four instances, and random at 256x256 on seed 5. The
  rest of the tier, including every random run with a fixed read latency,
  with backpressure or in reverse order, was not run in it (nine
  reverse-order runs, seeds 1 to 3 at each instance count, passed alone).
- The CPU time of `make top-quick` (2,290 s plus a 401 s build at a load of
  14 to 16) is above the 1,500 s that the verification plan sets for it.
- An instance whose job is started after another instance's abort has
  already ended does not see that abort, and it waits at its first barrier
  until software aborts it. Software must start the next job only when every
  instance shows abort done.
- If another instance aborts in the one cycle between the end of a job and
  its return to idle, the instance runs a short abort of its own after the
  job has completed.
- The performance table of `doc/units/qm_tile_sched.rst` was not measured
  again after block writes, records and next pointers each took one more
  register stage. The tile gap of the quick tier is still 3 cycles.
- On sparse frames (one or two triangles per tile) the list fetch does not
  hide three DRAM round trips per tile. The qm_tile_sched unit test saw up
  to 1,155 cycles at the worst tile boundary of a sparse frame.
- Two planted faults in qm_resolve are waived, because each register they
  change is read only while a valid pulse that loads it is high. The proof
  at `qm_resolve` level ran past 20 minutes and 6 GB. The survivors are
  proved equivalent with Yosys's own equivalence passes, not eqy, because
  eqy split one module into 9,712 partitions and its partition merge
  crashed.
- The `make ci` time of 49 minutes on two cores was measured before the
  last two rounds of changes and on a loaded machine.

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
