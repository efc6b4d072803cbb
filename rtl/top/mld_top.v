// Malindang-NPU top level

module mld_top (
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
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    irq,
    alarm_fatal,
    alarm_fatal_n,
    alarm_nonfatal,
    alarm_nonfatal_n,
    alarm_cause
);

  parameter ROWS = 32;
  parameter DCOLS = 32;
  parameter SPM_KIB = 512;
  parameter AW = 40;

  localparam L = 3;

  // Take the state widths from the unit include files, which hold more than the top uses
  /* verilator lint_off UNUSEDPARAM */
  `include "mld_defs.vh"
  `include "mld_feed_defs.vh"
  `include "mld_dma_defs.vh"
  `include "mld_rcv_defs.vh"
  `include "mld_cmd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  localparam PCOLS = DCOLS + 3;
  localparam SPA = $clog2(SPM_KIB * 1024);
  localparam ROW_W = $clog2(ROWS);
  localparam ECC_W = $clog2(PCOLS + 1);
  localparam ST_W = 8;
  localparam DMA_REC_W = SPA + 1 + 1 + 8 + 1 + MLD_DMA_RUN_BEAT_W + MLD_DMA_SLOT_W + MLD_DMA_LEN_W + AW;
  localparam DMA_WJOB_W = 1 + 1 + 1 + 8 + 1 + MLD_DMA_RUN_BEAT_W + MLD_DMA_SLOT_W + MLD_DMA_LEN_W;

  input clk;
  input rst_n;

  input s_axil_awvalid;
  output s_axil_awready;
  input [11:0] s_axil_awaddr;
  input [2:0] s_axil_awprot;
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
  input [2:0] s_axil_arprot;
  output s_axil_rvalid;
  input s_axil_rready;
  output [31:0] s_axil_rdata;
  output [1:0] s_axil_rresp;

  output m_axi_awvalid;
  input m_axi_awready;
  output [3:0] m_axi_awid;
  output [AW-1:0] m_axi_awaddr;
  output [7:0] m_axi_awlen;
  output [2:0] m_axi_awsize;
  output [1:0] m_axi_awburst;
  output [3:0] m_axi_awcache;
  output [2:0] m_axi_awprot;
  output m_axi_wvalid;
  input m_axi_wready;
  output [255:0] m_axi_wdata;
  output [31:0] m_axi_wstrb;
  output m_axi_wlast;
  input m_axi_bvalid;
  output m_axi_bready;
  input [3:0] m_axi_bid;
  input [1:0] m_axi_bresp;
  output m_axi_arvalid;
  input m_axi_arready;
  output [3:0] m_axi_arid;
  output [AW-1:0] m_axi_araddr;
  output [7:0] m_axi_arlen;
  output [2:0] m_axi_arsize;
  output [1:0] m_axi_arburst;
  output [3:0] m_axi_arcache;
  output [2:0] m_axi_arprot;
  input m_axi_rvalid;
  output m_axi_rready;
  input [3:0] m_axi_rid;
  input [255:0] m_axi_rdata;
  input [1:0] m_axi_rresp;
  input m_axi_rlast;

  output irq;
  output alarm_fatal;
  output alarm_fatal_n;
  output alarm_nonfatal;
  output alarm_nonfatal_n;
  output [7:0] alarm_cause;

  // Reset synchronizer
  wire rst_n_sync;

  mld_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(rst_n_sync)
  );

  // mld_cmd outputs
  wire cmd_xf_valid;
  wire [MLD_XF_W-1:0] cmd_xf;
  wire [2*AW-1:0] cmd_win_base;
  wire [2*AW-1:0] cmd_win_limit;
  wire cmd_abort_valid;
  wire cmd_abort_tag;
  wire cmd_dsc_req_valid;
  wire [AW-1:0] cmd_dsc_req_addr;
  wire cmd_sts_req_valid;
  wire [AW-1:0] cmd_sts_req_addr;
  wire [255:0] cmd_sts_req_data;
  wire [31:0] cmd_sts_req_strb;
  wire cmd_tile_valid;
  wire [MLD_TC_W-1:0] cmd_tile;
  wire [4*8-1:0] cmd_a_slices;
  wire [8*8-1:0] cmd_b_slices;
  wire [2*MLD_VCFG_W-1:0] cmd_vcfg;
  wire cmd_rel_ready;
  wire cmd_fmap_we;
  wire [PCOLS-1:0] cmd_fmap_wdata;
  wire cmd_st_exp_valid;
  wire [15:0] cmd_st_exp_beats;
  wire [5:0] cmd_st_exp_id;
  wire cmd_st_exp_tag;
  wire [ST_W-1:0] cmd_job_state;
  wire [1:0] cmd_job_active;

  // mld_dma outputs
  wire dma_xf_ready;
  wire dma_xf_done_valid;
  wire [5:0] dma_xf_done_id;
  wire dma_xf_done_tag;
  wire dma_xf_done_dir;
  wire [7:0] dma_xf_done_err;
  wire [AW-1:0] dma_xf_done_addr;
  wire dma_abort_done;
  wire dma_dsc_req_ready;
  wire dma_dsc_rsp_valid;
  wire [255:0] dma_dsc_rsp_data;
  wire dma_dsc_rsp_last;
  wire [7:0] dma_dsc_rsp_err;
  wire dma_sts_req_ready;
  wire dma_sts_done_valid;
  wire [7:0] dma_sts_done_err;
  wire dma_st_beats_valid;
  wire [15:0] dma_st_beats;
  wire [5:0] dma_st_id;
  wire dma_st_tag;
  wire dma_st_err = dma_xf_done_err != MLD_ERR_NONE;
  wire dma_spm_req_valid;
  wire dma_spm_req_write;
  wire [SPA-1:0] dma_spm_req_addr;
  wire [255:0] dma_spm_req_wdata;
  wire [7:0] dma_spm_req_wmask;
  wire [MLD_DMA_RD_STATE_W-1:0] dma_rd_state;
  wire [MLD_DMA_WR_STATE_W-1:0] dma_wr_state;

  // mld_spm outputs
  wire spm_dma_req_ready;
  wire spm_dma_rsp_valid;
  wire [255:0] spm_dma_rsp_data;
  wire [7:0] spm_dma_rsp_poison;
  wire spm_act_req_ready;
  wire spm_act_rsp_valid;
  wire [511:0] spm_act_rsp_data;
  wire [15:0] spm_act_rsp_poison;
  wire spm_wgt_req_ready;
  wire spm_wgt_rsp_valid;
  wire [511:0] spm_wgt_rsp_data;
  wire [15:0] spm_wgt_rsp_poison;
  wire spm_vrd_req_ready;
  wire spm_vrd_rsp_valid;
  wire [511:0] spm_vrd_rsp_data;
  wire [15:0] spm_vrd_rsp_poison;
  wire spm_vwr_req_ready;
  wire [3:0] spm_ecc_corr;
  wire spm_scrub_dbe_valid;
  wire [SPA-1:0] spm_scrub_dbe_addr;
  wire [MLD_SCRUB_ADDR_W-1:0] scrub_dbe_addr_wide = {{(MLD_SCRUB_ADDR_W - SPA) {1'b0}}, spm_scrub_dbe_addr};

  // mld_feed outputs
  wire feed_iss_ready;
  wire feed_act_req_valid;
  wire [SPA-1:0] feed_act_req_addr;
  wire feed_wgt_req_valid;
  wire [SPA-1:0] feed_wgt_req_addr;
  wire [ROWS*MLD_ACT_W-1:0] feed_act;
  wire feed_row_valid;
  wire [MLD_RT_W-1:0] feed_row_tag;
  wire feed_wld_valid;
  wire [ROW_W-1:0] feed_wld_k;
  wire feed_wld_buf;
  wire feed_wld_int;
  wire [DCOLS*MLD_OP_W-1:0] feed_wld_narrow;
  wire [2*MLD_WOP_W-1:0] feed_wld_wide;
  wire [PCOLS*MLD_SEL_W-1:0] feed_wld_sel;
  wire feed_poison_valid;
  wire [MLD_SLOT_W-1:0] feed_poison_slot;
  wire [SPA-1:0] feed_poison_addr;
  wire [MLD_FEED_ST_W-1:0] feed_seq_state;

  // mld_cse outputs
  wire cse_wsum_valid;
  wire [MLD_SLOT_W-1:0] cse_wsum_slot;
  wire [(DCOLS+2)*32-1:0] cse_wsum;
  wire [(DCOLS+2)*32-1:0] cse_wabs;
  wire cse_nonfinite;

  // mld_pea outputs
  wire pea_res_valid;
  wire pea_res_valid_dup;
  wire [MLD_RT_W-1:0] pea_res_tag;
  wire [PCOLS*32-1:0] pea_res_data;

  // mld_acc outputs
  wire acc_fin_valid;
  wire [MLD_RT_W-1:0] acc_fin_tag;
  wire [PCOLS*32-1:0] acc_fin_data;
  wire [PCOLS-1:0] acc_fin_dbe;
  wire acc_out_valid;
  wire [MLD_RT_W-1:0] acc_out_tag;
  wire [DCOLS*32-1:0] acc_out_data;
  wire [ECC_W-1:0] acc_ecc_corr;
  wire acc_ecc_corr_tag;

  // mld_chk outputs
  wire chk_vrd_valid;
  wire [MLD_SLOT_W-1:0] chk_vrd_slot;
  wire [MLD_VC_W-1:0] chk_vrd_class;
  wire [PCOLS-1:0] chk_vrd_role_fail;
  wire [PCOLS-1:0] chk_vrd_obs_fail;
  wire [PCOLS-1:0] chk_vrd_obs_eval;
  wire [8:0] chk_vrd_first_row;
  wire [15:0] chk_vrd_exc_count;
  wire [31:0] chk_kappa;
  wire [31:0] chk_nterm;
  wire chk_dump_valid;
  wire [MLD_SLOT_W-1:0] chk_dump_slot;
  wire [9:0] chk_dump_index;
  wire [31:0] chk_dump_data;
  wire chk_dump_busy;

  // mld_rcv outputs
  wire rcv_tile_ready;
  wire rcv_iss_valid;
  wire [MLD_SLOT_W-1:0] rcv_iss_slot;
  wire [MLD_TC_W-1:0] rcv_iss_tile;
  wire [PCOLS*MLD_ROLE_W-1:0] rcv_iss_role;
  wire [PCOLS*MLD_SEL_W-1:0] rcv_iss_sel;
  wire [DCOLS*MLD_SEL_W-1:0] rcv_iss_lane;
  wire rcv_rel_valid;
  wire rcv_rel_tag;
  wire [MLD_TC_ID_W-1:0] rcv_rel_id;
  wire [MLD_VC_W-1:0] rcv_rel_class;
  wire rcv_fatal;
  wire rcv_job_err_valid;
  wire rcv_job_err_tag;
  wire [7:0] rcv_job_err_code;
  wire [AW-1:0] rcv_job_err_addr;
  wire [PCOLS-1:0] rcv_fmap;
  wire rcv_cnt_retry;
  wire rcv_cnt_transient;
  wire rcv_cnt_repair;
  wire [7:0] rcv_fatal_lane;
  wire rcv_fatal_lane_tag;
  wire rcv_cnt_retry_tag;
  wire rcv_cnt_transient_tag;
  wire rcv_cnt_repair_tag;
  wire [MLD_RCV_ST_W-1:0] rcv_state;

  // Scrubber routing and per-job corrections
  wire [7:0] spm_ecc_corr_job;
  wire spm_job_err_valid;
  wire spm_job_err_tag;
  wire [SPA-1:0] spm_job_err_addr;
  wire spm_scrub_alarm;

  // Window geometry and the window stream
  wire [2*MLD_CCFG_W-1:0] cmd_ccfg;
  wire feed_win_valid;
  wire vpu_win_ready;
  wire [MLD_SLOT_W-1:0] feed_win_slot;
  wire [MLD_WK_W-1:0] feed_win_kind;
  wire [MLD_WTAP_W-1:0] feed_win_tap;
  wire feed_win_plast;
  wire feed_win_rlast;
  wire feed_win_tlast;
  wire [DCOLS*MLD_WOP_W-1:0] feed_win_data;
  wire [DCOLS-1:0] feed_win_par;
  wire feed_cse_win_valid;
  wire [DCOLS*MLD_OP_W-1:0] feed_cse_win_data;
  wire [MLD_WTAP_W-1:0] feed_cse_win_tap;
  wire [1:0] feed_cse_win_phase;
  wire feed_cse_win_fresh;
  wire feed_cse_win_last;
  wire feed_cse_win_int;
  wire [MLD_WTAP_W-1:0] feed_cse_win_rtap;
  wire feed_cse_win_rabs;
  wire cse_win_ready;
  wire [DCOLS*MLD_WOP_W-1:0] cse_win_sum;
  wire [7:0] vpu_tend_lane;
  wire vpu_tend_dexc;


  // mld_vpu outputs
  wire vpu_credit;
  wire vpu_rd_req_valid;
  wire [SPA-1:0] vpu_rd_req_addr;
  wire vpu_wr_req_valid;
  wire [SPA-1:0] vpu_wr_req_addr;
  wire [511:0] vpu_wr_req_wdata;
  wire [15:0] vpu_wr_req_wmask;
  wire vpu_tend_valid;
  wire [MLD_SLOT_W-1:0] vpu_tend_slot;
  wire vpu_tend_lane_ok;
  wire [15:0] vpu_tend_wcount;
  wire vpu_tend_wacc;
  wire vpu_tend_poison;
  wire vpu_row_valid;
  wire [MLD_SLOT_W-1:0] vpu_row_slot;
  wire [MLD_SLOT_W-1:0] vpu_wr_slot;

  // mld_saf outputs
  wire saf_tcnt_valid;
  wire [MLD_SLOT_W-1:0] saf_tcnt_slot;
  wire saf_tcnt_ok;
  wire saf_st_mismatch_valid;
  wire saf_st_mismatch_tag;
  wire saf_fatal;
  wire saf_nonfatal;
  wire [31:0] saf_cause;
  wire [31:0] saf_cause_hi;

  // Duplicated valids and shadow taps for mld_saf
  wire feed_row_valid_dup;
  wire rcv_iss_valid_dup;
  wire rcv_rel_valid_dup;
  wire acc_fin_valid_dup;
  wire acc_out_valid_dup;
  wire chk_vrd_valid_dup;
  wire vpu_tend_valid_dup;
  wire dma_xf_done_valid_dup;
  wire dma_st_beats_valid_dup;
  wire cmd_abort_valid_dup;
  wire dma_abort_done_dup;
  wire [3*AW+MLD_JR_W+MLD_VC_W+130:0] cmd_job_tap;
  wire [MLD_TC_W+MLD_SLOT_W+2*MLD_CCFG_W+98:0] feed_seq_tap;
  wire [5:0] rcv_fsm_tap;
  wire [2*AW+MLD_DMA_LEN_W+MLD_DMA_ID_W+3:0] dma_ar_tap;
  wire [AW+SPA+2*MLD_DMA_ID_W+MLD_DMA_SLOT_W+274:0] dma_r_tap;
  wire [DMA_REC_W+MLD_DMA_SLOTS+AW+MLD_DMA_ID_W+5:0] dma_aw_tap;
  wire [DMA_WJOB_W+MLD_DMA_SLOTS*MLD_XF_STRB_W+547:0] dma_w_tap;
  wire [AW+2*MLD_DMA_ID_W+MLD_DMA_SLOT_W+4:0] dma_b_tap;
  wire cmd_tile_valid_dup;
  wire cmd_sts_req_valid_dup;
  wire cmd_dsc_req_valid_dup;
  wire feed_win_valid_dup;
  wire feed_wld_valid_dup;
  wire feed_poison_valid_dup;
  wire cse_wsum_valid_dup;
  wire vpu_wr_req_valid_dup;
  wire dma_sts_done_valid_dup;
  wire dma_dsc_rsp_valid_dup;
  wire [MLD_ISSUE_TAP_W-1:0] cmd_issue_tap;
  wire [MLD_ISSUE_STATE_W-1:0] cmd_issue_state;
  wire [MLD_SLOT_TAP_W-1:0] chk_slot_tap;
  wire [MLD_SLOT_STATE_W-1:0] chk_slot_state;
  wire [MLD_TEND_TAP_W-1:0] vpu_tend_tap;
  wire [MLD_TEND_STATE_W-1:0] vpu_tend_state;
  wire dma_spm_req_valid_dup;
  wire feed_act_req_valid_dup;
  wire feed_wgt_req_valid_dup;
  wire vpu_rd_req_valid_dup;
  wire feed_cse_win_valid_dup;
  wire cmd_xf_valid_dup;
  wire cmd_st_exp_valid_dup;
  wire dma_err_valid;
  wire dma_err_valid_dup;
  wire [2*AW-1:0] cmd_sts_base;
  wire [1:0] cmd_sts_live;
  wire [MLD_SLOTS-1:0] rcv_slot_busy;
  wire [MLD_SLOTS-1:0] rcv_slot_tag;
  wire spm_job_err_valid_dup;
  wire rcv_job_err_valid_dup;

  // mld_feed to mld_cse taps
  wire feed_cse_wrow_valid;
  wire [DCOLS*MLD_OP_W-1:0] feed_cse_wrow;
  wire feed_cse_wrow_int;
  wire feed_cse_wrow_first;
  wire feed_cse_wrow_last;
  wire [MLD_SLOT_W-1:0] feed_cse_wrow_slot;
  wire feed_cse_arow_valid;
  wire [ROWS*MLD_OP_W-1:0] feed_cse_arow;
  wire feed_cse_arow_int;
  wire feed_cse_arow_first;
  wire feed_cse_arow_last;
  wire feed_cse_arow_chk;
  wire feed_cse_arow_tend;

  // mld_cse returns to mld_feed
  wire cse_wrow_ready;
  wire cse_wide_valid;
  wire [2*MLD_WOP_W-1:0] cse_wide;
  wire cse_chk_valid;
  wire [MLD_FEED_NCHK*ROWS*MLD_OP_W-1:0] cse_chk_row;

  // Command, registers and planner
  mld_cmd #(
      .ROWS(ROWS),
      .DCOLS(DCOLS),
      .SPM_KIB(SPM_KIB),
      .AW(AW)
  ) u_cmd (
      .clk(clk),
      .rst_n(rst_n_sync),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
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
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .irq(irq),
      .cmd_xf_valid(cmd_xf_valid),
      .dma_xf_ready(dma_xf_ready),
      .cmd_xf(cmd_xf),
      .dma_xf_done_valid(dma_xf_done_valid),
      .dma_xf_done_id(dma_xf_done_id),
      .dma_xf_done_tag(dma_xf_done_tag),
      .dma_xf_done_dir(dma_xf_done_dir),
      .dma_xf_done_err(dma_xf_done_err),
      .dma_xf_done_addr(dma_xf_done_addr),
      .cmd_win_base(cmd_win_base),
      .cmd_win_limit(cmd_win_limit),
      .cmd_abort_valid(cmd_abort_valid),
      .cmd_abort_tag(cmd_abort_tag),
      .dma_abort_done(dma_abort_done),
      .cmd_dsc_req_valid(cmd_dsc_req_valid),
      .dma_dsc_req_ready(dma_dsc_req_ready),
      .cmd_dsc_req_addr(cmd_dsc_req_addr),
      .dma_dsc_rsp_valid(dma_dsc_rsp_valid),
      .dma_dsc_rsp_data(dma_dsc_rsp_data),
      .dma_dsc_rsp_last(dma_dsc_rsp_last),
      .dma_dsc_rsp_err(dma_dsc_rsp_err),
      .cmd_sts_req_valid(cmd_sts_req_valid),
      .dma_sts_req_ready(dma_sts_req_ready),
      .cmd_sts_req_addr(cmd_sts_req_addr),
      .cmd_sts_req_data(cmd_sts_req_data),
      .cmd_sts_req_strb(cmd_sts_req_strb),
      .dma_sts_done_valid(dma_sts_done_valid),
      .dma_sts_done_err(dma_sts_done_err),
      .cmd_tile_valid(cmd_tile_valid),
      .rcv_tile_ready(rcv_tile_ready),
      .cmd_tile(cmd_tile),
      .cmd_a_slices(cmd_a_slices),
      .cmd_b_slices(cmd_b_slices),
      .cmd_ccfg(cmd_ccfg),
      .cmd_vcfg(cmd_vcfg),
      .rcv_rel_valid(rcv_rel_valid),
      .cmd_rel_ready(cmd_rel_ready),
      .rcv_rel_tag(rcv_rel_tag),
      .rcv_rel_id(rcv_rel_id),
      .rcv_rel_class(rcv_rel_class),
      .rcv_fatal(rcv_fatal),
      .rcv_job_err_valid(rcv_job_err_valid),
      .rcv_job_err_tag(rcv_job_err_tag),
      .rcv_job_err_code(rcv_job_err_code),
      .rcv_job_err_addr(rcv_job_err_addr),
      .cmd_fmap_we(cmd_fmap_we),
      .cmd_fmap_wdata(cmd_fmap_wdata),
      .rcv_fmap(rcv_fmap),
      .rcv_cnt_retry(rcv_cnt_retry),
      .rcv_cnt_transient(rcv_cnt_transient),
      .rcv_cnt_repair(rcv_cnt_repair),
      .rcv_cnt_retry_tag(rcv_cnt_retry_tag),
      .rcv_cnt_transient_tag(rcv_cnt_transient_tag),
      .rcv_cnt_repair_tag(rcv_cnt_repair_tag),
      .rcv_fatal_lane(rcv_fatal_lane),
      .rcv_fatal_lane_tag(rcv_fatal_lane_tag),
      .spm_scrub_dbe_valid(spm_scrub_dbe_valid),
      .spm_scrub_dbe_addr(scrub_dbe_addr_wide),
      .chk_kappa(chk_kappa),
      .chk_nterm(chk_nterm),
      .spm_ecc_corr(spm_ecc_corr),
      .spm_ecc_corr_job(spm_ecc_corr_job),
      .acc_ecc_corr(acc_ecc_corr),
      .acc_ecc_corr_tag(acc_ecc_corr_tag),
      .cmd_st_exp_valid(cmd_st_exp_valid),
      .cmd_st_exp_beats(cmd_st_exp_beats),
      .cmd_st_exp_id(cmd_st_exp_id),
      .cmd_st_exp_tag(cmd_st_exp_tag),
      .saf_st_mismatch_valid(saf_st_mismatch_valid),
      .saf_st_mismatch_tag(saf_st_mismatch_tag),
      .saf_cause(saf_cause),
      .saf_cause_hi(saf_cause_hi),
      .saf_fatal(saf_fatal),
      .saf_nonfatal(saf_nonfatal),
      .cmd_job_active(cmd_job_active),
      .cmd_job_state(cmd_job_state),
      .cmd_job_tap(cmd_job_tap),
      .cmd_abort_valid_dup(cmd_abort_valid_dup),
      .cmd_sts_req_valid_dup(cmd_sts_req_valid_dup),
      .cmd_dsc_req_valid_dup(cmd_dsc_req_valid_dup),
      .cmd_tile_valid_dup(cmd_tile_valid_dup),
      .cmd_xf_valid_dup(cmd_xf_valid_dup),
      .cmd_st_exp_valid_dup(cmd_st_exp_valid_dup),
      .cmd_sts_base(cmd_sts_base),
      .cmd_sts_live(cmd_sts_live),
      .cmd_issue_tap(cmd_issue_tap),
      .cmd_issue_state(cmd_issue_state)
  );

  // DMA
  mld_dma #(
      .AW(AW),
      .SPM_KIB(SPM_KIB)
  ) u_dma (
      .clk(clk),
      .rst_n(rst_n_sync),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .cmd_xf_valid(cmd_xf_valid),
      .dma_xf_ready(dma_xf_ready),
      .cmd_xf(cmd_xf),
      .dma_xf_done_valid(dma_xf_done_valid),
      .dma_xf_done_id(dma_xf_done_id),
      .dma_xf_done_tag(dma_xf_done_tag),
      .dma_xf_done_dir(dma_xf_done_dir),
      .dma_xf_done_err(dma_xf_done_err),
      .dma_xf_done_addr(dma_xf_done_addr),
      .cmd_win_base(cmd_win_base),
      .cmd_win_limit(cmd_win_limit),
      .cmd_abort_valid(cmd_abort_valid),
      .cmd_abort_tag(cmd_abort_tag),
      .dma_abort_done(dma_abort_done),
      .cmd_dsc_req_valid(cmd_dsc_req_valid),
      .dma_dsc_req_ready(dma_dsc_req_ready),
      .cmd_dsc_req_addr(cmd_dsc_req_addr),
      .dma_dsc_rsp_valid(dma_dsc_rsp_valid),
      .dma_dsc_rsp_data(dma_dsc_rsp_data),
      .dma_dsc_rsp_last(dma_dsc_rsp_last),
      .dma_dsc_rsp_err(dma_dsc_rsp_err),
      .cmd_sts_req_valid(cmd_sts_req_valid),
      .dma_sts_req_ready(dma_sts_req_ready),
      .cmd_sts_req_addr(cmd_sts_req_addr),
      .cmd_sts_req_data(cmd_sts_req_data),
      .cmd_sts_req_strb(cmd_sts_req_strb),
      .dma_sts_done_valid(dma_sts_done_valid),
      .dma_sts_done_err(dma_sts_done_err),
      .dma_st_beats_valid(dma_st_beats_valid),
      .dma_st_beats(dma_st_beats),
      .dma_st_id(dma_st_id),
      .dma_st_tag(dma_st_tag),
      .dma_spm_req_valid(dma_spm_req_valid),
      .spm_dma_req_ready(spm_dma_req_ready),
      .dma_spm_req_write(dma_spm_req_write),
      .dma_spm_req_addr(dma_spm_req_addr),
      .dma_spm_req_wdata(dma_spm_req_wdata),
      .dma_spm_req_wmask(dma_spm_req_wmask),
      .spm_dma_rsp_valid(spm_dma_rsp_valid),
      .spm_dma_rsp_data(spm_dma_rsp_data),
      .spm_dma_rsp_poison(spm_dma_rsp_poison),
      .dma_rd_state(dma_rd_state),
      .dma_wr_state(dma_wr_state),
      .dma_xf_done_valid_dup(dma_xf_done_valid_dup),
      .dma_st_beats_valid_dup(dma_st_beats_valid_dup),
      .dma_ar_tap(dma_ar_tap),
      .dma_r_tap(dma_r_tap),
      .dma_aw_tap(dma_aw_tap),
      .dma_w_tap(dma_w_tap),
      .dma_b_tap(dma_b_tap),
      .dma_abort_done_dup(dma_abort_done_dup),
      .dma_sts_done_valid_dup(dma_sts_done_valid_dup),
      .dma_dsc_rsp_valid_dup(dma_dsc_rsp_valid_dup),
      .dma_spm_req_valid_dup(dma_spm_req_valid_dup),
      .dma_err_valid(dma_err_valid),
      .dma_err_valid_dup(dma_err_valid_dup),
      .cmd_xf_valid_dup(cmd_xf_valid_dup),
      .cmd_sts_req_valid_dup(cmd_sts_req_valid_dup),
      .cmd_sts_base(cmd_sts_base),
      .cmd_sts_live(cmd_sts_live)
  );

  // Scratchpad
  mld_spm #(
      .SPM_KIB(SPM_KIB)
  ) u_spm (
      .clk(clk),
      .rst_n(rst_n_sync),
      .dma_spm_req_valid(dma_spm_req_valid),
      .spm_dma_req_ready(spm_dma_req_ready),
      .dma_spm_req_write(dma_spm_req_write),
      .dma_spm_req_addr(dma_spm_req_addr),
      .dma_spm_req_wdata(dma_spm_req_wdata),
      .dma_spm_req_wmask(dma_spm_req_wmask),
      .spm_dma_rsp_valid(spm_dma_rsp_valid),
      .spm_dma_rsp_data(spm_dma_rsp_data),
      .spm_dma_rsp_poison(spm_dma_rsp_poison),
      .feed_act_req_valid(feed_act_req_valid),
      .spm_act_req_ready(spm_act_req_ready),
      .feed_act_req_addr(feed_act_req_addr),
      .spm_act_rsp_valid(spm_act_rsp_valid),
      .spm_act_rsp_data(spm_act_rsp_data),
      .spm_act_rsp_poison(spm_act_rsp_poison),
      .feed_wgt_req_valid(feed_wgt_req_valid),
      .spm_wgt_req_ready(spm_wgt_req_ready),
      .feed_wgt_req_addr(feed_wgt_req_addr),
      .spm_wgt_rsp_valid(spm_wgt_rsp_valid),
      .spm_wgt_rsp_data(spm_wgt_rsp_data),
      .spm_wgt_rsp_poison(spm_wgt_rsp_poison),
      .vpu_rd_req_valid(vpu_rd_req_valid),
      .spm_vrd_req_ready(spm_vrd_req_ready),
      .vpu_rd_req_addr(vpu_rd_req_addr),
      .spm_vrd_rsp_valid(spm_vrd_rsp_valid),
      .spm_vrd_rsp_data(spm_vrd_rsp_data),
      .spm_vrd_rsp_poison(spm_vrd_rsp_poison),
      .vpu_wr_req_valid(vpu_wr_req_valid),
      .spm_vwr_req_ready(spm_vwr_req_ready),
      .vpu_wr_req_addr(vpu_wr_req_addr),
      .vpu_wr_req_wdata(vpu_wr_req_wdata),
      .vpu_wr_req_wmask(vpu_wr_req_wmask),
      .spm_ecc_corr(spm_ecc_corr),
      .spm_scrub_dbe_valid(spm_scrub_dbe_valid),
      .spm_scrub_dbe_addr(spm_scrub_dbe_addr),
      .spm_ecc_corr_job(spm_ecc_corr_job),
      .cmd_job_active(cmd_job_active),
      .spm_job_err_valid(spm_job_err_valid),
      .spm_job_err_tag(spm_job_err_tag),
      .spm_job_err_addr(spm_job_err_addr),
      .spm_scrub_alarm(spm_scrub_alarm),
      .spm_job_err_valid_dup(spm_job_err_valid_dup)
  );

  // Operand feed
  mld_feed #(
      .ROWS(ROWS),
      .DCOLS(DCOLS),
      .SPM_KIB(SPM_KIB),
      .L(L)
  ) u_feed (
      .clk(clk),
      .rst_n(rst_n_sync),
      .rcv_iss_valid(rcv_iss_valid),
      .feed_iss_ready(feed_iss_ready),
      .rcv_iss_slot(rcv_iss_slot),
      .rcv_iss_tile(rcv_iss_tile),
      .rcv_iss_role(rcv_iss_role),
      .rcv_iss_sel(rcv_iss_sel),
      .cmd_a_slices(cmd_a_slices),
      .cmd_b_slices(cmd_b_slices),
      .cmd_ccfg(cmd_ccfg),
      .feed_act_req_valid(feed_act_req_valid),
      .spm_act_req_ready(spm_act_req_ready),
      .feed_act_req_addr(feed_act_req_addr),
      .spm_act_rsp_valid(spm_act_rsp_valid),
      .spm_act_rsp_data(spm_act_rsp_data),
      .spm_act_rsp_poison(spm_act_rsp_poison),
      .feed_wgt_req_valid(feed_wgt_req_valid),
      .spm_wgt_req_ready(spm_wgt_req_ready),
      .feed_wgt_req_addr(feed_wgt_req_addr),
      .spm_wgt_rsp_valid(spm_wgt_rsp_valid),
      .spm_wgt_rsp_data(spm_wgt_rsp_data),
      .spm_wgt_rsp_poison(spm_wgt_rsp_poison),
      .vpu_credit(vpu_credit),
      .feed_act(feed_act),
      .feed_row_valid(feed_row_valid),
      .feed_row_tag(feed_row_tag),
      .feed_wld_valid(feed_wld_valid),
      .feed_wld_k(feed_wld_k),
      .feed_wld_buf(feed_wld_buf),
      .feed_wld_int(feed_wld_int),
      .feed_wld_narrow(feed_wld_narrow),
      .feed_wld_wide(feed_wld_wide),
      .feed_wld_sel(feed_wld_sel),
      .feed_poison_valid(feed_poison_valid),
      .feed_poison_slot(feed_poison_slot),
      .feed_poison_addr(feed_poison_addr),
      .feed_cse_wrow_valid(feed_cse_wrow_valid),
      .feed_cse_wrow(feed_cse_wrow),
      .feed_cse_wrow_int(feed_cse_wrow_int),
      .feed_cse_wrow_first(feed_cse_wrow_first),
      .feed_cse_wrow_last(feed_cse_wrow_last),
      .feed_cse_wrow_slot(feed_cse_wrow_slot),
      .feed_cse_arow_valid(feed_cse_arow_valid),
      .feed_cse_arow(feed_cse_arow),
      .feed_cse_arow_int(feed_cse_arow_int),
      .feed_cse_arow_first(feed_cse_arow_first),
      .feed_cse_arow_last(feed_cse_arow_last),
      .feed_cse_arow_chk(feed_cse_arow_chk),
      .feed_cse_arow_tend(feed_cse_arow_tend),
      .cse_wrow_ready(cse_wrow_ready),
      .cse_wide_valid(cse_wide_valid),
      .cse_wide(cse_wide),
      .cse_chk_valid(cse_chk_valid),
      .cse_chk_row(cse_chk_row),
      .feed_seq_state(feed_seq_state),
      .feed_win_valid(feed_win_valid),
      .vpu_win_ready(vpu_win_ready),
      .feed_win_slot(feed_win_slot),
      .feed_win_kind(feed_win_kind),
      .feed_win_tap(feed_win_tap),
      .feed_win_plast(feed_win_plast),
      .feed_win_rlast(feed_win_rlast),
      .feed_win_tlast(feed_win_tlast),
      .feed_win_data(feed_win_data),
      .feed_win_par(feed_win_par),
      .feed_cse_win_valid(feed_cse_win_valid),
      .feed_cse_win_data(feed_cse_win_data),
      .feed_cse_win_tap(feed_cse_win_tap),
      .feed_cse_win_phase(feed_cse_win_phase),
      .feed_cse_win_fresh(feed_cse_win_fresh),
      .feed_cse_win_last(feed_cse_win_last),
      .feed_cse_win_int(feed_cse_win_int),
      .feed_cse_win_rtap(feed_cse_win_rtap),
      .feed_cse_win_rabs(feed_cse_win_rabs),
      .cse_win_ready(cse_win_ready),
      .cse_win_sum(cse_win_sum),
      .feed_row_valid_dup(feed_row_valid_dup),
      .feed_seq_tap(feed_seq_tap),
      .feed_win_valid_dup(feed_win_valid_dup),
      .feed_wld_valid_dup(feed_wld_valid_dup),
      .feed_poison_valid_dup(feed_poison_valid_dup),
      .feed_act_req_valid_dup(feed_act_req_valid_dup),
      .feed_wgt_req_valid_dup(feed_wgt_req_valid_dup),
      .feed_cse_win_valid_dup(feed_cse_win_valid_dup)
  );

  // Checksum encoder
  mld_cse #(
      .ROWS (ROWS),
      .DCOLS(DCOLS)
  ) u_cse (
      .clk(clk),
      .rst_n(rst_n_sync),
      .feed_cse_wrow_valid(feed_cse_wrow_valid),
      .feed_cse_wrow(feed_cse_wrow),
      .feed_cse_wrow_int(feed_cse_wrow_int),
      .feed_cse_wrow_first(feed_cse_wrow_first),
      .feed_cse_wrow_last(feed_cse_wrow_last),
      .feed_cse_wrow_slot(feed_cse_wrow_slot),
      .feed_cse_arow_valid(feed_cse_arow_valid),
      .feed_cse_arow(feed_cse_arow),
      .feed_cse_arow_int(feed_cse_arow_int),
      .feed_cse_arow_first(feed_cse_arow_first),
      .feed_cse_arow_last(feed_cse_arow_last),
      .feed_cse_arow_chk(feed_cse_arow_chk),
      .feed_cse_arow_tend(feed_cse_arow_tend),
      .cse_wrow_ready(cse_wrow_ready),
      .cse_wide_valid(cse_wide_valid),
      .cse_wide(cse_wide),
      .cse_chk_valid(cse_chk_valid),
      .cse_chk_row(cse_chk_row),
      .cse_wsum_valid(cse_wsum_valid),
      .cse_wsum_slot(cse_wsum_slot),
      .cse_wsum(cse_wsum),
      .cse_wabs(cse_wabs),
      .cse_nonfinite(cse_nonfinite),
      .feed_cse_win_valid(feed_cse_win_valid),
      .feed_cse_win_data(feed_cse_win_data),
      .feed_cse_win_tap(feed_cse_win_tap),
      .feed_cse_win_phase(feed_cse_win_phase),
      .feed_cse_win_fresh(feed_cse_win_fresh),
      .feed_cse_win_last(feed_cse_win_last),
      .feed_cse_win_int(feed_cse_win_int),
      .feed_cse_win_rtap(feed_cse_win_rtap),
      .feed_cse_win_rabs(feed_cse_win_rabs),
      .cse_win_ready(cse_win_ready),
      .cse_win_sum(cse_win_sum),
      .cse_wsum_valid_dup(cse_wsum_valid_dup)
  );

  // Array
  mld_pea #(
      .ROWS(ROWS),
      .DCOLS(DCOLS),
      .L(L)
  ) u_pea (
      .clk(clk),
      .rst_n(rst_n_sync),
      .feed_act(feed_act),
      .feed_row_valid(feed_row_valid),
      .feed_row_tag(feed_row_tag),
      .feed_wld_valid(feed_wld_valid),
      .feed_wld_k(feed_wld_k),
      .feed_wld_buf(feed_wld_buf),
      .feed_wld_int(feed_wld_int),
      .feed_wld_narrow(feed_wld_narrow),
      .feed_wld_wide(feed_wld_wide),
      .feed_wld_sel(feed_wld_sel),
      .pea_res_valid(pea_res_valid),
      .pea_res_valid_dup(pea_res_valid_dup),
      .pea_res_tag(pea_res_tag),
      .pea_res_data(pea_res_data)
  );

  // Accumulator
  mld_acc #(
      .ROWS (ROWS),
      .DCOLS(DCOLS)
  ) u_acc (
      .clk(clk),
      .rst_n(rst_n_sync),
      .rcv_iss_valid(rcv_iss_valid),
      .feed_iss_ready(feed_iss_ready),
      .rcv_iss_slot(rcv_iss_slot),
      .rcv_iss_lane(rcv_iss_lane),
      .rcv_iss_job(rcv_iss_tile[MLD_TC_TAG]),
      .pea_res_valid(pea_res_valid),
      .pea_res_tag(pea_res_tag),
      .pea_res_data(pea_res_data),
      .acc_fin_valid(acc_fin_valid),
      .acc_fin_tag(acc_fin_tag),
      .acc_fin_data(acc_fin_data),
      .acc_fin_dbe(acc_fin_dbe),
      .acc_out_valid(acc_out_valid),
      .acc_out_tag(acc_out_tag),
      .acc_out_data(acc_out_data),
      .acc_ecc_corr(acc_ecc_corr),
      .acc_ecc_corr_tag(acc_ecc_corr_tag),
      .acc_fin_valid_dup(acc_fin_valid_dup),
      .acc_out_valid_dup(acc_out_valid_dup)
  );

  // Checker
  mld_chk #(
      .ROWS (ROWS),
      .DCOLS(DCOLS)
  ) u_chk (
      .clk(clk),
      .rst_n(rst_n_sync),
      .rcv_iss_valid(rcv_iss_valid),
      .feed_iss_ready(feed_iss_ready),
      .rcv_iss_slot(rcv_iss_slot),
      .rcv_iss_tile(rcv_iss_tile),
      .rcv_iss_role(rcv_iss_role),
      .acc_fin_valid(acc_fin_valid),
      .acc_fin_tag(acc_fin_tag),
      .acc_fin_data(acc_fin_data),
      .acc_fin_dbe(acc_fin_dbe),
      .cse_wsum_valid(cse_wsum_valid),
      .cse_wsum_slot(cse_wsum_slot),
      .cse_wsum(cse_wsum),
      .cse_wabs(cse_wabs),
      .cse_nonfinite(cse_nonfinite),
      .chk_vrd_valid(chk_vrd_valid),
      .chk_vrd_slot(chk_vrd_slot),
      .chk_vrd_class(chk_vrd_class),
      .chk_vrd_role_fail(chk_vrd_role_fail),
      .chk_vrd_obs_fail(chk_vrd_obs_fail),
      .chk_vrd_obs_eval(chk_vrd_obs_eval),
      .chk_vrd_first_row(chk_vrd_first_row),
      .chk_vrd_exc_count(chk_vrd_exc_count),
      .chk_kappa(chk_kappa),
      .chk_nterm(chk_nterm),
      .chk_dump_valid(chk_dump_valid),
      .chk_dump_slot(chk_dump_slot),
      .chk_dump_index(chk_dump_index),
      .chk_dump_data(chk_dump_data),
      .chk_dump_busy(chk_dump_busy),
      .chk_vrd_valid_dup(chk_vrd_valid_dup),
      .chk_slot_tap(chk_slot_tap),
      .chk_slot_state(chk_slot_state)
  );

  // Recovery
  mld_rcv #(
      .ROWS(ROWS),
      .DCOLS(DCOLS),
      .SPM_KIB(SPM_KIB),
      .AW(AW)
  ) u_rcv (
      .clk(clk),
      .rst_n(rst_n_sync),
      .cmd_tile_valid(cmd_tile_valid),
      .rcv_tile_ready(rcv_tile_ready),
      .cmd_tile(cmd_tile),
      .cmd_vcfg(cmd_vcfg),
      .rcv_iss_valid(rcv_iss_valid),
      .feed_iss_ready(feed_iss_ready),
      .chk_dump_busy(chk_dump_busy),
      .rcv_iss_slot(rcv_iss_slot),
      .rcv_iss_tile(rcv_iss_tile),
      .rcv_iss_role(rcv_iss_role),
      .rcv_iss_sel(rcv_iss_sel),
      .rcv_iss_lane(rcv_iss_lane),
      .chk_vrd_valid(chk_vrd_valid),
      .chk_vrd_slot(chk_vrd_slot),
      .chk_vrd_class(chk_vrd_class),
      .chk_vrd_role_fail(chk_vrd_role_fail),
      .chk_vrd_obs_fail(chk_vrd_obs_fail),
      .chk_vrd_obs_eval(chk_vrd_obs_eval),
      .chk_vrd_first_row(chk_vrd_first_row),
      .chk_vrd_exc_count(chk_vrd_exc_count),
      .vpu_tend_valid(vpu_tend_valid),
      .vpu_tend_slot(vpu_tend_slot),
      .vpu_tend_lane_ok(vpu_tend_lane_ok),
      .vpu_tend_wcount(vpu_tend_wcount),
      .vpu_tend_wacc(vpu_tend_wacc),
      .vpu_tend_poison(vpu_tend_poison),
      .vpu_tend_lane(vpu_tend_lane),
      .vpu_tend_dexc(vpu_tend_dexc),
      .spm_job_err_valid(spm_job_err_valid),
      .spm_job_err_tag(spm_job_err_tag),
      .spm_job_err_addr(spm_job_err_addr),
      .saf_tcnt_valid(saf_tcnt_valid),
      .saf_tcnt_slot(saf_tcnt_slot),
      .saf_tcnt_ok(saf_tcnt_ok),
      .feed_poison_valid(feed_poison_valid),
      .feed_poison_slot(feed_poison_slot),
      .feed_poison_addr(feed_poison_addr),
      .rcv_rel_valid(rcv_rel_valid),
      .cmd_rel_ready(cmd_rel_ready),
      .rcv_rel_tag(rcv_rel_tag),
      .rcv_rel_id(rcv_rel_id),
      .rcv_rel_class(rcv_rel_class),
      .rcv_fatal(rcv_fatal),
      .rcv_job_err_valid(rcv_job_err_valid),
      .rcv_job_err_tag(rcv_job_err_tag),
      .rcv_job_err_code(rcv_job_err_code),
      .rcv_job_err_addr(rcv_job_err_addr),
      .cmd_fmap_we(cmd_fmap_we),
      .cmd_fmap_wdata(cmd_fmap_wdata),
      .rcv_fmap(rcv_fmap),
      .rcv_cnt_retry(rcv_cnt_retry),
      .rcv_cnt_transient(rcv_cnt_transient),
      .rcv_cnt_repair(rcv_cnt_repair),
      .rcv_fatal_lane(rcv_fatal_lane),
      .rcv_fatal_lane_tag(rcv_fatal_lane_tag),
      .rcv_cnt_retry_tag(rcv_cnt_retry_tag),
      .rcv_cnt_transient_tag(rcv_cnt_transient_tag),
      .rcv_cnt_repair_tag(rcv_cnt_repair_tag),
      .cmd_abort_valid(cmd_abort_valid),
      .cmd_abort_tag(cmd_abort_tag),
      .rcv_state(rcv_state),
      .rcv_iss_valid_dup(rcv_iss_valid_dup),
      .rcv_rel_valid_dup(rcv_rel_valid_dup),
      .rcv_fsm_tap(rcv_fsm_tap),
      .rcv_job_err_valid_dup(rcv_job_err_valid_dup),
      .rcv_slot_busy(rcv_slot_busy),
      .rcv_slot_tag(rcv_slot_tag)
  );

  // Post-processor
  mld_vpu #(
      .ROWS(ROWS),
      .DCOLS(DCOLS),
      .SPM_KIB(SPM_KIB),
      .L(L)
  ) u_vpu (
      .clk(clk),
      .rst_n(rst_n_sync),
      .rcv_iss_valid(rcv_iss_valid),
      .feed_iss_ready(feed_iss_ready),
      .rcv_iss_slot(rcv_iss_slot),
      .rcv_iss_tile(rcv_iss_tile),
      .cmd_vcfg(cmd_vcfg),
      .cmd_ccfg(cmd_ccfg),
      .feed_win_valid(feed_win_valid),
      .vpu_win_ready(vpu_win_ready),
      .feed_win_slot(feed_win_slot),
      .feed_win_kind(feed_win_kind),
      .feed_win_tap(feed_win_tap),
      .feed_win_plast(feed_win_plast),
      .feed_win_rlast(feed_win_rlast),
      .feed_win_tlast(feed_win_tlast),
      .feed_win_data(feed_win_data),
      .feed_win_par(feed_win_par),
      .acc_out_valid(acc_out_valid),
      .acc_out_tag(acc_out_tag),
      .acc_out_data(acc_out_data),
      .vpu_credit(vpu_credit),
      .chk_dump_valid(chk_dump_valid),
      .chk_dump_slot(chk_dump_slot),
      .chk_dump_index(chk_dump_index),
      .chk_dump_data(chk_dump_data),
      .vpu_rd_req_valid(vpu_rd_req_valid),
      .spm_vrd_req_ready(spm_vrd_req_ready),
      .vpu_rd_req_addr(vpu_rd_req_addr),
      .spm_vrd_rsp_valid(spm_vrd_rsp_valid),
      .spm_vrd_rsp_data(spm_vrd_rsp_data),
      .spm_vrd_rsp_poison(spm_vrd_rsp_poison),
      .vpu_wr_req_valid(vpu_wr_req_valid),
      .spm_vwr_req_ready(spm_vwr_req_ready),
      .vpu_wr_req_addr(vpu_wr_req_addr),
      .vpu_wr_req_wdata(vpu_wr_req_wdata),
      .vpu_wr_req_wmask(vpu_wr_req_wmask),
      .vpu_tend_valid(vpu_tend_valid),
      .vpu_tend_slot(vpu_tend_slot),
      .vpu_tend_lane_ok(vpu_tend_lane_ok),
      .vpu_tend_wcount(vpu_tend_wcount),
      .vpu_tend_wacc(vpu_tend_wacc),
      .vpu_tend_poison(vpu_tend_poison),
      .vpu_tend_lane(vpu_tend_lane),
      .vpu_tend_dexc(vpu_tend_dexc),
      .vpu_row_valid(vpu_row_valid),
      .vpu_row_slot(vpu_row_slot),
      .vpu_wr_slot(vpu_wr_slot),
      .vpu_tend_valid_dup(vpu_tend_valid_dup),
      .vpu_wr_req_valid_dup(vpu_wr_req_valid_dup),
      .vpu_tend_tap(vpu_tend_tap),
      .vpu_tend_state(vpu_tend_state),
      .vpu_rd_req_valid_dup(vpu_rd_req_valid_dup)
  );

  // Safety
  mld_saf #(
      .ROWS(ROWS),
      .DCOLS(DCOLS),
      .SPM_KIB(SPM_KIB),
      .AW(AW),
      .L(L)
  ) u_saf (
      .clk(clk),
      .rst_n(rst_n_sync),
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
      .saf_cause_hi(saf_cause_hi),
      .alarm_fatal(alarm_fatal),
      .alarm_fatal_n(alarm_fatal_n),
      .alarm_nonfatal(alarm_nonfatal),
      .alarm_nonfatal_n(alarm_nonfatal_n),
      .alarm_cause(alarm_cause),
      .feed_row_valid_dup(feed_row_valid_dup),
      .rcv_iss_valid_dup(rcv_iss_valid_dup),
      .rcv_rel_valid(rcv_rel_valid),
      .rcv_rel_valid_dup(rcv_rel_valid_dup),
      .acc_fin_valid_dup(acc_fin_valid_dup),
      .acc_out_valid(acc_out_valid),
      .acc_out_valid_dup(acc_out_valid_dup),
      .chk_vrd_valid_dup(chk_vrd_valid_dup),
      .vpu_tend_valid_dup(vpu_tend_valid_dup),
      .dma_xf_done_valid(dma_xf_done_valid),
      .dma_xf_done_valid_dup(dma_xf_done_valid_dup),
      .dma_st_beats_valid_dup(dma_st_beats_valid_dup),
      .cmd_abort_valid(cmd_abort_valid),
      .dma_abort_done(dma_abort_done),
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
      .cmd_abort_valid_dup(cmd_abort_valid_dup),
      .dma_abort_done_dup(dma_abort_done_dup),
      .cmd_tile_valid(cmd_tile_valid),
      .cmd_tile_valid_dup(cmd_tile_valid_dup),
      .feed_win_valid(feed_win_valid),
      .feed_win_valid_dup(feed_win_valid_dup),
      .feed_wld_valid(feed_wld_valid),
      .feed_wld_valid_dup(feed_wld_valid_dup),
      .cse_wsum_valid(cse_wsum_valid),
      .cse_wsum_valid_dup(cse_wsum_valid_dup),
      .feed_poison_valid(feed_poison_valid),
      .feed_poison_valid_dup(feed_poison_valid_dup),
      .cmd_sts_req_valid(cmd_sts_req_valid),
      .cmd_sts_req_valid_dup(cmd_sts_req_valid_dup),
      .cmd_dsc_req_valid(cmd_dsc_req_valid),
      .cmd_dsc_req_valid_dup(cmd_dsc_req_valid_dup),
      .vpu_wr_req_valid_dup(vpu_wr_req_valid_dup),
      .cmd_issue_tap(cmd_issue_tap),
      .cmd_issue_state(cmd_issue_state),
      .chk_slot_tap(chk_slot_tap),
      .chk_slot_state(chk_slot_state),
      .vpu_tend_tap(vpu_tend_tap),
      .vpu_tend_state(vpu_tend_state),
      .dma_sts_done_valid(dma_sts_done_valid),
      .dma_sts_done_valid_dup(dma_sts_done_valid_dup),
      .dma_dsc_rsp_valid(dma_dsc_rsp_valid),
      .dma_dsc_rsp_valid_dup(dma_dsc_rsp_valid_dup),
      .dma_spm_req_valid(dma_spm_req_valid),
      .dma_spm_req_valid_dup(dma_spm_req_valid_dup),
      .feed_act_req_valid(feed_act_req_valid),
      .feed_act_req_valid_dup(feed_act_req_valid_dup),
      .feed_wgt_req_valid(feed_wgt_req_valid),
      .feed_wgt_req_valid_dup(feed_wgt_req_valid_dup),
      .vpu_rd_req_valid(vpu_rd_req_valid),
      .vpu_rd_req_valid_dup(vpu_rd_req_valid_dup),
      .feed_cse_win_valid(feed_cse_win_valid),
      .feed_cse_win_valid_dup(feed_cse_win_valid_dup),
      .cmd_xf_valid(cmd_xf_valid),
      .cmd_xf_valid_dup(cmd_xf_valid_dup),
      .cmd_st_exp_valid_dup(cmd_st_exp_valid_dup),
      .dma_err_valid(dma_err_valid),
      .dma_err_valid_dup(dma_err_valid_dup),
      .spm_job_err_valid(spm_job_err_valid),
      .spm_job_err_valid_dup(spm_job_err_valid_dup),
      .rcv_job_err_valid(rcv_job_err_valid),
      .rcv_job_err_valid_dup(rcv_job_err_valid_dup),
      .spm_scrub_alarm(spm_scrub_alarm),
      .cmd_abort_tag(cmd_abort_tag),
      .rcv_slot_busy(rcv_slot_busy),
      .rcv_slot_tag(rcv_slot_tag)
  );

endmodule
