// Activation broadcast tree

module mld_pea_bcast (
    clk,
    bc_act_in,
    bc_act_out
);
  parameter ROWS = 32;
  parameter PCOLS = 35;

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mld_defs.vh"
  `include "mld_pea_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam W = MLD_ACT_W;
  localparam GROUPS = (PCOLS + MLD_PEA_FANOUT - 1) / MLD_PEA_FANOUT;

  input clk;
  input [ROWS*W-1:0] bc_act_in;
  output [PCOLS*ROWS*W-1:0] bc_act_out;

  reg [ROWS*W-1:0] lane_q;

  // Keep one copy per column group, so that synthesis does not merge the fanout stage back.
  (* keep *) reg [ROWS*GROUPS*W-1:0] group_q;

  // Register each lane, then fan out to the column groups
  integer j;
  integer g;
  always @(posedge clk) begin
    lane_q <= bc_act_in;
    for (j = 0; j < ROWS; j = j + 1) begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        group_q[(j*GROUPS+g)*W+:W] <= lane_q[j*W+:W];
      end
    end
  end

  // Route each column to its group copy
  genvar c;
  genvar k;
  generate
    for (c = 0; c < PCOLS; c = c + 1) begin : g_col
      for (k = 0; k < ROWS; k = k + 1) begin : g_lane
        assign bc_act_out[(c*ROWS+k)*W+:W] = group_q[(k*GROUPS+c/MLD_PEA_FANOUT)*W+:W];
      end
    end
  endgenerate

endmodule
