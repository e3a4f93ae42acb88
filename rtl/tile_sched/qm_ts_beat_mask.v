// =============================================================================
// qm_ts_beat_mask.v : block RAM write mask, one flop per column group
// =============================================================================

module qm_ts_beat_mask #(
    parameter integer GROUPS = 64
) (
    clk,
    rst_n,
    wr_beat,
    wr_mask
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../tile_sched/qm_tile_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [TS_BEAT_W-1:0] wr_beat;
  output wire [GROUPS-1:0] wr_mask;

  // Every column group of mask pins takes its own copy of the decoded beat,
  // and keep stops synthesis from merging the copies back into one net with a
  // fanout of 256. The copies take the beat of the incoming write, so they
  // line up with the write registered beside them.
  genvar c;
  generate
    for (c = 0; c < GROUPS; c = c + 1) begin : gen_col_mask
      localparam integer COL_BEAT = c / (GROUPS / 4);
      reg mask_q;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) mask_q <= (COL_BEAT == 0);
        else mask_q <= (wr_beat == COL_BEAT[1:0]);
      end

      assign wr_mask[c] = mask_q;
    end
  endgenerate

endmodule
