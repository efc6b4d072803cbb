// Window stream parity check

module mld_vpu_wpar (
    clk,
    rst_n,
    wp_valid,
    wp_slot,
    wp_tlast,
    wp_ncols,
    wp_data,
    wp_par,
    wp_out_slot,
    wp_out_tlast,
    wp_fail,
    wp_lane
);
  parameter DCOLS = 32;

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_vpu_lane.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input wp_valid;
  input [MLD_SLOT_W-1:0] wp_slot;
  input wp_tlast;
  input [MLD_TC_NCOLS_W-1:0] wp_ncols;
  input [DCOLS*MLD_WOP_W-1:0] wp_data;
  input [DCOLS-1:0] wp_par;
  output [MLD_SLOT_W-1:0] wp_out_slot;
  output wp_out_tlast;
  output wp_fail;
  output [7:0] wp_lane;

  // Re-form each lane's parity and compare it with the sent one
  reg [DCOLS-1:0] mismatch;
  integer lane;
  always @(*) begin
    for (lane = 0; lane < DCOLS; lane = lane + 1) begin
      mismatch[lane] = (^wp_data[lane*MLD_WOP_W+:MLD_WOP_W]) != wp_par[lane];
      if (lane >= wp_ncols) begin
        mismatch[lane] = 1'b0;
      end
    end
  end

  // Stage 1: the failing lanes of the transfer
  reg s1_valid_q;
  reg s1_tlast_q;
  reg [MLD_SLOT_W-1:0] s1_slot_q;
  reg [DCOLS-1:0] s1_mismatch_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_tlast_q <= 1'b0;
      s1_slot_q <= {MLD_SLOT_W{1'b0}};
      s1_mismatch_q <= {DCOLS{1'b0}};
    end else begin
      s1_valid_q <= wp_valid;
      s1_tlast_q <= wp_valid && wp_tlast;
      s1_slot_q <= wp_slot;
      s1_mismatch_q <= wp_valid ? mismatch : {DCOLS{1'b0}};
    end
  end

  // Pick the lowest failing lane
  reg first_any;
  reg [7:0] first_lane;
  integer search;
  always @(*) begin
    first_any  = 1'b0;
    first_lane = MLD_VPU_NO_LANE;
    for (search = DCOLS - 1; search >= 0; search = search - 1) begin
      if (s1_mismatch_q[search]) begin
        first_any  = 1'b1;
        first_lane = search[7:0];
      end
    end
  end

  // Stage 2: the verdict of the transfer
  reg s2_tlast_q;
  reg [MLD_SLOT_W-1:0] s2_slot_q;
  reg s2_fail_q;
  reg [7:0] s2_lane_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_tlast_q <= 1'b0;
      s2_slot_q  <= {MLD_SLOT_W{1'b0}};
      s2_fail_q  <= 1'b0;
      s2_lane_q  <= MLD_VPU_NO_LANE;
    end else begin
      s2_tlast_q <= s1_tlast_q;
      s2_slot_q  <= s1_slot_q;
      s2_fail_q  <= s1_valid_q && first_any;
      s2_lane_q  <= first_lane;
    end
  end

  assign wp_out_slot = s2_slot_q;
  assign wp_out_tlast = s2_tlast_q;
  assign wp_fail = s2_fail_q;
  assign wp_lane = s2_lane_q;

endmodule
