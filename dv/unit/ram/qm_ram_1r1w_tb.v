// =============================================================================
// qm_ram_1r1w_tb.v : RAM wrapper against a model array
// =============================================================================
`timescale 1ns / 1ps

module qm_ram_check #(
    parameter integer DEPTH  = 8,
    parameter integer WIDTH  = 64,
    parameter integer MASK_W = 8,
    parameter integer SEED   = 1,
    parameter integer OPS    = 3000
) (
    input wire clk,
    output reg done,
    output reg [31:0] errors,
    output reg [31:0] reads
);

  localparam integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer GRAN = WIDTH / MASK_W;

  reg               wr_en;
  reg  [ADDR_W-1:0] wr_addr;
  reg  [ WIDTH-1:0] wr_data;
  reg  [MASK_W-1:0] wr_mask;
  reg               rd_en;
  reg  [ADDR_W-1:0] rd_addr;
  wire [ WIDTH-1:0] rd_data;

  qm_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .MASK_W(MASK_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_mask(wr_mask),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // ---------------------------------------------------------------------------
  // Model array and random draws
  // ---------------------------------------------------------------------------
  reg     [   WIDTH-1:0] model          [0:DEPTH-1];
  reg     [   WIDTH-1:0] expected;
  reg     [ WIDTH+31:0] draw;
  reg     [   WIDTH-1:0] bits;
  reg     [   WIDTH-1:0] data_next;
  reg     [  MASK_W-1:0] mask_next;
  reg                    pending;
  reg     [  ADDR_W-1:0] pending_addr;
  integer                seed;
  integer                step;
  integer                k;

  task random_word;
    begin
      draw = 0;
      for (k = 0; k < WIDTH; k = k + 32) draw = (draw << 32) | $unsigned($random(seed));
      data_next = draw[WIDTH-1:0];
    end
  endtask

  task random_mask;
    begin
      draw = $unsigned($random(seed));
      if (MASK_W > 32) draw = (draw << 32) | $unsigned($random(seed));
      mask_next = draw[MASK_W-1:0];
    end
  endtask

  // One cycle: check the read of the last cycle, then drive this one with the
  // data and mask drawn for it. The expected word is taken before this
  // cycle's write, because a read of the word being written returns the old
  // contents.
  task cycle;
    input do_write;
    input [ADDR_W-1:0] write_addr;
    input do_read;
    input [ADDR_W-1:0] read_addr;
    begin
      @(negedge clk);
      if (pending) begin
        reads = reads + 1;
        if (^rd_data === 1'bx || rd_data !== expected) begin
          errors = errors + 1;
          if (errors <= 5)
            $display("ERROR: DEPTH %0d WIDTH %0d MASK_W %0d read of %0d gave %h, model %h", DEPTH, WIDTH,
                     MASK_W, pending_addr, rd_data, expected);
        end
      end
      wr_en   = do_write;
      wr_addr = write_addr;
      wr_data = data_next;
      wr_mask = mask_next;
      rd_en   = do_read;
      rd_addr = read_addr;
      pending = do_read;
      pending_addr = read_addr;
      if (do_read) expected = model[read_addr];
      if (do_write) begin
        for (k = 0; k < WIDTH; k = k + 1) bits[k] = wr_mask[k/GRAN];
        model[write_addr] = (model[write_addr] & ~bits) | (wr_data & bits);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Fill, the directed word, random traffic, then a read of every word
  // ---------------------------------------------------------------------------
  initial begin
    seed    = SEED;
    done    = 1'b0;
    errors  = 0;
    reads   = 0;
    pending = 1'b0;
    wr_en   = 1'b0;
    rd_en   = 1'b0;
    wr_addr = 0;
    rd_addr = 0;
    wr_data = 0;
    wr_mask = 0;

    mask_next = {MASK_W{1'b1}};
    for (step = 0; step < DEPTH; step = step + 1) begin
      random_word;
      cycle(1'b1, step, 1'b0, 0);
    end

    data_next = 64'h0123456789abcdef;
    cycle(1'b1, 3 % DEPTH, 1'b0, 0);
    cycle(1'b0, 0, 1'b1, 3 % DEPTH);

    for (step = 0; step < OPS; step = step + 1) begin
      random_word;
      random_mask;
      cycle($random(seed) % 2 != 0, $unsigned($random(seed)) % DEPTH, $random(seed) % 4 != 0,
            $unsigned($random(seed)) % DEPTH);
    end

    for (step = 0; step < DEPTH; step = step + 1) cycle(1'b0, 0, 1'b1, step);
    cycle(1'b0, 0, 1'b0, 0);
    done = 1'b1;
  end

endmodule

module qm_ram_1r1w_tb;

  // Depths and widths with their mask widths
  localparam integer DEPTHS_N = 7;
  localparam integer WIDTHS_N = 3;
  localparam [DEPTHS_N*10-1:0] DEPTHS = {10'd512, 10'd200, 10'd128, 10'd64, 10'd32, 10'd16, 10'd8};
  localparam [WIDTHS_N*8-1:0] WIDTHS = {8'd130, 8'd40, 8'd64};
  localparam [WIDTHS_N*8-1:0] MASKS = {8'd10, 8'd5, 8'd8};
  localparam integer CHECKS = DEPTHS_N * WIDTHS_N;
  localparam integer LIMIT = 20000;

  reg               clk;
  wire [CHECKS-1:0] done;
  wire [      31:0] errors[0:CHECKS-1];
  wire [      31:0] reads [0:CHECKS-1];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  genvar d;
  genvar w;
  generate
    for (d = 0; d < DEPTHS_N; d = d + 1) begin : gen_depth
      for (w = 0; w < WIDTHS_N; w = w + 1) begin : gen_width
        qm_ram_check #(
            .DEPTH (DEPTHS[d*10+:10]),
            .WIDTH (WIDTHS[w*8+:8]),
            .MASK_W(MASKS[w*8+:8]),
            .SEED  (1 + d * WIDTHS_N + w)
        ) u_check (
            .clk   (clk),
            .done  (done[d*WIDTHS_N+w]),
            .errors(errors[d*WIDTHS_N+w]),
            .reads (reads[d*WIDTHS_N+w])
        );
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  integer cycles;
  integer total_errors;
  integer total_reads;
  integer c;

  initial begin
    cycles = 0;
    while (done !== {CHECKS{1'b1}} && cycles < LIMIT) begin
      @(posedge clk);
      cycles = cycles + 1;
    end
    total_errors = 0;
    total_reads  = 0;
    for (c = 0; c < CHECKS; c = c + 1) begin
      $display("DEPTH %0d WIDTH %0d MASK_W %0d: %0d reads, %0d errors", DEPTHS[(c/WIDTHS_N)*10+:10],
               WIDTHS[(c%WIDTHS_N)*8+:8], MASKS[(c%WIDTHS_N)*8+:8], reads[c], errors[c]);
      total_errors = total_errors + errors[c];
      total_reads  = total_reads + reads[c];
    end
    if (done !== {CHECKS{1'b1}}) $display("ERROR: not done after %0d cycles", LIMIT);
    if (done === {CHECKS{1'b1}} && total_errors == 0 && total_reads > 0)
      $display("PASS qm_ram_1r1w: %0d configurations, %0d reads", CHECKS, total_reads);
    else $display("FAIL qm_ram_1r1w: %0d errors in %0d reads", total_errors, total_reads);
    $finish;
  end

endmodule
