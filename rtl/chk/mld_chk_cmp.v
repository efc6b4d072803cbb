// FP check threshold comparator

module mld_chk_cmp (
    clk,
    rst_n,
    cmp_valid,
    cmp_x,
    cmp_y,
    cmp_mag,
    cmp_kappa,
    cmp_nterm,
    cmp_onesided,
    cmp_res_valid,
    cmp_eval,
    cmp_pass
);
  // The includes hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mld_acc_defs.vh"
  `include "mld_chk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input cmp_valid;
  input [31:0] cmp_x;
  input [31:0] cmp_y;
  // Only the size of the magnitude counts, so its sign bit is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input [31:0] cmp_mag;
  /* verilator lint_on UNUSEDSIGNAL */
  input [MLD_CHK_KAPPA_W-1:0] cmp_kappa;
  input [MLD_CHK_NTERM_W-1:0] cmp_nterm;
  input cmp_onesided;
  output cmp_res_valid;
  output cmp_eval;
  output cmp_pass;

  localparam MAIN_W = MLD_CHK_KAPPA_W + MLD_F32_SIG_W;

  // Unpack to integer significand and LSB exponent
  wire [23:0] x_sig = {cmp_x[30:23] != 8'd0, cmp_x[22:0]};
  wire [23:0] y_sig = {cmp_y[30:23] != 8'd0, cmp_y[22:0]};
  wire [23:0] m_sig = {cmp_mag[30:23] != 8'd0, cmp_mag[22:0]};
  wire [9:0] x_exp = {2'b00, (cmp_x[30:23] == 8'd0) ? 8'd1 : cmp_x[30:23]};
  wire [9:0] y_exp = {2'b00, (cmp_y[30:23] == 8'd0) ? 8'd1 : cmp_y[30:23]};
  wire [9:0] m_exp = {2'b00, (cmp_mag[30:23] == 8'd0) ? 8'd1 : cmp_mag[30:23]};
  wire finite_s0 = (cmp_x[30:23] != MLD_F32_EXP_MAX) && (cmp_y[30:23] != MLD_F32_EXP_MAX) &&
      (cmp_mag[30:23] != MLD_F32_EXP_MAX);

  // Order x against y for the one-sided check
  wire x_zero = (cmp_x[30:0] == 31'd0);
  wire y_zero = (cmp_y[30:0] == 31'd0);
  reg x_not_above_s0;
  always @(*) begin
    if (x_zero && y_zero) begin
      x_not_above_s0 = 1'b1;
    end else if (cmp_x[31] != cmp_y[31]) begin
      x_not_above_s0 = cmp_x[31];
    end else if (cmp_x[31]) begin
      x_not_above_s0 = (cmp_x[30:0] >= cmp_y[30:0]);
    end else begin
      x_not_above_s0 = (cmp_x[30:0] <= cmp_y[30:0]);
    end
  end

  // Put the operand with the larger exponent first
  wire x_first = (x_exp >= y_exp);
  wire [23:0] first_sig = x_first ? x_sig : y_sig;
  wire [23:0] second_sig = x_first ? y_sig : x_sig;
  wire [9:0] first_exp = x_first ? x_exp : y_exp;
  wire [9:0] exp_gap = x_first ? (x_exp - y_exp) : (y_exp - x_exp);

  // Stage 1 registers
  reg valid_s1;
  reg finite_s1;
  reg onesided_s1;
  reg x_not_above_s1;
  reg subtract_s1;
  reg [23:0] first_sig_s1;
  reg [23:0] second_sig_s1;
  reg [9:0] first_exp_s1;
  reg [9:0] second_exp_s1;
  reg [9:0] exp_gap_s1;
  reg [MAIN_W-1:0] main_s1;
  reg [9:0] m_exp_s1;
  reg main_above_s1;
  reg [9:0] main_gap_s1;
  reg [MLD_CHK_NTERM_W-1:0] nterm_s1;

  // Form the threshold's exponent gap ahead of the multiply result
  wire main_above_s0 = (m_exp >= 10'd25);
  wire [9:0] main_gap_s0 = main_above_s0 ? (m_exp - 10'd25) : (10'd25 - m_exp);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= cmp_valid;
    end
  end

  always @(posedge clk) begin
    finite_s1 <= finite_s0;
    onesided_s1 <= cmp_onesided;
    x_not_above_s1 <= x_not_above_s0;
    subtract_s1 <= (cmp_x[31] == cmp_y[31]);
    first_sig_s1 <= first_sig;
    second_sig_s1 <= second_sig;
    first_exp_s1 <= first_exp;
    second_exp_s1 <= x_first ? y_exp : x_exp;
    exp_gap_s1 <= exp_gap;
    main_s1 <= cmp_kappa * m_sig;
    m_exp_s1 <= m_exp;
    main_above_s1 <= main_above_s0;
    main_gap_s1 <= main_gap_s0;
    nterm_s1 <= cmp_nterm;
  end

  // Difference, exact when the exponents are close and rounded up otherwise
  wire near = (exp_gap_s1 <= MLD_CHK_DIFF_EXACT);
  wire [MLD_CHK_DIFF_W-1:0] first_shifted = {{(MLD_CHK_DIFF_W - 24) {1'b0}}, first_sig_s1} << exp_gap_s1;
  wire [MLD_CHK_DIFF_W-1:0] second_wide = {{(MLD_CHK_DIFF_W - 24) {1'b0}}, second_sig_s1};
  wire [MLD_CHK_DIFF_W-1:0] near_diff = subtract_s1 ?
      ((first_shifted >= second_wide) ? (first_shifted - second_wide) : (second_wide - first_shifted)) :
      (first_shifted + second_wide);
  // A far operand lies below 2^23 units of the first one shifted by the exact range
  wire [MLD_CHK_DIFF_W-1:0] far_diff = ({{(MLD_CHK_DIFF_W - 24) {1'b0}}, first_sig_s1} << MLD_CHK_DIFF_EXACT) +
      (subtract_s1 ? {MLD_CHK_DIFF_W{1'b0}} : {{(MLD_CHK_DIFF_W - 24) {1'b0}}, 24'h80_0000});
  wire [MLD_CHK_DIFF_W-1:0] diff_s1 = near ? near_diff : far_diff;
  wire [9:0] diff_exp_s1 = near ? (second_exp_s1 + 10'd24) : (first_exp_s1 - 10'd16);

  // Threshold, exact unless the n term falls far below the main term, where it is dropped
  wire main_above = main_above_s1;
  wire [9:0] main_gap = main_gap_s1;
  wire [MLD_CHK_THR_W-1:0] main_wide = {{(MLD_CHK_THR_W - MAIN_W) {1'b0}}, main_s1};
  wire [MLD_CHK_THR_W-1:0] nterm_wide = {{(MLD_CHK_THR_W - MLD_CHK_NTERM_W) {1'b0}}, nterm_s1};
  reg [MLD_CHK_THR_W-1:0] thr_main_s1;
  reg [MLD_CHK_THR_W-1:0] thr_nterm_s1;
  reg [9:0] thr_exp_s1;

  // Align the two threshold terms here and add them over this stage and the next
  // Exponents carry a bias of 174 from here on, so 10'd25 stands for 2^-149
  always @(*) begin
    if (!main_above) begin
      thr_main_s1  = main_wide;
      thr_nterm_s1 = nterm_wide << main_gap;
      thr_exp_s1   = m_exp_s1;
    end else if (main_gap <= MLD_CHK_THR_EXACT) begin
      thr_main_s1  = main_wide << main_gap;
      thr_nterm_s1 = nterm_wide;
      thr_exp_s1   = 10'd25;
    end else begin
      thr_main_s1  = main_wide;
      thr_nterm_s1 = {MLD_CHK_THR_W{1'b0}};
      thr_exp_s1   = m_exp_s1;
    end
  end

  // Add the low half of the threshold terms
  localparam LOW_W = MLD_CHK_THR_W / 2;
  localparam HIGH_W = MLD_CHK_THR_W - LOW_W;
  wire [LOW_W:0] thr_low_s1 = {1'b0, thr_main_s1[LOW_W-1:0]} + {1'b0, thr_nterm_s1[LOW_W-1:0]};

  // Stage 2 registers
  reg valid_s2;
  reg finite_s2;
  reg onesided_s2;
  reg x_not_above_s2;
  reg [MLD_CHK_DIFF_W-1:0] diff_s2;
  reg [LOW_W:0] thr_low_s2;
  reg [HIGH_W-1:0] thr_main_s2;
  reg [HIGH_W-1:0] thr_nterm_s2;
  reg [10:0] shift_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk) begin
    finite_s2 <= finite_s1;
    onesided_s2 <= onesided_s1;
    x_not_above_s2 <= x_not_above_s1;
    diff_s2 <= diff_s1;
    thr_low_s2 <= thr_low_s1;
    thr_main_s2 <= thr_main_s1[MLD_CHK_THR_W-1:LOW_W];
    thr_nterm_s2 <= thr_nterm_s1[MLD_CHK_THR_W-1:LOW_W];
    shift_s2 <= {1'b0, diff_exp_s1} - {1'b0, thr_exp_s1};
  end

  // Add the high half of the threshold terms
  reg valid_s3;
  reg finite_s3;
  reg onesided_s3;
  reg x_not_above_s3;
  reg [MLD_CHK_DIFF_W-1:0] diff_s3;
  reg [MLD_CHK_THR_W-1:0] thr_s3;
  reg [10:0] shift_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always @(posedge clk) begin
    finite_s3 <= finite_s2;
    onesided_s3 <= onesided_s2;
    x_not_above_s3 <= x_not_above_s2;
    diff_s3 <= diff_s2;
    thr_s3 <= {
      thr_main_s2 + thr_nterm_s2 + {{(HIGH_W - 1) {1'b0}}, thr_low_s2[LOW_W]}, thr_low_s2[LOW_W-1:0]
    };
    shift_s3 <= shift_s2;
  end

  // Shift one side by the exponent difference
  wire shift_neg = shift_s3[10];
  wire [10:0] shift_mag = shift_neg ? (11'd0 - shift_s3) : shift_s3;
  wire [MLD_CHK_CMP_W-1:0] diff_cmp = shift_neg ? {{(MLD_CHK_CMP_W - MLD_CHK_DIFF_W) {1'b0}}, diff_s3} :
      ({{(MLD_CHK_CMP_W - MLD_CHK_DIFF_W) {1'b0}}, diff_s3} << shift_mag);
  wire [MLD_CHK_CMP_W-1:0] thr_cmp = shift_neg ?
      ({{(MLD_CHK_CMP_W - MLD_CHK_THR_W) {1'b0}}, thr_s3} << shift_mag) :
      {{(MLD_CHK_CMP_W - MLD_CHK_THR_W) {1'b0}}, thr_s3};

  // Stage 4 registers
  reg valid_s4;
  reg finite_s4;
  reg onesided_s4;
  reg x_not_above_s4;
  reg diff_zero_s4;
  reg shift_far_s4;
  reg shift_neg_s4;
  reg thr_zero_s4;
  reg [MLD_CHK_CMP_W-1:0] diff_cmp_s4;
  reg [MLD_CHK_CMP_W-1:0] thr_cmp_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always @(posedge clk) begin
    finite_s4 <= finite_s3;
    onesided_s4 <= onesided_s3;
    x_not_above_s4 <= x_not_above_s3;
    diff_zero_s4 <= (diff_s3 == {MLD_CHK_DIFF_W{1'b0}});
    shift_far_s4 <= (shift_mag > 11'd66);
    shift_neg_s4 <= shift_neg;
    thr_zero_s4 <= (thr_s3 == {MLD_CHK_THR_W{1'b0}});
    diff_cmp_s4 <= diff_cmp;
    thr_cmp_s4 <= thr_cmp;
  end

  // Compare
  reg bounded;
  always @(*) begin
    if (diff_zero_s4) begin
      bounded = 1'b1;
    end else if (shift_far_s4) begin
      bounded = shift_neg_s4 && !thr_zero_s4;
    end else begin
      bounded = (diff_cmp_s4 <= thr_cmp_s4);
    end
  end

  // Stage 5 registers
  reg valid_s5;
  reg eval_s5;
  reg pass_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
      eval_s5  <= 1'b0;
      pass_s5  <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
      eval_s5  <= finite_s4;
      pass_s5  <= finite_s4 && ((onesided_s4 && x_not_above_s4) || bounded);
    end
  end

  assign cmp_res_valid = valid_s5;
  assign cmp_eval = eval_s5;
  assign cmp_pass = pass_s5;

endmodule
