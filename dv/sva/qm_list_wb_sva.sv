// =============================================================================
// qm_list_wb_sva.sv : list write-back job and write port handshakes
// =============================================================================

module qm_list_wb_sva #(
    parameter integer BANKS  = 4,
    parameter integer VB_W   = 3,
    parameter integer RESP_N = 256
) (
    clk,
    rst_n,
    job_abort,
    job_valid,
    job_pop,
    job_a_valid,
    job_a_block,
    job_a_start,
    job_a_end,
    job_a_close,
    job_a_next,
    job_a_data,
    job_r_valid,
    job_r_slot,
    job_b_valid,
    job_b_block,
    job_b_offset,
    job_b_next,
    mw_aw_valid,
    mw_aw_ready,
    mw_aw_addr,
    mw_aw_len,
    mw_w_valid,
    mw_w_ready,
    mw_w_data,
    mw_w_strb,
    mw_w_last,
    mw_b_valid,
    mw_b_resp,
    aw_push,
    aw_addr,
    rec_go,
    rec_addr
);

  `include "qm_defs.vh"

  localparam integer BN_W = QM_BLOCK_NUM_W;
  localparam integer OFF_W = QM_LW_OFF_W;

  input logic clk;
  input logic rst_n;
  input logic job_abort;
  input logic [BANKS-1:0] job_valid;
  input logic [BANKS-1:0] job_pop;
  input logic [BANKS-1:0] job_a_valid;
  input logic [BANKS*BN_W-1:0] job_a_block;
  input logic [BANKS*OFF_W-1:0] job_a_start;
  input logic [BANKS*OFF_W-1:0] job_a_end;
  input logic [BANKS-1:0] job_a_close;
  input logic [BANKS*BN_W-1:0] job_a_next;
  input logic [BANKS*QM_BLOCK_W-1:0] job_a_data;
  input logic [BANKS-1:0] job_r_valid;
  input logic [BANKS*VB_W-1:0] job_r_slot;
  input logic [BANKS-1:0] job_b_valid;
  input logic [BANKS*BN_W-1:0] job_b_block;
  input logic [BANKS*OFF_W-1:0] job_b_offset;
  input logic [BANKS*BN_W-1:0] job_b_next;
  input logic mw_aw_valid;
  input logic mw_aw_ready;
  input logic [QM_ADDR_W-1:0] mw_aw_addr;
  input logic [QM_LEN_W-1:0] mw_aw_len;
  input logic mw_w_valid;
  input logic mw_w_ready;
  input logic [QM_DATA_W-1:0] mw_w_data;
  input logic [QM_STRB_W-1:0] mw_w_strb;
  input logic mw_w_last;
  input logic mw_b_valid;
  input logic [QM_RESP_W-1:0] mw_b_resp;
  input logic aw_push;
  input logic [QM_ADDR_W-1:0] aw_addr;
  input logic rec_go;
  input logic [QM_ADDR_W-1:0] rec_addr;

  // ---------------------------------------------------------------------------
  // Bank jobs
  // ---------------------------------------------------------------------------
  // The job at the head of each bank queue is offered until the engine pops
  // it. A job abort empties the queues.
  localparam integer JOB_W = 4 + 4 * BN_W + 3 * OFF_W + QM_BLOCK_W + VB_W;

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : gen_bank
      wire [JOB_W-1:0] job = {
        job_a_valid[b],
        job_a_block[b*BN_W+:BN_W],
        job_a_start[b*OFF_W+:OFF_W],
        job_a_end[b*OFF_W+:OFF_W],
        job_a_close[b],
        job_a_next[b*BN_W+:BN_W],
        job_a_data[b*QM_BLOCK_W+:QM_BLOCK_W],
        job_r_valid[b],
        job_r_slot[b*VB_W+:VB_W],
        job_b_valid[b],
        job_b_block[b*BN_W+:BN_W],
        job_b_offset[b*OFF_W+:OFF_W],
        job_b_next[b*BN_W+:BN_W]
      };

      qm_hs_sva #(
          .WIDTH(JOB_W)
      ) u_job_hs (
          .clk  (clk),
          .rst_n(rst_n),
          .valid(job_valid[b]),
          .ready(job_pop[b]),
          .flush(job_abort),
          .data (job)
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Write port
  // ---------------------------------------------------------------------------
  // Addresses and beats are held through an abort, as AXI requires.
  qm_hs_sva #(
      .WIDTH(QM_ADDR_W + QM_LEN_W)
  ) u_aw_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(mw_aw_valid),
      .ready(mw_aw_ready),
      .flush(1'b0),
      .data ({mw_aw_addr, mw_aw_len})
  );

  qm_hs_sva #(
      .WIDTH(QM_DATA_W + QM_STRB_W + 1)
  ) u_w_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(mw_w_valid),
      .ready(mw_w_ready),
      .flush(1'b0),
      .data ({mw_w_data, mw_w_strb, mw_w_last})
  );

  // ---------------------------------------------------------------------------
  // Record write order
  // ---------------------------------------------------------------------------
  // Every burst waits for its B response in the order it was queued. A record
  // write must not issue while an earlier write to the same record waits.
  localparam integer WAIT_N = 2 * RESP_N;
  localparam integer WAIT_W = $clog2(WAIT_N);

  logic [QM_ADDR_W-1:0] wait_addr  [WAIT_N];
  logic [   WAIT_N-1:0] wait_record;
  logic [   WAIT_W-1:0] wait_head;
  logic [     WAIT_W:0] wait_count;
  logic [   WAIT_W-1:0] wait_tail;
  logic                 wait_pop;
  logic                 record_waiting;

  assign wait_tail = wait_head + wait_count[WAIT_W-1:0];
  assign wait_pop  = mw_b_valid && (wait_count != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_head  <= '0;
      wait_count <= '0;
    end else begin
      if (aw_push) begin
        wait_addr[wait_tail]   <= aw_addr;
        wait_record[wait_tail] <= rec_go;
      end
      if (wait_pop) wait_head <= wait_head + 1'b1;
      wait_count <= wait_count + (WAIT_W + 1)'(aw_push) - (WAIT_W + 1)'(wait_pop);
    end
  end

  always_comb begin
    record_waiting = 1'b0;
    if (rec_go) begin
      for (int i = 0; i < WAIT_N; i++) begin
        if (i < int'(wait_count) && wait_record[WAIT_W'(wait_head + WAIT_W'(i))] &&
            wait_addr[WAIT_W'(wait_head + WAIT_W'(i))] == rec_addr) begin
          record_waiting = 1'b1;
        end
      end
    end
  end

  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n) rec_go |-> !record_waiting);

  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wait_count < WAIT_N);

  // Write responses have no ready
  qm_hs_sva #(
      .WIDTH(QM_RESP_W)
  ) u_b_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(mw_b_valid),
      .ready(1'b1),
      .flush(1'b0),
      .data (mw_b_resp)
  );

endmodule
