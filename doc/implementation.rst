==========================================
Quamash-TBR Implementation
==========================================

1 Flow
======

Quamash-TBR is implemented in ASAP7 with the OpenROAD flow scripts, using the
RVT cells and one clock (``clk``) at 533 MHz (1,876 ps). One configuration and
one constraint file serve the whole design (``qm_top``) and every unit. The
make variable ``UNIT`` selects the top module. A unit is built from the
common files named in ``rtl/qm.f`` and its own list
``rtl/<unit>/qm_<unit>.f``. ``qm_top`` is built from ``rtl/qm.f`` with every
unit list it names, and ``rtl/top/qm_top.f``. A ``-f`` line inside a list
pulls in another list, and a file named twice is read once.

The files below hold the implementation set-up.

=============================== ================================================
File                            Content
=============================== ================================================
``syn/config.mk``               flow variables, sources, macros and corners
``syn/constraint.sdc``          clock, port delays, reset exception
``syn/syn.mk``                  the ``synth``, ``pnr`` and ``gls`` targets
``syn/synth_report.tcl``        size and slow-corner timing after synthesis
``syn/pnr_report.tcl``          routing and two-corner timing after the flow
``syn/gls_tb.py``               reset testbench written from a netlist
``syn/top_sta.tcl``             timing of ``qm_top`` from the unit netlists
``syn/unit_netlist.awk``        unit prefix on the submodules of a netlist
``dv/models/*.v``               simulation models of the RAM macros
=============================== ================================================

Synthesis reads the RTL through the slang front end with ``QM_ASAP7_MACROS``
defined, so the RAM wrappers instantiate macros. ``SYNTH_ARGS`` is
``-noabc`` and ``ADDER_MAP_FILE`` is empty. Yosys then maps adders with its
own carry-lookahead structures instead of the platform's ripple full adders,
and the flow's ABC speed script maps the logic against the slow corner.
``qm_top`` is synthesized bottom-up. ``make synth`` without ``UNIT`` runs
``make synth UNIT=<unit>`` for every unit whose netlist is missing or older
than its RTL, then maps the logic outside the units with the units as black
boxes. The submodules of each unit netlist get the unit's name as a prefix,
so the twelve netlists link without a name clash. OpenSTA links ``qm_top`` at
WC with ``syn/constraint.sdc`` and reports the worst setup slack, the total
negative slack and the worst path of each path group. Each unit forms a group
of the paths that start and end inside it, the logic outside the units forms
``glue``, and the port paths form ``inputs`` and ``outputs``. The paths left
in the clock group cross a unit boundary (``cross``). ``SYN_RESULTS`` or
``NETLIST_<unit>`` point the run at netlists built elsewhere. The timing run
of about 2.6 million cells takes about 9 minutes and 9.5 GB.

Layout is the stock flow from floorplan to final report with the platform's
defaults, a core utilization of 40 percent and a placement density of 0.60.
The flow runs on four cores unless ``NUM_CORES`` is given.

2 Make Targets
==============

The targets are defined in ``syn/syn.mk``, which the top-level Makefile
includes. They need ``FLOW_HOME`` to point to the OpenROAD flow scripts and
Icarus Verilog 13 on the path. The table lists each target and what it
measures.

=============================== ================================================
Command                         Result
=============================== ================================================
``make synth``                  ``qm_top`` from the unit netlists, timed at WC
``make sta-top``                timing of ``qm_top`` from existing netlists
``make synth UNIT=qm_prim_wr``  one unit synthesized and timed at WC
``make pnr UNIT=qm_prim_wr``    one unit placed, routed and timed at WC and BC
``make pnr``                    every unit in turn, as ``make pnr UNIT=...``
``make gls UNIT=qm_prim_wr``    reset check of the netlist from ``make synth``
=============================== ================================================

``make synth`` prints one line that starts with ``QM_SYNTH`` and gives the
cell, flop, logic and macro counts, the cell area in square microns and the
worst setup slack at WC in picoseconds, followed by the worst path, and one
``QM_SYNTH_MODULE`` line per kept module (section 6). Results are in
``build/syn``. ``make pnr`` runs the flow to its final report in
``build/pnr`` and prints a ``QM_PNR`` line with the unrouted net count, the
router's final DRC count and the worst setup and hold slack at both corners.
It fails when a net is unrouted, a DRC violation remains or any slack is
negative. Every target fails when a tool, an input file or a report line that
it reads is missing or cannot be parsed.

The whole design is far past 40,000 cells, so ``make pnr`` without ``UNIT``
lays out the units one after another rather than ``qm_top``. Most units
are past the size that the flow here can lay out in one block (section 6).
Their sign-off layout is of the blocks of section 8, each from its own
module, and a target that runs the flow on such a module has not been
written yet.

3 Constraints
=============

3.1 Clock and ports
-------------------

Every neighbour of the block launches and captures on ``clk``. The maximum
port delays give 30 percent of the period to the neighbour and its wiring and
leave 1,313 ps inside the block. A path from an input straight to an output
has 750 ps. The minimum delays set the hold checks at the ports. The values
are listed below.

=============================== ============ ===================================
Constraint                      Value        Reason
=============================== ============ ===================================
clock period                    1,876 ps     533 MHz
input delay, maximum            563 ps       30 percent of the period outside
input delay, minimum            20 ps        fast clock-to-Q of a driving flop
output delay, maximum           563 ps       30 percent of the period outside
output delay, minimum           -20 ps       20 ps hold at the receiving flop
input drive                     BUFx2        a typical driving cell
output load                     2 fF         one small gate and a short wire
=============================== ============ ===================================

No clock uncertainty is set. After clock tree synthesis the clock is
propagated, so the reported slack includes the real skew.

3.2 Reset
---------

``rst_n`` is a false path only where every cell it drives belongs to an
instance of ``qm_rst_sync`` (the instance name contains ``rst_sync``). That
wrapper asserts its output asynchronously and releases it two clocks after
``rst_n`` rises, so the port needs no timing check. This holds
for ``qm_top``. A unit receives its ``rst_n`` from that synchronizer, so on a
unit ``rst_n`` keeps its port delays and its recovery and removal checks.

Recovery and removal are not checked after synthesis. Before placement the
reset is one unbuffered net to every flop, and its slew means nothing until
the flow has buffered it. The layout reports check them at both corners.

4 Corners and Macros
====================

Synthesis is timed at WC. After layout, setup and hold are checked at both
corners. The two corners use the platform's Liberty files as follows.

====== ================= ============ ============= ===========================
Corner Cells             Supply       Temperature   Use
====== ================= ============ ============= ===========================
WC     RVT, SS           0.63 V       100 C         synthesis mapping, setup
BC     RVT, FF           0.77 V       25 C          hold
====== ================= ============ ============= ===========================

The macros have one typical Liberty view, which is read at both corners.
Their timing is therefore the same at WC and BC.

Arrays larger than 4,096 bits sit behind ``qm_ram_1r1w`` and ``qm_ram_sp``.
With ``QM_ASAP7_MACROS`` defined, the wrappers tile each array with the
platform macros listed below. Unused bits of the last column are tied to
zero.

===================== ============ ============= =============================
Macro                 Ports        Size (um)     Used by
===================== ============ ============= =============================
fakeregfile_128x64    1R1W, mask   8.36 x 33.6   ``qm_ram_1r1w``, depth > 64
fakeregfile_64x64     1R1W, mask   8.36 x 28.0   ``qm_ram_1r1w``, depth <= 64
fakeram_256x64        1RW          16.72 x 42.0  ``qm_ram_sp``
===================== ============ ============= =============================

The flow keeps a halo of 2 um around each macro, and the final GDS may leave
the macro cells empty. The platform's own Verilog for these macros has the
wrong ports, so ``dv/models`` holds models written from the Liberty and LEF
pin lists. The register files write the bits whose mask bit is 1. Both
kinds return the old word on a read of the address written in the same cycle
and hold their output while no read is enabled, as the behavioural arrays in
the wrappers do. An unknown enable or address writes X over the whole array.

5 Gate-Level Simulation
=======================

5.1 Reset check
---------------

``make gls`` simulates the synthesized netlist in Icarus Verilog with the
platform's ``*RVT*.v`` and ``empty.v`` cell models and the macro models. All
flops and memories start unknown. Every input other than ``clk`` and
``rst_n`` is held at zero, ``rst_n`` is held low for eight clocks, and after
its release every control output is sampled for 32 clocks. A control output
is any one-bit output other than a last flag, and any output whose name holds
a handshake, interrupt or status word as a whole word (``valid``,
``tready``, ``irq``, ``idle``, ``busy``, ``req``, ``stop``, ``err`` and
the like). The check passes only when none of them carries an unknown bit.

The table below gives the result of ``make gls UNIT=<unit>`` on a netlist
that ``make synth UNIT=<unit>`` built from the RTL of the commit in the last
column. A unit marked "not run" had no netlist of recent RTL in time, and its
earlier pass on older RTL is not counted.

============= ======= ======== =========
Unit          Outputs Result   Commit
============= ======= ======== =========
qm_prim_in    11      pass     434d0b1
qm_prim_wr    8       pass     434d0b1
qm_setup      5       pass     e6bc9fa
qm_bin_walk   3       pass     434d0b1
qm_list_wr    11      pass     434d0b1
qm_raster     3       pass     e6bc9fa
qm_tile_sched 14      pass     434d0b1
qm_order      8       pass     434d0b1
qm_axi_regs   30      pass     434d0b1
qm_zs         \-      not run  \-
qm_resolve    \-      not run  \-
qm_blend      7       pass     e6bc9fa
============= ======= ======== =========

The control outputs of ``qm_setup`` are ``su_idle``, ``pw_su_ready``,
``ts_su_ready``, ``su_bw_valid`` and ``su_ra_valid``. Those of
``qm_raster`` are ``su_ra_ready``, ``ra_zs_valid`` and ``ra_idle``, and
those of ``qm_blend`` are ``bl_rt_ready``, ``bl_rs_done_valid``,
``bl_rs_done_ctx``, ``bl_rs_done_cslot``, ``bl_ax_discard_err``, ``bl_idle``
and ``bl_obs_write_valid``. The synthesis figures of these three netlists
equal those of section 6. The ``qm_blend`` check took 12 minutes and a peak
of 9.2 GB, most of it in the Icarus compiler.

5.2 Top-level test on the netlist
---------------------------------

``make gls-top`` runs one top-level test on ``qm_top`` built from the glue
netlist and the twelve unit netlists, linked as for the timing run of
section 1. The netlist replaces the RTL in the Verilator harness of the
top-level tests, with the same cell and macro models as the reset check.
Verilator 5.052 takes those models as they are, sequential tables included,
and simulates two states, so the check is of function and not of unknowns.
The bound checkers refer to RTL signals and are left out. Yosys splits each
bus between two units into one wire per bit, so the buses that the harness
probes (``or_rt_data``, ``rs_or_bind_ctx`` and ``bl_obs_write_tag``) are put
together again under their RTL names (``syn/gls_top_glue.py``). The test is
the ``reverse_return`` scene on seed 1, one instance with two triangles on a
32x32 RGBA8 target through to the color and sample stores, and it passes
only on its own ``PASS`` line. ``GLS_TOP_RTL`` names units that are taken
from their RTL instead, for a mixed run, and the build prints which parts are
netlists. The target prints a ``QM_GLS_TOP`` line with the wall time and
peak memory of the build and of the run.

The full netlist has not been simulated, and no top-level test has passed
on a netlist. Not every unit netlist of the current RTL was built in time.
A mixed build (``make gls-top`` with every unit but ``qm_setup`` in
``GLS_TOP_RTL``) was stopped still in Verilator after 1,478 CPU seconds
(1 hour 41 minutes on a loaded machine) and a peak of 5.2 GB, before any
C++ was compiled, so a build of the whole netlist of 2.55 million cells is
not expected to fit in the 24 GB of the machine here.

6 Measured Results
==================

``make synth`` keeps every module above about 20,000 NAND2 equivalents as a
module of its own (``SYNTH_HIERARCHICAL``) and prints one ``QM_SYNTH_MODULE``
line per kept module with its cells, flops, logic cells and macros. Smaller
modules are flattened into their parent, unless an instance carries
``keep_hierarchy`` because it is a layout block of section 8. The figures
below are after synthesis, include the macros, and come from ``make synth``
with ``UNIT`` set to the unit. The slack is the worst setup slack at WC on the
unplaced netlist. It is pessimistic where a net has a large fanout, because
the flow buffers such nets only from the floorplan on. The earlier figure is
the one this document gave before the current RTL.

============= ========= ======= ====== =========== ============ ==============
Unit          Cells     Flops   Macros Area (um2)  WC setup     Earlier figure
============= ========= ======= ====== =========== ============ ==============
qm_prim_in    35,543    7,293   2      5,960.2     +579.1 ps    +579.1 ps
qm_prim_wr    31,155    4,884   0      4,381.0     +590.9 ps    +598.3 ps
qm_setup      208,181   24,533  10     30,759.4    +359.2 ps    +373.4 ps
qm_bin_walk   74,062    14,777  0      11,366.7    +472.1 ps    +464.9 ps
qm_list_wr    395,487   55,251  92     71,751.6    +43.9 ps     -314.0 ps
qm_raster     228,221   27,490  4      32,294.6    +286.4 ps    +17.6 ps
qm_tile_sched 146,071   20,987  98     42,461.3    +194.0 ps    -3,041.9 ps
qm_order      75,985    10,476  22     15,840.9    +57.5 ps     +160.1 ps
qm_axi_regs   72,304    13,905  27     16,911.3    +79.1 ps     +119.1 ps
qm_zs         231,118   44,464  176    75,991.1    +390.0 ps    +390.9 ps
qm_resolve    161,798   26,286  0      22,632.3    +138.6 ps    +204.4 ps
qm_blend      904,494   81,260  68     128,499.3   +355.6 ps    -15,668.9 ps
============= ========= ======= ====== =========== ============ ==============

``qm_list_wr`` holds the last sequence, reference and tail state of each
line in RAMs instead of flops, and each bank's ready is a flop of its own
(``doc/units/qm_list_wr.rst``). Its allocator requests a ring burst only
while no earlier burst waits for its grant, because in ``qm_top`` the grant
of the read arbiter reached the fetch index through two other units (the
``qm_top`` figures below). A run before that change gave +116.9 ps.
``qm_axi_regs`` moved its error-capture address queues into a RAM, so its
earlier figure was of a different unit size (112,693 cells). The unit's RTL
before that change gave -132.7 ps, because the idle inputs reached the
read-ready outputs through the end of an abort. ``qm_tile_sched`` registers
each list decoder's block write and the primitive cache's clear and invalidate.
The ``qm_resolve`` slack fell when its filter was split into two rows, and
the worst path now runs from ``ax_cfg_zs_addr`` to the read address output.

``qm_blend`` is synthesized flat with each sample lane kept as a module of
its own (``syn/syn.mk`` sets ``SYNTH_HIERARCHICAL=0`` for it, because the
hierarchical branch of the flow runs Yosys's ``share`` pass, which did not
finish), with the area script of abc (``ABC_AREA=1``). Each of the 16 banks
of a color slot registers its own write enable and mask, so no gate drives
the mask pins of all 1,024 slot macros, which was the earlier failing path.
A run with only that change left -30.2 ps, from the state table through one
gate with 142 loads into the scaled blend constant of the RGBA8 lanes. The
RGBA8 lane now registers the raw constant and scales it one stage later, in
a stage that only copied it before. The run of the current RTL took 48
minutes and 3.9 GB, and its worst path runs from the ``or_rt_data`` input to
the ``bl_rt_ready`` output. The lanes can also be synthesized alone (``make
synth UNIT=qm_blend_f16`` and ``UNIT=qm_blend_u8``).

The table below gives ``qm_top`` from ``make synth`` without ``UNIT``, by
path group of section 1. The unit netlists are those of the table above.

=============================== ============ ==================================
Path group                      WC setup     Worst path
=============================== ============ ==================================
inputs                          +9.5 ps      ``strap_inst`` to the allocator's
                                             stop request in ``qm_list_wr``
``qm_list_wr``                  +138.3 ps    tail RAM to the allocator's count
cross                           +145.9 ps    ``ax_abort`` to the burst count of
                                             the tile order
``qm_order``                    +160.1 ps    return tag to the chain heads
``qm_tile_sched``               +194.0 ps    primitive cache unpin
outputs                         +226.8 ps    ``paddr`` to ``prdata``
``qm_axi_regs``                 +259.0 ps    ``ax_abort`` to the fetch address
``qm_setup``                    +359.2 ps    divider input
``qm_blend``                    +462.4 ps    state table to an RGBA16F lane
``qm_raster``                   +475.4 ps    walk to the HiZ range
``qm_resolve``                  +550.3 ps    filter sum to magnitude
``qm_prim_in``                  +684.8 ps    cull arithmetic
``qm_zs``                       +798.5 ps    slot bank to the late test
``qm_bin_walk``                 +991.0 ps    edge sum to the tile range
``qm_prim_wr``                  +1,048.5 ps  next block index
glue                            +1,746.8 ps  late-test live flags
=============================== ============ ==================================

The whole block has 2,554,607 cells, 331,603 flops and 499 macros, and
meets the clock with a worst slack of +9.5 ps and no negative slack. Every
unit netlist is of the current RTL. A unit's slack differs from its own run
because its ports see the other units instead of the port delays of section
3. The thinnest path starts at the instance strap, which is timed as an
ordinary input although it is held constant. A run with the earlier
``qm_list_wr`` gave -95.6 ps on a path from ``ax_abort`` through the read
request of ``qm_resolve`` and the grant of the read arbiter into the
allocator's fetch index, which the allocator change of section 6 removed. The timing run took 8
minutes and 9.5 GB.

The gate-level reset check (``make gls``) passes on the netlists of the
current RTL of ``qm_prim_in`` (11 control outputs), ``qm_prim_wr`` (8),
``qm_bin_walk`` (3), ``qm_list_wr`` (11), ``qm_order`` (8),
``qm_tile_sched`` (14) and ``qm_axi_regs`` (30). It has not been run on the
other units, nor has a top-level test been run on a netlist.

7 Failing Paths
===============

No path fails setup at WC after synthesis, in any unit or in ``qm_top``.
The thinnest margins are the instance strap into ``qm_list_wr`` at the top
(+9.5 ps) and ``qm_list_wr`` in its own run (+43.9 ps, which varies by
about 70 ps between runs of nearly the same RTL). The recovery paths of the
unbuffered ``rst_n`` are outside the reported slack, as section 3.2 says. An
OpenSTA query on a ``qm_list_wr`` netlist showed recovery slack of -3.4 to
-4.5 ns on the asynchronous reset pins before the reset is buffered, and the
layout has not been run to check them.

8 Layout Partition
==================

The flow here lays out at most about 60,000 cells in one block within its
memory and time, so sign-off layout is of sub-blocks of that size, each laid
out from its own module with the common configuration and constraints. The
table gives the blocks with their cells from the per-module report of
``make synth UNIT=<unit>``. Where a row names several instances, each is a
block of its own and the figure is per block.

============= ===================================================== ========
Unit          Block                                                 Cells
============= ===================================================== ========
qm_prim_in    the unit                                              35,543
qm_prim_wr    the unit                                              31,155
qm_order      the unit (slightly above the size)                    66,944
qm_setup      unit logic with ``u_plane`` and ``u_area_mac``        55,073
qm_setup      ``u_div_hi``                                          49,374
qm_setup      ``u_div_lo``                                          54,324
qm_setup      ``u_edge_mac``, the five edge and gradient MACs       49,410
qm_bin_walk   unit logic with the group walker                      52,075
qm_bin_walk   ``u_scan``                                            21,987
qm_list_wr    unit logic                                            4,304
qm_list_wr    each of four ``qm_list_bank`` (own logic, line RAMs)  18,586
qm_list_wr    each of four ``qm_list_victim``                       42,698
qm_list_wr    each of four ``qm_list_line``                         13,638
qm_list_wr    ``u_alloc``                                           51,397
qm_list_wr    ``u_wb``                                              31,483
qm_list_wr    ``u_bmp``                                             9,622
qm_raster     unit logic with ``u_prim``                            35,153
qm_raster     ``u_hiz``                                             55,696
qm_raster     ``u_stamp`` with its three edge terms                 62,880
qm_raster     ``u_sample``                                          48,928
qm_raster     ``u_depth``                                           25,564
qm_tile_sched unit logic (phase, fetch, queues, merge, contexts)    34,280
qm_tile_sched ``u_order``                                           12,380
qm_tile_sched each of two ``qm_ts_lists`` (two binners' decoders)   34,334
qm_tile_sched ``u_primcache``                                       31,114
qm_axi_regs   unit logic (registers, job control, counters)         13,543
qm_axi_regs   ``u_rd``                                              12,626
qm_axi_regs   ``u_wr``                                              45,311
qm_zs         each of four ``qm_zs_pend_ctx`` in ``u_pend``         18,205
qm_zs         ``u_early``                                           59,725
qm_zs         ``u_range``, ``u_late``, ``u_out`` and ``u_hiz``      51,750
qm_zs         unit logic with ``u_keep`` and the pending merge      25,858
qm_zs         the slot banks, a few at a time                       5,270
qm_resolve    each of two ``qm_resolve_filter_row``                 32,574
qm_resolve    ``u_copy``, the two copy engines                      27,197
qm_resolve    ``u_store`` own logic                                 56,557
qm_resolve    ``u_prep`` with the unit logic                        13,199
qm_blend      each of sixteen RGBA16F lanes                         41,021
qm_blend      RGBA8 lanes, four at a time                           53,347
qm_blend      unit logic with the slots and the state table         40,552
qm_top        glue outside the units                                53
============= ===================================================== ========

The largest figure of a multi-instance row is given. ``u_stamp`` of
``qm_raster`` and ``qm_order`` are slightly over the size. The wrappers
``qm_setup_edge_mac`` and ``qm_resolve_filter`` and the pending counters of
``qm_zs`` hold no logic of their own, so synthesis flattens them, and their
blocks exist in the netlist as the group of kept modules under their
instance path. No block has been laid out (section 9).

9 Layout
========

No unit and no block of section 8 has been laid out with the current RTL.
The last attempt, ``make pnr UNIT=qm_prim_wr`` on earlier RTL, was in its
first detailed-routing iteration after an hour, with 3,653 violations left
at 90 percent of it, when it was stopped. ``make pnr`` therefore has no
figure, and the hold, BC and recovery checks of section 3 have been run on
no layout.
