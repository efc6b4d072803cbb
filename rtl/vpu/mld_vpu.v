// Post-processor

module mld_vpu (
    clk,
    rst_n,
    rcv_iss_valid,
    feed_iss_ready,
    rcv_iss_slot,
    rcv_iss_tile,
    cmd_vcfg,
    cmd_ccfg,
    acc_out_valid,
    acc_out_tag,
    acc_out_data,
    vpu_credit,
    chk_dump_valid,
    chk_dump_slot,
    chk_dump_index,
    chk_dump_data,
    feed_win_valid,
    vpu_win_ready,
    feed_win_slot,
    feed_win_kind,
    feed_win_tap,
    feed_win_plast,
    feed_win_rlast,
    feed_win_tlast,
    feed_win_data,
    feed_win_par,
    vpu_rd_req_valid,
    spm_vrd_req_ready,
    vpu_rd_req_addr,
    spm_vrd_rsp_valid,
    spm_vrd_rsp_data,
    spm_vrd_rsp_poison,
    vpu_wr_req_valid,
    spm_vwr_req_ready,
    vpu_wr_req_addr,
    vpu_wr_req_wdata,
    vpu_wr_req_wmask,
    vpu_tend_valid,
    vpu_tend_slot,
    vpu_tend_lane_ok,
    vpu_tend_wcount,
    vpu_tend_wacc,
    vpu_tend_poison,
    vpu_tend_lane,
    vpu_tend_dexc,
    vpu_row_valid,
    vpu_row_slot,
    vpu_wr_slot,
    vpu_tend_valid_dup,
    vpu_wr_req_valid_dup,
    vpu_tend_tap,
    vpu_tend_state,
    vpu_rd_req_valid_dup
);
  parameter ROWS = 32;
  parameter DCOLS = 32;
  parameter SPM_KIB = 512;
  parameter L = 3;

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_vpu_defs.vh"
  `include "mld_vpu_lane.vh"
  `include "mld_chk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SPAW = $clog2(SPM_KIB * 1024);
  localparam DATA_W = DCOLS * 32;
  localparam LANE_LOG = $clog2(DCOLS);
  localparam CREDITS = 2 * L * ROWS + 64;
  localparam IB_CNT_W = $clog2(CREDITS + 2);
  localparam RES_DEPTH = MLD_VPU_WFIFO_DEPTH;
  localparam RES_W = DATA_W + MLD_SLOT_W + 9;
  localparam RES_CNT_W = $clog2(RES_DEPTH + 1);
  localparam SRC_DEPTH = 16;
  localparam RS_CNT_W = $clog2(MLD_VPU_RES_DEPTH + 1);
  localparam [1:0] RD_PARAM = 2'd0;
  localparam [1:0] RD_WEIGHT = 2'd1;
  localparam [1:0] RD_RES = 2'd2;

  // Weight of one for pooling taps: FP 128 * 2^(153-160), INT 1
  localparam [MLD_OP_W-1:0] POOL_ONE_FP = {4'd0, 9'd153, 8'h80};
  localparam [MLD_OP_W-1:0] POOL_ONE_INT = {4'd0, 9'd0, 8'h01};

  input clk;
  input rst_n;
  input rcv_iss_valid;
  input feed_iss_ready;
  input [MLD_SLOT_W-1:0] rcv_iss_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the fields that shape the output are read
  input [MLD_TC_W-1:0] rcv_iss_tile;
  input [2*MLD_VCFG_W-1:0] cmd_vcfg;
  input [2*MLD_CCFG_W-1:0] cmd_ccfg;
  input [MLD_RT_W-1:0] acc_out_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  input acc_out_valid;
  input [DATA_W-1:0] acc_out_data;
  output vpu_credit;
  input chk_dump_valid;
  input [MLD_SLOT_W-1:0] chk_dump_slot;
  input [MLD_VPU_DUMP_IDX_W-1:0] chk_dump_index;
  input [31:0] chk_dump_data;
  input feed_win_valid;
  output vpu_win_ready;
  input [MLD_SLOT_W-1:0] feed_win_slot;
  input [MLD_WK_W-1:0] feed_win_kind;
  input [MLD_WTAP_W-1:0] feed_win_tap;
  input feed_win_plast;
  input feed_win_rlast;
  input feed_win_tlast;
  input [DCOLS*MLD_WOP_W-1:0] feed_win_data;
  input [DCOLS-1:0] feed_win_par;
  output vpu_rd_req_valid;
  input spm_vrd_req_ready;
  output [SPAW-1:0] vpu_rd_req_addr;
  input spm_vrd_rsp_valid;
  input [511:0] spm_vrd_rsp_data;
  input [15:0] spm_vrd_rsp_poison;
  output vpu_wr_req_valid;
  input spm_vwr_req_ready;
  output [SPAW-1:0] vpu_wr_req_addr;
  output [511:0] vpu_wr_req_wdata;
  output [15:0] vpu_wr_req_wmask;
  output vpu_tend_valid;
  output [MLD_SLOT_W-1:0] vpu_tend_slot;
  output vpu_tend_lane_ok;
  output [15:0] vpu_tend_wcount;
  output vpu_tend_wacc;
  output vpu_tend_poison;
  output [7:0] vpu_tend_lane;
  output vpu_tend_dexc;
  output vpu_row_valid;
  output [MLD_SLOT_W-1:0] vpu_row_slot;
  output [MLD_SLOT_W-1:0] vpu_wr_slot;
  output vpu_tend_valid_dup;
  output vpu_wr_req_valid_dup;
  output [1+MLD_SLOT_W+MLD_SLOTS-1:0] vpu_tend_tap;
  output [2*MLD_SLOTS+1+MLD_SLOT_W-1:0] vpu_tend_state;
  output vpu_rd_req_valid_dup;

  integer s0;
  integer s1;

  // Tile table, captured on the issue handshake
  reg [MLD_SLOTS-1:0] sl_active_q;
  reg [MLD_SLOTS-1:0] sl_sent_q;
  reg [MLD_SLOTS-1:0] sl_lane_ok_q;
  reg [MLD_SLOTS-1:0] sl_intm_q;
  reg [MLD_SLOTS-1:0] sl_relu_q;
  reg [MLD_SLOTS-1:0] sl_clip_q;
  reg [MLD_SLOTS-1:0] sl_two_q;
  reg [MLD_SLOTS-1:0] sl_lost_q;
  reg [4:0] sl_place_q[0:MLD_SLOTS-1];
  reg [MLD_TC_NCOLS_W-1:0] sl_ncols_q[0:MLD_SLOTS-1];
  reg [8:0] sl_mrows_q[0:MLD_SLOTS-1];
  reg [SPAW-1:0] sl_sbase_q[0:MLD_SLOTS-1];
  reg [SPAW-1:0] sl_rbase_q[0:MLD_SLOTS-1];
  reg [2:0] sl_ofmt_q[0:MLD_SLOTS-1];
  reg [7:0] sl_zp_q[0:MLD_SLOTS-1];
  reg [7:0] sl_clo_q[0:MLD_SLOTS-1];
  reg [7:0] sl_chi_q[0:MLD_SLOTS-1];
  reg [15:0] sl_dump_q[0:MLD_SLOTS-1];
  reg [8:0] sl_rows_done_q[0:MLD_SLOTS-1];
  reg [15:0] sl_dump_done_q[0:MLD_SLOTS-1];
  reg [15:0] sl_wr_gen_q[0:MLD_SLOTS-1];
  reg [15:0] sl_wr_acc_q[0:MLD_SLOTS-1];
  reg [MLD_SLOTS-1:0] sl_pool_q;
  reg [MLD_SLOTS-1:0] sl_avg_q;
  reg [MLD_SLOTS-1:0] sl_wcheck_q;
  reg [MLD_SLOTS-1:0] sl_res_q;
  reg [MLD_SLOTS-1:0] sl_streamed_q;
  reg [MLD_SLOTS-1:0] sl_dexc_q;
  reg [7:0] sl_fail_lane_q[0:MLD_SLOTS-1];
  reg [8:0] sl_checks_q[0:MLD_SLOTS-1];
  reg [MLD_CHK_KAPPA_W-1:0] sl_kappa_q[0:MLD_SLOTS-1];
  reg [MLD_CHK_NTERM_W-1:0] sl_nterm_q[0:MLD_SLOTS-1];

  wire issue = rcv_iss_valid && feed_iss_ready;
  wire iss_tag = rcv_iss_tile[MLD_TC_TAG];
  wire [MLD_VCFG_W-1:0] iss_cfg = iss_tag ? cmd_vcfg[MLD_VCFG_W+:MLD_VCFG_W] : cmd_vcfg[0+:MLD_VCFG_W];
  wire [2:0] iss_ofmt = iss_cfg[MLD_VC_OFMT_LSB+:MLD_VC_OFMT_W];
  wire iss_intm = (rcv_iss_tile[MLD_TC_FMTA_LSB+:MLD_FMT_W] == MLD_FMT_INT8);
  wire [1:0] iss_opk = rcv_iss_tile[MLD_TC_OPK_LSB+:MLD_TC_OPK_W];
  wire iss_pool = (iss_opk == MLD_OPK_POOL);
  wire iss_dw = (iss_opk == MLD_OPK_DW);
  wire iss_need = !iss_pool && (iss_intm ? (iss_ofmt == MLD_OFMT_INT8) :
      ((iss_ofmt == MLD_OFMT_E4M3) || (iss_ofmt == MLD_OFMT_E5M2) || (iss_ofmt == MLD_OFMT_BF16)));
  wire [MLD_CCFG_W-1:0] iss_ccfg = iss_tag ? cmd_ccfg[MLD_CCFG_W+:MLD_CCFG_W] : cmd_ccfg[0+:MLD_CCFG_W];
  wire [MLD_CC_F_W-1:0] iss_kh = iss_ccfg[MLD_CC_KH_LSB+:MLD_CC_F_W];
  wire [MLD_CC_F_W-1:0] iss_kw = iss_ccfg[MLD_CC_KW_LSB+:MLD_CC_F_W];
  wire [MLD_WTAP_W-1:0] iss_taps = {1'b0, iss_kh} * {1'b0, iss_kw};
  wire [MLD_CC_OW_W-1:0] iss_ow = iss_ccfg[MLD_CC_OW_LSB+:MLD_CC_OW_W];
  wire iss_res = iss_cfg[MLD_VC_RES] && !iss_pool;
  wire [1:0] iss_size = (iss_ofmt == MLD_OFMT_INT32) || (iss_ofmt == MLD_OFMT_FP32) ? 2'd2 :
      ((iss_ofmt == MLD_OFMT_BF16) ? 2'd1 : 2'd0);

  // Identity thresholds, 2T + 2 ceil(OW/4) + 10 and T (2 OW + 2) + OW + 8
  wire [MLD_CHK_KAPPA_W-1:0] iss_kappa = {{(MLD_CHK_KAPPA_W - MLD_WTAP_W - 1) {1'b0}}, iss_taps, 1'b0} +
      {{(MLD_CHK_KAPPA_W - MLD_CC_OW_W + 1) {1'b0}}, iss_ow[MLD_CC_OW_W-1:2], 1'b0} +
      ((iss_ow[1:0] != 2'd0) ? 17'd12 : 17'd10);
  wire [MLD_CHK_NTERM_W-1:0] iss_nterm = {{(MLD_CHK_NTERM_W - MLD_WTAP_W) {1'b0}}, iss_taps} *
      {{(MLD_CHK_NTERM_W - MLD_CC_OW_W - 1) {1'b0}}, iss_ow, 1'b0} +
      {{(MLD_CHK_NTERM_W - MLD_WTAP_W - 1) {1'b0}}, iss_taps, 1'b0} +
      {{(MLD_CHK_NTERM_W - MLD_CC_OW_W) {1'b0}}, iss_ow} + 21'd8;
  wire [4:0] iss_place = rcv_iss_tile[MLD_TC_N0_LSB+:5];
  wire [MLD_TC_NCOLS_W-1:0] iss_ncols = rcv_iss_tile[MLD_TC_NCOLS_LSB+:MLD_TC_NCOLS_W];
  wire [10:0] iss_group = rcv_iss_tile[MLD_TC_N0_LSB+5+:11];
  wire [SPAW-1:0] iss_rbase = rcv_iss_tile[MLD_TC_SBASE_LSB+:SPAW] + iss_cfg[MLD_VC_DBASE_LSB+:SPAW];
  wire [SPAW-1:0] iss_pbase = iss_cfg[MLD_VC_PBASE_LSB+:SPAW];
  wire [SPAW-1:0] iss_gbase = iss_pbase + ({{(SPAW - 11) {1'b0}}, iss_group} << 8) +
      ({{(SPAW - 11) {1'b0}}, iss_group} << 7);

  // Input buffer
  wire ib_valid;
  wire ib_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only slot and row of the tag are needed after the buffer
  wire [MLD_RT_W-1:0] ib_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DATA_W-1:0] ib_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy is for the bound checker
  wire [IB_CNT_W-1:0] ib_count;
  wire ib_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  mld_vpu_ibuf #(
      .DCOLS(DCOLS),
      .ROWS (ROWS),
      .L    (L)
  ) u_ibuf (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(acc_out_valid),
      .in_tag(acc_out_tag),
      .in_data(acc_out_data),
      .out_valid(ib_valid),
      .out_ready(ib_ready),
      .out_tag(ib_tag),
      .out_data(ib_data),
      .buf_credit(vpu_credit),
      .buf_count(ib_count),
      .buf_overflow(ib_overflow)
  );

  // Parameter fetch
  wire [MLD_SLOTS-1:0] par_ready;
  wire [MLD_SLOTS-1:0] par_poison;
  wire [MLD_SLOTS*DATA_W-1:0] par_bias;
  wire [MLD_SLOTS*DATA_W-1:0] par_scale;
  wire [MLD_SLOTS*DCOLS*6-1:0] par_shift;
  // Requester duplicates of the read valid for mld_saf
  wire par_req_valid_dup;
  wire wg_req_valid_dup;
  wire rs_req_valid_dup;

  wire par_req_valid;
  wire par_req_ready;
  wire [SPAW-1:0] par_req_addr;
  wire par_rsp_valid;

  mld_vpu_param #(
      .DCOLS  (DCOLS),
      .SPM_KIB(SPM_KIB)
  ) u_param (
      .clk(clk),
      .rst_n(rst_n),
      .par_iss_valid(issue),
      .par_iss_slot(rcv_iss_slot),
      .par_iss_place(iss_place),
      .par_iss_ncols(iss_ncols),
      .par_iss_base(iss_gbase),
      .par_iss_need(iss_need),
      .par_iss_fp(!iss_intm),
      .vpu_rd_req_valid(par_req_valid),
      .spm_vrd_req_ready(par_req_ready),
      .vpu_rd_req_addr(par_req_addr),
      .spm_vrd_rsp_valid(par_rsp_valid),
      .spm_vrd_rsp_data(spm_vrd_rsp_data),
      .spm_vrd_rsp_poison(spm_vrd_rsp_poison),
      .par_ready(par_ready),
      .par_poison(par_poison),
      .par_bias(par_bias),
      .par_scale(par_scale),
      .par_shift(par_shift),
      .vpu_rd_req_valid_dup(par_req_valid_dup)
  );

  // Depthwise weights
  wire wg_req_valid;
  wire wg_req_ready;
  wire [SPAW-1:0] wg_req_addr;
  wire wg_rsp_valid;
  wire [MLD_SLOTS-1:0] wg_ready;
  wire [MLD_SLOTS-1:0] wg_poison;
  wire [DCOLS*MLD_OP_W-1:0] win_weights;
  wire [MLD_SLOT_W-1:0] wo_slot;
  wire [DCOLS*32-1:0] wo_tapsum;

  mld_vpu_wgt #(
      .DCOLS  (DCOLS),
      .SPM_KIB(SPM_KIB)
  ) u_wgt (
      .clk(clk),
      .rst_n(rst_n),
      .wg_iss_valid(issue),
      .wg_iss_slot(rcv_iss_slot),
      .wg_iss_need(iss_dw),
      .wg_iss_base(rcv_iss_tile[MLD_TC_BBASE_LSB+:SPAW]),
      .wg_iss_taps(iss_taps),
      .wg_iss_fmt(rcv_iss_tile[MLD_TC_FMTB_LSB+:MLD_FMT_W]),
      .wg_iss_place(iss_place),
      .wg_iss_ncols(iss_ncols),
      .wg_req_valid(wg_req_valid),
      .wg_req_ready(wg_req_ready),
      .wg_req_addr(wg_req_addr),
      .wg_rsp_valid(wg_rsp_valid),
      .wg_rsp_data(spm_vrd_rsp_data),
      .wg_rsp_poison(spm_vrd_rsp_poison),
      .wg_ready(wg_ready),
      .wg_poison(wg_poison),
      .wg_rd_slot(feed_win_slot),
      .wg_rd_tap(feed_win_tap),
      .wg_rd_weights(win_weights),
      .wg_ts_slot(wo_slot),
      .wg_tapsum(wo_tapsum),
      .wg_req_valid_dup(wg_req_valid_dup)
  );

  // Residual rows, in issue order
  wire rs_req_valid;
  wire rs_req_ready;
  wire [SPAW-1:0] rs_req_addr;
  wire rs_rsp_valid;
  wire rs_row_valid;
  wire [MLD_SLOT_W-1:0] rs_row_slot;
  wire [DATA_W-1:0] rs_row_data;
  wire rs_row_pop;
  wire [RS_CNT_W-1:0] rs_row_count;
  wire [MLD_SLOTS-1:0] rs_poison;

  mld_vpu_res #(
      .DCOLS  (DCOLS),
      .SPM_KIB(SPM_KIB)
  ) u_res_rows (
      .clk(clk),
      .rst_n(rst_n),
      .rs_iss_valid(issue),
      .rs_iss_slot(rcv_iss_slot),
      .rs_iss_need(iss_res),
      .rs_iss_base(rcv_iss_tile[MLD_TC_SBASE_LSB+:SPAW] + iss_cfg[MLD_VC_ROFS_LSB+:SPAW]),
      .rs_iss_mrows(rcv_iss_tile[MLD_TC_MROWS_LSB+:MLD_TC_MROWS_W]),
      .rs_iss_place(iss_place),
      .rs_iss_ncols(iss_ncols),
      .rs_iss_two(mld_vpu_two_blocks(iss_place, iss_ncols)),
      .rs_iss_size(iss_size),
      .rs_req_valid(rs_req_valid),
      .rs_req_ready(rs_req_ready),
      .rs_req_addr(rs_req_addr),
      .rs_rsp_valid(rs_rsp_valid),
      .rs_rsp_data(spm_vrd_rsp_data),
      .rs_rsp_poison(spm_vrd_rsp_poison),
      .rs_row_valid(rs_row_valid),
      .rs_row_slot(rs_row_slot),
      .rs_row_data(rs_row_data),
      .rs_row_pop(rs_row_pop),
      .rs_row_count(rs_row_count),
      .rs_poison(rs_poison),
      .rs_req_valid_dup(rs_req_valid_dup)
  );

  // Share the read port, parameters first, and route responses in request order
  wire src_valid;
  wire src_room;
  wire [1:0] src_client;
  /* verilator lint_off UNUSEDSIGNAL */
  // The full flag alone limits outstanding reads
  wire [$clog2(SRC_DEPTH+1)-1:0] src_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] rd_pick = par_req_valid ? RD_PARAM : (wg_req_valid ? RD_WEIGHT : RD_RES);
  wire rd_fire = vpu_rd_req_valid && spm_vrd_req_ready;
  assign vpu_rd_req_valid = src_room && (par_req_valid || wg_req_valid || rs_req_valid);

  // Duplicate read valid for mld_saf, a separate OR of the requester copies
  (* keep *)
  wire rd_req_valid_dup_n = !src_room || !(par_req_valid_dup || wg_req_valid_dup || rs_req_valid_dup);
  assign vpu_rd_req_valid_dup = !rd_req_valid_dup_n;
  assign vpu_rd_req_addr = par_req_valid ? par_req_addr : (wg_req_valid ? wg_req_addr : rs_req_addr);
  assign par_req_ready = spm_vrd_req_ready && src_room;
  assign wg_req_ready = spm_vrd_req_ready && src_room && !par_req_valid;
  assign rs_req_ready = spm_vrd_req_ready && src_room && !par_req_valid && !wg_req_valid;

  mld_fifo #(
      .WIDTH(2),
      .DEPTH(SRC_DEPTH)
  ) u_src (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rd_fire),
      .in_ready(src_room),
      .in_data(rd_pick),
      .out_valid(src_valid),
      .out_ready(spm_vrd_rsp_valid),
      .out_data(src_client),
      .count(src_count)
  );

  assign par_rsp_valid = spm_vrd_rsp_valid && src_valid && (src_client == RD_PARAM);
  assign wg_rsp_valid  = spm_vrd_rsp_valid && src_valid && (src_client == RD_WEIGHT);
  assign rs_rsp_valid  = spm_vrd_rsp_valid && src_valid && (src_client == RD_RES);

  // Window stream
  wire win_fire;
  wire win_claim;
  wire win_fp;
  wire win_pool;
  wire [MLD_VPU_WOP_W-1:0] win_op;
  wire [LANE_LOG-1:0] win_pick;
  wire win_idle;
  wire wo_valid;
  wire [MLD_WK_W-1:0] wo_kind;
  wire [8:0] wo_pixel;
  wire win_go;
  wire wo_row_end;
  wire [1:0] column;
  wire win_room;
  wire [MLD_OP_W-1:0] pool_weight = win_fp ? POOL_ONE_FP : POOL_ONE_INT;

  mld_vpu_win #(
      .DCOLS(DCOLS)
  ) u_win (
      .clk(clk),
      .rst_n(rst_n),
      .feed_win_valid(feed_win_valid),
      .vpu_win_ready(vpu_win_ready),
      .feed_win_slot(feed_win_slot),
      .feed_win_kind(feed_win_kind),
      .feed_win_plast(feed_win_plast),
      .feed_win_rlast(feed_win_rlast),
      .feed_win_tlast(feed_win_tlast),
      .wn_active(sl_active_q),
      .wn_intm(sl_intm_q),
      .wn_pool(sl_pool_q),
      .wn_avg(sl_avg_q),
      .wn_res(sl_res_q),
      .wn_wcheck(sl_wcheck_q),
      .wn_loaded(par_ready & wg_ready),
      .wn_room(win_room),
      .wn_rs_count(rs_row_count),
      .wn_rs_slot(rs_row_slot),
      .wn_fire(win_fire),
      .wn_claim(win_claim),
      .wn_fp(win_fp),
      .wn_pool_tap(win_pool),
      .wn_op(win_op),
      .wn_pick(win_pick),
      .wn_idle(win_idle),
      .wn_out_valid(wo_valid),
      .wn_out_kind(wo_kind),
      .wn_out_slot(wo_slot),
      .wn_out_pixel(wo_pixel),
      .wn_out_data(win_go),
      .wn_row_end(wo_row_end),
      .wn_column(column)
  );

  // Start a row when its parameters and residual are in and the result queue has room
  wire [MLD_SLOT_W-1:0] ib_slot = ib_tag[MLD_RT_SLOT_LSB+:MLD_SLOT_W];
  wire [8:0] ib_row = ib_tag[MLD_RT_ROW_LSB+:MLD_RT_ROW_W];
  reg [RES_CNT_W:0] inflight_q;
  wire [RES_CNT_W-1:0] res_count;
  wire [RES_CNT_W:0] res_used = inflight_q + {1'b0, res_count};
  wire ib_res_ok = !sl_res_q[ib_slot] || (rs_row_valid && (rs_row_slot == ib_slot));
  assign ib_ready = par_ready[ib_slot] && (res_used < RES_DEPTH[RES_CNT_W:0]) && ib_res_ok &&
      win_idle && !win_claim;
  wire row_go = ib_valid && ib_ready;
  assign win_room = res_used < RES_DEPTH[RES_CNT_W:0];
  wire epi_go = row_go || win_go;
  wire [MLD_SLOT_W-1:0] epi_slot = win_go ? wo_slot : ib_slot;
  wire [8:0] epi_row = win_go ? wo_pixel : ib_row;
  wire [LANE_LOG-1:0] check_lane = epi_row[LANE_LOG-1:0];
  wire epi_pool = win_go && sl_pool_q[wo_slot];
  assign rs_row_pop = epi_go && sl_res_q[epi_slot];

  wire [DATA_W-1:0] row_bias = par_bias[epi_slot*DATA_W+:DATA_W];
  wire [DATA_W-1:0] row_scale = par_scale[epi_slot*DATA_W+:DATA_W];
  wire [DCOLS*6-1:0] row_shift = par_shift[epi_slot*DCOLS*6+:DCOLS*6];

  // Main lanes and the rotating check lane, each with its window MAC
  /* verilator lint_off UNUSEDSIGNAL */
  // Every lane runs in step, so lane 0 stands for all of them
  wire [DCOLS:0] lane_valid_out;
  wire [DCOLS:0] mac_valid;
  wire [DCOLS-1:0] wc_valid;
  wire [DCOLS:0] mac_nonfinite;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [(DCOLS+1)*32-1:0] lane_result;
  wire [(DCOLS+1)*32-1:0] mac_sum;
  wire [(DCOLS+1)*32-1:0] mac_scale;
  wire [DCOLS-1:0] wc_id_fail;
  wire [DCOLS-1:0] wc_ones_fail;
  wire [DCOLS-1:0] wc_dexc;

  genvar g;
  generate
    for (g = 0; g <= DCOLS; g = g + 1) begin : g_lane
      wire [LANE_LOG-1:0] pick = (g == DCOLS) ? check_lane : g[LANE_LOG-1:0];
      wire [LANE_LOG-1:0] source = (g == DCOLS) ? win_pick : g[LANE_LOG-1:0];
      wire is_abs = (feed_win_kind == MLD_WK_WABS);
      wire [31:0] epi_acc = win_go ? mac_sum[g*32+:32] : ib_data[pick*32+:32];
      wire [31:0] epi_bias = epi_pool ? (sl_intm_q[wo_slot] ? 32'd0 : MLD_VPU_F32_NEG_ZERO) :
          row_bias[pick*32+:32];
      wire [31:0] epi_scale = epi_pool ? (sl_intm_q[wo_slot] ? 32'd1 : mac_scale[g*32+:32]) :
          row_scale[pick*32+:32];

      mld_vpu_wmac u_wmac (
          .clk(clk),
          .rst_n(rst_n),
          .wm_valid(win_fire),
          .wm_first(feed_win_tap == {MLD_WTAP_W{1'b0}}),
          .wm_last(feed_win_plast),
          .wm_fp(win_fp),
          .wm_op(win_op),
          .wm_abs(is_abs),
          .wm_x(feed_win_data[source*MLD_WOP_W+:MLD_WOP_W]),
          .wm_w(win_pool ? pool_weight : win_weights[source*MLD_OP_W+:MLD_OP_W]),
          .wm_out_valid(mac_valid[g]),
          .wm_sum(mac_sum[g*32+:32]),
          .wm_scale(mac_scale[g*32+:32]),
          .wm_nonfinite(mac_nonfinite[g])
      );

      mld_vpu_lane u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .lane_valid(epi_go),
          .lane_intm(sl_intm_q[epi_slot]),
          .lane_ofmt(sl_ofmt_q[epi_slot]),
          .lane_relu(sl_relu_q[epi_slot] && !epi_pool),
          .lane_clip(sl_clip_q[epi_slot] && !epi_pool),
          .lane_zp(epi_pool ? 8'd0 : sl_zp_q[epi_slot]),
          .lane_clo(sl_clo_q[epi_slot]),
          .lane_chi(sl_chi_q[epi_slot]),
          .lane_acc(epi_acc),
          .lane_bias(epi_bias),
          .lane_scale(epi_scale),
          .lane_shift(epi_pool ? 6'd0 : row_shift[pick*6+:6]),
          .lane_res_en(sl_res_q[epi_slot]),
          .lane_res(rs_row_data[pick*32+:32]),
          .lane_out_valid(lane_valid_out[g]),
          .lane_out(lane_result[g*32+:32])
      );

      if (g < DCOLS) begin : g_check
        mld_vpu_wchk u_wchk (
            .clk(clk),
            .rst_n(rst_n),
            .wc_valid(wo_valid && sl_wcheck_q[wo_slot]),
            .wc_kind(wo_kind),
            .wc_part(column),
            .wc_fp(!sl_intm_q[wo_slot]),
            .wc_value(mac_sum[g*32+:32]),
            .wc_nonfinite(mac_nonfinite[g]),
            .wc_row_end(wo_row_end),
            .wc_kappa(sl_kappa_q[wo_slot]),
            .wc_nterm(sl_nterm_q[wo_slot]),
            .wc_tapsum(wo_tapsum[g*32+:32]),
            .wc_res_valid(wc_valid[g]),
            .wc_id_fail(wc_id_fail[g]),
            .wc_ones_fail(wc_ones_fail[g]),
            .wc_dexc(wc_dexc[g])
        );
      end
    end
  endgenerate

  // Check the parity of every lane of the window stream
  wire [MLD_SLOT_W-1:0] par_slot;
  wire par_tlast;
  wire par_fail;
  wire [7:0] par_lane;

  mld_vpu_wpar #(
      .DCOLS(DCOLS)
  ) u_wpar (
      .clk(clk),
      .rst_n(rst_n),
      .wp_valid(win_fire),
      .wp_slot(feed_win_slot),
      .wp_tlast(feed_win_tlast),
      .wp_ncols(sl_ncols_q[feed_win_slot]),
      .wp_data(feed_win_data),
      .wp_par(feed_win_par),
      .wp_out_slot(par_slot),
      .wp_out_tlast(par_tlast),
      .wp_fail(par_fail),
      .wp_lane(par_lane)
  );

  // Compare the check lane's window result with its lane's
  wire [LANE_LOG-1:0] wo_pick = wo_pixel[LANE_LOG-1:0];
  wire wo_used = ({{(MLD_TC_NCOLS_W - LANE_LOG) {1'b0}}, wo_pick} < sl_ncols_q[wo_slot]);
  wire mac_fail = wo_valid && wo_used && (mac_sum[DCOLS*32+:32] != mac_sum[wo_pick*32+:32]);

  // Collect the identity and weight checks of a row
  reg [MLD_VPU_WCHK_LAT-1:0] wk_valid;
  integer w;
  reg [MLD_SLOT_W-1:0] wk_slot[0:MLD_VPU_WCHK_LAT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_valid <= {MLD_VPU_WCHK_LAT{1'b0}};
      for (w = 0; w < MLD_VPU_WCHK_LAT; w = w + 1) begin
        wk_slot[w] <= {MLD_SLOT_W{1'b0}};
      end
    end else begin
      wk_valid   <= {wk_valid[MLD_VPU_WCHK_LAT-2:0], wo_row_end};
      wk_slot[0] <= wo_slot;
      for (w = 1; w < MLD_VPU_WCHK_LAT; w = w + 1) begin
        wk_slot[w] <= wk_slot[w-1];
      end
    end
  end

  wire chk_done = wk_valid[MLD_VPU_WCHK_LAT-1];
  wire [MLD_SLOT_W-1:0] chk_slot = wk_slot[MLD_VPU_WCHK_LAT-1];
  reg [DCOLS-1:0] chk_used;
  reg chk_any_fail;
  reg chk_any_dexc;
  reg [7:0] chk_lane;
  integer c;

  always @* begin
    chk_any_fail = 1'b0;
    chk_any_dexc = 1'b0;
    chk_lane = MLD_VPU_NO_LANE;
    for (c = DCOLS - 1; c >= 0; c = c - 1) begin
      chk_used[c] = (c < sl_ncols_q[chk_slot]);
      if (chk_used[c] && (wc_id_fail[c] || wc_ones_fail[c])) begin
        chk_any_fail = 1'b1;
        chk_lane = c[7:0];
      end
      if (chk_used[c] && wc_dexc[c]) begin
        chk_any_dexc = 1'b1;
      end
    end
  end

  // Row identity beside the lanes
  reg [MLD_SLOT_W-1:0] meta_slot_q[0:MLD_VPU_LANE_LAT-1];
  reg [8:0] meta_row_q[0:MLD_VPU_LANE_LAT-1];
  integer m;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (m = 0; m < MLD_VPU_LANE_LAT; m = m + 1) begin
        meta_slot_q[m] <= {MLD_SLOT_W{1'b0}};
        meta_row_q[m]  <= 9'd0;
      end
    end else begin
      meta_slot_q[0] <= epi_slot;
      meta_row_q[0]  <= epi_row;
      for (m = 1; m < MLD_VPU_LANE_LAT; m = m + 1) begin
        meta_slot_q[m] <= meta_slot_q[m-1];
        meta_row_q[m]  <= meta_row_q[m-1];
      end
    end
  end

  wire out_row = lane_valid_out[0];
  wire [MLD_SLOT_W-1:0] out_slot = meta_slot_q[MLD_VPU_LANE_LAT-1];
  wire [8:0] out_row_index = meta_row_q[MLD_VPU_LANE_LAT-1];
  wire [LANE_LOG-1:0] out_check = out_row_index[LANE_LOG-1:0];
  wire [31:0] check_result = lane_result[DCOLS*32+:32];
  wire [31:0] checked_result = lane_result[out_check*32+:32];
  wire check_used = ({{(MLD_TC_NCOLS_W - LANE_LOG) {1'b0}}, out_check} < sl_ncols_q[out_slot]);
  wire check_fail = out_row && check_used && (check_result != checked_result);

  // Queue finished rows for the writer
  wire res_valid;
  wire res_pop;
  wire [RES_W-1:0] res_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // The credit count keeps the queue from filling
  wire res_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  mld_fifo #(
      .WIDTH(RES_W),
      .DEPTH(RES_DEPTH)
  ) u_res (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(out_row),
      .in_ready(res_in_ready),
      .in_data({out_row_index, out_slot, lane_result[DATA_W-1:0]}),
      .out_valid(res_valid),
      .out_ready(res_pop),
      .out_data(res_data),
      .count(res_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= {(RES_CNT_W + 1) {1'b0}};
    end else if ((row_go || win_claim) && !out_row) begin
      inflight_q <= inflight_q + 1'b1;
    end else if (out_row && !(row_go || win_claim)) begin
      inflight_q <= inflight_q - 1'b1;
    end
  end

  reg row_pulse_q;
  reg [MLD_SLOT_W-1:0] row_slot_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_pulse_q <= 1'b0;
      row_slot_q  <= {MLD_SLOT_W{1'b0}};
    end else begin
      row_pulse_q <= out_row;
      row_slot_q  <= out_slot;
    end
  end

  assign vpu_row_valid = row_pulse_q;
  assign vpu_row_slot  = row_slot_q;

  // Checksum dump record
  wire dump_any;
  wire [MLD_SLOT_W-1:0] dump_slot;
  wire [SPAW-1:0] dump_addr;
  wire [511:0] dump_data;
  wire dump_lost;
  wire [MLD_SLOT_W-1:0] dump_lost_slot;
  wire take_dump;
  wire [MLD_SLOTS*9-1:0] table_mrows;
  wire [MLD_SLOTS*MLD_TC_NCOLS_W-1:0] table_ncols;
  wire [MLD_SLOTS*SPAW-1:0] table_rbase;

  generate
    for (g = 0; g < MLD_SLOTS; g = g + 1) begin : g_table
      assign table_mrows[g*9+:9] = sl_mrows_q[g];
      assign table_ncols[g*MLD_TC_NCOLS_W+:MLD_TC_NCOLS_W] = sl_ncols_q[g];
      assign table_rbase[g*SPAW+:SPAW] = sl_rbase_q[g];
    end
  endgenerate

  mld_vpu_dump #(
      .DCOLS  (DCOLS),
      .SPM_KIB(SPM_KIB)
  ) u_dump (
      .clk(clk),
      .rst_n(rst_n),
      .chk_dump_valid(chk_dump_valid),
      .chk_dump_slot(chk_dump_slot),
      .chk_dump_index(chk_dump_index),
      .chk_dump_data(chk_dump_data),
      .dp_mrows(table_mrows),
      .dp_ncols(table_ncols),
      .dp_rbase(table_rbase),
      .dp_take(take_dump),
      .dp_any(dump_any),
      .dp_slot(dump_slot),
      .dp_addr(dump_addr),
      .dp_data(dump_data),
      .dp_lost(dump_lost),
      .dp_lost_slot(dump_lost_slot)
  );

  // Staging writer
  wire [MLD_SLOTS*5-1:0] table_place;
  wire [MLD_SLOTS*3-1:0] table_ofmt;
  wire [MLD_SLOTS*SPAW-1:0] table_sbase;
  wire wr_made;
  wire [MLD_SLOT_W-1:0] wr_made_slot;
  wire wr_accepted;
  wire [MLD_SLOT_W-1:0] wr_acc_slot;
  wire wr_acc_dump;
  wire wr_acc_row_end;

  generate
    for (g = 0; g < MLD_SLOTS; g = g + 1) begin : g_wr_table
      assign table_place[g*5+:5] = sl_place_q[g];
      assign table_ofmt[g*3+:3] = sl_ofmt_q[g];
      assign table_sbase[g*SPAW+:SPAW] = sl_sbase_q[g];
    end
  endgenerate

  mld_vpu_wr #(
      .DCOLS  (DCOLS),
      .SPM_KIB(SPM_KIB)
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .wr_head_valid(res_valid),
      .wr_head(res_data),
      .wr_head_pop(res_pop),
      .wr_place(table_place),
      .wr_ncols(table_ncols),
      .wr_ofmt(table_ofmt),
      .wr_two(sl_two_q),
      .wr_mrows(table_mrows),
      .wr_sbase(table_sbase),
      .dump_any(dump_any),
      .dump_slot(dump_slot),
      .dump_addr(dump_addr),
      .dump_data(dump_data),
      .wr_take_dump(take_dump),
      .vpu_wr_req_valid(vpu_wr_req_valid),
      .spm_vwr_req_ready(spm_vwr_req_ready),
      .vpu_wr_req_addr(vpu_wr_req_addr),
      .vpu_wr_req_wdata(vpu_wr_req_wdata),
      .vpu_wr_req_wmask(vpu_wr_req_wmask),
      .vpu_wr_slot(vpu_wr_slot),
      .wr_made(wr_made),
      .wr_made_slot(wr_made_slot),
      .wr_accepted(wr_accepted),
      .wr_acc_slot(wr_acc_slot),
      .wr_acc_dump(wr_acc_dump),
      .wr_acc_row_end(wr_acc_row_end),
      .vpu_wr_req_valid_dup(vpu_wr_req_valid_dup)
  );


  // Pick a finished tile for its tile-end record
  reg tend_any;
  reg [MLD_SLOT_W-1:0] tend_pick;
  always @* begin
    tend_any  = 1'b0;
    tend_pick = {MLD_SLOT_W{1'b0}};
    for (s0 = MLD_SLOTS - 1; s0 >= 0; s0 = s0 - 1) begin
      if (sl_active_q[s0] && !sl_sent_q[s0] && (sl_rows_done_q[s0] == sl_mrows_q[s0]) &&
          (sl_dump_done_q[s0] == sl_dump_q[s0]) && sl_streamed_q[s0] && (sl_checks_q[s0] == 9'd0)) begin
        tend_any  = 1'b1;
        tend_pick = s0[MLD_SLOT_W-1:0];
      end
    end
  end

  reg tend_valid_q;
  reg [MLD_SLOT_W-1:0] tend_slot_q;
  reg tend_lane_ok_q;
  reg [15:0] tend_wcount_q;
  reg tend_wacc_q;
  reg tend_poison_q;
  reg [7:0] tend_lane_q;
  reg tend_dexc_q;

  // Rows whose identity check starts or ends this cycle
  reg [MLD_SLOTS-1:0] check_add;
  reg [MLD_SLOTS-1:0] check_sub;
  always @* begin
    check_add = {MLD_SLOTS{1'b0}};
    check_sub = {MLD_SLOTS{1'b0}};
    check_add[feed_win_slot] = win_fire && feed_win_rlast && sl_wcheck_q[feed_win_slot];
    check_sub[chk_slot] = chk_done;
  end

  // Update the tile table
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sl_active_q  <= {MLD_SLOTS{1'b0}};
      sl_sent_q    <= {MLD_SLOTS{1'b0}};
      sl_lane_ok_q <= {MLD_SLOTS{1'b0}};
      sl_intm_q    <= {MLD_SLOTS{1'b0}};
      sl_relu_q    <= {MLD_SLOTS{1'b0}};
      sl_clip_q    <= {MLD_SLOTS{1'b0}};
      sl_two_q     <= {MLD_SLOTS{1'b0}};
      sl_lost_q    <= {MLD_SLOTS{1'b0}};
      for (s1 = 0; s1 < MLD_SLOTS; s1 = s1 + 1) begin
        sl_place_q[s1]     <= 5'd0;
        sl_ncols_q[s1]     <= {MLD_TC_NCOLS_W{1'b0}};
        sl_mrows_q[s1]     <= 9'd0;
        sl_sbase_q[s1]     <= {SPAW{1'b0}};
        sl_rbase_q[s1]     <= {SPAW{1'b0}};
        sl_ofmt_q[s1]      <= 3'd0;
        sl_zp_q[s1]        <= 8'd0;
        sl_clo_q[s1]       <= 8'd0;
        sl_chi_q[s1]       <= 8'd0;
        sl_dump_q[s1]      <= 16'd0;
        sl_rows_done_q[s1] <= 9'd0;
        sl_dump_done_q[s1] <= 16'd0;
        sl_wr_gen_q[s1]    <= 16'd0;
        sl_wr_acc_q[s1]    <= 16'd0;
      end
      tend_valid_q   <= 1'b0;
      tend_slot_q    <= {MLD_SLOT_W{1'b0}};
      tend_lane_ok_q <= 1'b0;
      tend_wcount_q  <= 16'd0;
      tend_wacc_q    <= 1'b0;
      tend_poison_q  <= 1'b0;
      tend_lane_q    <= MLD_VPU_NO_LANE;
      tend_dexc_q    <= 1'b0;
      sl_pool_q      <= {MLD_SLOTS{1'b0}};
      sl_avg_q       <= {MLD_SLOTS{1'b0}};
      sl_wcheck_q    <= {MLD_SLOTS{1'b0}};
      sl_res_q       <= {MLD_SLOTS{1'b0}};
      sl_streamed_q  <= {MLD_SLOTS{1'b0}};
      sl_dexc_q      <= {MLD_SLOTS{1'b0}};
      for (s1 = 0; s1 < MLD_SLOTS; s1 = s1 + 1) begin
        sl_fail_lane_q[s1] <= MLD_VPU_NO_LANE;
        sl_checks_q[s1]    <= 9'd0;
        sl_kappa_q[s1]     <= {MLD_CHK_KAPPA_W{1'b0}};
        sl_nterm_q[s1]     <= {MLD_CHK_NTERM_W{1'b0}};
      end
    end else begin
      // Record failed checks, the first failing lane of each tile
      if (check_fail) begin
        sl_lane_ok_q[out_slot] <= 1'b0;
        if (sl_fail_lane_q[out_slot] == MLD_VPU_NO_LANE) begin
          sl_fail_lane_q[out_slot] <= {{(8 - LANE_LOG) {1'b0}}, out_check};
        end
      end
      if (mac_fail) begin
        sl_lane_ok_q[wo_slot] <= 1'b0;
        if ((sl_fail_lane_q[wo_slot] == MLD_VPU_NO_LANE) && !(check_fail && (out_slot == wo_slot))) begin
          sl_fail_lane_q[wo_slot] <= {{(8 - LANE_LOG) {1'b0}}, wo_pick};
        end
      end
      if (chk_done && chk_any_fail) begin
        sl_lane_ok_q[chk_slot] <= 1'b0;
        if ((sl_fail_lane_q[chk_slot] == MLD_VPU_NO_LANE) && !(check_fail && (out_slot == chk_slot)) &&
            !(mac_fail && (wo_slot == chk_slot))) begin
          sl_fail_lane_q[chk_slot] <= chk_lane;
        end
      end
      if (par_fail) begin
        sl_lane_ok_q[par_slot] <= 1'b0;
        if ((sl_fail_lane_q[par_slot] == MLD_VPU_NO_LANE) && !(check_fail && (out_slot == par_slot)) &&
            !(mac_fail && (wo_slot == par_slot)) && !(chk_done && chk_any_fail && (chk_slot == par_slot))) begin
          sl_fail_lane_q[par_slot] <= par_lane;
        end
      end
      if (chk_done && chk_any_dexc) begin
        sl_dexc_q[chk_slot] <= 1'b1;
      end

      // Count the rows whose checks are still on their way
      for (s1 = 0; s1 < MLD_SLOTS; s1 = s1 + 1) begin
        if (check_add[s1] && !check_sub[s1]) begin
          sl_checks_q[s1] <= sl_checks_q[s1] + 9'd1;
        end else if (check_sub[s1] && !check_add[s1]) begin
          sl_checks_q[s1] <= sl_checks_q[s1] - 9'd1;
        end
      end
      if (par_tlast) begin
        sl_streamed_q[par_slot] <= 1'b1;
      end

      // Count progress
      if (wr_made) begin
        sl_wr_gen_q[wr_made_slot] <= sl_wr_gen_q[wr_made_slot] + 16'd1;
      end
      if (dump_lost) begin
        sl_lost_q[dump_lost_slot] <= 1'b1;
      end
      if (wr_accepted) begin
        sl_wr_acc_q[wr_acc_slot] <= sl_wr_acc_q[wr_acc_slot] + 16'd1;
        if (wr_acc_dump) begin
          sl_dump_done_q[wr_acc_slot] <= sl_dump_done_q[wr_acc_slot] + 16'd1;
        end
        if (wr_acc_row_end) begin
          sl_rows_done_q[wr_acc_slot] <= sl_rows_done_q[wr_acc_slot] + 9'd1;
        end
      end

      // Send one tile-end record per cycle
      tend_valid_q <= tend_any;
      tend_slot_q <= tend_pick;
      tend_lane_ok_q <= sl_lane_ok_q[tend_pick];
      tend_wcount_q <= sl_wr_acc_q[tend_pick];
      tend_wacc_q <= (sl_wr_acc_q[tend_pick] == sl_wr_gen_q[tend_pick]) && !sl_lost_q[tend_pick];
      tend_poison_q <= par_poison[tend_pick] || wg_poison[tend_pick] || rs_poison[tend_pick];
      tend_lane_q <= sl_fail_lane_q[tend_pick];
      tend_dexc_q <= sl_dexc_q[tend_pick];
      if (tend_any) begin
        sl_sent_q[tend_pick] <= 1'b1;
      end

      // Capture a new tile
      if (issue) begin
        sl_active_q[rcv_iss_slot]    <= 1'b1;
        sl_sent_q[rcv_iss_slot]      <= 1'b0;
        sl_lane_ok_q[rcv_iss_slot]   <= 1'b1;
        sl_intm_q[rcv_iss_slot]      <= iss_intm;
        sl_relu_q[rcv_iss_slot]      <= iss_cfg[MLD_VC_RELU];
        sl_clip_q[rcv_iss_slot]      <= iss_cfg[MLD_VC_CLIP];
        sl_two_q[rcv_iss_slot]       <= mld_vpu_two_blocks(iss_place, iss_ncols);
        sl_lost_q[rcv_iss_slot]      <= 1'b0;
        sl_place_q[rcv_iss_slot]     <= iss_place;
        sl_ncols_q[rcv_iss_slot]     <= iss_ncols;
        sl_mrows_q[rcv_iss_slot]     <= rcv_iss_tile[MLD_TC_MROWS_LSB+:MLD_TC_MROWS_W];
        sl_sbase_q[rcv_iss_slot]     <= rcv_iss_tile[MLD_TC_SBASE_LSB+:SPAW];
        sl_rbase_q[rcv_iss_slot]     <= iss_rbase;
        sl_ofmt_q[rcv_iss_slot]      <= iss_ofmt;
        sl_zp_q[rcv_iss_slot]        <= iss_cfg[MLD_VC_ZP_LSB+:8];
        sl_clo_q[rcv_iss_slot]       <= iss_cfg[MLD_VC_CLO_LSB+:8];
        sl_chi_q[rcv_iss_slot]       <= iss_cfg[MLD_VC_CHI_LSB+:8];
        sl_dump_q[rcv_iss_slot]      <= mld_vpu_dump_lines(rcv_iss_tile);
        sl_rows_done_q[rcv_iss_slot] <= 9'd0;
        sl_dump_done_q[rcv_iss_slot] <= 16'd0;
        sl_wr_gen_q[rcv_iss_slot]    <= 16'd0;
        sl_wr_acc_q[rcv_iss_slot]    <= 16'd0;
        sl_pool_q[rcv_iss_slot]      <= iss_pool;
        sl_avg_q[rcv_iss_slot]       <= iss_ccfg[MLD_CC_AVG];
        sl_wcheck_q[rcv_iss_slot]    <= iss_dw && rcv_iss_tile[MLD_TC_CHKEN];
        sl_res_q[rcv_iss_slot]       <= iss_res;
        sl_streamed_q[rcv_iss_slot]  <= !(iss_pool || iss_dw);
        sl_dexc_q[rcv_iss_slot]      <= 1'b0;
        sl_fail_lane_q[rcv_iss_slot] <= MLD_VPU_NO_LANE;
        sl_checks_q[rcv_iss_slot]    <= 9'd0;
        sl_kappa_q[rcv_iss_slot]     <= iss_kappa;
        sl_nterm_q[rcv_iss_slot]     <= iss_nterm;
      end
    end
  end

  assign vpu_tend_valid   = tend_valid_q;
  assign vpu_tend_slot    = tend_slot_q;
  assign vpu_tend_lane_ok = tend_lane_ok_q;
  assign vpu_tend_wcount  = tend_wcount_q;
  assign vpu_tend_wacc    = tend_wacc_q;
  assign vpu_tend_poison  = tend_poison_q;
  assign vpu_tend_lane    = tend_lane_q;
  assign vpu_tend_dexc    = tend_dexc_q;

  // Duplicate tile-end valid for mld_saf
  // Keep the duplicate inverted, because synthesis merges two flops with the same input and reset.
  (* keep *)
  reg tend_valid_dup_n_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tend_valid_dup_n_q <= 1'b1;
    end else begin
      tend_valid_dup_n_q <= !(tend_any);
    end
  end

  assign vpu_tend_valid_dup = !tend_valid_dup_n_q;

  // Tile-end inputs and state for the mld_saf shadow
  reg [MLD_SLOTS-1:0] tend_ready;
  always @* begin : tend_ready_scan
    integer slot_index;
    for (slot_index = 0; slot_index < MLD_SLOTS; slot_index = slot_index + 1) begin
      tend_ready[slot_index] = (sl_rows_done_q[slot_index] == sl_mrows_q[slot_index]) &&
          (sl_dump_done_q[slot_index] == sl_dump_q[slot_index]) && sl_streamed_q[slot_index] &&
          (sl_checks_q[slot_index] == 9'd0);
    end
  end

  assign vpu_tend_tap = {issue, rcv_iss_slot, tend_ready};
  assign vpu_tend_state = {sl_active_q, sl_sent_q, tend_valid_q, tend_slot_q};

endmodule
