==========================================
Quamash-TBR Implementation
==========================================

1 Flow
======

Quamash-TBR is implemented in ASAP7 with the OpenROAD flow scripts, on the
RVT cells and one clock (``clk``) at 533 MHz (1,876 ps). One configuration
and one constraint file serve ``qm_top``, every unit and every layout block.
Units are synthesized and timed one by one, ``qm_top`` is timed from their
netlists, and the layout is of the partition blocks of section 7.

1.1 Configuration
-----------------

A unit is built from the common files of ``rtl/qm.f`` and its own list
``rtl/<unit>/qm_<unit>.f``, and ``qm_top`` from ``rtl/qm.f`` with every unit
list it names and ``rtl/top/qm_top.f``. A file named twice is read once. The
set-up is held in the files below.

=============================== ================================================
File                            Content
=============================== ================================================
``syn/config.mk``               flow variables, sources, macros and corners
``syn/constraint.sdc``          clock, port delays, reset exception
``syn/syn.mk``                  the ``synth``, ``pnr`` and ``gls`` targets
``syn/top_sta.tcl``             timing of ``qm_top`` from the unit netlists
``syn/synth_keep.tcl``          small layout blocks kept as modules in a unit
``syn/pnr_*``                   layout blocks, passed layouts and their flow
``syn/gls_*``                   reset testbench and netlist harness
``dv/models/*.v``               simulation models of the RAM macros
=============================== ================================================

Synthesis reads the RTL through the slang front end with ``QM_ASAP7_MACROS``
defined, so the RAM wrappers instantiate macros. ``SYNTH_ARGS`` is
``-noabc`` and ``ADDER_MAP_FILE`` is empty, so Yosys maps adders with its own
carry-lookahead structures instead of the platform's ripple full adders, and
the ABC speed script maps the logic against the slow corner. Every module
above about 20,000 NAND2 equivalents is kept as a module of its own
(``SYNTH_HIERARCHICAL``), and so is every instance that carries
``keep_hierarchy`` because it is a layout block. The unit run of
``qm_raster`` also keeps ``qm_raster_stamp``, ``qm_raster_sample``, the
three instances of ``qm_raster_edge`` and the four of ``qm_raster_term``,
which carry no such attribute, through
``syn/synth_keep.tcl``, the unit run of ``qm_setup`` keeps
``qm_setup_edge_mac``, and that of ``qm_zs`` keeps the ten modules of its
layout blocks. ``syn/syn.mk`` passes that script to the unit run
only, so the netlist key of no layout block changes (section 6.3).

``qm_blend`` is synthesized flat with each sample lane kept as a module, with
the area script of ABC (``ABC_AREA=1``) and without the ``share`` pass,
which did not finish on its 64 lanes.

``qm_top`` is synthesized bottom-up. ``make synth`` without ``UNIT``
synthesizes every unit whose netlist is missing or older than its RTL, then
maps the logic outside the units with the units as black boxes. The
submodules of each unit netlist get the unit's name as a prefix, so the
twelve netlists link without a name clash. ``SYN_RESULTS`` or
``NETLIST_<unit>`` point a run at netlists built elsewhere.

1.2 Make targets
----------------

The targets are defined in ``syn/syn.mk``. They need ``FLOW_HOME`` to point
to the OpenROAD flow scripts and Icarus Verilog 13 on the path, and each
fails when a tool, an input or a report line that it reads is missing or
cannot be parsed. They are listed below.

=============================== ================================================
Command                         Result
=============================== ================================================
``make synth``                  ``qm_top`` from the unit netlists, timed at WC
``make synth UNIT=qm_prim_wr``  one unit synthesized and timed at WC
``make sta-top``                timing of ``qm_top`` from existing netlists
``make pnr BLOCK=qm_zs_early``  one layout block, timed at WC and BC
``make pnr``                    the queue of every block (or ``PNR_BLOCKS``)
``make pnr-report BLOCK=...``   the report of a finished layout again
``make pnr-table``              table of every block from its last run
``make gls UNIT=qm_prim_wr``    reset check of the netlist from ``make synth``
``make gls-cells``              written-out cells against the platform models
``make gls-top``                one top-level test on the ``qm_top`` netlist
=============================== ================================================

``make synth`` prints a ``QM_SYNTH`` line of cells, flops, logic cells,
macros, area and WC setup slack, the worst path, and one
``QM_SYNTH_MODULE`` line per kept module, with results in ``build/syn``.

1.3 Corners and macros
----------------------

Synthesis is timed at WC. After layout, setup and hold are checked at both
corners, which use the platform's Liberty files as follows.

====== ================= ============ ============= ===========================
Corner Cells             Supply       Temperature   Use
====== ================= ============ ============= ===========================
WC     RVT, SS           0.63 V       100 C         synthesis mapping, setup
BC     RVT, FF           0.77 V       0 C           hold
====== ================= ============ ============= ===========================

The macros have one typical Liberty view, read at both corners, so their
timing is the same at WC and BC. Arrays larger than 4,096 bits sit behind
``qm_ram_1r1w``, which with ``QM_ASAP7_MACROS`` defined tiles each array
with the macros below and ties unused bits of the last column to zero.

===================== ============ ============= =============================
Macro                 Ports        Size (um)     Used by
===================== ============ ============= =============================
fakeregfile_128x64    1R1W, mask   8.36 x 33.6   ``qm_ram_1r1w``, depth > 64
fakeregfile_64x64     1R1W, mask   8.36 x 28.0   ``qm_ram_1r1w``, depth <= 64
===================== ============ ============= =============================

The macro list of ``syn/config.mk`` also names fakeram_256x64, which no block
instantiates. It must stay, because the file is part of the netlist key of
every passed block (section 6.3). The platform's Verilog for these macros has
the wrong ports, so ``dv/models`` holds models written from the Liberty and
LEF pin lists. They write the bits whose mask bit is 1, return the old word
on a read of the address being written, and hold their output while no read
is enabled. An unknown enable or address writes X over the whole array.

1.4 Changes of form
-------------------

A commit that changes only the form of the RTL is checked by elaboration
instead of synthesis. Every unit and ``qm_top`` is read with ``read_slang
-Irtl/include`` and run through ``hierarchy``, ``proc`` and ``opt_clean``,
and the netlists without attributes must be identical before and after. The
named port widths of 9732927 passed against 2dfac8a, and the comment,
format, declaration and field-name commits baca27b to f9d0323 against
c58168c. The bit select that replaced a divide in ``qm_ram_1r1w`` was proved
equivalent by the Yosys ``equiv_*`` passes, with ``QM_ASAP7_MACROS``
defined, for each of the 31 parameter sets used in ``qm_top``.

2 Constraints
=============

2.1 Clock and ports
-------------------

Every neighbour of a block launches and captures on ``clk``. The maximum
port delays leave 1,313 ps inside the block, and 750 ps for a path from an
input straight to an output. The constraints of ``syn/constraint.sdc`` are
listed below.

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
``strap_*`` inputs              false path   tied at the die, settled in reset
clock uncertainty               none         propagated clock after CTS
=============================== ============ ===================================

A neighbour hangs on the same clock tree as the block, so its flops see
about the insertion delay of the block's own flops. Every port delay is
therefore given with ``-reference_pin``, relative to the first register
clock pin of the block in name order, which adds each corner's propagated
insertion delay at that pin after clock tree synthesis. Measured from the
clock port, the 20 ps minimum input delay charged the whole tree as hold and
filled the ports with hold buffers. The skew between the reference flop and
the flop at the other end of a port path is left to hold repair.

2.2 Cut boundaries
------------------

A block cut from its unit (section 6.1) has ports that face other blocks of
the same unit: the ports of a sub-module block toward its parent, and the
pins that a cut exposes. With the delays of section 2.1 on both sides, a
path across such a boundary would be timed to 1,313 ps in each block. On
these ports the maximum delays are taken from the unit netlist instead, so
that the blocks of a unit together are timed as the unit is.

``make port-budgets UNIT=<unit>`` times the netlist of ``make synth
UNIT=<unit>`` at WC with the constraints of section 2.1 and writes the
latest arrival and the worst slack of every timed pin, with the timing edges
between them. For each port that a block has on a net to another block, the
worst path through that port is taken: the load beyond the port with the
worst slack, traced back along the latest arrivals to its start point and on
along the earliest required times to its end point. The path passes n
blocks and has the slack S. Where the net arrives at A with m of those
blocks ahead of the port, the split point is T = A + m x S / n, rounded to
1 ps. The block ahead gets an output delay of 1,876 ps - T and the block
behind an input delay of T, so the two delays of a crossing add up to one
period and each block on the path has its own delay in the unit netlist
plus S / n.

A block that a net only passes through, with an input and an output on it,
is one of the n blocks and gets a window of S / n. The wiring of a cut
wrapper whose module is no block keeps its delay and takes no share. The
563 ps of a unit port is part of A or of the required time of the path, so
it stays on its own side and only the part of the path inside the unit is
shared. Unit ports, ``rst_n`` and every minimum delay keep the values of
section 2.1, because ``qm_top`` is timed whole by ``make sta-top``, and so
does a port with no timed load beyond it in the unit netlist. The
paths of all ports are traced in one pass over the timing data. The target
takes from 1 minute on ``qm_axi_regs`` to 13 minutes on ``qm_blend``, whose
timing dump needs 10 GB in OpenSTA.

Ports are named as the cut names them. The rules are given below.

=============================================== ======================================
Case                                            Port of the table
=============================================== ======================================
port of a sub-module block                      its own name
wire driven by a cut cell                       input of that name, or ``<name>_cut``
                                                when the wire is also a block output
wire read by a cut cell                         output of that name
wire from a cut cell to cut cells only          no row, because the cut makes no port
module laid out once for several instances      larger delay of each port over them
block or wrapper flattened by synthesis         traced to the pins of the kept modules
wire without a public name                      ``<cell>_<pin>``, as the cut renames it
=============================================== ======================================

A cut pin on an element of an unpacked array (the output of a memory read)
is on a wire without a public name, which ``expose`` would not make a port.
``syn/pnr_cut.tcl`` therefore renames each such wire after the first cut
pin that it meets, with the cut cells and then their pins in name order.
Every character other than a letter, digit or underscore becomes an
underscore, and ``_2``, ``_3`` and so on are appended while the name is
taken (``u_scan_tri_kind`` in ``qm_bin_walk``).

A module with more than one block, such as ``qm_setup_div`` and
``qm_raster_term``, is matched to its block by the name that ends the block
name. That is the instance name (``u_div_hi``) or the name of its generate
loop (``gen_edge[0].u_term`` is ``qm_raster_edge``). An instance that
matches no block or several stops the generator.

The tables are kept as ``syn/budgets/<unit>.txt``, generated by
``syn/port_budgets.py`` and each naming the RTL commit of its netlist. They
must be generated again after an RTL change of the unit. In a layout run
the constraint file applies the rows of the block and stops on a row that
names no port of the block or a port of the other direction. The rows of a
block enter its source hash and netlist key (section 6.3), and so does the
constraint file, so every block recorded before the budgets is laid out
again.

The ``qm_zs`` table is taken from the unit netlist with its ten block
modules kept (section 1.1) on 5de8446. Its rows changed the keys of the
passed blocks ``qm_zs_hiz``, ``qm_zs_range`` and ``qm_zs_pend_ctx``, which are
laid out again. ``qm_zs_bank`` and ``qm_zs_pend_ctx`` take the larger delay
of each port over their four instances.

The ``qm_raster`` table is taken from the unit netlist of ad9adf7 with
``u_stamp`` and its blocks kept as modules (section 1.1). That netlist has
243,818 cells and meets the clock at +286.4 ps on the worst path of section
3. ``qm_raster_edge`` takes the larger delay of each port over its three
instances. The ``qm_resolve`` table is taken from the unit netlist of
698f041 under the drop setting of section 6.1.

The tables cover the ten units with cuts (46 of the 48 blocks).
``qm_prim_in`` and ``qm_prim_wr`` are laid out whole and have no cut
boundary. Each block of ``qm_tile_sched``, ``qm_axi_regs``,
``qm_order``, ``qm_blend``, ``qm_setup`` and ``qm_bin_walk`` was synthesized
alone by the synthesis step of ``make pnr BLOCK=<block>`` and timed at WC by OpenSTA
with ``syn/constraint.sdc`` three times: with 563 ps on every cut port,
under the ratio split, and under the tables of this section (columns 563
ps, Ratio and Shared). The worst slacks are given below, with the worst path
under the tables of this section. The blocks of ``qm_zs`` and of
``qm_list_wr`` (RTL of 0fe130f, whose record issue changed after the first
two columns were taken), of ``qm_order`` (4ad049c, whose retire block
registers its ready contexts), of ``qm_raster`` (ad9adf7) and of
``qm_resolve`` were synthesized under their table alone (column Shared
only). The ``qm_list_wr`` table was generated again on a60fecf, where the
bitmap registers its sets, a bank registers its granted block and each bank
takes its op on its own (qm_list_wr Unit Description, sections 3.1, 3.4 and
3.5). Its rows below are of that table, on a60fecf. The path of
``qm_list_bank`` runs from the victim buffer's hit through one gate to its
take, which leaves 69 ps for that gate and the port buffers of a layout.

================= =========== =========== =========== ===========================================================================================
Block             563 ps      Ratio       Shared      Worst path under Shared
================= =========== =========== =========== ===========================================================================================
qm_tile_sched     +38.8 ps    +81.5 ps    +114.8 ps   ``mi_ready`` (input, 1,062 ps) to ``ent_ready[2]`` (output, 354 ps)
qm_ts_order       +744.1 ps   +59.0 ps    +350.6 ps   ``bmp_req_ready`` (input, 1,206 ps) to flop ``burst_q[5]``
qm_ts_lists       +491.2 ps   +40.8 ps    +117.2 ps   ``out_ready[0]`` (input, 1,535 ps) to flop ``gen_decode[0].u_decode.u_entries.count[2]``
qm_ts_primcache   +188.1 ps   +8.0 ps     +19.4 ps    flop ``pre_q[65]`` to ``in_ready`` (output, 814 ps)
qm_list_wr        -           -           +146.1 ps   ``ax_cfg_inst[1]`` (input, 563 ps) to ``list_wm[0]`` (output, 911 ps)
qm_list_bank      -           -           +27.4 ps    ``vb_hit`` (input, 1,150 ps) to ``vb_take`` (output, 657 ps)
qm_list_victim    -           -           +94.4 ps    flop ``valid_q[18]`` to ``room`` (output, 1,410 ps)
qm_list_alloc     -           -           +151.7 ps   ``req[0]`` (input, 706 ps) to flop ``used_count[31]``
qm_list_wb        -           -           +152.0 ps   ``vb_rd_blocked[2]`` (input, 935 ps) to ``vb_issue[2]`` (output, 700 ps)
qm_axi_regs       +292.5 ps   +1.0 ps     +54.0 ps    ``rs_ml_ar_ready_cut`` (input, 1,226 ps) to ``rs_ml_ar_ready`` (output, 563 ps)
qm_axi_regs_rd    +39.0 ps    -98.0 ps    +52.9 ps    ``flush`` (input, 1,194 ps) to flop ``gen_class[2].u_rbuf.ram_cnt_q[4]``
qm_axi_regs_wr    +489.9 ps   +48.4 ps    +124.4 ps   ``m_axi_bvalid`` (input, 563 ps) to ``idle`` (output, 946 ps)
qm_order          -           -           +40.3 ps    ``new_tag[6]`` (input, 1,237 ps) to ``or_zs_tag[6]`` (output, 563 ps)
qm_order_alloc    -           -           +361.1 ps   ``rt_free`` (input, 1,453 ps) to flop ``fdel_valid_q[0]``
qm_order_chain    -           -           +138.3 ps   ``pick_load`` (input, 1,563 ps) to flop ``pick_rd_q[6]``
qm_order_retire   -           -           +147.8 ps   ``abort_any`` (input, 795 ps) to ``sel_quad`` (output, 643 ps)
qm_blend          +308.6 ps   +146.4 ps   +287.2 ps   ``ax_cfg_clear_color[50]`` (input, 563 ps) to ``gen_lane[8].dst16_s2[50]`` (output, 892 ps)
qm_blend_f16      +703.0 ps   +18.6 ps    +289.7 ps   ``dst_s2[50]`` (input, 1,022 ps) to flop ``d32_s3[3][21]``
qm_blend_u8       +636.3 ps   +68.6 ps    +504.6 ps   ``src_s1[45]`` (input, 726 ps) to flop ``s_s2[2][27]``
qm_setup          +328.1 ps   +48.6 ps    +231.6 ps   flop ``dz1_s7[6]`` to ``dz1_s7[6]`` (output, 1,539 ps)
qm_setup_div_hi   +564.2 ps   +129.6 ps   +515.1 ps   ``x_ws_in[47]`` (input, 626 ps) to flop ``gen_srt[0].u_srt.x_wc_out[48]``
qm_setup_div_lo   +542.8 ps   +191.5 ps   +407.4 ps   ``m_in[48]`` (input, 704 ps) to flop ``gen_srt[0].u_srt.x_ws_out[43]``
qm_setup_edge_mac -130.9 ps   +257.7 ps   +63.5 ps    ``dyo1[4]`` (input, 373 ps) to flop ``u_e1_mac.u_sum.gen_in_reg.term_q[0][238]``
qm_zs             -           -           +132.9 ps   ``push_valid`` (input, 973 ps) to ``early_rd`` (output, 563 ps)
qm_zs_bank        -           -           +249.0 ps   macro ``rdata_out`` to ``rd_data[1842]`` (output, 1,409 ps)
qm_zs_pend        -           -           +339.0 ps   flop to ``pend_busy[3]`` (output, 1,432 ps)
qm_zs_early       -           -           +91.2 ps    ``pend_busy[0]`` (input, 448 ps) to ``s2_tested[4]`` (output, 1,177 ps)
qm_zs_quad        -           -           +51.0 ps    ``s2_tested[3]`` (input, 959 ps) to ``s2_pass[3]`` (output, 671 ps)
qm_zs_pick        -           -           +189.0 ps   ``rd_data[236]`` (input, 540 ps) to ``old_data[44]`` (output, 985 ps)
qm_zs_late        -           -           +173.7 ps   ``l2_old[252]`` (input, 1,008 ps) to a flop
qm_zs_out         -           -           +471.9 ps   flop to ``queue_count[0]`` (output, 1,243 ps)
qm_zs_hiz         -           -           +370.2 ps   ``sum_exact`` (input, 1,217 ps) to a flop
qm_zs_range       -           -           +417.3 ps   ``poison_qpos[6]`` (input, 552 ps) to ``sum_exact`` (output, 659 ps)
qm_zs_pend_ctx    -           -           +44.2 ps    ``dec_qpos[1]`` (input, 752 ps) to ``dec_at_zero`` (output, 563 ps)
qm_raster         -           -           +28.0 ps    flop ``u_walk.left_q[14]`` to ``job_ready`` (output, 1,051 ps)
qm_raster_hiz     -           -           +160.6 ps   ``cnt_valid`` (input) to flop ``hmin_flat[1163]``
qm_raster_stamp   -           -           +187.8 ps   ``ax_abort`` (input) to ``cnt_valid`` (output)
qm_raster_edge    -           -           +141.2 ps   flop ``u_term.col_q[0][285]`` to flop ``outside_s5[43]``
qm_raster_sample  -           -           +146.7 ps   ``depth_row_s5[344]`` (input) to flop ``t_s6[0][1535]``
qm_raster_depth   -           -           +284.8 ps   ``y_in[21]`` (input) to flop ``y3_s1[43]``
qm_resolve        -           -           +173.7 ps   ``rs_ts_stores_idle_cut`` (input) to ``rs_idle`` (output)
qm_resolve_store  -           -           +64.4 ps    ``copy_rd_addr[7]`` (input, 1,208 ps) to ``rs_bl_rd_addr[7]`` (output)
qm_resolve_copy   -           -           +3.8 ps     ``hand_zs`` (input, 853 ps) to ``hand_ready`` (output, 947 ps)
qm_resolve_filter_row -       -           +489.0 ps   ``word_s1[1]`` (input) to flop ``sum8_s2[0][8]``
qm_bin_walk       +461.0 ps   +114.9 ps   +231.9 ps   flop ``fifo_count_q[0]`` to ``scan_adv`` (output, 1,447 ps)
qm_bin_walk_scan  +503.1 ps   +137.1 ps   +226.1 ps   ``en`` (input, 429 ps) to ``tri_take`` (output, 975 ps)
================= =========== =========== =========== ===========================================================================================

Synthesis maps a block against the clock period without its port delays,
so a late cut input can end up deep in the logic. The fresh-return choice
of qm_order therefore starts at flops that are loaded a cycle early, and
each block applies a choice made in another block to its own data (qm_order
Dispatch and Ordered Retire, section 1).

The split shares only the slack that the unit netlist shows, so it does not
cover the following.

* The unit netlist has no wires, and there a cut port is neither driven by
  a BUFx2 nor loaded by 2 fF. A block synthesized alone can need more than
  its own delay in the unit, and layout adds wires and buffers, which the
  share S / n must cover. A path with little slack in the unit leaves
  little to every block on it.
* A module laid out once for several instances takes the larger delay of
  each port over its instances. The input and the output of one path
  through it can then come from different instances, and its window falls
  below its share by the spread of their arrivals.
* Each port takes the worst path through it. A path that is the worst
  through neither of its ports in a block is timed between delays set by
  other paths, so the block can get less than its share of it.
* Where synthesis flattened a block into the unit netlist, its mapped logic
  carries no instance name and counts to the enclosing block, and its ports
  have no pins. ``syn/synth_keep.tcl`` therefore keeps the block modules
  of ``qm_raster`` and ``qm_setup`` in their unit netlists.
* A port that a net only passes through has no delay in the unit netlist,
  so its window is the share S / n alone.
* Rise and fall are merged into the latest arrival and the worst slack of
  each pin.

Every block meets its table after synthesis alone. The record issue of
``qm_list_wr`` once ran on one combinational path from the head slot of a
bank through ``qm_list_wb`` to the tile compare of ``qm_list_victim`` and
back to the issue, across a block boundary seven times. The victim buffer
now registers its blocked flag and the tile and record of the head slot
(qm_list_wr Unit Description, section 3.6), so no block boundary lies
inside that compare, and the issue of each bank is formed from that bank's
own flag.

The rows of ``qm_setup`` and ``qm_axi_regs`` above are under tables
generated again from unit netlists with ``u_edge_mac`` kept (a1c2c87) and
with the room check of ``qm_axi_regs_rd`` taken from the registered
allocation count (9204dfb). Before that change ``req_ready[1]`` of
``qm_axi_regs_rd`` came off the end of a three-deep buffer tree of the
address select when the block was synthesized alone, 128 ps later than in
the unit netlist, because synthesis does not see the port delays. Each
class now checks its buffer room for all four burst lengths from the
registered count, the request length selects one of four flags, and the
grant is one-hot. ``qm_axi_regs_rd`` keeps +52.9 ps on a path into its
return-buffer count that did not change.

2.3 Reset
---------

``rst_n`` is a false path only where every cell it drives belongs to an
instance of ``qm_rst_sync`` (the instance name contains ``rst_sync``), which
asserts asynchronously and releases two clocks after ``rst_n`` rises. This
holds for ``qm_top``. A unit or block receives its ``rst_n`` from that
synchronizer, so there ``rst_n`` keeps its port delays and its recovery and
removal checks.

Recovery and removal are not checked after synthesis, because before
placement the reset is one unbuffered net to every flop (an unplaced
``qm_list_wr`` gives -3.4 to -4.5 ns of recovery slack). The layout report
checks both at WC and BC (the ``asynchronous`` path group of OpenSTA), and a
block with an ``rst_n`` port fails when the check finds no path.

3 Unit Synthesis Results
========================

The table below gives ``make synth UNIT=<unit>`` for every unit on the
sources of bdfde2f. The RTL column is the last commit of the unit's sources
(its own folder, ``rtl/common``, ``rtl/include`` and ``rtl/qm.f``). The
figures include the macros, and the slack is the worst setup slack at WC on
the unplaced netlist, which is pessimistic on nets of large fanout. Each unit
ran with ``NUM_CORES=1``, one to three units at a time, on eight processors
beside one or two layout flows. Run time is wall time and peak is the
largest resident size of one process, both from ``/usr/bin/time``.

============= ======= ========= ======= ====== =========== =========== ========== =======
Unit          RTL     Cells     Flops   Macros Area (um2)  WC setup    Run time   Peak
============= ======= ========= ======= ====== =========== =========== ========== =======
qm_prim_in    e6f9945 39,737    8,078   3      6,858.3     +311.4 ps   2 min 4 s  0.43 GB
qm_prim_wr    f0235f4 32,565    4,989   0      4,529.2     +555.7 ps   1 min 36 s 0.40 GB
qm_setup      e6f9945 204,640   24,529  10     30,343.6    +391.6 ps   16 min     0.98 GB
qm_bin_walk   e6f9945 74,867    14,779  0      11,434.1    +496.6 ps   3 min 31 s 0.55 GB
qm_list_wr    a60fecf 397,789   56,303  92     72,418.6    +220.2 ps   17 min     1.72 GB
qm_raster     ad9adf7 243,818   28,396  4      34,118.4    +286.4 ps   18 min     1.36 GB
qm_tile_sched ed97d98 143,803   20,172  101    42,841.3    +194.6 ps   8 min 15 s 0.84 GB
qm_order      4ad049c 85,204    12,137  22     17,002.9    +262.7 ps   10 min     0.61 GB
qm_axi_regs   9204dfb 72,596    13,991  27     16,974.2    +173.7 ps   2 min 2 s  0.57 GB
qm_zs         5de8446 226,869   44,624  176    75,599.1    +475.1 ps   13 min     1.28 GB
qm_resolve    698f041 161,288   26,301  0      22,577.2    +140.0 ps   8 min 7 s  0.87 GB
qm_blend      e6f9945 906,202   81,282  68     129,052.9   +321.7 ps   39 min     3.85 GB
============= ======= ========= ======= ====== =========== =========== ========== =======

Every unit meets 533 MHz at WC. The worst path of each unit is listed below.
Eight of them start at a unit input with its 563 ps of input delay, and four
of those run from an input straight to an output, within 750 ps.

============= ==============================================================================
Unit          Worst path
============= ==============================================================================
qm_prim_in    ``lw_pi_room`` input to the in-flight count ``occ_q``
qm_prim_wr    ``ax_cfg_inst`` input to the configured room ``cfg_room_q``
qm_setup      write pointer ``delay_wr_q`` (fanout 16) to the read address of the
              ``u_header_delay`` macro
qm_bin_walk   ``su_bw_data`` input to the edge term ``a_neg_s1``
qm_list_wr    line tail macro of bank 0 through the bank's append decision to the
              allocator's free count ``u_alloc/free_cap_q``
qm_raster     ``zs_ra_hiz_min`` input to the HiZ range store ``u_hiz/hmin_flat``
qm_tile_sched pending-buffer head of the primitive cache (an inverter of fanout 25) to
              its unpin flag ``u_primcache/unpin_q``
qm_order      pick tag of ``u_retire`` to the chain read address ``u_chain/pick_rd_q``
qm_axi_regs   ``ts_mf_ar_len`` input to the ``rs_ml_ar_ready`` output
qm_zs         ``or_rt_data`` input to the ``ra_zs_ready`` output
qm_resolve    ``ax_cfg_zs_addr`` input to the ``rs_ml_ar_addr`` output
qm_blend      ``or_rt_data`` input to the ``bl_rt_ready`` output
============= ==============================================================================

The worst path of ``qm_list_wr`` crosses from a bank into the allocator, so
each of ``qm_list_bank`` and ``qm_list_alloc`` has about half its slack
for layout.

4 qm_top Timing
===============

``make sta-top`` links ``qm_top`` in OpenSTA at WC from the twelve unit
netlists and the glue netlist of ``make synth-top-glue``. Each unit forms a
path group of the paths inside it, the logic outside the units forms
``glue``, the port paths form ``inputs`` and ``outputs``, and the paths
that cross a unit boundary form ``cross``. The table below gives ``make
synth`` on the sources of bdfde2f, which found every unit netlist of
section 3 up to date, mapped the glue and ran ``make sta-top``. A unit's
slack can differ from section 3 because its ports see the other units.

================= ============ ========= ======= ====== ==========================================================
Path group        WC setup     Cells     Flops   Macros Worst path
================= ============ ========= ======= ====== ==========================================================
cross             +106.0 ps    \-        \-      \-     abort flag of ``qm_axi_regs`` to the burst count of the
                                                        ``qm_tile_sched`` tile order scan
``qm_tile_sched`` +194.6 ps    143,803   20,172  101    primitive cache unpin
``qm_list_wr``    +220.2 ps    397,789   56,303  92     tail RAM of one bank to the allocator's free count
``qm_order``      +226.9 ps    85,204    12,137  22     quad flag of the retire stage to the chain head vector
inputs            +305.3 ps    \-        \-      \-     ``paddr`` to ``prdata``
outputs           +305.3 ps    \-        \-      \-     ``paddr`` to ``prdata``
``qm_axi_regs``   +315.2 ps    72,596    13,991  27     ``ax_abort`` to the allocation count of the read arbiter
``qm_prim_in``    +369.3 ps    39,737    8,078   3      need RAM to a triangle's list need
``qm_setup``      +391.6 ps    204,640   24,529  10     header delay pointer to its macro read address
``qm_blend``      +459.0 ps    906,202   81,282  68     state table to an RGBA16F lane
``qm_raster``     +472.5 ps    243,818   28,396  4      walk to the HiZ range
``qm_resolve``    +496.7 ps    161,288   26,301  0      filter sum to the special-value flags
``qm_zs``         +747.3 ps    226,869   44,624  176    slot bank to the late test
``qm_prim_wr``    +969.5 ps    32,565    4,989   0      next block index
``qm_bin_walk``   +1,076.0 ps  74,867    14,779  0      pre-walk valid to an edge sum
glue              +1,746.8 ps  88        5       0      late-test live flags
================= ============ ========= ======= ====== ==========================================================

The whole block has 2,589,466 cells, 335,586 flops and 503 macros, and
meets the clock at +106.0 ps with a total negative slack of zero. The
thinnest path crosses from the registered abort of ``qm_axi_regs``, which
fans out to every unit, to the burst count of the tile order scan in
``qm_tile_sched``. The thinnest path inside a unit is the worst path of
``qm_tile_sched`` alone (section 3).

``make sta-top`` took 6 min 36 s and a peak of 9.72 GB, beside five block
syntheses and two simulations. ``syn/top_sta.tcl`` turns off recovery and
removal for the unbuffered reset (section 2.3), so ``rst_n`` of ``qm_top``
has no timing figure before layout.

5 Gate-Level Simulation
=======================

5.1 Reset check
---------------

``make gls`` simulates the netlist of a unit in Icarus Verilog with the
platform's ``*RVT*.v`` and ``empty.v`` cell models and the macro models,
from unknown flops and memories. Every input other than ``clk`` and
``rst_n`` is held at zero, ``rst_n`` is held low for eight clocks, and every
control output is then sampled for 32 clocks and must carry no unknown bit.
A control output is any one-bit output other than a last flag, and any
output whose name holds a handshake, interrupt or status word (``valid``,
``tready``, ``irq``, ``idle``, ``busy``, ``req``, ``stop``, ``err`` and the
like). A one-bit field of a beat is checked only while its valid is high.
``syn/gls_tb.py`` names one such output, ``zs_ra_hiz_narrow`` of ``qm_zs``,
which has no reset and is read only with ``zs_ra_hiz_valid``.

The table below gives ``make gls UNIT=<unit>`` on the unit netlists of
2635225, one unit at a time, with the wall time of each at a load average of 10 to
15 on eight processors. Most of the memory of the ``qm_blend`` check is the
Icarus compiler, so that check needs about 10 GB free.

============= ======= ======== ======= ==========
Unit          Outputs Result   RTL     Run time
============= ======= ======== ======= ==========
qm_prim_in    11      pass     f0235f4 12 s
qm_prim_wr    10      pass     f0235f4 11 s
qm_setup      5       pass     698f041 1 min 6 s
qm_bin_walk   3       pass     698f041 24 s
qm_list_wr    13      pass     f0235f4 2 min 9 s
qm_raster     3       pass     698f041 1 min 16 s
qm_tile_sched 13      pass     5e4dce4 48 s
qm_order      8       pass     ede9061 25 s
qm_axi_regs   31      pass     2997f10 23 s
qm_zs         9       pass     698f041 1 min 44 s
qm_resolve    22      pass     698f041 44 s
qm_blend      8       pass     25e3584 4 min 13 s
============= ======= ======== ======= ==========

5.2 Top-level test on the netlist
---------------------------------

``make gls-top`` runs the ``reverse_return`` scene on seed 1 (one instance,
two triangles on a 32x32 RGBA8 target, through to the color and sample
stores) on ``qm_top`` built from the glue netlist and the twelve unit
netlists, and passes only on the test's own ``PASS`` line. The netlist
replaces the RTL in the Verilator harness of the top-level tests, without
the bound checkers, which refer to RTL signals. The buses that the harness
probes (``or_rt_data``, ``rs_or_bind_ctx`` and ``bl_obs_write_tag``), which
Yosys splits into one wire per bit, are put together again under their RTL
names (``syn/gls_top_glue.py``). ``GLS_TOP_RTL`` names units to take from
their RTL instead.

A flat build was estimated at about 17 GB, so each unit netlist is cut into
Verilator libraries (``--lib-create``), one per unit and one per module
below it of at least ``GLS_TOP_BLOCK_CELLS`` cells (5,000). Each is built
against the wrappers of those below it, ``GLS_TOP_JOBS`` (2) at a time
under ``GLS_TOP_MEMORY_GB`` (6 GB) of virtual memory, and only when its
files change. Every cell is written out in place from the function section
of its platform model (``syn/gls_cells.py``), because the models' flop
tables with a notifier input give every flop a trigger of its own in
Verilator. The simulation has two states, so it checks function and not
unknowns. ``make gls-cells`` runs first and compares the 202 written-out
cells with the platform models in Icarus, over every input of a
combinational cell and 400 random steps of a sequential one. They can differ
only on the release of a flop with both set and reset asserted, and every
such flop here has one of the two tied high.

The table below gives ``make gls-top`` on the whole netlist of the unit
netlists of 2635225, with no unit in RTL, run from an empty build folder, so that it built every
library itself (``/usr/bin/time``, peak of the largest single process). The
machine was shared with two layout flows and other builds at a load average
of 10 to 17 on eight processors.

=========================== ===================================================
Figure                      Value
=========================== ===================================================
result                      pass, 4,810 clocks, 640 store beats
unit netlists               2,584,358 cells in 102 libraries
library steps               102 libraries, 1 h 35 min of wall time
largest step                1.44 GB
top build                   54 s, 0.59 GB
simulation                  3 min 44 s, 193 MB
whole target                1 h 41 min
=========================== ===================================================

6 Layout Flow
=============

6.1 Blocks
----------

Layout is the stock flow from synthesis to final report with the platform's
defaults, run on one block at a time with two cores (``NUM_CORES``) and a
placement density of 0.60. A block is named in ``syn/pnr_blocks.txt`` with
its top module, a memory estimate, the parameters that its instance receives
in the unit, and the cells of that module that are left out. It takes the
common files and the list of the unit whose folder holds its module. A name
without a line is laid out as a whole module, and a module instantiated
several times is laid out once.

The cells left out (a Yosys selection such as ``c:u_depth`` or
``t:qm_blend_f16*``) are cut by ``syn/pnr_cut.tcl`` after elaboration. Every
net that a cut cell drives becomes an input port of the block and every net
that it reads becomes an output port. An output of the block that a cut cell
drives gets an input of its own (``<name>_cut``), buffered to the output,
because as an inout it would stop global routing. A net that runs from one
cut cell to another, touches no other cell of the block under its own name
or an alias and is no output of the block, gets no port. It is routed
between the two blocks at the level above and timed by their budgets, and
as ports it would only set the die by its pins (it took 6,059 of the 9,643
port bits of ``qm_list_wr``).

A block with ``QM_PNR_CUT_PORTS=drop`` in its flow-settings column also
leaves out every port of its top module that only cut cells touch, and the
port budgets give such a port no row. That net runs between the cut blocks
and the level above without passing through the block. The setting is given
to ``qm_zs`` and ``qm_zs_pend``, where it takes the bank read data from the
unit-logic block, and to ``qm_raster``, ``qm_raster_stamp``, ``qm_resolve``
and ``qm_resolve_store``. Without it every port of the module stays, so the netlist
and rows of every other block are unchanged.

Hold is repaired to 15 ps above zero (``HOLD_SLACK_MARGIN``), because
routing and the final extraction move hold by a few picoseconds after a
repair to zero. The repair after clock-tree synthesis inserts at most 20
percent of the block's cells as buffers. The 24 register-file macros of
``qm_zs_out`` take their write data straight from flops against the 50 ps
hold time of the macro library, and its repair stopped at that limit with
1,557 hold endpoints and 3,214 buffers. ``qm_zs_out`` and ``qm_list_bank``
therefore skip the repair of the flow's clock-tree step
(``SKIP_CTS_REPAIR_TIMING``) and run the same repair from
``syn/pnr_cts_repair.tcl`` (``POST_CTS_TCL``) with a limit of 50 percent.
``qm_zs_out`` then met hold at 15 ps with 5,183 buffers.

6.2 Die and pins
----------------

After synthesis ``syn/pnr_die.sh`` sizes a square core for the larger of two
needs, the cells and a die edge that holds every port bit. The standard
cells are counted at 40 percent utilization, and each RAM macro with a 4 um
halo on every side at 70 percent. The core margin is 2 um and the smallest
core side 20 um. The flow places the macros itself with that halo. A
register-file macro has its 210 pins on one M4 edge and blocks M1 to M4, and
with 2 um halos the channel between two macros overflowed on M5 and M7.

A macro placed one halo from the core edge leaves a 2 um row beside it,
which can lie under no VDD strap of the 5.4 um M5 pitch, and the end cells
of such rows failed the power-grid check of the final report in
``qm_tile_sched``. ``syn/pnr_tapcell.tcl`` therefore builds no row narrower
than 6 um. It is named in the flow-settings column of ``syn/pnr_blocks.txt``
for every block except the eight that passed with the platform's tap cell
script, which keep their lines and keys.

Pins are placed on two layers per edge (M4 and M6 left and right, M5 and M7
top and bottom) at least three tracks apart, a slot every 0.084 um of edge,
and the die script allows 0.1 um per pin, so about a sixth of the slots stay
free. A block with wide buses then gets a die sized for its cells, not a
sparse one whose long clock wires cost hundreds of picoseconds of skew. For
example, ``qm_resolve`` has 3,740 port bits against 13,309 cells and gets
a 94 um die, where its cells alone would need about 72 um.

6.3 Report and record
---------------------

``make pnr BLOCK=<block>`` runs synthesis, the die script and the flow in
``build/pnr``, then ``syn/pnr_report.tcl`` prints one ``QM_PNR`` line with
the cells and macros (without fillers, tap cells and decaps), the cell area,
the utilization, the unrouted nets, the router's final DRC count, the worst
setup, hold, recovery and removal slack at WC and BC, and the run time and
peak memory. The line is kept in ``qm_pnr.txt`` with the last commit of the
block's sources and headers (``qm_pnr.commit``). A block passes only with no
unrouted net, no DRC violation and every slack positive, and fails when a
report, a log or one of its figures is missing.

A passing run stores a hash (``qm_pnr.hash``) of the block's RTL files and
included headers, ``syn/config.mk``, ``syn/flist.mk``,
``syn/constraint.sdc``, ``syn/pnr_cut.tcl``, ``syn/pnr_die.sh`` and the
block's line without its memory estimate, and the queue skips a block that
passed on the same hash. The build folder does not outlive a machine, so a
passed block is also recorded in ``syn/pnr_passed.txt`` under a key of its
synthesized netlist without comments and attributes, the configuration, the
constraints, the die script, its die and its line. A block whose key stands
there keeps the recorded result after synthesis and is not laid out again.
The flow prints the line to add when a block passes.

6.4 Queue and memory
--------------------

``make pnr`` takes the blocks in the order of ``syn/pnr_blocks.txt``,
highest risk first, or those of ``PNR_BLOCKS``. It runs up to ``PNR_JOBS``
(2) flows, and a block starts only while its estimate fits beside the
running flows within ``PNR_MEMORY_GB`` (14 GB). A block above that budget
starts only when no flow runs, takes ``PNR_ALONE_CORES`` (4) and holds the
queue until it ends. A failing block does not stop the queue, which fails at
its end unless every block passed. Each block logs to
``build/pnr/queue/<block>.log``, and ``make pnr-table`` prints the table of
section 8 from ``build/pnr`` or ``PNR_RESULTS``.

The estimate is about 0.3 GB per thousand cells, the peak of detailed
routing on two cores, and the passed blocks peaked at 0.32 to 0.35 GB per
thousand cells. Where a block measured more, its estimate is taken from its
peak. The register-file blocks in a small die (``qm_axi_regs_rd``,
``qm_order_retire``) reached 11.3 to 11.75 GB and are estimated at 12 GB.

A die sized for its port bits (section 6.2) takes far more memory than its
cells would. The blocks below have fewer than 20,000 cells each and
reached 15.61 to 24.4 GB in detailed routing. Three of those runs were
ended by the out-of-memory killer while another flow ran, and
``qm_axi_regs`` ran alone on four cores. The die is the side that
``syn/pnr_die.sh`` gives for the port bits.

=============== ======= ========= ======= =============== ========
Block           Cells   Port bits Die     Peak            Estimate
=============== ======= ========= ======= =============== ========
qm_axi_regs     15,519  6,731     169 um  15.61 GB        16 GB
qm_list_wr      15,041  9,643     242 um  17.2 GB, killed 12 GB
qm_resolve      13,199  7,618     191 um  18.0 GB, killed 7 GB
qm_zs_late      18,345  9,394     235 um  24.4 GB, killed 20 GB
=============== ======= ========= ======= =============== ========

The cut rule of section 6.1 took 6,059 port bits from ``qm_list_wr``, the
nets between its cut cells, and with the 3,579 left it is estimated at
12 GB. The drop setting took ``qm_resolve`` to 3,740 port bits and a 94 um
die, and ``qm_zs_late`` now has 2,779 (section 7). ``qm_axi_regs`` keeps its port bits, nearly all of them ports of the
unit, because its bus ports and those of ``u_rd`` and ``u_wr`` meet there,
so it is laid out alone.

A block whose peak or estimate is above 18 GB, or that the out-of-memory
killer ended, is split into sub-blocks of about 40,000 cells before its next
run. Where the port bits set the die, a split lowers the peak only if each
part has fewer port bits than the whole. Section 7 gives the result.

7 Layout Partition
==================

The flow lays out at most about 60,000 cells in one block within its memory
and time, so the layout is of sub-blocks of that size, each laid out from its
own module with the common configuration and constraints. The table gives
each block with its cells from the per-module report of ``make synth
UNIT=<unit>`` and the name under which it is laid out (the first column of
``syn/pnr_blocks.txt``). Where a row names several instances, the figure is
per instance and the module is laid out once. The figures size the
partition, and not every run they come from is of the RTL of section 3.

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
qm_raster     ``u_stamp`` own logic and output slice                qm_raster_stamp        3,979
qm_raster     each of three edge coverages in ``u_stamp``           qm_raster_edge         22,903
qm_raster     ``u_sample`` with the depth field of the slice        qm_raster_sample       43,392
qm_raster     ``u_depth``                                           qm_raster_depth        26,301
qm_tile_sched unit logic (phase, fetch, queues, merge, contexts)    qm_tile_sched          31,252
qm_tile_sched ``u_order``, the tile order scan with its 16 macros    qm_ts_order            12,415
qm_tile_sched each of two ``qm_ts_lists`` (two binners' decoders)   qm_ts_lists            34,170
qm_tile_sched ``u_primcache``                                       qm_ts_primcache        31,186
qm_axi_regs   unit logic (registers, job control, counters)         qm_axi_regs            13,669
qm_axi_regs   ``u_rd``                                              qm_axi_regs_rd         12,639
qm_axi_regs   ``u_wr``                                              qm_axi_regs_wr         45,996
qm_zs         each of four ``qm_zs_pend_ctx`` in ``u_pend``         qm_zs_pend_ctx         18,205
qm_zs         ``u_early``, the early pipeline control               qm_zs_early            1,329
qm_zs         each of four ``qm_zs_quad``, the early test data      qm_zs_quad             13,886
qm_zs         ``u_range``, ``u_late``, ``u_out`` and ``u_hiz``      one block each         19,487
qm_zs         each of eight ``qm_zs_pick``, the late quad pick      qm_zs_pick             1,001
qm_zs         unit logic with ``u_keep``                            qm_zs                  25,964
qm_zs         each of four ``qm_zs_bank``, the D24S8 slot banks     qm_zs_bank             5,261
qm_zs         ``u_pend`` own logic, the pending merge               qm_zs_pend             38
qm_resolve    each of two ``qm_resolve_filter_row``                 qm_resolve_filter_row  32,340
qm_resolve    ``u_copy``, the two copy engines                      qm_resolve_copy        27,285
qm_resolve    ``u_store`` own logic                                 qm_resolve_store       56,704
qm_resolve    ``u_prep`` with the unit logic                        qm_resolve             13,309
qm_blend      each of sixteen RGBA16F lanes                         qm_blend_f16           41,021
qm_blend      RGBA8 lanes, four at a time                           qm_blend_u8, one lane  53,347
qm_blend      unit logic with the slots and the state table         qm_blend               42,221
qm_top        glue outside the units                                not laid out           53
============= ===================================================== ====================== ========

The largest figure of a multi-instance row is given. The rows of
``qm_raster`` and ``qm_resolve`` are of the synthesis step of ``make pnr
BLOCK=<block>`` on ad9adf7, and so are the rows of ``qm_zs_early``,
``qm_zs_quad`` and ``qm_zs_pick``. ``u_bmp`` of ``qm_list_wr`` stays with its parent. The
wrapper ``qm_resolve_filter`` holds no logic of its own, so it is laid out as
one row (``qm_resolve_filter_row``). ``qm_zs_pend`` holds the registered
abort, the busy and idle flags and the lookup merge, and is a block of its
own beside one context (``qm_zs_pend_ctx`` with ``CTX`` 0). The banks are laid
out once (``qm_zs_bank`` with ``BANK`` 0), because the four differ only in
their bank number. The four blocks of ``qm_zs`` named
together have no common module and would reach about 100,000 cells with
their parent, so each is a block of its own (``qm_zs_range``,
``qm_zs_late``, ``qm_zs_out`` and ``qm_zs_hiz``). The ``qm_blend`` lane rows
are of an earlier run. In ``make synth UNIT=qm_blend`` on 25e3584 an RGBA16F
lane has at most 41,017 cells and an RGBA8 lane at most 13,570.

The split rule of section 6.4 applies to ``qm_raster_stamp`` by its
estimate and to ``qm_zs_late`` and ``qm_resolve`` by their out-of-memory
ends. ``qm_zs_early`` and the four blocks estimated at 17 GB were checked
against it. The table below gives these blocks as they now stand, with
their port bits after the cut and the die of section 6.2.

================ ================= ======= ====== ========= ============ ==== ==========
Block            Module            Cells   Macros Port bits Die          GB   Result
================ ================= ======= ====== ========= ============ ==== ==========
qm_raster_stamp  qm_raster_stamp   3,979   0      1,384     43 um, cells 4    split
qm_raster_edge   qm_raster_edge    22,903  0      216       93 um, cells 10   new
qm_zs_late       qm_zs_late        9,377   0      2,779     70 um, pins  3    split
qm_zs_pick       qm_zs_pick        1,001   0      1,322     34 um, pins  1    new
qm_resolve       qm_resolve        13,309  0      3,740     94 um, pins  7    drop setting
qm_zs_early      qm_zs_early       1,329   0      656       cells        1    split
qm_zs_quad       qm_zs_quad        13,886  0      3,954     99 um, pins  5    new
qm_resolve_store qm_resolve_store  56,704  0      1,464     145 um, cells 17  drop setting
qm_setup         qm_setup          55,073  10     3,009     cells        17   unchanged
qm_setup_div_lo  qm_setup_div      54,324  0      1,144     cells        17   unchanged
qm_raster_hiz    qm_raster_hiz     55,696  0      1,282     cells        17   unchanged
================ ================= ======= ====== ========= ============ ==== ==========

``qm_raster_stamp`` leaves out its three edge coverages (``c:gen_edge*``),
which are laid out once as ``qm_raster_edge``. Each holds the edge term
(``qm_raster_term`` with ``EDGE`` 1) and the sample sums of its edge, and
sends 64 coverage bits to ``u_sample``, which also builds the depth field of
the output slice. With the drop setting the stamp block keeps 1,384 port
bits, where it had 9,789 with the terms and 4,413 with the sums outside
them.

The dies of ``qm_zs_late`` and ``qm_zs_early`` were set by the read data of
the four slot banks, 8,192 bits in each, and no cut of their cells lowered
it, because a port that only cut cells read stays a port of the block. Their
data paths are therefore modules of their own beside the banks in ``qm_zs``
(qm_zs Depth and Stencil, section 1), each laid out once for its instances,
which the ``qm_zs`` block leaves out (``c:gen_quad*`` and ``c:gen_pick*``).
Each ``qm_zs_pick`` picks one 64-bit column of the late quad from the 16
quads of the banks and forwards the late writes ahead, so ``qm_zs_late``
takes the picked 512-bit quad and drops from 9,394 to 2,779 port bits and
from a 235 um to a 70 um die. Each ``qm_zs_quad`` holds the early test of one
quad from its bank pick to the stage 5 write history, with 2,048 bits of bank
data, 512 bits of write data and 384 bits of depth in. ``qm_zs_early`` keeps
the control, with 656 port bits. The largest of these blocks, a quad slice,
has a 99 um die for its 3,954 port bits, where the whole early pipeline had
487 um. The banks are laid out as ``qm_zs_bank``, and with the drop
setting the ``qm_zs`` block keeps 7,661 port bits and a 192 um die.

Of the 7,618 port bits that ``qm_resolve`` had, 3,184 were unit inputs that
only ``u_store`` reads and 696 the 348 unit outputs that ``u_store`` drives,
each with its ``_cut`` input. The drop setting leaves these out, and the
block keeps 3,740. Its die is still set by them, mostly the depth command
data, slot write data and read data of ``u_prep`` (2,048, 1,024 and 256
bits), which are unit ports. Its cells would need about 72 um, so about 870
fewer port bits, and no cut lowers them.

The four blocks of 17 GB have dies set by their cells and estimates within
the rule, so they stay as they are.

8 Layout Results
================

The table below gives the latest result of every block, as ``make
pnr-table`` prints it, with the results laid out before the port budgets of
section 2.2 marked old. Slacks are in picoseconds, the recovery and removal columns
give the worse of WC and BC, the run time is in minutes and the peak memory
in GB, and the RTL column is the last commit of the block's sources. A block
that failed before its report gives the step that failed.

===================== ======= ====== ========= ===== ======== ===== ======== ======== ======== ======== ========= ========= ===== ===== ======= ======
Block                 Cells   Macros Area um2  Util  Unrouted DRC   WC setup WC hold  BC setup BC hold  Recovery  Removal   Min   GB    RTL     Result
===================== ======= ====== ========= ===== ======== ===== ======== ======== ======== ======== ========= ========= ===== ===== ======= ======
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
qm_raster_stamp       -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_raster_edge        -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_raster_depth       26274   0      3783.0    41.3  0        0     171.8    57.6     783.0    32.2     none      none      173.5 8.47  3732108 old
qm_raster             -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_bin_walk           -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_bin_walk_scan      23890   0      3822.7    41.7  0        0     180.8    56.2     333.3    25.6     1253.2    23.7      86.2  7.73  e6f9945 PASS
qm_zs                 -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_zs_early           2023    0      347.2     48.2  0        0     27.0     13.3     104.8    17.3     1258.2    18.8      9.8   1.55  5de8446 PASS
qm_zs_quad            17883   0      3205.2    35.6  0        0     75.8     13.4     166.4    12.1     none      none      188.0 7.72  5de8446 PASS
qm_zs_range           19775   0      2778.4    42.5  0        0     112.5    16.9     152.4    17.0     1244.5    26.6      116.6 6.22  b3adf5e PASS
qm_zs_late            11992   0      1779.5    41.1  0        0     41.2     15.3     281.5    17.0     1245.4    22.2      132.4 4.50  5de8446 PASS
qm_zs_pick            2222    0      211.9     23.8  0        0     105.3    23.9     248.0    22.6     none      none      8.7   1.70  5de8446 PASS
qm_zs_out             17344   24     7446.3    32.3  0        0     262.6    22.7     532.1    5.4      914.2     42.9      62.0  9.37  5de8446 PASS
qm_zs_hiz             5324    4      1736.5    32.8  0        0     151.6    45.6     421.7    13.4     810.0     23.4      85.7  3.50  5de8446 PASS
qm_zs_pend_ctx        17673   0      2466.3    39.6  0        0     127.1    69.9     240.2    41.2     804.1     27.1      125.1 6.13  b3adf5e PASS
qm_zs_bank            -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_zs_pend            94      0      10.2      2.3   0        0     305.9    29.4     382.9    22.7     1291.9    20.0      3.8   1.15  5de8446 PASS
qm_resolve_filter_row -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_resolve_copy       29885   0      4129.6    43.2  0        0     264.3    31.4     552.9    19.2     1045.1    38.7      54.0  9.26  2af3588 old
qm_resolve            -       -      -         -     -        -     -        -        -        -        -         -         -     -     8b9fe38 FAIL oom
qm_prim_in            38681   3      6998.4    39.1  0        0     54.5     31.7     665.2    4.7      866.6     19.6      102.1 13.94 f0235f4 PASS
qm_prim_wr            31207   0      4589.0    40.9  0        0     318.7    33.5     615.0    22.4     974.6     16.8      231.0 11.39 f0235f4 PASS
qm_tile_sched         31792   3      5283.0    39.3  0        0     17.1     18.4     132.9    11.1     728.4     22.4      103.9 10.99 5e4dce4 PASS
qm_ts_order           13596   16     6289.7    32.6  0        0     -80.5    14.9     9.0      -25.8    871.4     39.9      47.4  7.83  5e4dce4 FAIL
qm_ts_lists           36420   32     12168.8   32.4  0        0     3.6      21.6     193.2    17.4     761.1     21.9      216.2 16.01 ed97d98 PASS
qm_ts_primcache       33779   18     9047.6    34.5  0        0     31.1     26.0     375.8    18.9     627.9     42.7      208.8 13.53 ed97d98 PASS
qm_list_wb            -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
qm_list_wr            18410   16     5696.5    32.3  0        0     -2.8     19.6     149.0    10.2     795.3     59.0      71.8  9.67  a60fecf FAIL
qm_blend_u8           13159   0      1586.7    40.3  0        0     322.1    15.4     597.9    16.0     none      none      29.0  3.98  e6f9945 PASS
qm_order_alloc        10974   0      1619.7    39.8  0        0     40.6     17.0     93.1     18.1     1121.7    18.6      133.2 4.12  ede9061 PASS
qm_order_retire       24859   14     7006.6    33.9  0        0     -10.0    57.4     242.2    26.8     757.0     31.1      188.5 10.16 ed97d98 FAIL
qm_order              6588    0      920.6     45.7  0        0     38.7     15.3     132.4    15.7     933.8     21.6      109.8 2.82  ede9061 PASS
qm_axi_regs_rd        17462   27     9150.7    32.1  0        0     12.2     75.0     332.4    37.0     938.7     47.7      233.7 10.78 9204dfb PASS
qm_axi_regs           18340   0      2472.0    9.1   0        0     32.9     22.7     62.0     11.8     739.7     31.6      67.2  15.07 9204dfb PASS
qm_list_bank          -       -      -         -     -        -     -        -        -        -        -         -         -     -     -       not run
===================== ======= ====== ========= ===== ======== ===== ======== ======== ======== ======== ========= ========= ===== ===== ======= ======

``qm_zs_out`` (5de8446) and ``qm_axi_regs`` (9204dfb) pass on their
current sources, and their rows above are of those runs. ``qm_zs_out`` ran
on three cores beside another flow with the clock-tree repair of section
6.1, and its 24 macros leave BC hold at +5.4 ps after routing.
``qm_axi_regs`` ran alone on four cores in its 169 um die and keeps +32.9 ps
of WC setup. The bitmap sets, bank handshake and block grant of
``qm_list_wr`` were changed for timing after runs on earlier sources
(qm_list_wr Unit Description, sections 3.1, 3.4 and 3.5). On the current
sources (a60fecf) ``qm_list_wr`` ran on four cores beside another flow and CI,
was routed clean and missed WC setup by 2.8 ps from the flop
``rsp_valid_q[1]`` to its output of that name. The flop has an asynchronous
reset, so it is the one-drive ``DFFASRHQNx1``, and the output delay of
1,591 ps leaves it 285 ps from the clock for a long wire. ``qm_list_bank``
missed WC setup by 63.0 ps after global routing on ``vb_take``, the path of
section 2.2 from the victim buffer's hit through one gate, and was stopped
in its first detailed-routing pass at 12.5 GB on two cores to leave memory
to CI. That is above its estimate of 10 GB, which is now 13 GB. The other
three blocks of ``qm_list_wr`` were run only partly, toward global routing,
and stopped. ``qm_list_victim`` missed by 6.7 ps after global routing on its
lookup output ``look_seq[28]``, ``qm_list_alloc`` by 12.4 ps after global
routing on its block output ``block[110]``, and ``qm_list_wb`` did not reach
the clock tree.

On the sources of e6f9945 ``qm_blend_u8`` and ``qm_bin_walk_scan`` passed,
and on ed97d98 ``qm_ts_lists`` and ``qm_ts_primcache`` passed at 16.01 and
13.53 GB, above their estimates of 11 and 10 GB, which are now taken from
those peaks. On 5de8446, under the new ``qm_zs`` table, ``qm_zs_pick``,
``qm_zs_early`` and ``qm_zs_pend`` passed in 4 to 10 minutes each. The
seven rows above are of these runs. Under the shared-slack budgets of section 2.2, ``qm_tile_sched`` (31,782
cells, WC setup +26.3 ps, BC hold +6.2 ps, 10.91 GB, 124 min),
``qm_ts_order`` (14,433 cells, +227.5 ps, +28.0 ps, 7.85 GB, 80 min, its
second counted attempt), ``qm_order`` (6,588 cells, +4.6 ps, +16.0 ps,
2.93 GB) and ``qm_order_alloc`` (10,999 cells, +110.5 ps, +18.5 ps,
4.46 GB) passed on ed97d98, two flows at a time. Where the table above gives
an older run of these blocks, these results replace it, and they are
recorded in ``syn/pnr_passed.txt``. The ``qm_order`` table of 4ad049c moves
the keys of ``qm_order`` and ``qm_order_alloc``, whose netlists are
unchanged, so both are laid out again. The paragraphs below describe the
runs under the ratio split.

Nine blocks have passed under the ratio split of section 2.2 and are
recorded under their netlist keys in ``syn/pnr_passed.txt``: ``qm_prim_in``,
``qm_prim_wr``, ``qm_tile_sched``, ``qm_order``, ``qm_order_alloc`` and
``qm_blend_u8`` on their current RTL, and ``qm_zs_hiz``, ``qm_zs_range`` and
``qm_zs_pend_ctx``, whose netlists and budgets have not changed since. The
shared-slack tables change the rows, and so the keys, of ``qm_tile_sched``,
``qm_order``, ``qm_order_alloc`` and ``qm_blend_u8``, which are laid out
again. The
run times of ``qm_order`` and ``qm_order_alloc`` include 80 minutes for which
the flows were stopped while ``make ci`` was timed. A row
marked old passed with 563 ps on its cut ports, before the budgets, and that
block is laid out again, as is a block whose sources changed after its run.
The catch-up reserve changed ``qm_prim_in``, ``qm_prim_wr``, ``qm_list_wr``,
``qm_list_alloc`` and ``qm_list_bank``, the sideband reads changed
``qm_tile_sched`` and ``qm_axi_regs``, and the RAM wrapper gave new net names
to every block with a register-file macro. Of these, ``qm_prim_in``,
``qm_prim_wr``, ``qm_tile_sched``, ``qm_zs_hiz``, ``qm_zs_out`` and
``qm_axi_regs`` have passed on their current sources, ``qm_ts_order`` failed
once (below), and the blocks of ``qm_list_wr`` have not been laid out on
theirs. The tile-end order of qm_order changed the budget table of that
unit, and ``qm_order`` and ``qm_order_alloc`` passed again under it. ``qm_blend_u8`` has no reset, so it has no recovery or removal
figure. A block that fails twice is listed among the known issues with the
figure it missed. The failures are as follows.

* ``qm_resolve`` passed global routing on 8b9fe38 and was ended by the
  out-of-memory killer in detailed routing at 18.0 GB, two flows at a
  time, its second failure. Its die is set by port bits that no cut of its
  cells lowers (section 7), and it is listed among the known issues.
  ``qm_zs_late`` ended the same way at 24.4 GB in the partition before the
  qm_zs banks were split off, and it passed in its new partition on
  5de8446 (11,992 cells, WC setup +41.2 ps, BC hold +17.0 ps, 4.50 GB).
* ``qm_ts_order`` (13,596 cells, 16 macros) was routed clean on 5e4dce4 in
  its first run and missed WC setup by 80.5 ps and BC hold by 25.8 ps, both
  on cut inputs ``bmp_wr_data`` that go through two buffers to the write
  data of a register-file macro. The setup budget gives those inputs
  1,732 ps of input delay, which leaves 144 ps for the buffers, the clock
  skew to the macro and its 50 ps setup time, so this is again the ratio
  split of section 2.2. Its first attempt was stopped in detailed routing to
  leave memory to ``qm_axi_regs`` and is not counted.
* ``qm_order_retire`` has failed twice and is listed among the known
  issues. It was ended by the out-of-memory killer at 11.3 GB in its first
  detailed-routing pass while other work ran, and on ed97d98, under the
  shared-slack table, it was routed clean at 10.16 GB (24,859 cells,
  14 macros, 189 min) and missed WC setup by 10.0 ps. The worst path runs
  combinationally from the cut input ``head_vec[235]`` (452 ps of input
  delay) through five gates of the ready-context merge to the cut output
  ``ctx_ready[1]`` (640 ps of output delay). The block now registers that
  merge (4ad049c) and has +147.8 ps after synthesis alone (section 2.2).

The full queue takes well over a day of flow time.
