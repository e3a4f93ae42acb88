// =============================================================================
// qm_zs_range.v : depth range of a written stamp
// =============================================================================

module qm_zs_range (
    clk,
    rst_n,
    ax_abort,
    in_valid,
    in_write,
    in_ctx,
    in_stamp,
    in_exact,
    in_depth,
    poison_valid,
    poison_ctx,
    poison_qpos,
    sum_valid,
    sum_write,
    sum_ctx,
    sum_stamp,
    sum_exact,
    sum_min,
    sum_max,
    range_busy
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../zs/qm_zs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ax_abort;
  input wire in_valid;
  input wire in_write;
  input wire [QM_CTX_W-1:0] in_ctx;
  input wire [QM_STAMP_W-1:0] in_stamp;
  input wire in_exact;
  input wire [QM_STAMP_MASK_W*QM_Z_W-1:0] in_depth;
  input wire poison_valid;
  input wire [QM_CTX_W-1:0] poison_ctx;
  input wire [QM_QPOS_W-1:0] poison_qpos;
  output wire sum_valid;
  output wire sum_write;
  output wire [QM_CTX_W-1:0] sum_ctx;
  output wire [QM_STAMP_W-1:0] sum_stamp;
  output wire sum_exact;
  output wire [QM_Z_W-1:0] sum_min;
  output wire [QM_Z_W-1:0] sum_max;
  output wire range_busy;

  localparam integer NS = QM_STAMP_MASK_W;
  localparam integer LEVELS = 6;
  localparam integer AW = QM_CTX_W + QM_STAMP_W;
  localparam integer DW = NS * QM_Z_W;

  // A late write to a stamp still in the tree makes its range unknown
  wire [AW-1:0] poison_addr = {poison_ctx, poison_qpos[7:5], poison_qpos[3:1]};
  wire unused_quad = &{1'b0, poison_qpos[4], poison_qpos[0]};

  // ---------------------------------------------------------------------------
  // One compare level per stage
  // ---------------------------------------------------------------------------
  // Level 0 is the input itself, taken from the stage 3 registers of the
  // early pipeline. Level l of each pipeline sits at [l W +: W]. Flat
  // vectors keep the levels in flops, where arrays would be taken for
  // memories. The upper pairs of each level are idle.
  reg [LEVELS:1] valid_q;
  reg [LEVELS:1] write_q;
  reg [LEVELS:1] exact_q;
  reg [LEVELS*AW-1:0] addr_q;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [LEVELS*DW-1:0] min_q;
  reg [LEVELS*DW-1:0] max_q;
  wire [(LEVELS+1)*DW-1:0] min_all = {min_q, in_depth};
  wire [(LEVELS+1)*DW-1:0] max_all = {max_q, in_depth};
  /* verilator lint_on UNUSEDSIGNAL */

  wire [(LEVELS+1)*AW-1:0] addr_all = {addr_q, in_ctx, in_stamp};
  wire [LEVELS:0] write_all = {write_q, in_write};
  wire [LEVELS:0] exact_all = {exact_q, in_exact};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {LEVELS{1'b0}};
    end else if (ax_abort) begin
      valid_q <= {LEVELS{1'b0}};
    end else begin
      valid_q <= {valid_q[LEVELS-1:1], in_valid};
    end
  end

  wire [NS*QM_Z_W-1:0] min_next[1:LEVELS];
  wire [NS*QM_Z_W-1:0] max_next[1:LEVELS];

  genvar gl;
  genvar gn;
  generate
    for (gl = 1; gl <= LEVELS; gl = gl + 1) begin : gen_level
      for (gn = 0; gn < NS; gn = gn + 1) begin : gen_pair
        if (gn < (NS >> gl)) begin : gen_used
          wire [QM_Z_W-1:0] min_a = min_all[(gl-1)*DW+(2*gn)*QM_Z_W+:QM_Z_W];
          wire [QM_Z_W-1:0] min_b = min_all[(gl-1)*DW+(2*gn+1)*QM_Z_W+:QM_Z_W];
          wire [QM_Z_W-1:0] max_a = max_all[(gl-1)*DW+(2*gn)*QM_Z_W+:QM_Z_W];
          wire [QM_Z_W-1:0] max_b = max_all[(gl-1)*DW+(2*gn+1)*QM_Z_W+:QM_Z_W];
          assign min_next[gl][gn*QM_Z_W+:QM_Z_W] = (min_a < min_b) ? min_a : min_b;
          assign max_next[gl][gn*QM_Z_W+:QM_Z_W] = (max_a > max_b) ? max_a : max_b;
        end else begin : gen_idle
          assign min_next[gl][gn*QM_Z_W+:QM_Z_W] = {QM_Z_W{1'b1}};
          assign max_next[gl][gn*QM_Z_W+:QM_Z_W] = {QM_Z_W{1'b0}};
        end
      end
    end
  endgenerate

  integer l;
  always @(posedge clk) begin
    for (l = 1; l <= LEVELS; l = l + 1) begin
      write_q[l] <= write_all[l-1];
      addr_q[(l-1)*AW+:AW] <= addr_all[(l-1)*AW+:AW];
      exact_q[l] <= exact_all[l-1] && !(poison_valid && (poison_addr == addr_all[(l-1)*AW+:AW]));
      min_q[(l-1)*DW+:DW] <= min_next[l];
      max_q[(l-1)*DW+:DW] <= max_next[l];
    end
  end

  assign sum_valid = valid_q[LEVELS];
  assign sum_write = write_q[LEVELS];
  assign sum_ctx = addr_q[(LEVELS-1)*AW+QM_STAMP_W+:QM_CTX_W];
  assign sum_stamp = addr_q[(LEVELS-1)*AW+:QM_STAMP_W];
  assign sum_exact  = exact_q[LEVELS] && !(poison_valid && (poison_addr == addr_q[(LEVELS-1)*AW+:AW]));
  assign sum_min = min_q[(LEVELS-1)*DW+:QM_Z_W];
  assign sum_max = max_q[(LEVELS-1)*DW+:QM_Z_W];
  assign range_busy = |valid_q;

endmodule
