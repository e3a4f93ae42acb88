// =============================================================================
// qm_bin_walk_group.v : 2x2 tile group walk, tile tests and output
// =============================================================================

module qm_bin_walk_group (
    clk,
    rst_n,
    ax_abort,
    busy,
    blk_valid,
    blk_pop,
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
    blk_eg,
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
  output wire busy;
  input wire blk_valid;
  output wire blk_pop;
  input wire [QM_KIND_W-1:0] blk_kind;
  input wire blk_last;
  input wire blk_skip;
  input wire blk_accept;
  input wire [QM_BW_RANGE_W-1:0] blk_range;
  input wire [QM_SEQ_W-1:0] blk_seq;
  input wire [QM_REF_W-1:0] blk_ref;
  input wire [QM_BW_BOX_W-1:0] blk_box;
  input wire [QM_BW_AB_W-1:0] blk_a;
  input wire [QM_BW_AB_W-1:0] blk_b;
  input wire [QM_BW_EDGES_W-1:0] blk_sab;
  input wire [QM_BW_EDGES_W-1:0] blk_eg;
  output wire bw_lw_valid;
  input wire bw_lw_ready;
  output wire [QM_BW_W-1:0] bw_lw_data;

  localparam integer W = QM_BW_TERM_W;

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

  // Tile and group steps
  function [W-1:0] tile_step;
    input [24:0] coef;
    begin
      tile_step = {{14{coef[24]}}, coef, 13'd0};
    end
  endfunction

  function [W-1:0] group_step;
    input [24:0] coef;
    begin
      group_step = {{13{coef[24]}}, coef, 14'd0};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Group walker
  // ---------------------------------------------------------------------------
  // The walker registers double as the first stage of the test pipeline.
  reg out_valid_q;
  reg [QM_BW_W-1:0] out_data_q;
  reg skid_valid_q;
  reg [QM_BW_W-1:0] skid_data_q;
  wire adv = !skid_valid_q;

  reg have_q;
  reg issued_s1;
  reg [QM_KIND_W-1:0] kind_s1;
  reg end_s1;
  reg accept_s1;
  reg last_s1;
  reg [20:0] range_s1;
  reg [6:0] gx_s1;
  reg [6:0] gy_s1;
  reg [QM_SEQ_W-1:0] seq_s1;
  reg [QM_REF_W-1:0] ref_s1;
  reg [QM_BW_BOX_W-1:0] box_s1;
  reg [QM_BW_AB_W-1:0] a_s1;
  reg [QM_BW_AB_W-1:0] b_s1;
  reg [QM_BW_EDGES_W-1:0] sab_s1;
  reg [311:0] row_s1;
  reg [311:0] cur_s1;

  wire [6:0] gxs = range_s1[6:0];
  wire [6:0] gxe = range_s1[13:7];
  wire [6:0] gye = range_s1[20:14];
  wire row_end = (gx_s1 == gxe);
  wire       next_done = row_end ? ((gxs == gxe) && (gy_s1 + 7'd1 == gye)) :
                                   ((gx_s1 + 7'd1 == gxe) && (gy_s1 == gye));

  wire [6:0] in_gxs = blk_range[6:0];
  wire [6:0] in_gxe = blk_range[13:7];
  wire [6:0] in_gys = blk_range[20:14];
  wire [6:0] in_gye = blk_range[27:21];
  wire in_single = (in_gxs == in_gxe) && (in_gys == in_gye);
  wire in_group = (blk_kind == QM_KIND_TRI) && !blk_skip;

  assign blk_pop = adv && !have_q && blk_valid;

  wire [311:0] row_next;
  wire [311:0] cur_next;

  genvar e;
  generate
    for (e = 0; e < 3; e = e + 1) begin : gen_step
      wire [2*W-1:0] right = csa(cur_s1[2*W*e+:W], cur_s1[2*W*e+W+:W], group_step(a_s1[25*e+:25]));
      wire [2*W-1:0] down = csa(row_s1[2*W*e+:W], row_s1[2*W*e+W+:W], group_step(b_s1[25*e+:25]));

      assign row_next[2*W*e+:2*W] = row_end ? down : row_s1[2*W*e+:2*W];
      assign cur_next[2*W*e+:2*W] = row_end ? down : right;
    end
  endgenerate

  function [311:0] load_cs;
    input [QM_BW_EDGES_W-1:0] value;
    begin
      load_cs = {52'd0, value[155:104], 52'd0, value[103:52], 52'd0, value[51:0]};
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_q    <= 1'b0;
      issued_s1 <= 1'b0;
    end else if (ax_abort) begin
      have_q    <= 1'b0;
      issued_s1 <= 1'b0;
    end else if (adv) begin
      issued_s1 <= have_q || blk_valid;
      if (have_q) have_q <= !next_done;
      else if (blk_valid && in_group) have_q <= !in_single;
    end
  end

  // The last group of a triangle carries its primitive end, so a triangle of
  // one group takes one output beat instead of two
  always @(posedge clk) begin
    if (adv) begin
      if (have_q) end_s1 <= next_done && last_s1;
      else if (blk_valid) end_s1 <= in_single && blk_last;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      if (have_q) begin
        gx_s1  <= row_end ? gxs : gx_s1 + 7'd1;
        gy_s1  <= row_end ? gy_s1 + 7'd1 : gy_s1;
        row_s1 <= row_next;
        cur_s1 <= cur_next;
      end else if (blk_valid) begin
        kind_s1   <= blk_skip ? QM_KIND_PRIM_END : blk_kind;
        accept_s1 <= blk_accept;
        last_s1   <= blk_last;
        range_s1  <= {blk_range[27:21], blk_range[13:0]};
        gx_s1     <= in_gxs;
        gy_s1     <= in_gys;
        seq_s1    <= blk_seq;
        ref_s1    <= blk_ref;
        box_s1    <= blk_box;
        a_s1      <= blk_a;
        b_s1      <= blk_b;
        sab_s1    <= blk_sab;
        row_s1    <= load_cs(blk_eg);
        cur_s1    <= load_cs(blk_eg);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 2 to 4: twelve tile tests
  // ---------------------------------------------------------------------------
  // Tile t of the group is bit 2 (ty & 1) + (tx & 1), offset by A and B steps.
  wire [11:0] tile_neg;

  generate
    for (e = 0; e < 3; e = e + 1) begin : gen_tile
      wire [W-1:0] step_x = tile_step(a_s1[25*e+:25]);
      wire [W-1:0] step_y = tile_step(b_s1[25*e+:25]);

      qm_bin_walk_sign u_t0 (
          .clk      (clk),
          .en       (adv),
          .val_sum  (cur_s1[2*W*e+:W]),
          .val_carry(cur_s1[2*W*e+W+:W]),
          .offset   ({W{1'b0}}),
          .neg      (tile_neg[4*e])
      );

      qm_bin_walk_sign u_t1 (
          .clk      (clk),
          .en       (adv),
          .val_sum  (cur_s1[2*W*e+:W]),
          .val_carry(cur_s1[2*W*e+W+:W]),
          .offset   (step_x),
          .neg      (tile_neg[4*e+1])
      );

      qm_bin_walk_sign u_t2 (
          .clk      (clk),
          .en       (adv),
          .val_sum  (cur_s1[2*W*e+:W]),
          .val_carry(cur_s1[2*W*e+W+:W]),
          .offset   (step_y),
          .neg      (tile_neg[4*e+2])
      );

      qm_bin_walk_sign u_t3 (
          .clk      (clk),
          .en       (adv),
          .val_sum  (cur_s1[2*W*e+:W]),
          .val_carry(cur_s1[2*W*e+W+:W]),
          .offset   (sab_s1[W*e+:W]),
          .neg      (tile_neg[4*e+3])
      );
    end
  endgenerate

  // Tile box test
  wire [QM_TCOORD_W-1:0] tx_even = {gx_s1, 1'b0};
  wire [QM_TCOORD_W-1:0] tx_odd = {gx_s1, 1'b1};
  wire [QM_TCOORD_W-1:0] ty_even = {gy_s1, 1'b0};
  wire [QM_TCOORD_W-1:0] ty_odd = {gy_s1, 1'b1};
  wire in_x0 = (tx_even >= box_s1[7:0]) && (tx_even <= box_s1[23:16]);
  wire in_x1 = (tx_odd >= box_s1[7:0]) && (tx_odd <= box_s1[23:16]);
  wire in_y0 = (ty_even >= box_s1[15:8]) && (ty_even <= box_s1[31:24]);
  wire in_y1 = (ty_odd >= box_s1[15:8]) && (ty_odd <= box_s1[31:24]);
  wire [QM_BW_MASK_W-1:0] box_mask = {
    in_y1 && in_x1, in_y1 && in_x0, in_y0 && in_x1, in_y0 && in_x0
  };

  reg [3:1] valid_q;
  reg [QM_KIND_W-1:0] kind_d[2:4];
  reg end_d[2:4];
  reg accept_d[2:4];
  reg [QM_BW_MASK_W-1:0] box_mask_d[2:4];
  reg [13:0] group_d[2:4];
  reg [QM_SEQ_W-1:0] seq_d[2:4];
  reg [QM_REF_W-1:0] ref_d[2:4];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 3'd0;
    end else if (ax_abort) begin
      valid_q <= 3'd0;
    end else if (adv) begin
      valid_q <= {valid_q[2:1], issued_s1};
    end
  end

  integer k;
  always @(posedge clk) begin
    if (adv) begin
      kind_d[2]     <= kind_s1;
      end_d[2]      <= end_s1;
      accept_d[2]   <= accept_s1;
      box_mask_d[2] <= box_mask;
      group_d[2]    <= {gy_s1, gx_s1};
      seq_d[2]      <= seq_s1;
      ref_d[2]      <= ref_s1;
      for (k = 3; k <= 4; k = k + 1) begin
        kind_d[k]     <= kind_d[k-1];
        end_d[k]      <= end_d[k-1];
        accept_d[k]   <= accept_d[k-1];
        box_mask_d[k] <= box_mask_d[k-1];
        group_d[k]    <= group_d[k-1];
        seq_d[k]      <= seq_d[k-1];
        ref_d[k]      <= ref_d[k-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output beat
  // ---------------------------------------------------------------------------
  wire [QM_BW_MASK_W-1:0] edge_pass = ~(tile_neg[3:0] | tile_neg[7:4] | tile_neg[11:8]);
  // A last group whose mask is zero leaves as a plain PRIM_END
  wire last_tri = (kind_d[4] == QM_KIND_TRI);
  wire [QM_BW_MASK_W-1:0] mask = last_tri ? (box_mask_d[4] & (accept_d[4] ? 4'hf : edge_pass)) : 4'h0;
  wire listed = (mask != 4'h0);
  wire push = adv && valid_q[3] && (!last_tri || listed || end_d[4]);
  wire [13:0] group = listed ? group_d[4] : 14'd0;
  wire [QM_KIND_W-1:0] kind = !last_tri ? kind_d[4] : !end_d[4] ? QM_KIND_TRI :
                     listed ? QM_KIND_TRI_LAST : QM_KIND_PRIM_END;
  wire [QM_BW_W-1:0] beat = {ref_d[4], seq_d[4], mask, group, kind};

  wire out_fire = out_valid_q && bw_lw_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (ax_abort) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (!out_valid_q || out_fire) begin
        out_valid_q  <= push || skid_valid_q;
        skid_valid_q <= 1'b0;
      end else if (push) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!out_valid_q || out_fire) begin
      out_data_q <= skid_valid_q ? skid_data_q : beat;
    end
    if (push && out_valid_q && !bw_lw_ready) begin
      skid_data_q <= beat;
    end
  end

  assign bw_lw_valid = out_valid_q;
  assign bw_lw_data = out_data_q;
  assign busy = have_q || issued_s1 || (|valid_q) || out_valid_q || skid_valid_q;

endmodule
