// =============================================================================
// alloc_fv.sv : formal harness of the list block allocator
// =============================================================================

module alloc_fv (
    input logic clk
);

  localparam integer BANKS = 2;
  localparam integer SIZE = 8;
  localparam integer BUF = 8;
  localparam integer CHUNK_BEATS = 1;
  localparam integer PER_BEAT = 8;
  localparam integer QDEPTH = 4;
  localparam logic [39:0] RING_ADDR = 40'h10_0000_0100;

  // ---------------------------------------------------------------------------
  // Free inputs
  // ---------------------------------------------------------------------------
  (* anyconst *) logic [28:0] base;
  (* anyseq *) logic [BANKS-1:0] req;
  (* anyseq *) logic job_start;
  (* anyseq *) logic epoch_release;
  (* anyseq *) logic job_done;
  (* anyseq *) logic ar_ready;
  (* anyseq *) logic r_go;

  logic rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // ---------------------------------------------------------------------------
  // Allocator
  // ---------------------------------------------------------------------------
  logic [   BANKS-1:0] grant;
  logic [BANKS*32-1:0] block;
  logic                ar_valid;
  logic [        39:0] ar_addr;
  logic [         1:0] ar_len;
  logic                r_valid;
  logic [       255:0] r_data;
  logic                stop_req;
  logic                oom;
  logic                idle;
  logic [        31:0] free_count;
  logic [        31:0] used_count;
  logic                r_ready;

  qm_list_alloc #(
      .BANKS      (BANKS),
      .BUF        (BUF),
      .CHUNK_BEATS(CHUNK_BEATS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_ring_addr(RING_ADDR),
      .cfg_ring_size(SIZE),
      .cfg_list_wm  (32'd4),
      .job_start    (job_start),
      .epoch_release(epoch_release),
      .job_done     (job_done),
      .job_abort    (1'b0),
      .req          (req),
      .grant        (grant),
      .block        (block),
      .stop_req     (stop_req),
      .oom          (oom),
      .idle         (idle),
      .free_count   (free_count),
      .used_count   (used_count),
      .mc_ar_valid  (ar_valid),
      .mc_ar_ready  (ar_ready),
      .mc_ar_addr   (ar_addr),
      .mc_ar_len    (ar_len),
      .mc_r_valid   (r_valid),
      .mc_r_ready   (r_ready),
      .mc_r_data    (r_data),
      .mc_r_last    (1'b1),
      .mc_r_resp    (2'd0)
  );

  // ---------------------------------------------------------------------------
  // Ring memory: entry i holds {base, i}, so entries are distinct
  // ---------------------------------------------------------------------------
  logic [39:0] q_addr                         [QDEPTH];
  logic [ 2:0] q_count;
  wire         ar_fire = ar_valid && ar_ready;
  wire         r_fire = r_valid;
  wire  [ 2:0] q_pos = q_addr[0][4:2];

  assign r_valid = (q_count != 3'd0) && r_go;

  always @(*) begin
    for (int e = 0; e < PER_BEAT; e++) r_data[e*32+:32] = {base, q_pos | 3'(e)};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      q_count <= 3'd0;
    end else begin
      if (r_fire) begin
        for (int i = 0; i < QDEPTH - 1; i++) q_addr[i] <= q_addr[i+1];
      end
      if (ar_fire) q_addr[q_count-(r_fire?3'd1 : 3'd0)] <= ar_addr;
      q_count <= q_count + (ar_fire ? 3'd1 : 3'd0) - (r_fire ? 3'd1 : 3'd0);
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  logic started;
  always @(posedge clk) begin
    if (!rst_n) started <= 1'b0;
    else if (job_start) started <= 1'b1;
  end

  always @(*) begin
    assume (!(job_start && epoch_release));
    assume (!(job_start && job_done));
    if (job_start || epoch_release) assume (req == '0);
    if (!rst_n) assume (!job_start);
    // Job starts only after earlier prefetch has drained
    if (job_start) assume (q_count == 3'd0 && !ar_valid);
  end

  // ---------------------------------------------------------------------------
  // Ownership record of ring positions in this epoch
  // ---------------------------------------------------------------------------
  logic [SIZE-1:0] held;
  logic [     2:0] taken_total;
  logic [     3:0] held_count;
  logic [     2:0] rank;
  logic [SIZE-1:0] held_next;
  logic [     2:0] pos;
  logic            twice;
  logic            wrong_data;

  always @(*) begin
    held_next  = held;
    rank       = 3'd0;
    twice      = 1'b0;
    wrong_data = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      pos = taken_total + rank[1:0];
      if (grant[b]) begin
        if (held_next[pos]) twice = 1'b1;
        if (block[b*32+:32] != {base, pos}) wrong_data = 1'b1;
        held_next[pos] = 1'b1;
        rank = rank + 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_start) begin
      held        <= '0;
      taken_total <= 3'd0;
      held_count  <= 4'd0;
    end else if (epoch_release) begin
      held       <= '0;
      held_count <= 4'd0;
    end else begin
      held        <= held_next;
      taken_total <= taken_total + rank;
      held_count  <= held_count + {1'b0, rank};
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && started && !job_start) begin
      // No ring position, hence no block, is handed out twice in an epoch
      assert (!twice);
      // Every block handed out is the ring entry at the consumer position
      assert (!wrong_data);
      // None lost: free plus taken equals the ring size, and a release
      // returns every block taken
      assert (free_count + used_count == SIZE);
      assert (used_count == {28'd0, held_count});
      // Grants only to requests
      assert ((grant & ~req) == '0);
    end
  end

endmodule
