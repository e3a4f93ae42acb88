rtl/common/qm_ram_1r1w.v
rtl/common/qm_fifo_clr.v
rtl/common/qm_skid.v
rtl/blend/qm_blend_f16.v
rtl/blend/qm_blend_u8.v
rtl/blend/qm_blend_slot.v
rtl/blend/qm_blend.v
rtl/resolve/qm_resolve_filter_row.v
rtl/resolve/qm_resolve_filter.v
rtl/resolve/qm_resolve_prep.v
rtl/resolve/qm_resolve_copy.v
rtl/resolve/qm_resolve_store.v
rtl/resolve/qm_resolve.v
dv/unit/resolve/qm_resolve_tb.sv
dv/sva/qm_hs_sva.sv
dv/sva/qm_fifo_clr_sva.sv
dv/sva/qm_common_bind.sv
dv/sva/qm_blend_sva.sv
dv/sva/qm_blend_bind.sv
dv/sva/qm_blend_port_bind.sv
dv/sva/qm_resolve_sva.sv
dv/sva/qm_resolve_bind.sv
dv/sva/qm_resolve_port_bind.sv
