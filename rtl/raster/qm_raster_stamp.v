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
    ra_zs_data,
    cnt_valid,
    cnt_ctx,
    cnt_blk,
    cnt_sent,
    cnt_last,
    stamp_busy
);

  // Shared definitions, not all used here
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../raster/qm_raster_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ax_abort;
  input wire walk_valid;
  input wire [RA_JB_W-1:0] walk_job;
  input wire [2:0] walk_sx;
  input wire [2:0] walk_sy;
  input wire walk_last;
  output wire walk_enable;
  output wire ra_zs_valid;
  input wire ra_zs_ready;
  output wire [QM_ST_W-1:0] ra_zs_data;
  output wire cnt_valid;
  output wire [QM_CTX_W-1:0] cnt_ctx;
  output wire [QM_HIZ_BLK_W-1:0] cnt_blk;
  output wire cnt_sent;
  output wire cnt_last;
  output wire stamp_busy;

  localparam integer NS = QM_STAMP_MASK_W;
  localparam integer ZW = QM_ZP_W;

  // Sample offsets in 1/16 pixel, sample s at bits 4s
  localparam [15:0] SPOS_X = {QM_SPOS_X3, QM_SPOS_X2, QM_SPOS_X1, QM_SPOS_X0};
  localparam [15:0] SPOS_Y = {QM_SPOS_Y3, QM_SPOS_Y2, QM_SPOS_Y1, QM_SPOS_Y0};

  // Mask bit of pixel (px, py) of the stamp and sample s
  function automatic integer bit_of(input integer px, input integer py, input integer s);
    bit_of = 16 * (2 * (py / 2) + px / 2) + 4 * (2 * (py % 2) + px % 2) + s;
  endfunction

  // Multiple of x for the pixel steps 0 to 3 and 4 (sx bit 2)
  function automatic [ZW-1:0] times_step(input [ZW-1:0] x1, input [ZW-1:0] x3, input [1:0] k);
    case (k)
      2'd0:    times_step = {ZW{1'b0}};
      2'd1:    times_step = x1;
      2'd2:    times_step = x1 << 1;
      default: times_step = x3;
    endcase
  endfunction

  // Multiple of x for the sample positions 2, 6, 10 and 14 of the pattern
  function automatic [ZW-1:0] times_pos(input [ZW-1:0] x1, input [ZW-1:0] x3, input [ZW-1:0] x10,
                                        input [ZW-1:0] x14, input [3:0] pos);
    case (pos)
      4'd2:    times_pos = x1 << 1;
      4'd6:    times_pos = x3 << 1;
      4'd10:   times_pos = x10;
      4'd14:   times_pos = x14;
      default: times_pos = {ZW{1'b0}};
    endcase
  endfunction

  function automatic [ZW-1:0] extend(input [QM_EDGE_AB_W-1:0] value);
    extend = {{(ZW - QM_EDGE_AB_W) {value[QM_EDGE_AB_W-1]}}, value};
  endfunction

  // z = clamp(floor((t + 2^19) / 2^20)) with t read as a signed 48-bit value
  function automatic [QM_Z_W-1:0] round_depth(input [ZW-1:0] t);
    reg [ZW-QM_ZP_FRAC-1:0] whole;
    reg [  ZW-QM_ZP_FRAC:0] rounded;
    begin
      whole   = t[ZW-1:QM_ZP_FRAC];
      rounded = {whole[ZW-QM_ZP_FRAC-1], whole} + {{(ZW - QM_ZP_FRAC) {1'b0}}, t[QM_ZP_FRAC-1]};
      if (rounded[ZW-QM_ZP_FRAC]) round_depth = {QM_Z_W{1'b0}};
      else if (rounded[ZW-QM_ZP_FRAC-1:QM_Z_W] != {(ZW - QM_ZP_FRAC - QM_Z_W) {1'b0}})
        round_depth = {QM_Z_W{1'b1}};
      else round_depth = rounded[QM_Z_W-1:0];
    end
  endfunction

  wire skid_ready;
  wire enable = skid_ready;
  assign walk_enable = enable;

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

  // Header and position ride along every stage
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

  // ===========================================================================
  // Stage 1: small multiples of the plane terms, pixel clip
  // ===========================================================================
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
      w_px = {1'b0, walk_sx, 2'b00} + 6'(p % 4);
      w_py = {1'b0, walk_sy, 2'b00} + 6'(p / 4);
      w_inbox[p] = (w_px >= w_xlo) && (w_px < w_xhi) && (w_py >= w_ylo) && (w_py < w_yhi);
    end
  end

  // Terms 0..2 are the edges A and B, term 3 the plane
  reg [ZW-1:0] x1_s1[0:3];
  reg [ZW-1:0] x3_s1[0:3];
  reg [ZW-1:0] x10_s1[0:3];
  reg [ZW-1:0] x14_s1[0:3];
  reg [ZW-1:0] y1_s1[0:3];
  reg [ZW-1:0] y3_s1[0:3];
  reg [ZW-1:0] y10_s1[0:3];
  reg [ZW-1:0] y14_s1[0:3];
  reg [ZW-1:0] c_s1[0:3];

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

  integer e1;
  always @(posedge clk) begin
    if (enable) begin
      for (e1 = 0; e1 < 4; e1 = e1 + 1) begin
        x1_s1[e1]  <= w_x[e1];
        x3_s1[e1]  <= w_x[e1] + (w_x[e1] << 1);
        x10_s1[e1] <= (w_x[e1] << 3) + (w_x[e1] << 1);
        x14_s1[e1] <= (w_x[e1] << 4) - (w_x[e1] << 1);
        y1_s1[e1]  <= w_y[e1];
        y3_s1[e1]  <= w_y[e1] + (w_y[e1] << 1);
        y10_s1[e1] <= (w_y[e1] << 3) + (w_y[e1] << 1);
        y14_s1[e1] <= (w_y[e1] << 4) - (w_y[e1] << 1);
        c_s1[e1]   <= w_c[e1];
      end
    end
  end

  // ===========================================================================
  // Stage 2: stamp column and row steps, offsets inside the stamp
  // ===========================================================================
  // Edge steps are in 1/256 pixel (pixel 256, sample 16), plane steps in
  // 1/16 pixel (pixel 16, sample 1). The shifts below are applied later.
  reg [ZW-1:0] col_s2 [0:3];
  reg [ZW-1:0] rowstep_s2[0:3];
  reg [ZW-1:0] du_s2  [0:3][0:15];
  reg [ZW-1:0] dv_s2  [0:3][0:15];
  reg [ZW-1:0] c_s2   [0:3];

  integer e2;
  integer k2;
  integer s2;
  always @(posedge clk) begin
    if (enable) begin
      for (e2 = 0; e2 < 4; e2 = e2 + 1) begin
        col_s2[e2] <= times_step(
            x1_s1[e2], x3_s1[e2], sx_q[1][1:0]
        ) + (sx_q[1][2] ? (x1_s1[e2] << 2) : {ZW{1'b0}});
        rowstep_s2[e2] <= times_step(
            y1_s1[e2], y3_s1[e2], sy_q[1][1:0]
        ) + (sy_q[1][2] ? (y1_s1[e2] << 2) : {ZW{1'b0}});
        c_s2[e2] <= c_s1[e2];
        for (k2 = 0; k2 < 4; k2 = k2 + 1) begin
          for (s2 = 0; s2 < 4; s2 = s2 + 1) begin
            if (e2 < 3) begin
              du_s2[e2][4*k2+s2] <= (times_step(
                  x1_s1[e2], x3_s1[e2], 2'(k2)
              ) << 8) + (times_pos(
                  x1_s1[e2], x3_s1[e2], x10_s1[e2], x14_s1[e2], SPOS_X[4*s2+:4]
              ) << 4);
              dv_s2[e2][4*k2+s2] <= (times_step(
                  y1_s1[e2], y3_s1[e2], 2'(k2)
              ) << 8) + (times_pos(
                  y1_s1[e2], y3_s1[e2], y10_s1[e2], y14_s1[e2], SPOS_Y[4*s2+:4]
              ) << 4);
            end else begin
              du_s2[e2][4*k2+s2] <= (times_step(
                  x1_s1[e2], x3_s1[e2], 2'(k2)
              ) << 4) + times_pos(
                  x1_s1[e2], x3_s1[e2], x10_s1[e2], x14_s1[e2], SPOS_X[4*s2+:4]
              );
              dv_s2[e2][4*k2+s2] <= (times_step(
                  y1_s1[e2], y3_s1[e2], 2'(k2)
              ) << 4) + times_pos(
                  y1_s1[e2], y3_s1[e2], y10_s1[e2], y14_s1[e2], SPOS_Y[4*s2+:4]
              );
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stage 3: value at the stamp column
  // ===========================================================================
  reg     [ZW-1:0] col_s3    [0:3];
  reg     [ZW-1:0] rowstep_s3[0:3];
  reg     [ZW-1:0] du_s3     [0:3] [0:15];
  reg     [ZW-1:0] dv_s3     [0:3] [0:15];

  integer          e3;
  integer          k3;
  always @(posedge clk) begin
    if (enable) begin
      for (e3 = 0; e3 < 4; e3 = e3 + 1) begin
        col_s3[e3]     <= c_s2[e3] + (col_s2[e3] << ((e3 < 3) ? 10 : 6));
        rowstep_s3[e3] <= rowstep_s2[e3] << ((e3 < 3) ? 10 : 6);
        for (k3 = 0; k3 < 16; k3 = k3 + 1) begin
          du_s3[e3][k3] <= du_s2[e3][k3];
          dv_s3[e3][k3] <= dv_s2[e3][k3];
        end
      end
    end
  end

  // ===========================================================================
  // Stage 4: value at the stamp origin
  // ===========================================================================
  // The edge value is limited to 2^37 in magnitude, which keeps its sign
  // everywhere inside the stamp because the offsets stay below 2^36.
  function automatic [ZW-1:0] limit_origin(input [ZW-1:0] v);
    if (v[ZW-1:RA_ES_LIMIT] == {(ZW - RA_ES_LIMIT) {v[ZW-1]}}) limit_origin = v;
    else if (v[ZW-1]) limit_origin = -(ZW'(1) << RA_ES_LIMIT);
    else limit_origin = ZW'(1) << RA_ES_LIMIT;
  endfunction

  reg [ZW-1:0] org_s4[0:3];
  reg [ZW-1:0] du_s4[0:3][0:15];
  reg [ZW-1:0] dv_s4[0:3][0:15];

  integer e4;
  integer k4;
  always @(posedge clk) begin
    if (enable) begin
      for (e4 = 0; e4 < 4; e4 = e4 + 1) begin
        org_s4[e4] <= (e4 < 3) ? limit_origin(
            col_s3[e4] + rowstep_s3[e4]
        ) : col_s3[e4] + rowstep_s3[e4];
        for (k4 = 0; k4 < 16; k4 = k4 + 1) begin
          du_s4[e4][k4] <= du_s3[e4][k4];
          dv_s4[e4][k4] <= dv_s3[e4][k4];
        end
      end
    end
  end

  // ===========================================================================
  // Stage 5: rows, (row py, sample s) at index 4 py + s
  // ===========================================================================
  reg [ZW-1:0] row_s5[0:3][0:15];
  reg [ZW-1:0] du_s5[0:3][0:15];

  integer e5;
  integer k5;
  always @(posedge clk) begin
    if (enable) begin
      for (e5 = 0; e5 < 4; e5 = e5 + 1) begin
        for (k5 = 0; k5 < 16; k5 = k5 + 1) begin
          row_s5[e5][k5] <= org_s4[e5] + dv_s4[e5][k5];
          du_s5[e5][k5]  <= du_s4[e5][k5];
        end
      end
    end
  end

  // ===========================================================================
  // Stage 6: samples in mask bit order
  // ===========================================================================
  reg [NS-1:0] mask_s6;
  reg [ZW-1:0] t_s6[0:NS-1];

  reg [NS-1:0] s5_mask;
  reg [ZW-1:0] s5_t[0:NS-1];
  reg [ZW-1:0] s5_edge;

  integer px;
  integer py;
  integer sm;
  integer e6;
  always @(*) begin
    for (py = 0; py < 4; py = py + 1) begin
      for (px = 0; px < 4; px = px + 1) begin
        for (sm = 0; sm < 4; sm = sm + 1) begin
          s5_mask[bit_of(px, py, sm)] = inbox_q[5][4*py+px];
          for (e6 = 0; e6 < 3; e6 = e6 + 1) begin
            s5_edge = row_s5[e6][4*py+sm] + du_s5[e6][4*px+sm];
            if (s5_edge[RA_ER_W-1]) s5_mask[bit_of(px, py, sm)] = 1'b0;
          end
          s5_t[bit_of(px, py, sm)] = row_s5[3][4*py+sm] + du_s5[3][4*px+sm];
        end
      end
    end
  end

  integer k6;
  always @(posedge clk) begin
    if (enable) begin
      mask_s6 <= s5_mask;
      for (k6 = 0; k6 < NS; k6 = k6 + 1) t_s6[k6] <= s5_t[k6];
    end
  end

  // ===========================================================================
  // Stage 7: sample depth
  // ===========================================================================
  reg     [    NS-1:0] mask_s7;
  reg     [QM_Z_W-1:0] z_s7    [0:NS-1];

  integer              k7;
  always @(posedge clk) begin
    if (enable) begin
      mask_s7 <= mask_s6;
      for (k7 = 0; k7 < NS; k7 = k7 + 1) z_s7[k7] <= round_depth(t_s6[k7]);
    end
  end

  // ===========================================================================
  // Output, empty stamps dropped
  // ===========================================================================

  wire out_tri = (hdr_q[STAGES][QM_ST_KIND_LSB+:QM_KIND_W] == QM_KIND_TRI);
  wire out_push = valid_q[STAGES] && (!out_tri || (mask_s7 != {NS{1'b0}}));

  wire [QM_ST_W-1:0] out_stamp;
  assign out_stamp[QM_ST_KIND_LSB+:RA_JB_HDR_W] = hdr_q[STAGES];
  assign out_stamp[QM_ST_STAMP_LSB+:QM_STAMP_W] = {sy_q[STAGES], sx_q[STAGES]};
  assign out_stamp[QM_ST_MASK_LSB+:NS] = mask_s7;

  genvar gz;
  generate
    for (gz = 0; gz < NS; gz = gz + 1) begin : gen_depth
      assign out_stamp[QM_ST_DEPTH_LSB+gz*QM_Z_W+:QM_Z_W] = z_s7[gz];
    end
  endgenerate

  // Output slice with a skid entry, so the pipeline enable comes from a flop
  reg                out_valid_q;
  reg  [QM_ST_W-1:0] out_data_q;
  reg                skid_valid_q;
  reg  [QM_ST_W-1:0] skid_data_q;

  wire               in_push = out_push && enable;
  wire               out_fire = out_valid_q && ra_zs_ready;

  assign skid_ready = !skid_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (ax_abort) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (!out_valid_q || out_fire) begin
      out_valid_q  <= in_push || skid_valid_q;
      skid_valid_q <= 1'b0;
    end else if (in_push) begin
      skid_valid_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!out_valid_q || out_fire) out_data_q <= skid_valid_q ? skid_data_q : out_stamp;
    if (in_push && out_valid_q && !ra_zs_ready) skid_data_q <= out_stamp;
  end

  assign ra_zs_valid = out_valid_q && !ax_abort;
  assign ra_zs_data = out_data_q;

  assign cnt_valid  = valid_q[STAGES] && out_tri && enable && !ax_abort;
  assign cnt_ctx    = hdr_q[STAGES][QM_ST_CTX_LSB+:QM_CTX_W];
  assign cnt_blk    = {sy_q[STAGES][2:1], sx_q[STAGES][2:1]};
  assign cnt_sent   = (mask_s7 != {NS{1'b0}});
  assign cnt_last   = last_q[STAGES];
  assign stamp_busy = (valid_q != {STAGES{1'b0}}) || ra_zs_valid;

endmodule
