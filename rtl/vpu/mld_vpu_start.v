// Post-processor row start

module mld_vpu_start (
    st_ib_valid,
    st_ib_ready,
    st_ib_tag,
    st_par_ready,
    st_res,
    st_pool,
    st_rs_valid,
    st_rs_slot,
    st_rs_pop,
    st_room,
    st_win_idle,
    st_win_claim,
    st_win_go,
    st_win_fp,
    st_win_slot,
    st_win_pixel,
    st_row_go,
    st_go,
    st_slot,
    st_row,
    st_check_lane,
    st_pool_row,
    st_pool_weight
);
  parameter DCOLS = 32;

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_LOG = $clog2(DCOLS);

  // Weight of one for pooling taps: FP 128 * 2^(153-160), INT 1
  localparam [MLD_OP_W-1:0] POOL_ONE_FP = {4'd0, 9'd153, 8'h80};
  localparam [MLD_OP_W-1:0] POOL_ONE_INT = {4'd0, 9'd0, 8'h01};

  input st_ib_valid;
  output st_ib_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only slot and row of the tag are needed after the buffer
  input [MLD_RT_W-1:0] st_ib_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  input [MLD_SLOTS-1:0] st_par_ready;
  input [MLD_SLOTS-1:0] st_res;
  input [MLD_SLOTS-1:0] st_pool;
  input st_rs_valid;
  input [MLD_SLOT_W-1:0] st_rs_slot;
  output st_rs_pop;
  input st_room;
  input st_win_idle;
  input st_win_claim;
  input st_win_go;
  input st_win_fp;
  input [MLD_SLOT_W-1:0] st_win_slot;
  input [8:0] st_win_pixel;
  output st_row_go;
  output st_go;
  output [MLD_SLOT_W-1:0] st_slot;
  output [8:0] st_row;
  output [LANE_LOG-1:0] st_check_lane;
  output st_pool_row;
  output [MLD_OP_W-1:0] st_pool_weight;

  // Start a row when its parameters and residual are in and the result queue has room
  wire [MLD_SLOT_W-1:0] ib_slot = st_ib_tag[MLD_RT_SLOT_LSB+:MLD_SLOT_W];
  wire [8:0] ib_row = st_ib_tag[MLD_RT_ROW_LSB+:MLD_RT_ROW_W];
  wire ib_res_ok = !st_res[ib_slot] || (st_rs_valid && (st_rs_slot == ib_slot));
  assign st_ib_ready = st_par_ready[ib_slot] && st_room && ib_res_ok && st_win_idle && !st_win_claim;
  assign st_row_go = st_ib_valid && st_ib_ready;

  // Give a window pixel the lanes ahead of a buffer row
  assign st_go = st_row_go || st_win_go;
  assign st_slot = st_win_go ? st_win_slot : ib_slot;
  assign st_row = st_win_go ? st_win_pixel : ib_row;
  assign st_check_lane = st_row[LANE_LOG-1:0];
  assign st_pool_row = st_win_go && st_pool[st_win_slot];
  assign st_rs_pop = st_go && st_res[st_slot];
  assign st_pool_weight = st_win_fp ? POOL_ONE_FP : POOL_ONE_INT;

endmodule
