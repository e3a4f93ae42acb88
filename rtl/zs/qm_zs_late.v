// =============================================================================
// qm_zs_late.v : late depth and stencil test at retire
// =============================================================================

module qm_zs_late (
    clk,
    rst_n,
    ax_abort,
    clear_word,
    rt_valid,
    rt_late,
    rt_front,
    rt_ctx,
    rt_qpos,
    rt_mask,
    rt_discard,
    rt_depth,
    rt_cleared,
    rd_data,
    keep_data,
    st_data,
    wr_valid,
    wr_bank,
    wr_addr,
    wr_data,
    wr_mask,
    wr_ctx,
    wr_qpos,
    dec_valid,
    dec_ctx,
    dec_qpos,
    zs_bl_late_valid,
    zs_bl_late_pass,
    late_busy
);

  // Shared definitions, not all used here
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../zs/qm_zs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NQ = QM_QUAD_MASK_W;
  localparam integer SW = QM_ZS_SAMPLE_W;
  localparam integer AW = QM_CTX_W + QM_QPOS_W;

  input wire clk;
  input wire rst_n;
  input wire ax_abort;
  input wire [SW-1:0] clear_word;
  input wire rt_valid;
  input wire rt_late;
  input wire rt_front;
  input wire [QM_CTX_W-1:0] rt_ctx;
  input wire [QM_QPOS_W-1:0] rt_qpos;
  input wire [NQ-1:0] rt_mask;
  input wire [3:0] rt_discard;
  input wire [4*QM_Z_W-1:0] rt_depth;
  input wire rt_cleared;
  input wire [QM_ZS_STAMP_W-1:0] rd_data;
  input wire [ZS_KEEP_W-1:0] keep_data;
  input wire [ZS_ST_W-1:0] st_data;
  output wire wr_valid;
  output wire [1:0] wr_bank;
  output wire [ZS_BANK_AW-1:0] wr_addr;
  output wire [QM_ZS_STAMP_W-1:0] wr_data;
  output wire [ZS_QUADS-1:0] wr_mask;
  output wire [QM_CTX_W-1:0] wr_ctx;
  output wire [QM_QPOS_W-1:0] wr_qpos;
  output wire dec_valid;
  output wire [QM_CTX_W-1:0] dec_ctx;
  output wire [QM_QPOS_W-1:0] dec_qpos;
  output wire zs_bl_late_valid;
  output wire [NQ-1:0] zs_bl_late_pass;
  output wire late_busy;

  // ===========================================================================
  // Stage valids, fixed latency
  // ===========================================================================
  reg l1_valid_q;
  reg l2_valid_q;
  reg l3_valid_q;
  reg l1_late_q;
  reg l2_late_q;
  reg l3_late_q;
  reg l4_late_q;
  reg l5_late_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_valid_q <= 1'b0;
      l2_valid_q <= 1'b0;
      l3_valid_q <= 1'b0;
      l1_late_q  <= 1'b0;
      l2_late_q  <= 1'b0;
      l3_late_q  <= 1'b0;
      l4_late_q  <= 1'b0;
      l5_late_q  <= 1'b0;
    end else if (ax_abort) begin
      l1_valid_q <= 1'b0;
      l2_valid_q <= 1'b0;
      l3_valid_q <= 1'b0;
      l1_late_q  <= 1'b0;
      l2_late_q  <= 1'b0;
      l3_late_q  <= 1'b0;
      l4_late_q  <= 1'b0;
      l5_late_q  <= 1'b0;
    end else begin
      l1_valid_q <= rt_valid;
      l2_valid_q <= l1_valid_q;
      l3_valid_q <= l2_valid_q;
      l1_late_q  <= rt_valid && rt_late;
      l2_late_q  <= l1_late_q;
      l3_late_q  <= l2_late_q;
      l4_late_q  <= l3_late_q;
      l5_late_q  <= l4_late_q;
    end
  end

  // ===========================================================================
  // Stage 1: reads in flight
  // ===========================================================================
  reg [      AW-1:0] l1_addr_s1;
  reg [      NQ-1:0] l1_mask_s1;
  reg [         3:0] l1_discard_s1;
  reg [4*QM_Z_W-1:0] l1_depth_s1;
  reg                l1_cleared_s1;
  reg                l1_front_s1;

  always @(posedge clk) begin
    l1_front_s1   <= rt_front;
    l1_addr_s1    <= {rt_ctx, rt_qpos};
    l1_mask_s1    <= rt_mask;
    l1_discard_s1 <= rt_discard;
    l1_depth_s1   <= rt_depth;
    l1_cleared_s1 <= rt_cleared;
  end

  wire [          1:0] l1_quad = {l1_addr_s1[4], l1_addr_s1[0]};

  // ===========================================================================
  // Stage 2: forward and test
  // ===========================================================================
  reg  [       AW-1:0] l2_addr_s2;
  reg  [       NQ-1:0] l2_mask_s2;
  reg  [          3:0] l2_discard_s2;
  reg  [ 4*QM_Z_W-1:0] l2_depth_s2;
  reg                  l2_cleared_s2;
  reg                  l2_front_s2;
  reg  [ZS_QUAD_W-1:0] l2_rd_s2;
  reg  [ZS_KEEP_W-1:0] l2_keep_s2;
  reg  [  ZS_ST_W-1:0] l2_st_s2;

  always @(posedge clk) begin
    l2_addr_s2    <= l1_addr_s1;
    l2_mask_s2    <= l1_mask_s1;
    l2_discard_s2 <= l1_discard_s1;
    l2_depth_s2   <= l1_depth_s1;
    l2_cleared_s2 <= l1_cleared_s1;
    l2_front_s2   <= l1_front_s1;
    l2_rd_s2      <= rd_data[l1_quad*ZS_QUAD_W+:ZS_QUAD_W];
    l2_keep_s2    <= keep_data;
    l2_st_s2      <= st_data;
  end

  reg [AW-1:0] l3_addr_s3;
  reg [ZS_QUAD_W-1:0] l3_data_s3;
  reg [NQ-1:0] l3_pass_s3;
  reg [AW-1:0] l4_addr_s4;
  reg [ZS_QUAD_W-1:0] l4_data_s4;
  reg [AW-1:0] l5_addr_s5;
  reg [ZS_QUAD_W-1:0] l5_data_s5;

  // Back-to-back late quads at one position see each other's writes
  wire [ZS_QUAD_W-1:0] l2_old =
      (l3_late_q && (l3_addr_s3 == l2_addr_s2)) ? l3_data_s3 :
      (l4_late_q && (l4_addr_s4 == l2_addr_s2)) ? l4_data_s4 :
      (l5_late_q && (l5_addr_s5 == l2_addr_s2)) ? l5_data_s5 :
      l2_cleared_s2 ? {(ZS_QUAD_W / SW) {clear_word}} : l2_rd_s2;

  // Discarded pixels leave no trace when the state allows discard
  wire l2_zout = l2_st_s2[ZS_ST_ZOUT];
  wire [3:0] l2_drop = l2_st_s2[ZS_ST_DISCARD] ? l2_discard_s2 : 4'd0;
  wire [QM_SF_W-1:0] l2_face = l2_front_s2 ? l2_st_s2[ZS_ST_FRONT_LSB+:QM_SF_W] :
                                              l2_st_s2[ZS_ST_BACK_LSB+:QM_SF_W];
  wire [NQ-1:0] l2_pass;
  wire [ZS_QUAD_W-1:0] l2_result;

  genvar g;
  generate
    for (g = 0; g < NQ; g = g + 1) begin : gen_sample
      qm_zs_sample u_sample (
          .covered(l2_mask_s2[g] && !l2_drop[g/4]),
          .depth  (l2_zout ? l2_depth_s2[(g/4)*QM_Z_W+:QM_Z_W] : l2_keep_s2[g*QM_Z_W+:QM_Z_W]),
          .stored (l2_old[g*SW+:SW]),
          .ztest  (l2_st_s2[ZS_ST_ZTEST]),
          .zfunc  (l2_st_s2[ZS_ST_ZFUNC_LSB+:3]),
          .zwrite (l2_st_s2[ZS_ST_ZWRITE]),
          .sten   (l2_st_s2[ZS_ST_STEN_EN]),
          .face   (l2_face),
          .pass   (l2_pass[g]),
          .result (l2_result[g*SW+:SW])
      );
    end
  endgenerate

  // ===========================================================================
  // Stage 3: write and result
  // ===========================================================================
  always @(posedge clk) begin
    l3_addr_s3 <= l2_addr_s2;
    l3_data_s3 <= l2_result;
    l3_pass_s3 <= l2_late_q ? l2_pass : {NQ{1'b1}};
    l4_addr_s4 <= l3_addr_s3;
    l4_data_s4 <= l3_data_s3;
    l5_addr_s5 <= l4_addr_s4;
    l5_data_s5 <= l4_data_s4;
  end

  wire [QM_CTX_W-1:0] l3_ctx = l3_addr_s3[AW-1:QM_QPOS_W];
  wire [3:0] l3_qx = l3_addr_s3[3:0];
  wire [3:0] l3_qy = l3_addr_s3[7:4];

  assign wr_valid  = l3_late_q;
  assign wr_bank   = {l3_qy[1], l3_qx[1]};
  assign wr_addr   = {l3_ctx, l3_qy[3:2], l3_qx[3:2]};
  assign wr_data   = {ZS_QUADS{l3_data_s3}};
  assign wr_mask   = 4'b0001 << {l3_qy[0], l3_qx[0]};
  assign wr_ctx    = l3_ctx;
  assign wr_qpos   = l3_addr_s3[QM_QPOS_W-1:0];

  // The pending count drops two cycles after the write, so an early stamp
  // that sees it at zero has read the written data.
  assign dec_valid = l5_late_q;
  assign dec_ctx   = l5_addr_s5[AW-1:QM_QPOS_W];
  assign dec_qpos  = l5_addr_s5[QM_QPOS_W-1:0];

  assign zs_bl_late_valid = l3_valid_q && !ax_abort;
  assign zs_bl_late_pass  = l3_pass_s3;
  assign late_busy = l1_valid_q || l2_valid_q || l3_valid_q || l4_late_q || l5_late_q;

endmodule
