// =============================================================================
// qm_ts_order.v : tile order, touched bitmaps and stored-tile bits
// =============================================================================

// Layout block boundary
(* keep_hierarchy *)
module qm_ts_order (
    clk,
    rst_n,
    ax_job_start,
    ax_abort,
    ax_cfg_insts,
    ax_cfg_inst,
    ax_cfg_width,
    ax_cfg_height,
    ax_cfg_flags,
    ax_cfg_bmp_base,
    render_start,
    render_partial,
    bmp_req_valid,
    bmp_req_ready,
    bmp_req_addr,
    bmp_wr_valid,
    bmp_wr_data,
    tile_valid,
    tile_ready,
    tile_data,
    scan_done
);

  // Shared and unit definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../tile_sched/qm_tile_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ax_job_start;
  input wire ax_abort;
  input wire [QM_INSTS_W-1:0] ax_cfg_insts;
  input wire [QM_INST_W-1:0] ax_cfg_inst;
  input wire [QM_PCOORD_W-1:0] ax_cfg_width;
  input wire [QM_PCOORD_W-1:0] ax_cfg_height;
  input wire [QM_PR_FLAGS_W-1:0] ax_cfg_flags;
  input wire [QM_INSTS*QM_ADDR_W-1:0] ax_cfg_bmp_base;
  input wire render_start;
  input wire render_partial;
  output wire bmp_req_valid;
  input wire bmp_req_ready;
  output wire [QM_ADDR_W-1:0] bmp_req_addr;
  input wire bmp_wr_valid;
  input wire [QM_DATA_W-1:0] bmp_wr_data;
  output wire tile_valid;
  input wire tile_ready;
  output wire [TS_TL_W-1:0] tile_data;
  output wire scan_done;

  localparam integer WORDS = 256;
  localparam integer WORD_W = 8;
  localparam integer WORD_LAST = WORDS - 1;
  localparam integer STORED_GRPS = 32;
  localparam integer STORED_GRP_W = 256 / STORED_GRPS;
  localparam [6:0] BMP_BURSTS = 7'd64;
  localparam [8:0] BMP_BEATS = 9'd256;

  localparam [2:0] SC_IDLE = 3'd0;
  localparam [2:0] SC_LOAD = 3'd1;
  localparam [2:0] SC_WORD = 3'd2;
  localparam [2:0] SC_SCAN = 3'd3;
  localparam [2:0] SC_LAST = 3'd4;
  localparam [2:0] SC_DONE = 3'd5;

  // Descriptor load flags
  localparam integer DF_COLOR_LOAD = 0;
  localparam integer DF_ZS_LOAD = 1;

  // The configuration holds still from the descriptor read to the end of the
  // job, so the scan works from registered copies and the input delay of the
  // ports stays off its paths.
  reg [2:0] insts_q;
  reg [1:0] inst_q;
  reg [8:0] tiles_w_q;
  reg [8:0] tiles_h_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      insts_q   <= 3'd0;
      inst_q    <= 2'd0;
      tiles_w_q <= 9'd0;
      tiles_h_q <= 9'd0;
    end else begin
      insts_q   <= ax_cfg_insts;
      inst_q    <= ax_cfg_inst;
      tiles_w_q <= ax_cfg_width[13:5] + {8'd0, |ax_cfg_width[4:0]};
      tiles_h_q <= ax_cfg_height[13:5] + {8'd0, |ax_cfg_height[4:0]};
    end
  end

  wire              one_inst = (insts_q == 3'd1);
  wire              two_inst = (insts_q == 3'd2);
  wire              four_inst = (insts_q == 3'd4);

  // ---------------------------------------------------------------------------
  // Stored-tile bits, cleared after job start
  // ---------------------------------------------------------------------------
  reg               clr_busy_q;
  reg  [WORD_W-1:0] clr_addr_q;
  wire              set_en;
  wire [      15:0] set_idx;
  wire              stored_rd_en;
  wire [WORD_W-1:0] stored_rd_addr;
  wire [     255:0] stored_rd_data;
  reg               set_q;
  reg  [      15:0] set_idx_q;
  wire [     255:0] set_mask = 256'd1 << set_idx_q[7:0];

  // A stored bit is written one cycle after its tile is picked, which keeps
  // the scan decision off the RAM pins. The word is not read again in the
  // same render phase.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) set_q <= 1'b0;
    else set_q <= set_en;
  end

  always @(posedge clk) begin
    set_idx_q <= set_idx;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_busy_q <= 1'b0;
      clr_addr_q <= {WORD_W{1'b0}};
    end else if (ax_job_start) begin
      clr_busy_q <= 1'b1;
      clr_addr_q <= {WORD_W{1'b0}};
    end else if (clr_busy_q) begin
      clr_addr_q <= clr_addr_q + 1'b1;
      if (clr_addr_q == WORD_LAST[WORD_W-1:0]) clr_busy_q <= 1'b0;
    end
  end

  // Every 8 bits get their own copy of clr_busy_q for write data and mask,
  // kept apart in synthesis, so no net reaches all 512 pins.
  wire [255:0] stored_wr_data;
  wire [255:0] stored_wr_mask;

  genvar c;
  generate
    for (c = 0; c < STORED_GRPS; c = c + 1) begin : gen_stored_col
      reg clr_col_q;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) clr_col_q <= 1'b0;
        else if (ax_job_start) clr_col_q <= 1'b1;
        else if (clr_busy_q && clr_addr_q == WORD_LAST[WORD_W-1:0]) clr_col_q <= 1'b0;
      end

      assign stored_wr_data[c*STORED_GRP_W+:STORED_GRP_W] = {STORED_GRP_W{!clr_col_q}};
      assign stored_wr_mask[c*STORED_GRP_W+:STORED_GRP_W] =
          clr_col_q ? {STORED_GRP_W{1'b1}} : set_mask[c*STORED_GRP_W+:STORED_GRP_W];
    end
  endgenerate

  qm_ram_1r1w #(
      .DEPTH (WORDS),
      .WIDTH (256),
      .MASK_W(256)
  ) u_stored (
      .clk    (clk),
      .wr_en  (clr_busy_q || set_q),
      .wr_addr(clr_busy_q ? clr_addr_q : set_idx_q[15:8]),
      .wr_data(stored_wr_data),
      .wr_mask(stored_wr_mask),
      .rd_en  (stored_rd_en),
      .rd_addr(stored_rd_addr),
      .rd_data(stored_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Touched bitmaps, binner b's part at word b * 256 / n
  // ---------------------------------------------------------------------------
  reg  [       8:0] beat_cnt_q;
  wire              touch_rd_en;
  wire [WORD_W-1:0] touch_rd_addr;
  wire [     255:0] touch_rd_data;

  qm_ram_1r1w #(
      .DEPTH (WORDS),
      .WIDTH (256),
      .MASK_W(1)
  ) u_touched (
      .clk    (clk),
      .wr_en  (bmp_wr_valid),
      .wr_addr(beat_cnt_q[WORD_W-1:0]),
      .wr_data(bmp_wr_data),
      .wr_mask(1'b1),
      .rd_en  (touch_rd_en),
      .rd_addr(touch_rd_addr),
      .rd_data(touch_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Bitmap reads
  // ---------------------------------------------------------------------------
  reg [2:0] state_q;
  reg [6:0] burst_q;
  reg req_valid_q;
  reg [39:0] req_addr_q;

  wire [1:0] burst_bin = one_inst ? 2'd0 : two_inst ? {1'b0, burst_q[5]} : burst_q[5:4];
  wire [ 5:0] burst_in_part = one_inst ? burst_q[5:0] : two_inst ? {1'b0, burst_q[4:0]} :
                                                                   {2'b0, burst_q[3:0]};
  wire [13:0] part_off = one_inst ? 14'd0 : two_inst ? {1'b0, inst_q[0], 12'd0} :
                                                       {1'b0, inst_q, 11'd0};
  wire [39:0] bmp_base = ax_cfg_bmp_base[burst_bin*40+:40];
  wire [39:0] burst_addr = bmp_base + {26'd0, part_off} + {27'd0, burst_in_part, 7'd0};

  wire req_load = (state_q == SC_LOAD) && (burst_q != BMP_BURSTS) &&
                  (!req_valid_q || bmp_req_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_addr_q  <= 40'd0;
      burst_q     <= 7'd0;
      beat_cnt_q  <= 9'd0;
    end else begin
      // A bitmap request still waiting for the fetch port is dropped at the
      // abort, because the port refuses it only while the abort lasts.
      if (ax_abort) begin
        req_valid_q <= 1'b0;
      end else if (req_load) begin
        req_valid_q <= 1'b1;
        req_addr_q  <= burst_addr;
        burst_q     <= burst_q + 7'd1;
      end else if (bmp_req_ready) begin
        req_valid_q <= 1'b0;
      end
      if (render_start || ax_abort) begin
        burst_q    <= 7'd0;
        beat_cnt_q <= 9'd0;
      end else if (bmp_wr_valid) begin
        beat_cnt_q <= beat_cnt_q + 9'd1;
      end
    end
  end

  assign bmp_req_valid = req_valid_q;
  assign bmp_req_addr  = req_addr_q;

  // ---------------------------------------------------------------------------
  // Scan position and tile of the position
  // ---------------------------------------------------------------------------
  reg [7:0] row_q;
  reg [7:0] col_q;
  reg pass_q;
  reg partial_q;

  wire [8:0] tiles_w = tiles_w_q;
  wire [8:0] tiles_h = tiles_h_q;
  wire x_phase = two_inst ? (row_q[0] ^ inst_q[0]) : inst_q[0];
  wire [7:0] pos_tx = one_inst ? col_q : {col_q[6:0], x_phase};
  wire [7:0] pos_ty = four_inst ? {row_q[6:0], inst_q[1]} : row_q;
  wire [15:0] pos_idx = one_inst ? {row_q, col_q} : {1'b0, row_q, col_q[6:0]};
  wire [7:0] col_max = one_inst ? 8'd255 : 8'd127;
  wire [7:0] row_max = four_inst ? 8'd127 : 8'd255;
  wire row_over = ({1'b0, pos_tx} >= tiles_w);
  wire pass_over = ({1'b0, pos_ty} >= tiles_h);

  // ---------------------------------------------------------------------------
  // Word cache: n bitmap words and the stored word of the position
  // ---------------------------------------------------------------------------
  reg [255:0] word_q[0:QM_INSTS-1];
  reg [255:0] stored_word_q;
  reg [WORD_W-1:0] cache_word_q;
  reg cache_ok_q;
  reg [2:0] fill_cnt_q;
  reg fill_pend_q;
  reg [1:0] fill_bin_q;

  wire [2:0] bin_cnt = insts_q;
  wire [WORD_W-1:0] part_start = one_inst ? 8'd0 : two_inst ? {fill_cnt_q[0], 7'd0} :
                                                             {fill_cnt_q[1:0], 6'd0};
  wire fill_issue = (state_q == SC_WORD) && (fill_cnt_q < bin_cnt);

  assign touch_rd_en    = fill_issue;
  assign touch_rd_addr  = pos_idx[15:8] | part_start;
  assign stored_rd_en   = fill_issue && (fill_cnt_q == 3'd0);
  assign stored_rd_addr = pos_idx[15:8];

  always @(posedge clk) begin
    if (fill_pend_q) begin
      word_q[fill_bin_q] <= touch_rd_data;
      if (fill_bin_q == 2'd0) stored_word_q <= stored_rd_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_pend_q <= 1'b0;
      fill_bin_q  <= 2'd0;
    end else begin
      fill_pend_q <= fill_issue;
      fill_bin_q  <= fill_cnt_q[1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Tile at the position
  // ---------------------------------------------------------------------------
  reg [QM_INSTS-1:0] pos_mask;
  integer m;
  always @(*) begin
    for (m = 0; m < QM_INSTS; m = m + 1) begin
      pos_mask[m] = (m < bin_cnt) && word_q[m][pos_idx[7:0]];
    end
  end

  // ---------------------------------------------------------------------------
  // Touched pass
  // ---------------------------------------------------------------------------
  // The scan jumps to the next touched tile of the row, so sparse targets do
  // not cost one cycle per tile.
  function automatic [7:0] first_one(input [255:0] vec);
    integer n;
    begin
      first_one = 8'd0;
      for (n = 255; n >= 0; n = n - 1) begin
        if (vec[n]) first_one = n[7:0];
      end
    end
  endfunction

  reg [255:0] or_word;
  always @(*) begin
    or_word = 256'd0;
    for (m = 0; m < QM_INSTS; m = m + 1) begin
      if (m < bin_cnt) or_word = or_word | word_q[m];
    end
  end

  wire [255:0] above = ({256{1'b1}} << pos_idx[7:0]) << 1;
  wire [255:0] row_part = one_inst ? {256{1'b1}} : row_q[0] ? {{128{1'b1}}, 128'd0} :
                                                              {128'd0, {128{1'b1}}};
  wire [255:0] ahead = or_word & above & row_part;
  wire [7:0] ahead_bit = first_one(ahead);
  wire [7:0] next_col = pass_q ? (one_inst ? ahead_bit : {1'b0, ahead_bit[6:0]}) : col_q + 8'd1;
  wire row_end = row_over || (col_q == col_max) || (pass_q && (ahead == 256'd0));
  wire pass_end = pass_over || (row_end && (row_q == row_max));

  wire pos_stored = stored_word_q[pos_idx[7:0]];
  wire pos_pick = !row_over && !pass_over && (pass_q ? (pos_mask != 4'd0) : (pos_mask == 4'd0));
  wire [7:0] pos_flags;

  assign pos_flags[QM_TF_LAST]       = 1'b0;
  assign pos_flags[QM_TF_PARTIAL]    = partial_q;
  assign pos_flags[QM_TF_NO_RASTER]  = (pos_mask == 4'd0);
  assign pos_flags[QM_TF_ZS_LOAD]    = pos_stored || ax_cfg_flags[DF_ZS_LOAD];
  assign pos_flags[QM_TF_COLOR_LOAD] = pos_stored || ax_cfg_flags[DF_COLOR_LOAD];
  assign pos_flags[QM_TF_STORE_SAMP] = partial_q;
  assign pos_flags[7:6]              = 2'd0;

  // ---------------------------------------------------------------------------
  // Held tile and output
  // ---------------------------------------------------------------------------
  // A tile leaves once the next one is known, so the last tile of the phase
  // can carry QM_TF_LAST.
  reg held_valid_q;
  reg [TS_TL_W-1:0] held_q;
  reg out_valid_q;
  reg [TS_TL_W-1:0] out_q;
  reg done_q;

  wire out_free = !out_valid_q || tile_ready;
  wire scan_step = (state_q == SC_SCAN) && cache_ok_q && (cache_word_q == pos_idx[15:8]);
  wire pick_ok = !held_valid_q || out_free;
  wire pick = scan_step && pos_pick && pick_ok;
  wire advance = scan_step && (!pos_pick || pick_ok);
  wire last_out = (state_q == SC_LAST) && held_valid_q && out_free;

  assign set_en  = pick && partial_q;
  assign set_idx = pos_idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= SC_IDLE;
      row_q        <= 8'd0;
      col_q        <= 8'd0;
      pass_q       <= 1'b0;
      partial_q    <= 1'b0;
      cache_ok_q   <= 1'b0;
      cache_word_q <= {WORD_W{1'b0}};
      fill_cnt_q   <= 3'd0;
      held_valid_q <= 1'b0;
      held_q       <= {TS_TL_W{1'b0}};
      out_valid_q  <= 1'b0;
      out_q        <= {TS_TL_W{1'b0}};
      done_q       <= 1'b0;
    end else if (ax_abort) begin
      state_q      <= SC_IDLE;
      cache_ok_q   <= 1'b0;
      held_valid_q <= 1'b0;
      out_valid_q  <= 1'b0;
      done_q       <= 1'b0;
    end else begin
      if (tile_ready) out_valid_q <= 1'b0;

      case (state_q)
        SC_IDLE: begin
          if (render_start) begin
            state_q    <= SC_LOAD;
            partial_q  <= render_partial;
            row_q      <= 8'd0;
            col_q      <= 8'd0;
            pass_q     <= render_partial;
            cache_ok_q <= 1'b0;
            done_q     <= 1'b0;
          end
        end
        SC_LOAD: begin
          if (beat_cnt_q == BMP_BEATS && !clr_busy_q) begin
            state_q    <= SC_WORD;
            fill_cnt_q <= 3'd0;
          end
        end
        SC_WORD: begin
          fill_cnt_q <= fill_cnt_q + 3'd1;
          if (fill_cnt_q == bin_cnt) begin
            state_q      <= SC_SCAN;
            cache_ok_q   <= 1'b1;
            cache_word_q <= pos_idx[15:8];
          end
        end
        SC_SCAN: begin
          if (!(cache_ok_q && cache_word_q == pos_idx[15:8]) && !pass_over) begin
            state_q    <= SC_WORD;
            fill_cnt_q <= 3'd0;
          end else if (pass_over || advance) begin
            if (pass_end) begin
              row_q <= 8'd0;
              col_q <= 8'd0;
              if (pass_q) state_q <= SC_LAST;
              else pass_q <= 1'b1;
            end else if (row_end) begin
              row_q <= row_q + 8'd1;
              col_q <= 8'd0;
            end else begin
              col_q <= next_col;
            end
          end
        end
        SC_LAST: begin
          if (!held_valid_q) begin
            state_q <= SC_DONE;
            done_q  <= 1'b1;
          end
        end
        SC_DONE: begin
          if (render_start) begin
            state_q    <= SC_LOAD;
            partial_q  <= render_partial;
            row_q      <= 8'd0;
            col_q      <= 8'd0;
            pass_q     <= render_partial;
            cache_ok_q <= 1'b0;
            done_q     <= 1'b0;
          end
        end
        default: state_q <= SC_IDLE;
      endcase

      if (pick) begin
        held_valid_q <= 1'b1;
        held_q       <= {pos_mask, pos_flags, pos_ty, pos_tx};
        if (held_valid_q) begin
          out_valid_q <= 1'b1;
          out_q       <= held_q;
        end
      end else if (last_out) begin
        held_valid_q                    <= 1'b0;
        out_valid_q                     <= 1'b1;
        out_q                           <= held_q;
        out_q[TS_TL_FLG_LSB+QM_TF_LAST] <= 1'b1;
      end
    end
  end

  assign tile_valid = out_valid_q;
  assign tile_data  = out_q;
  assign scan_done  = done_q && !out_valid_q;

endmodule
