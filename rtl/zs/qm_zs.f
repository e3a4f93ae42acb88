rtl/zs/qm_zs_sample.v
rtl/zs/qm_zs_bank.v
rtl/zs/qm_zs_early.v
rtl/zs/qm_zs_quad.v
rtl/zs/qm_zs_late.v
rtl/zs/qm_zs_pick.v
rtl/zs/qm_zs_pend_ctx.v
rtl/zs/qm_zs_pend.v
rtl/zs/qm_zs_out.v
rtl/zs/qm_zs_range.v
rtl/zs/qm_zs_hiz.v
rtl/zs/qm_zs.v
