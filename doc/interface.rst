=======================================
Quamash-TBR Interface Specification
=======================================

1 Ports
=======

Quamash-TBR has one clock and one reset. Every port is synchronous to ``clk``.
``rst_n`` is asserted asynchronously and released synchronously inside the
block. While the block is in reset every ready output is low and no valid
output is asserted. The block still behaves as in reset in the cycle in
which ``rst_n`` is first high and in the two cycles after it (section 11.2).
The ports are listed below.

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
``m_axi_*``        both      --          AXI4 master, 256-bit data, 40-bit address, 4-bit ID (section 4)
``psel`` ...       both      --          APB slave, 32-bit data, 12-bit address (section 12)
``irq``            out       1           interrupt, active high, level
``sb_out``         out       79          this instance's sideband bundle (section 9)
``sb_in``          in        4 x 79      every instance's bundle, instance 0 lowest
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
dropped and sets ERR.DROP. The geometry pipeline must send a marker to an
instance whose next triangle lies more than W sequence numbers beyond the
last triangle it sent there (section 9.2).

2.3 Acceptance
--------------

``s_tri_tready`` is low in reset, before the job starts and after the beat
with ``tlast`` has been taken, so beats of the next frame wait at the port
until the next job starts. Between these points the block takes one beat per
clock into a two-beat input buffer. Taking a beat is not yet accepting it.
The beat at the head of the buffer is handled in stream order by the rules
below, and a beat that may not be accepted yet stays at the head and holds
back the beats behind it.

The rules at the head are listed below in order of precedence.

==== ===================================================== ===========================================
Rule Condition                                             Action
==== ===================================================== ===========================================
1    a cut S is in force and the beat's sequence number    ``CUT_END`` is sent, and the beat stays at
     is at or above S                                      the head until binning resumes
2    the sequence number is not above the last triangle    the beat is dropped with cause 1
     or marker accepted in this frame
3    a triangle whose state handle is not below            the beat is dropped with cause 2
     ``st_count``
4    a marker                                              accepted, except while binning is frozen
                                                           and no cut is in force
5    a triangle                                            accepted when its sequence number is below
                                                           the window limit and binning is not frozen,
                                                           or when a cut is in force
==== ===================================================== ===========================================

The first beat of a frame is never dropped for its sequence number. A
dropped beat does not become the reference for the next comparison, so the
progress published to the other instances never moves backwards. A triangle
must not carry the sequence number 2^32 - 1, because neither the window
limit nor the cut can exceed it and the triangle would never be accepted.

A dropped beat that carries ``tlast`` still ends the frame. Every drop sets
ERR.DROP, and ERR.DROP_CAUSE holds the cause of the last one. The causes are
given below.

===== ==========================================================
Cause Meaning
===== ==========================================================
1     sequence number not above the previous accepted triangle or marker
2     state handle not below the job's state entry count
===== ==========================================================

After an abort the block takes and discards beats up to and including the
beat with ``tlast``, with ``s_tri_tready`` high throughout. When that beat
had already been taken before the abort, nothing further is taken. Beats
discarded by an abort are not handled by the rules above and set no error
status.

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
is dropped and sets ERR.STRAY.

3.3 Blend latency
-----------------

Quads at the same tile and quad position overlap. They are blended in
dispatch order, and each is blended on top of the result of the quads
dispatched before it. An earlier overlapping quad is therefore pending from
its dispatch until its color-slot write. A quad with no sample to write,
because every covered sample was discarded or failed the late test, is
pending until its retire handshake on ``or_rt`` instead (qm_order Dispatch
and Ordered Retire, section 3.4).

A returned quad with no earlier overlapping quad pending is blended within
12 cycles. The cycles are counted from the clock edge of its return handshake
on ``s_ret`` to the edge at which ``bl_obs_write_valid`` is high with its tag
on ``bl_obs_write_tag`` (qm_top Instance Top Level, section 7). A quad with
no sample to write is timed to the same pulse. A quad whose tile is not yet
bound to a color slot at its return waits for the binding (Design
Description, section 2.6), and it is measured apart.

4 Memory Master
===============

4.1 Transactions
----------------

The AXI4 master uses INCR bursts of one to four 32-byte beats (``ARSIZE`` and
``AWSIZE`` 5), aligned so that no burst crosses a 128-byte boundary. At most
64 reads are outstanding, and the render-fetch class alone can use all 64.
The ID is the traffic class of the table below, so responses of one class
return in order.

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
address. A tile record that has been written back is therefore read again
only after its B response. Outside that rule the block never reads an
address that it has a write outstanding to within the same phase, and a
reader in another instance sees writes of a phase only after the barrier
that ends it (section 9), because a barrier is passed only after every write of the phase
has its B response. Two writes to one address within one phase do not occur
except for tile records, whose later write is issued only after the earlier
one has its B response.

An SLVERR or DECERR response on any channel aborts the job (section 11).

4.3 Tile store order
--------------------

The tile stores of an instance (ID 5) are resolved rows, color samples and
D24S8, at the surfaces of section 5.6. Tiles are counted in the order in
which they complete within one render. That is the order of section 8.1,
with the untouched tiles of the last render taken first, unless a tile still
waits for a quad when a later tile completes. A quad is waited for until its
retire handshake (section 3.3), so a tile can complete well after the return
of its last quad. Every rule below holds at any write response latency.

==== ==========================================================================
Rule Order of tile store bursts
==== ==========================================================================
1    Bursts of one kind are issued in the order in which tiles are counted.
2    Every store burst of the n-th tile is issued before the first store burst
     of tile n + 2.
3    Before the last store burst of the n-th tile, no more bursts of later
     tiles are issued than tile n + 1 has of the two kinds other than that of
     the last burst.
==== ==========================================================================

The resolved rows of a tile can therefore be issued ahead of the sample and
D24S8 stores of the tile before it. A render's stores all have their B
responses before its end-of-render barrier (section 9.4), so stores of two
renders are never mixed.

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
125:36    vtx[10]  vertex k at 36 + 9 k, with x, y and z of 3 bytes each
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
start, and the hardware keeps its consumer and producer indices. At every job
start the consumer index is set to entry 0 and the producer index one whole
ring ahead of it, whatever indices the job before left, whether it completed
or aborted. List blocks are taken from the consumer index. At the end of each
render phase every block taken in the epoch is released by moving the
producer index, so the hardware never writes the ring. Taking a block when
the ring is empty is the out-of-memory error.

The N list blocks taken by a completed job, N being CNT_LIST_BLOCKS at job
done, are the block numbers held in entries 0 to N - 1, each index taken
modulo ``ring_size``, because the blocks of each epoch follow those of the
epoch before (section 5.7). Which list receives which of these blocks is not
specified.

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

5.7 List writes
---------------

A list block is written in pieces with byte strobes, and no byte of a block is
written twice in a phase. Pieces of one block can share a burst address while
an earlier piece still waits for its B response, because their strobes never
overlap. This is the only case of two bin writes to one address in a phase
besides tile records. A piece is one burst of the beats that hold its bytes
and never crosses the block.

When a block closes, the rest of its entry area (up to byte 123) is written as
zero and the next block number is written to bytes 127:124 in the same burst.
In the last block of a list the bytes at and above the record's ``offset`` are
not written and are undefined. A reader must stop at ``offset`` in the
``tail`` block. The ``offset`` field is 16 bits wide and bytes 11:10 and
31:24 of a record are written as zero.

A tile record is written when its tile leaves the tail cache and at the end of
each binning phase. It is read back only on a re-miss of a tile whose record
write has its B response, as one 32-byte beat on the bin read class. A record
is therefore written several times in a phase, each write after the B
response of the one before.

The touched bitmap is written in full (8 KB, 64 bursts of 128 bytes) at the
end of every binning phase, also when it is all zeros.

The free ring must start on a 128-byte boundary. Ring entries are read 32 at a
time in aligned 128-byte bursts. A burst may include entries at or beyond the
producer index, which are read but not taken. The unit keeps the free count
(producer minus consumer) and the count taken in the epoch. A release adds the
count taken to the free count, so the ring is full at the start of each epoch
and the blocks of an epoch are the ring entries that follow those of the epoch
before. ``lw_ts_stop_req`` is high while the free count is below
``list_wm``. ``lw_ts_oom`` rises when a block is needed and none is free, and
it stays high until the abort.

6 Job Descriptor
================

A job starts with an APB write of the descriptor address and the instance
count (section 12.2). The descriptor is 384 bytes, aligned to 128 bytes. Its
layout is given below.

========= ========== ==============================================
Offset    Field      Description
========= ========== ==============================================
0x000     width      u16, render target width in pixels, 1 to 8192
0x002     height     u16, render target height in pixels, 1 to 8192
0x004     format     u8, 0 RGBA8, 1 RGBA16F
0x005     flags      u8, bit 0 color load, bit 1 D24S8 load, bit 2 store resolved color, bit 3 store color samples, bit 4 store D24S8
0x006     insts      u8, active instances: 1, 2 or 4, equal to DESC_LO.INSTS
0x007     --         zero
0x008     clear      u64, clear color as a sample in the target's format (RGBA8 in the low 32 bits)
0x010     zclear     u32, clear depth in bits 23:0
0x014     sclear     u8, clear stencil
0x018     window     u32, run-ahead window W, at least 1
0x020     color_addr u64, resolved color surface
0x028     pitch      u32, resolved color row pitch in bytes
0x030     samp_addr  u64, color sample surface, a multiple of 128
0x038     zs_addr    u64, D24S8 surface, a multiple of 128
0x040     st_addr    u64, state table, 32 bytes per entry, a multiple of 32
0x048     st_count   u16, state entries, 1 to 256
0x080     inst[4]    64 bytes per instance, instance i at 0x080 + 64 i (below)
========= ========== ==============================================

A partial render (section 9.4) stores the color samples and D24S8 of every
tile it renders at ``samp_addr`` and ``zs_addr``, whatever the flags, and
every later render of the job loads them for that tile. Both addresses must
therefore be valid in every job that can take a partial render.

The per-instance part is given below.

========= ============ ==============================================
Offset    Field        Description
========= ============ ==============================================
+0x00     ring_addr    u64, free ring base
+0x08     ring_size    u32, free ring entries, power of two, at least 64
+0x0C     list_wm      u32, list block watermark
+0x10     prim_base    u64, primitive region base, a multiple of 128
+0x18     prim_blocks  u32, primitive region size in blocks
+0x1C     prim_wm      u32, primitive block watermark
+0x20     rec_base     u64, tile record array (2 MB), a multiple of 32
+0x28     bmp_base     u64, touched bitmap area (8 KB), a multiple of 128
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
2         front_cw     when set, front facing means a positive doubled area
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
151:149   opc          color operation (section 10.7)
155:152   srca         source alpha factor
159:156   dsta         destination alpha factor
162:160   opa          alpha operation (section 10.7)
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
3         abort        abort of a started job
4         frozen       binning frozen for a partial render
5         ended        the frame's input has ended
6         active       this instance takes part in the job
38:7      cutp         one above the last accepted triangle
70:39     winp         lowest sequence number this instance may still bin
74:71     owe          bit i set while instance i has not yet taken part in this instance's aborted job
78:75     tag          DESC_LO.TAG of this instance's last job start
========= ============ ==============================================

9.1 Instances and bundle values
-------------------------------

With n active instances (1, 2 or 4 from the descriptor) the instances 0 to
n - 1 take part in the job and the bundles of the others are ignored. Every
field of a bundle is a flop, so each field below changes one cycle after the
event that sets it, and all instances read the same values in the same cycle.
The fields are driven as listed below.

========= ==============================================================
Field     Value
========= ==============================================================
phase     0 at job start, incremented at each barrier the instance reaches, 0 after the job
stop      set while binning when the instance's list or primitive blocks fall below a watermark, cleared by the release
abort     the instance's own abort of a started job, high until every unit is idle
frozen    set when the instance has frozen its input for a cut, or waits at its end-of-binning barrier, cleared when that barrier is passed
ended     the instance's input has ended (frame TLAST accepted)
active    rises in the cycle after STATUS.FETCH falls, once the descriptor and state table have been read, and falls when the job ends or is aborted
cutp      one above the last triangle accepted
winp      the largest of cutp, the last marker, and the sequence number of a triangle with a valid state handle waiting at the input
owe       the active instances noted since job start and not yet seen to take part (section 9.5), zero while a job is started and not aborting
tag       DESC_LO.TAG of the last job start, 0 after reset
========= ==============================================================

The acceptance of a triangle at the head of the input buffer (section 2.3)
passes one register of the input stage before the bundle flop, so a triangle
accepted in cycle c shows in ``cutp`` from cycle c + 2, and a triangle that
waits at the head in cycle c shows as ``winp`` in cycle c + 2.

An active instance that does not yet show ``active`` (its job has not
started) holds back every barrier and every cut, and counts as progress 0 in
the window limit.

Each instance registers the bundles of ``sb_in`` as they enter. It passes a
barrier or takes a cut only when the condition holds in the bundles of two
consecutive cycles, and it takes the barrier kind and the cut value from the
first of them. Its window limit is the smaller of the limits of two
consecutive cycles. A bundle sampled in the cycle in which its instance is
reset can be a mix of its old values and zero (section 11.2), and the next
one is zero, so no single sample can pass a barrier, take a cut or raise a
limit. The stop, the freeze and the abort act on the bundles of one cycle.

9.2 Binning and the window
--------------------------

An instance accepts a triangle only when its sequence number is below the
limit L = min(winp) + W, where the minimum runs over the active instances
that have not ended and W is the descriptor's window. L saturates at
2^32 - 1, and it is 2^32 - 1 when every active instance has ended. With
L(t) the limit of the bundles of cycle t, the instance drives the limit
min(L(t - 3), L(t - 4)) in cycle t, so a fall of L reaches the binner three
cycles after the sideband and a rise four cycles after it. Because winp never
decreases within a job, the driven limit is never above the exact one.

9.3 Stop, freeze and cut
------------------------

With F the free count of the ring and P the primitive blocks of the epoch
not yet opened, an instance raises ``stop`` while F is below ``list_wm`` or P
is below ``prim_wm``. Its own input is held by counts of the blocks that its
accepted triangles can still take, so at any freeze its triangles in flight
take at most the need of one triangle out of the watermark (section 10.9). A triangle is counted from the cycle after its acceptance. On the
list side it counts (tx1 - tx0 + 1) (ty1 - ty0 + 1) blocks, the tiles of its
vertex box clamped to the target, until qm_list_wr takes the last beat of
the triangle, and from then each of its entries still in qm_list_wr counts
one block until it is placed. On the primitive side the n triangles that do
not yet have a slot in a primitive block count n / 3 blocks, rounded up.
Outside a cut the instance accepts a triangle only while F - ``list_wm``
covers the list count and P - ``prim_wm`` the primitive count. A triangle
held by a count waits at the input until the triangles in flight are placed,
and then goes in or, once the blocks left fall below the watermark, waits for
the cut. A count falls up to four cycles after the event that ends it.

A stop request is raised only while the instance is binning, that is between
job start or resume and the increment of its end-of-binning barrier. It is
held until the release. The release returns every block of the epoch, and a
stop can be raised again from the second cycle after the release pulse. A
frame can therefore take any number of partial renders.

The cut is taken as follows.

1. In the cycle after any active bundle shows ``stop``, every binning
   instance freezes its input. It completes the triangle in progress and then
   shows ``frozen``. An instance that waits at its end-of-binning barrier
   shows ``frozen`` already.
2. With t the first cycle such that every active bundle shows ``active``
   and ``frozen`` in both cycles t and t + 1, every binning instance takes
   the cut S in cycle t + 2. S is the largest ``cutp`` of all active bundles
   in cycle t, ended instances included. Every cutp is constant while all
   instances are frozen, so every instance takes the same S. The cut is
   driven from cycle t + 3.
3. The instance bins its triangles below S. It stops at the first triangle or
   marker at or above S, which stays at the input, and sends ``CUT_END``, or
   it reaches its TLAST and sends ``FRAME_END``. Freeze and cut stay in force
   until the resume, and the cut takes precedence over the freeze.

An instance that has already sent ``FRAME_END`` ignores the cut.

9.4 Barriers
------------

An instance reaches its end-of-binning barrier when qm_list_wr reports that
the ``CUT_END`` or ``FRAME_END`` has been flushed and every binning write has
its B response. It reaches its end-of-render barrier when it has rendered all
its tiles and every tile store has its B response. In both cases it
increments its phase counter and waits.

A waiting instance passes the barrier in cycle t + 2, where t is the first
cycle such that every active bundle shows ``active`` and a phase equal to its
own in both cycles t and t + 1. All active instances therefore pass in the
same cycle, two cycles after the last of them shows its phase. An
end-of-binning barrier is a partial one when any active bundle shows ``stop``
in cycle t and at least one active bundle does not show ``ended`` in cycle t,
and a final one otherwise. A stop raised after every instance has ended is
dropped at the final render, because nothing is left to bin. No stop can be
raised while all instances wait, so every instance takes the same kind. The
render phase starts in the next cycle.

The events after a passed barrier are listed below, with the cycle of the
pass as p.

================================ ======================================================
Barrier                          Events
================================ ======================================================
end of binning, partial          partial render from p + 1, every rendered tile stored
end of binning, final            final render from p + 1
end of render after a partial    ``ts_bin_release`` at p + 1, stop, freeze and cut cleared at p + 1, ``ts_pi_resume`` at p + 2
end of render after a final      job done, phase 0 and ``active`` low, all at p + 1
================================ ======================================================

On the resume an instance whose input has ended sends ``FRAME_END`` again,
writes an empty touched bitmap and returns to its end-of-binning barrier.
The others continue from the item left at their input.

9.5 Abort
---------

A job is started on an instance from the write of DESC_LO that starts it
until it completes or its abort ends. An abort of a started job (software,
an error response, out of memory, a refused descriptor) shows in the
instance's bundle. Every other instance with a started job that sees an
active instance show ``abort`` requests an abort of its own, so the job is
aborted everywhere. An aborted instance returns to idle with phase 0, clears
stop, frozen and cut, and drops ``active``. An abort of an instance without a
started job completes alone and is not shown on the sideband.

Software starts the instances of a job one after the other, so an instance
can be started after another instance of the job has aborted and ended. The
``owe`` field keeps such an abort in view. From its job start on, each
instance notes the other active instances. A noted instance is cleared once
it has taken part in the job, that is, once its bundle shows ``active``,
``abort``, or the owe bit of the noting instance under the same ``tag``. The
instances still noted are shown in ``owe`` while the instance has no started
job or aborts, until its next job start. A completed job has seen every
instance active and leaves no owe bit.

An instance whose job is started but does not yet show ``active`` aborts when
an active instance shows ``abort``, or shows its owe bit under the ``tag`` of
its own job. The instance count comes with DESC_LO (section 12.2), so the
active instances are known from the first cycle. The instance issues no
further descriptor or state table reads, waits for the reads outstanding,
drops its triangle input up to and including the frame's TLAST and sets
ERR.REMOTE, STATUS.ABORT_DONE and IRQ_STATUS.ABORT. Its job does not start,
and a write of DESC_LO before abort done sets ERR.REFUSED. The instances that
owe it count as having taken part, because each of them has already started
this job. Its own owe bits are therefore exactly the instances not yet
started.

A write of DESC_LO that would start a job with tag T is refused in either of
the two cases below, because the instance cannot tell a new job from a late
start of the aborted one.

1. The bundle of another instance shows any owe bit under tag T in each of
   the two cycles before the write, for this instance or for another one.
2. The owe bits of this instance are nonzero and were noted under tag T,
   that is, it aborted a job with tag T in which some instances never took
   part.

A refused start sets ERR.TAG and IRQ_STATUS.ERROR, and raises ``irq`` when
that interrupt is enabled. STATUS.BUSY stays low, STATUS.ABORT_DONE and
IRQ_STATUS.ABORT are not set, and the bundle does not change, so ``active``,
``abort`` and the owe bits stay as they were. A late start of an aborted job
is therefore refused at once, and every instance of the job ends in an abort
or a refused start, however late it is started.

The tag tells the owe bits of the current job from those of a job that
software gave up before starting every instance of it. An owe bit shown under
another tag neither aborts nor refuses a start, and does not count as taking
part. An instance that sees another instance show ``active`` or ``abort``
under a tag that differs from its own clears every instance it has noted,
because that instance has begun a later job.

Each instance registers the ``active``, ``abort``, ``owe`` and ``tag``
fields of ``sb_in`` as they enter. A decision that compares a tag is taken
only when its flag holds in the bundles of two consecutive cycles, and it
uses the tag of the first of them. This applies to an owe bit that aborts a
start or counts as taking part, to an instance seen in a later job, and to
the owe bits of case 1 above. An instance seen with ``active`` or ``abort``
counts as having taken part, and an ``abort`` aborts a start, on the bundle
of one cycle, because a field of a bundle sampled as its instance is reset
(section 11.2) reads 1 only when it was set. A start is therefore aborted
on an owe bit one cycle later than on an ``abort`` shown in the second of
the two cycles (section 12.4).

Only the bundles of the cycles after the write of DESC_LO that started the
instance's job count for the later-job rule and for every other decision on
that job, so a decision on two cycles rests at the earliest on the first two
cycles after the write. The owe bits of case 1 are the exception, because
they are read in the two cycles before the write. In the cycle of the write
another instance can still show ``abort`` under the tag of its previous job,
because that field falls one cycle after its STATUS.BUSY, and such a bundle
must not count as a later job.

Software must keep the two rules below, which a driver that starts every
instance of a frame and waits for all of their interrupts keeps.

1. Every active instance of a job is started with the same descriptor
   address, instance count and tag, in any order and at any time, also after
   another instance has reported an abort (such a start may be refused).
   CTRL.ABORT written to an instance without a started job has no effect on
   the job, and the instance must still be started.
2. The next job is started on any instance only when every instance of the
   current job shows STATUS.BUSY low, after job done or abort done.

Every start is then refused at once or ends in job done or abort done. Once
every instance of an aborted job has been started and has ended in abort
done, no owe bit is left, so the next job can be started on every instance
under any tag from the first cycle after the last abort done.

A driver may also stop starting the instances of a job once one of them has
reported an abort, or after a refused start, and it may keep or change the
tag from one job to the next. The owe bits that make tag T stale stay on the
bundle of the owing instance until it starts a job under another tag, and
that instance refuses T itself by case 2, so every instance of a job under T
is refused, in any order of the starts. Software that sees ERR.TAG starts the
job again under a tag that differs from that of the aborted job. No sequence
of register writes therefore leaves an instance waiting forever, except at a
barrier of a job whose other instances software never starts.

An aborting instance drops ``active`` in the second cycle of its abort. It
shows ``abort`` from the cycle after, or later while an address it has
presented waits for its AXI handshake (section 11.3). It counts as progress
0 from the cycle it drops ``active``, so the exact window limit falls then.
The window rule of section 9.2 therefore holds only up to the first cycle in
which an active instance drops ``active`` without completing. With t the
first cycle in which an active bundle shows ``abort``, every other running
instance asserts its own abort at t + 2, so it can still accept triangles up
to cycle t + 1, and its ``cutp`` can rise up to cycle t + 3. These triangles
are discarded with the job.

9.6 Properties
--------------

The protocol keeps the properties below, which a testbench can check at the
sideband and at the binning outputs.

1. The phase counters of two active instances that both show ``active`` never
   differ by two.
2. Every active instance passes each barrier in the same cycle, and all take
   the same kind.
3. At a partial end-of-binning barrier with cut S, every instance has binned
   exactly the triangles of its stream below S, over all epochs so far. At
   the final one it has binned every triangle of its stream.
4. Every instance that takes a cut takes the same value.
5. ``stop`` rises only while the instance is binning, and falls only at the
   release or an abort.
6. Four instances that raise ``stop`` in the same cycle, and a stop raised
   while another instance waits at its final barrier, both end in one partial
   render followed by binning or the final barrier, without deadlock.
7. With software that keeps the rules of section 9.5, every start is refused
   at once or ends in job done or abort done, and a job started on every
   instance after the last abort done with no error and no refused start
   completes. The same holds for a driver that gives up on instances after an
   abort and keeps or changes the tag. A job in which one start is refused
   for its tag has every start refused.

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
The predicate is conservative. Every tile with a covered sample is listed,
and a listed tile may have none. The reference model builds its tile sets
with the same predicate.

10.5 Depth plane
----------------

Every (primitive, tile) record that qm_setup sends to qm_raster carries the
three edges and a depth plane for the tile. The edges are those of section
10.2 after the exchange of vertices 1 and 2. A and B are unchanged, and the
C field holds the biased edge function E' evaluated at the tile origin
(x = 8192 tx, y = 8192 ty in 1/256 pixel). The depth plane is defined below
with integer operations only, so a reference model reproduces it bit for bit.

In what follows (xi, yi) and zi are the coordinates and the unorm24 depth of
vertex i after the exchange, A1, B1, A2 and B2 are the coefficients of edges 1
and 2, and D is ``area2``, which is positive after the exchange and never zero
for a triangle that reaches setup. The plane terms are computed in the steps
below, where floor rounds towards minus infinity.

1. ``dz1 = z1 - z0`` and ``dz2 = z2 - z0``.
2. ``NX = A1 dz1 + A2 dz2`` and ``NY = B1 dz1 + B2 dz2``.
3. ``GX = floor(2^27 NX / D)`` and ``GY = floor(2^27 NY / D)``. These are the
   depth slopes per 1/256 pixel in x and y, with 27 fraction bits.
4. ``PC = 2^27 z0 + GX (8192 tx - x0) + GY (8192 ty - y0)``, the depth at the
   tile origin with 27 fraction bits.
5. ``ZA = floor(GX / 8) mod 2^48``, ``ZB = floor(GY / 8) mod 2^48`` and
   ``ZC = floor(PC / 128) mod 2^48``. ZA and ZB are the slopes per 1/16
   pixel and ZC the depth at the tile origin, each with 20 fraction bits of a
   depth LSB.
6. ``ZMIN`` and ``ZMAX`` are the smallest and the largest of z0, z1 and z2.

NX and NY are below 2^49 in magnitude, and D lies between 1 and 2^49 - 1,
so every value fits a signed 128-bit integer. Only the low 55 bits of GX, GY and PC
affect ZA, ZB and ZC, and the hardware keeps them modulo 2^55.

qm_raster evaluates the plane for sample (sx, sy) of pixel (x, y) of tile
(tx, ty) at ``u = 16 (x - 32 tx) + sx`` and ``v = 16 (y - 32 ty) + sy``, the
offsets from the tile origin in 1/16 pixel (0 to 511). It forms
``t = (ZC + ZA u + ZB v) mod 2^48``, reads t as a signed 48-bit number, and
takes the sample depth ``z = floor((t + 2^19) / 2^20)``, limited to the range
0 to 2^24 - 1.

The sample depth is within one LSB of the exact plane value
``zs = (E0 z0 + E1 z1 + E2 z2) / D`` (unbiased edge functions at the sample)
at every covered sample of every triangle, for any vertex coordinates of the
16.8 format and any tile of a target up to 8192 x 8192. The argument follows.

- A covered sample has every E non-negative, so zs lies between 0 and
  2^24 - 1. With gx = NX / D and gy = NY / D the exact value at the sample is
  ``2^20 zs = 2^20 z(o) + 2^24 gx u + 2^24 gy v``, where z(o) is the exact
  depth at the tile origin.
- ``2^24 gx - floor(GX / 8)`` lies in [0, 1), so the ZA and ZB terms differ
  from the exact ones by less than u + v, at most 1020.
- ``2^27 gx - GX`` lies in [0, 1), and the magnitudes of 8192 tx - x0 and
  8192 ty - y0 are below 2^23 + 2^21. PC therefore differs from 2^27 z(o) by
  less than 2^24 + 2^22, and ZC differs from 2^20 z(o) by less than
  2^17 + 2^15 + 1.
- The unreduced sum ZC + ZA u + ZB v, formed before the modulo operations,
  therefore differs from 2^20 zs by less than 2^18, a quarter of an LSB. It
  lies well inside the signed 48-bit range, so t read as a signed number
  equals it, and the rounded depth is within 0.75 LSB of zs. The limit to
  the range 0 to 2^24 - 1 does not increase the distance, because zs lies in
  that range.

The bound holds whatever the slopes, because the products and sums that form
t are exact modulo 2^48. A sliver triangle can have slopes far above 2^24 per
pixel and still cover a sample at a vertex.

10.6 Depth and stencil
----------------------

The depth and stencil buffer of a tile holds one D24S8 value per sample. The
final buffer and the samples passed to the blend are those of processing
every covered sample of every primitive in sequence order, each against the
value left by the primitives before it. A primitive's samples at different
positions do not affect each other. HiZ rejection and the choice between
early and late tests never change the result.

A covered sample is tested with its depth z. This is the sample depth of
section 10.5, or, when the state's ``zout`` flag is set, the depth returned
by the shader for the sample's pixel, which is then used for all four samples
of the pixel. The face is the front face when the primitive is front facing
and the back face otherwise. The test runs in the steps below.

1. Stencil test. With ``sten`` set it passes when
   ``(ref & rmask) func (stencil & rmask)`` holds for the face's function,
   reference and read mask. With ``sten`` clear it passes.
2. Depth test. With ``ztest`` set it passes when ``z zfunc depth`` holds for
   the stored depth. With ``ztest`` clear it passes.
3. Stencil update. With ``sten`` set, the face's fail operation is applied
   when the stencil test failed, its depth-fail operation when the stencil
   test passed and the depth test failed, and its pass operation when both
   passed. The stored stencil becomes
   ``(stencil & ~wmask) | (op(stencil) & wmask)``.
4. Depth update. When both tests pass and ``ztest`` and ``zwrite`` are both
   set, the stored depth becomes z. With ``ztest`` clear the depth is never
   written.
5. The sample passes to the blend when both tests pass.

The compare functions are given below, with a the incoming value (z, or the
masked reference) and b the stored value.

============ ====== ========================
Function     Code   Passes when
============ ====== ========================
NEVER        0      never
LESS         1      a < b
EQUAL        2      a = b
LEQUAL       3      a <= b
GREATER      4      a > b
NOTEQUAL     5      a != b
GEQUAL       6      a >= b
ALWAYS       7      always
============ ====== ========================

The stencil operations are given below. Arithmetic is on 8 bits.

============= ====== ===========================================
Operation     Code   New value
============= ====== ===========================================
KEEP          0      unchanged
ZERO          1      0
REPLACE       2      the face's reference
INCR_SAT      3      stencil + 1, at most 255
DECR_SAT      4      stencil - 1, at least 0
INVERT        5      bitwise inverse
INCR_WRAP     6      stencil + 1 modulo 256
DECR_WRAP     7      stencil - 1 modulo 256
============= ====== ===========================================

When the state's ``discard`` flag is set, a pixel whose discard bit is set
in the shader's return has no effect at all. Its samples are neither
tested nor written, its stencil is not updated, and it is not blended. When
the flag is clear, the discard bits do not change the depth and stencil
result (the blend treats them as an error, section 10.7).

A tile prepared by a fast clear reads as ``zclear`` and ``sclear`` until a
sample is written. A loaded tile reads as the loaded D24S8 values.

10.7 Blend
----------

The blend combines the shader color of a sample (the source s) with the
color held in the tile (the destination d) and the blend constant c of the
state. It runs per sample and per channel, with the color factors and
operation applied to R, G and B and the alpha factors and operation applied
to A. The arithmetic depends on the target format.

RGBA16F targets are blended in IEEE 754 binary32 with round to nearest even
at every step listed below, and no other rounding:

1. s, d and c are converted from fp16 to fp32. The conversion is exact, and
   an fp16 subnormal becomes a normal fp32 value.
2. The factors are formed in fp32 from the table below. A factor written as
   1 - x is the fp32 difference of 1.0 and x, rounded once.
3. The products ``Ps = s * Fs`` and ``Pd = d * Fd`` are fp32 products, each
   rounded once.
4. The operation forms ``Ps + Pd`` (add), ``Ps - Pd`` (subtract) or
   ``Pd - Ps`` (reverse subtract) as one fp32 addition, rounded once.
5. The fp32 result is rounded once to fp16, to nearest even. A magnitude that
   rounds above 65504 becomes infinity, and small results become fp16
   subnormals or zero.

The min and max operations ignore the factors. Min gives s when s < d and d
otherwise, and max gives s when s > d and d otherwise, both compared as
values. A comparison with a NaN is false, so a NaN source gives d, and
min(+0, -0) and max(+0, -0) also give d. The chosen fp16 value is stored
unchanged unless it is a NaN.

Every input is a multiple of 2^-24 no larger than 65505 in magnitude, so no
fp32 step can overflow or produce a subnormal. Infinities follow IEEE 754
(infinity times zero and the difference of equal infinities are NaN). Zero
signs follow IEEE 754 in round to nearest (an exact zero sum is +0). A NaN
result of any operation, a NaN input included, is stored as the fp16 value
0x7E00. A reference model can use the host's fp32 arithmetic for steps 2 to
4, or softfloat's ``f16_to_f32``, ``f32_sub``, ``f32_mul``, ``f32_add`` and
``f32_to_f16``, provided NaN results are replaced by 0x7E00.

RGBA8 targets are blended in integers. The source and the constant are
first converted from fp16 to unorm8. A NaN converts to 0, a value at or
below zero to 0, and a value at or above 1.0 to 255. Any other value x
converts to x * 255 rounded to the nearest integer, ties to even. Because x
has at most 11 significant bits, x * 255 is exact before this rounding. The
destination is the stored unorm8 channel. With factors on the same 0 to 255
scale, the integer sum v is ``s * Fs + d * Fd`` (add), ``s * Fs - d * Fd``
(subtract) or ``d * Fd - s * Fs`` (reverse subtract), where a negative v is
replaced by 0. The result is ``floor((v + 127) / 255)``, limited to 255.
Because 255 is odd, this is v / 255 rounded to the nearest integer. Min and
max give the smaller or larger of the unorm8 s and d.

The factors are listed below. In RGBA8 the value 1 is 255 and 1 - x is
255 - x. As, Ad and Ac are the alphas of the source, destination and
constant.

==== ======================= ===================== ==================
Code Factor                  Color (R, G, B)       Alpha
==== ======================= ===================== ==================
0    ``ZERO``                0                     0
1    ``ONE``                 1                     1
2    ``SRC_COLOR``           s                     As
3    ``INV_SRC_COLOR``       1 - s                 1 - As
4    ``DST_COLOR``           d                     Ad
5    ``INV_DST_COLOR``       1 - d                 1 - Ad
6    ``SRC_ALPHA``           As                    As
7    ``INV_SRC_ALPHA``       1 - As                1 - As
8    ``DST_ALPHA``           Ad                    Ad
9    ``INV_DST_ALPHA``       1 - Ad                1 - Ad
10   ``CONST_COLOR``         c                     Ac
11   ``INV_CONST_COLOR``     1 - c                 1 - Ac
12   ``CONST_ALPHA``         Ac                    Ac
13   ``INV_CONST_ALPHA``     1 - Ac                1 - Ac
14   ``SRC_ALPHA_SATURATE``  min(As, 1 - Ad)       1
==== ======================= ===================== ==================

In fp32 the saturate factor is As when As < 1 - Ad, and 1 - Ad otherwise.
Factor code 15 is reserved and behaves as ``ZERO``.

The operation codes of ``opc`` and ``opa`` are listed below. Codes 5 to 7
are reserved and behave as add.

==== ==================
Code Operation
==== ==================
0    add
1    subtract
2    reverse subtract
3    min
4    max
==== ==================

When ``blend_en`` is clear, the source replaces the destination. In RGBA16F
the fp16 source bits are stored unchanged, NaN payloads included, and in
RGBA8 the unorm8 source is stored. A channel whose ``wmask`` bit is clear
keeps the destination. A sample is written only when its bit is set in the
sample mask and in the late-test pass mask, and the shader did not discard
its pixel. When the state's ``discard`` flag is clear and the shader
discards any pixel of a quad, the whole quad is left unwritten and the
discard error is raised. A tile prepared by a fast clear reads as the clear
color until a quad is written.

10.8 Resolve
------------

The resolved color of a pixel is the box filter of its four samples, per
channel. In RGBA8 the result is ``floor((s0 + s1 + s2 + s3 + 2) / 4)``. In
RGBA16F the four fp16 values are added exactly, the sum is divided by 4, and
the quotient is rounded once to fp16, to nearest even. The exact sum always
fits a binary64 significand, so a model can add in fp64 and round once to
fp16. When any sample is NaN, or samples hold infinities of both signs, the
result is 0x7E00. Otherwise, when any sample is infinite, the result is that
infinity.

Sample stores and loads copy the slot contents bit for bit in the element
order of section 5.6. A D24S8 load sets the HiZ range of every block of the
tile to [0, 2^24 - 1].

10.9 Window and watermark reserve
---------------------------------

A triangle is accepted only below the limit of section 9.2, so the cut S of a
partial render is at most W above the ``winp`` that any instance still
binning shows at the freeze. Every later triangle of that instance has a
sequence number of at least its ``winp``, so after the freeze each instance
bins at most W further triangles.

A triangle adds at most one entry to each tile of its clamped vertex box, at
most the T tiles of the render target, and each entry can need a new list
block. A triangle uses one slot and at most three vertices of a primitive
block, so a block holds at least three triangles and k triangles need at most
k / 3 new blocks, rounded up, whatever the open block holds. A parameter
buffer with ``list_wm`` of at least (W + 1) T blocks and ``prim_wm`` of at
least (W + 1) / 3 + 1 blocks, rounded up, never runs out during a catch-up.
A smaller reserve is allowed when the driver knows that the triangles cover
fewer tiles. Running out of blocks is the out-of-memory error of section 11,
which aborts the job and never hangs it.

The argument follows. Outside a cut a triangle is accepted only while the
counts of section 9.3 for the triangles accepted before it leave the
watermark free. Whenever the freeze comes, after this instance's stop or
another's, every triangle accepted before it is therefore covered except the
last one, which needs at most T list blocks. On the list
side F - ``list_wm`` + T blocks cover the triangles in flight, so ``list_wm``
less T, at least W T, is left for the catch-up. On the primitive side at most
n = 3 (P - ``prim_wm``) + 1 triangles are in flight, and the n + W triangles
still to place need at most P - ``prim_wm`` + (W + 1) / 3 blocks, rounded up,
which is below P. At job start and after a release the counts are zero and
the buffer holds at least its watermark, so the first triangle at the input
is accepted and no stop is raised before it.

Every buffer is full again after a release, so a buffer that holds at least
its watermark is not below it at the start of each epoch. A descriptor in which
any active instance has a ``ring_size`` below its ``list_wm`` or a
``prim_blocks`` below its ``prim_wm`` would raise a stop with nothing binned
and is refused at job start. Each instance checks the regions of all active
instances as its descriptor arrives and, at the last descriptor beat, sets
the reserve status and aborts before it reads the state table. An instance
that another instance aborts first makes no check, and the bits it sets then
are given in section 12.4. Every instance of the job aborts, and its window
limit stays at zero, so no triangle is accepted. An instance started under
the same tag after another has refused and ended is refused in turn with
ERR.TAG (section 9.5).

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
AXI SLVERR or DECERR on any channel             class, address and response captured, job aborted on every instance
out of list or primitive blocks                 out-of-memory status set, job aborted on every instance
ring or primitive region below its watermark    reserve status (ERR.RESERVE) set, job refused on every instance (section 10.9)
triangle sequence number not increasing         triangle dropped, ERR.DROP set with cause 1
triangle state handle at or above the count     triangle dropped, ERR.DROP set with cause 2
nonzero discard mask for a non-discarding state color write of the quad suppressed, ERR.DISCARD set
return with a tag not in flight                 beat dropped, ERR.STRAY set
APB access to an unmapped address               PSLVERR, no other effect
=============================================== ==================================================

11.2 Reset
----------

``rst_n`` resets the whole instance. The AXI interconnect and the shader
cluster are reset with it, so AXI transactions and quads outstanding at reset
are abandoned and their responses and returns never arrive. Cycle R below is
the first cycle in which ``rst_n`` is high. While ``rst_n`` is low and in
cycles R, R + 1 and R + 2, ``s_tri_tready``, ``s_ret_tready``,
``m_quad_tvalid``, every AXI valid, ``pready`` and ``irq`` are low, and
``sb_out`` is zero. The block leaves reset at the start of cycle R + 3.
Registers return to their reset values, the state tables must be written
again by the next job, and no job is active. From cycle R + 3 until the next
job start, no AXI valid is asserted and ``m_quad_tvalid`` and
``s_tri_tready`` stay low.

An instance in reset shows a zero bundle on the sideband, which the other
instances take for an instance whose job has not been started. The fall of
``rst_n`` clears the bundle flops without waiting for a clock edge. With F
the cycle in which ``rst_n`` falls, the bundle that the other instances
sample at the end of cycle F can therefore hold any mix of its old values and
zero, and a bit that was 1 can be metastable at that edge. From cycle F + 1
the bundle is zero until the block leaves reset.

The other instances register the bundles at their input and act on a barrier
or a cut only when it holds in two consecutive cycles (section 9.1), so the
sample of cycle F neither passes a barrier nor takes a cut by itself. Nor
does it match an owe bit or a later job against a partly cleared tag, or
refuse a start (section 9.5). A pass
or a cut in cycle F + 1 rests on the bundles of cycles F - 1 and F, and the
condition must already have held in cycle F - 1. From cycle F + 2 no pass or
cut rests on the old bundle. Each other instance can take or miss a decision
of cycle F + 1, depending on how it sampled cycle F, so it can pass one
barrier more than another. The window limit of every other instance counts
the reset instance as progress 0 from cycle F + 4, and before that it is
never above a limit computed from a sample taken before cycle F.

When one instance of a running job of two or four instances is reset alone,
the others therefore wait, at their next barrier or frozen for a cut.
Software must then write CTRL.ABORT to each of the others, wait for their
abort done, and start the next job on every instance, the reset instance
last.

11.3 Abort
----------

An abort is raised by software, by an AXI error response or by out of
memory. The abort of a started job is broadcast on the sideband, so every
active instance aborts (section 9.5). Each instance stops dispatching quads,
accepts and drops every quad still at the shader, and drops triangle input
up to and including the frame's TLAST unless that was already accepted. It
then resets its job state, releases every barrier, sets abort done in the
status and raises its interrupt. A job start before abort done is refused
with an error status. After abort done a new job may start in the next
cycle.

Cycle A is the first cycle in which the instance's bundle on ``sb_out`` shows
``abort``. The memory port keeps the rules below.

1. From cycle A until the next job start, no AW handshake
   (``m_axi_awvalid`` and ``m_axi_awready`` high in one cycle) and no AR
   handshake takes place.
2. The W beats of every burst whose AW handshake took place before cycle A
   are still sent, and every outstanding R and B response is accepted before
   STATUS.ABORT_DONE is set.
3. No AXI valid is asserted from abort done until the next job start.

The instance stops granting addresses in the first cycle of its abort. An
address already presented stays valid until its handshake, as AXI requires,
so ``abort`` is shown on the bundle only once no address waits on either
channel. Write bursts that the units have handed over but that were not
issued are dropped, and each is answered to its unit with an OKAY response.
Reads that the units request after the abort has begun are answered with
beats of zero data and OKAY. No unit therefore waits for a response.

12 Registers
============

12.1 Register map
-----------------

The APB port has 32-bit registers at word-aligned offsets of ``paddr``. It
inserts no wait states, so ``pready`` is high in every cycle after reset. An
access to an offset that is not listed below completes with ``pslverr`` high,
reads zero and has no effect. Offsets 0x100 to 0x1FC hold the event
counters of section 12.6, and those not used by a counter also answer with
``pslverr``. Bits not named in a register read as zero and are ignored on
write.

The registers are listed below. Access RO is read-only (writes are ignored),
WO reads as zero, RW is read-write, and W1C clears each bit written as one.

======= ============ ====== ========== ==================================================
Offset  Name         Access Reset      Fields
======= ============ ====== ========== ==================================================
0x000   INFO         RO     0x00000100 INST[1:0], VERSION[15:8]
0x004   CTRL         WO     0x00000000 ABORT[0]
0x008   STATUS       RO     0x00000000 BUSY[0], ABORTING[1], ABORT_DONE[2], FETCH[3], PHASE[6:4]
0x00C   ERR          W1C    0x00000000 AXI[0], OOM[1], DROP[2], STRAY[3], DISCARD[4], REFUSED[5], REMOTE[6], RESERVE[7], DROP_CAUSE[9:8], TAG[10]
0x010   DESC_LO      RW     0x00000000 INSTS[2:0], TAG[6:3], ADDR[31:7]
0x014   DESC_HI      RW     0x00000000 ADDR[7:0]
0x020   IRQ_STATUS   RO     0x00000000 DONE[0], ABORT[1], ERROR[2]
0x024   IRQ_ENABLE   RW     0x00000000 DONE[0], ABORT[1], ERROR[2]
0x028   IRQ_CLEAR    WO     0x00000000 DONE[0], ABORT[1], ERROR[2]
0x030   ERR_INFO     RO     0x00000000 CLASS[2:0], RESP[5:4], VALID[31]
0x034   ERR_ADDR_LO  RO     0x00000000 ADDR[31:0]
0x038   ERR_ADDR_HI  RO     0x00000000 ADDR[7:0]
======= ============ ====== ========== ==================================================

The fields are described below.

======================== ==============================================================
Field                    Meaning
======================== ==============================================================
INFO.INST                instance number from ``strap_inst``, so the reset value varies
INFO.VERSION             register map version, 1
CTRL.ABORT               write 1 to abort the job, or with no job, to run an abort of this instance alone
STATUS.BUSY              a job or an abort is in progress
STATUS.ABORTING          ``ax_abort`` is high
STATUS.ABORT_DONE        the last abort has completed, cleared by the next job start
STATUS.FETCH             the descriptor or the state table is being read
STATUS.PHASE             0 idle, 1 binning, 2 waiting at the end-of-binning barrier, 3 render, 4 waiting at the end-of-render barrier, 5 release
ERR.AXI                  SLVERR or DECERR response, details in ERR_INFO
ERR.OOM                  out of free blocks, the job was aborted
ERR.DROP                 a triangle was dropped at the input
ERR.STRAY                a return beat carried a tag not in flight
ERR.DISCARD              a discard mask was set for a state that does not discard
ERR.REFUSED              a start while busy or with a bad INSTS, or DESC_LO.INSTS differed from the descriptor's count
ERR.REMOTE               another instance aborted the job
ERR.RESERVE              a free ring or primitive region is below its watermark at job start
ERR.DROP_CAUSE           cause of the last dropped triangle, read-only
ERR.TAG                  a job start was refused because its tag is that of an aborted job that some instances never joined (section 9.5)
DESC_LO.INSTS            instance count of the job, 1, 2 or 4, written with the address
DESC_LO.TAG              job tag, shown on the sideband, the same on every instance of a job (section 9.5)
DESC_LO.ADDR             descriptor address bits 31:7, a write starts the job
DESC_HI.ADDR             descriptor address bits 39:32, written before DESC_LO
IRQ_*.DONE               the job completed
IRQ_*.ABORT              an abort completed
IRQ_*.ERROR              an ERR bit was set
ERR_INFO.CLASS           traffic class (the AXI ID) of the failing transaction
ERR_INFO.RESP            response code, 2 SLVERR or 3 DECERR
ERR_INFO.VALID           ERR_INFO and ERR_ADDR hold a captured error
ERR_ADDR_LO, ERR_ADDR_HI start address of the failing burst, bits 31:0 and 39:32
======================== ==============================================================

The C header ``sw/qm_regs.h`` defines ``QM_REG_<NAME>`` for each offset,
``QM_<NAME>_RESET``, ``QM_<NAME>_ACCESS`` and ``QM_<NAME>_<FIELD>_SHIFT`` and
``_MASK`` (the mask in register position) for each field of the table above.

12.2 Job start
--------------

Software writes DESC_HI and then DESC_LO, which holds the descriptor address,
the tag and the instance count of the job. The write of DESC_LO starts the job
when STATUS.BUSY is low and INSTS is 1, 2 or 4. The block reads the 384-byte
descriptor (section 6) and then the state table, broadcasts the entries to the
units, and starts the phases. A write of DESC_LO while STATUS.BUSY is high,
which includes the time until an abort has completed, or with another INSTS
value, does not start a job. It sets ERR.REFUSED and leaves the running job
and DESC_LO unchanged. DESC_LO reads back the address, tag and instance count
of the last job start. A descriptor whose ``insts`` differs from INSTS aborts
the job when its first beat arrives and sets ERR.REFUSED, unless another
instance has aborted this one first (section 12.4). A ``st_count`` above
256 is taken as 256. The rules of section 9.5 apply to the start of a job on
several instances. A write of DESC_LO under the tag of an aborted job that
some instances never joined is refused with ERR.TAG and leaves the instance
idle (section 9.5). A write that is refused because STATUS.BUSY is high or
INSTS is invalid sets ERR.REFUSED alone, whatever its tag.

When the final render has stored its last tile, STATUS.BUSY falls and
IRQ_STATUS.DONE is set.

12.3 Interrupt
--------------

``irq`` is a level output, high while any bit of IRQ_STATUS is set together
with the same bit of IRQ_ENABLE. It follows the registers with one cycle of
delay. An IRQ_STATUS bit stays set until software writes one to the same
bit of IRQ_CLEAR. A bit that is set and cleared in the same cycle stays set.
IRQ_STATUS.ERROR is set whenever any ERR bit is set, including a bit that
was already set. The ERR bits stay set until software clears them, and an
ERR bit that is set in the cycle of the write that clears it stays set. An
SLVERR or DECERR response whose handshake completes at the end of cycle t
sets ERR.AXI at the end of cycle t + 1, so the register reads it set from
cycle t + 2 and ``irq`` rises in cycle t + 3.

12.4 Abort
----------

An abort starts on a write of one to CTRL.ABORT, on a SLVERR or DECERR
response on any AXI channel, when the instance runs out of free blocks, when
another instance shows an abort on the sideband or owes this instance its
abort (section 9.5), when DESC_LO.INSTS differs from the descriptor, and when
a region of the descriptor is below its watermark (section 10.9).
``ax_abort`` then stays high until every unit reports idle and every AXI
transaction of the instance has completed. Read data and write bursts still
buffered for the units at that point are discarded. STATUS.ABORT_DONE and
IRQ_STATUS.ABORT are then set, STATUS.BUSY falls, and a new job can be
started. An abort while no job runs completes in a few cycles and is not
shown on the sideband. A start refused for its tag is not an abort and sets
none of these bits. A write of CTRL.ABORT whose access phase falls in the
cycle in which the job completes, the first cycle in which the instance's
bundle shows ``active`` low at the end of the job, still aborts the job. The
abort is then shown on the sideband, and STATUS.ABORT_DONE and
IRQ_STATUS.ABORT are set in place of IRQ_STATUS.DONE.

The instance count and the reserve are checked only on descriptor beats that
arrive before the instance's own abort has begun. ERR.REMOTE is set only by
an abort of another instance that reaches the instance before its own abort
has begun. When the check fails and another instance aborts the job at about
the same time, the bits set depend on the two cycles below.

- r is the cycle of the R handshake of the checked beat on the instance's
  own ``m_axi`` port, the first descriptor beat for the instance count and
  the last for the reserve.
- t is the first cycle after the write of DESC_LO that started the job in
  which ``sb_in`` shows ``abort`` for another active instance, or that
  follows two consecutive cycles after the write in which ``sb_in`` shows
  this instance's owe bit for another active instance under the tag of the
  job (section 9.5).

The bits are given below for an instance with no other abort cause in these
cycles. The bit of the check is ERR.REFUSED for the instance count and
ERR.RESERVE for the reserve.

============== ======================================
Cycle t        ERR bits set
============== ======================================
r or earlier   ERR.REMOTE
r + 1, r + 2   ERR.REMOTE and the bit of the check
r + 3 or later the bit of the check
============== ======================================

The first SLVERR or DECERR is captured in ERR_INFO, ERR_ADDR_LO and
ERR_ADDR_HI, and no later response replaces it until software clears
ERR.AXI. When an R beat and a B response with an error are taken in the same
cycle, the read is captured. An error response is captured in the cycle
after its handshake, in which it sets ERR.AXI, when ERR_INFO.VALID is clear
in that cycle or ERR.AXI is cleared in it. Otherwise it sets no new capture.
A response taken in the cycle before the write that clears ERR.AXI is
therefore captured and leaves ERR.AXI set, so ERR.AXI is never set without a
capture. Clearing ERR.AXI clears ERR_INFO.VALID, and ERR_INFO.CLASS,
ERR_INFO.RESP, ERR_ADDR_LO and ERR_ADDR_HI keep the last capture.

12.5 Reset
----------

Every register takes its reset value while the block is in reset (section
11.2). An APB access may start in cycle R, the first cycle in which ``rst_n``
is high, or later. ``pready`` stays low until the block leaves reset, so such
an access completes in cycle R + 3 at the earliest and has its normal
effect.

12.6 Event counters
-------------------

The block counts events of the binning and render pipelines, of the shader
interface and of the AXI master in 32-bit counters. Every counter is cleared
to zero by reset and by the write of DESC_LO that starts a job, and counts
every event from the cycle of that write on. The counters keep their values
when the job completes or aborts, so they can be read after IRQ_STATUS.DONE
or IRQ_STATUS.ABORT, and they keep counting between jobs. A counter wraps
from 2^32 - 1 to zero without any indication. Writes to a counter are
ignored. An event is visible in its counter three cycles after it occurs.

A counter of events that can occur several times in one cycle adds all of
them in that cycle, so every counter keeps up with its event at the full
rate. The counters are listed below. The signal that defines each event is
given in qm_axi_regs Memory Master and Job Control, section 7.

======= ================= ====== ========== ============ =======================================================================
Offset  Name              Access Reset      Fields       Counts
======= ================= ====== ========== ============ =======================================================================
0x100   CNT_TRIANGLES     RO     0x00000000 COUNT[31:0]  triangle beats taken at the triangle port, dropped ones included
0x104   CNT_CULL_ZERO     RO     0x00000000 COUNT[31:0]  triangles culled for a zero area
0x108   CNT_CULL_FACE     RO     0x00000000 COUNT[31:0]  triangles culled for their facing
0x10C   CNT_CULL_GUARD    RO     0x00000000 COUNT[31:0]  triangles culled because their pixel box lies outside the render target
0x110   CNT_CULL_SCISSOR  RO     0x00000000 COUNT[31:0]  triangles culled because their pixel box lies outside the scissor
0x114   CNT_TILE_REFS     RO     0x00000000 COUNT[31:0]  tile references binned, up to four per cycle
0x118   CNT_LIST_BLOCKS   RO     0x00000000 COUNT[31:0]  list blocks allocated from the free ring, up to four per cycle
0x11C   CNT_PRIM_BLOCKS   RO     0x00000000 COUNT[31:0]  primitive blocks allocated
0x120   CNT_PARTIALS      RO     0x00000000 COUNT[31:0]  partial renders completed
0x124   CNT_TILES         RO     0x00000000 COUNT[31:0]  tiles rendered, untouched tiles of the final render included
0x128   CNT_TILES_CLEARED RO     0x00000000 COUNT[31:0]  tiles whose depth or color was cleared
0x12C   CNT_TILES_LOADED  RO     0x00000000 COUNT[31:0]  tiles whose depth or color was loaded
0x130   CNT_TILES_STORED  RO     0x00000000 COUNT[31:0]  tiles with a store of the resolved image, the color samples or D24S8
0x134   CNT_QUADS         RO     0x00000000 COUNT[31:0]  quads dispatched to the shader
0x138   CNT_HIZ_REJECTS   RO     0x00000000 COUNT[31:0]  8x8 blocks rejected by HiZ, up to 16 per cycle
0x13C   CNT_EARLY_KILLS   RO     0x00000000 COUNT[31:0]  quads killed by the early depth and stencil test, up to four per cycle
0x140   CNT_LATE_KILLS    RO     0x00000000 COUNT[31:0]  quads killed by the late depth and stencil test
0x144   CNT_WAIT_SHADER   RO     0x00000000 COUNT[31:0]  cycles in which a quad waits for ``m_quad_tready``
0x148   CNT_WAIT_TAG      RO     0x00000000 COUNT[31:0]  cycles in which a quad waits for a free tag
0x14C   CNT_WAIT_SLOT     RO     0x00000000 COUNT[31:0]  cycles in which returned quads wait for a color slot
0x150   CNT_WAIT_WINDOW   RO     0x00000000 COUNT[31:0]  cycles in which a triangle waits for the run-ahead window
0x154   CNT_READ_BEATS    RO     0x00000000 COUNT[31:0]  AXI read data beats
0x158   CNT_WRITE_BEATS   RO     0x00000000 COUNT[31:0]  AXI write data beats
0x15C   CNT_BIN_CYCLES    RO     0x00000000 COUNT[31:0]  cycles with STATUS.PHASE 1 or 2
0x160   CNT_RENDER_CYCLES RO     0x00000000 COUNT[31:0]  cycles with STATUS.PHASE 3 or 4
======= ================= ====== ========== ============ =======================================================================

CNT_TRIANGLES counts every triangle beat taken at the port, also those that
an aborting instance takes and discards (section 2.3). Once abort done is
shown for a started job, it therefore holds every triangle beat of the frame
up to and including the beat with TLAST, whatever the cycle of the abort.

CNT_WAIT_WINDOW counts the cycles in which the triangle at the input is held
only by the window limit as the instance applies it, three cycles after the
sideband (section 9.2). Cycles under a freeze or a cut are not counted. A
triangle accepted in cycle c raises the limit that its instance applies from
cycle c + 5, so an instance with the smallest ``winp`` advances its ``cutp``
by at most W in any five consecutive cycles. With W below 5 such an instance
waits for its own progress, and these cycles are counted, although no bundle
shows a ``winp`` at or above the limit formed from the bundles of the same
cycle.

A triangle that waits in cycle c shows as ``winp`` in its bundle in cycle
c + 2. Counted at the sideband over the cycles t in which the bundle shows
``active`` and not ``ended``, CNT_WAIT_WINDOW is therefore at most the number
of cycles with a ``winp`` at or above the limit formed from the bundles of
cycle t - 5. It is at least the number with a ``winp`` at or above the limit
formed from the bundles of cycle t, less the cycles in which ``winp`` is a
marker or ``cutp`` rather than a waiting triangle.

The C header ``sw/qm_regs.h`` defines the same names for the counters as for
the registers of section 12.1.
