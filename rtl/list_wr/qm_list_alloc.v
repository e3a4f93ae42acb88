// =============================================================================
// qm_list_alloc.v : list block allocator on the free ring
// =============================================================================

module qm_list_alloc #(
    parameter integer BANKS       = 4,
    parameter integer BUF         = 64,
    parameter integer CHUNK_BEATS = 4,
    parameter integer BUF_W       = $clog2(BUF)
) (
    clk,
    rst_n,
    cfg_ring_addr,
    cfg_ring_size,
    cfg_list_wm,
    job_start,
    epoch_release,
    job_done,
    job_abort,
    req,
    grant,
    block,
    stop_req,
    oom,
    idle,
    free_count,
    used_count,
    mc_ar_valid,
    mc_ar_ready,
    mc_ar_addr,
    mc_ar_len,
    mc_r_valid,
    mc_r_ready,
    mc_r_data,
    mc_r_last,
    mc_r_resp
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [QM_ADDR_W-1:0] cfg_ring_addr;
  input wire [QM_CFG_WORD_W-1:0] cfg_ring_size;
  input wire [QM_CFG_WORD_W-1:0] cfg_list_wm;
  input wire job_start;
  input wire epoch_release;
  input wire job_done;
  input wire job_abort;
  input wire [BANKS-1:0] req;
  output wire [BANKS-1:0] grant;
  output wire [BANKS*QM_BLOCK_NUM_W-1:0] block;
  output wire stop_req;
  output wire oom;
  output wire idle;
  output wire [QM_LW_COUNT_W-1:0] free_count;
  output wire [QM_LW_COUNT_W-1:0] used_count;
  output wire mc_ar_valid;
  input wire mc_ar_ready;
  output wire [QM_ADDR_W-1:0] mc_ar_addr;
  output wire [QM_LEN_W-1:0] mc_ar_len;
  input wire mc_r_valid;
  output wire mc_r_ready;
  input wire [QM_DATA_W-1:0] mc_r_data;
  input wire mc_r_last;
  input wire [QM_RESP_W-1:0] mc_r_resp;

  localparam integer PER_BEAT = QM_DATA_W / QM_BLOCK_NUM_W;
  localparam integer CHUNK = PER_BEAT * CHUNK_BEATS;
  localparam integer CNT_W = BUF_W + 1;
  localparam integer OUT_W = 4;
  localparam integer CHUNK_LEN = CHUNK_BEATS - 1;
  localparam integer FETCH_ROOM = BUF - CHUNK;
  localparam [OUT_W-1:0] OUT_MAX = {OUT_W{1'b1}};

  // ---------------------------------------------------------------------------
  // Ring and buffer state
  // ---------------------------------------------------------------------------
  reg                     run_q;
  reg                     oom_q;
  reg                     stop_q;
  reg     [         31:0] free_q;
  reg     [         31:0] used_q;
  reg     [         31:0] fetch_q;
  reg     [    CNT_W-1:0] inflight_q;
  reg     [    CNT_W-1:0] buffered_q;
  reg     [    BUF_W-1:0] cons_q;
  reg     [    BUF_W-1:0] fill_q;
  reg     [    OUT_W-1:0] out_q;
  reg     [    OUT_W-1:0] drop_q;
  reg                     ar_valid_q;
  reg     [QM_ADDR_W-1:0] ar_addr_q;
  reg     [         31:0] buf_q                                        [0:BUF-1];

  wire                    ar_fire = ar_valid_q && mc_ar_ready;
  wire                    r_fire = mc_r_valid;
  wire                    r_keep = r_fire && (drop_q == {OUT_W{1'b0}});
  wire                    r_end = r_fire && mc_r_last;

  // ---------------------------------------------------------------------------
  // Grants in bank order
  // ---------------------------------------------------------------------------
  reg     [    BANKS-1:0] grant_c;
  reg     [ BANKS*32-1:0] block_c;
  reg     [          2:0] rank;
  reg                     short_c;
  reg     [          2:0] taken_c;
  reg     [          2:0] free_cap_q;
  integer                 b;

  // Grants compare against the free count capped at four, kept in its own
  // register, so no 32-bit compare sits in the request path.
  function automatic [2:0] cap_free;
    input [31:0] count;
    begin
      cap_free = (|count[31:2]) ? 3'd4 : {1'b0, count[1:0]};
    end
  endfunction

  always @(*) begin
    rank    = 3'd0;
    grant_c = {BANKS{1'b0}};
    block_c = {BANKS * 32{1'b0}};
    short_c = 1'b0;
    for (b = 0; b < BANKS; b = b + 1) begin
      block_c[b*32+:32] = buf_q[cons_q+{{(BUF_W-3) {1'b0}}, rank}];
      if (req[b]) begin
        if (free_cap_q <= rank) short_c = 1'b1;
        if (run_q && !oom_q && ({{(CNT_W - 3) {1'b0}}, rank} < buffered_q) &&
            (rank < free_cap_q)) begin
          grant_c[b] = 1'b1;
        end
        rank = rank + 3'd1;
      end
    end
    taken_c = 3'd0;
    for (b = 0; b < BANKS; b = b + 1) begin
      taken_c = taken_c + {2'd0, grant_c[b]};
    end
  end

  // ---------------------------------------------------------------------------
  // Prefetch request
  // ---------------------------------------------------------------------------
  // The ring address and mask are copied every cycle. A fetch is never issued
  // in the job start cycle, so the copies are current whenever they are used,
  // and the configuration ports stay off the address adder.
  reg [QM_ADDR_W-1:0] ring_addr_q;
  reg [31:0] ring_mask_q;

  always @(posedge clk) begin
    ring_addr_q <= cfg_ring_addr;
    ring_mask_q <= cfg_ring_size - 32'd1;
  end

  wire [31:0] fetch_pos = fetch_q & ring_mask_q;
  // A burst is requested only while none waits for its grant. The grant comes
  // late through the read arbiter, and one burst of 32 entries every two
  // cycles is still far above the four entries a clock the banks can take.
  wire        fetch_ok = run_q && !job_abort && !job_start && !ar_valid_q &&
      (inflight_q <= FETCH_ROOM[CNT_W-1:0]) && (out_q != OUT_MAX) &&
      ({{(32 - CNT_W) {1'b0}}, inflight_q} < free_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_addr_q  <= 40'd0;
    end else if (fetch_ok) begin
      ar_valid_q <= 1'b1;
      ar_addr_q  <= ring_addr_q + {6'd0, fetch_pos, 2'b00};
    end else if (ar_fire) begin
      ar_valid_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Indices and counters
  // ---------------------------------------------------------------------------
  wire [CNT_W-1:0] taken_w = {{(CNT_W - 3) {1'b0}}, taken_c};
  wire [     31:0] free_next = epoch_release ? free_q + used_q : free_q - {29'd0, taken_c};
  wire [CNT_W-1:0] fill_w = r_keep ? PER_BEAT[CNT_W-1:0] : {CNT_W{1'b0}};
  wire [CNT_W-1:0] chunk_w = fetch_ok ? CHUNK[CNT_W-1:0] : {CNT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q      <= 1'b0;
      oom_q      <= 1'b0;
      stop_q     <= 1'b0;
      free_q     <= 32'd0;
      free_cap_q <= 3'd0;
      used_q     <= 32'd0;
      fetch_q    <= 32'd0;
      inflight_q <= {CNT_W{1'b0}};
      buffered_q <= {CNT_W{1'b0}};
      cons_q     <= {BUF_W{1'b0}};
      fill_q     <= {BUF_W{1'b0}};
    end else if (job_abort) begin
      run_q      <= 1'b0;
      oom_q      <= 1'b0;
      stop_q     <= 1'b0;
      inflight_q <= {CNT_W{1'b0}};
      buffered_q <= {CNT_W{1'b0}};
    end else if (job_start) begin
      run_q      <= 1'b1;
      oom_q      <= 1'b0;
      stop_q     <= 1'b0;
      free_q     <= cfg_ring_size;
      free_cap_q <= cap_free(cfg_ring_size);
      used_q     <= 32'd0;
      fetch_q    <= 32'd0;
      inflight_q <= {CNT_W{1'b0}};
      buffered_q <= {CNT_W{1'b0}};
      cons_q     <= {BUF_W{1'b0}};
      fill_q     <= {BUF_W{1'b0}};
    end else begin
      // The run ends with the job, so the next descriptor can change the ring
      if (job_done) run_q <= 1'b0;
      if (run_q && short_c) oom_q <= 1'b1;
      stop_q     <= run_q && !epoch_release && (free_q < cfg_list_wm);
      free_q     <= free_next;
      free_cap_q <= cap_free(free_next);
      if (epoch_release) used_q <= 32'd0;
      else used_q <= used_q + {29'd0, taken_c};
      if (fetch_ok) fetch_q <= fetch_q + CHUNK;
      inflight_q <= inflight_q + chunk_w - taken_w;
      buffered_q <= buffered_q + fill_w - taken_w;
      cons_q     <= cons_q + {{(BUF_W - 3) {1'b0}}, taken_c};
      if (r_keep) fill_q <= fill_q + PER_BEAT[BUF_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Read tracking
  // ---------------------------------------------------------------------------
  // A request is counted from the cycle it is loaded into the AR register. A
  // job start or abort leaves such requests in flight, so their data is
  // counted off and dropped instead of landing in the new buffer.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q  <= {OUT_W{1'b0}};
      drop_q <= {OUT_W{1'b0}};
    end else begin
      out_q <= out_q + {{(OUT_W - 1) {1'b0}}, fetch_ok} - {{(OUT_W - 1) {1'b0}}, r_end};
      if (job_abort || job_start) begin
        drop_q <= out_q - {{(OUT_W - 1) {1'b0}}, r_end};
      end else if (r_end && drop_q != {OUT_W{1'b0}}) begin
        drop_q <= drop_q - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Prefetch buffer
  // ---------------------------------------------------------------------------
  integer e;
  always @(posedge clk) begin
    if (r_keep) begin
      for (e = 0; e < PER_BEAT; e = e + 1) begin
        buf_q[fill_q+e[BUF_W-1:0]] <= mc_r_data[e*32+:32];
      end
    end
  end

  assign grant       = grant_c;
  assign block       = block_c;
  assign stop_req    = stop_q;
  assign oom         = oom_q;
  assign idle        = (out_q == {OUT_W{1'b0}});
  assign free_count  = free_q;
  assign used_count  = used_q;
  assign mc_ar_valid = ar_valid_q;
  assign mc_ar_addr  = ar_addr_q;
  assign mc_ar_len   = CHUNK_LEN[1:0];
  assign mc_r_ready  = 1'b1;

  wire unused_ok = &{1'b0, mc_r_resp};

endmodule
