// =============================================================================
// qm_ts_fetch.v : render-fetch port, record and list block requests
// =============================================================================

module qm_ts_fetch (
    clk,
    rst_n,
    clear,
    abort,
    restart,
    lane_step,
    ax_cfg_rec_base,
    tile_valid,
    tile_ready,
    tile_data,
    mtile_valid,
    mtile_ready,
    mtile_data,
    bmp_req_valid,
    bmp_req_ready,
    bmp_req_addr,
    prim_req_valid,
    prim_req_ready,
    prim_req_addr,
    prim_req_entry,
    ts_mf_ar_valid,
    ts_mf_ar_ready,
    ts_mf_ar_addr,
    ts_mf_ar_len,
    ts_mf_r_valid,
    ts_mf_r_ready,
    ts_mf_r_data,
    ts_mf_r_last,
    ts_mf_r_resp,
    bmp_wr_valid,
    prim_wr_en,
    prim_wr_entry,
    prim_wr_beat,
    lst_wr_en,
    lst_wr_slot,
    lst_wr_beat,
    lst_wr_last,
    lst_wr_off,
    wr_data,
    lst_free,
    quiet
);

  // Shared and unit definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../tile_sched/qm_tile_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire abort;
  input wire restart;
  input wire [TS_LANE_W-1:0] lane_step;
  input wire [QM_INSTS*QM_ADDR_W-1:0] ax_cfg_rec_base;
  input wire tile_valid;
  output wire tile_ready;
  input wire [TS_TL_W-1:0] tile_data;
  output wire mtile_valid;
  input wire mtile_ready;
  output wire [TS_TL_W-1:0] mtile_data;
  input wire bmp_req_valid;
  output wire bmp_req_ready;
  input wire [QM_ADDR_W-1:0] bmp_req_addr;
  input wire prim_req_valid;
  output wire prim_req_ready;
  input wire [QM_ADDR_W-1:0] prim_req_addr;
  input wire [TS_PC_W-1:0] prim_req_entry;
  output wire ts_mf_ar_valid;
  input wire ts_mf_ar_ready;
  output wire [QM_ADDR_W-1:0] ts_mf_ar_addr;
  output wire [QM_LEN_W-1:0] ts_mf_ar_len;
  input wire ts_mf_r_valid;
  output wire ts_mf_r_ready;
  input wire [QM_DATA_W-1:0] ts_mf_r_data;
  input wire ts_mf_r_last;
  input wire [QM_RESP_W-1:0] ts_mf_r_resp;
  output wire bmp_wr_valid;
  output wire prim_wr_en;
  output wire [TS_PC_W-1:0] prim_wr_entry;
  output wire [TS_BEAT_W-1:0] prim_wr_beat;
  output wire [QM_INSTS-1:0] lst_wr_en;
  output wire [TS_SLOT_W-1:0] lst_wr_slot;
  output wire [TS_BEAT_W-1:0] lst_wr_beat;
  output wire lst_wr_last;
  output wire [TS_OFF_W-1:0] lst_wr_off;
  output wire [QM_DATA_W-1:0] wr_data;
  input wire [QM_INSTS*TS_DEC_SLOTS-1:0] lst_free;
  output wire quiet;

  localparam [1:0] LEN_ONE = 2'd0;
  localparam [1:0] LEN_BLOCK = 2'd3;
  localparam [1:0] LAST_BEAT = 2'd3;
  localparam integer REC_W = 71;
  localparam [3:0] RING_SLOTS = 4'd8;
  localparam [3:0] REC_ROOM = 4'd8;

  // ---------------------------------------------------------------------------
  // Tag queue and beat routing
  // ---------------------------------------------------------------------------
  wire [     TS_TG_W-1:0] head_tag;
  wire                    tag_valid;
  wire                    tag_in_ready;
  wire [TS_TAG_CNT_W-1:0] tag_count;
  reg  [             1:0] beat_q;
  wire                    r_fire = ts_mf_r_valid && tag_valid;

  wire [             1:0] rt_kind = head_tag[TS_TG_KND_LSB+:2];
  wire [             1:0] rt_lane = head_tag[TS_TG_LANE_LSB+:2];
  wire [             5:0] rt_slot = head_tag[TS_TG_SLT_LSB+:6];
  wire                    rt_live = r_fire && !clear && !abort;

  wire [             1:0] beat_next = !r_fire ? beat_q : ts_mf_r_last ? 2'd0 : beat_q + 2'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_q <= 2'd0;
    else beat_q <= beat_next;
  end

  assign ts_mf_r_ready = 1'b1;
  assign bmp_wr_valid = rt_live && (rt_kind == TS_RD_BMP);
  assign prim_wr_en = rt_live && (rt_kind == TS_RD_PRIM);
  assign prim_wr_entry = rt_slot;
  assign prim_wr_beat = beat_q;
  assign lst_wr_en = (rt_live && rt_kind == TS_RD_LIST) ? (4'd1 << rt_lane) : 4'd0;
  assign lst_wr_slot = rt_slot[3:0];
  assign lst_wr_beat = beat_q;
  assign lst_wr_last = head_tag[TS_TG_LST];
  assign lst_wr_off = head_tag[TS_TG_OFF_LSB+:7];
  assign wr_data = ts_mf_r_data;

  wire       next_valid = rt_live && (rt_kind == TS_RD_LIST) && head_tag[TS_TG_CHN] &&
                          (beat_q == LAST_BEAT);
  wire [31:0] next_blk = ts_mf_r_data[255:224];
  wire rec_arrive = rt_live && (rt_kind == TS_RD_REC);

  // Records and next pointers are taken into flops and used one cycle later,
  // for the same reason as the block writes.
  reg rec_wr_q;
  reg [1:0] rec_lane_q;
  reg [70:0] rec_data_q;
  reg next_wr_q;
  reg [1:0] next_lane_q;
  reg next_eng_q;
  reg [31:0] next_blk_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_wr_q  <= 1'b0;
      next_wr_q <= 1'b0;
    end else begin
      rec_wr_q  <= rec_arrive;
      next_wr_q <= next_valid;
    end
  end

  always @(posedge clk) begin
    rec_lane_q  <= rt_lane;
    rec_data_q  <= ts_mf_r_data[70:0];
    next_lane_q <= rt_lane;
    next_eng_q  <= rt_slot[3];
    next_blk_q  <= next_blk;
  end

  // ---------------------------------------------------------------------------
  // Record requests, one per binner that touched the tile
  // ---------------------------------------------------------------------------
  reg cur_valid_q;
  reg [27:0] cur_q;
  reg [3:0] rem_q;
  reg [TS_LANE_W-1:0] lane_q[0:QM_INSTS-1];
  wire [3:0] rec_room;
  wire [1:0] rec_bin = rem_q[0] ? 2'd0 : rem_q[1] ? 2'd1 : rem_q[2] ? 2'd2 : 2'd3;
  wire [TS_LANE_W-1:0] rec_lane = lane_q[rec_bin];
  wire rec_req = cur_valid_q && (rem_q != 4'd0) && rec_room[rec_lane];
  wire rec_grant;
  wire [7:0] cur_tx = cur_q[TS_TL_TX_LSB+:8];
  wire [7:0] cur_ty = cur_q[TS_TL_TY_LSB+:8];
  wire [39:0] rec_addr = ax_cfg_rec_base[rec_bin*QM_ADDR_W+:QM_ADDR_W] +
                         {19'd0, cur_ty, cur_tx, 5'd0};

  // The merge tile queue is checked for room before the tile is offered.
  assign mtile_valid = cur_valid_q && (rem_q == 4'd0) && mtile_ready;
  assign mtile_data  = cur_q;
  assign tile_ready  = !cur_valid_q || mtile_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
      rem_q       <= 4'd0;
    end else if (clear) begin
      cur_valid_q <= 1'b0;
      rem_q       <= 4'd0;
    end else begin
      if (tile_ready) begin
        cur_valid_q <= tile_valid;
        rem_q       <= tile_data[TS_TL_MSK_LSB+:4];
      end else if (rec_grant) begin
        rem_q[rec_bin] <= 1'b0;
      end
    end
  end

  // Data registers stay out of the abort clear, so it fans out to the
  // valid and count flops alone. Nothing reads them without their valid.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cur_q <= 28'd0;
    else if (tile_ready) cur_q <= tile_data;
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  // A lane is one record queue, two list engines and one decoder. Binner b
  // starts on lane b and steps by the instance count, modulo four, after each
  // record, so with one or two instances the idle lanes serve the active
  // binners. qm_ts_merge follows the same order.
  integer l;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (l = 0; l < QM_INSTS; l = l + 1) lane_q[l] <= l[TS_LANE_W-1:0];
    end else if (clear || restart) begin
      for (l = 0; l < QM_INSTS; l = l + 1) lane_q[l] <= l[TS_LANE_W-1:0];
    end else if (rec_grant) begin
      lane_q[rec_bin] <= rec_lane + lane_step;
    end
  end

  // ---------------------------------------------------------------------------
  // List block requests, one chain per lane
  // ---------------------------------------------------------------------------
  wire [        3:0] lst_req;
  wire [       39:0] lst_addr  [0:QM_INSTS-1];
  wire [TS_TG_W-1:0] lst_tag   [0:QM_INSTS-1];
  wire [        3:0] lst_grant;

  genvar g;
  generate
    for (g = 0; g < QM_INSTS; g = g + 1) begin : gen_bin
      reg  [      3:0] inflight_q;
      wire [      3:0] rec_count;
      wire             rec_valid;
      wire [REC_W-1:0] rec_out;
      wire             rec_pop;
      wire             rec_in_ready;

      wire             rec_push = rec_wr_q && (rec_lane_q == g);
      wire             rec_issue = rec_grant && (rec_lane == g);

      // Record credits
      assign rec_room[g] = ({1'b0, rec_count} + {1'b0, inflight_q}) < {1'b0, REC_ROOM};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) inflight_q <= 4'd0;
        else if (clear) inflight_q <= 4'd0;
        else if (rec_issue && !rec_push) inflight_q <= inflight_q + 4'd1;
        else if (rec_push && !rec_issue) inflight_q <= inflight_q - 4'd1;
      end

      qm_fifo_clr #(
          .WIDTH(REC_W),
          .DEPTH(TS_REC_DEPTH)
      ) u_rec (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (clear),
          .in_valid (rec_push),
          .in_ready (rec_in_ready),
          .in_data  (rec_data_q),
          .out_valid(rec_valid),
          .out_ready(rec_pop),
          .out_data (rec_out),
          .count    (rec_count)
      );

      wire        unused_rec_ready = rec_in_ready;

      // Two engines take the binner's records in turn, each with its own ring
      // of 8 slots, so one list waiting for a next pointer does not hold up
      // the following tile.
      reg  [ 1:0] have_q;
      reg  [ 1:0] wait_q;
      reg  [31:0] blk_q                           [0:1];
      reg  [31:0] tail_q                          [0:1];
      reg  [ 6:0] off_q                           [0:1];
      reg  [ 2:0] slot_q                          [0:1];
      reg  [ 3:0] used_q                          [0:1];
      reg         turn_q;
      reg         last_pick_q;
      wire [ 1:0] eng_req;
      wire [ 1:0] eng_last;

      genvar e;
      for (e = 0; e < 2; e = e + 1) begin : gen_engine
        assign eng_last[e] = (blk_q[e] == tail_q[e]);
        assign eng_req[e]  = have_q[e] && !wait_q[e] && (used_q[e] != RING_SLOTS);
      end

      wire pick = eng_req[1] && (!eng_req[0] || !last_pick_q);
      wire is_last = eng_last[pick];

      assign rec_pop = rec_valid && !have_q[turn_q];
      assign lst_req[g] = |eng_req;
      assign lst_addr[g] = {1'b0, blk_q[pick], 7'd0};
      assign lst_tag[g] = {
        off_q[pick], !is_last, is_last, 2'b00, pick, slot_q[pick], g[1:0], TS_RD_LIST
      };

      integer k;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          have_q      <= 2'b00;
          wait_q      <= 2'b00;
          turn_q      <= 1'b0;
          last_pick_q <= 1'b0;
          for (k = 0; k < 2; k = k + 1) begin
            slot_q[k] <= 3'd0;
            used_q[k] <= 4'd0;
          end
        end else if (clear) begin
          have_q      <= 2'b00;
          wait_q      <= 2'b00;
          turn_q      <= 1'b0;
          last_pick_q <= 1'b0;
          for (k = 0; k < 2; k = k + 1) begin
            slot_q[k] <= 3'd0;
            used_q[k] <= 4'd0;
          end
        end else begin
          if (rec_pop) begin
            have_q[turn_q] <= 1'b1;
            turn_q         <= !turn_q;
          end
          if (lst_grant[g]) begin
            slot_q[pick] <= slot_q[pick] + 3'd1;
            last_pick_q  <= pick;
            if (is_last) have_q[pick] <= 1'b0;
            else wait_q[pick] <= 1'b1;
          end
          if (next_wr_q && next_lane_q == g) wait_q[next_eng_q] <= 1'b0;
          for (k = 0; k < 2; k = k + 1) begin
            if (lst_grant[g] && pick == (k == 1) && !lst_free[2*g+k]) used_q[k] <= used_q[k] + 4'd1;
            else if (lst_free[2*g+k] && !(lst_grant[g] && pick == (k == 1)))
              used_q[k] <= used_q[k] - 4'd1;
          end
        end
      end

      // Chain pointers, outside the clear
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (k = 0; k < 2; k = k + 1) begin
            blk_q[k]  <= 32'd0;
            tail_q[k] <= 32'd0;
            off_q[k]  <= 7'd0;
          end
        end else begin
          if (rec_pop) begin
            blk_q[turn_q]  <= rec_out[31:0];
            tail_q[turn_q] <= rec_out[63:32];
            off_q[turn_q]  <= rec_out[70:64];
          end
          if (next_wr_q && next_lane_q == g) blk_q[next_eng_q] <= next_blk_q;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Arbitration: primitive blocks, list blocks, records, then bitmaps
  // ---------------------------------------------------------------------------
  // The later stages of the chain go first. Their reads belong to the tiles
  // nearest the raster, and records for tiles far ahead would otherwise take
  // every free tag.
  reg                ar_valid_q;
  reg  [       39:0] ar_addr_q;
  reg  [        1:0] ar_len_q;
  wire               ar_free = (!ar_valid_q || ts_mf_ar_ready) && tag_in_ready && !clear && !abort;
  wire               pick_prim = prim_req_valid;
  wire               pick_lst = !pick_prim && (lst_req != 4'd0);
  wire               pick_rec = !pick_prim && !pick_lst && rec_req;
  wire               pick_bmp = !pick_prim && !pick_lst && !rec_req && bmp_req_valid;
  wire               ar_load = ar_free && (pick_prim || pick_lst || pick_rec || pick_bmp);
  wire [        1:0] lst_pick = lst_req[0] ? 2'd0 : lst_req[1] ? 2'd1 : lst_req[2] ? 2'd2 : 2'd3;
  reg  [       39:0] pick_addr;
  reg  [        1:0] pick_len;
  reg  [TS_TG_W-1:0] pick_tag;

  always @(*) begin
    if (pick_prim) begin
      pick_addr = prim_req_addr;
      pick_len  = LEN_BLOCK;
      pick_tag  = {9'd0, prim_req_entry, 2'd0, TS_RD_PRIM};
    end else if (pick_lst) begin
      pick_addr = lst_addr[lst_pick];
      pick_len  = LEN_BLOCK;
      pick_tag  = lst_tag[lst_pick];
    end else if (pick_rec) begin
      pick_addr = rec_addr;
      pick_len  = LEN_ONE;
      pick_tag  = {15'd0, rec_lane, TS_RD_REC};
    end else begin
      pick_addr = bmp_req_addr;
      pick_len  = LEN_BLOCK;
      pick_tag  = {17'd0, TS_RD_BMP};
    end
  end

  assign prim_req_ready = ar_free && pick_prim;
  assign bmp_req_ready = ar_free && pick_bmp;
  assign rec_grant = ar_free && pick_rec;
  assign lst_grant = (ar_free && pick_lst) ? (4'd1 << lst_pick) : 4'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_addr_q  <= 40'd0;
      ar_len_q   <= 2'd0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
      ar_addr_q  <= pick_addr;
      ar_len_q   <= pick_len;
    end else if (ts_mf_ar_ready) begin
      ar_valid_q <= 1'b0;
    end
  end

  // A read is outstanding from the cycle its tag is written until its last
  // beat, aborts included, so ts_idle waits for the drain. The bypass puts a
  // tag at the head one cycle after its push, well before its first beat.
  qm_ts_ramq #(
      .WIDTH (TS_TG_W),
      .DEPTH (TS_TAGS),
      .BYPASS(1)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (ar_load),
      .in_ready (tag_in_ready),
      .in_data  (pick_tag),
      .out_valid(tag_valid),
      .out_ready(r_fire && ts_mf_r_last),
      .out_data (head_tag),
      .count    (tag_count)
  );

  assign ts_mf_ar_valid = ar_valid_q;
  assign ts_mf_ar_addr  = ar_addr_q;
  assign ts_mf_ar_len   = ar_len_q;
  assign quiet          = (tag_count == {TS_TAG_CNT_W{1'b0}});

  wire unused_resp = ^ts_mf_r_resp;

endmodule
