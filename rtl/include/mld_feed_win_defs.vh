// Window stream constants

// Every module of the window stream uses a subset of these constants
/* verilator lint_off UNUSEDPARAM */

// Signed address and coordinate arithmetic of the generator
localparam MLD_FWIN_GA_W = 24;
localparam MLD_FWIN_CO_W = 14;

// Generator states
localparam MLD_FWIN_ST_W = 2;
localparam [1:0] MLD_FWIN_ST_IDLE = 2'd0;
localparam [1:0] MLD_FWIN_ST_SETUP = 2'd1;
localparam [1:0] MLD_FWIN_ST_WAIT = 2'd2;
localparam [1:0] MLD_FWIN_ST_RUN = 2'd3;

// Setup steps after the issue
localparam MLD_FWIN_SU_W = 2;
localparam [1:0] MLD_FWIN_SU_LAST = 2'd2;

// Beat descriptor
localparam MLD_FWIN_BD_KIND_LSB = 0;
localparam MLD_FWIN_BD_TAP_LSB = 2;
localparam MLD_FWIN_BD_PLAST = 6;
localparam MLD_FWIN_BD_RLAST = 7;
localparam MLD_FWIN_BD_TLAST = 8;
localparam MLD_FWIN_BD_PHASE_LSB = 9;
localparam MLD_FWIN_BD_FRESH = 11;
localparam MLD_FWIN_BD_DLAST = 12;
localparam MLD_FWIN_BD_READ = 13;
localparam MLD_FWIN_BD_HALF = 14;
localparam MLD_FWIN_BD_CSE = 15;
localparam MLD_FWIN_BD_SLOT_LSB = 16;
localparam MLD_FWIN_BD_FMT_LSB = 18;
localparam MLD_FWIN_BD_OFF_LSB = 20;
localparam MLD_FWIN_BD_OFF_W = 5;
localparam MLD_FWIN_BD_ADDR_LSB = 25;
localparam MLD_FWIN_BD_LANES_LSB = MLD_FWIN_BD_ADDR_LSB + MLD_FEED_AW;
localparam MLD_FWIN_BD_W = MLD_FWIN_BD_LANES_LSB + DCOLS;

// Reads in flight and beats queued ahead of the output
localparam MLD_FWIN_RDQ = 8;
localparam MLD_FWIN_RDQ_W = $clog2(MLD_FWIN_RDQ + 1);
localparam MLD_FWIN_BDQ = 8;

// Wide operand of one: 2^23 * 2^(153 - 176)
localparam [8:0] MLD_FWIN_ONE_EXP = 9'd153;
localparam [23:0] MLD_FWIN_ONE_SIG = 24'h80_0000;

/* verilator lint_on UNUSEDPARAM */
