// Lockstep shadows

module mld_saf_shadow (
    clk,
    rst_n,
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
    shadow_mismatch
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

  // Tap widths
  localparam JOB_TAP_W = 3 * AW + MLD_JR_W + MLD_VC_W + 131;
  localparam SEQ_TAP_W = MLD_TC_W + MLD_SLOT_W + 2 * MLD_CCFG_W + 99;
  localparam RCV_TAP_W = 6;
  localparam AR_TAP_W = 2 * AW + MLD_DMA_LEN_W + MLD_DMA_ID_W + 4;
  localparam R_TAP_W = AW + SPM_AW + 2 * MLD_DMA_ID_W + MLD_DMA_SLOT_W + 275;
  localparam AWC_TAP_W = REC_W + MLD_DMA_SLOTS + AW + MLD_DMA_ID_W + 6;
  localparam W_TAP_W = WJOB_W + MLD_DMA_SLOTS * MLD_XF_STRB_W + 548;
  localparam B_TAP_W = AW + 2 * MLD_DMA_ID_W + MLD_DMA_SLOT_W + 5;

  input clk;
  input rst_n;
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
  output [MLD_SAF_SH_COPIES-1:0] shadow_mismatch;

  // Shadow outputs other than the state are left open
  /* verilator lint_off UNUSEDSIGNAL */

  // Job sequencer inputs
  wire job_reg_enable;
  wire [AW-1:0] job_reg_ring_base;
  wire [15:0] job_reg_ring_size;
  wire [15:0] job_reg_ring_head;
  wire [31:0] job_reg_wdog_default;
  wire job_fet_busy;
  wire job_val_done;
  wire [7:0] job_val_code;
  wire [MLD_JR_W-1:0] job_val_job;
  wire job_plan_busy;
  wire [1:0] job_plan_done;
  wire [1:0] job_plan_quiet;
  wire [1:0] job_plan_xf_hold;
  wire [1:0] job_plan_tile_hold;
  wire job_xf_done_valid;
  wire job_xf_done_tag;
  wire [7:0] job_xf_done_err;
  wire [AW-1:0] job_xf_done_addr;
  wire job_rcv_err_valid;
  wire job_rcv_err_tag;
  wire [7:0] job_rcv_err_code;
  wire [AW-1:0] job_rcv_err_addr;
  wire job_st_mismatch_valid;
  wire job_st_mismatch_tag;
  wire job_rcv_fatal;
  wire job_saf_fatal;
  wire job_rel_valid;
  wire job_rel_tag;
  wire [MLD_VC_W-1:0] job_rel_class;
  wire job_cnt_retry;
  wire [7:0] job_ecc_count;
  wire job_abort_done;
  wire job_ann_full;
  wire job_sts_req_ready;
  wire job_sts_done_valid;
  wire [7:0] job_sts_done_err;

  assign {job_reg_enable,
          job_reg_ring_base,
          job_reg_ring_size,
          job_reg_ring_head,
          job_reg_wdog_default,
          job_fet_busy,
          job_val_done,
          job_val_code,
          job_val_job,
          job_plan_busy,
          job_plan_done,
          job_plan_quiet,
          job_plan_xf_hold,
          job_plan_tile_hold,
          job_xf_done_valid,
          job_xf_done_tag,
          job_xf_done_err,
          job_xf_done_addr,
          job_rcv_err_valid,
          job_rcv_err_tag,
          job_rcv_err_code,
          job_rcv_err_addr,
          job_st_mismatch_valid,
          job_st_mismatch_tag,
          job_rcv_fatal,
          job_saf_fatal,
          job_rel_valid,
          job_rel_tag,
          job_rel_class,
          job_cnt_retry,
          job_ecc_count,
          job_abort_done,
          job_ann_full,
          job_sts_req_ready,
          job_sts_done_valid,
          job_sts_done_err} = cmd_job_tap;

  // Job sequencer outputs
  wire sh_job_fet_start;
  wire [AW-1:0] sh_job_fet_addr;
  wire sh_job_plan_start;
  wire sh_job_plan_tag;
  wire [1:0] sh_job_plan_abort;
  wire [1:0] sh_job_plan_clear;
  wire sh_job_plan_fatal;
  wire sh_job_abort_valid;
  wire sh_job_abort_tag;
  wire sh_job_sts_tag;
  wire sh_job_sts_req_valid;
  wire [AW-1:0] sh_job_sts_req_addr;
  wire [255:0] sh_job_sts_req_data;
  wire [31:0] sh_job_sts_req_strb;
  wire [MLD_JR_W-1:0] sh_job_rec0;
  wire [MLD_JR_W-1:0] sh_job_rec1;
  wire [15:0] sh_job_ring_tail;
  wire sh_job_busy;
  wire [1:0] sh_job_count;
  wire sh_job_fatal;
  wire sh_job_end_valid;
  wire [7:0] sh_job_end_code;
  wire [AW-1:0] sh_job_end_addr;
  wire [15:0] sh_job_end_index;
  wire sh_job_end_irq;
  wire [1:0] sh_job_active;
  wire [7:0] sh_job_state;
  wire sh_job_abort_valid_dup;
  wire sh_job_sts_req_valid_dup;
  wire sh_job_sts_claim;

  (* keep_hierarchy *)
  mld_cmd_job #(
      .ROWS(ROWS),
      .AW  (AW)
  ) u_sh_cmd_job (
      .clk(clk),
      .rst_n(rst_n),
      .reg_enable(job_reg_enable),
      .reg_ring_base(job_reg_ring_base),
      .reg_ring_size(job_reg_ring_size),
      .reg_ring_head(job_reg_ring_head),
      .reg_wdog_default(job_reg_wdog_default),
      .fet_start(sh_job_fet_start),
      .fet_addr(sh_job_fet_addr),
      .fet_busy(job_fet_busy),
      .val_done(job_val_done),
      .val_code(job_val_code),
      .val_job(job_val_job),
      .plan_start(sh_job_plan_start),
      .plan_tag(sh_job_plan_tag),
      .plan_busy(job_plan_busy),
      .plan_done(job_plan_done),
      .plan_quiet(job_plan_quiet),
      .plan_xf_hold(job_plan_xf_hold),
      .plan_tile_hold(job_plan_tile_hold),
      .plan_abort(sh_job_plan_abort),
      .plan_clear(sh_job_plan_clear),
      .plan_fatal(sh_job_plan_fatal),
      .dma_xf_done_valid(job_xf_done_valid),
      .dma_xf_done_tag(job_xf_done_tag),
      .dma_xf_done_err(job_xf_done_err),
      .dma_xf_done_addr(job_xf_done_addr),
      .rcv_job_err_valid(job_rcv_err_valid),
      .rcv_job_err_tag(job_rcv_err_tag),
      .rcv_job_err_code(job_rcv_err_code),
      .rcv_job_err_addr(job_rcv_err_addr),
      .saf_st_mismatch_valid(job_st_mismatch_valid),
      .saf_st_mismatch_tag(job_st_mismatch_tag),
      .rcv_fatal(job_rcv_fatal),
      .saf_fatal(job_saf_fatal),
      .rel_valid(job_rel_valid),
      .rel_tag(job_rel_tag),
      .rel_class(job_rel_class),
      .rcv_cnt_retry(job_cnt_retry),
      .ecc_count(job_ecc_count),
      .cmd_abort_valid(sh_job_abort_valid),
      .cmd_abort_tag(sh_job_abort_tag),
      .dma_abort_done(job_abort_done),
      .ann_full(job_ann_full),
      .sts_tag(sh_job_sts_tag),
      .cmd_sts_req_valid(sh_job_sts_req_valid),
      .dma_sts_req_ready(job_sts_req_ready),
      .cmd_sts_req_addr(sh_job_sts_req_addr),
      .cmd_sts_req_data(sh_job_sts_req_data),
      .cmd_sts_req_strb(sh_job_sts_req_strb),
      .dma_sts_done_valid(job_sts_done_valid),
      .dma_sts_done_err(job_sts_done_err),
      .job_rec0(sh_job_rec0),
      .job_rec1(sh_job_rec1),
      .job_ring_tail(sh_job_ring_tail),
      .job_busy(sh_job_busy),
      .job_count(sh_job_count),
      .job_fatal(sh_job_fatal),
      .job_end_valid(sh_job_end_valid),
      .job_end_code(sh_job_end_code),
      .job_end_addr(sh_job_end_addr),
      .job_end_index(sh_job_end_index),
      .job_end_irq(sh_job_end_irq),
      .job_sts_claim(sh_job_sts_claim),
      .cmd_job_active(sh_job_active),
      .cmd_job_state(sh_job_state),
      .cmd_abort_valid_dup(sh_job_abort_valid_dup),
      .cmd_sts_req_valid_dup(sh_job_sts_req_valid_dup)
  );

  // Feed pass sequencer
  wire seq_iss_valid;
  wire [MLD_SLOT_W-1:0] seq_iss_slot;
  wire [MLD_TC_W-1:0] seq_iss_tile;
  wire [4*8-1:0] seq_a_slices;
  wire [8*8-1:0] seq_b_slices;
  wire seq_launch_ready;
  wire seq_pass_done;
  wire [2*MLD_CCFG_W-1:0] seq_ccfg;
  wire sh_seq_iss_ready;
  wire sh_seq_launch_valid;
  wire [MLD_FEED_PD_W-1:0] sh_seq_launch_pass;
  wire [MLD_FEED_ST_W-1:0] sh_seq_state;

  assign {seq_iss_valid,
          seq_iss_slot,
          seq_iss_tile,
          seq_a_slices,
          seq_b_slices,
          seq_launch_ready,
          seq_pass_done,
          seq_ccfg} = feed_seq_tap;

  (* keep_hierarchy *)
  mld_feed_seq #(
      .ROWS   (ROWS),
      .DCOLS  (DCOLS),
      .SPM_KIB(SPM_KIB),
      .L      (L)
  ) u_sh_feed_seq (
      .clk(clk),
      .rst_n(rst_n),
      .rcv_iss_valid(seq_iss_valid),
      .feed_iss_ready(sh_seq_iss_ready),
      .rcv_iss_slot(seq_iss_slot),
      .rcv_iss_tile(seq_iss_tile),
      .cmd_a_slices(seq_a_slices),
      .cmd_b_slices(seq_b_slices),
      .launch_ready(seq_launch_ready),
      .pass_done(seq_pass_done),
      .cmd_ccfg(seq_ccfg),
      .launch_valid(sh_seq_launch_valid),
      .launch_pass(sh_seq_launch_pass),
      .seq_state(sh_seq_state)
  );

  // Recovery state machine
  wire sh_rcv_busy;
  wire sh_rcv_hold;
  wire sh_rcv_dead;
  wire [MLD_RCV_ST_W-1:0] sh_rcv_state;

  (* keep_hierarchy *)
  mld_rcv_fsm u_sh_rcv_fsm (
      .clk(clk),
      .rst_n(rst_n),
      .fsm_start(rcv_fsm_tap[5]),
      .fsm_narrow(rcv_fsm_tap[4]),
      .fsm_issue(rcv_fsm_tap[3]),
      .fsm_done(rcv_fsm_tap[2]),
      .fsm_cancel(rcv_fsm_tap[1]),
      .fsm_fatal(rcv_fsm_tap[0]),
      .fsm_busy(sh_rcv_busy),
      .fsm_hold(sh_rcv_hold),
      .fsm_dead(sh_rcv_dead),
      .fsm_state(sh_rcv_state)
  );

  // DMA read address channel
  wire ar_burst_valid;
  wire [AW-1:0] ar_burst_maddr;
  wire [MLD_DMA_LEN_W-1:0] ar_burst_len;
  wire ar_dsc_valid;
  wire [AW-1:0] ar_dsc_addr;
  wire ar_id_free_valid;
  wire [MLD_DMA_ID_W-1:0] ar_id_free_id;
  wire ar_arready;
  wire sh_ar_burst_ready;
  wire sh_ar_dsc_ready;
  wire sh_ar_alloc_valid;
  wire [MLD_DMA_ID_W-1:0] sh_ar_alloc_id;
  wire sh_ar_alloc_desc;
  wire sh_ar_arvalid;
  wire [MLD_DMA_ID_W-1:0] sh_ar_arid;
  wire [AW-1:0] sh_ar_araddr;
  wire [7:0] sh_ar_arlen;
  wire [MLD_DMA_AR_STATE_W-1:0] sh_ar_state;

  assign {ar_burst_valid,
          ar_burst_maddr,
          ar_burst_len,
          ar_dsc_valid,
          ar_dsc_addr,
          ar_id_free_valid,
          ar_id_free_id,
          ar_arready} = dma_ar_tap;

  (* keep_hierarchy *)
  mld_dma_ar #(
      .AW(AW)
  ) u_sh_dma_ar (
      .clk(clk),
      .rst_n(rst_n),
      .burst_valid(ar_burst_valid),
      .burst_ready(sh_ar_burst_ready),
      .burst_maddr(ar_burst_maddr),
      .burst_len(ar_burst_len),
      .dsc_valid(ar_dsc_valid),
      .dsc_ready(sh_ar_dsc_ready),
      .dsc_addr(ar_dsc_addr),
      .id_free_valid(ar_id_free_valid),
      .id_free_id(ar_id_free_id),
      .alloc_valid(sh_ar_alloc_valid),
      .alloc_id(sh_ar_alloc_id),
      .alloc_desc(sh_ar_alloc_desc),
      .m_axi_arvalid(sh_ar_arvalid),
      .m_axi_arready(ar_arready),
      .m_axi_arid(sh_ar_arid),
      .m_axi_araddr(sh_ar_araddr),
      .m_axi_arlen(sh_ar_arlen),
      .ar_state(sh_ar_state)
  );

  // DMA read data channel
  wire r_alloc_valid;
  wire [MLD_DMA_ID_W-1:0] r_alloc_id;
  wire r_alloc_desc;
  wire [AW-1:0] r_alloc_maddr;
  wire [SPM_AW-1:0] r_alloc_saddr;
  wire [MLD_DMA_SLOT_W-1:0] r_alloc_slot;
  wire r_alloc_tag;
  wire r_alloc_run_end;
  wire [7:0] r_alloc_lanes;
  wire [1:0] r_tag_stop;
  wire r_rvalid;
  wire [MLD_DMA_ID_W-1:0] r_rid;
  wire [255:0] r_rdata;
  wire [1:0] r_rresp;
  wire r_rlast;
  wire r_spm_ready;
  wire sh_r_rready;
  wire sh_r_id_free_valid;
  wire [MLD_DMA_ID_W-1:0] sh_r_id_free_id;
  wire sh_r_dsc_rsp_valid;
  wire [255:0] sh_r_dsc_rsp_data;
  wire sh_r_dsc_rsp_last;
  wire [MLD_ERR_W-1:0] sh_r_dsc_rsp_err;
  wire sh_r_err_valid;
  wire [MLD_DMA_SLOT_W-1:0] sh_r_err_slot;
  wire [MLD_ERR_W-1:0] sh_r_err_code;
  wire [AW-1:0] sh_r_err_addr;
  wire sh_r_spm_valid;
  wire [SPM_AW-1:0] sh_r_spm_addr;
  wire [255:0] sh_r_spm_wdata;
  wire [7:0] sh_r_spm_wmask;
  wire sh_r_burst_done_valid;
  wire [MLD_DMA_SLOT_W-1:0] sh_r_burst_done_slot;
  wire [MLD_DMA_R_STATE_W-1:0] sh_r_state;
  wire sh_r_dsc_rsp_valid_dup;
  wire sh_r_spm_valid_dup;
  wire sh_r_err_valid_dup;

  assign {r_alloc_valid,
          r_alloc_id,
          r_alloc_desc,
          r_alloc_maddr,
          r_alloc_saddr,
          r_alloc_slot,
          r_alloc_tag,
          r_alloc_run_end,
          r_alloc_lanes,
          r_tag_stop,
          r_rvalid,
          r_rid,
          r_rdata,
          r_rresp,
          r_rlast,
          r_spm_ready} = dma_r_tap;

  (* keep_hierarchy *)
  mld_dma_r #(
      .AW     (AW),
      .SPM_KIB(SPM_KIB)
  ) u_sh_dma_r (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(r_alloc_valid),
      .alloc_id(r_alloc_id),
      .alloc_desc(r_alloc_desc),
      .alloc_maddr(r_alloc_maddr),
      .alloc_saddr(r_alloc_saddr),
      .alloc_slot(r_alloc_slot),
      .alloc_tag(r_alloc_tag),
      .alloc_run_end(r_alloc_run_end),
      .alloc_lanes(r_alloc_lanes),
      .tag_stop(r_tag_stop),
      .m_axi_rvalid(r_rvalid),
      .m_axi_rready(sh_r_rready),
      .m_axi_rid(r_rid),
      .m_axi_rdata(r_rdata),
      .m_axi_rresp(r_rresp),
      .m_axi_rlast(r_rlast),
      .id_free_valid(sh_r_id_free_valid),
      .id_free_id(sh_r_id_free_id),
      .dsc_rsp_valid(sh_r_dsc_rsp_valid),
      .dsc_rsp_data(sh_r_dsc_rsp_data),
      .dsc_rsp_last(sh_r_dsc_rsp_last),
      .dsc_rsp_err(sh_r_dsc_rsp_err),
      .err_valid(sh_r_err_valid),
      .err_slot(sh_r_err_slot),
      .err_code(sh_r_err_code),
      .err_addr(sh_r_err_addr),
      .spm_req_valid(sh_r_spm_valid),
      .spm_req_ready(r_spm_ready),
      .spm_req_addr(sh_r_spm_addr),
      .spm_req_wdata(sh_r_spm_wdata),
      .spm_req_wmask(sh_r_spm_wmask),
      .burst_done_valid(sh_r_burst_done_valid),
      .burst_done_slot(sh_r_burst_done_slot),
      .r_state(sh_r_state),
      .dsc_rsp_valid_dup(sh_r_dsc_rsp_valid_dup),
      .spm_req_valid_dup(sh_r_spm_valid_dup),
      .err_valid_dup(sh_r_err_valid_dup)
  );

  // DMA write address channel
  wire aw_staged_valid;
  wire [REC_W-1:0] aw_staged_rec;
  wire [MLD_DMA_SLOTS-1:0] aw_slot_stop;
  wire aw_sts_valid;
  wire [AW-1:0] aw_sts_addr;
  wire aw_sts_done;
  wire aw_id_free_valid;
  wire [MLD_DMA_ID_W-1:0] aw_id_free_id;
  wire aw_wjob_ready;
  wire aw_awready;
  wire sh_aw_staged_ready;
  wire sh_aw_sts_ready;
  wire sh_aw_alloc_valid;
  wire [MLD_DMA_ID_W-1:0] sh_aw_alloc_id;
  wire sh_aw_alloc_status;
  wire [MLD_DMA_SLOT_W-1:0] sh_aw_alloc_slot;
  wire [AW-1:0] sh_aw_alloc_maddr;
  wire sh_aw_wjob_valid;
  wire [WJOB_W-1:0] sh_aw_wjob;
  wire sh_aw_poison_valid;
  wire [MLD_DMA_SLOT_W-1:0] sh_aw_poison_slot;
  wire [SPM_AW-1:0] sh_aw_poison_addr;
  wire sh_aw_drop_valid;
  wire [MLD_DMA_SLOT_W-1:0] sh_aw_drop_slot;
  wire sh_aw_awvalid;
  wire [MLD_DMA_ID_W-1:0] sh_aw_awid;
  wire [AW-1:0] sh_aw_awaddr;
  wire [7:0] sh_aw_awlen;
  wire [MLD_DMA_AW_STATE_W-1:0] sh_aw_state;

  assign {aw_staged_valid,
          aw_staged_rec,
          aw_slot_stop,
          aw_sts_valid,
          aw_sts_addr,
          aw_sts_done,
          aw_id_free_valid,
          aw_id_free_id,
          aw_wjob_ready,
          aw_awready} = dma_aw_tap;

  (* keep_hierarchy *)
  mld_dma_aw #(
      .AW     (AW),
      .SPM_KIB(SPM_KIB)
  ) u_sh_dma_aw (
      .clk(clk),
      .rst_n(rst_n),
      .staged_valid(aw_staged_valid),
      .staged_ready(sh_aw_staged_ready),
      .staged_rec(aw_staged_rec),
      .slot_stop(aw_slot_stop),
      .sts_valid(aw_sts_valid),
      .sts_ready(sh_aw_sts_ready),
      .sts_addr(aw_sts_addr),
      .sts_done(aw_sts_done),
      .id_free_valid(aw_id_free_valid),
      .id_free_id(aw_id_free_id),
      .alloc_valid(sh_aw_alloc_valid),
      .alloc_id(sh_aw_alloc_id),
      .alloc_status(sh_aw_alloc_status),
      .alloc_slot(sh_aw_alloc_slot),
      .alloc_maddr(sh_aw_alloc_maddr),
      .wjob_valid(sh_aw_wjob_valid),
      .wjob_ready(aw_wjob_ready),
      .wjob(sh_aw_wjob),
      .poison_valid(sh_aw_poison_valid),
      .poison_slot(sh_aw_poison_slot),
      .poison_addr(sh_aw_poison_addr),
      .drop_valid(sh_aw_drop_valid),
      .drop_slot(sh_aw_drop_slot),
      .m_axi_awvalid(sh_aw_awvalid),
      .m_axi_awready(aw_awready),
      .m_axi_awid(sh_aw_awid),
      .m_axi_awaddr(sh_aw_awaddr),
      .m_axi_awlen(sh_aw_awlen),
      .aw_state(sh_aw_state)
  );

  // DMA write data channel
  wire w_wjob_valid;
  wire [WJOB_W-1:0] w_wjob;
  wire [MLD_DMA_SLOTS*MLD_XF_STRB_W-1:0] w_slot_strb;
  wire w_sts_take;
  wire [255:0] w_sts_data;
  wire [31:0] w_sts_strb;
  wire w_buf_valid;
  wire [255:0] w_buf_data;
  wire w_wready;
  wire sh_w_wjob_ready;
  wire [1:0] sh_w_buf_pop;
  wire sh_w_buf_sel;
  wire sh_w_beat_valid;
  wire [MLD_DMA_SLOT_W-1:0] sh_w_beat_slot;
  wire sh_w_wvalid;
  wire [255:0] sh_w_wdata;
  wire [31:0] sh_w_wstrb;
  wire sh_w_wlast;
  wire [MLD_DMA_W_STATE_W-1:0] sh_w_state;

  assign {w_wjob_valid,
          w_wjob,
          w_slot_strb,
          w_sts_take,
          w_sts_data,
          w_sts_strb,
          w_buf_valid,
          w_buf_data,
          w_wready} = dma_w_tap;

  (* keep_hierarchy *)
  mld_dma_w u_sh_dma_w (
      .clk(clk),
      .rst_n(rst_n),
      .wjob_valid(w_wjob_valid),
      .wjob_ready(sh_w_wjob_ready),
      .wjob(w_wjob),
      .slot_strb(w_slot_strb),
      .sts_take(w_sts_take),
      .sts_data(w_sts_data),
      .sts_strb(w_sts_strb),
      .buf_pop(sh_w_buf_pop),
      .buf_sel(sh_w_buf_sel),
      .buf_valid(w_buf_valid),
      .buf_data(w_buf_data),
      .beat_valid(sh_w_beat_valid),
      .beat_slot(sh_w_beat_slot),
      .m_axi_wvalid(sh_w_wvalid),
      .m_axi_wready(w_wready),
      .m_axi_wdata(sh_w_wdata),
      .m_axi_wstrb(sh_w_wstrb),
      .m_axi_wlast(sh_w_wlast),
      .w_state(sh_w_state)
  );

  // DMA write response channel
  wire b_alloc_valid;
  wire [MLD_DMA_ID_W-1:0] b_alloc_id;
  wire b_alloc_status;
  wire [MLD_DMA_SLOT_W-1:0] b_alloc_slot;
  wire [AW-1:0] b_alloc_maddr;
  wire b_bvalid;
  wire [MLD_DMA_ID_W-1:0] b_bid;
  wire [1:0] b_bresp;
  wire sh_b_bready;
  wire sh_b_id_free_valid;
  wire [MLD_DMA_ID_W-1:0] sh_b_id_free_id;
  wire sh_b_sts_done_valid;
  wire [MLD_ERR_W-1:0] sh_b_sts_done_err;
  wire sh_b_burst_done_valid;
  wire [MLD_DMA_SLOT_W-1:0] sh_b_burst_done_slot;
  wire sh_b_err_valid;
  wire [MLD_DMA_SLOT_W-1:0] sh_b_err_slot;
  wire [MLD_ERR_W-1:0] sh_b_err_code;
  wire [AW-1:0] sh_b_err_addr;
  wire [MLD_DMA_B_STATE_W-1:0] sh_b_state;
  wire sh_b_sts_done_valid_dup;
  wire sh_b_err_valid_dup;

  assign {b_alloc_valid,
          b_alloc_id,
          b_alloc_status,
          b_alloc_slot,
          b_alloc_maddr,
          b_bvalid,
          b_bid,
          b_bresp} = dma_b_tap;

  (* keep_hierarchy *)
  mld_dma_b #(
      .AW(AW)
  ) u_sh_dma_b (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(b_alloc_valid),
      .alloc_id(b_alloc_id),
      .alloc_status(b_alloc_status),
      .alloc_slot(b_alloc_slot),
      .alloc_maddr(b_alloc_maddr),
      .m_axi_bvalid(b_bvalid),
      .m_axi_bready(sh_b_bready),
      .m_axi_bid(b_bid),
      .m_axi_bresp(b_bresp),
      .id_free_valid(sh_b_id_free_valid),
      .id_free_id(sh_b_id_free_id),
      .sts_done_valid(sh_b_sts_done_valid),
      .sts_done_err(sh_b_sts_done_err),
      .burst_done_valid(sh_b_burst_done_valid),
      .burst_done_slot(sh_b_burst_done_slot),
      .err_valid(sh_b_err_valid),
      .err_slot(sh_b_err_slot),
      .err_code(sh_b_err_code),
      .err_addr(sh_b_err_addr),
      .b_state(sh_b_state),
      .sts_done_valid_dup(sh_b_sts_done_valid_dup),
      .err_valid_dup(sh_b_err_valid_dup)
  );

  /* verilator lint_on UNUSEDSIGNAL */

  // Split the channel states
  wire [MLD_DMA_AR_STATE_W-1:0] ar_state = dma_rd_state[MLD_DMA_R_STATE_W+:MLD_DMA_AR_STATE_W];
  wire [MLD_DMA_R_STATE_W-1:0] r_state = dma_rd_state[0+:MLD_DMA_R_STATE_W];
  wire [MLD_DMA_AW_STATE_W-1:0] aw_state =
      dma_wr_state[MLD_DMA_W_STATE_W+MLD_DMA_B_STATE_W+:MLD_DMA_AW_STATE_W];
  wire [MLD_DMA_W_STATE_W-1:0] w_state = dma_wr_state[MLD_DMA_B_STATE_W+:MLD_DMA_W_STATE_W];
  wire [MLD_DMA_B_STATE_W-1:0] b_state = dma_wr_state[0+:MLD_DMA_B_STATE_W];

  // Mask the drop bit of the write data channel with its valid
  // The drop bit is read from the head of a job FIFO whose storage is not reset, so it is
  // compared only while the head is valid.
  wire [MLD_DMA_W_STATE_W-1:0] w_state_seen = {
    w_state[MLD_DMA_W_STATE_W-1:1], w_state[0] && w_state[1]
  };
  wire [MLD_DMA_W_STATE_W-1:0] sh_w_state_seen = {
    sh_w_state[MLD_DMA_W_STATE_W-1:1], sh_w_state[0] && sh_w_state[1]
  };

  // Compare every state each cycle
  reg [MLD_SAF_SH_COPIES-1:0] differ;
  always @* begin
    differ = {MLD_SAF_SH_COPIES{1'b0}};
    differ[MLD_SAF_SH_CMD_JOB] = (sh_job_state != cmd_job_state);
    differ[MLD_SAF_SH_FEED_SEQ] = (sh_seq_state != feed_seq_state);
    differ[MLD_SAF_SH_RCV_FSM] = (sh_rcv_state != rcv_state);
    differ[MLD_SAF_SH_DMA_AR] = (sh_ar_state != ar_state);
    differ[MLD_SAF_SH_DMA_R] = (sh_r_state != r_state);
    differ[MLD_SAF_SH_DMA_AW] = (sh_aw_state != aw_state);
    differ[MLD_SAF_SH_DMA_W] = (sh_w_state_seen != w_state_seen);
    differ[MLD_SAF_SH_DMA_B] = (sh_b_state != b_state);
  end

  (* keep *)
  reg [MLD_SAF_SH_COPIES-1:0] mismatch_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mismatch_q <= {MLD_SAF_SH_COPIES{1'b0}};
    end else begin
      mismatch_q <= differ;
    end
  end

  assign shadow_mismatch = mismatch_q;

endmodule
