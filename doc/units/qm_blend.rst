==========================
qm_blend Unit Description
==========================

1 Function
==========

qm_blend holds the two color slots of the instance and blends retired quads
into them in retire order. It takes one quad (16 samples) per clock in both
target formats and writes the result ten cycles after the retire handshake,
or later for a quad that must wait for an older write at its position. When
the tile end of a context has passed the write stage, the unit reports the
slot to qm_resolve, which reads it out and prepares it again through the slot
access port of section 6. The numerics are those of the Interface
Specification, section 10.7.

The unit is built from the modules below.

================== =======================================================
Module             Function
================== =======================================================
``qm_blend``       color slots, blend pipeline and slot access for resolve
``qm_blend_f16``   RGBA16F blend of one sample in fp32
``qm_blend_slot``  one color slot of sixteen sample banks
``qm_blend_u8``    RGBA8 blend of one sample in integers
================== =======================================================

2 Ports
=======

The ports are listed below. Configuration signals are stable while a job
runs. ``ax_cfg_format`` is registered on entry and takes effect one cycle
after it changes.

======================== ===== ====== ===================================================
Port                     Dir   Width  Description
======================== ===== ====== ===================================================
``clk``, ``rst_n``       in    1      clock, asynchronous reset
``ax_abort``             in    1      drop every quad in flight
``ax_cfg_format``        in    1      ``QM_FMT_RGBA8`` or ``QM_FMT_RGBA16F``
``ax_cfg_clear_color``   in    64     fast clear value as a slot sample
``ax_st_valid``          in    1      state table broadcast
``ax_st_index``          in    8      state entry written
``ax_st_data``           in    256    state entry (``QM_STE_*``)
``or_rt_valid``          in    1      retired quad or ``TILE_END``
``or_rt_data``           in    412    retire beat (``QM_RT_*``)
``zs_rt_ready``          in    1      qm_zs ready on the retire stream
``bl_rt_ready``          out   1      qm_blend ready on the retire stream
``zs_bl_late_valid``     in    1      late result, ``QM_LATE_LAT`` cycles after a quad
``zs_bl_late_pass``      in    16     late-test pass mask
``bl_rs_done_valid``     out   1      pulse when a tile end has passed the write stage
``bl_rs_done_ctx``       out   2      depth context of the tile
``bl_rs_done_cslot``     out   1      color slot of the tile
``rs_bl_*``, ``bl_rs_*`` both  --     slot access port (section 6)
``bl_ax_discard_err``    out   1      pulse on a discard by a state without the discard flag
``bl_idle``              out   1      no quad or tile end in the pipeline
``bl_or_replay``         out   1      the oldest parked quad is ready to replay
``bl_obs_write_valid``   out   1      pulse when the slot write of a retired quad is issued
``bl_obs_write_tag``      out   8      tag of that quad, from ``QM_RT_TAG``
======================== ===== ====== ===================================================

A retire beat is taken when ``or_rt_valid``, ``bl_rt_ready`` and
``zs_rt_ready`` are all high. ``bl_rt_ready`` is low in the cases of section 5
and high throughout an abort.

3 Color Slots
=============

Each slot holds a 32x32 tile at 4x MSAA and contains 16 banks of 256 words
of 64 bits, one ``qm_ram_1r1w`` per bank. Bank 4 p + s holds sample s of
pixel p of every quad, so one word address reads or writes a whole quad.
The word layout depends on the format, as shown below.

=========== ==================== ================= ================================
Format      Word address         Bits of a word    Contents
=========== ==================== ================= ================================
RGBA16F     {qy, qx}             63:0              one sample, R in bits 15:0
RGBA8       {0, qy, qx[3:1]}     32 qx[0] + 31:0   one sample of quad qx, R in bits 7:0
=========== ==================== ================= ================================

At RGBA8 the two quads of a horizontal pair share a word, and each is written
with its half of the two-bit write mask. A resolve read of one word therefore
returns two quads.

Each slot has 256 cleared bits, one per quad. A set bit makes the quad read
as ``ax_cfg_clear_color`` (its low 32 bits at RGBA8) in both the blend and the
resolve path. A blend write stores all 16 samples of the quad, taking the
destination value for samples it does not change, and clears the bit.

4 Pipeline
==========

Stage n holds a quad n cycles after its retire handshake. The stages are
listed below.

===== ===============================================================================
Stage Work
===== ===============================================================================
s1    state read, destination read issued, discard check, source and constant
      converted to fp32, RGBA8 source scaled, RGBA8 constant registered
s2    destination and cleared bit, destination converted to fp32, 1 - x of source
      and constant before rounding, RGBA8 source rounded, RGBA8 constant scaled
s3    late-test mask applied, 1 - x of destination, every 1 - x rounded, saturation
      compare, factors chosen, RGBA8 constant rounded
s4    11x24 products in two parts, RGBA8 factor selection
s5    products summed and rounded, operand order and signs, RGBA8 products
s6    operand alignment, RGBA8 sum
s7    add and normalization, RGBA8 divide by 255 and merge
s8    fp32 rounding, min and max
s9    rounding to fp16, blend disable and channel write mask, slot write
      command registered in each bank
s10   slot write, cleared bit reset, tile done
===== ===============================================================================

The factor 1 - x is formed from the fp16 fields of x. Below one it is
1 + abs(x) or 1 - x on the grid of 2^-24, and from one up it is abs(x) + 1
or abs(x) - 1 on the grid of x, so no add is wider than 17 bits. Every result fits
the fp32 significand except 1 + abs(x) for a subnormal x, which carries one
guard bit and no sticky bit into the rounding. Each 1 - x is computed in the
stage after its input arrives, because the constant and the destination come
from RAM late in their cycle.

Every factor is chosen in s3. The source and constant candidates are picked
by the factor code alone, so the destination 1 - x, which is formed in s3,
passes only the final AND-OR. The saturation factor compares the source alpha with the
exact 1 - da in s3, taken as the truncated value and its guard bit. Rounding
1 - da to fp32 never steps over an fp32 value, so the pick is the same as that
of a compare against the rounded factor. The 11x24 product is formed as a
24x6 and a 24x5 part in s4 and summed in s5. The operand order of the sum is
taken from the unrounded products in s5, because rounding never reverses it.

The RGBA16F path uses 64 fp32 lanes, one per channel of each sample. The
RGBA8 path runs beside it in 64 integer lanes and its result is held to s10,
so both formats write in the same stage. The RGBA8 lane registers the
constant as read in s1 and converts it one stage behind the source, because
the state table read leaves too little of s1 for the scale. The rounded
constant is still ready in s4 where the factors are selected, and the lane
has no stall, so the constant travels with its own quad. A quad whose tile holds its slot
and has no older quad at its position pending is therefore written 12 cycles
after its return, counting the two retire cycles of qm_order.

The RGBA8 destination is selected from its half of the slot word and
registered in qm_blend at the end of s2, and the lane takes it in s3
(``dst_s3``). The slot read and the selects fill most of s2, and a lane flop
placed directly behind its input pin would be left almost none of the period
when the lane is laid out as a block of its own (Quamash-TBR Implementation,
section 2.2).

``bl_obs_write_valid`` is asserted for exactly one cycle per retired quad, in
s10, where the slot write of the quad is issued. It is asserted also for a
quad that writes nothing, because every sample was discarded, failed the
late test or was outside the coverage mask, and for a quad dropped for a
discard error. ``bl_obs_write_tag`` carries the tag of the retire beat in the
same cycle. Tile ends do not assert it. The cycles from the retire handshake
(``or_rt_valid``, ``bl_rt_ready`` and ``zs_rt_ready`` high at a clock edge,
cycle 0) to ``bl_obs_write_valid`` are listed below.

============================================ ========= ==========================
Quad                                         Format    Cycles to the write
============================================ ========= ==========================
not parked                                   RGBA8     10
not parked                                   RGBA16F   10
not parked, late-tested (discard or depth)   either    10
parked at the interlock (section 5)          either    10 after its replay
============================================ ========= ==========================

A late-tested quad takes no extra cycle, because its late result arrives in
s3 and is applied there. The figures are measured by the unit test
(``make test``, ``blend``).

The write mask of a sample is its bit of the coverage mask, of the late pass
mask and of the shader's pixel keep mask. A quad with any discarded pixel and
a state whose ``discard`` flag is clear writes nothing and pulses
``bl_ax_discard_err`` in s2. A quad with no sample left is not written and its
cleared bit is kept.

5 Ordering
==========

A quad reads its destination in s1 and writes it in s10, and a read in the
cycle of the write returns the old word. A quad must therefore not enter s1
while any quad at the same slot and position that still has a sample to
write is in s1 to s9. Both halves of an RGBA8 word count as different
positions.

The sample mask of a quad is cleared for its discarded pixels as the quad
enters s1, a quad with a discard error is suppressed from s2, and from s4 the
mask also holds the late pass mask. An older quad whose mask is empty, or
that is suppressed, is no hazard, so a quad behind one that writes nothing
is not held.

A quad that meets the interlock is accepted from the retire stream all the
same and is placed in a four-entry interlock buffer, so the quads behind it
in qm_order keep retiring at one per clock. A later quad at a position held
in the buffer is placed behind it, unless the late result of the held quad
has arrived and leaves it no sample to write. A quad with no sample left
after discard is never parked, because what it reads does not matter. The
oldest entry is replayed into s1 once its position is clear, or at once
when it has nothing to write, and its late result has arrived, which qm_zs
sends ``QM_LATE_LAT`` cycles after the retire handshake whether or not the
quad was parked. A replayed quad carries its late result in its mask from
s1. Entries leave in the order they arrived, so the writes of every position
stay in retire order.

A replay owns s1 in its cycle, so it waits for a cycle in which the retire
port has no beat for s1: no beat, or a beat that parks. A beat held back for
a replay could be a returned quad that then loses its bypass in qm_order
(qm_order Dispatch and Ordered Retire, section 3.3). A beat that parks is
taken in the cycle of a replay. While the head is ready, ``bl_or_replay``
asks qm_order to leave a cycle free of queued work, which comes with the
first cycle without a return to retire. qm_order counts the returns that pass
over a waiting replay against its wait limit (qm_order Dispatch and Ordered
Retire, section 3.6), so a run of returns in every cycle is ended by holding
new quads at its input. The quads behind the head at its position are pending
meanwhile, and qm_order selects no tile end.

A late-tested quad (``QM_RT_LATE``) that entered from the retire port has its
late result in its mask only from s4. In s2 and s3 it is passed, which means
that a later quad at its position enters s1 as if it were not there. The
successor of a quad that fails every sample of the late test is therefore
written 12 cycles after its return (Interface Specification, section 3.3). In
its s1 cycle the passing quad is checked against that quad, now in s3 with
the late result of the cycle or in s4. If it writes after all, the passing
quad is withdrawn. It is cleared from s2 and placed in the buffer ahead of a
quad parked in the same cycle, and its destination read is dropped. Its late
result arrives ``QM_LATE_LAT`` - 1 cycles after the withdrawal, in the late
slot that its own entry to s1 left free. One buffer entry is held while a
passing quad is in s1, so a quad passes only with room for it.

A tile end must follow every write of its tile, so it does not enter s1
while the buffer holds an entry or a passing quad is in s1. It is placed in
the buffer behind them instead and replayed in its turn. It has no position
and no late result to wait for, and a later quad is never placed behind it.
A tile end held on the retire port would also hold every return of the
next tile in qm_order, where each of them loses its bypass and queues behind
later returns. With the tile end in the buffer, the port is held for it only
while the buffer is full.

qm_order holds a quad back from retire while the quad before it at its
position can still be in s1 to s9, unless that quad has every covered pixel
discarded or fails the late test (qm_order Dispatch and Ordered Retire,
section 3.4). The buffer therefore takes only a quad that linked to an empty
chain in qm_order and came back from the shader within a few cycles of its
dispatch, and a quad that returned within two cycles after the retire of a
late-tested quad that writes. The retire stream otherwise runs at one quad
per clock without replays.

``bl_rt_ready`` is low in the cases below.

============================================ ================================================
Case                                         Reason
============================================ ================================================
a quad needs the buffer and it has no room   no room, counting the entry held for a passing
                                             quad in s1
a tile end needs the buffer and it has no    the same
room
============================================ ================================================

Since the pipeline and the buffer keep order from s1 on, every write of a
tile is done when its tile end reaches s10.

6 Slot Access Port
==================

qm_resolve reaches a slot only while no quad of a tile bound to it is in the
pipeline, so the port has no ready signals and wins every bank access of its
slot. The signals are listed below.

======================= ===== ====== ================================================
Signal                  Dir   Width  Description
======================= ===== ====== ================================================
``rs_bl_init_valid``    in    1      pulse that sets or resets every cleared bit of a slot
``rs_bl_init_cslot``    in    1      slot
``rs_bl_init_clear``    in    1      1 for a fast clear, 0 before a load
``rs_bl_rd_valid``      in    1      read one word address of every bank
``rs_bl_rd_cslot``      in    1      slot
``rs_bl_rd_addr``       in    8      word address (section 3)
``bl_rs_rd_data``       out   1024   bank b at bits 64 b, cleared quads substituted
``rs_bl_wr_valid``      in    1      write one word address
``rs_bl_wr_cslot``      in    1      slot
``rs_bl_wr_addr``       in    8      word address
``rs_bl_wr_bank``       in    16     banks written
``rs_bl_wr_half``       in    2      32-bit halves written, ``2'b11`` at RGBA16F
``rs_bl_wr_data``       in    1024   bank b at bits 64 b
======================= ===== ====== ================================================

``bl_rs_rd_data`` is valid in the cycle after ``rs_bl_rd_valid``. Writes do
not change the cleared bits, so a load resets them with an init pulse first.

Every slot registers its write command (enable, word address and half mask)
in each of its 16 banks, because one mask bit drives the mask pins of all the
macros of a bank. A blend write forms the command in s9 and takes its data
from the lanes in s10. A resolve write is held in qm_blend with its data and
reaches the banks in the cycle after ``rs_bl_wr_valid``. The read address of a slot is taken from the blend
whenever the blend reads that slot, and from ``rs_bl_rd_addr`` otherwise.

The delayed resolve write creates one read-after-write case. A read of a
word in the cycle after the resolve write to it returns the old word, both
from the resolve port and from s1. qm_resolve never reads a slot that it is
loading. A quad of a loaded tile can retire only after qm_resolve has bound
the slot in qm_order, which is two cycles after the last load write, so its
s1 read comes at least three cycles after that write's port cycle. The
table below gives the cycle of the bank access for each kind of access,
counted from its port cycle.

====================== ============== ======================================
Access                 Bank cycle     Note
====================== ============== ======================================
resolve read           0              data on ``bl_rs_rd_data`` in cycle 1
resolve write          1              data held in qm_blend for one cycle
resolve init           0              cleared bits only
blend read             s1             destination of the quad
blend write            s10            command registered in s9
====================== ============== ======================================

7 Tile End and Abort
====================

``bl_rs_done_valid`` is driven from s10 of the tile end and carries its
context and slot. It comes 10 cycles after the retire handshake of the
tile end, or 10 cycles after its replay when it was parked. During ``ax_abort`` every stage and the interlock buffer are
emptied, retire beats are accepted and dropped, and ``bl_idle`` is high from
the cycle after the abort is raised. The slots and state table keep their
contents.

8 Verification
==============

The unit test ``dv/unit/blend`` drives random retire streams against a C++
model of the Interface Specification, section 10.7, that uses the host fp32
arithmetic. The results of seeds 1 to 3 on the RTL of 25e3584 (``make test``,
unit ``blend``) are listed below. Every seed passed.

================================================ ==============================================
Check                                            Result
================================================ ==============================================
every factor with every operation, both formats  75 of 75 pairs blended
slot contents after every tile                   equal to the model, bit for bit
write masks, sample masks, late masks, discard   random per quad, discard errors counted
back-to-back quads at one position               one hot position per tile, two in one tile of
                                                 four, which fails about half its quads in the
                                                 late test
interlock buffer                                 3,513 to 4,009 quads parked per seed, buffer
                                                 full
interlock decision of every retired quad         equal to a model of section 5; per seed 62 to 70
                                                 quads passed an older quad with every pixel
                                                 discarded, 74 to 94 one with every sample
                                                 failing the late test, 37 to 54 a parked quad
                                                 with nothing to write, and 45 to 60 quads with
                                                 nothing to write were not parked at a hazard
withdrawal of every passing quad                 equal to the model; per seed 72 to 96 quads
                                                 passed one waiting for its late result, 43 to
                                                 57 of them were withdrawn
tile ends                                        park decision equal to the model, 129 to 133 of
                                                 160 per seed parked, every ``bl_rs_done_valid``
                                                 10 cycles after the handshake or replay of its
                                                 tile end
retire handshake to ``bl_obs_write_valid``       10 cycles in both formats, every quad checked
================================================ ==============================================

Each sample lane can be synthesized alone (``make synth UNIT=qm_blend_f16``
and ``make synth UNIT=qm_blend_u8``) with the settings and constraints of the
unit, so its inputs and outputs carry the 563 ps port delays. The unit and its
lanes are mapped with the area script of ABC, which on the RGBA16F lane took a
third of the CPU time of the speed script and left more slack. The figures of
the current RTL are listed below.

============== ======== ====== ============ ============
Design         Cells    Flops  WC setup     ABC CPU time
============== ======== ====== ============ ============
qm_blend_f16   41,068   3,764  +703.0 ps    63 s
qm_blend_u8    13,026   1,045  +636.3 ps    16 s
============== ======== ====== ============ ============

The worst RGBA16F path is the factor select of s3, and every stage of the
lane has at least 700 ps of slack. The worst RGBA8 path is the scale of the
source in s1, from ``src_s1``.

The whole unit is synthesized by ``make synth UNIT=qm_blend``, with the lanes
kept as modules. The figure of the RTL of 25e3584 is given below.

============== ======== ======= ====== =========== ============ ============
Design         Cells    Flops   Macros Area (um2)  WC setup     TNS
============== ======== ======= ====== =========== ============ ============
qm_blend       906,202  81,282  68     129,052.9   +321.7 ps    0.0 ps
============== ======== ======= ====== =========== ============ ============

The worst path runs from the retire data (``or_rt_data``) to
``bl_rt_ready`` between the two port delays, from the color slot of the beat
through the position compare of the interlock and the park decision (428 ps
of logic). It had +228.6 ps (521 ps of logic) while a tile end waited for an
empty buffer, and +356.3 ps before the withdrawal from s1 and the replay
request. The state table read in s1
reaches 142 lane input pins through one gate of the row select in the RAM
wrapper (700 ps). The RGBA8 lanes therefore register the constant before any
logic, as described in section 4.

The checker ``dv/sva/qm_blend_sva.sv`` holds the retire handshake, the
alignment of the late result with s3 or with a parked quad, the separation of
the slot access port from the blend's own accesses, the rule that a
suppressed quad is never written, room in the interlock buffer at each push
and never more than four entries, a free late slot at each withdrawal, a
replay only after its late result and never beside a beat that enters s1, a
tile end into s1 from the retire port only with an empty buffer and no
passing quad, a tile end taken whenever the buffer has room, and
``bl_obs_write_valid`` with every slot write and never with a tile end.
