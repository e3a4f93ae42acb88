rtl/blend/qm_blend_f16.v
rtl/blend/qm_blend_u8.v
rtl/blend/qm_blend_slot.v
rtl/blend/qm_blend.v
