// =============================================================================
// qm_ts_merge.v : four-way list merge by sequence number
// =============================================================================

module qm_ts_merge (
    clk,
    rst_n,
    clear,
    restart,
    lane_step,
    tile_valid,
    tile_ready,
    tile_data,
    ent_valid,
    ent_ready,
    ent_data,
    out_valid,
    out_ready,
    out_data
);

  // Shared and unit definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../tile_sched/qm_tile_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire restart;
  input wire [TS_LANE_W-1:0] lane_step;
  input wire tile_valid;
  output wire tile_ready;
  input wire [TS_TL_W-1:0] tile_data;
  input wire [QM_INSTS-1:0] ent_valid;
  output wire [QM_INSTS-1:0] ent_ready;
  input wire [QM_INSTS*TS_EN_W-1:0] ent_data;
  output wire out_valid;
  input wire out_ready;
  output wire [TS_MI_W-1:0] out_data;

  // ---------------------------------------------------------------------------
  // Heads of the lists, one lane per binner
  // ---------------------------------------------------------------------------
  // Each binner's lane follows the order of qm_ts_fetch, which steps a
  // binner's lane by the instance count after each of its tiles.
  reg  [TS_LANE_W-1:0] lane_q   [0:QM_INSTS-1];
  wire [31:0] head_seq [0:QM_INSTS-1];
  wire [31:0] head_ref [0:QM_INSTS-1];
  wire [ 3:0] head_eol;
  wire [ 3:0] head_valid;
  wire [ 3:0] lane_bit [0:QM_INSTS-1];

  genvar g;
  generate
    for (g = 0; g < QM_INSTS; g = g + 1) begin : gen_head
      wire [TS_EN_W-1:0] entry = ent_data[lane_q[g]*TS_EN_W+:TS_EN_W];

      assign head_eol[g]   = entry[TS_EN_EOL];
      assign head_seq[g]   = entry[TS_EN_SEQ_LSB+:32];
      assign head_ref[g]   = entry[TS_EN_REF_LSB+:32];
      assign head_valid[g] = ent_valid[lane_q[g]];
      assign lane_bit[g]   = 4'd1 << lane_q[g];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Winner
  // ---------------------------------------------------------------------------
  // The winner beats every other candidate in pairwise compares, so the choice
  // takes one comparator delay. Equal numbers go to the lower binner.
  reg            in_tile_q;
  reg     [27:0] tile_q;
  wire    [ 3:0] mask = tile_q[TS_TL_MSK_LSB+:4];
  wire    [ 3:0] cand = mask & ~head_eol;
  reg     [ 3:0] win;
  integer        i;
  integer        j;

  always @(*) begin
    for (i = 0; i < QM_INSTS; i = i + 1) begin
      win[i] = cand[i];
      for (j = 0; j < QM_INSTS; j = j + 1) begin
        if (j != i && cand[j]) begin
          if (j > i) win[i] = win[i] && (head_seq[i] <= head_seq[j]);
          else win[i] = win[i] && (head_seq[i] < head_seq[j]);
        end
      end
    end
  end

  wire [ 1:0] win_bin = win[0] ? 2'd0 : win[1] ? 2'd1 : win[2] ? 2'd2 : 2'd3;

  // ---------------------------------------------------------------------------
  // Step
  // ---------------------------------------------------------------------------
  reg         out_valid_q;
  reg  [92:0] out_q;
  wire        out_free = !out_valid_q || out_ready;
  wire        heads_ok = ((head_valid & mask) == mask);
  wire        do_start = !in_tile_q && tile_valid && out_free;
  wire        do_tri = in_tile_q && heads_ok && (cand != 4'd0) && out_free;
  wire        do_end = in_tile_q && heads_ok && (cand == 4'd0) && out_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_tile_q   <= 1'b0;
      out_valid_q <= 1'b0;
    end else if (clear) begin
      in_tile_q   <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (out_ready) out_valid_q <= 1'b0;
      if (do_start) begin
        in_tile_q   <= 1'b1;
        out_valid_q <= 1'b1;
      end else if (do_tri) begin
        out_valid_q <= 1'b1;
      end else if (do_end) begin
        in_tile_q   <= 1'b0;
        out_valid_q <= 1'b1;
      end
    end
  end

  // Tile and item registers are left out of the clear, which reaches the
  // two valid flops alone.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_q <= 28'd0;
      out_q  <= 93'd0;
    end else if (do_start) begin
      tile_q <= tile_data;
      out_q <= {
        tile_data[TS_TL_FLG_LSB+:8],
        tile_data[TS_TL_TY_LSB+:8],
        tile_data[TS_TL_TX_LSB+:8],
        64'd0,
        2'd0,
        QM_KIND_TILE_START
      };
    end else if (do_tri) begin
      out_q <= {
        tile_q[TS_TL_FLG_LSB+:8],
        tile_q[TS_TL_TY_LSB+:8],
        tile_q[TS_TL_TX_LSB+:8],
        head_ref[win_bin],
        head_seq[win_bin],
        win_bin,
        QM_KIND_TRI
      };
    end else if (do_end) begin
      out_q <= {
        tile_q[TS_TL_FLG_LSB+:8],
        tile_q[TS_TL_TY_LSB+:8],
        tile_q[TS_TL_TX_LSB+:8],
        64'd0,
        2'd0,
        QM_KIND_TILE_END
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Lane steps and entry pops
  // ---------------------------------------------------------------------------
  wire [3:0] pop_bins = do_tri ? win : do_end ? mask : 4'd0;

  integer l;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (l = 0; l < QM_INSTS; l = l + 1) lane_q[l] <= l[TS_LANE_W-1:0];
    end else if (clear || restart) begin
      for (l = 0; l < QM_INSTS; l = l + 1) lane_q[l] <= l[TS_LANE_W-1:0];
    end else if (do_end) begin
      for (l = 0; l < QM_INSTS; l = l + 1) if (mask[l]) lane_q[l] <= lane_q[l] + lane_step;
    end
  end

  assign tile_ready = do_start;
  assign ent_ready = ({4{pop_bins[0]}} & lane_bit[0]) | ({4{pop_bins[1]}} & lane_bit[1]) |
                     ({4{pop_bins[2]}} & lane_bit[2]) | ({4{pop_bins[3]}} & lane_bit[3]);
  assign out_valid = out_valid_q;
  assign out_data = out_q;

endmodule
