rtl/axi_regs/qm_axi_regs_rbuf.v
rtl/axi_regs/qm_axi_regs_rd.v
rtl/axi_regs/qm_axi_regs_wr.v
rtl/axi_regs/qm_axi_regs_cnt.v
rtl/axi_regs/qm_axi_regs_job.v
rtl/axi_regs/qm_axi_regs.v
