// =============================================================================
// qm_list_bmp.v : touched-tile bitmap in four parity banks
// =============================================================================

module qm_list_bmp #(
    parameter integer BANKS = 4,
    parameter integer IDX_W = 14
) (
    clk,
    rst_n,
    clear_start,
    clearing,
    look_en,
    look_index,
    look_bit,
    set_en,
    set_index,
    dump_en,
    dump_beat,
    dump_insts,
    dump_data
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire clear_start;
  output wire clearing;
  input wire [BANKS-1:0] look_en;
  input wire [BANKS*IDX_W-1:0] look_index;
  output wire [BANKS-1:0] look_bit;
  input wire [BANKS-1:0] set_en;
  input wire [BANKS*IDX_W-1:0] set_index;
  input wire dump_en;
  input wire [QM_LW_DUMP_W-1:0] dump_beat;
  input wire [QM_INSTS_W-1:0] dump_insts;
  output wire [QM_DATA_W-1:0] dump_data;

  localparam integer WORD_W = 256;
  localparam integer BIT_W = 8;
  localparam integer WORDS = (1 << IDX_W) / WORD_W;
  localparam integer ADDR_W = IDX_W - BIT_W;
  localparam integer ADDR_LAST = WORDS - 1;
  localparam integer ROW_W = WORD_W / 2;

  // ---------------------------------------------------------------------------
  // Clear sweep
  // ---------------------------------------------------------------------------
  reg              clear_q;
  reg [ADDR_W-1:0] clear_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q      <= 1'b0;
      clear_addr_q <= {ADDR_W{1'b0}};
    end else if (clear_start) begin
      clear_q      <= 1'b1;
      clear_addr_q <= {ADDR_W{1'b0}};
    end else if (clear_q) begin
      clear_addr_q <= clear_addr_q + 1'b1;
      if (clear_addr_q == ADDR_LAST[ADDR_W-1:0]) clear_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Dump word address by instance count
  // ---------------------------------------------------------------------------
  reg [ADDR_W-1:0] dump_addr;
  reg [       7:0] dump_beat_q;
  reg [       2:0] dump_insts_q;

  always @(*) begin
    case (dump_insts)
      3'd4:    dump_addr = dump_beat[5:0];
      3'd2:    dump_addr = dump_beat[6:1];
      default: dump_addr = dump_beat[7:2];
    endcase
  end

  always @(posedge clk) begin
    if (dump_en) begin
      dump_beat_q  <= dump_beat;
      dump_insts_q <= dump_insts;
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  wire [BANKS*WORD_W-1:0] rd_word;
  reg  [       BIT_W-1:0] look_sel_q[0:BANKS-1];

  genvar g;
  generate
    for (g = 0; g < BANKS; g = g + 1) begin : gen_bank
      wire [ IDX_W-1:0] look_idx = look_index[g*IDX_W+:IDX_W];

      // A set arrives late in the cycle from the bank's s2 decision, so it is
      // registered here and written one cycle later. A look in that cycle
      // reads the word before the write and takes the bit from the register.
      // The index register loads every cycle, because the late set as its
      // enable would select all of its bits.
      reg              set_q;
      reg  [IDX_W-1:0] set_idx_q;
      reg              look_fwd_q;

      wire [WORD_W-1:0] set_bits = {{(WORD_W - 1) {1'b0}}, 1'b1} << set_idx_q[BIT_W-1:0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) set_q <= 1'b0;
        else set_q <= set_en[g];
      end

      always @(posedge clk) begin
        set_idx_q <= set_index[g*IDX_W+:IDX_W];
        if (look_en[g]) begin
          look_sel_q[g] <= look_idx[BIT_W-1:0];
          look_fwd_q    <= set_q && (set_idx_q == look_idx);
        end
      end

      qm_ram_1r1w #(
          .DEPTH (WORDS),
          .WIDTH (WORD_W),
          .MASK_W(WORD_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (clear_q || set_q),
          .wr_addr(clear_q ? clear_addr_q : set_idx_q[IDX_W-1:BIT_W]),
          .wr_data(clear_q ? {WORD_W{1'b0}} : set_bits),
          .wr_mask(clear_q ? {WORD_W{1'b1}} : set_bits),
          .rd_en  (dump_en || look_en[g]),
          .rd_addr(dump_en ? dump_addr : look_idx[IDX_W-1:BIT_W]),
          .rd_data(rd_word[g*WORD_W+:WORD_W])
      );

      wire [WORD_W-1:0] bank_word = rd_word[g*WORD_W+:WORD_W];
      assign look_bit[g] = bank_word[look_sel_q[g]] || look_fwd_q;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Dump beat by owner order
  // ---------------------------------------------------------------------------
  wire [WORD_W-1:0] word0 = rd_word[0*WORD_W+:WORD_W];
  wire [WORD_W-1:0] word1 = rd_word[1*WORD_W+:WORD_W];
  wire [WORD_W-1:0] word2 = rd_word[2*WORD_W+:WORD_W];
  wire [WORD_W-1:0] word3 = rd_word[3*WORD_W+:WORD_W];
  reg [WORD_W-1:0] dump_c;
  reg [ROW_W-1:0] row_a;
  reg [ROW_W-1:0] row_b;
  integer m;

  always @(*) begin
    dump_c = {WORD_W{1'b0}};
    row_a  = {ROW_W{1'b0}};
    row_b  = {ROW_W{1'b0}};
    case (dump_insts_q)
      3'd4: begin
        case (dump_beat_q[7:6])
          2'd0: dump_c = word0;
          2'd1: dump_c = word1;
          2'd2: dump_c = word2;
          default: dump_c = word3;
        endcase
      end
      3'd2: begin
        if (!dump_beat_q[7]) begin
          row_a = dump_beat_q[0] ? word0[ROW_W+:ROW_W] : word0[0+:ROW_W];
          row_b = dump_beat_q[0] ? word3[ROW_W+:ROW_W] : word3[0+:ROW_W];
        end else begin
          row_a = dump_beat_q[0] ? word1[ROW_W+:ROW_W] : word1[0+:ROW_W];
          row_b = dump_beat_q[0] ? word2[ROW_W+:ROW_W] : word2[0+:ROW_W];
        end
        dump_c = {row_b, row_a};
      end
      default: begin
        if (!dump_beat_q[0]) begin
          row_a = dump_beat_q[1] ? word0[ROW_W+:ROW_W] : word0[0+:ROW_W];
          row_b = dump_beat_q[1] ? word1[ROW_W+:ROW_W] : word1[0+:ROW_W];
        end else begin
          row_a = dump_beat_q[1] ? word2[ROW_W+:ROW_W] : word2[0+:ROW_W];
          row_b = dump_beat_q[1] ? word3[ROW_W+:ROW_W] : word3[0+:ROW_W];
        end
        for (m = 0; m < ROW_W; m = m + 1) begin
          dump_c[2*m]   = row_a[m];
          dump_c[2*m+1] = row_b[m];
        end
      end
    endcase
  end

  assign clearing  = clear_q;
  assign dump_data = dump_c;

  wire unused_ok = &{1'b0, dump_beat_q[5:2]};

endmodule
