// =============================================================================
// qm_zs_quad.v : early test datapath of one quad
// =============================================================================

module qm_zs_quad (
    clk,
    acc_depth,
    acc_wdata,
    s0_bank,
    s0_bypass,
    s1_from3,
    s1_from4,
    s1_from5,
    s1_from_clear,
    rd_data,
    clear_cfg,
    st_ztest,
    st_zfunc,
    st_zwrite,
    st_sten,
    s1_face,
    s2_tested,
    s2_pass,
    s3_data,
    s3_depth
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../zs/qm_zs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NQ = QM_QUAD_MASK_W;
  localparam integer SW = QM_ZS_SAMPLE_W;
  localparam integer COL_W = 64;
  localparam integer QUAD_COLS = ZS_QUAD_W / COL_W;

  input wire clk;
  input wire [NQ*QM_Z_W-1:0] acc_depth;
  input wire [ZS_QUAD_W-1:0] acc_wdata;
  input wire [ZS_BANK_W-1:0] s0_bank;
  input wire s0_bypass;
  input wire s1_from3;
  input wire s1_from4;
  input wire s1_from5;
  input wire s1_from_clear;
  input wire [ZS_BANKS*ZS_QUAD_W-1:0] rd_data;
  input wire [SW-1:0] clear_cfg;
  input wire st_ztest;
  input wire [QM_CMP_W-1:0] st_zfunc;
  input wire st_zwrite;
  input wire st_sten;
  input wire [QM_SF_W-1:0] s1_face;
  input wire [NQ-1:0] s2_tested;
  output wire [NQ-1:0] s2_pass;
  output wire [ZS_QUAD_W-1:0] s3_data;
  output wire [NQ*QM_Z_W-1:0] s3_depth;

  // ---------------------------------------------------------------------------
  // Stages 0 and 1: depths and write data
  // ---------------------------------------------------------------------------
  reg [NQ*QM_Z_W-1:0] s0_depth_s0;
  reg [ZS_QUAD_W-1:0] s0_wdata_s0;
  reg [NQ*QM_Z_W-1:0] s1_depth_s1;
  reg [ZS_QUAD_W-1:0] s1_wdata_s1;

  always @(posedge clk) begin
    s0_depth_s0 <= acc_depth;
    s0_wdata_s0 <= acc_wdata;
    s1_depth_s1 <= s0_depth_s0;
    s1_wdata_s1 <= s0_wdata_s0;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: bank pick, forward and test
  // ---------------------------------------------------------------------------
  reg [NQ*QM_Z_W-1:0] s2_depth_s2;
  reg [ZS_QUAD_W-1:0] s2_rd_s2;
  reg [ZS_QUAD_W-1:0] s3_data_s3;
  reg [NQ*QM_Z_W-1:0] s3_depth_s3;
  reg [ZS_QUAD_W-1:0] s4_data_s4;
  reg [ZS_QUAD_W-1:0] s5_data_s5;
  wire [ZS_QUAD_W-1:0] s2_old;
  wire [QUAD_COLS*(ZS_BANKS+1)-1:0] bank_sel_all;
  wire [QUAD_COLS*5-1:0] source_all;

  always @(posedge clk) begin
    s2_depth_s2 <= s1_depth_s1;
  end

  // The slice registers the clear value from the configuration itself, in
  // the same cycle as the copy in qm_zs, so that its forward into the stage 2
  // test starts at a flop of the slice and not at a port.
  reg [SW-1:0] clear_word;

  always @(posedge clk) begin
    clear_word <= clear_cfg;
  end

  // Every 64-bit column takes its own copy of the bank and source selects,
  // so no select net drives more than one column of multiplexers.
  genvar gc;
  generate
    for (gc = 0; gc < QUAD_COLS; gc = gc + 1) begin : gen_col
      reg [ZS_BANKS:0] bank_sel_q;
      reg              from3_q;
      reg              from4_q;
      reg              from5_q;
      reg              from_clear_q;
      reg              from_bank_q;

      (* keep *)
      always @(posedge clk) begin
        bank_sel_q[0] <= !s0_bypass && (s0_bank == 2'd0);
        bank_sel_q[1] <= !s0_bypass && (s0_bank == 2'd1);
        bank_sel_q[2] <= !s0_bypass && (s0_bank == 2'd2);
        bank_sel_q[3] <= !s0_bypass && (s0_bank == 2'd3);
        bank_sel_q[4] <= s0_bypass;
        from3_q <= s1_from3;
        from4_q <= s1_from4;
        from5_q <= s1_from5;
        from_clear_q <= s1_from_clear;
        from_bank_q <= !s1_from3 && !s1_from4 && !s1_from5 && !s1_from_clear;
      end

      wire [COL_W-1:0] bank_col =
          ({COL_W{bank_sel_q[0]}} & rd_data[0*ZS_QUAD_W+gc*COL_W+:COL_W]) |
          ({COL_W{bank_sel_q[1]}} & rd_data[1*ZS_QUAD_W+gc*COL_W+:COL_W]) |
          ({COL_W{bank_sel_q[2]}} & rd_data[2*ZS_QUAD_W+gc*COL_W+:COL_W]) |
          ({COL_W{bank_sel_q[3]}} & rd_data[3*ZS_QUAD_W+gc*COL_W+:COL_W]) |
          ({COL_W{bank_sel_q[4]}} & s1_wdata_s1[gc*COL_W+:COL_W]);

      always @(posedge clk) begin
        s2_rd_s2[gc*COL_W+:COL_W] <= bank_col;
      end

      assign bank_sel_all[gc*(ZS_BANKS+1)+:ZS_BANKS+1] = bank_sel_q;
      assign source_all[gc*5+:5] = {from_bank_q, from_clear_q, from5_q, from4_q, from3_q};

      assign s2_old[gc*COL_W+:COL_W] =
          ({COL_W{from3_q}} & s3_data_s3[gc*COL_W+:COL_W]) |
          ({COL_W{from4_q}} & s4_data_s4[gc*COL_W+:COL_W]) |
          ({COL_W{from5_q}} & s5_data_s5[gc*COL_W+:COL_W]) |
          ({COL_W{from_clear_q}} & {(COL_W / SW) {clear_word}}) |
          ({COL_W{from_bank_q}} & s2_rd_s2[gc*COL_W+:COL_W]);
    end
  endgenerate

  // Select copies for the checker, which also compares bank_sel_first
  // across the quads
  function automatic one_hot(input [4:0] value);
    one_hot = (value != 5'd0) && ((value & (value - 5'd1)) == 5'd0);
  endfunction

  wire [ZS_BANKS:0] bank_sel_first = bank_sel_all[0+:ZS_BANKS+1];
  reg select_check;
  integer n;
  always @(*) begin
    select_check = 1'b1;
    for (n = 0; n < QUAD_COLS; n = n + 1) begin
      if (!one_hot(
              bank_sel_all[n*(ZS_BANKS+1)+:ZS_BANKS+1]
          ) || !one_hot(
              source_all[n*5+:5]
          ) || (bank_sel_all[n*(ZS_BANKS+1)+:ZS_BANKS+1] != bank_sel_first) ||
              (source_all[n*5+:5] != source_all[0+:5])) begin
        select_check = 1'b0;
      end
    end
  end

  wire               unused_check = &{1'b0, select_check};

  // State and face copy of this quad
  reg                ztest_q;
  reg  [        2:0] zfunc_q;
  reg                zwrite_q;
  reg                sten_q;
  reg  [QM_SF_W-1:0] face_q;

  (* keep *)
  always @(posedge clk) begin
    ztest_q  <= st_ztest;
    zfunc_q  <= st_zfunc;
    zwrite_q <= st_zwrite;
    sten_q   <= st_sten;
    face_q   <= s1_face;
  end

  wire [ZS_QUAD_W-1:0] s2_result;

  genvar g;
  generate
    for (g = 0; g < NQ; g = g + 1) begin : gen_sample
      qm_zs_sample u_sample (
          .covered(s2_tested[g]),
          .depth  (s2_depth_s2[g*QM_Z_W+:QM_Z_W]),
          .stored (s2_old[g*SW+:SW]),
          .ztest  (ztest_q),
          .zfunc  (zfunc_q),
          .zwrite (zwrite_q),
          .sten   (sten_q),
          .face   (face_q),
          .pass   (s2_pass[g]),
          .result (s2_result[g*SW+:SW])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stages 3 to 5: result and write history
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    s3_data_s3  <= s2_result;
    s3_depth_s3 <= s2_depth_s2;
    s4_data_s4  <= s3_data_s3;
    s5_data_s5  <= s4_data_s4;
  end

  assign s3_data  = s3_data_s3;
  assign s3_depth = s3_depth_s3;

endmodule
