// Safety monitor

module mld_saf (
    clk,
    rst_n,
    rcv_iss_valid,
    feed_iss_ready,
    rcv_iss_slot,
    rcv_iss_tile,
    cmd_vcfg,
    feed_row_valid,
    feed_row_tag,
    pea_res_valid,
    pea_res_valid_dup,
    pea_res_tag,
    acc_fin_valid,
    acc_fin_tag,
    vpu_row_valid,
    vpu_row_slot,
    vpu_wr_req_valid,
    spm_vwr_req_ready,
    vpu_wr_slot,
    chk_vrd_valid,
    chk_vrd_slot,
    vpu_tend_valid,
    vpu_tend_slot,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wlast,
    dma_st_beats_valid,
    dma_st_beats,
    dma_st_id,
    dma_st_tag,
    dma_st_err,
    cmd_st_exp_valid,
    cmd_st_exp_beats,
    cmd_st_exp_id,
    cmd_st_exp_tag,
    rcv_fatal,
    saf_tcnt_valid,
    saf_tcnt_slot,
    saf_tcnt_ok,
    saf_st_mismatch_valid,
    saf_st_mismatch_tag,
    saf_fatal,
    saf_nonfatal,
    saf_cause,
    alarm_fatal,
    alarm_fatal_n,
    alarm_nonfatal,
    alarm_nonfatal_n,
    alarm_cause,
    feed_row_valid_dup,
    rcv_iss_valid_dup,
    rcv_rel_valid,
    rcv_rel_valid_dup,
    acc_fin_valid_dup,
    acc_out_valid,
    acc_out_valid_dup,
    chk_vrd_valid_dup,
    vpu_tend_valid_dup,
    dma_xf_done_valid,
    dma_xf_done_valid_dup,
    dma_st_beats_valid_dup,
    cmd_abort_valid,
    cmd_abort_valid_dup,
    dma_abort_done,
    dma_abort_done_dup,
    cmd_job_tap,
    cmd_job_state,
    feed_seq_tap,
    feed_seq_state,
    rcv_fsm_tap,
    rcv_state,
    dma_ar_tap,
    dma_r_tap,
    dma_rd_state,
    dma_aw_tap,
    dma_w_tap,
    dma_b_tap,
    dma_wr_state,
    saf_cause_hi,
    cmd_tile_valid,
    cmd_tile_valid_dup,
    feed_win_valid,
    feed_win_valid_dup,
    feed_wld_valid,
    feed_wld_valid_dup,
    cse_wsum_valid,
    cse_wsum_valid_dup,
    feed_poison_valid,
    feed_poison_valid_dup,
    cmd_sts_req_valid,
    cmd_sts_req_valid_dup,
    cmd_dsc_req_valid,
    cmd_dsc_req_valid_dup,
    vpu_wr_req_valid_dup,
    cmd_issue_tap,
    cmd_issue_state,
    chk_slot_tap,
    chk_slot_state,
    vpu_tend_tap,
    vpu_tend_state,
    dma_sts_done_valid,
    dma_sts_done_valid_dup,
    dma_dsc_rsp_valid,
    dma_dsc_rsp_valid_dup,
    dma_spm_req_valid,
    dma_spm_req_valid_dup,
    feed_act_req_valid,
    feed_act_req_valid_dup,
    feed_wgt_req_valid,
    feed_wgt_req_valid_dup,
    vpu_rd_req_valid,
    vpu_rd_req_valid_dup,
    feed_cse_win_valid,
    feed_cse_win_valid_dup,
    cmd_xf_valid,
    cmd_xf_valid_dup,
    cmd_st_exp_valid_dup,
    dma_err_valid,
    dma_err_valid_dup,
    spm_job_err_valid,
    spm_job_err_valid_dup,
    rcv_job_err_valid,
    rcv_job_err_valid_dup,
    spm_scrub_alarm,
    cmd_abort_tag,
    rcv_slot_busy,
    rcv_slot_tag
);
  parameter ROWS = 32;
  parameter DCOLS = 32;
  parameter SPM_KIB = 512;
  parameter AW = 40;
  parameter L = 3;

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_cmd_defs.vh"
  `include "mld_dma_defs.vh"
  `include "mld_feed_defs.vh"
  `include "mld_rcv_defs.vh"
  `include "mld_saf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SPM_AW = $clog2(SPM_KIB * 1024);
  localparam REC_W = SPM_AW + 1 + 1 + 8 + 1 + MLD_DMA_RUN_BEAT_W + MLD_DMA_SLOT_W + MLD_DMA_LEN_W + AW;
  localparam WJOB_W = 1 + 1 + 1 + 8 + 1 + MLD_DMA_RUN_BEAT_W + MLD_DMA_SLOT_W + MLD_DMA_LEN_W;
  localparam JOB_TAP_W = 3 * AW + MLD_JR_W + MLD_VC_W + 131;
  localparam SEQ_TAP_W = MLD_TC_W + MLD_SLOT_W + 2 * MLD_CCFG_W + 99;
  localparam RCV_TAP_W = 6;
  localparam AR_TAP_W = 2 * AW + MLD_DMA_LEN_W + MLD_DMA_ID_W + 4;
  localparam R_TAP_W = AW + SPM_AW + 2 * MLD_DMA_ID_W + MLD_DMA_SLOT_W + 275;
  localparam AWC_TAP_W = REC_W + MLD_DMA_SLOTS + AW + MLD_DMA_ID_W + 6;
  localparam W_TAP_W = WJOB_W + MLD_DMA_SLOTS * MLD_XF_STRB_W + 548;
  localparam B_TAP_W = AW + 2 * MLD_DMA_ID_W + MLD_DMA_SLOT_W + 5;
  localparam ISSUE_TAP_W = MLD_ISSUE_TAP_W;
  localparam ISSUE_STATE_W = MLD_ISSUE_STATE_W;
  localparam SLOT_TAP_W = MLD_SLOT_TAP_W;
  localparam SLOT_STATE_W = MLD_SLOT_STATE_W;
  localparam TEND_TAP_W = MLD_TEND_TAP_W;
  localparam TEND_STATE_W = MLD_TEND_STATE_W;
  localparam AW_TAP_REC_LSB = AW + MLD_DMA_SLOTS + MLD_DMA_ID_W + 5;
  localparam R_TAP_STOP_LSB = MLD_DMA_ID_W + 261;

  input clk;
  input rst_n;
  input rcv_iss_valid;
  input feed_iss_ready;
  input [MLD_SLOT_W-1:0] rcv_iss_slot;
  input [MLD_TC_W-1:0] rcv_iss_tile;
  input [2*MLD_VCFG_W-1:0] cmd_vcfg;
  input feed_row_valid;
  input [MLD_RT_W-1:0] feed_row_tag;
  input pea_res_valid;
  input pea_res_valid_dup;
  input [MLD_RT_W-1:0] pea_res_tag;
  input acc_fin_valid;
  input [MLD_RT_W-1:0] acc_fin_tag;
  input vpu_row_valid;
  input [MLD_SLOT_W-1:0] vpu_row_slot;
  input vpu_wr_req_valid;
  input spm_vwr_req_ready;
  input [MLD_SLOT_W-1:0] vpu_wr_slot;
  input chk_vrd_valid;
  input [MLD_SLOT_W-1:0] chk_vrd_slot;
  input vpu_tend_valid;
  input [MLD_SLOT_W-1:0] vpu_tend_slot;
  input m_axi_wvalid;
  input m_axi_wready;
  input m_axi_wlast;
  input dma_st_beats_valid;
  input [15:0] dma_st_beats;
  input [5:0] dma_st_id;
  input dma_st_tag;
  input dma_st_err;
  input cmd_st_exp_valid;
  input [15:0] cmd_st_exp_beats;
  input [5:0] cmd_st_exp_id;
  input cmd_st_exp_tag;
  input rcv_fatal;
  output saf_tcnt_valid;
  output [MLD_SLOT_W-1:0] saf_tcnt_slot;
  output saf_tcnt_ok;
  output saf_st_mismatch_valid;
  output saf_st_mismatch_tag;
  output saf_fatal;
  output saf_nonfatal;
  output [MLD_SAF_REG_W-1:0] saf_cause;
  output alarm_fatal;
  output alarm_fatal_n;
  output alarm_nonfatal;
  output alarm_nonfatal_n;
  output [MLD_SAF_CAUSE_W-1:0] alarm_cause;
  input feed_row_valid_dup;
  input rcv_iss_valid_dup;
  input rcv_rel_valid;
  input rcv_rel_valid_dup;
  input acc_fin_valid_dup;
  input acc_out_valid;
  input acc_out_valid_dup;
  input chk_vrd_valid_dup;
  input vpu_tend_valid_dup;
  input dma_xf_done_valid;
  input dma_xf_done_valid_dup;
  input dma_st_beats_valid_dup;
  input cmd_abort_valid;
  input cmd_abort_valid_dup;
  input dma_abort_done;
  input dma_abort_done_dup;
  input [JOB_TAP_W-1:0] cmd_job_tap;
  input [7:0] cmd_job_state;
  input [SEQ_TAP_W-1:0] feed_seq_tap;
  input [MLD_FEED_ST_W-1:0] feed_seq_state;
  input [RCV_TAP_W-1:0] rcv_fsm_tap;
  input [MLD_RCV_ST_W-1:0] rcv_state;
  input [AR_TAP_W-1:0] dma_ar_tap;
  input [R_TAP_W-1:0] dma_r_tap;
  input [MLD_DMA_RD_STATE_W-1:0] dma_rd_state;
  input [AWC_TAP_W-1:0] dma_aw_tap;
  input [W_TAP_W-1:0] dma_w_tap;
  input [B_TAP_W-1:0] dma_b_tap;
  input [MLD_DMA_WR_STATE_W-1:0] dma_wr_state;
  output [MLD_SAF_REG_W-1:0] saf_cause_hi;
  input cmd_tile_valid;
  input cmd_tile_valid_dup;
  input feed_win_valid;
  input feed_win_valid_dup;
  input feed_wld_valid;
  input feed_wld_valid_dup;
  input cse_wsum_valid;
  input cse_wsum_valid_dup;
  input feed_poison_valid;
  input feed_poison_valid_dup;
  input cmd_sts_req_valid;
  input cmd_sts_req_valid_dup;
  input cmd_dsc_req_valid;
  input cmd_dsc_req_valid_dup;
  input vpu_wr_req_valid_dup;
  input [ISSUE_TAP_W-1:0] cmd_issue_tap;
  input [ISSUE_STATE_W-1:0] cmd_issue_state;
  input [SLOT_TAP_W-1:0] chk_slot_tap;
  input [SLOT_STATE_W-1:0] chk_slot_state;
  input [TEND_TAP_W-1:0] vpu_tend_tap;
  input [TEND_STATE_W-1:0] vpu_tend_state;
  input dma_sts_done_valid;
  input dma_sts_done_valid_dup;
  input dma_dsc_rsp_valid;
  input dma_dsc_rsp_valid_dup;
  input dma_spm_req_valid;
  input dma_spm_req_valid_dup;
  input feed_act_req_valid;
  input feed_act_req_valid_dup;
  input feed_wgt_req_valid;
  input feed_wgt_req_valid_dup;
  input vpu_rd_req_valid;
  input vpu_rd_req_valid_dup;
  input feed_cse_win_valid;
  input feed_cse_win_valid_dup;
  input cmd_xf_valid;
  input cmd_xf_valid_dup;
  input cmd_st_exp_valid_dup;
  input dma_err_valid;
  input dma_err_valid_dup;
  input spm_job_err_valid;
  input spm_job_err_valid_dup;
  input rcv_job_err_valid;
  input rcv_job_err_valid_dup;
  input spm_scrub_alarm;
  input cmd_abort_tag;
  input [MLD_SLOTS-1:0] rcv_slot_busy;
  input [MLD_SLOTS-1:0] rcv_slot_tag;

  // Tile element counts
  wire [MLD_SLOTS-1:0] feed_done;

  mld_saf_tcnt #(
      .ROWS (ROWS),
      .DCOLS(DCOLS)
  ) u_tcnt (
      .clk(clk),
      .rst_n(rst_n),
      .rcv_iss_valid(rcv_iss_valid),
      .feed_iss_ready(feed_iss_ready),
      .rcv_iss_slot(rcv_iss_slot),
      .rcv_iss_tile(rcv_iss_tile),
      .cmd_vcfg(cmd_vcfg),
      .feed_row_valid(feed_row_valid),
      .feed_row_tag(feed_row_tag),
      .pea_res_valid(pea_res_valid),
      .pea_res_tag(pea_res_tag),
      .acc_fin_valid(acc_fin_valid),
      .acc_fin_tag(acc_fin_tag),
      .vpu_row_valid(vpu_row_valid),
      .vpu_row_slot(vpu_row_slot),
      .vpu_wr_req_valid(vpu_wr_req_valid),
      .spm_vwr_req_ready(spm_vwr_req_ready),
      .vpu_wr_slot(vpu_wr_slot),
      .chk_vrd_valid(chk_vrd_valid),
      .chk_vrd_slot(chk_vrd_slot),
      .vpu_tend_valid(vpu_tend_valid),
      .vpu_tend_slot(vpu_tend_slot),
      .saf_tcnt_valid(saf_tcnt_valid),
      .saf_tcnt_slot(saf_tcnt_slot),
      .saf_tcnt_ok(saf_tcnt_ok),
      .feed_done(feed_done)
  );

  // Take the write burst issue and the tag stops of mld_dma from its taps
  wire wr_alloc_valid = dma_b_tap[B_TAP_W-1];
  wire wr_alloc_status = dma_b_tap[B_TAP_W-2-MLD_DMA_ID_W];
  wire [MLD_DMA_SLOT_W-1:0] wr_alloc_slot = dma_b_tap[B_TAP_W-3-MLD_DMA_ID_W-:MLD_DMA_SLOT_W];
  wire [MLD_DMA_LEN_W-1:0] wr_alloc_len = dma_aw_tap[AW_TAP_REC_LSB+AW+:MLD_DMA_LEN_W];
  wire [1:0] dma_tag_stop = dma_r_tap[R_TAP_STOP_LSB+:2];

  // Store beat counts
  wire st_orphan;
  wire st_overflow;

  mld_saf_stq u_stq (
      .clk(clk),
      .rst_n(rst_n),
      .wr_alloc_valid(wr_alloc_valid),
      .wr_alloc_status(wr_alloc_status),
      .wr_alloc_slot(wr_alloc_slot),
      .wr_alloc_len(wr_alloc_len),
      .tag_stop(dma_tag_stop),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wlast(m_axi_wlast),
      .dma_st_beats_valid(dma_st_beats_valid),
      .dma_st_beats(dma_st_beats),
      .dma_st_id(dma_st_id),
      .dma_st_tag(dma_st_tag),
      .dma_st_err(dma_st_err),
      .cmd_abort_valid(cmd_abort_valid),
      .cmd_abort_tag(cmd_abort_tag),
      .dma_abort_done(dma_abort_done),
      .cmd_st_exp_valid(cmd_st_exp_valid),
      .cmd_st_exp_beats(cmd_st_exp_beats),
      .cmd_st_exp_id(cmd_st_exp_id),
      .cmd_st_exp_tag(cmd_st_exp_tag),
      .saf_st_mismatch_valid(saf_st_mismatch_valid),
      .saf_st_mismatch_tag(saf_st_mismatch_tag),
      .st_orphan(st_orphan),
      .st_overflow(st_overflow)
  );

  // Lockstep shadows
  wire [MLD_SAF_SHADOWS-1:0] shadow_mismatch;
  wire [MLD_SAF_SH_COPIES-1:0] copy_mismatch;

  (* keep_hierarchy *)
  mld_saf_shadow #(
      .ROWS   (ROWS),
      .DCOLS  (DCOLS),
      .SPM_KIB(SPM_KIB),
      .AW     (AW),
      .L      (L)
  ) u_shadow (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_job_tap(cmd_job_tap),
      .cmd_job_state(cmd_job_state),
      .feed_seq_tap(feed_seq_tap),
      .feed_seq_state(feed_seq_state),
      .rcv_fsm_tap(rcv_fsm_tap),
      .rcv_state(rcv_state),
      .dma_ar_tap(dma_ar_tap),
      .dma_r_tap(dma_r_tap),
      .dma_rd_state(dma_rd_state),
      .dma_aw_tap(dma_aw_tap),
      .dma_w_tap(dma_w_tap),
      .dma_b_tap(dma_b_tap),
      .dma_wr_state(dma_wr_state),
      .shadow_mismatch(copy_mismatch)
  );

  // Shadows that re-compute the next state from the unit taps
  (* keep_hierarchy *)
  mld_saf_sh_issue u_sh_issue (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_issue_tap(cmd_issue_tap),
      .cmd_issue_state(cmd_issue_state),
      .mismatch(shadow_mismatch[MLD_SAF_SH_PLAN_ISSUE])
  );

  (* keep_hierarchy *)
  mld_saf_sh_slot u_sh_slot (
      .clk(clk),
      .rst_n(rst_n),
      .chk_slot_tap(chk_slot_tap),
      .chk_slot_state(chk_slot_state),
      .mismatch(shadow_mismatch[MLD_SAF_SH_CHK_SLOT])
  );

  (* keep_hierarchy *)
  mld_saf_sh_tend u_sh_tend (
      .clk(clk),
      .rst_n(rst_n),
      .vpu_tend_tap(vpu_tend_tap),
      .vpu_tend_state(vpu_tend_state),
      .mismatch(shadow_mismatch[MLD_SAF_SH_VPU_TEND])
  );

  assign shadow_mismatch[MLD_SAF_SH_COPIES-1:0] = copy_mismatch;

  // Compare the duplicated valids
  wire [MLD_SAF_DUPS-1:0] dup_primary;
  wire [MLD_SAF_DUPS-1:0] dup_copy;

  assign dup_primary[MLD_SAF_DV_FEED_ROW] = feed_row_valid;
  assign dup_primary[MLD_SAF_DV_RCV_ISS] = rcv_iss_valid;
  assign dup_primary[MLD_SAF_DV_RCV_REL] = rcv_rel_valid;
  assign dup_primary[MLD_SAF_DV_ACC_FIN] = acc_fin_valid;
  assign dup_primary[MLD_SAF_DV_ACC_OUT] = acc_out_valid;
  assign dup_primary[MLD_SAF_DV_CHK_VRD] = chk_vrd_valid;
  assign dup_primary[MLD_SAF_DV_VPU_TEND] = vpu_tend_valid;
  assign dup_primary[MLD_SAF_DV_DMA_DONE] = dma_xf_done_valid;
  assign dup_primary[MLD_SAF_DV_DMA_BEATS] = dma_st_beats_valid;
  assign dup_primary[MLD_SAF_DV_CMD_ABORT] = cmd_abort_valid;
  assign dup_primary[MLD_SAF_DV_DMA_ABORT] = dma_abort_done;
  assign dup_primary[MLD_SAF_DV_CMD_TILE] = cmd_tile_valid;
  assign dup_primary[MLD_SAF_DV_FEED_WIN] = feed_win_valid;
  assign dup_primary[MLD_SAF_DV_FEED_WLD] = feed_wld_valid;
  assign dup_primary[MLD_SAF_DV_CSE_WSUM] = cse_wsum_valid;
  assign dup_primary[MLD_SAF_DV_FEED_POISON] = feed_poison_valid;
  assign dup_primary[MLD_SAF_DV_CMD_STS] = cmd_sts_req_valid;
  assign dup_primary[MLD_SAF_DV_CMD_DSC] = cmd_dsc_req_valid;
  assign dup_primary[MLD_SAF_DV_VPU_WR] = vpu_wr_req_valid;
  assign dup_primary[MLD_SAF_DV_DMA_STS] = dma_sts_done_valid;
  assign dup_primary[MLD_SAF_DV_DMA_DSC] = dma_dsc_rsp_valid;
  assign dup_primary[MLD_SAF_DV_DMA_SPM] = dma_spm_req_valid;
  assign dup_primary[MLD_SAF_DV_FEED_ACT] = feed_act_req_valid;
  assign dup_primary[MLD_SAF_DV_FEED_WGT] = feed_wgt_req_valid;
  assign dup_primary[MLD_SAF_DV_VPU_RD] = vpu_rd_req_valid;
  assign dup_primary[MLD_SAF_DV_CSE_WIN] = feed_cse_win_valid;
  assign dup_primary[MLD_SAF_DV_CMD_XF] = cmd_xf_valid;
  assign dup_primary[MLD_SAF_DV_CMD_STEXP] = cmd_st_exp_valid;
  assign dup_primary[MLD_SAF_DV_DMA_ERR] = dma_err_valid;
  assign dup_primary[MLD_SAF_DV_SPM_ERR] = spm_job_err_valid;
  assign dup_primary[MLD_SAF_DV_RCV_ERR] = rcv_job_err_valid;
  assign dup_copy[MLD_SAF_DV_FEED_ROW] = feed_row_valid_dup;
  assign dup_copy[MLD_SAF_DV_RCV_ISS] = rcv_iss_valid_dup;
  assign dup_copy[MLD_SAF_DV_RCV_REL] = rcv_rel_valid_dup;
  assign dup_copy[MLD_SAF_DV_ACC_FIN] = acc_fin_valid_dup;
  assign dup_copy[MLD_SAF_DV_ACC_OUT] = acc_out_valid_dup;
  assign dup_copy[MLD_SAF_DV_CHK_VRD] = chk_vrd_valid_dup;
  assign dup_copy[MLD_SAF_DV_VPU_TEND] = vpu_tend_valid_dup;
  assign dup_copy[MLD_SAF_DV_DMA_DONE] = dma_xf_done_valid_dup;
  assign dup_copy[MLD_SAF_DV_DMA_BEATS] = dma_st_beats_valid_dup;
  assign dup_copy[MLD_SAF_DV_CMD_ABORT] = cmd_abort_valid_dup;
  assign dup_copy[MLD_SAF_DV_DMA_ABORT] = dma_abort_done_dup;
  assign dup_copy[MLD_SAF_DV_CMD_TILE] = cmd_tile_valid_dup;
  assign dup_copy[MLD_SAF_DV_FEED_WIN] = feed_win_valid_dup;
  assign dup_copy[MLD_SAF_DV_FEED_WLD] = feed_wld_valid_dup;
  assign dup_copy[MLD_SAF_DV_CSE_WSUM] = cse_wsum_valid_dup;
  assign dup_copy[MLD_SAF_DV_FEED_POISON] = feed_poison_valid_dup;
  assign dup_copy[MLD_SAF_DV_CMD_STS] = cmd_sts_req_valid_dup;
  assign dup_copy[MLD_SAF_DV_CMD_DSC] = cmd_dsc_req_valid_dup;
  assign dup_copy[MLD_SAF_DV_VPU_WR] = vpu_wr_req_valid_dup;
  assign dup_copy[MLD_SAF_DV_DMA_STS] = dma_sts_done_valid_dup;
  assign dup_copy[MLD_SAF_DV_DMA_DSC] = dma_dsc_rsp_valid_dup;
  assign dup_copy[MLD_SAF_DV_DMA_SPM] = dma_spm_req_valid_dup;
  assign dup_copy[MLD_SAF_DV_FEED_ACT] = feed_act_req_valid_dup;
  assign dup_copy[MLD_SAF_DV_FEED_WGT] = feed_wgt_req_valid_dup;
  assign dup_copy[MLD_SAF_DV_VPU_RD] = vpu_rd_req_valid_dup;
  assign dup_copy[MLD_SAF_DV_CSE_WIN] = feed_cse_win_valid_dup;
  assign dup_copy[MLD_SAF_DV_CMD_XF] = cmd_xf_valid_dup;
  assign dup_copy[MLD_SAF_DV_CMD_STEXP] = cmd_st_exp_valid_dup;
  assign dup_copy[MLD_SAF_DV_DMA_ERR] = dma_err_valid_dup;
  assign dup_copy[MLD_SAF_DV_SPM_ERR] = spm_job_err_valid_dup;
  assign dup_copy[MLD_SAF_DV_RCV_ERR] = rcv_job_err_valid_dup;

  (* keep *)
  reg rowdup_q;
  (* keep *)
  reg [MLD_SAF_DUPS-1:0] dup_mismatch_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rowdup_q       <= 1'b0;
      dup_mismatch_q <= {MLD_SAF_DUPS{1'b0}};
    end else begin
      rowdup_q       <= (pea_res_valid != pea_res_valid_dup);
      dup_mismatch_q <= dup_primary ^ dup_copy;
    end
  end

  // Bound the abort drain
  // Only one abort is outstanding at a time, so one counter serves both tags.
  reg drain_busy_q;
  reg [MLD_SAF_DRAIN_W-1:0] drain_count_q;
  reg drain_late_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_busy_q  <= 1'b0;
      drain_count_q <= {MLD_SAF_DRAIN_W{1'b0}};
      drain_late_q  <= 1'b0;
    end else begin
      drain_late_q <= 1'b0;
      if (cmd_abort_valid) begin
        drain_busy_q  <= 1'b1;
        drain_count_q <= {MLD_SAF_DRAIN_W{1'b0}};
      end else if (dma_abort_done) begin
        drain_busy_q <= 1'b0;
      end else if (drain_busy_q) begin
        drain_count_q <= drain_count_q + 1'b1;
        if (drain_count_q == MLD_SAF_DRAIN_MAX) begin
          drain_busy_q <= 1'b0;
          drain_late_q <= 1'b1;
        end
      end
    end
  end

  // Bound the drain of the datapath and the planner
  wire [MLD_SAF_DRAINS-1:0] drain_unit_late;

  mld_saf_drain #(
      .ROWS(ROWS),
      .SPM_KIB(SPM_KIB)
  ) u_drain (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_job_state(cmd_job_state),
      .cmd_abort_tag(cmd_abort_tag),
      .feed_done(feed_done),
      .vpu_active(vpu_tend_state[TEND_STATE_W-1-:MLD_SLOTS] &
                  ~vpu_tend_state[TEND_STATE_W-1-MLD_SLOTS-:MLD_SLOTS]),
      .rcv_slot_busy(rcv_slot_busy),
      .rcv_slot_tag(rcv_slot_tag),
      .drain_late(drain_unit_late)
  );

  // Gather the events
  wire [MLD_SAF_EV_W-1:0] saf_events;

  assign saf_events[MLD_SAF_EV_RCV] = rcv_fatal;
  assign saf_events[MLD_SAF_EV_ROWDUP] = rowdup_q;
  assign saf_events[MLD_SAF_EV_DRAIN] = drain_late_q;
  assign saf_events[MLD_SAF_EV_SH_LSB+:MLD_SAF_SHADOWS] = shadow_mismatch;
  assign saf_events[MLD_SAF_EV_DV_LSB+:MLD_SAF_DUPS] = dup_mismatch_q;
  assign saf_events[MLD_SAF_EV_DV_LSB+MLD_SAF_DUPS+:MLD_SAF_DV_SLOTS-MLD_SAF_DUPS] =
      {(MLD_SAF_DV_SLOTS - MLD_SAF_DUPS) {1'b0}};
  assign saf_events[MLD_SAF_EV_DRAIN_LSB+:MLD_SAF_DRAINS] = drain_unit_late;
  assign saf_events[MLD_SAF_EV_STCOUNT] = saf_st_mismatch_valid;
  assign saf_events[MLD_SAF_EV_STORPHAN] = st_orphan || st_overflow;
  assign saf_events[MLD_SAF_EV_SCRUB] = spm_scrub_alarm;

  // Alarms and cause register
  mld_saf_alarm u_alarm (
      .clk(clk),
      .rst_n(rst_n),
      .saf_events(saf_events),
      .saf_fatal(saf_fatal),
      .saf_nonfatal(saf_nonfatal),
      .saf_cause(saf_cause),
      .saf_cause_hi(saf_cause_hi),
      .alarm_fatal(alarm_fatal),
      .alarm_fatal_n(alarm_fatal_n),
      .alarm_nonfatal(alarm_nonfatal),
      .alarm_nonfatal_n(alarm_nonfatal_n),
      .alarm_cause(alarm_cause)
  );

endmodule
