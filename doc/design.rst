==========================================
Quamash-TBR Design Description
==========================================

1 Overview
==========

Quamash-TBR bins triangles into 32x32-pixel tiles and renders each tile in
on-chip memory. One instance serves one shader cluster. Four instances of the
same build share the render target, the parameter buffers and each other's
tile lists through DRAM, and exchange barriers, stop requests and aborts over
a registered sideband. Everything runs on one clock (``clk``, 533 MHz) with
one asynchronous active-low reset (``rst_n``).

An instance works a frame in two phases. In the binning phase triangles are
culled, written to the parameter buffer and appended to per-tile lists. In
the render phase the instance renders the tiles it owns, reading the lists of
all binners merged by global sequence number. A partial render inserts a
render phase in the middle of binning when the parameter buffer runs low.
The units of one instance and the paths between them are shown below.

.. code-block:: text

   tri AXIS -> qm_prim_in -> qm_prim_wr -> qm_setup -> qm_bin_walk -> qm_list_wr
                                              ^   |
   DRAM lists, prims -> qm_tile_sched --------+   +--> qm_raster -> qm_zs -> qm_order -> quad AXIS
                          |  ^ sideband                  ^ HiZ      | late   ^   |
                          |  v                           +----------+  test  |   v retire
                          |                                          ret AXIS  qm_blend -> qm_resolve -> DRAM
   APB, irq <-> qm_axi_regs <-> AXI4 master (all DRAM traffic of every unit)

2 Conventions inside the block
==============================

2.1 Names and files
-------------------

Every module and file carries the prefix ``qm_``. A signal that crosses
between units is named ``<source>_<destination>_<field>`` with the unit
abbreviations of the table below. Pipeline registers carry a stage suffix
(``_s1``, ``_s2``), and other flops end in ``_q``. Widths, fields and
encodings shared by two or more units live in ``rtl/include/qm_defs.vh``,
which is included inside each module body. A unit's own constants live in
``rtl/<unit>/qm_<unit>_defs.vh``. A module header lists only the port names.
The port declarations follow the includes in the body, so every port width is
a constant of these files or a parameter of the module.

The unit abbreviations are listed below.

=============== ======== =========================================
Unit            Prefix   Role
=============== ======== =========================================
qm_prim_in      ``pi``   triangle input, culling, progress
qm_prim_wr      ``pw``   primitive blocks
qm_setup        ``su``   edge functions, depth plane
qm_bin_walk     ``bw``   tile walk
qm_list_wr      ``lw``   tile lists, block allocation
qm_tile_sched   ``ts``   tile order, list fetch, phases, sideband
qm_raster       ``ra``   HiZ and fine raster
qm_zs           ``zs``   depth and stencil
qm_order        ``or``   dispatch and ordered retire
qm_blend        ``bl``   color slots and blending
qm_resolve      ``rs``   clears, loads, resolve, stores
qm_axi_regs     ``ax``   AXI master, APB registers, job control
=============== ======== =========================================

2.2 Streams
-----------

Every stream between units is a valid/ready pair with a flat data vector.
Data is held stable while valid is high and ready is low, and valid never
waits for ready. Field positions are the ``*_LSB`` localparams of
``qm_defs.vh``. Tokens (tile start, tile end, frame end, cut end) travel in
band in the same stream, marked by the kind field, so no unit needs a side
channel to find where a tile or a phase ends.

The streams between units are listed below.

============ ================ =============== ===========================================
Stream       Source           Destination     Format
============ ================ =============== ===========================================
``pi_pw``    qm_prim_in       qm_prim_wr      primitive record ``QM_PR_*`` (no reference)
``pw_su``    qm_prim_wr       qm_setup        primitive record with reference
``ts_su``    qm_tile_sched    qm_setup        primitive record with context and tile
``bw_lw``    qm_bin_walk      qm_list_wr      tile group ``QM_BW_*``
``su_ra``    qm_setup         qm_raster       planes at the tile origin ``QM_SU_*``
``ra_zs``    qm_raster        qm_zs           stamp ``QM_ST_*``
``zs_or``    qm_zs            qm_order        quad ``QM_ZQ_*``, tag returned as ``or_zs_tag``
``or_rt``    qm_order         qm_zs, qm_blend retired quad ``QM_RT_*``
``ts_rs``    qm_tile_sched    qm_resolve      tile command ``QM_TC_*``
============ ================ =============== ===========================================

``or_zs_tag`` is valid in the cycle of a ``zs_or`` handshake and names the
tag that qm_order assigns to that quad, so qm_zs can keep the sample depths
of a late quad by tag. ``or_rt`` is accepted only when both qm_zs and
qm_blend are ready. For every retired quad qm_zs returns ``zs_bl_late_valid``
and a 16-bit pass mask ``zs_bl_late_pass`` exactly ``QM_LATE_LAT`` cycles
after the retire handshake (all ones for a quad that was tested early), so
the blend's write stage can be aligned to it. qm_order reads the same result
to release the successor of a quad that fails the late test (qm_order
Dispatch and Ordered Retire, section 3.4), and qm_blend asks qm_order for a
retire cycle without queued work on ``bl_or_replay`` when it has a parked
quad to replay.

2.3 Memory ports
----------------

Each unit that reaches DRAM has one port per traffic class, named
``<unit>_m<c>_`` with ``c`` one of ``c`` (control read), ``f`` (render
fetch), ``l`` (tile load), ``r`` (bin read), ``w`` (bin write) and ``s``
(tile store). A read port has the channels ``ar`` (``valid``, ``ready``,
``addr[39:0]``, ``len[1:0]``) and ``r`` (``valid``, ``ready``,
``data[255:0]``, ``last``, ``resp[1:0]``). A write port has ``aw``
(``valid``, ``ready``, ``addr``, ``len``), ``w`` (``valid``, ``ready``,
``data``, ``strb[31:0]``, ``last``) and ``b`` (``valid``, ``resp``, always
accepted). ``len`` is the number of 32-byte beats less one, so a request
covers at most 128 bytes and never crosses a 128-byte boundary. Read data
returns in request order for each port. W beats follow the order of the AW
requests of the same port. A read of a port returns data only for requests it
made, and its ``r_ready`` may be low, because qm_axi_regs buffers every burst
it issues.

2.4 Job configuration and state broadcast
-----------------------------------------

qm_axi_regs holds the job descriptor in registers and drives it to every unit
as ``ax_cfg_*`` signals, stable from ``ax_job_start`` until the job ends.
Per-instance fields are flat vectors of four entries, instance 0 lowest. The
state table is broadcast once per job as ``ax_st_valid``, ``ax_st_index[7:0]``
and ``ax_st_data[255:0]`` (the entry of ``QM_STE_*``), before
``ax_job_start``. Each unit keeps the fields it needs in its own table.
``ax_abort`` is high from the start of an abort until every unit reports
``<unit>_idle``.

The configuration signals are listed below.

======================== ====== ==========================================
Signal                   Width  Meaning
======================== ====== ==========================================
``ax_cfg_width``         14     render target width in pixels, 1 to 8192
``ax_cfg_height``        14     render target height in pixels
``ax_cfg_format``        1      ``QM_FMT_RGBA8`` or ``QM_FMT_RGBA16F``
``ax_cfg_flags``         8      load and store operations (Interface Specification, section 6)
``ax_cfg_insts``         3      active instances: 1, 2 or 4
``ax_cfg_inst``          2      this instance's number (strap)
``ax_cfg_clear_color``   64     clear value as a color slot word
``ax_cfg_clear_depth``   24     clear depth
``ax_cfg_clear_stencil`` 8      clear stencil
``ax_cfg_window``        32     run-ahead window W
``ax_cfg_color_addr``    40     resolved color surface
``ax_cfg_color_pitch``   32     resolved color row pitch in bytes
``ax_cfg_samp_addr``     40     color sample surface
``ax_cfg_zs_addr``       40     D24S8 surface
``ax_cfg_ring_addr``     4x40   free ring base per instance
``ax_cfg_ring_size``     4x32   free ring entries per instance
``ax_cfg_list_wm``       4x32   list block watermark per instance
``ax_cfg_prim_base``     4x40   primitive region base per instance
``ax_cfg_prim_blocks``   4x32   primitive region size in blocks
``ax_cfg_prim_wm``       4x32   primitive block watermark per instance
``ax_cfg_rec_base``      4x40   tile record array per instance
``ax_cfg_bmp_base``      4x40   touched bitmap area per instance
``ax_cfg_st_count``      9      state entries of the job, 1 to 256
======================== ====== ==========================================

2.5 Phase control
-----------------

qm_tile_sched runs the phase controller and the sideband. It drives
``ts_su_render`` (qm_setup routes its input and output by phase) and the
binning controls of the table below.

============================ ============== ==============================================
Signal                       Direction      Meaning
============================ ============== ==============================================
``ts_pi_limit[31:0]``        ts to pi       accept a triangle only below this sequence number
``ts_pi_freeze``             ts to pi       a stop request is present, so no new triangle is accepted
``ts_pi_cut_valid``          ts to pi       the cut is known
``ts_pi_cut[31:0]``          ts to pi       bin triangles below the cut, then send ``CUT_END``
``ts_pi_resume``             ts to pi       pulse when binning resumes after a partial render
``pi_ts_cutp[31:0]``         pi to ts       one above the last accepted triangle
``pi_ts_winp[31:0]``         pi to ts       lowest sequence number still to bin
``pi_ts_frozen``             pi to ts       no triangle in progress and none accepted
``pi_ts_ended``              pi to ts       frame TLAST accepted
``lw_ts_stop_req``           lw to ts       list blocks below the watermark
``pw_ts_stop_req``           pw to ts       primitive blocks below the watermark
``lw_pi_room[35:0]``         lw to pi       signed, free list blocks over ``list_wm`` less the entries in the banks
``pw_pi_room[35:0]``         pw to pi       signed, three times the primitive blocks left over ``prim_wm``
``lw_pi_done``               lw to pi       pulse when the last beat of a triangle is taken
``pw_pi_place``              pw to pi       pulse when a triangle is given its slot
``lw_ts_oom``, ``pw_ts_oom`` to ts          out of blocks
``lw_ts_flushed``            lw to ts       pulse when ``CUT_END`` or ``FRAME_END`` is reached and every binning write has its B response
``ts_bin_release``           ts to lw, pw   pulse that releases the epoch's blocks and clears the touched bitmap
============================ ============== ==============================================

2.6 Tile lifecycle signals
--------------------------

qm_tile_sched sends one tile command per tile to qm_resolve in tile order.
qm_resolve prepares the depth context, reports ``rs_ts_ctx_ready`` with the
context, and binds color slots in tile order, reporting each binding to
qm_order as ``rs_or_bind_valid``, ``rs_or_bind_ctx`` and
``rs_or_bind_cslot``. qm_order retires quads of a context only while it holds
a color slot. After the tile end of a context has retired, qm_blend reports
``bl_rs_done_valid`` with the context and slot. qm_resolve stores the tile,
frees the color slot, and reports ``rs_ts_ctx_free`` when the depth context
has been read. qm_resolve initializes HiZ through ``rs_ra_hiz_*`` and the
D24S8 slot through the ``rs_zs_*`` command port (``QM_ZSOP_*``, one stamp of
2048 bits per beat).

2.7 Port names
--------------

A stream ``x_y`` between units has the ports ``x_y_valid``, ``x_y_ready`` and
``x_y_data``. The external AXI4 master uses the standard channel names with
the prefix ``m_axi_`` (``m_axi_arvalid``, ``m_axi_araddr``, ``m_axi_arlen``,
``m_axi_arsize``, ``m_axi_arburst``, ``m_axi_arid``, ``m_axi_rdata``,
``m_axi_rresp``, ``m_axi_rlast``, ``m_axi_rid``, ``m_axi_awvalid`` and so on,
``m_axi_wstrb``, ``m_axi_bresp``, ``m_axi_bid``). The APB slave uses
``psel``, ``penable``, ``pwrite``, ``paddr[11:0]``, ``pwdata[31:0]``,
``prdata[31:0]``, ``pready`` and ``pslverr``. Each unit reports ``<unit>_idle``
to qm_axi_regs, high when it holds no work and no outstanding transaction.

2.8 Binning phase sequence
--------------------------

The phase controller in qm_tile_sched follows the steps below in every
instance. All instances see the same registered sideband in the same cycle,
so they take every decision of the sequence in the same cycle.

1. Binning. qm_prim_in accepts a triangle only when its sequence number is
   below ``ts_pi_limit``, the smallest ``winp`` of the active instances that
   have not ended, plus W (saturating). ``winp`` is the largest of one above
   the last accepted triangle, the last marker, and the sequence number of
   the triangle waiting at the input, so a stream whose next triangle lies far
   ahead never holds back the others.
2. Stop. When any active instance shows ``stop``, each instance drives
   ``ts_pi_freeze``. qm_prim_in completes the triangle in progress and
   reports ``pi_ts_frozen``, and the instance shows ``frozen``. An instance
   already waiting at its end-of-binning barrier shows ``frozen`` at once.
3. Cut. When every active instance shows ``frozen``, each computes the cut S
   as the largest ``cutp`` of all active instances, ended ones included, and
   drives ``ts_pi_cut``. qm_prim_in bins its triangles below S and sends
   ``CUT_END`` at the first triangle or marker at or above S, which stays at
   the input, or ``FRAME_END`` at its TLAST.
4. End of binning. qm_list_wr flushes on ``CUT_END`` or ``FRAME_END`` and
   reports ``lw_ts_flushed`` after every B response. The instance then
   increments its phase counter. The barrier is passed when every active
   instance shows the same phase. It is a partial one when any ``stop`` is
   present in the cycle it passes and at least one active instance has not
   ended. When every instance has ended the render is the final one and the
   stop requests are dropped.
5. Render. The instance renders its tiles. After every tile store has its B
   response it increments its phase counter, and the end-of-render barrier is
   passed when all phases agree again.
6. Release. After a partial render qm_list_wr and qm_prim_wr release the
   epoch's blocks and clear the touched bitmap and tail cache
   (``ts_bin_release``), the stop request is dropped, and binning resumes
   (``ts_pi_resume``). An instance whose input has ended sends ``FRAME_END``
   again on resume, so it writes an empty bitmap and returns to its
   end-of-binning barrier. After the final render the job is done.
