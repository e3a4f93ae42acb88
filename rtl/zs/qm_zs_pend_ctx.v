// =============================================================================
// qm_zs_pend_ctx.v : pending late quad counts of one context
// =============================================================================

module qm_zs_pend_ctx #(
    parameter integer CTX = 0
) (
    clk,
    rst_n,
    abort_q,
    look_ctx,
    look_stamp,
    inc_ctx,
    inc_stamp,
    inc_valid,
    inc_quads,
    dec_valid,
    dec_ctx,
    dec_qpos,
    look_busy,
    look_block_busy,
    pend_any,
    dec_at_zero
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../zs/qm_zs_defs.vh"
  `include "../zs/qm_zs_hot.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire abort_q;
  input wire [QM_CTX_W-1:0] look_ctx;
  input wire [QM_STAMP_W-1:0] look_stamp;
  input wire [QM_CTX_W-1:0] inc_ctx;
  input wire [QM_STAMP_W-1:0] inc_stamp;
  input wire inc_valid;
  input wire [ZS_QUADS-1:0] inc_quads;
  input wire dec_valid;
  input wire [QM_CTX_W-1:0] dec_ctx;
  input wire [QM_QPOS_W-1:0] dec_qpos;
  output wire [ZS_QUADS-1:0] look_busy;
  output wire look_block_busy;
  output wire pend_any;
  output wire dec_at_zero;

  localparam integer STAMPS = 64;
  localparam integer GROUP = 8;
  localparam integer GROUPS = STAMPS / GROUP;
  localparam integer BLOCK_STAMPS = 16;
  localparam [QM_CTX_W-1:0] CTX_ID = CTX[QM_CTX_W-1:0];

  // ---------------------------------------------------------------------------
  // Decodes
  // ---------------------------------------------------------------------------
  // Every context decodes the stamps itself, so no address bit fans out over
  // more than one context's counters.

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

  wire inc_ctx_here = inc_valid && (inc_ctx == CTX_ID);
  wire dec_ctx_here = dec_valid && (dec_ctx == CTX_ID);
  wire look_here = (look_ctx == CTX_ID);

  // Abort clear copies
  // Each group of counters takes its own registered copy of abort_q to keep
  // the clear off a single high-fanout net.
  wire [ZS_QUADS*GROUPS-1:0] clear_pos;
  reg clear_block_q;

  genvar gq;
  genvar gg;
  genvar gs;
  generate
    for (gq = 0; gq < ZS_QUADS * GROUPS; gq = gq + 1) begin : gen_clear_pos
      reg copy_q;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) copy_q <= 1'b0;
        else copy_q <= abort_q;
      end

      assign clear_pos[gq] = copy_q;
    end
  endgenerate

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) clear_block_q <= 1'b0;
    else clear_block_q <= abort_q;
  end

  // ---------------------------------------------------------------------------
  // Position counters, one bank per quad parity {qy[0], qx[0]}
  // ---------------------------------------------------------------------------
  // A position count is a 9-bit LFSR (x^9 + x^5 + 1) that steps forward on
  // an increment and back on a decrement, which is far smaller than a binary
  // up/down counter. Its 511 states cover the 256 tags, and the empty count
  // is state 1.
  localparam [ZS_PEND_W-1:0] POS_EMPTY = 9'h001;

  function automatic [ZS_PEND_W-1:0] pos_up(input [ZS_PEND_W-1:0] value);
    pos_up = {value[7:0], value[8] ^ value[4]};
  endfunction

  function automatic [ZS_PEND_W-1:0] pos_down(input [ZS_PEND_W-1:0] value);
    pos_down = {value[0] ^ value[5], value[8:1]};
  endfunction

  wire [ZS_QUADS*STAMPS-1:0] pos_nonzero;
  wire [ZS_QUADS*STAMPS-1:0] pos_zero_dec;

  generate
    for (gq = 0; gq < ZS_QUADS; gq = gq + 1) begin : gen_quad
      wire inc_here = inc_ctx_here && inc_quads[gq];
      wire dec_here = dec_ctx_here && (dec_quad == gq[1:0]);

      for (gs = 0; gs < STAMPS; gs = gs + 1) begin : gen_stamp
        localparam integer INDEX = gq * STAMPS + gs;
        localparam integer CLEAR = gq * GROUPS + gs / GROUP;

        wire up = inc_here && inc_hot[gs];
        wire down = dec_here && dec_hot[gs];
        reg [ZS_PEND_W-1:0] count_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) count_q <= POS_EMPTY;
          else if (clear_pos[CLEAR]) count_q <= POS_EMPTY;
          else if (up && !down) count_q <= pos_up(count_q);
          else if (down && !up) count_q <= pos_down(count_q);
        end

        assign pos_nonzero[INDEX]  = (count_q != POS_EMPTY);
        assign pos_zero_dec[INDEX] = down && (count_q == POS_EMPTY);
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Block counters {sy[2:1], sx[2:1]}
  // ---------------------------------------------------------------------------
  wire [BLOCK_STAMPS-1:0] block_nonzero;
  wire [BLOCK_STAMPS-1:0] block_zero_dec;

  generate
    for (gg = 0; gg < BLOCK_STAMPS; gg = gg + 1) begin : gen_block
      wire up = inc_ctx_here && inc_block_hot[gg];
      wire down = dec_ctx_here && dec_block_hot[gg];
      reg [ZS_PEND_W-1:0] count_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) count_q <= {ZS_PEND_W{1'b0}};
        else if (clear_block_q) count_q <= {ZS_PEND_W{1'b0}};
        else if (up || down) begin
          count_q <= count_q + (up ? {{(ZS_PEND_W - 3) {1'b0}}, inc_total} : {ZS_PEND_W{1'b0}}) -
                     {{(ZS_PEND_W - 1) {1'b0}}, down};
        end
      end

      assign block_nonzero[gg]  = (count_q != {ZS_PEND_W{1'b0}});
      assign block_zero_dec[gg] = down && (count_q == {ZS_PEND_W{1'b0}});
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------
  reg     [ZS_QUADS-1:0] look_pos;
  reg                    look_block;
  integer                q;
  integer                i;

  always @(*) begin
    for (q = 0; q < ZS_QUADS; q = q + 1) begin
      look_pos[q] = 1'b0;
      for (i = 0; i < STAMPS; i = i + 1) begin
        look_pos[q] = look_pos[q] || (look_hot[i] && pos_nonzero[q*STAMPS+i]);
      end
    end
    look_block = 1'b0;
    for (i = 0; i < BLOCK_STAMPS; i = i + 1) begin
      look_block = look_block || (look_block_hot[i] && block_nonzero[i]);
    end
  end

  assign look_busy = {ZS_QUADS{look_here}} & look_pos;
  assign look_block_busy = look_here && look_block;
  assign pend_any = |block_nonzero;
  assign dec_at_zero = |block_zero_dec || |pos_zero_dec;

endmodule
