# =============================================================================
# qm_order.sby : retire order and tag life of qm_order at small sizes
# =============================================================================

[tasks]
quick
kind
kind8
bmc
nbmc
nsmall

[options]
quick: mode bmc
quick: depth 12
kind: mode prove
kind: depth 2
kind8: mode prove
kind8: depth 2
bmc: mode bmc
bmc: depth 30
nbmc: mode bmc
nbmc: depth 30
nsmall: mode bmc
nsmall: depth 30

[engines]
quick: smtbmc bitwuzla
kind: smtbmc bitwuzla
kind8: smtbmc bitwuzla
bmc: smtbmc bitwuzla
nbmc: smtbmc bitwuzla
nsmall: smtbmc bitwuzla

[script]
quick: read_slang -DFORMAL -DQM_ORDER_NARROW -DQM_ORDER_SMALL -I. qm_ram_1r1w.v qm_order_pick.v qm_order_alloc.v qm_order_chain.v qm_order_retire.v qm_order.v qm_order_sva.sv qm_order_formal.sv --top qm_order_formal
kind: read_slang -DFORMAL -DQM_ORDER_SMALL -DQM_ORDER_LEMMAS -I. qm_ram_1r1w.v qm_order_pick.v qm_order_alloc.v qm_order_chain.v qm_order_retire.v qm_order.v qm_order_sva.sv qm_order_formal.sv --top qm_order_formal
kind8: read_slang -DFORMAL -DQM_ORDER_LEMMAS -I. qm_ram_1r1w.v qm_order_pick.v qm_order_alloc.v qm_order_chain.v qm_order_retire.v qm_order.v qm_order_sva.sv qm_order_formal.sv --top qm_order_formal
bmc: read_slang -DFORMAL -I. qm_ram_1r1w.v qm_order_pick.v qm_order_alloc.v qm_order_chain.v qm_order_retire.v qm_order.v qm_order_sva.sv qm_order_formal.sv --top qm_order_formal
nbmc: read_slang -DFORMAL -DQM_ORDER_NARROW -I. qm_ram_1r1w.v qm_order_pick.v qm_order_alloc.v qm_order_chain.v qm_order_retire.v qm_order.v qm_order_sva.sv qm_order_formal.sv --top qm_order_formal
nsmall: read_slang -DFORMAL -DQM_ORDER_NARROW -DQM_ORDER_SMALL -I. qm_ram_1r1w.v qm_order_pick.v qm_order_alloc.v qm_order_chain.v qm_order_retire.v qm_order.v qm_order_sva.sv qm_order_formal.sv --top qm_order_formal
prep -top qm_order_formal

[files]
rtl/include/qm_defs.vh
rtl/common/qm_ram_1r1w.v
rtl/order/qm_order_pick.v
rtl/order/qm_order_alloc.v
rtl/order/qm_order_chain.v
rtl/order/qm_order_retire.v
rtl/order/qm_order.v
dv/sva/qm_order_sva.sv
dv/formal/order/qm_order_formal.sv
