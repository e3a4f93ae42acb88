// =============================================================================
// qm_raster_stamp.v : per-stamp coverage and sample depth
// =============================================================================

module qm_raster_stamp (
    clk,
    rst_n,
    ax_abort,
    walk_valid,
    walk_job,
    walk_sx,
    walk_sy,
    walk_last,
    walk_enable,
    ra_zs_valid,
    ra_zs_ready,
    ra_zs_head,
    ra_zs_depth,
    cnt_valid,
    cnt_ctx,
    cnt_blk,
    cnt_sent,
    cnt_last,
    stamp_busy
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../raster/qm_raster_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ax_abort;
  input wire walk_valid;
  input wire [RA_JB_W-1:0] walk_job;
  input wire [RA_SXY_W-1:0] walk_sx;
  input wire [RA_SXY_W-1:0] walk_sy;
  input wire walk_last;
  output wire walk_enable;
  output wire ra_zs_valid;
  input wire ra_zs_ready;
  output wire [QM_ST_DEPTH_LSB-1:0] ra_zs_head;
  output wire [QM_ST_W-QM_ST_DEPTH_LSB-1:0] ra_zs_depth;
  output wire cnt_valid;
  output wire [QM_CTX_W-1:0] cnt_ctx;
  output wire [QM_HIZ_BLK_W-1:0] cnt_blk;
  output wire cnt_sent;
  output wire cnt_last;
  output wire stamp_busy;

  localparam integer NS = QM_STAMP_MASK_W;
  localparam integer ZW = QM_ZP_W;

  function automatic [ZW-1:0] extend(input [QM_EDGE_AB_W-1:0] value);
    extend = {{(ZW - QM_EDGE_AB_W) {value[QM_EDGE_AB_W-1]}}, value};
  endfunction

  wire skid_ready;
  wire enable = skid_ready;

  localparam integer STAGES = 7;
  reg [STAGES:1] valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {STAGES{1'b0}};
    end else if (ax_abort) begin
      valid_q <= {STAGES{1'b0}};
    end else if (enable) begin
      valid_q <= {valid_q[STAGES-1:1], walk_valid};
    end
  end

  reg [15:0] w_inbox;

  // Header and position pipeline
  reg [RA_JB_HDR_W-1:0] hdr_q[1:STAGES];
  reg [2:0] sx_q[1:STAGES];
  reg [2:0] sy_q[1:STAGES];
  reg last_q[1:STAGES];
  reg [15:0] inbox_q[1:STAGES-1];

  integer h;
  always @(posedge clk) begin
    if (enable) begin
      hdr_q[1] <= walk_job[RA_JB_HDR_LSB+:RA_JB_HDR_W];
      sx_q[1] <= walk_sx;
      sy_q[1] <= walk_sy;
      last_q[1] <= walk_last;
      inbox_q[1] <= w_inbox;
      for (h = 2; h <= STAGES; h = h + 1) begin
        hdr_q[h]  <= hdr_q[h-1];
        sx_q[h]   <= sx_q[h-1];
        sy_q[h]   <= sy_q[h-1];
        last_q[h] <= last_q[h-1];
      end
      for (h = 2; h < STAGES; h = h + 1) inbox_q[h] <= inbox_q[h-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Pixel clip and term inputs
  // ---------------------------------------------------------------------------
  wire [ZW-1:0] w_za = walk_job[RA_JB_ZA_LSB+:ZW];
  wire [ZW-1:0] w_zb = walk_job[RA_JB_ZB_LSB+:ZW];
  wire [RA_BOX_W-1:0] w_xlo = walk_job[RA_JB_XLO_LSB+:RA_BOX_W];
  wire [RA_BOX_W-1:0] w_xhi = walk_job[RA_JB_XHI_LSB+:RA_BOX_W];
  wire [RA_BOX_W-1:0] w_ylo = walk_job[RA_JB_YLO_LSB+:RA_BOX_W];
  wire [RA_BOX_W-1:0] w_yhi = walk_job[RA_JB_YHI_LSB+:RA_BOX_W];
  reg [5:0] w_px;
  reg [5:0] w_py;

  integer p;
  always @(*) begin
    for (p = 0; p < 16; p = p + 1) begin
      w_px = {1'b0, walk_sx, 2'b00} + {4'd0, p[1:0]};
      w_py = {1'b0, walk_sy, 2'b00} + {4'd0, p[3:2]};
      w_inbox[p] = (w_px >= w_xlo) && (w_px < w_xhi) && (w_py >= w_ylo) && (w_py < w_yhi);
    end
  end

  // Terms 0..2 are the edges A and B, term 3 the plane
  reg [ZW-1:0] w_x[0:3];
  reg [ZW-1:0] w_y[0:3];
  reg [ZW-1:0] w_c[0:3];
  integer e;
  always @(*) begin
    for (e = 0; e < 3; e = e + 1) begin
      w_x[e] = extend(walk_job[RA_JB_A0_LSB+e*RA_JB_EDGE_W+:QM_EDGE_AB_W]);
      w_y[e] = extend(walk_job[RA_JB_A0_LSB+e*RA_JB_EDGE_W+QM_EDGE_AB_W+:QM_EDGE_AB_W]);
      w_c[e] = {
        {(ZW - RA_EC_W) {walk_job[RA_JB_A0_LSB+e*RA_JB_EDGE_W+2*QM_EDGE_AB_W+RA_EC_W-1]}},
        walk_job[RA_JB_A0_LSB+e*RA_JB_EDGE_W+2*QM_EDGE_AB_W+:RA_EC_W]
      };
    end
    w_x[3] = w_za;
    w_y[3] = w_zb;
    w_c[3] = walk_job[RA_JB_ZC_LSB+:ZW];
  end

  // ---------------------------------------------------------------------------
  // Stages 1 to 5: edge coverage, depth rows and column offsets
  // ---------------------------------------------------------------------------
  wire [ 3*NS-1:0] outside_s5;
  wire [16*ZW-1:0] depth_row_s5;
  wire [16*ZW-1:0] depth_col_s5;

  genvar ge;
  generate
    for (ge = 0; ge < 3; ge = ge + 1) begin : gen_edge
      qm_raster_edge u_edge (
          .clk       (clk),
          .en        (enable),
          .x_in      (w_x[ge]),
          .y_in      (w_y[ge]),
          .c_in      (w_c[ge]),
          .sx_s1     (sx_q[1]),
          .sy_s1     (sy_q[1]),
          .outside_s5(outside_s5[ge*NS+:NS])
      );
    end
  endgenerate

  qm_raster_term #(
      .EDGE(0)
  ) u_depth (
      .clk   (clk),
      .en    (enable),
      .x_in  (w_x[3]),
      .y_in  (w_y[3]),
      .c_in  (w_c[3]),
      .sx_s1 (sx_q[1]),
      .sy_s1 (sy_q[1]),
      .row_s5(depth_row_s5),
      .col_s5(depth_col_s5)
  );

  // ---------------------------------------------------------------------------
  // Stages 6 and 7: sample coverage and depth
  // ---------------------------------------------------------------------------
  wire [NS-1:0] mask_s7;
  wire          out_load;
  wire          out_from_skid;
  wire          skid_load;

  qm_raster_sample u_sample (
      .clk          (clk),
      .en           (enable),
      .inbox_s5     (inbox_q[5]),
      .outside_s5   (outside_s5),
      .depth_row_s5 (depth_row_s5),
      .depth_col_s5 (depth_col_s5),
      .out_load     (out_load),
      .out_from_skid(out_from_skid),
      .skid_load    (skid_load),
      .mask_s7      (mask_s7),
      .out_depth    (ra_zs_depth)
  );

  // ---------------------------------------------------------------------------
  // Output, empty stamps dropped
  // ---------------------------------------------------------------------------

  wire out_tri = (hdr_q[STAGES][QM_ST_KIND_LSB+:QM_KIND_W] == QM_KIND_TRI);
  wire out_push = valid_q[STAGES] && (!out_tri || (mask_s7 != {NS{1'b0}}));

  wire [QM_ST_DEPTH_LSB-1:0] out_head;
  assign out_head[QM_ST_KIND_LSB+:RA_JB_HDR_W] = hdr_q[STAGES];
  assign out_head[QM_ST_STAMP_LSB+:QM_STAMP_W] = {sy_q[STAGES], sx_q[STAGES]};
  assign out_head[QM_ST_MASK_LSB+:NS] = mask_s7;

  // Output slice with a skid entry, so the pipeline enable comes from a flop.
  // The depth field of both entries is held in u_sample.
  reg                        out_valid_q;
  reg  [QM_ST_DEPTH_LSB-1:0] out_head_q;
  reg                        skid_valid_q;
  reg  [QM_ST_DEPTH_LSB-1:0] skid_head_q;

  // The walk enable and the port valid come from inverted copies of the skid
  // and valid flops, which also drive every stage enable and every output
  // bit. The inversion keeps synthesis from merging the copies.
  reg                        walk_enable_q;
  reg                        port_idle_q;

  wire                       in_push = out_push && enable;
  wire                       out_fire = out_valid_q && ra_zs_ready;

  assign skid_ready    = !skid_valid_q;
  assign out_load      = !out_valid_q || out_fire;
  assign out_from_skid = skid_valid_q;
  assign skid_load     = in_push && out_valid_q && !ra_zs_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q   <= 1'b0;
      skid_valid_q  <= 1'b0;
      walk_enable_q <= 1'b1;
      port_idle_q   <= 1'b1;
    end else if (ax_abort) begin
      out_valid_q   <= 1'b0;
      skid_valid_q  <= 1'b0;
      walk_enable_q <= 1'b1;
      port_idle_q   <= 1'b1;
    end else if (!out_valid_q || out_fire) begin
      out_valid_q   <= in_push || skid_valid_q;
      skid_valid_q  <= 1'b0;
      walk_enable_q <= 1'b1;
      port_idle_q   <= !(in_push || skid_valid_q);
    end else if (in_push) begin
      skid_valid_q  <= 1'b1;
      walk_enable_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (out_load) out_head_q <= out_from_skid ? skid_head_q : out_head;
    if (skid_load) skid_head_q <= out_head;
  end

  assign walk_enable = walk_enable_q;
  assign ra_zs_valid = !port_idle_q && !ax_abort;
  assign ra_zs_head  = out_head_q;

  assign cnt_valid  = valid_q[STAGES] && out_tri && enable && !ax_abort;
  assign cnt_ctx    = hdr_q[STAGES][QM_ST_CTX_LSB+:QM_CTX_W];
  assign cnt_blk    = {sy_q[STAGES][2:1], sx_q[STAGES][2:1]};
  assign cnt_sent   = (mask_s7 != {NS{1'b0}});
  assign cnt_last   = last_q[STAGES];
  assign stamp_busy = (valid_q != {STAGES{1'b0}}) || ra_zs_valid;

endmodule
