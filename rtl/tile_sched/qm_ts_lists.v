// =============================================================================
// qm_ts_lists.v : list decoders of two binners
// =============================================================================

// Layout block boundary
(* keep_hierarchy *)
module qm_ts_lists (
    clk,
    rst_n,
    clear,
    wr_en,
    wr_slot,
    wr_beat,
    wr_data,
    wr_last,
    wr_off,
    slot_free,
    out_valid,
    out_ready,
    out_data
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../tile_sched/qm_tile_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [TS_LIST_BINS-1:0] clear;
  input wire [TS_LIST_BINS-1:0] wr_en;
  input wire [TS_SLOT_W-1:0] wr_slot;
  input wire [TS_BEAT_W-1:0] wr_beat;
  input wire [QM_DATA_W-1:0] wr_data;
  input wire wr_last;
  input wire [TS_OFF_W-1:0] wr_off;
  output wire [TS_LIST_BINS*TS_DEC_SLOTS-1:0] slot_free;
  output wire [TS_LIST_BINS-1:0] out_valid;
  input wire [TS_LIST_BINS-1:0] out_ready;
  output wire [TS_LIST_BINS*TS_EN_W-1:0] out_data;

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : gen_decode
      qm_ts_decode u_decode (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (clear[b]),
          .wr_en    (wr_en[b]),
          .wr_slot  (wr_slot),
          .wr_beat  (wr_beat),
          .wr_data  (wr_data),
          .wr_last  (wr_last),
          .wr_off   (wr_off),
          .slot_free(slot_free[2*b+:2]),
          .out_valid(out_valid[b]),
          .out_ready(out_ready[b]),
          .out_data (out_data[65*b+:65])
      );
    end
  endgenerate

endmodule
