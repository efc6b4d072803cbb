// Safety monitor netlist reset check
`timescale 1ps / 1ps

module mld_saf_gl_tb;
  parameter ROWS = 32;
  parameter DCOLS = 32;
  parameter SPM_KIB = 512;
  parameter AW = 40;
  parameter L = 3;

  `include "mld_defs.vh"
  `include "mld_cmd_defs.vh"
  `include "mld_dma_defs.vh"
  `include "mld_feed_defs.vh"
  `include "mld_rcv_defs.vh"
  `include "mld_saf_defs.vh"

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
  localparam CONTROL_W = 2 + 2 + 2 * MLD_SAF_REG_W + 4 + MLD_SAF_CAUSE_W;

  reg clk;
  reg rst_n;
  integer cycle;
  integer failures;
  integer checks;

  // Handshake and count inputs
  reg rcv_iss_valid;
  reg feed_iss_ready;
  reg [MLD_SLOT_W-1:0] rcv_iss_slot;
  reg [MLD_TC_W-1:0] rcv_iss_tile;
  reg [2*MLD_VCFG_W-1:0] cmd_vcfg;
  reg feed_row_valid;
  reg [MLD_RT_W-1:0] feed_row_tag;
  reg pea_res_valid;
  reg pea_res_valid_dup;
  reg [MLD_RT_W-1:0] pea_res_tag;
  reg acc_fin_valid;
  reg [MLD_RT_W-1:0] acc_fin_tag;
  reg vpu_row_valid;
  reg [MLD_SLOT_W-1:0] vpu_row_slot;
  reg vpu_wr_req_valid;
  reg spm_vwr_req_ready;
  reg [MLD_SLOT_W-1:0] vpu_wr_slot;
  reg chk_vrd_valid;
  reg [MLD_SLOT_W-1:0] chk_vrd_slot;
  reg vpu_tend_valid;
  reg [MLD_SLOT_W-1:0] vpu_tend_slot;
  reg m_axi_wvalid;
  reg m_axi_wready;
  reg m_axi_wlast;
  reg dma_st_beats_valid;
  reg [15:0] dma_st_beats;
  reg [5:0] dma_st_id;
  reg dma_st_tag;
  reg dma_st_err;
  reg cmd_st_exp_valid;
  reg [15:0] cmd_st_exp_beats;
  reg [5:0] cmd_st_exp_id;
  reg cmd_st_exp_tag;
  reg rcv_fatal;
  reg spm_scrub_alarm;
  reg cmd_abort_tag;
  reg [MLD_SLOTS-1:0] rcv_slot_busy;
  reg [MLD_SLOTS-1:0] rcv_slot_tag;

  // Valid pairs
  reg [MLD_SAF_DUPS-1:0] dup_primary;
  reg [MLD_SAF_DUPS-1:0] dup_copy;

  // Shadow taps
  reg [JOB_TAP_W-1:0] cmd_job_tap;
  reg [SEQ_TAP_W-1:0] feed_seq_tap;
  reg [RCV_TAP_W-1:0] rcv_fsm_tap;
  reg [AR_TAP_W-1:0] dma_ar_tap;
  reg [R_TAP_W-1:0] dma_r_tap;
  reg [AWC_TAP_W-1:0] dma_aw_tap;
  reg [W_TAP_W-1:0] dma_w_tap;
  reg [B_TAP_W-1:0] dma_b_tap;
  reg [ISSUE_TAP_W-1:0] cmd_issue_tap;
  reg [SLOT_TAP_W-1:0] chk_slot_tap;
  reg [TEND_TAP_W-1:0] vpu_tend_tap;

  // Unit states, taken from the RTL of the same machines
  wire [7:0] cmd_job_state;
  wire [MLD_FEED_ST_W-1:0] feed_seq_state;
  wire [MLD_RCV_ST_W-1:0] rcv_state;
  wire [MLD_DMA_RD_STATE_W-1:0] dma_rd_state;
  wire [MLD_DMA_WR_STATE_W-1:0] dma_wr_state;
  wire [ISSUE_STATE_W-1:0] cmd_issue_state;
  wire [SLOT_STATE_W-1:0] chk_slot_state;
  wire [TEND_STATE_W-1:0] vpu_tend_state;

  wire saf_tcnt_valid;
  wire [MLD_SLOT_W-1:0] saf_tcnt_slot;
  wire saf_tcnt_ok;
  wire saf_st_mismatch_valid;
  wire saf_st_mismatch_tag;
  wire saf_fatal;
  wire saf_nonfatal;
  wire [MLD_SAF_REG_W-1:0] saf_cause;
  wire [MLD_SAF_REG_W-1:0] saf_cause_hi;
  wire alarm_fatal;
  wire alarm_fatal_n;
  wire alarm_nonfatal;
  wire alarm_nonfatal_n;
  wire [MLD_SAF_CAUSE_W-1:0] alarm_cause;

  mld_saf dut (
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
      .pea_res_valid_dup(pea_res_valid_dup),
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
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wlast(m_axi_wlast),
      .dma_st_beats_valid(dma_st_beats_valid),
      .dma_st_beats(dma_st_beats),
      .dma_st_id(dma_st_id),
      .dma_st_tag(dma_st_tag),
      .dma_st_err(dma_st_err),
      .cmd_st_exp_valid(cmd_st_exp_valid),
      .cmd_st_exp_beats(cmd_st_exp_beats),
      .cmd_st_exp_id(cmd_st_exp_id),
      .cmd_st_exp_tag(cmd_st_exp_tag),
      .rcv_fatal(rcv_fatal),
      .saf_tcnt_valid(saf_tcnt_valid),
      .saf_tcnt_slot(saf_tcnt_slot),
      .saf_tcnt_ok(saf_tcnt_ok),
      .saf_st_mismatch_valid(saf_st_mismatch_valid),
      .saf_st_mismatch_tag(saf_st_mismatch_tag),
      .saf_fatal(saf_fatal),
      .saf_nonfatal(saf_nonfatal),
      .saf_cause(saf_cause),
      .alarm_fatal(alarm_fatal),
      .alarm_fatal_n(alarm_fatal_n),
      .alarm_nonfatal(alarm_nonfatal),
      .alarm_nonfatal_n(alarm_nonfatal_n),
      .alarm_cause(alarm_cause),
      .feed_row_valid_dup(dup_copy[MLD_SAF_DV_FEED_ROW]),
      .rcv_iss_valid_dup(dup_copy[MLD_SAF_DV_RCV_ISS]),
      .rcv_rel_valid(dup_primary[MLD_SAF_DV_RCV_REL]),
      .rcv_rel_valid_dup(dup_copy[MLD_SAF_DV_RCV_REL]),
      .acc_fin_valid_dup(dup_copy[MLD_SAF_DV_ACC_FIN]),
      .acc_out_valid(dup_primary[MLD_SAF_DV_ACC_OUT]),
      .acc_out_valid_dup(dup_copy[MLD_SAF_DV_ACC_OUT]),
      .chk_vrd_valid_dup(dup_copy[MLD_SAF_DV_CHK_VRD]),
      .vpu_tend_valid_dup(dup_copy[MLD_SAF_DV_VPU_TEND]),
      .dma_xf_done_valid(dup_primary[MLD_SAF_DV_DMA_DONE]),
      .dma_xf_done_valid_dup(dup_copy[MLD_SAF_DV_DMA_DONE]),
      .dma_st_beats_valid_dup(dup_copy[MLD_SAF_DV_DMA_BEATS]),
      .cmd_abort_valid(dup_primary[MLD_SAF_DV_CMD_ABORT]),
      .cmd_abort_valid_dup(dup_copy[MLD_SAF_DV_CMD_ABORT]),
      .dma_abort_done(dup_primary[MLD_SAF_DV_DMA_ABORT]),
      .dma_abort_done_dup(dup_copy[MLD_SAF_DV_DMA_ABORT]),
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
      .saf_cause_hi(saf_cause_hi),
      .cmd_tile_valid(dup_primary[MLD_SAF_DV_CMD_TILE]),
      .cmd_tile_valid_dup(dup_copy[MLD_SAF_DV_CMD_TILE]),
      .feed_win_valid(dup_primary[MLD_SAF_DV_FEED_WIN]),
      .feed_win_valid_dup(dup_copy[MLD_SAF_DV_FEED_WIN]),
      .feed_wld_valid(dup_primary[MLD_SAF_DV_FEED_WLD]),
      .feed_wld_valid_dup(dup_copy[MLD_SAF_DV_FEED_WLD]),
      .cse_wsum_valid(dup_primary[MLD_SAF_DV_CSE_WSUM]),
      .cse_wsum_valid_dup(dup_copy[MLD_SAF_DV_CSE_WSUM]),
      .feed_poison_valid(dup_primary[MLD_SAF_DV_FEED_POISON]),
      .feed_poison_valid_dup(dup_copy[MLD_SAF_DV_FEED_POISON]),
      .cmd_sts_req_valid(dup_primary[MLD_SAF_DV_CMD_STS]),
      .cmd_sts_req_valid_dup(dup_copy[MLD_SAF_DV_CMD_STS]),
      .cmd_dsc_req_valid(dup_primary[MLD_SAF_DV_CMD_DSC]),
      .cmd_dsc_req_valid_dup(dup_copy[MLD_SAF_DV_CMD_DSC]),
      .vpu_wr_req_valid_dup(dup_copy[MLD_SAF_DV_VPU_WR]),
      .cmd_issue_tap(cmd_issue_tap),
      .cmd_issue_state(cmd_issue_state),
      .chk_slot_tap(chk_slot_tap),
      .chk_slot_state(chk_slot_state),
      .vpu_tend_tap(vpu_tend_tap),
      .vpu_tend_state(vpu_tend_state),
      .dma_sts_done_valid(dup_primary[MLD_SAF_DV_DMA_STS]),
      .dma_sts_done_valid_dup(dup_copy[MLD_SAF_DV_DMA_STS]),
      .dma_dsc_rsp_valid(dup_primary[MLD_SAF_DV_DMA_DSC]),
      .dma_dsc_rsp_valid_dup(dup_copy[MLD_SAF_DV_DMA_DSC]),
      .dma_spm_req_valid(dup_primary[MLD_SAF_DV_DMA_SPM]),
      .dma_spm_req_valid_dup(dup_copy[MLD_SAF_DV_DMA_SPM]),
      .feed_act_req_valid(dup_primary[MLD_SAF_DV_FEED_ACT]),
      .feed_act_req_valid_dup(dup_copy[MLD_SAF_DV_FEED_ACT]),
      .feed_wgt_req_valid(dup_primary[MLD_SAF_DV_FEED_WGT]),
      .feed_wgt_req_valid_dup(dup_copy[MLD_SAF_DV_FEED_WGT]),
      .vpu_rd_req_valid(dup_primary[MLD_SAF_DV_VPU_RD]),
      .vpu_rd_req_valid_dup(dup_copy[MLD_SAF_DV_VPU_RD]),
      .feed_cse_win_valid(dup_primary[MLD_SAF_DV_CSE_WIN]),
      .feed_cse_win_valid_dup(dup_copy[MLD_SAF_DV_CSE_WIN]),
      .cmd_xf_valid(dup_primary[MLD_SAF_DV_CMD_XF]),
      .cmd_xf_valid_dup(dup_copy[MLD_SAF_DV_CMD_XF]),
      .dma_err_valid(dup_primary[MLD_SAF_DV_DMA_ERR]),
      .dma_err_valid_dup(dup_copy[MLD_SAF_DV_DMA_ERR]),
      .spm_job_err_valid(dup_primary[MLD_SAF_DV_SPM_ERR]),
      .spm_job_err_valid_dup(dup_copy[MLD_SAF_DV_SPM_ERR]),
      .rcv_job_err_valid(dup_primary[MLD_SAF_DV_RCV_ERR]),
      .rcv_job_err_valid_dup(dup_copy[MLD_SAF_DV_RCV_ERR]),
      .cmd_st_exp_valid_dup(dup_copy[MLD_SAF_DV_CMD_STEXP]),
      .spm_scrub_alarm(spm_scrub_alarm),
      .cmd_abort_tag(cmd_abort_tag),
      .rcv_slot_busy(rcv_slot_busy),
      .rcv_slot_tag(rcv_slot_tag)
  );

  // RTL copies of the watched machines on the same taps
  // The netlist is flat, so these module names do not clash with it. Each copy stands in for
  // its unit, and its state output drives the state input of the netlist.
  wire [MLD_SAF_SH_COPIES-1:0] ref_copy_mismatch;
  wire ref_issue_mismatch;
  wire ref_slot_mismatch;
  wire ref_tend_mismatch;

  mld_saf_shadow #(
      .ROWS   (ROWS),
      .DCOLS  (DCOLS),
      .SPM_KIB(SPM_KIB),
      .AW     (AW),
      .L      (L)
  ) u_ref_copies (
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
      .shadow_mismatch(ref_copy_mismatch)
  );

  mld_saf_sh_issue u_ref_issue (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_issue_tap(cmd_issue_tap),
      .cmd_issue_state(cmd_issue_state),
      .mismatch(ref_issue_mismatch)
  );

  mld_saf_sh_slot u_ref_slot (
      .clk(clk),
      .rst_n(rst_n),
      .chk_slot_tap(chk_slot_tap),
      .chk_slot_state(chk_slot_state),
      .mismatch(ref_slot_mismatch)
  );

  mld_saf_sh_tend u_ref_tend (
      .clk(clk),
      .rst_n(rst_n),
      .vpu_tend_tap(vpu_tend_tap),
      .vpu_tend_state(vpu_tend_state),
      .mismatch(ref_tend_mismatch)
  );

  assign cmd_job_state = u_ref_copies.sh_job_state;
  assign feed_seq_state = u_ref_copies.sh_seq_state;
  assign rcv_state = u_ref_copies.sh_rcv_state;
  assign dma_rd_state = {u_ref_copies.sh_ar_state, u_ref_copies.sh_r_state};
  assign dma_wr_state = {u_ref_copies.sh_aw_state, u_ref_copies.sh_w_state, u_ref_copies.sh_b_state};
  assign cmd_issue_state = u_ref_issue.next_state;
  assign chk_slot_state = u_ref_slot.shadow_state;
  assign vpu_tend_state = u_ref_tend.shadow_state;

  wire [CONTROL_W-1:0] control = {
    saf_tcnt_valid,
    saf_st_mismatch_valid,
    saf_fatal,
    saf_nonfatal,
    saf_cause,
    saf_cause_hi,
    alarm_fatal,
    alarm_fatal_n,
    alarm_nonfatal,
    alarm_nonfatal_n,
    alarm_cause
  };

  always #1250 clk = !clk;

  // Drive every input to one value
  task drive_all;
    input value;
    begin
      {rcv_iss_valid, feed_iss_ready, rcv_iss_slot, rcv_iss_tile, cmd_vcfg} = {
        (3 + MLD_SLOT_W + MLD_TC_W + 2 * MLD_VCFG_W) {value}
      };
      {feed_row_valid, feed_row_tag, pea_res_valid, pea_res_valid_dup, pea_res_tag} = {
        (3 + 2 * MLD_RT_W) {value}
      };
      {acc_fin_valid, acc_fin_tag, vpu_row_valid, vpu_row_slot} = {(2 + MLD_RT_W + MLD_SLOT_W) {value}};
      {vpu_wr_req_valid, spm_vwr_req_ready, vpu_wr_slot, chk_vrd_valid, chk_vrd_slot} = {
        (3 + 2 * MLD_SLOT_W) {value}
      };
      {vpu_tend_valid, vpu_tend_slot, m_axi_wvalid, m_axi_wready, m_axi_wlast} = {(4 + MLD_SLOT_W) {value}};
      {dma_st_beats_valid, dma_st_beats, dma_st_id, dma_st_tag, dma_st_err} = {25{value}};
      {cmd_st_exp_valid, cmd_st_exp_beats, cmd_st_exp_id, cmd_st_exp_tag, rcv_fatal} = {25{value}};
      spm_scrub_alarm = value;
      cmd_abort_tag = value;
      rcv_slot_busy = {MLD_SLOTS{value}};
      rcv_slot_tag = {MLD_SLOTS{value}};
      dup_primary = {MLD_SAF_DUPS{value}};
      dup_copy = {MLD_SAF_DUPS{value}};
      cmd_job_tap = {JOB_TAP_W{value}};
      feed_seq_tap = {SEQ_TAP_W{value}};
      rcv_fsm_tap = {RCV_TAP_W{value}};
      dma_ar_tap = {AR_TAP_W{value}};
      dma_r_tap = {R_TAP_W{value}};
      dma_aw_tap = {AWC_TAP_W{value}};
      dma_w_tap = {W_TAP_W{value}};
      dma_b_tap = {B_TAP_W{value}};
      cmd_issue_tap = {ISSUE_TAP_W{value}};
      chk_slot_tap = {SLOT_TAP_W{value}};
      vpu_tend_tap = {TEND_TAP_W{value}};
    end
  endtask

  // Check one sample of the control outputs
  task check_known;
    input [8*16-1:0] phase;
    begin
      checks = checks + 1;
      if (^control === 1'bx) begin
        failures = failures + 1;
        $display("[gl] FAIL %0s cycle %0d: control outputs %b", phase, cycle, control);
      end
    end
  endtask

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    failures = 0;
    checks = 0;

    // Hold every input unknown, then idle, while reset is asserted
    drive_all(1'bx);
    for (cycle = 0; cycle < 4; cycle = cycle + 1) @(negedge clk);
    drive_all(1'b0);
    for (cycle = 4; cycle < 8; cycle = cycle + 1) begin
      @(negedge clk);
      check_known("in reset");
    end
    $display("[gl] reset held for 8 cycles, alarms %b %b %b %b cause %h", alarm_fatal,
             alarm_fatal_n, alarm_nonfatal, alarm_nonfatal_n, alarm_cause);

    // Release reset and idle
    rst_n = 1'b1;
    for (cycle = 8; cycle < 40; cycle = cycle + 1) begin
      @(negedge clk);
      check_known("after reset");
    end

    // Expect the idle state to raise no alarm
    if (alarm_fatal !== 1'b0 || alarm_fatal_n !== 1'b1 || alarm_nonfatal !== 1'b0 ||
        alarm_nonfatal_n !== 1'b1 || saf_tcnt_valid !== 1'b0 || saf_cause !== 0 || saf_cause_hi !== 0)
        begin
      failures = failures + 1;
      $display("[gl] FAIL idle state: alarms %b %b %b %b tcnt_valid %b cause %h %h", alarm_fatal,
               alarm_fatal_n, alarm_nonfatal, alarm_nonfatal_n, saf_tcnt_valid, saf_cause,
               saf_cause_hi);
    end

    // Invert one duplicate for one cycle and expect the fatal alarm with its cause
    dup_copy[MLD_SAF_DV_CMD_TILE] = 1'b1;
    @(negedge clk);
    dup_copy[MLD_SAF_DV_CMD_TILE] = 1'b0;
    repeat (3) @(negedge clk);
    check_known("after a fault");
    if (alarm_fatal !== 1'b1 || alarm_fatal_n !== 1'b0 || alarm_cause !== MLD_SAF_CAUSE_DV_CMD_TILE ||
        saf_cause_hi !== (32'd1 << (MLD_SAF_EV_DV_LSB + MLD_SAF_DV_CMD_TILE - MLD_SAF_MASK_LO_W))) begin
      failures = failures + 1;
      $display("[gl] FAIL duplicate fault: alarms %b %b cause %h %h %h", alarm_fatal, alarm_fatal_n,
               alarm_cause, saf_cause, saf_cause_hi);
    end else begin
      $display("[gl] tile command duplicate inverted: fatal alarm, cause %h, SAF_CAUSE_HI %h",
               alarm_cause, saf_cause_hi);
    end
    $display("[gl] %0d samples of %0d control bits, %0d failures", checks, CONTROL_W, failures);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
