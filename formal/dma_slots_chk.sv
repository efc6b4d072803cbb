// Open burst counts of the mld_dma store slots

module dma_slots_chk #(
    parameter AW = 40,
    parameter LEN_W = 4,
    parameter REC_SLOT = AW + LEN_W
) (
    input logic clk,
    input logic rst_n,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [3:0] m_axi_awid,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [3:0] m_axi_bid,
    input logic [7:0] id_free,
    input logic [7:0] id_pending,
    input logic [7:0] id_status,
    input logic [15:0] id_slot,
    input logic b_done,
    input logic [1:0] b_done_slot,
    input logic [23:0] slot_out,
    input logic [3:0] slot_used,
    input logic [3:0] slot_issued,
    input logic gen_active,
    input logic gen_finishing,
    input logic gen_out_valid,
    input logic [1:0] gen_slot,
    input logic [1:0] gen_out_slot,
    input logic spm_read_take,
    input logic spm_rsp_valid,
    input logic cur_valid,
    input logic [1:0] cur_slot,
    input logic [1:0] pend_slot0,
    input logic [1:0] pend_slot1,
    input logic pend_rd,
    input logic [1:0] pend_count,
    input logic [1:0] staged_slot0,
    input logic [1:0] staged_slot1,
    input logic staged_rd,
    input logic [1:0] staged_count,
    input logic [7:0] tag_last,
    input logic [2:0] tag_rd,
    input logic [3:0] tag_count
);

  // Answer every scratchpad read exactly three cycles after it was taken
  logic [2:0] spm_read_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) spm_read_age <= '0;
    else spm_read_age <= {spm_read_age[1:0], spm_read_take};
  end

  always_comb begin
    if (rst_n) assume (spm_rsp_valid == spm_read_age[2]);
  end

  // Answer only an open write
  logic [15:0] aw_open;

  wire aw_take = m_axi_awvalid && m_axi_awready;
  wire b_take = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) aw_open <= '0;
    else begin
      if (b_take) aw_open[m_axi_bid] <= 1'b0;
      if (aw_take) aw_open[m_axi_awid] <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && m_axi_bvalid) assume (aw_open[m_axi_bid]);
  end

  // Count the bursts of each slot held in staging, waiting for B or just answered
  logic [5:0] held[4];

  always_comb begin
    for (int s = 0; s < 4; s++) begin
      held[s] = 6'(cur_valid && cur_slot == 2'(s));
      if (pend_count >= 2'd1) held[s] += 6'((pend_rd ? pend_slot1 : pend_slot0) == 2'(s));
      if (pend_count == 2'd2) held[s] += 6'((pend_rd ? pend_slot0 : pend_slot1) == 2'(s));
      if (staged_count >= 2'd1) held[s] += 6'((staged_rd ? staged_slot1 : staged_slot0) == 2'(s));
      if (staged_count == 2'd2) held[s] += 6'((staged_rd ? staged_slot0 : staged_slot1) == 2'(s));
      for (int i = 0; i < 8; i++) held[s] += 6'(id_pending[i] && !id_status[i] && id_slot[i*2+:2] == 2'(s));
      held[s] += 6'(b_done && b_done_slot == 2'(s));
    end
  end

  // Count the last-beat tags of the reads in flight
  logic [3:0] last_tags;

  always_comb begin
    last_tags = '0;
    for (int k = 0; k < 8; k++) begin
      if (4'(k) < tag_count) last_tags += 4'(tag_last[3'(tag_rd + 3'(k))]);
    end
  end

  // Keep every slot's open burst count equal to the bursts it holds
`ifndef FORMAL
  for (genvar s = 0; s < 4; s++) begin : g_held
    assert property (@(posedge clk) disable iff (!rst_n) slot_out[s*6+:6] == held[s])
    else $error("open burst count of store slot %0d differs from its bursts", s);
  end
`endif

  always_comb begin
    if (rst_n) begin
      for (int s = 0; s < 4; s++) assert (slot_out[s*6+:6] == held[s]);
    end
  end

  // Keep a slot in use while it holds a burst or its generator runs
`ifndef FORMAL
  for (genvar s = 0; s < 4; s++) begin : g_used
    assert property (@(posedge clk) disable iff (!rst_n) held[s] != 6'd0 |-> slot_used[s])
    else $error("store slot %0d released with bursts open", s);
  end
`endif

  always_comb begin
    if (rst_n) begin
      for (int s = 0; s < 4; s++) begin
        if (held[s] != 6'd0) assert (slot_used[s]);
      end
      if (gen_active || gen_finishing) assert (slot_used[gen_slot] && !slot_issued[gen_slot]);
      if (gen_out_valid) assert ((gen_active || gen_finishing) && gen_out_slot == gen_slot);
    end
  end

  // Tie the staging queues, the read tags and the write IDs together
  always_comb begin
    if (rst_n) begin
      assert (4'($countones(spm_read_age)) == tag_count);
      assert (last_tags == 4'(pend_count));
      assert (3'(pend_count) + 3'(staged_count) <= 3'd2);
      assert (id_free == ~id_pending);
      assert (aw_open[15:8] == 8'd0 && (aw_open[7:0] & ~id_pending) == 8'd0);
      if (m_axi_awvalid) assert (m_axi_awid[3] == 1'b0 && id_pending[m_axi_awid[2:0]]);
      if (m_axi_awvalid) assert (!aw_open[m_axi_awid]);
    end
  end

  // Show a store burst waiting for its B response
  always_ff @(posedge clk) begin
    cover (rst_n && (id_pending & ~id_status) != 8'd0);
  end

endmodule
