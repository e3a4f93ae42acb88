// =============================================================================
// qm_bin_walk.v : tile walk of binned triangles, four tiles per clock
// =============================================================================

module qm_bin_walk (
    clk,
    rst_n,
    ax_abort,
    bw_idle,
    su_bw_valid,
    su_bw_ready,
    su_bw_data,
    bw_lw_valid,
    bw_lw_ready,
    bw_lw_data
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ax_abort;
  output wire bw_idle;
  input wire su_bw_valid;
  output wire su_bw_ready;
  input wire [QM_BE_W-1:0] su_bw_data;
  output wire bw_lw_valid;
  input wire bw_lw_ready;
  output wire [QM_BW_W-1:0] bw_lw_data;

  localparam integer W = QM_BW_TERM_W;
  localparam integer FIFO_DEPTH = 4;
  localparam integer ENTRY_W = 592;

  // Shifts of A and B in 1/256 pixel: sample-extent inset (32), one tile,
  // one group, two groups and one 8x8-tile block
  localparam [4:0] SH_INSET = 5'd5;
  localparam [4:0] SH_TILE = 5'd13;
  localparam [4:0] SH_GROUP = 5'd14;
  localparam [4:0] SH_PAIR = 5'd15;
  localparam [4:0] SH_BLOCK = 5'd16;

  // Shifted coefficient term
  function [W-1:0] shifted;
    input [24:0] coef;
    input [4:0] shift;
    begin
      shifted = {{27{coef[24]}}, coef} << shift;
    end
  endfunction

  // Leading term of the step of 4 - d groups out of the first block column or
  // row, the step of three groups adding a second term
  function [W-1:0] first_step;
    input [24:0] coef;
    input [1:0] d;
    begin
      case (d)
        2'd0: first_step = shifted(coef, SH_BLOCK);
        2'd2: first_step = shifted(coef, SH_PAIR);
        default: first_step = shifted(coef, SH_GROUP);
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: input record
  // ---------------------------------------------------------------------------
  wire       tri_take;
  reg  [4:1] pre_valid_q;
  wire       pre_adv = !pre_valid_q[4] || tri_take;
  wire       in_fire = su_bw_valid && pre_adv && !ax_abort;

  assign su_bw_ready = pre_adv || ax_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_valid_q <= 4'd0;
    end else if (ax_abort) begin
      pre_valid_q <= 4'd0;
    end else if (pre_adv) begin
      pre_valid_q <= {pre_valid_q[3:1], in_fire};
    end
  end

  reg [QM_KIND_W-1:0] kind_s1;
  reg [QM_SEQ_W-1:0] seq_s1;
  reg [QM_REF_W-1:0] ref_s1;
  reg [QM_BW_BOX_W-1:0] box_s1;
  reg [QM_BW_AB_W-1:0] a_s1;
  reg [QM_BW_AB_W-1:0] b_s1;
  reg [QM_BW_AB_W-1:0] a_neg_s1;
  reg [QM_BW_AB_W-1:0] b_neg_s1;
  reg [QM_BW_EDGES_W-1:0] c_s1;
  reg [2:0] a_pos_s1;
  reg [2:0] b_pos_s1;

  // C fits 52 bits at every block origin of the target
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QM_EDGE_W-1:0] in_edge[0:2];
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_edge[0] = su_bw_data[QM_BE_E0_LSB+:QM_EDGE_W];
  assign in_edge[1] = su_bw_data[QM_BE_E1_LSB+:QM_EDGE_W];
  assign in_edge[2] = su_bw_data[QM_BE_E2_LSB+:QM_EDGE_W];

  integer k;
  always @(posedge clk) begin
    if (pre_adv) begin
      kind_s1 <= su_bw_data[QM_BE_KIND_LSB+:QM_KIND_W];
      seq_s1  <= su_bw_data[QM_BE_SEQ_LSB+:QM_SEQ_W];
      ref_s1  <= su_bw_data[QM_BE_REF_LSB+:QM_REF_W];
      box_s1  <= su_bw_data[QM_BE_TX0_LSB+:4*QM_TCOORD_W];
      for (k = 0; k < 3; k = k + 1) begin
        a_s1[25*k+:25] <= in_edge[k][QM_EDGE_A_LSB+:25];
        b_s1[25*k+:25] <= in_edge[k][QM_EDGE_B_LSB+:25];
        a_neg_s1[25*k+:25] <= 25'd0 - in_edge[k][QM_EDGE_A_LSB+:25];
        b_neg_s1[25*k+:25] <= 25'd0 - in_edge[k][QM_EDGE_B_LSB+:25];
        c_s1[W*k+:W] <= in_edge[k][QM_EDGE_C_LSB+:W];
        a_pos_s1[k] <= !in_edge[k][QM_EDGE_A_LSB+25] && (in_edge[k][QM_EDGE_A_LSB+:25] != 25'd0);
        b_pos_s1[k] <= !in_edge[k][QM_EDGE_B_LSB+25] && (in_edge[k][QM_EDGE_B_LSB+:25] != 25'd0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 2 to 4: per-triangle corner values and steps
  // ---------------------------------------------------------------------------
  // Values are taken at the sample-extent corners of the first block: the
  // block's maximum and minimum corners and the test corner of the first
  // group's first tile. The first step out of the first block column or row
  // can be shorter than a block when the box starts inside it.
  wire [1:0] dx = box_s1[2:1];
  wire [1:0] dy = box_s1[10:9];
  wire [QM_BW_EDGES_W-1:0] emax_s4;
  wire [QM_BW_EDGES_W-1:0] emin_s4;
  wire [QM_BW_EDGES_W-1:0] eg_s4;
  wire [QM_BW_EDGES_W-1:0] fsx_s4;
  wire [QM_BW_EDGES_W-1:0] fsy_s4;
  wire [QM_BW_EDGES_W-1:0] sab_s4;
  wire [W-1:0] zero = {W{1'b0}};

  genvar e;
  generate
    for (e = 0; e < 3; e = e + 1) begin : gen_pre
      wire [24:0] a = a_s1[25*e+:25];
      wire [24:0] b = b_s1[25*e+:25];
      wire [24:0] an = a_neg_s1[25*e+:25];
      wire [24:0] bn = b_neg_s1[25*e+:25];
      wire ap = a_pos_s1[e];
      wire bp = b_pos_s1[e];
      wire [W-1:0] c = c_s1[W*e+:W];
      wire [W-1:0] fsx_first = first_step(a, dx);
      wire [W-1:0] fsy_first = first_step(b, dy);

      qm_csa_sum9 #(
          .WIDTH (W),
          .IN_REG(0)
      ) u_emax (
          .clk(clk),
          .en (pre_adv),
          .op0(c),
          .op1(ap ? shifted(a, SH_BLOCK) : shifted(a, SH_INSET)),
          .op2(ap ? shifted(an, SH_INSET) : zero),
          .op3(bp ? shifted(b, SH_BLOCK) : shifted(b, SH_INSET)),
          .op4(bp ? shifted(bn, SH_INSET) : zero),
          .op5(zero),
          .op6(zero),
          .op7(zero),
          .op8(zero),
          .sum(emax_s4[W*e+:W])
      );

      qm_csa_sum9 #(
          .WIDTH (W),
          .IN_REG(0)
      ) u_emin (
          .clk(clk),
          .en (pre_adv),
          .op0(c),
          .op1(ap ? shifted(a, SH_INSET) : shifted(a, SH_BLOCK)),
          .op2(ap ? zero : shifted(an, SH_INSET)),
          .op3(bp ? shifted(b, SH_INSET) : shifted(b, SH_BLOCK)),
          .op4(bp ? zero : shifted(bn, SH_INSET)),
          .op5(zero),
          .op6(zero),
          .op7(zero),
          .op8(zero),
          .sum(emin_s4[W*e+:W])
      );

      qm_csa_sum9 #(
          .WIDTH (W),
          .IN_REG(0)
      ) u_eg (
          .clk(clk),
          .en (pre_adv),
          .op0(c),
          .op1(ap ? shifted(a, SH_TILE) : shifted(a, SH_INSET)),
          .op2(ap ? shifted(an, SH_INSET) : zero),
          .op3(bp ? shifted(b, SH_TILE) : shifted(b, SH_INSET)),
          .op4(bp ? shifted(bn, SH_INSET) : zero),
          .op5(dx[0] ? shifted(a, SH_GROUP) : zero),
          .op6(dx[1] ? shifted(a, SH_PAIR) : zero),
          .op7(dy[0] ? shifted(b, SH_GROUP) : zero),
          .op8(dy[1] ? shifted(b, SH_PAIR) : zero),
          .sum(eg_s4[W*e+:W])
      );

      qm_csa_sum9 #(
          .WIDTH (W),
          .IN_REG(0)
      ) u_fsx (
          .clk(clk),
          .en (pre_adv),
          .op0(fsx_first),
          .op1((dx == 2'd1) ? shifted(a, SH_PAIR) : zero),
          .op2(zero),
          .op3(zero),
          .op4(zero),
          .op5(zero),
          .op6(zero),
          .op7(zero),
          .op8(zero),
          .sum(fsx_s4[W*e+:W])
      );

      qm_csa_sum9 #(
          .WIDTH (W),
          .IN_REG(0)
      ) u_fsy (
          .clk(clk),
          .en (pre_adv),
          .op0(fsy_first),
          .op1((dy == 2'd1) ? shifted(b, SH_PAIR) : zero),
          .op2(zero),
          .op3(zero),
          .op4(zero),
          .op5(zero),
          .op6(zero),
          .op7(zero),
          .op8(zero),
          .sum(fsy_s4[W*e+:W])
      );

      qm_csa_sum9 #(
          .WIDTH (W),
          .IN_REG(0)
      ) u_sab (
          .clk(clk),
          .en (pre_adv),
          .op0(shifted(a, SH_TILE)),
          .op1(shifted(b, SH_TILE)),
          .op2(zero),
          .op3(zero),
          .op4(zero),
          .op5(zero),
          .op6(zero),
          .op7(zero),
          .op8(zero),
          .sum(sab_s4[W*e+:W])
      );
    end
  endgenerate

  reg [QM_KIND_W-1:0] kind_d[2:4];
  reg [QM_SEQ_W-1:0] seq_d[2:4];
  reg [QM_REF_W-1:0] ref_d[2:4];
  reg [QM_BW_BOX_W-1:0] box_d[2:4];
  reg [QM_BW_AB_W-1:0] a_d[2:4];
  reg [QM_BW_AB_W-1:0] b_d[2:4];

  always @(posedge clk) begin
    if (pre_adv) begin
      kind_d[2] <= kind_s1;
      seq_d[2]  <= seq_s1;
      ref_d[2]  <= ref_s1;
      box_d[2]  <= box_s1;
      a_d[2]    <= a_s1;
      b_d[2]    <= b_s1;
      for (k = 3; k <= 4; k = k + 1) begin
        kind_d[k] <= kind_d[k-1];
        seq_d[k]  <= seq_d[k-1];
        ref_d[k]  <= ref_d[k-1];
        box_d[k]  <= box_d[k-1];
        a_d[k]    <= a_d[k-1];
        b_d[k]    <= b_d[k-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Block scan
  // ---------------------------------------------------------------------------
  reg  [        2:0] fifo_count_q;
  wire               scan_adv = (fifo_count_q != FIFO_DEPTH[2:0]);
  wire               scan_busy;
  wire               blk_push;
  wire [ENTRY_W-1:0] blk_in;

  qm_bin_walk_scan u_scan (
      .clk       (clk),
      .rst_n     (rst_n),
      .ax_abort  (ax_abort),
      .en        (scan_adv),
      .busy      (scan_busy),
      .tri_valid (pre_valid_q[4]),
      .tri_take  (tri_take),
      .tri_kind  (kind_d[4]),
      .tri_seq   (seq_d[4]),
      .tri_ref   (ref_d[4]),
      .tri_box   (box_d[4]),
      .tri_a     (a_d[4]),
      .tri_b     (b_d[4]),
      .tri_sab   (sab_s4),
      .tri_fsx   (fsx_s4),
      .tri_fsy   (fsy_s4),
      .tri_emax  (emax_s4),
      .tri_emin  (emin_s4),
      .tri_eg    (eg_s4),
      .blk_valid (blk_push),
      .blk_kind  (blk_in[2:0]),
      .blk_last  (blk_in[3]),
      .blk_skip  (blk_in[4]),
      .blk_accept(blk_in[5]),
      .blk_range (blk_in[33:6]),
      .blk_seq   (blk_in[65:34]),
      .blk_ref   (blk_in[97:66]),
      .blk_box   (blk_in[129:98]),
      .blk_a     (blk_in[204:130]),
      .blk_b     (blk_in[279:205]),
      .blk_sab   (blk_in[435:280]),
      .blk_eg    (blk_in[591:436])
  );

  // ---------------------------------------------------------------------------
  // Block queue
  // ---------------------------------------------------------------------------
  reg  [ENTRY_W-1:0] fifo_mem_q                         [0:FIFO_DEPTH-1];
  reg  [        1:0] fifo_wr_q;
  reg  [        1:0] fifo_rd_q;
  wire               blk_pop;
  wire [ENTRY_W-1:0] blk_out = fifo_mem_q[fifo_rd_q];
  wire               blk_valid = (fifo_count_q != 3'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_q    <= 2'd0;
      fifo_rd_q    <= 2'd0;
      fifo_count_q <= 3'd0;
    end else if (ax_abort) begin
      fifo_wr_q    <= 2'd0;
      fifo_rd_q    <= 2'd0;
      fifo_count_q <= 3'd0;
    end else begin
      if (blk_push) fifo_wr_q <= fifo_wr_q + 2'd1;
      if (blk_pop) fifo_rd_q <= fifo_rd_q + 2'd1;
      if (blk_push && !blk_pop) fifo_count_q <= fifo_count_q + 3'd1;
      else if (blk_pop && !blk_push) fifo_count_q <= fifo_count_q - 3'd1;
    end
  end

  always @(posedge clk) begin
    if (blk_push) fifo_mem_q[fifo_wr_q] <= blk_in;
  end

  // ---------------------------------------------------------------------------
  // Group walk
  // ---------------------------------------------------------------------------
  wire group_busy;

  wire [ENTRY_W-1:0] blk_entry = blk_out;

  qm_bin_walk_group u_group (
      .clk        (clk),
      .rst_n      (rst_n),
      .ax_abort   (ax_abort),
      .busy       (group_busy),
      .blk_valid  (blk_valid),
      .blk_pop    (blk_pop),
      .blk_kind   (blk_entry[2:0]),
      .blk_last   (blk_entry[3]),
      .blk_skip   (blk_entry[4]),
      .blk_accept (blk_entry[5]),
      .blk_range  (blk_entry[33:6]),
      .blk_seq    (blk_entry[65:34]),
      .blk_ref    (blk_entry[97:66]),
      .blk_box    (blk_entry[129:98]),
      .blk_a      (blk_entry[204:130]),
      .blk_b      (blk_entry[279:205]),
      .blk_sab    (blk_entry[435:280]),
      .blk_eg     (blk_entry[591:436]),
      .bw_lw_valid(bw_lw_valid),
      .bw_lw_ready(bw_lw_ready),
      .bw_lw_data (bw_lw_data)
  );

  assign bw_idle = !(|pre_valid_q) && !scan_busy && !blk_valid && !group_busy;

endmodule
