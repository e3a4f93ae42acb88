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
``syn/flist.mk``                file list expansion, shared with the Makefile
``syn/constraint.sdc``          clock, port delays, reset exception
``syn/syn.mk``                  the ``synth``, ``pnr`` and ``gls`` targets
``syn/synth_report.tcl``        size and slow-corner timing after synthesis
``syn/pnr_blocks.txt``          layout blocks in queue order (section 8)
``syn/pnr_block.sh``            one layout block from synthesis to report
``syn/pnr_cut.tcl``             cells left out of a block become its ports
``syn/pnr_die.sh``              die of a block from its pins and cells
``syn/pnr_queue.sh``            the blocks as a queue, two flows at a time
``syn/pnr_report.tcl``          routing and two-corner timing after the flow
``syn/pnr_table.sh``            table of every block from its last run
``syn/gls_tb.py``               reset testbench written from a netlist
``syn/gls_top.mk``              the ``gls-top`` and ``gls-cells`` targets
``syn/gls_top_glue.py``         glue netlist prepared for the harness
``syn/gls_top_blocks.py``       unit netlists cut into Verilator libraries
``syn/gls_blocks.mk``           build rules of those libraries
``syn/gls_cells.py``            two-state cell functions and their check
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
of about 2.6 million cells takes about 10 minutes and 9.7 GB.

Layout is the stock flow from synthesis to final report with the
platform's defaults and a placement density of 0.60, run on one block of
section 8 at a time. A block is named in ``syn/pnr_blocks.txt`` with its top
module, the parameters that its instance receives in the unit, and the cells
of that module that are left out. The block takes the common files and the
list of the unit whose folder holds its module, and is elaborated from its
module with those parameters. The cells left out (a Yosys selection such as
``c:u_depth`` or ``t:qm_blend_f16*``) are cut in the elaborated design
before synthesis. Every net that a cut cell drives becomes an input port of
the block and every net that it reads becomes an output port, so the logic
of the block keeps its own pins and the cut cells are laid out as blocks of
their own. A module instantiated several times is laid out once.

After synthesis ``syn/pnr_die.sh`` sizes a square core for the larger of two
needs: the area of the cells, and a die edge that holds every port bit. The
standard cells are counted at 40 percent utilization. Each RAM macro is
counted with a 4 um halo on every side (sizes from the macro LEF files), and
the padded macros at 70 percent of their share of the core. Pins are placed
on two layers per edge (M4 and M6 on the left and right, M5 and M7 on the
top and bottom), at least three tracks apart, which gives a pin slot every
0.084 um of edge. The die script allows 0.1 um of edge per pin, so about a
sixth of the slots stay free. The core margin is 2 um. The flow places the
RAM macros itself, with the 4 um halo that the die script writes for a
block that holds them. A layout run uses two cores (``NUM_CORES``).

A register-file macro has its 210 pins on one M4 edge and blocks M1 to M4,
so its pins escape through the channel beside that edge. With 2 um halos and
the macros counted at 40 percent like the cells, ``qm_zs_out`` (24 macros of
64x64) got a 134 um die, on which the macro placer stacked two columns of
four macros on the left edge 4 um apart. Global routing ended with two
GCells of overflow on M5 and M7 above the inner column, where the pins of
the outer column cross, and the flow stopped. The die rule above gives the
block a 156 um die with 8 um between macros. No layout has yet run on that
rule.

Every port width in the RTL is a named constant, declared after the includes
in the module body. The change from numeric widths (commit 9732927) was
checked against its parent 2dfac8a by elaborating both with the slang front
end. Each unit list of ``rtl/*/qm_*.f``, with the common files of
``rtl/qm.f``, and ``qm_top`` with all of ``rtl/qm.f`` were read with
``read_slang -Irtl/include`` and run through ``hierarchy``, ``proc`` and
``opt_clean``. The netlists written by ``write_verilog -noattr`` were
identical for all 13 tops. In the RTLIL without src attributes, ``qm_top``
and ``qm_zs`` listed a few wires in a different order, and the sorted lines
were identical.

The comment, formatting, declaration and field-name changes of commits
baca27b to acdb6a4 and ea3a78d to f9d0323 were checked the same way. Every
unit top read with ``read_slang`` and run through ``hierarchy``, ``proc``
and ``opt_clean`` gave byte-identical RTLIL without attributes against
c58168c. The bit select that replaced a divide in the macro branch of
``qm_ram_1r1w`` was read with ``QM_ASAP7_MACROS`` defined, for each of the
31 parameter sets of ``qm_top``, and proved equivalent by ``equiv_make``,
``equiv_simple``, ``equiv_induct`` and ``equiv_status -assert``.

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
``make pnr BLOCK=qm_zs_early``  one layout block, timed at WC and BC
``make pnr``                    the queue of every layout block
``make pnr PNR_BLOCKS="a b"``   the queue of the blocks named
``make pnr-report BLOCK=...``   the report of a finished layout again
``make pnr-table``              table of every block from its last run
``make gls UNIT=qm_prim_wr``    reset check of the netlist from ``make synth``
``make gls-cells``              written-out cells against the platform models
``make gls-top``                one top-level test on the ``qm_top`` netlist
=============================== ================================================

``make synth`` prints one line that starts with ``QM_SYNTH`` and gives the
cell, flop, logic and macro counts, the cell area in square microns and the
worst setup slack at WC in picoseconds, followed by the worst path, and one
``QM_SYNTH_MODULE`` line per kept module (section 6). Results are in
``build/syn``.

``make pnr BLOCK=<block>`` runs synthesis, the die script and the flow to
its final report in ``build/pnr``, then ``syn/pnr_report.tcl`` prints one
``QM_PNR`` line. The line gives the cells and macros (fillers, tap cells and
decaps are not counted), the cell area in square microns, the utilization of
the core, the unrouted nets, the router's final DRC count, the worst setup,
hold, recovery and removal slack at WC and BC, and the run time and peak
memory of synthesis and layout together (from ``/usr/bin/time``). The line
is kept in ``qm_pnr.txt`` beside the results of the block, with the last
commit of the block's sources and headers (``qm_pnr.commit``). The target fails when a net is unrouted, a
DRC violation remains or any slack is negative, and when a report, a log
or one of its figures is missing. A name that has no line in
``syn/pnr_blocks.txt`` is laid out as a whole module, so a new module can be
run by name before it is added to the list.

``make pnr`` without ``BLOCK`` takes the blocks in the order of
``syn/pnr_blocks.txt``, highest risk first, or those of ``PNR_BLOCKS``. It
runs up to ``PNR_JOBS`` flows (2) at a time, and a block starts only while
its memory estimate (third column of the list) fits beside the running
flows within ``PNR_MEMORY_GB`` (14 GB), so a large block runs alone. A block
is skipped when its last run passed on the same sources. The source hash
covers the RTL files of the block with the headers they include,
``syn/config.mk``, ``syn/flist.mk``, ``syn/constraint.sdc``,
``syn/pnr_cut.tcl``, ``syn/pnr_die.sh`` and the block's line without its
memory estimate, and it is stored as ``qm_pnr.hash`` beside the results
when a run passes. The build folder does not outlive a machine, so a
passed block is also recorded in ``syn/pnr_passed.txt`` under a key of its
synthesized netlist (with comments and attributes removed), the
configuration, the constraints, the die script, the die it was given and the
block's line. After synthesis and the die, a block whose key stands in that
file with a passing result keeps the result and is not laid out again, so an
RTL change that leaves the netlist as it was keeps the layout. The flow
prints the line to add when a block passes. A block that fails does not stop
the queue. Each block
logs to ``build/pnr/queue/<block>.log``. ``make pnr-table`` prints the table
of section 9 from the ``qm_pnr.txt`` files under ``build/pnr``, or under
the results folder given as ``PNR_RESULTS``, with blocks not yet run and
blocks still running marked as such. ``make pnr-report BLOCK=<block>`` runs
the report again on a finished layout of the current sources. Every target fails when a tool, an
input file or a report line that it reads is missing or cannot be parsed.

3 Constraints
=============

3.1 Clock and ports
-------------------

Every neighbour of the block launches and captures on ``clk``. The maximum
port delays give 30 percent of the period to the neighbour and its wiring and
leave 1,313 ps inside the block. A path from an input straight to an output
has 750 ps. The minimum delays set the hold checks at the ports. Every port
has its own minimum and maximum delay, as listed below.

=============================== ============ ===================================
Constraint                      Value        Reason
=============================== ============ ===================================
clock period                    1,876 ps     533 MHz
input delay, maximum            563 ps       30 percent of the period outside
input delay, minimum            20 ps        fast clock-to-Q of a driving flop
output delay, maximum           563 ps       30 percent of the period outside
output delay, minimum           -20 ps       20 ps hold at the receiving flop
delay reference                 one flop     neighbour on the same clock tree
input drive                     BUFx2        a typical driving cell
output load                     2 fF         one small gate and a short wire
``strap_*`` inputs              false path   tied at the die, never change
=============================== ============ ===================================

A neighbour hangs on the same clock tree as the block, so its flops launch
and capture later than the clock port by about the insertion delay of the
block's own flops. Every port delay is therefore given with
``-reference_pin``, relative to the clock at the first register clock pin of
the block in name order. Before clock tree synthesis that is the ideal
edge. After it, each corner's propagated insertion delay at that pin is added
to the neighbour's launch and capture. A port path is thus not charged the
whole tree as a hold requirement at the capturing flop. The 20 ps minimum
input delay, measured from the clock port, was what made the flow insert
4,388 hold buffers at the ports of ``qm_prim_wr`` in an earlier run. The
remaining error is the skew between the reference flop and the flop at the
other end of a port path.

The instance straps (``strap_inst``, a port of ``qm_top`` and
``qm_axi_regs``) are tied at the die and held constant while the clock runs.
No path from them is timed, because their only transition happens before
``rst_n`` is released. Before this exception the thinnest path of ``qm_top``
(+9.5 ps, section 6) started at ``strap_inst``.

No clock uncertainty is set. After clock tree synthesis the clock is
propagated, so the reported slack includes the real skew.

3.2 Reset
---------

``rst_n`` is a false path only where every cell it drives belongs to an
instance of ``qm_rst_sync`` (the instance name contains ``rst_sync``). That
wrapper asserts its output asynchronously and releases it two clocks after
``rst_n`` rises, so the port needs no timing check. This holds
for ``qm_top``. A unit or block receives its ``rst_n`` from that
synchronizer, so there ``rst_n`` keeps its port delays and its recovery and
removal checks.

Recovery and removal are not checked after synthesis. Before placement the
reset is one unbuffered net to every flop, and its slew means nothing until
the flow has buffered it. The layout report of every block checks both at
WC and BC (the ``asynchronous`` path group of OpenSTA), and a block with an
``rst_n`` port fails when the check finds no path.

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

Arrays larger than 4,096 bits sit behind ``qm_ram_1r1w``. With
``QM_ASAP7_MACROS`` defined, the wrapper tiles each array with the platform
macros listed below. Unused bits of the last column are tied to zero.

===================== ============ ============= =============================
Macro                 Ports        Size (um)     Used by
===================== ============ ============= =============================
fakeregfile_128x64    1R1W, mask   8.36 x 33.6   ``qm_ram_1r1w``, depth > 64
fakeregfile_64x64     1R1W, mask   8.36 x 28.0   ``qm_ram_1r1w``, depth <= 64
===================== ============ ============= =============================

The macro list of ``syn/config.mk`` also names fakeram_256x64, which no
block instantiates. It stays in the list because the file is part of the
netlist key of every passed block (section 9).

The flow keeps a halo of 2 um around each macro, and the final GDS may leave
the macro cells empty. The platform's own Verilog for these macros has the
wrong ports, so ``dv/models`` holds models written from the Liberty and LEF
pin lists. The register files write the bits whose mask bit is 1. Both
sizes return the old word on a read of the address written in the same cycle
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

The table below gives the result of ``make gls UNIT=<unit>`` on the netlist
of section 6, which ``make synth UNIT=<unit>`` built in the same work tree
from the RTL of the commit given, with the wall time and the peak resident
size of the check on a loaded machine (``/usr/bin/time``). Commit 85aca9d
differs from 5be727d in ``qm_bin_walk``, ``qm_list_wr`` and ``qm_top``, and
in the constant ``QM_KIND_TRI_LAST`` of ``qm_defs.vh``, which only those
three read. The five units synthesized from 5be727d are
therefore of the RTL of 85aca9d as well, and every row is of the current RTL.

============= ======= ======== ========== ========== =======
Unit          Outputs Result   RTL commit Run time   Peak
============= ======= ======== ========== ========== =======
qm_prim_in    11      pass     85aca9d    14 s       0.4 GB
qm_prim_wr    8       pass     85aca9d    13 s       0.3 GB
qm_setup      5       pass     5be727d    1 min 6 s  2.2 GB
qm_bin_walk   3       pass     85aca9d    31 s       0.8 GB
qm_list_wr    11      pass     85aca9d    2 min 38 s 3.8 GB
qm_raster     3       pass     5be727d    1 min 24 s 2.5 GB
qm_tile_sched 14      pass     85aca9d    1 min 12 s 1.6 GB
qm_order      8       pass     85aca9d    38 s       0.9 GB
qm_axi_regs   31      pass     85aca9d    31 s       0.8 GB
qm_zs         9       pass     5be727d    1 min 59 s 2.9 GB
qm_resolve    22      pass     5be727d    51 s       1.6 GB
qm_blend      8       pass     5be727d    4 min 43 s 9.3 GB
============= ======= ======== ========== ========== =======

A one-bit output that is a field of a beat is checked only while the valid
of its beat is high. ``syn/gls_tb.py`` names each such output with its valid,
and there is one: ``zs_ra_hiz_narrow`` of ``qm_zs``, the exact bit of a HiZ
report, which follows the range tree and the pair stage of ``qm_zs_hiz``
without a reset and is unknown in the first clock after reset.
``qm_raster`` reads it only together with ``zs_ra_hiz_valid``. Counted as a
control output it failed the check on that one sample, and every other
control output of ``qm_zs`` was known in every sampled clock.

The ``qm_blend`` netlist has one control output more than its check on
e6bc9fa, the replay request ``bl_or_replay``. Its check took a peak of
9.3 GB, most of it in the Icarus compiler, and was started only with at
least 11 GB free on a 24 GB host.

5.2 Top-level test on the netlist
---------------------------------

``make gls-top`` runs one top-level test on ``qm_top`` built from the glue
netlist and the twelve unit netlists, linked as for the timing run of
section 1. The netlist replaces the RTL in the Verilator harness of the
top-level tests, and the bound checkers are left out because they refer to
RTL signals. Yosys splits each bus between two units into one wire per bit,
so the buses that the harness probes (``or_rt_data``, ``rs_or_bind_ctx``
and ``bl_obs_write_tag``) are put together again under their RTL names
(``syn/gls_top_glue.py``). The test is the ``reverse_return`` scene on seed
1, one instance with two triangles on a 32x32 RGBA8 target through to the
color and sample stores, and it passes only on its own ``PASS`` line.
``GLS_TOP_RTL`` names units that are taken from their RTL instead, for a
mixed run, and the build prints which parts are netlists.

A Verilator build of the whole netlist at once would hold all 2.55 million
cells, and a flat build was estimated at about 17 GB. Each unit netlist is
therefore cut into Verilator libraries (``--lib-create``), one per unit and
one per module below it of at least ``GLS_TOP_BLOCK_CELLS`` cells (5,000),
and each library is verilated and compiled alone against the wrappers of the
libraries below it (``syn/gls_top_blocks.py``, ``syn/gls_blocks.mk``). The
top build then verilates the glue netlist, the wrappers of the units and the
harness, and links every library. Every step runs under a limit of
``GLS_TOP_MEMORY_GB`` (6 GB) of virtual memory, with ``GLS_TOP_JOBS`` (2)
steps at a time. A library whose files did not change is not built again,
so a stopped build resumes where it stopped.

Every cell instance is written out in place, as one assignment per output
and one process per flop or latch, from the function section of its
platform model (``syn/gls_cells.py``). The platform models keep each flop in
a table with a notifier input, which gave every flop a trigger of its own in
Verilator. The simulation has two states, so it checks function and not
unknowns. ``make gls-cells`` runs before every build and compares the 202
written-out cells with the platform models in Icarus, over every input
value of a combinational cell and 400 random steps of a sequential one. It
passes. A flop whose set and reset are both asserted can differ from its
model when one of them is released first. That cannot happen in the
netlists run here, where every flop with both pins has one of them driven
by a tie-high cell.

The table below gives the runs of ``make gls-top``, each the
``reverse_return`` scene on seed 1 with the glue netlist and the unit
netlists named, the other units in RTL. Library time is the sum of the wall
times of every verilate and compile step, and each memory figure is the peak
resident size of the largest single process, both from ``/usr/bin/time``.
Runs 1 to 3 are of the RTL of f51c617, glue netlist included, and took
4,587 clocks each. The libraries of runs 2 and 3 were built in parts beside
the synthesis runs, with the same rules and limits, and ``make gls-top``
found them up to date. Run 4 is of the whole netlist, every unit netlist of
section 6 and the glue netlist of 85aca9d, with no unit in RTL
(``GLS_TOP_RTL`` empty), built from an empty build folder with
``GLS_TOP_JOBS=2``. The scene took 4,654 clocks on that netlist. Every run
wrote 640 store beats.

=== ====================== ========= ========= ============== =============== ============= ======
Run Unit netlists          Cells     Libraries Library time   Top build       Run           Result
=== ====================== ========= ========= ============== =============== ============= ======
1   ``qm_resolve``         161,798   6         554 s, 0.44 GB 3 min 50 s,     27 s, 25 MB   pass
                                                              1.08 GB
2   run 1 and              836,132   34        3,233 s,       2 min 9 s,      1 min 35 s,   pass
    ``qm_axi_regs``,                           0.77 GB        0.48 GB         75 MB
    ``qm_raster``,
    ``qm_tile_sched``,
    ``qm_zs``
3   run 2 and              1,111,011 47        4,314 s,       2 min 5 s,      1 min 34 s,   pass
    ``qm_prim_in``,                            0.77 GB        0.72 GB         94 MB
    ``qm_prim_wr``,
    ``qm_setup``
4   all twelve             2,583,354 102       8,665 s,       1 min 11 s,     2 min 17 s,   pass
                                               1.44 GB        0.41 GB         191 MB
=== ====================== ========= ========= ============== =============== ============= ======

The libraries of run 4 took 1 hour 14 minutes of wall time at two steps at
a time, and the whole target 1 hour 18 minutes, on a machine loaded to a
load average of about 15 on eight processors. That is 3.4 s of step time
per thousand cells, 1.2 s of it in Verilator and the rest in the C++
compiler. The largest step was the compile of the library of the allocator of
``qm_list_wr`` (1.44 GB), and every step stayed within the 6 GB limit. The
``qm_blend`` netlist went into 33 libraries, none of whose steps took more
than 0.52 GB. The whole netlist has been run on this one scene only,
so the check covers one instance, one RGBA8 target and two triangles.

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
qm_bin_walk   74,867    14,779  0      11,434.1    +496.6 ps    +472.1 ps
qm_list_wr    396,705   55,251  92     71,924.1    +84.0 ps     +70.8 ps
qm_raster     227,527   27,490  4      32,250.8    +286.4 ps    +17.6 ps
qm_tile_sched 143,205   20,064  101    42,760.9    +182.0 ps    +189.8 ps
qm_order      85,313    12,111  22     17,116.1    +195.1 ps    +20.2 ps
qm_axi_regs   72,091    13,923  27     16,916.1    +137.8 ps    +64.3 ps
qm_zs         231,901   44,496  176    76,080.2    +390.0 ps    +390.0 ps
qm_resolve    161,288   26,301  0      22,577.2    +140.0 ps    +138.6 ps
qm_blend      909,995   81,282  68     129,398.4   +317.6 ps    +228.6 ps
============= ========= ======= ====== =========== ============ ==============

Five rows were taken again after the changes of commits 626fe52
(``qm_tile_sched``, list lanes, 128-tile queues and the fetch priority),
8dc3f6f (``qm_axi_regs``, the issue stop at an abort and the stale-tag
refusal), 7365c6c (``qm_zs``, the clear value registered in
``qm_zs_late``), 38ed52c (``qm_resolve``, the store order) and d0b7fe6
(``qm_blend``, parked tile ends), each by one run of ``make synth
UNIT=<unit>`` on the RTL of that commit. ``qm_order`` was run again on
the same RTL and gave its row unchanged. The worst path of ``qm_axi_regs``
now runs from the bin read length through the read arbiter to its ready,
that of ``qm_zs`` from ``ax_abort`` to ``ra_zs_ready``, and that of
``qm_blend`` from ``or_rt_data`` to ``bl_rt_ready``. The other rows are of
one run per unit in one work tree, ``qm_setup`` and ``qm_raster`` on commit
5be727d and the others on 85aca9d, which holds the same RTL for the first
two (section 5.1). Ten units gave exactly the
cells, flops, area and slack that this table gave before. ``qm_bin_walk``
(its last group of a triangle carries the primitive end) gave the row of
the earlier run of the same RTL. ``qm_list_wr``, whose only change is that
it takes the new kind ``QM_KIND_TRI_LAST`` as a triangle, gave 1,289 cells
fewer and +84.0 ps, on a path from the ``ax_cfg_inst`` input through a
buffer tree of about 450 ps to the stop request of the allocator. The
synthesis of ``qm_blend`` took 57 minutes 41 seconds of wall time with
``NUM_CORES=1`` and a peak of 3.8 GB, that of ``qm_list_wr`` 25 minutes, and
every other unit less than 27 minutes.

``qm_list_wr`` holds the last sequence, reference and tail state of each
line in RAMs instead of flops, and each bank's ready is a flop of its own
(qm_list_wr Unit Description, section 3). Its allocator requests a ring burst only
while no earlier burst waits for its grant, because in ``qm_top`` the grant
of the read arbiter reached the fetch index through two other units (the
``qm_top`` figures below). A run before that change gave +116.9 ps.
``qm_axi_regs`` moved its error-capture address queues into a RAM, so its
earlier figure was of a different unit size (112,693 cells). The unit's RTL
before that change gave -132.7 ps, because the idle inputs reached the
read-ready outputs through the end of an abort. ``qm_tile_sched`` keeps the
tags of its 64 render-fetch reads in a 64 x 64 register-file macro instead of
32 entries of flops, which took 556 flops out of the unit and added one
macro. With 64 tags the render fetch alone holds all 64 reads of the port
and carries 32.0 bytes per clock in its best 256 cycles at a read latency of
200 cycles (read_depth in ``make top-quick``, and with ``+fetch_only=1`` in
``make top-full``), where the earlier RTL with 32 tags gave 21.9 on the same
runs. The unit's worst path
is still the primitive cache unpin, from the head of the pending-triangle
queue, which uses the same queue module with its bypass off. Synthesis
removes the bypass there, and the 15 ps between the two runs come from a
different mapping of the same path. A run of the RTL before the change gave
the earlier figures again. With the owe bits and the job tag of the
sideband and the bitmap request cleared by the abort in ``qm_ts_order``, the
current RTL gives +189.8 ps and 144,400 cells. Runs of intermediate RTL gave
+155.2 ps (owe bits only), +37.2 ps (owe bits and the bitmap change) and
+177.4 ps (owe bits and the job tag). Every one of these worst paths starts
at the head pointer of the pending-triangle queue of ``u_primcache``, whose
RTL is the same in all of them. An inverter there drives 25 loads with a
slew of about 1,200 ps, and the mappings differ behind it. The bitmap
request flop itself had +1,011.2 ps at its input and +1,372.6 ps from its
output.
The ``qm_resolve`` slack fell when its filter was split into two rows, and
the worst path now runs from ``ax_cfg_zs_addr`` to the read address output.
``qm_list_wr`` was synthesized again after ``qm_list_bank`` was split into
its lookup and placement modules. ``qm_order`` was split into its tag
allocator, chain table and retire choice, which cost 9,041 cells and took its
slack from +160.1 ps to +57.5 ps, because synthesis no longer optimizes
across the kept block boundaries. The nothing-to-write flag of its retire
choice (qm_order Dispatch and Ordered Retire, section 3.4) then took it to +20.2 ps and
83,880 cells. With the late line and the replay request of the same
section, the chain table registers the return tag itself, because the one
register in ``qm_order`` also addresses every per-tag array of the other
blocks and drives a deep buffer tree. The current RTL gives +195.1 ps and
85,313 cells, and its
worst path runs from that copy of the return tag through a buffer tree of
about 440 ps, the chain table read and the retire choice to the successor
array of the chain table.
``qm_axi_regs`` gave +79.1 ps after its job control moved to
``qm_axi_regs_job``, on a path inside the unchanged ``u_rd``. With the owe
bits and the instance count of DESC_LO in ``qm_axi_regs_job`` it gave
+64.3 ps (72,164 cells), again on a path from ``rs_ml_ar_len`` through
``u_rd`` to ``ts_mf_ar_ready``, whose RTL did not change. The job tag added
four flops and 995 cells, and the worst path and its slack stayed the same.
The ``qm_blend`` figure is of its interlock with the withdrawal from s1 and
the replay request. The earlier figure, of the interlock that ignores quads
with nothing to write, was +356.3 ps on the same path from ``or_rt_data`` to
``bl_rt_ready``, which now also carries the test of the passed quads in s2
and s3 and the room of the buffer (521 ps between the two port delays).

``qm_blend`` is synthesized flat with each sample lane kept as a module of
its own (``syn/syn.mk`` sets ``SYNTH_HIERARCHICAL=0`` for it, because the
hierarchical branch of the flow runs Yosys's ``share`` pass, which did not
finish), with the area script of abc (``ABC_AREA=1``). Each of the 16 banks
of a color slot registers its own write enable and mask, so no gate drives
the mask pins of all 1,024 slot macros, which was the earlier failing path.
A run with only that change left -30.2 ps, from the state table through one
gate with 142 loads into the scaled blend constant of the RGBA8 lanes. The
RGBA8 lane now registers the raw constant and scales it one stage later, in
a stage that only copied it before. The synthesis step of the current RTL
took 63 minutes of wall time in an earlier run (1,896 CPU seconds, with
``NUM_CORES=1`` on a loaded machine) and 57 minutes 41 seconds in the run of
the table, both at 3.8 GB, and its worst path runs from the ``or_rt_data``
input to the ``bl_rt_ready`` output. The lanes can also be synthesized alone (``make
synth UNIT=qm_blend_f16`` and ``UNIT=qm_blend_u8``).

The ``qm_tile_sched`` row is of the current RTL, and its worst path is the
primitive cache unpin. The ``qm_raster`` row
is of a run of the current RTL, which gave 694 cells fewer than the earlier
row and the same slack.

The table below gives ``qm_top`` by path group of section 1, timed by ``make
sta-top`` on the twelve unit netlists of the table above and the glue
netlist, which ``make synth-top-glue`` built from the RTL of commit 85aca9d
in the same work tree. Each netlist gives the same cells as its unit's row.

=============================== ============ ========= ======= ====== ==================================
Path group                      WC setup     Cells     Flops   Macros Worst path
=============================== ============ ========= ======= ====== ==================================
cross                           +81.3 ps     \-        \-      \-     ``ax_abort`` through the read
                                                                      request of ``qm_resolve`` and the
                                                                      read arbiter's grant to the count
                                                                      of the render-fetch tag queue
``qm_list_wr``                  +129.8 ps    396,705   55,251  92     job head of one bank's line store
                                                                      to the job count of another
``qm_tile_sched``               +189.8 ps    144,400   20,440  99     primitive cache unpin
``qm_order``                    +195.1 ps    85,313    12,111  22     chain table's copy of the return
                                                                      tag to the successor array
``qm_axi_regs``                 +278.7 ps    73,159    13,915  27     ``ax_abort`` to the read
                                                                      arbiter's allocation
inputs                          +311.2 ps    \-        \-      \-     ``paddr`` to ``prdata``
outputs                         +311.2 ps    \-        \-      \-     ``paddr`` to ``prdata``
``qm_setup``                    +359.2 ps    208,181   24,533  10     skid buffer to the low divider
``qm_blend``                    +431.9 ps    913,588   81,282  68     state table to an RGBA16F lane
``qm_raster``                   +475.4 ps    227,527   27,490  4      walk to the HiZ range
``qm_resolve``                  +550.3 ps    161,798   26,286  0      filter sum to magnitude
``qm_prim_in``                  +684.8 ps    35,543    7,293   2      cull arithmetic
``qm_zs``                       +798.5 ps    231,118   44,464  176    slot bank to the late test
``qm_prim_wr``                  +1,048.5 ps  31,155    4,884   0      next block index
``qm_bin_walk``                 +1,076.0 ps  74,867    14,779  0      pre-walk valid to an edge sum
glue                            +1,746.8 ps  83        5       0      late-test live flags
=============================== ============ ========= ======= ====== ==================================

The whole block has 2,583,437 cells, 332,733 flops and 500 macros. It
meets the clock with a worst setup slack of +81.3 ps at WC and a total
negative slack of zero. A unit's slack differs from its own run because its
ports see the other units instead of the port delays of section 3. The
thinnest path starts at the abort flag of ``qm_axi_regs_job``, whose
inverter drives 77 loads in 322 ps, runs through the read request of
``qm_resolve`` and the grant of the read arbiter ``u_rd``, and ends in the
count of the render-fetch tag queue of ``qm_tile_sched``, the 64-tag queue
added for the render fetch. The timing run took 10 minutes 9 seconds of
wall time and a peak of 9,684,896 kB resident (``/usr/bin/time`` in ``make
sta-top``). It does not check recovery or removal, because
``syn/top_sta.tcl`` turns those checks off for the unbuffered reset
(section 3.2), so ``rst_n`` has no figure here.

The run before this one was on the unit netlists of commit ad45c53, before
the bitmap request change of ``qm_tile_sched`` and the folded primitive end
of ``qm_bin_walk``, with eight of the twelve netlists from other work trees.
It gave +108.6 ps, from ``ax_abort`` to the burst count of the tile order
of ``qm_tile_sched``. The run before that, on the unit netlists of commit
e6bc9fa, gave +9.5 ps from ``strap_inst`` to the allocator's stop request
in ``qm_list_wr``, and a run with an earlier ``qm_list_wr`` gave -95.6 ps
on a path from ``ax_abort`` through the read request of ``qm_resolve`` and
the grant of the read arbiter into the allocator's fetch index, which the
allocator change of section 6 removed.

The gate-level reset check of every unit is given in section 5.

7 Failing Paths
===============

No path fails setup at WC after synthesis in any unit. The thinnest unit
margins are ``qm_axi_regs`` (+64.3 ps, in its read arbiter) and
``qm_list_wr`` (+84.0 ps on the RTL of 85aca9d, a figure that has varied by
about 70 ps between runs of nearly the same RTL). ``qm_order`` was at
+20.2 ps before the chain table took its own copy of the return tag, and is
at +195.1 ps now (section 6). ``qm_top`` as a whole meets the clock at
+81.3 ps on the RTL of commit 85aca9d (``make sta-top``, section 6), on a
path from the abort flag of ``qm_axi_regs`` through the read request of
``qm_resolve`` and the read arbiter's grant into the count of the
render-fetch tag queue of ``qm_tile_sched``. The recovery paths of the unbuffered ``rst_n`` are outside the
reported slack, as section 3.2 says, and the ``qm_top`` run checks neither
recovery nor removal.
An OpenSTA query on a ``qm_list_wr`` netlist showed recovery slack of -3.4 to
-4.5 ns on the asynchronous reset pins before the reset is buffered, and no
finished layout has checked them yet.

8 Layout Partition
==================

The flow here lays out at most about 60,000 cells in one block within its
memory and time, so sign-off layout is of sub-blocks of that size, each laid
out from its own module with the common configuration and constraints. The
table gives the blocks with their cells from the per-module report of
``make synth UNIT=<unit>``, and the name under which each is laid out (the
first column of ``syn/pnr_blocks.txt``). Where a row names several
instances, the figure is per instance and the module is laid out once.

============= ===================================================== ====================== ========
Unit          Block                                                 Layout block           Cells
============= ===================================================== ====================== ========
qm_prim_in    the unit                                              qm_prim_in             35,543
qm_prim_wr    the unit                                              qm_prim_wr             31,155
qm_order      unit logic (input, link, return capture, dispatch)    qm_order               4,732
qm_order      ``u_alloc``, the tag allocator                        qm_order_alloc         11,454
qm_order      ``u_chain``, the chain table with its tail RAM        qm_order_chain         46,235
qm_order      ``u_retire``, ready tags, pick and retire stage       qm_order_retire        22,892
qm_setup      unit logic with ``u_plane`` and ``u_area_mac``        qm_setup               55,073
qm_setup      ``u_div_hi``                                          qm_setup_div_hi        49,374
qm_setup      ``u_div_lo``                                          qm_setup_div_lo        54,324
qm_setup      ``u_edge_mac``, the five edge and gradient MACs       qm_setup_edge_mac      49,410
qm_bin_walk   unit logic with the group walker                      qm_bin_walk            52,075
qm_bin_walk   ``u_scan``                                            qm_bin_walk_scan       21,987
qm_list_wr    unit logic with ``u_bmp``                             qm_list_wr             13,926
qm_list_wr    each of four ``qm_list_bank`` with its line store     qm_list_bank           31,961
qm_list_wr    each of four ``qm_list_victim``                       qm_list_victim         43,840
qm_list_wr    ``u_alloc``                                           qm_list_alloc          51,397
qm_list_wr    ``u_wb``                                              qm_list_wb             31,483
qm_raster     unit logic with ``u_prim``                            qm_raster              35,153
qm_raster     ``u_hiz``                                             qm_raster_hiz          55,696
qm_raster     ``u_stamp`` with its three edge terms                 qm_raster_stamp        62,880
qm_raster     ``u_sample``                                          qm_raster_sample       48,928
qm_raster     ``u_depth``                                           qm_raster_depth        25,564
qm_tile_sched unit logic (phase, fetch, queues, merge, contexts)    qm_tile_sched          31,252
qm_tile_sched ``u_order``                                           with qm_tile_sched     12,380
qm_tile_sched each of two ``qm_ts_lists`` (two binners' decoders)   qm_ts_lists            34,170
qm_tile_sched ``u_primcache``                                       qm_ts_primcache        31,186
qm_axi_regs   unit logic (registers, job control, counters)         qm_axi_regs            13,669
qm_axi_regs   ``u_rd``                                              qm_axi_regs_rd         12,639
qm_axi_regs   ``u_wr``                                              qm_axi_regs_wr         45,996
qm_zs         each of four ``qm_zs_pend_ctx`` in ``u_pend``         qm_zs_pend_ctx         18,205
qm_zs         ``u_early``                                           qm_zs_early            59,725
qm_zs         ``u_range``, ``u_late``, ``u_out`` and ``u_hiz``      one block each         51,750
qm_zs         unit logic with ``u_keep`` and the pending merge      qm_zs                  25,858
qm_zs         the slot banks, a few at a time                       with qm_zs             5,270
qm_resolve    each of two ``qm_resolve_filter_row``                 qm_resolve_filter_row  32,574
qm_resolve    ``u_copy``, the two copy engines                      qm_resolve_copy        27,197
qm_resolve    ``u_store`` own logic                                 qm_resolve_store       56,557
qm_resolve    ``u_prep`` with the unit logic                        qm_resolve             13,199
qm_blend      each of sixteen RGBA16F lanes                         qm_blend_f16           41,021
qm_blend      RGBA8 lanes, four at a time                           qm_blend_u8, one lane  53,347
qm_blend      unit logic with the slots and the state table         qm_blend               42,221
qm_top        glue outside the units                                not laid out           53
============= ===================================================== ====================== ========

The largest figure of a multi-instance row is given, and the figure of
``qm_list_wr`` is the sum of its unit logic (4,304) and ``u_bmp`` (9,622).
``u_stamp`` of
``qm_raster`` is slightly over the size. The wrappers
``qm_setup_edge_mac`` and ``qm_resolve_filter`` and the pending counters of
``qm_zs`` hold no logic of their own, so synthesis flattens them.
``qm_setup_edge_mac`` is laid out whole, and ``qm_resolve_filter`` and
``qm_zs_pend`` are cut from their parents and laid out as one row
(``qm_resolve_filter_row``) and one context (``qm_zs_pend_ctx`` with
``CTX`` 0). The group of ``u_range``, ``u_late``, ``u_out`` and ``u_hiz`` of
``qm_zs`` has no module of its own, and with its parent it would reach about
100,000 cells, so each of the four is a block (``qm_zs_range``,
``qm_zs_late``, ``qm_zs_out`` and ``qm_zs_hiz``). The RGBA8 lanes are laid
out as one ``qm_blend_u8`` lane. ``u_order`` of ``qm_tile_sched`` and
``u_bmp`` of ``qm_list_wr`` stay with their parents. The ``qm_order`` rows
come from ``make synth UNIT=qm_order`` of the current RTL, and so does the
``qm_blend`` unit logic from ``make synth UNIT=qm_blend`` (its 913,588 cells
less those of the kept lanes). The lane rows are of an earlier run, and the
lane RTL has not changed since. The ``qm_axi_regs`` rows come from ``make
synth UNIT=qm_axi_regs`` after its split. The ``qm_list_wr`` rows are of its run after the
split of ``qm_list_bank``, whose lookup and placement modules are flattened
into the bank. The lines of these blocks in
``syn/pnr_blocks.txt`` were added after the queue of section 9 was started,
and no flow has run on them yet.

9 Layout
========

The layout queue (``make pnr``) lays out the blocks of section 8 in the
order of ``syn/pnr_blocks.txt``, or in the order of ``PNR_BLOCKS``. The
table below is the output of ``make pnr-table`` over the results of the
current queue, with the rows of the three blocks that passed in the queue
before it. Slacks are in picoseconds, the recovery and removal columns give
the worse of WC and BC, the run time is in minutes and the peak memory in
GB, and the RTL column is the last commit of the block's sources. A block
marked "running" has results but no report yet, and a block that failed
before its report gives the step that failed.

===================== ======= ====== ========= ===== ======== ===== ======== ======== ======== ======== ========= ========= ===== ===== ======= ======
Block                 Cells   Macros Area um2  Util  Unrouted DRC   WC setup WC hold  BC setup BC hold  Recovery  Removal   Min   GB    RTL     Result
===================== ======= ====== ========= ===== ======== ===== ======== ======== ======== ======== ========= ========= ===== ===== ======= ======
qm_raster_stamp       -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_zs_early           -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_order_chain        -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_axi_regs_wr        -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_list_victim        -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_blend_f16          -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_blend              -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_list_alloc         -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_resolve_store      -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_setup              -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_setup_div_hi       -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_setup_div_lo       -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_setup_edge_mac     -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_raster_hiz         -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_raster_sample      -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_raster_depth       26274   0      3783.0    41.3  0        0     171.8    57.6     783.0    32.2     none      none      173.5 8.47  3732108 PASS
qm_raster             -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_bin_walk           -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_bin_walk_scan      23644   0      3808.7    41.6  0        0     423.1    56.3     579.5    31.4     1259.8    19.8      171.2 8.23  a21639a PASS
qm_zs                 -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_zs_range           19776   0      2779.4    42.5  0        0     459.5    16.5     619.6    16.6     1267.4    15.6      88.9  6.26  9732927 PASS
qm_zs_late            -       -      -         -     -        -     -        -        -        -        -         -         -     -     8b9fe38 FAIL oom
qm_zs_out             14278   24     7225.4    31.3  0        0     300.0    35.0     676.5    -0.4     838.2     26.7      94.2  9.78  a84b073 FAIL
qm_zs_hiz             5266    4      1734.9    32.8  0        0     595.9    36.8     706.9    0.7      772.6     11.2      56.3  3.80  a84b073 PASS
qm_zs_pend_ctx        17746   0      2471.3    39.7  0        0     22.2     67.4     422.0    40.7     809.1     13.7      66.3  6.11  a84b073 PASS
qm_resolve_filter_row -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_resolve_copy       29885   0      4129.6    43.2  0        0     264.3    31.4     552.9    19.2     1045.1    38.7      54.0  9.26  2af3588 PASS
qm_resolve            -       -      -         -     -        -     -        -        -        -        -         -         -     -     8b9fe38 FAIL oom
qm_prim_in            -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_prim_wr            -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_tile_sched         -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_ts_lists           -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_ts_primcache       -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_list_wb            -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_list_wr            -       -      -         -     -        -     -        -        -        -        -         -         -     -     8b9fe38 FAIL oom
qm_blend_u8           13653   0      1653.6    40.6  0        0     471.0    14.6     942.3    12.8     none      none      26.7  4.10  9732927 PASS
qm_order_alloc        10959   0      1621.8    39.8  0        0     300.7    14.5     839.0    16.2     1206.2    26.0      37.9  4.12  a84b073 PASS
qm_order_retire       23148   14     -         -     -        -     -        -        -        -        -         -         -     11.3  9732927 FAIL route
qm_order              5748    0      865.4     28.8  0        0     361.2    15.7     579.5    17.0     789.0     25.4      46.7  3.02  9732927 PASS
qm_axi_regs_rd        16771   27     9089.9    31.9  0        0     49.4     70.5     426.0    25.5     823.6     46.2      66.9  11.75 8dc3f6f PASS
qm_axi_regs           -       -      -         -     -        -     -        -        -        -        -         -         -     -     8b9fe38 FAIL oom
qm_list_bank          -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
===================== ======= ====== ========= ===== ======== ===== ======== ======== ======== ======== ========= ========= ===== ===== ======= ======

The rows of ``qm_raster_depth`` and ``qm_bin_walk_scan`` are from the
queue on commit f51c617 below. The rows of ``qm_zs_range``, ``qm_order``,
``qm_axi_regs_rd`` and ``qm_order_retire`` are from the queue on commit
c58168c, and the rows of ``qm_resolve_copy``, ``qm_resolve``,
``qm_axi_regs``, ``qm_list_wr`` and ``qm_zs_late`` from the queue on commit
8b9fe38, both described below. The other rows are from the
queue before it, which was started on a copy of commit 76b5197 with
``PNR_MEMORY_GB=12``, two cores per flow, and ``PNR_BLOCKS`` in the order
below: first the blocks of up to 6 GB that had failed or not passed, then
the three earlier passes, so that they get a netlist key, then the blocks of
9 to 11 GB, then those of 13 GB and more, which on this 24 GB machine can
run only while little other work does, and last the blocks whose RTL was
changed in the session, so that they are laid out on its final RTL. The copy was brought up to
commit e979986 at 01:03, so blocks started after that time were laid out on
the converted port declarations and with the hold margin of section 1. Its
processes were stopped, not ended, while ``.ci/run`` was measured on two
processors of the otherwise idle machine, so the run times of the blocks
running then include that pause.

The queue on commit c58168c was started on a copy of it with
``PNR_MEMORY_GB=12`` and two cores per flow, with the passed blocks and
``qm_zs_out`` left out and the small blocks first. The copy was brought up
to commit a39b0bb at 05:18, after the cut fix below, and its processes were
stopped while ``.ci/run`` was measured. ``qm_zs_range`` finished its run of
the queue before it and passed under its netlist key, and ``qm_order`` and
``qm_axi_regs_rd`` passed. ``qm_axi_regs_rd`` peaked at 11.75 GB in detailed
routing against its estimate of 4 GB, and ``qm_order_retire``, also a block
of register-file macros in a small die, was ended by the out-of-memory
killer at 11.3 GB in its first detailed-routing pass, with 6,260
violations at 90% of it, while other work ran. Both are now estimated at
12 GB, so they run alone. ``qm_resolve`` and ``qm_axi_regs`` failed in global
routing with RSZ-0074 on ``rs_ts_stores_idle`` and ``m_axi_wvalid``, each an
output of the block driven by a cut cell, which the cut had made an inout
port. Since commit a39b0bb ``syn/pnr_cut.tcl`` gives such an output an input
of its own (``<name>_cut``), from which synthesis buffers the output. Both
blocks were synthesized before that commit and have not been laid out
again. ``qm_list_wr`` and ``qm_zs_late``, also started before it, were in
layout when the session ended.

The queue after it was started on a copy of commit 8b9fe38 with
``PNR_MEMORY_GB=14`` and two cores per flow, with the passed blocks left
out and ``qm_resolve``, ``qm_axi_regs``, ``qm_list_wr`` and ``qm_zs_late``
first. ``qm_resolve_copy`` passed. The four blocks named first passed global
routing, so the cut fix holds, and each was ended by the out-of-memory killer
in detailed routing, at peaks of 18.0, 13.2, 17.2 and 24.4 GB while two
flows ran, against estimates of 4 to 6 GB. Their rows above show
``FAIL oom``. They are now estimated at 14 to 20 GB, so they run alone.
Before routing, ``qm_axi_regs`` had +42.7 ps and ``qm_zs_late`` +1.3 ps
of WC setup.

``qm_zs_hiz``, ``qm_zs_pend_ctx``, ``qm_order_alloc`` and ``qm_blend_u8``
passed, and their lines are in ``syn/pnr_passed.txt``. ``qm_zs_hiz``,
which failed by 4.0 ps of BC hold and 1.7 ps of WC removal on commit
5be727d, passed with +0.7 ps of BC hold and +11.2 ps of removal on the same
RTL. ``qm_blend_u8`` passed with the hold margin and kept +12.8 ps of BC
hold after routing.

``qm_zs_out`` was routed with no unrouted net and no DRC violation on the
die rule written after its failure in global routing (section 1), with
every slack positive but BC hold, at -0.4 ps. The failing path runs from the
input ``push_depth[441]``, whose minimum delay is taken from the clock pin
of a reference flop 143 ps into the clock tree, through one buffer to the
write data of a register-file macro, whose library hold time is 50 ps. Hold
repair had stopped at zero slack before routing. This is the second attempt
at the block, and it is listed in the known issues with this figure. Hold is
now repaired to a margin of 15 ps (``HOLD_SLACK_MARGIN`` in
``syn/config.mk``), on which the block has not been laid out yet.

``qm_zs_late`` failed setup at its ``clear_word`` input in the queue on
5be727d, by -105.2 ps after clock tree synthesis, because at the cut
boundary the block is charged the full input delay and the word crossed
about 440 ps of wire into the test of stage 2. Since commit 7365c6c the
block registers the clear value at its input, and no layout has run on that
RTL.

The queue before this one was started on commit f51c617 with the blocks of 8
GB or less first. ``qm_raster_depth``, ``qm_bin_walk_scan`` and
``qm_zs_range`` passed in it, in 174, 171 and 45 minutes with two cores
each. An earlier run of ``qm_raster_stamp`` on commit 00e4806 ended with a
failure whose log was not kept.

The first block of ``syn/pnr_blocks.txt``, ``qm_raster_stamp``, has 9,789 port bits
once ``u_depth`` and ``u_sample`` are cut, against 9,027 square microns of
cells. With pins on one layer per edge, four tracks apart, its die was 470
um on a side at 4 percent utilization. The flow spread the flops along the
edges, the clock tree reached its sinks through 724 um of wire on average,
and the insertion delay ranged from 544 to 1,190 ps over the two corners.
The worst hold slack before repair was -278.7 ps at a skid flop behind the
inputs, whose clock arrived through one slow leaf buffer (323 ps at BC), and
clock tree synthesis inserted 7,626 hold buffers for 1,174 endpoints. That
run was stopped after clock tree synthesis and the pins were moved to two
layers per edge (section 1), which gives the block a 245 um die at 16
percent utilization. The worst setup slack after global placement
rose from +26.5 ps on the sparse die to +138.1 ps, both on paths from
``walk_job`` straight to the ``w_c`` outputs that feed the cut ``u_depth``.
The queue was started again on that rule. After clock tree synthesis the
tree of the new run is 7 to 8 buffers deep instead of 11 to 12, its sinks
are reached through 403 um of wire on average, the WC setup skew is 87.4
ps, and the worst hold slack before repair was -61.5 ps at 499 endpoints,
for which 917 hold buffers were inserted. The worst setup slack after clock
tree synthesis is +151.3 ps. That run later ended in the failure whose log
was not kept (above).

The first run end to end was of ``qm_blend_u8`` (``make pnr
BLOCK=qm_blend_u8``), with an earlier form of the constraints in which the
minimum port delays were taken from the clock port, and with the earlier
pin rule. It passed with 15,015 cells, 1,754 square microns, 43.0 percent
utilization, no unrouted net and no DRC violation left, WC setup +521.8 ps,
WC hold +62.5 ps, BC setup +977.7 ps and BC hold +27.8 ps. The lane has no
reset. It took 106 minutes, and its peak memory was 4.1 GB, in detailed
routing. Clock tree synthesis of that run inserted 1,427 hold buffers,
while a run of the same lane to clock tree synthesis with the port delays of
section 3 found no hold violation. The figure is therefore not a sign-off
figure, and the lane is laid out again at the end of the queue.

The memory estimates of ``syn/pnr_blocks.txt`` scale the peak of
``qm_blend_u8``, about 0.3 GB per thousand cells, for detailed routing on
two cores. The three passed blocks peaked at 0.32 to 0.35 GB per thousand
cells of their final netlist. A block whose estimate is above
``PNR_MEMORY_GB`` starts only when no other flow runs, takes the cores of
both slots (``PNR_ALONE_CORES``, four by default), and holds the queue until
it ends, because no block fits beside it. With ``PNR_MEMORY_GB=16``,
``qm_raster_stamp`` (19 GB) therefore starts once ``qm_order`` and the block
running beside it have ended, and ``qm_zs_early`` (18 GB) after it. Neither
waits forever, and the queue does not refuse either. Their estimates are for
two cores while they run on four. The ratio of the passed blocks, applied to
the 62,880 and 59,725 cells of their synthesis, gives 20 to 22 GB for
``qm_raster_stamp`` and 19 to 21 GB for ``qm_zs_early`` on two cores, before
the buffers of layout. On a 24 GB host without swap either block
would leave at most about 4 GB for all other work, and a peak above the free
memory ends the flow, or another process, through the kernel's out-of-memory
killer. Neither is expected to fit while other work runs on the machine.
``qm_resolve_store``, ``qm_setup``, ``qm_setup_div_lo`` and
``qm_raster_hiz`` (17 GB each) also run alone on four cores, with the same
risk. From ``qm_raster_stamp`` on, only ``qm_prim_in`` with ``qm_list_wr``
and ``qm_axi_regs`` with ``qm_axi_regs_rd`` fit side by side, so every other
block runs alone, on two cores where its estimate is 16 GB or less.

Detailed routing of ``qm_blend_u8`` took six iterations to clear 1,697
violations and 83 of the 106 minutes, and on the shared machine the pin
access of global and detailed routing took about 11 minutes each for 15,000
cells. Small blocks do not follow that ratio. Detailed routing of
``qm_zs_hiz``, with 5,412 cells after synthesis and four macros, used 2.8
GB.
