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
    acc_ctx,
    acc_stamp,
    acc_mask,
    acc_depth,
    acc_wdata,
    s0_ctx,
    s0_stamp,
    s0_state_rd,
    s0_state,
    s0_cleared,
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
    wr_next_valid,
    wr_next_bank,
    wr_next_addr,
    wr_next_mask,
    wr_valid,
    wr_data,
    wr_mask,
    wr_ctx,
    wr_stamp,
    clear_valid,
    clear_ctx,
    stage_wr_next,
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

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../zs/qm_zs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ax_abort;
  input wire [QM_ZS_SAMPLE_W-1:0] clear_word;
  input wire acc_valid;
  input wire [ZS_OP_W-1:0] acc_op;
  input wire [ZS_QE_HDR_W-1:0] acc_hdr;
  input wire [QM_CTX_W-1:0] acc_ctx;
  input wire [QM_STAMP_W-1:0] acc_stamp;
  input wire [QM_STAMP_MASK_W-1:0] acc_mask;
  input wire [QM_STAMP_MASK_W*QM_Z_W-1:0] acc_depth;
  input wire [QM_ZS_STAMP_W-1:0] acc_wdata;
  output wire [QM_CTX_W-1:0] s0_ctx;
  output wire [QM_STAMP_W-1:0] s0_stamp;
  output wire s0_state_rd;
  output wire [QM_STATE_W-1:0] s0_state;
  input wire [ZS_QUADS-1:0] s0_cleared;
  input wire [ZS_BANKS*QM_ZS_STAMP_W-1:0] rd_data;
  input wire [ZS_ST_W-1:0] st_data;
  output wire [QM_CTX_W-1:0] s1_ctx;
  output wire [QM_STAMP_W-1:0] s1_stamp;
  output wire [QM_CTX_W-1:0] s2_ctx;
  output wire [QM_STAMP_W-1:0] s2_stamp;
  input wire [ZS_QUADS-1:0] pend_busy;
  input wire block_late_idle;
  output wire pend_inc_valid;
  output wire [ZS_QUADS-1:0] pend_inc_quads;
  output wire wr_next_valid;
  output wire [ZS_BANK_W-1:0] wr_next_bank;
  output wire [ZS_BANK_AW-1:0] wr_next_addr;
  output wire [ZS_QUADS-1:0] wr_next_mask;
  output wire wr_valid;
  output wire [QM_ZS_STAMP_W-1:0] wr_data;
  output wire [ZS_QUADS-1:0] wr_mask;
  output wire [QM_CTX_W-1:0] wr_ctx;
  output wire [QM_STAMP_W-1:0] wr_stamp;
  output wire clear_valid;
  output wire [QM_CTX_W-1:0] clear_ctx;
  output wire stage_wr_next;
  output wire push_valid;
  output wire [ZS_QE_W-1:0] push_entry;
  output wire [QM_STAMP_MASK_W*QM_Z_W-1:0] push_depth;
  output wire read_valid;
  output wire [QM_ZS_STAMP_W-1:0] read_data;
  output wire sum_valid;
  output wire sum_write;
  output wire [QM_CTX_W-1:0] sum_ctx;
  output wire [QM_STAMP_W-1:0] sum_stamp;
  output wire sum_exact;
  output wire [QM_STAMP_MASK_W*QM_Z_W-1:0] sum_depth;
  output wire [ZS_INFLIGHT_W-1:0] inflight_queue;
  output wire [ZS_INFLIGHT_W-1:0] inflight_read;
  output wire clear_busy;
  output wire early_busy;
  output wire [ZS_QUADS-1:0] early_kill;

  localparam integer NS = QM_STAMP_MASK_W;
  localparam integer SW = QM_ZS_SAMPLE_W;
  localparam integer NQ = QM_QUAD_MASK_W;
  localparam integer AW = QM_CTX_W + QM_STAMP_W;
  localparam integer COL_W = 64;
  localparam integer COLS = QM_ZS_STAMP_W / COL_W;
  localparam integer QUAD_COLS = ZS_QUAD_W / COL_W;

  // ---------------------------------------------------------------------------
  // Stage valids, no stall
  // ---------------------------------------------------------------------------
  reg s0_valid_q;
  reg s1_valid_q;
  reg s2_valid_q;
  reg s3_valid_q;
  reg s4_valid_q;
  reg s5_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid_q <= 1'b0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else if (ax_abort) begin
      s0_valid_q <= 1'b0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= acc_valid;
      s1_valid_q <= s0_valid_q;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      s5_valid_q <= s4_valid_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 0: bank read issued from registers
  // ---------------------------------------------------------------------------
  reg [              2:0] s0_op_s0;
  reg [  ZS_QE_HDR_W-1:0] s0_hdr_s0;
  reg [     QM_CTX_W-1:0] s0_ctx_s0;
  reg [   QM_STAMP_W-1:0] s0_stamp_s0;
  reg [           NS-1:0] s0_mask_s0;
  reg [    NS*QM_Z_W-1:0] s0_depth_s0;
  reg [QM_ZS_STAMP_W-1:0] s0_wdata_s0;

  always @(posedge clk) begin
    s0_op_s0    <= acc_op;
    s0_hdr_s0   <= acc_hdr;
    s0_ctx_s0   <= acc_ctx;
    s0_stamp_s0 <= acc_stamp;
    s0_mask_s0  <= acc_mask;
    s0_depth_s0 <= acc_depth;
    s0_wdata_s0 <= acc_wdata;
  end

  // Resolve commands carry only a context in their header
  wire s0_command = (s0_op_s0 != ZS_OP_STAMP) && (s0_op_s0 != ZS_OP_TOKEN);
  wire [ZS_QE_HDR_W-1:0] s0_command_hdr = {{(ZS_QE_HDR_W - QM_CTX_W) {1'b0}}, s0_ctx_s0} << QM_ST_CTX_LSB;

  assign s0_ctx      = s0_ctx_s0;
  assign s0_stamp    = s0_stamp_s0;
  assign s0_state_rd = s0_valid_q && (s0_op_s0 == ZS_OP_STAMP);
  assign s0_state    = s0_hdr_s0[QM_ST_STATE_LSB+:QM_STATE_W];

  // ---------------------------------------------------------------------------
  // Stage 1: bank data out
  // ---------------------------------------------------------------------------
  reg [              2:0] s1_op_s1;
  reg [  ZS_QE_HDR_W-1:0] s1_hdr_s1;
  reg [   QM_STAMP_W-1:0] s1_stamp_s1;
  reg [           NS-1:0] s1_mask_s1;
  reg [    NS*QM_Z_W-1:0] s1_depth_s1;
  reg [QM_ZS_STAMP_W-1:0] s1_wdata_s1;
  reg [     ZS_QUADS-1:0] s1_cleared_s1;

  // Only stamps carry coverage into the test, so other operations pass
  // their old data through the sample lanes unchanged.
  always @(posedge clk) begin
    s1_op_s1      <= s0_op_s0;
    s1_hdr_s1     <= s0_command ? s0_command_hdr : s0_hdr_s0;
    s1_stamp_s1   <= s0_stamp_s0;
    s1_mask_s1    <= (s0_op_s0 == ZS_OP_STAMP) ? s0_mask_s0 : {NS{1'b0}};
    s1_depth_s1   <= s0_depth_s0;
    s1_wdata_s1   <= s0_wdata_s0;
    s1_cleared_s1 <= s0_cleared;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: forward, test, decide late quads
  // ---------------------------------------------------------------------------
  reg [              2:0] s2_op_s2;
  reg [  ZS_QE_HDR_W-1:0] s2_hdr_s2;
  reg [   QM_STAMP_W-1:0] s2_stamp_s2;
  reg [           NS-1:0] s2_mask_s2;
  reg [    NS*QM_Z_W-1:0] s2_depth_s2;
  reg [QM_ZS_STAMP_W-1:0] s2_rd_s2;
  reg                     s2_shader_late_s2;

  always @(posedge clk) begin
    s2_op_s2          <= s1_op_s1;
    s2_hdr_s2         <= s1_hdr_s1;
    s2_stamp_s2       <= s1_stamp_s1;
    s2_mask_s2        <= s1_mask_s1;
    s2_depth_s2       <= s1_depth_s1;
    s2_shader_late_s2 <= st_data[ZS_ST_DISCARD] || st_data[ZS_ST_ZOUT];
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
  reg     [QM_ZS_STAMP_W-1:0] s5_data_s5;

  wire    [           AW-1:0] s1_addr = {s1_hdr_s1[QM_ST_CTX_LSB+:QM_CTX_W], s1_stamp_s1};
  wire    [           AW-1:0] s2_addr = {s2_hdr_s2[QM_ST_CTX_LSB+:QM_CTX_W], s2_stamp_s2};
  wire                        s2_writes;
  wire    [     ZS_QUADS-1:0] s2_wmask;

  // Old data sources of the stamp entering stage 2, decided one stage ahead.
  // A write passes its data through unforwarded.
  wire                        s1_bypass = (s1_op_s1 == ZS_OP_WRITE);
  reg     [     ZS_QUADS-1:0] s1_from3;
  reg     [     ZS_QUADS-1:0] s1_from4;
  reg     [     ZS_QUADS-1:0] s1_from5;
  reg     [     ZS_QUADS-1:0] s1_from_clear;

  integer                     q;
  always @(*) begin
    for (q = 0; q < ZS_QUADS; q = q + 1) begin
      s1_from3[q] = !s1_bypass && s2_writes && (s2_addr == s1_addr) && s2_wmask[q];
      s1_from4[q] = !s1_bypass && !s1_from3[q] && s3_we_q && (s3_addr_s3 == s1_addr) &&
                    s3_wmask_s3[q];
      s1_from5[q] = !s1_bypass && !s1_from3[q] && !s1_from4[q] && s4_we_q &&
                    (s4_addr_s4 == s1_addr) && s4_wmask_s4[q];
      s1_from_clear[q] = !s1_bypass && !s1_from3[q] && !s1_from4[q] && !s1_from5[q] &&
                         s1_cleared_s1[q];
    end
  end

  wire [1:0] s0_bank = {s0_stamp_s0[3], s0_stamp_s0[0]};
  wire s0_bypass = (s0_op_s0 == ZS_OP_WRITE);
  wire [QM_ZS_STAMP_W-1:0] s2_old;
  wire [COLS*(ZS_BANKS+1)-1:0] bank_sel_all;
  wire [COLS*5-1:0] source_all;

  // Every 64-bit column takes its own copy of the bank and source selects,
  // so no select net drives more than one column of multiplexers.
  genvar gc;
  generate
    for (gc = 0; gc < COLS; gc = gc + 1) begin : gen_col
      localparam integer QUAD = gc / QUAD_COLS;

      reg [ZS_BANKS:0] bank_sel_q;
      reg              from3_q;
      reg              from4_q;
      reg              from5_q;
      reg              from_clear_q;
      reg              from_bank_q;

      (* keep *)
      always @(posedge clk) begin
        bank_sel_q[0] <= !s0_bypass && (s0_bank == 2'd0);
        bank_sel_q[1] <= !s0_bypass && (s0_bank == 2'd1);
        bank_sel_q[2] <= !s0_bypass && (s0_bank == 2'd2);
        bank_sel_q[3] <= !s0_bypass && (s0_bank == 2'd3);
        bank_sel_q[4] <= s0_bypass;
        from3_q <= s1_from3[QUAD];
        from4_q <= s1_from4[QUAD];
        from5_q <= s1_from5[QUAD];
        from_clear_q <= s1_from_clear[QUAD];
        from_bank_q   <= !s1_from3[QUAD] && !s1_from4[QUAD] && !s1_from5[QUAD] &&
                         !s1_from_clear[QUAD];
      end

      wire [COL_W-1:0] bank_col =
          ({COL_W{bank_sel_q[0]}} & rd_data[0*QM_ZS_STAMP_W+gc*COL_W+:COL_W]) |
          ({COL_W{bank_sel_q[1]}} & rd_data[1*QM_ZS_STAMP_W+gc*COL_W+:COL_W]) |
          ({COL_W{bank_sel_q[2]}} & rd_data[2*QM_ZS_STAMP_W+gc*COL_W+:COL_W]) |
          ({COL_W{bank_sel_q[3]}} & rd_data[3*QM_ZS_STAMP_W+gc*COL_W+:COL_W]) |
          ({COL_W{bank_sel_q[4]}} & s1_wdata_s1[gc*COL_W+:COL_W]);

      always @(posedge clk) begin
        s2_rd_s2[gc*COL_W+:COL_W] <= bank_col;
      end

      assign bank_sel_all[gc*(ZS_BANKS+1)+:ZS_BANKS+1] = bank_sel_q;
      assign source_all[gc*5+:5] = {from_bank_q, from_clear_q, from5_q, from4_q, from3_q};

      assign s2_old[gc*COL_W+:COL_W] =
          ({COL_W{from3_q}} & s3_data_s3[gc*COL_W+:COL_W]) |
          ({COL_W{from4_q}} & s4_data_s4[gc*COL_W+:COL_W]) |
          ({COL_W{from5_q}} & s5_data_s5[gc*COL_W+:COL_W]) |
          ({COL_W{from_clear_q}} & {(COL_W / SW) {clear_word}}) |
          ({COL_W{from_bank_q}} & s2_rd_s2[gc*COL_W+:COL_W]);
    end
  endgenerate

  // Select copies for the checker
  function automatic one_hot(input [4:0] value);
    one_hot = (value != 5'd0) && ((value & (value - 5'd1)) == 5'd0);
  endfunction

  reg select_check;
  integer n;
  always @(*) begin
    select_check = 1'b1;
    for (n = 0; n < COLS; n = n + 1) begin
      if (!one_hot(
              bank_sel_all[n*(ZS_BANKS+1)+:ZS_BANKS+1]
          ) || !one_hot(
              source_all[n*5+:5]
          ) || (bank_sel_all[n*(ZS_BANKS+1)+:ZS_BANKS+1] != bank_sel_all[0+:ZS_BANKS+1]) ||
              (source_all[n*5+:5] != source_all[(n/QUAD_COLS)*QUAD_COLS*5+:5])) begin
        select_check = 1'b0;
      end
    end
  end

  wire unused_check = &{1'b0, select_check};

  // Late decision per quad
  wire s2_stamp_op = s2_valid_q && (s2_op_s2 == ZS_OP_STAMP);
  wire s2_shader_late = s2_shader_late_s2;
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

  // Sample tests, with one copy of the state and face per quad
  wire s1_front = s1_hdr_s1[QM_ST_FRONT_LSB];
  wire [QM_SF_W-1:0] s1_face = s1_front ? st_data[ZS_ST_FRONT_LSB+:QM_SF_W] :
                                          st_data[ZS_ST_BACK_LSB+:QM_SF_W];
  wire [NS-1:0] s2_pass;
  wire [QM_ZS_STAMP_W-1:0] s2_result;

  genvar gq;
  genvar g;
  generate
    for (gq = 0; gq < ZS_QUADS; gq = gq + 1) begin : gen_quad
      reg               ztest_q;
      reg [        2:0] zfunc_q;
      reg               zwrite_q;
      reg               sten_q;
      reg [QM_SF_W-1:0] face_q;

      (* keep *)
      always @(posedge clk) begin
        ztest_q  <= st_data[ZS_ST_ZTEST];
        zfunc_q  <= st_data[ZS_ST_ZFUNC_LSB+:3];
        zwrite_q <= st_data[ZS_ST_ZWRITE];
        sten_q   <= st_data[ZS_ST_STEN_EN];
        face_q   <= s1_face;
      end

      for (g = gq * NQ; g < (gq + 1) * NQ; g = g + 1) begin : gen_sample
        qm_zs_sample u_sample (
            .covered(s2_tested[g]),
            .depth  (s2_depth_s2[g*QM_Z_W+:QM_Z_W]),
            .stored (s2_old[g*SW+:SW]),
            .ztest  (ztest_q),
            .zfunc  (zfunc_q),
            .zwrite (zwrite_q),
            .sten   (sten_q),
            .face   (face_q),
            .pass   (s2_pass[g]),
            .result (s2_result[g*SW+:SW])
        );
      end
    end
  endgenerate

  reg [NS-1:0] s2_out_mask;
  reg [ZS_QUADS-1:0] s2_quad_wr;
  integer m;
  always @(*) begin
    for (m = 0; m < ZS_QUADS; m = m + 1) begin
      s2_out_mask[NQ*m+:NQ] = s2_late[m] ? s2_mask_s2[NQ*m+:NQ] : s2_pass[NQ*m+:NQ];
      s2_quad_wr[m] = (s2_op_s2 == ZS_OP_WRITE) || (s2_any[m] && !s2_late[m]);
    end
  end

  assign s2_wmask = s2_quad_wr;
  assign s2_writes = s2_valid_q && ((s2_op_s2 == ZS_OP_WRITE) ||
                                    ((s2_op_s2 == ZS_OP_STAMP) && (s2_wmask != 4'd0)));

  assign s1_ctx = s1_hdr_s1[QM_ST_CTX_LSB+:QM_CTX_W];
  assign s1_stamp = s1_stamp_s1;
  assign s2_ctx = s2_hdr_s2[QM_ST_CTX_LSB+:QM_CTX_W];
  assign s2_stamp = s2_stamp_s2;
  assign pend_inc_valid = s2_stamp_op && (s2_late != 4'd0);
  assign pend_inc_quads = s2_late;

  // Bank writes, registered per column
  assign wr_next_valid = s2_writes && !ax_abort;
  assign wr_next_bank = {s2_stamp_s2[3], s2_stamp_s2[0]};
  assign wr_next_addr = {s2_hdr_s2[QM_ST_CTX_LSB+:QM_CTX_W], s2_stamp_s2[5:4], s2_stamp_s2[2:1]};
  assign wr_next_mask = s2_wmask;

  // Early kill events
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

  // ---------------------------------------------------------------------------
  // Stage 3: write, queue, read data
  // ---------------------------------------------------------------------------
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
    end else if (ax_abort) begin
      s3_we_q <= 1'b0;
      s4_we_q <= 1'b0;
    end else begin
      s3_we_q <= s2_writes;
      s4_we_q <= s3_we_q;
    end
  end

  always @(posedge clk) begin
    s3_op_s3    <= s2_op_s2;
    s3_hdr_s3   <= s2_hdr_s2;
    s3_stamp_s3 <= s2_stamp_s2;
    s3_addr_s3  <= s2_addr;
    s3_data_s3  <= s2_result;
    s3_wmask_s3 <= s2_wmask;
    s3_omask_s3 <= s2_out_mask;
    s3_late_s3  <= s2_late;
    s3_depth_s3 <= s2_depth_s2;
    s3_exact_s3 <= (s2_late == 4'd0) && block_late_idle;
    s4_addr_s4  <= s3_addr_s3;
    s4_data_s4  <= s3_data_s3;
    s4_wmask_s4 <= s3_wmask_s3;
    s5_data_s5  <= s4_data_s4;
  end

  wire s3_stamp_op = s3_valid_q && (s3_op_s3 == ZS_OP_STAMP);

  assign wr_valid = s3_we_q;
  assign wr_data = s3_data_s3;
  assign wr_mask = s3_wmask_s3;
  assign wr_ctx = s3_hdr_s3[QM_ST_CTX_LSB+:QM_CTX_W];
  assign wr_stamp = s3_stamp_s3;
  assign clear_valid = s3_valid_q && (s3_op_s3 == ZS_OP_CLEAR);
  assign clear_ctx = s3_hdr_s3[QM_ST_CTX_LSB+:QM_CTX_W];

  assign stage_wr_next = s2_stamp_op;
  assign push_valid = (s3_stamp_op && (s3_omask_s3 != {NS{1'b0}})) ||
                      (s3_valid_q && (s3_op_s3 == ZS_OP_TOKEN));
  assign push_entry = {s3_late_s3, s3_omask_s3, s3_stamp_s3, s3_hdr_s3};
  assign push_depth = s3_depth_s3;
  assign read_valid = s3_valid_q && (s3_op_s3 == ZS_OP_READ);
  assign read_data = s3_data_s3;

  // ---------------------------------------------------------------------------
  // Written stamp to the range tree
  // ---------------------------------------------------------------------------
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

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------
  wire s0_q = s0_valid_q && ((s0_op_s0 == ZS_OP_STAMP) || (s0_op_s0 == ZS_OP_TOKEN));
  wire s1_q = s1_valid_q && ((s1_op_s1 == ZS_OP_STAMP) || (s1_op_s1 == ZS_OP_TOKEN));
  wire s2_q = s2_valid_q && ((s2_op_s2 == ZS_OP_STAMP) || (s2_op_s2 == ZS_OP_TOKEN));
  wire s0_r = s0_valid_q && (s0_op_s0 == ZS_OP_READ);
  wire s1_r = s1_valid_q && (s1_op_s1 == ZS_OP_READ);
  wire s2_r = s2_valid_q && (s2_op_s2 == ZS_OP_READ);

  assign inflight_queue = {1'b0, s0_q} + {1'b0, s1_q} + {1'b0, s2_q};
  assign inflight_read = {1'b0, s0_r} + {1'b0, s1_r} + {1'b0, s2_r};
  assign clear_busy = (s0_valid_q && (s0_op_s0 == ZS_OP_CLEAR)) ||
                      (s1_valid_q && (s1_op_s1 == ZS_OP_CLEAR)) ||
                      (s2_valid_q && (s2_op_s2 == ZS_OP_CLEAR)) ||
                      (s3_valid_q && (s3_op_s3 == ZS_OP_CLEAR));
  assign early_busy = s0_valid_q || s1_valid_q || s2_valid_q || s3_valid_q || s4_valid_q ||
                      s5_valid_q;

endmodule
