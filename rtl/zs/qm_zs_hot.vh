// =============================================================================
// qm_zs_hot.vh : six-bit index to 64-bit one-hot decode
// =============================================================================

// Two 3-to-8 decodes ANDed, so no index bit fans out over a whole array
function automatic [63:0] zs_hot64(input [5:0] index);
  reg [7:0] low;
  reg [7:0] high;
  integer i;
  begin
    low  = 8'd1 << index[2:0];
    high = 8'd1 << index[5:3];
    for (i = 0; i < 64; i = i + 1) zs_hot64[i] = high[i/8] && low[i%8];
  end
endfunction
