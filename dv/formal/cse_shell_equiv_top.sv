// Checksum encoder equivalence wrapper

module cse_shell_equiv_top #(
    parameter ROWS = 2,
    parameter DCOLS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic feed_cse_wrow_valid,
    input logic [DCOLS*21-1:0] feed_cse_wrow,
    input logic feed_cse_wrow_int,
    input logic feed_cse_wrow_first,
    input logic feed_cse_wrow_last,
    input logic [1:0] feed_cse_wrow_slot,
    input logic feed_cse_arow_valid,
    input logic [ROWS*21-1:0] feed_cse_arow,
    input logic feed_cse_arow_int,
    input logic feed_cse_arow_first,
    input logic feed_cse_arow_last,
    input logic feed_cse_arow_chk,
    input logic feed_cse_arow_tend,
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
      .feed_cse_wrow_valid(feed_cse_wrow_valid),
      .feed_cse_wrow(feed_cse_wrow),
      .feed_cse_wrow_int(feed_cse_wrow_int),
      .feed_cse_wrow_first(feed_cse_wrow_first),
      .feed_cse_wrow_last(feed_cse_wrow_last),
      .feed_cse_wrow_slot(feed_cse_wrow_slot),
      .feed_cse_arow_valid(feed_cse_arow_valid),
      .feed_cse_arow(feed_cse_arow),
      .feed_cse_arow_int(feed_cse_arow_int),
      .feed_cse_arow_first(feed_cse_arow_first),
      .feed_cse_arow_last(feed_cse_arow_last),
      .feed_cse_arow_chk(feed_cse_arow_chk),
      .feed_cse_arow_tend(feed_cse_arow_tend),
      .cse_wrow_ready(),
      .cse_wide_valid(),
      .cse_wide(),
      .cse_chk_valid(),
      .cse_chk_row(),
      .cse_wsum_valid(),
      .cse_wsum_slot(),
      .cse_wsum(),
      .cse_wabs(),
      .cse_nonfinite(),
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
      .cse_win_sum(),
      .cse_wsum_valid_dup()
  );

endmodule
