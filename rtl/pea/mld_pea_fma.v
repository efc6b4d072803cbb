// FP32 multiply-add pipeline

module mld_pea_fma (
    clk,
    fma_int_p1,
    fma_skip_p1,
    fma_nan_p1,
    fma_inf_p1,
    fma_sign_p1,
    fma_exp_p1,
    fma_sig_p1,
    fma_psum_in,
    fma_psum_out
);
  parameter L = 3;

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mld_defs.vh"
  `include "mld_pea_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input fma_int_p1;
  input fma_skip_p1;
  input fma_nan_p1;
  input fma_inf_p1;
  input fma_sign_p1;
  input [9:0] fma_exp_p1;
  input [31:0] fma_sig_p1;
  input [31:0] fma_psum_in;
  output [31:0] fma_psum_out;

  localparam WIN = MLD_PEA_WIN_W;
  localparam EW = MLD_PEA_EXP_W;
  localparam signed [EW-1:0] PROD_BIAS = MLD_PEA_PBIAS;
  localparam signed [EW-1:0] TINY_EXP = -183;
  localparam signed [EW-1:0] SUBN_LIM = 161;

  function [5:0] lzc32;
    input [31:0] value;
    integer i;
    begin
      lzc32 = 6'd32;
      for (i = 0; i < 32; i = i + 1) begin
        if (value[i]) lzc32 = 6'd31 - i[5:0];
      end
    end
  endfunction

  function [5:0] lzc36;
    input [35:0] value;
    integer i;
    begin
      lzc36 = 6'd36;
      for (i = 0; i < 36; i = i + 1) begin
        if (value[i]) lzc36 = 6'd35 - i[5:0];
      end
    end
  endfunction

  // P2: normalize the product
  wire [5:0] prod_lz_p2_d = lzc32(fma_sig_p1);
  wire [31:0] prod_norm_p2_d = fma_sig_p1 << prod_lz_p2_d;
  wire signed [EW-1:0] prod_exp_p2_d = $signed(
      {2'b00, fma_exp_p1}
  ) - PROD_BIAS - $signed(
      {6'd0, prod_lz_p2_d}
  );
  wire prod_tiny_p2_d = prod_exp_p2_d < TINY_EXP;
  wire [31:0] prod_int_p2_d = fma_sign_p1 ? -fma_sig_p1 : fma_sig_p1;

  reg int_p2;
  reg skip_p2;
  reg nan_p2;
  reg inf_p2;
  reg zero_p2;
  reg sign_p2;
  reg signed [EW-1:0] exp_p2;
  reg [31:0] sig_p2;

  // Products below 2^-151 only set the sticky bit, so clamp them to one fixed exponent.
  always @(posedge clk) begin
    int_p2  <= fma_int_p1;
    skip_p2 <= fma_skip_p1;
    nan_p2  <= fma_nan_p1;
    inf_p2  <= fma_inf_p1;
    zero_p2 <= ~|fma_sig_p1;
    sign_p2 <= fma_sign_p1;
    exp_p2  <= prod_tiny_p2_d ? TINY_EXP : prod_exp_p2_d;
    if (fma_int_p1) begin
      sig_p2 <= prod_int_p2_d;
    end else if (prod_tiny_p2_d) begin
      sig_p2 <= 32'h8000_0000;
    end else begin
      sig_p2 <= prod_norm_p2_d;
    end
  end

  // A1: decode the partial sum
  wire c_sign = fma_psum_in[31];
  wire [7:0] c_exp = fma_psum_in[30:23];
  wire [22:0] c_man = fma_psum_in[22:0];
  wire c_nan = (&c_exp) & (|c_man);
  wire c_inf = (&c_exp) & ~(|c_man);
  wire c_zero = ~|fma_psum_in[30:0];
  wire [23:0] c_sig = {|c_exp, c_man};
  wire signed [EW-1:0] c_lsb_exp = (c_exp == 8'd0) ? -12'sd149 : $signed({4'd0, c_exp}) - 12'sd150;

  // Align the smaller operand under the larger one
  wire signed [EW-1:0] exp_gap = exp_p2 - c_lsb_exp + 12'sd8;
  wire prod_big = ~exp_gap[EW-1];
  wire [EW-1:0] gap_neg = -exp_gap;
  // A shift of WIN already moves every bit into the sticky position
  wire [5:0] shift_c = (exp_gap > WIN) ? WIN[5:0] : exp_gap[5:0];
  wire [5:0] shift_p = ($signed(gap_neg) > WIN) ? WIN[5:0] : gap_neg[5:0];
  wire [WIN-1:0] prod_win = {1'b0, sig_p2, 3'b000};
  wire [WIN-1:0] c_win = {1'b0, c_sig, 11'd0};
  wire [WIN-1:0] small_win = prod_big ? c_win : prod_win;
  wire [5:0] small_shift = prod_big ? shift_c : shift_p;
  wire [2*WIN-1:0] small_wide = {small_win, {WIN{1'b0}}} >> small_shift;
  wire [WIN-1:0] small_jam = {small_wide[2*WIN-1:WIN+1], small_wide[WIN] | (|small_wide[WIN-1:0])};

  // Resolve NaN, infinity, zero, skip and INT results early
  wire nan_any = nan_p2 | c_nan | (inf_p2 & c_inf & (sign_p2 ^ c_sign));
  wire [31:0] int_sum = fma_psum_in + sig_p2;
  wire spec_a1_d = skip_p2 | int_p2 | nan_any | inf_p2 | c_inf | zero_p2;
  reg [31:0] spec_val_a1_d;
  always @(*) begin
    if (skip_p2) begin
      spec_val_a1_d = fma_psum_in;
    end else if (int_p2) begin
      spec_val_a1_d = int_sum;
    end else if (nan_any) begin
      spec_val_a1_d = MLD_PEA_QNAN;
    end else if (inf_p2) begin
      spec_val_a1_d = {sign_p2, MLD_PEA_INF};
    end else if (zero_p2 && c_zero) begin
      spec_val_a1_d = {sign_p2 & c_sign, 31'd0};
    end else begin
      spec_val_a1_d = fma_psum_in;
    end
  end

  reg [WIN-1:0] x_a1;
  reg [WIN-1:0] y_a1;
  reg sub_a1;
  reg sx_a1;
  reg sy_a1;
  reg signed [EW-1:0] wexp_a1;
  reg spec_a1;
  reg [31:0] spec_val_a1;

  always @(posedge clk) begin
    x_a1 <= prod_big ? prod_win : c_win;
    y_a1 <= small_jam;
    sub_a1 <= sign_p2 ^ c_sign;
    sx_a1 <= prod_big ? sign_p2 : c_sign;
    sy_a1 <= prod_big ? c_sign : sign_p2;
    wexp_a1 <= prod_big ? exp_p2 - 12'sd3 : c_lsb_exp - 12'sd11;
    spec_a1 <= spec_a1_d;
    spec_val_a1 <= spec_val_a1_d;
  end

  // A2: add or subtract, count leading zeros
  // Both operands keep their top bit clear, so the sum cannot carry out
  wire [WIN-1:0] sum_a2_d = x_a1 + y_a1;
  wire [WIN:0] diff_a2_d = {1'b0, x_a1} - {1'b0, y_a1};
  wire [WIN-1:0] rdiff_a2_d = y_a1 - x_a1;
  wire neg_a2_d = sub_a1 & diff_a2_d[WIN];
  reg [WIN-1:0] mag_a2_d;
  always @(*) begin
    if (!sub_a1) begin
      mag_a2_d = sum_a2_d;
    end else if (diff_a2_d[WIN]) begin
      mag_a2_d = rdiff_a2_d;
    end else begin
      mag_a2_d = diff_a2_d[WIN-1:0];
    end
  end
  wire cancel_a2_d = ~|mag_a2_d;
  wire [5:0] lz_a2_d = lzc36(mag_a2_d);

  // Stop normalizing at the subnormal boundary
  wire signed [EW-1:0] lim_a2_d = wexp_a1 + SUBN_LIM;
  wire [5:0] sh_a2_d = ($signed({6'd0, lz_a2_d}) < lim_a2_d) ? lz_a2_d : lim_a2_d[5:0];

  reg [WIN-1:0] mag_a2;
  reg [5:0] sh_a2;
  reg signed [EW-1:0] lim_a2;
  reg sign_a2;
  reg spec_a2;
  reg [31:0] spec_val_a2;

  // An exact cancellation gives +0 under round to nearest even
  always @(posedge clk) begin
    mag_a2 <= mag_a2_d;
    sh_a2 <= sh_a2_d;
    lim_a2 <= lim_a2_d;
    sign_a2 <= neg_a2_d ? sy_a1 : sx_a1;
    spec_a2 <= spec_a1 | cancel_a2_d;
    spec_val_a2 <= spec_a1 ? spec_val_a1 : 32'd0;
  end

  // A3: normalize, round and pack
  wire signed [EW-1:0] ebm1_a3_d = lim_a2 - $signed({6'd0, sh_a2});
  wire [WIN-1:0] norm_a3_d = mag_a2 << sh_a2;
  wire [23:0] sig_a3_d = norm_a3_d[WIN-1:WIN-24];
  wire guard_a3_d = norm_a3_d[WIN-25];
  wire sticky_a3_d = |norm_a3_d[WIN-26:0];
  wire round_a3_d = guard_a3_d & (sticky_a3_d | sig_a3_d[0]);
  wire ovf_a3_d = ebm1_a3_d > 12'sd253;

  // Adding the hidden bit into the exponent field also carries a rounded-up significand
  wire [30:0] packed_a3_d = {ebm1_a3_d[7:0], 23'd0} + {7'd0, sig_a3_d} + {30'd0, round_a3_d};

  reg [31:0] res_a3;
  always @(posedge clk) begin
    if (spec_a2) begin
      res_a3 <= spec_val_a2;
    end else if (ovf_a3_d) begin
      res_a3 <= {sign_a2, MLD_PEA_INF};
    end else begin
      res_a3 <= {sign_a2, packed_a3_d};
    end
  end

  // Pad the partial sum path to L stages
  generate
    if (L > MLD_PEA_ADD) begin : g_pad
      reg [31:0] pad_q[0:L-MLD_PEA_ADD-1];
      integer i;
      always @(posedge clk) begin
        pad_q[0] <= res_a3;
        for (i = 1; i < L - MLD_PEA_ADD; i = i + 1) begin
          pad_q[i] <= pad_q[i-1];
        end
      end
      assign fma_psum_out = pad_q[L-MLD_PEA_ADD-1];
    end else begin : g_nopad
      assign fma_psum_out = res_a3;
    end
  endgenerate

endmodule
