// Formal environment of the store planner

bind mld_cmd_plan_store formal_reset u_formal_reset (
    .clk  (clk),
    .rst_n(rst_n)
);

bind mld_cmd_plan_store store_release_chk #(
    .XF_W(MLD_XF_W)
) u_release_chk (
    .clk(clk),
    .rst_n(rst_n),
    .go_tile(go_tile),
    .rg_tag(rg_tag),
    .it_sidx(it_sidx),
    .it_active(it_active),
    .en_ok(en_ok),
    .ld_valid(ld_valid),
    .ld_store(ld_xf[MLD_XF_DIR]),
    .rcv_rel_valid(rcv_rel_valid),
    .cmd_rel_ready(cmd_rel_ready),
    .rcv_rel_tag(rcv_rel_tag),
    .rcv_rel_index(rcv_rel_id[1:0]),
    .smask(rg_t_smask),
    .cmd_xf_valid(cmd_xf_valid),
    .dma_xf_ready(dma_xf_ready),
    .cmd_xf(cmd_xf),
    .entry_state({en_state[1][3], en_state[1][2], en_state[1][1], en_state[1][0],
                  en_state[0][3], en_state[0][2], en_state[0][1], en_state[0][0]}),
    .entry_pend({en_pend[1][3], en_pend[1][2], en_pend[1][1], en_pend[1][0],
                 en_pend[0][3], en_pend[0][2], en_pend[0][1], en_pend[0][0]})
);
