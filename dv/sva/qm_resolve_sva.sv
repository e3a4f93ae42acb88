// =============================================================================
// qm_resolve_sva.sv : resolve port handshakes and store queue invariants
// =============================================================================

module qm_resolve_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         ax_abort,
    input logic         ts_rs_valid,
    input logic         ts_rs_ready,
    input logic [ 25:0] ts_rs_data,
    input logic         rs_zs_cmd_valid,
    input logic         rs_zs_cmd_ready,
    input logic [  9:0] rs_zs_cmd_head,
    input logic         rs_ml_ar_valid,
    input logic         rs_ml_ar_ready,
    input logic [ 41:0] rs_ml_ar_head,
    input logic         rs_ms_aw_valid,
    input logic         rs_ms_aw_ready,
    input logic [ 41:0] rs_ms_aw_head,
    input logic         rs_ms_w_valid,
    input logic         rs_ms_w_ready,
    input logic [288:0] rs_ms_w_beat,
    input logic         rs_ts_stores_idle,
    input logic         rs_idle,
    input logic [  1:0] rs_zs_cmd_op,
    input logic [  1:0] rs_zs_cmd_ctx,
    input logic         rs_ts_ctx_ready,
    input logic [  1:0] rs_ts_ctx_ready_ctx,
    input logic         rs_ts_ctx_free,
    input logic [  1:0] rs_ts_ctx_free_ctx,
    input logic         rs_bl_init_valid,
    input logic         rs_bl_init_cslot,
    input logic         rs_bl_rd_valid,
    input logic         rs_bl_rd_cslot,
    input logic [  1:0] slot_free_mask
);

  localparam logic [1:0] ZSOP_READ = 2'd2;

  wire live_n = rst_n && !ax_abort;

  qm_hs_sva #(
      .WIDTH(26)
  ) u_ts_rs (
      .clk  (clk),
      .rst_n(live_n),
      .flush(1'b0),
      .valid(ts_rs_valid),
      .ready(ts_rs_ready),
      .data (ts_rs_data)
  );

  qm_hs_sva #(
      .WIDTH(10)
  ) u_zs_cmd (
      .clk  (clk),
      .rst_n(live_n),
      .flush(1'b0),
      .valid(rs_zs_cmd_valid),
      .ready(rs_zs_cmd_ready),
      .data (rs_zs_cmd_head)
  );

  qm_hs_sva #(
      .WIDTH(42)
  ) u_ml_ar (
      .clk  (clk),
      .rst_n(live_n),
      .flush(1'b0),
      .valid(rs_ml_ar_valid),
      .ready(rs_ml_ar_ready),
      .data (rs_ml_ar_head)
  );

  // Store bursts are completed even through an abort
  qm_hs_sva #(
      .WIDTH(42)
  ) u_ms_aw (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .valid(rs_ms_aw_valid),
      .ready(rs_ms_aw_ready),
      .data (rs_ms_aw_head)
  );

  qm_hs_sva #(
      .WIDTH(289)
  ) u_ms_w (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .valid(rs_ms_w_valid),
      .ready(rs_ms_w_ready),
      .data (rs_ms_w_beat)
  );

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      rs_idle |-> !rs_ms_aw_valid && !rs_ms_w_valid && !rs_ml_ar_valid && rs_ts_stores_idle);

  // ---------------------------------------------------------------------------
  // Slot and context lifetimes
  // ---------------------------------------------------------------------------
  // A slot lives from its init to its release and a context from its ready
  // pulse to its release. An abort ends every life.
  logic [1:0] slot_live_q;
  logic [3:0] ctx_live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || ax_abort) begin
      slot_live_q <= '0;
      ctx_live_q  <= '0;
    end else begin
      slot_live_q <= (slot_live_q & ~slot_free_mask) | (2'(rs_bl_init_valid) << rs_bl_init_cslot);
      ctx_live_q <= (ctx_live_q & ~(4'(rs_ts_ctx_free) << rs_ts_ctx_free_ctx)) |
          (4'(rs_ts_ctx_ready) << rs_ts_ctx_ready_ctx);
    end
  end

  a_slot_read_live :
  assert property (@(posedge clk) disable iff (!live_n)
      rs_bl_rd_valid |-> slot_live_q[rs_bl_rd_cslot] && !slot_free_mask[rs_bl_rd_cslot]);

  a_slot_free_live :
  assert property (@(posedge clk) disable iff (!live_n) (slot_free_mask & ~slot_live_q) == 0);

  a_slot_init_free :
  assert property (@(posedge clk) disable iff (!live_n)
      rs_bl_init_valid |-> !slot_live_q[rs_bl_init_cslot]);

  a_ctx_read_live :
  assert property (@(posedge clk) disable iff (!live_n)
      rs_zs_cmd_valid && rs_zs_cmd_op == ZSOP_READ |-> ctx_live_q[rs_zs_cmd_ctx]);

  a_ctx_prep_free :
  assert property (@(posedge clk) disable iff (!live_n)
      rs_zs_cmd_valid && rs_zs_cmd_op != ZSOP_READ |-> !ctx_live_q[rs_zs_cmd_ctx]);

  a_ctx_free_live :
  assert property (@(posedge clk) disable iff (!live_n)
      rs_ts_ctx_free |-> ctx_live_q[rs_ts_ctx_free_ctx]);

endmodule

// -----------------------------------------------------------------------------
// Store engine invariants
// -----------------------------------------------------------------------------
module qm_resolve_store_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       push0,
    input logic       push1,
    input logic [3:0] row0_count,
    input logic [3:0] row1_count,
    input logic       merge_go,
    input logic       samp_pop,
    input logic       samp_valid,
    input logic       samp_first,
    input logic       zs_pop,
    input logic       zs_valid,
    input logic       zs_first,
    input logic       filler,
    input logic       burst_open,
    input logic [1:0] port_owner,
    input logic       ax_abort,
    input logic       resolve_rd,
    input logic       copy_rd_grant,
    input logic       resolve_busy,
    input logic       resolve_step,
    input logic       samp_busy,
    input logic       samp_step,
    input logic       zs_busy,
    input logic       zs_step,
    input logic       fmt16,
    input logic       take,
    input logic       hand,
    input logic       hand_samp,
    input logic       hand_zs,
    input logic       head_first,
    input logic       samp_tile_last,
    input logic       zs_tile_last,
    input logic       wq_push,
    input logic       wq_in_ready,
    input logic       awq_push,
    input logic       awq_in_ready,
    input logic       w_last_fire,
    input logic [3:0] aw_ahead,
    input logic       b_valid,
    input logic [9:0] b_pending
);

  a_row0_room :
  assert property (@(posedge clk) disable iff (!rst_n) push0 |-> row0_count < 12);
  a_row1_room :
  assert property (@(posedge clk) disable iff (!rst_n) push1 |-> row1_count < 12);
  a_w_room :
  assert property (@(posedge clk) disable iff (!rst_n) wq_push |-> wq_in_ready);
  a_aw_room :
  assert property (@(posedge clk) disable iff (!rst_n) awq_push |-> awq_in_ready);
  a_one_src :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {merge_go, samp_pop, zs_pop, filler}
  ));

  // A burst keeps the store port from its first beat to its last
  localparam logic [1:0] PORT_RESOLVE = 2'd0;
  localparam logic [1:0] PORT_SAMP = 2'd1;
  localparam logic [1:0] PORT_ZS = 2'd2;

  a_port_resolve :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_open && port_owner == PORT_RESOLVE |-> !samp_pop && !zs_pop);
  a_port_samp :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_open && port_owner == PORT_SAMP |-> !merge_go && !zs_pop);
  a_port_zs :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_open && port_owner == PORT_ZS |-> !merge_go && !samp_pop);
  a_samp_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_open && !ax_abort && port_owner == PORT_SAMP |-> samp_valid && !samp_first);
  a_zs_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_open && !ax_abort && port_owner == PORT_ZS |-> zs_valid && !zs_first);
  a_burst_opens :
  assert property (@(posedge clk) disable iff (!rst_n)
      !burst_open |-> (!samp_pop || samp_first) && (!zs_pop || zs_first));

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(resolve_rd && copy_rd_grant));

  // Progress: no engine waits this long without a step. Only cycles in
  // which both the AW and the W queue have room are counted, because AXI
  // bounds neither the B response nor AWREADY and WREADY, which can hold
  // them full. A burst of another engine is pushed only in such a cycle.
  localparam integer PROGRESS_MAX = 16384;
  int resolve_wait, samp_wait, zs_wait;
  wire port_free = awq_in_ready && wq_in_ready;
  wire resolve_stall = resolve_busy && !resolve_step && !ax_abort;
  wire samp_stall = samp_busy && !samp_step && !ax_abort;
  wire zs_stall = zs_busy && !zs_step && !ax_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resolve_wait <= 0;
      samp_wait    <= 0;
      zs_wait      <= 0;
    end else begin
      resolve_wait <= resolve_stall ? resolve_wait + int'(port_free) : 0;
      samp_wait    <= samp_stall ? samp_wait + int'(port_free) : 0;
      zs_wait      <= zs_stall ? zs_wait + int'(port_free) : 0;
    end
  end

  a_resolve_progress :
  assert property (@(posedge clk) disable iff (!rst_n) resolve_wait < PROGRESS_MAX);
  a_samp_progress :
  assert property (@(posedge clk) disable iff (!rst_n) samp_wait < PROGRESS_MAX);
  a_zs_progress :
  assert property (@(posedge clk) disable iff (!rst_n) zs_wait < PROGRESS_MAX);

  // ---------------------------------------------------------------------------
  // Store fairness
  // ---------------------------------------------------------------------------
  // Tiles are numbered in the order the resolve engine takes them. Each copy
  // engine's owed tiles are kept by number, and a tile's end is found by
  // counting its beats.
  localparam int COPY_PASS_MAX = 129;
  int taken, samp_beats, zs_beats;
  int samp_wr, samp_rd, zs_wr, zs_rd;
  int samp_tiles[4], zs_tiles[4];
  int samp_passed, zs_passed;
  wire [10:0] samp_tile_beats = fmt16 ? 11'd1024 : 11'd512;
  wire samp_end = samp_pop && (samp_beats + 1 == int'(samp_tile_beats));
  wire zs_end = zs_pop && (zs_beats + 1 == 512);
  wire other_start_samp = (merge_go && head_first) || (zs_pop && zs_first);
  wire other_start_zs = (merge_go && head_first) || (samp_pop && samp_first);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken <= 0;
      samp_beats <= 0;
      zs_beats <= 0;
      samp_wr <= 0;
      samp_rd <= 0;
      zs_wr <= 0;
      zs_rd <= 0;
    end else if (ax_abort) begin
      samp_beats <= 0;
      zs_beats <= 0;
      samp_rd <= samp_wr;
      zs_rd <= zs_wr;
    end else begin
      if (take) taken <= taken + 1;
      if (hand && hand_samp) begin
        samp_tiles[samp_wr%4] <= taken - 1;
        samp_wr <= samp_wr + 1;
      end
      if (hand && hand_zs) begin
        zs_tiles[zs_wr%4] <= taken - 1;
        zs_wr <= zs_wr + 1;
      end
      if (samp_pop) samp_beats <= samp_end ? 0 : samp_beats + 1;
      if (samp_end) samp_rd <= samp_rd + 1;
      if (zs_pop) zs_beats <= zs_end ? 0 : zs_beats + 1;
      if (zs_end) zs_rd <= zs_rd + 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      samp_passed <= 0;
      zs_passed   <= 0;
    end else begin
      samp_passed <= (samp_valid && samp_first && !samp_pop && !ax_abort) ?
          samp_passed + int'(other_start_samp) : 0;
      zs_passed <= (zs_valid && zs_first && !zs_pop && !ax_abort) ?
          zs_passed + int'(other_start_zs) : 0;
    end
  end

  a_samp_tile_end :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort) samp_pop |-> samp_tile_last == samp_end);
  a_zs_tile_end :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort) zs_pop |-> zs_tile_last == zs_end);

  // A tile is taken only when no copy of a tile two or more places earlier is owed
  a_copy_window :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort)
      take |-> (samp_rd == samp_wr || samp_tiles[samp_rd%4] >= taken - 1) &&
               (zs_rd == zs_wr || zs_tiles[zs_rd%4] >= taken - 1));
  a_copy_owed :
  assert property (@(posedge clk) disable iff (!rst_n) samp_wr - samp_rd <= 3 && zs_wr - zs_rd <= 3);

  // A whole copy burst is passed by at most the resolved bursts of two
  // tiles and one burst of the other copy kind
  a_samp_pass :
  assert property (@(posedge clk) disable iff (!rst_n) samp_passed <= COPY_PASS_MAX);
  a_zs_pass :
  assert property (@(posedge clk) disable iff (!rst_n) zs_passed <= COPY_PASS_MAX);

  a_w_behind :
  assert property (@(posedge clk) disable iff (!rst_n) w_last_fire |-> aw_ahead != 0);
  a_b_owed :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> b_pending != 0);

endmodule

// -----------------------------------------------------------------------------
// Copy engine invariants
// -----------------------------------------------------------------------------
module qm_resolve_copy_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        ax_abort,
    input logic        hand_valid,
    input logic        hand_ready,
    input logic [20:0] hand_data,
    input logic        samp_push,
    input logic        cq_in_ready,
    input logic        rd_grant,
    input logic        sv_p1,
    input logic        ctx_done,
    input logic [ 6:0] zsent,
    input logic [ 6:0] zdata,
    input logic        free_valid,
    input logic        sampling
);

  wire live_n = rst_n && !ax_abort;

  qm_hs_sva #(
      .WIDTH(21)
  ) u_hand (
      .clk  (clk),
      .rst_n(live_n),
      .flush(1'b0),
      .valid(hand_valid),
      .ready(hand_ready),
      .data (hand_data)
  );

  a_cq_room :
  assert property (@(posedge clk) disable iff (!rst_n) samp_push |-> cq_in_ready);
  a_read_apart :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant |-> !sv_p1);
  a_read_sampling :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant |-> sampling);

  // The context is released only with the last of its 64 stamps
  a_ctx_last :
  assert property (@(posedge clk) disable iff (!live_n) ctx_done |-> zsent == 64 && zdata == 63);

  // The slot is released once, after the last read
  a_free_once :
  assert property (@(posedge clk) disable iff (!live_n) free_valid |=> !free_valid);

endmodule
