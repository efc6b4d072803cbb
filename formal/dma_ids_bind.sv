// Formal environment of the DMA write IDs

bind mld_dma formal_reset u_formal_reset (
    .clk  (clk),
    .rst_n(rst_n)
);

bind mld_dma dma_ids_chk u_ids_chk (
    .clk(clk),
    .rst_n(rst_n),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid(m_axi_awid),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_bid(m_axi_bid),
    .id_free(u_aw.free_q),
    .id_pending(u_b.pending_q)
);
