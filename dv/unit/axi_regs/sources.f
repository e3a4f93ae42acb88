rtl/common/qm_ram_1r1w.v
rtl/axi_regs/qm_axi_regs_fifo.v
rtl/axi_regs/qm_axi_regs_rbuf.v
rtl/axi_regs/qm_axi_regs_rd.v
rtl/axi_regs/qm_axi_regs_wr.v
rtl/axi_regs/qm_axi_regs.v
dv/sva/qm_hs_sva.sv
dv/sva/qm_axi_regs_sva.sv
dv/sva/qm_axi_regs_bind.sv
