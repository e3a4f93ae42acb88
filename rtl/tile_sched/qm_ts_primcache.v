// =============================================================================
// qm_ts_primcache.v : primitive block cache and triangle assembly
// =============================================================================

// Layout block boundary
(* keep_hierarchy *)
module qm_ts_primcache (
    clk,
    rst_n,
    clear,
    inval,
    ax_cfg_prim_base,
    in_valid,
    in_ready,
    in_data,
    req_valid,
    req_ready,
    req_addr,
    req_entry,
    wr_en,
    wr_entry,
    wr_beat,
    wr_data,
    out_valid,
    out_ready,
    out_data,
    empty
);

  // Shared and unit definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../tile_sched/qm_tile_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire inval;
  input wire [QM_INSTS*QM_ADDR_W-1:0] ax_cfg_prim_base;
  input wire in_valid;
  output wire in_ready;
  input wire [TS_MI_W-1:0] in_data;
  output wire req_valid;
  input wire req_ready;
  output wire [QM_ADDR_W-1:0] req_addr;
  output wire [TS_PC_W-1:0] req_entry;
  input wire wr_en;
  input wire [TS_PC_W-1:0] wr_entry;
  input wire [TS_BEAT_W-1:0] wr_beat;
  input wire [QM_DATA_W-1:0] wr_data;
  output wire out_valid;
  input wire out_ready;
  output wire [QM_PR_W-1:0] out_data;
  output wire empty;

  localparam integer TAG_W = 2 + QM_REF_W - QM_REF_SLOT_W;
  localparam integer REFS_W = 8;
  localparam integer PEND_DEPTH = 128;
  localparam integer PEND_W = TS_MI_W + TS_PC_W;
  localparam integer REQ_W = QM_ADDR_W + TS_PC_W;
  localparam integer OUT_DEPTH = 4;
  localparam [2:0] OUT_ROOM = 3'd4;
  localparam [1:0] LAST_BEAT = 2'd3;
  localparam integer TRI_LSB = 32;
  localparam integer VTX_LSB = 288;
  localparam integer FLUSH_COPIES = 8;
  localparam integer FLUSH_SPAN = TS_PC_ENTRIES / FLUSH_COPIES;

  // ---------------------------------------------------------------------------
  // Input register with the block address
  // ---------------------------------------------------------------------------
  reg                pre_valid_q;
  reg  [TS_MI_W-1:0] pre_q;
  reg  [       39:0] pre_addr_q;
  wire               look_go;

  wire [        1:0] in_bin = in_data[TS_MI_BIN_LSB+:2];
  wire [       28:0] in_block = in_data[TS_MI_REF_LSB+QM_REF_SLOT_W+:29];
  wire [       39:0] in_base = ax_cfg_prim_base[in_bin*QM_ADDR_W+:QM_ADDR_W];
  wire [       39:0] in_addr = in_base + {4'd0, in_block, 7'd0};

  assign in_ready = !pre_valid_q || look_go;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pre_valid_q <= 1'b0;
    else if (clear) pre_valid_q <= 1'b0;
    else if (in_ready) pre_valid_q <= in_valid;
  end

  always @(posedge clk) begin
    if (in_ready && in_valid) begin
      pre_q      <= in_data;
      pre_addr_q <= in_addr;
    end
  end

  // ---------------------------------------------------------------------------
  // Tags, data-valid bits and pin counts
  // ---------------------------------------------------------------------------
  reg [TAG_W-1:0] tag_q[0:TS_PC_ENTRIES-1];
  wire [TS_PC_ENTRIES-1:0] tag_ok_q;
  wire [TS_PC_ENTRIES-1:0] data_ok_q;
  wire [REFS_W-1:0] refs_q[0:TS_PC_ENTRIES-1];
  reg [TS_PC_W-1:0] rr_q;

  wire [2:0] pre_kind = pre_q[TS_MI_KND_LSB+:3];
  wire pre_tri = (pre_kind == QM_KIND_TRI);
  wire [TAG_W-1:0] pre_tag = {pre_q[TS_MI_BIN_LSB+:2], pre_q[TS_MI_REF_LSB+QM_REF_SLOT_W+:29]};

  reg [TS_PC_ENTRIES-1:0] hit_vec;
  reg [TS_PC_ENTRIES-1:0] free_vec;
  integer e;
  always @(*) begin
    for (e = 0; e < TS_PC_ENTRIES; e = e + 1) begin
      hit_vec[e]  = tag_ok_q[e] && (tag_q[e] == pre_tag);
      free_vec[e] = (refs_q[e] == {REFS_W{1'b0}});
    end
  end

  function automatic [TS_PC_W-1:0] first_one(input [TS_PC_ENTRIES-1:0] vec);
    integer n;
    begin
      first_one = {TS_PC_W{1'b0}};
      for (n = TS_PC_ENTRIES - 1; n >= 0; n = n - 1) begin
        if (vec[n]) first_one = n[TS_PC_W-1:0];
      end
    end
  endfunction

  function automatic [TS_PC_ENTRIES-1:0] rotate(input [TS_PC_ENTRIES-1:0] vec,
                                                input [TS_PC_W-1:0] amount);
    integer n;
    reg [TS_PC_W-1:0] src;
    begin
      for (n = 0; n < TS_PC_ENTRIES; n = n + 1) begin
        src       = n[TS_PC_W-1:0] + amount;
        rotate[n] = vec[src];
      end
    end
  endfunction

  // Round-robin victim search
  wire [TS_PC_ENTRIES-1:0] free_rot = rotate(free_vec, rr_q);
  wire [      TS_PC_W-1:0] hit_idx = first_one(hit_vec);
  wire [      TS_PC_W-1:0] vic_idx = first_one(free_rot) + rr_q;
  wire                     hit = |hit_vec;
  wire                     vic_ok = |free_vec;

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------
  wire                     pend_in_ready;
  wire                     req_in_ready;
  wire                     miss_go = pre_tri && !hit && vic_ok && req_in_ready;
  wire [      TS_PC_W-1:0] look_idx = hit ? hit_idx : vic_idx;
  wire                     pend_out_valid;
  wire [       PEND_W-1:0] pend_out;
  wire                     pend_pop;
  wire [      TS_PC_W-1:0] pop_idx = pend_out[TS_MI_W+:TS_PC_W];
  wire                     pop_tri = pend_pop && (pend_out[TS_MI_KND_LSB+:3] == QM_KIND_TRI);

  assign look_go = pre_valid_q && pend_in_ready && (!pre_tri || hit || miss_go);

  // ---------------------------------------------------------------------------
  // Block write, registered
  // ---------------------------------------------------------------------------
  // The write enable is decoded from the head tag in the cycle of the beat,
  // so every beat is taken into flops here and written one cycle later.
  reg          blk_wr_q;
  reg  [  5:0] blk_entry_q;
  reg  [  1:0] blk_beat_q;
  reg  [255:0] blk_data_q;
  wire         blk_done = blk_wr_q && (blk_beat_q == LAST_BEAT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) blk_wr_q <= 1'b0;
    else blk_wr_q <= wr_en;
  end

  always @(posedge clk) begin
    blk_entry_q <= wr_entry;
    blk_beat_q  <= wr_beat;
    blk_data_q  <= wr_data;
  end

  // ---------------------------------------------------------------------------
  // Clear and invalidate, one registered copy per eight entries
  // ---------------------------------------------------------------------------
  // Both reach about 640 flops, so they act one cycle late from kept copies.
  // Nothing is looked up, requested or written in that cycle, because the
  // input register and the queues are cleared by clear itself, and the
  // render phase has fetched nothing yet when inval pulses.
  wire [FLUSH_COPIES-1:0] flush_q;

  genvar f;
  generate
    for (f = 0; f < FLUSH_COPIES; f = f + 1) begin : gen_flush
      reg copy_q;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) copy_q <= 1'b0;
        else copy_q <= clear || inval;
      end

      assign flush_q[f] = copy_q;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Unpin, registered
  // ---------------------------------------------------------------------------
  // The pop decision reads the data-valid bit of the head entry, so the pin
  // count is reduced one cycle later. An entry stays pinned for that cycle
  // and is at worst passed over once by the victim search.
  reg               unpin_q;
  reg [TS_PC_W-1:0] unpin_idx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) unpin_q <= 1'b0;
    else unpin_q <= pop_tri;
  end

  always @(posedge clk) begin
    unpin_idx_q <= pop_idx;
  end

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  genvar en;
  generate
    for (en = 0; en < TS_PC_ENTRIES; en = en + 1) begin : gen_entry
      wire flush = flush_q[en/FLUSH_SPAN];
      wire take = look_go && pre_tri && (look_idx == en[TS_PC_W-1:0]);
      wire fill = look_go && miss_go && (vic_idx == en[TS_PC_W-1:0]);
      wire drop = unpin_q && (unpin_idx_q == en[TS_PC_W-1:0]);
      wire arrive = blk_done && (blk_entry_q == en[5:0]);
      reg tag_ok;
      reg data_ok;
      reg [REFS_W-1:0] refs;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tag_ok  <= 1'b0;
          data_ok <= 1'b0;
          refs    <= {REFS_W{1'b0}};
        end else if (flush) begin
          tag_ok  <= 1'b0;
          data_ok <= 1'b0;
          refs    <= {REFS_W{1'b0}};
        end else begin
          if (take && !drop) refs <= refs + 1'b1;
          else if (drop && !take) refs <= refs - 1'b1;

          if (fill) begin
            tag_ok  <= 1'b1;
            data_ok <= 1'b0;
          end else if (arrive) begin
            data_ok <= 1'b1;
          end
        end
      end

      assign tag_ok_q[en]  = tag_ok;
      assign data_ok_q[en] = data_ok;
      assign refs_q[en]    = refs;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rr_q <= {TS_PC_W{1'b0}};
    else if (look_go && miss_go) rr_q <= vic_idx + 1'b1;
  end

  // Tags stay out of the clear, which would otherwise reach every tag flop.
  // An entry is only compared while its tag_ok_q bit is set.
  integer t;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (t = 0; t < TS_PC_ENTRIES; t = t + 1) tag_q[t] <= {TAG_W{1'b0}};
    end else if (look_go && miss_go) begin
      tag_q[vic_idx] <= pre_tag;
    end
  end

  wire [2:0] unused_req_count;

  qm_fifo_clr #(
      .WIDTH(REQ_W),
      .DEPTH(4)
  ) u_req (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (look_go && miss_go),
      .in_ready (req_in_ready),
      .in_data  ({vic_idx, pre_addr_q}),
      .out_valid(req_valid),
      .out_ready(req_ready),
      .out_data ({req_entry, req_addr}),
      .count    (unused_req_count)
  );

  wire [7:0] pend_count;

  qm_ts_ramq #(
      .WIDTH(PEND_W),
      .DEPTH(PEND_DEPTH)
  ) u_pend (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (look_go),
      .in_ready (pend_in_ready),
      .in_data  ({look_idx, pre_q}),
      .out_valid(pend_out_valid),
      .out_ready(pend_pop),
      .out_data (pend_out),
      .count    (pend_count)
  );

  // ---------------------------------------------------------------------------
  // Block data, one 1024-bit word per entry
  // ---------------------------------------------------------------------------
  wire [ TS_BLK_BITS-1:0] blk;

  // ---------------------------------------------------------------------------
  // Write mask, one flop per 16 bits
  // ---------------------------------------------------------------------------
  wire [TS_MASK_GRPS-1:0] col_mask;

  qm_ts_beat_mask #(
      .GROUPS(TS_MASK_GRPS)
  ) u_beat_mask (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_beat(wr_beat),
      .wr_mask(col_mask)
  );

  qm_ram_1r1w #(
      .DEPTH (TS_PC_ENTRIES),
      .WIDTH (TS_BLK_BITS),
      .MASK_W(TS_MASK_GRPS)
  ) u_blocks (
      .clk    (clk),
      .wr_en  (blk_wr_q),
      .wr_addr(blk_entry_q),
      .wr_data({4{blk_data_q}}),
      .wr_mask(col_mask),
      .rd_en  (pop_tri),
      .rd_addr(pop_idx),
      .rd_data(blk)
  );

  // ---------------------------------------------------------------------------
  // Assembly
  // ---------------------------------------------------------------------------
  reg                asm_valid_q;
  reg  [TS_MI_W-1:0] asm_q;
  wire [        2:0] out_count;
  wire               out_in_ready;

  wire               head_tri = (pend_out[TS_MI_KND_LSB+:3] == QM_KIND_TRI);
  wire               out_room = (out_count + {2'd0, asm_valid_q}) < OUT_ROOM;
  assign pend_pop = pend_out_valid && out_room && (!head_tri || data_ok_q[pop_idx]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) asm_valid_q <= 1'b0;
    else if (clear) asm_valid_q <= 1'b0;
    else asm_valid_q <= pend_pop;
  end

  always @(posedge clk) begin
    if (pend_pop) asm_q <= pend_out[TS_MI_W-1:0];
  end

  wire [ 2:0] asm_kind = asm_q[TS_MI_KND_LSB+:3];
  wire [31:0] asm_ref = asm_q[TS_MI_REF_LSB+:32];
  wire [ 7:0] asm_tx = asm_q[TS_MI_TX_LSB+:8];
  wire [ 7:0] asm_ty = asm_q[TS_MI_TY_LSB+:8];
  wire [31:0] tri_word = blk[TRI_LSB+32*asm_ref[QM_REF_SLOT_W-1:0]+:32];
  wire [ 3:0] vi0 = tri_word[12:9];
  wire [ 3:0] vi1 = tri_word[16:13];
  wire [ 3:0] vi2 = tri_word[20:17];
  wire        is_tri = (asm_kind == QM_KIND_TRI);
  wire [71:0] vertex                                                    [0:15];

  // Indices 10 to 15 name no vertex and read as zero.
  genvar v;
  generate
    for (v = 0; v < 16; v = v + 1) begin : gen_vertex
      if (v < 10) begin : gen_used
        assign vertex[v] = blk[VTX_LSB+72*v+:72];
      end else begin : gen_none
        assign vertex[v] = 72'd0;
      end
    end
  endgenerate
  wire [QM_PR_W-1:0] rec;

  assign rec[QM_PR_KIND_LSB+:3]  = asm_kind;
  assign rec[QM_PR_V0_LSB+:72]   = is_tri ? vertex[vi0] : 72'd0;
  assign rec[QM_PR_V1_LSB+:72]   = is_tri ? vertex[vi1] : 72'd0;
  assign rec[QM_PR_V2_LSB+:72]   = is_tri ? vertex[vi2] : 72'd0;
  assign rec[QM_PR_SEQ_LSB+:32]  = asm_q[TS_MI_SEQ_LSB+:32];
  assign rec[QM_PR_STATE_LSB+:8] = is_tri ? tri_word[7:0] : 8'd0;
  assign rec[QM_PR_FRONT_LSB]    = is_tri && tri_word[8];
  assign rec[QM_PR_REF_LSB+:32]  = asm_ref;
  assign rec[QM_PR_TX0_LSB+:8]   = asm_tx;
  assign rec[QM_PR_TY0_LSB+:8]   = asm_ty;
  assign rec[QM_PR_TX1_LSB+:8]   = asm_tx;
  assign rec[QM_PR_TY1_LSB+:8]   = asm_ty;
  assign rec[QM_PR_CTX_LSB+:2]   = 2'd0;
  assign rec[QM_PR_TX_LSB+:8]    = asm_tx;
  assign rec[QM_PR_TY_LSB+:8]    = asm_ty;
  assign rec[QM_PR_FLAGS_LSB+:8] = is_tri ? 8'd0 : asm_q[TS_MI_FLG_LSB+:8];

  qm_fifo_clr #(
      .WIDTH(QM_PR_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (asm_valid_q),
      .in_ready (out_in_ready),
      .in_data  (rec),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (out_count)
  );

  // The room check at the pending queue's head keeps the output queue from
  // overflowing, so its ready is not needed here.
  wire unused_out_ready = out_in_ready;
  wire unused_fields = ^{asm_q[TS_MI_BIN_LSB+:2], tri_word[31:21]};

  assign empty = !pre_valid_q && (pend_count == 8'd0) && !asm_valid_q && !out_valid;

endmodule
