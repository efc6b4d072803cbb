// Checksum weight chain stage

module mld_cse_cstage (
    clk,
    rst_n,
    cs_element,
    cs_sum_in,
    cs_abs_in,
    cs_sum,
    cs_abs
);
  `include "mld_defs.vh"
  `include "mld_cse_defs.vh"

  input clk;
  input rst_n;
  input [MLD_OP_W-1:0] cs_element;
  input [31:0] cs_sum_in;
  input [31:0] cs_abs_in;
  output [31:0] cs_sum;
  output [31:0] cs_abs;

  wire [31:0] element_fp;

  mld_cse_n2f u_n2f (
      .operand(cs_element),
      .value  (element_fp)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  // Chain adders run every cycle, so their valid and tag outputs are not needed
  mld_cse_fadd #(
      .ROUND_UP(0)
  ) u_sum (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(1'b1),
      .in_tag(1'b0),
      .in_bypass(cs_element[MLD_OP_SKIP]),
      .in_a(cs_sum_in),
      .in_b(element_fp),
      .out_valid(),
      .out_tag(),
      .out_sum(cs_sum)
  );
  mld_cse_fadd #(
      .ROUND_UP(1)
  ) u_abs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(1'b1),
      .in_tag(1'b0),
      .in_bypass(cs_element[MLD_OP_SKIP]),
      .in_a(cs_abs_in),
      .in_b({1'b0, element_fp[30:0]}),
      .out_valid(),
      .out_tag(),
      .out_sum(cs_abs)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
