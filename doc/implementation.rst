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
cell count, the macro count, the cell area in square microns and the worst
setup slack at WC in picoseconds, followed by the worst path. Results are in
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

The figures below were measured on the RTL of the units whose own tests pass.
Cell counts and areas are after synthesis and include the macros. The slack
after synthesis is the worst setup slack at WC on the unplaced netlist. It is
pessimistic where a net has a large fanout, because the flow buffers such
nets only from the floorplan on. Each figure comes from the command in the
last column with ``UNIT`` set to the unit.

============= ========= ====== =========== ============ ======================
Unit          Cells     Macros Area (um2)  WC setup     Command
============= ========= ====== =========== ============ ======================
qm_prim_in    35,072    2      5,908.9     +336.4 ps    ``make synth``
qm_prim_wr    31,130    0      4,370.1     +564.7 ps    ``make synth``
qm_setup      200,841   10     30,171.5    -6.4 ps      ``make synth``
qm_bin_walk   71,041    0      10,850.5    +464.9 ps    ``make synth``
qm_raster     227,133   4      33,814.3    +17.6 ps     ``make synth``
qm_order      100,216   22     18,573.5    -642.9 ps    ``make synth``
============= ========= ====== =========== ============ ======================

A layout of ``qm_prim_wr`` was started with ``make pnr UNIT=qm_prim_wr`` and
had not finished detailed routing when this was written. The router reported
10,750 violations after its first pass and 2,158 after its second, and was
still repairing them. No
routed timing, DRC count or final verdict exists for any unit yet. The flow's
own reports gave the figures below for the stages that completed. Slack is the
worst over both corners, with parasitics estimated from placement and from
global routing.

=============================== ============= ==================================
Stage of qm_prim_wr             Figure        Value
=============================== ============= ==================================
clock tree                      instances     38,107
clock tree                      cell area     4,969 um2 (46 percent of core)
clock tree                      hold buffers  5,938
clock tree                      setup slack   +115.0 ps, no negative endpoint
clock tree                      hold slack    +0.02 ps, no negative endpoint
global route                    setup slack   +94.2 ps, no negative endpoint
global route                    hold slack    +38.7 ps, no negative endpoint
global route                    antennas      no violating net
detailed route                  status        not finished
=============================== ============= ==================================

Of the hold buffers, 4,388 sit in chains driven straight from input ports.
The minimum input delay is taken from the ideal clock edge, while the
capturing flops see about 260 ps to 300 ps of clock insertion delay after the
clock tree is built. A virtual clock for the ports with a source latency
equal to the expected insertion delay would remove most of them. It has not
been tried.

The gate-level reset check passed on the synthesized netlists of
``qm_prim_in``, ``qm_prim_wr``, ``qm_setup``, ``qm_bin_walk`` and
``qm_order`` (``make gls``).

The synthesis of ``qm_blend`` did not finish. It was stopped after 26
minutes, still in Yosys's SAT-based resource sharing pass (``share``). The
units ``qm_axi_regs``, ``qm_resolve``, ``qm_zs``, ``qm_list_wr`` and
``qm_tile_sched`` pass their own tests but have not been synthesized yet. ``qm_top`` has not been synthesized, because
``rtl/qm.f`` does not yet name every unit that it instantiates. No unit has
been through ``make pnr`` to the end.

7 Failing Paths
===============

The paths below fail setup at WC after synthesis. The first two are the worst
paths that ``make synth`` reports. The third is the worst path between two
flops of ``qm_order``, reported by OpenSTA on the same netlist with the same
constraints. The cell count includes the launching flop where the path starts
at one.

=========== ============================= ============================ ========== =====
Unit        Start point                   End point                    Slack (ps) Cells
=========== ============================= ============================ ========== =====
qm_setup    ``skid_valid_q``              ``pw_su_ready`` (output)     -6.4       8
qm_order    ``ax_abort`` (input)          ``rnext_q[223][0]``          -642.9     27
qm_order    ``rr_q[0]``                   ``rnext_q[239][0]``          -215.7     30
=========== ============================= ============================ ========== =====

In ``qm_setup`` the input skid flop ``skid_valid_q`` drives 23 loads from the
smallest flop, so its clock-to-Q alone takes 735 ps, and ``pw_su_ready`` is
built from it through five buffers. A dedicated flop that holds the inverted
state and drives only the port would remove the path.

In ``qm_order`` an abort is used in the same cycle as a flush. The flush gates
the promotion and return pushes, which choose the list tail, whose decode
writes one of 256 entries of ``rnext_q``. Registering ``ax_abort`` once at the
port costs one cycle of abort latency and takes 563 ps of input delay out of
the path. The same chain starts at the round-robin pointer ``rr_q``. The list
choice, the pop, the empty test against the tail and the successor write are
all in one cycle, which is about 30 cells. The list choice and the push and
pop decisions must be registered, and the ``rnext_q`` and head updates made
one cycle later with a bypass for a list touched in both cycles. The total
negative slack of ``qm_order`` is -2,879 ns, so most of the successor
array is likely on such paths.
