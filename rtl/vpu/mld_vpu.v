// Post-processor

module mld_vpu (
    clk,
    rst_n,
    rcv_iss_valid,
    feed_iss_ready,
    rcv_iss_slot,
    rcv_iss_tile,
    cmd_vcfg,
    acc_out_valid,
    acc_out_tag,
    acc_out_data,
    vpu_credit,
    chk_dump_valid,
    chk_dump_slot,
    chk_dump_index,
    chk_dump_data,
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
    vpu_row_valid,
    vpu_row_slot,
    vpu_wr_slot,
    vpu_tend_valid_dup
);
  parameter ROWS = 32;
  parameter DCOLS = 32;
  parameter SPM_KIB = 512;
  parameter L = 3;

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_vpu_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SPAW = $clog2(SPM_KIB * 1024);
  localparam DATA_W = DCOLS * 32;
  localparam LANE_LOG = $clog2(DCOLS);
  localparam CREDITS = 2 * L * ROWS + 64;
  localparam IB_CNT_W = $clog2(CREDITS + 2);
  localparam RES_DEPTH = MLD_VPU_WFIFO_DEPTH;
  localparam RES_W = DATA_W + MLD_SLOT_W + 9;
  localparam RES_CNT_W = $clog2(RES_DEPTH + 1);
  localparam DUMP_W = 512 + 6 + 1 + MLD_SLOT_W;
  localparam DUMP_DEPTH = 16;
  localparam POS = 64;

  input clk;
  input rst_n;
  input rcv_iss_valid;
  input feed_iss_ready;
  input [MLD_SLOT_W-1:0] rcv_iss_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the fields that shape the output are read
  input [MLD_TC_W-1:0] rcv_iss_tile;
  input [2*MLD_VCFG_W-1:0] cmd_vcfg;
  input [MLD_RT_W-1:0] acc_out_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  input acc_out_valid;
  input [DATA_W-1:0] acc_out_data;
  output vpu_credit;
  input chk_dump_valid;
  input [MLD_SLOT_W-1:0] chk_dump_slot;
  input [MLD_VPU_DUMP_IDX_W-1:0] chk_dump_index;
  input [31:0] chk_dump_data;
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
  output vpu_row_valid;
  output [MLD_SLOT_W-1:0] vpu_row_slot;
  output [MLD_SLOT_W-1:0] vpu_wr_slot;
  output vpu_tend_valid_dup;

  integer s0;
  integer s1;
  integer p0;
  integer p1;
  integer j0;
  integer j1;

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

  wire issue = rcv_iss_valid && feed_iss_ready;
  wire iss_tag = rcv_iss_tile[MLD_TC_TAG];
  wire [MLD_VCFG_W-1:0] iss_cfg = iss_tag ? cmd_vcfg[MLD_VCFG_W+:MLD_VCFG_W] : cmd_vcfg[0+:MLD_VCFG_W];
  wire [2:0] iss_ofmt = iss_cfg[MLD_VC_OFMT_LSB+:MLD_VC_OFMT_W];
  wire iss_intm = (rcv_iss_tile[MLD_TC_FMTA_LSB+:MLD_FMT_W] == MLD_FMT_INT8);
  wire iss_need = iss_intm ? (iss_ofmt == MLD_OFMT_INT8) :
      ((iss_ofmt == MLD_OFMT_E4M3) || (iss_ofmt == MLD_OFMT_E5M2) || (iss_ofmt == MLD_OFMT_BF16));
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
      .vpu_rd_req_valid(vpu_rd_req_valid),
      .spm_vrd_req_ready(spm_vrd_req_ready),
      .vpu_rd_req_addr(vpu_rd_req_addr),
      .spm_vrd_rsp_valid(spm_vrd_rsp_valid),
      .spm_vrd_rsp_data(spm_vrd_rsp_data),
      .spm_vrd_rsp_poison(spm_vrd_rsp_poison),
      .par_ready(par_ready),
      .par_poison(par_poison),
      .par_bias(par_bias),
      .par_scale(par_scale),
      .par_shift(par_shift)
  );

  // Start a row when its parameters are in and the result queue has room
  wire [MLD_SLOT_W-1:0] ib_slot = ib_tag[MLD_RT_SLOT_LSB+:MLD_SLOT_W];
  wire [8:0] ib_row = ib_tag[MLD_RT_ROW_LSB+:MLD_RT_ROW_W];
  wire [LANE_LOG-1:0] check_lane = ib_row[LANE_LOG-1:0];
  reg [RES_CNT_W:0] inflight_q;
  wire [RES_CNT_W-1:0] res_count;
  wire [RES_CNT_W:0] res_used = inflight_q + {1'b0, res_count};
  assign ib_ready = par_ready[ib_slot] && (res_used < RES_DEPTH[RES_CNT_W:0]);
  wire row_go = ib_valid && ib_ready;

  wire [DATA_W-1:0] row_bias = par_bias[ib_slot*DATA_W+:DATA_W];
  wire [DATA_W-1:0] row_scale = par_scale[ib_slot*DATA_W+:DATA_W];
  wire [DCOLS*6-1:0] row_shift = par_shift[ib_slot*DCOLS*6+:DCOLS*6];

  // Main lanes and the rotating check lane
  /* verilator lint_off UNUSEDSIGNAL */
  // Every lane runs in step, so lane 0 stands for all of them
  wire [DCOLS:0] lane_valid_out;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [(DCOLS+1)*32-1:0] lane_result;

  genvar g;
  generate
    for (g = 0; g <= DCOLS; g = g + 1) begin : g_lane
      wire [LANE_LOG-1:0] pick = (g == DCOLS) ? check_lane : g[LANE_LOG-1:0];
      mld_vpu_lane u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .lane_valid(row_go),
          .lane_intm(sl_intm_q[ib_slot]),
          .lane_ofmt(sl_ofmt_q[ib_slot]),
          .lane_relu(sl_relu_q[ib_slot]),
          .lane_clip(sl_clip_q[ib_slot]),
          .lane_zp(sl_zp_q[ib_slot]),
          .lane_clo(sl_clo_q[ib_slot]),
          .lane_chi(sl_chi_q[ib_slot]),
          .lane_acc(ib_data[pick*32+:32]),
          .lane_bias(row_bias[pick*32+:32]),
          .lane_scale(row_scale[pick*32+:32]),
          .lane_shift(row_shift[pick*6+:6]),
          .lane_out_valid(lane_valid_out[g]),
          .lane_out(lane_result[g*32+:32])
      );
    end
  endgenerate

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
      meta_slot_q[0] <= ib_slot;
      meta_row_q[0]  <= ib_row;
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
    end else if (row_go && !out_row) begin
      inflight_q <= inflight_q + 1'b1;
    end else if (out_row && !row_go) begin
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

  // Rotate the head row into block positions
  wire [DATA_W-1:0] head_lanes = res_data[DATA_W-1:0];
  wire [MLD_SLOT_W-1:0] head_slot = res_data[DATA_W+:MLD_SLOT_W];
  wire [8:0] head_row = res_data[DATA_W+MLD_SLOT_W+:9];
  wire [4:0] head_place = sl_place_q[head_slot];
  wire [MLD_TC_NCOLS_W-1:0] head_ncols = sl_ncols_q[head_slot];
  reg [POS*32-1:0] rot_data;
  reg [POS-1:0] rot_valid;
  reg [6:0] lane_index;

  always @* begin
    rot_data  = {POS * 32{1'b0}};
    rot_valid = {POS{1'b0}};
    for (p0 = 0; p0 < POS; p0 = p0 + 1) begin
      lane_index = p0[6:0] - {2'd0, head_place};
      for (j0 = 0; j0 < DCOLS; j0 = j0 + 1) begin
        if (lane_index == j0[6:0]) begin
          rot_data[p0*32+:32] = head_lanes[j0*32+:32];
          rot_valid[p0] = (j0 < head_ncols);
        end
      end
    end
  end

  // Writer stage, one row in flight
  reg r_valid_q;
  reg [MLD_SLOT_W-1:0] r_slot_q;
  reg [8:0] r_row_q;
  reg [POS*32-1:0] r_data_q;
  reg [POS-1:0] r_mask_q;
  reg [1:0] r_index_q;
  wire [2:0] r_ofmt = sl_ofmt_q[r_slot_q];
  wire r_wide = (r_ofmt == MLD_OFMT_INT32) || (r_ofmt == MLD_OFMT_FP32);
  wire r_half_word = (r_ofmt == MLD_OFMT_INT8) || (r_ofmt == MLD_OFMT_E4M3) || (r_ofmt == MLD_OFMT_E5M2);
  wire r_two = sl_two_q[r_slot_q];
  wire [1:0] r_last_index = {r_two & r_wide, r_two ^ r_wide} | {1'b0, r_two & r_wide};
  wire r_block = r_wide ? r_index_q[1] : r_index_q[0];
  wire r_half = r_wide && r_index_q[0];
  wire r_done = r_index_q == r_last_index;

  // Form the port word of the current row write
  reg [2:0] size_shift;
  reg [SPAW-1:0] image_bytes;
  /* verilator lint_off UNUSEDSIGNAL */
  // Rows start on 32-byte boundaries
  reg [SPAW-1:0] row_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [511:0] row_wdata;
  reg [15:0] row_wmask;
  reg [255:0] narrow_bytes;
  reg [7:0] narrow_lanes;

  always @* begin
    size_shift = r_wide ? 3'd7 : (r_half_word ? 3'd5 : 3'd6);
    image_bytes = {{(SPAW - 9) {1'b0}}, sl_mrows_q[r_slot_q]} << size_shift;
    row_addr = sl_sbase_q[r_slot_q] + (r_block ? image_bytes : {SPAW{1'b0}}) +
        ({{(SPAW - 9) {1'b0}}, r_row_q} << size_shift) + (r_half ? MLD_VPU_PORT_BYTES[SPAW-1:0] : {SPAW{1'b0}});
    row_wdata = 512'd0;
    row_wmask = 16'd0;
    narrow_bytes = 256'd0;
    narrow_lanes = 8'd0;
    for (j1 = 0; j1 < 32; j1 = j1 + 1) begin
      p1 = (r_block ? 32 : 0) + j1;
      if (r_wide) begin
        if ((j1 >> 4) == (r_half ? 1 : 0)) begin
          row_wdata[(j1&15)*32+:32] = r_data_q[p1*32+:32];
          row_wmask[j1&15] = r_mask_q[p1];
        end
      end else if (r_half_word) begin
        narrow_bytes[j1*8+:8] = r_data_q[p1*32+:8];
        narrow_lanes[j1>>2]   = narrow_lanes[j1>>2] | r_mask_q[p1];
      end else begin
        row_wdata[j1*16+:16] = r_data_q[p1*32+:16];
        row_wmask[j1>>1] = row_wmask[j1>>1] | r_mask_q[p1];
      end
    end
    if (r_half_word) begin
      if (row_addr[5]) begin
        row_wdata = {narrow_bytes, 256'd0};
        row_wmask = {narrow_lanes, 8'd0};
      end else begin
        row_wdata = {256'd0, narrow_bytes};
        row_wmask = {8'd0, narrow_lanes};
      end
    end
  end

  // Register the checker's dump word
  reg di_valid_q;
  reg [MLD_SLOT_W-1:0] di_slot_q;
  reg [MLD_VPU_DUMP_IDX_W-1:0] di_index_q;
  reg [31:0] di_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      di_valid_q <= 1'b0;
      di_slot_q  <= {MLD_SLOT_W{1'b0}};
      di_index_q <= {MLD_VPU_DUMP_IDX_W{1'b0}};
    end else begin
      di_valid_q <= chk_dump_valid;
      di_slot_q  <= chk_dump_slot;
      di_index_q <= chk_dump_index;
    end
  end

  always @(posedge clk) begin
    di_data_q <= chk_dump_data;
  end

  // Map the checker index to its record word
  wire [9:0] di_rows = {1'b0, sl_mrows_q[di_slot_q]};
  wire [9:0] di_two_rows = {sl_mrows_q[di_slot_q], 1'b0};
  wire [9:0] di_cols = {{(10 - MLD_TC_NCOLS_W) {1'b0}}, sl_ncols_q[di_slot_q]};
  wire [9:0] di_column = di_index_q - di_two_rows;
  wire [9:0] di_magrow = di_column - di_cols - 10'd1;
  reg [9:0] di_offset;
  reg di_last;

  always @* begin
    di_last = 1'b0;
    if (di_index_q < di_rows) begin
      di_offset = di_index_q;
    end else if (di_index_q < di_two_rows) begin
      di_offset = MLD_VPU_REC_MAG_COL + di_index_q - di_rows;
    end else if (di_column < di_cols) begin
      di_offset = MLD_VPU_REC_CSUM_ROW + di_column;
    end else if (di_column == di_cols) begin
      di_offset = MLD_VPU_REC_CSUM_ROW + MLD_VPU_REC_CORNER;
    end else if (di_magrow < di_cols) begin
      di_offset = MLD_VPU_REC_MAG_ROW + di_magrow;
    end else if (di_magrow == di_cols) begin
      di_offset = MLD_VPU_REC_MAG_ROW + MLD_VPU_REC_CORNER;
    end else begin
      di_offset = MLD_VPU_REC_MAG_ROW + MLD_VPU_REC_CORNER + 10'd1;
      di_last   = 1'b1;
    end
  end

  reg dw_valid_q;
  reg dw_last_q;
  reg [MLD_SLOT_W-1:0] dw_slot_q;
  reg [9:0] dw_offset_q;
  reg [31:0] dw_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dw_valid_q  <= 1'b0;
      dw_last_q   <= 1'b0;
      dw_slot_q   <= {MLD_SLOT_W{1'b0}};
      dw_offset_q <= 10'd0;
    end else begin
      dw_valid_q  <= di_valid_q;
      dw_last_q   <= di_valid_q && di_last;
      dw_slot_q   <= di_slot_q;
      dw_offset_q <= di_offset;
    end
  end

  always @(posedge clk) begin
    dw_data_q <= di_data_q;
  end

  // Gather record words into lines, zero where no word lands
  reg dl_valid_q;
  reg dl_last_q;
  reg dl_parity_q;
  reg [MLD_SLOT_W-1:0] dl_slot_q;
  reg [5:0] dl_line_q;
  reg [511:0] dl_data_q;
  wire [5:0] dump_line = dw_offset_q[9:4];
  wire [3:0] dump_word = dw_offset_q[3:0];
  wire dl_other = (dl_slot_q != dw_slot_q) || (dl_line_q != dump_line);
  wire dl_flush = dl_valid_q && (dl_last_q || (dw_valid_q && dl_other));
  wire dl_fresh = !dl_valid_q || dl_flush;
  wire [511:0] dl_word_bits = {480'd0, dw_data_q} << {dump_word, 5'd0};
  wire dl_end = dl_flush && dl_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_valid_q  <= 1'b0;
      dl_last_q   <= 1'b0;
      dl_parity_q <= 1'b0;
      dl_slot_q   <= {MLD_SLOT_W{1'b0}};
      dl_line_q   <= 6'd0;
    end else begin
      if (dl_end) begin
        dl_parity_q <= !dl_parity_q;
      end
      if (dw_valid_q) begin
        dl_valid_q <= 1'b1;
        dl_last_q  <= dw_last_q;
        dl_slot_q  <= dw_slot_q;
        dl_line_q  <= dump_line;
      end else if (dl_flush) begin
        dl_valid_q <= 1'b0;
        dl_last_q  <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (dw_valid_q) begin
      dl_data_q <= (dl_fresh ? 512'd0 : dl_data_q) | dl_word_bits;
    end
  end

  // Queue lines that carry words
  wire dq_valid;
  wire dq_pop;
  wire dq_in_ready;
  wire [DUMP_W-1:0] dq_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy is not needed, a full queue is caught by dl_lost
  wire [$clog2(DUMP_DEPTH+1)-1:0] dq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mld_fifo #(
      .WIDTH(DUMP_W),
      .DEPTH(DUMP_DEPTH)
  ) u_dump (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dl_flush),
      .in_ready(dq_in_ready),
      .in_data({dl_slot_q, dl_parity_q, dl_line_q, dl_data_q}),
      .out_valid(dq_valid),
      .out_ready(dq_pop),
      .out_data(dq_data),
      .count(dq_count)
  );

  // Remember the slot of every record whose last word is in
  wire de_valid;
  wire de_pop;
  wire de_in_ready;
  wire [MLD_SLOT_W-1:0] de_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  // One entry per slot at most, so the count is not needed
  wire [$clog2(MLD_SLOTS+1)-1:0] de_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mld_fifo #(
      .WIDTH(MLD_SLOT_W),
      .DEPTH(MLD_SLOTS)
  ) u_dump_end (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dl_end),
      .in_ready(de_in_ready),
      .in_data(dl_slot_q),
      .out_valid(de_valid),
      .out_ready(de_pop),
      .out_data(de_slot),
      .count(de_count)
  );

  // A line that finds the queue full is dropped, so its words read as zero and the run fails
  wire dl_lost = dl_flush && !dq_in_ready;
  wire de_lost = dl_end && !de_in_ready;

  // Walk the record lines in order
  wire [511:0] dq_wdata = dq_data[511:0];
  wire [5:0] dq_line = dq_data[512+:6];
  wire dq_parity = dq_data[518];
  wire [MLD_SLOT_W-1:0] dq_slot = dq_data[519+:MLD_SLOT_W];
  reg [5:0] dz_line_q;
  reg dz_parity_q;
  wire dz_match = dq_valid && (dq_parity == dz_parity_q);
  wire dz_data = dz_match && (dq_line == dz_line_q);
  wire dz_zero = dz_match ? (dq_line != dz_line_q) : de_valid;
  wire dz_any = dz_data || dz_zero;
  wire [MLD_SLOT_W-1:0] dz_slot = dz_match ? dq_slot : de_slot;
  wire [SPAW-1:0] dz_addr = sl_rbase_q[dz_slot] + ({{(SPAW - 6) {1'b0}}, dz_line_q} << 6);

  // Port write register, dump lines first
  reg wr_valid_q;
  reg [SPAW-1:0] wr_addr_q;
  reg [511:0] wr_data_q;
  reg [15:0] wr_mask_q;
  reg [MLD_SLOT_W-1:0] wr_slot_q;
  reg wr_row_end_q;
  reg wr_dump_q;
  wire wr_fire = wr_valid_q && spm_vwr_req_ready;
  wire wr_load = !wr_valid_q || wr_fire;
  wire take_dump = wr_load && dz_any;
  wire take_row = wr_load && !dz_any && r_valid_q;
  wire dz_end = take_dump && (dz_line_q == 6'd63);
  assign dq_pop = take_dump && dz_data;
  assign de_pop = dz_end;
  wire r_free = !r_valid_q || (take_row && r_done);
  assign res_pop = res_valid && r_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_slot_q  <= {MLD_SLOT_W{1'b0}};
      r_row_q   <= 9'd0;
      r_index_q <= 2'd0;
    end else begin
      if (res_pop) begin
        r_valid_q <= 1'b1;
        r_slot_q  <= head_slot;
        r_row_q   <= head_row;
        r_index_q <= 2'd0;
      end else if (take_row) begin
        if (r_done) begin
          r_valid_q <= 1'b0;
        end else begin
          r_index_q <= r_index_q + 2'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (res_pop) begin
      r_data_q <= rot_data;
      r_mask_q <= rot_valid;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q   <= 1'b0;
      wr_addr_q    <= {SPAW{1'b0}};
      wr_mask_q    <= 16'd0;
      wr_slot_q    <= {MLD_SLOT_W{1'b0}};
      wr_row_end_q <= 1'b0;
      wr_dump_q    <= 1'b0;
      dz_line_q    <= 6'd0;
      dz_parity_q  <= 1'b0;
    end else begin
      if (take_dump) begin
        wr_valid_q   <= 1'b1;
        wr_addr_q    <= dz_addr;
        wr_mask_q    <= 16'hFFFF;
        wr_slot_q    <= dz_slot;
        wr_row_end_q <= 1'b0;
        wr_dump_q    <= 1'b1;
        dz_line_q    <= dz_line_q + 6'd1;
        if (dz_end) begin
          dz_parity_q <= !dz_parity_q;
        end
      end else if (take_row) begin
        wr_valid_q   <= 1'b1;
        wr_addr_q    <= {row_addr[SPAW-1:6], 6'd0};
        wr_mask_q    <= row_wmask;
        wr_slot_q    <= r_slot_q;
        wr_row_end_q <= r_done;
        wr_dump_q    <= 1'b0;
      end else if (wr_fire) begin
        wr_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (take_dump) begin
      wr_data_q <= dz_data ? dq_wdata : 512'd0;
    end else if (take_row) begin
      wr_data_q <= row_wdata;
    end
  end

  assign vpu_wr_req_valid = wr_valid_q;
  assign vpu_wr_req_addr  = wr_addr_q;
  assign vpu_wr_req_wdata = wr_data_q;
  assign vpu_wr_req_wmask = wr_mask_q;
  assign vpu_wr_slot      = wr_slot_q;

  // Pick a finished tile for its tile-end record
  reg tend_any;
  reg [MLD_SLOT_W-1:0] tend_pick;
  always @* begin
    tend_any  = 1'b0;
    tend_pick = {MLD_SLOT_W{1'b0}};
    for (s0 = MLD_SLOTS - 1; s0 >= 0; s0 = s0 - 1) begin
      if (sl_active_q[s0] && !sl_sent_q[s0] && (sl_rows_done_q[s0] == sl_mrows_q[s0]) &&
          (sl_dump_done_q[s0] == sl_dump_q[s0])) begin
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
    end else begin
      // Count progress
      if (check_fail) begin
        sl_lane_ok_q[out_slot] <= 1'b0;
      end
      if (take_dump || take_row) begin
        sl_wr_gen_q[take_dump ? dz_slot : r_slot_q] <= sl_wr_gen_q[take_dump ? dz_slot : r_slot_q] + 16'd1;
      end
      if (dl_lost || de_lost) begin
        sl_lost_q[dl_slot_q] <= 1'b1;
      end
      if (wr_fire) begin
        sl_wr_acc_q[wr_slot_q] <= sl_wr_acc_q[wr_slot_q] + 16'd1;
        if (wr_dump_q) begin
          sl_dump_done_q[wr_slot_q] <= sl_dump_done_q[wr_slot_q] + 16'd1;
        end
        if (wr_row_end_q) begin
          sl_rows_done_q[wr_slot_q] <= sl_rows_done_q[wr_slot_q] + 9'd1;
        end
      end

      // Send one tile-end record per cycle
      tend_valid_q <= tend_any;
      tend_slot_q <= tend_pick;
      tend_lane_ok_q <= sl_lane_ok_q[tend_pick];
      tend_wcount_q <= sl_wr_acc_q[tend_pick];
      tend_wacc_q <= (sl_wr_acc_q[tend_pick] == sl_wr_gen_q[tend_pick]) && !sl_lost_q[tend_pick];
      tend_poison_q <= par_poison[tend_pick];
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
      end
    end
  end

  assign vpu_tend_valid   = tend_valid_q;
  assign vpu_tend_slot    = tend_slot_q;
  assign vpu_tend_lane_ok = tend_lane_ok_q;
  assign vpu_tend_wcount  = tend_wcount_q;
  assign vpu_tend_wacc    = tend_wacc_q;
  assign vpu_tend_poison  = tend_poison_q;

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

endmodule
