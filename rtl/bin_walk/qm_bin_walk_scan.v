// =============================================================================
// qm_bin_walk_scan.v : 8x8-tile block scan and block tests
// =============================================================================

module qm_bin_walk_scan (
    clk,
    rst_n,
    ax_abort,
    en,
    busy,
    tri_valid,
    tri_take,
    tri_kind,
    tri_seq,
    tri_ref,
    tri_box,
    tri_a,
    tri_b,
    tri_sab,
    tri_fsx,
    tri_fsy,
    tri_emax,
    tri_emin,
    tri_eg,
    blk_valid,
    blk_kind,
    blk_last,
    blk_skip,
    blk_accept,
    blk_range,
    blk_seq,
    blk_ref,
    blk_box,
    blk_a,
    blk_b,
    blk_sab,
    blk_eg
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ax_abort;
  input wire en;
  output wire busy;
  input wire tri_valid;
  output wire tri_take;
  input wire [QM_KIND_W-1:0] tri_kind;
  input wire [QM_SEQ_W-1:0] tri_seq;
  input wire [QM_REF_W-1:0] tri_ref;
  input wire [QM_BW_BOX_W-1:0] tri_box;
  input wire [QM_BW_AB_W-1:0] tri_a;
  input wire [QM_BW_AB_W-1:0] tri_b;
  input wire [QM_BW_EDGES_W-1:0] tri_sab;
  input wire [QM_BW_EDGES_W-1:0] tri_fsx;
  input wire [QM_BW_EDGES_W-1:0] tri_fsy;
  input wire [QM_BW_EDGES_W-1:0] tri_emax;
  input wire [QM_BW_EDGES_W-1:0] tri_emin;
  input wire [QM_BW_EDGES_W-1:0] tri_eg;
  output wire blk_valid;
  output wire [QM_KIND_W-1:0] blk_kind;
  output wire blk_last;
  output wire blk_skip;
  output wire blk_accept;
  output wire [QM_BW_RANGE_W-1:0] blk_range;
  output wire [QM_SEQ_W-1:0] blk_seq;
  output wire [QM_REF_W-1:0] blk_ref;
  output wire [QM_BW_BOX_W-1:0] blk_box;
  output wire [QM_BW_AB_W-1:0] blk_a;
  output wire [QM_BW_AB_W-1:0] blk_b;
  output wire [QM_BW_EDGES_W-1:0] blk_sab;
  output wire [QM_BW_EDGES_W-1:0] blk_eg;

  localparam integer W = QM_BW_TERM_W;
  localparam integer BLK_SH = 3;  // 8x8-tile blocks
  localparam integer BLK_W = QM_TCOORD_W - BLK_SH;
  localparam integer GRP_W = QM_TCOORD_W - 1;

  // Three-row carry-save add
  function [2*W-1:0] csa;
    input [W-1:0] x;
    input [W-1:0] y;
    input [W-1:0] z;
    begin
      csa = {
        (x[W-2:0] & y[W-2:0]) | (x[W-2:0] & z[W-2:0]) | (y[W-2:0] & z[W-2:0]), 1'b0, x ^ y ^ z
      };
    end
  endfunction

  // Block step term
  function [W-1:0] block_step;
    input [24:0] coef;
    begin
      block_step = {{11{coef[24]}}, coef, 16'd0};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Block scanner
  // ---------------------------------------------------------------------------
  // The scanner registers double as the first stage of the block pipeline.
  reg                        active_q;
  reg                        issued_s1;
  reg  [      QM_KIND_W-1:0] kind_s1;
  reg                        last_s1;
  reg  [          BLK_W-1:0] bx_s1;
  reg  [          BLK_W-1:0] by_s1;
  reg  [       QM_SEQ_W-1:0] seq_s1;
  reg  [       QM_REF_W-1:0] ref_s1;
  reg  [    QM_BW_BOX_W-1:0] box_s1;
  reg  [     QM_BW_AB_W-1:0] a_s1;
  reg  [     QM_BW_AB_W-1:0] b_s1;
  reg  [  QM_BW_EDGES_W-1:0] sab_s1;
  reg  [  QM_BW_EDGES_W-1:0] fsx_s1;
  reg  [  QM_BW_EDGES_W-1:0] fsy_s1;
  reg  [2*QM_BW_EDGES_W-1:0] max_row_s1;
  reg  [2*QM_BW_EDGES_W-1:0] max_cur_s1;
  reg  [2*QM_BW_EDGES_W-1:0] min_row_s1;
  reg  [2*QM_BW_EDGES_W-1:0] min_cur_s1;
  reg  [2*QM_BW_EDGES_W-1:0] g_row_s1;
  reg  [2*QM_BW_EDGES_W-1:0] g_cur_s1;

  wire [          BLK_W-1:0] bx0 = box_s1[QM_BW_BOX_TX0_LSB+BLK_SH+:BLK_W];
  wire [          BLK_W-1:0] by0 = box_s1[QM_BW_BOX_TY0_LSB+BLK_SH+:BLK_W];
  wire [          BLK_W-1:0] bx1 = box_s1[QM_BW_BOX_TX1_LSB+BLK_SH+:BLK_W];
  wire [          BLK_W-1:0] by1 = box_s1[QM_BW_BOX_TY1_LSB+BLK_SH+:BLK_W];
  wire                       row_end = (bx_s1 == bx1);

  wire [          BLK_W-1:0] in_bx0 = tri_box[QM_BW_BOX_TX0_LSB+BLK_SH+:BLK_W];
  wire [          BLK_W-1:0] in_by0 = tri_box[QM_BW_BOX_TY0_LSB+BLK_SH+:BLK_W];
  wire [          BLK_W-1:0] in_bx1 = tri_box[QM_BW_BOX_TX1_LSB+BLK_SH+:BLK_W];
  wire [          BLK_W-1:0] in_by1 = tri_box[QM_BW_BOX_TY1_LSB+BLK_SH+:BLK_W];

  assign tri_take = en && !active_q && tri_valid;

  wire       next_is_last = row_end ? ((bx0 == bx1) && (by_s1 + 5'd1 == by1)) :
                                      ((bx_s1 + 5'd1 == bx1) && (by_s1 == by1));
  wire take_is_last = (in_bx0 == in_bx1) && (in_by0 == in_by1);
  wire take_tri = tri_take && (tri_kind == QM_KIND_TRI);

  // Accumulator steps, per edge
  wire [2*QM_BW_EDGES_W-1:0] max_row_next;
  wire [2*QM_BW_EDGES_W-1:0] max_cur_next;
  wire [2*QM_BW_EDGES_W-1:0] min_row_next;
  wire [2*QM_BW_EDGES_W-1:0] min_cur_next;
  wire [2*QM_BW_EDGES_W-1:0] g_row_next;
  wire [2*QM_BW_EDGES_W-1:0] g_cur_next;

  genvar e;
  generate
    for (e = 0; e < 3; e = e + 1) begin : gen_step
      wire [  W-1:0] step_x = block_step(a_s1[25*e+:25]);
      wire [  W-1:0] step_y = block_step(b_s1[25*e+:25]);
      wire [  W-1:0] g_step_x = (bx_s1 == bx0) ? fsx_s1[W*e+:W] : step_x;
      wire [  W-1:0] g_step_y = (by_s1 == by0) ? fsy_s1[W*e+:W] : step_y;

      wire [2*W-1:0] max_right = csa(max_cur_s1[2*W*e+:W], max_cur_s1[2*W*e+W+:W], step_x);
      wire [2*W-1:0] max_down = csa(max_row_s1[2*W*e+:W], max_row_s1[2*W*e+W+:W], step_y);
      wire [2*W-1:0] min_right = csa(min_cur_s1[2*W*e+:W], min_cur_s1[2*W*e+W+:W], step_x);
      wire [2*W-1:0] min_down = csa(min_row_s1[2*W*e+:W], min_row_s1[2*W*e+W+:W], step_y);
      wire [2*W-1:0] g_right = csa(g_cur_s1[2*W*e+:W], g_cur_s1[2*W*e+W+:W], g_step_x);
      wire [2*W-1:0] g_down = csa(g_row_s1[2*W*e+:W], g_row_s1[2*W*e+W+:W], g_step_y);

      assign max_row_next[2*W*e+:2*W] = row_end ? max_down : max_row_s1[2*W*e+:2*W];
      assign max_cur_next[2*W*e+:2*W] = row_end ? max_down : max_right;
      assign min_row_next[2*W*e+:2*W] = row_end ? min_down : min_row_s1[2*W*e+:2*W];
      assign min_cur_next[2*W*e+:2*W] = row_end ? min_down : min_right;
      assign g_row_next[2*W*e+:2*W]   = row_end ? g_down : g_row_s1[2*W*e+:2*W];
      assign g_cur_next[2*W*e+:2*W]   = row_end ? g_down : g_right;
    end
  endgenerate

  // First block in carry-save form
  function [311:0] load_cs;
    input [QM_BW_EDGES_W-1:0] value;
    begin
      load_cs = {52'd0, value[155:104], 52'd0, value[103:52], 52'd0, value[51:0]};
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q  <= 1'b0;
      issued_s1 <= 1'b0;
    end else if (ax_abort) begin
      active_q  <= 1'b0;
      issued_s1 <= 1'b0;
    end else if (en) begin
      issued_s1 <= active_q || tri_valid;
      if (active_q) active_q <= !next_is_last;
      else if (take_tri) active_q <= !take_is_last;
    end
  end

  always @(posedge clk) begin
    if (en) begin
      if (active_q) begin
        bx_s1      <= row_end ? bx0 : bx_s1 + 5'd1;
        by_s1      <= row_end ? by_s1 + 5'd1 : by_s1;
        last_s1    <= next_is_last;
        max_row_s1 <= max_row_next;
        max_cur_s1 <= max_cur_next;
        min_row_s1 <= min_row_next;
        min_cur_s1 <= min_cur_next;
        g_row_s1   <= g_row_next;
        g_cur_s1   <= g_cur_next;
      end else if (tri_take) begin
        kind_s1    <= tri_kind;
        bx_s1      <= in_bx0;
        by_s1      <= in_by0;
        last_s1    <= take_is_last;
        seq_s1     <= tri_seq;
        ref_s1     <= tri_ref;
        box_s1     <= tri_box;
        a_s1       <= tri_a;
        b_s1       <= tri_b;
        sab_s1     <= tri_sab;
        fsx_s1     <= tri_fsx;
        fsy_s1     <= tri_fsy;
        max_row_s1 <= load_cs(tri_emax);
        max_cur_s1 <= load_cs(tri_emax);
        min_row_s1 <= load_cs(tri_emin);
        min_cur_s1 <= load_cs(tri_emin);
        g_row_s1   <= load_cs(tri_eg);
        g_cur_s1   <= load_cs(tri_eg);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 2 to 4: block corner signs and the first group value
  // ---------------------------------------------------------------------------
  wire [2:0] max_neg;
  wire [2:0] min_neg;
  wire [QM_BW_EDGES_W-1:0] eg_s4;

  generate
    for (e = 0; e < 3; e = e + 1) begin : gen_test
      qm_bin_walk_sign u_max (
          .clk      (clk),
          .en       (en),
          .val_sum  (max_cur_s1[2*W*e+:W]),
          .val_carry(max_cur_s1[2*W*e+W+:W]),
          .offset   ({W{1'b0}}),
          .neg      (max_neg[e])
      );

      qm_bin_walk_sign u_min (
          .clk      (clk),
          .en       (en),
          .val_sum  (min_cur_s1[2*W*e+:W]),
          .val_carry(min_cur_s1[2*W*e+W+:W]),
          .offset   ({W{1'b0}}),
          .neg      (min_neg[e])
      );

      qm_csa_sum9 #(
          .WIDTH (W),
          .IN_REG(0)
      ) u_group (
          .clk(clk),
          .en (en),
          .op0(g_cur_s1[2*W*e+:W]),
          .op1(g_cur_s1[2*W*e+W+:W]),
          .op2({W{1'b0}}),
          .op3({W{1'b0}}),
          .op4({W{1'b0}}),
          .op5({W{1'b0}}),
          .op6({W{1'b0}}),
          .op7({W{1'b0}}),
          .op8({W{1'b0}}),
          .sum(eg_s4[W*e+:W])
      );
    end
  endgenerate

  // Block fields ride along
  reg [3:1] valid_q;
  reg [QM_KIND_W-1:0] kind_d[2:4];
  reg last_d[2:4];
  reg [2*BLK_W-1:0] blk_d[2:4];
  reg [QM_SEQ_W-1:0] seq_d[2:4];
  reg [QM_REF_W-1:0] ref_d[2:4];
  reg [QM_BW_BOX_W-1:0] box_d[2:4];
  reg [QM_BW_AB_W-1:0] a_d[2:4];
  reg [QM_BW_AB_W-1:0] b_d[2:4];
  reg [QM_BW_EDGES_W-1:0] sab_d[2:4];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 3'd0;
    end else if (ax_abort) begin
      valid_q <= 3'd0;
    end else if (en) begin
      valid_q <= {valid_q[2:1], issued_s1};
    end
  end

  integer k;
  always @(posedge clk) begin
    if (en) begin
      kind_d[2] <= kind_s1;
      last_d[2] <= last_s1;
      blk_d[2]  <= {by_s1, bx_s1};
      seq_d[2]  <= seq_s1;
      ref_d[2]  <= ref_s1;
      box_d[2]  <= box_s1;
      a_d[2]    <= a_s1;
      b_d[2]    <= b_s1;
      sab_d[2]  <= sab_s1;
      for (k = 3; k <= 4; k = k + 1) begin
        kind_d[k] <= kind_d[k-1];
        last_d[k] <= last_d[k-1];
        blk_d[k]  <= blk_d[k-1];
        seq_d[k]  <= seq_d[k-1];
        ref_d[k]  <= ref_d[k-1];
        box_d[k]  <= box_d[k-1];
        a_d[k]    <= a_d[k-1];
        b_d[k]    <= b_d[k-1];
        sab_d[k]  <= sab_d[k-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Block result
  // ---------------------------------------------------------------------------
  // A rejected block is dropped unless it closes the triangle, in which case
  // it still carries the primitive end.
  wire             is_tri = (kind_d[4] == QM_KIND_TRI);
  wire             reject = |max_neg;
  wire [GRP_W-1:0] gx0 = box_d[4][QM_BW_BOX_TX0_LSB+1+:GRP_W];
  wire [GRP_W-1:0] gy0 = box_d[4][QM_BW_BOX_TY0_LSB+1+:GRP_W];
  wire [GRP_W-1:0] gx1 = box_d[4][QM_BW_BOX_TX1_LSB+1+:GRP_W];
  wire [GRP_W-1:0] gy1 = box_d[4][QM_BW_BOX_TY1_LSB+1+:GRP_W];
  wire [GRP_W-1:0] blk_gx = {blk_d[4][0+:BLK_W], 2'b00};
  wire [GRP_W-1:0] blk_gy = {blk_d[4][BLK_W+:BLK_W], 2'b00};
  wire [GRP_W-1:0] gxs = (gx0 > blk_gx) ? gx0 : blk_gx;
  wire [GRP_W-1:0] gys = (gy0 > blk_gy) ? gy0 : blk_gy;
  wire [GRP_W-1:0] gxe = (gx1 < blk_gx + 7'd3) ? gx1 : blk_gx + 7'd3;
  wire [GRP_W-1:0] gye = (gy1 < blk_gy + 7'd3) ? gy1 : blk_gy + 7'd3;

  assign blk_valid  = en && valid_q[3] && (!is_tri || !reject || last_d[4]);
  assign blk_kind   = kind_d[4];
  assign blk_last   = last_d[4];
  assign blk_skip   = is_tri && reject;
  assign blk_accept = !(|min_neg);
  assign blk_range  = {gye, gys, gxe, gxs};
  assign blk_seq    = seq_d[4];
  assign blk_ref    = ref_d[4];
  assign blk_box    = box_d[4];
  assign blk_a      = a_d[4];
  assign blk_b      = b_d[4];
  assign blk_sab    = sab_d[4];
  assign blk_eg     = eg_s4;
  assign busy       = active_q || issued_s1 || (|valid_q);

endmodule
