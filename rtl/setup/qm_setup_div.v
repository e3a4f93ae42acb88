// =============================================================================
// qm_setup_div.v : run of SRT division stages for both slopes
// =============================================================================

module qm_setup_div #(
    parameter integer FIRST  = 0,
    parameter integer STAGES = 19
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
  input wire [QM_SU_DIV_W-1:0] x_bits_in;
  input wire [QM_SU_QUO_W-1:0] x_pos_in;
  input wire [QM_SU_QUO_W-1:0] x_neg_in;
  input wire [QM_SU_RES_W-1:0] y_ws_in;
  input wire [QM_SU_RES_W-1:0] y_wc_in;
  input wire [QM_SU_DIV_W-1:0] y_bits_in;
  input wire [QM_SU_QUO_W-1:0] y_pos_in;
  input wire [QM_SU_QUO_W-1:0] y_neg_in;
  output wire [QM_SU_DIV_W-1:0] m_out;
  output wire [QM_SU_RES_W-1:0] x_ws_out;
  output wire [QM_SU_RES_W-1:0] x_wc_out;
  output wire [QM_SU_DIV_W-1:0] x_bits_out;
  output wire [QM_SU_QUO_W-1:0] x_pos_out;
  output wire [QM_SU_QUO_W-1:0] x_neg_out;
  output wire [QM_SU_RES_W-1:0] y_ws_out;
  output wire [QM_SU_RES_W-1:0] y_wc_out;
  output wire [QM_SU_DIV_W-1:0] y_bits_out;
  output wire [QM_SU_QUO_W-1:0] y_pos_out;
  output wire [QM_SU_QUO_W-1:0] y_neg_out;

  wire [QM_SU_DIV_W-1:0] m     [0:STAGES];
  wire [QM_SU_RES_W-1:0] x_ws  [0:STAGES];
  wire [QM_SU_RES_W-1:0] x_wc  [0:STAGES];
  wire [QM_SU_DIV_W-1:0] x_bits[0:STAGES];
  wire [QM_SU_QUO_W-1:0] x_pos [0:STAGES];
  wire [QM_SU_QUO_W-1:0] x_neg [0:STAGES];
  wire [QM_SU_RES_W-1:0] y_ws  [0:STAGES];
  wire [QM_SU_RES_W-1:0] y_wc  [0:STAGES];
  wire [QM_SU_DIV_W-1:0] y_bits[0:STAGES];
  wire [QM_SU_QUO_W-1:0] y_pos [0:STAGES];
  wire [QM_SU_QUO_W-1:0] y_neg [0:STAGES];

  assign m[0]      = m_in;
  assign x_ws[0]   = x_ws_in;
  assign x_wc[0]   = x_wc_in;
  assign x_bits[0] = x_bits_in;
  assign x_pos[0]  = x_pos_in;
  assign x_neg[0]  = x_neg_in;
  assign y_ws[0]   = y_ws_in;
  assign y_wc[0]   = y_wc_in;
  assign y_bits[0] = y_bits_in;
  assign y_pos[0]  = y_pos_in;
  assign y_neg[0]  = y_neg_in;

  genvar g;
  generate
    for (g = 0; g < STAGES; g = g + 1) begin : gen_srt
      qm_setup_srt #(
          .STAGE(FIRST + g)
      ) u_srt (
          .clk       (clk),
          .en        (en),
          .m_in      (m[g]),
          .x_ws_in   (x_ws[g]),
          .x_wc_in   (x_wc[g]),
          .x_bits_in (x_bits[g]),
          .x_pos_in  (x_pos[g]),
          .x_neg_in  (x_neg[g]),
          .y_ws_in   (y_ws[g]),
          .y_wc_in   (y_wc[g]),
          .y_bits_in (y_bits[g]),
          .y_pos_in  (y_pos[g]),
          .y_neg_in  (y_neg[g]),
          .m_out     (m[g+1]),
          .x_ws_out  (x_ws[g+1]),
          .x_wc_out  (x_wc[g+1]),
          .x_bits_out(x_bits[g+1]),
          .x_pos_out (x_pos[g+1]),
          .x_neg_out (x_neg[g+1]),
          .y_ws_out  (y_ws[g+1]),
          .y_wc_out  (y_wc[g+1]),
          .y_bits_out(y_bits[g+1]),
          .y_pos_out (y_pos[g+1]),
          .y_neg_out (y_neg[g+1])
      );
    end
  endgenerate

  assign m_out      = m[STAGES];
  assign x_ws_out   = x_ws[STAGES];
  assign x_wc_out   = x_wc[STAGES];
  assign x_bits_out = x_bits[STAGES];
  assign x_pos_out  = x_pos[STAGES];
  assign x_neg_out  = x_neg[STAGES];
  assign y_ws_out   = y_ws[STAGES];
  assign y_wc_out   = y_wc[STAGES];
  assign y_bits_out = y_bits[STAGES];
  assign y_pos_out  = y_pos[STAGES];
  assign y_neg_out  = y_neg[STAGES];

endmodule
