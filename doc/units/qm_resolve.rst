============================
qm_resolve Unit Description
============================

1 Function
==========

qm_resolve moves every tile into and out of on-chip memory. For each tile
command it prepares the depth context (fast clear or D24S8 load), then binds
a color slot in tile order and prepares it (fast clear or color sample load).
After qm_blend reports the tile done, it resolves the slot with the box
filter of the Interface Specification, section 10.8, and stores linear rows,
and stores color samples and D24S8 when asked. The unit contains a
preparation engine (``qm_resolve_prep``), a resolve engine that also owns the
store port (``qm_resolve_store``), a sample engine and a D24S8 engine for the
copies (``qm_resolve_copy``) and the filter (``qm_resolve_filter``), which
holds one ``qm_resolve_filter_row`` for each pixel row of a quad row. The
copy engines work behind the resolve engine, so the next tile is resolved
while the previous tile's copies drain.

The unit is built from the modules below.

========================== ================================================
Module                     Function
========================== ================================================
``qm_resolve``             tile preparation, resolve and stores
``qm_resolve_copy``        color sample and D24S8 stores behind the resolve
``qm_resolve_filter``      four-sample box filter for one slot word
``qm_resolve_filter_row``  box filter for one row of two pixels
``qm_resolve_prep``        depth and color preparation, tile loads
``qm_resolve_store``       tile resolve, sample and D24S8 stores
========================== ================================================

2 Ports
=======

The ports are listed below. Memory ports follow the Design Description,
section 2.3, and the slot access port is described in qm_blend Unit
Description, section 6.

========================== ===== ====== ===================================================
Port                       Dir   Width  Description
========================== ===== ====== ===================================================
``clk``, ``rst_n``         in    1      clock, asynchronous reset
``ax_abort``               in    1      drop work, complete issued transactions
``ax_cfg_*``               in    --     width, height, format, flags, clear depth and
                                        stencil, color address and pitch, sample and
                                        D24S8 addresses
``ts_rs_valid``            in    1      tile command valid
``ts_rs_ready``            out   1      tile command ready
``ts_rs_data``             in    26     tile command (``QM_TC_*``)
``rs_ts_ctx_ready``        out   1      pulse when a depth context is prepared
``rs_ts_ctx_ready_ctx``    out   2      its context
``rs_ts_ctx_free``         out   1      pulse when a depth context is no longer needed
``rs_ts_ctx_free_ctx``     out   2      its context
``rs_ts_stores_idle``      out   1      every tile store issued has its B response
``rs_or_bind_valid``       out   1      pulse when a color slot is bound
``rs_or_bind_ctx``         out   2      context of the tile
``rs_or_bind_cslot``       out   1      slot bound to it
``rs_ra_hiz_valid``        out   1      pulse that sets the HiZ range of every block of a context
``rs_ra_hiz_ctx``          out   2      context
``rs_ra_hiz_min``          out   24     range minimum
``rs_ra_hiz_max``          out   24     range maximum
``rs_zs_cmd_*``            out   --     D24S8 command (valid, ready, op, ctx, stamp, wdata)
``zs_rs_rdata_*``          in    --     D24S8 read data (valid, ready, 2048-bit data)
``bl_rs_done_*``           in    --     tile done from qm_blend
``rs_bl_*``                both  --     color slot access port with ``bl_rs_rd_data`` (qm_blend Unit Description, section 6)
``rs_ml_*``                both  --     tile-load read port
``rs_ms_*``                both  --     tile-store write port
``rs_idle``                out   1      no work and no transaction outstanding
========================== ===== ====== ===================================================

3 Preparation
=============

3.1 Depth
---------

Commands are taken in tile order. A tile is loaded when ``QM_TF_ZS_LOAD`` is
set or descriptor flag bit 1 is set, and cleared otherwise. A clear sends one
``QM_ZSOP_CLEAR`` command with the clear value in bits 31:0 of the write
data and sets the HiZ range to the clear depth. A load reads the tile's
16 KB at ``zs_addr + 16384 t``, assembles one stamp from eight beats, sends
it with ``QM_ZSOP_WRITE``, and sets the HiZ range to [0, 2^24 - 1]. The
unit then pulses ``rs_ts_ctx_ready`` and queues the tile for its color slot.
Depth preparation never waits for a color slot.

A stamp word holds sample 16 q + 4 p + s at bit 32 (16 q + 4 p + s), where
the stamp index is {sy, sx}, q = 2 (qy mod 2) + (qx mod 2) is the quad in the
stamp and p is the pixel in the quad. The load reads the four 64-byte row
pieces of each stamp as two-beat bursts, so no buffer of a pixel row is
needed.

3.2 Color
---------

Tiles are bound to slots strictly in the order of their commands, each to
the lower free slot. A tile is loaded when ``QM_TF_COLOR_LOAD`` or descriptor
flag bit 0 is set. A clear sets the slot's cleared bits. A load resets them
and writes each returning beat into the slot (one pixel at RGBA16F, two at
RGBA8), reading 128-byte bursts from ``samp_addr`` plus 32 KB or 16 KB per
tile index. The binding is then reported to qm_order.

Depth and color loads share the tile-load port. An engine holds the port
from its first request until its last beat has returned, because read data
returns in request order.

4 Stores
========

4.1 Order of work
-----------------

Tiles are taken in the order qm_blend reports them done, which is the order
in which their tile ends retire in qm_order. A tile end retires as soon as its
context holds a slot and has no quad left, so a tile that waits for a quad is
passed by later tiles that complete on the other slot. The resolve engine
stores the resolved image when descriptor flag bit 2 is set and the tile is
not marked ``QM_TF_PARTIAL``. A tile that also needs color samples
(``QM_TF_STORE_SAMP`` or flag bit 3) or D24S8 (``QM_TF_STORE_SAMP`` or flag
bit 4) is then passed to the sample engine, the D24S8 engine or both, each
through a queue of two tiles, and the resolve engine goes on with the next
tile. The two copy engines work independently. The resolve engine takes a
tile only when every copy still owed belongs to the tile taken before it
(section 4.7). The next tile's first slot read then follows the previous
tile's last resolve read by five cycles when the copy queues have room.

The color slot and the depth context are released at the points listed
below. A slot is bound again, and a context is prepared again, only after its
release, so the clear or load of a later tile never overwrites a buffer that
is still being stored.

=========================== ==================================================
Buffer                      Released
=========================== ==================================================
slot, no sample store       two cycles after the last resolve read, or four
                            cycles after the tile is taken if it is not
                            resolved
slot, sample store          cycle after the last sample read
context, no D24S8 store     when the resolve engine takes the tile
context, D24S8 store        when the 64th stamp has been received
=========================== ==================================================

Both engines can release a context in the same cycle. Releases wait in a
four-bit mask and leave as ``rs_ts_ctx_free`` pulses, one per cycle, lowest
context first.

4.2 Sharing the slot and store ports
------------------------------------

The slot read port goes to the resolve engine first. The sample engine reads
in the cycles the resolve engine leaves free, at most every second cycle,
because each sample read yields two beats.

The store port is granted by bursts, and a burst keeps the port from its
first beat to its last. At a burst boundary the resolve row queues go first.
The sample and D24S8 engines take turns behind them. After a sample burst the
D24S8 engine goes first when it has a burst ready, and after a D24S8 burst
the sample engine does. The resolve goes first because the last resolved
store of a frame sets the frame-end time and because its rows release the
color slot that the next tile waits for. The sample engine places every beat
with its address in an eight-entry sample queue and offers a burst only when
all of its beats are queued, so a sample burst never holds the port while it
waits for a slot read. A sample read is made only when the queue has room for
both of its beats. The D24S8 engine offers its bursts from the stamp buffer,
which always holds both beats of a burst.

4.3 Resolve
-----------

The resolve reads one slot word per clock in raster order of quads. At RGBA8
a word is a horizontal pair of quads and a tile takes 128 reads. At RGBA16F a
word is one quad and a tile takes 256 reads. Each read yields 16 bytes for
each of the two pixel rows of the quad row, and two reads form one 32-byte
beat per row. The filter adds six clock stages after the read.

Beats of the even and odd row enter two row queues of twelve entries. The
merge takes whole bursts from them alternately, so a row burst is always
complete before the other row's burst starts. A quad-row pair is read only
when both queues have room for its beats, counting beats still in the
filter.

4.4 Clipping
------------

With vw = min(32, width - 32 tx) visible pixels in the row, a row keeps
ceil(vw x bpp / 32) beats, and the last of them has its strobes cleared above
byte vw x bpp. Bursts hold at most four beats and start at 128-byte
boundaries. Rows at or beyond ``height`` are read but not stored, so no byte
outside the target is written.

4.5 Samples and D24S8
---------------------

Sample stores read the slot once per half pixel row. Each read yields two
beats (two RGBA16F pixels or four RGBA8 pixels of one row), and the tile is
written as 128-byte bursts in the order of the Interface Specification, section
5.6. D24S8 stores write each stamp as four two-beat bursts, one per pixel row
of the stamp. These stores are never clipped. The sample engine takes its
next tile only after the last sample beat of the previous tile has been
queued, because beat addresses are formed from the tile's base.

4.6 Store port
--------------

An AW request enters its queue together with the first beat of its burst, and
a W beat is offered only after its burst's AW has been accepted. The unit
counts AW requests without a B response, and ``rs_ts_stores_idle`` is high
when that count is zero and no store work remains.

4.7 Store order and bound
-------------------------

Tiles are numbered in the order the resolve engine takes them, which is the
order in which they complete (section 4.1). Each store kind is served by its
own engine in that order. The resolve engine takes tile n only when no sample
or D24S8 store of a tile before n - 1 is still owed, where a copy is owed
until its last beat has entered the write queue. The resolved rows of a tile
can therefore pass the copies of the tile before it, but never those of two
tiles before. The table below gives the rules that follow from this. None
of them depends on the B response latency.

==== ======================================================= ===========================================
Rule Statement                                               Bound
==== ======================================================= ===========================================
1    bursts of one kind are issued in order of tile number   --
2    every store burst of tile n is issued before the first  window of one tile
     store burst of tile n + 2
3    bursts of later tiles issued before the last store      the bursts of tile n + 1 of the two other
     burst of tile n                                         kinds, at most 384 at RGBA8 and 512 at
                                                             RGBA16F
4    a whole sample or D24S8 burst that is ready waits for   at most 129 bursts
     at most one burst of the other copy kind and the
     resolved bursts of two tiles
5    a resolved burst that is ready waits only for the rest  at most 3 beats
     of the open burst
==== ======================================================= ===========================================

A tile has at most 32 resolved bursts at RGBA8 and 64 at RGBA16F, 128 or
256 sample bursts, and 256 D24S8 bursts. The time a store waits is the
number of bursts ahead of it times the time the port takes per burst, which
is set by the memory. With a B delay of 360 cycles and 15 tile stores
outstanding, that is about 24 cycles per burst.

The window is one tile rather than none because of the frame-end time. In
strict tile order the resolved rows of the last tile would wait for the
sample and D24S8 stores of the tile before it, up to 1,024 beats at RGBA8,
and the last resolved store could not follow the last return within 400
cycles with every kind stored.

5 Throughput
============

5.1 Unit test
-------------

The figures below are measured by the unit test (``dv/bin/run_unit resolve``
with ``QM_SEEDS`` set to seeds 1 to 8, RTL of 38ed52c), with the store port
always ready, from the first tile end retired to the last AW request named.

=============================================== ==============================
Case                                            Cycles
=============================================== ==============================
two RGBA8 tiles ending together, last AW        283
two RGBA16F tiles ending together, last AW      539
two RGBA8 tiles with sample and D24S8 stores,   283
last resolved AW
the same, last AW of any kind                   2,396 to 2,401
=============================================== ==============================

With sample and D24S8 stores the store port carries 1,152 beats per RGBA8
tile, so the last AW of any kind is bound by the port and not by the resolve.

The slow-response case of the same test gives the figures below. Every B
response comes 360 cycles after its last W beat, and AW is held while 15
writes are outstanding, as in qm_axi_regs. The job has resolved and sample
stores on every tile that is not partial, and D24S8 stores on the first tile
and on about a third of the others. A tile's turn starts when no earlier
tile owes a store and the tile has issued its first one.

=========================================== =============== ===============
Figure, seeds 1 to 8                        RGBA8, 16 tiles RGBA16F, 8 tiles
=========================================== =============== ===============
bursts of tile n + 1 ahead of the last      156 to 160      65 to 320
store burst of tile n
longest turn, to the tile's last AW         13,121 to       13,860 to
                                            14,147 cycles   15,335 cycles
=========================================== =============== ===============

5.2 Sparse tiles
----------------

A tile whose raster work is shorter than its resolved store is paced by the
store. At RGBA8 the resolve of a full tile is 128 slot reads, one per clock,
and 128 beats of the 32-byte store port. Between two tiles the resolve
engine spends four cycles without a slot read (hand-off, take, setup and
base). The larger of the two limits below bounds the period of such tiles at
the quad dispatch port, and the gap between two tiles is that period less
the dispatch span of the earlier tile's quads.

================================================ ======
Limit per tile                                   Cycles
================================================ ======
resolve engine, 128 slot reads and 4 cycles      132
between tiles
store port, 128 beats at 32 bytes per clock      128
================================================ ======

The next tiles wait for the take of a tile rather than for its store. A tile
without a D24S8 store gives back its depth context when the resolve engine
takes it, and qm_tile_sched holds four contexts, so the take of tile n + 1
frees the context of tile n + 5. That take follows the last slot read of
tile n by two cycles. The first quad of tile n + 5 then reaches the dispatch
port 98 cycles after that read, through the steps below, counted from the
RTL. The chain repeats once per tile at a fixed offset, so it delays the
frame once and does not add to the period. The slot released by the same
read lets the returns of tile n + 2 retire. qm_order dispatches the quads of a
tile before the tile has a slot and holds its returns instead (only the
newest quad of the last tile of a phase is held), so the slot does not hold
the dispatch port.

=================================================== ====== ===========
Step                                                Cycles After read
=================================================== ====== ===========
hand-off (``T_HAND``), slot released one cycle      1      1
later
take of tile n + 1 (``done_pop``)                   1      2
setup state, release mask, ``rs_ts_ctx_free``       3      5
free bit and tile command of tile n + 5 on          2      7
``ts_rs``
command queue, depth clear, ``rs_ts_ctx_ready``     4      11
ready bit and output queue, ``TILE_START`` on       2      13
``ts_su``
first triangle on ``ts_su``                         1      14
qm_setup, 59 stages and the output slice            60     74
qm_raster, input slice to the first stamp           17     91
qm_zs early pipeline, stages a to 3                 5      96
qm_order link stage and dispatch queue              2      98
=================================================== ====== ===========

The sparse test (``dv/tb/run_top`` with ``+test=sparse+insts=1`` and
``+test=sparse+insts=4``, seed 1, simulator sources of 1f6d1d1) measured the
figures below, as medians over the boundaries after the first four tiles of
each instance. The port counts are taken over the render phase, of instance
0 in the four-instance run.

=================================== ============ ==============
Figure                              One instance Four instances
=================================== ============ ==============
tile period, bound 132              160          160
dispatch span of a tile             7            7
tile gap, bound 132 less the span   152          152
render phase, cycles                657,250      165,089
W beats                             524,288      131,072
cycles with WVALID and WREADY low   131,685      33,115
cycles without WVALID               1,277        902
=================================== ============ ==============

The period is 21% and the gap 22% above its bound. The other cycles are
write backpressure of the testbench memory, which holds WREADY low in one
cycle in five. WVALID was high in all but 1,277 cycles of the one-instance
render phase, and WREADY was low in 20.1% of those cycles, so the 128 beats
of a tile took 160.2 cycles on average, which is the measured period. The
store port is busy through the whole render phase, and the resolve engine
waits for it.

6 Abort and Reset
==================

During ``ax_abort`` every engine returns to idle, and queued commands, done
tiles, tiles waiting for the copy engines and queued sample beats are
dropped.
Load data of issued bursts is accepted and discarded. An open store burst is
completed with beats whose strobes are all clear, queued AW and W entries
are issued, and B responses are counted. Pending context releases are
dropped, because the tile scheduler frees every context on an abort.
``rs_idle`` is high when no burst of either port is outstanding.

Every control register is reset by ``rst_n``, so a reset in the middle of a
store leaves the unit idle with empty queues.

7 Verification
==============

The unit test ``dv/unit/resolve`` runs qm_resolve with qm_blend against C++
models of memory, with random latency and backpressure on both ports, and of
the D24S8 slots. It checks the results below.

=============================================== ===========================================
Check                                           Method
=============================================== ===========================================
clear and load of color and D24S8               slot, stamp and HiZ values against memory
resolved image, both formats                    every pixel against a model of the Interface Specification, section 10.8
edge tiles                                      random target sizes, no byte outside written
sample and D24S8 stores                         every element, then loaded back
order of ready, bind and free                   tile order, slot and context reuse
abort and reset in mid-store                    three of each, idle after, next job correct
back-to-back tiles                              section 5 figures, resolved store of the
                                                second RGBA8 tile within 290 cycles, with
                                                and without copies
store order with slow B responses               rules 1 to 3 of section 4.7 on every AW,
                                                both formats, B delay 360 cycles and at
                                                most 15 writes outstanding, over 16 RGBA8
                                                and 8 RGBA16F tiles with resolved, sample
                                                and D24S8 stores mixed
=============================================== ===========================================

The checkers in ``dv/sva/qm_resolve_sva.sv`` hold every handshake of the
unit, including the hand-off to the copy engines, and the rules below.

=============================================== ===========================================
Rule                                            Checker
=============================================== ===========================================
no slot read outside the slot's life            ``a_slot_read_live``
no init of a live slot, no double release       ``a_slot_init_free``, ``a_slot_free_live``
D24S8 reads only of a live context              ``a_ctx_read_live``
no clear or load of a live context              ``a_ctx_prep_free``
context released after its last stamp           ``a_ctx_last``
a burst keeps the store port                    ``a_port_resolve``, ``a_port_samp``,
                                                ``a_port_zs``
copy bursts offered whole                       ``a_samp_whole``, ``a_zs_whole``,
                                                ``a_burst_opens``
room in the row, copy, W and AW queues          ``a_row0_room``, ``a_cq_room``, ``a_w_room``
one beat source and one slot read per cycle     ``a_one_src``, ``a_one_read``
B responses owed                                ``a_b_owed``
engine progress within 16,384 port-free cycles  ``a_resolve_progress``, ``a_samp_progress``,
                                                ``a_zs_progress``
no copy owed from two tiles back at a take      ``a_copy_window``, ``a_copy_owed``
copy tile ends flagged at the right beat        ``a_samp_tile_end``, ``a_zs_tile_end``
rule 4 of section 4.7                           ``a_samp_pass``, ``a_zs_pass``
=============================================== ===========================================

A slot lives from its init to its release and a context from
``rs_ts_ctx_ready`` to ``rs_ts_ctx_free``. An engine makes progress when it
reads the slot, sends or receives D24S8 data, or moves a beat or a tile.
Its wait counts only the cycles in which both the AW and the W queue have
room, because the write responses, AWREADY and WREADY can hold them full
for any time.
The fairness checkers number the tiles as the resolve engine takes them and
find the end of each copy by counting its beats, so they do not rely on the
engines' own tile-end flags.
