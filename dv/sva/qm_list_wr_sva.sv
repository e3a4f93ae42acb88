// =============================================================================
// qm_list_wr_sva.sv : list writer port and phase rules
// =============================================================================

module qm_list_wr_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] state_q,
    input logic        lw_ts_flushed,
    input logic        ts_bin_release,
    input logic        wb_writes_done,
    input logic        lw_mw_aw_valid,
    input logic [39:0] lw_mw_aw_addr,
    input logic [ 1:0] lw_mw_aw_len,
    input logic        lw_mr_ar_valid,
    input logic [39:0] lw_mr_ar_addr,
    input logic [ 1:0] lw_mr_ar_len,
    input logic        lw_mc_ar_valid,
    input logic [39:0] lw_mc_ar_addr,
    input logic [ 1:0] lw_mc_ar_len,
    input logic        lw_mr_r_valid,
    input logic [ 4:0] order_count,
    input logic        lw_idle,
    input logic        ax_abort,
    input logic [ 3:0] alloc_grant,
    input logic [ 3:0] bank_appended,
    input logic [35:0] room_q,
    input logic [31:0] alloc_free,
    input logic [31:0] list_wm
);

  localparam logic [3:0] ST_DONE = 4'd8;
  localparam logic [3:0] ST_ABORT = 4'd9;

  // Bursts stay inside one 128-byte block
  function automatic logic in_block(logic [39:0] addr, logic [1:0] len);
    return (addr[4:0] == 5'd0) && ({1'b0, addr[6:5]} + {1'b0, len} <= 3'd3);
  endfunction

  a_aw_block :
  assert property (@(posedge clk) disable iff (!rst_n) lw_mw_aw_valid |-> in_block(
      lw_mw_aw_addr, lw_mw_aw_len
  ));

  a_mr_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      lw_mr_ar_valid |-> lw_mr_ar_len == 2'd0 && lw_mr_ar_addr[4:0] == 5'd0);

  a_mc_block :
  assert property (@(posedge clk) disable iff (!rst_n) lw_mc_ar_valid |-> in_block(
      lw_mc_ar_addr, lw_mc_ar_len
  ));

  // Every bin read response has a request
  a_mr_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) lw_mr_r_valid |-> order_count != 5'd0);

  // Flushed is a single pulse after every B response
  a_flushed_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) lw_ts_flushed |=> !lw_ts_flushed);

  a_flushed_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      lw_ts_flushed |-> wb_writes_done && state_q == ST_DONE);

  a_flushed_no_abort :
  assert property (@(posedge clk) disable iff (!rst_n) lw_ts_flushed |-> !ax_abort);

  // Abort ends idle with nothing outstanding. The state register follows
  // the abort one clock late, and lw_idle may already be high in that first
  // cycle when the abort finds the unit flushed.
  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      ax_abort && $past(ax_abort) && lw_idle |-> state_q == ST_ABORT && wb_writes_done && order_count == 5'd0);

  a_abort_first_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      ax_abort && lw_idle |-> wb_writes_done && order_count == 5'd0);

  c_release :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == ST_DONE && ts_bin_release);

  // Room: a bank holds a granted block for at least one cycle before its
  // append, and with no entry in a bank at the flush the room is the free
  // count over the watermark
  a_grant_appends :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort)
      (alloc_grant & bank_appended) == 4'd0);

  a_room_flushed :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort)
      lw_ts_flushed |-> $signed(room_q) == $signed({4'd0, alloc_free}) - $signed({4'd0, list_wm}));

endmodule
