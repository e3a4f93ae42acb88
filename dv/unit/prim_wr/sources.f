rtl/prim_wr/qm_prim_wr_mw.v
rtl/prim_wr/qm_prim_wr.v
dv/sva/qm_hs_sva.sv
dv/sva/qm_prim_wr_sva.sv
dv/sva/qm_prim_wr_bind.sv
