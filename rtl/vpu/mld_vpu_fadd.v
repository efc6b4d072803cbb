// Post-processor FP32 or INT32 adder, three stages

module mld_vpu_fadd (
    clk,
    fadd_int,
    fadd_a,
    fadd_b,
    fadd_sum
);
  // The include holds constants for the whole unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mld_acc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input fadd_int;
  input [31:0] fadd_a;
  input [31:0] fadd_b;
  output [31:0] fadd_sum;

  // Count leading zeros of the working significand
  function automatic [4:0] lead_zeros;
    input [MLD_FADD_EXT_W-1:0] value;
    integer bit_index;
    begin
      lead_zeros = 5'd27;
      for (bit_index = 0; bit_index < MLD_FADD_EXT_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          lead_zeros = 5'd26 - bit_index[4:0];
        end
      end
    end
  endfunction

  // Unpack operands
  wire sign_a = fadd_a[31];
  wire sign_b = fadd_b[31];
  wire [7:0] exp_a = fadd_a[30:23];
  wire [7:0] exp_b = fadd_b[30:23];
  wire nan_a = (exp_a == MLD_F32_EXP_MAX) && (fadd_a[22:0] != 23'd0);
  wire nan_b = (exp_b == MLD_F32_EXP_MAX) && (fadd_b[22:0] != 23'd0);
  wire inf_a = (exp_a == MLD_F32_EXP_MAX) && (fadd_a[22:0] == 23'd0);
  wire inf_b = (exp_b == MLD_F32_EXP_MAX) && (fadd_b[22:0] == 23'd0);
  wire subtract_s1 = sign_a ^ sign_b;

  // Order by exponent alone, so the shifters start early
  wire [7:0] a_exp = (exp_a == 8'd0) ? 8'd1 : exp_a;
  wire [7:0] b_exp = (exp_b == 8'd0) ? 8'd1 : exp_b;
  wire [MLD_FADD_EXT_W-1:0] a_ext = {exp_a != 8'd0, fadd_a[22:0], 3'b000};
  wire [MLD_FADD_EXT_W-1:0] b_ext = {exp_b != 8'd0, fadd_b[22:0], 3'b000};
  wire [8:0] a_minus_b = {1'b0, a_exp} - {1'b0, b_exp};
  wire [7:0] b_minus_a = b_exp - a_exp;
  wire a_exp_first = !a_minus_b[8];
  wire [7:0] larger_exp = a_exp_first ? a_exp : b_exp;

  // Align both operands, keeping a sticky bit, and pick the smaller one afterwards
  wire [MLD_FADD_EXT_W-1:0] a_shifted = a_ext >> b_minus_a;
  wire [MLD_FADD_EXT_W-1:0] b_shifted = b_ext >> a_minus_b[7:0];
  wire a_lost = |(a_ext & ~({MLD_FADD_EXT_W{1'b1}} << b_minus_a));
  wire b_lost = |(b_ext & ~({MLD_FADD_EXT_W{1'b1}} << a_minus_b[7:0]));
  wire [MLD_FADD_EXT_W-1:0] larger_ext = a_exp_first ? a_ext : b_ext;
  wire [MLD_FADD_EXT_W-1:0] aligned = a_exp_first ? {b_shifted[MLD_FADD_EXT_W-1:1], b_shifted[0] | b_lost} :
      {a_shifted[MLD_FADD_EXT_W-1:1], a_shifted[0] | a_lost};

  // Equal exponents can leave b the larger magnitude. Its difference needs no shift, so it is
  // formed beside the main adder and the full compare only picks the result.
  wire a_larger = (fadd_a[30:0] >= fadd_b[30:0]);
  wire larger_sign = a_larger ? sign_a : sign_b;
  wire reverse = subtract_s1 && (a_larger != a_exp_first);

  wire [MLD_FADD_EXT_W:0] reverse_sum = {1'b0, b_ext} - {1'b0, a_ext};

  // Stage 1 registers, aligned operands
  reg [MLD_FADD_EXT_W-1:0] larger_al;
  reg [MLD_FADD_EXT_W-1:0] aligned_al;
  reg [MLD_FADD_EXT_W:0] reverse_al;
  reg reverse_q;
  reg [7:0] exp_al;
  reg sign_al;
  reg subtract_al;
  reg nan_al;
  reg inf_al;
  reg inf_sign_al;
  reg int_al;
  reg [31:0] int_sum_al;

  always @(posedge clk) begin
    larger_al <= larger_ext;
    aligned_al <= aligned;
    reverse_al <= reverse_sum;
    reverse_q <= reverse;
    exp_al <= larger_exp;
    sign_al <= larger_sign;
    subtract_al <= subtract_s1;
    nan_al <= nan_a || nan_b || (inf_a && inf_b && subtract_s1);
    inf_al <= inf_a || inf_b;
    inf_sign_al <= inf_a ? sign_a : sign_b;
    int_al <= fadd_int;
    int_sum_al <= fadd_a + fadd_b;
  end

  // Add or subtract magnitudes
  wire [MLD_FADD_EXT_W:0] forward_sum = subtract_al ? ({1'b0, larger_al} - {1'b0, aligned_al})
                                                    : ({1'b0, larger_al} + {1'b0, aligned_al});
  wire [MLD_FADD_EXT_W:0] sum_s1 = reverse_q ? reverse_al : forward_sum;

  // Stage 2 registers
  reg [MLD_FADD_EXT_W:0] sum_s2;
  reg [7:0] exp_s2;
  reg sign_s2;
  reg subtract_s2;
  reg nan_s2;
  reg inf_s2;
  reg inf_sign_s2;
  reg int_s2;
  reg [31:0] int_sum_s2;

  always @(posedge clk) begin
    sum_s2 <= sum_s1;
    exp_s2 <= exp_al;
    sign_s2 <= sign_al;
    subtract_s2 <= subtract_al;
    nan_s2 <= nan_al;
    inf_s2 <= inf_al;
    inf_sign_s2 <= inf_sign_al;
    int_s2 <= int_al;
    int_sum_s2 <= int_sum_al;
  end

  // Normalize, stopping at the subnormal exponent
  wire [4:0] zeros = lead_zeros(sum_s2[MLD_FADD_EXT_W-1:0]);
  wire [7:0] room = exp_s2 - 8'd1;
  wire [7:0] left = ({3'b000, zeros} < room) ? {3'b000, zeros} : room;
  wire [MLD_FADD_EXT_W-1:0] norm = sum_s2[MLD_FADD_EXT_W] ?
      {sum_s2[MLD_FADD_EXT_W:2], sum_s2[1] | sum_s2[0]} : (sum_s2[MLD_FADD_EXT_W-1:0] << left);
  wire [9:0] norm_exp = sum_s2[MLD_FADD_EXT_W] ? ({2'b00, exp_s2} + 10'd1)
                                               : ({2'b00, exp_s2} - {2'b00, left});

  // Round to nearest even
  wire round_up = norm[2] && (norm[1] || norm[0] || norm[3]);
  wire [24:0] rounded = {1'b0, norm[MLD_FADD_EXT_W-1:3]} + {24'd0, round_up};
  wire [9:0] final_exp = rounded[24] ? (norm_exp + 10'd1) : norm_exp;
  wire [23:0] final_sig = rounded[24] ? 24'h80_0000 : rounded[23:0];
  wire overflow = (final_exp >= 10'd255);
  wire [7:0] exp_field = final_sig[23] ? final_exp[7:0] : 8'd0;

  // Select special results
  reg [31:0] result;
  always @(*) begin
    if (nan_s2) begin
      result = MLD_F32_QNAN;
    end else if (inf_s2) begin
      result = {inf_sign_s2, MLD_F32_EXP_MAX, 23'd0};
    end else if (sum_s2 == {(MLD_FADD_EXT_W + 1) {1'b0}}) begin
      result = {sign_s2 && !subtract_s2, 31'd0};
    end else if (overflow) begin
      result = {sign_s2, MLD_F32_EXP_MAX, 23'd0};
    end else begin
      result = {sign_s2, exp_field, final_sig[22:0]};
    end
  end

  reg [31:0] sum_q;
  always @(posedge clk) begin
    sum_q <= int_s2 ? int_sum_s2 : result;
  end

  assign fadd_sum = sum_q;

endmodule
