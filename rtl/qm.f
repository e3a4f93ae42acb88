rtl/common/qm_rst_sync.v
rtl/common/qm_skid.v
rtl/common/qm_fifo.v
rtl/common/qm_ram_1r1w.v
rtl/common/qm_ram_sp.v
