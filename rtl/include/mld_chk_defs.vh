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
