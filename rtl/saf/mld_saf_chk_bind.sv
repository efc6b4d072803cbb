// Safety monitor checkers

module mld_saf_chk (
    input logic clk,
    input logic rst_n,
    input logic alarm_fatal,
    input logic alarm_fatal_n,
    input logic alarm_nonfatal,
    input logic alarm_nonfatal_n,
    input logic [7:0] alarm_cause,
    input logic cmd_st_exp_valid,
    input logic st_tail_busy
);

  // Alarm pairs stay complementary
  assert property (@(posedge clk) disable iff (!rst_n) alarm_fatal != alarm_fatal_n)
  else $error("fatal alarm pair not complementary");

  assert property (@(posedge clk) disable iff (!rst_n) alarm_nonfatal != alarm_nonfatal_n)
  else $error("non-fatal alarm pair not complementary");

  // Alarms and the first cause hold until reset
  assert property (@(posedge clk) disable iff (!rst_n) alarm_fatal |=> alarm_fatal)
  else $error("fatal alarm dropped");

  assert property (@(posedge clk) disable iff (!rst_n) alarm_nonfatal |=> alarm_nonfatal)
  else $error("non-fatal alarm dropped");

  assert property (@(posedge clk) disable iff (!rst_n) alarm_cause != 8'h00 |=> $stable(
      alarm_cause
  ))
  else $error("alarm cause overwritten");

  // Store expectations never exceed the queue
  assert property (@(posedge clk) disable iff (!rst_n) cmd_st_exp_valid |-> !st_tail_busy)
  else $error("store expectation queue overflow");

endmodule

bind mld_saf mld_saf_chk u_saf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .alarm_fatal(alarm_fatal),
    .alarm_fatal_n(alarm_fatal_n),
    .alarm_nonfatal(alarm_nonfatal),
    .alarm_nonfatal_n(alarm_nonfatal_n),
    .alarm_cause(alarm_cause),
    .cmd_st_exp_valid(cmd_st_exp_valid),
    .st_tail_busy(st_valid_q[st_tail_q])
);
