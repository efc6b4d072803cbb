// Store beats of mld_dma against the transfers it was given

module dma_release_chk (
    input logic clk,
    input logic rst_n,
    input logic xf_take,
    input logic xf_store,
    input logic dma_xf_done_valid,
    input logic dma_xf_done_dir,
    input logic sts_take,
    input logic sts_refuse,
    input logic dma_sts_done_valid,
    input logic beat_send,
    input logic beat_status,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [3:0] m_axi_awid,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_wlast,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [3:0] m_axi_bid,
    input logic spm_read_take,
    input logic spm_dma_rsp_valid
);

  // Answer every scratchpad read exactly three cycles after it was taken
  logic [2:0] spm_read_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) spm_read_age <= '0;
    else spm_read_age <= {spm_read_age[1:0], spm_read_take};
  end

  always_comb begin
    if (rst_n) assume (spm_dma_rsp_valid == spm_read_age[2]);
  end

  // Number every write burst in address order and count the bursts whose last beat has left
  // W bursts follow AW order, and a burst's beats can leave before its AW handshake.
  logic [15:0] aw_open;
  logic [5:0] aw_seq[16];
  logic [5:0] aw_count;
  logic [5:0] wlast_count;

  wire aw_take = m_axi_awvalid && m_axi_awready;
  wire wlast_take = m_axi_wvalid && m_axi_wready && m_axi_wlast;
  wire b_take = m_axi_bvalid && m_axi_bready;
  wire [5:0] b_behind = wlast_count - aw_seq[m_axi_bid];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open <= '0;
      aw_count <= '0;
      wlast_count <= '0;
      for (int i = 0; i < 16; i++) aw_seq[i] <= '0;
    end else begin
      if (b_take) aw_open[m_axi_bid] <= 1'b0;
      if (aw_take) begin
        aw_open[m_axi_awid] <= 1'b1;
        aw_seq[m_axi_awid] <= aw_count;
        aw_count <= aw_count + 6'd1;
      end
      if (wlast_take) wlast_count <= wlast_count + 6'd1;
    end
  end

  // Answer only an open write, once, after its last beat
  always_comb begin
    if (rst_n && m_axi_bvalid)
      assume (aw_open[m_axi_bid] && b_behind != 6'd0 && b_behind <= 6'd32);
  end

  // Reuse a write ID only once it was answered
`ifndef FORMAL
  assert property (@(posedge clk) disable iff (!rst_n) aw_take |-> !aw_open[m_axi_awid])
  else $error("write ID reused before its response");
`endif

  always_comb begin
    if (rst_n && aw_take) assert (!aw_open[m_axi_awid]);
  end

  // Count store transfers and status writes taken but not yet answered
  logic [3:0] store_open;
  logic [1:0] status_open;
  logic w_status;

  wire store_in = xf_take && xf_store;
  wire store_out = dma_xf_done_valid && dma_xf_done_dir;
  wire status_in = sts_take || sts_refuse;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_open <= '0;
      status_open <= '0;
      w_status <= 1'b0;
    end else begin
      store_open <= store_open + 4'(store_in) - 4'(store_out);
      status_open <= status_open + 2'(status_in) - 2'(dma_sts_done_valid);
      if (beat_send) w_status <= beat_status;
    end
  end

  wire store_beat = m_axi_wvalid && !w_status;
  wire status_beat = m_axi_wvalid && w_status;

`ifndef FORMAL
  assert property (@(posedge clk) disable iff (!rst_n) store_beat |-> store_open != 4'd0)
  else $error("store beat with no store transfer open");

  assert property (@(posedge clk) disable iff (!rst_n) status_beat |-> status_open != 2'd0)
  else $error("status beat with no status write open");

  assert property (@(posedge clk) disable iff (!rst_n)
      (!store_out || store_open != 4'd0) && (!dma_sts_done_valid || status_open != 2'd0))
  else $error("completion with nothing open");

  assert property (@(posedge clk) disable iff (!rst_n)
      store_in && !store_out |-> store_open != 4'hf)
  else $error("open store count overflows");
`endif

  always_comb begin
    if (rst_n) begin
      if (store_beat) assert (store_open != 4'd0);
      if (status_beat) assert (status_open != 2'd0);
      if (store_out) assert (store_open != 4'd0);
      if (dma_sts_done_valid) assert (status_open != 2'd0);
      if (store_in && !store_out) assert (store_open != 4'hf);
    end
  end

  // Count the store bursts whose last beat has left
  logic [1:0] store_bursts;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) store_bursts <= '0;
    else if (store_beat && m_axi_wready && m_axi_wlast && store_bursts != 2'd3)
      store_bursts <= store_bursts + 2'd1;
  end

  // Show that store and status beats leave, and that a second store burst ends
  always_ff @(posedge clk) begin
    cover (rst_n && store_beat && m_axi_wready);
    cover (rst_n && status_beat && m_axi_wready);
    cover (rst_n && store_beat && m_axi_wready && m_axi_wlast && store_bursts == 2'd1);
  end

endmodule
