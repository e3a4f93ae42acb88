// =============================================================================
// qm_list_bank_look.v : s2 lookup, install and pending appends of a bank
// =============================================================================

module qm_list_bank_look #(
    parameter integer LINES    = 32,
    parameter integer PEND_N   = 16,
    parameter integer REMISS_N = 4,
    parameter integer IDX_W    = 14,
    parameter integer LINE_W   = $clog2(LINES)
) (
    clk,
    rst_n,
    clear,
    job_abort,
    go,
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
    rsp_valid,
    rsp_line,
    rsp_seq,
    rsp_ref,
    vb_look_tile,
    vb_hit,
    vb_seq,
    vb_ref,
    vb_load,
    vb_take,
    s4_valid,
    s4_victim,
    s4_victim_tile,
    s5_valid,
    s5_victim,
    s5_victim_tile,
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
  input wire go;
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
  // record responses
  input wire rsp_valid;
  input wire [LINE_W-1:0] rsp_line;
  input wire [QM_SEQ_W-1:0] rsp_seq;
  input wire [QM_REF_W-1:0] rsp_ref;
  // victim buffer lookup
  output wire [IDX_W-1:0] vb_look_tile;
  input wire vb_hit;
  input wire [QM_SEQ_W-1:0] vb_seq;
  input wire [QM_REF_W-1:0] vb_ref;
  input wire [QM_LW_LOAD_W-1:0] vb_load;
  output wire vb_take;
  // evictions in s4 and s5
  input wire s4_valid;
  input wire s4_victim;
  input wire [IDX_W-1:0] s4_victim_tile;
  input wire s5_valid;
  input wire s5_victim;
  input wire [IDX_W-1:0] s5_victim_tile;
  // s3 op
  output wire s3_valid;
  output wire s3_append;
  output wire s3_install;
  output wire [QM_LW_SRC_W-1:0] s3_src;
  output wire s3_victim;
  output wire [LINE_W-1:0] s3_line;
  output wire [IDX_W-1:0] s3_tile;
  output wire [QM_SEQ_W-1:0] s3_seq;
  output wire [QM_REF_W-1:0] s3_ref;
  output wire s3_prev_ram;
  output wire [QM_SEQ_W-1:0] s3_prev_seq;
  output wire [QM_REF_W-1:0] s3_prev_ref;
  output wire [IDX_W-1:0] s3_victim_tile;
  output wire [QM_LW_LOAD_W-1:0] s3_vb_load;
  output wire [QM_LW_PREV_W-1:0] last_rdata;
  output wire idle;

  localparam integer PEND_W = $clog2(PEND_N);
  localparam integer PEND_C_W = $clog2(PEND_N + 1);
  localparam integer REMISS_C_W = $clog2(REMISS_N + 1);
  localparam [1:0] SRC_FIRST = 2'd0;
  localparam [1:0] SRC_VB = 2'd1;
  localparam [1:0] SRC_DRAM = 2'd2;

  integer                    i;
  integer                    r;

  // ---------------------------------------------------------------------------
  // Line state
  // ---------------------------------------------------------------------------
  reg     [       LINES-1:0] tag_valid_q;
  reg     [       IDX_W-1:0] tag_q            [ 0:LINES-1];
  reg     [       LINES-1:0] nru_q;
  reg     [       LINES-1:0] pend_q;
  reg     [    PEND_C_W-1:0] queued_q         [ 0:LINES-1];

  // Pending appends
  reg     [      LINE_W-1:0] pend_line_q      [0:PEND_N-1];
  reg     [    QM_SEQ_W-1:0] pend_seq_q       [0:PEND_N-1];
  reg     [    QM_REF_W-1:0] pend_ref_q       [0:PEND_N-1];
  reg     [      PEND_W-1:0] pend_head_q;
  reg     [      PEND_W-1:0] pend_tail_q;
  reg     [    PEND_C_W-1:0] pend_count_q;
  reg     [  REMISS_C_W-1:0] remiss_count_q;

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------
  reg                        spare_valid_q;
  reg                        spare_fresh_q;
  reg                        spare_touched_q;
  reg                        spare_flush_q;
  reg     [      LINE_W-1:0] spare_line_q;
  reg     [       IDX_W-1:0] spare_tile_q;
  reg     [    QM_SEQ_W-1:0] spare_seq_q;
  reg     [    QM_REF_W-1:0] spare_ref_q;

  reg                        s2_valid_q;
  reg                        s2_flush_q;
  reg     [      LINE_W-1:0] s2_line_q;
  reg     [       IDX_W-1:0] s2_tile_q;
  reg     [    QM_SEQ_W-1:0] s2_seq_q;
  reg     [    QM_REF_W-1:0] s2_ref_q;
  reg                        s2_fresh_q;
  reg                        s2_touched_q;

  // s3 op
  reg                        s3_valid_q;
  reg                        s3_append_q;
  reg                        s3_install_q;
  reg     [ QM_LW_SRC_W-1:0] s3_src_q;
  reg                        s3_victim_q;
  reg     [      LINE_W-1:0] s3_line_q;
  reg     [       IDX_W-1:0] s3_tile_q;
  reg     [    QM_SEQ_W-1:0] s3_seq_q;
  reg     [    QM_REF_W-1:0] s3_ref_q;
  reg                        s3_prev_ram_q;
  reg     [    QM_SEQ_W-1:0] s3_prev_seq_q;
  reg     [    QM_REF_W-1:0] s3_prev_ref_q;
  reg     [       IDX_W-1:0] s3_victim_tile_q;
  reg     [QM_LW_LOAD_W-1:0] s3_load_q;

  // ---------------------------------------------------------------------------
  // s2: lookup and install
  // ---------------------------------------------------------------------------
  reg     [       LINES-1:0] hit_vec;
  reg     [      LINE_W-1:0] hit_line;
  reg     [       LINES-1:0] lock_vec;
  reg     [      LINE_W-1:0] free_line;
  reg                        free_any;
  reg     [      LINE_W-1:0] old_line;
  reg                        old_any;
  reg     [      LINE_W-1:0] lock_line;
  reg                        lock_any;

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
  wire s2_locked = |(hit_vec & lock_vec);
  wire [LINE_W-1:0] victim_line = free_any ? free_line : (old_any ? old_line : lock_line);
  wire victim_any = free_any || lock_any;

  // A tile evicted in s3 to s5 has no victim buffer entry yet
  wire              s2_inflight = (s3_valid_q && s3_victim_q && (s3_victim_tile_q == s2_tile_q)) ||
      (s4_valid && s4_victim && (s4_victim_tile == s2_tile_q)) ||
      (s5_valid && s5_victim && (s5_victim_tile == s2_tile_q));

  wire pend_room = (pend_count_q != PEND_N[PEND_C_W-1:0]);
  wire remiss_room = (remiss_count_q != REMISS_N[REMISS_C_W-1:0]);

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
  wire op_vb = op_miss_ok && s2_touched && vb_hit;
  wire op_dram = op_miss_ok && s2_touched && !vb_hit && pend_room && remiss_room;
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
  wire [QM_SEQ_W-1:0] op_seq = op_replay ? pend_seq_q[pend_head_q] : s2_seq_q;
  wire [QM_REF_W-1:0] op_ref = op_replay ? pend_ref_q[pend_head_q] : s2_ref_q;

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
  wire last_write = op_hit || op_replay || op_first || op_vb;

  qm_ram_1r1w #(
      .DEPTH (LINES),
      .WIDTH (64),
      .MASK_W(1)
  ) u_last (
      .clk    (clk),
      .wr_en  (last_write || rsp_valid),
      .wr_addr(rsp_valid ? rsp_line : op_line),
      .wr_data(rsp_valid ? {rsp_ref, rsp_seq} : {op_ref, op_seq}),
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


  assign vb_look_tile = s2_tile_q;
  assign vb_take = op_vb;

  assign s3_valid = s3_valid_q;
  assign s3_append = s3_append_q;
  assign s3_install = s3_install_q;
  assign s3_src = s3_src_q;
  assign s3_victim = s3_victim_q;
  assign s3_line = s3_line_q;
  assign s3_tile = s3_tile_q;
  assign s3_seq = s3_seq_q;
  assign s3_ref = s3_ref_q;
  assign s3_prev_ram = s3_prev_ram_q;
  assign s3_prev_seq = s3_prev_seq_q;
  assign s3_prev_ref = s3_prev_ref_q;
  assign s3_victim_tile = s3_victim_tile_q;
  assign s3_vb_load = s3_load_q;

  assign idle = !spare_valid_q && !s2_valid_q && !s3_valid_q &&
      (pend_count_q == {PEND_C_W{1'b0}}) && (remiss_count_q == {REMISS_C_W{1'b0}});

endmodule
