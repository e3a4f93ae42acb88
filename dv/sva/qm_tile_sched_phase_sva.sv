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
    input logic [315:0] sb_in,
    input logic [ 78:0] sb_out,
    input logic [  2:0] state_q,
    input logic         render_start,
    input logic         ts_bin_release,
    input logic         ts_pi_resume,
    input logic         ts_ax_done,
    input logic         ts_pi_cut_valid,
    input logic [ 31:0] ts_pi_cut
);

  localparam logic [2:0] PH_IDLE = 3'd0;
  localparam logic [2:0] PH_BIN = 3'd1;
  localparam logic [2:0] PH_BIN_BAR = 3'd2;
  localparam logic [2:0] PH_REND_BAR = 3'd4;
  localparam logic [2:0] PH_RELEASE = 3'd5;

  // Phases of running instances differ by at most one barrier. A bundle is
  // compared once its phase and active have held for a cycle, because the
  // sample taken as an instance is reset can mix old bits with zeros.
  function automatic logic phases_close(input logic [315:0] sb, input logic [315:0] sb_before,
                                        input logic [2:0] insts);
    logic ok;
    logic [3:0] settled;
    ok = 1'b1;
    for (int i = 0; i < 4; i++) begin
      settled[i] = sb[i*79+6] && sb_before[i*79+6] && sb[i*79+:2] == sb_before[i*79+:2];
    end
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        if (i < insts && j < insts && settled[i] && settled[j]) begin
          if (2'(sb[i*79+:2] - sb[j*79+:2]) == 2'd2) ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  a_phases_close :
  assert property (@(posedge clk) disable iff (!rst_n) phases_close(
      sb_in, $past(sb_in), ax_cfg_insts
  ));

  // ---------------------------------------------------------------------------
  // Barrier pass and cut on two consecutive samples
  // ---------------------------------------------------------------------------
  function automatic logic all_at_phase(input logic [315:0] sb, input logic [1:0] phase,
                                        input logic [2:0] insts);
    logic ok;
    ok = 1'b1;
    for (int i = 0; i < 4; i++) begin
      if (i < insts && !(sb[i*79+6] && sb[i*79+:2] == phase)) ok = 1'b0;
    end
    return ok;
  endfunction

  function automatic logic all_frozen(input logic [315:0] sb, input logic [2:0] insts);
    logic ok;
    ok = 1'b1;
    for (int i = 0; i < 4; i++) begin
      if (i < insts && !(sb[i*79+6] && sb[i*79+4])) ok = 1'b0;
    end
    return ok;
  endfunction

  function automatic logic [31:0] max_cutp(input logic [315:0] sb, input logic [2:0] insts);
    logic [31:0] cut;
    cut = 32'd0;
    for (int i = 0; i < 4; i++) begin
      if (i < insts && sb[i*79+7+:32] > cut) cut = sb[i*79+7+:32];
    end
    return cut;
  endfunction

  // The pass is decided in the cycle before these pulses, from the bundles
  // of the two cycles before that.
  a_pass_two_samples :
  assert property (@(posedge clk) disable iff (!rst_n)
      (render_start || ts_bin_release || ts_ax_done) && $past(
      rst_n, 3
  ) |-> all_at_phase(
      $past(sb_in, 2), $past(sb_out[1:0]), ax_cfg_insts
  ) && all_at_phase(
      $past(sb_in, 3), $past(sb_out[1:0]), ax_cfg_insts
  ));

  // The cut is the largest cutp of the older sample
  a_cut_two_samples :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      ts_pi_cut_valid
  ) && $past(
      rst_n, 3
  ) |-> all_frozen(
      $past(sb_in, 2), ax_cfg_insts
  ) && all_frozen(
      $past(sb_in, 3), ax_cfg_insts
  ) && ts_pi_cut == max_cutp(
      $past(sb_in, 3), ax_cfg_insts
  ));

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
