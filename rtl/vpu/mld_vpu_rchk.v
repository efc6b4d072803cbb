// Post-processor row checks

module mld_vpu_rchk (
    clk,
    rst_n,
    ck_ncols,
    ck_epi_slot,
    ck_epi_row,
    ck_out_valid,
    ck_lane_result,
    ck_wo_valid,
    ck_wo_slot,
    ck_wo_lane,
    ck_mac_sum,
    ck_out_slot,
    ck_out_row,
    ck_out_check,
    ck_check_fail,
    ck_mac_fail
);
  parameter DCOLS = 32;

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_vpu_lane.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_LOG = $clog2(DCOLS);

  input clk;
  input rst_n;
  input [MLD_SLOTS*MLD_TC_NCOLS_W-1:0] ck_ncols;
  input [MLD_SLOT_W-1:0] ck_epi_slot;
  input [8:0] ck_epi_row;
  input ck_out_valid;
  input [(DCOLS+1)*32-1:0] ck_lane_result;
  input ck_wo_valid;
  input [MLD_SLOT_W-1:0] ck_wo_slot;
  input [LANE_LOG-1:0] ck_wo_lane;
  input [(DCOLS+1)*32-1:0] ck_mac_sum;
  output [MLD_SLOT_W-1:0] ck_out_slot;
  output [8:0] ck_out_row;
  output [LANE_LOG-1:0] ck_out_check;
  output ck_check_fail;
  output ck_mac_fail;

  // Compare the check lane's window result with its lane's
  wire [MLD_TC_NCOLS_W-1:0] wo_ncols = ck_ncols[ck_wo_slot*MLD_TC_NCOLS_W+:MLD_TC_NCOLS_W];
  wire wo_used = ({{(MLD_TC_NCOLS_W - LANE_LOG) {1'b0}}, ck_wo_lane} < wo_ncols);
  assign ck_mac_fail = ck_wo_valid && wo_used && (ck_mac_sum[DCOLS*32+:32] != ck_mac_sum[ck_wo_lane*32+:32]);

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
      meta_slot_q[0] <= ck_epi_slot;
      meta_row_q[0]  <= ck_epi_row;
      for (m = 1; m < MLD_VPU_LANE_LAT; m = m + 1) begin
        meta_slot_q[m] <= meta_slot_q[m-1];
        meta_row_q[m]  <= meta_row_q[m-1];
      end
    end
  end

  // Compare the rotating check lane with the lane it stands in for
  wire [MLD_SLOT_W-1:0] out_slot = meta_slot_q[MLD_VPU_LANE_LAT-1];
  wire [8:0] out_row_index = meta_row_q[MLD_VPU_LANE_LAT-1];
  wire [LANE_LOG-1:0] out_check = out_row_index[LANE_LOG-1:0];
  wire [MLD_TC_NCOLS_W-1:0] out_ncols = ck_ncols[out_slot*MLD_TC_NCOLS_W+:MLD_TC_NCOLS_W];
  wire [31:0] check_result = ck_lane_result[DCOLS*32+:32];
  wire [31:0] checked_result = ck_lane_result[out_check*32+:32];
  wire check_used = ({{(MLD_TC_NCOLS_W - LANE_LOG) {1'b0}}, out_check} < out_ncols);
  assign ck_check_fail = ck_out_valid && check_used && (check_result != checked_result);

  assign ck_out_slot = out_slot;
  assign ck_out_row = out_row_index;
  assign ck_out_check = out_check;

endmodule
