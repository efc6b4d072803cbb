// Checker adder, INT32 or FP32

module mld_chk_add (
    clk,
    add_int,
    add_a,
    add_b,
    add_sum
);
  input clk;
  input add_int;
  input [31:0] add_a;
  input [31:0] add_b;
  output [31:0] add_sum;

  wire [31:0] fp_sum;
  reg [31:0] int_sum_s1;
  reg [31:0] int_sum_s2;
  reg int_s1;
  reg int_s2;

  mld_acc_fadd u_fadd (
      .clk     (clk),
      .fadd_a  (add_a),
      .fadd_b  (add_b),
      .fadd_sum(fp_sum)
  );

  // Match the FP adder latency
  always @(posedge clk) begin
    int_sum_s1 <= add_a + add_b;
    int_sum_s2 <= int_sum_s1;
    int_s1 <= add_int;
    int_s2 <= int_s1;
  end

  assign add_sum = int_s2 ? int_sum_s2 : fp_sum;

endmodule
