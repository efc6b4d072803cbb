// Post-processor window stream

module mld_vpu_win (
    clk,
    rst_n,
    feed_win_valid,
    vpu_win_ready,
    feed_win_slot,
    feed_win_kind,
    feed_win_plast,
    feed_win_rlast,
    feed_win_tlast,
    wn_active,
    wn_intm,
    wn_pool,
    wn_avg,
    wn_res,
    wn_wcheck,
    wn_loaded,
    wn_hold,
    wn_room,
    wn_rs_count,
    wn_rs_slot,
    wn_fire,
    wn_claim,
    wn_fp,
    wn_pool_tap,
    wn_op,
    wn_pick,
    wn_idle,
    wn_out_valid,
    wn_out_kind,
    wn_out_slot,
    wn_out_pixel,
    wn_out_data,
    wn_row_end,
    wn_column
);
  parameter DCOLS = 32;

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_vpu_lane.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_LOG = $clog2(DCOLS);
  localparam RS_CNT_W = $clog2(MLD_VPU_RES_DEPTH + 1);
  localparam WIN_PEND_W = 4;

  input clk;
  input rst_n;
  input feed_win_valid;
  output vpu_win_ready;
  input [MLD_SLOT_W-1:0] feed_win_slot;
  input [MLD_WK_W-1:0] feed_win_kind;
  input feed_win_plast;
  input feed_win_rlast;
  input feed_win_tlast;
  input [MLD_SLOTS-1:0] wn_active;
  input [MLD_SLOTS-1:0] wn_intm;
  input [MLD_SLOTS-1:0] wn_pool;
  input [MLD_SLOTS-1:0] wn_avg;
  input [MLD_SLOTS-1:0] wn_res;
  input [MLD_SLOTS-1:0] wn_wcheck;
  input [MLD_SLOTS-1:0] wn_loaded;
  input wn_hold;
  input wn_room;
  input [RS_CNT_W-1:0] wn_rs_count;
  input [MLD_SLOT_W-1:0] wn_rs_slot;
  output wn_fire;
  output wn_claim;
  output wn_fp;
  output wn_pool_tap;
  output [MLD_VPU_WOP_W-1:0] wn_op;
  output [LANE_LOG-1:0] wn_pick;
  output wn_idle;
  output wn_out_valid;
  output [MLD_WK_W-1:0] wn_out_kind;
  output [MLD_SLOT_W-1:0] wn_out_slot;
  output [8:0] wn_out_pixel;
  output wn_out_data;
  output wn_row_end;
  output [1:0] wn_column;

  // Window stream, one tap per cycle and one FP tap every three cycles
  reg [1:0] gap_q;
  reg [8:0] pixel_q;
  reg [RS_CNT_W-1:0] claim_q;
  reg [WIN_PEND_W-1:0] win_pend_q;
  reg [1:0] column_q;
  wire win_go;
  wire [MLD_SLOT_W-1:0] win_slot = feed_win_slot;
  wire win_fp = !wn_intm[win_slot];
  wire win_pool = wn_pool[win_slot];
  wire win_chain = win_fp && (!win_pool || wn_avg[win_slot]);
  wire win_data = (feed_win_kind == MLD_WK_DATA);
  wire win_pixel = win_data && feed_win_plast;
  wire win_tile_ok = wn_active[win_slot] && (win_pool || wn_loaded[win_slot]);
  wire win_claim_ok = !wn_res[win_slot] ||
      ((wn_rs_count > claim_q) && ((claim_q != {RS_CNT_W{1'b0}}) || (wn_rs_slot == win_slot)));
  wire win_claim = feed_win_valid && vpu_win_ready && win_pixel;
  wire [MLD_SLOT_W-1:0] wo_slot;
  // Check taps wait while the identity walk still needs the last row's check results
  assign vpu_win_ready = win_tile_ok && (gap_q == 2'd0) && (win_data || !wn_hold) &&
      (!win_pixel || (wn_room && win_claim_ok));
  assign wn_fire = feed_win_valid && vpu_win_ready;
  assign wn_claim = win_claim;
  assign wn_fp = win_fp;
  assign wn_pool_tap = win_pool;
  assign wn_pick = pixel_q[LANE_LOG-1:0];
  assign wn_op = !win_pool ? MLD_VPU_WOP_MAC : (wn_avg[win_slot] ? MLD_VPU_WOP_AVG : MLD_VPU_WOP_MAX);
  assign wn_idle = (win_pend_q == {WIN_PEND_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= 2'd0;
      pixel_q <= 9'd0;
      claim_q <= {RS_CNT_W{1'b0}};
      win_pend_q <= {WIN_PEND_W{1'b0}};
    end else begin
      if (wn_fire && win_chain) begin
        gap_q <= MLD_VPU_FP_TAP_GAP[1:0] - 2'd1;
      end else if (gap_q != 2'd0) begin
        gap_q <= gap_q - 2'd1;
      end
      if (wn_fire && feed_win_tlast) begin
        pixel_q <= 9'd0;
      end else if (win_claim) begin
        pixel_q <= pixel_q + 9'd1;
      end
      if (win_claim && wn_res[win_slot] && !(win_go && wn_res[wo_slot])) begin
        claim_q <= claim_q + 1'b1;
      end else if (!(win_claim && wn_res[win_slot]) && win_go && wn_res[wo_slot]) begin
        claim_q <= claim_q - 1'b1;
      end
      if (win_claim && !win_go) begin
        win_pend_q <= win_pend_q + 1'b1;
      end else if (win_go && !win_claim) begin
        win_pend_q <= win_pend_q - 1'b1;
      end
    end
  end

  // Carry each pixel beside the window MACs
  reg [MLD_VPU_WMAC_LAT-1:0] wd_valid;
  reg [MLD_WK_W-1:0] wd_kind[0:MLD_VPU_WMAC_LAT-1];
  reg [MLD_SLOT_W-1:0] wd_slot[0:MLD_VPU_WMAC_LAT-1];
  reg [8:0] wd_pixel[0:MLD_VPU_WMAC_LAT-1];
  reg [MLD_VPU_WMAC_LAT-1:0] wd_rlast;
  integer w;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_valid <= {MLD_VPU_WMAC_LAT{1'b0}};
      wd_rlast <= {MLD_VPU_WMAC_LAT{1'b0}};
      for (w = 0; w < MLD_VPU_WMAC_LAT; w = w + 1) begin
        wd_kind[w]  <= MLD_WK_DATA;
        wd_slot[w]  <= {MLD_SLOT_W{1'b0}};
        wd_pixel[w] <= 9'd0;
      end
    end else begin
      wd_valid <= {wd_valid[MLD_VPU_WMAC_LAT-2:0], wn_fire && feed_win_plast};
      wd_rlast <= {wd_rlast[MLD_VPU_WMAC_LAT-2:0], wn_fire && feed_win_rlast};
      wd_kind[0] <= feed_win_kind;
      wd_slot[0] <= win_slot;
      wd_pixel[0] <= pixel_q;
      for (w = 1; w < MLD_VPU_WMAC_LAT; w = w + 1) begin
        wd_kind[w]  <= wd_kind[w-1];
        wd_slot[w]  <= wd_slot[w-1];
        wd_pixel[w] <= wd_pixel[w-1];
      end
    end
  end

  wire wo_valid = wd_valid[MLD_VPU_WMAC_LAT-1];
  wire [MLD_WK_W-1:0] wo_kind = wd_kind[MLD_VPU_WMAC_LAT-1];
  assign wo_slot = wd_slot[MLD_VPU_WMAC_LAT-1];
  assign win_go = wo_valid && (wo_kind == MLD_WK_DATA);
  assign wn_out_valid = wo_valid;
  assign wn_out_kind = wo_kind;
  assign wn_out_slot = wo_slot;
  assign wn_out_pixel = wd_pixel[MLD_VPU_WMAC_LAT-1];
  assign wn_out_data = win_go;
  assign wn_row_end = wo_valid && wd_rlast[MLD_VPU_WMAC_LAT-1] && wn_wcheck[wo_slot];
  assign wn_column = column_q;

  // Output position within the row, for the four partial sums

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_q <= 2'd0;
    end else if (wo_valid && wd_rlast[MLD_VPU_WMAC_LAT-1]) begin
      column_q <= 2'd0;
    end else if (win_go) begin
      column_q <= column_q + 2'd1;
    end
  end

endmodule
