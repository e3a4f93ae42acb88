// =============================================================================
// qm_resolve_tb.sv : resolve with its blend slots for the unit test
// =============================================================================

module qm_resolve_tb (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          ax_abort,
    input  logic [  13:0] ax_cfg_width,
    input  logic [  13:0] ax_cfg_height,
    input  logic          ax_cfg_format,
    input  logic [   7:0] ax_cfg_flags,
    input  logic [  63:0] ax_cfg_clear_color,
    input  logic [  23:0] ax_cfg_clear_depth,
    input  logic [   7:0] ax_cfg_clear_stencil,
    input  logic [  39:0] ax_cfg_color_addr,
    input  logic [  31:0] ax_cfg_color_pitch,
    input  logic [  39:0] ax_cfg_samp_addr,
    input  logic [  39:0] ax_cfg_zs_addr,
    input  logic          ax_st_valid,
    input  logic [   7:0] ax_st_index,
    input  logic [ 255:0] ax_st_data,
    input  logic          or_rt_valid,
    input  logic [ 411:0] or_rt_data,
    input  logic          zs_rt_ready,
    output logic          bl_rt_ready,
    input  logic          zs_bl_late_valid,
    input  logic [  15:0] zs_bl_late_pass,
    output logic          bl_ax_discard_err,
    output logic          bl_idle,
    output logic          bl_rs_done_valid,
    input  logic          ts_rs_valid,
    output logic          ts_rs_ready,
    input  logic [  25:0] ts_rs_data,
    output logic          rs_ts_ctx_ready,
    output logic [   1:0] rs_ts_ctx_ready_ctx,
    output logic          rs_ts_ctx_free,
    output logic [   1:0] rs_ts_ctx_free_ctx,
    output logic          rs_ts_stores_idle,
    output logic          rs_or_bind_valid,
    output logic [   1:0] rs_or_bind_ctx,
    output logic          rs_or_bind_cslot,
    output logic          rs_ra_hiz_valid,
    output logic [   1:0] rs_ra_hiz_ctx,
    output logic [  23:0] rs_ra_hiz_min,
    output logic [  23:0] rs_ra_hiz_max,
    output logic          rs_zs_cmd_valid,
    input  logic          rs_zs_cmd_ready,
    output logic [   1:0] rs_zs_cmd_op,
    output logic [   1:0] rs_zs_cmd_ctx,
    output logic [   5:0] rs_zs_cmd_stamp,
    output logic [2047:0] rs_zs_cmd_wdata,
    input  logic          zs_rs_rdata_valid,
    output logic          zs_rs_rdata_ready,
    input  logic [2047:0] zs_rs_rdata_data,
    output logic          rs_ml_ar_valid,
    input  logic          rs_ml_ar_ready,
    output logic [  39:0] rs_ml_ar_addr,
    output logic [   1:0] rs_ml_ar_len,
    input  logic          rs_ml_r_valid,
    output logic          rs_ml_r_ready,
    input  logic [ 255:0] rs_ml_r_data,
    input  logic          rs_ml_r_last,
    input  logic [   1:0] rs_ml_r_resp,
    output logic          rs_ms_aw_valid,
    input  logic          rs_ms_aw_ready,
    output logic [  39:0] rs_ms_aw_addr,
    output logic [   1:0] rs_ms_aw_len,
    output logic          rs_ms_w_valid,
    input  logic          rs_ms_w_ready,
    output logic [ 255:0] rs_ms_w_data,
    output logic [  31:0] rs_ms_w_strb,
    output logic          rs_ms_w_last,
    input  logic          rs_ms_b_valid,
    input  logic [   1:0] rs_ms_b_resp,
    output logic          rs_idle
);

  logic [   1:0] bl_rs_done_ctx;
  logic          bl_rs_done_cslot;
  logic          rs_bl_init_valid;
  logic          rs_bl_init_cslot;
  logic          rs_bl_init_clear;
  logic          rs_bl_rd_valid;
  logic          rs_bl_rd_cslot;
  logic [   7:0] rs_bl_rd_addr;
  logic [1023:0] bl_rs_rd_data;
  logic          rs_bl_wr_valid;
  logic          rs_bl_wr_cslot;
  logic [   7:0] rs_bl_wr_addr;
  logic [  15:0] rs_bl_wr_bank;
  logic [   1:0] rs_bl_wr_half;
  logic [1023:0] rs_bl_wr_data;
  logic          bl_obs_write_valid;
  logic [   7:0] bl_obs_write_tag;
  logic          bl_or_replay;

  qm_blend u_blend (.*);
  qm_resolve u_resolve (.*);

endmodule
