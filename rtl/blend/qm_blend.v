// =============================================================================
// qm_blend.v : color slots, blend pipeline and slot access for resolve
// =============================================================================

module qm_blend (
    clk,
    rst_n,
    ax_abort,
    ax_cfg_format,
    ax_cfg_clear_color,
    ax_st_valid,
    ax_st_index,
    ax_st_data,
    or_rt_valid,
    or_rt_data,
    zs_rt_ready,
    bl_rt_ready,
    zs_bl_late_valid,
    zs_bl_late_pass,
    bl_rs_done_valid,
    bl_rs_done_ctx,
    bl_rs_done_cslot,
    rs_bl_init_valid,
    rs_bl_init_cslot,
    rs_bl_init_clear,
    rs_bl_rd_valid,
    rs_bl_rd_cslot,
    rs_bl_rd_addr,
    bl_rs_rd_data,
    rs_bl_wr_valid,
    rs_bl_wr_cslot,
    rs_bl_wr_addr,
    rs_bl_wr_bank,
    rs_bl_wr_half,
    rs_bl_wr_data,
    bl_ax_discard_err,
    bl_idle,
    bl_or_replay,
    bl_obs_write_valid,
    bl_obs_write_tag
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../blend/qm_blend_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ax_abort;
  input wire ax_cfg_format;
  input wire [QM_COLOR_W-1:0] ax_cfg_clear_color;
  input wire ax_st_valid;
  input wire [QM_STATE_W-1:0] ax_st_index;
  input wire [QM_STE_W-1:0] ax_st_data;
  input wire or_rt_valid;
  // The retire beat also carries the depth and flags for qm_zs
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [QM_RT_W-1:0] or_rt_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire zs_rt_ready;
  output wire bl_rt_ready;
  input wire zs_bl_late_valid;
  input wire [QM_QUAD_MASK_W-1:0] zs_bl_late_pass;
  output wire bl_rs_done_valid;
  output wire [QM_CTX_W-1:0] bl_rs_done_ctx;
  output wire [QM_CSLOT_W-1:0] bl_rs_done_cslot;
  input wire rs_bl_init_valid;
  input wire [QM_CSLOT_W-1:0] rs_bl_init_cslot;
  input wire rs_bl_init_clear;
  input wire rs_bl_rd_valid;
  input wire [QM_CSLOT_W-1:0] rs_bl_rd_cslot;
  input wire [QM_QPOS_W-1:0] rs_bl_rd_addr;
  output wire [BL_QUAD_W-1:0] bl_rs_rd_data;
  input wire rs_bl_wr_valid;
  input wire [QM_CSLOT_W-1:0] rs_bl_wr_cslot;
  input wire [QM_QPOS_W-1:0] rs_bl_wr_addr;
  input wire [QM_QUAD_MASK_W-1:0] rs_bl_wr_bank;
  input wire [QM_SLOT_HALF_W-1:0] rs_bl_wr_half;
  input wire [BL_QUAD_W-1:0] rs_bl_wr_data;
  output wire bl_ax_discard_err;
  output wire bl_idle;
  output wire bl_or_replay;
  output wire bl_obs_write_valid;
  output wire [QM_TAG_W-1:0] bl_obs_write_tag;

  // ---------------------------------------------------------------------------
  // Local fields
  // ---------------------------------------------------------------------------
  localparam integer ST_DISCARD = 0;
  localparam integer ST_BLEND_EN = 1;
  localparam integer ST_SRCC_LSB = 2;
  localparam integer ST_DSTC_LSB = 6;
  localparam integer ST_OPC_LSB = 10;
  localparam integer ST_SRCA_LSB = 13;
  localparam integer ST_DSTA_LSB = 17;
  localparam integer ST_OPA_LSB = 21;
  localparam integer ST_WMASK_LSB = 24;
  localparam integer ST_CONST_LSB = 28;
  localparam integer ST_CTL_W = 28;  // fields carried down the pipe
  localparam integer ST_W = 92;
  localparam integer CONST_W = 64;
  localparam integer PIX_MASK_W = 4;

  // Stage control word
  localparam integer CW_VALID = 0;
  localparam integer CW_END = 1;
  localparam integer CW_SUPPRESS = 2;
  localparam integer CW_CTX_LSB = 3;
  localparam integer CW_QPOS_LSB = CW_CTX_LSB + QM_CTX_W;  // {cslot, qpos} is one field
  localparam integer CW_CSLOT_LSB = CW_QPOS_LSB + QM_QPOS_W;
  localparam integer CW_TAG_LSB = CW_CSLOT_LSB + QM_CSLOT_W;
  localparam integer CW_LATE = CW_TAG_LSB + QM_TAG_W;  // late result still to come
  localparam integer CW_MASK_LSB = CW_LATE + 1;
  localparam integer WHERE_W = QM_CSLOT_W + QM_QPOS_W;
  localparam integer CW_W = CW_MASK_LSB + QM_QUAD_MASK_W;

  localparam integer PARK_DEPTH = 4;
  localparam integer PARK_W = 2;

  // ---------------------------------------------------------------------------
  // State table
  // ---------------------------------------------------------------------------
  wire [ST_W-1:0] st_wr_data = {
    ax_st_data[QM_STE_CONST_LSB+:CONST_W],
    ax_st_data[QM_STE_WMASK_LSB+:4],
    ax_st_data[QM_STE_OPA_LSB+:3],
    ax_st_data[QM_STE_DSTA_LSB+:4],
    ax_st_data[QM_STE_SRCA_LSB+:4],
    ax_st_data[QM_STE_OPC_LSB+:3],
    ax_st_data[QM_STE_DSTC_LSB+:4],
    ax_st_data[QM_STE_SRCC_LSB+:4],
    ax_st_data[QM_STE_BLEND_EN],
    ax_st_data[QM_STE_DISCARD]
  };
  wire [ST_W-1:0] st_s1;

  wire rt_fire = or_rt_valid && bl_rt_ready && zs_rt_ready;
  wire rt_park;
  wire withdraw;
  wire replay_go;
  wire [QM_STATE_W-1:0] replay_state;
  wire [CW_W-1:0] replay_cw;

  // Interlock buffer entries
  reg [PARK_W-1:0] park_head_q;
  reg [PARK_W-1:0] park_tail_q;
  reg [PARK_W:0] park_count_q;
  reg [PARK_DEPTH-1:0] park_valid_q;
  reg [PARK_DEPTH-1:0] park_late_ok_q;
  reg [CW_W-1:0] park_cw_q[0:PARK_DEPTH-1];
  reg [QM_COLOR_W*4-1:0] park_color_q[0:PARK_DEPTH-1];
  reg [PIX_MASK_W-1:0] park_discard_q[0:PARK_DEPTH-1];
  reg [QM_STATE_W-1:0] park_state_q[0:PARK_DEPTH-1];
  reg [QM_QUAD_MASK_W-1:0] park_late_q[0:PARK_DEPTH-1];
  reg [QM_LATE_LAT:1] park_late_v_q;
  reg [PARK_W-1:0] park_late_idx_q[1:QM_LATE_LAT];
  integer k;

  qm_ram_1r1w #(
      .DEPTH (QM_STATES),
      .WIDTH (ST_W),
      .MASK_W(1)
  ) u_state (
      .clk    (clk),
      .wr_en  (ax_st_valid),
      .wr_addr(ax_st_index),
      .wr_data(st_wr_data),
      .wr_mask(1'b1),
      .rd_en  (rt_fire || replay_go),
      .rd_addr(replay_go ? replay_state : or_rt_data[QM_RT_STATE_LSB+:QM_STATE_W]),
      .rd_data(st_s1)
  );

  // ---------------------------------------------------------------------------
  // Pipeline control
  // ---------------------------------------------------------------------------
  reg [CW_W-1:0] cw_s1;
  reg [CW_W-1:0] cw_s2;
  reg [CW_W-1:0] cw_s3;
  reg [CW_W-1:0] cw_s4;
  reg [CW_W-1:0] cw_s5;
  reg [CW_W-1:0] cw_s6;
  reg [CW_W-1:0] cw_s7;
  reg [CW_W-1:0] cw_s8;
  reg [CW_W-1:0] cw_s9;
  reg [CW_W-1:0] cw_s10;
  reg [PIX_MASK_W-1:0] discard_s1;
  reg [QM_COLOR_W*4-1:0] color_s1;
  reg [QM_STATE_W-1:0] state_s1;
  reg [ST_CTL_W-1:0] st_s2;
  reg [ST_CTL_W-1:0] st_s3;
  reg [ST_CTL_W-1:0] st_s4;
  reg [ST_CTL_W-1:0] st_s5;
  reg [ST_CTL_W-1:0] st_s6;
  reg [ST_CTL_W-1:0] st_s7;
  reg [ST_CTL_W-1:0] st_s8;
  reg [ST_CTL_W-1:0] st_s9;
  reg cleared_s2;
  reg discard_err_q;

  wire rt_end = or_rt_data[QM_RT_KIND_LSB+:QM_KIND_W] == QM_KIND_TILE_END;

  // Samples of pixels the shader discarded leave the mask at entry, so the
  // interlock sees a quad with nothing left to write as no writer.
  wire [QM_QUAD_MASK_W-1:0] rt_discard_exp;
  wire [QM_QUAD_MASK_W-1:0] rt_keep = or_rt_data[QM_RT_MASK_LSB+:QM_QUAD_MASK_W] & ~rt_discard_exp;

  wire [CW_W-1:0] cw_in = {
    rt_keep,
    or_rt_data[QM_RT_LATE_LSB],
    or_rt_data[QM_RT_TAG_LSB+:QM_TAG_W],
    or_rt_data[QM_RT_CSLOT_LSB+:QM_CSLOT_W],
    or_rt_data[QM_RT_QPOS_LSB+:QM_QPOS_W],
    or_rt_data[QM_RT_CTX_LSB+:QM_CTX_W],
    1'b0,
    rt_end,
    1'b1
  };

  // Discard without the state's permission drops the whole quad
  wire discard_bad_s1 = cw_s1[CW_VALID] && !cw_s1[CW_END] && (discard_s1 != {PIX_MASK_W{1'b0}}) &&
      !st_s1[ST_DISCARD];

  // Samples kept by the late test and the shader
  wire [QM_QUAD_MASK_W-1:0] discard_exp_s3;
  reg replay_s1;
  reg replay_s2;
  reg replay_s3;
  reg [QM_QUAD_MASK_W-1:0] replay_late_s1;
  reg [QM_QUAD_MASK_W-1:0] replay_late_s2;
  reg [QM_QUAD_MASK_W-1:0] replay_late_s3;
  wire [QM_QUAD_MASK_W-1:0] late_pass_s3 = replay_s3 ? replay_late_s3 :
      zs_bl_late_valid ? zs_bl_late_pass : {QM_QUAD_MASK_W{1'b0}};
  wire [QM_QUAD_MASK_W-1:0] write_mask_s3 = cw_s3[CW_MASK_LSB+:QM_QUAD_MASK_W] & late_pass_s3 &
      ~discard_exp_s3;
  reg [PIX_MASK_W-1:0] discard_s2;
  reg [PIX_MASK_W-1:0] discard_s3;

  genvar g;
  generate
    for (g = 0; g < QM_QUAD_MASK_W; g = g + 1) begin : gen_disc
      assign rt_discard_exp[g] = or_rt_data[QM_RT_DISCARD_LSB+g/QM_SAMPLES];
      assign discard_exp_s3[g] = discard_s3[g/QM_SAMPLES];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw_s1         <= {CW_W{1'b0}};
      cw_s2         <= {CW_W{1'b0}};
      cw_s3         <= {CW_W{1'b0}};
      cw_s4         <= {CW_W{1'b0}};
      cw_s5         <= {CW_W{1'b0}};
      cw_s6         <= {CW_W{1'b0}};
      cw_s7         <= {CW_W{1'b0}};
      cw_s8         <= {CW_W{1'b0}};
      cw_s9         <= {CW_W{1'b0}};
      cw_s10        <= {CW_W{1'b0}};
      discard_err_q <= 1'b0;
    end else if (ax_abort) begin
      cw_s1         <= {CW_W{1'b0}};
      cw_s2         <= {CW_W{1'b0}};
      cw_s3         <= {CW_W{1'b0}};
      cw_s4         <= {CW_W{1'b0}};
      cw_s5         <= {CW_W{1'b0}};
      cw_s6         <= {CW_W{1'b0}};
      cw_s7         <= {CW_W{1'b0}};
      cw_s8         <= {CW_W{1'b0}};
      cw_s9         <= {CW_W{1'b0}};
      cw_s10        <= {CW_W{1'b0}};
      discard_err_q <= 1'b0;
    end else begin
      cw_s1 <= replay_go ? replay_cw : (rt_fire && !rt_park) ? cw_in : {CW_W{1'b0}};
      cw_s2 <= withdraw ? {CW_W{1'b0}} :
          cw_s1 | {{(CW_W - CW_SUPPRESS - 1) {1'b0}}, discard_bad_s1, 2'b00};
      cw_s3 <= cw_s2;
      cw_s4 <= {write_mask_s3, 1'b0, cw_s3[CW_LATE-1:0]};
      cw_s5 <= cw_s4;
      cw_s6 <= cw_s5;
      cw_s7 <= cw_s6;
      cw_s8 <= cw_s7;
      cw_s9 <= cw_s8;
      cw_s10 <= cw_s9;
      discard_err_q <= discard_bad_s1 && !withdraw;
    end
  end

  // ---------------------------------------------------------------------------
  // Datapath registers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (replay_go) begin
      color_s1   <= park_color_q[park_head_q];
      discard_s1 <= park_discard_q[park_head_q];
    end else if (rt_fire) begin
      color_s1   <= or_rt_data[QM_RT_COLOR_LSB+:QM_COLOR_W*4];
      discard_s1 <= or_rt_data[QM_RT_DISCARD_LSB+:PIX_MASK_W];
      state_s1   <= or_rt_data[QM_RT_STATE_LSB+:QM_STATE_W];
    end
    replay_late_s1 <= park_late_q[park_head_q];
    replay_late_s2 <= replay_late_s1;
    replay_late_s3 <= replay_late_s2;
    discard_s2 <= discard_s1;
    discard_s3 <= discard_s2;
    st_s2 <= st_s1[ST_CTL_W-1:0];
    st_s3 <= st_s2;
    st_s4 <= st_s3;
    st_s5 <= st_s4;
    st_s6 <= st_s5;
    st_s7 <= st_s6;
    st_s8 <= st_s7;
    st_s9 <= st_s8;
  end

  // ---------------------------------------------------------------------------
  // Read-modify-write interlock
  // ---------------------------------------------------------------------------
  // A quad reads its destination in s1 and writes it in s10, so a new quad at
  // the same position waits while an older one sits in s1 to s9. An older
  // quad with no sample left to write is no hazard. From s4 on its mask also
  // holds the late test result.
  wire [WHERE_W-1:0] rt_where = {
    or_rt_data[QM_RT_CSLOT_LSB+:QM_CSLOT_W], or_rt_data[QM_RT_QPOS_LSB+:QM_QPOS_W]
  };
  wire rt_keep_any = rt_keep != {QM_QUAD_MASK_W{1'b0}};

  function automatic busy;
    input [CW_W-1:0] cw;
    input [WHERE_W-1:0] other;
    busy = cw[CW_VALID] && !cw[CW_END] && !cw[CW_SUPPRESS] &&
        (cw[CW_MASK_LSB+:QM_QUAD_MASK_W] != {QM_QUAD_MASK_W{1'b0}}) &&
        (cw[CW_QPOS_LSB+:WHERE_W] == other);
  endfunction

  // In s2 and s3 a quad from the retire port may still lose every sample to
  // the late test, whose result arrives in s3
  function automatic settled;
    input [CW_W-1:0] cw;
    input [WHERE_W-1:0] other;
    settled = busy(cw, other) && !cw[CW_LATE];
  endfunction

  function automatic unsettled;
    input [CW_W-1:0] cw;
    input [WHERE_W-1:0] other;
    unsettled = busy(cw, other) && cw[CW_LATE];
  endfunction

  wire hazard = !rt_end && (busy(
      cw_s1, rt_where
  ) || settled(
      cw_s2, rt_where
  ) || settled(
      cw_s3, rt_where
  ) || busy(
      cw_s4, rt_where
  ) || busy(
      cw_s5, rt_where
  ) || busy(
      cw_s6, rt_where
  ) || busy(
      cw_s7, rt_where
  ) || busy(
      cw_s8, rt_where
  ) || busy(
      cw_s9, rt_where
  ));

  wire passed_late = unsettled(cw_s2, rt_where) || unsettled(cw_s3, rt_where);

  // ---------------------------------------------------------------------------
  // Passing a quad that waits for its late result
  // ---------------------------------------------------------------------------
  // A quad behind one whose late result is still open enters s1 at once, and
  // is withdrawn into the interlock buffer in its s1 cycle if that quad writes.
  // Its late result comes QM_LATE_LAT - 1 cycles later, into the late slot its
  // entry to s1 left free. One buffer entry is held for it.
  reg passing_s1;
  wire [WHERE_W-1:0] where_s1 = cw_s1[CW_QPOS_LSB+:WHERE_W];
  wire s3_writes = cw_s3[CW_VALID] && !cw_s3[CW_END] && !cw_s3[CW_SUPPRESS] &&
      (write_mask_s3 != {QM_QUAD_MASK_W{1'b0}}) && (cw_s3[CW_QPOS_LSB+:WHERE_W] == where_s1);

  assign withdraw = passing_s1 && (s3_writes || busy(cw_s4, where_s1)) && !ax_abort;

  // ---------------------------------------------------------------------------
  // Interlock buffer
  // ---------------------------------------------------------------------------
  // A quad that meets the interlock is parked in a four-entry buffer, because
  // a held retire beat would block ready quads behind it in qm_order. Later
  // quads at the position of a parked quad that may write, and tile ends behind
  // a parked or passing quad, are parked too. The buffer replays in order.
  reg [PARK_DEPTH-1:0] park_quiet;
  reg park_hit;
  always @(*) begin
    park_hit = 1'b0;
    for (k = 0; k < PARK_DEPTH; k = k + 1) begin
      park_quiet[k] = park_late_ok_q[k] &&
          ((park_cw_q[k][CW_MASK_LSB+:QM_QUAD_MASK_W] & park_late_q[k]) == {QM_QUAD_MASK_W{1'b0}});
      if (park_valid_q[k] && !park_quiet[k] && park_cw_q[k][CW_QPOS_LSB+:WHERE_W] == rt_where)
        park_hit = 1'b1;
    end
  end

  wire park_empty = park_count_q == {(PARK_W + 1) {1'b0}};
  wire park_room = ({1'b0, park_count_q} + {{(PARK_W + 1) {1'b0}}, passing_s1}) < PARK_DEPTH[PARK_W+1:0];

  // Replay control word
  assign replay_cw = park_cw_q[park_head_q] & {park_late_q[park_head_q], 1'b0, {CW_LATE{1'b1}}};
  wire [WHERE_W-1:0] replay_where = replay_cw[CW_QPOS_LSB+:WHERE_W];
  wire replay_hazard = busy(
      cw_s1, replay_where
  ) || busy(
      cw_s2, replay_where
  ) || busy(
      cw_s3, replay_where
  ) || busy(
      cw_s4, replay_where
  ) || busy(
      cw_s5, replay_where
  ) || busy(
      cw_s6, replay_where
  ) || busy(
      cw_s7, replay_where
  ) || busy(
      cw_s8, replay_where
  ) || busy(
      cw_s9, replay_where
  );

  // qm_zs sends the late result of a parked quad on its own schedule, so the
  // head leaves only once that result has been captured. A head with nothing
  // left to write need not wait for its position.
  wire replay_ready = !park_empty && park_late_ok_q[park_head_q] &&
      (!replay_hazard || park_quiet[park_head_q]);

  // A replay takes s1 only when the retire port has no beat for it, because a
  // held return would lose its bypass in qm_order. qm_order leaves a cycle free
  // on request, and a beat that parks leaves s1 free as well.
  wire port_s1 = or_rt_valid && !rt_park;

  assign replay_go = replay_ready && !port_s1 && !ax_abort;
  assign replay_state = park_state_q[park_head_q];
  assign bl_or_replay = replay_ready;

  // A replay owns s1 in its cycle, but a beat that parks is taken beside it
  wire end_park = !park_empty || passing_s1;
  wire quad_park = rt_keep_any && (hazard || park_hit || (passed_late && !park_room));

  assign rt_park = rt_end ? end_park : quad_park;
  assign bl_rt_ready = ax_abort ||
      (rt_end ? (!end_park || park_room) : quad_park ? park_room : !replay_go);

  wire park_push = rt_fire && rt_park && !ax_abort;
  wire park_push_quad = park_push && !rt_end;

  // A parked tile end is kept quiet, so it is never a hazard
  wire [CW_W-1:0] park_cw_in = rt_end ? {{QM_QUAD_MASK_W{1'b0}}, cw_in[CW_MASK_LSB-1:0]} : cw_in;

  // A withdrawn quad goes in ahead of a quad parked in the same cycle
  wire [PARK_W-1:0] push_slot = park_tail_q + {{(PARK_W - 1) {1'b0}}, withdraw};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_head_q    <= {PARK_W{1'b0}};
      park_tail_q    <= {PARK_W{1'b0}};
      park_count_q   <= {(PARK_W + 1) {1'b0}};
      park_valid_q   <= {PARK_DEPTH{1'b0}};
      park_late_ok_q <= {PARK_DEPTH{1'b0}};
      park_late_v_q  <= {QM_LATE_LAT{1'b0}};
      replay_s1      <= 1'b0;
      replay_s2      <= 1'b0;
      replay_s3      <= 1'b0;
      passing_s1     <= 1'b0;
    end else if (ax_abort) begin
      park_head_q    <= {PARK_W{1'b0}};
      park_tail_q    <= {PARK_W{1'b0}};
      park_count_q   <= {(PARK_W + 1) {1'b0}};
      park_valid_q   <= {PARK_DEPTH{1'b0}};
      park_late_ok_q <= {PARK_DEPTH{1'b0}};
      park_late_v_q  <= {QM_LATE_LAT{1'b0}};
      replay_s1      <= 1'b0;
      replay_s2      <= 1'b0;
      replay_s3      <= 1'b0;
      passing_s1     <= 1'b0;
    end else begin
      replay_s1 <= replay_go;
      replay_s2 <= replay_s1;
      replay_s3 <= replay_s2;
      passing_s1 <= rt_fire && !rt_end && rt_keep_any && passed_late && !rt_park;
      park_late_v_q[1] <= park_push_quad;
      park_late_v_q[2] <= park_late_v_q[1] || withdraw;
      for (k = 3; k <= QM_LATE_LAT; k = k + 1) park_late_v_q[k] <= park_late_v_q[k-1];
      if (park_late_v_q[QM_LATE_LAT]) park_late_ok_q[park_late_idx_q[QM_LATE_LAT]] <= 1'b1;
      if (replay_go) begin
        park_valid_q[park_head_q] <= 1'b0;
        park_head_q               <= park_head_q + 1'b1;
      end
      if (withdraw) begin
        park_valid_q[park_tail_q]   <= 1'b1;
        park_late_ok_q[park_tail_q] <= 1'b0;
      end
      // qm_zs sends no late result for a tile end
      if (park_push) begin
        park_valid_q[push_slot]   <= 1'b1;
        park_late_ok_q[push_slot] <= rt_end;
      end
      park_tail_q <= push_slot + {{(PARK_W - 1) {1'b0}}, park_push};
      park_count_q <= park_count_q + {{PARK_W{1'b0}}, park_push} +
          {{PARK_W{1'b0}}, withdraw} - {{PARK_W{1'b0}}, replay_go};
    end
  end

  always @(posedge clk) begin
    if (withdraw) begin
      park_cw_q[park_tail_q]      <= cw_s1;
      park_color_q[park_tail_q]   <= color_s1;
      park_discard_q[park_tail_q] <= discard_s1;
      park_state_q[park_tail_q]   <= state_s1;
    end
    if (park_push) begin
      park_cw_q[push_slot]      <= park_cw_in;
      park_color_q[push_slot]   <= or_rt_data[QM_RT_COLOR_LSB+:QM_COLOR_W*4];
      park_discard_q[push_slot] <= or_rt_data[QM_RT_DISCARD_LSB+:PIX_MASK_W];
      park_state_q[push_slot]   <= or_rt_data[QM_RT_STATE_LSB+:QM_STATE_W];
    end
    park_late_idx_q[1] <= push_slot;
    park_late_idx_q[2] <= withdraw ? park_tail_q : park_late_idx_q[1];
    for (k = 3; k <= QM_LATE_LAT; k = k + 1) park_late_idx_q[k] <= park_late_idx_q[k-1];
    if (park_late_v_q[QM_LATE_LAT]) park_late_q[park_late_idx_q[QM_LATE_LAT]] <= zs_bl_late_pass;
  end

  // ---------------------------------------------------------------------------
  // Format
  // ---------------------------------------------------------------------------
  // The format is taken a cycle late. It changes only between jobs, and the
  // register keeps the input port out of the slot address and data paths.
  reg fmt16_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fmt16_q <= 1'b0;
    else fmt16_q <= ax_cfg_format == QM_FMT_RGBA16F[0];
  end

  // ---------------------------------------------------------------------------
  // Cleared bits
  // ---------------------------------------------------------------------------
  reg [QM_CSLOTS*BL_WORDS-1:0] cleared_q;
  reg [QM_CSLOT_W-1:0] rs_rd_cslot_q;
  reg [BL_WADDR_W-1:0] rs_rd_addr_q;

  wire bl_write_s10 = cw_s10[CW_VALID] && !cw_s10[CW_END] && !cw_s10[CW_SUPPRESS] &&
      (cw_s10[CW_MASK_LSB+:QM_QUAD_MASK_W] != {QM_QUAD_MASK_W{1'b0}});
  wire [WHERE_W-1:0] where_s10 = cw_s10[CW_QPOS_LSB+:WHERE_W];

  // Resolve reads two RGBA8 quads per word, qx[0] selecting the half. The
  // cleared bits are looked up in the cycle after the read from a registered
  // address, so the address port drives little more than the macro pins.
  wire [WHERE_W-1:0] rs_where = fmt16_q ? {rs_rd_cslot_q, rs_rd_addr_q} :
      {rs_rd_cslot_q, rs_rd_addr_q[BL_WADDR_W-2:0], 1'b0};
  wire [1:0] rs_cleared = {cleared_q[rs_where+1'b1], cleared_q[rs_where]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared_q <= {QM_CSLOTS * BL_WORDS{1'b0}};
    end else begin
      if (rs_bl_init_valid)
        cleared_q[BL_WORDS*rs_bl_init_cslot+:BL_WORDS] <= {BL_WORDS{rs_bl_init_clear}};
      if (bl_write_s10) cleared_q[where_s10] <= 1'b0;
    end
  end

  always @(posedge clk) begin
    cleared_s2    <= cleared_q[where_s1];
    rs_rd_cslot_q <= rs_bl_rd_cslot;
    rs_rd_addr_q  <= rs_bl_rd_addr;
  end

  // ---------------------------------------------------------------------------
  // Slot write commands
  // ---------------------------------------------------------------------------
  // Blend writes are formed in s9 and resolve writes in the cycle they
  // arrive. The slot registers the command, so a resolve write reaches the
  // banks one cycle after its port cycle, with its data held here.
  wire bl_write_s9 = cw_s9[CW_VALID] && !cw_s9[CW_END] && !cw_s9[CW_SUPPRESS] &&
      (cw_s9[CW_MASK_LSB+:QM_QUAD_MASK_W] != {QM_QUAD_MASK_W{1'b0}});
  wire [BL_WADDR_W-1:0] bl_wr_addr_s9 = fmt16_q ? cw_s9[CW_QPOS_LSB+:QM_QPOS_W] :
      {1'b0, cw_s9[CW_QPOS_LSB+1+:QM_QPOS_W-1]};
  wire [1:0] bl_wr_half_s9 = fmt16_q ? 2'b11 : (cw_s9[CW_QPOS_LSB] ? 2'b10 : 2'b01);

  reg [QM_CSLOTS-1:0] rs_wr_q;
  reg [BL_QUAD_W-1:0] rs_wr_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rs_wr_q <= {QM_CSLOTS{1'b0}};
    else rs_wr_q <= {{(QM_CSLOTS - 1) {1'b0}}, rs_bl_wr_valid} << rs_bl_wr_cslot;
  end

  always @(posedge clk) begin
    if (rs_bl_wr_valid) rs_wr_data_q <= rs_bl_wr_data;
  end

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------
  wire [BL_QUAD_W-1:0] slot_rd_data[0:QM_CSLOTS-1];
  wire [BL_QUAD_W-1:0] bl_wr_data;
  wire [BL_WADDR_W-1:0] bl_rd_addr_s1 = fmt16_q ? cw_s1[CW_QPOS_LSB+:QM_QPOS_W] :
      {1'b0, cw_s1[CW_QPOS_LSB+1+:QM_QPOS_W-1]};
  wire bl_rd_s1 = cw_s1[CW_VALID] && !cw_s1[CW_END];

  genvar s;
  generate
    for (s = 0; s < QM_CSLOTS; s = s + 1) begin : gen_slot
      localparam [QM_CSLOT_W-1:0] SLOT = s;
      wire rs_rd = rs_bl_rd_valid && rs_bl_rd_cslot == SLOT;
      wire rs_wr = rs_bl_wr_valid && rs_bl_wr_cslot == SLOT;
      wire bl_rd = bl_rd_s1 && cw_s1[CW_CSLOT_LSB+:QM_CSLOT_W] == SLOT;
      wire bl_wr = bl_write_s9 && cw_s9[CW_CSLOT_LSB+:QM_CSLOT_W] == SLOT;

      // Each bank half selects its read address with the opposite priority, so
      // synthesis keeps one driver per 16 macro address pins instead of one per 32.
      // The selects differ only when neither or both of blend and resolve read the
      // slot, which leaves the banks idle or never happens.
      wire [BL_WADDR_W-1:0] rd_addr_low = bl_rd ? bl_rd_addr_s1 : rs_bl_rd_addr;
      wire [BL_WADDR_W-1:0] rd_addr_high = rs_rd ? rs_bl_rd_addr : bl_rd_addr_s1;

      qm_blend_slot u_slot (
          .clk      (clk),
          .rst_n    (rst_n),
          .cmd_valid(!ax_abort && (rs_wr || bl_wr)),
          .cmd_addr (rs_wr ? rs_bl_wr_addr : bl_wr_addr_s9),
          .cmd_bank (rs_wr ? rs_bl_wr_bank : {BL_BANKS{1'b1}}),
          .cmd_half (rs_wr ? rs_bl_wr_half : bl_wr_half_s9),
          .wr_data  (rs_wr_q[s] ? rs_wr_data_q : bl_wr_data),
          .rd_en    (rs_rd || bl_rd),
          .rd_addr  ({rd_addr_high, rd_addr_low}),
          .rd_data  (slot_rd_data[s])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Destination and resolve read data
  // ---------------------------------------------------------------------------
  wire [BL_QUAD_W-1:0] dst_word_s2 = slot_rd_data[cw_s2[CW_CSLOT_LSB+:QM_CSLOT_W]];
  wire [BL_QUAD_W-1:0] rs_word = slot_rd_data[rs_rd_cslot_q];
  wire dst_half_s2 = cw_s2[CW_QPOS_LSB];
  wire [QM_COLOR_W-1:0] clear16 = ax_cfg_clear_color;
  wire [QM_COLOR_W/2-1:0] clear8 = ax_cfg_clear_color[QM_COLOR_W/2-1:0];

  generate
    for (g = 0; g < BL_BANKS; g = g + 1) begin : gen_rs_word
      wire [QM_COLOR_W-1:0] word = rs_word[QM_COLOR_W*g+:QM_COLOR_W];
      assign bl_rs_rd_data[QM_COLOR_W*g+:QM_COLOR_W] = fmt16_q ?
          (rs_cleared[0] ? clear16 : word) :
          {rs_cleared[1] ? clear8 : word[QM_COLOR_W-1:QM_COLOR_W/2],
           rs_cleared[0] ? clear8 : word[QM_COLOR_W/2-1:0]};
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Sample lanes
  // ---------------------------------------------------------------------------
  wire [CONST_W-1:0] const_s1 = st_s1[ST_CONST_LSB+:CONST_W];

  generate
    for (g = 0; g < BL_BANKS; g = g + 1) begin : gen_lane
      wire [QM_COLOR_W-1:0] src_s1 = color_s1[QM_COLOR_W*(g/QM_SAMPLES)+:QM_COLOR_W];
      wire [QM_COLOR_W-1:0] word_s2 = dst_word_s2[QM_COLOR_W*g+:QM_COLOR_W];
      wire [QM_COLOR_W-1:0] dst16_s2 = cleared_s2 ? clear16 : word_s2;
      wire [QM_COLOR_W/2-1:0] dst8_s2 = cleared_s2 ? clear8 :
          (dst_half_s2 ? word_s2[QM_COLOR_W-1:QM_COLOR_W/2] : word_s2[QM_COLOR_W/2-1:0]);
      reg [QM_COLOR_W/2-1:0] dst8_s3;
      wire [3:0] wmask16_s9 = st_s9[ST_WMASK_LSB+:4] & {4{cw_s9[CW_MASK_LSB+g]}};
      wire [3:0] wmask8_s4 = st_s4[ST_WMASK_LSB+:4] & {4{cw_s4[CW_MASK_LSB+g]}};
      wire [QM_COLOR_W-1:0] res16_s10;
      wire [QM_COLOR_W/2-1:0] res8_s10;

      // The RGBA8 destination is registered here and not in its lane. The slot
      // read and the selects fill s2, and a flop right behind a lane input pin
      // would be left too little of the period when the lane is laid out alone.
      always @(posedge clk) begin
        dst8_s3 <= dst8_s2;
      end

      qm_blend_f16 u_f16 (
          .clk        (clk),
          .src_s1     (src_s1),
          .const_s1   (const_s1),
          .dst_s2     (dst16_s2),
          .srcc_s3    (st_s3[ST_SRCC_LSB+:4]),
          .dstc_s3    (st_s3[ST_DSTC_LSB+:4]),
          .srca_s3    (st_s3[ST_SRCA_LSB+:4]),
          .dsta_s3    (st_s3[ST_DSTA_LSB+:4]),
          .opc_s5     (st_s5[ST_OPC_LSB+:3]),
          .opa_s5     (st_s5[ST_OPA_LSB+:3]),
          .opc_s8     (st_s8[ST_OPC_LSB+:3]),
          .opa_s8     (st_s8[ST_OPA_LSB+:3]),
          .opc_s9     (st_s9[ST_OPC_LSB+:3]),
          .opa_s9     (st_s9[ST_OPA_LSB+:3]),
          .blend_en_s9(st_s9[ST_BLEND_EN]),
          .wmask_s9   (wmask16_s9),
          .result_s10 (res16_s10)
      );

      qm_blend_u8 u_u8 (
          .clk        (clk),
          .src_s1     (src_s1),
          .const_s1   (const_s1),
          .dst_s3     (dst8_s3),
          .srcc_s4    (st_s4[ST_SRCC_LSB+:4]),
          .dstc_s4    (st_s4[ST_DSTC_LSB+:4]),
          .srca_s4    (st_s4[ST_SRCA_LSB+:4]),
          .dsta_s4    (st_s4[ST_DSTA_LSB+:4]),
          .opc_s4     (st_s4[ST_OPC_LSB+:3]),
          .opa_s4     (st_s4[ST_OPA_LSB+:3]),
          .blend_en_s4(st_s4[ST_BLEND_EN]),
          .wmask_s4   (wmask8_s4),
          .result_s10 (res8_s10)
      );

      assign bl_wr_data[QM_COLOR_W*g+:QM_COLOR_W] = fmt16_q ? res16_s10 : {res8_s10, res8_s10};
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign bl_rs_done_valid = cw_s10[CW_VALID] && cw_s10[CW_END];
  assign bl_rs_done_ctx = cw_s10[CW_CTX_LSB+:QM_CTX_W];
  assign bl_rs_done_cslot = cw_s10[CW_CSLOT_LSB+:QM_CSLOT_W];
  assign bl_ax_discard_err = discard_err_q;
  assign bl_obs_write_valid = cw_s10[CW_VALID] && !cw_s10[CW_END];
  assign bl_obs_write_tag = cw_s10[CW_TAG_LSB+:QM_TAG_W];
  assign bl_idle = !(cw_s1[CW_VALID] || cw_s2[CW_VALID] || cw_s3[CW_VALID] || cw_s4[CW_VALID] ||
      cw_s5[CW_VALID] || cw_s6[CW_VALID] || cw_s7[CW_VALID] || cw_s8[CW_VALID] ||
      cw_s9[CW_VALID] || cw_s10[CW_VALID] || park_count_q != {(PARK_W + 1) {1'b0}});

endmodule
