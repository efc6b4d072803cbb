// Formal environment of the scratchpad

bind mld_spm formal_reset u_formal_reset (
    .clk  (clk),
    .rst_n(rst_n)
);

`ifndef SPM_CHECK_CLIENTS
`define SPM_CHECK_CLIENTS 5'b11111
`endif
`ifndef SPM_CHECK_SCRUB
`define SPM_CHECK_SCRUB 1
`endif
`ifndef SPM_BOUNDS
`define SPM_BOUNDS {4'd7, 4'd6, 4'd5, 4'd9, 4'd8}
`endif

bind mld_spm spm_arb_chk #(
    .CHECK_CLIENTS(`SPM_CHECK_CLIENTS),
    .CHECK_SCRUB(`SPM_CHECK_SCRUB),
    .BOUNDS(`SPM_BOUNDS)
) u_arb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(req_valid),
    .grant(grant),
    .init_active(init_active_q),
    .scrub_grant(scrub_grant),
    .scrub_banks(scrub_banks),
    .client_banks(taken),
    .req_addr({
      vpu_rd_req_addr, vpu_wr_req_addr, dma_spm_req_addr, feed_wgt_req_addr, feed_act_req_addr
    }),
    .dma_write(dma_spm_req_write)
);
