// Window sum constants

// Every module of the window sums uses a subset of these constants
/* verilator lint_off UNUSEDPARAM */

// Four partial sums per tap
localparam MLD_CSE_WIN_ENTRIES = 4 * MLD_WTAPS_MAX;
localparam MLD_CSE_WIN_IX_W = 6;

// FP32 exponent of one, and of the unit in the last place of an integer sum
localparam [7:0] MLD_CSE_WIN_ONE_EXP = 8'd127;
localparam [7:0] MLD_CSE_WIN_INT_EXP = 8'd150;

// Last tap of the shortest kernel whose combine needs no waits
localparam [3:0] MLD_CSE_WIN_LONG_TAP = 4'd3;

// Combine phases after the last data pixel of a row
localparam MLD_CSE_WIN_PH_W = 3;
localparam [2:0] MLD_CSE_WIN_PH_IDLE = 3'd0;
localparam [2:0] MLD_CSE_WIN_PH_DRAIN = 3'd1;
localparam [2:0] MLD_CSE_WIN_PH_PAIRS = 3'd2;
localparam [2:0] MLD_CSE_WIN_PH_GAP = 3'd3;
localparam [2:0] MLD_CSE_WIN_PH_FINAL = 3'd4;
localparam [2:0] MLD_CSE_WIN_PH_TAIL = 3'd5;

/* verilator lint_on UNUSEDPARAM */
