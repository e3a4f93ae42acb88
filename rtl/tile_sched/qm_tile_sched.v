// =============================================================================
// qm_tile_sched.v : tile scheduler, list fetch and phase control
// =============================================================================

module qm_tile_sched (
    clk,
    rst_n,
    ax_cfg_width,
    ax_cfg_height,
    ax_cfg_flags,
    ax_cfg_insts,
    ax_cfg_inst,
    ax_cfg_window,
    ax_cfg_prim_base,
    ax_cfg_rec_base,
    ax_cfg_bmp_base,
    ax_job_start,
    ax_abort,
    ax_abort_shown,
    ax_owe,
    ax_tag,
    ts_ax_oom,
    ts_ax_abort,
    ts_ax_done,
    ts_ax_phase,
    ts_idle,
    sb_out,
    sb_in,
    ts_pi_limit,
    ts_pi_freeze,
    ts_pi_cut_valid,
    ts_pi_cut,
    ts_pi_resume,
    pi_ts_cutp,
    pi_ts_winp,
    pi_ts_frozen,
    pi_ts_ended,
    lw_ts_stop_req,
    pw_ts_stop_req,
    lw_ts_oom,
    pw_ts_oom,
    lw_ts_flushed,
    ts_bin_release,
    ts_su_render,
    ts_su_valid,
    ts_su_ready,
    ts_su_data,
    ts_rs_valid,
    ts_rs_ready,
    ts_rs_data,
    rs_ts_ctx_ready,
    rs_ts_ctx_ready_ctx,
    rs_ts_ctx_free,
    rs_ts_ctx_free_ctx,
    rs_ts_stores_idle,
    ts_mf_ar_valid,
    ts_mf_ar_ready,
    ts_mf_ar_addr,
    ts_mf_ar_len,
    ts_mf_r_valid,
    ts_mf_r_ready,
    ts_mf_r_data,
    ts_mf_r_last,
    ts_mf_r_resp
);

  // Shared and unit definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../tile_sched/qm_tile_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [QM_PCOORD_W-1:0] ax_cfg_width;
  input wire [QM_PCOORD_W-1:0] ax_cfg_height;
  input wire [QM_PR_FLAGS_W-1:0] ax_cfg_flags;
  input wire [QM_INSTS_W-1:0] ax_cfg_insts;
  input wire [QM_INST_W-1:0] ax_cfg_inst;
  input wire [QM_SEQ_W-1:0] ax_cfg_window;
  input wire [QM_INSTS*QM_ADDR_W-1:0] ax_cfg_prim_base;
  input wire [QM_INSTS*QM_ADDR_W-1:0] ax_cfg_rec_base;
  input wire [QM_INSTS*QM_ADDR_W-1:0] ax_cfg_bmp_base;
  input wire ax_job_start;
  input wire ax_abort;
  input wire ax_abort_shown;
  input wire [QM_INSTS-1:0] ax_owe;
  input wire [QM_JOB_TAG_W-1:0] ax_tag;
  output wire ts_ax_oom;
  output wire ts_ax_abort;
  output wire ts_ax_done;
  output wire [TS_PH_W-1:0] ts_ax_phase;
  output wire ts_idle;
  output wire [QM_SB_W-1:0] sb_out;
  input wire [QM_INSTS*QM_SB_W-1:0] sb_in;
  output wire [QM_SEQ_W-1:0] ts_pi_limit;
  output wire ts_pi_freeze;
  output wire ts_pi_cut_valid;
  output wire [QM_SEQ_W-1:0] ts_pi_cut;
  output wire ts_pi_resume;
  input wire [QM_SEQ_W-1:0] pi_ts_cutp;
  input wire [QM_SEQ_W-1:0] pi_ts_winp;
  input wire pi_ts_frozen;
  input wire pi_ts_ended;
  input wire lw_ts_stop_req;
  input wire pw_ts_stop_req;
  input wire lw_ts_oom;
  input wire pw_ts_oom;
  input wire lw_ts_flushed;
  output wire ts_bin_release;
  output wire ts_su_render;
  output wire ts_su_valid;
  input wire ts_su_ready;
  output wire [QM_PR_W-1:0] ts_su_data;
  output wire ts_rs_valid;
  input wire ts_rs_ready;
  output wire [QM_TC_W-1:0] ts_rs_data;
  input wire rs_ts_ctx_ready;
  input wire [QM_CTX_W-1:0] rs_ts_ctx_ready_ctx;
  input wire rs_ts_ctx_free;
  input wire [QM_CTX_W-1:0] rs_ts_ctx_free_ctx;
  input wire rs_ts_stores_idle;
  output wire ts_mf_ar_valid;
  input wire ts_mf_ar_ready;
  output wire [QM_ADDR_W-1:0] ts_mf_ar_addr;
  output wire [QM_LEN_W-1:0] ts_mf_ar_len;
  input wire ts_mf_r_valid;
  output wire ts_mf_r_ready;
  input wire [QM_DATA_W-1:0] ts_mf_r_data;
  input wire ts_mf_r_last;
  input wire [QM_RESP_W-1:0] ts_mf_r_resp;

  localparam integer FETCH_TILES = 16;
  localparam integer AHEAD_TILES = 128;
  localparam integer AHEAD_CNT_W = 8;

  localparam integer CLR_TOP = 0;
  localparam integer CLR_FETCH = 1;
  localparam integer CLR_DECODE = 2;
  localparam integer CLR_MERGE = 6;
  localparam integer CLR_PRIM = 7;
  localparam integer CLR_CTX = 8;
  localparam integer CLR_COPIES = 9;

  // ---------------------------------------------------------------------------
  // Abort clear, one registered copy per block
  // ---------------------------------------------------------------------------
  // The clear reaches about 2,000 flops, so every block takes its own copy,
  // kept apart in synthesis, one cycle after ax_abort. The fetch arbiter and
  // the read router also take ax_abort itself, so no read is issued or
  // written once it is asserted.
  wire [CLR_COPIES-1:0] clear_q;

  genvar n;
  generate
    for (n = 0; n < CLR_COPIES; n = n + 1) begin : gen_clear
      reg copy_q;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) copy_q <= 1'b0;
        else copy_q <= ax_abort;
      end

      assign clear_q[n] = copy_q;
    end
  endgenerate

  wire clear = clear_q[CLR_TOP];

  // ---------------------------------------------------------------------------
  // Phase controller and sideband
  // ---------------------------------------------------------------------------
  wire render_start;
  wire render_partial;
  wire render_done;

  qm_ts_phase u_phase (
      .clk            (clk),
      .rst_n          (rst_n),
      .ax_cfg_insts   (ax_cfg_insts),
      .ax_cfg_window  (ax_cfg_window),
      .ax_job_start   (ax_job_start),
      .ax_abort       (ax_abort),
      .ax_abort_shown (ax_abort_shown),
      .ax_owe         (ax_owe),
      .ax_tag         (ax_tag),
      .sb_out         (sb_out),
      .sb_in          (sb_in),
      .ts_pi_limit    (ts_pi_limit),
      .ts_pi_freeze   (ts_pi_freeze),
      .ts_pi_cut_valid(ts_pi_cut_valid),
      .ts_pi_cut      (ts_pi_cut),
      .ts_pi_resume   (ts_pi_resume),
      .pi_ts_cutp     (pi_ts_cutp),
      .pi_ts_winp     (pi_ts_winp),
      .pi_ts_frozen   (pi_ts_frozen),
      .pi_ts_ended    (pi_ts_ended),
      .lw_ts_stop_req (lw_ts_stop_req),
      .pw_ts_stop_req (pw_ts_stop_req),
      .lw_ts_oom      (lw_ts_oom),
      .pw_ts_oom      (pw_ts_oom),
      .lw_ts_flushed  (lw_ts_flushed),
      .ts_bin_release (ts_bin_release),
      .ts_su_render   (ts_su_render),
      .ts_ax_oom      (ts_ax_oom),
      .ts_ax_abort    (ts_ax_abort),
      .ts_ax_done     (ts_ax_done),
      .ts_ax_phase    (ts_ax_phase),
      .render_start   (render_start),
      .render_partial (render_partial),
      .render_done    (render_done)
  );

  // ---------------------------------------------------------------------------
  // Tile order
  // ---------------------------------------------------------------------------
  wire               bmp_req_valid;
  wire               bmp_req_ready;
  wire [       39:0] bmp_req_addr;
  wire               bmp_wr_valid;
  wire [      255:0] fetch_wr_data;
  wire               scan_valid;
  wire               scan_ready;
  wire [TS_TL_W-1:0] scan_tile;
  wire               scan_done;

  qm_ts_order u_order (
      .clk            (clk),
      .rst_n          (rst_n),
      .ax_job_start   (ax_job_start),
      .ax_abort       (ax_abort),
      .ax_cfg_insts   (ax_cfg_insts),
      .ax_cfg_inst    (ax_cfg_inst),
      .ax_cfg_width   (ax_cfg_width),
      .ax_cfg_height  (ax_cfg_height),
      .ax_cfg_flags   (ax_cfg_flags),
      .ax_cfg_bmp_base(ax_cfg_bmp_base),
      .render_start   (render_start),
      .render_partial (render_partial),
      .bmp_req_valid  (bmp_req_valid),
      .bmp_req_ready  (bmp_req_ready),
      .bmp_req_addr   (bmp_req_addr),
      .bmp_wr_valid   (bmp_wr_valid),
      .bmp_wr_data    (fetch_wr_data),
      .tile_valid     (scan_valid),
      .tile_ready     (scan_ready),
      .tile_data      (scan_tile),
      .scan_done      (scan_done)
  );

  // Every tile goes to both the fetch chain and the command queue. The
  // command queue holds every tile between the scan and its context, so it
  // sets how far the fetch can run ahead of the raster.
  wire                   fq_in_ready;
  wire                   fq_valid;
  wire                   fq_ready;
  wire [    TS_TL_W-1:0] fq_tile;
  wire [            4:0] fq_count;
  wire                   cq_in_ready;
  wire                   cq_valid;
  wire                   cq_ready;
  wire [    TS_TL_W-1:0] cq_tile;
  wire [AHEAD_CNT_W-1:0] cq_count;

  assign scan_ready = fq_in_ready && cq_in_ready;

  qm_fifo_clr #(
      .WIDTH(TS_TL_W),
      .DEPTH(FETCH_TILES)
  ) u_fetch_tiles (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (scan_valid && scan_ready),
      .in_ready (fq_in_ready),
      .in_data  (scan_tile),
      .out_valid(fq_valid),
      .out_ready(fq_ready),
      .out_data (fq_tile),
      .count    (fq_count)
  );

  qm_ts_ramq #(
      .WIDTH (TS_TL_W),
      .DEPTH (AHEAD_TILES),
      .BYPASS(1)
  ) u_cmd_tiles (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (scan_valid && scan_ready),
      .in_ready (cq_in_ready),
      .in_data  (scan_tile),
      .out_valid(cq_valid),
      .out_ready(cq_ready),
      .out_data (cq_tile),
      .count    (cq_count)
  );

  // ---------------------------------------------------------------------------
  // Fetch port, records and list blocks
  // ---------------------------------------------------------------------------
  wire                   rq_in_valid;
  wire                   rq_in_ready;
  wire [    TS_TL_W-1:0] rq_in_tile;
  wire [AHEAD_CNT_W-1:0] rq_count;
  wire                   mtile_valid;
  wire                   mtile_ready;
  wire [    TS_TL_W-1:0] mtile;
  wire                   prim_req_valid;
  wire                   prim_req_ready;
  wire [           39:0] prim_req_addr;
  wire [    TS_PC_W-1:0] prim_req_entry;
  wire                   prim_wr_en;
  wire [    TS_PC_W-1:0] prim_wr_entry;
  wire [            1:0] prim_wr_beat;
  wire [            3:0] lst_wr_en;
  wire [            3:0] lst_wr_slot;
  wire [            1:0] lst_wr_beat;
  wire                   lst_wr_last;
  wire [            6:0] lst_wr_off;
  wire [            7:0] lst_free;
  wire                   quiet;

  qm_ts_fetch u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear_q[CLR_FETCH]),
      .abort          (ax_abort),
      .restart        (render_start),
      .lane_step      (ax_cfg_insts[TS_LANE_W-1:0]),
      .ax_cfg_rec_base(ax_cfg_rec_base),
      .tile_valid     (fq_valid),
      .tile_ready     (fq_ready),
      .tile_data      (fq_tile),
      .mtile_valid    (rq_in_valid),
      .mtile_ready    (rq_in_ready),
      .mtile_data     (rq_in_tile),
      .bmp_req_valid  (bmp_req_valid),
      .bmp_req_ready  (bmp_req_ready),
      .bmp_req_addr   (bmp_req_addr),
      .prim_req_valid (prim_req_valid),
      .prim_req_ready (prim_req_ready),
      .prim_req_addr  (prim_req_addr),
      .prim_req_entry (prim_req_entry),
      .ts_mf_ar_valid (ts_mf_ar_valid),
      .ts_mf_ar_ready (ts_mf_ar_ready),
      .ts_mf_ar_addr  (ts_mf_ar_addr),
      .ts_mf_ar_len   (ts_mf_ar_len),
      .ts_mf_r_valid  (ts_mf_r_valid),
      .ts_mf_r_ready  (ts_mf_r_ready),
      .ts_mf_r_data   (ts_mf_r_data),
      .ts_mf_r_last   (ts_mf_r_last),
      .ts_mf_r_resp   (ts_mf_r_resp),
      .bmp_wr_valid   (bmp_wr_valid),
      .prim_wr_en     (prim_wr_en),
      .prim_wr_entry  (prim_wr_entry),
      .prim_wr_beat   (prim_wr_beat),
      .lst_wr_en      (lst_wr_en),
      .lst_wr_slot    (lst_wr_slot),
      .lst_wr_beat    (lst_wr_beat),
      .lst_wr_last    (lst_wr_last),
      .lst_wr_off     (lst_wr_off),
      .wr_data        (fetch_wr_data),
      .lst_free       (lst_free),
      .quiet          (quiet)
  );

  // Requested tiles awaiting merge
  qm_ts_ramq #(
      .WIDTH (TS_TL_W),
      .DEPTH (AHEAD_TILES),
      .BYPASS(1)
  ) u_merge_tiles (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (rq_in_valid),
      .in_ready (rq_in_ready),
      .in_data  (rq_in_tile),
      .out_valid(mtile_valid),
      .out_ready(mtile_ready),
      .out_data (mtile),
      .count    (rq_count)
  );

  // ---------------------------------------------------------------------------
  // List decode, one block per two binners
  // ---------------------------------------------------------------------------
  wire [          3:0] ent_valid;
  wire [          3:0] ent_ready;
  wire [4*TS_EN_W-1:0] ent_data;

  genvar g;
  generate
    for (g = 0; g < QM_INSTS / 2; g = g + 1) begin : gen_lists
      qm_ts_lists u_lists (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (clear_q[CLR_DECODE+2*g+:2]),
          .wr_en    (lst_wr_en[2*g+:2]),
          .wr_slot  (lst_wr_slot),
          .wr_beat  (lst_wr_beat),
          .wr_data  (fetch_wr_data),
          .wr_last  (lst_wr_last),
          .wr_off   (lst_wr_off),
          .slot_free(lst_free[4*g+:4]),
          .out_valid(ent_valid[2*g+:2]),
          .out_ready(ent_ready[2*g+:2]),
          .out_data (ent_data[2*g*TS_EN_W+:2*TS_EN_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Merge, primitive blocks and output
  // ---------------------------------------------------------------------------
  wire               mi_valid;
  wire               mi_ready;
  wire [TS_MI_W-1:0] mi;
  wire               pr_valid;
  wire               pr_ready;
  wire [QM_PR_W-1:0] pr;
  wire               pc_empty;
  wire               all_free;

  qm_ts_merge u_merge (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear_q[CLR_MERGE]),
      .restart   (render_start),
      .lane_step (ax_cfg_insts[TS_LANE_W-1:0]),
      .tile_valid(mtile_valid),
      .tile_ready(mtile_ready),
      .tile_data (mtile),
      .ent_valid (ent_valid),
      .ent_ready (ent_ready),
      .ent_data  (ent_data),
      .out_valid (mi_valid),
      .out_ready (mi_ready),
      .out_data  (mi)
  );

  qm_ts_primcache u_primcache (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear_q[CLR_PRIM]),
      .inval           (render_start),
      .ax_cfg_prim_base(ax_cfg_prim_base),
      .in_valid        (mi_valid),
      .in_ready        (mi_ready),
      .in_data         (mi),
      .req_valid       (prim_req_valid),
      .req_ready       (prim_req_ready),
      .req_addr        (prim_req_addr),
      .req_entry       (prim_req_entry),
      .wr_en           (prim_wr_en),
      .wr_entry        (prim_wr_entry),
      .wr_beat         (prim_wr_beat),
      .wr_data         (fetch_wr_data),
      .out_valid       (pr_valid),
      .out_ready       (pr_ready),
      .out_data        (pr),
      .empty           (pc_empty)
  );

  qm_ts_ctx u_ctx (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (clear_q[CLR_CTX]),
      .cmd_valid          (cq_valid),
      .cmd_ready          (cq_ready),
      .cmd_data           (cq_tile[TS_TL_FLG_LSB+8-1:0]),
      .ts_rs_valid        (ts_rs_valid),
      .ts_rs_ready        (ts_rs_ready),
      .ts_rs_data         (ts_rs_data),
      .rs_ts_ctx_ready    (rs_ts_ctx_ready),
      .rs_ts_ctx_ready_ctx(rs_ts_ctx_ready_ctx),
      .rs_ts_ctx_free     (rs_ts_ctx_free),
      .rs_ts_ctx_free_ctx (rs_ts_ctx_free_ctx),
      .item_valid         (pr_valid),
      .item_ready         (pr_ready),
      .item_data          (pr),
      .ts_su_valid        (ts_su_valid),
      .ts_su_ready        (ts_su_ready),
      .ts_su_data         (ts_su_data),
      .all_free           (all_free)
  );

  // ---------------------------------------------------------------------------
  // End of the render phase
  // ---------------------------------------------------------------------------
  // The phase ends once every tile is issued, every context is back and every
  // store is answered.
  reg render_busy_q;
  reg render_done_q;

  wire render_idle = scan_done && (fq_count == 5'd0) && (cq_count == {AHEAD_CNT_W{1'b0}}) &&
                     (rq_count == {AHEAD_CNT_W{1'b0}}) &&
                     pc_empty && all_free && !ts_su_valid && rs_ts_stores_idle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      render_busy_q <= 1'b0;
      render_done_q <= 1'b0;
    end else if (clear) begin
      render_busy_q <= 1'b0;
      render_done_q <= 1'b0;
    end else begin
      render_done_q <= 1'b0;
      if (render_start) render_busy_q <= 1'b1;
      else if (render_busy_q && render_idle) begin
        render_busy_q <= 1'b0;
        render_done_q <= 1'b1;
      end
    end
  end

  assign render_done = render_done_q;
  assign ts_idle     = (ts_ax_phase == TS_PH_IDLE) && quiet;

  wire unused_tile_bits = ^cq_tile[TS_TL_MSK_LSB+:4];

endmodule
