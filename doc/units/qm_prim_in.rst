=====================
qm_prim_in Datasheet
=====================

1 Function
==========

qm_prim_in takes triangle and marker beats from the triangle port, looks up
the cull mode, facing rule and scissor of each triangle in its own state
table, computes the exact doubled signed area, and removes triangles with a
zero area, a culled facing or an empty pixel box. A surviving triangle leaves
on ``pi_pw`` as a primitive record with its facing and its tile box, with its
vertices in input order. The unit also applies the run-ahead window, stops
binning at the cut of a partial render, and publishes its progress to
qm_tile_sched. It sustains one triangle per clock.

The unit is built from the modules below.

==================== ========================================
Module               Function
==================== ========================================
``qm_prim_in``       triangle input, window, cut and culling
``qm_prim_in_cull``  exact area, facing, culling and tile box
==================== ========================================

2 Ports
=======

The ports are listed below. Stream and control names follow the Design
Description, section 2.

======================= ===== ====== ===================================================
Port                    Dir   Width  Description
======================= ===== ====== ===================================================
``clk``, ``rst_n``      in    1      clock, asynchronous reset
``s_tri_tvalid``        in    1      triangle port valid
``s_tri_tready``        out   1      triangle port ready, from flops
``s_tri_tdata``         in    256    triangle or marker beat
``s_tri_tuser``         in    1      1 for a marker beat
``s_tri_tlast``         in    1      last beat of the frame
``ax_st_valid``         in    1      state table write
``ax_st_index``         in    8      state handle written
``ax_st_data``          in    256    state entry, bits 59:0 are kept
``ax_cfg_width``        in    14     render target width in pixels
``ax_cfg_height``       in    14     render target height in pixels
``ax_cfg_st_count``     in    9      state entries of the job, 1 to 256
``ax_job_start``        in    1      pulse at job start
``ax_abort``            in    1      high while the job is aborted
``ax_abort_drain``      in    1      pulse when the aborted job had not started
``ts_pi_limit``         in    32     accept a triangle only below this sequence number
``ts_pi_freeze``        in    1      accept no new triangle
``ts_pi_cut_valid``     in    1      a cut is in force, held until ``ts_pi_resume``
``ts_pi_cut``           in    32     the cut S
``ts_pi_resume``        in    1      pulse when binning resumes
``pi_ts_cutp``          out   32     one above the last accepted triangle
``pi_ts_winp``          out   32     progress for the window
``pi_ts_frozen``        out   1      frozen, no triangle in the pipeline
``pi_ts_ended``         out   1      the beat with ``tlast`` has been handled
``pi_pw_valid``         out   1      record valid
``pi_pw_ready``         in    1      record ready
``pi_pw_data``          out   350    primitive record ``QM_PR_*``
``pw_pi_room``          in    36     signed, three times the primitive blocks left over ``prim_wm``
``pw_pi_place``         in    1      a triangle was given its slot (event)
``lw_pi_room``          in    36     signed, free list blocks over ``list_wm`` less the entries in qm_list_wr
``lw_pi_done``          in    1      qm_list_wr took the last beat of a triangle (event)
``pi_ax_drop``          out   1      pulse when a beat is dropped
``pi_ax_drop_cause``    out   2      ``QM_DROP_SEQ`` or ``QM_DROP_STATE``
``pi_ax_cull_zero``     out   1      triangle culled for a zero area (event)
``pi_ax_cull_face``     out   1      triangle culled for its facing (event)
``pi_ax_cull_guard``    out   1      triangle culled outside the render target (event)
``pi_ax_cull_scissor``  out   1      triangle culled outside the scissor (event)
``pi_ax_win_wait``      out   1      triangle held only by ``ts_pi_limit`` (event)
``pi_idle``             out   1      no work held and the frame's input consumed
======================= ===== ====== ===================================================

3 Normal Operation
==================

3.1 Input and acceptance
------------------------

Beats enter a two-entry buffer, so ``s_tri_tready`` comes from flops and the
port still takes one beat per clock. Two stages follow, X and H. X forms the
tile span of the vertex box in x and y, each vertex clamped to the target,
and H holds their product, the list need of section 3.5, so the need is
known when the beat reaches the head. The beat at the head (H) is accepted,
dropped or held in each cycle by the rules of the Interface Specification,
section 2.3, which compare its sequence number with the window limit, the cut
and the last accepted sequence number in parallel. An accepted marker only
updates the progress. An accepted triangle reads its state entry and enters
the arithmetic pipeline. The ``FRAME_END`` and ``CUT_END`` tokens enter the
same pipeline, so they leave behind every triangle accepted before them.

The state table holds 256 entries of 60 bits (cull mode, ``front_cw``,
``scissor_en`` and the scissor) in a ``qm_ram_1r1w``. It is written from the
state broadcast and read at the head, one cycle before the entry is used.

3.2 Area and culling pipeline
-----------------------------

The pipeline has seven stages and one output register. The stages are listed
below.

===== ==============================================================================
Stage Work
===== ==============================================================================
1     the four 25-bit coordinate differences, vertex order in x and y, scissor bounds
2     eight partial products, vertex box in pixels
3     middle sums of the products, pixel box clamped to target and scissor
4     differences of the two products by piece, empty box
5     ``area2`` as a high part and a low part
6     carry of the low part folded into the high part
7     sign and zero of ``area2``, facing and cull decision
===== ==============================================================================

Each 25-bit difference d is split as ``d = 2^13 h + l`` with h a signed
12-bit piece and l an unsigned 13-bit piece. A product then takes three
multiplies of at most 12 x 14 bits, and the exact ``area2`` is never formed
as one 51-bit number. Stage 5 forms ``area2 = 2^26 H + L``, stage 6 moves the
bits of L above bit 25 into H, and stage 7 reads the sign from H and tests
zero on H and the low 26 bits of L. No stage holds more than one add of 32
bits or less on a path.

The pixel box is the vertex box divided by 256 and rounded down, clamped to
``[0, width - 1]`` and, with ``scissor_en``, to ``[sx0, sx1 - 1]`` (likewise
in y). The tile box is the clamped box shifted right by 5.

3.3 Output queue
----------------

Records enter a 12-entry queue. The head admits a triangle or token only
while the count of items in the pipeline and the queue is below 12, so the
pipeline never stalls and its stages carry no enable. Nine items are in
flight at the full rate, which leaves room for three records of
backpressure before the input slows. A culled triangle returns its credit at
stage 7.

The output record has the kind, the three vertices, the sequence number, the
state handle, the facing bit and the tile box set. The reference field and
every render field are zero. A token record has only the kind set.

3.4 Progress
------------

The progress outputs are listed below.

================ =================================================================
Output           Value
================ =================================================================
``pi_ts_cutp``   one above the sequence number of the last accepted triangle, 0 at job start
``pi_ts_winp``   the largest of ``cutp``, the last accepted marker and the sequence number of a triangle with a valid state handle at the head
``pi_ts_frozen`` ``ts_pi_freeze`` was high in the previous cycle and no triangle was accepted or in the pipeline
``pi_ts_ended``  the beat with ``tlast`` has been accepted or dropped
================ =================================================================

Markers do not move ``cutp``. A triangle at the head counts in ``winp``
whether or not the window lets it in, so a stream whose next triangle lies
far ahead does not hold back the limit of the other instances.

``winp`` never falls within a job and is never below ``cutp``, because the
window limit of every instance relies on it. An accepted triangle therefore
sets ``cutp``, ``winp`` and the base of ``winp`` (one above the last accepted
triangle, or the last accepted marker) in the same edge, and a triangle that
is dropped for its state handle is never counted.

3.5 Reserve counts
------------------

The unit keeps the counts of the Interface Specification, section 9.3, that
hold its own input. They are listed below.

=============== ==========================================================================
Count           Held from the acceptance of a triangle until
=============== ==========================================================================
``place_cnt_q`` ``pw_pi_place``, or the cull decision for a culled triangle
``need_q``      ``lw_pi_done``, or the cull decision, adding (tx1 - tx0 + 1)(ty1 - ty0 + 1)
``flight_q``    ``lw_pi_done`` or the cull decision, at most 128
=============== ==========================================================================

Outside a cut a triangle is accepted only while ``place_cnt_q`` is at most
``pw_pi_room`` and ``need_q`` at most ``lw_pi_room``. The counts hold every
triangle accepted before the head, so only the head itself is not yet in
them, and the instance holds back its own input from the cycle in which a
count passes its room, whatever the timing of the freeze. The stop requests of
qm_prim_wr and qm_list_wr stay at the watermarks. A triangle held by a count
waits until the triangles in flight are placed, which returns their counts
and leaves the room less only the blocks they took. A cut lets triangles
below S in whatever the counts, because the reserve covers them (Interface
Specification, section 10.9). The third count bounds the triangles in flight
to the depth of the need queue, also in a cut. The path to qm_list_wr holds
about 100 triangles (59 stages of qm_setup alone), so 128 never limits the
rate.

The need of each triangle travels beside the cull pipeline. A culled
triangle returns its need after stage 7. A kept one writes its need to a
128-entry ``qm_ram_1r1w`` queue, and each ``lw_pi_done`` returns the oldest,
because triangles reach qm_list_wr in the order they leave here and each
ends there with exactly one ``TRI_LAST`` or ``PRIM_END`` beat. Returns are
summed in a register before they reach ``need_q``, so a count can fall
up to three cycles after its event, which only holds triangles back longer.
At job start and on abort every count is cleared. After a release the counts
are zero, because every triangle below the cut has been placed and listed.

4 Partial Render
================

While ``ts_pi_freeze`` is high and no cut is in force, neither triangles nor
markers are accepted. Beats with errors are still dropped. The triangles
already accepted complete, and ``pi_ts_frozen`` rises one cycle after the
pipeline is empty of triangles.

When ``ts_pi_cut_valid`` rises the unit accepts triangles and markers below S
regardless of the window and the freeze. At the first head beat at or above
S it sends ``CUT_END`` and holds that beat until ``ts_pi_resume``. When the
beat with ``tlast`` is accepted first, ``FRAME_END`` is sent instead and no
``CUT_END`` follows. ``ts_pi_cut_valid`` must be low from the cycle after the
resume pulse, because a cut still in force would be applied again.

The resume pulse clears the cut. An instance whose input has ended sends
``FRAME_END`` again on resume, so list writing flushes an empty epoch and the
instance returns to its end-of-binning barrier. A cut that arrives after the
input has ended is ignored.

5 Errors, Abort and Reset
=========================

Dropped beats are reported by a one-cycle ``pi_ax_drop`` with the cause, one
cycle after the drop. The causes are those of the Interface Specification,
section 2.3.

While ``ax_abort`` is high the input buffer, the pipeline and the output queue
are emptied every cycle, and the unit takes and discards beats up to and
including the beat with ``tlast``, unless that beat had already been taken.
``pi_idle`` rises when the frame's input has been consumed and nothing is
held. The abort also clears the progress, the cut state and the last
sequence number, and the next ``ax_job_start`` opens the port again.
A job aborted before its ``ax_job_start`` has its whole frame still at the
input, so ``ax_abort_drain`` opens the port during the abort and the frame
is dropped up to its TLAST in the same way.

In reset every flop of control state is cleared, ``s_tri_tready`` and
``pi_pw_valid`` are low, and the port stays closed until ``ax_job_start``.
The state table is not reset and must be broadcast before the next job.

6 Verification
==============

The unit test ``dv/unit/prim_in`` drives random frames against a C++ model
written from the Interface Specification, sections 2 and 10.1. The frames mix
vertices across the guard band, small triangles, vertices on tile corners,
degenerate and collinear triangles, markers, sequence and state errors,
random scissors and target sizes, random gaps on the port and random
backpressure. The test model of qm_tile_sched drives a window from a slower
imaginary instance, stop requests, cuts at and above ``cutp`` and resumes.
Every record, every drop cause and ``cutp`` in every cycle are checked,
``winp`` at rest, for never falling and for never being below ``cutp``, and
so is the legality of every beat taken at the head. The test model of
qm_prim_wr and qm_list_wr returns each record's slot and end after random
delays, and twelve frames with small rooms check that no triangle is taken
outside a cut while a count passes its room, and that the counts at rest
equal the needs of the clamped vertex boxes computed by the model. Frames include aborts and
resets at random points. A stream without gaps or backpressure measures 1.000
triangles per clock on seeds 1 to 3 (``dv/bin/run_unit prim_in`` on commit
c58168c).

The bound checker ``qm_prim_in_sva`` checks both handshakes, the flushing of
the record stream only under abort, token records with no field but the
kind, ordered tile boxes, the credit invariant of the output queue, that
nothing leaves the head after the end or the cut, that ``cutp`` and ``winp``
never fall within a job, that ``winp`` is never below ``cutp``, that the
triangles in flight stay within 128 and that the list need is returned once
nothing is in flight.
