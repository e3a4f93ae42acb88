// =============================================================================
// qm_zs_pick.v : late old data of one 64-bit column
// =============================================================================

module qm_zs_pick (
    clk,
    from_bank_next,
    source_next,
    from3_next,
    from4_next,
    from5_next,
    from_clear_next,
    rd_data,
    from3_data,
    from4_data,
    from5_data,
    clear_word,
    old_data
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../zs/qm_zs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COL_W = 64;
  localparam integer SOURCES = ZS_BANKS * ZS_QUADS;
  localparam integer SW = QM_ZS_SAMPLE_W;

  input wire clk;
  input wire from_bank_next;
  input wire [ZS_BANK_W+ZS_QUAD_SEL_W-1:0] source_next;
  input wire from3_next;
  input wire from4_next;
  input wire from5_next;
  input wire from_clear_next;
  input wire [SOURCES*COL_W-1:0] rd_data;
  input wire [COL_W-1:0] from3_data;
  input wire [COL_W-1:0] from4_data;
  input wire [COL_W-1:0] from5_data;
  input wire [SW-1:0] clear_word;
  output wire [COL_W-1:0] old_data;

  // Selects
  reg [SOURCES-1:0] src_q;
  reg               from3_q;
  reg               from4_q;
  reg               from5_q;
  reg               from_clear_q;

  (* keep *)
  always @(posedge clk) begin
    src_q        <= {{(SOURCES - 1) {1'b0}}, from_bank_next} << source_next;
    from3_q      <= from3_next;
    from4_q      <= from4_next;
    from5_q      <= from5_next;
    from_clear_q <= from_clear_next;
  end

  // Bank quads and forwarded writes
  wire [COL_W-1:0] bank_term[0:SOURCES];
  assign bank_term[0] = {COL_W{1'b0}};

  genvar gb;
  generate
    for (gb = 0; gb < SOURCES; gb = gb + 1) begin : gen_source
      assign bank_term[gb+1] = bank_term[gb] | ({COL_W{src_q[gb]}} & rd_data[gb*COL_W+:COL_W]);
    end
  endgenerate

  assign old_data = bank_term[SOURCES] |
                    ({COL_W{from3_q}} & from3_data) |
                    ({COL_W{from4_q}} & from4_data) |
                    ({COL_W{from5_q}} & from5_data) |
                    ({COL_W{from_clear_q}} & {(COL_W / SW) {clear_word}});

  // Select copy for the checker
  wire [SOURCES+3:0] source = {src_q, from3_q, from4_q, from5_q, from_clear_q};
  wire select_check = (source != {(SOURCES + 4) {1'b0}}) &&
                      ((source & (source - 1'b1)) == {(SOURCES + 4) {1'b0}});
  wire unused_check = &{1'b0, select_check};

endmodule
