// =============================================================================
// qm_axi_regs_rbuf.v : read return buffer of one traffic class
// =============================================================================

module qm_axi_regs_rbuf #(
    parameter integer WIDTH = 259,
    parameter integer DEPTH = 16,
    parameter integer PTR_W = $clog2(DEPTH)
) (
    clk,
    rst_n,
    flush,
    in_valid,
    in_data,
    out_valid,
    out_ready,
    out_data
);

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire in_valid;
  input wire [WIDTH-1:0] in_data;
  output wire out_valid;
  input wire out_ready;
  output wire [WIDTH-1:0] out_data;

  // Writes are never refused, because the issuer reserves room for every burst.

  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [PTR_W:0] ram_cnt_q;
  reg rd_pend_q;
  reg [WIDTH-1:0] hold_q[0:1];
  reg [1:0] hold_cnt_q;
  reg hold_rd_q;
  reg hold_wr_q;
  wire [WIDTH-1:0] ram_rd_data;

  wire pop = out_valid && out_ready;

  // Held and in-flight entries
  wire [1:0] hold_next = hold_cnt_q - {1'b0, pop};
  wire ram_nonempty = (ram_cnt_q != {(PTR_W + 1) {1'b0}});
  wire rd_en = ram_nonempty && !flush && (({1'b0, hold_next} + {2'b00, rd_pend_q}) < 3'd2);

  qm_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .MASK_W(1)
  ) u_ram (
      .clk    (clk),
      .wr_en  (in_valid && !flush),
      .wr_addr(wr_ptr_q),
      .wr_data(in_data),
      .wr_mask(1'b1),
      .rd_en  (rd_en),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_rd_data)
  );

  // ---------------------------------------------------------------------------
  // RAM pointers
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q  <= {PTR_W{1'b0}};
      rd_ptr_q  <= {PTR_W{1'b0}};
      ram_cnt_q <= {(PTR_W + 1) {1'b0}};
      rd_pend_q <= 1'b0;
    end else if (flush) begin
      wr_ptr_q  <= {PTR_W{1'b0}};
      rd_ptr_q  <= {PTR_W{1'b0}};
      ram_cnt_q <= {(PTR_W + 1) {1'b0}};
      rd_pend_q <= 1'b0;
    end else begin
      if (in_valid) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (rd_en) rd_ptr_q <= rd_ptr_q + 1'b1;
      if (in_valid && !rd_en) ram_cnt_q <= ram_cnt_q + 1'b1;
      else if (!in_valid && rd_en) ram_cnt_q <= ram_cnt_q - 1'b1;
      rd_pend_q <= rd_en;
    end
  end

  // ---------------------------------------------------------------------------
  // Output entries
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_cnt_q <= 2'd0;
      hold_rd_q  <= 1'b0;
      hold_wr_q  <= 1'b0;
    end else if (flush) begin
      hold_cnt_q <= 2'd0;
      hold_rd_q  <= 1'b0;
      hold_wr_q  <= 1'b0;
    end else begin
      hold_cnt_q <= hold_next + {1'b0, rd_pend_q};
      if (pop) hold_rd_q <= !hold_rd_q;
      if (rd_pend_q) hold_wr_q <= !hold_wr_q;
    end
  end

  always @(posedge clk) begin
    if (rd_pend_q) hold_q[hold_wr_q] <= ram_rd_data;
  end

  assign out_valid = (hold_cnt_q != 2'd0);
  assign out_data  = hold_q[hold_rd_q];

endmodule
