// Check row digits of a lane

module mld_cse_split (
    column_sum,
    magnitude_sum,
    lane_valid,
    digit0,
    digit1,
    digit2,
    magnitude
);
  `include "mld_defs.vh"
  `include "mld_cse_defs.vh"

  input [31:0] column_sum;
  input [31:0] magnitude_sum;
  input lane_valid;
  output [MLD_OP_W-1:0] digit0;
  output [MLD_OP_W-1:0] digit1;
  output [MLD_OP_W-1:0] digit2;
  output [MLD_OP_W-1:0] magnitude;

  function automatic [4:0] top_bit;
    input [23:0] word;
    integer bit_index;
    begin
      top_bit = 5'd0;
      for (bit_index = 0; bit_index < 24; bit_index = bit_index + 1) begin
        if (word[bit_index]) top_bit = bit_index[4:0];
      end
    end
  endfunction

  // Split the column sum into three truncated digits
  wire sum_special = (column_sum[30:23] == MLD_CSE_FP_EMAX);
  wire [8:0] sum_exp = (column_sum[30:23] == 8'd0) ? 9'd1 : {1'b0, column_sum[30:23]};
  wire [23:0] sum_sig = {column_sum[30:23] != 8'd0, column_sum[22:0]};

  wire [4:0] top0 = top_bit(sum_sig);
  wire [4:0] shift0 = (top0 > 5'd7) ? top0 - 5'd7 : 5'd0;
  // Only the low eight bits of each digit remain after the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire [23:0] keep0 = sum_sig >> shift0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [23:0] rest0 = sum_sig & ~(24'hFFFFFF << shift0);

  wire [4:0] top1 = top_bit(rest0);
  wire [4:0] shift1 = (top1 > 5'd7) ? top1 - 5'd7 : 5'd0;
  // Only the low eight bits of each digit remain after the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire [23:0] keep1 = rest0 >> shift1;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only the low eight bits of each digit remain after the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire [23:0] rest1 = rest0 & ~(24'hFFFFFF << shift1);
  /* verilator lint_on UNUSEDSIGNAL */

  wire [8:0] exp0 = sum_exp + MLD_CSE_DIG_EXP_OFS[8:0] + {4'd0, shift0};
  wire [8:0] exp1 = sum_exp + MLD_CSE_DIG_EXP_OFS[8:0] + {4'd0, shift1};
  wire [8:0] exp2 = sum_exp + MLD_CSE_DIG_EXP_OFS[8:0];

  wire sum_nan = sum_special && (column_sum[22:0] != 23'd0);
  wire sum_inf = sum_special && (column_sum[22:0] == 23'd0);
  wire sign = column_sum[31];

  assign digit0 = {!lane_valid, sum_nan, sum_inf, sign, exp0, sum_special ? 8'd0 : keep0[7:0]};
  assign digit1 = {!lane_valid, 2'b00, sign, exp1, sum_special ? 8'd0 : keep1[7:0]};
  assign digit2 = {!lane_valid, 2'b00, sign, exp2, sum_special ? 8'd0 : rest1[7:0]};

  // Round the magnitude up to eight significant bits
  wire mag_special = (magnitude_sum[30:23] == MLD_CSE_FP_EMAX);
  wire [8:0] mag_exp = (magnitude_sum[30:23] == 8'd0) ? 9'd1 : {1'b0, magnitude_sum[30:23]};
  wire [23:0] mag_sig = {magnitude_sum[30:23] != 8'd0, magnitude_sum[22:0]};
  wire [4:0] mag_top = top_bit(mag_sig);
  wire [4:0] mag_shift = (mag_top > 5'd7) ? mag_top - 5'd7 : 5'd0;
  wire mag_inexact = (mag_sig & ~(24'hFFFFFF << mag_shift)) != 24'd0;
  // Only the low eight bits of each digit remain after the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire [23:0] mag_keep = mag_sig >> mag_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only the low eight bits of each digit remain after the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire [8:0] mag_bumped = {1'b0, mag_keep[7:0]} + {8'd0, mag_inexact};
  /* verilator lint_on UNUSEDSIGNAL */
  wire mag_carry = mag_bumped[8];
  wire [7:0] mag_round = mag_carry ? 8'h80 : mag_bumped[7:0];
  wire [8:0] mag_exp_out = mag_exp + MLD_CSE_DIG_EXP_OFS[8:0] + {4'd0, mag_shift} + {8'd0, mag_carry};
  wire mag_nan = mag_special && (magnitude_sum[22:0] != 23'd0);
  wire mag_inf = mag_special && (magnitude_sum[22:0] == 23'd0);

  assign magnitude = {
    !lane_valid, mag_nan, mag_inf, magnitude_sum[31], mag_exp_out, mag_special ? 8'd0 : mag_round
  };

endmodule
