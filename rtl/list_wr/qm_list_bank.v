// =============================================================================
// qm_list_bank.v : one parity bank of the tail cache
// =============================================================================

module qm_list_bank #(
    parameter integer LINES    = 32,
    parameter integer VB_N     = 8,
    parameter integer PEND_N   = 16,
    parameter integer REMISS_N = 4,
    parameter integer JOBS     = 2,
    parameter integer IDX_W    = 14,
    parameter integer LINE_W   = $clog2(LINES),
    parameter integer VB_W     = $clog2(VB_N)
) (
    clk,
    rst_n,
    clear,
    job_abort,
    in_valid,
    in_ready,
    in_flush,
    in_line,
    in_tile,
    in_seq,
    in_ref,
    look_bit,
    set_en,
    set_index,
    alloc_req,
    alloc_grant,
    alloc_block,
    rd_valid,
    rd_ready,
    rd_tile,
    rd_line,
    rsp_valid,
    rsp_line,
    rsp_data,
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
    vb_rd_tile,
    vb_rd_record,
    vb_rd_blocked,
    vb_issue,
    vb_free,
    vb_free_slot,
    empty,
    jobs_empty,
    appended
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire job_abort;
  // s2 input
  input wire in_valid;
  output wire in_ready;
  input wire in_flush;
  input wire [LINE_W-1:0] in_line;
  input wire [IDX_W-1:0] in_tile;
  input wire [QM_SEQ_W-1:0] in_seq;
  input wire [QM_REF_W-1:0] in_ref;
  input wire look_bit;
  output wire set_en;
  output wire [IDX_W-1:0] set_index;
  // block allocation at s5
  output wire alloc_req;
  input wire alloc_grant;
  input wire [QM_BLOCK_NUM_W-1:0] alloc_block;
  // record re-miss reads
  output wire rd_valid;
  input wire rd_ready;
  output wire [IDX_W-1:0] rd_tile;
  output wire [LINE_W-1:0] rd_line;
  input wire rsp_valid;
  input wire [LINE_W-1:0] rsp_line;
  input wire [QM_DATA_W-1:0] rsp_data;
  // write jobs
  output wire job_valid;
  input wire job_pop;
  output wire job_a_valid;
  output wire [QM_BLOCK_NUM_W-1:0] job_a_block;
  output wire [QM_LW_OFF_W-1:0] job_a_start;
  output wire [QM_LW_OFF_W-1:0] job_a_end;
  output wire job_a_close;
  output wire [QM_BLOCK_NUM_W-1:0] job_a_next;
  output wire [QM_BLOCK_W-1:0] job_a_data;
  output wire job_r_valid;
  output wire [VB_W-1:0] job_r_slot;
  output wire job_b_valid;
  output wire [QM_BLOCK_NUM_W-1:0] job_b_block;
  output wire [QM_LW_OFF_W-1:0] job_b_offset;
  output wire [QM_BLOCK_NUM_W-1:0] job_b_next;
  // Victim buffer access
  output wire [IDX_W-1:0] vb_rd_tile;
  output wire [QM_LW_REC_W-1:0] vb_rd_record;
  output wire vb_rd_blocked;
  input wire vb_issue;
  input wire vb_free;
  input wire [VB_W-1:0] vb_free_slot;
  output wire empty;
  output wire jobs_empty;
  output wire appended;

  localparam integer LINE_BYTES = QM_BLOCK_BYTES;
  // Write job fields
  localparam integer JA_VALID = 0;
  localparam integer JA_BLOCK = 1;
  localparam integer JA_START = 33;
  localparam integer JA_END = 40;
  localparam integer JA_CLOSE = 47;
  localparam integer JA_NEXT = 48;
  localparam integer JR_VALID = 80;
  localparam integer JR_SLOT = 81;
  localparam integer JB_VALID = JR_SLOT + VB_W;
  localparam integer JB_BLOCK = JB_VALID + 1;
  localparam integer JB_OFFSET = JB_BLOCK + 32;
  localparam integer JB_NEXT = JB_OFFSET + 7;
  localparam integer META_W = JB_NEXT + 32;

  // Record fields
  localparam integer REC_HEAD_LSB = 0;
  localparam integer REC_TAIL_LSB = 32;
  localparam integer REC_OFF_LSB = 64;
  localparam integer REC_SEQ_LSB = 96;
  localparam integer REC_REF_LSB = 128;
  localparam integer REC_CNT_LSB = 160;

  wire                    go;

  // ---------------------------------------------------------------------------
  // s2: lookup and install
  // ---------------------------------------------------------------------------
  wire [       IDX_W-1:0] look_tile;
  wire                    vb_hit;
  wire [    QM_SEQ_W-1:0] vb_seq;
  wire [    QM_REF_W-1:0] vb_ref;
  wire [QM_LW_LOAD_W-1:0] vb_load;
  wire                    vb_take;
  wire                    s3_valid;
  wire                    s3_append;
  wire                    s3_install;
  wire [ QM_LW_SRC_W-1:0] s3_src;
  wire                    s3_victim;
  wire [      LINE_W-1:0] s3_line;
  wire [       IDX_W-1:0] s3_tile;
  wire [    QM_SEQ_W-1:0] s3_seq;
  wire [    QM_REF_W-1:0] s3_ref;
  wire                    s3_prev_ram;
  wire [    QM_SEQ_W-1:0] s3_prev_seq;
  wire [    QM_REF_W-1:0] s3_prev_ref;
  wire [       IDX_W-1:0] s3_victim_tile;
  wire [QM_LW_LOAD_W-1:0] s3_vb_load;
  wire [QM_LW_PREV_W-1:0] last_rdata;
  wire                    s4_valid;
  wire                    s4_victim;
  wire [       IDX_W-1:0] s4_victim_tile;
  wire                    s5_valid;
  wire                    s5_victim;
  wire [       IDX_W-1:0] s5_victim_tile;
  wire                    look_idle;

  qm_list_bank_look #(
      .LINES   (LINES),
      .PEND_N  (PEND_N),
      .REMISS_N(REMISS_N),
      .IDX_W   (IDX_W)
  ) u_look (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .job_abort     (job_abort),
      .go            (go),
      .in_valid      (in_valid),
      .in_ready      (in_ready),
      .in_flush      (in_flush),
      .in_line       (in_line),
      .in_tile       (in_tile),
      .in_seq        (in_seq),
      .in_ref        (in_ref),
      .look_bit      (look_bit),
      .set_en        (set_en),
      .set_index     (set_index),
      .rsp_valid     (rsp_valid),
      .rsp_line      (rsp_line),
      .rsp_seq       (rsp_data[REC_SEQ_LSB+:32]),
      .rsp_ref       (rsp_data[REC_REF_LSB+:32]),
      .vb_look_tile  (look_tile),
      .vb_hit        (vb_hit),
      .vb_seq        (vb_seq),
      .vb_ref        (vb_ref),
      .vb_load       (vb_load),
      .vb_take       (vb_take),
      .s4_valid      (s4_valid),
      .s4_victim     (s4_victim),
      .s4_victim_tile(s4_victim_tile),
      .s5_valid      (s5_valid),
      .s5_victim     (s5_victim),
      .s5_victim_tile(s5_victim_tile),
      .s3_valid      (s3_valid),
      .s3_append     (s3_append),
      .s3_install    (s3_install),
      .s3_src        (s3_src),
      .s3_victim     (s3_victim),
      .s3_line       (s3_line),
      .s3_tile       (s3_tile),
      .s3_seq        (s3_seq),
      .s3_ref        (s3_ref),
      .s3_prev_ram   (s3_prev_ram),
      .s3_prev_seq   (s3_prev_seq),
      .s3_prev_ref   (s3_prev_ref),
      .s3_victim_tile(s3_victim_tile),
      .s3_vb_load    (s3_vb_load),
      .last_rdata    (last_rdata),
      .idle          (look_idle)
  );

  // ---------------------------------------------------------------------------
  // s3 to s5: deltas, encoding and placement
  // ---------------------------------------------------------------------------
  wire                         vb_room;
  wire [             VB_W-1:0] vb_slot;
  wire                         vb_write;
  wire [   QM_BLOCK_NUM_W-1:0] line_head;
  wire [   QM_BLOCK_NUM_W-1:0] line_tail;
  wire [      QM_LW_OFF_W-1:0] line_off;
  wire [    QM_LW_COUNT_W-1:0] line_count;
  wire [     QM_LW_PREV_W-1:0] victim_state;
  wire                         job_room;
  wire                         line_write;
  wire                         line_capture;
  wire                         line_job;
  wire [           LINE_W-1:0] line;
  wire [    QM_LW_ENTRY_W-1:0] entry;
  wire [QM_LW_ENTRY_LEN_W-1:0] entry_len;
  wire [      QM_LW_OFF_W-1:0] pos;
  wire [           META_W-1:0] meta;
  wire                         place_idle;

  qm_list_bank_place #(
      .LINES   (LINES),
      .REMISS_N(REMISS_N),
      .IDX_W   (IDX_W),
      .VB_W    (VB_W),
      .META_W  (META_W)
  ) u_place (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .job_abort     (job_abort),
      .go            (go),
      .s3_valid      (s3_valid),
      .s3_append     (s3_append),
      .s3_install    (s3_install),
      .s3_src        (s3_src),
      .s3_victim     (s3_victim),
      .s3_line       (s3_line),
      .s3_tile       (s3_tile),
      .s3_seq        (s3_seq),
      .s3_ref        (s3_ref),
      .s3_prev_ram   (s3_prev_ram),
      .s3_prev_seq   (s3_prev_seq),
      .s3_prev_ref   (s3_prev_ref),
      .s3_victim_tile(s3_victim_tile),
      .s3_vb_load    (s3_vb_load),
      .last_rdata    (last_rdata),
      .s4_valid      (s4_valid),
      .s4_victim     (s4_victim),
      .s4_victim_tile(s4_victim_tile),
      .s5_valid      (s5_valid),
      .s5_victim     (s5_victim),
      .s5_victim_tile(s5_victim_tile),
      .rsp_valid     (rsp_valid),
      .rsp_line      (rsp_line),
      .rsp_head      (rsp_data[REC_HEAD_LSB+:32]),
      .rsp_tail      (rsp_data[REC_TAIL_LSB+:32]),
      .rsp_off       (rsp_data[REC_OFF_LSB+:7]),
      .rsp_count     (rsp_data[REC_CNT_LSB+:32]),
      .alloc_req     (alloc_req),
      .alloc_grant   (alloc_grant),
      .alloc_block   (alloc_block),
      .rd_valid      (rd_valid),
      .rd_ready      (rd_ready),
      .rd_tile       (rd_tile),
      .rd_line       (rd_line),
      .vb_room       (vb_room),
      .vb_slot       (vb_slot),
      .vb_write      (vb_write),
      .line_head     (line_head),
      .line_tail     (line_tail),
      .line_off      (line_off),
      .line_count    (line_count),
      .victim_state  (victim_state),
      .job_room      (job_room),
      .line_write    (line_write),
      .line_capture  (line_capture),
      .line_job      (line_job),
      .line          (line),
      .entry         (entry),
      .entry_len     (entry_len),
      .pos           (pos),
      .meta          (meta),
      .idle          (place_idle)
  );

  // ---------------------------------------------------------------------------
  // Victim buffer
  // ---------------------------------------------------------------------------
  wire head_load;
  wire head_move = job_pop || head_load;

  (* keep_hierarchy *)
  qm_list_victim #(
      .VB_N (VB_N),
      .IDX_W(IDX_W)
  ) u_victim (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .look_tile  (look_tile),
      .look_hit   (vb_hit),
      .look_seq   (vb_seq),
      .look_ref   (vb_ref),
      .look_load  (vb_load),
      .take       (vb_take),
      .room       (vb_room),
      .write      (vb_write),
      .write_tile (s5_victim_tile),
      .write_head (line_head),
      .write_tail (line_tail),
      .write_off  (line_off),
      .write_seq  (victim_state[31:0]),
      .write_ref  (victim_state[63:32]),
      .write_count(line_count),
      .write_slot (vb_slot),
      .rd_slot    (job_r_slot),
      .rd_tile    (vb_rd_tile),
      .rd_record  (vb_rd_record),
      .rd_blocked (vb_rd_blocked),
      .head_move  (head_move),
      .issue      (vb_issue),
      .free       (vb_free),
      .free_slot  (vb_free_slot)
  );

  // ---------------------------------------------------------------------------
  // s6 and s7: lines and write jobs
  // ---------------------------------------------------------------------------
  wire              line_busy;
  wire [META_W-1:0] head_meta;

  (* keep_hierarchy *)
  qm_list_line #(
      .LINES     (LINES),
      .JOBS      (JOBS),
      .META_W    (META_W),
      .LINE_BYTES(LINE_BYTES)
  ) u_line (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .job_abort(job_abort),
      .write    (line_write),
      .capture  (line_capture),
      .job      (line_job),
      .line     (line),
      .entry    (entry),
      .entry_len(entry_len),
      .pos      (pos),
      .meta     (meta),
      .job_room (job_room),
      .job_valid(job_valid),
      .job_pop  (job_pop),
      .job_meta (head_meta),
      .job_data (job_a_data),
      .head_load(head_load),
      .busy     (line_busy)
  );

  assign job_a_valid = head_meta[JA_VALID];
  assign job_a_block = head_meta[JA_BLOCK+:32];
  assign job_a_start = head_meta[JA_START+:7];
  assign job_a_end = head_meta[JA_END+:7];
  assign job_a_close = head_meta[JA_CLOSE];
  assign job_a_next = head_meta[JA_NEXT+:32];
  assign job_r_valid = head_meta[JR_VALID];
  assign job_r_slot = head_meta[JR_SLOT+:VB_W];
  assign job_b_valid = head_meta[JB_VALID];
  assign job_b_block = head_meta[JB_BLOCK+:32];
  assign job_b_offset = head_meta[JB_OFFSET+:7];
  assign job_b_next = head_meta[JB_NEXT+:32];

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign empty = look_idle && place_idle && !line_busy;
  assign jobs_empty = !job_valid;
  assign appended = line_write;

  wire unused_ok = &{1'b0, rsp_data[255:192], rsp_data[95:71]};

endmodule
