// AXI4 DMA engine

module mld_dma (
    clk,
    rst_n,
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
    dma_st_beats_valid,
    dma_st_beats,
    dma_st_id,
    dma_st_tag,
    dma_spm_req_valid,
    spm_dma_req_ready,
    dma_spm_req_write,
    dma_spm_req_addr,
    dma_spm_req_wdata,
    dma_spm_req_wmask,
    spm_dma_rsp_valid,
    spm_dma_rsp_data,
    spm_dma_rsp_poison,
    dma_rd_state,
    dma_wr_state,
    dma_xf_done_valid_dup,
    dma_st_beats_valid_dup,
    dma_sts_done_valid_dup,
    dma_dsc_rsp_valid_dup,
    dma_ar_tap,
    dma_r_tap,
    dma_aw_tap,
    dma_w_tap,
    dma_b_tap,
    dma_abort_done_dup,
    dma_spm_req_valid_dup,
    dma_err_valid,
    dma_err_valid_dup,
    cmd_xf_valid_dup,
    cmd_sts_req_valid_dup,
    cmd_sts_base,
    cmd_sts_live
);
  parameter AW = 40;
  parameter SPM_KIB = 512;

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_dma_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SPM_AW = $clog2(SPM_KIB * 1024);
  localparam REC_W = SPM_AW + 1 + 1 + 8 + 1 + MLD_DMA_RUN_BEAT_W + MLD_DMA_SLOT_W + MLD_DMA_LEN_W + AW;
  localparam WJOB_W = 1 + 1 + 1 + 8 + 1 + MLD_DMA_RUN_BEAT_W + MLD_DMA_SLOT_W + MLD_DMA_LEN_W;

  input clk;
  input rst_n;

  output m_axi_awvalid;
  input m_axi_awready;
  output [MLD_DMA_ID_W-1:0] m_axi_awid;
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
  input [MLD_DMA_ID_W-1:0] m_axi_bid;
  input [1:0] m_axi_bresp;
  output m_axi_arvalid;
  input m_axi_arready;
  output [MLD_DMA_ID_W-1:0] m_axi_arid;
  output [AW-1:0] m_axi_araddr;
  output [7:0] m_axi_arlen;
  output [2:0] m_axi_arsize;
  output [1:0] m_axi_arburst;
  output [3:0] m_axi_arcache;
  output [2:0] m_axi_arprot;
  input m_axi_rvalid;
  output m_axi_rready;
  input [MLD_DMA_ID_W-1:0] m_axi_rid;
  input [255:0] m_axi_rdata;
  input [1:0] m_axi_rresp;
  input m_axi_rlast;

  input cmd_xf_valid;
  output dma_xf_ready;
  input [MLD_XF_W-1:0] cmd_xf;
  output dma_xf_done_valid;
  output [MLD_XF_ID_W-1:0] dma_xf_done_id;
  output dma_xf_done_tag;
  output dma_xf_done_dir;
  output [MLD_ERR_W-1:0] dma_xf_done_err;
  output [AW-1:0] dma_xf_done_addr;
  input [2*AW-1:0] cmd_win_base;
  input [2*AW-1:0] cmd_win_limit;
  input cmd_abort_valid;
  input cmd_abort_tag;
  output dma_abort_done;

  input cmd_dsc_req_valid;
  output dma_dsc_req_ready;
  input [AW-1:0] cmd_dsc_req_addr;
  output dma_dsc_rsp_valid;
  output [255:0] dma_dsc_rsp_data;
  output dma_dsc_rsp_last;
  output [MLD_ERR_W-1:0] dma_dsc_rsp_err;
  input cmd_sts_req_valid;
  output dma_sts_req_ready;
  input [AW-1:0] cmd_sts_req_addr;
  input [255:0] cmd_sts_req_data;
  input [31:0] cmd_sts_req_strb;
  output dma_sts_done_valid;
  output [MLD_ERR_W-1:0] dma_sts_done_err;

  output dma_st_beats_valid;
  output [15:0] dma_st_beats;
  output [MLD_XF_ID_W-1:0] dma_st_id;
  output dma_st_tag;

  output dma_spm_req_valid;
  input spm_dma_req_ready;
  output dma_spm_req_write;
  output [SPM_AW-1:0] dma_spm_req_addr;
  output [255:0] dma_spm_req_wdata;
  output [7:0] dma_spm_req_wmask;
  input spm_dma_rsp_valid;
  input [255:0] spm_dma_rsp_data;
  input [7:0] spm_dma_rsp_poison;

  output [MLD_DMA_RD_STATE_W-1:0] dma_rd_state;
  output [MLD_DMA_WR_STATE_W-1:0] dma_wr_state;
  output dma_xf_done_valid_dup;
  output dma_st_beats_valid_dup;
  output dma_sts_done_valid_dup;
  output dma_dsc_rsp_valid_dup;
  output [2*AW+MLD_DMA_LEN_W+MLD_DMA_ID_W+3:0] dma_ar_tap;
  output [AW+SPM_AW+2*MLD_DMA_ID_W+MLD_DMA_SLOT_W+274:0] dma_r_tap;
  output [REC_W+MLD_DMA_SLOTS+AW+MLD_DMA_ID_W+5:0] dma_aw_tap;
  output [WJOB_W+MLD_DMA_SLOTS*MLD_XF_STRB_W+547:0] dma_w_tap;
  output [AW+2*MLD_DMA_ID_W+MLD_DMA_SLOT_W+4:0] dma_b_tap;
  output dma_abort_done_dup;
  output dma_spm_req_valid_dup;
  output dma_err_valid;
  output dma_err_valid_dup;
  input cmd_xf_valid_dup;
  input cmd_sts_req_valid_dup;
  input [2*AW-1:0] cmd_sts_base;
  input [1:0] cmd_sts_live;

  assign m_axi_awsize  = MLD_DMA_SIZE;
  assign m_axi_awburst = MLD_DMA_BURST;
  assign m_axi_awcache = MLD_DMA_CACHE;
  assign m_axi_awprot  = MLD_DMA_PROT;
  assign m_axi_arsize  = MLD_DMA_SIZE;
  assign m_axi_arburst = MLD_DMA_BURST;
  assign m_axi_arcache = MLD_DMA_CACHE;
  assign m_axi_arprot  = MLD_DMA_PROT;

  // Transfer check and queues
  wire refuse_valid;
  wire [MLD_XF_ID_W-1:0] refuse_id;
  wire refuse_tag;
  wire refuse_dir;
  wire [MLD_ERR_W-1:0] refuse_code;
  wire [AW-1:0] refuse_addr;
  wire ldq_valid;
  wire ldq_pop;
  wire [MLD_XF_W-1:0] ldq_xf;
  wire [1:0] ldq_count;
  wire stq_valid;
  wire stq_pop;
  wire [MLD_XF_W-1:0] stq_xf;
  wire [1:0] stq_count;

  // Take a transfer only when its duplicate valid agrees
  wire xf_valid = cmd_xf_valid && cmd_xf_valid_dup;

  // Take a status write only when its duplicate agrees and it hits the record of a job at its
  // status step. A miss is never written. It is answered with an error while a job waits for its
  // status, and held without a ready otherwise, because mld_cmd counts every status handshake.
  wire sts_both = cmd_sts_req_valid && cmd_sts_req_valid_dup;
  wire sts_addr_ok = (cmd_sts_live[0] && cmd_sts_req_addr == cmd_sts_base[0+:AW]) ||
      (cmd_sts_live[1] && cmd_sts_req_addr == cmd_sts_base[AW+:AW]);
  wire sts_valid = sts_both && sts_addr_ok;
  wire sts_hold = sts_both && !sts_addr_ok && !(|cmd_sts_live);
  wire aw_sts_ready;
  assign dma_sts_req_ready = aw_sts_ready && !sts_hold;
  wire sts_refuse = sts_both && !sts_addr_ok && (|cmd_sts_live) && dma_sts_req_ready;

  mld_dma_xchk #(
      .AW(AW)
  ) u_xchk (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_xf_valid (xf_valid),
      .dma_xf_ready (dma_xf_ready),
      .cmd_xf       (cmd_xf),
      .cmd_win_base (cmd_win_base),
      .cmd_win_limit(cmd_win_limit),
      .refuse_valid (refuse_valid),
      .refuse_id    (refuse_id),
      .refuse_tag   (refuse_tag),
      .refuse_dir   (refuse_dir),
      .refuse_code  (refuse_code),
      .refuse_addr  (refuse_addr),
      .ldq_valid    (ldq_valid),
      .ldq_pop      (ldq_pop),
      .ldq_xf       (ldq_xf),
      .ldq_count    (ldq_count),
      .stq_valid    (stq_valid),
      .stq_pop      (stq_pop),
      .stq_xf       (stq_xf),
      .stq_count    (stq_count)
  );

  // Transfer slots and completions
  wire ld_gen_ready;
  wire st_gen_ready;
  wire ld_start;
  wire st_start;
  wire [MLD_DMA_SLOT_W-1:0] ld_free_slot;
  wire [MLD_DMA_SLOT_W-1:0] st_free_slot;
  wire [1:0] tag_stop;
  wire [MLD_DMA_SLOTS-1:0] ld_tag;
  wire [MLD_DMA_SLOTS-1:0] st_slot_stop;
  wire [MLD_DMA_SLOTS*MLD_XF_STRB_W-1:0] st_strb;

  // Load generator and read channels
  wire ld_burst_valid;
  wire ld_burst_ready;
  wire [AW-1:0] ld_burst_maddr;
  wire [SPM_AW-1:0] ld_burst_saddr;
  wire [MLD_DMA_LEN_W-1:0] ld_burst_len;
  wire [MLD_DMA_SLOT_W-1:0] ld_burst_slot;
  wire [MLD_DMA_RUN_BEAT_W-1:0] ld_burst_run_beat;
  wire ld_burst_run_end;
  wire [7:0] ld_burst_lanes;
  wire ld_gen_done;
  wire [MLD_DMA_SLOT_W-1:0] ld_gen_done_slot;
  wire ld_gen_busy;
  wire ld_gen_tag;

  mld_dma_agen #(
      .AW     (AW),
      .SPM_KIB(SPM_KIB)
  ) u_ld_gen (
      .clk           (clk),
      .rst_n         (rst_n),
      .xf_valid      (ld_start),
      .xf_ready      (ld_gen_ready),
      .xf            (ldq_xf),
      .xf_slot       (ld_free_slot),
      .stop          (tag_stop[ld_gen_tag]),
      .burst_valid   (ld_burst_valid),
      .burst_ready   (ld_burst_ready),
      .burst_maddr   (ld_burst_maddr),
      .burst_saddr   (ld_burst_saddr),
      .burst_len     (ld_burst_len),
      .burst_slot    (ld_burst_slot),
      .burst_run_beat(ld_burst_run_beat),
      .burst_run_end (ld_burst_run_end),
      .burst_lanes   (ld_burst_lanes),
      .gen_done      (ld_gen_done),
      .gen_done_slot (ld_gen_done_slot),
      .gen_busy      (ld_gen_busy),
      .gen_tag       (ld_gen_tag)
  );

  wire dsc_ready;
  wire rd_free_valid;
  wire [MLD_DMA_ID_W-1:0] rd_free_id;
  wire rd_alloc_valid;
  wire [MLD_DMA_ID_W-1:0] rd_alloc_id;
  wire rd_alloc_desc;
  wire [MLD_DMA_AR_STATE_W-1:0] ar_state;
  reg dsc_busy_q;

  assign dma_dsc_req_ready = dsc_ready && !dsc_busy_q;

  mld_dma_ar #(
      .AW(AW)
  ) u_ar (
      .clk          (clk),
      .rst_n        (rst_n),
      .burst_valid  (ld_burst_valid),
      .burst_ready  (ld_burst_ready),
      .burst_maddr  (ld_burst_maddr),
      .burst_len    (ld_burst_len),
      .dsc_valid    (cmd_dsc_req_valid && !dsc_busy_q),
      .dsc_ready    (dsc_ready),
      .dsc_addr     (cmd_dsc_req_addr),
      .id_free_valid(rd_free_valid),
      .id_free_id   (rd_free_id),
      .alloc_valid  (rd_alloc_valid),
      .alloc_id     (rd_alloc_id),
      .alloc_desc   (rd_alloc_desc),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .ar_state     (ar_state)
  );

  wire rd_err_valid;
  wire [MLD_DMA_SLOT_W-1:0] rd_err_slot;
  wire [MLD_ERR_W-1:0] rd_err_code;
  wire [AW-1:0] rd_err_addr;
  wire r_spm_valid;
  wire r_spm_valid_dup;
  wire rd_err_valid_dup;
  wire r_spm_ready;
  wire [SPM_AW-1:0] r_spm_addr;
  wire [255:0] r_spm_wdata;
  wire [7:0] r_spm_wmask;
  wire ld_burst_done;
  wire [MLD_DMA_SLOT_W-1:0] ld_burst_done_slot;
  wire [MLD_DMA_R_STATE_W-1:0] r_state;

  mld_dma_r #(
      .AW     (AW),
      .SPM_KIB(SPM_KIB)
  ) u_r (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_valid      (rd_alloc_valid),
      .alloc_id         (rd_alloc_id),
      .alloc_desc       (rd_alloc_desc),
      .alloc_maddr      (ld_burst_maddr),
      .alloc_saddr      (ld_burst_saddr),
      .alloc_slot       (ld_burst_slot),
      .alloc_tag        (ld_tag[ld_burst_slot]),
      .alloc_run_end    (ld_burst_run_end),
      .alloc_lanes      (ld_burst_lanes),
      .tag_stop         (tag_stop),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .id_free_valid    (rd_free_valid),
      .id_free_id       (rd_free_id),
      .dsc_rsp_valid    (dma_dsc_rsp_valid),
      .dsc_rsp_data     (dma_dsc_rsp_data),
      .dsc_rsp_last     (dma_dsc_rsp_last),
      .dsc_rsp_err      (dma_dsc_rsp_err),
      .err_valid        (rd_err_valid),
      .err_slot         (rd_err_slot),
      .err_code         (rd_err_code),
      .err_addr         (rd_err_addr),
      .spm_req_valid    (r_spm_valid),
      .spm_req_ready    (r_spm_ready),
      .spm_req_addr     (r_spm_addr),
      .spm_req_wdata    (r_spm_wdata),
      .spm_req_wmask    (r_spm_wmask),
      .burst_done_valid (ld_burst_done),
      .burst_done_slot  (ld_burst_done_slot),
      .r_state          (r_state),
      .dsc_rsp_valid_dup(dma_dsc_rsp_valid_dup),
      .spm_req_valid_dup(r_spm_valid_dup),
      .err_valid_dup    (rd_err_valid_dup)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsc_busy_q <= 1'b0;
    end else if (cmd_dsc_req_valid && dma_dsc_req_ready) begin
      dsc_busy_q <= 1'b1;
    end else if (dma_dsc_rsp_valid && dma_dsc_rsp_last) begin
      dsc_busy_q <= 1'b0;
    end
  end

  // Store generator, staging and write channels
  wire st_burst_valid;
  wire st_burst_ready;
  wire [AW-1:0] st_burst_maddr;
  wire [SPM_AW-1:0] st_burst_saddr;
  wire [MLD_DMA_LEN_W-1:0] st_burst_len;
  wire [MLD_DMA_SLOT_W-1:0] st_burst_slot;
  wire [MLD_DMA_RUN_BEAT_W-1:0] st_burst_run_beat;
  wire st_burst_run_end;
  wire [7:0] st_burst_lanes;
  wire st_gen_done;
  wire [MLD_DMA_SLOT_W-1:0] st_gen_done_slot;
  wire st_gen_busy;
  wire st_gen_tag;

  mld_dma_agen #(
      .AW     (AW),
      .SPM_KIB(SPM_KIB)
  ) u_st_gen (
      .clk           (clk),
      .rst_n         (rst_n),
      .xf_valid      (st_start),
      .xf_ready      (st_gen_ready),
      .xf            (stq_xf),
      .xf_slot       (st_free_slot),
      .stop          (tag_stop[st_gen_tag]),
      .burst_valid   (st_burst_valid),
      .burst_ready   (st_burst_ready),
      .burst_maddr   (st_burst_maddr),
      .burst_saddr   (st_burst_saddr),
      .burst_len     (st_burst_len),
      .burst_slot    (st_burst_slot),
      .burst_run_beat(st_burst_run_beat),
      .burst_run_end (st_burst_run_end),
      .burst_lanes   (st_burst_lanes),
      .gen_done      (st_gen_done),
      .gen_done_slot (st_gen_done_slot),
      .gen_busy      (st_gen_busy),
      .gen_tag       (st_gen_tag)
  );

  wire s_spm_valid;
  wire s_spm_valid_dup;
  wire s_spm_ready;
  wire [SPM_AW-1:0] s_spm_addr;
  wire staged_valid;
  wire staged_ready;
  wire [REC_W-1:0] staged_rec;
  wire [1:0] buf_pop;
  wire buf_sel;
  wire buf_valid;
  wire [255:0] buf_data;
  wire [7:0] stage_state;

  mld_dma_stage #(
      .AW     (AW),
      .SPM_KIB(SPM_KIB)
  ) u_stage (
      .clk           (clk),
      .rst_n         (rst_n),
      .burst_valid   (st_burst_valid),
      .burst_ready   (st_burst_ready),
      .burst_maddr   (st_burst_maddr),
      .burst_saddr   (st_burst_saddr),
      .burst_len     (st_burst_len),
      .burst_slot    (st_burst_slot),
      .burst_run_beat(st_burst_run_beat),
      .burst_run_end (st_burst_run_end),
      .burst_lanes   (st_burst_lanes),
      .spm_req_valid (s_spm_valid),
      .spm_req_ready (s_spm_ready),
      .spm_req_addr  (s_spm_addr),
      .spm_rsp_valid (spm_dma_rsp_valid),
      .spm_rsp_data  (spm_dma_rsp_data),
      .spm_rsp_poison(spm_dma_rsp_poison),
      .staged_valid  (staged_valid),
      .staged_ready  (staged_ready),
      .staged_rec    (staged_rec),
      .buf_pop       (buf_pop),
      .buf_sel       (buf_sel),
      .buf_valid     (buf_valid),
      .buf_data      (buf_data),
      .stage_state   (stage_state),
      .spm_req_dup   (s_spm_valid_dup)
  );

  wire wr_free_valid;
  wire [MLD_DMA_ID_W-1:0] wr_free_id;
  wire wr_alloc_valid;
  wire [MLD_DMA_ID_W-1:0] wr_alloc_id;
  wire wr_alloc_status;
  wire [MLD_DMA_SLOT_W-1:0] wr_alloc_slot;
  wire [AW-1:0] wr_alloc_maddr;
  wire wjob_valid;
  wire wjob_ready;
  wire [WJOB_W-1:0] wjob;
  wire poison_valid;
  wire [MLD_DMA_SLOT_W-1:0] poison_slot;
  wire [SPM_AW-1:0] poison_addr;
  wire drop_valid;
  wire [MLD_DMA_SLOT_W-1:0] drop_slot;
  wire [MLD_DMA_AW_STATE_W-1:0] aw_state;
  wire sts_done_valid;

  mld_dma_aw #(
      .AW     (AW),
      .SPM_KIB(SPM_KIB)
  ) u_aw (
      .clk          (clk),
      .rst_n        (rst_n),
      .staged_valid (staged_valid),
      .staged_ready (staged_ready),
      .staged_rec   (staged_rec),
      .slot_stop    (st_slot_stop),
      .sts_valid    (sts_valid),
      .sts_ready    (aw_sts_ready),
      .sts_addr     (cmd_sts_req_addr),
      .sts_done     (sts_done_valid),
      .id_free_valid(wr_free_valid),
      .id_free_id   (wr_free_id),
      .alloc_valid  (wr_alloc_valid),
      .alloc_id     (wr_alloc_id),
      .alloc_status (wr_alloc_status),
      .alloc_slot   (wr_alloc_slot),
      .alloc_maddr  (wr_alloc_maddr),
      .wjob_valid   (wjob_valid),
      .wjob_ready   (wjob_ready),
      .wjob         (wjob),
      .poison_valid (poison_valid),
      .poison_slot  (poison_slot),
      .poison_addr  (poison_addr),
      .drop_valid   (drop_valid),
      .drop_slot    (drop_slot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .aw_state     (aw_state)
  );

  wire w_beat_valid;
  wire [MLD_DMA_SLOT_W-1:0] w_beat_slot;
  wire [MLD_DMA_W_STATE_W-1:0] w_state;

  mld_dma_w u_w (
      .clk         (clk),
      .rst_n       (rst_n),
      .wjob_valid  (wjob_valid),
      .wjob_ready  (wjob_ready),
      .wjob        (wjob),
      .slot_strb   (st_strb),
      .sts_take    (sts_valid && dma_sts_req_ready),
      .sts_data    (cmd_sts_req_data),
      .sts_strb    (cmd_sts_req_strb),
      .buf_pop     (buf_pop),
      .buf_sel     (buf_sel),
      .buf_valid   (buf_valid),
      .buf_data    (buf_data),
      .beat_valid  (w_beat_valid),
      .beat_slot   (w_beat_slot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata (m_axi_wdata),
      .m_axi_wstrb (m_axi_wstrb),
      .m_axi_wlast (m_axi_wlast),
      .w_state     (w_state)
  );

  wire st_burst_done;
  wire [MLD_DMA_SLOT_W-1:0] st_burst_done_slot;
  wire wr_err_valid;
  wire [MLD_DMA_SLOT_W-1:0] wr_err_slot;
  wire [MLD_ERR_W-1:0] wr_err_code;
  wire [AW-1:0] wr_err_addr;
  wire wr_err_valid_dup;
  wire [MLD_ERR_W-1:0] b_sts_done_err;
  wire b_sts_done_valid_dup;
  wire [MLD_DMA_B_STATE_W-1:0] b_state;

  mld_dma_b #(
      .AW(AW)
  ) u_b (
      .clk               (clk),
      .rst_n             (rst_n),
      .alloc_valid       (wr_alloc_valid),
      .alloc_id          (wr_alloc_id),
      .alloc_status      (wr_alloc_status),
      .alloc_slot        (wr_alloc_slot),
      .alloc_maddr       (wr_alloc_maddr),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .id_free_valid     (wr_free_valid),
      .id_free_id        (wr_free_id),
      .sts_done_valid    (sts_done_valid),
      .sts_done_err      (b_sts_done_err),
      .burst_done_valid  (st_burst_done),
      .burst_done_slot   (st_burst_done_slot),
      .err_valid         (wr_err_valid),
      .err_slot          (wr_err_slot),
      .err_code          (wr_err_code),
      .err_addr          (wr_err_addr),
      .b_state           (b_state),
      .sts_done_valid_dup(b_sts_done_valid_dup),
      .err_valid_dup     (wr_err_valid_dup)
  );

  // Answer a refused status write in the next cycle
  // mld_dma_aw takes no status while one is open, so no status response can arrive in that cycle.
  reg sts_refuse_q;
  (* keep *)
  reg sts_refuse_dup_n_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_refuse_q       <= 1'b0;
      sts_refuse_dup_n_q <= 1'b1;
    end else begin
      sts_refuse_q       <= sts_refuse;
      sts_refuse_dup_n_q <= !sts_refuse;
    end
  end

  assign dma_sts_done_valid = sts_done_valid || sts_refuse_q;
  assign dma_sts_done_err = sts_refuse_q ? MLD_ERR_XF_WINDOW : b_sts_done_err;
  assign dma_sts_done_valid_dup = b_sts_done_valid_dup || !sts_refuse_dup_n_q;

  // Scratchpad port, shared by load writes and staging reads in turn

  reg  spm_turn_q;
  wire pick_store = s_spm_valid && (!r_spm_valid || spm_turn_q);

  assign dma_spm_req_valid = r_spm_valid || s_spm_valid;

  // Duplicates for mld_saf, a separate OR of the requester copies
  (* keep *)
  wire spm_req_valid_dup_n = !(r_spm_valid_dup || s_spm_valid_dup);
  assign dma_spm_req_valid_dup = !spm_req_valid_dup_n;
  assign dma_err_valid = rd_err_valid || wr_err_valid;
  (* keep *)
  wire err_valid_dup_n = !(rd_err_valid_dup || wr_err_valid_dup);
  assign dma_err_valid_dup = !err_valid_dup_n;
  assign dma_spm_req_write = !pick_store;
  assign dma_spm_req_addr = pick_store ? s_spm_addr : r_spm_addr;
  assign dma_spm_req_wdata = r_spm_wdata;
  assign dma_spm_req_wmask = pick_store ? 8'hff : r_spm_wmask;
  assign r_spm_ready = spm_dma_req_ready && !pick_store;
  assign s_spm_ready = spm_dma_req_ready && pick_store;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spm_turn_q <= 1'b0;
    end else if (dma_spm_req_valid && spm_dma_req_ready) begin
      spm_turn_q <= !pick_store;
    end
  end

  // Slot bookkeeping and completion
  mld_dma_slots #(
      .AW     (AW),
      .SPM_KIB(SPM_KIB)
  ) u_slots (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ldq_valid             (ldq_valid),
      .ldq_pop               (ldq_pop),
      .ldq_xf                (ldq_xf),
      .stq_valid             (stq_valid),
      .stq_pop               (stq_pop),
      .stq_xf                (stq_xf),
      .ld_gen_ready          (ld_gen_ready),
      .st_gen_ready          (st_gen_ready),
      .ld_start              (ld_start),
      .st_start              (st_start),
      .ld_free_slot          (ld_free_slot),
      .st_free_slot          (st_free_slot),
      .ld_gen_done           (ld_gen_done),
      .ld_gen_done_slot      (ld_gen_done_slot),
      .st_gen_done           (st_gen_done),
      .st_gen_done_slot      (st_gen_done_slot),
      .ld_burst_take         (ld_burst_valid && ld_burst_ready),
      .ld_burst_slot         (ld_burst_slot),
      .ld_burst_done         (ld_burst_done),
      .ld_burst_done_slot    (ld_burst_done_slot),
      .st_burst_take         (st_burst_valid && st_burst_ready),
      .st_burst_slot         (st_burst_slot),
      .st_burst_done         (st_burst_done),
      .st_burst_done_slot    (st_burst_done_slot),
      .drop_valid            (drop_valid),
      .drop_slot             (drop_slot),
      .w_beat_valid          (w_beat_valid),
      .w_beat_slot           (w_beat_slot),
      .rd_err_valid          (rd_err_valid),
      .rd_err_slot           (rd_err_slot),
      .rd_err_code           (rd_err_code),
      .rd_err_addr           (rd_err_addr),
      .wr_err_valid          (wr_err_valid),
      .wr_err_slot           (wr_err_slot),
      .wr_err_code           (wr_err_code),
      .wr_err_addr           (wr_err_addr),
      .poison_valid          (poison_valid),
      .poison_slot           (poison_slot),
      .poison_addr           (poison_addr),
      .refuse_valid          (refuse_valid),
      .refuse_id             (refuse_id),
      .refuse_tag            (refuse_tag),
      .refuse_dir            (refuse_dir),
      .refuse_code           (refuse_code),
      .refuse_addr           (refuse_addr),
      .accept_valid          (xf_valid && dma_xf_ready),
      .accept_tag            (cmd_xf[MLD_XF_TAG]),
      .cmd_abort_valid       (cmd_abort_valid),
      .cmd_abort_tag         (cmd_abort_tag),
      .tag_stop              (tag_stop),
      .ld_tag                (ld_tag),
      .st_slot_stop          (st_slot_stop),
      .st_strb               (st_strb),
      .dma_xf_done_valid     (dma_xf_done_valid),
      .dma_xf_done_id        (dma_xf_done_id),
      .dma_xf_done_tag       (dma_xf_done_tag),
      .dma_xf_done_dir       (dma_xf_done_dir),
      .dma_xf_done_err       (dma_xf_done_err),
      .dma_xf_done_addr      (dma_xf_done_addr),
      .dma_st_beats_valid    (dma_st_beats_valid),
      .dma_st_beats          (dma_st_beats),
      .dma_st_id             (dma_st_id),
      .dma_st_tag            (dma_st_tag),
      .dma_abort_done        (dma_abort_done),
      .dma_xf_done_valid_dup (dma_xf_done_valid_dup),
      .dma_st_beats_valid_dup(dma_st_beats_valid_dup),
      .dma_abort_done_dup    (dma_abort_done_dup)
  );

  // Shadow-comparable channel state
  assign dma_rd_state = {ar_state, r_state};
  assign dma_wr_state = {aw_state, w_state, b_state};

  // Queue occupancy and generator status are kept for the bound checker
  wire unused_status = &{1'b0, ld_burst_run_beat, ldq_count, stq_count, ld_gen_busy, st_gen_busy, stage_state};

  // Channel inputs for the mld_saf shadows
  assign dma_ar_tap = {
    ld_burst_valid,
    ld_burst_maddr,
    ld_burst_len,
    cmd_dsc_req_valid && !dsc_busy_q,
    cmd_dsc_req_addr,
    rd_free_valid,
    rd_free_id,
    m_axi_arready
  };

  assign dma_r_tap = {
    rd_alloc_valid,
    rd_alloc_id,
    rd_alloc_desc,
    ld_burst_maddr,
    ld_burst_saddr,
    ld_burst_slot,
    ld_tag[ld_burst_slot],
    ld_burst_run_end,
    ld_burst_lanes,
    tag_stop,
    m_axi_rvalid,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    r_spm_ready
  };

  assign dma_aw_tap = {
    staged_valid,
    staged_rec,
    st_slot_stop,
    sts_valid,
    cmd_sts_req_addr,
    sts_done_valid,
    wr_free_valid,
    wr_free_id,
    wjob_ready,
    m_axi_awready
  };

  assign dma_w_tap = {
    wjob_valid,
    wjob,
    st_strb,
    sts_valid && dma_sts_req_ready,
    cmd_sts_req_data,
    cmd_sts_req_strb,
    buf_valid,
    buf_data,
    m_axi_wready
  };

  assign dma_b_tap = {
    wr_alloc_valid,
    wr_alloc_id,
    wr_alloc_status,
    wr_alloc_slot,
    wr_alloc_maddr,
    m_axi_bvalid,
    m_axi_bid,
    m_axi_bresp
  };

endmodule
