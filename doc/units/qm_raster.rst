==========================================
qm_raster HiZ and Fine Raster
==========================================

1 Design
========

qm_raster turns each (primitive, tile) record from qm_setup into 4x4-pixel
stamps with a 64-bit sample mask and 64 sample depths. A record first passes
a primitive pipeline that looks up the state, clips the tile to the render
target and the scissor, and tests the three edges at the best corner of each
of the 16 HiZ blocks (8x8 pixels). The HiZ stage then tests the surviving
blocks against the depth range of the block, widens the range of every block
it emits, and hands the primitive to the stamp walk. The walk issues the four
stamps of each emitted block, one per clock, into a seven-stage stamp
pipeline that evaluates coverage and depth exactly. Stamps with an empty
mask are dropped. Tile start and tile end tokens follow the same path and
leave in order.

The unit contains the modules below.

===================== ===================================================
Module                Function
===================== ===================================================
``qm_raster``         top level
``qm_raster_prim``    state table, clip box, block edge test
``qm_raster_hiz``     HiZ table, block counts, reject and widening
``qm_raster_walk``    stamp walk over the emitted blocks
``qm_raster_stamp``   stamp pipeline control, output slice without depth
``qm_raster_edge``    sample coverage of one edge
``qm_raster_term``    row and column offsets of one edge or the plane
``qm_raster_sample``  sample mask and depth, depth field of the output slice
===================== ===================================================

2 Ports
=======

The ports are listed below. Stream layouts are the ``QM_SU_*`` and
``QM_ST_*`` fields of ``qm_defs.vh``.

====================== ===== ====== ==============================================
Port                   Dir   Width  Description
====================== ===== ====== ==============================================
``clk``, ``rst_n``     in    1      clock, asynchronous reset
``ax_abort``           in    1      job abort, drops all state
``ax_cfg_width``       in    14     render target width
``ax_cfg_height``      in    14     render target height
``ax_st_valid``        in    1      state broadcast
``ax_st_index``        in    8      state handle
``ax_st_data``         in    256    state entry
``su_ra_*``            in    586    (primitive, tile) record or token
``ra_zs_*``            out   1676   stamp or token
``rs_ra_hiz_valid``    in    1      initialize the 16 blocks of a context
``rs_ra_hiz_ctx``      in    2      context to initialize
``rs_ra_hiz_min``      in    24     range minimum for every block
``rs_ra_hiz_max``      in    24     range maximum for every block
``zs_ra_hiz_valid``    in    1      one stamp written by qm_zs
``zs_ra_hiz_ctx``      in    2      its context
``zs_ra_hiz_blk``      in    4      its block {by, bx}
``zs_ra_hiz_narrow``   in    1      the range below may narrow the block
``zs_ra_hiz_min``      in    24     block depth minimum
``zs_ra_hiz_max``      in    24     block depth maximum
``ra_hiz_rejected``    out   16     blocks rejected by HiZ this cycle (counters)
``ra_idle``            out   1      no record, job or stamp held
====================== ===== ====== ==============================================

3 Coverage and Depth
====================

A sample at (u, v) in 1/256 pixel from the tile origin is covered when ``C +
A u + B v >= 0`` for all three biased edges, its pixel lies inside the render
target and, when the state enables it, inside the state's scissor. Sample
positions follow the Interface Specification, section 10.3. The sample depth is
the plane of the Interface Specification, section 10.5, evaluated modulo 2^48,
rounded and limited to 0 to 2^24 - 1.

Both are evaluated incrementally. The stamp pipeline forms the edge and plane
values at the stamp origin from the tile-origin values with two additions,
then a value per pixel row and sample (16 per edge), then one addition per
sample. The offsets inside a stamp are products of A, B, ZA and ZB with
small constants. C is limited to plus or minus 2^40 and the stamp-origin edge
value to plus or minus 2^37 before the sample additions. Inside a tile every
product term is below these limits, so the sign of every sample value is
unchanged and coverage stays exact.

The stamp output carries the stamp index {sy, sx} and the mask and depths in
mask order, bit ``16 quad + 4 pixel + sample`` with
``quad = 2 (qy & 1) + (qx & 1)``.

4 HiZ
=====

4.1 Block test
--------------

Each context has a table of 16 blocks, each with a range [min, max] that
holds every depth of the block, including writes not yet made. A block of a
primitive is skipped when an edge is negative at the block's best sample
corner or the block lies outside the clip box. A remaining block is rejected
when all of the conditions below hold, so the rejected samples would have had
no effect.

1. The depth test is enabled and the state does not write shader depth.
2. Stencil is disabled, or the fail and depth-fail operations of the
   primitive's face are both KEEP.
3. The depth function fails for every depth in [ZMIN, ZMAX] against every
   depth in [min, max].

The failing condition of step 3 for each function is given below.

=========== ===================================
Function    Rejected when
=========== ===================================
NEVER       always
LESS        ZMIN >= max
LEQUAL      ZMIN > max
GREATER     ZMAX <= min
GEQUAL      ZMAX < min
EQUAL       ZMAX < min or ZMIN > max
NOTEQUAL    ZMIN = ZMAX = min = max
ALWAYS      never
=========== ===================================

4.2 Widening
------------

When a block is emitted by a primitive that can write depth (depth test and
depth write both enabled, or shader depth), its range is widened to include
[ZMIN, ZMAX], or [0, 2^24 - 1] for shader depth. Test and widening happen in
the same cycle, so the next primitive is tested against the widened range.

4.3 Narrowing and the block count
---------------------------------

qm_raster keeps the count of each block. The count is raised by one when the
block is emitted, by one for every stamp of the block that leaves with a
nonzero mask, and lowered by one when the walk finishes the block. qm_zs
sends one ``zs_ra_hiz`` report for every stamp it takes, after the stamp's
early writes, and each report lowers the count by one. A count of zero
therefore means that every emitted stamp of the block has been written.

A report with ``zs_ra_hiz_narrow`` set carries a range that holds every
depth of the block as written, and qm_zs sets it only while no late quad of
the block is pending. The range is applied only when the count reaches zero
with that report and no block emission happens in the same cycle. It is
intersected with the table range, because both hold every depth of the block.

4.4 Initialization
------------------

``rs_ra_hiz_valid`` sets the range of all 16 blocks of the context to
[``rs_ra_hiz_min``, ``rs_ra_hiz_max``]. qm_resolve sends it after a fast
clear (both the clear depth) and after a D24S8 load (the full range), before
the tile's first primitive arrives. Reset and abort set every range to the
full range and every count to zero.

5 Timing
========

Every pipeline stage holds at most one addition. The widest are the plane
additions of 48 bits, taken modulo 2^48, and the edge additions of 42 bits.
Products with small constants are split into a stage that forms 3x, 10x and
14x and a stage that adds the selected multiples. The stamp pipeline carries
the four multiples of each term to the stage before the offsets are needed,
rather than the sixteen row and sixteen column offsets they produce. The
origin sum and its limit to 2^37 are in separate stages. The latencies are
listed below.

======================= ======= =============================================
Part                    Cycles  Work
======================= ======= =============================================
input slice             1       two entries, ready from a flop
primitive pipeline      5       state and clip, multiples, block terms, row
                                term, corner sign
HiZ stage               1       test, widening, hand-over to the walk
stamp pipeline          7       3x, column and row steps, origin sum with 10x
                                and 14x, origin limit with row offsets, rows
                                with column offsets, samples, depth rounding
output slice            1       two entries, ready from a flop
======================= ======= =============================================

The walk issues one stamp per clock, and a primitive with no emitted block
takes one clock. Back-to-back primitives follow each other without a bubble.

6 Verification
==============

The unit test in ``dv/unit/raster`` compares every stamp with a C++
evaluation of the Interface Specification, sections 10.2, 10.3 and 10.5,
written from that text. The test plays the part of qm_zs with a
sample-exact depth and stencil model, returns one narrowing report per stamp
with the exact block range, and checks for every sample that was not sent
that it would have failed its test and changed nothing. It runs three seeds
with random backpressure and input gaps, random states (scissor, stencil,
shader depth) and an abort in mid-traffic. The results of
``dv/bin/run_unit raster`` on seeds 1 to 3 of commit c58168c are listed
below.

=============================================== ==================================
Case                                            Result
=============================================== ==================================
ALWAYS with write at 0.9, then LESS at 0.5      both primitives emitted
LESS at 0.3, then GREATER at 0.4                both primitives emitted
stencil depth-fail INCR on one block, twice     both primitives emitted
stencil depth-fail, then stencil EQUAL          both primitives emitted
hidden full-tile LESS primitive                 16 blocks rejected
hidden primitives over a block walk             473, 530 and 644 blocks rejected, each the expected count
full tiles back to back, no backpressure        512 stamps in 512 cycles
whole run, per seed                             7,856, 8,848 and 9,622 stamps, 1,278, 1,355 and 1,228 blocks rejected
=============================================== ==================================

The bound checker ``qm_raster_sva`` holds the handshake rules of both
streams, a nonzero mask on every stamp, an ordered range in every table
entry and a nonzero count for every report.
