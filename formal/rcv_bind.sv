// Formal environment of the recovery unit

bind mld_rcv formal_reset u_formal_reset (
    .clk  (clk),
    .rst_n(rst_n)
);

bind mld_rcv rcv_release_chk #(
    .TC_W(MLD_TC_W)
) u_release_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rcv_iss_valid(rcv_iss_valid),
    .feed_iss_ready(feed_iss_ready),
    .rcv_iss_slot(rcv_iss_slot),
    .rcv_iss_tile(rcv_iss_tile),
    .rcv_iss_expw(sl_expw_q[rcv_iss_slot]),
    .chk_vrd_valid(chk_vrd_valid),
    .chk_vrd_slot(chk_vrd_slot),
    .chk_vrd_class(chk_vrd_class),
    .vpu_tend_valid(vpu_tend_valid),
    .vpu_tend_slot(vpu_tend_slot),
    .vpu_tend_lane_ok(vpu_tend_lane_ok),
    .vpu_tend_wcount(vpu_tend_wcount),
    .vpu_tend_wacc(vpu_tend_wacc),
    .vpu_tend_poison(vpu_tend_poison),
    .vpu_tend_dexc(vpu_tend_dexc),
    .saf_tcnt_valid(saf_tcnt_valid),
    .saf_tcnt_slot(saf_tcnt_slot),
    .rcv_rel_valid(rcv_rel_valid),
    .cmd_rel_ready(cmd_rel_ready),
    .rcv_rel_tag(rcv_rel_tag),
    .rcv_rel_id(rcv_rel_id),
    .rcv_rel_class(rcv_rel_class),
    .rel_slot(rel_slot_q),
    .rcv_fatal(rcv_fatal),
    .cmd_fmap_we(cmd_fmap_we),
    .engine_idle(free_vec == 4'hf && !iss_valid_q),
    .rcv_state(rcv_state),
    .slot_state(sl_state_q),
    .slot_tile(sl_tile_q),
    .slot_expw(sl_expw_q),
    .slot_class(sl_class_q),
    .slot_vrd(sl_vrd_q),
    .slot_tend(sl_tend_q),
    .slot_tend_ok(sl_tend_ok_q),
    .slot_tcnt(sl_tcnt_q),
    .slot_tcnt_ok(sl_tcnt_ok_q),
    .slot_window(sl_win_q)
);
