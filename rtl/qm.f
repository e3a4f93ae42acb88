rtl/common/qm_rst_sync.v
rtl/common/qm_skid.v
rtl/common/qm_fifo_clr.v
rtl/common/qm_ram_1r1w.v
rtl/common/qm_csa_sum9.v
-f rtl/prim_in/qm_prim_in.f
-f rtl/prim_wr/qm_prim_wr.f
-f rtl/tile_sched/qm_tile_sched.f
-f rtl/raster/qm_raster.f
-f rtl/zs/qm_zs.f
-f rtl/setup/qm_setup.f
-f rtl/bin_walk/qm_bin_walk.f
-f rtl/list_wr/qm_list_wr.f
-f rtl/blend/qm_blend.f
-f rtl/resolve/qm_resolve.f
-f rtl/order/qm_order.f
-f rtl/axi_regs/qm_axi_regs.f
-f rtl/top/qm_top.f
