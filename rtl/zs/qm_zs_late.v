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
    l1_ctx,
    l1_qpos,
    l1_cleared,
    l1_from_bank,
    l1_source,
    l1_from3,
    l1_from4,
    l1_from5,
    l1_from_clear,
    l2_clear,
    l2_old,
    l3_data,
    l5_data,
    keep_data,
    st_data,
    wr_next_valid,
    wr_next_bank,
    wr_next_quad,
    wr_next_addr,
    wr_valid,
    wr_data,
    wr_ctx,
    wr_qpos,
    dec_valid,
    dec_ctx,
    dec_qpos,
    zs_bl_late_valid,
    zs_bl_late_pass,
    late_busy
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../zs/qm_zs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ax_abort;
  input wire [QM_ZS_SAMPLE_W-1:0] clear_word;
  input wire rt_valid;
  input wire rt_late;
  input wire rt_front;
  input wire [QM_CTX_W-1:0] rt_ctx;
  input wire [QM_QPOS_W-1:0] rt_qpos;
  input wire [QM_QUAD_MASK_W-1:0] rt_mask;
  input wire [QM_QUAD_PIX-1:0] rt_discard;
  input wire [QM_QUAD_PIX*QM_Z_W-1:0] rt_depth;
  output wire [QM_CTX_W-1:0] l1_ctx;
  output wire [QM_QPOS_W-1:0] l1_qpos;
  input wire l1_cleared;
  output wire l1_from_bank;
  output wire [ZS_BANK_W+ZS_QUAD_SEL_W-1:0] l1_source;
  output wire l1_from3;
  output wire l1_from4;
  output wire l1_from5;
  output wire l1_from_clear;
  output wire [QM_ZS_SAMPLE_W-1:0] l2_clear;
  input wire [ZS_QUAD_W-1:0] l2_old;
  output wire [ZS_QUAD_W-1:0] l3_data;
  output wire [ZS_QUAD_W-1:0] l5_data;
  input wire [ZS_KEEP_W-1:0] keep_data;
  input wire [ZS_ST_W-1:0] st_data;
  output wire wr_next_valid;
  output wire [ZS_BANK_W-1:0] wr_next_bank;
  output wire [ZS_QUAD_SEL_W-1:0] wr_next_quad;
  output wire [ZS_BANK_AW-1:0] wr_next_addr;
  output wire wr_valid;
  output wire [ZS_QUAD_W-1:0] wr_data;
  output wire [QM_CTX_W-1:0] wr_ctx;
  output wire [QM_QPOS_W-1:0] wr_qpos;
  output wire dec_valid;
  output wire [QM_CTX_W-1:0] dec_ctx;
  output wire [QM_QPOS_W-1:0] dec_qpos;
  output wire zs_bl_late_valid;
  output wire [QM_QUAD_MASK_W-1:0] zs_bl_late_pass;
  output wire late_busy;

  localparam integer NQ = QM_QUAD_MASK_W;
  localparam integer SW = QM_ZS_SAMPLE_W;
  localparam integer AW = QM_CTX_W + QM_QPOS_W;

  // ---------------------------------------------------------------------------
  // Stage valids, fixed latency
  // ---------------------------------------------------------------------------
  reg l1_valid_q;
  reg l2_valid_q;
  reg l3_valid_q;
  reg l1_late_q;
  reg l2_late_q;
  reg l3_late_q;
  reg l4_late_q;
  reg l5_late_q;
  reg l6_late_q;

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
      l6_late_q  <= 1'b0;
    end else if (ax_abort) begin
      l1_valid_q <= 1'b0;
      l2_valid_q <= 1'b0;
      l3_valid_q <= 1'b0;
      l1_late_q  <= 1'b0;
      l2_late_q  <= 1'b0;
      l3_late_q  <= 1'b0;
      l4_late_q  <= 1'b0;
      l5_late_q  <= 1'b0;
      l6_late_q  <= 1'b0;
    end else begin
      l1_valid_q <= rt_valid;
      l2_valid_q <= l1_valid_q;
      l3_valid_q <= l2_valid_q;
      l1_late_q  <= rt_valid && rt_late;
      l2_late_q  <= l1_late_q;
      l3_late_q  <= l2_late_q;
      l4_late_q  <= l3_late_q;
      l5_late_q  <= l4_late_q;
      l6_late_q  <= l5_late_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Clear value
  // ---------------------------------------------------------------------------
  // The clear value is registered again here, so that the forward into the
  // stage 2 test starts at a flop of the late path and not at the unit's
  // clear register. It changes only at job start, long before a quad can
  // retire, so the extra cycle is never seen.
  reg [SW-1:0] clear_word_q;

  always @(posedge clk) begin
    clear_word_q <= clear_word;
  end

  assign l2_clear = clear_word_q;

  // ---------------------------------------------------------------------------
  // Stage 1: bank read, state and kept depths out
  // ---------------------------------------------------------------------------
  reg [      AW-1:0] l1_addr_s1;
  reg [      NQ-1:0] l1_mask_s1;
  reg [         3:0] l1_discard_s1;
  reg [4*QM_Z_W-1:0] l1_depth_s1;
  reg                l1_front_s1;

  always @(posedge clk) begin
    l1_front_s1   <= rt_front;
    l1_addr_s1    <= {rt_ctx, rt_qpos};
    l1_mask_s1    <= rt_mask;
    l1_discard_s1 <= rt_discard;
    l1_depth_s1   <= rt_depth;
  end

  assign l1_ctx  = l1_addr_s1[AW-1:QM_QPOS_W];
  assign l1_qpos = l1_addr_s1[QM_QPOS_W-1:0];

  wire [1:0] l1_bank = {l1_addr_s1[5], l1_addr_s1[1]};
  wire [1:0] l1_quad = {l1_addr_s1[4], l1_addr_s1[0]};

  // Sample depths from the shader or from the early pass
  wire l1_zout = st_data[ZS_ST_ZOUT];
  wire [NQ*QM_Z_W-1:0] l1_depth;

  genvar gs;
  generate
    for (gs = 0; gs < NQ; gs = gs + 1) begin : gen_depth
      assign l1_depth[gs*QM_Z_W+:QM_Z_W] = l1_zout ? l1_depth_s1[(gs/4)*QM_Z_W+:QM_Z_W] :
                                                     keep_data[gs*QM_Z_W+:QM_Z_W];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 2: test of the picked quad
  // ---------------------------------------------------------------------------
  reg [       AW-1:0] l2_addr_s2;
  reg [       NQ-1:0] l2_mask_s2;
  reg [          3:0] l2_discard_s2;
  reg [NQ*QM_Z_W-1:0] l2_depth_s2;
  reg [  ZS_ST_W-1:0] l2_st_s2;
  reg [  QM_SF_W-1:0] l2_face_s2;

  always @(posedge clk) begin
    l2_addr_s2 <= l1_addr_s1;
    l2_mask_s2 <= l1_mask_s1;
    l2_discard_s2 <= l1_discard_s1;
    l2_depth_s2 <= l1_depth;
    l2_st_s2 <= st_data;
    l2_face_s2    <= l1_front_s1 ? st_data[ZS_ST_FRONT_LSB+:QM_SF_W] :
                                   st_data[ZS_ST_BACK_LSB+:QM_SF_W];
  end

  reg [AW-1:0] l3_addr_s3;
  reg [ZS_QUAD_W-1:0] l3_data_s3;
  reg [NQ-1:0] l3_pass_s3;
  reg [AW-1:0] l4_addr_s4;
  reg [ZS_QUAD_W-1:0] l4_data_s4;
  reg [AW-1:0] l5_addr_s5;
  reg [ZS_QUAD_W-1:0] l5_data_s5;
  reg [AW-1:0] l6_addr_s6;

  // Back-to-back late quads at one position see each other's writes. The
  // sources are decided one stage ahead, against the quads that will be in
  // stages 3 to 5, and registered in the column picks of qm_zs.
  assign l1_from3 = l2_late_q && (l2_addr_s2 == l1_addr_s1);
  assign l1_from4 = !l1_from3 && l3_late_q && (l3_addr_s3 == l1_addr_s1);
  assign l1_from5 = !l1_from3 && !l1_from4 && l4_late_q && (l4_addr_s4 == l1_addr_s1);
  assign l1_from_clear = !l1_from3 && !l1_from4 && !l1_from5 && l1_cleared;
  assign l1_from_bank = !l1_from3 && !l1_from4 && !l1_from5 && !l1_cleared;
  assign l1_source = {l1_bank, l1_quad};

  assign l3_data = l3_data_s3;
  assign l5_data = l5_data_s5;

  // Discarded pixels leave no trace when the state allows discard
  wire [3:0] l2_drop = l2_st_s2[ZS_ST_DISCARD] ? l2_discard_s2 : 4'd0;
  wire [NQ-1:0] l2_pass;
  wire [ZS_QUAD_W-1:0] l2_result;

  genvar g;
  generate
    for (g = 0; g < NQ; g = g + 1) begin : gen_sample
      qm_zs_sample u_sample (
          .covered(l2_mask_s2[g] && !l2_drop[g/4]),
          .depth  (l2_depth_s2[g*QM_Z_W+:QM_Z_W]),
          .stored (l2_old[g*SW+:SW]),
          .ztest  (l2_st_s2[ZS_ST_ZTEST]),
          .zfunc  (l2_st_s2[ZS_ST_ZFUNC_LSB+:3]),
          .zwrite (l2_st_s2[ZS_ST_ZWRITE]),
          .sten   (l2_st_s2[ZS_ST_STEN_EN]),
          .face   (l2_face_s2),
          .pass   (l2_pass[g]),
          .result (l2_result[g*SW+:SW])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 3: result, stage 4: bank write
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    l3_addr_s3 <= l2_addr_s2;
    l3_data_s3 <= l2_result;
    l3_pass_s3 <= l2_late_q ? l2_pass : {NQ{1'b1}};
    l4_addr_s4 <= l3_addr_s3;
    l4_data_s4 <= l3_data_s3;
    l5_addr_s5 <= l4_addr_s4;
    l5_data_s5 <= l4_data_s4;
    l6_addr_s6 <= l5_addr_s5;
  end

  // The write waits a stage so that it meets early writes four cycles after
  // the input handshake, as the reads do one cycle after it.
  wire [3:0] l3_qx = l3_addr_s3[3:0];
  wire [3:0] l3_qy = l3_addr_s3[7:4];

  assign wr_next_valid = l3_late_q && !ax_abort;
  assign wr_next_bank = {l3_qy[1], l3_qx[1]};
  assign wr_next_quad = {l3_qy[0], l3_qx[0]};
  assign wr_next_addr = {l3_addr_s3[AW-1:QM_QPOS_W], l3_qy[3:2], l3_qx[3:2]};

  assign wr_valid = l4_late_q;
  assign wr_data = l4_data_s4;
  assign wr_ctx = l4_addr_s4[AW-1:QM_QPOS_W];
  assign wr_qpos = l4_addr_s4[QM_QPOS_W-1:0];

  // The pending count drops two cycles after the write, so an early stamp
  // that sees it at zero has read the written data.
  assign dec_valid = l6_late_q;
  assign dec_ctx = l6_addr_s6[AW-1:QM_QPOS_W];
  assign dec_qpos = l6_addr_s6[QM_QPOS_W-1:0];

  assign zs_bl_late_valid = l3_valid_q && !ax_abort;
  assign zs_bl_late_pass = l3_pass_s3;
  assign late_busy = l1_valid_q || l2_valid_q || l3_valid_q || l4_late_q || l5_late_q || l6_late_q;

endmodule
