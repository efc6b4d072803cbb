// Processing element core

module mld_pea_pe (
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
  parameter WSIG_W = 8;
  parameter L = 3;

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mld_defs.vh"
  `include "mld_pea_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WOP_W = WSIG_W + MLD_EXP_W + 4;
  localparam WSIGN = WSIG_W + MLD_EXP_W;
  localparam WINF = WSIGN + 1;
  localparam WNAN = WSIGN + 2;
  localparam WSKIP = WSIGN + 3;
  localparam PROD_W = WSIG_W + 8;
  localparam WBUF_W = WOP_W + 2;

  input clk;
  input [MLD_ACT_W-1:0] pe_act;
  input pe_wld_valid;
  input pe_wld_buf;
  input pe_wld_int;
  input pe_wld_absa;
  input [WOP_W-1:0] pe_wld_weight;
  input [31:0] pe_psum_in;
  output [31:0] pe_psum_out;

  reg [WBUF_W-1:0] wbuf0_q;
  reg [WBUF_W-1:0] wbuf1_q;

  // Capture weights into the addressed buffer
  always @(posedge clk) begin
    if (pe_wld_valid && !pe_wld_buf) begin
      wbuf0_q <= {pe_wld_absa, pe_wld_int, pe_wld_weight};
    end
    if (pe_wld_valid && pe_wld_buf) begin
      wbuf1_q <= {pe_wld_absa, pe_wld_int, pe_wld_weight};
    end
  end

  // Pick the buffer named by the row
  wire [WBUF_W-1:0] wsel = pe_act[MLD_ACT_BUFSEL] ? wbuf1_q : wbuf0_q;
  wire w_absa = wsel[WOP_W+1];
  wire w_int = wsel[WOP_W];
  wire [WSIG_W-1:0] b_sig = wsel[WSIG_W-1:0];
  wire [MLD_EXP_W-1:0] b_exp = wsel[WSIG_W+:MLD_EXP_W];
  wire b_zero = ~|b_sig;

  wire [7:0] a_sig = pe_act[MLD_OP_SIG_LSB+:MLD_OP_SIG_W];
  wire [MLD_EXP_W-1:0] a_exp = pe_act[MLD_OP_EXP_LSB+:MLD_EXP_W];
  wire a_zero = ~|a_sig;

  // Apply the magnitude flags
  wire [7:0] a_mag = (w_int && a_sig[7]) ? -a_sig : a_sig;
  wire a_sign = (w_int ? a_sig[7] : pe_act[MLD_OP_SIGN]) & ~w_absa;
  wire b_sign = wsel[WSIGN] & ~pe_act[MLD_ACT_MAGROW];

  // Classify the product
  wire a_nan = pe_act[MLD_OP_NAN];
  wire a_inf = pe_act[MLD_OP_INF];
  wire b_nan = wsel[WNAN];
  wire b_inf = wsel[WINF];
  wire prod_nan = a_nan | b_nan | (a_inf & b_zero & ~b_inf) | (b_inf & a_zero & ~a_inf);
  wire prod_inf = (a_inf | b_inf) & ~prod_nan;

  reg int_p1;
  reg skip_p1;
  reg nan_p1;
  reg inf_p1;
  reg sign_p1;
  reg [9:0] exp_p1;
  reg [PROD_W-1:0] prod_p1;

  // P1: multiply
  always @(posedge clk) begin
    int_p1  <= w_int;
    skip_p1 <= pe_act[MLD_OP_SKIP] | wsel[WSKIP];
    nan_p1  <= prod_nan;
    inf_p1  <= prod_inf;
    sign_p1 <= a_sign ^ b_sign;
    exp_p1  <= {1'b0, a_exp} + {1'b0, b_exp};
    prod_p1 <= a_mag * b_sig;
  end

  // Place an FP product at the top of the 32-bit field and an INT product at the bottom
  wire [31:0] prod_fp = {prod_p1, {(32 - PROD_W) {1'b0}}};
  wire [31:0] prod_int = {{(32 - PROD_W) {1'b0}}, prod_p1};

  mld_pea_fma #(
      .L(L)
  ) u_fma (
      .clk(clk),
      .fma_int_p1(int_p1),
      .fma_skip_p1(skip_p1),
      .fma_nan_p1(nan_p1),
      .fma_inf_p1(inf_p1),
      .fma_sign_p1(sign_p1),
      .fma_exp_p1(exp_p1),
      .fma_sig_p1(int_p1 ? prod_int : prod_fp),
      .fma_psum_in(pe_psum_in),
      .fma_psum_out(pe_psum_out)
  );

endmodule
