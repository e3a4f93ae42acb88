// =============================================================================
// qm_order_pick.v : round-robin pick of one ready tag
// =============================================================================

module qm_order_pick #(
    parameter integer TAG_BITS = 8
) (
    ready_vec,
    last_tag,
    pick_any,
    pick_tag
);

  input wire [(1<<TAG_BITS)-1:0] ready_vec;
  input wire [TAG_BITS-1:0] last_tag;
  output wire pick_any;
  output wire [TAG_BITS-1:0] pick_tag;

  localparam integer TAGS = 1 << TAG_BITS;

  integer i;

  // ---------------------------------------------------------------------------
  // Tags after the last pick
  // ---------------------------------------------------------------------------
  reg [TAGS-1:0] after_vec;

  always @* begin
    for (i = 0; i < TAGS; i = i + 1) begin
      after_vec[i] = ready_vec[i] && (i[TAG_BITS-1:0] > last_tag);
    end
  end

  // ---------------------------------------------------------------------------
  // Lowest set bit, as two binary trees
  // ---------------------------------------------------------------------------
  // Node n has children 2n and 2n+1, leaves sit at TAGS to 2 TAGS - 1. A
  // linear priority chain would be 256 levels deep, the tree is eight.
  wire [2*TAGS-1:1] after_hit;
  wire [2*TAGS-1:1] all_hit;
  wire [2*TAGS*TAG_BITS-1:TAG_BITS] after_idx;
  wire [2*TAGS*TAG_BITS-1:TAG_BITS] all_idx;

  genvar n;
  generate
    for (n = TAGS; n < 2 * TAGS; n = n + 1) begin : gen_leaf
      localparam integer LEAF_N = n - TAGS;
      localparam [TAG_BITS-1:0] LEAF = LEAF_N[TAG_BITS-1:0];
      assign after_hit[n]                    = after_vec[n-TAGS];
      assign all_hit[n]                      = ready_vec[n-TAGS];
      assign after_idx[n*TAG_BITS+:TAG_BITS] = LEAF;
      assign all_idx[n*TAG_BITS+:TAG_BITS]   = LEAF;
    end

    for (n = 1; n < TAGS; n = n + 1) begin : gen_node
      assign after_hit[n] = after_hit[2*n] || after_hit[2*n+1];
      assign all_hit[n] = all_hit[2*n] || all_hit[2*n+1];
      assign after_idx[n*TAG_BITS+:TAG_BITS] = after_hit[2*n] ?
          after_idx[2*n*TAG_BITS+:TAG_BITS] : after_idx[(2*n+1)*TAG_BITS+:TAG_BITS];
      assign all_idx[n*TAG_BITS+:TAG_BITS] = all_hit[2*n] ?
          all_idx[2*n*TAG_BITS+:TAG_BITS] : all_idx[(2*n+1)*TAG_BITS+:TAG_BITS];
    end
  endgenerate

  assign pick_any = all_hit[1];
  assign pick_tag = after_hit[1] ? after_idx[TAG_BITS+:TAG_BITS] : all_idx[TAG_BITS+:TAG_BITS];

endmodule
