=====================
qm_prim_wr Datasheet
=====================

1 Function
==========

qm_prim_wr packs the surviving triangles of ``pi_pw`` into the 128-byte
primitive blocks of the Interface Specification, section 5.1, writes each
closed block to the instance's primitive region, and passes every record on
to qm_setup on ``pw_su`` with its primitive reference filled in. A triangle
leaves as soon as its reference is known. ``FRAME_END`` and ``CUT_END`` leave
only after every block write of the unit has its B response, so a downstream
flush implies that the primitive blocks are in DRAM. The unit packs one
triangle per clock when blocks fill with strips.

The unit is built from the modules below.

================== ======================================
Module             Function
================== ======================================
``qm_prim_wr``     primitive block packing and references
``qm_prim_wr_mw``  closed block queue and bin write port
================== ======================================

2 Ports
=======

The ports are listed below.

======================== ===== ====== ===================================================
Port                     Dir   Width  Description
======================== ===== ====== ===================================================
``clk``, ``rst_n``       in    1      clock, asynchronous reset
``pi_pw_valid``          in    1      record valid
``pi_pw_ready``          out   1      record ready, from flops
``pi_pw_data``           in    350    primitive record without reference
``pw_su_valid``          out   1      record valid
``pw_su_ready``          in    1      record ready
``pw_su_data``           out   350    primitive record with reference
``pw_mw_aw_valid``       out   1      bin write address valid
``pw_mw_aw_ready``       in    1      bin write address ready
``pw_mw_aw_addr``        out   40     block address
``pw_mw_aw_len``         out   2      always 3, four beats
``pw_mw_w_valid``        out   1      write data valid
``pw_mw_w_ready``        in    1      write data ready
``pw_mw_w_data``         out   256    block bytes, lowest beat first
``pw_mw_w_strb``         out   32     always all ones
``pw_mw_w_last``         out   1      fourth beat
``pw_mw_b_valid``        in    1      write response, always accepted
``pw_mw_b_resp``         in    2      not used, qm_axi_regs handles error responses
``ax_cfg_inst``          in    2      this instance's number
``ax_cfg_prim_base``     in    4x40   primitive region base per instance
``ax_cfg_prim_blocks``   in    4x32   region size in blocks per instance
``ax_cfg_prim_wm``       in    4x32   block watermark per instance
``ax_job_start``         in    1      pulse at job start
``ax_abort``             in    1      high while the job is aborted
``ts_bin_release``       in    1      pulse when the epoch's blocks are released
``pw_pi_room``           out   36     signed, 3 (blocks left - ``prim_wm``)
``pw_pi_place``          out   1      a triangle was given its slot (event)
``pw_ts_stop_req``       out   1      blocks left below the watermark
``pw_ts_oom``            out   1      a block was needed and none was left
``pw_ax_block``          out   1      a new primitive block was opened (event)
``pw_idle``              out   1      no work held and no write outstanding
======================== ===== ====== ===================================================

3 Packing
=========

3.1 Open block
--------------

The open block is held in flops: ten 72-bit vertices, eight 21-bit triangle
words, the vertex and triangle counts, and the block's index and address.
For each triangle the unit finds the local index of each vertex, stores the
vertices that are new, and writes the triangle word at the next slot. The
reference is the block index shifted left by 3 plus the slot.

A vertex is new when it differs in x, y or z from every vertex of the open
block and from the earlier vertices of the same triangle. The triangle fits
when the block has a free slot and the vertices after it number at most ten.
A triangle that does not fit closes the block and opens the next one, where
its vertices take the indices 0, 1 and 2 in input order (fewer when two are
equal).

3.2 Pipeline
------------

Packing takes two stages behind a two-entry input buffer, and the vertices
and the triangle word of a committed triangle reach the block flops one cycle
after the commit. The stages are listed below.

===== ==============================================================================
Stage Work
===== ==============================================================================
C     the three vertices compared with the stored vertices, with the vertices
      still on their way to the block flops, with the three vertices of the
      triangle in stage D, and with each other
D     local indices, fit, slot and reference, counts, block close
W     new vertices and the triangle word written into the block flops
===== ==============================================================================

The stored vertices compared in stage C lack those of the two triangles
committed last. The comparisons with the triangle in stage W and with the
triangle in stage D cover them. Stage D takes the index of a match with the
stage D triangle from the indices that triangle was given. A generation bit
that toggles when a block closes marks the earlier matches as stale when the
previous triangle opened a new block. Stage D therefore needs no comparison
of its own, and one triangle is committed per clock. The late write keeps
the decoded write selects of the 720 vertex flops off the fit logic. The
block image merges the stage W triangle, so a block that closes right after
it is complete.

When a queue entry for a closed block is free and the region is not
exhausted, a triangle in stage D is committed in the cycle it arrives,
whether it fits or not. Otherwise it waits one cycle and is committed when
its registered fit shows that it stays in the open block. This keeps the fit
logic out of the ready path.

3.3 Block writes
----------------

A closed block is built from the open block flops, with unused triangle
slots, unused vertices and the reserved bytes zero, and enters a two-entry
queue with its address ``prim_base + 128 * index``. The address of each
queued block is sent in order on the AW channel, and its four data beats
follow on W once the address has been sent. Up to 15 bursts may wait for
their B responses.

The write rate limits packing only when blocks close faster than one per
four clocks. Strips close a block every eight triangles. Independent
triangles close one every three triangles and pack at about 0.72 triangles
per clock.

4 Tokens
========

A ``FRAME_END`` or ``CUT_END`` in stage D first closes the open block, if it
holds a triangle. It is sent on ``pw_su`` when the block queue is empty and
every B response has returned. Triangles behind it wait, which costs nothing
because no triangle follows a token before the next epoch starts.

5 Block Allocation
==================

The unit takes the region of its instance from the per-instance vectors by
``ax_cfg_inst``. Blocks are used from index 0 at ``ax_job_start`` and again
after each ``ts_bin_release``. The outputs to the phase controller are listed
below.

==================== ==============================================================
Output               Condition
==================== ==============================================================
``pw_ts_stop_req``   ``prim_blocks`` minus the blocks opened in the epoch is below ``prim_wm``, during a job, one cycle after the count changes
``pw_pi_room``       three times ``prim_blocks`` minus the blocks opened in the epoch minus ``prim_wm``
``pw_pi_place``      one cycle after a triangle leaves stage D with its slot
``pw_ts_oom``        a triangle in stage D must open a block and none is left, held until the abort
==================== ==============================================================

A triangle that finds no block stays in stage D, so the unit stops consuming
until the abort. The region is never written beyond ``prim_blocks``.

The room is kept in thirds of a block, because a block holds at least three
triangles and n triangles need at most n / 3 new blocks, rounded up, from any
state of the open block. qm_prim_in compares its count n of triangles
without a slot with the room, ``n <= 3 (P - prim_wm)``, without a divide.
The product 3 (``prim_blocks`` - ``prim_wm``) is
registered from the configuration two cycles ahead and loaded at job start
and release, and each opened block takes 3 from the room, so the
configuration must be static from two cycles before ``ax_job_start``, as
qm_axi_regs keeps it. qm_prim_in holds back triangles against the same room
(qm_prim_in Datasheet, section 3.5), so at the freeze the n triangles in
flight number at most 3 (P - ``prim_wm``) + 1. With the W of a catch-up they
need at most P - ``prim_wm`` + (W + 1) / 3 blocks, rounded up, which is below
P when ``prim_wm`` holds the reserve of the Interface Specification, section
10.9.

6 Abort and Reset
=================

While ``ax_abort`` is high the input buffer, stage D, the output buffer and
the open block are dropped. Closed blocks whose address has not been sent are
dropped as well, but an address that is being presented is held until it is
taken. Every burst whose address has been sent gets its four data beats, and
``pw_idle`` rises when every B response has returned.

In reset the control flops are cleared and ``pi_pw_ready``, ``pw_su_valid``
and both write valids are low. The memory interconnect is reset with the
instance, so outstanding B responses are not awaited.

7 Verification
==============

The unit test ``dv/unit/prim_wr`` drives strips, fans, meshes from a small
vertex pool (with equal vertices inside one triangle and vertices that differ
only in z), independent triangles and mixtures, with tokens, releases and
random regions of several instances. A packer written in C++ from Interface
Specification, section 5.1 predicts every block image, every address and
every reference. A memory model with random AW and W stalls and B latencies
decodes each burst and compares it with the packer's next block. Every token
is checked to leave after the B responses of all earlier blocks. Segments
include aborts, resets in mid-traffic with writes outstanding, and regions
small enough to run out, where ``pw_ts_oom`` and the last accepted triangle
are checked. At every rest point the stop and the room are compared with the
packer's blocks left, and the slot events with the triangles placed. On a strip stream without stalls the unit packs 1.000 triangles
per clock, and 0.723 to 0.724 with independent triangles, on seeds 1 to 3
(``dv/bin/run_unit prim_wr`` on commit c58168c).

The bound checker ``qm_prim_wr_sva`` checks both record handshakes, the AW
and W handshakes (which also hold through an abort), burst length, alignment
and strobes, W only after its address, B responses only when expected, the
block counts, that a token leaves only after every B response, that the
registered room product is correct at each start and release, and that the
room follows the blocks left.
