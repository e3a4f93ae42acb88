rtl/common/qm_ram_1r1w.v
rtl/blend/qm_blend_f16.v
rtl/blend/qm_blend_u8.v
rtl/blend/qm_blend_slot.v
rtl/blend/qm_blend.v
dv/sva/qm_hs_sva.sv
dv/sva/qm_blend_sva.sv
dv/sva/qm_blend_bind.sv
dv/sva/qm_blend_port_bind.sv
