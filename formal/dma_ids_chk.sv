// Write IDs of mld_dma against its B table

module dma_ids_chk (
    input logic clk,
    input logic rst_n,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [3:0] m_axi_awid,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [3:0] m_axi_bid,
    input logic [7:0] id_free,
    input logic [7:0] id_pending
);

  // Track the write IDs whose address was taken and not yet answered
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

  // Answer only an open write
  always_comb begin
    if (rst_n && m_axi_bvalid) assume (aw_open[m_axi_bid]);
  end

  // Reuse a write ID only once it was answered
`ifndef FORMAL
  assert property (@(posedge clk) disable iff (!rst_n) aw_take |-> !aw_open[m_axi_awid])
  else $error("write ID reused before its response");
`endif

  always_comb begin
    if (rst_n && aw_take) assert (!aw_open[m_axi_awid]);
  end

  // Tie the free list and the address register to the B table
  always_comb begin
    if (rst_n) begin
      assert (id_free == ~id_pending);
      assert (aw_open[15:8] == 8'd0 && (aw_open[7:0] & ~id_pending) == 8'd0);
      if (m_axi_awvalid) assert (m_axi_awid[3] == 1'b0 && id_pending[m_axi_awid[2:0]]);
      if (m_axi_awvalid) assert (!aw_open[m_axi_awid]);
    end
  end

  // Show a write ID taken again after its response
  logic [7:0] answered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) answered <= '0;
    else if (b_take) answered[m_axi_bid[2:0]] <= 1'b1;
  end

  always_ff @(posedge clk) begin
    cover (rst_n && aw_take && answered[m_axi_awid[2:0]]);
  end

endmodule
