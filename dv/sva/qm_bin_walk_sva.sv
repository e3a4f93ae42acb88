// =============================================================================
// qm_bin_walk_sva.sv : bin walk handshakes, beat rules and token order
// =============================================================================

module qm_bin_walk_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         ax_abort,
    input logic         bw_idle,
    input logic         su_bw_valid,
    input logic         su_bw_ready,
    input logic [422:0] su_bw_data,
    input logic         bw_lw_valid,
    input logic         bw_lw_ready,
    input logic [ 84:0] bw_lw_data
);

  localparam logic [2:0] KIND_TRI = 3'd0;
  localparam logic [2:0] KIND_PRIM_END = 3'd5;
  localparam logic [2:0] KIND_TRI_LAST = 3'd6;

  wire [2:0] out_kind = bw_lw_data[2:0];
  wire [3:0] out_mask = bw_lw_data[20:17];
  wire out_group = (out_kind == KIND_TRI) || (out_kind == KIND_TRI_LAST);

  // ---------------------------------------------------------------------------
  // Output handshake and beat rules
  // ---------------------------------------------------------------------------
  a_held :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort)
      bw_lw_valid && !bw_lw_ready |=> bw_lw_valid && $stable(
      bw_lw_data
  ));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) bw_lw_valid |-> !$isunknown(bw_lw_data));

  a_group_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      bw_lw_valid && out_group |-> out_mask != 4'd0);

  a_token_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      bw_lw_valid && !out_group |-> out_mask == 4'd0);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) bw_idle |-> !bw_lw_valid);

  a_abort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) ax_abort |=> !bw_lw_valid);

  // ---------------------------------------------------------------------------
  // Groups of a triangle, then its primitive end, tokens in input order
  // ---------------------------------------------------------------------------
  logic [34:0] order_q[$];
  logic [34:0] head;
  wire in_fire = su_bw_valid && su_bw_ready && !ax_abort;
  wire out_fire = bw_lw_valid && bw_lw_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q.delete();
    end else if (ax_abort) begin
      order_q.delete();
    end else begin
      if (out_fire) begin
        a_out_expected : assert (order_q.size() != 0);
        if (order_q.size() != 0) begin
          head = order_q[0];
          a_out_seq : assert (head[34:3] == bw_lw_data[52:21]);
          if (out_kind == KIND_TRI) begin
            a_group_of_tri : assert (head[2:0] == KIND_TRI);
          end else if (out_kind == KIND_PRIM_END || out_kind == KIND_TRI_LAST) begin
            a_end_of_tri : assert (head[2:0] == KIND_TRI);
            order_q.pop_front();
          end else begin
            a_token_order : assert (head[2:0] == out_kind);
            order_q.pop_front();
          end
        end
      end
      if (in_fire) order_q.push_back({su_bw_data[34:3], su_bw_data[2:0]});
    end
  end

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort) bw_idle |-> order_q.size() == 0);

endmodule
