rtl/tile_sched/qm_ts_phase.v
dv/unit/ts_phase/ts_phase_tb.sv
dv/sva/qm_tile_sched_phase_sva.sv
dv/sva/qm_tile_sched_bind.sv
