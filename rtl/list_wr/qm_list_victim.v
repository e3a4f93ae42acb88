// =============================================================================
// qm_list_victim.v : victim buffer of evicted tile records
// =============================================================================

module qm_list_victim #(
    parameter integer VB_N  = 32,
    parameter integer IDX_W = 14,
    parameter integer VB_W  = $clog2(VB_N)
) (
    clk,
    rst_n,
    clear,
    look_tile,
    look_hit,
    look_seq,
    look_ref,
    look_load,
    take,
    room,
    write,
    write_tile,
    write_head,
    write_tail,
    write_off,
    write_seq,
    write_ref,
    write_count,
    write_slot,
    rd_slot,
    rd_tile,
    rd_record,
    rd_blocked,
    head_move,
    issue,
    free,
    free_slot
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire clear;
  // lookup and take-over in s2
  input wire [IDX_W-1:0] look_tile;
  output wire look_hit;
  output wire [QM_SEQ_W-1:0] look_seq;
  output wire [QM_REF_W-1:0] look_ref;
  output wire [QM_LW_LOAD_W-1:0] look_load;
  input wire take;
  // eviction in s5
  output wire room;
  input wire write;
  input wire [IDX_W-1:0] write_tile;
  input wire [QM_BLOCK_NUM_W-1:0] write_head;
  input wire [QM_BLOCK_NUM_W-1:0] write_tail;
  input wire [QM_LW_OFF_W-1:0] write_off;
  input wire [QM_SEQ_W-1:0] write_seq;
  input wire [QM_REF_W-1:0] write_ref;
  input wire [QM_LW_COUNT_W-1:0] write_count;
  output wire [VB_W-1:0] write_slot;
  // Write-back record writes
  input wire [VB_W-1:0] rd_slot;
  output wire [IDX_W-1:0] rd_tile;
  output wire [QM_LW_REC_W-1:0] rd_record;
  output wire rd_blocked;
  input wire head_move;
  input wire issue;
  input wire free;
  input wire [VB_W-1:0] free_slot;

  reg     [          VB_N-1:0] valid_q;
  reg     [          VB_N-1:0] live_q;
  reg     [          VB_N-1:0] issued_q;
  reg     [         IDX_W-1:0] tile_q   [0:VB_N-1];
  reg     [QM_BLOCK_NUM_W-1:0] head_q   [0:VB_N-1];
  reg     [QM_BLOCK_NUM_W-1:0] tail_q   [0:VB_N-1];
  reg     [   QM_LW_OFF_W-1:0] off_q    [0:VB_N-1];
  reg     [      QM_SEQ_W-1:0] seq_q    [0:VB_N-1];
  reg     [      QM_REF_W-1:0] ref_q    [0:VB_N-1];
  reg     [ QM_LW_COUNT_W-1:0] count_q  [0:VB_N-1];
  integer                      i;
  integer                      f;
  integer                      k;

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------
  reg     [          VB_N-1:0] hit_vec;
  reg     [          VB_W-1:0] hit_slot;

  always @(*) begin
    hit_vec  = {VB_N{1'b0}};
    hit_slot = {VB_W{1'b0}};
    for (i = VB_N - 1; i >= 0; i = i - 1) begin
      hit_vec[i] = valid_q[i] && live_q[i] && (tile_q[i] == look_tile);
      if (hit_vec[i]) hit_slot = i[VB_W-1:0];
    end
  end

  assign look_hit  = |hit_vec;
  assign look_seq  = seq_q[hit_slot];
  assign look_ref  = ref_q[hit_slot];
  assign look_load = {count_q[hit_slot], off_q[hit_slot], tail_q[hit_slot], head_q[hit_slot]};

  // ---------------------------------------------------------------------------
  // Free slot
  // ---------------------------------------------------------------------------
  reg [VB_W-1:0] free_idx;
  reg            free_any;

  always @(*) begin
    free_idx = {VB_W{1'b0}};
    free_any = 1'b0;
    for (f = VB_N - 1; f >= 0; f = f - 1) begin
      if (!valid_q[f]) begin
        free_idx = f[VB_W-1:0];
        free_any = 1'b1;
      end
    end
  end

  assign room       = free_any;
  assign write_slot = free_idx;

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------
  // A slot stops matching once its tile is taken back into the cache, but it
  // stays valid until its record write has the B response. Only a valid slot
  // is issued, and the free clears both, so a write finds issued clear.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= {VB_N{1'b0}};
      live_q   <= {VB_N{1'b0}};
      issued_q <= {VB_N{1'b0}};
    end else if (clear) begin
      valid_q  <= {VB_N{1'b0}};
      live_q   <= {VB_N{1'b0}};
      issued_q <= {VB_N{1'b0}};
    end else begin
      if (take) live_q[hit_slot] <= 1'b0;
      if (write) begin
        valid_q[free_idx] <= 1'b1;
        live_q[free_idx]  <= 1'b1;
      end
      if (issue) issued_q[rd_slot] <= 1'b1;
      if (free) begin
        valid_q[free_slot]  <= 1'b0;
        live_q[free_slot]   <= 1'b0;
        issued_q[free_slot] <= 1'b0;
      end
    end
  end

  // The fields of the first free slot are loaded in every cycle, because no
  // reader looks at a slot until write sets its valid bit. This keeps the
  // late write strobe off the enables of the field flops.
  always @(posedge clk) begin
    if (free_any) begin
      tile_q[free_idx]  <= write_tile;
      head_q[free_idx]  <= write_head;
      tail_q[free_idx]  <= write_tail;
      off_q[free_idx]   <= write_off;
      seq_q[free_idx]   <= write_seq;
      ref_q[free_idx]   <= write_ref;
      count_q[free_idx] <= write_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Record write order
  // ---------------------------------------------------------------------------
  // A later record write of a tile waits while an earlier one is issued and
  // has no B response yet. The flag is registered, so it takes this cycle's
  // free into account and is set for the first cycle of a new head job,
  // whose slot is compared only once it is at the head. An issue in this
  // cycle is of the head slot itself, which the compare skips.
  reg blocked_c;
  reg blocked_q;

  always @(*) begin
    blocked_c = 1'b0;
    for (k = 0; k < VB_N; k = k + 1) begin
      if (valid_q[k] && issued_q[k] && !(free && (free_slot == k[VB_W-1:0])) &&
          (k[VB_W-1:0] != rd_slot) && (tile_q[k] == tile_q[rd_slot])) begin
        blocked_c = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked_q <= 1'b0;
    end else if (clear) begin
      blocked_q <= 1'b0;
    end else begin
      blocked_q <= head_move || blocked_c;
    end
  end

  assign rd_blocked = blocked_q;

  // ---------------------------------------------------------------------------
  // Head slot read
  // ---------------------------------------------------------------------------
  // The tile and record of the head slot are registered as well. They are
  // one cycle old only in the first cycle of a new head job, when the blocked
  // flag holds the record write back.
  reg [         IDX_W-1:0] rd_tile_q;
  reg [ QM_LW_COUNT_W-1:0] rd_count_q;
  reg [      QM_REF_W-1:0] rd_ref_q;
  reg [      QM_SEQ_W-1:0] rd_seq_q;
  reg [   QM_LW_OFF_W-1:0] rd_off_q;
  reg [QM_BLOCK_NUM_W-1:0] rd_tail_q;
  reg [QM_BLOCK_NUM_W-1:0] rd_head_q;

  always @(posedge clk) begin
    rd_tile_q  <= tile_q[rd_slot];
    rd_count_q <= count_q[rd_slot];
    rd_ref_q   <= ref_q[rd_slot];
    rd_seq_q   <= seq_q[rd_slot];
    rd_off_q   <= off_q[rd_slot];
    rd_tail_q  <= tail_q[rd_slot];
    rd_head_q  <= head_q[rd_slot];
  end

  assign rd_tile = rd_tile_q;
  assign rd_record = {64'd0, rd_count_q, rd_ref_q, rd_seq_q, 25'd0, rd_off_q, rd_tail_q, rd_head_q};

endmodule
