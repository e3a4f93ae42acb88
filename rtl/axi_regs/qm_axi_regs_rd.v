// =============================================================================
// qm_axi_regs_rd.v : read arbitration, credits and return buffers
// =============================================================================

// Layout block boundary
(* keep_hierarchy *)
module qm_axi_regs_rd #(
    parameter integer REQS = 5
) (
    clk,
    rst_n,
    flush,
    hold,
    stop,
    req_valid,
    req_ready,
    req_addr,
    req_len,
    ret_valid,
    ret_ready,
    ret_data,
    ret_last,
    ret_resp,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    err_valid,
    err_class,
    err_addr,
    err_resp,
    ar_pending,
    idle
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire hold;
  input wire stop;
  input wire [REQS-1:0] req_valid;
  output wire [REQS-1:0] req_ready;
  input wire [REQS*QM_ADDR_W-1:0] req_addr;
  input wire [REQS*QM_LEN_W-1:0] req_len;
  output wire [REQS-1:0] ret_valid;
  input wire [REQS-1:0] ret_ready;
  output wire [REQS*QM_DATA_W-1:0] ret_data;
  output wire [REQS-1:0] ret_last;
  output wire [REQS*QM_RESP_W-1:0] ret_resp;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  output wire [QM_AXI_ID_W-1:0] m_axi_arid;
  output wire [QM_ADDR_W-1:0] m_axi_araddr;
  output wire [QM_AXI_LEN_W-1:0] m_axi_arlen;
  output wire [QM_AXI_SIZE_W-1:0] m_axi_arsize;
  output wire [QM_AXI_BURST_W-1:0] m_axi_arburst;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  input wire [QM_AXI_ID_W-1:0] m_axi_rid;
  input wire [QM_DATA_W-1:0] m_axi_rdata;
  input wire [QM_RESP_W-1:0] m_axi_rresp;
  input wire m_axi_rlast;
  output wire err_valid;
  output wire [QM_CLS_W-1:0] err_class;
  output wire [QM_ADDR_W-1:0] err_addr;
  output wire [QM_RESP_W-1:0] err_resp;
  output wire ar_pending;
  output wire idle;

  // Requesters 0 and 1 share the control class, the others map one to one
  localparam integer CLASSES = 4;
  localparam integer CREDITS = 64;
  localparam integer RB_W = QM_DATA_W + 1 + QM_RESP_W;
  localparam integer RB_LAST = QM_DATA_W;
  localparam integer RB_RESP = QM_DATA_W + 1;
  localparam integer OST_W = 7;
  localparam integer BEAT_W = 9;
  localparam integer ROUTE_D = 16;
  localparam integer RR_W = 3;
  localparam integer LENS = 1 << QM_LEN_W;
  localparam [2:0] AXSIZE_32B = 3'd5;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [1:0] RESP_OKAY = 2'b00;

  // Return buffer beats and reserved credits per class, class per requester
  localparam [39:0] BUF_MAP = {10'd32, 10'd64, 10'd256, 10'd16};
  localparam [27:0] RES_MAP = {7'd4, 7'd8, 7'd8, 7'd4};
  localparam [9:0] CLASS_MAP = {2'd3, 2'd2, 2'd1, 2'd0, 2'd0};

  // Burst address RAM regions
  localparam integer ADDR_RAM_D = 176;
  localparam [31:0] REGION_FIRST = {8'd128, 8'd64, 8'd0, 8'd160};
  localparam [31:0] REGION_LAST = {8'd159, 8'd127, 8'd63, 8'd175};
  localparam [27:0] OST_MAP = {7'd32, 7'd64, 7'd64, 7'd16};

  integer i;

  reg ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Credits and buffer room
  // ---------------------------------------------------------------------------
  // A class below its reserve may always take a credit. Above it, a class may
  // take one only if the credits left still cover the unused reserve of every
  // other class that is active, so one class alone can hold all 64.
  reg     [  OST_W-1:0] ost_q     [0:CLASSES-1];
  reg     [ BEAT_W-1:0] alloc_q   [0:CLASSES-1];
  reg     [  OST_W-1:0] total_q;
  reg     [CLASSES-1:0] active_q;
  reg     [  OST_W-1:0] unused    [0:CLASSES-1];
  reg     [    OST_W:0] held;
  reg     [CLASSES-1:0] credit_ok;
  wire    [CLASSES-1:0] ost_room;
  integer               j;

  always @* begin
    for (i = 0; i < CLASSES; i = i + 1) begin
      unused[i] = (active_q[i] && (ost_q[i] < RES_MAP[7*i+:7])) ? RES_MAP[7*i+:7] - ost_q[i] :
                                                                 {OST_W{1'b0}};
    end
    for (i = 0; i < CLASSES; i = i + 1) begin
      held = {1'b0, total_q};
      for (j = 0; j < CLASSES; j = j + 1) begin
        if (j != i) held = held + {1'b0, unused[j]};
      end
      credit_ok[i] = (total_q < CREDITS[OST_W-1:0]) &&
          ((ost_q[i] < RES_MAP[7*i+:7]) || (held < CREDITS[OST_W:0]));
    end
  end

  // Room for every burst length is taken from the allocation count alone, so
  // that a request length only selects a flag on its way to the ready outputs.
  reg [CLASSES*LENS-1:0] room_ok;
  reg [        BEAT_W:0] room_need;
  reg [     CLASSES-1:0] class_open;

  always @* begin
    for (i = 0; i < CLASSES; i = i + 1) begin
      for (j = 0; j < LENS; j = j + 1) begin
        room_need = {1'b0, alloc_q[i]} + j[BEAT_W:0] + {{BEAT_W{1'b0}}, 1'b1};
        room_ok[LENS*i+j] = (room_need <= BUF_MAP[10*i+:10]);
      end
      class_open[i] = credit_ok[i] && ost_room[i] && ready_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------
  reg             ar_valid_q;
  reg  [     1:0] ar_class_q;
  reg  [    39:0] ar_addr_q;
  reg  [     1:0] ar_len_q;
  reg  [RR_W-1:0] rr_q;
  reg             local_q;
  reg  [     1:0] local_beat_q;

  // After the issue stop a request is answered here, one burst at a time and
  // only once every read of the port has returned, so its beats queue behind
  // the real ones of its class.
  wire            local_free = !ar_valid_q && !local_q && (total_q == {OST_W{1'b0}});
  wire            ar_load = stop ? local_free : ((!ar_valid_q || m_axi_arready) && !local_q);

  reg  [REQS-1:0] eligible;
  reg  [REQS-1:0] after_last;
  reg  [REQS-1:0] candidates;
  reg  [REQS-1:0] pick;
  reg             taken;
  reg  [RR_W-1:0] grant_idx;
  reg             grant_any;

  // Round robin, one-hot
  always @* begin
    for (i = 0; i < REQS; i = i + 1) begin
      eligible[i] = req_valid[i] && class_open[CLASS_MAP[2*i+:2]] &&
          room_ok[{CLASS_MAP[2*i+:2], req_len[2*i+:2]}] && !hold;
      after_last[i] = (i[RR_W-1:0] > rr_q);
    end
    grant_any  = |eligible;
    candidates = (|(eligible & after_last)) ? (eligible & after_last) : eligible;

    taken      = 1'b0;
    grant_idx  = {RR_W{1'b0}};
    for (i = 0; i < REQS; i = i + 1) begin
      pick[i] = candidates[i] && !taken;
      if (pick[i]) grant_idx = i[RR_W-1:0];
      taken = taken || candidates[i];
    end
  end

  wire        grant = ar_load && grant_any;
  wire [ 1:0] grant_class = CLASS_MAP[2*grant_idx+:2];
  wire [ 1:0] grant_len = req_len[2*grant_idx+:2];
  wire [39:0] grant_addr = req_addr[40*grant_idx+:40];

  assign req_ready = pick & {REQS{ar_load}};

  genvar g;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      rr_q       <= {RR_W{1'b0}};
    end else begin
      if (stop) begin
        if (m_axi_arready) ar_valid_q <= 1'b0;
      end else if (ar_load) begin
        ar_valid_q <= grant;
      end
      if (grant) rr_q <= grant_idx;
    end
  end

  always @(posedge clk) begin
    if (grant) begin
      ar_class_q <= grant_class;
      ar_addr_q  <= grant_addr;
      ar_len_q   <= grant_len;
    end
  end

  assign m_axi_arvalid = ar_valid_q;
  assign ar_pending    = ar_valid_q && !m_axi_arready;
  assign m_axi_arid    = {2'b00, ar_class_q};
  assign m_axi_araddr  = ar_addr_q;
  assign m_axi_arlen   = {6'd0, ar_len_q};
  assign m_axi_arsize  = AXSIZE_32B;
  assign m_axi_arburst = BURST_INCR;

  // ---------------------------------------------------------------------------
  // Return beats
  // ---------------------------------------------------------------------------
  assign m_axi_rready = ready_q;

  // Local beats carry zero data and OKAY, and give way to any port beat
  wire local_fire = local_q && !m_axi_rvalid;
  wire local_last = (local_beat_q == ar_len_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_q      <= 1'b0;
      local_beat_q <= 2'd0;
    end else if (stop && grant) begin
      local_q      <= 1'b1;
      local_beat_q <= 2'd0;
    end else if (local_fire) begin
      if (local_last) local_q <= 1'b0;
      local_beat_q <= local_beat_q + 2'd1;
    end
  end

  wire r_fire = (m_axi_rvalid && ready_q && (m_axi_rid[3:2] == 2'b00)) || local_fire;
  wire [1:0] r_class = local_fire ? ar_class_q : m_axi_rid[1:0];
  wire r_last = local_fire ? local_last : m_axi_rlast;
  wire [1:0] r_resp = local_fire ? RESP_OKAY : m_axi_rresp;
  wire [RB_W-1:0] r_beat = {r_resp, r_last, local_fire ? {QM_DATA_W{1'b0}} : m_axi_rdata};

  wire [CLASSES-1:0] rb_valid;
  wire [CLASSES-1:0] rb_pop;
  wire [RB_W-1:0] rb_data[0:CLASSES-1];

  generate
    for (g = 0; g < CLASSES; g = g + 1) begin : gen_class
      localparam [1:0] CLS = g;
      localparam integer BEATS = {22'd0, BUF_MAP[10*g+:10]};

      qm_axi_regs_rbuf #(
          .WIDTH(RB_W),
          .DEPTH(BEATS)
      ) u_rbuf (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (flush),
          .in_valid (r_fire && (r_class == CLS)),
          .in_data  (r_beat),
          .out_valid(rb_valid[g]),
          .out_ready(rb_pop[g]),
          .out_data (rb_data[g])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Burst addresses in issue order, for error capture
  // ---------------------------------------------------------------------------
  // Each class has a ring in one RAM. An address is written in the cycle
  // after its grant, which is still before the first beat of its burst can
  // arrive, and the ring head is read only for a beat with an error.
  reg         push_q;
  reg  [ 7:0] tail_q    [0:CLASSES-1];
  reg  [ 7:0] head_q    [0:CLASSES-1];
  wire [39:0] head_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) push_q <= 1'b0;
    else push_q <= grant;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < CLASSES; i = i + 1) begin
        tail_q[i] <= REGION_FIRST[8*i+:8];
        head_q[i] <= REGION_FIRST[8*i+:8];
      end
    end else if (flush) begin
      for (i = 0; i < CLASSES; i = i + 1) begin
        tail_q[i] <= REGION_FIRST[8*i+:8];
        head_q[i] <= REGION_FIRST[8*i+:8];
      end
    end else begin
      for (i = 0; i < CLASSES; i = i + 1) begin
        if (push_q && (ar_class_q == i[1:0])) begin
          tail_q[i] <= (tail_q[i] == REGION_LAST[8*i+:8]) ? REGION_FIRST[8*i+:8] : tail_q[i] + 8'd1;
        end
        if (r_fire && r_last && (r_class == i[1:0])) begin
          head_q[i] <= (head_q[i] == REGION_LAST[8*i+:8]) ? REGION_FIRST[8*i+:8] : head_q[i] + 8'd1;
        end
      end
    end
  end

  qm_ram_1r1w #(
      .DEPTH (ADDR_RAM_D),
      .WIDTH (40),
      .MASK_W(1)
  ) u_addr (
      .clk    (clk),
      .wr_en  (push_q),
      .wr_addr(tail_q[ar_class_q]),
      .wr_data(ar_addr_q),
      .wr_mask(1'b1),
      .rd_en  (r_fire && r_resp[1]),
      .rd_addr(head_q[r_class]),
      .rd_data(head_addr)
  );

  generate
    for (g = 0; g < CLASSES; g = g + 1) begin : gen_ost_room
      assign ost_room[g] = (ost_q[g] != OST_MAP[7*g+:7]);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  wire r_end = r_fire && r_last;

  // Active classes
  reg [CLASSES-1:0] waiting;

  always @* begin
    waiting = {CLASSES{1'b0}};
    for (i = 0; i < REQS; i = i + 1) begin
      if (req_valid[i]) waiting[CLASS_MAP[2*i+:2]] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_q  <= {OST_W{1'b0}};
      active_q <= {CLASSES{1'b0}};
    end else begin
      if (grant && !r_end) total_q <= total_q + 1'b1;
      else if (!grant && r_end) total_q <= total_q - 1'b1;
      for (i = 0; i < CLASSES; i = i + 1) begin
        active_q[i] <= waiting[i] || (ost_q[i] != {OST_W{1'b0}});
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < CLASSES; i = i + 1) begin
        ost_q[i]   <= {OST_W{1'b0}};
        alloc_q[i] <= {BEAT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < CLASSES; i = i + 1) begin
        if (grant && (grant_class == i[1:0]) && !(r_fire && (r_class == i[1:0]) && r_last)) begin
          ost_q[i] <= ost_q[i] + 1'b1;
        end else if (!(grant && (grant_class == i[1:0])) && r_fire && (r_class == i[1:0]) &&
                     r_last) begin
          ost_q[i] <= ost_q[i] - 1'b1;
        end
        if (flush) begin
          alloc_q[i] <= {BEAT_W{1'b0}};
        end else begin
          alloc_q[i] <= alloc_q[i] +
              ((grant && (grant_class == i[1:0])) ? {{(BEAT_W - 2) {1'b0}}, grant_len} + 1'b1 :
                                               {BEAT_W{1'b0}}) -
              {{(BEAT_W - 1) {1'b0}}, rb_pop[i]};
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Error capture
  // ---------------------------------------------------------------------------
  reg       err_valid_q;
  reg [2:0] err_class_q;
  reg [1:0] err_resp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) err_valid_q <= 1'b0;
    else err_valid_q <= r_fire && r_resp[1];
  end

  always @(posedge clk) begin
    err_class_q <= {1'b0, r_class};
    err_resp_q  <= r_resp;
  end

  assign err_valid = err_valid_q;
  assign err_class = err_class_q;
  assign err_addr  = head_addr;
  assign err_resp  = err_resp_q;

  // ---------------------------------------------------------------------------
  // Control class routing
  // ---------------------------------------------------------------------------
  wire route_valid;
  wire route_src;
  wire [4:0] route_count;
  wire route_in_ready;

  qm_fifo_clr #(
      .WIDTH(1),
      .DEPTH(ROUTE_D)
  ) u_route (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush),
      .in_valid (grant && (grant_class == 2'd0)),
      .in_ready (route_in_ready),
      .in_data  (grant_idx[0]),
      .out_valid(route_valid),
      .out_ready(rb_pop[0] && rb_data[0][RB_LAST]),
      .out_data (route_src),
      .count    (route_count)
  );

  assign ret_valid[0] = rb_valid[0] && route_valid && !route_src;
  assign ret_valid[1] = rb_valid[0] && route_valid && route_src;
  assign rb_pop[0]    = (ret_valid[0] && ret_ready[0]) || (ret_valid[1] && ret_ready[1]);

  generate
    for (g = 0; g < REQS; g = g + 1) begin : gen_ret
      if (g >= 2) begin : gen_own
        assign ret_valid[g] = rb_valid[g-1];
        assign rb_pop[g-1]  = rb_valid[g-1] && ret_ready[g];
      end
      assign ret_data[256*g+:256] = rb_data[CLASS_MAP[2*g+:2]][QM_DATA_W-1:0];
      assign ret_last[g]          = rb_data[CLASS_MAP[2*g+:2]][RB_LAST];
      assign ret_resp[2*g+:2]     = rb_data[CLASS_MAP[2*g+:2]][RB_RESP+:2];
    end
  endgenerate

  reg any_ost;

  always @* begin
    any_ost = 1'b0;
    for (i = 0; i < CLASSES; i = i + 1) begin
      if (ost_q[i] != {OST_W{1'b0}}) any_ost = 1'b1;
    end
  end

  assign idle = !ar_valid_q && !any_ost;

  // Route depth matches the control class limit, so its ready is implied
  /* verilator lint_off UNUSEDSIGNAL */
  wire route_spare = route_in_ready | (|route_count);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
