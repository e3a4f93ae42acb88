=================================
qm_bin_walk Unit Description
=================================

1 Function
==========

qm_bin_walk finds the tiles that a binned triangle is listed in. It takes the
edges and tile box of each triangle from qm_setup on ``su_bw`` and sends one
beat per aligned 2x2 tile group with at least one listed tile to qm_list_wr
on ``bw_lw``. The end of each triangle is marked once, by the kind of its
last group beat or by a ``PRIM_END`` beat. A triangle that lists no tile
still sends its ``PRIM_END``. ``FRAME_END`` and ``CUT_END`` tokens pass in
order. The tile set of a triangle is exactly the set given by the binning
predicate of the Interface Specification, section 10.4.

The walk has two levels. A scanner visits the 8x8-tile blocks of the tile box
one per clock and tests each block against the three edges at the block's
sample-extent corners. A block whose best corner for some edge is negative is
skipped. A block whose worst corner is non-negative for every edge is listed
in full, with only the tile box applied. Every other block is walked by 2x2
groups with the edge test of the Interface Specification, section 10.4, on
each of the four tiles. A group walker emits one group per clock, so the walk
rate is four tiles per clock.

The unit is built from the modules below.

====================== =====================================================
Module                 Function
====================== =====================================================
``qm_bin_walk``        tile walk of binned triangles, four tiles per clock
``qm_bin_walk_group``  2x2 tile group walk, tile tests and output
``qm_bin_walk_scan``   8x8-tile block scan and block tests
``qm_bin_walk_sign``   pipelined sign test of a carry-save value plus offset
====================== =====================================================

2 Ports
=======

The ports are listed below.

================= ====== ===== ==================================================
Port              Dir    Width Description
================= ====== ===== ==================================================
``clk``           in     1     clock
``rst_n``         in     1     asynchronous reset, active low
``ax_abort``      in     1     job abort, drops every triangle in flight
``bw_idle``       out    1     no triangle in flight and no beat at the output
``su_bw_*``       in     423   binning edges ``QM_BE_*`` (qm_setup Unit Description, section 3)
``bw_lw_*``       out    85    tile group ``QM_BW_*``
================= ====== ===== ==================================================

While ``ax_abort`` is high the input is accepted and dropped, every stage,
the block queue and the output slice are emptied, and no output is valid.

3 Output Beats
==============

A group beat carries the group coordinates (gx = tx >> 1, gy = ty >> 1), the
sequence number, the reference and a four-bit mask in which bit
2 (ty & 1) + (tx & 1) lists a tile. The mask is never zero. A ``PRIM_END``
beat carries the sequence number and reference of its triangle with zero
coordinates and mask. A token beat carries the token's kind, sequence number
and reference. Groups of one triangle leave block by block, in row order of
the blocks and of the groups inside each block. The beat kinds are listed
below.

============= ===== ===========================================================
Kind          Value Beat
============= ===== ===========================================================
``TRI``       0     a group of the triangle, more beats of it follow
``TRI_LAST``  6     the last group of the walk, which also ends the triangle
``PRIM_END``  5     end of the triangle, sent when the last group of the walk
                    lists no tile or the last block is skipped
``FRAME_END`` 3     token, end of the binning input
``CUT_END``   4     token, binning stopped at the cut
============= ===== ===========================================================

4 Walk
======

4.1 Edge values
---------------

Every edge value is kept as a 52-bit integer, which holds E' at every corner
of every tile of the target. qm_setup provides C at the origin of the first
block. A four-stage setup pipeline forms, per edge, the value at the first
block's largest and smallest corners, the value at the test corner of the
first group's first tile, the step from the first block column and row to the
next, and the sum of the one-tile steps in x and y. The steps are shifts of A
and B by 13 bits (one tile), 14 bits (one group) and 16 bits (one block), so
no stage multiplies. Each value is a sum of up to nine such terms in
``qm_csa_sum9``: the carry-save tree in the second stage, the low 26-bit half
of the add in the third and the high half in the fourth.

The scanner and the group walker hold their edge values in carry-save form
and step them by one carry-save adder per clock, so the loop holds no
carry-propagate add. The signs that the tests need are resolved in a
three-stage pipeline behind the loop: one carry-save row that adds the tile
offset, then the low and the high 26-bit halves. This pipeline is also a
``qm_csa_sum9``.

4.2 Block tests
---------------

For each block the scanner keeps three values per edge: E' at the block's
corner that maximizes E, at the corner that minimizes E, and at the test
corner of the block's first group inside the tile box. The block corners are
those of its sample extent, from 8192 bx + 32 to 8192 (bx + 7) + 8160 in x,
and likewise in y. A block is skipped when any maximum is negative. It is
listed in full when every minimum is non-negative. Both decisions agree with
the per-tile predicate, because every tile's test corner lies inside the
block's sample extent. A skipped block does not enter the block queue unless
it is the triangle's last block, in which case it carries only the
``PRIM_END``.

4.3 Group walk
--------------

The group walker takes blocks from a four-entry block queue. It visits the
groups of the block that lie inside the tile box, row by row, and evaluates
the four tiles of each group at the group's value plus 0, the x step, the y
step and both steps. A group whose mask is zero is dropped before the output,
except the last group of the walk, which then leaves as a ``PRIM_END``. The
walker marks that group when it is loaded, so ending a triangle costs no
walker clock of its own.

5 Performance
=============

The walk rate is four tiles per clock, because one 2x2 group is walked per
clock whether the group is tested or belongs to a block that is listed in
full. A skipped block costs one scanner clock, which overlaps the group walk
of other blocks. The end of a triangle travels with its last group, so a
triangle within one tile takes one clock at the output. Only a triangle whose
last group or block lists no tile adds a ``PRIM_END`` beat. The latency from
input to the first beat is 14 cycles. The figures measured without
backpressure by ``dv/bin/run_unit bin_walk`` (the unit test of ``make test``)
on commit c58168c are listed below. Seeds 1 to 3 give the same figures.

=============================================== ===================================
Case                                            Result
=============================================== ===================================
triangle covering the 8192 x 8192 target        65,536 tiles in 16,398 cycles, 4.00 tiles per clock
triangle with one edge across the target        59,694 tiles, 3.87 tiles per clock
guard-band triangle that misses the target      1,024 blocks skipped in 1,038 cycles
triangles within one tile                       1.03 clocks per triangle
=============================================== ===================================

6 Verification
==============

The unit test ``dv/unit/bin_walk`` compares the tile set of every triangle,
as a set, with the predicate of the Interface Specification, section 10.4,
evaluated independently in C++ with 128-bit integers on every tile of the
box. It uses guard-band triangles, full-target triangles, tiny triangles,
triangles with vertices on tile corners or next to the corners of tile sample
extents, and tile boxes cut by a scissor. It runs with random backpressure,
tokens and an abort in mid-traffic, and checks that no tile is listed twice
and that every mask is nonzero. A second part of the test places qm_setup in
front of the walk and checks the tile sets of primitive records against the
same predicate, which covers the binning record between the two units. The
bound checker ``qm_bin_walk_sva`` checks the output handshake, the masks, and
that groups, ``PRIM_END`` beats and tokens follow the input order.
