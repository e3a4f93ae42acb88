rtl/order/qm_order_pick.v
rtl/order/qm_order_alloc.v
rtl/order/qm_order_chain.v
rtl/order/qm_order_retire.v
rtl/order/qm_order.v
