// Window sum equivalence wrapper

module cse_win_equiv_top #(
    parameter DCOLS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic feed_cse_win_valid,
    input logic [DCOLS*21-1:0] feed_cse_win_data,
    input logic [3:0] feed_cse_win_tap,
    input logic [1:0] feed_cse_win_phase,
    input logic feed_cse_win_fresh,
    input logic feed_cse_win_last,
    input logic feed_cse_win_int,
    input logic [3:0] feed_cse_win_rtap,
    input logic feed_cse_win_rabs
);

  // Reset both copies in the first step
  logic initial_step = 1'b1;

  always @(posedge clk) initial_step <= 1'b0;

  always @(*) begin
    if (initial_step) assume (!rst_n);
  end

  // The asserts of the matched nets sit inside the equivalence module
  equiv u_equiv (
      .clk(clk),
      .rst_n(rst_n),
      .feed_cse_win_valid(feed_cse_win_valid),
      .feed_cse_win_data(feed_cse_win_data),
      .feed_cse_win_tap(feed_cse_win_tap),
      .feed_cse_win_phase(feed_cse_win_phase),
      .feed_cse_win_fresh(feed_cse_win_fresh),
      .feed_cse_win_last(feed_cse_win_last),
      .feed_cse_win_int(feed_cse_win_int),
      .feed_cse_win_rtap(feed_cse_win_rtap),
      .feed_cse_win_rabs(feed_cse_win_rabs),
      .cse_win_ready(),
      .cse_win_sum()
  );

endmodule
