// =============================================================================
// qm_zs_early.v : early depth and stencil pipeline, one stamp per clock
// =============================================================================

module qm_zs_early (
    clk,
    rst_n,
    ax_abort,
    clear_word,
    acc_valid,
    acc_op,
    acc_hdr,
    acc_stamp,
    acc_mask,
    acc_depth,
    acc_wdata,
    acc_cleared,
    rd_data,
    st_data,
    s1_ctx,
    s1_stamp,
    s2_ctx,
    s2_stamp,
    pend_busy,
    block_late_idle,
    pend_inc_valid,
    pend_inc_quads,
    wr_valid,
    wr_bank,
    wr_addr,
    wr_data,
    wr_mask,
    wr_ctx,
    wr_stamp,
    clear_valid,
    clear_ctx,
    push_valid,
    push_entry,
    push_depth,
    read_valid,
    read_data,
    sum_valid,
    sum_write,
    sum_ctx,
    sum_stamp,
    sum_exact,
    sum_depth,
    inflight_queue,
    inflight_read,
    clear_busy,
    early_busy,
    early_kill
);

  // Shared definitions, not all used here
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../zs/qm_zs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NS = QM_STAMP_MASK_W;
  localparam integer SW = QM_ZS_SAMPLE_W;
  localparam integer NQ = QM_QUAD_MASK_W;
  localparam integer AW = QM_CTX_W + QM_STAMP_W;

  input wire clk;
  input wire rst_n;
  input wire ax_abort;
  input wire [SW-1:0] clear_word;
  input wire acc_valid;
  input wire [2:0] acc_op;
  input wire [ZS_QE_HDR_W-1:0] acc_hdr;
  input wire [QM_STAMP_W-1:0] acc_stamp;
  input wire [NS-1:0] acc_mask;
  input wire [NS*QM_Z_W-1:0] acc_depth;
  input wire [QM_ZS_STAMP_W-1:0] acc_wdata;
  input wire [ZS_QUADS-1:0] acc_cleared;
  input wire [QM_ZS_STAMP_W-1:0] rd_data;
  input wire [ZS_ST_W-1:0] st_data;
  output wire [QM_CTX_W-1:0] s1_ctx;
  output wire [QM_STAMP_W-1:0] s1_stamp;
  output wire [QM_CTX_W-1:0] s2_ctx;
  output wire [QM_STAMP_W-1:0] s2_stamp;
  input wire [ZS_QUADS-1:0] pend_busy;
  input wire block_late_idle;
  output wire pend_inc_valid;
  output wire [ZS_QUADS-1:0] pend_inc_quads;
  output wire wr_valid;
  output wire [1:0] wr_bank;
  output wire [ZS_BANK_AW-1:0] wr_addr;
  output wire [QM_ZS_STAMP_W-1:0] wr_data;
  output wire [ZS_QUADS-1:0] wr_mask;
  output wire [QM_CTX_W-1:0] wr_ctx;
  output wire [QM_STAMP_W-1:0] wr_stamp;
  output wire clear_valid;
  output wire [QM_CTX_W-1:0] clear_ctx;
  output wire push_valid;
  output wire [ZS_QE_W-1:0] push_entry;
  output wire [NS*QM_Z_W-1:0] push_depth;
  output wire read_valid;
  output wire [QM_ZS_STAMP_W-1:0] read_data;
  output wire sum_valid;
  output wire sum_write;
  output wire [QM_CTX_W-1:0] sum_ctx;
  output wire [QM_STAMP_W-1:0] sum_stamp;
  output wire sum_exact;
  output wire [NS*QM_Z_W-1:0] sum_depth;
  output wire [1:0] inflight_queue;
  output wire [1:0] inflight_read;
  output wire clear_busy;
  output wire early_busy;
  output wire [ZS_QUADS-1:0] early_kill;

  // ===========================================================================
  // Stage valids, no stall
  // ===========================================================================
  reg s1_valid_q;
  reg s2_valid_q;
  reg s3_valid_q;
  reg s4_valid_q;
  reg s5_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else if (ax_abort) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= acc_valid;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      s5_valid_q <= s4_valid_q;
    end
  end

  // ===========================================================================
  // Stage 1: bank and state read in flight
  // ===========================================================================
  reg [              2:0] s1_op_s1;
  reg [  ZS_QE_HDR_W-1:0] s1_hdr_s1;
  reg [   QM_STAMP_W-1:0] s1_stamp_s1;
  reg [           NS-1:0] s1_mask_s1;
  reg [    NS*QM_Z_W-1:0] s1_depth_s1;
  reg [QM_ZS_STAMP_W-1:0] s1_wdata_s1;
  reg [     ZS_QUADS-1:0] s1_cleared_s1;

  always @(posedge clk) begin
    s1_op_s1      <= acc_op;
    s1_hdr_s1     <= acc_hdr;
    s1_stamp_s1   <= acc_stamp;
    s1_mask_s1    <= acc_mask;
    s1_depth_s1   <= acc_depth;
    s1_wdata_s1   <= acc_wdata;
    s1_cleared_s1 <= acc_cleared;
  end

  // ===========================================================================
  // Stage 2: forward, test, decide late quads
  // ===========================================================================
  reg [              2:0] s2_op_s2;
  reg [  ZS_QE_HDR_W-1:0] s2_hdr_s2;
  reg [   QM_STAMP_W-1:0] s2_stamp_s2;
  reg [           NS-1:0] s2_mask_s2;
  reg [    NS*QM_Z_W-1:0] s2_depth_s2;
  reg [QM_ZS_STAMP_W-1:0] s2_wdata_s2;
  reg [     ZS_QUADS-1:0] s2_cleared_s2;
  reg [QM_ZS_STAMP_W-1:0] s2_rd_s2;
  reg [      ZS_ST_W-1:0] s2_st_s2;

  always @(posedge clk) begin
    s2_op_s2      <= s1_op_s1;
    s2_hdr_s2     <= s1_hdr_s1;
    s2_stamp_s2   <= s1_stamp_s1;
    s2_mask_s2    <= s1_mask_s1;
    s2_depth_s2   <= s1_depth_s1;
    s2_wdata_s2   <= s1_wdata_s1;
    s2_cleared_s2 <= s1_cleared_s1;
    s2_rd_s2      <= rd_data;
    s2_st_s2      <= st_data;
  end

  // Write history, stage 3 writing now and stages 4 and 5 before
  reg                         s3_we_q;
  reg     [           AW-1:0] s3_addr_s3;
  reg     [QM_ZS_STAMP_W-1:0] s3_data_s3;
  reg     [     ZS_QUADS-1:0] s3_wmask_s3;
  reg                         s4_we_q;
  reg     [           AW-1:0] s4_addr_s4;
  reg     [QM_ZS_STAMP_W-1:0] s4_data_s4;
  reg     [     ZS_QUADS-1:0] s4_wmask_s4;
  reg                         s5_we_q;
  reg     [           AW-1:0] s5_addr_s5;
  reg     [QM_ZS_STAMP_W-1:0] s5_data_s5;
  reg     [     ZS_QUADS-1:0] s5_wmask_s5;

  wire    [           AW-1:0] s2_addr = {s2_hdr_s2[QM_ST_CTX_LSB+:QM_CTX_W], s2_stamp_s2};
  reg     [QM_ZS_STAMP_W-1:0] s2_old;

  integer                     q;
  always @(*) begin
    for (q = 0; q < ZS_QUADS; q = q + 1) begin
      if (s3_we_q && (s3_addr_s3 == s2_addr) && s3_wmask_s3[q]) begin
        s2_old[q*ZS_QUAD_W+:ZS_QUAD_W] = s3_data_s3[q*ZS_QUAD_W+:ZS_QUAD_W];
      end else if (s4_we_q && (s4_addr_s4 == s2_addr) && s4_wmask_s4[q]) begin
        s2_old[q*ZS_QUAD_W+:ZS_QUAD_W] = s4_data_s4[q*ZS_QUAD_W+:ZS_QUAD_W];
      end else if (s5_we_q && (s5_addr_s5 == s2_addr) && s5_wmask_s5[q]) begin
        s2_old[q*ZS_QUAD_W+:ZS_QUAD_W] = s5_data_s5[q*ZS_QUAD_W+:ZS_QUAD_W];
      end else if (s2_cleared_s2[q]) begin
        s2_old[q*ZS_QUAD_W+:ZS_QUAD_W] = {(ZS_QUAD_W / SW) {clear_word}};
      end else begin
        s2_old[q*ZS_QUAD_W+:ZS_QUAD_W] = s2_rd_s2[q*ZS_QUAD_W+:ZS_QUAD_W];
      end
    end
  end

  // Late decision per quad
  wire s2_stamp_op = s2_valid_q && (s2_op_s2 == ZS_OP_STAMP);
  wire s2_shader_late = s2_st_s2[ZS_ST_DISCARD] || s2_st_s2[ZS_ST_ZOUT];
  reg [ZS_QUADS-1:0] s2_any;
  reg [ZS_QUADS-1:0] s2_late;
  reg [NS-1:0] s2_tested;

  integer k;
  always @(*) begin
    for (k = 0; k < ZS_QUADS; k = k + 1) begin
      s2_any[k] = (s2_mask_s2[NQ*k+:NQ] != {NQ{1'b0}});
      s2_late[k] = s2_any[k] && (s2_shader_late || pend_busy[k]);
      s2_tested[NQ*k+:NQ] = s2_late[k] ? {NQ{1'b0}} : s2_mask_s2[NQ*k+:NQ];
    end
  end

  // Sample tests
  wire front = s2_hdr_s2[QM_ST_FRONT_LSB];
  wire [QM_SF_W-1:0] face = front ? s2_st_s2[ZS_ST_FRONT_LSB+:QM_SF_W] :
                                    s2_st_s2[ZS_ST_BACK_LSB+:QM_SF_W];
  wire [NS-1:0] s2_pass;
  wire [QM_ZS_STAMP_W-1:0] s2_result;

  genvar g;
  generate
    for (g = 0; g < NS; g = g + 1) begin : gen_sample
      qm_zs_sample u_sample (
          .covered(s2_tested[g]),
          .depth  (s2_depth_s2[g*QM_Z_W+:QM_Z_W]),
          .stored (s2_old[g*SW+:SW]),
          .ztest  (s2_st_s2[ZS_ST_ZTEST]),
          .zfunc  (s2_st_s2[ZS_ST_ZFUNC_LSB+:3]),
          .zwrite (s2_st_s2[ZS_ST_ZWRITE]),
          .sten   (s2_st_s2[ZS_ST_STEN_EN]),
          .face   (face),
          .pass   (s2_pass[g]),
          .result (s2_result[g*SW+:SW])
      );
    end
  endgenerate

  reg [NS-1:0] s2_out_mask;
  reg [ZS_QUADS-1:0] s2_wmask;
  integer m;
  always @(*) begin
    for (m = 0; m < ZS_QUADS; m = m + 1) begin
      s2_out_mask[NQ*m+:NQ] = s2_late[m] ? s2_mask_s2[NQ*m+:NQ] : s2_pass[NQ*m+:NQ];
      s2_wmask[m] = (s2_op_s2 == ZS_OP_WRITE) || (s2_any[m] && !s2_late[m]);
    end
  end

  wire s2_writes = s2_valid_q && ((s2_op_s2 == ZS_OP_WRITE) ||
                                  ((s2_op_s2 == ZS_OP_STAMP) && (s2_wmask != 4'd0)));
  wire [QM_ZS_STAMP_W-1:0] s2_new = (s2_op_s2 == ZS_OP_WRITE) ? s2_wdata_s2 :
                                    (s2_op_s2 == ZS_OP_STAMP) ? s2_result : s2_old;

  assign s1_ctx         = s1_hdr_s1[QM_ST_CTX_LSB+:QM_CTX_W];
  assign s1_stamp       = s1_stamp_s1;
  assign s2_ctx         = s2_hdr_s2[QM_ST_CTX_LSB+:QM_CTX_W];
  assign s2_stamp       = s2_stamp_s2;
  assign pend_inc_valid = s2_stamp_op && (s2_late != 4'd0);
  assign pend_inc_quads = s2_late;

  // Quads tested early with no passing sample, for the event counter
  reg [ZS_QUADS-1:0] kill_c;
  reg [ZS_QUADS-1:0] kill_q;
  integer quad;

  always @(*) begin
    for (quad = 0; quad < ZS_QUADS; quad = quad + 1) begin
      kill_c[quad] = s2_stamp_op && s2_any[quad] && !s2_late[quad] &&
          (s2_pass[NQ*quad+:NQ] == {NQ{1'b0}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) kill_q <= {ZS_QUADS{1'b0}};
    else kill_q <= ax_abort ? {ZS_QUADS{1'b0}} : kill_c;
  end

  assign early_kill = kill_q;

  // ===========================================================================
  // Stage 3: write, queue, read data
  // ===========================================================================
  reg [            2:0] s3_op_s3;
  reg [ZS_QE_HDR_W-1:0] s3_hdr_s3;
  reg [ QM_STAMP_W-1:0] s3_stamp_s3;
  reg [         NS-1:0] s3_omask_s3;
  reg [   ZS_QUADS-1:0] s3_late_s3;
  reg [  NS*QM_Z_W-1:0] s3_depth_s3;
  reg                   s3_exact_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_we_q <= 1'b0;
      s4_we_q <= 1'b0;
      s5_we_q <= 1'b0;
    end else if (ax_abort) begin
      s3_we_q <= 1'b0;
      s4_we_q <= 1'b0;
      s5_we_q <= 1'b0;
    end else begin
      s3_we_q <= s2_writes;
      s4_we_q <= s3_we_q;
      s5_we_q <= s4_we_q;
    end
  end

  always @(posedge clk) begin
    s3_op_s3    <= s2_op_s2;
    s3_hdr_s3   <= s2_hdr_s2;
    s3_stamp_s3 <= s2_stamp_s2;
    s3_addr_s3  <= s2_addr;
    s3_data_s3  <= s2_new;
    s3_wmask_s3 <= s2_wmask;
    s3_omask_s3 <= s2_out_mask;
    s3_late_s3  <= s2_late;
    s3_depth_s3 <= s2_depth_s2;
    s3_exact_s3 <= (s2_late == 4'd0) && block_late_idle;
    s4_addr_s4  <= s3_addr_s3;
    s4_data_s4  <= s3_data_s3;
    s4_wmask_s4 <= s3_wmask_s3;
    s5_addr_s5  <= s4_addr_s4;
    s5_data_s5  <= s4_data_s4;
    s5_wmask_s5 <= s4_wmask_s4;
  end

  wire s3_stamp_op = s3_valid_q && (s3_op_s3 == ZS_OP_STAMP);

  assign wr_valid = s3_we_q;
  assign wr_bank = {s3_stamp_s3[3], s3_stamp_s3[0]};
  assign wr_addr = {s3_hdr_s3[QM_ST_CTX_LSB+:QM_CTX_W], s3_stamp_s3[5:4], s3_stamp_s3[2:1]};
  assign wr_data = s3_data_s3;
  assign wr_mask = s3_wmask_s3;
  assign wr_ctx = s3_hdr_s3[QM_ST_CTX_LSB+:QM_CTX_W];
  assign wr_stamp = s3_stamp_s3;
  assign clear_valid = s3_valid_q && (s3_op_s3 == ZS_OP_CLEAR);
  assign clear_ctx = s3_hdr_s3[QM_ST_CTX_LSB+:QM_CTX_W];

  assign push_valid = (s3_stamp_op && (s3_omask_s3 != {NS{1'b0}})) ||
                      (s3_valid_q && (s3_op_s3 == ZS_OP_TOKEN));
  assign push_entry = {s3_late_s3, s3_omask_s3, s3_stamp_s3, s3_hdr_s3};
  assign push_depth = s3_depth_s3;
  assign read_valid = s3_valid_q && (s3_op_s3 == ZS_OP_READ);
  assign read_data = s3_data_s3;

  // ===========================================================================
  // Written stamp to the range tree
  // ===========================================================================
  wire [NS*QM_Z_W-1:0] s3_written;

  genvar gd;
  generate
    for (gd = 0; gd < NS; gd = gd + 1) begin : gen_written
      assign s3_written[gd*QM_Z_W+:QM_Z_W] = s3_data_s3[gd*SW+:QM_Z_W];
    end
  endgenerate

  assign sum_valid = s3_valid_q && ((s3_op_s3 == ZS_OP_STAMP) || (s3_op_s3 == ZS_OP_WRITE));
  assign sum_write = (s3_op_s3 == ZS_OP_WRITE);
  assign sum_ctx   = s3_hdr_s3[QM_ST_CTX_LSB+:QM_CTX_W];
  assign sum_stamp = s3_stamp_s3;
  assign sum_exact = s3_exact_s3 && (s3_op_s3 == ZS_OP_STAMP);
  assign sum_depth = s3_written;

  // ===========================================================================
  // Occupancy
  // ===========================================================================
  wire s1_q = s1_valid_q && ((s1_op_s1 == ZS_OP_STAMP) || (s1_op_s1 == ZS_OP_TOKEN));
  wire s2_q = s2_valid_q && ((s2_op_s2 == ZS_OP_STAMP) || (s2_op_s2 == ZS_OP_TOKEN));
  wire s1_r = s1_valid_q && (s1_op_s1 == ZS_OP_READ);
  wire s2_r = s2_valid_q && (s2_op_s2 == ZS_OP_READ);

  assign inflight_queue = {1'b0, s1_q} + {1'b0, s2_q};
  assign inflight_read = {1'b0, s1_r} + {1'b0, s2_r};
  assign clear_busy = (s1_valid_q && (s1_op_s1 == ZS_OP_CLEAR)) ||
                      (s2_valid_q && (s2_op_s2 == ZS_OP_CLEAR)) ||
                      (s3_valid_q && (s3_op_s3 == ZS_OP_CLEAR));
  assign early_busy = s1_valid_q || s2_valid_q || s3_valid_q || s4_valid_q || s5_valid_q;

endmodule
