`verilator_config
// =============================================================================
// qm_top_probe.vlt : retire stream and slot nets for the testbench
// =============================================================================
public_flat_rd -module "qm_top" -var "or_rt_*"
public_flat_rd -module "qm_top" -var "*_rt_ready"
public_flat_rd -module "qm_top" -var "rs_or_bind_*"
public_flat_rd -module "qm_top" -var "bl_obs_*"
public_flat_rd -module "qm_top" -var "or_ax_slot_wait"
public_flat_rd -module "qm_top" -var "zs_bl_late_*"
public_flat_rd -module "qm_blend" -var "park_push"
public_flat_rd -module "qm_blend" -var "withdraw"
public_flat_rd -module "qm_blend" -var "replay_go"
