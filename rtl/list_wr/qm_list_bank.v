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
    input  wire              clk,
    input  wire              rst_n,
    input  wire              clear,
    input  wire              job_abort,
    // s2 input
    input  wire              in_valid,
    output wire              in_ready,
    input  wire              in_flush,
    input  wire [LINE_W-1:0] in_line,
    input  wire [ IDX_W-1:0] in_tile,
    input  wire [      31:0] in_seq,
    input  wire [      31:0] in_ref,
    input  wire              look_bit,
    output wire              set_en,
    output wire [ IDX_W-1:0] set_index,
    // block allocation at s5
    output wire              alloc_req,
    input  wire              alloc_grant,
    input  wire [      31:0] alloc_block,
    // record re-miss reads
    output wire              rd_valid,
    input  wire              rd_ready,
    output wire [ IDX_W-1:0] rd_tile,
    output wire [LINE_W-1:0] rd_line,
    input  wire              rsp_valid,
    input  wire [LINE_W-1:0] rsp_line,
    input  wire [     255:0] rsp_data,
    // write jobs
    output wire              job_valid,
    input  wire              job_pop,
    output wire              job_a_valid,
    output wire [      31:0] job_a_block,
    output wire [       6:0] job_a_start,
    output wire [       6:0] job_a_end,
    output wire              job_a_close,
    output wire [      31:0] job_a_next,
    output wire [    1023:0] job_a_data,
    output wire              job_r_valid,
    output wire [  VB_W-1:0] job_r_slot,
    output wire              job_b_valid,
    output wire [      31:0] job_b_block,
    output wire [       6:0] job_b_offset,
    output wire [      31:0] job_b_next,
    // victim buffer access from the write engine
    input  wire [  VB_W-1:0] vb_rd_slot,
    output wire [ IDX_W-1:0] vb_rd_tile,
    output wire [     255:0] vb_rd_record,
    output wire              vb_rd_blocked,
    input  wire              vb_issue,
    input  wire              vb_free,
    input  wire [  VB_W-1:0] vb_free_slot,
    output wire              empty,
    output wire              jobs_empty
);

  // Shared definitions, most of which this module does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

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
  localparam [6:0] ENTRY_LIMIT = 7'd124;
  localparam integer PEND_W = $clog2(PEND_N);
  localparam integer PEND_C_W = $clog2(PEND_N + 1);
  localparam integer REMISS_C_W = $clog2(REMISS_N + 1);
  localparam [1:0] SRC_FIRST = 2'd0;
  localparam [1:0] SRC_VB = 2'd1;
  localparam [1:0] SRC_DRAM = 2'd2;

  // Record fields
  localparam integer REC_HEAD_LSB = 0;
  localparam integer REC_TAIL_LSB = 32;
  localparam integer REC_OFF_LSB = 64;
  localparam integer REC_SEQ_LSB = 96;
  localparam integer REC_REF_LSB = 128;
  localparam integer REC_CNT_LSB = 160;

  // Tail state fields
  localparam integer TS_HEAD = 0;
  localparam integer TS_TAIL = 32;
  localparam integer TS_OFF = 64;
  localparam integer TS_WRITTEN = 71;
  localparam integer TS_COUNT = 78;
  localparam integer TS_W = 110;

  integer                  i;
  integer                  r;

  // ===========================================================================
  // Line state
  // ===========================================================================
  reg     [     LINES-1:0] tag_valid_q;
  reg     [     IDX_W-1:0] tag_q             [ 0:LINES-1];
  reg     [     LINES-1:0] nru_q;
  reg     [     LINES-1:0] pend_q;
  reg     [  PEND_C_W-1:0] queued_q          [ 0:LINES-1];

  // Pending appends of lines waiting for a record
  reg     [    LINE_W-1:0] pend_line_q       [0:PEND_N-1];
  reg     [          31:0] pend_seq_q        [0:PEND_N-1];
  reg     [          31:0] pend_ref_q        [0:PEND_N-1];
  reg     [    PEND_W-1:0] pend_head_q;
  reg     [    PEND_W-1:0] pend_tail_q;
  reg     [  PEND_C_W-1:0] pend_count_q;
  reg     [REMISS_C_W-1:0] remiss_count_q;

  // ===========================================================================
  // Pipeline registers
  // ===========================================================================
  reg                      spare_valid_q;
  reg                      spare_fresh_q;
  reg                      spare_touched_q;
  reg                      spare_flush_q;
  reg     [    LINE_W-1:0] spare_line_q;
  reg     [     IDX_W-1:0] spare_tile_q;
  reg     [          31:0] spare_seq_q;
  reg     [          31:0] spare_ref_q;

  reg                      s2_valid_q;
  reg                      s2_flush_q;
  reg     [    LINE_W-1:0] s2_line_q;
  reg     [     IDX_W-1:0] s2_tile_q;
  reg     [          31:0] s2_seq_q;
  reg     [          31:0] s2_ref_q;
  reg                      s2_fresh_q;
  reg                      s2_touched_q;

  // s3 to s5 carry one op each
  reg                      s3_valid_q;
  reg                      s3_append_q;
  reg                      s3_install_q;
  reg     [           1:0] s3_src_q;
  reg                      s3_victim_q;
  reg     [    LINE_W-1:0] s3_line_q;
  reg     [     IDX_W-1:0] s3_tile_q;
  reg     [          31:0] s3_seq_q;
  reg     [          31:0] s3_ref_q;
  reg                      s3_prev_ram_q;
  reg     [          31:0] s3_prev_seq_q;
  reg     [          31:0] s3_prev_ref_q;
  reg     [     IDX_W-1:0] s3_victim_tile_q;
  reg     [         102:0] s3_load_q;

  reg                      s4_valid_q;
  reg                      s4_append_q;
  reg                      s4_install_q;
  reg     [           1:0] s4_src_q;
  reg                      s4_victim_q;
  reg     [    LINE_W-1:0] s4_line_q;
  reg     [     IDX_W-1:0] s4_tile_q;
  reg     [          31:0] s4_seq_delta_q;
  reg     [          31:0] s4_ref_delta_q;
  reg     [     IDX_W-1:0] s4_victim_tile_q;
  reg     [          63:0] s4_victim_state_q;
  reg     [         102:0] s4_load_q;

  reg                      s5_valid_q;
  reg                      s5_append_q;
  reg                      s5_install_q;
  reg     [           1:0] s5_src_q;
  reg                      s5_victim_q;
  reg     [    LINE_W-1:0] s5_line_q;
  reg     [     IDX_W-1:0] s5_tile_q;
  reg     [          79:0] s5_entry_q;
  reg     [           3:0] s5_len_q;
  reg     [           6:0] s5_room_q;
  reg                      s5_vb_fits_q;
  reg     [     IDX_W-1:0] s5_victim_tile_q;
  reg     [          63:0] s5_victim_state_q;
  reg     [         102:0] s5_load_q;


  // ===========================================================================
  // s2: lookup and install
  // ===========================================================================
  reg     [     LINES-1:0] hit_vec;
  reg     [    LINE_W-1:0] hit_line;
  reg     [     LINES-1:0] lock_vec;
  reg     [    LINE_W-1:0] free_line;
  reg                      free_any;
  reg     [    LINE_W-1:0] old_line;
  reg                      old_any;
  reg     [    LINE_W-1:0] lock_line;
  reg                      lock_any;

  always @(*) begin
    hit_vec   = {LINES{1'b0}};
    hit_line  = {LINE_W{1'b0}};
    lock_vec  = {LINES{1'b0}};
    free_line = {LINE_W{1'b0}};
    free_any  = 1'b0;
    old_line  = {LINE_W{1'b0}};
    old_any   = 1'b0;
    lock_line = {LINE_W{1'b0}};
    lock_any  = 1'b0;
    for (i = LINES - 1; i >= 0; i = i - 1) begin
      lock_vec[i] = pend_q[i] || (queued_q[i] != {PEND_C_W{1'b0}});
      hit_vec[i]  = tag_valid_q[i] && (tag_q[i] == s2_tile_q);
      if (hit_vec[i]) hit_line = i[LINE_W-1:0];
      if (!tag_valid_q[i]) begin
        free_line = i[LINE_W-1:0];
        free_any  = 1'b1;
      end
      if (!lock_vec[i] && !nru_q[i]) begin
        old_line = i[LINE_W-1:0];
        old_any  = 1'b1;
      end
      if (!lock_vec[i]) begin
        lock_line = i[LINE_W-1:0];
        lock_any  = 1'b1;
      end
    end
  end

  wire s2_touched = s2_touched_q || (s2_fresh_q && look_bit);
  wire s2_hit = |hit_vec;
  wire s2_vb_hit;
  wire [31:0] vb_seq;
  wire [31:0] vb_ref;
  wire [102:0] vb_load;
  wire s2_locked = |(hit_vec & lock_vec);
  wire [LINE_W-1:0] victim_line = free_any ? free_line : (old_any ? old_line : lock_line);
  wire victim_any = free_any || lock_any;

  // A tile evicted in s3 to s5 has no victim buffer entry yet
  wire              s2_inflight = (s3_valid_q && s3_victim_q && (s3_victim_tile_q == s2_tile_q)) ||
      (s4_valid_q && s4_victim_q && (s4_victim_tile_q == s2_tile_q)) ||
      (s5_valid_q && s5_victim_q && (s5_victim_tile_q == s2_tile_q));

  wire pend_room = (pend_count_q != PEND_N[PEND_C_W-1:0]);
  wire remiss_room = (remiss_count_q != REMISS_N[REMISS_C_W-1:0]);
  wire go;

  // Replay has priority over the op waiting in s2
  wire [LINE_W-1:0] replay_line = pend_line_q[pend_head_q];
  wire replay_ready = (pend_count_q != {PEND_C_W{1'b0}}) && !pend_q[replay_line] && !job_abort;

  // A record response owns both line state RAM write ports for one cycle
  wire s2_go = go && !rsp_valid;

  // Decode the s2 op
  wire op_live = s2_valid_q && !job_abort && !replay_ready && s2_go;
  wire op_flush = op_live && s2_flush_q;
  wire op_append = op_live && !s2_flush_q;
  wire op_hit = op_append && s2_hit && !s2_locked;
  wire op_queue = op_append && s2_hit && s2_locked && pend_room;
  wire op_miss_ok = op_append && !s2_hit && !s2_inflight && victim_any;
  wire op_first = op_miss_ok && !s2_touched;
  wire op_vb = op_miss_ok && s2_touched && s2_vb_hit;
  wire op_dram = op_miss_ok && s2_touched && !s2_vb_hit && pend_room && remiss_room;
  wire op_install = op_first || op_vb || op_dram;
  wire op_replay = replay_ready && s2_go;
  wire s2_done = op_flush || op_hit || op_queue || op_install || (s2_valid_q && job_abort);
  wire pend_push = op_queue || op_dram;
  wire pend_pop = op_replay;

  wire [LINE_W-1:0] op_line = op_replay ? replay_line :
      (op_hit ? hit_line : (op_flush ? s2_line_q : victim_line));
  wire op_victim = (op_flush && tag_valid_q[s2_line_q]) || (op_install && tag_valid_q[victim_line]);

  assign set_en    = op_first;
  assign set_index = s2_tile_q;

  // ---------------------------------------------------------------------------
  // Input slack entry
  // ---------------------------------------------------------------------------
  // The bank accepts an op whenever its spare entry is empty, so in_ready is a
  // flop and the four banks do not chain their s2 decisions into the input
  // slice. An op that finds s2 busy waits in the spare entry.
  wire s2_free = !s2_valid_q || s2_done;
  wire in_take = in_valid && !spare_valid_q;
  wire s2_from_in = in_take && s2_free;
  wire s2_from_spare = spare_valid_q && s2_free;
  wire spare_load = in_take && !s2_free;

  // A bitmap read returns the word as it was before a write in the same
  // cycle. Ops that wait behind s2 therefore also watch the bits set by s2.
  wire in_snoop = set_en && (in_tile == s2_tile_q);
  wire spare_snoop = set_en && (spare_tile_q == s2_tile_q);
  wire spare_touched = spare_touched_q || (spare_fresh_q && look_bit) || spare_snoop;

  assign in_ready = !spare_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_valid_q <= 1'b0;
      spare_fresh_q <= 1'b0;
      s2_valid_q    <= 1'b0;
      s2_fresh_q    <= 1'b0;
    end else begin
      if (spare_load) spare_valid_q <= 1'b1;
      else if (s2_from_spare) spare_valid_q <= 1'b0;
      spare_fresh_q <= spare_load;

      if (s2_from_in || s2_from_spare) s2_valid_q <= 1'b1;
      else if (s2_done) s2_valid_q <= 1'b0;
      s2_fresh_q <= s2_from_in;
    end
  end

  always @(posedge clk) begin
    if (spare_load) begin
      spare_flush_q   <= in_flush;
      spare_line_q    <= in_line;
      spare_tile_q    <= in_tile;
      spare_seq_q     <= in_seq;
      spare_ref_q     <= in_ref;
      spare_touched_q <= in_snoop;
    end else begin
      spare_touched_q <= spare_touched;
    end
  end

  always @(posedge clk) begin
    if (s2_from_spare) begin
      s2_flush_q   <= spare_flush_q;
      s2_line_q    <= spare_line_q;
      s2_tile_q    <= spare_tile_q;
      s2_seq_q     <= spare_seq_q;
      s2_ref_q     <= spare_ref_q;
      s2_touched_q <= spare_touched;
    end else if (s2_from_in) begin
      s2_flush_q   <= in_flush;
      s2_line_q    <= in_line;
      s2_tile_q    <= in_tile;
      s2_seq_q     <= in_seq;
      s2_ref_q     <= in_ref;
      s2_touched_q <= in_snoop;
    end else begin
      s2_touched_q <= s2_touched;
    end
  end

  // ---------------------------------------------------------------------------
  // Tag and record state updates
  // ---------------------------------------------------------------------------
  wire [31:0] op_seq = op_replay ? pend_seq_q[pend_head_q] : s2_seq_q;
  wire [31:0] op_ref = op_replay ? pend_ref_q[pend_head_q] : s2_ref_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= {LINES{1'b0}};
      nru_q       <= {LINES{1'b0}};
      pend_q      <= {LINES{1'b0}};
      for (r = 0; r < LINES; r = r + 1) queued_q[r] <= {PEND_C_W{1'b0}};
    end else if (clear || job_abort) begin
      tag_valid_q <= {LINES{1'b0}};
      nru_q       <= {LINES{1'b0}};
      pend_q      <= {LINES{1'b0}};
      for (r = 0; r < LINES; r = r + 1) queued_q[r] <= {PEND_C_W{1'b0}};
    end else begin
      if (op_flush) tag_valid_q[op_line] <= 1'b0;
      if (op_install) tag_valid_q[op_line] <= 1'b1;
      if (&nru_q) nru_q <= {LINES{1'b0}};
      if (op_hit || op_install) nru_q[op_line] <= 1'b1;
      if (op_dram) pend_q[op_line] <= 1'b1;
      if (rsp_valid) pend_q[rsp_line] <= 1'b0;
      if (op_queue) queued_q[hit_line] <= queued_q[hit_line] + 1'b1;
      if (op_dram) queued_q[op_line] <= {{(PEND_C_W - 1) {1'b0}}, 1'b1};
      if (op_replay) queued_q[replay_line] <= queued_q[replay_line] - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (op_install) tag_q[op_line] <= s2_tile_q;
  end

  // ---------------------------------------------------------------------------
  // Last entry RAM
  // ---------------------------------------------------------------------------
  // Read in s2 for the op moving to s3, so an op reads the value before its
  // own write and the next op on the line reads it after.
  wire              last_write = op_hit || op_replay || op_first || op_vb;
  wire [      63:0] last_rdata;

  qm_ram_1r1w #(
      .DEPTH (LINES),
      .WIDTH (64),
      .MASK_W(1)
  ) u_last (
      .clk    (clk),
      .wr_en  (last_write || rsp_valid),
      .wr_addr(rsp_valid ? rsp_line : op_line),
      .wr_data(rsp_valid ? {rsp_data[REC_REF_LSB+:32], rsp_data[REC_SEQ_LSB+:32]} :
          {op_ref, op_seq}),
      .wr_mask(1'b1),
      .rd_en  (go),
      .rd_addr(op_line),
      .rd_data(last_rdata)
  );

  // ---------------------------------------------------------------------------
  // Pending queue
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_head_q <= {PEND_W{1'b0}};
      pend_tail_q <= {PEND_W{1'b0}};
      pend_count_q <= {PEND_C_W{1'b0}};
      remiss_count_q <= {REMISS_C_W{1'b0}};
    end else if (clear || job_abort) begin
      pend_head_q <= {PEND_W{1'b0}};
      pend_tail_q <= {PEND_W{1'b0}};
      pend_count_q <= {PEND_C_W{1'b0}};
      remiss_count_q <= {REMISS_C_W{1'b0}};
    end else begin
      if (pend_push) pend_tail_q <= pend_tail_q + 1'b1;
      if (pend_pop) pend_head_q <= pend_head_q + 1'b1;
      pend_count_q <= pend_count_q + {{(PEND_C_W - 1) {1'b0}}, pend_push} -
          {{(PEND_C_W - 1) {1'b0}}, pend_pop};
      remiss_count_q <= remiss_count_q + {{(REMISS_C_W - 1) {1'b0}}, op_dram} -
          {{(REMISS_C_W - 1) {1'b0}}, rsp_valid};
    end
  end

  always @(posedge clk) begin
    if (pend_push) begin
      pend_line_q[pend_tail_q] <= op_dram ? op_line : hit_line;
      pend_seq_q[pend_tail_q]  <= s2_seq_q;
      pend_ref_q[pend_tail_q]  <= s2_ref_q;
    end
  end

  // ---------------------------------------------------------------------------
  // s2 to s3
  // ---------------------------------------------------------------------------
  wire s3_load = op_hit || op_replay || op_install || (op_flush && op_victim);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else if (job_abort || clear) begin
      s3_valid_q <= 1'b0;
    end else if (go) begin
      s3_valid_q <= s3_load;
    end
  end

  always @(posedge clk) begin
    if (go) begin
      s3_append_q <= op_hit || op_replay || op_first || op_vb;
      s3_install_q <= op_install;
      s3_src_q <= op_first ? SRC_FIRST : (op_vb ? SRC_VB : SRC_DRAM);
      s3_victim_q <= op_victim;
      s3_line_q <= op_line;
      s3_tile_q <= s2_tile_q;
      s3_seq_q <= op_seq;
      s3_ref_q <= op_ref;
      s3_prev_ram_q <= !op_first && !op_vb;
      s3_prev_seq_q <= op_first ? 32'hFFFF_FFFF : vb_seq;
      s3_prev_ref_q <= op_first ? 32'd0 : vb_ref;
      s3_victim_tile_q <= tag_q[op_line];
      s3_load_q <= vb_load;
    end
  end

  // ===========================================================================
  // s3: deltas
  // ===========================================================================
  wire [31:0] s3_prev_seq = s3_prev_ram_q ? last_rdata[31:0] : s3_prev_seq_q;
  wire [31:0] s3_prev_ref = s3_prev_ram_q ? last_rdata[63:32] : s3_prev_ref_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
    end else if (job_abort || clear) begin
      s4_valid_q <= 1'b0;
    end else if (go) begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always @(posedge clk) begin
    if (go) begin
      s4_append_q       <= s3_append_q;
      s4_install_q      <= s3_install_q;
      s4_src_q          <= s3_src_q;
      s4_victim_q       <= s3_victim_q;
      s4_line_q         <= s3_line_q;
      s4_tile_q         <= s3_tile_q;
      s4_seq_delta_q    <= s3_seq_q - s3_prev_seq;
      s4_ref_delta_q    <= s3_ref_q - s3_prev_ref;
      s4_victim_tile_q  <= s3_victim_tile_q;
      s4_victim_state_q <= last_rdata;
      s4_load_q         <= s3_load_q;
    end
  end

  // ===========================================================================
  // s4: entry encoding
  // ===========================================================================
  wire [79:0] s4_entry;
  wire [ 3:0] s4_len;

  qm_list_enc u_enc (
      .seq_delta(s4_seq_delta_q),
      .ref_delta(s4_ref_delta_q),
      .entry    (s4_entry),
      .entry_len(s4_len)
  );

  // The fit test in s5 compares the offset from the tail state RAM with a
  // limit computed here, to keep the adder off the path into the allocator.
  wire [6:0] s4_room = ENTRY_LIMIT - {3'd0, s4_len};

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

  // ===========================================================================
  // s5: placement, allocation and write-back jobs
  // ===========================================================================
  wire [LINE_W-1:0] cur_line = s5_line_q;
  wire install_first = s5_install_q && (s5_src_q == SRC_FIRST);
  wire install_vb = s5_install_q && (s5_src_q == SRC_VB);
  wire install_dram = s5_install_q && (s5_src_q == SRC_DRAM);

  // ---------------------------------------------------------------------------
  // Tail state RAM
  // ---------------------------------------------------------------------------
  // Read for the op moving from s4 to s5. The op leaving s5 in the same cycle
  // writes after that read, so its state is forwarded when the lines match.
  wire            tail_write;
  wire [TS_W-1:0] tail_wdata;
  wire [TS_W-1:0] tail_rdata;
  reg             tail_fwd_q;
  reg  [TS_W-1:0] tail_fwd_data_q;

  wire [TS_W-1:0] rsp_state = {
    rsp_data[REC_CNT_LSB+:32],
    rsp_data[REC_OFF_LSB+:7],
    rsp_data[REC_OFF_LSB+:7],
    rsp_data[REC_TAIL_LSB+:32],
    rsp_data[REC_HEAD_LSB+:32]
  };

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
  wire [    31:0] line_head = line_state[TS_HEAD+:32];
  wire [    31:0] line_tail = line_state[TS_TAIL+:32];
  wire [     6:0] line_off = line_state[TS_OFF+:7];
  wire [     6:0] line_written = line_state[TS_WRITTEN+:7];
  wire [    31:0] line_count = line_state[TS_COUNT+:32];

  // ---------------------------------------------------------------------------
  // Placement
  // ---------------------------------------------------------------------------
  wire [31:0] cur_head = install_vb ? s5_load_q[31:0] : line_head;
  wire [31:0] cur_tail = install_vb ? s5_load_q[63:32] : line_tail;
  wire [6:0] cur_off = install_first ? 7'd0 : (install_vb ? s5_load_q[70:64] : line_off);
  wire [6:0] cur_written = install_vb ? s5_load_q[70:64] : line_written;
  wire [31:0] cur_count = install_first ? 32'd0 : (install_vb ? s5_load_q[102:71] : line_count);
  wire [6:0] end_off = cur_off + {3'd0, s5_len_q};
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

  wire job_room;
  wire [VB_W-1:0] vb_free_idx;
  wire vb_free_any;

  wire s5_ok = (!need_block || alloc_grant) && (!has_job || job_room) &&
      (!a_victim || vb_free_any) && !rsp_valid;
  assign go = !s5_valid_q || s5_ok;

  // A request always closes or starts a block, so its job test is known
  // before the fit test, which is left as the last gate into the allocator.
  wire req_ok = s5_valid_q && ((!a_victim && install_first) || job_room) &&
      (!a_victim || vb_free_any) && !rsp_valid && !job_abort;
  assign alloc_req = need_block && req_ok;

  wire s5_fire = s5_valid_q && s5_ok && !job_abort && !clear;
  wire [6:0] pos = fits ? cur_off : 7'd0;
  wire [6:0] new_off = fits ? end_off : {3'd0, s5_len_q};
  wire [31:0] new_head = install_first ? alloc_block : cur_head;
  wire [31:0] new_tail = need_block ? alloc_block : cur_tail;
  wire [6:0] new_written = need_block ? 7'd0 : cur_written;

  wire a_valid = a_victim || a_close;
  wire [31:0] a_block = a_victim ? line_tail : cur_tail;
  wire [6:0] a_start = a_victim ? line_written : cur_written;
  wire [6:0] a_end = a_victim ? line_off : cur_off;
  wire [META_W-1:0] s5_meta = {
    alloc_block,
    cur_off,
    cur_tail,
    b_close,
    vb_free_idx,
    a_victim,
    alloc_block,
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

  // ===========================================================================
  // Victim buffer
  // ===========================================================================
  wire vb_write = s5_fire && a_victim;

  (* keep_hierarchy *)
  qm_list_victim #(
      .VB_N (VB_N),
      .IDX_W(IDX_W)
  ) u_victim (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .look_tile  (s2_tile_q),
      .look_hit   (s2_vb_hit),
      .look_seq   (vb_seq),
      .look_ref   (vb_ref),
      .look_load  (vb_load),
      .take       (op_vb),
      .room       (vb_free_any),
      .write      (vb_write),
      .write_tile (s5_victim_tile_q),
      .write_head (line_head),
      .write_tail (line_tail),
      .write_off  (line_off),
      .write_seq  (s5_victim_state_q[31:0]),
      .write_ref  (s5_victim_state_q[63:32]),
      .write_count(line_count),
      .write_slot (vb_free_idx),
      .rd_slot    (vb_rd_slot),
      .rd_tile    (vb_rd_tile),
      .rd_record  (vb_rd_record),
      .rd_blocked (vb_rd_blocked),
      .issue      (vb_issue),
      .free       (vb_free),
      .free_slot  (vb_free_slot)
  );

  // ===========================================================================
  // s6 and s7: lines and write jobs
  // ===========================================================================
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
      .write    (s5_fire && s5_append_q),
      .capture  (s5_fire && a_valid),
      .job      (s5_fire && has_job),
      .line     (cur_line),
      .entry    (s5_entry_q),
      .entry_len(s5_len_q),
      .pos      (pos),
      .meta     (s5_meta),
      .job_room (job_room),
      .job_valid(job_valid),
      .job_pop  (job_pop),
      .job_meta (head_meta),
      .job_data (job_a_data),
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

  // ===========================================================================
  // Status
  // ===========================================================================
  assign empty = !spare_valid_q && !s2_valid_q && !s3_valid_q && !s4_valid_q && !s5_valid_q &&
      !line_busy && (pend_count_q == {PEND_C_W{1'b0}}) &&
      (remiss_count_q == {REMISS_C_W{1'b0}}) && !rd_valid;
  assign jobs_empty = !job_valid;

  wire unused_ok = &{1'b0, rsp_data[255:192], rsp_data[95:71], read_room, read_count};

endmodule
