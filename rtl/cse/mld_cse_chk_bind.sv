// Checksum encoder assertions

module mld_cse_acc4_chk (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic busy,
    input logic finish
);
  // Running sums take no new term while combining
  a_no_add_while_combining :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> !in_valid && !finish);
endmodule

module mld_cse_chk (
    input logic clk,
    input logic rst_n,
    input logic tile_push,
    input logic wsum_room,
    input logic tend_push,
    input logic tend_room,
    input logic wrow_valid,
    input logic wrow_ready
);
  // Tile records are queued only with room
  a_wsum_room :
  assert property (@(posedge clk) disable iff (!rst_n) tile_push |-> wsum_room);
  a_tend_room :
  assert property (@(posedge clk) disable iff (!rst_n) tend_push |-> tend_room);
  a_wrow_ready :
  assert property (@(posedge clk) disable iff (!rst_n) wrow_valid |-> wrow_ready);
endmodule

bind mld_cse_acc4 mld_cse_acc4_chk u_acc4_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .busy(busy),
    .finish(finish)
);

bind mld_cse mld_cse_chk u_cse_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tile_push(tile_push),
    .wsum_room(wq_in_ready),
    .tend_push(feed_cse_arow_valid && feed_cse_arow_tend),
    .tend_room(tq_in_ready),
    .wrow_valid(feed_cse_wrow_valid),
    .wrow_ready(cse_wrow_ready)
);
