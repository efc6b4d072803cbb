// Checker adder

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

  mld_acc_fadd u_fadd (
      .clk     (clk),
      .fadd_int(add_int),
      .fadd_a  (add_a),
      .fadd_b  (add_b),
      .fadd_sum(add_sum)
  );

endmodule
