// =============================================================================
// ts_phase_tb.sv : four phase controllers joined by their sideband
// =============================================================================

module ts_phase_tb (
    input  logic            clk,
    input  logic            rst_n,
    input  logic [     2:0] ax_cfg_insts,
    input  logic [    31:0] ax_cfg_window,
    input  logic [     3:0] ax_job_start,
    input  logic [     3:0] ax_abort,
    input  logic [4*32-1:0] pi_ts_cutp,
    input  logic [4*32-1:0] pi_ts_winp,
    input  logic [     3:0] pi_ts_frozen,
    input  logic [     3:0] pi_ts_ended,
    input  logic [     3:0] lw_ts_stop_req,
    input  logic [     3:0] pw_ts_stop_req,
    input  logic [     3:0] lw_ts_oom,
    input  logic [     3:0] pw_ts_oom,
    input  logic [     3:0] lw_ts_flushed,
    input  logic [     3:0] render_done,
    input  logic [     3:0] sb_force,
    input  logic [4*79-1:0] sb_forced,
    output logic [4*32-1:0] ts_pi_limit,
    output logic [     3:0] ts_pi_freeze,
    output logic [     3:0] ts_pi_cut_valid,
    output logic [4*32-1:0] ts_pi_cut,
    output logic [     3:0] ts_pi_resume,
    output logic [     3:0] ts_bin_release,
    output logic [     3:0] ts_su_render,
    output logic [     3:0] ts_ax_oom,
    output logic [     3:0] ts_ax_abort,
    output logic [     3:0] ts_ax_done,
    output logic [ 4*3-1:0] ts_ax_phase,
    output logic [     3:0] render_start,
    output logic [     3:0] render_partial,
    output logic [4*79-1:0] sideband
);

  // A forced bundle stands in for its instance on every sb_in
  logic [4*79-1:0] sb_bus;

  for (genvar i = 0; i < 4; i++) begin : gen_bus
    assign sb_bus[i*79+:79] = sb_force[i] ? sb_forced[i*79+:79] : sideband[i*79+:79];
  end

  for (genvar i = 0; i < 4; i++) begin : gen_inst
    qm_ts_phase u_phase (
        .clk            (clk),
        .rst_n          (rst_n),
        .ax_cfg_insts   (ax_cfg_insts),
        .ax_cfg_window  (ax_cfg_window),
        .ax_job_start   (ax_job_start[i]),
        .ax_abort       (ax_abort[i]),
        .ax_abort_shown (ax_abort[i]),
        .ax_owe         (4'd0),
        .ax_tag         (4'd0),
        .sb_out         (sideband[i*79+:79]),
        .sb_in          (sb_bus),
        .ts_pi_limit    (ts_pi_limit[i*32+:32]),
        .ts_pi_freeze   (ts_pi_freeze[i]),
        .ts_pi_cut_valid(ts_pi_cut_valid[i]),
        .ts_pi_cut      (ts_pi_cut[i*32+:32]),
        .ts_pi_resume   (ts_pi_resume[i]),
        .pi_ts_cutp     (pi_ts_cutp[i*32+:32]),
        .pi_ts_winp     (pi_ts_winp[i*32+:32]),
        .pi_ts_frozen   (pi_ts_frozen[i]),
        .pi_ts_ended    (pi_ts_ended[i]),
        .lw_ts_stop_req (lw_ts_stop_req[i]),
        .pw_ts_stop_req (pw_ts_stop_req[i]),
        .lw_ts_oom      (lw_ts_oom[i]),
        .pw_ts_oom      (pw_ts_oom[i]),
        .lw_ts_flushed  (lw_ts_flushed[i]),
        .ts_bin_release (ts_bin_release[i]),
        .ts_su_render   (ts_su_render[i]),
        .ts_ax_oom      (ts_ax_oom[i]),
        .ts_ax_abort    (ts_ax_abort[i]),
        .ts_ax_done     (ts_ax_done[i]),
        .ts_ax_phase    (ts_ax_phase[i*3+:3]),
        .render_start   (render_start[i]),
        .render_partial (render_partial[i]),
        .render_done    (render_done[i])
    );
  end

endmodule
