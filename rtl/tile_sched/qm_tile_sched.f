rtl/tile_sched/qm_tile_sched.v
rtl/tile_sched/qm_ts_ctx.v
rtl/tile_sched/qm_ts_beat_mask.v
rtl/tile_sched/qm_ts_decode.v
rtl/tile_sched/qm_ts_lists.v
rtl/tile_sched/qm_ts_fetch.v
rtl/tile_sched/qm_ts_merge.v
rtl/tile_sched/qm_ts_order.v
rtl/tile_sched/qm_ts_phase.v
rtl/tile_sched/qm_ts_primcache.v
rtl/tile_sched/qm_ts_ramq.v
