// Malindang-NPU synthesizable sources
rtl/common/mld_fifo.v
rtl/common/mld_ram_sp.v
rtl/common/mld_ram_dp.v
rtl/common/mld_fifo_ram.v
rtl/common/mld_rst_sync.v
rtl/common/mld_secded_dec.v
rtl/common/mld_secded_enc.v
rtl/cmd/mld_cmd.v
rtl/cmd/mld_cmd_div.v
rtl/cmd/mld_cmd_fetch.v
rtl/cmd/mld_cmd_job.v
rtl/cmd/mld_cmd_plan.v
rtl/cmd/mld_cmd_plan_issue.v
rtl/cmd/mld_cmd_plan_load.v
rtl/cmd/mld_cmd_plan_region.v
rtl/cmd/mld_cmd_plan_store.v
rtl/cmd/mld_cmd_regs.v
rtl/cmd/mld_cmd_val.v
rtl/cmd/mld_cmd_val_dec.v
rtl/dma/mld_dma.v
rtl/dma/mld_dma_agen.v
rtl/dma/mld_dma_ar.v
rtl/dma/mld_dma_aw.v
rtl/dma/mld_dma_b.v
rtl/dma/mld_dma_r.v
rtl/dma/mld_dma_stage.v
rtl/dma/mld_dma_w.v
rtl/dma/mld_dma_slots.v
rtl/dma/mld_dma_xchk.v
rtl/spm/mld_spm.v
rtl/spm/mld_spm_bank.v
rtl/spm/mld_spm_scrub.v
rtl/feed/mld_feed.v
rtl/feed/mld_feed_agen.v
rtl/feed/mld_feed_row.v
rtl/feed/mld_feed_seq.v
rtl/feed/mld_feed_skew.v
rtl/feed/mld_feed_unpack.v
rtl/feed/mld_feed_wld.v
rtl/feed/mld_feed_win.v
rtl/feed/mld_feed_win_gen.v
rtl/cse/mld_cse.v
rtl/cse/mld_cse_acc4.v
rtl/cse/mld_cse_alane.v
rtl/cse/mld_cse_cstage.v
rtl/cse/mld_cse_fadd.v
rtl/cse/mld_cse_n2f.v
rtl/cse/mld_cse_split.v
rtl/cse/mld_cse_wcol.v
rtl/cse/mld_cse_win.v
rtl/cse/mld_cse_win_lane.v
rtl/pea/mld_pe_narrow.v
rtl/pea/mld_pe_wide.v
rtl/pea/mld_pea.v
rtl/pea/mld_pea_bcast.v
rtl/pea/mld_pea_col.v
rtl/pea/mld_pea_fma.v
rtl/pea/mld_pea_pe.v
rtl/acc/mld_acc.v
rtl/acc/mld_acc_fadd.v
rtl/acc/mld_acc_wq.v
rtl/chk/mld_chk.v
rtl/chk/mld_chk_add.v
rtl/chk/mld_chk_cmp.v
rtl/chk/mld_chk_dump.v
rtl/chk/mld_chk_lane.v
rtl/chk/mld_chk_row.v
rtl/chk/mld_chk_tend.v
rtl/chk/mld_chk_walk.v
rtl/rcv/mld_rcv.v
rtl/rcv/mld_rcv_fsm.v
rtl/rcv/mld_rcv_map.v
rtl/rcv/mld_rcv_dec.v
rtl/rcv/mld_rcv_colrun.v
rtl/rcv/mld_rcv_cnt.v
rtl/rcv/mld_rcv_err.v
rtl/vpu/mld_vpu.v
rtl/vpu/mld_vpu_dump.v
rtl/vpu/mld_vpu_fadd.v
rtl/vpu/mld_vpu_ibuf.v
rtl/vpu/mld_vpu_issue.v
rtl/vpu/mld_vpu_lane.v
rtl/vpu/mld_vpu_lane_fp.v
rtl/vpu/mld_vpu_lanes.v
rtl/vpu/mld_vpu_param.v
rtl/vpu/mld_vpu_rchk.v
rtl/vpu/mld_vpu_rd.v
rtl/vpu/mld_vpu_res.v
rtl/vpu/mld_vpu_result.v
rtl/vpu/mld_vpu_start.v
rtl/vpu/mld_vpu_tab.v
rtl/vpu/mld_vpu_wchk.v
rtl/vpu/mld_vpu_wgt.v
rtl/vpu/mld_vpu_win.v
rtl/vpu/mld_vpu_wmac.v
rtl/vpu/mld_vpu_wpar.v
rtl/vpu/mld_vpu_wr.v
rtl/vpu/mld_vpu_wwalk.v
rtl/saf/mld_saf.v
rtl/saf/mld_saf_alarm.v
rtl/saf/mld_saf_drain.v
rtl/saf/mld_saf_shadow.v
rtl/saf/mld_saf_sh_issue.v
rtl/saf/mld_saf_sh_slot.v
rtl/saf/mld_saf_sh_tend.v
rtl/saf/mld_saf_stq.v
rtl/saf/mld_saf_tcnt.v
rtl/top/mld_top.v
