// Scratchpad constants

// Bank geometry
localparam MLD_SPM_BANKS      = 16;
localparam MLD_SPM_BANK_W     = 4;
localparam MLD_SPM_BANK_LSB   = 4;
localparam MLD_SPM_ROW_LSB    = 8;
localparam MLD_SPM_LANES      = 4;
localparam MLD_SPM_LANE_W     = 32;
localparam MLD_SPM_CODE_W     = 39;
localparam MLD_SPM_WORD_W     = 128;

// Client indices
localparam MLD_SPM_CLIENTS    = 5;
localparam MLD_SPM_C_ACT      = 0;
localparam MLD_SPM_C_WGT      = 1;
localparam MLD_SPM_C_DMA      = 2;
localparam MLD_SPM_C_VWR      = 3;
localparam MLD_SPM_C_VRD      = 4;

// Grant order, first entry in the low bits
localparam [14:0] MLD_SPM_URGENT_ORDER = {3'd1, 3'd0, 3'd4, 3'd3, 3'd2};
localparam [14:0] MLD_SPM_NORMAL_ORDER = {3'd4, 3'd3, 3'd2, 3'd1, 3'd0};

// Arbitration and scrub timing
localparam MLD_SPM_WAIT_W         = 3;
localparam MLD_SPM_URGENT_WAIT    = 4;
localparam MLD_SPM_SCRUB_INTERVAL = 16;
localparam MLD_SPM_READ_LATENCY   = 3;

// Scrubber states
localparam MLD_SPM_SCRUB_ST_W        = 2;
localparam [1:0] MLD_SPM_SCRUB_READ  = 2'd0;
localparam [1:0] MLD_SPM_SCRUB_WAIT  = 2'd1;
localparam [1:0] MLD_SPM_SCRUB_WRITE = 2'd2;
