rtl/prim_wr/qm_prim_wr_mw.v
rtl/prim_wr/qm_prim_wr.v
