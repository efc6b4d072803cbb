// DMA write address channel

module mld_dma_aw (
    clk,
    rst_n,
    staged_valid,
    staged_ready,
    staged_rec,
    slot_stop,
    sts_valid,
    sts_ready,
    sts_addr,
    sts_done,
    id_free_valid,
    id_free_id,
    alloc_valid,
    alloc_id,
    alloc_status,
    alloc_slot,
    alloc_maddr,
    wjob_valid,
    wjob_ready,
    wjob,
    poison_valid,
    poison_slot,
    poison_addr,
    drop_valid,
    drop_slot,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    aw_state
);
  parameter AW = 40;
  parameter SPM_KIB = 512;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include carries constants this module does not need
  `include "mld_dma_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SPM_AW = $clog2(SPM_KIB * 1024);
  localparam REC_W = SPM_AW + 1 + 1 + 8 + 1 + MLD_DMA_RUN_BEAT_W + MLD_DMA_SLOT_W + MLD_DMA_LEN_W + AW;
  // Write job: {drop, status, buf, lanes, run_end, run_beat, slot, len}
  localparam WJOB_W = 1 + 1 + 1 + 8 + 1 + MLD_DMA_RUN_BEAT_W + MLD_DMA_SLOT_W + MLD_DMA_LEN_W;

  input clk;
  input rst_n;
  input staged_valid;
  output staged_ready;
  input [REC_W-1:0] staged_rec;
  input [MLD_DMA_SLOTS-1:0] slot_stop;
  input sts_valid;
  output sts_ready;
  input [AW-1:0] sts_addr;
  input sts_done;
  input id_free_valid;
  input [MLD_DMA_ID_W-1:0] id_free_id;
  output alloc_valid;
  output [MLD_DMA_ID_W-1:0] alloc_id;
  output alloc_status;
  output [MLD_DMA_SLOT_W-1:0] alloc_slot;
  output [AW-1:0] alloc_maddr;
  output wjob_valid;
  input wjob_ready;
  output [WJOB_W-1:0] wjob;
  output poison_valid;
  output [MLD_DMA_SLOT_W-1:0] poison_slot;
  output [SPM_AW-1:0] poison_addr;
  output drop_valid;
  output [MLD_DMA_SLOT_W-1:0] drop_slot;
  output m_axi_awvalid;
  input m_axi_awready;
  output [MLD_DMA_ID_W-1:0] m_axi_awid;
  output [AW-1:0] m_axi_awaddr;
  output [7:0] m_axi_awlen;
  output [MLD_DMA_AW_STATE_W-1:0] aw_state;

  // Record fields
  wire [AW-1:0] rec_maddr = staged_rec[0+:AW];
  wire [MLD_DMA_LEN_W-1:0] rec_len = staged_rec[AW+:MLD_DMA_LEN_W];
  wire [MLD_DMA_SLOT_W-1:0] rec_slot = staged_rec[AW+MLD_DMA_LEN_W+:MLD_DMA_SLOT_W];
  wire [MLD_DMA_RUN_BEAT_W+9:0] rec_strobe_info = staged_rec[AW+MLD_DMA_LEN_W+MLD_DMA_SLOT_W+:MLD_DMA_RUN_BEAT_W+10];
  wire rec_poisoned = staged_rec[REC_W-SPM_AW-1];
  wire [SPM_AW-1:0] rec_poison_addr = staged_rec[REC_W-1-:SPM_AW];
  wire rec_drop = rec_poisoned || slot_stop[rec_slot];

  reg [MLD_DMA_WR_IDS-1:0] free_q;
  reg awvalid_q;
  reg [2:0] awid_q;
  reg [AW-1:0] awaddr_q;
  reg [MLD_DMA_LEN_W-1:0] awlen_q;
  reg sts_busy_q;

  reg [2:0] next_id;
  integer index;
  always @* begin
    next_id = 3'd0;
    for (index = MLD_DMA_WR_IDS - 1; index >= 0; index = index - 1) begin
      if (free_q[index]) begin
        next_id = index[2:0];
      end
    end
  end

  wire aw_open = (!awvalid_q || m_axi_awready) && (free_q != {MLD_DMA_WR_IDS{1'b0}}) && wjob_ready;

  // Status writes go ahead of store bursts, one at a time
  assign sts_ready = aw_open && !sts_busy_q;
  wire sts_take = sts_valid && sts_ready;
  wire rec_issue = staged_valid && !rec_drop && aw_open && !sts_valid;
  wire rec_discard = staged_valid && rec_drop && wjob_ready && !sts_take;
  assign staged_ready = rec_issue || rec_discard;

  assign alloc_valid = sts_take || rec_issue;
  assign alloc_id = {1'b0, next_id};
  assign alloc_status = sts_take;
  assign alloc_slot = rec_slot;
  assign alloc_maddr = sts_take ? sts_addr : rec_maddr;

  assign wjob_valid = sts_take || rec_issue || rec_discard;
  assign wjob = sts_take ? {1'b0, 1'b1, {(MLD_DMA_RUN_BEAT_W + 10) {1'b0}}, {MLD_DMA_SLOT_W{1'b0}}, {MLD_DMA_LEN_W{1'b0}}}
                         : {rec_discard, 1'b0, rec_strobe_info, rec_slot, rec_len};

  assign poison_valid = rec_discard && rec_poisoned && !slot_stop[rec_slot];
  assign poison_slot = rec_slot;
  assign poison_addr = rec_poison_addr;
  assign drop_valid = rec_discard;
  assign drop_slot = rec_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q     <= {MLD_DMA_WR_IDS{1'b1}};
      awvalid_q  <= 1'b0;
      awid_q     <= 3'd0;
      awaddr_q   <= {AW{1'b0}};
      awlen_q    <= {MLD_DMA_LEN_W{1'b0}};
      sts_busy_q <= 1'b0;
    end else begin
      if (m_axi_awready) begin
        awvalid_q <= 1'b0;
      end
      if (alloc_valid) begin
        awvalid_q <= 1'b1;
        awid_q    <= next_id;
        awaddr_q  <= alloc_maddr;
        awlen_q   <= sts_take ? {MLD_DMA_LEN_W{1'b0}} : rec_len;
      end
      if (sts_take) begin
        sts_busy_q <= 1'b1;
      end else if (sts_done) begin
        sts_busy_q <= 1'b0;
      end
      free_q <= (free_q & ~({{(MLD_DMA_WR_IDS - 1) {1'b0}}, alloc_valid} << next_id))
              | ({{(MLD_DMA_WR_IDS - 1) {1'b0}}, id_free_valid} << id_free_id[2:0]);
    end
  end

  assign m_axi_awvalid = awvalid_q;
  assign m_axi_awid = {1'b0, awid_q};
  assign m_axi_awaddr = awaddr_q;
  assign m_axi_awlen = {4'd0, awlen_q};

  assign aw_state = {awvalid_q, sts_busy_q, free_q[6:0]};

  // Write identifiers stay below 8, so the top free bit and the id's top bit are redundant
  wire unused_bits = &{1'b0, id_free_id[3], free_q[7]};

endmodule
