// =============================================================================
// qm_prim_wr.v : primitive block packing and references
// =============================================================================

module qm_prim_wr (
    clk,
    rst_n,
    pi_pw_valid,
    pi_pw_ready,
    pi_pw_data,
    pw_su_valid,
    pw_su_ready,
    pw_su_data,
    pw_mw_aw_valid,
    pw_mw_aw_ready,
    pw_mw_aw_addr,
    pw_mw_aw_len,
    pw_mw_w_valid,
    pw_mw_w_ready,
    pw_mw_w_data,
    pw_mw_w_strb,
    pw_mw_w_last,
    pw_mw_b_valid,
    pw_mw_b_resp,
    ax_cfg_inst,
    ax_cfg_prim_base,
    ax_cfg_prim_blocks,
    ax_cfg_prim_wm,
    ax_job_start,
    ax_abort,
    ts_bin_release,
    pw_pi_room,
    pw_pi_place,
    pw_ts_stop_req,
    pw_ts_oom,
    pw_ax_block,
    pw_idle
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire pi_pw_valid;
  output wire pi_pw_ready;
  input wire [QM_PR_W-1:0] pi_pw_data;
  output wire pw_su_valid;
  input wire pw_su_ready;
  output wire [QM_PR_W-1:0] pw_su_data;
  output wire pw_mw_aw_valid;
  input wire pw_mw_aw_ready;
  output wire [QM_ADDR_W-1:0] pw_mw_aw_addr;
  output wire [QM_LEN_W-1:0] pw_mw_aw_len;
  output wire pw_mw_w_valid;
  input wire pw_mw_w_ready;
  output wire [QM_DATA_W-1:0] pw_mw_w_data;
  output wire [QM_STRB_W-1:0] pw_mw_w_strb;
  output wire pw_mw_w_last;
  input wire pw_mw_b_valid;
  input wire [QM_RESP_W-1:0] pw_mw_b_resp;
  input wire [QM_INST_W-1:0] ax_cfg_inst;
  input wire [QM_INSTS*QM_ADDR_W-1:0] ax_cfg_prim_base;
  input wire [QM_INSTS*QM_CFG_WORD_W-1:0] ax_cfg_prim_blocks;
  input wire [QM_INSTS*QM_CFG_WORD_W-1:0] ax_cfg_prim_wm;
  input wire ax_job_start;
  input wire ax_abort;
  input wire ts_bin_release;
  output wire [QM_ROOM_W-1:0] pw_pi_room;
  output wire pw_pi_place;
  output wire pw_ts_stop_req;
  output wire pw_ts_oom;
  output wire pw_ax_block;
  output wire pw_idle;

  localparam integer MAX_TRIS = 8;
  localparam integer MAX_VERTS = 10;
  localparam integer IDX_W = 4;
  localparam integer TCNT_W = 4;
  localparam integer TRIW_W = 21;
  localparam integer IMAGE_W = QM_BLOCK_BYTES * 8;
  localparam integer BLOCK_W = QM_ADDR_W - 7;
  localparam integer TRI_LSB = 32;
  localparam integer VTX_LSB = 288;
  localparam integer REF_BLK_W = QM_REF_W - QM_REF_SLOT_W;

  localparam [IDX_W-1:0] VCOUNT_MAX = MAX_VERTS[IDX_W-1:0];
  localparam [TCNT_W-1:0] TCOUNT_MAX = MAX_TRIS[TCNT_W-1:0];
  localparam [QM_ROOM_W-1:0] ROOM_STEP = 3;

  wire                 rsp_unused = ^pw_mw_b_resp;

  // ---------------------------------------------------------------------------
  // Region of this instance
  // ---------------------------------------------------------------------------
  wire [QM_ADDR_W-1:0] cfg_base = ax_cfg_prim_base[ax_cfg_inst*QM_ADDR_W+:QM_ADDR_W];
  wire [         31:0] cfg_blocks = ax_cfg_prim_blocks[ax_cfg_inst*32+:32];
  wire [         31:0] cfg_wm = ax_cfg_prim_wm[ax_cfg_inst*32+:32];
  wire                 base_unused = ^cfg_base[6:0];

  // ---------------------------------------------------------------------------
  // Input buffer, two entries, ready from flops
  // ---------------------------------------------------------------------------
  reg  [  QM_PR_W-1:0] ibuf_q                                                        [0:1];
  reg                  ibuf_wr_q;
  reg                  ibuf_rd_q;
  reg  [          1:0] ibuf_cnt_q;

  wire                 c_adv;
  wire                 ibuf_push = pi_pw_valid && pi_pw_ready && !ax_abort;
  wire                 c_valid = (ibuf_cnt_q != 2'd0);
  wire [  QM_PR_W-1:0] c_rec = ibuf_q[ibuf_rd_q];

  reg                  up_q;

  assign pi_pw_ready = up_q && (ibuf_cnt_q != 2'd2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_q <= 1'b0;
    end else begin
      up_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ibuf_wr_q  <= 1'b0;
      ibuf_rd_q  <= 1'b0;
      ibuf_cnt_q <= 2'd0;
    end else if (ax_abort) begin
      ibuf_wr_q  <= 1'b0;
      ibuf_rd_q  <= 1'b0;
      ibuf_cnt_q <= 2'd0;
    end else begin
      if (ibuf_push) ibuf_wr_q <= !ibuf_wr_q;
      if (c_adv) ibuf_rd_q <= !ibuf_rd_q;
      if (ibuf_push && !c_adv) ibuf_cnt_q <= ibuf_cnt_q + 2'd1;
      else if (c_adv && !ibuf_push) ibuf_cnt_q <= ibuf_cnt_q - 2'd1;
    end
  end

  always @(posedge clk) begin
    if (ibuf_push) ibuf_q[ibuf_wr_q] <= pi_pw_data;
  end

  // ---------------------------------------------------------------------------
  // Open block
  // ---------------------------------------------------------------------------
  reg [QM_VERT_W-1:0] vtx_q[0:MAX_VERTS-1];
  reg [TRIW_W-1:0] triw_q[0:MAX_TRIS-1];
  reg [IDX_W-1:0] vcount_q;
  reg [TCNT_W-1:0] tcount_q;
  reg open_q;
  reg gen_q;
  reg [IDX_W-1:0] prev_idx_q[0:2];

  // The last committed triangle reaches the block flops one cycle later
  reg [2:0] pend_wr_q;
  reg [IDX_W-1:0] pend_pos_q[0:2];
  reg [QM_VERT_W-1:0] pend_v_q[0:2];
  reg pend_tw_wr_q;
  reg [QM_REF_SLOT_W-1:0] pend_slot_q;
  reg [TRIW_W-1:0] pend_tw_q;

  wire [MAX_VERTS-1:0] pend_cover;
  wire [QM_VERT_W-1:0] pend_vsel[0:MAX_VERTS-1];

  // ---------------------------------------------------------------------------
  // Stage C: compare the head against the block and the two triangles ahead
  // ---------------------------------------------------------------------------
  reg d_valid_q;
  reg [QM_PR_W-1:0] d_rec_q;
  wire d_fire;
  wire d_is_tri = (d_rec_q[QM_PR_KIND_LSB+:QM_KIND_W] == QM_KIND_TRI);

  wire [QM_VERT_W-1:0] c_v[0:2];
  wire [QM_VERT_W-1:0] d_v[0:2];

  assign c_v[0] = c_rec[QM_PR_V0_LSB+:QM_VERT_W];
  assign c_v[1] = c_rec[QM_PR_V1_LSB+:QM_VERT_W];
  assign c_v[2] = c_rec[QM_PR_V2_LSB+:QM_VERT_W];
  assign d_v[0] = d_rec_q[QM_PR_V0_LSB+:QM_VERT_W];
  assign d_v[1] = d_rec_q[QM_PR_V1_LSB+:QM_VERT_W];
  assign d_v[2] = d_rec_q[QM_PR_V2_LSB+:QM_VERT_W];

  wire [MAX_VERTS-1:0] vtx_live;
  wire [MAX_VERTS-1:0] c_ms                           [0:2];
  wire [          2:0] c_mp                           [0:2];
  wire [          2:0] c_mq                           [0:2];
  wire [    IDX_W-1:0] c_ms_idx                       [0:2];
  wire [    IDX_W-1:0] c_mq_idx                       [0:2];
  wire                 prev_live = d_fire && d_is_tri;

  genvar gi;
  genvar gj;
  generate
    for (gj = 0; gj < MAX_VERTS; gj = gj + 1) begin : gen_live
      wire [2:0] hit = {
        pend_wr_q[2] && (pend_pos_q[2] == gj),
        pend_wr_q[1] && (pend_pos_q[1] == gj),
        pend_wr_q[0] && (pend_pos_q[0] == gj)
      };
      assign vtx_live[gj]   = (vcount_q > gj);
      assign pend_cover[gj] = |hit;
      assign pend_vsel[gj]  = hit[0] ? pend_v_q[0] : (hit[1] ? pend_v_q[1] : pend_v_q[2]);
    end
    for (gi = 0; gi < 3; gi = gi + 1) begin : gen_cmp
      for (gj = 0; gj < MAX_VERTS; gj = gj + 1) begin : gen_store
        assign c_ms[gi][gj] = vtx_live[gj] && !pend_cover[gj] && (c_v[gi] == vtx_q[gj]);
      end
      for (gj = 0; gj < 3; gj = gj + 1) begin : gen_pend
        assign c_mq[gi][gj] = pend_wr_q[gj] && (c_v[gi] == pend_v_q[gj]);
      end
      for (gj = 0; gj < 3; gj = gj + 1) begin : gen_prev
        assign c_mp[gi][gj] = prev_live && (c_v[gi] == d_v[gj]);
      end
      // At most one stored vertex matches, so the index is an OR of the hits
      assign c_ms_idx[gi] = (c_ms[gi][1] ? 4'd1 : 4'd0) | (c_ms[gi][2] ? 4'd2 : 4'd0) |
                            (c_ms[gi][3] ? 4'd3 : 4'd0) | (c_ms[gi][4] ? 4'd4 : 4'd0) |
                            (c_ms[gi][5] ? 4'd5 : 4'd0) | (c_ms[gi][6] ? 4'd6 : 4'd0) |
                            (c_ms[gi][7] ? 4'd7 : 4'd0) | (c_ms[gi][8] ? 4'd8 : 4'd0) |
                            (c_ms[gi][9] ? 4'd9 : 4'd0);
      assign c_mq_idx[gi] = (c_mq[gi][0] ? pend_pos_q[0] : 4'd0) |
                            (c_mq[gi][1] ? pend_pos_q[1] : 4'd0) |
                            (c_mq[gi][2] ? pend_pos_q[2] : 4'd0);
    end
  endgenerate

  wire c_e01 = (c_v[1] == c_v[0]);
  wire c_e02 = (c_v[2] == c_v[0]);
  wire c_e12 = (c_v[2] == c_v[1]);

  assign c_adv = c_valid && (!d_valid_q || d_fire) && !ax_abort;

  // ---------------------------------------------------------------------------
  // Stage D registers
  // ---------------------------------------------------------------------------
  reg [      2:0] d_ms_hit_q;
  reg [IDX_W-1:0] d_ms_idx_q [0:2];
  reg [      2:0] d_mq_hit_q;
  reg [IDX_W-1:0] d_mq_idx_q [0:2];
  reg [      2:0] d_mp_q     [0:2];
  reg             d_e01_q;
  reg             d_e02_q;
  reg             d_e12_q;
  reg             d_gen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid_q <= 1'b0;
    end else if (ax_abort) begin
      d_valid_q <= 1'b0;
    end else if (c_adv) begin
      d_valid_q <= 1'b1;
    end else if (d_fire) begin
      d_valid_q <= 1'b0;
    end
  end

  integer k;
  integer kv;
  integer ki;

  always @(posedge clk) begin
    if (c_adv) begin
      d_rec_q <= c_rec;
      d_e01_q <= c_e01;
      d_e02_q <= c_e02;
      d_e12_q <= c_e12;
      d_gen_q <= gen_q;
      for (k = 0; k < 3; k = k + 1) begin
        d_ms_hit_q[k] <= |c_ms[k];
        d_ms_idx_q[k] <= c_ms_idx[k];
        d_mq_hit_q[k] <= |c_mq[k];
        d_mq_idx_q[k] <= c_mq_idx[k];
        d_mp_q[k]     <= c_mp[k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage D: local indices and fit
  // ---------------------------------------------------------------------------
  wire             store_ok = open_q && (d_gen_q == gen_q);
  wire [      2:0] ex_hit;
  wire [IDX_W-1:0] ex_idx                                  [0:2];

  generate
    for (gi = 0; gi < 3; gi = gi + 1) begin : gen_exist
      wire s_hit = store_ok && (d_ms_hit_q[gi] || d_mq_hit_q[gi]);
      wire [IDX_W-1:0] s_idx = d_ms_hit_q[gi] ? d_ms_idx_q[gi] : d_mq_idx_q[gi];
      wire [IDX_W-1:0] p_idx = (d_mp_q[gi][0] ? prev_idx_q[0] : 4'd0) |
                               (d_mp_q[gi][1] ? prev_idx_q[1] : 4'd0) |
                               (d_mp_q[gi][2] ? prev_idx_q[2] : 4'd0);
      assign ex_hit[gi] = s_hit || (|d_mp_q[gi]);
      assign ex_idx[gi] = s_hit ? s_idx : p_idx;
    end
  endgenerate

  // Append to the open block
  wire dup2 = d_e02_q || d_e12_q;
  wire new0 = !ex_hit[0];
  wire new1 = !ex_hit[1] && !d_e01_q;
  wire new2 = !ex_hit[2] && !dup2;
  wire [IDX_W-1:0] pos0 = vcount_q;
  wire [IDX_W-1:0] pos1 = vcount_q + {3'd0, new0};
  wire [IDX_W-1:0] pos2 = vcount_q + {3'd0, new0} + {3'd0, new1};
  wire [IDX_W-1:0] n_new = {3'd0, new0} + {3'd0, new1} + {3'd0, new2};
  wire [IDX_W-1:0] a_idx0 = new0 ? pos0 : ex_idx[0];
  wire [IDX_W-1:0] a_idx1 = d_e01_q ? a_idx0 : (new1 ? pos1 : ex_idx[1]);
  wire [IDX_W-1:0] a_idx2 = d_e02_q ? a_idx0 : (d_e12_q ? a_idx1 : (new2 ? pos2 : ex_idx[2]));
  // Room for 0 to 3 new vertices, from the count alone
  wire [3:0] room = {
    vcount_q <= VCOUNT_MAX - 4'd3,
    vcount_q <= VCOUNT_MAX - 4'd2,
    vcount_q <= VCOUNT_MAX - 4'd1,
    vcount_q <= VCOUNT_MAX
  };
  wire fit = open_q && (tcount_q != TCOUNT_MAX) && room[n_new[1:0]];

  // Start a fresh block
  wire [IDX_W-1:0] f_idx1 = d_e01_q ? 4'd0 : 4'd1;
  wire [IDX_W-1:0] f_idx2 = d_e02_q ? 4'd0 : (d_e12_q ? f_idx1 : f_idx1 + 4'd1);
  wire [IDX_W-1:0] f_cnt = 4'd1 + {3'd0, !d_e01_q} + {3'd0, !dup2};

  wire [IDX_W-1:0] idx0 = fit ? a_idx0 : 4'd0;
  wire [IDX_W-1:0] idx1 = fit ? a_idx1 : f_idx1;
  wire [IDX_W-1:0] idx2 = fit ? a_idx2 : f_idx2;
  wire wr0 = fit ? new0 : 1'b1;
  wire wr1 = fit ? new1 : !d_e01_q;
  wire wr2 = fit ? new2 : !dup2;
  wire [QM_REF_SLOT_W-1:0] slot = fit ? tcount_q[QM_REF_SLOT_W-1:0] : {QM_REF_SLOT_W{1'b0}};

  // ---------------------------------------------------------------------------
  // Block allocation
  // ---------------------------------------------------------------------------
  reg [31:0] used_q;
  reg [REF_BLK_W-1:0] cur_idx_q;
  reg [BLOCK_W-1:0] next_block_q;
  reg [BLOCK_W-1:0] cur_block_q;
  reg [31:0] remain_q;
  reg none_left_q;
  reg job_q;
  reg stop_q;
  reg oom_q;

  wire mw_space;
  wire mw_drained;
  wire obuf_space;

  wire d_tri = d_valid_q && d_is_tri && !ax_abort;
  wire d_tok = d_valid_q && !d_is_tri && !ax_abort;
  reg fit_q;
  reg d_held_q;

  // A triangle goes at once when a block and a queue entry are at hand. Otherwise
  // it waits a cycle for its registered fit, which keeps fit off the ready path.
  wire tri_fast = !none_left_q && mw_space;
  wire tri_blk = !fit && none_left_q;
  wire tri_fire = d_tri && obuf_space && (tri_fast || (d_held_q && fit_q));
  wire tok_close = d_tok && open_q && mw_space;
  wire tok_fire = d_tok && !open_q && obuf_space && mw_drained;
  wire close = (tri_fire && open_q && !fit) || tok_close;
  wire opening = tri_fire && !fit;

  assign d_fire = tri_fire || tok_fire;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_q    <= 1'b0;
      d_held_q <= 1'b0;
    end else begin
      fit_q    <= fit;
      d_held_q <= d_valid_q && !d_fire && !ax_abort;
    end
  end

  // Room in thirds of a block: three times the blocks left over the watermark,
  // against which qm_prim_in counts one third for each triangle without a
  // slot. The configuration is static long before a job start, so its product
  // is registered ahead.
  reg [QM_ROOM_W-1:0] cfg_room_q;
  reg [QM_ROOM_W-1:0] cfg_room3_q;
  reg [QM_ROOM_W-1:0] room3_q;

  always @(posedge clk) begin
    cfg_room_q  <= {{(QM_ROOM_W - 32) {1'b0}}, cfg_blocks} - {{(QM_ROOM_W - 32) {1'b0}}, cfg_wm};
    cfg_room3_q <= cfg_room_q + {cfg_room_q[QM_ROOM_W-2:0], 1'b0};
  end

  wire [REF_BLK_W-1:0] ref_block = fit ? cur_idx_q : used_q[REF_BLK_W-1:0];
  wire [ QM_REF_W-1:0] d_ref = {ref_block, slot};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q       <= 32'd0;
      cur_idx_q    <= {REF_BLK_W{1'b0}};
      next_block_q <= {BLOCK_W{1'b0}};
      cur_block_q  <= {BLOCK_W{1'b0}};
      remain_q     <= 32'd0;
      none_left_q  <= 1'b1;
      room3_q      <= {QM_ROOM_W{1'b0}};
      job_q        <= 1'b0;
      stop_q       <= 1'b0;
      oom_q        <= 1'b0;
    end else if (ax_abort) begin
      job_q  <= 1'b0;
      stop_q <= 1'b0;
      oom_q  <= 1'b0;
    end else begin
      if (ax_job_start || ts_bin_release) begin
        used_q       <= 32'd0;
        next_block_q <= cfg_base[QM_ADDR_W-1:7];
        remain_q     <= cfg_blocks;
        none_left_q  <= (cfg_blocks == 32'd0);
        room3_q      <= cfg_room3_q;
      end else if (opening) begin
        used_q       <= used_q + 32'd1;
        cur_idx_q    <= used_q[REF_BLK_W-1:0];
        next_block_q <= next_block_q + 1'b1;
        cur_block_q  <= next_block_q;
        remain_q     <= remain_q - 32'd1;
        none_left_q  <= (remain_q == 32'd1);
        room3_q      <= room3_q - ROOM_STEP;
      end
      if (ax_job_start) begin
        job_q <= 1'b1;
        oom_q <= 1'b0;
      end
      stop_q <= job_q && !ax_job_start && !ts_bin_release && (remain_q < cfg_wm);
      if (d_tri && tri_blk) oom_q <= 1'b1;
    end
  end

  assign pw_ts_stop_req = stop_q;
  assign pw_pi_room     = room3_q;
  assign pw_ts_oom      = oom_q;

  // Block open event
  reg block_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) block_q <= 1'b0;
    else block_q <= opening && !ax_abort && !ax_job_start && !ts_bin_release;
  end

  assign pw_ax_block = block_q;

  // Slot given, one per triangle
  reg place_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) place_q <= 1'b0;
    else place_q <= tri_fire && !ax_abort;
  end

  assign pw_pi_place = place_q;

  // ---------------------------------------------------------------------------
  // Open block update
  // ---------------------------------------------------------------------------
  wire [TRIW_W-1:0] d_triw = {
    idx2, idx1, idx0, d_rec_q[QM_PR_FRONT_LSB], d_rec_q[QM_PR_STATE_LSB+:QM_STATE_W]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vcount_q <= {IDX_W{1'b0}};
      tcount_q <= {TCNT_W{1'b0}};
      open_q   <= 1'b0;
      gen_q    <= 1'b0;
    end else if (ax_abort || ax_job_start) begin
      vcount_q <= {IDX_W{1'b0}};
      tcount_q <= {TCNT_W{1'b0}};
      open_q   <= 1'b0;
    end else if (tri_fire) begin
      vcount_q <= fit ? (vcount_q + n_new) : f_cnt;
      tcount_q <= fit ? (tcount_q + 1'b1) : {{(TCNT_W - 1) {1'b0}}, 1'b1};
      open_q   <= 1'b1;
      if (!fit) gen_q <= !gen_q;
    end else if (tok_close) begin
      vcount_q <= {IDX_W{1'b0}};
      tcount_q <= {TCNT_W{1'b0}};
      open_q   <= 1'b0;
      gen_q    <= !gen_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_wr_q    <= 3'd0;
      pend_tw_wr_q <= 1'b0;
    end else if (ax_abort || ax_job_start) begin
      pend_wr_q    <= 3'd0;
      pend_tw_wr_q <= 1'b0;
    end else begin
      pend_wr_q    <= tri_fire ? {wr2, wr1, wr0} : 3'd0;
      pend_tw_wr_q <= tri_fire;
    end
  end

  always @(posedge clk) begin
    if (tri_fire) begin
      prev_idx_q[0] <= idx0;
      prev_idx_q[1] <= idx1;
      prev_idx_q[2] <= idx2;
      pend_pos_q[0] <= idx0;
      pend_pos_q[1] <= idx1;
      pend_pos_q[2] <= idx2;
      pend_v_q[0]   <= d_v[0];
      pend_v_q[1]   <= d_v[1];
      pend_v_q[2]   <= d_v[2];
      pend_slot_q   <= slot;
      pend_tw_q     <= d_triw;
    end
    if (pend_tw_wr_q) triw_q[pend_slot_q] <= pend_tw_q;
    for (kv = 0; kv < MAX_VERTS; kv = kv + 1) begin
      if (pend_cover[kv]) vtx_q[kv] <= pend_vsel[kv];
    end
  end

  // ---------------------------------------------------------------------------
  // Block image, unused bytes zero
  // ---------------------------------------------------------------------------
  reg [IMAGE_W-1:0] image;

  always @(*) begin
    image       = {IMAGE_W{1'b0}};
    image[3:0]  = tcount_q;
    image[11:8] = vcount_q;
    for (ki = 0; ki < MAX_TRIS; ki = ki + 1) begin
      if (tcount_q > ki[TCNT_W-1:0]) begin
        image[TRI_LSB+32*ki+:TRIW_W] = (pend_tw_wr_q && (pend_slot_q == ki[QM_REF_SLOT_W-1:0])) ?
            pend_tw_q : triw_q[ki];
      end
    end
    for (ki = 0; ki < MAX_VERTS; ki = ki + 1) begin
      if (vcount_q > ki[IDX_W-1:0]) begin
        image[VTX_LSB+QM_VERT_W*ki+:QM_VERT_W] = pend_cover[ki] ? pend_vsel[ki] : vtx_q[ki];
      end
    end
  end

  qm_prim_wr_mw u_mw (
      .clk       (clk),
      .rst_n     (rst_n),
      .abort     (ax_abort),
      .push      (close),
      .push_block(cur_block_q),
      .push_image(image),
      .space     (mw_space),
      .drained   (mw_drained),
      .aw_valid  (pw_mw_aw_valid),
      .aw_ready  (pw_mw_aw_ready),
      .aw_addr   (pw_mw_aw_addr),
      .aw_len    (pw_mw_aw_len),
      .w_valid   (pw_mw_w_valid),
      .w_ready   (pw_mw_w_ready),
      .w_data    (pw_mw_w_data),
      .w_strb    (pw_mw_w_strb),
      .w_last    (pw_mw_w_last),
      .b_valid   (pw_mw_b_valid)
  );

  // ---------------------------------------------------------------------------
  // Output buffer, two entries
  // ---------------------------------------------------------------------------
  reg  [QM_PR_W-1:0] obuf_q                                [0:1];
  reg                obuf_wr_q;
  reg                obuf_rd_q;
  reg  [        1:0] obuf_cnt_q;

  wire               obuf_pop = pw_su_valid && pw_su_ready;
  wire [QM_PR_W-1:0] d_out;

  assign d_out = {
    d_rec_q[QM_PR_W-1:QM_PR_REF_LSB+QM_REF_W],
    d_is_tri ? d_ref : {QM_REF_W{1'b0}},
    d_rec_q[QM_PR_REF_LSB-1:0]
  };

  assign obuf_space = (obuf_cnt_q != 2'd2);
  assign pw_su_valid = (obuf_cnt_q != 2'd0);
  assign pw_su_data = obuf_q[obuf_rd_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obuf_wr_q  <= 1'b0;
      obuf_rd_q  <= 1'b0;
      obuf_cnt_q <= 2'd0;
    end else if (ax_abort) begin
      obuf_wr_q  <= 1'b0;
      obuf_rd_q  <= 1'b0;
      obuf_cnt_q <= 2'd0;
    end else begin
      if (d_fire) obuf_wr_q <= !obuf_wr_q;
      if (obuf_pop) obuf_rd_q <= !obuf_rd_q;
      if (d_fire && !obuf_pop) obuf_cnt_q <= obuf_cnt_q + 2'd1;
      else if (obuf_pop && !d_fire) obuf_cnt_q <= obuf_cnt_q - 2'd1;
    end
  end

  always @(posedge clk) begin
    if (d_fire) obuf_q[obuf_wr_q] <= d_out;
  end

  assign pw_idle = (ibuf_cnt_q == 2'd0) && !d_valid_q && !open_q && (obuf_cnt_q == 2'd0) &&
                   mw_drained;

endmodule
