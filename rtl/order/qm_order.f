rtl/order/qm_order_pick.v
rtl/order/qm_order.v
