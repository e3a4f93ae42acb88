rtl/top/qm_top.v
