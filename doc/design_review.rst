==================================
Quamash-TBR Design Review Record
==================================

1 Findings
==========

Each finding below is a fault of the architecture as first specified, shown
by a concrete case. Most cases were worked through the architecture in two
design reviews held before design work. The others come from the sideband
protocol models (``make model``), from reading and from the top-level tests,
as the sentence above the second table says. The fix of every finding is
part of the specification. Each row gives the failing case, its
severity, the fix, and the test or run that covers it. A cover that does not
exist yet is marked "not yet written". Tests named "top-level" run against
``qm_top`` in ``dv/tb/qm_top_tb.cpp``. Every covering run of ``make
top-full`` named below is in the latest run of that tier, on the sources of
edf05d0 (Verification Plan, section 13.1), and passed there unless that
section lists it otherwise. The one-instance ``partial_8k`` of finding 14
and the per-frame comparison of finding 10 were added after that run and
ran alone, and so were the runs of findings 26 and 27 and the top-quick
runs among them (Verification Plan, section 13.2).

The findings of the first review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - Instance 0 waits at its final end-of-binning barrier when instance 1
       raises a stop. The phase counters match after the others flush, so
       instance 0 renders as if the frame had ended while the others wait
       forever for a barrier it never reaches.
     - serious
     - The end-of-binning barrier is partial when a stop request is present in
       the registered sideband in the cycle it passes. An instance waiting at
       its final barrier joins the partial render frozen and returns to that
       barrier after the release.
     - ``make model`` (scenario 1), ``dv/unit/ts_phase`` (a stop after
       the short instance waits at its final barrier), top-level
       ``partial`` with four instances in ``make top-quick`` and
       ``partial_ended`` in ``make top-full``. The last instance of
       ``partial`` ends halfway through its stream, so later stops are
       raised while it waits at its final barrier, and ``make
       coverage-check`` requires such a stop. ``partial_ended`` does not
       fail when no stop follows the end of instance 3. On seed 1 both
       passed with five partial renders, and stops were raised while an
       instance had ended 8 times in ``partial`` and 17 times in
       ``partial_ended`` (``dv/tb/run_top`` on the simulator of ``make
       top-build``, sources of 5be727d, before the bin walk change). These
       counts have not been taken again since.
   * - 2
     - Independent streams drift apart. A lagging instance must catch up to a
       cut far ahead, exhausts the watermark reserve and aborts the job.
     - serious
     - Sequence markers and a published progress per instance. A triangle is
       accepted only below the smallest published progress plus the window W,
       so the catch-up is at most W.
     - ``make model`` (scenarios 2 and 3), top-level ``window`` and
       ``window_nomarker`` (one stream held back while the other meets the
       window), ``partial_marker`` (one stream jumps ahead by markers while
       watermarks force partial renders, images checked against the model)
       and the ``skewed_streams`` scene, all in ``make top-full``. The
       harness checks the window limit outside partial renders
       (Verification Plan, section 3.2). The scene runs with the cuts the
       hardware takes and does not require a partial render. It took one
       on seed 1, with an instance ahead of the cut by a marker (run as in
       row 1).
   * - 3
     - After an abort with quads at the shader, the next job reuses a tag and
       blends a stale return. Triangles of the aborted frame are binned into
       the next job.
     - serious
     - The abort drains AXI, accepts and drops every quad still at the shader,
       drops the input up to the frame's TLAST, and then sets abort done. A job
       start before abort done is refused.
     - ``dv/unit/order`` (abort with a full scoreboard), ``dv/unit/axi_regs``
       (start refused), top-level ``axi_error`` in every traffic class (same
       job again in the first cycle after the interrupt) and ``abort_full``
       (256 quads out, restart in the first cycle after the interrupt).
       ``axi_error`` runs with two instances in classes 0, 1, 2, 4 and 5 in
       ``make top-quick`` and with four instances in all six classes in
       ``make top-full``, so the record re-miss class (3) runs with four
       instances only.
       Top-level ``abort_stale`` covers the outstanding-read part of an
       abort (reads of 200 to 400 cycles outstanding), not quads at the
       shader. Top-level ``abort_writes`` covers the outstanding-write part,
       with tile stores, primitive blocks or other binning writes outstanding
       at B delays of 200 to 400 cycles. It requires that no AW or AR
       handshake takes place from the first cycle in which the instance shows
       ``abort``, and that no AXI valid follows abort done. It fails on the
       RTL of 2dfac8a, where an instance still takes the AW handshakes of
       bursts it had queued after that cycle. All 36 ``abort_writes`` runs
       of ``make top-full`` pass on the RTL of 21a77af (Verification Plan,
       section 13.1).
   * - 4
     - A HiZ block rejects a visible primitive because an earlier primitive's
       write has not reached the depth buffer yet (ALWAYS then LESS, LESS then
       GREATER), or skips a stencil depth-fail operation.
     - serious
     - qm_raster widens a block's range when it emits the block. qm_zs narrows
       only while the block has no emitted-but-unwritten stamp and no pending
       late write. A block is rejected only when the rejected samples have no
       side effect.
     - ``dv/unit/raster`` (the three sequences, with the narrowing reports
       of qm_zs played by the testbench), ``dv/unit/zs`` (narrowing reports
       checked against the block's depths), the ``depth_order`` and
       ``hiz_less_greater`` scenes in ``make top-full`` and the random
       states of every random run. In ``depth_order`` the LESS primitive of
       the LESS then GREATER pair fails against the clear depth and writes
       nothing. In ``hiz_less_greater`` a LESS primitive writes 0.3 over a
       clear of 0.5 and a GREATER primitive follows at once on the same HiZ
       blocks, at 0.4 or at 0.2, over the same pixels or over a whole block
       of which the LESS primitive covers a part, with early and with late
       tests. The model's final depth holds 0.4 on the samples that the LESS
       primitive wrote under a GREATER at 0.4 and 0.5 on the rest, and 0.3
       under a GREATER at 0.2. The scene passed on seeds 1 to 3, with the
       scene runs' shader latency of 20 to 2,000 cycles and with 20 to 40
       (``+shader_max=40``), images and D24S8 matching the model
       (``dv/tb/run_top`` on the simulator of ``make top-build``, sources of
       5be727d, scene of 599cd01), and again in ``make top-full`` on the RTL
       of ce56e31. The runs do not show whether HiZ rejected
       a block, because scene runs do not read CNT_HIZ_REJECTS.
   * - 5
     - A tile stored in a partial render and untouched afterwards is cleared
       in the final render, and a second partial render overwrites its stored
       samples.
     - serious
     - In the final render an untouched tile with its stored bit set is
       loaded, resolved and stored. A partial render skips untouched tiles.
     - ``dv/unit/tile_sched`` (stored bits over two partial renders,
       untouched tiles skipped in a partial render and loaded in the final
       one), the ``untouched_load`` and ``untouched_stored`` scenes in
       ``make top-full``. The descriptor of ``untouched_load`` asks for
       color and D24S8 loads, so its untouched tiles are loaded whether
       their stored bit is set or not (one partial render on seed 1, run as
       in row 1). ``untouched_stored`` has no descriptor load and runs with
       small rings. Tile (0, 0) gets its only triangle before the first
       cut, and four other tiles get one triangle each in every one of
       twelve rounds, so that further stops follow. On seeds 1 to 3 it took
       three partial renders, loaded 10 tiles and stored the samples of 18,
       and the resolved color, color samples and D24S8 of every tile
       matched the model (run as in row 4). Every set of three cuts that gives these
       counts in the model leaves tile (0, 0) out of the second and third
       partial render and loads it in the final one. The scene does not
       require a partial render count, so a change of binning latency that
       takes fewer cuts would still pass.
   * - 6
     - Two tiles finish together at frame end and a one-quad-per-clock resolve
       issues the last store about 543 cycles after the last return.
     - serious
     - RGBA8 packs the same sample of two quads per word, so resolve reads two
       quads per clock and a tile resolves in 128 cycles.
     - ``dv/unit/resolve`` (two tiles back to back within 290 cycles),
       top-level ``frame_end`` with ``+shape=last2``, whose last two tiles
       of every owner finish together, in ``make top-quick`` and ``make
       top-full``.
   * - 7
     - With two depth contexts a tile renders faster than the previous one
       drains, and dispatch waits up to about 2,300 cycles at a tile boundary.
     - serious
     - Four depth contexts for raster, early test and dispatch. The two color
       slots are bound in tile order and returns of a tile without a slot wait
       in the payload RAM, counted.
     - ``dv/unit/order`` (late slot binding), top-level ``tile_gap`` and
       ``slot_wait`` (a third tile's returns wait for a color slot under long
       shader latency, images checked against the model).
   * - 8
     - RGBA16F blending at one pixel per clock queues returns past the latency
       target.
     - serious
     - Both formats blend one quad per clock. RGBA16F has 64 fp32 lanes and
       source-only factors are computed before the destination read.
     - ``dv/unit/blend`` (latency with back-to-back returns), top-level
       ``blend_latency`` in both formats (every counted quad written
       within 12 cycles on seeds 1 to 5, one and four instances, on the RTL
       of 33dc7f2). On the RTL of ce56e31 the two runs of seed 5 with four
       instances and a short shader latency missed by up to 73 cycles. After
       qm_blend parks a tile end behind its interlock buffer, the 44 runs of
       the ``blend_latency`` matrix pass on the RTL of f93517f with every
       counted quad written 12 cycles after its return (qm_order Dispatch
       and Ordered Retire, section 7.4). ``make synth UNIT=qm_blend`` meets
       533 MHz at WC (+228.6 ps, Quamash-TBR Implementation, section 3).
   * - 9
     - The early test occupies the only port of the depth buffer, so a late
       test waits as long as raster streams stamps.
     - serious
     - Each D24S8 slot has four banks by stamp parity, each 1R1W, and the late
       test wins a bank conflict.
     - ``dv/unit/zs`` (early and late traffic on one bank, every late
       result exactly ``QM_LATE_LAT`` cycles after its retire, and the count of
       input stalls beside a retire printed but not required), top-level
       ``blend_latency``, whose discarding states send their quads late,
       and the ``discard_zout`` scene in ``make top-full``.
   * - 10
     - The render fetch chain takes three DRAM latencies, but one tile of
       lookahead hides only one, so raster idles about 364 cycles per tile.
     - serious
     - Staged lookahead: records four tiles ahead, list blocks three,
       primitive blocks two.
     - ``dv/unit/tile_sched`` (dense lists, the starved cycles between
       tiles printed without a limit, and a sparse frame), top-level
       ``tile_gap`` and ``sparse`` (a known failure, Verification Plan,
       section 12.1), which also prints the render-phase cycles of each
       instance against the model's tile work (qm_tile_sched Unit
       Description, section 9.2).
   * - 11
     - Scattered single-tile triangles evict the tail cache on nearly every
       triangle, and the binner rate falls far below the target.
     - serious
     - The target is measured on a mesh-ordered stream with the scattered rate
       reported beside it. Misses are non-blocking.
     - ``dv/unit/list_wr`` (mesh-ordered and scattered single-tile
       streams with 20% write backpressure, rates printed), top-level
       ``binner_rate`` on the mesh-ordered stream with 20% write
       backpressure in ``make top-quick`` (0.952 triangles per clock on
       seed 1 since the bin walk change of a84b073).
   * - 12
     - A single-port touched bitmap needs a read and a write per new tile, so
       a 2x2 group of new tiles takes two to four clocks.
     - serious
     - The bitmap is 1R1W, banked by tile parity, with forwarding on the same
       word.
     - ``dv/unit/list_wr`` (full-target triangles of 16x8 tiles, eight of
       them in a row, and of 256x256 tiles, walk rate printed without a
       limit). The ``guard_band`` scene in ``make top-quick`` lists a whole
       target at the top level.
   * - 13
     - A discarding quad at RGBA16F runs retire, a serial late test and blend
       in 13 cycles.
     - minor
     - The late test runs beside the blend's destination read and gates the
       writes.
     - ``dv/unit/zs`` (late latency), ``dv/unit/blend``, and top-level
       ``blend_latency`` at RGBA16F with discarding states among the draws
       (``make top-quick``), and its ``+late=1`` runs in ``make top-full``,
       whose discarding states also test depth.
   * - 14
     - The stored-tile bits of one instance at 8192x8192 need 8 KB, more than
       was planned for them and the fetch buffers together.
     - minor
     - The stored bits have a 65,536-bit RAM of their own.
     - ``dv/unit/tile_sched`` (one instance on 8192x8192, two partial
       renders, then the final render of all 65,536 tiles), and top-level
       ``partial_8k`` in ``make top-full``, run with four instances of
       16,384 tiles each and with one instance of all 65,536 tiles
       (``insts=1``). Both runs fail when a tile is loaded without an
       earlier store or a stored tile is not loaded after its last store.
       The one-instance run also fails unless a tile with drawn samples is
       stored in a partial render and loaded in a later epoch at owner order
       indices 16,384 to 32,767, 32,768 to 49,151 and 49,152 to 65,535. On
       seed 1 it passed with four partial renders and 115 stored tiles,
       which took 18, 25 and 36 loads in those ranges (5, 7 and 8 tiles with
       drawn samples), the highest at index 65,530, and the images matched
       the model. It took 9,518,346 cycles, 1,611 CPU s and at most 3.4 GiB
       of memory. The four-instance run passed in 2,812,608 cycles with four
       partial renders, and no instance loaded a tile above index 16,383
       (both ``dv/tb/run_top`` with the runs of ``make top-full``, sources
       of 83d7f6d).

The findings of the second review and of the protocol models, one found
after them by reading (22), two found by the top-level tests (24 and 25),
and two found at the ports of ``qm_top`` and by reading (26 and 27), are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 15
     - An instance that has ended its frame has binned a triangle above the
       cut, because the cut was taken only over instances still binning. The
       partial render draws it before earlier triangles of another instance.
     - serious
     - Each instance publishes one above its last accepted triangle, ended or
       not, and the cut is the largest of these over every active instance.
     - ``make model`` (scenario 1).
   * - 16
     - An instance that ended before a partial render keeps its lists and
       touched bitmap after the release, so the final render draws its
       triangles a second time.
     - serious
     - The release clears every instance's touched bitmap and tail cache. An
       ended instance sends its frame end again on resume and writes an empty
       bitmap before it returns to its final barrier.
     - ``make model`` (drawn-twice check), ``dv/unit/list_wr`` (empty
       bitmap after the release), top-level ``partial_ended`` and
       ``partial_additive`` (additive blending shows a double draw).
   * - 17
     - A stream whose next triangle lies more than W ahead waits for the
       window, the other stream waits for it, and the job hangs.
     - serious
     - The window check uses a separate progress value that includes the
       sequence number of a triangle waiting at the input.
     - ``make model`` (scenario 2), top-level ``window`` and
       ``window_nomarker``.
   * - 18
     - A marker far ahead moves the cut beyond W, so a correctly sized
       parameter buffer runs out during the catch-up.
     - serious
     - The cut is taken only from accepted triangles. Markers move only the
       window progress.
     - ``make model`` (scenario 3), top-level ``partial_marker`` (a partial
       render while one stream has jumped ahead by a marker) in ``make
       top-full``, and ``partial`` with four instances in ``make
       top-quick``, which takes cuts while an instance's ``winp`` lies above
       the cut.
   * - 19
     - A job that loads the target clears every tile that no binner touched.
     - serious
     - An untouched tile is loaded when its stored bit is set or the
       descriptor asks for a load.
     - ``dv/unit/tile_sched`` (descriptor load flag), ``untouched_load``
       scene.
   * - 20
     - Four tiles can remain to be stored when the last quad returns, which
       breaks the 400-cycle frame-end limit.
     - serious
     - In the last tile of a phase qm_order holds back the most recent quad
       until that tile owns a color slot, so at most two tiles remain.
     - ``dv/unit/order`` (frame-end hold), top-level ``frame_end``.
   * - 21
     - The last instance to bin raises a stop in the cycle it accepts its
       TLAST. The barrier then passes with a stop present although every
       instance has ended, so no cut was ever taken.
     - minor
     - The end-of-binning barrier is partial only when a stop is present and
       at least one active instance has not ended.
     - ``make model`` (found by it, scenario 1).
   * - 22
     - Software starts the instances of a job one after the other. Instance 0
       aborts on a DECERR of its descriptor read and has ended before DESC_LO
       of instance 3 is written. Instance 3 never sees the abort, starts, and
       waits at its first barrier for instance 0 forever.
     - serious
     - Each instance notes the active instances it has not seen take part in
       its job and shows them as owe bits once its job has aborted. A start
       that sees an owe bit for itself aborts, and counts the owing instances
       as taken part, so the chain of owe bits ends with the last instance
       started. The instance count is written with DESC_LO, because an
       instance whose first descriptor beat fails cannot otherwise tell which
       instances it owes. A job on fewer instances that failed so would leave
       owe bits for instances outside it, and the job model then finds either
       a hang or aborts that never end. An abort without a started job is not
       shown on the sideband, because the model showed that software which
       aborts an instance before starting it would otherwise hang the job.
     - ``make model`` (``dv/murphi/qm_start_abort.m``, found the idle abort
       case), ``dv/unit/axi_regs``, top-level ``abort_late``.
   * - 23
     - Instance 0 of a job on two instances aborts, and the driver stops
       there, so instance 1 is never started and instance 0 keeps its owe bit
       for it. The next job on the same two instances starts instance 1
       first. It takes the stale owe bit for a late start of the old job,
       aborts, and counts instance 0 as having taken part, while its abort
       clears instance 0's note of it. Instance 0 is then started, sees
       neither an abort nor an owe bit, and waits at its first barrier for
       instance 1 forever. No value on the sideband tells this case from a
       late start of the old job followed by the next job, so software must
       name the job.
     - serious
     - DESC_LO carries a 4-bit job tag, which every instance shows in its
       bundle. An owe bit counts, for a start and as taking part, only under
       the tag of the instance's own job, and an instance that sees another
       instance show ``active`` or ``abort`` under a different tag clears its
       owe bits. A start under a tag for which any instance shows an owe
       bit is refused with ERR.TAG before any sideband traffic, on every
       instance of the job, so an unchanged tag ends in refused starts and
       no instance waits.
     - ``make model`` (found by it, with a driver that gives up after an
       abort), ``dv/unit/axi_regs``, top-level ``abort_stop`` (top-full).
       Top-level ``stale_tag`` starts a job under the tag of an aborted job
       that still owes instances, and requires every such start to be
       refused with ERR.TAG and no change on the sideband. It then requires
       the job to complete under a new tag, and a job whose every instance
       was started and aborted to leave no owe bit. It failed on the RTL of
       2dfac8a, where no such start is refused, and then on the window
       fault of row 25. It passes on seeds 1 to 4 since commit 2534843, and
       again on the RTL of 21a77af (Verification Plan, section 13.1).
   * - 24
     - Every B response takes 360 cycles, and tiles carry resolved, sample
       and D24S8 stores. qm_resolve serves the store kinds by a fixed
       priority, so the D24S8 store of one tile waits about 18,500 cycles
       behind the resolved and sample stores of later tiles.
     - serious
     - The resolve engine takes a tile only when every sample or D24S8 store
       still owed belongs to the tile before it, and samples and D24S8 take
       turns behind the resolved rows, so every store of tile n is issued
       before any store of tile n + 2.
     - ``dv/unit/resolve`` (B delay of 360 cycles, order of every burst),
       top-level ``store_fair`` on seeds 1 to 3 (top-full), which failed on
       seeds 1 and 3 before the change and pass on the RTL of 21a77af
       (Verification Plan, section 13.1).
   * - 25
     - A job follows a completed job. In the first cycle in which an
       instance shows ``active``, its bundle still holds the ``winp`` of the
       last job, so the other instances take triangles above the window
       limit for one cycle.
     - minor
     - qm_ts_phase clears the progress and cut fields of its bundle in the
       edge that raises ``active``.
     - Top-level ``stale_tag`` (found by it), ``window``.
   * - 26
     - One instance with W = 4, ``prim_blocks`` 6 and ``prim_wm`` 3, the
       least reserve of Interface Specification, section 10.9, and 40
       triangles of three vertices each. The stop rises when four blocks are
       open, but nine triangles accepted at the input have no slot yet and
       the catch-up of the cut needs a seventh block, so the job aborts with
       ERR.OOM. The list reserve rests on the same argument.
     - serious
     - qm_prim_in counts, for every accepted triangle, a third of a block
       until it has a slot and the tiles of its clamped vertex box until
       qm_list_wr takes its last beat, and outside a cut accepts a triangle
       only while these counts fit the blocks left above the watermarks
       (Interface Specification, section 9.3). The reserve then covers the
       catch-up as written.
     - ``dv/unit/prim_in``, ``dv/unit/prim_wr``, ``dv/unit/list_wr``,
       top-level ``reserve_catchup`` (the case above fails on the RTL of
       b3adf5e and passes since ccccb06), with its list, four-instance and
       random variants in top-full.
   * - 27
     - Two instances, two partial renders. Instance 0 waits at its
       end-of-render barrier with phase 0 while instance 1 renders with
       phase 3. The reset of instance 1 falls just before an edge, and
       instance 0 captures its bundle with the phase cleared and ``active``
       still set, so instance 0 passes the barrier that instance 1 never
       reached. A lower ``cutp`` in the same mixed sample gives a wrong cut.
     - serious
     - The receivers register the control fields of the bundles and pass a
       barrier or take a cut only when the condition holds in two
       consecutive samples, with the kind and the cut value from the older
       one. The window limit is the smaller of two consecutive limits, and
       qm_axi_regs reads a remote tag and its flags from two samples
       (Interface Specification, sections 9.2 to 9.5 and 11.2).
     - ``dv/unit/ts_phase``, ``dv/unit/axi_regs`` (mixed samples, which fail
       on the RTL of b3adf5e), ``make model`` (two views per pass and cut),
       top-level ``reset_mix`` with ``+sb_mix`` at a barrier and at a cut.
