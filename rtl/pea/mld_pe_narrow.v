// Narrow processing element

module mld_pe_narrow (
    clk,
    pe_act,
    pe_wld_valid,
    pe_wld_buf,
    pe_wld_int,
    pe_wld_absa,
    pe_wld_weight,
    pe_psum_in,
    pe_psum_out
);
  parameter L = 3;

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mld_defs.vh"
  `include "mld_pea_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input [MLD_ACT_W-1:0] pe_act;
  input pe_wld_valid;
  input pe_wld_buf;
  input pe_wld_int;
  input pe_wld_absa;
  input [MLD_OP_W-1:0] pe_wld_weight;
  input [31:0] pe_psum_in;
  output [31:0] pe_psum_out;

  mld_pea_pe #(
      .WSIG_W(8),
      .L(L)
  ) u_pe (
      .clk(clk),
      .pe_act(pe_act),
      .pe_wld_valid(pe_wld_valid),
      .pe_wld_buf(pe_wld_buf),
      .pe_wld_int(pe_wld_int),
      .pe_wld_absa(pe_wld_absa),
      .pe_wld_weight(pe_wld_weight),
      .pe_psum_in(pe_psum_in),
      .pe_psum_out(pe_psum_out)
  );

endmodule
