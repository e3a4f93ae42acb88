// =============================================================================
// qm_list_wb.v : list write-back engine on the bin-write port
// =============================================================================

module qm_list_wb #(
    parameter integer BANKS  = 4,
    parameter integer VB_W   = 3,
    parameter integer IDX_W  = 14,
    parameter integer RESP_N = 256
) (
    clk,
    rst_n,
    job_abort,
    cfg_rec_base,
    cfg_bmp_base,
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
    bmp_start,
    bmp_busy,
    dump_en,
    dump_beat,
    dump_data,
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
    idle,
    writes_done
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire job_abort;
  input wire [QM_ADDR_W-1:0] cfg_rec_base;
  input wire [QM_ADDR_W-1:0] cfg_bmp_base;
  // jobs from the banks
  input wire [BANKS-1:0] job_valid;
  output wire [BANKS-1:0] job_pop;
  input wire [BANKS-1:0] job_a_valid;
  input wire [BANKS*QM_BLOCK_NUM_W-1:0] job_a_block;
  input wire [BANKS*QM_LW_OFF_W-1:0] job_a_start;
  input wire [BANKS*QM_LW_OFF_W-1:0] job_a_end;
  input wire [BANKS-1:0] job_a_close;
  input wire [BANKS*QM_BLOCK_NUM_W-1:0] job_a_next;
  input wire [BANKS*QM_BLOCK_W-1:0] job_a_data;
  input wire [BANKS-1:0] job_r_valid;
  input wire [BANKS*VB_W-1:0] job_r_slot;
  input wire [BANKS-1:0] job_b_valid;
  input wire [BANKS*QM_BLOCK_NUM_W-1:0] job_b_block;
  input wire [BANKS*QM_LW_OFF_W-1:0] job_b_offset;
  input wire [BANKS*QM_BLOCK_NUM_W-1:0] job_b_next;
  // victim buffer
  input wire [BANKS*IDX_W-1:0] vb_rd_tile;
  input wire [BANKS*QM_LW_REC_W-1:0] vb_rd_record;
  input wire [BANKS-1:0] vb_rd_blocked;
  output wire [BANKS-1:0] vb_issue;
  output wire [BANKS-1:0] vb_free;
  output wire [BANKS*VB_W-1:0] vb_free_slot;
  // Bitmap dump port
  input wire bmp_start;
  output wire bmp_busy;
  output wire dump_en;
  output wire [QM_LW_DUMP_W-1:0] dump_beat;
  input wire [QM_DATA_W-1:0] dump_data;
  // bin-write port
  output wire mw_aw_valid;
  input wire mw_aw_ready;
  output wire [QM_ADDR_W-1:0] mw_aw_addr;
  output wire [QM_LEN_W-1:0] mw_aw_len;
  output wire mw_w_valid;
  input wire mw_w_ready;
  output wire [QM_DATA_W-1:0] mw_w_data;
  output wire [QM_STRB_W-1:0] mw_w_strb;
  output wire mw_w_last;
  input wire mw_b_valid;
  input wire [QM_RESP_W-1:0] mw_b_resp;
  output wire idle;
  output wire writes_done;

  localparam [2:0] ENG_IDLE = 3'd0;
  localparam [2:0] ENG_JOB = 3'd1;
  localparam [2:0] ENG_BMP = 3'd2;
  localparam integer BANK_W = $clog2(BANKS);
  localparam integer RESP_W = 1 + BANK_W + VB_W;
  localparam integer RESP_C_W = $clog2(RESP_N + 1);
  localparam [6:0] NEXT_BYTE = 7'd124;
  localparam integer RESP_ROOM = RESP_N - 2;

  reg  [         2:0] state_q;
  reg  [  BANK_W-1:0] bank_q;
  reg  [  BANK_W-1:0] rr_q;
  reg                 todo_a_q;
  reg                 todo_r_q;
  reg                 todo_b_q;
  reg                 started_q;
  reg  [         1:0] beat_q;
  reg  [         7:0] bmp_beat_q;
  reg                 bmp_rd_q;
  reg  [         7:0] bmp_rd_beat_q;
  reg                 bmp_issue_done_q;

  // ---------------------------------------------------------------------------
  // Output queues
  // ---------------------------------------------------------------------------
  wire                aw_push;
  wire                aw_room;
  wire [        41:0] aw_entry;
  wire                w_push;
  wire                w_room;
  wire [       288:0] w_entry;
  wire [         2:0] w_count;
  wire [         2:0] aw_count;
  wire                resp_push;
  wire                resp_room;
  wire [  RESP_W-1:0] resp_entry;
  wire                resp_valid;
  wire [  RESP_W-1:0] resp_entry_out;
  wire [RESP_C_W-1:0] resp_count;

  qm_fifo_clr #(
      .WIDTH(42),
      .DEPTH(4)
  ) u_aw_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (aw_push),
      .in_ready (aw_room),
      .in_data  (aw_entry),
      .out_valid(mw_aw_valid),
      .out_ready(mw_aw_ready),
      .out_data ({mw_aw_len, mw_aw_addr}),
      .count    (aw_count)
  );

  qm_fifo_clr #(
      .WIDTH(289),
      .DEPTH(4)
  ) u_w_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (w_push),
      .in_ready (w_room),
      .in_data  (w_entry),
      .out_valid(mw_w_valid),
      .out_ready(mw_w_ready),
      .out_data ({mw_w_last, mw_w_strb, mw_w_data}),
      .count    (w_count)
  );

  qm_fifo_clr #(
      .WIDTH(RESP_W),
      .DEPTH(RESP_N)
  ) u_resp_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (resp_push),
      .in_ready (resp_room),
      .in_data  (resp_entry),
      .out_valid(resp_valid),
      .out_ready(mw_b_valid),
      .out_data (resp_entry_out),
      .count    (resp_count)
  );

  // ---------------------------------------------------------------------------
  // Job fields of the selected bank
  // ---------------------------------------------------------------------------
  wire    [QM_BLOCK_NUM_W-1:0] a_block = job_a_block[bank_q*32+:32];
  wire    [   QM_LW_OFF_W-1:0] a_start = job_a_start[bank_q*7+:7];
  wire    [   QM_LW_OFF_W-1:0] a_end = job_a_end[bank_q*7+:7];
  wire                         a_close = job_a_close[bank_q];
  wire    [QM_BLOCK_NUM_W-1:0] a_next = job_a_next[bank_q*32+:32];
  wire    [            1023:0] a_data = job_a_data[bank_q*1024+:1024];
  wire    [QM_BLOCK_NUM_W-1:0] b_block = job_b_block[bank_q*32+:32];
  wire    [   QM_LW_OFF_W-1:0] b_offset = job_b_offset[bank_q*7+:7];
  wire    [QM_BLOCK_NUM_W-1:0] b_next = job_b_next[bank_q*32+:32];
  wire    [          VB_W-1:0] r_slot = job_r_slot[bank_q*VB_W+:VB_W];
  wire    [         IDX_W-1:0] r_tile = vb_rd_tile[bank_q*IDX_W+:IDX_W];
  wire    [   QM_LW_REC_W-1:0] r_record = vb_rd_record[bank_q*256+:256];

  // Pieces go out as A, record, B
  wire                         piece_a = todo_a_q;
  wire                         piece_b = !todo_a_q && !todo_r_q && todo_b_q;
  wire                         do_rec = !todo_a_q && todo_r_q;
  wire    [QM_BLOCK_NUM_W-1:0] piece_block = piece_a ? a_block : b_block;
  wire    [   QM_LW_OFF_W-1:0] piece_start = piece_a ? a_start : b_offset;
  wire    [   QM_LW_OFF_W-1:0] piece_end = piece_a ? a_end : b_offset;
  wire                         piece_close = piece_a ? a_close : 1'b1;
  wire    [QM_BLOCK_NUM_W-1:0] piece_next = piece_a ? a_next : b_next;
  wire    [               7:0] piece_limit = piece_close ? 8'd128 : {1'b0, piece_end};
  wire    [               7:0] piece_last_byte = piece_limit - 8'd1;
  wire    [               1:0] first_beat = piece_start[6:5];
  wire    [               1:0] last_beat = piece_last_byte[6:5];
  wire    [               1:0] cur_beat = started_q ? beat_q : first_beat;
  wire                         piece_last = (cur_beat == last_beat);

  // ---------------------------------------------------------------------------
  // Beat assembly
  // ---------------------------------------------------------------------------
  reg     [     QM_DATA_W-1:0] piece_data;
  reg     [     QM_STRB_W-1:0] piece_strb;
  reg     [               7:0] byte_index;
  integer                      j;

  always @(*) begin
    piece_data = 256'd0;
    piece_strb = 32'd0;
    for (j = 0; j < 32; j = j + 1) begin
      byte_index = {1'b0, cur_beat, j[4:0]};
      piece_strb[j] = (byte_index >= {1'b0, piece_start}) && (byte_index < piece_limit);
      if (byte_index < {1'b0, piece_end}) begin
        piece_data[j*8+:8] = a_data[byte_index[6:0]*8+:8];
      end else if (piece_close && (byte_index >= {1'b0, NEXT_BYTE})) begin
        piece_data[j*8+:8] = piece_next[(byte_index[1:0])*8+:8];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job issue
  // ---------------------------------------------------------------------------
  wire room_first = aw_room && resp_room && w_room;
  wire piece_go = (state_q == ENG_JOB) && (piece_a || piece_b) &&
      (started_q || !job_abort) && (started_q ? w_room : room_first);
  wire rec_ready = (state_q == ENG_JOB) && do_rec && room_first && !job_abort;
  wire rec_go = |vb_issue;
  wire job_end = (state_q == ENG_JOB) && !todo_a_q && !todo_r_q && !todo_b_q;

  wire [15:0] r_tile_index = {r_tile[IDX_W-1:7], bank_q[1], r_tile[6:0], bank_q[0]};
  wire [QM_ADDR_W-1:0] rec_addr = cfg_rec_base + {19'd0, r_tile_index, 5'd0};
  wire [QM_ADDR_W-1:0] piece_addr = {1'b0, piece_block, first_beat, 5'd0};
  wire [1:0] piece_len = last_beat - first_beat;

  // ---------------------------------------------------------------------------
  // Bitmap issue
  // ---------------------------------------------------------------------------
  // An abort stops the bitmap at a burst boundary
  wire bmp_stop = job_abort && (bmp_beat_q[1:0] == 2'd0);
  wire          bmp_rd = (state_q == ENG_BMP) && !bmp_issue_done_q && !bmp_stop &&
      (w_count <= 3'd1) && (aw_count <= 3'd2) && (resp_count <= RESP_ROOM[RESP_C_W-1:0]);
  wire bmp_push = bmp_rd_q;
  wire bmp_first = (bmp_rd_beat_q[1:0] == 2'd0);
  wire [QM_ADDR_W-1:0] bmp_addr = cfg_bmp_base + {27'd0, bmp_rd_beat_q[7:2], 7'd0};

  // ---------------------------------------------------------------------------
  // Queue inputs
  // ---------------------------------------------------------------------------
  assign aw_push = (piece_go && !started_q) || rec_go || (bmp_push && bmp_first);
  assign aw_entry = bmp_push ? {2'd3, bmp_addr} : (rec_go ? {2'd0, rec_addr} :
      {piece_len, piece_addr});
  assign w_push = piece_go || rec_go || bmp_push;
  assign w_entry = bmp_push ? {(bmp_rd_beat_q[1:0] == 2'd3), 32'hFFFF_FFFF, dump_data} :
      (rec_go ? {1'b1, 32'hFFFF_FFFF, r_record} : {piece_last, piece_strb, piece_data});
  assign resp_push = (piece_go && !started_q) || rec_go || (bmp_push && bmp_first);
  assign resp_entry = {rec_go, bank_q, rec_go ? r_slot : {VB_W{1'b0}}};

  // ---------------------------------------------------------------------------
  // Job selection
  // ---------------------------------------------------------------------------
  // The next job is taken in the cycle the last beat of the current one is
  // queued, but never from the same bank, whose head only moves on the pop.
  wire last_a = piece_go && piece_a && piece_last && !todo_r_q && !todo_b_q;
  wire last_b = piece_go && piece_b && piece_last;
  wire last_r = rec_go && !todo_b_q;
  wire piece_done = last_a || last_b || job_end;
  wire job_done = piece_done || last_r;
  wire [BANKS-1:0] pick_mask = (state_q == ENG_JOB) ? ~({{(BANKS - 1) {1'b0}}, 1'b1} << bank_q) :
      {BANKS{1'b1}};
  wire [BANKS-1:0] pick_valid = job_valid & pick_mask;

  reg [BANK_W-1:0] pick;
  reg pick_any;
  integer k;

  always @(*) begin
    pick     = rr_q;
    pick_any = 1'b0;
    for (k = BANKS - 1; k >= 0; k = k - 1) begin
      if (pick_valid[rr_q+k[BANK_W-1:0]]) begin
        pick     = rr_q + k[BANK_W-1:0];
        pick_any = 1'b1;
      end
    end
  end

  wire [QM_LW_OFF_W-1:0] pick_a_start = job_a_start[pick*7+:7];
  wire [QM_LW_OFF_W-1:0] pick_a_end = job_a_end[pick*7+:7];
  wire                   take = pick_any && !bmp_start && (state_q == ENG_IDLE || job_done);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= ENG_IDLE;
      bank_q           <= {BANK_W{1'b0}};
      rr_q             <= {BANK_W{1'b0}};
      todo_a_q         <= 1'b0;
      todo_r_q         <= 1'b0;
      todo_b_q         <= 1'b0;
      started_q        <= 1'b0;
      beat_q           <= 2'd0;
      bmp_beat_q       <= 8'd0;
      bmp_rd_q         <= 1'b0;
      bmp_rd_beat_q    <= 8'd0;
      bmp_issue_done_q <= 1'b0;
    end else begin
      bmp_rd_q      <= bmp_rd;
      bmp_rd_beat_q <= bmp_beat_q;

      // Beats of the current job
      if (state_q == ENG_JOB) begin
        if (piece_go) begin
          if (piece_last) begin
            started_q <= 1'b0;
            if (piece_a) todo_a_q <= 1'b0;
            else todo_b_q <= 1'b0;
          end else begin
            started_q <= 1'b1;
            beat_q    <= cur_beat + 2'd1;
          end
        end else if (job_abort && !started_q) begin
          todo_a_q <= 1'b0;
          todo_r_q <= 1'b0;
          todo_b_q <= 1'b0;
        end
        if (rec_go) todo_r_q <= 1'b0;
        if (job_done && !take) state_q <= ENG_IDLE;
      end

      // Next job
      if (take) begin
        state_q <= ENG_JOB;
        bank_q <= pick;
        rr_q <= pick + 1'b1;
        started_q <= 1'b0;
        todo_a_q   <= !job_abort && job_a_valid[pick] &&
            ((pick_a_start < pick_a_end) || job_a_close[pick]);
        todo_r_q <= !job_abort && job_r_valid[pick];
        todo_b_q <= !job_abort && job_b_valid[pick];
      end

      // Bitmap dump start
      if (state_q == ENG_IDLE && bmp_start) begin
        state_q          <= ENG_BMP;
        bmp_beat_q       <= 8'd0;
        bmp_issue_done_q <= 1'b0;
      end
      if (state_q == ENG_BMP) begin
        if (bmp_rd) begin
          bmp_beat_q <= bmp_beat_q + 8'd1;
          if (bmp_beat_q == 8'd255) bmp_issue_done_q <= 1'b1;
        end
        if ((bmp_issue_done_q || bmp_stop) && !bmp_rd_q) state_q <= ENG_IDLE;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Victim buffer handshakes
  // ---------------------------------------------------------------------------
  // The record issue and the pop are formed per bank from that bank's own
  // blocked flag, never through a select on bank_q. The flag arrives late
  // from the victim buffer block and stays one gate from both outputs.
  genvar g;
  generate
    for (g = 0; g < BANKS; g = g + 1) begin : gen_vb
      assign vb_issue[g] = rec_ready && (bank_q == g) && !vb_rd_blocked[g];
      assign vb_free[g] = mw_b_valid && resp_entry_out[RESP_W-1] &&
          (resp_entry_out[VB_W+:BANK_W] == g);
      assign vb_free_slot[g*VB_W+:VB_W] = resp_entry_out[VB_W-1:0];
      assign job_pop[g] = (piece_done && (bank_q == g)) || (vb_issue[g] && !todo_b_q);
    end
  endgenerate

  assign bmp_busy    = (state_q == ENG_BMP) || bmp_start;
  assign dump_en     = bmp_rd;
  assign dump_beat   = bmp_beat_q;
  assign idle        = (state_q == ENG_IDLE) && !mw_aw_valid && !mw_w_valid;
  assign writes_done = (resp_count == {RESP_C_W{1'b0}});

  wire unused_ok = &{1'b0, mw_b_resp, resp_valid, piece_last_byte[7], piece_last_byte[4:0]};

endmodule
