// Checksum encoder constants

// Every module of the unit uses a subset of these constants
/* verilator lint_off UNUSEDPARAM */

// FP32 fields and special values
localparam [31:0] MLD_CSE_FP_ZERO = 32'h0000_0000;
localparam [31:0] MLD_CSE_FP_QNAN = 32'h7FC0_0000;
localparam [31:0] MLD_CSE_FP_PINF = 32'h7F80_0000;
localparam [31:0] MLD_CSE_FP_NMAX = 32'hFF7F_FFFF;
localparam [7:0] MLD_CSE_FP_EMAX = 8'hFF;

// Adder pipeline depth and partial sums
localparam MLD_CSE_ADD_LAT = 3;
localparam MLD_CSE_NSUM = 4;

// Combine schedule of four partial sums, in cycles after the finish request
localparam MLD_CSE_CMB_P01 = 4;
localparam MLD_CSE_CMB_P23 = 5;
localparam MLD_CSE_CMB_FIN = 9;
localparam MLD_CSE_CMB_W = 4;

// Adder destinations inside an accumulator
localparam MLD_CSE_DST_W = 3;
localparam [2:0] MLD_CSE_DST_T01 = 3'd4;
localparam [2:0] MLD_CSE_DST_T23 = 3'd5;
localparam [2:0] MLD_CSE_DST_FIN = 3'd6;

// Narrow exponent of a digit: FP32 exponent plus this plus the digit shift
localparam MLD_CSE_DIG_EXP_OFS = 10;
// Wide exponent: FP32 exponent plus this
localparam MLD_CSE_WIDE_EXP_OFS = 26;
// FP32 exponent of a narrow operand: exp plus msb position minus this
localparam MLD_CSE_N2F_EXP_OFS = 33;
localparam MLD_CSE_N2F_SUB_OFS = 11;

// Check row order
localparam MLD_CSE_NROW = 5;
localparam MLD_CSE_ROW_DIG0 = 0;
localparam MLD_CSE_ROW_DIG1 = 1;
localparam MLD_CSE_ROW_DIG2 = 2;
localparam MLD_CSE_ROW_MAG = 3;
localparam MLD_CSE_ROW_WCHK = 4;

/* verilator lint_on UNUSEDPARAM */
