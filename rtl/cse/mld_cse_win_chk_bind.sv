// Window sum assertions

module mld_cse_win_chk (
    input logic clk,
    input logic rst_n,
    input logic combining,
    input logic beat_valid,
    input logic [3:0] beat_tap,
    input logic [3:0] last_tap
);
  // No data pixel enters while the sums of a row are combined
  a_no_beat_while_combining :
  assert property (@(posedge clk) disable iff (!rst_n) combining |-> !beat_valid);

  a_tap_range :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> beat_tap < 9);

  a_last_tap_range :
  assert property (@(posedge clk) disable iff (!rst_n) combining |-> last_tap < 9);
endmodule

bind mld_cse_win mld_cse_win_chk u_win_chk (
    .clk(clk),
    .rst_n(rst_n),
    .combining(phase_q != MLD_CSE_WIN_PH_IDLE),
    .beat_valid(feed_cse_win_valid),
    .beat_tap(feed_cse_win_tap),
    .last_tap(last_tap_q)
);
