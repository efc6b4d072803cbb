// Window stream assertions

module mld_feed_win_chk #(
    parameter DCOLS = 32,
    parameter RDQ   = 8
) (
    input logic clk,
    input logic rst_n,
    input logic feed_win_valid,
    input logic vpu_win_ready,
    input logic [1:0] feed_win_slot,
    input logic [1:0] feed_win_kind,
    input logic [3:0] feed_win_tap,
    input logic feed_win_plast,
    input logic feed_win_rlast,
    input logic feed_win_tlast,
    input logic [DCOLS*37-1:0] feed_win_data,
    input logic [DCOLS-1:0] feed_win_par,
    input logic beat_valid,
    input logic beat_room,
    input logic rsp_valid,
    input logic data_room,
    input logic [$clog2(RDQ+1)-1:0] inflight,
    input logic sum_taken,
    input logic cse_win_ready
);
  // Cleared by a testbench that flips a bit of a held beat on purpose
  bit stream_hold_on = 1'b1;

  // Hold a beat until it is taken
  a_stream_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !stream_hold_on) feed_win_valid && !vpu_win_ready |=> feed_win_valid
      && $stable(
      {feed_win_slot, feed_win_kind, feed_win_tap, feed_win_plast, feed_win_rlast, feed_win_tlast, feed_win_data,
       feed_win_par}
  ));

  // Flags nest: the tile ends a row, a row ends a pixel
  a_flags_nest :
  assert property (@(posedge clk) disable iff (!rst_n)
    feed_win_valid |-> (!feed_win_tlast || feed_win_rlast) && (!feed_win_rlast || feed_win_plast));

  a_tap_range :
  assert property (@(posedge clk) disable iff (!rst_n) feed_win_valid |-> feed_win_tap < 9);

  // Queues take entries only with room
  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> beat_room);
  a_data_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> data_room);
  a_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) inflight <= RDQ);

  // Window sums are read only when complete
  a_sum_ready :
  assert property (@(posedge clk) disable iff (!rst_n) sum_taken |-> cse_win_ready);
endmodule

module mld_feed_share_chk (
    input logic clk,
    input logic rst_n,
    input logic owner_push,
    input logic owner_room,
    input logic owner_valid,
    input logic rsp_valid,
    input logic row_req_valid,
    input logic win_req_valid,
    input logic win_req_ready
);
  // Every response has a recorded owner
  a_owner_room :
  assert property (@(posedge clk) disable iff (!rst_n) owner_push |-> owner_room);
  // Cleared by a testbench that forces a fault on purpose
  bit owner_known_on = 1'b1;

  a_owner_known :
  assert property (@(posedge clk) disable iff (!rst_n || !owner_known_on) rsp_valid |-> owner_valid);

  // Array rows keep the port first
  a_array_first :
  assert property (@(posedge clk) disable iff (!rst_n) win_req_valid && win_req_ready |-> !row_req_valid);
endmodule

bind mld_feed_win mld_feed_win_chk #(
    .DCOLS(DCOLS),
    .RDQ  (MLD_FWIN_RDQ)
) u_win_chk (
    .clk(clk),
    .rst_n(rst_n),
    .feed_win_valid(feed_win_valid),
    .vpu_win_ready(vpu_win_ready),
    .feed_win_slot(feed_win_slot),
    .feed_win_kind(feed_win_kind),
    .feed_win_tap(feed_win_tap),
    .feed_win_plast(feed_win_plast),
    .feed_win_rlast(feed_win_rlast),
    .feed_win_tlast(feed_win_tlast),
    .feed_win_data(feed_win_data),
    .feed_win_par(feed_win_par),
    .beat_valid(beat_valid),
    .beat_room(beat_room),
    .rsp_valid(rsp_valid),
    .data_room(data_in_ready),
    .inflight(inflight_q),
    .sum_taken(s1_advance && s1_sum_kind),
    .cse_win_ready(cse_win_ready)
);

bind mld_feed mld_feed_share_chk u_share_chk (
    .clk(clk),
    .rst_n(rst_n),
    .owner_push(owner_push),
    .owner_room(owner_in_ready),
    .owner_valid(owner_valid),
    .rsp_valid(spm_act_rsp_valid),
    .row_req_valid(row_req_valid),
    .win_req_valid(win_req_valid),
    .win_req_ready(win_req_ready)
);
