rtl/common/qm_ram_1r1w.v
rtl/order/qm_order_pick.v
rtl/order/qm_order_alloc.v
rtl/order/qm_order_chain.v
rtl/order/qm_order_retire.v
rtl/order/qm_order.v
dv/sva/qm_hs_sva.sv
dv/sva/qm_fifo_count_sva.sv
dv/sva/qm_order_sva.sv
dv/sva/qm_order_bind.sv
dv/sva/qm_order_port_bind.sv
