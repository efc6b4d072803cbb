// FP32 adder stand-in for the window sum proofs

module mld_cse_fadd #(
    parameter ROUND_UP = 0,
    parameter TAG_W = 1,
    parameter ROUND_BY_TAG = 0
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [TAG_W-1:0] in_tag,
    input logic in_bypass,
    input logic [31:0] in_a,
    input logic [31:0] in_b,
    output logic out_valid,
    output logic [TAG_W-1:0] out_tag,
    output logic [31:0] out_sum
);

  import cse_win_pkg::*;

  // Pass in_a on a bypass as the adder does, else mix the operands under the chosen rounding
  wire up = (ROUND_UP != 0) || ((ROUND_BY_TAG != 0) && in_tag[TAG_W-1]);
  wire [31:0] result = in_bypass ? in_a : mix(in_a, in_b, up);

  // Keep the adder's three cycles
  logic [2:0] valid_q;
  logic [TAG_W-1:0] tag_q[3];
  logic [31:0] sum_q[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[1:0], in_valid};
  end

  always_ff @(posedge clk) begin
    tag_q[0] <= in_tag;
    tag_q[1] <= tag_q[0];
    tag_q[2] <= tag_q[1];
    sum_q[0] <= result;
    sum_q[1] <= sum_q[0];
    sum_q[2] <= sum_q[1];
  end

  assign out_valid = valid_q[2];
  assign out_tag   = tag_q[2];
  assign out_sum   = sum_q[2];

endmodule
