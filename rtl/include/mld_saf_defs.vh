// Safety monitor constants

// Alarm causes
localparam MLD_SAF_CAUSE_W = 8;
localparam [7:0] MLD_SAF_CAUSE_NONE = 8'h00;
localparam [7:0] MLD_SAF_CAUSE_RCV = 8'h01;
localparam [7:0] MLD_SAF_CAUSE_ROWDUP = 8'h02;
localparam [7:0] MLD_SAF_CAUSE_DRAIN = 8'h03;
localparam [7:0] MLD_SAF_CAUSE_DRAIN_FEED = 8'h04;
localparam [7:0] MLD_SAF_CAUSE_DRAIN_VPU = 8'h05;
localparam [7:0] MLD_SAF_CAUSE_DRAIN_RCV = 8'h06;
localparam [7:0] MLD_SAF_CAUSE_DRAIN_PLAN = 8'h07;
localparam [7:0] MLD_SAF_CAUSE_STCOUNT = 8'h10;
localparam [7:0] MLD_SAF_CAUSE_STORPHAN = 8'h11;
localparam [7:0] MLD_SAF_CAUSE_SCRUB = 8'h12;
localparam [7:0] MLD_SAF_CAUSE_SH_CMD_JOB = 8'h20;
localparam [7:0] MLD_SAF_CAUSE_SH_FEED_SEQ = 8'h21;
localparam [7:0] MLD_SAF_CAUSE_SH_RCV_FSM = 8'h22;
localparam [7:0] MLD_SAF_CAUSE_SH_DMA_AR = 8'h23;
localparam [7:0] MLD_SAF_CAUSE_SH_DMA_R = 8'h24;
localparam [7:0] MLD_SAF_CAUSE_SH_DMA_AW = 8'h25;
localparam [7:0] MLD_SAF_CAUSE_SH_DMA_W = 8'h26;
localparam [7:0] MLD_SAF_CAUSE_SH_DMA_B = 8'h27;
localparam [7:0] MLD_SAF_CAUSE_SH_PLAN_ISSUE = 8'h28;
localparam [7:0] MLD_SAF_CAUSE_SH_CHK_SLOT = 8'h29;
localparam [7:0] MLD_SAF_CAUSE_SH_VPU_TEND = 8'h2A;
localparam [7:0] MLD_SAF_CAUSE_DV_FEED_ROW = 8'h30;
localparam [7:0] MLD_SAF_CAUSE_DV_RCV_ISS = 8'h31;
localparam [7:0] MLD_SAF_CAUSE_DV_RCV_REL = 8'h32;
localparam [7:0] MLD_SAF_CAUSE_DV_ACC_FIN = 8'h33;
localparam [7:0] MLD_SAF_CAUSE_DV_ACC_OUT = 8'h34;
localparam [7:0] MLD_SAF_CAUSE_DV_CHK_VRD = 8'h35;
localparam [7:0] MLD_SAF_CAUSE_DV_VPU_TEND = 8'h36;
localparam [7:0] MLD_SAF_CAUSE_DV_DMA_DONE = 8'h37;
localparam [7:0] MLD_SAF_CAUSE_DV_DMA_BEATS = 8'h38;
localparam [7:0] MLD_SAF_CAUSE_DV_CMD_ABORT = 8'h39;
localparam [7:0] MLD_SAF_CAUSE_DV_DMA_ABORT = 8'h3A;
localparam [7:0] MLD_SAF_CAUSE_DV_CMD_TILE = 8'h3B;
localparam [7:0] MLD_SAF_CAUSE_DV_FEED_WIN = 8'h3C;
localparam [7:0] MLD_SAF_CAUSE_DV_FEED_WLD = 8'h3D;
localparam [7:0] MLD_SAF_CAUSE_DV_CSE_WSUM = 8'h3E;
localparam [7:0] MLD_SAF_CAUSE_DV_FEED_POISON = 8'h3F;
localparam [7:0] MLD_SAF_CAUSE_DV_CMD_STS = 8'h40;
localparam [7:0] MLD_SAF_CAUSE_DV_CMD_DSC = 8'h41;
localparam [7:0] MLD_SAF_CAUSE_DV_VPU_WR = 8'h42;
localparam [7:0] MLD_SAF_CAUSE_DV_DMA_STS = 8'h43;
localparam [7:0] MLD_SAF_CAUSE_DV_DMA_DSC = 8'h44;
localparam [7:0] MLD_SAF_CAUSE_DV_DMA_SPM = 8'h45;
localparam [7:0] MLD_SAF_CAUSE_DV_FEED_ACT = 8'h46;
localparam [7:0] MLD_SAF_CAUSE_DV_FEED_WGT = 8'h47;
localparam [7:0] MLD_SAF_CAUSE_DV_VPU_RD = 8'h48;
localparam [7:0] MLD_SAF_CAUSE_DV_CSE_WIN = 8'h49;
localparam [7:0] MLD_SAF_CAUSE_DV_CMD_XF = 8'h4A;
localparam [7:0] MLD_SAF_CAUSE_DV_CMD_STEXP = 8'h4B;
localparam [7:0] MLD_SAF_CAUSE_DV_DMA_ERR = 8'h4C;
localparam [7:0] MLD_SAF_CAUSE_DV_SPM_ERR = 8'h4D;
localparam [7:0] MLD_SAF_CAUSE_DV_RCV_ERR = 8'h4E;

// Event vector, fatal events first so the lowest index wins
localparam MLD_SAF_EV_RCV = 0;
localparam MLD_SAF_EV_ROWDUP = 1;
localparam MLD_SAF_EV_DRAIN = 2;
localparam MLD_SAF_EV_SH_LSB = 3;
localparam MLD_SAF_SHADOWS = 11;
localparam MLD_SAF_EV_DV_LSB = 14;
localparam MLD_SAF_DUPS = 31;
localparam MLD_SAF_DV_SLOTS = 33;
localparam MLD_SAF_EV_DRAIN_LSB = 47;
localparam MLD_SAF_DRAINS = 4;
localparam MLD_SAF_EV_STCOUNT = 51;
localparam MLD_SAF_EV_STORPHAN = 52;
localparam MLD_SAF_EV_SCRUB = 53;
localparam MLD_SAF_EV_FATAL = 51;
localparam MLD_SAF_EV_W = 54;

// Cause registers, first cause in the low byte of SAF_CAUSE and the sticky mask above it,
// continued from bit 0 of SAF_CAUSE_HI
localparam MLD_SAF_MASK_W = MLD_SAF_EV_W;
localparam MLD_SAF_REG_W = 32;
localparam MLD_SAF_MASK_LO_W = MLD_SAF_REG_W - MLD_SAF_CAUSE_W;
localparam MLD_SAF_MASK_HI_W = MLD_SAF_MASK_W - MLD_SAF_MASK_LO_W;

// Shadow order within the shadow event group, module copies in mld_saf_shadow first
localparam MLD_SAF_SH_COPIES = 8;
localparam MLD_SAF_SH_CMD_JOB = 0;
localparam MLD_SAF_SH_FEED_SEQ = 1;
localparam MLD_SAF_SH_RCV_FSM = 2;
localparam MLD_SAF_SH_DMA_AR = 3;
localparam MLD_SAF_SH_DMA_R = 4;
localparam MLD_SAF_SH_DMA_AW = 5;
localparam MLD_SAF_SH_DMA_W = 6;
localparam MLD_SAF_SH_DMA_B = 7;
localparam MLD_SAF_SH_PLAN_ISSUE = 8;
localparam MLD_SAF_SH_CHK_SLOT = 9;
localparam MLD_SAF_SH_VPU_TEND = 10;

// Duplicated valid order within the valid event group
localparam MLD_SAF_DV_FEED_ROW = 0;
localparam MLD_SAF_DV_RCV_ISS = 1;
localparam MLD_SAF_DV_RCV_REL = 2;
localparam MLD_SAF_DV_ACC_FIN = 3;
localparam MLD_SAF_DV_ACC_OUT = 4;
localparam MLD_SAF_DV_CHK_VRD = 5;
localparam MLD_SAF_DV_VPU_TEND = 6;
localparam MLD_SAF_DV_DMA_DONE = 7;
localparam MLD_SAF_DV_DMA_BEATS = 8;
localparam MLD_SAF_DV_CMD_ABORT = 9;
localparam MLD_SAF_DV_DMA_ABORT = 10;
localparam MLD_SAF_DV_CMD_TILE = 11;
localparam MLD_SAF_DV_FEED_WIN = 12;
localparam MLD_SAF_DV_FEED_WLD = 13;
localparam MLD_SAF_DV_CSE_WSUM = 14;
localparam MLD_SAF_DV_FEED_POISON = 15;
localparam MLD_SAF_DV_CMD_STS = 16;
localparam MLD_SAF_DV_CMD_DSC = 17;
localparam MLD_SAF_DV_VPU_WR = 18;
localparam MLD_SAF_DV_DMA_STS = 19;
localparam MLD_SAF_DV_DMA_DSC = 20;
localparam MLD_SAF_DV_DMA_SPM = 21;
localparam MLD_SAF_DV_FEED_ACT = 22;
localparam MLD_SAF_DV_FEED_WGT = 23;
localparam MLD_SAF_DV_VPU_RD = 24;
localparam MLD_SAF_DV_CSE_WIN = 25;
localparam MLD_SAF_DV_CMD_XF = 26;
localparam MLD_SAF_DV_CMD_STEXP = 27;
localparam MLD_SAF_DV_DMA_ERR = 28;
localparam MLD_SAF_DV_SPM_ERR = 29;
localparam MLD_SAF_DV_RCV_ERR = 30;

// Drain order within the drain event group
localparam MLD_SAF_DR_FEED = 0;
localparam MLD_SAF_DR_VPU = 1;
localparam MLD_SAF_DR_RCV = 2;
localparam MLD_SAF_DR_PLAN = 3;

// Abort drain bound in cycles from cmd_abort_valid to dma_abort_done
localparam MLD_SAF_DRAIN_W = 13;
localparam [12:0] MLD_SAF_DRAIN_MAX = 13'd4095;

// Width of the datapath and planner drain counts, which run from the abort of a job
localparam MLD_SAF_UDRAIN_W = 20;

// Element counters
localparam MLD_SAF_CNT_W = 24;
localparam MLD_SAF_TAPS = 5;

// Outstanding store expectations
localparam MLD_SAF_STQ = 8;
localparam MLD_SAF_STQ_W = 3;

// Transfer id that mld_cmd gives its status writes
localparam [5:0] MLD_SAF_STATUS_ID = 6'h3F;

// Write bursts issued and not yet sent, at most one per write ID
localparam MLD_SAF_STB = 8;
localparam MLD_SAF_STB_W = 3;
