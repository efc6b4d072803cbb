// Window sum assertions

module mld_cse_win_chk (
    input logic clk,
    input logic rst_n,
    input logic [2:0] state,
    input logic beat_valid,
    input logic beat_int,
    input logic [3:0] beat_tap,
    input logic [3:0] last_tap,
    input logic fp_busy,
    input logic int_0,
    input logic valid_0,
    input logic read_plain,
    input logic read_abs,
    input logic read_combine,
    input logic read_out,
    input logic rd_en,
    input logic [6:0] rd_addr,
    input logic [2:0] op_0,
    input logic [2:0] op_2,
    input logic [2:0] next_op,
    input logic [1:0] step,
    input logic wr_en,
    input logic [6:0] wr_addr
);
  // Open entries: read for an update whose write has not been done
  logic [127:0] open_q;
  logic [127:0] opened;
  logic [127:0] closed;

  always_comb begin
    opened = '0;
    closed = '0;
    if (read_plain || read_abs || (read_combine && step == 2'd0)) opened[rd_addr] = 1'b1;
    if (wr_en) closed[wr_addr] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_q <= '0;
    else open_q <= (open_q & ~closed) | opened;
  end

  // Cleared by a testbench that forces a fault on purpose
  bit one_read_on = 1'b1;

  // One read and one write a cycle
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n || !one_read_on) $onehot0(
      {read_plain, read_abs, read_combine, read_out}
  ));

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    !((op_0 == 3'd2) && ((op_2 == 3'd1) || (op_2 == 3'd5))));

  // One add a cycle
  a_one_add :
  assert property (@(posedge clk) disable iff (!rst_n)
    (op_2 == 3'd4) |-> !(read_plain || read_abs || (read_combine && step[0])));

  // Cleared by a testbench that forces a fault on purpose
  bit read_after_write_on = 1'b1;

  // No read of an entry whose update is in flight, and no write without its read
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n || !read_after_write_on) rd_en |-> !open_q[rd_addr]);

  // Cleared by a testbench that forces a fault on purpose
  bit write_opened_on = 1'b1;

  a_write_opened :
  assert property (@(posedge clk) disable iff (!rst_n || !write_opened_on) wr_en |-> open_q[wr_addr]);

  a_all_written :
  assert property (@(posedge clk) disable iff (!rst_n) (state == 3'd4) |-> (open_q == '0));

  // Data beats only while a row is open, FP beats at most every second cycle, one format a row
  a_beat_state :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> (state == 3'd0) || (state == 3'd4));

  // Cleared by a testbench that forces a fault on purpose
  bit fp_rate_on = 1'b1;

  a_fp_rate :
  assert property (@(posedge clk) disable iff (!rst_n || !fp_rate_on) beat_valid |-> !fp_busy);

  a_one_format :
  assert property (@(posedge clk) disable iff (!rst_n) (beat_valid && valid_0) |-> (beat_int == int_0));

  // Cleared by a testbench that forces a fault on purpose
  bit tap_range_on = 1'b1;

  a_tap_range :
  assert property (@(posedge clk) disable iff (!rst_n || !tap_range_on) beat_valid |-> beat_tap < 9);

  a_last_tap_range :
  assert property (@(posedge clk) disable iff (!rst_n) (state != 3'd0) |-> last_tap < 9);

  // Sums are read out only while no row accumulates
  a_out_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_out |-> (state == 3'd4) && !valid_0);

  a_idle_adder :
  assert property (@(posedge clk) disable iff (!rst_n) (state == 3'd4) |-> (next_op == 3'd0));
endmodule

bind mld_cse_win mld_cse_win_chk u_win_chk (
    .clk(clk),
    .rst_n(rst_n),
    .state(state_q),
    .beat_valid(feed_cse_win_valid),
    .beat_int(feed_cse_win_int),
    .beat_tap(feed_cse_win_tap),
    .last_tap(last_tap_q),
    .fp_busy(fp_busy),
    .int_0(int_0),
    .valid_0(valid_0),
    .read_plain(read_plain),
    .read_abs(read_abs),
    .read_combine(read_combine),
    .read_out(read_out),
    .rd_en(rd_en),
    .rd_addr(rd_addr),
    .op_0(op_0),
    .op_2(op_2),
    .next_op(next_op),
    .step(step_q),
    .wr_en(wr_en_q),
    .wr_addr(wr_addr_q)
);
