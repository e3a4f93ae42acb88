rtl/order/qm_order.v
