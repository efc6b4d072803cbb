// Formal environment of the DMA store side

bind mld_dma formal_reset u_formal_reset (
    .clk  (clk),
    .rst_n(rst_n)
);

bind mld_dma dma_release_chk u_release_chk (
    .clk(clk),
    .rst_n(rst_n),
    .xf_take(xf_valid && dma_xf_ready),
    .xf_store(cmd_xf[MLD_XF_DIR]),
    .dma_xf_done_valid(dma_xf_done_valid),
    .dma_xf_done_dir(dma_xf_done_dir),
    .sts_take(sts_valid && dma_sts_req_ready),
    .sts_refuse(sts_refuse),
    .dma_sts_done_valid(dma_sts_done_valid),
    .beat_send(u_w.send),
    .beat_status(u_w.job_status),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid(m_axi_awid),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_bid(m_axi_bid),
    .spm_read_take(dma_spm_req_valid && spm_dma_req_ready && !dma_spm_req_write),
    .spm_dma_rsp_valid(spm_dma_rsp_valid)
);
