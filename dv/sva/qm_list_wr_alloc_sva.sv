// =============================================================================
// qm_list_wr_alloc_sva.sv : free ring ownership rules
// =============================================================================

module qm_list_wr_alloc_sva #(
    parameter integer BANKS = 4,
    parameter integer BUF   = 64,
    parameter integer CNT_W = 7
) (
    input logic             clk,
    input logic             rst_n,
    input logic             run_q,
    input logic             oom_q,
    input logic             job_abort,
    input logic             job_start,
    input logic             epoch_release,
    input logic [     31:0] cfg_ring_size,
    input logic [     31:0] free_q,
    input logic [     31:0] used_q,
    input logic [CNT_W-1:0] buffered_q,
    input logic [CNT_W-1:0] inflight_q,
    input logic [BANKS-1:0] req,
    input logic [BANKS-1:0] grant,
    input logic [      2:0] taken_c,
    input logic [      2:0] free_cap_q
);

  logic settled_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled_q <= 1'b0;
    else settled_q <= !job_start && !job_abort;
  end

  wire steady = run_q && !job_abort && !job_start && settled_q;

  // None lost: every block is free or taken in this epoch
  a_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) steady |-> free_q + used_q == cfg_ring_size);

  // None twice: no epoch takes more blocks than the ring holds
  a_epoch_bound :
  assert property (@(posedge clk) disable iff (!rst_n) steady |-> used_q <= cfg_ring_size);

  // A grant answers a request, and only buffered, free entries are handed out
  a_grant_req :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);

  a_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n) {29'd0, taken_c} <= free_q);

  a_grant_buffered :
  assert property (@(posedge clk) disable iff (!rst_n)
      {{(32 - CNT_W) {1'b0}}, taken_c} <= {{(32 - CNT_W) {1'b0}}, buffered_q});

  a_buffered_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffered_q <= inflight_q && inflight_q <= BUF);

  // The capped copy used by the grants follows the free count
  a_free_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_cap_q == ((free_q >= 32'd4) ? 3'd4 : free_q[2:0]));

  a_no_grant_oom :
  assert property (@(posedge clk) disable iff (!rst_n) oom_q |-> grant == '0);

  // Release comes only while nothing is being taken
  a_release_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_release |-> req == '0);

  // After a release the ring is full again. The size is that of the released
  // job, because the next descriptor can be stored in the cycle after.
  a_release_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      steady && epoch_release |=> free_q == $past(cfg_ring_size) && used_q == 32'd0);

endmodule
