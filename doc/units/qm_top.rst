==========================================
qm_top Instance Top Level
==========================================

1 Design
========

qm_top is one Quamash-TBR instance. It holds the twelve units of the design
description, a reset synchronizer and the sources of the event counters
(section 5), which are the only logic of its own. Every
net between two units carries the name given in the Design Description, section
2, so a signal can be followed from its source port to its destination port
by name alone. qm_axi_regs drives the AXI4 master and the APB slave,
qm_prim_in takes the triangle stream, qm_order owns both quad streams and
qm_tile_sched drives and reads the sideband.

The instances are listed below.

================= ================== ===============================================
Instance          Module             Ports at the top level
================= ================== ===============================================
``u_rst_sync``    ``qm_rst_sync``    ``rst_n``
``u_axi_regs``    ``qm_axi_regs``    ``m_axi_*``, APB, ``irq``, ``strap_inst``
``u_prim_in``     ``qm_prim_in``     ``s_tri_*``
``u_prim_wr``     ``qm_prim_wr``     none
``u_setup``       ``qm_setup``       none
``u_bin_walk``    ``qm_bin_walk``    none
``u_list_wr``     ``qm_list_wr``     none
``u_tile_sched``  ``qm_tile_sched``  ``sb_out``, ``sb_in``
``u_raster``      ``qm_raster``      none
``u_zs``          ``qm_zs``          none
``u_order``       ``qm_order``       ``m_quad_*``, ``s_ret_*``
``u_blend``       ``qm_blend``       none
``u_resolve``     ``qm_resolve``     none
================= ================== ===============================================

2 Ports
=======

The ports are those of the Interface Specification, section 1, and are listed
below. Every port except ``rst_n`` is synchronous to ``clk``.

================== ===== ======= ================================================
Port               Dir   Width   Description
================== ===== ======= ================================================
``clk``            in    1       clock, 533 MHz
``rst_n``          in    1       asynchronous reset, active low
``strap_inst``     in    2       instance number, static
``s_tri_tvalid``   in    1       triangle stream valid
``s_tri_tready``   out   1       triangle stream ready
``s_tri_tdata``    in    256     triangle or marker beat
``s_tri_tuser``    in    1       1 for a marker beat
``s_tri_tlast``    in    1       last beat of the instance's frame
``m_quad_tvalid``  out   1       quad dispatch valid
``m_quad_tready``  in    1       quad dispatch ready
``m_quad_tdata``   out   96      quad dispatch beat
``s_ret_tvalid``   in    1       quad return valid
``s_ret_tready``   out   1       quad return ready
``s_ret_tdata``    in    384     quad return beat
``m_axi_ar*``      out   --      read address: ``arid`` 4, ``araddr`` 40, ``arlen`` 8,
                                 ``arsize`` 3, ``arburst`` 2, ``arvalid``
``m_axi_arready``  in    1       read address ready
``m_axi_r*``       in    --      read data: ``rid`` 4, ``rdata`` 256, ``rresp`` 2,
                                 ``rlast``, ``rvalid``
``m_axi_rready``   out   1       read data ready
``m_axi_aw*``      out   --      write address, same fields as the read address
``m_axi_awready``  in    1       write address ready
``m_axi_w*``       out   --      write data: ``wdata`` 256, ``wstrb`` 32, ``wlast``,
                                 ``wvalid``
``m_axi_wready``   in    1       write data ready
``m_axi_b*``       in    --      write response: ``bid`` 4, ``bresp`` 2, ``bvalid``
``m_axi_bready``   out   1       write response ready
``psel``           in    1       APB select
``penable``        in    1       APB enable
``pwrite``         in    1       APB write
``paddr``          in    12      APB byte address
``pwdata``         in    32      APB write data
``prdata``         out   32      APB read data
``pready``         out   1       APB ready
``pslverr``        out   1       APB error
``irq``            out   1       interrupt, level
``sb_out``         out   79      this instance's sideband bundle
``sb_in``          in    316     every instance's bundle, instance 0 lowest
================== ===== ======= ================================================

3 Connections
=============

Streams and lifecycle signals run point to point between the units named in
the Design Description, section 2. Four groups of nets fan out to several
units. The retire stream ``or_rt`` goes to qm_zs and qm_blend, and each of
them sees the other's ready so that both take a beat in the same cycle. The
late result ``zs_bl_late_*`` of qm_zs goes to qm_blend and qm_order. The
state broadcast ``ax_st_*`` goes to qm_prim_in, qm_raster, qm_zs and
qm_blend. ``ax_abort`` goes to every unit except qm_axi_regs, which drives
it.

The configuration signals reach the units listed below.

============================ ====================================================
Signal                       Units
============================ ====================================================
``ax_cfg_width``             qm_prim_in, qm_tile_sched, qm_raster, qm_resolve
``ax_cfg_height``            qm_prim_in, qm_tile_sched, qm_raster, qm_resolve
``ax_cfg_format``            qm_blend, qm_resolve
``ax_cfg_flags``             qm_tile_sched, qm_resolve
``ax_cfg_insts``             qm_tile_sched, qm_list_wr
``ax_cfg_inst``              qm_prim_wr, qm_tile_sched, qm_list_wr
``ax_cfg_clear_color``       qm_blend
``ax_cfg_clear_depth``       qm_zs, qm_resolve
``ax_cfg_clear_stencil``     qm_zs, qm_resolve
``ax_cfg_window``            qm_tile_sched
``ax_cfg_color_addr``        qm_resolve
``ax_cfg_color_pitch``       qm_resolve
``ax_cfg_samp_addr``         qm_resolve
``ax_cfg_zs_addr``           qm_resolve
``ax_cfg_ring_addr``         qm_list_wr
``ax_cfg_ring_size``         qm_list_wr
``ax_cfg_list_wm``           qm_list_wr
``ax_cfg_prim_base``         qm_prim_wr, qm_tile_sched
``ax_cfg_prim_blocks``       qm_prim_wr
``ax_cfg_prim_wm``           qm_prim_wr
``ax_cfg_rec_base``          qm_tile_sched, qm_list_wr
``ax_cfg_bmp_base``          qm_tile_sched, qm_list_wr
``ax_cfg_st_count``          qm_prim_in
``ax_job_start``             qm_prim_in, qm_prim_wr, qm_tile_sched, qm_list_wr
============================ ====================================================

Each memory port of a unit connects to the port of the same name on
qm_axi_regs, which maps it to its traffic class. The ports are listed below.

=========== ================ ===== ===========
Port        Unit             ID    Direction
=========== ================ ===== ===========
``lw_mc``   qm_list_wr       0     read
``ts_mf``   qm_tile_sched    1     read
``rs_ml``   qm_resolve       2     read
``lw_mr``   qm_list_wr       3     read
``pw_mw``   qm_prim_wr       4     write
``lw_mw``   qm_list_wr       4     write
``rs_ms``   qm_resolve       5     write
=========== ================ ===== ===========

4 Reset
=======

``rst_n`` enters a two-stage ``qm_rst_sync``, and its output ``core_rst_n``
resets every unit. Assertion is asynchronous. Release reaches the units on
the second clock edge after ``rst_n`` rises, so the first edge at which any
unit leaves its reset state is the third. Every ready and valid at the ports
is low while the unit flops hold their reset values. The ports therefore stay
quiet for two full cycles after ``rst_n`` rises, as the Interface
Specification, section 11.2, requires. An APB access may start in the first
cycle after that period, because ``pready`` is high by its access phase.

The port values over that period are those of the Interface Specification,
section 11.2, and the checker of section 6 asserts them.

In simulation the synchronizer is cleared only by a falling edge of
``rst_n``. A Verilator model that starts with ``rst_n`` already low holds
random values in the synchronizer, and so in every unit, until the first
clock edge, which can trip the unit checkers. A testbench must therefore
evaluate the model once with ``rst_n`` high and then drive it low.

5 Event Sources and Combined Outputs
====================================

The event inputs of qm_axi_regs are formed in qm_top from the unit ports
below. The late-kill source delays the retire of a late quad by
``QM_LATE_LAT`` cycles in a shift register, so that it meets the pass mask
of the late test for that quad.

====================== =========================================== ==========================
Event or net           Formed from                                 Reader
====================== =========================================== ==========================
``setup_walk_idle``    ``su_idle`` and ``bw_idle``                 qm_axi_regs idle
``ev_tri``             triangle stream handshake, not TUSER        CNT_TRIANGLES
``ev_tile_ref``        tile mask of each binned triangle           CNT_TILE_REFS
``ev_tile``            tile command handshake                      CNT_TILES
``ev_tile_clear``      tile command without both loads             CNT_TILES_CLEARED
``ev_tile_load``       tile command with a load                    CNT_TILES_LOADED
``ev_tile_store``      tile command with a store                   CNT_TILES_STORED
``ev_quad``            quad stream handshake                       CNT_QUADS
``ev_wait_shader``     quad stream valid without ready             CNT_WAIT_SHADER
``ev_late_kill``       late quad with a pixel left, pass mask zero CNT_LATE_KILLS
``ra_hiz_rejected``    qm_raster                                   CNT_HIZ_REJECTS
``or_ax_slot_wait``    qm_order                                    CNT_WAIT_SLOT
====================== =========================================== ==========================

6 Verification
==============

The checker ``dv/sva/qm_top_sva.sv`` is bound to qm_top by
``dv/sva/qm_top_bind.sv`` and watches only the ports. It instantiates
``qm_hs_sva`` on the triangle, dispatch and return streams and on the five
AXI channels, so valid is held until the handshake, the payload stays stable
while it waits, and neither is unknown. The reset assertions start at the
first clock edge seen with ``rst_n`` low. The assertions of its own are listed
below.

============================ ==============================================================
Assertion                    Rule
============================ ==============================================================
``a_reset_ready_low``        in reset and two cycles after, ``s_tri_tready``,
                             ``s_ret_tready``, ``m_axi_rready`` and ``m_axi_bready`` are low
``a_reset_valid_low``        in reset and two cycles after, ``m_quad_tvalid`` and every
                             AXI valid driven by the block are low
``a_reset_apb_low``          in reset and two cycles after, ``pready`` and ``irq`` are low
``a_reset_sideband_zero``    in reset and two cycles after, ``sb_out`` is zero
``a_quad_mask_nonzero``      a dispatched quad has a nonzero sample mask
``a_rready_with_rvalid``     after the reset period, ``m_axi_rready`` is high whenever
                             ``m_axi_rvalid`` is
``a_bready_with_bvalid``     after the reset period, ``m_axi_bready`` is high whenever
                             ``m_axi_bvalid`` is
``a_ar_shape``               read bursts are INCR of one to four aligned 32-byte beats
                             inside one 128-byte block
``a_aw_shape``               write bursts follow the same rule
``a_ar_read_class``          read IDs are 0 to 3
``a_aw_write_class``         write IDs are 4 or 5
``a_abort_no_address``       no AR or AW handshake from the first cycle in which ``sb_out``
                             shows ``abort`` to the write of DESC_LO that starts the next job
``a_render_end_reads``       no read of ID 1 or 2 outstanding at the port in the cycle in
                             which the phase counter of ``sb_out`` steps from odd to even
                             with ``active`` high before and after, the end of a render
``a_render_reads_in_render`` an address of ID 1 or 2 is first presented only in a cycle in
                             which ``sb_out`` shows ``active`` and an odd phase
============================ ==============================================================

Top-level behaviour is tested by the testbench of the design, which builds
qm_top with these checkers.

7 Observation Points
====================

The nets below are not ports. The top-level testbench reads them in the
Verilator model, which exposes them through ``dv/tb/qm_top_probe.vlt``.

======================== ====== ========== ==========================================
Net                      Width  Instance   Description
======================== ====== ========== ==========================================
``bl_obs_write_valid``   1      u_blend    pulse when the color-slot write of a
                                           retired quad is issued (qm_blend Unit
                                           Description, section 4)
``bl_obs_write_tag``     8      u_blend    tag of that quad
======================== ====== ========== ==========================================
