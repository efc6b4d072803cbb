// Window parity checker

module mld_vpu_wpar_chk (
    input logic clk,
    input logic rst_n,
    input logic wp_valid,
    input logic wp_tlast,
    input logic wp_out_tlast,
    input logic wp_fail
);

  // Verdicts follow their transfer by two cycles
  assert property (@(posedge clk) disable iff (!rst_n) wp_out_tlast |-> $past(
      wp_valid && wp_tlast, 2
  ))
  else $error("parity tile end without a last transfer two cycles earlier");

  assert property (@(posedge clk) disable iff (!rst_n) wp_fail |-> $past(wp_valid, 2))
  else $error("parity failure without a transfer two cycles earlier");

endmodule

bind mld_vpu_wpar mld_vpu_wpar_chk u_wpar_chk (
    .clk(clk),
    .rst_n(rst_n),
    .wp_valid(wp_valid),
    .wp_tlast(wp_tlast),
    .wp_out_tlast(wp_out_tlast),
    .wp_fail(wp_fail)
);
