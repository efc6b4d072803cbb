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
  localparam RES_W = DATA_W + MLD_SLOT_W + 9;
  localparam RS_CNT_W = $clog2(MLD_VPU_RES_DEPTH + 1);

  input clk;
  input rst_n;
  input rcv_iss_valid;
  input feed_iss_ready;
  input [MLD_SLOT_W-1:0] rcv_iss_slot;
  input [MLD_TC_W-1:0] rcv_iss_tile;
  input [2*MLD_VCFG_W-1:0] cmd_vcfg;
  input [2*MLD_CCFG_W-1:0] cmd_ccfg;
  input [MLD_RT_W-1:0] acc_out_tag;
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
  output [MLD_TEND_TAP_W-1:0] vpu_tend_tap;
  output [MLD_TEND_STATE_W-1:0] vpu_tend_state;
  output vpu_rd_req_valid_dup;

  // Tile table
  wire [MLD_SLOTS-1:0] sl_active;
  wire [MLD_SLOTS-1:0] sl_intm;
  wire [MLD_SLOTS-1:0] sl_relu;
  wire [MLD_SLOTS-1:0] sl_clip;
  wire [MLD_SLOTS-1:0] sl_two;
  wire [MLD_SLOTS-1:0] sl_pool;
  wire [MLD_SLOTS-1:0] sl_avg;
  wire [MLD_SLOTS-1:0] sl_wcheck;
  wire [MLD_SLOTS-1:0] sl_res;
  wire [MLD_SLOTS*5-1:0] table_place;
  wire [MLD_SLOTS*MLD_TC_NCOLS_W-1:0] table_ncols;
  wire [MLD_SLOTS*9-1:0] table_mrows;
  wire [MLD_SLOTS*SPAW-1:0] table_sbase;
  wire [MLD_SLOTS*SPAW-1:0] table_rbase;
  wire [MLD_SLOTS*3-1:0] table_ofmt;
  wire [MLD_SLOTS*8-1:0] table_zp;
  wire [MLD_SLOTS*8-1:0] table_clo;
  wire [MLD_SLOTS*8-1:0] table_chi;
  wire [MLD_SLOTS*MLD_CHK_KAPPA_W-1:0] table_kappa;
  wire [MLD_SLOTS*MLD_CHK_NTERM_W-1:0] table_nterm;

  // Issue decode
  wire issue;
  wire iss_intm;
  wire iss_relu;
  wire iss_clip;
  wire iss_pool;
  wire iss_avg;
  wire iss_dw;
  wire iss_wcheck;
  wire iss_res;
  wire iss_streamed;
  wire iss_need;
  wire iss_two;
  wire [4:0] iss_place;
  wire [MLD_TC_NCOLS_W-1:0] iss_ncols;
  wire [8:0] iss_mrows;
  wire [SPAW-1:0] iss_sbase;
  wire [SPAW-1:0] iss_rbase;
  wire [SPAW-1:0] iss_gbase;
  wire [SPAW-1:0] iss_res_base;
  wire [SPAW-1:0] iss_bbase;
  wire [MLD_FMT_W-1:0] iss_fmtb;
  wire [MLD_WTAP_W-1:0] iss_taps;
  wire [2:0] iss_ofmt;
  wire [1:0] iss_size;
  wire [7:0] iss_zp;
  wire [7:0] iss_clo;
  wire [7:0] iss_chi;
  wire [15:0] iss_dump;
  wire [MLD_CHK_KAPPA_W-1:0] iss_kappa;
  wire [MLD_CHK_NTERM_W-1:0] iss_nterm;

  mld_vpu_issue #(
      .DCOLS  (DCOLS),
      .SPM_KIB(SPM_KIB)
  ) u_issue (
      .rcv_iss_valid(rcv_iss_valid),
      .feed_iss_ready(feed_iss_ready),
      .rcv_iss_tile(rcv_iss_tile),
      .cmd_vcfg(cmd_vcfg),
      .cmd_ccfg(cmd_ccfg),
      .iss_fire(issue),
      .iss_intm(iss_intm),
      .iss_relu(iss_relu),
      .iss_clip(iss_clip),
      .iss_pool(iss_pool),
      .iss_avg(iss_avg),
      .iss_dw(iss_dw),
      .iss_wcheck(iss_wcheck),
      .iss_res(iss_res),
      .iss_streamed(iss_streamed),
      .iss_need(iss_need),
      .iss_two(iss_two),
      .iss_place(iss_place),
      .iss_ncols(iss_ncols),
      .iss_mrows(iss_mrows),
      .iss_sbase(iss_sbase),
      .iss_rbase(iss_rbase),
      .iss_gbase(iss_gbase),
      .iss_res_base(iss_res_base),
      .iss_bbase(iss_bbase),
      .iss_fmtb(iss_fmtb),
      .iss_taps(iss_taps),
      .iss_ofmt(iss_ofmt),
      .iss_size(iss_size),
      .iss_zp(iss_zp),
      .iss_clo(iss_clo),
      .iss_chi(iss_chi),
      .iss_dump(iss_dump),
      .iss_kappa(iss_kappa),
      .iss_nterm(iss_nterm)
  );

  // Input buffer
  wire ib_valid;
  wire ib_ready;
  wire [MLD_RT_W-1:0] ib_tag;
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
      .wg_iss_base(iss_bbase),
      .wg_iss_taps(iss_taps),
      .wg_iss_fmt(iss_fmtb),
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
      .rs_iss_base(iss_res_base),
      .rs_iss_mrows(iss_mrows),
      .rs_iss_place(iss_place),
      .rs_iss_ncols(iss_ncols),
      .rs_iss_two(iss_two),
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

  // Read port
  /* verilator lint_off UNUSEDSIGNAL */
  // The response queue state is for the bound checker
  wire src_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  mld_vpu_rd #(
      .SPM_KIB(SPM_KIB)
  ) u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .par_req_valid(par_req_valid),
      .par_req_ready(par_req_ready),
      .par_req_addr(par_req_addr),
      .par_req_valid_dup(par_req_valid_dup),
      .par_rsp_valid(par_rsp_valid),
      .wg_req_valid(wg_req_valid),
      .wg_req_ready(wg_req_ready),
      .wg_req_addr(wg_req_addr),
      .wg_req_valid_dup(wg_req_valid_dup),
      .wg_rsp_valid(wg_rsp_valid),
      .rs_req_valid(rs_req_valid),
      .rs_req_ready(rs_req_ready),
      .rs_req_addr(rs_req_addr),
      .rs_req_valid_dup(rs_req_valid_dup),
      .rs_rsp_valid(rs_rsp_valid),
      .vpu_rd_req_valid(vpu_rd_req_valid),
      .spm_vrd_req_ready(spm_vrd_req_ready),
      .vpu_rd_req_addr(vpu_rd_req_addr),
      .spm_vrd_rsp_valid(spm_vrd_rsp_valid),
      .vpu_rd_req_valid_dup(vpu_rd_req_valid_dup),
      .rd_src_valid(src_valid)
  );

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
  wire res_room;
  wire walk_hold;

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
      .wn_active(sl_active),
      .wn_intm(sl_intm),
      .wn_pool(sl_pool),
      .wn_avg(sl_avg),
      .wn_res(sl_res),
      .wn_wcheck(sl_wcheck),
      .wn_loaded(par_ready & wg_ready),
      .wn_hold(walk_hold),
      .wn_room(res_room),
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

  // Row start
  wire row_go;
  wire epi_go;
  wire [MLD_SLOT_W-1:0] epi_slot;
  wire [8:0] epi_row;
  wire [LANE_LOG-1:0] check_lane;
  wire epi_pool;
  wire [MLD_OP_W-1:0] pool_weight;

  mld_vpu_start #(
      .DCOLS(DCOLS)
  ) u_start (
      .st_ib_valid(ib_valid),
      .st_ib_ready(ib_ready),
      .st_ib_tag(ib_tag),
      .st_par_ready(par_ready),
      .st_res(sl_res),
      .st_pool(sl_pool),
      .st_rs_valid(rs_row_valid),
      .st_rs_slot(rs_row_slot),
      .st_rs_pop(rs_row_pop),
      .st_room(res_room),
      .st_win_idle(win_idle),
      .st_win_claim(win_claim),
      .st_win_go(win_go),
      .st_win_fp(win_fp),
      .st_win_slot(wo_slot),
      .st_win_pixel(wo_pixel),
      .st_row_go(row_go),
      .st_go(epi_go),
      .st_slot(epi_slot),
      .st_row(epi_row),
      .st_check_lane(check_lane),
      .st_pool_row(epi_pool),
      .st_pool_weight(pool_weight)
  );

  // Main lanes and the rotating check lane, each with its window MAC
  /* verilator lint_off UNUSEDSIGNAL */
  // Every lane runs in step, so lane 0 stands for all of them
  wire [DCOLS:0] lane_valid_out;
  wire [DCOLS:0] mac_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [(DCOLS+1)*32-1:0] lane_result;
  wire [(DCOLS+1)*32-1:0] mac_sum;
  wire [3:0] wc_fresh;
  wire [3:0] wc_write;
  wire wc_load_right;
  wire wc_load_mag;
  wire wc_load_ones;
  wire wc_snap;
  wire [3:0] wc_unused;
  wire wc_shift;
  wire [127:0] wc_head_part;
  wire [31:0] wc_head_right;
  wire [31:0] wc_head_mag;
  wire wc_head_ones;
  wire wc_head_nf;

  mld_vpu_lanes #(
      .DCOLS(DCOLS)
  ) u_lanes (
      .clk(clk),
      .rst_n(rst_n),
      .ln_go(epi_go),
      .ln_win_go(win_go),
      .ln_pool(epi_pool),
      .ln_pool_intm(sl_intm[wo_slot]),
      .ln_check_lane(check_lane),
      .ln_ib_data(ib_data),
      .ln_bias(par_bias[epi_slot*DATA_W+:DATA_W]),
      .ln_scale(par_scale[epi_slot*DATA_W+:DATA_W]),
      .ln_shift(par_shift[epi_slot*DCOLS*6+:DCOLS*6]),
      .ln_intm(sl_intm[epi_slot]),
      .ln_ofmt(table_ofmt[epi_slot*3+:3]),
      .ln_relu(sl_relu[epi_slot]),
      .ln_clip(sl_clip[epi_slot]),
      .ln_zp(table_zp[epi_slot*8+:8]),
      .ln_clo(table_clo[epi_slot*8+:8]),
      .ln_chi(table_chi[epi_slot*8+:8]),
      .ln_res_en(sl_res[epi_slot]),
      .ln_res(rs_row_data),
      .ln_win_fire(win_fire),
      .ln_win_first(feed_win_tap == {MLD_WTAP_W{1'b0}}),
      .ln_win_last(feed_win_plast),
      .ln_win_fp(win_fp),
      .ln_win_op(win_op),
      .ln_win_kind(feed_win_kind),
      .ln_win_pick(win_pick),
      .ln_win_data(feed_win_data),
      .ln_pool_tap(win_pool),
      .ln_pool_weight(pool_weight),
      .ln_weights(win_weights),
      .ln_wc_part(column),
      .ln_wc_fp(!sl_intm[wo_slot]),
      .ln_wc_fresh(wc_fresh),
      .ln_wc_write(wc_write),
      .ln_wc_tapsum(wo_tapsum),
      .ln_wc_load_right(wc_load_right),
      .ln_wc_load_mag(wc_load_mag),
      .ln_wc_load_ones(wc_load_ones),
      .ln_wc_snap(wc_snap),
      .ln_wc_unused(wc_unused),
      .ln_wc_shift(wc_shift),
      .ln_out_valid(lane_valid_out),
      .ln_result(lane_result),
      .ln_mac_valid(mac_valid),
      .ln_mac_sum(mac_sum),
      .ln_wc_head_part(wc_head_part),
      .ln_wc_head_right(wc_head_right),
      .ln_wc_head_mag(wc_head_mag),
      .ln_wc_head_ones(wc_head_ones),
      .ln_wc_head_nf(wc_head_nf)
  );

  // Walk the lanes' row ends for the depthwise identity and weight checks
  wire chk_done;
  wire [MLD_SLOT_W-1:0] chk_slot;
  wire chk_any_fail;
  wire chk_any_dexc;
  wire [7:0] chk_lane;

  mld_vpu_wwalk #(
      .DCOLS(DCOLS)
  ) u_wwalk (
      .clk(clk),
      .rst_n(rst_n),
      .ww_row_fire(win_fire && feed_win_rlast && sl_wcheck[feed_win_slot]),
      .ww_hold(walk_hold),
      .ww_valid(wo_valid && sl_wcheck[wo_slot]),
      .ww_kind(wo_kind),
      .ww_part(column),
      .ww_row_end(wo_row_end),
      .ww_fp(!sl_intm[wo_slot]),
      .ww_kappa(table_kappa[wo_slot*MLD_CHK_KAPPA_W+:MLD_CHK_KAPPA_W]),
      .ww_nterm(table_nterm[wo_slot*MLD_CHK_NTERM_W+:MLD_CHK_NTERM_W]),
      .ww_slot(wo_slot),
      .ww_ncols(table_ncols[wo_slot*MLD_TC_NCOLS_W+:MLD_TC_NCOLS_W]),
      .ww_fresh(wc_fresh),
      .ww_write(wc_write),
      .ww_load_right(wc_load_right),
      .ww_load_mag(wc_load_mag),
      .ww_load_ones(wc_load_ones),
      .ww_snap(wc_snap),
      .ww_unused(wc_unused),
      .ww_shift(wc_shift),
      .ww_head_part(wc_head_part),
      .ww_head_right(wc_head_right),
      .ww_head_mag(wc_head_mag),
      .ww_head_ones(wc_head_ones),
      .ww_head_nf(wc_head_nf),
      .ww_done(chk_done),
      .ww_done_slot(chk_slot),
      .ww_fail(chk_any_fail),
      .ww_lane(chk_lane),
      .ww_dexc(chk_any_dexc)
  );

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
      .wp_ncols(table_ncols[feed_win_slot*MLD_TC_NCOLS_W+:MLD_TC_NCOLS_W]),
      .wp_data(feed_win_data),
      .wp_par(feed_win_par),
      .wp_out_slot(par_slot),
      .wp_out_tlast(par_tlast),
      .wp_fail(par_fail),
      .wp_lane(par_lane)
  );

  // Row and window checks
  wire out_row = lane_valid_out[0];
  wire [MLD_SLOT_W-1:0] out_slot;
  wire [8:0] out_row_index;
  wire [LANE_LOG-1:0] out_check;
  wire check_fail;
  wire mac_fail;
  wire [LANE_LOG-1:0] wo_pick = wo_pixel[LANE_LOG-1:0];

  mld_vpu_rchk #(
      .DCOLS(DCOLS)
  ) u_rchk (
      .clk(clk),
      .rst_n(rst_n),
      .ck_ncols(table_ncols),
      .ck_epi_slot(epi_slot),
      .ck_epi_row(epi_row),
      .ck_out_valid(out_row),
      .ck_lane_result(lane_result),
      .ck_wo_valid(wo_valid),
      .ck_wo_slot(wo_slot),
      .ck_wo_lane(wo_pick),
      .ck_mac_sum(mac_sum),
      .ck_out_slot(out_slot),
      .ck_out_row(out_row_index),
      .ck_out_check(out_check),
      .ck_check_fail(check_fail),
      .ck_mac_fail(mac_fail)
  );

  // Result queue
  wire res_valid;
  wire res_pop;
  wire [RES_W-1:0] res_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // The room count keeps the queue from filling, so its ready is for the bound checker
  wire res_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  mld_vpu_result #(
      .DCOLS(DCOLS)
  ) u_result (
      .clk(clk),
      .rst_n(rst_n),
      .rq_row_go(row_go),
      .rq_win_claim(win_claim),
      .rq_room(res_room),
      .rq_in_valid(out_row),
      .rq_in_ready(res_in_ready),
      .rq_in_row(out_row_index),
      .rq_in_slot(out_slot),
      .rq_in_data(lane_result[DATA_W-1:0]),
      .rq_out_valid(res_valid),
      .rq_out_pop(res_pop),
      .rq_out_data(res_data),
      .vpu_row_valid(vpu_row_valid),
      .vpu_row_slot(vpu_row_slot)
  );

  // Checksum dump record
  wire dump_any;
  wire [MLD_SLOT_W-1:0] dump_slot;
  wire [SPAW-1:0] dump_addr;
  wire [511:0] dump_data;
  wire dump_lost;
  wire [MLD_SLOT_W-1:0] dump_lost_slot;
  wire take_dump;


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
  wire wr_made;
  wire [MLD_SLOT_W-1:0] wr_made_slot;
  wire wr_accepted;
  wire [MLD_SLOT_W-1:0] wr_acc_slot;
  wire wr_acc_dump;
  wire wr_acc_row_end;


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
      .wr_two(sl_two),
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

  // Tile table and tile-end records
  mld_vpu_tab #(
      .DCOLS  (DCOLS),
      .SPM_KIB(SPM_KIB)
  ) u_tab (
      .clk(clk),
      .rst_n(rst_n),
      .tab_iss_valid(issue),
      .tab_iss_slot(rcv_iss_slot),
      .tab_iss_intm(iss_intm),
      .tab_iss_relu(iss_relu),
      .tab_iss_clip(iss_clip),
      .tab_iss_two(iss_two),
      .tab_iss_place(iss_place),
      .tab_iss_ncols(iss_ncols),
      .tab_iss_mrows(iss_mrows),
      .tab_iss_sbase(iss_sbase),
      .tab_iss_rbase(iss_rbase),
      .tab_iss_ofmt(iss_ofmt),
      .tab_iss_zp(iss_zp),
      .tab_iss_clo(iss_clo),
      .tab_iss_chi(iss_chi),
      .tab_iss_dump(iss_dump),
      .tab_iss_pool(iss_pool),
      .tab_iss_avg(iss_avg),
      .tab_iss_wcheck(iss_wcheck),
      .tab_iss_res(iss_res),
      .tab_iss_streamed(iss_streamed),
      .tab_iss_kappa(iss_kappa),
      .tab_iss_nterm(iss_nterm),
      .tab_check_fail(check_fail),
      .tab_check_slot(out_slot),
      .tab_check_lane(out_check),
      .tab_mac_fail(mac_fail),
      .tab_mac_slot(wo_slot),
      .tab_mac_lane(wo_pick),
      .tab_chk_done(chk_done),
      .tab_chk_fail(chk_any_fail),
      .tab_chk_dexc(chk_any_dexc),
      .tab_chk_slot(chk_slot),
      .tab_chk_lane(chk_lane),
      .tab_par_fail(par_fail),
      .tab_par_slot(par_slot),
      .tab_par_lane(par_lane),
      .tab_par_tlast(par_tlast),
      .tab_win_row(win_fire && feed_win_rlast),
      .tab_win_slot(feed_win_slot),
      .tab_wr_made(wr_made),
      .tab_wr_made_slot(wr_made_slot),
      .tab_dump_lost(dump_lost),
      .tab_dump_lost_slot(dump_lost_slot),
      .tab_wr_accepted(wr_accepted),
      .tab_wr_acc_slot(wr_acc_slot),
      .tab_wr_acc_dump(wr_acc_dump),
      .tab_wr_acc_row_end(wr_acc_row_end),
      .tab_poison(par_poison | wg_poison | rs_poison),
      .tab_active(sl_active),
      .tab_intm(sl_intm),
      .tab_relu(sl_relu),
      .tab_clip(sl_clip),
      .tab_two(sl_two),
      .tab_pool(sl_pool),
      .tab_avg(sl_avg),
      .tab_wcheck(sl_wcheck),
      .tab_res(sl_res),
      .tab_place(table_place),
      .tab_ncols(table_ncols),
      .tab_mrows(table_mrows),
      .tab_sbase(table_sbase),
      .tab_rbase(table_rbase),
      .tab_ofmt(table_ofmt),
      .tab_zp(table_zp),
      .tab_clo(table_clo),
      .tab_chi(table_chi),
      .tab_kappa(table_kappa),
      .tab_nterm(table_nterm),
      .vpu_tend_valid(vpu_tend_valid),
      .vpu_tend_slot(vpu_tend_slot),
      .vpu_tend_lane_ok(vpu_tend_lane_ok),
      .vpu_tend_wcount(vpu_tend_wcount),
      .vpu_tend_wacc(vpu_tend_wacc),
      .vpu_tend_poison(vpu_tend_poison),
      .vpu_tend_lane(vpu_tend_lane),
      .vpu_tend_dexc(vpu_tend_dexc),
      .vpu_tend_valid_dup(vpu_tend_valid_dup),
      .vpu_tend_tap(vpu_tend_tap),
      .vpu_tend_state(vpu_tend_state)
  );

endmodule
