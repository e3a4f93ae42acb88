// =============================================================================
// qm_raster_hiz.v : HiZ table, block test, widening and narrowing
// =============================================================================

module qm_raster_hiz (
    clk,
    rst_n,
    ax_abort,
    prim_valid,
    prim_ready,
    prim_job,
    prim_edge_blks,
    prim_zlo,
    prim_zhi,
    prim_zfunc,
    prim_can_reject,
    prim_zwrite,
    prim_zout,
    job_valid,
    job_ready,
    job_data,
    rs_ra_hiz_valid,
    rs_ra_hiz_ctx,
    rs_ra_hiz_min,
    rs_ra_hiz_max,
    zs_ra_hiz_valid,
    zs_ra_hiz_ctx,
    zs_ra_hiz_blk,
    zs_ra_hiz_narrow,
    zs_ra_hiz_min,
    zs_ra_hiz_max,
    cnt_valid,
    cnt_ctx,
    cnt_blk,
    cnt_sent,
    cnt_last,
    hiz_busy,
    hiz_rejected
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../raster/qm_raster_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ax_abort;
  input wire prim_valid;
  output wire prim_ready;
  input wire [RA_JB_W-1:0] prim_job;
  input wire [RA_BLOCKS-1:0] prim_edge_blks;
  input wire [QM_Z_W-1:0] prim_zlo;
  input wire [QM_Z_W-1:0] prim_zhi;
  input wire [QM_CMP_W-1:0] prim_zfunc;
  input wire prim_can_reject;
  input wire prim_zwrite;
  input wire prim_zout;
  output wire job_valid;
  input wire job_ready;
  output wire [RA_JB_W-1:0] job_data;
  input wire rs_ra_hiz_valid;
  input wire [QM_CTX_W-1:0] rs_ra_hiz_ctx;
  input wire [QM_Z_W-1:0] rs_ra_hiz_min;
  input wire [QM_Z_W-1:0] rs_ra_hiz_max;
  input wire zs_ra_hiz_valid;
  input wire [QM_CTX_W-1:0] zs_ra_hiz_ctx;
  input wire [QM_HIZ_BLK_W-1:0] zs_ra_hiz_blk;
  input wire zs_ra_hiz_narrow;
  input wire [QM_Z_W-1:0] zs_ra_hiz_min;
  input wire [QM_Z_W-1:0] zs_ra_hiz_max;
  input wire cnt_valid;
  input wire [QM_CTX_W-1:0] cnt_ctx;
  input wire [QM_HIZ_BLK_W-1:0] cnt_blk;
  input wire cnt_sent;
  input wire cnt_last;
  output wire hiz_busy;
  output wire [RA_BLOCKS-1:0] hiz_rejected;

  localparam [QM_Z_W-1:0] Z_MAX = {QM_Z_W{1'b1}};

  // ---------------------------------------------------------------------------
  // Block range test
  // ---------------------------------------------------------------------------
  // True when the compare fails for every depth in [zlo, zhi] against every
  // stored depth in [hmin, hmax].
  function automatic fails_all(input [2:0] func, input [QM_Z_W-1:0] zlo, input [QM_Z_W-1:0] zhi,
                               input [QM_Z_W-1:0] hmin, input [QM_Z_W-1:0] hmax);
    begin
      case (func)
        QM_CMP_NEVER:    fails_all = 1'b1;
        QM_CMP_LESS:     fails_all = (zlo >= hmax);
        QM_CMP_EQUAL:    fails_all = (zhi < hmin) || (zlo > hmax);
        QM_CMP_LEQUAL:   fails_all = (zlo > hmax);
        QM_CMP_GREATER:  fails_all = (zhi <= hmin);
        QM_CMP_NOTEQUAL: fails_all = (zlo == zhi) && (hmin == hmax) && (zlo == hmin);
        QM_CMP_GEQUAL:   fails_all = (zhi < hmin);
        default:         fails_all = 1'b0;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Table, one entry per context and block
  // ---------------------------------------------------------------------------
  reg [QM_Z_W-1:0] hmin_q[0:RA_HIZ_ENTRIES-1];
  reg [QM_Z_W-1:0] hmax_q[0:RA_HIZ_ENTRIES-1];
  reg [RA_CNT_W-1:0] count_q[0:RA_HIZ_ENTRIES-1];

  wire [QM_CTX_W-1:0] prim_ctx = prim_job[RA_JB_HDR_LSB+QM_ST_CTX_LSB+:QM_CTX_W];
  wire prim_tri = (prim_job[RA_JB_HDR_LSB+QM_ST_KIND_LSB+:QM_KIND_W] == QM_KIND_TRI);
  wire prim_fire = prim_valid && prim_ready;

  reg [RA_BLOCKS-1:0] reject;
  integer b;
  always @(*) begin
    for (b = 0; b < RA_BLOCKS; b = b + 1) begin
      reject[b] = prim_can_reject && fails_all(
          prim_zfunc, prim_zlo, prim_zhi, hmin_q[{prim_ctx, b[3:0]}], hmax_q[{prim_ctx, b[3:0]}]);
    end
  end

  wire [RA_BLOCKS-1:0] emit = prim_tri ? (prim_edge_blks & ~reject) : {RA_BLOCKS{1'b0}};
  wire [QM_Z_W-1:0] widen_lo = prim_zout ? {QM_Z_W{1'b0}} : prim_zlo;
  wire [QM_Z_W-1:0] widen_hi = prim_zout ? Z_MAX : prim_zhi;
  wire widen = prim_zwrite || prim_zout;

  assign hiz_rejected = (prim_fire && prim_tri) ? (prim_edge_blks & reject) : {RA_BLOCKS{1'b0}};

  // ---------------------------------------------------------------------------
  // Range and count update
  // ---------------------------------------------------------------------------
  // A narrowing report lands only when the block count drops to zero with it,
  // because any stamp still in flight may hold a write the report did not
  // see. The report is intersected with the range, since both bound the block.
  integer n;
  reg [RA_CNT_W-1:0] count_next[0:RA_HIZ_ENTRIES-1];
  reg [RA_HIZ_ENTRIES-1:0] emit_here;
  reg [RA_HIZ_ENTRIES-1:0] report_here;
  reg [RA_HIZ_ENTRIES-1:0] stamp_here;

  always @(*) begin
    for (n = 0; n < RA_HIZ_ENTRIES; n = n + 1) begin
      emit_here[n] = prim_fire && (prim_ctx == n[5:4]) && emit[n%RA_BLOCKS];
      report_here[n] = zs_ra_hiz_valid && ({zs_ra_hiz_ctx, zs_ra_hiz_blk} == n[5:0]);
      stamp_here[n] = cnt_valid && ({cnt_ctx, cnt_blk} == n[5:0]);
      count_next[n]  = count_q[n] + {{(RA_CNT_W - 1) {1'b0}}, emit_here[n]} +
                       {{(RA_CNT_W - 1) {1'b0}}, stamp_here[n] && cnt_sent} -
                       {{(RA_CNT_W - 1) {1'b0}}, stamp_here[n] && cnt_last} -
                       {{(RA_CNT_W - 1) {1'b0}}, report_here[n]};
    end
  end

  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < RA_HIZ_ENTRIES; i = i + 1) begin
        hmin_q[i]  <= {QM_Z_W{1'b0}};
        hmax_q[i]  <= Z_MAX;
        count_q[i] <= {RA_CNT_W{1'b0}};
      end
    end else if (ax_abort) begin
      for (i = 0; i < RA_HIZ_ENTRIES; i = i + 1) begin
        hmin_q[i]  <= {QM_Z_W{1'b0}};
        hmax_q[i]  <= Z_MAX;
        count_q[i] <= {RA_CNT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < RA_HIZ_ENTRIES; i = i + 1) begin
        count_q[i] <= count_next[i];
        if (rs_ra_hiz_valid && (rs_ra_hiz_ctx == i[5:4])) begin
          hmin_q[i] <= rs_ra_hiz_min;
          hmax_q[i] <= rs_ra_hiz_max;
        end else if (emit_here[i] && widen) begin
          if (widen_lo < hmin_q[i]) hmin_q[i] <= widen_lo;
          if (widen_hi > hmax_q[i]) hmax_q[i] <= widen_hi;
        end else if (report_here[i] && zs_ra_hiz_narrow &&
                     (count_next[i] == {RA_CNT_W{1'b0}})) begin
          if (zs_ra_hiz_min > hmin_q[i]) hmin_q[i] <= zs_ra_hiz_min;
          if (zs_ra_hiz_max < hmax_q[i]) hmax_q[i] <= zs_ra_hiz_max;
        end
      end
    end
  end

  // Flat views for the checker
  wire [  RA_HIZ_ENTRIES*QM_Z_W-1:0] hmin_flat;
  wire [  RA_HIZ_ENTRIES*QM_Z_W-1:0] hmax_flat;
  wire [RA_HIZ_ENTRIES*RA_CNT_W-1:0] count_flat;

  genvar gf;
  generate
    for (gf = 0; gf < RA_HIZ_ENTRIES; gf = gf + 1) begin : gen_flat
      assign hmin_flat[gf*QM_Z_W+:QM_Z_W] = hmin_q[gf];
      assign hmax_flat[gf*QM_Z_W+:QM_Z_W] = hmax_q[gf];
      assign count_flat[gf*RA_CNT_W+:RA_CNT_W] = count_q[gf];
    end
  endgenerate

  wire unused_flat = &{1'b0, hmin_flat, hmax_flat, count_flat};

  // ---------------------------------------------------------------------------
  // Job output
  // ---------------------------------------------------------------------------
  assign prim_ready = job_ready;
  assign job_valid  = prim_valid;
  assign job_data   = {emit, prim_job[RA_JB_BLKS_LSB-1:0]};

  // The block field of the incoming job is replaced by the emitted blocks
  wire unused_blks = &{1'b0, prim_job[RA_JB_BLKS_LSB+:RA_BLOCKS]};

  reg any_count;
  integer j;
  always @(*) begin
    any_count = 1'b0;
    for (j = 0; j < RA_HIZ_ENTRIES; j = j + 1) begin
      if (count_q[j] != {RA_CNT_W{1'b0}}) any_count = 1'b1;
    end
  end

  assign hiz_busy = any_count;

endmodule
