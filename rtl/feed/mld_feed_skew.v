// Activation skew

module mld_feed_skew (
    clk,
    lanes_in,
    lanes_out
);
  parameter ROWS = 32;
  // Every feed module takes the same parameter set, so some go unused
  /* verilator lint_off UNUSEDPARAM */
  parameter DCOLS = 32;
  parameter SPM_KIB = 512;
  /* verilator lint_on UNUSEDPARAM */
  parameter L = 3;

  `include "mld_defs.vh"

  input clk;
  input [ROWS*MLD_ACT_W-1:0] lanes_in;
  output [ROWS*MLD_ACT_W-1:0] lanes_out;

  genvar lane;
  generate
    for (lane = 0; lane < ROWS; lane = lane + 1) begin : g_lane
      // Delay lane k by L*k cycles after the row register
      localparam DEPTH = L * lane + 1;
      reg [MLD_ACT_W-1:0] pipe_q[0:DEPTH-1];
      integer stage;
      always @(posedge clk) begin
        pipe_q[0] <= lanes_in[lane*MLD_ACT_W+:MLD_ACT_W];
        for (stage = 1; stage < DEPTH; stage = stage + 1) pipe_q[stage] <= pipe_q[stage-1];
      end
      assign lanes_out[lane*MLD_ACT_W+:MLD_ACT_W] = pipe_q[DEPTH-1];
    end
  endgenerate

endmodule
