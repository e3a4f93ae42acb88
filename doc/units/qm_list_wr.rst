=================================
qm_list_wr Unit Description
=================================

1 Function
==========

qm_list_wr appends every (tile, sequence number, primitive reference) that
qm_bin_walk lists to that tile's list in DRAM, in the formats of Interface
Specification, sections 5.2 to 5.5. It takes one aligned 2x2 tile group per
clock on ``bw_lw`` and appends to up to four tiles in that clock, one in each
parity bank. List blocks come from the instance's free ring. At the end of
each binning phase it writes back every cached tail, writes the touched
bitmap and reports ``lw_ts_flushed`` after the last B response.

The unit is built from the modules below.

================== =======================================================
Module             Contents
================== =======================================================
qm_list_wr         input slice, phase sequence, record re-miss reads
qm_list_bank       one bank: the two modules below, victim buffer and line
                   store
qm_list_bank_look  s2 of a bank: spare input entry, tags, line state,
                   pending queue, last entry RAM
qm_list_bank_place s3 to s5 of a bank: deltas, entry encoding, tail state
                   RAM, placement, block requests, record re-miss queue
qm_list_line       write-combining lines and write jobs of one bank
qm_list_victim     victim buffer of one bank
qm_list_enc        entry encoder (two varints)
qm_list_alloc      free ring indices, prefetch buffer, watermark
qm_list_bmp        touched bitmap in four parity banks, bitmap layout
qm_list_wb         write-back engine on the bin-write port
================== =======================================================

Tile (tx, ty) lives in bank 2 (ty & 1) + (tx & 1), under the bank index
128 (ty >> 1) + (tx >> 1). The bit of a group's mask, the cache bank, the
bitmap bank and, with four instances, the owning instance are the same
number.

2 Ports
=======

Memory ports follow the Design Description, section 2.3. The ports are listed
below.

==================== ====== ====== ==============================================
Port                 Dir    Width  Description
==================== ====== ====== ==============================================
``clk``              in     1      clock
``rst_n``            in     1      asynchronous reset, active low
``bw_lw_*``          in     85     tile group ``QM_BW_*`` and tokens
``ax_cfg_insts``     in     3      active instances, for the bitmap layout
``ax_cfg_inst``      in     2      selects this instance's entry of the vectors
``ax_cfg_ring_addr`` in     4x40   free ring base, 128-byte aligned
``ax_cfg_ring_size`` in     4x32   free ring entries
``ax_cfg_list_wm``   in     4x32   list block watermark
``ax_cfg_rec_base``  in     4x40   tile record array
``ax_cfg_bmp_base``  in     4x40   touched bitmap area
``ax_job_start``     in     1      reset the ring indices and clear all state (pulse)
``ax_abort``         in     1      drop all state and drain transactions
``ts_bin_release``   in     1      release the epoch's blocks (pulse)
``ts_job_done``      in     1      job done (pulse), ends the allocator's run
``lw_pi_room``       out    36     signed, free count - ``list_wm`` - entries in the banks
``lw_pi_done``       out    1      the last beat of a triangle (``TRI_LAST`` or ``PRIM_END``) was taken (event)
``lw_ts_stop_req``   out    1      free blocks below the watermark
``lw_ts_oom``        out    1      a block was needed and the ring was empty
``lw_ts_flushed``    out    1      end of binning written back (pulse)
``lw_ax_block``      out    4      bank b was granted a list block (event)
``lw_idle``          out    1      no work and no outstanding transaction
``lw_mc_*``          both   --     control read port for the free ring
``lw_mr_*``          both   --     bin read port for tile record re-misses
``lw_mw_*``          both   --     bin write port for blocks, records and bitmap
==================== ====== ====== ==============================================

The unit never drives ``r_ready`` low. Read and write responses other than
OKAY are ignored here, because qm_axi_regs aborts the job on them.

3 Append Path
=============

3.1 Pipeline
------------

Every bank runs its own pipeline, so a stall in one bank holds only that
bank. Each tile of a group's mask becomes an op in its bank, and each bank
takes its op as soon as it is ready. The group leaves the input slice once
every bank of its mask has taken the op, so a bank's valid never waits for
the ready of another bank, and each bank still sees the groups in order.
``TRI`` and ``TRI_LAST`` beats are appended alike, and ``PRIM_END`` beats
are accepted and dropped. The stages are listed below.

======= ==================================================================
Stage   Work
======= ==================================================================
s1      input slice, touched bitmap read of the group's four tiles
s2      tag lookup, hit or miss, line install, last entry RAM read and
        write
s3      sequence and reference deltas (two 32-bit subtractions)
s4      varint encoding, entry length 2 to 10 bytes, tail state RAM read
s5      placement, block allocation, tail state write, write job
s6      byte-masked line write, line capture for a write job
s7      job queue push with the captured line
======= ==================================================================

Each bank holds one spare entry in front of s2. An op that arrives while s2
is busy waits there, and the bank's ready to the input slice is the
registered state "spare entry empty". The accept of a group is therefore the
AND of four flops, and no s2 decision of one bank reaches the input slice or
another bank. A bank that stalls takes one more op into its spare entry and
then holds the input, so a stall costs the input as many cycles as it lasts
and a stream without stalls keeps four tiles per clock.

The last sequence number and reference of a line are read and written in s2,
so an op reads the value written by the op before it. The tail state is read
in s4 and written in s5. When the op in s5 writes the line that the op moving
from s4 reads in the same cycle, the written state is forwarded to s5 in
place of the RAM data.

3.2 Tail cache
--------------

Each bank holds 32 lines, 128 for the unit. The tags and flags of a line are
flops, because the lookup compares all 32 at once. The record state is held
in two 32-deep ``qm_ram_1r1w`` arrays, one read in s2 (last entry) and one
read in s4 (tail state), and the write-combining copy of the open block in a
32 x 1024 ``qm_ram_1r1w`` with byte write mask in qm_list_line. The line
state is listed below.

============ ====== ============= =========================================
Field        Bits   Storage       Meaning
============ ====== ============= =========================================
tag          14     flops         bank index of the tile
valid, nru   2      flops         line valid, not recently used
pending      1      flops         waiting for the tile record
queued       5      flops         appends waiting in the pending queue
last_seq     32     last entry    sequence number of the last entry
last_ref     32     last entry    reference of the last entry
head, tail   2x32   tail state    first and last block numbers
offset       7      tail state    bytes used in the tail block
written      7      tail state    bytes of the tail block already in DRAM
count        32     tail state    entries in the list
============ ====== ============= =========================================

The victim is a free line if there is one, else the first line whose
not-recently-used bit is clear, else any line. Lines that are pending or have
queued appends are never chosen. A victim may still have appends in s3 to s5,
because the install travels behind them and captures the line in s6 after
their writes.

3.3 Entries
-----------

An entry is placed at the tail block's offset when offset + length <= 124.
Otherwise the block closes, the entry goes to byte 0 of a new block, and a
write job is queued for the closed block. The job writes the bytes from the
written mark to the offset, zero fill up to byte 123 and the new block number
in bytes 127:124, all in one strobed burst. A closing block is read out of
the line RAM in the same cycle as the first entry of the new block is
written, and the read returns the old contents, so the line is reused at once.

3.4 Misses
----------

A miss installs the tile in a victim line at once. The source of the tile's
record state depends on the touched bit and the victim buffer, as listed
below.

===================== ================ ===========================================
Touched bit           Victim buffer    Record state
===================== ================ ===========================================
clear                 --               new list, first entry takes a new block
set                   live entry       taken from the victim buffer, no read
set                   no entry         read at ``rec_base + 32 t`` on ``lw_mr``
===================== ================ ===========================================

A record read does not block the bank. The miss and every later append to the
same tile wait in the bank's 16-entry pending queue, in order, and the bank
goes on with other tiles. When the record returns the queue is replayed in
front of new input. Up to four record reads per bank are outstanding.

The record beat is registered in qm_list_wr and written into both line state
RAMs of its bank one cycle later. In that cycle the response owns both RAM
write ports, so the bank starts no op in s2 and holds s5.

An evicted line becomes a write job for its open block piece and a record
write, and its record is kept in one of the bank's 32 victim buffer slots
until the record write has its B response. A re-miss is served from the
slot, which then stops matching, so a record is never read while a write to
it is outstanding. A tile that is evicted while still in s3 to s5 has no slot
yet, and a re-miss on it waits in s2 for that short time. When a tile is
evicted again before its earlier record write has its B response, the later
record write waits for it.

The touched bitmap is set with a bit-granular write mask, so no
read-modify-write is needed and a read in the same cycle as a write to
another bit of the word is still correct. A bitmap read in s1 does not see a
bit set by s2 in the same cycle or later. An op in the spare entry, and an op
entering s2, therefore compare their tile with the tile whose bit s2 sets and
take the bit from there. The set leaves s2 late in the cycle, so
``qm_list_bmp`` registers it and writes the macro one cycle later. A look in
that cycle takes the registered bit, so looks see the bitmap as if the set
had been written at once.

3.5 Block allocation
--------------------

The allocator keeps the free count (producer minus consumer), the count
taken in the epoch and a 128-entry prefetch buffer. It reads 32 ring entries
per burst on ``lw_mc`` as long as the buffer has room for a further 32, the
ring holds a free entry beyond those already fetched and no earlier burst
waits for its grant. Entries beyond the producer index may be fetched,
because the ring is never written, but they are not handed out. Banks that
need a block in s5 are served in bank order from the head of the buffer, up
to four per clock. A bank registers the granted block and its s5 op uses it
in the next cycle, so the grant, which depends on the requests of all four
banks, never reaches the stall of a bank. A block allocation therefore
stalls its bank for one cycle. The fetch address is computed from copies of
the ring address and size registered one cycle earlier, so the configuration
must not change during a job.

The allocator's run ends at an abort and at ``ts_job_done``, so its checks
hold only within a job and the next descriptor may set another ring size.

The room is the free count less ``list_wm`` and less one block for every
entry that has entered a bank and not yet been appended, because each entry
can need one new block. It is loaded with ``ring_size - list_wm`` at job
start and release, when no entry is in a bank, and then changes by the
appends, grants and entries of each cycle, registered once before the add.
Grants are counted from their register, and a grant comes at least one cycle
before its append, so a grant reaches the room with its append or earlier,
which can only lower the room. The delay leaves the room late only for
entries entering a bank, and the end of their triangle leaves
qm_prim_in's count later still. A triangle is counted there from its
acceptance until ``lw_pi_done`` and here by its entries from the bank entry
on, so it is counted twice for a while and never not at all.
``lw_ts_stop_req`` is high while the free count is below ``list_wm``.
qm_prim_in holds back triangles against the room, so at any freeze the room
less the need in flight is at least minus T, and ``list_wm`` of (W + 1) T
leaves W T for the catch-up (Interface Specification, section 10.9).
``lw_ts_oom`` is set when a bank needs a block and the ring holds none for
it, and it holds until a job start or an abort. The bank then stalls.

3.6 Write-back
--------------

Each bank queues up to two write jobs. A job holds a piece of a block with its
captured line, a record write (victim buffer slot) and a close of a block that
is not cached (a re-miss served from the victim buffer whose first append
closes the old tail). The engine takes jobs from the banks in round robin and
sends them as bursts of one to four beats with byte strobes, one beat per
clock. A piece covers only the beats that hold written, filled or pointer
bytes. Up to 256 bursts wait for their B responses.

The parts of a job go out in the order piece, record write, close. The
engine takes the next job in the cycle in which the last beat of the current
one is queued, never from the same bank. A job is therefore taken at the
earliest in its first cycle at the head of its queue, and its record write
issues at the earliest one cycle later.

A record write issues only while no earlier record write of the same tile
waits for its B response. The victim buffer compares the tile of the head
job's slot with the tiles of every issued slot of its bank and registers the
result as the blocked flag (``rd_blocked``). It also registers the tile and
record of the head slot, so neither the compare nor the slot select lies in
the cycle of the issue. The flag takes the B responses of the cycle in which
it is computed into account, and it is set in the first cycle of a new head
job, whose slot is read from that cycle on. The registers therefore add no
cycle to a record issue, and a record write that waits for a B response
issues in the cycle after that response. The engine forms the issue and the
pop of each bank from that bank's own flag.

4 End of Binning
================

4.1 Flush
---------

``CUT_END`` or ``FRAME_END`` is taken from the input, and the unit then runs
the steps below.

1. Wait until no op is in any bank and every pending queue is empty.
2. Walk the 32 lines of all four banks together, writing back every valid
   line as an eviction (open block piece and record).
3. Wait until every job has been sent, then write the 8 KB bitmap in 64
   bursts of four beats.
4. Wait for every B response and pulse ``lw_ts_flushed``.

After the flush the unit waits for ``ts_bin_release`` or a job start. After a
release the bitmap and the tail cache are cleared (64 cycles), the producer
index moves by the number of blocks taken in the epoch, and binning resumes.
An instance whose input has ended receives ``FRAME_END`` again after the
release and then writes a bitmap of zeros.

4.2 Bitmap layout
-----------------

The bitmap of one bank is 64 words of 256 bits, word w holding bank rows
2w and 2w + 1. The part of each owner is assembled from bank words as listed
below, bit i of beat p going to bit i of the 32 bytes at ``bmp_base + 32 p``.

========= ===================================================================
Instances Beat p of the bitmap area
========= ===================================================================
4         word p mod 64 of bank p >> 6, which is owner p >> 6
2         owner p >> 7, with j = p mod 128, holds row j of bank 0 (owner 0)
          or bank 1 (owner 1) in bits 127:0 and row j of bank 3 or bank 2
          in bits 255:128
1         tile row p, with bit 2 m from bit m of row p >> 1 of bank
          2 (p & 1) and bit 2 m + 1 from the same row of the next bank
========= ===================================================================

5 Job Start, Abort and Reset
============================

``ax_job_start`` sets the ring full (free count = ``ring_size``), drops the
prefetch buffer and clears the bitmap and the cache. Prefetch bursts still in
flight at that moment are counted and their data dropped. The input is not
accepted until the bitmap is clear.

While ``ax_abort`` is high the input is accepted and dropped, the banks drop
every op, queued append and job, and the engine completes only the burst it
has started. Read data still in flight is accepted and dropped. ``lw_idle``
rises when every B and R response is back, and the state is cleared when the
abort ends.

In reset every valid and ready output is low. The input opens one cycle after
reset is released. The RAM contents are not reset, so a job start is needed
before any input is taken. From reset to the first job start no read or write
request and no ``lw_ts_flushed`` or ``lw_pi_done`` pulse is made, whatever an
op register that is not reset holds.

6 Performance
=============

The append rate depends on the tail cache hit rate. The figures below were
measured by the unit test (``make test``, ``list_wr``) on the RTL of
a84b073 with 20% backpressure on AW and W, write responses
in order after 10 to 200 cycles, and the input valid in every cycle.

============================================== ==============================
Stream                                         Rate
============================================== ==============================
full-target triangle, 16 x 8 new tiles         4.0 tiles per clock
eight such triangles, cached after the first   4.0 tiles per clock
full-target triangle, 256 x 256 new tiles      0.39 tiles per clock
single-tile triangles, mesh order              1.0 triangle per clock
single-tile triangles, scattered on 256 x 256  0.39 triangles per clock
============================================== ==============================

A single-tile triangle takes one input beat, because its end travels with its
group (``TRI_LAST``). On tiles that do not fit the cache every
append evicts a line, which costs a record beat and a block piece of one beat
(two when the piece crosses a 32-byte boundary). The sustained rate is
therefore about half the W beats accepted per clock, 0.4 tiles per clock at
80% W acceptance. Outstanding evictions are bounded by the 128 victim buffer
slots and 256 bursts awaiting B, which sustain this rate up to about 300
cycles of write latency. A new tile needs a block at once, so a burst of new
tiles longer than the 128 buffered ring entries runs at the ring prefetch
rate.

7 Parameters and Storage
========================

The parameters of qm_list_wr are listed below. qm_top sets none of them, so
the defaults are the configuration that is built and tested.

============== ======= ==================================================
Parameter      Default Meaning
============== ======= ==================================================
``LINES``      32      tail cache lines per bank
``VB_N``       32      victim buffer slots per bank
``PEND_N``     16      pending queue entries per bank
``REMISS_N``   4       record reads outstanding per bank
``BUF``        128     ring prefetch buffer entries
``BW_W``       85      width of ``bw_lw_data``, equal to ``QM_BW_W``
============== ======= ==================================================

The storage of one instance is listed below.

=================================== ============ ===================================
Array                               Bits         Implementation
=================================== ============ ===================================
line copies, 4 banks x 32 x 1024    131,072      ``qm_ram_1r1w``, byte mask
touched bitmap, 4 banks x 64 x 256  65,536       ``qm_ram_1r1w``, bit mask
tail state, 4 banks x 32 x 110      14,080       ``qm_ram_1r1w``
last entry, 4 banks x 32 x 64       8,192        ``qm_ram_1r1w``
line tags and flags, 4 x 32 x 22    2,816        flops
victim buffer, 4 banks x 32 x 184   23,552       flops
write responses awaited, 256 x 8    2,048        flops
pending queue, 4 banks x 16 x 69    4,416        flops
write jobs, 4 banks x 2 x 1181      9,448        flops
ring prefetch buffer, 128 x 32      4,096        flops
=================================== ============ ===================================

The unit is laid out as the blocks below, each kept as a module of its own by
a ``keep_hierarchy`` attribute on its instance. A bank block holds its own
logic and RAMs, with ``qm_list_bank_look`` and ``qm_list_bank_place``
flattened into it, and its victim buffer and line store are separate blocks.
The cells are those of ``make synth UNIT=qm_list_wr`` and include the macros.
The unit has 396,765 cells and meets the clock at WC by 119.7 ps.

================ ========= ================ ======
Block            Instances Cells per block  Macros
================ ========= ================ ======
qm_list_wr       1         5,199            0
qm_list_bank     4         18,264 to 18,274 3
qm_list_victim   4         43,052 to 44,007 0
qm_list_line     4         13,646           16
qm_list_alloc    1         50,071           0
qm_list_wb       1         31,072           0
qm_list_bmp      1         9,599            16
================ ========= ================ ======

8 Verification
==============

The unit test ``list_wr`` drives random tile streams through a C++ DRAM model
with random latency, AW and W backpressure and in-order responses per port.
After every flush it decodes every list from DRAM by the Interface
Specification, sections 5.2 and 5.3, and compares it with per-tile lists
built by the stimulus. The checks are listed below.

=========================================================== =====================
Check                                                       Scenario
=========================================================== =====================
decoded lists, record fields and zero fill match            every epoch
every byte decoded was written in this epoch                every epoch
no list byte written twice in an epoch                      every epoch
blocks are exactly the next ring entries, none twice        every epoch
bitmap bytes (Interface Specification, sections 5.4, 8.1)   1, 2 and 4 instances
empty bitmap after a release with the input ended           ``empty``
no record read while a write to it is outstanding           every epoch
no second record write before the first B response          every epoch
re-miss with the record write outstanding reads nothing     ``remiss``
second eviction of that tile waits for the first B          ``remiss``
first append after that re-miss closes the full tail block  ``remiss``
re-miss after the B response reads the record once          ``remiss``
walk rate of full-target triangles printed                  ``full-*``
append rate of single-tile streams printed                  ``mesh``, ``scattered``
stop request against free count and watermark               every epoch
room at the flush                                           every epoch
one triangle end event per ``TRI_LAST`` or ``PRIM_END``     every epoch
out of memory, abort, idle with nothing outstanding         ``after-abort``
abort in a flush with B held, idle only after every B       ``after-flush-abort``
reset in mid-traffic, job start right after                 ``after-reset``
no request and no epoch pulse from reset to the job start   every reset, 64 idle cycles after power-on
reset in mid-traffic, write backpressure, 64 idle cycles    ``after-reset-idle``
=========================================================== =====================

The unit test ``list_alloc`` runs the allocator alone with random requests,
releases, watermarks, out of memory, aborts and job starts while ring reads
are in flight. It checks every block handed out against the ring contents of
the current job, the bank order of partial grants and the stop request, and
a first case of two completed jobs with ring sizes 1024 and 64 whose second
descriptor is stored several cycles before its start, with the checkers
bound.

The bound checkers ``qm_list_wr_sva``, ``qm_list_wr_bank_sva`` and
``qm_list_wr_alloc_sva`` hold the port handshakes, burst alignment, the
flushed pulse, unique tags, exclusive victim buffer entries, queue bounds,
a granted block held by its s5 op until the append and never granted in the
append cycle, the room at the flush and the allocator's
conservation rules within a job. For the record write order they require
that a record issues only when no other victim buffer slot of its tile is
issued or holds an earlier eviction, that the registered tile and record
are those of the head slot at the issue, that the blocked flag is high while
another record of the head job's tile awaits its B response, and that the
flag equals that test except in the first cycle of a new head job.
``qm_list_wb_sva`` keeps a queue of the bursts awaiting B and requires that
no record write issues while an earlier write to the same record waits.

``dv/formal/list_alloc`` proves with PDR, unbounded, that the allocator hands
no ring position out twice in an epoch, that each block handed out is the
ring entry at its position, that free plus taken blocks equal the ring size,
and that a release returns every block taken. The proof uses a ring of 8
entries, an 8-entry prefetch buffer and two banks, and takes about a minute.
The same rules appear as ``a_conserved``, ``a_epoch_bound``,
``a_grant_free``, ``a_grant_buffered`` and ``a_release_full`` in the bound
checker.
