// =============================================================================
// qm_raster_walk.v : stamp walk over the emitted blocks
// =============================================================================

module qm_raster_walk (
    clk,
    rst_n,
    ax_abort,
    job_valid,
    job_ready,
    job_data,
    walk_enable,
    walk_valid,
    walk_job,
    walk_sx,
    walk_sy,
    walk_last,
    walk_busy
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../raster/qm_raster_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ax_abort;
  input wire job_valid;
  output wire job_ready;
  input wire [RA_JB_W-1:0] job_data;
  input wire walk_enable;
  output wire walk_valid;
  output wire [RA_JB_W-1:0] walk_job;
  output wire [RA_SXY_W-1:0] walk_sx;
  output wire [RA_SXY_W-1:0] walk_sy;
  output wire walk_last;
  output wire walk_busy;

  reg                        busy_q;
  reg     [     RA_JB_W-1:0] job_q;
  reg     [   RA_BLOCKS-1:0] left_q;
  reg     [             1:0] step_q;

  wire                       tri_job = (job_q[QM_ST_KIND_LSB+:QM_KIND_W] == QM_KIND_TRI);

  // ---------------------------------------------------------------------------
  // Lowest block still to walk
  // ---------------------------------------------------------------------------
  reg     [QM_HIZ_BLK_W-1:0] block;
  integer                    i;
  always @(*) begin
    block = {QM_HIZ_BLK_W{1'b0}};
    for (i = RA_BLOCKS - 1; i >= 0; i = i - 1) begin
      if (left_q[i]) block = i[QM_HIZ_BLK_W-1:0];
    end
  end

  wire [RA_BLOCKS-1:0] block_bit = {{(RA_BLOCKS - 1) {1'b0}}, 1'b1} << block;
  wire block_done = (step_q == 2'd3);
  wire job_done = !tri_job || (left_q == {RA_BLOCKS{1'b0}}) ||
                  (block_done && ((left_q & ~block_bit) == {RA_BLOCKS{1'b0}}));

  assign job_ready = !busy_q || (walk_enable && job_done);

  // ---------------------------------------------------------------------------
  // Walk state
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      left_q <= {RA_BLOCKS{1'b0}};
      step_q <= 2'd0;
    end else if (ax_abort) begin
      busy_q <= 1'b0;
      left_q <= {RA_BLOCKS{1'b0}};
      step_q <= 2'd0;
    end else if (job_ready) begin
      busy_q <= job_valid;
      left_q <= job_data[RA_JB_BLKS_LSB+:RA_BLOCKS];
      step_q <= 2'd0;
    end else if (walk_enable && tri_job) begin
      step_q <= step_q + 2'd1;
      if (block_done) left_q <= left_q & ~block_bit;
    end
  end

  always @(posedge clk) begin
    if (job_ready) job_q <= job_data;
  end

  // ---------------------------------------------------------------------------
  // Stamp out
  // ---------------------------------------------------------------------------
  assign walk_valid = busy_q && (!tri_job || (left_q != {RA_BLOCKS{1'b0}}));
  assign walk_job   = job_q;
  assign walk_sx    = {block[1:0], step_q[0]};
  assign walk_sy    = {block[3:2], step_q[1]};
  assign walk_last  = block_done;
  assign walk_busy  = busy_q;

endmodule
