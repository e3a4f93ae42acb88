rtl/common/qm_fifo_clr.v
rtl/common/qm_skid.v
rtl/common/qm_ram_1r1w.v
rtl/list_wr/qm_list_enc.v
rtl/list_wr/qm_list_alloc.v
rtl/list_wr/qm_list_bmp.v
rtl/list_wr/qm_list_victim.v
rtl/list_wr/qm_list_line.v
rtl/list_wr/qm_list_bank_look.v
rtl/list_wr/qm_list_bank_place.v
rtl/list_wr/qm_list_bank.v
rtl/list_wr/qm_list_wb.v
rtl/list_wr/qm_list_wr.v
dv/sva/qm_hs_sva.sv
dv/sva/qm_fifo_clr_sva.sv
dv/sva/qm_common_bind.sv
dv/sva/qm_list_wr_sva.sv
dv/sva/qm_list_wr_alloc_sva.sv
dv/sva/qm_list_wr_bank_sva.sv
dv/sva/qm_list_wr_alloc_bind.sv
dv/sva/qm_list_wr_bind.sv
dv/sva/qm_list_wb_sva.sv
dv/sva/qm_list_wr_port_bind.sv
