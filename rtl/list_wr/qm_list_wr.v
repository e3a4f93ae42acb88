// =============================================================================
// qm_list_wr.v : tile list writer and list block allocator
// =============================================================================

module qm_list_wr #(
    parameter integer LINES = 32,
    parameter integer VB_N = 32,
    parameter integer PEND_N = 16,
    parameter integer REMISS_N = 4,
    parameter integer BUF = 128,
    parameter integer BW_W = 85
) (
    clk,
    rst_n,
    bw_lw_valid,
    bw_lw_ready,
    bw_lw_data,
    ax_cfg_insts,
    ax_cfg_inst,
    ax_cfg_ring_addr,
    ax_cfg_ring_size,
    ax_cfg_list_wm,
    ax_cfg_rec_base,
    ax_cfg_bmp_base,
    ax_job_start,
    ax_abort,
    ts_bin_release,
    ts_job_done,
    lw_pi_room,
    lw_pi_done,
    lw_ts_stop_req,
    lw_ts_oom,
    lw_ts_flushed,
    lw_idle,
    lw_ax_block,
    lw_mc_ar_valid,
    lw_mc_ar_ready,
    lw_mc_ar_addr,
    lw_mc_ar_len,
    lw_mc_r_valid,
    lw_mc_r_ready,
    lw_mc_r_data,
    lw_mc_r_last,
    lw_mc_r_resp,
    lw_mr_ar_valid,
    lw_mr_ar_ready,
    lw_mr_ar_addr,
    lw_mr_ar_len,
    lw_mr_r_valid,
    lw_mr_r_ready,
    lw_mr_r_data,
    lw_mr_r_last,
    lw_mr_r_resp,
    lw_mw_aw_valid,
    lw_mw_aw_ready,
    lw_mw_aw_addr,
    lw_mw_aw_len,
    lw_mw_w_valid,
    lw_mw_w_ready,
    lw_mw_w_data,
    lw_mw_w_strb,
    lw_mw_w_last,
    lw_mw_b_valid,
    lw_mw_b_resp
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  // Bin walk tile groups
  input wire bw_lw_valid;
  output wire bw_lw_ready;
  input wire [BW_W-1:0] bw_lw_data;
  // job configuration
  input wire [QM_INSTS_W-1:0] ax_cfg_insts;
  input wire [QM_INST_W-1:0] ax_cfg_inst;
  input wire [QM_INSTS*QM_ADDR_W-1:0] ax_cfg_ring_addr;
  input wire [QM_INSTS*QM_CFG_WORD_W-1:0] ax_cfg_ring_size;
  input wire [QM_INSTS*QM_CFG_WORD_W-1:0] ax_cfg_list_wm;
  input wire [QM_INSTS*QM_ADDR_W-1:0] ax_cfg_rec_base;
  input wire [QM_INSTS*QM_ADDR_W-1:0] ax_cfg_bmp_base;
  input wire ax_job_start;
  input wire ax_abort;
  // phase control
  input wire ts_bin_release;
  input wire ts_job_done;
  output wire [QM_ROOM_W-1:0] lw_pi_room;
  output wire lw_pi_done;
  output wire lw_ts_stop_req;
  output wire lw_ts_oom;
  output wire lw_ts_flushed;
  output wire lw_idle;
  // Block allocation events
  output wire [QM_LW_BANKS-1:0] lw_ax_block;
  // control read: free ring
  output wire lw_mc_ar_valid;
  input wire lw_mc_ar_ready;
  output wire [QM_ADDR_W-1:0] lw_mc_ar_addr;
  output wire [QM_LEN_W-1:0] lw_mc_ar_len;
  input wire lw_mc_r_valid;
  output wire lw_mc_r_ready;
  input wire [QM_DATA_W-1:0] lw_mc_r_data;
  input wire lw_mc_r_last;
  input wire [QM_RESP_W-1:0] lw_mc_r_resp;
  // bin read: tile records
  output wire lw_mr_ar_valid;
  input wire lw_mr_ar_ready;
  output wire [QM_ADDR_W-1:0] lw_mr_ar_addr;
  output wire [QM_LEN_W-1:0] lw_mr_ar_len;
  input wire lw_mr_r_valid;
  output wire lw_mr_r_ready;
  input wire [QM_DATA_W-1:0] lw_mr_r_data;
  input wire lw_mr_r_last;
  input wire [QM_RESP_W-1:0] lw_mr_r_resp;
  // bin write
  output wire lw_mw_aw_valid;
  input wire lw_mw_aw_ready;
  output wire [QM_ADDR_W-1:0] lw_mw_aw_addr;
  output wire [QM_LEN_W-1:0] lw_mw_aw_len;
  output wire lw_mw_w_valid;
  input wire lw_mw_w_ready;
  output wire [QM_DATA_W-1:0] lw_mw_w_data;
  output wire [QM_STRB_W-1:0] lw_mw_w_strb;
  output wire lw_mw_w_last;
  input wire lw_mw_b_valid;
  input wire [QM_RESP_W-1:0] lw_mw_b_resp;

  localparam integer BANKS = 4;
  localparam integer IDX_W = QM_TILE_IDX_W - 2;
  localparam integer LINE_W = $clog2(LINES);
  localparam integer VB_W = $clog2(VB_N);
  localparam integer ORDER_N = BANKS * REMISS_N;
  localparam integer ORDER_C_W = $clog2(ORDER_N + 1);
  localparam integer LINE_LAST = LINES - 1;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_CLEAR = 4'd1;
  localparam [3:0] ST_RUN = 4'd2;
  localparam [3:0] ST_DRAIN = 4'd3;
  localparam [3:0] ST_EVICT = 4'd4;
  localparam [3:0] ST_WRITE = 4'd5;
  localparam [3:0] ST_BMP = 4'd6;
  localparam [3:0] ST_WAIT_B = 4'd7;
  localparam [3:0] ST_DONE = 4'd8;
  localparam [3:0] ST_ABORT = 4'd9;

  // ---------------------------------------------------------------------------
  // Configuration of this instance
  // ---------------------------------------------------------------------------
  wire [    QM_ADDR_W-1:0] ring_addr = ax_cfg_ring_addr[ax_cfg_inst*40+:40];
  wire [QM_CFG_WORD_W-1:0] ring_size = ax_cfg_ring_size[ax_cfg_inst*32+:32];
  wire [QM_CFG_WORD_W-1:0] list_wm = ax_cfg_list_wm[ax_cfg_inst*32+:32];
  reg  [    QM_ADDR_W-1:0] rec_base;
  reg  [    QM_ADDR_W-1:0] bmp_base;

  reg  [              3:0] state_q;
  reg  [       LINE_W-1:0] walk_q;
  reg                      flushed_q;

  // ---------------------------------------------------------------------------
  // Input slice
  // ---------------------------------------------------------------------------
  wire                     s1_valid;
  wire                     s1_ready;
  wire [      QM_BW_W-1:0] s1_data;

  // The slice is ready in reset, so its input is opened one cycle after it
  reg                      in_open_q;
  wire                     in_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_open_q <= 1'b0;
    else in_open_q <= 1'b1;
  end

  assign bw_lw_ready = in_ready && in_open_q;

  qm_skid #(
      .WIDTH(QM_BW_W)
  ) u_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bw_lw_valid && in_open_q),
      .in_ready (in_ready),
      .in_data  (bw_lw_data),
      .out_valid(s1_valid),
      .out_ready(s1_ready),
      .out_data (s1_data)
  );

  wire [             2:0] s1_kind = s1_data[QM_BW_KIND_LSB+:QM_KIND_W];
  wire [             6:0] s1_gx = s1_data[QM_BW_GX_LSB+:7];
  wire [             6:0] s1_gy = s1_data[QM_BW_GY_LSB+:7];
  wire [             3:0] s1_mask = s1_data[QM_BW_MASK_LSB+:4];
  wire [    QM_SEQ_W-1:0] s1_seq = s1_data[QM_BW_SEQ_LSB+:QM_SEQ_W];
  wire [    QM_REF_W-1:0] s1_ref = s1_data[QM_BW_REF_LSB+:QM_REF_W];
  wire                    s1_tri = (s1_kind == QM_KIND_TRI) || (s1_kind == QM_KIND_TRI_LAST);
  wire                    s1_end = (s1_kind == QM_KIND_FRAME_END) || (s1_kind == QM_KIND_CUT_END);

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  wire [       BANKS-1:0] bank_ready;
  wire [       BANKS-1:0] bank_empty;
  wire [       BANKS-1:0] bank_jobs_empty;
  wire [       BANKS-1:0] bank_appended;
  wire                    run_want = (state_q == ST_RUN) && s1_valid && s1_tri;
  wire [       BANKS-1:0] bank_want = run_want ? s1_mask : {BANKS{state_q == ST_EVICT}};

  // Each bank takes an op on its own, and s1 moves on once every bank that
  // the op names has taken it. The valid of one bank then never waits for
  // the ready of another, which comes late from the bank blocks.
  reg  [       BANKS-1:0] taken_q;
  wire [       BANKS-1:0] bank_in_valid = bank_want & ~taken_q;
  wire [       BANKS-1:0] bank_take = bank_in_valid & bank_ready;
  wire                    all_taken = &(~bank_want | taken_q | bank_ready);
  wire                    run_take = run_want && all_taken;
  wire                    walk_take = (state_q == ST_EVICT) && all_taken;
  wire [       BANKS-1:0] run_in = run_want ? bank_take : {BANKS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) taken_q <= {BANKS{1'b0}};
    else if (ax_abort || run_take || walk_take) taken_q <= {BANKS{1'b0}};
    else taken_q <= taken_q | bank_take;
  end

  wire                    bank_clear;
  wire                    bank_abort = (state_q == ST_ABORT);
  wire [       BANKS-1:0] set_en;
  wire [ BANKS*IDX_W-1:0] set_index;
  wire [       BANKS-1:0] look_bit;
  wire [       BANKS-1:0] alloc_req;
  wire [       BANKS-1:0] alloc_grant;
  wire [    BANKS*32-1:0] alloc_block;
  wire [       BANKS-1:0] rd_valid;
  wire [       BANKS-1:0] rd_ready;
  wire [ BANKS*IDX_W-1:0] rd_tile;
  wire [BANKS*LINE_W-1:0] rd_line;
  reg  [       BANKS-1:0] rsp_valid_q;
  reg  [      LINE_W-1:0] rsp_line_q;
  reg  [ QM_LW_REC_W-1:0] rsp_data_q;

  wire [       BANKS-1:0] job_valid;
  wire [       BANKS-1:0] job_pop;
  wire [       BANKS-1:0] job_a_valid;
  wire [    BANKS*32-1:0] job_a_block;
  wire [     BANKS*7-1:0] job_a_start;
  wire [     BANKS*7-1:0] job_a_end;
  wire [       BANKS-1:0] job_a_close;
  wire [    BANKS*32-1:0] job_a_next;
  wire [  BANKS*1024-1:0] job_a_data;
  wire [       BANKS-1:0] job_r_valid;
  wire [  BANKS*VB_W-1:0] job_r_slot;
  wire [       BANKS-1:0] job_b_valid;
  wire [    BANKS*32-1:0] job_b_block;
  wire [     BANKS*7-1:0] job_b_offset;
  wire [    BANKS*32-1:0] job_b_next;
  wire [ BANKS*IDX_W-1:0] vb_rd_tile;
  wire [   BANKS*256-1:0] vb_rd_record;
  wire [       BANKS-1:0] vb_rd_blocked;
  wire [       BANKS-1:0] vb_issue;
  wire [       BANKS-1:0] vb_free;
  wire [  BANKS*VB_W-1:0] vb_free_slot;

  genvar g;
  generate
    for (g = 0; g < BANKS; g = g + 1) begin : gen_bank
      (* keep_hierarchy *)
      qm_list_bank #(
          .LINES(LINES),
          .VB_N(VB_N),
          .PEND_N(PEND_N),
          .REMISS_N(REMISS_N),
          .IDX_W(IDX_W)
      ) u_bank (
          .clk          (clk),
          .rst_n        (rst_n),
          .clear        (bank_clear),
          .job_abort    (bank_abort),
          .in_valid     (bank_in_valid[g]),
          .in_ready     (bank_ready[g]),
          .in_flush     (state_q == ST_EVICT),
          .in_line      (walk_q),
          .in_tile      ({s1_gy, s1_gx}),
          .in_seq       (s1_seq),
          .in_ref       (s1_ref),
          .look_bit     (look_bit[g]),
          .set_en       (set_en[g]),
          .set_index    (set_index[g*IDX_W+:IDX_W]),
          .alloc_req    (alloc_req[g]),
          .alloc_grant  (alloc_grant[g]),
          .alloc_block  (alloc_block[g*32+:32]),
          .rd_valid     (rd_valid[g]),
          .rd_ready     (rd_ready[g]),
          .rd_tile      (rd_tile[g*IDX_W+:IDX_W]),
          .rd_line      (rd_line[g*LINE_W+:LINE_W]),
          .rsp_valid    (rsp_valid_q[g]),
          .rsp_line     (rsp_line_q),
          .rsp_data     (rsp_data_q),
          .job_valid    (job_valid[g]),
          .job_pop      (job_pop[g]),
          .job_a_valid  (job_a_valid[g]),
          .job_a_block  (job_a_block[g*32+:32]),
          .job_a_start  (job_a_start[g*7+:7]),
          .job_a_end    (job_a_end[g*7+:7]),
          .job_a_close  (job_a_close[g]),
          .job_a_next   (job_a_next[g*32+:32]),
          .job_a_data   (job_a_data[g*1024+:1024]),
          .job_r_valid  (job_r_valid[g]),
          .job_r_slot   (job_r_slot[g*VB_W+:VB_W]),
          .job_b_valid  (job_b_valid[g]),
          .job_b_block  (job_b_block[g*32+:32]),
          .job_b_offset (job_b_offset[g*7+:7]),
          .job_b_next   (job_b_next[g*32+:32]),
          .vb_rd_tile   (vb_rd_tile[g*IDX_W+:IDX_W]),
          .vb_rd_record (vb_rd_record[g*256+:256]),
          .vb_rd_blocked(vb_rd_blocked[g]),
          .vb_issue     (vb_issue[g]),
          .vb_free      (vb_free[g]),
          .vb_free_slot (vb_free_slot[g*VB_W+:VB_W]),
          .empty        (bank_empty[g]),
          .jobs_empty   (bank_jobs_empty[g]),
          .appended     (bank_appended[g])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Touched bitmap
  // ---------------------------------------------------------------------------
  wire                 bmp_clearing;
  wire                 dump_en;
  wire [          7:0] dump_beat;
  wire [QM_DATA_W-1:0] dump_data;
  reg                  clear_start_q;

  (* keep_hierarchy *)
  qm_list_bmp #(
      .BANKS(BANKS),
      .IDX_W(IDX_W)
  ) u_bmp (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_start(clear_start_q),
      .clearing   (bmp_clearing),
      .look_en    (run_in),
      .look_index ({BANKS{s1_gy, s1_gx}}),
      .look_bit   (look_bit),
      .set_en     (set_en),
      .set_index  (set_index),
      .dump_en    (dump_en),
      .dump_beat  (dump_beat),
      .dump_insts (ax_cfg_insts),
      .dump_data  (dump_data)
  );

  // ---------------------------------------------------------------------------
  // Block allocator
  // ---------------------------------------------------------------------------
  wire alloc_stop;
  wire alloc_oom;
  wire alloc_idle;
  wire [31:0] alloc_free;
  wire [31:0] alloc_used;
  wire epoch_release = (state_q == ST_DONE) && ts_bin_release;

  (* keep_hierarchy *)
  qm_list_alloc #(
      .BANKS(BANKS),
      .BUF  (BUF)
  ) u_alloc (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_ring_addr(ring_addr),
      .cfg_ring_size(ring_size),
      .cfg_list_wm  (list_wm),
      .job_start    (ax_job_start && !ax_abort),
      .epoch_release(epoch_release),
      .job_done     (ts_job_done),
      .job_abort    (ax_abort),
      .req          (alloc_req),
      .grant        (alloc_grant),
      .block        (alloc_block),
      .stop_req     (alloc_stop),
      .oom          (alloc_oom),
      .idle         (alloc_idle),
      .free_count   (alloc_free),
      .used_count   (alloc_used),
      .mc_ar_valid  (lw_mc_ar_valid),
      .mc_ar_ready  (lw_mc_ar_ready),
      .mc_ar_addr   (lw_mc_ar_addr),
      .mc_ar_len    (lw_mc_ar_len),
      .mc_r_valid   (lw_mc_r_valid),
      .mc_r_ready   (lw_mc_r_ready),
      .mc_r_data    (lw_mc_r_data),
      .mc_r_last    (lw_mc_r_last),
      .mc_r_resp    (lw_mc_r_resp)
  );

  // Allocations, for the event counter
  reg [BANKS-1:0] block_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) block_q <= {BANKS{1'b0}};
    else block_q <= alloc_grant;
  end

  assign lw_ax_block = block_q;

  // ---------------------------------------------------------------------------
  // Record re-miss reads
  // ---------------------------------------------------------------------------
  reg     [          1:0] rr_q;
  reg                     ar_valid_q;
  reg     [QM_ADDR_W-1:0] ar_addr_q;
  reg     [          1:0] ar_bank_q;
  reg     [   LINE_W-1:0] ar_line_q;
  reg     [          1:0] rd_pick;
  reg                     rd_any;
  integer                 k;

  always @(*) begin
    rd_pick = rr_q;
    rd_any  = 1'b0;
    for (k = BANKS - 1; k >= 0; k = k - 1) begin
      if (rd_valid[rr_q+k[1:0]]) begin
        rd_pick = rr_q + k[1:0];
        rd_any  = 1'b1;
      end
    end
  end

  wire                 ar_fire = ar_valid_q && lw_mr_ar_ready;
  wire                 ar_load = rd_any && (!ar_valid_q || ar_fire);
  wire [    IDX_W-1:0] pick_tile = rd_tile[rd_pick*IDX_W+:IDX_W];
  wire [         15:0] pick_index = {pick_tile[IDX_W-1:7], rd_pick[1], pick_tile[6:0], rd_pick[0]};
  wire                 order_valid;
  wire [   LINE_W+1:0] order_data;
  wire [ORDER_C_W-1:0] order_count;
  wire                 order_room;

  assign rd_ready = ar_load ? (4'b0001 << rd_pick) : 4'b0000;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q       <= 2'd0;
      ar_valid_q <= 1'b0;
      ar_addr_q  <= 40'd0;
      ar_bank_q  <= 2'd0;
      ar_line_q  <= {LINE_W{1'b0}};
    end else if (ar_load) begin
      rr_q       <= rd_pick + 2'd1;
      ar_valid_q <= 1'b1;
      ar_addr_q  <= rec_base + {19'd0, pick_index, 5'd0};
      ar_bank_q  <= rd_pick;
      ar_line_q  <= rd_line[rd_pick*LINE_W+:LINE_W];
    end else if (ar_fire) begin
      ar_valid_q <= 1'b0;
    end
  end

  qm_fifo_clr #(
      .WIDTH(LINE_W + 2),
      .DEPTH(ORDER_N)
  ) u_read_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (ar_fire),
      .in_ready (order_room),
      .in_data  ({ar_line_q, ar_bank_q}),
      .out_valid(order_valid),
      .out_ready(lw_mr_r_valid),
      .out_data (order_data),
      .count    (order_count)
  );

  assign lw_mr_ar_valid = ar_valid_q;
  assign lw_mr_ar_addr  = ar_addr_q;
  assign lw_mr_ar_len   = 2'd0;
  assign lw_mr_r_ready  = 1'b1;

  // Record data is registered here, so each bank writes it into its line
  // state RAMs one cycle after the beat.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= {BANKS{1'b0}};
    end else begin
      rsp_valid_q <= (lw_mr_r_valid && !bank_abort) ? (4'b0001 << order_data[1:0]) : 4'b0000;
    end
  end

  always @(posedge clk) begin
    if (lw_mr_r_valid) begin
      rsp_line_q <= order_data[LINE_W+1:2];
      rsp_data_q <= lw_mr_r_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Write-back engine
  // ---------------------------------------------------------------------------
  // The record and bitmap bases are first used after the bitmap clear of a
  // job start, so they are taken from copies registered one cycle earlier.
  always @(posedge clk) begin
    rec_base <= ax_cfg_rec_base[ax_cfg_inst*40+:40];
    bmp_base <= ax_cfg_bmp_base[ax_cfg_inst*40+:40];
  end

  wire wb_idle;
  wire wb_writes_done;
  wire bmp_busy;
  reg  bmp_start_q;

  (* keep_hierarchy *)
  qm_list_wb #(
      .BANKS(BANKS),
      .VB_W (VB_W),
      .IDX_W(IDX_W)
  ) u_wb (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_abort    (bank_abort),
      .cfg_rec_base (rec_base),
      .cfg_bmp_base (bmp_base),
      .job_valid    (job_valid),
      .job_pop      (job_pop),
      .job_a_valid  (job_a_valid),
      .job_a_block  (job_a_block),
      .job_a_start  (job_a_start),
      .job_a_end    (job_a_end),
      .job_a_close  (job_a_close),
      .job_a_next   (job_a_next),
      .job_a_data   (job_a_data),
      .job_r_valid  (job_r_valid),
      .job_r_slot   (job_r_slot),
      .job_b_valid  (job_b_valid),
      .job_b_block  (job_b_block),
      .job_b_offset (job_b_offset),
      .job_b_next   (job_b_next),
      .vb_rd_tile   (vb_rd_tile),
      .vb_rd_record (vb_rd_record),
      .vb_rd_blocked(vb_rd_blocked),
      .vb_issue     (vb_issue),
      .vb_free      (vb_free),
      .vb_free_slot (vb_free_slot),
      .bmp_start    (bmp_start_q),
      .bmp_busy     (bmp_busy),
      .dump_en      (dump_en),
      .dump_beat    (dump_beat),
      .dump_data    (dump_data),
      .mw_aw_valid  (lw_mw_aw_valid),
      .mw_aw_ready  (lw_mw_aw_ready),
      .mw_aw_addr   (lw_mw_aw_addr),
      .mw_aw_len    (lw_mw_aw_len),
      .mw_w_valid   (lw_mw_w_valid),
      .mw_w_ready   (lw_mw_w_ready),
      .mw_w_data    (lw_mw_w_data),
      .mw_w_strb    (lw_mw_w_strb),
      .mw_w_last    (lw_mw_w_last),
      .mw_b_valid   (lw_mw_b_valid),
      .mw_b_resp    (lw_mw_b_resp),
      .idle         (wb_idle),
      .writes_done  (wb_writes_done)
  );

  // ---------------------------------------------------------------------------
  // Phase sequence
  // ---------------------------------------------------------------------------
  wire banks_empty = &bank_empty;
  wire jobs_empty = &bank_jobs_empty;
  wire reads_done = !ar_valid_q && (order_count == {ORDER_C_W{1'b0}});
  wire quiet = banks_empty && jobs_empty && wb_idle && wb_writes_done && reads_done;
  reg  bank_clear_q;

  assign s1_ready   = ((state_q == ST_RUN) && (!s1_tri || all_taken)) || (state_q == ST_ABORT);
  assign bank_clear = bank_clear_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= ST_IDLE;
      walk_q        <= {LINE_W{1'b0}};
      flushed_q     <= 1'b0;
      clear_start_q <= 1'b0;
      bank_clear_q  <= 1'b0;
      bmp_start_q   <= 1'b0;
    end else begin
      flushed_q     <= 1'b0;
      clear_start_q <= 1'b0;
      bank_clear_q  <= 1'b0;
      bmp_start_q   <= 1'b0;
      if (ax_abort) begin
        state_q <= ST_ABORT;
      end else if (ax_job_start) begin
        state_q       <= ST_CLEAR;
        clear_start_q <= 1'b1;
        bank_clear_q  <= 1'b1;
      end else begin
        case (state_q)
          ST_CLEAR: begin
            if (!clear_start_q && !bmp_clearing) state_q <= ST_RUN;
          end
          ST_RUN: begin
            if (s1_valid && s1_end) state_q <= ST_DRAIN;
          end
          ST_DRAIN: begin
            if (banks_empty) begin
              state_q <= ST_EVICT;
              walk_q  <= {LINE_W{1'b0}};
            end
          end
          ST_EVICT: begin
            if (walk_take) begin
              walk_q <= walk_q + 1'b1;
              if (walk_q == LINE_LAST[LINE_W-1:0]) state_q <= ST_WRITE;
            end
          end
          ST_WRITE: begin
            if (banks_empty && jobs_empty && wb_idle) begin
              state_q     <= ST_BMP;
              bmp_start_q <= 1'b1;
            end
          end
          ST_BMP: begin
            if (!bmp_start_q && !bmp_busy) state_q <= ST_WAIT_B;
          end
          ST_WAIT_B: begin
            if (wb_idle && wb_writes_done) begin
              state_q   <= ST_DONE;
              flushed_q <= 1'b1;
            end
          end
          ST_DONE: begin
            if (ts_bin_release) begin
              state_q       <= ST_CLEAR;
              clear_start_q <= 1'b1;
              bank_clear_q  <= 1'b1;
            end
          end
          ST_ABORT: begin
            if (quiet) begin
              state_q      <= ST_IDLE;
              bank_clear_q <= 1'b1;
            end
          end
          default: state_q <= ST_IDLE;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reserve room
  // ---------------------------------------------------------------------------
  // Room is the free count less the watermark and one block per entry taken
  // into a bank and not yet appended. A cycle's changes are registered before
  // the add, which leaves room late only for entries entering a bank, because a
  // grant comes with or before its append. Grants are counted from their
  // register, so they too land with or before their appends.
  localparam integer DELTA_W = 4;

  function automatic [DELTA_W-1:0] count4;
    input [BANKS-1:0] bits;
    begin
      count4 = {3'd0, bits[0]} + {3'd0, bits[1]} + {3'd0, bits[2]} + {3'd0, bits[3]};
    end
  endfunction

  reg [QM_ROOM_W-1:0] room_q;
  reg [DELTA_W-1:0] room_add_q;
  reg [DELTA_W-1:0] room_sub_q;
  reg done_q;

  wire [BANKS-1:0] ops_in = run_in;
  wire [DELTA_W-1:0] ops_taken = count4(block_q) + count4(ops_in);
  wire [QM_ROOM_W-1:0] room_next = room_q + {{(QM_ROOM_W - DELTA_W) {1'b0}}, room_add_q} -
      {{(QM_ROOM_W - DELTA_W) {1'b0}}, room_sub_q};
  wire room_start = (ax_job_start && !ax_abort) || epoch_release;
  wire tri_end_take = (state_q == ST_RUN) && s1_valid && s1_ready &&
      ((s1_kind == QM_KIND_TRI_LAST) || (s1_kind == QM_KIND_PRIM_END));

  wire [QM_ROOM_W-1:0] cfg_room = {{(QM_ROOM_W - 32) {1'b0}}, ring_size} -
      {{(QM_ROOM_W - 32) {1'b0}}, list_wm};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q     <= {QM_ROOM_W{1'b0}};
      room_add_q <= {DELTA_W{1'b0}};
      room_sub_q <= {DELTA_W{1'b0}};
      done_q     <= 1'b0;
    end else if (ax_abort) begin
      room_add_q <= {DELTA_W{1'b0}};
      room_sub_q <= {DELTA_W{1'b0}};
      done_q     <= 1'b0;
    end else begin
      room_add_q <= count4(bank_appended);
      room_sub_q <= ops_taken;
      // No entry is in a bank at a job start or release
      if (room_start) room_q <= cfg_room;
      else room_q <= room_next;
      done_q <= tri_end_take;
    end
  end

  assign lw_pi_room = room_q;
  assign lw_pi_done = done_q;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign lw_ts_stop_req = alloc_stop;
  assign lw_ts_oom = alloc_oom;
  assign lw_ts_flushed = flushed_q;
  assign lw_idle        = quiet && alloc_idle && !s1_valid &&
      ((state_q == ST_IDLE) || (state_q == ST_RUN) || (state_q == ST_DONE) ||
      (state_q == ST_ABORT));

  wire unused_ok = &{
    1'b0, lw_mr_r_last, lw_mr_r_resp, order_valid, order_room, alloc_free, alloc_used
  };

endmodule
