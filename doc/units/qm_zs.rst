==========================================
qm_zs Depth and Stencil
==========================================

1 Design
========

qm_zs holds the D24S8 buffers of the four depth contexts and runs the early
and late depth and stencil tests of the Interface Specification, section
10.6. Each context is split into four banks by stamp parity {sy[0], sx[0]},
so the four stamps of a HiZ block sit in four different banks. A bank is 64
words (4 contexts x 16 stamps) of 2,048 bits, one stamp of 64 samples x
{stencil[31:24], depth[23:0]} in mask order. It is built from 32 column RAMs
of 64 x 64 bits, eight per quad, so a quad write is a write of its eight
columns and needs no bit mask. Every column registers its own read and write
address and enables one cycle before the access, so no control net of a bank
reaches more than one RAM.

The early pipeline takes one stamp per clock from qm_raster, tests the quads
that can be tested early and writes their results, and queues the stamp for
qm_order. The output serializer sends one quad with a nonzero mask per beat.
A quad goes late when its state discards or writes shader depth, or when an
earlier quad at the same context and quad position is still waiting for its
late test. Its 16 sample depths are kept by tag, and the whole test runs at
retire in the late pipeline, beside the blend's destination read. The late
test has priority on a bank. A late quad offered on ``or_rt`` holds its bank
in that cycle whether or not qm_blend takes it, so an early stamp waits one
cycle only when it needs that bank. Holding the bank on the offer keeps
``bl_rt_ready`` out of the input readies, and no ready input of the unit
reaches a ready output in the same cycle.

The unit contains the modules below.

===================== ===================================================
Module                Function
===================== ===================================================
``qm_zs``             top level, cleared bits, arbitration
``qm_zs_bank``        one bank of column RAMs with their controls
``qm_zs_early``       early pipeline control and forwarding selects
``qm_zs_quad``        early test data of one quad, four instances
``qm_zs_late``        late pipeline control and sample tests
``qm_zs_pick``        late quad pick and forwarding of one 64-bit
                      column, eight instances
``qm_zs_sample``      stencil and depth test of one sample
``qm_zs_pend``        pending late quads, lookup merge
``qm_zs_pend_ctx``    pending late quads of one context per position
                      and per block
``qm_zs_out``         tested stamp queue, quad serializer, kept depths
``qm_zs_range``       depth range of a written stamp
``qm_zs_hiz``         stamp depth ranges and HiZ reports
===================== ===================================================

The data paths of both tests sit beside the banks in ``qm_zs`` and not inside
the pipelines that control them, so that each pipeline takes no bank read
data. Each ``qm_zs_quad`` holds the stage 0 to 5 depths and data of one quad,
its bank pick and forwarding, and its 16 sample tests. ``qm_zs_early`` keeps
the operations, masks, addresses and late decisions, and gives the slices
their selects one stage ahead. The eight ``qm_zs_pick`` columns pick the late
quad from the 16 quads of the four banks and forward the late writes ahead,
and ``qm_zs_late`` tests the 512-bit quad they return.

2 Ports
=======

The ports are listed below. Stream layouts are the ``QM_ST_*``, ``QM_ZQ_*``
and ``QM_RT_*`` fields of ``qm_defs.vh``.

======================== ===== ====== ============================================
Port                     Dir   Width  Description
======================== ===== ====== ============================================
``clk``, ``rst_n``       in    1      clock, asynchronous reset
``ax_abort``             in    1      job abort, drops all state
``ax_cfg_clear_depth``   in    24     clear depth
``ax_cfg_clear_stencil`` in    8      clear stencil
``ax_st_*``              in    --     state broadcast
``ra_zs_*``              in    1676   stamp or token
``zs_or_*``              out   95     quad or token
``or_zs_tag``            in    8      tag of the quad in the ``zs_or`` handshake
``or_rt_valid``          in    1      retired quad or tile end
``zs_rt_ready``          out   1      ready for ``or_rt``
``bl_rt_ready``          in    1      qm_blend ready, the handshake needs both
``or_rt_data``           in    412    retired quad
``zs_bl_late_valid``     out   1      result, ``QM_LATE_LAT`` after the retire
``zs_bl_late_pass``      out   16     samples that pass
``zs_ra_hiz_*``          out   --     stamp written, HiZ report (section 5)
``rs_zs_cmd_valid``      in    1      resolve command
``rs_zs_cmd_ready``      out   1      command taken
``rs_zs_cmd_op``         in    2      ``QM_ZSOP_CLEAR``, ``WRITE`` or ``READ``
``rs_zs_cmd_ctx``        in    2      context
``rs_zs_cmd_stamp``      in    6      stamp {sy, sx}
``rs_zs_cmd_wdata``      in    2048   stamp data for a write
``zs_rs_rdata_*``        out   2048   stamp data of a read
``zs_ax_early_kill``     out   4      quad q of a stamp killed by the early test (event)
``zs_idle``              out   1      nothing held
======================== ===== ====== ============================================

3 Early Test
============

3.1 Pipeline
------------

The early pipeline has the stages below and never stalls. A stamp or
resolve command is taken only when the output queue or read-data queue has
room for everything already in flight.

===== ===================================================================
Stage Work
===== ===================================================================
a     arbitration, bank read requested
0     bank and state read, cleared bits sampled
1     bank and state data out, pending late counts looked up, sources of
      stage 2 decided
2     forwarding, late decision per quad, 64 sample tests
3     quad bank write, cleared bits updated, stamp queued
4, 5  write history for forwarding
===== ===================================================================

A quad is tested early when it has a covered sample, its state has neither
``discard`` nor ``zout``, and the pending late count of its context and
position is zero. Only early-tested quads are written. The quad's mask to
qm_order is its passing samples, and a quad with none is not sent, although
its stencil writes are made. A late quad is sent with its coverage mask and
``LATE`` set, and its position count is raised.

3.2 Forwarding
--------------

A bank read returns the word as it was before the writes of the three
operations ahead. Stage 2 therefore takes each quad from the newest of the
stage 3, 4 and 5 write registers that wrote it at the same context and stamp,
and from the RAM (or the clear value) otherwise. The source of every quad is
decided in stage 1 and registered once per 64-bit column. Back-to-back stamps
at one address see each other's writes at full rate. A resolve write passes
its data through the bank read path and is not forwarded.

Each ``qm_zs_quad`` registers the clear value from the configuration inputs
itself, in the same cycle as the copy of ``qm_zs``, so the stage 2 test of a
cleared quad starts at a flop of the slice.

3.3 Cleared bits
----------------

One cleared bit is kept per quad (1,024 bits), because the early and late
paths write different quads of one stamp. A cleared quad reads as the clear
value. ``QM_ZSOP_CLEAR`` sets the 256 bits of a context in stage 3, and no
other operation is taken while a clear is in flight. A write clears the bits
of the quads it writes.

4 Late Test
===========

4.1 Kept depths
---------------

A tested stamp waits in an 8-entry queue, and its 64 sample depths in an
8 x 1,536 staging RAM. When a late quad is handed to qm_order, the quad's 16
depths are copied to the 256 x 384 RAM at ``or_zs_tag`` in the next cycle. A
late quad must therefore retire at least two cycles after its dispatch, which
the shader latency always gives.

4.2 Pipeline
------------

The late pipeline has a fixed latency, listed below. A retire is taken in
every cycle in which ``or_rt`` is valid and qm_blend is ready.

===== ===================================================================
Cycle Work
===== ===================================================================
r     retire handshake, kept depth and state reads, bank read requested
r+1   bank read of the quad's eight columns, state and kept depths out
r+2   bank data out, forwarding from the three late writes ahead, 16
      sample tests
r+3   ``zs_bl_late_valid`` and ``zs_bl_late_pass``
r+4   quad write, cleared bit and HiZ range updated
r+6   pending late count of the position lowered
===== ===================================================================

Both pipelines read a bank one cycle and write it four cycles after their
handshakes, so the input check of an early stamp against the offered late
quad keeps them apart at both bank ports. The late test works on the RAM
output directly, with its bank, quad and forwarding selects registered in
cycle r+1.

``qm_zs_late`` registers the clear value again, and the column picks forward
that copy, so the test of cycle r+2 starts at a flop of the late pipeline
and not at the clear register of ``qm_zs``. The clear value changes only at
job start, and the late copy follows the copy of ``qm_zs`` one cycle later,
long before a quad of the job can retire.

The tested depth of each sample is the shader depth of its pixel when the
state has ``zout`` and the kept sample depth otherwise. With ``discard`` set,
the samples of a discarded pixel are not tested and not written. A quad
tested early retires with an all-ones pass mask and touches no RAM. A tile
end retires with no result.

The count is lowered two cycles after the write. An early stamp that finds
the count at zero therefore read the bank after the late write, so the early
path never needs the late path's data.

5 HiZ Reports
=============

qm_zs keeps a depth range per stamp (4 banks x 64 entries of 48 bits). Each
bank holds the written ranges in a 64 x 48 RAM, and every entry has a full
flag, set by a late write, and a cleared flag, set by a clear, which override
the stored range. An early-tested stamp sets its range to the exact minimum and maximum of its 64
depths after the write, when its block has no pending late quad and the stamp
itself has none. Any other write sets the full range, so a late write, a
stamp with late quads and a resolve write each set [0, 2^24 - 1]. A clear
sets the clear depth for every stamp of the context.

The range of a written stamp is formed by a tree of six compare stages, one
level per stage. A late write to a stamp still in the tree clears its exact
flag. For every stamp taken from qm_raster one report follows on
``zs_ra_hiz``, 13 cycles after the stamp was taken. The report ports are
listed below.

====================== ===== ============================================
Port                   Width Description
====================== ===== ============================================
``zs_ra_hiz_valid``    1     one stamp of the block has been written
``zs_ra_hiz_ctx``      2     context
``zs_ra_hiz_blk``      4     block {by, bx}
``zs_ra_hiz_narrow``   1     the range may narrow the block
``zs_ra_hiz_min``      24    minimum of the four stamp ranges
``zs_ra_hiz_max``      24    maximum of the four stamp ranges
====================== ===== ============================================

``zs_ra_hiz_narrow`` is set when the stamp's range was exact. qm_raster keeps
the per-block count of stamps not yet reported and applies the range only
when the report brings the count to zero (qm_raster HiZ and Fine Raster,
section 4.3).

6 Resolve Commands
==================

Resolve commands share the early pipeline and have priority over stamps. A
read or write waits only for a bank held by a late quad offered in the same
cycle, and a read also for room in the two-entry read-data queue. The
commands are listed below.

=================== ==================================================
Command             Action
=================== ==================================================
``QM_ZSOP_CLEAR``   every quad of the context reads as the clear value
``QM_ZSOP_WRITE``   the stamp is written whole, its cleared bits drop
``QM_ZSOP_READ``    the stamp is returned, cleared quads as the clear value
=================== ==================================================

Sample i of a stamp (mask bit order) is at bits 32 i + 31 to 32 i of the
data.

7 Abort and Reset
=================

``ax_abort`` empties both pipelines and both queues, clears every pending
count and holds every ready low. To keep the load on ``ax_abort`` small, the
output queue is emptied one cycle and the pending counts two cycles after the
pipelines, from registered copies of ``ax_abort``. The queue offers nothing
in between, and no count moves, since both pipelines are already empty. ``zs_idle`` is high when no operation is in
either pipeline and both queues are empty. Ready outputs are low in reset and
rise one cycle after it.

8 Verification
==============

The unit test in ``dv/unit/zs`` drives stamps, resolve commands and retires
and plays the part of qm_order, returning quads in random order but retiring
quads at one position in dispatch order. The reference is a sequential C++
model of the Interface Specification, section 10.6, which processes every
quad in input order with the shader data chosen for it. The test checks every
quad's mask and late flag, every late result and its latency, every HiZ
report, and every stamp read back at the end. It runs three seeds with random
backpressure on all streams. The results of ``dv/bin/run_unit zs`` on seeds 1
to 3 of commit c58168c are listed below.

======================================================== ==========================
Case                                                     Result
======================================================== ==========================
clear, write and read of every stamp                     match
mixed early and late traffic on six addresses            match, 7,594, 5,483 and 7,301 late quads
one stamp address, back-to-back quads                    match
early and late traffic on one bank, resolve on context 3 match
ready inputs flipped in every cycle                      input readies unchanged
late result latency                                      exactly 3 cycles
early test rate, one quad per stamp, no backpressure     0.978, 0.978 and 0.983 stamps per clock, tokens included
abort in mid-traffic, then a cleared run                 idle, then match
======================================================== ==========================

The bound checker ``qm_zs_sva`` holds the properties below. The read-data
queue lanes also carry the shared FIFO checker.

=============================== ==============================================
Property                        Rule
=============================== ==============================================
handshakes                      ``ra_zs``, ``zs_or``, ``or_rt``, resolve
                                command and read data held until taken
reset and abort                 readies low in reset, readies and valids low
                                during abort, idle means no valid output
late results                    exactly ``QM_LATE_LAT`` after a retire, pass
                                mask within the coverage, all ones for early
                                quads
bank ports                      one read and one write request per bank
queues                          bounds, no push without room, read-data lanes
                                in step, nonzero quad masks
duplicated selects and pointers one-hot, every copy equal to its siblings,
                                clear value of each slice equal to that of
                                ``qm_zs``
pending counts                  no decrement of a zero count
HiZ reports                     minimum not above maximum, full range when
                                not narrowing
=============================== ==============================================
