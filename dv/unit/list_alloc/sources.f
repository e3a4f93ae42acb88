rtl/list_wr/qm_list_alloc.v
dv/sva/qm_list_wr_alloc_sva.sv
dv/sva/qm_list_wr_alloc_bind.sv
