// =============================================================================
// qm_zs_sample.v : stencil and depth test of one sample
// =============================================================================

module qm_zs_sample (
    covered,
    depth,
    stored,
    ztest,
    zfunc,
    zwrite,
    sten,
    face,
    pass,
    result
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire covered;
  input wire [QM_Z_W-1:0] depth;
  input wire [QM_ZS_SAMPLE_W-1:0] stored;
  input wire ztest;
  input wire [QM_CMP_W-1:0] zfunc;
  input wire zwrite;
  input wire sten;
  input wire [QM_SF_W-1:0] face;
  output wire pass;
  output wire [QM_ZS_SAMPLE_W-1:0] result;

  function automatic compare(input [2:0] func, input [QM_Z_W-1:0] a, input [QM_Z_W-1:0] b);
    begin
      case (func)
        QM_CMP_NEVER:    compare = 1'b0;
        QM_CMP_LESS:     compare = (a < b);
        QM_CMP_EQUAL:    compare = (a == b);
        QM_CMP_LEQUAL:   compare = (a <= b);
        QM_CMP_GREATER:  compare = (a > b);
        QM_CMP_NOTEQUAL: compare = (a != b);
        QM_CMP_GEQUAL:   compare = (a >= b);
        default:         compare = 1'b1;
      endcase
    end
  endfunction

  wire [QM_Z_W-1:0] old_depth = stored[QM_Z_W-1:0];
  wire [QM_S_W-1:0] old_sten = stored[QM_ZS_SAMPLE_W-1:QM_Z_W];

  wire [2:0] s_func = face[QM_SF_FUNC_LSB+:3];
  wire [QM_S_W-1:0] s_ref = face[QM_SF_REF_LSB+:QM_S_W];
  wire [QM_S_W-1:0] s_rmask = face[QM_SF_RMASK_LSB+:QM_S_W];
  wire [QM_S_W-1:0] s_wmask = face[QM_SF_WMASK_LSB+:QM_S_W];

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  wire s_pass = !sten || compare(
      s_func,
      {{(QM_Z_W - QM_S_W) {1'b0}}, s_ref & s_rmask},
      {{(QM_Z_W - QM_S_W) {1'b0}}, old_sten & s_rmask}
  );
  wire z_pass = !ztest || compare(zfunc, depth, old_depth);

  // ---------------------------------------------------------------------------
  // Stencil operation
  // ---------------------------------------------------------------------------
  wire [2:0] s_op = !s_pass ? face[QM_SF_FAIL_LSB+:3] :
                    !z_pass ? face[QM_SF_ZFAIL_LSB+:3] : face[QM_SF_ZPASS_LSB+:3];
  reg [QM_S_W-1:0] s_value;

  always @(*) begin
    case (s_op)
      QM_SOP_KEEP:      s_value = old_sten;
      QM_SOP_ZERO:      s_value = {QM_S_W{1'b0}};
      QM_SOP_REPLACE:   s_value = s_ref;
      QM_SOP_INCR_SAT:  s_value = (&old_sten) ? old_sten : old_sten + 1'b1;
      QM_SOP_DECR_SAT:  s_value = (old_sten == {QM_S_W{1'b0}}) ? old_sten : old_sten - 1'b1;
      QM_SOP_INVERT:    s_value = ~old_sten;
      QM_SOP_INCR_WRAP: s_value = old_sten + 1'b1;
      default:          s_value = old_sten - 1'b1;
    endcase
  end

  wire [QM_S_W-1:0] new_sten = (covered && sten) ? ((old_sten & ~s_wmask) | (s_value & s_wmask)) :
                                                   old_sten;
  wire [QM_Z_W-1:0] new_depth = (covered && s_pass && z_pass && ztest && zwrite) ? depth :
                                                                                  old_depth;

  assign pass   = covered && s_pass && z_pass;
  assign result = {new_sten, new_depth};

endmodule
