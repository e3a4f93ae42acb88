# =============================================================================
# qm_order.sby : ordering proof of qm_order at 8 tags
# =============================================================================

[tasks]
quick
kind
sprove
tprove
sqprove
prove
bmc
nprove
nbmc
nsmall
progress

[options]
kind: mode prove
kind: depth 2
tprove: mode prove
sqprove: mode prove
sprove: mode prove
quick: mode bmc
quick: depth 12
prove: mode prove
bmc: mode bmc
bmc: depth 30
nprove: mode prove
nbmc: mode bmc
nbmc: depth 30
nsmall: mode bmc
nsmall: depth 30
progress: mode bmc
progress: depth 30

[engines]
kind: smtbmc yices
tprove: abc pdr
sqprove: abc pdr
sprove: abc pdr
quick: smtbmc bitwuzla
prove: abc pdr
bmc: smtbmc bitwuzla
nprove: abc pdr
nbmc: smtbmc bitwuzla
nsmall: smtbmc bitwuzla
progress: smtbmc bitwuzla

[script]
kind: read_slang -DFORMAL -DQM_ORDER_SMALL -DQM_ORDER_LEMMAS -I. qm_ram_1r1w.v qm_order_pick.v qm_order.v qm_order_sva.sv qm_order_formal.sv --top qm_order_formal
tprove: read_slang -DFORMAL -DQM_ORDER_TINY -I. qm_ram_1r1w.v qm_order_pick.v qm_order.v qm_order_sva.sv qm_order_formal.sv --top qm_order_formal
sqprove: read_slang -DFORMAL -DQM_ORDER_SMALL -DQM_ORDER_SHORT_QUEUE -I. qm_ram_1r1w.v qm_order_pick.v qm_order.v qm_order_sva.sv qm_order_formal.sv --top qm_order_formal
sprove: read_slang -DFORMAL -DQM_ORDER_SMALL -I. qm_ram_1r1w.v qm_order_pick.v qm_order.v qm_order_sva.sv qm_order_formal.sv --top qm_order_formal
quick: read_slang -DFORMAL -DQM_ORDER_NARROW -DQM_ORDER_SMALL -I. qm_ram_1r1w.v qm_order_pick.v qm_order.v qm_order_sva.sv qm_order_formal.sv --top qm_order_formal
prove: read_slang -DFORMAL -I. qm_ram_1r1w.v qm_order_pick.v qm_order.v qm_order_sva.sv qm_order_formal.sv --top qm_order_formal
bmc: read_slang -DFORMAL -I. qm_ram_1r1w.v qm_order_pick.v qm_order.v qm_order_sva.sv qm_order_formal.sv --top qm_order_formal
nprove: read_slang -DFORMAL -DQM_ORDER_NARROW -I. qm_ram_1r1w.v qm_order_pick.v qm_order.v qm_order_sva.sv qm_order_formal.sv --top qm_order_formal
nbmc: read_slang -DFORMAL -DQM_ORDER_NARROW -I. qm_ram_1r1w.v qm_order_pick.v qm_order.v qm_order_sva.sv qm_order_formal.sv --top qm_order_formal
nsmall: read_slang -DFORMAL -DQM_ORDER_NARROW -DQM_ORDER_SMALL -I. qm_ram_1r1w.v qm_order_pick.v qm_order.v qm_order_sva.sv qm_order_formal.sv --top qm_order_formal
progress: read_slang -DFORMAL -DQM_ORDER_NARROW -DQM_ORDER_PROGRESS -I. qm_ram_1r1w.v qm_order_pick.v qm_order.v qm_order_sva.sv qm_order_formal.sv --top qm_order_formal
prep -top qm_order_formal

[files]
rtl/include/qm_defs.vh
rtl/common/qm_ram_1r1w.v
rtl/order/qm_order_pick.v
rtl/order/qm_order.v
dv/sva/qm_order_sva.sv
dv/formal/order/qm_order_formal.sv
