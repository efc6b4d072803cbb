// Safety monitor constants

// Alarm causes
localparam MLD_SAF_CAUSE_W = 8;
localparam [7:0] MLD_SAF_CAUSE_NONE = 8'h00;
localparam [7:0] MLD_SAF_CAUSE_RCV = 8'h01;
localparam [7:0] MLD_SAF_CAUSE_ROWDUP = 8'h02;
localparam [7:0] MLD_SAF_CAUSE_SHADOW = 8'h03;
localparam [7:0] MLD_SAF_CAUSE_STCOUNT = 8'h10;
localparam [7:0] MLD_SAF_CAUSE_STORPHAN = 8'h11;
localparam [7:0] MLD_SAF_CAUSE_WDOG = 8'h12;

// Element counters
localparam MLD_SAF_CNT_W = 24;
localparam MLD_SAF_TAPS = 5;

// Outstanding store expectations
localparam MLD_SAF_STQ = 8;
localparam MLD_SAF_STQ_W = 3;

// Transfer id that mld_cmd gives its status writes
localparam [5:0] MLD_SAF_STATUS_ID = 6'h3F;
