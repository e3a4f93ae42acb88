=======================================
Quamash-TBR Interface Specification
=======================================

1 Ports
=======

Quamash-TBR has one clock and one reset. Every port is synchronous to ``clk``.
``rst_n`` is asserted asynchronously and released synchronously inside the
block. While the block is in reset every ready output is low and no valid
output is asserted, and for two cycles after ``rst_n`` rises the block still
behaves as in reset. The ports are listed below.

================== ========= =========== ==========================================
Port               Dir       Width       Description
================== ========= =========== ==========================================
``clk``            in        1           clock, 533 MHz
``rst_n``          in        1           asynchronous reset, active low
``strap_inst``     in        2           instance number, static
``s_tri_tvalid``   in        1           triangle stream valid
``s_tri_tready``   out       1           triangle stream ready
``s_tri_tdata``    in        256         triangle or marker beat (section 2)
``s_tri_tuser``    in        1           1 for a sequence marker beat
``s_tri_tlast``    in        1           last beat of the instance's frame
``m_quad_tvalid``  out       1           quad dispatch valid
``m_quad_tready``  in        1           quad dispatch ready
``m_quad_tdata``   out       96          quad dispatch beat (section 3)
``s_ret_tvalid``   in        1           quad return valid
``s_ret_tready``   out       1           quad return ready
``s_ret_tdata``    in        384         quad return beat (section 3)
``m_axi_*``        both      --          AXI4 master, 256-bit data, 40-bit address (section 4)
``psel`` ...       both      --          APB slave, 32-bit (section 12)
``irq``            out       1           interrupt, active high, level
``sb_out``         out       71          this instance's sideband bundle (section 9)
``sb_in``          in        4 x 71      every instance's bundle, instance 0 lowest
================== ========= =========== ==========================================

2 Triangle Input
================

2.1 Beats
---------

The geometry pipeline sends one triangle per beat. A beat with ``tuser`` low
is a triangle. A beat with ``tuser`` high is a sequence marker M, which
carries only a sequence number and means that no further triangle below M
comes to this instance. ``tlast`` on either kind ends the instance's frame.
The triangle beat layout is given below. Vertex coordinates are signed 16.8
fixed point (two's complement, 1/256 pixel), and depth is 24-bit unorm.

========== ========= ==========================================
Bits       Field     Description
========== ========= ==========================================
23:0       v0.x      vertex 0 x, signed 16.8
47:24      v0.y      vertex 0 y, signed 16.8, y grows downwards
71:48      v0.z      vertex 0 depth, unorm24
143:72     v1        vertex 1, same layout
215:144    v2        vertex 2, same layout
247:216    seq       global sequence number
255:248    state     state handle
========== ========= ==========================================

A marker beat carries its sequence number in bits 247:216. Its other bits are
ignored.

2.2 Sequence rules
------------------

Sequence numbers increase strictly within one instance's stream and are
unique across instances. The four streams are independent, so a stalled
instance never holds back another instance's stream. A triangle whose
sequence number is not above the previous triangle or marker of the same
frame, or whose state handle is not below the job's state entry count, is
dropped, counted, and sets the input error status. The geometry pipeline must
send a marker to an instance whose next triangle lies more than W sequence
numbers beyond the last triangle it sent there (section 10.3).

3 Quad Streams
==============

3.1 Dispatch
------------

A quad is the 2x2 pixel group at quad position (qx, qy) of tile (tx, ty),
covering pixels x = 32 tx + 2 qx + i and y = 32 ty + 2 qy + j for pixel
index p = 2 j + i. Bit 4 p + s of the sample mask is sample s of pixel p. The
dispatch beat is given below. Bits 95:89 are zero.

========== ========= ==========================================
Bits       Field     Description
========== ========= ==========================================
7:0        tag       quad tag, unique among quads in flight
39:8       seq       sequence number of the triangle
47:40      state     state handle
55:48      tx        tile x
63:56      ty        tile y
67:64      qx        quad x in the tile
71:68      qy        quad y in the tile
87:72      mask      sample mask, nonzero
88         front     1 when the triangle is front facing
========== ========= ==========================================

3.2 Return
----------

The shader returns every dispatched quad exactly once, in any order. The
return beat is given below. Bits 383:364 are ignored.

========== ========= ==========================================
Bits       Field     Description
========== ========= ==========================================
255:0      color     pixel p color at 64 p, RGBA16F, R in the lowest 16 bits
351:256    depth     pixel p depth at 256 + 24 p, unorm24, used when the state writes depth
355:352    discard   bit p discards pixel p
363:356    tag       tag of the dispatched quad
========== ========= ==========================================

``s_ret_tready`` is never low for ordering. It is low only in reset and for
at most one cycle after a return beat with a tag not in flight. Such a beat
is dropped, counted and sets the return error status.

4 Memory Master
===============

4.1 Transactions
----------------

The AXI4 master uses INCR bursts of one to four 32-byte beats (``ARSIZE`` and
``AWSIZE`` 5), aligned so that no burst crosses a 128-byte boundary. At most
64 reads are outstanding. The ID is the traffic class of the table below, so
responses of one class return in order.

===== =============== ========= ==============================================
ID    Class           Direction Traffic
===== =============== ========= ==============================================
0     control         read      job descriptor, state table, free ring
1     render fetch    read      touched bitmaps, tile records, list and primitive blocks
2     tile load       read      color samples and D24S8 on load
3     bin read        read      tile record re-miss
4     bin write       write     primitive blocks, list blocks, tile records, bitmaps
5     tile store      write     resolved rows, color samples and D24S8
===== =============== ========= ==============================================

4.2 Ordering at one address
---------------------------

A read is issued only when its class has buffer space for the whole burst, so
``RREADY`` is high whenever ``RVALID`` is. A write address is issued only when
the write's data is ready. A bin read never overtakes a bin write to the same
address: a tile record that has been written back is read again only after
its B response. Outside that rule the block never reads an address that it
has a write outstanding to within the same phase, and a reader in another
instance sees writes of a phase only after the barrier that ends it
(section 9), because a barrier is passed only after every write of the phase
has its B response. Two writes to one address within one phase do not occur
except for tile records, whose later write is issued only after the earlier
one has its B response.

An SLVERR or DECERR response on any channel aborts the job (section 11).

5 Memory Formats
================

All multi-byte fields are little endian. A block number is a byte address
shifted right by 7, so blocks lie below 2^39 bytes.

5.1 Primitive block
-------------------

Surviving triangles are packed into 128-byte primitive blocks in the
instance's primitive region. A block holds up to eight triangles and up to
ten distinct vertices. A vertex equal in x, y and z to a vertex already in
the open block is not stored again. A block closes when the next triangle
would need a ninth triangle slot or an eleventh vertex. A triangle is stored
with its vertices in input order. The layout is given below.

========= ======== ==============================================
Bytes     Field    Description
========= ======== ==============================================
0         count    triangles in the block, 1 to 8
1         verts    vertices in the block, 1 to 10
3:2       --       zero
35:4      tri[8]   triangle words (below), slot k at 4 + 4 k
125:36    vtx[10]  vertex k at 36 + 9 k: x (3 bytes), y (3), z (3)
127:126   --       zero
========= ======== ==============================================

A triangle word holds the state handle in bits 7:0, the front-facing flag in
bit 8, and the local indices of vertices 0, 1 and 2 in bits 12:9, 16:13 and
20:17. Bits 31:21 are zero. Unused slots are zero.

The primitive reference of a triangle is the block index within the region
shifted left by 3, plus the slot. References increase along the stream. The
region is a linear array of ``prim_blocks`` blocks from ``prim_base``, used
from the start in each epoch.

5.2 List block and entries
--------------------------

Each tile list is a chain of 128-byte list blocks. Bytes 123:0 hold entries
and bytes 127:124 the block number of the next block, written when the next
block is allocated. An entry is the variable-length delta of the sequence
number followed by the variable-length delta of the primitive reference,
both against the previous entry of the same list. The first entry of a list
takes its deltas against a sequence number of -1 (so its sequence delta is at
least 1) and a reference of 0. A variable-length value is stored seven bits
per byte, least significant group first, with bit 7 set on every byte but
the last. An entry never straddles two blocks. When the next entry does not
fit in the remaining bytes of a block, the rest of the block is filled with
zero bytes and the entry starts the next block. A zero byte where an entry
would start therefore means that the list continues in the next block.

5.3 Tile record
---------------

Each binner keeps a 32-byte record per tile at ``rec_base + 32 t``, where
t = 256 ty + tx. A record is valid only for a tile whose touched bit is set.
The layout is given below.

========= ========== ==============================================
Bytes     Field      Description
========= ========== ==============================================
3:0       head       block number of the first list block
7:4       tail       block number of the last list block
9:8       offset     bytes used in the last block, 1 to 124
11:10     --         zero
15:12     last_seq   sequence number of the last entry
19:16     last_ref   primitive reference of the last entry
23:20     count      entries in the list
31:24     --         zero
========= ========== ==============================================

5.4 Touched bitmap
------------------

At the end of each binning phase every binner writes a bitmap of the tiles it
touched in that phase, arranged by owning instance. The area at ``bmp_base``
is 8 KB. With n active instances the part of owner k starts at byte
k x 8192 / n and holds one bit per tile owned by k, in that owner's tile
order (section 8.1), bit i of byte b being tile 8 b + i. A binner that touched
no tile in a phase writes a bitmap of zeros.

5.5 Free ring
-------------

Each instance owns a free ring of ``ring_size`` entries (a power of two, at
least 64) at ``ring_addr``. An entry is a 32-bit block number of a 128-byte
list block. The driver fills the ring before the job. The ring is full at job
start, and the hardware keeps its consumer and producer indices. List blocks
are taken from the consumer index. At the end of each render phase every
block taken in the epoch is released by moving the producer index, so the
hardware never writes the ring. Taking a block when the ring is empty is the
out-of-memory error.

5.6 Surfaces
------------

The resolved color surface is linear, at ``color_addr`` with ``color_pitch``
bytes per row. RGBA8 pixels take 4 bytes (R first) and RGBA16F pixels 8
bytes (R first, fp16 each). ``color_addr`` and ``color_pitch`` are multiples
of 256. Rows of an edge tile are clipped at the render target, and no byte
outside the target is written.

The color sample surface at ``samp_addr`` and the D24S8 surface at
``zs_addr`` hold one block per tile, at tile index t = 256 ty + tx times the
tile's size: 16 KB for RGBA8 samples and for D24S8, 32 KB for RGBA16F
samples. Within a tile, sample s of pixel (x, y) in tile coordinates is at
element 4 (32 y + x) + s. A color element is the sample in the target's
format. A D24S8 element is a 32-bit word with depth in bits 23:0 and stencil
in bits 31:24.

6 Job Descriptor
================

A job starts with an APB write of the descriptor address. The descriptor is
384 bytes, aligned to 128 bytes. Its layout is given below.

========= ========== ==============================================
Offset    Field      Description
========= ========== ==============================================
0x000     width      u16, render target width in pixels, 1 to 8192
0x002     height     u16, render target height in pixels, 1 to 8192
0x004     format     u8, 0 RGBA8, 1 RGBA16F
0x005     flags      u8, bit 0 color load, bit 1 D24S8 load, bit 2 store resolved color, bit 3 store color samples, bit 4 store D24S8
0x006     insts      u8, active instances: 1, 2 or 4
0x007     --         zero
0x008     clear      u64, clear color as a sample in the target's format (RGBA8 in the low 32 bits)
0x010     zclear     u32, clear depth in bits 23:0
0x014     sclear     u8, clear stencil
0x018     window     u32, run-ahead window W, at least 1
0x020     color_addr u64, resolved color surface
0x028     pitch      u32, resolved color row pitch in bytes
0x030     samp_addr  u64, color sample surface
0x038     zs_addr    u64, D24S8 surface
0x040     st_addr    u64, state table, 32 bytes per entry
0x048     st_count   u16, state entries, 1 to 256
0x080     inst[4]    64 bytes per instance, instance i at 0x080 + 64 i (below)
========= ========== ==============================================

The per-instance part is given below.

========= ============ ==============================================
Offset    Field        Description
========= ============ ==============================================
+0x00     ring_addr    u64, free ring base
+0x08     ring_size    u32, free ring entries, power of two, at least 64
+0x0C     list_wm      u32, list block watermark
+0x10     prim_base    u64, primitive region base
+0x18     prim_blocks  u32, primitive region size in blocks
+0x1C     prim_wm      u32, primitive block watermark
+0x20     rec_base     u64, tile record array (2 MB)
+0x28     bmp_base     u64, touched bitmap area (8 KB)
========= ============ ==============================================

7 State Table Entry
===================

Each state entry is 32 bytes, bit n of the entry being bit n mod 8 of byte
n / 8. Scissor coordinates are in pixels, x0 and y0 inclusive and x1 and y1
exclusive. The layout is given below.

========= ============ ==============================================
Bits      Field        Description
========= ============ ==============================================
1:0       cull         0 none, 1 back, 2 front, 3 both
2         front_cw     1: front facing when the doubled area is positive
3         scissor_en   scissor test enable
17:4      sx0          scissor x0
31:18     sy0          scissor y0
45:32     sx1          scissor x1
59:46     sy1          scissor y1
60        ztest        depth test enable
63:61     zfunc        depth compare (section 10.6)
64        zwrite       depth write enable
65        sten         stencil test enable
101:66    sfront       front stencil face (below)
137:102   sback        back stencil face (below)
138       discard      shader may discard
139       zout         shader writes depth
140       blend_en     blend enable
144:141   srcc         source color factor (section 10.7)
148:145   dstc         destination color factor
151:149   opc          color operation
155:152   srca         source alpha factor
159:156   dsta         destination alpha factor
162:160   opa          alpha operation
166:163   wmask        write mask, bit 0 R to bit 3 A
175:167   --           zero
239:176   constant     blend constant color, RGBA16F, R lowest
255:240   --           zero
========= ============ ==============================================

A stencil face is 36 bits: compare function in bits 2:0, reference in 10:3,
read mask in 18:11, write mask in 26:19, and the fail, depth-fail and pass
operations in 29:27, 32:30 and 35:33.

8 Tile Ownership and Order
==========================

8.1 Owner and order
-------------------

With four instances the owner of tile (tx, ty) is (tx mod 2) + 2 (ty mod 2),
and owner k's tiles are (2 i + (k mod 2), 2 j + k / 2) in the order
128 j + i. With two instances the owner is (tx + ty) mod 2, and the owner's
tiles are taken in the order 128 ty + tx / 2. With one instance every tile
belongs to it, in the order 256 ty + tx. Only tiles inside the render target
are rendered.

9 Sideband
==========

Each instance drives a registered bundle on ``sb_out`` and reads the bundles
of every instance on ``sb_in``, its own included, so every instance sees the
same values in the same cycle. The bundle layout is given below.

========= ============ ==============================================
Bits      Field        Description
========= ============ ==============================================
1:0       phase        barrier counter, incremented at each barrier
2         stop         stop request, held until the release
3         abort        job abort
4         frozen       binning frozen for a partial render
5         ended        the frame's input has ended
6         active       this instance takes part in the job
38:7      cutp         one above the last accepted triangle
70:39     winp         lowest sequence number this instance may still bin
========= ============ ==============================================

10 Numeric Definitions
======================

10.1 Area, facing and culling
-----------------------------

All geometry is exact integer arithmetic on coordinates in 1/256 pixel. The
doubled signed area of a triangle is
``area2 = (x1 - x0)(y2 - y0) - (x2 - x0)(y1 - y0)``. With y growing
downwards a positive area is clockwise on screen. The triangle is front
facing when ``area2 > 0`` and ``front_cw`` is 1, or when ``area2 < 0`` and
``front_cw`` is 0. A triangle is culled when ``area2`` is zero, when the cull
mode removes its facing, or when its pixel box (below) is empty.

The pixel box is the intersection of the vertex box
``[floor(min x / 256), floor(max x / 256)]`` (likewise in y) with the render
target ``[0, width - 1]`` and, when ``scissor_en`` is set, with the scissor
``[sx0, sx1 - 1]``. The tile box is the pixel box shifted right by 5.

10.2 Edge functions and fill rule
---------------------------------

Before the edge functions are formed, a triangle with ``area2 < 0`` has
vertices 1 and 2 exchanged, so that ``area2 > 0``. For the edge from vertex a
to vertex b the edge function is ``E(x, y) = A x + B y + C`` with
``A = ya - yb``, ``B = xb - xa`` and ``C = xa yb - xb ya``. Edge 0 runs from
vertex 1 to vertex 2, edge 1 from vertex 2 to vertex 0, edge 2 from vertex 0
to vertex 1, so every edge function is positive inside. An edge is top-left
when ``A > 0``, or ``A = 0`` and ``B > 0``. The biased edge function is
``E' = E`` on a top-left edge and ``E' = E - 1`` otherwise. A sample at
(x, y) is covered when ``E'(x, y) >= 0`` for all three edges and the sample's
pixel lies inside the pixel box. Because no value is rounded, a sample on an
edge shared by two triangles of opposite orientation around it is covered by
exactly one of them.

10.3 Sample positions
---------------------

Sample s of pixel (px, py) lies at (256 px + 16 sx, 256 py + 16 sy) in
1/256 pixel, with (sx, sy) equal to (6, 2), (14, 6), (2, 10) and (10, 14) for
s = 0 to 3.

10.4 Binning predicate
----------------------

A tile (tx, ty) is listed for a triangle when it lies inside the tile box and
every biased edge function is non-negative at the tile's sample-extent
corner for that edge. The sample extent of a tile is the rectangle from
x = 8192 tx + 32 to x = 8192 tx + 8160 and from y = 8192 ty + 32 to
y = 8192 ty + 8160, which holds every sample position of the tile. The corner
for an edge is the one that maximizes E: the larger x when ``A > 0`` and the
smaller x otherwise, the larger y when ``B > 0`` and the smaller y otherwise.
The predicate is conservative: every tile with a covered sample is listed,
and a listed tile may have none. The reference model builds its tile sets
with the same predicate.

11 Errors, Reset and Abort
==========================

11.1 Errors
-----------

The table below gives each error and the block's action. Every error sets a
bit in the error status and raises ``irq`` when its interrupt is enabled
(section 12).

=============================================== ==================================================
Error                                           Action
=============================================== ==================================================
AXI SLVERR or DECERR on any channel             class, address and response captured; job aborted on every instance
out of list or primitive blocks                 out-of-memory status; job aborted on every instance
triangle sequence number not increasing         triangle dropped and counted
triangle state handle at or above the count     triangle dropped and counted
nonzero discard mask for a non-discarding state color write of the quad suppressed, counted
return with a tag not in flight                 beat dropped and counted
APB access to an unmapped address               PSLVERR, no other effect
=============================================== ==================================================

11.2 Reset
----------

``rst_n`` resets the whole instance. The AXI interconnect is reset with it,
so transactions outstanding at reset are abandoned and their responses never
arrive. While ``rst_n`` is low and for two cycles after it rises,
``s_tri_tready``, ``s_ret_tready``, ``m_quad_tvalid``, every AXI valid,
``pready`` and ``irq`` are low, and ``sb_out`` is zero. The first APB access
may start in the first cycle after that. Registers return to their reset
values, the state tables must be written again by the next job, and no job
is active.

11.3 Abort
----------

An abort is raised by software, by an AXI error response or by out of
memory, and is broadcast on the sideband, so every active instance aborts.
Each instance stops issuing new AXI transactions and waits for every
outstanding response, stops dispatching quads and accepts and drops every
quad still at the shader, and drops triangle input up to and including the
frame's TLAST unless that was already accepted. It then resets its job state,
releases every barrier, sets abort done in the status and raises its
interrupt. A job start before abort done is refused with an error status.
After abort done a new job may start in the next cycle.
