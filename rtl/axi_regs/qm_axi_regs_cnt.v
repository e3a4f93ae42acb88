// =============================================================================
// qm_axi_regs_cnt.v : event counters
// =============================================================================

module qm_axi_regs_cnt #(
    parameter integer CNT_N = 25,
    parameter integer IDX_W = 6
) (
    clk,
    rst_n,
    clear,
    ev_tri,
    ev_cull_zero,
    ev_cull_face,
    ev_cull_guard,
    ev_cull_scissor,
    ev_tile_ref,
    ev_list_block,
    ev_prim_block,
    ev_partial,
    ev_tile,
    ev_tile_clear,
    ev_tile_load,
    ev_tile_store,
    ev_quad,
    ev_hiz_reject,
    ev_early_kill,
    ev_late_kill,
    ev_wait_shader,
    ev_wait_tag,
    ev_wait_slot,
    ev_wait_window,
    ev_rd_beat,
    ev_wr_beat,
    ev_bin_cycle,
    ev_render_cycle,
    rd_index,
    rd_data
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire ev_tri;
  input wire ev_cull_zero;
  input wire ev_cull_face;
  input wire ev_cull_guard;
  input wire ev_cull_scissor;
  input wire [QM_BW_MASK_W-1:0] ev_tile_ref;
  input wire [QM_LW_BANKS-1:0] ev_list_block;
  input wire ev_prim_block;
  input wire ev_partial;
  input wire ev_tile;
  input wire ev_tile_clear;
  input wire ev_tile_load;
  input wire ev_tile_store;
  input wire ev_quad;
  input wire [QM_HIZ_BLOCKS-1:0] ev_hiz_reject;
  input wire [QM_STAMP_QUADS-1:0] ev_early_kill;
  input wire ev_late_kill;
  input wire ev_wait_shader;
  input wire ev_wait_tag;
  input wire ev_wait_slot;
  input wire ev_wait_window;
  input wire ev_rd_beat;
  input wire ev_wr_beat;
  input wire ev_bin_cycle;
  input wire ev_render_cycle;
  input wire [IDX_W-1:0] rd_index;
  output wire [QM_APB_DATA_W-1:0] rd_data;

  localparam integer EV_W = 49;
  localparam integer INC_W = 5;
  localparam integer FIELD_MAX = 16;

  // Event fields as {width, lsb}
  localparam [CNT_N*12-1:0] FIELD_MAP = {
    {6'd1, 6'd48},  // 24 render cycles
    {6'd1, 6'd47},  // 23 binning cycles
    {6'd1, 6'd46},  // 22 write beats
    {6'd1, 6'd45},  // 21 read beats
    {6'd1, 6'd44},  // 20 window wait
    {6'd1, 6'd43},  // 19 color slot wait
    {6'd1, 6'd42},  // 18 tag wait
    {6'd1, 6'd41},  // 17 shader wait
    {6'd1, 6'd40},  // 16 late kills
    {6'd4, 6'd36},  // 15 early kills
    {6'd16, 6'd20},  // 14 HiZ rejects
    {6'd1, 6'd19},  // 13 quads
    {6'd1, 6'd18},  // 12 tiles stored
    {6'd1, 6'd17},  // 11 tiles loaded
    {6'd1, 6'd16},  // 10 tiles cleared
    {6'd1, 6'd15},  //  9 tiles
    {6'd1, 6'd14},  //  8 partial renders
    {6'd1, 6'd13},  //  7 primitive blocks
    {6'd4, 6'd9},  //  6 list blocks
    {6'd4, 6'd5},  //  5 tile references
    {6'd1, 6'd4},  //  4 scissor culls
    {6'd1, 6'd3},  //  3 guard band culls
    {6'd1, 6'd2},  //  2 facing culls
    {6'd1, 6'd1},  //  1 zero area culls
    {6'd1, 6'd0}  //  0 triangles
  };

  // ---------------------------------------------------------------------------
  // Stage 1: events registered
  // ---------------------------------------------------------------------------
  reg [EV_W-1:0] ev_q;

  wire [EV_W-1:0] ev_in = {
    ev_render_cycle,
    ev_bin_cycle,
    ev_wr_beat,
    ev_rd_beat,
    ev_wait_window,
    ev_wait_slot,
    ev_wait_tag,
    ev_wait_shader,
    ev_late_kill,
    ev_early_kill,
    ev_hiz_reject,
    ev_quad,
    ev_tile_store,
    ev_tile_load,
    ev_tile_clear,
    ev_tile,
    ev_partial,
    ev_prim_block,
    ev_list_block,
    ev_tile_ref,
    ev_cull_scissor,
    ev_cull_guard,
    ev_cull_face,
    ev_cull_zero,
    ev_tri
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ev_q <= {EV_W{1'b0}};
    else ev_q <= ev_in;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: increments
  // ---------------------------------------------------------------------------
  reg     [   CNT_N*INC_W-1:0] inc_q;
  reg     [   CNT_N*INC_W-1:0] inc_c;
  integer                      i;
  integer                      b;

  // Padded event vector
  wire    [EV_W+FIELD_MAX-1:0] ev_pad = {{FIELD_MAX{1'b0}}, ev_q};

  always @(*) begin
    for (i = 0; i < CNT_N; i = i + 1) begin
      inc_c[INC_W*i+:INC_W] = {INC_W{1'b0}};
      for (b = 0; b < FIELD_MAX; b = b + 1) begin
        if (b < {26'd0, FIELD_MAP[12*i+6+:6]}) begin
          inc_c[INC_W*i+:INC_W] = inc_c[INC_W*i+:INC_W] +
              {{(INC_W - 1) {1'b0}}, ev_pad[{26'd0, FIELD_MAP[12*i+:6]}+b]};
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Increment registers and stage 3 counters, modulo 2^32
  // ---------------------------------------------------------------------------
  reg [CNT_N*32-1:0] cnt_q;

  genvar g;
  generate
    for (g = 0; g < CNT_N; g = g + 1) begin : gen_cnt
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          inc_q[INC_W*g+:INC_W] <= {INC_W{1'b0}};
          cnt_q[32*g+:32]       <= 32'd0;
        end else if (clear) begin
          inc_q[INC_W*g+:INC_W] <= {INC_W{1'b0}};
          cnt_q[32*g+:32]       <= 32'd0;
        end else begin
          inc_q[INC_W*g+:INC_W] <= inc_c[INC_W*g+:INC_W];
          cnt_q[32*g+:32]       <= cnt_q[32*g+:32] + {{(32 - INC_W) {1'b0}}, inc_q[INC_W*g+:INC_W]};
        end
      end
    end
  endgenerate

  assign rd_data = (rd_index < CNT_N[IDX_W-1:0]) ? cnt_q[32*rd_index+:32] : 32'd0;

endmodule
