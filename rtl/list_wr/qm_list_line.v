// =============================================================================
// qm_list_line.v : write-combining lines and write job queue
// =============================================================================

module qm_list_line #(
    parameter integer LINES      = 32,
    parameter integer JOBS       = 2,
    parameter integer META_W     = 160,
    parameter integer LINE_BYTES = 128,
    parameter integer LINE_W     = $clog2(LINES),
    parameter integer JOB_C_W    = $clog2(JOBS + 1)
) (
    clk,
    rst_n,
    clear,
    job_abort,
    write,
    capture,
    job,
    line,
    entry,
    entry_len,
    pos,
    meta,
    job_room,
    job_valid,
    job_pop,
    job_meta,
    job_data,
    head_load,
    busy
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire job_abort;
  // s5 results
  input wire write;
  input wire capture;
  input wire job;
  input wire [LINE_W-1:0] line;
  input wire [QM_LW_ENTRY_W-1:0] entry;
  input wire [QM_LW_ENTRY_LEN_W-1:0] entry_len;
  input wire [QM_LW_OFF_W-1:0] pos;
  input wire [META_W-1:0] meta;
  // job queue
  output wire job_room;
  output wire job_valid;
  input wire job_pop;
  output wire [META_W-1:0] job_meta;
  output wire [QM_BLOCK_W-1:0] job_data;
  output wire head_load;
  output wire busy;

  localparam integer JOB_P_W = (JOBS > 1) ? $clog2(JOBS) : 1;
  localparam integer JOB_LAST = JOBS - 1;

  // ---------------------------------------------------------------------------
  // s6: line write and capture
  // ---------------------------------------------------------------------------
  reg                         write_q;
  reg                         capture_q;
  reg                         s6_job_q;
  reg                         s7_job_q;
  reg [           LINE_W-1:0] line_q;
  reg [    QM_LW_ENTRY_W-1:0] entry_q;
  reg [QM_LW_ENTRY_LEN_W-1:0] entry_len_q;
  reg [      QM_LW_OFF_W-1:0] pos_q;
  reg [           META_W-1:0] s6_meta_q;
  reg [           META_W-1:0] s7_meta_q;
  reg [          JOB_C_W-1:0] job_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q   <= 1'b0;
      capture_q <= 1'b0;
      s6_job_q  <= 1'b0;
      s7_job_q  <= 1'b0;
    end else begin
      write_q   <= write;
      capture_q <= capture;
      s6_job_q  <= job;
      s7_job_q  <= s6_job_q && !job_abort;
    end
  end

  always @(posedge clk) begin
    line_q      <= line;
    entry_q     <= entry;
    entry_len_q <= entry_len;
    pos_q       <= pos;
    s6_meta_q   <= meta;
    s7_meta_q   <= s6_meta_q;
  end

  wire [LINE_BYTES*8-1:0] line_wdata = {{(LINE_BYTES * 8 - QM_LW_ENTRY_W) {1'b0}}, entry_q} << {pos_q, 3'b000};
  wire [  LINE_BYTES-1:0] entry_mask = ({{(LINE_BYTES - 1) {1'b0}}, 1'b1} << entry_len_q) -
      {{(LINE_BYTES - 1) {1'b0}}, 1'b1};
  wire [LINE_BYTES-1:0] line_wmask = entry_mask << pos_q;
  wire [LINE_BYTES*8-1:0] line_rdata;

  // A capture read returns the line as it was before this cycle's write. A
  // closing or evicted block is therefore read out in the same cycle as the
  // first entry of its successor is written, and the line is reused at once.
  qm_ram_1r1w #(
      .DEPTH (LINES),
      .WIDTH (LINE_BYTES * 8),
      .MASK_W(LINE_BYTES)
  ) u_lines (
      .clk    (clk),
      .wr_en  (write_q),
      .wr_addr(line_q),
      .wr_data(line_wdata),
      .wr_mask(line_wmask),
      .rd_en  (capture_q),
      .rd_addr(line_q),
      .rd_data(line_rdata)
  );

  // ---------------------------------------------------------------------------
  // s7: job queue
  // ---------------------------------------------------------------------------
  reg [META_W-1:0] job_meta_q[0:JOBS-1];
  reg [LINE_BYTES*8-1:0] job_data_q[0:JOBS-1];
  reg [JOB_P_W-1:0] job_head_q;
  reg [JOB_P_W-1:0] job_tail_q;
  wire job_push = s7_job_q;
  wire job_take = job_pop && (job_count_q != {JOB_C_W{1'b0}});

  // Jobs in s6 and s7
  wire [JOB_C_W-1:0] job_pending = job_count_q + {{(JOB_C_W - 1) {1'b0}}, s6_job_q} +
      {{(JOB_C_W - 1) {1'b0}}, s7_job_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_head_q  <= {JOB_P_W{1'b0}};
      job_tail_q  <= {JOB_P_W{1'b0}};
      job_count_q <= {JOB_C_W{1'b0}};
    end else if (clear) begin
      job_head_q  <= {JOB_P_W{1'b0}};
      job_tail_q  <= {JOB_P_W{1'b0}};
      job_count_q <= {JOB_C_W{1'b0}};
    end else begin
      if (job_push)
        job_tail_q <= (job_tail_q == JOB_LAST[JOB_P_W-1:0]) ? {JOB_P_W{1'b0}} : job_tail_q + 1'b1;
      if (job_take)
        job_head_q <= (job_head_q == JOB_LAST[JOB_P_W-1:0]) ? {JOB_P_W{1'b0}} : job_head_q + 1'b1;
      job_count_q <= job_count_q + {{(JOB_C_W - 1) {1'b0}}, job_push} -
          {{(JOB_C_W - 1) {1'b0}}, job_take};
    end
  end

  always @(posedge clk) begin
    if (job_push) begin
      job_meta_q[job_tail_q] <= s7_meta_q;
      job_data_q[job_tail_q] <= line_rdata;
    end
  end

  assign job_room  = (job_pending < JOBS[JOB_C_W-1:0]);
  assign job_valid = (job_count_q != {JOB_C_W{1'b0}});
  assign job_meta  = job_meta_q[job_head_q];
  assign job_data  = job_data_q[job_head_q];
  assign head_load = job_push && (job_count_q == {JOB_C_W{1'b0}});
  assign busy      = s6_job_q || s7_job_q;

endmodule
