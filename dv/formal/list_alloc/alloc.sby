# Run from the repository root:
#   sby -f dv/formal/list_alloc/alloc.sby -d build/formal_list/alloc
# Exclusive ownership and conservation of free-ring list blocks, proved
# unbounded by PDR: ring of 8 entries, 8-entry prefetch buffer, chunks of
# 8 entries, two requesting banks.
[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -formal -sv qm_list_alloc.v
read_verilog -formal -sv alloc_fv.sv
prep -top alloc_fv

[files]
rtl/list_wr/qm_list_alloc.v
dv/formal/list_alloc/alloc_fv.sv
rtl/include/qm_defs.vh
