// Check row sums of one activation lane

module mld_cse_alane (
    clk,
    rst_n,
    al_valid,
    al_first,
    al_index,
    al_finish,
    al_element,
    al_any,
    al_done,
    al_digit0,
    al_digit1,
    al_digit2,
    al_magnitude
);
  `include "mld_defs.vh"
  `include "mld_cse_defs.vh"

  input clk;
  input rst_n;
  input al_valid;
  input al_first;
  input [1:0] al_index;
  input al_finish;
  input [MLD_OP_W-1:0] al_element;
  input al_any;
  output al_done;
  output [MLD_OP_W-1:0] al_digit0;
  output [MLD_OP_W-1:0] al_digit1;
  output [MLD_OP_W-1:0] al_digit2;
  output [MLD_OP_W-1:0] al_magnitude;

  wire [31:0] element_fp;
  wire [31:0] lane_sum;
  wire [31:0] lane_abs;
  // Both accumulators share one schedule, so one done flag serves; the rest feed the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire sum_busy;
  wire abs_busy;
  wire abs_done;
  /* verilator lint_on UNUSEDSIGNAL */

  mld_cse_n2f u_n2f (
      .operand(al_element),
      .value  (element_fp)
  );
  mld_cse_acc4 #(
      .ROUND_UP(0)
  ) u_sum (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(al_valid),
      .in_first(al_first),
      .in_index(al_index),
      .in_skip(al_element[MLD_OP_SKIP]),
      .in_data(element_fp),
      .finish(al_finish),
      .busy(sum_busy),
      .out_valid(al_done),
      .out_sum(lane_sum)
  );
  mld_cse_acc4 #(
      .ROUND_UP(1)
  ) u_abs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(al_valid),
      .in_first(al_first),
      .in_index(al_index),
      .in_skip(al_element[MLD_OP_SKIP]),
      .in_data({1'b0, element_fp[30:0]}),
      .finish(al_finish),
      .busy(abs_busy),
      .out_valid(abs_done),
      .out_sum(lane_abs)
  );
  mld_cse_split u_split (
      .column_sum(lane_sum),
      .magnitude_sum(lane_abs),
      .lane_valid(al_any),
      .digit0(al_digit0),
      .digit1(al_digit1),
      .digit2(al_digit2),
      .magnitude(al_magnitude)
  );

endmodule
