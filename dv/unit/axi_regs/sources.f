rtl/common/qm_ram_1r1w.v
rtl/common/qm_fifo_clr.v
rtl/axi_regs/qm_axi_regs_rbuf.v
rtl/axi_regs/qm_axi_regs_rd.v
rtl/axi_regs/qm_axi_regs_wr.v
rtl/axi_regs/qm_axi_regs_cnt.v
rtl/axi_regs/qm_axi_regs_job.v
rtl/axi_regs/qm_axi_regs.v
dv/sva/qm_hs_sva.sv
dv/sva/qm_fifo_clr_sva.sv
dv/sva/qm_fifo_count_sva.sv
dv/sva/qm_axi_regs_wr_sva.sv
dv/sva/qm_axi_regs_sva.sv
dv/sva/qm_axi_regs_bind.sv
dv/sva/qm_axi_regs_port_bind.sv
dv/sva/qm_common_bind.sv
