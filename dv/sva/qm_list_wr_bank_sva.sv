// =============================================================================
// qm_list_wr_bank_sva.sv : tail cache bank invariants
// =============================================================================

module qm_list_wr_bank_sva #(
    parameter integer LINES = 32,
    parameter integer VB_N  = 8,
    parameter integer PEND_N  = 16,
    parameter integer JOBS    = 2,
    parameter integer IDX_W = 14,
    parameter integer VB_W  = 3,
    parameter integer PEND_C_W = 5,
    parameter integer JOB_C_W  = 2
) (
    input logic                clk,
    input logic                rst_n,
    input logic [   LINES-1:0] tag_valid_q,
    input logic [   IDX_W-1:0] tag_q       [0:LINES-1],
    input logic [    VB_N-1:0] vb_valid_q,
    input logic [    VB_N-1:0] vb_live_q,
    input logic [   IDX_W-1:0] vb_tile_q   [ 0:VB_N-1],
    input logic [    VB_N-1:0] vb_issued_q,
    input logic                vb_write,
    input logic [    VB_W-1:0] vb_slot,
    input logic                vb_issue,
    input logic                vb_rd_blocked,
    input logic                head_move,
    input logic                job_valid,
    input logic                job_r_valid,
    input logic [    VB_W-1:0] job_r_slot,
    input logic [   IDX_W-1:0] vb_rd_tile,
    input logic [       255:0] vb_rd_record,
    input logic [       255:0] head_record,
    input logic [PEND_C_W-1:0] pend_count_q,
    input logic [ JOB_C_W-1:0] job_count_q,
    input logic [         6:0] new_off,
    input logic                s5_fire,
    input logic                s5_append_q,
    input logic                alloc_req,
    input logic                alloc_grant,
    input logic                need_block,
    input logic                held_q,
    input logic                s5_valid_q,
    input logic                job_abort,
    input logic                clear
);

  // A tile sits in one line at most, and is never cached and live in the
  // victim buffer at once
  logic dup_line;
  logic dup_vb;
  always_comb begin
    dup_line = 1'b0;
    dup_vb   = 1'b0;
    for (int i = 0; i < LINES; i++) begin
      for (int j = i + 1; j < LINES; j++) begin
        if (tag_valid_q[i] && tag_valid_q[j] && tag_q[i] == tag_q[j]) dup_line = 1'b1;
      end
      for (int v = 0; v < VB_N; v++) begin
        if (tag_valid_q[i] && vb_valid_q[v] && vb_live_q[v] && tag_q[i] == vb_tile_q[v])
          dup_vb = 1'b1;
      end
    end
  end

  a_tag_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !dup_line);

  a_vb_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !dup_vb);

  a_live_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (vb_live_q & ~vb_valid_q) == '0);

  a_issued_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (vb_issued_q & ~vb_valid_q) == '0);

  // Record write order. Slots are stamped in the order of their evictions,
  // which is the order their records must reach DRAM in. A record issues
  // only when no other slot of its tile is issued and awaiting its B
  // response or holds an earlier eviction.
  logic [31:0] vb_stamp[VB_N];
  logic [31:0] stamp_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_next <= '0;
    end else if (vb_write) begin
      vb_stamp[vb_slot] <= stamp_next;
      stamp_next        <= stamp_next + 1;
    end
  end

  logic head_outstanding;
  logic head_overtakes;
  always_comb begin
    head_outstanding = 1'b0;
    head_overtakes   = 1'b0;
    for (int v = 0; v < VB_N; v++) begin
      if (v != int'(job_r_slot) && vb_valid_q[v] && vb_tile_q[v] == vb_tile_q[job_r_slot]) begin
        if (vb_issued_q[v]) head_outstanding = 1'b1;
        else if (vb_stamp[v] < vb_stamp[job_r_slot]) head_overtakes = 1'b1;
      end
    end
  end

  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      vb_issue |-> job_valid && job_r_valid && !head_outstanding && !head_overtakes);

  // The registered tile and record are those of the head slot at the issue
  a_issue_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      vb_issue |-> vb_rd_tile == vb_tile_q[job_r_slot] && vb_rd_record == head_record);

  // The registered blocked flag is high whenever an earlier record of the
  // head's tile is outstanding, and equals that test except in the first
  // cycle of a new head job
  a_blocked_safe :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && job_r_valid && head_outstanding |-> vb_rd_blocked);

  a_blocked_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && job_r_valid && !$past(head_move) |-> vb_rd_blocked == head_outstanding);

  a_pq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pend_count_q <= PEND_N);

  a_job_bound :
  assert property (@(posedge clk) disable iff (!rst_n) job_count_q <= JOBS);

  // Entries never cross byte 124
  a_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
      s5_fire && s5_append_q |-> new_off >= 7'd2 && new_off <= 7'd124);

  // A clear finds s5 empty, so no op fires in it
  a_clear_empty :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !s5_valid_q);

  // A granted block is held for the op in s5, which needs it until its append
  a_grant_held :
  assert property (@(posedge clk) disable iff (!rst_n || job_abort || clear)
      alloc_grant |=> held_q);

  a_held_need :
  assert property (@(posedge clk) disable iff (!rst_n || job_abort || clear)
      held_q |-> s5_valid_q && need_block && !alloc_req);

endmodule
