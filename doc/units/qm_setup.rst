==============================
qm_setup Unit Description
==============================

1 Function
==========

qm_setup turns a triangle record into three exact edge functions and, in the
render phase, a depth plane for one tile. One instance serves both phases. In
the binning phase it takes primitive records from qm_prim_wr on ``pw_su`` and
sends edges and the tile box to qm_bin_walk on ``su_bw``. In the render phase
it takes (primitive, tile) records and tile tokens from qm_tile_sched on
``ts_su`` and sends ``QM_SU_*`` records to qm_raster on ``su_ra``.
``ts_su_render`` selects the input. Each record carries its phase through the
pipeline and leaves on the output of that phase, so records and tokens leave
in the order they entered.

All arithmetic is exact integer arithmetic on 1/256 pixel coordinates, as
defined in the Interface Specification, sections 10.2 and 10.5. Nothing is
rounded except the depth slopes, whose rounding is part of the definition of
the plane. The unit accepts one record per clock in both phases and never
stalls except on backpressure from its output.

The unit is built from the modules below.

====================== ==============================================
Module                 Function
====================== ==============================================
``qm_setup``           exact edge functions and depth plane setup
``qm_setup_div``       run of SRT division stages for both slopes
``qm_setup_edge_mac``  edge and depth gradient multiply-accumulates
``qm_setup_mac``       pipelined sum of two signed 25-bit products
``qm_setup_plane``     slope quotients and depth at the tile origin
``qm_setup_srt``       two radix-2 SRT division steps for both slopes
====================== ==============================================

2 Ports
=======

The ports are listed below. Every stream follows the valid/ready rules of the
Design Description, section 2.2.

================== ====== ===== ==================================================
Port               Dir    Width Description
================== ====== ===== ==================================================
``clk``            in     1     clock
``rst_n``          in     1     asynchronous reset, active low
``ax_abort``       in     1     job abort, drops every record in flight
``ts_su_render``   in     1     1 selects ``ts_su`` (render), 0 selects ``pw_su``
``su_idle``        out    1     no record in flight and none at the outputs
``pw_su_*``        in     350   binning primitive record ``QM_PR_*`` with reference
``ts_su_*``        in     350   render record ``QM_PR_*`` with context, tile and flags
``su_bw_*``        out    423   binning edges ``QM_BE_*`` (section 3)
``su_ra_*``        out    586   render record ``QM_SU_*``
================== ====== ===== ==================================================

The ready of the input that ``ts_su_render`` does not select is low. While
``ax_abort`` is high, the selected input is accepted and dropped, the
pipeline and the output slice are emptied, and no output is valid.

3 Binning Record
================

The binning record carries the three edges of the Interface Specification,
section 10.2, in the ``QM_EDGE_*`` layout. A and B are the edge coefficients.
C is the biased edge function E' at the origin of the first 8x8-tile block of
the tile box, that is at x = 8192 (tx0 - tx0 mod 8), y = 8192 (ty0 - ty0 mod
8), so that qm_bin_walk starts its walk without a multiply. The fields are
listed below. Tokens (``FRAME_END``, ``CUT_END``) carry the kind, sequence
number and reference, and their edge fields are zero.

========== ====== =============== ==========================================
Bits       Width  Field           Description
========== ====== =============== ==========================================
2:0        3      kind            ``TRI``, ``FRAME_END`` or ``CUT_END``
34:3       32     seq             sequence number
66:35      32     ref             primitive reference
98:67      32     tx0 ty0 tx1 ty1 tile box, inclusive, 8 bits each
206:99     108    E0              edge 0, {C[55:0], B[25:0], A[25:0]}
314:207    108    E1              edge 1
422:315    108    E2              edge 2
========== ====== =============== ==========================================

4 Render Record
===============

A render ``TRI`` record carries the edges with C at the tile origin (x = 8192
tx, y = 8192 ty) and the depth plane ZA, ZB, ZC, ZMIN and ZMAX of the
Interface Specification, section 10.5. ``TILE_START``, ``TILE_END``,
``FRAME_END`` and ``CUT_END`` records carry the kind, context, tile, sequence
number, state, facing and flags of their input record, and their edge and
plane fields are zero.

5 Pipeline
==========

5.1 Stages
----------

The unit is one pipeline of 59 stages followed by a two-entry output slice.
Every stage advances in the same cycle, and only when the output slice has a
free entry, so the stall signal comes from a flop. The input ready is taken
from a second copy of that flop, because the first one drives the enable of
every stage. For the same reason the two output valids have flops of their
own. The slope division runs in two ``qm_setup_div`` instances of 19 stages
each. The stages are listed below.

========= ====================================================================
Stages    Work
========= ====================================================================
1         input record, phase, origin tile
2         coordinate differences for the area, depth range
3 to 6    doubled area (two 25 x 25 products)
7         exchange of vertices 1 and 2 when the area is negative, edge A and
          B, offsets of each edge's first vertex from the origin, depth
          differences
8 to 11   E' at the origin for each edge, NX, NY and the positive area
12        leading zeros of the area
13        normalized divisor, first residuals and dividend bits
14 to 51  slope division, two quotient digits per stage
52 to 53  sign of the final residuals
54 to 55  GX and GY modulo 2^55
56 to 59  depth at the tile origin, ZA, ZB and ZC
========= ====================================================================

A record leaves 59 cycles after it is accepted when the output is not
stalled. The fields that the divider does not use wait in three delay lines
built on ``qm_ram_1r1w``, which share one write pointer that advances with
the pipeline. A 64 x 183 line is written at stage 3 and returns the record
header and the depth range at stage 59. Two lines are written at stage 11. A
64 x 74 line returns z0 and the offsets of vertex 0 from the origin at stage
55, and a 64 x 306 line returns the edges at stage 59.

5.2 Products and sums
---------------------

Each product of two 25-bit values is split into four partial products of at
most 17 x 9 or 16 x 16 bits in one stage. The partial products of a sum of two
products, plus the bias of the top-left rule, are reduced to two rows by four
levels of carry-save adders in the next stage, and the two rows are added in
two 26-bit halves over the following two stages. The partial products are
registered as the terms of the shared module ``qm_csa_sum9``, which also holds
the tree and the split add. qm_bin_walk uses the same module without the term
stage. The five sums of stages 8 to 11 (the three edges, NX and NY) are placed
in one module, ``qm_setup_edge_mac``, so that they can be laid out as one
block. The positive area needs no second sum of products. The exchange of
vertices 1 and 2 negates the area, so the positive area is the magnitude of
the first area, formed by an inversion at stage 7 and an increment at stage 8.
The depth at the tile origin uses fifteen partial products (seven for each
slope times a 25-bit offset, and z0), six carry-save levels and two 28-bit
halves. No stage holds more than one carry-propagate add of 32 bits or one 16
x 16 multiply.

5.3 Slope division
------------------

GX and GY are exact floor quotients of 2^27 NX and 2^27 NY by the positive
area D. The divider is a radix-2 SRT divider with a carry-save residual and
the digit set {-1, 0, 1}. D is normalized by its leading zero count s to
m = D 2^s, between 2^48 and 2^49. The dividend N 2^s is split into its top
part, which is the first residual, and its low 49 bits, which are shifted into
the residual one per step, followed by 27 zero bits. The 76 steps run two per
stage.

Each step doubles the residual and appends the next dividend bit, adds the
top four bits of the two residual rows, and chooses the digit from that
estimate e (in units of 2^48). The digit is +1 when e is at least 0, 0 when e
is -1, and -1 when e is -2 or less. The residual then stays between -m and m, held in 51
bits. The digits are kept as a positive and a negative vector modulo 2^55,
because only the low 55 bits of GX and GY are used. After the last step the
sign of the residual is resolved in two halves, and the quotient is
``P - N - 1`` when the residual is negative and ``P - N`` otherwise.

6 Special Cases
===============

An area of zero never reaches setup, because qm_prim_in culls it. On such a
record the divider output is undefined but the pipeline is not disturbed.
Tokens flow through the same stages as triangles. A change of
``ts_su_render`` while records are in flight is allowed, and each record
still leaves on the output of the phase it entered on.

7 Verification
==============

The unit test ``dv/unit/setup`` drives both phases with random backpressure,
input gaps, tokens, a phase change with records in flight and an abort in
mid-traffic. The reference is a C++ implementation of the Interface
Specification, sections 10.2 and 10.5, with 128-bit integers. The checks are
listed below.

========================= =======================================================
Check                     Rule
========================= =======================================================
fields                    every output field equals the reference, edges and plane
                          included
coverage                  for every sample of every checked tile, coverage from
                          the emitted edges equals coverage from the vertices
watertightness            in fans and meshes with shared edges and vertices on
                          tile corners and sample positions, each sample is
                          covered as often as the reference says, at most once,
                          and exactly once strictly inside a closed outline
depth                     at every covered sample, ``|z D - N| <= D`` with the
                          exact numerator N
order                     records leave in input order on the output of their
                          phase (bound checker ``qm_setup_sva``)
========================= =======================================================

The triangles include guard-band triangles, slivers with slopes far beyond
the depth range, axis-aligned edges, vertices on tile corners and vertices on
sample positions. The worst depth error is 0.551, 0.557 and 0.569 LSB on
seeds 1 to 3 (``dv/bin/run_unit setup`` on commit c58168c).
