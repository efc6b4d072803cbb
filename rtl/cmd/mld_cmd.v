// Command unit

module mld_cmd (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    irq,
    cmd_xf_valid,
    dma_xf_ready,
    cmd_xf,
    dma_xf_done_valid,
    dma_xf_done_id,
    dma_xf_done_tag,
    dma_xf_done_dir,
    dma_xf_done_err,
    dma_xf_done_addr,
    cmd_win_base,
    cmd_win_limit,
    cmd_abort_valid,
    cmd_abort_tag,
    dma_abort_done,
    cmd_dsc_req_valid,
    dma_dsc_req_ready,
    cmd_dsc_req_addr,
    dma_dsc_rsp_valid,
    dma_dsc_rsp_data,
    dma_dsc_rsp_last,
    dma_dsc_rsp_err,
    cmd_sts_req_valid,
    dma_sts_req_ready,
    cmd_sts_req_addr,
    cmd_sts_req_data,
    cmd_sts_req_strb,
    dma_sts_done_valid,
    dma_sts_done_err,
    cmd_tile_valid,
    rcv_tile_ready,
    cmd_tile,
    cmd_a_slices,
    cmd_b_slices,
    cmd_vcfg,
    cmd_ccfg,
    rcv_rel_valid,
    cmd_rel_ready,
    rcv_rel_tag,
    rcv_rel_id,
    rcv_rel_class,
    rcv_fatal,
    rcv_job_err_valid,
    rcv_job_err_tag,
    rcv_job_err_code,
    rcv_job_err_addr,
    cmd_fmap_we,
    cmd_fmap_wdata,
    rcv_fmap,
    rcv_cnt_retry,
    rcv_cnt_transient,
    rcv_cnt_repair,
    rcv_cnt_retry_tag,
    rcv_cnt_transient_tag,
    rcv_cnt_repair_tag,
    rcv_fatal_lane,
    rcv_fatal_lane_tag,
    spm_scrub_dbe_valid,
    spm_scrub_dbe_addr,
    chk_kappa,
    chk_nterm,
    spm_ecc_corr,
    spm_ecc_corr_job,
    acc_ecc_corr,
    acc_ecc_corr_tag,
    cmd_st_exp_valid,
    cmd_st_exp_beats,
    cmd_st_exp_id,
    cmd_st_exp_tag,
    saf_st_mismatch_valid,
    saf_st_mismatch_tag,
    saf_cause,
    saf_cause_hi,
    saf_fatal,
    saf_nonfatal,
    cmd_job_active,
    cmd_job_state,
    cmd_job_tap,
    cmd_abort_valid_dup,
    cmd_sts_req_valid_dup,
    cmd_dsc_req_valid_dup,
    cmd_tile_valid_dup,
    cmd_xf_valid_dup,
    cmd_st_exp_valid_dup,
    cmd_sts_base,
    cmd_sts_live,
    cmd_issue_tap,
    cmd_issue_state
);

  parameter ROWS = 32;
  parameter DCOLS = 32;
  parameter SPM_KIB = 512;
  parameter AW = 40;

  // The includes hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mld_defs.vh"
  `include "mld_cmd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PCOLS = DCOLS + 3;
  localparam ECC_W = $clog2(DCOLS + 4);

  input clk;
  input rst_n;
  input s_axil_awvalid;
  output s_axil_awready;
  input [11:0] s_axil_awaddr;
  // Protection attributes do not change any access
  /* verilator lint_off UNUSEDSIGNAL */
  input [2:0] s_axil_awprot;
  /* verilator lint_on UNUSEDSIGNAL */
  input s_axil_wvalid;
  output s_axil_wready;
  input [31:0] s_axil_wdata;
  input [3:0] s_axil_wstrb;
  output s_axil_bvalid;
  input s_axil_bready;
  output [1:0] s_axil_bresp;
  input s_axil_arvalid;
  output s_axil_arready;
  input [11:0] s_axil_araddr;
  // Protection attributes do not change any access
  /* verilator lint_off UNUSEDSIGNAL */
  input [2:0] s_axil_arprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output s_axil_rvalid;
  input s_axil_rready;
  output [31:0] s_axil_rdata;
  output [1:0] s_axil_rresp;
  output irq;
  output cmd_xf_valid;
  input dma_xf_ready;
  output [MLD_XF_W-1:0] cmd_xf;
  input dma_xf_done_valid;
  input [5:0] dma_xf_done_id;
  input dma_xf_done_tag;
  input dma_xf_done_dir;
  input [7:0] dma_xf_done_err;
  input [AW-1:0] dma_xf_done_addr;
  output [2*AW-1:0] cmd_win_base;
  output [2*AW-1:0] cmd_win_limit;
  output cmd_abort_valid;
  output cmd_abort_tag;
  input dma_abort_done;
  output cmd_dsc_req_valid;
  input dma_dsc_req_ready;
  output [AW-1:0] cmd_dsc_req_addr;
  input dma_dsc_rsp_valid;
  input [255:0] dma_dsc_rsp_data;
  input dma_dsc_rsp_last;
  input [7:0] dma_dsc_rsp_err;
  output cmd_sts_req_valid;
  input dma_sts_req_ready;
  output [AW-1:0] cmd_sts_req_addr;
  output [255:0] cmd_sts_req_data;
  output [31:0] cmd_sts_req_strb;
  input dma_sts_done_valid;
  input [7:0] dma_sts_done_err;
  output cmd_tile_valid;
  input rcv_tile_ready;
  output [MLD_TC_W-1:0] cmd_tile;
  output [4*8-1:0] cmd_a_slices;
  output [8*8-1:0] cmd_b_slices;
  output [2*MLD_VCFG_W-1:0] cmd_vcfg;
  output [2*MLD_CCFG_W-1:0] cmd_ccfg;
  input rcv_rel_valid;
  output cmd_rel_ready;
  input rcv_rel_tag;
  input [MLD_TC_ID_W-1:0] rcv_rel_id;
  input [MLD_VC_W-1:0] rcv_rel_class;
  input rcv_fatal;
  input rcv_job_err_valid;
  input rcv_job_err_tag;
  input [7:0] rcv_job_err_code;
  input [AW-1:0] rcv_job_err_addr;
  output cmd_fmap_we;
  output [PCOLS-1:0] cmd_fmap_wdata;
  input [PCOLS-1:0] rcv_fmap;
  input rcv_cnt_retry;
  input rcv_cnt_transient;
  input rcv_cnt_repair;
  input rcv_cnt_retry_tag;
  input rcv_cnt_transient_tag;
  input rcv_cnt_repair_tag;
  input [7:0] rcv_fatal_lane;
  input rcv_fatal_lane_tag;
  input spm_scrub_dbe_valid;
  input [MLD_SCRUB_ADDR_W-1:0] spm_scrub_dbe_addr;
  input [31:0] chk_kappa;
  input [31:0] chk_nterm;
  input [3:0] spm_ecc_corr;
  input [7:0] spm_ecc_corr_job;
  input [ECC_W-1:0] acc_ecc_corr;
  input acc_ecc_corr_tag;
  output cmd_st_exp_valid;
  output [15:0] cmd_st_exp_beats;
  output [5:0] cmd_st_exp_id;
  output cmd_st_exp_tag;
  input saf_st_mismatch_valid;
  input saf_st_mismatch_tag;
  input [31:0] saf_cause;
  input [31:0] saf_cause_hi;
  input saf_fatal;
  input saf_nonfatal;
  output [1:0] cmd_job_active;
  output [7:0] cmd_job_state;
  output [3*AW+MLD_JR_W+MLD_VC_W+130:0] cmd_job_tap;
  output cmd_abort_valid_dup;
  output cmd_sts_req_valid_dup;
  output cmd_dsc_req_valid_dup;
  output cmd_tile_valid_dup;
  output cmd_xf_valid_dup;
  output cmd_st_exp_valid_dup;
  output [2*AW-1:0] cmd_sts_base;
  output [1:0] cmd_sts_live;
  output [MLD_ISSUE_TAP_W-1:0] cmd_issue_tap;
  output [MLD_ISSUE_STATE_W-1:0] cmd_issue_state;

  wire reg_enable;
  wire [AW-1:0] reg_ring_base;
  wire [15:0] reg_ring_size;
  wire [15:0] reg_ring_head;
  wire [31:0] reg_wdog_default;
  wire [15:0] job_ring_tail;
  wire job_busy;
  wire [1:0] job_count;
  wire job_fatal;
  wire job_end_valid;
  wire [7:0] job_end_code;
  wire [AW-1:0] job_end_addr;
  wire [15:0] job_end_index;
  wire job_end_irq;
  wire fet_start;
  wire [AW-1:0] fet_addr;
  wire fet_busy;
  wire fet_done;
  wire [MLD_DSC_W-1:0] fet_dsc;
  wire fet_crc_ok;
  wire fet_err;
  wire val_done;
  wire [7:0] val_code;
  wire [MLD_JR_W-1:0] val_job;
  wire plan_start;
  wire plan_tag;
  wire plan_busy;
  wire [1:0] plan_done;
  wire [1:0] plan_quiet;
  wire [1:0] plan_xf_hold;
  wire [1:0] plan_tile_hold;
  wire ann_full;
  wire job_sts_claim;
  wire sts_tag;
  wire [1:0] plan_abort;
  wire [1:0] plan_clear;
  wire plan_fatal;
  wire [MLD_JR_W-1:0] job_rec0;
  wire [MLD_JR_W-1:0] job_rec1;
  wire [255:0] job_sts_data;

  // Count released tiles on the handshake
  wire rel_fire = rcv_rel_valid && cmd_rel_ready;

  // Count corrected words in this cycle
  // spm_ecc_corr is already a count of corrected lanes, not one flag per lane.
  wire [7:0] ecc_count = {{(8 - ECC_W) {1'b0}}, acc_ecc_corr} + {4'd0, spm_ecc_corr};

  // Send job windows to the DMA checks
  assign cmd_win_base  = {job_rec1[MLD_JR_WB_LSB+:AW], job_rec0[MLD_JR_WB_LSB+:AW]};
  assign cmd_win_limit = {job_rec1[MLD_JR_WL_LSB+:AW], job_rec0[MLD_JR_WL_LSB+:AW]};

  // Count events of each job by their own tags
  reg [31:0] job_retries[0:1];
  reg [7:0] job_transients[0:1];
  reg [7:0] job_repairs[0:1];
  reg [31:0] job_ecc[0:1];
  reg [MLD_LANE_W-1:0] job_lane[0:1];
  reg job_lane_valid[0:1];
  reg [7:0] lane_seen;
  wire [7:0] acc_ecc_wide = {{(8 - ECC_W) {1'b0}}, acc_ecc_corr};
  wire lane_new = rcv_fatal_lane != MLD_NO_LANE && rcv_fatal_lane != lane_seen;

  // Give a failed window tile's lane to its own job
  wire lane_tag = rcv_fatal_lane_tag;

  integer slot;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot = 0; slot < 2; slot = slot + 1) begin
        job_retries[slot] <= 32'd0;
        job_transients[slot] <= 8'd0;
        job_repairs[slot] <= 8'd0;
        job_ecc[slot] <= 32'd0;
        job_lane[slot] <= {MLD_LANE_W{1'b0}};
        job_lane_valid[slot] <= 1'b0;
      end
      lane_seen <= MLD_NO_LANE;
    end else begin
      lane_seen <= rcv_fatal_lane;
      for (slot = 0; slot < 2; slot = slot + 1) begin
        if ((plan_start && plan_tag == slot[0]) || plan_clear[slot]) begin
          job_retries[slot] <= 32'd0;
          job_transients[slot] <= 8'd0;
          job_repairs[slot] <= 8'd0;
          job_ecc[slot] <= 32'd0;
          job_lane[slot] <= {MLD_LANE_W{1'b0}};
          job_lane_valid[slot] <= 1'b0;
        end else if (cmd_job_active[slot]) begin
          if (rcv_cnt_retry && rcv_cnt_retry_tag == slot[0])
            job_retries[slot] <= job_retries[slot] + 32'd1;

          // Saturate the two byte fields of word 3
          if (rcv_cnt_transient && rcv_cnt_transient_tag == slot[0] && job_transients[slot] != 8'hFF)
            job_transients[slot] <= job_transients[slot] + 8'd1;
          if (rcv_cnt_repair && rcv_cnt_repair_tag == slot[0] && job_repairs[slot] != 8'hFF)
            job_repairs[slot] <= job_repairs[slot] + 8'd1;

          job_ecc[slot] <= job_ecc[slot] + {28'd0, spm_ecc_corr_job[slot*4+:4]} +
              ((acc_ecc_corr_tag == slot[0]) ? {24'd0, acc_ecc_wide} : 32'd0);
          if (lane_new && lane_tag == slot[0]) begin
            job_lane[slot] <= rcv_fatal_lane[MLD_LANE_W-1:0];
            job_lane_valid[slot] <= 1'b1;
          end
        end
      end
    end
  end

  // Take the counts into the status record in the cycle the job sequencer takes the rest
  reg [31:0] sts_retries;
  reg [31:0] sts_ecc;
  reg [23:0] sts_word3;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_retries <= 32'd0;
      sts_ecc <= 32'd0;
      sts_word3 <= 24'd0;
    end else if (job_sts_claim) begin
      sts_retries <= job_retries[sts_tag];
      sts_ecc <= job_ecc[sts_tag];
      sts_word3 <= {
        job_lane_valid[sts_tag],
        1'b0,
        job_lane[sts_tag],
        job_repairs[sts_tag],
        job_transients[sts_tag]
      };
    end
  end

  // Merge the counts with the sequencer's words
  // The sequencer leaves words 5 and 7 and bits 31:8 of word 3 at zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [255:0] job_sts_words = job_sts_data;
  /* verilator lint_on UNUSEDSIGNAL */
  assign cmd_sts_req_data = {
    sts_ecc,
    job_sts_words[223:192],
    sts_retries,
    job_sts_words[159:128],
    sts_word3,
    job_sts_words[103:0]
  };

  // Send the status record addresses of jobs at their status step to the DMA check
  assign cmd_sts_base  = {job_rec1[MLD_JR_S_LSB+:AW], job_rec0[MLD_JR_S_LSB+:AW]};
  assign cmd_sts_live  = {cmd_job_state[5:3] == MLD_JS_STATUS, cmd_job_state[2:0] == MLD_JS_STATUS};

  mld_cmd_regs #(
      .ROWS(ROWS),
      .DCOLS(DCOLS),
      .SPM_KIB(SPM_KIB),
      .AW(AW)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .irq(irq),
      .reg_enable(reg_enable),
      .reg_ring_base(reg_ring_base),
      .reg_ring_size(reg_ring_size),
      .reg_ring_head(reg_ring_head),
      .reg_wdog_default(reg_wdog_default),
      .job_ring_tail(job_ring_tail),
      .job_busy(job_busy),
      .job_count(job_count),
      .job_fatal(job_fatal),
      .job_end_valid(job_end_valid),
      .job_end_code(job_end_code),
      .job_end_addr(job_end_addr),
      .job_end_index(job_end_index),
      .job_end_irq(job_end_irq),
      .cmd_fmap_we(cmd_fmap_we),
      .cmd_fmap_wdata(cmd_fmap_wdata),
      .rcv_fmap(rcv_fmap),
      .rel_valid(rel_fire),
      .rel_class(rcv_rel_class),
      .rcv_cnt_retry(rcv_cnt_retry),
      .rcv_cnt_transient(rcv_cnt_transient),
      .rcv_cnt_repair(rcv_cnt_repair),
      .rcv_fatal_lane(rcv_fatal_lane),
      .spm_scrub_dbe_valid(spm_scrub_dbe_valid),
      .spm_scrub_dbe_addr(spm_scrub_dbe_addr),
      .chk_kappa(chk_kappa),
      .chk_nterm(chk_nterm),
      .spm_ecc_corr(spm_ecc_corr),
      .acc_ecc_corr(acc_ecc_corr),
      .saf_cause(saf_cause),
      .saf_cause_hi(saf_cause_hi),
      .saf_fatal(saf_fatal),
      .saf_nonfatal(saf_nonfatal)
  );

  mld_cmd_fetch #(
      .AW(AW)
  ) u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .fet_start(fet_start),
      .fet_addr(fet_addr),
      .fet_busy(fet_busy),
      .cmd_dsc_req_valid(cmd_dsc_req_valid),
      .dma_dsc_req_ready(dma_dsc_req_ready),
      .cmd_dsc_req_addr(cmd_dsc_req_addr),
      .dma_dsc_rsp_valid(dma_dsc_rsp_valid),
      .dma_dsc_rsp_data(dma_dsc_rsp_data),
      .dma_dsc_rsp_last(dma_dsc_rsp_last),
      .dma_dsc_rsp_err(dma_dsc_rsp_err),
      .fet_done(fet_done),
      .fet_dsc(fet_dsc),
      .fet_crc_ok(fet_crc_ok),
      .fet_err(fet_err),
      .cmd_dsc_req_valid_dup(cmd_dsc_req_valid_dup)
  );

  mld_cmd_val #(
      .DCOLS  (DCOLS),
      .SPM_KIB(SPM_KIB)
  ) u_val (
      .clk(clk),
      .rst_n(rst_n),
      .val_start(fet_done),
      .val_dsc(fet_dsc),
      .val_crc_ok(fet_crc_ok),
      .val_fetch_err(fet_err),
      .val_done(val_done),
      .val_code(val_code),
      .val_job(val_job)
  );

  mld_cmd_job #(
      .ROWS(ROWS),
      .AW  (AW)
  ) u_job (
      .clk(clk),
      .rst_n(rst_n),
      .reg_enable(reg_enable),
      .reg_ring_base(reg_ring_base),
      .reg_ring_size(reg_ring_size),
      .reg_ring_head(reg_ring_head),
      .reg_wdog_default(reg_wdog_default),
      .fet_start(fet_start),
      .fet_addr(fet_addr),
      .fet_busy(fet_busy),
      .val_done(val_done),
      .val_code(val_code),
      .val_job(val_job),
      .plan_start(plan_start),
      .plan_tag(plan_tag),
      .plan_busy(plan_busy),
      .plan_done(plan_done),
      .plan_quiet(plan_quiet),
      .plan_xf_hold(plan_xf_hold),
      .plan_tile_hold(plan_tile_hold),
      .plan_abort(plan_abort),
      .plan_clear(plan_clear),
      .plan_fatal(plan_fatal),
      .dma_xf_done_valid(dma_xf_done_valid),
      .dma_xf_done_tag(dma_xf_done_tag),
      .dma_xf_done_err(dma_xf_done_err),
      .dma_xf_done_addr(dma_xf_done_addr),
      .rcv_job_err_valid(rcv_job_err_valid),
      .rcv_job_err_tag(rcv_job_err_tag),
      .rcv_job_err_code(rcv_job_err_code),
      .rcv_job_err_addr(rcv_job_err_addr),
      .saf_st_mismatch_valid(saf_st_mismatch_valid),
      .saf_st_mismatch_tag(saf_st_mismatch_tag),
      .rcv_fatal(rcv_fatal),
      .saf_fatal(saf_fatal),
      .rel_valid(rel_fire),
      .rel_tag(rcv_rel_tag),
      .rel_class(rcv_rel_class),
      .rcv_cnt_retry(rcv_cnt_retry),
      .ecc_count(ecc_count),
      .cmd_abort_valid(cmd_abort_valid),
      .cmd_abort_tag(cmd_abort_tag),
      .dma_abort_done(dma_abort_done),
      .ann_full(ann_full),
      .job_sts_claim(job_sts_claim),
      .sts_tag(sts_tag),
      .cmd_sts_req_valid(cmd_sts_req_valid),
      .dma_sts_req_ready(dma_sts_req_ready),
      .cmd_sts_req_addr(cmd_sts_req_addr),
      .cmd_sts_req_data(job_sts_data),
      .cmd_sts_req_strb(cmd_sts_req_strb),
      .dma_sts_done_valid(dma_sts_done_valid),
      .dma_sts_done_err(dma_sts_done_err),
      .job_rec0(job_rec0),
      .job_rec1(job_rec1),
      .job_ring_tail(job_ring_tail),
      .job_busy(job_busy),
      .job_count(job_count),
      .job_fatal(job_fatal),
      .job_end_valid(job_end_valid),
      .job_end_code(job_end_code),
      .job_end_addr(job_end_addr),
      .job_end_index(job_end_index),
      .job_end_irq(job_end_irq),
      .cmd_job_active(cmd_job_active),
      .cmd_job_state(cmd_job_state),
      .cmd_abort_valid_dup(cmd_abort_valid_dup),
      .cmd_sts_req_valid_dup(cmd_sts_req_valid_dup)
  );

  mld_cmd_plan #(
      .ROWS(ROWS),
      .DCOLS(DCOLS),
      .SPM_KIB(SPM_KIB)
  ) u_plan (
      .clk(clk),
      .rst_n(rst_n),
      .plan_start(plan_start),
      .plan_tag(plan_tag),
      .job_rec0(job_rec0),
      .job_rec1(job_rec1),
      .plan_abort(plan_abort),
      .plan_clear(plan_clear),
      .plan_fatal(plan_fatal),
      .plan_busy(plan_busy),
      .plan_done(plan_done),
      .plan_quiet(plan_quiet),
      .plan_xf_hold(plan_xf_hold),
      .plan_tile_hold(plan_tile_hold),
      .rcv_fmap(rcv_fmap),
      .cmd_xf_valid(cmd_xf_valid),
      .dma_xf_ready(dma_xf_ready),
      .cmd_xf(cmd_xf),
      .dma_xf_done_valid(dma_xf_done_valid),
      .dma_xf_done_id(dma_xf_done_id),
      .dma_xf_done_tag(dma_xf_done_tag),
      .dma_xf_done_dir(dma_xf_done_dir),
      .cmd_tile_valid(cmd_tile_valid),
      .rcv_tile_ready(rcv_tile_ready),
      .cmd_tile(cmd_tile),
      .cmd_a_slices(cmd_a_slices),
      .cmd_b_slices(cmd_b_slices),
      .cmd_vcfg(cmd_vcfg),
      .cmd_ccfg(cmd_ccfg),
      .rcv_rel_valid(rcv_rel_valid),
      .cmd_rel_ready(cmd_rel_ready),
      .rcv_rel_tag(rcv_rel_tag),
      .rcv_rel_id(rcv_rel_id),
      .sts_fire(cmd_sts_req_valid && dma_sts_req_ready),
      .sts_hold(cmd_sts_req_valid || job_sts_claim),
      .sts_tag(sts_tag),
      .sts_done(dma_sts_done_valid),
      .abort_done(dma_abort_done),
      .abort_tag(cmd_abort_tag),
      .ann_full(ann_full),
      .cmd_st_exp_valid(cmd_st_exp_valid),
      .cmd_st_exp_beats(cmd_st_exp_beats),
      .cmd_st_exp_id(cmd_st_exp_id),
      .cmd_st_exp_tag(cmd_st_exp_tag),
      .cmd_tile_valid_dup(cmd_tile_valid_dup),
      .cmd_xf_valid_dup(cmd_xf_valid_dup),
      .cmd_st_exp_valid_dup(cmd_st_exp_valid_dup),
      .cmd_issue_tap(cmd_issue_tap),
      .cmd_issue_state(cmd_issue_state)
  );

  // Job sequencer inputs for the mld_saf shadow
  assign cmd_job_tap = {
    reg_enable,
    reg_ring_base,
    reg_ring_size,
    reg_ring_head,
    reg_wdog_default,
    fet_busy,
    val_done,
    val_code,
    val_job,
    plan_busy,
    plan_done,
    plan_quiet,
    plan_xf_hold,
    plan_tile_hold,
    dma_xf_done_valid,
    dma_xf_done_tag,
    dma_xf_done_err,
    dma_xf_done_addr,
    rcv_job_err_valid,
    rcv_job_err_tag,
    rcv_job_err_code,
    rcv_job_err_addr,
    saf_st_mismatch_valid,
    saf_st_mismatch_tag,
    rcv_fatal,
    saf_fatal,
    rel_fire,
    rcv_rel_tag,
    rcv_rel_class,
    rcv_cnt_retry,
    ecc_count,
    dma_abort_done,
    ann_full,
    dma_sts_req_ready,
    dma_sts_done_valid,
    dma_sts_done_err
  };

endmodule
