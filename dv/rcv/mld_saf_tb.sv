// Safety monitor testbench

module mld_saf_tb;
  parameter ROWS = 8;
  parameter DCOLS = 8;
  parameter SPM_KIB = 64;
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

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic rcv_iss_valid;
  logic feed_iss_ready;
  logic [1:0] rcv_iss_slot;
  logic [MLD_TC_W-1:0] rcv_iss_tile;
  logic [2*MLD_VCFG_W-1:0] cmd_vcfg;
  logic feed_row_valid;
  logic [MLD_RT_W-1:0] feed_row_tag;
  logic pea_res_valid;
  logic pea_res_valid_dup;
  logic [MLD_RT_W-1:0] pea_res_tag;
  logic acc_fin_valid;
  logic [MLD_RT_W-1:0] acc_fin_tag;
  logic vpu_row_valid;
  logic [1:0] vpu_row_slot;
  logic vpu_wr_req_valid;
  logic spm_vwr_req_ready;
  logic [1:0] vpu_wr_slot;
  logic chk_vrd_valid;
  logic [1:0] chk_vrd_slot;
  logic vpu_tend_valid;
  logic [1:0] vpu_tend_slot;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic m_axi_wlast;
  logic dma_st_beats_valid;
  logic [15:0] dma_st_beats;
  logic [5:0] dma_st_id;
  logic dma_st_tag;
  logic dma_st_err;
  logic cmd_st_exp_valid;
  logic [15:0] cmd_st_exp_beats;
  logic [5:0] cmd_st_exp_id;
  logic cmd_st_exp_tag;
  logic rcv_fatal;
  logic saf_tcnt_valid;
  logic [1:0] saf_tcnt_slot;
  logic saf_tcnt_ok;
  logic saf_st_mismatch_valid;
  logic saf_st_mismatch_tag;
  logic saf_fatal;
  logic saf_nonfatal;
  logic [31:0] saf_cause;
  logic [31:0] saf_cause_hi;
  logic alarm_fatal;
  logic alarm_fatal_n;
  logic alarm_nonfatal;
  logic alarm_nonfatal_n;
  logic [7:0] alarm_cause;

  // Duplicated valids, abort drain and shadow taps
  logic feed_row_valid_dup;
  logic rcv_iss_valid_dup;
  logic rcv_rel_valid;
  logic rcv_rel_valid_dup;
  logic acc_fin_valid_dup;
  logic acc_out_valid;
  logic acc_out_valid_dup;
  logic chk_vrd_valid_dup;
  logic vpu_tend_valid_dup;
  logic dma_xf_done_valid;
  logic dma_xf_done_valid_dup;
  logic dma_st_beats_valid_dup;
  logic cmd_abort_valid;
  logic cmd_abort_valid_dup;
  logic dma_abort_done;
  logic dma_abort_done_dup;
  logic [JOB_TAP_W-1:0] cmd_job_tap;
  logic [7:0] cmd_job_state;
  logic [SEQ_TAP_W-1:0] feed_seq_tap;
  logic [MLD_FEED_ST_W-1:0] feed_seq_state;
  logic [5:0] rcv_fsm_tap;
  logic [MLD_RCV_ST_W-1:0] rcv_state;
  logic [AR_TAP_W-1:0] dma_ar_tap;
  logic [R_TAP_W-1:0] dma_r_tap;
  logic [R_TAP_W-1:0] dma_r_tap_rand;
  logic [MLD_DMA_RD_STATE_W-1:0] dma_rd_state;
  logic [AWC_TAP_W-1:0] dma_aw_tap;
  logic [AWC_TAP_W-1:0] dma_aw_tap_rand;
  logic [W_TAP_W-1:0] dma_w_tap;
  logic [B_TAP_W-1:0] dma_b_tap;
  logic [B_TAP_W-1:0] dma_b_tap_rand;
  logic [MLD_DMA_WR_STATE_W-1:0] dma_wr_state;
  logic cmd_tile_valid;
  logic cmd_tile_valid_dup;
  logic feed_win_valid;
  logic feed_win_valid_dup;
  logic feed_wld_valid;
  logic feed_wld_valid_dup;
  logic cse_wsum_valid;
  logic cse_wsum_valid_dup;
  logic feed_poison_valid;
  logic feed_poison_valid_dup;
  logic cmd_sts_req_valid;
  logic cmd_sts_req_valid_dup;
  logic cmd_dsc_req_valid;
  logic cmd_dsc_req_valid_dup;
  logic vpu_wr_req_valid_dup;
  logic dma_sts_done_valid;
  logic dma_sts_done_valid_dup;
  logic dma_dsc_rsp_valid;
  logic dma_dsc_rsp_valid_dup;
  logic dma_spm_req_valid;
  logic dma_spm_req_valid_dup;
  logic feed_act_req_valid;
  logic feed_act_req_valid_dup;
  logic feed_wgt_req_valid;
  logic feed_wgt_req_valid_dup;
  logic vpu_rd_req_valid;
  logic vpu_rd_req_valid_dup;
  logic feed_cse_win_valid;
  logic feed_cse_win_valid_dup;
  logic cmd_xf_valid;
  logic cmd_xf_valid_dup;
  logic dma_err_valid;
  logic dma_err_valid_dup;
  logic spm_job_err_valid;
  logic spm_job_err_valid_dup;
  logic rcv_job_err_valid;
  logic rcv_job_err_valid_dup;
  logic cmd_st_exp_valid_dup;
  logic spm_scrub_alarm;
  logic cmd_abort_tag;
  logic [MLD_SLOTS-1:0] rcv_slot_busy;
  logic [MLD_SLOTS-1:0] rcv_slot_tag;
  logic [ISSUE_TAP_W-1:0] cmd_issue_tap;
  logic [ISSUE_STATE_W-1:0] cmd_issue_state;
  logic [SLOT_TAP_W-1:0] chk_slot_tap;
  logic [SLOT_STATE_W-1:0] chk_slot_state;
  logic [TEND_TAP_W-1:0] vpu_tend_tap;
  logic [TEND_STATE_W-1:0] vpu_tend_state;

  // Sticky mask of every event across both cause registers
  wire [MLD_SAF_MASK_W-1:0] mask_all = {saf_cause_hi[MLD_SAF_MASK_HI_W-1:0], saf_cause[31:8]};

  mld_saf #(
      .ROWS(ROWS),
      .DCOLS(DCOLS),
      .SPM_KIB(SPM_KIB),
      .AW(AW)
  ) dut (
      .*
  );

  // Feed each shadow its own state back as the unit state, with its top bit flipped on request
  logic [MLD_SAF_SHADOWS-1:0] state_flip;
  logic [MLD_SAF_DUPS-1:0] dup_flip;
  logic taps_random;

  assign cmd_job_state = dut.u_shadow.sh_job_state ^ {state_flip[MLD_SAF_SH_CMD_JOB], 7'd0};
  assign feed_seq_state = dut.u_shadow.sh_seq_state ^ {state_flip[MLD_SAF_SH_FEED_SEQ], {(MLD_FEED_ST_W - 1) {1'b0}}};
  assign rcv_state = dut.u_shadow.sh_rcv_state ^ {state_flip[MLD_SAF_SH_RCV_FSM], 7'd0};
  assign dma_rd_state = {
    dut.u_shadow.sh_ar_state ^ {state_flip[MLD_SAF_SH_DMA_AR], {(MLD_DMA_AR_STATE_W - 1) {1'b0}}},
    dut.u_shadow.sh_r_state ^ {state_flip[MLD_SAF_SH_DMA_R], {(MLD_DMA_R_STATE_W - 1) {1'b0}}}
  };
  assign cmd_issue_state = dut.u_sh_issue.shadow_state ^
      {state_flip[MLD_SAF_SH_PLAN_ISSUE], {(ISSUE_STATE_W - 1) {1'b0}}};
  assign chk_slot_state = dut.u_sh_slot.shadow_state ^
      {state_flip[MLD_SAF_SH_CHK_SLOT], {(SLOT_STATE_W - 1) {1'b0}}};
  assign vpu_tend_state = dut.u_sh_tend.shadow_state ^
      {state_flip[MLD_SAF_SH_VPU_TEND], {(TEND_STATE_W - 1) {1'b0}}};
  assign dma_wr_state = {
    dut.u_shadow.sh_aw_state ^ {state_flip[MLD_SAF_SH_DMA_AW], {(MLD_DMA_AW_STATE_W - 1) {1'b0}}},
    dut.u_shadow.sh_w_state ^ {state_flip[MLD_SAF_SH_DMA_W], {(MLD_DMA_W_STATE_W - 1) {1'b0}}},
    dut.u_shadow.sh_b_state ^ {state_flip[MLD_SAF_SH_DMA_B], {(MLD_DMA_B_STATE_W - 1) {1'b0}}}
  };

  // Drive each duplicate from its primary, inverted on request
  assign feed_row_valid_dup = feed_row_valid ^ dup_flip[MLD_SAF_DV_FEED_ROW];
  assign rcv_iss_valid_dup = rcv_iss_valid ^ dup_flip[MLD_SAF_DV_RCV_ISS];
  assign rcv_rel_valid_dup = rcv_rel_valid ^ dup_flip[MLD_SAF_DV_RCV_REL];
  assign acc_fin_valid_dup = acc_fin_valid ^ dup_flip[MLD_SAF_DV_ACC_FIN];
  assign acc_out_valid_dup = acc_out_valid ^ dup_flip[MLD_SAF_DV_ACC_OUT];
  assign chk_vrd_valid_dup = chk_vrd_valid ^ dup_flip[MLD_SAF_DV_CHK_VRD];
  assign vpu_tend_valid_dup = vpu_tend_valid ^ dup_flip[MLD_SAF_DV_VPU_TEND];
  assign dma_xf_done_valid_dup = dma_xf_done_valid ^ dup_flip[MLD_SAF_DV_DMA_DONE];
  assign dma_st_beats_valid_dup = dma_st_beats_valid ^ dup_flip[MLD_SAF_DV_DMA_BEATS];
  assign cmd_abort_valid_dup = cmd_abort_valid ^ dup_flip[MLD_SAF_DV_CMD_ABORT];
  assign dma_abort_done_dup = dma_abort_done ^ dup_flip[MLD_SAF_DV_DMA_ABORT];
  assign cmd_tile_valid_dup = cmd_tile_valid ^ dup_flip[MLD_SAF_DV_CMD_TILE];
  assign feed_win_valid_dup = feed_win_valid ^ dup_flip[MLD_SAF_DV_FEED_WIN];
  assign feed_wld_valid_dup = feed_wld_valid ^ dup_flip[MLD_SAF_DV_FEED_WLD];
  assign cse_wsum_valid_dup = cse_wsum_valid ^ dup_flip[MLD_SAF_DV_CSE_WSUM];
  assign feed_poison_valid_dup = feed_poison_valid ^ dup_flip[MLD_SAF_DV_FEED_POISON];
  assign cmd_sts_req_valid_dup = cmd_sts_req_valid ^ dup_flip[MLD_SAF_DV_CMD_STS];
  assign cmd_dsc_req_valid_dup = cmd_dsc_req_valid ^ dup_flip[MLD_SAF_DV_CMD_DSC];
  assign vpu_wr_req_valid_dup = vpu_wr_req_valid ^ dup_flip[MLD_SAF_DV_VPU_WR];
  assign dma_sts_done_valid_dup = dma_sts_done_valid ^ dup_flip[MLD_SAF_DV_DMA_STS];
  assign dma_dsc_rsp_valid_dup = dma_dsc_rsp_valid ^ dup_flip[MLD_SAF_DV_DMA_DSC];
  assign dma_spm_req_valid_dup = dma_spm_req_valid ^ dup_flip[MLD_SAF_DV_DMA_SPM];
  assign feed_act_req_valid_dup = feed_act_req_valid ^ dup_flip[MLD_SAF_DV_FEED_ACT];
  assign feed_wgt_req_valid_dup = feed_wgt_req_valid ^ dup_flip[MLD_SAF_DV_FEED_WGT];
  assign vpu_rd_req_valid_dup = vpu_rd_req_valid ^ dup_flip[MLD_SAF_DV_VPU_RD];
  assign feed_cse_win_valid_dup = feed_cse_win_valid ^ dup_flip[MLD_SAF_DV_CSE_WIN];
  assign cmd_xf_valid_dup = cmd_xf_valid ^ dup_flip[MLD_SAF_DV_CMD_XF];
  assign dma_err_valid_dup = dma_err_valid ^ dup_flip[MLD_SAF_DV_DMA_ERR];
  assign spm_job_err_valid_dup = spm_job_err_valid ^ dup_flip[MLD_SAF_DV_SPM_ERR];
  assign rcv_job_err_valid_dup = rcv_job_err_valid ^ dup_flip[MLD_SAF_DV_RCV_ERR];
  assign cmd_st_exp_valid_dup = cmd_st_exp_valid ^ dup_flip[MLD_SAF_DV_CMD_STEXP];

  // Fill a tap with random bits
  function automatic logic [2047:0] random_bits();
    logic [2047:0] bits;
    for (int w = 0; w < 64; w++) bits[w*32+:32] = $urandom;
    return bits;
  endfunction

  // Drive the shadows with random inputs while enabled
  always @(negedge clk) begin
    if (taps_random) begin
      cmd_job_tap  <= JOB_TAP_W'(random_bits());
      feed_seq_tap <= SEQ_TAP_W'(random_bits());
      rcv_fsm_tap  <= (6'($urandom) & 6'b111110) | {5'd0, ($urandom % 64) == 0};
      dma_ar_tap   <= AR_TAP_W'(random_bits());
      dma_r_tap_rand <= R_TAP_W'(random_bits());
      dma_aw_tap_rand <= AWC_TAP_W'(random_bits());
      dma_w_tap    <= W_TAP_W'(random_bits());
      dma_b_tap_rand <= B_TAP_W'(random_bits());
      cmd_issue_tap <= ISSUE_TAP_W'(random_bits());
      chk_slot_tap <= SLOT_TAP_W'(random_bits());
      vpu_tend_tap <= TEND_TAP_W'(random_bits());
      cmd_tile_valid <= 1'($urandom);
      feed_win_valid <= 1'($urandom);
      feed_wld_valid <= 1'($urandom);
      cse_wsum_valid <= 1'($urandom);
      feed_poison_valid <= 1'($urandom);
      cmd_sts_req_valid <= 1'($urandom);
      cmd_dsc_req_valid <= 1'($urandom);
      dma_sts_done_valid <= 1'($urandom);
      dma_dsc_rsp_valid <= 1'($urandom);
      dma_spm_req_valid <= 1'($urandom);
      feed_act_req_valid <= 1'($urandom);
      feed_wgt_req_valid <= 1'($urandom);
      vpu_rd_req_valid <= 1'($urandom);
      feed_cse_win_valid <= 1'($urandom);
      cmd_xf_valid <= 1'($urandom);
      dma_err_valid <= 1'($urandom);
      spm_job_err_valid <= 1'($urandom);
      rcv_job_err_valid <= 1'($urandom);
    end
  end

  // Lay the write burst issue and the tag stops of the DMA model over the random taps
  // The field positions follow the concatenation order of the taps in mld_dma.
  localparam AW_TAP_LEN_LSB = 2 * AW + MLD_DMA_SLOTS + MLD_DMA_ID_W + 5;
  localparam R_TAP_STOP_LSB = MLD_DMA_ID_W + 261;
  logic wr_alloc_valid;
  logic wr_alloc_status;
  logic [1:0] wr_alloc_slot;
  logic [3:0] wr_alloc_len;
  logic [1:0] tag_stop;

  always_comb begin
    dma_b_tap = dma_b_tap_rand;
    dma_b_tap[B_TAP_W-1] = wr_alloc_valid;
    dma_b_tap[B_TAP_W-2-MLD_DMA_ID_W] = wr_alloc_status;
    dma_b_tap[B_TAP_W-3-MLD_DMA_ID_W-:2] = wr_alloc_slot;
    dma_aw_tap = dma_aw_tap_rand;
    dma_aw_tap[AW_TAP_LEN_LSB+:4] = wr_alloc_len;
    dma_r_tap = dma_r_tap_rand;
    dma_r_tap[R_TAP_STOP_LSB+:2] = tag_stop;
  end

  // Send the W beats of the issued bursts in issue order, from the cycle after each issue
  int w_beats[$];
  longint w_stamp[$];
  int w_sent = 0;
  longint cycle = 0;
  bit w_random_ready = 1;
  bit w_hold = 0;
  int beats_seen = 0;
  int beats_after_drain = 0;
  logic drain_q = 1'b0;
  logic w_valid = 1'b0;
  logic w_last = 1'b0;
  logic w_ready = 1'b0;
  logic stray_valid;
  logic stray_last;

  assign m_axi_wvalid = w_valid || stray_valid;
  assign m_axi_wlast = stray_valid ? stray_last : w_last;
  assign m_axi_wready = stray_valid || w_ready;

  always @(posedge clk) begin
    cycle++;
    drain_q <= dma_abort_done;
    if (w_valid && w_ready) begin
      beats_seen++;
      if (drain_q) beats_after_drain++;
      w_sent++;
      if (w_sent == w_beats[0]) begin
        void'(w_beats.pop_front());
        void'(w_stamp.pop_front());
        w_sent = 0;
      end
    end
  end

  always @(negedge clk) begin
    w_valid = (w_beats.size() != 0) && (w_stamp[0] < cycle) && rst_n && !w_hold;
    w_last  = w_valid && (w_sent + 1 == w_beats[0]);
    w_ready = w_random_ready ? (($urandom % 4) != 0) : 1'b1;
  end

  int errors = 0;
  int tcnt_seen[4];
  logic tcnt_ok[4];
  int mismatches = 0;
  logic mismatch_tag;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR: %s", msg);
  endtask

  always @(posedge clk) begin
    if (rst_n && saf_tcnt_valid) begin
      tcnt_seen[saf_tcnt_slot]++;
      tcnt_ok[saf_tcnt_slot] = saf_tcnt_ok;
    end
    if (rst_n && saf_st_mismatch_valid) begin
      mismatches++;
      mismatch_tag = saf_st_mismatch_tag;
    end
  end

  function automatic logic [MLD_RT_W-1:0] tag_of(input int slot);
    logic [MLD_RT_W-1:0] t = '0;
    t[MLD_RT_SLOT_LSB+:2] = slot[1:0];
    return t;
  endfunction

  // Run one tile through every tap, dropping one element at the chosen tap
  task automatic run_tile(input int slot, input int mrows, input int klen, input int fp,
                          input int chken, input int drop_tap);
    int passes = (klen + ROWS - 1) / ROWS;
    int checks = (chken != 0) ? ((fp != 0) ? 6 : 4) : 0;
    int per_pass = mrows + checks;
    logic [MLD_TC_W-1:0] t = '0;
    t[MLD_TC_FMTA_LSB+:2] = (fp != 0) ? MLD_FMT_BF16 : MLD_FMT_INT8;
    t[MLD_TC_CHKEN] = chken[0];
    t[MLD_TC_MROWS_LSB+:9] = mrows[8:0];
    t[MLD_TC_KLEN_LSB+:13] = klen[12:0];
    t[MLD_TC_NCOLS_LSB+:6] = 6'd8;
    @(negedge clk);
    rcv_iss_valid = 1'b1;
    rcv_iss_slot  = slot[1:0];
    rcv_iss_tile  = t;
    @(negedge clk);
    rcv_iss_valid = 1'b0;
    for (int i = 0; i < passes * per_pass; i++) begin
      feed_row_valid = !(drop_tap == 0 && i == 3);
      feed_row_tag = tag_of(slot);
      pea_res_valid = !(drop_tap == 1 && i == 5);
      pea_res_valid_dup = pea_res_valid;
      pea_res_tag = tag_of(slot);
      acc_fin_valid = (i >= (passes - 1) * per_pass) && !(drop_tap == 2 && i == passes * per_pass - 1);
      acc_fin_tag = tag_of(slot);
      vpu_row_valid = (i < mrows) && !(drop_tap == 3 && i == 0);
      vpu_row_slot = slot[1:0];
      vpu_wr_req_valid = (i < mrows) && !(drop_tap == 4 && i == 1);
      vpu_wr_slot = slot[1:0];
      @(negedge clk);
    end
    feed_row_valid = 1'b0;
    pea_res_valid = 1'b0;
    pea_res_valid_dup = 1'b0;
    acc_fin_valid = 1'b0;
    vpu_row_valid = 1'b0;
    vpu_wr_req_valid = 1'b0;
    chk_vrd_valid = 1'b1;
    chk_vrd_slot = slot[1:0];
    @(negedge clk);
    chk_vrd_valid = 1'b0;
    repeat (3) @(negedge clk);
    vpu_tend_valid = 1'b1;
    vpu_tend_slot  = slot[1:0];
    @(negedge clk);
    vpu_tend_valid = 1'b0;
    repeat (4) @(negedge clk);
    if (tcnt_seen[slot] != 1) fail($sformatf("slot %0d: %0d count results", slot, tcnt_seen[slot]));
    if (tcnt_ok[slot] != (drop_tap < 0))
      fail($sformatf(
           "slot %0d: count result %0d with drop at tap %0d", slot, tcnt_ok[slot], drop_tap));
    tcnt_seen[slot] = 0;
    $display("[saf] tile in slot %0d, %0d rows over %0d passes, drop at tap %0d: count ok %0d",
             slot, mrows, passes, drop_tap, tcnt_ok[slot]);
  endtask

  // Announce one store as mld_cmd does when mld_dma takes it
  task automatic announce(input int id, input int tag, input int beats);
    @(negedge clk);
    cmd_st_exp_valid = 1'b1;
    cmd_st_exp_beats = beats[15:0];
    cmd_st_exp_id = id[5:0];
    cmd_st_exp_tag = tag[0];
    @(negedge clk);
    cmd_st_exp_valid = 1'b0;
  endtask

  // Issue one write burst of the given length, and queue the beats the model will send for it
  task automatic issue(input int slot, input int beats, input bit status = 1'b0,
                       input int sent = -1);
    @(negedge clk);
    wr_alloc_valid = 1'b1;
    wr_alloc_status = status;
    wr_alloc_slot = slot[1:0];
    wr_alloc_len = status ? 4'($urandom) : 4'(beats - 1);
    w_beats.push_back(sent < 0 ? beats : sent);
    w_stamp.push_back(cycle);
    @(negedge clk);
    wr_alloc_valid = 1'b0;
    wr_alloc_status = 1'b0;
    wr_alloc_len = 4'($urandom);
    wr_alloc_slot = 2'($urandom);
  endtask

  // Issue a store as bursts of up to 16 beats
  task automatic issue_store(input int slot, input int beats);
    for (int left = beats; left > 0; left -= 16) issue(slot, left > 16 ? 16 : left);
  endtask

  // Wait until the model has sent every queued beat
  task automatic drain_beats();
    while (w_beats.size() != 0) @(negedge clk);
    repeat (2) @(negedge clk);
  endtask

  // Report one finished store as mld_dma does
  task automatic report(input int id, input int tag, input int beats, input bit err = 1'b0);
    @(negedge clk);
    dma_st_beats_valid = 1'b1;
    dma_st_beats = beats[15:0];
    dma_st_id = id[5:0];
    dma_st_tag = tag[0];
    dma_st_err = err;
    @(negedge clk);
    dma_st_beats_valid = 1'b0;
    dma_st_err = 1'b0;
  endtask

  // Abort a tag: stop it in mld_dma, then answer with the drain after the given cycles
  task automatic abort_tag(input int tag, input int drain);
    @(negedge clk);
    cmd_abort_valid = 1'b1;
    cmd_abort_tag = tag[0];
    tag_stop[tag] = 1'b1;
    @(negedge clk);
    cmd_abort_valid = 1'b0;
    repeat (drain) @(negedge clk);
    dma_abort_done = 1'b1;
    tag_stop[tag] = 1'b0;
    @(negedge clk);
    dma_abort_done = 1'b0;
  endtask

  // One store with its expectation, beats and completion report
  task automatic run_store(input int id, input int expect_beats, input int sent_beats,
                           input int reported);
    announce(id, id % 2, expect_beats);
    issue_store(0, sent_beats);
    drain_beats();
    report(id, id % 2, reported);
    repeat (3) @(negedge clk);
  endtask

  // Check the store alarms after one case: no event, or the first cause and mismatch count given
  task automatic expect_store(input string what, input logic [7:0] code, input int mis);
    repeat (3) @(negedge clk);
    if (code == 8'h00 && (alarm_nonfatal || alarm_fatal || mismatches != 0))
      fail($sformatf("%s: non-fatal %0d, cause %h, %0d mismatches", what, alarm_nonfatal,
                     alarm_cause, mismatches));
    if (code != 8'h00 && (!alarm_nonfatal || alarm_nonfatal_n || alarm_cause != code))
      fail($sformatf("%s: non-fatal %0d, cause %h, expected %h", what, alarm_nonfatal, alarm_cause,
                     code));
    if (mismatches != mis) fail($sformatf("%s: %0d mismatches, expected %0d", what, mismatches, mis));
    if (alarm_fatal) fail($sformatf("%s: fatal alarm", what));
    $display("[saf] %s: non-fatal %0d, cause %h, %0d mismatches, %0d beats", what, alarm_nonfatal,
             alarm_cause, mismatches, beats_seen);
  endtask

  // Run a depthwise or pooling tile, which only the post-processor counts
  task automatic run_window_tile(input int slot, input int mrows, input logic [1:0] opk,
                                 input int drop_tap);
    logic [MLD_TC_W-1:0] t = '0;
    t[MLD_TC_FMTA_LSB+:2] = MLD_FMT_INT8;
    t[MLD_TC_CHKEN] = 1'b1;
    t[MLD_TC_MROWS_LSB+:9] = mrows[8:0];
    t[MLD_TC_KLEN_LSB+:13] = 13'd9;
    t[MLD_TC_NCOLS_LSB+:6] = 6'd8;
    t[MLD_TC_OPK_LSB+:MLD_TC_OPK_W] = opk;
    @(negedge clk);
    rcv_iss_valid = 1'b1;
    rcv_iss_slot  = slot[1:0];
    rcv_iss_tile  = t;
    @(negedge clk);
    rcv_iss_valid = 1'b0;
    for (int i = 0; i < mrows; i++) begin
      vpu_row_valid = !(drop_tap == 3 && i == 2);
      vpu_row_slot = slot[1:0];
      vpu_wr_req_valid = !(drop_tap == 4 && i == 0);
      vpu_wr_slot = slot[1:0];
      @(negedge clk);
    end
    vpu_row_valid = 1'b0;
    vpu_wr_req_valid = 1'b0;
    repeat (2) @(negedge clk);
    vpu_tend_valid = 1'b1;
    vpu_tend_slot  = slot[1:0];
    @(negedge clk);
    vpu_tend_valid = 1'b0;
    repeat (4) @(negedge clk);
    if (tcnt_seen[slot] != 1)
      fail($sformatf("window slot %0d: %0d count results", slot, tcnt_seen[slot]));
    if (tcnt_ok[slot] != (drop_tap < 0))
      fail($sformatf(
           "window slot %0d: count result %0d with drop at tap %0d", slot, tcnt_ok[slot], drop_tap
           ));
    tcnt_seen[slot] = 0;
    $display("[saf] window tile (opk %0d) in slot %0d, %0d rows, drop at tap %0d: count ok %0d",
             opk, slot, mrows, drop_tap, tcnt_ok[slot]);
  endtask

  // Reset the monitor and check that the alarms are clear
  task automatic reset_monitor();
    @(negedge clk);
    rst_n = 0;
    repeat (2) @(negedge clk);
    rst_n = 1;
    @(negedge clk);
    if (alarm_fatal || !alarm_fatal_n || alarm_nonfatal || !alarm_nonfatal_n || alarm_cause != 8'h00 ||
        saf_cause != 32'd0 || saf_cause_hi != 32'd0)
      fail("alarms not cleared by reset");
  endtask

  // Check the alarm, the first cause and the mask bit of one fatal event
  task automatic expect_fatal(input string what, input logic [7:0] code, input int event_index,
                              input bit later = 0);
    if (!alarm_fatal || alarm_fatal_n || !saf_fatal) fail($sformatf("%s: no fatal alarm", what));
    if (alarm_cause != code || saf_cause[7:0] != code)
      fail($sformatf(
           "%s: cause %h (register %h), expected %h", what, alarm_cause, saf_cause[7:0], code));
    if (!mask_all[event_index])
      fail($sformatf("%s: mask %h lacks bit %0d", what, mask_all, event_index));
    if (mask_all != (MLD_SAF_MASK_W'(1) << event_index) && !later)
      fail($sformatf("%s: mask %h has other bits than %0d", what, mask_all, event_index));
    $display("[saf] %s: fatal %0d, cause %h, mask %h", what, alarm_fatal, alarm_cause, mask_all);
  endtask

  initial begin
    rcv_iss_valid = 0;
    feed_iss_ready = 1;
    cmd_vcfg = '0;
    feed_row_valid = 0;
    pea_res_valid = 0;
    pea_res_valid_dup = 0;
    acc_fin_valid = 0;
    vpu_row_valid = 0;
    vpu_wr_req_valid = 0;
    spm_vwr_req_ready = 1;
    chk_vrd_valid = 0;
    vpu_tend_valid = 0;
    stray_valid = 0;
    stray_last = 0;
    wr_alloc_valid = 0;
    wr_alloc_status = 0;
    wr_alloc_slot = 0;
    wr_alloc_len = 0;
    tag_stop = 0;
    dma_st_beats_valid = 0;
    dma_st_err = 0;
    cmd_st_exp_valid = 0;
    rcv_fatal = 0;
    rcv_rel_valid = 0;
    acc_out_valid = 0;
    dma_xf_done_valid = 0;
    cmd_abort_valid = 0;
    dma_abort_done = 0;
    spm_scrub_alarm = 0;
    cmd_abort_tag = 0;
    rcv_slot_busy = '0;
    rcv_slot_tag = '0;
    state_flip = '0;
    dup_flip = '0;
    taps_random = 1;
    for (int s = 0; s < 4; s++) tcnt_seen[s] = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    repeat (2) @(negedge clk);

    // Clean tiles, then one dropped element at each tap
    run_tile(0, 5, 20, 0, 1, -1);
    run_tile(1, 3, 8, 1, 1, -1);
    run_tile(2, 7, 33, 1, 0, -1);
    for (int tap = 0; tap < 5; tap++) run_tile(tap % 4, 6, 17, tap % 2, 1, tap);
    if (alarm_fatal || alarm_nonfatal) fail("alarm raised by tile counts");

    // Stores with matching and short beat counts
    run_store(1, 4, 4, 4);
    run_store(2, 3, 3, 3);
    if (mismatches != 0 || alarm_nonfatal) fail("mismatch on a clean store");
    run_store(3, 4, 3, 3);
    if (mismatches != 1) fail($sformatf("%0d mismatches after a short store", mismatches));
    if (!alarm_nonfatal || alarm_nonfatal_n || alarm_cause != 8'h10)
      fail("non-fatal alarm or cause wrong");
    $display("[saf] stores checked, %0d mismatch, cause %h", mismatches, alarm_cause);

    // Duplicated row valid disagrees once
    @(negedge clk);
    pea_res_valid = 1'b1;
    pea_res_valid_dup = 1'b0;
    @(negedge clk);
    pea_res_valid = 1'b0;
    repeat (3) @(negedge clk);
    if (!alarm_fatal || alarm_fatal_n || !saf_fatal)
      fail("fatal alarm missing after a row valid mismatch");
    if (alarm_cause != 8'h10) fail("first cause overwritten");
    if (!mask_all[MLD_SAF_EV_ROWDUP] || !mask_all[MLD_SAF_EV_STCOUNT])
      fail($sformatf("mask %h lacks the row valid or store count bit", mask_all));
    $display("[saf] duplicate row valid mismatch raised fatal %0d, cause %h", alarm_fatal,
             alarm_cause);

    // A recovery fatal after reset sets its own cause
    rst_n = 0;
    repeat (2) @(negedge clk);
    rst_n = 1;
    if (alarm_fatal || !alarm_fatal_n || alarm_cause != 8'h00) fail("alarms not cleared by reset");
    rcv_fatal = 1;
    repeat (3) @(negedge clk);
    if (!alarm_fatal || alarm_cause != 8'h01) fail("recovery fatal not reported");
    $display("[saf] recovery fatal raised fatal %0d, cause %h", alarm_fatal, alarm_cause);
    rcv_fatal = 0;

    // Window tiles, clean and with a dropped row or write
    reset_monitor();
    run_window_tile(0, 6, MLD_OPK_DW, -1);
    run_window_tile(1, 4, MLD_OPK_POOL, -1);
    run_window_tile(2, 6, MLD_OPK_DW, 3);
    run_window_tile(3, 5, MLD_OPK_POOL, 4);
    if (alarm_fatal || alarm_nonfatal) fail("alarm raised by window tile counts");

    // Let the shadows run on random inputs, then flip one state bit for one cycle
    for (int k = 0; k < MLD_SAF_SHADOWS; k++) begin
      reset_monitor();
      repeat (40 + $urandom % 40) @(negedge clk);
      if (alarm_fatal) fail($sformatf("shadow %0d: alarm before the flip", k));
      state_flip[k] = 1'b1;
      @(negedge clk);
      state_flip[k] = 1'b0;
      repeat (3) @(negedge clk);
      expect_fatal($sformatf("shadow %0d state flipped", k), MLD_SAF_CAUSE_SH_CMD_JOB + 8'(k),
                   MLD_SAF_EV_SH_LSB + k);
    end

    // Invert each duplicated valid for one cycle
    for (int k = 0; k < MLD_SAF_DUPS; k++) begin
      reset_monitor();
      repeat (5) @(negedge clk);
      dup_flip[k] = 1'b1;
      @(negedge clk);
      dup_flip[k] = 1'b0;
      repeat (3) @(negedge clk);
      expect_fatal($sformatf("duplicate valid %0d inverted", k), MLD_SAF_CAUSE_DV_FEED_ROW + 8'(k),
                   MLD_SAF_EV_DV_LSB + k);
    end

    // Later causes add to the mask and leave the first cause
    reset_monitor();
    dup_flip[MLD_SAF_DV_VPU_TEND] = 1'b1;
    @(negedge clk);
    dup_flip[MLD_SAF_DV_VPU_TEND] = 1'b0;
    repeat (5) @(negedge clk);
    state_flip[MLD_SAF_SH_RCV_FSM] = 1'b1;
    @(negedge clk);
    state_flip[MLD_SAF_SH_RCV_FSM] = 1'b0;
    stray_valid = 1'b1;
    stray_last = 1'b1;
    @(negedge clk);
    stray_valid = 1'b0;
    repeat (4) @(negedge clk);
    expect_fatal("tile-end valid, then recovery shadow and a stray beat", MLD_SAF_CAUSE_DV_VPU_TEND,
                 MLD_SAF_EV_DV_LSB + MLD_SAF_DV_VPU_TEND, 1);
    if (!mask_all[MLD_SAF_EV_SH_LSB+MLD_SAF_SH_RCV_FSM] || !mask_all[MLD_SAF_EV_STORPHAN])
      fail($sformatf("mask %h lacks the later causes", mask_all));
    if (!alarm_nonfatal || alarm_nonfatal_n) fail("stray beat raised no non-fatal alarm");

    // A write error cuts short tag 0's first store and halts its second, while tag 1's beats flow
    reset_monitor();
    mismatches = 0;
    announce('h30, 0, 128);
    announce('h34, 0, 44);
    announce('h30, 1, 31);
    announce('h34, 1, 31);
    repeat (4) issue(0, 16);
    drain_beats();
    tag_stop[0] = 1'b1;
    issue_store(1, 31);
    issue_store(2, 31);
    report('h30, 0, 64, 1'b1);
    w_random_ready = 0;
    beats_after_drain = 0;
    abort_tag(0, 10);
    @(negedge clk);
    if (w_beats.size() == 0) fail("write error case: tag 1 beats ended before the drain");
    if (beats_after_drain != 1) fail("write error case: no beat in the cycle after the drain");
    w_random_ready = 1;
    drain_beats();
    report('h30, 1, 31);
    report('h34, 1, 31);
    expect_store("write error on tag 0 while tag 1 stores", 8'h00, 0);

    // A read error halts tag 0 before its announced store starts, while tag 1's beats flow
    reset_monitor();
    mismatches = 0;
    announce('h30, 0, 20);
    announce('h34, 0, 12);
    announce('h30, 1, 20);
    tag_stop[0] = 1'b1;
    issue_store(3, 20);
    w_random_ready = 0;
    abort_tag(0, 6);
    w_random_ready = 1;
    drain_beats();
    report('h30, 1, 20);
    expect_store("read error on tag 0 before its store starts", 8'h00, 0);

    // The next job of the drained tag fills every entry of the queue
    for (int k = 0; k < MLD_SAF_STQ; k++) announce('h30 + k, 0, 2);
    for (int k = 0; k < MLD_SAF_STQ; k++) issue(k % 4, 2);
    drain_beats();
    for (int k = 0; k < MLD_SAF_STQ; k++) report('h30 + k, 0, 2);
    expect_store("eight stores of the next job after a drain", 8'h00, 0);

    // A watchdog abort cuts tag 1's store short after its first burst, while tag 0's beats flow
    reset_monitor();
    mismatches = 0;
    announce('h34, 1, 40);
    announce('h30, 0, 24);
    issue(0, 16);
    @(negedge clk);
    cmd_abort_valid = 1'b1;
    cmd_abort_tag = 1'b1;
    tag_stop[1] = 1'b1;
    @(negedge clk);
    cmd_abort_valid = 1'b0;
    issue_store(1, 24);
    drain_beats();
    dma_abort_done = 1'b1;
    tag_stop[1] = 1'b0;
    @(negedge clk);
    dma_abort_done = 1'b0;
    report('h30, 0, 24);
    expect_store("watchdog abort of tag 1 while tag 0 stores", 8'h00, 0);

    // A store announced while its tag is stopped is dropped, and the status write still counts
    // The status write is issued in the cycle before its announcement, as mld_cmd announces it
    // after the handshake.
    reset_monitor();
    mismatches = 0;
    tag_stop[0] = 1'b1;
    announce('h38, 0, 8);
    w_hold = 1;
    issue(0, 1, 1'b1);
    announce(int'(MLD_SAF_STATUS_ID), 0, 1);
    w_hold = 0;
    drain_beats();
    w_random_ready = 0;
    abort_tag(0, 3);
    w_random_ready = 1;
    announce('h30, 0, 17);
    issue_store(2, 17);
    drain_beats();
    report('h30, 0, 17);
    expect_store("status write of a stopped tag, then a new store", 8'h00, 0);

    // A status write of a running job leaves on its beat and takes no store burst
    reset_monitor();
    mismatches = 0;
    w_hold = 1;
    issue(0, 1, 1'b1);
    announce(int'(MLD_SAF_STATUS_ID), 1, 1);
    w_hold = 0;
    drain_beats();
    announce('h34, 0, 20);
    issue_store(1, 20);
    drain_beats();
    report('h34, 0, 20);
    expect_store("status write of a running job, then a store", 8'h00, 0);

    // The beats of a stopped tag's open bursts still count into their own store
    reset_monitor();
    mismatches = 0;
    announce('h30, 0, 32);
    announce('h30, 1, 16);
    w_random_ready = 0;
    issue(0, 16);
    issue(0, 16);
    tag_stop[0] = 1'b1;
    issue(1, 16);
    drain_beats();
    w_random_ready = 1;
    report('h30, 0, 32, 1'b1);
    report('h30, 1, 16);
    abort_tag(0, 2);
    expect_store("open bursts of a stopped tag", 8'h00, 0);

    // A beat-count fault of tag 1 is still caught while tag 0 is halted
    reset_monitor();
    mismatches = 0;
    announce('h30, 0, 48);
    announce('h30, 1, 31);
    issue(0, 16);
    tag_stop[0] = 1'b1;
    issue_store(1, 31);
    drain_beats();
    report('h30, 0, 16, 1'b1);
    report('h30, 1, 32);
    abort_tag(0, 2);
    expect_store("tag 1 reports a beat it did not send", 8'h10, 1);
    if (mismatch_tag !== 1'b1) fail("store count mismatch not reported for tag 1");

    // A skipped burst reported as sent is caught
    reset_monitor();
    mismatches = 0;
    announce('h34, 1, 32);
    issue(2, 16);
    drain_beats();
    report('h34, 1, 32);
    expect_store("burst skipped but reported", 8'h10, 1);

    // A W beat dropped from a burst that mld_dma reports as sent leaves its store short
    reset_monitor();
    mismatches = 0;
    announce('h30, 0, 8);
    announce('h34, 0, 8);
    issue(0, 8, 1'b0, 7);
    issue(1, 8);
    drain_beats();
    report('h30, 0, 8);
    report('h34, 0, 8);
    expect_store("W beat dropped from a burst", 8'h10, 1);

    // A duplicated W beat runs past the end of its burst
    reset_monitor();
    mismatches = 0;
    announce('h30, 1, 8);
    issue(0, 8, 1'b0, 9);
    drain_beats();
    expect_store("W beat duplicated in a burst", 8'h11, 0);

    // A burst beyond the announced beats belongs to no store
    reset_monitor();
    mismatches = 0;
    announce('h30, 0, 8);
    issue(0, 8);
    issue(0, 4);
    drain_beats();
    expect_store("burst past the announced beats", 8'h11, 0);

    // A burst of another transfer slot inside one store is misrouted
    reset_monitor();
    mismatches = 0;
    announce('h30, 0, 32);
    issue(0, 16);
    issue(3, 16);
    drain_beats();
    expect_store("burst from another transfer slot", 8'h11, 0);

    // A scrubber alarm is non-fatal with its own cause
    reset_monitor();
    spm_scrub_alarm = 1'b1;
    @(negedge clk);
    spm_scrub_alarm = 1'b0;
    repeat (3) @(negedge clk);
    if (alarm_fatal || !alarm_nonfatal || alarm_nonfatal_n || alarm_cause != MLD_SAF_CAUSE_SCRUB)
      fail($sformatf("scrubber alarm: fatal %0d, non-fatal %0d, cause %h", alarm_fatal, alarm_nonfatal,
                     alarm_cause));
    if (mask_all != (MLD_SAF_MASK_W'(1) << MLD_SAF_EV_SCRUB))
      fail($sformatf("scrubber alarm: mask %h", mask_all));
    $display("[saf] scrubber alarm: non-fatal %0d, cause %h, mask %h", alarm_nonfatal, alarm_cause,
             mask_all);

    // An abort drained on the last allowed cycle raises nothing
    reset_monitor();
    @(negedge clk);
    cmd_abort_valid = 1'b1;
    @(negedge clk);
    cmd_abort_valid = 1'b0;
    repeat (4095) @(negedge clk);
    dma_abort_done = 1'b1;
    @(negedge clk);
    dma_abort_done = 1'b0;
    repeat (5) @(negedge clk);
    if (alarm_fatal) fail("abort drained within the bound raised an alarm");
    $display("[saf] abort drained 4096 cycles after the request: fatal %0d", alarm_fatal);

    // An abort that never drains is fatal on the cycle after the bound
    @(negedge clk);
    cmd_abort_valid = 1'b1;
    @(negedge clk);
    cmd_abort_valid = 1'b0;
    begin
      automatic int waited = 1;
      while (!alarm_fatal && waited < 5000) begin
        @(negedge clk);
        waited++;
      end
      if (waited != 4097 + 1)
        fail($sformatf("undrained abort raised the alarm after %0d cycles", waited));
      expect_fatal("undrained abort", MLD_SAF_CAUSE_DRAIN, MLD_SAF_EV_DRAIN);
      $display("[saf] undrained abort: alarm %0d cycles after the request", waited);
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
