rtl/common/qm_skid.v
rtl/common/qm_ram_1r1w.v
rtl/common/qm_fifo_clr.v
rtl/tile_sched/qm_ts_ramq.v
rtl/tile_sched/qm_ts_phase.v
rtl/tile_sched/qm_ts_order.v
rtl/tile_sched/qm_ts_fetch.v
rtl/tile_sched/qm_ts_beat_mask.v
rtl/tile_sched/qm_ts_decode.v
rtl/tile_sched/qm_ts_lists.v
rtl/tile_sched/qm_ts_merge.v
rtl/tile_sched/qm_ts_primcache.v
rtl/tile_sched/qm_ts_ctx.v
rtl/tile_sched/qm_tile_sched.v
dv/sva/qm_hs_sva.sv
dv/sva/qm_fifo_clr_sva.sv
dv/sva/qm_fifo_push_sva.sv
dv/sva/qm_tile_sched_sva.sv
dv/sva/qm_tile_sched_phase_sva.sv
dv/sva/qm_tile_sched_fetch_sva.sv
dv/sva/qm_tile_sched_queue_sva.sv
dv/sva/qm_tile_sched_bind.sv
dv/sva/qm_tile_sched_port_bind.sv
dv/sva/qm_common_bind.sv
