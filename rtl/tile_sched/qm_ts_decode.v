// =============================================================================
// qm_ts_decode.v : list block buffer and varint entry decode
// =============================================================================

module qm_ts_decode (
    clk,
    rst_n,
    clear,
    wr_en,
    wr_slot,
    wr_beat,
    wr_data,
    wr_last,
    wr_off,
    slot_free,
    out_valid,
    out_ready,
    out_data
);

  // Shared and unit definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../tile_sched/qm_tile_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire wr_en;
  input wire [TS_SLOT_W-1:0] wr_slot;
  input wire [TS_BEAT_W-1:0] wr_beat;
  input wire [QM_DATA_W-1:0] wr_data;
  input wire wr_last;
  input wire [TS_OFF_W-1:0] wr_off;
  output reg [TS_DEC_SLOTS-1:0] slot_free;
  output wire out_valid;
  input wire out_ready;
  output wire [TS_EN_W-1:0] out_data;

  localparam integer QUEUE_DEPTH = 8;
  localparam [4:0] QUEUE_ROOM = 5'd8;
  localparam [3:0] LAST_BEAT = 4'd3;
  localparam [6:0] ENTRY_END = 7'd124;

  // ---------------------------------------------------------------------------
  // Varint value of up to five bytes, groups after the last byte ignored
  // ---------------------------------------------------------------------------
  function automatic [31:0] varint_val(input [39:0] bytes);
    reg     [34:0] acc;
    reg            more;
    integer        i;
    begin
      acc  = 35'd0;
      more = 1'b1;
      for (i = 0; i < 5; i = i + 1) begin
        if (more) acc = acc | ({28'd0, bytes[8*i+:7]} << (7 * i));
        more = more & bytes[8*i+7];
      end
      varint_val = acc[31:0];
    end
  endfunction

  function automatic [2:0] varint_len(input [3:0] cont);
    begin
      if (!cont[0]) varint_len = 3'd1;
      else if (!cont[1]) varint_len = 3'd2;
      else if (!cont[2]) varint_len = 3'd3;
      else if (!cont[3]) varint_len = 3'd4;
      else varint_len = 3'd5;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Block buffer, one 1024-bit word per list block
  // ---------------------------------------------------------------------------
  reg [TS_LIST_SLOTS-1:0] filled_q;
  reg [TS_LIST_SLOTS-1:0] last_q;
  reg [TS_OFF_W-1:0] off_q[0:TS_LIST_SLOTS-1];
  reg ring_q;
  reg [2:0] ring_ptr_q[0:1];
  wire [TS_SLOT_W-1:0] rd_slot_q = {ring_q, ring_ptr_q[ring_q]};
  reg load_pend_q;
  reg blk_valid_q;
  wire load_go;
  wire [TS_BLK_BITS-1:0] rd_data;

  // ---------------------------------------------------------------------------
  // Block write, registered
  // ---------------------------------------------------------------------------
  // The write enable is decoded from the head tag in the cycle of the beat,
  // so every beat is taken into flops here and written one cycle later.
  reg blk_wr_q;
  reg [TS_SLOT_W-1:0] blk_slot_q;
  reg [1:0] blk_beat_q;
  reg [QM_DATA_W-1:0] blk_data_q;
  reg blk_last_q;
  reg [TS_OFF_W-1:0] blk_off_q;
  wire blk_done = blk_wr_q && (blk_beat_q == LAST_BEAT[1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) blk_wr_q <= 1'b0;
    else blk_wr_q <= wr_en;
  end

  always @(posedge clk) begin
    blk_slot_q <= wr_slot;
    blk_beat_q <= wr_beat;
    blk_data_q <= wr_data;
    blk_last_q <= wr_last;
    blk_off_q  <= wr_off;
  end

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
      .DEPTH (TS_LIST_SLOTS),
      .WIDTH (TS_BLK_BITS),
      .MASK_W(TS_MASK_GRPS)
  ) u_blocks (
      .clk    (clk),
      .wr_en  (blk_wr_q),
      .wr_addr(blk_slot_q),
      .wr_data({4{blk_data_q}}),
      .wr_mask(col_mask),
      .rd_en  (load_go),
      .rd_addr(rd_slot_q),
      .rd_data(rd_data)
  );

  always @(posedge clk) begin
    if (blk_done) off_q[blk_slot_q] <= blk_off_q;
  end

  assign load_go = !blk_valid_q && !load_pend_q && filled_q[rd_slot_q];

  // ---------------------------------------------------------------------------
  // Entry walk
  // ---------------------------------------------------------------------------
  reg [TS_BLK_BITS-1:0] blk_q;
  reg [TS_OFF_W-1:0] pos_q;
  reg cur_last_q;
  reg [TS_OFF_W-1:0] cur_off_q;
  reg s1_valid;
  reg s1_eol;
  reg [QM_LW_ENTRY_W-1:0] s1_win;
  reg [2:0] s1_len;
  reg s2_valid;
  reg s2_eol;
  reg [QM_SEQ_W-1:0] s2_dseq;
  reg [QM_REF_W-1:0] s2_dref;
  wire [3:0] q_count;

  // The window may reach past byte 127, which reads as zero.
  wire [TS_BLK_BITS+QM_LW_ENTRY_W-1:0] blk_pad = {{QM_LW_ENTRY_W{1'b0}}, blk_q};
  wire [QM_LW_ENTRY_W-1:0] win = blk_pad[{1'b0, pos_q, 3'b000}+:QM_LW_ENTRY_W];
  wire [8:0] cont = {
    win[71], win[63], win[55], win[47], win[39], win[31], win[23], win[15], win[7]
  };
  wire [2:0] len_seq = varint_len(cont[3:0]);
  reg [2:0] len_ref;

  always @(*) begin
    case (len_seq)
      3'd1: len_ref = varint_len(cont[4:1]);
      3'd2: len_ref = varint_len(cont[5:2]);
      3'd3: len_ref = varint_len(cont[6:3]);
      3'd4: len_ref = varint_len(cont[7:4]);
      default: len_ref = varint_len(cont[8:5]);
    endcase
  end

  wire room = ({1'b0, q_count} + {4'd0, s1_valid} + {4'd0, s2_valid}) < QUEUE_ROOM;
  wire at_end = cur_last_q && (pos_q >= cur_off_q);
  wire at_next = !cur_last_q && ((pos_q >= ENTRY_END) || (win[7:0] == 8'd0));
  wire step = blk_valid_q && room;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_q      <= {TS_LIST_SLOTS{1'b0}};
      last_q        <= {TS_LIST_SLOTS{1'b0}};
      ring_q        <= 1'b0;
      ring_ptr_q[0] <= 3'd0;
      ring_ptr_q[1] <= 3'd0;
      load_pend_q   <= 1'b0;
      blk_valid_q   <= 1'b0;
      pos_q         <= 7'd0;
      cur_last_q    <= 1'b0;
      cur_off_q     <= 7'd0;
      s1_valid      <= 1'b0;
      s1_eol        <= 1'b0;
      slot_free     <= 2'b00;
    end else if (clear) begin
      filled_q      <= {TS_LIST_SLOTS{1'b0}};
      ring_q        <= 1'b0;
      ring_ptr_q[0] <= 3'd0;
      ring_ptr_q[1] <= 3'd0;
      load_pend_q   <= 1'b0;
      blk_valid_q   <= 1'b0;
      s1_valid      <= 1'b0;
      slot_free     <= 2'b00;
    end else begin
      slot_free   <= 2'b00;
      load_pend_q <= load_go;
      s1_valid    <= 1'b0;

      if (blk_done) begin
        filled_q[blk_slot_q] <= 1'b1;
        last_q[blk_slot_q]   <= blk_last_q;
      end

      if (load_pend_q) begin
        blk_valid_q         <= 1'b1;
        pos_q               <= 7'd0;
        cur_last_q          <= last_q[rd_slot_q];
        cur_off_q           <= off_q[rd_slot_q];
        filled_q[rd_slot_q] <= 1'b0;
        ring_ptr_q[ring_q]  <= ring_ptr_q[ring_q] + 3'd1;
        slot_free[ring_q]   <= 1'b1;
      end

      if (step) begin
        if (at_end) begin
          blk_valid_q <= 1'b0;
          ring_q      <= !ring_q;
          s1_valid    <= 1'b1;
          s1_eol      <= 1'b1;
        end else if (at_next) begin
          blk_valid_q <= 1'b0;
        end else begin
          pos_q    <= pos_q + {4'd0, len_seq} + {4'd0, len_ref};
          s1_valid <= 1'b1;
          s1_eol   <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (load_pend_q) blk_q <= rd_data;
    if (step) begin
      s1_win <= win;
      s1_len <= len_seq;
    end
  end

  // ---------------------------------------------------------------------------
  // Deltas
  // ---------------------------------------------------------------------------
  reg [39:0] ref_bytes;
  always @(*) begin
    case (s1_len)
      3'd1: ref_bytes = s1_win[47:8];
      3'd2: ref_bytes = s1_win[55:16];
      3'd3: ref_bytes = s1_win[63:24];
      3'd4: ref_bytes = s1_win[71:32];
      default: ref_bytes = s1_win[79:40];
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_eol   <= 1'b0;
    end else begin
      s2_valid <= s1_valid && !clear;
      s2_eol   <= s1_eol;
    end
  end

  always @(posedge clk) begin
    s2_dseq <= varint_val(s1_win[39:0]);
    s2_dref <= varint_val(ref_bytes);
  end

  // ---------------------------------------------------------------------------
  // Absolute values, restarted at each list
  // ---------------------------------------------------------------------------
  reg  [QM_SEQ_W-1:0] prev_seq_q;
  reg  [QM_REF_W-1:0] prev_ref_q;
  wire [QM_SEQ_W-1:0] seq = prev_seq_q + s2_dseq;
  wire [QM_REF_W-1:0] ref_abs = prev_ref_q + s2_dref;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_seq_q <= 32'hFFFF_FFFF;
      prev_ref_q <= 32'd0;
    end else if (clear || (s2_valid && s2_eol)) begin
      prev_seq_q <= 32'hFFFF_FFFF;
      prev_ref_q <= 32'd0;
    end else if (s2_valid) begin
      prev_seq_q <= seq;
      prev_ref_q <= ref_abs;
    end
  end

  // The credit check above keeps the queue from filling.
  wire               unused_in_ready;
  wire [TS_EN_W-1:0] q_in = s2_eol ? {{(TS_EN_W - 1) {1'b0}}, 1'b1} : {ref_abs, seq, 1'b0};

  qm_fifo_clr #(
      .WIDTH(TS_EN_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_entries (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (s2_valid && !clear),
      .in_ready (unused_in_ready),
      .in_data  (q_in),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (q_count)
  );

endmodule
