// Checker constants

// Check rows per pass
localparam MLD_CHK_NCHK_INT = 4;
localparam MLD_CHK_NCHK_FP = 6;

// Kappa and n
localparam MLD_CHK_KAPPA_W = 17;
localparam MLD_CHK_NTERM_W = 21;
localparam MLD_CHK_SPAN_W = 9;
localparam MLD_CHK_REG_W = 32;

// Threshold comparator: wide integer significands
localparam MLD_CHK_DIFF_W = 66;
localparam MLD_CHK_THR_W = 66;
localparam MLD_CHK_CMP_W = 132;
localparam MLD_CHK_DIFF_EXACT = 40;
localparam MLD_CHK_THR_EXACT = 24;

// Comparator stages
localparam MLD_CHK_CMP_LAT = 5;

// Wide INT column sums
localparam MLD_CHK_WIDE_W = 40;

// Lane snapshot fields, read column by column by the tile-end walk
localparam MLD_CHK_SNAP_PART_AT = 0;
localparam MLD_CHK_SNAP_DIG0_AT = 128;
localparam MLD_CHK_SNAP_DIG1_AT = 160;
localparam MLD_CHK_SNAP_DIG2_AT = 192;
localparam MLD_CHK_SNAP_MAG_AT = 224;
localparam MLD_CHK_SNAP_WCHK_AT = 256;
localparam MLD_CHK_SNAP_WABSCHK_AT = 288;
localparam MLD_CHK_SNAP_WSUM_AT = 320;
localparam MLD_CHK_SNAP_WABS_AT = 352;
localparam MLD_CHK_SNAP_WIDE_AT = 384;
localparam MLD_CHK_SNAP_NONFINITE_ROW_AT = MLD_CHK_SNAP_WIDE_AT + MLD_CHK_WIDE_W;
localparam MLD_CHK_SNAP_NONFINITE_WEIGHT_AT = MLD_CHK_SNAP_NONFINITE_ROW_AT + 1;
localparam MLD_CHK_SNAP_DBE_AT = MLD_CHK_SNAP_NONFINITE_WEIGHT_AT + 1;
localparam MLD_CHK_SNAP_W = MLD_CHK_SNAP_DBE_AT + 1;

// Column result bits of the tile-end walk
localparam MLD_CHK_RES_W = 7;
localparam MLD_CHK_RES_COL_EVAL = 0;
localparam MLD_CHK_RES_COL_FAIL = 1;
localparam MLD_CHK_RES_W_EVAL = 2;
localparam MLD_CHK_RES_W_FAIL = 3;
localparam MLD_CHK_RES_WIDE_FAIL = 4;
localparam MLD_CHK_RES_NONFINITE = 5;
localparam MLD_CHK_RES_DBE = 6;

// Unit delay from a walked column to its result
localparam MLD_CHK_TEND_LAT = 10;

// Verdict fields
localparam MLD_CHK_FIRST_ROW_W = 9;
localparam [8:0] MLD_CHK_NO_ROW = 9'h1FF;
localparam MLD_CHK_EXC_W = 16;

// Dump port
localparam MLD_CHK_DUMP_IDX_W = 10;

// Column check kinds
localparam MLD_CHK_CK_W = 2;
localparam [1:0] MLD_CHK_CK_NONE = 2'd0;
localparam [1:0] MLD_CHK_CK_DIGIT = 2'd1;
localparam [1:0] MLD_CHK_CK_CORNER = 2'd2;

// Magnitude limit for the non-finite rule, exponent field of 2^127
localparam [7:0] MLD_CHK_MAG_EXP_LIM = 8'd254;
