==========================================
qm_tile_sched Tile Scheduler
==========================================

1 Function
==========

qm_tile_sched runs the instance through the phases of a frame and feeds the
render pipeline. While binning it limits how far qm_prim_in may run ahead,
takes part in stops and cuts over the sideband, and passes the barriers. In a
render phase it reads the touched bitmaps of every binner, chooses the
instance's tiles in its fixed order, sends one tile command per tile to
qm_resolve, fetches each tile's records, list blocks and primitive blocks from
DRAM, merges the lists of all binners by sequence number and sends the tile's
triangles to qm_setup between a tile start and a tile end.

The unit is built from the modules below. ``qm_ts_order``, ``qm_ts_lists``
(two instances) and ``qm_ts_primcache`` keep their hierarchy through
synthesis, so the unit is laid out as five blocks: these four and the logic
of ``qm_tile_sched`` with the modules it flattens.

==================== =========================================================
Module               Role
==================== =========================================================
``qm_tile_sched``    wrapper, tile queues, end of the render phase
``qm_ts_phase``      phase controller and sideband bundle
``qm_ts_order``      touched bitmaps, stored-tile bits, tile scan, kept block
``qm_ts_fetch``      render-fetch port, record and list block requests
``qm_ts_lists``      list decoders of two lanes, kept block
``qm_ts_decode``     list block buffer and entry decode, one per lane
``qm_ts_beat_mask``  write mask flops of a block RAM
``qm_ts_merge``      four-way merge by sequence number
``qm_ts_primcache``  primitive block cache and triangle assembly, kept block
``qm_ts_ctx``        depth contexts, tile commands, ``ts_su`` output
``qm_ts_ramq``       RAM-backed queue of the read tags and pending triangles
==================== =========================================================

2 Ports
=======

Every port is synchronous to ``clk``. Streams follow the valid/ready rules of
the Design Description, section 2.2. The ports are listed below.

========================= ===== ===== ==================================================
Port                      Dir   Width Description
========================= ===== ===== ==================================================
``clk``, ``rst_n``        in    1     clock, asynchronous reset
``ax_cfg_width``          in    14    render target width in pixels
``ax_cfg_height``         in    14    render target height in pixels
``ax_cfg_flags``          in    8     descriptor load and store flags
``ax_cfg_insts``          in    3     active instances: 1, 2 or 4
``ax_cfg_inst``           in    2     this instance's number
``ax_cfg_window``         in    32    run-ahead window W
``ax_cfg_prim_base``      in    4x40  primitive region base per binner
``ax_cfg_rec_base``       in    4x40  tile record array per binner
``ax_cfg_bmp_base``       in    4x40  touched bitmap area per binner
``ax_job_start``          in    1     pulse at job start
``ax_abort``              in    1     abort in progress
``ax_abort_shown``        in    1     abort of a started job, drives the bundle's ``abort`` field
``ax_owe``                in    4     owe bits, drive the bundle's ``owe`` field
``ax_tag``                in    4     job tag, drives the bundle's ``tag`` field
``ts_ax_oom``             out   1     out of blocks reported by qm_list_wr or qm_prim_wr
``ts_ax_abort``           out   1     another instance shows an abort during a job
``ts_ax_done``            out   1     pulse when the final end-of-render barrier is passed
``ts_ax_phase``           out   3     phase controller state (section 3)
``ts_idle``               out   1     no job and no read outstanding
``sb_out``                out   79    this instance's sideband bundle
``sb_in``                 in    4x79  every instance's bundle, instance 0 lowest
``ts_pi_*``, ``pi_ts_*``  --    --    binning controls, Design Description, section 2.5
``lw_ts_*``, ``pw_ts_*``  in    --    stop requests, out of memory, flushed
``ts_bin_release``        out   1     pulse to release the epoch's blocks
``ts_su_render``          out   1     qm_setup works on render records
``ts_su_*``               out   350   primitive records, ``QM_PR_*``
``ts_rs_*``               out   26    tile commands, ``QM_TC_*``
``rs_ts_ctx_ready``       in    1+2   pulse with the context that is prepared
``rs_ts_ctx_free``        in    1+2   pulse with the context that is free again
``rs_ts_stores_idle``     in    1     qm_resolve has no tile store pending
``ts_mf_ar_*``            out   --    render-fetch read address
``ts_mf_r_*``             in    --    render-fetch read data
========================= ===== ===== ==================================================

3 Phase Controller
==================

The phase controller follows the sequence of the Design Description, section
2.8. It follows an abort on the sideband only from its job start. Before
that, qm_axi_regs watches the abort and owe bits itself (qm_axi_regs Memory
Master and Job Control, section 5.2), and it drives the bundle's ``abort``,
``owe`` and ``tag`` fields. Its bundle fields are flops, so the sideband seen
on ``sb_in`` is registered and every instance evaluates the same values in
the same cycle. The rules as they appear at the sideband are specified in the
Interface Specification, section 9. The states, also reported on
``ts_ax_phase``, are listed below.

===== ============ ===================================================
Code  State        Meaning
===== ============ ===================================================
0     idle         no job
1     binning      qm_prim_in accepts triangles, stop and cut handled
2     bin barrier  flushed, phase counter incremented, shows frozen
3     render       the instance renders its tiles
4     rend barrier every store answered, phase counter incremented
5     release      one cycle between ``ts_bin_release`` and ``ts_pi_resume``
===== ============ ===================================================

The phase, stop, frozen, ended and active fields of every bundle are
registered on entry (``*_s1``) and kept for one more cycle (``*_s2``). A
barrier is passed and a cut is taken only when the condition holds in both
samples, and the barrier kind comes from the older one. The bundle of an
instance that is being reset is cleared without a clock edge, so one sample
of it can mix old bits with zeros or catch a bit as it falls, and the sample
after it is zero (Interface Specification, section 11.2). The entry flops let
such a bit settle before it reaches the decisions, and the second sample
keeps the mixed one from acting alone. A barrier is therefore passed two
cycles after the last instance shows its phase. The freeze and the remote
abort act on the raw bundles, because neither passes a barrier or changes
the cut.

The window limit is the smallest ``winp`` of the active instances that have
not ended, plus W, saturating at 2^32 - 1. An active instance that does not
show ``active`` yet counts with progress zero. The minimum takes two pipeline
stages on the raw bundles. The third stage adds W and at the same time
compares the minimum with that of the cycle before, and it drives the sum of
the smaller one, which it keeps from the cycle before when that minimum was
lower. ``ts_pi_limit`` therefore trails a fall of the exact limit by three
cycles and a rise by four, and no single sample can raise it. Because every
``winp`` only grows, the delayed limit is never above the current one.

A stop request (``lw_ts_stop_req`` or ``pw_ts_stop_req``) is taken in any
cycle of the binning state and is held until the release. qm_list_wr and
qm_prim_wr refill their counts on ``ts_bin_release`` and hold both requests
low in the next cycle, which is the first cycle of binning. A request seen
while binning therefore always belongs to the current epoch, and no arming
step is needed between partial renders.

A descriptor with a ring or primitive region below its watermark never
reaches the controller, because qm_axi_regs refuses it at the last descriptor
beat (qm_axi_regs Memory Master and Job Control, section 5.1). Such a job
would otherwise raise a stop with nothing binned after every release.

``ts_pi_freeze`` rises the cycle after a stop is seen and stays high until
``ts_pi_resume``. ``ts_pi_cut_valid`` rises three cycles after the first of
two consecutive cycles in which every active instance shows ``frozen``, also
stays high until the resume, and takes precedence over the freeze in
qm_prim_in. The maximum of the ``cutp`` values runs in two stages on the raw
bundles, as deep as the two samples of the frozen flags, so the cut is the
maximum of the older sample. Out of memory is
reported on ``ts_ax_oom`` and qm_axi_regs aborts the job. An abort seen in
another instance's bundle raises ``ts_ax_abort`` until qm_axi_regs asserts
``ax_abort``, which returns the controller to idle.

4 Tile Order and Flags
======================

At the start of a render phase the unit reads 8 KB of touched bitmaps in 64
reads of 128 bytes. For each active binner b it reads the part of this
instance, which starts at ``bmp_base[b]`` plus inst x 8192 / n. The beats are written in arrival
order to a 256 x 256-bit RAM, so binner b's part occupies words b x 256 / n
onwards. A second 256 x 256-bit RAM holds the stored-tile bits, indexed like
the bitmaps by the owner's order index. It is cleared in the 256 cycles after
``ax_job_start``, and a render phase does not start its scan before the clear
has finished.

The scan walks the owner's order of the Interface Specification, section 8.1,
over the tiles inside the target. For each 256-tile word it reads the n
bitmap words and the stored word into flops, then handles one position per
cycle. The final render scans twice, first for untouched tiles and then for
touched ones, and a partial render scans only for touched tiles. In the
touched scan the next position is the next touched tile of the row, so an
empty row costs one cycle. A tile leaves the scan only when the next tile is
known, so the last tile of the phase carries ``QM_TF_LAST``.

The flags of a tile command and of the tile's ``TILE_START`` are set as in
the table below, where d0 and d1 are the color and D24S8 load flags of the
descriptor and s is the tile's stored bit.

==================== ===================================================
Flag                 Set when
==================== ===================================================
``QM_TF_LAST``       the tile is the last of the phase
``QM_TF_PARTIAL``    the phase is a partial render
``QM_TF_NO_RASTER``  no binner touched the tile (final render only)
``QM_TF_ZS_LOAD``    s or d1
``QM_TF_COLOR_LOAD`` s or d0
``QM_TF_STORE_SAMP`` the phase is a partial render
==================== ===================================================

In the final render qm_resolve applies the descriptor's store flags. Every
tile emitted by the scan of a partial render sets its stored bit. An untouched
tile also passes through the pipeline as a ``TILE_START`` and ``TILE_END``
pair without triangles, so its context is freed by the same path as for any
other tile.

5 Fetch
=======

All reads use the render-fetch port and return in request order. Each
request writes a tag (kind, binner, buffer slot, list end) into a 64-entry
queue, and the data beats are routed by the tag at the head, so ``r_ready``
is always high. The queue holds one tag for each read the port may have
outstanding (Interface Specification, section 4.1), so the fetch alone can
use all 64. Its tags are kept in a 64 x 19-bit RAM behind a two-entry output
buffer (``qm_ts_ramq``). A tag pushed while the RAM and the buffer's refill
are empty goes straight into the buffer, so it reaches the head in the cycle
after the push, as in a queue of flops, and before the read's address leaves
the unit. Requests are chosen with fixed priority: primitive blocks, then
list blocks (lane 0 first), then records, then bitmaps. The later stages of
the chain go first, because their reads belong to the tiles nearest the
raster, and records for tiles far ahead would otherwise take every tag that
comes free. Each source requests only when its buffer has room for the data,
so a lower source is delayed but never blocked for good. Bitmaps are read
only at the start of a render phase, before any tile is fetched.

The fetch chain of a tile is staged through the buffers below. The scan
writes every tile into both the fetch tile queue and the tile command
queue. A tile leaves the command queue only when a depth context is free,
so the 128 entries of that queue set how far the fetch can run ahead of the
raster. Records are requested as soon as a tile leaves the fetch tile queue,
up to 128 tiles ahead of the merge. List blocks run ahead as far as the
rings of the tile's lane allow, and primitive blocks as far as 128 pending
triangles and 64 cache entries allow.

========================= ============================ ===========
Buffer                    Organisation                 Storage
========================= ============================ ===========
read tags                 64 x 19 bits                 RAM
fetch tile queue          16 tiles                     flops
merge tile queue          128 x 28 bits                RAM
tile command queue        128 x 28 bits                RAM
records                   4 lanes x 8 x 71 bits        flops
list blocks               4 lanes x 16 x 1024 bits     RAM, 8 KB
primitive block cache     64 x 1024 bits               RAM, 8 KB
pending triangles         128 x 99 bits                RAM
touched bitmaps           256 x 256 bits               RAM
stored-tile bits          256 x 256 bits               RAM
========================= ============================ ===========

A record entry keeps the head and tail block numbers and the end offset.

For every tile the unit issues one 32-byte record read per binner whose
touched bit is set, at ``rec_base[b] + 32 t``. The record, the list blocks
and the decode of one binner's list for one tile go through one of four
lanes. A lane holds a record queue of 8 entries, two list engines and one
decoder. Binner b starts a render phase on lane b, and after each of its
records it moves on by the number of active instances, modulo four. With
four instances every binner keeps its own lane. With two, binner 0
alternates between lanes 0 and 2 and binner 1 between lanes 1 and 3, and
with one instance binner 0 uses all four lanes in turn. The lanes of idle
binners therefore add records and list slots to the active ones, and the
merge follows the same order. The two list engines of a lane take its
records in turn, each with its own ring of 8 block slots, and the decoder
reads the rings in the same alternation. An engine reads the 128-byte blocks
of one list in chain order. A block that is not the record's tail block is
followed by its successor, whose number the router takes from bytes 127:124
when the block's last beat arrives, so a list waiting for a next pointer
holds up only every second tile of its lane. Each block is written to one
1024-bit word of the lane's block RAM with a per-beat write mask, together
with its end offset and a flag for the last block.

Each decoder and the primitive cache take every beat into flops (write
enable, slot, data, last flag and end offset) and write it to the RAM in the
next cycle. The write enable is decoded from the head tag in the cycle the
beat arrives, so it drives one flop per block. The write mask comes from 64
flops (qm_ts_beat_mask), one per 16 mask pins, which decode the beat of the
incoming write and are therefore in step with the registered write. The
copies carry the keep attribute so that synthesis does not merge them.
Records and next pointers are registered in the same way before they enter
the record queues and the list engines. The stored-tile bits take
their write data and mask from 32 copies of the clear-busy flag, one per 8
bits, in the same way.

6 Decode and Merge
==================

Each decoder loads one block word into flops and decodes one entry per cycle.
The byte position selects a 10-byte window, and the lengths of both
variable-length fields come from the continuation bits of that window. The
deltas are assembled in the next stage and added to the previous values in
the stage after, which writes the entry to an 8-entry queue. A list starts
against a sequence number of -1 and a reference of 0. In the tail block the
list ends at the record's offset and the decoder writes an end marker. In any
other block a zero byte or byte 124 ends the block.

The merge holds the current tile. It sends ``TILE_START`` as soon as the tile
is known, then one triangle per cycle, and ``TILE_END`` when every list of
the tile has reached its end marker. The list head of each binner is taken
from the binner's current lane, which is registered and moves on at every
``TILE_END`` of a tile that the binner touched. The winner is the list head
that is below every other head, found with six comparators side by side, so
the choice costs one comparator delay. Equal sequence numbers go to the lower
binner.

7 Primitive Cache and Assembly
==============================

A triangle's block address is ``prim_base[b] + 128 (ref >> 3)``. The cache
compares the binner and block index with 64 tags. A hit pins the entry. A miss
takes the next unpinned entry in round-robin order, reads the block and pins
it. Every item then enters the pending queue with its entry. At the head of
the queue a triangle waits until its block has arrived, reads the block word,
unpins the entry and picks the triangle word of its slot and the three
vertices it names. The cache is invalidated at the start of every render
phase because the next epoch reuses the primitive region.

The valid bits, data-valid bits and pin counts of the 64 entries are cleared
one cycle after the abort clear or the render start, from eight registered
copies that serve eight entries each. Nothing reaches the entries in that
cycle, because the input register and the queues take the clear directly and
a new render phase has not fetched anything yet. A popped triangle unpins
its entry one cycle after the pop, so the entry can be passed over once by
the victim search.

The output record carries kind, vertices, sequence number, state, front flag
and reference. The tile coordinates go into ``TX``, ``TY`` and the tile box.
``FLAGS`` is set on ``TILE_START`` and ``TILE_END``.

8 Depth Contexts and Output
===========================

The unit keeps a free bit and a prepared bit for each of the four depth
contexts. A tile command takes the lowest free context, and the context is
queued in tile order. A tile's ``TILE_START`` leaves only when its context has
been reported by ``rs_ts_ctx_ready``, and it fills ``CTX`` of every record of
the tile. The next tile's records follow in band, so the pipeline never
drains between tiles. ``rs_ts_ctx_free`` returns the context.

The render phase ends when the scan has finished, both tile queues are empty,
the pipeline holds nothing, all four contexts are free and
``rs_ts_stores_idle`` is high. The phase controller then increments its phase
counter for the end-of-render barrier.

An abort clears every queue and buffer of the render path, the ``ts_su`` and
``ts_rs`` outputs included. Each block takes the clear from its own
registered copy of ``ax_abort``, so the clear acts one cycle after
``ax_abort`` is asserted, and ``ts_su_valid`` and ``ts_rs_valid`` can stay
asserted for that one added cycle. The fetch arbiter and the read router take
``ax_abort`` directly, so no read is issued and no read data is written from
the cycle in which it is asserted. The bitmap request register of qm_ts_order
is cleared by ``ax_abort`` as well. A bitmap read that is waiting for the
arbiter when the abort begins is therefore dropped, and is not issued once
``ax_abort`` falls. ``ax_abort`` must be held for at least two
cycles. Reads already issued still return, and ``ts_idle`` stays low until
the last beat has arrived. Only valid, count and pointer flops are cleared.
Data registers keep their contents, because none is read without its valid.

9 Performance
=============

9.1 Unit test
-------------

The unit test measures the cycles in which a raster model (one triangle per 2
to 8 cycles) waits at ``ts_su`` between the last triangle of a tile and the
first triangle of the next. Its DRAM model answers in order after 20 to 250
cycles and accepts an address in three cycles of four. The sparse case is an
8192 x 8192 target with one instance, two partial renders and a final render
of 60 triangles each, and the mesh case is 2,500 triangles in mesh order on
512 x 512 with four instances. The table below gives the median, the 99th
percentile and the worst gap of every boundary between two tiles with
triangles, from ``dv/bin/run_unit tile_sched`` on seeds 1 to 3. The figures
before the change are of 67cd668, which changes only the unit testbench of
a400c8b, and those after it are of 626fe52.

======= ==== ============= ========== ============ ============ ========= ===========
Case    Seed Median before 99% before Worst before Median after 99% after Worst after
======= ==== ============= ========== ============ ============ ========= ===========
sparse  1    1             251        1190         0            49        1274
sparse  2    1             277        1094         0            34        1204
sparse  3    1             276        1189         0            35        1348
mesh    1    0             209        209          0            0         0
mesh    2    0             111        111          0            0         0
mesh    3    0             101        101          0            0         0
======= ==== ============= ========== ============ ============ ========= ===========

The worst gap of the sparse case is the boundary across the binning phase
between two renders, which holds the binning stub, the barrier, the bitmap
read and the whole fetch chain of the first tile. The worst gap inside one
render phase and the number of boundaries within 16 cycles, of the same runs,
are given below. The DRAM model draws its latencies from the random stream of
the scenes, so the later epochs differ between the runs and the boundary
counts do too.

===== ================== ==================== ================== ====================
Seed  Worst before       Within 16 before     Worst after        Within 16 after
===== ================== ==================== ================== ====================
1     350                433 of 749           79                 681 of 692
2     406                423 of 727           166                678 of 687
3     371                413 of 691           51                 697 of 710
===== ================== ==================== ================== ====================

Before the change the scan wrote each tile into a command queue of four
entries, and a tile leaves that queue only with a free depth context. The
fetch therefore ran about eight tiles ahead of the raster, and one binner had
16 list slots, which its records filled within one latency. A sparse tile
takes about ten cycles to render and its chain three latencies, so about two
boundaries in five waited, for up to 406 cycles. The 128-entry queues, the
lanes and the priority of the later stages remove that limit. Inside a render
phase 10, 8 and 12 boundaries on the three seeds are still above 16 cycles.
They are tiles whose record, list block and primitive block each waited a
full latency. For the worst of them
(seed 2) the record was read 530 cycles before the tile was needed with only
a few reads outstanding, so the fetch port was not full there. What held the
record back was not found.

9.2 Sparse frame at the top level
---------------------------------

Without a tile store a sparse tile needs only its render-fetch reads at the
memory port. For each binner that lists the tile the fetch reads one 32-byte
record (one beat) and the tile's list blocks (128 bytes, four beats each),
and for each primitive block not yet read in the phase one 128-byte burst
(four beats). The touched bitmaps add 64 reads of 128 bytes (256 beats) once
per render phase, and nothing else is read per tile. In the sparse frame of
the top-level test every list fits in one block, and a primitive block holds
three of its triangles, because each triangle brings three vertices of its
own. The reads of the frame's 3,678 touched tiles are given below, from the
reference model. They equal the render-fetch beats counted at the port.

=============================== ============ ==============
Reads per touched tile          One instance Four instances
=============================== ============ ==============
records, 1 beat                 1.00         1.19
list blocks, 4 beats            1.00         1.19
primitive blocks, 4 beats       0.42         0.80
bursts                          2.42         3.19
beats at 32 bytes per clock     6.67         9.17
=============================== ============ ==============

With four instances the two triangles of a tile can come from two binners,
so the tile takes two records and two list blocks, and an instance also
reads primitive blocks whose other triangles belong to tiles of other
instances.

The sparse test with ``+stores=none`` (``dv/tb/run_top`` with
``+test=sparse+insts=1+stores=none`` and
``+test=sparse+insts=4+stores=none``, seed 1, simulator sources of 1f6d1d1)
measured the figures below, as medians over the boundaries after the first
four tiles of each instance. The render phase is that of instance 0.

=================================== ============ ==============
Figure                              One instance Four instances
=================================== ============ ==============
fetch beats per touched tile        6.67         9.17
(bound)
tile gap                            26           26
tile period                         35           35
render phase, cycles per tile       38.0         38.5
first to last quad of a tile        8            8
last quad to its return             36           36
last return of a tile to the first  111          111
quad four tiles later
=================================== ============ ==============

The gap is three to four times the fetch bound, and the other cycles go round
the four depth contexts. A context comes back when qm_resolve takes its tile,
which without a store follows the tile's end at once, and the first quad of
tile n + 4 follows that take by 96 cycles (qm_resolve Unit Description,
section 5.2). Of the 111 cycles from the last return of a tile to the first
quad four tiles later, 96 are that chain and about 15 are the retire, blend
and tile done. One loop of about 155 cycles (8, 36 and 111) therefore
carries four tiles, about 39 cycles per tile, against the 38.0 and 38.5
cycles per tile of the render phase (155,705 cycles for 4,096 tiles with one
instance, 39,446 for 1,024 tiles at instance 0 of four). The fetch beats
take 16% and 22% of those cycles, so the fetch does not set the pace.

The test also prints, for each instance, the cycles of its render phase
against the model's tile work. The render phase runs from the change of the
sideband ``phase`` field at the bin barrier to its change at the render
barrier. The tile work is the sum over the instance's tiles of the largest
of the tile's quads, its resolved-color store beats and its render-fetch
beats, each at one per clock, plus the 256 beats of the bitmaps. The fetch
beats count each primitive block once per phase, so a block read again
after a cache eviction is not counted. The comparison is printed only and
does not decide the result. The runs above gave the figures below, over the
four instances where four are given.

=================== ================= ============= ===============
Run                 Render phase      Tile work     Cycles per work
=================== ================= ============= ===============
one instance        657,250           524,544       1.253
four instances      164,506 to        131,328       1.253 to 1.257
                    165,089
one, no store       155,705           31,043        5.016
four, no store      39,111 to 39,591  9,190 to      4.222 to 4.297
                                      9,372
=================== ================= ============= ===============

With the store the tile work is the store beats, and the ratio is the store
port's rate under the memory's WREADY stalls (qm_resolve Unit Description,
section 5.2). Without it the ratio is set by the depth-context loop.

9.3 Synthesis
-------------

``make synth UNIT=qm_tile_sched`` on the RTL of 5e4dce4 gives +194.6 ps of
WC setup slack, with 143,803 cells, 20,172 flops and 101 macros. The worst
path is the unpin of the primitive cache. The two tile queues take one
register file each.

10 Verification
===============

The unit tests are listed below. Both run three seeds.

============== ==========================================================================
Test           Content
============== ==========================================================================
``tile_sched`` DRAM model with random latency, records, lists and primitive blocks written
               by an encoder of the memory formats, tile order for 1, 2 and 4 instances,
               untouched tiles with descriptor loads, stored bits over two to five partial
               renders, lists of 9 to 11 blocks, abort and reset in mid-render, abort
               in the bitmap load, no read request in the 20 cycles after a job ends or
               aborts, an 8192 x 8192 target, reads outstanding at most 64 and reaching 64
``ts_phase``   four phase controllers joined by their sideband with stub binning: all
               four stop in one cycle, a stop while another instance waits at its final
               barrier, skewed streams with markers, late job starts, abort and restart,
               1 and 2 instances, 6 or more partial renders per frame at 1, 2 and 4
               instances with a stop in the first cycle after each of three releases, the
               outputs after reset, and the reset of one of two instances shown as one
               mixed sample and then a zero bundle: at the other's end-of-render barrier
               after two partial renders (phase wrapped to 0), where no barrier may be
               passed, at the first sample with every instance frozen, where no cut may
               be taken, and one sample after it, where the cut must come from the
               earlier one, and one sample of a far higher ``winp``, which must not raise
               the limit
============== ==========================================================================

The bound checkers cover the ``ts_su``, ``ts_rs`` and fetch address
handshakes, burst alignment, read data only with a read outstanding and its
tag at the head of the tag queue, phase counters of settled bundles of
running instances never two apart, every barrier pass on two samples of every
active bundle at the instance's phase, every cut on two samples of every
active bundle frozen with the largest ``cutp`` of the older one, stop requests raised only while binning, taken in the next cycle
and held until the release, both request inputs low after the release,
every internal queue written only when it has room,
every read chosen by the fetch arbiter in the priority of section 5, judged
against the primitive requests and the record, wait and ring state of the
list engines,
every record read and every merged list on a lane that equals its binner
modulo the instance count,
``ax_abort`` held for at least two cycles, and the owe bits zero while the
bundle shows ``active``.

11 Limitations
==============

A list engine follows one chain at a time, so a list of k blocks delays the
lane's tiles handled by the same engine by k - 1 DRAM latencies. A record
read is issued only when the record queue of its lane has room, and records
are requested tile by tile, so one full lane holds up the records of every
binner. The merge waits for all lists of a tile, so a slow binner delays the
whole tile.

A run of tiles with little raster work and no store is paced by the four
depth contexts. Each tile then takes about a quarter of the loop from its
tile command through the pipeline and the shader to its take by qm_resolve,
as section 9.2 shows.

With four instances every binner has one lane, 8 records and 16 list slots,
so a binner that touches many tiles with little work in each can still wait
for DRAM latency. The sparse case of the unit test uses one instance.

In the primitive cache the clear copy and the invalidate at render start each
still reach the 64 reference counts and both valid bits of every entry (640
flops) on one net.
