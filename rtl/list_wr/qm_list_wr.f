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
