// Shared constants

// Every unit uses a subset of the shared constants
/* verilator lint_off UNUSEDPARAM */

// Operand formats
localparam MLD_FMT_W  = 2;
localparam [1:0] MLD_FMT_INT8 = 2'd0;
localparam [1:0] MLD_FMT_E4M3 = 2'd1;
localparam [1:0] MLD_FMT_E5M2 = 2'd2;
localparam [1:0] MLD_FMT_BF16 = 2'd3;

// Narrow operand: {skip, nan, inf, sign, exp[8:0], sig[7:0]}
// FP value is (-1)^sign * sig * 2^(exp - 160); INT8 keeps the byte in sig
localparam MLD_OP_W        = 21;
localparam MLD_OP_SIG_LSB  = 0;
localparam MLD_OP_SIG_W    = 8;
localparam MLD_OP_EXP_LSB  = 8;
localparam MLD_EXP_W       = 9;
localparam MLD_OP_SIGN     = 17;
localparam MLD_OP_INF      = 18;
localparam MLD_OP_NAN      = 19;
localparam MLD_OP_SKIP     = 20;
localparam MLD_OP_BIAS     = 160;

// Wide weight: {skip, nan, inf, sign, exp[8:0], sig[23:0]}
// FP value is (-1)^sign * sig * 2^(exp - 176); INT keeps a signed 16-bit value sign-extended in sig
localparam MLD_WOP_W       = 37;
localparam MLD_WOP_SIG_LSB = 0;
localparam MLD_WOP_SIG_W   = 24;
localparam MLD_WOP_EXP_LSB = 24;
localparam MLD_WOP_SIGN    = 33;
localparam MLD_WOP_INF     = 34;
localparam MLD_WOP_NAN     = 35;
localparam MLD_WOP_SKIP    = 36;
localparam MLD_WOP_BIAS    = 176;

// Activation lane into the array: {bufsel, magrow, operand}
localparam MLD_ACT_W       = 23;
localparam MLD_ACT_MAGROW  = 21;
localparam MLD_ACT_BUFSEL  = 22;

// Row kinds
localparam MLD_RK_W        = 3;
localparam [2:0] MLD_RK_DATA = 3'd0;
localparam [2:0] MLD_RK_DIG0 = 3'd1;
localparam [2:0] MLD_RK_DIG1 = 3'd2;
localparam [2:0] MLD_RK_DIG2 = 3'd3;
localparam [2:0] MLD_RK_MAG  = 3'd4;
localparam [2:0] MLD_RK_WCHK = 3'd5;
localparam [2:0] MLD_RK_WABS = 3'd6;

// Tile slots in flight
localparam MLD_SLOT_W      = 2;
localparam MLD_SLOTS       = 4;

// Row tag: {intm, last, first, row[8:0], kind[2:0], slot[1:0]}
localparam MLD_RT_W         = 17;
localparam MLD_RT_SLOT_LSB  = 0;
localparam MLD_RT_KIND_LSB  = 2;
localparam MLD_RT_ROW_LSB   = 5;
localparam MLD_RT_ROW_W     = 9;
localparam MLD_RT_FIRST     = 14;
localparam MLD_RT_LAST      = 15;
localparam MLD_RT_INTM      = 16;

// Checker slot and post-processor tile-end taps and states for the mld_saf shadows
localparam MLD_SLOT_TAP_W   = 2 * MLD_SLOT_W + 34;
localparam MLD_SLOT_STATE_W = 4 * MLD_SLOT_W + 4 + MLD_SLOTS * (31 + MLD_RT_ROW_W);
localparam MLD_TEND_TAP_W   = 2 * MLD_SLOT_W + MLD_SLOTS + 80;
localparam MLD_TEND_STATE_W = 2 * MLD_SLOTS + 1 + MLD_SLOT_W + MLD_SLOTS * 117 + 16;

// Column roles in a tile map
localparam MLD_ROLE_W      = 3;
localparam [2:0] MLD_ROLE_OFF  = 3'd0;
localparam [2:0] MLD_ROLE_DATA = 3'd1;
localparam [2:0] MLD_ROLE_CSUM = 3'd2;
localparam [2:0] MLD_ROLE_MAG  = 3'd3;
localparam [2:0] MLD_ROLE_MIR  = 3'd4;
localparam [2:0] MLD_ROLE_WIT  = 3'd5;

// Weight-side remap select: logical column = physical + offset
localparam MLD_SEL_W       = 2;
localparam [1:0] MLD_SEL_P0 = 2'd0;
localparam [1:0] MLD_SEL_M1 = 2'd1;
localparam [1:0] MLD_SEL_M2 = 2'd2;
localparam [1:0] MLD_SEL_P1 = 2'd3;

// Scratchpad byte address field in records
localparam MLD_SPA_W       = 20;

// Tile command record
localparam MLD_TC_TAG        = 0;
localparam MLD_TC_ID_LSB     = 1;
localparam MLD_TC_ID_W       = 16;
localparam MLD_TC_FMTA_LSB   = 17;
localparam MLD_TC_FMTB_LSB   = 19;
localparam MLD_TC_CHKEN      = 21;
localparam MLD_TC_DUMP       = 22;
localparam MLD_TC_LASTT      = 23;
localparam MLD_TC_MROWS_LSB  = 24;
localparam MLD_TC_MROWS_W    = 9;
localparam MLD_TC_KLEN_LSB   = 33;
localparam MLD_TC_KLEN_W     = 13;
localparam MLD_TC_NCOLS_LSB  = 46;
localparam MLD_TC_NCOLS_W    = 6;
localparam MLD_TC_ABASE_LSB  = 52;
localparam MLD_TC_ASTR_LSB   = 72;
localparam MLD_TC_BBASE_LSB  = 92;
localparam MLD_TC_BBASE2_LSB = 112;
localparam MLD_TC_BOFF_LSB   = 132;
localparam MLD_TC_BOFF_W     = 5;
localparam MLD_TC_SBASE_LSB  = 137;
localparam MLD_TC_ABUF       = 157;
localparam MLD_TC_BBUF_LSB   = 158;
localparam MLD_TC_BBUF_W     = 2;
localparam MLD_TC_N0_LSB     = 160;
localparam MLD_TC_N0_W       = 16;
localparam MLD_TC_M0_LSB     = 176;
localparam MLD_TC_M0_W       = 16;
localparam MLD_TC_ATT_LSB    = 192;
localparam MLD_TC_ATT_W      = 2;
localparam MLD_TC_OPK_LSB    = 194;
localparam MLD_TC_OPK_W      = 2;
localparam MLD_TC_IY0_LSB    = 196;
localparam MLD_TC_IY0_W      = 13;
localparam MLD_TC_IYLO_LSB   = 209;
localparam MLD_TC_IYLO_W     = 12;
localparam MLD_TC_W          = 221;

// Tile kinds: array tiles (GEMM, convolution) and post-processor window tiles
localparam [1:0] MLD_OPK_GEMM = 2'd0;
localparam [1:0] MLD_OPK_CONV = 2'd1;
localparam [1:0] MLD_OPK_DW   = 2'd2;
localparam [1:0] MLD_OPK_POOL = 2'd3;

// Window geometry, one per job tag
localparam MLD_CC_OPK_LSB    = 0;
localparam MLD_CC_AVG        = 2;
localparam MLD_CC_H_LSB      = 3;
localparam MLD_CC_W_LSB      = 15;
localparam MLD_CC_HW_W       = 12;
localparam MLD_CC_OW_LSB     = 27;
localparam MLD_CC_OW_W       = 9;
localparam MLD_CC_KH_LSB     = 36;
localparam MLD_CC_KW_LSB     = 39;
localparam MLD_CC_SH_LSB     = 42;
localparam MLD_CC_SW_LSB     = 45;
localparam MLD_CC_DH_LSB     = 48;
localparam MLD_CC_DW_LSB     = 51;
localparam MLD_CC_PADL_LSB   = 54;
localparam MLD_CC_F_W        = 3;
localparam MLD_CC_CG_LSB     = 57;
localparam MLD_CC_CG_W       = 7;
localparam MLD_CC_CLAST_LSB  = 64;
localparam MLD_CC_CLAST_W    = 6;
localparam MLD_CCFG_W        = 70;

// Window stream from mld_feed to mld_vpu: pixel kinds
localparam MLD_WK_W          = 2;
localparam [1:0] MLD_WK_DATA = 2'd0;
localparam [1:0] MLD_WK_WSUM = 2'd1;
localparam [1:0] MLD_WK_WABS = 2'd2;
localparam [1:0] MLD_WK_ONES = 2'd3;
localparam MLD_WTAP_W        = 4;
localparam MLD_WTAPS_MAX     = 9;

// Verdict classes
localparam MLD_VC_W          = 2;
localparam [1:0] MLD_VC_PASS    = 2'd0;
localparam [1:0] MLD_VC_DATAEXC = 2'd1;
localparam [1:0] MLD_VC_LOCATED = 2'd2;
localparam [1:0] MLD_VC_UNLOC   = 2'd3;

// Transfer command record for mld_dma
localparam MLD_XF_TAG        = 0;
localparam MLD_XF_DIR        = 1;
localparam MLD_XF_ID_LSB     = 2;
localparam MLD_XF_ID_W       = 6;
localparam MLD_XF_RUN_LSB    = 8;
localparam MLD_XF_CNT0_LSB   = 24;
localparam MLD_XF_CNT1_LSB   = 40;
localparam MLD_XF_CNT2_LSB   = 56;
localparam MLD_XF_CNT_W      = 16;
localparam MLD_XF_MBASE_LSB  = 72;
localparam MLD_XF_MSTR0_LSB  = 112;
localparam MLD_XF_MSTR1_LSB  = 144;
localparam MLD_XF_MSTR2_LSB  = 176;
localparam MLD_XF_MSTR_W     = 32;
localparam MLD_XF_SBASE_LSB  = 208;
localparam MLD_XF_SSTR0_LSB  = 228;
localparam MLD_XF_SSTR1_LSB  = 248;
localparam MLD_XF_SSTR2_LSB  = 268;
localparam MLD_XF_SSTR_W     = 20;
localparam MLD_XF_STRB_LSB   = 288;
localparam MLD_XF_STRB_W     = 128;
localparam MLD_XF_W          = 416;

// Post-processor job configuration, one per job tag
localparam MLD_VC_OFMT_LSB   = 0;
localparam MLD_VC_OFMT_W     = 3;
localparam MLD_VC_RELU       = 3;
localparam MLD_VC_CLIP       = 4;
localparam MLD_VC_ZP_LSB     = 5;
localparam MLD_VC_CLO_LSB    = 13;
localparam MLD_VC_CHI_LSB    = 21;
localparam MLD_VC_PBASE_LSB  = 29;
localparam MLD_VC_DBASE_LSB  = 49;
localparam MLD_VC_RES        = 69;
localparam MLD_VC_ROFS_LSB   = 70;
localparam MLD_VCFG_W        = 90;

// Output formats
localparam [2:0] MLD_OFMT_INT8  = 3'd0;
localparam [2:0] MLD_OFMT_E4M3  = 3'd1;
localparam [2:0] MLD_OFMT_E5M2  = 3'd2;
localparam [2:0] MLD_OFMT_BF16  = 3'd3;
localparam [2:0] MLD_OFMT_INT32 = 3'd4;
localparam [2:0] MLD_OFMT_FP32  = 3'd5;

// Error codes
localparam MLD_ERR_W           = 8;
localparam [7:0] MLD_ERR_NONE      = 8'h00;
localparam [7:0] MLD_ERR_CRC       = 8'h01;
localparam [7:0] MLD_ERR_OPCODE    = 8'h02;
localparam [7:0] MLD_ERR_FORMAT    = 8'h03;
localparam [7:0] MLD_ERR_FLAGS     = 8'h04;
localparam [7:0] MLD_ERR_ZERO      = 8'h05;
localparam [7:0] MLD_ERR_LIMIT     = 8'h06;
localparam [7:0] MLD_ERR_ALIGN     = 8'h07;
localparam [7:0] MLD_ERR_WINDOW    = 8'h08;
localparam [7:0] MLD_ERR_RESERVED  = 8'h09;
localparam [7:0] MLD_ERR_FETCH     = 8'h0A;
localparam [7:0] MLD_ERR_KERNEL    = 8'h0B;
localparam [7:0] MLD_ERR_STRIDE    = 8'h0C;
localparam [7:0] MLD_ERR_DILATION  = 8'h0D;
localparam [7:0] MLD_ERR_PADDING   = 8'h0E;
localparam [7:0] MLD_ERR_FOOTPRINT = 8'h0F;
localparam [7:0] MLD_ERR_RD_SLV    = 8'h10;
localparam [7:0] MLD_ERR_RD_DEC    = 8'h11;
localparam [7:0] MLD_ERR_WR_SLV    = 8'h12;
localparam [7:0] MLD_ERR_WR_DEC    = 8'h13;
localparam [7:0] MLD_ERR_XF_WINDOW = 8'h14;
localparam [7:0] MLD_ERR_POISON    = 8'h20;
localparam [7:0] MLD_ERR_STCOUNT   = 8'h21;
localparam [7:0] MLD_ERR_WATCHDOG  = 8'h30;
localparam [7:0] MLD_ERR_FATAL     = 8'h40;

/* verilator lint_on UNUSEDPARAM */
