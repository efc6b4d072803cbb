// Array constants

// Pipeline depths in front of row 0
localparam MLD_PEA_BC      = 2;
localparam MLD_PEA_WTOP    = 2;
localparam MLD_PEA_PRE     = 2;
localparam MLD_PEA_ADD     = 3;
localparam MLD_PEA_FANOUT  = 8;

// Internal FP datapath
localparam MLD_PEA_EXP_W   = 12;
localparam MLD_PEA_WIN_W   = 36;
localparam MLD_PEA_PBIAS   = MLD_OP_BIAS + MLD_WOP_BIAS;
localparam [31:0] MLD_PEA_QNAN = 32'h7FC0_0000;
localparam [30:0] MLD_PEA_INF  = 31'h7F80_0000;

// Row latency from feed_row_valid to pea_res_valid, MLD_PEA_LAT = mld_pea_lat(ROWS, L)
// Lint reports every copy of this function after the first as hiding it
/* verilator lint_off VARHIDDEN */
function integer mld_pea_lat(input integer rows, input integer l);
  begin
    mld_pea_lat = MLD_PEA_BC + MLD_PEA_PRE + l * rows;
  end
endfunction
/* verilator lint_on VARHIDDEN */
