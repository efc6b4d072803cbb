// Command unit constants

// Register offsets
localparam [11:0] MLD_REG_ID            = 12'h000;
localparam [11:0] MLD_REG_VERSION       = 12'h004;
localparam [11:0] MLD_REG_BUILD         = 12'h008;
localparam [11:0] MLD_REG_BUILD2        = 12'h00C;
localparam [11:0] MLD_REG_CTRL          = 12'h010;
localparam [11:0] MLD_REG_STATUS        = 12'h014;
localparam [11:0] MLD_REG_RING_BASE_LO  = 12'h020;
localparam [11:0] MLD_REG_RING_BASE_HI  = 12'h024;
localparam [11:0] MLD_REG_RING_SIZE     = 12'h028;
localparam [11:0] MLD_REG_RING_HEAD     = 12'h02C;
localparam [11:0] MLD_REG_RING_TAIL     = 12'h030;
localparam [11:0] MLD_REG_DOORBELL      = 12'h034;
localparam [11:0] MLD_REG_IRQ_STATUS    = 12'h040;
localparam [11:0] MLD_REG_IRQ_ENABLE    = 12'h044;
localparam [11:0] MLD_REG_ERR_CODE      = 12'h050;
localparam [11:0] MLD_REG_ERR_ADDR_LO   = 12'h054;
localparam [11:0] MLD_REG_ERR_ADDR_HI   = 12'h058;
localparam [11:0] MLD_REG_ERR_INDEX     = 12'h05C;
localparam [11:0] MLD_REG_FAULT_MAP_LO  = 12'h060;
localparam [11:0] MLD_REG_FAULT_MAP_HI  = 12'h064;
localparam [11:0] MLD_REG_KAPPA         = 12'h070;
localparam [11:0] MLD_REG_NTERM         = 12'h074;
localparam [11:0] MLD_REG_CNT_TILES     = 12'h080;
localparam [11:0] MLD_REG_CNT_RETRIES   = 12'h084;
localparam [11:0] MLD_REG_CNT_TRANSIENT = 12'h088;
localparam [11:0] MLD_REG_CNT_REPAIRS   = 12'h08C;
localparam [11:0] MLD_REG_CNT_DATAEXC   = 12'h090;
localparam [11:0] MLD_REG_CNT_ECC       = 12'h094;
localparam [11:0] MLD_REG_FAIL_LANE     = 12'h098;
localparam [11:0] MLD_REG_SCRUB_ADDR    = 12'h09C;
localparam [11:0] MLD_REG_WDOG_DEFAULT  = 12'h0A0;
localparam [11:0] MLD_REG_SAF_CAUSE     = 12'h0B0;
localparam [11:0] MLD_REG_SAF_CAUSE_HI  = 12'h0B4;

// Register values
localparam [31:0] MLD_ID_VALUE       = 32'h4D4C4430;
localparam [31:0] MLD_VERSION_VALUE  = 32'h00010000;
localparam [31:0] MLD_WDOG_RESET     = 32'h00100000;
localparam MLD_IRQ_W                 = 4;
localparam MLD_IRQ_DONE              = 0;
localparam MLD_IRQ_ERR               = 1;
localparam MLD_IRQ_FATAL             = 2;
localparam MLD_IRQ_NONFATAL          = 3;

// Failing lane register and status record word 3
localparam [7:0] MLD_NO_LANE         = 8'hFF;
localparam MLD_LANE_W                = 6;

// Scrubber error address register, wide enough for 1 MiB
localparam MLD_SCRUB_ADDR_W          = 20;

// AXI responses
localparam [1:0] MLD_RESP_OKAY   = 2'b00;
localparam [1:0] MLD_RESP_SLVERR = 2'b10;
localparam [1:0] MLD_RESP_DECERR = 2'b11;

// Descriptor words and fields
localparam MLD_DSC_W         = 1024;
localparam MLD_DSC_BEATS     = 4;
localparam MLD_DSC_CRC_WORDS = 31;
localparam MLD_DW_CTRL       = 0;
localparam MLD_DW_DIMS       = 1;
localparam MLD_DW_K          = 2;
localparam MLD_DW_WDOG       = 3;
localparam MLD_DW_A          = 4;
localparam MLD_DW_B          = 6;
localparam MLD_DW_C          = 8;
localparam MLD_DW_PARAM      = 10;
localparam MLD_DW_STATUS     = 12;
localparam MLD_DW_DUMP       = 14;
localparam MLD_DW_WBASE      = 16;
localparam MLD_DW_WLIMIT     = 18;
localparam MLD_DW_QUANT      = 20;
localparam MLD_DW_COOKIE     = 21;
localparam MLD_DW_IMAP       = 22;
localparam MLD_DW_CHAN       = 23;
localparam MLD_DW_KERN       = 24;
localparam MLD_DW_PAD        = 25;
localparam MLD_DW_RES        = 26;
localparam MLD_DW_RSV_FIRST  = 28;
localparam MLD_DW_RSV_LAST   = 30;
localparam MLD_DW_CRC        = 31;

localparam [7:0] MLD_OP_GEMM   = 8'h01;
localparam [7:0] MLD_OP_CONV   = 8'h02;
localparam [7:0] MLD_OP_DW     = 8'h03;
localparam [7:0] MLD_OP_MAXPOOL = 8'h04;
localparam [7:0] MLD_OP_AVGPOOL = 8'h05;
localparam MLD_DF_FMTA_LSB     = 8;
localparam MLD_DF_FMTB_LSB     = 10;
localparam MLD_DF_OFMT_LSB     = 12;
localparam MLD_DF_IRQ          = 16;
localparam MLD_DF_BARRIER      = 17;
localparam MLD_DF_NOCHK        = 18;
localparam MLD_DF_DUMP         = 19;
localparam MLD_DF_RELU         = 20;
localparam MLD_DF_CLIP         = 21;
localparam MLD_DF_RES          = 22;
localparam [31:0] MLD_DF_RSV_MASK = 32'hFF80_8000;

// Window geometry fields of words 22 to 25
localparam MLD_DK_KH_LSB       = 0;
localparam MLD_DK_KW_LSB       = 4;
localparam MLD_DK_SH_LSB       = 8;
localparam MLD_DK_SW_LSB       = 12;
localparam MLD_DK_DH_LSB       = 16;
localparam MLD_DK_DW_LSB       = 20;
localparam MLD_DP_PT_LSB       = 0;
localparam MLD_DP_PB_LSB       = 8;
localparam MLD_DP_PL_LSB       = 16;
localparam MLD_DP_PR_LSB       = 24;

// Window limits
localparam MLD_WIN_HW_MAX      = 4095;
localparam MLD_WIN_C_MAX       = 2048;
localparam MLD_WIN_OW_MAX      = 256;
localparam MLD_WIN_K_CONV      = 7;
localparam MLD_WIN_K_LANE      = 3;
localparam MLD_WIN_F_MAX       = 7;

// CRC-32
localparam [31:0] MLD_CRC_POLY = 32'hEDB88320;
localparam [31:0] MLD_CRC_INIT = 32'hFFFFFFFF;

// Job slot states
localparam MLD_JS_W            = 3;
localparam [2:0] MLD_JS_EMPTY  = 3'd0;
localparam [2:0] MLD_JS_LOAD   = 3'd1;
localparam [2:0] MLD_JS_READY  = 3'd2;
localparam [2:0] MLD_JS_RUN    = 3'd3;
localparam [2:0] MLD_JS_ABORT  = 3'd4;
localparam [2:0] MLD_JS_DRAIN  = 3'd5;
localparam [2:0] MLD_JS_END    = 3'd6;
localparam [2:0] MLD_JS_STATUS = 3'd7;

// Planner sequencer states
localparam MLD_PS_W            = 2;
localparam [1:0] MLD_PS_IDLE   = 2'd0;
localparam [1:0] MLD_PS_SETUP  = 2'd1;
localparam [1:0] MLD_PS_RUN    = 2'd2;
localparam [1:0] MLD_PS_BASE   = 2'd3;

// Planner tile issue tap and state for the mld_saf shadow
localparam MLD_ISSUE_TAP_W     = MLD_PS_W + 325;
localparam MLD_ISSUE_STATE_W   = 114 + MLD_TC_W;

// Validator states
localparam MLD_VS_W            = 3;
localparam [2:0] MLD_VS_IDLE   = 3'd0;
localparam [2:0] MLD_VS_FIT    = 3'd1;
localparam [2:0] MLD_VS_MUL    = 3'd2;
localparam [2:0] MLD_VS_WIN    = 3'd3;
localparam [2:0] MLD_VS_DONE   = 3'd4;
localparam [2:0] MLD_VS_DIV    = 3'd5;
localparam [2:0] MLD_VS_WFIT   = 3'd6;

// Staging entry states
localparam [1:0] MLD_EN_FREE   = 2'd0;
localparam [1:0] MLD_EN_WAIT   = 2'd1;
localparam [1:0] MLD_EN_STORE  = 2'd2;
localparam [1:0] MLD_EN_RES    = 2'd3;

// Transfer ids: {kind, buffer, sequence}
localparam [1:0] MLD_XK_A     = 2'd0;
localparam [1:0] MLD_XK_B     = 2'd1;
localparam [1:0] MLD_XK_PARAM = 2'd2;
localparam [1:0] MLD_XK_STORE = 2'd3;
localparam [1:0] MLD_XP_IMG0  = 2'd0;
localparam [1:0] MLD_XP_IMG1  = 2'd1;
localparam [1:0] MLD_XP_DUMP  = 2'd2;
localparam [5:0] MLD_XID_STATUS = 6'h3F;

// Buffer counts per job half
localparam MLD_ABUFS        = 2;
localparam MLD_BBUFS        = 4;
localparam MLD_SBUFS        = 4;
localparam MLD_LOAD_SEQ     = 4;
localparam MLD_MT_MAX       = 256;
localparam MLD_MT_MIN       = 8;

// Checksum dump record per tile, word offsets of its parts
localparam [24:0] MLD_DUMP_BYTES  = 25'd4096;
localparam MLD_DUMP_CSUM_COL      = 0;
localparam MLD_DUMP_MAG_COL       = 256;
localparam MLD_DUMP_CSUM_ROW      = 512;
localparam MLD_DUMP_MAG_ROW       = 576;

// Status record
localparam MLD_STS_BYTES    = 32;

// Flags kept with a job: {clip, relu, dump, nochk, barrier, irq}
localparam MLD_JF_W        = 6;
localparam MLD_JF_IRQ      = 0;
localparam MLD_JF_BARRIER  = 1;
localparam MLD_JF_NOCHK    = 2;
localparam MLD_JF_DUMP     = 3;
localparam MLD_JF_RELU     = 4;
localparam MLD_JF_CLIP     = 5;

// Validated job record
localparam MLD_JR_A_LSB      = 0;
localparam MLD_JR_B_LSB      = 40;
localparam MLD_JR_C_LSB      = 80;
localparam MLD_JR_P_LSB      = 120;
localparam MLD_JR_S_LSB      = 160;
localparam MLD_JR_D_LSB      = 200;
localparam MLD_JR_WB_LSB     = 240;
localparam MLD_JR_WL_LSB     = 280;
localparam MLD_JR_ADDR_W     = 40;
localparam MLD_JR_M_LSB      = 320;
localparam MLD_JR_N_LSB      = 336;
localparam MLD_JR_K_LSB      = 352;
localparam MLD_JR_FMTA_LSB   = 368;
localparam MLD_JR_FMTB_LSB   = 370;
localparam MLD_JR_OFMT_LSB   = 372;
localparam MLD_JR_FLAGS_LSB  = 375;
localparam MLD_JR_ZP_LSB     = 381;
localparam MLD_JR_CLO_LSB    = 389;
localparam MLD_JR_CHI_LSB    = 397;
localparam MLD_JR_COOKIE_LSB = 405;
localparam MLD_JR_MTLOG_LSB  = 437;
localparam MLD_JR_MTLOG_W    = 4;
localparam MLD_JR_WIDE       = 441;
localparam MLD_JR_STSOK      = 442;
localparam MLD_JR_WDOG_LSB   = 443;
localparam MLD_JR_OPK_LSB    = 475;
localparam MLD_JR_AVG        = 477;
localparam MLD_JR_RES        = 478;
localparam MLD_JR_R_LSB      = 479;
localparam MLD_JR_H_LSB      = 519;
localparam MLD_JR_IW_LSB     = 531;
localparam MLD_JR_HW_W       = 12;
localparam MLD_JR_OW_LSB     = 543;
localparam MLD_JR_OW_W       = 9;
localparam MLD_JR_KH_LSB     = 552;
localparam MLD_JR_KW_LSB     = 555;
localparam MLD_JR_SH_LSB     = 558;
localparam MLD_JR_SW_LSB     = 561;
localparam MLD_JR_DH_LSB     = 564;
localparam MLD_JR_DW_LSB     = 567;
localparam MLD_JR_PT_LSB     = 570;
localparam MLD_JR_PL_LSB     = 573;
localparam MLD_JR_F_W        = 3;
localparam MLD_JR_CG_LSB     = 576;
localparam MLD_JR_CG_W       = 7;
localparam MLD_JR_CLAST_LSB  = 583;
localparam MLD_JR_CLAST_W    = 6;
localparam MLD_JR_TR_LSB     = 589;
localparam MLD_JR_TR_W       = 9;
localparam MLD_JR_BROWS_LSB  = 598;
localparam MLD_JR_BROWS_W    = 13;
localparam MLD_JR_OH_LSB     = 611;
localparam MLD_JR_OH_W       = 16;
localparam MLD_JR_ROWB_LSB   = 627;
localparam MLD_JR_ROWB_W     = 19;
localparam MLD_JR_ASTR_LSB   = 646;
localparam MLD_JR_ABYTES_LSB = 666;
localparam MLD_JR_RSTEP_LSB  = 686;
localparam MLD_JR_PLANE_LSB  = 718;
localparam MLD_JR_W          = 750;

// Tile height choices, tallest first
localparam MLD_MTLOG_MAX    = 8;
localparam MLD_MTLOG_MIN    = 3;
