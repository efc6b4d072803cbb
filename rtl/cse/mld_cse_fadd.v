// FP32 pipelined adder

module mld_cse_fadd (
    clk,
    rst_n,
    in_valid,
    in_tag,
    in_bypass,
    in_a,
    in_b,
    out_valid,
    out_tag,
    out_sum
);
  parameter ROUND_UP = 0;
  parameter TAG_W = 1;
  // With ROUND_BY_TAG set, the top tag bit selects rounding toward +infinity for each add
  parameter ROUND_BY_TAG = 0;

  `include "mld_cse_defs.vh"

  input clk;
  input rst_n;
  input in_valid;
  input [TAG_W-1:0] in_tag;
  input in_bypass;
  input [31:0] in_a;
  input [31:0] in_b;
  output out_valid;
  output [TAG_W-1:0] out_tag;
  output [31:0] out_sum;

  // Classify operands
  wire [7:0] a_exp = in_a[30:23];
  wire [7:0] b_exp = in_b[30:23];
  wire a_nan = (a_exp == MLD_CSE_FP_EMAX) && (in_a[22:0] != 23'd0);
  wire b_nan = (b_exp == MLD_CSE_FP_EMAX) && (in_b[22:0] != 23'd0);
  wire a_inf = (a_exp == MLD_CSE_FP_EMAX) && (in_a[22:0] == 23'd0);
  wire b_inf = (b_exp == MLD_CSE_FP_EMAX) && (in_b[22:0] == 23'd0);

  reg special_0;
  reg [31:0] special_value_0;
  always @(*) begin
    special_0 = 1'b1;
    special_value_0 = in_a;
    if (in_bypass) begin
      special_value_0 = in_a;
    end else if (a_nan || b_nan || (a_inf && b_inf && (in_a[31] != in_b[31]))) begin
      special_value_0 = MLD_CSE_FP_QNAN;
    end else if (a_inf) begin
      special_value_0 = in_a;
    end else if (b_inf) begin
      special_value_0 = in_b;
    end else begin
      special_0 = 1'b0;
    end
  end

  // Order by magnitude
  wire swap_0 = (in_a[30:0] < in_b[30:0]);
  wire [31:0] big_0 = swap_0 ? in_b : in_a;
  wire [31:0] small_0 = swap_0 ? in_a : in_b;
  wire [7:0] big_exp_0 = (big_0[30:23] == 8'd0) ? 8'd1 : big_0[30:23];
  wire [7:0] small_exp_0 = (small_0[30:23] == 8'd0) ? 8'd1 : small_0[30:23];
  wire [23:0] big_sig_0 = {big_0[30:23] != 8'd0, big_0[22:0]};
  wire [23:0] small_sig_0 = {small_0[30:23] != 8'd0, small_0[22:0]};

  reg valid_1;
  reg [TAG_W-1:0] tag_1;
  reg special_1;
  reg [31:0] special_value_1;
  reg sign_1;
  reg sub_1;
  reg [7:0] exp_1;
  reg [23:0] big_sig_1;
  reg [23:0] small_sig_1;
  reg [7:0] shift_1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_1 <= 1'b0;
    end else begin
      valid_1 <= in_valid;
    end
  end

  always @(posedge clk) begin
    tag_1 <= in_tag;
    special_1 <= special_0;
    special_value_1 <= special_value_0;
    sign_1 <= big_0[31];
    sub_1 <= big_0[31] ^ small_0[31];
    exp_1 <= big_exp_0;
    big_sig_1 <= big_sig_0;
    small_sig_1 <= small_sig_0;
    shift_1 <= big_exp_0 - small_exp_0;
  end

  // Align the smaller operand, keeping guard, round and sticky bits
  reg [26:0] aligned_1;
  reg [26:0] shifted_out_1;
  always @(*) begin
    if (shift_1 >= 8'd27) begin
      aligned_1 = {26'd0, small_sig_1 != 24'd0};
      shifted_out_1 = 27'd0;
    end else begin
      aligned_1 = {small_sig_1, 3'b000} >> shift_1;
      shifted_out_1 = {small_sig_1, 3'b000} << (8'd27 - shift_1);
      aligned_1[0] = aligned_1[0] | (shifted_out_1 != 27'd0);
    end
  end

  wire [27:0] sum_1 = sub_1 ? ({1'b0, big_sig_1, 3'b000} - {1'b0, aligned_1})
                            : ({1'b0, big_sig_1, 3'b000} + {1'b0, aligned_1});

  reg valid_2;
  reg [TAG_W-1:0] tag_2;
  reg special_2;
  reg [31:0] special_value_2;
  reg sign_2;
  reg sub_2;
  reg [7:0] exp_2;
  reg [27:0] sum_2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_2 <= 1'b0;
    end else begin
      valid_2 <= valid_1;
    end
  end

  always @(posedge clk) begin
    tag_2 <= tag_1;
    special_2 <= special_1;
    special_value_2 <= special_value_1;
    sign_2 <= sign_1;
    sub_2 <= sub_1;
    exp_2 <= exp_1;
    sum_2 <= sum_1;
  end

  // Count leading zeros below the carry bit
  reg [4:0] lead_2;
  integer bit_index;
  always @(*) begin
    lead_2 = 5'd27;
    for (bit_index = 0; bit_index < 27; bit_index = bit_index + 1) begin
      if (sum_2[bit_index]) begin
        lead_2 = 5'd26 - bit_index[4:0];
      end
    end
  end

  // Normalize, stopping at the subnormal boundary
  reg [26:0] norm_2;
  reg [ 8:0] norm_exp_2;
  reg [ 7:0] left_2;
  always @(*) begin
    left_2 = 8'd0;
    if (sum_2[27]) begin
      norm_2 = {sum_2[27:2], sum_2[1] | sum_2[0]};
      norm_exp_2 = {1'b0, exp_2} + 9'd1;
    end else begin
      left_2 = ({3'd0, lead_2} < exp_2 - 8'd1) ? {3'd0, lead_2} : exp_2 - 8'd1;
      norm_2 = sum_2[26:0] << left_2;
      norm_exp_2 = {1'b0, exp_2} - {1'b0, left_2};
    end
  end

  // Round and pack
  wire up_2 = (ROUND_UP != 0) || ((ROUND_BY_TAG != 0) && tag_2[TAG_W-1]);
  wire [7:0] field_exp_2 = norm_2[26] ? norm_exp_2[7:0] : 8'd0;
  wire guard_2 = norm_2[2];
  wire rest_2 = norm_2[1] | norm_2[0];
  wire increment_2 = up_2 ? (!sign_2 && (guard_2 || rest_2)) : (guard_2 && (rest_2 || norm_2[3]));
  wire [30:0] rounded_2 = {field_exp_2, norm_2[25:3]} + {30'd0, increment_2};

  reg [31:0] result_2;
  always @(*) begin
    if (special_2) begin
      result_2 = special_value_2;
    end else if (sum_2 == 28'd0) begin
      result_2 = {sign_2 && !sub_2, 31'd0};
    end else if (norm_2[26] && (norm_exp_2 >= 9'd255)) begin
      result_2 = (up_2 && sign_2) ? MLD_CSE_FP_NMAX : {sign_2, MLD_CSE_FP_PINF[30:0]};
    end else begin
      result_2 = {sign_2, rounded_2};
    end
  end

  reg valid_3;
  reg [TAG_W-1:0] tag_3;
  reg [31:0] sum_3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_3 <= 1'b0;
    end else begin
      valid_3 <= valid_2;
    end
  end

  always @(posedge clk) begin
    tag_3 <= tag_2;
    sum_3 <= result_2;
  end

  assign out_valid = valid_3;
  assign out_tag   = tag_3;
  assign out_sum   = sum_3;

endmodule
