====================================
Quamash-TBR Verification Plan
====================================

1 Approach
==========

Quamash-TBR is checked against one transaction-level reference model, written
from the Interface Specification without reference to the RTL. The model takes
a job (descriptor, state table, instance count) and the triangle streams of
every instance, and produces the per-tile lists of every binner and epoch and
the final color, depth and stencil images. The top-level testbench runs one,
two or four Verilated ``qm_top`` instances against a shared DRAM model, a
shader model and one geometry model per instance, reads the lists and the
surfaces back from DRAM and compares them with the model bit for bit. Where
the model and the RTL disagree, the specification decides which one is fixed.

Each unit also has a self-checking unit test (``dv/bin/run_unit``), bound
checkers run in every simulation, two blocks carry formal proofs, and planted
faults show whether the unit tests catch a fault. The sideband protocol is
model-checked as the Sideband Protocol Model describes.

The model does not simulate partial renders. A tile is stored and reloaded
without loss, so the final image equals a single render of every accepted
triangle in global sequence order. Partial renders change only the epochs into
which the lists are split, and the testbench gives the model the cuts it
observes on the sideband.

2 Reference Model
=================

2.1 Inputs and outputs
----------------------

The model is plain C++17 with no simulator dependency. Its inputs and outputs
are listed below.

================ ===========================================================
Item             Content
================ ===========================================================
job              descriptor fields, state entries, instance count
streams          triangle and marker beats per instance, with TLAST
cuts             sequence number of each partial-render cut
shader           knobs of the deterministic shader function
load sources     initial color samples and D24S8 per tile
lists            per binner and epoch, per tile, (sequence, reference) pairs
primitive blocks per binner and epoch, the 128-byte blocks
images           color samples, D24S8 and resolved color per pixel
error counts     sequence drops, state drops, discard errors
================ ===========================================================

2.2 Rules followed
------------------

Culling, the pixel and tile boxes, edge functions, the fill rule, sample
positions and the binning predicate follow the numeric definitions of the
Interface Specification. The depth plane is evaluated with the integer steps
of the depth plane section, at the tile of each sample. Blending, format
conversion and resolve follow the blend and resolve sections. RGBA16F blending
uses host binary32 arithmetic with one rounding per step. Every step is kept a
separate operation, so no compiler can fuse a multiply and an add.

Triangles are rendered per quad in global sequence order. A quad is the set of
covered samples of one triangle in one 2x2 pixel group, and the shader result
for each of its pixels is a function of (sequence, state, x, y) only. The
stencil test comes first, then the depth test, then the color write.

2.3 Readings where the specification is open
--------------------------------------------

The model and the testbench implement the readings below where the
specification leaves a point open or states it in two ways.

==== ======================================================== ========================================================
No.  Question                                                 Reading implemented
==== ======================================================== ========================================================
1    Sample and D24S8 stores of edge-tile pixels outside the  Not compared. Only pixels inside the target are checked
     target                                                   in the sample surfaces.
2    Resolve of four zeros                                    The sum is -0 only when all four are -0.
3    Triangle whose sequence number equals the preceding      Dropped, as the acceptance rules say, although the
     marker                                                   marker only excludes lower numbers.
4    End-of-binning barrier with a stop present when every    Final, as the binning phase sequence says, so the cut of
     instance has ended                                       that phase makes no epoch.
5    Stores counted by the frame-end target                   The resolved color store only, as the frame-end budget
                                                              counts two resolves and a last burst. The frame_end test
                                                              stores no samples and no D24S8.
==== ======================================================== ========================================================

3 Testbench
===========

3.1 Components
--------------

The testbench is a set of C++ templates on the Verilated top class, so the
same code builds against ``Vqm_top`` and against a header-only port mock. The
components are listed below.

============== ========================================================================================================
Component      Function
============== ========================================================================================================
DRAM model     sparse byte memory shared by every instance, one AXI4 slave port per instance, random read latency, AR,
               AW, W and B backpressure, SLVERR and DECERR on chosen address ranges, for whole bursts or for the read
               beats inside a range
shader model   takes quads with random backpressure and returns each after a random latency in random order, with
               optional reverse batches and bad tags. A quad whose return is on offer holds its tag until the return is
               taken
geometry model one per instance, triangle and marker beats with TLAST, random TVALID gaps, one beat held back on
               request
APB driver     setup and access phases, waits for PREADY, keeps PRDATA and PSLVERR, offsets and fields from the
               register header ``sw/qm_regs.h``
job builder    descriptor, state table, full free rings, parameter buffer areas, surfaces, load data and guard bytes
               around the resolved surface
decoders       touched bitmaps, tile records, list chains, primitive blocks and the three surfaces, compared with the
               model
harness        clocks every instance, wires the sideband, records cuts and binning barriers, applies resets, runs the
               job and checks it
============== ========================================================================================================

3.2 Checks on every run
-----------------------

The checks made on every top-level run are listed below. Cycle R is the first
cycle in which ``rst_n`` is high after a reset.

================ ======================================================================================================
Interface        Check
================ ======================================================================================================
AXI read         INCR, 32-byte beats, one to four beats, no 128-byte crossing, at most 64 reads outstanding, RREADY
                 high with RVALID, AR stable until accepted, no read of an address with a write of the same instance
                 outstanding
AXI write        same burst rules, WLAST on the last beat, AW and W stable until accepted, no byte written twice in one
                 phase except in the tile record arrays, no AW handshake to a 32-byte line that a read of any instance,
                 accepted in an earlier cycle, has not answered in full
quad dispatch    tag not in flight, nonzero mask, zero pad bits, state in the table, every masked sample inside the
                 target and covered
reset            while ``rst_n`` is low and in cycles R, R + 1 and R + 2, the ready outputs of the streams, every AXI
                 valid, PREADY and ``irq`` low and the sideband bundle zero. From cycle R + 3 to the instance's first
                 DESC_LO write, ``m_axi_arvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_quad_tvalid`` and
                 ``s_tri_tready`` low
tile lists       snapshot at every end-of-binning barrier, equal as sets of (sequence, reference) per tile, in sequence
                 order, record fields consistent with the chain, reserved record bytes zero
list blocks      the blocks of an epoch are the ring entries that follow those of the epoch before, and each serves one
                 chain only
primitive blocks byte-exact against the model for every epoch
surfaces         resolved color, color samples and D24S8 bit for bit, guard bytes around the resolved surface unchanged
sideband         the largest ``cutp`` in the first cycle that every active bundle shows active and frozen with a stop
                 present splits the model's epochs, phase counters of the bundles that show ``active`` never two apart,
                 stop rises only with an even phase and falls only within six cycles of a barrier reached by every
                 active bundle or of a bundle that shows abort or drops ``active``, every accepted triangle lies below
                 the window limit or the cut in force on its instance (below), ``winp`` never falls within a job and is
                 never below the ``cutp`` of the cycle before
registers        INFO value, PSLVERR and zero data on an unmapped offset, DONE or ABORT_DONE at the end, ERR bits
                 against the model (drops and the last cause, stray tags, discard errors), AXI error capture (class,
                 response, address), ERR.REMOTE on the other instances of an aborted job, ``irq`` low after IRQ_CLEAR
progress         job completes within a cycle limit, no stretch of 200,000 cycles without a handshake
================ ======================================================================================================

The window check is made on every instance against the bundles that the
instance sampled, a mixed capture of a reset included (Interface
Specification, sections 9.1, 9.2, 9.3, 9.5 and 11.2). Because a triangle
shows in ``cutp`` two cycles after its acceptance, a change of the ``cutp``
of an instance to a nonzero value from cycle t + 1 to t + 2 is taken as a
triangle accepted in cycle t, whose sequence number is that ``cutp`` less
one. With L(t) the limit of the bundles sampled in cycle t, it must lie
below min(L(t - 3), L(t - 4)). While a cut S is in force in cycle t it must
lie below S instead. The cut is in force from cycle u + 3, with u the first
of two consecutive cycles in which every active bundle shows ``active`` and
``frozen``, up to the cycle in which the end-of-render barrier that follows
is passed. No triangle accepted from the first cycle in which an active
bundle drops ``active`` is checked, unless that instance's ``rst_n`` is low
in that cycle or the cycle before. A DESC_LO write to an instance that shows
neither ``active`` nor ``abort`` starts its check again. Every run prints,
per instance, the number of triangles checked, of those one below the limit
and of those taken in the first cycle that the limit allowed.

The tests counters, blend_latency, frame_end, tile_gap, binner_rate, window,
window_nomarker, partial, partial_additive, reset_sweep, input_rules,
state_count, seq_top, job_repeat and store_order also read the event counters after the job
(``dv/tb/qm_measure_regs.h``). The job counts must equal the model, run with
the cuts seen, and the quad, beat and shader-wait counts the ports. The kill,
tag-wait and phase-cycle counters are held within bounds, and CNT_WAIT_WINDOW
is checked in the window tests only, within 8 plus 4 cycles per episode of the
cycles that the sideband shows ahead of the limit. CNT_WAIT_SLOT is not
compared.

3.3 Bound checkers
------------------

``dv/top.mk`` builds ``qm_top`` with Verilator into ``build/top2``, with every
checker of ``dv/sva`` and ``--assert``, so a failing assertion ends the run.
A run with ``+error_limit=N`` goes on past the first N - 1 failures, prints
their count at the end and fails.
``dv/tb/qm_top_probe.vlt`` makes the ``or_rt`` retire stream, the readies
``zs_rt_ready`` and ``bl_rt_ready`` and the color-slot bindings
``rs_or_bind_*`` (Design Description, section 2) readable from the testbench
without changing the product RTL.

The streams of 15 unit-internal modules and four queues without a
``qm_fifo_clr`` are checked by the files listed below. A stream that an abort
drops is flushed by the abort signal of its module. Valid ports with no ready
carry only the known-value rules of ``qm_hs_sva``, which take effect only in a
four-state simulator.

============================== ========================================================================================
File                           Checks
============================== ========================================================================================
``qm_fifo_count_sva.sv``       queue count equal to pushes minus pops, within the depth, no push into a full queue
                               without a pop, no pop from an empty one
``qm_axi_regs_wr_sva.sv``      client AW, W and B, master AW, W and B and the error capture of qm_axi_regs_wr, with the
                               known-value rules only on client W
``qm_axi_regs_port_bind.sv``   qm_axi_regs_wr, qm_axi_regs_rbuf input and output, counts of the read buffer RAM and of
                               its two output registers
``qm_bin_walk_port_bind.sv``   triangle and block streams of the scan and group walks, output to qm_list_wr, count of
                               the block queue of qm_bin_walk
``qm_blend_port_bind.sv``      write command of qm_blend_slot
``qm_list_wb_sva.sv``          bank jobs and write port of the list write-back engine
``qm_list_wr_port_bind.sv``    qm_list_wb
``qm_order_port_bind.sv``      retire stream, late results, count of the dispatch queue of qm_order and of the retired
                               tag ring of qm_order_alloc
``qm_prim_in_port_bind.sv``    input and output of the cull pipeline
``qm_raster_port_bind.sv``     setup input, job, walk, stamp output and counter events of the raster stages, with the
                               HiZ block field of the job free to change
``qm_resolve_port_bind.sv``    tile command, depth commands, load AR and R, slot bindings, HiZ initialization and color
                               load writes of qm_resolve_prep, the tile command and the load address flushed by the
                               abort
``qm_tile_sched_port_bind.sv`` entry streams of both bins of qm_ts_lists
``qm_zs_port_bind.sv``         pending counter events of qm_zs_pend_ctx, input, poison and sum of qm_zs_range
============================== ========================================================================================

qm_order_chain has no valid and ready pair and carries no checker of this
kind. The cover statements of the checkers are not counted, because no build
uses ``--coverage-user``.

The progress checkers of qm_resolve_store (``a_resolve_progress``,
``a_samp_progress`` and ``a_zs_progress``) fail when the resolve, sample or
D24S8 engine holds work and takes no step in 16,384 cycles in which the
store port can take a burst, that is in which both the AW and the W queue of
qm_resolve_store have room. A cycle in which either queue is full is not
counted. The queues are held full by the B response latency, AWREADY and
WREADY, which AXI does not bound, and Interface Specification, section 4.3,
requires the store order at any write response latency. A burst of another
engine is pushed only in a cycle with room, so an engine that is passed over
without limit still fails its checker.

Two assertions of qm_top_sva keep the reads of ID 1 and 2 inside the render
phase. ``a_render_end_reads`` fails when such a read is outstanding at the
port as a render phase ends, that is when the phase counter of ``sb_out``
steps from odd to even with ``active`` high. ``a_render_reads_in_render``
fails when an address of ID 1 or 2 is first presented in a cycle in which
``sb_out`` does not show ``active`` with an odd phase. It judges only new
addresses, because an abort drops ``active`` while an address already
presented waits for its handshake. With the write check of section 3.2 they
cover the order of a read before a later write of another ID, which neither
AXI nor Interface Specification, section 4.2 gives. The DRAM model takes read
data at the AR handshake, so a break of that order would show in no image.
The RTL has no read outstanding at a render end, because each read has a
consumer that needs its last beat and the render end waits for that
consumer. Section 11.4 lists the planted faults that these checks catch.

``qm_tile_sched_fetch_sva`` is bound in qm_ts_fetch and checks the fixed
priority of the render-fetch arbiter (qm_tile_sched Tile Scheduler, section
5) at every read that the arbiter chooses. A list engine has a block due
when it holds a record, waits for no next pointer and has a free slot in its
ring, and the checker takes these from the engine's own flops. The rules are
listed below.

================================ ======================================================================================
Assertion                        Rule
================================ ======================================================================================
``a_fetch_prim_first``           no other read is chosen while a primitive block is requested
``a_fetch_list_before_record``   no record is chosen while a list engine has a block due
``a_fetch_list_before_bitmap``   no bitmap burst is chosen while a list engine has a block due
``a_fetch_list_lane_order``      no list block is chosen while an engine of a lower lane has a block due
``a_fetch_list_engine_due``      a list block is chosen only from an engine that has a block due
================================ ======================================================================================

3.4 Knobs
---------

The main knobs of the models and their defaults are listed below.

========================= =========== ================================================================================
Knob                      Default     Meaning
========================= =========== ================================================================================
read latency              8 to 200    cycles from AR to the first R beat
AR, AW stall              0.1         probability that the ready is low
W stall                   0.2         write backpressure rate
B delay                   0 to 16     cycles from the last W beat to B
B delay floor             none        least B delay of the writes to one surface, store_order ``+slow``
shader latency            20 to 2,000 cycles from dispatch to return (20 to 40 for the tile-gap and frame-end
                                      measurements)
reverse batch             0           quads held and returned last first (64 with ``+order=reverse``), the oldest of a
                                      batch after 50 to 100% of the latency maximum
bad tag rate              0           returns with a tag not in flight, at most ``bad_tag_limit`` of them when it is
                                      set
TVALID gap                0.1         probability of an idle input cycle
shader alpha, color range 0 to 1      fp16 values drawn by the shader
special rate              0           NaN, infinity, subnormal and negative values
discard rate              0           per pixel, states that may discard
bad discard rate          0           per pixel, states that may not discard
========================= =========== ================================================================================

3.5 Model and harness self-tests
--------------------------------

The tests below run in ``make test`` from the repository root. Only the RAM
check reads RTL, the wrapper and the register-file models of ``dv/models``.
The FP16 test needs the Python packages pytest and softfloatpy.

================================================== ====================================================================
Command                                            Content
================================================== ====================================================================
``make -f dv/unit/model/test.mk test-model``       watertight coverage on jittered meshes and fans, conservative tile
                                                   sets, depth plane within 0.75 LSB, lists once per tile and in order
                                                   with valid references, image independent of the return order under
                                                   the ordered-retire rule, ownership maps, primitive packing, input
                                                   errors, fp16 rounding at every binade boundary, every scene file
``make -f dv/unit/model/test.mk test-fp16-blend``  model RGBA16F blend against softfloat for every factor and operation
                                                   on random operands with subnormals, infinities, NaN, negative values
                                                   and codes at binade edges, directed sums at every binade boundary,
                                                   and the RGBA16F resolve
``make -f dv/unit/model/test.mk test-tb-selftest`` decoders on memory images written in the specified formats, planted
                                                   faults found, DRAM port against a scripted master (a write under an
                                                   outstanding read and read errors on one beat and on a whole burst
                                                   included), harness against an idle mock, the window
                                                   check on fabricated bundles, which must fail a limit that rises a
                                                   cycle early, a limit that falls a cycle late after a reset and a cut
                                                   taken a cycle early, store_order on fabricated events, which must
                                                   fail a tile passed after its last quad retired, a late result with
                                                   no quad due, a retired quad with no late result, a stray slot write
                                                   and a quad with samples and no slot write, and must pass a quad that
                                                   discarded every pixel without one, abort_writes on fabricated
                                                   events, which must fail a response taken in the cycle before ``irq``
                                                   rises, a build of the top-level test on the mock, the known-failure
                                                   verdicts of ``dv/tb/run_top`` and of ``make test`` on fabricated
                                                   logs and exit statuses, and the cover-point check on fabricated
                                                   logs, which must fail when a failed run, a listed known failure or a
                                                   run that crashed after its closing line holds the only evidence of a
                                                   point
``make -f dv/unit/model/test.mk test-ram``         ``qm_ram_1r1w`` in four-state Icarus, with ``QM_ASAP7_MACROS`` and the
                                                   macro models and without, at depths 8, 16, 32, 64, 128, 200 and
                                                   512 and widths 64, 40 and 130 with 8, 5 and 10 mask bits, random
                                                   masked writes and reads against an array in the testbench, every
                                                   read checked for X and for its data
================================================== ====================================================================

The order-independence test retires the quads of a random scene in a random
return order under the ordered-retire rule, and reports that the image differs
in plain return order, which shows that the scene is sensitive to order. The
binade cases take the largest code T of every fp16 exponent and form T plus 0,
1/4, 1/2, 3/4 and 1 of its ulp through the conversion, an add blend, a
subtract blend and the resolve. T is odd, so half an ulp rounds up into the
next exponent, and 65504 plus half an ulp (65520) becomes infinity. The value
2047.75 x 2^-24 must give 0x0800.

4 Scene Files
=============

Directed cases are small text files in ``dv/tests/cases``. Each line holds one
item, and ``#`` starts a comment. Coordinates are in 1/256 pixel, or in pixels
with a trailing ``p`` (``12.5p``). The items are listed below.

================================================= =====================================================================
Item                                              Meaning
================================================= =====================================================================
``target W H rgba8|rgba16f``                      render target
``flags color_load zs_load store_color ...``      descriptor flags
``insts N``, ``window W``                         instance count and run-ahead window
``clear COLOR DEPTH STENCIL``                     clear values
``shader seed= color=lo,hi alpha=lo,hi ...``      shader knobs, also ``special``, ``discard``, ``bad_discard`` and
                                                  ``depth``
``state N key=value ...``                         state entry (``cull``, ``scissor``, ``ztest``, ``zwrite``,
                                                  ``stencil``, ``sfront``, ``sback``, ``discard``, ``zout``, ``blend``,
                                                  ``wmask``, ``const``)
``tri INST SEQ STATE x0 y0 z0 x1 y1 z1 x2 y2 z2`` triangle beat
``marker INST SEQ``, ``last INST``                marker beat, TLAST on the last beat
``cut SEQ``                                       cut for model-only runs (small rings at the top level)
================================================= =====================================================================

The cases are listed below.

================ ======================================================================================================
Case             Content
================ ======================================================================================================
tile_corners     vertices on tile corners, a fan around a tile corner, additive
guard_band       a guard-band pair over the whole target, one half listing no tile, a triangle that misses the target,
                 a culled sliver
reverse_return   two quads on one pixel with a non-commutative blend
depth_order      ALWAYS then LESS, LESS then GREATER, stencil depth-fail
blend_rgba16f    RGBA16F with special values, every operation, a write mask
input_errors     dropped triangles and a discard on a non-discarding state
skewed_streams   four instances, markers, an early end, two cuts
edge_target      target not a multiple of 32, scissor, both facings, stencil
untouched_load   color and D24S8 loads, tiles touched only in the first epoch
discard_zout     discarding and depth-writing shaders on shared quads
hiz_less_greater LESS writing 0.3 over a clear of 0.5, then GREATER at 0.4 or 0.2 on the same HiZ blocks, early and
                 late tests
untouched_stored no loads, small rings, a tile touched only before the first cut and left untouched over the later
                 partial renders
tiny_target      1x1 at RGBA16F on four instances with loads and every store, so instances 1 to 3 own no tile, a
                 scissor outside the target, an empty scissor and a triangle that covers no sample
tiny_partial     1x1 at RGBA16F on four instances with cuts, so the small rings force partial renders in which
                 instances 1 to 3 render nothing
edge_f16         65x33 at RGBA16F with loads and every store, so the last tile column and row are one pixel wide, and
                 scissors that end on or beyond the target edge
wide_row         8192x2 on two instances, a triangle listed in all 256 tiles and triangles in tile column 255
tall_column      3x8192 at RGBA16F on two instances, a triangle listed in all 256 tiles and triangles in tile row 255
clear_special    RGBA16F clear of a signaling NaN with a payload, minus infinity, minus zero and the smallest subnormal,
                 blends and write masks over it, untouched samples stored
clear_rgba8_high RGBA8 clear with nonzero upper 32 bits in the descriptor, a D24S8 load and a blend over the clear
================ ======================================================================================================

In the model, hiz_less_greater ends with depth 0.4 on every sample that the
LESS primitive wrote under a GREATER at 0.4, with 0.5 on the other samples of
the larger GREATER primitives, and with 0.3 under a GREATER at 0.2, so a
matching image shows that no visible GREATER sample was rejected. In
untouched_stored, every set of three cuts that gives three partial renders in
the model loads tile (0, 0) in the final render and leaves it out of the
second and third partial renders. A run of hiz_less_greater therefore fails
when CNT_HIZ_REJECTS of an instance is zero, and a run of untouched_stored
fails on fewer than three partial renders on the sideband, or when the model
with the cuts seen draws tile (0, 0) in a later partial render or does not
load it in the final render.

5 Top-Level Tests
=================

5.1 Common options
------------------

The tests are in ``dv/tb/qm_top_tb.cpp`` and selected with ``+test=NAME``.
Every test takes ``+insts``, ``+seed``, ``+latency=N`` (fixed read latency),
``+backpressure=P`` (AR, AW and W ready low and R idle with probability P),
``+order=random|reverse``, ``+shader_min=N`` and ``+shader_max=N``, which
replace the shader latency that the test sets, ``+sb_mix=phase|cutp|frozen|limit|tag|owe``,
the mixed capture of a bundle in the first edge of its reset (section 5.6),
``+max_cycles=N``, which replaces the job cycle limit that the test sets,
``+error_limit=N`` (section 3.3) and ``+limit=N``, a time limit in seconds. The random and blend_latency tests
take ``+format=rgba8|rgba16f`` (by default RGBA16F on odd seeds). A run prints
one progress line per instance every million cycles into a line-buffered log.

5.2 Tests
---------

The tests and what each requires are listed below. Every run also makes the
checks of section 3.2.

================ ======================================================================================================
Test             Setup and requirement
================ ======================================================================================================
scene            one scene file (``+scene=``), reverse returns for reverse_return, rings small enough for partial
                 renders when the scene has cuts. hiz_less_greater and untouched_stored fail when their premise does
                 not hold (section 4)
random           400 triangles on 200x136 by default (``+tris``, ``+target``), 8 random states, markers, runs of shared
                 vertices (section 5.3). One triangle in eight spans the guard band, or one in 8N with ``+guard=N``.
                 ``+cover=1`` fails the run unless every required cover point of section 8 is reached, and draws shader
                 latencies up to 4,000 cycles, except with ``+order=reverse``, which keeps 2,000 and holds its batches
                 instead. ``+straddle=1`` fails the run unless a list entry is moved past the bytes left in a block
partial          small rings and primitive regions, so watermarks force partial renders. Three or more partial renders
                 are required on the sideband and in CNT_PARTIALS of every instance, and a nonzero CNT_TILES_LOADED in
                 all. With two or four instances the last instance ends halfway, so later stops are raised while it
                 waits at its final barrier
partial_8k       four instances, 8192x8192, resolved color only, small primitive region, a quarter of the triangles on
                 the last tile row or column. Three or more partial renders and a load of a tile at owner order index
                 4,096 or above are required, no tile may be loaded without an earlier store, and every stored tile
                 must be loaded after its last store. The last triangle is listed in all 65,536 tiles, fails the depth
                 test everywhere and lies one window above every other end marker, so it is binned only in the final
                 epoch. ``+insts=1`` merges the four streams (200 triangles) into one instance of all 65,536 tiles and
                 grows the sub-pixel triangles 32 times about their first vertex. A tile with drawn samples must then
                 be stored in a partial render and loaded later in each of the upper three quarters of the owner order
partial_ended    four instances, instance 3 ends before the first stop
partial_additive four instances, every state additive, a nonzero CNT_PARTIALS on every instance and CNT_TILES_LOADED in
                 all required, so a tile is drawn again after its partial store
partial_marker   small rings, instance 1 takes short runs of sequence numbers 300 apart and jumps to each with a marker
                 far beyond its last triangle. A cut taken while an instance's ``winp`` lies above it is required
partial_sync     four instances with the same triangles and no random delay, so their binners reach the watermark
                 together, and a stop raised by all four in one cycle is required. The default scene of 1,500 triangles
                 on 256x192 requires three partial renders, a short one (``+tris=N``) one. On 160 triangles at 128x96
                 the first stop comes from the primitive watermark
reserve_catchup  the least reserve of Interface Specification, section 10.9. One instance on 64x32 at RGBA8 with a window
                 of 4, ``prim_blocks`` 6 and ``prim_wm`` 3, a marker at 5 and 40 triangles from sequence number 10, each
                 with three vertices of its own, presented in every cycle, so three fill a primitive block. With
                 ``+insts=2`` or ``4`` each instance takes a stream of the same shape with interleaved sequence
                 numbers. ``+side=list`` takes one tile row of 512x32 (T of 16), a window of 1, a ring of 64 blocks
                 with ``list_wm`` 32, that is (W + 1) T, and 100 thin wedges across the row, 2^21 sequence numbers apart
                 and each behind a marker, so every list entry takes five bytes. ``+random=1`` draws for four instances
                 with streams of one shape, which reach the watermark within a few cycles of each other, the window
                 (1 to 8), the target and the region of the primitive side, or the window (1 or 2) and a row of 4 to 8
                 tiles of the list side. No abort, a partial render, and a cut at most W above the lowest ``winp`` of
                 the instances still binning are required. The run prints the cuts, the epochs and the blocks left at
                 the lowest point, taken from the model with the cuts seen
stop_bound       single-tile strips or multi-tile slivers that stop on a small or a large room above a watermark. The
                 stop, the input hold and the catch-up are bounded at the ports (section 5.10)
watertight       a jittered grid mesh and three fans on 224x160 with shared edges and vertices on sample positions and
                 on tile and 8x8-block corners, both windings, stencil INCR_SAT always passing. Every sample inside the
                 four regions must hold the clear stencil plus one and every other sample the clear value (the region
                 borders lie on pixel corners, so the count is exact)
watertight_blend as watertight at RGBA16F with an additive blend of 0.25, each color sample 0.25 where the stencil
                 counts one and zero elsewhere
window           W of 4, instance 1 holds a marker back to cycle 6,000 and a triangle far ahead to cycle 20,000 while
                 instance 0 streams, so only the marker can release instance 0. CNT_WAIT_WINDOW of instance 0 must lie
                 from 1,000 to 12,999
window_nomarker  as window with no marker before the far triangle, so only the waiting triangle moves ``winp``.
                 CNT_WAIT_WINDOW of instance 0 must be 13,000 or more and that of instance 1 nonzero
binner_rate      mesh-ordered single-tile strips, 20% write backpressure, no input gaps, target of section 7.1
tile_gap         shader latency 20 to 40, no depth, stencil or discard, so every covered quad is dispatched, target of
                 section 7.1
sparse           2048x2048 at RGBA8, resolved store only (none with ``+stores=none``), a triangle of 3 to 6 pixels
                 inside nine tiles in ten and a second in a quarter of those, 2 pixels clear of the tile edges, states
                 as in tile_gap, rings of 8,192 blocks so that no partial render is taken, target of section 7.1 at
                 every boundary
frame_end        as tile_gap with the resolved color store only, target of section 7.1. ``+shape=last2`` makes the last
                 two tiles finish together, and ``+stores=all`` adds the sample and D24S8 stores
store_fair       400 triangles on 128x128, every store kind, the rings of partial, B responses 360 cycles after the
                 last W beat (``+bdelay``), a partial render required, limits of section 7.4
store_order      the random scene of 400 triangles on 256x192, shader latency 20 to 200, and the first quad of the
                 second tile of each instance and of about one tile in three held back for a time drawn from a fifth
                 of ``+hold`` to ``+hold`` (10,000 cycles by default), so that later tiles complete first.
                 ``+stores=color``, ``copies`` or ``all`` (the default) stores the resolved image, the samples and
                 D24S8, or all three, and ``+slow=color``, ``samples`` or ``zs`` answers every write to that surface
                 at least 600 cycles after its last W beat. Checks of section 7.5, and a tile stored after a later
                 tile of its render on every instance required
blend_latency    500 triangles on 128x96, 32 blending states, shader latency 20 to 40 (``+shader=short``) or 20 to
                 2,000 (``+shader=long``), one state in four discarding at 0.3 per pixel, one in four writing depth by
                 the plane and one by the shader, depth test ALWAYS, no stencil. With ``+late=1`` all states but two
                 test and write depth with LESS, LEQUAL or GREATER and two test stencil with EQUAL. Measurement in
                 section 7.2
slot_wait        one instance, 400 small triangles on 256x64, shader latency 20 to 4,000, returns that wait for a color
                 slot required
reset_mid        ``rst_n`` asserted with AXI writes outstanding, then the job again
reset_sweep      ``rst_n`` asserted in one activity of the job, then the job again (section 5.6)
reset_mix        two instances, one reset alone while the other waits at a barrier, takes a cut or waits at the window
                 limit, or four instances with one reset around a job start or in a job that two never join, each with a
                 mixed capture of the reset bundle (section 5.6)
axi_error        SLVERR (seed plus class odd) or DECERR on the bursts of one traffic class (``+class``, section 5.4) of
                 instance 0, abort, and the same job again in the first cycle after the interrupt without a reset
abort_full       CTRL.ABORT on instance 0 once 256 quads are at the shader and some have returned (shader latency 3,000
                 to 6,000), then the same job again in the first cycle after the interrupt
abort_start      two instances, read latency 100 to 200, CTRL.ABORT on instance 0 once instance 1 reads STATUS.FETCH
                 high (``+when=fetch``) or instance 1 started while instance 0 shows the abort (``+when=shown``), each
                 required. Instance 1 must abort without showing ``active``, with ERR.REMOTE and STATUS at ABORT_DONE,
                 or have its start refused with ERR.TAG (``shown``). The job then runs on both, under a new tag after a
                 refusal
abort_late       four instances, DECERR on the descriptor read of instance 0, started with instance 1. Instance 2 is
                 started while instance 0 shows the abort and instance 3 when only owe bits remain, 100 cycles after
                 instances 0 and 1 read ABORT_DONE (both required). Instance 0 must end in abort done with ERR.AXI and
                 the capture of its descriptor read, instance 1 with ERR.REMOTE, and the starts of 2 and 3 must be
                 refused with ERR.TAG, 3 never showing ``active``. The job then runs on all four under a new tag
abort_stop       a driver that stops after an error. Four instances, DECERR on the descriptor read of instance 0 (tag
                 1), instances 2 and 3 started after it and 1 never. Instance 0 must end with IRQ_STATUS.ABORT,
                 ABORT_DONE and ERR.AXI, the starts of 2 and 3 must be refused with ERR.TAG, and an owe bit for 1 must
                 be left (required). The next job runs under tag 2 on instance 1 and then on 0 once 1 shows ``active``
                 or interrupts, and both must complete it with IRQ_STATUS.DONE and no error bit
bad_tag          returns with tags not in flight
counters         600 triangles on 160x96, one triangle per cull reason, one drop per cause, a discard in 0.05% of the
                 pixels of the states that may not discard, one return with a tag not in flight from each shader model,
                 loads on some seeds, small rings on even seeds
counter_timing   two jobs without a reset, 60 triangles per instance (at least 120) on 96x64, m_quad_tready low in 30%
                 of cycles, event counters and STATUS read back to back during each job (section 5.11)
status_phase     80 triangles per instance (at least 160) on 64x64 with a primitive region that stops binning after 6
                 blocks, STATUS read back to back during the job (section 5.11)
next_frame       40 triangles per instance (at least 80) on 96x64, four jobs without a reset on four copies of each
                 stream, with the next frame offered behind every TLAST (section 5.12)
regs             two instances, no model comparison, the register rules of section 5.5 through APB from reset, four
                 jobs of 150 triangles on 96x64 (one refused start while busy, one software abort), a reset with every
                 register changed, and CTRL.ABORT to an instance not yet started
regs_capture     one instance, four jobs: every bin write (ID 4) failing, every render-fetch read (ID 1) failing with
                 ERR.AXI still set and again after it is cleared, then no error. ERR_INFO and ERR_ADDR must hold the
                 first error response until ERR.AXI is cleared
error_capture    60 triangles on 72x40 with loads and every store, five jobs each failing one range of instance 0 in
                 classes 0, 1, 2, 4 and 5, then a job without error (section 5.11)
irq_clear        60 triangles on 64x64, five jobs each failing one read beat of primitive block 0, with IRQ_STATUS
                 read or IRQ_CLEAR written to the cycle of the error response, then a job without error (section 5.11)
abort_fetch      one instance, up to 24 aborts in a row, three in four by error responses on every render-fetch read
                 and one by CTRL.ABORT, stopped at the first AXI request accepted after the end of a job. ERR,
                 IRQ_STATUS and STATUS are checked over 1,000 idle cycles, and a job without error must then complete
abort_stale      software abort with the reads of one activity outstanding (section 5.7)
abort_writes     software abort with the writes of one kind outstanding (section 5.7)
stale_tag        start under the tag of an aborted job that still owes instances (section 5.7)
abort_restart    two instances, a job start on instance 0 in the cycle after the remote abort of instance 1 ends, then
                 a late start of instance 1 under the same tag (section 5.7)
start_probe      start next to job done, the end of an abort or the reset of another instance (section 5.7)
read_depth       color and D24S8 loads, a fixed read latency of 200 cycles, AR and R never stalled. The reads
                 outstanding on each master must stay at or below 64 and reach 64 on some instance, and the
                 render-fetch class (ID 1) must reach 64 of its own on some instance (section 7.3). ``+fetch_only=1``
                 leaves the descriptor loads out
input_rules      the random scene with sequence numbers and window spread by eight, instance 0 opening with sequence
                 number 0, and before about one beat in five a bad state handle, a marker followed by a triangle with
                 its number, a triangle with both faults, or a repeated marker. The frames end on a beat with both
                 faults, a bad state handle, a repeated marker or a valid marker (instances 0 to 3). Markers and
                 returns carry random bits outside their fields. ERR.DROP, ERR.DROP_CAUSE and the counters must match
                 the model, and ``s_tri_tready`` must stay low after each TLAST
state_count      300 triangles on 128x96 over a table of 256 states. ``+count=N`` writes N into the descriptor's
                 ``st_count`` (256 by default), which must be taken as 256 above 256. ``+reserved=1`` adds the reserved
                 blend factor 15 and operations 5 to 7
seq_top          600 triangles on 128x128 with sequence numbers spread by four and a leading marker on every stream.
                 ``+at=top`` ends the streams at 2^32 - 2 with a window of 2^32 - 1, and ``+at=sign`` centres them on
                 2^31 with the rings of partial and requires a partial render
error_codes      800 triangles on 384x256, four jobs without a reset: a ring below its list watermark on one instance,
                 a primitive region below its watermark on another, a descriptor ``insts`` unlike DESC_LO.INSTS, and
                 rings of 64 blocks with no list watermark. Each must end in abort done on every instance with
                 IRQ_STATUS at ABORT and ERROR, the ERR bits of section 5.8, no AXI valid after it and the input
                 drained, and the first three make no write burst. Instance 0 then starts alone under another tag and
                 is aborted, and starts refused for STATUS.BUSY, for INSTS of 3 and for the tag must set ERR.REFUSED,
                 ERR.REFUSED and ERR.TAG alone. ``+race=1`` replaces the four jobs by the trials of section 5.8. The
                 job then runs under the same tag
job_repeat       150 triangles per instance (at least 300) on 128x96, five jobs without a reset on a fixed B delay of
                 12 cycles, the second started right after IRQ_STATUS.DONE with IRQ_CLEAR, DESC_HI and DESC_LO back to
                 back, each with the surfaces, primitive regions and bitmaps of the job before overwritten. The first
                 two complete, the third takes CTRL.ABORT on instance 0 in its completion cycle, the fourth is aborted
                 in binning, and the fifth completes on a ring refilled in a new order. The third must end in abort
                 done on instance 0 and job done on the others, and the fourth with ERR.REMOTE alone on the others.
                 List blocks must equal CNT_LIST_BLOCKS and start at ring entry 0, and every completed job must match
                 with its counters. Even seeds stop binning after 8 primitive blocks, so the jobs take partial renders
ring_resize      150 triangles per instance (at least 300) on 128x96 with a window of 4, seven jobs without a reset on
                 rings of 1,024, 64, 1,024, 128, 256, 64 and 4,096 entries. The 64-entry rings have a list watermark
                 of 62 and take the first 4 triangles of each stream, and the 128-entry ring a watermark of 100 with
                 a primitive region of 256 blocks that stops binning after 2 and the first 120 triangles. These three
                 jobs must take a partial render. Every job must match the model, with CNT_LIST_BLOCKS equal to the
                 blocks its lists use. ``+tris`` and ``+target`` shorten the scene
late_pair        384x320, every tile ending with two late-tested quads at one quad position, A (writes depth or may
                 discard) and B (writes depth with ALWAYS or LESS or may discard), returned 100 cycles after A's
                 dispatch, B 1 to 3 cycles after A or, in one tile in three, ahead of it. The other quads return after
                 20 to 40 cycles. Fewer than 50 tiles ending with A writing and B 1 to 3 cycles after it as the last
                 returns, or no tile with the reversed pair, fails the run
fetch_order      one instance with reads of a fixed latency. The default scene is 640x256 with tiles (0, 0) and (1, 0)
                 holding 300 triangles each in 200 primitive blocks and 158 tiles with one triangle, reads of 300
                 cycles and AR never stalled. ``+shape=even`` is 1024x512 with one to three small triangles in every
                 tile and no load or store, reads of 100 cycles and ARREADY low in 95% of cycles, so the AR channel
                 paces the fetch and the pending queue stays short. Render-fetch reads are classed by address and the
                 lists decoded as their records return. The first primitive block not yet read, in merge order, is
                 due once the list blocks of the tiles before it and of its own tile up to the one naming it have
                 returned, the block before it has been read, and its first triangle lies fewer than 112 pending items
                 (triangles plus a tile start and end per tile) and fewer than 56 primitive blocks past the last
                 triangle dispatched. A record, list block or bitmap AR is an error when a block was due more than 40
                 cycles before the earliest cycle in which the AR could have been chosen, which is the first cycle of
                 the fetch AR ahead of it or, with 64 reads outstanding, the return that freed a tag. Fewer than 65
                 primitive block reads or 100 record reads fail the run, and with ``+shape=even`` so do fewer than
                 nine in ten blocks made due
================ ======================================================================================================

Unless stated otherwise, the lists, primitive blocks and images of every job
must match the model. abort_stale and abort_writes take a point of the job from
a first pass and act on it in a second pass. They draw it from the earlier
half of the candidate cycles, because the second pass carries on the random
streams of the models and can take fewer partial renders and end earlier.
reset_sweep restarts the streams instead (section 5.6).

5.3 Random scenes
-----------------

The random scenes draw triangles within 64 pixels and within 6 pixels of a
random center. About a third of them come in runs of one instance and one
state that share vertices as an indexed mesh sends them: bands of two quad
rows (9 to 21 triangles), which close their primitive blocks by the ninth slot
alone, and strips and fans of 2 to 12 triangles, which close them by slot and
vertex together. Blend operations and factors are dealt from shuffled decks to
the channels that a sample can reach.

The large random scene (1,500 triangles on 384x384, ``+guard=16 +hot=4
+cover=1``) exhausts the tags, rotates every depth context and color slot,
evicts from the tail cache and chains list blocks. One triangle in 128 spans
the guard band, and triangles outside the runs are moved into tile (1, 1)
until one in N (``+hot=N``) is listed there. The 144 tiles put 36 in each
cache bank of qm_list_wr, which holds 32 lines per bank, so a binner that
lists 129 tiles or more evicts. One block of 124 bytes holds about 60
references, and with four instances the model lists 79 to 115 references in
tile (1, 1) per binner on seeds 1 and 6, so every binner chains two blocks.
Two instances also run with ``+hot=2`` to reach 256 quads at the shader.

5.4 AXI error classes
---------------------

The failing bursts of axi_error are listed below. Each is a range of
instance 0 only, so the other instances must report ERR.REMOTE and no
capture. The run checks ERR.AXI, the class, the response and the captured
address on instance 0.

===== ========= ================================================================= =======
Class Direction Range                                                             Scene
===== ========= ================================================================= =======
0     read      free ring                                                         128x128
1     read      primitive region                                                  128x128
2     read      color sample surface, with color load                             128x128
3     read      tile records, re-miss reads (ID 3) only, 400 triangles per binner 384x384
4     write     list block pool                                                   128x128
5     write     resolved color surface                                            128x128
===== ========= ================================================================= =======

5.5 Register and status rules
-----------------------------

The register, status and interrupt rules of Interface Specification, sections
11 and 12, the job start rules of sections 12.2 and 9.5 and the properties of
section 9.6 are checked by the axi_regs unit test, the harness and the tests
below. The rules that only these tests check are listed below with their
section of the Interface Specification.

============== ============================================================================= =========================
Section        Rule                                                                          Test
============== ============================================================================= =========================
12.1           ``pready`` high in every cycle from R + 3 on, no wait states                  regs
12.5           a write started in cycle R, R + 1 or R + 2 completes in R + 3 or R + 4 and    regs
               has its normal effect
11.2, 12.5     every register and counter at its reset value after a reset with every        regs
               register changed
12.1, 11.1     PSLVERR and zero data at every unmapped word offset, and no effect of a write regs
               there
12.1           writes to INFO, STATUS, IRQ_STATUS, ERR_INFO and ERR_ADDR ignored, IRQ_CLEAR  regs
               reads zero, unnamed bits read as zero
12.1, 12.3     ERR is W1C (zeros and other bits leave a bit set), DROP_CAUSE is not written, regs
               IRQ_CLEAR leaves ERR
12.2           DESC_LO with INSTS 0, 5, 6 and 7 refused and left unchanged                   regs
12.3           IRQ_STATUS read-only, IRQ_CLEAR clears only the bits written, ``irq`` one     regs
               cycle behind IRQ_ENABLE
12.3           IRQ_STATUS.ERROR set again by an ERR bit that was already set, ERR bits kept  regs
               over a job start and a job
12.1           STATUS exactly zero after job done, ABORT_DONE cleared by the next job start, regs
               ABORTING during an abort, PHASE nonzero during a job
12.1           CTRL written without ABORT has no effect, with and without a job              regs
12.4           abort without a job sets ABORT_DONE and IRQ_STATUS.ABORT and is not shown on  regs
               the sideband
9.5 rule 1     CTRL.ABORT to an instance not yet started has no effect on the job            regs
12.6           counters not cleared by a refused DESC_LO write, cleared by the one that      regs
               starts a job, kept after job done and abort done, cleared by reset
2.3            ``s_tri_tready`` low before the first job start                               regs
12.4           the first error response is captured, later ones of the same abort are not,   regs_capture
               and the capture is kept until ERR.AXI is cleared
12.4           the capture holds the class, response and start address of the first failing  error_capture
               burst, also when a later beat of a read burst fails, and ERR_INFO.CLASS,
               ERR_INFO.RESP and ERR_ADDR are kept over the ERR.AXI clear
12.3           ERR.AXI set in the cycle after the error response, so it reads set from the   error_capture
               second, and ``irq`` high one cycle after it reads set
12.3           a bit of IRQ_STATUS set and cleared in the same cycle stays set, and one      irq_clear
               cleared in a later cycle is cleared
12.6           a counter read during a job shows its events up to three cycles before the    counter_timing
               read, from the cycle of the DESC_LO write that started the job
9.1            ``active`` rises in the cycle after STATUS.FETCH falls                        counter_timing
12.1, 12.6     STATUS.PHASE codes 1 to 5 in their phases and in their order, and             status_phase
               CNT_BIN_CYCLES and CNT_RENDER_CYCLES equal to the cycles with codes 1 or 2
               and 3 or 4
12.4           an error response taken in the cycle before a write that clears ERR.AXI is    axi_regs unit test,
               captured and leaves ERR.AXI set                                               capture race
11.3, 12.4     no AXI request after abort done, and no error while no job runs               regs_capture, abort_fetch
11.3, 4.2, 2.3 responses due at an abort taken with RREADY high, none outstanding at abort   abort_stale
               done and no AXI request after it, input taken to TLAST with ``s_tri_tready``
               high
============== ============================================================================= =========================

The capture-race case holds a DECERR tile-load read at the slave until its
error reaches the capture in the access phase of the ERR.AXI clear, and
passed on seeds 1 to 3 (``dv/bin/run_unit axi_regs`` on 0821383).

IRQ_STATUS.ERROR "is set whenever any ERR bit is set" is read as an event, as
"including a bit that was already set" implies, so IRQ_CLEAR.ERROR clears it
while ERR stays nonzero. Both instances of the two-instance job of regs are
started with the same descriptor address, an instance count of 2 and a tag of
0, so its last step keeps rule 1 of Interface Specification, section 9.5.

5.6 Reset sweep
---------------

reset_sweep checks the reset rules of Interface Specification, sections 1,
11.2 and 12.5 at points spread over the job. The scene holds 300 triangles on
128x96 with color and D24S8 loads and every store, with small rings on even
seeds. A first pass of the job records in every cycle which of the activities
below are present on an instance whose bundle shows ``active``. A second pass
runs the job again with every model restarted from its first seed, so it
repeats the first pass cycle for cycle, and the test prints the last cycle up
to which the recorded activities agree. In it ``rst_n`` is asserted at a cycle
drawn among those of the activity that ``+at`` names and held for 1 to 64
cycles. The test then makes the first APB access (INFO, and an unmapped read)
in cycle R, starts the job again and compares the lists, primitive blocks,
surfaces and event counters with the model. With ``+idle=N`` the first APB
access is made N cycles later, so that the instance spends N cycles out of
reset with no job, in which the check of section 3.2 holds the memory port,
the quad port and ``s_tri_tready`` quiet.

========= ===============================================================================================================
``+at``   Activity at the reset
========= ===============================================================================================================
any       any cycle of the job, from the DESC_LO write to the last interrupt
bin       an active instance in a binning phase
fetch     render-fetch reads (ID 1) outstanding
load      tile-load reads (ID 2) outstanding
shade     quads at the shader
store     tile-store writes (ID 5) outstanding
partial   the render of a partial render. The scene holds 150 triangles per instance (at least 300), and with two or four
          instances the primitive watermark is 248 of 256 blocks, so a binner raises its stop after 8 blocks and the
          first pass takes a partial render before any instance has ended
abort     an abort in progress. CTRL.ABORT is written to instance 0 at a cycle drawn from the whole job, up to 8 cycles
          before the first interrupt of instance 0 in the first pass. A probe pass makes the same abort and notes which
          of the first 16 cycles after a bundle shows ``abort`` still have ``abort`` shown and an instance without its
          interrupt, and ``rst_n`` falls in one of those cycles of the reset pass
abort_end as abort, with CTRL.ABORT drawn among the cycles with tile-store writes (ID 5) outstanding after the last cycle
          with a quad at the shader, that is in the last stores of the job
========= ===============================================================================================================

With ``+scope=one`` a single instance, drawn from the seed, is reset and the
others run on. Otherwise every instance is reset together. From the cycle
``rst_n`` falls to cycle R + 2, every reset instance must hold
``s_tri_tready``, ``s_ret_tready``, ``m_quad_tvalid``, ``m_axi_arvalid``,
``awvalid``, ``wvalid``, ``pready``, ``irq``, ``m_axi_rready`` and
``m_axi_bready`` low and ``sb_out`` at zero, and make no transfer at any port
(Interface Specification, sections 1 and 11.2).

The shader model is reset with its instance, as Interface Specification,
section 11.2 requires, so the quads at the shader are abandoned and never
returned. After the reset of one instance alone, the test writes CTRL.ABORT to
every other instance in the cycle ``rst_n`` falls, waits for their abort done,
and starts the next job on them first and on the reset instance last, once
their DESC_LO writes are done. The completion cycle of the first APB access is
printed and not checked, because regs checks that rule.

The 42 runs of ``SWEEP_RUNS`` in ``dv/top.mk`` take one activity per seed, in
the order of the table on seeds 1 to 8, abort on seeds 9 to 12 and abort_end
on seeds 13 and 14, each with one, two and four instances. Eleven of them
reset one instance alone. The eight runs of ``IDLE_RUNS`` reset one and two
instances during binning on seeds 1 to 4 with ``+idle=200``. A reset in
binning leaves appends waiting in the list writer's banks, and none of them
may reach memory once the instance is out of reset. top-quick runs the one
with two instances on seed 1.

reset_mix checks the rule of Interface Specification, section 11.2 that the
other instances of a job wait at their next barrier when one instance is
reset alone, also when they capture its bundle as its flops clear. The fall
of ``rst_n`` clears the bundle without waiting for a clock edge, so an edge
shortly after it can sample some fields old and others already zero. With
``+sb_mix`` the harness hands the other instances, in the first edge after an
instance's ``rst_n`` falls, the bundle of the cycle before with the fields
below cleared, and the true bundle from the next edge on. This is a capture
that the ports allow, so it is legal stimulus.

=========== ======================================================
``+sb_mix`` Bundle in the first edge of the reset
=========== ======================================================
phase       phase cleared, every other field kept
cutp        bits 15:0 of ``cutp`` cleared, every other field kept
frozen      every field cleared except ``frozen`` and ``active``
limit       bits 1:0 of ``winp`` cleared, every other field kept
tag         bits 1:0 of ``tag`` cleared, every other field kept
owe         bits 1:0 of ``owe`` cleared, every other field kept
=========== ======================================================

At the first four points of the table below the scene holds 180 triangles
on 64x64, with a primitive region of 256 blocks and a watermark of 248 and
shader latencies of 20 to 200 cycles. Instance 0 takes 40 of the first 80
triangles and ends, and instance 1 takes the other 40 and 100 more. Seven
triangles in eight fill half of a tile owned by instance 1, so instance 1
renders longer in every epoch. Instance 1 is reset for 2 to 16 cycles at the
point that ``+at`` names, given below with the mix used when ``+sb_mix`` is
not given.

========= ========================================================================================================= =====
``+at``   Point of the reset                                                                                        Mix
========= ========================================================================================================= =====
render    instance 0 has waited 4 to 32 cycles at its end-of-render barrier of the second partial render (phase 0)   phase
          and instance 1 still renders (phase 3)
bin       instance 0 has waited 4 to 32 cycles at an end-of-binning barrier and instance 1 still bins                 phase
cut       the first cycle in which both bundles show ``active`` and ``frozen`` with a stop, both instances binning   cutp
after_cut the cycle after that of cut                                                                               cutp
limit     the first cycle (odd seeds) or the second (even seeds) in which ``winp`` of instance 1 has just risen     limit
          and the next triangle of instance 0 lies at or above the limit of the cycle before
start     instance 1 shows the owe bits of a job it aborted, and instance 0 is started 2 cycles before to 3 after   tag
          the mixed edge
later     instances 0 and 1 run a job under tag 6 that instances 2 and 3 never join, 4 to 32 cycles after both      tag
          show ``active``
========= ========================================================================================================= =====

From the reset until CTRL.ABORT, 4,000 cycles after the release, instance 0
must keep its phase, ``active`` and ``cutp``, take at most two beats into its
input buffer, make no tile store, no touched-bitmap write and no render-fetch
or tile-load read, and keep ``irq`` low, and while it waits at a barrier it
must make no write at all. At after_cut the cut can already rest on the
bundles of the cycles before the reset, so instance 0 may instead reach its
end-of-binning barrier once, with one bitmap and a ``cutp`` one above its
last triangle below the cut that the harness saw, and pass no barrier. The
first APB access of instance 1 starts in cycle R. Instance 0 must then end in
abort done with IRQ_STATUS at ABORT, STATUS at ABORT_DONE and no abort cause
in ERR, and the next job, started on instance 0 and then on instance 1, must
complete and match the model. A failing bound checker ends a run of reset_mix
or ring_resize with an ERROR line that names the point or the job.

The window check of section 3.2 applies at every point, with the mixed
capture in the limit of cycle F. An instance that does not show ``active``
counts as progress 0, so from cycle F + 4 of the mixed edge F the reset
instance holds the limit of the others at W.

The limit point has a scene of its own. Two instances on 64x64 with a window
of 6 take 160 small triangles each, instance 0 the sequence numbers 4k + 1
and instance 1 those of 4k + 2. Instance 1 holds its 31st and 61st triangles
back to cycles 3,000 and 5,000, so the reset point comes at the latest when a
hold ends. The ``winp`` of instance 1 rises there to a ``cutp`` with bits 1:0
set, which the limit mix lowers by three and leaves above the value of the
cycle before. A limit taken from the mixed sample alone would therefore admit
the next triangle of instance 0. After the reset instance 0 must keep its
phase and ``active``, make no tile store, bitmap write or render read, and
keep ``irq`` low.

The start and later points run four instances on a scene of 120 triangles on
64x64. At start, instance 1 alone is started under tag 6 and aborted with
CTRL.ABORT once it shows ``active``, and it must then show the owe bits of
instances 0, 2 and 3 under tag 6. The DESC_LO write of instance 0 is placed
in cycle F + (seed mod 6) - 2, under tag 4 with the tag mix, which is the tag
that the mixed sample reads, and under tag 6 with the owe mix. At later,
instances 0 and 1 are started under tag 6 and instances 2 and 3 are not, so
the mixed sample shows instance 1 ``active`` under another tag.

At both points the testbench records the ``active``, ``abort``, ``owe`` and
``tag`` fields that instance 0 samples in every cycle and applies the rules
of Interface Specification, section 9.5 to them. A flag alone acts on one
sample. An owe bit, or ``active`` or ``abort`` under another tag, acts only
in two consecutive samples and takes the tag of the first. These rules give
whether the start is refused (owe bits of another instance under its tag in
the two cycles before the write), whether it is aborted, and the instances it
still notes. 2,000 cycles after the release instance 0 must show ERR.TAG with
STATUS.BUSY low for a refusal, abort done with ERR.REMOTE for an abort, and
otherwise STATUS.BUSY with no abort cause in ERR. A running instance 0 is then
aborted with CTRL.ABORT and must show the noted instances in ``owe`` under its
own tag. At later a start of instance 2 under tag 6 must then be refused with
ERR.TAG. The next job is started under tag 9 on instances 0, 2 and 3 and then
on instance 1, and must complete and match the model. The results that these
rules give for the runs of ``dv/top.mk`` are listed below.

========================= ==================================================================================
Point and mix             Expected result
========================= ==================================================================================
start, tag                start taken at every offset, owe bits of instances 1, 2 and 3 after CTRL.ABORT
start, owe                start refused at offsets -2 to 1 (at 1 the mixed sample still shows the owe bits of
                          instances 2 and 3), and taken at 2 and 3 with the owe bits of instances 1, 2 and 3
later, tag                owe bits of instances 2 and 3 after CTRL.ABORT, and the start of instance 2 refused
========================= ==================================================================================

5.7 Abort with transfers outstanding and stale tags
---------------------------------------------------

abort_stale and abort_writes write CTRL.ABORT to every instance, or with
``+scope=one`` to one drawn instance, in the first cycle from a drawn one that
has at least half the peak transfers of one activity outstanding, and then run
the same job again on every instance. The activities are listed below.

============ ======= ==================================================
Test         ``+at`` Transfers outstanding at the abort
============ ======= ==================================================
abort_stale  desc    descriptor and state table reads before ``active``
abort_stale  fetch   render-fetch reads
abort_stale  load    tile-load reads, with color and D24S8 loads
abort_writes store   tile-store writes, with sample and D24S8 stores
abort_writes prim    primitive-block writes
abort_writes bin     the other binning writes
============ ======= ==================================================

In abort_stale every read takes a fixed 200 to 400 cycles by seed, so the
responses arrive after the abort. From seed 4 on, small rings make partial
renders and the abort is drawn only while an input is open, so fetch and load
aborts drain an input too. RREADY must be high with RVALID and
``s_tri_tready`` high up to TLAST. At abort done no read or write may be
outstanding and the input must be drained to TLAST, and no AXI valid may
follow in the 600 cycles before the job starts again. A read response of the
target activity between the abort and abort done is required.

In abort_writes every B response takes a fixed 200 to 400 cycles by seed. It
checks the rule of Interface Specification, section 11.3. From cycle A, the
first cycle in which an instance's bundle shows ``abort``, no AW or AR
handshake may take place on its port until the next job start, and W beats may
go only to bursts accepted before A. Abort done is the cycle in which
STATUS.ABORT_DONE is set. From the CTRL.ABORT write on, STATUS of every
instance is read back to back, which gives a read every second cycle, and the
bit is set in the cycle after the last read without it or in that of the
first read with it. The rise of ``irq`` one cycle after the bit tells which,
and an ``irq`` that rises in neither of the two following cycles fails the
run. At abort done no burst or W beat may be outstanding and the input must
be drained to TLAST, and from it no response may be taken and no AXI valid
may be asserted until the job starts again, 200 cycles after the longest B
delay. The run fails when no write of the named kind is outstanding at A.

stale_tag checks the start rule of Interface Specification, section 9.5. A
DESC_LO write that would start a job with tag T is refused when another
instance's bundle shows this instance's owe bit under T, or when this
instance's own owe bits are nonzero and were noted under T. A refused start
sets ERR.TAG (bit 10 of ERR, W1C) and IRQ_STATUS.ERROR, leaves STATUS.BUSY
low, sets neither STATUS.ABORT_DONE nor IRQ_STATUS.ABORT, and changes nothing
on the sideband. The test starts a job under tag 5 on instance 0 of four and
aborts it, so that instance 0 owes instances 1 to 3. The same job and tag are
then started on all four, instance 0 first on odd seeds and last on even ones,
with IRQ_ENABLE.ERROR set. Every start must be refused with ERR.TAG,
IRQ_STATUS at ERROR alone, ``irq`` high and STATUS unchanged, and for 4,000
cycles no bundle may change, no AXI valid may rise and no triangle beat may be
taken. The job then runs under tag 6. Last, a job under tag 9 is started on
all four and aborted once every bundle shows ``active``. No owe bit may be
left, and the same job under tag 9 must then be accepted.

abort_restart checks the rule of Interface Specification, section 11.3 that
a new job may start in the cycle after abort done. Two instances start a job
under tag 1 with fixed latencies and no stalls, and every binning write of
instance 1 is answered 300 cycles after its last W beat. CTRL.ABORT is
written to instance 0 while instance 1 has writes outstanding, so instance 1
aborts remotely and ends last. F is the first cycle in which a STATUS read of
instance 1 shows BUSY low. Two passes of this job read STATUS in even and in
odd cycles to find F, and a third pass, which must repeat them cycle for
cycle, places the access phase of a DESC_LO write to instance 0 (INSTS 2, tag
6) in cycle F + ``+at``. Once instance 0 shows ``active`` it is aborted with
CTRL.ABORT, and because instance 1 never took part it must then show owe 0x2
under tag 6. The start of instance 1 under tag 6 must be refused as in
stale_tag. Every start must end in abort done, job done or a refusal, and a
job under tag 9 on both instances must then complete and match the model.

start_probe writes DESC_LO of instance 0 in cycle F + ``+at``, with F the
first cycle in which STATUS.BUSY of another instance reads low after job done
(done_abort, done_late) or after an abort (four_abort, where instance 2 of four
ends last because its writes are answered 800 cycles late), or the cycle in
which ``rst_n`` of instance 1 falls (reset_start, with the tag mix). self_abort
takes F of the abort of instance 0 itself while instance 1 still shows
``abort``. A first pass finds F from ``irq`` and STATUS reads, and a second
pass from reset with fixed latencies repeats it to the cycle. A job aborted on
instance 0 before the others start must show their owe bits under its tag, and
their starts and its own under that tag must be refused with ERR.TAG
(Interface Specification, section 9.5). A job started late on the others must
complete, and self_abort must end in abort done with ERR.REMOTE and no owe bit.
``+tag=same`` keeps the tag of the job before, and every case ends with a job
under a third tag that must match the model. Outcomes are printed as ERROR
lines that the harness does not count, so that a listed failure closes as
section 6.2 requires.

5.8 Interface rules without another check
-----------------------------------------

The Interface Specification was compared rule by rule with the checks of
section 3.2, the tests of section 5.2 and the rules of section 5.5. The rules
that only the tests below check are listed with their section of the Interface
Specification.

=============== ========================================================================== ===========================
Section         Rule                                                                       Test
=============== ========================================================================== ===========================
2.3             ``s_tri_tready`` low from TLAST to the next job start with a beat of the   next_frame
                next frame waiting, after a completed job, an abort after TLAST and an
                abort in binning
2.3             a dropped beat does not become the reference for the next comparison       input_rules
2.3             a dropped beat with TLAST ends the frame, also a dropped marker            input_rules
2.3             the first beat of a frame is never dropped for its sequence number         input_rules
                (sequence number 0)
2.3             a beat with both faults is dropped with cause 1                            input_rules
2.1, 3.2        the bits of a marker outside its sequence number and return bits 383:364   input_rules
                are ignored
6, 12.2         a table of 256 states, and ``st_count`` above 256 taken as 256             state_count
10.7            reserved blend factor 15 and operations 5 to 7 act as ZERO and add         state_count ``+reserved=1``
2.2, 9.2        sequence numbers above 2^31 and up to 2^32 - 2, window limit saturating at seq_top
                2^32 - 1
10.9, 11.1      a ring or primitive region below its watermark refuses the job on every    error_codes
                instance with ERR.RESERVE
12.2, 12.4      a descriptor ``insts`` other than DESC_LO.INSTS aborts the job with        error_codes
                ERR.REFUSED
12.4, 10.9      ERR.REMOTE, the bit of the check or both, by the cycle of the remote abort error_codes
                against the checked beat
5.5, 11.1       running out of list blocks aborts the job on every instance with ERR.OOM   error_codes
12.2            a start refused for STATUS.BUSY or INSTS sets ERR.REFUSED alone whatever   error_codes
                its tag
12.3            an ERR bit set in the cycle of the write that clears it stays set          error_codes ``+race=1``
12.4            an R beat and a B response with errors in one cycle capture the read       error_codes ``+race=1``
2.3, 12.6       after abort done CNT_TRIANGLES holds every triangle beat of the frame, and error_codes, job_repeat
                the beats discarded set no error
12.4            CTRL.ABORT in the completion cycle aborts the job                          job_repeat
5.5             the free ring restarts at entry 0 at every job start                       job_repeat
12.2, 12.6, 5.5 the same job again right after job done without a reset, with the ring     job_repeat
                full again and the counters cleared by the start
5.5             a ``ring_size`` of its own in every job, above or below that of the job    ring_resize
                before, with no bound checker failing
11.2            no barrier passed and no cut taken by the others when one instance is      reset_mix
                reset alone, with its bundle captured mixed as its flops clear
9.2, 11.2       no triangle accepted at or above the limit of the bundles sampled three    reset_mix ``+at=limit``
                and four cycles before, with a risen ``winp`` captured mixed
9.5, 11.2       no start refused or aborted and no noted instance dropped on a mixed tag   reset_mix ``+at=start``,
                or owe field                                                               ``+at=later``
9.5, 11.3       a job started in the cycle after abort done of another instance, which     abort_restart
                still owes that instance after its own abort
11.2            no AXI request, quad or triangle ready from R + 3 to the next job start,   reset_sweep ``+idle=200``
                with appends waiting in the list writer at the reset
=============== ========================================================================== ===========================

error_codes computes the expected ERR bits of the reserve and instance-count
checks from the cycle r of the checked descriptor beat and the first cycle t
in which ``sb_in`` shows a remote abort or that follows two cycles with an
owe bit under the job's tag (Interface Specification, section 12.4). It requires them exactly, and after
each abort done it requires CNT_TRIANGLES to hold every triangle beat of the
frame. With ``+race=1`` reads take a fixed 80 cycles and no port stalls. The
starts are placed so that t - r runs from -1 to +4 for both checks, the ERR
write is placed one cycle before, in and after the set of ERR.REFUSED, and a
replayed job fails one R burst and one B response in the same cycle. ERR_INFO
must hold the read.

5.9 Corner cases
----------------

The corner cases of the requirements map to the tests below.

==== ======================================================== ========================================================
No.  Corner case                                              Test
==== ======================================================== ========================================================
1    vertices on tile corners                                 tile_corners scene, watertight, watertight_blend, model
                                                              watertight test
2    shared edges and vertices on sample positions            watertight, watertight_blend
3    guard-band triangles covering the whole target           guard_band scene, random
4    parameter buffer exhausted in mid-draw                   partial with one, two and four instances, partial_ended,
                                                              partial_additive, partial_marker, partial_sync,
                                                              partial_8k, reserve_catchup
5    three and more partial renders in one frame              partial, partial_marker, partial_sync, partial_8k
6    stop raised by every instance in one cycle               partial_sync
7    AXI error response in every traffic class                axi_error with ``+class`` 0 to 5
8    abort with the scoreboard full                           abort_full
9    abort with read or write responses still to come         abort_stale, abort_writes
10   job start under the tag of an aborted job that still     stale_tag
     owes instances
11   instance started after another's abort has ended         abort_late
12   driver that stops after an error, next job on two        abort_stop
     instances
13   two quads on one pixel returned in reverse               reverse_return scene, every quad returned in reverse
                                                              order of dispatch
14   reset with AXI writes outstanding                        reset_mid, with an INFO read in the first cycle after
                                                              the reset ends
15   reset in each activity of a job, of one instance alone   reset_sweep
     or of all
==== ======================================================== ========================================================

Each finding of the Design Review Record names its covering tests in that
record, with the part of the case that no test reaches.

5.10 Stop and hold bounds
-------------------------

stop_bound checks at the ports how early and how late a binner raises its
stop, how long it holds its input while the buffers have room, and how many
triangles it accepts after a stop (Interface Specification, sections 9.3 and
10.9). Every variant runs with 20% write backpressure and no gap in the input
stream, the conditions of the binner rate target, and takes several partial
renders on a small or a large room above one watermark. That watermark is the
least reserve of section 10.9 for the largest tile box of the scene, and the
other side stays far from its own. The variants are listed below, each with one and two instances (``+insts``) whose
sequence numbers interleave.

======================= ================================================== ====== =============== ===============
``+shape``, ``+room``   Scene per instance                                 Window Ring,           ``prim_blocks``,
                                                                                  ``list_wm``     ``prim_wm``
======================= ================================================== ====== =============== ===============
single, small           250 triangles on 128x64 in strips of 16 inside one 16     1,024 and 64    13 and 7
                        tile
single, large           1,600 triangles as above                           16     1,024 and 64    103 and 7
multi, small            80 slivers 2 to 4 pixels wide across the diagonal  4      1,024 and 45    9 and 3
                        of a box of 2x2 to 3x3 tiles on 96x96, three
                        vertices of their own
multi, large            1,400 slivers as above, 2^21 sequence numbers      2      128 and 27      4,096 and 64
                        apart and each behind a marker, so every list
                        entry takes five bytes
======================= ================================================== ====== =============== ===============

The expected figures come from the reference model with the cuts seen on the
sideband. For the first k binned triangles of an epoch of one binner, the
model gives the list blocks in use L(k), the primitive blocks opened P(k) and
the sum of their tile boxes B(k). The triangles accepted in a cycle are those
below the instance's ``cutp``. A block is taken only for an entry of an
accepted triangle, so L(k) and P(k) bound the blocks taken from above. The
checks are listed below, and each failure prints an ``ERROR`` line.

========= =================================================================================================
Check     Requirement
========= =================================================================================================
stop      When ``stop`` rises with k triangles of the epoch accepted, ``ring_size`` - L(k) is below
          ``list_wm`` or ``prim_blocks`` - P(k) is below ``prim_wm``.
late stop A bin write to the block of the j-th ring entry of the epoch, a closing write whose
          next-block field names it, or a write to primitive block j shows j + 1 blocks taken. Once the
          blocks shown leave the ring or the region below its watermark, ``stop`` must show by the next
          cycle.
hold      On the single-tile scenes, the port takes at least one beat in every two cycles with
          ``s_tri_tvalid`` high, over the cycles of the run in which room is left for every accepted
          triangle.
catch-up  From the first stop of a phase, an instance accepts at most one triangle before it shows
          ``frozen``, and at most W from then to its end-of-binning barrier.
========= =================================================================================================

Room for every accepted triangle means that ``ring_size`` - ``list_wm`` is at
least L(k) + B(k) and ``prim_blocks`` - ``prim_wm`` at least P(k) + k / 3,
rounded up. The blocks that a triangle has taken and its list count together
never exceed its entries that open a block plus its tile box, and triangles
without a slot count one primitive block in three, so no count of section 9.3
can hold the input then. Hold cycles are counted from the first beat taken in
the phase. Cycles within four of a ``stop`` or ``frozen`` on any bundle are
left out, and so are cycles in which, with two instances, the next triangle
lies at or above the least window limit of the bundles two to five cycles
back.

The run prints its figures on one line: the epochs and stops, the fewest
blocks taken at a stop, the late-stop checks made with the least cycles from
a stop to the write that first shows it needed, the room cycles, the beats
taken in them and their rate, the worst epoch, the longest hold, the cycles
left out for the window, and the most triangles accepted before and after a
freeze.

5.11 Error capture, interrupt clear, counter timing and status phase
--------------------------------------------------------------------

error_capture checks the capture rules of Interface Specification, sections
12.3 and 12.4, to the cycle and to the burst. Each of its five jobs fails one
range of instance 0, with SLVERR and DECERR alternating by job and seed. The
ranges are listed below. A read range fails only the beats that lie inside
it, so the failing beat of a read is not the first of its burst.

====== ===== =================================================================
Job    Class Failing range
====== ===== =================================================================
fetch  1     bytes 32 to 63 of primitive block 0, read beats only
ring   0     bytes 64 to 95 of the free ring, read beats only
load   2     bytes 32 to 63 of the color samples of tile (0, 0), read beats only
bin    4     every list block of the pool but the first, write bursts
store  5     row 31 of the resolved surface, write bursts
====== ===== =================================================================

The testbench follows the bursts of instance 0 by ID from their address
handshakes and takes the first error response, in the order of the
handshakes, as the one to be captured. A bit set in cycle t reads set from
cycle t + 1, as error_codes reads the set of ERR.REFUSED (section 5.8), so
ERR.AXI, set in the cycle after the response, reads set from the second,
and ``irq``, one cycle behind the registers, rises in the third. The checks
of each job are listed below.

================ ==============================================================================================
Check            Requirement
================ ==============================================================================================
ERR.AXI          ERR read back to back from the job start, clear up to the cycle after the error response and set
                 from the second cycle after it
irq              with every interrupt enabled, ``irq`` rises exactly three cycles after the error response
capture          after abort done, ERR_INFO.VALID set, ERR_INFO.CLASS and ERR_INFO.RESP those of the first error
                 response, and ERR_ADDR the start address of its burst
clear            after a W1C write of ERR.AXI alone, ERR.AXI and ERR_INFO.VALID clear, and ERR_INFO.CLASS,
                 ERR_INFO.RESP and ERR_ADDR unchanged
other instances  ERR.REMOTE set, ERR.AXI and ERR_INFO.VALID clear, and no error response on their ports
================ ==============================================================================================

A run fails when no read job fails on a beat after the first of its burst.
The job without error that follows must match the model.

counter_timing checks the counter rules of Interface Specification, section
12.6, at the ports, and the rise of ``active`` after STATUS.FETCH of section
9.1. CNT_TRIANGLES, CNT_QUADS, CNT_WAIT_SHADER, CNT_READ_BEATS and
CNT_WRITE_BEATS count events that the ports show, so a read of one of them
in cycle t must equal the events of the cycles from the DESC_LO write that
started the job up to cycle t - 3. Every instance reads four counters right
after its DESC_LO write, so the second job shows that the write clears the
counts of the first, then STATUS until its bundle shows ``active``, then the
five counters in turn until its interrupt, and each counter once after job
done and again 100 cycles later. The reads of an instance are back to
back, and their parity differs by instance and seed. The checks are listed
below.

============ ==================================================================================================
Check        Requirement
============ ==================================================================================================
counters     every read equal to the port events up to three cycles before it, and at least one read of each
             counter on each instance with an event two or three cycles before it
active       with f the last STATUS read that shows FETCH and f + 2 the next read, which must not, ``active``
             rises in cycle f + 2 or f + 3
============ ==================================================================================================

The run prints, per counter, the visibility delays from 0 to 8 cycles that
every read fits. Both jobs must match the model.

irq_clear checks that a bit of IRQ_STATUS set and cleared in the same cycle
stays set (Interface Specification, section 12.3). Each of its five jobs
fails one read beat of primitive block 0 on instance 0, with every interrupt
enabled. The access of the job is set up in the cycle in which the failing
beat is offered, since RREADY is high with RVALID, and follows the
handshake by one, two or three cycles. The jobs are listed below.

===== ===============================================================================
Job   Access
===== ===============================================================================
1     IRQ_STATUS read one and three cycles after the response
2     IRQ_STATUS read two and four cycles after the response
3     IRQ_CLEAR.ERROR written one cycle after the response
4     IRQ_CLEAR.ERROR written two cycles after the response
5     IRQ_CLEAR.ERROR written three cycles after the response
===== ===============================================================================

The first two jobs must read IRQ_STATUS.ERROR clear in one cycle and set in
the next, which places its set in the cycle before that. After abort done,
IRQ_STATUS.ERROR must be set when the IRQ_CLEAR access fell in or before the
cycle of the set and clear when it fell after it, and one job must place the
access in that cycle. The job without error must match the model.

status_phase checks STATUS.PHASE and the phase counters of Interface
Specification, sections 12.1 and 12.6, against the sideband of section 9.
Every instance reads STATUS back to back from its DESC_LO write to its
interrupt, and the testbench records its bundle in every cycle. The phase
codes and the bundles that each may be read beside are listed below. A read
in cycle t passes when a bundle of cycles t - 2 to t + 2 matches it.

==== ======================================================================
Code Bundle
==== ======================================================================
0    ``active`` low
1    ``active``, even phase counter
2    ``active``, odd phase counter, ``frozen``
3    ``active``, odd phase counter
4    ``active``, even phase counter
5    ``active``, even phase counter
==== ======================================================================

The codes must follow each other as 0, 1, 2, 3, 4, then 5 and 1 again or 0
at job done, and a read every second cycle may miss a code 5 between 4 and
1. Codes 1 to 4 must each be read, and every instance must take a partial
render. CNT_BIN_CYCLES and CNT_RENDER_CYCLES after the job must lie within
c + 4 cycles of the cycles that the reads give codes 1 or 2 and 3 or 4,
where c is the number of changes between these groups. The run prints the
codes in their order and whether code 5 was read.

5.12 Next frame at the input
----------------------------

next_frame checks the acceptance rules of Interface Specification, section
2.3, at the frame boundary. The geometry model of each instance holds four
copies of its stream, one frame each, and offers the first beat of the next
frame in the cycles after each TLAST is taken. The four jobs are listed
below. Between the jobs the status is cleared and the next frame waits at
the port for 500 cycles.

===== ==============================================================================
Job   Course
===== ==============================================================================
1     completes
2     CTRL.ABORT to instance 0 once every instance has taken its TLAST
3     CTRL.ABORT to instance 0 once it has taken half of its frame, before its TLAST
4     completes and must match the model
===== ==============================================================================

Every instance must take exactly the beats of one frame in each job, end
jobs 2 and 3 with IRQ_STATUS.ABORT and jobs 1 and 4 without it, and take no
beat from its TLAST to the DESC_LO write of the next job. A beat of the next
frame taken early would shift every later frame, so job 4 would differ from
the model.

6 Tiers
=======

6.1 Targets and run lists
-------------------------

The make targets that run the checks are listed below. ``make ci`` is the test
command of CI.

======================= ======= ======================================================================================
Target                  Where   Content
======================= ======= ======================================================================================
``make lint``           CI      Verilator -Wall and slang on every shipped top in both builds, with behavioural RAMs
                                and with ``QM_ASAP7_MACROS`` and the macro models of ``dv/models``, Icarus ``-g2005``
                                elaboration of every top and of every unit alone, Yosys parsing of every file with
                                ``QM_ASAP7_MACROS``
``make elab``           CI      Yosys elaboration, no latch, loop, undriven or multiply driven net
``make test``           CI      the 14 unit tests of ``dv/unit/*/test.conf`` on seeds 1 to 3, and the three self-tests
                                and the RAM check of section 3.5
``make top-quick``      CI      55 top-level runs on ``SEED`` (1 by default)
``make coverage-check`` CI      line, branch and toggle figures and cover points (sections 8 and 9)
``make formal``         CI      the proofs of section 10
``make mutants``        CI      planted faults of the units in ``dv/mutants/units.txt`` (section 11)
``make top-full``       outside every top-level run of the list, 546 runs
``make model``          outside the sideband and start and abort models (Sideband Protocol Model)
======================= ======= ======================================================================================

``make ci`` runs its stages in three lanes (``dv/bin/run_ci``) to keep both
processors of a two-core runner busy: lint, elab and formal, then the unit
tests followed by the mutants, and top-quick. top-quick runs at normal
priority with a two-job build and the other lanes at nice 7, so that the
wall-clock limit of its longest run holds while the other lanes run beside
it. The coverage check follows the unit tests and top-quick, which run once on
builds with coverage and assertions on. A failing stage does not stop the
others, and the target fails at the end. ``make
test`` takes the unit tests and the checks from one queue, ``JOBS`` at a
time, those with the most CPU time first (``TEST_FIRST`` in the
``Makefile``), so that a long test does not start last. top-quick starts
with partial on four instances (``QUICK_FIRST`` in ``dv/top.mk``) for the same
reason. The times of
each stage go to ``build/ci/stages.txt``. CI allows 60 minutes for ``make ci``
on a two-core runner, and 25 CPU minutes (1,500 s) for the runs of top-quick.

The 56 runs of top-quick are the large random scene (1,500 triangles on
384x384 with ``+guard=16 +hot=4 +cover=1``) with one, two and four instances
(four with ``+straddle=1``) and with two at ``+hot=2``, the reverse_return,
tile_corners and guard_band scenes, watertight and partial with four
instances, partial_sync with 160 triangles on 128x96, axi_error with two
instances in classes 0, 1, 2, 4 and 5, abort_full with two instances,
abort_late, slot_wait, binner_rate, tile_gap and frame_end with one instance
(frame_end also with ``+shape=last2``), sparse with four instances,
blend_latency at RGBA8 and RGBA16F, counters with two instances, read_depth on
128x96, abort_writes with one instance at ``prim``, stale_tag, abort_restart
at ``+at=0``, input_rules with four instances, state_count with two at
``+count=300``, seq_top with four, error_codes with two and again with
``+race=1``, job_repeat with two, late_pair with four, ring_resize with two
instances on 60 triangles, reset_mix at render, cut, limit, start and later
and at start with ``+sb_mix=owe`` on seed 3, reset_sweep with two instances at
``bin`` with ``+idle=200``, reserve_catchup with one and four
instances and with ``+side=list``, stop_bound on the small rooms, single-tile
with one and two instances and multi-tile with one, store_order with the
resolved store on one instance at RGBA16F and four at RGBA8 and with the
sample and D24S8 stores on one instance at RGBA8, start_probe at
``done_abort`` with ``+at=0``, and fetch_order with ``+shape=even``.

The 546 runs of top-full are listed below by class. Runs take seed 1 unless a
seed is given, and the variables named are those of ``dv/top.mk``.

================== ==== ==============================================================================================
Class              Runs Options and seeds
================== ==== ==============================================================================================
frame_end          36   one, two and four instances on seeds 1 to 10, and each with ``+shape=last2`` and with
                        ``+stores=all`` (``FRAME_RUNS``)
counters           12   one, two and four instances on seeds 1 to 4
random             122  the large scene on seeds 1 to 10 for one, two and four instances in four modes
                        (``+order=random``, ``+latency=200``, ``+backpressure=0.5``, ``+order=reverse``), four
                        instances with ``+hot=2`` on seed 6, and 1,500 triangles on 256x256 with four instances on
                        seed 5
read_depth         3    128x96 with and without ``+fetch_only=1``, four instances with 1,500 triangles on 256x256
partial renders    8    partial with one, two and four instances, partial_ended, partial_additive, partial_marker with
                        two and four, partial_sync (``+limit=7200``)
reserve_catchup    28   one, two and four instances in the four modes of the random runs, ``+side=list`` with one, two
                        and four instances and with ``+backpressure=0.5``, both sides with ``+random=1`` on seeds 1 to 6
                        (``RESERVE_RUNS``)
watertight, window 6    watertight with one and four instances, watertight_blend with two and four, window,
                        window_nomarker
reset              51   reset_mid with two instances, the 50 runs of reset_sweep (section 5.6)
axi_error          6    four instances, classes 0 to 5
abort tests        5    abort_full with four instances, abort_start with two at ``when=fetch`` and ``when=shown``,
                        abort_late, abort_stop
registers          4    regs, regs_capture on seeds 1 and 2, abort_fetch
capture, timing    15   error_capture, irq_clear, next_frame, counter_timing and status_phase with one, two and
                        four instances (``CAPTURE_RUNS``, ``TIMING_RUNS``)
single runs        4    slot_wait, bad_tag, binner_rate, tile_gap
abort_stale        13   seeds 1 to 6 with one and four instances at ``fetch``, ``load``, ``desc``, ``fetch``,
                        ``load``, ``desc`` by seed, one instance alone of four on seeds 1, 3 and 5, and four instances
                        at ``fetch`` on seed 7 with ``+backpressure=0.8``
abort_writes       36   ``store``, ``bin`` and ``prim`` on seeds 1 to 6 with one and four instances, one instance
                        alone of four on odd seeds
stale_tag          4    seeds 1 to 4
abort_restart      6    ``+at`` 0, 1 and 2 on seeds 1 and 2 (``RESTART_RUNS``)
interface rules    20   input_rules with one, two and four instances and with two on seed 2, state_count with two at
                        ``+count`` 256, 300 and 512 and with ``+reserved=1``, seq_top with four, with two on seed 2
                        and with four at ``+at=sign``, error_codes with two and with four on seeds 1 to 3, error_codes
                        ``+race=1`` with two and four, job_repeat with two on seeds 1 and 2 and with four on seed 4
                        (``GAP_RUNS``)
blend_latency      44   both formats, ``+shader=short`` and ``long``, one and four instances, seeds 1 to 5, and both
                        formats with ``+late=1`` on one and four instances (``BLEND_RUNS``)
scenes             26   every scene file, hiz_less_greater and untouched_stored also on seeds 2 and 3,
                        hiz_less_greater with ``+shader_max=40`` on seeds 1 to 3
store_fair         4    seeds 1 to 3, and seed 1 on 64x64 with ``+bdelay=4000`` (``FAIR_SLOW``, section 7.4)
store_order        15   one and four instances at RGBA8 and RGBA16F with ``+stores`` at ``color``, ``copies`` and
                        ``all``, four instances with ``+slow=samples`` at RGBA8 (``+hold=120000``) and ``+slow=color``
                        at RGBA16F, and one instance with ``+bdelay=360``, the last two at ``+hold=40000``
                        (``ORDER_RUNS``)
sparse             2    one and four instances
partial_8k         2    four instances (``+limit=14400``), one instance (``+insts=1 +limit=7200``)
late_pair          6    one and four instances on seeds 1 to 3
fetch_order        6    the heavy tiles and ``+shape=even`` on seeds 1 to 3 (``FETCH_RUNS``)
ring_resize        4    one, two and four instances, and two on 60 triangles (``RESIZE_RUNS``)
reset_mix          24   render, bin, cut and after_cut, render and cut with ``+sb_mix=frozen``, cut with
                        ``+sb_mix=phase``, render on seed 2, limit and later on seeds 1 and 2, start with the tag and
                        the owe mix on seeds 1 to 6 (``MIX_RUNS``)
stop_bound         8    both shapes and rooms with one and two instances (``STOP_RUNS``, section 5.10)
start_probe        26   done_abort and done_late at ``+at`` 0 to 2, self_abort at 0 and 1, each also with
                        ``+tag=same``, four_abort at 0 to 2 and at 0 with ``+tag=same``, reset_start at -2 to 3
                        (``PROBE_RUNS``)
================== ==== ==============================================================================================

6.2 Runner and records
----------------------

Both tiers run through ``dv/tb/run_top``, ``TOP_JOBS`` runs at once, on a copy
of the simulator taken at the start. Each run prints its result, run time and
CPU time (user plus system), and the target ends with the total CPU time and
``N passed, M failed``, failing when M is not zero. A failing run named in
``dv/known_failures.txt`` is printed as ``KNOWN`` and counted in neither
figure when it failed exactly as its line allows. A line names a test, or one
run as its label joined by ``+`` (``axi_error+insts=2+class=3``), then the
exit status, the failure line allowed as a regular expression between
slashes, and the reason. The run is known only with that exit status, the
closing line ``FAIL qm_top <test>: 0 errors``, at least one allowed line, and
no other failure line (``ERROR``, ``FAIL:``, ``TARGET MISSED``, ``COVER
MISSED``, a Verilator ``%Error`` or assertion stop). A time-out, a watchdog
and a crash therefore fail the tier. ``make test`` and ``make
top-full-table`` judge by the same rule (``dv/tb/known_failures.py``), and a
cover point that is not reached is listed as ``cover:<point>`` with its
reason. A run without its own limit (``+limit=N``) is stopped after
``TOP_TIMEOUT`` (1,800 seconds of wall time). Logs go to
``build/top2/quick_s<seed>`` and ``build/top2/full_s<seed>``.

top-full takes far longer than a working day, so it can be stopped and started
again. Each run that ends appends to ``build/top2/full_results.tsv`` the hash
of the simulator's sources (and of the scene file), the seed, the run, its
result (pass, known or fail), its cycles, CPU and wall seconds, the last
commit of those sources (``+`` when the work tree differs) and the line that
decided the result. A run that passed on the same hash and seed is printed as
``SKIP`` and not run again. ``make top-full-table`` (``dv/tb/full_table.py``)
prints every run in queue order with its result on the current sources. The
queue starts with the frame_end and counters matrices and the random modes
other than the default, seed by seed.

6.3 Run time
------------

A profile of the random run with one instance puts 92% of the samples in the
Verilated model and about 6% in the testbench and the reference model, so the
build options decide the run time. The code evaluated in every cycle is 2.3 MB
of machine code in the plain build and 3.2 MB in the coverage build, more than
the caches of a core hold. Its speed therefore depends on where the hot and
cold branches are placed, and hardly on the optimization level. At -O2 or -Os
a run is no faster than at -O1 within the spread of a shared machine (about
5%), and -O2 takes three times the compile time.

Both simulators are built with profile feedback (``pgo_build`` in
``dv/top.mk``). The fast code and the testbench are built at -O1 with
``-fprofile-generate``, run once on the random scene of ``PGO_TRAIN`` (300
triangles on two instances, seed 1), and built again at -O1 with
``-fprofile-use``. The training run is no test, and its log is kept as
``train.log`` in the build folder. Code that it never reaches is built for
size. The cold code (constructors, initial and settle) is built once at -O0.
The coverage build also compiles its cold code at -O0, because at -O1 the
compiler spends most of an hour on it.

The profile does not change what a run computes, so every log and every
coverage file is the same with and without it. The CPU seconds of some
top-quick runs on both builds are listed below, measured in pairs on one core
each.

========================================= ======= ======== ======== ======== ========
Run                                       Cycles  Coverage          Plain
                                                  -O1      profile  -O1      profile
========================================= ======= ======== ======== ======== ========
random, 1,500 triangles, four instances   206,205 535      308      273      170
random, 1,500 triangles, one instance     627,575 362      195      173      105
binner_rate                               252,575 159      81       64       43
abort_full, two instances                 217,409 238      139      137      69
tile_corners scene                        14,762  8.6      4.6      3.7      2.9
stale_tag                                 28,404  134      90       83       41
frame_end, one instance                   196,104 116      74       83       39
partial, four instances                   846,582                   962      674
========================================= ======= ======== ======== ======== ========

The unit tests (``dv/bin/run_unit``) build the evaluation code at -O1 and
the run-once code at -O0, each with its own precompiled header. At -O0 the
evaluation code compiles about a quarter faster but runs eight to ten times
slower (zs, seed 1, 5 against 52 CPU seconds), so no unit gains from it.
Without the precompiled headers raster takes 44 CPU seconds to compile
instead of 35, and blend 168 instead of 66. The resolve unit test is built without
``--public-flat-rw``, which its testbench does not use. Its logs are the same
with and without the option, and with coverage it takes 453 instead of 790
CPU seconds on seeds 1 to 3.

Most of an -O1 compile of the evaluation code goes to the alias walk of
GCC's value numbering, so both the unit tests and the ``qm_top`` builds limit
it to 100 queries per access (``--param=sccvn-max-alias-queries-per-access=100``).
The logs are the same with and without the limit. The figures below were
measured side by side on a shared machine, so only their ratios carry over
to a two-core runner.

========================================= ============ ============
Step                                      Without      With
                                          limit, CPU s limit, CPU s
========================================= ============ ============
zs unit build with coverage               183          133
coverage ``qm_top``, instrumented build   570          416
coverage ``qm_top``, profile build        515          365
five top-quick runs on the coverage build 815          741
========================================= ============ ============

The five runs are binner_rate, frame_end and tile_gap with one instance,
abort_full with two and the random scene with one. The coverage build takes
986 CPU seconds in all, of which Verilator takes 61, the instrumented build
and the training run 560, and the profile build 365.
The reference model alone takes 155 CPU seconds and 3.1 GB for the 8192x8192
scene of partial_8k and runs twice per test.

7 Target Measurements
=====================

7.1 Targets
-----------

The harness measures the targets below, and the measuring test fails when its
figure is missed.

============= =============================== ========================================================================
Target        Figure                          Measurement
============= =============================== ========================================================================
binner rate   at least 0.5 triangle per clock triangles taken per clock at the input over the stream, binner_rate
                                              test, with the scattered single-tile rate of the list_wr unit test
                                              reported beside it
tile gap      at most 16 cycles               cycles from the last dispatch of a tile to the first of the next, per
                                              instance, after the first four tiles, tile_gap and sparse tests
blend latency at most 12 cycles               cycles from the return beat to the color-slot write of the same tag,
                                              with no earlier overlapping quad pending, blend_latency test in both
                                              formats
frame end     at most 400 cycles              last resolved color store AW after the last quad return, frame_end test
                                              at RGBA8 4x
============= =============================== ========================================================================

sparse takes the gap at every tile boundary of every instance and prints the
median, the 99th percentile and the worst gap. It also prints the cycles of
each instance's render phase against the model's tile work, the sum over the
instance's tiles of the largest of the tile's quads, resolved store beats and
render-fetch beats, plus the 256 beats of the bitmaps. That comparison does
not decide the result. frame_end with ``+stores=all`` also reports the last
store of any kind, for which no target is set.

7.2 Blend latency
-----------------

The blended value of a sample cannot be seen at the ports until its tile is
stored, hundreds of cycles after the end of the tile, so no black-box figure
can resolve 12 cycles. blend_latency therefore reads the observation point of
qm_blend through the probe configuration of section 3.3. For every quad it
records the cycle of its return beat at ``s_ret``, of its retire handshake on
``or_rt`` and of the pulse of ``bl_obs_write_valid`` with its tag on
``bl_obs_write_tag``. The quads of each tile and quad position are taken in
dispatch order. An earlier quad is pending until its write pulse, or until its
retire handshake when it has no sample to write (Interface Specification,
section 3.3). A quad that ends in the cycle of a return is no longer pending
for it.

A quad is counted when no earlier quad at its position is pending at its
return and its context was bound to a color slot (``rs_or_bind_valid``) before
the return. The test fails when a counted quad is written more than 12 cycles
after its return, and prints each such quad (up to 40) with the retire-port
traffic between its return and its retire and the last earlier quad at its
position. Quads that returned while an earlier one was pending (waited quads)
are reported apart, with the cycles from the end of that quad to their own
write, and have no target. Quads whose slot was bound later are counted apart
as color-slot waits. The run prints histograms for discarding, depth-writing
and other states, and the quads that qm_blend parked, withdrew from s1 and
replayed.

By default no quad can fail the late test, and the test fails on a state that
could. With ``+late=1`` the probe reads the late pass mask of every retired
quad on ``zs_bl_late_valid`` and ``zs_bl_late_pass``, three cycles after its
retire handshake. A quad whose covered samples left after discard all fail has
nothing to write. That run fails when no counted quad returned 12 cycles or
less after the retire of a quad that failed the late test.

7.3 Read depth and bandwidth
----------------------------

read_depth counts the reads outstanding on each master from the AR handshake
to the beat with RLAST, and reports the read bandwidth over the job and in its
best 1,000 cycles and the render-fetch bandwidth in its best 256 cycles. At a
latency of 200 cycles, 32 reads of 128 bytes carry at most 20.5 bytes per
clock, and the port rate of 32 bytes per clock needs 50 reads of 128 bytes
outstanding. The render fetch alone reaches 64 reads in the 8 KB
touched-bitmap read at the start of each render phase, which no other class
shares, and its best 256 cycles are the beats of that read arriving back to
back. Over a whole job it carries far less, because after the bitmap read it
runs only as far ahead as its buffers allow. The rate of the render-fetch
class alone at the port is measured by the axi_regs unit test.

7.4 Store order
---------------

store_fair places each tile store (ID 5) in its surface and tile by its
address (Interface Specification, section 5.6). A tile visit is one tile in
one render phase, ranked by its first store burst. The run fails when a store
burst comes more than four visits behind the latest visit storing, when a
sample or D24S8 store lets more store bursts of the other two kinds pass
than its wait limit while a visit storing still needs it, or when a visit
lacks its full sample or D24S8 block. It reports the lag in visits, the
longest wait of each copy kind in bursts and in cycles, and the longest span
from the first store burst of a visit to its last D24S8 burst. Odd seeds run
at RGBA16F, whose sample block of 32 KB takes 256 bursts, and seed 2 at
RGBA8.

The wait limit follows from rule 2 of Interface Specification, section 4.3.
While a tile still owes a store of one kind, no burst of a tile two places
later may be issued and every tile two places earlier has finished, so only
the bursts of three tiles can pass that store. A whole tile has 32 resolved
bursts at RGBA8 and 64 at RGBA16F, 128 or 256 sample bursts and 256 D24S8
bursts, which gives the limits below.

======== ============ ===========
Format   Sample store D24S8 store
======== ============ ===========
RGBA8    864          480
RGBA16F  960          960
======== ============ ===========

The tighter bound of 129 bursts for a copy burst that is ready (qm_resolve
Unit Description, section 4.7, rule 4) is checked inside the unit by
``a_samp_pass`` and ``a_zs_pass``, because the ports do not show when a copy
burst is ready.

The time of a wait bounded in bursts grows with the write response latency.
``FAIR_SLOW`` in ``dv/top.mk`` runs store_fair at RGBA16F on 64x64 with a B
delay of 4,000 cycles, at which a copy store goes up to 32,114 cycles
without a burst. The progress checkers of qm_resolve count only the cycles
in which the store port can take a burst (section 3.3), and every check of
the run must pass. The run goes on past a checker failure
(``+error_limit``), so that the job still ends and is checked.

7.5 Store order against completion
----------------------------------

store_order places each tile store (ID 5) in its surface and tile by its
address, each quad in its tile by its dispatch beat, and each retire on
``or_rt`` by its tag. The checks below are made per instance and render.

============= ===========================================================================================
Check         Requirement
============= ===========================================================================================
rule 1        the bursts of each kind name the tiles in one order, the same for every kind, which is
              taken as the order in which the tiles are counted
rule 2        every burst of the n-th tile before the first burst of tile n + 2
rule 3        before the last burst of tile n, no more bursts of later tiles than tile n + 1 has of the
              two kinds other than that of the last burst
completion    no store burst of a tile before every quad of it has returned at ``s_ret`` and retired
order         a tile counted after a later tile of the scan has a quad pending when the later tile
              completes (below)
tiles         every tile of the model's render stored, with the kinds of the descriptor in the final
              render and samples and D24S8 in a partial one, samples and D24S8 as whole blocks
end of render no store without its B response when the phase counter steps at the end of a render
job done      every store B response before the job-done interrupt, and no store after it
counter       CNT_TILES_STORED equal to the tiles stored at the port
============= ===========================================================================================

A quad ends at its retire handshake on ``or_rt``, whether or not it has a
sample to write (Interface Specification, section 4.3), and a tile completes
when its last quad ends. A tile counted after a later tile of the scan fails
the run when it has no quad, or when it completes in or before the cycle in
which the later tile completes. The probe also fails a late result on
``zs_bl_late_valid`` with no quad retired three cycles before, a retired quad
without one, a pulse of ``bl_obs_write_valid`` with no retired quad of its tag
waiting, and a retired quad that keeps a sample after its discards and its
late pass mask but has no pulse, and none of these moves the completion of a
tile. The run also fails when the retire, late-result or slot-write nets are
missing from the build. The scan is the model's order of tile commands, which
takes the untouched tiles of the final render first (qm_tile_sched Tile
Scheduler, section 4), so it differs from the owner order of the Interface
Specification, section 8.1. The run prints, per instance, the tiles stored,
the held quads, the tiles overtaken and the most tiles ahead of one of them,
the tiles passed although their last quad had returned before that of the tile
passing them, the quads with no sample to write, and the fewest cycles by
which an overtaken tile completed after a tile that passed it. A failing
render prints its tiles with their returns, slot bindings, retires and stores.

8 Cover Points
==============

Every run prints cover lines with the counts behind the points below, from the
ports, the list decoder and the model of the job with the cuts seen. A blend
factor is counted only under an add or subtract operation of a written channel, and a
stencil operation only with a nonzero write mask. The decoder fails a run when
a list entry moved to the next block would have fit in the bytes left, or when
one of those bytes is not zero.

``dv/cov/cover_check.py`` reads the top-quick logs and the output of the model
self-test, and fails the coverage check when a point is not reached unless
``dv/known_failures.txt`` names it as ``cover:<point>``. A point counts only
evidence from runs that passed, that is runs whose log closes with ``PASS
qm_top <test>: 0 errors`` and whose exit status, which the runner writes
beside the log, is 0. A failed run counts for no point, also when it failed
as its line of ``dv/known_failures.txt`` allows, because such a run has not
shown that the rest of its job was right. The model self-test counts only
when ``make test`` marked it passed. The script names every run that it did
not count. The 25 points are listed below in the order of that script. "Required" means that a run fails
when it does not reach the point.

================ ================================================== ==================================================
Point            Content                                            Reached by
================ ================================================== ==================================================
shared_edge      sample on a shared edge                            watertight, 2,237 samples on an edge and 291
                                                                    vertices on a sample position in the seed 1 scene
cull_reason      triangle culled by each reason                     counters, the four CNT_CULL counters nonzero and
                                                                    equal to the model
listed_uncovered tile listed without a covered sample               model self-test
entry_straddle   list entry straddling a block end                  required in the large random scene of four
                                                                    instances in top-quick (``+straddle=1``)
chained_list     list of two or more blocks                         required in the large random scenes
block_close      primitive block closed by eleven vertices and by   large random scenes, by the bands of shared
                 nine triangles                                     vertices
tail_eviction    tail cache eviction and record re-miss             required in the large random scenes
partial_three    partial render, three or more per frame            required in partial, partial_marker, partial_sync
                                                                    (default scene) and partial_8k
stop_ended       stop while an instance is ended                    partial with four instances, partial_ended
stop_joint       stop raised by all instances in one cycle          required in partial_sync, reached in top-quick by
                                                                    the short lockstep scene
cut_marker       cut with an instance ahead by a marker             required in partial_marker
frozen_joint     all instances frozen in one cycle                  every cut of a passing run
overtake         quad returned out of order at one position         random scenes, counted in every run
tags_out         tags exhausted (256 in flight)                     required in the large random scenes
slots_bound      every depth context and both color slots bound on  required in the large random scenes
                 every instance
slot_wait        color-slot wait                                    required in slot_wait
reads_64         64 reads outstanding                               required in read_depth, with 64 of the render
                                                                    fetch alone
slverr_read      SLVERR on read                                     axi_error, classes 0 and 2 on seed 1
slverr_write     SLVERR on write                                    axi_error, class 4 on seed 1
decerr_read      DECERR on read                                     axi_error, class 1 on seed 1
decerr_write     DECERR on write                                    axi_error, class 5 on seed 1
abort_full       software abort with 256 quads out                  required in abort_full
bad_tag          bad tag                                            counters, bad_tag
bad_discard      bad discard and input drops                        counters, input_errors scene
blend_mix        each blend factor, operation and stencil operation blend_latency (every factor and operation code),
                 used with a sample                                 counters and read_depth (every stencil operation)
================ ================================================== ==================================================

9 Code Coverage
===============

9.1 Measurement
---------------

In CI the unit tests and top-quick run once with ``COVERAGE=1``, on builds
with the bound checkers and Verilator's coverage counters, and the coverage
check reads their counts and logs. The unit builds (``build/cov/unit/<name>``)
use ``--coverage-line``, and ``--coverage-toggle`` when a file of the unit's
list holds no ``always`` or ``initial`` block, and the ``qm_top`` build
(``build/cov/top``) ``--coverage-line``. ``dv/bin/run_unit`` adds
``dv/cov/qm_cov_write.cpp`` to the generated C++, because the unit testbenches
delete their model without writing the counts. Every seed and every top-level
run writes its own file into ``build/cov/data``.

``make coverage-check`` merges the counts into ``build/cov/merged.dat``,
annotates the sources in ``build/cov/annotated`` (a point never reached marked
with ``%``) and runs two checks. The first (``dv/cov/cov_report.py``, output
in ``build/cov/report.txt`` and ``build/cov/uncovered.txt``) takes the modules
from ``rtl/qm.f`` and every ``rtl/*/qm_*.f``. Verilator counts a line point
for each block of statements and a branch point for each arm of an ``if``,
``case`` or conditional operator, once over every instance and test, in files
under ``rtl/`` only. A module without an ``always`` block has no line or
branch point, so its toggle points (each bit of each signal rising and
falling) are counted instead, from the unit tests. The check fails when any of
the following holds:

- the line, branch or toggle figure over the whole RTL is below 90%,
- a module of the file lists carries no point and has no exclusion of the
  whole file,
- a file outside the lists carries a point (an include file that holds
  statements of its own is counted as a row of its own),
- an exclusion matches no point, or names a file that no list holds.

The second check is that of the cover points (section 8), written to
``build/cov/cover.txt``.

9.2 Exclusions and points not reached
-------------------------------------

Exclusions are listed in ``dv/cov/exclusions.txt``, one per line, with the
file, a line, a range of lines or ``*`` for the whole file, a fragment of the
line in double quotes and the reason. The fragment must still stand on that
line, so an exclusion cannot slide onto another statement when the file is
edited. Only points that no input sequence can reach are excluded. The four
excluded case items are listed below.

================================== ====================== ============================================================
File                               Item                   Reason
================================== ====================== ============================================================
``rtl/axi_regs/qm_axi_regs_job.v`` default, state         J_ABORT is taken by the branch above the case, codes 5 to 7
                                                          never written
``rtl/raster/qm_raster_term.v``    default, ``times_pos`` called only with the sample positions 2, 6, 10 and 14
``rtl/tile_sched/qm_ts_order.v``   default, state         all six states listed, codes 6 and 7 never written
``rtl/tile_sched/qm_ts_phase.v``   default, phase         all six phases listed, codes 6 and 7 never written
================================== ====================== ============================================================

Five branch arms are reachable and not reached, and are left in the figure. No
test for them has been written. The arms below are the five named when the
list was last read by hand, and ``build/cov/uncovered.txt`` of each run gives
their current lines.

=============== =======================================================================================================
Module          Case that reaches the arm
=============== =======================================================================================================
qm_list_wr      ax_abort falls while writes or reads are still open (else arm of ``quiet`` in ST_ABORT). qm_axi_regs
                ends an abort only when lw_idle, which includes ``quiet``, so only a unit testbench that drops ax_abort
                early can reach it
qm_order        a color-slot binding in the last clear cycle, after ax_abort has fallen
qm_order        a quad beat shown to the shader and not taken when the flush starts
qm_prim_in      ax_abort_drain during an abort without a last beat taken in the same cycle (not analysed further)
qm_resolve_prep context queue not ready in the final state of the depth prepare
=============== =======================================================================================================

Of the toggle points, those of qm_setup_div are reached least, because the
upper bits of its wide operands never change in the unit test.

10 Formal Proofs
================

``make formal`` runs the SymbiYosys proofs below, alloc from
``dv/formal/list_alloc/alloc.sby`` and the order tasks from
``dv/formal/order/qm_order.sby``. A proof that ends in FAIL, ERROR, UNKNOWN or
TIMEOUT fails the target.

=============== =============== ======================================================================================
Proof           Engine          Property and size
=============== =============== ======================================================================================
alloc           abc pdr         free-list allocator, unbounded. No ring position, hence no block, is handed out twice
                                in an epoch, every block handed out is the ring entry at the consumer position, free
                                plus taken equals the ring size, a release returns every block taken, and grants go
                                only to requests. Ring of 8 entries, 8-entry prefetch buffer, chunks of 8, two
                                requesting banks
order ``quick`` smtbmc bitwuzla qm_order bounded to 12 cycles at four tags, no abort, returns only of quads at the
                                shader
order ``kind``  smtbmc bitwuzla qm_order by k-induction at four tags with the lemmas of ``qm_order_formal.sv`` and
                                aborts free. Retire order per quad position and each tag retired once, across an
                                abort, as the checker ``qm_order_sva.sv`` states them
=============== =============== ======================================================================================

qm_order is built there with two quad positions, two contexts and an output
queue of four, and the harness leaves free only the input fields that steer
ordering and cooling. Its environment binds a context once per tile, reuses it
only after its tile end retires, and holds an abort until the unit is idle.
The task ``kind8`` proves the same at eight tags outside CI (``sby -f
dv/formal/order/qm_order.sby kind8``). The bounded tasks ``bmc``, ``nbmc`` and
``nsmall`` of the same file (30 cycles) are not run by ``make formal``.

11 Planted Faults
=================

11.1 Method
-----------

The rows of ``dv/mutants/table.tsv`` are deliberate test faults of one RTL
line each, drawn by ``dv/bin/mutants draw`` from pools of control and datapath
lines with a fault from a fixed operator list. ``make mutants`` applies each
row of the units in ``dv/mutants/units.txt`` to a copy of ``rtl``, ``dv`` and
``sw`` under ``build/mutants/<id>`` and runs the unit test of its unit there
on seed 1, so the product sources are never changed. The copy is built
without coverage, which compiles and runs in about half the time and gives
the same verdicts. A row is killed when its test fails. A row that does not build or only times out is not caught and
fails the target, as does a survivor that ``dv/mutants/survivors.txt`` does
not list. A row leaves the table only when it does not build or its line is
gone (``dv/mutants/README.md``).

A listed survivor is either equivalent or waived. An equivalent row is proved
instead of run, with ``dv/mutants/equiv.ys``, which reads the product source
and the copy with the fault, flattens both at the module that holds the fault,
matches their signals by name, merges the cells that are identical in both and
proves every remaining match (Yosys ``equiv_simple``, then ``equiv_induct``).
A proof that fails or runs past 30 minutes fails the target. Yosys's own
passes are used rather than eqy, because eqy split one module into 9,712
partitions and its partition merge crashed. A waived row is run and its
survival accepted. At most two rows may be waived.

11.2 Table of faults
--------------------

The 31 rows and their result are listed below. Each killed row is killed by
the unit test of the unit named in its row. Row m35 was not drawn: it is a
fault from an outside list of one-line faults that passed every test of
``make ci``, and it was added with the checks that catch it. The list_wr unit
test catches it by its rule that no memory request is made from reset to the
first job start, and the top-level run reset_sweep ``+idle=200`` by the rule
of section 3.2 for the same cycles.

==== ========== ======================= =============================================== ==========
Row  Unit       File                    Fault                                           Result
==== ========== ======================= =============================================== ==========
m02  prim_in    ``qm_prim_in_cull.v``   ``<`` made ``<=`` in the box minimum ``bx1_s4`` equivalent
m03  tile_sched ``qm_ts_order.v``       first-one search condition inverted             killed
m04  blend      ``qm_blend.v``          ``cw_s8`` written with ones for zeros           killed
m05  zs         ``qm_zs_early.v``       ``s1_valid_q`` cleared to one                   killed
m06  raster     ``qm_raster_prim.v``    block mask ``&`` made ``|``                     killed
m07  order      ``qm_order.v``          ``accept_quad`` condition inverted              killed
m08  order      ``qm_order_retire.v``   tag pad bits of the retire beat made ones       equivalent
m10  resolve    ``qm_resolve_store.v``  ``slot_free_cslot`` reset to ones               waived
m11  axi_regs   ``qm_axi_regs_rd.v``    grant class compare ``==`` made ``!=``          killed
m12  tile_sched ``qm_ts_phase.v``       ``ts_ax_abort`` cleared to one                  killed
m13  order      ``qm_order_retire.v``   ``returned_q`` cleared to ones                  killed
m16  bin_walk   ``qm_bin_walk.v``       edge A nonzero test ``!=`` made ``==``          killed
m17  raster     ``qm_raster_stamp.v``   shift loop bound ``<`` made ``<=``              equivalent
m18  bin_walk   ``qm_bin_walk_group.v`` tile row test ``>=`` made ``>``                 killed
m19  prim_wr    ``qm_prim_wr.v``        ``ax_abort`` inverted in a clear condition      killed
m20  zs         ``qm_zs_early.v``       ``sum_exact`` ``&&`` made ``||``                killed
m21  prim_in    ``qm_prim_in_cull.v``   valid pipeline cleared to ones                  killed
m22  tile_sched ``qm_ts_order.v``       D24S8 load flag ``||`` made ``&&``              killed
m23  tile_sched ``qm_ts_decode.v``      ``load_pend_q`` condition inverted              killed
m24  resolve    ``qm_resolve_store.v``  ``rs_ts_ctx_free_ctx`` reset to ones            waived
m25  axi_regs   ``qm_axi_regs_rbuf.v``  reset condition inverted                        killed
m26  blend      ``qm_blend.v``          ``cw_s1`` written with ones for zeros           killed
m27  tile_sched ``qm_ts_merge.v``       reset condition inverted                        killed
m28  raster     ``qm_raster_stamp.v``   ``cnt_sent`` ``!=`` made ``==``                 killed
m29  setup      ``qm_setup.v``          ``adv`` condition inverted                      killed
m30  blend      ``qm_blend_u8.v``       top bit of a sum operand made one               killed
m31  bin_walk   ``qm_bin_walk_group.v`` ``blk_pop`` ``&&`` made ``||``                  killed
m32  list_wr    ``qm_list_enc.v``       varint length test inverted                     killed
m33  axi_regs   ``qm_axi_regs.v``       ``pslverr`` ``&&`` made ``||``                  killed
m34  tile_sched ``qm_ts_decode.v``      ``s2_valid`` condition inverted                 killed
m35  list_wr    ``qm_list_bank_look.v`` ``spare_valid_q`` reset to one                  killed
==== ========== ======================= =============================================== ==========

The survivors and their reasons are listed below.

==== ========== ======================================================================================================
Row  State      Reason
==== ========== ======================================================================================================
m02  equivalent a minimum taken with ``<=`` instead of ``<`` returns the same value when both inputs are equal
m08  equivalent TAG_PAD is zero at the shipped tag width, so the replicated pad bits vanish from the concatenation
m17  equivalent the extra loop pass writes ``inbox_q[STAGES]``, which is outside the array, and a write outside an
                array is dropped
m10  waived     ``slot_free_cslot`` resets to all ones instead of zero, and its only reader (qm_resolve_prep) uses it
                under ``slot_free_valid``, which resets low and rises only in the cycle that loads ``slot_free_cslot``
m24  waived     ``rs_ts_ctx_free_ctx`` resets to all ones instead of zero, and its only reader (qm_ts_ctx) uses it
                under ``rs_ts_ctx_free``, which resets low and rises only in the cycle that loads the context
==== ========== ======================================================================================================

The two waived rows are not proved, because the proof at ``qm_resolve`` level,
which holds their readers, ran past 20 minutes and 6 GB.

11.3 Probe of the newest logic
------------------------------

Beside the table, thirteen one-line faults were planted in the logic changed
last, on the RTL of c58168c. Each was applied to a scratch copy of the RTL,
never committed, and run against the unit test of its unit on seeds 1 to 3
and, where that passed, against the top-level runs that target the logic. A
build error or a wall-clock limit would not have counted as a catch, and none
occurred. The faults are listed below.

==== ========== ================================================== ==================================
ID   Unit       Fault                                              Result
==== ========== ================================================== ==================================
p01  axi_regs   stale-tag refusal taken when no owe bit is pending caught, axi_regs unit test
p02  axi_regs   write drop started while a B response is valid     caught, axi_regs unit test
p03  axi_regs   local read answered with SLVERR instead of OKAY    caught, axi_regs unit test
p04  tile_sched fetch state not cleared on a restart               caught, tile_sched unit test
p05  tile_sched record reads issued ahead of primitive-block reads caught, fetch_order even shape
p06  tile_sched merge-queue room check dropped                     withdrawn, room never reached
p07  ts_phase   ``winp`` loaded instead of cleared at job start    caught, stale_tag at the top level
p08  resolve    store-order window term ``||`` made ``&&``         caught, assertion a_copy_window
p09  resolve    D24S8 turn not taken after the first sample store  caught, assertion a_zs_pass
p10  blend      tile end allowed past a quad that is still passing caught by late_pair only
p11  blend      late flag of a parked tile end cleared             caught, blend unit test
p12  zs         stencil clear value lost on the late path          caught, zs unit test
p13  tile_sched room check of the 128-tile command queue dropped   caught, assertion a_no_overflow
==== ========== ================================================== ==================================

p06 was withdrawn, because the per-lane limits hold the merge tile queue at
about 104 of its 128 entries (peaks of 104, 102 and 102 in the tile_sched unit
test), so the check it removes cannot matter. It is not counted.

p10 passed the blend unit test, blend_latency and the large random scene,
because no scene produced two late-tested quads at one quad position as the
last returns of a tile, one to three cycles apart. late_pair was written for
that case from the specification, and with p10 applied to the RTL of 4353968
it fails with one instance on seeds 1 and 2 and with four on seed 1, on the
assertion ``a_end_after_park`` of the qm_blend checker.

p05 changes only the order of render-fetch reads, so only their timing and no
image. fetch_order was written for it, and on the heavy tiles it passes with
p05 on seeds 1 to 3, because the quads dispatched there show room for a block
only at the start of the render. With p05 applied to the RTL of ede9061,
fetch_order with ``+shape=even`` fails on seeds 1 to 3 with 626, 673 and 684
record and list block ARs chosen while a primitive block had been due for
more than 40 cycles, the oldest 1,475, 2,614 and 1,972 cycles. On the clean
RTL the same runs pass, and the oldest due block at a judged AR was 15, 19
and 17 cycles (section 12.2).

11.4 Probe of the ordering checks
---------------------------------

The faults below were planted in scratch copies of the RTL of ed4d091, one
line each and never committed, to show which checks catch a read that is
overtaken by a write or a render end, and a fetch chosen out of its priority.
Each copy was built with ``make top-build``, every checker bound, and its
simulator was run on seed 1. The runs of o1 to o3 set ``+error_limit``, so
they went on past the first assertion and every failing check was seen. o5
and o6 were run in the tile_sched unit test only.

==== ====================================== ============================================= =====================================================
ID   Line                                   Fault                                         Result
==== ====================================== ============================================= =====================================================
o1   ``qm_tile_sched.v`` 499                ``scan_done &&`` removed from                 caught by ``a_render_reads_in_render`` in partial
                                            ``render_idle``                               (four instances), the random scene (one instance) and
                                                                                          read_depth, first at cycles 1,061, 4,391 and 1,591,
                                                                                          by ``a_su_in_render`` in partial and by the images. ``a_render_end_reads`` and the
                                                                                          write check did not fire
o2   ``qm_resolve_prep.v`` 361              ``load_done`` made ``ar_done_q``, so a        caught by ``a_rs_wr_apart`` of qm_blend and the images
                                            color slot is bound at its last load address  in partial (one and four instances) and untouched_load
                                            rather than its last load beat                (default latency and 200 cycles). The write check did
                                                                                          not fire. The random scene at a latency of 200,
                                                                                          store_order ``+stores=copies`` and frame_end
                                                                                          ``+stores=all`` pass, because they load no color
o3   ``qm_list_bank_look.v`` 362            ``pend_q`` set to zero, not one, on a record  caught by the write check in the random scene on two
                                            read, so the appends replay before the record instances, where instance 1 wrote record line
                                            returns and the line can be evicted           0x100034d0c0 (ID 4) in cycle 1,138 under its own read
                                                                                          of ID 3 taken in cycle 1,057. The random scene fails
                                                                                          on one and four instances too, by the list checks
                                                                                          alone
o4   ``qm_ts_fetch.v`` 386                  ``!rec_req &&`` added to ``pick_lst``, so     caught by ``a_fetch_list_before_record`` in fetch_order
                                            records go ahead of list blocks               ``+shape=even``, the random scene (one instance) and
                                                                                          the tile_sched unit test. That unit test passes on
                                                                                          seeds 1 to 3 with the fault and without the checker
o5   ``qm_ts_fetch.v`` 390                  list lanes chosen from lane 3 down            caught by ``a_fetch_list_lane_order``
o6   ``qm_ts_fetch.v`` 385                  primitive blocks chosen only while no list    caught by ``a_fetch_prim_first``
                                            engine requests
==== ====================================== ============================================= =====================================================

In o1 the render ends a few cycles after it starts, before the first bitmap
read reaches the port, so no read is outstanding at the end and
``a_render_end_reads`` holds. The bitmap reads and the scan then run after the
end, into the next binning phase or past job done, and only
``a_render_reads_in_render`` sees them. With any other single term of
``render_idle`` removed, the render end still follows the last tile's end
through the primitive cache or the return of its context, and both come after
every read of the phase has returned. No planted fault has therefore shown
``a_render_end_reads`` to fire.

In o2 the write check does not fire. The tile-load class buffers at most 64
beats, so at the last load address only the last 16 of the tile's 128-byte
load bursts are outstanding. The stores of the tile write its lines in the
same address order as the load and reach those 16 lines only after at least
448 beats of the lines before them, longer than any read latency of the
testbench, by which time the load has returned.
The fault is caught instead where the slot is written by the load and by
the blend at once.

12 Known Failures and Weaknesses
================================

12.1 Failing tests
------------------

``dv/known_failures.txt`` lists one failing run, sparse, whose
2048x2048 frame misses the tile gap of 16 cycles at every boundary. Its line allows
exit status 1 with the ``TARGET MISSED`` line of the tile gaps alone, so any
other failure of a sparse run fails the tier. With the resolved
store a tile is paced by its store, and the bound is 132 cycles per tile, the
128 beats of the 32-byte store port and the 4-cycle turn of the resolve
engine (qm_resolve Unit Description, section 5.2). The memory model holds
WREADY low in one cycle in five, which stretches the 128 beats to 160 cycles,
so the median gap is 152 with one and with four instances. Quad dispatch
does not wait for a color slot, because qm_order holds the returns of a tile
without a slot instead. With ``+stores=none`` the render fetch needs only 6.7
and 9.2 beats per tile with one and four instances, and the median gap is 26.
That gap is paced by the loop through the four depth contexts, about 155
cycles per four tiles (qm_tile_sched Tile Scheduler, section 9.2). The render
phase takes 1.253 cycles per unit of the model's tile work (section 7.1)
with the store, and without it 5.016 with one instance and 4.22 to 4.30 with
four. These
figures are from seed 1 with ``dv/tb/run_top`` on the simulator sources of
1f6d1d1. On the RTL of 626fe52 the worst gaps were 183 and 181 cycles with
the store and 105 and 103 without it.

The sparse case of the qm_tile_sched unit test (8192x8192, one instance, DRAM
latency of 20 to 250 cycles) prints its gaps without a limit. On seeds 1 to 3
it has 10, 8 and 12 boundaries inside a render phase above 16 cycles, the
worst 79, 166 and 51 cycles, and a 99th percentile of 49, 34 and 35 cycles
(``dv/bin/run_unit tile_sched`` on 626fe52). Each of those tiles waited for
its record, list block and primitive block in turn, and the cause is not
isolated. With four instances every binner keeps one list lane, so a binner
with many sparse tiles gets no added list slots. The boundary across the
binning phase between two renders takes 1,204 to 1,348 cycles, because it
holds binning, the barrier and the bitmap read.

partial on one instance, a run of top-full that is not listed, fails by the
job cycle limit of 5,000,000 that the testbench sets. With
``+max_cycles=10000000`` its job on seed 1 ends after 6,887,876 cycles and
passes with 55 partial renders and every counter check met, in 1,032 and
1,354 CPU s on the simulators of ``make top-build`` of df61aad and 70d05d3.
Seed 2 passes after 6,761,182 cycles on df61aad, also with 55 partial
renders. Binning takes 57,533 of the cycles of seed 1 (CNT_BIN_CYCLES). Each
partial render loads and stores the samples and D24S8 of the tiles that its
epoch touched, about 122,000 cycles, so the job time follows the number of
epochs.

The epochs are set by the list reserve of the scene. Its ring leaves 28
blocks above ``list_wm`` for the 48 tiles of the target. A triangle that
spans the guard band has the whole target as its clamped vertex box, and its
list count of 48 blocks exceeds that room. No triangle is accepted behind it
until qm_list_wr has taken its last beat, and by then its entries in the
tiles not yet listed have taken the ring below ``list_wm``, so the stop
follows and the epoch ends with it (Interface Specification, sections 9.3
and 10.9). The 1,500 triangles are binned in 56 epochs, 26.8 on average.
Every epoch bins at least one triangle, because the counts are zero and every
buffer is full at the release. The input hold is the one that section 10.9
requires, and the run needs a higher cycle limit.

12.2 Weak checks
----------------

The checks below are weaker than the rule they stand for, and the last item
is a failure seen and not isolated.

- Where the Interface Specification is open, the window check takes the
  larger limit. A triangle accepted in the first cycle in which an active
  bundle drops ``active`` is not checked, because section 9.5 ends the rule
  in that cycle without saying whether the cycle itself is covered. A bundle
  that shows ``ended`` without ``active`` is left out of the limit as an
  ended instance, although section 9.1 counts an instance that does not
  show ``active`` as progress 0.
- fetch_order checks the fetch priority of the Tile Scheduler description
  (section 5, Fetch) only where the ports show that the first primitive block
  not yet read can be requested. A block is requested only when the pending
  queue and the cache have room, and the ports bound their fill only through
  the quads dispatched. On the heavy tiles the bound leaves room for 38 or 39
  of the 253 blocks, all at the start of the render. With ``+shape=even`` the
  AR channel paces the fetch, and every block is made due on seeds 1 to 5
  (335 to 353 blocks). The check judges each AR from the first cycle in which
  the arbiter could have chosen it, which holds because the fetch port keeps
  a chosen request until it is taken (Design Description, section 2.2). The
  slack of 40 cycles covers the decode, merge and cache lookup before a
  request, and the oldest due block at a judged AR on the clean RTL was 19
  cycles. Only the primitive blocks are judged against the other sources,
  and the probe follows the merge of one binner only, so every run has one
  instance. The ports do not show when a list engine has room, and the
  order of list blocks ahead of records is checked inside the unit instead,
  by ``qm_tile_sched_fetch_sva`` (section 3.3). That checker also holds the
  primitive blocks ahead of the other reads on every instance of every run
  with assertions on, against the arbiter's own requests rather than the
  order that the ports imply.
- The harness allows a fall of ``stop`` within six cycles of any barrier
  that every active bundle reaches, the end-of-binning barrier included,
  because Interface Specification, section 9.4, drops a stop raised after
  every instance has ended at the final render without giving the cycle. A
  stop dropped at a barrier other than the release therefore passes.
- status_phase tells code 2 from code 3, and code 4 from 1 and 5, only
  through the bundles of the two cycles either side of each read, and bounds
  CNT_BIN_CYCLES and CNT_RENDER_CYCLES by one cycle per change of phase
  group, because it reads STATUS every second cycle.
- counter_timing reads STATUS every second cycle, so it places the fall of
  STATUS.FETCH within two cycles and accepts a rise of ``active`` in either
  of the two cycles after them. A rise in the cycle of the fall passes when
  the fall lies in the later of the two.
- abort_stale prints the AR and AW handshakes that follow the abort on the
  sideband and does not fail on them. abort_writes checks that rule.
- abort_writes reads STATUS every second cycle, as fast as APB allows, so
  the reads leave two cycles open for ABORT_DONE and the rise of ``irq``
  picks one. An ``irq`` late by one cycle can move abort done one cycle
  later, and a response taken in the cycle of ABORT_DONE is then missed.
- store_order takes the late result of a quad from ``zs_bl_late_pass`` and
  not from the model, so a wrong pass mask that clears every sample hides a
  missing slot write unless it changes the image. The held quads are drawn
  by a fixed hash of the seed, and a tile that completes late for any other
  reason is checked alike.
- store_fair allows a lag of four visits where rule 2 of Interface
  Specification, section 4.3, allows one tile, and its wait limit of three
  tiles of bursts follows from that rule without checking it. A copy store
  passed by the stores of a few later tiles can therefore pass store_fair,
  and is left to ``a_copy_window``, ``a_samp_pass`` and ``a_zs_pass`` of
  qm_resolve, which are bound in the same runs.
- The model applies every blend factor and operation code in blend_latency on
  seed 1 in both formats. The other seeds are not checked for it.
- ``stop_joint`` is reached in top-quick by a lockstep scene, so the joint
  stop comes from identical inputs and not from instances that reach the
  watermark by different paths. The sideband protocol model covers the rest.
- The known-value rules of the bound checkers take effect only in a four-state
  simulator, and every top-level run uses Verilator.
- In the out-of-memory job of error_codes the ports do not show which
  instance ran out of blocks when the aborts meet. ERR.OOM alone is required
  only of an instance whose own abort shows before any remote one, and the
  others may show ERR.OOM, ERR.REMOTE or both.
- ``a_render_end_reads`` (section 3.3) has not been shown to fire on a
  planted RTL fault. A render end that does not wait for the tile scan comes
  before the first bitmap read reaches the port, and it is caught by
  ``a_render_reads_in_render``. The other terms of the render end each follow
  the return of every read of the phase (section 11.4, o1).
- The harness check of a write under an outstanding read has been shown to
  fire only on a record written under its own re-miss read (section 11.4,
  o3). A color slot bound before its load has returned (o2) is caught by
  ``a_rs_wr_apart`` and the images, because the stores of a tile trail its
  load by more than the load bursts that can be outstanding.
- stop_bound sees a list block only at its first bin write or when the
  block before it closes, and a primitive block only at its first write. The
  first write that showed a buffer below its watermark came 8 to 24 cycles
  after the stop, so a stop later by less than that passes. Its hold check
  covers the start of each phase alone (section 12.4).
- Before e5b89d6, an abort after a stale render-fetch response was seen to end
  once with a tile store after abort done and once with the triangle input
  not drained. Neither was isolated, and neither has been seen since.

12.3 Rules without a check
--------------------------

The rules of the Interface Specification below have no check.

- A counter wraps from 2^32 - 1 to zero (12.6). No test reaches 2^32 events.
- A counter keeps counting between jobs (12.6). No counted event occurs at
  the ports between jobs. The three-cycle visibility is checked by
  counter_timing for the five counters whose events the ports show
  (CNT_TRIANGLES, CNT_QUADS, CNT_WAIT_SHADER, CNT_READ_BEATS and
  CNT_WRITE_BEATS) and for no other.

12.4 Open points of the specification
-------------------------------------

The Interface Specification leaves the points below open. The tests print what
the RTL does and accept either reading.

- Offsets of ``paddr`` that are not word aligned (12.1). The RTL answers
  0x001, 0x002, 0x003, 0x00A, 0x025 and 0x102 with PSLVERR and zero data.
- A write of DESC_HI while STATUS.BUSY is high. Only the refusal of DESC_LO is
  specified, and the tests write DESC_HI with its current value only.
- The duration of an abort without a job ("a few cycles", 12.4). The RTL shows
  STATUS.BUSY low 6 cycles after the CTRL write.
- The time for which a triangle stays counted after its acceptance (9.3).
  stop_bound therefore counts every triangle accepted in the phase as in
  flight, and its hold check covers only the cycles in which the room above
  both watermarks exceeds their claim, about the first 12 triangles of a
  phase on the small single-tile room and the first 200 on the large one.
- The input rate on multi-tile triangles and the length of a single hold.
  stop_bound holds single-tile triangles to the binner rate target of one
  triangle every two clocks over all its room cycles of a run, and prints
  the multi-tile figures and the longest hold without a bound. The longest
  hold in a room was 101 cycles on seed 1 and 104 on seed 2, after 103
  triangles of the first phase of single, large. It ended as the data of the
  four free-ring reads issued at job start arrived, about 190 cycles after
  their AR.

13 Results
==========

13.1 make top-full
------------------

The latest run of ``make top-full`` was made on seed 1 on the simulator
sources of commit edf05d0, with four runs at a time beside the layout
queue. Its results by class are listed below.

================== ==== ====== ================= ===================================================================
Class              Runs Passed Known or failed   Key figures
================== ==== ====== ================= ===================================================================
frame_end          36   36     0                 resolved store 179 to 204 cycles after the last return, 338 to 348
                                                 with the last two tiles together, 185 to 191 with every store kind
counters           12   12     0
random             122  122    0                 every required cover point reached, four instances on seed 6
                                                 included, 64 reads outstanding in every run
read_depth         3    3      0
partial renders    8    8      0
watertight, window 6    6      0
reset              25   25     0                 reset_sweep at every activity on one, two and four instances
axi_error          6    6      0
abort tests        5    5      0
registers          4    4      0
single runs        4    4      0
abort_stale        13   13     0
abort_writes       36   36     0                 no AW or AR handshake from cycle A on
stale_tag          4    4      0                 every start under the stale tag refused with ERR.TAG
interface rules    18   18     0                 input_rules, state_count, seq_top, error_codes, job_repeat
blend_latency      44   44     0                 5,783,838 counted quads, none above 12 cycles
scenes             19   19     0
store_fair         3    3      0
sparse             2    0      2 known           tile gap missed (section 12.1)
partial_8k         1    1      0                 four instances, 2,812,608 cycles
late_pair          6    6      0
fetch_order        3    3      0
total              380  378       2 known           36,666 CPU s
================== ==== ====== ================= ===================================================================

The RTL commits after edf05d0 change the error capture of ``qm_axi_regs``
(0821383), which the axi_regs unit test and ``make top-quick`` cover, and
the testbench commits after it add the checks and runs of section 13.2,
which have run alone and in ``make top-quick`` but not in this tier.

The targets measured in the same run are listed below.

====================== ================================== ============================================================
Target                 Runs                               Measured
====================== ================================== ============================================================
binner rate            binner_rate                        met
tile gap               tile_gap                           met
tile gap, sparse frame sparse with one and four instances missed (section 12.1)
blend latency          44 blend_latency runs              met by 5,783,838 counted quads, worst 12 cycles
frame end              36 frame_end runs                  met, 179 to 204 cycles on seeds 1 to 10 with one, two and
                                                          four instances, 338 to 348 with the last two tiles together,
                                                          185 to 191 with every store kind
last store (no target) frame_end with ``+stores=all``     1,459 to 1,491 cycles on seed 1 with one, two and four
                                                          instances
====================== ================================== ============================================================

13.2 Runs added since the run
-----------------------------

The runs and checks added to the testbench after edf05d0 have not run in a
whole tier. ``make top-full`` on the simulator sources of 2635225 was stopped
after the first 114 runs of its list, the frame_end runs, the counters runs
and the random matrix of latency, backpressure and reverse order on seeds 1
to 7 and part of seed 8, and all 114 passed, three at a time on a shared
machine. Their latest results, from single runs with ``dv/tb/run_top``
on the simulator of ``make top-build``, are listed below with the sources
each ran on. Those that also run in top-quick are listed in ``dv/top.mk``.
The runs on b333d69 and 98a6213 used a simulator built without the profile step.

================================= ===== ====================== ========================================================
Runs                              Count Sources                Result
================================= ===== ====================== ========================================================
error_codes, job_repeat           9     57beccd                pass, the ERR table of Interface Specification, section
                                                               12.4 exactly, ``+race=1`` on two and four instances
partial_8k, one instance          1     83d7f6d                pass, four partial renders, 115 stored tiles, 18, 25 and
                                                               36 loads in the upper three quarters of the owner order,
                                                               the highest at index 65,530, 9,518,346 cycles, 1,611
                                                               CPU s, at most 3.4 GiB
partial_8k, four instances        1     83d7f6d                pass with the stored-tile checks, 2,812,608 cycles
sparse, with the tile-work        4     1f6d1d1                known failure as listed, figures of section 12.1
comparison
writes under outstanding reads    12    3da6020                pass, neither new check fired (section 3.3)
top-quick with the fetch priority 55    RTL and testbench of   54 pass, sparse with four instances fails as listed,
and read-phase checkers                 183a432 with the       no checker failure
                                        checkers
abort_stale, reset_sweep at       33    RTL and testbench of   32 pass, no checker failure. partial on one instance
fetch, load and abort, partial,         ed4d091 with the       fails, the job not finished within 5,000,000 cycles
partial_marker, untouched_load,         checkers               after 42 partial renders, with a log identical to that
untouched_stored, fetch_order,                                 of the simulator of ed4d091
store_fair, abort_start,
abort_fetch, abort_stop
ring_resize                       4     7e3bf1a                pass on one, two and four instances and the shortened
                                                               run, every job against the model, 268, 288, 889 and
                                                               45 s
reset_mix                         24    cde1638                pass at every point and mix, 73 to 94 s each at the
                                                               barrier and cut points and 10 to 22 s at limit, start
                                                               and later, two runs at a time on a shared machine
abort_restart                     6     7c7c4e2                pass at ``+at`` 0, 1 and 2 on seeds 1 and 2, instance 0
                                                               showing owe 0x2 under tag 6 and the start of instance 1
                                                               refused with ERR.TAG, 11 to 15 CPU s each
start_probe                       26    7c7c4e2                pass, every case and offset of ``PROBE_RUNS``, 245 CPU s
                                                               with abort_restart
reserve_catchup                   3     7e3bf1a                pass, the runs of top-quick (primitive case on one and
                                                               four instances, list case on one)
stop_bound                        8     0a9b7c8                pass, every stop with its buffer below the watermark
                                                               for the triangles accepted, the first write showing
                                                               it 8 to 24 cycles after the stop, no triangle accepted
                                                               between a stop and the freeze and at most 2 after it,
                                                               single-tile room rates 0.826 to 1.000, 50 to 162 s.
                                                               Seed 2 passes on b259380
store_order                       15    af6e2bf                pass, 121 tiles stored after a later tile, at most 5
                                                               ahead of one, each overtaken tile completing 2 or more
                                                               cycles after the tiles passing it, 627,081 quads with
                                                               no sample to write, 582 CPU s
window check                      39    dc80f9e                pass, the 35 top-quick runs with more than one instance,
                                                               window, window_nomarker, start_probe at four_abort
                                                               ``+at=0`` and reset_mix at limit on seed 2 (sparse
                                                               fails only as listed). 31,148 triangles checked, 5,771
                                                               of them in the first cycle that the limit allowed, 189
                                                               under a cut, and 10 after a drop of ``active`` left
                                                               unchecked
abort_writes                      36    b74d557                pass, ``irq`` in the two cycles after the reads of
                                                               STATUS.ABORT_DONE on all 90 aborting instances, no
                                                               response and no AXI valid from abort done on
hiz_less_greater and              9     b74d557                pass, CNT_HIZ_REJECTS of 15 in the six runs of
untouched_stored                                               hiz_less_greater, 25 partial renders in the three of
                                                               untouched_stored
random, four instances,           1     b74d557                pass, three list entries moved past the bytes left in
``+straddle=1``                                                a block
fetch_order                       6     468326f                pass, 38 or 39 of 253 blocks made due on the heavy
                                                               tiles and every block (335, 353 and 340) with
                                                               ``+shape=even``, the oldest due block at a judged AR
                                                               7 cycles on the heavy tiles and 19 on the even ones,
                                                               8 to 12 s each. Seeds 4 and 5 of the even shape pass
                                                               with every block made due
reset_sweep                       42    8949d14                pass at every activity. Every probe and reset pass
                                                               repeats the activities of its first pass up to its
                                                               point. The aborts were drawn at 9% to 93% of the cycles
                                                               to the first interrupt of instance 0, and those of
                                                               abort_end at 87% to 99%, and every reset fell within 16
                                                               cycles of the abort being shown, before abort done. The
                                                               aborts of seeds 8 to 11 ran before abort_end was added,
                                                               and the logs of seed 8 on two instances and seed 11 on
                                                               one are the same on 8949d14. 81 to 481 s each
store_fair, seeds 1 to 3          3     55bc461                pass on a simulator built without the profile step,
                                                               longest copy wait 65, 33 and 65 bursts of other kinds
                                                               (1,783, 763 and 1,512 cycles)
store_fair, FAIR_SLOW             1     55bc461                pass on the same build, 3,571,143 cycles, no checker
                                                               failure, longest sample and D24S8 waits 128 and 129
                                                               bursts of other kinds (32,107 and 32,114 cycles)
abort_restart, start_probe,       65    8949d14                pass, each log byte for byte the same as on 2635225,
error_codes, reset_mix,                                        before the DirectedSteps change, 1,911 CPU s
job_repeat
error_capture                     3     b333d69                pass on one, two and four instances. In all 15 jobs
                                                               ERR.AXI reads clear in the cycle after the error
                                                               response when a read falls there and set from the
                                                               second, and ``irq`` rises in the third. ERR_INFO and
                                                               ERR_ADDR hold the class, the response and the burst
                                                               start in every job, with the failing beat second or
                                                               third in the three read classes, and keep them over the
                                                               ERR.AXI clear, 19 to 45 CPU s
irq_clear                         3     b333d69                pass, IRQ_STATUS.ERROR reads clear one cycle after the
                                                               response and set two cycles after it, stays set under an
                                                               IRQ_CLEAR one cycle after the response and is cleared by
                                                               an IRQ_CLEAR two or three cycles after it, 7 to 29 CPU s
next_frame                        3     b333d69                pass, every instance takes exactly the beats of its
                                                               frame in each of the four jobs and none between them, 12
                                                               to 32 CPU s
counter_timing                    3     b333d69                pass, every read of the five counters fits a visibility
                                                               of three cycles and no other, ``active`` in the cycle
                                                               after the fall of STATUS.FETCH on every instance, 14 to
                                                               40 CPU s
status_phase                      3     b333d69                pass, 5, 2 and 3 partial renders, every code read in
                                                               order, code 5 included, CNT_BIN_CYCLES and
                                                               CNT_RENDER_CYCLES within 2 cycles of the reads, 24 to 46
                                                               CPU s
tiny_target, edge_f16, wide_row,  6     b333d69                pass, 2 to 40 CPU s
tall_column, clear_special,
clear_rgba8_high
tiny_partial                      1     b333d69                pass, two partial renders, a stop raised by all four
                                                               instances in one cycle, 33 CPU s
stop-fall check of the harness    16    98a6213                pass in partial with four instances, partial_ended,
                                                               status_phase with two and four instances, tiny_partial,
                                                               untouched_stored, reserve_catchup with one and four
                                                               instances, stop_bound single-tile small room,
                                                               partial_sync on 160 triangles, ring_resize on 60
                                                               triangles, reset_mix at cut and render, error_codes with
                                                               two instances, abort_stale at fetch on seed 4 and
                                                               job_repeat on seed 2, 2,937 CPU s
reserve_catchup, ring_resize,     70    a60fecf                pass, the runs of ``RESERVE_RUNS``, ``RESIZE_RUNS``,
reset_mix, abort_restart,                                      ``MIX_RUNS``, ``RESTART_RUNS`` and ``STOP_RUNS`` after
stop_bound                                                     the bank handshake, block grant and room count of the
                                                               list writer changed, in ``make top-full``
quiet ports from reset to the     118   d975a45                pass, the 50 reset_sweep runs (``IDLE_RUNS`` included),
first job start, the runs of                                   reset_mid, reset_mix, start_probe, ring_resize,
the tier with a reset or an abort                              abort_restart, job_repeat, abort_start, abort_late and
                                                               abort_stop, no port asserted before a job start,
                                                               6,435 CPU s in ``make top-full``
================================= ===== ====================== ========================================================

13.3 make ci
------------

``.ci/run`` of commit 1c2154d passed every stage on a clean clone with an
empty HOME, pinned to two processors with ``taskset -c 0,1``. Two layout
flows ran beside it at a load average of about 11 on eight processors, so
its 67 minutes 18 seconds (4,027 seconds in ``make ci``, 7,932 CPU seconds)
are no measurement of the time of CI. The last measurement, with nothing
else running, is 51 minutes 6 seconds for ff27ee6, 3,059 seconds of them in
``make ci``, within the 60 minutes that CI allows. ``partial`` with four
instances took 1,250 CPU seconds in 1,615 seconds in this run, against its
limit of 1,800 seconds. The stages are listed below.

============== ============== ====== ================================================================================
Stage          Seconds        Result Figures
============== ============== ====== ================================================================================
lint           0 to 400       pass   both builds
elab           400 to 736     pass
formal         736 to 1,083   pass   three proofs
test           0 to 3,331     pass   18 unit tests and checks at nice 7, 1,409 CPU s
mutants        3,331 to 4,027 pass   31 rows, 26 killed, 3 proved equivalent, 2 waived, 1,195 CPU s without coverage
top-quick      0 to 3,463     pass   55 of 56 runs pass and sparse fails as listed, 5,058 CPU s with the profile
                                     build, 4,181 CPU s in the runs
coverage-check 3,463 to 3,502 pass   lines 1,384 of 1,384 (100%), branches 2,057 of 2,062 (99.8%), toggles 10,287
                                     of 10,644 (96.6%), cover points 25 of 25 over the 55 passing runs
total          4,027          pass   7,932 CPU s for ``make ci``, 4,038 s for ``.ci/run`` with its installs
============== ============== ====== ================================================================================
