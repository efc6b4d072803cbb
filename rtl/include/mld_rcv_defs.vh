// Recovery constants

// Recovery state, padded to the common state width
localparam MLD_RCV_ST_W = 8;
localparam [7:0] MLD_RCV_ST_IDLE = 8'd0;
localparam [7:0] MLD_RCV_ST_RETRY = 8'd1;
localparam [7:0] MLD_RCV_ST_RETRY_NARROW = 8'd2;
localparam [7:0] MLD_RCV_ST_WITNESS = 8'd3;
localparam [7:0] MLD_RCV_ST_WITNESS_NARROW = 8'd4;
localparam [7:0] MLD_RCV_ST_FATAL = 8'd5;

// Slot states
localparam MLD_RCV_SL_W = 3;
localparam [2:0] MLD_RCV_SL_FREE = 3'd0;
localparam [2:0] MLD_RCV_SL_RUN = 3'd1;
localparam [2:0] MLD_RCV_SL_RETRY = 3'd2;
localparam [2:0] MLD_RCV_SL_REL = 3'd3;
localparam [2:0] MLD_RCV_SL_SHOW = 3'd4;
localparam [2:0] MLD_RCV_SL_DRAIN = 3'd5;

// Attempt limit, the third run is the last
localparam [1:0] MLD_RCV_LAST_ATT = 2'd2;

// Spare diagnosis, mirror failures in a row before commit
localparam [1:0] MLD_RCV_MIRROR_LIMIT = 2'd2;

// Failing lane of a tile end, none recorded
localparam [7:0] MLD_RCV_NO_LANE = 8'hff;
