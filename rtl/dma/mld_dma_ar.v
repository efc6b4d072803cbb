// DMA read address channel

module mld_dma_ar (
    clk,
    rst_n,
    burst_valid,
    burst_ready,
    burst_maddr,
    burst_len,
    dsc_valid,
    dsc_ready,
    dsc_addr,
    id_free_valid,
    id_free_id,
    alloc_valid,
    alloc_id,
    alloc_desc,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    ar_state
);
  parameter AW = 40;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include carries constants this module does not need
  `include "mld_dma_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input burst_valid;
  output burst_ready;
  input [AW-1:0] burst_maddr;
  input [MLD_DMA_LEN_W-1:0] burst_len;
  input dsc_valid;
  output dsc_ready;
  input [AW-1:0] dsc_addr;
  input id_free_valid;
  input [MLD_DMA_ID_W-1:0] id_free_id;
  output alloc_valid;
  output [MLD_DMA_ID_W-1:0] alloc_id;
  output alloc_desc;
  output m_axi_arvalid;
  input m_axi_arready;
  output [MLD_DMA_ID_W-1:0] m_axi_arid;
  output [AW-1:0] m_axi_araddr;
  output [7:0] m_axi_arlen;
  output [MLD_DMA_AR_STATE_W-1:0] ar_state;

  reg [MLD_DMA_RD_IDS-1:0] free_q;
  reg arvalid_q;
  reg [MLD_DMA_ID_W-1:0] arid_q;
  reg [AW-1:0] araddr_q;
  reg [MLD_DMA_LEN_W-1:0] arlen_q;

  // Find the lowest free identifier
  reg [MLD_DMA_ID_W-1:0] next_id;
  integer index;
  always @* begin
    next_id = {MLD_DMA_ID_W{1'b0}};
    for (index = MLD_DMA_RD_IDS - 1; index >= 0; index = index - 1) begin
      if (free_q[index]) begin
        next_id = index[MLD_DMA_ID_W-1:0];
      end
    end
  end

  wire slot_open = (!arvalid_q || m_axi_arready) && (free_q != {MLD_DMA_RD_IDS{1'b0}});

  // Descriptor fetches go ahead of bursts
  assign dsc_ready = slot_open;
  assign burst_ready = slot_open && !dsc_valid;
  assign alloc_valid = (dsc_valid && dsc_ready) || (burst_valid && burst_ready);
  assign alloc_id = next_id;
  assign alloc_desc = dsc_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q    <= {MLD_DMA_RD_IDS{1'b1}};
      arvalid_q <= 1'b0;
      arid_q    <= {MLD_DMA_ID_W{1'b0}};
      araddr_q  <= {AW{1'b0}};
      arlen_q   <= {MLD_DMA_LEN_W{1'b0}};
    end else begin
      if (m_axi_arready) begin
        arvalid_q <= 1'b0;
      end

      if (alloc_valid) begin
        arvalid_q <= 1'b1;
        arid_q    <= next_id;
        araddr_q  <= dsc_valid ? dsc_addr : burst_maddr;
        arlen_q   <= dsc_valid ? 4'd3 : burst_len;
      end

      free_q <= (free_q & ~({{(MLD_DMA_RD_IDS - 1) {1'b0}}, alloc_valid} << next_id))
              | ({{(MLD_DMA_RD_IDS - 1) {1'b0}}, id_free_valid} << id_free_id);
    end
  end

  assign m_axi_arvalid = arvalid_q;
  assign m_axi_arid = arid_q;
  assign m_axi_araddr = araddr_q;
  assign m_axi_arlen = {4'd0, arlen_q};

  assign ar_state = {arvalid_q, arid_q, free_q};

endmodule
