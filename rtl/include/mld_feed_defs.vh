// Feed constants

// Every module of the unit uses a subset of these constants
/* verilator lint_off UNUSEDPARAM */

// Post-processor input credits, sized from the array depth
localparam MLD_VPU_CREDITS = 2 * L * ROWS + 64;
localparam MLD_FEED_CRD_W = $clog2(MLD_VPU_CREDITS + 1);

// Scratchpad byte address
localparam MLD_FEED_AW = $clog2(SPM_KIB * 1024);

// Read queues per port
localparam MLD_FEED_RDQ = 8;
localparam MLD_FEED_RDQ_W = $clog2(MLD_FEED_RDQ + 1);

// Passes and check rows
localparam MLD_FEED_KI_W = $clog2(ROWS);
localparam MLD_FEED_KV_W = $clog2(ROWS + 1);
localparam MLD_FEED_NCHK_INT = 4;
localparam MLD_FEED_NCHK_FP = 6;
localparam MLD_FEED_NCHK = 5;
localparam [2:0] MLD_FEED_ROW_WCHK = 3'd4;

// Sequencer state: {k0[12:0], outstanding[1:0], buf, st[1:0]}
localparam MLD_FEED_ST_W = 18;
localparam [1:0] MLD_FEED_ST_IDLE = 2'd0;
localparam [1:0] MLD_FEED_ST_RUN = 2'd1;
localparam [1:0] MLD_FEED_ST_SETUP = 2'd2;

// Pass descriptor
localparam MLD_FEED_PD_SLOT_LSB = 0;
localparam MLD_FEED_PD_FIRST = 2;
localparam MLD_FEED_PD_LAST = 3;
localparam MLD_FEED_PD_BUF = 4;
localparam MLD_FEED_PD_CHKEN = 5;
localparam MLD_FEED_PD_FMTA_LSB = 6;
localparam MLD_FEED_PD_FMTB_LSB = 8;
localparam MLD_FEED_PD_MROWS_LSB = 10;
localparam MLD_FEED_PD_KVAL_LSB = 19;
localparam MLD_FEED_PD_KVAL_W = 6;
localparam MLD_FEED_PD_AROW_LSB = 25;
localparam MLD_FEED_PD_ASUB_LSB = 45;
localparam MLD_FEED_PD_BROW_LSB = 50;
localparam MLD_FEED_PD_BROW2_LSB = 70;
localparam MLD_FEED_PD_NOFF_LSB = 90;
localparam MLD_FEED_PD_NCOLS_LSB = 95;
localparam MLD_FEED_PD_TAG = 101;
localparam MLD_FEED_PD_ABUF = 102;
localparam MLD_FEED_PD_BBUF_LSB = 103;
localparam MLD_FEED_PD_K0_LSB = 105;
localparam MLD_FEED_PD_K0_W = 13;
localparam MLD_FEED_PD_CONV = 118;
localparam MLD_FEED_PD_GRP_LSB = 119;
localparam MLD_FEED_PD_IY_LSB = 126;
localparam MLD_FEED_PD_IX_LSB = 140;
localparam MLD_FEED_PD_YSTEP_LSB = 154;
localparam MLD_FEED_PD_SH_LSB = 174;
localparam MLD_FEED_PD_SW_LSB = 177;
localparam MLD_FEED_PD_H_LSB = 180;
localparam MLD_FEED_PD_W_LSB = 192;
localparam MLD_FEED_PD_OW_LSB = 204;
localparam MLD_FEED_PD_W = 213;

// Signed input pixel coordinates of a convolution row
localparam MLD_FEED_PIX_W = 14;

// Convolution tap counters
localparam MLD_FEED_TAP_W = 3;

// Storage formats as unpacked
localparam [6:0] MLD_FEED_E4M3_NAN = 7'h7F;
localparam [8:0] MLD_FEED_E4M3_EXP_OFS = 9'd146;
localparam [8:0] MLD_FEED_E5M2_EXP_OFS = 9'd138;
localparam [8:0] MLD_FEED_BF16_EXP_OFS = 9'd26;

// Weight check row activation of one
localparam [8:0] MLD_FEED_ONE_EXP = 9'd153;
localparam [7:0] MLD_FEED_ONE_SIG = 8'h80;

/* verilator lint_on UNUSEDPARAM */
