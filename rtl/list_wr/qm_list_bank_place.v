// =============================================================================
// qm_list_bank_place.v : s3 to s5 deltas, encoding and bank placement
// =============================================================================

module qm_list_bank_place #(
    parameter integer LINES    = 32,
    parameter integer REMISS_N = 4,
    parameter integer IDX_W    = 14,
    parameter integer VB_W     = 3,
    parameter integer META_W   = 156,
    parameter integer LINE_W   = $clog2(LINES)
) (
    clk,
    rst_n,
    clear,
    job_abort,
    go,
    s3_valid,
    s3_append,
    s3_install,
    s3_src,
    s3_victim,
    s3_line,
    s3_tile,
    s3_seq,
    s3_ref,
    s3_prev_ram,
    s3_prev_seq,
    s3_prev_ref,
    s3_victim_tile,
    s3_vb_load,
    last_rdata,
    s4_valid,
    s4_victim,
    s4_victim_tile,
    s5_valid,
    s5_victim,
    s5_victim_tile,
    rsp_valid,
    rsp_line,
    rsp_head,
    rsp_tail,
    rsp_off,
    rsp_count,
    alloc_req,
    alloc_grant,
    alloc_block,
    rd_valid,
    rd_ready,
    rd_tile,
    rd_line,
    vb_room,
    vb_slot,
    vb_write,
    line_head,
    line_tail,
    line_off,
    line_count,
    victim_state,
    job_room,
    line_write,
    line_capture,
    line_job,
    line,
    entry,
    entry_len,
    pos,
    meta,
    idle
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire job_abort;
  output wire go;
  // s3 op
  input wire s3_valid;
  input wire s3_append;
  input wire s3_install;
  input wire [QM_LW_SRC_W-1:0] s3_src;
  input wire s3_victim;
  input wire [LINE_W-1:0] s3_line;
  input wire [IDX_W-1:0] s3_tile;
  input wire [QM_SEQ_W-1:0] s3_seq;
  input wire [QM_REF_W-1:0] s3_ref;
  input wire s3_prev_ram;
  input wire [QM_SEQ_W-1:0] s3_prev_seq;
  input wire [QM_REF_W-1:0] s3_prev_ref;
  input wire [IDX_W-1:0] s3_victim_tile;
  input wire [QM_LW_LOAD_W-1:0] s3_vb_load;
  input wire [QM_LW_PREV_W-1:0] last_rdata;
  // evictions in s4 and s5
  output wire s4_valid;
  output wire s4_victim;
  output wire [IDX_W-1:0] s4_victim_tile;
  output wire s5_valid;
  output wire s5_victim;
  output wire [IDX_W-1:0] s5_victim_tile;
  // record responses
  input wire rsp_valid;
  input wire [LINE_W-1:0] rsp_line;
  input wire [QM_BLOCK_NUM_W-1:0] rsp_head;
  input wire [QM_BLOCK_NUM_W-1:0] rsp_tail;
  input wire [QM_LW_OFF_W-1:0] rsp_off;
  input wire [QM_LW_COUNT_W-1:0] rsp_count;
  // block allocation
  output wire alloc_req;
  input wire alloc_grant;
  input wire [QM_BLOCK_NUM_W-1:0] alloc_block;
  // record re-miss reads
  output wire rd_valid;
  input wire rd_ready;
  output wire [IDX_W-1:0] rd_tile;
  output wire [LINE_W-1:0] rd_line;
  // victim buffer write
  input wire vb_room;
  input wire [VB_W-1:0] vb_slot;
  output wire vb_write;
  output wire [QM_BLOCK_NUM_W-1:0] line_head;
  output wire [QM_BLOCK_NUM_W-1:0] line_tail;
  output wire [QM_LW_OFF_W-1:0] line_off;
  output wire [QM_LW_COUNT_W-1:0] line_count;
  output wire [QM_LW_PREV_W-1:0] victim_state;
  // line write and job
  input wire job_room;
  output wire line_write;
  output wire line_capture;
  output wire line_job;
  output wire [LINE_W-1:0] line;
  output wire [QM_LW_ENTRY_W-1:0] entry;
  output wire [QM_LW_ENTRY_LEN_W-1:0] entry_len;
  output wire [QM_LW_OFF_W-1:0] pos;
  output wire [META_W-1:0] meta;
  output wire idle;

  localparam [6:0] ENTRY_LIMIT = 7'd124;
  localparam [1:0] SRC_FIRST = 2'd0;
  localparam [1:0] SRC_VB = 2'd1;
  localparam [1:0] SRC_DRAM = 2'd2;

  // Tail state fields
  localparam integer TS_HEAD = 0;
  localparam integer TS_TAIL = 32;
  localparam integer TS_OFF = 64;
  localparam integer TS_WRITTEN = 71;
  localparam integer TS_COUNT = 78;
  localparam integer TS_W = 110;

  reg                          s4_valid_q;
  reg                          s4_append_q;
  reg                          s4_install_q;
  reg  [      QM_LW_SRC_W-1:0] s4_src_q;
  reg                          s4_victim_q;
  reg  [           LINE_W-1:0] s4_line_q;
  reg  [            IDX_W-1:0] s4_tile_q;
  reg  [         QM_SEQ_W-1:0] s4_seq_delta_q;
  reg  [         QM_REF_W-1:0] s4_ref_delta_q;
  reg  [            IDX_W-1:0] s4_victim_tile_q;
  reg  [     QM_LW_PREV_W-1:0] s4_victim_state_q;
  reg  [     QM_LW_LOAD_W-1:0] s4_load_q;

  reg                          s5_valid_q;
  reg                          s5_append_q;
  reg                          s5_install_q;
  reg  [      QM_LW_SRC_W-1:0] s5_src_q;
  reg                          s5_victim_q;
  reg  [           LINE_W-1:0] s5_line_q;
  reg  [            IDX_W-1:0] s5_tile_q;
  reg  [    QM_LW_ENTRY_W-1:0] s5_entry_q;
  reg  [QM_LW_ENTRY_LEN_W-1:0] s5_len_q;
  reg  [      QM_LW_OFF_W-1:0] s5_room_q;
  reg                          s5_vb_fits_q;
  reg  [            IDX_W-1:0] s5_victim_tile_q;
  reg  [     QM_LW_PREV_W-1:0] s5_victim_state_q;
  reg  [     QM_LW_LOAD_W-1:0] s5_load_q;

  // ---------------------------------------------------------------------------
  // s3: deltas
  // ---------------------------------------------------------------------------
  wire [         QM_SEQ_W-1:0] prev_seq = s3_prev_ram ? last_rdata[31:0] : s3_prev_seq;
  wire [         QM_REF_W-1:0] prev_ref = s3_prev_ram ? last_rdata[63:32] : s3_prev_ref;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
    end else if (job_abort || clear) begin
      s4_valid_q <= 1'b0;
    end else if (go) begin
      s4_valid_q <= s3_valid;
    end
  end

  always @(posedge clk) begin
    if (go) begin
      s4_append_q       <= s3_append;
      s4_install_q      <= s3_install;
      s4_src_q          <= s3_src;
      s4_victim_q       <= s3_victim;
      s4_line_q         <= s3_line;
      s4_tile_q         <= s3_tile;
      s4_seq_delta_q    <= s3_seq - prev_seq;
      s4_ref_delta_q    <= s3_ref - prev_ref;
      s4_victim_tile_q  <= s3_victim_tile;
      s4_victim_state_q <= last_rdata;
      s4_load_q         <= s3_vb_load;
    end
  end

  // ---------------------------------------------------------------------------
  // s4: entry encoding
  // ---------------------------------------------------------------------------
  wire [QM_LW_ENTRY_W-1:0] s4_entry;
  wire [QM_LW_ENTRY_LEN_W-1:0] s4_len;

  qm_list_enc u_enc (
      .seq_delta(s4_seq_delta_q),
      .ref_delta(s4_ref_delta_q),
      .entry    (s4_entry),
      .entry_len(s4_len)
  );

  // The fit test in s5 compares the offset from the tail state RAM with a
  // limit computed here, to keep the adder off the path into the allocator.
  wire [QM_LW_OFF_W-1:0] s4_room = ENTRY_LIMIT - {3'd0, s4_len};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid_q <= 1'b0;
    end else if (job_abort || clear) begin
      s5_valid_q <= 1'b0;
    end else if (go) begin
      s5_valid_q <= s4_valid_q;
    end
  end

  always @(posedge clk) begin
    if (go) begin
      s5_append_q    <= s4_append_q;
      s5_install_q    <= s4_install_q;
      s5_src_q    <= s4_src_q;
      s5_victim_q    <= s4_victim_q;
      s5_line_q   <= s4_line_q;
      s5_tile_q   <= s4_tile_q;
      s5_entry_q  <= s4_entry;
      s5_len_q    <= s4_len;
      s5_room_q   <= s4_room;
      s5_vb_fits_q <= (s4_load_q[70:64] <= s4_room);
      s5_victim_tile_q  <= s4_victim_tile_q;
      s5_victim_state_q <= s4_victim_state_q;
      s5_load_q   <= s4_load_q;
    end
  end

  // ---------------------------------------------------------------------------
  // s5: placement, allocation and write-back jobs
  // ---------------------------------------------------------------------------
  wire [LINE_W-1:0] cur_line = s5_line_q;
  wire              install_first = s5_install_q && (s5_src_q == SRC_FIRST);
  wire              install_vb = s5_install_q && (s5_src_q == SRC_VB);
  wire              install_dram = s5_install_q && (s5_src_q == SRC_DRAM);

  // ---------------------------------------------------------------------------
  // Tail state RAM
  // ---------------------------------------------------------------------------
  // Read for the op moving from s4 to s5. The op leaving s5 in the same cycle
  // writes after that read, so its state is forwarded when the lines match.
  wire              tail_write;
  wire [  TS_W-1:0] tail_wdata;
  wire [  TS_W-1:0] tail_rdata;
  reg               tail_fwd_q;
  reg  [  TS_W-1:0] tail_fwd_data_q;

  wire [  TS_W-1:0] rsp_state = {rsp_count, rsp_off, rsp_off, rsp_tail, rsp_head};

  qm_ram_1r1w #(
      .DEPTH (LINES),
      .WIDTH (TS_W),
      .MASK_W(1)
  ) u_tail (
      .clk    (clk),
      .wr_en  (tail_write || rsp_valid),
      .wr_addr(rsp_valid ? rsp_line : cur_line),
      .wr_data(rsp_valid ? rsp_state : tail_wdata),
      .wr_mask(1'b1),
      .rd_en  (go),
      .rd_addr(s4_line_q),
      .rd_data(tail_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tail_fwd_q <= 1'b0;
    else if (go) tail_fwd_q <= tail_write && (s4_line_q == cur_line);
  end

  always @(posedge clk) begin
    if (tail_write) tail_fwd_data_q <= tail_wdata;
  end

  wire [TS_W-1:0] line_state = tail_fwd_q ? tail_fwd_data_q : tail_rdata;
  wire [QM_LW_OFF_W-1:0] line_written = line_state[TS_WRITTEN+:7];

  assign line_head  = line_state[TS_HEAD+:32];
  assign line_tail  = line_state[TS_TAIL+:32];
  assign line_off   = line_state[TS_OFF+:7];
  assign line_count = line_state[TS_COUNT+:32];

  // ---------------------------------------------------------------------------
  // Placement
  // ---------------------------------------------------------------------------
  wire [QM_BLOCK_NUM_W-1:0] cur_head = install_vb ? s5_load_q[31:0] : line_head;
  wire [QM_BLOCK_NUM_W-1:0] cur_tail = install_vb ? s5_load_q[63:32] : line_tail;
  wire [QM_LW_OFF_W-1:0] cur_off = install_first ? 7'd0 : (install_vb ? s5_load_q[70:64] : line_off);
  wire [QM_LW_OFF_W-1:0] cur_written = install_vb ? s5_load_q[70:64] : line_written;
  wire [QM_LW_COUNT_W-1:0] cur_count = install_first ? 32'd0 : (install_vb ? s5_load_q[102:71] : line_count);
  wire [QM_LW_OFF_W-1:0] end_off = cur_off + {3'd0, s5_len_q};
  wire fits_ram = (tail_rdata[TS_OFF+:7] <= s5_room_q);
  wire fits_fwd = (tail_fwd_data_q[TS_OFF+:7] <= s5_room_q);
  wire fits_line = tail_fwd_q ? fits_fwd : fits_ram;
  wire fits = install_vb ? s5_vb_fits_q : (fits_line && !install_first);
  wire need_block = s5_append_q && !fits;
  wire close_old = s5_append_q && !fits && !install_first;

  // Piece A carries line data, piece B closes a block that is not cached
  wire a_victim = s5_victim_q;
  wire a_close = close_old && !install_vb;
  wire b_close = close_old && install_vb;
  wire has_job = a_victim || a_close || b_close;

  // The grant comes late through the allocator's arbitration, and the s5
  // decision stalls the whole bank. A granted block is therefore registered
  // and used from the next cycle, so no grant reaches the stall.
  reg                      held_q;
  reg [QM_BLOCK_NUM_W-1:0] held_block_q;

  wire s5_ok = (!need_block || held_q) && (!has_job || job_room) &&
      (!a_victim || vb_room) && !rsp_valid;
  assign go = !s5_valid_q || s5_ok;

  // A request always closes or starts a block, so its job test is known
  // before the fit test, which is left as the last gate into the allocator.
  wire req_ok = s5_valid_q && ((!a_victim && install_first) || job_room) &&
      (!a_victim || vb_room) && !rsp_valid && !job_abort;
  assign alloc_req = need_block && req_ok && !held_q;

  // A clear comes only with the bank empty, so it is left out of the fire
  wire s5_fire = s5_valid_q && s5_ok && !job_abort;

  // Held block
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_q <= 1'b0;
    else if (job_abort || clear) held_q <= 1'b0;
    else if (alloc_grant) held_q <= 1'b1;
    else if (s5_fire && need_block) held_q <= 1'b0;
  end

  always @(posedge clk) begin
    if (!held_q) held_block_q <= alloc_block;
  end
  assign pos = fits ? cur_off : 7'd0;
  wire [QM_LW_OFF_W-1:0] new_off = fits ? end_off : {3'd0, s5_len_q};
  wire [QM_BLOCK_NUM_W-1:0] new_head = install_first ? held_block_q : cur_head;
  wire [QM_BLOCK_NUM_W-1:0] new_tail = need_block ? held_block_q : cur_tail;
  wire [QM_LW_OFF_W-1:0] new_written = need_block ? 7'd0 : cur_written;

  wire a_valid = a_victim || a_close;
  wire [QM_BLOCK_NUM_W-1:0] a_block = a_victim ? line_tail : cur_tail;
  wire [QM_LW_OFF_W-1:0] a_start = a_victim ? line_written : cur_written;
  wire [QM_LW_OFF_W-1:0] a_end = a_victim ? line_off : cur_off;
  wire [META_W-1:0] s5_meta = {
    held_block_q,
    cur_off,
    cur_tail,
    b_close,
    vb_slot,
    a_victim,
    held_block_q,
    a_close,
    a_end,
    a_start,
    a_block,
    a_valid
  };

  assign tail_write = s5_fire && s5_append_q;
  assign tail_wdata = {cur_count + 32'd1, new_written, new_off, new_tail, new_head};

  // ---------------------------------------------------------------------------
  // Re-miss read requests
  // ---------------------------------------------------------------------------
  wire read_push = s5_fire && install_dram;
  wire read_room;
  wire [$clog2(REMISS_N+1)-1:0] read_count;

  qm_fifo_clr #(
      .WIDTH(IDX_W + LINE_W),
      .DEPTH(REMISS_N)
  ) u_read_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (read_push),
      .in_ready (read_room),
      .in_data  ({s5_line_q, s5_tile_q}),
      .out_valid(rd_valid),
      .out_ready(rd_ready),
      .out_data ({rd_line, rd_tile}),
      .count    (read_count)
  );


  // ---------------------------------------------------------------------------
  // Victim buffer and line writes
  // ---------------------------------------------------------------------------
  assign vb_write       = s5_fire && a_victim;
  assign victim_state   = s5_victim_state_q;

  assign line_write     = s5_fire && s5_append_q;
  assign line_capture   = s5_fire && a_valid;
  assign line_job       = s5_fire && has_job;
  assign line           = cur_line;
  assign entry          = s5_entry_q;
  assign entry_len      = s5_len_q;
  assign meta           = s5_meta;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign s4_valid       = s4_valid_q;
  assign s4_victim      = s4_victim_q;
  assign s4_victim_tile = s4_victim_tile_q;
  assign s5_valid       = s5_valid_q;
  assign s5_victim      = s5_victim_q;
  assign s5_victim_tile = s5_victim_tile_q;

  assign idle           = !s4_valid_q && !s5_valid_q && !rd_valid;

  wire unused_ok = &{1'b0, read_room, read_count};

endmodule
