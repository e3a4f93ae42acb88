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

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../zs/qm_zs_defs.vh"
  `include "../zs/qm_zs_hot.vh"
  /* verilator lint_on UNUSEDPARAM */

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

  localparam [QM_Z_W-1:0] Z_MAX = {QM_Z_W{1'b1}};

  // ---------------------------------------------------------------------------
  // Range per stamp, one bank per stamp parity, entry {ctx, block}
  // ---------------------------------------------------------------------------
  // A range always holds every depth of its stamp, so a write of unknown
  // values (late quads, loads) sets the full range. Ranges sit in a RAM per
  // bank, overridden by two flags per entry (full for a late write, cleared for
  // a clear), and only the range write of a stamp reaches the RAM.

  wire [                1:0] sum_bank = {sum_stamp[3], sum_stamp[0]};
  wire [     ZS_BANK_AW-1:0] sum_entry = {sum_ctx, sum_stamp[5:4], sum_stamp[2:1]};
  wire [                1:0] poison_bank = {poison_qpos[5], poison_qpos[1]};
  wire [     ZS_BANK_AW-1:0] poison_entry = {poison_ctx, poison_qpos[7:6], poison_qpos[3:2]};
  wire                       sum_known = sum_exact && !sum_write;
  wire                       unused_quad = &{1'b0, poison_qpos[4], poison_qpos[0]};

  wire [  ZS_BANK_DEPTH-1:0] sum_hot = zs_hot64(sum_entry);
  wire [  ZS_BANK_DEPTH-1:0] poison_hot = zs_hot64(poison_entry);
  wire [       2*QM_Z_W-1:0] sum_range = sum_known ? {sum_max, sum_min} : {Z_MAX, {QM_Z_W{1'b0}}};

  // The report reads the entry written one cycle before. That write is not
  // yet in the RAM's read data, so its range is taken from a register.
  reg                        rep_valid_q;
  reg  [     ZS_BANK_AW-1:0] rep_entry_q;
  reg  [                1:0] rep_bank_q;
  reg                        rep_exact_q;
  reg  [       2*QM_Z_W-1:0] rep_range_q;
  wire [ZS_BANKS*QM_Z_W-1:0] rep_min;
  wire [ZS_BANKS*QM_Z_W-1:0] rep_max;

  genvar gb;
  genvar ge;
  generate
    for (gb = 0; gb < ZS_BANKS; gb = gb + 1) begin : gen_bank
      wire sum_here = sum_valid && (sum_bank == gb[1:0]);
      wire poison_here = poison_valid && (poison_bank == gb[1:0]);
      wire [2*QM_Z_W-1:0] ram_range;
      reg [ZS_BANK_DEPTH-1:0] rep_hot_q;
      reg [ZS_BANK_DEPTH-1:0] full_q;
      reg [ZS_BANK_DEPTH-1:0] cleared_q;

      (* keep *)
      always @(posedge clk) begin
        rep_hot_q <= sum_hot;
      end

      qm_ram_1r1w #(
          .DEPTH (ZS_BANK_DEPTH),
          .WIDTH (2 * QM_Z_W),
          .MASK_W(1)
      ) u_range (
          .clk    (clk),
          .wr_en  (sum_here),
          .wr_addr(sum_entry),
          .wr_data(sum_range),
          .wr_mask(1'b1),
          .rd_en  (sum_valid),
          .rd_addr(sum_entry),
          .rd_data(ram_range)
      );

      // Flags, a late write first, then a range write, then a clear
      for (ge = 0; ge < ZS_BANK_DEPTH; ge = ge + 1) begin : gen_entry
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            full_q[ge]    <= 1'b1;
            cleared_q[ge] <= 1'b0;
          end else if (poison_here && poison_hot[ge]) begin
            full_q[ge]    <= 1'b1;
            cleared_q[ge] <= 1'b0;
          end else if (sum_here && sum_hot[ge]) begin
            full_q[ge]    <= 1'b0;
            cleared_q[ge] <= 1'b0;
          end else if (clear_valid && (clear_ctx == ge[5:4])) begin
            full_q[ge]    <= 1'b0;
            cleared_q[ge] <= 1'b1;
          end
        end
      end

      wire rep_full = |(rep_hot_q & full_q);
      wire rep_cleared = |(rep_hot_q & cleared_q);
      wire [2*QM_Z_W-1:0] stored = (rep_bank_q == gb[1:0]) ? rep_range_q : ram_range;

      assign rep_min[gb*QM_Z_W+:QM_Z_W] = rep_full ? {QM_Z_W{1'b0}} :
                                          rep_cleared ? clear_depth : stored[0+:QM_Z_W];
      assign rep_max[gb*QM_Z_W+:QM_Z_W] = rep_full ? Z_MAX :
                                          rep_cleared ? clear_depth : stored[QM_Z_W+:QM_Z_W];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Report, one cycle after the range write
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rep_valid_q <= 1'b0;
    else rep_valid_q <= sum_valid && !sum_write && !ax_abort;
  end

  always @(posedge clk) begin
    rep_entry_q <= sum_entry;
    rep_bank_q  <= sum_bank;
    rep_exact_q <= sum_exact;
    rep_range_q <= sum_range;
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
      pair_min_q[k] <= (rep_min[2*k*QM_Z_W+:QM_Z_W] < rep_min[(2*k+1)*QM_Z_W+:QM_Z_W]) ?
          rep_min[2*k*QM_Z_W+:QM_Z_W] : rep_min[(2*k+1)*QM_Z_W+:QM_Z_W];
      pair_max_q[k] <= (rep_max[2*k*QM_Z_W+:QM_Z_W] > rep_max[(2*k+1)*QM_Z_W+:QM_Z_W]) ?
          rep_max[2*k*QM_Z_W+:QM_Z_W] : rep_max[(2*k+1)*QM_Z_W+:QM_Z_W];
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
