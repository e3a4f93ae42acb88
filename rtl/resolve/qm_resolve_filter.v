// =============================================================================
// qm_resolve_filter.v : four-sample box filter for one slot word
// =============================================================================

module qm_resolve_filter (
    clk,
    fmt16,
    word_s1,
    row0_s7,
    row1_s7
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../resolve/qm_resolve_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire fmt16;
  input wire [RS_WORD_W-1:0] word_s1;
  output wire [RS_HALF_BEAT_W-1:0] row0_s7;
  output wire [RS_HALF_BEAT_W-1:0] row1_s7;

  localparam integer ROW_W = RS_WORD_W / 2;

  // ---------------------------------------------------------------------------
  // Row j holds pixels 2 j and 2 j + 1
  // ---------------------------------------------------------------------------
  qm_resolve_filter_row u_row0 (
      .clk    (clk),
      .fmt16  (fmt16),
      .word_s1(word_s1[0+:ROW_W]),
      .row_s7 (row0_s7)
  );

  qm_resolve_filter_row u_row1 (
      .clk    (clk),
      .fmt16  (fmt16),
      .word_s1(word_s1[ROW_W+:ROW_W]),
      .row_s7 (row1_s7)
  );

endmodule
