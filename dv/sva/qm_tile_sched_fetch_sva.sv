// =============================================================================
// qm_tile_sched_fetch_sva.sv : render-fetch request priority
// =============================================================================

module qm_tile_sched_fetch_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        ar_load,
    input logic [18:0] pick_tag,
    input logic        prim_req_valid,
    input logic [ 7:0] have,
    input logic [ 7:0] waiting,
    input logic [31:0] used
);

  localparam logic [1:0] KIND_BMP = 2'd0;
  localparam logic [1:0] KIND_REC = 2'd1;
  localparam logic [1:0] KIND_LIST = 2'd2;
  localparam logic [1:0] KIND_PRIM = 2'd3;
  localparam logic [3:0] RING_SLOTS = 4'd8;

  // ---------------------------------------------------------------------------
  // List engines with a block due
  // ---------------------------------------------------------------------------
  // Engine e of lane l is bit 2 l + e. An engine is due when it holds a
  // record, is not waiting for a next pointer and has a free slot in its
  // ring, which is exactly when its list block may be requested.
  logic [7:0] due;
  logic [3:0] lane_due;

  always_comb begin
    for (int e = 0; e < 8; e++) begin
      due[e] = have[e] && !waiting[e] && used[4*e+:4] != RING_SLOTS;
    end
    for (int l = 0; l < 4; l++) begin
      lane_due[l] = due[2*l] || due[2*l+1];
    end
  end

  wire [1:0] kind = pick_tag[1:0];
  wire [1:0] lane = pick_tag[3:2];
  wire       engine = pick_tag[7];
  wire [2:0] chosen = {lane, engine};
  wire [3:0] lanes_below = (4'd1 << lane) - 4'd1;

  // ---------------------------------------------------------------------------
  // Order at each choice
  // ---------------------------------------------------------------------------
  // Primitive blocks, then list blocks with lane 0 first, then records, then
  // bitmaps (Tile Scheduler, section 5).
  a_fetch_prim_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_load && kind != KIND_PRIM |-> !prim_req_valid);

  a_fetch_list_before_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_load && kind == KIND_REC |-> lane_due == 4'd0);

  a_fetch_list_before_bitmap :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_load && kind == KIND_BMP |-> lane_due == 4'd0);

  a_fetch_list_lane_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_load && kind == KIND_LIST |-> (lane_due & lanes_below) == 4'd0);

  a_fetch_list_engine_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_load && kind == KIND_LIST |-> due[chosen]);

endmodule
