// Narrow operand to FP32

module mld_cse_n2f (
    operand,
    value
);
  `include "mld_defs.vh"
  `include "mld_cse_defs.vh"

  input [MLD_OP_W-1:0] operand;
  output reg [31:0] value;

  wire sign = operand[MLD_OP_SIGN];
  wire [MLD_EXP_W-1:0] exponent = operand[MLD_OP_EXP_LSB+:MLD_EXP_W];
  wire [7:0] significand = operand[MLD_OP_SIG_LSB+:MLD_OP_SIG_W];

  // Find the leading one
  reg [2:0] lead;
  integer bit_index;
  always @(*) begin
    lead = 3'd0;
    for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
      if (significand[bit_index]) lead = bit_index[2:0];
    end
  end

  wire signed [10:0] biased = $signed({2'b00, exponent}) + $signed({8'd0, lead}) - 11'sd33;
  // Hidden bit and shifted-out bits are dropped on packing
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] normal_sig = significand << (3'd7 - lead);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [8:0] sub_shift = exponent - 9'd11;
  // Hidden bit and shifted-out bits are dropped on packing
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] sub_sig = {24'd0, significand} << sub_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    if (operand[MLD_OP_NAN]) begin
      value = MLD_CSE_FP_QNAN;
    end else if (operand[MLD_OP_INF]) begin
      value = {sign, MLD_CSE_FP_PINF[30:0]};
    end else if (significand == 8'd0) begin
      value = {sign, 31'd0};
    end else if (biased >= 11'sd1) begin
      value = {sign, biased[7:0], normal_sig[6:0], 16'd0};
    end else begin
      value = {sign, 8'd0, sub_sig[22:0]};
    end
  end

endmodule
