// Formal environment of the DMA store slot counts

bind mld_dma formal_reset u_formal_reset (
    .clk  (clk),
    .rst_n(rst_n)
);

bind mld_fifo fifo_ptr_chk #(
    .DEPTH(DEPTH)
) u_ptr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .wr_ptr(wr_ptr_q),
    .rd_ptr(rd_ptr_q),
    .count(count_q)
);

bind mld_dma dma_slots_chk u_slots_chk (
    .clk(clk),
    .rst_n(rst_n),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid(m_axi_awid),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_bid(m_axi_bid),
    .id_free(u_aw.free_q),
    .id_pending(u_b.pending_q),
    .id_status(u_b.status_q),
    .id_slot({u_b.slot_q[7], u_b.slot_q[6], u_b.slot_q[5], u_b.slot_q[4], u_b.slot_q[3], u_b.slot_q[2], u_b.slot_q[1], u_b.slot_q[0]}),
    .b_done(u_b.done_valid_q),
    .b_done_slot(u_b.done_slot_q),
    .slot_out({u_slots.st_out_q[3], u_slots.st_out_q[2], u_slots.st_out_q[1], u_slots.st_out_q[0]}),
    .slot_used(u_slots.st_used_q),
    .slot_issued(u_slots.st_issued_q),
    .gen_active(u_st_gen.active_q),
    .gen_finishing(u_st_gen.finishing_q),
    .gen_out_valid(u_st_gen.out_valid_q),
    .gen_slot(u_st_gen.slot_q),
    .gen_out_slot(u_st_gen.out_slot_q),
    .spm_read_take(dma_spm_req_valid && spm_dma_req_ready && !dma_spm_req_write),
    .spm_rsp_valid(spm_dma_rsp_valid),
    .cur_valid(u_stage.cur_valid_q),
    .cur_slot(u_stage.cur_rec_q[AW+MLD_DMA_LEN_W+:MLD_DMA_SLOT_W]),
    .pend_slot0(u_stage.u_pending.store_q[0][AW+MLD_DMA_LEN_W+:MLD_DMA_SLOT_W]),
    .pend_slot1(u_stage.u_pending.store_q[1][AW+MLD_DMA_LEN_W+:MLD_DMA_SLOT_W]),
    .pend_rd(u_stage.u_pending.rd_ptr_q),
    .pend_count(u_stage.u_pending.count_q),
    .staged_slot0(u_stage.u_staged.store_q[0][AW+MLD_DMA_LEN_W+:MLD_DMA_SLOT_W]),
    .staged_slot1(u_stage.u_staged.store_q[1][AW+MLD_DMA_LEN_W+:MLD_DMA_SLOT_W]),
    .staged_rd(u_stage.u_staged.rd_ptr_q),
    .staged_count(u_stage.u_staged.count_q),
    .tag_last({u_stage.u_tags.store_q[7][16], u_stage.u_tags.store_q[6][16], u_stage.u_tags.store_q[5][16], u_stage.u_tags.store_q[4][16], u_stage.u_tags.store_q[3][16], u_stage.u_tags.store_q[2][16], u_stage.u_tags.store_q[1][16], u_stage.u_tags.store_q[0][16]}),
    .tag_rd(u_stage.u_tags.rd_ptr_q),
    .tag_count(u_stage.u_tags.count_q)
);
