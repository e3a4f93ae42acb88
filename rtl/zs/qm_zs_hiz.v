// =============================================================================
// qm_zs_hiz.v : stamp depth ranges and HiZ narrowing reports
// =============================================================================

module qm_zs_hiz (
    clk,
    rst_n,
    ax_abort,
    clear_depth,
    sum_valid,
    sum_write,
    sum_ctx,
    sum_stamp,
    sum_exact,
    sum_min,
    sum_max,
    poison_valid,
    poison_ctx,
    poison_qpos,
    clear_valid,
    clear_ctx,
    zs_ra_hiz_valid,
    zs_ra_hiz_ctx,
    zs_ra_hiz_blk,
    zs_ra_hiz_narrow,
    zs_ra_hiz_min,
    zs_ra_hiz_max,
    report_busy
);

  // Shared definitions, not all used here
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../zs/qm_zs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [QM_Z_W-1:0] Z_MAX = {QM_Z_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire ax_abort;
  input wire [QM_Z_W-1:0] clear_depth;
  input wire sum_valid;
  input wire sum_write;
  input wire [QM_CTX_W-1:0] sum_ctx;
  input wire [QM_STAMP_W-1:0] sum_stamp;
  input wire sum_exact;
  input wire [QM_Z_W-1:0] sum_min;
  input wire [QM_Z_W-1:0] sum_max;
  input wire poison_valid;
  input wire [QM_CTX_W-1:0] poison_ctx;
  input wire [QM_QPOS_W-1:0] poison_qpos;
  input wire clear_valid;
  input wire [QM_CTX_W-1:0] clear_ctx;
  output wire zs_ra_hiz_valid;
  output reg [QM_CTX_W-1:0] zs_ra_hiz_ctx;
  output reg [QM_HIZ_BLK_W-1:0] zs_ra_hiz_blk;
  output reg zs_ra_hiz_narrow;
  output reg [QM_Z_W-1:0] zs_ra_hiz_min;
  output reg [QM_Z_W-1:0] zs_ra_hiz_max;
  output wire report_busy;

  // ===========================================================================
  // Range per stamp, one bank per stamp parity, entry {ctx, block}
  // ===========================================================================
  // A range always holds every depth of its stamp. Any write whose values are
  // not known here (late quads, loads) sets the full range.
  reg [QM_Z_W-1:0] min_q[0:ZS_BANKS-1][0:ZS_BANK_DEPTH-1];
  reg [QM_Z_W-1:0] max_q[0:ZS_BANKS-1][0:ZS_BANK_DEPTH-1];

  wire [1:0] sum_bank = {sum_stamp[3], sum_stamp[0]};
  wire [ZS_BANK_AW-1:0] sum_entry = {sum_ctx, sum_stamp[5:4], sum_stamp[2:1]};
  wire [1:0] poison_bank = {poison_qpos[5], poison_qpos[1]};
  wire [ZS_BANK_AW-1:0] poison_entry = {poison_ctx, poison_qpos[7:6], poison_qpos[3:2]};
  wire sum_known = sum_exact && !sum_write;
  wire unused_quad = &{1'b0, poison_qpos[4], poison_qpos[0]};

  integer b;
  integer e;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < ZS_BANKS; b = b + 1) begin
        for (e = 0; e < ZS_BANK_DEPTH; e = e + 1) begin
          min_q[b][e] <= {QM_Z_W{1'b0}};
          max_q[b][e] <= Z_MAX;
        end
      end
    end else begin
      if (clear_valid) begin
        for (b = 0; b < ZS_BANKS; b = b + 1) begin
          for (e = 0; e < ZS_BANK_DEPTH; e = e + 1) begin
            if (e[5:4] == clear_ctx) begin
              min_q[b][e] <= clear_depth;
              max_q[b][e] <= clear_depth;
            end
          end
        end
      end
      if (sum_valid) begin
        min_q[sum_bank][sum_entry] <= sum_known ? sum_min : {QM_Z_W{1'b0}};
        max_q[sum_bank][sum_entry] <= sum_known ? sum_max : Z_MAX;
      end
      if (poison_valid) begin
        min_q[poison_bank][poison_entry] <= {QM_Z_W{1'b0}};
        max_q[poison_bank][poison_entry] <= Z_MAX;
      end
    end
  end

  // ===========================================================================
  // Report, one cycle after the range write
  // ===========================================================================
  reg                  rep_valid_q;
  reg [ZS_BANK_AW-1:0] rep_entry_q;
  reg                  rep_exact_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rep_valid_q <= 1'b0;
    else rep_valid_q <= sum_valid && !sum_write && !ax_abort;
  end

  always @(posedge clk) begin
    rep_entry_q <= sum_entry;
    rep_exact_q <= sum_exact;
  end

  // Pairs of banks first, then the block
  reg [QM_Z_W-1:0] pair_min_q[0:1];
  reg [QM_Z_W-1:0] pair_max_q[0:1];
  reg [ZS_BANK_AW-1:0] pair_entry_q;
  reg pair_exact_q;
  reg pair_valid_q;

  integer k;
  always @(posedge clk) begin
    for (k = 0; k < 2; k = k + 1) begin
      pair_min_q[k] <= (min_q[2*k][rep_entry_q] < min_q[2*k+1][rep_entry_q]) ?
          min_q[2*k][rep_entry_q] : min_q[2*k+1][rep_entry_q];
      pair_max_q[k] <= (max_q[2*k][rep_entry_q] > max_q[2*k+1][rep_entry_q]) ?
          max_q[2*k][rep_entry_q] : max_q[2*k+1][rep_entry_q];
    end
    pair_entry_q <= rep_entry_q;
    pair_exact_q <= rep_exact_q;
  end

  reg report_valid_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_q   <= 1'b0;
      report_valid_q <= 1'b0;
    end else begin
      pair_valid_q   <= rep_valid_q && !ax_abort;
      report_valid_q <= pair_valid_q && !ax_abort;
    end
  end

  assign zs_ra_hiz_valid = report_valid_q && !ax_abort;
  assign report_busy = rep_valid_q || pair_valid_q || report_valid_q;

  always @(posedge clk) begin
    zs_ra_hiz_ctx    <= pair_entry_q[ZS_BANK_AW-1:4];
    zs_ra_hiz_blk    <= pair_entry_q[3:0];
    zs_ra_hiz_narrow <= pair_exact_q;
    zs_ra_hiz_min    <= (pair_min_q[0] < pair_min_q[1]) ? pair_min_q[0] : pair_min_q[1];
    zs_ra_hiz_max    <= (pair_max_q[0] > pair_max_q[1]) ? pair_max_q[0] : pair_max_q[1];
  end

endmodule
