// =============================================================================
// qm_tile_sched_phase_sva.sv : sideband protocol invariants
// =============================================================================

module qm_tile_sched_phase_sva (
    input logic         clk,
    input logic         rst_n,
    input logic [  2:0] ax_cfg_insts,
    input logic         ax_abort,
    input logic         lw_ts_stop_req,
    input logic         pw_ts_stop_req,
    input logic         ts_ax_reserve,
    input logic [315:0] sb_in,
    input logic [ 78:0] sb_out,
    input logic [  2:0] state_q,
    input logic         render_start,
    input logic         ts_bin_release,
    input logic         ts_pi_resume
);

  localparam logic [2:0] PH_IDLE = 3'd0;
  localparam logic [2:0] PH_BIN = 3'd1;
  localparam logic [2:0] PH_BIN_BAR = 3'd2;
  localparam logic [2:0] PH_REND_BAR = 3'd4;
  localparam logic [2:0] PH_RELEASE = 3'd5;

  // Phases of running instances differ by at most one barrier.
  function automatic logic phases_close(input logic [315:0] sb, input logic [2:0] insts);
    logic ok;
    ok = 1'b1;
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        if (i < insts && j < insts && sb[i*79+6] && sb[j*79+6]) begin
          if (2'(sb[i*79+:2] - sb[j*79+:2]) == 2'd2) ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  a_phases_close :
  assert property (@(posedge clk) disable iff (!rst_n) phases_close(sb_in, ax_cfg_insts));

  // ---------------------------------------------------------------------------
  // Own bundle
  // ---------------------------------------------------------------------------
  a_stop_held :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      sb_out[2]
  ) |-> $past(
      state_q
  ) == PH_REND_BAR || $past(
      ax_abort
  ));

  a_stop_raised_binning :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      sb_out[2]
  ) |-> $past(
      state_q
  ) == PH_BIN);

  a_phase_step :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      sb_out[1:0]
  ) && !$past(
      ax_abort
  ) && $past(
      state_q
  ) != PH_REND_BAR |-> sb_out[1:0] == 2'($past(
      sb_out[1:0]
  ) + 2'd1));

  // A request while binning is taken in the next cycle, and no request of
  // the finished epoch is left in the cycle after the release.
  a_stop_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == PH_BIN && (lw_ts_stop_req || pw_ts_stop_req) && !ax_abort |=> sb_out[2] || ax_abort);

  a_stop_clear_after_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      ts_bin_release |=> !lw_ts_stop_req && !pw_ts_stop_req);

  a_reserve_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ts_ax_reserve |-> state_q == PH_IDLE);

  a_start_from_barrier :
  assert property (@(posedge clk) disable iff (!rst_n) render_start |-> $past(
      state_q
  ) == PH_BIN_BAR);

  a_release_then_resume :
  assert property (@(posedge clk) disable iff (!rst_n)
      ts_bin_release && !ax_abort |=> ts_pi_resume || ax_abort);

  a_winp_not_below_cutp :
  assert property (@(posedge clk) disable iff (!rst_n) sb_out[70:39] >= sb_out[38:7]);

  a_active_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) sb_out[6] == (state_q != PH_IDLE));

  // Owe bits are hidden while the job runs
  a_owe_hidden_active :
  assert property (@(posedge clk) disable iff (!rst_n) sb_out[6] |-> sb_out[74:71] == 4'd0);

  a_release_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == PH_RELEASE |=> state_q == PH_BIN || ax_abort || $past(
      ax_abort
  ));

endmodule
