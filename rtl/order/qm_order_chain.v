// =============================================================================
// qm_order_chain.v : position chains, tails and successors
// =============================================================================

module qm_order_chain #(
    parameter integer TAG_BITS = 8,
    parameter integer POS_BITS = 8,
    parameter integer CTX_BITS = 2
) (
    clk,
    rst_n,
    flush,
    accept_quad,
    new_tag,
    in_ctx,
    in_pos,
    link,
    link_tag_s1,
    link_chain_s1,
    ret_tag_in,
    pick_load,
    pick_next,
    sel_quad,
    take_fresh,
    head_vec,
    ctx_vec,
    ret_head,
    ret_ctx,
    ret_pos,
    ret_succ_valid,
    ret_succ,
    pick_ctx,
    pick_pos,
    pick_succ_valid,
    pick_succ
);

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire accept_quad;
  input wire [TAG_BITS-1:0] new_tag;
  input wire [CTX_BITS-1:0] in_ctx;
  input wire [POS_BITS-1:0] in_pos;
  input wire link;
  input wire [TAG_BITS-1:0] link_tag_s1;
  input wire [CTX_BITS+POS_BITS-1:0] link_chain_s1;
  input wire [TAG_BITS-1:0] ret_tag_in;
  input wire pick_load;
  input wire [TAG_BITS-1:0] pick_next;
  input wire sel_quad;
  input wire take_fresh;
  output wire [(1<<TAG_BITS)-1:0] head_vec;
  output wire [(1<<TAG_BITS)*CTX_BITS-1:0] ctx_vec;
  output wire ret_head;
  output wire [CTX_BITS-1:0] ret_ctx;
  output wire [POS_BITS-1:0] ret_pos;
  output wire ret_succ_valid;
  output wire [TAG_BITS-1:0] ret_succ;
  output wire [CTX_BITS-1:0] pick_ctx;
  output wire [POS_BITS-1:0] pick_pos;
  output wire pick_succ_valid;
  output wire [TAG_BITS-1:0] pick_succ;

  localparam integer TAGS = 1 << TAG_BITS;
  localparam integer CHAIN_BITS = CTX_BITS + POS_BITS;
  localparam integer CHAINS = 1 << CHAIN_BITS;

  // ---------------------------------------------------------------------------
  // Per-tag chain state
  // ---------------------------------------------------------------------------
  reg [TAGS-1:0] head_q;
  reg [TAGS-1:0] succ_valid_q;
  reg [TAG_BITS-1:0] succ_q[0:TAGS-1];
  reg [CTX_BITS-1:0] tag_ctx_q[0:TAGS-1];
  reg [POS_BITS-1:0] tag_pos_q[0:TAGS-1];

  // ---------------------------------------------------------------------------
  // Chain tails
  // ---------------------------------------------------------------------------
  reg [CHAINS-1:0] tail_valid_q;
  wire [TAG_BITS-1:0] tail_rd_data;
  reg twr_valid_q;
  reg [CHAIN_BITS-1:0] twr_chain_q;
  reg [TAG_BITS-1:0] twr_tag_q;

  wire [CHAIN_BITS-1:0] in_chain = {in_ctx, in_pos};

  qm_ram_1r1w #(
      .DEPTH (CHAINS),
      .WIDTH (TAG_BITS),
      .MASK_W(1)
  ) u_tail_ram (
      .clk    (clk),
      .wr_en  (link),
      .wr_addr(link_chain_s1),
      .wr_data(link_tag_s1),
      .wr_mask(1'b1),
      .rd_en  (accept_quad),
      .rd_addr(in_chain),
      .rd_data(tail_rd_data)
  );

  // The RAM returns old data for a chain written in the read cycle
  wire [TAG_BITS-1:0] link_tail = (twr_valid_q && (twr_chain_q == link_chain_s1)) ?
      twr_tag_q : tail_rd_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twr_valid_q <= 1'b0;
    end else begin
      twr_valid_q <= link;
    end
  end

  always @(posedge clk) begin
    twr_chain_q <= link_chain_s1;
    twr_tag_q   <= link_tag_s1;
  end

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  // The pick and the return tag are registered here as well as in
  // qm_order_retire and qm_order, so these read multiplexers start at flops of
  // this block. Yosys merges copies within one module, so this copy stays here.
  reg [TAG_BITS-1:0] pick_rd_q;
  reg [TAG_BITS-1:0] ret_tag_s1;
  reg ret_head_s1;
  reg [CTX_BITS-1:0] ret_ctx_s1;

  // The context is read from the flattened ctx_vec, not from tag_ctx_q.
  // Yosys folds a register behind a read of tag_ctx_q into a synchronous
  // read port, which moves the 256-way multiplexer back behind the flop.
  always @(posedge clk) begin
    ret_tag_s1 <= ret_tag_in;
    ret_ctx_s1 <= (accept_quad && (new_tag == ret_tag_in)) ? in_ctx :
        ctx_vec[ret_tag_in*CTX_BITS+:CTX_BITS];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_rd_q <= {TAG_BITS{1'b0}};
    end else if (pick_load) begin
      pick_rd_q <= pick_next;
    end
  end

  // The per-tag arrays are read at the registered return tag and the
  // registered pick, so each read multiplexer starts at a flop. The head bit
  // and context of the return are read a cycle earlier, because the retire
  // choice waits on them.
  assign head_vec        = head_q;
  assign ret_head        = ret_head_s1;
  assign ret_ctx         = ret_ctx_s1;
  assign ret_pos         = tag_pos_q[ret_tag_s1];
  assign ret_succ_valid  = succ_valid_q[ret_tag_s1];
  assign ret_succ        = succ_q[ret_tag_s1];
  assign pick_ctx        = tag_ctx_q[pick_rd_q];
  assign pick_pos        = tag_pos_q[pick_rd_q];
  assign pick_succ_valid = succ_valid_q[pick_rd_q];
  assign pick_succ       = succ_q[pick_rd_q];

  genvar t;
  generate
    for (t = 0; t < TAGS; t = t + 1) begin : gen_ctx
      assign ctx_vec[t*CTX_BITS+:CTX_BITS] = tag_ctx_q[t];
    end
  endgenerate

  // Link against the tail, seeing a tail retired in this cycle as gone. The
  // chain is compared for both candidates of the retire choice, so the
  // comparison does not wait for the choice.
  wire ret_gone = !ret_succ_valid && ({ret_ctx, ret_pos} == link_chain_s1);
  wire pick_gone = !pick_succ_valid && ({pick_ctx, pick_pos} == link_chain_s1);
  wire link_tail_gone = sel_quad && (take_fresh ? ret_gone : pick_gone);
  wire link_tail_valid = tail_valid_q[link_chain_s1] && !link_tail_gone;

  // The retire choice is applied to both reads here as well as in
  // qm_order_retire, so the chain update does not pass through the other
  // block and back
  wire sel_succ_valid = take_fresh ? ret_succ_valid : pick_succ_valid;
  wire [TAG_BITS-1:0] sel_succ = take_fresh ? ret_succ : pick_succ;
  wire [CHAIN_BITS-1:0] sel_chain = take_fresh ? {ret_ctx, ret_pos} : {pick_ctx, pick_pos};
  wire promo = sel_quad && sel_succ_valid;
  wire tail_clear = sel_quad && !sel_succ_valid;

  // ---------------------------------------------------------------------------
  // Head bit of the return tag
  // ---------------------------------------------------------------------------
  // Read at the incoming tag with the link and promotion of this cycle
  // forwarded. The promotion compare is made for both candidates.
  wire ret_promo_hit = sel_quad && (take_fresh ?
      (ret_succ_valid && (ret_succ == ret_tag_in)) :
      (pick_succ_valid && (pick_succ == ret_tag_in)));
  wire ret_link_hit = link && (link_tag_s1 == ret_tag_in);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_head_s1 <= 1'b0;
    end else if (flush) begin
      ret_head_s1 <= head_q[ret_tag_in];
    end else if (ret_link_hit) begin
      ret_head_s1 <= !link_tail_valid;
    end else begin
      ret_head_s1 <= head_q[ret_tag_in] || ret_promo_hit;
    end
  end

  // ---------------------------------------------------------------------------
  // Link and promotion
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q       <= {TAGS{1'b0}};
      succ_valid_q <= {TAGS{1'b0}};
      tail_valid_q <= {CHAINS{1'b0}};
    end else if (flush) begin
      tail_valid_q <= {CHAINS{1'b0}};
    end else begin
      if (promo) head_q[sel_succ] <= 1'b1;
      if (tail_clear) tail_valid_q[sel_chain] <= 1'b0;
      if (link) begin
        head_q[link_tag_s1]         <= !link_tail_valid;
        succ_valid_q[link_tag_s1]   <= 1'b0;
        tail_valid_q[link_chain_s1] <= 1'b1;
        if (link_tail_valid) succ_valid_q[link_tail] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (link && link_tail_valid) succ_q[link_tail] <= link_tag_s1;
    if (accept_quad) begin
      tag_ctx_q[new_tag] <= in_ctx;
      tag_pos_q[new_tag] <= in_pos;
    end
  end

endmodule
