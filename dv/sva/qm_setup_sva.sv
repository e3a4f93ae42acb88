// =============================================================================
// qm_setup_sva.sv : setup handshakes, record order and idle
// =============================================================================

module qm_setup_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         ax_abort,
    input logic         ts_su_render,
    input logic         su_idle,
    input logic         pw_su_valid,
    input logic         pw_su_ready,
    input logic [349:0] pw_su_data,
    input logic         ts_su_valid,
    input logic         ts_su_ready,
    input logic [349:0] ts_su_data,
    input logic         su_bw_valid,
    input logic         su_bw_ready,
    input logic [422:0] su_bw_data,
    input logic         su_ra_valid,
    input logic         su_ra_ready,
    input logic [585:0] su_ra_data
);

  // ---------------------------------------------------------------------------
  // Output handshakes
  // ---------------------------------------------------------------------------
  a_bw_held :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort)
      su_bw_valid && !su_bw_ready |=> su_bw_valid && $stable(
      su_bw_data
  ));

  a_ra_held :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort)
      su_ra_valid && !su_ra_ready |=> su_ra_valid && $stable(
      su_ra_data
  ));

  a_one_output :
  assert property (@(posedge clk) disable iff (!rst_n) !(su_bw_valid && su_ra_valid));

  a_ready_by_phase :
  assert property (@(posedge clk) disable iff (!rst_n) !(pw_su_ready && ts_su_ready));

  a_bw_known :
  assert property (@(posedge clk) disable iff (!rst_n) su_bw_valid |-> !$isunknown(su_bw_data));

  a_ra_known :
  assert property (@(posedge clk) disable iff (!rst_n) su_ra_valid |-> !$isunknown(su_ra_data));

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) su_idle |-> !su_bw_valid && !su_ra_valid);

  a_abort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) ax_abort |=> !su_bw_valid && !su_ra_valid);

  // ---------------------------------------------------------------------------
  // Records leave in the order they entered, each on its own phase's output
  // ---------------------------------------------------------------------------
  logic [3:0] order_q[$];
  wire in_bin_fire = pw_su_valid && pw_su_ready && !ax_abort;
  wire in_ren_fire = ts_su_valid && ts_su_ready && !ax_abort;
  wire out_bin_fire = su_bw_valid && su_bw_ready;
  wire out_ren_fire = su_ra_valid && su_ra_ready;
  logic [3:0] head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q.delete();
    end else if (ax_abort) begin
      order_q.delete();
    end else begin
      if (out_bin_fire || out_ren_fire) begin
        head = order_q.pop_front();
        a_order_bin : assert (!out_bin_fire || head == {1'b0, su_bw_data[2:0]});
        a_order_ren : assert (!out_ren_fire || head == {1'b1, su_ra_data[2:0]});
      end
      if (in_bin_fire) order_q.push_back({1'b0, pw_su_data[2:0]});
      if (in_ren_fire) order_q.push_back({1'b1, ts_su_data[2:0]});
    end
  end

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort) su_idle |-> order_q.size() == 0);

endmodule
