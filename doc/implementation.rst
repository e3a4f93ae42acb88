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
``dv/models/*.v``               simulation models of the RAM macros
=============================== ================================================

Synthesis reads the RTL through the slang front end with ``QM_ASAP7_MACROS``
defined, so the RAM wrappers instantiate macros. ``SYNTH_ARGS`` is
``-noabc`` and ``ADDER_MAP_FILE`` is empty. Yosys then maps adders with its
own carry-lookahead structures instead of the platform's ripple full adders,
and the flow's ABC speed script maps the logic against the slow corner.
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
``make synth``                  ``qm_top`` synthesized and timed at WC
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
lays out the units one after another rather than ``qm_top``. Several units
are past that size on their own (section 6), and a layout of those needs a
reduced size set by their parameters. ``make pnr UNIT=qm_top`` runs the
whole design.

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

5 Gate-Level Reset Check
========================

``make gls`` simulates the synthesized netlist in Icarus Verilog with the
platform's ``*RVT*.v`` and ``empty.v`` cell models and the macro models. All
flops and memories start unknown. Every input other than ``clk`` and
``rst_n`` is held at zero, ``rst_n`` is held low for eight clocks, and after
its release every control output is sampled for 32 clocks. A control output
is any one-bit output other than a last flag, and any output whose name holds
a handshake, interrupt or status word as a whole word (``valid``,
``tready``, ``irq``, ``idle``, ``busy``, ``req``, ``stop``, ``err`` and
the like). The check passes only when none of them carries an unknown bit.

6 Measured Results
==================

``make synth`` keeps every module above about 20,000 NAND2 equivalents as a
module of its own (``SYNTH_HIERARCHICAL``) and prints one ``QM_SYNTH_MODULE``
line per kept module with its cells, flops, logic cells and macros. Smaller
modules are flattened into their parent. The figures below are after
synthesis, include the macros, and come from ``make synth`` with ``UNIT`` set
to the unit. The slack is the worst setup slack at WC on the unplaced
netlist. It is pessimistic where a net has a large fanout, because the flow
buffers such nets only from the floorplan on. The earlier figures were taken
from flat synthesis, so cell counts of the two columns are not strictly
comparable.

============= ========= ======= ====== =========== ============ ==============
Unit          Cells     Flops   Macros Area (um2)  WC setup     Earlier figure
============= ========= ======= ====== =========== ============ ==============
qm_prim_in    35,664    7,293   2      5,966.9     +579.1 ps    +356.7 ps
qm_prim_wr    31,745    4,883   0      4,404.2     +598.3 ps    +564.7 ps
qm_setup      210,258   24,533  10     30,990.5    +373.4 ps    -6.4 ps
qm_bin_walk   74,062    14,777  0      11,366.7    +472.1 ps    +464.9 ps
qm_list_wr    537,017   76,114  80     87,498.4    -314.0 ps    none
qm_raster     228,221   27,490  4      32,294.6    +286.4 ps    +17.6 ps
qm_tile_sched 143,894   19,895  98     41,927.9    -3,041.9 ps  -50,186.3 ps
qm_order      66,944    10,468  22     15,038.2    +160.1 ps    +219.3 ps
qm_axi_regs   112,693   n/a     25     21,655.8    +73.9 ps     none
qm_zs         229,881   44,464  176    75,764.9    +390.9 ps    -14,989.8 ps
qm_resolve    161,109   26,280  n/a    n/a         +204.4 ps    +33.1 ps
qm_blend      1,014,253 90,481  68     146,551.8   -15,668.9 ps none
============= ========= ======= ====== =========== ============ ==============

The ``qm_order`` figure is of the retire selection with the cooling line of
``doc/units/qm_order.rst``. ``qm_axi_regs`` was run before the per-module
report existed, so its flop count is not given. The earlier ``qm_resolve``
figure is of a copy engine that was withdrawn, and the current one holds the
two copy engines of ``doc/units/qm_resolve.rst``.

The ``qm_blend`` row is of the RTL before its RGBA16F lane was reworked.
That run took two hours, 79 minutes of it in abc, because ``qm_blend`` is
synthesized flat with each sample lane kept as a module of its own
(``syn/syn.mk`` sets ``SYNTH_HIERARCHICAL=0`` for it, or the hierarchical
branch of the flow runs Yosys's ``share`` pass, which did not finish). Its
failing path is the write mask of the color slots (section 7). The current
lanes were synthesized alone, and the whole unit has not been run again.
The table below gives them.

============================ ======= ====== =========== ========= ============
Design                       Cells   Flops  Area (um2)  WC setup  Earlier
============================ ======= ====== =========== ========= ============
qm_blend_f16 (RGBA16F lane)  41,068  3,764  5,036.6     +703.0 ps +32.9 ps
qm_blend_u8 (RGBA8 lane)     13,334  1,045  n/a         +649.0 ps +890.8 ps
============================ ======= ====== =========== ========= ============

Both lanes come from ``make synth UNIT=qm_blend_f16`` and ``UNIT=qm_blend_u8``
with the area script of abc (``ABC_AREA=1``), which both mapped faster and
left more slack than the speed script. The RGBA8 lane's RTL is unchanged,
and its cell count differs only by the script. ``qm_top`` has not been
synthesized. The units add up to about 2.8 million cells, and with
``qm_blend`` alone taking two hours such a run was not started.

The gate-level reset check passed on the synthesized netlists of
``qm_prim_in``, ``qm_prim_wr``, ``qm_setup``, ``qm_bin_walk`` and
``qm_order`` of the earlier RTL (``make gls``). It has not been run on the
current netlists.

7 Failing Paths
===============

The paths below fail setup at WC after synthesis (``make synth``).

============= ================================ ============================ ==========
Unit          Start point                      End point                    Slack (ps)
============= ================================ ============================ ==========
qm_tile_sched read pointer of the fetch tag      ``filled_q`` of decoder 2    -3,041.9
              queue
qm_list_wr    accept logic of bank 2           input slice enable           -314.0
qm_blend      input ``ax_cfg_format``          ``wmask_in`` of the slot     -15,668.9
                                               macros
============= ================================ ============================ ==========

In ``qm_tile_sched`` the write enable of each list decoder is built in the
cycle of the read beat from ``ts_mf_r_valid`` and the head tag, and a NAND2
drives 89 pins with it. Registering the whole block write (enable, slot,
data and mask) one stage in each decoder and in the primitive cache costs one
cycle per block write and removes the path. The primitive cache's clear copy
and its render-start invalidate still reach about 640 flops on one net each.
The reset-recovery paths of the unbuffered ``rst_n`` are outside the
reported slack, as section 3.2 says.

In ``qm_blend`` the write mask of the color slots is selected by the format
(``wr_half``) in the cycle of the write, and one OA21 drives the
``wmask_in`` pins of all 1,024 slot macros. The mask must be formed in s9
and registered per bank into s10, which costs the blend nothing. The resolve
side writes the same pins and would need one more write cycle unless
``qm_resolve`` sends its write a cycle earlier. The worst output,
``bl_rs_rd_data``, meets the clock by 130 ps only.

``qm_zs`` met the clock once each bank was split into 32 column RAMs, each
registering its own address and enables.

In ``qm_list_wr`` each bank's accept signal is combinational across the four
banks, so a 2x2 group enters only when all four can take it. Each bank must
register its own accept for the next cycle, with one entry of slack in its
input slice.

8 Layout Partition
==================

The flow here lays out at most about 60,000 cells in one block within its
memory and time, so sign-off layout is of sub-blocks of that size, each laid
out from its own module with the common configuration and constraints. The
table gives the planned blocks with their cells from the per-module report of
``make synth``. Units not listed have no per-module figure yet.

============= ====================================================== ========
Unit          Block                                                  Cells
============= ====================================================== ========
qm_prim_in    the unit                                               35,664
qm_prim_wr    the unit                                               31,745
qm_order      the unit (slightly above the size)                     66,944
qm_setup      unit logic with ``u_plane`` and ``u_area_mac``         55,190
qm_setup      ``u_div_hi``                                           53,963
qm_setup      ``u_div_lo``                                           51,695
qm_setup      the five edge and gradient multiply-accumulates        49,410
qm_bin_walk   unit logic with the group walker                       52,075
qm_bin_walk   ``u_scan``                                             21,987
qm_raster     unit logic with ``u_prim``                             35,153
qm_raster     ``u_hiz``                                              55,696
qm_raster     ``u_stamp`` with its three edge terms                  62,880
qm_raster     ``u_sample``                                           48,928
qm_raster     ``u_depth``                                            25,564
qm_zs         ``u_pend``                                             71,880
qm_zs         ``u_early``                                            58,893
qm_zs         ``u_range``, ``u_late``, ``u_out`` and ``u_hiz``       52,209
qm_zs         the slot banks, a few at a time, about 5,260 each      n/a
qm_resolve    ``u_filter``                                           64,134
qm_resolve    the two copy engines                                   27,196
qm_resolve    ``u_prep`` with the unit logic                         n/a
qm_blend      one RGBA16F lane, sixteen blocks                       41,068
qm_blend      four RGBA8 lanes, four blocks                          53,336
============= ====================================================== ========

The five multiply-accumulates of ``qm_setup`` are one block only once a
wrapper module holds them, and ``u_stamp`` of ``qm_raster`` is slightly over
the size with its edge terms inside. ``u_pend`` of ``qm_zs`` and
``u_filter`` of ``qm_resolve`` are above it and must be split. ``qm_list_wr``
cannot be partitioned as it stands, because each ``qm_list_bank`` holds
108,855 to 112,404 cells and the unit's own logic 83,940. ``qm_axi_regs``
(112,693) and ``qm_tile_sched`` (143,894) need two or three blocks each. The
logic of ``qm_blend`` outside its lanes and the glue of ``qm_top`` have no
figure.
