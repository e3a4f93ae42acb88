// =============================================================================
// qm_list_enc.v : list entry encoder, two varints
// =============================================================================

module qm_list_enc (
    seq_delta,
    ref_delta,
    entry,
    entry_len
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [QM_SEQ_W-1:0] seq_delta;
  input wire [QM_REF_W-1:0] ref_delta;
  output wire [QM_LW_ENTRY_W-1:0] entry;
  output wire [QM_LW_ENTRY_LEN_W-1:0] entry_len;

  // ---------------------------------------------------------------------------
  // Varint lengths
  // ---------------------------------------------------------------------------
  function automatic [2:0] varint_len;
    input [31:7] value;
    begin
      if (value[31:28] != 4'd0) varint_len = 3'd5;
      else if (value[27:21] != 7'd0) varint_len = 3'd4;
      else if (value[20:14] != 7'd0) varint_len = 3'd3;
      else if (value[13:7] != 7'd0) varint_len = 3'd2;
      else varint_len = 3'd1;
    end
  endfunction

  function automatic [39:0] varint_bytes;
    input [31:0] value;
    input [2:0] len;
    begin
      varint_bytes = {
        1'b0,
        3'd0,
        value[31:28],
        (len > 3'd4),
        value[27:21],
        (len > 3'd3),
        value[20:14],
        (len > 3'd2),
        value[13:7],
        (len > 3'd1),
        value[6:0]
      };
    end
  endfunction

  wire [2:0] seq_len = varint_len(seq_delta[31:7]);
  wire [2:0] ref_len = varint_len(ref_delta[31:7]);
  wire [39:0] seq_bytes = varint_bytes(seq_delta, seq_len);
  wire [39:0] ref_bytes = varint_bytes(ref_delta, ref_len);

  // ---------------------------------------------------------------------------
  // Pack reference after sequence
  // ---------------------------------------------------------------------------
  reg [QM_LW_ENTRY_W-1:0] packed_c;

  always @(*) begin
    case (seq_len)
      3'd1: packed_c = {32'd0, ref_bytes, seq_bytes[7:0]};
      3'd2: packed_c = {24'd0, ref_bytes, seq_bytes[15:0]};
      3'd3: packed_c = {16'd0, ref_bytes, seq_bytes[23:0]};
      3'd4: packed_c = {8'd0, ref_bytes, seq_bytes[31:0]};
      default: packed_c = {ref_bytes, seq_bytes};
    endcase
  end

  assign entry     = packed_c;
  assign entry_len = {1'b0, seq_len} + {1'b0, ref_len};

endmodule
