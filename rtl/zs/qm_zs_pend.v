// =============================================================================
// qm_zs_pend.v : pending late quads per position and per block
// =============================================================================

module qm_zs_pend (
    clk,
    rst_n,
    ax_abort,
    look_ctx,
    look_stamp,
    inc_ctx,
    inc_stamp,
    pend_busy,
    block_late_idle,
    inc_valid,
    inc_quads,
    dec_valid,
    dec_ctx,
    dec_qpos,
    pend_any
);

  // Shared definitions, not all used here
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../zs/qm_zs_defs.vh"
  `include "../zs/qm_zs_hot.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ax_abort;
  input wire [QM_CTX_W-1:0] look_ctx;
  input wire [QM_STAMP_W-1:0] look_stamp;
  input wire [QM_CTX_W-1:0] inc_ctx;
  input wire [QM_STAMP_W-1:0] inc_stamp;
  output wire [ZS_QUADS-1:0] pend_busy;
  output wire block_late_idle;
  input wire inc_valid;
  input wire [ZS_QUADS-1:0] inc_quads;
  input wire dec_valid;
  input wire [QM_CTX_W-1:0] dec_ctx;
  input wire [QM_QPOS_W-1:0] dec_qpos;
  output wire pend_any;

  localparam integer STAMPS = 64;
  localparam integer GROUP = 8;
  localparam integer GROUPS = STAMPS / GROUP;
  localparam integer BLOCK_STAMPS = 16;

  // ===========================================================================
  // Decodes
  // ===========================================================================
  // Counters are addressed by one-hot stamp decodes, so no address bit fans
  // out over a whole counter array.

  function automatic [BLOCK_STAMPS-1:0] block_hot(input [3:0] block);
    reg [3:0] low;
    reg [3:0] high;
    integer i;
    begin
      low  = 4'd1 << block[1:0];
      high = 4'd1 << block[3:2];
      for (i = 0; i < BLOCK_STAMPS; i = i + 1) block_hot[i] = high[i/4] && low[i%4];
    end
  endfunction

  wire [QM_STAMP_W-1:0] dec_stamp = {dec_qpos[7:5], dec_qpos[3:1]};
  wire [1:0] dec_quad = {dec_qpos[4], dec_qpos[0]};
  wire [STAMPS-1:0] look_hot = zs_hot64(look_stamp);
  wire [STAMPS-1:0] inc_hot = zs_hot64(inc_stamp);
  wire [STAMPS-1:0] dec_hot = zs_hot64(dec_stamp);
  wire [BLOCK_STAMPS-1:0] look_block_hot = block_hot({look_stamp[5:4], look_stamp[2:1]});
  wire [BLOCK_STAMPS-1:0] inc_block_hot = block_hot({inc_stamp[5:4], inc_stamp[2:1]});
  wire [BLOCK_STAMPS-1:0] dec_block_hot = block_hot({dec_stamp[5:4], dec_stamp[2:1]});

  wire [2:0] inc_total = {2'b00, inc_quads[0]} + {2'b00, inc_quads[1]} +
                         {2'b00, inc_quads[2]} + {2'b00, inc_quads[3]};

  // Abort clear, one registered copy per group of counters, fed from a single
  // flop on ax_abort so that the input drives one load. ax_abort clears every
  // pipeline in its own cycle, so no count moves in the two cycles before
  // the copies clear the counters.
  reg abort_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort_q <= 1'b0;
    else abort_q <= ax_abort;
  end

  wire [ZS_QUADS*QM_CTXS*GROUPS-1:0] clear_pos;
  wire [QM_CTXS-1:0] clear_block;

  genvar gq;
  genvar gx;
  genvar gg;
  genvar gs;
  generate
    for (gq = 0; gq < ZS_QUADS * QM_CTXS * GROUPS; gq = gq + 1) begin : gen_clear_pos
      reg copy_q;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) copy_q <= 1'b0;
        else copy_q <= abort_q;
      end

      assign clear_pos[gq] = copy_q;
    end

    for (gx = 0; gx < QM_CTXS; gx = gx + 1) begin : gen_clear_block
      reg copy_q;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) copy_q <= 1'b0;
        else copy_q <= abort_q;
      end

      assign clear_block[gx] = copy_q;
    end
  endgenerate

  // ===========================================================================
  // Position counters, one bank per quad parity {qy[0], qx[0]}
  // ===========================================================================
  // A position count is a 9-bit LFSR (x^9 + x^5 + 1) that steps forward on
  // an increment and back on a decrement, which is far smaller than 1,024
  // binary up/down counters. Its 511 states cover the 256 tags, and the
  // empty count is state 1.
  localparam [ZS_PEND_W-1:0] POS_EMPTY = 9'h001;

  function automatic [ZS_PEND_W-1:0] pos_up(input [ZS_PEND_W-1:0] value);
    pos_up = {value[7:0], value[8] ^ value[4]};
  endfunction

  function automatic [ZS_PEND_W-1:0] pos_down(input [ZS_PEND_W-1:0] value);
    pos_down = {value[0] ^ value[5], value[8:1]};
  endfunction

  wire [ZS_QUADS*QM_CTXS*STAMPS-1:0] pos_nonzero;
  wire [ZS_QUADS*QM_CTXS*STAMPS-1:0] pos_zero_dec;

  generate
    for (gq = 0; gq < ZS_QUADS; gq = gq + 1) begin : gen_quad
      for (gx = 0; gx < QM_CTXS; gx = gx + 1) begin : gen_ctx
        wire inc_here = inc_valid && inc_quads[gq] && (inc_ctx == gx[QM_CTX_W-1:0]);
        wire dec_here = dec_valid && (dec_quad == gq[1:0]) && (dec_ctx == gx[QM_CTX_W-1:0]);

        for (gs = 0; gs < STAMPS; gs = gs + 1) begin : gen_stamp
          localparam integer INDEX = (gq * QM_CTXS + gx) * STAMPS + gs;
          localparam integer CLEAR = (gq * QM_CTXS + gx) * GROUPS + gs / GROUP;

          wire up = inc_here && inc_hot[gs];
          wire down = dec_here && dec_hot[gs];
          reg [ZS_PEND_W-1:0] count_q;

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) count_q <= POS_EMPTY;
            else if (clear_pos[CLEAR]) count_q <= POS_EMPTY;
            else if (up && !down) count_q <= pos_up(count_q);
            else if (down && !up) count_q <= pos_down(count_q);
          end

          assign pos_nonzero[INDEX] = (count_q != POS_EMPTY);
          assign pos_zero_dec[INDEX] = down && (count_q == POS_EMPTY);
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Block counters {ctx, sy[2:1], sx[2:1]}
  // ===========================================================================
  wire [QM_CTXS*BLOCK_STAMPS-1:0] block_nonzero;
  wire [QM_CTXS*BLOCK_STAMPS-1:0] block_zero_dec;

  generate
    for (gx = 0; gx < QM_CTXS; gx = gx + 1) begin : gen_block_ctx
      wire inc_here = inc_valid && (inc_ctx == gx[QM_CTX_W-1:0]);
      wire dec_here = dec_valid && (dec_ctx == gx[QM_CTX_W-1:0]);

      for (gg = 0; gg < BLOCK_STAMPS; gg = gg + 1) begin : gen_block
        wire up = inc_here && inc_block_hot[gg];
        wire down = dec_here && dec_block_hot[gg];
        reg [ZS_PEND_W-1:0] count_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) count_q <= {ZS_PEND_W{1'b0}};
          else if (clear_block[gx]) count_q <= {ZS_PEND_W{1'b0}};
          else if (up || down) begin
            count_q <= count_q + (up ? {{(ZS_PEND_W - 3) {1'b0}}, inc_total} : {ZS_PEND_W{1'b0}}) -
                       {{(ZS_PEND_W - 1) {1'b0}}, down};
          end
        end

        assign block_nonzero[gx*BLOCK_STAMPS+gg] = (count_q != {ZS_PEND_W{1'b0}});
        assign block_zero_dec[gx*BLOCK_STAMPS+gg] = down && (count_q == {ZS_PEND_W{1'b0}});
      end
    end
  endgenerate

  // ===========================================================================
  // Lookup one stage ahead
  // ===========================================================================
  // The stamp is looked up while in stage 1 and used in stage 2. The stamp
  // ahead of it adds its late quads in the same cycle, so a match on it is
  // merged in. A decrement missed this way only sends a quad late.
  reg [QM_CTXS*ZS_QUADS-1:0] look_pos;
  reg [QM_CTXS-1:0] look_block;
  integer q;
  integer x;
  integer i;

  always @(*) begin
    for (q = 0; q < ZS_QUADS; q = q + 1) begin
      for (x = 0; x < QM_CTXS; x = x + 1) begin
        look_pos[x*ZS_QUADS+q] = 1'b0;
        for (i = 0; i < STAMPS; i = i + 1) begin
          look_pos[x*ZS_QUADS+q] = look_pos[x*ZS_QUADS+q] ||
                                  (look_hot[i] && pos_nonzero[(q*QM_CTXS+x)*STAMPS+i]);
        end
      end
    end
    for (x = 0; x < QM_CTXS; x = x + 1) begin
      look_block[x] = 1'b0;
      for (i = 0; i < BLOCK_STAMPS; i = i + 1) begin
        look_block[x] = look_block[x] || (look_block_hot[i] && block_nonzero[x*BLOCK_STAMPS+i]);
      end
    end
  end

  wire same_look = (inc_ctx == look_ctx) && (inc_stamp == look_stamp);
  wire same_look_block = (inc_ctx == look_ctx) && (inc_stamp[5:4] == look_stamp[5:4]) &&
                         (inc_stamp[2:1] == look_stamp[2:1]);

  reg [ZS_QUADS-1:0] busy_q;
  reg                idle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= {ZS_QUADS{1'b0}};
      idle_q <= 1'b0;
    end else begin
      busy_q <= look_pos[look_ctx*ZS_QUADS+:ZS_QUADS] |
                ({ZS_QUADS{inc_valid && same_look}} & inc_quads);
      idle_q <= !look_block[look_ctx] && !(inc_valid && same_look_block);
    end
  end

  assign pend_busy = busy_q;
  assign block_late_idle = idle_q;
  assign pend_any = |block_nonzero;

  // For the bound checker: a retire with no late quad counted
  wire dec_at_zero = |block_zero_dec || |pos_zero_dec;
  wire unused_check = &{1'b0, dec_at_zero};

endmodule
