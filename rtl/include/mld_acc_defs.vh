// Accumulator constants

// Lane word and its code
localparam MLD_ACC_WORD_W = 32;
localparam MLD_ACC_CODE_W = 39;

// Invert these two check bits to poison a word. A syndrome of weight two always
// decodes as uncorrectable.
localparam [6:0] MLD_ACC_POISON = 7'b000_0011;

// Banks split by row parity
localparam MLD_ACC_BANKS = 2;
localparam MLD_ACC_BANK_DEPTH = 256;
localparam MLD_ACC_BANK_AW = 8;

// Write queue per bank
localparam MLD_ACC_WQ_DEPTH = 2;

// Cycles from pea_res_valid to acc_fin_valid
localparam MLD_ACC_FIN_LAT = 6;

// FP32 fields
localparam MLD_F32_SIG_W = 24;
localparam [31:0] MLD_F32_QNAN = 32'h7FC0_0000;
localparam [7:0] MLD_F32_EXP_MAX = 8'hFF;

// Adder working significand: 24 bits and guard, round, sticky
localparam MLD_FADD_EXT_W = 27;
