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

## Measured results

The customer's targets and the results measured against them are listed
below, each with the make target that measured it and the commit whose
sources it ran on.

| Target | Figure | Measured | Make target |
|---|---|---|---|
| Binner rate, single-tile triangles, 20% write backpressure, mesh order | at least 0.5 triangle per clock | met, 0.902 on seed 1 (`make top-quick` on a60fecf, where a block allocation stalls its bank for one cycle), 0.951 to 1.000 on seeds 1 to 5 with the same options before that change (RTL of a84b073) | `make top-quick` (`binner_rate`) |
| Tile gap, lists prefetched | at most 16 cycles | met, 3 cycles after the first four tiles (`.ci/run` of 1a577e8) | `make top-quick` (`tile_gap`) |
| Tile gap, sparse 2048x2048 frame, one or two small triangles per tile | at most 16 cycles | missed, median 152 cycles with one and four instances against a store bound of 132 per tile (seed 1, simulator sources of 1f6d1d1) | `make top-quick` (`sparse`), `make top-full` |
| Blend latency with no earlier overlapping quad pending (Interface Specification, section 3.3) | at most 12 cycles from return to color-slot write | met, worst 12 over 5,783,838 quads in the 44 runs of the matrix (edf05d0) | `make top-full` (`blend_latency`) |
| Frame end, last tile store after the last return, RGBA8 4x resolved color | at most 400 cycles | met, 177 to 204 cycles on seeds 1 to 10 with one, two and four instances, 339 to 355 with the last two tiles together, 183 to 191 with sample and D24S8 stores as well (simulator sources of 2635225) | `make top-full` (`frame_end`) |
| Clock | 533 MHz at the slow corner | met after synthesis by every unit, the thinnest qm_resolve at +140.0 ps (698f041), and by `qm_top` at +106.0 ps on the unit netlists of bdfde2f, on a path from the abort of qm_axi_regs into qm_tile_sched | `make synth UNIT=...`, `make synth`, `make sta-top` |
| Memory bandwidth | 32 bytes per clock | at 200 cycles of read latency, 32.0 for the render fetch alone in the unit test (c58168c) and in its best 256 cycles at the top level, and 23.0 to 23.2 for all traffic of four instances at 64 reads outstanding (RTL of 54c8c0f) | `make test` (`axi_regs`), `make top-quick` and `make top-full` (`read_depth`) |

## Status

All twelve units are in RTL and wired into `qm_top`, each with its own
self-checking unit test. The top-level testbench runs one, two and four
instances against a shared DRAM model and a shader model, and compares the
tile lists of every epoch and the final color, depth and stencil images
with the reference model bit for bit. The binner rate, blend latency and
frame-end targets are met. The tile gap is met with lists prefetched and
missed on sparse frames, whose tiles are paced by the resolved store or,
without it, by the loop through the four depth contexts. The clock is met
by every unit after synthesis and by `qm_top` on the unit netlists. The
layout is of the partition blocks, unit by unit (Implementation, section
7), with port budgets on the boundaries between blocks of one unit
(Implementation, section 2.2). Fifteen of the 48 blocks have passed under
those budgets (the block table of the Implementation, section 8).

## Build and test

The test command, which CI runs, is

```
make ci
```

It runs `make lint` (Verilator -Wall and slang on both builds, and
Verilog-2005 parsing by Icarus and Yosys), `make elab` (Yosys elaboration of
`qm_top`), `make test` (unit tests, the reference model's and testbench's
self-tests, the FP16 cross-check and the RAM wrapper check) and
`make top-quick` (top-level tests with every checker bound), both on a build
with coverage and assertions on, then `make coverage-check`, `make formal`
and `make mutants`. The stages run in three lanes, and their start, end and
CPU time go to `build/ci/stages.txt`.

Outside CI, `make top-full` runs every top-level test and skips those that
passed on the same sources (`make top-full-table` prints the results), and
`make model` runs the sideband protocol models (Debian package rumur).
`make synth` and `make sta-top` synthesize the units and time `qm_top`,
`make pnr` lays out the partition blocks (`make pnr BLOCK=<block>` for one),
and `make gls` and `make gls-top` simulate netlists.

The other checks are listed below, with the `.ci/run` of ff27ee6 for those
of `make ci`. Every stage of that run passed.

| Check | Result | Make target |
|---|---|---|
| Lint of `qm_top` and of each unit | clean with behavioural RAMs and with `QM_ASAP7_MACROS` and the macro models, waivers with reasons in `rtl/lint_waivers.vlt` | `make lint` |
| Elaboration of `qm_top` | no latch, loop, undriven or multiply driven net | `make elab` |
| Unit tests, model self-test, FP16 cross-check | all pass on fixed seeds | `make test` |
| Testbench self-test, known-failure verdicts of `run_top` and the cover-point check on fabricated runs included | passes | `make -f dv/unit/model/test.mk test-tb-selftest` (in `make test`) |
| RAM wrapper, four-state, 21 depth and width pairs with masks | passes in the macro build and the plain build, no X read | `make -f dv/unit/model/test.mk test-ram` (in `make test`) |
| Top-level quick tier | 55 of 56 runs pass, and `sparse` with four instances fails as listed | `make top-quick` |
| Top-level full tier | 378 of 380 runs passed on the sources of edf05d0, the last whole run, and the two `sparse` runs are listed known failures (Verification Plan, section 13.1). On the simulator sources of ed4d091 the tier was stopped after its first 169 of 516 runs (frame_end, counters, and the random matrix of latency, backpressure, reverse and random order on seeds 1 to 10), and all 169 passed. `partial` with one instance, run alone on the same sources, fails (Known issues). On the simulator sources of d975a45, which check the ports quiet from reset to the first job start, its 118 reset, start-probe, ring-resize, abort and job-repeat runs passed, the 50 `reset_sweep` runs among them. On a60fecf, after the list writer's handshake and block grant changed, its 70 `reserve_catchup`, `ring_resize`, `reset_mix`, `abort_restart` and `stop_bound` runs passed | `make top-full` |
| Code coverage and cover points | 100% of lines (1,384), 99.8% of branches (2,057 of 2,062), 96.6% of toggle points (10,287 of 10,644), 25 of 25 cover points over the passing runs | `make coverage-check` |
| Formal | free-list allocator unbounded (PDR), `qm_order` retire order by k-induction at four tags | `make formal` |
| Protocol models | no error in 273,503 states of the sideband model, and in 206,524 states of the start and abort model with three instances | `make model` |
| Planted faults | 31 planted, 26 caught, 3 proved equivalent, 2 waived with reasons in `dv/mutants/survivors.txt` | `make mutants` |
| Gate-level | reset check passes on all twelve unit netlists, `reverse_return` passes on the whole `qm_top` netlist (sources of 2635225) | `make gls UNIT=...`, `make gls-top` |
| Time of `make ci` on two cores | 51 min 6 s for `.ci/run` of ff27ee6 (3,059 s and 6,032 CPU s in `make ci`), pinned to two processors with nothing else running on the machine, within the 60 minutes allowed. `.ci/run` of 1c2154d passed every stage in 67 min 18 s beside two layout flows at a load average of about 11, which is no measurement of its time (Verification Plan, section 13.3) | `.ci/run` pinned with `taskset -c 0,1` |

## Known issues

Each line is a missed target, a failing test, a feature not yet built, or a
weakness found by a test or by reading. The failing tests are also listed in
`dv/known_failures.txt`, each with the exit status and the failure line that
it allows, and any other failure of a listed test fails.

- On the sparse 2048x2048 frame every tile gap is above 16 cycles (known failure `sparse`). With the resolved store the bound is 132 cycles per tile and the median gap 152, because the memory's WREADY stalls stretch the 128 store beats to 160 cycles. With `+stores=none` the median is 26, paced by the loop through the four depth contexts (qm_resolve Unit Description, section 5.2, and qm_tile_sched Tile Scheduler, section 9.2).
- Sparse case of the qm_tile_sched unit test: 10, 8 and 12 boundaries inside a render phase are above 16 cycles on seeds 1 to 3, worst 166, each tile waiting for its record, list block and primitive block in turn, cause not isolated, and with four instances each binner keeps one list lane (qm_tile_sched Tile Scheduler, section 9.1).
- Layout: 17 of the 48 partition blocks have passed under their current keys (syn/pnr_passed.txt): qm_axi_regs (+32.9 ps WC setup, BC hold +11.8 ps, 15.07 GB, 9204dfb), qm_axi_regs_rd (+12.2 ps WC setup, 10.78 GB, 9204dfb), qm_zs_out (+262.6 ps WC setup, BC hold +5.4 ps, 9.37 GB), qm_zs_late (+41.2 ps WC setup, 4.50 GB), qm_zs_quad (+75.8 ps, 7.72 GB), qm_zs_hiz, qm_zs_pick, qm_zs_early and qm_zs_pend (5de8446), qm_prim_in and qm_prim_wr (f0235f4), qm_tile_sched, qm_ts_order, qm_ts_lists (+3.6 ps WC setup, 16.01 GB) and qm_ts_primcache (+31.1 ps, 13.53 GB) (ed97d98), and qm_blend_u8 and qm_bin_walk_scan (e6f9945). The five blocks of qm_list_wr, the blocks of qm_raster, qm_resolve and qm_setup, qm_axi_regs_wr, the four of qm_order, the other qm_zs blocks and most of qm_blend and qm_bin_walk have not passed on their current sources. The full queue takes well over a day of flow time (Implementation, section 8).
- The five blocks of qm_list_wr (qm_list_wr, qm_list_bank, qm_list_victim, qm_list_alloc and qm_list_wb) have no passing layout on the current sources (a60fecf), so the catch-up reserve and run-state repairs of the list writer are not yet in a passing layout. On a60fecf qm_list_wr was routed clean and missed WC setup by 2.8 ps from the record-response flop `rsp_valid_q[1]` to its output, whose budget of 1,591 ps leaves the banks the time to stall on it, and qm_list_bank missed by 63.0 ps after global routing on `vb_take`, which follows the victim buffer's hit through one gate (Implementation, sections 2.2 and 8). qm_list_victim, qm_list_alloc and qm_list_wb were run only partly on these sources: qm_list_victim missed by 6.7 ps after global routing on its lookup output `look_seq[28]`, qm_list_alloc by 12.4 ps after global routing on its block output `block[110]`, and qm_list_wb did not reach the clock tree before the runs were stopped. Runs on earlier sources missed the clock on three other paths, which a60fecf removes: a bank's set into the bitmap macros, the allocator's grant into the s5 stall of a bank (-142.9 ps after the clock tree) and the ready of one bank into the valid of another (qm_list_wr Unit Description, sections 3.1, 3.4 and 3.5).
- qm_order_retire has failed twice. After an out-of-memory end at 11.3 GB it was routed clean on ed97d98 under the shared-slack table and missed WC setup by 10.0 ps, on the combinational path from the cut input `head_vec[235]` to the cut output `ctx_ready[1]`. The block now registers that merge (4ad049c), so `ctx_ready` leaves it from flops and the slot-wait flag follows one cycle later with the same count, and it has +147.8 ps after synthesis alone. It has not been laid out since, and the new qm_order table moves the keys of qm_order and qm_order_alloc, which passed on ed97d98 (Implementation, sections 2.2 and 8).
- qm_resolve was ended by the out-of-memory killer in detailed routing at 18.0 GB (8b9fe38), its second failure, in a 191 um die set by its 7,618 port bits. The setting `QM_PNR_CUT_PORTS=drop`, which leaves out the ports of a block that only cut cells touch, is now given to qm_resolve, qm_resolve_store, qm_raster and qm_raster_stamp, and to qm_zs and qm_zs_pend. It takes qm_resolve to 3,740 port bits and a 94 um die, still set by its pins (the depth command, slot write and read data of u_prep, which are unit ports), and the qm_zs unit-logic block from 18,770 port bits and a 470 um die to 7,661 bits and 192 um, with the D24S8 banks laid out once as qm_zs_bank. Of the new qm_zs blocks, qm_zs_late, qm_zs_quad, qm_zs_hiz, qm_zs_pick, qm_zs_early and qm_zs_pend have passed layout, and qm_resolve has not been laid out in its new die (Implementation, sections 6.1, 6.4, 7 and 8). qm_axi_regs is not split, because its 18,477 cells are far below the split size and its die is set by its 6,730 port bits, nearly all of them ports of the unit; it is laid out alone at 16 GB instead (Implementation, sections 6.4 and 8).
- qm_resolve_store, qm_setup, qm_setup_div_lo and qm_raster_hiz are estimated at 17 GB from 54,324 to 56,704 cells, above the split size of about 40,000 cells but within the split rule, so the out-of-memory killer can still end them while other work runs (Implementation, sections 6.4 and 7).
- Minimum port delays come from one reference flop, which leaves the skew to the capturing flops to hold repair (Implementation, section 2.1).
- Cut-boundary budgets: every block of qm_list_wr, qm_setup and qm_axi_regs meets its table after synthesis alone, the thinnest `qm_list_bank` at +27.4 ps (a60fecf) from the victim buffer's hit through one gate to its take, which leaves 69 ps for that gate and the port buffers of a layout, `qm_axi_regs_rd` at +52.9 ps and `qm_axi_regs` at +54.0 ps. Every qm_zs block meets its new table after synthesis alone, the thinnest qm_zs_pend_ctx at +44.2 ps and qm_zs_quad at +51.0 ps. Every block of qm_raster and qm_resolve meets its table after synthesis alone (ad9adf7), the thinnest `qm_resolve_copy` at +3.8 ps on a handshake from the store through two gates and back, which leaves it little for layout, and `qm_raster` at +28.0 ps (Implementation, section 2.2).
- The synthesis margin is thinnest in qm_resolve (+140.0 ps on 698f041), on an unplaced netlist, and qm_list_wr has +220.2 ps (a60fecf), where its slack moved between +78.3 and +263.9 ps with small changes of the bitmap (Implementation, section 3).
- `rst_n` of `qm_top` has no recovery or removal figure before layout (Implementation, section 4).
- Both gate-level checks are of the unit netlists of 2635225. `qm_top` is timed on the unit netlists of the current sources (bdfde2f), but the reset check and the top-level test have not run on the netlists of qm_zs, qm_axi_regs, qm_list_wr and qm_raster that changed after 2635225 (Implementation, sections 4 and 5).
- The whole `qm_top` netlist has passed one gate-level test only (`reverse_return`, seed 1, over an hour to build), in two-state simulation, and the unit reset check covers control outputs for 32 clocks after reset (Implementation, section 5).
- `make top-full` last ran whole on the sources of edf05d0. On ed4d091 it was stopped after 169 of its 516 runs, all passing, and the binner-rate, tile-gap, blend-latency, partial-render, reset, abort, interface-rule and store-order runs of the tier have not run on the changes since edf05d0 (the catch-up reserve, the two-sample sideband reads, the error capture of qm_axi_regs, the RAM wrapper, the qm_zs restructuring, the registered record-blocked flag of qm_list_wr). The tests added with those changes (`reserve_catchup`, `ring_resize`, `reset_mix`, `fetch_order` on even tiles, the `reset_sweep` aborts drawn over the whole job, `store_fair` with a B delay of 4,000, and the error-capture, IRQ_CLEAR, next-frame, counter-timing, STATUS.PHASE and edge scenes) have run alone, in top-quick or in the unit tests, not in a whole tier (Verification Plan, section 13.2).
- Quads that return behind a pending quad have no latency target and were written up to 94 cycles after the end of that quad (Verification Plan, section 13.1).
- An address already presented at an abort is held to its handshake, so the bundle shows the abort at least one cycle after `active` drops, and the other instances wait at their barriers meanwhile (Interface Specification, section 11.3).
- Before e5b89d6 an abort after a stale render-fetch response was seen to end once with a tile store after abort done and once with the triangle input not drained, and neither was isolated or has been seen since (Verification Plan, section 12.2).
- Cover point `stop_joint` is required only by a lockstep scene of four identical instances (Verification Plan, section 12.2).
- A start under the tag of an aborted job that some instances never joined is refused with ERR.TAG on every instance (Interface Specification, section 9.5), and the start and abort model has a result for three instances and two tags only and reacts to an abort in one step, so the abort margin in cycles is checked by simulation alone (Sideband Protocol Model, section 5.3).
- Two planted faults in qm_resolve are waived, because their registers are read only while the valid that loads them is high, and the survivors are proved with Yosys's own equivalence passes because eqy crashed (`dv/mutants/survivors.txt`).
- `fetch_order` checks at the ports the render-fetch priority of primitive blocks over the other reads on one instance only. Inside `qm_ts_fetch` a bound checker holds, on every instance and in every run with assertions on, the primitive-block priority, list blocks ahead of records and bitmap bursts, and the lane order, and each of its rules was shown to fire on a fault planted in a scratch copy (Verification Plan, section 11.4).
- RTL rules, read across every file: none of the 177 clocked blocks without reset holds control state. Each holds data that a reset valid, count or state qualifies, or a copy of the configuration or sampled sideband that is read only after a job start. Declarations in qm_bin_walk, qm_setup, qm_list_wr and qm_blend_f16 take their widths from the include files where a name exists, but literal widths that have a name remain in the other units and in part selects and constants throughout. No flop array outside the RAM wrappers exceeds 4,096 bits, but each qm_list_wr bank keeps its 32-entry victim buffer in flops (5,792 bits in seven field arrays), and qm_order keeps its 256-entry tag tables in flops (at most 2,048 bits each). Priority loops over flop arrays remain: 32 deep over the lines in qm_list_bank_look and over the victim slots in qm_list_victim, 64 deep over the primitive cache in qm_ts_primcache, and 256 deep in the pick of qm_order_pick and over the bitmap word in qm_ts_order. The pick lies on the worst path of qm_order, which meets the clock by 262.7 ps after synthesis and by 167.2 ps in `qm_top`, and no other of these loops is on a unit's worst path (Implementation, sections 3 and 4).
- The out-of-memory job of `error_codes` requires ERR.OOM alone only of an instance whose own abort shows first, because the ports do not show which instance ran out of blocks when aborts meet (Verification Plan, section 12.2).
- The write-under-read check was shown to fire on one planted fault (the pending flag of a qm_list_bank line never set), and a render fetch or tile load outside a render phase, which `a_render_reads_in_render` checks, on another. `a_render_end_reads`, which checks that no render-fetch or tile-load read is outstanding at a render end, has fired on no planted fault, because the faults tried leave the render end after the reads of its phase or move the reads past it, and a tile load's stores reach its lines only after the load has returned (Verification Plan, sections 11.4 and 12.2).
- The list case of `reserve_catchup` cannot run out of blocks even with a stop that ignores the triangles in flight, because a list block holds 24 of its five-byte entries and fewer than 48 triangles are binned after a stop, so each tile takes at most two further blocks. It shows that the list reserve of Interface Specification, section 10.9, holds at the ports, not that a catch-up beyond it is prevented (Verification Plan, section 5.2).
- `partial` with four instances takes 846,573 job cycles, because binning slows as the triangles in flight claim the little room left above the small watermarks of that scene. Its coverage run took 787 CPU s in 1,396 s in the pinned `.ci/run` of ff27ee6, and 1,615 s beside two layout flows in that of 1c2154d, against its limit of 1,800 s, and top-quick took 3,634 CPU s with its build against the 1,500 s that CI allows its runs (Verification Plan, sections 6.1, 6.3 and 13.3).
- `partial` with one instance (top-full) fails: the job needs 6,887,876 cycles on seed 1 and 6,761,182 on seed 2 (55 partial renders, passing with `+max_cycles=10000000`) against the 5,000,000 of its run. A guard-band triangle has the whole 256x192 target as its box and so claims 48 list blocks, more than the 28 that the scene's ring of 128 leaves above `list_wm` 100, and no triangle is taken behind it until its entries are written, which brings the stop, so an epoch bins 3 to 78 triangles where it binned 78 to 114 before the reserve counts. This follows the reserve rule of Interface Specification, sections 9.3 and 10.9. After the cycle limit the register reads of the counter check step a design whose triangle input the models no longer drive, so the held-valid assertion of the triangle stream fires and the run ends without its closing line, which `dv/known_failures.txt` cannot list (Verification Plan, section 12.1).
- The reserve counts hold the input while the triangles in flight claim the blocks above the watermarks, so a buffer only a few blocks above its watermark bins one or two triangles per epoch (the list case of `reserve_catchup` on a ring of exactly `list_wm`).
- `stop_bound` bounds the stop and the catch-up at the ports, but bounds the input hold only while the room above the watermarks covers every triangle accepted in the phase, and only on single-tile triangles, because the Interface Specification gives no time for which a triangle stays counted and no rate for multi-tile triangles (Verification Plan, sections 5.10 and 12.4).
- Where Interface Specification, section 9.5, ends the window rule at a drop of `active`, the window check of every run leaves the triangles accepted from that cycle on unchecked, and it leaves a bundle that shows `ended` without `active` out of the limit, although section 9.1 counts such an instance as progress 0 (Verification Plan, section 12.2).
- The top-level simulator starts every register that has no reset at zero, where silicon starts with arbitrary values, so an op held in such a register reaches the ports at power-on only in the unit tests, which start from random values. After a reset in mid-job such registers hold values of the job before, and the `reset_sweep` runs with `+idle=200` check that none of them reaches the ports (Verification Plan, section 5.6). With random start values (`+verilator+rand+reset+2`) top-level runs fail bound checkers of qm_resolve and qm_axi_regs at the start of the run, which has not been looked into.
- The qm_resolve unit test retires tiles in command order only. Tiles that complete after later ones are tested at the top level alone, by `store_order` (Verification Plan, section 5.2).

## Layout

| Folder       | Contents                                                        |
|--------------|-----------------------------------------------------------------|
| `rtl/`       | RTL, one folder per unit, `.f` file lists, `rtl/qm.f` for all   |
| `dv/`        | testbenches, reference model, checkers, formal, Murphi model    |
| `doc/`       | interface specification, design description, review record     |
| `syn/`       | synthesis and layout configuration for the OpenROAD flow       |
| `sw/`        | register header                                                 |

## Documents

| File | Title | Contents |
|---|---|---|
| `doc/interface.rst` | Interface Specification | ports, beats, memory formats, numeric definitions, sideband, errors, registers |
| `doc/design.rst` | Design Description | internal conventions, streams, phase sequence |
| `doc/units/*.rst` | one description per unit | unit design, ports and results |
| `doc/design_review.rst` | Design Review Record | review findings, fixes and covering tests |
| `doc/protocol_model.rst` | Sideband Protocol Model | the sideband and start/abort models and their findings |
| `doc/verification.rst` | Verification Plan | test plan, tiers and results |
| `doc/implementation.rst` | Implementation | synthesis and layout flow, constraints and results |
