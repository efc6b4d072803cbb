// Storage element unpack

module mld_feed_unpack (
    format,
    raw,
    skip,
    operand
);
  parameter ROWS = 32;
  // Every feed module takes the same parameter set, so some go unused
  /* verilator lint_off UNUSEDPARAM */
  parameter DCOLS = 32;
  parameter SPM_KIB = 512;
  /* verilator lint_on UNUSEDPARAM */
  parameter L = 3;

  `include "mld_defs.vh"
  `include "mld_feed_defs.vh"

  input [MLD_FMT_W-1:0] format;
  input [15:0] raw;
  input skip;
  output reg [MLD_OP_W-1:0] operand;

  wire [3:0] e4m3_exp = raw[6:3];
  wire [4:0] e5m2_exp = raw[6:2];
  wire [7:0] bf16_exp = raw[14:7];

  always @(*) begin
    operand = {MLD_OP_W{1'b0}};
    case (format)
      MLD_FMT_E4M3: begin
        operand[MLD_OP_SIGN] = raw[7];
        operand[MLD_OP_NAN] = (raw[6:0] == MLD_FEED_E4M3_NAN);
        operand[MLD_OP_EXP_LSB+:MLD_EXP_W] = {5'd0, (e4m3_exp == 4'd0) ? 4'd1 : e4m3_exp} + MLD_FEED_E4M3_EXP_OFS;
        operand[MLD_OP_SIG_LSB+:MLD_OP_SIG_W] = {e4m3_exp != 4'd0, raw[2:0], 4'd0};
      end
      MLD_FMT_E5M2: begin
        operand[MLD_OP_SIGN] = raw[7];
        operand[MLD_OP_NAN] = (e5m2_exp == 5'h1F) && (raw[1:0] != 2'd0);
        operand[MLD_OP_INF] = (e5m2_exp == 5'h1F) && (raw[1:0] == 2'd0);
        operand[MLD_OP_EXP_LSB+:MLD_EXP_W] = {4'd0, (e5m2_exp == 5'd0) ? 5'd1 : e5m2_exp} + MLD_FEED_E5M2_EXP_OFS;
        operand[MLD_OP_SIG_LSB+:MLD_OP_SIG_W] = {e5m2_exp != 5'd0, raw[1:0], 5'd0};
      end
      MLD_FMT_BF16: begin
        operand[MLD_OP_SIGN] = raw[15];
        operand[MLD_OP_NAN] = (bf16_exp == 8'hFF) && (raw[6:0] != 7'd0);
        operand[MLD_OP_INF] = (bf16_exp == 8'hFF) && (raw[6:0] == 7'd0);
        operand[MLD_OP_EXP_LSB+:MLD_EXP_W] = {1'b0, (bf16_exp == 8'd0) ? 8'd1 : bf16_exp} + MLD_FEED_BF16_EXP_OFS;
        operand[MLD_OP_SIG_LSB+:MLD_OP_SIG_W] = {bf16_exp != 8'd0, raw[6:0]};
      end
      default: begin
        operand[MLD_OP_SIG_LSB+:MLD_OP_SIG_W] = raw[7:0];
      end
    endcase
    operand[MLD_OP_SKIP] = skip;
  end

endmodule
