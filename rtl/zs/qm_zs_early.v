// =============================================================================
// qm_zs_early.v : early depth and stencil pipeline, one stamp per clock
// =============================================================================

module qm_zs_early (
    clk,
    rst_n,
    ax_abort,
    acc_valid,
    acc_op,
    acc_hdr,
    acc_ctx,
    acc_stamp,
    acc_mask,
    s0_ctx,
    s0_stamp,
    s0_state_rd,
    s0_state,
    s0_cleared,
    s0_bank,
    s0_bypass,
    st_data,
    s1_ctx,
    s1_stamp,
    s2_ctx,
    s2_stamp,
    s1_from3,
    s1_from4,
    s1_from5,
    s1_from_clear,
    s1_face,
    s2_tested,
    s2_pass,
    pend_busy,
    block_late_idle,
    pend_inc_valid,
    pend_inc_quads,
    wr_next_valid,
    wr_next_bank,
    wr_next_addr,
    wr_next_mask,
    wr_valid,
    wr_mask,
    wr_ctx,
    wr_stamp,
    clear_valid,
    clear_ctx,
    stage_wr_next,
    push_valid,
    push_entry,
    read_valid,
    sum_valid,
    sum_write,
    sum_ctx,
    sum_stamp,
    sum_exact,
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
  input wire acc_valid;
  input wire [ZS_OP_W-1:0] acc_op;
  input wire [ZS_QE_HDR_W-1:0] acc_hdr;
  input wire [QM_CTX_W-1:0] acc_ctx;
  input wire [QM_STAMP_W-1:0] acc_stamp;
  input wire [QM_STAMP_MASK_W-1:0] acc_mask;
  output wire [QM_CTX_W-1:0] s0_ctx;
  output wire [QM_STAMP_W-1:0] s0_stamp;
  output wire s0_state_rd;
  output wire [QM_STATE_W-1:0] s0_state;
  input wire [ZS_QUADS-1:0] s0_cleared;
  output wire [ZS_BANK_W-1:0] s0_bank;
  output wire s0_bypass;
  input wire [ZS_ST_W-1:0] st_data;
  output wire [QM_CTX_W-1:0] s1_ctx;
  output wire [QM_STAMP_W-1:0] s1_stamp;
  output wire [QM_CTX_W-1:0] s2_ctx;
  output wire [QM_STAMP_W-1:0] s2_stamp;
  output reg [ZS_QUADS-1:0] s1_from3;
  output reg [ZS_QUADS-1:0] s1_from4;
  output reg [ZS_QUADS-1:0] s1_from5;
  output reg [ZS_QUADS-1:0] s1_from_clear;
  output wire [QM_SF_W-1:0] s1_face;
  output reg [QM_STAMP_MASK_W-1:0] s2_tested;
  input wire [QM_STAMP_MASK_W-1:0] s2_pass;
  input wire [ZS_QUADS-1:0] pend_busy;
  input wire block_late_idle;
  output wire pend_inc_valid;
  output wire [ZS_QUADS-1:0] pend_inc_quads;
  output wire wr_next_valid;
  output wire [ZS_BANK_W-1:0] wr_next_bank;
  output wire [ZS_BANK_AW-1:0] wr_next_addr;
  output wire [ZS_QUADS-1:0] wr_next_mask;
  output wire wr_valid;
  output wire [ZS_QUADS-1:0] wr_mask;
  output wire [QM_CTX_W-1:0] wr_ctx;
  output wire [QM_STAMP_W-1:0] wr_stamp;
  output wire clear_valid;
  output wire [QM_CTX_W-1:0] clear_ctx;
  output wire stage_wr_next;
  output wire push_valid;
  output wire [ZS_QE_W-1:0] push_entry;
  output wire read_valid;
  output wire sum_valid;
  output wire sum_write;
  output wire [QM_CTX_W-1:0] sum_ctx;
  output wire [QM_STAMP_W-1:0] sum_stamp;
  output wire sum_exact;
  output wire [ZS_INFLIGHT_W-1:0] inflight_queue;
  output wire [ZS_INFLIGHT_W-1:0] inflight_read;
  output wire clear_busy;
  output wire early_busy;
  output wire [ZS_QUADS-1:0] early_kill;

  localparam integer NS = QM_STAMP_MASK_W;
  localparam integer NQ = QM_QUAD_MASK_W;
  localparam integer AW = QM_CTX_W + QM_STAMP_W;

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
  reg [            2:0] s0_op_s0;
  reg [ZS_QE_HDR_W-1:0] s0_hdr_s0;
  reg [   QM_CTX_W-1:0] s0_ctx_s0;
  reg [ QM_STAMP_W-1:0] s0_stamp_s0;
  reg [         NS-1:0] s0_mask_s0;

  always @(posedge clk) begin
    s0_op_s0    <= acc_op;
    s0_hdr_s0   <= acc_hdr;
    s0_ctx_s0   <= acc_ctx;
    s0_stamp_s0 <= acc_stamp;
    s0_mask_s0  <= acc_mask;
  end

  // Resolve commands carry only a context in their header
  wire s0_command = (s0_op_s0 != ZS_OP_STAMP) && (s0_op_s0 != ZS_OP_TOKEN);
  wire [ZS_QE_HDR_W-1:0] s0_command_hdr = {{(ZS_QE_HDR_W - QM_CTX_W) {1'b0}}, s0_ctx_s0} << QM_ST_CTX_LSB;

  assign s0_ctx      = s0_ctx_s0;
  assign s0_stamp    = s0_stamp_s0;
  assign s0_state_rd = s0_valid_q && (s0_op_s0 == ZS_OP_STAMP);
  assign s0_state    = s0_hdr_s0[QM_ST_STATE_LSB+:QM_STATE_W];

  // A write takes its own data in place of the bank's
  assign s0_bank     = {s0_stamp_s0[3], s0_stamp_s0[0]};
  assign s0_bypass   = (s0_op_s0 == ZS_OP_WRITE);

  // ---------------------------------------------------------------------------
  // Stage 1: bank data out
  // ---------------------------------------------------------------------------
  reg [            2:0] s1_op_s1;
  reg [ZS_QE_HDR_W-1:0] s1_hdr_s1;
  reg [ QM_STAMP_W-1:0] s1_stamp_s1;
  reg [         NS-1:0] s1_mask_s1;
  reg [   ZS_QUADS-1:0] s1_cleared_s1;

  // Only stamps carry coverage into the test, so other operations pass
  // their old data through the sample lanes unchanged.
  always @(posedge clk) begin
    s1_op_s1      <= s0_op_s0;
    s1_hdr_s1     <= s0_command ? s0_command_hdr : s0_hdr_s0;
    s1_stamp_s1   <= s0_stamp_s0;
    s1_mask_s1    <= (s0_op_s0 == ZS_OP_STAMP) ? s0_mask_s0 : {NS{1'b0}};
    s1_cleared_s1 <= s0_cleared;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: forward selects and late quads
  // ---------------------------------------------------------------------------
  reg [            2:0] s2_op_s2;
  reg [ZS_QE_HDR_W-1:0] s2_hdr_s2;
  reg [ QM_STAMP_W-1:0] s2_stamp_s2;
  reg [         NS-1:0] s2_mask_s2;
  reg                   s2_shader_late_s2;

  always @(posedge clk) begin
    s2_op_s2          <= s1_op_s1;
    s2_hdr_s2         <= s1_hdr_s1;
    s2_stamp_s2       <= s1_stamp_s1;
    s2_mask_s2        <= s1_mask_s1;
    s2_shader_late_s2 <= st_data[ZS_ST_DISCARD] || st_data[ZS_ST_ZOUT];
  end

  // Write history, stage 3 writing now and stages 4 and 5 before. The data
  // of these stages is held in the quad slices.
  reg                    s3_we_q;
  reg     [      AW-1:0] s3_addr_s3;
  reg     [ZS_QUADS-1:0] s3_wmask_s3;
  reg                    s4_we_q;
  reg     [      AW-1:0] s4_addr_s4;
  reg     [ZS_QUADS-1:0] s4_wmask_s4;

  wire    [      AW-1:0] s1_addr = {s1_hdr_s1[QM_ST_CTX_LSB+:QM_CTX_W], s1_stamp_s1};
  wire    [      AW-1:0] s2_addr = {s2_hdr_s2[QM_ST_CTX_LSB+:QM_CTX_W], s2_stamp_s2};
  wire                   s2_writes;
  wire    [ZS_QUADS-1:0] s2_wmask;

  // Old data sources of the stamp entering stage 2, decided one stage ahead.
  // A write passes its data through unforwarded.
  wire                   s1_bypass = (s1_op_s1 == ZS_OP_WRITE);

  integer                q;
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

  // Late decision per quad
  wire s2_stamp_op = s2_valid_q && (s2_op_s2 == ZS_OP_STAMP);
  wire s2_shader_late = s2_shader_late_s2;
  reg [ZS_QUADS-1:0] s2_any;
  reg [ZS_QUADS-1:0] s2_late;

  integer k;
  always @(*) begin
    for (k = 0; k < ZS_QUADS; k = k + 1) begin
      s2_any[k] = (s2_mask_s2[NQ*k+:NQ] != {NQ{1'b0}});
      s2_late[k] = s2_any[k] && (s2_shader_late || pend_busy[k]);
      s2_tested[NQ*k+:NQ] = s2_late[k] ? {NQ{1'b0}} : s2_mask_s2[NQ*k+:NQ];
    end
  end

  // The state and face are registered again in each quad slice
  wire s1_front = s1_hdr_s1[QM_ST_FRONT_LSB];
  assign s1_face = s1_front ? st_data[ZS_ST_FRONT_LSB+:QM_SF_W] : st_data[ZS_ST_BACK_LSB+:QM_SF_W];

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
    s3_wmask_s3 <= s2_wmask;
    s3_omask_s3 <= s2_out_mask;
    s3_late_s3  <= s2_late;
    s3_exact_s3 <= (s2_late == 4'd0) && block_late_idle;
    s4_addr_s4  <= s3_addr_s3;
    s4_wmask_s4 <= s3_wmask_s3;
  end

  wire s3_stamp_op = s3_valid_q && (s3_op_s3 == ZS_OP_STAMP);

  assign wr_valid = s3_we_q;
  assign wr_mask = s3_wmask_s3;
  assign wr_ctx = s3_hdr_s3[QM_ST_CTX_LSB+:QM_CTX_W];
  assign wr_stamp = s3_stamp_s3;
  assign clear_valid = s3_valid_q && (s3_op_s3 == ZS_OP_CLEAR);
  assign clear_ctx = s3_hdr_s3[QM_ST_CTX_LSB+:QM_CTX_W];

  assign stage_wr_next = s2_stamp_op;
  assign push_valid = (s3_stamp_op && (s3_omask_s3 != {NS{1'b0}})) ||
                      (s3_valid_q && (s3_op_s3 == ZS_OP_TOKEN));
  assign push_entry = {s3_late_s3, s3_omask_s3, s3_stamp_s3, s3_hdr_s3};
  assign read_valid = s3_valid_q && (s3_op_s3 == ZS_OP_READ);

  // ---------------------------------------------------------------------------
  // Written stamp to the range tree
  // ---------------------------------------------------------------------------
  assign sum_valid = s3_valid_q && ((s3_op_s3 == ZS_OP_STAMP) || (s3_op_s3 == ZS_OP_WRITE));
  assign sum_write = (s3_op_s3 == ZS_OP_WRITE);
  assign sum_ctx = s3_hdr_s3[QM_ST_CTX_LSB+:QM_CTX_W];
  assign sum_stamp = s3_stamp_s3;
  assign sum_exact = s3_exact_s3 && (s3_op_s3 == ZS_OP_STAMP);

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
