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
    dma_ar_tap,
    dma_r_tap,
    dma_aw_tap,
    dma_w_tap,
    dma_b_tap,
    dma_abort_done_dup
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
  localparam OUT_W = 6;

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
  output [2*AW+MLD_DMA_LEN_W+MLD_DMA_ID_W+3:0] dma_ar_tap;
  output [AW+SPM_AW+2*MLD_DMA_ID_W+MLD_DMA_SLOT_W+274:0] dma_r_tap;
  output [REC_W+MLD_DMA_SLOTS+AW+MLD_DMA_ID_W+5:0] dma_aw_tap;
  output [WJOB_W+MLD_DMA_SLOTS*MLD_XF_STRB_W+546:0] dma_w_tap;
  output [AW+2*MLD_DMA_ID_W+MLD_DMA_SLOT_W+4:0] dma_b_tap;
  output dma_abort_done_dup;

  assign m_axi_awsize  = MLD_DMA_SIZE;
  assign m_axi_awburst = MLD_DMA_BURST;
  assign m_axi_awcache = MLD_DMA_CACHE;
  assign m_axi_awprot  = MLD_DMA_PROT;
  assign m_axi_arsize  = MLD_DMA_SIZE;
  assign m_axi_arburst = MLD_DMA_BURST;
  assign m_axi_arcache = MLD_DMA_CACHE;
  assign m_axi_arprot  = MLD_DMA_PROT;

  // Transfer check

  reg [2:0] chk_step_q;
  reg [MLD_XF_W-1:0] chk_xf_q;
  reg [31:0] prod_lo_q[0:2];
  reg [31:0] prod_hi_q[0:2];
  reg [47:0] extent_q[0:2];
  reg [48:0] sum01_q;
  reg [48:0] sum2r_q;
  reg [49:0] span_q;
  reg [50:0] end_q;

  wire [15:0] chk_run = chk_xf_q[MLD_XF_RUN_LSB+:16];
  wire [15:0] chk_cnt[0:2];
  wire [31:0] chk_mstr[0:2];
  wire [AW-1:0] chk_mbase = chk_xf_q[MLD_XF_MBASE_LSB+:AW];
  wire chk_tag = chk_xf_q[MLD_XF_TAG];
  wire chk_dir = chk_xf_q[MLD_XF_DIR];

  wire [15:0] chk_span[0:2];
  assign chk_span[0] = chk_cnt[0] - 16'd1;
  assign chk_span[1] = chk_cnt[1] - 16'd1;
  assign chk_span[2] = chk_cnt[2] - 16'd1;
  assign chk_cnt[0]  = chk_xf_q[MLD_XF_CNT0_LSB+:MLD_XF_CNT_W];
  assign chk_cnt[1]  = chk_xf_q[MLD_XF_CNT1_LSB+:MLD_XF_CNT_W];
  assign chk_cnt[2]  = chk_xf_q[MLD_XF_CNT2_LSB+:MLD_XF_CNT_W];
  assign chk_mstr[0] = chk_xf_q[MLD_XF_MSTR0_LSB+:MLD_XF_MSTR_W];
  assign chk_mstr[1] = chk_xf_q[MLD_XF_MSTR1_LSB+:MLD_XF_MSTR_W];
  assign chk_mstr[2] = chk_xf_q[MLD_XF_MSTR2_LSB+:MLD_XF_MSTR_W];

  wire chk_empty = (chk_run[15:2] == 14'd0) || (chk_cnt[0] == 16'd0) || (chk_cnt[1] == 16'd0) || (chk_cnt[2] == 16'd0);
  wire chk_misaligned = (chk_mbase[4:0] != 5'd0) || (chk_mstr[0][4:0] != 5'd0) || (chk_mstr[1][4:0] != 5'd0)
                      || (chk_mstr[2][4:0] != 5'd0) || (chk_xf_q[MLD_XF_SBASE_LSB+:5] != 5'd0)
                      || (chk_xf_q[MLD_XF_SSTR0_LSB+:5] != 5'd0) || (chk_xf_q[MLD_XF_SSTR1_LSB+:5] != 5'd0)
                      || (chk_xf_q[MLD_XF_SSTR2_LSB+:5] != 5'd0) || (chk_run[1:0] != 2'd0);
  wire [AW-1:0] win_base = cmd_win_base[chk_tag*AW+:AW];
  wire [AW-1:0] win_limit = cmd_win_limit[chk_tag*AW+:AW];
  wire chk_outside = (chk_mbase < win_base) || (end_q > {11'd0, win_limit});

  wire chk_last = (chk_step_q == 3'd6);
  wire chk_refuse = !chk_empty && (chk_misaligned || chk_outside);
  wire [MLD_ERR_W-1:0] chk_code = chk_misaligned ? MLD_ERR_ALIGN : MLD_ERR_XF_WINDOW;
  wire ldq_in_ready;
  wire stq_in_ready;
  wire queue_ready = chk_dir ? stq_in_ready : ldq_in_ready;
  reg refuse_valid_q;
  wire chk_finish = chk_last && (chk_refuse ? !refuse_valid_q : queue_ready);

  assign dma_xf_ready = (chk_step_q == 3'd0);

  // Extents take five registered steps: products, halves, pairs, span, end
  integer dim;
  always @(posedge clk) begin
    if (cmd_xf_valid && dma_xf_ready) begin
      chk_xf_q <= cmd_xf;
    end
    for (dim = 0; dim < 3; dim = dim + 1) begin
      prod_lo_q[dim] <= chk_span[dim] * chk_mstr[dim][15:0];
      prod_hi_q[dim] <= chk_span[dim] * chk_mstr[dim][31:16];
      extent_q[dim]  <= {prod_hi_q[dim], 16'd0} + {16'd0, prod_lo_q[dim]};
    end
    sum01_q <= {1'b0, extent_q[0]} + {1'b0, extent_q[1]};
    sum2r_q <= {1'b0, extent_q[2]} + {33'd0, chk_run};
    span_q  <= {1'b0, sum01_q} + {1'b0, sum2r_q};
    end_q   <= {11'd0, chk_mbase} + {1'b0, span_q};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_step_q <= 3'd0;
    end else if (cmd_xf_valid && dma_xf_ready) begin
      chk_step_q <= 3'd1;
    end else if (chk_step_q != 3'd0 && !chk_last) begin
      chk_step_q <= chk_step_q + 3'd1;
    end else if (chk_finish) begin
      chk_step_q <= 3'd0;
    end
  end

  // Hold a refusal until it is reported
  reg [MLD_XF_ID_W-1:0] refuse_id_q;
  reg refuse_tag_q;
  reg refuse_dir_q;
  reg [MLD_ERR_W-1:0] refuse_code_q;
  reg [AW-1:0] refuse_addr_q;
  wire refuse_taken;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refuse_valid_q <= 1'b0;
      refuse_id_q    <= {MLD_XF_ID_W{1'b0}};
      refuse_tag_q   <= 1'b0;
      refuse_dir_q   <= 1'b0;
      refuse_code_q  <= MLD_ERR_NONE;
      refuse_addr_q  <= {AW{1'b0}};
    end else if (chk_finish && chk_refuse) begin
      refuse_valid_q <= 1'b1;
      refuse_id_q    <= chk_xf_q[MLD_XF_ID_LSB+:MLD_XF_ID_W];
      refuse_tag_q   <= chk_tag;
      refuse_dir_q   <= chk_dir;
      refuse_code_q  <= chk_code;
      refuse_addr_q  <= chk_mbase;
    end else if (refuse_taken) begin
      refuse_valid_q <= 1'b0;
    end
  end

  // Transfer queues

  wire ldq_valid;
  wire stq_valid;
  wire [MLD_XF_W-1:0] ldq_xf;
  wire [MLD_XF_W-1:0] stq_xf;
  wire ldq_pop;
  wire stq_pop;
  wire [1:0] ldq_count;
  wire [1:0] stq_count;

  mld_fifo #(
      .WIDTH(MLD_XF_W),
      .DEPTH(2)
  ) u_ldq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chk_finish && !chk_refuse && !chk_dir),
      .in_ready (ldq_in_ready),
      .in_data  (chk_xf_q),
      .out_valid(ldq_valid),
      .out_ready(ldq_pop),
      .out_data (ldq_xf),
      .count    (ldq_count)
  );

  mld_fifo #(
      .WIDTH(MLD_XF_W),
      .DEPTH(2)
  ) u_stq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chk_finish && !chk_refuse && chk_dir),
      .in_ready (stq_in_ready),
      .in_data  (chk_xf_q),
      .out_valid(stq_valid),
      .out_ready(stq_pop),
      .out_data (stq_xf),
      .count    (stq_count)
  );

  // Tags: halted after an error, aborting on request

  reg [1:0] halted_q;
  reg [1:0] aborting_q;
  reg [7:0] live_q[0:1];
  wire [1:0] tag_stop = halted_q | aborting_q;

  // Transfer slots, one table per direction

  reg [MLD_DMA_SLOTS-1:0] ld_used_q;
  reg [MLD_DMA_SLOTS-1:0] ld_issued_q;
  reg [MLD_DMA_SLOTS-1:0] ld_tag_q;
  reg [MLD_XF_ID_W-1:0] ld_id_q[0:MLD_DMA_SLOTS-1];
  reg [OUT_W-1:0] ld_out_q[0:MLD_DMA_SLOTS-1];
  reg [MLD_ERR_W-1:0] ld_err_q[0:MLD_DMA_SLOTS-1];
  reg [AW-1:0] ld_addr_q[0:MLD_DMA_SLOTS-1];

  reg [MLD_DMA_SLOTS-1:0] st_used_q;
  reg [MLD_DMA_SLOTS-1:0] st_issued_q;
  reg [MLD_DMA_SLOTS-1:0] st_tag_q;
  reg [MLD_XF_ID_W-1:0] st_id_q[0:MLD_DMA_SLOTS-1];
  reg [OUT_W-1:0] st_out_q[0:MLD_DMA_SLOTS-1];
  reg [MLD_ERR_W-1:0] st_err_q[0:MLD_DMA_SLOTS-1];
  reg [AW-1:0] st_addr_q[0:MLD_DMA_SLOTS-1];
  reg [15:0] st_beats_q[0:MLD_DMA_SLOTS-1];
  reg [MLD_DMA_SLOTS*MLD_XF_STRB_W-1:0] st_strb_q;

  reg [MLD_DMA_SLOT_W-1:0] ld_free_slot;
  reg [MLD_DMA_SLOT_W-1:0] st_free_slot;
  integer slot0;
  integer slot1;
  integer slot2;
  integer slot3;
  always @* begin
    ld_free_slot = {MLD_DMA_SLOT_W{1'b0}};
    st_free_slot = {MLD_DMA_SLOT_W{1'b0}};
    for (slot0 = MLD_DMA_SLOTS - 1; slot0 >= 0; slot0 = slot0 - 1) begin
      if (!ld_used_q[slot0]) begin
        ld_free_slot = slot0[MLD_DMA_SLOT_W-1:0];
      end
      if (!st_used_q[slot0]) begin
        st_free_slot = slot0[MLD_DMA_SLOT_W-1:0];
      end
    end
  end

  // Start transfers, dropping those of a stopped tag
  wire ld_gen_ready;
  wire st_gen_ready;
  wire ldq_tag = ldq_xf[MLD_XF_TAG];
  wire stq_tag = stq_xf[MLD_XF_TAG];
  wire ldq_drop = ldq_valid && tag_stop[ldq_tag];
  wire stq_drop = stq_valid && tag_stop[stq_tag];
  wire ld_start = ldq_valid && !ldq_drop && ld_gen_ready && !(&ld_used_q);
  wire st_start = stq_valid && !stq_drop && st_gen_ready && !(&st_used_q);

  assign ldq_pop = ldq_drop || ld_start;
  assign stq_pop = stq_drop || st_start;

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
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (rd_alloc_valid),
      .alloc_id        (rd_alloc_id),
      .alloc_desc      (rd_alloc_desc),
      .alloc_maddr     (ld_burst_maddr),
      .alloc_saddr     (ld_burst_saddr),
      .alloc_slot      (ld_burst_slot),
      .alloc_tag       (ld_tag_q[ld_burst_slot]),
      .alloc_run_end   (ld_burst_run_end),
      .alloc_lanes     (ld_burst_lanes),
      .tag_stop        (tag_stop),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .id_free_valid   (rd_free_valid),
      .id_free_id      (rd_free_id),
      .dsc_rsp_valid   (dma_dsc_rsp_valid),
      .dsc_rsp_data    (dma_dsc_rsp_data),
      .dsc_rsp_last    (dma_dsc_rsp_last),
      .dsc_rsp_err     (dma_dsc_rsp_err),
      .err_valid       (rd_err_valid),
      .err_slot        (rd_err_slot),
      .err_code        (rd_err_code),
      .err_addr        (rd_err_addr),
      .spm_req_valid   (r_spm_valid),
      .spm_req_ready   (r_spm_ready),
      .spm_req_addr    (r_spm_addr),
      .spm_req_wdata   (r_spm_wdata),
      .spm_req_wmask   (r_spm_wmask),
      .burst_done_valid(ld_burst_done),
      .burst_done_slot (ld_burst_done_slot),
      .r_state         (r_state)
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
  wire s_spm_ready;
  wire [SPM_AW-1:0] s_spm_addr;
  wire staged_valid;
  wire staged_ready;
  wire [REC_W-1:0] staged_rec;
  wire [1:0] buf_pop;
  wire buf_sel;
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
      .buf_data      (buf_data),
      .stage_state   (stage_state)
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
  wire [MLD_DMA_SLOTS-1:0] st_slot_stop;

  genvar gslot;
  generate
    for (gslot = 0; gslot < MLD_DMA_SLOTS; gslot = gslot + 1) begin : g_slot_stop
      assign st_slot_stop[gslot] = tag_stop[st_tag_q[gslot]];
    end
  endgenerate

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
      .sts_valid    (cmd_sts_req_valid),
      .sts_ready    (dma_sts_req_ready),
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
      .slot_strb   (st_strb_q),
      .sts_take    (cmd_sts_req_valid && dma_sts_req_ready),
      .sts_data    (cmd_sts_req_data),
      .sts_strb    (cmd_sts_req_strb),
      .buf_pop     (buf_pop),
      .buf_sel     (buf_sel),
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
  wire [MLD_DMA_B_STATE_W-1:0] b_state;

  mld_dma_b #(
      .AW(AW)
  ) u_b (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (wr_alloc_valid),
      .alloc_id        (wr_alloc_id),
      .alloc_status    (wr_alloc_status),
      .alloc_slot      (wr_alloc_slot),
      .alloc_maddr     (wr_alloc_maddr),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .id_free_valid   (wr_free_valid),
      .id_free_id      (wr_free_id),
      .sts_done_valid  (sts_done_valid),
      .sts_done_err    (dma_sts_done_err),
      .burst_done_valid(st_burst_done),
      .burst_done_slot (st_burst_done_slot),
      .err_valid       (wr_err_valid),
      .err_slot        (wr_err_slot),
      .err_code        (wr_err_code),
      .err_addr        (wr_err_addr),
      .b_state         (b_state)
  );

  assign dma_sts_done_valid = sts_done_valid;

  // Scratchpad port, shared by load writes and staging reads in turn

  reg  spm_turn_q;
  wire pick_store = s_spm_valid && (!r_spm_valid || spm_turn_q);

  assign dma_spm_req_valid = r_spm_valid || s_spm_valid;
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

  wire ld_burst_take = ld_burst_valid && ld_burst_ready;
  wire st_burst_take = st_burst_valid && st_burst_ready;

  reg [MLD_DMA_SLOTS-1:0] ld_retire;
  reg [MLD_DMA_SLOTS-1:0] st_retire;
  always @* begin
    for (slot1 = 0; slot1 < MLD_DMA_SLOTS; slot1 = slot1 + 1) begin
      ld_retire[slot1] = ld_used_q[slot1] && ld_issued_q[slot1] && (ld_out_q[slot1] == {OUT_W{1'b0}});
      st_retire[slot1] = st_used_q[slot1] && st_issued_q[slot1] && (st_out_q[slot1] == {OUT_W{1'b0}});
    end
  end

  // Pick one finished transfer per cycle: refusal, then loads, then stores
  reg pick_valid;
  reg pick_store_side;
  reg [MLD_DMA_SLOT_W-1:0] pick_slot;
  always @* begin
    pick_valid = 1'b0;
    pick_store_side = 1'b0;
    pick_slot = {MLD_DMA_SLOT_W{1'b0}};
    for (slot2 = MLD_DMA_SLOTS - 1; slot2 >= 0; slot2 = slot2 - 1) begin
      if (st_retire[slot2]) begin
        pick_valid = 1'b1;
        pick_store_side = 1'b1;
        pick_slot = slot2[MLD_DMA_SLOT_W-1:0];
      end
    end
    for (slot2 = MLD_DMA_SLOTS - 1; slot2 >= 0; slot2 = slot2 - 1) begin
      if (ld_retire[slot2]) begin
        pick_valid = 1'b1;
        pick_store_side = 1'b0;
        pick_slot = slot2[MLD_DMA_SLOT_W-1:0];
      end
    end
  end

  assign refuse_taken = refuse_valid_q;
  wire retire_now = pick_valid && !refuse_valid_q;
  wire retire_tag = pick_store_side ? st_tag_q[pick_slot] : ld_tag_q[pick_slot];
  wire [MLD_ERR_W-1:0] retire_err = pick_store_side ? st_err_q[pick_slot] : ld_err_q[pick_slot];
  wire retire_silent = tag_stop[retire_tag] && (retire_err == MLD_ERR_NONE);

  // Record the first error of a tag, ignoring later ones until the tag drains
  wire ld_err_event = rd_err_valid && !tag_stop[ld_tag_q[rd_err_slot]];
  wire st_werr_event = wr_err_valid && !tag_stop[st_tag_q[wr_err_slot]];
  wire st_perr_event = poison_valid && !tag_stop[st_tag_q[poison_slot]]
                     && !(st_werr_event && (st_tag_q[wr_err_slot] == st_tag_q[poison_slot]));
  wire ld_err_tag = ld_tag_q[rd_err_slot];
  wire st_werr_tag = st_tag_q[wr_err_slot];
  wire st_perr_tag = st_tag_q[poison_slot];
  wire st_werr_kept = st_werr_event && !(ld_err_event && (ld_err_tag == st_werr_tag));
  wire st_perr_kept = st_perr_event && !(ld_err_event && (ld_err_tag == st_perr_tag));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_used_q   <= {MLD_DMA_SLOTS{1'b0}};
      ld_issued_q <= {MLD_DMA_SLOTS{1'b0}};
      ld_tag_q    <= {MLD_DMA_SLOTS{1'b0}};
      st_used_q   <= {MLD_DMA_SLOTS{1'b0}};
      st_issued_q <= {MLD_DMA_SLOTS{1'b0}};
      st_tag_q    <= {MLD_DMA_SLOTS{1'b0}};
      for (slot3 = 0; slot3 < MLD_DMA_SLOTS; slot3 = slot3 + 1) begin
        ld_out_q[slot3]   <= {OUT_W{1'b0}};
        ld_err_q[slot3]   <= MLD_ERR_NONE;
        st_out_q[slot3]   <= {OUT_W{1'b0}};
        st_err_q[slot3]   <= MLD_ERR_NONE;
        st_beats_q[slot3] <= 16'd0;
      end
    end else begin
      for (slot3 = 0; slot3 < MLD_DMA_SLOTS; slot3 = slot3 + 1) begin
        ld_out_q[slot3] <= ld_out_q[slot3]
                        + {{(OUT_W - 1) {1'b0}}, ld_burst_take && (ld_burst_slot == slot3[MLD_DMA_SLOT_W-1:0])}
                        - {{(OUT_W - 1) {1'b0}}, ld_burst_done && (ld_burst_done_slot == slot3[MLD_DMA_SLOT_W-1:0])};
        st_out_q[slot3] <= st_out_q[slot3]
                        + {{(OUT_W - 1) {1'b0}}, st_burst_take && (st_burst_slot == slot3[MLD_DMA_SLOT_W-1:0])}
                        - {{(OUT_W - 1) {1'b0}}, st_burst_done && (st_burst_done_slot == slot3[MLD_DMA_SLOT_W-1:0])}
                        - {{(OUT_W - 1) {1'b0}}, drop_valid && (drop_slot == slot3[MLD_DMA_SLOT_W-1:0])};
        if (w_beat_valid && (w_beat_slot == slot3[MLD_DMA_SLOT_W-1:0])) begin
          st_beats_q[slot3] <= st_beats_q[slot3] + 16'd1;
        end
      end

      if (ld_gen_done) begin
        ld_issued_q[ld_gen_done_slot] <= 1'b1;
      end
      if (st_gen_done) begin
        st_issued_q[st_gen_done_slot] <= 1'b1;
      end

      if (ld_err_event) begin
        ld_err_q[rd_err_slot] <= rd_err_code;
      end
      if (st_werr_kept) begin
        st_err_q[wr_err_slot] <= wr_err_code;
      end else if (st_perr_kept) begin
        st_err_q[poison_slot] <= MLD_ERR_POISON;
      end

      if (retire_now && !pick_store_side) begin
        ld_used_q[pick_slot] <= 1'b0;
      end
      if (retire_now && pick_store_side) begin
        st_used_q[pick_slot] <= 1'b0;
      end

      if (ld_start) begin
        ld_used_q[ld_free_slot]   <= 1'b1;
        ld_issued_q[ld_free_slot] <= 1'b0;
        ld_tag_q[ld_free_slot]    <= ldq_tag;
        ld_err_q[ld_free_slot]    <= MLD_ERR_NONE;
      end
      if (st_start) begin
        st_used_q[st_free_slot]   <= 1'b1;
        st_issued_q[st_free_slot] <= 1'b0;
        st_tag_q[st_free_slot]    <= stq_tag;
        st_err_q[st_free_slot]    <= MLD_ERR_NONE;
        st_beats_q[st_free_slot]  <= 16'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (ld_err_event) begin
      ld_addr_q[rd_err_slot] <= rd_err_addr;
    end
    if (st_werr_kept) begin
      st_addr_q[wr_err_slot] <= wr_err_addr;
    end else if (st_perr_kept) begin
      st_addr_q[poison_slot] <= {{(AW - SPM_AW) {1'b0}}, poison_addr};
    end
    if (ld_start) begin
      ld_id_q[ld_free_slot] <= ldq_xf[MLD_XF_ID_LSB+:MLD_XF_ID_W];
    end
    if (st_start) begin
      st_id_q[st_free_slot] <= stq_xf[MLD_XF_ID_LSB+:MLD_XF_ID_W];
      st_strb_q[st_free_slot*MLD_XF_STRB_W+:MLD_XF_STRB_W] <= stq_xf[MLD_XF_STRB_LSB+:MLD_XF_STRB_W];
    end
  end

  // Report completions
  reg done_valid_q;
  reg [MLD_XF_ID_W-1:0] done_id_q;
  reg done_tag_q;
  reg done_dir_q;
  reg [MLD_ERR_W-1:0] done_err_q;
  reg [AW-1:0] done_addr_q;
  reg beats_valid_q;
  reg [15:0] beats_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q  <= 1'b0;
      done_id_q     <= {MLD_XF_ID_W{1'b0}};
      done_tag_q    <= 1'b0;
      done_dir_q    <= 1'b0;
      done_err_q    <= MLD_ERR_NONE;
      done_addr_q   <= {AW{1'b0}};
      beats_valid_q <= 1'b0;
      beats_q       <= 16'd0;
    end else begin
      done_valid_q  <= refuse_valid_q || (retire_now && !retire_silent);
      beats_valid_q <= !refuse_valid_q && retire_now && !retire_silent && pick_store_side;
      beats_q       <= st_beats_q[pick_slot];
      if (refuse_valid_q) begin
        done_id_q   <= refuse_id_q;
        done_tag_q  <= refuse_tag_q;
        done_dir_q  <= refuse_dir_q;
        done_err_q  <= refuse_code_q;
        done_addr_q <= refuse_addr_q;
      end else begin
        done_id_q <= pick_store_side ? st_id_q[pick_slot] : ld_id_q[pick_slot];
        done_tag_q <= retire_tag;
        done_dir_q <= pick_store_side;
        done_err_q <= retire_err;
        done_addr_q <= (retire_err == MLD_ERR_NONE) ? {AW{1'b0}}
                     : (pick_store_side ? st_addr_q[pick_slot] : ld_addr_q[pick_slot]);
      end
    end
  end

  assign dma_xf_done_valid = done_valid_q;
  assign dma_xf_done_id = done_id_q;
  assign dma_xf_done_tag = done_tag_q;
  assign dma_xf_done_dir = done_dir_q;
  assign dma_xf_done_err = done_err_q;
  assign dma_xf_done_addr = done_addr_q;
  assign dma_st_beats_valid = beats_valid_q;
  assign dma_st_beats = beats_q;
  assign dma_st_id = done_id_q;
  assign dma_st_tag = done_tag_q;

  // Tag life: count transfers from acceptance to retirement

  wire accept_xf = cmd_xf_valid && dma_xf_ready;
  wire accept_tag = cmd_xf[MLD_XF_TAG];
  reg abort_done_q;
  wire [1:0] abort_ready;
  wire [1:0] abort_fire;

  // Finish one abort per cycle, tag 0 first
  assign abort_fire = {abort_ready[1] && !abort_ready[0], abort_ready[0]};

  genvar gtag;
  generate
    for (gtag = 0; gtag < 2; gtag = gtag + 1) begin : g_tag
      localparam [0:0] TAG = gtag;

      wire error_here = (ld_err_event && (ld_err_tag == TAG)) || (st_werr_kept && (st_werr_tag == TAG))
                      || (st_perr_kept && (st_perr_tag == TAG));

      assign abort_ready[gtag] = aborting_q[gtag] && (live_q[gtag] == 8'd0);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          halted_q[gtag]   <= 1'b0;
          aborting_q[gtag] <= 1'b0;
          live_q[gtag]     <= 8'd0;
        end else begin
          live_q[gtag] <= live_q[gtag]
                        + {7'd0, accept_xf && (accept_tag == TAG)}
                        - {7'd0, refuse_valid_q && (refuse_tag_q == TAG)}
                        - {7'd0, retire_now && (retire_tag == TAG)}
                        - {7'd0, ldq_drop && (ldq_tag == TAG)}
                        - {7'd0, stq_drop && (stq_tag == TAG)};
          if (error_here) begin
            halted_q[gtag] <= 1'b1;
          end else if (live_q[gtag] == 8'd0) begin
            halted_q[gtag] <= 1'b0;
          end
          if (cmd_abort_valid && (cmd_abort_tag == TAG)) begin
            aborting_q[gtag] <= 1'b1;
          end else if (abort_fire[gtag]) begin
            aborting_q[gtag] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_done_q <= 1'b0;
    end else begin
      abort_done_q <= |abort_fire;
    end
  end

  assign dma_abort_done = abort_done_q;

  // Shadow-comparable channel state
  assign dma_rd_state   = {ar_state, r_state};
  assign dma_wr_state   = {aw_state, w_state, b_state};

  // Queue occupancy and generator status are kept for the bound checker
  wire unused_status = &{1'b0, ld_burst_run_beat, ldq_count, stq_count, ld_gen_busy, st_gen_busy, stage_state};

  // Duplicate completion valids for mld_saf
  // Keep the duplicate inverted, because synthesis merges two flops with the same input and reset.
  (* keep *)
  reg done_valid_dup_n_q;
  (* keep *)
  reg beats_valid_dup_n_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_dup_n_q  <= 1'b1;
      beats_valid_dup_n_q <= 1'b1;
    end else begin
      done_valid_dup_n_q  <= !(refuse_valid_q || (retire_now && !retire_silent));
      beats_valid_dup_n_q <= !(!refuse_valid_q && retire_now && !retire_silent && pick_store_side);
    end
  end

  assign dma_xf_done_valid_dup = !done_valid_dup_n_q;
  assign dma_st_beats_valid_dup = !beats_valid_dup_n_q;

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
    ld_tag_q[ld_burst_slot],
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
    cmd_sts_req_valid,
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
    st_strb_q,
    cmd_sts_req_valid && dma_sts_req_ready,
    cmd_sts_req_data,
    cmd_sts_req_strb,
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

  // Duplicate abort answer for mld_saf
  // Keep the duplicate inverted, because synthesis merges two flops with the same input and reset.
  (* keep *)
  reg abort_done_dup_n_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_done_dup_n_q <= 1'b1;
    end else begin
      abort_done_dup_n_q <= !(abort_ready[0] || abort_ready[1]);
    end
  end

  assign dma_abort_done_dup = !abort_done_dup_n_q;

endmodule
