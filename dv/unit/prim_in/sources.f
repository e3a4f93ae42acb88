rtl/common/qm_ram_1r1w.v
rtl/prim_in/qm_prim_in_cull.v
rtl/prim_in/qm_prim_in.v
dv/sva/qm_hs_sva.sv
dv/sva/qm_prim_in_sva.sv
dv/sva/qm_prim_in_bind.sv
dv/sva/qm_prim_in_port_bind.sv
