rtl/prim_in/qm_prim_in_cull.v
rtl/prim_in/qm_prim_in.v
