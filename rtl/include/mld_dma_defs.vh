// DMA constants

// AXI encodings
localparam [2:0] MLD_DMA_SIZE      = 3'd5;
localparam [1:0] MLD_DMA_BURST     = 2'b01;
localparam [3:0] MLD_DMA_CACHE     = 4'b0011;
localparam [2:0] MLD_DMA_PROT      = 3'b000;
localparam [1:0] MLD_DMA_RESP_OK   = 2'b00;
localparam [1:0] MLD_DMA_RESP_SLV  = 2'b10;
localparam [1:0] MLD_DMA_RESP_DEC  = 2'b11;

// Beats and bursts
localparam MLD_DMA_BEAT_BYTES  = 32;
localparam MLD_DMA_BEAT_SHIFT  = 5;
localparam MLD_DMA_MAX_BEATS   = 16;
localparam MLD_DMA_LEN_W       = 4;
localparam MLD_DMA_PAGE_SHIFT  = 12;
localparam MLD_DMA_RUN_BEATS_W = 12;

// Identifiers and tables
localparam MLD_DMA_ID_W        = 4;
localparam MLD_DMA_RD_IDS      = 16;
localparam MLD_DMA_WR_IDS      = 8;
localparam MLD_DMA_SLOTS       = 4;
localparam MLD_DMA_SLOT_W      = 2;
localparam MLD_DMA_STAGE_DEPTH = 16;

// Channel state vectors for the shadow copies
localparam MLD_DMA_AR_STATE_W  = 21;
localparam MLD_DMA_R_STATE_W   = 20;
localparam MLD_DMA_AW_STATE_W  = 9;
localparam MLD_DMA_W_STATE_W   = 12;
localparam MLD_DMA_B_STATE_W   = 8;
localparam MLD_DMA_RD_STATE_W  = MLD_DMA_AR_STATE_W + MLD_DMA_R_STATE_W;
localparam MLD_DMA_WR_STATE_W  = MLD_DMA_AW_STATE_W + MLD_DMA_W_STATE_W + MLD_DMA_B_STATE_W;

// Beat position in a run: {period, position}. The strobe pattern covers four beats and repeats
// every four beats of a plain run. A run merged from rows of 1 or 2 beats repeats it every row,
// and its period code gives the row length.
localparam MLD_DMA_RUN_BEAT_W  = 4;
localparam MLD_DMA_RUN_POS_W   = 2;
localparam [1:0] MLD_DMA_PER_1    = 2'd1;
localparam [1:0] MLD_DMA_PER_2    = 2'd2;
localparam [1:0] MLD_DMA_PER_4    = 2'd3;
