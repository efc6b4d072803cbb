// Window sum constants

// Every module of the window sums uses a subset of these constants
/* verilator lint_off UNUSEDPARAM */

// Store address: absolute flag, tap and ox mod 4
localparam MLD_CSE_WIN_IX_W = 6;
localparam MLD_CSE_WIN_AW = 7;
localparam MLD_CSE_WIN_DEPTH = 128;

// FP32 exponent of one, and of the unit in the last place of an integer sum
localparam [7:0] MLD_CSE_WIN_ONE_EXP = 8'd127;
localparam [7:0] MLD_CSE_WIN_INT_EXP = 8'd150;

// Row states
localparam MLD_CSE_WIN_ST_W = 3;
localparam [2:0] MLD_CSE_WIN_ST_OPEN = 3'd0;
localparam [2:0] MLD_CSE_WIN_ST_DRAIN = 3'd1;
localparam [2:0] MLD_CSE_WIN_ST_COMBINE = 3'd2;
localparam [2:0] MLD_CSE_WIN_ST_FLUSH = 3'd3;
localparam [2:0] MLD_CSE_WIN_ST_READ = 3'd4;

// Cycles from the last data beat to the first combine read, and from the last combine read to the last write
localparam [2:0] MLD_CSE_WIN_DRAIN_FP = 3'd6;
localparam [2:0] MLD_CSE_WIN_DRAIN_INT = 3'd3;
localparam [2:0] MLD_CSE_WIN_FLUSH = 3'd7;

// Adds in the adder pipeline
localparam MLD_CSE_WIN_OP_W = 3;
localparam [2:0] MLD_CSE_WIN_OP_NONE = 3'd0;
localparam [2:0] MLD_CSE_WIN_OP_TERM = 3'd1;
localparam [2:0] MLD_CSE_WIN_OP_INT = 3'd2;
localparam [2:0] MLD_CSE_WIN_OP_LOW = 3'd3;
localparam [2:0] MLD_CSE_WIN_OP_HIGH = 3'd4;
localparam [2:0] MLD_CSE_WIN_OP_FINAL = 3'd5;

// Adder operand selects
localparam [1:0] MLD_CSE_WIN_A_ZERO = 2'd0;
localparam [1:0] MLD_CSE_WIN_A_STORE = 2'd1;
localparam [1:0] MLD_CSE_WIN_A_PAIR = 2'd2;
localparam [1:0] MLD_CSE_WIN_A_HALF = 2'd3;
localparam [2:0] MLD_CSE_WIN_B_ZERO = 3'd0;
localparam [2:0] MLD_CSE_WIN_B_TERM = 3'd1;
localparam [2:0] MLD_CSE_WIN_B_MAG = 3'd2;
localparam [2:0] MLD_CSE_WIN_B_STORE = 3'd3;
localparam [2:0] MLD_CSE_WIN_B_SUM = 3'd4;

/* verilator lint_on UNUSEDPARAM */
