// =============================================================================
// qm_setup_srt.v : two radix-2 SRT division steps for both slopes
// =============================================================================

module qm_setup_srt #(
    parameter integer STAGE = 0
) (
    clk,
    en,
    m_in,
    x_ws_in,
    x_wc_in,
    x_bits_in,
    x_pos_in,
    x_neg_in,
    y_ws_in,
    y_wc_in,
    y_bits_in,
    y_pos_in,
    y_neg_in,
    m_out,
    x_ws_out,
    x_wc_out,
    x_bits_out,
    x_pos_out,
    x_neg_out,
    y_ws_out,
    y_wc_out,
    y_bits_out,
    y_pos_out,
    y_neg_out
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire en;
  input wire [QM_SU_DIV_W-1:0] m_in;
  input wire [QM_SU_RES_W-1:0] x_ws_in;
  input wire [QM_SU_RES_W-1:0] x_wc_in;
  // Dividend bits below the live window and digits above it are zero
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [QM_SU_DIV_W-1:0] x_bits_in;
  input wire [QM_SU_QUO_W-1:0] x_pos_in;
  input wire [QM_SU_QUO_W-1:0] x_neg_in;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [QM_SU_RES_W-1:0] y_ws_in;
  input wire [QM_SU_RES_W-1:0] y_wc_in;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [QM_SU_DIV_W-1:0] y_bits_in;
  input wire [QM_SU_QUO_W-1:0] y_pos_in;
  input wire [QM_SU_QUO_W-1:0] y_neg_in;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [QM_SU_DIV_W-1:0] m_out;
  output reg [QM_SU_RES_W-1:0] x_ws_out;
  output reg [QM_SU_RES_W-1:0] x_wc_out;
  output wire [QM_SU_DIV_W-1:0] x_bits_out;
  output wire [QM_SU_QUO_W-1:0] x_pos_out;
  output wire [QM_SU_QUO_W-1:0] x_neg_out;
  output reg [QM_SU_RES_W-1:0] y_ws_out;
  output reg [QM_SU_RES_W-1:0] y_wc_out;
  output wire [QM_SU_DIV_W-1:0] y_bits_out;
  output wire [QM_SU_QUO_W-1:0] y_pos_out;
  output wire [QM_SU_QUO_W-1:0] y_neg_out;

  localparam integer W = 51;  // residual, two's complement

  // ---------------------------------------------------------------------------
  // One step
  // ---------------------------------------------------------------------------
  // The residual stays in carry-save form. The digit comes from the top four
  // bits of the doubled residual: +1 at or above 0, 0 at -1, -1 below.
  // Returns {sum, carry, digit +1, digit -1}.
  function [2*W+1:0] srt_step;
    input [W-1:0] ws;
    input [W-1:0] wc;
    input bit_in;
    input [QM_SU_DIV_W-1:0] m;
    reg [W:0] ys;
    reg [W:0] yc;
    reg [3:0] estimate;
    reg digit_pos;
    reg digit_neg;
    reg [W-1:0] op;
    begin
      ys        = {ws, bit_in};
      yc        = {wc, 1'b0};
      estimate  = ys[W:W-3] + yc[W:W-3];
      digit_pos = !estimate[3];
      digit_neg = estimate[3] && (estimate != 4'b1111);
      if (digit_pos) op = ~{2'b00, m};
      else if (digit_neg) op = {2'b00, m};
      else op = {W{1'b0}};
      srt_step = {
        ys[W-1:0] ^ yc[W-1:0] ^ op,
        (ys[W-2:0] & yc[W-2:0]) | (ys[W-2:0] & op[W-2:0]) | (yc[W-2:0] & op[W-2:0]),
        digit_pos,
        digit_pos,
        digit_neg
      };
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Two steps per stage
  // ---------------------------------------------------------------------------
  wire [2*W+1:0] x_first = srt_step(x_ws_in, x_wc_in, x_bits_in[48], m_in);
  wire [2*W+1:0] x_second = srt_step(x_first[2*W+1:W+2], x_first[W+1:2], x_bits_in[47], m_in);
  wire [2*W+1:0] y_first = srt_step(y_ws_in, y_wc_in, y_bits_in[48], m_in);
  wire [2*W+1:0] y_second = srt_step(y_first[2*W+1:W+2], y_first[W+1:2], y_bits_in[47], m_in);

  // ---------------------------------------------------------------------------
  // Residuals
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (en) begin
      m_out    <= m_in;
      x_ws_out <= x_second[2*W+1:W+2];
      x_wc_out <= x_second[W+1:2];
      y_ws_out <= y_second[2*W+1:W+2];
      y_wc_out <= y_second[W+1:2];
    end
  end

  // ---------------------------------------------------------------------------
  // Dividend bits still to enter
  // ---------------------------------------------------------------------------
  localparam integer BITS_OUT = (47 - 2 * STAGE > 0) ? 47 - 2 * STAGE : 0;

  generate
    if (BITS_OUT > 0) begin : gen_bits
      reg [BITS_OUT-1:0] x_bits_q;
      reg [BITS_OUT-1:0] y_bits_q;

      always @(posedge clk) begin
        if (en) begin
          x_bits_q <= x_bits_in[46-:BITS_OUT];
          y_bits_q <= y_bits_in[46-:BITS_OUT];
        end
      end

      assign x_bits_out = {x_bits_q, {(49 - BITS_OUT) {1'b0}}};
      assign y_bits_out = {y_bits_q, {(49 - BITS_OUT) {1'b0}}};
    end else begin : gen_no_bits
      assign x_bits_out = 49'd0;
      assign y_bits_out = 49'd0;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Quotient digits, modulo 2^55
  // ---------------------------------------------------------------------------
  localparam integer DIGITS_OUT = (2 * STAGE + 2 < 55) ? 2 * STAGE + 2 : 55;

  reg [DIGITS_OUT-1:0] x_pos_q;
  reg [DIGITS_OUT-1:0] x_neg_q;
  reg [DIGITS_OUT-1:0] y_pos_q;
  reg [DIGITS_OUT-1:0] y_neg_q;

  generate
    if (DIGITS_OUT > 2) begin : gen_shift
      always @(posedge clk) begin
        if (en) begin
          x_pos_q <= {x_pos_in[DIGITS_OUT-3:0], x_first[1], x_second[1]};
          x_neg_q <= {x_neg_in[DIGITS_OUT-3:0], x_first[0], x_second[0]};
          y_pos_q <= {y_pos_in[DIGITS_OUT-3:0], y_first[1], y_second[1]};
          y_neg_q <= {y_neg_in[DIGITS_OUT-3:0], y_first[0], y_second[0]};
        end
      end
    end else begin : gen_first
      always @(posedge clk) begin
        if (en) begin
          x_pos_q <= {x_first[1], x_second[1]};
          x_neg_q <= {x_first[0], x_second[0]};
          y_pos_q <= {y_first[1], y_second[1]};
          y_neg_q <= {y_first[0], y_second[0]};
        end
      end
    end

    if (DIGITS_OUT < 55) begin : gen_pad
      assign x_pos_out = {{(55 - DIGITS_OUT) {1'b0}}, x_pos_q};
      assign x_neg_out = {{(55 - DIGITS_OUT) {1'b0}}, x_neg_q};
      assign y_pos_out = {{(55 - DIGITS_OUT) {1'b0}}, y_pos_q};
      assign y_neg_out = {{(55 - DIGITS_OUT) {1'b0}}, y_neg_q};
    end else begin : gen_full
      assign x_pos_out = x_pos_q;
      assign x_neg_out = x_neg_q;
      assign y_pos_out = y_pos_q;
      assign y_neg_out = y_neg_q;
    end
  endgenerate

endmodule
